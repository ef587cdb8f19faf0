// omr_rx_verdict_chk: bound checker of omr_rx_verdict.
// The per-frame result FIFOs never refuse a result (no backpressure on the check streams); the
// allocation record follows its frame record by one cycle (they share a FIFO entry); a frame is
// refused for room only when it passed every other check (the early checks agree with
// the full ones); released and dropped are exclusive; a header push and a discard descriptor
// never belong to one frame; a header credit is returned only for a frame that held one.
`default_nettype none
`include "omr_defs.vh"

module omr_rx_verdict_chk (
    input wire       clk,
    input wire       rst,
    input wire       s_info_valid,
    input wire       info_ready,
    input wire       s_ipc_valid,
    input wire       ipc_ready,
    input wire       s_csum_valid,
    input wire       csum_ready,
    input wire       s_crc_valid,
    input wire       crc_ready,
    input wire       s_wrec_valid,
    input wire       v1_valid_reg,
    input wire       v1_enabled_reg,
    input wire [3:0] reason,
    input wire       w_nospace,
    input wire       w_hcredit,
    input wire       m_hdr_valid,
    input wire       m_dd_valid,
    input wire       m_dd_discard,
    input wire [1:0] m_hrel,
    input wire       v2_pass,
    input wire       v2_drop
);

    // The frame record is held one cycle and enters the record FIFO with the allocation record
    a_results_taken :
    assert property (@(posedge clk) disable iff (rst)
        (!s_wrec_valid || info_ready) && (!s_ipc_valid || ipc_ready) &&
        (!s_csum_valid || csum_ready) && (!s_crc_valid || crc_ready))
    else $error("omr_rx_verdict: a result FIFO was full");

    // The allocation record of a frame comes exactly one cycle after its frame record
    a_record_then_alloc :
    assert property (@(posedge clk) disable iff (rst) s_wrec_valid == $past(s_info_valid))
    else $error("omr_rx_verdict: allocation record not one cycle behind its frame record");

    a_buf_full_only_for_room :
    assert property (@(posedge clk) disable iff (rst)
        (v1_valid_reg && v1_enabled_reg && (reason == `OMR_DROP_BUF_FULL)) |-> w_nospace)
    else $error("omr_rx_verdict: frame passed every check but had no credit and no room flag");

    a_pass_drop_exclusive :
    assert property (@(posedge clk) disable iff (rst) !(v2_pass && v2_drop))
    else $error("omr_rx_verdict: frame both released and dropped");

    a_hdr_not_discard :
    assert property (@(posedge clk) disable iff (rst) m_hdr_valid && m_dd_valid |-> !m_dd_discard)
    else $error("omr_rx_verdict: header released with a discard descriptor");

    a_hrel_credit :
    assert property (@(posedge clk) disable iff (rst) (|m_hrel) |-> (w_hcredit && !v2_pass))
    else $error("omr_rx_verdict: header credit returned for a frame without one");

    a_hrel_onehot :
    assert property (@(posedge clk) disable iff (rst) $onehot0(m_hrel))
    else $error("omr_rx_verdict: two header credits returned at once");

endmodule

bind omr_rx_verdict omr_rx_verdict_chk u_omr_rx_verdict_chk (.*);

`default_nettype wire
