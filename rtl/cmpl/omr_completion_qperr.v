// omr_completion_qperr: QP error path of the completion unit. Merges the QP error reports of
// NUM_SRC - 1 units (round robin, one report per cycle) and opens one flush episode per errored
// QP: the first report of a QP without an open episode sets the QP's error state (one posted
// write of context word 0 with the context cache's set-bits operation, so a concurrent firmware
// write of the word is never lost), then queues one asynchronous event (code QP error, the QPN,
// the cause) and one flush (QPN, cause) to the requester ACK handling. Later reports of a QP
// with an open episode are absorbed, except a WR_FLUSH report (work posted to an errored QP),
// which queues a flush with that status only. The context cache's reports (its QP's line is
// lost: the cache's error line) skip the merge: each takes its own register and queues one event
// with code QP context lost, nothing else, and never waits for the cache or the ACK handling.
// Episodes are held in an EPI_ENTRIES table (flops, oldest replaced); one closes when its QP is
// configured again (s_qpcfg) or its entry is replaced: a report after that opens a new episode
// (the flush completes from the QP's send position, so nothing is completed twice).
// Ordering: the event and the flush are queued only after the context cache accepted the state
// write, so every later context read of the QP (the flush included) sees the error state.
// Pipeline: E1 (merged report, episode table compare, forwarding from E2) -> E2 (decision;
// context write, then event and flush push). Latency from a report to the flush: three cycles
// plus the context cache's acceptance. Handshakes: valid/ready; s_qperr_ready is the
// round-robin grant while E1 is free (the context cache's: its register free); m_flush is a FIFO
// head.
`default_nettype none
`include "omr_defs.vh"

module omr_completion_qperr #(
    parameter NUM_SRC     = `OMR_QPERR_NUM_SRC,
    parameter QPN_W       = 14,
    parameter EPI_ENTRIES = 8,
    parameter FLUSH_DEPTH = 4
) (
    // Clock and reset
    input  wire                          clk,
    input  wire                          rst,
    // QP error reports, source i at bits [i*W +: W] (order of OMR_QPERR_*)
    input  wire [           NUM_SRC-1:0] s_qperr_valid,
    output wire [           NUM_SRC-1:0] s_qperr_ready,
    input  wire [     NUM_SRC*QPN_W-1:0] s_qperr_qpn,
    input  wire [NUM_SRC*`OMR_CQS_W-1:0] s_qperr_status,
    // QP configured again by firmware (closes its episode)
    input  wire                          s_qpcfg_valid,
    input  wire [             QPN_W-1:0] s_qpcfg_qpn,
    // Context cache client port (posted writes only)
    output wire                          m_ctx_req_valid,
    input  wire                          m_ctx_req_ready,
    output wire [             QPN_W-1:0] m_ctx_req_qpn,
    output wire                          m_ctx_req_write,
    output wire [     `OMR_CTX_OP_W-1:0] m_ctx_req_op,
    output wire [    `OMR_CTX_WORDS-1:0] m_ctx_req_wmask,
    output wire [        `OMR_CTX_W-1:0] m_ctx_req_wdata,
    output wire [    `OMR_CTX_TAG_W-1:0] m_ctx_req_tag,
    // Asynchronous event of a new episode (QPN, cause)
    output wire                          m_evt_valid,
    input  wire                          m_evt_ready,
    output wire [                  15:0] m_evt_qpn,
    output wire [        `OMR_CQS_W-1:0] m_evt_cause,
    output wire [                   7:0] m_evt_code,
    // Flush requests to the requester ACK handling
    output wire                          m_flush_valid,
    input  wire                          m_flush_ready,
    output wire [             QPN_W-1:0] m_flush_qpn,
    output wire [        `OMR_CQS_W-1:0] m_flush_status,
    // Events: a report absorbed by an open episode
    output wire                          evt_absorbed
);

    localparam SRC_W = $clog2(NUM_SRC);
    localparam EPI_W = $clog2(EPI_ENTRIES);
    localparam STS_W = `OMR_CQS_W;
    localparam [STS_W-1:0] STS_FLUSH = `OMR_CQS_WR_FLUSH_ERR;
    localparam FL_W = QPN_W + STS_W;
    localparam integer LAST_EPI = EPI_ENTRIES - 1;
    localparam [EPI_W-1:0] EPI_LAST = LAST_EPI[EPI_W-1:0];
    localparam [`OMR_CTX_TAG_W-1:0] WR_TAG = 0;
    localparam integer SRC_CTX_I = `OMR_QPERR_CTX;
    localparam [SRC_W-1:0] SRC_CTX = SRC_CTX_I[SRC_W-1:0];
    localparam [7:0] CODE_QP_ERR = `OMR_AEQ_QP_ERR;
    localparam [7:0] CODE_CTX_LOST = `OMR_AEQ_QP_CTX_LOST;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((NUM_SRC < 2) || (NUM_SRC > 8)) begin : g_bad_num_src
            omr_param_error_completion_qperr_num_src u_error ();
        end
        if ((QPN_W < 1) || (QPN_W > 16)) begin : g_bad_qpn_w
            omr_param_error_completion_qperr_qpn_w u_error ();
        end
        if ((EPI_ENTRIES < 2) || ((EPI_ENTRIES & (EPI_ENTRIES - 1)) != 0)) begin : g_bad_epi
            omr_param_error_completion_qperr_epi_entries u_error ();
        end
        if (FLUSH_DEPTH < 2) begin : g_bad_flush_depth
            omr_param_error_completion_qperr_flush_depth u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Merge: round robin over the sources into E1
    // ---------------------------------------------------------------------------------------------
    reg                e1_valid_reg;
    reg  [  QPN_W-1:0] e1_qpn_reg;
    reg  [  STS_W-1:0] e1_status_reg;
    wire               e1_move;
    wire [NUM_SRC-1:0] grant;
    wire               grant_valid;
    wire [  SRC_W-1:0] grant_idx;
    wire               e1_free = !e1_valid_reg || e1_move;
    wire               take = grant_valid && e1_free;
    // The context cache's reports do not enter the merge (their own register, below)
    wire [NUM_SRC-1:0] merge_req = s_qperr_valid & ~({{(NUM_SRC - 1) {1'b0}}, 1'b1} << SRC_CTX);
    wire               cx_ready;

    omr_arb_rr #(
        .N(NUM_SRC)
    ) u_arb (
        .clk        (clk),
        .rst        (rst),
        .req        (merge_req),
        .accept     (take),
        .grant      (grant),
        .grant_valid(grant_valid),
        .grant_idx  (grant_idx)
    );

    assign s_qperr_ready = (e1_free ? grant : {NUM_SRC{1'b0}}) |
        ({{(NUM_SRC - 1) {1'b0}}, cx_ready && s_qperr_valid[SRC_CTX_I]} << SRC_CTX);

    always @(posedge clk) begin
        if (rst) begin
            e1_valid_reg <= 1'b0;
        end else if (e1_free) begin
            e1_valid_reg <= grant_valid;
        end
    end

    always @(posedge clk) begin
        if (take) begin
            e1_qpn_reg    <= s_qperr_qpn[grant_idx*QPN_W+:QPN_W];
            e1_status_reg <= s_qperr_status[grant_idx*STS_W+:STS_W];
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Episode table and E1 decision
    // ---------------------------------------------------------------------------------------------
    reg     [EPI_ENTRIES-1:0] epi_valid_reg;
    reg     [EPI_ENTRIES-1:0] epi_valid_next;
    reg     [      QPN_W-1:0] epi_qpn_reg    [0:EPI_ENTRIES-1];
    reg     [      EPI_W-1:0] epi_wr_reg;
    reg     [EPI_ENTRIES-1:0] epi_hit;
    reg     [EPI_ENTRIES-1:0] epi_cfg_hit;
    reg                       e2_valid_reg;
    reg                       e2_open_reg;
    reg                       e2_flush_reg;
    reg                       e2_evt_reg;
    reg     [      QPN_W-1:0] e2_qpn_reg;
    reg     [      STS_W-1:0] e2_status_reg;
    wire                      e2_pop;
    integer                   i;

    always @* begin
        for (i = 0; i < EPI_ENTRIES; i = i + 1) begin
            epi_hit[i]     = epi_valid_reg[i] && (epi_qpn_reg[i] == e1_qpn_reg);
            epi_cfg_hit[i] = epi_valid_reg[i] && (epi_qpn_reg[i] == s_qpcfg_qpn);
        end
    end

    // E2 opening an episode of the same QP is not in the table yet: forward it
    wire e1_fwd = e2_valid_reg && e2_open_reg && (e2_qpn_reg == e1_qpn_reg);
    wire e1_in_episode = (|epi_hit) || e1_fwd;
    wire e1_open = !e1_in_episode;
    wire e1_flush = e1_open || (e1_status_reg == STS_FLUSH);
    wire e1_evt = e1_open;
    wire e1_keep = e1_flush || e1_evt;

    assign e1_move = !e2_valid_reg || e2_pop;

    // A new episode takes the entry at the write pointer (the oldest); a QP configured again
    // closes its entry. An insert in the same cycle wins over a close of its own entry.
    always @* begin
        epi_valid_next = epi_valid_reg;
        if (s_qpcfg_valid) begin
            epi_valid_next = epi_valid_reg & ~epi_cfg_hit;
        end
        if (e2_pop && e2_open_reg) begin
            epi_valid_next[epi_wr_reg] = 1'b1;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            epi_valid_reg <= {EPI_ENTRIES{1'b0}};
            epi_wr_reg    <= {EPI_W{1'b0}};
        end else begin
            epi_valid_reg <= epi_valid_next;
            if (e2_pop && e2_open_reg) begin
                epi_wr_reg <= (epi_wr_reg == EPI_LAST) ? {EPI_W{1'b0}} : epi_wr_reg + 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (e2_pop && e2_open_reg) begin
            epi_qpn_reg[epi_wr_reg] <= e2_qpn_reg;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // E2: state write, then event and flush
    // ---------------------------------------------------------------------------------------------
    reg  ctx_done_reg;  // the state write of the E2 report was accepted in an earlier cycle
    wire evt_s_ready;
    wire flush_s_ready;
    wire ctx_take = m_ctx_req_valid && m_ctx_req_ready;
    wire ctx_finished = !e2_open_reg || ctx_done_reg || ctx_take;
    wire evt_room = !e2_evt_reg || evt_s_ready;
    wire flush_room = !e2_flush_reg || flush_s_ready;

    assign e2_pop = e2_valid_reg && ctx_finished && evt_room && flush_room;

    always @(posedge clk) begin
        if (rst) begin
            e2_valid_reg <= 1'b0;
            ctx_done_reg <= 1'b0;
        end else begin
            if (e1_move) begin
                e2_valid_reg <= e1_valid_reg && e1_keep;
            end
            if (e2_pop) begin
                ctx_done_reg <= 1'b0;
            end else if (ctx_take) begin
                ctx_done_reg <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (e1_move && e1_valid_reg) begin
            e2_open_reg   <= e1_open;
            e2_flush_reg  <= e1_flush;
            e2_evt_reg    <= e1_evt;
            e2_qpn_reg    <= e1_qpn_reg;
            e2_status_reg <= e1_status_reg;
        end
    end

    assign evt_absorbed = e1_move && e1_valid_reg && !e1_keep;

    // Word 0 with the error state in the state field: ORed into the field, it gives the error
    // state from reset, init and ready-to-send
    wire [`OMR_CTX_W-1:0] state_line = {{(`OMR_CTX_W - `OMR_QPS_W) {1'b0}}, `OMR_QPS_ERROR} <<
        `OMR_CTX_STATE_LSB;

    assign m_ctx_req_valid = e2_valid_reg && e2_open_reg && !ctx_done_reg;
    assign m_ctx_req_qpn   = e2_qpn_reg;
    assign m_ctx_req_write = 1'b1;
    assign m_ctx_req_op    = `OMR_CTX_OP_SET;
    assign m_ctx_req_wmask = {{(`OMR_CTX_WORDS - 1) {1'b0}}, 1'b1} << `OMR_CTXW_CFG;
    assign m_ctx_req_wdata = state_line;
    assign m_ctx_req_tag   = WR_TAG;

    // ---------------------------------------------------------------------------------------------
    // Event register and flush queue
    // ---------------------------------------------------------------------------------------------
    // A context cache report (its QP's line is lost) takes one register and queues one event
    // with code QP context lost, nothing else: the QP's line is the cache's error line (the
    // error state, sq_done = sq_pi = 0), so a state write would be dropped and a flush would
    // complete nothing. It never waits for the context cache or the ACK handling, which closes
    // no cycle with the cache's fills (their reports wait here) and the QP error path's state
    // write and flush. E2's event goes first.
    reg              cx_valid_reg;
    reg  [QPN_W-1:0] cx_qpn_reg;
    reg  [STS_W-1:0] cx_status_reg;
    reg              evt_valid_reg;
    reg  [QPN_W-1:0] evt_qpn_reg;
    reg  [STS_W-1:0] evt_cause_reg;
    reg              evt_lost_reg;
    wire             e2_evt_push = e2_pop && e2_evt_reg;
    wire             cx_move = cx_valid_reg && evt_s_ready && !e2_evt_push;
    wire             cx_take = s_qperr_valid[SRC_CTX_I] && cx_ready;

    assign evt_s_ready = !evt_valid_reg || m_evt_ready;
    assign cx_ready    = !cx_valid_reg || cx_move;

    always @(posedge clk) begin
        if (rst) begin
            cx_valid_reg <= 1'b0;
        end else if (cx_ready) begin
            cx_valid_reg <= s_qperr_valid[SRC_CTX_I];
        end
    end

    always @(posedge clk) begin
        if (cx_take) begin
            cx_qpn_reg    <= s_qperr_qpn[SRC_CTX_I*QPN_W+:QPN_W];
            cx_status_reg <= s_qperr_status[SRC_CTX_I*STS_W+:STS_W];
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            evt_valid_reg <= 1'b0;
        end else if (evt_s_ready) begin
            evt_valid_reg <= e2_evt_push || cx_move;
        end
    end

    always @(posedge clk) begin
        if (e2_evt_push && evt_s_ready) begin
            evt_qpn_reg   <= e2_qpn_reg;
            evt_cause_reg <= e2_status_reg;
            evt_lost_reg  <= 1'b0;
        end else if (cx_move) begin
            evt_qpn_reg   <= cx_qpn_reg;
            evt_cause_reg <= cx_status_reg;
            evt_lost_reg  <= 1'b1;
        end
    end

    assign m_evt_valid = evt_valid_reg;
    assign m_evt_qpn   = {{(16 - QPN_W) {1'b0}}, evt_qpn_reg};
    assign m_evt_cause = evt_cause_reg;
    assign m_evt_code  = evt_lost_reg ? CODE_CTX_LOST : CODE_QP_ERR;

    wire [                 FL_W-1:0] flush_m_data;
    wire [$clog2(FLUSH_DEPTH+1)-1:0] flush_level;

    omr_fifo_sync #(
        .WIDTH(FL_W),
        .DEPTH(FLUSH_DEPTH)
    ) u_flush_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(e2_pop && e2_flush_reg),
        .s_ready(flush_s_ready),
        .s_data ({e2_qpn_reg, e2_status_reg}),
        .m_valid(m_flush_valid),
        .m_ready(m_flush_ready),
        .m_data (flush_m_data),
        .level  (flush_level)
    );

    assign m_flush_qpn    = flush_m_data[STS_W+:QPN_W];
    assign m_flush_status = flush_m_data[STS_W-1:0];

    // The queue level is observed by the bound checker only
    wire unused_flush_level = ^flush_level;

endmodule

`default_nettype wire
