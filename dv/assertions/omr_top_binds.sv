// omr_top_binds: binds the protocol checkers to every bus port of omr_top, at compilation-unit
// scope (outside any module). Limits come from the configuration table (MAX_RD_OUT 64 / 8,
// MAX_WR_OUT 32 / 8, frames of 78 to 4178 bytes on TX, tuser on the last beat only on TX (a
// frame cut by a reset) and RX). Add this file, the three checker files and omr_defs.vh's
// include directory to every simulation of omr_top.
`include "omr_defs.vh"

bind omr_top omr_axi4_manager_chk #(
    .DATA_W(DATA_W),
    .ADDR_W(`OMR_ADDR_W),
    .WID_W(AXI_WID_W),
    .RID_W(AXI_RID_W),
    .MAX_RD_OUT(`OMR_CFG_SEL(CONFIG, 64, 8)),
    .MAX_WR_OUT(`OMR_CFG_SEL(CONFIG, 32, 8)),
    .MAX_BURST_BYTES(`OMR_AXI_MAX_BURST_BYTES),
    .BOUNDARY_BYTES(`OMR_AXI_BOUNDARY_BYTES),
    .RESET_IDLE(1'b1)
) u_axi4_manager_chk (
    .clk    (core_clk),
    .rst    (core_rst),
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

bind omr_top omr_axil_sub_chk #(
    .RESET_IDLE(1'b1)
) u_axil_sub_chk (
    .clk    (core_clk),
    .rst    (core_rst),
    .awaddr (s_axil_awaddr),
    .awprot (s_axil_awprot),
    .awvalid(s_axil_awvalid),
    .awready(s_axil_awready),
    .wdata  (s_axil_wdata),
    .wstrb  (s_axil_wstrb),
    .wvalid (s_axil_wvalid),
    .wready (s_axil_wready),
    .bresp  (s_axil_bresp),
    .bvalid (s_axil_bvalid),
    .bready (s_axil_bready),
    .araddr (s_axil_araddr),
    .arprot (s_axil_arprot),
    .arvalid(s_axil_arvalid),
    .arready(s_axil_arready),
    .rdata  (s_axil_rdata),
    .rresp  (s_axil_rresp),
    .rvalid (s_axil_rvalid),
    .rready (s_axil_rready)
);

bind omr_top omr_axis_chk #(
    .DATA_W(DATA_W),
    .HAS_READY(1'b1),
    .TUSER_MODE(1),
    .RESET_IDLE(1'b1),
    .MIN_FRAME_BYTES(`OMR_HDR_BYTES_NOVLAN + `OMR_CRC_BYTES),
    .MAX_FRAME_BYTES(`OMR_HDR_BYTES_VLAN + 4096 + `OMR_CRC_BYTES)
) u_axis_tx_chk (
    .clk   (mac_clk),
    .rst   (mac_rst),
    .tdata (m_axis_tx_tdata),
    .tkeep (m_axis_tx_tkeep),
    .tlast (m_axis_tx_tlast),
    .tuser (m_axis_tx_tuser),
    .tvalid(m_axis_tx_tvalid),
    .tready(m_axis_tx_tready)
);

// RX: the source is the testbench's MAC model, which keeps tvalid through a mac_clk reset in
// the middle of a frame; the reset check applies to the block's own outputs only.
bind omr_top omr_axis_chk #(
    .DATA_W(DATA_W),
    .HAS_READY(1'b0),
    .TUSER_MODE(1),
    .RESET_IDLE(1'b0)
) u_axis_rx_chk (
    .clk   (mac_clk),
    .rst   (mac_rst),
    .tdata (s_axis_rx_tdata),
    .tkeep (s_axis_rx_tkeep),
    .tlast (s_axis_rx_tlast),
    .tuser (s_axis_rx_tuser),
    .tvalid(s_axis_rx_tvalid),
    .tready(1'b1)
);

// Checkers of the segmenter's packet engine and output stage
bind omr_seg_engine omr_seg_engine_chk u_omr_seg_engine_chk (
    .clk            (clk),
    .rst            (rst),
    .pkt_push       (pkt_push),
    .pkt_payload_len(pkt_payload_len),
    .pkt_nslices    (pkt_nslices),
    .pkt_hold       (w6_hold),
    .slice_push     (slice_push),
    .slice_len      (slice_len),
    .slice_last     (slice_last),
    .w6_push        (w6_push)
);

bind omr_seg_out omr_seg_out_chk u_omr_seg_out_chk (
    .clk          (clk),
    .rst          (rst),
    .pkt_push     (pkt_push),
    .pkt_hold     (pkt_data[0]),
    .w6_push      (w6_push),
    .m_pkt_valid  (m_pkt_valid),
    .m_pkt_ready  (m_pkt_ready),
    .head_hold    (head_hold),
    .head_nsl     (head_nsl),
    .w6_done      (w6_done),
    .rel_cnt_reg  (rel_cnt_reg),
    .m_slice_valid(m_slice_valid),
    .m_slice_ready(m_slice_ready),
    .pktf_m_valid (pktf_m_valid),
    .pktf_m_end   (pktf_m_end),
    .slice_drop   (slice_drop),
    .pkt_drop     (pkt_drop),
    .sl_rel_reg   (sl_rel_reg),
    .w6_drop      (w6_drop),
    .w6_busy      (w6_busy)
);
