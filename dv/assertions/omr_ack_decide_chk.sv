// omr_ack_decide_chk: bound checker of omr_ack_decide. The room rule keeps every output FIFO's
// s_ready high at a push (nothing is dropped); a write-back and a read are never loaded in the
// same cycle.
`default_nettype none

module omr_ack_decide_chk (
    input wire clk,
    input wire rst,
    input wire wake_push,
    input wire wake_fifo_ready,
    input wire tmr_push,
    input wire tmr_fifo_ready,
    input wire err_push,
    input wire err_fifo_ready,
    input wire fin_load,
    input wire rd_load
);

    a_wake_room :
    assert property (@(posedge clk) disable iff (rst) wake_push |-> wake_fifo_ready)
    else $error("omr_ack_decide: wake pushed into a full FIFO");

    a_tmr_room :
    assert property (@(posedge clk) disable iff (rst) tmr_push |-> tmr_fifo_ready)
    else $error("omr_ack_decide: timer command pushed into a full FIFO");

    a_err_room :
    assert property (@(posedge clk) disable iff (rst) err_push |-> err_fifo_ready)
    else $error("omr_ack_decide: QP error pushed into a full FIFO");

    a_one_load :
    assert property (@(posedge clk) disable iff (rst) !(fin_load && rd_load))
    else $error("omr_ack_decide: write-back and read loaded together");

endmodule

bind omr_ack_decide omr_ack_decide_chk u_omr_ack_decide_chk (
    .clk            (clk),
    .rst            (rst),
    .wake_push      (wake_push),
    .wake_fifo_ready(wake_fifo_ready),
    .tmr_push       (tmr_push),
    .tmr_fifo_ready (tmr_fifo_ready),
    .err_push       (err_push),
    .err_fifo_ready (err_fifo_ready),
    .fin_load       (fin_load),
    .rd_load        (rd_load)
);
