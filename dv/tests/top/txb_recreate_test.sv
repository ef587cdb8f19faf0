// txb_recreate: request frames of a QP's earlier life queued in the TX frame builder when
// firmware starts the QP's re-creation (seg_recreate_test's scenario with +case=txb). Rules:
// Architecture document, "QP notice" (a notice of the reset or init state ends every
// frame of the QP that has not started to leave; a frame whose first beat left completes);
// Data structures document, QP context (the new life starts from the line firmware wrote);
// Completion unit document, QP error path (only a failure of the new life's own work moves it
// to the error state).
// Scenario: B's MAC holds tready low from before the earlier life's doorbell, so its 128-packet
// Write backs up in the TX frame builder (request frames queued, gathered, waiting for the MAC)
// and behind it in the segmenter. Once the builder has taken no packet command of the QP for
// 300 cycles (its request queue and ring full), firmware writes word 0 with the reset state;
// then (+gather_err=1, the default) buffer A answers every read with SLVERR, as a buffer that
// firmware has freed and reused; firmware creates the QP again (the whole line in the reset
// state, new rings, initial PSN p2, word 0 ready-to-send) and only then does the MAC take beats
// again. The corner (CORNER_TXB_RECREATE): at the reset notice at least two request frames of
// the QP were in the builder whose first beat had not entered its MAC FIFO (probes
// omr_tb_probe_pkg::sr_txb_pkt_* and sr_fstart_t).
// Checks: TXB_RECREATE: B's frames leave in the order their first beats entered the MAC FIFO,
// and of the frames whose command the builder had taken by the notice only those whose first
// beat had entered the MAC FIFO by then (plus one, the cycle the notice is served) may leave
// B; RECREATE_QPERR: no QP error of the new life (no error CQE, no "QP moved to the error
// state" event, state ready-to-send at the end); and every check of seg_recreate_test
// (segmenter bound, words 6 to 8, the new life's Write from p2 and its completion).
class txb_recreate_test #(
    int CONFIG = 0
) extends seg_recreate_test #(CONFIG);
    int unsigned n_queued;  // frames of the QP taken by the builder by the notice
    int unsigned n_started;  // frames (any) whose first beat entered the MAC FIFO by then
    bit          q_psn[int unsigned];  // PSNs of the QP's commands taken by then

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new(vifs, "txb_recreate");
    endfunction

    virtual task before_ring();
        e.mac_b.tx.pace      = OMR_PACE_RANDOM;
        e.mac_b.tx.ready_pct = 0;
        omr_log::info("TXB_RECREATE", "B's MAC holds tready low");
    endtask

    // The builder's queue full: no command of the QP taken for quiet cycles (at most n cycles)
    task wait_builder_full(int unsigned quiet, int unsigned n);
        int unsigned last_n;
        int unsigned still;
        last_n = 0;
        still  = 0;
        for (int unsigned t = 0; t < n && still < quiet; t += 4) begin
            e.wait_cycles(4);
            if (omr_tb_probe_pkg::sr_txb_pkt_t.size() != last_n) begin
                last_n = omr_tb_probe_pkg::sr_txb_pkt_t.size();
                still  = 0;
            end else if (last_n != 0) still += 4;
        end
    endtask

    virtual task race(omr_fw_qp q, longint unsigned t_ring);
        longint unsigned t0;
        string           why;
        wait_builder_full(300, 20000);
        t0 = longint'($time);
        e.fw_b.set_qp_state(q, `OMR_QPS_RESET);
        t_notice = notice_after(t0);
        if (plusarg_int("gather_err", 1) != 0)
            e.mem_b.add_error_range(buf_a, buf_a + 64'(pkts1 * MTU) - 1, `OMR_AXI_RESP_SLVERR, 1'b1,
                                    1'b0);
        check_corner(t_ring);
        n_queued  = n_upto(omr_tb_probe_pkg::sr_txb_pkt_t, t_notice);
        n_started = n_upto(omr_tb_probe_pkg::sr_fstart_t, t_notice);
        foreach (omr_tb_probe_pkg::sr_txb_pkt_t[i])
            if (omr_tb_probe_pkg::sr_txb_pkt_t[i] <= t_notice)
                q_psn[omr_tb_probe_pkg::sr_txb_pkt_psn[i]] = 1'b1;
        why = "";
        if (!omr_tb_probe_pkg::sr_fstart_on) why = "the MAC FIFO probe is not compiled in";
        else if (n_queued < n_started + 2)
            why = $sformatf(
                "%0d frames of the QP taken by the builder, %0d started into its MAC FIFO",
                n_queued,
                n_started
            );
        if (why != "")
            omr_log::error("CORNER_TXB_RECREATE", {
                           "no request frames waiting in the builder at the reset notice: ", why});
        else
            omr_log::info("CORNER", $sformatf(
                          "txb: at the reset notice %0d frames of the QP in the builder, %s %0d",
                          n_queued,
                          "first beats in the MAC FIFO",
                          n_started
                          ));
        recreate(q);
        e.wait_cycles(100);
        e.mac_b.tx.pace = OMR_PACE_ALWAYS;
        omr_log::info("TXB_RECREATE", "B's MAC takes beats again");
    endtask

    virtual function void check_frames_after(string what);
        int unsigned n_late;
        n_late = 0;
        for (int unsigned i = n_started + 1; i < got.size(); i++) begin
            omr_wire_pkt w;
            w = got[i];
            if (!is_req(w) || !psn_in(w.psn, p1, pkts1) || w.raddr >= RADDR_NEW) continue;
            if (!q_psn.exists(int'(w.psn))) continue;
            n_late++;
            if (n_late <= 4)
                omr_log::error("TXB_RECREATE", $sformatf(
                               "%s: frame %0d from B, queued in the builder at the reset %s: %s",
                               what,
                               i,
                               "notice, left after it",
                               w.convert2string()
                               ));
        end
        omr_log::info("TXB_RECREATE", $sformatf(
                      "%s: %0d frames of the QP queued at the notice (%0d started), %0d sent later",
                      what,
                      n_queued,
                      n_started,
                      n_late
                      ));
    endfunction
endclass
