// omr_top: Omaha-RNIC, RDMA datapath for Ethernet-attached SSD controllers.
// Function: 16,384 (64) reliable connections on one Ethernet port; RDMA Write over the
//   project's reliable transport in UDP/IPv4 (the Transport document). Units, in request order:
//   register file -> doorbell scheduler -> segmenter (context cache, descriptor cache) ->
//   TX frame builder (gather through the DMA engine) -> MAC TX; MAC RX -> RX parser ->
//   responder (scatter through the DMA engine, ACKs to the TX frame builder) and requester
//   ACK handling -> completion unit (CQE writes, interrupts).
// Clocks: core_clk for every unit and the AXI4/AXI4-Lite ports; mac_clk only for the MAC
//   sides of the TX and RX frame FIFOs inside the TX frame builder and the RX parser.
// Handshakes: AXI4 manager, AXI4-Lite subordinate, AXI4-Stream TX (tready) and RX (no tready).
// Latency: doorbell to first TX beat and last RX beat to ACK are measured by the top-level
//   tests (the Test plan document).
// Configuration: CONFIG selects enclosure-100g (0) or boot-25g (1); the Configurations document.

`default_nettype none

`include "omr_defs.vh"

module omr_top #(
    // Configuration select: `OMR_CFG_ENCLOSURE_100G (0) or `OMR_CFG_BOOT_25G (1)
    parameter integer CONFIG    = `OMR_CFG_ENCLOSURE_100G,
    // Derived sizes (the Configurations document); override only for unit experiments
    parameter integer DATA_W    = `OMR_CFG_SEL(CONFIG, 512, 128),
    parameter integer AXI_RID_W = `OMR_CFG_SEL(CONFIG, 6, 3),
    parameter integer AXI_WID_W = `OMR_CFG_SEL(CONFIG, 5, 3),
    // Reset value of the RETX_TICK register: timer wheel tick in core_clk cycles (2.56 us at
    // 400 MHz); 0 stops the wheel, else at least `OMR_RETX_TICK_MIN (the Retransmit timer wheel
    // document, "Codes" and "Shortest tick")
    parameter integer RETX_TICK = 1024
) (
    // Clocks and synchronous active-high resets
    input wire core_clk,
    input wire core_rst,
    input wire mac_clk,
    input wire mac_rst,

    // AXI4 manager to the SoC fabric (core_clk): write address channel
    output wire [  AXI_WID_W-1:0] m_axi_awid,
    output wire [`OMR_ADDR_W-1:0] m_axi_awaddr,
    output wire [            7:0] m_axi_awlen,
    output wire [            2:0] m_axi_awsize,
    output wire [            1:0] m_axi_awburst,
    output wire                   m_axi_awlock,
    output wire [            3:0] m_axi_awcache,
    output wire [            2:0] m_axi_awprot,
    output wire [            3:0] m_axi_awqos,
    output wire                   m_axi_awvalid,
    input  wire                   m_axi_awready,
    // AXI4 manager: write data channel
    output wire [     DATA_W-1:0] m_axi_wdata,
    output wire [   DATA_W/8-1:0] m_axi_wstrb,
    output wire                   m_axi_wlast,
    output wire                   m_axi_wvalid,
    input  wire                   m_axi_wready,
    // AXI4 manager: write response channel
    input  wire [  AXI_WID_W-1:0] m_axi_bid,
    input  wire [            1:0] m_axi_bresp,
    input  wire                   m_axi_bvalid,
    output wire                   m_axi_bready,
    // AXI4 manager: read address channel
    output wire [  AXI_RID_W-1:0] m_axi_arid,
    output wire [`OMR_ADDR_W-1:0] m_axi_araddr,
    output wire [            7:0] m_axi_arlen,
    output wire [            2:0] m_axi_arsize,
    output wire [            1:0] m_axi_arburst,
    output wire                   m_axi_arlock,
    output wire [            3:0] m_axi_arcache,
    output wire [            2:0] m_axi_arprot,
    output wire [            3:0] m_axi_arqos,
    output wire                   m_axi_arvalid,
    input  wire                   m_axi_arready,
    // AXI4 manager: read data channel
    input  wire [  AXI_RID_W-1:0] m_axi_rid,
    input  wire [     DATA_W-1:0] m_axi_rdata,
    input  wire [            1:0] m_axi_rresp,
    input  wire                   m_axi_rlast,
    input  wire                   m_axi_rvalid,
    output wire                   m_axi_rready,

    // AXI4-Lite subordinate from the SoC fabric (core_clk)
    input  wire [`OMR_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                 2:0] s_axil_awprot,
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [                31:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    output wire [                 1:0] s_axil_bresp,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    input  wire [`OMR_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                 2:0] s_axil_arprot,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    output wire [                31:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,

    // AXI4-Stream TX to the MAC client (mac_clk); tuser marks a frame to be discarded
    output wire [  DATA_W-1:0] m_axis_tx_tdata,
    output wire [DATA_W/8-1:0] m_axis_tx_tkeep,
    output wire                m_axis_tx_tlast,
    output wire                m_axis_tx_tuser,
    output wire                m_axis_tx_tvalid,
    input  wire                m_axis_tx_tready,

    // AXI4-Stream RX from the MAC client (mac_clk); no tready: RX never back-pressures the MAC;
    // tuser on the last beat marks a frame with a bad FCS or a PHY error
    input wire [  DATA_W-1:0] s_axis_rx_tdata,
    input wire [DATA_W/8-1:0] s_axis_rx_tkeep,
    input wire                s_axis_rx_tlast,
    input wire                s_axis_rx_tuser,
    input wire                s_axis_rx_tvalid,

    // Level interrupts (core_clk), one per vector
    output wire [`OMR_NUM_IRQ-1:0] irq
);

    // -----------------------------------------------------------------------------------------
    // Configuration sizes (the Configurations document)
    // -----------------------------------------------------------------------------------------
    localparam integer NUM_QP = `OMR_CFG_SEL(CONFIG, 16384, 64);
    localparam integer QPN_W = `OMR_CFG_SEL(CONFIG, 14, 6);
    localparam integer CTX_ENTRIES = `OMR_CFG_SEL(CONFIG, 512, 16);
    localparam integer CTX_WAYS = `OMR_CFG_SEL(CONFIG, 4, 2);
    localparam integer CTX_ROB_ENTRIES = `OMR_CFG_SEL(CONFIG, 256, 16);
    localparam integer DESC_CELLS = `OMR_CFG_SEL(CONFIG, 256, 8);
    localparam integer DESC_SLOTS = `OMR_CFG_SEL(CONFIG, 8, 4);
    localparam integer MAX_RD_OUT = `OMR_CFG_SEL(CONFIG, 64, 8);
    localparam integer MAX_WR_OUT = `OMR_CFG_SEL(CONFIG, 32, 8);
    // boot-25g: 4 KB, not the requirements' 2 KB, so that each of the six read clients' shares
    // (sixteenths) holds at least 256 bytes beside the gather's (the DMA engine document,
    // reorder-buffer sizing)
    localparam integer RD_ROB_BYTES = `OMR_CFG_SEL(CONFIG, 16384, 4096);
    // Read reorder-buffer shares in sixteenths, client c at [5c +: 5] (the DMA engine document,
    // reorder-buffer sizing). enclosure-100g: descriptor 2, context 1, request gather 10, ACK
    // handling 1, receive WQE 1, read-response gather 1. boot-25g: descriptor 2, context 2,
    // request gather 8, ACK handling 1, receive WQE 2, read-response gather 1: a five-segment
    // receive-WQE fetch (320 bytes) fits its 512-byte share and goes out at once, four context
    // fills can be in flight, and 2 KB still covers 25 Gb/s of gather at 200 cycles of latency
    localparam [`OMR_DMA_NUM_RD*5-1:0] RD_SHARE_ENC = {5'd1, 5'd1, 5'd1, 5'd10, 5'd1, 5'd2};
    localparam [`OMR_DMA_NUM_RD*5-1:0] RD_SHARE_BOOT = {5'd1, 5'd2, 5'd1, 5'd8, 5'd2, 5'd2};
    localparam [`OMR_DMA_NUM_RD*5-1:0] RD_SHARE = `OMR_CFG_SEL(CONFIG, RD_SHARE_ENC, RD_SHARE_BOOT);
    // Longest read burst: 16 beats in both configurations (1 KB at 512 bits, 256 B at 128
    // bits), so that a gather burst holds the R channel for at most 16 cycles ahead of a
    // context fill or receive-WQE fetch (the memory does not interleave bursts)
    localparam integer RD_MAX_BURST = `OMR_CFG_SEL(CONFIG, 1024, 256);
    // Read arbitration weights, client c at [4c +: 4]: the gathers 2, the others 1
    localparam [`OMR_DMA_NUM_RD*4-1:0] RD_WEIGHTS = 24'h211211;
    // Write arbitration weights, client c at [4c +: 4]: scatter 2, the others 1
    localparam [`OMR_DMA_NUM_WR*4-1:0] WR_WEIGHTS = 16'h1121;
    localparam integer RWQE_SLOTS = `OMR_CFG_SEL(CONFIG, 16, 8);
    localparam integer RRT_ENTRIES = `OMR_CFG_SEL(CONFIG, 256, 16);
    localparam integer TXBUF_BYTES = `OMR_CFG_SEL(CONFIG, 32768, 4096);
    localparam integer RXBUF_BYTES = `OMR_CFG_SEL(CONFIG, 65536, 8192);
    localparam integer MAX_MTU = `OMR_CFG_SEL(CONFIG, 4096, 1024);
    localparam integer NUM_CQ = `OMR_CFG_SEL(CONFIG, 1024, 16);
    localparam integer CQN_W = `OMR_CFG_SEL(CONFIG, 10, 4);
    localparam integer TURN_RSN_W = `OMR_TURN_REASON_W;
    localparam integer DB_FIFO_DEPTH = 64;
    localparam integer TIMER_SLOTS = `OMR_CFG_SEL(CONFIG, 1024, 64);
    localparam integer TRACE_DEPTH = `OMR_CFG_SEL(CONFIG, 4096, 256);
    // Longest timer-wheel link, 2^k ticks: a touched timer (an RNR wait) takes effect within it
    localparam integer TIMER_LINK_K = `OMR_CFG_SEL(CONFIG, 8, 4);
    localparam integer NUM_INIT = 8;
    localparam integer NCTX = `OMR_CTX_NUM_CLIENTS;
    localparam integer NRD = `OMR_DMA_NUM_RD;
    localparam integer NWR = `OMR_DMA_NUM_WR;
    localparam integer CTXW = `OMR_CTX_W;
    localparam integer CTXM = `OMR_CTX_WORDS;
    localparam integer CTX_OP_W = `OMR_CTX_OP_W;
    localparam integer CTAG = `OMR_CTX_TAG_W;
    localparam integer AW = `OMR_ADDR_W;
    localparam integer LW = `OMR_DMA_LEN_W;
    localparam integer DTAG = `OMR_DMA_TAG_W;

    // A configuration other than the two shipped ones, or a datapath width that does not
    // match it, stops elaboration.
    generate
        if ((CONFIG != `OMR_CFG_ENCLOSURE_100G) && (CONFIG != `OMR_CFG_BOOT_25G)) begin : g_bad_cfg
            omr_param_error_top_config u_error ();
        end
        if (DATA_W != `OMR_CFG_SEL(CONFIG, 512, 128)) begin : g_bad_data_w
            omr_param_error_top_data_w u_error ();
        end
        if ((AXI_RID_W !=
            `OMR_CFG_SEL(CONFIG, 6, 3)
            ) || (AXI_WID_W !=
            `OMR_CFG_SEL(CONFIG, 5, 3)
            )) begin : g_bad_id_w
            omr_param_error_top_axi_id_w u_error ();
        end
        if ((RETX_TICK != 0) && ((RETX_TICK < `OMR_RETX_TICK_MIN) || (RETX_TICK > 65535)))
        begin : g_bad_retx_tick
            omr_param_error_top_retx_tick u_error ();
        end
    endgenerate

    // -----------------------------------------------------------------------------------------
    // Configuration registers, status and events
    // -----------------------------------------------------------------------------------------
    wire                        cfg_enable;
    wire [      `OMR_MAC_W-1:0] cfg_src_mac;
    wire [       `OMR_IP_W-1:0] cfg_src_ip;
    wire [ `OMR_UDP_PORT_W-1:0] cfg_udp_port;
    wire [              AW-1:0] cfg_ctx_base;
    wire [                63:0] cfg_sched_quantum;
    wire                        cfg_sched_freeze;
    wire                        cfg_sched_step;
    wire [                 3:0] cfg_desc_refill_thresh;
    wire [                15:0] cfg_rate_tick;
    wire [                 7:0] cfg_ack_req_interval;
    wire [                 7:0] cfg_ack_coalesce_count;
    wire [                15:0] cfg_ack_coalesce_timer;
    wire [                15:0] cfg_psn_window;
    wire [                15:0] cfg_seg_limit;
    wire [                15:0] cfg_retx_tick;
    wire [  `OMR_NUM_IRQ*8-1:0] cfg_irq_mod_count;
    wire [ `OMR_NUM_IRQ*16-1:0] cfg_irq_mod_timer;
    wire [                15:0] cfg_irq_mod_tick;
    wire [    `OMR_NUM_IRQ-1:0] cfg_irq_enable;
    wire [    `OMR_NUM_IRQ-1:0] cfg_irq_clear;
    wire                        cfg_aeq_pop;
    wire                        cfg_aeq_clear_lost;
    wire [                 2:0] cfg_cq_err_clear;
    wire                        cfg_aeq_en;
    wire [     `OMR_ADDR_W-1:5] cfg_aeq_base;
    wire [                 3:0] cfg_aeq_log_size;
    wire [                 2:0] cfg_aeq_vector;
    wire [   `OMR_CQ_IDX_W-1:0] cfg_aeq_ci;
    wire                        cfg_aeq_reset;
    wire [    `OMR_NUM_IRQ-1:0] sts_irq_status;
    wire                        sts_aeq_valid;
    wire [                31:0] sts_aeq_data;
    wire [                 5:0] sts_aeq_count;
    wire                        sts_aeq_lost;
    wire [   `OMR_CQ_IDX_W-1:0] sts_aeq_pi;
    wire                        sts_aeq_ovf;
    wire                        sts_aeq_wr_err;
    wire [                 2:0] sts_cq_err;
    wire [      `OMR_CQN_W-1:0] sts_cq_err_cqn;
    wire [                31:0] sts_drop_count;
    wire [  `OMR_RX_DROP_W-1:0] sts_last_drop_reason;
    wire [`OMR_QPN_FIELD_W-1:0] sts_last_drop_qpn;
    wire [        NUM_INIT-1:0] sts_init_done;
    wire                        sched_init_done;
    wire                        desc_init_done;
    wire                        ctx_init_done;
    wire                        ack_init_done;
    wire                        cmpl_init_done;
    wire                        retx_init_done;
    wire [ `OMR_EVT_UNIT_W-1:0] evt_sched;
    wire [ `OMR_EVT_UNIT_W-1:0] evt_desc;
    wire [ `OMR_EVT_UNIT_W-1:0] evt_seg;
    wire [ `OMR_EVT_UNIT_W-1:0] evt_ctx;
    wire [ `OMR_EVT_UNIT_W-1:0] evt_dma;
    wire [ `OMR_EVT_UNIT_W-1:0] evt_txb;
    wire [                15:0] evt_rxp;
    // QP-state drops of the responder and the requester ACK handling, for the RX drop record
    wire                        resp_qps_drop_valid;
    wire [           QPN_W-1:0] resp_qps_drop_qpn;
    wire [  `OMR_RX_DROP_W-1:0] resp_qps_drop_reason;
    wire [  `OMR_EVT_EXT_W-1:0] evt_rxp_ext;
    wire [  `OMR_EVT_EXT_W-1:0] evt_resp_ext;
    wire                        ack_qps_drop_valid;
    wire [           QPN_W-1:0] ack_qps_drop_qpn;
    wire [ `OMR_EVT_UNIT_W-1:0] evt_resp;
    wire [ `OMR_EVT_UNIT_W-1:0] evt_ack;
    wire [ `OMR_EVT_UNIT_W-1:0] evt_cmpl;
    wire [ `OMR_EVT_UNIT_W-1:0] evt_regs;
    wire [  `OMR_EVT_EXT_W-1:0] evt_retx;
    wire [`OMR_EVT_RDRSP_W-1:0] evt_rdrsp;
    wire [ `OMR_EVT_UNIT_W-1:0] evt_rdq;
    wire [ `OMR_NUM_EVENTS-1:0] events;

    // Event vector in the order of the OMR_EVT_*_LSB indices; indices 120 to 127 are the key
    // unit's (OMR_EVT_KEY_LSB), not yet wired.
    assign events = {
        8'd0,
        evt_rdq,
        evt_rdrsp,
        evt_retx,
        evt_resp_ext,
        evt_rxp_ext,
        evt_regs,
        evt_cmpl,
        evt_ack,
        evt_resp,
        evt_rxp,
        evt_txb,
        evt_dma,
        evt_ctx,
        evt_seg,
        evt_desc,
        evt_sched
    };

    // Units with RAM-held state report their init walk; the others have none.
    assign sts_init_done = {
        2'b11,
        retx_init_done,
        cmpl_init_done,
        ack_init_done,
        ctx_init_done,
        desc_init_done,
        sched_init_done
    };

    // -----------------------------------------------------------------------------------------
    // Streams between units (the Architecture document, "Streams between units")
    // -----------------------------------------------------------------------------------------
    // Doorbells and QP scheduling configuration
    wire                        db_valid;
    wire                        db_ready;
    wire [           QPN_W-1:0] db_qpn;
    wire [  `OMR_SEG_IDX_W-1:0] db_sq_pi;
    wire                        qpcfg_valid;
    wire                        qpcfg_ready;
    wire [           QPN_W-1:0] qpcfg_qpn;
    wire [    `OMR_CLASS_W-1:0] qpcfg_class;
    wire [      `OMR_QPS_W-1:0] qpcfg_state;
    wire                        sched_qp_ready;  // the scheduler's notice ready
    wire                        tmr_qpcfg_ready;  // the timer wheel's notice ready
    // Scheduled QPs and turn reports
    wire                        sched_valid;
    wire                        sched_ready;
    wire [           QPN_W-1:0] sched_qpn;
    wire [    `OMR_CLASS_W-1:0] sched_class;
    wire                        turn_valid;
    wire                        turn_ready;
    wire [           QPN_W-1:0] turn_qpn;
    wire [  `OMR_SEG_IDX_W-1:0] turn_sq_next;
    wire                        turn_more;
    wire [    `OMR_CLASS_W-1:0] turn_class;
    wire [                 8:0] turn_pkts;
    wire [      TURN_RSN_W-1:0] turn_reason;
    // WQE requests and responses
    wire                        wqe_req_valid;
    wire                        wqe_req_ready;
    wire [           QPN_W-1:0] wqe_req_qpn;
    wire [  `OMR_SEG_IDX_W-1:0] wqe_req_idx;
    wire [  `OMR_SEG_IDX_W-1:0] wqe_req_sq_pi;
    wire [              AW-1:0] wqe_req_sq_base;
    wire [                 3:0] wqe_req_sq_log;
    wire [            DTAG-1:0] wqe_req_tag;
    wire                        wqe_rsp_valid;
    wire                        wqe_rsp_ready;
    wire [            DTAG-1:0] wqe_rsp_tag;
    wire                        wqe_rsp_hit;
    wire                        wqe_rsp_err;
    wire [      `OMR_SEG_W-1:0] wqe_rsp_seg;
    wire                        wqe_rsp_last;
    // Packet commands and gather slices
    wire                        pkt_valid;
    wire                        pkt_ready;
    wire [           QPN_W-1:0] pkt_qpn;
    wire [   `OMR_OPCODE_W-1:0] pkt_opcode;
    wire [      `OMR_PSN_W-1:0] pkt_psn;
    wire                        pkt_ack_req;
    wire                        pkt_solicited;
    wire [      `OMR_MSN_W-1:0] pkt_msn;
    wire [                63:0] pkt_raddr;
    wire [      `OMR_KEY_W-1:0] pkt_rkey;
    wire [  `OMR_MSG_LEN_W-1:0] pkt_msg_len;
    wire [      `OMR_IMM_W-1:0] pkt_imm;
    wire [  `OMR_PKT_LEN_W-1:0] pkt_payload_len;
    wire [                 4:0] pkt_nslices;
    wire [      `OMR_MAC_W-1:0] pkt_dmac;
    wire [       `OMR_IP_W-1:0] pkt_dip;
    wire                        pkt_vlan_en;
    wire [ `OMR_VLAN_TCI_W-1:0] pkt_vlan_tci;
    wire [`OMR_QPN_FIELD_W-1:0] pkt_rqpn;
    wire [ `OMR_UDP_PORT_W-1:0] pkt_sport;
    wire [                 5:0] pkt_dscp;
    wire                        slice_valid;
    wire                        slice_ready;
    wire [              AW-1:0] slice_addr;
    wire [              LW-1:0] slice_len;
    wire                        slice_last;
    // Retransmit timer arms from the segmenter
    wire                        tmr_arm_valid;
    wire                        tmr_arm_ready;
    wire [           QPN_W-1:0] tmr_arm_qpn;
    wire [                 4:0] tmr_arm_code;
    // ACK requests from the responder to the TX frame builder
    wire                        ackq_valid;
    wire                        ackq_ready;
    wire [           QPN_W-1:0] ackq_qpn;
    wire [      `OMR_PSN_W-1:0] ackq_psn;
    wire [      `OMR_MSN_W-1:0] ackq_msn;
    wire [     `OMR_SYND_W-1:0] ackq_synd;
    wire [      `OMR_MAC_W-1:0] ackq_dmac;
    wire [       `OMR_IP_W-1:0] ackq_dip;
    wire                        ackq_vlan_en;
    wire [ `OMR_VLAN_TCI_W-1:0] ackq_vlan_tci;
    wire [`OMR_QPN_FIELD_W-1:0] ackq_rqpn;
    wire [ `OMR_UDP_PORT_W-1:0] ackq_sport;
    wire [                 5:0] ackq_dscp;
    // Received requests: header and packed payload
    wire                        rxreq_hdr_valid;
    wire                        rxreq_hdr_ready;
    wire [           QPN_W-1:0] rxreq_hdr_qpn;
    wire [   `OMR_OPCODE_W-1:0] rxreq_hdr_opcode;
    wire [      `OMR_PSN_W-1:0] rxreq_hdr_psn;
    wire                        rxreq_hdr_ack_req;
    wire                        rxreq_hdr_solicited;
    wire [      `OMR_MSN_W-1:0] rxreq_hdr_msn;
    wire [                63:0] rxreq_hdr_raddr;
    wire [      `OMR_KEY_W-1:0] rxreq_hdr_key;
    wire [  `OMR_MSG_LEN_W-1:0] rxreq_hdr_msg_len;
    wire [      `OMR_IMM_W-1:0] rxreq_hdr_imm;
    wire [  `OMR_PKT_LEN_W-1:0] rxreq_hdr_payload_len;
    wire [      `OMR_MAC_W-1:0] rxreq_hdr_smac;
    wire [       `OMR_IP_W-1:0] rxreq_hdr_sip;
    wire [ `OMR_UDP_PORT_W-1:0] rxreq_hdr_sport;
    wire                        rxreq_hdr_vlan_en;
    wire [ `OMR_VLAN_TCI_W-1:0] rxreq_hdr_vlan_tci;
    wire                        rxreq_data_valid;
    wire                        rxreq_data_ready;
    wire [          DATA_W-1:0] rxreq_data_data;
    wire                        rxreq_data_last;
    // Received ACKs, NAKs and responses (only the fields the ACK handling uses are wired)
    wire                        rxrsp_hdr_valid;
    wire [      `OMR_MSN_W-1:0] rxrsp_hdr_msn;
    wire                        rxrsp_hdr_ready;
    wire [           QPN_W-1:0] rxrsp_hdr_qpn;
    wire [   `OMR_OPCODE_W-1:0] rxrsp_hdr_opcode;
    wire [      `OMR_PSN_W-1:0] rxrsp_hdr_psn;
    wire [     `OMR_SYND_W-1:0] rxrsp_hdr_synd;
    wire                        rxrsp_data_valid;
    wire                        rxrsp_data_ready;
    wire                        rxrsp_data_last;
    wire [          DATA_W-1:0] rxrsp_data_data;
    wire [                12:0] rxrsp_hdr_plen;
    // Send and receive CQE requests
    wire                        scqe_valid;
    wire                        scqe_ready;
    wire [      `OMR_CQN_W-1:0] scqe_cqn;
    wire [           QPN_W-1:0] scqe_qpn;
    wire [     `OMR_WRID_W-1:0] scqe_wr_id;
    wire [  `OMR_MSG_LEN_W-1:0] scqe_byte_len;
    wire [      `OMR_IMM_W-1:0] scqe_imm;
    wire [                 7:0] scqe_op;
    wire [      `OMR_CQS_W-1:0] scqe_status;
    wire [                 7:0] scqe_flags;
    wire [  `OMR_SEG_IDX_W-1:0] scqe_wqe_idx;
    wire [                15:0] scqe_wait_seq;
    wire                        rcqe_valid;
    wire                        rcqe_ready;
    wire [      `OMR_CQN_W-1:0] rcqe_cqn;
    wire [           QPN_W-1:0] rcqe_qpn;
    wire [     `OMR_WRID_W-1:0] rcqe_wr_id;
    wire [  `OMR_MSG_LEN_W-1:0] rcqe_byte_len;
    wire [      `OMR_IMM_W-1:0] rcqe_imm;
    wire [                 7:0] rcqe_op;
    wire [      `OMR_CQS_W-1:0] rcqe_status;
    wire [                 7:0] rcqe_flags;
    wire [  `OMR_SEG_IDX_W-1:0] rcqe_wqe_idx;
    wire [                15:0] rcqe_wait_seq;
    wire [                15:0] scatter_done_seq;
    // CQ commands between the register file and the completion unit
    wire                        cqcmd_valid;
    wire                        cqcmd_ready;
    wire [                 1:0] cqcmd_op;
    wire [           CQN_W-1:0] cqcmd_cqn;
    wire [              AW-1:0] cqcmd_base;
    wire [                 3:0] cqcmd_log_size;
    wire [                 2:0] cqcmd_vector;
    wire                        cqcmd_irq_en;
    wire [   `OMR_CQ_IDX_W-1:0] cqcmd_ci;
    wire                        cqrsp_valid;
    wire                        cqrsp_ready;
    wire [   `OMR_CQ_IDX_W-1:0] cqrsp_pi;
    wire [   `OMR_CQ_IDX_W-1:0] cqrsp_ci;
    wire                        cqrsp_enabled;
    wire                        cqrsp_overflow;
    wire                        cqrsp_irq_en;
    wire [                 3:0] cqrsp_log_size;
    wire [                 2:0] cqrsp_vector;

    // Context cache client ports, client c at [c*W +: W] (OMR_CTXC_* indices)
    wire [            NCTX-1:0] ctx_req_valid;
    wire [            NCTX-1:0] ctx_req_ready;
    wire [      NCTX*QPN_W-1:0] ctx_req_qpn;
    wire [            NCTX-1:0] ctx_req_write;
    wire [   NCTX*CTX_OP_W-1:0] ctx_req_op;
    wire [       NCTX*CTXM-1:0] ctx_req_wmask;
    wire [       NCTX*CTXW-1:0] ctx_req_wdata;
    wire [       NCTX*CTAG-1:0] ctx_req_tag;
    wire [            NCTX-1:0] ctx_rsp_valid;
    wire [            NCTX-1:0] ctx_rsp_ready;
    wire [       NCTX*CTAG-1:0] ctx_rsp_tag;
    wire [       NCTX*CTXW-1:0] ctx_rsp_data;

    // DMA read clients, client i at [i*W +: W] (OMR_DMA_RD_* indices)
    wire [             NRD-1:0] rd_req_valid;
    wire [             NRD-1:0] rd_req_ready;
    wire [          NRD*AW-1:0] rd_req_addr;
    wire [          NRD*LW-1:0] rd_req_len;
    wire [        NRD*DTAG-1:0] rd_req_tag;
    wire [             NRD-1:0] rd_data_valid;
    wire [             NRD-1:0] rd_data_ready;
    wire [      NRD*DATA_W-1:0] rd_data_data;
    wire [             NRD-1:0] rd_data_last;
    wire [        NRD*DTAG-1:0] rd_data_tag;
    wire [             NRD-1:0] rd_data_err;

    // DMA write clients, client j at [j*W +: W] (OMR_DMA_WR_* indices)
    wire [             NWR-1:0] wr_req_valid;
    wire [             NWR-1:0] wr_req_ready;
    wire [          NWR*AW-1:0] wr_req_addr;
    wire [          NWR*LW-1:0] wr_req_len;
    wire [        NWR*DTAG-1:0] wr_req_tag;
    wire [             NWR-1:0] wr_data_valid;
    wire [             NWR-1:0] wr_data_ready;
    wire [      NWR*DATA_W-1:0] wr_data_data;
    wire [             NWR-1:0] wr_data_last;
    wire [             NWR-1:0] wr_rsp_valid;
    wire [             NWR-1:0] wr_rsp_ready;
    wire [        NWR*DTAG-1:0] wr_rsp_tag;
    wire [             NWR-1:0] wr_rsp_err;

    // Context cache write operations: the segmenter, ACK handling and responder write whole
    // words (operation 0); the register file and the completion unit drive their own.
    assign ctx_req_op[`OMR_CTXC_SEGMENTER*CTX_OP_W+:CTX_OP_W] = `OMR_CTX_OP_WRITE;
    assign ctx_req_op[`OMR_CTXC_ACK*CTX_OP_W+:CTX_OP_W]       = `OMR_CTX_OP_WRITE;
    assign ctx_req_op[`OMR_CTXC_RESPONDER*CTX_OP_W+:CTX_OP_W] = `OMR_CTX_OP_WRITE;

    // The completion unit's context client port only writes (the QP error state): no responses
    assign ctx_rsp_ready[`OMR_CTXC_CMPL]                      = 1'b1;
    wire unused_cmpl_ctx_rsp = ^{
        ctx_rsp_valid[`OMR_CTXC_CMPL],
        ctx_rsp_tag[`OMR_CTXC_CMPL*CTAG+:CTAG],
        ctx_rsp_data[`OMR_CTXC_CMPL*CTXW+:CTXW]
    };

    // QP error reports to the completion unit, source i at [i*W +: W] (OMR_QPERR_* indices).
    // The segmenter and the TX frame builder hold a report until taken (valid/ready), so none is
    // lost; each passes a four-entry queue here (back-pressure reaches the source).
    localparam integer NQE = `OMR_QPERR_NUM_SRC;
    localparam integer CQS_W = `OMR_CQS_W;
    wire [      NQE-1:0] qperr_valid;
    wire [      NQE-1:0] qperr_ready;
    wire [NQE*QPN_W-1:0] qperr_qpn;
    wire [NQE*CQS_W-1:0] qperr_status;
    wire                 seg_qperr_valid;
    wire [    QPN_W-1:0] seg_qperr_qpn;
    wire [    CQS_W-1:0] seg_qperr_status;
    wire                 txb_qperr_valid;
    wire [    QPN_W-1:0] txb_qperr_qpn;
    wire [    CQS_W-1:0] txb_qperr_status;
    wire                 seg_qperr_fifo_ready;
    wire                 txb_qperr_fifo_ready;
    wire                 seg_qperr_drop;
    wire                 txb_qperr_drop;
    wire                 qpcfg_end_valid;
    wire [    QPN_W-1:0] qpcfg_end_qpn;

    // The two report queues end the queued reports of a QP's earlier life: a QP notice of the
    // reset or init state drops the QP's reports held (but the one presented), so a
    // report of the earlier life never opens an error episode on the QP created again
    omr_qp_notice #(
        .QPN_W(QPN_W)
    ) u_qperr_notice (
        .clk      (core_clk),
        .rst      (core_rst),
        .s_valid  (qpcfg_valid && qpcfg_ready),
        .s_qpn    (qpcfg_qpn),
        .s_state  (qpcfg_state),
        .end_valid(qpcfg_end_valid),
        .end_qpn  (qpcfg_end_qpn)
    );

    omr_fifo_end #(
        .WIDTH(CQS_W),
        .KEY_W(QPN_W),
        .DEPTH(4)
    ) u_seg_qperr_fifo (
        .clk      (core_clk),
        .rst      (core_rst),
        .s_valid  (seg_qperr_valid),
        .s_ready  (seg_qperr_fifo_ready),
        .s_key    (seg_qperr_qpn),
        .s_data   (seg_qperr_status),
        .m_valid  (qperr_valid[`OMR_QPERR_SEG]),
        .m_ready  (qperr_ready[`OMR_QPERR_SEG]),
        .m_key    (qperr_qpn[`OMR_QPERR_SEG*QPN_W+:QPN_W]),
        .m_data   (qperr_status[`OMR_QPERR_SEG*CQS_W+:CQS_W]),
        .end_valid(qpcfg_end_valid),
        .end_key  (qpcfg_end_qpn),
        .drop     (seg_qperr_drop)
    );

    omr_fifo_end #(
        .WIDTH(CQS_W),
        .KEY_W(QPN_W),
        .DEPTH(4)
    ) u_txb_qperr_fifo (
        .clk      (core_clk),
        .rst      (core_rst),
        .s_valid  (txb_qperr_valid),
        .s_ready  (txb_qperr_fifo_ready),
        .s_key    (txb_qperr_qpn),
        .s_data   (txb_qperr_status),
        .m_valid  (qperr_valid[`OMR_QPERR_TXB]),
        .m_ready  (qperr_ready[`OMR_QPERR_TXB]),
        .m_key    (qperr_qpn[`OMR_QPERR_TXB*QPN_W+:QPN_W]),
        .m_data   (qperr_status[`OMR_QPERR_TXB*CQS_W+:CQS_W]),
        .end_valid(qpcfg_end_valid),
        .end_key  (qpcfg_end_qpn),
        .drop     (txb_qperr_drop)
    );

    // The readies also go to the sources; a dropped report of an earlier life has no counter
    // event (observed by the queue's checker only)
    wire unused_qperr = ^{seg_qperr_fifo_ready, txb_qperr_fifo_ready, seg_qperr_drop,
                          txb_qperr_drop};

    // Flush requests of the completion unit's error path to the requester ACK handling
    wire flush_valid;
    wire [QPN_W-1:0] flush_qpn;
    wire [CQS_W-1:0] flush_status;
    wire flush_ready;
    // Each flush request also goes to the doorbell scheduler as a flush notice (a fork: taken
    // when both readies, registers in both units, are high, so neither valid is withdrawn)
    wire flush_ack_ready;
    wire flush_note_ready;

    // RDMA Read: responder to read-request table (rdreq), table to TX frame builder (rdrsp)
    wire rdreq_valid;
    wire rdreq_ready;
    wire rdreq_dup;
    wire [QPN_W-1:0] rdreq_qpn;
    wire [23:0] rdreq_psn;
    wire [23:0] rdreq_cnt;
    wire [AW-1:0] rdreq_addr;
    wire [31:0] rdreq_len;
    wire [23:0] rdreq_msn;
    wire [2:0] rdreq_mtu;
    wire [47:0] rdreq_dmac;
    wire [31:0] rdreq_dip;
    wire rdreq_vlan_en;
    wire [15:0] rdreq_vlan_tci;
    wire [23:0] rdreq_rqpn;
    wire [15:0] rdreq_sport;
    wire [5:0] rdreq_dscp;
    wire rdreq_room;
    // Read ordering: the responder placement's counts to the read-request table
    wire [39:0] scatter_act_in_cnt;
    wire [39:0] scatter_act_done_cnt;
    wire [15:0] scatter_req_cnt;
    wire rdrsp_valid;
    wire rdrsp_ready;
    wire [QPN_W-1:0] rdrsp_qpn;
    wire [7:0] rdrsp_opcode;
    wire [23:0] rdrsp_psn;
    wire rdrsp_ack_req;
    wire rdrsp_solicited;
    wire [23:0] rdrsp_msn;
    wire [63:0] rdrsp_raddr;
    wire [31:0] rdrsp_rkey;
    wire [31:0] rdrsp_msg_len;
    wire [31:0] rdrsp_imm;
    wire [`OMR_PKT_LEN_W-1:0] rdrsp_payload_len;
    wire [4:0] rdrsp_nslices;
    wire [47:0] rdrsp_dmac;
    wire [31:0] rdrsp_dip;
    wire rdrsp_vlan_en;
    wire [15:0] rdrsp_vlan_tci;
    wire [23:0] rdrsp_rqpn;
    wire [15:0] rdrsp_sport;
    wire [5:0] rdrsp_dscp;
    wire rdrsp_slice_valid;
    wire rdrsp_slice_ready;
    wire [AW-1:0] rdrsp_slice_addr;
    wire [LW-1:0] rdrsp_slice_len;
    wire rdrsp_slice_last;

    // Trace buffer register accesses
    wire trc_wr_en;
    wire [11:0] trc_wr_addr;
    wire [31:0] trc_wr_data;
    wire [23:0] trc_wr_be;
    wire trc_rd_en;
    wire [11:0] trc_rd_addr;
    wire [31:0] trc_rd_data;

    // -----------------------------------------------------------------------------------------
    // Register file: AXI4-Lite, configuration, doorbells, QP and CQ setup, counters
    // -----------------------------------------------------------------------------------------
    omr_regfile #(
        .CONFIG  (CONFIG),
        .NUM_QP  (NUM_QP),
        .QPN_W   (QPN_W),
        .NUM_CQ  (NUM_CQ),
        .CQN_W   (CQN_W),
        .NUM_INIT(NUM_INIT),
        .RETX_TICK(RETX_TICK)
    ) u_regs (
        .clk                   (core_clk),
        .rst                   (core_rst),
        // AXI4-Lite subordinate
        .s_axil_awaddr         (s_axil_awaddr),
        .s_axil_awprot         (s_axil_awprot),
        .s_axil_awvalid        (s_axil_awvalid),
        .s_axil_awready        (s_axil_awready),
        .s_axil_wdata          (s_axil_wdata),
        .s_axil_wstrb          (s_axil_wstrb),
        .s_axil_wvalid         (s_axil_wvalid),
        .s_axil_wready         (s_axil_wready),
        .s_axil_bresp          (s_axil_bresp),
        .s_axil_bvalid         (s_axil_bvalid),
        .s_axil_bready         (s_axil_bready),
        .s_axil_araddr         (s_axil_araddr),
        .s_axil_arprot         (s_axil_arprot),
        .s_axil_arvalid        (s_axil_arvalid),
        .s_axil_arready        (s_axil_arready),
        .s_axil_rdata          (s_axil_rdata),
        .s_axil_rresp          (s_axil_rresp),
        .s_axil_rvalid         (s_axil_rvalid),
        .s_axil_rready         (s_axil_rready),
        // Doorbells and QP scheduling configuration to the scheduler
        .m_db_valid            (db_valid),
        .m_db_ready            (db_ready),
        .m_db_qpn              (db_qpn),
        .m_db_sq_pi            (db_sq_pi),
        .m_qpcfg_valid         (qpcfg_valid),
        .m_qpcfg_ready         (qpcfg_ready),
        .m_qpcfg_qpn           (qpcfg_qpn),
        .m_qpcfg_class         (qpcfg_class),
        .m_qpcfg_state         (qpcfg_state),
        // Context cache client: QP commands, RQ doorbells, debug reads
        .m_ctx_req_valid       (ctx_req_valid[`OMR_CTXC_REGS]),
        .m_ctx_req_ready       (ctx_req_ready[`OMR_CTXC_REGS]),
        .m_ctx_req_qpn         (ctx_req_qpn[`OMR_CTXC_REGS*QPN_W+:QPN_W]),
        .m_ctx_req_write       (ctx_req_write[`OMR_CTXC_REGS]),
        .m_ctx_req_op          (ctx_req_op[`OMR_CTXC_REGS*CTX_OP_W+:CTX_OP_W]),
        .m_ctx_req_wmask       (ctx_req_wmask[`OMR_CTXC_REGS*CTXM+:CTXM]),
        .m_ctx_req_wdata       (ctx_req_wdata[`OMR_CTXC_REGS*CTXW+:CTXW]),
        .m_ctx_req_tag         (ctx_req_tag[`OMR_CTXC_REGS*CTAG+:CTAG]),
        .s_ctx_rsp_valid       (ctx_rsp_valid[`OMR_CTXC_REGS]),
        .s_ctx_rsp_ready       (ctx_rsp_ready[`OMR_CTXC_REGS]),
        .s_ctx_rsp_tag         (ctx_rsp_tag[`OMR_CTXC_REGS*CTAG+:CTAG]),
        .s_ctx_rsp_data        (ctx_rsp_data[`OMR_CTXC_REGS*CTXW+:CTXW]),
        // CQ commands to the completion unit
        .m_cqcmd_valid         (cqcmd_valid),
        .m_cqcmd_ready         (cqcmd_ready),
        .m_cqcmd_op            (cqcmd_op),
        .m_cqcmd_cqn           (cqcmd_cqn),
        .m_cqcmd_base          (cqcmd_base),
        .m_cqcmd_log_size      (cqcmd_log_size),
        .m_cqcmd_vector        (cqcmd_vector),
        .m_cqcmd_irq_en        (cqcmd_irq_en),
        .m_cqcmd_ci            (cqcmd_ci),
        .s_cqrsp_valid         (cqrsp_valid),
        .s_cqrsp_ready         (cqrsp_ready),
        .s_cqrsp_pi            (cqrsp_pi),
        .s_cqrsp_ci            (cqrsp_ci),
        .s_cqrsp_enabled       (cqrsp_enabled),
        .s_cqrsp_overflow      (cqrsp_overflow),
        .s_cqrsp_irq_en        (cqrsp_irq_en),
        .s_cqrsp_log_size      (cqrsp_log_size),
        .s_cqrsp_vector        (cqrsp_vector),
        // Configuration of the units
        .cfg_enable            (cfg_enable),
        .cfg_src_mac           (cfg_src_mac),
        .cfg_src_ip            (cfg_src_ip),
        .cfg_udp_port          (cfg_udp_port),
        .cfg_ctx_base          (cfg_ctx_base),
        .cfg_sched_quantum     (cfg_sched_quantum),
        .cfg_sched_freeze      (cfg_sched_freeze),
        .cfg_sched_step        (cfg_sched_step),
        .cfg_desc_refill_thresh(cfg_desc_refill_thresh),
        .cfg_rate_tick         (cfg_rate_tick),
        .cfg_ack_req_interval  (cfg_ack_req_interval),
        .cfg_ack_coalesce_count(cfg_ack_coalesce_count),
        .cfg_ack_coalesce_timer(cfg_ack_coalesce_timer),
        .cfg_psn_window        (cfg_psn_window),
        .cfg_seg_limit         (cfg_seg_limit),
        .cfg_retx_tick         (cfg_retx_tick),
        .cfg_irq_mod_count     (cfg_irq_mod_count),
        .cfg_irq_mod_timer     (cfg_irq_mod_timer),
        .cfg_irq_mod_tick      (cfg_irq_mod_tick),
        .cfg_irq_enable        (cfg_irq_enable),
        .cfg_irq_clear         (cfg_irq_clear),
        .cfg_aeq_pop           (cfg_aeq_pop),
        .cfg_aeq_clear_lost    (cfg_aeq_clear_lost),
        .cfg_cq_err_clear      (cfg_cq_err_clear),
        .cfg_aeq_en            (cfg_aeq_en),
        .cfg_aeq_base          (cfg_aeq_base),
        .cfg_aeq_log_size      (cfg_aeq_log_size),
        .cfg_aeq_vector        (cfg_aeq_vector),
        .cfg_aeq_ci            (cfg_aeq_ci),
        .cfg_aeq_reset         (cfg_aeq_reset),
        // Status of the units
        .sts_init_done         (sts_init_done),
        .sts_irq_status        (sts_irq_status),
        .sts_aeq_valid         (sts_aeq_valid),
        .sts_aeq_data          (sts_aeq_data),
        .sts_aeq_count         (sts_aeq_count),
        .sts_aeq_lost          (sts_aeq_lost),
        .sts_aeq_pi            (sts_aeq_pi),
        .sts_aeq_ovf           (sts_aeq_ovf),
        .sts_aeq_wr_err        (sts_aeq_wr_err),
        .sts_cq_err            (sts_cq_err),
        .sts_cq_err_cqn        (sts_cq_err_cqn),
        .sts_drop_count        (sts_drop_count),
        .sts_last_drop_reason  (sts_last_drop_reason),
        .sts_last_drop_qpn     (sts_last_drop_qpn),
        // Trace buffer registers
        .m_trc_wr_en           (trc_wr_en),
        .m_trc_wr_addr         (trc_wr_addr),
        .m_trc_wr_data         (trc_wr_data),
        .m_trc_wr_be           (trc_wr_be),
        .m_trc_rd_en           (trc_rd_en),
        .m_trc_rd_addr         (trc_rd_addr),
        .s_trc_rd_data         (trc_rd_data),
        // Counter events
        .events                (events),
        .evt                   (evt_regs)
    );

    // -----------------------------------------------------------------------------------------
    // Doorbell scheduler
    // -----------------------------------------------------------------------------------------
    // Wake stream from the requester ACK handling: queues a QP parked on its send window
    wire             wake_valid;
    wire             wake_ready;
    wire [QPN_W-1:0] wake_qpn;
    wire             wake_kick;

    // The scheduler's context client only reads (class lookups); the class of a QP is taken
    // from context word 0, so the register file's class stream is not needed here
    assign ctx_req_write[`OMR_CTXC_SCHED]                 = 1'b0;
    assign ctx_req_op[`OMR_CTXC_SCHED*CTX_OP_W+:CTX_OP_W] = `OMR_CTX_OP_WRITE;
    assign ctx_req_wmask[`OMR_CTXC_SCHED*CTXM+:CTXM]      = {CTXM{1'b0}};
    assign ctx_req_wdata[`OMR_CTXC_SCHED*CTXW+:CTXW]      = {CTXW{1'b0}};
    assign flush_ready                                    = flush_ack_ready && flush_note_ready;
    wire unused_sched_ctx_rsp = ^{
        ctx_rsp_data[`OMR_CTXC_SCHED*CTXW+64+:CTXW-64], qpcfg_class, sched_class
    };

    omr_doorbell_sched #(
        .NUM_QP           (NUM_QP),
        .QPN_W            (QPN_W),
        .DB_FIFO_DEPTH    (DB_FIFO_DEPTH),
        .TURN_ENTRIES     (`OMR_CFG_SEL(CONFIG, 32, 16)),
        .CLS_LOOKUPS      (`OMR_CFG_SEL(CONFIG, 32, 8)),
        .CLS_CACHE_ENTRIES(`OMR_CFG_SEL(CONFIG, 256, 8))
    ) u_sched (
        .clk              (core_clk),
        .rst              (core_rst),
        // Doorbells and QP class configuration from the register file
        .s_db_valid       (db_valid),
        .s_db_ready       (db_ready),
        .s_db_qpn         (db_qpn),
        .s_db_sq_pi       (db_sq_pi),
        // Scheduled QPs to the segmenter and their turn reports
        .m_sched_valid    (sched_valid),
        .m_sched_ready    (sched_ready),
        .m_sched_qpn      (sched_qpn),
        .m_sched_class    (sched_class),
        .s_turn_valid     (turn_valid),
        .s_turn_ready     (turn_ready),
        .s_turn_qpn       (turn_qpn),
        .s_turn_sq_next   (turn_sq_next),
        .s_turn_more      (turn_more),
        .s_turn_class     (turn_class),
        .s_turn_pkts      (turn_pkts),
        .s_turn_reason    (turn_reason),
        // Wakes from the requester ACK handling
        .s_wake_valid     (wake_valid),
        .s_wake_ready     (wake_ready),
        .s_wake_qpn       (wake_qpn),
        .s_wake_kick      (wake_kick),
        // QP notices (each write of context word 0, also seen by the descriptor cache and the
        // completion unit in the same transfer) and flush notices (QP errors)
        .s_qp_valid       (qpcfg_valid && tmr_qpcfg_ready),
        .s_qp_ready       (sched_qp_ready),
        .s_qp_qpn         (qpcfg_qpn),
        .s_flush_valid    (flush_valid && flush_ack_ready),
        .s_flush_ready    (flush_note_ready),
        .s_flush_qpn      (flush_qpn),
        // Class lookups: reads of context word 0
        .m_ctx_req_valid  (ctx_req_valid[`OMR_CTXC_SCHED]),
        .m_ctx_req_ready  (ctx_req_ready[`OMR_CTXC_SCHED]),
        .m_ctx_req_qpn    (ctx_req_qpn[`OMR_CTXC_SCHED*QPN_W+:QPN_W]),
        .m_ctx_req_tag    (ctx_req_tag[`OMR_CTXC_SCHED*CTAG+:CTAG]),
        .s_ctx_rsp_valid  (ctx_rsp_valid[`OMR_CTXC_SCHED]),
        .s_ctx_rsp_ready  (ctx_rsp_ready[`OMR_CTXC_SCHED]),
        .s_ctx_rsp_tag    (ctx_rsp_tag[`OMR_CTXC_SCHED*CTAG+:CTAG]),
        .s_ctx_rsp_word0  (ctx_rsp_data[`OMR_CTXC_SCHED*CTXW+:64]),
        // Configuration
        .cfg_enable       (cfg_enable),
        .cfg_sched_quantum(cfg_sched_quantum),
        .cfg_sched_freeze (cfg_sched_freeze),
        .cfg_sched_step   (cfg_sched_step),
        // Events and status
        .evt              (evt_sched),
        .init_done        (sched_init_done)
    );

    // -----------------------------------------------------------------------------------------
    // WQE parser and segmenter
    // -----------------------------------------------------------------------------------------
    // Turns in flight, sized for the 64-byte target (WQE parser and segmenter document)
    localparam integer SEG_SLOTS = `OMR_CFG_SEL(CONFIG, 16, 8);


    omr_segmenter #(
        .NUM_QP (NUM_QP),
        .QPN_W  (QPN_W),
        .MAX_MTU(MAX_MTU),
        .SLOTS  (SEG_SLOTS)
    ) u_seg (
        .clk                 (core_clk),
        .rst                 (core_rst),
        // Scheduled QPs and turn reports
        .s_sched_valid       (sched_valid),
        .s_sched_ready       (sched_ready),
        .s_sched_qpn         (sched_qpn),
        .m_turn_valid        (turn_valid),
        .m_turn_ready        (turn_ready),
        .m_turn_qpn          (turn_qpn),
        .m_turn_sq_next      (turn_sq_next),
        .m_turn_more         (turn_more),
        .m_turn_class        (turn_class),
        .m_turn_pkts         (turn_pkts),
        .m_turn_reason       (turn_reason),
        // Context cache client
        .m_ctx_req_valid     (ctx_req_valid[`OMR_CTXC_SEGMENTER]),
        .m_ctx_req_ready     (ctx_req_ready[`OMR_CTXC_SEGMENTER]),
        .m_ctx_req_qpn       (ctx_req_qpn[`OMR_CTXC_SEGMENTER*QPN_W+:QPN_W]),
        .m_ctx_req_write     (ctx_req_write[`OMR_CTXC_SEGMENTER]),
        .m_ctx_req_wmask     (ctx_req_wmask[`OMR_CTXC_SEGMENTER*CTXM+:CTXM]),
        .m_ctx_req_wdata     (ctx_req_wdata[`OMR_CTXC_SEGMENTER*CTXW+:CTXW]),
        .m_ctx_req_tag       (ctx_req_tag[`OMR_CTXC_SEGMENTER*CTAG+:CTAG]),
        .s_ctx_rsp_valid     (ctx_rsp_valid[`OMR_CTXC_SEGMENTER]),
        .s_ctx_rsp_ready     (ctx_rsp_ready[`OMR_CTXC_SEGMENTER]),
        .s_ctx_rsp_tag       (ctx_rsp_tag[`OMR_CTXC_SEGMENTER*CTAG+:CTAG]),
        .s_ctx_rsp_data      (ctx_rsp_data[`OMR_CTXC_SEGMENTER*CTXW+:CTXW]),
        // WQE fetch from the descriptor cache
        .m_wqe_req_valid     (wqe_req_valid),
        .m_wqe_req_ready     (wqe_req_ready),
        .m_wqe_req_qpn       (wqe_req_qpn),
        .m_wqe_req_idx       (wqe_req_idx),
        .m_wqe_req_sq_pi     (wqe_req_sq_pi),
        .m_wqe_req_sq_base   (wqe_req_sq_base),
        .m_wqe_req_sq_log    (wqe_req_sq_log),
        .m_wqe_req_tag       (wqe_req_tag),
        .s_wqe_rsp_valid     (wqe_rsp_valid),
        .s_wqe_rsp_ready     (wqe_rsp_ready),
        .s_wqe_rsp_tag       (wqe_rsp_tag),
        .s_wqe_rsp_hit       (wqe_rsp_hit),
        .s_wqe_rsp_err       (wqe_rsp_err),
        .s_wqe_rsp_seg       (wqe_rsp_seg),
        .s_wqe_rsp_last      (wqe_rsp_last),
        // Packet commands and gather slices to the TX frame builder
        .m_pkt_valid         (pkt_valid),
        .m_pkt_ready         (pkt_ready),
        .m_pkt_qpn           (pkt_qpn),
        .m_pkt_opcode        (pkt_opcode),
        .m_pkt_psn           (pkt_psn),
        .m_pkt_ack_req       (pkt_ack_req),
        .m_pkt_solicited     (pkt_solicited),
        .m_pkt_msn           (pkt_msn),
        .m_pkt_raddr         (pkt_raddr),
        .m_pkt_rkey          (pkt_rkey),
        .m_pkt_msg_len       (pkt_msg_len),
        .m_pkt_imm           (pkt_imm),
        .m_pkt_payload_len   (pkt_payload_len),
        .m_pkt_nslices       (pkt_nslices),
        .m_pkt_dmac          (pkt_dmac),
        .m_pkt_dip           (pkt_dip),
        .m_pkt_vlan_en       (pkt_vlan_en),
        .m_pkt_vlan_tci      (pkt_vlan_tci),
        .m_pkt_rqpn          (pkt_rqpn),
        .m_pkt_sport         (pkt_sport),
        .m_pkt_dscp          (pkt_dscp),
        .m_slice_valid       (slice_valid),
        .m_slice_ready       (slice_ready),
        .m_slice_addr        (slice_addr),
        .m_slice_len         (slice_len),
        .m_slice_last        (slice_last),
        // Sent-WQE records to the requester ACK handling
        .m_tmr_arm_valid     (tmr_arm_valid),
        .m_tmr_arm_ready     (tmr_arm_ready),
        .m_tmr_arm_qpn       (tmr_arm_qpn),
        .m_tmr_arm_code      (tmr_arm_code),
        // QP error reports
        .m_qperr_valid       (seg_qperr_valid),
        .m_qperr_ready       (seg_qperr_fifo_ready),
        .m_qperr_qpn         (seg_qperr_qpn),
        .m_qperr_status      (seg_qperr_status),
        // Configuration and events
        .cfg_rate_tick       (cfg_rate_tick),
        .cfg_ack_req_interval(cfg_ack_req_interval),
        .cfg_psn_window      (cfg_psn_window),
        .cfg_seg_limit       (cfg_seg_limit),
        // QP notices, observed
        .s_qpcfg_valid       (qpcfg_valid && qpcfg_ready),
        .s_qpcfg_qpn         (qpcfg_qpn),
        .s_qpcfg_state       (qpcfg_state),
        .evt                 (evt_seg)
    );

    // -----------------------------------------------------------------------------------------
    // Descriptor cache
    // -----------------------------------------------------------------------------------------
    omr_desc_cache #(
        .DATA_W    (DATA_W),
        .NUM_QP    (NUM_QP),
        .QPN_W     (QPN_W),
        .DESC_CELLS(DESC_CELLS),
        .DESC_SLOTS(DESC_SLOTS),
        .DESC_WAYS (`OMR_CFG_SEL(CONFIG, 4, 2))
    ) u_desc (
        .clk                   (core_clk),
        .rst                   (core_rst),
        // WQE requests from the segmenter
        .s_wqe_req_valid       (wqe_req_valid),
        .s_wqe_req_ready       (wqe_req_ready),
        .s_wqe_req_qpn         (wqe_req_qpn),
        .s_wqe_req_idx         (wqe_req_idx),
        .s_wqe_req_sq_pi       (wqe_req_sq_pi),
        .s_wqe_req_sq_base     (wqe_req_sq_base),
        .s_wqe_req_sq_log      (wqe_req_sq_log),
        .s_wqe_req_tag         (wqe_req_tag),
        .m_wqe_rsp_valid       (wqe_rsp_valid),
        .m_wqe_rsp_ready       (wqe_rsp_ready),
        .m_wqe_rsp_tag         (wqe_rsp_tag),
        .m_wqe_rsp_hit         (wqe_rsp_hit),
        .m_wqe_rsp_err         (wqe_rsp_err),
        .m_wqe_rsp_seg         (wqe_rsp_seg),
        .m_wqe_rsp_last        (wqe_rsp_last),
        // Doorbell hint: a copy of each doorbell the scheduler's FIFO accepts
        .s_db_hint_valid       (db_valid && db_ready),
        .s_db_hint_qpn         (db_qpn),
        .s_db_hint_sq_pi       (db_sq_pi),
        // QP notice: each write of a QP's context word 0 (creation included)
        .s_qp_new_valid        (qpcfg_valid && qpcfg_ready),
        .s_qp_new_qpn          (qpcfg_qpn),
        // DMA read client: refills
        .m_rd_req_valid        (rd_req_valid[`OMR_DMA_RD_DESC]),
        .m_rd_req_ready        (rd_req_ready[`OMR_DMA_RD_DESC]),
        .m_rd_req_addr         (rd_req_addr[`OMR_DMA_RD_DESC*AW+:AW]),
        .m_rd_req_len          (rd_req_len[`OMR_DMA_RD_DESC*LW+:LW]),
        .m_rd_req_tag          (rd_req_tag[`OMR_DMA_RD_DESC*DTAG+:DTAG]),
        .s_rd_data_valid       (rd_data_valid[`OMR_DMA_RD_DESC]),
        .s_rd_data_ready       (rd_data_ready[`OMR_DMA_RD_DESC]),
        .s_rd_data_data        (rd_data_data[`OMR_DMA_RD_DESC*DATA_W+:DATA_W]),
        .s_rd_data_last        (rd_data_last[`OMR_DMA_RD_DESC]),
        .s_rd_data_tag         (rd_data_tag[`OMR_DMA_RD_DESC*DTAG+:DTAG]),
        .s_rd_data_err         (rd_data_err[`OMR_DMA_RD_DESC]),
        // Configuration, events and status
        .cfg_desc_refill_thresh(cfg_desc_refill_thresh),
        .evt                   (evt_desc),
        .init_done             (desc_init_done)
    );

    // -----------------------------------------------------------------------------------------
    // Context cache
    // -----------------------------------------------------------------------------------------
    omr_ctx_cache #(
        .NUM_QP         (NUM_QP),
        .QPN_W          (QPN_W),
        .CTX_ENTRIES    (CTX_ENTRIES),
        .CTX_WAYS       (CTX_WAYS),
        .CTX_ROB_ENTRIES(CTX_ROB_ENTRIES),
        .DATA_W         (DATA_W),
        .NUM_CLIENTS    (NCTX)
    ) u_ctx (
        .clk            (core_clk),
        .rst            (core_rst),
        .cfg_ctx_base   (cfg_ctx_base),
        // Client ports
        .s_ctx_req_valid(ctx_req_valid),
        .s_ctx_req_ready(ctx_req_ready),
        .s_ctx_req_qpn  (ctx_req_qpn),
        .s_ctx_req_write(ctx_req_write),
        .s_ctx_req_op   (ctx_req_op),
        .s_ctx_req_wmask(ctx_req_wmask),
        .s_ctx_req_wdata(ctx_req_wdata),
        .s_ctx_req_tag  (ctx_req_tag),
        .m_ctx_rsp_valid(ctx_rsp_valid),
        .m_ctx_rsp_ready(ctx_rsp_ready),
        .m_ctx_rsp_tag  (ctx_rsp_tag),
        .m_ctx_rsp_data (ctx_rsp_data),
        // DMA read client: fills
        .m_rd_req_valid (rd_req_valid[`OMR_DMA_RD_CTX]),
        .m_rd_req_ready (rd_req_ready[`OMR_DMA_RD_CTX]),
        .m_rd_req_addr  (rd_req_addr[`OMR_DMA_RD_CTX*AW+:AW]),
        .m_rd_req_len   (rd_req_len[`OMR_DMA_RD_CTX*LW+:LW]),
        .m_rd_req_tag   (rd_req_tag[`OMR_DMA_RD_CTX*DTAG+:DTAG]),
        .s_rd_data_valid(rd_data_valid[`OMR_DMA_RD_CTX]),
        .s_rd_data_ready(rd_data_ready[`OMR_DMA_RD_CTX]),
        .s_rd_data_data (rd_data_data[`OMR_DMA_RD_CTX*DATA_W+:DATA_W]),
        .s_rd_data_last (rd_data_last[`OMR_DMA_RD_CTX]),
        .s_rd_data_tag  (rd_data_tag[`OMR_DMA_RD_CTX*DTAG+:DTAG]),
        .s_rd_data_err  (rd_data_err[`OMR_DMA_RD_CTX]),
        // DMA write client: write-backs
        .m_wr_req_valid (wr_req_valid[`OMR_DMA_WR_CTX]),
        .m_wr_req_ready (wr_req_ready[`OMR_DMA_WR_CTX]),
        .m_wr_req_addr  (wr_req_addr[`OMR_DMA_WR_CTX*AW+:AW]),
        .m_wr_req_len   (wr_req_len[`OMR_DMA_WR_CTX*LW+:LW]),
        .m_wr_req_tag   (wr_req_tag[`OMR_DMA_WR_CTX*DTAG+:DTAG]),
        .m_wr_data_valid(wr_data_valid[`OMR_DMA_WR_CTX]),
        .m_wr_data_ready(wr_data_ready[`OMR_DMA_WR_CTX]),
        .m_wr_data_data (wr_data_data[`OMR_DMA_WR_CTX*DATA_W+:DATA_W]),
        .m_wr_data_last (wr_data_last[`OMR_DMA_WR_CTX]),
        .s_wr_rsp_valid (wr_rsp_valid[`OMR_DMA_WR_CTX]),
        .s_wr_rsp_ready (wr_rsp_ready[`OMR_DMA_WR_CTX]),
        .s_wr_rsp_tag   (wr_rsp_tag[`OMR_DMA_WR_CTX*DTAG+:DTAG]),
        .s_wr_rsp_err   (wr_rsp_err[`OMR_DMA_WR_CTX]),
        // QP errors to the completion unit
        .m_qperr_valid  (qperr_valid[`OMR_QPERR_CTX]),
        .m_qperr_ready  (qperr_ready[`OMR_QPERR_CTX]),
        .m_qperr_qpn    (qperr_qpn[`OMR_QPERR_CTX*QPN_W+:QPN_W]),
        .m_qperr_status (qperr_status[`OMR_QPERR_CTX*CQS_W+:CQS_W]),
        // Events and status
        .evt            (evt_ctx),
        .init_done      (ctx_init_done)
    );

    // -----------------------------------------------------------------------------------------
    // DMA engine: AXI4 manager shared by the read and write clients
    // -----------------------------------------------------------------------------------------
    omr_dma_engine #(
        .DATA_W      (DATA_W),
        .AXI_RID_W   (AXI_RID_W),
        .AXI_WID_W   (AXI_WID_W),
        .MAX_RD_OUT  (MAX_RD_OUT),
        .MAX_WR_OUT  (MAX_WR_OUT),
        .RD_ROB_BYTES(RD_ROB_BYTES),
        .NUM_RD      (NRD),
        .NUM_WR      (NWR),
        .RD_SHARE    (RD_SHARE),
        .RD_MAX_BURST(RD_MAX_BURST),
        .RD_WEIGHTS  (RD_WEIGHTS),
        .WR_WEIGHTS  (WR_WEIGHTS),
        .SCATTER_IDX (`OMR_DMA_WR_SCATTER),
        .RD_ALIGNED  (`OMR_DMA_RD_ALIGNED)
    ) u_dma (
        .clk             (core_clk),
        .rst             (core_rst),
        // Read clients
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
        // Write clients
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
        .scatter_done_seq(scatter_done_seq),
        // AXI4 manager
        .m_axi_awid      (m_axi_awid),
        .m_axi_awaddr    (m_axi_awaddr),
        .m_axi_awlen     (m_axi_awlen),
        .m_axi_awsize    (m_axi_awsize),
        .m_axi_awburst   (m_axi_awburst),
        .m_axi_awlock    (m_axi_awlock),
        .m_axi_awcache   (m_axi_awcache),
        .m_axi_awprot    (m_axi_awprot),
        .m_axi_awqos     (m_axi_awqos),
        .m_axi_awvalid   (m_axi_awvalid),
        .m_axi_awready   (m_axi_awready),
        .m_axi_wdata     (m_axi_wdata),
        .m_axi_wstrb     (m_axi_wstrb),
        .m_axi_wlast     (m_axi_wlast),
        .m_axi_wvalid    (m_axi_wvalid),
        .m_axi_wready    (m_axi_wready),
        .m_axi_bid       (m_axi_bid),
        .m_axi_bresp     (m_axi_bresp),
        .m_axi_bvalid    (m_axi_bvalid),
        .m_axi_bready    (m_axi_bready),
        .m_axi_arid      (m_axi_arid),
        .m_axi_araddr    (m_axi_araddr),
        .m_axi_arlen     (m_axi_arlen),
        .m_axi_arsize    (m_axi_arsize),
        .m_axi_arburst   (m_axi_arburst),
        .m_axi_arlock    (m_axi_arlock),
        .m_axi_arcache   (m_axi_arcache),
        .m_axi_arprot    (m_axi_arprot),
        .m_axi_arqos     (m_axi_arqos),
        .m_axi_arvalid   (m_axi_arvalid),
        .m_axi_arready   (m_axi_arready),
        .m_axi_rid       (m_axi_rid),
        .m_axi_rdata     (m_axi_rdata),
        .m_axi_rresp     (m_axi_rresp),
        .m_axi_rlast     (m_axi_rlast),
        .m_axi_rvalid    (m_axi_rvalid),
        .m_axi_rready    (m_axi_rready),
        // Events
        .evt             (evt_dma)
    );

    // -----------------------------------------------------------------------------------------
    // TX frame builder (core_clk, with the MAC side of its frame FIFO on mac_clk)
    // -----------------------------------------------------------------------------------------
    omr_tx_builder #(
        .DATA_W     (DATA_W),
        .QPN_W      (QPN_W),
        .TXBUF_BYTES(TXBUF_BYTES),
        .MAX_MTU    (MAX_MTU)
    ) u_txb (
        .clk                (core_clk),
        .rst                (core_rst),
        .mac_clk            (mac_clk),
        .mac_rst            (mac_rst),
        // Configuration
        .cfg_src_mac        (cfg_src_mac),
        .cfg_src_ip         (cfg_src_ip),
        .cfg_udp_port       (cfg_udp_port),
        // QP notices (observed)
        .s_qpcfg_valid      (qpcfg_valid && qpcfg_ready),
        .s_qpcfg_qpn        (qpcfg_qpn),
        .s_qpcfg_state      (qpcfg_state),
        // Request packet commands and gather slices from the segmenter
        .s_pkt_valid        (pkt_valid),
        .s_pkt_ready        (pkt_ready),
        .s_pkt_qpn          (pkt_qpn),
        .s_pkt_opcode       (pkt_opcode),
        .s_pkt_psn          (pkt_psn),
        .s_pkt_ack_req      (pkt_ack_req),
        .s_pkt_solicited    (pkt_solicited),
        .s_pkt_msn          (pkt_msn),
        .s_pkt_raddr        (pkt_raddr),
        .s_pkt_rkey         (pkt_rkey),
        .s_pkt_msg_len      (pkt_msg_len),
        .s_pkt_imm          (pkt_imm),
        .s_pkt_payload_len  (pkt_payload_len),
        .s_pkt_nslices      (pkt_nslices),
        .s_pkt_dmac         (pkt_dmac),
        .s_pkt_dip          (pkt_dip),
        .s_pkt_vlan_en      (pkt_vlan_en),
        .s_pkt_vlan_tci     (pkt_vlan_tci),
        .s_pkt_rqpn         (pkt_rqpn),
        .s_pkt_sport        (pkt_sport),
        .s_pkt_dscp         (pkt_dscp),
        .s_slice_valid      (slice_valid),
        .s_slice_ready      (slice_ready),
        .s_slice_addr       (slice_addr),
        .s_slice_len        (slice_len),
        .s_slice_last       (slice_last),
        // Read responses from the RDMA Read responder
        .s_rdrsp_valid      (rdrsp_valid),
        .s_rdrsp_ready      (rdrsp_ready),
        .s_rdrsp_qpn        (rdrsp_qpn),
        .s_rdrsp_opcode     (rdrsp_opcode),
        .s_rdrsp_psn        (rdrsp_psn),
        .s_rdrsp_ack_req    (rdrsp_ack_req),
        .s_rdrsp_solicited  (rdrsp_solicited),
        .s_rdrsp_msn        (rdrsp_msn),
        .s_rdrsp_raddr      (rdrsp_raddr),
        .s_rdrsp_rkey       (rdrsp_rkey),
        .s_rdrsp_msg_len    (rdrsp_msg_len),
        .s_rdrsp_imm        (rdrsp_imm),
        .s_rdrsp_payload_len(rdrsp_payload_len),
        .s_rdrsp_nslices    (rdrsp_nslices),
        .s_rdrsp_dmac       (rdrsp_dmac),
        .s_rdrsp_dip        (rdrsp_dip),
        .s_rdrsp_vlan_en    (rdrsp_vlan_en),
        .s_rdrsp_vlan_tci   (rdrsp_vlan_tci),
        .s_rdrsp_rqpn       (rdrsp_rqpn),
        .s_rdrsp_sport      (rdrsp_sport),
        .s_rdrsp_dscp       (rdrsp_dscp),
        .s_rdrsp_slice_valid(rdrsp_slice_valid),
        .s_rdrsp_slice_ready(rdrsp_slice_ready),
        .s_rdrsp_slice_addr (rdrsp_slice_addr),
        .s_rdrsp_slice_len  (rdrsp_slice_len),
        .s_rdrsp_slice_last (rdrsp_slice_last),
        // ACK requests from the responder
        .s_ackq_valid       (ackq_valid),
        .s_ackq_ready       (ackq_ready),
        .s_ackq_qpn         (ackq_qpn),
        .s_ackq_psn         (ackq_psn),
        .s_ackq_msn         (ackq_msn),
        .s_ackq_synd        (ackq_synd),
        .s_ackq_dmac        (ackq_dmac),
        .s_ackq_dip         (ackq_dip),
        .s_ackq_vlan_en     (ackq_vlan_en),
        .s_ackq_vlan_tci    (ackq_vlan_tci),
        .s_ackq_rqpn        (ackq_rqpn),
        .s_ackq_sport       (ackq_sport),
        .s_ackq_dscp        (ackq_dscp),
        // DMA read client: payload gather
        .m_rd_req_valid     (rd_req_valid[`OMR_DMA_RD_GATHER]),
        .m_rd_req_ready     (rd_req_ready[`OMR_DMA_RD_GATHER]),
        .m_rd_req_addr      (rd_req_addr[`OMR_DMA_RD_GATHER*AW+:AW]),
        .m_rd_req_len       (rd_req_len[`OMR_DMA_RD_GATHER*LW+:LW]),
        .m_rd_req_tag       (rd_req_tag[`OMR_DMA_RD_GATHER*DTAG+:DTAG]),
        .s_rd_data_valid    (rd_data_valid[`OMR_DMA_RD_GATHER]),
        .s_rd_data_ready    (rd_data_ready[`OMR_DMA_RD_GATHER]),
        .s_rd_data_data     (rd_data_data[`OMR_DMA_RD_GATHER*DATA_W+:DATA_W]),
        .s_rd_data_last     (rd_data_last[`OMR_DMA_RD_GATHER]),
        .s_rd_data_tag      (rd_data_tag[`OMR_DMA_RD_GATHER*DTAG+:DTAG]),
        .s_rd_data_err      (rd_data_err[`OMR_DMA_RD_GATHER]),
        // DMA read client: read-response gather
        .m_rsp_rd_req_valid (rd_req_valid[`OMR_DMA_RD_RDRSP]),
        .m_rsp_rd_req_ready (rd_req_ready[`OMR_DMA_RD_RDRSP]),
        .m_rsp_rd_req_addr  (rd_req_addr[`OMR_DMA_RD_RDRSP*AW+:AW]),
        .m_rsp_rd_req_len   (rd_req_len[`OMR_DMA_RD_RDRSP*LW+:LW]),
        .m_rsp_rd_req_tag   (rd_req_tag[`OMR_DMA_RD_RDRSP*DTAG+:DTAG]),
        .s_rsp_rd_data_valid(rd_data_valid[`OMR_DMA_RD_RDRSP]),
        .s_rsp_rd_data_ready(rd_data_ready[`OMR_DMA_RD_RDRSP]),
        .s_rsp_rd_data_data (rd_data_data[`OMR_DMA_RD_RDRSP*DATA_W+:DATA_W]),
        .s_rsp_rd_data_last (rd_data_last[`OMR_DMA_RD_RDRSP]),
        .s_rsp_rd_data_tag  (rd_data_tag[`OMR_DMA_RD_RDRSP*DTAG+:DTAG]),
        .s_rsp_rd_data_err  (rd_data_err[`OMR_DMA_RD_RDRSP]),
        // AXI4-Stream TX to the MAC (mac_clk)
        .m_axis_tx_tdata    (m_axis_tx_tdata),
        .m_axis_tx_tkeep    (m_axis_tx_tkeep),
        .m_axis_tx_tlast    (m_axis_tx_tlast),
        .m_axis_tx_tuser    (m_axis_tx_tuser),
        .m_axis_tx_tvalid   (m_axis_tx_tvalid),
        .m_axis_tx_tready   (m_axis_tx_tready),
        // QP error reports
        .m_qperr_valid      (txb_qperr_valid),
        .m_qperr_ready      (txb_qperr_fifo_ready),
        .m_qperr_qpn        (txb_qperr_qpn),
        .m_qperr_status     (txb_qperr_status),
        // Events
        .evt                (evt_txb)
    );

    // -----------------------------------------------------------------------------------------
    // RX parser and steering (core_clk, with the MAC side of its frame FIFO on mac_clk)
    // -----------------------------------------------------------------------------------------
    omr_rx_parser #(
        .DATA_W     (DATA_W),
        .NUM_QP     (NUM_QP),
        .QPN_W      (QPN_W),
        .RXBUF_BYTES(RXBUF_BYTES),
        .MAX_MTU    (MAX_MTU)
    ) u_rxp (
        .clk                    (core_clk),
        .rst                    (core_rst),
        .mac_clk                (mac_clk),
        .mac_rst                (mac_rst),
        // AXI4-Stream RX from the MAC (mac_clk)
        .s_axis_rx_tdata        (s_axis_rx_tdata),
        .s_axis_rx_tkeep        (s_axis_rx_tkeep),
        .s_axis_rx_tlast        (s_axis_rx_tlast),
        .s_axis_rx_tuser        (s_axis_rx_tuser),
        .s_axis_rx_tvalid       (s_axis_rx_tvalid),
        // Configuration
        .cfg_enable             (cfg_enable),
        .cfg_src_ip             (cfg_src_ip),
        .cfg_udp_port           (cfg_udp_port),
        // Received requests to the responder
        .m_rxreq_hdr_valid      (rxreq_hdr_valid),
        .m_rxreq_hdr_ready      (rxreq_hdr_ready),
        .m_rxreq_hdr_qpn        (rxreq_hdr_qpn),
        .m_rxreq_hdr_opcode     (rxreq_hdr_opcode),
        .m_rxreq_hdr_psn        (rxreq_hdr_psn),
        .m_rxreq_hdr_ack_req    (rxreq_hdr_ack_req),
        .m_rxreq_hdr_solicited  (rxreq_hdr_solicited),
        .m_rxreq_hdr_msn        (rxreq_hdr_msn),
        .m_rxreq_hdr_raddr      (rxreq_hdr_raddr),
        .m_rxreq_hdr_key        (rxreq_hdr_key),
        .m_rxreq_hdr_msg_len    (rxreq_hdr_msg_len),
        .m_rxreq_hdr_imm        (rxreq_hdr_imm),
        .m_rxreq_hdr_payload_len(rxreq_hdr_payload_len),
        .m_rxreq_hdr_smac       (rxreq_hdr_smac),
        .m_rxreq_hdr_sip        (rxreq_hdr_sip),
        .m_rxreq_hdr_sport      (rxreq_hdr_sport),
        .m_rxreq_hdr_vlan_en    (rxreq_hdr_vlan_en),
        .m_rxreq_hdr_vlan_tci   (rxreq_hdr_vlan_tci),
        .m_rxreq_data_valid     (rxreq_data_valid),
        .m_rxreq_data_ready     (rxreq_data_ready),
        .m_rxreq_data_data      (rxreq_data_data),
        .m_rxreq_data_last      (rxreq_data_last),
        // Received ACKs, NAKs and responses to the requester ACK handling
        .m_rxrsp_hdr_valid      (rxrsp_hdr_valid),
        .m_rxrsp_hdr_ready      (rxrsp_hdr_ready),
        .m_rxrsp_hdr_qpn        (rxrsp_hdr_qpn),
        .m_rxrsp_hdr_opcode     (rxrsp_hdr_opcode),
        .m_rxrsp_hdr_psn        (rxrsp_hdr_psn),
        .m_rxrsp_hdr_ack_req    (),
        .m_rxrsp_hdr_solicited  (),
        .m_rxrsp_hdr_synd       (rxrsp_hdr_synd),
        .m_rxrsp_hdr_msn        (rxrsp_hdr_msn),
        .m_rxrsp_hdr_raddr      (),
        .m_rxrsp_hdr_key        (),
        .m_rxrsp_hdr_msg_len    (),
        .m_rxrsp_hdr_imm        (),
        .m_rxrsp_hdr_payload_len(rxrsp_hdr_plen),
        .m_rxrsp_hdr_smac       (),
        .m_rxrsp_hdr_sip        (),
        .m_rxrsp_hdr_sport      (),
        .m_rxrsp_hdr_vlan_en    (),
        .m_rxrsp_hdr_vlan_tci   (),
        .m_rxrsp_data_valid     (rxrsp_data_valid),
        .m_rxrsp_data_ready     (rxrsp_data_ready),
        .m_rxrsp_data_data      (rxrsp_data_data),
        .m_rxrsp_data_last      (rxrsp_data_last),
        // QP-state drops reported by the responder and the requester ACK handling
        .s_qps_drop_valid       ({ack_qps_drop_valid, resp_qps_drop_valid}),
        .s_qps_drop_qpn         ({ack_qps_drop_qpn, resp_qps_drop_qpn}),
        .s_qps_drop_reason      ({`OMR_DROP_QP_STATE, resp_qps_drop_reason}),
        // Events and drop status
        .evt                    (evt_rxp),
        .evt_ext                (evt_rxp_ext),
        .sts_last_drop_reason   (sts_last_drop_reason),
        .sts_last_drop_qpn      (sts_last_drop_qpn),
        .sts_drop_count         (sts_drop_count)
    );

    // -----------------------------------------------------------------------------------------
    // Responder
    // -----------------------------------------------------------------------------------------
    omr_responder #(
        .DATA_W    (DATA_W),
        .NUM_QP    (NUM_QP),
        .QPN_W     (QPN_W),
        .RWQE_SLOTS(RWQE_SLOTS)
    ) u_resp (
        .clk                    (core_clk),
        .rst                    (core_rst),
        // Configuration
        .cfg_ack_coalesce_count (cfg_ack_coalesce_count),
        .cfg_ack_coalesce_timer (cfg_ack_coalesce_timer),
        // Received requests
        .s_rxreq_hdr_valid      (rxreq_hdr_valid),
        .s_rxreq_hdr_ready      (rxreq_hdr_ready),
        .s_rxreq_hdr_qpn        (rxreq_hdr_qpn),
        .s_rxreq_hdr_opcode     (rxreq_hdr_opcode),
        .s_rxreq_hdr_psn        (rxreq_hdr_psn),
        .s_rxreq_hdr_ack_req    (rxreq_hdr_ack_req),
        .s_rxreq_hdr_solicited  (rxreq_hdr_solicited),
        .s_rxreq_hdr_msn        (rxreq_hdr_msn),
        .s_rxreq_hdr_raddr      (rxreq_hdr_raddr),
        .s_rxreq_hdr_key        (rxreq_hdr_key),
        .s_rxreq_hdr_msg_len    (rxreq_hdr_msg_len),
        .s_rxreq_hdr_imm        (rxreq_hdr_imm),
        .s_rxreq_hdr_payload_len(rxreq_hdr_payload_len),
        .s_rxreq_hdr_smac       (rxreq_hdr_smac),
        .s_rxreq_hdr_sip        (rxreq_hdr_sip),
        .s_rxreq_hdr_sport      (rxreq_hdr_sport),
        .s_rxreq_hdr_vlan_en    (rxreq_hdr_vlan_en),
        .s_rxreq_hdr_vlan_tci   (rxreq_hdr_vlan_tci),
        .s_rxreq_data_valid     (rxreq_data_valid),
        .s_rxreq_data_ready     (rxreq_data_ready),
        .s_rxreq_data_data      (rxreq_data_data),
        .s_rxreq_data_last      (rxreq_data_last),
        // Context cache client
        .m_ctx_req_valid        (ctx_req_valid[`OMR_CTXC_RESPONDER]),
        .m_ctx_req_ready        (ctx_req_ready[`OMR_CTXC_RESPONDER]),
        .m_ctx_req_qpn          (ctx_req_qpn[`OMR_CTXC_RESPONDER*QPN_W+:QPN_W]),
        .m_ctx_req_write        (ctx_req_write[`OMR_CTXC_RESPONDER]),
        .m_ctx_req_wmask        (ctx_req_wmask[`OMR_CTXC_RESPONDER*CTXM+:CTXM]),
        .m_ctx_req_wdata        (ctx_req_wdata[`OMR_CTXC_RESPONDER*CTXW+:CTXW]),
        .m_ctx_req_tag          (ctx_req_tag[`OMR_CTXC_RESPONDER*CTAG+:CTAG]),
        .s_ctx_rsp_valid        (ctx_rsp_valid[`OMR_CTXC_RESPONDER]),
        .s_ctx_rsp_ready        (ctx_rsp_ready[`OMR_CTXC_RESPONDER]),
        .s_ctx_rsp_tag          (ctx_rsp_tag[`OMR_CTXC_RESPONDER*CTAG+:CTAG]),
        .s_ctx_rsp_data         (ctx_rsp_data[`OMR_CTXC_RESPONDER*CTXW+:CTXW]),
        // DMA write client: payload scatter
        .m_wr_req_valid         (wr_req_valid[`OMR_DMA_WR_SCATTER]),
        .m_wr_req_ready         (wr_req_ready[`OMR_DMA_WR_SCATTER]),
        .m_wr_req_addr          (wr_req_addr[`OMR_DMA_WR_SCATTER*AW+:AW]),
        .m_wr_req_len           (wr_req_len[`OMR_DMA_WR_SCATTER*LW+:LW]),
        .m_wr_req_tag           (wr_req_tag[`OMR_DMA_WR_SCATTER*DTAG+:DTAG]),
        .m_wr_data_valid        (wr_data_valid[`OMR_DMA_WR_SCATTER]),
        .m_wr_data_ready        (wr_data_ready[`OMR_DMA_WR_SCATTER]),
        .m_wr_data_data         (wr_data_data[`OMR_DMA_WR_SCATTER*DATA_W+:DATA_W]),
        .m_wr_data_last         (wr_data_last[`OMR_DMA_WR_SCATTER]),
        .s_wr_rsp_valid         (wr_rsp_valid[`OMR_DMA_WR_SCATTER]),
        .s_wr_rsp_ready         (wr_rsp_ready[`OMR_DMA_WR_SCATTER]),
        .s_wr_rsp_tag           (wr_rsp_tag[`OMR_DMA_WR_SCATTER*DTAG+:DTAG]),
        .s_wr_rsp_err           (wr_rsp_err[`OMR_DMA_WR_SCATTER]),
        // DMA read client: receive WQE fetch
        .m_rd_req_valid         (rd_req_valid[`OMR_DMA_RD_RWQE]),
        .m_rd_req_ready         (rd_req_ready[`OMR_DMA_RD_RWQE]),
        .m_rd_req_addr          (rd_req_addr[`OMR_DMA_RD_RWQE*AW+:AW]),
        .m_rd_req_len           (rd_req_len[`OMR_DMA_RD_RWQE*LW+:LW]),
        .m_rd_req_tag           (rd_req_tag[`OMR_DMA_RD_RWQE*DTAG+:DTAG]),
        .s_rd_data_valid        (rd_data_valid[`OMR_DMA_RD_RWQE]),
        .s_rd_data_ready        (rd_data_ready[`OMR_DMA_RD_RWQE]),
        .s_rd_data_data         (rd_data_data[`OMR_DMA_RD_RWQE*DATA_W+:DATA_W]),
        .s_rd_data_last         (rd_data_last[`OMR_DMA_RD_RWQE]),
        .s_rd_data_tag          (rd_data_tag[`OMR_DMA_RD_RWQE*DTAG+:DTAG]),
        .s_rd_data_err          (rd_data_err[`OMR_DMA_RD_RWQE]),
        // QP errors (to the completion unit's error path, not yet built here)
        .m_qperr_valid          (qperr_valid[`OMR_QPERR_RESP]),
        .m_qperr_ready          (qperr_ready[`OMR_QPERR_RESP]),
        .m_qperr_qpn            (qperr_qpn[`OMR_QPERR_RESP*QPN_W+:QPN_W]),
        .m_qperr_status         (qperr_status[`OMR_QPERR_RESP*CQS_W+:CQS_W]),
        // ACK requests to the TX frame builder
        .m_ackq_valid           (ackq_valid),
        .m_ackq_ready           (ackq_ready),
        .m_ackq_qpn             (ackq_qpn),
        .m_ackq_psn             (ackq_psn),
        .m_ackq_msn             (ackq_msn),
        .m_ackq_synd            (ackq_synd),
        .m_ackq_dmac            (ackq_dmac),
        .m_ackq_dip             (ackq_dip),
        .m_ackq_vlan_en         (ackq_vlan_en),
        .m_ackq_vlan_tci        (ackq_vlan_tci),
        .m_ackq_rqpn            (ackq_rqpn),
        .m_ackq_sport           (ackq_sport),
        .m_ackq_dscp            (ackq_dscp),
        // Receive CQE requests to the completion unit
        .m_rcqe_valid           (rcqe_valid),
        .m_rcqe_ready           (rcqe_ready),
        .m_rcqe_cqn             (rcqe_cqn),
        .m_rcqe_qpn             (rcqe_qpn),
        .m_rcqe_wr_id           (rcqe_wr_id),
        .m_rcqe_byte_len        (rcqe_byte_len),
        .m_rcqe_imm             (rcqe_imm),
        .m_rcqe_op              (rcqe_op),
        .m_rcqe_status          (rcqe_status),
        .m_rcqe_flags           (rcqe_flags),
        .m_rcqe_wqe_idx         (rcqe_wqe_idx),
        .m_rcqe_wait_seq        (rcqe_wait_seq),
        // Read requests to the read-request table
        .m_rdreq_valid          (rdreq_valid),
        .m_rdreq_ready          (rdreq_ready),
        .m_rdreq_dup            (rdreq_dup),
        .m_rdreq_qpn            (rdreq_qpn),
        .m_rdreq_psn            (rdreq_psn),
        .m_rdreq_cnt            (rdreq_cnt),
        .m_rdreq_addr           (rdreq_addr),
        .m_rdreq_len            (rdreq_len),
        .m_rdreq_msn            (rdreq_msn),
        .m_rdreq_mtu            (rdreq_mtu),
        .m_rdreq_dmac           (rdreq_dmac),
        .m_rdreq_dip            (rdreq_dip),
        .m_rdreq_vlan_en        (rdreq_vlan_en),
        .m_rdreq_vlan_tci       (rdreq_vlan_tci),
        .m_rdreq_rqpn           (rdreq_rqpn),
        .m_rdreq_sport          (rdreq_sport),
        .m_rdreq_dscp           (rdreq_dscp),
        .rdreq_room             (rdreq_room),
        .m_scatter_act_in_cnt   (scatter_act_in_cnt),
        .m_scatter_act_done_cnt (scatter_act_done_cnt),
        .m_scatter_req_cnt      (scatter_req_cnt),
        // QP notices, observed (the read-request table observes the same ones)
        .s_qpcfg_valid          (qpcfg_valid && qpcfg_ready),
        .s_qpcfg_qpn            (qpcfg_qpn),
        .s_qpcfg_state          (qpcfg_state),
        // QP-state drop report and events
        .m_qps_drop_valid       (resp_qps_drop_valid),
        .m_qps_drop_qpn         (resp_qps_drop_qpn),
        .m_qps_drop_reason      (resp_qps_drop_reason),
        .evt                    (evt_resp),
        .evt_ext                (evt_resp_ext)
    );

    // -----------------------------------------------------------------------------------------
    // RDMA Read responder: read-request table and response segmentation
    // -----------------------------------------------------------------------------------------
    omr_rdrsp #(
        .QPN_W  (QPN_W),
        .ENTRIES(RRT_ENTRIES)
    ) u_rdrsp (
        .clk                (core_clk),
        .rst                (core_rst),
        // Read requests from the responder
        .s_rdreq_valid      (rdreq_valid),
        .s_rdreq_ready      (rdreq_ready),
        .s_rdreq_dup        (rdreq_dup),
        .s_rdreq_qpn        (rdreq_qpn),
        .s_rdreq_psn        (rdreq_psn),
        .s_rdreq_cnt        (rdreq_cnt),
        .s_rdreq_addr       (rdreq_addr),
        .s_rdreq_len        (rdreq_len),
        .s_rdreq_msn        (rdreq_msn),
        .s_rdreq_mtu        (rdreq_mtu),
        .s_rdreq_dmac       (rdreq_dmac),
        .s_rdreq_dip        (rdreq_dip),
        .s_rdreq_vlan_en    (rdreq_vlan_en),
        .s_rdreq_vlan_tci   (rdreq_vlan_tci),
        .s_rdreq_rqpn       (rdreq_rqpn),
        .s_rdreq_sport      (rdreq_sport),
        .s_rdreq_dscp       (rdreq_dscp),
        .s_act_in_cnt       (scatter_act_in_cnt),
        .s_act_done_cnt     (scatter_act_done_cnt),
        .s_scatter_req_cnt  (scatter_req_cnt),
        .s_scatter_done_seq (scatter_done_seq),
        // QP notices (observed: a notice taken by the scheduler)
        .s_qpcfg_valid      (qpcfg_valid && qpcfg_ready),
        .s_qpcfg_qpn        (qpcfg_qpn),
        .s_qpcfg_state      (qpcfg_state),
        .rdreq_room         (rdreq_room),
        // Read-response packets to the TX frame builder
        .m_rdrsp_valid      (rdrsp_valid),
        .m_rdrsp_ready      (rdrsp_ready),
        .m_rdrsp_qpn        (rdrsp_qpn),
        .m_rdrsp_opcode     (rdrsp_opcode),
        .m_rdrsp_psn        (rdrsp_psn),
        .m_rdrsp_ack_req    (rdrsp_ack_req),
        .m_rdrsp_solicited  (rdrsp_solicited),
        .m_rdrsp_msn        (rdrsp_msn),
        .m_rdrsp_raddr      (rdrsp_raddr),
        .m_rdrsp_rkey       (rdrsp_rkey),
        .m_rdrsp_msg_len    (rdrsp_msg_len),
        .m_rdrsp_imm        (rdrsp_imm),
        .m_rdrsp_payload_len(rdrsp_payload_len),
        .m_rdrsp_nslices    (rdrsp_nslices),
        .m_rdrsp_dmac       (rdrsp_dmac),
        .m_rdrsp_dip        (rdrsp_dip),
        .m_rdrsp_vlan_en    (rdrsp_vlan_en),
        .m_rdrsp_vlan_tci   (rdrsp_vlan_tci),
        .m_rdrsp_rqpn       (rdrsp_rqpn),
        .m_rdrsp_sport      (rdrsp_sport),
        .m_rdrsp_dscp       (rdrsp_dscp),
        .m_rdrsp_slice_valid(rdrsp_slice_valid),
        .m_rdrsp_slice_ready(rdrsp_slice_ready),
        .m_rdrsp_slice_addr (rdrsp_slice_addr),
        .m_rdrsp_slice_len  (rdrsp_slice_len),
        .m_rdrsp_slice_last (rdrsp_slice_last),
        // Events
        .evt                (evt_rdrsp)
    );

    // -----------------------------------------------------------------------------------------
    // Requester ACK handling
    // -----------------------------------------------------------------------------------------

    // Timer wheel commands and fires (the wheel is instantiated below)
    wire                       tmr_cmd_valid;
    wire                       tmr_cmd_ready;
    wire [          QPN_W-1:0] tmr_cmd_qpn;
    wire [`OMR_TMR_CODE_W-1:0] tmr_cmd_k;
    wire                       tmr_fire_valid;
    wire                       tmr_fire_ready;
    wire [          QPN_W-1:0] tmr_fire_qpn;
    wire [               31:0] tmr_now;
    assign ack_init_done = 1'b1;

    // Read response placement (omr_rdq) and the ACK handling's read client shared with it
    localparam integer RDQ_SLOTS = `OMR_CFG_SEL(CONFIG, 16, 8);
    localparam integer RDQ_SW = $clog2(RDQ_SLOTS);
    wire                      ack_rxrsp_data_ready_unused;
    wire                      rdq_free_valid;
    wire [        RDQ_SW-1:0] rdq_free_idx;
    wire                      rdq_alloc;
    wire [              12:0] rdq_alloc_plen;
    wire                      rdq_dec_valid;
    wire [        RDQ_SW-1:0] rdq_dec_slot;
    wire                      rdq_dec_place;
    wire [               2:0] rdq_dec_reason;
    wire [         QPN_W-1:0] rdq_dec_qpn;
    wire                      rdq_dec_last;
    wire [            AW-7:0] rdq_dec_sq_base;
    wire [               3:0] rdq_dec_sq_log;
    wire [`OMR_SEG_IDX_W-1:0] rdq_dec_sq_idx;
    wire [               2:0] rdq_dec_nseg;
    wire [              31:0] rdq_dec_off;
    wire                      rdq_done_valid;
    wire                      rdq_done_ready;
    wire [        RDQ_SW-1:0] rdq_done_slot;
    wire [         QPN_W-1:0] rdq_done_qpn;
    wire                      rdq_done_last;
    wire                      rdq_done_err;
    wire                      ackrd_req_valid;
    wire                      ackrd_req_ready;
    wire [            AW-1:0] ackrd_req_addr;
    wire [            LW-1:0] ackrd_req_len;
    wire [          DTAG-1:0] ackrd_req_tag;
    wire                      ackrd_data_valid;
    wire                      ackrd_data_ready;
    wire                      rdqrd_req_valid;
    wire                      rdqrd_req_ready;
    wire [            AW-1:0] rdqrd_req_addr;
    wire [            LW-1:0] rdqrd_req_len;
    wire [          DTAG-1:0] rdqrd_req_tag;
    wire                      rdqrd_data_valid;
    wire                      rdqrd_data_ready;

    // Job slots: 32 at enclosure-100g (the unit's default); 16 at boot-25g, where a job's
    // context read misses the 16-entry context cache under many QPs and its WQE re-read shares
    // 8 outstanding reads, so with 4 or 8 slots the response queue overflows with 48 QPs of
    // 64-byte Writes (ACK handling document, "Parameters" and "Synthesis")
    omr_ack_handler #(
        .CONFIG(CONFIG),
        .NUM_QP(NUM_QP),
        .QPN_W(QPN_W),
        .DATA_W(DATA_W),
        .MAX_MTU(MAX_MTU),
        .NJOBS(`OMR_CFG_SEL(CONFIG, 32, 16)),
        .READ_RESP(1),
        .RDQ_SLOTS(RDQ_SLOTS),
        .TMR_LINK_K(TIMER_LINK_K)
    ) u_ack (
        .clk                    (core_clk),
        .rst                    (core_rst),
        // Received ACKs, NAKs and responses
        .s_rxrsp_hdr_valid      (rxrsp_hdr_valid),
        .s_rxrsp_hdr_ready      (rxrsp_hdr_ready),
        .s_rxrsp_hdr_qpn        (rxrsp_hdr_qpn),
        .s_rxrsp_hdr_opcode     (rxrsp_hdr_opcode),
        .s_rxrsp_hdr_psn        (rxrsp_hdr_psn),
        .s_rxrsp_hdr_synd       (rxrsp_hdr_synd),
        .s_rxrsp_hdr_msn        (rxrsp_hdr_msn),
        .s_rxrsp_hdr_payload_len(rxrsp_hdr_plen),
        // the payload beats go to the Read response placement unit
        .s_rxrsp_data_valid     (1'b0),
        .s_rxrsp_data_ready     (ack_rxrsp_data_ready_unused),
        .s_rxrsp_data_last      (1'b0),
        // Read response placement
        .rdq_free_valid         (rdq_free_valid),
        .rdq_free_idx           (rdq_free_idx),
        .m_rdq_alloc            (rdq_alloc),
        .m_rdq_alloc_plen       (rdq_alloc_plen),
        .m_rdq_dec_valid        (rdq_dec_valid),
        .m_rdq_dec_slot         (rdq_dec_slot),
        .m_rdq_dec_place        (rdq_dec_place),
        .m_rdq_dec_reason       (rdq_dec_reason),
        .m_rdq_dec_qpn          (rdq_dec_qpn),
        .m_rdq_dec_last         (rdq_dec_last),
        .m_rdq_dec_sq_base      (rdq_dec_sq_base),
        .m_rdq_dec_sq_log       (rdq_dec_sq_log),
        .m_rdq_dec_sq_idx       (rdq_dec_sq_idx),
        .m_rdq_dec_nseg         (rdq_dec_nseg),
        .m_rdq_dec_off          (rdq_dec_off),
        .s_rdq_done_valid       (rdq_done_valid),
        .s_rdq_done_ready       (rdq_done_ready),
        .s_rdq_done_slot        (rdq_done_slot),
        .s_rdq_done_qpn         (rdq_done_qpn),
        .s_rdq_done_last        (rdq_done_last),
        .s_rdq_done_err         (rdq_done_err),
        // Timer fires
        .s_tmr_fire_valid       (tmr_fire_valid),
        .s_tmr_fire_ready       (tmr_fire_ready),
        .s_tmr_fire_qpn         (tmr_fire_qpn),
        .tmr_now                (tmr_now),
        // Flush requests
        .s_flush_valid          (flush_valid && flush_note_ready),
        .s_flush_ready          (flush_ack_ready),
        .s_flush_qpn            (flush_qpn),
        .s_flush_status         (flush_status),
        // QP notices (observed: a notice taken by the scheduler)
        .s_qpcfg_valid          (qpcfg_valid && qpcfg_ready),
        .s_qpcfg_qpn            (qpcfg_qpn),
        .s_qpcfg_state          (qpcfg_state),
        // Context cache client
        .m_ctx_req_valid        (ctx_req_valid[`OMR_CTXC_ACK]),
        .m_ctx_req_ready        (ctx_req_ready[`OMR_CTXC_ACK]),
        .m_ctx_req_qpn          (ctx_req_qpn[`OMR_CTXC_ACK*QPN_W+:QPN_W]),
        .m_ctx_req_write        (ctx_req_write[`OMR_CTXC_ACK]),
        .m_ctx_req_wmask        (ctx_req_wmask[`OMR_CTXC_ACK*CTXM+:CTXM]),
        .m_ctx_req_wdata        (ctx_req_wdata[`OMR_CTXC_ACK*CTXW+:CTXW]),
        .m_ctx_req_tag          (ctx_req_tag[`OMR_CTXC_ACK*CTAG+:CTAG]),
        .s_ctx_rsp_valid        (ctx_rsp_valid[`OMR_CTXC_ACK]),
        .s_ctx_rsp_ready        (ctx_rsp_ready[`OMR_CTXC_ACK]),
        .s_ctx_rsp_tag          (ctx_rsp_tag[`OMR_CTXC_ACK*CTAG+:CTAG]),
        .s_ctx_rsp_data         (ctx_rsp_data[`OMR_CTXC_ACK*CTXW+:CTXW]),
        // DMA read client: WQE re-reads (shared with the placement unit's WQE reads)
        .m_rd_req_valid         (ackrd_req_valid),
        .m_rd_req_ready         (ackrd_req_ready),
        .m_rd_req_addr          (ackrd_req_addr),
        .m_rd_req_len           (ackrd_req_len),
        .m_rd_req_tag           (ackrd_req_tag),
        .s_rd_data_valid        (ackrd_data_valid),
        .s_rd_data_ready        (ackrd_data_ready),
        .s_rd_data_data         (rd_data_data[`OMR_DMA_RD_ACK*DATA_W+:DATA_W]),
        .s_rd_data_last         (rd_data_last[`OMR_DMA_RD_ACK]),
        .s_rd_data_tag          (rd_data_tag[`OMR_DMA_RD_ACK*DTAG+:DTAG]),
        .s_rd_data_err          (rd_data_err[`OMR_DMA_RD_ACK]),
        // Send CQE requests to the completion unit
        .m_scqe_valid           (scqe_valid),
        .m_scqe_ready           (scqe_ready),
        .m_scqe_cqn             (scqe_cqn),
        .m_scqe_qpn             (scqe_qpn),
        .m_scqe_wr_id           (scqe_wr_id),
        .m_scqe_byte_len        (scqe_byte_len),
        .m_scqe_imm             (scqe_imm),
        .m_scqe_op              (scqe_op),
        .m_scqe_status          (scqe_status),
        .m_scqe_flags           (scqe_flags),
        .m_scqe_wqe_idx         (scqe_wqe_idx),
        .m_scqe_wait_seq        (scqe_wait_seq),
        // Wakes to the scheduler
        .m_wake_valid           (wake_valid),
        .m_wake_ready           (wake_ready),
        .m_wake_qpn             (wake_qpn),
        .m_wake_kick            (wake_kick),
        // Timer commands
        .m_tmr_cmd_valid        (tmr_cmd_valid),
        .m_tmr_cmd_ready        (tmr_cmd_ready),
        .m_tmr_cmd_qpn          (tmr_cmd_qpn),
        .m_tmr_cmd_k            (tmr_cmd_k),
        // QP errors
        .m_qperr_valid          (qperr_valid[`OMR_QPERR_ACK]),
        .m_qperr_ready          (qperr_ready[`OMR_QPERR_ACK]),
        .m_qperr_qpn            (qperr_qpn[`OMR_QPERR_ACK*QPN_W+:QPN_W]),
        .m_qperr_status         (qperr_status[`OMR_QPERR_ACK*CQS_W+:CQS_W]),
        // QP-state drop report and events
        .m_qps_drop_valid       (ack_qps_drop_valid),
        .m_qps_drop_qpn         (ack_qps_drop_qpn),
        .evt                    (evt_ack)
    );

    // -----------------------------------------------------------------------------------------
    // Read response placement: RDMA Read response payloads into the Read WQEs' local buffers
    // (DMA write client OMR_DMA_WR_RDPLACE); its WQE reads share the ACK handling's read client
    // -----------------------------------------------------------------------------------------
    omr_rdq_rd_share #(
        .DATA_W(DATA_W)
    ) u_rdq_rd_share (
        .clk            (core_clk),
        .rst            (core_rst),
        .s_a_req_valid  (ackrd_req_valid),
        .s_a_req_ready  (ackrd_req_ready),
        .s_a_req_addr   (ackrd_req_addr),
        .s_a_req_len    (ackrd_req_len),
        .s_a_req_tag    (ackrd_req_tag),
        .m_a_data_valid (ackrd_data_valid),
        .m_a_data_ready (ackrd_data_ready),
        .s_b_req_valid  (rdqrd_req_valid),
        .s_b_req_ready  (rdqrd_req_ready),
        .s_b_req_addr   (rdqrd_req_addr),
        .s_b_req_len    (rdqrd_req_len),
        .s_b_req_tag    (rdqrd_req_tag),
        .m_b_data_valid (rdqrd_data_valid),
        .m_b_data_ready (rdqrd_data_ready),
        .m_rd_req_valid (rd_req_valid[`OMR_DMA_RD_ACK]),
        .m_rd_req_ready (rd_req_ready[`OMR_DMA_RD_ACK]),
        .m_rd_req_addr  (rd_req_addr[`OMR_DMA_RD_ACK*AW+:AW]),
        .m_rd_req_len   (rd_req_len[`OMR_DMA_RD_ACK*LW+:LW]),
        .m_rd_req_tag   (rd_req_tag[`OMR_DMA_RD_ACK*DTAG+:DTAG]),
        .s_rd_data_valid(rd_data_valid[`OMR_DMA_RD_ACK]),
        .s_rd_data_ready(rd_data_ready[`OMR_DMA_RD_ACK]),
        .s_rd_data_tag  (rd_data_tag[`OMR_DMA_RD_ACK*DTAG+:DTAG])
    );

    omr_rdq #(
        .CONFIG(CONFIG),
        .QPN_W (QPN_W),
        .DATA_W(DATA_W),
        .SLOTS (RDQ_SLOTS)
    ) u_rdq (
        .clk            (core_clk),
        .rst            (core_rst),
        .free_valid     (rdq_free_valid),
        .free_idx       (rdq_free_idx),
        .alloc          (rdq_alloc),
        .alloc_plen     (rdq_alloc_plen),
        .s_dec_valid    (rdq_dec_valid),
        .s_dec_slot     (rdq_dec_slot),
        .s_dec_place    (rdq_dec_place),
        .s_dec_reason   (rdq_dec_reason),
        .s_dec_qpn      (rdq_dec_qpn),
        .s_dec_last     (rdq_dec_last),
        .s_dec_sq_base  (rdq_dec_sq_base),
        .s_dec_sq_log   (rdq_dec_sq_log),
        .s_dec_sq_idx   (rdq_dec_sq_idx),
        .s_dec_nseg     (rdq_dec_nseg),
        .s_dec_off      (rdq_dec_off),
        .s_qpcfg_valid  (qpcfg_valid && qpcfg_ready),
        .s_qpcfg_qpn    (qpcfg_qpn),
        .s_qpcfg_state  (qpcfg_state),
        .s_data_valid   (rxrsp_data_valid),
        .s_data_ready   (rxrsp_data_ready),
        .s_data_data    (rxrsp_data_data),
        .s_data_last    (rxrsp_data_last),
        .m_rd_req_valid (rdqrd_req_valid),
        .m_rd_req_ready (rdqrd_req_ready),
        .m_rd_req_addr  (rdqrd_req_addr),
        .m_rd_req_len   (rdqrd_req_len),
        .m_rd_req_tag   (rdqrd_req_tag),
        .s_rd_data_valid(rdqrd_data_valid),
        .s_rd_data_ready(rdqrd_data_ready),
        .s_rd_data_data (rd_data_data[`OMR_DMA_RD_ACK*DATA_W+:DATA_W]),
        .s_rd_data_tag  (rd_data_tag[`OMR_DMA_RD_ACK*DTAG+:DTAG]),
        .s_rd_data_err  (rd_data_err[`OMR_DMA_RD_ACK]),
        .m_wr_req_valid (wr_req_valid[`OMR_DMA_WR_RDPLACE]),
        .m_wr_req_ready (wr_req_ready[`OMR_DMA_WR_RDPLACE]),
        .m_wr_req_addr  (wr_req_addr[`OMR_DMA_WR_RDPLACE*AW+:AW]),
        .m_wr_req_len   (wr_req_len[`OMR_DMA_WR_RDPLACE*LW+:LW]),
        .m_wr_req_tag   (wr_req_tag[`OMR_DMA_WR_RDPLACE*DTAG+:DTAG]),
        .m_wr_data_valid(wr_data_valid[`OMR_DMA_WR_RDPLACE]),
        .m_wr_data_ready(wr_data_ready[`OMR_DMA_WR_RDPLACE]),
        .m_wr_data_data (wr_data_data[`OMR_DMA_WR_RDPLACE*DATA_W+:DATA_W]),
        .m_wr_data_last (wr_data_last[`OMR_DMA_WR_RDPLACE]),
        .s_wr_rsp_valid (wr_rsp_valid[`OMR_DMA_WR_RDPLACE]),
        .s_wr_rsp_ready (wr_rsp_ready[`OMR_DMA_WR_RDPLACE]),
        .s_wr_rsp_tag   (wr_rsp_tag[`OMR_DMA_WR_RDPLACE*DTAG+:DTAG]),
        .s_wr_rsp_err   (wr_rsp_err[`OMR_DMA_WR_RDPLACE]),
        .m_done_valid   (rdq_done_valid),
        .m_done_ready   (rdq_done_ready),
        .m_done_slot    (rdq_done_slot),
        .m_done_qpn     (rdq_done_qpn),
        .m_done_last    (rdq_done_last),
        .m_done_err     (rdq_done_err),
        .evt            (evt_rdq)
    );

    // -----------------------------------------------------------------------------------------
    // Retransmit timer wheel: arms from the segmenter, commands from and fires to the requester
    // ACK handling, QP notices (with a ready of its own, ANDed into qpcfg_ready)
    // -----------------------------------------------------------------------------------------

    // The notice is taken when the scheduler and the timer wheel are both ready (registers of
    // their units); every other observer sees qpcfg_valid && qpcfg_ready
    assign qpcfg_ready = sched_qp_ready && tmr_qpcfg_ready;

    omr_retx_timer #(
        .QPN_W        (QPN_W),
        .SLOTS        (TIMER_SLOTS),
        .FIRE_DEPTH   (4),
        .LINK_K       (TIMER_LINK_K),
        .STALE_ENTRIES(4)
    ) u_retx_timer (
        .clk             (core_clk),
        .rst             (core_rst),
        .cfg_retx_tick   (cfg_retx_tick),
        .s_tmr_arm_valid (tmr_arm_valid),
        .s_tmr_arm_ready (tmr_arm_ready),
        .s_tmr_arm_qpn   (tmr_arm_qpn),
        .s_tmr_arm_code  (tmr_arm_code),
        .s_tmr_cmd_valid (tmr_cmd_valid),
        .s_tmr_cmd_ready (tmr_cmd_ready),
        .s_tmr_cmd_qpn   (tmr_cmd_qpn),
        .s_tmr_cmd_k     (tmr_cmd_k),
        .s_qpcfg_valid   (qpcfg_valid && sched_qp_ready),
        .s_qpcfg_ready   (tmr_qpcfg_ready),
        .s_qpcfg_qpn     (qpcfg_qpn),
        .s_qpcfg_state   (qpcfg_state),
        .m_tmr_fire_valid(tmr_fire_valid),
        .m_tmr_fire_ready(tmr_fire_ready),
        .m_tmr_fire_qpn  (tmr_fire_qpn),
        .now             (tmr_now),
        .evt             (evt_retx),
        .init_done       (retx_init_done)
    );

    // -----------------------------------------------------------------------------------------
    // Completion unit
    // -----------------------------------------------------------------------------------------
    omr_completion #(
        .CONFIG    (CONFIG),
        .NUM_CQ    (NUM_CQ),
        .CQN_W     (CQN_W),
        .QPN_W     (QPN_W),
        .DATA_W    (DATA_W),
        .MAX_WR_OUT(MAX_WR_OUT)
    ) u_cmpl (
        .clk               (core_clk),
        .rst               (core_rst),
        // Send and receive CQE requests
        .s_scqe_valid      (scqe_valid),
        .s_scqe_ready      (scqe_ready),
        .s_scqe_cqn        (scqe_cqn),
        .s_scqe_qpn        (scqe_qpn),
        .s_scqe_wr_id      (scqe_wr_id),
        .s_scqe_byte_len   (scqe_byte_len),
        .s_scqe_imm        (scqe_imm),
        .s_scqe_op         (scqe_op),
        .s_scqe_status     (scqe_status),
        .s_scqe_flags      (scqe_flags),
        .s_scqe_wqe_idx    (scqe_wqe_idx),
        .s_scqe_wait_seq   (scqe_wait_seq),
        .s_rcqe_valid      (rcqe_valid),
        .s_rcqe_ready      (rcqe_ready),
        .s_rcqe_cqn        (rcqe_cqn),
        .s_rcqe_qpn        (rcqe_qpn),
        .s_rcqe_wr_id      (rcqe_wr_id),
        .s_rcqe_byte_len   (rcqe_byte_len),
        .s_rcqe_imm        (rcqe_imm),
        .s_rcqe_op         (rcqe_op),
        .s_rcqe_status     (rcqe_status),
        .s_rcqe_flags      (rcqe_flags),
        .s_rcqe_wqe_idx    (rcqe_wqe_idx),
        .s_rcqe_wait_seq   (rcqe_wait_seq),
        // Scatter write completion count: receive CQEs wait for their payload writes
        .scatter_done_seq  (scatter_done_seq),
        // CQ commands from the register file
        .s_cqcmd_valid     (cqcmd_valid),
        .s_cqcmd_ready     (cqcmd_ready),
        .s_cqcmd_op        (cqcmd_op),
        .s_cqcmd_cqn       (cqcmd_cqn),
        .s_cqcmd_base      (cqcmd_base),
        .s_cqcmd_log_size  (cqcmd_log_size),
        .s_cqcmd_vector    (cqcmd_vector),
        .s_cqcmd_irq_en    (cqcmd_irq_en),
        .s_cqcmd_ci        (cqcmd_ci),
        .m_cqrsp_valid     (cqrsp_valid),
        .m_cqrsp_ready     (cqrsp_ready),
        .m_cqrsp_pi        (cqrsp_pi),
        .m_cqrsp_ci        (cqrsp_ci),
        .m_cqrsp_enabled   (cqrsp_enabled),
        .m_cqrsp_overflow  (cqrsp_overflow),
        .m_cqrsp_irq_en    (cqrsp_irq_en),
        .m_cqrsp_log_size  (cqrsp_log_size),
        .m_cqrsp_vector    (cqrsp_vector),
        // DMA write client: CQE writes
        .m_wr_req_valid    (wr_req_valid[`OMR_DMA_WR_CMPL]),
        .m_wr_req_ready    (wr_req_ready[`OMR_DMA_WR_CMPL]),
        .m_wr_req_addr     (wr_req_addr[`OMR_DMA_WR_CMPL*AW+:AW]),
        .m_wr_req_len      (wr_req_len[`OMR_DMA_WR_CMPL*LW+:LW]),
        .m_wr_req_tag      (wr_req_tag[`OMR_DMA_WR_CMPL*DTAG+:DTAG]),
        .m_wr_data_valid   (wr_data_valid[`OMR_DMA_WR_CMPL]),
        .m_wr_data_ready   (wr_data_ready[`OMR_DMA_WR_CMPL]),
        .m_wr_data_data    (wr_data_data[`OMR_DMA_WR_CMPL*DATA_W+:DATA_W]),
        .m_wr_data_last    (wr_data_last[`OMR_DMA_WR_CMPL]),
        .s_wr_rsp_valid    (wr_rsp_valid[`OMR_DMA_WR_CMPL]),
        .s_wr_rsp_ready    (wr_rsp_ready[`OMR_DMA_WR_CMPL]),
        .s_wr_rsp_tag      (wr_rsp_tag[`OMR_DMA_WR_CMPL*DTAG+:DTAG]),
        .s_wr_rsp_err      (wr_rsp_err[`OMR_DMA_WR_CMPL]),
        // QP error path: reports, QP configuration (observed), error state writes, flushes
        .s_qperr_valid     (qperr_valid),
        .s_qperr_ready     (qperr_ready),
        .s_qperr_qpn       (qperr_qpn),
        .s_qperr_status    (qperr_status),
        .s_qpcfg_valid     (qpcfg_valid && qpcfg_ready),
        .s_qpcfg_qpn       (qpcfg_qpn),
        .s_qpcfg_state     (qpcfg_state),
        .m_ctx_req_valid   (ctx_req_valid[`OMR_CTXC_CMPL]),
        .m_ctx_req_ready   (ctx_req_ready[`OMR_CTXC_CMPL]),
        .m_ctx_req_qpn     (ctx_req_qpn[`OMR_CTXC_CMPL*QPN_W+:QPN_W]),
        .m_ctx_req_write   (ctx_req_write[`OMR_CTXC_CMPL]),
        .m_ctx_req_op      (ctx_req_op[`OMR_CTXC_CMPL*CTX_OP_W+:CTX_OP_W]),
        .m_ctx_req_wmask   (ctx_req_wmask[`OMR_CTXC_CMPL*CTXM+:CTXM]),
        .m_ctx_req_wdata   (ctx_req_wdata[`OMR_CTXC_CMPL*CTXW+:CTXW]),
        .m_ctx_req_tag     (ctx_req_tag[`OMR_CTXC_CMPL*CTAG+:CTAG]),
        .m_flush_valid     (flush_valid),
        .m_flush_ready     (flush_ready),
        .m_flush_qpn       (flush_qpn),
        .m_flush_status    (flush_status),
        // Interrupt moderation and error event queue controls
        .cfg_irq_mod_count (cfg_irq_mod_count),
        .cfg_irq_mod_timer (cfg_irq_mod_timer),
        .cfg_irq_mod_tick  (cfg_irq_mod_tick),
        .cfg_irq_enable    (cfg_irq_enable),
        .cfg_irq_clear     (cfg_irq_clear),
        .cfg_aeq_pop       (cfg_aeq_pop),
        .cfg_aeq_clear_lost(cfg_aeq_clear_lost),
        .cfg_cq_err_clear  (cfg_cq_err_clear),
        .cfg_aeq_en        (cfg_aeq_en),
        .cfg_aeq_base      (cfg_aeq_base),
        .cfg_aeq_log_size  (cfg_aeq_log_size),
        .cfg_aeq_vector    (cfg_aeq_vector),
        .cfg_aeq_ci        (cfg_aeq_ci),
        .cfg_aeq_reset     (cfg_aeq_reset),
        .sts_irq_status    (sts_irq_status),
        .sts_aeq_valid     (sts_aeq_valid),
        .sts_aeq_data      (sts_aeq_data),
        .sts_aeq_count     (sts_aeq_count),
        .sts_aeq_lost      (sts_aeq_lost),
        .sts_aeq_pi        (sts_aeq_pi),
        .sts_aeq_ovf       (sts_aeq_ovf),
        .sts_aeq_wr_err    (sts_aeq_wr_err),
        .sts_cq_err        (sts_cq_err),
        .sts_cq_err_cqn    (sts_cq_err_cqn),
        // Interrupts, events and status
        .irq               (irq),
        .init_done         (cmpl_init_done),
        .evt               (evt_cmpl)
    );

    // -----------------------------------------------------------------------------------------
    // Trace buffer: observes existing handshakes (Trace buffer document, Sources), drives none
    // -----------------------------------------------------------------------------------------
    localparam integer TRC_QPN_PAD = 24 - QPN_W;
    wire [      6:0] trc_valid;
    wire [ 24*7-1:0] trc_qpn;
    wire [  8*7-1:0] trc_opcode;
    wire [ 24*7-1:0] trc_psn;
    wire [ 32*7-1:0] trc_info;
    wire [QPN_W-1:0] trc_miss_qpn;
    wire [     31:0] trc_miss_addr = rd_req_addr[`OMR_DMA_RD_CTX*AW+:32];

    // Context line of a fill: both the address and the base are 128-byte aligned
    assign trc_miss_qpn = trc_miss_addr[7+:QPN_W] - cfg_ctx_base[7+:QPN_W];
    assign trc_valid = {
        rd_req_valid[`OMR_DMA_RD_CTX] && rd_req_ready[`OMR_DMA_RD_CTX],
        sched_valid && sched_ready,
        rxrsp_hdr_valid && rxrsp_hdr_ready,
        rxreq_hdr_valid && rxreq_hdr_ready,
        ackq_valid && ackq_ready,
        rdrsp_valid && rdrsp_ready,
        pkt_valid && pkt_ready
    };
    assign trc_qpn = {
        {TRC_QPN_PAD{1'b0}},
        trc_miss_qpn,
        {TRC_QPN_PAD{1'b0}},
        sched_qpn,
        {TRC_QPN_PAD{1'b0}},
        rxrsp_hdr_qpn,
        {TRC_QPN_PAD{1'b0}},
        rxreq_hdr_qpn,
        {TRC_QPN_PAD{1'b0}},
        ackq_qpn,
        {TRC_QPN_PAD{1'b0}},
        rdrsp_qpn,
        {TRC_QPN_PAD{1'b0}},
        pkt_qpn
    };
    assign trc_opcode = {
        8'd0,
        6'd0,
        sched_class,
        rxrsp_hdr_opcode,
        rxreq_hdr_opcode,
        `OMR_OP_ACK,
        rdrsp_opcode,
        pkt_opcode
    };
    assign trc_psn = {24'd0, 24'd0, rxrsp_hdr_psn, rxreq_hdr_psn, ackq_psn, rdrsp_psn, pkt_psn};
    assign trc_info = {
        trc_miss_addr[31:0],
        32'd0,  // scheduler hand-outs carry no producer index (read from the context)
        rxrsp_hdr_synd,
        rxrsp_hdr_msn,
        {(32 - `OMR_PKT_LEN_W) {1'b0}},
        rxreq_hdr_payload_len,
        ackq_synd,
        ackq_msn,
        {(32 - `OMR_PKT_LEN_W) {1'b0}},
        rdrsp_payload_len,
        {(32 - `OMR_PKT_LEN_W) {1'b0}},
        pkt_payload_len
    };

    omr_trace #(
        .DEPTH(TRACE_DEPTH)
    ) u_trace (
        .clk       (core_clk),
        .rst       (core_rst),
        .wr_en     (trc_wr_en),
        .wr_addr   (trc_wr_addr),
        .wr_data   (trc_wr_data),
        .wr_be     (trc_wr_be),
        .rd_en     (trc_rd_en),
        .rd_addr   (trc_rd_addr),
        .rd_data   (trc_rd_data),
        .src_valid (trc_valid),
        .src_qpn   (trc_qpn),
        .src_opcode(trc_opcode),
        .src_psn   (trc_psn),
        .src_info  (trc_info)
    );

endmodule

`default_nettype wire
