// omr_sched_turn_table: the doorbell scheduler's table of QPs in their turn (handed out, turn
// done not yet processed), ENTRIES entries in flops, each a QPN with two flags: a doorbell came
// during the turn (db, with the producer index of the latest such doorbell), a wake came during
// the turn (woken). No state per QPN: a QP's entry is found by comparing its QPN with every
// valid entry (match, combinational).
// Update (one cycle, registered): alloc writes a new entry {qpn, db 0, woken 0} into the lowest
// free entry (alloc_onehot names it in the same cycle; the caller reserves room before it
// allocates, so alloc never finds the table full); free clears the entries of free_onehot;
// set_db (with set_db_pi) and set_woken set a flag of the entries of sel_onehot. A freed entry
// can be allocated again in the next cycle.
// Latency: an update in cycle t is seen by match, flags and used in cycle t+1.
`default_nettype none

module omr_sched_turn_table #(
    parameter ENTRIES = 32,  // QPs in their turn at most, 2 to 64
    parameter QPN_W   = 14,  // QPN width, 1 to 16
    parameter PI_W    = 16   // producer index width
) (
    // Clock and reset
    input  wire                         clk,
    input  wire                         rst,
    // Lookup: entries holding match_qpn
    input  wire [            QPN_W-1:0] match_qpn,
    output wire [          ENTRIES-1:0] match_onehot,
    // Flags of the selected entry (one-hot or none)
    input  wire [          ENTRIES-1:0] sel_onehot,
    output wire                         sel_db,
    output wire                         sel_woken,
    output wire [             PI_W-1:0] sel_db_pi,
    // Updates
    input  wire                         alloc,
    input  wire [            QPN_W-1:0] alloc_qpn,
    output wire [          ENTRIES-1:0] alloc_onehot,
    input  wire [          ENTRIES-1:0] free_onehot,
    input  wire                         set_db,
    input  wire [             PI_W-1:0] set_db_pi,
    input  wire                         set_woken,
    // Entries in use
    output wire [$clog2(ENTRIES+1)-1:0] used
);

    localparam CNT_W = $clog2(ENTRIES + 1);

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (ENTRIES < 2 || ENTRIES > 64) begin : g_bad_entries
            omr_param_error_sched_turn_table_entries u_error ();
        end
        if (QPN_W < 1 || QPN_W > 16) begin : g_bad_qpn_w
            omr_param_error_sched_turn_table_qpn_w u_error ();
        end
    endgenerate

    reg  [        ENTRIES-1:0] valid_reg;
    reg  [        ENTRIES-1:0] db_reg;
    reg  [        ENTRIES-1:0] woken_reg;
    reg  [          QPN_W-1:0] qpn_reg    [0:ENTRIES-1];
    reg  [           PI_W-1:0] pi_reg     [0:ENTRIES-1];
    reg  [           PI_W-1:0] sel_pi;
    reg  [          CNT_W-1:0] used_reg;

    wire                       free_valid;
    wire [        ENTRIES-1:0] free_first;
    wire [$clog2(ENTRIES)-1:0] free_idx;

    omr_prio_enc #(
        .N        (ENTRIES),
        .MSB_FIRST(0)
    ) u_free_enc (
        .in        (~valid_reg),
        .out_valid (free_valid),
        .out_idx   (free_idx),
        .out_onehot(free_first)
    );

    assign alloc_onehot = alloc ? free_first : {ENTRIES{1'b0}};
    assign sel_db       = |(sel_onehot & db_reg);
    assign sel_woken    = |(sel_onehot & woken_reg);
    assign used         = used_reg;
    assign sel_db_pi    = sel_pi;

    // Producer index of the selected entry (AND-OR over the one-hot select)
    integer k;
    always @* begin
        sel_pi = {PI_W{1'b0}};
        for (k = 0; k < ENTRIES; k = k + 1) begin
            sel_pi = sel_pi | (pi_reg[k] & {PI_W{sel_onehot[k]}});
        end
    end

    genvar e;
    generate
        for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
            assign match_onehot[e] = valid_reg[e] && (qpn_reg[e] == match_qpn);

            always @(posedge clk) begin
                if (rst) begin
                    valid_reg[e] <= 1'b0;
                    db_reg[e]    <= 1'b0;
                    woken_reg[e] <= 1'b0;
                end else if (alloc_onehot[e]) begin
                    valid_reg[e] <= 1'b1;
                    db_reg[e]    <= 1'b0;
                    woken_reg[e] <= 1'b0;
                end else if (free_onehot[e]) begin
                    valid_reg[e] <= 1'b0;
                end else if (sel_onehot[e]) begin
                    db_reg[e]    <= db_reg[e] || set_db;
                    woken_reg[e] <= woken_reg[e] || set_woken;
                end
            end

            always @(posedge clk) begin
                if (alloc_onehot[e]) begin
                    qpn_reg[e] <= alloc_qpn;
                end
            end

            always @(posedge clk) begin
                if (sel_onehot[e] && set_db && !alloc_onehot[e]) begin
                    pi_reg[e] <= set_db_pi;
                end
            end
        end
    endgenerate

    // Entries in use: at most one allocation and one free per cycle
    wire alloc_any = alloc && free_valid;
    wire free_any = |(free_onehot & valid_reg);

    // free_idx: the one-hot form is used
    wire unused_ok = &{1'b0, free_idx};

    always @(posedge clk) begin
        if (rst) begin
            used_reg <= {CNT_W{1'b0}};
        end else if (alloc_any != free_any) begin
            used_reg <= alloc_any ? (used_reg + 1'b1) : (used_reg - 1'b1);
        end
    end

endmodule

`default_nettype wire
