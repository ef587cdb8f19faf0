// omr_rx_parser_chk: bound checker of omr_rx_parser.
// The RX asynchronous FIFO never refuses a MAC beat (the MAC cannot be stalled); handshake rules
// on the four output streams; each released header is followed, in order, by exactly
// ceil(payload_len / (DATA_W/8)) payload beats on its queue's data stream, the last with last;
// the event vector: at most one frame outcome per cycle (evt and evt_ext[0], DISABLED), every
// drop or release is also a received frame, a drop updates the drop record with its reason, and a
// reported QP-state or refusal drop pulses its event and enters the record.
`default_nettype none
`include "omr_defs.vh"

module omr_rx_parser_chk #(
    parameter int DATA_W = 512,
    parameter int QPN_W  = 14
) (
    input wire              clk,
    input wire              rst,
    input wire              mac_clk,
    input wire              mac_rst,
    input wire              s_axis_rx_tvalid,
    input wire              afifo_s_ready,
    input wire              afifo_s_flush,
    input wire              m_rxreq_hdr_valid,
    input wire              m_rxreq_hdr_ready,
    input wire [ QPN_W-1:0] m_rxreq_hdr_qpn,
    input wire [      23:0] m_rxreq_hdr_psn,
    input wire [      12:0] m_rxreq_hdr_payload_len,
    input wire              m_rxreq_data_valid,
    input wire              m_rxreq_data_ready,
    input wire [DATA_W-1:0] m_rxreq_data_data,
    input wire              m_rxreq_data_last,
    input wire              m_rxrsp_hdr_valid,
    input wire              m_rxrsp_hdr_ready,
    input wire [ QPN_W-1:0] m_rxrsp_hdr_qpn,
    input wire [      23:0] m_rxrsp_hdr_psn,
    input wire [      12:0] m_rxrsp_hdr_payload_len,
    input wire              m_rxrsp_data_valid,
    input wire              m_rxrsp_data_ready,
    input wire [DATA_W-1:0] m_rxrsp_data_data,
    input wire              m_rxrsp_data_last,
    input wire [       1:0] s_qps_drop_valid,
    input wire [       7:0] s_qps_drop_reason,
    input wire [      15:0] evt,
    input wire [       3:0] evt_ext,
    input wire [       3:0] sts_last_drop_reason
);

    localparam int BYTES = DATA_W / 8;

    // MAC side: a beat offered while the FIFO is out of reset is always taken. The write side is
    // flushed while either reset is seen in mac_clk, and ready rises one cycle after the flush.
    logic flush_d;

    always @(posedge mac_clk) begin
        flush_d <= afifo_s_flush;
    end

    a_no_stall :
    assert property (@(posedge mac_clk) disable iff (afifo_s_flush || flush_d)
        s_axis_rx_tvalid |-> afifo_s_ready)
    else $error("omr_rx_parser: RX asynchronous FIFO full, MAC beat lost");

    // Output handshakes
    a_req_hdr_hold :
    assert property (@(posedge clk) disable iff (rst) m_rxreq_hdr_valid && !m_rxreq_hdr_ready
        |=> m_rxreq_hdr_valid && $stable(
        m_rxreq_hdr_qpn
    ) && $stable(
        m_rxreq_hdr_psn
    ) && $stable(
        m_rxreq_hdr_payload_len
    ))
    else $error("omr_rx_parser: rxreq header dropped or changed before ready");

    a_req_data_hold :
    assert property (@(posedge clk) disable iff (rst) m_rxreq_data_valid && !m_rxreq_data_ready
        |=> m_rxreq_data_valid && $stable(
        m_rxreq_data_data
    ) && $stable(
        m_rxreq_data_last
    ))
    else $error("omr_rx_parser: rxreq data dropped or changed before ready");

    a_rsp_hdr_hold :
    assert property (@(posedge clk) disable iff (rst) m_rxrsp_hdr_valid && !m_rxrsp_hdr_ready
        |=> m_rxrsp_hdr_valid && $stable(
        m_rxrsp_hdr_qpn
    ) && $stable(
        m_rxrsp_hdr_psn
    ) && $stable(
        m_rxrsp_hdr_payload_len
    ))
    else $error("omr_rx_parser: rxrsp header dropped or changed before ready");

    a_rsp_data_hold :
    assert property (@(posedge clk) disable iff (rst) m_rxrsp_data_valid && !m_rxrsp_data_ready
        |=> m_rxrsp_data_valid && $stable(
        m_rxrsp_data_data
    ) && $stable(
        m_rxrsp_data_last
    ))
    else $error("omr_rx_parser: rxrsp data dropped or changed before ready");

    // Payload beats per header, per queue (data may run ahead of or behind its header)
    int req_expect[$];
    int rsp_expect[$];
    int req_seen;
    int rsp_seen;
    int req_done  [$];
    int rsp_done  [$];

    function automatic int beats_of(input logic [12:0] plen);
        return (int'(plen) + BYTES - 1) / BYTES;
    endfunction

    always @(posedge clk) begin
        if (rst) begin
            req_expect.delete();
            rsp_expect.delete();
            req_done.delete();
            rsp_done.delete();
            req_seen = 0;
            rsp_seen = 0;
        end else begin
            if (m_rxreq_hdr_valid && m_rxreq_hdr_ready && (m_rxreq_hdr_payload_len != 0)) begin
                req_expect.push_back(beats_of(m_rxreq_hdr_payload_len));
            end
            if (m_rxrsp_hdr_valid && m_rxrsp_hdr_ready && (m_rxrsp_hdr_payload_len != 0)) begin
                rsp_expect.push_back(beats_of(m_rxrsp_hdr_payload_len));
            end
            if (m_rxreq_data_valid && m_rxreq_data_ready) begin
                req_seen++;
                if (m_rxreq_data_last) begin
                    req_done.push_back(req_seen);
                    req_seen = 0;
                end
            end
            if (m_rxrsp_data_valid && m_rxrsp_data_ready) begin
                rsp_seen++;
                if (m_rxrsp_data_last) begin
                    rsp_done.push_back(rsp_seen);
                    rsp_seen = 0;
                end
            end
            while ((req_expect.size() != 0) && (req_done.size() != 0)) begin
                a_req_beats :
                assert (req_expect[0] == req_done[0])
                else
                    $error(
                        "omr_rx_parser: rxreq packet of %0d beats, header says %0d",
                        req_done[0],
                        req_expect[0]
                    );
                void'(req_expect.pop_front());
                void'(req_done.pop_front());
            end
            while ((rsp_expect.size() != 0) && (rsp_done.size() != 0)) begin
                a_rsp_beats :
                assert (rsp_expect[0] == rsp_done[0])
                else
                    $error(
                        "omr_rx_parser: rxrsp packet of %0d beats, header says %0d",
                        rsp_done[0],
                        rsp_expect[0]
                    );
                void'(rsp_expect.pop_front());
                void'(rsp_done.pop_front());
            end
        end
    end

    // Events: bit 0 frame received, 1..13 drop reasons of the verdict (except 11), 14 request
    // released, 15 response released, evt_ext[0] dropped while disabled, all for one frame at a
    // time; 11 (QP state) and evt_ext[1] (refused) pulse for the drops reported on
    // s_qps_drop_valid, independently of the frame outcomes
    wire [14:0] frame_outcome = {evt_ext[0], evt[15:14], evt[13:12], evt[10:1]};
    wire [1:0] rep_qp_state = {
        s_qps_drop_valid[1] && (s_qps_drop_reason[7:4] == `OMR_DROP_QP_STATE),
        s_qps_drop_valid[0] && (s_qps_drop_reason[3:0] == `OMR_DROP_QP_STATE)
    };
    wire rep_refused = s_qps_drop_valid[0] && (s_qps_drop_reason[3:0] == `OMR_DROP_REFUSED);

    a_evt_one_reason :
    assert property (@(posedge clk) disable iff (rst) $onehot0(frame_outcome))
    else $error("omr_rx_parser: more than one outcome for one frame: %h", evt);

    a_evt_frame :
    assert property (@(posedge clk) disable iff (rst) (|frame_outcome) |-> evt[0])
    else $error("omr_rx_parser: drop or release without a received-frame event");

    a_evt_outcome :
    assert property (@(posedge clk) disable iff (rst) evt[0] |-> (|frame_outcome))
    else $error("omr_rx_parser: received frame without an outcome");

    a_qps_drop_reason :
    assert property (@(posedge clk) disable iff (rst)
        (!s_qps_drop_valid[0] || rep_qp_state[0] || rep_refused) &&
        (!s_qps_drop_valid[1] || rep_qp_state[1]))
    else $error("omr_rx_parser: drop report with a reason other than QP_STATE or REFUSED");

    a_qps_drop_event :
    assert property (@(posedge clk) disable iff (rst) (|rep_qp_state) |=> evt[11])
    else $error("omr_rx_parser: QP state drop report without its event");

    a_refused_event :
    assert property (@(posedge clk) disable iff (rst) rep_refused |=> evt_ext[1])
    else $error("omr_rx_parser: refusal report without its event");

    a_qps_drop_record :
    assert property (@(posedge clk) disable iff (rst) (|s_qps_drop_valid) |=>
        ((sts_last_drop_reason == `OMR_DROP_QP_STATE) ||
         (sts_last_drop_reason == `OMR_DROP_REFUSED) || (|{evt_ext[0], evt[13:12], evt[10:1]})))
    else $error("omr_rx_parser: reported drop not in the drop record");

    a_disabled_record :
    assert property (@(posedge clk) disable iff (rst) evt_ext[0] |->
        (sts_last_drop_reason == `OMR_DROP_DISABLED))
    else $error("omr_rx_parser: disabled drop not in the drop record");

    a_drop_record :
    assert property (@(posedge clk) disable iff (rst) (|{evt[13:12], evt[10:1]}) |->
        (evt[sts_last_drop_reason]))
    else
        $error(
            "omr_rx_parser: drop record reason %0d does not match the event %h",
            sts_last_drop_reason,
            evt
        );

endmodule

bind omr_rx_parser omr_rx_parser_chk #(
    .DATA_W(DATA_W),
    .QPN_W (QPN_W)
) u_omr_rx_parser_chk (
    .afifo_s_flush(u_rx_afifo.s_flush),
    .*
);

`default_nettype wire
