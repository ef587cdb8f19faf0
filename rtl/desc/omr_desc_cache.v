// omr_desc_cache: descriptor cache. DESC_CELLS cells of DESC_SLOTS 64-byte WQE segments in one
// data RAM, in sets of DESC_WAYS cells: a QP's set is its low QPN bits, its cell the way its
// owner tag holds or a victim way (omr_desc_ways). A cell record (record RAM) holds the owner
// tag, a window [base, end) of the owner's SQ (slot = SQ index mod DESC_SLOTS), the length of the
// WQE starting in each slot (decoded at landing), the owner's SQ base and size, a refill-in-
// flight flag, a refill sequence number and one waiting request. Stage 1 takes a QP notice, a
// refill segment, a request (a replayed waiting request first) or a doorbell hint and reads the
// record (a request also the slot of its index); stage 2 decides and writes the record back. A
// hit returns the WQE's segments, one beat each. A request whose WQE a refill in flight (or one
// it starts) will bring waits in the record and is replayed through stage 1 when the landing
// covers its WQE or the refill ends, so responses leave out of request order. hit = 0 (one
// beat): no refill credit, no room to wait, or the cell is held by another QP; err = 1: the
// refill it waited for returned an AXI error. A hint for the owner of a cell starts the refill
// past the window; a notice (the QP's context word 0 written) ends the QP's window, and a request
// waiting in it is answered hit = 0. Record RAM cleared after reset (DESC_CELLS cycles).
// omr_desc_refill issues refills and returns their segments in request order; omr_desc_rsp
// answers. Latency: request to first response beat 2 cycles on a hit; a waiting request is
// answered 4 cycles after its WQE's last segment lands. Throughput: one request per 2 cycles (per
// 1 + nseg cycles for multi-segment WQEs); one refill segment per cycle between them.
// Handshakes: valid/ready; s_db_hint and s_qp_new have no ready (a newer hint replaces one).
`default_nettype none

`include "omr_defs.vh"

module omr_desc_cache #(
    parameter DATA_W = 512,
    parameter NUM_QP = 16384,
    parameter QPN_W = 14,
    parameter DESC_CELLS = 256,
    parameter DESC_SLOTS = 8,
    parameter DESC_WAYS = 1  // cells per set, power of two below DESC_CELLS (1: direct-mapped)
) (
    // Clock and reset
    input  wire                       clk,
    input  wire                       rst,
    // WQE request from the segmenter
    input  wire                       s_wqe_req_valid,
    output wire                       s_wqe_req_ready,
    input  wire [          QPN_W-1:0] s_wqe_req_qpn,
    input  wire [ `OMR_SEG_IDX_W-1:0] s_wqe_req_idx,
    input  wire [ `OMR_SEG_IDX_W-1:0] s_wqe_req_sq_pi,
    input  wire [    `OMR_ADDR_W-1:0] s_wqe_req_sq_base,
    input  wire [                3:0] s_wqe_req_sq_log,
    input  wire [ `OMR_DMA_TAG_W-1:0] s_wqe_req_tag,
    // WQE response to the segmenter
    output wire                       m_wqe_rsp_valid,
    input  wire                       m_wqe_rsp_ready,
    output wire [ `OMR_DMA_TAG_W-1:0] m_wqe_rsp_tag,
    output wire                       m_wqe_rsp_hit,
    output wire                       m_wqe_rsp_err,
    output wire [     `OMR_SEG_W-1:0] m_wqe_rsp_seg,
    output wire                       m_wqe_rsp_last,
    // Doorbell hint: a copy of each doorbell the scheduler accepts (no ready)
    input  wire                       s_db_hint_valid,
    input  wire [          QPN_W-1:0] s_db_hint_qpn,
    input  wire [ `OMR_SEG_IDX_W-1:0] s_db_hint_sq_pi,
    // QP (re)configured: firmware wrote the QP's context word 0 (creation included); no ready
    input  wire                       s_qp_new_valid,
    input  wire [          QPN_W-1:0] s_qp_new_qpn,
    // DMA read client: refill requests
    output wire                       m_rd_req_valid,
    input  wire                       m_rd_req_ready,
    output wire [    `OMR_ADDR_W-1:0] m_rd_req_addr,
    output wire [ `OMR_DMA_LEN_W-1:0] m_rd_req_len,
    output wire [ `OMR_DMA_TAG_W-1:0] m_rd_req_tag,
    // DMA read client: refill data, in request order
    input  wire                       s_rd_data_valid,
    output wire                       s_rd_data_ready,
    input  wire [         DATA_W-1:0] s_rd_data_data,
    input  wire                       s_rd_data_last,
    input  wire [ `OMR_DMA_TAG_W-1:0] s_rd_data_tag,
    input  wire                       s_rd_data_err,
    // Configuration
    input  wire [                3:0] cfg_desc_refill_thresh,
    // Counter events and status
    output wire [`OMR_EVT_UNIT_W-1:0] evt,
    output wire                       init_done
);

    localparam SEG_W = `OMR_SEG_W;
    localparam SQ_W = `OMR_SEG_IDX_W;
    localparam TAG_W = `OMR_DMA_TAG_W;
    localparam ADDR_W = `OMR_ADDR_W;
    localparam CELL_W = $clog2(DESC_CELLS);
    localparam SLOT_W = $clog2(DESC_SLOTS);
    localparam CNT_W = SLOT_W + 1;
    localparam WAY_W = $clog2(DESC_WAYS);
    localparam SET_W = CELL_W - WAY_W;
    localparam OWN_W = QPN_W - SET_W;
    localparam DADDR_W = CELL_W + SLOT_W;
    // WQE length of a slot (1 to 5 segments)
    localparam NSEG_W = 3;
    // Refills decided and not yet fully returned; the sequence number has one more bit than
    // needed to count them, so a stale refill never meets its own sequence number again
    localparam REFILL_OUT = 16;
    localparam ROUT_W = $clog2(REFILL_OUT + 1);
    localparam SEQ_W = $clog2(REFILL_OUT) + 1;
    // Requests waiting (in a record or in the replay FIFO); at most one per cell
    localparam PARK_MAX = 16;
    localparam PARK_W = $clog2(PARK_MAX + 1);
    // Misses without refill taken by other QPs before an unused cell is taken anyway
    localparam DENY_W = 8;
    localparam [DENY_W-1:0] DENY_MAX = {DENY_W{1'b1}};
    localparam [CNT_W-1:0] SLOTS_C = DESC_SLOTS[CNT_W-1:0];
    localparam [4:0] SLOTS_5 = DESC_SLOTS[4:0];
    localparam [SQ_W-1:0] SLOTS_16 = DESC_SLOTS[SQ_W-1:0];
    // Cell record fields
    localparam R_VALID = 0;
    localparam R_INFL = 1;
    localparam R_USED = 2;
    localparam R_WAIT = 3;
    localparam R_WOKEN = 4;
    localparam R_ERR = 5;
    localparam R_CWAIT = 6;  // the waiting request waits for a refill credit, not a landing
    localparam R_OWN_LSB = 7;
    localparam R_BASE_LSB = R_OWN_LSB + OWN_W;
    localparam R_END_LSB = R_BASE_LSB + SQ_W;
    localparam R_CNT_LSB = R_END_LSB + SQ_W;
    localparam R_SEQ_LSB = R_CNT_LSB + CNT_W;
    localparam R_DENY_LSB = R_SEQ_LSB + SEQ_W;
    localparam R_SQB_LSB = R_DENY_LSB + DENY_W;
    localparam R_SQL_LSB = R_SQB_LSB + ADDR_W;
    localparam R_WTAG_LSB = R_SQL_LSB + 4;
    localparam R_WIDX_LSB = R_WTAG_LSB + TAG_W;
    localparam R_WPI_LSB = R_WIDX_LSB + SQ_W;
    localparam R_NSEG_LSB = R_WPI_LSB + SQ_W;
    localparam REC_W = R_NSEG_LSB + NSEG_W * DESC_SLOTS;
    // Replay entry: cell and the slot of the waiting index (the record keeps the request)
    localparam RP_W = CELL_W + SLOT_W;
    localparam [CELL_W-1:0] LAST_CELL = {CELL_W{1'b1}};

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (NUM_QP != (1 << QPN_W)) begin : g_bad_num_qp
            omr_param_error_desc_cache_num_qp u_error ();
        end
        if (DESC_CELLS != (1 << CELL_W) || DESC_CELLS < 2 || CELL_W >= QPN_W) begin : g_bad_cells
            omr_param_error_desc_cache_cells u_error ();
        end
        if (DESC_WAYS != (1 << WAY_W) || WAY_W >= CELL_W) begin : g_bad_ways
            omr_param_error_desc_cache_ways u_error ();
        end
        if (DESC_SLOTS != (1 << SLOT_W) || DESC_SLOTS < `OMR_WQE_MAX_SEG - 1 || DESC_SLOTS > 8)
        begin : g_bad_slots
            omr_param_error_desc_cache_slots u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Record RAM clear after reset
    // ---------------------------------------------------------------------------------------------
    reg              init_busy_reg;
    reg [CELL_W-1:0] init_addr_reg;

    always @(posedge clk) begin
        if (rst) begin
            init_busy_reg <= 1'b1;
            init_addr_reg <= {CELL_W{1'b0}};
        end else if (init_busy_reg) begin
            init_addr_reg <= init_addr_reg + 1'b1;
            if (init_addr_reg == LAST_CELL) begin
                init_busy_reg <= 1'b0;
            end
        end
    end

    assign init_done = !init_busy_reg;

    // ---------------------------------------------------------------------------------------------
    // Refill issue and return
    // ---------------------------------------------------------------------------------------------
    reg               s3_valid;
    reg  [ SEQ_W-1:0] s3_seq;
    reg  [  SQ_W-1:0] s3_start;
    reg  [ CNT_W-1:0] s3_free;
    reg  [ADDR_W-1:0] s3_sq_base;
    reg  [       3:0] s3_sq_log;
    wire              land_valid;
    wire              land_grant;
    wire [CELL_W-1:0] land_cell;
    wire [ OWN_W-1:0] land_owner;
    wire [ SEQ_W-1:0] land_seq;
    wire [  SQ_W-1:0] land_idx;
    wire [ SEG_W-1:0] land_data;
    wire [NSEG_W-1:0] land_nseg;
    wire              land_err;
    wire              land_last;
    wire              refill_done;
    reg  [CELL_W-1:0] s2_cell_reg;
    reg  [ OWN_W-1:0] s2_owner_reg;
    reg  [  SQ_W-1:0] s2_sq_pi_reg;
    wire [ OWN_W-1:0] q_owner;
    wire [  SQ_W-1:0] q_sq_pi;

    omr_desc_refill #(
        .DATA_W    (DATA_W),
        .CELL_W    (CELL_W),
        .OWN_W     (OWN_W),
        .SEQ_W     (SEQ_W),
        .CNT_W     (CNT_W),
        .REFILL_OUT(REFILL_OUT)
    ) u_refill (
        .clk            (clk),
        .rst            (rst),
        .s_iss_valid    (s3_valid),
        .s_iss_cell     (s2_cell_reg),
        .s_iss_owner    (q_owner),
        .s_iss_seq      (s3_seq),
        .s_iss_start    (s3_start),
        .s_iss_free     (s3_free),
        .s_iss_sq_pi    (q_sq_pi),
        .s_iss_sq_base  (s3_sq_base),
        .s_iss_sq_log   (s3_sq_log),
        .m_rd_req_valid (m_rd_req_valid),
        .m_rd_req_ready (m_rd_req_ready),
        .m_rd_req_addr  (m_rd_req_addr),
        .m_rd_req_len   (m_rd_req_len),
        .m_rd_req_tag   (m_rd_req_tag),
        .s_rd_data_valid(s_rd_data_valid),
        .s_rd_data_ready(s_rd_data_ready),
        .s_rd_data_data (s_rd_data_data),
        .s_rd_data_last (s_rd_data_last),
        .s_rd_data_tag  (s_rd_data_tag),
        .s_rd_data_err  (s_rd_data_err),
        .m_land_valid   (land_valid),
        .m_land_ready   (land_grant),
        .m_land_cell    (land_cell),
        .m_land_owner   (land_owner),
        .m_land_seq     (land_seq),
        .m_land_idx     (land_idx),
        .m_land_data    (land_data),
        .m_land_nseg    (land_nseg),
        .m_land_err     (land_err),
        .m_land_last    (land_last),
        .refill_done    (refill_done)
    );

    // ---------------------------------------------------------------------------------------------
    // Doorbell hint: held until stage 1 takes it; a newer hint replaces one not yet taken
    // ---------------------------------------------------------------------------------------------
    reg              hint_valid_reg;
    reg  [QPN_W-1:0] hint_qpn_reg;
    reg  [ SQ_W-1:0] hint_sq_pi_reg;
    wire             hint_grant;

    always @(posedge clk) begin
        if (rst) begin
            hint_valid_reg <= 1'b0;
        end else if (s_db_hint_valid) begin
            hint_valid_reg <= 1'b1;
        end else if (hint_grant) begin
            hint_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (s_db_hint_valid) begin
            hint_qpn_reg   <= s_db_hint_qpn;
            hint_sq_pi_reg <= s_db_hint_sq_pi;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // QP notice: held until stage 1 takes it, ahead of every other event (the next cycle out of
    // the init walk), so a notice is never replaced by a newer one: notices come from firmware
    // QP commands, many cycles apart
    // ---------------------------------------------------------------------------------------------
    reg              new_valid_reg;
    reg  [QPN_W-1:0] new_qpn_reg;
    wire             new_grant = new_valid_reg && !init_busy_reg;

    always @(posedge clk) begin
        if (rst) begin
            new_valid_reg <= 1'b0;
        end else if (s_qp_new_valid) begin
            new_valid_reg <= 1'b1;
        end else if (new_grant) begin
            new_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (s_qp_new_valid) begin
            new_qpn_reg <= s_qp_new_qpn;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Replay FIFO: cells whose waiting request is woken (its WQE has landed or its refill
    // ended), to stage 1 ahead of new requests; the request itself stays in the record, and the
    // park count reserves room for every waiting request
    // ---------------------------------------------------------------------------------------------
    wire              rp_s_valid;
    wire              rp_s_ready;
    wire [  RP_W-1:0] rp_s_data;
    wire              rp_valid;
    wire              rp_grant;
    wire [  RP_W-1:0] rp_data;
    wire [PARK_W-1:0] rp_level;

    omr_fifo_sync #(
        .WIDTH(RP_W),
        .DEPTH(PARK_MAX)
    ) u_replay_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(rp_s_valid),
        .s_ready(rp_s_ready),
        .s_data (rp_s_data),
        .m_valid(rp_valid),
        .m_ready(rp_grant),
        .m_data (rp_data),
        .level  (rp_level)
    );

    wire [CELL_W-1:0] rp_cell = rp_data[RP_W-1-:CELL_W];
    wire [SLOT_W-1:0] rp_slot = rp_data[SLOT_W-1:0];

    // ---------------------------------------------------------------------------------------------
    // Cell choice (omr_desc_ways): one lookup per cycle, for the notice, else a new request, else
    // the hint; with several ways a hint waits while a new request is offered (the lookup is
    // the request's). Replays and landings carry their cell.
    // ---------------------------------------------------------------------------------------------
    wire [ QPN_W-1:0] lk_qpn = new_valid_reg ? new_qpn_reg : (s_wqe_req_valid ? s_wqe_req_qpn :
        hint_qpn_reg);
    wire [CELL_W-1:0] lk_cell;
    wire hint_lk_ok = (WAY_W == 0) || !s_wqe_req_valid;
    reg rec_wr_en;
    reg [CELL_W-1:0] rec_wr_addr;
    reg [REC_W-1:0] rec_wr_data;
    wire way_step;

    omr_desc_ways #(
        .QPN_W (QPN_W),
        .CELL_W(CELL_W),
        .WAY_W (WAY_W),
        .OWN_W (OWN_W)
    ) u_ways (
        .clk     (clk),
        .rst     (rst),
        .wr_en   (rec_wr_en),
        .wr_cell (rec_wr_addr),
        .wr_valid(rec_wr_data[R_VALID]),
        .wr_used (rec_wr_data[R_USED]),
        .wr_held (rec_wr_data[R_WAIT] || rec_wr_data[R_WOKEN]),
        .wr_owner(rec_wr_data[R_OWN_LSB+:OWN_W]),
        .step    (way_step),
        .lk_qpn  (lk_qpn),
        .lk_cell (lk_cell)
    );

    // ---------------------------------------------------------------------------------------------
    // Stage 1: a landing, a request (replay first) or a hint reads the cell record; a request
    // also reads the slot of its index. A request is admitted only when stage 2 holds no request
    // and the response sequencer is idle, so all data reads of one request finish before the
    // next request can change a window; landing and request alternate priority when both wait;
    // a hint goes when neither does.
    // ---------------------------------------------------------------------------------------------
    reg s2_valid_reg;
    reg s2_req_reg;
    reg s2_hint_reg;
    reg s2_new_reg;
    reg s2_replay_reg;
    wire rsp_room;
    wire seq_busy;
    wire land_seq_ok;
    wire seq_rd;
    wire [DADDR_W-1:0] seq_rd_addr;
    reg prio_land_reg;

    wire req_any = rp_valid || s_wqe_req_valid;
    wire req_cand = req_any && !init_busy_reg && !(s2_valid_reg && s2_req_reg) && !seq_busy &&
        rsp_room && !new_valid_reg;
    wire req_grant = req_cand && (!land_valid || !prio_land_reg);
    wire land_fire = land_valid && land_grant;

    assign land_grant = land_valid && !init_busy_reg && land_seq_ok && !new_valid_reg &&
        (!req_cand || prio_land_reg);
    assign rp_grant = req_grant && rp_valid;
    assign s_wqe_req_ready = req_grant && !rp_valid;
    assign hint_grant = hint_valid_reg && !init_busy_reg && !req_grant && !land_fire &&
        !new_grant && hint_lk_ok;

    always @(posedge clk) begin
        if (rst) begin
            prio_land_reg <= 1'b0;
        end else if (land_fire) begin
            prio_land_reg <= 1'b0;
        end else if (req_grant) begin
            prio_land_reg <= 1'b1;
        end
    end

    wire s1_valid = req_grant || land_fire || hint_grant || new_grant;
    wire [CELL_W-1:0] req_cell = rp_valid ? rp_cell : lk_cell;
    wire [CELL_W-1:0] hint_cell = (WAY_W == 0) ? hint_qpn_reg[CELL_W-1:0] : lk_cell;
    // A new request of the notice's QP in stage 2 may take a cell in this cycle, which the cell
    // choice (one cycle old) does not show yet: the notice then takes that request's cell (a QP
    // never holds two cells of its set, so it is the QP's cell if the request takes or keeps
    // one; otherwise it is another QP's, and stage 2 finds no owner match there). From registers
    // only, beside the lookup.
    wire new_s2_same = s2_valid_reg && s2_req_reg && !s2_replay_reg &&
        (s2_owner_reg == new_qpn_reg[QPN_W-1:SET_W]) &&
        (s2_cell_reg[CELL_W-1:WAY_W] == new_qpn_reg[SET_W-1:0]);
    wire [CELL_W-1:0] s1_cell = (new_grant && new_s2_same) ? s2_cell_reg :
        ((req_grant && rp_valid) ? rp_cell : (land_fire ? land_cell :
        (hint_grant ? hint_cell : lk_cell)));
    wire [SLOT_W-1:0] s1_slot = rp_valid ? rp_slot : s_wqe_req_idx[SLOT_W-1:0];

    // Stage 2 registers
    reg [SQ_W-1:0] s2_idx_reg;
    reg [ADDR_W-1:0] s2_sq_base_reg;
    reg [3:0] s2_sq_log_reg;
    reg [TAG_W-1:0] s2_tag_reg;
    reg [SEQ_W-1:0] s2_seq_reg;
    reg s2_last_reg;
    reg s2_err_reg;
    reg [NSEG_W-1:0] s2_nseg_reg;
    reg [SEG_W-1:0] s2_data_reg;
    reg s2_rec_fwd_reg;
    reg s2_data_fwd_reg;
    wire s2_req = s2_valid_reg && s2_req_reg;
    wire s2_hint = s2_valid_reg && s2_hint_reg;
    wire s2_new = s2_valid_reg && s2_new_reg;
    wire s2_land = s2_valid_reg && !s2_req_reg && !s2_hint_reg && !s2_new_reg;

    always @(posedge clk) begin
        if (rst) begin
            s2_valid_reg <= 1'b0;
        end else begin
            s2_valid_reg <= s1_valid;
        end
    end

    always @(posedge clk) begin
        if (s1_valid) begin
            s2_req_reg <= req_grant;
            s2_hint_reg <= hint_grant;
            s2_new_reg <= new_grant;
            s2_replay_reg <= rp_grant;
            s2_cell_reg <= s1_cell;
            s2_owner_reg <= new_grant ? new_qpn_reg[QPN_W-1:SET_W] :
                (req_grant ? s_wqe_req_qpn[QPN_W-1:SET_W] :
                (land_fire ? land_owner : hint_qpn_reg[QPN_W-1:SET_W]));
            s2_idx_reg <= req_grant ? s_wqe_req_idx : land_idx;
            s2_sq_pi_reg <= req_grant ? s_wqe_req_sq_pi : hint_sq_pi_reg;
            s2_sq_base_reg <= s_wqe_req_sq_base;
            s2_sq_log_reg <= s_wqe_req_sq_log;
            s2_tag_reg <= s_wqe_req_tag;
            s2_seq_reg <= land_seq;
            s2_last_reg <= land_last;
            s2_err_reg <= land_err;
            s2_nseg_reg <= land_nseg;
            // The record written by stage 2 this cycle is forwarded to this event next cycle
            s2_rec_fwd_reg <= s2_valid_reg && (s2_cell_reg == s1_cell);
            // The slot a landing in stage 2 may write this cycle is the slot this request read
            s2_data_fwd_reg <= s2_land && (s2_cell_reg == s1_cell) &&
                (s2_idx_reg[SLOT_W-1:0] == s1_slot);
        end
    end

    always @(posedge clk) begin
        if (land_fire) begin
            s2_data_reg <= land_data;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // RAMs: cell records and segment data
    // ---------------------------------------------------------------------------------------------
    wire [  REC_W-1:0] rec_rd_data;
    wire               dat_wr_en;
    wire [  SEG_W-1:0] dat_rd_data;
    wire               dat_rd_en;
    wire [DADDR_W-1:0] dat_rd_addr;

    omr_ram_1r1w #(
        .WIDTH(REC_W),
        .DEPTH(DESC_CELLS)
    ) u_record_ram (
        .clk    (clk),
        .wr_en  (rec_wr_en),
        .wr_addr(rec_wr_addr),
        .wr_data(rec_wr_data),
        .rd_en  (s1_valid),
        .rd_addr(s1_cell),
        .rd_data(rec_rd_data)
    );

    assign dat_rd_en   = req_grant || seq_rd;
    assign dat_rd_addr = req_grant ? {req_cell, s1_slot} : seq_rd_addr;

    omr_ram_1r1w #(
        .WIDTH(SEG_W),
        .DEPTH(DESC_CELLS * DESC_SLOTS)
    ) u_data_ram (
        .clk    (clk),
        .wr_en  (dat_wr_en),
        .wr_addr({s2_cell_reg, s2_idx_reg[SLOT_W-1:0]}),
        .wr_data(s2_data_reg),
        .rd_en  (dat_rd_en),
        .rd_addr(dat_rd_addr),
        .rd_data(dat_rd_data)
    );

    // ---------------------------------------------------------------------------------------------
    // Stage 2: forwarding and the cell record fields. No decision depends on the data RAM: the
    // WQE length of each slot is in the record, written when the segment lands.
    // ---------------------------------------------------------------------------------------------
    reg [REC_W-1:0] rec_fwd_data_reg;
    reg [SEG_W-1:0] dat_fwd_data_reg;
    reg dat_fwd_valid_reg;
    wire [REC_W-1:0] rec = s2_rec_fwd_reg ? rec_fwd_data_reg : rec_rd_data;
    wire [SEG_W-1:0] seg0 = (s2_data_fwd_reg && dat_fwd_valid_reg) ? dat_fwd_data_reg : dat_rd_data;

    wire r_valid = rec[R_VALID];
    wire r_infl = rec[R_INFL];
    wire r_used = rec[R_USED];
    wire r_wait = rec[R_WAIT];
    wire r_woken = rec[R_WOKEN];
    wire r_err = rec[R_ERR];
    wire r_cwait = rec[R_CWAIT];
    wire [OWN_W-1:0] r_owner = rec[R_OWN_LSB+:OWN_W];
    wire [SQ_W-1:0] r_base = rec[R_BASE_LSB+:SQ_W];
    wire [SQ_W-1:0] r_end = rec[R_END_LSB+:SQ_W];
    wire [CNT_W-1:0] r_cnt = rec[R_CNT_LSB+:CNT_W];
    wire [SEQ_W-1:0] r_seq = rec[R_SEQ_LSB+:SEQ_W];
    wire [DENY_W-1:0] r_deny = rec[R_DENY_LSB+:DENY_W];
    wire [ADDR_W-1:0] r_sq_base = rec[R_SQB_LSB+:ADDR_W];
    wire [3:0] r_sq_log = rec[R_SQL_LSB+:4];
    wire [TAG_W-1:0] r_wtag = rec[R_WTAG_LSB+:TAG_W];
    wire [SQ_W-1:0] r_widx = rec[R_WIDX_LSB+:SQ_W];
    wire [SQ_W-1:0] r_wpi = rec[R_WPI_LSB+:SQ_W];
    wire [NSEG_W*DESC_SLOTS-1:0] r_nseg = rec[R_NSEG_LSB+:NSEG_W*DESC_SLOTS];

    // The request in stage 2: a replayed request is the record's waiting request (the cell is
    // held while it is woken, so the record's owner is its QP)
    wire [OWN_W-1:0] q_owner_w = s2_replay_reg ? r_owner : s2_owner_reg;
    wire [SQ_W-1:0] q_idx = s2_replay_reg ? r_widx : s2_idx_reg;
    wire [SQ_W-1:0] q_sq_pi_w = s2_replay_reg ? r_wpi : s2_sq_pi_reg;
    wire [TAG_W-1:0] q_tag = s2_replay_reg ? r_wtag : s2_tag_reg;

    assign q_owner = q_owner_w;
    assign q_sq_pi = q_sq_pi_w;

    // Request: window position of the index and the WQE's length. off and ahead are independent
    // subtractions from the record, so the decision is one adder deep.
    wire owner_match = r_valid && (r_owner == q_owner_w);
    wire [SQ_W-1:0] off = q_idx - r_base;
    wire [CNT_W-1:0] ahead = r_end[CNT_W-1:0] - q_idx[CNT_W-1:0];
    wire off_small = (off[SQ_W-1:SLOT_W] == {(SQ_W - SLOT_W) {1'b0}});
    wire             in_win = owner_match && (off[SQ_W-1:CNT_W] == {(SQ_W - CNT_W) {1'b0}}) &&
        (off[CNT_W-1:0] < r_cnt);
    wire [NSEG_W-1:0] nseg_eff = r_nseg[q_idx[SLOT_W-1:0]*NSEG_W+:NSEG_W];
    // Segments answered from the cell: a WQE longer than a cell (only where DESC_SLOTS < 5) has
    // the cell's worth there, and its last segment comes from a refill (below)
    wire [4:0] nseg_5 = {{(5 - NSEG_W) {1'b0}}, nseg_eff};
    wire long_wqe = (nseg_5 > SLOTS_5);
    wire [4:0] deliver = long_wqe ? SLOTS_5 : nseg_5;
    wire fits = ({{(5 - CNT_W) {1'b0}}, ahead} >= deliver);
    wire credit_ok;
    // A replayed request that waited for a refill credit holds the one reserved at its wake
    wire cw_replay = s2_replay_reg && r_cwait;
    wire credit_req = credit_ok || cw_replay;
    // Producer index ahead of the window end or of the request index: a difference with the top
    // bit set is an older producer index (the ring holds at most 2^15 segments), never more work
    wire [SQ_W-1:0] pi_to_end = q_sq_pi_w - r_end;
    wire [SQ_W-1:0] pi_ahead = q_sq_pi_w - q_idx;
    wire sq_more_at_end = (pi_to_end != {SQ_W{1'b0}}) && !pi_to_end[SQ_W-1];
    wire sq_more_at_idx = (pi_ahead != {SQ_W{1'b0}}) && !pi_ahead[SQ_W-1];
    // A WQE of DESC_SLOTS + 1 segments with the whole cell in the window: answered from the cell,
    // its last segment from the refill that restarts the window after it (needs a refill credit).
    // If the producer index does not cover the whole WQE, the cell's worth is answered and the
    // segmenter rejects the WQE.
    wire long_tail = long_wqe && !pi_ahead[SQ_W-1] && (pi_ahead > {{(SQ_W - 5) {1'b0}}, SLOTS_5});
    wire hit_tail = s2_req && in_win && fits && long_tail && credit_req;
    wire hit = s2_req && in_win && fits && (!long_tail || credit_req);
    wire below_thresh = ({{(5 - CNT_W) {1'b0}}, ahead} < {1'b0, cfg_desc_refill_thresh});
    wire can_take = (!r_valid || r_used || (r_deny == DENY_MAX)) && !r_wait;
    // Waiting: one request per record (the record's waiting request is the replayed request's
    // own), and room reserved in the replay FIFO for every waiting request (a replayed request
    // that waits again keeps its place)
    reg [PARK_W-1:0] park_cnt_reg;
    wire park_ok = s2_replay_reg || (!r_wait && (park_cnt_reg < PARK_MAX));
    // A replayed request whose refill returned an error: answered with err, not refetched
    wire replay_err = s2_replay_reg && r_err && !r_infl;
    // A request that would start a refill but finds no credit free: its WQE not all in the
    // window and no refill in flight, a long WQE's tail, an index outside the owner's window,
    // or a takeover. It waits in the record until a credit is handed to it (credit wait, below),
    // if it may wait; otherwise it is answered hit 0.
    wire need_slide = in_win && !fits && !r_infl && (ahead < SLOTS_C) && sq_more_at_end;
    wire need_tail = in_win && fits && long_tail && !r_infl;
    wire need_reset = !in_win && owner_match && !(r_infl && off_small) && sq_more_at_idx;
    wire need_take = !owner_match && !s2_replay_reg && can_take && sq_more_at_idx;
    wire cpark = s2_req && !credit_req && !replay_err && park_ok &&
        (need_slide || need_tail || need_reset || need_take);
    wire [ADDR_W-1:0] eff_sq_base = s2_replay_reg ? r_sq_base : s2_sq_base_reg;
    wire [3:0] eff_sq_log = s2_replay_reg ? r_sq_log : s2_sq_log_reg;

    // Landing: still the cell's current refill and the next segment of the window
    wire land_seq_match = (r_owner == s2_owner_reg) && (r_seq == s2_seq_reg);
    wire land_match = r_valid && land_seq_match;
    wire land_contig = (s2_idx_reg == r_end) && (r_cnt < SLOTS_C);
    wire land_write = s2_land && land_match && land_contig && !s2_err_reg;
    // The waiting request's WQE is all in once this segment is written: the waiting index is in
    // the window and its WQE ends at or before this segment (the length of the segment landing
    // now comes with it; a WQE longer than the cell waits for the end of the refill)
    wire [SQ_W-1:0] w_span = s2_idx_reg + 1'b1 - r_widx;
    wire [NSEG_W-1:0] w_nseg = (s2_idx_reg == r_widx) ? s2_nseg_reg :
        r_nseg[r_widx[SLOT_W-1:0]*NSEG_W+:NSEG_W];
    wire w_in = (w_span[SQ_W-1:CNT_W] == {(SQ_W - CNT_W) {1'b0}}) &&
        (w_span[CNT_W-1:0] != {CNT_W{1'b0}}) && (w_span[CNT_W-1:0] <= r_cnt + 1'b1);
    wire w_covered = land_write && w_in && ({{(5 - CNT_W) {1'b0}}, w_span[CNT_W-1:0]} >=
        {{(5 - NSEG_W) {1'b0}}, w_nseg});
    wire wake = s2_land && land_match && r_wait && !r_woken && !r_cwait &&
        (s2_last_reg || w_covered);
    // A QP notice wakes a request of the QP that waits for a landing (its refill is dropped, so
    // no landing would wake it); its replay finds the record invalid and is answered hit 0
    wire new_wake = s2_new && owner_match && r_wait && !r_woken && !r_cwait;

    assign dat_wr_en = land_write;

    // ---------------------------------------------------------------------------------------------
    // Stage 2: record update, the answer of a request (hit, hit 0, err, or wait) and the refill
    // decision of a request or a hint
    // ---------------------------------------------------------------------------------------------
    reg [REC_W-1:0] rec_new;
    reg             want_refill;
    reg             take_cell;
    reg             do_reset;
    reg             park;
    reg             rsp_push;
    reg             rsp_err;
    reg             slide_refill;

    // Refill after a slide: below the threshold or the WQE not all in, none in flight, a free
    // slot, more in the SQ, a credit; not for a replayed request whose refill failed
    always @* begin
        slide_refill = (below_thresh || !fits) && !r_infl && (ahead < SLOTS_C) && sq_more_at_end &&
            credit_req && !replay_err;
    end

    always @* begin
        rec_new     = rec;
        want_refill = 1'b0;
        take_cell   = 1'b0;
        do_reset    = 1'b0;
        park        = 1'b0;
        rsp_push    = 1'b0;
        rsp_err     = 1'b0;
        if (s2_land) begin
            if (land_write) begin
                rec_new[R_END_LSB+:SQ_W]                                  = r_end + 1'b1;
                rec_new[R_CNT_LSB+:CNT_W]                                 = r_cnt + 1'b1;
                rec_new[R_NSEG_LSB+s2_idx_reg[SLOT_W-1:0]*NSEG_W+:NSEG_W] = s2_nseg_reg;
            end
            if (land_match && s2_err_reg) begin
                rec_new[R_ERR] = 1'b1;
            end
            if (land_match && s2_last_reg) begin
                rec_new[R_INFL] = 1'b0;
            end
            // The woken request keeps the cell held (no takeover) until it is replayed
            if (wake) begin
                rec_new[R_WOKEN] = 1'b1;
            end
        end else if (s2_new) begin
            // The QP's context word 0 was written (a QP created again may have its QPN): its
            // window ends in any case. Refill segments on their way find the record invalid and
            // are dropped; a new owner's reset advances the sequence past them. A request waiting
            // in the cell keeps it held (wait, woken) and is answered hit 0 at its replay, never
            // from the window: one waiting for a landing is woken now, one woken already or
            // waiting for a credit is replayed as before.
            if (owner_match) begin
                rec_new[R_VALID]            = 1'b0;
                rec_new[R_INFL]             = 1'b0;
                rec_new[R_ERR]              = 1'b0;
                rec_new[R_USED]             = 1'b0;
                rec_new[R_CNT_LSB+:CNT_W]   = {CNT_W{1'b0}};
                rec_new[R_DENY_LSB+:DENY_W] = {DENY_W{1'b0}};
            end
            if (new_wake) begin
                rec_new[R_WOKEN] = 1'b1;
            end
        end else if (s2_hint) begin
            // Prefetch for the owner: the segments past the window that the doorbell announces
            want_refill = owner_match && !r_infl && (r_cnt < SLOTS_C) && sq_more_at_end &&
                credit_ok;
        end else if (s2_req) begin
            // A replayed request is the record's waiting request, whose owner it is, or was
            // before a QP notice ended the window (then the record is invalid: hit 0 below)
            if (s2_replay_reg) begin
                rec_new[R_WAIT]  = 1'b0;
                rec_new[R_WOKEN] = 1'b0;
                rec_new[R_CWAIT] = 1'b0;
            end
            if (hit_tail) begin
                // The cell holds only the WQE's first DESC_SLOTS segments: restart the window
                // after the WQE; its first refill segment is the WQE's last
                want_refill                 = 1'b1;
                rsp_push                    = 1'b1;
                rec_new[R_BASE_LSB+:SQ_W]   = q_idx + SLOTS_16;
                rec_new[R_END_LSB+:SQ_W]    = q_idx + SLOTS_16;
                rec_new[R_CNT_LSB+:CNT_W]   = {CNT_W{1'b0}};
                rec_new[R_SEQ_LSB+:SEQ_W]   = r_seq + 1'b1;
                rec_new[R_USED]             = 1'b1;
                rec_new[R_DENY_LSB+:DENY_W] = {DENY_W{1'b0}};
            end else if (in_win) begin
                // Slide the window to the request: segments before it are consumed; a request
                // whose WQE is not all in waits for the refill in flight or the one it starts
                want_refill                 = slide_refill;
                rec_new[R_BASE_LSB+:SQ_W]   = q_idx;
                rec_new[R_CNT_LSB+:CNT_W]   = ahead;
                rec_new[R_USED]             = r_used || hit;
                rec_new[R_DENY_LSB+:DENY_W] = {DENY_W{1'b0}};
                park                        = !hit && (r_infl || slide_refill) && park_ok;
                rsp_push                    = !park;
                rsp_err                     = !hit && !park && replay_err;
            end else if (owner_match) begin
                // Ahead of the window with a refill on its way: wait for it; otherwise restart
                // the window at the request and wait for that refill
                if (r_infl && off_small) begin
                    park = park_ok;
                end else if (!replay_err) begin
                    do_reset = sq_more_at_idx && credit_req && park_ok;
                    park     = do_reset;
                end
                rsp_push = !park;
                rsp_err  = !park && replay_err;
            end else if (!s2_replay_reg && can_take) begin
                take_cell = sq_more_at_idx && credit_req && park_ok;
                do_reset  = take_cell;
                park      = take_cell;
                rsp_push  = !take_cell;
            end else begin
                // The cell is held by another QP (a replayed request whose cell was taken
                // meanwhile is answered here too)
                rsp_push = 1'b1;
                if (!s2_replay_reg) begin
                    rec_new[R_DENY_LSB+:DENY_W] = r_deny + 1'b1;
                end
            end
            // Credit wait: the request waits in the record, marked, until a credit is handed to
            // it, and is then replayed and decided again. A takeover takes the cell now (owner,
            // SQ base and size, an empty window at the index, no refill in flight, the sequence
            // number stepped so that no earlier refill of the cell matches); its replay restarts
            // the window with its refill.
            if (cpark) begin
                park             = 1'b1;
                rsp_push         = 1'b0;
                rsp_err          = 1'b0;
                rec_new[R_CWAIT] = 1'b1;
                rec_new[R_ERR]   = 1'b0;
                if (need_take) begin
                    take_cell                   = 1'b1;
                    rec_new[R_VALID]            = 1'b1;
                    rec_new[R_INFL]             = 1'b0;
                    rec_new[R_USED]             = 1'b0;
                    rec_new[R_OWN_LSB+:OWN_W]   = q_owner_w;
                    rec_new[R_BASE_LSB+:SQ_W]   = q_idx;
                    rec_new[R_END_LSB+:SQ_W]    = q_idx;
                    rec_new[R_CNT_LSB+:CNT_W]   = {CNT_W{1'b0}};
                    rec_new[R_SEQ_LSB+:SEQ_W]   = r_seq + 1'b1;
                    rec_new[R_DENY_LSB+:DENY_W] = {DENY_W{1'b0}};
                end
            end
            if (do_reset) begin
                want_refill                 = 1'b1;
                rec_new[R_VALID]            = 1'b1;
                rec_new[R_OWN_LSB+:OWN_W]   = q_owner_w;
                rec_new[R_BASE_LSB+:SQ_W]   = q_idx;
                rec_new[R_END_LSB+:SQ_W]    = q_idx;
                rec_new[R_CNT_LSB+:CNT_W]   = {CNT_W{1'b0}};
                rec_new[R_SEQ_LSB+:SEQ_W]   = r_seq + 1'b1;
                rec_new[R_DENY_LSB+:DENY_W] = {DENY_W{1'b0}};
                if (take_cell) begin
                    rec_new[R_USED] = 1'b0;
                end
            end
            // The owner's SQ base and size, for refills of hints and replayed requests
            if (owner_match || take_cell) begin
                rec_new[R_SQB_LSB+:ADDR_W] = eff_sq_base;
                rec_new[R_SQL_LSB+:4]      = eff_sq_log;
            end
            if (park) begin
                rec_new[R_WAIT]            = 1'b1;
                rec_new[R_WTAG_LSB+:TAG_W] = q_tag;
                rec_new[R_WIDX_LSB+:SQ_W]  = q_idx;
                rec_new[R_WPI_LSB+:SQ_W]   = q_sq_pi_w;
            end
            if (rsp_err) begin
                rec_new[R_ERR] = 1'b0;
            end
        end
        if (want_refill) begin
            rec_new[R_INFL] = 1'b1;
            rec_new[R_ERR]  = 1'b0;
        end
    end

    always @* begin
        if (init_busy_reg) begin
            rec_wr_en   = 1'b1;
            rec_wr_addr = init_addr_reg;
            rec_wr_data = {REC_W{1'b0}};
        end else begin
            rec_wr_en   = s2_valid_reg;
            rec_wr_addr = s2_cell_reg;
            rec_wr_data = rec_new;
        end
    end

    always @(posedge clk) begin
        if (s2_valid_reg) begin
            rec_fwd_data_reg <= rec_new;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            dat_fwd_valid_reg <= 1'b0;
        end else begin
            dat_fwd_valid_reg <= land_write;
        end
    end

    always @(posedge clk) begin
        if (land_write) begin
            dat_fwd_data_reg <= s2_data_reg;
        end
    end

    // A takeover steps the rotating way of the cell choice
    assign way_step = s2_req && take_cell;

    // Waiting requests: a new request that waits takes a place; a replayed request that is
    // answered gives it back
    wire park_inc = s2_req && park && !s2_replay_reg;
    wire park_dec = s2_req && rsp_push && s2_replay_reg;

    always @(posedge clk) begin
        if (rst) begin
            park_cnt_reg <= {PARK_W{1'b0}};
        end else begin
            park_cnt_reg <= park_cnt_reg + {{(PARK_W - 1) {1'b0}}, park_inc} -
                {{(PARK_W - 1) {1'b0}}, park_dec};
        end
    end


    // ---------------------------------------------------------------------------------------------
    // Responses: stage 2 pushes the first beat (or the one beat of hit 0 or err); the sequencer
    // reads the remaining segments of a hit from the data RAM. The tail of a WQE longer than
    // its cell is sent as zeros after a DMA error, so the segmenter finds the WQE's SGE list
    // short and rejects it.
    // ---------------------------------------------------------------------------------------------
    wire              first_last = !hit || (deliver == 5'd1);
    wire              seq_start = s2_req && hit && (deliver != 5'd1);
    wire [ SEG_W-1:0] tail_data = s2_err_reg ? {SEG_W{1'b0}} : s2_data_reg;
    wire [SLOT_W-1:0] seq_first_slot = q_idx[SLOT_W-1:0] + 1'b1;
    wire [       3:0] seq_left = deliver[3:0] - 1'b1;
    wire [  SQ_W-1:0] seq_tail_idx = q_idx + SLOTS_16;

    omr_desc_rsp #(
        .CELL_W(CELL_W),
        .SLOT_W(SLOT_W)
    ) u_rsp (
        .clk            (clk),
        .rst            (rst),
        .s_first_valid  (s2_req && rsp_push),
        .s_first_pend   (s2_valid_reg && s2_req_reg),
        .s_first_tag    (q_tag),
        .s_first_hit    (hit),
        .s_first_err    (rsp_err),
        .s_first_last   (first_last),
        .s_first_seg    (seg0),
        .s_seq_start    (seq_start),
        .s_seq_cell     (s2_cell_reg),
        .s_seq_slot     (seq_first_slot),
        .s_seq_left     (seq_left),
        .s_seq_tag      (q_tag),
        .s_seq_tail     (hit_tail),
        .s_seq_tail_idx (seq_tail_idx),
        .s_land_valid   (s2_land && land_seq_match),
        .s_land_cell    (s2_cell_reg),
        .s_land_idx     (s2_idx_reg),
        .s_land_seg     (tail_data),
        .m_dat_rd       (seq_rd),
        .m_dat_rd_addr  (seq_rd_addr),
        .m_dat_rd_data  (dat_rd_data),
        .m_wqe_rsp_valid(m_wqe_rsp_valid),
        .m_wqe_rsp_ready(m_wqe_rsp_ready),
        .m_wqe_rsp_tag  (m_wqe_rsp_tag),
        .m_wqe_rsp_hit  (m_wqe_rsp_hit),
        .m_wqe_rsp_err  (m_wqe_rsp_err),
        .m_wqe_rsp_seg  (m_wqe_rsp_seg),
        .m_wqe_rsp_last (m_wqe_rsp_last),
        .room           (rsp_room),
        .busy           (seq_busy),
        .land_ok        (land_seq_ok)
    );

    // ---------------------------------------------------------------------------------------------
    // Refill credits: one per refill from the stage 2 decision until its last segment lands
    // ---------------------------------------------------------------------------------------------
    reg  [ROUT_W-1:0] refill_out_reg;
    wire              refill_new = (s2_req || s2_hint) && want_refill;

    always @(posedge clk) begin
        if (rst) begin
            refill_out_reg <= {ROUT_W{1'b0}};
        end else begin
            refill_out_reg <= refill_out_reg + {{(ROUT_W - 1) {1'b0}}, refill_new} -
                {{(ROUT_W - 1) {1'b0}}, refill_done};
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Credit wait FIFO: the cells whose waiting request waits for a refill credit, in the order
    // they began to wait (one per cell, within the park count, so it never overflows). While it
    // holds an entry, a free credit is reserved for its head, which moves to the replay FIFO,
    // and no other decision starts a refill: credits go to the waiting requests in order, and a
    // woken request always finds its own. A move waits for a cycle without a landing or a QP
    // notice in stage 2 (their wake takes the replay FIFO's input).
    // ---------------------------------------------------------------------------------------------
    reg  [ROUT_W-1:0] cw_rsv_reg;
    wire              cw_valid;
    wire [  RP_W-1:0] cw_data;
    wire              cw_s_ready;
    wire [PARK_W-1:0] cw_level;
    wire [  ROUT_W:0] cred_used = {1'b0, refill_out_reg} + {1'b0, cw_rsv_reg};
    wire              cred_free = (cred_used < REFILL_OUT);
    wire              cw_wake = cw_valid && cred_free && !s2_land && !s2_new;

    omr_fifo_sync #(
        .WIDTH(RP_W),
        .DEPTH(PARK_MAX)
    ) u_cwait_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(cpark),
        .s_ready(cw_s_ready),
        .s_data ({s2_cell_reg, q_idx[SLOT_W-1:0]}),
        .m_valid(cw_valid),
        .m_ready(cw_wake),
        .m_data (cw_data),
        .level  (cw_level)
    );

    // Reserved credits: one per request moved to the replay FIFO, given back (or turned into its
    // refill) when it reaches stage 2
    always @(posedge clk) begin
        if (rst) begin
            cw_rsv_reg <= {ROUT_W{1'b0}};
        end else begin
            cw_rsv_reg <= cw_rsv_reg + {{(ROUT_W - 1) {1'b0}}, cw_wake} -
                {{(ROUT_W - 1) {1'b0}}, s2_req && cw_replay};
        end
    end

    assign credit_ok  = cred_free && !cw_valid;
    assign rp_s_valid = wake || new_wake || cw_wake;
    assign rp_s_data  = (wake || new_wake) ? {s2_cell_reg, r_widx[SLOT_W-1:0]} : cw_data;

    // Refill to omr_desc_refill: from the window end after the update (a slide keeps the end, a
    // hint starts there), from the request index after a restart or a takeover, from the index
    // past the WQE after a long-WQE hit
    wire [CNT_W-1:0] new_cnt = rec_new[R_CNT_LSB+:CNT_W];

    always @* begin
        s3_valid   = refill_new;
        s3_seq     = rec_new[R_SEQ_LSB+:SEQ_W];
        s3_start   = hit_tail ? (q_idx + SLOTS_16) : ((in_win || s2_hint) ? r_end : q_idx);
        s3_free    = SLOTS_C - new_cnt;
        s3_sq_base = s2_hint ? r_sq_base : eff_sq_base;
        s3_sq_log  = s2_hint ? r_sq_log : eff_sq_log;
    end

    // ---------------------------------------------------------------------------------------------
    // Counter events
    // ---------------------------------------------------------------------------------------------
    assign evt[0] = s_wqe_req_valid && s_wqe_req_ready;
    assign evt[1] = s2_req && rsp_push && hit;
    assign evt[2] = s2_req && rsp_push && !hit;
    assign evt[3] = s2_req && take_cell;
    assign evt[4] = m_rd_req_valid && m_rd_req_ready;
    assign evt[5] = land_write;
    assign evt[6] = s2_land && !s2_err_reg && !land_write;
    assign evt[7] = s2_land && s2_err_reg;

    wire unused_ok = &{1'b0, rp_s_ready, rp_level, cw_s_ready, cw_level};

endmodule

`default_nettype wire
