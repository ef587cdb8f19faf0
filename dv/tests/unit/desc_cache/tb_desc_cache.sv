// tb_desc_cache: top of the descriptor cache unit test. CONFIG selects the parameters of a
// shipped configuration: 0 enclosure-100g (512-bit data, 16,384 QPs, 256 cells of 8 slots),
// 1 boot-25g (128-bit data, 64 QPs, 8 cells of 4 slots); WAYS the cells per set (0: as omr_top
// sets it, 4 in enclosure-100g and 2 in boot-25g; 1: direct-mapped). core_clk with a power-on
// reset ORed with the omr_clk_if reset request. The design's bound checker (omr_desc_cache_chk)
// comes with its file in files.f; the test is desc_cache_test.
`include "omr_defs.vh"

module tb_desc_cache #(
    parameter int CONFIG = 0,
    parameter int WAYS   = 0
);
    import omr_dv_pkg::*;
    import tb_desc_cache_pkg::*;

    localparam int DATA_W = `OMR_CFG_SEL(CONFIG, 512, 128);
    localparam int NUM_QP = `OMR_CFG_SEL(CONFIG, 16384, 64);
    localparam int QPN_W = `OMR_CFG_SEL(CONFIG, 14, 6);
    localparam int CELLS = `OMR_CFG_SEL(CONFIG, 256, 8);
    localparam int SLOTS = `OMR_CFG_SEL(CONFIG, 8, 4);
    localparam int NWAYS = (WAYS != 0) ? WAYS : `OMR_CFG_SEL(CONFIG, 4, 2);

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

    tb_desc_if #(
        .DATA_W(DATA_W)
    ) dif (
        .clk(clk),
        .rst(rst)
    );

    omr_desc_cache #(
        .DATA_W    (DATA_W),
        .NUM_QP    (NUM_QP),
        .QPN_W     (QPN_W),
        .DESC_CELLS(CELLS),
        .DESC_SLOTS(SLOTS),
        .DESC_WAYS (NWAYS)
    ) dut (
        .clk                   (clk),
        .rst                   (rst),
        .s_wqe_req_valid       (dif.req_valid),
        .s_wqe_req_ready       (dif.req_ready),
        .s_wqe_req_qpn         (dif.req_qpn[QPN_W-1:0]),
        .s_wqe_req_idx         (dif.req_idx),
        .s_wqe_req_sq_pi       (dif.req_sq_pi),
        .s_wqe_req_sq_base     (dif.req_sq_base),
        .s_wqe_req_sq_log      (dif.req_sq_log),
        .s_wqe_req_tag         (dif.req_tag),
        .m_wqe_rsp_valid       (dif.rsp_valid),
        .m_wqe_rsp_ready       (dif.rsp_ready),
        .m_wqe_rsp_tag         (dif.rsp_tag),
        .m_wqe_rsp_hit         (dif.rsp_hit),
        .m_wqe_rsp_err         (dif.rsp_err),
        .m_wqe_rsp_seg         (dif.rsp_seg),
        .m_wqe_rsp_last        (dif.rsp_last),
        .s_db_hint_valid       (dif.hint_valid),
        .s_db_hint_qpn         (dif.hint_qpn[QPN_W-1:0]),
        .s_db_hint_sq_pi       (dif.hint_sq_pi),
        .s_qp_new_valid        (dif.qp_new_valid),
        .s_qp_new_qpn          (dif.qp_new_qpn[QPN_W-1:0]),
        .m_rd_req_valid        (dif.rd_req_valid),
        .m_rd_req_ready        (dif.rd_req_ready),
        .m_rd_req_addr         (dif.rd_req_addr),
        .m_rd_req_len          (dif.rd_req_len),
        .m_rd_req_tag          (dif.rd_req_tag),
        .s_rd_data_valid       (dif.rd_data_valid),
        .s_rd_data_ready       (dif.rd_data_ready),
        .s_rd_data_data        (dif.rd_data_data),
        .s_rd_data_last        (dif.rd_data_last),
        .s_rd_data_tag         (dif.rd_data_tag),
        .s_rd_data_err         (dif.rd_data_err),
        .cfg_desc_refill_thresh(dif.thresh),
        .evt                   (dif.evt),
        .init_done             (dif.init_done)
    );

    initial begin
        desc_cache_test #(DATA_W) t;
        t = new(ci, dif, NUM_QP, CELLS, SLOTS, NWAYS);
        t.run();
    end
endmodule
