// omr_ctx_lookup: lookup pipeline of the context cache, the single point where line state
// changes. Stage 1 reads the set's tag word (per way: tag, valid, dirty, queued mode, filled,
// queued-request count, queue descriptor, spill mark; then the not-recently-used bits); stage 2
// compares the ways in parallel, picks a victim and decides, then writes the word back (the word
// written in the cycle of a read is forwarded). Per-line counts of requests in the hit FIFO keep
// a line with requests pending from eviction. A client request hitting a ready line goes to the
// hit FIFO; one hitting a queued line joins the line's queue (descriptor in the way state); a
// miss allocates a way and a queue descriptor and starts a fill, or parks in the blocked-miss
// table (which keeps its descriptor); a miss that finds no table entry or descriptor, and every
// client request of a QP that may have requests in the spill queue, joins the spill queue and
// comes back later as a spilled request, decided like a client request. A completed fill asks
// the drain for its queued requests; returning requests go to the hit FIFO and the last one ends
// queued mode and frees the descriptor. A blocked-miss retry allocates with the entry's count.
// Poisoned QPs: one bit per QP in the poison RAM (words of PBITS bits), read in stage 1 with the
// tag word and written back by stage 2: a failed fill sets its QP's bit, so does the poison write
// of a failed write-back (an operation of its own; until it is decided the write-back entry
// carries the mark), and the register file's whole-line write clears it. A poisoned QP's miss
// allocates like any other but its fill is refused (completed as the error line without a read).
// Latency: two cycles (stage 1 read, stage 2 decision); enqueues, drain jobs and fill commands
// leave through an output register (stage 3), so no decision path reaches a deep RAM's enable.
// One operation per cycle, no stall: every output has room by sizing (checked by assertions).
// After reset an init walk clears the tag RAM and the poison RAM (one word of each per cycle);
// init_done rises after it.
`default_nettype none

`include "omr_defs.vh"

module omr_ctx_lookup #(
    parameter NUM_CLIENTS     = 5,
    parameter QPN_W           = 14,
    parameter CTX_ENTRIES     = 512,
    parameter CTX_WAYS        = 4,
    parameter CTX_ROB_ENTRIES = 256,
    parameter BMT_ENTRIES     = 8,
    parameter WB_ENTRIES      = 4,
    parameter HIT_DEPTH       = 2,
    parameter CTX_QDS         = 256
) (
    // Clock and reset
    input  wire                                    clk,
    input  wire                                    rst,
    // Operation in stage 1 (from the request arbiter)
    input  wire                                    s_op_valid,
    input  wire                                    s_op_client_req,
    input  wire                                    s_op_reinj,
    input  wire                                    s_op_fill,
    input  wire                                    s_op_retry,
    input  wire                                    s_op_spill,
    input  wire                                    s_op_pmark,
    input  wire [                       QPN_W-1:0] s_op_qpn,
    input  wire [         $clog2(NUM_CLIENTS)-1:0] s_op_client,
    input  wire [              `OMR_CTX_TAG_W-1:0] s_op_tag,
    input  wire                                    s_op_write,
    input  wire [               `OMR_CTX_OP_W-1:0] s_op_wr_op,
    input  wire [              `OMR_CTX_WORDS-1:0] s_op_wmask,
    input  wire [     $clog2(CTX_ROB_ENTRIES)-1:0] s_op_slot,
    input  wire [            $clog2(CTX_WAYS)-1:0] s_op_way,
    input  wire [         $clog2(BMT_ENTRIES)-1:0] s_op_bmt,
    input  wire                                    s_op_err,
    // Hit FIFO pops (execute stage): one request of a line left the hit FIFO
    input  wire                                    hc_dec_valid,
    input  wire [         $clog2(CTX_ENTRIES)-1:0] hc_dec_line,
    // Blocked-miss table: compare, read and updates
    output wire [                       QPN_W-1:0] bmt_cmp_qpn,
    input  wire                                    bmt_match_valid,
    input  wire [         $clog2(BMT_ENTRIES)-1:0] bmt_match_idx,
    input  wire                                    bmt_set_any,
    input  wire [             $clog2(CTX_QDS)-1:0] bmt_match_qd,
    input  wire                                    bmt_match_spill,
    input  wire                                    bmt_free_any,
    output wire [         $clog2(BMT_ENTRIES)-1:0] bmt_rd_idx,
    input  wire [   $clog2(CTX_ROB_ENTRIES+1)-1:0] bmt_rd_count,
    input  wire [             $clog2(CTX_QDS)-1:0] bmt_rd_qd,
    input  wire                                    bmt_rd_spill,
    output wire                                    bmt_inc_valid,
    output wire [         $clog2(BMT_ENTRIES)-1:0] bmt_inc_idx,
    output wire                                    bmt_alloc_valid,
    output wire [                       QPN_W-1:0] bmt_alloc_qpn,
    output wire [             $clog2(CTX_QDS)-1:0] bmt_alloc_qd,
    output wire                                    bmt_alloc_spill,
    output wire                                    bmt_release_valid,
    output wire [         $clog2(BMT_ENTRIES)-1:0] bmt_release_idx,
    output wire                                    bmt_fail_valid,
    output wire [         $clog2(BMT_ENTRIES)-1:0] bmt_fail_idx,
    // Wake-up events for parked misses: set state changed
    output wire                                    ev_set_valid,
    output wire [$clog2(CTX_ENTRIES/CTX_WAYS)-1:0] ev_set,
    output wire                                    ev_hc_valid,
    output wire [$clog2(CTX_ENTRIES/CTX_WAYS)-1:0] ev_hc_set,
    // Write-back buffer: pending write-back of this QP, free entry, allocation
    output wire [                       QPN_W-1:0] wb_cmp_qpn,
    input  wire                                    wb_pend_match,
    input  wire                                    wb_free_valid,
    input  wire [          $clog2(WB_ENTRIES)-1:0] wb_free_idx,
    output wire                                    wb_alloc_valid,
    output wire [                       QPN_W-1:0] wb_alloc_qpn,
    // Marks of failed write-backs of the stage 2 QP still in their entries; their end (the bit
    // written by the entry's poison write, or the register file's whole-line write)
    input  wire                                    wb_mark_match,
    output wire                                    wb_mark_clr_valid,
    // Queue descriptor pool: head of the free list, take, release (registered)
    input  wire                                    qd_avail,
    input  wire [             $clog2(CTX_QDS)-1:0] qd_free_idx,
    output wire                                    qd_take,
    output wire                                    m_qd_release_valid,
    output wire [             $clog2(CTX_QDS)-1:0] m_qd_release_idx,
    // Spill queue: requests in it (or coming back from it); one pushed; one decided again
    input  wire                                    spill_active,
    output wire                                    spill_inc,
    output wire                                    spill_done,
    // Hit FIFO push (request, victim read, or fill write)
    output wire                                    m_hit_valid,
    input  wire                                    m_hit_ready,
    output wire                                    m_hit_req,
    output wire                                    m_hit_victim,
    output wire                                    m_hit_fill,
    output wire [         $clog2(CTX_ENTRIES)-1:0] m_hit_line,
    output wire [         $clog2(NUM_CLIENTS)-1:0] m_hit_client,
    output wire [              `OMR_CTX_TAG_W-1:0] m_hit_tag,
    output wire                                    m_hit_write,
    output wire [               `OMR_CTX_OP_W-1:0] m_hit_wr_op,
    output wire [              `OMR_CTX_WORDS-1:0] m_hit_wmask,
    output wire [     $clog2(CTX_ROB_ENTRIES)-1:0] m_hit_slot,
    output wire [          $clog2(WB_ENTRIES)-1:0] m_hit_wb_idx,
    // Logical queue enqueue (registered)
    output wire                                    m_enq_valid,
    input  wire                                    m_enq_ready,
    output wire [             $clog2(CTX_QDS)-1:0] m_enq_qid,
    output wire [                       QPN_W-1:0] m_enq_qpn,
    output wire [         $clog2(NUM_CLIENTS)-1:0] m_enq_client,
    output wire [              `OMR_CTX_TAG_W-1:0] m_enq_tag,
    output wire                                    m_enq_write,
    output wire [               `OMR_CTX_OP_W-1:0] m_enq_wr_op,
    output wire [              `OMR_CTX_WORDS-1:0] m_enq_wmask,
    output wire [     $clog2(CTX_ROB_ENTRIES)-1:0] m_enq_slot,
    // Drain job: pop this many requests of this queue (registered)
    output wire                                    m_job_valid,
    input  wire                                    m_job_ready,
    output wire [             $clog2(CTX_QDS)-1:0] m_job_qid,
    output wire [   $clog2(CTX_ROB_ENTRIES+1)-1:0] m_job_count,
    // Miss FIFO push: fill this way of the QP's set (registered)
    output wire                                    m_miss_valid,
    input  wire                                    m_miss_ready,
    output wire [                       QPN_W-1:0] m_miss_qpn,
    output wire [            $clog2(CTX_WAYS)-1:0] m_miss_way,
    output wire                                    m_miss_refuse,
    // Counter events and status
    output wire                                    evt_hit,
    output wire                                    evt_miss,
    output wire                                    evt_merge,
    output wire                                    evt_evict,
    output wire                                    evt_park,
    output wire                                    init_done
);

    localparam CL_W = $clog2(NUM_CLIENTS);
    localparam WORDS = `OMR_CTX_WORDS;
    localparam TAGC_W = `OMR_CTX_TAG_W;
    localparam WAYS = CTX_WAYS;
    localparam NUM_SETS = CTX_ENTRIES / CTX_WAYS;
    localparam SET_W = $clog2(NUM_SETS);
    localparam WAY_W = $clog2(CTX_WAYS);
    localparam LIDX_W = $clog2(CTX_ENTRIES);
    localparam TAG_W = QPN_W - SET_W;
    localparam SLOT_W = $clog2(CTX_ROB_ENTRIES);
    localparam CNT_W = $clog2(CTX_ROB_ENTRIES + 1);
    localparam BMT_W = $clog2(BMT_ENTRIES);
    localparam HCNT_W = $clog2(HIT_DEPTH + 1);
    localparam QD_W = $clog2(CTX_QDS);
    // Way state fields inside the tag word: {error, spill mark, qd, qcnt, filled, qmode, dirty,
    // valid, tag}. qd: the line's queue descriptor while in queued mode. Spill mark: the
    // line was allocated by a spilled request (or from a table entry so marked), so its QP may
    // still have requests in the spill queue; meaningful only while the spill queue is active.
    // Error: the line holds the error line of a failed or refused fill (only its state field is
    // defined): reads return it, writes are dropped, it is never written back; a whole-line write
    // of the register-file client makes it an ordinary dirty line. An error line is clean and
    // may be evicted like any line: its QP's mark is in the poison RAM.
    localparam F_TAG = 0;
    localparam F_VALID = TAG_W;
    localparam F_DIRTY = TAG_W + 1;
    localparam F_QMODE = TAG_W + 2;
    localparam F_FILLED = TAG_W + 3;
    localparam F_QCNT = TAG_W + 4;
    localparam F_QD = F_QCNT + CNT_W;
    localparam F_SPILL = F_QD + QD_W;
    localparam F_ERR = F_SPILL + 1;
    localparam WAYB = F_ERR + 1;
    localparam [CL_W-1:0] CLIENT_REGS = `OMR_CTXC_REGS;
    // Queue 0 is the spill queue; descriptors 1 .. CTX_QDS - 1 form the pool
    localparam [QD_W-1:0] QD_SPILL = 0;
    // Tag word: WAYS way fields, then WAYS not-recently-used bits
    localparam F_NRU = WAYS * WAYB;
    localparam TW_W = WAYS * WAYB + WAYS;
    localparam [CNT_W-1:0] CNT_ONE = 1;
    localparam [HCNT_W-1:0] HCNT_ONE = 1;
    // Poison RAM: one bit per QP, PBITS to a word (64, or half the QPs when fewer than 128)
    localparam NUM_QP = 1 << QPN_W;
    localparam PBITS = (QPN_W >= 7) ? 64 : (NUM_QP / 2);
    localparam PB_W = $clog2(PBITS);
    localparam PWORDS = NUM_QP / PBITS;
    localparam PA_W = $clog2(PWORDS);
    // Init walk: one word of each RAM per cycle, as many cycles as the deeper one has words
    localparam INIT_W = (PA_W > SET_W) ? PA_W : SET_W;
    localparam integer LAST_INIT = (1 << INIT_W) - 1;
    localparam [INIT_W-1:0] INIT_LAST = LAST_INIT[INIT_W-1:0];

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (CTX_WAYS < 2 || (CTX_WAYS & (CTX_WAYS - 1)) != 0) begin : g_bad_ways
            omr_param_error_ctx_lookup_ways u_error ();
        end
        if (NUM_SETS < 2 || (NUM_SETS & (NUM_SETS - 1)) != 0 || NUM_SETS * CTX_WAYS != CTX_ENTRIES)
        begin : g_bad_sets
            omr_param_error_ctx_lookup_sets u_error ();
        end
        if (TAG_W < 1) begin : g_bad_tag
            omr_param_error_ctx_lookup_tag_width u_error ();
        end
        if (HIT_DEPTH < 2) begin : g_bad_hit_depth
            omr_param_error_ctx_lookup_hit_depth u_error ();
        end
        if (CTX_QDS < 4 || (CTX_QDS & (CTX_QDS - 1)) != 0) begin : g_bad_qds
            omr_param_error_ctx_lookup_qds u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Init walk of the tag RAM and the poison RAM (the shallower one is cleared more than once)
    // ---------------------------------------------------------------------------------------------
    reg              init_busy_reg;
    reg [INIT_W-1:0] init_cnt_reg;

    always @(posedge clk) begin
        if (rst) begin
            init_busy_reg <= 1'b1;
            init_cnt_reg  <= {INIT_W{1'b0}};
        end else if (init_busy_reg) begin
            init_cnt_reg <= init_cnt_reg + 1'b1;
            if (init_cnt_reg == INIT_LAST) begin
                init_busy_reg <= 1'b0;
            end
        end
    end

    wire [SET_W-1:0] init_set = init_cnt_reg[SET_W-1:0];
    wire [ PA_W-1:0] init_pword = init_cnt_reg[PA_W-1:0];

    assign init_done = !init_busy_reg;

    // ---------------------------------------------------------------------------------------------
    // Stage 2 registers (stage 1 is the arbiter's output register; its tag read is issued now)
    // ---------------------------------------------------------------------------------------------
    reg                     l2_valid_reg;
    reg                     l2_client_reg;
    reg                     l2_reinj_reg;
    reg                     l2_fill_reg;
    reg                     l2_retry_reg;
    reg                     l2_spill_reg;
    reg                     l2_pmark_reg;
    reg [        QPN_W-1:0] l2_qpn_reg;
    reg [         CL_W-1:0] l2_client_idx_reg;
    reg [       TAGC_W-1:0] l2_tag_reg;
    reg                     l2_write_reg;
    reg [`OMR_CTX_OP_W-1:0] l2_wr_op_reg;
    reg [        WORDS-1:0] l2_wmask_reg;
    reg [       SLOT_W-1:0] l2_slot_reg;
    reg [        WAY_W-1:0] l2_way_reg;
    reg [        BMT_W-1:0] l2_bmt_reg;
    reg                     l2_err_reg;

    always @(posedge clk) begin
        if (rst) begin
            l2_valid_reg  <= 1'b0;
            l2_client_reg <= 1'b0;
            l2_reinj_reg  <= 1'b0;
            l2_fill_reg   <= 1'b0;
            l2_retry_reg  <= 1'b0;
            l2_spill_reg  <= 1'b0;
            l2_pmark_reg  <= 1'b0;
        end else begin
            l2_valid_reg  <= s_op_valid;
            l2_client_reg <= s_op_valid && s_op_client_req;
            l2_reinj_reg  <= s_op_valid && s_op_reinj;
            l2_fill_reg   <= s_op_valid && s_op_fill;
            l2_retry_reg  <= s_op_valid && s_op_retry;
            l2_spill_reg  <= s_op_valid && s_op_spill;
            l2_pmark_reg  <= s_op_valid && s_op_pmark;
        end
    end

    always @(posedge clk) begin
        if (s_op_valid) begin
            l2_qpn_reg        <= s_op_qpn;
            l2_client_idx_reg <= s_op_client;
            l2_tag_reg        <= s_op_tag;
            l2_write_reg      <= s_op_write;
            l2_wr_op_reg      <= s_op_wr_op;
            l2_wmask_reg      <= s_op_wmask;
            l2_slot_reg       <= s_op_slot;
            l2_way_reg        <= s_op_way;
            l2_bmt_reg        <= s_op_bmt;
            l2_err_reg        <= s_op_err;
        end
    end

    wire [SET_W-1:0] l2_set = l2_qpn_reg[SET_W-1:0];
    wire [TAG_W-1:0] l2_qtag = l2_qpn_reg[QPN_W-1:SET_W];

    // ---------------------------------------------------------------------------------------------
    // Tag RAM and forwarding of the word written in the cycle of the read
    // ---------------------------------------------------------------------------------------------
    wire [ TW_W-1:0] tag_rd_data;
    reg  [ TW_W-1:0] new_word;
    reg              fwd_valid_reg;
    reg  [SET_W-1:0] fwd_set_reg;
    reg  [ TW_W-1:0] fwd_word_reg;
    wire [ TW_W-1:0] cur_word;

    omr_ram_1r1w #(
        .WIDTH(TW_W),
        .DEPTH(NUM_SETS)
    ) u_tag_ram (
        .clk    (clk),
        .wr_en  (init_busy_reg || l2_valid_reg),
        .wr_addr(init_busy_reg ? init_set : l2_set),
        .wr_data(init_busy_reg ? {TW_W{1'b0}} : new_word),
        .rd_en  (s_op_valid),
        .rd_addr(s_op_qpn[SET_W-1:0]),
        .rd_data(tag_rd_data)
    );

    always @(posedge clk) begin
        if (rst) begin
            fwd_valid_reg <= 1'b0;
        end else begin
            fwd_valid_reg <= l2_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (l2_valid_reg) begin
            fwd_set_reg  <= l2_set;
            fwd_word_reg <= new_word;
        end
    end

    assign cur_word = (fwd_valid_reg && (fwd_set_reg == l2_set)) ? fwd_word_reg : tag_rd_data;

    // ---------------------------------------------------------------------------------------------
    // Hit FIFO occupancy per line (requests pushed, not yet popped by the execute stage)
    // ---------------------------------------------------------------------------------------------
    wire [CTX_ENTRIES*HCNT_W-1:0] hcnt_vec;
    wire                          hit_push_req;
    wire [            LIDX_W-1:0] hit_line;
    wire [            LIDX_W-1:0] req_line;

    genvar e;
    generate
        for (e = 0; e < CTX_ENTRIES; e = e + 1) begin : g_hcnt
            localparam [LIDX_W-1:0] LINE = e;
            reg  [HCNT_W-1:0] cnt_reg;
            wire              inc = hit_push_req && (req_line == LINE);
            wire              dec = hc_dec_valid && (hc_dec_line == LINE);

            always @(posedge clk) begin
                if (rst) begin
                    cnt_reg <= {HCNT_W{1'b0}};
                end else if (inc && !dec) begin
                    cnt_reg <= cnt_reg + 1'b1;
                end else if (dec && !inc) begin
                    cnt_reg <= cnt_reg - 1'b1;
                end
            end

            assign hcnt_vec[e*HCNT_W+:HCNT_W] = cnt_reg;
        end
    endgenerate

    // A line's last hit-FIFO request left: parked misses of its set may find a victim now.
    assign ev_hc_valid = hc_dec_valid && (hcnt_vec[hc_dec_line*HCNT_W+:HCNT_W] == HCNT_ONE);
    assign ev_hc_set   = hc_dec_line[LIDX_W-1:WAY_W];

    // ---------------------------------------------------------------------------------------------
    // Stage 2: parallel compare of the set's ways and victim choice
    // ---------------------------------------------------------------------------------------------
    reg     [WAYS*TAG_W-1:0] way_tag;
    reg     [      WAYS-1:0] way_valid;
    reg     [      WAYS-1:0] way_dirty;
    reg     [      WAYS-1:0] way_qmode;
    reg     [      WAYS-1:0] way_filled;
    reg     [WAYS*CNT_W-1:0] way_qcnt;
    reg     [      WAYS-1:0] way_pend;
    reg     [ WAYS*QD_W-1:0] way_qd;
    reg     [      WAYS-1:0] way_spill;
    reg     [      WAYS-1:0] way_err;
    reg     [      WAYS-1:0] nru;
    reg     [      WAYS-1:0] hit_vec;
    reg     [     WAY_W-1:0] hit_way;
    integer                  w_field;
    integer                  w_cmp;
    integer                  w_cand;
    integer                  w_vic;
    integer                  w_mark;

    always @* begin
        for (w_field = 0; w_field < WAYS; w_field = w_field + 1) begin
            way_tag[w_field*TAG_W+:TAG_W]  = cur_word[w_field*WAYB+F_TAG+:TAG_W];
            way_valid[w_field]             = cur_word[w_field*WAYB+F_VALID];
            way_dirty[w_field]             = cur_word[w_field*WAYB+F_DIRTY];
            way_qmode[w_field]             = cur_word[w_field*WAYB+F_QMODE];
            way_filled[w_field]            = cur_word[w_field*WAYB+F_FILLED];
            way_qcnt[w_field*CNT_W+:CNT_W] = cur_word[w_field*WAYB+F_QCNT+:CNT_W];
            way_qd[w_field*QD_W+:QD_W]     = cur_word[w_field*WAYB+F_QD+:QD_W];
            way_spill[w_field]             = cur_word[w_field*WAYB+F_SPILL];
            way_err[w_field]               = cur_word[w_field*WAYB+F_ERR];
            way_pend[w_field]              = (hcnt_vec[(l2_set*WAYS+w_field)*HCNT_W+:HCNT_W] != 0);
        end
        nru = cur_word[F_NRU+:WAYS];
    end

    // The four (two) ways are compared at once; at most one matches.
    always @* begin
        hit_way = {WAY_W{1'b0}};
        for (w_cmp = 0; w_cmp < WAYS; w_cmp = w_cmp + 1) begin
            hit_vec[w_cmp] = way_valid[w_cmp] && (way_tag[w_cmp*TAG_W+:TAG_W] == l2_qtag);
            if (hit_vec[w_cmp]) begin
                hit_way = hit_way | w_cmp[WAY_W-1:0];
            end
        end
    end

    wire             hit_any = |hit_vec;
    // A fill names its way; every other operation uses the matching way.
    wire [WAY_W-1:0] sel_way = l2_fill_reg ? l2_way_reg : hit_way;
    wire             sel_dirty = way_dirty[sel_way];
    wire             sel_qmode = way_qmode[sel_way];
    wire             sel_filled = way_filled[sel_way];
    wire [CNT_W-1:0] sel_qcnt = way_qcnt[sel_way*CNT_W+:CNT_W];
    wire [ QD_W-1:0] sel_qd = way_qd[sel_way*QD_W+:QD_W];
    wire             sel_spill = way_spill[sel_way];
    wire             sel_err = way_err[sel_way];

    // Victim candidates: invalid, or not in queued mode with no request in the hit FIFO; a dirty
    // one only when a write-back entry is free. Preference: invalid, not recently used, any;
    // lowest way first.
    reg  [ WAYS-1:0] cand;
    reg  [WAY_W-1:0] vic_way;
    reg              vic_found;

    always @* begin
        for (w_cand = 0; w_cand < WAYS; w_cand = w_cand + 1) begin
            cand[w_cand] = (!way_valid[w_cand] ||
                            (!way_qmode[w_cand] && !way_pend[w_cand])) &&
                (!way_valid[w_cand] || !way_dirty[w_cand] || wb_free_valid);
        end
    end

    always @* begin
        vic_way   = {WAY_W{1'b0}};
        vic_found = 1'b0;
        for (w_vic = WAYS - 1; w_vic >= 0; w_vic = w_vic - 1) begin
            if (cand[w_vic]) begin
                vic_way   = w_vic[WAY_W-1:0];
                vic_found = 1'b1;
            end
        end
        for (w_vic = WAYS - 1; w_vic >= 0; w_vic = w_vic - 1) begin
            if (cand[w_vic] && !nru[w_vic]) begin
                vic_way = w_vic[WAY_W-1:0];
            end
        end
        for (w_vic = WAYS - 1; w_vic >= 0; w_vic = w_vic - 1) begin
            if (cand[w_vic] && !way_valid[w_vic]) begin
                vic_way = w_vic[WAY_W-1:0];
            end
        end
    end

    wire vic_valid = way_valid[vic_way];
    wire vic_dirty = vic_valid && way_dirty[vic_way];
    wire [TAG_W-1:0] vic_tag = way_tag[vic_way*TAG_W+:TAG_W];
    // One fill per set: a way allocated and not yet filled keeps the set busy.
    wire set_busy = |(way_valid & way_qmode & ~way_filled);
    // The QP's own write-back still in flight: its fill must not read DRAM before the write
    // response, so the miss waits.
    wire can_alloc = !set_busy && vic_found && !wb_pend_match;

    // ---------------------------------------------------------------------------------------------
    // Stage 2: decision
    // ---------------------------------------------------------------------------------------------
    // Client requests and spilled requests (coming back from the spill queue) are decided alike,
    // except that only a client request can spill. A new miss needs a queue descriptor (and, to
    // park, a table entry); when it finds none it spills. While the spill queue holds requests,
    // a client request of a QP that may have some there spills behind them: a QP with no line
    // and no table entry, or whose line or entry was made from the spill queue (spill mark).
    // Only spilled requests take descriptors or table entries then, one at a time, and the
    // drain sends one back only when both are free, so a spilled request never spills again.
    wire l2_req = l2_client_reg || l2_spill_reg;
    wire can_alloc_new = can_alloc && !bmt_set_any && qd_avail;
    wire can_park = bmt_free_any && qd_avail;
    wire spill_order = spill_active &&
        (hit_any ? sel_spill : (!bmt_match_valid || bmt_match_spill));
    wire no_resource = !hit_any && !bmt_match_valid && !can_alloc_new && !can_park;
    wire act_spill = l2_client_reg && (spill_order || no_resource);
    wire l2_go = l2_req && !act_spill;
    wire act_hit_client = l2_go && hit_any && !sel_qmode;
    wire act_queue_line = l2_go && hit_any && sel_qmode;
    wire act_queue_bmt = l2_go && !hit_any && bmt_match_valid;
    wire act_alloc_client = l2_go && !hit_any && !bmt_match_valid && can_alloc_new;
    wire act_park = l2_go && !hit_any && !bmt_match_valid && !can_alloc_new;
    wire act_hit_reinj = l2_reinj_reg;
    wire act_fill = l2_fill_reg;
    wire act_alloc_retry = l2_retry_reg && can_alloc;
    wire act_retry_fail = l2_retry_reg && !can_alloc;
    wire act_alloc = act_alloc_client || act_alloc_retry;
    wire victim_push = act_alloc && vic_dirty;
    // Only a plain word write replaces whole words (set, clear and field writes modify them)
    wire full_write = l2_write_reg && (l2_wr_op_reg == `OMR_CTX_OP_WRITE) && (&l2_wmask_reg);
    // The register file rewriting the whole line: the only write that clears an error line or a
    // poisoned QP. Any other write to an error line is dropped (its mask is cleared).
    wire regs_rewrite = full_write && (l2_client_idx_reg == CLIENT_REGS);
    wire hit_push_any = act_hit_client || act_hit_reinj;
    wire drop_write = sel_err && !regs_rewrite;
    wire wr_effective = l2_write_reg && !drop_write;
    // A poisoned QP's fill is refused (its fill command is marked).
    wire fill_push = act_alloc;
    wire reinj_last = act_hit_reinj && (sel_qcnt == CNT_ONE);
    // A new miss takes the head of the descriptor pool
    wire act_new_qd = act_alloc_client || act_park;
    // Spill mark of an allocated line: made by a spilled request, or from a marked table entry
    // while the spill queue is still active
    wire alloc_spill = act_alloc_retry ? (bmt_rd_spill && spill_active) : l2_spill_reg;
    wire [QD_W-1:0] alloc_qd = act_alloc_retry ? bmt_rd_qd : qd_free_idx;

    // ---------------------------------------------------------------------------------------------
    // Poison RAM: one bit per QP. Stage 1 reads the word of its QP with the tag word; stage 2
    // writes it back when the decision changes the QP's bit (the word written in the cycle of a
    // read is forwarded, as for the tag RAM). The bit is set by a fill completion with an error
    // (a failed fill; a refused one finds it set already) and by the poison write of a failed
    // write-back whose entry still carries the mark; it is cleared when the register file's
    // whole-line write reaches the hit FIFO. A QP is poisoned while its bit is set or a failed
    // write-back entry carries its mark: the entry's mark ends at the edge that writes the bit,
    // so no decision finds the QP unmarked in between.
    // ---------------------------------------------------------------------------------------------
    wire [PA_W-1:0] l2_pword;
    wire [PB_W-1:0] l2_pbit;
    wire [PBITS-1:0] pword_rd_data;
    reg pfwd_valid_reg;
    reg [PA_W-1:0] pfwd_word_idx_reg;
    reg [PBITS-1:0] pfwd_word_reg;
    wire [PBITS-1:0] cur_pword;
    wire [PBITS-1:0] pbit_onehot;
    wire qp_poisoned;
    wire poison_set;
    wire poison_clr;
    wire pword_wr;
    wire [PBITS-1:0] pword_new;

    assign l2_pword = l2_qpn_reg[QPN_W-1:PB_W];
    assign l2_pbit = l2_qpn_reg[PB_W-1:0];
    assign pbit_onehot = {{(PBITS - 1) {1'b0}}, 1'b1} << l2_pbit;
    assign cur_pword = (pfwd_valid_reg && (pfwd_word_idx_reg == l2_pword)) ? pfwd_word_reg :
        pword_rd_data;
    assign qp_poisoned = cur_pword[l2_pbit] || wb_mark_match;
    assign poison_set = (act_fill && l2_err_reg) || (l2_pmark_reg && wb_mark_match);
    assign poison_clr = hit_push_any && regs_rewrite;
    assign pword_wr = poison_set || poison_clr;
    assign pword_new = poison_clr ? (cur_pword & ~pbit_onehot) : (cur_pword | pbit_onehot);

    omr_ram_1r1w #(
        .WIDTH(PBITS),
        .DEPTH(PWORDS)
    ) u_poison_ram (
        .clk    (clk),
        .wr_en  (init_busy_reg || pword_wr),
        .wr_addr(init_busy_reg ? init_pword : l2_pword),
        .wr_data(init_busy_reg ? {PBITS{1'b0}} : pword_new),
        .rd_en  (s_op_valid),
        .rd_addr(s_op_qpn[QPN_W-1:PB_W]),
        .rd_data(pword_rd_data)
    );

    always @(posedge clk) begin
        if (rst) begin
            pfwd_valid_reg <= 1'b0;
        end else begin
            pfwd_valid_reg <= pword_wr;
        end
    end

    always @(posedge clk) begin
        if (pword_wr) begin
            pfwd_word_idx_reg <= l2_pword;
            pfwd_word_reg     <= pword_new;
        end
    end

    // Not-recently-used bits after touching way t: set its bit; when all are set keep only it.
    function automatic [WAYS-1:0] nru_touch;
        input [WAYS-1:0] bits;
        input [WAY_W-1:0] t;
        reg [WAYS-1:0] set_bits;
        begin
            set_bits = bits | ({{(WAYS - 1) {1'b0}}, 1'b1} << t);
            if (&set_bits) begin
                nru_touch = {{(WAYS - 1) {1'b0}}, 1'b1} << t;
            end else begin
                nru_touch = set_bits;
            end
        end
    endfunction

    always @* begin
        new_word = cur_word;
        if (act_hit_client) begin
            new_word[sel_way*WAYB+F_DIRTY] = sel_dirty || wr_effective;
            new_word[F_NRU+:WAYS]          = nru_touch(nru, sel_way);
        end
        if (act_queue_line) begin
            new_word[sel_way*WAYB+F_QCNT+:CNT_W] = sel_qcnt + 1'b1;
            new_word[F_NRU+:WAYS]                = nru_touch(nru, sel_way);
        end
        if (act_hit_reinj) begin
            new_word[sel_way*WAYB+F_QCNT+:CNT_W] = sel_qcnt - 1'b1;
            new_word[sel_way*WAYB+F_QMODE]       = !reinj_last;
            new_word[sel_way*WAYB+F_DIRTY]       = sel_dirty || wr_effective;
        end
        if (hit_push_any && regs_rewrite) begin
            new_word[sel_way*WAYB+F_ERR] = 1'b0;
        end
        if (act_fill) begin
            // A failed or refused fill leaves the error line: clean, never written back.
            new_word[sel_way*WAYB+F_FILLED] = 1'b1;
            new_word[sel_way*WAYB+F_ERR]    = l2_err_reg;
        end
        if (act_alloc) begin
            new_word[vic_way*WAYB+F_QD+:QD_W]    = alloc_qd;
            new_word[vic_way*WAYB+F_SPILL]       = alloc_spill;
            new_word[vic_way*WAYB+F_ERR]         = 1'b0;
            new_word[vic_way*WAYB+F_TAG+:TAG_W]  = l2_qtag;
            new_word[vic_way*WAYB+F_VALID]       = 1'b1;
            new_word[vic_way*WAYB+F_DIRTY]       = 1'b0;
            new_word[vic_way*WAYB+F_QMODE]       = 1'b1;
            new_word[vic_way*WAYB+F_FILLED]      = 1'b0;
            new_word[vic_way*WAYB+F_QCNT+:CNT_W] = act_alloc_retry ? bmt_rd_count : CNT_ONE;
            new_word[F_NRU+:WAYS]                = nru_touch(nru, vic_way);
        end
        // With the spill queue empty no QP has requests in it: the marks of the set are stale.
        if (!spill_active) begin
            for (w_mark = 0; w_mark < WAYS; w_mark = w_mark + 1) begin
                new_word[w_mark*WAYB+F_SPILL] = 1'b0;
            end
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Stage 2 outputs
    // ---------------------------------------------------------------------------------------------
    assign hit_push_req = act_hit_client || act_hit_reinj;
    // A request pushed into the hit FIFO is always for the matching way (hit or re-injection,
    // never an allocation), so its line count does not wait for the victim choice.
    assign req_line     = {l2_set, sel_way};
    assign hit_line     = {l2_set, act_alloc ? vic_way : sel_way};

    assign m_hit_valid  = hit_push_req || victim_push || act_fill;
    assign m_hit_req    = hit_push_req;
    assign m_hit_victim = victim_push;
    assign m_hit_fill   = act_fill;
    assign m_hit_line   = hit_line;
    assign m_hit_client = l2_client_idx_reg;
    assign m_hit_tag    = l2_tag_reg;
    assign m_hit_write  = l2_write_reg;
    assign m_hit_wr_op  = l2_wr_op_reg;
    assign m_hit_wmask  = drop_write ? {WORDS{1'b0}} : l2_wmask_reg;
    assign m_hit_slot   = l2_slot_reg;
    assign m_hit_wb_idx = wb_free_idx;

    // ---------------------------------------------------------------------------------------------
    // Stage 3: enqueue, drain job, fill command and descriptor release registers. They feed the
    // logical queues' state RAMs and cell free list, the job and miss FIFOs and the descriptor
    // free list, so no path from the tag compare reaches a deep RAM's enable. The one-cycle delay
    // keeps every ordering: an enqueue and the job that pops it are delayed alike, and a drain
    // dequeue follows its job by at least two cycles.
    // ---------------------------------------------------------------------------------------------
    wire                     enq_push = act_queue_line || act_queue_bmt || act_new_qd || act_spill;
    wire                     job_push = (act_queue_line && sel_filled) || act_fill;
    reg  [         QD_W-1:0] enq_qid;
    reg                      enq_valid_reg;
    reg  [         QD_W-1:0] enq_qid_reg;
    reg  [        QPN_W-1:0] enq_qpn_reg;
    reg  [         CL_W-1:0] enq_client_reg;
    reg  [       TAGC_W-1:0] enq_tag_reg;
    reg                      enq_write_reg;
    reg  [`OMR_CTX_OP_W-1:0] enq_wr_op_reg;
    reg  [        WORDS-1:0] enq_wmask_reg;
    reg  [       SLOT_W-1:0] enq_slot_reg;
    reg                      job_valid_reg;
    reg  [         QD_W-1:0] job_qid_reg;
    reg  [        CNT_W-1:0] job_count_reg;
    reg                      miss_valid_reg;
    reg                      miss_refuse_reg;
    reg  [        QPN_W-1:0] miss_qpn_reg;
    reg  [        WAY_W-1:0] miss_way_reg;
    reg                      rel_valid_reg;
    reg  [         QD_W-1:0] rel_idx_reg;

    always @* begin
        enq_qid = sel_qd;
        if (act_queue_bmt) begin
            enq_qid = bmt_match_qd;
        end
        if (act_new_qd) begin
            enq_qid = qd_free_idx;
        end
        if (act_spill) begin
            enq_qid = QD_SPILL;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            enq_valid_reg  <= 1'b0;
            job_valid_reg  <= 1'b0;
            miss_valid_reg <= 1'b0;
            rel_valid_reg  <= 1'b0;
        end else begin
            enq_valid_reg  <= enq_push;
            job_valid_reg  <= job_push;
            miss_valid_reg <= fill_push;
            rel_valid_reg  <= reinj_last;
        end
    end

    always @(posedge clk) begin
        if (enq_push) begin
            enq_qid_reg    <= enq_qid;
            enq_qpn_reg    <= l2_qpn_reg;
            enq_client_reg <= l2_client_idx_reg;
            enq_tag_reg    <= l2_tag_reg;
            enq_write_reg  <= l2_write_reg;
            enq_wr_op_reg  <= l2_wr_op_reg;
            enq_wmask_reg  <= l2_wmask_reg;
            enq_slot_reg   <= l2_slot_reg;
        end
        // A request queued behind a line already filled is drained by its own job; the fill's
        // job covers every request queued before it.
        if (job_push) begin
            job_qid_reg   <= sel_qd;
            job_count_reg <= act_fill ? sel_qcnt : CNT_ONE;
        end
        if (fill_push) begin
            miss_refuse_reg <= qp_poisoned;
            miss_qpn_reg    <= l2_qpn_reg;
            miss_way_reg    <= vic_way;
        end
        if (reinj_last) begin
            rel_idx_reg <= sel_qd;
        end
    end

    assign m_enq_valid        = enq_valid_reg;
    assign m_enq_qid          = enq_qid_reg;
    assign m_enq_qpn          = enq_qpn_reg;
    assign m_enq_client       = enq_client_reg;
    assign m_enq_tag          = enq_tag_reg;
    assign m_enq_write        = enq_write_reg;
    assign m_enq_wr_op        = enq_wr_op_reg;
    assign m_enq_wmask        = enq_wmask_reg;
    assign m_enq_slot         = enq_slot_reg;

    assign m_job_valid        = job_valid_reg;
    assign m_job_qid          = job_qid_reg;
    assign m_job_count        = job_count_reg;

    assign m_qd_release_valid = rel_valid_reg;
    assign m_qd_release_idx   = rel_idx_reg;
    assign qd_take            = act_new_qd;
    assign spill_inc          = act_spill;
    assign spill_done         = l2_spill_reg;

    assign m_miss_valid       = miss_valid_reg;
    assign m_miss_qpn         = miss_qpn_reg;
    assign m_miss_way         = miss_way_reg;
    assign m_miss_refuse      = miss_refuse_reg;

    assign wb_mark_clr_valid  = l2_pmark_reg || poison_clr;

    assign wb_cmp_qpn         = l2_qpn_reg;
    assign wb_alloc_valid     = victim_push;
    assign wb_alloc_qpn       = {vic_tag, l2_set};

    assign bmt_cmp_qpn        = l2_qpn_reg;
    assign bmt_rd_idx         = l2_bmt_reg;
    assign bmt_inc_valid      = act_queue_bmt;
    assign bmt_inc_idx        = bmt_match_idx;
    assign bmt_alloc_valid    = act_park;
    assign bmt_alloc_qpn      = l2_qpn_reg;
    assign bmt_alloc_qd       = qd_free_idx;
    assign bmt_alloc_spill    = l2_spill_reg;
    assign bmt_release_valid  = act_alloc_retry;
    assign bmt_release_idx    = l2_bmt_reg;
    assign bmt_fail_valid     = act_retry_fail;
    assign bmt_fail_idx       = l2_bmt_reg;

    // Set events: the fill ended the set's busy time, a retry left the table, or the last queued
    // request of a line left queued mode (its way may become a victim).
    assign ev_set_valid       = act_fill || act_alloc_retry || reinj_last;
    assign ev_set             = l2_set;

    assign evt_hit            = act_hit_client || (act_queue_line && sel_filled);
    assign evt_miss           = act_alloc_client || act_park;
    assign evt_merge          = (act_queue_line && !sel_filled) || act_queue_bmt;
    assign evt_evict          = act_alloc && vic_valid;
    assign evt_park           = act_park;

    // Readys are checked by the bound assertions: the pipeline never waits for them.
    wire unused_readys = m_hit_ready ^ m_enq_ready ^ m_job_ready ^ m_miss_ready;

endmodule

`default_nettype wire
