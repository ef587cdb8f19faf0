// omr_key_cache: 4-way set-associative tag and data store of the key and translation unit, used
// for the key cache and for the page cache. One omr_ram_1r1w per way holds {tag, data}; the
// valid bits and the per-set replacement pointers are flops (reset, and cleared in one cycle
// by inv_all).
// Lookup: rd_en with rd_set and rd_tag in cycle t reads the set's four ways and samples their
// valid bits; in cycle t + 1 hit, hit_way and hit_data are combinational from the RAM outputs
// (tag compare and way multiplexer). A fill or invalidation in cycle t is not seen by the
// lookup of cycle t (the RAM returns the old word and the old valid bits are sampled), so a
// lookup sees one consistent state of its set.
// Fill: fill_en writes {fill_tag, fill_data} into the set's victim way: the lowest-index invalid
// way, else the way named by the set's pointer; the pointer then names the way after the
// victim. The caller never fills an entry the set already holds.
// inv_one clears the valid bit of one way of one set; inv_all clears every valid bit.
`default_nettype none

module omr_key_cache #(
    parameter SETS  = 32,
    parameter TAG_W = 19,
    parameter DW    = 206
) (
    // Clock and reset
    input  wire                    clk,
    input  wire                    rst,
    // Lookup (result one cycle later)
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
    // Invalidation
    input  wire                    inv_one,
    input  wire [$clog2(SETS)-1:0] inv_set,
    input  wire [             1:0] inv_way,
    input  wire                    inv_all
);

    localparam WAYS = 4;
    localparam SET_W = $clog2(SETS);
    localparam WORD_W = TAG_W + DW;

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
    reg  [  SETS*WAYS-1:0] valid_reg;
    reg  [  SETS*WAYS-1:0] valid_next;
    reg  [     SETS*2-1:0] ptr_reg;
    reg  [     SETS*2-1:0] ptr_next;
    reg  [       WAYS-1:0] rd_valid_reg;
    reg  [      TAG_W-1:0] rd_tag_reg;
    wire [       WAYS-1:0] fill_valid = valid_reg[fill_set*WAYS+:WAYS];
    wire [            1:0] fill_ptr = ptr_reg[fill_set*2+:2];
    reg  [            1:0] victim;
    wire [WAYS*WORD_W-1:0] way_word;

    // Victim: lowest-index invalid way, else the pointer's way
    always @* begin
        victim = fill_ptr;
        if (!fill_valid[3]) begin
            victim = 2'd3;
        end
        if (!fill_valid[2]) begin
            victim = 2'd2;
        end
        if (!fill_valid[1]) begin
            victim = 2'd1;
        end
        if (!fill_valid[0]) begin
            victim = 2'd0;
        end
    end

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
        end else begin
            valid_reg <= valid_next;
            ptr_reg   <= ptr_next;
            if (rd_en) begin
                rd_valid_reg <= valid_reg[rd_set*WAYS+:WAYS];
            end
        end
    end

    always @(posedge clk) begin
        if (rd_en) begin
            rd_tag_reg <= rd_tag;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Way RAMs, tag compare and way multiplexer
    // ---------------------------------------------------------------------------------------------
    wire [WAYS-1:0] way_hit;
    genvar w;
    generate
        for (w = 0; w < WAYS; w = w + 1) begin : g_way
            wire [1:0] way_idx = w;
            omr_ram_1r1w #(
                .WIDTH(WORD_W),
                .DEPTH(SETS)
            ) u_ram (
                .clk    (clk),
                .wr_en  (fill_en && victim == way_idx),
                .wr_addr(fill_set),
                .wr_data({fill_tag, fill_data}),
                .rd_en  (rd_en),
                .rd_addr(rd_set),
                .rd_data(way_word[w*WORD_W+:WORD_W])
            );
            assign way_hit[w] = rd_valid_reg[w] && way_word[w*WORD_W+DW+:TAG_W] == rd_tag_reg;
        end
    endgenerate

    // At most one way hits (the caller never fills an entry twice into one set), so the data
    // multiplexer is an AND-OR of the one-hot way hits, off the encoded way's path
    reg     [DW-1:0] hit_data_or;
    integer          k;
    always @* begin
        hit_data_or = {DW{1'b0}};
        for (k = 0; k < WAYS; k = k + 1) begin
            hit_data_or = hit_data_or | ({DW{way_hit[k]}} & way_word[k*WORD_W+:DW]);
        end
    end

    assign hit      = |way_hit;
    assign hit_way  = {way_hit[3] || way_hit[2], way_hit[3] || way_hit[1]};
    assign hit_data = hit_data_or;

endmodule

`default_nettype wire
