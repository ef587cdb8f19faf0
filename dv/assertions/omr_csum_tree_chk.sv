// omr_csum_tree_chk: bound assertions for omr_csum_tree. Input framing (s_first opens a
// packet, s_last closes it; any keep mask is legal) and the fixed latency from each s_last
// beat to m_valid.
module omr_csum_tree_chk #(
    parameter int DATA_W  = 512,
    parameter int LATENCY = 4
) (
    input logic                clk,
    input logic                rst,
    input logic                s_valid,
    input logic                s_first,
    input logic                s_last,
    input logic [DATA_W/8-1:0] s_keep,
    input logic                m_valid,
    input logic [        15:0] m_sum
);

    logic        in_packet;
    int unsigned cycles_out_of_reset;

    always_ff @(posedge clk) begin
        if (rst) begin
            in_packet           <= 1'b0;
            cycles_out_of_reset <= 0;
        end else begin
            if (s_valid) begin
                in_packet <= !s_last;
            end
            if (cycles_out_of_reset <= LATENCY) begin
                cycles_out_of_reset <= cycles_out_of_reset + 1;
            end
        end
    end

    a_first_outside_packet :
    assert property (@(posedge clk) disable iff (rst) s_valid && s_first |-> !in_packet)
    else $error("omr_csum_tree_chk: s_first inside a packet");

    a_continue_inside_packet :
    assert property (@(posedge clk) disable iff (rst) s_valid && !s_first |-> in_packet)
    else $error("omr_csum_tree_chk: beat without s_first outside a packet");


    a_result_after_latency :
    assert property (@(posedge clk) disable iff (rst) s_valid && s_last |-> ##LATENCY m_valid)
    else $error("omr_csum_tree_chk: no result LATENCY cycles after s_last");

    a_no_spurious_result :
    assert property (@(posedge clk) disable iff (rst)
      m_valid && (cycles_out_of_reset > LATENCY) |-> $past(
        s_valid && s_last, LATENCY
    ))
    else $error("omr_csum_tree_chk: result without a packet end LATENCY cycles before");

    // rst at the previous clock edge (0 before the first edge: until that edge the registers of
    // a synchronous reset still hold their random initial values)
    bit rst_d = 1'b0;
    always @(posedge clk) rst_d <= rst;

    // m_valid low from the second reset cycle on (replaces a check for an unknown sum, which a
    // two-state simulation cannot see)
    a_reset_idle :
    assert property (@(posedge clk) rst && rst_d |-> !m_valid)
    else $error("omr_csum_tree_chk: result valid in reset");

endmodule

bind omr_csum_tree omr_csum_tree_chk #(
    .DATA_W (DATA_W),
    .LATENCY(LATENCY)
) u_omr_csum_tree_chk (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_first(s_first),
    .s_last (s_last),
    .s_keep (s_keep),
    .m_valid(m_valid),
    .m_sum  (m_sum)
);
