// tb_rdrsp: top of the RDMA Read responder unit test. CONFIG selects the parameters of a shipped
// configuration: 0 enclosure-100g (QPN_W 14, 256 table entries), 1 boot-25g (QPN_W 6, 16
// entries); the room margin is the unit's default (6). core_clk with a power-on reset ORed with
// the omr_clk_if reset request. The design's bound checker (omr_rdrsp_chk) and those of the
// cells it uses come with their files in files.f. The test is rdrsp_test.
`include "omr_defs.vh"

module tb_rdrsp #(
    parameter int CONFIG = 0
);
    import omr_dv_pkg::*;
    import tb_rdrsp_pkg::*;

    localparam int QPN_W = `OMR_CFG_SEL(CONFIG, 14, 6);
    localparam int ENTRIES = `OMR_CFG_SEL(CONFIG, 256, 16);
    localparam int MARGIN = 6;
    localparam int MAX_MTU_CODE = `OMR_CFG_SEL(CONFIG, 5, 3);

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

    tb_rdrsp_if rif (
        .clk(clk),
        .rst(rst)
    );

    // QPN outputs are QPN_W bits wide; the interface's upper bits are zero
    assign rif.rsp_qpn[15:QPN_W] = '0;

    omr_rdrsp #(
        .QPN_W  (QPN_W),
        .ENTRIES(ENTRIES),
        .MARGIN (MARGIN)
    ) dut (
        .clk                (clk),
        .rst                (rst),
        .s_rdreq_valid      (rif.rdreq_valid),
        .s_rdreq_ready      (rif.rdreq_ready),
        .s_rdreq_dup        (rif.rdreq_dup),
        .s_rdreq_qpn        (rif.rdreq_qpn[QPN_W-1:0]),
        .s_rdreq_psn        (rif.rdreq_psn),
        .s_rdreq_cnt        (rif.rdreq_cnt),
        .s_rdreq_addr       (rif.rdreq_addr),
        .s_rdreq_len        (rif.rdreq_len),
        .s_rdreq_msn        (rif.rdreq_msn),
        .s_rdreq_mtu        (rif.rdreq_mtu),
        .s_rdreq_dmac       (rif.rdreq_dmac),
        .s_rdreq_dip        (rif.rdreq_dip),
        .s_rdreq_vlan_en    (rif.rdreq_vlan_en),
        .s_rdreq_vlan_tci   (rif.rdreq_vlan_tci),
        .s_rdreq_rqpn       (rif.rdreq_rqpn),
        .s_rdreq_sport      (rif.rdreq_sport),
        .s_rdreq_dscp       (rif.rdreq_dscp),
        .s_act_in_cnt       (rif.act_in_cnt),
        .s_act_done_cnt     (rif.act_done_cnt),
        .s_scatter_req_cnt  (rif.scatter_req_cnt),
        .s_scatter_done_seq (rif.scatter_done_seq),
        .s_qpcfg_valid      (rif.qpcfg_valid),
        .s_qpcfg_qpn        (rif.qpcfg_qpn[QPN_W-1:0]),
        .s_qpcfg_state      (rif.qpcfg_state),
        .rdreq_room         (rif.rdreq_room),
        .m_rdrsp_valid      (rif.rsp_valid),
        .m_rdrsp_ready      (rif.rsp_ready),
        .m_rdrsp_qpn        (rif.rsp_qpn[QPN_W-1:0]),
        .m_rdrsp_opcode     (rif.rsp_opcode),
        .m_rdrsp_psn        (rif.rsp_psn),
        .m_rdrsp_ack_req    (rif.rsp_ack_req),
        .m_rdrsp_solicited  (rif.rsp_solicited),
        .m_rdrsp_msn        (rif.rsp_msn),
        .m_rdrsp_raddr      (rif.rsp_raddr),
        .m_rdrsp_rkey       (rif.rsp_rkey),
        .m_rdrsp_msg_len    (rif.rsp_msg_len),
        .m_rdrsp_imm        (rif.rsp_imm),
        .m_rdrsp_payload_len(rif.rsp_payload_len),
        .m_rdrsp_nslices    (rif.rsp_nslices),
        .m_rdrsp_dmac       (rif.rsp_dmac),
        .m_rdrsp_dip        (rif.rsp_dip),
        .m_rdrsp_vlan_en    (rif.rsp_vlan_en),
        .m_rdrsp_vlan_tci   (rif.rsp_vlan_tci),
        .m_rdrsp_rqpn       (rif.rsp_rqpn),
        .m_rdrsp_sport      (rif.rsp_sport),
        .m_rdrsp_dscp       (rif.rsp_dscp),
        .m_rdrsp_slice_valid(rif.slc_valid),
        .m_rdrsp_slice_ready(rif.slc_ready),
        .m_rdrsp_slice_addr (rif.slc_addr),
        .m_rdrsp_slice_len  (rif.slc_len),
        .m_rdrsp_slice_last (rif.slc_last),
        .evt                (rif.evt)
    );

    initial begin
        rdrsp_test t;
        t = new(ci, rif, QPN_W, ENTRIES, MARGIN, MAX_MTU_CODE);
        t.run();
    end
endmodule
