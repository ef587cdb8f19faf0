// omr_ram_1r1w: one-read-port, one-write-port synchronous RAM technology wrapper, DEPTH words
// of WIDTH bits, one clock.
// Write: wr_en writes wr_data to word wr_addr at the clock edge.
// Read: rd_en reads word rd_addr; rd_data is registered, carries the word the cycle after rd_en
// and holds its value in every other cycle. Contents are not reset.
// Hazard: a read and a write of the same word in one cycle return the OLD word; a caller that
// needs the new one bypasses it. Both addresses must be below DEPTH when their enable is high.
// Implementation: omr_ram_2c with both ports on clk: a behavioural array by default; with
// OMR_ASAP7_MACROS defined and WIDTH*DEPTH above MACRO_MIN_BITS (4,096 by default; a caller
// following the RAM policy of about 1 Kbit passes a smaller value), tiled from the ASAP7
// fakeregfile macro of smallest total area (omr_ram_2c's header).
`default_nettype none

module omr_ram_1r1w #(
    parameter WIDTH          = 32,
    parameter DEPTH          = 256,
    // Arrays of more bits than this are built from macros (with OMR_ASAP7_MACROS); the default
    // is the flow's SYNTH_MEMORY_MAX_BITS, the largest array it takes in flops
    parameter MACRO_MIN_BITS = 4096
) (
    // Clock
    input  wire                     clk,
    // Write port
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    // Read port
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

    omr_ram_2c #(
        .WIDTH         (WIDTH),
        .DEPTH         (DEPTH),
        .MACRO_MIN_BITS(MACRO_MIN_BITS)
    ) u_ram (
        .wr_clk (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_clk (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );

endmodule

`default_nettype wire
