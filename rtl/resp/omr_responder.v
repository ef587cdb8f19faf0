// omr_responder: responder for RDMA Write, Write with immediate, Send, Send with immediate and
// the Read hand-off (PSN check, placement, ACK coalescing, NAK, RNR NAK, receive WQEs, CQEs).
// Intake: a received header or an internal entry (a scatter error, a slot check, an expired ACK
// timer) takes one of SLOTS slots and issues its context read at once (tag = slot); responses
// may return out of order into the slot's context RAM. Processing (omr_resp_psn) takes the
// slots in intake order; the forwarding table (omr_resp_fwd) supplies the responder words
// written back after the slot's read was issued. A packet that consumes a receive WQE waits in
// P3 for its fetch (omr_resp_rwqe). Placement (omr_resp_place) writes Write payloads at their
// address and Send payloads along the receive WQE's SGEs; receive CQEs leave (omr_resp_cmpl)
// once their message's write responses are in. Reads go to the read-request table (m_rdreq_*).
// A QP notice (reset or init) ends the QPN's work: a slot it marks (earlier-life bit)
// retires without Read, write-back, QP error, ACK, placement or CQE (a QP-state drop); queued
// actions, ACK requests, CQE records, write records and error log entries of the QPN end too.
// Latency: header to ACK request valid = context read latency + 7 cycles (+ a WQE fetch).
// Throughput: one packet per two cycles for different QPs (a context read and a write-back per
// packet share the context port), one per four cycles on one QP.
// evt: 0 accepted in order, 1 duplicate, 2 out of sequence, 3 ACK, 4 NAK (kind 011), 5 RNR NAK,
// 6 dropped: QP not ready-to-send or earlier life, 7 scatter write error response; evt_ext: 0
// refused, invalid request, 1 refused, remote access, 2 Send beyond the receive buffer, 3 queued
// work of an earlier life ended. Handshakes: valid/ready; ACK requests from a 4-entry FIFO.
`default_nettype none
`include "omr_defs.vh"
`include "omr_resp_defs.vh"

module omr_responder #(
    parameter integer DATA_W        = 512,
    parameter integer NUM_QP        = 16384,
    parameter integer QPN_W         = 14,
    parameter integer SLOTS         = 16,
    // Receive-WQE slots (open Send messages and WQE fetches; power of two, 2 to 16)
    parameter integer RWQE_SLOTS    = 16,
    // Scatter-error log entries: at least SLOTS + 8 (action queue) + 40 (write requests in the
    // DMA engine and on the way to it); see the Responder document, Scatter write errors
    parameter integer ERR_LOG_DEPTH = 64
) (
    // Clock and reset
    input  wire                      clk,
    input  wire                      rst,
    // Configuration
    input  wire [               7:0] cfg_ack_coalesce_count,
    input  wire [              15:0] cfg_ack_coalesce_timer,
    // Received request header (RX parser)
    input  wire                      s_rxreq_hdr_valid,
    output wire                      s_rxreq_hdr_ready,
    input  wire [         QPN_W-1:0] s_rxreq_hdr_qpn,
    input  wire [               7:0] s_rxreq_hdr_opcode,
    input  wire [              23:0] s_rxreq_hdr_psn,
    input  wire                      s_rxreq_hdr_ack_req,
    input  wire                      s_rxreq_hdr_solicited,
    input  wire [              23:0] s_rxreq_hdr_msn,
    input  wire [              63:0] s_rxreq_hdr_raddr,
    input  wire [              31:0] s_rxreq_hdr_key,
    input  wire [              31:0] s_rxreq_hdr_msg_len,
    input  wire [              31:0] s_rxreq_hdr_imm,
    input  wire [              12:0] s_rxreq_hdr_payload_len,
    input  wire [              47:0] s_rxreq_hdr_smac,
    input  wire [              31:0] s_rxreq_hdr_sip,
    input  wire [              15:0] s_rxreq_hdr_sport,
    input  wire                      s_rxreq_hdr_vlan_en,
    input  wire [              15:0] s_rxreq_hdr_vlan_tci,
    // Received request payload
    input  wire                      s_rxreq_data_valid,
    output wire                      s_rxreq_data_ready,
    input  wire [        DATA_W-1:0] s_rxreq_data_data,
    input  wire                      s_rxreq_data_last,
    // Context cache client: request
    output wire                      m_ctx_req_valid,
    input  wire                      m_ctx_req_ready,
    output wire [         QPN_W-1:0] m_ctx_req_qpn,
    output wire                      m_ctx_req_write,
    output wire [              15:0] m_ctx_req_wmask,
    output wire [    `OMR_CTX_W-1:0] m_ctx_req_wdata,
    output wire [`OMR_CTX_TAG_W-1:0] m_ctx_req_tag,
    // Context cache client: response
    input  wire                      s_ctx_rsp_valid,
    output wire                      s_ctx_rsp_ready,
    input  wire [`OMR_CTX_TAG_W-1:0] s_ctx_rsp_tag,
    input  wire [    `OMR_CTX_W-1:0] s_ctx_rsp_data,
    // DMA write client (scatter): request
    output wire                      m_wr_req_valid,
    input  wire                      m_wr_req_ready,
    output wire [   `OMR_ADDR_W-1:0] m_wr_req_addr,
    output wire [`OMR_DMA_LEN_W-1:0] m_wr_req_len,
    output wire [`OMR_DMA_TAG_W-1:0] m_wr_req_tag,
    // DMA write client: data
    output wire                      m_wr_data_valid,
    input  wire                      m_wr_data_ready,
    output wire [        DATA_W-1:0] m_wr_data_data,
    output wire                      m_wr_data_last,
    // DMA write client: response
    input  wire                      s_wr_rsp_valid,
    output wire                      s_wr_rsp_ready,
    input  wire [`OMR_DMA_TAG_W-1:0] s_wr_rsp_tag,
    input  wire                      s_wr_rsp_err,
    // DMA read client (receive WQE fetch): request
    output wire                      m_rd_req_valid,
    input  wire                      m_rd_req_ready,
    output wire [   `OMR_ADDR_W-1:0] m_rd_req_addr,
    output wire [`OMR_DMA_LEN_W-1:0] m_rd_req_len,
    output wire [`OMR_DMA_TAG_W-1:0] m_rd_req_tag,
    // DMA read client: data
    input  wire                      s_rd_data_valid,
    output wire                      s_rd_data_ready,
    input  wire [        DATA_W-1:0] s_rd_data_data,
    input  wire                      s_rd_data_last,
    input  wire [`OMR_DMA_TAG_W-1:0] s_rd_data_tag,
    input  wire                      s_rd_data_err,
    // ACK request (TX frame builder)
    output wire                      m_ackq_valid,
    input  wire                      m_ackq_ready,
    output wire [         QPN_W-1:0] m_ackq_qpn,
    output wire [              23:0] m_ackq_psn,
    output wire [              23:0] m_ackq_msn,
    output wire [               7:0] m_ackq_synd,
    output wire [              47:0] m_ackq_dmac,
    output wire [              31:0] m_ackq_dip,
    output wire                      m_ackq_vlan_en,
    output wire [              15:0] m_ackq_vlan_tci,
    output wire [              23:0] m_ackq_rqpn,
    output wire [              15:0] m_ackq_sport,
    output wire [               5:0] m_ackq_dscp,
    // Receive CQE request (completion unit)
    output wire                      m_rcqe_valid,
    input  wire                      m_rcqe_ready,
    output wire [              15:0] m_rcqe_cqn,
    output wire [         QPN_W-1:0] m_rcqe_qpn,
    output wire [              63:0] m_rcqe_wr_id,
    output wire [              31:0] m_rcqe_byte_len,
    output wire [              31:0] m_rcqe_imm,
    output wire [               7:0] m_rcqe_op,
    output wire [               7:0] m_rcqe_status,
    output wire [               7:0] m_rcqe_flags,
    output wire [              15:0] m_rcqe_wqe_idx,
    output wire [              15:0] m_rcqe_wait_seq,
    // QP error: a scatter write or receive-WQE fetch of the QP failed (completion unit)
    output wire                      m_qperr_valid,
    input  wire                      m_qperr_ready,
    output wire [         QPN_W-1:0] m_qperr_qpn,
    output wire [    `OMR_CQS_W-1:0] m_qperr_status,
    // RDMA Read hand-off: Read requests to the read-request table (push stream; ready does not
    // depend on valid) and the table's room for a new Read
    output wire                      m_rdreq_valid,
    input  wire                      m_rdreq_ready,
    output wire                      m_rdreq_dup,
    output wire [         QPN_W-1:0] m_rdreq_qpn,
    output wire [              23:0] m_rdreq_psn,
    output wire [              23:0] m_rdreq_cnt,
    output wire [   `OMR_ADDR_W-1:0] m_rdreq_addr,
    output wire [              31:0] m_rdreq_len,
    output wire [              23:0] m_rdreq_msn,
    output wire [               2:0] m_rdreq_mtu,
    output wire [              47:0] m_rdreq_dmac,
    output wire [              31:0] m_rdreq_dip,
    output wire                      m_rdreq_vlan_en,
    output wire [              15:0] m_rdreq_vlan_tci,
    output wire [              23:0] m_rdreq_rqpn,
    output wire [              15:0] m_rdreq_sport,
    output wire [               5:0] m_rdreq_dscp,
    input  wire                      rdreq_room,
    // Read ordering counts of the placement (to the read-request table)
    output wire [              39:0] m_scatter_act_in_cnt,
    output wire [              39:0] m_scatter_act_done_cnt,
    output wire [              15:0] m_scatter_req_cnt,
    // QP notices (observed: one per notice taken on qpcfg); the reset or init state
    // keeps the Reads of the QPN's packets in the slots from the read-request table
    input  wire                      s_qpcfg_valid,
    input  wire [         QPN_W-1:0] s_qpcfg_qpn,
    input  wire [    `OMR_QPS_W-1:0] s_qpcfg_state,
    // QP-state and refusal drop report (to the RX parser's drop record)
    output wire                      m_qps_drop_valid,
    output wire [         QPN_W-1:0] m_qps_drop_qpn,
    output wire [`OMR_RX_DROP_W-1:0] m_qps_drop_reason,
    // Counter events
    output wire [               7:0] evt,
    output wire [`OMR_EVT_EXT_W-1:0] evt_ext
);

    localparam integer SW = $clog2(SLOTS);
    localparam integer SH_W = `OMR_SH_FIXED_W + QPN_W;
    localparam integer RS_W = `OMR_RS_W;
    localparam integer CI_W = `OMR_CI_W;
    localparam [SW:0] SLOTS_FULL = SLOTS[SW:0];
    localparam integer CREQ_W = 1 + QPN_W + SW + RS_W;
    localparam integer DEST_W = 48 + 32 + 1 + 16 + 24 + 16 + 6;
    localparam integer ACKQ_W = QPN_W + 24 + 24 + 8 + DEST_W;
    localparam integer RSW = $clog2(RWQE_SLOTS);
    localparam integer RC_W = `OMR_RC_FIXED_W + QPN_W;
    localparam [15:0] RESP_WMASK = (16'd1 << `OMR_CTXW_RESP_POS) | (16'd1 << `OMR_CTXW_RESP_ACK) |
                                   (16'd1 << `OMR_CTXW_SR_LO) | (16'd1 << `OMR_CTXW_SR_HI);
    localparam [15:0] SPORT_BASE = `OMR_UDP_SPORT_BASE;
    // Scatter write requests in flight (write records): above the DMA engine's write records
    // of one client (32 at enclosure-100g) and the registers on the way, so it does not limit
    localparam integer WR_OUT = 64;
    // ACK request FIFO entries (power of two: its side copies wrap with the pointers)
    localparam integer ACKQ_DEPTH = 4;
    localparam integer AKQ_W = $clog2(ACKQ_DEPTH);

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((DATA_W != 128) && (DATA_W != 256) && (DATA_W != 512)) begin : g_bad_data_w
            omr_param_error_responder_data_w u_error ();
        end
        if ((QPN_W < 1) || (QPN_W > 24) || (NUM_QP < 2) || (NUM_QP > (1 << QPN_W))) begin : g_bad_qp
            omr_param_error_responder_num_qp u_error ();
        end
        if ((SLOTS < 4) || (SLOTS > 128) || ((SLOTS & (SLOTS - 1)) != 0)) begin : g_bad_slots
            omr_param_error_responder_slots u_error ();
        end
        if (ERR_LOG_DEPTH < SLOTS + 48) begin : g_bad_err_log_depth
            omr_param_error_responder_err_log_depth u_error ();
        end
        if ((RWQE_SLOTS < 2) || (RWQE_SLOTS > (1 << `OMR_RWQE_SLOT_W)) ||
            ((RWQE_SLOTS & (RWQE_SLOTS - 1)) != 0)) begin : g_bad_rwqe_slots
            omr_param_error_responder_rwqe_slots u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Slots: allocation in intake order, context arrival, processing in intake order
    // ---------------------------------------------------------------------------------------------
    reg  [     SW:0] slot_cnt_reg;
    reg  [     SW:0] slot_cnt_next;
    reg  [   SW-1:0] tail_reg;
    reg  [   SW-1:0] head_reg;
    reg  [SLOTS-1:0] rdy_reg;  // context of the slot has arrived, not yet taken
    reg  [SLOTS-1:0] rdy_next;
    reg  [SLOTS-1:0] occ_reg;  // slot holds an entry (its read issued, not yet retired)
    reg  [SLOTS-1:0] occ_next;

    wire             creq_ready;
    wire             tmr_exp_valid;
    wire [QPN_W-1:0] tmr_exp_qpn;
    wire             serr_valid;
    wire [QPN_W-1:0] serr_qpn;
    wire             serr_life;
    wire             werr_valid;
    wire [QPN_W-1:0] werr_qpn;
    wire             chk_valid;
    wire [QPN_W-1:0] chk_qpn;
    wire [  RSW-1:0] chk_slot;
    wire             ret_valid;
    wire [   SW-1:0] ret_slot;
    wire             ret_write;
    wire [QPN_W-1:0] ret_qpn;
    wire [ RS_W-1:0] ret_state;
    wire             load_ready;
    wire             rdreq_valid;
    wire             ret_life;
    wire             qperr_req;

    // Write-backs go first on the ordered request path; an intake needs a free slot and the path.
    // Internal entries (a scatter error, a receive-WQE slot check, then an expired ACK timer) go
    // before headers. A retire of a QP's earlier life (ret_life) writes nothing back.
    wire             ret_wb = ret_write && !ret_life;
    wire             wb_valid = ret_valid && ret_wb;
    wire             can_intake = (slot_cnt_reg != SLOTS_FULL) && creq_ready && !wb_valid;
    wire             int_wait = serr_valid || chk_valid || tmr_exp_valid;
    wire             intake_serr = serr_valid && can_intake;
    wire             intake_chk = chk_valid && can_intake && !serr_valid;
    wire             intake_tmr = tmr_exp_valid && can_intake && !serr_valid && !chk_valid;
    wire             intake_int = intake_serr || intake_chk || intake_tmr;
    wire             intake_hdr = s_rxreq_hdr_valid && can_intake && !int_wait;
    wire             intake = intake_int || intake_hdr;
    wire             load = rdy_reg[head_reg] && load_ready;

    assign s_rxreq_hdr_ready = can_intake && !int_wait;

    always @* begin
        slot_cnt_next = slot_cnt_reg;
        if (intake && !ret_valid) begin
            slot_cnt_next = slot_cnt_reg + 1'b1;
        end else if (!intake && ret_valid) begin
            slot_cnt_next = slot_cnt_reg - 1'b1;
        end
    end

    always @* begin
        rdy_next = rdy_reg;
        if (load) begin
            rdy_next[head_reg] = 1'b0;
        end
        if (s_ctx_rsp_valid) begin
            rdy_next[s_ctx_rsp_tag[SW-1:0]] = 1'b1;
        end
    end

    always @* begin
        occ_next = occ_reg;
        if (ret_valid) begin
            occ_next[ret_slot] = 1'b0;
        end
        if (intake) begin
            occ_next[tail_reg] = 1'b1;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            slot_cnt_reg <= {(SW + 1) {1'b0}};
            tail_reg     <= {SW{1'b0}};
            head_reg     <= {SW{1'b0}};
            rdy_reg      <= {SLOTS{1'b0}};
            occ_reg      <= {SLOTS{1'b0}};
        end else begin
            slot_cnt_reg <= slot_cnt_next;
            rdy_reg      <= rdy_next;
            occ_reg      <= occ_next;
            if (intake) begin
                tail_reg <= tail_reg + 1'b1;
            end
            if (load) begin
                head_reg <= head_reg + 1'b1;
            end
        end
    end

    // Slot header RAM: written at intake, read when the slot is loaded into processing (after its
    // context arrived, so never in the cycle of its write)
    wire [SH_W-1:0] sh_in;
    wire [SH_W-1:0] sh_out;

    // The fields are selected by the offered entry (internal entries by priority, else the
    // header), not by the intake decision: they are used only in a cycle with an intake, which
    // takes exactly that entry, and the free-slot and request-path terms stay off these muxes
    wire offer_serr = serr_valid;
    wire offer_chk = chk_valid && !serr_valid;
    wire offer_tmr = tmr_exp_valid && !serr_valid && !chk_valid;
    wire [     7:0] int_kind = offer_serr ? `OMR_RESP_INT_SERR :
                            (offer_chk ? `OMR_RESP_INT_CHK : `OMR_RESP_INT_ACK);
    wire [23:0] chk_psn = {{(24 - RSW) {1'b0}}, chk_slot};

    assign sh_in[`OMR_SH_TIMER_LSB] = int_wait;
    assign sh_in[`OMR_SH_OPCODE_LSB+:8] = int_wait ? int_kind : s_rxreq_hdr_opcode;
    assign sh_in[`OMR_SH_PSN_LSB+:24] = offer_chk ? chk_psn : s_rxreq_hdr_psn;
    assign sh_in[`OMR_SH_ACKREQ_LSB] = s_rxreq_hdr_ack_req;
    assign sh_in[`OMR_SH_RADDR_LSB+:`OMR_ADDR_W] = s_rxreq_hdr_raddr[`OMR_ADDR_W-1:0];
    assign sh_in[`OMR_SH_MSG_LEN_LSB+:32] = s_rxreq_hdr_msg_len;
    assign sh_in[`OMR_SH_IMM_LSB+:32] = s_rxreq_hdr_imm;
    assign sh_in[`OMR_SH_PLEN_LSB+:13] = int_wait ? 13'd0 : s_rxreq_hdr_payload_len;
    assign sh_in[`OMR_SH_RADDR_HI_LSB] = (s_rxreq_hdr_raddr[63:`OMR_ADDR_W] != 16'd0);
    assign sh_in[`OMR_SH_QPN_LSB+:QPN_W]         = offer_serr ? serr_qpn :
                                                   offer_chk ? chk_qpn :
                                                   offer_tmr ? tmr_exp_qpn : s_rxreq_hdr_qpn;

    omr_ram_1r1w #(
        .WIDTH(SH_W),
        .DEPTH(SLOTS)
    ) u_sh_ram (
        .clk    (clk),
        .wr_en  (intake),
        .wr_addr(tail_reg),
        .wr_data(sh_in),
        .rd_en  (load),
        .rd_addr(head_reg),
        .rd_data(sh_out)
    );

    // Scatter-error marks: a write response with an error marks every entry of its QP in a slot
    // (also the one taken in that cycle), so the receive CQE records those entries make leave
    // with an error status; the QP's packets after them wait behind its internal entry (the
    // intake takes no header while the error log holds one). The QPN of each slot is kept in
    // flops for this compare.
    reg     [QPN_W-1:0] slot_qpn_reg                               [0:SLOTS-1];
    reg     [SLOTS-1:0] mark_reg;
    wire    [QPN_W-1:0] intake_qpn = sh_in[`OMR_SH_QPN_LSB+:QPN_W];
    integer             km;

    always @(posedge clk) begin
        for (km = 0; km < SLOTS; km = km + 1) begin
            if (intake && (tail_reg == km[SW-1:0])) begin
                slot_qpn_reg[km] <= intake_qpn;
                mark_reg[km]     <= werr_valid && (werr_qpn == intake_qpn);
            end else if (werr_valid && occ_reg[km] && (slot_qpn_reg[km] == werr_qpn)) begin
                mark_reg[km] <= 1'b1;
            end
        end
    end

    // Earlier-life bits: a QP notice with the reset or init state, registered in the
    // cycle it is taken (T) and served in T + 1, marks every slot occupied by its QPN in T + 1.
    // The notice comes after the context cache accepted the word 0 write, so every slot whose
    // context read was made before the write is occupied in T + 1 or has retired by T (its Read
    // is then in the read-request table or its input FIFO, which end it; its write-back is on
    // the ordered path ahead of firmware's next write of the QP). A marked slot's retire (and the
    // retire in T + 1 of the notice's QPN, compared directly: ret_life) hands no Read to the
    // table, writes no context write-back and leaves the forwarding table's rows of its QPN
    // alone. Marking a slot taken after the write (in T) is harmless: its read returns the
    // written state, not ready-to-send, and its packet is a QP-state drop, which writes nothing.
    // Taking a slot clears its bit.
    wire                ntc_v;
    wire    [QPN_W-1:0] ntc_qpn;
    reg     [SLOTS-1:0] life_reg;
    reg     [SLOTS-1:0] life_next;
    integer             kl;

    omr_qp_notice #(
        .QPN_W(QPN_W)
    ) u_notice (
        .clk      (clk),
        .rst      (rst),
        .s_valid  (s_qpcfg_valid),
        .s_qpn    (s_qpcfg_qpn),
        .s_state  (s_qpcfg_state),
        .end_valid(ntc_v),
        .end_qpn  (ntc_qpn)
    );

    // An intake takes the earlier-life bit of a scatter-error log entry that a notice ended, and
    // is marked by the notice served in its own cycle (its read follows the word 0 write)
    wire intake_life = (offer_serr && serr_life) || (ntc_v && (intake_qpn == ntc_qpn));

    always @* begin
        life_next = life_reg;
        for (kl = 0; kl < SLOTS; kl = kl + 1) begin
            if (intake && (tail_reg == kl[SW-1:0])) begin
                life_next[kl] = intake_life;
            end else if (ntc_v && occ_reg[kl] && (slot_qpn_reg[kl] == ntc_qpn)) begin
                life_next[kl] = 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            life_reg <= {SLOTS{1'b0}};
        end else begin
            life_reg <= life_next;
        end
    end

    // A retire of a slot marked by a QP notice, or of the QPN of the notice served now: a
    // registered bit by the P4 slot and a QPN compare of two registers. Such a retire also
    // reports no QP error (qperr_req), sends no ACK or NAK, pushes no ACK timer entry, places
    // nothing (its action becomes a discard of its payload) and writes no receive CQE (its
    // record only releases its receive-WQE slot); it is counted as a QP-state drop.
    assign ret_life = life_reg[ret_slot] || (ntc_v && (ntc_qpn == ret_qpn));

    // Context RAM: the fields the responder uses, written when the read response arrives
    wire [      RS_W-1:0] rs_in;
    wire [      CI_W-1:0] ci_in;
    wire [      RS_W-1:0] rs_out;
    wire [      CI_W-1:0] ci_out;
    wire [`OMR_CTX_W-1:0] cd = s_ctx_rsp_data;

    assign rs_in[`OMR_RS_EPSN_LSB+:24] = cd[`OMR_CTX_EPSN_LSB+:24];
    assign rs_in[`OMR_RS_RMSN_LSB+:24] = cd[`OMR_CTX_RMSN_LSB+:24];
    assign rs_in[`OMR_RS_RQ_CI_LSB+:16] = cd[`OMR_CTX_RQ_CI_LSB+:16];
    assign rs_in[`OMR_RS_ACK_PEND_LSB+:8] = cd[`OMR_CTX_ACK_PEND_LSB+:8];
    assign rs_in[`OMR_RS_NAK_SENT_LSB] = cd[`OMR_CTX_NAK_SENT_LSB];
    assign rs_in[`OMR_RS_RECV_OFF_LSB+:32] = cd[`OMR_CTX_RECV_OFF_LSB+:32];
    assign rs_in[`OMR_RS_BITMAP_LSB+:128] = cd[`OMR_CTX_SR_BITMAP_LSB+:128];
    assign rs_in[`OMR_RS_MSG_STATE_LSB+:2] = cd[`OMR_CTX_MSG_STATE_LSB+:2];
    assign rs_in[`OMR_RS_REFUSED_LSB] = cd[`OMR_CTX_REFUSED_LSB];
    assign rs_in[`OMR_RS_RWQE_VALID_LSB] = cd[`OMR_CTX_RWQE_VALID_LSB];
    assign rs_in[`OMR_RS_RWQE_SLOT_LSB+:`OMR_RWQE_SLOT_W] =
        cd[`OMR_CTX_RWQE_SLOT_LSB+:`OMR_RWQE_SLOT_W];
    assign rs_in[`OMR_RS_RSP_ERR_LSB] = cd[`OMR_CTX_RSP_ERR_LSB];

    assign ci_in[`OMR_CI_STATE_LSB+:3] = cd[`OMR_CTX_STATE_LSB+:3];
    assign ci_in[`OMR_CI_RETX_LSB] = cd[`OMR_CTX_RETX_MODE_LSB];
    assign ci_in[`OMR_CI_VLAN_EN_LSB] = cd[`OMR_CTX_VLAN_EN_LSB];
    assign ci_in[`OMR_CI_VLAN_TCI_LSB+:16] = cd[`OMR_CTX_VLAN_TCI_LSB+:16];
    assign ci_in[`OMR_CI_MIN_RNR_LSB+:5] = cd[`OMR_CTX_MIN_RNR_LSB+:5];
    assign ci_in[`OMR_CI_DMAC_LSB+:48] = cd[`OMR_CTX_DMAC_LSB+:48];
    assign ci_in[`OMR_CI_SPORT_LSB+:16] = cd[`OMR_CTX_SPORT_LSB+:16];
    assign ci_in[`OMR_CI_DIP_LSB+:32] = cd[`OMR_CTX_DIP_LSB+:32];
    assign ci_in[`OMR_CI_RQPN_LSB+:24] = cd[`OMR_CTX_RQPN_LSB+:24];
    assign ci_in[`OMR_CI_DSCP_LSB+:6] = cd[`OMR_CTX_DSCP_LSB+:6];
    assign ci_in[`OMR_CI_RCQ_LSB+:16] = cd[`OMR_CTX_RCQ_LSB+:16];
    assign ci_in[`OMR_CI_RQ_PI_LSB+:16] = cd[`OMR_CTX_RQ_PI_LSB+:16];
    assign ci_in[`OMR_CI_MTU_LSB+:3] = cd[`OMR_CTX_MTU_LSB+:3];
    assign ci_in[`OMR_CI_RQ_BASE_LSB+:48] = cd[`OMR_CTX_RQ_BASE_LSB+:48];
    assign ci_in[`OMR_CI_RQ_LOG_LSB+:4] = cd[`OMR_CTX_RQ_LOG_LSB+:4];

    omr_ram_1r1w #(
        .WIDTH(RS_W + CI_W),
        .DEPTH(SLOTS)
    ) u_ctx_ram (
        .clk    (clk),
        .wr_en  (s_ctx_rsp_valid),
        .wr_addr(s_ctx_rsp_tag[SW-1:0]),
        .wr_data({ci_in, rs_in}),
        .rd_en  (load),
        .rd_addr(head_reg),
        .rd_data({ci_out, rs_out})
    );

    // Every response has a slot waiting for it
    assign s_ctx_rsp_ready = 1'b1;

    // ---------------------------------------------------------------------------------------------
    // Processing pipeline and forwarding table
    // ---------------------------------------------------------------------------------------------
    wire [QPN_W-1:0] lk_qpn;
    wire [   SW-1:0] lk_slot;
    wire             lk_hit;
    wire [      3:0] b_slot;
    wire             p2_valid;
    wire [QPN_W-1:0] p2_qpn;
    wire             p2_bound;
    wire             p2_rts;
    wire [      3:0] q3_slot;
    wire [QPN_W-1:0] q3_qpn;
    wire             q3_own;
    wire             bind_valid;
    wire [      3:0] bind_slot;
    wire             unbind_valid;
    wire             press;
    wire             mp_valid;
    wire [     36:0] b_pos;
    wire [     36:0] b_total;
    wire [ RS_W-1:0] lk_state;
    wire             ackf_ready;
    wire             act_ready;
    wire             cqef_ready;
    wire             tmr_ready;
    wire             ack_valid;
    wire [     23:0] ack_psn;
    wire [     23:0] ack_msn;
    wire [      7:0] ack_synd;
    wire [ CI_W-1:0] ack_ci;
    wire             act_valid;
    wire [      1:0] act_kind;
    wire             act_cqe;
    wire             act_first;
    wire [     47:0] act_addr;
    wire [      3:0] act_slot;
    wire [     12:0] act_len;
    wire             rc_valid;
    wire [ RC_W-1:0] rc_data;
    reg  [ RC_W-1:0] rc_data_marked;
    wire             fqerr_valid;
    wire             fqerr_ready;
    wire             fq_valid;
    wire             fq_ready;
    wire [     47:0] fq_base;
    wire [      3:0] fq_log;
    wire [     15:0] fq_idx;
    wire [     15:0] fq_pi;
    wire [  RSW-1:0] fq_slot;
    wire [      3:0] fq_slot_x = {{(`OMR_RWQE_SLOT_W - RSW) {1'b0}}, fq_slot};
    wire [      3:0] q_slot;
    wire             q_rdy;
    wire [      2:0] q_nseg;
    wire [     36:0] q_total;
    wire             q_err;
    wire             rel_valid;
    wire             pf_ready;
    reg  [SLOTS-1:0] pf_valid_reg;
    reg  [      3:0] pf_slot_reg                                              [0:SLOTS-1];
    reg  [     15:0] pf_idx_reg                                               [0:SLOTS-1];
    wire             nx_valid;
    wire [     15:0] nx_idx;
    // Prefetch filters (below): the last context-arrival prefetch issued, the next-WQE register,
    // the newest consumption
    reg              la_valid_reg;
    reg  [QPN_W-1:0] la_qpn_reg;
    reg  [     15:0] la_idx_reg;
    wire             nxh_valid;
    wire [QPN_W-1:0] nxh_qpn;
    wire [     15:0] nxh_idx;
    wire             lc_take;
    wire             lc_valid;
    wire [QPN_W-1:0] lc_qpn;
    wire [     15:0] lc_ci;
    wire [      3:0] rel_slot;
    wire             p3_adv;
    wire [   SW-1:0] p3_slot;
    wire             tmr_push;
    wire             evt_inorder;
    wire             evt_dup;
    wire             evt_ooo;
    wire             evt_qp_state;
    wire             evt_refuse_inv;
    wire             evt_refuse_acc;

    omr_resp_psn #(
        .QPN_W(QPN_W),
        .SLOTS(SLOTS)
    ) u_psn (
        .clk                   (clk),
        .rst                   (rst),
        .cfg_ack_coalesce_count(cfg_ack_coalesce_count),
        .cfg_ack_coalesce_timer(cfg_ack_coalesce_timer),
        .s_load                (load),
        .s_load_slot           (head_reg),
        .m_load_ready          (load_ready),
        .s_sh                  (sh_out),
        .s_ci                  (ci_out),
        .s_rs                  (rs_out),
        .s_pf_valid            (pf_valid_reg[p3_slot]),
        .s_pf_slot             (pf_slot_reg[p3_slot]),
        .s_pf_idx              (pf_idx_reg[p3_slot]),
        .m_fq_valid            (fq_valid),
        .s_fq_ready            (fq_ready),
        .m_fq_base             (fq_base),
        .m_fq_log              (fq_log),
        .m_fq_idx              (fq_idx),
        .m_fq_pi               (fq_pi),
        .s_fq_slot             (fq_slot_x),
        .m_q_slot              (q_slot),
        .s_q_rdy               (q_rdy),
        .s_q_nseg              (q_nseg),
        .s_q_total             (q_total),
        .s_q_err               (q_err),
        .m_rel_valid           (rel_valid),
        .m_rel_slot            (rel_slot),
        .m_nx_valid            (nx_valid),
        .s_nx_ready            (pf_ready),
        .m_nx_idx              (nx_idx),
        .m_nxh_valid           (nxh_valid),
        .m_nxh_qpn             (nxh_qpn),
        .m_nxh_idx             (nxh_idx),
        .m_lc_take             (lc_take),
        .m_lc_valid            (lc_valid),
        .m_lc_qpn              (lc_qpn),
        .m_lc_ci               (lc_ci),
        .m_p3_adv              (p3_adv),
        .m_p3_slot             (p3_slot),
        .m_q3_slot             (q3_slot),
        .m_q3_qpn              (q3_qpn),
        .s_q3_own              (q3_own),
        .m_bind_valid          (bind_valid),
        .m_bind_slot           (bind_slot),
        .m_unbind_valid        (unbind_valid),
        .m_press               (press),
        .m_lk_qpn              (lk_qpn),
        .m_lk_slot             (lk_slot),
        .s_lk_hit              (lk_hit),
        .s_lk_state            (lk_state),
        .m_p2_valid            (p2_valid),
        .m_p2_qpn              (p2_qpn),
        .m_p2_bound            (p2_bound),
        .m_p2_rts              (p2_rts),
        .m_b_slot              (b_slot),
        .s_b_pos               (b_pos),
        .s_b_total             (b_total),
        .s_ctx_ready           (creq_ready),
        .s_ack_ready           (ackf_ready),
        .s_act_ready           (act_ready),
        .s_cqe_ready           (cqef_ready),
        .s_tmr_ready           (tmr_ready),
        .s_fqerr_ready         (fqerr_ready),
        .s_rdreq_ready         (m_rdreq_ready),
        .s_rdreq_room          (rdreq_room),
        .m_ret_valid           (ret_valid),
        .m_ret_slot            (ret_slot),
        .m_ret_write           (ret_write),
        .m_ret_qpn             (ret_qpn),
        .m_ret_state           (ret_state),
        .m_ack_valid           (ack_valid),
        .m_ack_psn             (ack_psn),
        .m_ack_msn             (ack_msn),
        .m_ack_synd            (ack_synd),
        .m_ack_ci              (ack_ci),
        .m_act_valid           (act_valid),
        .m_act_kind            (act_kind),
        .m_act_cqe             (act_cqe),
        .m_act_first           (act_first),
        .m_act_addr            (act_addr),
        .m_act_slot            (act_slot),
        .m_act_len             (act_len),
        .m_rc_valid            (rc_valid),
        .m_rc_data             (rc_data),
        .m_fqerr_valid         (fqerr_valid),
        .m_tmr_valid           (tmr_push),
        .m_rdreq_valid         (rdreq_valid),
        .m_rdreq_dup           (m_rdreq_dup),
        .m_rdreq_len           (m_rdreq_len),
        .m_rdreq_psn           (m_rdreq_psn),
        .m_rdreq_cnt           (m_rdreq_cnt),
        .m_evt_inorder         (evt_inorder),
        .m_evt_dup             (evt_dup),
        .m_evt_ooo             (evt_ooo),
        .m_evt_qp_state        (evt_qp_state),
        .m_evt_refuse_inv      (evt_refuse_inv),
        .m_evt_refuse_acc      (evt_refuse_acc)
    );

    // The record of a marked entry carries the mark; the record of a retire of a QP's earlier
    // life writes no CQE
    always @* begin
        rc_data_marked                   = rc_data;
        rc_data_marked[`OMR_RC_ERR_LSB]  = rc_data[`OMR_RC_ERR_LSB] || mark_reg[ret_slot];
        rc_data_marked[`OMR_RC_EMIT_LSB] = rc_data[`OMR_RC_EMIT_LSB] && !ret_life;
    end

    // The action of a retire of a QP's earlier life: a write or send becomes a discard (the
    // payload beats are consumed, nothing is written)
    wire       act_placed = (act_kind == `OMR_ACT_WRITE) || (act_kind == `OMR_ACT_SEND);
    wire [1:0] act_kind_eff = (ret_life && act_placed) ? `OMR_ACT_DISCARD : act_kind;

    // Ownership of the receive-WQE slots bound to open Send messages, and their checks
    omr_resp_own #(
        .QPN_W(QPN_W),
        .SLOTS(RWQE_SLOTS)
    ) u_own (
        .clk           (clk),
        .rst           (rst),
        .s_bind_valid  (bind_valid),
        .s_bind_slot   (bind_slot[RSW-1:0]),
        .s_bind_qpn    (ret_qpn),
        .s_unbind_valid(unbind_valid),
        .s_unbind_slot (act_slot[RSW-1:0]),
        .s_p2_valid    (p2_valid),
        .s_p2_qpn      (p2_qpn),
        .s_p2_bound    (p2_bound),
        .s_p2_slot     (b_slot[RSW-1:0]),
        .s_p2_rts      (p2_rts),
        .s_press       (press),
        .m_chk_valid   (chk_valid),
        .m_chk_ready   (intake_chk),
        .m_chk_qpn     (chk_qpn),
        .m_chk_slot    (chk_slot),
        .s_q3_slot     (q3_slot[RSW-1:0]),
        .s_q3_qpn      (q3_qpn),
        .m_q3_own      (q3_own)
    );

    // Stale mask of a write-back: the other slots whose reads are already on the request path
    wire [SLOTS-1:0] ret_onehot = {{(SLOTS - 1) {1'b0}}, 1'b1} << ret_slot;

    omr_resp_fwd #(
        .SLOTS(SLOTS),
        .QPN_W(QPN_W)
    ) u_fwd (
        .clk        (clk),
        .rst        (rst),
        .s_lk_qpn   (lk_qpn),
        .s_lk_slot  (lk_slot),
        .m_lk_hit   (lk_hit),
        .m_lk_state (lk_state),
        .s_ret_valid(ret_valid),
        .s_ret_slot (ret_slot),
        .s_ret_write(ret_wb),
        .s_ret_qpn  (ret_qpn),
        .s_ret_state(ret_state),
        .s_ret_stale(occ_reg & ~ret_onehot)
    );

    // ---------------------------------------------------------------------------------------------
    // Ordered context request path: write-back or read, one per cycle
    // ---------------------------------------------------------------------------------------------
    wire creq_valid = wb_valid || intake;
    wire [CREQ_W-1:0] creq_in = wb_valid ? {1'b1, ret_qpn, ret_slot, ret_state} :
                                           {1'b0, sh_in[`OMR_SH_QPN_LSB+:QPN_W], tail_reg,
                                            {RS_W{1'b0}}};
    wire [CREQ_W-1:0] creq_out;

    omr_skid_buffer #(
        .WIDTH(CREQ_W)
    ) u_creq_slice (
        .clk    (clk),
        .rst    (rst),
        .s_valid(creq_valid),
        .s_ready(creq_ready),
        .s_data (creq_in),
        .m_valid(m_ctx_req_valid),
        .m_ready(m_ctx_req_ready),
        .m_data (creq_out)
    );

    wire [RS_W-1:0] wb_state = creq_out[RS_W-1:0];
    wire [  SW-1:0] creq_tag = creq_out[RS_W+:SW];

    assign m_ctx_req_write = creq_out[CREQ_W-1];
    assign m_ctx_req_qpn   = creq_out[RS_W+SW+:QPN_W];
    assign m_ctx_req_wmask = m_ctx_req_write ? RESP_WMASK : 16'h0000;
    assign m_ctx_req_tag   = {{(`OMR_CTX_TAG_W - SW) {1'b0}}, creq_tag};

    reg [`OMR_CTX_W-1:0] wdata;

    always @* begin
        wdata = {`OMR_CTX_W{1'b0}};
        wdata[`OMR_CTX_EPSN_LSB+:24] = wb_state[`OMR_RS_EPSN_LSB+:24];
        wdata[`OMR_CTX_RMSN_LSB+:24] = wb_state[`OMR_RS_RMSN_LSB+:24];
        wdata[`OMR_CTX_RQ_CI_LSB+:16] = wb_state[`OMR_RS_RQ_CI_LSB+:16];
        wdata[`OMR_CTX_ACK_PEND_LSB+:8] = wb_state[`OMR_RS_ACK_PEND_LSB+:8];
        wdata[`OMR_CTX_NAK_SENT_LSB] = wb_state[`OMR_RS_NAK_SENT_LSB];
        wdata[`OMR_CTX_RECV_OFF_LSB+:32] = wb_state[`OMR_RS_RECV_OFF_LSB+:32];
        wdata[`OMR_CTX_SR_BITMAP_LSB+:128] = wb_state[`OMR_RS_BITMAP_LSB+:128];
        wdata[`OMR_CTX_MSG_STATE_LSB+:2] = wb_state[`OMR_RS_MSG_STATE_LSB+:2];
        wdata[`OMR_CTX_REFUSED_LSB] = wb_state[`OMR_RS_REFUSED_LSB];
        wdata[`OMR_CTX_RWQE_VALID_LSB] = wb_state[`OMR_RS_RWQE_VALID_LSB];
        wdata[`OMR_CTX_RWQE_SLOT_LSB+:`OMR_RWQE_SLOT_W] =
            wb_state[`OMR_RS_RWQE_SLOT_LSB+:`OMR_RWQE_SLOT_W];
        wdata[`OMR_CTX_RSP_ERR_LSB] = wb_state[`OMR_RS_RSP_ERR_LSB];
    end

    assign m_ctx_req_wdata = wdata;

    // ---------------------------------------------------------------------------------------------
    // ACK coalescing timer
    // ---------------------------------------------------------------------------------------------
    // A retire of a QP's earlier life pushes no timer entry and no ACK or NAK
    wire tmr_in = tmr_push && !ret_life;
    wire ackq_push = ack_valid && !ret_life;

    omr_resp_timer #(
        .QPN_W(QPN_W),
        .DEPTH(32)
    ) u_timer (
        .clk      (clk),
        .rst      (rst),
        .cfg_timer(cfg_ack_coalesce_timer),
        .s_valid  (tmr_in),
        .s_ready  (tmr_ready),
        .s_qpn    (ret_qpn),
        .m_valid  (tmr_exp_valid),
        .m_ready  (intake_tmr),
        .m_qpn    (tmr_exp_qpn)
    );

    // ---------------------------------------------------------------------------------------------
    // Receive-WQE prefetch
    // ---------------------------------------------------------------------------------------------
    // Receive-WQE prefetch: when the context of a packet whose opcode consumes a receive WQE
    // arrives and shows one posted, its fetch starts (at the context's rq_ci), so that the fetch
    // overlaps the processing of earlier packets; P3 uses it if rq_ci is still that index.
    // Per intake slot: the opcode flag (set at intake) and the prefetched receive-WQE slot.
    // The request is registered (pq), then issued unless it would fetch a WQE already fetched
    // or consumed: fetches run one after another on one DMA read client, so a needless one
    // delays the fetch a packet waits for. Skipped when the context was read before the
    // write-back of the QP's newest consumption (lc) and that consumption moved rq_ci past the
    // context's index, when the next-WQE register holds that WQE, or when the last
    // context-arrival prefetch (la) was that WQE and its packet has not left P3 yet (packets of
    // one QP whose contexts were read before either consumed). So no filter register outlives
    // the contexts it was set for: lc applies only to reads issued before its write-back, la
    // only while its packet is processed, and the next-WQE register holds only a WQE of its
    // QP's current life (omr_resp_psn); a QP created again is never filtered by its earlier
    // life.
    reg [SLOTS-1:0] cons_reg;
    wire [7:0] hop = s_rxreq_hdr_opcode;
    wire                  hdr_cons = (hop == `OMR_OP_SEND_FIRST) || (hop == `OMR_OP_SEND_ONLY) ||
                                     (hop == `OMR_OP_SEND_ONLY_IMM) ||
                                     (hop == `OMR_OP_WRITE_LAST_IMM) ||
                                     (hop == `OMR_OP_WRITE_ONLY_IMM);
    wire [SW-1:0] rsp_slot = s_ctx_rsp_tag[SW-1:0];
    wire                  pf_req = s_ctx_rsp_valid && cons_reg[rsp_slot] &&
                                   (cd[`OMR_CTX_STATE_LSB+:`OMR_QPS_W] == `OMR_QPS_RTS) &&
                                   !cd[`OMR_CTX_RSP_ERR_LSB] &&
                                   (cd[`OMR_CTX_RQ_CI_LSB+:16] != cd[`OMR_CTX_RQ_PI_LSB+:16]);
    reg pq_valid_reg;
    reg [SW-1:0] pq_slot_reg;
    reg [QPN_W-1:0] pq_qpn_reg;
    reg [`OMR_ADDR_W-1:0] pq_base_reg;
    reg [3:0] pq_log_reg;
    reg [15:0] pq_ci_reg;
    reg [15:0] pq_pi_reg;
    // Slots whose context read was issued before the write-back of the newest consumption:
    // every slot when it is set, and a slot taken by the intake before that write-back (the
    // intake waits in the cycle of a write-back); an earlier-life retire, which writes nothing
    // back, ends the pending write-back as well
    reg [SLOTS-1:0] lc_old_reg;
    reg lc_wb_pend_reg;
    wire pq_moved = lc_valid && lc_old_reg[pq_slot_reg] && (lc_qpn == pq_qpn_reg) &&
                    (lc_ci != pq_ci_reg);
    wire pq_in_nx = nxh_valid && (nxh_qpn == pq_qpn_reg) && (nxh_idx == pq_ci_reg);
    wire pq_dup = la_valid_reg && (la_qpn_reg == pq_qpn_reg) && (la_idx_reg == pq_ci_reg);
    wire pq_go = pq_valid_reg && !pq_moved && !pq_in_nx && !pq_dup;
    // A next-WQE prefetch of the processing pipeline goes first
    wire pf_take = pq_go && pf_ready && !nx_valid;

    always @(posedge clk) begin
        if (rst) begin
            lc_wb_pend_reg <= 1'b0;
            lc_old_reg     <= {SLOTS{1'b0}};
        end else begin
            if (lc_take) begin
                lc_wb_pend_reg <= 1'b1;
            end else if (ret_valid && ret_write) begin
                lc_wb_pend_reg <= 1'b0;
            end
            if (lc_take) begin
                lc_old_reg <= {SLOTS{1'b1}};
            end else if (intake) begin
                lc_old_reg[tail_reg] <= lc_wb_pend_reg;
            end
        end
    end

    // The last context-arrival prefetch is forgotten when its packet leaves P3 (used by it, or
    // released)
    reg [SW-1:0] la_slot_reg;

    always @(posedge clk) begin
        if (rst) begin
            pq_valid_reg <= 1'b0;
            la_valid_reg <= 1'b0;
        end else begin
            pq_valid_reg <= pf_req;
            if (pf_take) begin
                la_valid_reg <= 1'b1;
            end else if (p3_adv && (p3_slot == la_slot_reg)) begin
                la_valid_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (pf_req) begin
            pq_slot_reg <= rsp_slot;
            pq_qpn_reg  <= slot_qpn_reg[rsp_slot];
            pq_base_reg <= cd[`OMR_CTX_RQ_BASE_LSB+:`OMR_ADDR_W];
            pq_log_reg  <= cd[`OMR_CTX_RQ_LOG_LSB+:4];
            pq_ci_reg   <= cd[`OMR_CTX_RQ_CI_LSB+:16];
            pq_pi_reg   <= cd[`OMR_CTX_RQ_PI_LSB+:16];
        end
        if (pf_take) begin
            la_slot_reg <= pq_slot_reg;
            la_qpn_reg  <= pq_qpn_reg;
            la_idx_reg  <= pq_ci_reg;
        end
    end

    // The prefetch is recorded at least three cycles before its entry reaches P3 (context
    // arrival, ready bit, load, P1, P2)
    always @(posedge clk) begin
        if (rst) begin
            cons_reg     <= {SLOTS{1'b0}};
            pf_valid_reg <= {SLOTS{1'b0}};
        end else begin
            if (intake) begin
                cons_reg[tail_reg] <= intake_hdr && hdr_cons;
            end
            if (p3_adv) begin
                pf_valid_reg[p3_slot] <= 1'b0;
            end
            if (pf_take) begin
                pf_valid_reg[pq_slot_reg] <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (pf_take) begin
            pf_slot_reg[pq_slot_reg] <= fq_slot_x;
            pf_idx_reg[pq_slot_reg]  <= pq_ci_reg;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Receive-WQE slots, placement, receive CQEs and write responses
    // ---------------------------------------------------------------------------------------------
    wire           evt_wr_err;
    wire           sg_rd_en;
    wire [RSW-1:0] sg_slot;
    wire [    3:0] sg_idx;
    wire [   47:0] sg_addr;
    wire [   31:0] sg_len;
    wire [   36:0] sg_total;
    wire           evt_bound;
    // A Send action retires: the message position of its slot moves by its payload
    assign mp_valid = act_valid && (act_kind_eff == `OMR_ACT_SEND);
    wire             ct_rd_en;
    wire [  RSW-1:0] ct_slot;
    wire [     63:0] ct_wr_id;
    wire [     15:0] ct_wqe_idx;
    wire             free_valid;
    wire [  RSW-1:0] free_slot;
    wire             tag_wr_en;
    wire [      7:0] tag;
    wire [QPN_W-1:0] tag_qpn;
    wire             tag_life;
    wire             wr_room;
    wire             evt_place_life;
    wire             evt_cqe_life;
    wire             seq_valid;
    wire             seq_ready;
    wire [     15:0] seq;

    omr_resp_rwqe #(
        .DATA_W(DATA_W),
        .SLOTS (RWQE_SLOTS)
    ) u_rwqe (
        .clk            (clk),
        .rst            (rst),
        .s_fq_valid     (fq_valid),
        .s_fq_ready     (fq_ready),
        .s_fq_base      (fq_base),
        .s_fq_log       (fq_log),
        .s_fq_idx       (fq_idx),
        .s_fq_pi        (fq_pi),
        .s_pf_valid     (nx_valid || pq_go),
        .s_pf_ready     (pf_ready),
        .s_pf_base      (nx_valid ? fq_base : pq_base_reg),
        .s_pf_log       (nx_valid ? fq_log : pq_log_reg),
        .s_pf_idx       (nx_valid ? nx_idx : pq_ci_reg),
        .s_pf_pi        (nx_valid ? fq_pi : pq_pi_reg),
        .m_fq_slot      (fq_slot),
        .s_q_slot       (q_slot[RSW-1:0]),
        .m_q_rdy        (q_rdy),
        .m_q_nseg       (q_nseg),
        .m_q_total      (q_total),
        .m_q_err        (q_err),
        .s_rel_valid    (rel_valid),
        .s_rel_slot     (rel_slot[RSW-1:0]),
        .s_sg_rd_en     (sg_rd_en),
        .s_sg_slot      (sg_slot),
        .s_sg_idx       (sg_idx),
        .m_sg_addr      (sg_addr),
        .m_sg_len       (sg_len),
        .m_sg_total     (sg_total),
        .s_mp_valid     (mp_valid),
        .s_mp_slot      (act_slot[RSW-1:0]),
        .s_mp_first     (act_first),
        .s_mp_len       (act_len),
        .s_b_slot       (b_slot[RSW-1:0]),
        .m_b_pos        (b_pos),
        .m_b_total      (b_total),
        .s_ct_rd_en     (ct_rd_en),
        .s_ct_slot      (ct_slot),
        .m_ct_wr_id     (ct_wr_id),
        .m_ct_wqe_idx   (ct_wqe_idx),
        .s_free_valid   (free_valid),
        .s_free_slot    (free_slot),
        .m_rd_req_valid (m_rd_req_valid),
        .m_rd_req_ready (m_rd_req_ready),
        .m_rd_req_addr  (m_rd_req_addr),
        .m_rd_req_len   (m_rd_req_len),
        .m_rd_req_tag   (m_rd_req_tag),
        .s_rd_data_valid(s_rd_data_valid),
        .s_rd_data_ready(s_rd_data_ready),
        .s_rd_data_data (s_rd_data_data),
        .s_rd_data_last (s_rd_data_last),
        .s_rd_data_tag  (s_rd_data_tag),
        .s_rd_data_err  (s_rd_data_err)
    );

    omr_resp_place #(
        .DATA_W    (DATA_W),
        .QPN_W     (QPN_W),
        .RWQE_SLOTS(RWQE_SLOTS),
        .ACT_DEPTH (8)
    ) u_place (
        .clk            (clk),
        .rst            (rst),
        .s_act_valid    (act_valid),
        .s_act_ready    (act_ready),
        .s_act_kind     (act_kind_eff),
        .s_act_cqe      (act_cqe),
        .s_act_first    (act_first),
        .s_act_qpn      (ret_qpn),
        .s_act_addr     (act_addr),
        .s_act_slot     (act_slot[RSW-1:0]),
        .s_act_len      (act_len),
        .s_ntc_valid    (ntc_v),
        .s_ntc_qpn      (ntc_qpn),
        .s_data_valid   (s_rxreq_data_valid),
        .s_data_ready   (s_rxreq_data_ready),
        .s_data_data    (s_rxreq_data_data),
        .s_data_last    (s_rxreq_data_last),
        .m_sg_rd_en     (sg_rd_en),
        .m_sg_slot      (sg_slot),
        .m_sg_idx       (sg_idx),
        .s_sg_addr      (sg_addr),
        .s_sg_len       (sg_len),
        .s_sg_total     (sg_total),
        .m_wr_req_valid (m_wr_req_valid),
        .m_wr_req_ready (m_wr_req_ready),
        .m_wr_req_addr  (m_wr_req_addr),
        .m_wr_req_len   (m_wr_req_len),
        .m_wr_req_tag   (m_wr_req_tag),
        .s_wr_room      (wr_room),
        .m_wr_data_valid(m_wr_data_valid),
        .m_wr_data_ready(m_wr_data_ready),
        .m_wr_data_data (m_wr_data_data),
        .m_wr_data_last (m_wr_data_last),
        .m_tag_wr_en    (tag_wr_en),
        .m_tag          (tag),
        .m_tag_qpn      (tag_qpn),
        .m_tag_life     (tag_life),
        .m_seq_valid    (seq_valid),
        .m_seq_ready    (seq_ready),
        .m_seq          (seq),
        .evt_bound      (evt_bound),
        .evt_life       (evt_place_life),
        .m_act_in_cnt   (m_scatter_act_in_cnt),
        .m_act_done_cnt (m_scatter_act_done_cnt),
        .m_req_cnt      (m_scatter_req_cnt)
    );

    // A QP error (a scatter error or receive-WQE read error) of a retire of a QP's earlier life
    // is not reported: the completion unit would set the error state of the QPN's new life
    assign qperr_req = fqerr_valid && !ret_life;

    omr_resp_cmpl #(
        .QPN_W        (QPN_W),
        .RWQE_SLOTS   (RWQE_SLOTS),
        .ERR_LOG_DEPTH(ERR_LOG_DEPTH),
        .WR_OUT       (WR_OUT)
    ) u_cmpl (
        .clk            (clk),
        .rst            (rst),
        .s_rc_valid     (rc_valid),
        .s_rc_ready     (cqef_ready),
        .s_rc_data      (rc_data_marked),
        .s_seq_valid    (seq_valid),
        .s_seq_ready    (seq_ready),
        .s_seq          (seq),
        .s_tag_wr_en    (tag_wr_en),
        .s_tag          (tag),
        .s_tag_qpn      (tag_qpn),
        .s_tag_life     (tag_life),
        .m_wr_room      (wr_room),
        .s_ntc_valid    (ntc_v),
        .s_ntc_qpn      (ntc_qpn),
        .s_wr_rsp_valid (s_wr_rsp_valid),
        .s_wr_rsp_ready (s_wr_rsp_ready),
        .s_wr_rsp_tag   (s_wr_rsp_tag),
        .s_wr_rsp_err   (s_wr_rsp_err),
        .m_werr_valid   (werr_valid),
        .m_werr_qpn     (werr_qpn),
        .m_serr_valid   (serr_valid),
        .m_serr_ready   (intake_serr),
        .m_serr_qpn     (serr_qpn),
        .m_serr_life    (serr_life),
        .m_ct_rd_en     (ct_rd_en),
        .m_ct_slot      (ct_slot),
        .s_ct_wr_id     (ct_wr_id),
        .s_ct_wqe_idx   (ct_wqe_idx),
        .m_free_valid   (free_valid),
        .m_free_slot    (free_slot),
        .s_fqerr_valid  (qperr_req),
        .s_fqerr_ready  (fqerr_ready),
        .s_fqerr_qpn    (ret_qpn),
        .m_qperr_valid  (m_qperr_valid),
        .m_qperr_ready  (m_qperr_ready),
        .m_qperr_qpn    (m_qperr_qpn),
        .m_qperr_status (m_qperr_status),
        .m_rcqe_valid   (m_rcqe_valid),
        .m_rcqe_ready   (m_rcqe_ready),
        .m_rcqe_cqn     (m_rcqe_cqn),
        .m_rcqe_qpn     (m_rcqe_qpn),
        .m_rcqe_wr_id   (m_rcqe_wr_id),
        .m_rcqe_byte_len(m_rcqe_byte_len),
        .m_rcqe_imm     (m_rcqe_imm),
        .m_rcqe_op      (m_rcqe_op),
        .m_rcqe_status  (m_rcqe_status),
        .m_rcqe_flags   (m_rcqe_flags),
        .m_rcqe_wqe_idx (m_rcqe_wqe_idx),
        .m_rcqe_wait_seq(m_rcqe_wait_seq),
        .evt_wr_err     (evt_wr_err),
        .evt_life       (evt_cqe_life)
    );

    // ---------------------------------------------------------------------------------------------
    // ACK request FIFO: destination bundle from the context
    // ---------------------------------------------------------------------------------------------
    wire [ACKQ_W-1:0] ackq_out;
    wire [$clog2(ACKQ_DEPTH+1)-1:0] unused_ackq_level;
    wire [DEST_W-1:0] ack_dest = {
        ack_ci[`OMR_CI_DMAC_LSB+:48],
        ack_ci[`OMR_CI_DIP_LSB+:32],
        ack_ci[`OMR_CI_VLAN_EN_LSB],
        ack_ci[`OMR_CI_VLAN_TCI_LSB+:16],
        ack_ci[`OMR_CI_RQPN_LSB+:24],
        ack_ci[`OMR_CI_SPORT_LSB+:16],
        ack_ci[`OMR_CI_DSCP_LSB+:6]
    };

    wire akq_valid;
    wire akq_pop;

    omr_fifo_sync #(
        .WIDTH(ACKQ_W),
        .DEPTH(ACKQ_DEPTH)
    ) u_ackq_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(ackq_push),
        .s_ready(ackf_ready),
        .s_data ({ret_qpn, ack_psn, ack_msn, ack_synd, ack_dest}),
        .m_valid(akq_valid),
        .m_ready(akq_pop),
        .m_data (ackq_out),
        .level  (unused_ackq_level)
    );

    // Earlier-life bits of the queued ACK requests: a QPN copy per entry in flops (same push
    // and pop as the FIFO), compared with a QP notice. The free entry at the write pointer
    // follows the retiring QPN in every cycle (so the push is only its valid bit's enable). An ended request at the head is popped
    // without being offered, unless it was offered already (valid raised in an earlier cycle
    // and not yet accepted): valid stays high until the TX builder takes it.
    reg [QPN_W-1:0] akq_qpn_reg[0:ACKQ_DEPTH-1];
    reg [ACKQ_DEPTH-1:0] akq_life_reg;
    reg [ACKQ_DEPTH-1:0] akq_vld_reg;
    reg [AKQ_W-1:0] akq_wp_reg;
    reg [AKQ_W-1:0] akq_rp_reg;
    reg akq_shown_reg;
    integer ka;
    wire akq_drop = akq_valid && akq_life_reg[akq_rp_reg] && !akq_shown_reg;

    assign m_ackq_valid = akq_valid && !akq_drop;
    assign akq_pop      = (m_ackq_valid && m_ackq_ready) || akq_drop;

    always @(posedge clk) begin
        for (ka = 0; ka < ACKQ_DEPTH; ka = ka + 1) begin
            if ((akq_wp_reg == ka[AKQ_W-1:0]) && !akq_vld_reg[ka]) begin
                akq_qpn_reg[ka]  <= ret_qpn;
                akq_life_reg[ka] <= 1'b0;
            end else if (ntc_v && akq_vld_reg[ka] && (akq_qpn_reg[ka] == ntc_qpn)) begin
                akq_life_reg[ka] <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            akq_vld_reg   <= {ACKQ_DEPTH{1'b0}};
            akq_wp_reg    <= {AKQ_W{1'b0}};
            akq_rp_reg    <= {AKQ_W{1'b0}};
            akq_shown_reg <= 1'b0;
        end else begin
            if (akq_pop) begin
                akq_vld_reg[akq_rp_reg] <= 1'b0;
                akq_rp_reg              <= akq_rp_reg + 1'b1;
            end
            if (ackq_push) begin
                akq_vld_reg[akq_wp_reg] <= 1'b1;
                akq_wp_reg              <= akq_wp_reg + 1'b1;
            end
            akq_shown_reg <= m_ackq_valid && !m_ackq_ready;
        end
    end

    wire [15:0] aq_sport = ackq_out[6+:16];
    wire [15:0] aq_qpn16 = {{(16 - QPN_W) {1'b0}}, m_ackq_qpn};

    assign m_ackq_qpn      = ackq_out[DEST_W+56+:QPN_W];
    assign m_ackq_psn      = ackq_out[DEST_W+32+:24];
    assign m_ackq_msn      = ackq_out[DEST_W+8+:24];
    assign m_ackq_synd     = ackq_out[DEST_W+:8];
    assign m_ackq_dmac     = ackq_out[95+:48];
    assign m_ackq_dip      = ackq_out[63+:32];
    assign m_ackq_vlan_en  = ackq_out[62];
    assign m_ackq_vlan_tci = ackq_out[46+:16];
    assign m_ackq_rqpn     = ackq_out[22+:24];
    // Source port: the context's, or the protocol base with the QPN's low 14 bits when zero
    assign m_ackq_sport    = (aq_sport != 16'd0) ? aq_sport : (SPORT_BASE | (aq_qpn16 & 16'h3FFF));
    assign m_ackq_dscp     = ackq_out[0+:6];

    // ---------------------------------------------------------------------------------------------
    // RDMA Read hand-off: the fields the read-request table records, from the retiring entry
    // ---------------------------------------------------------------------------------------------
    wire [15:0] rd_sport = ack_ci[`OMR_CI_SPORT_LSB+:16];
    wire [15:0] rd_qpn16 = {{(16 - QPN_W) {1'b0}}, ret_qpn};

    // A Read of a slot marked by a QP notice, or of the QPN of the notice served now, is not
    // handed to the table (ret_life)
    assign m_rdreq_valid    = rdreq_valid && !ret_life;
    assign m_rdreq_qpn      = ret_qpn;
    assign m_rdreq_addr     = act_addr;
    assign m_rdreq_msn      = ack_msn;
    assign m_rdreq_mtu      = ack_ci[`OMR_CI_MTU_LSB+:3];
    assign m_rdreq_dmac     = ack_ci[`OMR_CI_DMAC_LSB+:48];
    assign m_rdreq_dip      = ack_ci[`OMR_CI_DIP_LSB+:32];
    assign m_rdreq_vlan_en  = ack_ci[`OMR_CI_VLAN_EN_LSB];
    assign m_rdreq_vlan_tci = ack_ci[`OMR_CI_VLAN_TCI_LSB+:16];
    assign m_rdreq_rqpn     = ack_ci[`OMR_CI_RQPN_LSB+:24];
    assign m_rdreq_sport    = (rd_sport != 16'd0) ? rd_sport : (SPORT_BASE | (rd_qpn16 & 16'h3FFF));
    assign m_rdreq_dscp     = ack_ci[`OMR_CI_DSCP_LSB+:6];

    // ---------------------------------------------------------------------------------------------
    // Events
    // ---------------------------------------------------------------------------------------------
    reg  [               7:0] evt_reg;
    reg  [`OMR_EVT_EXT_W-1:0] evt_ext_reg;
    reg  [         QPN_W-1:0] qps_drop_qpn_reg;
    reg  [`OMR_RX_DROP_W-1:0] qps_drop_reason_reg;
    wire                      ackq_xfer = m_ackq_valid && m_ackq_ready;
    wire [               2:0] ackq_kind = m_ackq_synd[7:5];
    wire                      refuse = evt_refuse_inv || evt_refuse_acc;

    // A retire of a QP's earlier life is counted and reported as a QP-state drop (what it kept
    // back: its Read, write-back, QP error, ACK or NAK, placement and CQE), instead of the
    // retire's own PSN and refusal events
    wire                      life_drop = ret_valid && ret_life;
    wire                      qp_state_drop = evt_qp_state || life_drop;
    wire                      refuse_live = refuse && !ret_life;

    // One retire per cycle: a QP-state drop and a refusal never coincide
    always @(posedge clk) begin
        if (qp_state_drop || refuse_live) begin
            qps_drop_qpn_reg    <= ret_qpn;
            qps_drop_reason_reg <= qp_state_drop ? `OMR_DROP_QP_STATE : `OMR_DROP_REFUSED;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            evt_reg <= 8'h00;
        end else begin
            evt_reg[0] <= evt_inorder && !ret_life;
            evt_reg[1] <= evt_dup && !ret_life;
            evt_reg[2] <= evt_ooo && !ret_life;
            evt_reg[3] <= ackq_xfer && (ackq_kind == `OMR_SYND_KIND_ACK);
            evt_reg[4] <= ackq_xfer && (ackq_kind == `OMR_SYND_KIND_NAK);
            evt_reg[5] <= ackq_xfer && (ackq_kind == `OMR_SYND_KIND_RNR);
            evt_reg[6] <= qp_state_drop;
            evt_reg[7] <= evt_wr_err;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            evt_ext_reg <= {`OMR_EVT_EXT_W{1'b0}};
        end else begin
            evt_ext_reg[0] <= evt_refuse_inv && !ret_life;
            evt_ext_reg[1] <= evt_refuse_acc && !ret_life;
            evt_ext_reg[2] <= evt_bound;
            evt_ext_reg[3] <= evt_place_life || evt_cqe_life || akq_drop;
        end
    end

    assign evt               = evt_reg;
    assign evt_ext           = evt_ext_reg;
    assign m_qps_drop_valid  = evt_reg[6] || evt_ext_reg[0] || evt_ext_reg[1];
    assign m_qps_drop_qpn    = qps_drop_qpn_reg;
    assign m_qps_drop_reason = qps_drop_reason_reg;

    // Header fields the responder does not use: the requester's MSN and solicited flag (Send is
    // not built), the key (no key check yet), the peer addresses (the context has them)
    wire unused_hdr = &{1'b0, s_rxreq_hdr_solicited, s_rxreq_hdr_msn,
                        s_rxreq_hdr_key, s_rxreq_hdr_smac, s_rxreq_hdr_sip, s_rxreq_hdr_sport,
                        s_rxreq_hdr_vlan_en, s_rxreq_hdr_vlan_tci, s_ctx_rsp_tag[7:SW]};

    // Context words and fields the responder does not read
    wire unused_slot = &{1'b0, act_slot, q_slot, rel_slot, b_slot, q3_slot, bind_slot};
    wire unused_ctx = &{1'b0, cd[1023:960], cd[799:786], cd[767:720], cd[639:336], cd[319:304],
                        cd[255:248], cd[243:190],
                        cd[63:61], cd[55:32], cd[15], cd[9:3]};
    // Context fields carried to P4 for the ACK bundle but not used there
    wire unused_ack_ci = &{1'b0, ack_ci[`OMR_CI_RCQ_LSB+:32], ack_ci[`OMR_CI_MIN_RNR_LSB+:5],
                           ack_ci[`OMR_CI_RQ_BASE_LSB+:52],
                           ack_ci[3:0]};

endmodule

`default_nettype wire
