// omr_completion_chk: bound checker of omr_completion.
// DMA write client: request and data valid stay high with a stable payload until ready; every
// request is 32 bytes at a 32-byte aligned address; each request has 256/DATA_W data beats with
// last on the final one. cqrsp holds until ready. The output-queue credit is exact: a CQE image
// is pushed only when the queue has room. The irq outputs follow status and enable.
// CQE images, from the ports only: the checker keeps every send and receive CQE request it saw
// accepted, with the scatter_done_seq a receive CQE must wait for, and assembles each CQE image
// written on the DMA write client. Every image must be one requested and not yet written (wr_id,
// byte count, immediate, QPN, opcode, status, flags and WQE index equal; older requests of the
// same QP and wr_id left behind are CQEs the unit dropped); and a receive CQE's write request
// must not be issued before the scatter_done_seq input has reached its wait_seq (16-bit modular
// compare: the Completion unit document, "Ordering"), so that its message's payload writes
// have their responses (requirements, Ordering). Writes of asynchronous event queue entries
// (the write head is the event queue's while head_aeq is high) share the client and are not
// CQE images: they are skipped.
`default_nettype none
`include "omr_defs.vh"

module omr_completion_chk #(
    parameter int DATA_W = 512,
    parameter int QPN_W  = 14
) (
    input wire              clk,
    input wire              rst,
    // DMA write client
    input wire              m_wr_req_valid,
    input wire              m_wr_req_ready,
    input wire [      47:0] m_wr_req_addr,
    input wire [      12:0] m_wr_req_len,
    input wire              m_wr_data_valid,
    input wire              m_wr_data_ready,
    input wire [DATA_W-1:0] m_wr_data_data,
    input wire              m_wr_data_last,
    // CQ read answers
    input wire              m_cqrsp_valid,
    input wire              m_cqrsp_ready,
    input wire [      15:0] m_cqrsp_pi,
    input wire [      15:0] m_cqrsp_ci,
    // Interrupts
    input wire [       7:0] irq,
    input wire [       7:0] sts_irq_status,
    input wire [       7:0] cfg_irq_enable,
    // CQE requests (ports of the unit)
    input wire              s_scqe_valid,
    input wire              s_scqe_ready,
    input wire [ QPN_W-1:0] s_scqe_qpn,
    input wire [      63:0] s_scqe_wr_id,
    input wire [      31:0] s_scqe_byte_len,
    input wire [      31:0] s_scqe_imm,
    input wire [       7:0] s_scqe_op,
    input wire [       7:0] s_scqe_status,
    input wire [       7:0] s_scqe_flags,
    input wire [      15:0] s_scqe_wqe_idx,
    input wire              s_rcqe_valid,
    input wire              s_rcqe_ready,
    input wire [ QPN_W-1:0] s_rcqe_qpn,
    input wire [      63:0] s_rcqe_wr_id,
    input wire [      31:0] s_rcqe_byte_len,
    input wire [      31:0] s_rcqe_imm,
    input wire [       7:0] s_rcqe_op,
    input wire [       7:0] s_rcqe_status,
    input wire [       7:0] s_rcqe_flags,
    input wire [      15:0] s_rcqe_wqe_idx,
    input wire [      15:0] s_rcqe_wait_seq,
    input wire [      15:0] scatter_done_seq,
    // Internal: output queue push and room (the credit reserved at S0 against the real queue)
    input wire              out_push,
    input wire              out_room,
    // Internal: the write head is an event queue entry
    input wire              head_aeq
);

    localparam int NBEATS = (DATA_W >= 256) ? 1 : 256 / DATA_W;
    localparam int BEAT_W = (DATA_W >= 256) ? 256 : DATA_W;  // image bits per data beat

    a_req_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_wr_req_valid && !m_wr_req_ready |=> m_wr_req_valid &&
        $stable(
        {m_wr_req_addr, m_wr_req_len}
    ))
    else $error("omr_completion: wr_req valid dropped or payload changed before ready");

    a_data_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_wr_data_valid && !m_wr_data_ready |=> m_wr_data_valid &&
        $stable(
        {m_wr_data_data, m_wr_data_last}
    ))
    else $error("omr_completion: wr_data valid dropped or payload changed before ready");

    a_req_shape :
    assert property (@(posedge clk) disable iff (rst)
        m_wr_req_valid |-> (m_wr_req_len == 13'd32) && (m_wr_req_addr[4:0] == 5'd0))
    else $error("omr_completion: CQE write of %0d bytes at %h", m_wr_req_len, m_wr_req_addr);

    a_rsp_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_cqrsp_valid && !m_cqrsp_ready |=> m_cqrsp_valid && $stable(
        {m_cqrsp_pi, m_cqrsp_ci}
    ))
    else $error("omr_completion: cqrsp valid dropped or payload changed before ready");

    a_out_credit :
    assert property (@(posedge clk) disable iff (rst) out_push |-> out_room)
    else $error("omr_completion: CQE image pushed into a full output queue");


    a_irq :
    assert property (@(posedge clk) disable iff (rst) ##1 irq == $past(
        sts_irq_status & cfg_irq_enable
    ))
    else $error("omr_completion: irq %b does not follow status and enable", irq);

    // Beats per request: data beats counted against accepted requests
    int unsigned beat;
    int          reqs_ahead;  // requests accepted minus requests whose data completed

    always @(posedge clk) begin
        if (rst) begin
            beat       <= 0;
            reqs_ahead <= 0;
        end else begin
            if (m_wr_data_valid && m_wr_data_ready) begin
                beat <= m_wr_data_last ? 0 : beat + 1;
            end
            reqs_ahead <= reqs_ahead + ((m_wr_req_valid && m_wr_req_ready) ? 1 : 0) -
                ((m_wr_data_valid && m_wr_data_ready && m_wr_data_last) ? 1 : 0);
        end
    end

    a_last :
    assert property (@(posedge clk) disable iff (rst)
        m_wr_data_valid |-> m_wr_data_last == (beat == NBEATS - 1))
    else $error("omr_completion: last on beat %0d of a %0d-beat CQE", beat, NBEATS);

    a_data_follows_req :
    assert property (@(posedge clk) disable iff (rst) (reqs_ahead >= -1) && (reqs_ahead <= 32))
    else $error("omr_completion: data and requests out of step (%0d)", reqs_ahead);

    // ----- CQE images against the requests -----
    typedef struct {
        bit [`OMR_CQE_W-1:0] img;       // the image the request must produce (owner bit clear)
        bit [15:0]           wait_seq;
    } cqe_req_t;

    cqe_req_t pend_s[string][$];  // send CQE requests, per QPN and wr_id
    cqe_req_t pend_r[string][$];  // receive CQE requests, per QPN and wr_id
    bit [15:0] req_seq[$];  // scatter_done_seq at each CQE write request, in order
    bit req_aeq[$];  // each write request was an event queue entry
    bit [`OMR_CQE_W-1:0] imgs[$];  // images assembled from the data beats, in order
    bit [`OMR_CQE_W-1:0] cur_img;
    int unsigned img_beat;
    int unsigned n_recv_checked;

    function automatic string key(bit [QPN_W-1:0] qpn, bit [63:0] wr_id);
        return $sformatf("%0d.%016h", qpn, wr_id);
    endfunction

    function automatic bit [`OMR_CQE_W-1:0] image(
        bit [QPN_W-1:0] qpn, bit [63:0] wr_id, bit [31:0] byte_len, bit [31:0] imm, bit [7:0] op,
        bit [7:0] status, bit [7:0] flags, bit [15:0] wqe_idx);
        bit [`OMR_CQE_W-1:0] c;
        c                           = '0;
        c[`OMR_CQE_WRID_LSB+:64]    = wr_id;
        c[`OMR_CQE_BYTELEN_LSB+:32] = byte_len;
        c[`OMR_CQE_IMM_LSB+:32]     = imm;
        c[`OMR_CQE_QPN_LSB+:QPN_W]  = qpn;
        c[`OMR_CQE_OP_LSB+:8]       = op;
        c[`OMR_CQE_STATUS_LSB+:8]   = status;
        c[`OMR_CQE_FLAGS_LSB+:8]    = flags;
        c[`OMR_CQE_WQEIDX_LSB+:16]  = wqe_idx;
        return c;
    endfunction

    // Index of the first request in q whose image equals img (owner bit ignored), or -1
    function automatic int find(cqe_req_t q[$], bit [`OMR_CQE_W-1:0] img);
        bit [`OMR_CQE_W-1:0] m;
        m                     = img;
        m[`OMR_CQE_OWNER_LSB] = 1'b0;
        foreach (q[i]) if (q[i].img == m) return i;
        return -1;
    endfunction

    function automatic void check_image(bit [`OMR_CQE_W-1:0] img, bit [15:0] done_seq);
        string        k;
        int           i;
        bit    [15:0] diff;
        k = key(img[`OMR_CQE_QPN_LSB+:QPN_W], img[`OMR_CQE_WRID_LSB+:64]);
        i = pend_r.exists(k) ? find(pend_r[k], img) : -1;
        if (i >= 0) begin
            diff = done_seq - pend_r[k][i].wait_seq;
            if (diff[15])
                $error(
                    "omr_completion: receive CQE of QP %0d written with scatter_done_seq %0d before its wait_seq %0d",
                    img[`OMR_CQE_QPN_LSB+:QPN_W],
                    done_seq,
                    pend_r[k][i].wait_seq
                );
            n_recv_checked++;
            for (int j = 0; j <= i; j++) void'(pend_r[k].pop_front());
            return;
        end
        i = pend_s.exists(k) ? find(pend_s[k], img) : -1;
        if (i >= 0) begin
            for (int j = 0; j <= i; j++) void'(pend_s[k].pop_front());
            return;
        end
        $error(
            "omr_completion: CQE written that was never requested (or written twice): QP %0d wr_id %016h byte_len %0d op %0d status %0d",
            img[`OMR_CQE_QPN_LSB+:QPN_W], img[`OMR_CQE_WRID_LSB+:64],
            img[`OMR_CQE_BYTELEN_LSB+:32], img[`OMR_CQE_OP_LSB+:8], img[`OMR_CQE_STATUS_LSB+:8]);
    endfunction

    always @(posedge clk) begin
        if (rst) begin
            pend_s.delete();
            pend_r.delete();
            req_seq.delete();
            req_aeq.delete();
            imgs.delete();
            img_beat       <= 0;
            n_recv_checked <= 0;
        end else begin
            if (s_scqe_valid && s_scqe_ready) begin
                cqe_req_t r;
                r.img = image(
                    s_scqe_qpn,
                    s_scqe_wr_id,
                    s_scqe_byte_len,
                    s_scqe_imm,
                    s_scqe_op,
                    s_scqe_status,
                    s_scqe_flags,
                    s_scqe_wqe_idx
                );
                r.wait_seq = '0;
                pend_s[key(s_scqe_qpn, s_scqe_wr_id)].push_back(r);
            end
            if (s_rcqe_valid && s_rcqe_ready) begin
                cqe_req_t r;
                r.img = image(
                    s_rcqe_qpn,
                    s_rcqe_wr_id,
                    s_rcqe_byte_len,
                    s_rcqe_imm,
                    s_rcqe_op,
                    s_rcqe_status,
                    s_rcqe_flags,
                    s_rcqe_wqe_idx
                );
                r.wait_seq = s_rcqe_wait_seq;
                pend_r[key(s_rcqe_qpn, s_rcqe_wr_id)].push_back(r);
            end
            if (m_wr_req_valid && m_wr_req_ready) begin
                req_seq.push_back(scatter_done_seq);
                req_aeq.push_back(head_aeq);
            end
            if (m_wr_data_valid && m_wr_data_ready) begin
                bit [`OMR_CQE_W-1:0] c;
                c = cur_img;
                if (DATA_W >= `OMR_CQE_W) c[0+:BEAT_W] = m_wr_data_data[BEAT_W-1:0];
                else c[img_beat*BEAT_W+:BEAT_W] = m_wr_data_data[BEAT_W-1:0];
                cur_img  <= c;
                img_beat <= m_wr_data_last ? 0 : img_beat + 1;
                if (m_wr_data_last) imgs.push_back(c);
            end
            while (imgs.size() != 0 && req_seq.size() != 0) begin
                bit [`OMR_CQE_W-1:0] img;
                bit [          15:0] seq;
                img = imgs.pop_front();
                seq = req_seq.pop_front();
                if (!req_aeq.pop_front()) check_image(img, seq);
            end
        end
    end

    c_recv_issue :
    cover property (@(posedge clk) disable iff (rst) s_rcqe_valid && s_rcqe_ready);

    c_req_backpressure :
    cover property (@(posedge clk) disable iff (rst) m_wr_req_valid && !m_wr_req_ready);

endmodule

bind omr_completion omr_completion_chk #(
    .DATA_W(DATA_W),
    .QPN_W (QPN_W)
) u_omr_completion_chk (
    .clk             (clk),
    .rst             (rst),
    .m_wr_req_valid  (m_wr_req_valid),
    .m_wr_req_ready  (m_wr_req_ready),
    .m_wr_req_addr   (m_wr_req_addr),
    .m_wr_req_len    (m_wr_req_len),
    .m_wr_data_valid (m_wr_data_valid),
    .m_wr_data_ready (m_wr_data_ready),
    .m_wr_data_data  (m_wr_data_data),
    .m_wr_data_last  (m_wr_data_last),
    .m_cqrsp_valid   (m_cqrsp_valid),
    .m_cqrsp_ready   (m_cqrsp_ready),
    .m_cqrsp_pi      (m_cqrsp_pi),
    .m_cqrsp_ci      (m_cqrsp_ci),
    .irq             (irq),
    .sts_irq_status  (sts_irq_status),
    .cfg_irq_enable  (cfg_irq_enable),
    .s_scqe_valid    (s_scqe_valid),
    .s_scqe_ready    (s_scqe_ready),
    .s_scqe_qpn      (s_scqe_qpn),
    .s_scqe_wr_id    (s_scqe_wr_id),
    .s_scqe_byte_len (s_scqe_byte_len),
    .s_scqe_imm      (s_scqe_imm),
    .s_scqe_op       (s_scqe_op),
    .s_scqe_status   (s_scqe_status),
    .s_scqe_flags    (s_scqe_flags),
    .s_scqe_wqe_idx  (s_scqe_wqe_idx),
    .s_rcqe_valid    (s_rcqe_valid),
    .s_rcqe_ready    (s_rcqe_ready),
    .s_rcqe_qpn      (s_rcqe_qpn),
    .s_rcqe_wr_id    (s_rcqe_wr_id),
    .s_rcqe_byte_len (s_rcqe_byte_len),
    .s_rcqe_imm      (s_rcqe_imm),
    .s_rcqe_op       (s_rcqe_op),
    .s_rcqe_status   (s_rcqe_status),
    .s_rcqe_flags    (s_rcqe_flags),
    .s_rcqe_wqe_idx  (s_rcqe_wqe_idx),
    .s_rcqe_wait_seq (s_rcqe_wait_seq),
    .scatter_done_seq(scatter_done_seq),
    .out_push        (s2_valid),
    .out_room        (out_fifo_ready),
    .head_aeq        (head_aeq)
);

`default_nettype wire
