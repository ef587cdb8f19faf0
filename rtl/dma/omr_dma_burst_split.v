// omr_dma_burst_split: splits one DMA request (byte address, length 1..2^(LEN_W-1)) into AXI4
// INCR bursts that never cross a BOUND_BYTES-aligned boundary (BOUND_BYTES <= 1024, so no burst
// is longer than 1 KB or crosses 4 KB). Each burst is given as its beat-aligned address, its beat
// count (1..BOUND_BYTES/(DATA_W/8)) and whether it is the request's last. s_user travels with
// every burst of its request on m_user.
// Handshakes: valid/ready. One burst per cycle; a new request loads in the cycle its predecessor's
// last burst is taken, so back-to-back requests lose no cycle. With READY_REG = 1, s_ready is a
// register (high while no request is held; no path from m_ready), and a new request loads one
// cycle after its predecessor's last burst is taken.
// Latency: the first burst of a request is on m_ the cycle after s_ accepts it; m_ is
// combinational from registers (place a register slice behind it).
`default_nettype none
`include "omr_defs.vh"

module omr_dma_burst_split #(
    parameter integer DATA_W      = 512,
    parameter integer BOUND_BYTES = 1024,
    parameter integer LEN_W       = 13,
    parameter integer USER_W      = 1,
    parameter integer READY_REG   = 0
) (
    // Clock and reset
    input  wire                                        clk,
    input  wire                                        rst,
    // Request
    input  wire                                        s_valid,
    output wire                                        s_ready,
    input  wire [                     `OMR_ADDR_W-1:0] s_addr,
    input  wire [                           LEN_W-1:0] s_len,
    input  wire [                          USER_W-1:0] s_user,
    // Bursts
    output wire                                        m_valid,
    input  wire                                        m_ready,
    output wire [                     `OMR_ADDR_W-1:0] m_addr,
    output wire [$clog2(BOUND_BYTES/(DATA_W/8)+1)-1:0] m_beats,
    output wire                                        m_last,
    output wire [                          USER_W-1:0] m_user
);

    localparam integer BB = DATA_W / 8;
    localparam integer LBB = $clog2(BB);
    localparam integer LB = $clog2(BOUND_BYTES);
    localparam integer BEATS_W = $clog2(BOUND_BYTES / BB + 1);

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((BOUND_BYTES & (BOUND_BYTES - 1)) != 0 || BOUND_BYTES > `OMR_AXI_MAX_BURST_BYTES)
        begin : g_bad_bound
            omr_param_error_dma_burst_split_bound u_error ();
        end
        if (BOUND_BYTES < 2 * BB) begin : g_bad_bound_beats
            omr_param_error_dma_burst_split_bound_below_two_beats u_error ();
        end
        if ((DATA_W & (DATA_W - 1)) != 0 || DATA_W < 64) begin : g_bad_data_w
            omr_param_error_dma_burst_split_data_w u_error ();
        end
        if (USER_W < 1 || LEN_W < 2) begin : g_bad_width
            omr_param_error_dma_burst_split_width u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // State: the part of the current request not yet issued. At load the request's last byte
    // offset within its first block is computed once (one adder); per burst only the beat
    // count is formed (one small subtraction).
    // ---------------------------------------------------------------------------------------------
    localparam integer BLK_W = LEN_W + 1 - LB;

    reg active_reg;
    reg active_next;
    reg [`OMR_ADDR_W-1:0] addr_reg;
    reg [BLK_W-1:0] blk_left_reg;  // blocks after the current one
    reg [LB-LBB-1:0] end_beat_reg;  // beat of the request's last byte in its last block
    reg [USER_W-1:0] user_reg;

    // Offset of the request's last byte from the start of its first block
    wire [LEN_W:0] span = {{(LEN_W + 1 - LB) {1'b0}}, s_addr[LB-1:0]} + {1'b0, s_len} - 1'b1;
    wire [LBB-1:0] span_lo_unused = span[LBB-1:0];
    // Bursts start at a beat boundary: the byte offset within the beat is not needed
    wire [LBB-1:0] addr_lo_unused = addr_reg[LBB-1:0];

    wire fits = (blk_left_reg == {BLK_W{1'b0}});
    wire [LB-LBB-1:0] first_beat = addr_reg[LB-1:LBB];
    wire [LB-LBB-1:0] last_beat = fits ? end_beat_reg : {(LB - LBB) {1'b1}};
    wire [LB-LBB-1:0] beats_m1 = last_beat - first_beat;

    wire take_burst = active_reg && m_ready;
    wire load = s_valid && s_ready;

    assign s_ready = (READY_REG != 0) ? !active_reg : (!active_reg || (m_ready && fits));
    assign m_valid = active_reg;
    assign m_addr  = {addr_reg[`OMR_ADDR_W-1:LBB], {LBB{1'b0}}};
    assign m_beats = {{(BEATS_W - (LB - LBB)) {1'b0}}, beats_m1} + 1'b1;
    assign m_last  = fits;
    assign m_user  = user_reg;

    always @* begin
        active_next = active_reg;
        if (load) begin
            active_next = 1'b1;
        end else if (take_burst && fits) begin
            active_next = 1'b0;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            active_reg <= 1'b0;
        end else begin
            active_reg <= active_next;
        end
    end

    // A burst that does not end the request ends at the boundary: the next one starts there
    always @(posedge clk) begin
        if (load) begin
            addr_reg     <= s_addr;
            blk_left_reg <= span[LEN_W:LB];
            end_beat_reg <= span[LB-1:LBB];
            user_reg     <= s_user;
        end else if (take_burst && !fits) begin
            addr_reg     <= {addr_reg[`OMR_ADDR_W-1:LB] + 1'b1, {LB{1'b0}}};
            blk_left_reg <= blk_left_reg - 1'b1;
        end
    end

endmodule

`default_nettype wire
