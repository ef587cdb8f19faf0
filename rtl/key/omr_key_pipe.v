// omr_key_pipe: lookup pipeline of the key and translation unit, stages A to F, with the key
// cache and the page cache (omr_key_cache). One pass per cycle, never stalled.
// A: request register; key cache tag read (set = key index mod KEY_SETS). B: key tag compare,
// entry RAM read at the hit way (a replay after its key walk hits its pinned way); va + len.
// C: on the entry RAM output, range, entry, protection-domain, rights and bounds checks, the
// translation add (one 48-bit add from the pre-subtracted base); a key miss leaves here
// (kmiss) and parks. D: violation code by priority; page cache tag read for a granted paged
// lookup. E: page tag compare, entry RAM read at the hit way (a replay after its page walk
// hits its pinned way); a page miss leaves here (pmiss). F: response register (f_*), the page
// address from the page entry RAM output, pushed by the caller into the response FIFO.
// An invalidation of one key passes A to C (mode INV) and clears the hit way's valid bit at C.
// Latency: s_a to f_valid 6 cycles (A is loaded at the end of the input cycle).
// pipe_ref[w]: a replay before its cache read (B for key, E for page) refers to walk slot w.
`default_nettype none

`include "omr_defs.vh"
`include "omr_key_defs.vh"

module omr_key_pipe #(
    parameter KEY_ENTRIES  = 128,
    parameter PAGE_ENTRIES = 256,
    parameter REQ_SLOTS    = 16,
    parameter WALKS        = 4
) (
    // Clock and reset
    input  wire                           clk,
    input  wire                           rst,
    // Configuration
    input  wire                           cfg_key_en,
    input  wire [                    4:0] cfg_key_log,
    // Stage A input: a new request, a replay or an invalidation
    input  wire                           s_a_valid,
    input  wire [  $clog2(REQ_SLOTS)-1:0] s_a_slot,
    input  wire [       `OMR_KMODE_W-1:0] s_a_mode,
    input  wire [      $clog2(WALKS)-1:0] s_a_walk,
    input  wire [        `OMR_KREC_W-1:0] s_a_rec,
    // Key miss at C (to the walk unit and the request slots)
    output wire                           kmiss_valid,
    output wire [      `OMR_KINDEX_W-1:0] kmiss_ident,
    output wire [  $clog2(REQ_SLOTS)-1:0] kmiss_slot,
    // Page miss at E
    output wire                           pmiss_valid,
    output wire [      `OMR_KIDENT_W-1:0] pmiss_ident,
    output wire [  $clog2(REQ_SLOTS)-1:0] pmiss_slot,
    // Walk slots: identities and flags for replays, and cache fills
    input  wire [WALKS*`OMR_KIDENT_W-1:0] walk_ident,
    input  wire [              WALKS-1:0] walk_dvalid,
    input  wire [              WALKS-1:0] walk_err,
    input  wire                           kfill_en,
    input  wire [      `OMR_KINDEX_W-1:0] kfill_ident,
    input  wire [        `OMR_KENT_W-1:0] kfill_data,
    input  wire                           pfill_en,
    input  wire [      `OMR_KIDENT_W-1:0] pfill_ident,
    input  wire [       `OMR_KPAGE_W-1:0] pfill_data,
    input  wire [                    3:0] kfill_pin,
    input  wire [                    3:0] pfill_pin,
    output wire [                    1:0] kfill_way,
    output wire [                    1:0] pfill_way,
    output wire [              WALKS-1:0] pipe_ref,
    // Invalidation of every entry (one cycle) and completion of a one-key invalidation
    input  wire                           inv_keys,
    input  wire                           inv_pages,
    output wire                           inv_one_done,
    // Stage F: the response
    output wire                           f_valid,
    output wire [  $clog2(REQ_SLOTS)-1:0] f_slot,
    output wire [     `OMR_DMA_TAG_W-1:0] f_tag,
    output wire [    `OMR_KEY_CODE_W-1:0] f_code,
    output wire [        `OMR_ADDR_W-1:0] f_addr,
    output wire [                   31:0] f_xlen,
    // Status and events
    output wire                           busy,
    output wire                           evt_khit,
    output wire                           evt_kmiss,
    output wire                           evt_phit,
    output wire                           evt_pmiss
);

    localparam SLOT_W = $clog2(REQ_SLOTS);
    localparam WID_W = $clog2(WALKS);
    localparam MODE_W = `OMR_KMODE_W;
    localparam ADDR_W = `OMR_ADDR_W;
    localparam KENT_W = `OMR_KENT_W;
    localparam KPAGE_W = `OMR_KPAGE_W;
    localparam INDEX_W = `OMR_KINDEX_W;
    localparam IDENT_W = `OMR_KIDENT_W;
    localparam END_W = `OMR_KEND_W;
    localparam CODE_W = `OMR_KEY_CODE_W;
    localparam TAG_W = `OMR_DMA_TAG_W;
    localparam KSETS = KEY_ENTRIES / 4;
    localparam PSETS = PAGE_ENTRIES / 4;
    localparam KSET_W = $clog2(KSETS);
    localparam PSET_W = $clog2(PSETS);
    localparam KTAG_W = INDEX_W - KSET_W;
    localparam PTAG_W = IDENT_W - PSET_W;
    localparam PAGE_SHIFT = `OMR_PAGE_SHIFT;
    localparam [12:0] PAGE_BYTES = `OMR_PAGE_BYTES;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (KEY_ENTRIES < 8 || (1 << $clog2(KEY_ENTRIES)) != KEY_ENTRIES) begin : g_bad_keys
            omr_param_error_key_pipe_key_entries u_error ();
        end
        if (PAGE_ENTRIES < 8 || (1 << $clog2(PAGE_ENTRIES)) != PAGE_ENTRIES) begin : g_bad_pages
            omr_param_error_key_pipe_page_entries u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Stage A
    // ---------------------------------------------------------------------------------------------
    reg              a_valid_reg;
    reg [SLOT_W-1:0] a_slot_reg;
    reg [MODE_W-1:0] a_mode_reg;
    reg [ WID_W-1:0] a_walk_reg;
    reg [      31:0] a_key_reg;
    reg [      15:0] a_pd_reg;
    reg [       1:0] a_acc_reg;
    reg [      63:0] a_va_reg;
    reg [      31:0] a_len_reg;
    reg [ TAG_W-1:0] a_tag_reg;

    always @(posedge clk) begin
        if (rst) begin
            a_valid_reg <= 1'b0;
        end else begin
            a_valid_reg <= s_a_valid;
        end
    end

    always @(posedge clk) begin
        if (s_a_valid) begin
            a_slot_reg <= s_a_slot;
            a_mode_reg <= s_a_mode;
            a_walk_reg <= s_a_walk;
            a_key_reg  <= s_a_rec[`OMR_KREC_KEY_LSB+:32];
            a_pd_reg   <= s_a_rec[`OMR_KREC_PD_LSB+:16];
            a_acc_reg  <= s_a_rec[`OMR_KREC_ACC_LSB+:2];
            a_va_reg   <= s_a_rec[`OMR_KREC_VA_LSB+:64];
            a_len_reg  <= s_a_rec[`OMR_KREC_LEN_LSB+:32];
            a_tag_reg  <= s_a_rec[`OMR_KREC_TAG_LSB+:TAG_W];
        end
    end

    wire [INDEX_W-1:0] a_index = a_key_reg[31:8];
    // A replay after its key walk reads the cache too: its way is pinned, so it hits
    wire a_kread = a_valid_reg && ((cfg_key_en && (a_mode_reg == `OMR_KMODE_NORMAL ||
        a_mode_reg == `OMR_KMODE_KEY_BYP)) || a_mode_reg == `OMR_KMODE_INV);

    // ---------------------------------------------------------------------------------------------
    // Stage B: key cache result (the cache registers its lookup's tag and valid bits)
    // ---------------------------------------------------------------------------------------------
    reg b_valid_reg;
    reg [SLOT_W-1:0] b_slot_reg;
    reg [MODE_W-1:0] b_mode_reg;
    reg [WID_W-1:0] b_walk_reg;
    reg [31:0] b_key_reg;
    reg [15:0] b_pd_reg;
    reg [1:0] b_acc_reg;
    reg [63:0] b_va_reg;
    reg [31:0] b_len_reg;
    reg [TAG_W-1:0] b_tag_reg;
    wire khit;
    wire [1:0] khit_way;
    wire [KENT_W-1:0] khit_data;

    // C-stage invalidation of one way (declared here for the cache instance)
    wire c_inv_one;
    wire [KSET_W-1:0] c_inv_set;
    wire [1:0] c_inv_way;

    omr_key_cache #(
        .SETS (KSETS),
        .TAG_W(KTAG_W),
        .DW   (KENT_W)
    ) u_kcache (
        .clk      (clk),
        .rst      (rst),
        .rd_en    (a_kread),
        .rd_set   (a_index[KSET_W-1:0]),
        .rd_tag   (a_index[INDEX_W-1:KSET_W]),
        .hit      (khit),
        .hit_way  (khit_way),
        .hit_data (khit_data),
        .fill_en  (kfill_en),
        .fill_set (kfill_ident[KSET_W-1:0]),
        .fill_tag (kfill_ident[INDEX_W-1:KSET_W]),
        .fill_data(kfill_data),
        .fill_pin (kfill_pin),
        .fill_way (kfill_way),
        .inv_one  (c_inv_one),
        .inv_set  (c_inv_set),
        .inv_way  (c_inv_way),
        .inv_all  (inv_keys)
    );

    always @(posedge clk) begin
        if (rst) begin
            b_valid_reg <= 1'b0;
        end else begin
            b_valid_reg <= a_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (a_valid_reg) begin
            b_slot_reg <= a_slot_reg;
            b_mode_reg <= a_mode_reg;
            b_walk_reg <= a_walk_reg;
            b_key_reg  <= a_key_reg;
            b_pd_reg   <= a_pd_reg;
            b_acc_reg  <= a_acc_reg;
            b_va_reg   <= a_va_reg;
            b_len_reg  <= a_len_reg;
            b_tag_reg  <= a_tag_reg;
        end
    end

    // A replay after its key walk hits the cache (pinned way), unless the walk had an error or
    // read an entry not valid, which are not cached: then the walk slot's flags give the code
    wire              b_kbyp = b_mode_reg == `OMR_KMODE_KEY_BYP;
    wire              b_hit = b_kbyp || khit;
    wire              b_ent_valid = b_kbyp ? walk_dvalid[b_walk_reg] : 1'b1;
    wire              b_ent_err = b_kbyp ? walk_err[b_walk_reg] : 1'b0;

    // ---------------------------------------------------------------------------------------------
    // Stage C: checks and translation add
    // ---------------------------------------------------------------------------------------------
    reg               c_valid_reg;
    reg  [SLOT_W-1:0] c_slot_reg;
    reg  [MODE_W-1:0] c_mode_reg;
    reg  [      31:0] c_key_reg;
    reg  [      15:0] c_pd_reg;
    reg  [       1:0] c_acc_reg;
    reg  [      63:0] c_va_reg;
    reg  [      31:0] c_len_reg;
    reg  [ TAG_W-1:0] c_tag_reg;
    reg  [ END_W-1:0] c_vend_reg;
    reg               c_hit_reg;
    reg  [       1:0] c_way_reg;
    reg               c_ent_valid_reg;
    reg               c_ent_err_reg;

    always @(posedge clk) begin
        if (rst) begin
            c_valid_reg <= 1'b0;
        end else begin
            c_valid_reg <= b_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (b_valid_reg) begin
            c_slot_reg      <= b_slot_reg;
            c_mode_reg      <= b_mode_reg;
            c_key_reg       <= b_key_reg;
            c_pd_reg        <= b_pd_reg;
            c_acc_reg       <= b_acc_reg;
            c_va_reg        <= b_va_reg;
            c_len_reg       <= b_len_reg;
            c_tag_reg       <= b_tag_reg;
            c_vend_reg      <= {1'b0, b_va_reg} + {33'd0, b_len_reg};
            c_hit_reg       <= b_hit;
            c_way_reg       <= khit_way;
            c_ent_valid_reg <= b_ent_valid;
            c_ent_err_reg   <= b_ent_err;
        end
    end

    // Range: key index at or above 2^log (log above 24 taken as 24)
    wire    [INDEX_W-1:0] c_index = c_key_reg[31:8];
    reg                   c_range;
    integer               r;
    always @* begin
        c_range = 1'b0;
        for (r = 0; r < INDEX_W; r = r + 1) begin
            if (c_index[r] && r >= cfg_key_log) begin
                c_range = 1'b1;
            end
        end
    end

    // The key entry is the cache's entry RAM output, read at B (stage C is its second cycle)
    wire [KENT_W-1:0] c_ent = khit_data;
    wire [ADDR_W-1:0] c_xbase = c_ent[`OMR_KENT_XBASE_LSB+:ADDR_W];
    wire [END_W-1:0] c_end = c_ent[`OMR_KENT_END_LSB+:END_W];
    wire [63:0] c_start = c_ent[`OMR_KENT_START_LSB+:64];
    wire [15:0] c_epd = c_ent[`OMR_KENT_PD_LSB+:16];
    wire [7:0] c_vtag = c_ent[`OMR_KENT_VTAG_LSB+:8];
    wire c_paged_ent = c_ent[`OMR_KENT_PAGED];
    wire [3:0] c_rights = c_ent[`OMR_KENT_RIGHTS_LSB+:4];
    wire c_pass = !cfg_key_en;
    wire c_pbyp = c_mode_reg == `OMR_KMODE_PAGE_BYP;
    wire c_inv = c_mode_reg == `OMR_KMODE_INV;
    // A normal pass that found no entry and has no earlier failure misses
    wire c_miss = c_valid_reg && !c_pass && !c_pbyp && !c_inv && !c_range && !c_hit_reg;
    // Bounds: start <= va, va + len <= start + length, va + len <= 2^64
    wire c_below = c_va_reg < c_start;
    wire c_above = c_vend_reg > c_end;
    wire c_wrap = c_vend_reg[64] && (|c_vend_reg[63:0]);
    wire c_paged = c_pbyp || c_paged_ent;
    wire [ ADDR_W-1:0] c_xadd = c_paged_ent ? {c_va_reg[ADDR_W+8:PAGE_SHIFT], 3'b000} :
        c_va_reg[ADDR_W-1:0];

    assign c_inv_one = c_valid_reg && c_inv && c_hit_reg;
    assign c_inv_set = c_index[KSET_W-1:0];
    assign c_inv_way = c_way_reg;
    assign inv_one_done = c_valid_reg && c_inv;
    assign kmiss_valid = c_miss;
    assign kmiss_ident = c_index;
    assign kmiss_slot = c_slot_reg;
    assign evt_khit = c_valid_reg && c_mode_reg == `OMR_KMODE_NORMAL && !c_pass && !c_range &&
        c_hit_reg;
    assign evt_kmiss = c_miss;

    // C to D: check flags in order; a replay after its page walk passed them before
    reg              d_valid_reg;
    reg [SLOT_W-1:0] d_slot_reg;
    reg [MODE_W-1:0] d_mode_reg;
    reg [ TAG_W-1:0] d_tag_reg;
    reg              d_pass_reg;
    reg              d_paged_reg;
    reg [       6:0] d_fail_reg;
    reg [ADDR_W-1:0] d_xsum_reg;
    reg [ADDR_W-1:0] d_va_reg;
    reg [      31:0] d_len_reg;

    always @(posedge clk) begin
        if (rst) begin
            d_valid_reg <= 1'b0;
        end else begin
            d_valid_reg <= c_valid_reg && !c_miss && !c_inv;
        end
    end

    always @(posedge clk) begin
        if (c_valid_reg) begin
            d_slot_reg  <= c_slot_reg;
            d_mode_reg  <= c_mode_reg;
            d_tag_reg   <= c_tag_reg;
            d_pass_reg  <= c_pass;
            d_paged_reg <= c_paged;
            d_xsum_reg  <= c_xbase + c_xadd;
            d_va_reg    <= c_va_reg[ADDR_W-1:0];
            d_len_reg   <= c_len_reg;
            if (c_pbyp) begin
                d_fail_reg <= 7'd0;
            end else begin
                d_fail_reg[0] <= c_range;
                d_fail_reg[1] <= c_ent_err_reg;
                d_fail_reg[2] <= !c_ent_valid_reg;
                d_fail_reg[3] <= c_vtag != c_key_reg[7:0];
                d_fail_reg[4] <= c_epd != c_pd_reg;
                d_fail_reg[5] <= !c_rights[c_acc_reg];
                d_fail_reg[6] <= c_below || c_above || c_wrap;
            end
        end
    end

    reg [WID_W-1:0] c_walk_reg;
    reg [WID_W-1:0] d_walk_reg;

    // The walk slot of a replay after its page walk travels with it from B to E
    always @(posedge clk) begin
        if (b_valid_reg) begin
            c_walk_reg <= b_walk_reg;
        end
        if (c_valid_reg) begin
            d_walk_reg <= c_walk_reg;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Stage D: code by priority, page cache read
    // ---------------------------------------------------------------------------------------------
    reg [CODE_W-1:0] d_code;
    always @* begin
        d_code = `OMR_KEY_OK;
        if (d_fail_reg[6]) begin
            d_code = `OMR_KEY_BOUNDS;
        end
        if (d_fail_reg[5]) begin
            d_code = `OMR_KEY_RIGHTS;
        end
        if (d_fail_reg[4]) begin
            d_code = `OMR_KEY_PD;
        end
        if (d_fail_reg[3]) begin
            d_code = `OMR_KEY_TAG;
        end
        if (d_fail_reg[2]) begin
            d_code = `OMR_KEY_INVALID;
        end
        if (d_fail_reg[1]) begin
            d_code = `OMR_KEY_KEY_ERR;
        end
        if (d_fail_reg[0]) begin
            d_code = `OMR_KEY_RANGE;
        end
        if (d_pass_reg) begin
            d_code = `OMR_KEY_OK;
        end
    end

    wire                  d_granted = d_code == `OMR_KEY_OK;
    wire                  d_need_page = !d_pass_reg && d_granted && d_paged_reg;
    wire                  d_pbyp = d_mode_reg == `OMR_KMODE_PAGE_BYP;
    wire                  d_pread = d_valid_reg && d_need_page;
    wire    [       12:0] d_page_left = PAGE_BYTES - {1'b0, d_va_reg[PAGE_SHIFT-1:0]};
    wire                  d_len_short = d_len_reg < {19'd0, d_page_left};
    wire    [       31:0] d_xlen_page = d_len_short ? d_len_reg : {19'd0, d_page_left};
    // A replay after its page walk reads the walk's own entry address (its key entry was not
    // read again)
    reg     [IDENT_W-1:0] d_walk_ident;
    integer               m;
    always @* begin
        d_walk_ident = {IDENT_W{1'b0}};
        for (m = 0; m < WALKS; m = m + 1) begin
            if (d_walk_reg == m[WID_W-1:0]) begin
                d_walk_ident = walk_ident[m*IDENT_W+:IDENT_W];
            end
        end
    end

    wire [IDENT_W-1:0] d_pident = d_pbyp ? d_walk_ident : d_xsum_reg[ADDR_W-1:3];
    wire               phit;
    wire [        1:0] phit_way;
    wire [KPAGE_W-1:0] phit_data;

    omr_key_cache #(
        .SETS (PSETS),
        .TAG_W(PTAG_W),
        .DW   (KPAGE_W)
    ) u_pcache (
        .clk      (clk),
        .rst      (rst),
        .rd_en    (d_pread),
        .rd_set   (d_pident[PSET_W-1:0]),
        .rd_tag   (d_pident[IDENT_W-1:PSET_W]),
        .hit      (phit),
        .hit_way  (phit_way),
        .hit_data (phit_data),
        .fill_en  (pfill_en),
        .fill_set (pfill_ident[PSET_W-1:0]),
        .fill_tag (pfill_ident[IDENT_W-1:PSET_W]),
        .fill_data(pfill_data),
        .fill_pin (pfill_pin),
        .fill_way (pfill_way),
        .inv_one  (1'b0),
        .inv_set  ({PSET_W{1'b0}}),
        .inv_way  (2'd0),
        .inv_all  (inv_pages)
    );

    reg               e_valid_reg;
    reg [ SLOT_W-1:0] e_slot_reg;
    reg [ MODE_W-1:0] e_mode_reg;
    reg [  WID_W-1:0] e_walk_reg;
    reg [  TAG_W-1:0] e_tag_reg;
    reg [ CODE_W-1:0] e_code_reg;
    reg               e_need_page_reg;
    reg [IDENT_W-1:0] e_pident_reg;
    reg [ ADDR_W-1:0] e_addr_reg;
    reg [       31:0] e_xlen_reg;
    reg [       11:0] e_va_low_reg;

    always @(posedge clk) begin
        if (rst) begin
            e_valid_reg <= 1'b0;
        end else begin
            e_valid_reg <= d_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (d_valid_reg) begin
            e_slot_reg      <= d_slot_reg;
            e_mode_reg      <= d_mode_reg;
            e_walk_reg      <= d_walk_reg;
            e_tag_reg       <= d_tag_reg;
            e_code_reg      <= d_code;
            e_need_page_reg <= d_need_page;
            e_pident_reg    <= d_pident;
            e_va_low_reg    <= d_va_reg[PAGE_SHIFT-1:0];
            if (d_pass_reg) begin
                e_addr_reg <= d_va_reg;
                e_xlen_reg <= d_len_reg;
            end else if (!d_granted) begin
                e_addr_reg <= {ADDR_W{1'b0}};
                e_xlen_reg <= 32'd0;
            end else if (d_paged_reg) begin
                e_addr_reg <= {ADDR_W{1'b0}};
                e_xlen_reg <= d_xlen_page;
            end else begin
                e_addr_reg <= d_xsum_reg;
                e_xlen_reg <= d_len_reg;
            end
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Stage E: page result
    // ---------------------------------------------------------------------------------------------
    wire              e_pbyp = e_mode_reg == `OMR_KMODE_PAGE_BYP;
    wire              e_phit = e_pbyp || phit;
    wire              e_pvalid = e_pbyp ? walk_dvalid[e_walk_reg] : 1'b1;
    wire              e_perr = e_pbyp ? walk_err[e_walk_reg] : 1'b0;
    wire              e_pmiss = e_valid_reg && e_need_page_reg && !e_phit;
    reg  [CODE_W-1:0] e_code;
    reg  [      31:0] e_xlen;
    reg               e_page_ok;
    always @* begin
        e_code    = e_code_reg;
        e_xlen    = e_xlen_reg;
        e_page_ok = 1'b0;
        if (e_need_page_reg) begin
            if (e_perr) begin
                e_code = `OMR_KEY_PTE_ERR;
                e_xlen = 32'd0;
            end else if (!e_pvalid) begin
                e_code = `OMR_KEY_PAGE;
                e_xlen = 32'd0;
            end else begin
                e_page_ok = 1'b1;
            end
        end
    end

    assign pmiss_valid = e_pmiss;
    assign pmiss_ident = e_pident_reg;
    assign pmiss_slot  = e_slot_reg;
    assign evt_phit    = e_valid_reg && e_need_page_reg && !e_pbyp && phit;
    assign evt_pmiss   = e_pmiss;

    // ---------------------------------------------------------------------------------------------
    // Stage F: response register; a translated paged address takes its page from the page
    // cache's entry RAM output (read at E)
    // ---------------------------------------------------------------------------------------------
    reg              f_valid_reg;
    reg              f_page_reg;
    reg [      11:0] f_va_low_reg;
    reg [SLOT_W-1:0] f_slot_reg;
    reg [ TAG_W-1:0] f_tag_reg;
    reg [CODE_W-1:0] f_code_reg;
    reg [ADDR_W-1:0] f_addr_reg;
    reg [      31:0] f_xlen_reg;

    always @(posedge clk) begin
        if (rst) begin
            f_valid_reg <= 1'b0;
        end else begin
            f_valid_reg <= e_valid_reg && !e_pmiss;
        end
    end

    always @(posedge clk) begin
        if (e_valid_reg) begin
            f_slot_reg   <= e_slot_reg;
            f_tag_reg    <= e_tag_reg;
            f_code_reg   <= e_code;
            f_addr_reg   <= e_addr_reg;
            f_xlen_reg   <= e_xlen;
            f_page_reg   <= e_page_ok;
            f_va_low_reg <= e_va_low_reg;
        end
    end

    assign f_valid = f_valid_reg;
    assign f_slot  = f_slot_reg;
    assign f_tag   = f_tag_reg;
    assign f_code  = f_code_reg;
    assign f_addr  = f_page_reg ? {phit_data, f_va_low_reg} : f_addr_reg;
    assign f_xlen  = f_xlen_reg;

    // ---------------------------------------------------------------------------------------------
    // Walk references of replays before their cache read, and status
    // ---------------------------------------------------------------------------------------------
    reg [WALKS-1:0] ref_acc;
    always @* begin
        ref_acc = {WALKS{1'b0}};
        if (a_valid_reg && a_mode_reg == `OMR_KMODE_KEY_BYP) begin
            ref_acc[a_walk_reg] = 1'b1;
        end
        if (b_valid_reg && b_mode_reg == `OMR_KMODE_KEY_BYP) begin
            ref_acc[b_walk_reg] = 1'b1;
        end
        if (a_valid_reg && a_mode_reg == `OMR_KMODE_PAGE_BYP) begin
            ref_acc[a_walk_reg] = 1'b1;
        end
        if (b_valid_reg && b_mode_reg == `OMR_KMODE_PAGE_BYP) begin
            ref_acc[b_walk_reg] = 1'b1;
        end
        if (c_valid_reg && c_pbyp) begin
            ref_acc[c_walk_reg] = 1'b1;
        end
        if (d_valid_reg && d_mode_reg == `OMR_KMODE_PAGE_BYP) begin
            ref_acc[d_walk_reg] = 1'b1;
        end
        if (e_valid_reg && e_pbyp) begin
            ref_acc[e_walk_reg] = 1'b1;
        end
    end

    assign pipe_ref = ref_acc;
    assign busy = a_valid_reg || b_valid_reg || c_valid_reg || d_valid_reg || e_valid_reg ||
        f_valid_reg;

    wire unused_ok = &{1'b0, phit_way, c_start[63:ADDR_W+9]};

endmodule

`default_nettype wire
