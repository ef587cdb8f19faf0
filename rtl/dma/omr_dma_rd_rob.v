// omr_dma_rd_rob: read reorder buffer of the DMA engine. R beats (any ARID order, rready always
// high) are written at the line their burst reserved at issue: a slot table per ARID holds the
// next line of the burst. The buffer is omr_ram_1r1w of ROB_LINES x (DATA_W + 1) (data and error
// flag), split into one ring partition per client. A line-valid bit per line marks data present.
// Order records (one per request, written at its first burst's grant) share one order RAM, a ring
// of ORD_DEPTH records per client, which prefetches into a 2-entry head FIFO per client.
// Release: per client, the head record gives the request in issue order; the client's release
// pointer walks its ring and may step when its next line is valid and the client's 2-entry output
// FIFO has room (credits, counting the pop of the same cycle), so a slow client holds only its
// own partition. A round-robin arbiter picks one client step per cycle for the RAM read port.
// Then (P1) one shared realigner rotates the beat down by the request's start offset, merges it
// with the client's held beat into a packed beat and pushes the client's output FIFO.
// Latency: R beat to rd_data valid 4 cycles (R register, RAM write, release and RAM read, P1).
// Handshakes: rd_data valid/ready per client.
`default_nettype none
`include "omr_defs.vh"

module omr_dma_rd_rob #(
    parameter integer DATA_W = 512,
    parameter integer NUM_RD = 3,
    parameter integer MAX_RD_OUT = 64,
    parameter integer AXI_RID_W = 6,
    parameter integer ROB_LINES = 256,
    parameter integer LINE_W = 8,
    parameter integer ORD_DEPTH = 64,  // order records per client (power of two)
    parameter [NUM_RD*16-1:0] PART_BASE = 48'h0080_0040_0000,
    parameter [NUM_RD*16-1:0] PART_LINES = 48'h0080_0040_0040,
    // Clients whose requests start at a beat boundary (no realignment hold register)
    parameter [NUM_RD-1:0] RD_ALIGNED = {NUM_RD{1'b0}},
    // Derived, not to be overridden: order record width
    parameter integer ORD_W = `OMR_DMA_TAG_W + 2 * $clog2(
        DATA_W / 8
    ) + $clog2(
        4096 / (DATA_W / 8) + 2
    ) + 1
) (
    // Clock and reset
    input  wire                             clk,
    input  wire                             rst,
    // Burst records from the request side: ARID, client, first reserved line
    input  wire                             s_slot_valid,
    input  wire [            AXI_RID_W-1:0] s_slot_id,
    input  wire [       $clog2(NUM_RD)-1:0] s_slot_client,
    input  wire [               LINE_W-1:0] s_slot_line,
    // Order records, one per request, in each client's request order
    input  wire                             s_ord_valid,
    input  wire [       $clog2(NUM_RD)-1:0] s_ord_client,
    input  wire [                ORD_W-1:0] s_ord_data,
    // A client's order ring has a free entry (registered)
    output wire [               NUM_RD-1:0] m_ord_room,
    // Lines released, one pulse per line and client
    output wire [               NUM_RD-1:0] m_line_free,
    // ARID released after the last beat of its burst
    output wire                             m_id_free_valid,
    output wire [            AXI_RID_W-1:0] m_id_free_id,
    // AXI4 read data channel
    input  wire [            AXI_RID_W-1:0] m_axi_rid,
    input  wire [               DATA_W-1:0] m_axi_rdata,
    input  wire [                      1:0] m_axi_rresp,
    input  wire                             m_axi_rlast,
    input  wire                             m_axi_rvalid,
    output wire                             m_axi_rready,
    // Packed read data per client, client c at [c*W +: W]
    output wire [               NUM_RD-1:0] m_rd_data_valid,
    input  wire [               NUM_RD-1:0] m_rd_data_ready,
    output wire [        NUM_RD*DATA_W-1:0] m_rd_data_data,
    output wire [               NUM_RD-1:0] m_rd_data_last,
    output wire [NUM_RD*`OMR_DMA_TAG_W-1:0] m_rd_data_tag,
    output wire [               NUM_RD-1:0] m_rd_data_err,
    // Events: R beat, R beat with an error response
    output wire                             evt_r_beat,
    output wire                             evt_r_err
);

    localparam integer BB = DATA_W / 8;
    localparam integer LBB = $clog2(BB);
    localparam integer CLI_W = $clog2(NUM_RD);
    localparam integer NRAW_W = $clog2(4096 / BB + 2);
    localparam integer TAG_W = `OMR_DMA_TAG_W;
    localparam integer SLOTS_P = 1 << AXI_RID_W;
    // Two entries cover the 2-cycle loop from a release grant to the pop that returns its credit
    // (the credit is usable in the cycle of the pop)
    localparam integer OUT_DEPTH = 2;
    localparam integer OCNT_W = $clog2(OUT_DEPTH + 1);
    localparam [OCNT_W-1:0] OUT_FULL = OUT_DEPTH[OCNT_W-1:0];
    localparam integer OUT_W = DATA_W + 1 + TAG_W + 1;
    localparam integer OPTR_W = $clog2(ORD_DEPTH);
    localparam integer OCNT_RING_W = OPTR_W + 1;
    localparam [OCNT_RING_W-1:0] ORD_FULL = ORD_DEPTH[OCNT_RING_W-1:0];
    localparam integer HEAD_DEPTH = 2;
    // RAM policy: arrays above about 1 Kbit in macros
    localparam integer RAM_MACRO_MIN_BITS = 1024;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (MAX_RD_OUT > SLOTS_P || MAX_RD_OUT < 2) begin : g_bad_max_rd_out
            omr_param_error_dma_rd_rob_max_rd_out u_error ();
        end
        if ((1 << LINE_W) < ROB_LINES) begin : g_bad_line_w
            omr_param_error_dma_rd_rob_line_w u_error ();
        end
        if (ORD_W != TAG_W + 2 * LBB + NRAW_W + 1) begin : g_bad_ord_w
            omr_param_error_dma_rd_rob_ord_w u_error ();
        end
        if (ORD_DEPTH < 2 || (ORD_DEPTH & (ORD_DEPTH - 1)) != 0) begin : g_bad_ord_depth
            omr_param_error_dma_rd_rob_ord_depth u_error ();
        end
    endgenerate

    // Partition bounds per client, as vectors indexed by client
    wire [NUM_RD*LINE_W-1:0] part_first;
    wire [NUM_RD*LINE_W-1:0] part_last;

    genvar c;
    genvar s;
    generate
        for (c = 0; c < NUM_RD; c = c + 1) begin : g_part
            localparam [LINE_W:0] LAST_LINE =
                {1'b0, PART_BASE[c*16+:LINE_W]} + PART_LINES[c*16+:LINE_W+1] - 1'b1;
            assign part_first[c*LINE_W+:LINE_W] = PART_BASE[c*16+:LINE_W];
            assign part_last[c*LINE_W+:LINE_W]  = LAST_LINE[LINE_W-1:0];
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // R channel capture (R0): always ready; every beat is written where its burst reserved it
    // ---------------------------------------------------------------------------------------------
    reg                  r_valid_reg;
    reg  [AXI_RID_W-1:0] r_id_reg;
    reg  [   DATA_W-1:0] r_data_reg;
    reg                  r_err_reg;
    reg                  r_last_reg;

    wire                 rresp_lo_unused = m_axi_rresp[0];

    assign m_axi_rready = 1'b1;

    always @(posedge clk) begin
        if (rst) begin
            r_valid_reg <= 1'b0;
        end else begin
            r_valid_reg <= m_axi_rvalid;
        end
    end

    always @(posedge clk) begin
        if (m_axi_rvalid) begin
            r_id_reg   <= m_axi_rid;
            r_data_reg <= m_axi_rdata;
            r_err_reg  <= m_axi_rresp[1];  // SLVERR or DECERR; EXOKAY is not expected
            r_last_reg <= m_axi_rlast;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Slot table (R1): next line and client of each outstanding burst
    // ---------------------------------------------------------------------------------------------
    wire [SLOTS_P*LINE_W-1:0] slot_line;
    wire [ SLOTS_P*CLI_W-1:0] slot_client;

    wire [        LINE_W-1:0] r_line = slot_line[r_id_reg*LINE_W+:LINE_W];
    wire [         CLI_W-1:0] r_client = slot_client[r_id_reg*CLI_W+:CLI_W];
    wire [        LINE_W-1:0] r_part_first = part_first[r_client*LINE_W+:LINE_W];
    wire [        LINE_W-1:0] r_part_last = part_last[r_client*LINE_W+:LINE_W];
    wire [        LINE_W-1:0] r_line_next = (r_line == r_part_last) ? r_part_first : r_line + 1'b1;

    generate
        for (s = 0; s < SLOTS_P; s = s + 1) begin : g_slot
            if (s < MAX_RD_OUT) begin : g_used
                reg [LINE_W-1:0] line_reg;
                reg [ CLI_W-1:0] client_reg;

                // A slot is written at issue only while free: no R beat can hit it then
                always @(posedge clk) begin
                    if (s_slot_valid && (s_slot_id == s)) begin
                        line_reg   <= s_slot_line;
                        client_reg <= s_slot_client;
                    end else if (r_valid_reg && (r_id_reg == s)) begin
                        line_reg <= r_line_next;
                    end
                end

                assign slot_line[s*LINE_W+:LINE_W] = line_reg;
                assign slot_client[s*CLI_W+:CLI_W] = client_reg;
            end else begin : g_unused
                assign slot_line[s*LINE_W+:LINE_W] = {LINE_W{1'b0}};
                assign slot_client[s*CLI_W+:CLI_W] = {CLI_W{1'b0}};
            end
        end
    endgenerate

    assign m_id_free_valid = r_valid_reg && r_last_reg;
    assign m_id_free_id    = r_id_reg;
    assign evt_r_beat      = r_valid_reg;
    assign evt_r_err       = r_valid_reg && r_err_reg;

    // ---------------------------------------------------------------------------------------------
    // Reorder RAM and line-valid bits
    // ---------------------------------------------------------------------------------------------
    wire                 rel_read;
    wire [   LINE_W-1:0] rel_read_line;
    wire [     DATA_W:0] ram_rd_data;
    reg  [ROB_LINES-1:0] line_valid_reg;

    wire [ROB_LINES-1:0] set_vec;
    wire [ROB_LINES-1:0] clr_vec;

    // One-hot line selects, predecoded by address halves (one AND per line)
    localparam integer DEC_LO_W = LINE_W / 2;
    localparam integer DEC_HI_W = LINE_W - DEC_LO_W;

    wire [(1<<DEC_LO_W)-1:0] set_lo = {{((1 << DEC_LO_W) - 1) {1'b0}}, r_valid_reg} <<
        r_line[DEC_LO_W-1:0];
    wire [(1<<DEC_HI_W)-1:0] set_hi = {{((1 << DEC_HI_W) - 1) {1'b0}}, 1'b1} <<
        r_line[LINE_W-1:DEC_LO_W];
    wire [(1<<DEC_LO_W)-1:0] clr_lo = {{((1 << DEC_LO_W) - 1) {1'b0}}, rel_read} <<
        rel_read_line[DEC_LO_W-1:0];
    wire [(1<<DEC_HI_W)-1:0] clr_hi = {{((1 << DEC_HI_W) - 1) {1'b0}}, 1'b1} <<
        rel_read_line[LINE_W-1:DEC_LO_W];

    generate
        for (s = 0; s < ROB_LINES; s = s + 1) begin : g_line_sel
            assign set_vec[s] = set_lo[s%(1<<DEC_LO_W)] && set_hi[s/(1<<DEC_LO_W)];
            assign clr_vec[s] = clr_lo[s%(1<<DEC_LO_W)] && clr_hi[s/(1<<DEC_LO_W)];
        end
    endgenerate

    // A line is written (set) only while reserved and empty, and read (cleared) only while
    // valid, so one line is never set and cleared in the same cycle.
    always @(posedge clk) begin
        if (rst) begin
            line_valid_reg <= {ROB_LINES{1'b0}};
        end else begin
            line_valid_reg <= (line_valid_reg | set_vec) & ~clr_vec;
        end
    end

    omr_ram_1r1w #(
        .WIDTH(DATA_W + 1),
        .DEPTH(ROB_LINES)
    ) u_ram (
        .clk    (clk),
        .wr_en  (r_valid_reg),
        .wr_addr(r_line[$clog2(ROB_LINES)-1:0]),
        .wr_data({r_err_reg, r_data_reg}),
        .rd_en  (rel_read),
        .rd_addr(rel_read_line[$clog2(ROB_LINES)-1:0]),
        .rd_data(ram_rd_data)
    );

    // ---------------------------------------------------------------------------------------------
    // Order RAM: one ring of ORD_DEPTH records per client at {client, pointer}, prefetched into a
    // 2-entry head FIFO per client. One record write (at a first burst's grant) and one prefetch
    // read per cycle; a client's prefetch is asked when its head FIFO, counting the read in
    // flight and the pop of this cycle, would keep a free entry.
    // ---------------------------------------------------------------------------------------------
    wire [       NUM_RD-1:0] h_pop;
    wire [       NUM_RD-1:0] pf_need;
    wire [       NUM_RD-1:0] pf_grant;
    wire                     pf_valid;
    wire [        CLI_W-1:0] pf_idx;
    wire [NUM_RD*OPTR_W-1:0] ord_rptr;
    wire [NUM_RD*OPTR_W-1:0] ord_wptr;
    wire [        ORD_W-1:0] ord_rd_data;
    reg                      pf_land_reg;
    reg  [        CLI_W-1:0] pf_land_client_reg;

    omr_ram_1r1w #(
        .WIDTH         (ORD_W),
        .DEPTH         (NUM_RD * ORD_DEPTH),
        .MACRO_MIN_BITS(RAM_MACRO_MIN_BITS)
    ) u_ord_ram (
        .clk    (clk),
        .wr_en  (s_ord_valid),
        .wr_addr({s_ord_client, ord_wptr[s_ord_client*OPTR_W+:OPTR_W]}),
        .wr_data(s_ord_data),
        .rd_en  (pf_valid),
        .rd_addr({pf_idx, ord_rptr[pf_idx*OPTR_W+:OPTR_W]}),
        .rd_data(ord_rd_data)
    );

    omr_arb_rr #(
        .N(NUM_RD)
    ) u_pf_arb (
        .clk        (clk),
        .rst        (rst),
        .req        (pf_need),
        .accept     (pf_valid),
        .grant      (pf_grant),
        .grant_valid(pf_valid),
        .grant_idx  (pf_idx)
    );

    always @(posedge clk) begin
        if (rst) begin
            pf_land_reg <= 1'b0;
        end else begin
            pf_land_reg <= pf_valid;
        end
    end

    always @(posedge clk) begin
        if (pf_valid) begin
            pf_land_client_reg <= pf_idx;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Release scheduling per client
    // ---------------------------------------------------------------------------------------------
    wire [       NUM_RD-1:0] elig;
    wire [       NUM_RD-1:0] grant;
    wire                     grant_valid;
    wire [        CLI_W-1:0] grant_idx;
    wire [NUM_RD*LINE_W-1:0] rel_line;
    wire [       NUM_RD-1:0] step_raw;
    wire [       NUM_RD-1:0] step_last;
    wire [       NUM_RD-1:0] step_produces;
    wire [   NUM_RD*LBB-1:0] step_off;
    wire [   NUM_RD*LBB-1:0] step_lbm1;
    wire [ NUM_RD*TAG_W-1:0] step_tag;
    wire [       NUM_RD-1:0] out_pop;

    generate
        for (c = 0; c < NUM_RD; c = c + 1) begin : g_rel
            localparam [LINE_W-1:0] FIRST = PART_BASE[c*16+:LINE_W];
            localparam integer LINES = {16'd0, PART_LINES[c*16+:16]};
            localparam integer REL_W = (LINES > 1) ? $clog2(LINES) : 1;
            localparam integer REL_LAST_I = LINES - 1;
            localparam [REL_W-1:0] REL_LAST = REL_LAST_I[REL_W-1:0];

            // Order ring of this client in the order RAM
            reg  [     OPTR_W-1:0] wptr_reg;
            reg  [     OPTR_W-1:0] rptr_reg;
            reg  [OCNT_RING_W-1:0] cnt_reg;
            reg  [OCNT_RING_W-1:0] cnt_next;
            reg                    room_reg;

            wire                   ord_wr = s_ord_valid && (s_ord_client == c);
            wire                   ord_rd = pf_valid && pf_grant[c];
            wire                   landing = pf_land_reg && (pf_land_client_reg == c);

            always @* begin
                cnt_next = cnt_reg;
                if (ord_wr) begin
                    cnt_next = cnt_next + 1'b1;
                end
                if (ord_rd) begin
                    cnt_next = cnt_next - 1'b1;
                end
            end

            always @(posedge clk) begin
                if (rst) begin
                    wptr_reg <= {OPTR_W{1'b0}};
                    rptr_reg <= {OPTR_W{1'b0}};
                    cnt_reg  <= {OCNT_RING_W{1'b0}};
                    room_reg <= 1'b1;
                end else begin
                    cnt_reg  <= cnt_next;
                    // At most one write per cycle: room for the next one if below full after it
                    room_reg <= (cnt_next != ORD_FULL);
                    if (ord_wr) begin
                        wptr_reg <= wptr_reg + 1'b1;
                    end
                    if (ord_rd) begin
                        rptr_reg <= rptr_reg + 1'b1;
                    end
                end
            end

            assign ord_wptr[c*OPTR_W+:OPTR_W] = wptr_reg;
            assign ord_rptr[c*OPTR_W+:OPTR_W] = rptr_reg;
            assign m_ord_room[c]              = room_reg;

            // Head FIFO of prefetched records
            wire                            h_valid;
            wire [               ORD_W-1:0] h_data;
            wire                            head_ready_unused;
            wire [$clog2(HEAD_DEPTH+1)-1:0] head_level;

            omr_fifo_sync #(
                .WIDTH(ORD_W),
                .DEPTH(HEAD_DEPTH)
            ) u_head (
                .clk    (clk),
                .rst    (rst),
                .s_valid(landing),
                .s_ready(head_ready_unused),
                .s_data (ord_rd_data),
                .m_valid(h_valid),
                .m_ready(h_pop[c]),
                .m_data (h_data),
                .level  (head_level)
            );

            // Entries held after this cycle if this client's prefetch is not granted: at most one
            // below the depth leaves room for a read that lands next cycle
            wire [2:0] head_after = {1'b0, head_level} + {2'b00, landing} - {2'b00, h_pop[c]};
            assign pf_need[c] = (cnt_reg != {OCNT_RING_W{1'b0}}) && (head_after < 3'd2);

            // Order record fields: tag, start offset, last-beat bytes - 1, raw beats, flush
            wire [ TAG_W-1:0] h_tag = h_data[ORD_W-1-:TAG_W];
            wire [   LBB-1:0] h_off = h_data[1+NRAW_W+LBB+:LBB];
            wire [   LBB-1:0] h_lbm1 = h_data[1+NRAW_W+:LBB];
            wire [NRAW_W-1:0] h_nraw = h_data[1+:NRAW_W];
            wire              h_flush = h_data[0];

            // Release pointer: absolute line (RAM address) and the same line within the
            // partition (line-valid select over the partition only)
            reg  [  NRAW_W:0] step_reg;
            reg  [LINE_W-1:0] line_reg;
            reg  [ REL_W-1:0] rel_reg;
            reg  [OCNT_W-1:0] ocnt_reg;
            reg  [OCNT_W-1:0] ocnt_next;

            wire [ LINES-1:0] part_valid = line_valid_reg[FIRST+:LINES];

            // Steps 0 .. n_raw - 1 read raw beats; step n_raw is the flush step if any
            wire              is_raw = (step_reg != {1'b0, h_nraw});
            wire              last_step = h_flush ? !is_raw : (step_reg == {1'b0, h_nraw} - 1'b1);
            wire              first = (step_reg == {(NRAW_W + 1) {1'b0}});
            wire              produces = (h_off == {LBB{1'b0}}) || !first;
            wire              line_ok = !is_raw || part_valid[rel_reg];
            wire              credit_ok = !produces || (ocnt_reg != OUT_FULL) || out_pop[c];
            wire              taken = grant_valid && grant[c];

            assign elig[c]                    = h_valid && line_ok && credit_ok;
            assign h_pop[c]                   = taken && last_step;
            assign m_line_free[c]             = taken && is_raw;
            assign rel_line[c*LINE_W+:LINE_W] = line_reg;
            assign step_raw[c]                = is_raw;
            assign step_last[c]               = last_step;
            assign step_produces[c]           = produces;
            assign step_off[c*LBB+:LBB]       = h_off;
            assign step_lbm1[c*LBB+:LBB]      = h_lbm1;
            assign step_tag[c*TAG_W+:TAG_W]   = h_tag;

            always @* begin
                ocnt_next = ocnt_reg;
                if (taken && produces) begin
                    ocnt_next = ocnt_next + 1'b1;
                end
                if (out_pop[c]) begin
                    ocnt_next = ocnt_next - 1'b1;
                end
            end

            always @(posedge clk) begin
                if (rst) begin
                    step_reg <= {(NRAW_W + 1) {1'b0}};
                    line_reg <= FIRST;
                    rel_reg  <= {REL_W{1'b0}};
                    ocnt_reg <= {OCNT_W{1'b0}};
                end else begin
                    ocnt_reg <= ocnt_next;
                    if (taken) begin
                        step_reg <= last_step ? {(NRAW_W + 1) {1'b0}} : step_reg + 1'b1;
                        if (is_raw) begin
                            if (rel_reg == REL_LAST) begin
                                line_reg <= FIRST;
                                rel_reg  <= {REL_W{1'b0}};
                            end else begin
                                line_reg <= line_reg + 1'b1;
                                rel_reg  <= rel_reg + 1'b1;
                            end
                        end
                    end
                end
            end
        end
    endgenerate

    omr_arb_rr #(
        .N(NUM_RD)
    ) u_rel_arb (
        .clk        (clk),
        .rst        (rst),
        .req        (elig),
        .accept     (grant_valid),
        .grant      (grant),
        .grant_valid(grant_valid),
        .grant_idx  (grant_idx)
    );

    assign rel_read      = grant_valid && step_raw[grant_idx];
    assign rel_read_line = rel_line[grant_idx*LINE_W+:LINE_W];

    // ---------------------------------------------------------------------------------------------
    // P1: RAM data; rotate down by the start offset and merge with the client's held beat (one
    // realigner shared by all clients) into the client's output FIFO
    // ---------------------------------------------------------------------------------------------
    reg             p1_valid_reg;
    reg [CLI_W-1:0] p1_client_reg;
    reg             p1_raw_reg;
    reg             p1_last_reg;
    reg             p1_produces_reg;
    reg [  LBB-1:0] p1_off_reg;
    reg [  LBB-1:0] p1_lbm1_reg;
    reg [TAG_W-1:0] p1_tag_reg;

    always @(posedge clk) begin
        if (rst) begin
            p1_valid_reg <= 1'b0;
        end else begin
            p1_valid_reg <= grant_valid;
        end
    end

    always @(posedge clk) begin
        if (grant_valid) begin
            p1_client_reg   <= grant_idx;
            p1_raw_reg      <= step_raw[grant_idx];
            p1_last_reg     <= step_last[grant_idx];
            p1_produces_reg <= step_produces[grant_idx];
            p1_off_reg      <= step_off[grant_idx*LBB+:LBB];
            p1_lbm1_reg     <= step_lbm1[grant_idx*LBB+:LBB];
            p1_tag_reg      <= step_tag[grant_idx*TAG_W+:TAG_W];
        end
    end

    wire [DATA_W-1:0] p1_rot;
    wire [    BB-1:0] p1_hold_mask;
    wire [    BB-1:0] p1_keep_mask;

    omr_dma_byte_rotate #(
        .DATA_W(DATA_W),
        .LEFT  (0)
    ) u_rot (
        .amt(p1_off_reg),
        .in (ram_rd_data[DATA_W-1:0]),
        .out(p1_rot)
    );

    // Lane k of a packed beat comes from the held beat when k < BB - off; the last packed beat
    // keeps lanes 0 .. lbm1 (BB - 1 - lbm1 is the bitwise inverse of lbm1)
    assign p1_hold_mask = {BB{1'b1}} >> p1_off_reg;
    assign p1_keep_mask = {BB{1'b1}} >> (~p1_lbm1_reg);

    wire [NUM_RD-1:0] push;
    wire [DATA_W-1:0] push_data;
    wire              push_last;
    wire [ TAG_W-1:0] push_tag;
    wire              push_err;

    omr_dma_rd_realign #(
        .DATA_W    (DATA_W),
        .NUM_RD    (NUM_RD),
        .RD_ALIGNED(RD_ALIGNED)
    ) u_realign (
        .clk        (clk),
        .s_valid    (p1_valid_reg),
        .s_client   (p1_client_reg),
        .s_raw      (p1_raw_reg),
        .s_produces (p1_produces_reg),
        .s_last     (p1_last_reg),
        .s_off_zero (p1_off_reg == {LBB{1'b0}}),
        .s_rot      (p1_rot),
        .s_err      (p1_raw_reg && ram_rd_data[DATA_W]),
        .s_hold_mask(p1_hold_mask),
        .s_keep_mask(p1_keep_mask),
        .s_tag      (p1_tag_reg),
        .m_valid    (push),
        .m_data     (push_data),
        .m_last     (push_last),
        .m_tag      (push_tag),
        .m_err      (push_err)
    );

    // ---------------------------------------------------------------------------------------------
    // Output FIFO per client
    // ---------------------------------------------------------------------------------------------
    generate
        for (c = 0; c < NUM_RD; c = c + 1) begin : g_out
            wire [              OUT_W-1:0] pop_data;
            wire                           fifo_ready_unused;
            wire [$clog2(OUT_DEPTH+1)-1:0] fifo_level_unused;

            // Credits (ocnt) guarantee room: s_ready is high whenever push is
            omr_fifo_sync #(
                .WIDTH(OUT_W),
                .DEPTH(OUT_DEPTH)
            ) u_out (
                .clk    (clk),
                .rst    (rst),
                .s_valid(push[c]),
                .s_ready(fifo_ready_unused),
                .s_data ({push_data, push_last, push_tag, push_err}),
                .m_valid(m_rd_data_valid[c]),
                .m_ready(m_rd_data_ready[c]),
                .m_data (pop_data),
                .level  (fifo_level_unused)
            );

            assign out_pop[c]                       = m_rd_data_valid[c] && m_rd_data_ready[c];
            assign m_rd_data_data[c*DATA_W+:DATA_W] = pop_data[OUT_W-1-:DATA_W];
            assign m_rd_data_last[c]                = pop_data[TAG_W+1];
            assign m_rd_data_tag[c*TAG_W+:TAG_W]    = pop_data[1+:TAG_W];
            assign m_rd_data_err[c]                 = pop_data[0];
        end
    endgenerate

endmodule

`default_nettype wire
