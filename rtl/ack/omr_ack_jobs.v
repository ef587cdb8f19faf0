// omr_ack_jobs: job table of the requester ACK handling (flops, NJOBS slots). An event (ACK, NAK,
// RNR NAK, timer fire) for a QP whose job accepts merges is merged into it (a timer fire only while
// that job's context read is still to be issued), else it takes a free slot, leaving the last one
// for a flush; a flush takes a free slot at once and accepts no merges; a job that could not merge
// and a flush read the context after the older jobs of their QP are freed, and a job older than a
// flush of its QP reports no QP error. A reset QP notice ends the QPN's jobs (end_reg): drained,
// then dropped. Phases: context read, response, settle (ubx), walk pick, re-read, write-back, drop.
// Release step (one beat per cycle, from omr_ack_wqe_parse): at a control segment (pos equal to
// sq_done) a WQE is released when una_wqe_psn + span is at or before ubx (sq_done += nseg,
// una_wqe_psn += span, msn_done += 1, a CQE if signaled), else the walk stops; a flush job
// releases every WQE up to sq_pi with error CQEs (after a re-read error one CQE: cqe_unread).
// Picks, lowest slot first: context read, walk, write-back (to omr_ack_decide; a job that may
// report a QP error is passed over while the QP-error queue is full), drop report.
// Read responses: one in sequence after its QP's response job merges into it (classified against
// the stop WQE the job kept); another takes a job that reads the context after the QP's older
// jobs. omr_ack_rsp classifies and decides placement; an accepted last response waits for the
// placement report, then walks again to release the Read (a boundary never covers a Read WQE).
// Latency: event to context read pick 1 cycle; response to walk pick 2 cycles; beat to CQE
// request valid (cqe_valid, combinational) in its cycle. Handshakes: ev/fl valid/ready (ready
// combinational from valid); rq valid/ready; context response and parsed beats have no ready.
`default_nettype none
`include "omr_defs.vh"

module omr_ack_jobs #(
    // QPN width, 1 to 14
    parameter QPN_W     = 14,
    // Job slots, a power of two from 2 to 32
    parameter NJOBS     = 8,
    // Most segments in one re-read request, 1 to 16
    parameter READ_SEGS = 8,
    // Largest MTU in bytes (256 to 4096, a power of two): a QP's MTU code is clamped to it, as
    // the segmenter does
    parameter MAX_MTU   = 4096,
    // Read responses handled (1) or not: no response events arrive (0)
    parameter READ_RESP = 1,
    // Placement slot index width
    parameter RSLOT_W   = 4
) (
    // Clock and reset
    input  wire                             clk,
    input  wire                             rst,
    // Events: kind (OMR_ACK_EV_* of omr_ack_handler), boundary, MSN, NAK or RNR code
    input  wire                             ev_valid,
    output wire                             ev_ready,
    input  wire [                QPN_W-1:0] ev_qpn,
    input  wire [                      2:0] ev_kind,
    input  wire [           `OMR_PSN_W-1:0] ev_ub,
    input  wire [           `OMR_MSN_W-1:0] ev_msn,
    input  wire [                      4:0] ev_code,
    input  wire [                      1:0] ev_rpos,
    input  wire [                     12:0] ev_plen,
    // The event was ended by a QP notice (its job is allocated ended)
    input  wire                             ev_end,
    // Placement slots: a free one, and its allocation by a response event
    input  wire                             rdq_free_valid,
    input  wire [              RSLOT_W-1:0] rdq_free_idx,
    output wire                             rdq_alloc,
    // Flush requests
    input  wire                             fl_valid,
    output wire                             fl_ready,
    input  wire [                QPN_W-1:0] fl_qpn,
    input  wire [           `OMR_CQS_W-1:0] fl_status,
    input  wire                             fl_end,
    // Served QP notice that ends the QPN's jobs (the notice register's outputs)
    input  wire                             ntc_v,
    input  wire [                QPN_W-1:0] ntc_qpn,
    // Context read pick; rd_load: taken into the context request register
    output wire                             rd_any,
    output wire [        $clog2(NJOBS)-1:0] rd_idx,
    output wire [                QPN_W-1:0] rd_qpn,
    input  wire                             rd_load,
    // Context response (tag = slot)
    input  wire                             ctx_rsp_valid,
    input  wire [       `OMR_CTX_TAG_W-1:0] ctx_rsp_tag,
    input  wire [           `OMR_CTX_W-1:0] ctx_rsp_data,
    // Re-read requests: slot, first segment (masked SQ index), segments, SQ base (address / 64)
    output wire                             rq_valid,
    input  wire                             rq_ready,
    output wire [        $clog2(NJOBS)-1:0] rq_slot,
    output wire [       `OMR_SEG_IDX_W-1:0] rq_idx,
    output wire [                      4:0] rq_nseg,
    output wire [          `OMR_ADDR_W-7:0] rq_base,
    // MTU code per job, for the parse stage
    output wire [NJOBS*`OMR_MTU_CODE_W-1:0] job_mtu,
    // Parsed beats
    input  wire                             p_valid,
    input  wire [        $clog2(NJOBS)-1:0] p_slot,
    input  wire                             p_last,
    input  wire                             p_err,
    input  wire                             p_ctl,
    input  wire                             p_seg_end,
    input  wire                             p_signaled,
    input  wire [                      2:0] p_nseg,
    input  wire [           `OMR_PSN_W-1:0] p_span,
    input  wire [        `OMR_WQE_OP_W-1:0] p_op,
    input  wire [       `OMR_MSG_LEN_W-1:0] p_len,
    // CQE request of the beat (one per released signaled or flushed WQE)
    output wire                             cqe_valid,
    output wire [                QPN_W-1:0] cqe_qpn,
    output wire [           `OMR_CQN_W-1:0] cqe_cqn,
    output wire [           `OMR_CQS_W-1:0] cqe_status,
    output wire [       `OMR_SEG_IDX_W-1:0] cqe_wqe_idx,
    output wire                             cqe_unread,
    output wire                             rel_pulse,
    // Write-back pick and the chosen job's fields; fin_done: loaded or skipped, slot freed
    output wire                             fin_any,
    output wire [        $clog2(NJOBS)-1:0] fin_idx,
    input  wire                             fin_done,
    // The picked job is ended by the notice served in this cycle (its write-back, if loaded
    // now, sends no wake, timer command or QP error)
    output wire                             fin_hit,
    // The QP-error queue has room for one more write-back (from omr_ack_decide's registers)
    input  wire                             fin_err_room,
    output wire [                QPN_W-1:0] fin_qpn,
    output wire [                     63:0] fin_w9,
    output wire [                     63:0] fin_w15,
    output wire [           `OMR_PSN_W-1:0] fin_ub,
    output wire [           `OMR_PSN_W-1:0] fin_ubx,
    output wire [           `OMR_PSN_W-1:0] fin_npsn,
    // Progress (the capped boundary passes una_psn) and packets left outstanding after it,
    // formed per job in parallel with the pick
    output wire                             fin_prog,
    output wire                             fin_outst,
    output wire [           `OMR_MSN_W-1:0] fin_msn,
    output wire                             fin_has_ub,
    output wire                             fin_rel,
    // The replay decided last is not yet taken by the segmenter (replay_seen != replay_seq)
    output wire                             fin_rpend,
    // The job's Read response is an implied NAK
    output wire                             fin_impl,
    // A flush of the job's QP was allocated after it
    output wire                             fin_flushed,
    output wire [                      7:0] fin_nnak,
    output wire [                      5:0] fin_flags,
    output wire [                      4:0] fin_rnr_code,
    output wire [                      1:0] fin_rerr_code,
    output wire                             fin_flush,
    output wire                             fin_rts,
    output wire [                      2:0] fin_retry_limit,
    output wire [                      2:0] fin_rnr_limit,
    output wire [                      4:0] fin_timeout,
    // QP-state drop report (one per response of a dropped job)
    output wire                             drop_valid,
    output wire [                QPN_W-1:0] drop_qpn,
    // Read responses: decision to the placement unit, report of a placed last response
    output wire                             m_dec_valid,
    output wire [              RSLOT_W-1:0] m_dec_slot,
    output wire                             m_dec_place,
    output wire [                      2:0] m_dec_reason,
    output wire [                QPN_W-1:0] m_dec_qpn,
    output wire                             m_dec_last,
    output wire [          `OMR_ADDR_W-7:0] m_dec_sq_base,
    output wire [                      3:0] m_dec_sq_log,
    output wire [       `OMR_SEG_IDX_W-1:0] m_dec_sq_idx,
    output wire [                      2:0] m_dec_nseg,
    output wire [                     31:0] m_dec_off,
    input  wire                             pl_done_valid,
    input  wire [              RSLOT_W-1:0] pl_done_slot,
    input  wire                             pl_done_err
);

    localparam PSN_W = `OMR_PSN_W;
    localparam SLOT_W = $clog2(NJOBS);
    localparam SQ_W = `OMR_SEG_IDX_W;
    localparam BASE_W = `OMR_ADDR_W - 6;
    // Phases
    localparam PH_W = 3;
    localparam [PH_W-1:0] PH_FREE = 3'd0;  // zero: the write-back pick masks a job's phase to it
    localparam [PH_W-1:0] PH_ALLOC = 3'd1;  // context read to issue
    localparam [PH_W-1:0] PH_CTX = 3'd2;  // context response awaited
    localparam [PH_W-1:0] PH_CALC = 3'd3;  // ubx from the boundary and next_psn
    localparam [PH_W-1:0] PH_WALK = 3'd4;  // walk pick: re-read or done
    localparam [PH_W-1:0] PH_READ = 3'd5;  // re-read requested, data in flight
    localparam [PH_W-1:0] PH_FIN = 3'd6;  // write-back to issue
    localparam [PH_W-1:0] PH_DROP = 3'd7;  // QP not in ready-to-send: drops to report
    // Event kinds
    localparam [2:0] K_ACK = 3'd0;
    localparam [2:0] K_NAK_SEQ = 3'd1;
    localparam [2:0] K_NAK_ERR = 3'd2;
    localparam [2:0] K_RNR = 3'd3;
    localparam [2:0] K_TMO = 3'd4;
    localparam [2:0] K_RFIRE = 3'd5;
    localparam [2:0] K_PLERR = 3'd6;  // placement error of a response (not a Read's last)
    localparam [2:0] K_RSP = 3'd7;  // Read response
    // Job flags (fin_flags)
    localparam F_SEQ = 0;  // sequence NAK
    localparam F_TMO = 1;  // timeout fire
    localparam F_RNR = 2;  // RNR NAK
    localparam F_RFIRE = 3;  // RNR wait over
    localparam F_RERR = 4;  // remote error NAK
    localparam F_DMAERR = 5;  // AXI error on a re-read
    // Context fields relative to words 9 and 15
    localparam W9_UNA = `OMR_CTX_UNA_PSN_LSB - 64 * `OMR_CTXW_ACK;
    localparam W9_WPSN = `OMR_CTX_UNA_WQE_PSN_LSB - 64 * `OMR_CTXW_ACK;
    localparam W9_SQD = `OMR_CTX_SQ_DONE_LSB - 64 * `OMR_CTXW_ACK;
    localparam W15_MSN = `OMR_CTX_MSN_DONE_LSB - 64 * `OMR_CTXW_COUNTS;
    localparam W15_RETRY = `OMR_CTX_RETRY_CNT_LSB - 64 * `OMR_CTXW_COUNTS;
    localparam CNT_W = 8;
    localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
    localparam [4:0] READ_MAX = READ_SEGS;
    localparam integer MAX_CODE = $clog2(MAX_MTU) - 7;
    localparam [2:0] MTU_CODE_MAX = MAX_CODE[2:0];
    localparam RSLOTS = 1 << RSLOT_W;
    localparam NP_W = RSLOT_W + 1;
    localparam TN_W = RSLOT_W + NP_W;
    localparam SNXT_W = RSLOTS * RSLOT_W;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((QPN_W < 1) || (QPN_W > 14)) begin : g_bad_qpn_w
            omr_param_error_ack_jobs_qpn_w u_error ();
        end
        if ((NJOBS < 2) || (NJOBS > 32) || (NJOBS != (1 << SLOT_W))) begin : g_bad_jobs
            omr_param_error_ack_jobs_njobs u_error ();
        end
        if ((READ_SEGS < 1) || (READ_SEGS > 16)) begin : g_bad_read_segs
            omr_param_error_ack_jobs_read_segs u_error ();
        end
        if ((MAX_MTU < 256) || (MAX_MTU > 4096) || (MAX_MTU != (1 << $clog2(
                MAX_MTU
            )))) begin : g_bad_max_mtu
            omr_param_error_ack_jobs_max_mtu u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Job registers
    // ---------------------------------------------------------------------------------------------
    reg  [   NJOBS*PH_W-1:0] ph_reg;
    reg  [   NJOBS*PH_W-1:0] ph_next;
    reg  [  NJOBS*QPN_W-1:0] qpn_reg;
    reg  [  NJOBS*PSN_W-1:0] ub_reg;  // boundary + 1 of the latest response
    reg  [  NJOBS*PSN_W-1:0] ubx_reg;  // ub capped at next_psn (valid from the walk on)
    reg  [  NJOBS*PSN_W-1:0] msn_reg;  // MSN of the response that set ub
    reg  [        NJOBS-1:0] has_ub_reg;
    reg  [  NJOBS*CNT_W-1:0] nrsp_reg;
    reg  [  NJOBS*CNT_W-1:0] nnak_reg;
    reg  [      NJOBS*6-1:0] flag_reg;
    reg  [      NJOBS*5-1:0] rnr_code_reg;
    reg  [      NJOBS*2-1:0] rerr_code_reg;
    reg  [        NJOBS-1:0] flush_reg;
    reg  [        NJOBS-1:0] fl_first_reg;  // the next flushed WQE carries the cause
    reg  [      NJOBS*8-1:0] fl_status_reg;
    reg  [        NJOBS-1:0] moved_reg;  // ub moved after the last walk decision
    // Context fields
    reg  [        NJOBS-1:0] rts_reg;
    reg  [      NJOBS*3-1:0] mtu_reg;
    reg  [     NJOBS*16-1:0] limits_reg;  // {timeout code, rnr_limit, retry_limit} at [12:0]
    reg  [ NJOBS*BASE_W-1:0] sqb_reg;
    reg  [      NJOBS*4-1:0] sqlog_reg;
    reg  [     NJOBS*16-1:0] scq_reg;
    reg  [  NJOBS*PSN_W-1:0] npsn_reg;
    reg  [   NJOBS*SQ_W-1:0] sqpi_reg;
    reg  [     NJOBS*64-1:0] w9_reg;  // word 9, una_wqe_psn and sq_done advanced by releases
    reg  [     NJOBS*64-1:0] w15_reg;  // word 15, msn_done advanced by releases
    // Walk
    reg  [   NJOBS*SQ_W-1:0] pos_reg;  // SQ index of the next data segment
    reg  [        NJOBS-1:0] stop_reg;  // walk stopped in this request
    reg  [        NJOBS-1:0] rel_reg;  // a WQE was released
    reg  [        NJOBS-1:0] rpend_reg;  // replay_seen (word 8) differs from replay_seq (word 15)
    reg  [  NJOBS*PSN_W-1:0] rem_reg;  // PSNs from una_wqe_psn to ubx, as at the walk pick
    // Read responses
    reg  [        NJOBS-1:0] rsp_reg;  // the job holds a Read response
    reg  [  NJOBS*PSN_W-1:0] rq_reg;  // PSN of its head response (the one classified next)
    reg  [NJOBS*RSLOT_W-1:0] rslot_reg;  // the head response's placement slot
    // Responses merged behind the head, in PSN order (the head's PSN + 1, + 2, ...): how many,
    // the first one's placement slot, the last one's, and the PSN a merge must carry
    reg  [   NJOBS*NP_W-1:0] npend_reg;
    reg  [NJOBS*RSLOT_W-1:0] nslot_reg;
    reg  [NJOBS*RSLOT_W-1:0] tail_reg;
    reg  [  NJOBS*PSN_W-1:0] nexp_reg;
    reg  [        NJOBS-1:0] open_reg;  // a response job whose last response is not a Read's last
    reg  [        NJOBS-1:0] cq_reg;  // its head response is in the classification stages
    reg  [  NJOBS*NJOBS-1:0] pred_reg;  // older jobs of its QP not yet freed
    reg  [        NJOBS-1:0] closed_reg;  // a newer job of its QP exists: no more merges
    reg  [        NJOBS-1:0] seen_reg;  // its walk stopped at a control segment
    reg  [        NJOBS-1:0] cls_reg;  // classified, decision sent
    reg  [        NJOBS-1:0] force_reg;  // the write-back's capped boundary is fval
    reg  [  NJOBS*PSN_W-1:0] fval_reg;
    reg  [        NJOBS-1:0] pwait_reg;  // waits for the placement report of its last response
    reg  [        NJOBS-1:0] compl_reg;  // completing: its Read WQE may be released
    reg  [        NJOBS-1:0] impl_reg;  // it holds an implied NAK
    reg  [        NJOBS-1:0] inext_reg;  // an implied NAK with PSN e + 1 (a new episode)
    reg  [        NJOBS-1:0] flc_reg;  // a flush of its QP was allocated after it
    // Ended by a QP notice (set the cycle after the notice is served, from the registered compare
    // of the notice's QPN with the job's; or at the allocation of an ended event)
    reg  [        NJOBS-1:0] end_reg;
    wire [        NJOBS-1:0] ntc_hit;
    // Barrier: the walk stopped at a Read WQE; the boundary is capped at the Read's expected PSN
    reg  [        NJOBS-1:0] bar_v_reg;
    reg  [  NJOBS*PSN_W-1:0] bar_reg;
    // Per placement slot: the response's {first, last} (from its opcode) and payload length,
    // written when the slot is taken and read while the response waits for its classification;
    // and the slot of the response merged behind it, written and read only while the response is
    // pending behind its job's head (so never after its slot was freed and taken again)
    reg  [     RSLOTS*2-1:0] srpos_reg;
    reg  [    RSLOTS*13-1:0] splen_reg;
    reg  [       SNXT_W-1:0] snxt_reg;

    wire [        NJOBS-1:0] is_free;
    wire [        NJOBS-1:0] mergeable;
    wire [        NJOBS-1:0] match;
    wire [        NJOBS-1:0] fl_busy;
    wire [NJOBS*2*PSN_W-1:0] pn_vec;  // {ub, next_psn} per job
    wire [  NJOBS*PSN_W-1:0] una_vec;  // una_psn of each job's context read
    wire [        NJOBS-1:0] is_calc;
    wire [        NJOBS-1:0] is_alloc;
    wire [        NJOBS-1:0] is_read;
    wire [        NJOBS-1:0] full;
    wire [        NJOBS-1:0] past_ctx;  // next_psn of the job's context read is held
    wire [        NJOBS-1:0] same_q;  // allocated, same QP as the event
    wire [   NJOBS*TN_W-1:0] tn_vec;  // {last pending slot, pending count} per job

    function [SLOT_W-1:0] oh_idx;  // index of the set bit of a one-hot (or zero) vector
        input [NJOBS-1:0] oh;
        integer k;
        begin
            oh_idx = {SLOT_W{1'b0}};
            for (k = 0; k < NJOBS; k = k + 1) begin
                oh_idx = oh_idx | (oh[k] ? k[SLOT_W-1:0] : {SLOT_W{1'b0}});
            end
        end
    endfunction

    function psn_before;  // PSN a is before PSN b (half range)
        input [PSN_W-1:0] a;
        input [PSN_W-1:0] b;
        reg [PSN_W-1:0] d;
        begin
            d          = b - a;
            psn_before = (d != {PSN_W{1'b0}}) && !d[PSN_W-1];
        end
    endfunction

    // ---------------------------------------------------------------------------------------------
    // Match, merge and allocation
    // ---------------------------------------------------------------------------------------------
    // A Read response merges only as the next response of a response job (rsp_next below);
    // otherwise it takes a new job with a placement slot
    wire ev_is_rsp = (READ_RESP != 0) && (ev_kind == K_RSP);
    wire ev_chk = (ev_kind == K_TMO);
    wire ev_rsp = (ev_kind == K_ACK) || (ev_kind == K_NAK_SEQ) || (ev_kind == K_NAK_ERR) ||
        (ev_kind == K_RNR) || ev_is_rsp;
    // NAKs and RNR NAKs received (a Read response is not one, nor is an implied NAK)
    wire ev_nak = (ev_kind == K_NAK_SEQ) || (ev_kind == K_NAK_ERR) || (ev_kind == K_RNR);
    wire [NJOBS-1:0] rsp_next;  // the job takes the response as its next one

    genvar j;
    generate
        for (j = 0; j < NJOBS; j = j + 1) begin : g_match
            wire [ PH_W-1:0] ph = ph_reg[PH_W*j+:PH_W];
            wire [QPN_W-1:0] q = qpn_reg[QPN_W*j+:QPN_W];
            assign is_free[j] = (ph == PH_FREE);
            assign mergeable[j] = !is_free[j] && (ph != PH_DROP) && !flush_reg[j] && !closed_reg[j];
            assign same_q[j] = !is_free[j] && (q == ev_qpn);
            assign match[j] = mergeable[j] && same_q[j];
            assign fl_busy[j] = !is_free[j] && (q == fl_qpn);
            assign ntc_hit[j] = ntc_v && !is_free[j] && (q == ntc_qpn);
            assign pn_vec[2*PSN_W*j+:2*PSN_W] = {ub_reg[PSN_W*j+:PSN_W], npsn_reg[PSN_W*j+:PSN_W]};
            // una_psn as the job's classifications left it: the boundary forced by an accepted
            // response or an implied NAK, else the context's
            assign una_vec[PSN_W*j+:PSN_W] = force_reg[j] ? fval_reg[PSN_W*j+:PSN_W] :
                w9_reg[64*j+W9_UNA+:PSN_W];
            assign tn_vec[TN_W*j+:TN_W] = {tail_reg[RSLOT_W*j+:RSLOT_W], npend_reg[NP_W*j+:NP_W]};
            assign is_calc[j] = (ph == PH_CALC);
            assign is_alloc[j] = (ph == PH_ALLOC);
            assign is_read[j] = (ph == PH_READ);
            assign past_ctx[j] = (ph == PH_CALC) || (ph == PH_WALK) || (ph == PH_READ) ||
                (ph == PH_FIN);
            assign full[j] = (nrsp_reg[CNT_W*j+:CNT_W] == CNT_MAX) ||
                (nnak_reg[CNT_W*j+:CNT_W] == CNT_MAX);
            // The next response of a response job: its PSN follows the job's last response, and
            // that one was not a Read's last (the job would complete the Read) nor the job hit by
            // a placement or re-read error. Each term is a register or a comparison with the
            // event in parallel with the QPN match, so the merge select is no deeper than for an
            // ACK.
            assign rsp_next[j] = rsp_reg[j] && open_reg[j] && !flag_reg[6*j+F_DMAERR] &&
                (nexp_reg[PSN_W*j+:PSN_W] == ev_ub) && !full[j];
        end
    endgenerate

    wire              free_any;
    wire [SLOT_W-1:0] free_idx;
    wire [ NJOBS-1:0] free_onehot;

    omr_prio_enc #(
        .N(NJOBS)
    ) u_free_enc (
        .in        (is_free),
        .out_valid (free_any),
        .out_idx   (free_idx),
        .out_onehot(free_onehot)
    );

    // A second free slot besides the lowest one
    wire free_two = |(is_free & ~free_onehot);

    // match has at most one bit set (checked): it is the one-hot merge select
    wire match_any = |match;
    // The matched job's boundary and next_psn (selected below)
    wire [PSN_W-1:0] m_ub;
    wire [PSN_W-1:0] m_npsn;
    // A response whose boundary lies past the matched job's next_psn, once the job has read it
    // (calculation phase on), is not merged: its cap would drop the PSNs the segmenter sent after
    // that read. It waits until the job has finished and starts a job with a fresh context read.
    wire ev_past_cap = ev_rsp && (|(match & past_ctx)) && psn_before(m_npsn, ev_ub);
    // A timer check merges only into a job whose context read is still to be issued: the
    // segmenter's arm that the wheel dropped for this QP (armed already) came before the check,
    // after the segmenter's write of words 6-8, so only a read issued after the check is sure to
    // see every packet that arm stands for. Otherwise the check takes a new job, which reads
    // after the QP's older jobs are freed, as a response does.
    wire ev_chk_late = ev_chk && (|(match & ~is_alloc));
    wire ev_own = ev_is_rsp || ev_chk_late;
    wire ev_merge_ack = ev_valid && match_any && !(|(match & full)) && !ev_past_cap && !ev_own;
    // A Read response in sequence merges into its QP's newest job (no context read, no re-read:
    // it is classified against the job's context and the WQE its walk stopped at); it needs a
    // placement slot only
    wire [NJOBS-1:0] rsp_merge_oh = {NJOBS{ev_valid && ev_is_rsp && rdq_free_valid}} & match &
        rsp_next;
    wire rsp_merge = |rsp_merge_oh;
    wire ev_merge = ev_merge_ack || rsp_merge;
    // One free slot is kept for flush requests: an event takes a slot only while another one is
    // free, so a flush always finds one once a job frees (the completion unit takes a QP error
    // only as its flush is accepted, and the write-back of a QP error waits for room in the
    // QP-error queue)
    wire ev_alloc = ev_valid && free_two &&
        (ev_is_rsp ? (rdq_free_valid && !rsp_merge) : (!match_any || ev_chk_late));
    // A flush takes a slot at once; its context read waits until the QP's older jobs are freed
    wire fl_alloc = fl_valid && free_any && !ev_alloc;
    wire [NJOBS-1:0] merge_ack_oh = ev_merge_ack ? match : {NJOBS{1'b0}};
    wire [NJOBS-1:0] merge_oh = merge_ack_oh | rsp_merge_oh;
    // The matched job's boundary and next_psn (one merge per cycle): moved, and the new capped
    // boundary (next_psn is valid from the settle phase on; before it ubx is not used)
    wire [SLOT_W-1:0] match_idx = oh_idx(match);
    wire [SLOT_W-1:0] calc_idx = oh_idx(is_calc);

    omr_ack_sel #(
        .W(2 * PSN_W),
        .N(NJOBS)
    ) u_merge_sel (
        .in (pn_vec),
        .idx(match_idx),
        .out({m_ub, m_npsn})
    );

    wire             m_later = !(|(has_ub_reg & match)) || psn_before(m_ub, ev_ub);
    wire [PSN_W-1:0] cap_ev = psn_before(m_npsn, ev_ub) ? m_npsn : ev_ub;
    // A merged Read response moves no boundary: it releases nothing past the WQE its job's walk
    // stopped at (the release never passes an outstanding Read)
    wire [NJOBS-1:0] moved = merge_ack_oh & {NJOBS{m_later && ev_rsp}};

    // The job in the settle phase (at most one: it enters from the context response, one per
    // cycle, and stays one cycle): its capped boundary
    wire [PSN_W-1:0] c_ub;
    wire [PSN_W-1:0] c_npsn;

    omr_ack_sel #(
        .W(2 * PSN_W),
        .N(NJOBS)
    ) u_calc_sel (
        .in (pn_vec),
        .idx(calc_idx),
        .out({c_ub, c_npsn})
    );

    wire [PSN_W-1:0] cap_own = psn_before(c_npsn, c_ub) ? c_npsn : c_ub;
    assign ev_ready  = ev_merge || ev_alloc;
    assign rdq_alloc = (ev_alloc && ev_is_rsp) || rsp_merge;
    assign fl_ready  = fl_alloc;

    // ---------------------------------------------------------------------------------------------
    // Picks: context read, walk, write-back, drop report (lowest slot first)
    // ---------------------------------------------------------------------------------------------
    wire [NJOBS-1:0] rd_req;
    wire [NJOBS-1:0] walk_req;
    wire [NJOBS-1:0] fin_req;
    wire [NJOBS-1:0] drop_req;
    wire [NJOBS-1:0] rewalk;
    // Response jobs: every response classified (none pending); head classified with responses
    // pending (advance to the next); head to classify from the stop WQE the walk saw
    wire [NJOBS-1:0] cls_done;
    wire [NJOBS-1:0] adv_req;
    wire [NJOBS-1:0] cont_req;

    generate
        for (j = 0; j < NJOBS; j = j + 1) begin : g_req
            wire [PH_W-1:0] ph = ph_reg[PH_W*j+:PH_W];
            // An ended job issues no context read, no re-read and no write-back
            assign rd_req[j]   = (ph == PH_ALLOC) && !end_reg[j] &&
                (pred_reg[NJOBS*j+:NJOBS] == {NJOBS{1'b0}});
            assign walk_req[j] = (ph == PH_WALK) && !end_reg[j];
            // A job merged into in this cycle, or whose boundary moved after its walk (it walks
            // again), waits
            assign rewalk[j] = moved_reg[j] && !flag_reg[6*j+F_DMAERR] && !flush_reg[j];
            // A job whose decision may be a QP error is passed over while the QP-error queue is
            // full, so the others (flushes among them) still write back. A job older than a
            // flush of its QP reports no QP error (its QP is in the error path already), so the
            // flush, which waits for it, never waits for that queue.
            wire [5:0] fl = flag_reg[6*j+:6];
            wire err_kind = fl[F_SEQ] || fl[F_TMO] || fl[F_RNR] || fl[F_RERR] || fl[F_DMAERR] ||
                impl_reg[j];
            wire may_err = !flush_reg[j] && !flc_reg[j] && err_kind;
            wire pend = (npend_reg[NP_W*j+:NP_W] != {NP_W{1'b0}});
            assign cls_done[j] = !rsp_reg[j] || (cls_reg[j] && !pend);
            assign adv_req[j] = rsp_reg[j] && cls_reg[j] && pend;
            assign cont_req[j] = rsp_reg[j] && seen_reg[j] && !cls_reg[j] && !cq_reg[j];
            assign fin_req[j]  = (ph == PH_FIN) && !end_reg[j] && !merge_oh[j] && !rewalk[j] &&
                cls_done[j] && !pwait_reg[j] && (fin_err_room || !may_err);
            assign drop_req[j] = (ph == PH_DROP) && (nrsp_reg[CNT_W*j+:CNT_W] != {CNT_W{1'b0}});
        end
    endgenerate

    wire [ NJOBS-1:0] rd_onehot;
    wire              walk_any;
    wire [SLOT_W-1:0] walk_idx;
    wire [ NJOBS-1:0] walk_onehot;
    wire [ NJOBS-1:0] fin_onehot;
    wire              drop_any;
    wire [SLOT_W-1:0] drop_idx;
    wire [ NJOBS-1:0] drop_onehot;

    omr_prio_enc #(
        .N(NJOBS)
    ) u_rd_enc (
        .in        (rd_req),
        .out_valid (rd_any),
        .out_idx   (rd_idx),
        .out_onehot(rd_onehot)
    );

    omr_prio_enc #(
        .N(NJOBS)
    ) u_walk_enc (
        .in        (walk_req),
        .out_valid (walk_any),
        .out_idx   (walk_idx),
        .out_onehot(walk_onehot)
    );

    omr_prio_enc #(
        .N(NJOBS)
    ) u_fin_enc (
        .in        (fin_req),
        .out_valid (fin_any),
        .out_idx   (fin_idx),
        .out_onehot(fin_onehot)
    );

    omr_prio_enc #(
        .N(NJOBS)
    ) u_drop_enc (
        .in        (drop_req),
        .out_valid (drop_any),
        .out_idx   (drop_idx),
        .out_onehot(drop_onehot)
    );

    omr_ack_sel #(
        .W(QPN_W),
        .N(NJOBS)
    ) u_rd_sel (
        .in (qpn_reg),
        .idx(rd_idx),
        .out(rd_qpn)
    );

    // Advance: a job whose head is classified takes its first pending response as the new head
    // (one job per cycle); the slot behind that one is read from the slot table, where it was
    // written when it merged (it is pending, so its slot was not freed since)
    wire               adv_any;
    wire [ SLOT_W-1:0] adv_idx;
    wire [  NJOBS-1:0] adv_onehot;
    wire [RSLOT_W-1:0] adv_nslot;
    wire [RSLOT_W-1:0] adv_nxt;

    omr_prio_enc #(
        .N(NJOBS)
    ) u_adv_enc (
        .in        (adv_req),
        .out_valid (adv_any),
        .out_idx   (adv_idx),
        .out_onehot(adv_onehot)
    );

    omr_ack_sel #(
        .W(RSLOT_W),
        .N(NJOBS)
    ) u_adv_sel (
        .in (nslot_reg),
        .idx(adv_idx),
        .out(adv_nslot)
    );

    omr_ack_sel #(
        .W(RSLOT_W),
        .N(RSLOTS)
    ) u_adv_nxt_sel (
        .in (snxt_reg),
        .idx(adv_nslot),
        .out(adv_nxt)
    );

    // Classification of a head from the stop WQE the job's walk saw (the stop beat itself goes
    // first: omr_ack_rsp takes one job per cycle)
    wire              cont_any;
    wire [SLOT_W-1:0] cont_idx;
    wire [ NJOBS-1:0] cont_onehot;

    omr_prio_enc #(
        .N(NJOBS)
    ) u_cont_enc (
        .in        (cont_req),
        .out_valid (cont_any),
        .out_idx   (cont_idx),
        .out_onehot(cont_onehot)
    );

    // The job that merges a response: its last pending slot and pending count, for the slot
    // table's link
    wire [RSLOT_W-1:0] mrg_tail;
    wire [   NP_W-1:0] mrg_npend;

    omr_ack_sel #(
        .W(TN_W),
        .N(NJOBS)
    ) u_mrg_sel (
        .in (tn_vec),
        .idx(match_idx),
        .out({mrg_tail, mrg_npend})
    );

    // ---------------------------------------------------------------------------------------------
    // Context response
    // ---------------------------------------------------------------------------------------------
    wire [SLOT_W-1:0] rsp_idx = ctx_rsp_tag[SLOT_W-1:0];
    wire [2:0] rsp_state = ctx_rsp_data[`OMR_CTX_STATE_LSB+:`OMR_QPS_W];
    wire rsp_rts = (rsp_state == `OMR_QPS_RTS);
    // A flush is sent only after the completion unit set the error state, so a flush that finds
    // another state was of a QP created again (or taken out of the error state) since: dropped
    wire rsp_err = (rsp_state == `OMR_QPS_ERROR);
    wire [PSN_W-1:0] rsp_una = ctx_rsp_data[`OMR_CTX_UNA_PSN_LSB+:PSN_W];
    // MTU code clamped to 256 bytes .. MAX_MTU (the segmenter's rule)
    wire [2:0] rsp_mtu_raw = ctx_rsp_data[`OMR_CTX_MTU_LSB+:3];
    wire [2:0] rsp_mtu = (rsp_mtu_raw < `OMR_MTU_256) ? `OMR_MTU_256 :
        ((rsp_mtu_raw > MTU_CODE_MAX) ? MTU_CODE_MAX : rsp_mtu_raw);
    // Word 8's replay_seen and word 15's replay_seq read in one line: the segmenter has not yet
    // taken the last replay decision when they differ
    wire rsp_rpend = ctx_rsp_data[`OMR_CTX_REPLAY_SEEN_LSB+:`OMR_REPLAY_SEQ_W] !=
        ctx_rsp_data[`OMR_CTX_REPLAY_SEQ_LSB+:`OMR_REPLAY_SEQ_W];
    wire [15:0] rsp_limits = {
        3'd0,
        ctx_rsp_data[`OMR_CTX_TIMEOUT_LSB+:5],
        1'b0,
        ctx_rsp_data[`OMR_CTX_RNR_LIMIT_LSB+:3],
        1'b0,
        ctx_rsp_data[`OMR_CTX_RETRY_LIMIT_LSB+:3]
    };

    // ---------------------------------------------------------------------------------------------
    // Walk pick: another re-read while WQEs may be covered (flush: up to sq_pi), else done.
    // Segments: the least of READ_SEGS, the PSNs (or flush segments) left and the ring's end.
    // ---------------------------------------------------------------------------------------------
    localparam WK_W = BASE_W + 4 + SQ_W + PSN_W + PSN_W + SQ_W + PSN_W;
    wire [NJOBS*WK_W-1:0] wk_vec;
    wire [     PSN_W-1:0] wk_wpsn;
    wire [      SQ_W-1:0] wk_sqd;
    wire [     PSN_W-1:0] wk_ubx;
    wire [      SQ_W-1:0] wk_sqpi;
    wire [           3:0] wk_log;
    wire [    BASE_W-1:0] wk_base;
    wire [     PSN_W-1:0] wk_npsn;

    generate
        for (j = 0; j < NJOBS; j = j + 1) begin : g_wk_vec
            assign wk_vec[WK_W*j+:WK_W] = {
                sqb_reg[BASE_W*j+:BASE_W],
                sqlog_reg[4*j+:4],
                sqpi_reg[SQ_W*j+:SQ_W],
                ubx_reg[PSN_W*j+:PSN_W],
                w9_reg[64*j+W9_WPSN+:PSN_W],
                w9_reg[64*j+W9_SQD+:SQ_W],
                npsn_reg[PSN_W*j+:PSN_W]
            };
        end
    endgenerate

    omr_ack_sel #(
        .W(WK_W),
        .N(NJOBS)
    ) u_walk_sel (
        .in (wk_vec),
        .idx(walk_idx),
        .out({wk_base, wk_log, wk_sqpi, wk_ubx, wk_wpsn, wk_sqd, wk_npsn})
    );

    wire wk_flush = flush_reg[walk_idx];
    wire wk_err = flag_reg[6*walk_idx+F_DMAERR];
    // PSNs left before ubx; none when ubx is at or before una_wqe_psn (a duplicate response, or
    // an ACK older than the releases, whose boundary lies behind the WQE at sq_done: the modular
    // difference would be about 2^24 and cover that WQE)
    wire [PSN_W-1:0] wk_diff_psn = wk_ubx - wk_wpsn;
    wire [PSN_W-1:0] wk_left_psn = psn_before(wk_wpsn, wk_ubx) ? wk_diff_psn : {PSN_W{1'b0}};
    wire [SQ_W-1:0] wk_left_seg = wk_sqpi - wk_sqd;
    wire [SQ_W-1:0] wk_mask = ~({SQ_W{1'b1}} << wk_log);
    wire [SQ_W-1:0] wk_idx = wk_sqd & wk_mask;
    wire [SQ_W:0] wk_to_end = ({1'b0, wk_mask} + 1'b1) - {1'b0, wk_idx};
    // A response job reads on until it has seen the control segment where its walk stops,
    // while a WQE is outstanding (una_wqe_psn before next_psn)
    wire wk_rsp_more = rsp_reg[walk_idx] && !seen_reg[walk_idx] && psn_before(wk_wpsn, wk_npsn);
    wire wk_need = !wk_err && (wk_flush ? (wk_left_seg != {SQ_W{1'b0}}) : (psn_before(
        wk_wpsn, wk_ubx
    ) || wk_rsp_more));
    // A job's first request reads one segment (the control segment at sq_done is all that an ACK
    // inside one long WQE needs); after a release, or in a flush, up to READ_SEGS
    wire wk_wide = wk_flush || rel_reg[walk_idx];
    wire [4:0] wk_max = wk_wide ? READ_MAX : 5'd1;
    wire [      4:0] wk_n_calc = wk_flush ? ((wk_left_seg < {11'd0, wk_max}) ?
        wk_left_seg[4:0] : wk_max) : ((wk_left_psn < {19'd0, wk_max}) ? wk_left_psn[4:0] :
        wk_max);
    // no PSN left: a response job's read of the control segment at sq_done
    wire [4:0] wk_n_left = (wk_n_calc == 5'd0) ? 5'd1 : wk_n_calc;
    wire [4:0] wk_n = (wk_to_end < {12'd0, wk_n_left}) ? wk_to_end[4:0] : wk_n_left;
    wire wk_take = walk_any && (rq_ready || !wk_need);

    assign rq_valid = walk_any && wk_need;
    assign rq_slot  = walk_idx;
    assign rq_idx   = wk_idx;
    assign rq_nseg  = wk_n;
    assign rq_base  = wk_base;
    assign job_mtu  = mtu_reg;

    // ---------------------------------------------------------------------------------------------
    // Release step on a parsed beat of job p_slot
    // ---------------------------------------------------------------------------------------------
    localparam PS_W = PSN_W + SQ_W + PSN_W + PSN_W + SQ_W + SQ_W + QPN_W + 16 + 8 + PSN_W;
    wire [NJOBS*PS_W-1:0] ps_vec;
    wire [     NJOBS-1:0] p_oh = {{(NJOBS - 1) {1'b0}}, p_valid} << p_slot;
    wire [     PSN_W-1:0] ps_wpsn;
    wire [      SQ_W-1:0] ps_sqd;
    wire [     PSN_W-1:0] ps_msn;
    wire [     PSN_W-1:0] ps_rem;
    wire [      SQ_W-1:0] ps_pos;
    wire [      SQ_W-1:0] ps_sqpi;
    wire [     QPN_W-1:0] ps_qpn;
    wire [          15:0] ps_scq;
    wire [           7:0] ps_fl_status;
    wire [     PSN_W-1:0] ps_una;

    generate
        for (j = 0; j < NJOBS; j = j + 1) begin : g_ps_vec
            assign ps_vec[PS_W*j+:PS_W] = {
                w9_reg[64*j+W9_WPSN+:PSN_W],
                w9_reg[64*j+W9_SQD+:SQ_W],
                w15_reg[64*j+W15_MSN+:PSN_W],
                rem_reg[PSN_W*j+:PSN_W],
                pos_reg[SQ_W*j+:SQ_W],
                sqpi_reg[SQ_W*j+:SQ_W],
                qpn_reg[QPN_W*j+:QPN_W],
                scq_reg[16*j+:16],
                fl_status_reg[8*j+:8],
                w9_reg[64*j+W9_UNA+:PSN_W]
            };
        end
    endgenerate

    omr_ack_sel #(
        .W(PS_W),
        .N(NJOBS)
    ) u_ps_sel (
        .in(ps_vec),
        .idx(p_slot),
        .out({
            ps_wpsn, ps_sqd, ps_msn, ps_rem, ps_pos, ps_sqpi, ps_qpn, ps_scq, ps_fl_status, ps_una
        })
    );

    wire             ps_flush = flush_reg[p_slot];
    // A stopped walk, a re-read error or an ended job releases nothing more (an ended job's
    // beats are drained: no release, no CQE, no classification)
    wire [NJOBS-1:0] halt_vec;
    generate
        for (j = 0; j < NJOBS; j = j + 1) begin : g_halt
            assign halt_vec[j] = stop_reg[j] || flag_reg[6*j+F_DMAERR] || end_reg[j];
        end
    endgenerate
    wire ps_halt = halt_vec[p_slot];
    wire ps_in_read = |(p_oh & is_read);
    wire ps_at_ctl = p_valid && ps_in_read && p_ctl && !p_err && !ps_halt && (ps_pos == ps_sqd);
    wire [PSN_W-1:0] ps_end = ps_wpsn + p_span;
    // Covered: the span fits in the PSNs left before ubx (an unsigned comparison, so a span of
    // 2^23 or more, as an unwritten segment read as a WQE may give, is never covered)
    wire [PSN_W:0] ps_rem_diff = {1'b0, ps_rem} - {1'b0, p_span};
    wire ps_flush_end = (ps_sqpi == ps_sqd);
    // A Read WQE is released only by its completing job (never covered by a boundary alone)
    wire ps_is_read = (READ_RESP != 0) && (p_op == `OMR_WQE_OP_READ);
    wire ps_cover = ps_flush ? !ps_flush_end :
        (!ps_rem_diff[PSN_W] && (!ps_is_read || compl_reg[p_slot]));
    wire ps_rel = ps_at_ctl && ps_cover;
    wire ps_stop = (ps_at_ctl && !ps_cover) || (p_valid && p_err);
    // The walk stops at a control segment: a Read's sets the barrier, a response job's is
    // classified (once)
    wire ps_stop_ctl = ps_at_ctl && !ps_cover && !ps_flush;
    wire ps_bar_set = ps_stop_ctl && ps_is_read;
    wire [PSN_W-1:0] ps_bar = psn_before(ps_una, ps_wpsn) ? ps_wpsn : ps_una;
    wire ps_cls = ps_stop_ctl && rsp_reg[p_slot] && !seen_reg[p_slot] && !cls_reg[p_slot];
    // A flush whose re-read fails completes every WQE left up to sq_pi with one error CQE that
    // names sq_pi (the WQEs cannot be read, so neither their count nor their wr_id is known)
    wire ps_unread = p_valid && ps_in_read && p_err && ps_flush && !ps_halt && !ps_flush_end;
    // Fields advanced by a release: sq_done, una_wqe_psn (word 9), msn_done (word 15)
    wire [SQ_W-1:0] ps_sqd_new = ps_sqd + {{(SQ_W - 3) {1'b0}}, p_nseg};
    wire [PSN_W-1:0] ps_msn_new = ps_msn + 1'b1;

    assign cqe_valid = (ps_rel && (ps_flush || p_signaled)) || ps_unread;
    assign cqe_qpn = ps_qpn;
    assign cqe_cqn = ps_scq;
    assign cqe_status = !ps_flush ? `OMR_CQS_SUCCESS :
        (fl_first_reg[p_slot] ? ps_fl_status : `OMR_CQS_WR_FLUSH_ERR);
    assign cqe_wqe_idx = ps_unread ? ps_sqpi : ps_sqd;
    assign cqe_unread = ps_unread;
    assign rel_pulse = ps_rel;

    // Into the classification stages: a response job's stop beat, else the pick of a head
    // advanced from its merged responses
    wire              stop_valid = p_valid && ps_in_read && ps_cls;
    wire              s1_take = stop_valid || cont_any;
    wire [SLOT_W-1:0] s1_slot = stop_valid ? p_slot : cont_idx;

    // ---------------------------------------------------------------------------------------------
    // Job next state: the stages act on jobs in different phases, except merges, which may meet
    // any stage of their job (they touch only the input fields and moved_reg)
    // ---------------------------------------------------------------------------------------------
    // Classification results and placement reports, by job
    wire              res_valid;
    wire [SLOT_W-1:0] res_slot;
    wire              res_force;
    wire [ PSN_W-1:0] res_fval;
    wire              res_pwait;
    wire              res_seq;
    wire              res_inext;
    wire [ NJOBS-1:0] res_oh = {{(NJOBS - 1) {1'b0}}, res_valid} << res_slot;
    wire [ NJOBS-1:0] pld_oh;

    generate
        for (j = 0; j < NJOBS; j = j + 1) begin : g_pld
            assign pld_oh[j] = pl_done_valid && pwait_reg[j] &&
                (rslot_reg[RSLOT_W*j+:RSLOT_W] == pl_done_slot);
        end
    endgenerate

    generate
        for (j = 0; j < NJOBS; j = j + 1) begin : g_job
            wire [PH_W-1:0] ph = ph_reg[PH_W*j+:PH_W];
            wire alloc_j = ev_alloc && free_onehot[j];
            wire flalloc_j = fl_alloc && free_onehot[j];
            wire merge_j = merge_oh[j];
            wire rd_j = rd_load && rd_onehot[j];
            wire rsp_j = ctx_rsp_valid && (rsp_idx == j) && (ph == PH_CTX);
            wire walk_j = wk_take && walk_onehot[j];
            wire ps_j = p_valid && (p_slot == j) && (ph == PH_READ);
            wire fin_j = fin_done && fin_onehot[j];
            wire drop_j = drop_any && drop_onehot[j];
            wire [CNT_W-1:0] nrsp = nrsp_reg[CNT_W*j+:CNT_W];
            wire res_j = res_oh[j];
            wire pld_j = pld_oh[j];
            wire [PSN_W-1:0] q_next = rq_reg[PSN_W*j+:PSN_W] + 1'b1;
            wire mrg_j = rsp_merge_oh[j];
            wire adv_j = adv_any && adv_onehot[j];
            wire s1_j = s1_take && (s1_slot == j);
            wire [NP_W-1:0] npend = npend_reg[NP_W*j+:NP_W];
            // A response, a check that could not merge and a flush read the context after every
            // older job of their QP is freed
            wire [NJOBS-1:0] pred_init = (alloc_j && ev_own) ? same_q :
                (flalloc_j ? fl_busy : {NJOBS{1'b0}});

            always @* begin
                ph_next[PH_W*j+:PH_W] = ph;
                if (alloc_j || flalloc_j) begin
                    ph_next[PH_W*j+:PH_W] = PH_ALLOC;
                end else if (rd_j) begin
                    ph_next[PH_W*j+:PH_W] = PH_CTX;
                end else if (rsp_j) begin
                    ph_next[PH_W*j+:PH_W] = (!end_reg[j] && (flush_reg[j] ? rsp_err : rsp_rts)) ?
                        PH_CALC : PH_DROP;
                end else if (ph == PH_CALC) begin
                    ph_next[PH_W*j+:PH_W] = PH_WALK;
                end else if (walk_j) begin
                    ph_next[PH_W*j+:PH_W] = wk_need ? PH_READ : PH_FIN;
                end else if (ps_j && p_last) begin
                    ph_next[PH_W*j+:PH_W] = (stop_reg[j] || ps_stop) ? PH_FIN : PH_WALK;
                end else if ((ph == PH_FIN) && rewalk[j]) begin
                    ph_next[PH_W*j+:PH_W] = PH_WALK;
                end else if ((ph == PH_DROP) && cls_done[j] && ((nrsp == {CNT_W{1'b0}}) ||
                                                           (drop_j && (nrsp == 8'd1)))) begin
                    ph_next[PH_W*j+:PH_W] = PH_FREE;
                end else if (end_reg[j] && ((ph == PH_ALLOC) || (ph == PH_WALK) ||
                                            (ph == PH_FIN))) begin
                    // Ended at a safe boundary (no read in flight): dropped like a job whose QP
                    // is not in ready-to-send (its responses reported and decided as QP_STATE)
                    ph_next[PH_W*j+:PH_W] = PH_DROP;
                end
                // The write-back pick frees the job: exclusive with every case above (a picked
                // job is in the write-back phase, not moving, not ended), and the latest signal
                // (omr_ack_decide's load), so it is applied last, as a mask (PH_FREE is zero)
                ph_next[PH_W*j+:PH_W] = ph_next[PH_W*j+:PH_W] & {PH_W{!fin_j}};
            end

            // Ended bit
            always @(posedge clk) begin
                if (rst) begin
                    end_reg[j] <= 1'b0;
                end else if (alloc_j) begin
                    end_reg[j] <= ev_end;
                end else if (flalloc_j) begin
                    end_reg[j] <= fl_end;
                end else if (ntc_hit[j]) begin
                    end_reg[j] <= 1'b1;
                end
            end

            // Input fields: written at allocation, advanced by merges
            always @(posedge clk) begin
                if (alloc_j || flalloc_j) begin
                    qpn_reg[QPN_W*j+:QPN_W] <= alloc_j ? ev_qpn : fl_qpn;
                    ub_reg[PSN_W*j+:PSN_W] <= ev_ub;
                    msn_reg[PSN_W*j+:PSN_W] <= ev_msn;
                    has_ub_reg[j] <= alloc_j && ev_rsp;
                    nrsp_reg[CNT_W*j+:CNT_W] <= {{(CNT_W - 1) {1'b0}}, alloc_j && ev_rsp};
                    nnak_reg[CNT_W*j+:CNT_W] <= {{(CNT_W - 1) {1'b0}}, alloc_j && ev_nak};
                    flag_reg[6*j+:6] <= alloc_j ? {
                        ev_kind == K_PLERR,
                        ev_kind == K_NAK_ERR,
                        ev_kind == K_RFIRE,
                        ev_kind == K_RNR,
                        ev_kind == K_TMO,
                        ev_kind == K_NAK_SEQ
                    } : 6'd0;
                    rnr_code_reg[5*j+:5] <= ev_code;
                    rerr_code_reg[2*j+:2] <= ev_code[1:0];
                    flush_reg[j] <= flalloc_j;
                    fl_first_reg[j] <= 1'b1;
                    fl_status_reg[8*j+:8] <= fl_status;
                end else begin
                    if (moved[j]) begin
                        ub_reg[PSN_W*j+:PSN_W]  <= ev_ub;
                        msn_reg[PSN_W*j+:PSN_W] <= ev_msn;
                        has_ub_reg[j]           <= 1'b1;
                    end else if (rsp_j && !has_ub_reg[j]) begin
                        ub_reg[PSN_W*j+:PSN_W] <= rsp_una;
                    end
                    if (merge_j) begin
                        nrsp_reg[CNT_W*j+:CNT_W] <= nrsp + {{(CNT_W - 1) {1'b0}}, ev_rsp};
                        nnak_reg[CNT_W*j+:CNT_W] <= nnak_reg[CNT_W*j+:CNT_W] + {
                            {(CNT_W - 1) {1'b0}}, ev_nak
                        };
                        if (ev_kind == K_NAK_SEQ) begin
                            flag_reg[6*j+F_SEQ] <= 1'b1;
                        end
                        if (ev_kind == K_TMO) begin
                            flag_reg[6*j+F_TMO] <= 1'b1;
                        end
                        if (ev_kind == K_RNR) begin
                            flag_reg[6*j+F_RNR]  <= 1'b1;
                            rnr_code_reg[5*j+:5] <= ev_code;
                        end
                        if (ev_kind == K_RFIRE) begin
                            flag_reg[6*j+F_RFIRE] <= 1'b1;
                        end
                        if (ev_kind == K_NAK_ERR) begin
                            flag_reg[6*j+F_RERR]  <= 1'b1;
                            rerr_code_reg[2*j+:2] <= ev_code[1:0];
                        end
                        if (ev_kind == K_PLERR) begin
                            flag_reg[6*j+F_DMAERR] <= 1'b1;
                        end
                    end else if (drop_j) begin
                        nrsp_reg[CNT_W*j+:CNT_W] <= nrsp - 1'b1;
                    end
                    if ((ps_j && p_err) || (pld_j && pl_done_err)) begin
                        flag_reg[6*j+F_DMAERR] <= 1'b1;
                    end
                    if (pld_j && !pl_done_err) begin
                        // the completing walk's boundary: the end of the Read
                        ub_reg[PSN_W*j+:PSN_W] <= q_next;
                    end
                    if (ps_j && (ps_rel || ps_unread) && ps_flush) begin
                        fl_first_reg[j] <= 1'b0;
                    end
                end
            end

            // Capped boundary: follows a moving merge at once, and is set in the settle phase
            always @(posedge clk) begin
                if (pld_j && !pl_done_err) begin
                    ubx_reg[PSN_W*j+:PSN_W] <= q_next;
                end else if (moved[j]) begin
                    ubx_reg[PSN_W*j+:PSN_W] <= cap_ev;
                end else if (ph == PH_CALC) begin
                    ubx_reg[PSN_W*j+:PSN_W] <= cap_own;
                end
            end

            // Boundary moved after the last walk pick: set by a moving merge (wins), cleared by the
            // walk pick (the release step counts PSNs left from the pick, so a moved boundary
            // takes effect at the next pick)
            always @(posedge clk) begin
                if (alloc_j || flalloc_j) begin
                    moved_reg[j] <= 1'b0;
                end else if (moved[j] || (pld_j && !pl_done_err)) begin
                    moved_reg[j] <= 1'b1;
                end else if (walk_j) begin
                    moved_reg[j] <= 1'b0;
                end
            end

            // Read response fields and state
            always @(posedge clk) begin
                if (rst) begin
                    rsp_reg[j]               <= 1'b0;
                    closed_reg[j]            <= 1'b0;
                    seen_reg[j]              <= 1'b0;
                    cls_reg[j]               <= 1'b0;
                    force_reg[j]             <= 1'b0;
                    pwait_reg[j]             <= 1'b0;
                    compl_reg[j]             <= 1'b0;
                    impl_reg[j]              <= 1'b0;
                    inext_reg[j]             <= 1'b0;
                    flc_reg[j]               <= 1'b0;
                    bar_v_reg[j]             <= 1'b0;
                    open_reg[j]              <= 1'b0;
                    cq_reg[j]                <= 1'b0;
                    npend_reg[NP_W*j+:NP_W]  <= {NP_W{1'b0}};
                    pred_reg[NJOBS*j+:NJOBS] <= {NJOBS{1'b0}};
                end else if (alloc_j || flalloc_j) begin
                    rsp_reg[j]               <= alloc_j && ev_is_rsp;
                    closed_reg[j]            <= alloc_j && ev_end;
                    seen_reg[j]              <= 1'b0;
                    cls_reg[j]               <= 1'b0;
                    force_reg[j]             <= 1'b0;
                    pwait_reg[j]             <= 1'b0;
                    compl_reg[j]             <= 1'b0;
                    impl_reg[j]              <= 1'b0;
                    inext_reg[j]             <= 1'b0;
                    flc_reg[j]               <= 1'b0;
                    bar_v_reg[j]             <= 1'b0;
                    // a Read's last response (LAST or ONLY) ends the merges: its job completes
                    open_reg[j]              <= alloc_j && ev_is_rsp && !ev_rpos[0];
                    cq_reg[j]                <= 1'b0;
                    npend_reg[NP_W*j+:NP_W]  <= {NP_W{1'b0}};
                    pred_reg[NJOBS*j+:NJOBS] <= pred_init;
                end else begin
                    // cleared the cycle after an older job is freed (a job freed at this edge
                    // is still set in same_q; the registered phase clears it next): the free
                    // phase is a register, so no pick or decision path reaches pred_reg
                    pred_reg[NJOBS*j+:NJOBS] <= pred_reg[NJOBS*j+:NJOBS] & ~is_free;
                    // An ended event or flush leaves the other jobs of its QP as they are; an
                    // ended job accepts no merges
                    if ((ev_alloc && ev_own && !ev_end && same_q[j]) ||
                        (fl_alloc && !fl_end && fl_busy[j]) || ntc_hit[j]) begin
                        closed_reg[j] <= 1'b1;
                    end
                    if (fl_alloc && !fl_end && fl_busy[j]) begin
                        flc_reg[j] <= 1'b1;
                    end
                    if (ps_j && ps_cls) begin
                        seen_reg[j] <= 1'b1;
                    end
                    if (mrg_j) begin
                        open_reg[j] <= !ev_rpos[0];
                    end
                    // pending responses: one more per merge, one less per advance
                    npend_reg[NP_W*j+:NP_W] <= npend + {{(NP_W - 1) {1'b0}}, mrg_j} -
                        {{(NP_W - 1) {1'b0}}, adv_j};
                    // head in the classification stages: from its entry into them to its result
                    if (s1_j) begin
                        cq_reg[j] <= 1'b1;
                    end else if (res_j) begin
                        cq_reg[j] <= 1'b0;
                    end
                    if (adv_j) begin
                        cls_reg[j] <= 1'b0;
                    end else if (res_j) begin
                        cls_reg[j] <= 1'b1;
                    end
                    if (res_j) begin
                        // the job's boundary is that of its latest accepted response or implied
                        // NAK; a drop (DUP, UNEXPECTED, MALFORMED) leaves it
                        if (res_force) begin
                            force_reg[j] <= 1'b1;
                        end
                        pwait_reg[j] <= res_pwait;
                        // implied NAK: the replay decision from e, once per recovery episode
                        // (omr_ack_decide); one at e + 1 opens a new episode
                        if (res_seq) begin
                            impl_reg[j] <= 1'b1;
                        end
                        if (res_inext) begin
                            inext_reg[j] <= 1'b1;
                        end
                    end else if (pld_j) begin
                        pwait_reg[j] <= 1'b0;
                        compl_reg[j] <= !pl_done_err;
                    end
                    if (walk_j) begin
                        bar_v_reg[j] <= 1'b0;
                    end else if (ps_j && ps_bar_set) begin
                        bar_v_reg[j] <= 1'b1;
                    end
                end
            end

            // Head and pending responses. Merged responses follow the last one by PSN, so the
            // head's PSN steps by one at each advance. When a merge meets the advance of the job's
            // only pending response, the merged one becomes the first pending at once.
            always @(posedge clk) begin
                if (alloc_j) begin
                    rq_reg[PSN_W*j+:PSN_W]        <= ev_ub;
                    rslot_reg[RSLOT_W*j+:RSLOT_W] <= rdq_free_idx;
                end else if (adv_j) begin
                    rq_reg[PSN_W*j+:PSN_W]        <= q_next;
                    rslot_reg[RSLOT_W*j+:RSLOT_W] <= nslot_reg[RSLOT_W*j+:RSLOT_W];
                end
                if (mrg_j && ((npend == {NP_W{1'b0}}) ||
                              (adv_j && (npend == {{(NP_W - 1) {1'b0}}, 1'b1})))) begin
                    nslot_reg[RSLOT_W*j+:RSLOT_W] <= rdq_free_idx;
                end else if (adv_j) begin
                    nslot_reg[RSLOT_W*j+:RSLOT_W] <= adv_nxt;
                end
                if (alloc_j || mrg_j) begin
                    tail_reg[RSLOT_W*j+:RSLOT_W] <= rdq_free_idx;
                    nexp_reg[PSN_W*j+:PSN_W]     <= ev_ub + 1'b1;
                end
                if (res_j && res_force) begin
                    fval_reg[PSN_W*j+:PSN_W] <= res_fval;
                end
                if (ps_j && ps_bar_set) begin
                    bar_reg[PSN_W*j+:PSN_W] <= ps_bar;
                end
            end

            // Context fields: written by the response, advanced by releases
            always @(posedge clk) begin
                if (rsp_j) begin
                    rts_reg[j]                <= rsp_rts;
                    mtu_reg[3*j+:3]           <= rsp_mtu;
                    limits_reg[16*j+:16]      <= rsp_limits;
                    sqb_reg[BASE_W*j+:BASE_W] <= ctx_rsp_data[`OMR_CTX_SQ_BASE_LSB+6+:BASE_W];
                    sqlog_reg[4*j+:4]         <= ctx_rsp_data[`OMR_CTX_SQ_LOG_LSB+:4];
                    scq_reg[16*j+:16]         <= ctx_rsp_data[`OMR_CTX_SCQ_LSB+:16];
                    npsn_reg[PSN_W*j+:PSN_W]  <= ctx_rsp_data[`OMR_CTX_NPSN_LSB+:PSN_W];
                    sqpi_reg[SQ_W*j+:SQ_W]    <= ctx_rsp_data[`OMR_CTX_SQ_PI_LSB+:SQ_W];
                    w9_reg[64*j+:64]          <= ctx_rsp_data[64*`OMR_CTXW_ACK+:64];
                    w15_reg[64*j+:64]         <= ctx_rsp_data[64*`OMR_CTXW_COUNTS+:64];
                    rel_reg[j]                <= 1'b0;
                    rpend_reg[j]              <= rsp_rpend;
                end else if (ps_j && ps_unread) begin
                    // msn_done is not advanced: the count of the unread WQEs is not known
                    w9_reg[64*j+W9_SQD+:SQ_W] <= ps_sqpi;
                    rel_reg[j]                <= 1'b1;
                end else if (ps_j && ps_rel) begin
                    w9_reg[64*j+W9_SQD+:SQ_W] <= ps_sqd_new;
                    if (!ps_flush) begin
                        // a flush leaves una_psn and una_wqe_psn unchanged
                        w9_reg[64*j+W9_WPSN+:PSN_W] <= ps_end;
                    end
                    w15_reg[64*j+W15_MSN+:PSN_W] <= ps_msn_new;
                    rel_reg[j]                   <= 1'b1;
                end
            end

            // Walk position: the first segment of a request, advanced per segment
            always @(posedge clk) begin
                if (walk_j) begin
                    pos_reg[SQ_W*j+:SQ_W]   <= w9_reg[64*j+W9_SQD+:SQ_W];
                    rem_reg[PSN_W*j+:PSN_W] <= wk_left_psn;
                    stop_reg[j]             <= 1'b0;
                end else if (ps_j) begin
                    if (ps_rel) begin
                        rem_reg[PSN_W*j+:PSN_W] <= ps_rem_diff[PSN_W-1:0];
                    end
                    if (p_seg_end) begin
                        pos_reg[SQ_W*j+:SQ_W] <= pos_reg[SQ_W*j+:SQ_W] + 1'b1;
                    end
                    if (ps_stop) begin
                        stop_reg[j] <= 1'b1;
                    end
                end
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (rst) begin
            ph_reg <= {NJOBS{PH_FREE}};
        end else begin
            ph_reg <= ph_next;
        end
    end

    // Slot table: written when a response takes a placement slot (a new job or a merge), and the
    // link from a job's last pending response to the one merged behind it
    generate
        for (j = 0; j < RSLOTS; j = j + 1) begin : g_slot
            always @(posedge clk) begin
                if (rdq_alloc && (rdq_free_idx == j)) begin
                    srpos_reg[2*j+:2]   <= ev_rpos;
                    splen_reg[13*j+:13] <= ev_plen;
                end
                if (rsp_merge && (mrg_npend != {NP_W{1'b0}}) && (mrg_tail == j)) begin
                    snxt_reg[RSLOT_W*j+:RSLOT_W] <= rdq_free_idx;
                end
            end
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Read response classification (omr_ack_rsp): at the stop of a response job's walk, from the
    // stop WQE it saw for a head advanced from the pending responses, or in the write-back phase
    // for one without a stop
    // ---------------------------------------------------------------------------------------------
    wire [NJOBS*PSN_W-1:0] wpsn_vec;
    wire [ NJOBS*SQ_W-1:0] sqd_vec;
    wire [      NJOBS-1:0] fin_cand;
    wire [      NJOBS-1:0] fin_drop;
    wire [      NJOBS-1:0] fin_dmaerr;

    generate
        for (j = 0; j < NJOBS; j = j + 1) begin : g_cand
            wire [PH_W-1:0] ph = ph_reg[PH_W*j+:PH_W];
            // (a drop job never walks again: its boundary moved or not, it only reports)
            assign fin_cand[j] = rsp_reg[j] && !cls_reg[j] && !seen_reg[j] && !merge_oh[j] &&
                (((ph == PH_FIN) && !rewalk[j]) || (ph == PH_DROP));
            // The stop WQE's first PSN and SQ index: una_wqe_psn and sq_done as the walk left them
            // (a stop releases nothing, and a walk again stops at the same WQE until the Read
            // completes)
            assign wpsn_vec[PSN_W*j+:PSN_W] = w9_reg[64*j+W9_WPSN+:PSN_W];
            assign sqd_vec[SQ_W*j+:SQ_W] = w9_reg[64*j+W9_SQD+:SQ_W];
            assign fin_drop[j] = (ph == PH_DROP);
            assign fin_dmaerr[j] = flag_reg[6*j+F_DMAERR];
        end
    endgenerate

    omr_ack_rsp #(
        .QPN_W  (QPN_W),
        .NJOBS  (NJOBS),
        .RSLOT_W(RSLOT_W)
    ) u_rsp (
        .clk          (clk),
        .rst          (rst),
        .s_stop_valid (stop_valid),
        .s_stop_slot  (p_slot),
        .s_stop_read  (ps_is_read),
        .s_stop_span  (p_span),
        .s_stop_len   (p_len),
        .s_stop_nseg  (p_nseg),
        .s_cont_valid (cont_any && !stop_valid),
        .s_cont_slot  (cont_idx),
        .job_q        (rq_reg),
        .job_w        (wpsn_vec),
        .job_sqd      (sqd_vec),
        .slot_rpos    (srpos_reg),
        .slot_plen    (splen_reg),
        .job_una      (una_vec),
        .job_npsn     (npsn_reg),
        .job_mtu      (mtu_reg),
        .job_qpn      (qpn_reg),
        .job_rslot    (rslot_reg),
        .job_sqb      (sqb_reg),
        .job_sqlog    (sqlog_reg),
        .fin_cand     (fin_cand),
        .fin_drop     (fin_drop),
        .fin_dmaerr   (fin_dmaerr),
        .job_end      (end_reg),
        .res_valid    (res_valid),
        .res_slot     (res_slot),
        .res_force    (res_force),
        .res_fval     (res_fval),
        .res_pwait    (res_pwait),
        .res_seq      (res_seq),
        .res_inext    (res_inext),
        .m_dec_valid  (m_dec_valid),
        .m_dec_slot   (m_dec_slot),
        .m_dec_place  (m_dec_place),
        .m_dec_reason (m_dec_reason),
        .m_dec_qpn    (m_dec_qpn),
        .m_dec_last   (m_dec_last),
        .m_dec_sq_base(m_dec_sq_base),
        .m_dec_sq_log (m_dec_sq_log),
        .m_dec_sq_idx (m_dec_sq_idx),
        .m_dec_nseg   (m_dec_nseg),
        .m_dec_off    (m_dec_off)
    );

    // ---------------------------------------------------------------------------------------------
    // Write-back pick: the chosen job's fields (a drop job writes nothing: omr_ack_decide skips a
    // job that is not in ready-to-send and holds no flush)
    // ---------------------------------------------------------------------------------------------
    localparam FN_W = QPN_W + 64 + 64 + 4 * PSN_W + CNT_W + 6 + 5 + 2 + 16 + 2;
    wire [NJOBS*FN_W-1:0] fn_vec;
    wire [          15:0] fin_limits;
    wire [     NJOBS-1:0] impl_open;

    generate
        for (j = 0; j < NJOBS; j = j + 1) begin : g_fn_vec
            // The capped boundary of the write-back, per job in parallel with the pick: forced
            // by a response's classification, else capped at the barrier of a Read the walk
            // stopped at (una_psn never passes its expected PSN)
            wire [PSN_W-1:0] ubx = ubx_reg[PSN_W*j+:PSN_W];
            wire [PSN_W-1:0] bar = bar_reg[PSN_W*j+:PSN_W];
            wire bar_cap = bar_v_reg[j] && psn_before(bar, ubx);
            wire [PSN_W-1:0] ubx_wb = force_reg[j] ? fval_reg[PSN_W*j+:PSN_W] :
                (bar_cap ? bar : ubx);
            // The decision's progress and outstanding terms (omr_ack_decide), per job, so that
            // the write-back's timing path holds only the pick and the select
            wire [PSN_W-1:0] una = w9_reg[64*j+W9_UNA+:PSN_W];
            wire prog = !flush_reg[j] && psn_before(una, ubx_wb);
            wire outst = ((prog ? ubx_wb : una) != npsn_reg[PSN_W*j+:PSN_W]);
            // The job's implied NAK opens a recovery episode: no replay decided since una_psn
            // last moved (retry_cnt 0, or this job moves it), or one at e + 1 (its pass of the
            // Read's responses lost its first response)
            assign impl_open[j] = impl_reg[j] && (inext_reg[j] || prog ||
                (w15_reg[64*j+W15_RETRY+:3] == 3'd0));
            assign fn_vec[FN_W*j+:FN_W] = {
                qpn_reg[QPN_W*j+:QPN_W],
                w9_reg[64*j+:64],
                w15_reg[64*j+:64],
                ub_reg[PSN_W*j+:PSN_W],
                ubx_wb,
                npsn_reg[PSN_W*j+:PSN_W],
                msn_reg[PSN_W*j+:PSN_W],
                nnak_reg[CNT_W*j+:CNT_W],
                flag_reg[6*j+:6],
                rnr_code_reg[5*j+:5],
                rerr_code_reg[2*j+:2],
                limits_reg[16*j+:16],
                prog,
                outst
            };
        end
    endgenerate

    omr_ack_sel #(
        .W(FN_W),
        .N(NJOBS)
    ) u_fin_sel (
        .in(fn_vec),
        .idx(fin_idx),
        .out({
            fin_qpn,
            fin_w9,
            fin_w15,
            fin_ub,
            fin_ubx,
            fin_npsn,
            fin_msn,
            fin_nnak,
            fin_flags,
            fin_rnr_code,
            fin_rerr_code,
            fin_limits,
            fin_prog,
            fin_outst
        })
    );

    // no MSN check for a job holding a Read response (its MSN counts the Read, not released)
    assign fin_hit         = |(ntc_hit & fin_onehot);
    assign fin_has_ub      = has_ub_reg[fin_idx] && !rsp_reg[fin_idx];
    assign fin_rel         = rel_reg[fin_idx];
    assign fin_rpend       = rpend_reg[fin_idx];
    assign fin_impl        = impl_open[fin_idx];
    assign fin_flushed     = flc_reg[fin_idx];
    assign fin_flush       = flush_reg[fin_idx];
    assign fin_rts         = rts_reg[fin_idx];
    assign fin_retry_limit = fin_limits[2:0];
    assign fin_rnr_limit   = fin_limits[6:4];
    assign fin_timeout     = fin_limits[12:8];

    reg  [QPN_W-1:0] drop_qpn_reg;
    wire [QPN_W-1:0] drop_sel_qpn;

    omr_ack_sel #(
        .W(QPN_W),
        .N(NJOBS)
    ) u_drop_sel (
        .in (qpn_reg),
        .idx(drop_idx),
        .out(drop_sel_qpn)
    );

    reg drop_valid_reg;

    always @(posedge clk) begin
        if (rst) begin
            drop_valid_reg <= 1'b0;
        end else begin
            drop_valid_reg <= drop_any;
        end
    end

    always @(posedge clk) begin
        if (drop_any) begin
            drop_qpn_reg <= drop_sel_qpn;
        end
    end

    assign drop_valid = drop_valid_reg;
    assign drop_qpn   = drop_qpn_reg;

    // Checked by the bound checker: at most one job matches, responses come only for jobs
    // awaiting them, parsed beats only for jobs with a re-read in flight
    wire unused_ok = ^{free_idx, drop_idx, fin_limits[15:13], fin_limits[7], fin_limits[3], ctx_rsp_tag, ctx_rsp_data, rd_onehot, walk_onehot, fin_onehot, drop_onehot, cont_onehot};

endmodule

`default_nettype wire
