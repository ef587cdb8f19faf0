// omr_completion_qperr: QP error path of the completion unit. Merges the QP error reports of
// NUM_SRC - 1 units (round robin, one report per cycle) and opens one flush episode per errored
// QP: the first report of a QP without an open episode sets the QP's error state (one posted
// set-bits write of context word 0, so a concurrent firmware write of the word is never lost),
// then queues one asynchronous event (code QP error, the QPN, the cause) and one flush (QPN,
// cause) to the requester ACK handling. Later reports of a QP with an open episode are
// absorbed, except a WR_FLUSH report, which queues a flush with that status only. The context
// cache's reports (the QP's line is lost) skip the merge: each takes its own register and
// queues one event with code QP context lost, and never waits for the cache or the ACK handling.
// Episodes: an EPI_ENTRIES table (flops, oldest replaced); one closes at a QP notice of its QP
// (s_qpcfg, any state) or when its entry is replaced. A notice whose state is reset or init,
// served the cycle after it is taken, ends the QP's reports held in E1, in E2 (a state write
// already raised completes; no event, flush or episode follows) and offered by a source then
// (dropped when taken), and its queued flushes but the one presented.
// Ordering: the event and the flush are queued only after the context cache accepted the state
// write, so every later context read of the QP (the flush included) sees the error state.
// Pipeline: E1 (merged report, episode table compare, E2 forward) -> E2 (decision; context
// write, then event and flush push): three cycles to the flush plus the cache's acceptance.
// Handshakes: valid/ready; s_qperr_ready is the round-robin grant while E1 is free (the context
// cache's: its register free); m_flush is the flush queue's head.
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
    // QP notice (observed: one per notice taken; closes the QP's episode, and a state other
    // than ready-to-send ends the QP's reports and flushes held here)
    input  wire                          s_qpcfg_valid,
    input  wire [             QPN_W-1:0] s_qpcfg_qpn,
    input  wire [        `OMR_QPS_W-1:0] s_qpcfg_state,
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
    // Events: a report absorbed by an open episode; a report or flush ended by a QP notice
    output wire                          evt_absorbed,
    output wire                          evt_ended
);

    localparam SRC_W = $clog2(NUM_SRC);
    localparam EPI_W = $clog2(EPI_ENTRIES);
    localparam STS_W = `OMR_CQS_W;
    localparam [STS_W-1:0] STS_FLUSH = `OMR_CQS_WR_FLUSH_ERR;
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
        if ((FLUSH_DEPTH < 2) || (FLUSH_DEPTH > 16)) begin : g_bad_flush_depth
            omr_param_error_completion_qperr_flush_depth u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // QP notice register: served in the cycle after the notice is taken. ntc_end: the reset or
    // init state (ends the QP's reports and flushes); ntc_seen: any notice (closes the
    // QP's episode); ntc_qpn: the notice's QPN in both cases. Every compare below is of
    // registers, or of a source's report, into registers: none is on the path of s_qperr_ready.
    // ---------------------------------------------------------------------------------------------
    wire             ntc_end;
    wire [QPN_W-1:0] ntc_qpn;
    reg              ntc_seen_reg;

    omr_qp_notice #(
        .QPN_W(QPN_W)
    ) u_notice (
        .clk      (clk),
        .rst      (rst),
        .s_valid  (s_qpcfg_valid),
        .s_qpn    (s_qpcfg_qpn),
        .s_state  (s_qpcfg_state),
        .end_valid(ntc_end),
        .end_qpn  (ntc_qpn)
    );

    always @(posedge clk) begin
        if (rst) begin
            ntc_seen_reg <= 1'b0;
        end else begin
            ntc_seen_reg <= s_qpcfg_valid;
        end
    end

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

    // A report a source offers when a notice of its QP is served was raised before the notice
    // and stays offered until taken (valid/ready): it is marked ended then, and dropped when
    // taken. Reports raised later are the source's own to end.
    reg     [NUM_SRC-1:0] src_end_reg;
    reg     [NUM_SRC-1:0] src_hit;
    wire    [NUM_SRC-1:0] src_ended = src_end_reg | src_hit;
    wire                  grant_ended = ((grant & src_ended) != {NUM_SRC{1'b0}});
    wire                  take_ended = take && grant_ended;
    integer               j;

    always @* begin
        for (j = 0; j < NUM_SRC; j = j + 1) begin
            src_hit[j] = ntc_end && merge_req[j] && (s_qperr_qpn[j*QPN_W+:QPN_W] == ntc_qpn);
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            src_end_reg <= {NUM_SRC{1'b0}};
        end else begin
            src_end_reg <= src_ended & merge_req & ~(take ? grant : {NUM_SRC{1'b0}});
        end
    end

    // E1's report ended by the notice served now: dropped where it is, or on its move to E2
    wire e1_end_now = ntc_end && e1_valid_reg && (e1_qpn_reg == ntc_qpn);

    always @(posedge clk) begin
        if (rst) begin
            e1_valid_reg <= 1'b0;
        end else if (e1_free) begin
            e1_valid_reg <= grant_valid && !grant_ended;
        end else if (e1_end_now) begin
            e1_valid_reg <= 1'b0;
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
    reg                       e2_ended_reg;
    reg                       e2_flush_reg;
    reg                       e2_evt_reg;
    reg     [      QPN_W-1:0] e2_qpn_reg;
    reg     [      STS_W-1:0] e2_status_reg;
    wire                      e2_pop;
    integer                   i;

    always @* begin
        for (i = 0; i < EPI_ENTRIES; i = i + 1) begin
            epi_hit[i]     = epi_valid_reg[i] && (epi_qpn_reg[i] == e1_qpn_reg);
            epi_cfg_hit[i] = epi_valid_reg[i] && (epi_qpn_reg[i] == ntc_qpn);
        end
    end

    // E2 opening an episode of the same QP is not in the table yet: forward it (not one ended)
    wire e1_fwd = e2_valid_reg && e2_open_reg && !e2_ended_reg && (e2_qpn_reg == e1_qpn_reg);
    wire e1_in_episode = (|epi_hit) || e1_fwd;
    wire e1_open = !e1_in_episode;
    wire e1_flush = e1_open || (e1_status_reg == STS_FLUSH);
    wire e1_evt = e1_open;
    wire e1_keep = e1_flush || e1_evt;

    assign e1_move = !e2_valid_reg || e2_pop;

    // E2's report ended by the notice served now (its event may still be pushed in this cycle:
    // already queued, the earlier life's error; no flush and no episode follow)
    wire e2_end_now = ntc_end && e2_valid_reg && (e2_qpn_reg == ntc_qpn);
    wire epi_insert = e2_pop && e2_open_reg && !e2_ended_reg && !e2_end_now;

    // A new episode takes the entry at the write pointer (the oldest); a QP notice (any state)
    // closes its entry. An insert in the same cycle wins over a close of its own entry (a
    // ready-to-send notice; one of another state ends the inserting report).
    always @* begin
        epi_valid_next = epi_valid_reg;
        if (ntc_seen_reg) begin
            epi_valid_next = epi_valid_reg & ~epi_cfg_hit;
        end
        if (epi_insert) begin
            epi_valid_next[epi_wr_reg] = 1'b1;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            epi_valid_reg <= {EPI_ENTRIES{1'b0}};
            epi_wr_reg    <= {EPI_W{1'b0}};
        end else begin
            epi_valid_reg <= epi_valid_next;
            if (epi_insert) begin
                epi_wr_reg <= (epi_wr_reg == EPI_LAST) ? {EPI_W{1'b0}} : epi_wr_reg + 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (epi_insert) begin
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
                e2_valid_reg <= e1_valid_reg && e1_keep && !e1_end_now;
            end
            if (e2_pop) begin
                ctx_done_reg <= 1'b0;
            end else if (ctx_take) begin
                ctx_done_reg <= 1'b1;
            end
        end
    end

    // An ended E2 report keeps its state write, which is already raised on the context port and
    // completes (valid/ready); its event and flush are cleared, so it then leaves E2 as soon as
    // that write is accepted, without an event, a flush or an episode. The write may set the
    // error state in a line that firmware writes again in its next command of the re-creation.
    always @(posedge clk) begin
        if (e1_move && e1_valid_reg) begin
            e2_open_reg   <= e1_open;
            e2_ended_reg  <= 1'b0;
            e2_flush_reg  <= e1_flush;
            e2_evt_reg    <= e1_evt;
            e2_qpn_reg    <= e1_qpn_reg;
            e2_status_reg <= e1_status_reg;
        end else if (e2_end_now && !e2_pop) begin
            e2_ended_reg <= 1'b1;
            e2_flush_reg <= 1'b0;
            e2_evt_reg   <= 1'b0;
        end
    end

    assign evt_absorbed = e1_move && e1_valid_reg && !e1_keep && !e1_end_now;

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

    // Flush queue (omr_fifo_end): FLUSH_DEPTH entries of QPN and status. A notice served now
    // ends the queued flushes of its QP but the head presented on m_flush (valid raised: it
    // completes; a flush job that then finds the QP out of the error state is dropped, ACK
    // handling document); a flush pushed now by an ended E2 report enters ended. An ended entry
    // is dropped when it reaches the head, without being presented. Its ready is a register.
    wire fl_push = e2_pop && e2_flush_reg;
    wire fl_drop;

    omr_fifo_end #(
        .WIDTH(STS_W),
        .KEY_W(QPN_W),
        .DEPTH(FLUSH_DEPTH)
    ) u_flush_fifo (
        .clk      (clk),
        .rst      (rst),
        .s_valid  (fl_push),
        .s_ready  (flush_s_ready),
        .s_key    (e2_qpn_reg),
        .s_data   (e2_status_reg),
        .m_valid  (m_flush_valid),
        .m_ready  (m_flush_ready),
        .m_key    (m_flush_qpn),
        .m_data   (m_flush_status),
        .end_valid(ntc_end),
        .end_key  (ntc_qpn),
        .drop     (fl_drop)
    );

    // Drops of ended work (no event bit of its own: the unit's eight are in use)
    assign evt_ended = take_ended || e1_end_now || (e2_end_now && !e2_pop) || fl_drop;

endmodule

`default_nettype wire
