// tb_retx_timer: top of the retransmit timer wheel unit test. CONFIG selects the parameters
// omr_top gives the unit in a shipped configuration: 0 enclosure-100g (16,384 QPs, 1,024
// slots), 1 boot-25g (64 QPs, 64 slots); 4 fire FIFO entries. SLOTS and FIRE_DEPTH may be
// overridden (0: the configuration's value); LINK_K is log2(SLOTS) - 2, omr_top's figure. core_clk
// with a power-on reset ORed with the omr_clk_if reset request; the test is tmr_test.
`include "omr_defs.vh"

module tb_retx_timer #(
    parameter int CONFIG     = 0,
    parameter int SLOTS      = 0,
    parameter int FIRE_DEPTH = 0
);
    import omr_dv_pkg::*;
    import tb_retx_timer_pkg::*;

    localparam int NUM_QP = `OMR_CFG_SEL(CONFIG, 16384, 64);
    localparam int QPN_W = `OMR_CFG_SEL(CONFIG, 14, 6);
    localparam int NSLOTS = (SLOTS != 0) ? SLOTS : `OMR_CFG_SEL(CONFIG, 1024, 64);
    localparam int FDEPTH = (FIRE_DEPTH != 0) ? FIRE_DEPTH : 4;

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

    tb_tmr_if tif (
        .clk(clk),
        .rst(rst)
    );

    assign tif.fire_qpn[15:QPN_W] = '0;

    assign tif.evt[7:4]           = '0;

    // The longest link of omr_top's configurations: log2(SLOTS) - 2 (8 at 1,024 slots, 4 at 64)
    localparam int LINK_K = $clog2(NSLOTS) - 2;

    omr_retx_timer #(
        .QPN_W     (QPN_W),
        .SLOTS     (NSLOTS),
        .FIRE_DEPTH(FDEPTH),
        .LINK_K    (LINK_K)
    ) dut (
        .clk             (clk),
        .rst             (rst),
        .s_tmr_arm_valid (tif.arm_valid),
        .s_tmr_arm_ready (tif.arm_ready),
        .s_tmr_arm_qpn   (tif.arm_qpn[QPN_W-1:0]),
        .s_tmr_arm_code  (tif.arm_code),
        .s_tmr_cmd_valid (tif.cmd_valid),
        .s_tmr_cmd_ready (tif.cmd_ready),
        .s_tmr_cmd_qpn   (tif.cmd_qpn[QPN_W-1:0]),
        .s_tmr_cmd_k     (tif.cmd_k),
        .s_qpcfg_valid   (tif.qpcfg_valid),
        .s_qpcfg_ready   (tif.qpcfg_ready),
        .s_qpcfg_qpn     (tif.qpcfg_qpn[QPN_W-1:0]),
        .s_qpcfg_state   (tif.qpcfg_state),
        .m_tmr_fire_valid(tif.fire_valid),
        .m_tmr_fire_ready(tif.fire_ready),
        .m_tmr_fire_qpn  (tif.fire_qpn[QPN_W-1:0]),
        .now             (tif.now),
        .cfg_retx_tick   (tif.cfg_tick),
        .init_done       (tif.init_done),
        .evt             (tif.evt[3:0])
    );

    initial begin
        tmr_test t;
        t = new(ci, tif, NUM_QP, NSLOTS, FDEPTH, LINK_K);
        t.run();
    end
endmodule
