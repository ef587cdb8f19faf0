// omr_ack_handler: requester ACK handling, with no state per QP: the QP's acknowledgement
// position is in context words 9 and 15. ACK/NAK headers (rxrsp) and timer fires (tmr_fire)
// become events in one input register (a header and a fire of the same QP presented together:
// the header first; otherwise they alternate); flush requests have their own register. The job
// table (omr_ack_jobs) merges an event into its QP's job or allocates one; each job reads the
// context, re-reads the WQEs from sq_done through DMA read client OMR_DMA_RD_ACK
// (omr_ack_rd_req, omr_ack_wqe_parse), releases the WQEs whose PSN span ends at or before the
// boundary capped at next_psn (a flush job: every WQE up to sq_pi, with error CQEs), and
// omr_ack_decide writes words 9 and 15 and sends the wake (with kick on a replay), the timer
// command and the QP error. Send CQEs leave through a 4-entry queue; the DMA data is taken only
// while the queue has room for the beats in the parse pipeline.
// Latency (by construction): header accepted to context read valid 3 cycles; context response
// to re-read request valid 4; first data beat to CQE valid 3; write accepted to wake valid 1.
// Read responses (READ_RESP 1): each takes a placement slot of omr_rdq and a job, or merges
// into its QP's job as the next response in sequence (omr_ack_rsp classifies each and decides
// its placement); placement reports of errors become events. QP notice (qpcfg, observed): one
// of the reset or init state ends the QPN's jobs, inputs and output queue entries (ended bits).
// Handshakes: valid/ready on every stream; s_rxrsp_data_ready and s_ctx_rsp_ready are always 1.
// evt[7:0]: 0 ACK, 1 NAK, 2 RNR NAK, 3 QP-state drop, 4 WQE released, 5 MSN check failed,
// 6 replay decided, 7 timer fire taken.
`default_nettype none
`include "omr_defs.vh"

module omr_ack_handler #(
    parameter CONFIG     = `OMR_CFG_ENCLOSURE_100G,
    // Number of QPs (a power of two, 2 to 16,384) and log2 of it
    parameter NUM_QP     = `OMR_CFG_SEL(CONFIG, 16384, 64),
    parameter QPN_W      = `OMR_CFG_SEL(CONFIG, 14, 6),
    // DMA read data width: 128, 256 or 512
    parameter DATA_W     = `OMR_CFG_SEL(CONFIG, 512, 128),
    // Largest MTU in bytes (the segmenter's MAX_MTU)
    parameter MAX_MTU    = `OMR_CFG_SEL(CONFIG, 4096, 1024),
    // Job slots (a power of two, 2 to 32)
    parameter NJOBS      = `OMR_CFG_SEL(CONFIG, 32, 4),
    // Most 64-byte segments per WQE re-read request (1 to 16)
    parameter READ_SEGS  = 8,
    // Entries of the wake, timer-command and QP-error queues (2 to 16)
    parameter OUT_DEPTH  = 4,
    // The timer wheel's longest link 2^TMR_LINK_K ticks (its LINK_K), 2 to 10
    parameter TMR_LINK_K = `OMR_CFG_SEL(CONFIG, 8, 4),
    // Read responses are events (1, with omr_rdq; omr_top) or taken and dropped at once (0)
    parameter READ_RESP  = 0,
    // Placement slots of omr_rdq (a power of two, 2 to 64)
    parameter RDQ_SLOTS  = `OMR_CFG_SEL(CONFIG, 16, 8)
) (
    // Clock and reset
    input  wire                         clk,
    input  wire                         rst,
    // Received responses (RX parser): header and payload
    input  wire                         s_rxrsp_hdr_valid,
    output wire                         s_rxrsp_hdr_ready,
    input  wire [            QPN_W-1:0] s_rxrsp_hdr_qpn,
    input  wire [    `OMR_OPCODE_W-1:0] s_rxrsp_hdr_opcode,
    input  wire [       `OMR_PSN_W-1:0] s_rxrsp_hdr_psn,
    input  wire [      `OMR_SYND_W-1:0] s_rxrsp_hdr_synd,
    input  wire [       `OMR_MSN_W-1:0] s_rxrsp_hdr_msn,
    input  wire [                 12:0] s_rxrsp_hdr_payload_len,
    input  wire                         s_rxrsp_data_valid,
    output wire                         s_rxrsp_data_ready,
    input  wire                         s_rxrsp_data_last,
    // Read response placement (omr_rdq): slots, decisions, reports
    input  wire                         rdq_free_valid,
    input  wire [$clog2(RDQ_SLOTS)-1:0] rdq_free_idx,
    output wire                         m_rdq_alloc,
    output wire [                 12:0] m_rdq_alloc_plen,
    output wire                         m_rdq_dec_valid,
    output wire [$clog2(RDQ_SLOTS)-1:0] m_rdq_dec_slot,
    output wire                         m_rdq_dec_place,
    output wire [                  2:0] m_rdq_dec_reason,
    output wire [            QPN_W-1:0] m_rdq_dec_qpn,
    output wire                         m_rdq_dec_last,
    output wire [      `OMR_ADDR_W-7:0] m_rdq_dec_sq_base,
    output wire [                  3:0] m_rdq_dec_sq_log,
    output wire [   `OMR_SEG_IDX_W-1:0] m_rdq_dec_sq_idx,
    output wire [                  2:0] m_rdq_dec_nseg,
    output wire [                 31:0] m_rdq_dec_off,
    input  wire                         s_rdq_done_valid,
    output wire                         s_rdq_done_ready,
    input  wire [$clog2(RDQ_SLOTS)-1:0] s_rdq_done_slot,
    input  wire [            QPN_W-1:0] s_rdq_done_qpn,
    input  wire                         s_rdq_done_last,
    input  wire                         s_rdq_done_err,
    // Timer fires (a timer check of the QP, from a visit of its wheel slot) and the wheel's tick
    // position
    input  wire                         s_tmr_fire_valid,
    output wire                         s_tmr_fire_ready,
    input  wire [            QPN_W-1:0] s_tmr_fire_qpn,
    input  wire [                 31:0] tmr_now,
    // Flush requests from the completion unit's error path
    input  wire                         s_flush_valid,
    output wire                         s_flush_ready,
    input  wire [            QPN_W-1:0] s_flush_qpn,
    input  wire [       `OMR_CQS_W-1:0] s_flush_status,
    // QP notices (observed: one per notice taken on qpcfg); the reset or init state
    // ends the QPN's jobs and queued inputs
    input  wire                         s_qpcfg_valid,
    input  wire [            QPN_W-1:0] s_qpcfg_qpn,
    input  wire [       `OMR_QPS_W-1:0] s_qpcfg_state,
    // Context cache client port
    output wire                         m_ctx_req_valid,
    input  wire                         m_ctx_req_ready,
    output wire [            QPN_W-1:0] m_ctx_req_qpn,
    output wire                         m_ctx_req_write,
    output wire [   `OMR_CTX_WORDS-1:0] m_ctx_req_wmask,
    output wire [       `OMR_CTX_W-1:0] m_ctx_req_wdata,
    output wire [   `OMR_CTX_TAG_W-1:0] m_ctx_req_tag,
    input  wire                         s_ctx_rsp_valid,
    output wire                         s_ctx_rsp_ready,
    input  wire [   `OMR_CTX_TAG_W-1:0] s_ctx_rsp_tag,
    input  wire [       `OMR_CTX_W-1:0] s_ctx_rsp_data,
    // DMA read client: WQE re-reads
    output wire                         m_rd_req_valid,
    input  wire                         m_rd_req_ready,
    output wire [      `OMR_ADDR_W-1:0] m_rd_req_addr,
    output wire [   `OMR_DMA_LEN_W-1:0] m_rd_req_len,
    output wire [   `OMR_DMA_TAG_W-1:0] m_rd_req_tag,
    input  wire                         s_rd_data_valid,
    output wire                         s_rd_data_ready,
    input  wire [           DATA_W-1:0] s_rd_data_data,
    input  wire                         s_rd_data_last,
    input  wire [   `OMR_DMA_TAG_W-1:0] s_rd_data_tag,
    input  wire                         s_rd_data_err,
    // Send CQE requests to the completion unit
    output wire                         m_scqe_valid,
    input  wire                         m_scqe_ready,
    output wire [       `OMR_CQN_W-1:0] m_scqe_cqn,
    output wire [            QPN_W-1:0] m_scqe_qpn,
    output wire [      `OMR_WRID_W-1:0] m_scqe_wr_id,
    output wire [   `OMR_MSG_LEN_W-1:0] m_scqe_byte_len,
    output wire [       `OMR_IMM_W-1:0] m_scqe_imm,
    output wire [                  7:0] m_scqe_op,
    output wire [       `OMR_CQS_W-1:0] m_scqe_status,
    output wire [                  7:0] m_scqe_flags,
    output wire [   `OMR_SEG_IDX_W-1:0] m_scqe_wqe_idx,
    output wire [                 15:0] m_scqe_wait_seq,
    // Wake to the scheduler (kick: queue the QP even when idle)
    output wire                         m_wake_valid,
    input  wire                         m_wake_ready,
    output wire [            QPN_W-1:0] m_wake_qpn,
    output wire                         m_wake_kick,
    // Timer link commands (2^k ticks), the result of a timer check
    output wire                         m_tmr_cmd_valid,
    input  wire                         m_tmr_cmd_ready,
    output wire [            QPN_W-1:0] m_tmr_cmd_qpn,
    output wire [  `OMR_TMR_CODE_W-1:0] m_tmr_cmd_k,
    // QP errors to the completion unit
    output wire                         m_qperr_valid,
    input  wire                         m_qperr_ready,
    output wire [            QPN_W-1:0] m_qperr_qpn,
    output wire [       `OMR_CQS_W-1:0] m_qperr_status,
    // QP-state drop report (to the RX parser's drop record)
    output wire                         m_qps_drop_valid,
    output wire [            QPN_W-1:0] m_qps_drop_qpn,
    // Events
    output wire [  `OMR_EVT_UNIT_W-1:0] evt
);

    localparam PSN_W = `OMR_PSN_W;
    localparam SLOT_W = $clog2(NJOBS);
    // Event kinds (omr_ack_jobs)
    localparam [2:0] K_ACK = 3'd0;
    localparam [2:0] K_NAK_SEQ = 3'd1;
    localparam [2:0] K_NAK_ERR = 3'd2;
    localparam [2:0] K_RNR = 3'd3;
    localparam [2:0] K_TMO = 3'd4;
    localparam [2:0] K_RFIRE = 3'd5;
    localparam [2:0] K_PLERR = 3'd6;
    localparam [2:0] K_RSP = 3'd7;
    localparam RSLOT_W = $clog2(RDQ_SLOTS);
    localparam EV_W = QPN_W + 3 + PSN_W + `OMR_MSN_W + 5 + 2 + 13;
    // Send CQE queue
    localparam CQE_DEPTH = 4;
    localparam CQE_LVL_W = $clog2(CQE_DEPTH + 1);
    localparam [CQE_LVL_W-1:0] CQE_FULL = CQE_DEPTH;
    localparam CQE_W = 1 + `OMR_CQN_W + QPN_W + `OMR_WRID_W + `OMR_MSG_LEN_W + `OMR_WQE_OP_W +
        `OMR_CQS_W + `OMR_SEG_IDX_W;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((CONFIG != `OMR_CFG_ENCLOSURE_100G) && (CONFIG != `OMR_CFG_BOOT_25G)) begin : g_bad_cfg
            omr_param_error_ack_handler_config u_error ();
        end
        if ((QPN_W < 1) || (QPN_W > 14) || (NUM_QP != (1 << QPN_W))) begin : g_bad_qp
            omr_param_error_ack_handler_num_qp u_error ();
        end
        if ((NJOBS < 2) || (NJOBS > 32) || (NJOBS != (1 << SLOT_W))) begin : g_bad_jobs
            omr_param_error_ack_handler_njobs u_error ();
        end
        if ((RDQ_SLOTS < 2) || (RDQ_SLOTS > 64) || (RDQ_SLOTS != (1 << RSLOT_W))) begin : g_bad_rdq
            omr_param_error_ack_handler_rdq_slots u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Input: ACK/NAK headers classified; other headers taken and dropped at once
    // ---------------------------------------------------------------------------------------------
    wire [2:0] synd_kind = s_rxrsp_hdr_synd[7:5];
    wire [4:0] synd_val = s_rxrsp_hdr_synd[4:0];
    wire hdr_ack_only = (s_rxrsp_hdr_opcode == `OMR_OP_ACK) &&
        ((synd_kind == `OMR_SYND_KIND_ACK) || (synd_kind == `OMR_SYND_KIND_NAK) ||
         (synd_kind == `OMR_SYND_KIND_RNR));
    // Read responses: FIRST, MIDDLE, LAST, ONLY
    wire hdr_rd = (READ_RESP != 0) && (s_rxrsp_hdr_opcode >= `OMR_OP_READ_RESP_FIRST) &&
        (s_rxrsp_hdr_opcode <= `OMR_OP_READ_RESP_ONLY);
    wire [1:0] hdr_rpos = {
        (s_rxrsp_hdr_opcode == `OMR_OP_READ_RESP_FIRST) ||
            (s_rxrsp_hdr_opcode == `OMR_OP_READ_RESP_ONLY),
        (s_rxrsp_hdr_opcode == `OMR_OP_READ_RESP_LAST) ||
            (s_rxrsp_hdr_opcode == `OMR_OP_READ_RESP_ONLY)
    };
    wire hdr_ack = hdr_ack_only || hdr_rd;
    wire hdr_rem_err = (synd_val == `OMR_NAK_INV_REQ) || (synd_val == `OMR_NAK_REM_ACCESS) ||
        (synd_val == `OMR_NAK_REM_OP);
    reg [2:0] hdr_kind;

    always @* begin
        if (hdr_rd) begin
            hdr_kind = K_RSP;
        end else if (synd_kind == `OMR_SYND_KIND_ACK) begin
            hdr_kind = K_ACK;
        end else if (synd_kind == `OMR_SYND_KIND_RNR) begin
            hdr_kind = K_RNR;
        end else if (hdr_rem_err) begin
            hdr_kind = K_NAK_ERR;
        end else begin
            hdr_kind = K_NAK_SEQ;
        end
    end

    // An ACK acknowledges its PSN, a NAK and an RNR NAK the PSNs before it
    wire [PSN_W-1:0] hdr_ub = (hdr_kind == K_ACK) ? s_rxrsp_hdr_psn + 1'b1 : s_rxrsp_hdr_psn;
    // The header side of the input: a placement error report (a response other than a Read's
    // last) goes ahead of a received header
    wire pl_valid = s_rdq_done_valid && !s_rdq_done_last;
    wire hdr_valid = (s_rxrsp_hdr_valid && hdr_ack) || pl_valid;
    wire [QPN_W-1:0] hdr_qpn = pl_valid ? s_rdq_done_qpn : s_rxrsp_hdr_qpn;
    reg fire_turn_reg;  // a fire goes first when both are valid for different QPs
    wire sel_fire = s_tmr_fire_valid && (!hdr_valid ||
        (fire_turn_reg && (s_tmr_fire_qpn != hdr_qpn)));
    wire in_s_ready;
    // The buffer is offered an event only when it is ready (its ready is a register), so the
    // pick is made in the cycle of the transfer and the buffer's input never waits with valid
    // high: a header arriving while a fire of its QP waits still goes first
    wire in_s_valid = (hdr_valid || s_tmr_fire_valid) && in_s_ready;
    wire [EV_W-1:0] ev_rx = {
        s_rxrsp_hdr_qpn,
        hdr_kind,
        hdr_ub,
        s_rxrsp_hdr_msn,
        synd_val,
        hdr_rd ? hdr_rpos : 2'b00,
        s_rxrsp_hdr_payload_len
    };
    wire [EV_W-1:0] ev_pl = {
        s_rdq_done_qpn, K_PLERR, {PSN_W{1'b0}}, {`OMR_MSN_W{1'b0}}, 5'd0, 2'b00, 13'd0
    };
    wire [EV_W-1:0] ev_hdr = pl_valid ? ev_pl : ev_rx;
    wire [EV_W-1:0] ev_fire = {
        s_tmr_fire_qpn, K_TMO, {PSN_W{1'b0}}, {`OMR_MSN_W{1'b0}}, 5'd0, 2'b00, 13'd0
    };

    always @(posedge clk) begin
        if (rst) begin
            fire_turn_reg <= 1'b0;
        end else if (hdr_valid && s_tmr_fire_valid && in_s_ready) begin
            fire_turn_reg <= !sel_fire;
        end
    end

    assign s_rxrsp_hdr_ready  = hdr_ack ? (in_s_ready && !sel_fire && !pl_valid) : 1'b1;
    // a Read's last report goes to its waiting job at once; an error report waits for the input
    assign s_rdq_done_ready   = s_rdq_done_last || (in_s_ready && !sel_fire);
    assign s_tmr_fire_ready   = in_s_ready && sel_fire;
    assign s_rxrsp_data_ready = 1'b1;

    wire                  ev_valid;
    wire                  ev_ready;
    wire [     QPN_W-1:0] ev_qpn;
    wire [           2:0] ev_kind;
    wire [     PSN_W-1:0] ev_ub;
    wire [`OMR_MSN_W-1:0] ev_msn;
    wire [           4:0] ev_code;
    wire [           1:0] ev_rpos;
    wire [          12:0] ev_plen;

    omr_skid_buffer #(
        .WIDTH(EV_W)
    ) u_in_reg (
        .clk    (clk),
        .rst    (rst),
        .s_valid(in_s_valid),
        .s_ready(in_s_ready),
        .s_data (sel_fire ? ev_fire : ev_hdr),
        .m_valid(ev_valid),
        .m_ready(ev_ready),
        .m_data ({ev_qpn, ev_kind, ev_ub, ev_msn, ev_code, ev_rpos, ev_plen})
    );

    // ---------------------------------------------------------------------------------------------
    // QP notice: registered, served the cycle after it is taken (one per cycle at most, so none is
    // lost). A served notice of the reset or init state ends the QPN's work: the job table compares
    // it with each job's QPN into a per-job ended bit; the input buffers keep beside their two
    // entries a copy of each entry's QPN and an ended bit, with pointers that move with the
    // buffer's push and pop (the skid buffer keeps its entries in order). An entry pushed in the
    // cycle a notice of its QPN is served, and a placement error report of a slot whose response
    // was ended, is pushed ended. The head's ended bit, or the notice served in the cycle it is
    // taken, goes with it into its job (ev_end, fl_end): the event still takes its job as usual
    // (a Read response must take its placement slot and get its decision) and the job is ended.
    // ---------------------------------------------------------------------------------------------
    wire             ntc_v;
    wire [QPN_W-1:0] ntc_qpn;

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

    // Placement slots whose response was ended (below): a report of one is pushed ended
    wire [RDQ_SLOTS-1:0] sl_end;
    wire [QPN_W-1:0] in_qpn = sel_fire ? s_tmr_fire_qpn : hdr_qpn;
    wire in_push = in_s_valid && in_s_ready;
    wire in_pop = ev_valid && ev_ready;
    wire in_push_end = (ntc_v && (in_qpn == ntc_qpn)) || (!sel_fire && pl_valid &&
        sl_end[s_rdq_done_slot]);
    reg in_wr_reg;
    reg in_rd_reg;
    reg [QPN_W-1:0] in_qpn_reg[0:1];
    reg [1:0] in_end_reg;
    reg [1:0] in_end_next;
    integer ki;

    always @* begin
        in_end_next = in_end_reg;
        for (ki = 0; ki < 2; ki = ki + 1) begin
            if (ntc_v && (in_qpn_reg[ki] == ntc_qpn)) begin
                in_end_next[ki] = 1'b1;
            end
        end
        if (in_push) begin
            in_end_next[in_wr_reg] = in_push_end;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            in_wr_reg  <= 1'b0;
            in_rd_reg  <= 1'b0;
            in_end_reg <= 2'b00;
        end else begin
            in_end_reg <= in_end_next;
            if (in_push) begin
                in_wr_reg <= !in_wr_reg;
            end
            if (in_pop) begin
                in_rd_reg <= !in_rd_reg;
            end
        end
    end

    always @(posedge clk) begin
        if (in_push) begin
            in_qpn_reg[in_wr_reg] <= in_qpn;
        end
    end

    wire                  ev_end = in_end_reg[in_rd_reg] || (ntc_v && (ev_qpn == ntc_qpn));

    wire                  fl_valid;
    wire                  fl_ready;
    wire [     QPN_W-1:0] fl_qpn;
    wire [`OMR_CQS_W-1:0] fl_status;

    omr_skid_buffer #(
        .WIDTH(QPN_W + `OMR_CQS_W)
    ) u_flush_reg (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_flush_valid),
        .s_ready(s_flush_ready),
        .s_data ({s_flush_qpn, s_flush_status}),
        .m_valid(fl_valid),
        .m_ready(fl_ready),
        .m_data ({fl_qpn, fl_status})
    );

    // Flush requests: the same ended bits beside the flush buffer
    wire             fl_push = s_flush_valid && s_flush_ready;
    wire             fl_pop = fl_valid && fl_ready;
    reg              fl_wr_reg;
    reg              fl_rd_reg;
    reg  [QPN_W-1:0] fl_qpn_reg                               [0:1];
    reg  [      1:0] fl_end_reg;
    reg  [      1:0] fl_end_next;

    always @* begin
        fl_end_next = fl_end_reg;
        for (ki = 0; ki < 2; ki = ki + 1) begin
            if (ntc_v && (fl_qpn_reg[ki] == ntc_qpn)) begin
                fl_end_next[ki] = 1'b1;
            end
        end
        if (fl_push) begin
            fl_end_next[fl_wr_reg] = ntc_v && (s_flush_qpn == ntc_qpn);
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            fl_wr_reg  <= 1'b0;
            fl_rd_reg  <= 1'b0;
            fl_end_reg <= 2'b00;
        end else begin
            fl_end_reg <= fl_end_next;
            if (fl_push) begin
                fl_wr_reg <= !fl_wr_reg;
            end
            if (fl_pop) begin
                fl_rd_reg <= !fl_rd_reg;
            end
        end
    end

    always @(posedge clk) begin
        if (fl_push) begin
            fl_qpn_reg[fl_wr_reg] <= s_flush_qpn;
        end
    end

    wire fl_end = fl_end_reg[fl_rd_reg] || (ntc_v && (fl_qpn == ntc_qpn));

    // Placement slots: per slot the QPN of the response that took it and an ended bit, set by a
    // served notice of that QPN or at the allocation by an ended response. The placement unit
    // reports an ended slot with err (its placement is ended there too); that report is pushed
    // ended, so it ends nothing of the new life. A slot's bits are rewritten when it is taken.
    generate
        if (READ_RESP != 0) begin : g_sl_end
            reg [    QPN_W-1:0] sl_qpn_reg [0:RDQ_SLOTS-1];
            reg [RDQ_SLOTS-1:0] sl_end_reg;
            genvar si;
            for (si = 0; si < RDQ_SLOTS; si = si + 1) begin : g_sl
                wire sl_take = m_rdq_alloc && (rdq_free_idx == si);
                always @(posedge clk) begin
                    if (rst) begin
                        sl_end_reg[si] <= 1'b0;
                    end else if (sl_take) begin
                        sl_end_reg[si] <= ev_end;
                    end else if (ntc_v && (sl_qpn_reg[si] == ntc_qpn)) begin
                        sl_end_reg[si] <= 1'b1;
                    end
                end
                always @(posedge clk) begin
                    if (sl_take) begin
                        sl_qpn_reg[si] <= ev_qpn;
                    end
                end
            end
            assign sl_end = sl_end_reg;
        end else begin : g_no_sl_end
            assign sl_end = {RDQ_SLOTS{1'b0}};
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // WQE re-read data: parse stage; taken while the CQE queue has room for the parsed beat
    // ---------------------------------------------------------------------------------------------
    wire [            CQE_LVL_W-1:0] cqe_level;
    wire                             p_valid;
    wire [               SLOT_W-1:0] p_slot;
    wire                             p_last;
    wire                             p_err;
    wire                             p_ctl;
    wire                             p_seg_end;
    wire [        `OMR_WQE_OP_W-1:0] p_op;
    wire                             p_signaled;
    wire [                      2:0] p_nseg;
    wire [       `OMR_MSG_LEN_W-1:0] p_len;
    wire [          `OMR_WRID_W-1:0] p_wr_id;
    wire [                PSN_W-1:0] p_span;
    wire [NJOBS*`OMR_MTU_CODE_W-1:0] job_mtu;

    assign s_rd_data_ready = ({1'b0, cqe_level} + {{CQE_LVL_W{1'b0}}, p_valid}) < {1'b0, CQE_FULL};

    omr_ack_wqe_parse #(
        .DATA_W(DATA_W),
        .NJOBS (NJOBS)
    ) u_parse (
        .clk       (clk),
        .rst       (rst),
        .s_take    (s_rd_data_valid && s_rd_data_ready),
        .s_data    (s_rd_data_data),
        .s_last    (s_rd_data_last),
        .s_tag     (s_rd_data_tag),
        .s_err     (s_rd_data_err),
        .job_mtu   (job_mtu),
        .m_valid   (p_valid),
        .m_slot    (p_slot),
        .m_last    (p_last),
        .m_err     (p_err),
        .m_ctl     (p_ctl),
        .m_seg_end (p_seg_end),
        .m_op      (p_op),
        .m_signaled(p_signaled),
        .m_nseg    (p_nseg),
        .m_len     (p_len),
        .m_wr_id   (p_wr_id),
        .m_span    (p_span)
    );

    // ---------------------------------------------------------------------------------------------
    // Job table, re-read requests, decision and write-back
    // ---------------------------------------------------------------------------------------------
    wire                      rd_any;
    wire [        SLOT_W-1:0] rd_idx;
    wire [         QPN_W-1:0] rd_qpn;
    wire                      rd_load;
    wire                      rq_valid;
    wire                      rq_ready;
    wire [        SLOT_W-1:0] rq_slot;
    wire [`OMR_SEG_IDX_W-1:0] rq_idx;
    wire [               4:0] rq_nseg;
    wire [   `OMR_ADDR_W-7:0] rq_base;
    wire                      cqe_valid;
    wire [         QPN_W-1:0] cqe_qpn;
    wire [    `OMR_CQN_W-1:0] cqe_cqn;
    wire [    `OMR_CQS_W-1:0] cqe_status;
    wire [`OMR_SEG_IDX_W-1:0] cqe_wqe_idx;
    wire                      cqe_unread;
    wire                      rel_pulse;
    wire                      fin_any;
    wire [        SLOT_W-1:0] fin_idx;
    wire                      fin_done;
    wire                      fin_hit;
    wire                      fin_err_room;
    wire                      fin_impl;
    wire                      fin_flushed;
    wire [         QPN_W-1:0] fin_qpn;
    wire [              63:0] fin_w9;
    wire [              63:0] fin_w15;
    wire [         PSN_W-1:0] fin_ub;
    wire [         PSN_W-1:0] fin_ubx;
    wire [         PSN_W-1:0] fin_npsn;
    wire                      fin_prog;
    wire                      fin_outst;
    wire [    `OMR_MSN_W-1:0] fin_msn;
    wire                      fin_has_ub;
    wire                      fin_rel;
    wire                      fin_rpend;
    wire [               7:0] fin_nnak;
    wire [               5:0] fin_flags;
    wire [               4:0] fin_rnr_code;
    wire [               1:0] fin_rerr_code;
    wire                      fin_flush;
    wire                      fin_rts;
    wire [               2:0] fin_retry_limit;
    wire [               2:0] fin_rnr_limit;
    wire [               4:0] fin_timeout;
    wire                      drop_valid;
    wire                      evt_msn_bad;
    wire                      evt_replay;

    omr_ack_jobs #(
        .QPN_W    (QPN_W),
        .NJOBS    (NJOBS),
        .READ_SEGS(READ_SEGS),
        .MAX_MTU  (MAX_MTU),
        .READ_RESP(READ_RESP),
        .RSLOT_W  (RSLOT_W)
    ) u_jobs (
        .clk            (clk),
        .rst            (rst),
        .ev_valid       (ev_valid),
        .ev_ready       (ev_ready),
        .ev_qpn         (ev_qpn),
        .ev_kind        (ev_kind),
        .ev_ub          (ev_ub),
        .ev_msn         (ev_msn),
        .ev_code        (ev_code),
        .ev_rpos        (ev_rpos),
        .ev_plen        (ev_plen),
        .ev_end         (ev_end),
        .rdq_free_valid (rdq_free_valid),
        .rdq_free_idx   (rdq_free_idx),
        .rdq_alloc      (m_rdq_alloc),
        .fl_valid       (fl_valid),
        .fl_ready       (fl_ready),
        .fl_qpn         (fl_qpn),
        .fl_status      (fl_status),
        .fl_end         (fl_end),
        .ntc_v          (ntc_v),
        .ntc_qpn        (ntc_qpn),
        .rd_any         (rd_any),
        .rd_idx         (rd_idx),
        .rd_qpn         (rd_qpn),
        .rd_load        (rd_load),
        .ctx_rsp_valid  (s_ctx_rsp_valid),
        .ctx_rsp_tag    (s_ctx_rsp_tag),
        .ctx_rsp_data   (s_ctx_rsp_data),
        .rq_valid       (rq_valid),
        .rq_ready       (rq_ready),
        .rq_slot        (rq_slot),
        .rq_idx         (rq_idx),
        .rq_nseg        (rq_nseg),
        .rq_base        (rq_base),
        .job_mtu        (job_mtu),
        .p_valid        (p_valid),
        .p_slot         (p_slot),
        .p_last         (p_last),
        .p_err          (p_err),
        .p_ctl          (p_ctl),
        .p_seg_end      (p_seg_end),
        .p_signaled     (p_signaled),
        .p_nseg         (p_nseg),
        .p_span         (p_span),
        .p_op           (p_op),
        .p_len          (p_len),
        .cqe_valid      (cqe_valid),
        .cqe_qpn        (cqe_qpn),
        .cqe_cqn        (cqe_cqn),
        .cqe_status     (cqe_status),
        .cqe_wqe_idx    (cqe_wqe_idx),
        .cqe_unread     (cqe_unread),
        .rel_pulse      (rel_pulse),
        .fin_any        (fin_any),
        .fin_idx        (fin_idx),
        .fin_done       (fin_done),
        .fin_hit        (fin_hit),
        .fin_err_room   (fin_err_room),
        .fin_qpn        (fin_qpn),
        .fin_w9         (fin_w9),
        .fin_w15        (fin_w15),
        .fin_ub         (fin_ub),
        .fin_ubx        (fin_ubx),
        .fin_npsn       (fin_npsn),
        .fin_prog       (fin_prog),
        .fin_outst      (fin_outst),
        .fin_msn        (fin_msn),
        .fin_has_ub     (fin_has_ub),
        .fin_rel        (fin_rel),
        .fin_rpend      (fin_rpend),
        .fin_impl       (fin_impl),
        .fin_flushed    (fin_flushed),
        .fin_nnak       (fin_nnak),
        .fin_flags      (fin_flags),
        .fin_rnr_code   (fin_rnr_code),
        .fin_rerr_code  (fin_rerr_code),
        .fin_flush      (fin_flush),
        .fin_rts        (fin_rts),
        .fin_retry_limit(fin_retry_limit),
        .fin_rnr_limit  (fin_rnr_limit),
        .fin_timeout    (fin_timeout),
        .drop_valid     (drop_valid),
        .drop_qpn       (m_qps_drop_qpn),
        .m_dec_valid    (m_rdq_dec_valid),
        .m_dec_slot     (m_rdq_dec_slot),
        .m_dec_place    (m_rdq_dec_place),
        .m_dec_reason   (m_rdq_dec_reason),
        .m_dec_qpn      (m_rdq_dec_qpn),
        .m_dec_last     (m_rdq_dec_last),
        .m_dec_sq_base  (m_rdq_dec_sq_base),
        .m_dec_sq_log   (m_rdq_dec_sq_log),
        .m_dec_sq_idx   (m_rdq_dec_sq_idx),
        .m_dec_nseg     (m_rdq_dec_nseg),
        .m_dec_off      (m_rdq_dec_off),
        .pl_done_valid  (s_rdq_done_valid && s_rdq_done_last),
        .pl_done_slot   (s_rdq_done_slot),
        .pl_done_err    (s_rdq_done_err)
    );

    assign m_rdq_alloc_plen = ev_plen;

    omr_ack_rd_req #(
        .SLOT_W(SLOT_W)
    ) u_rd_req (
        .clk           (clk),
        .rst           (rst),
        .s_valid       (rq_valid),
        .s_ready       (rq_ready),
        .s_slot        (rq_slot),
        .s_idx         (rq_idx),
        .s_nseg        (rq_nseg),
        .s_base        (rq_base),
        .m_rd_req_valid(m_rd_req_valid),
        .m_rd_req_ready(m_rd_req_ready),
        .m_rd_req_addr (m_rd_req_addr),
        .m_rd_req_len  (m_rd_req_len),
        .m_rd_req_tag  (m_rd_req_tag)
    );

    omr_ack_decide #(
        .QPN_W     (QPN_W),
        .SLOT_W    (SLOT_W),
        .OUT_DEPTH (OUT_DEPTH),
        .TMR_LINK_K(TMR_LINK_K)
    ) u_decide (
        .clk            (clk),
        .rst            (rst),
        .fin_any        (fin_any),
        .fin_idx        (fin_idx),
        .fin_done       (fin_done),
        .fin_hit        (fin_hit),
        .fin_err_room   (fin_err_room),
        .fin_qpn        (fin_qpn),
        .fin_w9         (fin_w9),
        .fin_w15        (fin_w15),
        .fin_ub         (fin_ub),
        .fin_ubx        (fin_ubx),
        .fin_npsn       (fin_npsn),
        .fin_prog       (fin_prog),
        .fin_outst      (fin_outst),
        .fin_msn        (fin_msn),
        .fin_has_ub     (fin_has_ub),
        .fin_rel        (fin_rel),
        .fin_rpend      (fin_rpend),
        .fin_impl       (fin_impl),
        .fin_flushed    (fin_flushed),
        .fin_nnak       (fin_nnak),
        .fin_flags      (fin_flags),
        .fin_rnr_code   (fin_rnr_code),
        .fin_rerr_code  (fin_rerr_code),
        .fin_flush      (fin_flush),
        .fin_rts        (fin_rts),
        .fin_retry_limit(fin_retry_limit),
        .fin_rnr_limit  (fin_rnr_limit),
        .fin_timeout    (fin_timeout),
        .tmr_now        (tmr_now),
        .ntc_v          (ntc_v),
        .ntc_qpn        (ntc_qpn),
        .rd_any         (rd_any),
        .rd_idx         (rd_idx),
        .rd_qpn         (rd_qpn),
        .rd_load        (rd_load),
        .m_ctx_req_valid(m_ctx_req_valid),
        .m_ctx_req_ready(m_ctx_req_ready),
        .m_ctx_req_qpn  (m_ctx_req_qpn),
        .m_ctx_req_write(m_ctx_req_write),
        .m_ctx_req_wmask(m_ctx_req_wmask),
        .m_ctx_req_wdata(m_ctx_req_wdata),
        .m_ctx_req_tag  (m_ctx_req_tag),
        .m_wake_valid   (m_wake_valid),
        .m_wake_ready   (m_wake_ready),
        .m_wake_qpn     (m_wake_qpn),
        .m_wake_kick    (m_wake_kick),
        .m_tmr_cmd_valid(m_tmr_cmd_valid),
        .m_tmr_cmd_ready(m_tmr_cmd_ready),
        .m_tmr_cmd_qpn  (m_tmr_cmd_qpn),
        .m_tmr_cmd_k    (m_tmr_cmd_k),
        .m_qperr_valid  (m_qperr_valid),
        .m_qperr_ready  (m_qperr_ready),
        .m_qperr_qpn    (m_qperr_qpn),
        .m_qperr_status (m_qperr_status),
        .evt_msn_bad    (evt_msn_bad),
        .evt_replay     (evt_replay)
    );

    assign s_ctx_rsp_ready  = 1'b1;
    assign m_qps_drop_valid = drop_valid;

    // ---------------------------------------------------------------------------------------------
    // Send CQE queue; never full at a push (the data-ready rule above)
    // ---------------------------------------------------------------------------------------------
    wire                      cqe_fifo_ready;
    wire [         CQE_W-1:0] cqe_out;
    wire [ `OMR_WQE_OP_W-1:0] out_wqe_op;
    reg  [               7:0] out_cqe_op;
    wire                      out_unread;
    // A CQE for WQEs that could not be read carries no wr_id, length or opcode of the beat
    wire [   `OMR_WRID_W-1:0] cqe_wr_id = cqe_unread ? {`OMR_WRID_W{1'b0}} : p_wr_id;
    wire [`OMR_MSG_LEN_W-1:0] cqe_len = cqe_unread ? {`OMR_MSG_LEN_W{1'b0}} : p_len;

    wire                      unused_cqe_tail_end;

    // (a CQE of a QP whose notice is served while it waits here is dropped, not sent)
    omr_ack_outq #(
        .WIDTH(CQE_W),
        .DEPTH(CQE_DEPTH),
        .QPN_W(QPN_W)
    ) u_cqe_fifo (
        .clk(clk),
        .rst(rst),
        .s_valid(cqe_valid),
        .s_ready(cqe_fifo_ready),
        .s_data({cqe_unread, cqe_cqn, cqe_qpn, cqe_wr_id, cqe_len, p_op, cqe_status, cqe_wqe_idx}),
        .s_qpn(cqe_qpn),
        .m_valid(m_scqe_valid),
        .m_ready(m_scqe_ready),
        .m_data(cqe_out),
        .level(cqe_level),
        .tail_end(unused_cqe_tail_end),
        .ntc_v(ntc_v),
        .ntc_qpn(ntc_qpn)
    );

    assign {out_unread, m_scqe_cqn, m_scqe_qpn, m_scqe_wr_id, m_scqe_byte_len, out_wqe_op,
            m_scqe_status, m_scqe_wqe_idx} = cqe_out;

    always @* begin
        case (out_wqe_op)
            `OMR_WQE_OP_SEND, `OMR_WQE_OP_SEND_IMM: out_cqe_op = `OMR_CQE_OP_SEND;
            `OMR_WQE_OP_READ:                       out_cqe_op = `OMR_CQE_OP_READ;
            default:                                out_cqe_op = `OMR_CQE_OP_WRITE;
        endcase
        if (out_unread) begin
            out_cqe_op = `OMR_CQE_OP_UNREAD;
        end
    end

    assign m_scqe_op       = out_cqe_op;
    assign m_scqe_imm      = {`OMR_IMM_W{1'b0}};
    assign m_scqe_flags    = {7'd0, out_unread} << `OMR_CQE_FLAG_UNREAD;
    assign m_scqe_wait_seq = 16'd0;

    // ---------------------------------------------------------------------------------------------
    // Events (registered)
    // ---------------------------------------------------------------------------------------------
    reg [`OMR_EVT_UNIT_W-1:0] evt_reg;
    wire ev_take = ev_valid && ev_ready;
    wire [`OMR_EVT_UNIT_W-1:0] evt_next = {
        ev_take && ((ev_kind == K_TMO) || (ev_kind == K_RFIRE)),
        evt_replay,
        evt_msn_bad,
        rel_pulse,
        drop_valid,
        ev_take && (ev_kind == K_RNR),
        ev_take && ((ev_kind == K_NAK_SEQ) || (ev_kind == K_NAK_ERR)),
        ev_take && (ev_kind == K_ACK)
    };

    always @(posedge clk) begin
        if (rst) begin
            evt_reg <= {`OMR_EVT_UNIT_W{1'b0}};
        end else begin
            evt_reg <= evt_next;
        end
    end

    assign evt = evt_reg;

    // Not used: payload beats (they go to the placement unit), the CQE queue's s_ready (checked
    // by the bound checker to be high at every push)
    wire unused_ok = ^{s_rxrsp_data_valid, s_rxrsp_data_last, cqe_fifo_ready, unused_cqe_tail_end};

endmodule

`default_nettype wire
