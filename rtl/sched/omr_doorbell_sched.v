// omr_doorbell_sched: doorbell scheduler. Doorbells (s_db) enter a DB_FIFO_DEPTH-deep FIFO. Per
// QP it keeps 2 bits of state (idle, queued, in its turn, parked), packed eight QPs to a state
// RAM word, and the class lists' link (omr_sched_class_lists); nothing else per QPN. QPs in
// their turn are held in a table (omr_sched_turn_table) that remembers a doorbell or a wake
// during the turn. A QP notice (word 0 written) acts as a wake; a flush notice (QP error) makes a
// parked QP idle. A QP to be queued other than at its turn end (doorbell of an idle QP, wake of
// a parked one, kick of an idle one) takes its class from a small tagged class cache
// (omr_sched_cls_cache, filled by turn dones and lookups) or else has it read from context word 0
// (class lookup, omr_sched_cls_lookup), whose result enters its class list directly; at turn end
// the segmenter returns the class and whether work remains. Deficit round-robin over the classes
// (quanta cfg_sched_quantum, in packets) picks a class, its list's head is handed out on m_sched
// (round-robin within the class). While every list is empty and no lookup is in flight, a QP to
// be queued is handed out directly (bypass), without a lookup. Pipeline: one per-QP event per
// cycle (hand-out, wake or notice, turn done, doorbell; round-robin) through stage R (read the
// state word, match the turn table), M (forward, modify) and W (write, enqueue).
// Latency: doorbell accepted to m_sched_valid 3 cycles through the bypass; a list head decided
// to m_sched_valid 3 cycles; turn done accepted to m_sched_valid 2 cycles through the bypass.
// Handshakes: valid/ready; s_wake_ready, s_turn_ready depend on their valid (event arbitration);
// s_wake_ready and the doorbell FIFO's output also wait for a free lookup; s_qp_ready and
// s_flush_ready are registers (one notice held each).
// cfg_sched_freeze stops hand-outs and decisions; a cfg_sched_step pulse while frozen hands out
// exactly one QP. After reset the state RAM is cleared (NUM_QP/8 cycles) before any accept.
`default_nettype none

`include "omr_defs.vh"

module omr_doorbell_sched #(
    parameter NUM_QP            = 16384,  // QPs, 2^QPN_W, at least 16
    parameter QPN_W             = 14,     // QPN width, 4 to 16
    parameter DB_FIFO_DEPTH     = 64,     // doorbell FIFO entries, at least 2
    parameter TURN_ENTRIES      = 32,     // QPs in their turn at most (turn table), 4 to 64
    parameter CLS_LOOKUPS       = 32,     // class lookups in flight, power of two, 4 to 64
    parameter CLS_CACHE_ENTRIES = 8       // class cache entries, power of two, 2 to NUM_QP/8
) (
    // Clock and reset
    input  wire                           clk,
    input  wire                           rst,
    // Doorbells from the register file (sq_pi is also in the context, written before)
    input  wire                           s_db_valid,
    output wire                           s_db_ready,
    input  wire [              QPN_W-1:0] s_db_qpn,
    input  wire [     `OMR_SEG_IDX_W-1:0] s_db_sq_pi,
    // Scheduled QP to the segmenter
    output wire                           m_sched_valid,
    input  wire                           m_sched_ready,
    output wire [              QPN_W-1:0] m_sched_qpn,
    output wire [       `OMR_CLASS_W-1:0] m_sched_class,
    // Turn done from the segmenter: position reached, work remains (sq_next short of the sq_pi
    // the segmenter read), the class it read
    input  wire                           s_turn_valid,
    output wire                           s_turn_ready,
    input  wire [              QPN_W-1:0] s_turn_qpn,
    input  wire [     `OMR_SEG_IDX_W-1:0] s_turn_sq_next,
    input  wire                           s_turn_more,
    input  wire [       `OMR_CLASS_W-1:0] s_turn_class,
    input  wire [                    8:0] s_turn_pkts,
    input  wire [ `OMR_TURN_REASON_W-1:0] s_turn_reason,
    // Wake from the requester ACK handling
    input  wire                           s_wake_valid,
    output wire                           s_wake_ready,
    input  wire [              QPN_W-1:0] s_wake_qpn,
    input  wire                           s_wake_kick,
    // QP notice from the register file: each write of a QP's context word 0 (creation, leaving
    // the error state, class change)
    input  wire                           s_qp_valid,
    output wire                           s_qp_ready,
    input  wire [              QPN_W-1:0] s_qp_qpn,
    // Flush notice: a copy of each flush request of the completion unit's QP error path (sent
    // once the QP's error state is written)
    input  wire                           s_flush_valid,
    output wire                           s_flush_ready,
    input  wire [              QPN_W-1:0] s_flush_qpn,
    // Context cache client: class lookups (reads; word 0 of the response is used)
    output wire                           m_ctx_req_valid,
    input  wire                           m_ctx_req_ready,
    output wire [              QPN_W-1:0] m_ctx_req_qpn,
    output wire [     `OMR_CTX_TAG_W-1:0] m_ctx_req_tag,
    input  wire                           s_ctx_rsp_valid,
    output wire                           s_ctx_rsp_ready,
    input  wire [     `OMR_CTX_TAG_W-1:0] s_ctx_rsp_tag,
    input  wire [                   63:0] s_ctx_rsp_word0,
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
    localparam PKTS_W = 9;
    localparam TT = TURN_ENTRIES;
    localparam TT_CNT_W = $clog2(TURN_ENTRIES + 1);
    localparam LK_CNT_W = $clog2(CLS_LOOKUPS + 1);
    localparam [LK_CNT_W:0] LK_MAX = CLS_LOOKUPS[LK_CNT_W:0];
    localparam [TT_CNT_W:0] TT_MAX = TURN_ENTRIES[TT_CNT_W:0];
    // QP states (2 bits per QP)
    localparam ST_W = 2;
    localparam [ST_W-1:0] ST_IDLE = 2'd0;  // not queued, not in a turn
    localparam [ST_W-1:0] ST_QUEUED = 2'd1;  // in a class lookup or list, or decided
    localparam [ST_W-1:0] ST_TURN = 2'd2;  // handed out, turn done not yet processed (turn table)
    localparam [ST_W-1:0] ST_PARKED = 2'd3;  // waits for a wake
    // State RAM: QPW QPs per word; QP q in word q / QPW, field q % QPW
    localparam FLD_W = ST_W;
    localparam QPW_W = 3;
    localparam QPW = 1 << QPW_W;
    localparam WORD_W = QPW * FLD_W;
    localparam NUM_WORDS = NUM_QP / QPW;
    localparam WA_W = QPN_W - QPW_W;
    localparam [WA_W-1:0] LAST_WORD = {WA_W{1'b1}};
    localparam CC_IDX_W = $clog2(CLS_CACHE_ENTRIES);
    // Events, in the order of the event arbiter's requests (a class lookup result is no event:
    // it enters its class list directly, below)
    localparam EV_N = 4;
    localparam [1:0] EV_DEC = 2'd0;  // hand-out of a list head taken by the class arbiter
    localparam [1:0] EV_WAKE = 2'd1;
    localparam [1:0] EV_TURN = 2'd2;
    localparam [1:0] EV_DB = 2'd3;
    // Hand-out FIFO (flops); room is reserved for each decision before it is taken
    localparam HO_DEPTH = 4;
    localparam HO_LVL_W = $clog2(HO_DEPTH + 1);
    localparam HO_W = QPN_W + CLS_W;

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
        if (TURN_ENTRIES < 4 || TURN_ENTRIES > 64) begin : g_bad_turn_entries
            omr_param_error_doorbell_sched_turn_entries u_error ();
        end
        if (CLS_LOOKUPS < 4 || CLS_LOOKUPS > 64) begin : g_bad_cls_lookups
            omr_param_error_doorbell_sched_cls_lookups u_error ();
        end
        if (CLS_CACHE_ENTRIES < 2 || CLS_CACHE_ENTRIES > NUM_QP / QPW ||
                CLS_CACHE_ENTRIES != (1 << CC_IDX_W)) begin : g_bad_cls_cache_entries
            omr_param_error_doorbell_sched_cls_cache_entries u_error ();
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
    wire [                  QPN_W-1:0] dbf_m_qpn;
    wire [                   SQ_W-1:0] dbf_m_pi;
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
        .m_data ({dbf_m_qpn, dbf_m_pi}),
        .level  (dbf_level)
    );

    assign s_db_ready = dbf_s_ready && running;

    // ---------------------------------------------------------------------------------------------
    // Notice registers: a QP notice and a flush notice take the wake's event slot, in that order
    // ahead of the wake input, and their readies are registers. A flush notice needs no class
    // lookup (it never queues a QP), so it is granted while no lookup entry is free; a QP notice
    // may queue, so it waits for a free entry like a wake. Notices are rare (firmware commands,
    // QP errors): a source waits for its register to empty.
    // ---------------------------------------------------------------------------------------------
    reg              qpn_valid_reg;
    reg  [QPN_W-1:0] qpn_qpn_reg;
    reg              fln_valid_reg;
    reg  [QPN_W-1:0] fln_qpn_reg;
    wire             qpn_take;
    wire             fln_take;

    always @(posedge clk) begin
        if (rst) begin
            qpn_valid_reg <= 1'b0;
        end else if (s_qp_valid && s_qp_ready) begin
            qpn_valid_reg <= 1'b1;
        end else if (qpn_take) begin
            qpn_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (s_qp_valid && s_qp_ready) begin
            qpn_qpn_reg <= s_qp_qpn;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            fln_valid_reg <= 1'b0;
        end else if (s_flush_valid && s_flush_ready) begin
            fln_valid_reg <= 1'b1;
        end else if (fln_take) begin
            fln_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (s_flush_valid && s_flush_ready) begin
            fln_qpn_reg <= s_flush_qpn;
        end
    end

    assign s_qp_ready    = running && !qpn_valid_reg;
    assign s_flush_ready = running && !fln_valid_reg;

    // The wake slot's QPN, chosen from the registers and the wake input beside the arbitration
    wire [QPN_W-1:0] wake_slot_qpn = fln_valid_reg ? fln_qpn_reg :
        (qpn_valid_reg ? qpn_qpn_reg : s_wake_qpn);

    // ---------------------------------------------------------------------------------------------
    // Stage R: one event per cycle, round-robin over the decision register, wake, turn done and
    // doorbell. A wake or doorbell may start a class lookup in stage M, so it is granted only
    // with a lookup entry free beside the one the event in M may take. No event waits once
    // granted: the pipeline never stalls.
    // ---------------------------------------------------------------------------------------------
    reg dec_valid_reg;
    reg [QPN_W-1:0] dec_qpn_reg;
    reg [CLS_W-1:0] dec_cls_reg;

    wire lk_done_valid;
    wire lk_done_read;
    wire lk_done_ready;
    wire [QPN_W-1:0] lk_done_qpn;
    wire [CLS_W-1:0] lk_done_cls;
    wire [LK_CNT_W-1:0] lk_used;

    // Stage M registers (declared here for the room and forwarding terms)
    reg m_valid_reg;
    reg [1:0] m_type_reg;
    reg [QPN_W-1:0] m_qpn_reg;

    wire m_may_lookup = m_valid_reg && ((m_type_reg == EV_WAKE) || (m_type_reg == EV_DB));
    wire [LK_CNT_W:0] lk_claim = {1'b0, lk_used} + {{LK_CNT_W{1'b0}}, m_may_lookup};
    wire lk_room = (lk_claim < LK_MAX);

    wire [EV_N-1:0] ev_req;
    wire [EV_N-1:0] ev_grant;
    wire ev_grant_valid;
    wire [1:0] ev_grant_idx;

    // The wake's slot: a flush notice without a free lookup, a QP notice or a wake with one
    wire wake_slot_req = fln_valid_reg || ((s_wake_valid || qpn_valid_reg) && lk_room);

    assign ev_req[EV_DEC]  = running && dec_valid_reg;
    assign ev_req[EV_WAKE] = running && wake_slot_req;
    assign ev_req[EV_TURN] = running && s_turn_valid;
    assign ev_req[EV_DB]   = running && dbf_m_valid && lk_room;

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

    assign fln_take     = ev_grant[EV_WAKE] && fln_valid_reg;
    assign qpn_take     = ev_grant[EV_WAKE] && !fln_valid_reg && qpn_valid_reg;
    assign s_wake_ready = ev_grant[EV_WAKE] && !fln_valid_reg && !qpn_valid_reg;
    assign s_turn_ready = ev_grant[EV_TURN];
    assign dbf_m_ready  = ev_grant[EV_DB];

    // The granted event's fields (cls: the list a decision came from, a lookup's class or the
    // class a turn done returns)
    reg             r_valid;
    reg [QPN_W-1:0] r_qpn;
    reg [CLS_W-1:0] r_cls;
    reg [ SQ_W-1:0] r_sq;

    always @* begin
        r_valid = ev_grant_valid;
        r_qpn   = dbf_m_qpn;
        r_cls   = s_turn_class;
        r_sq    = dbf_m_pi;
        if (ev_grant[EV_DEC]) begin
            r_qpn = dec_qpn_reg;
            r_cls = dec_cls_reg;
        end else if (ev_grant[EV_WAKE]) begin
            r_qpn = wake_slot_qpn;
        end else if (ev_grant[EV_TURN]) begin
            r_qpn = s_turn_qpn;
            r_sq  = s_turn_sq_next;
        end
    end

    wire [  WA_W-1:0] r_wa = r_qpn[QPN_W-1:QPW_W];

    // Stage M and W registers (declared here for the forwarding compares)
    reg  [ CLS_W-1:0] m_cls_reg;
    reg  [  SQ_W-1:0] m_sq_reg;
    reg  [PKTS_W-1:0] m_pkts_reg;
    reg  [ RSN_W-1:0] m_reason_reg;
    reg               m_more_reg;
    reg               m_kick_reg;
    reg               m_fln_reg;
    reg               m_qpn_note_reg;
    reg               m_fwd_w_reg;
    reg               m_fwd_wp_reg;
    reg               m_fwd_tt_reg;
    reg  [    TT-1:0] m_tt_match_reg;
    reg               w_valid_reg;
    reg  [  WA_W-1:0] w_wa_reg;
    reg  [WORD_W-1:0] w_data_reg;
    reg  [WORD_W-1:0] wp_data_reg;
    reg  [    TT-1:0] w_tt_alloc_reg;
    reg  [    TT-1:0] w_tt_free_reg;

    // Read-after-write hazards of the state RAM: the word of the event now in M is written next
    // cycle (forwarded from the W register), the word of the event now in W is written in this
    // cycle, after this read (forwarded from the register that keeps the last written word)
    wire              fwd_w_next = m_valid_reg && (m_qpn_reg[QPN_W-1:QPW_W] == r_wa);
    wire              fwd_wp_next = w_valid_reg && (w_wa_reg == r_wa);
    // The turn table is matched here; the event now in M updates it at the end of this cycle,
    // so an event of the same QP takes that update from the W registers in M
    wire              fwd_tt_next = m_valid_reg && (m_qpn_reg == r_qpn);
    wire [    TT-1:0] tt_match;

    always @(posedge clk) begin
        if (rst) begin
            m_valid_reg <= 1'b0;
        end else begin
            m_valid_reg <= r_valid;
        end
    end

    always @(posedge clk) begin
        if (r_valid) begin
            m_type_reg     <= ev_grant_idx;
            m_qpn_reg      <= r_qpn;
            m_cls_reg      <= r_cls;
            m_sq_reg       <= r_sq;
            m_pkts_reg     <= s_turn_pkts;
            m_reason_reg   <= s_turn_reason;
            m_more_reg     <= s_turn_more;
            m_kick_reg     <= s_wake_kick && s_wake_ready;
            m_fln_reg      <= fln_take;
            m_qpn_note_reg <= qpn_take;
            m_fwd_w_reg    <= fwd_w_next;
            m_fwd_wp_reg   <= fwd_wp_next;
            m_fwd_tt_reg   <= fwd_tt_next;
            m_tt_match_reg <= tt_match;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // State RAM: read in R, written in W (or by the init walk)
    // ---------------------------------------------------------------------------------------------
    reg               st_wr_en;
    reg  [  WA_W-1:0] st_wr_addr;
    reg  [WORD_W-1:0] st_wr_data;
    wire [WORD_W-1:0] st_rd_data;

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

    // ---------------------------------------------------------------------------------------------
    // Stage M: the current word (forwarded), the QP's field, its turn-table entry, the rule
    // ---------------------------------------------------------------------------------------------
    wire [WORD_W-1:0] cur_word = m_fwd_w_reg ? w_data_reg : (m_fwd_wp_reg ? wp_data_reg :
        st_rd_data);
    wire [QPW_W-1:0] cur_sel = m_qpn_reg[QPW_W-1:0];
    wire [ST_W-1:0] cur_st = cur_word[cur_sel*FLD_W+:FLD_W];
    wire cur_in_turn = (cur_st == ST_TURN);
    // The QP's turn-table entry: the match of stage R, corrected by the previous event's update
    wire [TT-1:0] tt_sel = m_fwd_tt_reg ?
        ((m_tt_match_reg & ~w_tt_free_reg) | w_tt_alloc_reg) : m_tt_match_reg;
    wire tt_db;
    wire tt_woken;
    wire [SQ_W-1:0] tt_db_pi;
    // A doorbell processed during the turn brings work the segmenter may not have read: its
    // producer index differs from the position the turn reached
    wire tt_db_work = tt_db && (tt_db_pi != m_sq_reg);
    wire m_dec = m_valid_reg && (m_type_reg == EV_DEC);
    wire m_wake = m_valid_reg && (m_type_reg == EV_WAKE);
    wire m_turn = m_valid_reg && (m_type_reg == EV_TURN);
    wire m_db = m_valid_reg && (m_type_reg == EV_DB);

    // The QP's next state before the bypass choice. want_queue: queue in class m_cls_reg (known);
    // want_lookup: queue in the class that a lookup returns
    reg [ST_W-1:0] rule_st;
    reg want_queue;
    reg want_lookup;
    reg turn_park;
    reg set_db;
    reg set_woken;

    always @* begin
        rule_st     = cur_st;
        want_queue  = 1'b0;
        want_lookup = 1'b0;
        turn_park   = 1'b0;
        set_db      = 1'b0;
        set_woken   = 1'b0;
        if (m_dec) begin
            rule_st = ST_TURN;
        end
        // A notice is a wake without kick, except that a flush notice makes a PARKED QP IDLE:
        // the flush completes the WQEs posted so far, and the next doorbell (work posted to the
        // errored QP) queues the QP, whose turn ends STOPPED and asks for their flush
        if (m_wake) begin
            // A kick (replay decision) queues an idle QP too: its next turn takes the replay
            if ((cur_st == ST_PARKED) && m_fln_reg) begin
                rule_st = ST_IDLE;
            end else if ((cur_st == ST_PARKED) || (m_kick_reg && (cur_st == ST_IDLE))) begin
                want_lookup = 1'b1;
            end else if (cur_in_turn) begin
                set_woken = 1'b1;
            end
        end
        // A turn done for a QP that is not in its turn is a protocol error (checked) and ignored
        if (m_turn && cur_in_turn) begin
            case (m_reason_reg)
                `OMR_TURN_TOKENS, `OMR_TURN_RETRY: begin
                    want_queue = 1'b1;
                end
                `OMR_TURN_WINDOW: begin
                    want_queue = tt_woken;
                    turn_park  = !tt_woken;
                    rule_st    = ST_PARKED;
                end
                `OMR_TURN_STOPPED: begin
                    rule_st = ST_IDLE;
                end
                default: begin
                    want_queue = m_more_reg || tt_db_work;
                    rule_st    = ST_IDLE;
                end
            endcase
        end
        if (m_db) begin
            if (cur_st == ST_IDLE) begin
                want_lookup = 1'b1;
            end else if (cur_in_turn) begin
                set_db = 1'b1;
            end
        end
    end

    // The class cache's entry for the QP (read in R, forwarded from the writes of M and W). A QP
    // notice never takes its class from the cache: firmware has just rewritten word 0.
    wire cc_hit;
    wire [CLS_W-1:0] cc_cls;
    wire lk_hit = cc_hit && !m_qpn_note_reg;

    // Bypass: a QP to be queued while every list is empty, no enqueue is in W and no decision is
    // in flight goes straight to the hand-out FIFO (it would be the next decision anyway). A QP
    // to be queued by lookup bypasses only while no lookup is in flight (it would otherwise pass
    // QPs queued before it); its hand-out carries the cached class on a hit, else class 0 (the
    // turn done brings its class). With lookups in flight, a hit takes a lookup entry answered
    // with the cached class (no read), so its QP keeps its place behind them; with none, it is
    // queued at once in the cached class.
    wire bypass_ok;
    wire lk_idle = (lk_used == {LK_CNT_W{1'b0}});
    wire bypass_known = want_queue && bypass_ok;
    wire bypass_lookup = want_lookup && bypass_ok && lk_idle;
    wire bypass = bypass_known || bypass_lookup;
    wire hit_queue = want_lookup && lk_hit && lk_idle;
    wire enq_next = (want_queue && !bypass_known) || (hit_queue && !bypass_lookup);
    wire lookup_next = want_lookup && !bypass_lookup && !hit_queue;
    // The class a QP is queued in: the cached one for a QP queued by lookup, else the event's
    wire [CLS_W-1:0] queue_cls = want_lookup ? cc_cls : m_cls_reg;
    wire [ST_W-1:0] new_st = (want_queue || want_lookup) ? (bypass ? ST_TURN : ST_QUEUED) : rule_st;

    reg [WORD_W-1:0] new_word;

    always @* begin
        new_word                       = cur_word;
        new_word[cur_sel*FLD_W+:FLD_W] = new_st;
    end

    // Hand-out of a decision or a bypass, and its turn-table entry
    wire                ho_push = m_dec || bypass;
    wire [   CLS_W-1:0] ho_cls = (bypass_lookup && !lk_hit) ? {CLS_W{1'b0}} : queue_cls;
    wire [      TT-1:0] tt_alloc_onehot;
    wire [      TT-1:0] tt_free = (m_turn && cur_in_turn) ? tt_sel : {TT{1'b0}};
    wire [TT_CNT_W-1:0] tt_used;

    omr_sched_turn_table #(
        .ENTRIES(TT),
        .QPN_W  (QPN_W),
        .PI_W   (SQ_W)
    ) u_turn_table (
        .clk         (clk),
        .rst         (rst),
        .match_qpn   (r_qpn),
        .match_onehot(tt_match),
        .sel_onehot  (tt_sel),
        .sel_db      (tt_db),
        .sel_woken   (tt_woken),
        .sel_db_pi   (tt_db_pi),
        .alloc       (ho_push),
        .alloc_qpn   (m_qpn_reg),
        .alloc_onehot(tt_alloc_onehot),
        .free_onehot (tt_free),
        .set_db      (set_db),
        .set_db_pi   (m_sq_reg),
        .set_woken   (set_woken),
        .used        (tt_used)
    );

    // Class lookups: started in M; each result enters its class list (lk_enq, below)
    omr_sched_cls_lookup #(
        .ENTRIES(CLS_LOOKUPS),
        .QPN_W  (QPN_W)
    ) u_cls_lookup (
        .clk            (clk),
        .rst            (rst),
        .s_alloc_valid  (lookup_next),
        .s_alloc_qpn    (m_qpn_reg),
        .s_alloc_hit    (lk_hit),
        .s_alloc_cls    (cc_cls),
        .used           (lk_used),
        .m_ctx_req_valid(m_ctx_req_valid),
        .m_ctx_req_ready(m_ctx_req_ready),
        .m_ctx_req_qpn  (m_ctx_req_qpn),
        .m_ctx_req_tag  (m_ctx_req_tag),
        .s_ctx_rsp_valid(s_ctx_rsp_valid),
        .s_ctx_rsp_ready(s_ctx_rsp_ready),
        .s_ctx_rsp_tag  (s_ctx_rsp_tag),
        .s_ctx_rsp_word0(s_ctx_rsp_word0),
        .m_done_valid   (lk_done_valid),
        .m_done_ready   (lk_done_ready),
        .m_done_qpn     (lk_done_qpn),
        .m_done_cls     (lk_done_cls),
        .m_done_read    (lk_done_read)
    );

    // ---------------------------------------------------------------------------------------------
    // Stage W: write the word, enqueue, add a turn's packets to its class
    // ---------------------------------------------------------------------------------------------
    reg              w_enq_reg;
    reg [ QPN_W-1:0] w_qpn_reg;
    reg [ CLS_W-1:0] w_cls_reg;
    reg              w_turn_reg;
    reg [PKTS_W-1:0] w_pkts_reg;
    reg              w_cc_wr_reg;
    reg              w_cc_fill_reg;

    always @(posedge clk) begin
        if (rst) begin
            w_valid_reg    <= 1'b0;
            w_enq_reg      <= 1'b0;
            w_turn_reg     <= 1'b0;
            w_tt_alloc_reg <= {TT{1'b0}};
            w_tt_free_reg  <= {TT{1'b0}};
            w_cc_wr_reg    <= 1'b0;
        end else begin
            w_valid_reg    <= m_valid_reg;
            w_enq_reg      <= m_valid_reg && enq_next;
            w_turn_reg     <= m_turn && cur_in_turn;
            w_tt_alloc_reg <= tt_alloc_onehot;
            w_tt_free_reg  <= tt_free;
            // Class cache: a turn done fills the QP's entry with the turn's class, a QP notice
            // makes it invalid
            w_cc_wr_reg    <= (m_turn && cur_in_turn) || (m_wake && m_qpn_note_reg);
        end
    end

    always @(posedge clk) begin
        if (m_valid_reg) begin
            w_wa_reg      <= m_qpn_reg[QPN_W-1:QPW_W];
            w_data_reg    <= new_word;
            w_qpn_reg     <= m_qpn_reg;
            w_cls_reg     <= queue_cls;
            w_pkts_reg    <= m_pkts_reg;
            w_cc_fill_reg <= m_turn;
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
    // A lookup result enters its class list without an event: its QP is QUEUED from the lookup's
    // start until that enqueue (no event changes a QUEUED QP that is in no list), so it needs no
    // state read. It waits in the result register while stage W enqueues.
    wire             lk_enq = lk_done_valid && !w_enq;

    assign lk_done_ready = lk_enq;

    wire             enq_valid = w_enq || lk_enq;
    wire [CLS_W-1:0] enq_cls = w_enq ? w_cls_reg : lk_done_cls;
    wire [QPN_W-1:0] enq_qpn = w_enq ? w_qpn_reg : lk_done_qpn;

    // ---------------------------------------------------------------------------------------------
    // Class cache: read in R, hit in M; written in W (turn done fills, QP notice invalidates), or
    // else by a lookup result that came from a context read as it enters its list; cleared by
    // the init walk
    // ---------------------------------------------------------------------------------------------
    omr_sched_cls_cache #(
        .ENTRIES(CLS_CACHE_ENTRIES),
        .QPN_W  (QPN_W)
    ) u_cls_cache (
        .clk     (clk),
        .rd_en   (r_valid),
        .rd_qpn  (r_qpn),
        .hit     (cc_hit),
        .hit_cls (cc_cls),
        .wr_en   (w_valid_reg && w_cc_wr_reg),
        .wr_qpn  (w_qpn_reg),
        .wr_fill (w_cc_fill_reg),
        .wr_cls  (w_cls_reg),
        .fill_en (lk_enq && lk_done_read),
        .fill_qpn(lk_done_qpn),
        .fill_cls(lk_done_cls),
        .init_en (init_busy_reg),
        .init_idx(init_addr_reg[CC_IDX_W-1:0])
    );

    omr_sched_class_lists #(
        .NUM_QP(NUM_QP),
        .QPN_W (QPN_W)
    ) u_class_lists (
        .clk        (clk),
        .rst        (rst),
        .s_enq_valid(enq_valid),
        .s_enq_cls  (enq_cls),
        .s_enq_qpn  (enq_qpn),
        .deq_valid  (drr_take),
        .deq_cls    (drr_grant_idx),
        .deq_qpn    (lists_deq_qpn),
        .nonempty   (lists_nonempty),
        .deq_ok     (lists_deq_ok)
    );

    // ---------------------------------------------------------------------------------------------
    // Class arbitration (deficit round-robin, omr_sched_class_arb)
    // ---------------------------------------------------------------------------------------------
    wire drr_grant_valid;

    omr_sched_class_arb u_class_arb (
        .clk              (clk),
        .rst              (rst),
        .nonempty         (lists_nonempty),
        .cfg_sched_quantum(cfg_sched_quantum),
        .grant_valid      (drr_grant_valid),
        .grant_idx        (drr_grant_idx),
        .take             (drr_take),
        .add_valid        (w_turn_reg),
        .add_cls          (w_cls_reg),
        .add_pkts         (w_pkts_reg)
    );


    // Hand-out FIFO room: decisions in flight (decision register, R, M) plus its level
    wire [HO_LVL_W-1:0] ho_level;
    reg [HO_LVL_W-1:0] ho_inflight_reg;
    wire [HO_LVL_W:0] ho_used = {1'b0, ho_level} + {1'b0, ho_inflight_reg};
    wire ho_room = (ho_used < HO_DEPTH);
    wire ho_path_empty = (ho_used == {(HO_LVL_W + 1) {1'b0}});
    // Turn-table room: entries in use plus decisions in flight (each takes an entry in M)
    wire [  TT_CNT_W:0] tt_claim = {1'b0, tt_used} + {{(TT_CNT_W + 1 - HO_LVL_W) {1'b0}},
        ho_inflight_reg};
    wire tt_room = (tt_claim < TT_MAX);
    reg step_pending_reg;
    // Frozen: one decision per step, taken only once the hand-out path is empty
    wire freeze_ok = !cfg_sched_freeze || (step_pending_reg && ho_path_empty);
    wire decide_ok = running && cfg_enable && freeze_ok && ho_room && tt_room;

    assign drr_take = drr_grant_valid && decide_ok && !dec_valid_reg && lists_deq_ok[drr_grant_idx];
    // Every list empty (so no decision this cycle), no enqueue about to land (from W or a lookup
    // result, which would otherwise be passed), none in flight
    assign bypass_ok = decide_ok && !(|lists_nonempty) && !w_enq && !lk_done_valid &&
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
        .s_data ({m_qpn_reg, ho_cls}),
        .m_valid(hof_m_valid),
        .m_ready(m_sched_ready && ho_gate),
        .m_data (hof_m_data),
        .level  (ho_level)
    );

    assign m_sched_valid = hof_m_valid && ho_gate;
    assign m_sched_qpn   = hof_m_data[CLS_W+:QPN_W];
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
            evt_reg[7] <= m_wake && !m_fln_reg && !m_qpn_note_reg && ((cur_st == ST_PARKED) ||
                cur_in_turn || (m_kick_reg && (cur_st == ST_IDLE)));
        end
    end

    assign evt = evt_reg;

    // Unused outputs of the cells (levels and room are covered by the reservations above)
    wire unused_ok = &{1'b0, dbf_level, hof_s_ready};

endmodule

`default_nettype wire
