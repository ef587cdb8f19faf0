// omr_counters: event counter bank: NUM_COUNTERS counters of CNT_W bits, each counting the
// single-cycle pulses of one of NUM_EVENTS event inputs chosen by its select register (CNT_SEL),
// with an atomic snapshot-and-clear (CNT_CTRL.snapshot) into shadows read as lo/hi words.
// Counting: each event input has a TOT_W-bit running total in flops (one pulse per event and
// cycle; counters selecting the same event each count it). The counters, their shadows and the
// total each counter last took ("last") live in one omr_ram_1r1w row per counter ({last, half 1,
// half 0}; bank_reg names the counting half). A sweep visits one row per cycle in order: read,
// then one cycle later count += total[select] - last, last = total[select], written back. A row
// is revisited 64 or more cycles later, so no forwarding is needed.
// CNT_SEL write: held (wr_hold) until the sweep visits that counter; the visit then counts the old
// event up to the write and takes the new event's total as its base.
// Snapshot (the cycle after the performed CNT_CTRL write): the totals are copied (snap_tot), the
// halves swap and every row is marked stale; the sweep folds snap_tot[select] - last into each
// shadow and restarts its count. CNT_CTRL and CNT_SEL writes wait while rows are stale, and so
// does a shadow read of a stale row (rd_hold, at most one sweep round). After reset every row is
// stale with a zero base. Register reads: rd_data one cycle after the performed rd_en; a shadow
// read takes the RAM read port and the sweep waits (the AXI4-Lite front end performs at most one
// read in three cycles: a round is at most 97 cycles, below the 2^TOT_W - 1 events a total spans).
`default_nettype none
`include "omr_defs.vh"

module omr_counters #(
    parameter NUM_COUNTERS = 64,
    parameter NUM_EVENTS   = `OMR_NUM_EVENTS,
    parameter CNT_W        = 48
) (
    // Clock and reset
    input  wire                        clk,
    input  wire                        rst,
    // Event pulses of every unit
    input  wire [      NUM_EVENTS-1:0] events,
    // Register access (offsets 0x800 to 0xBFC); wr_en and rd_en are performed accesses, wr_hold
    // and rd_hold ask the register file to hold the presented write (wr_addr, wr_data, wr_be) or
    // read (rd_addr)
    input  wire                        wr_en,
    input  wire [                11:0] wr_addr,
    input  wire [`OMR_AXIL_DATA_W-1:0] wr_data,
    input  wire [`OMR_AXIL_DATA_W-1:0] wr_be,
    output wire                        wr_hold,
    input  wire                        rd_en,
    input  wire [                11:0] rd_addr,
    output wire                        rd_hold,
    output wire [`OMR_AXIL_DATA_W-1:0] rd_data,
    // Event: a snapshot was taken
    output wire                        evt_snapshot
);

    localparam SEL_W = $clog2(NUM_EVENTS);
    localparam IDX_W = $clog2(NUM_COUNTERS);
    localparam TOT_W = 8;
    localparam ROW_W = 2 * CNT_W + TOT_W;
    localparam [11:0] A_CNT_SEL = 12'h800;  // NUM_COUNTERS registers, stride 4
    localparam [11:0] A_CNT_CTRL = 12'h900;
    localparam [11:0] A_CNT_SHADOW = 12'hA00;  // NUM_COUNTERS lo/hi pairs, stride 8
    localparam integer LAST_IDX_I = NUM_COUNTERS - 1;
    localparam [IDX_W-1:0] LAST_IDX = LAST_IDX_I[IDX_W-1:0];

    // ---------------------------------------------------------------------------------------------
    // Parameter checks: the register map has room for 64 counters of up to 64 bits; a sweep round
    // (at most 1.5 x NUM_COUNTERS + 1 cycles) spans fewer events than a total can tell apart
    // ---------------------------------------------------------------------------------------------
    generate
        if ((NUM_COUNTERS < 2) || (NUM_COUNTERS > 64) ||
            (NUM_COUNTERS != (1 << IDX_W))) begin : g_bad_num_counters
            omr_param_error_counters_num_counters u_error ();
        end
        if ((NUM_EVENTS < 2) || (NUM_EVENTS > 128) ||
            (NUM_EVENTS != (1 << SEL_W))) begin : g_bad_num_events
            omr_param_error_counters_num_events u_error ();
        end
        if ((CNT_W < 33) || (CNT_W > 64)) begin : g_bad_cnt_w
            omr_param_error_counters_cnt_w u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Event totals and their snapshot copy
    // ---------------------------------------------------------------------------------------------
    reg  [      NUM_EVENTS-1:0] events_reg;
    reg                         snapshot_reg;
    wire [NUM_EVENTS*TOT_W-1:0] tot_all;
    wire [NUM_EVENTS*TOT_W-1:0] snap_all;

    always @(posedge clk) begin
        if (rst) begin
            events_reg <= {NUM_EVENTS{1'b0}};
        end else begin
            events_reg <= events;
        end
    end

    genvar e;
    generate
        for (e = 0; e < NUM_EVENTS; e = e + 1) begin : g_event
            reg [TOT_W-1:0] tot_reg;
            reg [TOT_W-1:0] snap_reg;

            always @(posedge clk) begin
                if (rst) begin
                    tot_reg  <= {TOT_W{1'b0}};
                    snap_reg <= {TOT_W{1'b0}};
                end else begin
                    tot_reg <= tot_reg + {{(TOT_W - 1) {1'b0}}, events_reg[e]};
                    if (snapshot_reg) begin
                        snap_reg <= tot_reg;
                    end
                end
            end

            assign tot_all[e*TOT_W+:TOT_W]  = tot_reg;
            assign snap_all[e*TOT_W+:TOT_W] = snap_reg;
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Sweep issue: one row per cycle unless a shadow read takes the RAM read port or a snapshot
    // is being taken
    // ---------------------------------------------------------------------------------------------
    wire             rd_shadow = rd_en && (rd_addr[11:9] == A_CNT_SHADOW[11:9]);
    wire [IDX_W-1:0] rd_shadow_idx = rd_addr[IDX_W+2:3];
    wire             sw_issue = !rd_shadow && !snapshot_reg;
    reg  [IDX_W-1:0] sw_ptr_reg;

    always @(posedge clk) begin
        if (rst) begin
            sw_ptr_reg <= {IDX_W{1'b0}};
        end else if (sw_issue) begin
            sw_ptr_reg <= (sw_ptr_reg == LAST_IDX) ? {IDX_W{1'b0}} : sw_ptr_reg + 1'b1;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Writes: a select write is performed in its counter's sweep cycle, a snapshot when no row is
    // stale; both wait while rows are stale (so a transfer never meets a select change)
    // ---------------------------------------------------------------------------------------------
    reg  [NUM_COUNTERS-1:0] stale_reg;  // row i still needs the snapshot or reset transfer
    reg  [NUM_COUNTERS-1:0] stale_next;
    reg                     init_reg;  // rows not yet swept since reset have a zero base
    wire                    any_stale = (stale_reg != {NUM_COUNTERS{1'b0}});
    wire                    busy = snapshot_reg || any_stale;
    wire                    sel_write = (wr_addr[11:8] == A_CNT_SEL[11:8]);
    wire                    snap_write = (wr_addr == A_CNT_CTRL) && wr_data[0] && wr_be[0];
    wire [       IDX_W-1:0] wr_idx = wr_addr[IDX_W+1:2];
    wire                    sel_slot = sw_issue && (sw_ptr_reg == wr_idx);
    wire                    we_sel = wr_en && sel_write;
    wire                    we_snap = wr_en && snap_write;

    assign wr_hold = (snap_write && busy) || (sel_write && (busy || !sel_slot));

    always @(posedge clk) begin
        if (rst) begin
            snapshot_reg <= 1'b0;
        end else begin
            snapshot_reg <= we_snap;
        end
    end

    assign evt_snapshot = snapshot_reg;

    // ---------------------------------------------------------------------------------------------
    // Select registers
    // ---------------------------------------------------------------------------------------------
    wire [NUM_COUNTERS*SEL_W-1:0] sel_all;
    wire [SEL_W-1:0] sw_sel = sel_all[sw_ptr_reg*SEL_W+:SEL_W];
    wire [           SEL_W-1:0] wr_sel = (sw_sel & ~wr_be[SEL_W-1:0]) |
        (wr_data[SEL_W-1:0] & wr_be[SEL_W-1:0]);

    genvar i;
    generate
        for (i = 0; i < NUM_COUNTERS; i = i + 1) begin : g_counter
            reg [SEL_W-1:0] sel_reg;

            // The write is performed only in the counter's sweep cycle, so wr_sel is its value
            always @(posedge clk) begin
                if (rst) begin
                    sel_reg <= {SEL_W{1'b0}};
                end else if (we_sel && (wr_idx == i)) begin
                    sel_reg <= wr_sel;
                end
            end

            assign sel_all[i*SEL_W+:SEL_W] = sel_reg;
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Sweep write stage (one cycle after the read)
    // ---------------------------------------------------------------------------------------------
    reg              wb_valid_reg;
    reg  [IDX_W-1:0] wb_idx_reg;
    reg              wb_stale_reg;
    reg              wb_init_reg;
    reg              wb_sel_change_reg;
    reg  [SEL_W-1:0] wb_sel_old_reg;
    reg  [SEL_W-1:0] wb_sel_new_reg;
    reg              bank_reg;
    wire [ROW_W-1:0] ram_rd_data;
    wire [CNT_W-1:0] ram_half0 = ram_rd_data[0+:CNT_W];
    wire [CNT_W-1:0] ram_half1 = ram_rd_data[CNT_W+:CNT_W];
    wire [TOT_W-1:0] ram_last = ram_rd_data[2*CNT_W+:TOT_W];

    always @(posedge clk) begin
        if (rst) begin
            wb_valid_reg <= 1'b0;
        end else begin
            wb_valid_reg <= sw_issue;
        end
    end

    always @(posedge clk) begin
        if (sw_issue) begin
            wb_idx_reg        <= sw_ptr_reg;
            wb_stale_reg      <= stale_reg[sw_ptr_reg];
            wb_init_reg       <= init_reg;
            wb_sel_change_reg <= we_sel;
            wb_sel_old_reg    <= sw_sel;
            wb_sel_new_reg    <= wr_sel;
        end
    end

    // Totals seen by the visit: the live ones, or for a stale row the snapshot copy. The bank does
    // not change between a sweep read and its write (no sweep read in a snapshot cycle).
    wire [ TOT_W-1:0] wb_tot_old = wb_stale_reg ? snap_all[wb_sel_old_reg*TOT_W+:TOT_W] :
        tot_all[wb_sel_old_reg*TOT_W+:TOT_W];
    wire [TOT_W-1:0] wb_tot_new = tot_all[wb_sel_new_reg*TOT_W+:TOT_W];
    wire [TOT_W-1:0] wb_delta = wb_tot_old - ram_last;
    wire [CNT_W-1:0] wb_count = bank_reg ? ram_half1 : ram_half0;
    wire [CNT_W-1:0] wb_shadow = bank_reg ? ram_half0 : ram_half1;
    // Stale row: shadow = old count + events up to the snapshot, count restarts at 0; otherwise
    // count += events since the last visit, shadow kept. After reset both start at 0.
    wire [CNT_W-1:0] wb_base = wb_stale_reg ? wb_shadow : wb_count;
    wire [CNT_W-1:0] wb_sum = wb_base + {{(CNT_W - TOT_W) {1'b0}}, wb_delta};
    wire [CNT_W-1:0] wb_new_count = wb_stale_reg ? {CNT_W{1'b0}} : wb_sum;
    wire [ CNT_W-1:0] wb_new_shadow = wb_stale_reg ? (wb_init_reg ? {CNT_W{1'b0}} : wb_sum) :
        wb_shadow;
    wire [TOT_W-1:0] wb_new_last = wb_sel_change_reg ? wb_tot_new : wb_tot_old;
    wire [ ROW_W-1:0] wb_row = bank_reg ? {wb_new_last, wb_new_count, wb_new_shadow} :
        {wb_new_last, wb_new_shadow, wb_new_count};

    omr_ram_1r1w #(
        .WIDTH(ROW_W),
        .DEPTH(NUM_COUNTERS)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wb_valid_reg),
        .wr_addr(wb_idx_reg),
        .wr_data(wb_row),
        .rd_en  (sw_issue || rd_shadow),
        .rd_addr(rd_shadow ? rd_shadow_idx : sw_ptr_reg),
        .rd_data(ram_rd_data)
    );

    // ---------------------------------------------------------------------------------------------
    // Stale bits, banks, reset sweep
    // ---------------------------------------------------------------------------------------------
    always @* begin
        stale_next = stale_reg;
        if (snapshot_reg) begin
            stale_next = {NUM_COUNTERS{1'b1}};
        end else if (wb_valid_reg && wb_stale_reg) begin
            stale_next[wb_idx_reg] = 1'b0;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            stale_reg <= {NUM_COUNTERS{1'b1}};
            bank_reg  <= 1'b0;
            init_reg  <= 1'b1;
        end else begin
            stale_reg <= stale_next;
            if (snapshot_reg) begin
                bank_reg <= !bank_reg;
            end
            if (!any_stale) begin
                init_reg <= 1'b0;
            end
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Register reads: selects registered; a shadow from the RAM word of the read, once its row is
    // not stale (a row's stale bit clears with its transfer write, so the read that follows sees
    // the new word)
    // ---------------------------------------------------------------------------------------------
    wire [IDX_W-1:0] rd_sel_idx = rd_addr[IDX_W+1:2];
    reg  [     31:0] rd_sel_reg;
    reg              rd_is_shadow_reg;
    reg              rd_hi_reg;
    reg              rd_bank_reg;

    assign rd_hold = (rd_addr[11:9] == A_CNT_SHADOW[11:9]) && stale_reg[rd_shadow_idx];

    always @(posedge clk) begin
        if (rd_en) begin
            rd_sel_reg <= 32'd0;
            if (rd_addr[11:8] == A_CNT_SEL[11:8]) begin
                rd_sel_reg <= {{(32 - SEL_W) {1'b0}}, sel_all[rd_sel_idx*SEL_W+:SEL_W]};
            end
            rd_is_shadow_reg <= rd_shadow;
            rd_hi_reg        <= rd_addr[2];
            rd_bank_reg      <= bank_reg;
        end
    end

    wire [CNT_W-1:0] rd_value = rd_bank_reg ? ram_half0 : ram_half1;
    wire [     63:0] rd_value64 = {{(64 - CNT_W) {1'b0}}, rd_value};

    assign rd_data = rd_is_shadow_reg ? (rd_hi_reg ? rd_value64[63:32] : rd_value64[31:0]) :
        rd_sel_reg;

    // Offsets are word aligned; wr_data and wr_be bits above the select field carry nothing
    wire unused_access = ^{rd_addr[1:0], wr_data[31:SEL_W], wr_be[31:SEL_W]};

endmodule

`default_nettype wire
