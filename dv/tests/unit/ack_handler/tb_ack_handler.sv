// tb_ack_handler: top of the requester ACK handling unit test. CONFIG selects the parameters of
// a shipped configuration: 0 enclosure-100g (16,384 QPs, 512-bit DMA data, 4 KB MTU, 32 job
// slots), 1 boot-25g (64 QPs, 128-bit, 1 KB, 4 slots); 8 segments per re-read, 4-entry output
// queues (the unit's defaults). core_clk with a power-on reset ORed with the omr_clk_if reset request. The
// design's bound checkers come with their files in files.f; the test is ack_test.
`include "omr_defs.vh"

module tb_ack_handler #(
    parameter int CONFIG     = 0,
    // Job slots at boot-25g: the unit's default (4) unless set; omr_top instantiates 16
    parameter int NJOBS_BOOT = 4
);
    import omr_dv_pkg::*;
    import tb_ack_handler_pkg::*;

    localparam int NUM_QP = `OMR_CFG_SEL(CONFIG, 16384, 64);
    localparam int QPN_W = `OMR_CFG_SEL(CONFIG, 14, 6);
    localparam int DATA_W = `OMR_CFG_SEL(CONFIG, 512, 128);
    localparam int MAX_MTU = `OMR_CFG_SEL(CONFIG, 4096, 1024);
    localparam int NJOBS = `OMR_CFG_SEL(CONFIG, 32, NJOBS_BOOT);
    localparam int READ_SEGS = 8;
    localparam int OUT_DEPTH = 4;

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

    tb_ack_if aif (
        .clk(clk),
        .rst(rst)
    );

    // QPN outputs are QPN_W bits wide; the interface's upper bits are zero
    assign aif.ctx_req_qpn[15:QPN_W] = '0;
    assign aif.cqe_qpn[15:QPN_W]     = '0;
    assign aif.wake_qpn[15:QPN_W]    = '0;
    assign aif.tmr_qpn[15:QPN_W]     = '0;
    assign aif.qperr_qpn[15:QPN_W]   = '0;
    assign aif.drop_qpn[15:QPN_W]    = '0;
    // The timer link command carries an exponent (tmr_code; tmr_op is unused, 0); the timer
    // check carries no kind. The wheel's tick position (tmr_now) is a count of 1,024-cycle ticks
    logic [31:0] tmr_now;
    logic [ 9:0] tmr_div;
    assign aif.tmr_op  = 2'd0;
    assign aif.tmr_now = tmr_now;
    always_ff @(posedge clk) begin
        if (rst) begin
            tmr_now <= '0;
            tmr_div <= '0;
        end else begin
            tmr_div <= tmr_div + 1'b1;
            if (tmr_div == 10'd1023) tmr_now <= tmr_now + 1'b1;
        end
    end

    // QP notices: idle (no notice) until a test drives them
    initial begin
        aif.qpcfg_valid = 1'b0;
        aif.qpcfg_qpn   = '0;
        aif.qpcfg_state = '0;
    end

    omr_ack_handler #(
        .CONFIG   (CONFIG),
        .NUM_QP   (NUM_QP),
        .QPN_W    (QPN_W),
        .DATA_W   (DATA_W),
        .MAX_MTU  (MAX_MTU),
        .NJOBS    (NJOBS),
        .READ_SEGS(READ_SEGS),
        .OUT_DEPTH(OUT_DEPTH),
        .READ_RESP(0)
    ) dut (
        .clk                    (clk),
        .rst                    (rst),
        .s_rxrsp_hdr_valid      (aif.hdr_valid),
        .s_rxrsp_hdr_ready      (aif.hdr_ready),
        .s_rxrsp_hdr_qpn        (aif.hdr_qpn[QPN_W-1:0]),
        .s_rxrsp_hdr_opcode     (aif.hdr_opcode),
        .s_rxrsp_hdr_psn        (aif.hdr_psn),
        .s_rxrsp_hdr_synd       (aif.hdr_synd),
        .s_rxrsp_hdr_msn        (aif.hdr_msn),
        .s_rxrsp_hdr_payload_len(13'd0),
        .s_rxrsp_data_valid     (aif.data_valid),
        .s_rxrsp_data_ready     (aif.data_ready),
        .s_rxrsp_data_last      (aif.data_last),
        // Read responses are not handled here (READ_RESP 0): no placement unit
        .rdq_free_valid         (1'b0),
        .rdq_free_idx           ('0),
        .m_rdq_alloc            (),
        .m_rdq_alloc_plen       (),
        .m_rdq_dec_valid        (),
        .m_rdq_dec_slot         (),
        .m_rdq_dec_place        (),
        .m_rdq_dec_reason       (),
        .m_rdq_dec_qpn          (),
        .m_rdq_dec_last         (),
        .m_rdq_dec_sq_base      (),
        .m_rdq_dec_sq_log       (),
        .m_rdq_dec_sq_idx       (),
        .m_rdq_dec_nseg         (),
        .m_rdq_dec_off          (),
        .s_rdq_done_valid       (1'b0),
        .s_rdq_done_ready       (),
        .s_rdq_done_slot        ('0),
        .s_rdq_done_qpn         ('0),
        .s_rdq_done_last        (1'b0),
        .s_rdq_done_err         (1'b0),
        .s_tmr_fire_valid       (aif.fire_valid),
        .s_tmr_fire_ready       (aif.fire_ready),
        .s_tmr_fire_qpn         (aif.fire_qpn[QPN_W-1:0]),
        .tmr_now                (tmr_now),
        .s_flush_valid          (aif.flush_valid),
        .s_flush_ready          (aif.flush_ready),
        .s_flush_qpn            (aif.flush_qpn[QPN_W-1:0]),
        .s_flush_status         (aif.flush_status),
        .s_qpcfg_valid          (aif.qpcfg_valid),
        .s_qpcfg_qpn            (aif.qpcfg_qpn[QPN_W-1:0]),
        .s_qpcfg_state          (aif.qpcfg_state),
        .m_ctx_req_valid        (aif.ctx_req_valid),
        .m_ctx_req_ready        (aif.ctx_req_ready),
        .m_ctx_req_qpn          (aif.ctx_req_qpn[QPN_W-1:0]),
        .m_ctx_req_write        (aif.ctx_req_write),
        .m_ctx_req_wmask        (aif.ctx_req_wmask),
        .m_ctx_req_wdata        (aif.ctx_req_wdata),
        .m_ctx_req_tag          (aif.ctx_req_tag),
        .s_ctx_rsp_valid        (aif.ctx_rsp_valid),
        .s_ctx_rsp_ready        (aif.ctx_rsp_ready),
        .s_ctx_rsp_tag          (aif.ctx_rsp_tag),
        .s_ctx_rsp_data         (aif.ctx_rsp_data),
        .m_rd_req_valid         (aif.rd_req_valid),
        .m_rd_req_ready         (aif.rd_req_ready),
        .m_rd_req_addr          (aif.rd_req_addr),
        .m_rd_req_len           (aif.rd_req_len),
        .m_rd_req_tag           (aif.rd_req_tag),
        .s_rd_data_valid        (aif.rd_data_valid),
        .s_rd_data_ready        (aif.rd_data_ready),
        .s_rd_data_data         (aif.rd_data_data[DATA_W-1:0]),
        .s_rd_data_last         (aif.rd_data_last),
        .s_rd_data_tag          (aif.rd_data_tag),
        .s_rd_data_err          (aif.rd_data_err),
        .m_scqe_valid           (aif.cqe_valid),
        .m_scqe_ready           (aif.cqe_ready),
        .m_scqe_cqn             (aif.cqe_cqn),
        .m_scqe_qpn             (aif.cqe_qpn[QPN_W-1:0]),
        .m_scqe_wr_id           (aif.cqe_wr_id),
        .m_scqe_byte_len        (aif.cqe_byte_len),
        .m_scqe_imm             (aif.cqe_imm),
        .m_scqe_op              (aif.cqe_op),
        .m_scqe_status          (aif.cqe_status),
        .m_scqe_flags           (aif.cqe_flags),
        .m_scqe_wqe_idx         (aif.cqe_wqe_idx),
        .m_scqe_wait_seq        (aif.cqe_wait_seq),
        .m_wake_valid           (aif.wake_valid),
        .m_wake_ready           (aif.wake_ready),
        .m_wake_qpn             (aif.wake_qpn[QPN_W-1:0]),
        .m_wake_kick            (aif.wake_kick),
        .m_tmr_cmd_valid        (aif.tmr_valid),
        .m_tmr_cmd_ready        (aif.tmr_ready),
        .m_tmr_cmd_qpn          (aif.tmr_qpn[QPN_W-1:0]),
        .m_tmr_cmd_k            (aif.tmr_code),
        .m_qperr_valid          (aif.qperr_valid),
        .m_qperr_ready          (aif.qperr_ready),
        .m_qperr_qpn            (aif.qperr_qpn[QPN_W-1:0]),
        .m_qperr_status         (aif.qperr_status),
        .m_qps_drop_valid       (aif.drop_valid),
        .m_qps_drop_qpn         (aif.drop_qpn[QPN_W-1:0]),
        .evt                    (aif.evt)
    );

    initial begin
        ack_test t;
        ack_qp::max_mtu = MAX_MTU;
        t               = new(ci, aif, NUM_QP, DATA_W, NJOBS, READ_SEGS);
        t.run();
    end
endmodule
