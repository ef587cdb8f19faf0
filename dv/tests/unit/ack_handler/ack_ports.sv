// ack_ports: drives the ACK handling's input streams (rxrsp headers with the payload beats of
// the headers it drops, timer fires, flush requests) and the readies of its outputs, and
// samples its outputs. Each input comes from its queue, one at a time, valid held (fields
// stable) until accepted, with random idle cycles (gap_pct); a header and a fire marked `pair`
// wait for each other and are presented from the same cycle. Readies: scqe cqe_pct, wake
// wake_pct, timer commands tmr_pct, QP errors err_pct. Hands every accepted input (the header
// before the fire of the same cycle, as the specification orders them) and every output to the
// model, counts the events (evt) and the cycles an input is held, and checks
// s_rxrsp_data_ready and s_ctx_rsp_ready always high. QP notices (the register file's qpcfg
// stream, no ready) from notice_q, one per cycle at most, each handed to the model in the
// cycle it is presented.
class ack_ports extends omr_component;
    typedef struct {
        int unsigned qpn;
        bit [2:0]    state;
    } notice_t;

    virtual tb_ack_if vif;
    ack_model model;
    longint unsigned cycle;
    ack_evt rsp_q[$];
    ack_evt fire_q[$];
    ack_evt flush_q[$];
    notice_t notice_q[$];
    int unsigned n_notices;
    bit pair_next;  // the heads of rsp_q and fire_q go together
    int unsigned gap_pct;
    int unsigned cqe_pct;
    int unsigned wake_pct;
    int unsigned tmr_pct;
    int unsigned err_pct;
    int unsigned take_pct;  // kick wakes at which the segmenter's turn takes the replay
    int unsigned evt_count[8];
    int unsigned n_hdr_held;
    int unsigned n_fire_held;
    int unsigned n_pairs;  // header and fire of one QP accepted in one cycle or presented together
    longint unsigned first_rsp_cycle;
    longint unsigned last_rsp_cycle;
    protected ack_evt rsp_cur;
    protected ack_evt fire_cur;
    protected ack_evt flush_cur;
    protected int unsigned beats_left;
    protected bit data_on;

    function new(string name, virtual tb_ack_if vif, ack_model model);
        super.new(name);
        this.vif        = vif;
        this.model      = model;
        gap_pct         = 10;
        cqe_pct         = 100;
        wake_pct        = 100;
        tmr_pct         = 100;
        err_pct         = 100;
        take_pct        = 100;
        pair_next       = 1'b0;
        n_hdr_held      = 0;
        n_fire_held     = 0;
        n_pairs         = 0;
        n_notices       = 0;
        first_rsp_cycle = 0;
        last_rsp_cycle  = 0;
        beats_left      = 0;
        data_on         = 1'b0;
        cycle           = 0;
        foreach (evt_count[i]) evt_count[i] = 0;
    endfunction

    function bit idle();
        return rsp_q.size() == 0 && fire_q.size() == 0 && flush_q.size() == 0 &&
            notice_q.size() == 0 &&
            rsp_cur == null && fire_cur == null && flush_cur == null && beats_left == 0;
    endfunction

    function void sample ();
        bit h_t;
        bit f_t;
        if (vif.rst) begin
            rsp_cur    = null;
            fire_cur   = null;
            flush_cur  = null;
            beats_left = 0;
            data_on    = 1'b0;
            return;
        end
        model.cycle = cycle;
        if (longint'(vif.tmr_now) != model.tmr_now) begin
            model.tmr_now      = longint'(vif.tmr_now);
            model.tmr_now_step = cycle;
        end
        for (int b = 0; b < 8; b++) if (vif.evt[b]) evt_count[b]++;
        if (!vif.data_ready) omr_log::error("ACK_DATA_READY", "s_rxrsp_data_ready low");
        if (vif.ctx_rsp_valid && !vif.ctx_rsp_ready) begin
            omr_log::error("ACK_CTX_RSP_READY", "s_ctx_rsp_ready low with a response presented");
        end
        h_t = rsp_cur != null && vif.hdr_ready;
        f_t = fire_cur != null && vif.fire_ready;
        if (rsp_cur != null && !vif.hdr_ready) n_hdr_held++;
        if (fire_cur != null && !vif.fire_ready) n_fire_held++;
        if (rsp_cur != null && fire_cur != null && rsp_cur.qpn == fire_cur.qpn) begin
            // the specification: presented together, the header is taken first
            if (f_t && !h_t) begin
                omr_log::error("ACK_ORDER", $sformatf(
                               "QP %0d: fire taken before the header presented with it", rsp_cur.qpn
                               ));
            end
        end
        if (h_t) begin
            if (first_rsp_cycle == 0) first_rsp_cycle = cycle;
            last_rsp_cycle = cycle;
            model.event_accepted(rsp_cur);
            if (rsp_cur.kind == ack_evt::E_OTHER) beats_left = int'(rsp_cur.status);
            rsp_cur = null;
        end
        if (f_t) begin
            model.event_accepted(fire_cur);
            fire_cur = null;
        end
        if (flush_cur != null && vif.flush_ready) begin
            model.event_accepted(flush_cur);
            flush_cur = null;
        end
        if (data_on) begin
            beats_left--;
            data_on = 1'b0;
        end
        if (vif.cqe_valid && vif.cqe_ready) begin
            ack_out::cqe_t c;
            c.cqn      = vif.cqe_cqn;
            c.wr_id    = vif.cqe_wr_id;
            c.byte_len = vif.cqe_byte_len;
            c.op       = vif.cqe_op;
            c.status   = vif.cqe_status;
            c.wqe_idx  = vif.cqe_wqe_idx;
            model.cqe_seen(int'(vif.cqe_qpn), c, vif.cqe_imm, vif.cqe_flags, vif.cqe_wait_seq);
        end
        if (vif.wake_valid && vif.wake_ready) begin
            model.wake_seen(int'(vif.wake_qpn), vif.wake_kick, cycle);
            // the segmenter's turn after a kick takes the replay: replay_seen (word 8) :=
            // replay_seq (word 15); until then a timeout is not counted
            if (vif.wake_kick && model.qps.exists(
                    int'(vif.wake_qpn)
                ) && (take_pct >= 100 || rng.percent(
                    take_pct
                ))) begin
                ack_qp p;
                p               = model.qps[int'(vif.wake_qpn)];
                p.line[561:560] = p.line[991:990];
            end
        end
        if (vif.tmr_valid && vif.tmr_ready) begin
            model.tmr_seen(int'(vif.tmr_qpn), vif.tmr_op, vif.tmr_code, cycle);
        end
        if (vif.qperr_valid && vif.qperr_ready) begin
            model.qperr_seen(int'(vif.qperr_qpn), vif.qperr_status, cycle);
        end
        if (vif.drop_valid) model.drop_seen(int'(vif.drop_qpn));
    endfunction

    function void drive();
        bit go;
        go = !rng.percent(gap_pct);
        if (pair_next) begin
            if (rsp_cur == null && fire_cur == null && beats_left == 0 && rsp_q.size() != 0 &&
                fire_q.size() != 0) begin
                rsp_cur   = rsp_q.pop_front();
                fire_cur  = fire_q.pop_front();
                pair_next = 1'b0;
                n_pairs++;
            end
        end else begin
            // a header waits until the payload of the one before is drained
            if (rsp_cur == null && beats_left == 0 && rsp_q.size() != 0 && go) begin
                rsp_cur = rsp_q.pop_front();
            end
            if (fire_cur == null && fire_q.size() != 0 && go) fire_cur = fire_q.pop_front();
        end
        if (flush_cur == null && flush_q.size() != 0 && go) flush_cur = flush_q.pop_front();
        vif.hdr_valid <= !vif.rst && rsp_cur != null;
        if (rsp_cur != null) begin
            vif.hdr_qpn    <= 16'(rsp_cur.qpn);
            vif.hdr_opcode <= rsp_cur.opcode;
            vif.hdr_psn    <= rsp_cur.psn;
            vif.hdr_synd   <= rsp_cur.synd;
            vif.hdr_msn    <= rsp_cur.msn;
        end
        vif.fire_valid <= !vif.rst && fire_cur != null;
        if (fire_cur != null) begin
            vif.fire_qpn  <= 16'(fire_cur.qpn);
            vif.fire_kind <= fire_cur.kind == ack_evt::E_FIRE_RNR;
        end
        vif.flush_valid <= !vif.rst && flush_cur != null;
        if (flush_cur != null) begin
            vif.flush_qpn    <= 16'(flush_cur.qpn);
            vif.flush_status <= flush_cur.status;
        end
        // a notice is presented for one cycle: the DUT samples it at the next edge
        if (!vif.rst && notice_q.size() != 0) begin
            notice_t n;
            n = notice_q.pop_front();
            vif.qpcfg_valid <= 1'b1;
            vif.qpcfg_qpn   <= 16'(n.qpn);
            vif.qpcfg_state <= n.state;
            model.notice(n.qpn, n.state, cycle + 1);
            n_notices++;
        end else begin
            vif.qpcfg_valid <= 1'b0;
        end
        data_on = !vif.rst && beats_left != 0 && rng.percent(70);
        vif.data_valid  <= data_on;
        vif.data_last   <= beats_left == 1;
        vif.cqe_ready   <= rng.percent(cqe_pct);
        vif.wake_ready  <= rng.percent(wake_pct);
        vif.tmr_ready   <= rng.percent(tmr_pct);
        vif.qperr_ready <= rng.percent(err_pct);
    endfunction
endclass
