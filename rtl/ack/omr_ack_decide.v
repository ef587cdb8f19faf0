// omr_ack_decide: decision and write-back of the requester ACK handling. For the job chosen by
// the job table it forms words 9 and 15 and the job's actions (the unit document's decision
// table: QP error, RNR wait, replay, a timeout with the last replay not yet taken (kick only),
// wake with or without kick; the timer fields of word 15 and, for a timer check, its result:
// timeout, link again for 2^k ticks, or nothing), and
// loads the context request register: write-backs first, then context reads of new jobs, one
// per cycle. A job that changed nothing is freed without a write (fin_skip). The wake, timer
// command and QP error of a write-back are pushed into their output FIFOs in the cycle the
// context cache accepts the write; a write-back is loaded only when each FIFO it needs has room
// for it and for the one held in the request register, so nothing is dropped. A wake for the QP
// at the wake FIFO's tail is merged into it when that adds no kick. A write-back of a job ended by
// a QP notice (creq_end) pushes nothing; the FIFOs (omr_ack_outq) drop the entries it ends.
// Latency: job chosen to context request valid 1 cycle; write accepted to wake, timer command
// and QP error valid 1 cycle. Handshakes: valid/ready on every stream; fin_done and rd_load are
// combinational from the job table's picks and the register's state.
`default_nettype none
`include "omr_defs.vh"

module omr_ack_decide #(
    // QPN width, 1 to 14
    parameter QPN_W      = 14,
    // Job slot index width
    parameter SLOT_W     = 3,
    // Entries of each output FIFO, 2 to 16
    parameter OUT_DEPTH  = 4,
    // The timer wheel's longest link 2^TMR_LINK_K ticks: longer timers are checked at that
    // interval and timed by their round group
    parameter TMR_LINK_K = 8
) (
    // Clock and reset
    input  wire                       clk,
    input  wire                       rst,
    // Write-back pick of the job table
    input  wire                       fin_any,
    input  wire [         SLOT_W-1:0] fin_idx,
    output wire                       fin_done,
    // The picked job is ended by the QP notice served in this cycle
    input  wire                       fin_hit,
    // The QP-error FIFO has room for one more write-back (registers only: FIFO level and the
    // request register), for the job table's pick
    output wire                       fin_err_room,
    input  wire [          QPN_W-1:0] fin_qpn,
    input  wire [               63:0] fin_w9,
    input  wire [               63:0] fin_w15,
    input  wire [     `OMR_PSN_W-1:0] fin_ub,
    input  wire [     `OMR_PSN_W-1:0] fin_ubx,
    input  wire [     `OMR_PSN_W-1:0] fin_npsn,
    // Progress: not a flush and fin_ubx after una_psn; packets outstanding after the new
    // una_psn (formed by the job table per job, before the pick's select)
    input  wire                       fin_prog,
    input  wire                       fin_outst,
    input  wire [     `OMR_MSN_W-1:0] fin_msn,
    input  wire                       fin_has_ub,
    input  wire                       fin_rel,
    input  wire                       fin_rpend,
    // The job holds a Read response classified as an implied NAK that opens a recovery episode
    // (the job table's rule: no replay since una_psn last moved, or the implied NAK at e + 1)
    input  wire                       fin_impl,
    // A flush of the job's QP is in the job table (the QP is in the error path already): a QP
    // error of this job is not reported again
    input  wire                       fin_flushed,
    input  wire [                7:0] fin_nnak,
    input  wire [                5:0] fin_flags,
    input  wire [                4:0] fin_rnr_code,
    input  wire [                1:0] fin_rerr_code,
    input  wire                       fin_flush,
    input  wire                       fin_rts,
    input  wire [                2:0] fin_retry_limit,
    input  wire [                2:0] fin_rnr_limit,
    input  wire [                4:0] fin_timeout,
    // Timer wheel's tick position
    input  wire [               31:0] tmr_now,
    // Served QP notice that ends the QPN's work (the notice register's outputs)
    input  wire                       ntc_v,
    input  wire [          QPN_W-1:0] ntc_qpn,
    // Context read pick of the job table
    input  wire                       rd_any,
    input  wire [         SLOT_W-1:0] rd_idx,
    input  wire [          QPN_W-1:0] rd_qpn,
    output wire                       rd_load,
    // Context cache client requests
    output wire                       m_ctx_req_valid,
    input  wire                       m_ctx_req_ready,
    output wire [          QPN_W-1:0] m_ctx_req_qpn,
    output wire                       m_ctx_req_write,
    output wire [ `OMR_CTX_WORDS-1:0] m_ctx_req_wmask,
    output wire [     `OMR_CTX_W-1:0] m_ctx_req_wdata,
    output wire [ `OMR_CTX_TAG_W-1:0] m_ctx_req_tag,
    // Wake to the scheduler
    output wire                       m_wake_valid,
    input  wire                       m_wake_ready,
    output wire [          QPN_W-1:0] m_wake_qpn,
    output wire                       m_wake_kick,
    // Timer link commands (2^k ticks)
    output wire                       m_tmr_cmd_valid,
    input  wire                       m_tmr_cmd_ready,
    output wire [          QPN_W-1:0] m_tmr_cmd_qpn,
    output wire [`OMR_TMR_CODE_W-1:0] m_tmr_cmd_k,
    // QP errors
    output wire                       m_qperr_valid,
    input  wire                       m_qperr_ready,
    output wire [          QPN_W-1:0] m_qperr_qpn,
    output wire [     `OMR_CQS_W-1:0] m_qperr_status,
    // Event pulses: MSN check failed, replay decided (in the cycle of the decision)
    output wire                       evt_msn_bad,
    output wire                       evt_replay
);

    localparam PSN_W = `OMR_PSN_W;
    localparam LVL_W = $clog2(OUT_DEPTH + 1);
    localparam [LVL_W-1:0] OUT_FULL = OUT_DEPTH;
    localparam [LVL_W-1:0] LVL_ONE = 1;
    // Job flags
    localparam F_SEQ = 0;
    localparam F_TMO = 1;  // timer check
    localparam F_RNR = 2;
    localparam F_RERR = 4;
    localparam F_DMAERR = 5;
    // Fields of words 9 and 15
    localparam W9_UNA = `OMR_CTX_UNA_PSN_LSB - 64 * `OMR_CTXW_ACK;
    localparam W15_MSN = `OMR_CTX_MSN_DONE_LSB - 64 * `OMR_CTXW_COUNTS;
    localparam W15_RETRY = `OMR_CTX_RETRY_CNT_LSB - 64 * `OMR_CTXW_COUNTS;
    localparam W15_RNR = `OMR_CTX_RNR_CNT_LSB - 64 * `OMR_CTXW_COUNTS;
    localparam W15_RSEQ = `OMR_CTX_REPLAY_SEQ_LSB - 64 * `OMR_CTXW_COUNTS;
    localparam W15_RETX = `OMR_CTX_RETX_COUNT_LSB - 64 * `OMR_CTXW_COUNTS;
    localparam W15_NAK = `OMR_CTX_NAK_COUNT_LSB - 64 * `OMR_CTXW_COUNTS;
    localparam W15_TST = `OMR_CTX_TMR_ST_LSB - 64 * `OMR_CTXW_COUNTS;
    localparam W15_TKIND = `OMR_CTX_TMR_KIND_BIT - 64 * `OMR_CTXW_COUNTS;
    localparam W15_TGRP = `OMR_CTX_TMR_GRP_LSB - 64 * `OMR_CTXW_COUNTS;
    localparam W15_TRNR = `OMR_CTX_TMR_RNR_LSB - 64 * `OMR_CTXW_COUNTS;
    localparam CNT_W = `OMR_CTX_COUNT_W;
    localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
    // Timer states (word 15)
    localparam [1:0] TS_IDLE = 2'd0;  // not started: a check finds a fresh arm or nothing
    localparam [1:0] TS_RUN = 2'd1;  // counting since the round group's stamp
    localparam [1:0] TS_TOUCHED = 2'd2;  // restart at the next check (lazy re-arm)
    localparam [4:0] TMR_LINK_K_K = TMR_LINK_K[4:0];
    localparam [2:0] LIMIT_INFINITE = 3'd7;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((QPN_W < 1) || (QPN_W > 14)) begin : g_bad_qpn_w
            omr_param_error_ack_decide_qpn_w u_error ();
        end
        if ((OUT_DEPTH < 2) || (OUT_DEPTH > 16)) begin : g_bad_depth
            omr_param_error_ack_decide_out_depth u_error ();
        end
        if ((TMR_LINK_K < 2) || (TMR_LINK_K > 10)) begin : g_bad_tmr_link_k
            omr_param_error_ack_decide_tmr_link_k u_error ();
        end
    endgenerate

    function psn_before;  // PSN a is before PSN b (half range)
        input [PSN_W-1:0] a;
        input [PSN_W-1:0] b;
        reg [PSN_W-1:0] d;
        begin
            d          = b - a;
            psn_before = (d != {PSN_W{1'b0}}) && !d[PSN_W-1];
        end
    endfunction

    // Round group: bits k+1:k of the tick position (k 0 to 30; 31, no timer, gives bits 1:0)
    function [1:0] stamp;
        input [31:0] t;
        input [4:0] k;
        integer i;
        begin
            stamp = t[1:0];
            for (i = 1; i < 31; i = i + 1) begin
                if (k == i[4:0]) begin
                    stamp = t[i+:2];
                end
            end
        end
    endfunction

    // ---------------------------------------------------------------------------------------------
    // Timer check: the state before the job (word 15) and whether the timer is due
    // ---------------------------------------------------------------------------------------------
    wire chk = fin_flags[F_TMO];
    wire [1:0] tst0 = fin_w15[W15_TST+:2];
    wire tkind0 = fin_w15[W15_TKIND];
    wire [1:0] tgrp0 = fin_w15[W15_TGRP+:2];
    wire [2:0] trnr0 = fin_w15[W15_TRNR+:3];
    wire tmo_on = (fin_timeout != 5'd0);
    wire [4:0] k_tmo = fin_timeout - 5'd1;
    wire [4:0] k0 = tkind0 ? (5'd2 + {2'b00, trnr0}) : k_tmo;
    wire long0 = (k0 > TMR_LINK_K_K);
    wire [1:0] age0 = stamp(tmr_now, k0) - tgrp0;
    // Due: a one-round timer at the check after its link (fresh arm or running), a longer one
    // once its age in units of 2^k ticks reaches 2; a touched timer restarts instead
    wire       due = chk && (tkind0 || tmo_on) && (tst0 != TS_TOUCHED) &&
        (!long0 || ((tst0 == TS_RUN) && age0[1]));

    // ---------------------------------------------------------------------------------------------
    // Decision
    // ---------------------------------------------------------------------------------------------
    wire [PSN_W-1:0] una_old = fin_w9[W9_UNA+:PSN_W];
    wire prog = fin_prog;
    wire [PSN_W-1:0] una_new = prog ? fin_ubx : una_old;
    wire outstanding = fin_outst;
    wire [2:0] retry0 = prog ? 3'd0 : fin_w15[W15_RETRY+:3];
    wire [2:0] rnr0 = prog ? 3'd0 : fin_w15[W15_RNR+:3];
    wire [3:0] retry1 = {1'b0, retry0} + 4'd1;
    wire [2:0] rnr1 = (rnr0 == 3'd7) ? 3'd7 : rnr0 + 3'd1;
    wire dma_err = fin_flags[F_DMAERR];
    wire rem_err = fin_flags[F_RERR];
    wire rnr_nak = fin_flags[F_RNR];
    // A timeout is counted only once the segmenter has taken the previous replay (word 8's
    // replay_seen equals replay_seq); before that it only kicks the QP again, so two timeouts
    // never step replay_seq for one rewind
    wire tmo_ev = due && !tkind0 && !prog && outstanding;
    // An implied NAK decides a replay only when it opens a recovery episode (the job table's
    // fin_impl): the responses in flight behind one lost response all find the gap, and one
    // replay from e covers it; the implied NAK at e + 1 of a replay's pass whose first response
    // was lost opens the next episode
    wire impl_ev = fin_impl;
    wire retry_ev = (fin_flags[F_SEQ] || impl_ev || (tmo_ev && !fin_rpend)) && outstanding;
    wire rfire_ev = due && tkind0 && !prog && outstanding;
    wire rnr_over = (fin_rnr_limit != LIMIT_INFINITE) && (rnr1 > fin_rnr_limit);
    wire retry_over = (retry1 > {1'b0, fin_retry_limit});

    // Cases in priority order
    wire c_flush = fin_flush;
    wire c_dma = !c_flush && dma_err;
    wire c_rem = !c_flush && !c_dma && rem_err;
    wire c_rnr = !c_flush && !c_dma && !c_rem && rnr_nak;
    wire c_retry = !c_flush && !c_dma && !c_rem && !c_rnr && retry_ev;
    wire c_rfire = !c_flush && !c_dma && !c_rem && !c_rnr && !c_retry && rfire_ev;
    wire c_tpend = !c_flush && !c_dma && !c_rem && !c_rnr && !c_retry && !c_rfire && tmo_ev;
    wire replay = (c_retry && !retry_over) || c_rfire;
    wire qperr = c_dma || c_rem || (c_rnr && rnr_over) || (c_retry && retry_over);
    wire qperr_push = qperr && !fin_flushed;
    wire other = !c_flush && !c_dma && !c_rem && !c_rnr && !c_retry && !c_rfire && !c_tpend;

    reg [`OMR_CQS_W-1:0] qperr_status;

    always @* begin
        if (c_dma) begin
            qperr_status = `OMR_CQS_LOC_DMA_ERR;
        end else if (c_rem) begin
            case (fin_rerr_code)
                2'd2:    qperr_status = `OMR_CQS_REM_ACCESS_ERR;
                2'd3:    qperr_status = `OMR_CQS_REM_OP_ERR;
                default: qperr_status = `OMR_CQS_REM_INV_REQ_ERR;
            endcase
        end else if (c_rnr) begin
            qperr_status = `OMR_CQS_RNR_RETRY_EXC_ERR;
        end else begin
            qperr_status = `OMR_CQS_RETRY_EXC_ERR;
        end
    end

    // Timer fields: an RNR wait, a replay, a timeout whose replay is pending or progress touches
    // the timer (restart at the next check; an RNR wait with the NAK's exponent); a check applies
    // the touch at once and links the QP again while packets are outstanding, the QP is not in
    // error and a timer is set
    wire rnr_wait = c_rnr && !qperr;
    wire touch = rnr_wait || replay || c_tpend || prog;
    wire tkind1 = touch ? rnr_wait : tkind0;
    wire [2:0] trnr1 = rnr_wait ? fin_rnr_code[4:2] : trnr0;
    wire [4:0] k1 = tkind1 ? (5'd2 + {2'b00, trnr1}) : k_tmo;
    wire relink = chk && !c_flush && !qperr && outstanding && (tkind1 || tmo_on);
    // An RNR wait also links the QP itself: a QP without a timeout timer is not armed by the
    // segmenter (the wheel drops the link of an armed QP, whose next check applies the touch)
    wire tmr_need = relink || rnr_wait;
    wire [`OMR_TMR_CODE_W-1:0] tmr_k = k1;
    reg [1:0] tst_new;

    always @* begin
        if (chk) begin
            tst_new = relink ? TS_RUN : TS_IDLE;
        end else if (c_flush) begin
            tst_new = TS_IDLE;
        end else if (touch) begin
            tst_new = TS_TOUCHED;
        end else begin
            tst_new = tst0;
        end
    end

    wire [1:0] tgrp_new = (touch || (chk && (tst0 == TS_IDLE))) ? stamp(tmr_now, k1) : tgrp0;

    // The first case of the decision table that applies gives the wake: a replay its kick wake,
    // progress or a release a plain wake only when no NAK, fire or error case applies (an RNR
    // wait lets no packet out before it ends; a QP error and a flush send none)
    wire kick_need = replay || c_tpend;
    wire wake_need = kick_need || (other && (prog || fin_rel));
    wire write_need = c_flush || c_dma || c_rem || c_rnr || c_retry || c_rfire || c_tpend || prog ||
        fin_rel || (fin_nnak != 8'd0) || chk;

    // New words 9 and 15
    wire [CNT_W-1:0] retx_old = fin_w15[W15_RETX+:CNT_W];
    wire [CNT_W-1:0] nak_old = fin_w15[W15_NAK+:CNT_W];
    wire [CNT_W:0] nak_sum = {1'b0, nak_old} + {{(CNT_W - 7) {1'b0}}, fin_nnak};
    reg [63:0] w9_new;
    reg [63:0] w15_new;

    always @* begin
        w9_new = fin_w9;
        w9_new[W9_UNA+:PSN_W] = una_new;
        w15_new = fin_w15;
        w15_new[W15_RETRY+:3] = (c_retry && !c_flush) ? (retry_over ? 3'd7 : retry1[2:0]) : retry0;
        w15_new[W15_RNR+:3] = c_rnr ? rnr1 : rnr0;
        w15_new[W15_NAK+:CNT_W] = nak_sum[CNT_W] ? CNT_MAX : nak_sum[CNT_W-1:0];
        w15_new[W15_TST+:2] = tst_new;
        w15_new[W15_TKIND] = tkind1;
        w15_new[W15_TGRP+:2] = tgrp_new;
        w15_new[W15_TRNR+:3] = trnr1;
        if (replay) begin
            w15_new[W15_RSEQ+:2]     = fin_w15[W15_RSEQ+:2] + 2'd1;
            w15_new[W15_RETX+:CNT_W] = (retx_old == CNT_MAX) ? retx_old : retx_old + 1'b1;
        end
    end

    // MSN check: a boundary from a response, not capped, at or after the una_psn read
    wire msn_check = fin_has_ub && !fin_flush && !dma_err && (fin_ub == fin_ubx) && !psn_before(
        fin_ubx, una_old
    );
    wire msn_bad = msn_check && (fin_w15[W15_MSN+:`OMR_MSN_W] != fin_msn);

    // ---------------------------------------------------------------------------------------------
    // Context request register: write-backs first, then reads
    // ---------------------------------------------------------------------------------------------
    reg creq_valid_reg;
    reg creq_write_reg;
    reg creq_wake_reg;
    reg creq_kick_reg;
    reg creq_tmr_reg;
    reg [`OMR_TMR_CODE_W-1:0] creq_tmr_k_reg;
    reg creq_err_reg;
    reg [`OMR_CQS_W-1:0] creq_status_reg;
    reg [QPN_W-1:0] creq_qpn_reg;
    reg [SLOT_W-1:0] creq_slot_reg;
    reg [63:0] creq_w9_reg;
    reg [63:0] creq_w15_reg;
    // The write-back in the register belongs to an ended job: its write is sent (its valid is
    // raised, or it was loaded in the cycle the notice was served), its wake, timer command and
    // QP error are not
    reg creq_end_reg;
    wire [LVL_W-1:0] wake_level;
    wire [LVL_W-1:0] tmr_level;
    wire [LVL_W-1:0] err_level;

    wire creq_take = creq_valid_reg && m_ctx_req_ready;
    wire creq_free = !creq_valid_reg || m_ctx_req_ready;
    wire wb_done = creq_take && creq_write_reg;

    // Room for this write-back's entry and for the one of the write-back in the register
    wire wake_room = ({1'b0, wake_level} + {{LVL_W{1'b0}}, creq_valid_reg && creq_wake_reg}) <
        {1'b0, OUT_FULL};
    wire tmr_room = ({1'b0, tmr_level} + {{LVL_W{1'b0}}, creq_valid_reg && creq_tmr_reg}) <
        {1'b0, OUT_FULL};
    wire err_room = ({1'b0, err_level} + {{LVL_W{1'b0}}, creq_valid_reg && creq_err_reg}) <
        {1'b0, OUT_FULL};
    wire fin_skip = fin_any && !write_need;
    wire fin_load = fin_any && write_need && creq_free && (!wake_need || wake_room) &&
        (!tmr_need || tmr_room) && (!qperr_push || err_room);

    assign fin_done     = fin_skip || fin_load;
    assign fin_err_room = err_room;
    assign rd_load      = rd_any && creq_free && !fin_load;
    assign evt_msn_bad  = fin_done && msn_bad;
    assign evt_replay   = fin_load && replay;

    always @(posedge clk) begin
        if (rst) begin
            creq_valid_reg <= 1'b0;
        end else if (fin_load || rd_load) begin
            creq_valid_reg <= 1'b1;
        end else if (creq_take) begin
            creq_valid_reg <= 1'b0;
        end
    end

    // Loaded from the pick whenever the register may take a new request: a write-back loaded
    // then is the picked job's; a read or nothing loaded leaves a value no push uses (a push
    // needs a write). So the bit needs no term of the write-back decision.
    always @(posedge clk) begin
        if (rst) begin
            creq_end_reg <= 1'b0;
        end else if (creq_free) begin
            creq_end_reg <= fin_hit;
        end else if (ntc_v && (creq_qpn_reg == ntc_qpn)) begin
            creq_end_reg <= 1'b1;
        end
    end

    always @(posedge clk) begin
        if (fin_load) begin
            creq_write_reg  <= 1'b1;
            creq_wake_reg   <= wake_need;
            creq_kick_reg   <= kick_need;
            creq_tmr_reg    <= tmr_need;
            creq_tmr_k_reg  <= tmr_k;
            creq_err_reg    <= qperr_push;
            creq_status_reg <= qperr_status;
            creq_qpn_reg    <= fin_qpn;
            creq_slot_reg   <= fin_idx;
            creq_w9_reg     <= w9_new;
            creq_w15_reg    <= w15_new;
        end else if (rd_load) begin
            creq_write_reg <= 1'b0;
            creq_wake_reg  <= 1'b0;
            creq_tmr_reg   <= 1'b0;
            creq_err_reg   <= 1'b0;
            creq_qpn_reg   <= rd_qpn;
            creq_slot_reg  <= rd_idx;
        end
    end

    assign m_ctx_req_valid = creq_valid_reg;
    assign m_ctx_req_write = creq_write_reg;
    assign m_ctx_req_qpn = creq_qpn_reg;
    assign m_ctx_req_wmask = creq_write_reg ?
        ((16'd1 << `OMR_CTXW_ACK) | (16'd1 << `OMR_CTXW_COUNTS)) : 16'd0;
    assign m_ctx_req_tag = {{(`OMR_CTX_TAG_W - SLOT_W) {1'b0}}, creq_slot_reg};
    assign m_ctx_req_wdata = {
        creq_w15_reg,
        {(64 * (`OMR_CTXW_COUNTS - `OMR_CTXW_ACK - 1)) {1'b0}},
        creq_w9_reg,
        {(64 * `OMR_CTXW_ACK) {1'b0}}
    };

    // ---------------------------------------------------------------------------------------------
    // Output FIFOs, pushed when the write is accepted
    // ---------------------------------------------------------------------------------------------
    reg [QPN_W-1:0] wake_tail_reg;
    reg wake_tail_kick_reg;
    wire wake_fifo_ready;
    wire wake_pop = m_wake_valid && m_wake_ready;
    wire wake_tail_stays = (wake_level > LVL_ONE) || ((wake_level == LVL_ONE) && !wake_pop);
    wire wb_out = wb_done && !creq_end_reg;
    wire wake_new = wb_out && creq_wake_reg;
    wire tmr_push = wb_out && creq_tmr_reg;
    wire err_push = wb_out && creq_err_reg;
    wire wake_tail_end;
    // (an ended tail is dropped: a wake is never merged into it)
    wire             wake_merge = wake_tail_stays && !wake_tail_end &&
        (wake_tail_reg == creq_qpn_reg) && (wake_tail_kick_reg || !creq_kick_reg);
    wire wake_push = wake_new && !wake_merge;

    always @(posedge clk) begin
        if (wake_push) begin
            wake_tail_reg      <= creq_qpn_reg;
            wake_tail_kick_reg <= creq_kick_reg;
        end
    end

    omr_ack_outq #(
        .WIDTH(QPN_W + 1),
        .DEPTH(OUT_DEPTH),
        .QPN_W(QPN_W)
    ) u_wake_fifo (
        .clk     (clk),
        .rst     (rst),
        .s_valid (wake_push),
        .s_ready (wake_fifo_ready),
        .s_data  ({creq_kick_reg, creq_qpn_reg}),
        .s_qpn   (creq_qpn_reg),
        .m_valid (m_wake_valid),
        .m_ready (m_wake_ready),
        .m_data  ({m_wake_kick, m_wake_qpn}),
        .level   (wake_level),
        .tail_end(wake_tail_end),
        .ntc_v   (ntc_v),
        .ntc_qpn (ntc_qpn)
    );

    wire tmr_fifo_ready;
    wire unused_tmr_tail_end;

    omr_ack_outq #(
        .WIDTH(QPN_W + `OMR_TMR_CODE_W),
        .DEPTH(OUT_DEPTH),
        .QPN_W(QPN_W)
    ) u_tmr_fifo (
        .clk     (clk),
        .rst     (rst),
        .s_valid (tmr_push),
        .s_ready (tmr_fifo_ready),
        .s_data  ({creq_tmr_k_reg, creq_qpn_reg}),
        .s_qpn   (creq_qpn_reg),
        .m_valid (m_tmr_cmd_valid),
        .m_ready (m_tmr_cmd_ready),
        .m_data  ({m_tmr_cmd_k, m_tmr_cmd_qpn}),
        .level   (tmr_level),
        .tail_end(unused_tmr_tail_end),
        .ntc_v   (ntc_v),
        .ntc_qpn (ntc_qpn)
    );

    wire err_fifo_ready;
    wire unused_err_tail_end;

    omr_ack_outq #(
        .WIDTH(QPN_W + `OMR_CQS_W),
        .DEPTH(OUT_DEPTH),
        .QPN_W(QPN_W)
    ) u_err_fifo (
        .clk     (clk),
        .rst     (rst),
        .s_valid (err_push),
        .s_ready (err_fifo_ready),
        .s_data  ({creq_status_reg, creq_qpn_reg}),
        .s_qpn   (creq_qpn_reg),
        .m_valid (m_qperr_valid),
        .m_ready (m_qperr_ready),
        .m_data  ({m_qperr_status, m_qperr_qpn}),
        .level   (err_level),
        .tail_end(unused_err_tail_end),
        .ntc_v   (ntc_v),
        .ntc_qpn (ntc_qpn)
    );

    // The room checks keep every FIFO's s_ready high at a push (checked by the bound checker);
    // a job not in ready-to-send never reaches the write-back (it is dropped)
    // fin_npsn: the outstanding term comes formed by the job table (fin_outst)
    wire unused_ok = ^{wake_fifo_ready, tmr_fifo_ready, err_fifo_ready, fin_rts, fin_npsn,
        fin_rnr_code[1:0], age0[0], unused_tmr_tail_end, unused_err_tail_end};

endmodule

`default_nettype wire
