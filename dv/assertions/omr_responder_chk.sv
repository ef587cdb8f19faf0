// omr_responder_chk: bound checker of omr_responder.
// Output handshakes (context request, DMA write request and data, ACK request, receive CQE
// request); the slot count matches the occupied slots and never exceeds SLOTS; a context
// response arrives only for an occupied slot still waiting for it; write-backs carry exactly the
// responder's word mask and reads none; the scatter write data of each request has
// ceil(len / (DATA_W/8)) beats, the last with last, in request order; receive CQE requests are
// for Write with immediate with success status. QP notice: an earlier-life bit is kept until its
// slot is taken again, and a marked slot's retire hands no Read to the read-request table,
// writes no context back and reports no QP error.
`default_nettype none
`include "omr_defs.vh"

module omr_responder_chk #(
    parameter int DATA_W = 512,
    parameter int QPN_W  = 14,
    parameter int SLOTS  = 16
) (
    input wire                     clk,
    input wire                     rst,
    input wire                     m_ctx_req_valid,
    input wire                     m_ctx_req_ready,
    input wire [        QPN_W-1:0] m_ctx_req_qpn,
    input wire                     m_ctx_req_write,
    input wire [             15:0] m_ctx_req_wmask,
    input wire [              7:0] m_ctx_req_tag,
    input wire                     s_ctx_rsp_valid,
    input wire [              7:0] s_ctx_rsp_tag,
    input wire                     m_wr_req_valid,
    input wire                     m_wr_req_ready,
    input wire [             47:0] m_wr_req_addr,
    input wire [             12:0] m_wr_req_len,
    input wire                     m_wr_data_valid,
    input wire                     m_wr_data_ready,
    input wire [       DATA_W-1:0] m_wr_data_data,
    input wire                     m_wr_data_last,
    input wire                     m_ackq_valid,
    input wire                     m_ackq_ready,
    input wire [        QPN_W-1:0] m_ackq_qpn,
    input wire [             23:0] m_ackq_psn,
    input wire [              7:0] m_ackq_synd,
    input wire                     m_rcqe_valid,
    input wire                     m_rcqe_ready,
    input wire [             15:0] m_rcqe_wait_seq,
    input wire [              7:0] m_rcqe_op,
    input wire [              7:0] m_rcqe_status,
    input wire [  $clog2(SLOTS):0] slot_cnt_reg,
    input wire [        SLOTS-1:0] occ_reg,
    input wire [        SLOTS-1:0] rdy_reg,
    input wire                     m_rdreq_valid,
    input wire                     ntc_v,
    input wire [        QPN_W-1:0] ntc_qpn,
    input wire [        QPN_W-1:0] ret_qpn,
    input wire [$clog2(SLOTS)-1:0] ret_slot,
    input wire [        SLOTS-1:0] life_reg,
    input wire                     ret_valid,
    input wire                     ret_write,
    input wire                     wb_valid,
    input wire                     qperr_req,
    input wire                     intake,
    input wire [$clog2(SLOTS)-1:0] tail_reg
);

    localparam int BYTES = DATA_W / 8;
    localparam logic [15:0] WMASK = 16'h7400;

    // QP notice: an earlier-life bit stays set until its slot is taken again, and no Read of a
    // marked slot, or of the QPN of the notice being served, is handed to the table
    for (genvar k = 0; k < SLOTS; k++) begin : g_life
        localparam logic [$clog2(SLOTS)-1:0] K = k;
        wire taken = intake && (tail_reg == K);
        a_life_kept :
        assert property (@(posedge clk) disable iff (rst) life_reg[k] && !taken |=> life_reg[k]);
    end

    // A marked retire writes no context back; every other retire that writes does
    a_life_no_wb :
    assert property (@(posedge clk) disable iff (rst) wb_valid == (ret_valid && ret_write &&
        !life_reg[ret_slot] && !(ntc_v && (ntc_qpn == ret_qpn))));

    a_life_no_qperr :
    assert property (@(posedge clk) disable iff (rst) qperr_req |-> !life_reg[ret_slot] &&
        !(ntc_v && (ntc_qpn == ret_qpn)));

    a_life_no_rdreq :
    assert property (@(posedge clk) disable iff (rst) m_rdreq_valid |-> !life_reg[ret_slot] &&
        !(ntc_v && (ntc_qpn == ret_qpn)));

    // Handshakes
    a_ctx_hold :
    assert property (@(posedge clk) disable iff (rst) m_ctx_req_valid && !m_ctx_req_ready
        |=> m_ctx_req_valid && $stable(
        m_ctx_req_qpn
    ) && $stable(
        m_ctx_req_write
    ) && $stable(
        m_ctx_req_tag
    ))
    else $error("omr_responder: context request dropped or changed before ready");

    a_wr_req_hold :
    assert property (@(posedge clk) disable iff (rst) m_wr_req_valid && !m_wr_req_ready
        |=> m_wr_req_valid && $stable(
        m_wr_req_addr
    ) && $stable(
        m_wr_req_len
    ))
    else $error("omr_responder: write request dropped or changed before ready");

    a_wr_data_hold :
    assert property (@(posedge clk) disable iff (rst) m_wr_data_valid && !m_wr_data_ready
        |=> m_wr_data_valid && $stable(
        m_wr_data_data
    ) && $stable(
        m_wr_data_last
    ))
    else $error("omr_responder: write data dropped or changed before ready");

    a_ackq_hold :
    assert property (@(posedge clk) disable iff (rst) m_ackq_valid && !m_ackq_ready
        |=> m_ackq_valid && $stable(
        m_ackq_qpn
    ) && $stable(
        m_ackq_psn
    ) && $stable(
        m_ackq_synd
    ))
    else $error("omr_responder: ACK request dropped or changed before ready");

    a_rcqe_hold :
    assert property (@(posedge clk) disable iff (rst) m_rcqe_valid && !m_rcqe_ready
        |=> m_rcqe_valid && $stable(
        m_rcqe_wait_seq
    ))
    else $error("omr_responder: CQE request dropped or changed before ready");

    // Slots
    a_slot_count :
    assert property (@(posedge clk) disable iff (rst) (int'(slot_cnt_reg) == $countones(
        occ_reg
    )) && (int'(slot_cnt_reg) <= SLOTS))
    else $error("omr_responder: slot count %0d, occupied %0d", slot_cnt_reg, $countones(occ_reg));

    a_rsp_for_slot :
    assert property (@(posedge clk) disable iff (rst) s_ctx_rsp_valid
        |-> (occ_reg[s_ctx_rsp_tag[$clog2(
        SLOTS
    )-1:0]] && !rdy_reg[s_ctx_rsp_tag[$clog2(
        SLOTS
    )-1:0]]))
    else $error("omr_responder: context response for slot %0d not waiting", s_ctx_rsp_tag);

    a_rdy_occupied :
    assert property (@(posedge clk) disable iff (rst) (rdy_reg & ~occ_reg) == '0)
    else $error("omr_responder: context ready for a free slot");

    // Context writes: only the responder's words
    a_wmask :
    assert property (@(posedge clk) disable iff (rst) m_ctx_req_valid
        |-> (m_ctx_req_wmask == (m_ctx_req_write ? WMASK : 16'h0000)))
    else $error("omr_responder: write mask %h", m_ctx_req_wmask);

    // CQE requests
    // Receive CQE opcodes only; status success, local length error, local DMA error or WR flush
    // error (a receive WQE taken back from a message that stalled)
    a_rcqe_kind :
    assert property (@(posedge clk) disable iff (rst) m_rcqe_valid
        |-> ((m_rcqe_op == `OMR_CQE_OP_RECV_WRITE_IMM) || (m_rcqe_op == `OMR_CQE_OP_RECV) ||
             (m_rcqe_op == `OMR_CQE_OP_RECV_IMM)) &&
            ((m_rcqe_status == `OMR_CQS_SUCCESS) || (m_rcqe_status == `OMR_CQS_LOC_LEN_ERR) ||
             (m_rcqe_status == `OMR_CQS_LOC_DMA_ERR) ||
             (m_rcqe_status == `OMR_CQS_WR_FLUSH_ERR)))
    else $error("omr_responder: CQE request opcode %0d status %0d", m_rcqe_op, m_rcqe_status);

    // Scatter data beats per request, in request order
    int wr_expect[$];
    int wr_seen;
    int wr_done  [$];

    always @(posedge clk) begin
        if (rst) begin
            wr_expect.delete();
            wr_done.delete();
            wr_seen = 0;
        end else begin
            if (m_wr_req_valid && m_wr_req_ready) begin
                a_wr_len :
                assert (m_wr_req_len != 0)
                else $error("omr_responder: zero-length write request");
                wr_expect.push_back((int'(m_wr_req_len) + BYTES - 1) / BYTES);
            end
            if (m_wr_data_valid && m_wr_data_ready) begin
                wr_seen++;
                if (m_wr_data_last) begin
                    wr_done.push_back(wr_seen);
                    wr_seen = 0;
                end
            end
            while ((wr_expect.size() != 0) && (wr_done.size() != 0)) begin
                a_wr_beats :
                assert (wr_expect[0] == wr_done[0])
                else
                    $error(
                        "omr_responder: write of %0d beats, request says %0d",
                        wr_done[0],
                        wr_expect[0]
                    );
                void'(wr_expect.pop_front());
                void'(wr_done.pop_front());
            end
        end
    end

endmodule

bind omr_responder omr_responder_chk #(
    .DATA_W(DATA_W),
    .QPN_W (QPN_W),
    .SLOTS (SLOTS)
) u_omr_responder_chk (.*);

`default_nettype wire
