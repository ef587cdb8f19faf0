// omr_key_walk: table walks of the key and translation unit. WALKS walk slots, each one table
// read in flight (a key table entry, 32 bytes, or a page table entry, 8 bytes) through the
// unit's DMA read client, tagged with the slot. A miss at the key stage (kmiss) or the page
// stage (pmiss) merges onto a busy slot of the same kind and identity, else takes the lowest
// free slot (a page miss before a key miss in the same cycle), else gets none (the lookup waits
// for a free slot); the decision is combinational, in the miss's cycle.
// Landing: beats are gathered in request order; at the last beat the cached fields are derived
// (region end, pre-subtracted base) into L1, which fills the key or page cache (unless the read
// had an error or the entry is not valid) and lands the walk slot with the filled way, the
// error and the entry's valid bit. The filled way stays pinned (never chosen as a victim) while
// its walk slot is busy, so the lookups replayed after the walk hit it. A slot is freed once
// landed when nothing refers to it (walk_ref: parked lookups and replays before their cache
// read) and no miss merges onto it in that cycle.
// Latency: miss to m_rd_req_valid 1 cycle (issue register); last data beat to the fill 1 cycle,
// to walk_landed 2 cycles.
// Handshakes: m_rd_req valid/ready (held until accepted); s_rd_data_ready is high outside reset.
`default_nettype none

`include "omr_defs.vh"
`include "omr_key_defs.vh"

module omr_key_walk #(
    parameter DATA_W = 512,
    parameter WALKS  = 4,
    parameter KSET_W = 5,
    parameter PSET_W = 6
) (
    // Clock and reset
    input  wire                           clk,
    input  wire                           rst,
    // Configuration
    input  wire [        `OMR_ADDR_W-1:0] cfg_key_base,
    // Key miss (key stage): merge or allocation decided in the same cycle
    input  wire                           kmiss_valid,
    input  wire [      `OMR_KINDEX_W-1:0] kmiss_ident,
    output wire                           kmiss_walk_en,
    output wire [      $clog2(WALKS)-1:0] kmiss_walk,
    // Page miss (page stage): identity = page table entry address bits 47:3
    input  wire                           pmiss_valid,
    input  wire [      `OMR_KIDENT_W-1:0] pmiss_ident,
    output wire                           pmiss_walk_en,
    output wire [      $clog2(WALKS)-1:0] pmiss_walk,
    // Walk slot state
    input  wire [              WALKS-1:0] walk_ref,
    output wire [              WALKS-1:0] walk_landed,
    output wire                           walk_free_any,
    output wire                           walk_busy_any,
    output wire [WALKS*`OMR_KIDENT_W-1:0] walk_ident,
    output wire [              WALKS-1:0] walk_dvalid,
    output wire [              WALKS-1:0] walk_err,
    // Cache fills
    output wire                           kfill_en,
    output wire [      `OMR_KINDEX_W-1:0] kfill_ident,
    output wire [        `OMR_KENT_W-1:0] kfill_data,
    output wire                           pfill_en,
    output wire [      `OMR_KIDENT_W-1:0] pfill_ident,
    output wire [       `OMR_KPAGE_W-1:0] pfill_data,
    output wire [                    3:0] kfill_pin,
    output wire [                    3:0] pfill_pin,
    input  wire [                    1:0] kfill_way,
    input  wire [                    1:0] pfill_way,
    // DMA read client: table reads
    output wire                           m_rd_req_valid,
    input  wire                           m_rd_req_ready,
    output wire [        `OMR_ADDR_W-1:0] m_rd_req_addr,
    output wire [     `OMR_DMA_LEN_W-1:0] m_rd_req_len,
    output wire [     `OMR_DMA_TAG_W-1:0] m_rd_req_tag,
    // DMA read client: table data, in request order
    input  wire                           s_rd_data_valid,
    output wire                           s_rd_data_ready,
    input  wire [             DATA_W-1:0] s_rd_data_data,
    input  wire                           s_rd_data_last,
    input  wire [     `OMR_DMA_TAG_W-1:0] s_rd_data_tag,
    input  wire                           s_rd_data_err,
    // Events: a key table read, a page table read issued
    output wire                           evt_kwalk,
    output wire                           evt_pwalk
);

    localparam WID_W = $clog2(WALKS);
    localparam ADDR_W = `OMR_ADDR_W;
    localparam IDENT_W = `OMR_KIDENT_W;
    localparam INDEX_W = `OMR_KINDEX_W;
    localparam KENT_W = `OMR_KENT_W;
    localparam KPAGE_W = `OMR_KPAGE_W;
    localparam ENTRY_BITS = `OMR_KEY_ENTRY_BYTES * 8;
    localparam BEAT_BITS = (DATA_W < ENTRY_BITS) ? DATA_W : ENTRY_BITS;
    localparam BEATS = ENTRY_BITS / BEAT_BITS;
    localparam BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
    localparam KIND_KEY = 1'b0;
    localparam KIND_PAGE = 1'b1;
    localparam [`OMR_DMA_LEN_W-1:0] KEY_LEN = `OMR_KEY_ENTRY_BYTES;
    localparam [`OMR_DMA_LEN_W-1:0] PTE_LEN = `OMR_PTE_BYTES;
    localparam KEY_SHIFT = 5;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    // At most four walks: a fill must find an unpinned way among the four of its set
    generate
        if (WALKS < 2 || WALKS > 4 || (1 << WID_W) != WALKS) begin : g_bad_walks
            omr_param_error_key_walk_walks u_error ();
        end
        if (DATA_W < 128 || DATA_W > 1024 || (DATA_W & (DATA_W - 1)) != 0) begin : g_bad_data_w
            omr_param_error_key_walk_data_w u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Walk slots
    // ---------------------------------------------------------------------------------------------
    // Per-slot registers (in g_slot) gathered into vectors
    wire    [        WALKS-1:0] busy;
    wire    [        WALKS-1:0] kind;
    wire    [        WALKS-1:0] landed;
    wire    [        WALKS-1:0] pend;
    wire    [WALKS*IDENT_W-1:0] ident;
    wire    [      WALKS*2-1:0] way;
    wire    [        WALKS-1:0] cached;
    wire    [        WALKS-1:0] dvalid;
    wire    [        WALKS-1:0] err;

    wire    [      IDENT_W-1:0] kmiss_ident_ext = {{(IDENT_W - INDEX_W) {1'b0}}, kmiss_ident};
    reg     [        WALKS-1:0] kmatch;
    reg     [        WALKS-1:0] pmatch;
    integer                     i;
    always @* begin
        for (i = 0; i < WALKS; i = i + 1) begin
            kmatch[i] = busy[i] && kind[i] == KIND_KEY &&
                ident[i*IDENT_W+:IDENT_W] == kmiss_ident_ext;
            pmatch[i] = busy[i] && kind[i] == KIND_PAGE && ident[i*IDENT_W+:IDENT_W] == pmiss_ident;
        end
    end

    // Allocation: the page miss takes the lowest free slot, the key miss the lowest one left
    wire             pfree_any;
    wire [WID_W-1:0] pfree_idx;
    wire [WALKS-1:0] pfree_onehot;
    wire             kfree_any;
    wire [WID_W-1:0] kfree_idx;
    wire [WALKS-1:0] kfree_onehot;
    wire             pmerge = |pmatch;
    wire             kmerge = |kmatch;
    wire             palloc = pmiss_valid && !pmerge && pfree_any;
    wire [WALKS-1:0] kfree_mask = ~busy & ~(palloc ? pfree_onehot : {WALKS{1'b0}});
    wire             kalloc = kmiss_valid && !kmerge && kfree_any;
    wire [WID_W-1:0] pmatch_idx;
    wire [WID_W-1:0] kmatch_idx;
    wire             pmatch_any;
    wire             kmatch_any;
    wire [WALKS-1:0] pmatch_onehot;
    wire [WALKS-1:0] kmatch_onehot;
    wire [WALKS-1:0] pend_onehot;

    omr_prio_enc #(
        .N(WALKS)
    ) u_pfree (
        .in        (~busy),
        .out_valid (pfree_any),
        .out_idx   (pfree_idx),
        .out_onehot(pfree_onehot)
    );

    omr_prio_enc #(
        .N(WALKS)
    ) u_kfree (
        .in        (kfree_mask),
        .out_valid (kfree_any),
        .out_idx   (kfree_idx),
        .out_onehot(kfree_onehot)
    );

    omr_prio_enc #(
        .N(WALKS)
    ) u_pmatch (
        .in        (pmatch),
        .out_valid (pmatch_any),
        .out_idx   (pmatch_idx),
        .out_onehot(pmatch_onehot)
    );

    omr_prio_enc #(
        .N(WALKS)
    ) u_kmatch (
        .in        (kmatch),
        .out_valid (kmatch_any),
        .out_idx   (kmatch_idx),
        .out_onehot(kmatch_onehot)
    );

    assign pmiss_walk_en = pmiss_valid && (pmerge || pfree_any);
    assign pmiss_walk    = pmerge ? pmatch_idx : pfree_idx;
    assign kmiss_walk_en = kmiss_valid && (kmerge || kfree_any);
    assign kmiss_walk    = kmerge ? kmatch_idx : kfree_idx;

    // ---------------------------------------------------------------------------------------------
    // Issue: lowest pending slot into the request register
    // ---------------------------------------------------------------------------------------------
    reg                          req_valid_reg;
    reg     [        ADDR_W-1:0] req_addr_reg;
    reg     [`OMR_DMA_LEN_W-1:0] req_len_reg;
    reg     [         WID_W-1:0] req_walk_reg;
    reg                          req_kind_reg;
    wire                         pend_any;
    wire    [         WID_W-1:0] pend_idx;
    wire                         req_load = pend_any && (!req_valid_reg || m_rd_req_ready);
    wire                         req_fire = req_valid_reg && m_rd_req_ready;
    reg     [       IDENT_W-1:0] pend_ident;
    integer                      n;
    always @* begin
        pend_ident = {IDENT_W{1'b0}};
        for (n = 0; n < WALKS; n = n + 1) begin
            if (pend_idx == n[WID_W-1:0]) begin
                pend_ident = ident[n*IDENT_W+:IDENT_W];
            end
        end
    end
    wire pend_kind = kind[pend_idx];
    // Key entry address: (base + 32 * index) mod 2^48, in 32-byte units
    wire [ADDR_W-KEY_SHIFT-1:0] key_addr_hi = cfg_key_base[ADDR_W-1:KEY_SHIFT] +
        pend_ident[ADDR_W-KEY_SHIFT-1:0];

    omr_prio_enc #(
        .N(WALKS)
    ) u_pend (
        .in        (pend),
        .out_valid (pend_any),
        .out_idx   (pend_idx),
        .out_onehot(pend_onehot)
    );

    always @(posedge clk) begin
        if (rst) begin
            req_valid_reg <= 1'b0;
        end else if (req_load) begin
            req_valid_reg <= 1'b1;
        end else if (req_fire) begin
            req_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (req_load) begin
            req_walk_reg <= pend_idx;
            req_kind_reg <= pend_kind;
            if (pend_kind == KIND_KEY) begin
                req_addr_reg <= {key_addr_hi, {KEY_SHIFT{1'b0}}};
                req_len_reg  <= KEY_LEN;
            end else begin
                req_addr_reg <= {pend_ident, 3'b000};
                req_len_reg  <= PTE_LEN;
            end
        end
    end

    assign m_rd_req_valid = req_valid_reg;
    assign m_rd_req_addr  = req_addr_reg;
    assign m_rd_req_len   = req_len_reg;
    assign m_rd_req_tag   = {{(`OMR_DMA_TAG_W - WID_W) {1'b0}}, req_walk_reg};
    assign evt_kwalk      = req_fire && req_kind_reg == KIND_KEY;
    assign evt_pwalk      = req_fire && req_kind_reg == KIND_PAGE;

    // ---------------------------------------------------------------------------------------------
    // Landing: beats gathered in request order; the fields derived at the last beat go into L1,
    // which fills the cache and lands the walk slot
    // ---------------------------------------------------------------------------------------------
    localparam ASM_W = (BEATS > 1) ? (BEATS - 1) * BEAT_BITS : 1;
    reg  [    BEAT_W-1:0] beat_reg;
    reg  [     ASM_W-1:0] asm_reg;
    reg                   asm_err_reg;
    wire                  beat_fire = s_rd_data_valid && !rst;
    wire                  land_fire = beat_fire && s_rd_data_last;
    wire [ENTRY_BITS-1:0] key_raw;
    wire [          63:0] pte_raw = s_rd_data_data[63:0];
    wire [     WID_W-1:0] land_walk = s_rd_data_tag[WID_W-1:0];
    wire                  land_kind = kind[land_walk];

    generate
        if (BEATS > 1) begin : g_asm
            // A key entry's earlier beats; its last beat is on the data bus
            assign key_raw = {s_rd_data_data[BEAT_BITS-1:0], asm_reg};
            always @(posedge clk) begin
                if (beat_fire && !s_rd_data_last) begin
                    asm_reg[beat_reg*BEAT_BITS+:BEAT_BITS] <= s_rd_data_data[BEAT_BITS-1:0];
                end
            end
        end else begin : g_one_beat
            assign key_raw = s_rd_data_data[ENTRY_BITS-1:0];
            always @(posedge clk) begin
                asm_reg <= 1'b0;
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (rst) begin
            beat_reg    <= {BEAT_W{1'b0}};
            asm_err_reg <= 1'b0;
        end else if (beat_fire) begin
            if (s_rd_data_last) begin
                beat_reg    <= {BEAT_W{1'b0}};
                asm_err_reg <= 1'b0;
            end else begin
                beat_reg    <= beat_reg + {{(BEAT_W - 1) {1'b0}}, 1'b1};
                asm_err_reg <= asm_err_reg || s_rd_data_err;
            end
        end
    end

    // Cached key entry fields, derived from the raw entry
    wire [     ADDR_W-1:0] raw_base = key_raw[`OMR_KEYE_BASE_LSB+:ADDR_W];
    wire [           63:0] raw_start = key_raw[`OMR_KEYE_START_LSB+:64];
    wire [           63:0] raw_len = key_raw[`OMR_KEYE_LEN_LSB+:64];
    wire                   raw_paged = key_raw[`OMR_KEYE_PAGED_LSB];
    wire [`OMR_KEND_W-1:0] raw_end = {1'b0, raw_start} + {1'b0, raw_len};
    // Paged: page table base (bits 2:0 zero) - 8 * floor(start / 4096), modulo 2^48
    wire [     ADDR_W-4:0] pt_rel = raw_base[ADDR_W-1:3] - raw_start[ADDR_W+8:12];
    wire [     ADDR_W-1:0] ub_rel = raw_base - raw_start[ADDR_W-1:0];
    wire [     ADDR_W-1:0] raw_xbase = raw_paged ? {pt_rel, 3'b000} : ub_rel;
    reg  [     KENT_W-1:0] land_data;
    always @* begin
        land_data                                 = {KENT_W{1'b0}};
        land_data[`OMR_KENT_XBASE_LSB+:ADDR_W]    = raw_xbase;
        land_data[`OMR_KENT_END_LSB+:`OMR_KEND_W] = raw_end;
        land_data[`OMR_KENT_START_LSB+:64]        = raw_start;
        land_data[`OMR_KENT_PD_LSB+:16]           = key_raw[`OMR_KEYE_PD_LSB+:16];
        land_data[`OMR_KENT_VTAG_LSB+:8]          = key_raw[`OMR_KEYE_TAG_LSB+:8];
        land_data[`OMR_KENT_PAGED]                = raw_paged;
        land_data[`OMR_KENT_RIGHTS_LSB+:4]        = key_raw[`OMR_KEYE_ACC_LSB+:4];
        if (land_kind == KIND_PAGE) begin
            land_data              = {KENT_W{1'b0}};
            land_data[KPAGE_W-1:0] = pte_raw[`OMR_PTE_PAGE_LSB+:KPAGE_W];
        end
    end

    // L1: the derived entry; fills its cache and lands its walk slot
    reg                   l1_valid_reg;
    reg     [  WID_W-1:0] l1_walk_reg;
    reg                   l1_kind_reg;
    reg                   l1_err_reg;
    reg                   l1_dvalid_reg;
    reg     [ KENT_W-1:0] l1_data_reg;
    // The landing walk's identity, registered so that the fill's set comes from a flop (it
    // selects the set's valid bits and pointer and drives every valid bit's update)
    reg     [IDENT_W-1:0] l1_ident_reg;
    reg     [IDENT_W-1:0] land_ident;
    integer               m;
    always @* begin
        land_ident = {IDENT_W{1'b0}};
        for (m = 0; m < WALKS; m = m + 1) begin
            if (land_walk == m[WID_W-1:0]) begin
                land_ident = ident[m*IDENT_W+:IDENT_W];
            end
        end
    end
    always @(posedge clk) begin
        if (rst) begin
            l1_valid_reg <= 1'b0;
        end else begin
            l1_valid_reg <= land_fire;
        end
    end

    always @(posedge clk) begin
        if (land_fire) begin
            l1_walk_reg <= land_walk;
            l1_kind_reg <= land_kind;
            l1_err_reg <= asm_err_reg || s_rd_data_err;
            l1_dvalid_reg <= (land_kind == KIND_PAGE) ? pte_raw[`OMR_PTE_VALID_LSB] :
                key_raw[`OMR_KEYE_VALID_LSB];
            l1_data_reg <= land_data;
            l1_ident_reg <= land_ident;
        end
    end

    wire l1_cache = l1_valid_reg && !l1_err_reg && l1_dvalid_reg;
    assign kfill_en    = l1_cache && l1_kind_reg == KIND_KEY;
    assign kfill_ident = l1_ident_reg[INDEX_W-1:0];
    assign kfill_data  = l1_data_reg;
    assign pfill_en    = l1_cache && l1_kind_reg == KIND_PAGE;
    assign pfill_ident = l1_ident_reg;
    assign pfill_data  = l1_data_reg[KPAGE_W-1:0];

    // Pinned ways: a landed, cached walk's way stays in its set until the walk slot is freed
    // (its waiting lookups replay and must hit), so a fill of the same cache never evicts it.
    // At most WALKS - 1 other walks are landed when one fills, so a set of four ways always
    // has an unpinned way.
    reg     [3:0] kpin;
    reg     [3:0] ppin;
    integer       j;
    always @* begin
        kpin = 4'd0;
        ppin = 4'd0;
        for (j = 0; j < WALKS; j = j + 1) begin
            if (busy[j] && landed[j] && cached[j] && kind[j] == KIND_KEY &&
                ident[j*IDENT_W+:KSET_W] == kfill_ident[KSET_W-1:0]) begin
                kpin[way[j*2+:2]] = 1'b1;
            end
            if (busy[j] && landed[j] && cached[j] && kind[j] == KIND_PAGE &&
                ident[j*IDENT_W+:PSET_W] == pfill_ident[PSET_W-1:0]) begin
                ppin[way[j*2+:2]] = 1'b1;
            end
        end
    end

    assign kfill_pin = kpin;
    assign pfill_pin = ppin;

    // ---------------------------------------------------------------------------------------------
    // Slot state: allocate, issue, land, free
    // ---------------------------------------------------------------------------------------------
    wire [WALKS-1:0] merge_now = (pmiss_valid ? pmatch : {WALKS{1'b0}}) |
        (kmiss_valid ? kmatch : {WALKS{1'b0}});
    wire [WALKS-1:0] free_now = busy & landed & ~walk_ref & ~merge_now;
    genvar w;
    generate
        for (w = 0; w < WALKS; w = w + 1) begin : g_slot
            wire [  WID_W-1:0] widx = w;
            wire               p_take = palloc && pfree_idx == widx;
            wire               k_take = kalloc && kfree_idx == widx;
            wire               landed_now = l1_valid_reg && l1_walk_reg == widx;
            reg                busy_reg;
            reg                kind_reg;
            reg                landed_reg;
            reg                pend_reg;
            reg  [IDENT_W-1:0] ident_reg;
            reg  [        1:0] way_reg;
            reg                cached_reg;
            reg                dvalid_reg;
            reg                err_reg;
            always @(posedge clk) begin
                if (rst) begin
                    busy_reg   <= 1'b0;
                    landed_reg <= 1'b0;
                    pend_reg   <= 1'b0;
                end else begin
                    if (p_take || k_take) begin
                        busy_reg   <= 1'b1;
                        landed_reg <= 1'b0;
                        pend_reg   <= 1'b1;
                    end else begin
                        if (free_now[w]) begin
                            busy_reg <= 1'b0;
                        end
                        if (landed_now) begin
                            landed_reg <= 1'b1;
                        end
                        if (req_load && pend_idx == widx) begin
                            pend_reg <= 1'b0;
                        end
                    end
                end
            end

            always @(posedge clk) begin
                if (p_take) begin
                    kind_reg  <= KIND_PAGE;
                    ident_reg <= pmiss_ident;
                end else if (k_take) begin
                    kind_reg  <= KIND_KEY;
                    ident_reg <= kmiss_ident_ext;
                end
            end

            always @(posedge clk) begin
                if (landed_now) begin
                    way_reg    <= (l1_kind_reg == KIND_KEY) ? kfill_way : pfill_way;
                    cached_reg <= l1_cache;
                    dvalid_reg <= l1_dvalid_reg;
                    err_reg    <= l1_err_reg;
                end
            end

            assign busy[w]                   = busy_reg;
            assign kind[w]                   = kind_reg;
            assign landed[w]                 = landed_reg;
            assign pend[w]                   = pend_reg;
            assign ident[w*IDENT_W+:IDENT_W] = ident_reg;
            assign way[w*2+:2]               = way_reg;
            assign cached[w]                 = cached_reg;
            assign dvalid[w]                 = dvalid_reg;
            assign err[w]                    = err_reg;
        end
    endgenerate

    assign walk_landed     = landed;
    assign walk_free_any   = !(&busy);
    assign walk_busy_any   = |busy;
    assign walk_ident      = ident;
    assign walk_dvalid     = dvalid;
    assign walk_err        = err;
    assign s_rd_data_ready = !rst;

    // Data bits above the entry, tag bits above the walk index, unused encoder outputs
    wire unused_ok = &{1'b0, s_rd_data_data, s_rd_data_tag, key_raw, pte_raw, kfree_onehot,
        pmatch_any, kmatch_any, pmatch_onehot, kmatch_onehot, pend_onehot,
        cfg_key_base[KEY_SHIFT-1:0], beat_reg, asm_reg};

endmodule

`default_nettype wire
