// omr_rdq_chk: bound checker of omr_rdq (Read response placement). Output handshakes (WQE read
// request, report) held and stable until taken; a slot is allocated only when one is free; a
// decision names an allocated slot that has none yet; a write response names an allocated slot
// with a request not yet answered; a placement ends only after all its requests are answered;
// the arrival-order and WQE-read queues are never pushed while full; a place decision that starts
// a new Read record finds an unreferenced one. QP notice (the reset or init state,
// served by the unit's notice register): no later decision continues a record of the QPN; a
// place slot of the QPN not yet taken for placement then issues no write, and is never reported
// without err.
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
    input wire [        SLOTS-1:0] rfree,
    input wire                     ntc_valid,
    input wire [        QPN_W-1:0] ntc_qpn,
    input wire [        QPN_W-1:0] s_dec_qpn,
    input wire [  SLOTS*QPN_W-1:0] qpn_reg,
    input wire [        SLOTS-1:0] place_reg,
    input wire [        SLOTS-1:0] ready_reg,
    input wire                     eng_take,
    input wire [$clog2(SLOTS)-1:0] head_slot,
    input wire                     dec_cont,
    input wire [$clog2(SLOTS)-1:0] cont_idx,
    input wire [  SLOTS*QPN_W-1:0] rqpn_reg,
    input wire                     m_wr_req_valid,
    input wire                     m_wr_req_ready,
    input wire [              7:0] m_wr_req_tag,
    input wire [$clog2(SLOTS)-1:0] dec_rec,
    input wire                     end_take,
    input wire                     e_rpt,
    input wire [$clog2(SLOTS)-1:0] end_idx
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

    // Slots taken for placement, slots ended by a notice before they were taken, and records of
    // a notice's QPN that a decision has not taken since
    logic [SLOTS-1:0] taken;
    logic [SLOTS-1:0] ended;
    logic [SLOTS-1:0] no_write;
    logic [SLOTS-1:0] rec_ended;
    bit               rpt_ended_q[$];
    always_ff @(posedge clk) begin
        if (rst) begin
            taken     <= '0;
            ended     <= '0;
            no_write  <= '0;
            rec_ended <= '0;
        end else begin
            for (int k = 0; k < SLOTS; k++) begin
                automatic
                bit
                of_ntc = ntc_valid && busy_reg[k] && ((ready_reg[k] && place_reg[k] &&
                    qpn_reg[QPN_W*k+:QPN_W] == ntc_qpn) || (s_dec_valid && s_dec_place &&
                    s_dec_slot == k && s_dec_qpn == ntc_qpn));
                automatic bit rec_new = dec_new && (dec_rec == k);
                if (!busy_reg[k]) begin
                    taken[k]    <= 1'b0;
                    ended[k]    <= 1'b0;
                    no_write[k] <= 1'b0;
                end
                if (of_ntc) ended[k] <= 1'b1;
                if (of_ntc && !taken[k]) no_write[k] <= 1'b1;
                if (ntc_valid && (rec_new ? (s_dec_qpn == ntc_qpn) :
                    (rqpn_reg[QPN_W*k+:QPN_W] == ntc_qpn)))
                    rec_ended[k] <= 1'b1;
                else if (rec_new) rec_ended[k] <= 1'b0;
            end
            if (eng_take) taken[head_slot] <= 1'b1;
            if (end_take && e_rpt) rpt_ended_q.push_back(ended[end_idx]);
            if (m_done_valid && m_done_ready) begin
                if (rpt_ended_q.size() == 0) $error("omr_rdq: report without a slot end");
                else if (rpt_ended_q.pop_front() && !m_done_err)
                    $error(
                        "omr_rdq: slot %0d ended by a QP notice reported as a success", m_done_slot
                    );
            end
        end
    end

    a_cont_ended :
    assert property (@(posedge clk) disable iff (rst) dec_cont |-> !rec_ended[cont_idx])
    else $error("omr_rdq: a decision continues record %0d ended by a QP notice", cont_idx);

    a_ended_no_write :
    assert property (@(posedge clk) disable iff (rst)
        m_wr_req_valid && m_wr_req_ready |-> !no_write[m_wr_req_tag[$clog2(
        SLOTS
    )-1:0]])
    else $error("omr_rdq: write for slot %0d ended by a QP notice before placement", m_wr_req_tag);

    c_ended :
    cover property (@(posedge clk) disable iff (rst) end_take && (ended[end_idx]));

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
    .rfree           (rfree),
    .ntc_valid       (ntc_valid),
    .ntc_qpn         (ntc_qpn),
    .s_dec_qpn       (s_dec_qpn),
    .qpn_reg         (qpn_reg),
    .place_reg       (place_reg),
    .ready_reg       (ready_reg),
    .eng_take        (eng_take),
    .head_slot       (head_slot),
    .dec_cont        (dec_cont),
    .cont_idx        (cont_idx),
    .rqpn_reg        (rqpn_reg),
    .m_wr_req_valid  (m_wr_req_valid),
    .m_wr_req_ready  (m_wr_req_ready),
    .m_wr_req_tag    (m_wr_req_tag),
    .dec_rec         (dec_rec),
    .end_take        (end_take),
    .e_rpt           (e_rpt),
    .end_idx         (end_idx)
);
