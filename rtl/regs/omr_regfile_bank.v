// omr_regfile_bank: global registers of the register file: identification, control and status,
// network identity, context base, scheduler/descriptor/segmenter/responder configuration,
// interrupt enable/status/moderation, asynchronous event queue access and the RX parser's drop
// record (kept by the RX parser, read here).
// Drives the cfg_* level inputs of the units (single-cycle pulses for step, interrupt clear and
// event-queue pop) from storage registers.
// Write: wr_en performs a write of wr_data under the byte mask wr_be (all ones for command
// fields) at offset wr_addr; register outputs change the cycle after.
// Read: rd_en at rd_addr gives rd_data one cycle later (registered; 0 for offsets not here).
// The enclosing register file decodes which offsets belong here.
`default_nettype none
`include "omr_defs.vh"

module omr_regfile_bank #(
    parameter CONFIG    = `OMR_CFG_ENCLOSURE_100G,
    parameter QPN_W     = 14,
    parameter CQN_W     = 10,
    parameter NUM_INIT  = 8,
    // Reset value of RETX_TICK (omr_top's RETX_TICK parameter)
    parameter RETX_TICK = 1024
) (
    // Clock and reset
    input  wire                        clk,
    input  wire                        rst,
    // Register access
    input  wire                        wr_en,
    input  wire [                11:0] wr_addr,
    input  wire [`OMR_AXIL_DATA_W-1:0] wr_data,
    input  wire [`OMR_AXIL_DATA_W-1:0] wr_be,
    input  wire                        rd_en,
    input  wire [                11:0] rd_addr,
    output wire [`OMR_AXIL_DATA_W-1:0] rd_data,
    // Status inputs
    input  wire [        NUM_INIT-1:0] sts_init_done,
    input  wire                        qp_cmd_busy,
    input  wire                        cq_cmd_busy,
    input  wire [    `OMR_NUM_IRQ-1:0] sts_irq_status,
    input  wire                        sts_aeq_valid,
    input  wire [                31:0] sts_aeq_data,
    input  wire [                 5:0] sts_aeq_count,
    input  wire                        sts_aeq_lost,
    input  wire [  `OMR_RX_DROP_W-1:0] sts_last_drop_reason,
    input  wire [`OMR_QPN_FIELD_W-1:0] sts_last_drop_qpn,
    input  wire [                31:0] sts_drop_count,
    // Configuration outputs to the units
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
    output wire [    `OMR_NUM_IRQ-1:0] cfg_irq_enable,
    output wire [    `OMR_NUM_IRQ-1:0] cfg_irq_clear,
    output wire [  `OMR_NUM_IRQ*8-1:0] cfg_irq_mod_count,
    output wire [ `OMR_NUM_IRQ*16-1:0] cfg_irq_mod_timer,
    output wire [                15:0] cfg_irq_mod_tick,
    output wire                        cfg_aeq_pop,
    output wire                        cfg_aeq_clear_lost
);

    localparam NIRQ = `OMR_NUM_IRQ;

    // Register offsets (Registers, Map)
    localparam [11:0] A_ID = 12'h000;
    localparam [11:0] A_VERSION = 12'h004;
    localparam [11:0] A_CONFIG = 12'h008;
    localparam [11:0] A_CTRL = 12'h010;
    localparam [11:0] A_STATUS = 12'h014;
    localparam [11:0] A_SCRATCH = 12'h018;
    localparam [11:0] A_SRC_MAC_LO = 12'h020;
    localparam [11:0] A_SRC_MAC_HI = 12'h024;
    localparam [11:0] A_SRC_IP = 12'h028;
    localparam [11:0] A_UDP_PORT = 12'h02C;
    localparam [11:0] A_CTX_BASE_LO = 12'h030;
    localparam [11:0] A_CTX_BASE_HI = 12'h034;
    localparam [11:0] A_SCHED_QUANTUM = 12'h040;  // four registers, stride 4
    localparam [11:0] A_SCHED_CTRL = 12'h050;
    localparam [11:0] A_DESC_REFILL = 12'h054;
    localparam [11:0] A_RATE_TICK = 12'h058;
    localparam [11:0] A_ACK_REQ_INTERVAL = 12'h05C;
    localparam [11:0] A_ACK_COALESCE = 12'h060;
    localparam [11:0] A_SEND_WINDOW = 12'h064;
    localparam [11:0] A_RETX_TICK = 12'h068;
    localparam [11:0] A_IRQ_STATUS = 12'h300;
    localparam [11:0] A_IRQ_ENABLE = 12'h304;
    localparam [11:0] A_IRQ_MOD_TICK = 12'h308;
    localparam [11:0] A_IRQ_MOD = 12'h320;  // eight registers, stride 4
    localparam [11:0] A_AEQ_DATA = 12'h400;
    localparam [11:0] A_AEQ_STATUS = 12'h404;
    localparam [11:0] A_AEQ_CTRL = 12'h408;
    localparam [11:0] A_RX_DROP_LAST = 12'h410;
    localparam [11:0] A_RX_DROP_TOTAL = 12'h414;

    // Fixed values and reset values
    localparam [31:0] ID_VALUE = 32'h4F4D_5243;
    localparam [31:0] VERSION_VALUE = 32'h0001_0000;
    localparam [15:0] UDP_PORT_RESET = `OMR_UDP_DPORT_RESET;
    localparam [15:0] QUANTUM_RESET = 16'd16;
    localparam [3:0] DESC_REFILL_RESET = 4'd4;
    localparam [7:0] ACK_COUNT_RESET = 8'd16;
    localparam [15:0] ACK_TIMER_RESET = 16'd512;
    localparam [15:0] PSN_WINDOW_RESET = 16'd256;
    localparam [15:0] SEG_LIMIT_RESET = 16'd128;
    localparam [7:0] IRQ_COUNT_RESET = 8'd1;
    localparam [15:0] IRQ_TICK_RESET = 16'd1;
    localparam [15:0] RETX_TICK_RESET = RETX_TICK[15:0];

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((QPN_W < 1) || (QPN_W > 14)) begin : g_bad_qpn_w
            omr_param_error_regfile_bank_qpn_w u_error ();
        end
        if ((CQN_W < 1) || (CQN_W > 16)) begin : g_bad_cqn_w
            omr_param_error_regfile_bank_cqn_w u_error ();
        end
        if ((NUM_INIT < 1) || (NUM_INIT > 8)) begin : g_bad_num_init
            omr_param_error_regfile_bank_num_init u_error ();
        end
    endgenerate


    // Write selects; storage fields take wr_data under the byte mask wr_be
    wire        we_ctrl = wr_en && (wr_addr == A_CTRL);
    wire        we_scratch = wr_en && (wr_addr == A_SCRATCH);
    wire        we_mac_lo = wr_en && (wr_addr == A_SRC_MAC_LO);
    wire        we_mac_hi = wr_en && (wr_addr == A_SRC_MAC_HI);
    wire        we_src_ip = wr_en && (wr_addr == A_SRC_IP);
    wire        we_udp_port = wr_en && (wr_addr == A_UDP_PORT);
    wire        we_base_lo = wr_en && (wr_addr == A_CTX_BASE_LO);
    wire        we_base_hi = wr_en && (wr_addr == A_CTX_BASE_HI);
    wire        we_quantum = wr_en && (wr_addr[11:4] == A_SCHED_QUANTUM[11:4]);
    wire        we_sched_ctrl = wr_en && (wr_addr == A_SCHED_CTRL);
    wire        we_refill = wr_en && (wr_addr == A_DESC_REFILL);
    wire        we_rate_tick = wr_en && (wr_addr == A_RATE_TICK);
    wire        we_ack_int = wr_en && (wr_addr == A_ACK_REQ_INTERVAL);
    wire        we_coalesce = wr_en && (wr_addr == A_ACK_COALESCE);
    wire        we_send_window = wr_en && (wr_addr == A_SEND_WINDOW);
    wire        we_retx_tick = wr_en && (wr_addr == A_RETX_TICK);
    wire        we_irq_status = wr_en && (wr_addr == A_IRQ_STATUS);
    wire        we_irq_enable = wr_en && (wr_addr == A_IRQ_ENABLE);
    wire        we_irq_mod = wr_en && (wr_addr[11:5] == A_IRQ_MOD[11:5]);
    wire        we_irq_tick = wr_en && (wr_addr == A_IRQ_MOD_TICK);
    wire        we_aeq_ctrl = wr_en && (wr_addr == A_AEQ_CTRL);

    // ---------------------------------------------------------------------------------------------
    // Storage registers: next state
    // ---------------------------------------------------------------------------------------------
    reg         enable_reg;
    reg         enable_next;
    reg  [31:0] scratch_reg;
    reg  [31:0] scratch_next;
    reg  [47:0] src_mac_reg;
    reg  [47:0] src_mac_next;
    reg  [31:0] src_ip_reg;
    reg  [31:0] src_ip_next;
    reg  [15:0] udp_port_reg;
    reg  [15:0] udp_port_next;
    reg  [47:7] ctx_base_reg;
    reg  [47:7] ctx_base_next;


    always @* begin
        enable_next   = enable_reg;
        scratch_next  = scratch_reg;
        src_mac_next  = src_mac_reg;
        src_ip_next   = src_ip_reg;
        udp_port_next = udp_port_reg;
        ctx_base_next = ctx_base_reg;
        if (we_ctrl) begin
            enable_next = (enable_reg & ~wr_be[0]) | (wr_data[0] & wr_be[0]);
        end
        if (we_scratch) begin
            scratch_next = (scratch_reg & ~wr_be) | (wr_data & wr_be);
        end
        if (we_mac_lo) begin
            src_mac_next[31:0] = (src_mac_reg[31:0] & ~wr_be) | (wr_data & wr_be);
        end
        if (we_mac_hi) begin
            src_mac_next[47:32] = (src_mac_reg[47:32] & ~wr_be[15:0]) |
                (wr_data[15:0] & wr_be[15:0]);
        end
        if (we_src_ip) begin
            src_ip_next = (src_ip_reg & ~wr_be) | (wr_data & wr_be);
        end
        if (we_udp_port) begin
            udp_port_next = (udp_port_reg & ~wr_be[15:0]) | (wr_data[15:0] & wr_be[15:0]);
        end
        if (we_base_lo) begin
            ctx_base_next[31:7] = (ctx_base_reg[31:7] & ~wr_be[31:7]) |
                (wr_data[31:7] & wr_be[31:7]);
        end
        if (we_base_hi) begin
            ctx_base_next[47:32] = (ctx_base_reg[47:32] & ~wr_be[15:0]) |
                (wr_data[15:0] & wr_be[15:0]);
        end
    end

    // Scheduler, descriptor cache, segmenter and responder configuration
    reg [63:0] quantum_reg;
    reg [63:0] quantum_next;
    reg        freeze_reg;
    reg        freeze_next;
    reg        step_reg;
    reg        step_next;
    reg [ 3:0] refill_reg;
    reg [ 3:0] refill_next;
    reg [15:0] rate_tick_reg;
    reg [15:0] rate_tick_next;
    reg [ 7:0] ack_int_reg;
    reg [ 7:0] ack_int_next;
    reg [ 7:0] ack_count_reg;
    reg [ 7:0] ack_count_next;
    reg [15:0] ack_timer_reg;
    reg [15:0] ack_timer_next;
    reg [15:0] psn_window_reg;
    reg [15:0] psn_window_next;
    reg [15:0] seg_limit_reg;
    reg [15:0] seg_limit_next;
    reg [15:0] retx_tick_reg;
    reg [15:0] retx_tick_next;


    always @* begin : p_quantum_next
        integer c;
        quantum_next = quantum_reg;
        for (c = 0; c < `OMR_NUM_CLASSES; c = c + 1) begin
            if (we_quantum && (wr_addr[3:2] == c[1:0])) begin
                quantum_next[16*c+:16] = (quantum_reg[16*c+:16] & ~wr_be[15:0]) |
                    (wr_data[15:0] & wr_be[15:0]);
            end
        end
    end

    always @* begin
        freeze_next     = freeze_reg;
        refill_next     = refill_reg;
        rate_tick_next  = rate_tick_reg;
        ack_int_next    = ack_int_reg;
        ack_count_next  = ack_count_reg;
        ack_timer_next  = ack_timer_reg;
        psn_window_next = psn_window_reg;
        seg_limit_next  = seg_limit_reg;
        retx_tick_next  = retx_tick_reg;
        if (we_sched_ctrl) begin
            freeze_next = (freeze_reg & ~wr_be[0]) | (wr_data[0] & wr_be[0]);
        end
        if (we_refill) begin
            refill_next = (refill_reg & ~wr_be[3:0]) | (wr_data[3:0] & wr_be[3:0]);
        end
        if (we_rate_tick) begin
            rate_tick_next = (rate_tick_reg & ~wr_be[15:0]) | (wr_data[15:0] & wr_be[15:0]);
        end
        if (we_ack_int) begin
            ack_int_next = (ack_int_reg & ~wr_be[7:0]) | (wr_data[7:0] & wr_be[7:0]);
        end
        if (we_coalesce) begin
            ack_count_next = (ack_count_reg & ~wr_be[7:0]) | (wr_data[7:0] & wr_be[7:0]);
            ack_timer_next = (ack_timer_reg & ~wr_be[31:16]) | (wr_data[31:16] & wr_be[31:16]);
        end
        if (we_send_window) begin
            psn_window_next = (psn_window_reg & ~wr_be[15:0]) | (wr_data[15:0] & wr_be[15:0]);
            seg_limit_next  = (seg_limit_reg & ~wr_be[31:16]) | (wr_data[31:16] & wr_be[31:16]);
        end
        if (we_retx_tick) begin
            retx_tick_next = (retx_tick_reg & ~wr_be[15:0]) | (wr_data[15:0] & wr_be[15:0]);
        end
    end

    // Command pulses act on the whole written word
    always @* begin
        step_next = we_sched_ctrl && wr_data[1];
    end

    // Interrupt enable, moderation, clear pulses, event queue control pulses
    reg [   NIRQ-1:0] irq_enable_reg;
    reg [   NIRQ-1:0] irq_enable_next;
    reg [ NIRQ*8-1:0] irq_count_reg;
    reg [ NIRQ*8-1:0] irq_count_next;
    reg [NIRQ*16-1:0] irq_timer_reg;
    reg [NIRQ*16-1:0] irq_timer_next;
    reg [       15:0] irq_tick_reg;
    reg [       15:0] irq_tick_next;
    reg [   NIRQ-1:0] irq_clear_reg;
    reg [   NIRQ-1:0] irq_clear_next;
    reg               aeq_pop_reg;
    reg               aeq_pop_next;
    reg               aeq_clear_lost_reg;
    reg               aeq_clear_lost_next;


    always @* begin : p_irq_next
        integer v;
        irq_enable_next = irq_enable_reg;
        irq_count_next  = irq_count_reg;
        irq_timer_next  = irq_timer_reg;
        irq_tick_next   = irq_tick_reg;
        if (we_irq_tick) begin
            irq_tick_next = (irq_tick_reg & ~wr_be[15:0]) | (wr_data[15:0] & wr_be[15:0]);
        end
        if (we_irq_enable) begin
            irq_enable_next = (irq_enable_reg & ~wr_be[NIRQ-1:0]) |
                (wr_data[NIRQ-1:0] & wr_be[NIRQ-1:0]);
        end
        for (v = 0; v < NIRQ; v = v + 1) begin
            if (we_irq_mod && (wr_addr[4:2] == v[2:0])) begin
                irq_count_next[8*v+:8] = (irq_count_reg[8*v+:8] & ~wr_be[7:0]) |
                    (wr_data[7:0] & wr_be[7:0]);
                irq_timer_next[16*v+:16] =
                    (irq_timer_reg[16*v+:16] & ~wr_be[31:16]) | (wr_data[31:16] & wr_be[31:16]);
            end
        end
    end

    always @* begin
        irq_clear_next      = we_irq_status ? wr_data[NIRQ-1:0] : {NIRQ{1'b0}};
        aeq_pop_next        = we_aeq_ctrl && wr_data[0];
        aeq_clear_lost_next = we_aeq_ctrl && wr_data[1];
    end

    // ---------------------------------------------------------------------------------------------
    // Registers
    // ---------------------------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst) begin
            enable_reg         <= 1'b0;
            scratch_reg        <= 32'd0;
            src_mac_reg        <= 48'd0;
            src_ip_reg         <= 32'd0;
            udp_port_reg       <= UDP_PORT_RESET;
            ctx_base_reg       <= 41'd0;
            quantum_reg        <= {`OMR_NUM_CLASSES{QUANTUM_RESET}};
            freeze_reg         <= 1'b0;
            step_reg           <= 1'b0;
            refill_reg         <= DESC_REFILL_RESET;
            rate_tick_reg      <= 16'd0;
            ack_int_reg        <= 8'd0;
            ack_count_reg      <= ACK_COUNT_RESET;
            ack_timer_reg      <= ACK_TIMER_RESET;
            psn_window_reg     <= PSN_WINDOW_RESET;
            seg_limit_reg      <= SEG_LIMIT_RESET;
            retx_tick_reg      <= RETX_TICK_RESET;
            irq_enable_reg     <= {NIRQ{1'b0}};
            irq_count_reg      <= {NIRQ{IRQ_COUNT_RESET}};
            irq_timer_reg      <= {NIRQ * 16{1'b0}};
            irq_tick_reg       <= IRQ_TICK_RESET;
            irq_clear_reg      <= {NIRQ{1'b0}};
            aeq_pop_reg        <= 1'b0;
            aeq_clear_lost_reg <= 1'b0;
        end else begin
            enable_reg         <= enable_next;
            scratch_reg        <= scratch_next;
            src_mac_reg        <= src_mac_next;
            src_ip_reg         <= src_ip_next;
            udp_port_reg       <= udp_port_next;
            ctx_base_reg       <= ctx_base_next;
            quantum_reg        <= quantum_next;
            freeze_reg         <= freeze_next;
            step_reg           <= step_next;
            refill_reg         <= refill_next;
            rate_tick_reg      <= rate_tick_next;
            ack_int_reg        <= ack_int_next;
            ack_count_reg      <= ack_count_next;
            ack_timer_reg      <= ack_timer_next;
            psn_window_reg     <= psn_window_next;
            seg_limit_reg      <= seg_limit_next;
            retx_tick_reg      <= retx_tick_next;
            irq_enable_reg     <= irq_enable_next;
            irq_count_reg      <= irq_count_next;
            irq_timer_reg      <= irq_timer_next;
            irq_tick_reg       <= irq_tick_next;
            irq_clear_reg      <= irq_clear_next;
            aeq_pop_reg        <= aeq_pop_next;
            aeq_clear_lost_reg <= aeq_clear_lost_next;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Read data (registered)
    // ---------------------------------------------------------------------------------------------
    wire [ 4:0] qpn_w_value = QPN_W;
    wire [ 4:0] cqn_w_value = CQN_W;
    wire        config_value = (CONFIG == `OMR_CFG_BOOT_25G);
    wire [ 7:0] unit_init_done = {{(8 - NUM_INIT) {1'b1}}, sts_init_done};

    reg  [31:0] rd_data_reg;
    reg  [31:0] rd_data_next;

    always @* begin : p_read
        rd_data_next = 32'd0;
        case (rd_addr)
            A_ID: rd_data_next = ID_VALUE;
            A_VERSION: rd_data_next = VERSION_VALUE;
            A_CONFIG: rd_data_next = {15'd0, config_value, 3'd0, cqn_w_value, 3'd0, qpn_w_value};
            A_CTRL: rd_data_next = {31'd0, enable_reg};
            A_STATUS:
            rd_data_next = {16'd0, unit_init_done, 5'd0, cq_cmd_busy, qp_cmd_busy, &unit_init_done};
            A_SCRATCH: rd_data_next = scratch_reg;
            A_SRC_MAC_LO: rd_data_next = src_mac_reg[31:0];
            A_SRC_MAC_HI: rd_data_next = {16'd0, src_mac_reg[47:32]};
            A_SRC_IP: rd_data_next = src_ip_reg;
            A_UDP_PORT: rd_data_next = {16'd0, udp_port_reg};
            A_CTX_BASE_LO: rd_data_next = {ctx_base_reg[31:7], 7'd0};
            A_CTX_BASE_HI: rd_data_next = {16'd0, ctx_base_reg[47:32]};
            A_SCHED_CTRL: rd_data_next = {31'd0, freeze_reg};
            A_DESC_REFILL: rd_data_next = {28'd0, refill_reg};
            A_RATE_TICK: rd_data_next = {16'd0, rate_tick_reg};
            A_ACK_REQ_INTERVAL: rd_data_next = {24'd0, ack_int_reg};
            A_ACK_COALESCE: rd_data_next = {ack_timer_reg, 8'd0, ack_count_reg};
            A_SEND_WINDOW: rd_data_next = {seg_limit_reg, psn_window_reg};
            A_RETX_TICK: rd_data_next = {16'd0, retx_tick_reg};
            A_IRQ_STATUS: rd_data_next = {24'd0, sts_irq_status};
            A_IRQ_ENABLE: rd_data_next = {24'd0, irq_enable_reg};
            A_IRQ_MOD_TICK: rd_data_next = {16'd0, irq_tick_reg};
            A_AEQ_DATA: rd_data_next = sts_aeq_valid ? sts_aeq_data : 32'd0;
            A_AEQ_STATUS: rd_data_next = {23'd0, sts_aeq_lost, 2'd0, sts_aeq_count};
            A_RX_DROP_LAST: rd_data_next = {sts_last_drop_qpn, 4'd0, sts_last_drop_reason};
            A_RX_DROP_TOTAL: rd_data_next = sts_drop_count;
            default: rd_data_next = 32'd0;
        endcase
        if (rd_addr[11:4] == A_SCHED_QUANTUM[11:4]) begin
            rd_data_next = {16'd0, quantum_reg[16*rd_addr[3:2]+:16]};
        end
        if (rd_addr[11:5] == A_IRQ_MOD[11:5]) begin
            rd_data_next = {
                irq_timer_reg[16*rd_addr[4:2]+:16], 8'd0, irq_count_reg[8*rd_addr[4:2]+:8]
            };
        end
    end

    always @(posedge clk) begin
        if (rd_en) begin
            rd_data_reg <= rd_data_next;
        end
    end

    assign rd_data                = rd_data_reg;

    // ---------------------------------------------------------------------------------------------
    // Configuration outputs
    // ---------------------------------------------------------------------------------------------
    assign cfg_enable             = enable_reg;
    assign cfg_src_mac            = src_mac_reg;
    assign cfg_src_ip             = src_ip_reg;
    assign cfg_udp_port           = udp_port_reg;
    assign cfg_ctx_base           = {ctx_base_reg, 7'd0};
    assign cfg_sched_quantum      = quantum_reg;
    assign cfg_sched_freeze       = freeze_reg;
    assign cfg_sched_step         = step_reg;
    assign cfg_desc_refill_thresh = refill_reg;
    assign cfg_rate_tick          = rate_tick_reg;
    assign cfg_ack_req_interval   = ack_int_reg;
    assign cfg_ack_coalesce_count = ack_count_reg;
    assign cfg_ack_coalesce_timer = ack_timer_reg;
    assign cfg_psn_window         = psn_window_reg;
    assign cfg_seg_limit          = seg_limit_reg;
    assign cfg_retx_tick          = retx_tick_reg;
    assign cfg_irq_enable         = irq_enable_reg;
    assign cfg_irq_clear          = irq_clear_reg;
    assign cfg_irq_mod_count      = irq_count_reg;
    assign cfg_irq_mod_timer      = irq_timer_reg;
    assign cfg_irq_mod_tick       = irq_tick_reg;
    assign cfg_aeq_pop            = aeq_pop_reg;
    assign cfg_aeq_clear_lost     = aeq_clear_lost_reg;

endmodule

`default_nettype wire
