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

// Re-creation race probes (omr_tb_probe_pkg::rr_*), instance B only (u_dut_b in the path):
// the responder's READ_REQ intake and context read of the QP rr_qpn, the read-request table's
// READ_REQ input and response commands of that QP and its "Read recorded" event, the register
// file's QP notices. They watch unit ports only.
module omr_tb_rr_resp_probe #(
    parameter int QPN_W = 14
) (
    input wire                      clk,
    input wire                      rst,
    input wire                      hdr_valid,
    input wire                      hdr_ready,
    input wire [         QPN_W-1:0] hdr_qpn,
    input wire [               7:0] hdr_opcode,
    input wire [              23:0] hdr_psn,
    input wire                      creq_valid,
    input wire                      creq_ready,
    input wire [         QPN_W-1:0] creq_qpn,
    input wire                      creq_write,
    input wire [`OMR_CTX_TAG_W-1:0] creq_tag,
    input wire                      crsp_valid,
    input wire [`OMR_CTX_TAG_W-1:0] crsp_tag
);
    bit                      is_b;
    bit                      want_req;
    bit                      want_rsp;
    bit [`OMR_CTX_TAG_W-1:0] tag;
    initial begin
        is_b     = omr_tb_probe_pkg::in_b($sformatf("%m"));
        want_req = 1'b0;
        want_rsp = 1'b0;
        if (is_b) omr_tb_probe_pkg::rr_on = 1'b1;
    end
    always @(posedge clk) begin
        if (!rst && is_b) begin
            if (want_rsp && crsp_valid && crsp_tag == tag) begin
                omr_tb_probe_pkg::rr_ctx_rsp_t.push_back(longint'($time));
                want_rsp = 1'b0;
            end
            if (hdr_valid && hdr_ready && int'(hdr_qpn) == omr_tb_probe_pkg::rr_qpn &&
                hdr_opcode == `OMR_OP_READ_REQ) begin
                omr_tb_probe_pkg::rr_intake_t.push_back(longint'($time));
                omr_tb_probe_pkg::rr_intake_psn.push_back(int'(hdr_psn));
                want_req = 1'b1;
            end
            if (want_req && creq_valid && creq_ready && !creq_write &&
                int'(creq_qpn) == omr_tb_probe_pkg::rr_qpn) begin
                omr_tb_probe_pkg::rr_ctx_req_t.push_back(longint'($time));
                tag      = creq_tag;
                want_req = 1'b0;
                want_rsp = 1'b1;
            end
        end
    end
endmodule

module omr_tb_rr_rdrsp_probe #(
    parameter int QPN_W = 14
) (
    input wire             clk,
    input wire             rst,
    input wire             rdreq_valid,
    input wire             rdreq_ready,
    input wire             rdreq_dup,
    input wire [QPN_W-1:0] rdreq_qpn,
    input wire [     23:0] rdreq_psn,
    input wire             rsp_valid,
    input wire             rsp_ready,
    input wire [QPN_W-1:0] rsp_qpn,
    input wire [     23:0] rsp_psn,
    input wire             recorded
);
    bit is_b;
    initial is_b = omr_tb_probe_pkg::in_b($sformatf("%m"));
    always @(posedge clk) begin
        if (!rst && is_b) begin
            if (rdreq_valid && rdreq_ready && int'(rdreq_qpn) == omr_tb_probe_pkg::rr_qpn) begin
                omr_tb_probe_pkg::rr_rdreq_t.push_back(longint'($time));
                omr_tb_probe_pkg::rr_rdreq_psn.push_back(int'(rdreq_psn));
                omr_tb_probe_pkg::rr_rdreq_dup.push_back(rdreq_dup);
            end
            if (rsp_valid && rsp_ready && int'(rsp_qpn) == omr_tb_probe_pkg::rr_qpn) begin
                omr_tb_probe_pkg::rr_rsp_t.push_back(longint'($time));
                omr_tb_probe_pkg::rr_rsp_psn.push_back(int'(rsp_psn));
            end
            if (recorded) omr_tb_probe_pkg::rr_recorded_t.push_back(longint'($time));
        end
    end
endmodule

module omr_tb_rr_notice_probe #(
    parameter int QPN_W = 14
) (
    input wire             clk,
    input wire             rst,
    input wire             cfg_valid,
    input wire             cfg_ready,
    input wire [QPN_W-1:0] cfg_qpn
);
    bit is_b;
    initial is_b = omr_tb_probe_pkg::in_b($sformatf("%m"));
    always @(posedge clk) begin
        if (!rst && is_b && cfg_valid && cfg_ready) begin
            omr_tb_probe_pkg::rr_notice_t.push_back(longint'($time));
            omr_tb_probe_pkg::rr_notice_qpn.push_back(int'(cfg_qpn));
        end
    end
endmodule

bind omr_responder omr_tb_rr_resp_probe #(
    .QPN_W(QPN_W)
) u_tb_rr_resp_probe (
    .clk       (clk),
    .rst       (rst),
    .hdr_valid (s_rxreq_hdr_valid),
    .hdr_ready (s_rxreq_hdr_ready),
    .hdr_qpn   (s_rxreq_hdr_qpn),
    .hdr_opcode(s_rxreq_hdr_opcode),
    .hdr_psn   (s_rxreq_hdr_psn),
    .creq_valid(m_ctx_req_valid),
    .creq_ready(m_ctx_req_ready),
    .creq_qpn  (m_ctx_req_qpn),
    .creq_write(m_ctx_req_write),
    .creq_tag  (m_ctx_req_tag),
    .crsp_valid(s_ctx_rsp_valid),
    .crsp_tag  (s_ctx_rsp_tag)
);

bind omr_rdrsp omr_tb_rr_rdrsp_probe #(
    .QPN_W(QPN_W)
) u_tb_rr_rdrsp_probe (
    .clk        (clk),
    .rst        (rst),
    .rdreq_valid(s_rdreq_valid),
    .rdreq_ready(s_rdreq_ready),
    .rdreq_dup  (s_rdreq_dup),
    .rdreq_qpn  (s_rdreq_qpn),
    .rdreq_psn  (s_rdreq_psn),
    .rsp_valid  (m_rdrsp_valid),
    .rsp_ready  (m_rdrsp_ready),
    .rsp_qpn    (m_rdrsp_qpn),
    .rsp_psn    (m_rdrsp_psn),
    .recorded   (evt[0])
);

bind omr_regfile_qp_cmd omr_tb_rr_notice_probe #(
    .QPN_W(QPN_W)
) u_tb_rr_notice_probe (
    .clk      (clk),
    .rst      (rst),
    .cfg_valid(m_qpcfg_valid),
    .cfg_ready(m_qpcfg_ready),
    .cfg_qpn  (m_qpcfg_qpn)
);

// Requester re-creation probes (omr_tb_probe_pkg::sr_*), instance B only: the segmenter's
// scheduled-QP input, packet-command, context-request and turn-done streams for the QP sr_qpn;
// the TX frame builder's packet-command input for that QP and the frame starts at the input of
// its MAC FIFO (any frame). They watch unit ports and the MAC FIFO module's core-side input.
module omr_tb_sr_seg_probe #(
    parameter int QPN_W = 14
) (
    input wire                      clk,
    input wire                      rst,
    input wire                      sched_valid,
    input wire                      sched_ready,
    input wire [         QPN_W-1:0] sched_qpn,
    input wire                      pkt_valid,
    input wire                      pkt_ready,
    input wire [         QPN_W-1:0] pkt_qpn,
    input wire [              23:0] pkt_psn,
    input wire                      creq_valid,
    input wire                      creq_ready,
    input wire [         QPN_W-1:0] creq_qpn,
    input wire                      creq_write,
    input wire [`OMR_CTX_WORDS-1:0] creq_wmask,
    input wire                      turn_valid,
    input wire                      turn_ready,
    input wire [         QPN_W-1:0] turn_qpn,
    input wire [               8:0] turn_pkts,
    input wire [               2:0] turn_reason
);
    bit is_b;
    initial begin
        is_b = omr_tb_probe_pkg::in_b($sformatf("%m"));
        if (is_b) omr_tb_probe_pkg::sr_on = 1'b1;
    end
    always @(posedge clk) begin
        if (!rst && is_b) begin
            if (sched_valid && sched_ready && int'(sched_qpn) == omr_tb_probe_pkg::sr_qpn)
                omr_tb_probe_pkg::sr_sched_t.push_back(longint'($time));
            if (pkt_valid && pkt_ready && int'(pkt_qpn) == omr_tb_probe_pkg::sr_qpn) begin
                omr_tb_probe_pkg::sr_pkt_t.push_back(longint'($time));
                omr_tb_probe_pkg::sr_pkt_psn.push_back(int'(pkt_psn));
            end
            if (creq_valid && creq_ready && creq_write &&
                int'(creq_qpn) == omr_tb_probe_pkg::sr_qpn) begin
                omr_tb_probe_pkg::sr_wr_t.push_back(longint'($time));
                omr_tb_probe_pkg::sr_wr_mask.push_back(int'(creq_wmask));
            end
            if (turn_valid && turn_ready && int'(turn_qpn) == omr_tb_probe_pkg::sr_qpn) begin
                omr_tb_probe_pkg::sr_turn_t.push_back(longint'($time));
                omr_tb_probe_pkg::sr_turn_reason.push_back(int'(turn_reason));
                omr_tb_probe_pkg::sr_turn_pkts.push_back(int'(turn_pkts));
            end
        end
    end
endmodule

module omr_tb_sr_txb_probe #(
    parameter int QPN_W = 14
) (
    input wire             clk,
    input wire             rst,
    input wire             pkt_valid,
    input wire             pkt_ready,
    input wire [QPN_W-1:0] pkt_qpn,
    input wire [     23:0] pkt_psn
);
    bit is_b;
    initial is_b = omr_tb_probe_pkg::in_b($sformatf("%m"));
    always @(posedge clk) begin
        if (!rst && is_b && pkt_valid && pkt_ready && int'(pkt_qpn) == omr_tb_probe_pkg::sr_qpn)
        begin
            omr_tb_probe_pkg::sr_txb_pkt_t.push_back(longint'($time));
            omr_tb_probe_pkg::sr_txb_pkt_psn.push_back(int'(pkt_psn));
        end
    end
endmodule

module omr_tb_sr_fstart_probe (
    input wire clk,
    input wire rst,
    input wire beat_valid,
    input wire beat_ready,
    input wire beat_last
);
    bit is_b;
    bit mid;  // a frame's beats have entered, not yet its last
    initial begin
        is_b = omr_tb_probe_pkg::in_b($sformatf("%m"));
        mid  = 1'b0;
        if (is_b) omr_tb_probe_pkg::sr_fstart_on = 1'b1;
    end
    always @(posedge clk) begin
        if (rst) mid = 1'b0;
        else if (is_b && beat_valid && beat_ready) begin
            if (!mid) omr_tb_probe_pkg::sr_fstart_t.push_back(longint'($time));
            mid = !beat_last;
        end
    end
endmodule

bind omr_segmenter omr_tb_sr_seg_probe #(
    .QPN_W(QPN_W)
) u_tb_sr_seg_probe (
    .clk        (clk),
    .rst        (rst),
    .sched_valid(s_sched_valid),
    .sched_ready(s_sched_ready),
    .sched_qpn  (s_sched_qpn),
    .pkt_valid  (m_pkt_valid),
    .pkt_ready  (m_pkt_ready),
    .pkt_qpn    (m_pkt_qpn),
    .pkt_psn    (m_pkt_psn),
    .creq_valid (m_ctx_req_valid),
    .creq_ready (m_ctx_req_ready),
    .creq_qpn   (m_ctx_req_qpn),
    .creq_write (m_ctx_req_write),
    .creq_wmask (m_ctx_req_wmask),
    .turn_valid (m_turn_valid),
    .turn_ready (m_turn_ready),
    .turn_qpn   (m_turn_qpn),
    .turn_pkts  (m_turn_pkts),
    .turn_reason(3'(m_turn_reason))
);

bind omr_tx_builder omr_tb_sr_txb_probe #(
    .QPN_W(QPN_W)
) u_tb_sr_txb_probe (
    .clk      (clk),
    .rst      (rst),
    .pkt_valid(s_pkt_valid),
    .pkt_ready(s_pkt_ready),
    .pkt_qpn  (s_pkt_qpn),
    .pkt_psn  (s_pkt_psn)
);

bind omr_txb_mac_fifo omr_tb_sr_fstart_probe u_tb_sr_fstart_probe (
    .clk       (clk),
    .rst       (rst),
    .beat_valid(s_valid),
    .beat_ready(s_ready),
    .beat_last (s_last)
);
