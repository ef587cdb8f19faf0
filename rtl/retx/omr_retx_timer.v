// omr_retx_timer: retransmit timer wheel. On chip per QP only an armed bit (16 to a word of the
// armed RAM) and a next pointer linking the armed QPs of each of the SLOTS slots (slot heads in
// their own RAM; the last entry points to itself); the timer's fields (state, kind, round group)
// are in QP context word 15, kept by the requester ACK handling. An arm (s_tmr_arm, segmenter)
// or a link command (s_tmr_cmd, ACK handling) links a QP that is not armed, 2^min(k, LINK_K) + 1
// slots past the tick position (longer timers are checked every 2^LINK_K ticks); either is
// dropped for an armed QP. Every cfg_retx_tick cycles one slot is visited: its list is taken
// whole and walked one entry every second cycle; each entry is unarmed and handed to the ACK
// handling as a timer check (m_tmr_fire, through a FIRE_DEPTH FIFO with ended bits).
// QP notice (s_qpcfg): the reset or init state puts an armed QP into the stale table
// (STALE_ENTRIES): its walk step checks nothing and links the QP again only for an arm or link
// taken meanwhile; checks of the QP in the fire FIFO, and an arm or link presented then, end.
// Pipeline: one operation per cycle (init, notice, visit, walk step, link) through S0 (read the
// armed word and the next pointer), S1 (forward, apply the rule and the stale table), S2 (write
// the armed word, read the slot head, push a check) and S3 (link or take the list). No RAM output
// addresses a RAM in the same cycle. now: the tick position. Latency: tick to its slot's first
// check on m_tmr_fire_valid 8 cycles. Handshakes: valid/ready; s_tmr_arm_ready, s_tmr_cmd_ready
// are arbiter grants (they depend on their valid), low during the init walk (max(SLOTS,
// NUM_QP/16) cycles); s_qpcfg_ready is a register; a full fire FIFO holds the walk only.
// cfg_retx_tick is registered (a change applies one cycle later).
`default_nettype none

`include "omr_defs.vh"

module omr_retx_timer #(
    parameter QPN_W = 14,  // QPN width, 5 to 14 (NUM_QP = 2^QPN_W, two armed words or more)
    parameter SLOTS = 1024,  // wheel slots, power of two, 16 to 4096
    parameter FIRE_DEPTH = 4,  // fire (timer check) FIFO entries, 2 to 16
    parameter LINK_K = 8,  // longest link 2^LINK_K ticks, 2 to log2(SLOTS) - 2
    parameter STALE_ENTRIES = 4  // stale table entries (QPs ended while armed), 1 to 8
) (
    // Clock and reset
    input  wire                  clk,
    input  wire                  rst,
    // Configuration: core_clk cycles per tick, 0 = wheel stopped
    input  wire [          15:0] cfg_retx_tick,
    // Arm from the segmenter (end of a turn that sent packets)
    input  wire                  s_tmr_arm_valid,
    output wire                  s_tmr_arm_ready,
    input  wire [     QPN_W-1:0] s_tmr_arm_qpn,
    input  wire [           4:0] s_tmr_arm_code,
    // Link commands from the requester ACK handling (result of a timer check)
    input  wire                  s_tmr_cmd_valid,
    output wire                  s_tmr_cmd_ready,
    input  wire [     QPN_W-1:0] s_tmr_cmd_qpn,
    input  wire [           4:0] s_tmr_cmd_k,
    // QP notice (each write of context word 0): taken when valid and ready
    input  wire                  s_qpcfg_valid,
    output wire                  s_qpcfg_ready,
    input  wire [     QPN_W-1:0] s_qpcfg_qpn,
    input  wire [`OMR_QPS_W-1:0] s_qpcfg_state,
    // Timer checks to the requester ACK handling
    output wire                  m_tmr_fire_valid,
    input  wire                  m_tmr_fire_ready,
    output wire [     QPN_W-1:0] m_tmr_fire_qpn,
    // Tick position, counter events and status
    output wire [          31:0] now,
    output wire [           3:0] evt,
    output wire                  init_done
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
    localparam [1:0] OP_NOTICE = 2'd3;  // a QP notice that ends the QP's earlier life
    localparam ST_N = STALE_ENTRIES;
    localparam [SLOT_W:0] SLOTS_D = SLOTS[SLOT_W:0];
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
        if (STALE_ENTRIES < 1 || STALE_ENTRIES > 8) begin : g_bad_stale_entries
            omr_param_error_retx_timer_stale_entries u_error ();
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

    wire              init_arm_we = init_busy_reg && ({1'b0, init_addr_reg} < NUM_WORDS_L);
    wire              init_head_we = init_busy_reg && ({1'b0, init_addr_reg} < SLOTS_L);

    // ---------------------------------------------------------------------------------------------
    // Tick divider and pending ticks
    // ---------------------------------------------------------------------------------------------
    reg  [      15:0] tick_cnt_reg;
    reg  [PEND_W-1:0] pend_reg;
    // The tick setting is registered here: no path from it to the stream grants
    reg  [      15:0] cfg_tick_reg;
    wire              stopped = (cfg_tick_reg == 16'd0);
    // A tick ends at a count of the tick - 1 or more, so a tick lowered below the running count
    // ends at once instead of waiting for the count to wrap
    wire              tick = running && !stopped && (tick_cnt_reg >= (cfg_tick_reg - 16'd1));
    wire              issue_visit;

    always @(posedge clk) begin
        if (rst) begin
            cfg_tick_reg <= 16'd0;
        end else begin
            cfg_tick_reg <= cfg_retx_tick;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            tick_cnt_reg <= 16'd0;
        end else if (tick || stopped) begin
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
    // QP notice: input register, served (issued into S0) the cycle after it is taken
    // ---------------------------------------------------------------------------------------------
    wire             ntc_v;
    wire [QPN_W-1:0] ntc_qpn;
    reg              qpcfg_ready_reg;
    wire             ntc_take = s_qpcfg_valid && qpcfg_ready_reg;

    omr_qp_notice #(
        .QPN_W(QPN_W)
    ) u_notice (
        .clk      (clk),
        .rst      (rst),
        .s_valid  (ntc_take),
        .s_qpn    (s_qpcfg_qpn),
        .s_state  (s_qpcfg_state),
        .end_valid(ntc_v),
        .end_qpn  (ntc_qpn)
    );

    // ---------------------------------------------------------------------------------------------
    // Wheel position: cur (slot whose visit started last), walk state, sweep round
    // ---------------------------------------------------------------------------------------------
    reg  [SLOT_W-1:0] cur_reg;
    reg               walk_busy_reg;  // a visit issued, its walk not yet ended
    reg               walk_ptr_valid_reg;  // walk_ptr_reg names the next entry to walk
    reg  [ QPN_W-1:0] walk_ptr_reg;
    reg               walk_sweep_reg;  // the walk running is one of a sweep visit
    reg  [  SLOT_W:0] sweep_left_reg;  // sweep visits left in the sweep round
    wire [SLOT_W-1:0] visit_slot = cur_reg + 1'b1;
    wire              sweep = (sweep_left_reg != {(SLOT_W + 1) {1'b0}});
    wire              issue_sweep;
    wire              sweep_start;

    always @(posedge clk) begin
        if (rst) begin
            cur_reg <= {SLOT_W{1'b0}};
        end else if (issue_visit || issue_sweep) begin
            cur_reg <= visit_slot;
        end
    end

    // A sweep round visits every slot once (cur ends where it started) and links each entry
    // again into its own slot: it frees stale entries while the wheel is stopped
    always @(posedge clk) begin
        if (rst) begin
            sweep_left_reg <= {(SLOT_W + 1) {1'b0}};
        end else if (sweep_start) begin
            sweep_left_reg <= SLOTS_D;
        end else if (issue_sweep) begin
            sweep_left_reg <= sweep_left_reg - 1'b1;
        end
    end

    always @(posedge clk) begin
        if (issue_visit || issue_sweep) begin
            walk_sweep_reg <= issue_sweep;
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
    // Stage S0: issue arbiter (init > notice > visit > walk step > command / arm, round-robin)
    // ---------------------------------------------------------------------------------------------
    reg p1_valid_reg;
    reg [1:0] p1_op_reg;
    reg p2_valid_reg;
    reg [1:0] p2_op_reg;
    reg p2_fire_reg;
    wire [LVL_W-1:0] fire_level;
    wire fire_empty_next;
    wire [       1:0] walk_in_flight = {1'b0, p1_valid_reg && (p1_op_reg == OP_WALK)} +
        {1'b0, p2_valid_reg && (p2_op_reg == OP_WALK)};
    wire fire_room = ({1'b0, fire_level} + {{LVL_W - 1{1'b0}}, walk_in_flight}) <
        {1'b0, FIRE_DEPTH_L};
    wire st_free_any;
    reg ntc_wait_reg;  // a notice was presented and not taken in the previous cycle
    // A waiting notice that has its stale entry waits for an empty fire FIFO: walk steps hold
    wire walk_hold = ntc_wait_reg && st_free_any;

    assign issue_visit = running && !ntc_v && !sweep && (pend_reg != {PEND_W{1'b0}} || tick) &&
        !walk_busy_reg;
    assign issue_sweep = running && !ntc_v && sweep && !walk_busy_reg;
    // The wheel stopped and caught up, a notice waits for a stale entry: a sweep round frees one
    assign sweep_start = running && stopped && !sweep && (pend_reg == {PEND_W{1'b0}}) &&
        !walk_busy_reg && ntc_wait_reg && !st_free_any;
    wire issue_walk = running && !ntc_v && walk_ptr_valid_reg && fire_room && !walk_hold;
    wire can_take = running && !ntc_v && !issue_visit && !issue_sweep && !issue_walk;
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

    // An arm or a link command presented (valid, not taken) when a notice of its QP is served
    // belongs to the QP's earlier life: it is ended when taken (it links nothing and records no
    // pending link). The notice has S0 in its serving cycle, so neither is taken then.
    reg arm_end_reg;
    reg cmd_end_reg;

    always @(posedge clk) begin
        if (rst) begin
            arm_end_reg <= 1'b0;
            cmd_end_reg <= 1'b0;
        end else begin
            arm_end_reg <= (arm_end_reg && !take_arm) ||
                (ntc_v && s_tmr_arm_valid && (s_tmr_arm_qpn == ntc_qpn));
            cmd_end_reg <= (cmd_end_reg && !take_cmd) ||
                (ntc_v && s_tmr_cmd_valid && (s_tmr_cmd_qpn == ntc_qpn));
        end
    end

    // Normalized input: a link with exponent k (an arm with code 0 links nothing)
    wire             in_link = take_arm ? (s_tmr_arm_code != 5'd0) : 1'b1;
    wire             in_end = take_arm ? arm_end_reg : cmd_end_reg;
    wire [  K_W-1:0] in_k = take_arm ? (s_tmr_arm_code - 1'b1) : s_tmr_cmd_k;
    wire [QPN_W-1:0] in_qpn = take_arm ? s_tmr_arm_qpn : s_tmr_cmd_qpn;
    wire             issue_vs = issue_visit || issue_sweep;
    wire             issue_in = take_cmd || take_arm;

    wire             issue = ntc_v || issue_vs || issue_walk || issue_in;
    wire [QPN_W-1:0] issue_qpn = ntc_v ? ntc_qpn : (issue_walk ? walk_ptr_reg : in_qpn);
    wire             issue_reads = ntc_v || issue_walk || issue_in;

    reg  [QPN_W-1:0] p1_qpn_reg;
    reg              p1_link_reg;
    reg              p1_end_reg;
    reg              p1_sweep_reg;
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
            p1_op_reg    <= ntc_v ? OP_NOTICE :
                (issue_vs ? OP_VISIT : (issue_walk ? OP_WALK : OP_LINK));
            p1_qpn_reg <= issue_qpn;
            p1_link_reg <= issue_in && in_link && !in_end;
            p1_end_reg <= issue_in && in_link && in_end;
            p1_sweep_reg <= walk_sweep_reg;
            p1_k_reg <= in_k;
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
    // Stage S1: forward the armed word, apply the link, walk or notice rule and the stale table
    // ---------------------------------------------------------------------------------------------
    reg     [  WA_W-1:0] p2_waddr_reg;
    reg                  p2_we_reg;
    reg     [  PACK-1:0] p2_word_reg;
    reg                  p3_valid_reg;
    reg     [  WA_W-1:0] p3_waddr_reg;
    reg                  p3_we_reg;
    reg     [  PACK-1:0] p3_word_reg;

    wire    [  WA_W-1:0] p1_waddr = p1_qpn_reg[QPN_W-1:LANE_W];
    wire    [LANE_W-1:0] p1_lane = p1_qpn_reg[LANE_W-1:0];
    // p2 writes its word in this cycle, after p1's read; p3 wrote it in p1's read cycle
    wire                 fwd2 = p2_valid_reg && p2_we_reg && (p2_waddr_reg == p1_waddr);
    wire                 fwd3 = p3_valid_reg && p3_we_reg && (p3_waddr_reg == p1_waddr);
    wire    [  PACK-1:0] p1_word = fwd2 ? p2_word_reg : (fwd3 ? p3_word_reg : arm_rdata);
    wire                 e_armed = p1_word[p1_lane];
    wire                 is_link = p1_valid_reg && (p1_op_reg == OP_LINK);
    wire                 is_walk = p1_valid_reg && (p1_op_reg == OP_WALK);
    wire                 is_visit = p1_valid_reg && (p1_op_reg == OP_VISIT);
    wire                 is_notice = p1_valid_reg && (p1_op_reg == OP_NOTICE);
    wire                 walk_last = (nxt_rdata == p1_qpn_reg);

    // Stale table: QPs ended by a notice while armed, each with an optional pending link (k).
    // An entry's QP stays armed (linked in one slot list) until its walk step frees the entry.
    reg     [  ST_N-1:0] st_valid_reg;
    reg     [  ST_N-1:0] st_valid_next;
    reg     [  ST_N-1:0] st_pend_reg;
    reg     [  ST_N-1:0] st_pend_next;
    reg     [ QPN_W-1:0] st_qpn_reg                                                      [0:ST_N-1];
    reg     [   K_W-1:0] st_k_reg                                                        [0:ST_N-1];
    reg     [  ST_N-1:0] st_hit_vec;
    reg     [   K_W-1:0] st_hit_k;
    reg     [  ST_N-1:0] st_free_vec;  // the lowest free entry, one-hot (0: none free)
    integer              si;
    integer              sj;

    always @* begin
        st_hit_k    = {K_W{1'b0}};
        st_free_vec = {ST_N{1'b0}};
        for (si = 0; si < ST_N; si = si + 1) begin
            st_hit_vec[si] = st_valid_reg[si] && (st_qpn_reg[si] == p1_qpn_reg);
            if (st_hit_vec[si]) begin
                st_hit_k = st_hit_k | st_k_reg[si];
            end
        end
        for (si = ST_N - 1; si >= 0; si = si - 1) begin
            if (!st_valid_reg[si]) begin
                st_free_vec = {{(ST_N - 1) {1'b0}}, 1'b1} << si;
            end
        end
    end

    wire st_hit = |st_hit_vec;
    wire st_hit_pend = |(st_hit_vec & st_pend_reg);

    assign st_free_any = !(&st_valid_reg);

    // A link of a QP not armed arms and links it (a stale QP is armed); a link of a stale QP is
    // recorded as its pending link; a walk step unarms the entry and checks it, but of a stale QP
    // checks nothing and frees the entry, linking the QP again (armed) for a pending link; a
    // sweep's walk step links a QP that is not stale again into the visited slot (armed)
    wire           s1_link = is_link && p1_link_reg && !e_armed;
    wire           s1_defer = is_link && p1_link_reg && st_hit;
    wire           s1_drop = is_link && p1_link_reg && e_armed && !st_hit;
    wire           s1_stale_walk = is_walk && st_hit;
    wire           s1_relink = s1_stale_walk && st_hit_pend;
    wire           s1_keep = is_walk && p1_sweep_reg && !st_hit;
    wire           s1_fire = is_walk && !st_hit && !p1_sweep_reg;
    wire           s1_we = s1_link || is_walk;
    wire           s1_head_link = s1_link || s1_relink || s1_keep;
    wire           s1_alloc = is_notice && e_armed && !st_hit;
    wire [K_W-1:0] s1_k = s1_relink ? st_hit_k : p1_k_reg;

    always @* begin
        st_valid_next = st_valid_reg;
        st_pend_next  = st_pend_reg;
        if (s1_alloc) begin
            st_valid_next = st_valid_reg | st_free_vec;
            st_pend_next  = st_pend_reg & ~st_free_vec;
        end
        if (is_notice || s1_stale_walk) begin
            st_pend_next = st_pend_next & ~st_hit_vec;
        end
        if (s1_stale_walk) begin
            st_valid_next = st_valid_reg & ~st_hit_vec;
        end
        if (s1_defer) begin
            st_pend_next = st_pend_reg | st_hit_vec;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            st_valid_reg <= {ST_N{1'b0}};
            st_pend_reg  <= {ST_N{1'b0}};
        end else begin
            st_valid_reg <= st_valid_next;
            st_pend_reg  <= st_pend_next;
        end
    end

    always @(posedge clk) begin
        for (sj = 0; sj < ST_N; sj = sj + 1) begin
            if (s1_alloc && st_free_vec[sj]) begin
                st_qpn_reg[sj] <= p1_qpn_reg;
            end
            if (s1_defer && st_hit_vec[sj]) begin
                st_k_reg[sj] <= p1_k_reg;
            end
        end
    end

    // New word: the lane of p1's QP replaced
    reg [PACK-1:0] s1_word;

    always @* begin
        s1_word          = p1_word;
        s1_word[p1_lane] = s1_head_link;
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
            if (issue_vs) begin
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

    // The visited slot is cur_reg from the visit's issue to the end of its walk
    always @(posedge clk) begin
        if (p1_valid_reg) begin
            p2_op_reg    <= p1_op_reg;
            p2_qpn_reg   <= p1_qpn_reg;
            p2_waddr_reg <= p1_waddr;
            p2_we_reg    <= s1_we;
            p2_word_reg  <= s1_word;
            p2_link_reg  <= s1_head_link;
            p2_fire_reg  <= s1_fire;
            p2_slot_reg  <= (is_visit || s1_keep) ? cur_reg : link_slot(tpos_reg[SLOT_W-1:0], s1_k);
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

    // A check pushed while a notice of its QP is in S0 or S1 is pushed ended (its walk step was
    // ahead of the notice, which then found the QP not armed); checks already held are ended by
    // the notice in S0
    wire fire_push = p2_valid_reg && p2_fire_reg;
    wire fire_push_end = (ntc_v && (ntc_qpn == p2_qpn_reg)) ||
        (is_notice && (p1_qpn_reg == p2_qpn_reg));

    omr_retx_fire_fifo #(
        .QPN_W(QPN_W),
        .DEPTH(FIRE_DEPTH)
    ) u_fire_fifo (
        .clk       (clk),
        .rst       (rst),
        .s_valid   (fire_push),
        .s_qpn     (p2_qpn_reg),
        .s_ended   (fire_push_end),
        .end_valid (ntc_v),
        .end_qpn   (ntc_qpn),
        .m_valid   (m_tmr_fire_valid),
        .m_ready   (m_tmr_fire_ready),
        .m_qpn     (m_tmr_fire_qpn),
        .level     (fire_level),
        .empty_next(fire_empty_next)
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
    // Notice ready: a register, high when a notice taken now finds S0 in its serving cycle and a
    // free stale entry in its S1 (one notice in flight at a time), and the fire FIFO is empty
    // (so a served notice never finds a check presented that it would have to withdraw)
    // ---------------------------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst) begin
            qpcfg_ready_reg <= 1'b0;
            ntc_wait_reg    <= 1'b0;
        end else begin
            qpcfg_ready_reg <= running && !ntc_take && !ntc_v && !is_notice && st_free_any &&
                fire_empty_next;
            ntc_wait_reg <= s_qpcfg_valid && !ntc_take;
        end
    end

    assign s_qpcfg_ready = qpcfg_ready_reg;

    // ---------------------------------------------------------------------------------------------
    // Counter events: 0 check taken by the ACK handling, 1 link dropped (QP already armed) or
    // ended (a QP's earlier life: an arm or link ended by a notice, or a walk step of a stale QP),
    // 2 tick lost, 3 walk held for a full fire FIFO
    // ---------------------------------------------------------------------------------------------
    reg [3:0] evt_reg;

    always @(posedge clk) begin
        if (rst) begin
            evt_reg <= 4'd0;
        end else begin
            evt_reg[0] <= m_tmr_fire_valid && m_tmr_fire_ready;
            evt_reg[1] <= s1_drop || (is_link && p1_end_reg) || s1_stale_walk;
            evt_reg[2] <= tick_lost;
            evt_reg[3] <= running && walk_ptr_valid_reg && !fire_room;
        end
    end

    assign evt = evt_reg;

endmodule

`default_nettype wire
