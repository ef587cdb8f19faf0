// tb_raw_steer: top of the raw-queue RX steering unit test. CONFIG selects the parameters of a
// shipped configuration as the specification gives them (Raw-queue RX steering, Parameters):
// 0 enclosure-100g (64 raw queues, 128 table entries, MAX_MTU 4096, 9-bit tag), 1 boot-25g (4,
// 128, 1024, 6). QUEUES, ENTRIES, MTU and TAG_BITS override a value inside the document's ranges
// (0: the configuration's). core_clk with a power-on reset ORed with the omr_clk_if reset request; the test
// is raw_test.
`include "omr_defs.vh"

module tb_raw_steer #(
    parameter int CONFIG   = 0,
    parameter int QUEUES   = 0,
    parameter int ENTRIES  = 0,
    parameter int MTU      = 0,
    parameter int TAG_BITS = 0
);
    import omr_dv_pkg::*;
    import tb_raw_steer_pkg::*;

    localparam int RAW_QUEUES = (QUEUES != 0) ? QUEUES : `OMR_CFG_SEL(CONFIG, 64, 4);
    localparam int RSS_ENTRIES = (ENTRIES != 0) ? ENTRIES : `OMR_CFG_SEL(CONFIG, 128, 128);
    localparam int MAX_MTU = (MTU != 0) ? MTU : `OMR_CFG_SEL(CONFIG, 4096, 1024);
    localparam int TAG_W = (TAG_BITS != 0) ? TAG_BITS : `OMR_CFG_SEL(CONFIG, 9, 6);
    localparam int QUEUE_W = $clog2(RAW_QUEUES);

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

    tb_raw_if rif (
        .clk(clk),
        .rst(rst)
    );

    if (TAG_W < 16) begin : g_tag_pad
        assign rif.steer_tag[15:TAG_W] = '0;
    end
    if (QUEUE_W < 8) begin : g_queue_pad
        assign rif.steer_queue[7:QUEUE_W] = '0;
    end

    omr_raw_steer #(
        .RAW_QUEUES (RAW_QUEUES),
        .RSS_ENTRIES(RSS_ENTRIES),
        .MAX_MTU    (MAX_MTU),
        .TAG_W      (TAG_W)
    ) dut (
        .clk           (clk),
        .rst           (rst),
        .cfg_udp_port  (rif.cfg_udp_port),
        .s_hdr_valid   (rif.hdr_valid),
        .s_hdr_data    (rif.hdr_data),
        .s_hdr_len     (rif.hdr_len),
        .s_hdr_err     (rif.hdr_err),
        .s_hdr_tag     (rif.hdr_tag[TAG_W-1:0]),
        .m_steer_valid (rif.steer_valid),
        .m_steer_tag   (rif.steer_tag[TAG_W-1:0]),
        .m_steer_class (rif.steer_class),
        .m_steer_raw   (rif.steer_raw),
        .m_steer_queue (rif.steer_queue[QUEUE_W-1:0]),
        .m_steer_hash  (rif.steer_hash),
        .s_reg_wr_valid(rif.reg_wr_valid),
        .s_reg_wr_ready(rif.reg_wr_ready),
        .s_reg_wr_addr (rif.reg_wr_addr),
        .s_reg_wr_data (rif.reg_wr_data),
        .s_reg_rd_valid(rif.reg_rd_valid),
        .s_reg_rd_addr (rif.reg_rd_addr),
        .m_reg_rd_valid(rif.reg_rd_ack),
        .m_reg_rd_data (rif.reg_rd_data)
    );

    initial begin
        raw_test t;
        t = new(ci, rif, RAW_QUEUES, RSS_ENTRIES, MAX_MTU, TAG_W);
        t.run();
    end
endmodule
