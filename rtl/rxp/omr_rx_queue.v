// omr_rx_queue: one destination queue of the RX parser: its buffer partition, header RAM and
// header-slot FIFO, data-descriptor FIFO and payload reader.
// Buffer partition: omr_ram_1r1w of PART_DEPTH x DATA_W, written by omr_rx_buf_write. Frames
// are stored from the beat that holds the payload's first byte (frame byte 74, or 78 tagged:
// offset 10 or 14 in that beat).
// Headers: each record is written once (s_hwr_*) into the header RAM (omr_ram_1r1w, HDR_DEPTH
// records) at the slot its frame took with its credit; the verdict pushes the slots of released
// frames into the header-slot FIFO (a credit is held, so never refused). The head slot is read
// into the RAM's output register, which drives m_hdr_data (a pop reads the next slot in the same
// cycle: one header per cycle); the popped slot returns on m_hpop_slot with m_hpop.
// Payload reader: pops data descriptors in order. A discard descriptor frees its entries at
// once. A released frame with n output beats reads entries start..start+n (one read per cycle,
// RAM latency 1); output beat j is bytes offset..DATA_W/8-1 of entry j and bytes 0..offset-1 of
// entry j+1, so the payload is packed from byte 0 of the first beat; the frame's entries are
// freed (m_rel_*) with its last read. Reads are issued only when the output FIFO has room for
// their beats, so the reader never overruns it; a discard descriptor directly behind a frame
// waits one cycle so at most one frame is freed per cycle.
// Output: m_data_* from an OUT_DEPTH-entry FIFO; headers and payload are separate streams (a
// header may be taken before, during or after the previous frame's payload).
`default_nettype none
`include "omr_defs.vh"
`include "omr_rx_hdr.vh"

module omr_rx_queue #(
    parameter integer DATA_W     = 512,
    parameter integer QPN_W      = 14,
    parameter integer PART_DEPTH = 512,
    parameter integer RES_W      = 7,
    parameter integer HDR_DEPTH  = 512,
    parameter integer DD_DEPTH   = 512
) (
    // Clock and reset
    input  wire                              clk,
    input  wire                              rst,
    // Buffer write port (omr_rx_buf_write)
    input  wire                              s_wr_en,
    input  wire [    $clog2(PART_DEPTH)-1:0] s_wr_addr,
    input  wire [                DATA_W-1:0] s_wr_data,
    // Header record write (once per frame with a header slot)
    input  wire                              s_hwr_en,
    input  wire [     $clog2(HDR_DEPTH)-1:0] s_hwr_slot,
    input  wire [`OMR_RXH_FIXED_W+QPN_W-1:0] s_hwr_data,
    // Header slot push (verdict)
    input  wire                              s_hdr_valid,
    input  wire [     $clog2(HDR_DEPTH)-1:0] s_hdr_slot,
    // Data descriptor push (verdict)
    input  wire                              s_dd_valid,
    input  wire                              s_dd_discard,
    input  wire [    $clog2(PART_DEPTH)-1:0] s_dd_start,
    input  wire [                 RES_W-1:0] s_dd_reserve,
    input  wire [                 RES_W-1:0] s_dd_nout,
    input  wire                              s_dd_vlan,
    // Header output
    output wire                              m_hdr_valid,
    input  wire                              m_hdr_ready,
    output wire [`OMR_RXH_FIXED_W+QPN_W-1:0] m_hdr_data,
    // Header popped, with its slot (credit and slot return)
    output wire                              m_hpop,
    output wire [     $clog2(HDR_DEPTH)-1:0] m_hpop_slot,
    // Payload output
    output wire                              m_data_valid,
    input  wire                              m_data_ready,
    output wire [                DATA_W-1:0] m_data_data,
    output wire                              m_data_last,
    // Entries freed (one frame per cycle at most)
    output wire                              m_rel_valid,
    output wire [                 RES_W-1:0] m_rel_entries
);

    localparam integer BYTES = DATA_W / 8;
    localparam integer HDR_W = `OMR_RXH_FIXED_W + QPN_W;
    localparam integer HS_W = $clog2(HDR_DEPTH);
    localparam integer PA = $clog2(PART_DEPTH);
    localparam integer SHIFT0 = `OMR_RXF_PAYLOAD % BYTES;
    localparam integer SHIFT1 = (`OMR_RXF_PAYLOAD + `OMR_VLAN_TAG_BYTES) % BYTES;
    localparam integer DD_W = 1 + PA + 2 * RES_W + 1;
    localparam integer OUT_DEPTH = 4;
    localparam integer OL_W = $clog2(OUT_DEPTH + 1);
    localparam [OL_W:0] OUT_LIMIT = OUT_DEPTH[OL_W:0];

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((DATA_W != 128) && (DATA_W != 256) && (DATA_W != 512)) begin : g_bad_data_w
            omr_param_error_rx_queue_data_w u_error ();
        end
        if ((PART_DEPTH & (PART_DEPTH - 1)) != 0) begin : g_bad_depth
            omr_param_error_rx_queue_part_depth u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Headers: slot FIFO, header RAM, output register
    // ---------------------------------------------------------------------------------------------
    wire                           hdr_ready;
    wire                           hs_valid;
    wire [               HS_W-1:0] hs_slot;
    wire                           hs_load;
    wire [$clog2(HDR_DEPTH+1)-1:0] unused_hdr_level;
    wire [ $clog2(DD_DEPTH+1)-1:0] unused_dd_level;

    omr_fifo_sync #(
        .WIDTH(HS_W),
        .DEPTH(HDR_DEPTH)
    ) u_hslot_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_hdr_valid),
        .s_ready(hdr_ready),
        .s_data (s_hdr_slot),
        .m_valid(hs_valid),
        .m_ready(hs_load),
        .m_data (hs_slot),
        .level  (unused_hdr_level)
    );

    reg             hv_reg;
    reg  [HS_W-1:0] hv_slot_reg;
    wire            hdr_pop = hv_reg && m_hdr_ready;

    // The output register is loaded when it is empty or being popped; a header slot is in the FIFO
    // only after its record was written (the write precedes the verdict), so the read finds it
    assign hs_load = hs_valid && (!hv_reg || hdr_pop);

    always @(posedge clk) begin
        if (rst) begin
            hv_reg <= 1'b0;
        end else if (hs_load) begin
            hv_reg <= 1'b1;
        end else if (hdr_pop) begin
            hv_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (hs_load) begin
            hv_slot_reg <= hs_slot;
        end
    end

    omr_ram_1r1w #(
        .WIDTH(HDR_W),
        .DEPTH(HDR_DEPTH)
    ) u_hdr_ram (
        .clk    (clk),
        .wr_en  (s_hwr_en),
        .wr_addr(s_hwr_slot),
        .wr_data(s_hwr_data),
        .rd_en  (hs_load),
        .rd_addr(hs_slot),
        .rd_data(m_hdr_data)
    );

    assign m_hdr_valid = hv_reg;
    assign m_hpop      = hdr_pop;
    assign m_hpop_slot = hv_slot_reg;

    // ---------------------------------------------------------------------------------------------
    // Data-descriptor FIFO
    // ---------------------------------------------------------------------------------------------
    wire            dd_ready;
    wire            dd_valid;
    wire [DD_W-1:0] dd;
    wire            dd_pop;

    omr_fifo_sync #(
        .WIDTH(DD_W),
        .DEPTH(DD_DEPTH)
    ) u_dd_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_dd_valid),
        .s_ready(dd_ready),
        .s_data ({s_dd_discard, s_dd_start, s_dd_reserve, s_dd_nout, s_dd_vlan}),
        .m_valid(dd_valid),
        .m_ready(dd_pop),
        .m_data (dd),
        .level  (unused_dd_level)
    );

    wire             dd_discard = dd[DD_W-1];
    wire [   PA-1:0] dd_start = dd[2*RES_W+1+:PA];
    wire [RES_W-1:0] dd_reserve = dd[RES_W+1+:RES_W];
    wire [RES_W-1:0] dd_nout = dd[1+:RES_W];
    wire             dd_vlan = dd[0];

    // ---------------------------------------------------------------------------------------------
    // Payload reader
    // ---------------------------------------------------------------------------------------------
    reg              cur_valid_reg;
    reg              cur_valid_next;
    reg  [   PA-1:0] cur_start_reg;
    reg  [RES_W-1:0] cur_nout_reg;
    reg  [RES_W-1:0] cur_reserve_reg;
    reg              cur_vlan_reg;
    reg  [RES_W-1:0] cur_cnt_reg;
    reg  [RES_W-1:0] cur_cnt_next;

    wire [ OL_W-1:0] out_level;
    reg              rd_pending_reg;  // a read issued last cycle returns its word this cycle

    // Room for the word of a read issued now, counting the one in flight
    wire             out_room = ({1'b0, out_level} + rd_pending_reg) < OUT_LIMIT;
    wire             rd_issue = cur_valid_reg && out_room;
    wire             rd_final = rd_issue && (cur_cnt_reg == cur_nout_reg);
    wire             cur_free = !cur_valid_reg || rd_final;

    assign dd_pop = dd_valid && (!cur_valid_reg || (rd_final && !dd_discard));

    wire load = dd_pop && !dd_discard;

    always @* begin
        cur_valid_next = cur_valid_reg;
        cur_cnt_next   = cur_cnt_reg;
        if (rd_issue) begin
            cur_cnt_next = cur_cnt_reg + 1'b1;
        end
        if (cur_free) begin
            cur_valid_next = load;
            cur_cnt_next   = {RES_W{1'b0}};
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            cur_valid_reg <= 1'b0;
            cur_cnt_reg   <= {RES_W{1'b0}};
        end else begin
            cur_valid_reg <= cur_valid_next;
            cur_cnt_reg   <= cur_cnt_next;
        end
    end

    always @(posedge clk) begin
        if (load) begin
            cur_start_reg   <= dd_start;
            cur_nout_reg    <= dd_nout;
            cur_reserve_reg <= dd_reserve;
            cur_vlan_reg    <= dd_vlan;
        end
    end

    assign m_rel_valid   = rd_final || (dd_pop && dd_discard);
    assign m_rel_entries = rd_final ? cur_reserve_reg : dd_reserve;

    // ---------------------------------------------------------------------------------------------
    // Buffer partition
    // ---------------------------------------------------------------------------------------------
    wire [DATA_W-1:0] rd_data;

    omr_ram_1r1w #(
        .WIDTH(DATA_W),
        .DEPTH(PART_DEPTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (s_wr_en),
        .wr_addr(s_wr_addr),
        .wr_data(s_wr_data),
        .rd_en  (rd_issue),
        .rd_addr(cur_start_reg + {{(PA - RES_W) {1'b0}}, cur_cnt_reg}),
        .rd_data(rd_data)
    );

    // Read return: the first entry of a frame is only kept; each later one completes a beat
    reg              rd_first_reg;
    reg              rd_last_reg;
    reg              rd_vlan_reg;
    reg [DATA_W-1:0] prev_reg;

    always @(posedge clk) begin
        if (rst) begin
            rd_pending_reg <= 1'b0;
        end else begin
            rd_pending_reg <= rd_issue;
        end
    end

    always @(posedge clk) begin
        if (rd_issue) begin
            rd_first_reg <= (cur_cnt_reg == {RES_W{1'b0}});
            rd_last_reg  <= rd_final;
            rd_vlan_reg  <= cur_vlan_reg;
        end
    end

    always @(posedge clk) begin
        if (rd_pending_reg) begin
            prev_reg <= rd_data;
        end
    end

    wire [DATA_W-1:0] join0 = (prev_reg >> (8 * SHIFT0)) | (rd_data << (8 * (BYTES - SHIFT0)));
    wire [DATA_W-1:0] join1 = (prev_reg >> (8 * SHIFT1)) | (rd_data << (8 * (BYTES - SHIFT1)));
    wire              out_push = rd_pending_reg && !rd_first_reg;
    wire              out_ready;

    omr_fifo_sync #(
        .WIDTH(DATA_W + 1),
        .DEPTH(OUT_DEPTH)
    ) u_out_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(out_push),
        .s_ready(out_ready),
        .s_data ({rd_last_reg, rd_vlan_reg ? join1 : join0}),
        .m_valid(m_data_valid),
        .m_ready(m_data_ready),
        .m_data ({m_data_last, m_data_data}),
        .level  (out_level)
    );


    // The three FIFOs never refuse a push (credits, read issue rule): ready is checked by the bound
    // assertions only
    wire unused_fifo_ready = &{1'b0, hdr_ready, dd_ready, out_ready};

endmodule

`default_nettype wire
