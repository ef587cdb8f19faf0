// tb_responder: top of the responder unit test. CONFIG selects the parameters of a shipped
// configuration: 0 enclosure-100g (512-bit data, 16,384 QPs), 1 boot-25g (128-bit data, 64 QPs);
// 16 slots in both. core_clk with a power-on reset ORed with the omr_clk_if reset request. The
// design's bound checkers come with their files in files.f; the test is responder_test.
`include "omr_defs.vh"

module tb_responder #(
    parameter int CONFIG = 0
);
    import omr_dv_pkg::*;
    import tb_responder_pkg::*;

    localparam int DATA_W = `OMR_CFG_SEL(CONFIG, 512, 128);
    localparam int NUM_QP = `OMR_CFG_SEL(CONFIG, 16384, 64);
    localparam int QPN_W = `OMR_CFG_SEL(CONFIG, 14, 6);

    logic clk;
    logic por;
    logic rst;

    initial begin
        clk = 1'b0;
        forever #1250 clk = ~clk;
    end

    initial begin
        por = 1'b1;
        repeat (20) @(posedge clk);
        por <= 1'b0;
    end

    omr_clk_if ci (
        .clk(clk),
        .rst(rst)
    );
    assign rst = por | ci.rst_req;

    tb_resp_if #(
        .DATA_W(DATA_W)
    ) rif (
        .clk(clk),
        .rst(rst)
    );

    // QPN outputs are QPN_W bits wide; the interface's upper bits are zero
    assign rif.ctx_req_qpn[15:QPN_W] = '0;
    assign rif.ack_qpn[15:QPN_W]     = '0;
    assign rif.cqe_qpn[15:QPN_W]     = '0;
    assign rif.qperr_qpn[15:QPN_W]   = '0;

    // Receive-WQE read client: every read returns one-segment WQEs with no SGEs and wr_id 0
    // (nseg 1 in byte 3 of every beat), one request at a time, in order
    logic               rwqe_req_valid;
    logic               rwqe_req_ready;
    logic        [12:0] rwqe_req_len;
    logic               rwqe_data_valid;
    logic               rwqe_data_last;
    int unsigned        rwqe_beats;

    assign rwqe_req_ready = !rwqe_data_valid;

    always @(posedge clk) begin
        if (rst) begin
            rwqe_data_valid <= 1'b0;
            rwqe_beats      <= 0;
        end else if (rwqe_req_valid && rwqe_req_ready) begin
            rwqe_data_valid <= 1'b1;
            rwqe_beats      <= (int'(rwqe_req_len) + DATA_W / 8 - 1) / (DATA_W / 8);
        end else if (rwqe_data_valid) begin
            rwqe_beats <= rwqe_beats - 1;
            if (rwqe_beats == 1) rwqe_data_valid <= 1'b0;
        end
    end

    assign rwqe_data_last = rwqe_data_valid && (rwqe_beats == 1);

    omr_responder #(
        .DATA_W(DATA_W),
        .NUM_QP(NUM_QP),
        .QPN_W (QPN_W)
    ) dut (
        .clk                    (clk),
        .rst                    (rst),
        .cfg_ack_coalesce_count (rif.cfg_count),
        .cfg_ack_coalesce_timer (rif.cfg_timer),
        .s_rxreq_hdr_valid      (rif.hdr_valid),
        .s_rxreq_hdr_ready      (rif.hdr_ready),
        .s_rxreq_hdr_qpn        (rif.hdr_qpn[QPN_W-1:0]),
        .s_rxreq_hdr_opcode     (rif.hdr_opcode),
        .s_rxreq_hdr_psn        (rif.hdr_psn),
        .s_rxreq_hdr_ack_req    (rif.hdr_ack_req),
        .s_rxreq_hdr_solicited  (rif.hdr_solicited),
        .s_rxreq_hdr_msn        (rif.hdr_msn),
        .s_rxreq_hdr_raddr      (rif.hdr_raddr),
        .s_rxreq_hdr_key        (rif.hdr_key),
        .s_rxreq_hdr_msg_len    (rif.hdr_msg_len),
        .s_rxreq_hdr_imm        (rif.hdr_imm),
        .s_rxreq_hdr_payload_len(rif.hdr_payload_len),
        .s_rxreq_hdr_smac       (rif.hdr_smac),
        .s_rxreq_hdr_sip        (rif.hdr_sip),
        .s_rxreq_hdr_sport      (rif.hdr_sport),
        .s_rxreq_hdr_vlan_en    (rif.hdr_vlan_en),
        .s_rxreq_hdr_vlan_tci   (rif.hdr_vlan_tci),
        .s_rxreq_data_valid     (rif.data_valid),
        .s_rxreq_data_ready     (rif.data_ready),
        .s_rxreq_data_data      (rif.data_data),
        .s_rxreq_data_last      (rif.data_last),
        .m_ctx_req_valid        (rif.ctx_req_valid),
        .m_ctx_req_ready        (rif.ctx_req_ready),
        .m_ctx_req_qpn          (rif.ctx_req_qpn[QPN_W-1:0]),
        .m_ctx_req_write        (rif.ctx_req_write),
        .m_ctx_req_wmask        (rif.ctx_req_wmask),
        .m_ctx_req_wdata        (rif.ctx_req_wdata),
        .m_ctx_req_tag          (rif.ctx_req_tag),
        .s_ctx_rsp_valid        (rif.ctx_rsp_valid),
        .s_ctx_rsp_ready        (rif.ctx_rsp_ready),
        .s_ctx_rsp_tag          (rif.ctx_rsp_tag),
        .s_ctx_rsp_data         (rif.ctx_rsp_data),
        .m_wr_req_valid         (rif.wr_req_valid),
        .m_wr_req_ready         (rif.wr_req_ready),
        .m_wr_req_addr          (rif.wr_req_addr),
        .m_wr_req_len           (rif.wr_req_len),
        .m_wr_req_tag           (rif.wr_req_tag),
        .m_wr_data_valid        (rif.wr_data_valid),
        .m_wr_data_ready        (rif.wr_data_ready),
        .m_wr_data_data         (rif.wr_data_data),
        .m_wr_data_last         (rif.wr_data_last),
        .s_wr_rsp_valid         (rif.wr_rsp_valid),
        .s_wr_rsp_ready         (rif.wr_rsp_ready),
        .s_wr_rsp_tag           (rif.wr_rsp_tag),
        .s_wr_rsp_err           (rif.wr_rsp_err),
        .m_rd_req_valid         (rwqe_req_valid),
        .m_rd_req_ready         (rwqe_req_ready),
        .m_rd_req_addr          (),
        .m_rd_req_len           (rwqe_req_len),
        .m_rd_req_tag           (),
        .s_rd_data_valid        (rwqe_data_valid),
        .s_rd_data_ready        (),
        .s_rd_data_data         (DATA_W'(32'h0100_0000)),
        .s_rd_data_last         (rwqe_data_last),
        .s_rd_data_tag          (8'd0),
        .s_rd_data_err          (1'b0),
        .m_qperr_valid          (rif.qperr_valid),
        .m_qperr_ready          (rif.qperr_ready),
        .m_qperr_qpn            (rif.qperr_qpn[QPN_W-1:0]),
        .m_qperr_status         (rif.qperr_status),
        // Read hand-off: this bench sends no Read request; the table always has room
        .m_rdreq_valid          (),
        .m_rdreq_dup            (),
        .m_rdreq_qpn            (),
        .m_rdreq_psn            (),
        .m_rdreq_cnt            (),
        .m_rdreq_addr           (),
        .m_rdreq_len            (),
        .m_rdreq_msn            (),
        .m_rdreq_mtu            (),
        .m_rdreq_dmac           (),
        .m_rdreq_dip            (),
        .m_rdreq_vlan_en        (),
        .m_rdreq_vlan_tci       (),
        .m_rdreq_rqpn           (),
        .m_rdreq_sport          (),
        .m_rdreq_dscp           (),
        .m_rdreq_ready          (1'b1),
        .rdreq_room             (1'b1),
        .s_qpcfg_valid          (1'b0),
        .s_qpcfg_qpn            ({QPN_W{1'b0}}),
        .s_qpcfg_state          (3'd0),
        .m_ackq_valid           (rif.ack_valid),
        .m_ackq_ready           (rif.ack_ready),
        .m_ackq_qpn             (rif.ack_qpn[QPN_W-1:0]),
        .m_ackq_psn             (rif.ack_psn),
        .m_ackq_msn             (rif.ack_msn),
        .m_ackq_synd            (rif.ack_synd),
        .m_ackq_dmac            (rif.ack_dmac),
        .m_ackq_dip             (rif.ack_dip),
        .m_ackq_vlan_en         (rif.ack_vlan_en),
        .m_ackq_vlan_tci        (rif.ack_vlan_tci),
        .m_ackq_rqpn            (rif.ack_rqpn),
        .m_ackq_sport           (rif.ack_sport),
        .m_ackq_dscp            (rif.ack_dscp),
        .m_rcqe_valid           (rif.cqe_valid),
        .m_rcqe_ready           (rif.cqe_ready),
        .m_rcqe_cqn             (rif.cqe_cqn),
        .m_rcqe_qpn             (rif.cqe_qpn[QPN_W-1:0]),
        .m_rcqe_wr_id           (rif.cqe_wr_id),
        .m_rcqe_byte_len        (rif.cqe_byte_len),
        .m_rcqe_imm             (rif.cqe_imm),
        .m_rcqe_op              (rif.cqe_op),
        .m_rcqe_status          (rif.cqe_status),
        .m_rcqe_flags           (rif.cqe_flags),
        .m_rcqe_wqe_idx         (rif.cqe_wqe_idx),
        .m_rcqe_wait_seq        (rif.cqe_wait_seq),
        .evt                    (rif.evt)
    );

    initial begin
        responder_test #(DATA_W) t;
        t = new(ci, rif, NUM_QP);
        t.run();
    end
endmodule
