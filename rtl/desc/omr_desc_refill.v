// omr_desc_refill: refill issue and return of the descriptor cache (omr_desc_cache).
// A refill decided by the cache's stage 2 (s_iss: cell, owner, sequence, first SQ index, free
// slots, SQ producer index, base and size) is sized here in one registered stage: n = min(free
// slots, segments the SQ holds from the first index, segments to the ring end), address
// sq_base + 64 * (first mod 2^sq_log), length 64 n, so a refill never crosses the ring end. The
// issue FIFO holds it for the DMA read client (m_rd_req); when the DMA engine takes it, its
// (cell, owner, sequence, first index, n) enters the tracking FIFO. Data returns in request
// order: beats are gathered into 64-byte segments (BEATS beats each) and each segment is offered
// to the cache's stage 1 (m_land) with its cell, owner, sequence, SQ index, the WQE length its
// control-segment byte would give (m_land_nseg, 1 to 5), the DMA error of any of its beats and
// the refill's last-segment flag. refill_done pulses when the last segment of a refill is taken.
// Latency: s_iss to m_rd_req_valid 2 cycles (sizing register, issue FIFO); last beat of a
// segment to m_land_valid 0 cycles (the beat is held on s_rd_data until m_land_ready).
// Handshakes: s_iss has no ready: the cache's credits (REFILL_OUT refills from decision to last
// segment) reserve room in both FIFOs. m_land is valid/ready; s_rd_data_ready follows
// m_land_ready on a segment's last beat.
`default_nettype none

`include "omr_defs.vh"

module omr_desc_refill #(
    parameter DATA_W     = 512,
    parameter CELL_W     = 8,
    parameter OWN_W      = 6,
    parameter SEQ_W      = 5,
    parameter CNT_W      = 4,
    parameter REFILL_OUT = 16
) (
    // Clock and reset
    input  wire                      clk,
    input  wire                      rst,
    // Refill decided by the cache's stage 2 (no ready: room reserved by credits)
    input  wire                      s_iss_valid,
    input  wire [        CELL_W-1:0] s_iss_cell,
    input  wire [         OWN_W-1:0] s_iss_owner,
    input  wire [         SEQ_W-1:0] s_iss_seq,
    input  wire [`OMR_SEG_IDX_W-1:0] s_iss_start,
    input  wire [         CNT_W-1:0] s_iss_free,
    input  wire [`OMR_SEG_IDX_W-1:0] s_iss_sq_pi,
    input  wire [   `OMR_ADDR_W-1:0] s_iss_sq_base,
    input  wire [               3:0] s_iss_sq_log,
    // DMA read client: refill requests
    output wire                      m_rd_req_valid,
    input  wire                      m_rd_req_ready,
    output wire [   `OMR_ADDR_W-1:0] m_rd_req_addr,
    output wire [`OMR_DMA_LEN_W-1:0] m_rd_req_len,
    output wire [`OMR_DMA_TAG_W-1:0] m_rd_req_tag,
    // DMA read client: refill data, in request order
    input  wire                      s_rd_data_valid,
    output wire                      s_rd_data_ready,
    input  wire [        DATA_W-1:0] s_rd_data_data,
    input  wire                      s_rd_data_last,
    input  wire [`OMR_DMA_TAG_W-1:0] s_rd_data_tag,
    input  wire                      s_rd_data_err,
    // Landed segments to the cache's stage 1
    output wire                      m_land_valid,
    input  wire                      m_land_ready,
    output wire [        CELL_W-1:0] m_land_cell,
    output wire [         OWN_W-1:0] m_land_owner,
    output wire [         SEQ_W-1:0] m_land_seq,
    output wire [`OMR_SEG_IDX_W-1:0] m_land_idx,
    output wire [    `OMR_SEG_W-1:0] m_land_data,
    output wire [               2:0] m_land_nseg,
    output wire                      m_land_err,
    output wire                      m_land_last,
    // Last segment of a refill taken (credit return)
    output wire                      refill_done
);

    localparam SEG_W = `OMR_SEG_W;
    localparam SQ_W = `OMR_SEG_IDX_W;
    localparam TAG_W = `OMR_DMA_TAG_W;
    localparam ADDR_W = `OMR_ADDR_W;
    localparam BEATS = SEG_W / DATA_W;
    localparam BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
    localparam ROUT_W = $clog2(REFILL_OUT + 1);
    localparam SLOTS = 1 << (CNT_W - 1);
    localparam [CNT_W-1:0] SLOTS_C = SLOTS[CNT_W-1:0];
    localparam [SQ_W:0] SLOTS_17 = SLOTS[SQ_W:0];
    // Tracking entry: cell, owner, sequence, first SQ index, segments
    localparam TRK_W = CELL_W + OWN_W + SEQ_W + SQ_W + CNT_W;
    localparam ISS_W = ADDR_W + TRK_W;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (DATA_W * BEATS != SEG_W || BEATS > 8) begin : g_bad_data_w
            omr_param_error_desc_refill_data_w u_error ();
        end
        if (CNT_W < 2 || CNT_W > 4 || REFILL_OUT < 2) begin : g_bad_sizes
            omr_param_error_desc_refill_sizes u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Sizing stage: free slots, segments the SQ holds, segments to the ring end
    // ---------------------------------------------------------------------------------------------
    reg              sz_valid_reg;
    reg [CELL_W-1:0] sz_cell_reg;
    reg [ OWN_W-1:0] sz_owner_reg;
    reg [ SEQ_W-1:0] sz_seq_reg;
    reg [  SQ_W-1:0] sz_start_reg;
    reg [ CNT_W-1:0] sz_free_reg;
    reg [  SQ_W-1:0] sz_sq_pi_reg;
    reg [ADDR_W-1:0] sz_sq_base_reg;
    reg [       3:0] sz_sq_log_reg;

    always @(posedge clk) begin
        if (rst) begin
            sz_valid_reg <= 1'b0;
        end else begin
            sz_valid_reg <= s_iss_valid;
        end
    end

    always @(posedge clk) begin
        if (s_iss_valid) begin
            sz_cell_reg    <= s_iss_cell;
            sz_owner_reg   <= s_iss_owner;
            sz_seq_reg     <= s_iss_seq;
            sz_start_reg   <= s_iss_start;
            sz_free_reg    <= s_iss_free;
            sz_sq_pi_reg   <= s_iss_sq_pi;
            sz_sq_base_reg <= s_iss_sq_base;
            sz_sq_log_reg  <= s_iss_sq_log;
        end
    end

    wire [SQ_W-1:0] ring_mask = ~({SQ_W{1'b1}} << sz_sq_log_reg);
    wire [SQ_W-1:0] ring_pos = sz_start_reg & ring_mask;
    wire [SQ_W:0] to_end = {1'b0, ring_mask} - {1'b0, ring_pos} + 1'b1;
    wire [SQ_W-1:0] sq_avail = sz_sq_pi_reg - sz_start_reg;
    wire [CNT_W-1:0] to_end_c = (to_end > SLOTS_17) ? SLOTS_C : to_end[CNT_W-1:0];
    wire [CNT_W-1:0] avail_c = ({1'b0, sq_avail} > SLOTS_17) ? SLOTS_C : sq_avail[CNT_W-1:0];
    wire [CNT_W-1:0] n_a = (to_end_c < avail_c) ? to_end_c : avail_c;
    wire [CNT_W-1:0] n_refill = (n_a < sz_free_reg) ? n_a : sz_free_reg;
    wire [ADDR_W-1:0] refill_addr = sz_sq_base_reg + {{(ADDR_W - SQ_W - 6) {1'b0}}, ring_pos, 6'd0};

    // ---------------------------------------------------------------------------------------------
    // Issue FIFO to the DMA read client and the tracking FIFO of issued refills; both hold up to
    // REFILL_OUT entries, which the cache's credits reserve
    // ---------------------------------------------------------------------------------------------
    wire iss_s_ready;
    wire [ISS_W-1:0] iss_m_data;
    wire [ROUT_W-1:0] iss_level;
    reg [TAG_W-1:0] refill_tag_reg;
    wire rd_req_fire = m_rd_req_valid && m_rd_req_ready;
    wire trk_s_ready;
    wire trk_m_valid;
    wire [TRK_W-1:0] trk_m_data;
    wire trk_pop;
    wire [ROUT_W-1:0] trk_level;

    omr_fifo_sync #(
        .WIDTH(ISS_W),
        .DEPTH(REFILL_OUT)
    ) u_issue_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(sz_valid_reg),
        .s_ready(iss_s_ready),
        .s_data ({refill_addr, sz_cell_reg, sz_owner_reg, sz_seq_reg, sz_start_reg, n_refill}),
        .m_valid(m_rd_req_valid),
        .m_ready(m_rd_req_ready),
        .m_data (iss_m_data),
        .level  (iss_level)
    );

    wire [CNT_W-1:0] iss_nseg = iss_m_data[CNT_W-1:0];

    assign m_rd_req_addr = iss_m_data[ISS_W-1-:ADDR_W];
    assign m_rd_req_len  = {{(`OMR_DMA_LEN_W - CNT_W - 6) {1'b0}}, iss_nseg, 6'd0};
    assign m_rd_req_tag  = refill_tag_reg;

    always @(posedge clk) begin
        if (rst) begin
            refill_tag_reg <= {TAG_W{1'b0}};
        end else if (rd_req_fire) begin
            refill_tag_reg <= refill_tag_reg + 1'b1;
        end
    end

    omr_fifo_sync #(
        .WIDTH(TRK_W),
        .DEPTH(REFILL_OUT)
    ) u_track_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(rd_req_fire),
        .s_ready(trk_s_ready),
        .s_data (iss_m_data[TRK_W-1:0]),
        .m_valid(trk_m_valid),
        .m_ready(trk_pop),
        .m_data (trk_m_data),
        .level  (trk_level)
    );

    // ---------------------------------------------------------------------------------------------
    // Refill data: the tracking FIFO head describes the returning refill; beats are gathered
    // into a segment, and a complete segment is offered to the cache
    // ---------------------------------------------------------------------------------------------
    wire [CELL_W-1:0] trk_cell = trk_m_data[TRK_W-1-:CELL_W];
    wire [ OWN_W-1:0] trk_owner = trk_m_data[SEQ_W+SQ_W+CNT_W+:OWN_W];
    wire [ SEQ_W-1:0] trk_seq = trk_m_data[SQ_W+CNT_W+:SEQ_W];
    wire [  SQ_W-1:0] trk_start = trk_m_data[CNT_W+:SQ_W];
    wire [ CNT_W-1:0] trk_nseg = trk_m_data[CNT_W-1:0];

    reg  [ CNT_W-1:0] land_seg_reg;
    reg  [BEAT_W-1:0] land_beat_reg;
    reg               asm_err_reg;
    wire [ SEG_W-1:0] land_data;
    wire              land_beat_last;
    wire              land_fire = m_land_valid && m_land_ready;
    wire              land_last_seg = (land_seg_reg == trk_nseg - 1'b1);
    wire              beat_fire = s_rd_data_valid && s_rd_data_ready;

    generate
        if (BEATS > 1) begin : g_assemble
            // Beats 0 .. BEATS-2 of a segment wait here; the last beat completes it
            reg [SEG_W-DATA_W-1:0] asm_data_reg;
            localparam integer LAST_BEAT_I = BEATS - 1;
            localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_I[BEAT_W-1:0];

            assign land_beat_last = (land_beat_reg == LAST_BEAT);
            assign land_data      = {s_rd_data_data, asm_data_reg};

            always @(posedge clk) begin
                if (beat_fire && !land_beat_last) begin
                    asm_data_reg <= {s_rd_data_data, asm_data_reg[SEG_W-DATA_W-1:DATA_W]};
                end
            end
        end else begin : g_no_assemble
            assign land_beat_last = 1'b1;
            assign land_data      = s_rd_data_data;
        end
    endgenerate

    assign s_rd_data_ready = trk_m_valid && (!land_beat_last || m_land_ready);

    always @(posedge clk) begin
        if (rst) begin
            land_seg_reg  <= {CNT_W{1'b0}};
            land_beat_reg <= {BEAT_W{1'b0}};
            asm_err_reg   <= 1'b0;
        end else if (beat_fire) begin
            if (land_beat_last) begin
                land_beat_reg <= {BEAT_W{1'b0}};
                asm_err_reg   <= 1'b0;
                land_seg_reg  <= land_last_seg ? {CNT_W{1'b0}} : land_seg_reg + 1'b1;
            end else begin
                land_beat_reg <= land_beat_reg + 1'b1;
                asm_err_reg   <= asm_err_reg || s_rd_data_err;
            end
        end
    end

    assign trk_pop = land_fire && land_last_seg;

    // WQE length the segment gives if it is a control segment: 0 and values above the largest
    // WQE count as 1 (the segmenter then reports the WQE as invalid)
    wire [7:0] nseg_field = land_data[`OMR_WQE_NSEG_LSB+:8];
    wire       nseg_ok = (nseg_field != 8'd0) && (nseg_field <= `OMR_WQE_MAX_SEG);

    assign m_land_valid = s_rd_data_valid && trk_m_valid && land_beat_last;
    assign m_land_cell  = trk_cell;
    assign m_land_owner = trk_owner;
    assign m_land_seq   = trk_seq;
    assign m_land_idx   = trk_start + {{(SQ_W - CNT_W) {1'b0}}, land_seg_reg};
    assign m_land_data  = land_data;
    assign m_land_nseg  = nseg_ok ? nseg_field[2:0] : 3'd1;
    assign m_land_err   = asm_err_reg || s_rd_data_err;
    assign m_land_last  = land_last_seg;
    assign refill_done  = trk_pop;

    wire unused_ok = &{1'b0, s_rd_data_last, s_rd_data_tag, trk_level, iss_level, iss_s_ready,
        trk_s_ready};

endmodule

`default_nettype wire
