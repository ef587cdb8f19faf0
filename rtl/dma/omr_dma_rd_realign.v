// omr_dma_rd_realign: the read reorder buffer's realigner, shared by all read clients. Turns a
// client's memory-aligned beats, already rotated down by the request's start offset o, into
// packed beats (byte 0 of the request at byte 0 of the first beat): packed beat k is the low
// DATA_W/8 - o bytes of rotated raw beat k (held from the client's previous step) and the top o
// bytes of rotated raw beat k + 1. One hold register per client keeps the client's last rotated
// raw beat, so steps of different clients may interleave; a client marked in RD_ALIGNED (its
// requests start at a beat boundary) has none. The first raw step of a request with
// o != 0 only fills the hold register; a flush step (no raw beat) emits the held bytes as the last
// packed beat. Bytes past the request's end in its last beat are zero.
// err of a packed beat: any raw beat that contributed bytes to it had SLVERR or DECERR.
// Latency: combinational from the step inputs to m_ (the caller's FIFOs register it); the hold
// register updates at the clock edge. One step per cycle.
`default_nettype none
`include "omr_defs.vh"

module omr_dma_rd_realign #(
    parameter integer              DATA_W     = 512,
    parameter integer              NUM_RD     = 3,
    // Clients whose requests start at a beat boundary: they never take bytes from a hold
    // register, so they have none
    parameter         [NUM_RD-1:0] RD_ALIGNED = {NUM_RD{1'b0}}
) (
    // Clock
    input  wire                      clk,
    // Release step (s_valid: a step this cycle, of client s_client)
    input  wire                      s_valid,
    input  wire [$clog2(NUM_RD)-1:0] s_client,
    input  wire                      s_raw,        // carries a raw beat (0: flush step)
    input  wire                      s_produces,   // emits a packed beat
    input  wire                      s_last,       // emits the request's last packed beat
    input  wire                      s_off_zero,   // the request starts at byte 0 of a beat
    input  wire [        DATA_W-1:0] s_rot,        // raw beat rotated down by the start offset
    input  wire                      s_err,        // raw beat had an error response
    input  wire [      DATA_W/8-1:0] s_hold_mask,  // lanes taken from the hold register
    input  wire [      DATA_W/8-1:0] s_keep_mask,  // lanes within the request on its last beat
    input  wire [`OMR_DMA_TAG_W-1:0] s_tag,
    // Packed beat to the output FIFO of client c (m_valid[c])
    output wire [        NUM_RD-1:0] m_valid,
    output wire [        DATA_W-1:0] m_data,
    output wire                      m_last,
    output wire [`OMR_DMA_TAG_W-1:0] m_tag,
    output wire                      m_err
);

    localparam integer BB = DATA_W / 8;

    // Hold registers, client c at [c*DATA_W +: DATA_W]; datapath registers, no reset
    wire    [NUM_RD*DATA_W-1:0] hold_reg;
    wire    [       NUM_RD-1:0] hold_err_reg;

    reg     [       DATA_W-1:0] hold;
    reg                         hold_err;
    wire    [       DATA_W-1:0] merged;

    // Hold register of the stepping client (a NUM_RD-input select)
    integer                     i;
    always @* begin
        hold     = hold_reg[DATA_W-1:0];
        hold_err = hold_err_reg[0];
        for (i = 1; i < NUM_RD; i = i + 1) begin
            if (s_client == i[$clog2(NUM_RD)-1:0]) begin
                hold     = hold_reg[i*DATA_W+:DATA_W];
                hold_err = hold_err_reg[i];
            end
        end
    end

    genvar k;
    genvar c;
    generate
        for (k = 0; k < BB; k = k + 1) begin : g_lane
            wire take_hold = !s_off_zero && s_hold_mask[k];
            wire keep = !s_last || s_keep_mask[k];
            assign merged[8*k+:8] = (take_hold ? hold[8*k+:8] : s_rot[8*k+:8]) & {8{keep}};
        end

        for (c = 0; c < NUM_RD; c = c + 1) begin : g_hold
            wire step = s_valid && (s_client == c);

            assign m_valid[c] = step && s_produces;

            if (RD_ALIGNED[c]) begin : g_aligned
                // s_off_zero is always set for this client: the hold is never read
                assign hold_reg[c*DATA_W+:DATA_W] = {DATA_W{1'b0}};
                assign hold_err_reg[c]            = 1'b0;
            end else begin : g_unaligned
                reg [DATA_W-1:0] data_reg;
                reg              err_reg;

                always @(posedge clk) begin
                    if (step && s_raw) begin
                        data_reg <= s_rot;
                        err_reg  <= s_err;
                    end
                end

                assign hold_reg[c*DATA_W+:DATA_W] = data_reg;
                assign hold_err_reg[c]            = err_reg;
            end
        end
    endgenerate

    assign m_data = merged;
    assign m_last = s_last;
    assign m_tag  = s_tag;
    assign m_err  = s_off_zero ? s_err : (hold_err || (s_raw && s_err));

endmodule

`default_nettype wire
