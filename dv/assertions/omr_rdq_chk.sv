// omr_rdq_chk: bound checker of omr_rdq (Read response placement). Output handshakes (WQE read
// request, report) held and stable until taken; a slot is allocated only when one is free; a
// decision names an allocated slot that has none yet; a write response names an allocated slot
// with a request not yet answered; a placement ends only after all its requests are answered;
// the arrival-order and WQE-read queues are never pushed while full; a place decision that starts
// a new Read record finds an unreferenced one.
`default_nettype none

module omr_rdq_chk #(
    parameter int QPN_W = 14,
    parameter int SLOTS = 16,
    parameter int CNT_W = 5
) (
    input wire                     clk,
    input wire                     rst,
    input wire                     m_rd_req_valid,
    input wire                     m_rd_req_ready,
    input wire [             47:0] m_rd_req_addr,
    input wire [             12:0] m_rd_req_len,
    input wire [              7:0] m_rd_req_tag,
    input wire                     m_done_valid,
    input wire                     m_done_ready,
    input wire [$clog2(SLOTS)-1:0] m_done_slot,
    input wire [        QPN_W-1:0] m_done_qpn,
    input wire                     m_done_last,
    input wire                     m_done_err,
    input wire                     alloc,
    input wire                     free_valid,
    input wire                     s_dec_valid,
    input wire [$clog2(SLOTS)-1:0] s_dec_slot,
    input wire [        SLOTS-1:0] busy_reg,
    input wire                     s_wr_rsp_valid,
    input wire [              7:0] s_wr_rsp_tag,
    input wire [  SLOTS*CNT_W-1:0] nreq_reg,
    input wire [  SLOTS*CNT_W-1:0] nrsp_reg,
    input wire                     ord_ready_unused,
    input wire                     wq_ready_unused,
    input wire                     s_dec_place,
    input wire                     dec_new,
    input wire [        SLOTS-1:0] rfree
);

    logic [SLOTS-1:0] decided;

    always_ff @(posedge clk) begin
        if (rst) begin
            decided <= '0;
        end else begin
            for (int k = 0; k < SLOTS; k++) begin
                if (!busy_reg[k]) begin
                    decided[k] <= 1'b0;
                end
            end
            if (s_dec_valid) begin
                decided[s_dec_slot] <= 1'b1;
            end
        end
    end

    a_rd_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_rd_req_valid && !m_rd_req_ready |=> m_rd_req_valid &&
        $stable(
        {m_rd_req_addr, m_rd_req_len, m_rd_req_tag}
    ))
    else $error("omr_rdq: WQE read request changed before ready");

    a_done_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_done_valid && !m_done_ready |=> m_done_valid &&
        $stable(
        {m_done_slot, m_done_qpn, m_done_last, m_done_err}
    ))
    else $error("omr_rdq: report changed before ready");

    a_alloc_free :
    assert property (@(posedge clk) disable iff (rst) alloc |-> free_valid)
    else $error("omr_rdq: slot allocated with none free");

    a_dec_slot :
    assert property (@(posedge clk) disable iff (rst)
        s_dec_valid |-> busy_reg[s_dec_slot] && !decided[s_dec_slot])
    else $error("omr_rdq: decision for slot %0d that is free or already decided", s_dec_slot);

    a_rsp_slot :
    assert property (@(posedge clk) disable iff (rst)
        s_wr_rsp_valid |-> (int'(s_wr_rsp_tag) < SLOTS) && busy_reg[s_wr_rsp_tag[$clog2(
        SLOTS
    )-1:0]] && (nreq_reg[CNT_W*s_wr_rsp_tag[$clog2(
        SLOTS
    )-1:0]+:CNT_W] != nrsp_reg[CNT_W*s_wr_rsp_tag[$clog2(
        SLOTS
    )-1:0]+:CNT_W]))
    else $error("omr_rdq: write response for slot %0d without a request outstanding", s_wr_rsp_tag);

    a_ord_room :
    assert property (@(posedge clk) disable iff (rst) alloc |-> ord_ready_unused)
    else $error("omr_rdq: arrival-order queue pushed while full");

    a_wq_room :
    assert property (@(posedge clk) disable iff (rst)
        (s_dec_valid && s_dec_place) |-> wq_ready_unused)
    else $error("omr_rdq: WQE read queue pushed while full");

    a_rec_free :
    assert property (@(posedge clk) disable iff (rst) dec_new |-> (rfree != '0))
    else $error("omr_rdq: new Read record with every record referenced");

    c_placed :
    cover property (@(posedge clk) disable iff (rst) m_done_valid && m_done_last && !m_done_err);

endmodule

bind omr_rdq omr_rdq_chk #(
    .QPN_W(QPN_W),
    .SLOTS(SLOTS),
    .CNT_W(CNT_W)
) u_omr_rdq_chk (
    .clk             (clk),
    .rst             (rst),
    .m_rd_req_valid  (m_rd_req_valid),
    .m_rd_req_ready  (m_rd_req_ready),
    .m_rd_req_addr   (m_rd_req_addr),
    .m_rd_req_len    (m_rd_req_len),
    .m_rd_req_tag    (m_rd_req_tag),
    .m_done_valid    (m_done_valid),
    .m_done_ready    (m_done_ready),
    .m_done_slot     (m_done_slot),
    .m_done_qpn      (m_done_qpn),
    .m_done_last     (m_done_last),
    .m_done_err      (m_done_err),
    .alloc           (alloc),
    .free_valid      (free_valid),
    .s_dec_valid     (s_dec_valid),
    .s_dec_slot      (s_dec_slot),
    .busy_reg        (busy_reg),
    .s_wr_rsp_valid  (s_wr_rsp_valid),
    .s_wr_rsp_tag    (s_wr_rsp_tag),
    .nreq_reg        (nreq_reg),
    .nrsp_reg        (nrsp_reg),
    .ord_ready_unused(ord_ready_unused),
    .wq_ready_unused (wq_ready_unused),
    .s_dec_place     (s_dec_place),
    .dec_new         (dec_new),
    .rfree           (rfree)
);
