// omr_ctx_req_arb: request entry of the context cache. Picks one operation per cycle for the
// lookup pipeline: a completed fill first, then the poison write of a failed write-back, then a
// request coming back from a per-QP queue, then round-robin over the client ports and the
// blocked-miss retry. Holds the reorder-buffer
// credits (one per accepted client request, returned when a write executes or a read response
// leaves), the free list of reorder-buffer slots (one per read) and the free list of write-data
// entries (one per write), both filled with every index by one init walk after reset. A write's
// data is written once, at acceptance, into the execute stage's write-data RAM at its entry; the
// operation carries the entry index (in the slot field) instead of the data.
// A client request is accepted when a credit is free and a slot (read) or a write-data entry
// (write) is free: nothing
// else (a full blocked-miss table or descriptor pool holds only the misses that need them, in
// the spill queue), so hits keep flowing. A request coming back from a logical queue is either
// a queued request of a line or a spilled request (decided again like a client request).
// Latency: the chosen operation is in the output register (lookup stage 1) the next cycle.
// Handshakes: s_ctx_req_ready and s_retry_ready depend on the valids (arbitration); s_fill_ready,
// s_pmark_ready and s_reinj_ready depend on run and the valids of the operations before them only. The output has no ready: the lookup
// pipeline takes one operation every cycle.
`default_nettype none

`include "omr_defs.vh"

module omr_ctx_req_arb #(
    parameter NUM_CLIENTS     = 5,
    parameter QPN_W           = 14,
    parameter CTX_WAYS        = 4,
    parameter CTX_ROB_ENTRIES = 256,
    parameter BMT_ENTRIES     = 8
) (
    // Clock and reset
    input  wire                                  clk,
    input  wire                                  rst,
    // All RAM-held state is cleared
    input  wire                                  run,
    // Client requests
    input  wire [               NUM_CLIENTS-1:0] s_ctx_req_valid,
    output wire [               NUM_CLIENTS-1:0] s_ctx_req_ready,
    input  wire [         NUM_CLIENTS*QPN_W-1:0] s_ctx_req_qpn,
    input  wire [               NUM_CLIENTS-1:0] s_ctx_req_write,
    input  wire [ NUM_CLIENTS*`OMR_CTX_OP_W-1:0] s_ctx_req_op,
    input  wire [NUM_CLIENTS*`OMR_CTX_WORDS-1:0] s_ctx_req_wmask,
    input  wire [    NUM_CLIENTS*`OMR_CTX_W-1:0] s_ctx_req_wdata,
    input  wire [NUM_CLIENTS*`OMR_CTX_TAG_W-1:0] s_ctx_req_tag,
    // Completed fills
    input  wire                                  s_fill_valid,
    output wire                                  s_fill_ready,
    input  wire [                     QPN_W-1:0] s_fill_qpn,
    input  wire [          $clog2(CTX_WAYS)-1:0] s_fill_way,
    input  wire                                  s_fill_err,
    // Poison writes of failed write-backs (the QP's bit in the poison RAM)
    input  wire                                  s_pmark_valid,
    output wire                                  s_pmark_ready,
    input  wire [                     QPN_W-1:0] s_pmark_qpn,
    // Requests coming back from the per-QP queues
    input  wire                                  s_reinj_valid,
    output wire                                  s_reinj_ready,
    input  wire [                     QPN_W-1:0] s_reinj_qpn,
    input  wire [       $clog2(NUM_CLIENTS)-1:0] s_reinj_client,
    input  wire [            `OMR_CTX_TAG_W-1:0] s_reinj_tag,
    input  wire                                  s_reinj_write,
    input  wire [             `OMR_CTX_OP_W-1:0] s_reinj_wr_op,
    input  wire [            `OMR_CTX_WORDS-1:0] s_reinj_wmask,
    input  wire [   $clog2(CTX_ROB_ENTRIES)-1:0] s_reinj_slot,
    input  wire                                  s_reinj_spill,
    // Blocked-miss retry
    input  wire                                  s_retry_valid,
    output wire                                  s_retry_ready,
    input  wire [       $clog2(BMT_ENTRIES)-1:0] s_retry_idx,
    input  wire [                     QPN_W-1:0] s_retry_qpn,
    // Credit returns: a write executed (its write-data entry is free); a read response left (its
    // slot is free)
    input  wire                                  wr_credit_ret,
    input  wire [   $clog2(CTX_ROB_ENTRIES)-1:0] wr_entry_free,
    input  wire                                  slot_free_valid,
    input  wire [   $clog2(CTX_ROB_ENTRIES)-1:0] slot_free,
    // Write data of an accepted write to the write-data RAM (at its entry)
    output wire                                  m_wd_valid,
    output wire [   $clog2(CTX_ROB_ENTRIES)-1:0] m_wd_entry,
    output wire [                `OMR_CTX_W-1:0] m_wd_data,
    // Operation to lookup stage 1 (one-hot kind)
    output wire                                  m_op_valid,
    output wire                                  m_op_client_req,
    output wire                                  m_op_reinj,
    output wire                                  m_op_fill,
    output wire                                  m_op_retry,
    output wire                                  m_op_spill,
    output wire                                  m_op_pmark,
    output wire [                     QPN_W-1:0] m_op_qpn,
    output wire [       $clog2(NUM_CLIENTS)-1:0] m_op_client,
    output wire [            `OMR_CTX_TAG_W-1:0] m_op_tag,
    output wire                                  m_op_write,
    output wire [             `OMR_CTX_OP_W-1:0] m_op_wr_op,
    output wire [            `OMR_CTX_WORDS-1:0] m_op_wmask,
    output wire [   $clog2(CTX_ROB_ENTRIES)-1:0] m_op_slot,
    output wire [          $clog2(CTX_WAYS)-1:0] m_op_way,
    output wire [       $clog2(BMT_ENTRIES)-1:0] m_op_bmt,
    output wire                                  m_op_err,
    // Status
    output wire                                  free_init_done,
    output wire                                  evt_stall
);

    localparam NC = NUM_CLIENTS;
    localparam CL_W = $clog2(NUM_CLIENTS);
    localparam LINE_W = `OMR_CTX_W;
    localparam WORDS = `OMR_CTX_WORDS;
    localparam OP_W = `OMR_CTX_OP_W;
    localparam TAGC_W = `OMR_CTX_TAG_W;
    localparam SLOT_W = $clog2(CTX_ROB_ENTRIES);
    localparam CRED_W = $clog2(CTX_ROB_ENTRIES + 1);
    localparam WAY_W = $clog2(CTX_WAYS);
    localparam BMT_W = $clog2(BMT_ENTRIES);
    localparam integer LAST_SLOT = CTX_ROB_ENTRIES - 1;
    localparam [CRED_W-1:0] CREDITS_ALL = CTX_ROB_ENTRIES[CRED_W-1:0];
    localparam [SLOT_W-1:0] SLOT_LAST = LAST_SLOT[SLOT_W-1:0];
    // Requester index of the blocked-miss retry in the round-robin arbiter
    localparam RETRY_REQ = NC;
    localparam RR_W = $clog2(NC + 1);

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (NUM_CLIENTS < 2 || NUM_CLIENTS > 8) begin : g_bad_num_clients
            omr_param_error_ctx_req_arb_num_clients u_error ();
        end
        if (CTX_ROB_ENTRIES < 4) begin : g_bad_rob
            omr_param_error_ctx_req_arb_rob_entries u_error ();
        end
        if (BMT_ENTRIES < 4) begin : g_bad_bmt
            omr_param_error_ctx_req_arb_bmt_entries u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Slot free list: an init walk pushes every slot once, then freed slots come back
    // ---------------------------------------------------------------------------------------------
    reg               free_init_done_reg;
    reg  [SLOT_W-1:0] init_slot_reg;
    wire              fl_s_valid;
    wire              fl_s_ready;
    wire [SLOT_W-1:0] fl_s_data;
    wire              fl_m_valid;
    wire              fl_m_ready;
    wire [SLOT_W-1:0] fl_m_data;
    wire [CRED_W-1:0] fl_level;
    wire              wl_s_valid;
    wire              wl_s_ready;
    wire [SLOT_W-1:0] wl_s_data;
    wire              wl_m_valid;
    wire              wl_m_ready;
    wire [SLOT_W-1:0] wl_m_data;
    wire [CRED_W-1:0] wl_level;

    assign fl_s_valid = free_init_done_reg ? slot_free_valid : 1'b1;
    assign fl_s_data  = free_init_done_reg ? slot_free : init_slot_reg;
    assign wl_s_valid = free_init_done_reg ? wr_credit_ret : 1'b1;
    assign wl_s_data  = free_init_done_reg ? wr_entry_free : init_slot_reg;

    // Both lists are empty during the walk, so each takes one index per cycle
    always @(posedge clk) begin
        if (rst) begin
            free_init_done_reg <= 1'b0;
            init_slot_reg      <= {SLOT_W{1'b0}};
        end else if (!free_init_done_reg && fl_s_ready) begin
            init_slot_reg <= init_slot_reg + 1'b1;
            if (init_slot_reg == SLOT_LAST) begin
                free_init_done_reg <= 1'b1;
            end
        end
    end

    assign free_init_done = free_init_done_reg;

    omr_fifo_sync #(
        .WIDTH(SLOT_W),
        .DEPTH(CTX_ROB_ENTRIES)
    ) u_free_list (
        .clk    (clk),
        .rst    (rst),
        .s_valid(fl_s_valid),
        .s_ready(fl_s_ready),
        .s_data (fl_s_data),
        .m_valid(fl_m_valid),
        .m_ready(fl_m_ready),
        .m_data (fl_m_data),
        .level  (fl_level)
    );

    omr_fifo_sync #(
        .WIDTH(SLOT_W),
        .DEPTH(CTX_ROB_ENTRIES)
    ) u_wd_free_list (
        .clk    (clk),
        .rst    (rst),
        .s_valid(wl_s_valid),
        .s_ready(wl_s_ready),
        .s_data (wl_s_data),
        .m_valid(wl_m_valid),
        .m_ready(wl_m_ready),
        .m_data (wl_m_data),
        .level  (wl_level)
    );

    // ---------------------------------------------------------------------------------------------
    // Credits
    // ---------------------------------------------------------------------------------------------
    reg  [CRED_W-1:0] credit_reg;
    reg  [CRED_W-1:0] credit_next;
    reg               l1_valid_reg;
    reg               l1_client_reg;
    wire              client_accept;
    wire              internal_valid;
    wire              client_ok;

    assign internal_valid = s_fill_valid || s_pmark_valid || s_reinj_valid;
    assign client_ok      = run && !internal_valid && (credit_reg != {CRED_W{1'b0}});

    always @* begin
        credit_next = credit_reg;
        if (client_accept) begin
            credit_next = credit_next - 1'b1;
        end
        if (wr_credit_ret) begin
            credit_next = credit_next + 1'b1;
        end
        if (slot_free_valid) begin
            credit_next = credit_next + 1'b1;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            credit_reg <= CREDITS_ALL;
        end else begin
            credit_reg <= credit_next;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Round-robin over the clients and the retry; fills, poison writes and returning requests go
    // first
    // ---------------------------------------------------------------------------------------------
    reg     [    NC:0] rr_req;
    wire    [    NC:0] rr_grant;
    wire               rr_grant_valid;
    wire    [RR_W-1:0] rr_grant_idx;
    wire               retry_accept;
    wire    [CL_W-1:0] client_idx;
    integer            c;

    // A read also needs a free slot, a write a free write-data entry.
    always @* begin
        for (c = 0; c < NC; c = c + 1) begin
            rr_req[c] = s_ctx_req_valid[c] && client_ok &&
                (s_ctx_req_write[c] ? wl_m_valid : fl_m_valid);
        end
        rr_req[RETRY_REQ] = s_retry_valid && run && !internal_valid;
    end

    omr_arb_rr #(
        .N(NC + 1)
    ) u_arb (
        .clk        (clk),
        .rst        (rst),
        .req        (rr_req),
        .accept     (rr_grant_valid),
        .grant      (rr_grant),
        .grant_valid(rr_grant_valid),
        .grant_idx  (rr_grant_idx)
    );

    assign s_ctx_req_ready = rr_grant[NC-1:0];
    assign s_retry_ready   = rr_grant[RETRY_REQ];
    assign s_fill_ready    = run;
    assign s_pmark_ready   = run && !s_fill_valid;
    assign s_reinj_ready   = run && !s_fill_valid && !s_pmark_valid;
    assign client_accept   = rr_grant_valid && !rr_grant[RETRY_REQ];
    assign retry_accept    = rr_grant[RETRY_REQ];
    assign client_idx      = rr_grant_idx[CL_W-1:0];
    assign fl_m_ready      = client_accept && !s_ctx_req_write[client_idx];
    assign wl_m_ready      = client_accept && s_ctx_req_write[client_idx];

    // The write data goes straight into the write-data RAM; only its entry travels on
    assign m_wd_valid      = wl_m_ready;
    assign m_wd_entry      = wl_m_data;
    assign m_wd_data       = s_ctx_req_wdata[client_idx*LINE_W+:LINE_W];

    wire fill_take = s_fill_valid && s_fill_ready;
    wire pmark_take = s_pmark_valid && s_pmark_ready;
    wire reinj_take = s_reinj_valid && s_reinj_ready;
    wire any_take = fill_take || pmark_take || reinj_take || rr_grant_valid;

    assign evt_stall = (|s_ctx_req_valid) && !client_accept;

    // ---------------------------------------------------------------------------------------------
    // Lookup stage 1 register
    // ---------------------------------------------------------------------------------------------
    reg              l1_reinj_reg;
    reg              l1_fill_reg;
    reg              l1_retry_reg;
    reg              l1_spill_reg;
    reg              l1_pmark_reg;
    reg [ QPN_W-1:0] l1_qpn_reg;
    reg [  CL_W-1:0] l1_client_idx_reg;
    reg [TAGC_W-1:0] l1_tag_reg;
    reg              l1_write_reg;
    reg [  OP_W-1:0] l1_wr_op_reg;
    reg [ WORDS-1:0] l1_wmask_reg;
    reg [SLOT_W-1:0] l1_slot_reg;
    reg [ WAY_W-1:0] l1_way_reg;
    reg [ BMT_W-1:0] l1_bmt_reg;
    reg              l1_err_reg;

    always @(posedge clk) begin
        if (rst) begin
            l1_valid_reg  <= 1'b0;
            l1_client_reg <= 1'b0;
            l1_reinj_reg  <= 1'b0;
            l1_fill_reg   <= 1'b0;
            l1_retry_reg  <= 1'b0;
            l1_spill_reg  <= 1'b0;
            l1_pmark_reg  <= 1'b0;
        end else begin
            l1_valid_reg  <= any_take;
            l1_client_reg <= client_accept && !fill_take && !pmark_take && !reinj_take;
            l1_reinj_reg  <= reinj_take && !s_reinj_spill;
            l1_spill_reg  <= reinj_take && s_reinj_spill;
            l1_fill_reg   <= fill_take;
            l1_pmark_reg  <= pmark_take;
            l1_retry_reg  <= retry_accept && !fill_take && !pmark_take && !reinj_take;
        end
    end

    // Payload: the fill wins, then the poison write, then the returning request, then the granted
    // client or retry.
    always @(posedge clk) begin
        if (fill_take) begin
            l1_qpn_reg <= s_fill_qpn;
            l1_way_reg <= s_fill_way;
            l1_err_reg <= s_fill_err;
        end else if (pmark_take) begin
            l1_qpn_reg <= s_pmark_qpn;
        end else if (reinj_take) begin
            l1_qpn_reg        <= s_reinj_qpn;
            l1_client_idx_reg <= s_reinj_client;
            l1_tag_reg        <= s_reinj_tag;
            l1_write_reg      <= s_reinj_write;
            l1_wr_op_reg      <= s_reinj_wr_op;
            l1_wmask_reg      <= s_reinj_wmask;
            l1_slot_reg       <= s_reinj_slot;
        end else if (retry_accept) begin
            l1_qpn_reg <= s_retry_qpn;
            l1_bmt_reg <= s_retry_idx;
        end else if (client_accept) begin
            l1_qpn_reg        <= s_ctx_req_qpn[client_idx*QPN_W+:QPN_W];
            l1_client_idx_reg <= client_idx;
            l1_tag_reg        <= s_ctx_req_tag[client_idx*TAGC_W+:TAGC_W];
            l1_write_reg      <= s_ctx_req_write[client_idx];
            l1_wr_op_reg      <= s_ctx_req_op[client_idx*OP_W+:OP_W];
            l1_wmask_reg      <= s_ctx_req_wmask[client_idx*WORDS+:WORDS];
            l1_slot_reg       <= s_ctx_req_write[client_idx] ? wl_m_data : fl_m_data;
        end
    end

    assign m_op_valid      = l1_valid_reg;
    assign m_op_client_req = l1_client_reg;
    assign m_op_reinj      = l1_reinj_reg;
    assign m_op_fill       = l1_fill_reg;
    assign m_op_retry      = l1_retry_reg;
    assign m_op_spill      = l1_spill_reg;
    assign m_op_pmark      = l1_pmark_reg;
    assign m_op_qpn        = l1_qpn_reg;
    assign m_op_client     = l1_client_idx_reg;
    assign m_op_tag        = l1_tag_reg;
    assign m_op_write      = l1_write_reg;
    assign m_op_wr_op      = l1_wr_op_reg;
    assign m_op_wmask      = l1_wmask_reg;
    assign m_op_slot       = l1_slot_reg;
    assign m_op_way        = l1_way_reg;
    assign m_op_bmt        = l1_bmt_reg;
    assign m_op_err        = l1_err_reg;

    // The free-list levels are observed by the bound checker only.
    wire unused_fl_level = (^fl_level) ^ (^wl_level) ^ wl_s_ready;

endmodule

`default_nettype wire
