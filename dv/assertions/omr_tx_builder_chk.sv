// omr_tx_builder_chk: bound checker of omr_tx_builder. MAC side (mac_clk): tvalid held and the
// beat stable until tready; tkeep all ones except on the last beat, where it is a run of ones from
// byte 0; tuser only on the terminating beat of a frame cut by a core reset. Core side: input
// handshakes (pkt, slice, rdrsp, rdrsp_slice, ackq, rd_data, rsp_rd_data) held until taken; rd_req
// and rsp_rd_req held until taken. Command contract: payload_len <= MAX_MTU, no slices exactly for
// a zero-length payload, slice lengths 1..4096 adding up to payload_len with last on
// the final slice of each packet. The QP error report is held until taken.
`default_nettype none

module omr_tx_builder_chk #(
    parameter int DATA_W  = 512,
    parameter int QPN_W   = 14,
    parameter int MAX_MTU = 4096
) (
    input wire                clk,
    input wire                rst,
    input wire                mac_clk,
    input wire                mac_rst,
    input wire                s_pkt_valid,
    input wire                s_pkt_ready,
    input wire [   QPN_W-1:0] s_pkt_qpn,
    input wire [        23:0] s_pkt_psn,
    input wire [        12:0] s_pkt_payload_len,
    input wire [         4:0] s_pkt_nslices,
    input wire                s_slice_valid,
    input wire                s_slice_ready,
    input wire [        47:0] s_slice_addr,
    input wire [        12:0] s_slice_len,
    input wire                s_slice_last,
    input wire                s_rdrsp_valid,
    input wire                s_rdrsp_ready,
    input wire [   QPN_W-1:0] s_rdrsp_qpn,
    input wire [        23:0] s_rdrsp_psn,
    input wire [        12:0] s_rdrsp_payload_len,
    input wire [         4:0] s_rdrsp_nslices,
    input wire                s_rdrsp_slice_valid,
    input wire                s_rdrsp_slice_ready,
    input wire [        47:0] s_rdrsp_slice_addr,
    input wire [        12:0] s_rdrsp_slice_len,
    input wire                s_rdrsp_slice_last,
    input wire                s_ackq_valid,
    input wire                s_ackq_ready,
    input wire [   QPN_W-1:0] s_ackq_qpn,
    input wire [        23:0] s_ackq_psn,
    input wire                m_rd_req_valid,
    input wire                m_rd_req_ready,
    input wire [        47:0] m_rd_req_addr,
    input wire [        12:0] m_rd_req_len,
    input wire [         7:0] m_rd_req_tag,
    input wire                s_rd_data_valid,
    input wire                s_rd_data_ready,
    input wire [  DATA_W-1:0] s_rd_data_data,
    input wire                s_rd_data_last,
    input wire                m_rsp_rd_req_valid,
    input wire                m_rsp_rd_req_ready,
    input wire [        47:0] m_rsp_rd_req_addr,
    input wire [        12:0] m_rsp_rd_req_len,
    input wire [         7:0] m_rsp_rd_req_tag,
    input wire                s_rsp_rd_data_valid,
    input wire                s_rsp_rd_data_ready,
    input wire [  DATA_W-1:0] s_rsp_rd_data_data,
    input wire                s_rsp_rd_data_last,
    input wire [  DATA_W-1:0] m_axis_tx_tdata,
    input wire [DATA_W/8-1:0] m_axis_tx_tkeep,
    input wire                m_axis_tx_tlast,
    input wire                m_axis_tx_tuser,
    input wire                m_axis_tx_tvalid,
    input wire                m_axis_tx_tready,
    // QP error reports
    input wire                m_qperr_valid,
    input wire                m_qperr_ready,
    input wire [   QPN_W-1:0] m_qperr_qpn
);

    localparam int BB = DATA_W / 8;

    function automatic bit keep_ok(logic [BB-1:0] keep, logic last);
        logic [BB:0] plus_one;
        plus_one = {1'b0, keep} + 1'b1;
        // A run of ones from bit 0 plus one is a power of two
        return last ? ((keep[0] == 1'b1) && ((plus_one & (plus_one - 1'b1)) == '0)) : (keep == '1);
    endfunction

    // ---------------------------------------------------------------------------------------------
    // MAC side
    // ---------------------------------------------------------------------------------------------
    a_tx_hold :
    assert property (@(posedge mac_clk) disable iff (mac_rst)
        m_axis_tx_tvalid && !m_axis_tx_tready |=> m_axis_tx_tvalid &&
        $stable(
        {m_axis_tx_tdata, m_axis_tx_tkeep, m_axis_tx_tlast, m_axis_tx_tuser}
    ))
    else $error("omr_tx_builder: TX beat changed before tready");

    a_tx_keep :
    assert property (@(posedge mac_clk) disable iff (mac_rst) m_axis_tx_tvalid |-> keep_ok(
        m_axis_tx_tkeep, m_axis_tx_tlast
    ))
    else
        $error(
            "omr_tx_builder: tkeep %h not contiguous from byte 0 (tlast %0d)",
            m_axis_tx_tkeep,
            m_axis_tx_tlast
        );

    // tuser only on the one-byte terminating beat that ends a frame cut by a core_clk reset
    a_tx_tuser :
    assert property (@(posedge mac_clk) disable iff (mac_rst)
        m_axis_tx_tvalid && m_axis_tx_tuser |-> m_axis_tx_tlast && (m_axis_tx_tkeep == 1))
    else $error("omr_tx_builder: tuser set on a beat other than a terminating beat");

    // ---------------------------------------------------------------------------------------------
    // Core-side handshakes
    // ---------------------------------------------------------------------------------------------
    a_pkt_hold :
    assert property (@(posedge clk) disable iff (rst)
        s_pkt_valid && !s_pkt_ready |=> s_pkt_valid &&
        $stable(
        {s_pkt_qpn, s_pkt_psn, s_pkt_payload_len, s_pkt_nslices}
    ))
    else $error("omr_tx_builder: pkt changed before ready");

    a_slice_hold :
    assert property (@(posedge clk) disable iff (rst)
        s_slice_valid && !s_slice_ready |=> s_slice_valid &&
        $stable(
        {s_slice_addr, s_slice_len, s_slice_last}
    ))
    else $error("omr_tx_builder: slice changed before ready");

    a_rdrsp_hold :
    assert property (@(posedge clk) disable iff (rst)
        s_rdrsp_valid && !s_rdrsp_ready |=> s_rdrsp_valid &&
        $stable(
        {s_rdrsp_qpn, s_rdrsp_psn, s_rdrsp_payload_len, s_rdrsp_nslices}
    ))
    else $error("omr_tx_builder: rdrsp changed before ready");

    a_rdrsp_slice_hold :
    assert property (@(posedge clk) disable iff (rst)
        s_rdrsp_slice_valid && !s_rdrsp_slice_ready |=> s_rdrsp_slice_valid &&
        $stable(
        {s_rdrsp_slice_addr, s_rdrsp_slice_len, s_rdrsp_slice_last}
    ))
    else $error("omr_tx_builder: rdrsp_slice changed before ready");

    a_ackq_hold :
    assert property (@(posedge clk) disable iff (rst)
        s_ackq_valid && !s_ackq_ready |=> s_ackq_valid && $stable(
        {s_ackq_qpn, s_ackq_psn}
    ))
    else $error("omr_tx_builder: ackq changed before ready");

    a_rd_data_hold :
    assert property (@(posedge clk) disable iff (rst)
        s_rd_data_valid && !s_rd_data_ready |=> s_rd_data_valid &&
        $stable(
        {s_rd_data_data, s_rd_data_last}
    ))
    else $error("omr_tx_builder: rd_data changed before ready");

    a_rd_req_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_rd_req_valid && !m_rd_req_ready |=> m_rd_req_valid &&
        $stable(
        {m_rd_req_addr, m_rd_req_len, m_rd_req_tag}
    ))
    else $error("omr_tx_builder: rd_req changed before ready");

    a_rd_req_len :
    assert property (@(posedge clk) disable iff (rst)
        m_rd_req_valid |-> (m_rd_req_len >= 1) && (m_rd_req_len <= 4096))
    else $error("omr_tx_builder: rd_req length %0d outside 1..4096", m_rd_req_len);

    // ---------------------------------------------------------------------------------------------
    // Command contract
    // ---------------------------------------------------------------------------------------------
    a_pkt_len :
    assert property (@(posedge clk) disable iff (rst)
        s_pkt_valid |-> (s_pkt_payload_len <= MAX_MTU) &&
        ((s_pkt_nslices == 0) == (s_pkt_payload_len == 0)))
    else
        $error(
            "omr_tx_builder: pkt payload_len %0d with %0d slices", s_pkt_payload_len, s_pkt_nslices
        );

    a_rdrsp_len :
    assert property (@(posedge clk) disable iff (rst)
        s_rdrsp_valid |-> (s_rdrsp_payload_len <= MAX_MTU) &&
        ((s_rdrsp_nslices == 0) == (s_rdrsp_payload_len == 0)))
    else
        $error(
            "omr_tx_builder: rdrsp payload_len %0d with %0d slices",
            s_rdrsp_payload_len,
            s_rdrsp_nslices
        );

    // Slices of each class against their packet commands, in order (either may come first)
    typedef struct {
        int unsigned len;
        int unsigned nslices;
    } pkt_t;
    typedef struct {
        int unsigned len;
        bit          last;
    } slice_t;
    pkt_t        pkt_q [2] [$];
    slice_t      sl_q  [2] [$];
    int unsigned sl_sum[2];
    int unsigned sl_cnt[2];

    task automatic match(int k);
        forever begin
            pkt_t   p;
            slice_t x;
            while (pkt_q[k].size() != 0 && pkt_q[k][0].nslices == 0) void'(pkt_q[k].pop_front());
            if (pkt_q[k].size() == 0 || sl_q[k].size() == 0) return;
            p = pkt_q[k][0];
            x = sl_q[k].pop_front();
            sl_sum[k] += x.len;
            sl_cnt[k]++;
            if (x.last != (sl_cnt[k] == p.nslices))
                $error(
                    "omr_tx_builder: slice last on slice %0d of %0d (class %0d)",
                    sl_cnt[k],
                    p.nslices,
                    k
                );
            if (sl_cnt[k] == p.nslices) begin
                if (sl_sum[k] != p.len)
                    $error(
                        "omr_tx_builder: slices add up to %0d, payload_len %0d (class %0d)",
                        sl_sum[k],
                        p.len,
                        k
                    );
                void'(pkt_q[k].pop_front());
                sl_sum[k] = 0;
                sl_cnt[k] = 0;
            end
        end
    endtask

    always @(posedge clk) begin
        if (rst) begin
            for (int k = 0; k < 2; k++) begin
                pkt_q[k].delete();
                sl_q[k].delete();
                sl_sum[k] = 0;
                sl_cnt[k] = 0;
            end
        end else begin
            if (s_pkt_valid && s_pkt_ready) pkt_q[0].push_back('{s_pkt_payload_len, s_pkt_nslices});
            if (s_rdrsp_valid && s_rdrsp_ready)
                pkt_q[1].push_back('{s_rdrsp_payload_len, s_rdrsp_nslices});
            if (s_slice_valid && s_slice_ready) sl_q[0].push_back('{s_slice_len, s_slice_last});
            if (s_rdrsp_slice_valid && s_rdrsp_slice_ready)
                sl_q[1].push_back('{s_rdrsp_slice_len, s_rdrsp_slice_last});
            match(0);
            match(1);
        end
    end

    a_slice_len :
    assert property (@(posedge clk) disable iff (rst)
        s_slice_valid |-> (s_slice_len >= 1) && (s_slice_len <= 4096))
    else $error("omr_tx_builder: slice length outside 1..4096");

    a_rsp_rd_data_hold :
    assert property (@(posedge clk) disable iff (rst)
        s_rsp_rd_data_valid && !s_rsp_rd_data_ready |=> s_rsp_rd_data_valid &&
        $stable(
        {s_rsp_rd_data_data, s_rsp_rd_data_last}
    ))
    else $error("omr_tx_builder: rsp_rd_data changed before ready");

    a_rsp_rd_req_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_rsp_rd_req_valid && !m_rsp_rd_req_ready |=> m_rsp_rd_req_valid &&
        $stable(
        {m_rsp_rd_req_addr, m_rsp_rd_req_len, m_rsp_rd_req_tag}
    ))
    else $error("omr_tx_builder: rsp_rd_req changed before ready");

    a_rsp_rd_req_len :
    assert property (@(posedge clk) disable iff (rst)
        m_rsp_rd_req_valid |-> (m_rsp_rd_req_len >= 1) && (m_rsp_rd_req_len <= 4096))
    else $error("omr_tx_builder: rsp_rd_req length %0d outside 1..4096", m_rsp_rd_req_len);

    a_qperr_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_qperr_valid && !m_qperr_ready |=> m_qperr_valid && $stable(
        m_qperr_qpn
    ))
    else $error("omr_tx_builder: QP error report changed before ready");

    a_rdrsp_slice_len :
    assert property (@(posedge clk) disable iff (rst)
        s_rdrsp_slice_valid |-> (s_rdrsp_slice_len >= 1) && (s_rdrsp_slice_len <= 4096))
    else $error("omr_tx_builder: rdrsp slice length outside 1..4096");

endmodule

bind omr_tx_builder omr_tx_builder_chk #(
    .DATA_W (DATA_W),
    .QPN_W  (QPN_W),
    .MAX_MTU(MAX_MTU)
) u_omr_tx_builder_chk (.*);

`default_nettype wire
