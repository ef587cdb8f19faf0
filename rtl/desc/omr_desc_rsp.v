// omr_desc_rsp: WQE responses of the descriptor cache (omr_desc_cache). The cache's stage 2
// pushes the first beat of a response (s_first: a hit's first segment, or the one beat of hit 0
// or err); for a hit of several segments it also starts the sequencer (s_seq_start), which reads
// the remaining segments from the cache's data RAM (m_dat_rd, one read per cycle while the
// response FIFO has room) and pushes them the cycle after each read. A WQE longer than its cell
// (s_seq_tail) ends with a segment that is not in the cell: once the cell's slots are read the
// sequencer waits for the landing of the tail index in that cell (s_land) and pushes it as the
// last beat. All beats of one response are pushed back to back, since the cache admits no
// request while the sequencer is busy.
// Status to the cache's stage 1: room (a response FIFO place for the first beat of a request in
// stage 1, counting the beats already on their way), busy (admit no request), land_ok (a
// landing may enter: not while the slots of a long WQE are read, and with room while the tail
// is awaited).
// Latency: s_first to m_wqe_rsp_valid 1 cycle; a sequencer read to its beat on m_wqe_rsp 2
// cycles. Handshakes: m_wqe_rsp valid/ready; pushes have no ready (room is checked in stage 1).
`default_nettype none

`include "omr_defs.vh"

module omr_desc_rsp #(
    parameter CELL_W = 8,
    parameter SLOT_W = 3
) (
    // Clock and reset
    input  wire                      clk,
    input  wire                      rst,
    // First beat from stage 2; s_first_pend: a request is in stage 2 (it may push next)
    input  wire                      s_first_valid,
    input  wire                      s_first_pend,
    input  wire [`OMR_DMA_TAG_W-1:0] s_first_tag,
    input  wire                      s_first_hit,
    input  wire                      s_first_err,
    input  wire                      s_first_last,
    input  wire [    `OMR_SEG_W-1:0] s_first_seg,
    // Sequencer start: cell, next slot, segments left to read, tag, WQE longer than the cell
    input  wire                      s_seq_start,
    input  wire [        CELL_W-1:0] s_seq_cell,
    input  wire [        SLOT_W-1:0] s_seq_slot,
    input  wire [               3:0] s_seq_left,
    input  wire [`OMR_DMA_TAG_W-1:0] s_seq_tag,
    input  wire                      s_seq_tail,
    input  wire [`OMR_SEG_IDX_W-1:0] s_seq_tail_idx,
    // Landing in stage 2 of the cell's current refill (for the tail of a long WQE)
    input  wire                      s_land_valid,
    input  wire [        CELL_W-1:0] s_land_cell,
    input  wire [`OMR_SEG_IDX_W-1:0] s_land_idx,
    input  wire [    `OMR_SEG_W-1:0] s_land_seg,
    // Data RAM read by the sequencer (the cache's stage 1 reads it in other cycles)
    output wire                      m_dat_rd,
    output wire [ CELL_W+SLOT_W-1:0] m_dat_rd_addr,
    input  wire [    `OMR_SEG_W-1:0] m_dat_rd_data,
    // WQE response to the segmenter
    output wire                      m_wqe_rsp_valid,
    input  wire                      m_wqe_rsp_ready,
    output wire [`OMR_DMA_TAG_W-1:0] m_wqe_rsp_tag,
    output wire                      m_wqe_rsp_hit,
    output wire                      m_wqe_rsp_err,
    output wire [    `OMR_SEG_W-1:0] m_wqe_rsp_seg,
    output wire                      m_wqe_rsp_last,
    // Status to stage 1
    output wire                      room,
    output wire                      busy,
    output wire                      land_ok
);

    localparam SEG_W = `OMR_SEG_W;
    localparam SQ_W = `OMR_SEG_IDX_W;
    localparam TAG_W = `OMR_DMA_TAG_W;
    localparam OUT_DEPTH = 4;
    localparam OUT_LVL_W = $clog2(OUT_DEPTH + 1);
    localparam OUT_W = TAG_W + 3 + SEG_W;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (CELL_W < 1 || SLOT_W < 2 || SLOT_W > 3) begin : g_bad_sizes
            omr_param_error_desc_rsp_sizes u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Sequencer. seq_tail_reg while the cell slots of a long WQE are read (refill segments
    // wait, so none overwrites a slot still to be read), seq_wait_reg once they are read and
    // the response waits for the tail segment.
    // ---------------------------------------------------------------------------------------------
    reg seq_busy_reg;
    reg seq_rd_reg;
    reg seq_tail_reg;
    reg seq_wait_reg;
    reg [CELL_W-1:0] seq_cell_reg;
    reg [SLOT_W-1:0] seq_slot_reg;
    reg [3:0] seq_left_reg;
    reg [TAG_W-1:0] seq_tag_reg;
    reg seq_rd_last_reg;
    reg [SQ_W-1:0] seq_tail_idx_reg;
    wire [OUT_LVL_W-1:0] out_level;
    wire [  OUT_LVL_W:0] out_used = {1'b0, out_level} + {{OUT_LVL_W{1'b0}}, s_first_pend} +
        {{OUT_LVL_W{1'b0}}, seq_rd_reg};
    wire out_room = (out_used < OUT_DEPTH);
    wire seq_rd = seq_busy_reg && !seq_wait_reg && out_room;
    wire seq_end_rd = seq_rd && (seq_left_reg == 4'd1);
    // The tail segment: the first segment of the refill issued by the long hit, i.e. a landing
    // of the cell's current refill in the response's cell at the tail index (the record cannot
    // change meanwhile: requests wait for the sequencer)
    wire                 tail_push = s_land_valid && seq_wait_reg && (s_land_cell == seq_cell_reg) &&
        (s_land_idx == seq_tail_idx_reg);

    always @(posedge clk) begin
        if (rst) begin
            seq_busy_reg <= 1'b0;
            seq_rd_reg   <= 1'b0;
            seq_tail_reg <= 1'b0;
            seq_wait_reg <= 1'b0;
        end else begin
            seq_rd_reg <= seq_rd;
            if (s_seq_start) begin
                seq_busy_reg <= 1'b1;
                seq_tail_reg <= s_seq_tail;
            end else if ((seq_end_rd && !seq_tail_reg) || tail_push) begin
                seq_busy_reg <= 1'b0;
                seq_tail_reg <= 1'b0;
            end
            if (seq_end_rd && seq_tail_reg) begin
                seq_wait_reg <= 1'b1;
            end else if (tail_push) begin
                seq_wait_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (s_seq_start) begin
            seq_cell_reg     <= s_seq_cell;
            seq_slot_reg     <= s_seq_slot;
            seq_left_reg     <= s_seq_left;
            seq_tag_reg      <= s_seq_tag;
            seq_tail_idx_reg <= s_seq_tail_idx;
        end else if (seq_rd) begin
            seq_slot_reg <= seq_slot_reg + 1'b1;
            seq_left_reg <= seq_left_reg - 1'b1;
        end
        if (seq_rd) begin
            seq_rd_last_reg <= (seq_left_reg == 4'd1) && !seq_tail_reg;
        end
    end

    assign m_dat_rd      = seq_rd;
    assign m_dat_rd_addr = {seq_cell_reg, seq_slot_reg};
    assign room          = out_room;
    assign busy          = seq_busy_reg;
    assign land_ok       = seq_wait_reg ? out_room : !(seq_busy_reg && seq_tail_reg);

    // ---------------------------------------------------------------------------------------------
    // Response FIFO: first beats, sequencer beats and tail beats (never two in one cycle: a
    // request enters stage 2 only when the sequencer is idle and its last read has been pushed)
    // ---------------------------------------------------------------------------------------------
    wire outf_s_valid = s_first_valid || seq_rd_reg || tail_push;
    wire outf_s_ready;
    wire [OUT_W-1:0] outf_s_data = s_first_valid ?
        {s_first_tag, s_first_hit, s_first_err, s_first_last, s_first_seg} :
        (tail_push ? {seq_tag_reg, 1'b1, 1'b0, 1'b1, s_land_seg} :
        {seq_tag_reg, 1'b1, 1'b0, seq_rd_last_reg, m_dat_rd_data});
    wire [OUT_W-1:0] outf_m_data;

    omr_fifo_sync #(
        .WIDTH(OUT_W),
        .DEPTH(OUT_DEPTH)
    ) u_rsp_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(outf_s_valid),
        .s_ready(outf_s_ready),
        .s_data (outf_s_data),
        .m_valid(m_wqe_rsp_valid),
        .m_ready(m_wqe_rsp_ready),
        .m_data (outf_m_data),
        .level  (out_level)
    );

    assign m_wqe_rsp_tag  = outf_m_data[SEG_W+3+:TAG_W];
    assign m_wqe_rsp_hit  = outf_m_data[SEG_W+2];
    assign m_wqe_rsp_err  = outf_m_data[SEG_W+1];
    assign m_wqe_rsp_last = outf_m_data[SEG_W];
    assign m_wqe_rsp_seg  = outf_m_data[SEG_W-1:0];

    wire unused_ok = &{1'b0, outf_s_ready};

endmodule

`default_nettype wire
