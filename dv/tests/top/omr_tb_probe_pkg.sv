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
endpackage
