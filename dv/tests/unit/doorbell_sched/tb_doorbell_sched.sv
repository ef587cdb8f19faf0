// tb_doorbell_sched: top of the doorbell scheduler unit test. CONFIG selects the parameters of
// a shipped configuration: 0 enclosure-100g (16,384 QPs, QPN_W 14), 1 boot-25g (64 QPs,
// QPN_W 6); the doorbell FIFO is 64 deep in both. core_clk with a power-on reset ORed with the
// omr_clk_if reset request. The design's bound checker (omr_doorbell_sched_chk) and those of
// the cells it uses come with their files in files.f; the test is sched_test.
`include "omr_defs.vh"

module tb_doorbell_sched #(
    parameter int CONFIG = 0
);
    import omr_dv_pkg::*;
    import tb_doorbell_sched_pkg::*;

    localparam int NUM_QP = `OMR_CFG_SEL(CONFIG, 16384, 64);
    localparam int QPN_W = `OMR_CFG_SEL(CONFIG, 14, 6);
    localparam int DB_DEPTH = 64;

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

    tb_sched_if sif (
        .clk(clk),
        .rst(rst)
    );

    omr_doorbell_sched #(
        .NUM_QP       (NUM_QP),
        .QPN_W        (QPN_W),
        .DB_FIFO_DEPTH(DB_DEPTH)
    ) dut (
        .clk              (clk),
        .rst              (rst),
        .s_db_valid       (sif.db_valid),
        .s_db_ready       (sif.db_ready),
        .s_db_qpn         (sif.db_qpn[QPN_W-1:0]),
        .s_db_sq_pi       (sif.db_sq_pi),
        .s_qpcfg_valid    (sif.qpcfg_valid),
        .s_qpcfg_ready    (sif.qpcfg_ready),
        .s_qpcfg_qpn      (sif.qpcfg_qpn[QPN_W-1:0]),
        .s_qpcfg_class    (sif.qpcfg_class),
        .m_sched_valid    (sif.sched_valid),
        .m_sched_ready    (sif.sched_ready),
        .m_sched_qpn      (sif.sched_qpn[QPN_W-1:0]),
        .m_sched_sq_pi    (sif.sched_sq_pi),
        .m_sched_class    (sif.sched_class),
        .s_turn_valid     (sif.turn_valid),
        .s_turn_ready     (sif.turn_ready),
        .s_turn_qpn       (sif.turn_qpn[QPN_W-1:0]),
        .s_turn_sq_next   (sif.turn_sq_next),
        .s_turn_pkts      (sif.turn_pkts),
        .s_turn_reason    (sif.turn_reason),
        .s_wake_valid     (sif.wake_valid),
        .s_wake_ready     (sif.wake_ready),
        .s_wake_qpn       (sif.wake_qpn[QPN_W-1:0]),
        .s_wake_kick      (1'b0),
        .cfg_enable       (sif.enable),
        .cfg_sched_quantum(sif.quantum),
        .cfg_sched_freeze (sif.freeze),
        .cfg_sched_step   (sif.step),
        .evt              (sif.evt),
        .init_done        (sif.init_done)
    );
    assign sif.sched_qpn[15:QPN_W] = '0;

    initial begin
        sched_test t;
        t = new(ci, sif, NUM_QP, DB_DEPTH);
        t.run();
    end
endmodule
