// omr_tb_probes: probes bound into both DUTs for the corner cases a test must reach (Test plan,
// "Corner cases"). The ACK/timer race probe watches the two input streams of the ACK handling
// (Architecture, "Streams between units"): the RX response header stream (s_rxrsp_hdr_*, the
// ACK from the RX parser) and the timer wheel's fire stream (s_tmr_fire_*); a hit is a cycle in
// which both are valid for the same QPN (the ACK arrives in the cycle its QP's timer fires,
// whichever the ACK handling then takes first). It is compiled only where the timer stream
// exists: the ACK handling with the s_tmr_fire_* ports and the wheel's tick position
// (OMR_TMR_NOW_W in omr_defs.vh); without them the probe is not bound and the tests that need
// the corner fail. The arm/fire probe watches the timer wheel's arm input (s_tmr_arm_*, a turn
// that sent packets ended) and fire output (m_tmr_fire_*, a timer check handed to the ACK
// handling): a hit is a fire of a QP at most WIN cycles after an arm of the same QP. The
// response-merge probe counts Read responses merged into their QP's response job (Requester ACK
// handling document, "Merged responses"): a test of a Read at line rate needs some.
`include "omr_defs.vh"
`ifdef OMR_TMR_NOW_W
`define OMR_TB_HAS_TMR_FIRE
`endif

module omr_tb_race_probe #(
    parameter int QPN_W = 14
) (
    input wire             clk,
    input wire             rst,
    input wire             ack_valid,
    input wire             ack_ready,
    input wire [QPN_W-1:0] ack_qpn,
    input wire             fire_valid,
    input wire             fire_ready,
    input wire [QPN_W-1:0] fire_qpn
);
    initial omr_tb_probe_pkg::race_on = 1'b1;
    always @(posedge clk) begin
        if (!rst) begin
            if (ack_valid && ack_ready) omr_tb_probe_pkg::race_acks++;
            if (fire_valid && fire_ready) omr_tb_probe_pkg::race_fires++;
            if (ack_valid && fire_valid && ack_qpn == fire_qpn) begin
                omr_tb_probe_pkg::race_hits++;
                omr_tb_probe_pkg::race_last_qpn = int'(ack_qpn);
            end
        end
    end
endmodule

module omr_tb_arm_fire_probe #(
    parameter int QPN_W = 14,
    parameter int WIN   = 256
) (
    input wire             clk,
    input wire             rst,
    input wire             arm_valid,
    input wire             arm_ready,
    input wire [QPN_W-1:0] arm_qpn,
    input wire             fire_valid,
    input wire             fire_ready,
    input wire [QPN_W-1:0] fire_qpn
);
    longint unsigned cycle;
    longint unsigned last_arm[int unsigned];
    initial begin
        omr_tb_probe_pkg::arm_fire_on = 1'b1;
        cycle                         = 0;
    end
    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (!rst) begin
            if (arm_valid && arm_ready) last_arm[int'(arm_qpn)] = cycle;
            if (fire_valid && fire_ready && last_arm.exists(
                    int'(fire_qpn)
                ) && cycle - last_arm[int'(fire_qpn)] <= WIN) begin
                if (!omr_tb_probe_pkg::arm_fire_hits.exists(int'(fire_qpn)))
                    omr_tb_probe_pkg::arm_fire_hits[int'(fire_qpn)] = 0;
                omr_tb_probe_pkg::arm_fire_hits[int'(fire_qpn)]++;
            end
        end
    end
endmodule

module omr_tb_rsp_merge_probe (
    input wire clk,
    input wire rst,
    input wire merge  // a Read response merges into its QP's job (taken in this cycle)
);
    initial omr_tb_probe_pkg::rsp_merge_on = 1'b1;
    always @(posedge clk) if (!rst && merge) omr_tb_probe_pkg::rsp_merges++;
endmodule

// rsp_merge exists only in the ACK handling's job table with merged Read responses
bind omr_ack_jobs omr_tb_rsp_merge_probe u_tb_rsp_merge_probe (
    .clk  (clk),
    .rst  (rst),
    .merge(rsp_merge)
);

`ifdef OMR_TB_HAS_TMR_FIRE
bind omr_retx_timer omr_tb_arm_fire_probe #(
    .QPN_W(QPN_W)
) u_tb_arm_fire_probe (
    .clk       (clk),
    .rst       (rst),
    .arm_valid (s_tmr_arm_valid),
    .arm_ready (s_tmr_arm_ready),
    .arm_qpn   (s_tmr_arm_qpn),
    .fire_valid(m_tmr_fire_valid),
    .fire_ready(m_tmr_fire_ready),
    .fire_qpn  (m_tmr_fire_qpn)
);

bind omr_ack_handler omr_tb_race_probe #(
    .QPN_W(QPN_W)
) u_tb_race_probe (
    .clk       (clk),
    .rst       (rst),
    .ack_valid (s_rxrsp_hdr_valid),
    .ack_ready (s_rxrsp_hdr_ready),
    .ack_qpn   (s_rxrsp_hdr_qpn),
    .fire_valid(s_tmr_fire_valid),
    .fire_ready(s_tmr_fire_ready),
    .fire_qpn  (s_tmr_fire_qpn)
);
`endif
