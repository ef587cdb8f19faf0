// omr_dma_rd_path: request side of the DMA engine's reads. Per client: a burst splitter (client
// boundary PART_BOUND, at most 1 KB) loaded straight from rd_req (registered ready: one request
// per two cycles per client), which carries the request's order record (tag, start offset, beat
// counts) beside its bursts. A weighted deficit round-robin arbiter (cost = beats) picks one
// burst per cycle among clients whose next burst fits in their reorder-buffer partition (and,
// for a request's first burst, whose order ring has room) while an AXI ID is free; the grant
// reserves the burst's lines (reorder space is reserved at issue), records the burst's slot
// (ARID) with its first line, writes a first burst's order record into the reorder buffer's
// shared order RAM, and issues the burst on AR through a two-entry queue.
// Handshakes: valid/ready on rd_req and AR. s_ord_room: a client's order ring has a free entry.
// s_line_free returns one line of a client's partition; s_id_free returns an ARID after the
// burst's last beat.
// Latency: request accepted to AR valid: 2 cycles when nothing waits.
`default_nettype none
`include "omr_defs.vh"

module omr_dma_rd_path #(
    parameter integer DATA_W = 512,
    parameter integer NUM_RD = 3,
    parameter integer MAX_RD_OUT = 64,
    parameter integer AXI_RID_W = 6,
    parameter integer ROB_LINES = 256,
    parameter integer LINE_W = 8,
    // Per client c at [16c +: 16]: first line, lines and burst boundary in bytes of its partition
    parameter [NUM_RD*16-1:0] PART_BASE = 48'h0080_0040_0000,
    parameter [NUM_RD*16-1:0] PART_LINES = 48'h0080_0040_0040,
    parameter [NUM_RD*16-1:0] PART_BOUND = 48'h0400_0400_0400,
    // Per client c at [4c +: 4]: arbitration weight (quantum = weight x one 1 KB burst)
    parameter [NUM_RD*4-1:0] RD_WEIGHTS = 12'h211,
    // Client c's requests start at a beat boundary (bit c): its start offset is taken as 0
    parameter [NUM_RD-1:0] RD_ALIGNED = {NUM_RD{1'b0}},
    // Derived, not to be overridden: order record width (tag, offset, last-beat bytes, beats,
    // flush flag)
    parameter integer ORD_W = `OMR_DMA_TAG_W + 2 * $clog2(
        DATA_W / 8
    ) + $clog2(
        4096 / (DATA_W / 8) + 2
    ) + 1
) (
    // Clock and reset
    input  wire                             clk,
    input  wire                             rst,
    // Client read requests, client c at [c*W +: W]
    input  wire [               NUM_RD-1:0] s_rd_req_valid,
    output wire [               NUM_RD-1:0] s_rd_req_ready,
    input  wire [   NUM_RD*`OMR_ADDR_W-1:0] s_rd_req_addr,
    input  wire [NUM_RD*`OMR_DMA_LEN_W-1:0] s_rd_req_len,
    input  wire [NUM_RD*`OMR_DMA_TAG_W-1:0] s_rd_req_tag,
    // Order records to the reorder buffer's order RAM, one per request (at its first burst)
    output wire                             m_ord_valid,
    output wire [       $clog2(NUM_RD)-1:0] m_ord_client,
    output wire [                ORD_W-1:0] m_ord_data,
    input  wire [               NUM_RD-1:0] s_ord_room,
    // Burst records to the reorder buffer: ARID, client, first reserved line
    output wire                             m_slot_valid,
    output wire [            AXI_RID_W-1:0] m_slot_id,
    output wire [       $clog2(NUM_RD)-1:0] m_slot_client,
    output wire [               LINE_W-1:0] m_slot_line,
    // Lines released by the reorder buffer, one pulse per line and client
    input  wire [               NUM_RD-1:0] s_line_free,
    // ARIDs released after the last beat of their burst
    input  wire                             s_id_free_valid,
    input  wire [            AXI_RID_W-1:0] s_id_free_id,
    // AXI4 read address channel
    output wire [            AXI_RID_W-1:0] m_axi_arid,
    output wire [          `OMR_ADDR_W-1:0] m_axi_araddr,
    output wire [                      7:0] m_axi_arlen,
    output wire [                      2:0] m_axi_arsize,
    output wire [                      1:0] m_axi_arburst,
    output wire                             m_axi_arlock,
    output wire [                      3:0] m_axi_arcache,
    output wire [                      2:0] m_axi_arprot,
    output wire [                      3:0] m_axi_arqos,
    output wire                             m_axi_arvalid,
    input  wire                             m_axi_arready,
    // Events: read burst issued, burst waiting for reorder space, burst waiting for an ARID
    output wire                             evt_ar,
    output wire                             evt_rob_stall,
    output wire                             evt_id_stall
);

    localparam integer BB = DATA_W / 8;
    localparam integer LBB = $clog2(BB);
    localparam integer CLI_W = $clog2(NUM_RD);
    localparam integer BEATS_W = $clog2(`OMR_AXI_MAX_BURST_BYTES / BB + 1);
    localparam integer NRAW_W = $clog2(4096 / BB + 2);
    localparam integer TAG_W = `OMR_DMA_TAG_W;
    localparam integer LEN_W = `OMR_DMA_LEN_W;
    localparam integer ADDR_W = `OMR_ADDR_W;
    localparam integer REQ_W = ADDR_W + LEN_W + TAG_W;
    localparam integer BADDR_W = ADDR_W - LBB;
    localparam integer CAND_W = ORD_W + BADDR_W + BEATS_W;
    localparam integer USED_W = LINE_W + 1;
    localparam integer QUANTUM_W = BEATS_W + 4;
    localparam integer AR_W = AXI_RID_W + BADDR_W + 8;
    localparam [2:0] AXSIZE = LBB[2:0];
    localparam integer MAX_BEATS_I = `OMR_AXI_MAX_BURST_BYTES / BB;
    localparam [QUANTUM_W-1:0] MAX_BEATS = MAX_BEATS_I[QUANTUM_W-1:0];

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (NUM_RD < 2) begin : g_bad_num_rd
            omr_param_error_dma_rd_path_num_rd u_error ();
        end
        if (ORD_W != TAG_W + 2 * LBB + NRAW_W + 1) begin : g_bad_ord_w
            omr_param_error_dma_rd_path_ord_w u_error ();
        end
        if ((1 << LINE_W) < ROB_LINES) begin : g_bad_line_w
            omr_param_error_dma_rd_path_line_w u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Per-client request slice, order record, splitter and burst candidate
    // ---------------------------------------------------------------------------------------------
    wire [          NUM_RD-1:0] cand_valid;
    wire [          NUM_RD-1:0] cand_first;
    wire [          NUM_RD-1:0] cand_fits;
    wire [          NUM_RD-1:0] cand_req;
    wire [   NUM_RD*CAND_W-1:0] cand_data;
    wire [  NUM_RD*BEATS_W-1:0] cand_beats;
    wire [NUM_RD*QUANTUM_W-1:0] quantum;
    wire [   NUM_RD*LINE_W-1:0] alloc_line;
    wire [          NUM_RD-1:0] grant;
    wire                        grant_valid;
    wire [           CLI_W-1:0] grant_idx;

    wire                        id_valid;
    wire [       AXI_RID_W-1:0] id_next;
    wire                        ar_ready;

    // Issue conditions common to all clients: an ARID and room in the AR slice. They gate the
    // accept, not the requests, so a shared stall does not clear the clients' deficits
    wire                        issue_ok = id_valid && ar_ready;
    wire                        take = grant_valid && issue_ok;

    genvar c;
    generate
        for (c = 0; c < NUM_RD; c = c + 1) begin : g_client
            localparam [LINE_W-1:0] BASE = PART_BASE[c*16+:LINE_W];
            localparam [USED_W-1:0] LINES = PART_LINES[c*16+:USED_W];
            localparam [LINE_W:0] END_LINE = {1'b0, BASE} + LINES;
            localparam integer BOUND = {16'd0, PART_BOUND[c*16+:16]};
            localparam integer CBEATS_W = $clog2(BOUND / BB + 1);
            localparam [QUANTUM_W-1:0] QUANTUM =
                {{(QUANTUM_W - 4) {1'b0}}, RD_WEIGHTS[c*4+:4]} * MAX_BEATS;

            // The client's request loads straight into the splitter (registered ready)
            wire q_valid = s_rd_req_valid[c];
            wire q_ready;
            wire [REQ_W-1:0] q_data = {
                s_rd_req_addr[c*ADDR_W+:ADDR_W],
                s_rd_req_len[c*LEN_W+:LEN_W],
                s_rd_req_tag[c*TAG_W+:TAG_W]
            };

            assign s_rd_req_ready[c] = q_ready;

            wire [ADDR_W-1:0] q_addr = q_data[REQ_W-1-:ADDR_W];
            wire [LEN_W-1:0] q_len = q_data[TAG_W+:LEN_W];
            wire [TAG_W-1:0] q_tag = q_data[TAG_W-1:0];

            // Order record: raw (memory-aligned) beats n_raw, packed beats n_out; a final
            // flush step is needed when the start offset is nonzero and n_raw == n_out
            wire [LBB-1:0] q_off = RD_ALIGNED[c] ? {LBB{1'b0}} : q_addr[LBB-1:0];
            wire [LEN_W-1:0] len_m1 = q_len - 1'b1;
            wire [LEN_W:0] span_m1 = {1'b0, len_m1} + {{(LEN_W + 1 - LBB) {1'b0}}, q_off};
            wire [LEN_W-LBB+1:0] n_raw_full = {1'b0, span_m1[LEN_W:LBB]} + 1'b1;
            wire [LEN_W-LBB+1:0] n_out_full = {2'b00, len_m1[LEN_W-1:LBB]} + 1'b1;
            wire flush = (q_off != {LBB{1'b0}}) && (n_raw_full == n_out_full);
            wire [LBB-1:0] span_lo_unused = span_m1[LBB-1:0];
            wire [ORD_W-1:0] q_ord = {q_tag, q_off, len_m1[LBB-1:0], n_raw_full[NRAW_W-1:0], flush};

            // Splitter into bursts within the client's boundary; its registers are the client's
            // burst candidate (address, beats) and carry the order record as user bits
            wire granted = take && grant[c];
            wire [ADDR_W-1:0] b_addr;
            wire [CBEATS_W-1:0] b_beats;
            wire b_last;
            wire [ORD_W-1:0] b_ord;

            omr_dma_burst_split #(
                .DATA_W     (DATA_W),
                .BOUND_BYTES(BOUND),
                .LEN_W      (LEN_W),
                .USER_W     (ORD_W),
                .READY_REG  (1)
            ) u_split (
                .clk    (clk),
                .rst    (rst),
                .s_valid(q_valid),
                .s_ready(q_ready),
                .s_addr (q_addr),
                .s_len  (q_len),
                .s_user (q_ord),
                .m_valid(cand_valid[c]),
                .m_ready(granted),
                .m_addr (b_addr),
                .m_beats(b_beats),
                .m_last (b_last),
                .m_user (b_ord)
            );

            wire [BEATS_W-1:0] b_beats_ext = {{(BEATS_W - CBEATS_W) {1'b0}}, b_beats};
            wire [    LBB-1:0] b_addr_lo_unused = b_addr[LBB-1:0];

            // First burst of the splitter's request: its grant writes the order record
            reg                first_reg;

            always @(posedge clk) begin
                if (rst) begin
                    first_reg <= 1'b1;
                end else if (granted) begin
                    first_reg <= b_last;
                end
            end

            assign cand_data[c*CAND_W+:CAND_W]     = {b_ord, b_addr[ADDR_W-1:LBB], b_beats_ext};
            assign cand_first[c]                   = first_reg;
            assign cand_beats[c*BEATS_W+:BEATS_W]  = cand_data[c*CAND_W+:BEATS_W];
            assign quantum[c*QUANTUM_W+:QUANTUM_W] = QUANTUM;

            // Reorder-buffer space: lines of the partition not reserved (kept as a free count so
            // that the fit check is one comparison)
            reg [USED_W-1:0] free_reg;
            reg [USED_W-1:0] free_next;
            reg [LINE_W-1:0] alloc_reg;
            reg [LINE_W-1:0] alloc_next;

            wire [BEATS_W-1:0] beats_c = cand_beats[c*BEATS_W+:BEATS_W];

            wire [    LINE_W:0] alloc_sum = {1'b0, alloc_reg} +
                {{(LINE_W + 1 - BEATS_W) {1'b0}}, beats_c};

            assign cand_fits[c] = ({{(USED_W - BEATS_W) {1'b0}}, beats_c} <= free_reg);
            assign cand_req[c]  = cand_valid[c] && cand_fits[c] && (!first_reg || s_ord_room[c]);

            always @* begin
                free_next = free_reg;
                if (granted) begin
                    free_next = free_next - {{(USED_W - BEATS_W) {1'b0}}, beats_c};
                end
                if (s_line_free[c]) begin
                    free_next = free_next + 1'b1;
                end
            end

            // The partition is a ring from BASE to END_LINE - 1
            always @* begin
                alloc_next = alloc_reg;
                if (granted) begin
                    alloc_next = (alloc_sum >= END_LINE) ?
                        alloc_sum[LINE_W-1:0] - LINES[LINE_W-1:0] : alloc_sum[LINE_W-1:0];
                end
            end

            always @(posedge clk) begin
                if (rst) begin
                    free_reg  <= LINES;
                    alloc_reg <= BASE;
                end else begin
                    free_reg  <= free_next;
                    alloc_reg <= alloc_next;
                end
            end

            assign alloc_line[c*LINE_W+:LINE_W] = alloc_reg;
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Burst arbitration: weighted deficit round-robin, cost in beats
    // ---------------------------------------------------------------------------------------------
    omr_arb_drr #(
        .N        (NUM_RD),
        .QUANTUM_W(QUANTUM_W),
        .COST_W   (BEATS_W)
    ) u_arb (
        .clk        (clk),
        .rst        (rst),
        .req        (cand_req),
        .cost       (cand_beats),
        .quantum    (quantum),
        .accept     (take),
        .grant      (grant),
        .grant_valid(grant_valid),
        .grant_idx  (grant_idx)
    );

    // ---------------------------------------------------------------------------------------------
    // ARID allocation and burst record
    // ---------------------------------------------------------------------------------------------
    omr_dma_id_pool #(
        .NUM_IDS(MAX_RD_OUT),
        .ID_W   (AXI_RID_W)
    ) u_ids (
        .clk    (clk),
        .rst    (rst),
        .m_valid(id_valid),
        .m_ready(take),
        .m_id   (id_next),
        .s_valid(s_id_free_valid),
        .s_id   (s_id_free_id)
    );

    wire [ CAND_W-1:0] sel_cand = cand_data[grant_idx*CAND_W+:CAND_W];
    wire [BEATS_W-1:0] sel_beats = sel_cand[BEATS_W-1:0];
    wire [BADDR_W-1:0] sel_baddr = sel_cand[BEATS_W+:BADDR_W];
    wire [        7:0] sel_len = {{(8 - BEATS_W) {1'b0}}, sel_beats - 1'b1};

    assign m_slot_valid  = take;
    assign m_slot_id     = id_next;
    assign m_slot_client = grant_idx;
    assign m_slot_line   = alloc_line[grant_idx*LINE_W+:LINE_W];
    assign m_ord_valid   = take && cand_first[grant_idx];
    assign m_ord_client  = grant_idx;
    assign m_ord_data    = sel_cand[CAND_W-1-:ORD_W];

    // ---------------------------------------------------------------------------------------------
    // AR channel queue: two entries in flops (omr_fifo_sync). Its ready and valid are registers
    // (no path from m_axi_arready to the grant), and with two entries a burst can be taken in the
    // cycle the head leaves, so one burst per cycle goes out while the manager is ready: one-beat
    // reads of different clients (descriptor refills, gathers, WQE re-reads) are issued back to
    // back rather than one every two cycles.
    // ---------------------------------------------------------------------------------------------
    wire [AR_W-1:0] ar_data;
    wire [     1:0] ar_level_unused;

    omr_fifo_sync #(
        .WIDTH(AR_W),
        .DEPTH(2)
    ) u_ar_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(take),
        .s_ready(ar_ready),
        .s_data ({id_next, sel_baddr, sel_len}),
        .m_valid(m_axi_arvalid),
        .m_ready(m_axi_arready),
        .m_data (ar_data),
        .level  (ar_level_unused)
    );

    assign m_axi_arid    = ar_data[AR_W-1-:AXI_RID_W];
    assign m_axi_araddr  = {ar_data[8+:BADDR_W], {LBB{1'b0}}};
    assign m_axi_arlen   = ar_data[7:0];
    assign m_axi_arsize  = AXSIZE;
    assign m_axi_arburst = `OMR_AXI_BURST_INCR;
    assign m_axi_arlock  = 1'b0;
    assign m_axi_arcache = 4'b0011;
    assign m_axi_arprot  = 3'b000;
    assign m_axi_arqos   = 4'b0000;

    // ---------------------------------------------------------------------------------------------
    // Events
    // ---------------------------------------------------------------------------------------------
    assign evt_ar        = m_axi_arvalid && m_axi_arready;
    assign evt_rob_stall = |(cand_valid & ~cand_fits);
    assign evt_id_stall  = |(cand_valid & cand_fits) && !id_valid;

endmodule

`default_nettype wire
