// omr_dma_wr_path: writes of the DMA engine. Per client: a one-entry register on wr_req (ready is
// its empty flag: one request per two cycles per client) and a ring of request records (tag, bursts still without a write response, error). A weighted deficit
// round-robin arbiter (cost = packed beats) grants one request at a time to the data path
// (omr_dma_wr_realign) and to the AW side: an AW request FIFO, a 1 KB burst splitter and AWID
// allocation, with a burst table (client, record) per AWID. Write data of a burst goes out only
// after its AW has been issued. B (bready always high) decrements the record's burst count and
// collects SLVERR/DECERR; a client's oldest record retires into its wr_rsp register slice when
// its count is zero, so responses return per client in request order, independently of other
// clients. scatter_done_seq counts retired records of the scatter client.
// Handshakes: valid/ready on wr_req, wr_data, wr_rsp, AW, W.
// Latency: request accepted to AW valid 4 cycles; last B to wr_rsp valid 3 cycles.
`default_nettype none
`include "omr_defs.vh"

module omr_dma_wr_path #(
    parameter integer                DATA_W      = 512,
    parameter integer                NUM_WR      = 3,
    parameter integer                MAX_WR_OUT  = 32,
    parameter integer                AXI_WID_W   = 5,
    parameter integer                SCATTER_IDX = `OMR_DMA_WR_SCATTER,
    // Per client c at [4c +: 4]: arbitration weight (quantum = weight x one 1 KB burst)
    parameter         [NUM_WR*4-1:0] WR_WEIGHTS  = {{(NUM_WR - 2) {4'h1}}, 8'h21}
) (
    // Clock and reset
    input  wire                             clk,
    input  wire                             rst,
    // Client write requests, client c at [c*W +: W]
    input  wire [               NUM_WR-1:0] s_wr_req_valid,
    output wire [               NUM_WR-1:0] s_wr_req_ready,
    input  wire [   NUM_WR*`OMR_ADDR_W-1:0] s_wr_req_addr,
    input  wire [NUM_WR*`OMR_DMA_LEN_W-1:0] s_wr_req_len,
    input  wire [NUM_WR*`OMR_DMA_TAG_W-1:0] s_wr_req_tag,
    // Client write data
    input  wire [               NUM_WR-1:0] s_wr_data_valid,
    output wire [               NUM_WR-1:0] s_wr_data_ready,
    input  wire [        NUM_WR*DATA_W-1:0] s_wr_data_data,
    // Client write responses
    output wire [               NUM_WR-1:0] m_wr_rsp_valid,
    input  wire [               NUM_WR-1:0] m_wr_rsp_ready,
    output wire [NUM_WR*`OMR_DMA_TAG_W-1:0] m_wr_rsp_tag,
    output wire [               NUM_WR-1:0] m_wr_rsp_err,
    // Completed scatter write requests, modulo 2^16, in request order
    output wire [                     15:0] scatter_done_seq,
    // AXI4 write address channel
    output wire [            AXI_WID_W-1:0] m_axi_awid,
    output wire [          `OMR_ADDR_W-1:0] m_axi_awaddr,
    output wire [                      7:0] m_axi_awlen,
    output wire [                      2:0] m_axi_awsize,
    output wire [                      1:0] m_axi_awburst,
    output wire                             m_axi_awlock,
    output wire [                      3:0] m_axi_awcache,
    output wire [                      2:0] m_axi_awprot,
    output wire [                      3:0] m_axi_awqos,
    output wire                             m_axi_awvalid,
    input  wire                             m_axi_awready,
    // AXI4 write data channel
    output wire [               DATA_W-1:0] m_axi_wdata,
    output wire [             DATA_W/8-1:0] m_axi_wstrb,
    output wire                             m_axi_wlast,
    output wire                             m_axi_wvalid,
    input  wire                             m_axi_wready,
    // AXI4 write response channel
    input  wire [            AXI_WID_W-1:0] m_axi_bid,
    input  wire [                      1:0] m_axi_bresp,
    input  wire                             m_axi_bvalid,
    output wire                             m_axi_bready,
    // Events: write burst issued, W beat, error response, burst waiting for an AWID
    output wire                             evt_aw,
    output wire                             evt_w,
    output wire                             evt_b_err,
    output wire                             evt_id_stall
);

    localparam integer BB = DATA_W / 8;
    localparam integer LBB = $clog2(BB);
    localparam integer CLI_W = $clog2(NUM_WR);
    localparam integer ADDR_W = `OMR_ADDR_W;
    localparam integer LEN_W = `OMR_DMA_LEN_W;
    localparam integer TAG_W = `OMR_DMA_TAG_W;
    localparam integer NIN_W = LEN_W - LBB + 1;
    // Request slice: address, length, tag, then the precomputed geometry: packed beats (the DRR
    // cost), packed beats - 1, flush step, last lane, bursts
    localparam integer GEO_W = NIN_W + 1 + LBB + 3;
    localparam integer BB_M1_I = BB - 1;
    localparam [LEN_W:0] BB_M1 = BB_M1_I[LEN_W:0];
    localparam integer REQ_W = ADDR_W + LEN_W + TAG_W + GEO_W;
    localparam integer REC_DEPTH = MAX_WR_OUT;
    localparam integer REC_W = $clog2(REC_DEPTH);
    localparam integer RCNT_W = $clog2(REC_DEPTH + 1);
    localparam [RCNT_W-1:0] REC_FULL = REC_DEPTH[RCNT_W-1:0];
    localparam integer NB_W = 3;  // bursts per request: 1..5
    localparam integer COST_W = LEN_W - LBB + 1;
    localparam integer QUANTUM_W = COST_W + 4;
    localparam integer AWQ_W = ADDR_W + LEN_W + CLI_W + REC_W;
    localparam integer BEATS_W = $clog2(`OMR_AXI_MAX_BURST_BYTES / BB + 1);
    localparam integer AW_W = AXI_WID_W + ADDR_W - LBB + 8;
    localparam integer IDS_P = 1 << AXI_WID_W;
    localparam integer AWCNT_W = $clog2(MAX_WR_OUT + 1);
    localparam [2:0] AXSIZE = LBB[2:0];
    localparam integer MAX_BEATS_I = `OMR_AXI_MAX_BURST_BYTES / BB;
    localparam [QUANTUM_W-1:0] MAX_BEATS = MAX_BEATS_I[QUANTUM_W-1:0];

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (NUM_WR < 2 || SCATTER_IDX >= NUM_WR) begin : g_bad_num_wr
            omr_param_error_dma_wr_path_num_wr u_error ();
        end
        if (MAX_WR_OUT < 2 || MAX_WR_OUT > IDS_P || (MAX_WR_OUT & (MAX_WR_OUT - 1)) != 0)
        begin : g_bad_max_wr_out
            omr_param_error_dma_wr_path_max_wr_out u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Per-client request slice, record ring and response slice
    // ---------------------------------------------------------------------------------------------
    wire [          NUM_WR-1:0] q_valid;
    wire [    NUM_WR*REQ_W-1:0] q_data;
    wire [          NUM_WR-1:0] cand_req;
    wire [   NUM_WR*COST_W-1:0] cand_cost;
    wire [NUM_WR*QUANTUM_W-1:0] quantum;
    wire [    NUM_WR*REC_W-1:0] rec_tail;
    wire [          NUM_WR-1:0] grant;
    wire                        grant_valid;
    wire [           CLI_W-1:0] grant_idx;
    wire                        dp_ready;
    wire                        awq_ready;
    // The data path and the AW FIFO are shared: while either is busy the grant waits (accept
    // low) and every client keeps requesting, so the deficits built up over rounds survive
    wire                        take = grant_valid && dp_ready && awq_ready;

    // B response after lookup (B1): client, record, error
    reg                         b_valid_reg;
    reg  [       AXI_WID_W-1:0] b_id_reg;
    reg                         b_err_reg;
    wire [           CLI_W-1:0] b_client;
    wire [           REC_W-1:0] b_rec;
    wire [          NUM_WR-1:0] retire;

    genvar c;
    genvar e;
    generate
        for (c = 0; c < NUM_WR; c = c + 1) begin : g_client
            localparam [QUANTUM_W-1:0] QUANTUM =
                {{(QUANTUM_W - 4) {1'b0}}, WR_WEIGHTS[c*4+:4]} * MAX_BEATS;

            // Request geometry, computed on the way into the slice: packed beats n_in, raw
            // beats n_raw (n_in, or n_in + 1 when the bytes spill into one more memory beat:
            // a flush step), last lane, and the 1 KB-aligned blocks (bursts) it touches
            wire [ADDR_W-1:0] in_addr = s_wr_req_addr[c*ADDR_W+:ADDR_W];
            wire [ LEN_W-1:0] in_len = s_wr_req_len[c*LEN_W+:LEN_W];
            wire [ LEN_W-1:0] in_len_m1 = in_len - 1'b1;
            wire [   LBB-1:0] in_off = in_addr[LBB-1:0];
            wire [   LEN_W:0] span_m1 = {1'b0, in_len_m1} + {{(LEN_W + 1 - LBB) {1'b0}}, in_off};
            wire [ NIN_W-1:0] in_nin_m1 = {1'b0, in_len_m1[LEN_W-1:LBB]};
            wire [   LEN_W:0] len_round = {1'b0, in_len} + BB_M1;
            wire [ NIN_W-1:0] in_nin = len_round[LEN_W:LBB];
            wire [   LBB-1:0] len_round_unused = len_round[LBB-1:0];
            wire              in_flush = (span_m1[LEN_W:LBB] != in_nin_m1);
            wire [   LEN_W:0] blk_span = {1'b0, in_len_m1} + {{(LEN_W - 9) {1'b0}}, in_addr[9:0]};
            wire [  NB_W-1:0] in_nbursts = blk_span[LEN_W-1-:NB_W] + 1'b1;
            wire [      10:0] blk_span_unused = {blk_span[LEN_W], blk_span[9:0]};

            // One-entry request register: s_ready is the register's empty flag, so one client
            // enters a request at most every two cycles (one request per cycle across clients)
            reg               q_valid_reg;
            reg  [ REQ_W-1:0] q_data_reg;

            wire              q_load = s_wr_req_valid[c] && !q_valid_reg;

            always @(posedge clk) begin
                if (rst) begin
                    q_valid_reg <= 1'b0;
                end else if (q_load) begin
                    q_valid_reg <= 1'b1;
                end else if (take && grant[c]) begin
                    q_valid_reg <= 1'b0;
                end
            end

            always @(posedge clk) begin
                if (q_load) begin
                    q_data_reg <= {
                        in_addr,
                        in_len,
                        s_wr_req_tag[c*TAG_W+:TAG_W],
                        in_nin,
                        in_flush,
                        span_m1[LBB-1:0],
                        in_nbursts
                    };
                end
            end

            assign s_wr_req_ready[c]      = !q_valid_reg;
            assign q_valid[c]             = q_valid_reg;
            assign q_data[c*REQ_W+:REQ_W] = q_data_reg;

            wire [          TAG_W-1:0] q_tag = q_data[c*REQ_W+GEO_W+:TAG_W];
            wire [          NIN_W-1:0] q_nin = q_data[c*REQ_W+GEO_W-1-:NIN_W];
            wire [           NB_W-1:0] nbursts = q_data[c*REQ_W+:NB_W];

            // Record ring
            reg  [         RCNT_W-1:0] count_reg;
            reg  [          REC_W-1:0] head_reg;
            reg  [          REC_W-1:0] tail_reg;
            wire                       granted = take && grant[c];
            wire [ REC_DEPTH*NB_W-1:0] pend_flat;
            wire [REC_DEPTH*TAG_W-1:0] tag_flat;
            wire [      REC_DEPTH-1:0] err_flat;

            // DRR cost: packed beats
            assign cand_cost[c*COST_W+:COST_W]     = q_nin;
            assign cand_req[c]                     = q_valid[c] && (count_reg != REC_FULL);
            assign quantum[c*QUANTUM_W+:QUANTUM_W] = QUANTUM;
            assign rec_tail[c*REC_W+:REC_W]        = tail_reg;

            for (e = 0; e < REC_DEPTH; e = e + 1) begin : g_rec
                reg  [ NB_W-1:0] pend_reg;
                reg  [TAG_W-1:0] tag_reg;
                reg              err_reg;
                wire             alloc = granted && (tail_reg == e);
                wire             b_hit = b_valid_reg && (b_client == c) && (b_rec == e);

                // Allocation writes a free record; B updates a record in use: never both
                always @(posedge clk) begin
                    if (alloc) begin
                        pend_reg <= nbursts;
                        tag_reg  <= q_tag;
                        err_reg  <= 1'b0;
                    end else if (b_hit) begin
                        pend_reg <= pend_reg - 1'b1;
                        err_reg  <= err_reg || b_err_reg;
                    end
                end

                assign pend_flat[e*NB_W+:NB_W]  = pend_reg;
                assign tag_flat[e*TAG_W+:TAG_W] = tag_reg;
                assign err_flat[e]              = err_reg;
            end

            // Retire the oldest record once every burst has its response
            wire rsp_ready;
            wire head_done = (count_reg != {RCNT_W{1'b0}}) &&
                (pend_flat[head_reg*NB_W+:NB_W] == {NB_W{1'b0}});

            assign retire[c] = head_done && rsp_ready;

            always @(posedge clk) begin
                if (rst) begin
                    count_reg <= {RCNT_W{1'b0}};
                    head_reg  <= {REC_W{1'b0}};
                    tail_reg  <= {REC_W{1'b0}};
                end else begin
                    count_reg <= count_reg + {{(RCNT_W - 1) {1'b0}}, granted} -
                        {{(RCNT_W - 1) {1'b0}}, retire[c]};
                    if (granted) begin
                        tail_reg <= tail_reg + 1'b1;
                    end
                    if (retire[c]) begin
                        head_reg <= head_reg + 1'b1;
                    end
                end
            end

            // One-entry response register, its ready its empty flag: one response per two
            // cycles per client
            reg           rsp_valid_reg;
            reg [TAG_W:0] rsp_data;

            always @(posedge clk) begin
                if (rst) begin
                    rsp_valid_reg <= 1'b0;
                end else if (head_done && rsp_ready) begin
                    rsp_valid_reg <= 1'b1;
                end else if (m_wr_rsp_ready[c]) begin
                    rsp_valid_reg <= 1'b0;
                end
            end

            always @(posedge clk) begin
                if (head_done && rsp_ready) begin
                    rsp_data <= {tag_flat[head_reg*TAG_W+:TAG_W], err_flat[head_reg]};
                end
            end

            assign rsp_ready                    = !rsp_valid_reg;
            assign m_wr_rsp_valid[c]            = rsp_valid_reg;

            assign m_wr_rsp_tag[c*TAG_W+:TAG_W] = rsp_data[TAG_W:1];
            assign m_wr_rsp_err[c]              = rsp_data[0];
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Request arbitration: weighted deficit round-robin, cost in packed beats
    // ---------------------------------------------------------------------------------------------
    omr_arb_drr #(
        .N        (NUM_WR),
        .QUANTUM_W(QUANTUM_W),
        .COST_W   (COST_W)
    ) u_arb (
        .clk        (clk),
        .rst        (rst),
        .req        (cand_req),
        .cost       (cand_cost),
        .quantum    (quantum),
        .accept     (take),
        .grant      (grant),
        .grant_valid(grant_valid),
        .grant_idx  (grant_idx)
    );

    wire [     REQ_W-1:0] sel_req = q_data[grant_idx*REQ_W+:REQ_W];
    wire [    ADDR_W-1:0] sel_addr = sel_req[REQ_W-1-:ADDR_W];
    wire [     LEN_W-1:0] sel_len = sel_req[TAG_W+GEO_W+:LEN_W];
    wire [     NIN_W-1:0] sel_nin = sel_req[GEO_W-1-:NIN_W];
    // n_in - 1 from n_in (n_in >= 1): one small decrement after the select instead of a copy
    // in every client's request register
    wire [     NIN_W-1:0] sel_nin_m1 = sel_nin - 1'b1;
    wire                  sel_flush = sel_req[LBB+NB_W];
    wire [       LBB-1:0] sel_last_lane = sel_req[NB_W+:LBB];
    wire [     REC_W-1:0] sel_rec = rec_tail[grant_idx*REC_W+:REC_W];
    // The tag and the burst count stay in the record; the cost only serves the arbiter
    wire [TAG_W+NB_W-1:0] sel_unused = {sel_req[GEO_W+:TAG_W], sel_req[NB_W-1:0]};

    // ---------------------------------------------------------------------------------------------
    // Data path
    // ---------------------------------------------------------------------------------------------
    wire                  w_valid;
    wire                  w_ready;
    reg  [   AWCNT_W-1:0] aw_ahead_reg;
    reg                   w_early_reg;
    wire                  w_allowed;

    omr_dma_wr_realign #(
        .DATA_W(DATA_W),
        .NUM_WR(NUM_WR)
    ) u_realign (
        .clk            (clk),
        .rst            (rst),
        .s_req_valid    (take),
        .s_req_ready    (dp_ready),
        .s_req_client   (grant_idx),
        .s_req_addr_lo  (sel_addr[9:0]),
        .s_req_nin_m1   (sel_nin_m1),
        .s_req_flush    (sel_flush),
        .s_req_last_lane(sel_last_lane),
        .s_wr_data_valid(s_wr_data_valid),
        .s_wr_data_ready(s_wr_data_ready),
        .s_wr_data_data (s_wr_data_data),
        .m_valid        (w_valid),
        .m_ready        (w_ready),
        .m_data         (m_axi_wdata),
        .m_strb         (m_axi_wstrb),
        .m_last         (m_axi_wlast)
    );

    // W follows AW in burst order, but WVALID never waits for AWREADY (AXI4 handshake
    // dependencies). aw_ahead_reg counts accepted AWs whose wlast has not gone. With none, the
    // burst presented on AW is the next W burst, so its data may go while AWVALID is high.
    // w_early_reg: that burst's wlast went before its AW was accepted; W then waits for the AW
    // handshake. w_allowed never falls while WVALID waits: AWVALID holds until accepted, and
    // the count falls only on a wlast handshake.
    assign w_allowed    = !w_early_reg && ((aw_ahead_reg != {AWCNT_W{1'b0}}) || m_axi_awvalid);
    assign m_axi_wvalid = w_valid && w_allowed;
    assign w_ready      = m_axi_wready && w_allowed;

    wire aw_hs = m_axi_awvalid && m_axi_awready;
    wire wlast_hs = m_axi_wvalid && m_axi_wready && m_axi_wlast;
    wire aw_none = (aw_ahead_reg == {AWCNT_W{1'b0}});
    wire w_goes_early = wlast_hs && aw_none && !aw_hs;

    always @(posedge clk) begin
        if (rst) begin
            aw_ahead_reg <= {AWCNT_W{1'b0}};
        end else if (!w_early_reg && !w_goes_early) begin
            aw_ahead_reg <= aw_ahead_reg + {{(AWCNT_W - 1) {1'b0}}, aw_hs} -
                {{(AWCNT_W - 1) {1'b0}}, wlast_hs};
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            w_early_reg <= 1'b0;
        end else if (w_early_reg) begin
            w_early_reg <= !aw_hs;
        end else begin
            w_early_reg <= w_goes_early;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // AW side: request FIFO, 1 KB splitter, AWID allocation, burst table
    // ---------------------------------------------------------------------------------------------
    wire                 awq_valid;
    wire [    AWQ_W-1:0] awq_data;
    wire                 split_ready;
    wire [$clog2(5)-1:0] awq_level_unused;

    omr_fifo_sync #(
        .WIDTH(AWQ_W),
        .DEPTH(4)
    ) u_awq (
        .clk    (clk),
        .rst    (rst),
        .s_valid(take),
        .s_ready(awq_ready),
        .s_data ({sel_addr, sel_len, grant_idx, sel_rec}),
        .m_valid(awq_valid),
        .m_ready(split_ready),
        .m_data (awq_data),
        .level  (awq_level_unused)
    );

    wire                   bs_valid;
    wire                   bs_ready;
    wire [     ADDR_W-1:0] bs_addr;
    wire [    BEATS_W-1:0] bs_beats;
    wire                   bs_last_unused;
    wire [CLI_W+REC_W-1:0] bs_user;
    wire                   id_valid;
    wire [  AXI_WID_W-1:0] id_next;
    wire                   aw_ready;

    omr_dma_burst_split #(
        .DATA_W     (DATA_W),
        .BOUND_BYTES(`OMR_AXI_MAX_BURST_BYTES),
        .LEN_W      (LEN_W),
        .USER_W     (CLI_W + REC_W)
    ) u_split (
        .clk    (clk),
        .rst    (rst),
        .s_valid(awq_valid),
        .s_ready(split_ready),
        .s_addr (awq_data[AWQ_W-1-:ADDR_W]),
        .s_len  (awq_data[CLI_W+REC_W+:LEN_W]),
        .s_user (awq_data[CLI_W+REC_W-1:0]),
        .m_valid(bs_valid),
        .m_ready(bs_ready),
        .m_addr (bs_addr),
        .m_beats(bs_beats),
        .m_last (bs_last_unused),
        .m_user (bs_user)
    );

    wire           aw_issue = bs_valid && id_valid && aw_ready;
    wire [LBB-1:0] bs_addr_lo_unused = bs_addr[LBB-1:0];

    assign bs_ready = aw_issue;

    omr_dma_id_pool #(
        .NUM_IDS(MAX_WR_OUT),
        .ID_W   (AXI_WID_W)
    ) u_ids (
        .clk    (clk),
        .rst    (rst),
        .m_valid(id_valid),
        .m_ready(aw_issue),
        .m_id   (id_next),
        .s_valid(b_valid_reg),
        .s_id   (b_id_reg)
    );

    // Burst table: client and record of each AWID; written only while the AWID is free
    wire [IDS_P*(CLI_W+REC_W)-1:0] burst_flat;

    generate
        for (e = 0; e < IDS_P; e = e + 1) begin : g_burst
            if (e < MAX_WR_OUT) begin : g_used
                reg [CLI_W+REC_W-1:0] user_reg;

                always @(posedge clk) begin
                    if (aw_issue && (id_next == e)) begin
                        user_reg <= bs_user;
                    end
                end

                assign burst_flat[e*(CLI_W+REC_W)+:CLI_W+REC_W] = user_reg;
            end else begin : g_unused
                assign burst_flat[e*(CLI_W+REC_W)+:CLI_W+REC_W] = {(CLI_W + REC_W) {1'b0}};
            end
        end
    endgenerate

    reg  [AW_W-1:0] aw_data;
    wire [     7:0] aw_len = {{(8 - BEATS_W) {1'b0}}, bs_beats - 1'b1};

    // One-entry AW register, its ready its empty flag (no path from m_axi_awready): one burst
    // at most every two cycles
    reg             aw_valid_reg;

    always @(posedge clk) begin
        if (rst) begin
            aw_valid_reg <= 1'b0;
        end else if (aw_issue) begin
            aw_valid_reg <= 1'b1;
        end else if (m_axi_awready) begin
            aw_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (aw_issue) begin
            aw_data <= {id_next, bs_addr[ADDR_W-1:LBB], aw_len};
        end
    end

    assign aw_ready      = !aw_valid_reg;
    assign m_axi_awvalid = aw_valid_reg;

    assign m_axi_awid    = aw_data[AW_W-1-:AXI_WID_W];
    assign m_axi_awaddr  = {aw_data[8+:ADDR_W-LBB], {LBB{1'b0}}};
    assign m_axi_awlen   = aw_data[7:0];
    assign m_axi_awsize  = AXSIZE;
    assign m_axi_awburst = `OMR_AXI_BURST_INCR;
    assign m_axi_awlock  = 1'b0;
    assign m_axi_awcache = 4'b0011;
    assign m_axi_awprot  = 3'b000;
    assign m_axi_awqos   = 4'b0000;

    // ---------------------------------------------------------------------------------------------
    // B channel: always ready; registered, then the record of the burst is updated (B1)
    // ---------------------------------------------------------------------------------------------
    assign m_axi_bready  = 1'b1;

    wire bresp_lo_unused = m_axi_bresp[0];

    always @(posedge clk) begin
        if (rst) begin
            b_valid_reg <= 1'b0;
        end else begin
            b_valid_reg <= m_axi_bvalid;
        end
    end

    always @(posedge clk) begin
        if (m_axi_bvalid) begin
            b_id_reg  <= m_axi_bid;
            b_err_reg <= m_axi_bresp[1];
        end
    end

    wire [CLI_W+REC_W-1:0] b_user = burst_flat[b_id_reg*(CLI_W+REC_W)+:CLI_W+REC_W];

    assign b_client = b_user[CLI_W+REC_W-1-:CLI_W];
    assign b_rec    = b_user[REC_W-1:0];

    // ---------------------------------------------------------------------------------------------
    // Scatter completion count and events
    // ---------------------------------------------------------------------------------------------
    reg [15:0] scatter_done_reg;

    always @(posedge clk) begin
        if (rst) begin
            scatter_done_reg <= 16'd0;
        end else if (retire[SCATTER_IDX]) begin
            scatter_done_reg <= scatter_done_reg + 16'd1;
        end
    end

    assign scatter_done_seq = scatter_done_reg;
    assign evt_aw           = aw_hs;
    assign evt_w            = m_axi_wvalid && m_axi_wready;
    assign evt_b_err        = b_valid_reg && b_err_reg;
    assign evt_id_stall     = bs_valid && !id_valid;

endmodule

`default_nettype wire
