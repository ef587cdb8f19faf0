// omr_ram_1r1w_chk: bound checker of omr_ram_1r1w.
// Checks that both ports are used within range and that rd_data changes only after a read.
`default_nettype none

module omr_ram_1r1w_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256
) (
    input wire                     clk,
    input wire                     wr_en,
    input wire [$clog2(DEPTH)-1:0] wr_addr,
    input wire                     rd_en,
    input wire [$clog2(DEPTH)-1:0] rd_addr,
    input wire [        WIDTH-1:0] rd_data
);

    // The RAM has no reset: the first clock edge, at which the caller's control registers still
    // hold power-up values, is not checked
    bit started = 1'b0;

    always @(posedge clk) begin
        started <= 1'b1;
    end

    // (No check for unknown enables or addresses: a two-state simulation cannot see them.)

    a_wr_addr_range :
    assert property (@(posedge clk) disable iff (!started) wr_en |-> (int'(wr_addr) < DEPTH))
    else $error("omr_ram_1r1w: wr_addr %0d beyond DEPTH %0d", wr_addr, DEPTH);

    a_rd_addr_range :
    assert property (@(posedge clk) disable iff (!started) rd_en |-> (int'(rd_addr) < DEPTH))
    else $error("omr_ram_1r1w: rd_addr %0d beyond DEPTH %0d", rd_addr, DEPTH);

    // rd_data holds in every cycle after one without a read
    a_rd_data_hold :
    assert property (@(posedge clk) disable iff (!started) !rd_en |=> $stable(rd_data))
    else $error("omr_ram_1r1w: rd_data changed without a read");

    // A read and a write of one word in one cycle (old word returned): the caller's bypass case
    c_same_word :
    cover property (@(posedge clk) disable iff (!started) wr_en && rd_en && (wr_addr == rd_addr));

endmodule

bind omr_ram_1r1w omr_ram_1r1w_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_omr_ram_1r1w_chk (.*);

`default_nettype wire
