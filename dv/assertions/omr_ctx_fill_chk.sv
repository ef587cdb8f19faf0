// omr_ctx_fill_chk: bound checker of omr_ctx_fill.
// Read data arrives only for an outstanding fill, in request order (the DMA tag of every beat
// equals the sequence number of the oldest outstanding fill), with last exactly on the final
// beat of the 128-byte line; the miss, order and fill-done FIFOs never refuse a push; the read
// request holds until taken; a refused fill issues no read; a failed fill reports its QP.
`default_nettype none

module omr_ctx_fill_chk #(
    parameter int QPN_W    = 14,
    parameter int CTX_WAYS = 4
) (
    input wire                                clk,
    input wire                                rst,
    input wire                                s_miss_valid,
    input wire                                s_miss_ready,
    input wire                                m_rd_req_valid,
    input wire                                m_rd_req_ready,
    input wire                                s_rd_data_valid,
    input wire                                s_rd_data_ready,
    input wire                                s_rd_data_last,
    input wire [                         7:0] s_rd_data_tag,
    input wire                                ord_valid,
    input wire [QPN_W+$clog2(CTX_WAYS)+9-1:0] ord_data,
    input wire                                beat_last,
    input wire                                load,
    input wire                                ord_s_ready,
    input wire                                miss_refuse,
    input wire                                m_poison_valid,
    input wire                                qerr_s_ready
);

    localparam int CMD_W = QPN_W + $clog2(CTX_WAYS) + 1;
    wire beat = s_rd_data_valid && s_rd_data_ready;
    // Only the sequence number of the order FIFO head is compared
    wire unused_ord = ^ord_data[CMD_W-1:0];

    a_miss_room :
    assert property (@(posedge clk) disable iff (rst) s_miss_valid |-> s_miss_ready)
    else $error("omr_ctx_fill: miss FIFO full");

    a_data_outstanding :
    assert property (@(posedge clk) disable iff (rst) beat |-> ord_valid)
    else $error("omr_ctx_fill: read data with no fill outstanding");

    a_data_order :
    assert property (@(posedge clk) disable iff (rst)
        beat && ord_valid |-> (s_rd_data_tag == ord_data[CMD_W+:8]))
    else
        $error(
            "omr_ctx_fill: read data tag %0d, oldest fill %0d", s_rd_data_tag, ord_data[CMD_W+:8]
        );

    a_data_last :
    assert property (@(posedge clk) disable iff (rst) beat |-> (s_rd_data_last == beat_last))
    else $error("omr_ctx_fill: last flag does not end the 128-byte line");

    a_order_room :
    assert property (@(posedge clk) disable iff (rst) load |-> ord_s_ready)
    else $error("omr_ctx_fill: order FIFO full");

    a_refuse_no_read :
    assert property (@(posedge clk) disable iff (rst) load |-> !miss_refuse)
    else $error("omr_ctx_fill: a refused fill issued a read");

    a_qerr_room :
    assert property (@(posedge clk) disable iff (rst) m_poison_valid |-> qerr_s_ready)
    else $error("omr_ctx_fill: failed fill with no room for its QP error report");

    a_req_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_rd_req_valid && !m_rd_req_ready |=> m_rd_req_valid)
    else $error("omr_ctx_fill: read request dropped before ready");

endmodule

bind omr_ctx_fill omr_ctx_fill_chk #(
    .QPN_W   (QPN_W),
    .CTX_WAYS(CTX_WAYS)
) u_omr_ctx_fill_chk (.*);

`default_nettype wire
