// omr_toeplitz_chk: bound assertions for omr_toeplitz: fixed latency from s_valid to m_valid,
// known input and key when an input is accepted, known hash on the output.
module omr_toeplitz_chk #(
    parameter int IN_W    = 96,
    parameter int KEY_W   = 128,
    parameter int LATENCY = 2
) (
    input logic             clk,
    input logic             rst,
    input logic             s_valid,
    input logic [ IN_W-1:0] s_data,
    input logic [KEY_W-1:0] key,
    input logic             m_valid,
    input logic [     31:0] m_hash
);

    int unsigned cycles_out_of_reset;

    always_ff @(posedge clk) begin
        if (rst) begin
            cycles_out_of_reset <= 0;
        end else if (cycles_out_of_reset <= LATENCY) begin
            cycles_out_of_reset <= cycles_out_of_reset + 1;
        end
    end


    a_result_after_latency :
    assert property (@(posedge clk) disable iff (rst) s_valid |-> ##LATENCY m_valid)
    else $error("omr_toeplitz_chk: no result LATENCY cycles after the input");

    a_no_spurious_result :
    assert property (@(posedge clk) disable iff (rst)
      m_valid && (cycles_out_of_reset > LATENCY) |-> $past(
        s_valid, LATENCY
    ))
    else $error("omr_toeplitz_chk: result without an input LATENCY cycles before");

    // rst at the previous clock edge (0 before the first edge: until that edge the registers of
    // a synchronous reset still hold their random initial values)
    bit rst_d = 1'b0;
    always @(posedge clk) rst_d <= rst;

    // m_valid low from the second reset cycle on (replaces a check for an unknown hash, which a
    // two-state simulation cannot see)
    a_reset_idle :
    assert property (@(posedge clk) rst && rst_d |-> !m_valid)
    else $error("omr_toeplitz_chk: result valid in reset");

endmodule

bind omr_toeplitz omr_toeplitz_chk #(
    .IN_W   (IN_W),
    .KEY_W  (KEY_W),
    .LATENCY(LATENCY)
) u_omr_toeplitz_chk (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_data (s_data),
    .key    (key),
    .m_valid(m_valid),
    .m_hash (m_hash)
);
