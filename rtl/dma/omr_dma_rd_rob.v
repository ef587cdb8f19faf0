// omr_dma_rd_rob: read reorder buffer of the DMA engine. R beats (any ARID order, rready always
// high) are written at the line their burst reserved at issue: a slot table per ARID holds the
// next line of the burst. The buffer is omr_ram_1r1w of ROB_LINES x (DATA_W + 1) (data and error
// flag), split into one ring partition per client. A line-valid bit per line marks data present.
// Release: per client, the order FIFO gives the requests in issue order; the client's release
// pointer walks its ring and may step when its next line is valid and the client's output FIFO
// has room (credits), so a slow client holds only its own partition. A round-robin arbiter picks
// one client step per cycle for the RAM read port. Then: rotate down by the request's start
// offset (P1), merge into packed beats per client (omr_dma_rd_realign, P2), output FIFO per
// client driving rd_data.
// Latency: R beat to rd_data valid 5 cycles (R register, RAM write, release, RAM read, rotate).
// Handshakes: rd_data valid/ready per client; order records valid/ready.
`default_nettype none
`include "omr_defs.vh"

module omr_dma_rd_rob #(
    parameter integer DATA_W = 512,
    parameter integer NUM_RD = 3,
    parameter integer MAX_RD_OUT = 64,
    parameter integer AXI_RID_W = 6,
    parameter integer ROB_LINES = 256,
    parameter integer LINE_W = 8,
    parameter integer ORD_DEPTH = 64,
    parameter [NUM_RD*16-1:0] PART_BASE = 48'h0080_0040_0000,
    parameter [NUM_RD*16-1:0] PART_LINES = 48'h0080_0040_0040,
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
    // Order records, one per request, per client
    input  wire [               NUM_RD-1:0] s_ord_valid,
    output wire [               NUM_RD-1:0] s_ord_ready,
    input  wire [         NUM_RD*ORD_W-1:0] s_ord_data,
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
    // Credits cover the 4-cycle loop from a release grant to the pop that returns its credit
    localparam integer OUT_DEPTH = 4;
    localparam integer OCNT_W = $clog2(OUT_DEPTH + 1);
    localparam [OCNT_W-1:0] OUT_FULL = OUT_DEPTH[OCNT_W-1:0];
    localparam integer OUT_W = DATA_W + 1 + TAG_W + 1;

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

    wire [ROB_LINES-1:0] set_vec = {{(ROB_LINES - 1) {1'b0}}, r_valid_reg} << r_line;
    wire [ROB_LINES-1:0] clr_vec = {{(ROB_LINES - 1) {1'b0}}, rel_read} << rel_read_line;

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

            wire                           h_valid;
            wire [              ORD_W-1:0] h_data;
            wire                           h_pop;
            wire [$clog2(ORD_DEPTH+1)-1:0] ord_level_unused;

            omr_fifo_sync #(
                .WIDTH(ORD_W),
                .DEPTH(ORD_DEPTH)
            ) u_ord (
                .clk    (clk),
                .rst    (rst),
                .s_valid(s_ord_valid[c]),
                .s_ready(s_ord_ready[c]),
                .s_data (s_ord_data[c*ORD_W+:ORD_W]),
                .m_valid(h_valid),
                .m_ready(h_pop),
                .m_data (h_data),
                .level  (ord_level_unused)
            );

            // Order record fields: tag, start offset, last-beat bytes - 1, raw beats, flush
            wire [ TAG_W-1:0] h_tag = h_data[ORD_W-1-:TAG_W];
            wire [   LBB-1:0] h_off = h_data[1+NRAW_W+LBB+:LBB];
            wire [   LBB-1:0] h_lbm1 = h_data[1+NRAW_W+:LBB];
            wire [NRAW_W-1:0] h_nraw = h_data[1+:NRAW_W];
            wire              h_flush = h_data[0];

            reg  [  NRAW_W:0] step_reg;
            reg  [LINE_W-1:0] line_reg;
            reg  [OCNT_W-1:0] ocnt_reg;
            reg  [OCNT_W-1:0] ocnt_next;

            // Steps 0 .. n_raw - 1 read raw beats; step n_raw is the flush step if any
            wire              is_raw = (step_reg != {1'b0, h_nraw});
            wire              last_step = h_flush ? !is_raw : (step_reg == {1'b0, h_nraw} - 1'b1);
            wire              first = (step_reg == {(NRAW_W + 1) {1'b0}});
            wire              produces = (h_off == {LBB{1'b0}}) || !first;
            wire              line_ok = !is_raw || line_valid_reg[line_reg];
            wire              credit_ok = !produces || (ocnt_reg != OUT_FULL);
            wire              taken = grant_valid && grant[c];

            assign elig[c]                    = h_valid && line_ok && credit_ok;
            assign h_pop                      = taken && last_step;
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
                    ocnt_reg <= {OCNT_W{1'b0}};
                end else begin
                    ocnt_reg <= ocnt_next;
                    if (taken) begin
                        step_reg <= last_step ? {(NRAW_W + 1) {1'b0}} : step_reg + 1'b1;
                        if (is_raw) begin
                            line_reg <= (line_reg == part_last[c*LINE_W+:LINE_W]) ? FIRST :
                                line_reg + 1'b1;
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
    // P1: RAM data; rotate down by the start offset; masks for the merge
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

    // ---------------------------------------------------------------------------------------------
    // P2: merge per client into its output FIFO
    // ---------------------------------------------------------------------------------------------
    reg              p2_valid_reg;
    reg [ CLI_W-1:0] p2_client_reg;
    reg              p2_raw_reg;
    reg              p2_last_reg;
    reg              p2_produces_reg;
    reg              p2_off_zero_reg;
    reg [DATA_W-1:0] p2_rot_reg;
    reg              p2_err_reg;
    reg [    BB-1:0] p2_hold_mask_reg;
    reg [    BB-1:0] p2_keep_mask_reg;
    reg [ TAG_W-1:0] p2_tag_reg;

    always @(posedge clk) begin
        if (rst) begin
            p2_valid_reg <= 1'b0;
        end else begin
            p2_valid_reg <= p1_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (p1_valid_reg) begin
            p2_client_reg    <= p1_client_reg;
            p2_raw_reg       <= p1_raw_reg;
            p2_last_reg      <= p1_last_reg;
            p2_produces_reg  <= p1_produces_reg;
            p2_off_zero_reg  <= (p1_off_reg == {LBB{1'b0}});
            p2_rot_reg       <= p1_rot;
            p2_err_reg       <= p1_raw_reg && ram_rd_data[DATA_W];
            p2_hold_mask_reg <= p1_hold_mask;
            p2_keep_mask_reg <= p1_keep_mask;
            p2_tag_reg       <= p1_tag_reg;
        end
    end

    generate
        for (c = 0; c < NUM_RD; c = c + 1) begin : g_out
            wire                           push;
            wire [             DATA_W-1:0] push_data;
            wire                           push_last;
            wire [              TAG_W-1:0] push_tag;
            wire                           push_err;
            wire [              OUT_W-1:0] pop_data;
            wire                           fifo_ready_unused;
            wire [$clog2(OUT_DEPTH+1)-1:0] fifo_level_unused;

            omr_dma_rd_realign #(
                .DATA_W(DATA_W)
            ) u_realign (
                .clk        (clk),
                .s_valid    (p2_valid_reg && (p2_client_reg == c)),
                .s_raw      (p2_raw_reg),
                .s_produces (p2_produces_reg),
                .s_last     (p2_last_reg),
                .s_off_zero (p2_off_zero_reg),
                .s_rot      (p2_rot_reg),
                .s_err      (p2_err_reg),
                .s_hold_mask(p2_hold_mask_reg),
                .s_keep_mask(p2_keep_mask_reg),
                .s_tag      (p2_tag_reg),
                .m_valid    (push),
                .m_data     (push_data),
                .m_last     (push_last),
                .m_tag      (push_tag),
                .m_err      (push_err)
            );

            // Credits (ocnt) guarantee room: s_ready is high whenever push is
            omr_fifo_sync #(
                .WIDTH(OUT_W),
                .DEPTH(OUT_DEPTH)
            ) u_out (
                .clk    (clk),
                .rst    (rst),
                .s_valid(push),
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
