// omr_desc_ways: cell choice of the descriptor cache. The cells form DESC_CELLS / WAYS sets of
// WAYS cells; a QP's set is its low QPN bits and its owner tag the QPN bits above them. A copy of
// each cell record's owner tag and of its valid, used and held (a request waits or is woken)
// flags is kept here in flops, written with every record write (wr_*), so that the cell of a
// lookup is known before its record is read: the way whose valid tag matches; without a match
// the victim, an invalid way with nothing held in it, else the rotating way if its owner has used
// it and nothing is held in it, else the lowest such way, else the rotating way (stage 2 then
// applies the takeover rules to its record). Each set has its own rotating way, which steps on
// every takeover in that set (step, with the record write of the taken cell), so the ways of a
// set are taken in turn (first in, first out) whatever the order of the QPs of other sets.
// With WAYS 1 the cell is the QP's low QPN bits (direct-mapped).
// Latency: combinational lookup; a record write in cycle t is seen by lookups from cycle t+1.
`default_nettype none

module omr_desc_ways #(
    parameter QPN_W  = 14,  // QPN width
    parameter CELL_W = 8,   // log2(cells)
    parameter WAY_W  = 2,   // log2(ways per set), below CELL_W
    parameter OWN_W  = 8    // owner tag width, QPN_W - (CELL_W - WAY_W)
) (
    // Clock and reset
    input  wire              clk,
    input  wire              rst,
    // Record writes: the fields copied here
    input  wire              wr_en,
    input  wire [CELL_W-1:0] wr_cell,
    input  wire              wr_valid,
    input  wire              wr_used,
    input  wire              wr_held,
    input  wire [ OWN_W-1:0] wr_owner,
    // Takeover decided (with the record write of the taken cell): its set's rotating way steps
    input  wire              step,
    // Lookup
    input  wire [ QPN_W-1:0] lk_qpn,
    output wire [CELL_W-1:0] lk_cell
);

    localparam SET_W = CELL_W - WAY_W;
    localparam CELLS = 1 << CELL_W;
    localparam WAYS = 1 << WAY_W;
    localparam SETS = 1 << SET_W;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (WAY_W < 0 || WAY_W >= CELL_W || OWN_W != QPN_W - SET_W) begin : g_bad_ways
            omr_param_error_desc_ways_ways u_error ();
        end
    endgenerate

    generate
        if (WAY_W == 0) begin : g_direct
            assign lk_cell = lk_qpn[CELL_W-1:0];
            wire unused_ok = &{1'b0, clk, rst, wr_en, wr_cell, wr_valid, wr_used, wr_held,
                wr_owner, step, lk_qpn};
        end else begin : g_assoc
            // Copies of the records' fields (control: reset with the record RAM's clear)
            reg  [CELLS-1:0] valid_reg;
            reg  [CELLS-1:0] used_reg;
            reg  [CELLS-1:0] held_reg;
            reg  [OWN_W-1:0] owner_reg                   [0:CELLS-1];
            reg  [WAY_W-1:0] rot_reg                     [ 0:SETS-1];

            wire [SET_W-1:0] set = lk_qpn[SET_W-1:0];
            wire [OWN_W-1:0] own = lk_qpn[QPN_W-1:SET_W];
            wire [ WAYS-1:0] hit;
            wire [ WAYS-1:0] free;
            wire [ WAYS-1:0] elig;

            always @(posedge clk) begin
                if (rst) begin
                    valid_reg <= {CELLS{1'b0}};
                    used_reg  <= {CELLS{1'b0}};
                    held_reg  <= {CELLS{1'b0}};
                end else if (wr_en) begin
                    valid_reg[wr_cell] <= wr_valid;
                    used_reg[wr_cell]  <= wr_used;
                    held_reg[wr_cell]  <= wr_held;
                end
            end

            always @(posedge clk) begin
                if (wr_en) begin
                    owner_reg[wr_cell] <= wr_owner;
                end
            end

            genvar r;
            for (r = 0; r < SETS; r = r + 1) begin : g_rot
                localparam [SET_W-1:0] RI = r;
                always @(posedge clk) begin
                    if (rst) begin
                        rot_reg[r] <= {WAY_W{1'b0}};
                    end else if (step && wr_en && (wr_cell[CELL_W-1:WAY_W] == RI)) begin
                        rot_reg[r] <= rot_reg[r] + 1'b1;
                    end
                end
            end

            wire [WAY_W-1:0] rot = rot_reg[set];

            genvar w;
            for (w = 0; w < WAYS; w = w + 1) begin : g_way
                localparam [WAY_W-1:0] WI = w;
                wire [CELL_W-1:0] c = {set, WI};
                assign hit[w]  = valid_reg[c] && (owner_reg[c] == own);
                // an invalid cell is free unless a request is held in it (a QP notice ended
                // its window while the request waited; it is answered at its replay)
                assign free[w] = !valid_reg[c] && !held_reg[c];
                assign elig[w] = used_reg[c] && !held_reg[c];
            end

            // Lowest set bit of each candidate mask
            reg     [WAY_W-1:0] hit_way;
            reg     [WAY_W-1:0] free_way;
            reg     [WAY_W-1:0] elig_way;
            integer             k;

            always @* begin
                hit_way  = {WAY_W{1'b0}};
                free_way = {WAY_W{1'b0}};
                elig_way = {WAY_W{1'b0}};
                for (k = WAYS - 1; k >= 0; k = k - 1) begin
                    if (hit[k]) begin
                        hit_way = k[WAY_W-1:0];
                    end
                    if (free[k]) begin
                        free_way = k[WAY_W-1:0];
                    end
                    if (elig[k]) begin
                        elig_way = k[WAY_W-1:0];
                    end
                end
            end

            wire [WAY_W-1:0] way = (|hit) ? hit_way : ((|free) ? free_way : (elig[rot] ? rot : (
                (|elig) ? elig_way : rot)));

            assign lk_cell = {set, way};
        end
    endgenerate

endmodule

`default_nettype wire
