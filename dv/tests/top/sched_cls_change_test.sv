// sched_cls_change: a service class written by firmware (a QP command write of context word 0,
// which sends the scheduler its QP notice) is the class an idle QP is next served in, also when
// the scheduler holds the old class in its class cache (Doorbell scheduler, "Class cache": the
// notice invalidates the QP's entry; "Arbitration": a class whose quantum is 0 is served only
// while no class with a non-zero quantum has a QP ready). Boot-25g, quanta 0:1:1:1, burst 1,
// one-packet 64-byte Writes, MAC always ready. QP X (class 1) and QP W (class 0) each send one
// Write alone, so that their turn dones cache their classes; firmware then writes X's class as
// 0 and W's as 1 (word 0 rewritten in ready-to-send). N_B QPs of class 1 (more than the turns
// that can be in flight, so class 1 has a QP ready while they all have work) get PER_B Writes
// each and are rung; then X, W and Z (class 1 throughout) get one Write each and are rung. No
// QP of class 1 shares a class cache entry (QPN mod 8) with X or W, so nothing but the notice
// removes their cached classes. In the window up to the last frame of the first class-1 QP to
// run out (class 1 backlogged throughout): W's and Z's frames must be in it (served in class 1),
// X's must not (served in class 0, which waits while class 1 has a QP ready).
class sched_cls_change_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    localparam int N_B = 20;
    localparam int PER_B = 10;
    localparam int QPN_X = 8;  // entry 0 of boot-25g's 8-entry class cache
    localparam int QPN_W = 9;  // entry 1
    localparam int QPN_Z = 10;

    int f_qpn  [$];  // destination QPN of each frame on A's TX, in order
    bit mon_on;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("sched_cls_change", vifs, 2000000);
        mon_on = 1'b0;
    endfunction

    // A's TX stream: the destination QPN of each frame (transport header bytes 5-7, frame bytes
    // 47-49 without an 802.1Q tag)
    task frame_monitor();
        fork
            begin
                bit                 in_frame;
                int unsigned        pos;
                bit          [23:0] dqp;
                in_frame = 1'b0;
                pos      = 0;
                forever begin
                    @(posedge vifs.tx_a.clk);
                    if (mon_on && vifs.tx_a.tvalid && vifs.tx_a.tready) begin
                        if (!in_frame) pos = 0;
                        for (int k = 0; k < DATA_W / 8; k++) begin
                            if (vifs.tx_a.tkeep[k]) begin
                                if (pos >= 47 && pos <= 49)
                                    dqp = {dqp[15:0], vifs.tx_a.tdata[8*k+:8]};
                                pos++;
                            end
                        end
                        in_frame = !vifs.tx_a.tlast;
                        if (vifs.tx_a.tlast) f_qpn.push_back(int'(dqp));
                    end
                end
            end
        join_none
    endtask

    task post_n(omr_fw_qp q, int unsigned n);
        for (int unsigned j = 0; j < n; j++) begin
            omr_fw_wqe  w;
            omr_ref_msg m;
            w          = e.make_write(q, 64, 1, 1'b0);
            w.signaled = (j % 16 == 15) || (j == n - 1);
            e.post_write(q, w, m, 1'b0);
        end
    endtask

    function omr_fw_qp pair(int unsigned qpn, bit [1:0] cls);
        omr_fw_qp q;
        q             = e.new_pair(qpn, qpn, `OMR_MTU_1024, 1'b0);
        q.cls         = cls;
        q.burst       = 8'd1;
        q.sq_log      = 6;
        q.peer.sq_log = 6;
        return q;
    endfunction

    // Index of the first frame of QP qpn from frame `from` on, or -1
    function int first_frame(int unsigned qpn, int unsigned from);
        for (int unsigned j = from; j < f_qpn.size(); j++) if (f_qpn[j] == qpn) return j;
        return -1;
    endfunction

    virtual task body();
        omr_fw_cq    cq;
        omr_fw_qp    b    [$];
        omr_fw_qp    x;
        omr_fw_qp    w;
        omr_fw_qp    z;
        int unsigned from;
        int unsigned w1;
        int          i_x;
        int          i_w;
        int          i_z;
        int unsigned last [int unsigned];
        fast_setup();
        e.fw_a.sched_quantum = '{0, 1, 1, 1};
        e.bring_up();
        e.create_cq("A", 0, 12, cq);
        e.create_cq("B", 0, 12, cq);
        x = pair(QPN_X, 2'd1);
        w = pair(QPN_W, 2'd0);
        z = pair(QPN_Z, 2'd1);
        e.create_pair(x);
        e.create_pair(w);
        e.create_pair(z);
        // class-1 QPs in entries 2 to 7 only (QPN mod 8), none of them X's or W's entry
        for (int unsigned qpn = 11; b.size() < N_B; qpn++) begin
            omr_fw_qp q;
            if (qpn % 8 < 2) continue;
            q = pair(qpn, 2'd1);
            e.create_pair(q);
            b.push_back(q);
        end
        frame_monitor();
        mon_on = 1'b1;
        // X and W alone: their turn dones cache classes 1 and 0
        post_n(x, 1);
        post_n(w, 1);
        e.ring(x);
        e.ring(w);
        e.wait_done();
        // firmware writes the classes: X to 0, W to 1
        x.cls = 2'd0;
        w.cls = 2'd1;
        e.fw_a.set_qp_state(x, `OMR_QPS_RTS);
        e.fw_a.set_qp_state(w, `OMR_QPS_RTS);
        e.wait_cycles(200);
        from = f_qpn.size();
        foreach (b[i]) post_n(b[i], PER_B);
        post_n(x, 1);
        post_n(w, 1);
        post_n(z, 1);
        foreach (b[i]) e.ring(b[i]);
        e.ring(x);
        e.ring(w);
        e.ring(z);
        e.wait_done();
        mon_on = 1'b0;
        // window: to the last frame of the first class-1 QP to run out
        foreach (b[i]) last[b[i].qpn] = 0;
        for (int unsigned j = from; j < f_qpn.size(); j++)
            if (last.exists(f_qpn[j])) last[f_qpn[j]] = j;
        w1 = f_qpn.size();
        foreach (last[q]) if (last[q] < w1) w1 = last[q];
        i_x = first_frame(QPN_X, from);
        i_w = first_frame(QPN_W, from);
        i_z = first_frame(QPN_Z, from);
        omr_log::info("CLS_CHANGE", $sformatf(
                      "%0d frames after the class writes; window to frame %0d; first frame of X %0d, W %0d, Z %0d",
                      f_qpn.size() - from,
                      w1 - from,
                      (i_x < 0) ? -1 : i_x - int'(from),
                      (i_w < 0) ? -1 : i_w - int'(from),
                      (i_z < 0) ? -1 : i_z - int'(from)
                      ));
        if (w1 < from + N_B * PER_B / 2)
            omr_log::error("CLS_CHANGE", $sformatf(
                           "window of %0d frames, class 1 not backlogged", w1 - from));
        if (i_z < 0 || i_z >= int'(w1))
            omr_log::error("CLS_CHANGE", "Z (class 1) not served while class 1 was backlogged");
        if (i_w < 0 || i_w >= int'(w1))
            omr_log::error("CLS_CHANGE", {
                           "W (class written from 0 to 1) not served while class 1 was ",
                           "backlogged: still in class 0"
                           });
        if (i_x < 0) omr_log::error("CLS_CHANGE", "X (class written from 1 to 0) never served");
        else if (i_x < int'(w1))
            omr_log::error("CLS_CHANGE", $sformatf(
                           {
                               "X (class written from 1 to 0) served at frame %0d, while class 1 ",
                               "was backlogged (to frame %0d): still in class 1"
                           },
                           i_x - int'(from),
                           w1 - from
                           ));
    endtask
endclass
