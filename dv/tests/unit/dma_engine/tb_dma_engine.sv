// tb_dma_engine: top of the DMA engine unit test. CONFIG selects the parameters of a shipped
// configuration (as the requirements give them): 0 enclosure-100g (DATA_W 512, 64 reads and 32
// writes outstanding, 16 KB read reorder buffer, IDs 6/5 bits), 1 boot-25g (128, 8 and 8, 2 KB,
// IDs 3/3).
// core_clk with a power-on reset ORed with the omr_clk_if reset request (reset under traffic).
// omr_axi4_manager_chk is bound to the engine's AXI4 port below, with the configuration's
// outstanding limits; the test is dma_engine_test.
`include "omr_defs.vh"

module tb_dma_engine #(
    parameter int CONFIG = 0
);
    import omr_dv_pkg::*;
    import tb_dma_engine_pkg::*;

    localparam int DATA_W = `OMR_CFG_SEL(CONFIG, 512, 128);
    localparam int RID_W = `OMR_CFG_SEL(CONFIG, 6, 3);
    localparam int WID_W = `OMR_CFG_SEL(CONFIG, 5, 3);
    localparam int MAX_RD_OUT = `OMR_CFG_SEL(CONFIG, 64, 8);
    localparam int MAX_WR_OUT = `OMR_CFG_SEL(CONFIG, 32, 8);
    localparam int RD_ROB_BYTES = `OMR_CFG_SEL(CONFIG, 16384, 2048);
    // Three read clients (descriptor, context, gather) with the shares and weights this test
    // was written for; the block's own instance has more clients and passes its own
    localparam int NRD = 3;
    localparam int NWR = `OMR_DMA_NUM_WR;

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

    omr_axi_if #(
        .DATA_W(DATA_W),
        .ADDR_W(48),
        .WID_W (WID_W),
        .RID_W (RID_W)
    ) axi (
        .clk(clk),
        .rst(rst)
    );
    tb_dma_if #(
        .DATA_W(DATA_W)
    ) dif (
        .clk(clk),
        .rst(rst)
    );

    // Client ports packed as the engine's vectors (client i at [i*W +: W])
    logic [       NRD-1:0] rd_req_valid;
    logic [       NRD-1:0] rd_req_ready;
    logic [    NRD*48-1:0] rd_req_addr;
    logic [    NRD*13-1:0] rd_req_len;
    logic [     NRD*8-1:0] rd_req_tag;
    logic [       NRD-1:0] rd_data_valid;
    logic [       NRD-1:0] rd_data_ready;
    logic [NRD*DATA_W-1:0] rd_data_data;
    logic [       NRD-1:0] rd_data_last;
    logic [     NRD*8-1:0] rd_data_tag;
    logic [       NRD-1:0] rd_data_err;
    logic [       NWR-1:0] wr_req_valid;
    logic [       NWR-1:0] wr_req_ready;
    logic [    NWR*48-1:0] wr_req_addr;
    logic [    NWR*13-1:0] wr_req_len;
    logic [     NWR*8-1:0] wr_req_tag;
    logic [       NWR-1:0] wr_data_valid;
    logic [       NWR-1:0] wr_data_ready;
    logic [NWR*DATA_W-1:0] wr_data_data;
    logic [       NWR-1:0] wr_data_last;
    logic [       NWR-1:0] wr_rsp_valid;
    logic [       NWR-1:0] wr_rsp_ready;
    logic [     NWR*8-1:0] wr_rsp_tag;
    logic [       NWR-1:0] wr_rsp_err;

    for (genvar i = 0; i < NRD; i++) begin : g_rd
        assign rd_req_valid[i]       = dif.rd_req_valid[i];
        assign dif.rd_req_ready[i]   = rd_req_ready[i];
        assign rd_req_addr[i*48+:48] = dif.rd_req_addr[i];
        assign rd_req_len[i*13+:13]  = dif.rd_req_len[i];
        assign rd_req_tag[i*8+:8]    = dif.rd_req_tag[i];
        assign dif.rd_data_valid[i]  = rd_data_valid[i];
        assign rd_data_ready[i]      = dif.rd_data_ready[i];
        assign dif.rd_data_data[i]   = rd_data_data[i*DATA_W+:DATA_W];
        assign dif.rd_data_last[i]   = rd_data_last[i];
        assign dif.rd_data_tag[i]    = rd_data_tag[i*8+:8];
        assign dif.rd_data_err[i]    = rd_data_err[i];
    end
    for (genvar i = 0; i < NWR; i++) begin : g_wr
        assign wr_req_valid[i]                = dif.wr_req_valid[i];
        assign dif.wr_req_ready[i]            = wr_req_ready[i];
        assign wr_req_addr[i*48+:48]          = dif.wr_req_addr[i];
        assign wr_req_len[i*13+:13]           = dif.wr_req_len[i];
        assign wr_req_tag[i*8+:8]             = dif.wr_req_tag[i];
        assign wr_data_valid[i]               = dif.wr_data_valid[i];
        assign dif.wr_data_ready[i]           = wr_data_ready[i];
        assign wr_data_data[i*DATA_W+:DATA_W] = dif.wr_data_data[i];
        assign wr_data_last[i]                = dif.wr_data_last[i];
        assign dif.wr_rsp_valid[i]            = wr_rsp_valid[i];
        assign wr_rsp_ready[i]                = dif.wr_rsp_ready[i];
        assign dif.wr_rsp_tag[i]              = wr_rsp_tag[i*8+:8];
        assign dif.wr_rsp_err[i]              = wr_rsp_err[i];
    end

    omr_dma_engine #(
        .DATA_W      (DATA_W),
        .AXI_RID_W   (RID_W),
        .AXI_WID_W   (WID_W),
        .MAX_RD_OUT  (MAX_RD_OUT),
        .MAX_WR_OUT  (MAX_WR_OUT),
        .RD_ROB_BYTES(RD_ROB_BYTES),
        .NUM_RD      (NRD),
        .RD_SHARE    ({5'd10, 5'd2, 5'd4}),
        .RD_WEIGHTS  (12'h211)
    ) dut (
        .clk             (clk),
        .rst             (rst),
        .s_rd_req_valid  (rd_req_valid),
        .s_rd_req_ready  (rd_req_ready),
        .s_rd_req_addr   (rd_req_addr),
        .s_rd_req_len    (rd_req_len),
        .s_rd_req_tag    (rd_req_tag),
        .m_rd_data_valid (rd_data_valid),
        .m_rd_data_ready (rd_data_ready),
        .m_rd_data_data  (rd_data_data),
        .m_rd_data_last  (rd_data_last),
        .m_rd_data_tag   (rd_data_tag),
        .m_rd_data_err   (rd_data_err),
        .s_wr_req_valid  (wr_req_valid),
        .s_wr_req_ready  (wr_req_ready),
        .s_wr_req_addr   (wr_req_addr),
        .s_wr_req_len    (wr_req_len),
        .s_wr_req_tag    (wr_req_tag),
        .s_wr_data_valid (wr_data_valid),
        .s_wr_data_ready (wr_data_ready),
        .s_wr_data_data  (wr_data_data),
        .s_wr_data_last  (wr_data_last),
        .m_wr_rsp_valid  (wr_rsp_valid),
        .m_wr_rsp_ready  (wr_rsp_ready),
        .m_wr_rsp_tag    (wr_rsp_tag),
        .m_wr_rsp_err    (wr_rsp_err),
        .scatter_done_seq(dif.scatter_done_seq),
        .m_axi_awid      (axi.awid),
        .m_axi_awaddr    (axi.awaddr),
        .m_axi_awlen     (axi.awlen),
        .m_axi_awsize    (axi.awsize),
        .m_axi_awburst   (axi.awburst),
        .m_axi_awlock    (axi.awlock),
        .m_axi_awcache   (axi.awcache),
        .m_axi_awprot    (axi.awprot),
        .m_axi_awqos     (axi.awqos),
        .m_axi_awvalid   (axi.awvalid),
        .m_axi_awready   (axi.awready),
        .m_axi_wdata     (axi.wdata),
        .m_axi_wstrb     (axi.wstrb),
        .m_axi_wlast     (axi.wlast),
        .m_axi_wvalid    (axi.wvalid),
        .m_axi_wready    (axi.wready),
        .m_axi_bid       (axi.bid),
        .m_axi_bresp     (axi.bresp),
        .m_axi_bvalid    (axi.bvalid),
        .m_axi_bready    (axi.bready),
        .m_axi_arid      (axi.arid),
        .m_axi_araddr    (axi.araddr),
        .m_axi_arlen     (axi.arlen),
        .m_axi_arsize    (axi.arsize),
        .m_axi_arburst   (axi.arburst),
        .m_axi_arlock    (axi.arlock),
        .m_axi_arcache   (axi.arcache),
        .m_axi_arprot    (axi.arprot),
        .m_axi_arqos     (axi.arqos),
        .m_axi_arvalid   (axi.arvalid),
        .m_axi_arready   (axi.arready),
        .m_axi_rid       (axi.rid),
        .m_axi_rdata     (axi.rdata),
        .m_axi_rresp     (axi.rresp),
        .m_axi_rlast     (axi.rlast),
        .m_axi_rvalid    (axi.rvalid),
        .m_axi_rready    (axi.rready),
        .evt             (dif.evt)
    );

    initial begin
        dma_engine_test #(DATA_W, WID_W, RID_W, MAX_RD_OUT, MAX_WR_OUT) t;
        t = new(ci, dif, axi);
        t.run();
    end
endmodule

// AXI4 manager protocol checker on the engine's port, limits from the engine's parameters
// (which this testbench sets from the configuration table)
bind omr_dma_engine omr_axi4_manager_chk #(
    .DATA_W         (DATA_W),
    .ADDR_W         (`OMR_ADDR_W),
    .WID_W          (AXI_WID_W),
    .RID_W          (AXI_RID_W),
    .MAX_RD_OUT     (MAX_RD_OUT),
    .MAX_WR_OUT     (MAX_WR_OUT),
    .MAX_BURST_BYTES(`OMR_AXI_MAX_BURST_BYTES),
    .BOUNDARY_BYTES (`OMR_AXI_BOUNDARY_BYTES)
) u_tb_axi4_manager_chk (
    .clk    (clk),
    .rst    (rst),
    .awid   (m_axi_awid),
    .awaddr (m_axi_awaddr),
    .awlen  (m_axi_awlen),
    .awsize (m_axi_awsize),
    .awburst(m_axi_awburst),
    .awlock (m_axi_awlock),
    .awcache(m_axi_awcache),
    .awprot (m_axi_awprot),
    .awqos  (m_axi_awqos),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .wdata  (m_axi_wdata),
    .wstrb  (m_axi_wstrb),
    .wlast  (m_axi_wlast),
    .wvalid (m_axi_wvalid),
    .wready (m_axi_wready),
    .bid    (m_axi_bid),
    .bresp  (m_axi_bresp),
    .bvalid (m_axi_bvalid),
    .bready (m_axi_bready),
    .arid   (m_axi_arid),
    .araddr (m_axi_araddr),
    .arlen  (m_axi_arlen),
    .arsize (m_axi_arsize),
    .arburst(m_axi_arburst),
    .arlock (m_axi_arlock),
    .arcache(m_axi_arcache),
    .arprot (m_axi_arprot),
    .arqos  (m_axi_arqos),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .rid    (m_axi_rid),
    .rdata  (m_axi_rdata),
    .rresp  (m_axi_rresp),
    .rlast  (m_axi_rlast),
    .rvalid (m_axi_rvalid),
    .rready (m_axi_rready)
);
