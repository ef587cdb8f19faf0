// tb_key: top of the key and translation unit test. CONFIG selects the parameters of a shipped
// configuration (Key and translation unit document, "Parameters"): 0 enclosure-100g (512-bit
// data, 128 keys, 256 pages), 1 boot-25g (128-bit data, 16 keys, 32 pages); 4 walks and 16
// request slots in both. core_clk with a power-on reset ORed with the omr_clk_if reset request;
// the test is key_test.
`include "omr_defs.vh"

module tb_key #(
    parameter int CONFIG = 0
);
    import omr_dv_pkg::*;
    import tb_key_pkg::*;

    localparam int DATA_W = `OMR_CFG_SEL(CONFIG, 512, 128);
    localparam int KEY_ENTRIES = `OMR_CFG_SEL(CONFIG, 128, 16);
    localparam int PAGE_ENTRIES = `OMR_CFG_SEL(CONFIG, 256, 32);
    localparam int WALKS = 4;
    localparam int REQ_SLOTS = 16;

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

    tb_key_if #(
        .DATA_W(DATA_W)
    ) kif (
        .clk(clk),
        .rst(rst)
    );

    omr_key_unit #(
        .DATA_W      (DATA_W),
        .KEY_ENTRIES (KEY_ENTRIES),
        .PAGE_ENTRIES(PAGE_ENTRIES),
        .WALKS       (WALKS),
        .REQ_SLOTS   (REQ_SLOTS)
    ) dut (
        .clk            (clk),
        .rst            (rst),
        .s_req_valid    (kif.req_valid),
        .s_req_ready    (kif.req_ready),
        .s_req_key      (kif.req_key),
        .s_req_pd       (kif.req_pd),
        .s_req_acc      (kif.req_acc),
        .s_req_va       (kif.req_va),
        .s_req_len      (kif.req_len),
        .s_req_tag      (kif.req_tag),
        .m_rsp_valid    (kif.rsp_valid),
        .m_rsp_ready    (kif.rsp_ready),
        .m_rsp_tag      (kif.rsp_tag),
        .m_rsp_code     (kif.rsp_code),
        .m_rsp_addr     (kif.rsp_addr),
        .m_rsp_xlen     (kif.rsp_xlen),
        .s_inv_valid    (kif.inv_valid),
        .s_inv_ready    (kif.inv_ready),
        .s_inv_op       (kif.inv_op),
        .s_inv_index    (kif.inv_index),
        .inv_busy       (kif.inv_busy),
        .m_rd_req_valid (kif.rd_req_valid),
        .m_rd_req_ready (kif.rd_req_ready),
        .m_rd_req_addr  (kif.rd_req_addr),
        .m_rd_req_len   (kif.rd_req_len),
        .m_rd_req_tag   (kif.rd_req_tag),
        .s_rd_data_valid(kif.rd_data_valid),
        .s_rd_data_ready(kif.rd_data_ready),
        .s_rd_data_data (kif.rd_data_data),
        .s_rd_data_last (kif.rd_data_last),
        .s_rd_data_tag  (kif.rd_data_tag),
        .s_rd_data_err  (kif.rd_data_err),
        .cfg_key_en     (kif.cfg_key_en),
        .cfg_key_base   (kif.cfg_key_base),
        .cfg_key_log    (kif.cfg_key_log),
        .evt            (kif.evt)
    );

    initial begin
        key_test #(DATA_W) t;
        t = new(ci, kif, WALKS, KEY_ENTRIES, PAGE_ENTRIES);
        t.run();
    end
endmodule
