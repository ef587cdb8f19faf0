// omr_ram_sp_chk: bound checker of omr_ram_sp.
// Checks that the port is used within its range and that rdata changes only after a read.
`default_nettype none

module omr_ram_sp_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256
) (
    input wire                     clk,
    input wire                     en,
    input wire                     we,
    input wire [$clog2(DEPTH)-1:0] addr,
    input wire [        WIDTH-1:0] rdata
);

    // The RAM has no reset: the first clock edge, at which the caller's control registers still
    // hold power-up values, is not checked
    bit started = 1'b0;

    always @(posedge clk) begin
        started <= 1'b1;
    end

    // The address of an access is in range (no check for unknown controls: a two-state
    // simulation cannot see them)

    a_addr_range :
    assert property (@(posedge clk) disable iff (!started) en |-> (int'(addr) < DEPTH))
    else $error("omr_ram_sp: addr %0d beyond DEPTH %0d", addr, DEPTH);

    // rdata holds in every cycle after one without a read
    a_rdata_hold :
    assert property (@(posedge clk) disable iff (!started) !(en && !we) |=> $stable(rdata))
    else $error("omr_ram_sp: rdata changed without a read");

endmodule

bind omr_ram_sp omr_ram_sp_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_omr_ram_sp_chk (.*);

`default_nettype wire
