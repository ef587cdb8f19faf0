// omr_ctx_wb_chk: bound checker of omr_ctx_wb.
// Allocation only with a free entry; victim data only into an allocated entry; a write response
// only for an allocated entry; no two entries of one QP (the lookup parks a miss of a QP whose
// write-back is pending, so a QP cannot be written back twice at once); the issue, retry and
// data-order FIFOs, the error report FIFO and the poison-write FIFO never refuse a push; a retry
// never exceeds the bound; request and data streams hold until taken.
`default_nettype none

module omr_ctx_wb_chk #(
    parameter int QPN_W      = 14,
    parameter int WB_ENTRIES = 16,
    parameter int WB_RETRIES = 2
) (
    input wire                            clk,
    input wire                            rst,
    input wire                            alloc_valid,
    input wire                            free_valid,
    input wire                            s_wbd_valid,
    input wire [  $clog2(WB_ENTRIES)-1:0] s_wbd_idx,
    input wire                            s_wr_rsp_valid,
    input wire                            s_wr_rsp_ready,
    input wire [                     7:0] s_wr_rsp_tag,
    input wire [          WB_ENTRIES-1:0] valid_vec,
    input wire [    WB_ENTRIES*QPN_W-1:0] qpn_vec,
    input wire                            iss_s_ready,
    input wire                            rty_s_ready,
    input wire                            dord_s_ready,
    input wire                            qerr_s_ready,
    input wire                            pm_s_ready,
    input wire                            rsp_retry,
    input wire                            rsp_failed,
    input wire [$clog2(WB_RETRIES+1)-1:0] rsp_tries,
    input wire                            evt_wb,
    input wire                            m_wr_req_valid,
    input wire                            m_wr_req_ready,
    input wire                            m_wr_data_valid,
    input wire                            m_wr_data_ready
);

    a_alloc_free :
    assert property (@(posedge clk) disable iff (rst) alloc_valid |-> free_valid)
    else $error("omr_ctx_wb: allocation with no free entry");

    a_wbd_alloc :
    assert property (@(posedge clk) disable iff (rst) s_wbd_valid |-> valid_vec[s_wbd_idx])
    else $error("omr_ctx_wb: victim data into a free entry %0d", s_wbd_idx);

    a_rsp_pending :
    assert property (@(posedge clk) disable iff (rst)
        s_wr_rsp_valid && s_wr_rsp_ready |-> (int'(s_wr_rsp_tag) < WB_ENTRIES) &&
        valid_vec[s_wr_rsp_tag[$clog2(
        WB_ENTRIES
    )-1:0]])
    else $error("omr_ctx_wb: write response tag %0d without a pending write-back", s_wr_rsp_tag);

    a_issue_room :
    assert property (@(posedge clk) disable iff (rst) s_wbd_valid |-> iss_s_ready)
    else $error("omr_ctx_wb: issue FIFO full");

    a_retry_room :
    assert property (@(posedge clk) disable iff (rst) rsp_retry |-> rty_s_ready)
    else $error("omr_ctx_wb: retry FIFO full");

    a_retry_bound :
    assert property (@(posedge clk) disable iff (rst) rsp_retry |-> (int'(rsp_tries) < WB_RETRIES))
    else $error("omr_ctx_wb: retry beyond the bound");

    a_failed_report :
    assert property (@(posedge clk) disable iff (rst) rsp_failed |-> qerr_s_ready)
    else $error("omr_ctx_wb: failed write-back with no room for its QP error report");

    a_failed_pmark :
    assert property (@(posedge clk) disable iff (rst) rsp_failed |-> pm_s_ready)
    else $error("omr_ctx_wb: failed write-back with no room for its poison write");

    a_order_room :
    assert property (@(posedge clk) disable iff (rst) evt_wb |-> dord_s_ready)
    else $error("omr_ctx_wb: data-order FIFO full");

    a_req_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_wr_req_valid && !m_wr_req_ready |=> m_wr_req_valid)
    else $error("omr_ctx_wb: write request dropped before ready");

    a_data_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_wr_data_valid && !m_wr_data_ready |=> m_wr_data_valid)
    else $error("omr_ctx_wb: write data dropped before ready");

    always @(posedge clk) begin
        if (!rst) begin
            for (int i = 0; i < WB_ENTRIES; i++) begin
                for (int j = i + 1; j < WB_ENTRIES; j++) begin
                    if (valid_vec[i] && valid_vec[j] &&
                        (qpn_vec[i*QPN_W+:QPN_W] == qpn_vec[j*QPN_W+:QPN_W])) begin
                        $error("omr_ctx_wb: two pending write-backs of QP %0d",
                               qpn_vec[i*QPN_W+:QPN_W]);
                    end
                end
            end
        end
    end

    c_all_pending :
    cover property (@(posedge clk) disable iff (rst) &valid_vec);

    c_retry :
    cover property (@(posedge clk) disable iff (rst) rsp_retry);

    c_failed :
    cover property (@(posedge clk) disable iff (rst) rsp_failed);

endmodule

bind omr_ctx_wb omr_ctx_wb_chk #(
    .QPN_W     (QPN_W),
    .WB_ENTRIES(WB_ENTRIES),
    .WB_RETRIES(WB_RETRIES)
) u_omr_ctx_wb_chk (.*);

`default_nettype wire
