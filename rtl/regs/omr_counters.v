// omr_counters: event counter bank: NUM_COUNTERS counters of CNT_W bits, each counting the
// single-cycle pulses of one of NUM_EVENTS event inputs chosen by its select register (CNT_SEL),
// with an atomic snapshot-and-clear (CNT_CTRL.snapshot) into shadows read as lo/hi words.
// Counting: events registered, each counter's selected event registered (one pulse per counter
// and cycle at most; counters selecting the same event each count it), then added to a PEND_W-bit
// pending count in flops. The counters and shadows live in one omr_ram_1r1w row per counter
// ({half 1, half 0}; bank_reg names the counting half, the other is the shadow). A sweep visits
// one row per cycle in order (read, then add its pending count and write one cycle later); a
// row is revisited 64 or more cycles later, so no forwarding is needed.
// Snapshot (the cycle after the performed CNT_CTRL write): every pending count plus its pulse of
// that cycle moves to a second pending count (psnap), the halves swap and every row is marked
// stale; the sweep then folds psnap into the shadow half and restarts the counting half from the
// pending count. Reads of a stale row add psnap, so a read sees the snapshot from the next cycle.
// A snapshot write while rows are stale (at most about 100 cycles) is held (wr_hold). After reset
// every row is stale with a zero base, so counters and shadows read 0.
// Register reads: rd_data one cycle after rd_en (selects registered, shadows from the RAM). A
// shadow read takes the RAM read port for its cycle and the sweep waits (the AXI4-Lite front end
// issues at most one read in three cycles, so a sweep round is at most 96 + 1 cycles and a
// pending count never exceeds 97 < 2^PEND_W).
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
    // Register access (offsets 0x800 to 0xBFC); wr_en is the performed write, wr_hold asks the
    // register file to hold the presented write (addressed by wr_addr, wr_data, wr_be)
    input  wire                        wr_en,
    input  wire [                11:0] wr_addr,
    input  wire [`OMR_AXIL_DATA_W-1:0] wr_data,
    input  wire [`OMR_AXIL_DATA_W-1:0] wr_be,
    output wire                        wr_hold,
    input  wire                        rd_en,
    input  wire [                11:0] rd_addr,
    output wire [`OMR_AXIL_DATA_W-1:0] rd_data,
    // Event: a snapshot was taken
    output wire                        evt_snapshot
);

    localparam SEL_W = $clog2(NUM_EVENTS);
    localparam IDX_W = $clog2(NUM_COUNTERS);
    localparam PEND_W = 8;
    localparam ROW_W = 2 * CNT_W;
    localparam [11:0] A_CNT_SEL = 12'h800;  // NUM_COUNTERS registers, stride 4
    localparam [11:0] A_CNT_CTRL = 12'h900;
    localparam [11:0] A_CNT_SHADOW = 12'hA00;  // NUM_COUNTERS lo/hi pairs, stride 8
    localparam [IDX_W-1:0] LAST_IDX = NUM_COUNTERS - 1;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks: the register map has room for 64 counters of up to 64 bits; a sweep round
    // of at most 1.5 x NUM_COUNTERS + 1 cycles fits a pending count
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
    // Event input register, snapshot pulse, hold
    // ---------------------------------------------------------------------------------------------
    reg  [  NUM_EVENTS-1:0] events_reg;
    reg                     snapshot_reg;
    reg                     init_reg;  // rows not yet swept since reset have a zero base
    wire [NUM_COUNTERS-1:0] stale_reg;  // row i still needs the snapshot or reset sweep
    wire                    we_sel = wr_en && (wr_addr[11:8] == A_CNT_SEL[11:8]);
    wire                    snap_write = (wr_addr == A_CNT_CTRL) && wr_data[0] && wr_be[0];
    wire                    we_snap = wr_en && snap_write;
    wire [       IDX_W-1:0] we_idx = wr_addr[IDX_W+1:2];

    always @(posedge clk) begin
        if (rst) begin
            events_reg   <= {NUM_EVENTS{1'b0}};
            snapshot_reg <= 1'b0;
        end else begin
            events_reg   <= events;
            snapshot_reg <= we_snap;
        end
    end

    assign evt_snapshot = snapshot_reg;
    // A snapshot waits until the previous one (or the reset sweep) has reached every row
    assign wr_hold      = snap_write && (snapshot_reg || (stale_reg != {NUM_COUNTERS{1'b0}}));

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
    // Per counter: select, selected pulse, pending counts, stale bit
    // ---------------------------------------------------------------------------------------------
    wire [ NUM_COUNTERS*SEL_W-1:0] sel_all;
    wire [NUM_COUNTERS*PEND_W-1:0] pend_all;
    wire [NUM_COUNTERS*PEND_W-1:0] psnap_all;
    reg                            wb_valid_reg;  // a sweep write this cycle
    reg                            wb_stale_reg;
    reg  [              IDX_W-1:0] wb_idx_reg;

    genvar i;
    generate
        for (i = 0; i < NUM_COUNTERS; i = i + 1) begin : g_counter
            reg  [ SEL_W-1:0] sel_reg;
            reg  [ SEL_W-1:0] sel_next;
            reg               hit_reg;
            reg  [PEND_W-1:0] pend_reg;
            reg  [PEND_W-1:0] pend_next;
            reg  [PEND_W-1:0] psnap_reg;
            reg               stale_bit_reg;
            wire              swept = sw_issue && (sw_ptr_reg == i);
            wire [PEND_W-1:0] pend_inc = pend_reg + {{(PEND_W - 1) {1'b0}}, hit_reg};
            wire [PEND_W-1:0] hit_w = {{(PEND_W - 1) {1'b0}}, hit_reg};

            always @* begin
                sel_next = sel_reg;
                if (we_sel && (we_idx == i)) begin
                    sel_next = (sel_reg & ~wr_be[SEL_W-1:0]) |
                        (wr_data[SEL_W-1:0] & wr_be[SEL_W-1:0]);
                end
            end

            // A swept row hands its pending count to the sweep and keeps only this cycle's pulse;
            // a snapshot (never in a sweep cycle) moves the pending count to psnap
            always @* begin
                pend_next = pend_inc;
                if (snapshot_reg) begin
                    pend_next = {PEND_W{1'b0}};
                end else if (swept) begin
                    pend_next = hit_w;
                end
            end

            always @(posedge clk) begin
                if (rst) begin
                    sel_reg       <= {SEL_W{1'b0}};
                    hit_reg       <= 1'b0;
                    pend_reg      <= {PEND_W{1'b0}};
                    psnap_reg     <= {PEND_W{1'b0}};
                    stale_bit_reg <= 1'b1;
                end else begin
                    sel_reg  <= sel_next;
                    hit_reg  <= events_reg[sel_reg];
                    pend_reg <= pend_next;
                    if (snapshot_reg) begin
                        psnap_reg     <= pend_inc;
                        stale_bit_reg <= 1'b1;
                    end else if (wb_valid_reg && wb_stale_reg && (wb_idx_reg == i)) begin
                        stale_bit_reg <= 1'b0;
                    end
                end
            end

            assign stale_reg[i]                = stale_bit_reg;
            assign sel_all[i*SEL_W+:SEL_W]     = sel_reg;
            assign pend_all[i*PEND_W+:PEND_W]  = pend_reg;
            assign psnap_all[i*PEND_W+:PEND_W] = psnap_reg;
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Banks: the halves swap at a snapshot; the reset sweep ends when no row is stale
    // ---------------------------------------------------------------------------------------------
    reg bank_reg;

    always @(posedge clk) begin
        if (rst) begin
            bank_reg <= 1'b0;
            init_reg <= 1'b1;
        end else begin
            if (snapshot_reg) begin
                bank_reg <= !bank_reg;
            end
            if (stale_reg == {NUM_COUNTERS{1'b0}}) begin
                init_reg <= 1'b0;
            end
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Counter RAM and the sweep's write stage
    // ---------------------------------------------------------------------------------------------
    reg  [PEND_W-1:0] wb_pend_reg;
    reg  [PEND_W-1:0] wb_psnap_reg;
    reg               wb_init_reg;
    wire [ ROW_W-1:0] ram_rd_data;
    wire [ CNT_W-1:0] ram_half0 = ram_rd_data[0+:CNT_W];
    wire [ CNT_W-1:0] ram_half1 = ram_rd_data[CNT_W+:CNT_W];

    always @(posedge clk) begin
        if (rst) begin
            wb_valid_reg <= 1'b0;
        end else begin
            wb_valid_reg <= sw_issue;
        end
    end

    always @(posedge clk) begin
        if (sw_issue) begin
            wb_idx_reg   <= sw_ptr_reg;
            wb_pend_reg  <= pend_all[sw_ptr_reg*PEND_W+:PEND_W];
            wb_psnap_reg <= psnap_all[sw_ptr_reg*PEND_W+:PEND_W];
            wb_stale_reg <= stale_reg[sw_ptr_reg];
            wb_init_reg  <= init_reg;
        end
    end

    // The bank does not change between a sweep read and its write (no sweep read in a snapshot
    // cycle). A stale row: shadow = old count (zero base after reset) + psnap, count = pending;
    // otherwise count += pending, shadow kept.
    wire [CNT_W-1:0] wb_count = bank_reg ? ram_half1 : ram_half0;
    wire [CNT_W-1:0] wb_shadow = bank_reg ? ram_half0 : ram_half1;
    wire [CNT_W-1:0] wb_base = wb_stale_reg ? (wb_init_reg ? {CNT_W{1'b0}} : wb_shadow) : wb_count;
    wire [PEND_W-1:0] wb_add = wb_stale_reg ? wb_psnap_reg : wb_pend_reg;
    wire [CNT_W-1:0] wb_sum = wb_base + {{(CNT_W - PEND_W) {1'b0}}, wb_add};
    wire [CNT_W-1:0] wb_new_count = wb_stale_reg ? {{(CNT_W - PEND_W) {1'b0}}, wb_pend_reg} :
        wb_sum;
    wire [CNT_W-1:0] wb_new_shadow = wb_stale_reg ? wb_sum : wb_shadow;
    wire [ROW_W-1:0] wb_row = bank_reg ? {wb_new_count, wb_new_shadow} :
        {wb_new_shadow, wb_new_count};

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
    // Register reads: selects registered; a shadow from the RAM word of the read, plus psnap while
    // its row is stale (the RAM returns the word before a same-cycle write, and the stale bit is
    // cleared with that write, so the two agree)
    // ---------------------------------------------------------------------------------------------
    wire [ IDX_W-1:0] rd_sel_idx = rd_addr[IDX_W+1:2];
    reg  [      31:0] rd_sel_reg;
    reg               rd_is_shadow_reg;
    reg               rd_hi_reg;
    reg               rd_stale_reg;
    reg               rd_init_reg;
    reg               rd_bank_reg;
    reg  [PEND_W-1:0] rd_psnap_reg;

    always @(posedge clk) begin
        if (rd_en) begin
            rd_sel_reg <= 32'd0;
            if (rd_addr[11:8] == A_CNT_SEL[11:8]) begin
                rd_sel_reg <= {{(32 - SEL_W) {1'b0}}, sel_all[rd_sel_idx*SEL_W+:SEL_W]};
            end
            rd_is_shadow_reg <= rd_shadow;
            rd_hi_reg        <= rd_addr[2];
            rd_stale_reg     <= stale_reg[rd_shadow_idx];
            rd_init_reg      <= init_reg;
            rd_bank_reg      <= bank_reg;
            rd_psnap_reg     <= psnap_all[rd_shadow_idx*PEND_W+:PEND_W];
        end
    end

    wire [ CNT_W-1:0] rd_half = rd_bank_reg ? ram_half0 : ram_half1;
    wire [ CNT_W-1:0] rd_base = (rd_stale_reg && rd_init_reg) ? {CNT_W{1'b0}} : rd_half;
    wire [PEND_W-1:0] rd_add = rd_stale_reg ? rd_psnap_reg : {PEND_W{1'b0}};
    wire [ CNT_W-1:0] rd_value = rd_base + {{(CNT_W - PEND_W) {1'b0}}, rd_add};
    wire [      63:0] rd_value64 = {{(64 - CNT_W) {1'b0}}, rd_value};

    assign rd_data = rd_is_shadow_reg ? (rd_hi_reg ? rd_value64[63:32] : rd_value64[31:0]) :
        rd_sel_reg;

    // Offsets are word aligned; wr_data and wr_be bits above the select field carry nothing
    wire unused_access = ^{rd_addr[1:0], wr_data[31:SEL_W], wr_be[31:SEL_W]};

endmodule

`default_nettype wire
