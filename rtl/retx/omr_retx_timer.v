// omr_retx_timer: retransmit timer wheel. On chip per QP only an armed bit (16 to a word of the
// armed RAM) and a next pointer linking the armed QPs of each of the SLOTS slots (slot heads in
// their own RAM; the last entry points to itself); the timer's fields (state, kind, round group)
// are in QP context word 15, kept by the requester ACK handling. An arm (s_tmr_arm, segmenter)
// or a link command (s_tmr_cmd, ACK handling) links a QP that is not armed, 2^min(k, LINK_K) + 1
// slots past the tick position (longer timers are checked every 2^LINK_K ticks); either is
// dropped for an armed QP. Every cfg_retx_tick cycles one slot is visited:
// its list is taken whole and walked one entry every second cycle; each entry is unarmed and
// handed to the ACK handling as a timer check (m_tmr_fire, through a FIRE_DEPTH FIFO), which
// decides from the context and links the QP again when its timer is to go on.
// Pipeline: one operation per cycle (init, visit, walk step, link) through S0 (read the armed
// word and the next pointer), S1 (forward, apply the rule, register the next pointer), S2 (write
// the armed word, read the slot head, push a check) and S3 (forward, link or take the list). No
// RAM output addresses a RAM in the same cycle. now: the tick position (ticks counted), for the
// ACK handling's round groups.
// Latency: tick to the first check of its slot on m_tmr_fire_valid 8 cycles.
// Handshakes: valid/ready; s_tmr_arm_ready and s_tmr_cmd_ready are grants of the issue arbiter
// (they depend on their valid) and are low during the init walk; a full fire FIFO holds the walk
// only. After reset the slot heads and armed words are cleared (max(SLOTS, NUM_QP/16) cycles).
`default_nettype none

`include "omr_defs.vh"

module omr_retx_timer #(
    parameter QPN_W      = 14,    // QPN width, 5 to 14 (NUM_QP = 2^QPN_W, two armed words or more)
    parameter SLOTS      = 1024,  // wheel slots, power of two, 16 to 4096
    parameter FIRE_DEPTH = 4,     // fire (timer check) FIFO entries, 2 to 16
    parameter LINK_K     = 8      // longest link 2^LINK_K ticks, 2 to log2(SLOTS) - 2
) (
    // Clock and reset
    input  wire             clk,
    input  wire             rst,
    // Configuration: core_clk cycles per tick, 0 = wheel stopped
    input  wire [     15:0] cfg_retx_tick,
    // Arm from the segmenter (end of a turn that sent packets)
    input  wire             s_tmr_arm_valid,
    output wire             s_tmr_arm_ready,
    input  wire [QPN_W-1:0] s_tmr_arm_qpn,
    input  wire [      4:0] s_tmr_arm_code,
    // Link commands from the requester ACK handling (result of a timer check)
    input  wire             s_tmr_cmd_valid,
    output wire             s_tmr_cmd_ready,
    input  wire [QPN_W-1:0] s_tmr_cmd_qpn,
    input  wire [      4:0] s_tmr_cmd_k,
    // Timer checks to the requester ACK handling
    output wire             m_tmr_fire_valid,
    input  wire             m_tmr_fire_ready,
    output wire [QPN_W-1:0] m_tmr_fire_qpn,
    // Tick position, counter events and status
    output wire [     31:0] now,
    output wire [      3:0] evt,
    output wire             init_done
);

    localparam NUM_QP = 1 << QPN_W;
    localparam SLOT_W = $clog2(SLOTS);
    localparam K_W = 5;
    localparam LANE_W = 4;
    localparam PACK = 1 << LANE_W;
    localparam NUM_WORDS = NUM_QP / PACK;
    localparam WA_W = QPN_W - LANE_W;
    // Slot head: {valid, qpn}
    localparam HEAD_W = 1 + QPN_W;
    // Pending ticks: at most SLOTS/2 - 2 (and 255), so that a link at 2^k + 1 slots past the tick
    // position, k < log2(SLOTS), stays within one round of the visits still to come
    localparam PEND_W = 8;
    localparam integer PEND_MAX_I = (SLOTS / 2 - 2 < 255) ? SLOTS / 2 - 2 : 255;
    localparam [PEND_W-1:0] PEND_MAX = PEND_MAX_I[PEND_W-1:0];
    localparam POS_W = 32;
    // Init walk over max(SLOTS, NUM_WORDS) addresses
    localparam INIT_N = (SLOTS > NUM_WORDS) ? SLOTS : NUM_WORDS;
    localparam INIT_W = $clog2(INIT_N);
    localparam integer INIT_LAST_I = INIT_N - 1;
    localparam [INIT_W-1:0] INIT_LAST = INIT_LAST_I[INIT_W-1:0];
    localparam [INIT_W:0] NUM_WORDS_L = NUM_WORDS[INIT_W:0];
    localparam [INIT_W:0] SLOTS_L = SLOTS[INIT_W:0];
    localparam [K_W-1:0] LINK_K_K = LINK_K[K_W-1:0];
    // Operations
    localparam [1:0] OP_LINK = 2'd0;  // arm or link command
    localparam [1:0] OP_WALK = 2'd1;  // one entry of the visited slot's list
    localparam [1:0] OP_VISIT = 2'd2;  // take the list of slot cur + 1
    localparam LVL_W = $clog2(FIRE_DEPTH + 1);
    localparam [LVL_W-1:0] FIRE_DEPTH_L = FIRE_DEPTH[LVL_W-1:0];

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (QPN_W < LANE_W + 1 || QPN_W > 14) begin : g_bad_qpn_w
            omr_param_error_retx_timer_qpn_w u_error ();
        end
        if (SLOTS < 16 || SLOTS > 4096 || (SLOTS & (SLOTS - 1)) != 0) begin : g_bad_slots
            omr_param_error_retx_timer_slots u_error ();
        end
        if (FIRE_DEPTH < 2 || FIRE_DEPTH > 16) begin : g_bad_fire_depth
            omr_param_error_retx_timer_fire_depth u_error ();
        end
        if (LINK_K < 2 || LINK_K > SLOT_W - 2) begin : g_bad_link_k
            omr_param_error_retx_timer_link_k u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Init walk: one slot head and one armed word cleared per cycle
    // ---------------------------------------------------------------------------------------------
    reg               init_busy_reg;
    reg  [INIT_W-1:0] init_addr_reg;
    wire              running = !init_busy_reg;

    always @(posedge clk) begin
        if (rst) begin
            init_busy_reg <= 1'b1;
            init_addr_reg <= {INIT_W{1'b0}};
        end else if (init_busy_reg) begin
            init_addr_reg <= init_addr_reg + 1'b1;
            if (init_addr_reg == INIT_LAST) begin
                init_busy_reg <= 1'b0;
            end
        end
    end

    assign init_done = running;

    wire init_arm_we = init_busy_reg && ({1'b0, init_addr_reg} < NUM_WORDS_L);
    wire init_head_we = init_busy_reg && ({1'b0, init_addr_reg} < SLOTS_L);

    // ---------------------------------------------------------------------------------------------
    // Tick divider and pending ticks
    // ---------------------------------------------------------------------------------------------
    reg [15:0] tick_cnt_reg;
    reg [PEND_W-1:0] pend_reg;
    // A tick ends at a count of cfg_retx_tick - 1 or more, so a tick lowered below the running
    // count ends at once instead of waiting for the count to wrap
    wire tick = running && (cfg_retx_tick != 16'd0) && (tick_cnt_reg >= (cfg_retx_tick - 16'd1));
    wire issue_visit;

    always @(posedge clk) begin
        if (rst) begin
            tick_cnt_reg <= 16'd0;
        end else if (tick || (cfg_retx_tick == 16'd0)) begin
            tick_cnt_reg <= 16'd0;
        end else if (running) begin
            tick_cnt_reg <= tick_cnt_reg + 16'd1;
        end
    end

    wire             tick_lost = tick && !issue_visit && (pend_reg == PEND_MAX);

    // Tick position: ticks counted (lost ones excluded); the visits follow it pend_reg behind
    reg  [POS_W-1:0] tpos_reg;

    always @(posedge clk) begin
        if (rst) begin
            tpos_reg <= {POS_W{1'b0}};
        end else if (tick && !tick_lost) begin
            tpos_reg <= tpos_reg + 1'b1;
        end
    end

    assign now = tpos_reg;

    always @(posedge clk) begin
        if (rst) begin
            pend_reg <= {PEND_W{1'b0}};
        end else if (tick && !issue_visit && !tick_lost) begin
            pend_reg <= pend_reg + 1'b1;
        end else if (!tick && issue_visit) begin
            pend_reg <= pend_reg - 1'b1;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Wheel position: cur (slot whose visit started last), walk state
    // ---------------------------------------------------------------------------------------------
    reg  [SLOT_W-1:0] cur_reg;
    reg               walk_busy_reg;  // a visit issued, its walk not yet ended
    reg               walk_ptr_valid_reg;  // walk_ptr_reg names the next entry to walk
    reg  [ QPN_W-1:0] walk_ptr_reg;
    wire [SLOT_W-1:0] visit_slot = cur_reg + 1'b1;

    always @(posedge clk) begin
        if (rst) begin
            cur_reg <= {SLOT_W{1'b0}};
        end else if (issue_visit) begin
            cur_reg <= visit_slot;
        end
    end

    // Link slot from the tick position's slot: + 2^min(k, LINK_K) + 1
    function [SLOT_W-1:0] link_slot;
        input [SLOT_W-1:0] cur;
        input [K_W-1:0] k;
        reg [K_W-1:0] kl;
        begin
            kl        = (k < LINK_K_K) ? k : LINK_K_K;
            link_slot = cur + ({{(SLOT_W - 1) {1'b0}}, 1'b1} << kl) + 1'b1;
        end
    endfunction

    // ---------------------------------------------------------------------------------------------
    // Stage S0: issue arbiter (init > visit > walk step > command / arm, round-robin)
    // ---------------------------------------------------------------------------------------------
    reg p1_valid_reg;
    reg [1:0] p1_op_reg;
    reg p2_valid_reg;
    reg [1:0] p2_op_reg;
    reg p2_fire_reg;
    wire [LVL_W-1:0] fire_level;
    wire [       1:0] walk_in_flight = {1'b0, p1_valid_reg && (p1_op_reg == OP_WALK)} +
        {1'b0, p2_valid_reg && (p2_op_reg == OP_WALK)};
    wire fire_room = ({1'b0, fire_level} + {{LVL_W - 1{1'b0}}, walk_in_flight}) <
        {1'b0, FIRE_DEPTH_L};

    assign issue_visit = running && (pend_reg != {PEND_W{1'b0}} || tick) && !walk_busy_reg;
    wire issue_walk = running && walk_ptr_valid_reg && fire_room;
    wire can_take = running && !issue_visit && !issue_walk;
    reg  last_cmd_reg;  // the last input taken was a command: an arm goes first next
    wire take_cmd = can_take && s_tmr_cmd_valid && !(s_tmr_arm_valid && last_cmd_reg);
    wire take_arm = can_take && s_tmr_arm_valid && !take_cmd;

    assign s_tmr_cmd_ready = take_cmd;
    assign s_tmr_arm_ready = take_arm;

    always @(posedge clk) begin
        if (rst) begin
            last_cmd_reg <= 1'b0;
        end else if (take_cmd || take_arm) begin
            last_cmd_reg <= take_cmd;
        end
    end

    // Normalized input: a link with exponent k (an arm with code 0 links nothing)
    wire             in_link = take_arm ? (s_tmr_arm_code != 5'd0) : 1'b1;
    wire [  K_W-1:0] in_k = take_arm ? (s_tmr_arm_code - 1'b1) : s_tmr_cmd_k;
    wire [QPN_W-1:0] in_qpn = take_arm ? s_tmr_arm_qpn : s_tmr_cmd_qpn;

    wire             issue = issue_visit || issue_walk || take_cmd || take_arm;
    wire [QPN_W-1:0] issue_qpn = issue_walk ? walk_ptr_reg : in_qpn;
    wire             issue_reads = issue_walk || take_cmd || take_arm;

    reg  [QPN_W-1:0] p1_qpn_reg;
    reg              p1_link_reg;
    reg  [  K_W-1:0] p1_k_reg;

    always @(posedge clk) begin
        if (rst) begin
            p1_valid_reg <= 1'b0;
        end else begin
            p1_valid_reg <= issue;
        end
    end

    always @(posedge clk) begin
        if (issue) begin
            p1_op_reg   <= issue_visit ? OP_VISIT : (issue_walk ? OP_WALK : OP_LINK);
            p1_qpn_reg  <= issue_qpn;
            p1_link_reg <= in_link && !issue_visit && !issue_walk;
            p1_k_reg    <= in_k;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // RAMs: armed words (read S0, write S2), next pointers (read S0, write S3), slot heads (read
    // S2, write S3)
    // ---------------------------------------------------------------------------------------------
    wire              arm_we;
    wire [  WA_W-1:0] arm_waddr;
    wire [  PACK-1:0] arm_wdata;
    wire [  PACK-1:0] arm_rdata;
    wire              nxt_we;
    wire [ QPN_W-1:0] nxt_waddr;
    wire [ QPN_W-1:0] nxt_wdata;
    wire [ QPN_W-1:0] nxt_rdata;
    wire              head_we;
    wire [SLOT_W-1:0] head_waddr;
    wire [HEAD_W-1:0] head_wdata;
    wire              head_re;
    wire [SLOT_W-1:0] head_raddr;
    wire [HEAD_W-1:0] head_rdata;

    omr_ram_1r1w #(
        .WIDTH(PACK),
        .DEPTH(NUM_WORDS)
    ) u_arm_ram (
        .clk    (clk),
        .wr_en  (arm_we),
        .wr_addr(arm_waddr),
        .wr_data(arm_wdata),
        .rd_en  (issue_reads),
        .rd_addr(issue_qpn[QPN_W-1:LANE_W]),
        .rd_data(arm_rdata)
    );

    omr_ram_1r1w #(
        .WIDTH(QPN_W),
        .DEPTH(NUM_QP)
    ) u_next_ram (
        .clk    (clk),
        .wr_en  (nxt_we),
        .wr_addr(nxt_waddr),
        .wr_data(nxt_wdata),
        .rd_en  (issue_walk),
        .rd_addr(walk_ptr_reg),
        .rd_data(nxt_rdata)
    );

    omr_ram_1r1w #(
        .WIDTH(HEAD_W),
        .DEPTH(SLOTS)
    ) u_head_ram (
        .clk    (clk),
        .wr_en  (head_we),
        .wr_addr(head_waddr),
        .wr_data(head_wdata),
        .rd_en  (head_re),
        .rd_addr(head_raddr),
        .rd_data(head_rdata)
    );

    // ---------------------------------------------------------------------------------------------
    // Stage S1: forward the armed word, apply the link or the walk rule
    // ---------------------------------------------------------------------------------------------
    reg  [  WA_W-1:0] p2_waddr_reg;
    reg               p2_we_reg;
    reg  [  PACK-1:0] p2_word_reg;
    reg               p3_valid_reg;
    reg  [  WA_W-1:0] p3_waddr_reg;
    reg               p3_we_reg;
    reg  [  PACK-1:0] p3_word_reg;

    wire [  WA_W-1:0] p1_waddr = p1_qpn_reg[QPN_W-1:LANE_W];
    wire [LANE_W-1:0] p1_lane = p1_qpn_reg[LANE_W-1:0];
    // p2 writes its word in this cycle, after p1's read; p3 wrote it in p1's read cycle
    wire              fwd2 = p2_valid_reg && p2_we_reg && (p2_waddr_reg == p1_waddr);
    wire              fwd3 = p3_valid_reg && p3_we_reg && (p3_waddr_reg == p1_waddr);
    wire [  PACK-1:0] p1_word = fwd2 ? p2_word_reg : (fwd3 ? p3_word_reg : arm_rdata);
    wire              e_armed = p1_word[p1_lane];
    wire              is_link = p1_valid_reg && (p1_op_reg == OP_LINK);
    wire              is_walk = p1_valid_reg && (p1_op_reg == OP_WALK);
    wire              is_visit = p1_valid_reg && (p1_op_reg == OP_VISIT);
    wire              walk_last = (nxt_rdata == p1_qpn_reg);

    // A link of a QP not armed arms and links it; a walk step unarms the entry and checks it
    wire              s1_link = is_link && p1_link_reg && !e_armed;
    wire              s1_fire = is_walk;
    wire              s1_we = s1_link || is_walk;

    // New word: the lane of p1's QP replaced
    reg  [  PACK-1:0] s1_word;

    always @* begin
        s1_word          = p1_word;
        s1_word[p1_lane] = s1_link;
    end

    // Walk pointer: the next entry, registered before it addresses the next-pointer RAM
    wire             visit_take;
    wire             visit_empty;
    wire [QPN_W-1:0] visit_head;

    always @(posedge clk) begin
        if (rst) begin
            walk_busy_reg      <= 1'b0;
            walk_ptr_valid_reg <= 1'b0;
        end else begin
            if (issue_visit) begin
                walk_busy_reg <= 1'b1;
            end else if ((is_walk && walk_last) || visit_empty) begin
                walk_busy_reg <= 1'b0;
            end
            if (issue_walk) begin
                walk_ptr_valid_reg <= 1'b0;
            end else if ((is_walk && !walk_last) || visit_take) begin
                walk_ptr_valid_reg <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (is_walk) begin
            walk_ptr_reg <= nxt_rdata;
        end else if (visit_take) begin
            walk_ptr_reg <= visit_head;
        end
    end

    reg [ QPN_W-1:0] p2_qpn_reg;
    reg              p2_link_reg;
    reg [SLOT_W-1:0] p2_slot_reg;

    always @(posedge clk) begin
        if (rst) begin
            p2_valid_reg <= 1'b0;
        end else begin
            p2_valid_reg <= p1_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (p1_valid_reg) begin
            p2_op_reg    <= p1_op_reg;
            p2_qpn_reg   <= p1_qpn_reg;
            p2_waddr_reg <= p1_waddr;
            p2_we_reg    <= s1_we;
            p2_word_reg  <= s1_word;
            p2_link_reg  <= s1_link;
            p2_fire_reg  <= s1_fire;
            p2_slot_reg  <= is_visit ? cur_reg : link_slot(tpos_reg[SLOT_W-1:0], p1_k_reg);
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Stage S2: write the armed word, read the slot head, push a check
    // ---------------------------------------------------------------------------------------------
    wire p2_visit = p2_valid_reg && (p2_op_reg == OP_VISIT);

    assign arm_we     = init_arm_we || (p2_valid_reg && p2_we_reg);
    assign arm_waddr  = init_busy_reg ? init_addr_reg[WA_W-1:0] : p2_waddr_reg;
    assign arm_wdata  = init_busy_reg ? {PACK{1'b0}} : p2_word_reg;
    assign head_re    = p2_valid_reg && (p2_link_reg || p2_visit);
    assign head_raddr = p2_slot_reg;

    wire fire_push = p2_valid_reg && p2_fire_reg;
    wire fire_s_ready;

    omr_fifo_sync #(
        .WIDTH(QPN_W),
        .DEPTH(FIRE_DEPTH)
    ) u_fire_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(fire_push),
        .s_ready(fire_s_ready),
        .s_data (p2_qpn_reg),
        .m_valid(m_tmr_fire_valid),
        .m_ready(m_tmr_fire_ready),
        .m_data (m_tmr_fire_qpn),
        .level  (fire_level)
    );

    reg [ QPN_W-1:0] p3_qpn_reg;
    reg              p3_link_reg;
    reg              p3_visit_reg;
    reg [SLOT_W-1:0] p3_slot_reg;

    always @(posedge clk) begin
        if (rst) begin
            p3_valid_reg <= 1'b0;
        end else begin
            p3_valid_reg <= p2_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (p2_valid_reg) begin
            p3_qpn_reg   <= p2_qpn_reg;
            p3_waddr_reg <= p2_waddr_reg;
            p3_we_reg    <= p2_we_reg;
            p3_word_reg  <= p2_word_reg;
            p3_link_reg  <= p2_link_reg;
            p3_visit_reg <= p2_visit;
            p3_slot_reg  <= p2_slot_reg;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Stage S3: forward the slot head, link the entry or take the visited list
    // ---------------------------------------------------------------------------------------------
    reg hw_valid_reg;  // slot head written in the previous cycle
    reg [SLOT_W-1:0] hw_slot_reg;
    reg [HEAD_W-1:0] hw_data_reg;
    wire p3_link = p3_valid_reg && p3_link_reg;
    wire p3_visit = p3_valid_reg && p3_visit_reg;
    wire [HEAD_W-1:0] p3_head = (hw_valid_reg && hw_slot_reg == p3_slot_reg) ? hw_data_reg :
        head_rdata;
    wire p3_head_valid = p3_head[QPN_W];

    assign visit_take  = p3_visit && p3_head_valid;
    assign visit_empty = p3_visit && !p3_head_valid;
    assign visit_head  = p3_head[QPN_W-1:0];

    assign nxt_we      = p3_link;
    assign nxt_waddr   = p3_qpn_reg;
    assign nxt_wdata   = p3_head_valid ? p3_head[QPN_W-1:0] : p3_qpn_reg;

    wire              s3_head_we = p3_link || p3_visit;
    wire [HEAD_W-1:0] s3_head = p3_link ? {1'b1, p3_qpn_reg} : {HEAD_W{1'b0}};

    assign head_we    = init_head_we || s3_head_we;
    assign head_waddr = init_busy_reg ? init_addr_reg[SLOT_W-1:0] : p3_slot_reg;
    assign head_wdata = init_busy_reg ? {HEAD_W{1'b0}} : s3_head;

    always @(posedge clk) begin
        if (rst) begin
            hw_valid_reg <= 1'b0;
        end else begin
            hw_valid_reg <= s3_head_we;
        end
    end

    always @(posedge clk) begin
        if (s3_head_we) begin
            hw_slot_reg <= p3_slot_reg;
            hw_data_reg <= s3_head;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Counter events: 0 check taken by the ACK handling, 1 link dropped (QP already armed),
    // 2 tick lost, 3 walk held for a full fire FIFO
    // ---------------------------------------------------------------------------------------------
    reg [3:0] evt_reg;

    always @(posedge clk) begin
        if (rst) begin
            evt_reg <= 4'd0;
        end else begin
            evt_reg[0] <= m_tmr_fire_valid && m_tmr_fire_ready;
            evt_reg[1] <= is_link && p1_link_reg && e_armed;
            evt_reg[2] <= tick_lost;
            evt_reg[3] <= running && walk_ptr_valid_reg && !fire_room;
        end
    end

    assign evt = evt_reg;

    // The fire FIFO always has room for a push (fire_room reserves it at issue)
    wire unused_ok = &{1'b0, fire_s_ready};

endmodule

`default_nettype wire
