// omr_regfile: register file of Omaha-RNIC: the AXI4-Lite subordinate with the register map of
// Registers (SystemRDL source omr_regs.rdl), the doorbell pages, QP and CQ setup, the
// cfg_* configuration of every unit, and the 64 event counters.
// Structure: AXI4-Lite front end (omr_regfile_axil), address decode here, and the targets: global
// registers (omr_regfile_bank), QP command engine with the context client port and qpcfg
// (omr_regfile_qp_cmd), CQ setup with cqcmd/cqrsp (omr_regfile_cq_cmd), doorbell decoder with
// the db stream (omr_regfile_db), counters (omr_counters), the event queue ring registers
// (omr_regfile_aeq); the trace page (TRACE_*, 0x1000 to 0x104C) is passed through the m_trc_*
// port to the trace buffer in omr_top. An SQ doorbell also writes its producer index into
// context word 11 (posted field write on the context client port) before it is released to the
// scheduler.
// Writes: performed in the cycle the addressed target can take them; a doorbell or command
// target that cannot (doorbell FIFO full, context request or command busy, a counter snapshot
// while the previous one is being swept) holds the write and its response. Unmapped addresses
// answer SLVERR (reads return 0).
// Latency: write, AW and W accepted to BVALID 2 cycles when not held; read, AR accepted to RVALID
// 3 cycles when not held (a counter shadow read is held while its row takes a snapshot).
// evt[7:0] (registered pulses): 0 SQ doorbell, 1 RQ doorbell, 2 cycle with a write held,
// 3 QP write command, 4 QP read command, 5 SLVERR response, 6 counter snapshot, 7 CQ command or
// CQ consumer-index doorbell.
`default_nettype none
`include "omr_defs.vh"

module omr_regfile #(
    parameter CONFIG    = `OMR_CFG_ENCLOSURE_100G,
    parameter NUM_QP    = `OMR_CFG_SEL(CONFIG, 16384, 64),
    parameter QPN_W     = `OMR_CFG_SEL(CONFIG, 14, 6),
    parameter NUM_CQ    = `OMR_CFG_SEL(CONFIG, 1024, 16),
    parameter CQN_W     = `OMR_CFG_SEL(CONFIG, 10, 4),
    parameter NUM_INIT  = 8,
    // Reset value of RETX_TICK (core_clk cycles per timer-wheel tick)
    parameter RETX_TICK = 1024
) (
    // Clock and reset
    input  wire                        clk,
    input  wire                        rst,
    // AXI4-Lite subordinate: write address, write data, write response
    input  wire [`OMR_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                 2:0] s_axil_awprot,
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [`OMR_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    output wire [                 1:0] s_axil_bresp,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    // AXI4-Lite subordinate: read address, read data
    input  wire [`OMR_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                 2:0] s_axil_arprot,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    output wire [`OMR_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,
    // Doorbell stream to the scheduler
    output wire                        m_db_valid,
    input  wire                        m_db_ready,
    output wire [           QPN_W-1:0] m_db_qpn,
    output wire [  `OMR_SEG_IDX_W-1:0] m_db_sq_pi,
    // QP notice to the scheduler (and its observers): qpn, class and state of word 0 written
    output wire                        m_qpcfg_valid,
    input  wire                        m_qpcfg_ready,
    output wire [           QPN_W-1:0] m_qpcfg_qpn,
    output wire [    `OMR_CLASS_W-1:0] m_qpcfg_class,
    output wire [      `OMR_QPS_W-1:0] m_qpcfg_state,
    // Context cache client port (QP commands, RQ doorbells)
    output wire                        m_ctx_req_valid,
    input  wire                        m_ctx_req_ready,
    output wire [           QPN_W-1:0] m_ctx_req_qpn,
    output wire                        m_ctx_req_write,
    output wire [   `OMR_CTX_OP_W-1:0] m_ctx_req_op,
    output wire [  `OMR_CTX_WORDS-1:0] m_ctx_req_wmask,
    output wire [      `OMR_CTX_W-1:0] m_ctx_req_wdata,
    output wire [  `OMR_CTX_TAG_W-1:0] m_ctx_req_tag,
    input  wire                        s_ctx_rsp_valid,
    output wire                        s_ctx_rsp_ready,
    input  wire [  `OMR_CTX_TAG_W-1:0] s_ctx_rsp_tag,
    input  wire [      `OMR_CTX_W-1:0] s_ctx_rsp_data,
    // CQ commands to the completion unit and its answers
    output wire                        m_cqcmd_valid,
    input  wire                        m_cqcmd_ready,
    output wire [                 1:0] m_cqcmd_op,
    output wire [           CQN_W-1:0] m_cqcmd_cqn,
    output wire [     `OMR_ADDR_W-1:0] m_cqcmd_base,
    output wire [                 3:0] m_cqcmd_log_size,
    output wire [                 2:0] m_cqcmd_vector,
    output wire                        m_cqcmd_irq_en,
    output wire [   `OMR_CQ_IDX_W-1:0] m_cqcmd_ci,
    input  wire                        s_cqrsp_valid,
    output wire                        s_cqrsp_ready,
    input  wire [   `OMR_CQ_IDX_W-1:0] s_cqrsp_pi,
    input  wire [   `OMR_CQ_IDX_W-1:0] s_cqrsp_ci,
    input  wire                        s_cqrsp_enabled,
    input  wire                        s_cqrsp_overflow,
    input  wire                        s_cqrsp_irq_en,
    input  wire [                 3:0] s_cqrsp_log_size,
    input  wire [                 2:0] s_cqrsp_vector,
    // Configuration of the units
    output wire                        cfg_enable,
    output wire [      `OMR_MAC_W-1:0] cfg_src_mac,
    output wire [       `OMR_IP_W-1:0] cfg_src_ip,
    output wire [ `OMR_UDP_PORT_W-1:0] cfg_udp_port,
    output wire [     `OMR_ADDR_W-1:0] cfg_ctx_base,
    output wire [                63:0] cfg_sched_quantum,
    output wire                        cfg_sched_freeze,
    output wire                        cfg_sched_step,
    output wire [                 3:0] cfg_desc_refill_thresh,
    output wire [                15:0] cfg_rate_tick,
    output wire [                 7:0] cfg_ack_req_interval,
    output wire [                 7:0] cfg_ack_coalesce_count,
    output wire [                15:0] cfg_ack_coalesce_timer,
    output wire [                15:0] cfg_psn_window,
    output wire [                15:0] cfg_seg_limit,
    output wire [                15:0] cfg_retx_tick,
    output wire [  `OMR_NUM_IRQ*8-1:0] cfg_irq_mod_count,
    output wire [ `OMR_NUM_IRQ*16-1:0] cfg_irq_mod_timer,
    output wire [                15:0] cfg_irq_mod_tick,
    // Configuration of the completion unit's interrupt, event queue and error status
    output wire [    `OMR_NUM_IRQ-1:0] cfg_irq_enable,
    output wire [    `OMR_NUM_IRQ-1:0] cfg_irq_clear,
    output wire                        cfg_aeq_pop,
    output wire                        cfg_aeq_clear_lost,
    output wire [                 2:0] cfg_cq_err_clear,
    output wire                        cfg_aeq_en,
    output wire [     `OMR_ADDR_W-1:5] cfg_aeq_base,
    output wire [                 3:0] cfg_aeq_log_size,
    output wire [                 2:0] cfg_aeq_vector,
    output wire [   `OMR_CQ_IDX_W-1:0] cfg_aeq_ci,
    output wire                        cfg_aeq_reset,
    // Status inputs
    input  wire [        NUM_INIT-1:0] sts_init_done,
    input  wire [    `OMR_NUM_IRQ-1:0] sts_irq_status,
    input  wire                        sts_aeq_valid,
    input  wire [                31:0] sts_aeq_data,
    input  wire [                 5:0] sts_aeq_count,
    input  wire                        sts_aeq_lost,
    input  wire [   `OMR_CQ_IDX_W-1:0] sts_aeq_pi,
    input  wire                        sts_aeq_ovf,
    input  wire                        sts_aeq_wr_err,
    input  wire [                 2:0] sts_cq_err,
    input  wire [      `OMR_CQN_W-1:0] sts_cq_err_cqn,
    input  wire [                31:0] sts_drop_count,
    input  wire [  `OMR_RX_DROP_W-1:0] sts_last_drop_reason,
    input  wire [`OMR_QPN_FIELD_W-1:0] sts_last_drop_qpn,
    // Trace buffer registers (page 0x1000, offsets 0x000 to 0x04C): accesses passed through
    output wire                        m_trc_wr_en,
    output wire [                11:0] m_trc_wr_addr,
    output wire [`OMR_AXIL_DATA_W-1:0] m_trc_wr_data,
    output wire [                23:0] m_trc_wr_be,
    output wire                        m_trc_rd_en,
    output wire [                11:0] m_trc_rd_addr,
    input  wire [`OMR_AXIL_DATA_W-1:0] s_trc_rd_data,
    // Counter events of every unit, and this unit's own
    input  wire [ `OMR_NUM_EVENTS-1:0] events,
    output wire [ `OMR_EVT_UNIT_W-1:0] evt
);

    localparam AW = `OMR_AXIL_ADDR_W;
    localparam DW = `OMR_AXIL_DATA_W;
    // Address regions
    localparam [AW-13:0] REG_PAGE = 0;  // registers: 0x0000_0000 to 0x0000_0FFF
    localparam [AW-13:0] TRC_PAGE = 1;  // trace buffer: 0x0000_1000 to 0x0000_104C
    localparam [11:0] TRC_END = 12'h050;
    localparam [5:0] DB_REGION = 6'd1;  // doorbell pages: 0x0400_0000 + qpn * 0x1000
    localparam [11:0] DB_SQ_OFF = 12'h000;
    localparam [11:0] DB_RQ_OFF = 12'h008;
    // Targets
    localparam [3:0] T_NONE = 4'd0;  // unmapped
    localparam [3:0] T_BANK = 4'd1;
    localparam [3:0] T_QP = 4'd2;
    localparam [3:0] T_CQ = 4'd3;
    localparam [3:0] T_CNT = 4'd4;
    localparam [3:0] T_SQ_DB = 4'd5;
    localparam [3:0] T_RQ_DB = 4'd6;
    localparam [3:0] T_AEQ = 4'd7;
    localparam [3:0] T_TRC = 4'd8;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((CONFIG != `OMR_CFG_ENCLOSURE_100G) && (CONFIG != `OMR_CFG_BOOT_25G)) begin : g_bad_cfg
            omr_param_error_regfile_config u_error ();
        end
        if ((QPN_W < 1) || (QPN_W > 14) || (NUM_QP != (1 << QPN_W))) begin : g_bad_qp
            omr_param_error_regfile_num_qp u_error ();
        end
        if ((CQN_W < 1) || (CQN_W > `OMR_CQN_W) || (NUM_CQ != (1 << CQN_W))) begin : g_bad_cq
            omr_param_error_regfile_num_cq u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Address decode (register offsets of Registers, Map)
    // ---------------------------------------------------------------------------------------------
    function [3:0] decode;
        input [AW-1:0] addr;
        reg [11:0] off;
        reg        bank_hit;
        begin
            off = {addr[11:2], 2'b00};
            case (off)
                12'h000, 12'h004, 12'h008, 12'h010, 12'h014, 12'h018, 12'h020, 12'h024, 12'h028,
                12'h02C, 12'h030, 12'h034, 12'h040, 12'h044, 12'h048, 12'h04C, 12'h050, 12'h054,
                12'h058, 12'h05C, 12'h060, 12'h064, 12'h300, 12'h304, 12'h400, 12'h404, 12'h408,
                12'h410, 12'h414, 12'h308, 12'h068:
                bank_hit = 1'b1;
                default: bank_hit = (off[11:5] == 7'h19);  // IRQ_MOD, 0x320 to 0x33C
            endcase
            decode = T_NONE;
            if (addr[AW-1:12] == REG_PAGE) begin
                if (bank_hit) begin
                    decode = T_BANK;
                end else if ((off[11:5] == 7'h21) && (off[4:2] <= 3'd4)) begin
                    decode = T_AEQ;  // AEQ_BASE_LO to AEQ_PI, 0x420 to 0x430
                end else if ((off == 12'h100) || (off == 12'h104) || (off[11:7] == 5'h03)) begin
                    decode = T_QP;
                end else if ((off[11:6] == 6'h08) && (off[5:2] <= 4'd8)) begin
                    decode = T_CQ;
                end else if ((off[11:8] == 4'h8) || (off == 12'h900) || (off[11:9] == 3'h5)) begin
                    decode = T_CNT;
                end
            end else if ((addr[AW-1:12] == TRC_PAGE) && (off < TRC_END)) begin
                decode = T_TRC;
            end else if ((addr[AW-1:26] == DB_REGION) && ({18'd0, addr[25:12]} < NUM_QP)) begin
                if (addr[11:0] == DB_SQ_OFF) begin
                    decode = T_SQ_DB;
                end else if (addr[11:0] == DB_RQ_OFF) begin
                    decode = T_RQ_DB;
                end
            end
        end
    endfunction

    // ---------------------------------------------------------------------------------------------
    // AXI4-Lite front end
    // ---------------------------------------------------------------------------------------------
    wire          wr_valid;
    wire          wr_ready;
    wire          wr_err;
    wire [AW-1:0] wr_addr;
    wire [DW-1:0] wr_data;
    wire [   3:0] wr_strb;
    wire          rd_valid;
    wire          rd_ready;
    wire [AW-1:0] rd_addr;
    wire          rd_rsp_valid;
    wire [DW-1:0] rd_rsp_data;
    wire          rd_rsp_err;

    omr_regfile_axil u_axil (
        .clk           (clk),
        .rst           (rst),
        .s_axil_awaddr (s_axil_awaddr),
        .s_axil_awprot (s_axil_awprot),
        .s_axil_awvalid(s_axil_awvalid),
        .s_axil_awready(s_axil_awready),
        .s_axil_wdata  (s_axil_wdata),
        .s_axil_wstrb  (s_axil_wstrb),
        .s_axil_wvalid (s_axil_wvalid),
        .s_axil_wready (s_axil_wready),
        .s_axil_bresp  (s_axil_bresp),
        .s_axil_bvalid (s_axil_bvalid),
        .s_axil_bready (s_axil_bready),
        .s_axil_araddr (s_axil_araddr),
        .s_axil_arprot (s_axil_arprot),
        .s_axil_arvalid(s_axil_arvalid),
        .s_axil_arready(s_axil_arready),
        .s_axil_rdata  (s_axil_rdata),
        .s_axil_rresp  (s_axil_rresp),
        .s_axil_rvalid (s_axil_rvalid),
        .s_axil_rready (s_axil_rready),
        .m_wr_valid    (wr_valid),
        .m_wr_ready    (wr_ready),
        .m_wr_err      (wr_err),
        .m_wr_addr     (wr_addr),
        .m_wr_data     (wr_data),
        .m_wr_strb     (wr_strb),
        .m_rd_valid    (rd_valid),
        .m_rd_ready    (rd_ready),
        .m_rd_addr     (rd_addr),
        .s_rd_valid    (rd_rsp_valid),
        .s_rd_data     (rd_rsp_data),
        .s_rd_err      (rd_rsp_err)
    );

    // ---------------------------------------------------------------------------------------------
    // Write routing: a write is performed when its target does not hold it
    // ---------------------------------------------------------------------------------------------
    wire [   3:0] wr_tgt = decode(wr_addr);
    wire          wr_any_strb = (wr_strb != 4'd0);
    wire [  11:0] wr_off = {wr_addr[11:2], 2'b00};
    wire [DW-1:0] wr_be = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
    wire          qp_hold;
    wire          cq_hold;
    wire          sq_hold;
    wire          rq_hold;
    wire          cnt_hold;
    wire          sq_ctx_hold = rq_hold;
    reg           hold;

    always @* begin
        case (wr_tgt)
            T_QP:    hold = qp_hold;
            T_CQ:    hold = cq_hold;
            T_SQ_DB: hold = sq_hold || sq_ctx_hold;
            T_RQ_DB: hold = rq_hold;
            T_CNT:   hold = cnt_hold;
            default: hold = 1'b0;
        endcase
    end

    wire wr_perform = wr_valid && wr_any_strb && !hold;
    wire we_bank = wr_perform && (wr_tgt == T_BANK);
    wire we_qp = wr_perform && (wr_tgt == T_QP);
    wire we_cq = wr_perform && (wr_tgt == T_CQ);
    wire we_cnt = wr_perform && (wr_tgt == T_CNT);
    wire we_sq_db = wr_perform && (wr_tgt == T_SQ_DB);
    wire we_rq_db = wr_perform && (wr_tgt == T_RQ_DB);
    wire we_aeq = wr_perform && (wr_tgt == T_AEQ);
    wire we_trc = wr_perform && (wr_tgt == T_TRC);

    assign wr_ready = !(wr_any_strb && hold);
    assign wr_err   = (wr_tgt == T_NONE);

    // ---------------------------------------------------------------------------------------------
    // Read routing: every target registers its read data in the cycle of the request; the target
    // is selected one cycle later
    // ---------------------------------------------------------------------------------------------
    wire [3:0] rd_tgt = decode(rd_addr);
    wire       cnt_rd_hold;
    // A counter shadow read waits while its row takes the last snapshot (omr_counters)
    assign rd_ready = !((rd_tgt == T_CNT) && cnt_rd_hold);
    wire          rd_perform = rd_valid && rd_ready;
    wire [  11:0] rd_off = {rd_addr[11:2], 2'b00};
    reg           rd_stage_valid_reg;
    reg  [   3:0] rd_stage_tgt_reg;
    wire [DW-1:0] bank_rd_data;
    wire [DW-1:0] qp_rd_data;
    wire [DW-1:0] cq_rd_data;
    wire [DW-1:0] cnt_rd_data;
    wire [DW-1:0] aeq_rd_data;
    reg  [DW-1:0] rd_mux;

    always @(posedge clk) begin
        if (rst) begin
            rd_stage_valid_reg <= 1'b0;
        end else begin
            rd_stage_valid_reg <= rd_perform;
        end
    end

    always @(posedge clk) begin
        if (rd_perform) begin
            rd_stage_tgt_reg <= rd_tgt;
        end
    end

    always @* begin
        case (rd_stage_tgt_reg)
            T_BANK:  rd_mux = bank_rd_data;
            T_QP:    rd_mux = qp_rd_data;
            T_CQ:    rd_mux = cq_rd_data;
            T_CNT:   rd_mux = cnt_rd_data;
            T_AEQ:   rd_mux = aeq_rd_data;
            T_TRC:   rd_mux = s_trc_rd_data;
            default: rd_mux = {DW{1'b0}};
        endcase
    end

    assign rd_rsp_valid = rd_stage_valid_reg;
    assign rd_rsp_data  = rd_mux;
    assign rd_rsp_err   = (rd_stage_tgt_reg == T_NONE);

    // ---------------------------------------------------------------------------------------------
    // Targets
    // ---------------------------------------------------------------------------------------------
    wire                      qp_busy;
    wire                      cq_busy;
    wire                      evt_qp_write;
    wire                      evt_qp_read;
    wire                      evt_rq_db;
    wire                      evt_cq_cmd;
    wire                      evt_snapshot;
    wire                      rq_en;
    wire [         QPN_W-1:0] rq_qpn;
    wire [`OMR_SEG_IDX_W-1:0] rq_pi;
    wire                      sq_en;
    wire                      sq_ctx_pend;

    omr_regfile_bank #(
        .CONFIG  (CONFIG),
        .QPN_W   (QPN_W),
        .CQN_W   (CQN_W),
        .NUM_INIT(NUM_INIT),
        .RETX_TICK(RETX_TICK)
    ) u_bank (
        .clk                   (clk),
        .rst                   (rst),
        .wr_en                 (we_bank),
        .wr_addr               (wr_off),
        .wr_data               (wr_data),
        .wr_be                 (wr_be),
        .rd_en                 (rd_perform),
        .rd_addr               (rd_off),
        .rd_data               (bank_rd_data),
        .sts_init_done         (sts_init_done),
        .qp_cmd_busy           (qp_busy),
        .cq_cmd_busy           (cq_busy),
        .sts_irq_status        (sts_irq_status),
        .sts_aeq_valid         (sts_aeq_valid),
        .sts_aeq_data          (sts_aeq_data),
        .sts_aeq_count         (sts_aeq_count),
        .sts_aeq_lost          (sts_aeq_lost),
        .sts_drop_count        (sts_drop_count),
        .sts_last_drop_reason  (sts_last_drop_reason),
        .sts_last_drop_qpn     (sts_last_drop_qpn),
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
        .cfg_irq_enable        (cfg_irq_enable),
        .cfg_irq_clear         (cfg_irq_clear),
        .cfg_irq_mod_count     (cfg_irq_mod_count),
        .cfg_irq_mod_timer     (cfg_irq_mod_timer),
        .cfg_irq_mod_tick      (cfg_irq_mod_tick),
        .cfg_aeq_pop           (cfg_aeq_pop),
        .cfg_aeq_clear_lost    (cfg_aeq_clear_lost)
    );

    omr_regfile_aeq u_aeq (
        .clk             (clk),
        .rst             (rst),
        .wr_en           (we_aeq),
        .wr_addr         (wr_off),
        .wr_data         (wr_data),
        .wr_be           (wr_be),
        .rd_en           (rd_valid),
        .rd_addr         (rd_off),
        .rd_data         (aeq_rd_data),
        .sts_aeq_pi      (sts_aeq_pi),
        .sts_aeq_ovf     (sts_aeq_ovf),
        .sts_aeq_wr_err  (sts_aeq_wr_err),
        .cfg_aeq_en      (cfg_aeq_en),
        .cfg_aeq_base    (cfg_aeq_base),
        .cfg_aeq_log_size(cfg_aeq_log_size),
        .cfg_aeq_vector  (cfg_aeq_vector),
        .cfg_aeq_ci      (cfg_aeq_ci),
        .cfg_aeq_reset   (cfg_aeq_reset)
    );

    omr_regfile_db #(
        .QPN_W(QPN_W)
    ) u_db (
        .clk        (clk),
        .rst        (rst),
        .sq_db_en   (we_sq_db),
        .rq_db_en   (we_rq_db),
        .db_qpn     (wr_addr[12+:QPN_W]),
        .db_pi      (wr_data[`OMR_SEG_IDX_W-1:0]),
        .sq_hold    (sq_hold),
        .sq_ctx_pend(sq_ctx_pend),
        .sq_en      (sq_en),
        .rq_en      (rq_en),
        .rq_qpn     (rq_qpn),
        .rq_pi      (rq_pi),
        .m_db_valid (m_db_valid),
        .m_db_ready (m_db_ready),
        .m_db_qpn   (m_db_qpn),
        .m_db_sq_pi (m_db_sq_pi)
    );

    omr_regfile_qp_cmd #(
        .NUM_QP(NUM_QP),
        .QPN_W (QPN_W)
    ) u_qp_cmd (
        .clk            (clk),
        .rst            (rst),
        .wr_en          (we_qp),
        .wr_addr        (wr_off),
        .wr_data        (wr_data),
        .wr_be          (wr_be),
        .wr_hold        (qp_hold),
        .rd_en          (rd_perform),
        .rd_addr        (rd_off),
        .rd_data        (qp_rd_data),
        .rq_db_en       (rq_en),
        .sq_db_en       (sq_en),
        .rq_db_qpn      (rq_qpn),
        .rq_db_pi       (rq_pi),
        .rq_hold        (rq_hold),
        .sq_ctx_pend    (sq_ctx_pend),
        .busy           (qp_busy),
        .evt_qp_write   (evt_qp_write),
        .evt_qp_read    (evt_qp_read),
        .evt_rq_db      (evt_rq_db),
        .m_ctx_req_valid(m_ctx_req_valid),
        .m_ctx_req_ready(m_ctx_req_ready),
        .m_ctx_req_qpn  (m_ctx_req_qpn),
        .m_ctx_req_write(m_ctx_req_write),
        .m_ctx_req_op   (m_ctx_req_op),
        .m_ctx_req_wmask(m_ctx_req_wmask),
        .m_ctx_req_wdata(m_ctx_req_wdata),
        .m_ctx_req_tag  (m_ctx_req_tag),
        .s_ctx_rsp_valid(s_ctx_rsp_valid),
        .s_ctx_rsp_ready(s_ctx_rsp_ready),
        .s_ctx_rsp_tag  (s_ctx_rsp_tag),
        .s_ctx_rsp_data (s_ctx_rsp_data),
        .m_qpcfg_valid  (m_qpcfg_valid),
        .m_qpcfg_ready  (m_qpcfg_ready),
        .m_qpcfg_qpn    (m_qpcfg_qpn),
        .m_qpcfg_class  (m_qpcfg_class),
        .m_qpcfg_state  (m_qpcfg_state)
    );

    omr_regfile_cq_cmd #(
        .NUM_CQ(NUM_CQ),
        .CQN_W (CQN_W)
    ) u_cq_cmd (
        .clk             (clk),
        .rst             (rst),
        .wr_en           (we_cq),
        .wr_addr         (wr_off),
        .wr_data         (wr_data),
        .wr_be           (wr_be),
        .wr_hold         (cq_hold),
        .rd_en           (rd_perform),
        .rd_addr         (rd_off),
        .rd_data         (cq_rd_data),
        .busy            (cq_busy),
        .evt_cq_cmd      (evt_cq_cmd),
        .sts_cq_err      (sts_cq_err),
        .sts_cq_err_cqn  (sts_cq_err_cqn),
        .cfg_cq_err_clear(cfg_cq_err_clear),
        .m_cqcmd_valid   (m_cqcmd_valid),
        .m_cqcmd_ready   (m_cqcmd_ready),
        .m_cqcmd_op      (m_cqcmd_op),
        .m_cqcmd_cqn     (m_cqcmd_cqn),
        .m_cqcmd_base    (m_cqcmd_base),
        .m_cqcmd_log_size(m_cqcmd_log_size),
        .m_cqcmd_vector  (m_cqcmd_vector),
        .m_cqcmd_irq_en  (m_cqcmd_irq_en),
        .m_cqcmd_ci      (m_cqcmd_ci),
        .s_cqrsp_valid   (s_cqrsp_valid),
        .s_cqrsp_ready   (s_cqrsp_ready),
        .s_cqrsp_pi      (s_cqrsp_pi),
        .s_cqrsp_ci      (s_cqrsp_ci),
        .s_cqrsp_enabled (s_cqrsp_enabled),
        .s_cqrsp_overflow(s_cqrsp_overflow),
        .s_cqrsp_irq_en  (s_cqrsp_irq_en),
        .s_cqrsp_log_size(s_cqrsp_log_size),
        .s_cqrsp_vector  (s_cqrsp_vector)
    );

    omr_counters #(
        .NUM_COUNTERS(64),
        .NUM_EVENTS  (`OMR_NUM_EVENTS),
        .CNT_W       (48)
    ) u_counters (
        .clk         (clk),
        .rst         (rst),
        .events      (events),
        .wr_en       (we_cnt),
        .wr_addr     (wr_off),
        .wr_data     (wr_data),
        .wr_be       (wr_be),
        .wr_hold     (cnt_hold),
        .rd_en       (rd_perform),
        .rd_hold     (cnt_rd_hold),
        .rd_addr     (rd_off),
        .rd_data     (cnt_rd_data),
        .evt_snapshot(evt_snapshot)
    );

    // Trace buffer (omr_trace in omr_top): its read data is registered there in the request cycle
    assign m_trc_wr_en   = we_trc;
    assign m_trc_wr_addr = wr_off;
    assign m_trc_wr_data = wr_data;
    assign m_trc_wr_be   = wr_be[23:0];
    assign m_trc_rd_en   = rd_perform && (rd_tgt == T_TRC);
    assign m_trc_rd_addr = rd_off;

    // ---------------------------------------------------------------------------------------------
    // Events (registered)
    // ---------------------------------------------------------------------------------------------
    reg [`OMR_EVT_UNIT_W-1:0] evt_reg;
    wire [`OMR_EVT_UNIT_W-1:0] evt_next;
    wire slverr = (wr_valid && wr_ready && wr_err) || (rd_perform && (rd_tgt == T_NONE));

    assign evt_next = {
        evt_cq_cmd,
        evt_snapshot,
        slverr,
        evt_qp_read,
        evt_qp_write,
        wr_valid && !wr_ready,
        evt_rq_db,
        we_sq_db
    };

    always @(posedge clk) begin
        if (rst) begin
            evt_reg <= {`OMR_EVT_UNIT_W{1'b0}};
        end else begin
            evt_reg <= evt_next;
        end
    end

    assign evt = evt_reg;

endmodule

`default_nettype wire
