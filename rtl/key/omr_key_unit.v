// omr_key_unit: key and translation unit. Checks an access (key, protection domain, access
// kind, address, length) against the key table in DRAM and translates it to a DRAM address,
// through a KEY_ENTRIES key cache and a PAGE_ENTRIES page cache (4 KB pages), both 4-way
// (omr_key_pipe); misses are walked by up to WALKS table reads in flight (omr_key_walk) while the
// missing lookup parks in its request slot (omr_key_slots) and later lookups pass it.
// Stage A takes, in this order: a replay of a parked lookup, the one-key invalidation, a new
// request. Responses leave the REQ_SLOTS-entry response FIFO in any order (tag).
// An invalidation holds new requests, waits until the unit has drained (no lookup in the
// pipeline or parked, no walk slot busy), then takes effect (ops 1 to 3 in one cycle, op 0
// through stages A to C).
// Latency: a hit, s_req handshake in cycle t, m_rsp_valid in cycle t + 7 (response FIFO empty).
// Throughput: one lookup per cycle. Handshakes: valid/ready; s_req_ready comes from registers.
// Key and translation unit document: checks, codes, translation, invalidation, events.
`default_nettype none

`include "omr_defs.vh"
`include "omr_key_defs.vh"

module omr_key_unit #(
    parameter DATA_W       = 512,
    parameter KEY_ENTRIES  = 128,
    parameter PAGE_ENTRIES = 256,
    parameter WALKS        = 4,
    parameter REQ_SLOTS    = 16
) (
    // Clock and reset
    input  wire                       clk,
    input  wire                       rst,
    // Lookup request
    input  wire                       s_req_valid,
    output wire                       s_req_ready,
    input  wire [               31:0] s_req_key,
    input  wire [               15:0] s_req_pd,
    input  wire [                1:0] s_req_acc,
    input  wire [               63:0] s_req_va,
    input  wire [               31:0] s_req_len,
    input  wire [ `OMR_DMA_TAG_W-1:0] s_req_tag,
    // Lookup response
    output wire                       m_rsp_valid,
    input  wire                       m_rsp_ready,
    output wire [ `OMR_DMA_TAG_W-1:0] m_rsp_tag,
    output wire [`OMR_KEY_CODE_W-1:0] m_rsp_code,
    output wire [    `OMR_ADDR_W-1:0] m_rsp_addr,
    output wire [               31:0] m_rsp_xlen,
    // Invalidation command
    input  wire                       s_inv_valid,
    output wire                       s_inv_ready,
    input  wire [                1:0] s_inv_op,
    input  wire [  `OMR_KINDEX_W-1:0] s_inv_index,
    output wire                       inv_busy,
    // DMA read client: table reads
    output wire                       m_rd_req_valid,
    input  wire                       m_rd_req_ready,
    output wire [    `OMR_ADDR_W-1:0] m_rd_req_addr,
    output wire [ `OMR_DMA_LEN_W-1:0] m_rd_req_len,
    output wire [ `OMR_DMA_TAG_W-1:0] m_rd_req_tag,
    // DMA read client: table data
    input  wire                       s_rd_data_valid,
    output wire                       s_rd_data_ready,
    input  wire [         DATA_W-1:0] s_rd_data_data,
    input  wire                       s_rd_data_last,
    input  wire [ `OMR_DMA_TAG_W-1:0] s_rd_data_tag,
    input  wire                       s_rd_data_err,
    // Configuration
    input  wire                       cfg_key_en,
    input  wire [    `OMR_ADDR_W-1:0] cfg_key_base,
    input  wire [                4:0] cfg_key_log,
    // Counter events
    output wire [                7:0] evt
);

    localparam SLOT_W = $clog2(REQ_SLOTS);
    localparam WID_W = $clog2(WALKS);
    localparam ADDR_W = `OMR_ADDR_W;
    localparam REC_W = `OMR_KREC_W;
    localparam CODE_W = `OMR_KEY_CODE_W;
    localparam TAG_W = `OMR_DMA_TAG_W;
    localparam RSP_W = SLOT_W + TAG_W + CODE_W + ADDR_W + 32;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks (the submodules check the rest)
    // ---------------------------------------------------------------------------------------------
    generate
        if (KEY_ENTRIES < 8 || PAGE_ENTRIES < 8) begin : g_bad_entries
            omr_param_error_key_unit_entries u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Submodule nets
    // ---------------------------------------------------------------------------------------------
    wire slot_avail;
    wire [SLOT_W-1:0] alloc_slot;
    wire r1_valid;
    wire [SLOT_W-1:0] r1_slot;
    wire [`OMR_KMODE_W-1:0] r1_mode;
    wire [WID_W-1:0] r1_walk;
    wire [REC_W-1:0] r1_rec;
    wire [WALKS-1:0] park_ref;
    wire parked_any;
    wire kmiss_valid;
    wire [`OMR_KINDEX_W-1:0] kmiss_ident;
    wire [SLOT_W-1:0] kmiss_slot;
    wire kmiss_walk_en;
    wire [WID_W-1:0] kmiss_walk;
    wire pmiss_valid;
    wire [`OMR_KIDENT_W-1:0] pmiss_ident;
    wire [SLOT_W-1:0] pmiss_slot;
    wire pmiss_walk_en;
    wire [WID_W-1:0] pmiss_walk;
    wire [WALKS-1:0] walk_landed;
    wire walk_free_any;
    wire walk_busy_any;
    wire [WALKS*`OMR_KIDENT_W-1:0] walk_ident;
    wire [3:0] kfill_pin;
    wire [3:0] pfill_pin;
    wire [1:0] kfill_way;
    wire [1:0] pfill_way;
    wire [WALKS-1:0] walk_dvalid;
    wire [WALKS-1:0] walk_err;
    wire kfill_en;
    wire [`OMR_KINDEX_W-1:0] kfill_ident;
    wire [`OMR_KENT_W-1:0] kfill_data;
    wire pfill_en;
    wire [`OMR_KIDENT_W-1:0] pfill_ident;
    wire [`OMR_KPAGE_W-1:0] pfill_data;
    wire [WALKS-1:0] pipe_ref;
    wire inv_one_done;
    wire f_valid;
    wire [SLOT_W-1:0] f_slot;
    wire [TAG_W-1:0] f_tag;
    wire [CODE_W-1:0] f_code;
    wire [ADDR_W-1:0] f_addr;
    wire [31:0] f_xlen;
    wire pipe_busy;
    wire evt_khit;
    wire evt_kmiss;
    wire evt_phit;
    wire evt_pmiss;
    wire evt_kwalk;
    wire evt_pwalk;
    wire rsp_valid;
    wire [RSP_W-1:0] rsp_data;

    // ---------------------------------------------------------------------------------------------
    // Invalidation control
    // ---------------------------------------------------------------------------------------------
    reg inv_pend_reg;
    reg inv_run_reg;
    reg [1:0] inv_op_reg;
    reg [`OMR_KINDEX_W-1:0] inv_index_reg;
    wire inv_take = s_inv_valid && !inv_pend_reg && !rst;
    wire drained = !pipe_busy && !parked_any && !r1_valid && !walk_busy_any;
    wire inv_go = inv_pend_reg && !inv_run_reg && drained;
    wire inv_one = inv_op_reg == `OMR_KEY_INV_ONE;
    wire inv_inject = inv_go && inv_one;
    wire inv_flat = inv_go && !inv_one;
    wire inv_end = inv_flat || (inv_run_reg && inv_one_done);

    always @(posedge clk) begin
        if (rst) begin
            inv_pend_reg <= 1'b0;
            inv_run_reg  <= 1'b0;
        end else begin
            if (inv_take) begin
                inv_pend_reg <= 1'b1;
            end else if (inv_end) begin
                inv_pend_reg <= 1'b0;
            end
            if (inv_inject) begin
                inv_run_reg <= 1'b1;
            end else if (inv_end) begin
                inv_run_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (inv_take) begin
            inv_op_reg    <= s_inv_op;
            inv_index_reg <= s_inv_index;
        end
    end

    assign s_inv_ready = !inv_pend_reg && !rst;
    assign inv_busy    = inv_pend_reg;

    // ---------------------------------------------------------------------------------------------
    // Admission and stage A input
    // ---------------------------------------------------------------------------------------------
    // s_req_ready for the next cycle, from this cycle's state: a request slot is free after this
    // cycle's allocation and release, no replay is picked now (it loads stage A next cycle), and
    // no invalidation is pending then
    reg                     ready_reg;
    wire                    slot_avail_next;
    wire                    pick_now;
    wire                    inv_pend_next = (inv_pend_reg && !inv_end) || inv_take;
    wire                    req_take = s_req_valid && ready_reg;
    wire [       REC_W-1:0] req_rec;
    wire [       REC_W-1:0] inv_rec;
    reg                     a_valid;
    reg  [      SLOT_W-1:0] a_slot;
    reg  [`OMR_KMODE_W-1:0] a_mode;
    reg  [       REC_W-1:0] a_rec;

    always @(posedge clk) begin
        if (rst) begin
            ready_reg <= 1'b0;
        end else begin
            ready_reg <= slot_avail_next && !pick_now && !inv_pend_next;
        end
    end

    assign req_rec[`OMR_KREC_TAG_LSB+:TAG_W] = s_req_tag;
    assign req_rec[`OMR_KREC_LEN_LSB+:32]    = s_req_len;
    assign req_rec[`OMR_KREC_VA_LSB+:64]     = s_req_va;
    assign req_rec[`OMR_KREC_ACC_LSB+:2]     = s_req_acc;
    assign req_rec[`OMR_KREC_PD_LSB+:16]     = s_req_pd;
    assign req_rec[`OMR_KREC_KEY_LSB+:32]    = s_req_key;
    assign inv_rec                           = {inv_index_reg, 8'd0, {`OMR_KREC_KEY_LSB{1'b0}}};

    // Stage A takes a replay, else the one-key invalidation, else a new request; ready_reg is
    // low whenever a replay or an invalidation loads stage A, so a request is never refused here
    always @* begin
        a_valid = 1'b0;
        a_slot  = alloc_slot;
        a_mode  = `OMR_KMODE_NORMAL;
        a_rec   = req_rec;
        if (r1_valid) begin
            a_valid = 1'b1;
            a_slot  = r1_slot;
            a_mode  = r1_mode;
            a_rec   = r1_rec;
        end else if (inv_inject) begin
            a_valid = 1'b1;
            a_mode  = `OMR_KMODE_INV;
            a_rec   = inv_rec;
        end else if (req_take) begin
            a_valid = 1'b1;
        end
    end

    assign s_req_ready = ready_reg;

    // ---------------------------------------------------------------------------------------------
    // Request slots, pipeline, walks
    // ---------------------------------------------------------------------------------------------
    wire              rsp_pop = rsp_valid && m_rsp_ready;
    wire [SLOT_W-1:0] rsp_slot = rsp_data[RSP_W-1-:SLOT_W];

    omr_key_slots #(
        .REQ_SLOTS(REQ_SLOTS),
        .WALKS    (WALKS)
    ) u_slots (
        .clk            (clk),
        .rst            (rst),
        .slot_avail     (slot_avail),
        .slot_avail_next(slot_avail_next),
        .alloc_slot     (alloc_slot),
        .alloc_en       (req_take),
        .alloc_rec      (req_rec),
        .free_en        (rsp_pop),
        .free_slot      (rsp_slot),
        .park_c_en      (kmiss_valid),
        .park_c_slot    (kmiss_slot),
        .park_c_walk_en (kmiss_walk_en),
        .park_c_walk    (kmiss_walk),
        .park_e_en      (pmiss_valid),
        .park_e_slot    (pmiss_slot),
        .park_e_walk_en (pmiss_walk_en),
        .park_e_walk    (pmiss_walk),
        .walk_landed    (walk_landed),
        .walk_free_any  (walk_free_any),
        .park_ref       (park_ref),
        .parked_any     (parked_any),
        .pick_now       (pick_now),
        .r1_valid       (r1_valid),
        .r1_slot        (r1_slot),
        .r1_mode        (r1_mode),
        .r1_walk        (r1_walk),
        .r1_rec         (r1_rec)
    );

    omr_key_pipe #(
        .KEY_ENTRIES (KEY_ENTRIES),
        .PAGE_ENTRIES(PAGE_ENTRIES),
        .REQ_SLOTS   (REQ_SLOTS),
        .WALKS       (WALKS)
    ) u_pipe (
        .clk         (clk),
        .rst         (rst),
        .cfg_key_en  (cfg_key_en),
        .cfg_key_log (cfg_key_log),
        .s_a_valid   (a_valid),
        .s_a_slot    (a_slot),
        .s_a_mode    (a_mode),
        .s_a_walk    (r1_walk),
        .s_a_rec     (a_rec),
        .kmiss_valid (kmiss_valid),
        .kmiss_ident (kmiss_ident),
        .kmiss_slot  (kmiss_slot),
        .pmiss_valid (pmiss_valid),
        .pmiss_ident (pmiss_ident),
        .pmiss_slot  (pmiss_slot),
        .walk_ident  (walk_ident),
        .walk_dvalid (walk_dvalid),
        .walk_err    (walk_err),
        .kfill_en    (kfill_en),
        .kfill_ident (kfill_ident),
        .kfill_data  (kfill_data),
        .pfill_en    (pfill_en),
        .pfill_ident (pfill_ident),
        .pfill_data  (pfill_data),
        .kfill_pin   (kfill_pin),
        .pfill_pin   (pfill_pin),
        .kfill_way   (kfill_way),
        .pfill_way   (pfill_way),
        .pipe_ref    (pipe_ref),
        .inv_keys    (inv_flat && inv_op_reg != `OMR_KEY_INV_PAGES),
        .inv_pages   (inv_flat && inv_op_reg != `OMR_KEY_INV_KEYS),
        .inv_one_done(inv_one_done),
        .f_valid     (f_valid),
        .f_slot      (f_slot),
        .f_tag       (f_tag),
        .f_code      (f_code),
        .f_addr      (f_addr),
        .f_xlen      (f_xlen),
        .busy        (pipe_busy),
        .evt_khit    (evt_khit),
        .evt_kmiss   (evt_kmiss),
        .evt_phit    (evt_phit),
        .evt_pmiss   (evt_pmiss)
    );

    omr_key_walk #(
        .DATA_W(DATA_W),
        .WALKS (WALKS),
        .KSET_W($clog2(KEY_ENTRIES / 4)),
        .PSET_W($clog2(PAGE_ENTRIES / 4))
    ) u_walk (
        .clk            (clk),
        .rst            (rst),
        .cfg_key_base   (cfg_key_base),
        .kmiss_valid    (kmiss_valid),
        .kmiss_ident    (kmiss_ident),
        .kmiss_walk_en  (kmiss_walk_en),
        .kmiss_walk     (kmiss_walk),
        .pmiss_valid    (pmiss_valid),
        .pmiss_ident    (pmiss_ident),
        .pmiss_walk_en  (pmiss_walk_en),
        .pmiss_walk     (pmiss_walk),
        .walk_ref       (park_ref | pipe_ref),
        .walk_landed    (walk_landed),
        .walk_free_any  (walk_free_any),
        .walk_busy_any  (walk_busy_any),
        .walk_ident     (walk_ident),
        .walk_dvalid    (walk_dvalid),
        .walk_err       (walk_err),
        .kfill_en       (kfill_en),
        .kfill_ident    (kfill_ident),
        .kfill_data     (kfill_data),
        .pfill_en       (pfill_en),
        .pfill_ident    (pfill_ident),
        .pfill_data     (pfill_data),
        .kfill_pin      (kfill_pin),
        .pfill_pin      (pfill_pin),
        .kfill_way      (kfill_way),
        .pfill_way      (pfill_way),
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
        .evt_kwalk      (evt_kwalk),
        .evt_pwalk      (evt_pwalk)
    );

    // ---------------------------------------------------------------------------------------------
    // Response FIFO: REQ_SLOTS entries, one per request slot, so a push always finds room
    // ---------------------------------------------------------------------------------------------
    wire                           rsp_s_ready;
    wire [$clog2(REQ_SLOTS+1)-1:0] rsp_level;

    omr_fifo_sync #(
        .WIDTH        (RSP_W),
        .DEPTH        (REQ_SLOTS),
        .RAM_MIN_DEPTH(16)
    ) u_rsp_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(f_valid),
        .s_ready(rsp_s_ready),
        .s_data ({f_slot, f_tag, f_code, f_addr, f_xlen}),
        .m_valid(rsp_valid),
        .m_ready(m_rsp_ready),
        .m_data (rsp_data),
        .level  (rsp_level)
    );

    assign m_rsp_valid = rsp_valid;
    assign m_rsp_tag   = rsp_data[32+ADDR_W+CODE_W+:TAG_W];
    assign m_rsp_code  = rsp_data[32+ADDR_W+:CODE_W];
    assign m_rsp_addr  = rsp_data[32+:ADDR_W];
    assign m_rsp_xlen  = rsp_data[31:0];

    // ---------------------------------------------------------------------------------------------
    // Counter events (registered)
    // ---------------------------------------------------------------------------------------------
    reg  [7:0] evt_reg;
    wire       f_viol = f_valid && f_code != `OMR_KEY_OK && f_code < `OMR_KEY_KEY_ERR;
    wire       f_rerr = f_valid && f_code >= `OMR_KEY_KEY_ERR;
    always @(posedge clk) begin
        if (rst) begin
            evt_reg <= 8'd0;
        end else begin
            evt_reg <= {
                f_rerr, f_viol, evt_pwalk, evt_kwalk, evt_pmiss, evt_phit, evt_kmiss, evt_khit
            };
        end
    end

    assign evt = evt_reg;

    wire unused_ok = &{1'b0, slot_avail, rsp_s_ready, rsp_level};

endmodule

`default_nettype wire
