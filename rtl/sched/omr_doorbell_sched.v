// omr_doorbell_sched: doorbell scheduler. Doorbells (s_db) enter a DB_FIFO_DEPTH-deep FIFO. Per
// QP it keeps a state (idle, queued, in its turn, in its turn and woken, parked) and a service
// class, packed eight QPs to a state RAM word, and the latest SQ producer index in its own RAM.
// A doorbell for an idle QP queues it in its class (omr_sched_class_lists); other doorbells only
// store the producer index (coalescing). Deficit round-robin over the classes (quanta
// cfg_sched_quantum, in packets) picks a class, its list's head is handed out on m_sched with the
// latest producer index (round-robin within the class). Turn done (s_turn) applies the rule of
// its reason (re-queue, idle or park); a wake (s_wake) queues a parked QP and is remembered for a
// QP in its turn; a wake with kick (a replay decision) queues an idle QP too. While every list
// is empty, a QP to be queued is handed out directly (bypass).
// Pipeline: one per-QP event per cycle (hand-out, wake, turn done, class write, doorbell; round-
// robin) through stage R (read the state word), M (forward, modify) and W (write, enqueue).
// Latency: doorbell accepted to m_sched_valid 3 cycles through the bypass; a list head decided
// to m_sched_valid 3 cycles; turn done accepted to m_sched_valid 2 cycles through the bypass.
// Handshakes: valid/ready on every stream; s_wake_ready, s_turn_ready and s_qpcfg_ready depend
// on their valid (event arbitration) and drop only while another event takes the cycle.
// cfg_sched_freeze stops hand-outs and decisions; a cfg_sched_step pulse while frozen hands out
// exactly one QP. After reset the state RAM is cleared (NUM_QP/8 cycles) and every input ready
// stays low until init_done.
`default_nettype none

`include "omr_defs.vh"

module omr_doorbell_sched #(
    parameter NUM_QP        = 16384,  // QPs, 2^QPN_W, at least 16
    parameter QPN_W         = 14,     // QPN width, 4 to 16
    parameter DB_FIFO_DEPTH = 64      // doorbell FIFO entries, at least 2
) (
    // Clock and reset
    input  wire                           clk,
    input  wire                           rst,
    // Doorbells from the register file
    input  wire                           s_db_valid,
    output wire                           s_db_ready,
    input  wire [              QPN_W-1:0] s_db_qpn,
    input  wire [     `OMR_SEG_IDX_W-1:0] s_db_sq_pi,
    // QP service class from the register file
    input  wire                           s_qpcfg_valid,
    output wire                           s_qpcfg_ready,
    input  wire [              QPN_W-1:0] s_qpcfg_qpn,
    input  wire [       `OMR_CLASS_W-1:0] s_qpcfg_class,
    // Scheduled QP to the segmenter
    output wire                           m_sched_valid,
    input  wire                           m_sched_ready,
    output wire [              QPN_W-1:0] m_sched_qpn,
    output wire [     `OMR_SEG_IDX_W-1:0] m_sched_sq_pi,
    output wire [       `OMR_CLASS_W-1:0] m_sched_class,
    // Turn done from the segmenter
    input  wire                           s_turn_valid,
    output wire                           s_turn_ready,
    input  wire [              QPN_W-1:0] s_turn_qpn,
    input  wire [     `OMR_SEG_IDX_W-1:0] s_turn_sq_next,
    input  wire [                    8:0] s_turn_pkts,
    input  wire [ `OMR_TURN_REASON_W-1:0] s_turn_reason,
    // Wake from the requester ACK handling
    input  wire                           s_wake_valid,
    output wire                           s_wake_ready,
    input  wire [              QPN_W-1:0] s_wake_qpn,
    input  wire                           s_wake_kick,
    // Configuration
    input  wire                           cfg_enable,
    input  wire [`OMR_NUM_CLASSES*16-1:0] cfg_sched_quantum,
    input  wire                           cfg_sched_freeze,
    input  wire                           cfg_sched_step,
    // Counter events and status
    output wire [    `OMR_EVT_UNIT_W-1:0] evt,
    output wire                           init_done
);

    localparam SQ_W = `OMR_SEG_IDX_W;
    localparam CLS_W = `OMR_CLASS_W;
    localparam NCLS = `OMR_NUM_CLASSES;
    localparam RSN_W = `OMR_TURN_REASON_W;
    localparam QNT_W = 16;
    localparam COST_W = 16;
    localparam PKTS_W = 9;
    // QP states
    localparam ST_W = 3;
    localparam [ST_W-1:0] ST_IDLE = 3'd0;  // not queued, not in a turn
    localparam [ST_W-1:0] ST_QUEUED = 3'd1;  // in its class list (or dequeued, hand-out pending)
    localparam [ST_W-1:0] ST_TURN = 3'd2;  // handed out, turn done not yet processed
    localparam [ST_W-1:0] ST_WOKEN = 3'd3;  // in its turn, and a wake arrived during it
    localparam [ST_W-1:0] ST_PARKED = 3'd4;  // waits for a wake
    // State RAM: QPW QPs per word, each field {class, state}; QP q in word q / QPW, field q % QPW
    localparam FLD_W = ST_W + CLS_W;
    localparam QPW_W = 3;
    localparam QPW = 1 << QPW_W;
    localparam WORD_W = QPW * FLD_W;
    localparam NUM_WORDS = NUM_QP / QPW;
    localparam WA_W = QPN_W - QPW_W;
    localparam [WA_W-1:0] LAST_WORD = {WA_W{1'b1}};
    // Events, in the order of the event arbiter's requests
    localparam EV_N = 5;
    localparam [2:0] EV_DEC = 3'd0;  // hand-out of a list head taken by the class arbiter
    localparam [2:0] EV_WAKE = 3'd1;
    localparam [2:0] EV_TURN = 3'd2;
    localparam [2:0] EV_QPCFG = 3'd3;
    localparam [2:0] EV_DB = 3'd4;
    // Hand-out FIFO (flops); room is reserved for each decision before it is taken
    localparam HO_DEPTH = 4;
    localparam HO_LVL_W = $clog2(HO_DEPTH + 1);
    localparam HO_W = QPN_W + SQ_W + CLS_W;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (NUM_QP != (1 << QPN_W)) begin : g_bad_num_qp
            omr_param_error_doorbell_sched_num_qp u_error ();
        end
        if (QPN_W < QPW_W + 1 || QPN_W > 16) begin : g_bad_qpn_w
            omr_param_error_doorbell_sched_qpn_w u_error ();
        end
        if (DB_FIFO_DEPTH < 2) begin : g_bad_db_fifo_depth
            omr_param_error_doorbell_sched_db_fifo_depth u_error ();
        end
        if (RSN_W != 3) begin : g_bad_reason_w
            omr_param_error_doorbell_sched_reason_w u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // State RAM clear after reset: one word (QPW QPs) per cycle
    // ---------------------------------------------------------------------------------------------
    reg             init_busy_reg;
    reg  [WA_W-1:0] init_addr_reg;
    wire            running = !init_busy_reg;

    always @(posedge clk) begin
        if (rst) begin
            init_busy_reg <= 1'b1;
            init_addr_reg <= {WA_W{1'b0}};
        end else if (init_busy_reg) begin
            init_addr_reg <= init_addr_reg + 1'b1;
            if (init_addr_reg == LAST_WORD) begin
                init_busy_reg <= 1'b0;
            end
        end
    end

    assign init_done = running;

    // ---------------------------------------------------------------------------------------------
    // Doorbell FIFO
    // ---------------------------------------------------------------------------------------------
    wire                               dbf_s_ready;
    wire                               dbf_m_valid;
    wire                               dbf_m_ready;
    wire [             QPN_W+SQ_W-1:0] dbf_m_data;
    wire [$clog2(DB_FIFO_DEPTH+1)-1:0] dbf_level;

    omr_fifo_sync #(
        .WIDTH(QPN_W + SQ_W),
        .DEPTH(DB_FIFO_DEPTH)
    ) u_db_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_db_valid && running),
        .s_ready(dbf_s_ready),
        .s_data ({s_db_qpn, s_db_sq_pi}),
        .m_valid(dbf_m_valid),
        .m_ready(dbf_m_ready),
        .m_data (dbf_m_data),
        .level  (dbf_level)
    );

    assign s_db_ready = dbf_s_ready && running;

    // ---------------------------------------------------------------------------------------------
    // Stage R: one event per cycle, round-robin over the decision register, wake, turn done,
    // class write and doorbell. No event waits for a resource: the pipeline never stalls.
    // ---------------------------------------------------------------------------------------------
    reg              dec_valid_reg;
    reg  [QPN_W-1:0] dec_qpn_reg;
    reg  [CLS_W-1:0] dec_cls_reg;

    wire [ EV_N-1:0] ev_req;
    wire [ EV_N-1:0] ev_grant;
    wire             ev_grant_valid;
    wire [      2:0] ev_grant_idx;

    assign ev_req[EV_DEC]   = running && dec_valid_reg;
    assign ev_req[EV_WAKE]  = running && s_wake_valid;
    assign ev_req[EV_TURN]  = running && s_turn_valid;
    assign ev_req[EV_QPCFG] = running && s_qpcfg_valid;
    assign ev_req[EV_DB]    = running && dbf_m_valid;

    omr_arb_rr #(
        .N(EV_N)
    ) u_event_arb (
        .clk        (clk),
        .rst        (rst),
        .req        (ev_req),
        .accept     (ev_grant_valid),
        .grant      (ev_grant),
        .grant_valid(ev_grant_valid),
        .grant_idx  (ev_grant_idx)
    );

    assign s_wake_ready  = ev_grant[EV_WAKE];
    assign s_turn_ready  = ev_grant[EV_TURN];
    assign s_qpcfg_ready = ev_grant[EV_QPCFG];
    assign dbf_m_ready   = ev_grant[EV_DB];

    // The granted event's fields (sq: producer index of a doorbell or sq_next of a turn done;
    // cls: the class of a class write or the list a decision came from)
    reg             r_valid;
    reg [QPN_W-1:0] r_qpn;
    reg [ SQ_W-1:0] r_sq;
    reg [CLS_W-1:0] r_cls;

    always @* begin
        r_valid = ev_grant_valid;
        r_qpn   = dbf_m_data[SQ_W+:QPN_W];
        r_sq    = dbf_m_data[SQ_W-1:0];
        r_cls   = s_qpcfg_class;
        if (ev_grant[EV_DEC]) begin
            r_qpn = dec_qpn_reg;
            r_cls = dec_cls_reg;
        end else if (ev_grant[EV_WAKE]) begin
            r_qpn = s_wake_qpn;
        end else if (ev_grant[EV_TURN]) begin
            r_qpn = s_turn_qpn;
            r_sq  = s_turn_sq_next;
        end else if (ev_grant[EV_QPCFG]) begin
            r_qpn = s_qpcfg_qpn;
        end
    end

    wire [  WA_W-1:0] r_wa = r_qpn[QPN_W-1:QPW_W];
    wire              r_db = ev_grant[EV_DB];

    // Stage M and W registers (declared here for the forwarding compares)
    reg               m_valid_reg;
    reg  [       2:0] m_type_reg;
    reg  [ QPN_W-1:0] m_qpn_reg;
    reg  [  SQ_W-1:0] m_sq_reg;
    reg  [ CLS_W-1:0] m_cls_reg;
    reg  [PKTS_W-1:0] m_pkts_reg;
    reg  [ RSN_W-1:0] m_reason_reg;
    reg               m_kick_reg;
    reg               m_fwd_w_reg;
    reg               m_fwd_wp_reg;
    reg               w_valid_reg;
    reg  [  WA_W-1:0] w_wa_reg;
    reg  [WORD_W-1:0] w_data_reg;
    reg  [WORD_W-1:0] wp_data_reg;

    // Read-after-write hazards of the state RAM: the word of the event now in M is written next
    // cycle (forwarded from the W register), the word of the event now in W is written in this
    // cycle, after this read (forwarded from the register that keeps the last written word)
    wire              fwd_w_next = m_valid_reg && (m_qpn_reg[QPN_W-1:QPW_W] == r_wa);
    wire              fwd_wp_next = w_valid_reg && (w_wa_reg == r_wa);

    always @(posedge clk) begin
        if (rst) begin
            m_valid_reg <= 1'b0;
        end else begin
            m_valid_reg <= r_valid;
        end
    end

    always @(posedge clk) begin
        if (r_valid) begin
            m_type_reg   <= ev_grant_idx;
            m_qpn_reg    <= r_qpn;
            m_sq_reg     <= r_sq;
            m_cls_reg    <= r_cls;
            m_pkts_reg   <= s_turn_pkts;
            m_reason_reg <= s_turn_reason;
            m_kick_reg   <= s_wake_kick;
            m_fwd_w_reg  <= fwd_w_next;
            m_fwd_wp_reg <= fwd_wp_next;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Per-QP RAMs. State: read in R, written in W (or by the init walk). Producer index: written
    // by a doorbell in R and read by the other events in R, so a read always follows every
    // earlier doorbell's write by at least one cycle and needs no forwarding.
    // ---------------------------------------------------------------------------------------------
    reg               st_wr_en;
    reg  [  WA_W-1:0] st_wr_addr;
    reg  [WORD_W-1:0] st_wr_data;
    wire [WORD_W-1:0] st_rd_data;
    wire [  SQ_W-1:0] pi_rd_data;

    omr_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(NUM_WORDS)
    ) u_state_ram (
        .clk    (clk),
        .wr_en  (st_wr_en),
        .wr_addr(st_wr_addr),
        .wr_data(st_wr_data),
        .rd_en  (r_valid),
        .rd_addr(r_wa),
        .rd_data(st_rd_data)
    );

    omr_ram_1r1w #(
        .WIDTH(SQ_W),
        .DEPTH(NUM_QP)
    ) u_pi_ram (
        .clk    (clk),
        .wr_en  (r_valid && r_db),
        .wr_addr(r_qpn),
        .wr_data(r_sq),
        .rd_en  (r_valid && !r_db),
        .rd_addr(r_qpn),
        .rd_data(pi_rd_data)
    );

    // ---------------------------------------------------------------------------------------------
    // Stage M: the current word (forwarded), the QP's field, the rule of the event
    // ---------------------------------------------------------------------------------------------
    wire [WORD_W-1:0] cur_word = m_fwd_w_reg ? w_data_reg : (m_fwd_wp_reg ? wp_data_reg :
        st_rd_data);
    wire [QPW_W-1:0] cur_sel = m_qpn_reg[QPW_W-1:0];
    wire [FLD_W-1:0] cur_fld = cur_word[cur_sel*FLD_W+:FLD_W];
    wire [ST_W-1:0] cur_st = cur_fld[ST_W-1:0];
    wire [CLS_W-1:0] cur_cls = cur_fld[ST_W+:CLS_W];
    wire cur_in_turn = (cur_st == ST_TURN) || (cur_st == ST_WOKEN);
    // Work remains: the turn's sq_next differs from the latest producer index
    wire turn_work = (m_sq_reg != pi_rd_data);
    wire m_dec = m_valid_reg && (m_type_reg == EV_DEC);
    wire m_wake = m_valid_reg && (m_type_reg == EV_WAKE);
    wire m_turn = m_valid_reg && (m_type_reg == EV_TURN);
    wire m_qpcfg = m_valid_reg && (m_type_reg == EV_QPCFG);
    wire m_db = m_valid_reg && (m_type_reg == EV_DB);

    // The QP's next state before the bypass choice; want_queue: the rule queues the QP
    reg [ST_W-1:0] rule_st;
    reg [CLS_W-1:0] rule_cls;
    reg want_queue;
    reg turn_park;

    always @* begin
        rule_st    = cur_st;
        rule_cls   = cur_cls;
        want_queue = 1'b0;
        turn_park  = 1'b0;
        if (m_dec) begin
            rule_st = ST_TURN;
        end
        if (m_wake) begin
            // A kick (replay decision) queues an idle QP too: its next turn takes the replay
            if ((cur_st == ST_PARKED) || (m_kick_reg && (cur_st == ST_IDLE))) begin
                want_queue = 1'b1;
            end else if (cur_st == ST_TURN) begin
                rule_st = ST_WOKEN;
            end
        end
        // A turn done for a QP that is not in its turn is a protocol error (checked) and ignored
        if (m_turn && cur_in_turn) begin
            case (m_reason_reg)
                `OMR_TURN_TOKENS, `OMR_TURN_RETRY: begin
                    want_queue = 1'b1;
                end
                `OMR_TURN_WINDOW: begin
                    want_queue = (cur_st == ST_WOKEN);
                    turn_park  = (cur_st != ST_WOKEN);
                    rule_st    = ST_PARKED;
                end
                `OMR_TURN_STOPPED: begin
                    rule_st = ST_IDLE;
                end
                default: begin
                    want_queue = turn_work;
                    rule_st    = ST_IDLE;
                end
            endcase
        end
        if (m_qpcfg) begin
            rule_cls = m_cls_reg;
        end
        if (m_db && (cur_st == ST_IDLE)) begin
            want_queue = 1'b1;
        end
    end

    // Bypass: a QP to be queued while every list is empty, no enqueue is in W and no decision is
    // in flight goes straight to the hand-out FIFO (it would be the next decision anyway)
    wire              bypass_ok;
    wire              bypass = want_queue && bypass_ok;
    wire              enq_next = want_queue && !bypass;
    wire [  ST_W-1:0] new_st = want_queue ? (bypass ? ST_TURN : ST_QUEUED) : rule_st;

    reg  [WORD_W-1:0] new_word;

    always @* begin
        new_word                       = cur_word;
        new_word[cur_sel*FLD_W+:FLD_W] = {rule_cls, new_st};
    end

    // Hand-out of a decision or a bypass; the producer index is a doorbell's own or the RAM's
    wire              ho_push = m_dec || bypass;
    wire [  SQ_W-1:0] ho_pi = m_db ? m_sq_reg : pi_rd_data;
    wire [ CLS_W-1:0] ho_cls = m_dec ? m_cls_reg : cur_cls;

    // ---------------------------------------------------------------------------------------------
    // Stage W: write the word, enqueue, add a turn's packets to its class
    // ---------------------------------------------------------------------------------------------
    reg               w_enq_reg;
    reg  [ QPN_W-1:0] w_qpn_reg;
    reg  [ CLS_W-1:0] w_cls_reg;
    reg               w_turn_reg;
    reg  [PKTS_W-1:0] w_pkts_reg;

    always @(posedge clk) begin
        if (rst) begin
            w_valid_reg <= 1'b0;
            w_enq_reg   <= 1'b0;
            w_turn_reg  <= 1'b0;
        end else begin
            w_valid_reg <= m_valid_reg;
            w_enq_reg   <= m_valid_reg && enq_next;
            w_turn_reg  <= m_turn;
        end
    end

    always @(posedge clk) begin
        if (m_valid_reg) begin
            w_wa_reg   <= m_qpn_reg[QPN_W-1:QPW_W];
            w_data_reg <= new_word;
            w_qpn_reg  <= m_qpn_reg;
            w_cls_reg  <= cur_cls;
            w_pkts_reg <= m_pkts_reg;
        end
    end

    always @(posedge clk) begin
        if (w_valid_reg) begin
            wp_data_reg <= w_data_reg;
        end
    end

    always @* begin
        if (init_busy_reg) begin
            st_wr_en   = 1'b1;
            st_wr_addr = init_addr_reg;
            st_wr_data = {WORD_W{1'b0}};
        end else begin
            st_wr_en   = w_valid_reg;
            st_wr_addr = w_wa_reg;
            st_wr_data = w_data_reg;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Class lists
    // ---------------------------------------------------------------------------------------------
    wire             drr_take;
    wire [CLS_W-1:0] drr_grant_idx;
    wire [QPN_W-1:0] lists_deq_qpn;
    wire [ NCLS-1:0] lists_nonempty;
    wire [ NCLS-1:0] lists_deq_ok;
    wire             w_enq = w_valid_reg && w_enq_reg;

    omr_sched_class_lists #(
        .NUM_QP(NUM_QP),
        .QPN_W (QPN_W)
    ) u_class_lists (
        .clk        (clk),
        .rst        (rst),
        .s_enq_valid(w_enq),
        .s_enq_cls  (w_cls_reg),
        .s_enq_qpn  (w_qpn_reg),
        .deq_valid  (drr_take),
        .deq_cls    (drr_grant_idx),
        .deq_qpn    (lists_deq_qpn),
        .nonempty   (lists_nonempty),
        .deq_ok     (lists_deq_ok)
    );

    // ---------------------------------------------------------------------------------------------
    // Class arbitration: deficit round-robin over the non-empty classes. The packets of a turn
    // are known only at turn done, so each class accumulates the packets its finished turns sent
    // (owed) and a decision for the class is charged max(1, owed), which clears owed.
    // A class with quantum 0 is served only while no class with a non-zero quantum has a QP
    // ready, and then with a quantum of 1. A class whose head is being loaded (the cycle after
    // its dequeue) keeps requesting, so its deficit is kept, but is not taken in that cycle.
    // ---------------------------------------------------------------------------------------------
    wire [       NCLS-1:0] drr_req;
    wire [NCLS*COST_W-1:0] drr_cost;
    wire [       NCLS-1:0] drr_grant;
    wire                   drr_grant_valid;
    reg  [       NCLS-1:0] q_zero_reg;
    reg  [ NCLS*QNT_W-1:0] drr_quantum_reg;
    wire [NCLS*COST_W-1:0] owed_flat;
    wire [       NCLS-1:0] owed_zero;
    wire                   weighted_ready = |(lists_nonempty & ~q_zero_reg);

    genvar c;
    generate
        for (c = 0; c < NCLS; c = c + 1) begin : g_cls_req
            wire [COST_W-1:0] owed = owed_flat[c*COST_W+:COST_W];
            wire [ QNT_W-1:0] quantum = cfg_sched_quantum[c*QNT_W+:QNT_W];
            wire              quantum_zero = (quantum == {QNT_W{1'b0}});
            wire [ QNT_W-1:0] quantum_used = quantum_zero ? {{(QNT_W - 1) {1'b0}}, 1'b1} : quantum;

            // The quanta are configuration (changed only while idle): registered, so that the
            // zero test and its substitute stay out of the arbiter's adder path
            always @(posedge clk) begin
                q_zero_reg[c]                   <= quantum_zero;
                drr_quantum_reg[c*QNT_W+:QNT_W] <= quantum_used;
            end

            assign drr_req[c] = lists_nonempty[c] && (!q_zero_reg[c] || !weighted_ready);
            // max(1, owed): owed_zero is registered with owed
            assign drr_cost[c*COST_W+:COST_W] = {owed[COST_W-1:1], owed[0] | owed_zero[c]};
        end
    endgenerate

    omr_arb_drr #(
        .N        (NCLS),
        .QUANTUM_W(QNT_W),
        .COST_W   (COST_W)
    ) u_class_arb (
        .clk        (clk),
        .rst        (rst),
        .req        (drr_req),
        .cost       (drr_cost),
        .quantum    (drr_quantum_reg),
        .accept     (drr_take),
        .grant      (drr_grant),
        .grant_valid(drr_grant_valid),
        .grant_idx  (drr_grant_idx)
    );

    // Hand-out FIFO room: decisions in flight (decision register, R, M) plus its level
    wire [HO_LVL_W-1:0] ho_level;
    reg  [HO_LVL_W-1:0] ho_inflight_reg;
    wire [  HO_LVL_W:0] ho_used = {1'b0, ho_level} + {1'b0, ho_inflight_reg};
    wire                ho_room = (ho_used < HO_DEPTH);
    wire                ho_path_empty = (ho_used == {(HO_LVL_W + 1) {1'b0}});
    reg                 step_pending_reg;
    // Frozen: one decision per step, taken only once the hand-out path is empty
    wire                freeze_ok = !cfg_sched_freeze || (step_pending_reg && ho_path_empty);
    wire                decide_ok = running && cfg_enable && freeze_ok && ho_room;

    assign drr_take = drr_grant_valid && decide_ok && !dec_valid_reg && lists_deq_ok[drr_grant_idx];
    // Every list empty (so no decision this cycle), no enqueue about to land, none in flight
    assign bypass_ok = decide_ok && !(|lists_nonempty) && !w_enq &&
        (ho_inflight_reg == {HO_LVL_W{1'b0}});

    always @(posedge clk) begin
        if (rst) begin
            dec_valid_reg <= 1'b0;
        end else if (drr_take) begin
            dec_valid_reg <= 1'b1;
        end else if (ev_grant[EV_DEC]) begin
            dec_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (drr_take) begin
            dec_qpn_reg <= lists_deq_qpn;
            dec_cls_reg <= drr_grant_idx;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            ho_inflight_reg <= {HO_LVL_W{1'b0}};
        end else if (drr_take != m_dec) begin
            ho_inflight_reg <= drr_take ? (ho_inflight_reg + 1'b1) : (ho_inflight_reg - 1'b1);
        end
    end

    // Owed packets per class: a turn done in W adds its packets (saturating); a decision clears
    // them. The clear is applied one cycle after the decision, from registers, so the arbiter's
    // grant never feeds this adder: the packets added in the decision's cycle are kept
    // (add_prev_reg) and the stale owed of the next cycle is never charged, because no decision
    // is taken in the cycle after a decision (the decision register is still full).
    generate
        for (c = 0; c < NCLS; c = c + 1) begin : g_owed
            localparam [CLS_W-1:0] CI = c;

            reg  [COST_W-1:0] owed_reg;
            reg               owed_zero_reg;
            reg               charged_reg;
            reg  [PKTS_W-1:0] add_prev_reg;
            wire              add_here = w_turn_reg && (w_cls_reg == CI);
            wire [PKTS_W-1:0] add = add_here ? w_pkts_reg : {PKTS_W{1'b0}};
            wire [COST_W-1:0] add_prev_ext = {{(COST_W - PKTS_W) {1'b0}}, add_prev_reg};
            wire [COST_W-1:0] base = charged_reg ? add_prev_ext : owed_reg;
            wire [  COST_W:0] sum = {1'b0, base} + {{(COST_W + 1 - PKTS_W) {1'b0}}, add};
            wire [COST_W-1:0] owed_next = sum[COST_W] ? {COST_W{1'b1}} : sum[COST_W-1:0];

            assign owed_flat[c*COST_W+:COST_W] = owed_reg;
            assign owed_zero[c]                = owed_zero_reg;

            always @(posedge clk) begin
                if (rst) begin
                    owed_reg      <= {COST_W{1'b0}};
                    owed_zero_reg <= 1'b1;
                    charged_reg   <= 1'b0;
                end else begin
                    owed_reg      <= owed_next;
                    owed_zero_reg <= (owed_next == {COST_W{1'b0}});
                    charged_reg   <= drr_take && (drr_grant_idx == CI);
                end
            end

            always @(posedge clk) begin
                if (drr_take) begin
                    add_prev_reg <= add;
                end
            end
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Hand-out FIFO and the m_sched gate (enable, freeze, step)
    // ---------------------------------------------------------------------------------------------
    wire hof_s_ready;
    wire hof_m_valid;
    wire [HO_W-1:0] hof_m_data;
    // A hand-out once offered stays offered until taken, even if freeze or enable change
    reg ho_offer_reg;
    wire ho_gate = ho_offer_reg || (cfg_enable && (!cfg_sched_freeze || step_pending_reg));
    wire ho_fire = m_sched_valid && m_sched_ready;

    omr_fifo_sync #(
        .WIDTH(HO_W),
        .DEPTH(HO_DEPTH)
    ) u_handout_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(ho_push),
        .s_ready(hof_s_ready),
        .s_data ({m_qpn_reg, ho_pi, ho_cls}),
        .m_valid(hof_m_valid),
        .m_ready(m_sched_ready && ho_gate),
        .m_data (hof_m_data),
        .level  (ho_level)
    );

    assign m_sched_valid = hof_m_valid && ho_gate;
    assign m_sched_qpn   = hof_m_data[SQ_W+CLS_W+:QPN_W];
    assign m_sched_sq_pi = hof_m_data[CLS_W+:SQ_W];
    assign m_sched_class = hof_m_data[CLS_W-1:0];

    always @(posedge clk) begin
        if (rst) begin
            ho_offer_reg <= 1'b0;
        end else begin
            ho_offer_reg <= m_sched_valid && !m_sched_ready;
        end
    end

    always @(posedge clk) begin
        if (rst || !cfg_sched_freeze) begin
            step_pending_reg <= 1'b0;
        end else if (cfg_sched_step) begin
            step_pending_reg <= 1'b1;
        end else if (ho_fire) begin
            step_pending_reg <= 1'b0;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Counter events (registered)
    // ---------------------------------------------------------------------------------------------
    reg [`OMR_EVT_UNIT_W-1:0] evt_reg;

    always @(posedge clk) begin
        if (rst) begin
            evt_reg <= {`OMR_EVT_UNIT_W{1'b0}};
        end else begin
            evt_reg[0] <= s_db_valid && s_db_ready;
            evt_reg[1] <= m_db && (cur_st != ST_IDLE);
            evt_reg[2] <= ho_fire;
            evt_reg[3] <= bypass;
            evt_reg[4] <= m_turn;
            evt_reg[5] <= m_turn && want_queue;
            evt_reg[6] <= m_turn && turn_park;
            evt_reg[7] <= m_wake && ((cur_st == ST_PARKED) || (cur_st == ST_TURN) ||
                (m_kick_reg && (cur_st == ST_IDLE)));
        end
    end

    assign evt = evt_reg;

    // Unused outputs of the cells (levels and room are covered by the reservations above)
    wire unused_ok = &{1'b0, dbf_level, hof_s_ready, drr_grant};

endmodule

`default_nettype wire
