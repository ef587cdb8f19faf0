// omr_regfile_qp_cmd: QP command engine of the register file: QP_CMD, QP_CTX_MASK and the
// 128-byte context staging window QP_CTX_DATA, the register file's context cache client port and
// the qpcfg stream (QP notice: qpn, class, the written word 0's state) to the scheduler and its
// observers. Also carries RQ and SQ doorbells to the context cache as field writes (context
// cache operation OMR_CTX_OP_FIELD) of context word 11: rq_pi [15:0] or sq_pi [31:16], each
// leaving the other field of the word as it is.
// One context request register serves all: a write to QP_CMD or a doorbell loads it, in the
// order the AXI4-Lite writes arrive; while it is occupied, or a command is busy, further writes of
// any kind are held (wr_hold, rq_hold) and their write responses wait. sq_ctx_pend tells the
// doorbell decoder that an SQ doorbell's write has not been accepted yet.
// QP command write: one masked write request, then (mask bit 0) one qpcfg transfer; read: one
// read request, busy until the response (tag 0) is copied into the staging window.
// Register reads: rd_data one cycle after rd_en (registered).
`default_nettype none
`include "omr_defs.vh"

module omr_regfile_qp_cmd #(
    parameter NUM_QP = 16384,
    parameter QPN_W  = 14
) (
    // Clock and reset
    input  wire                        clk,
    input  wire                        rst,
    // Register access (offsets of QP_CMD, QP_CTX_MASK, QP_CTX_DATA)
    input  wire                        wr_en,
    input  wire [                11:0] wr_addr,
    input  wire [`OMR_AXIL_DATA_W-1:0] wr_data,
    input  wire [`OMR_AXIL_DATA_W-1:0] wr_be,
    output wire                        wr_hold,
    input  wire                        rd_en,
    input  wire [                11:0] rd_addr,
    output wire [`OMR_AXIL_DATA_W-1:0] rd_data,
    // RQ doorbell from the doorbell decoder
    input  wire                        rq_db_en,
    input  wire                        sq_db_en,
    input  wire [           QPN_W-1:0] rq_db_qpn,
    input  wire [  `OMR_SEG_IDX_W-1:0] rq_db_pi,
    output wire                        rq_hold,
    output wire                        sq_ctx_pend,
    // Status and events
    output wire                        busy,
    output wire                        evt_qp_write,
    output wire                        evt_qp_read,
    output wire                        evt_rq_db,
    // Context cache client port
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
    // QP notice to the scheduler (and its observers): qpn, class and state of word 0 written
    output wire                        m_qpcfg_valid,
    input  wire                        m_qpcfg_ready,
    output wire [           QPN_W-1:0] m_qpcfg_qpn,
    output wire [    `OMR_CLASS_W-1:0] m_qpcfg_class,
    output wire [      `OMR_QPS_W-1:0] m_qpcfg_state
);

    localparam [11:0] A_QP_CMD = 12'h100;
    localparam [11:0] A_QP_CTX_MASK = 12'h104;
    localparam [11:0] A_QP_CTX_DATA = 12'h180;  // 32 registers, stride 4
    localparam OP_WRITE = 1'b0;
    localparam OP_READ = 1'b1;
    localparam [1:0] P_IDLE = 2'd0;  // no command
    localparam [1:0] P_REQ = 2'd1;  // context request waiting for acceptance
    localparam [1:0] P_RSP = 2'd2;  // read waiting for its response
    localparam [1:0] P_CFG = 2'd3;  // qpcfg waiting for acceptance
    localparam RQ_PI_OFF = `OMR_CTX_RQ_PI_LSB - 64 * `OMR_CTXW_RQ_PI;
    localparam SQ_PI_OFF = `OMR_CTX_SQ_PI_LSB - 64 * `OMR_CTXW_RQ_PI;
    // Field write of word 11: value in bits 31:0, bit mask of the field in bits 63:32
    localparam [31:0] RQ_PI_MASK = {{(32 - `OMR_SEG_IDX_W) {1'b0}}, {`OMR_SEG_IDX_W{1'b1}}} <<
        RQ_PI_OFF;
    localparam [31:0] SQ_PI_MASK = {{(32 - `OMR_SEG_IDX_W) {1'b0}}, {`OMR_SEG_IDX_W{1'b1}}} <<
        SQ_PI_OFF;
    localparam [`OMR_CTX_TAG_W-1:0] CMD_TAG = 0;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((QPN_W < 1) || (QPN_W > 14) || (NUM_QP != (1 << QPN_W))) begin : g_bad_qp
            omr_param_error_regfile_qp_cmd_num_qp u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Register writes
    // ---------------------------------------------------------------------------------------------
    wire                      we_cmd = wr_en && (wr_addr == A_QP_CMD);
    wire                      we_mask = wr_en && (wr_addr == A_QP_CTX_MASK);
    wire                      we_data = wr_en && (wr_addr[11:7] == A_QP_CTX_DATA[11:7]);
    wire [               4:0] data_idx = wr_addr[6:2];

    reg  [              15:0] cmd_qpn_reg;
    reg                       cmd_op_reg;
    reg  [`OMR_CTX_WORDS-1:0] mask_reg;
    reg  [`OMR_CTX_WORDS-1:0] mask_next;
    reg  [    `OMR_CTX_W-1:0] stage_reg;
    reg  [    `OMR_CTX_W-1:0] stage_next;
    reg  [               1:0] phase_reg;
    reg  [               1:0] phase_next;
    reg                       ctx_valid_reg;
    reg                       ctx_valid_next;
    reg                       ctx_write_reg;
    reg                       ctx_db_reg;
    reg                       ctx_sq_reg;
    reg  [         QPN_W-1:0] ctx_qpn_reg;
    reg  [`OMR_CTX_WORDS-1:0] ctx_wmask_reg;
    reg  [`OMR_SEG_IDX_W-1:0] ctx_rq_pi_reg;

    wire                      cmd_qpn_ok = (wr_data[15:0] < NUM_QP);
    wire                      cmd_start = we_cmd && cmd_qpn_ok;
    wire                      ctx_take = m_ctx_req_valid && m_ctx_req_ready;
    wire                      cfg_take = m_qpcfg_valid && m_qpcfg_ready;
    wire                      rsp_take = s_ctx_rsp_valid && (phase_reg == P_RSP);

    always @* begin
        mask_next = mask_reg;
        if (we_mask) begin
            mask_next = (mask_reg & ~wr_be[15:0]) | (wr_data[15:0] & wr_be[15:0]);
        end
    end

    // The staging window is written by firmware while no command is busy and by a read response;
    // writes are held while busy, so the two never meet.
    always @* begin : p_stage_next
        integer k;
        stage_next = stage_reg;
        for (k = 0; k < 32; k = k + 1) begin
            if (we_data && (data_idx == k[4:0])) begin
                stage_next[32*k+:32] = (stage_reg[32*k+:32] & ~wr_be) | (wr_data & wr_be);
            end
        end
        if (rsp_take) begin
            stage_next = s_ctx_rsp_data;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Command sequence
    // ---------------------------------------------------------------------------------------------
    always @* begin
        phase_next = phase_reg;
        case (phase_reg)
            P_IDLE: begin
                if (cmd_start) begin
                    phase_next = P_REQ;
                end
            end
            P_REQ: begin
                if (ctx_take && !ctx_db_reg) begin
                    if (ctx_write_reg) begin
                        phase_next = mask_reg[`OMR_CTXW_CFG] ? P_CFG : P_IDLE;
                    end else begin
                        phase_next = P_RSP;
                    end
                end
            end
            P_RSP: begin
                if (rsp_take) begin
                    phase_next = P_IDLE;
                end
            end
            default: begin
                if (cfg_take) begin
                    phase_next = P_IDLE;
                end
            end
        endcase
    end

    // Context request register: loaded by a command or an RQ doorbell, cleared on acceptance

    wire rq_load = rq_db_en && !ctx_valid_reg;
    wire sq_load = sq_db_en && !ctx_valid_reg;
    wire db_load = rq_load || sq_load;

    always @* begin
        ctx_valid_next = ctx_valid_reg;
        if (cmd_start || db_load) begin
            ctx_valid_next = 1'b1;
        end else if (ctx_take) begin
            ctx_valid_next = 1'b0;
        end
    end

    // qpcfg register: loaded when a command write with word 0 in its mask is accepted
    reg cfg_valid_reg;
    reg cfg_valid_next;
    reg [QPN_W-1:0] cfg_qpn_reg;
    reg [`OMR_CLASS_W-1:0] cfg_class_reg;
    reg [`OMR_QPS_W-1:0] cfg_state_reg;

    wire cfg_load = ctx_take && !ctx_db_reg && ctx_write_reg && mask_reg[`OMR_CTXW_CFG];

    always @* begin
        cfg_valid_next = cfg_valid_reg;
        if (cfg_load) begin
            cfg_valid_next = 1'b1;
        end else if (cfg_take) begin
            cfg_valid_next = 1'b0;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            cmd_qpn_reg   <= 16'd0;
            cmd_op_reg    <= OP_WRITE;
            mask_reg      <= {`OMR_CTX_WORDS{1'b1}};
            stage_reg     <= {`OMR_CTX_W{1'b0}};
            phase_reg     <= P_IDLE;
            ctx_valid_reg <= 1'b0;
            cfg_valid_reg <= 1'b0;
        end else begin
            if (we_cmd) begin
                cmd_qpn_reg <= wr_data[15:0];
                cmd_op_reg  <= wr_data[16];
            end
            mask_reg      <= mask_next;
            stage_reg     <= stage_next;
            phase_reg     <= phase_next;
            ctx_valid_reg <= ctx_valid_next;
            cfg_valid_reg <= cfg_valid_next;
        end
    end

    // Request payload registers (loaded with their valid; no reset needed)
    always @(posedge clk) begin
        if (cmd_start) begin
            ctx_write_reg <= (wr_data[16] == OP_WRITE);
            ctx_db_reg    <= 1'b0;
            ctx_sq_reg    <= 1'b0;
            ctx_qpn_reg   <= wr_data[QPN_W-1:0];
            ctx_wmask_reg <= (wr_data[16] == OP_WRITE) ? mask_reg : {`OMR_CTX_WORDS{1'b0}};
        end else if (db_load) begin
            ctx_write_reg <= 1'b1;
            ctx_db_reg    <= 1'b1;
            ctx_sq_reg    <= sq_load;
            ctx_qpn_reg   <= rq_db_qpn;
            ctx_wmask_reg <= {{(`OMR_CTX_WORDS - 1) {1'b0}}, 1'b1} << `OMR_CTXW_RQ_PI;
            ctx_rq_pi_reg <= rq_db_pi;
        end
        if (cfg_load) begin
            cfg_qpn_reg   <= ctx_qpn_reg;
            cfg_class_reg <= stage_reg[`OMR_CTX_CLASS_LSB+:`OMR_CLASS_W];
            cfg_state_reg <= stage_reg[`OMR_CTX_STATE_LSB+:`OMR_QPS_W];
        end
    end

    // Word 11 carries the producer index of a doorbell as a field write (value and field mask);
    // other words come from the window
    wire [31:0] db_mask = ctx_sq_reg ? SQ_PI_MASK : RQ_PI_MASK;
    wire [31:0] db_value = {{(32 - `OMR_SEG_IDX_W) {1'b0}}, ctx_rq_pi_reg} <<
        (ctx_sq_reg ? SQ_PI_OFF : RQ_PI_OFF);
    wire [63:0] db_word = {db_mask, db_value};
    wire [63:0] word11 = ctx_db_reg ? db_word : stage_reg[64*`OMR_CTXW_RQ_PI+:64];

    assign m_ctx_req_valid = ctx_valid_reg;
    assign m_ctx_req_qpn = ctx_qpn_reg;
    assign m_ctx_req_write = ctx_write_reg;
    assign m_ctx_req_op = ctx_db_reg ? `OMR_CTX_OP_FIELD : `OMR_CTX_OP_WRITE;
    assign m_ctx_req_wmask = ctx_wmask_reg;
    assign m_ctx_req_wdata = {
        stage_reg[`OMR_CTX_W-1:64*(`OMR_CTXW_RQ_PI+1)], word11, stage_reg[64*`OMR_CTXW_RQ_PI-1:0]
    };
    assign m_ctx_req_tag = CMD_TAG;
    assign s_ctx_rsp_ready = 1'b1;
    assign m_qpcfg_valid = cfg_valid_reg;
    assign m_qpcfg_qpn = cfg_qpn_reg;
    assign m_qpcfg_class = cfg_class_reg;
    assign m_qpcfg_state = cfg_state_reg;

    // Only one read is ever outstanding, so the response tag carries no information
    wire unused_rsp_tag = ^s_ctx_rsp_tag;

    // ---------------------------------------------------------------------------------------------
    // Holds, status, events
    // ---------------------------------------------------------------------------------------------
    assign busy         = (phase_reg != P_IDLE);
    assign wr_hold      = busy || ctx_valid_reg;
    assign rq_hold      = ctx_valid_reg;
    assign evt_qp_write = cmd_start && (wr_data[16] == OP_WRITE);
    assign evt_qp_read  = cmd_start && (wr_data[16] == OP_READ);
    assign evt_rq_db    = rq_load;
    assign sq_ctx_pend  = ctx_valid_reg && ctx_db_reg && ctx_sq_reg;

    // ---------------------------------------------------------------------------------------------
    // Register reads
    // ---------------------------------------------------------------------------------------------
    reg [31:0] rd_data_reg;
    reg [31:0] rd_data_next;

    always @* begin
        rd_data_next = 32'd0;
        if (rd_addr == A_QP_CMD) begin
            rd_data_next = {busy, 14'd0, cmd_op_reg, cmd_qpn_reg};
        end else if (rd_addr == A_QP_CTX_MASK) begin
            rd_data_next = {16'd0, mask_reg};
        end else if (rd_addr[11:7] == A_QP_CTX_DATA[11:7]) begin
            rd_data_next = stage_reg[32*rd_addr[6:2]+:32];
        end
    end

    always @(posedge clk) begin
        if (rd_en) begin
            rd_data_reg <= rd_data_next;
        end
    end

    assign rd_data = rd_data_reg;

endmodule

`default_nettype wire
