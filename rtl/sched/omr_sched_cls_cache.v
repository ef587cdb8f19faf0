// omr_sched_cls_cache: the doorbell scheduler's class cache. ENTRIES entries, direct-mapped: QP
// q may be held only in entry q mod ENTRIES, tagged with q / ENTRIES; an entry is a valid bit,
// the tag and the service class, in one omr_ram_1r1w. Not per-QP state: the QPs of equal low
// bits share an entry, and a lost entry costs only a class lookup.
// Read (stage R): rd_en with rd_qpn reads the entry; in the next cycle (stage M) hit and
// hit_cls give the result, forwarded from the write port's writes in the read's cycle and in
// the result's cycle (the events in W and in M during the read), so a read sees every earlier
// event's write of its own QP. The forwarding compares registered QPNs only (none on rd_qpn).
// Write (stage W): wr_en with wr_fill 1 fills entry wr_qpn with wr_cls, with wr_fill 0 makes it
// invalid. Fill (lookup results): fill_en writes entry fill_qpn with fill_cls when wr_en is low
// (else skipped; not forwarded, it concerns a QUEUED QP whose events do not read the cache).
// Init: init_en writes entry init_idx invalid (the caller's reset walk covers every entry).
// Latency: read in cycle t, hit and hit_cls in t+1; a write in t is in the RAM from t+1.
`default_nettype none

`include "omr_defs.vh"

module omr_sched_cls_cache #(
    parameter ENTRIES = 256,  // entries, a power of two, 2 to 2^(QPN_W-1) (tag of 1 bit at least)
    parameter QPN_W   = 14    // QPN width, 2 to 16
) (
    // Clock
    input  wire                       clk,
    // Read (stage R) and its result (stage M, the next cycle)
    input  wire                       rd_en,
    input  wire [          QPN_W-1:0] rd_qpn,
    output wire                       hit,
    output wire [   `OMR_CLASS_W-1:0] hit_cls,
    // Write (stage W): fill or invalidate
    input  wire                       wr_en,
    input  wire [          QPN_W-1:0] wr_qpn,
    input  wire                       wr_fill,
    input  wire [   `OMR_CLASS_W-1:0] wr_cls,
    // Fill from a lookup result (only in a cycle without a write)
    input  wire                       fill_en,
    input  wire [          QPN_W-1:0] fill_qpn,
    input  wire [   `OMR_CLASS_W-1:0] fill_cls,
    // Reset walk: entry init_idx made invalid
    input  wire                       init_en,
    input  wire [$clog2(ENTRIES)-1:0] init_idx
);

    localparam IDX_W = $clog2(ENTRIES);
    localparam TAG_W = QPN_W - IDX_W;
    localparam CLS_W = `OMR_CLASS_W;
    // Entry fields: valid, tag, class (class in the low bits)
    localparam ENT_W = 1 + TAG_W + CLS_W;
    localparam ENT_VALID = ENT_W - 1;
    localparam ENT_TAG_LSB = CLS_W;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (ENTRIES < 2 || ENTRIES != (1 << IDX_W) || IDX_W > QPN_W - 1) begin : g_bad_entries
            omr_param_error_sched_cls_cache_entries u_error ();
        end
        if (QPN_W < 2 || QPN_W > 16) begin : g_bad_qpn_w
            omr_param_error_sched_cls_cache_qpn_w u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // The RAM's one write port: the reset walk, else stage W, else a lookup result's fill
    // ---------------------------------------------------------------------------------------------
    reg  [IDX_W-1:0] ram_wr_addr;
    reg  [ENT_W-1:0] ram_wr_data;
    wire             ram_wr_en = init_en || wr_en || fill_en;
    wire [ENT_W-1:0] wr_entry = {wr_fill, wr_qpn[QPN_W-1:IDX_W], wr_cls};

    always @* begin
        if (init_en) begin
            ram_wr_addr = init_idx;
            ram_wr_data = {ENT_W{1'b0}};
        end else if (wr_en) begin
            ram_wr_addr = wr_qpn[IDX_W-1:0];
            ram_wr_data = wr_entry;
        end else begin
            ram_wr_addr = fill_qpn[IDX_W-1:0];
            ram_wr_data = {1'b1, fill_qpn[QPN_W-1:IDX_W], fill_cls};
        end
    end

    wire [ENT_W-1:0] ram_rd_data;

    omr_ram_1r1w #(
        .WIDTH(ENT_W),
        .DEPTH(ENTRIES)
    ) u_ram (
        .clk    (clk),
        .wr_en  (ram_wr_en),
        .wr_addr(ram_wr_addr),
        .wr_data(ram_wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_qpn[IDX_W-1:0]),
        .rd_data(ram_rd_data)
    );

    // ---------------------------------------------------------------------------------------------
    // Forwarding. A write in the read's cycle is not in the read data (the RAM returns the old
    // word): it is kept in the last-write registers. A write in the result's cycle (the event
    // that was in stage M during the read) is on the write port. Only writes of the read's own
    // QP are forwarded (the newer first); a write of another QP to the same entry replaces that
    // QP's class, and the entry as read was right for the QP it names.
    // ---------------------------------------------------------------------------------------------
    reg [QPN_W-1:0] rd_qpn_reg;
    reg             last_wr_reg;
    reg [QPN_W-1:0] last_qpn_reg;
    reg [ENT_W-1:0] last_entry_reg;

    always @(posedge clk) begin
        if (rd_en) begin
            rd_qpn_reg <= rd_qpn;
        end
    end

    always @(posedge clk) begin
        last_wr_reg <= wr_en;
        if (wr_en) begin
            last_qpn_reg   <= wr_qpn;
            last_entry_reg <= wr_entry;
        end
    end

    wire             fwd_now = wr_en && (wr_qpn == rd_qpn_reg);
    wire             fwd_last = last_wr_reg && (last_qpn_reg == rd_qpn_reg);
    wire [ENT_W-1:0] cur_entry = fwd_now ? wr_entry : (fwd_last ? last_entry_reg : ram_rd_data);

    assign hit = cur_entry[ENT_VALID] &&
        (cur_entry[ENT_TAG_LSB+:TAG_W] == rd_qpn_reg[QPN_W-1:IDX_W]);
    assign hit_cls = cur_entry[CLS_W-1:0];

endmodule

`default_nettype wire
