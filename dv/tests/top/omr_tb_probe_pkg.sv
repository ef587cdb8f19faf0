// omr_tb_probe_pkg: counters written by the probes bound into the DUTs (omr_tb_probes.sv) and
// read by the top-level tests. on is set when the probe was compiled in (a test that needs a
// probe fails when it is not).
package omr_tb_probe_pkg;
    // ACK handling: an ACK (RX response header) and a timer fire of the same QP presented in the
    // same cycle (both valid, same QPN), per instance of the ACK handling
    bit race_on = 1'b0;
    longint unsigned race_hits = 0;
    longint unsigned race_fires = 0;  // timer fire handshakes
    longint unsigned race_acks = 0;  // RX response header handshakes
    int unsigned race_last_qpn = 0;
    // Retransmit timer wheel: timer fires of a QP within ARM_FIRE_WIN cycles after an arm of
    // the same QP (a turn of the QP ended just before the wheel handed it to the ACK handling
    // as a timer check), per QPN, over both instances' wheels
    bit arm_fire_on = 1'b0;
    longint unsigned arm_fire_hits[int unsigned];
    // Requester ACK handling: Read responses merged into their QP's response job, over both
    // instances
    bit rsp_merge_on = 1'b0;
    longint unsigned rsp_merges = 0;
    // Interrupt outputs of instance A and B, copied by tb_top at each core_clk edge
    bit irq_on = 1'b0;
    bit [7:0] irq_a = '0;
    bit [7:0] irq_b = '0;
    // Re-creation race (read_recreate_race): instance B only, for the QP rr_qpn the test names.
    // Times are $time. Responder: intake of a READ_REQ header of the QP (its PSN), the first
    // context read of the QP issued after it and that read's response (same tag); the QP's
    // READ_REQs handed to the read-request table (new Reads and duplicates) and its read-response
    // commands handed out; the table's "Read recorded" event (any QP); QP notices (any QPN).
    bit rr_on = 1'b0;
    int unsigned rr_qpn = 0;
    longint unsigned rr_intake_t[$];
    int unsigned rr_intake_psn[$];
    longint unsigned rr_ctx_req_t[$];
    longint unsigned rr_ctx_rsp_t[$];
    longint unsigned rr_rdreq_t[$];
    int unsigned rr_rdreq_psn[$];
    bit rr_rdreq_dup[$];
    longint unsigned rr_rsp_t[$];
    int unsigned rr_rsp_psn[$];
    longint unsigned rr_recorded_t[$];
    longint unsigned rr_notice_t[$];
    int unsigned rr_notice_qpn[$];

    // Re-creation of a requester QP (seg_recreate, txb_recreate): instance B only, for the QP
    // sr_qpn the test names. Times are $time. Segmenter: turns handed to it (s_sched), packet
    // commands taken by the TX frame builder (their PSNs), context writes taken by the context
    // cache (their word masks), turn done records taken by the scheduler (reason, packets). TX
    // frame builder: packet commands of the QP it accepted (their PSNs), and the first beat of
    // every frame (any QP, any class) written into its MAC FIFO.
    bit sr_on = 1'b0;
    int unsigned sr_qpn = 0;
    longint unsigned sr_sched_t[$];
    longint unsigned sr_pkt_t[$];
    int unsigned sr_pkt_psn[$];
    longint unsigned sr_wr_t[$];
    int unsigned sr_wr_mask[$];
    longint unsigned sr_turn_t[$];
    int unsigned sr_turn_reason[$];
    int unsigned sr_turn_pkts[$];
    longint unsigned sr_txb_pkt_t[$];
    int unsigned sr_txb_pkt_psn[$];
    bit sr_fstart_on = 1'b0;
    longint unsigned sr_fstart_t[$];

    // 1 when a probe's instance path (%m) is inside instance B of tb_top
    function automatic bit in_b(string path);
        for (int i = 0; i + 7 <= path.len(); i++)
        if (path.substr(i, i + 6) == "u_dut_b") return 1'b1;
        return 1'b0;
    endfunction
endpackage
