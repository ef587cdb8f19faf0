// ack_ports: drives the ACK handling's input streams and output readys, and samples its
// outputs. sent: records from sent_q, one at a time, valid held until accepted, with random
// idle cycles (sent_gap_pct); rxrsp: headers from rsp_q likewise (rsp_gap_pct), the payload
// beats of a Read response header after it; scqe and wake ready with probability cqe_pct and
// wake_pct (or wake ready one cycle in wake_gap + 1). Hands every accepted input and every
// output to the model, counts the events and the cycles s_sent_ready is low with a record
// presented, and checks: s_sent_ready low during the init walk and high while the model knows
// a free record; s_rxrsp_data_ready always high.
class ack_ports extends omr_component;
    virtual tb_ack_if vif;
    ack_model model;
    int unsigned num_cells;
    longint unsigned cycle;
    ack_rec sent_q[$];
    ack_rsp rsp_q[$];
    int unsigned sent_gap_pct;
    int unsigned rsp_gap_pct;
    int unsigned cqe_pct;
    int unsigned wake_pct;
    int unsigned wake_gap;  // when non-zero: wake ready high one cycle in wake_gap + 1
    protected int unsigned wake_cnt;
    int unsigned evt_count[8];
    int unsigned n_sent_held;  // cycles with a record presented and s_sent_ready low
    int unsigned n_hdr_held;  // cycles with a header presented and s_rxrsp_hdr_ready low
    longint unsigned first_rsp_cycle;
    longint unsigned last_rsp_cycle;
    protected ack_rec sent_cur;
    protected ack_rsp rsp_cur;
    protected int unsigned beats_left;
    protected bit data_on;

    function new(string name, virtual tb_ack_if vif, ack_model model, int unsigned num_cells);
        super.new(name);
        this.vif       = vif;
        this.model     = model;
        this.num_cells = num_cells;
        sent_gap_pct   = 10;
        rsp_gap_pct    = 10;
        cqe_pct        = 100;
        wake_pct       = 100;
        wake_gap       = 0;
        wake_cnt       = 0;
        foreach (evt_count[i]) evt_count[i] = 0;
        n_sent_held     = 0;
        n_hdr_held      = 0;
        first_rsp_cycle = 0;
        last_rsp_cycle  = 0;
        sent_cur        = null;
        rsp_cur         = null;
        beats_left      = 0;
        data_on         = 1'b0;
        cycle           = 0;
    endfunction

    function bit idle();
        return sent_q.size() == 0 && rsp_q.size() == 0 && sent_cur == null && rsp_cur == null &&
            beats_left == 0;
    endfunction

    function void sample ();
        if (vif.rst) begin
            sent_cur   = null;
            rsp_cur    = null;
            beats_left = 0;
            data_on    = 1'b0;
            return;
        end
        for (int b = 0; b < 8; b++) if (vif.evt[b]) evt_count[b]++;
        if (!vif.init_done && vif.sent_ready) begin
            omr_log::error("ACK_INIT", "s_sent_ready high during the init walk");
        end
        if (sent_cur != null) begin
            if (vif.sent_ready) begin
                model.rec_accepted(sent_cur, cycle);
                sent_cur = null;
            end else if (vif.init_done) begin
                n_sent_held++;
                if (vif.init_done && model.held_max() < num_cells) begin
                    omr_log::error("ACK_POOL_READY", $sformatf(
                                   "s_sent_ready low with at most %0d of %0d records held",
                                   model.held_max(),
                                   num_cells
                                   ));
                end
            end
        end
        if (rsp_cur != null) begin
            if (vif.hdr_ready) begin
                if (first_rsp_cycle == 0) first_rsp_cycle = cycle;
                last_rsp_cycle = cycle;
                model.rsp_accepted(rsp_cur, cycle);
                beats_left = rsp_cur.nbeats;
                rsp_cur    = null;
            end else begin
                n_hdr_held++;
            end
        end
        if (data_on) begin
            if (!vif.data_ready) omr_log::error("ACK_DATA_READY", "s_rxrsp_data_ready low");
            beats_left--;
            data_on = 1'b0;
        end
        if (vif.cqe_valid && vif.cqe_ready) begin
            model.cqe_seen(int'(vif.cqe_qpn), vif.cqe_cqn, vif.cqe_wr_id, vif.cqe_byte_len,
                           vif.cqe_op, vif.cqe_status, vif.cqe_flags, vif.cqe_wqe_idx);
        end
        if (vif.wake_valid && vif.wake_ready) model.wake_seen(int'(vif.wake_qpn), cycle);
        if (vif.drop_valid) model.drop_seen(int'(vif.drop_qpn));
    endfunction

    function void drive();
        if (sent_cur == null && sent_q.size() != 0 && !rng.percent(sent_gap_pct)) begin
            sent_cur = sent_q.pop_front();
        end
        vif.sent_valid <= !vif.rst && sent_cur != null;
        if (sent_cur != null) begin
            vif.sent_qpn      <= 16'(sent_cur.qpn);
            vif.sent_last_psn <= sent_cur.last_psn;
            vif.sent_wqe_idx  <= sent_cur.wqe_idx;
            vif.sent_nseg     <= sent_cur.nseg;
            vif.sent_wr_id    <= sent_cur.wr_id;
            vif.sent_opcode   <= sent_cur.opcode;
            vif.sent_signaled <= sent_cur.signaled;
            vif.sent_byte_len <= sent_cur.byte_len;
        end
        // a header waits until the payload of the one before is drained
        if (rsp_cur == null && beats_left == 0 && rsp_q.size() != 0 && !rng.percent(
                rsp_gap_pct
            )) begin
            rsp_cur = rsp_q.pop_front();
        end
        vif.hdr_valid <= !vif.rst && rsp_cur != null;
        if (rsp_cur != null) begin
            vif.hdr_qpn    <= 16'(rsp_cur.qpn);
            vif.hdr_opcode <= rsp_cur.opcode;
            vif.hdr_psn    <= rsp_cur.psn;
            vif.hdr_synd   <= rsp_cur.synd;
        end
        data_on = !vif.rst && beats_left != 0 && rng.percent(70);
        vif.data_valid <= data_on;
        vif.data_last  <= beats_left == 1;
        vif.cqe_ready  <= rng.percent(cqe_pct);
        if (wake_gap != 0) begin
            wake_cnt = (wake_cnt >= wake_gap) ? 0 : wake_cnt + 1;
            vif.wake_ready <= wake_cnt == 0;
        end else begin
            vif.wake_ready <= rng.percent(wake_pct);
        end
    endfunction
endclass
