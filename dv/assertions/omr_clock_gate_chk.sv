// omr_clock_gate_chk: bound checker of omr_clock_gate.
// gclk is low through every low phase of clk, and high through a high phase exactly when the
// enable (en or test_en) was high at that phase's rising edge. Sampled at the falling edge
// (value over the high phase) and at the rising edge (value over the low phase).
`default_nettype none

module omr_clock_gate_chk (
    input wire clk,
    input wire en,
    input wire test_en,
    input wire gclk
);

    // Enable as captured at the last rising edge of clk
    logic enable_at_rise = 1'b0;
    bit   started = 1'b0;

    always @(posedge clk) begin
        enable_at_rise <= en || test_en;
        started        <= 1'b1;
    end


    a_low_phase :
    assert property (@(posedge clk) started |-> !gclk)
    else $error("omr_clock_gate: gclk high during a low phase of clk");

    a_high_phase :
    assert property (@(negedge clk) started |-> (gclk == enable_at_rise))
    else $error("omr_clock_gate: gclk does not follow the enable captured at the rising edge");

endmodule

bind omr_clock_gate omr_clock_gate_chk u_omr_clock_gate_chk (.*);

`default_nettype wire
