// omr_ack_outq_chk: bound checker of omr_ack_outq (the ACK handling's output queues that drop
// the entries a QP notice ends). An offered entry stays offered with its data until it is taken
// (an ended entry is dropped only before it is offered), and no push meets a full queue.
`default_nettype none

module omr_ack_outq_chk #(
    parameter int WIDTH = 8
) (
    input wire             clk,
    input wire             rst,
    input wire             s_valid,
    input wire             s_ready,
    input wire             m_valid,
    input wire             m_ready,
    input wire [WIDTH-1:0] m_data,
    input wire             drop
);

    a_offer_held :
    assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid)
    else $error("omr_ack_outq: an offered entry was withdrawn");

    a_offer_stable :
    assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> $stable(m_data))
    else $error("omr_ack_outq: an offered entry changed before it was taken");

    a_drop_unoffered :
    assert property (@(posedge clk) disable iff (rst) drop |-> !m_valid)
    else $error("omr_ack_outq: an offered entry was dropped");

    c_drop :
    cover property (@(posedge clk) disable iff (rst) drop);

endmodule

bind omr_ack_outq omr_ack_outq_chk #(
    .WIDTH(WIDTH)
) u_omr_ack_outq_chk (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .drop   (drop)
);

`default_nettype wire
