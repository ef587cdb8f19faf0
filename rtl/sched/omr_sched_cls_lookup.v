// omr_sched_cls_lookup: the doorbell scheduler's class lookups. A QP that is to enter a class
// list other than at its turn end (doorbell of an idle QP, wake of a parked one, replay kick of
// an idle one) has no class on chip: its service class is read from context word 0 through the
// context cache. ENTRIES lookups in flight, each an entry (QPN, then the class) in flops; the
// entry index is the request's tag, so responses may return in any order.
// Allocate (s_alloc_*): takes the lowest free entry and queues its read request (issue FIFO of
// ENTRIES in flops); never back-pressured (the caller reserves room from used). With s_alloc_hit
// (the class is in the class cache) the entry is taken answered with s_alloc_cls and no read is
// issued: it only keeps its place in the order of the results. Request
// (m_ctx_req_*): read of the QP's context, tag = entry. Response (s_ctx_rsp_*): always ready;
// marks the entry done with the class of word 0. Result (m_done_*): the oldest lookup (order
// FIFO of entry indices, in allocation order) is moved into the result register once it is done
// (the entry is free from then on) and offered until taken, so QPs enter their class lists in
// the order of their events; a lookup that misses in the context cache holds the results
// behind it for that miss (their reads are in flight meanwhile). m_done_read: the result's class
// came from a context read (the caller fills its class cache with it).
// Latency: allocate in cycle t, request valid in t+1; response in cycle t, result valid in t+2;
// an allocation answered from the class cache in t, result valid in t+2 if it is the oldest.
`default_nettype none

`include "omr_defs.vh"

module omr_sched_cls_lookup #(
    parameter ENTRIES = 32,  // lookups in flight, power of two, 2 to 64
    parameter QPN_W   = 14   // QPN width, 1 to 16
) (
    // Clock and reset
    input  wire                         clk,
    input  wire                         rst,
    // Allocate a lookup
    input  wire                         s_alloc_valid,
    input  wire [            QPN_W-1:0] s_alloc_qpn,
    input  wire                         s_alloc_hit,
    input  wire [     `OMR_CLASS_W-1:0] s_alloc_cls,
    // Entries in use (result register included)
    output wire [$clog2(ENTRIES+1)-1:0] used,
    // Context read requests (word 0)
    output wire                         m_ctx_req_valid,
    input  wire                         m_ctx_req_ready,
    output wire [            QPN_W-1:0] m_ctx_req_qpn,
    output wire [   `OMR_CTX_TAG_W-1:0] m_ctx_req_tag,
    // Context read responses (word 0 of the line)
    input  wire                         s_ctx_rsp_valid,
    output wire                         s_ctx_rsp_ready,
    input  wire [   `OMR_CTX_TAG_W-1:0] s_ctx_rsp_tag,
    input  wire [                 63:0] s_ctx_rsp_word0,
    // Lookup results
    output wire                         m_done_valid,
    input  wire                         m_done_ready,
    output wire [            QPN_W-1:0] m_done_qpn,
    output wire [     `OMR_CLASS_W-1:0] m_done_cls,
    output wire                         m_done_read
);

    localparam IDX_W = $clog2(ENTRIES);
    localparam CNT_W = $clog2(ENTRIES + 1);
    localparam CLS_W = `OMR_CLASS_W;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (ENTRIES < 2 || ENTRIES > 64 || ENTRIES != (1 << IDX_W)) begin : g_bad_entries
            omr_param_error_sched_cls_lookup_entries u_error ();
        end
        if (QPN_W < 1 || QPN_W > 16) begin : g_bad_qpn_w
            omr_param_error_sched_cls_lookup_qpn_w u_error ();
        end
        if (IDX_W > `OMR_CTX_TAG_W) begin : g_bad_tag_w
            omr_param_error_sched_cls_lookup_tag_w u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Entries: busy from allocation until the result register takes them; done once answered
    // ---------------------------------------------------------------------------------------------
    reg  [ENTRIES-1:0] busy_reg;
    reg  [ENTRIES-1:0] done_reg;
    reg  [  QPN_W-1:0] qpn_reg     [0:ENTRIES-1];
    reg  [  CLS_W-1:0] cls_reg     [0:ENTRIES-1];
    reg  [ENTRIES-1:0] read_reg;
    reg  [  CNT_W-1:0] used_reg;

    wire               free_valid;
    wire [  IDX_W-1:0] free_idx;
    wire [ENTRIES-1:0] free_onehot;
    wire               pick_valid;
    wire [  IDX_W-1:0] pick_idx;
    wire [ENTRIES-1:0] pick_onehot;
    wire               ord_valid;

    omr_prio_enc #(
        .N        (ENTRIES),
        .MSB_FIRST(0)
    ) u_free_enc (
        .in        (~busy_reg),
        .out_valid (free_valid),
        .out_idx   (free_idx),
        .out_onehot(free_onehot)
    );

    wire alloc = s_alloc_valid && free_valid;
    wire [ENTRIES-1:0] alloc_set = alloc ? free_onehot : {ENTRIES{1'b0}};
    // An entry taken with its class from the class cache is answered at once
    wire [ENTRIES-1:0] hit_set = s_alloc_hit ? alloc_set : {ENTRIES{1'b0}};
    wire [IDX_W-1:0] rsp_idx = s_ctx_rsp_tag[IDX_W-1:0];
    wire [ENTRIES-1:0] rsp_set = s_ctx_rsp_valid ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << rsp_idx) :
        {ENTRIES{1'b0}};

    // Result register: loaded from the lowest done entry when empty or taken in this cycle
    reg done_valid_reg;
    reg [QPN_W-1:0] done_qpn_reg;
    reg [CLS_W-1:0] done_cls_reg;
    reg done_read_reg;
    wire done_load_ok = !done_valid_reg || m_done_ready;
    wire take = pick_valid && done_load_ok;
    wire [ENTRIES-1:0] take_clr = take ? pick_onehot : {ENTRIES{1'b0}};

    // Order FIFO: entry indices in allocation order; its head is the next result
    wire ord_fifo_ready;
    wire [$clog2(ENTRIES+1)-1:0] ord_fifo_level;

    omr_fifo_sync #(
        .WIDTH(IDX_W),
        .DEPTH(ENTRIES)
    ) u_ord_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(alloc),
        .s_ready(ord_fifo_ready),
        .s_data (free_idx),
        .m_valid(ord_valid),
        .m_ready(take),
        .m_data (pick_idx),
        .level  (ord_fifo_level)
    );

    assign pick_valid  = ord_valid && done_reg[pick_idx];
    assign pick_onehot = {{(ENTRIES - 1) {1'b0}}, 1'b1} << pick_idx;

    always @(posedge clk) begin
        if (rst) begin
            busy_reg <= {ENTRIES{1'b0}};
            done_reg <= {ENTRIES{1'b0}};
        end else begin
            busy_reg <= (busy_reg & ~take_clr) | alloc_set;
            done_reg <= (done_reg & ~take_clr) | rsp_set | hit_set;
        end
    end

    always @(posedge clk) begin
        if (alloc) begin
            qpn_reg[free_idx]  <= s_alloc_qpn;
            read_reg[free_idx] <= !s_alloc_hit;
        end
    end

    // The class of an entry: from the response, or from the class cache at allocation (never the
    // same entry in one cycle: a response is for an entry allocated with a read before)
    always @(posedge clk) begin
        if (s_ctx_rsp_valid) begin
            cls_reg[rsp_idx] <= s_ctx_rsp_word0[`OMR_CTX_CLASS_LSB+:CLS_W];
        end
        if (alloc && s_alloc_hit) begin
            cls_reg[free_idx] <= s_alloc_cls;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            done_valid_reg <= 1'b0;
        end else if (done_load_ok) begin
            done_valid_reg <= pick_valid;
        end
    end

    always @(posedge clk) begin
        if (take) begin
            done_qpn_reg  <= qpn_reg[pick_idx];
            done_cls_reg  <= cls_reg[pick_idx];
            done_read_reg <= read_reg[pick_idx];
        end
    end

    // Entries in use plus the result register: an allocation adds one, a taken result frees one
    wire m_done_fire = done_valid_reg && m_done_ready;

    always @(posedge clk) begin
        if (rst) begin
            used_reg <= {CNT_W{1'b0}};
        end else if (alloc != m_done_fire) begin
            used_reg <= alloc ? (used_reg + 1'b1) : (used_reg - 1'b1);
        end
    end

    assign used            = used_reg;
    assign s_ctx_rsp_ready = 1'b1;
    assign m_done_valid    = done_valid_reg;
    assign m_done_qpn      = done_qpn_reg;
    assign m_done_cls      = done_cls_reg;
    assign m_done_read     = done_read_reg;

    // ---------------------------------------------------------------------------------------------
    // Issue FIFO of read requests (entry index and QPN)
    // ---------------------------------------------------------------------------------------------
    wire [            IDX_W-1:0] req_idx;
    wire                         req_fifo_ready;
    wire [$clog2(ENTRIES+1)-1:0] req_fifo_level;

    omr_fifo_sync #(
        .WIDTH(IDX_W + QPN_W),
        .DEPTH(ENTRIES)
    ) u_req_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(alloc && !s_alloc_hit),
        .s_ready(req_fifo_ready),
        .s_data ({free_idx, s_alloc_qpn}),
        .m_valid(m_ctx_req_valid),
        .m_ready(m_ctx_req_ready),
        .m_data ({req_idx, m_ctx_req_qpn}),
        .level  (req_fifo_level)
    );

    assign m_ctx_req_tag = {{(`OMR_CTX_TAG_W - IDX_W) {1'b0}}, req_idx};

    // The FIFO has a place for every entry; the other word-0 bits are other units' fields
    wire unused_ok = &{1'b0, req_fifo_ready, req_fifo_level, ord_fifo_ready, ord_fifo_level,
        s_ctx_rsp_tag, s_ctx_rsp_word0};

endmodule

`default_nettype wire
