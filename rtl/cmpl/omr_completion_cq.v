// omr_completion_cq: CQ context pipeline of the completion unit. Send and receive CQE requests
// wait in their own queues (receive CQEs until scatter_done_seq reaches their wait_seq, 16-bit
// modular compare, so their message's payload writes have their responses); CQ commands
// (create, read answered on cqrsp, destroy, set consumer index) go first. S0 arbitrates (command
// > send/receive round robin) and reads the CQ context RAM; S1 checks the CQ and writes the
// updated context (one-deep bypass for back-to-back requests to one CQ): an invalid or disabled
// CQ drops the CQE, a full CQ drops it and sets the overflow flag (never overwrites); S2 forms
// the CQE address and the 32-byte image (owner bit 1 on the ring's first pass). A CQE is issued
// at S0 only with a credit of the output queue (OUT_DEPTH entries, outside this module; out_pop
// returns one, as does a drop at S1), so S1 and S2 never stall, and only while evt_room says the
// event queue can take the event the CQE may raise at S1. One request per cycle.
// After reset an init walk clears every context (NUM_CQ cycles); init_done then rises.
// Latency: request to m_img_valid 3 cycles (queue, S0/S1, S2) with empty queues.
// Outputs: m_img (no ready; the credit guarantees room), CQ events {code, CQN} for the event
// queue and the CQ error status, and per-cycle event bits.
`default_nettype none
`include "omr_defs.vh"

module omr_completion_cq #(
    parameter NUM_CQ     = 1024,
    parameter CQN_W      = 10,
    parameter QPN_W      = 14,
    parameter SCQE_DEPTH = 4,
    parameter RCQE_DEPTH = 16,
    parameter OUT_DEPTH  = 4
) (
    // Clock and reset
    input  wire                      clk,
    input  wire                      rst,
    // Send CQE requests (requester ACK handling)
    input  wire                      s_scqe_valid,
    output wire                      s_scqe_ready,
    input  wire [    `OMR_CQN_W-1:0] s_scqe_cqn,
    input  wire [         QPN_W-1:0] s_scqe_qpn,
    input  wire [   `OMR_WRID_W-1:0] s_scqe_wr_id,
    input  wire [`OMR_MSG_LEN_W-1:0] s_scqe_byte_len,
    input  wire [    `OMR_IMM_W-1:0] s_scqe_imm,
    input  wire [               7:0] s_scqe_op,
    input  wire [    `OMR_CQS_W-1:0] s_scqe_status,
    input  wire [               7:0] s_scqe_flags,
    input  wire [`OMR_SEG_IDX_W-1:0] s_scqe_wqe_idx,
    input  wire [              15:0] s_scqe_wait_seq,
    // Receive CQE requests (responder)
    input  wire                      s_rcqe_valid,
    output wire                      s_rcqe_ready,
    input  wire [    `OMR_CQN_W-1:0] s_rcqe_cqn,
    input  wire [         QPN_W-1:0] s_rcqe_qpn,
    input  wire [   `OMR_WRID_W-1:0] s_rcqe_wr_id,
    input  wire [`OMR_MSG_LEN_W-1:0] s_rcqe_byte_len,
    input  wire [    `OMR_IMM_W-1:0] s_rcqe_imm,
    input  wire [               7:0] s_rcqe_op,
    input  wire [    `OMR_CQS_W-1:0] s_rcqe_status,
    input  wire [               7:0] s_rcqe_flags,
    input  wire [`OMR_SEG_IDX_W-1:0] s_rcqe_wqe_idx,
    input  wire [              15:0] s_rcqe_wait_seq,
    // Completed scatter write requests (DMA engine), modulo 2^16
    input  wire [              15:0] scatter_done_seq,
    // CQ commands from the register file and answers to read commands
    input  wire                      s_cqcmd_valid,
    output wire                      s_cqcmd_ready,
    input  wire [               1:0] s_cqcmd_op,
    input  wire [         CQN_W-1:0] s_cqcmd_cqn,
    input  wire [   `OMR_ADDR_W-1:0] s_cqcmd_base,
    input  wire [               3:0] s_cqcmd_log_size,
    input  wire [               2:0] s_cqcmd_vector,
    input  wire                      s_cqcmd_irq_en,
    input  wire [ `OMR_CQ_IDX_W-1:0] s_cqcmd_ci,
    output wire                      m_cqrsp_valid,
    input  wire                      m_cqrsp_ready,
    output wire [ `OMR_CQ_IDX_W-1:0] m_cqrsp_pi,
    output wire [ `OMR_CQ_IDX_W-1:0] m_cqrsp_ci,
    output wire                      m_cqrsp_enabled,
    output wire                      m_cqrsp_overflow,
    output wire                      m_cqrsp_irq_en,
    output wire [               3:0] m_cqrsp_log_size,
    output wire [               2:0] m_cqrsp_vector,
    // Output queue: CQE image pushes and pops (the pop returns a credit)
    output wire                      m_img_valid,
    output wire [    `OMR_CQN_W-1:0] m_img_cqn,
    output wire                      m_img_irq_en,
    output wire [               2:0] m_img_vector,
    output wire [   `OMR_ADDR_W-1:0] m_img_addr,
    output wire [    `OMR_CQE_W-1:0] m_img_cqe,
    input  wire                      out_pop,
    // The event queue has room for the event the issued CQE may raise at S1
    input  wire                      evt_room,
    // CQ events {code, CQN} (overflow on the first drop, invalid CQ on every drop) and the CQ
    // error status bits {invalid, overflow} with the CQN
    output wire                      cq_evt_valid,
    output wire [              31:0] cq_evt_data,
    output wire [               1:0] cq_err_set,
    output wire [    `OMR_CQN_W-1:0] cq_err_cqn,
    // Initialization done; event bits {receive head waiting, CQE dropped (invalid), CQE dropped
    // (full), receive CQE written, send CQE written}
    output wire                      init_done,
    output wire [               4:0] evt_cq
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
    // Output queue credits
    localparam CREDIT_W = $clog2(OUT_DEPTH + 1);
    localparam [CREDIT_W-1:0] CREDIT_INIT = OUT_DEPTH;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((CQN_W < 1) || (CQN_W > `OMR_CQN_W) || (NUM_CQ != (1 << CQN_W))) begin : g_bad_cq
            omr_param_error_completion_num_cq u_error ();
        end
        if ((QPN_W < 1) || (QPN_W > `OMR_QPN_FIELD_W)) begin : g_bad_qpn_w
            omr_param_error_completion_qpn_w u_error ();
        end
        if ((SCQE_DEPTH < 2) || (RCQE_DEPTH < 2) || (OUT_DEPTH < 2)) begin : g_bad_depth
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
    // A CQE may raise one event at S1, the cycle after its issue, which the event queue must take
    // (evt_room; a command raises none)
    wire cqe_issue = !cmd_issue && init_done_reg && (credit_reg != 0) && evt_room &&
        (pick_send || pick_recv);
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

    assign m_img_valid  = s2_valid_reg;
    assign m_img_cqn    = s2_cqn_reg;
    assign m_img_irq_en = s2_irq_en_reg;
    assign m_img_vector = s2_vec_reg;
    assign m_img_addr   = s2_addr;
    assign m_img_cqe    = s2_cqe;

    // CQ events and error status of S1
    wire [7:0] cq_evt_code = cqe_invalid ? AEQ_CQ_INVALID : AEQ_CQ_OVERFLOW;

    assign cq_evt_valid = cqe_invalid || ovf_first;
    assign cq_evt_data = {cq_evt_code, 8'd0, s1_cqn_reg};
    assign cq_err_set = {cqe_invalid, cqe_full};
    assign cq_err_cqn = s1_cqn_reg;
    assign evt_cq = {
        rq_valid && !rq_reached,
        cqe_invalid,
        cqe_full,
        cqe_write && (s1_kind_reg == K_RECV),
        cqe_write && (s1_kind_reg == K_SEND)
    };

    // The command base is 32-byte aligned; the modular difference is used for its sign only;
    // the CQN travels beside the request word
    wire unused_s2 = ^{s_cqcmd_base[4:0], seq_diff[14:0], s2_req_reg[R_CQN+:16]};

endmodule

`default_nettype wire
