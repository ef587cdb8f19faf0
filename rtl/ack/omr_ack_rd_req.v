// omr_ack_rd_req: WQE re-read requests of the requester ACK handling to its DMA read client.
// Stage 1 registers the job's request (slot, masked SQ index of the first segment, segment
// count, SQ base in 64-byte units); stage 2 registers the DMA request: address = (base + index)
// x 64, length = segments x 64, tag = slot. A request never crosses the ring's end (the job table
// bounds the count), so its segments are contiguous in memory.
// Latency: two cycles from s_valid to m_rd_req_valid. Handshakes: valid/ready on both sides;
// s_ready is high while stage 1 is empty or moves on in the cycle.
`default_nettype none
`include "omr_defs.vh"

module omr_ack_rd_req #(
    // Slot index width
    parameter SLOT_W = 3
) (
    // Clock and reset
    input  wire                      clk,
    input  wire                      rst,
    // Requests from the job table
    input  wire                      s_valid,
    output wire                      s_ready,
    input  wire [        SLOT_W-1:0] s_slot,
    input  wire [`OMR_SEG_IDX_W-1:0] s_idx,
    input  wire [               4:0] s_nseg,
    input  wire [   `OMR_ADDR_W-7:0] s_base,
    // DMA read client requests
    output wire                      m_rd_req_valid,
    input  wire                      m_rd_req_ready,
    output wire [   `OMR_ADDR_W-1:0] m_rd_req_addr,
    output wire [`OMR_DMA_LEN_W-1:0] m_rd_req_len,
    output wire [`OMR_DMA_TAG_W-1:0] m_rd_req_tag
);

    localparam BASE_W = `OMR_ADDR_W - 6;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((SLOT_W < 1) || (SLOT_W > `OMR_DMA_TAG_W)) begin : g_bad_slot_w
            omr_param_error_ack_rd_req_slot_w u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Stage 1: the job's request
    // ---------------------------------------------------------------------------------------------
    reg                       s1_valid_reg;
    reg  [        SLOT_W-1:0] s1_slot_reg;
    reg  [`OMR_SEG_IDX_W-1:0] s1_idx_reg;
    reg  [               4:0] s1_nseg_reg;
    reg  [        BASE_W-1:0] s1_base_reg;
    reg                       s2_valid_reg;
    wire                      s2_free = !s2_valid_reg || m_rd_req_ready;
    wire                      s1_move = s1_valid_reg && s2_free;

    assign s_ready = !s1_valid_reg || s2_free;

    always @(posedge clk) begin
        if (rst) begin
            s1_valid_reg <= 1'b0;
        end else if (s_valid && s_ready) begin
            s1_valid_reg <= 1'b1;
        end else if (s1_move) begin
            s1_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (s_valid && s_ready) begin
            s1_slot_reg <= s_slot;
            s1_idx_reg  <= s_idx;
            s1_nseg_reg <= s_nseg;
            s1_base_reg <= s_base;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Stage 2: address and length
    // ---------------------------------------------------------------------------------------------
    reg [BASE_W-1:0] s2_seg_reg;
    reg [       4:0] s2_nseg_reg;
    reg [SLOT_W-1:0] s2_slot_reg;

    always @(posedge clk) begin
        if (rst) begin
            s2_valid_reg <= 1'b0;
        end else if (s1_move) begin
            s2_valid_reg <= 1'b1;
        end else if (m_rd_req_ready) begin
            s2_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (s1_move) begin
            s2_seg_reg  <= s1_base_reg + {{(BASE_W - `OMR_SEG_IDX_W) {1'b0}}, s1_idx_reg};
            s2_nseg_reg <= s1_nseg_reg;
            s2_slot_reg <= s1_slot_reg;
        end
    end

    assign m_rd_req_valid = s2_valid_reg;
    assign m_rd_req_addr  = {s2_seg_reg, 6'd0};
    assign m_rd_req_len   = {{(`OMR_DMA_LEN_W - 11) {1'b0}}, s2_nseg_reg, 6'd0};
    assign m_rd_req_tag   = {{(`OMR_DMA_TAG_W - SLOT_W) {1'b0}}, s2_slot_reg};

endmodule

`default_nettype wire
