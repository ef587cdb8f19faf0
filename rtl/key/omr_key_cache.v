// omr_key_cache: 4-way set-associative tag and data store of the key and translation unit, used
// for the key cache and for the page cache. One omr_ram_1r1w per way holds the tags (SETS words);
// one omr_ram_1r1w of SETS * 4 words at {set, way} holds the entries; the valid bits and the
// per-set replacement pointers are flops (reset, and cleared in one cycle by inv_all).
// Lookup: rd_en with rd_set and rd_tag in cycle t reads the set's four tags and samples its
// valid bits; in cycle t + 1 hit and hit_way are combinational from the tag RAM outputs (tag
// compare) and the hit way's entry is read; hit_data carries it in cycle t + 2 (undefined
// without a hit) and holds until the next lookup.
// Consistency: a fill in cycle t writes the tag, the entry and the valid bit at the end of
// cycle t. A lookup of cycle t compares the old tags and reads its entry in cycle t + 1, after
// the fill: a hit on the filled way (the old tag of an evicted entry) is taken as a miss, so no
// lookup returns an entry under another tag; a lookup from cycle t + 1 on sees the new state.
// Fill: fill_en writes {fill_tag, fill_data} into the set's victim way (fill_way): the
// lowest-index invalid way, else the first way not pinned (fill_pin) from the one named by the
// set's pointer on; the pointer then names the way after the victim. The caller never fills an
// entry the set already holds, leaves at least one way unpinned, and fills at most once a cycle.
// inv_one clears the valid bit of one way of one set; inv_all clears every valid bit.
// Storage: entry RAMs above 1,024 bits and tag RAMs above 256 bits are RAM macros.
`default_nettype none

module omr_key_cache #(
    parameter SETS  = 32,
    parameter TAG_W = 19,
    parameter DW    = 206
) (
    // Clock and reset
    input  wire                    clk,
    input  wire                    rst,
    // Lookup (hit one cycle later, data two cycles later)
    input  wire                    rd_en,
    input  wire [$clog2(SETS)-1:0] rd_set,
    input  wire [       TAG_W-1:0] rd_tag,
    output wire                    hit,
    output wire [             1:0] hit_way,
    output wire [          DW-1:0] hit_data,
    // Fill
    input  wire                    fill_en,
    input  wire [$clog2(SETS)-1:0] fill_set,
    input  wire [       TAG_W-1:0] fill_tag,
    input  wire [          DW-1:0] fill_data,
    input  wire [             3:0] fill_pin,
    output wire [             1:0] fill_way,
    // Invalidation
    input  wire                    inv_one,
    input  wire [$clog2(SETS)-1:0] inv_set,
    input  wire [             1:0] inv_way,
    input  wire                    inv_all
);

    localparam WAYS = 4;
    localparam SET_W = $clog2(SETS);
    localparam RAM_MIN_BITS = 1024;
    // Tag RAMs from 256 bits are macros too: that keeps the unit within the 40,000 cells of a
    // layout run at boot-25g (a flop array costs about five cells a bit with its multiplexers)
    localparam TAG_RAM_MIN_BITS = 256;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (SETS < 2 || (1 << SET_W) != SETS) begin : g_bad_sets
            omr_param_error_key_cache_sets u_error ();
        end
        if (TAG_W < 1 || DW < 1) begin : g_bad_width
            omr_param_error_key_cache_width u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Valid bits and replacement pointers
    // ---------------------------------------------------------------------------------------------
    reg     [SETS*WAYS-1:0] valid_reg;
    reg     [SETS*WAYS-1:0] valid_next;
    reg     [   SETS*2-1:0] ptr_reg;
    reg     [   SETS*2-1:0] ptr_next;
    reg     [     WAYS-1:0] rd_valid_reg;
    reg     [    TAG_W-1:0] rd_tag_reg;
    reg     [    SET_W-1:0] rd_set_reg;
    reg                     rd_en_reg;
    wire    [     WAYS-1:0] fill_valid = valid_reg[fill_set*WAYS+:WAYS];
    wire    [          1:0] fill_ptr = ptr_reg[fill_set*2+:2];

    // Victim: lowest-index invalid way, else the first unpinned way from the pointer's on
    reg     [          1:0] victim;
    reg     [          1:0] pick;
    reg                     found;
    integer                 q;
    always @* begin
        found  = 1'b0;
        victim = fill_ptr;
        for (q = 0; q < WAYS; q = q + 1) begin
            pick = fill_ptr + q[1:0];
            if (!found && !fill_pin[pick]) begin
                victim = pick;
                found  = 1'b1;
            end
        end
        for (q = WAYS - 1; q >= 0; q = q - 1) begin
            if (!fill_valid[q]) begin
                victim = q[1:0];
            end
        end
    end

    assign fill_way = victim;

    always @* begin
        valid_next = valid_reg;
        if (fill_en) begin
            valid_next[{fill_set, victim}] = 1'b1;
        end
        if (inv_one) begin
            valid_next[{inv_set, inv_way}] = 1'b0;
        end
        if (inv_all) begin
            valid_next = {SETS * WAYS{1'b0}};
        end
    end

    always @* begin
        ptr_next = ptr_reg;
        if (fill_en) begin
            ptr_next[fill_set*2+:2] = victim + 2'd1;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            valid_reg    <= {SETS * WAYS{1'b0}};
            ptr_reg      <= {SETS * 2{1'b0}};
            rd_valid_reg <= {WAYS{1'b0}};
            rd_en_reg    <= 1'b0;
        end else begin
            valid_reg <= valid_next;
            ptr_reg   <= ptr_next;
            rd_en_reg <= rd_en;
            if (rd_en) begin
                rd_valid_reg <= valid_reg[rd_set*WAYS+:WAYS];
            end
        end
    end

    always @(posedge clk) begin
        if (rd_en) begin
            rd_tag_reg <= rd_tag;
            rd_set_reg <= rd_set;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Tag RAMs and tag compare; the way filled in the lookup's cycle does not hit
    // ---------------------------------------------------------------------------------------------
    reg             fill_q_reg;
    reg [SET_W-1:0] fill_q_set_reg;
    reg [      1:0] fill_q_way_reg;

    always @(posedge clk) begin
        if (rst) begin
            fill_q_reg <= 1'b0;
        end else begin
            fill_q_reg <= fill_en;
        end
    end

    always @(posedge clk) begin
        if (fill_en) begin
            fill_q_set_reg <= fill_set;
            fill_q_way_reg <= victim;
        end
    end

    wire [WAYS*TAG_W-1:0] way_tag;
    wire [      WAYS-1:0] way_hit;
    wire                  rd_stale = fill_q_reg && rd_set_reg == fill_q_set_reg;
    genvar w;
    generate
        for (w = 0; w < WAYS; w = w + 1) begin : g_way
            wire [1:0] way_idx = w;
            omr_ram_1r1w #(
                .WIDTH         (TAG_W),
                .DEPTH         (SETS),
                .MACRO_MIN_BITS(TAG_RAM_MIN_BITS)
            ) u_tag_ram (
                .clk    (clk),
                .wr_en  (fill_en && victim == way_idx),
                .wr_addr(fill_set),
                .wr_data(fill_tag),
                .rd_en  (rd_en),
                .rd_addr(rd_set),
                .rd_data(way_tag[w*TAG_W+:TAG_W])
            );
            assign way_hit[w] = rd_valid_reg[w] && way_tag[w*TAG_W+:TAG_W] == rd_tag_reg &&
                !(rd_stale && fill_q_way_reg == way_idx);
        end
    endgenerate

    // At most one way hits (the caller never fills an entry twice into one set)
    assign hit     = |way_hit;
    assign hit_way = {way_hit[3] || way_hit[2], way_hit[3] || way_hit[1]};

    // ---------------------------------------------------------------------------------------------
    // Entry RAM, read at the hit way
    // ---------------------------------------------------------------------------------------------
    omr_ram_1r1w #(
        .WIDTH         (DW),
        .DEPTH         (SETS * WAYS),
        .MACRO_MIN_BITS(RAM_MIN_BITS)
    ) u_data_ram (
        .clk    (clk),
        .wr_en  (fill_en),
        .wr_addr({fill_set, victim}),
        .wr_data(fill_data),
        .rd_en  (rd_en_reg),
        .rd_addr({rd_set_reg, hit_way}),
        .rd_data(hit_data)
    );

endmodule

`default_nettype wire
