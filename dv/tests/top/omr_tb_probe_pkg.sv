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
    // Interrupt outputs of instance A and B, copied by tb_top at each core_clk edge
    bit irq_on = 1'b0;
    bit [7:0] irq_a = '0;
    bit [7:0] irq_b = '0;
endpackage
