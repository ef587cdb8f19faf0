// omr_completion: completion unit. Holds the CQ contexts (base, log size, producer and consumer
// index, overflow flag, vector, interrupt enable, enabled) of NUM_CQ CQs in RAM, takes send and
// receive CQE requests, writes each 32-byte CQE (owner bit = 1 on the ring's first pass) through
// the DMA completion write client, moderates the eight interrupt vectors, keeps the
// asynchronous error event queue (on chip, or a ring in DRAM: omr_completion_aeq) and runs the
// QP error path (omr_completion_qperr): QP error reports of five units set the QP's error state
// through the context cache client port, queue one asynchronous event and send one flush to the
// requester ACK handling per error episode.
// Ordering: receive CQEs wait in their own queue until scatter_done_seq reaches their wait_seq
// (16-bit modular compare), so their message's payload writes have their responses; send CQEs
// have a separate queue and never wait behind them. A full CQ drops the CQE (never overwrites),
// sets the CQ's overflow flag and reports it (CQ_ERR, event queue on the first overflow).
// Pipeline: S0 arbitration (CQ command > send/receive CQE round robin) and context RAM read, S1
// check and context update (RAM write, one-deep bypass for back-to-back requests to one CQ), S2
// CQE address and image into the output queue; credits reserved at S0 keep S1/S2 free of stalls.
// One CQE per cycle. Commands (cqcmd) create, read (answered on cqrsp), destroy, set consumer
// index. After reset an init walk clears every context (NUM_CQ cycles); init_done then rises.
// evt[7:0]: 0 send CQE written, 1 receive CQE written, 2 CQE dropped (CQ full), 3 CQE dropped
// (CQ invalid or disabled), 4 CQE write error response, 5 interrupt fired, 6 asynchronous event
// queued, 7 cycle with the head receive CQE waiting for scatter_done_seq.
`default_nettype none
`include "omr_defs.vh"

module omr_completion #(
    parameter CONFIG     = `OMR_CFG_ENCLOSURE_100G,
    parameter NUM_CQ     = `OMR_CFG_SEL(CONFIG, 1024, 16),
    parameter CQN_W      = `OMR_CFG_SEL(CONFIG, 10, 4),
    parameter QPN_W      = `OMR_CFG_SEL(CONFIG, 14, 6),
    parameter DATA_W     = `OMR_CFG_SEL(CONFIG, 512, 128),
    parameter MAX_WR_OUT = `OMR_CFG_SEL(CONFIG, 32, 8),
    parameter SCQE_DEPTH = 4,
    parameter RCQE_DEPTH = 16,
    parameter AEQ_DEPTH  = 16,
    parameter NUM_QPERR  = `OMR_QPERR_NUM_SRC
) (
    // Clock and reset
    input  wire                            clk,
    input  wire                            rst,
    // Send CQE requests (requester ACK handling)
    input  wire                            s_scqe_valid,
    output wire                            s_scqe_ready,
    input  wire [          `OMR_CQN_W-1:0] s_scqe_cqn,
    input  wire [               QPN_W-1:0] s_scqe_qpn,
    input  wire [         `OMR_WRID_W-1:0] s_scqe_wr_id,
    input  wire [      `OMR_MSG_LEN_W-1:0] s_scqe_byte_len,
    input  wire [          `OMR_IMM_W-1:0] s_scqe_imm,
    input  wire [                     7:0] s_scqe_op,
    input  wire [          `OMR_CQS_W-1:0] s_scqe_status,
    input  wire [                     7:0] s_scqe_flags,
    input  wire [      `OMR_SEG_IDX_W-1:0] s_scqe_wqe_idx,
    input  wire [                    15:0] s_scqe_wait_seq,
    // Receive CQE requests (responder)
    input  wire                            s_rcqe_valid,
    output wire                            s_rcqe_ready,
    input  wire [          `OMR_CQN_W-1:0] s_rcqe_cqn,
    input  wire [               QPN_W-1:0] s_rcqe_qpn,
    input  wire [         `OMR_WRID_W-1:0] s_rcqe_wr_id,
    input  wire [      `OMR_MSG_LEN_W-1:0] s_rcqe_byte_len,
    input  wire [          `OMR_IMM_W-1:0] s_rcqe_imm,
    input  wire [                     7:0] s_rcqe_op,
    input  wire [          `OMR_CQS_W-1:0] s_rcqe_status,
    input  wire [                     7:0] s_rcqe_flags,
    input  wire [      `OMR_SEG_IDX_W-1:0] s_rcqe_wqe_idx,
    input  wire [                    15:0] s_rcqe_wait_seq,
    // Completed scatter write requests (DMA engine), modulo 2^16
    input  wire [                    15:0] scatter_done_seq,
    // CQ commands from the register file and answers to read commands
    input  wire                            s_cqcmd_valid,
    output wire                            s_cqcmd_ready,
    input  wire [                     1:0] s_cqcmd_op,
    input  wire [               CQN_W-1:0] s_cqcmd_cqn,
    input  wire [         `OMR_ADDR_W-1:0] s_cqcmd_base,
    input  wire [                     3:0] s_cqcmd_log_size,
    input  wire [                     2:0] s_cqcmd_vector,
    input  wire                            s_cqcmd_irq_en,
    input  wire [       `OMR_CQ_IDX_W-1:0] s_cqcmd_ci,
    output wire                            m_cqrsp_valid,
    input  wire                            m_cqrsp_ready,
    output wire [       `OMR_CQ_IDX_W-1:0] m_cqrsp_pi,
    output wire [       `OMR_CQ_IDX_W-1:0] m_cqrsp_ci,
    output wire                            m_cqrsp_enabled,
    output wire                            m_cqrsp_overflow,
    output wire                            m_cqrsp_irq_en,
    output wire [                     3:0] m_cqrsp_log_size,
    output wire [                     2:0] m_cqrsp_vector,
    // DMA completion write client
    output wire                            m_wr_req_valid,
    input  wire                            m_wr_req_ready,
    output wire [         `OMR_ADDR_W-1:0] m_wr_req_addr,
    output wire [      `OMR_DMA_LEN_W-1:0] m_wr_req_len,
    output wire [      `OMR_DMA_TAG_W-1:0] m_wr_req_tag,
    output wire                            m_wr_data_valid,
    input  wire                            m_wr_data_ready,
    output wire [              DATA_W-1:0] m_wr_data_data,
    output wire                            m_wr_data_last,
    input  wire                            s_wr_rsp_valid,
    output wire                            s_wr_rsp_ready,
    input  wire [      `OMR_DMA_TAG_W-1:0] s_wr_rsp_tag,
    input  wire                            s_wr_rsp_err,
    // QP error reports, source i at bits [i*W +: W] (order of OMR_QPERR_*)
    input  wire [           NUM_QPERR-1:0] s_qperr_valid,
    output wire [           NUM_QPERR-1:0] s_qperr_ready,
    input  wire [     NUM_QPERR*QPN_W-1:0] s_qperr_qpn,
    input  wire [NUM_QPERR*`OMR_CQS_W-1:0] s_qperr_status,
    // QP configured by firmware (register file qpcfg stream, observed): ends its error episode
    input  wire                            s_qpcfg_valid,
    input  wire [               QPN_W-1:0] s_qpcfg_qpn,
    // Context cache client port (error state writes; no reads)
    output wire                            m_ctx_req_valid,
    input  wire                            m_ctx_req_ready,
    output wire [               QPN_W-1:0] m_ctx_req_qpn,
    output wire                            m_ctx_req_write,
    output wire [       `OMR_CTX_OP_W-1:0] m_ctx_req_op,
    output wire [      `OMR_CTX_WORDS-1:0] m_ctx_req_wmask,
    output wire [          `OMR_CTX_W-1:0] m_ctx_req_wdata,
    output wire [      `OMR_CTX_TAG_W-1:0] m_ctx_req_tag,
    // Flush requests to the requester ACK handling
    output wire                            m_flush_valid,
    input  wire                            m_flush_ready,
    output wire [               QPN_W-1:0] m_flush_qpn,
    output wire [          `OMR_CQS_W-1:0] m_flush_status,
    // Interrupt, event queue and error status configuration from the register file
    input  wire [      `OMR_NUM_IRQ*8-1:0] cfg_irq_mod_count,
    input  wire [     `OMR_NUM_IRQ*16-1:0] cfg_irq_mod_timer,
    input  wire [        `OMR_NUM_IRQ-1:0] cfg_irq_enable,
    input  wire [        `OMR_NUM_IRQ-1:0] cfg_irq_clear,
    input  wire                            cfg_aeq_pop,
    input  wire                            cfg_aeq_clear_lost,
    input  wire [                     2:0] cfg_cq_err_clear,
    input  wire                            cfg_aeq_en,
    input  wire [         `OMR_ADDR_W-1:5] cfg_aeq_base,
    input  wire [                     3:0] cfg_aeq_log_size,
    input  wire [                     2:0] cfg_aeq_vector,
    input  wire [       `OMR_CQ_IDX_W-1:0] cfg_aeq_ci,
    input  wire                            cfg_aeq_reset,
    // Status to the register file
    output wire [        `OMR_NUM_IRQ-1:0] sts_irq_status,
    output wire                            sts_aeq_valid,
    output wire [                    31:0] sts_aeq_data,
    output wire [                     5:0] sts_aeq_count,
    output wire                            sts_aeq_lost,
    output wire [       `OMR_CQ_IDX_W-1:0] sts_aeq_pi,
    output wire                            sts_aeq_ovf,
    output wire                            sts_aeq_wr_err,
    output wire [                     2:0] sts_cq_err,
    output wire [          `OMR_CQN_W-1:0] sts_cq_err_cqn,
    // Level interrupts
    output wire [        `OMR_NUM_IRQ-1:0] irq,
    // Initialization done, events
    output wire                            init_done,
    output wire [     `OMR_EVT_UNIT_W-1:0] evt
);

    // CQE request word (both queues; the receive queue adds wait_seq above it)
    localparam R_WRID = 0;
    localparam R_BLEN = 64;
    localparam R_IMM = 96;
    localparam R_OP = 128;
    localparam R_STATUS = 136;
    localparam R_FLAGS = 144;
    localparam R_WQEIDX = 152;
    localparam R_CQN = 168;
    localparam R_QPN = 184;
    localparam REQ_W = R_QPN + QPN_W;
    // CQ context word in RAM
    localparam C_BASE = 0;  // base[47:5], 43 bits
    localparam C_LOG = 43;  // 4 bits
    localparam C_VEC = 47;  // 3 bits
    localparam C_IRQ_EN = 50;
    localparam C_EN = 51;
    localparam C_OVF = 52;
    localparam C_PI = 53;  // 16 bits
    localparam C_CI = 69;  // 16 bits
    localparam CTX_W = 85;
    // Commands
    localparam [1:0] OP_CREATE = 2'd0;
    localparam [1:0] OP_READ = 2'd1;
    localparam [1:0] OP_DESTROY = 2'd2;
    localparam [1:0] OP_SET_CI = 2'd3;
    // Kinds of pipeline entries
    localparam [1:0] K_CMD = 2'd0;
    localparam [1:0] K_SEND = 2'd1;
    localparam [1:0] K_RECV = 2'd2;
    // Asynchronous event codes
    localparam [7:0] AEQ_CQ_OVERFLOW = 8'd1;
    localparam [7:0] AEQ_CQ_INVALID = 8'd2;
    // Output queue between S2 and the write-out
    localparam OUT_DEPTH = 4;
    localparam CREDIT_W = $clog2(OUT_DEPTH + 1);
    localparam OUT_W = `OMR_CQN_W + 1 + 3 + `OMR_ADDR_W + `OMR_CQE_W;
    localparam [CREDIT_W-1:0] CREDIT_INIT = OUT_DEPTH;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((CONFIG != `OMR_CFG_ENCLOSURE_100G) && (CONFIG != `OMR_CFG_BOOT_25G)) begin : g_bad_cfg
            omr_param_error_completion_config u_error ();
        end
        if ((CQN_W < 1) || (CQN_W > `OMR_CQN_W) || (NUM_CQ != (1 << CQN_W))) begin : g_bad_cq
            omr_param_error_completion_num_cq u_error ();
        end
        if ((QPN_W < 1) || (QPN_W > `OMR_QPN_FIELD_W)) begin : g_bad_qpn_w
            omr_param_error_completion_qpn_w u_error ();
        end
        if ((SCQE_DEPTH < 2) || (RCQE_DEPTH < 2)) begin : g_bad_depth
            omr_param_error_completion_queue_depth u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Input queues
    // ---------------------------------------------------------------------------------------------
    wire                            sq_valid;
    wire [$clog2(SCQE_DEPTH+1)-1:0] sq_level;
    wire [$clog2(RCQE_DEPTH+1)-1:0] rq_level;
    wire                            sq_pop;
    wire [               REQ_W-1:0] sq_data;
    wire                            rq_valid;
    wire                            rq_pop;
    wire [              REQ_W+15:0] rq_data;

    omr_fifo_sync #(
        .WIDTH(REQ_W),
        .DEPTH(SCQE_DEPTH)
    ) u_scqe_fifo (
        .clk(clk),
        .rst(rst),
        .s_valid(s_scqe_valid),
        .s_ready(s_scqe_ready),
        .s_data({
            s_scqe_qpn,
            s_scqe_cqn,
            s_scqe_wqe_idx,
            s_scqe_flags,
            s_scqe_status,
            s_scqe_op,
            s_scqe_imm,
            s_scqe_byte_len,
            s_scqe_wr_id
        }),
        .m_valid(sq_valid),
        .m_ready(sq_pop),
        .m_data(sq_data),
        .level(sq_level)
    );

    omr_fifo_sync #(
        .WIDTH(REQ_W + 16),
        .DEPTH(RCQE_DEPTH)
    ) u_rcqe_fifo (
        .clk(clk),
        .rst(rst),
        .s_valid(s_rcqe_valid),
        .s_ready(s_rcqe_ready),
        .s_data({
            s_rcqe_wait_seq,
            s_rcqe_qpn,
            s_rcqe_cqn,
            s_rcqe_wqe_idx,
            s_rcqe_flags,
            s_rcqe_status,
            s_rcqe_op,
            s_rcqe_imm,
            s_rcqe_byte_len,
            s_rcqe_wr_id
        }),
        .m_valid(rq_valid),
        .m_ready(rq_pop),
        .m_data(rq_data),
        .level(rq_level)
    );

    // The send side has no payload writes to wait for; queue levels are for the checkers
    wire unused_queue = ^{s_scqe_wait_seq, sq_level, rq_level};

    // ---------------------------------------------------------------------------------------------
    // Init walk: clears every CQ context after reset
    // ---------------------------------------------------------------------------------------------
    localparam integer LAST_CQ = NUM_CQ - 1;
    localparam [CQN_W-1:0] LAST_IDX = LAST_CQ[CQN_W-1:0];
    reg [CQN_W-1:0] init_idx_reg;
    reg             init_done_reg;

    always @(posedge clk) begin
        if (rst) begin
            init_idx_reg  <= {CQN_W{1'b0}};
            init_done_reg <= 1'b0;
        end else if (!init_done_reg) begin
            init_idx_reg  <= init_idx_reg + 1'b1;
            init_done_reg <= (init_idx_reg == LAST_IDX);
        end
    end

    assign init_done = init_done_reg;

    // ---------------------------------------------------------------------------------------------
    // S0: arbitration and context read
    // ---------------------------------------------------------------------------------------------
    reg [15:0] done_seq_reg;
    reg [CREDIT_W-1:0] credit_reg;
    reg [CREDIT_W-1:0] credit_next;
    reg rr_recv_reg;  // 1: the receive queue has priority next
    reg cqrsp_valid_reg;
    reg s1_valid_reg;
    reg [1:0] s1_kind_reg;
    reg [1:0] s1_op_reg;

    wire [15:0] rq_wait_seq = rq_data[REQ_W+:16];
    wire [15:0] seq_diff = done_seq_reg - rq_wait_seq;
    wire rq_reached = !seq_diff[15];
    wire rq_eligible = rq_valid && rq_reached;
    wire s1_read = s1_valid_reg && (s1_kind_reg == K_CMD) && (s1_op_reg == OP_READ);
    wire cmd_issue = s_cqcmd_valid && init_done_reg && !cqrsp_valid_reg && !s1_read;
    wire pick_send = sq_valid && (!rq_eligible || !rr_recv_reg);
    wire pick_recv = rq_eligible && (!sq_valid || rr_recv_reg);
    wire cqe_issue = !cmd_issue && init_done_reg && (credit_reg != 0) && (pick_send || pick_recv);
    wire send_issue = cqe_issue && pick_send;
    wire recv_issue = cqe_issue && pick_recv;
    wire [REQ_W-1:0] s0_req = pick_send ? sq_data : rq_data[REQ_W-1:0];
    wire [15:0] s0_cqe_cqn = s0_req[R_CQN+:16];
    wire [15:0] s0_cqn = cmd_issue ? {{(16 - CQN_W) {1'b0}}, s_cqcmd_cqn} : s0_cqe_cqn;
    wire s0_issue = cmd_issue || cqe_issue;

    assign s_cqcmd_ready = cmd_issue;
    assign sq_pop        = send_issue;
    assign rq_pop        = recv_issue;

    // ---------------------------------------------------------------------------------------------
    // S1 registers
    // ---------------------------------------------------------------------------------------------
    reg [      CQN_W-1:0] s1_idx_reg;
    reg [           15:0] s1_cqn_reg;
    reg                   s1_cqn_ok_reg;
    reg [      REQ_W-1:0] s1_req_reg;
    reg [`OMR_ADDR_W-1:5] s1_base_reg;
    reg [            3:0] s1_log_reg;
    reg [            2:0] s1_vec_reg;
    reg                   s1_irq_en_reg;
    reg [           15:0] s1_ci_reg;

    always @(posedge clk) begin
        if (s0_issue) begin
            s1_kind_reg   <= cmd_issue ? K_CMD : (pick_send ? K_SEND : K_RECV);
            s1_op_reg     <= s_cqcmd_op;
            s1_idx_reg    <= s0_cqn[CQN_W-1:0];
            s1_cqn_reg    <= s0_cqn;
            s1_cqn_ok_reg <= (s0_cqn < NUM_CQ);
            s1_req_reg    <= s0_req;
            s1_base_reg   <= s_cqcmd_base[`OMR_ADDR_W-1:5];
            s1_log_reg    <= s_cqcmd_log_size;
            s1_vec_reg    <= s_cqcmd_vector;
            s1_irq_en_reg <= s_cqcmd_irq_en;
            s1_ci_reg     <= s_cqcmd_ci;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Context RAM
    // ---------------------------------------------------------------------------------------------
    wire [CTX_W-1:0] ram_rdata;
    reg              ram_we;
    reg  [CTX_W-1:0] ram_wdata;

    omr_ram_1r1w #(
        .WIDTH(CTX_W),
        .DEPTH(NUM_CQ)
    ) u_ctx_ram (
        .clk    (clk),
        .wr_en  (ram_we || !init_done_reg),
        .wr_addr(init_done_reg ? s1_idx_reg : init_idx_reg),
        .wr_data(init_done_reg ? ram_wdata : {CTX_W{1'b0}}),
        .rd_en  (s0_issue),
        .rd_addr(s0_cqn[CQN_W-1:0]),
        .rd_data(ram_rdata)
    );

    // A request read in the cycle its CQ was written by the previous request gets the old word:
    // take the written word instead.
    reg              last_we_reg;
    reg  [CQN_W-1:0] last_idx_reg;
    reg  [CTX_W-1:0] last_ctx_reg;
    wire             bypass = last_we_reg && (last_idx_reg == s1_idx_reg);
    wire [CTX_W-1:0] ctx = bypass ? last_ctx_reg : ram_rdata;

    // ---------------------------------------------------------------------------------------------
    // S1: checks and context update
    // ---------------------------------------------------------------------------------------------
    wire [     42:0] c_base = ctx[C_BASE+:43];
    wire [      3:0] c_log = ctx[C_LOG+:4];
    wire [      2:0] c_vec = ctx[C_VEC+:3];
    wire             c_irq_en = ctx[C_IRQ_EN];
    wire             c_en = ctx[C_EN];
    wire             c_ovf = ctx[C_OVF];
    wire [     15:0] c_pi = ctx[C_PI+:16];
    wire [     15:0] c_ci = ctx[C_CI+:16];

    wire [     15:0] c_size = 16'd1 << c_log;
    wire [     15:0] c_used = c_pi - c_ci;
    wire             c_full = (c_used >= c_size);
    wire             is_cqe = s1_valid_reg && (s1_kind_reg != K_CMD);
    wire             is_cmd = s1_valid_reg && (s1_kind_reg == K_CMD);
    wire             cqe_invalid = is_cqe && (!s1_cqn_ok_reg || !c_en);
    wire             cqe_full = is_cqe && !cqe_invalid && (c_ovf || c_full);
    wire             cqe_write = is_cqe && !cqe_invalid && !cqe_full;
    wire             ovf_first = cqe_full && !c_ovf;

    always @* begin
        ram_wdata = ctx;
        ram_we    = 1'b0;
        if (is_cmd) begin
            case (s1_op_reg)
                OP_CREATE: begin
                    ram_wdata[C_BASE+:43] = s1_base_reg;
                    ram_wdata[C_LOG+:4]   = s1_log_reg;
                    ram_wdata[C_VEC+:3]   = s1_vec_reg;
                    ram_wdata[C_IRQ_EN]   = s1_irq_en_reg;
                    ram_wdata[C_EN]       = 1'b1;
                    ram_wdata[C_OVF]      = 1'b0;
                    ram_wdata[C_PI+:16]   = 16'd0;
                    ram_wdata[C_CI+:16]   = 16'd0;
                    ram_we                = 1'b1;
                end
                OP_DESTROY: begin
                    ram_wdata[C_EN] = 1'b0;
                    ram_we          = 1'b1;
                end
                OP_SET_CI: begin
                    ram_wdata[C_CI+:16] = s1_ci_reg;
                    ram_we              = 1'b1;
                end
                default: begin
                    ram_we = 1'b0;
                end
            endcase
        end else if (cqe_write) begin
            ram_wdata[C_PI+:16] = c_pi + 16'd1;
            ram_we              = 1'b1;
        end else if (ovf_first) begin
            ram_wdata[C_OVF] = 1'b1;
            ram_we           = 1'b1;
        end
    end

    // Owner bit: 1 on the first pass of the ring (producer index bit log_size clear)
    wire             c_owner = !c_pi[c_log];
    wire [     15:0] c_slot = c_pi & (c_size - 16'd1);

    // ---------------------------------------------------------------------------------------------
    // S2 registers: CQE write image
    // ---------------------------------------------------------------------------------------------
    reg              s2_valid_reg;
    reg  [     42:0] s2_base_reg;
    reg  [     15:0] s2_slot_reg;
    reg              s2_owner_reg;
    reg  [REQ_W-1:0] s2_req_reg;
    reg  [      2:0] s2_vec_reg;
    reg              s2_irq_en_reg;
    reg  [     15:0] s2_cqn_reg;

    always @(posedge clk) begin
        if (cqe_write) begin
            s2_base_reg   <= c_base;
            s2_slot_reg   <= c_slot;
            s2_owner_reg  <= c_owner;
            s2_req_reg    <= s1_req_reg;
            s2_vec_reg    <= c_vec;
            s2_irq_en_reg <= c_irq_en;
            s2_cqn_reg    <= s1_cqn_reg;
        end
    end

    // Read command answer
    reg [CTX_W-1:0] cqrsp_ctx_reg;

    always @(posedge clk) begin
        if (is_cmd && (s1_op_reg == OP_READ)) begin
            cqrsp_ctx_reg <= ctx;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Control registers of the pipeline
    // ---------------------------------------------------------------------------------------------
    wire out_pop;
    wire cqe_drop = cqe_invalid || cqe_full;

    always @* begin
        credit_next = credit_reg;
        case ({
            cqe_issue, out_pop, cqe_drop
        })
            3'b100:  credit_next = credit_reg - 1'b1;
            3'b010:  credit_next = credit_reg + 1'b1;
            3'b001:  credit_next = credit_reg + 1'b1;
            3'b011:  credit_next = credit_reg + 2'd2;
            3'b111:  credit_next = credit_reg + 1'b1;
            default: credit_next = credit_reg;
        endcase
    end

    always @(posedge clk) begin
        if (rst) begin
            done_seq_reg    <= 16'd0;
            credit_reg      <= CREDIT_INIT;
            rr_recv_reg     <= 1'b0;
            cqrsp_valid_reg <= 1'b0;
            s1_valid_reg    <= 1'b0;
            s2_valid_reg    <= 1'b0;
            last_we_reg     <= 1'b0;
        end else begin
            done_seq_reg <= scatter_done_seq;
            credit_reg   <= credit_next;
            if (cqe_issue) begin
                rr_recv_reg <= pick_send;
            end
            if (is_cmd && (s1_op_reg == OP_READ)) begin
                cqrsp_valid_reg <= 1'b1;
            end else if (m_cqrsp_ready) begin
                cqrsp_valid_reg <= 1'b0;
            end
            s1_valid_reg <= s0_issue;
            s2_valid_reg <= cqe_write;
            last_we_reg  <= ram_we;
        end
    end

    always @(posedge clk) begin
        if (ram_we) begin
            last_idx_reg <= s1_idx_reg;
            last_ctx_reg <= ram_wdata;
        end
    end

    assign m_cqrsp_valid    = cqrsp_valid_reg;
    assign m_cqrsp_pi       = cqrsp_ctx_reg[C_PI+:16];
    assign m_cqrsp_ci       = cqrsp_ctx_reg[C_CI+:16];
    assign m_cqrsp_enabled  = cqrsp_ctx_reg[C_EN];
    assign m_cqrsp_overflow = cqrsp_ctx_reg[C_OVF];
    assign m_cqrsp_irq_en   = cqrsp_ctx_reg[C_IRQ_EN];
    assign m_cqrsp_log_size = cqrsp_ctx_reg[C_LOG+:4];
    assign m_cqrsp_vector   = cqrsp_ctx_reg[C_VEC+:3];

    // ---------------------------------------------------------------------------------------------
    // S2: address and CQE image into the output queue (room reserved by the credit at S0)
    // ---------------------------------------------------------------------------------------------
    wire [`OMR_ADDR_W-1:0] s2_addr = {s2_base_reg, 5'd0} + {{(`OMR_ADDR_W - 21) {1'b0}},
        s2_slot_reg, 5'd0};
    reg [`OMR_CQE_W-1:0] s2_cqe;

    always @* begin
        s2_cqe                           = {`OMR_CQE_W{1'b0}};
        s2_cqe[`OMR_CQE_WRID_LSB+:64]    = s2_req_reg[R_WRID+:64];
        s2_cqe[`OMR_CQE_BYTELEN_LSB+:32] = s2_req_reg[R_BLEN+:32];
        s2_cqe[`OMR_CQE_IMM_LSB+:32]     = s2_req_reg[R_IMM+:32];
        s2_cqe[`OMR_CQE_QPN_LSB+:QPN_W]  = s2_req_reg[R_QPN+:QPN_W];
        s2_cqe[`OMR_CQE_OP_LSB+:8]       = s2_req_reg[R_OP+:8];
        s2_cqe[`OMR_CQE_STATUS_LSB+:8]   = s2_req_reg[R_STATUS+:8];
        s2_cqe[`OMR_CQE_FLAGS_LSB+:8]    = s2_req_reg[R_FLAGS+:8];
        s2_cqe[`OMR_CQE_WQEIDX_LSB+:16]  = s2_req_reg[R_WQEIDX+:16];
        s2_cqe[`OMR_CQE_OWNER_LSB]       = s2_owner_reg;
    end

    wire                           out_valid;
    wire [              OUT_W-1:0] out_data;
    wire                           out_ready;
    wire                           out_fifo_ready;
    wire [$clog2(OUT_DEPTH+1)-1:0] out_level;

    omr_fifo_sync #(
        .WIDTH(OUT_W),
        .DEPTH(OUT_DEPTH)
    ) u_out_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s2_valid_reg),
        .s_ready(out_fifo_ready),
        .s_data ({s2_cqn_reg, s2_irq_en_reg, s2_vec_reg, s2_addr, s2_cqe}),
        .m_valid(out_valid),
        .m_ready(out_ready),
        .m_data (out_data),
        .level  (out_level)
    );

    assign out_pop = out_valid && out_ready;

    // The credit guarantees room (out_fifo_ready, checked by the bound checker); the command base
    // is 32-byte aligned; the modular difference is used for its sign only; the CQN travels
    // beside the request word
    wire unused_s2 = ^{out_fifo_ready, out_level, s_cqcmd_base[4:0], seq_diff[14:0],
        s2_req_reg[R_CQN+:16]};

    // ---------------------------------------------------------------------------------------------
    // QP error path
    // ---------------------------------------------------------------------------------------------
    wire qpevt_valid;
    wire qpevt_ready;
    wire [15:0] qpevt_qpn;
    wire [`OMR_CQS_W-1:0] qpevt_cause;
    wire qperr_absorbed;

    omr_completion_qperr #(
        .NUM_SRC(NUM_QPERR),
        .QPN_W  (QPN_W)
    ) u_qperr (
        .clk            (clk),
        .rst            (rst),
        .s_qperr_valid  (s_qperr_valid),
        .s_qperr_ready  (s_qperr_ready),
        .s_qperr_qpn    (s_qperr_qpn),
        .s_qperr_status (s_qperr_status),
        .s_qpcfg_valid  (s_qpcfg_valid),
        .s_qpcfg_qpn    (s_qpcfg_qpn),
        .m_ctx_req_valid(m_ctx_req_valid),
        .m_ctx_req_ready(m_ctx_req_ready),
        .m_ctx_req_qpn  (m_ctx_req_qpn),
        .m_ctx_req_write(m_ctx_req_write),
        .m_ctx_req_op   (m_ctx_req_op),
        .m_ctx_req_wmask(m_ctx_req_wmask),
        .m_ctx_req_wdata(m_ctx_req_wdata),
        .m_ctx_req_tag  (m_ctx_req_tag),
        .m_evt_valid    (qpevt_valid),
        .m_evt_ready    (qpevt_ready),
        .m_evt_qpn      (qpevt_qpn),
        .m_evt_cause    (qpevt_cause),
        .m_flush_valid  (m_flush_valid),
        .m_flush_ready  (m_flush_ready),
        .m_flush_qpn    (m_flush_qpn),
        .m_flush_status (m_flush_status),
        .evt_absorbed   (qperr_absorbed)
    );

    // An absorbed report is counted by the bound checker only (the event bits are all in use)
    wire        unused_absorbed = qperr_absorbed;

    // ---------------------------------------------------------------------------------------------
    // Write-out, interrupts, event queue
    // ---------------------------------------------------------------------------------------------
    wire        wr_err_valid;
    wire        evt_fire;
    wire        evt_queued;
    wire        head_aeq;
    wire [ 7:0] aeq_a_code = cqe_invalid ? AEQ_CQ_INVALID : AEQ_CQ_OVERFLOW;
    wire [31:0] aeq_a_data = {aeq_a_code, 8'd0, s1_cqn_reg};

    omr_completion_out #(
        .DATA_W    (DATA_W),
        .MAX_WR_OUT(MAX_WR_OUT),
        .AEQ_DEPTH (AEQ_DEPTH)
    ) u_out (
        .clk               (clk),
        .rst               (rst),
        .s_cqe_valid       (out_valid),
        .s_cqe_ready       (out_ready),
        .s_cqe_cqn         (out_data[OUT_W-1-:16]),
        .s_cqe_irq_en      (out_data[OUT_W-17]),
        .s_cqe_vector      (out_data[OUT_W-18-:3]),
        .s_cqe_addr        (out_data[`OMR_CQE_W+:`OMR_ADDR_W]),
        .s_cqe_data        (out_data[`OMR_CQE_W-1:0]),
        .cq_evt_valid      (cqe_invalid || ovf_first),
        .cq_evt_data       (aeq_a_data),
        .cq_err_set        ({cqe_invalid, cqe_full}),
        .cq_err_cqn        (s1_cqn_reg),
        .s_qpevt_valid     (qpevt_valid),
        .s_qpevt_ready     (qpevt_ready),
        .s_qpevt_qpn       (qpevt_qpn),
        .s_qpevt_cause     (qpevt_cause),
        .m_wr_req_valid    (m_wr_req_valid),
        .m_wr_req_ready    (m_wr_req_ready),
        .m_wr_req_addr     (m_wr_req_addr),
        .m_wr_req_len      (m_wr_req_len),
        .m_wr_req_tag      (m_wr_req_tag),
        .m_wr_data_valid   (m_wr_data_valid),
        .m_wr_data_ready   (m_wr_data_ready),
        .m_wr_data_data    (m_wr_data_data),
        .m_wr_data_last    (m_wr_data_last),
        .s_wr_rsp_valid    (s_wr_rsp_valid),
        .s_wr_rsp_ready    (s_wr_rsp_ready),
        .s_wr_rsp_tag      (s_wr_rsp_tag),
        .s_wr_rsp_err      (s_wr_rsp_err),
        .cfg_irq_mod_count (cfg_irq_mod_count),
        .cfg_irq_mod_timer (cfg_irq_mod_timer),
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
        .irq               (irq),
        .wr_err_valid      (wr_err_valid),
        .evt_fire          (evt_fire),
        .evt_queued        (evt_queued),
        .head_aeq          (head_aeq)
    );

    // The head selection is observed by the bound checker only
    wire unused_head_aeq = head_aeq;

    // ---------------------------------------------------------------------------------------------
    // Events (registered)
    // ---------------------------------------------------------------------------------------------
    reg [`OMR_EVT_UNIT_W-1:0] evt_reg;
    wire [`OMR_EVT_UNIT_W-1:0] evt_next = {
        rq_valid && !rq_reached,
        evt_queued,
        evt_fire,
        wr_err_valid,
        cqe_invalid,
        cqe_full,
        cqe_write && (s1_kind_reg == K_RECV),
        cqe_write && (s1_kind_reg == K_SEND)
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
