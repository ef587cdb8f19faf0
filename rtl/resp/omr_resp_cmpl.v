// omr_resp_cmpl: receive CQE requests, scatter write responses and QP errors of the responder.
// Write responses (in request order) are taken every cycle and counted; the write records
// (WR_OUT flops by tag: QP, earlier-life bit; room on m_wr_room) give each response's QP. An
// error response of a write not ended by a QP notice is announced on m_werr_* (the intake
// marks the QP's entries), marks the QP's records waiting here and, unless its QP is the
// newest live entry, enters the error log (ERR_LOG_DEPTH entries in flops), whose head is the
// internal entry offered to the intake (m_serr_*, with the entry's earlier-life bit). A QP
// notice (s_ntc_*) marks the write records, log entries and CQE records of its QPN: a marked
// write's error response is only counted, a marked record writes no CQE (evt_life) but still
// releases its slot. Nothing on this path waits, so the response count never stops.
// Receive CQE records (s_rc_*, 4 entries) pair with the wait sequences of their actions
// (s_seq_*) and are taken once the responses reached that sequence; a record marked by a
// scatter error of its QP leaves with status LOC_DMA_ERR, byte count 0, immediate 0, flags
// receive side only. wr_id and RQ index come from the receive-WQE control RAM; the request
// leaves on m_rcqe_* one cycle later, freeing the slot if the record says so; a record without
// a CQE only releases its slot. A QP error of the pipeline (s_fqerr_*) sends m_qperr_*.
// Latency: record at the head with its responses in to m_rcqe_valid 1 cycle; write response to
// its count 2 cycles. Handshakes: valid/ready; s_wr_rsp_ready is always high.
`default_nettype none
`include "omr_defs.vh"
`include "omr_resp_defs.vh"

module omr_resp_cmpl #(
    parameter integer QPN_W         = 14,
    parameter integer RWQE_SLOTS    = 16,
    parameter integer ERR_LOG_DEPTH = 64,
    // Write records: scatter write requests in flight (power of two, 2 to 256)
    parameter integer WR_OUT        = 64
) (
    // Clock and reset
    input  wire                             clk,
    input  wire                             rst,
    // Receive CQE records (processing pipeline)
    input  wire                             s_rc_valid,
    output wire                             s_rc_ready,
    input  wire [`OMR_RC_FIXED_W+QPN_W-1:0] s_rc_data,
    // Wait sequences (placement)
    input  wire                             s_seq_valid,
    output wire                             s_seq_ready,
    input  wire [                     15:0] s_seq,
    // Write record of a request (placement): its QP and whether a QP notice ended its action;
    // room for one more request (registered)
    input  wire                             s_tag_wr_en,
    input  wire [       `OMR_DMA_TAG_W-1:0] s_tag,
    input  wire [                QPN_W-1:0] s_tag_qpn,
    input  wire                             s_tag_life,
    output wire                             m_wr_room,
    // QP notice to serve (registered at the responder's input): ends the QPN's records here
    input  wire                             s_ntc_valid,
    input  wire [                QPN_W-1:0] s_ntc_qpn,
    // DMA write client: responses
    input  wire                             s_wr_rsp_valid,
    output wire                             s_wr_rsp_ready,
    input  wire [       `OMR_DMA_TAG_W-1:0] s_wr_rsp_tag,
    input  wire                             s_wr_rsp_err,
    // Scatter write error of a QP (single-cycle pulse, to the intake's entry marks)
    output wire                             m_werr_valid,
    output wire [                QPN_W-1:0] m_werr_qpn,
    // Internal scatter-error entry to the intake
    output wire                             m_serr_valid,
    input  wire                             m_serr_ready,
    output wire [                QPN_W-1:0] m_serr_qpn,
    output wire                             m_serr_life,
    // Receive-WQE control read and slot release
    output wire                             m_ct_rd_en,
    output wire [   $clog2(RWQE_SLOTS)-1:0] m_ct_slot,
    input  wire [                     63:0] s_ct_wr_id,
    input  wire [       `OMR_SEG_IDX_W-1:0] s_ct_wqe_idx,
    output wire                             m_free_valid,
    output wire [   $clog2(RWQE_SLOTS)-1:0] m_free_slot,
    // QP error of the processing pipeline (receive-WQE fetch error, scatter error entry)
    input  wire                             s_fqerr_valid,
    output wire                             s_fqerr_ready,
    input  wire [                QPN_W-1:0] s_fqerr_qpn,
    // QP error (completion unit)
    output wire                             m_qperr_valid,
    input  wire                             m_qperr_ready,
    output wire [                QPN_W-1:0] m_qperr_qpn,
    output wire [           `OMR_CQS_W-1:0] m_qperr_status,
    // Receive CQE request (completion unit)
    output wire                             m_rcqe_valid,
    input  wire                             m_rcqe_ready,
    output wire [                     15:0] m_rcqe_cqn,
    output wire [                QPN_W-1:0] m_rcqe_qpn,
    output wire [                     63:0] m_rcqe_wr_id,
    output wire [                     31:0] m_rcqe_byte_len,
    output wire [                     31:0] m_rcqe_imm,
    output wire [                      7:0] m_rcqe_op,
    output wire [                      7:0] m_rcqe_status,
    output wire [                      7:0] m_rcqe_flags,
    output wire [                     15:0] m_rcqe_wqe_idx,
    output wire [                     15:0] m_rcqe_wait_seq,
    // Scatter write error response (single-cycle pulse); a CQE record ended by a QP notice
    output wire                             evt_wr_err,
    output wire                             evt_life
);

    localparam integer RSW = $clog2(RWQE_SLOTS);
    localparam integer RC_W = `OMR_RC_FIXED_W + QPN_W;
    localparam integer TAGS = 1 << `OMR_DMA_TAG_W;
    localparam integer RC_DEPTH = 4;
    localparam integer RCP_W = 2;
    localparam integer LOG_LVL_W = $clog2(ERR_LOG_DEPTH + 1);
    localparam integer LOG_PTR_W = $clog2(ERR_LOG_DEPTH);
    localparam integer LOG_LAST = ERR_LOG_DEPTH - 1;
    localparam [LOG_PTR_W-1:0] LOG_LAST_PTR = LOG_LAST[LOG_PTR_W-1:0];
    localparam integer WRA_W = $clog2(WR_OUT);
    localparam integer WR_ROOM_MAX = WR_OUT - 2;
    localparam [WRA_W:0] WR_ROOM_LVL = WR_ROOM_MAX[WRA_W:0];

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (ERR_LOG_DEPTH < 2) begin : g_bad_log_depth
            omr_param_error_resp_cmpl_err_log_depth u_error ();
        end
        if (RSW > `OMR_RWQE_SLOT_W) begin : g_bad_slots
            omr_param_error_resp_cmpl_rwqe_slots u_error ();
        end
        if ((WR_OUT < 2) || (WR_OUT > TAGS) || ((WR_OUT & (WR_OUT - 1)) != 0)) begin : g_bad_wr
            omr_param_error_resp_cmpl_wr_out u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Write records: one per request in flight, by tag (the request count modulo 256; responses
    // come in request order, so the low WRA_W bits index WR_OUT records)
    // ---------------------------------------------------------------------------------------------
    // A record holds the request's QP and an earlier-life bit: set at the request when a QP
    // notice ended its action (a Send piece issued after the notice), or by a notice of its QPN
    // while the write is in flight (also in the cycle of its response). The room is registered
    // and one short of full, so a request in a cycle with room always has a free record.
    reg     [ QPN_W-1:0] wr_qpn_reg                                          [0:WR_OUT-1];
    reg     [WR_OUT-1:0] wr_life_reg;
    reg     [WR_OUT-1:0] wr_vld_reg;
    reg     [   WRA_W:0] wr_lvl_reg;
    reg     [   WRA_W:0] wr_lvl_next;
    reg                  wr_room_reg;
    wire    [ WRA_W-1:0] wr_in_idx = s_tag[WRA_W-1:0];
    wire    [ WRA_W-1:0] wr_out_idx = s_wr_rsp_tag[WRA_W-1:0];
    wire                 wr_in_ntc = s_ntc_valid && (s_tag_qpn == s_ntc_qpn);
    integer              kw;

    always @(posedge clk) begin
        for (kw = 0; kw < WR_OUT; kw = kw + 1) begin
            if (s_tag_wr_en && (wr_in_idx == kw[WRA_W-1:0])) begin
                wr_qpn_reg[kw]  <= s_tag_qpn;
                wr_life_reg[kw] <= s_tag_life || wr_in_ntc;
            end else if (s_ntc_valid && wr_vld_reg[kw] && (wr_qpn_reg[kw] == s_ntc_qpn)) begin
                wr_life_reg[kw] <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            wr_vld_reg <= {WR_OUT{1'b0}};
        end else begin
            if (s_wr_rsp_valid) begin
                wr_vld_reg[wr_out_idx] <= 1'b0;
            end
            if (s_tag_wr_en) begin
                wr_vld_reg[wr_in_idx] <= 1'b1;
            end
        end
    end

    always @* begin
        wr_lvl_next = wr_lvl_reg;
        if (s_tag_wr_en && !s_wr_rsp_valid) begin
            wr_lvl_next = wr_lvl_reg + 1'b1;
        end else if (!s_tag_wr_en && s_wr_rsp_valid) begin
            wr_lvl_next = wr_lvl_reg - 1'b1;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            wr_lvl_reg  <= {(WRA_W + 1) {1'b0}};
            wr_room_reg <= 1'b1;
        end else begin
            wr_lvl_reg  <= wr_lvl_next;
            wr_room_reg <= (wr_lvl_next <= WR_ROOM_LVL);
        end
    end

    assign m_wr_room = wr_room_reg;

    // ---------------------------------------------------------------------------------------------
    // Write responses: W0 record read, W1 count and error (never stalls)
    // ---------------------------------------------------------------------------------------------
    reg              w1_valid_reg;
    reg              w1_err_reg;
    reg  [QPN_W-1:0] w1_qpn_reg;
    reg              w1_life_reg;
    reg  [     15:0] rsp_cnt_reg;
    wire [QPN_W-1:0] w0_qpn = wr_qpn_reg[wr_out_idx];
    wire             w0_life = wr_life_reg[wr_out_idx] || (s_ntc_valid && (w0_qpn == s_ntc_qpn));

    assign s_wr_rsp_ready = 1'b1;

    always @(posedge clk) begin
        if (rst) begin
            w1_valid_reg <= 1'b0;
            rsp_cnt_reg  <= 16'd0;
        end else begin
            w1_valid_reg <= s_wr_rsp_valid;
            if (w1_valid_reg) begin
                rsp_cnt_reg <= rsp_cnt_reg + 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (s_wr_rsp_valid) begin
            w1_err_reg  <= s_wr_rsp_err;
            w1_qpn_reg  <= w0_qpn;
            w1_life_reg <= w0_life;
        end
    end

    // An error response of a write of a QP's earlier life (its record marked, or a notice of its
    // QPN served now) is counted (evt_wr_err) and goes no further: no entry marks, no record
    // marks, no log entry, so the QPN's new life sees nothing of it
    wire w1_life = w1_life_reg || (s_ntc_valid && (w1_qpn_reg == s_ntc_qpn));
    wire w1_any_err = w1_valid_reg && w1_err_reg;
    wire w1_werr = w1_any_err && !w1_life;

    assign m_werr_valid = w1_werr;
    assign m_werr_qpn   = w1_qpn_reg;

    // Error log: the QPs whose internal entry is still to be taken by the intake, in flops with
    // an earlier-life bit per entry (set by a QP notice of its QPN; the intake gives it to the
    // internal entry's slot). The errors of one placement action are consecutive responses, so
    // comparing with the newest entry (while no notice has ended it) keeps at most one entry per
    // action; its depth covers every action that can have writes in flight while the log holds
    // an entry (the intake takes no header meanwhile), so it never fills.
    reg [QPN_W-1:0] log_qpn_reg[0:ERR_LOG_DEPTH-1];
    reg [ERR_LOG_DEPTH-1:0] log_life_reg;
    reg [ERR_LOG_DEPTH-1:0] log_vld_reg;
    reg [LOG_PTR_W-1:0] log_wp_reg;
    reg [LOG_PTR_W-1:0] log_rp_reg;
    reg [LOG_LVL_W-1:0] log_lvl_reg;
    reg [QPN_W-1:0] log_last_reg;
    reg log_last_live_reg;
    // The head is valid whenever the log holds an entry (a register compare, not the mux)
    wire log_nonempty = (log_lvl_reg != {LOG_LVL_W{1'b0}});
    wire log_pop = log_nonempty && m_serr_ready;
    wire log_dup = log_nonempty && log_last_live_reg && (log_last_reg == w1_qpn_reg);
    wire log_push = w1_werr && !log_dup;
    integer kg;

    always @(posedge clk) begin
        for (kg = 0; kg < ERR_LOG_DEPTH; kg = kg + 1) begin
            if (log_push && (log_wp_reg == kg[LOG_PTR_W-1:0])) begin
                log_qpn_reg[kg]  <= w1_qpn_reg;
                log_life_reg[kg] <= 1'b0;
            end else if (s_ntc_valid && log_vld_reg[kg] && (log_qpn_reg[kg] == s_ntc_qpn)) begin
                log_life_reg[kg] <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            log_vld_reg <= {ERR_LOG_DEPTH{1'b0}};
            log_wp_reg  <= {LOG_PTR_W{1'b0}};
            log_rp_reg  <= {LOG_PTR_W{1'b0}};
            log_lvl_reg <= {LOG_LVL_W{1'b0}};
        end else begin
            if (log_pop) begin
                log_vld_reg[log_rp_reg] <= 1'b0;
                log_rp_reg <= (log_rp_reg == LOG_LAST_PTR) ? {LOG_PTR_W{1'b0}} : log_rp_reg + 1'b1;
            end
            if (log_push) begin
                log_vld_reg[log_wp_reg] <= 1'b1;
                log_wp_reg <= (log_wp_reg == LOG_LAST_PTR) ? {LOG_PTR_W{1'b0}} : log_wp_reg + 1'b1;
            end
            if (log_push && !log_pop) begin
                log_lvl_reg <= log_lvl_reg + 1'b1;
            end else if (!log_push && log_pop) begin
                log_lvl_reg <= log_lvl_reg - 1'b1;
            end
        end
    end

    // The newest entry stops absorbing errors once a notice of its QPN ended it: an error of
    // the QPN's new life then takes an entry of its own
    always @(posedge clk) begin
        if (rst) begin
            log_last_live_reg <= 1'b0;
        end else if (log_push) begin
            log_last_live_reg <= 1'b1;
        end else if (s_ntc_valid && (log_last_reg == s_ntc_qpn)) begin
            log_last_live_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (log_push) begin
            log_last_reg <= w1_qpn_reg;
        end
    end

    assign m_serr_valid = log_nonempty;
    assign m_serr_qpn   = log_qpn_reg[log_rp_reg];
    assign m_serr_life  = log_life_reg[log_rp_reg];

    reg err_evt_reg;

    always @(posedge clk) begin
        if (rst) begin
            err_evt_reg <= 1'b0;
        end else begin
            err_evt_reg <= w1_any_err;
        end
    end

    assign evt_wr_err = err_evt_reg;

    // QP error register: reports of the processing pipeline, one per retire
    reg              qe_valid_reg;
    reg  [QPN_W-1:0] qe_qpn_reg;
    wire             qe_free = !qe_valid_reg || m_qperr_ready;

    assign s_fqerr_ready = qe_free;

    always @(posedge clk) begin
        if (rst) begin
            qe_valid_reg <= 1'b0;
        end else if (qe_free) begin
            qe_valid_reg <= s_fqerr_valid;
        end
    end

    always @(posedge clk) begin
        if (qe_free) begin
            qe_qpn_reg <= s_fqerr_qpn;
        end
    end

    assign m_qperr_valid  = qe_valid_reg;
    assign m_qperr_qpn    = qe_qpn_reg;
    assign m_qperr_status = `OMR_CQS_LOC_DMA_ERR;

    // ---------------------------------------------------------------------------------------------
    // Receive CQE records (flops, with a scatter-error mark per entry) and wait sequences
    // ---------------------------------------------------------------------------------------------
    reg [RC_W-1:0] rc_mem_reg[0:RC_DEPTH-1];
    reg [RC_DEPTH-1:0] rc_err_reg;
    reg [RC_DEPTH-1:0] rc_life_reg;
    reg [RC_DEPTH-1:0] rc_vld_reg;
    reg [RCP_W-1:0] rc_wp_reg;
    reg [RCP_W-1:0] rc_rp_reg;
    wire rc_pop;
    wire seq_valid;
    wire [15:0] seq;
    wire seq_pop;
    wire [3:0] unused_seq_level;

    wire [RC_W-1:0] rc = rc_mem_reg[rc_rp_reg];
    wire rc_valid = rc_vld_reg[rc_rp_reg];
    wire rc_push = s_rc_valid && s_rc_ready;
    wire [QPN_W-1:0] in_qpn = s_rc_data[`OMR_RC_QPN_LSB+:QPN_W];
    // A record entering in the cycle of an error response of its QP is marked too
    wire in_err = s_rc_data[`OMR_RC_ERR_LSB] || (w1_werr && (in_qpn == w1_qpn_reg));

    assign s_rc_ready = !rc_vld_reg[rc_wp_reg];

    integer k;

    always @(posedge clk) begin
        if (rst) begin
            rc_vld_reg <= {RC_DEPTH{1'b0}};
            rc_wp_reg  <= {RCP_W{1'b0}};
            rc_rp_reg  <= {RCP_W{1'b0}};
        end else begin
            if (rc_pop) begin
                rc_vld_reg[rc_rp_reg] <= 1'b0;
                rc_rp_reg             <= rc_rp_reg + 1'b1;
            end
            if (rc_push) begin
                rc_vld_reg[rc_wp_reg] <= 1'b1;
                rc_wp_reg             <= rc_wp_reg + 1'b1;
            end
        end
    end

    // Marks: an error response marks every waiting record of its QP; a QP notice ends every
    // waiting record of its QPN (a record entering in that cycle comes from a retire that the
    // responder already compared with the notice)
    always @(posedge clk) begin
        for (k = 0; k < RC_DEPTH; k = k + 1) begin
            if (rc_push && (rc_wp_reg == k[RCP_W-1:0])) begin
                rc_mem_reg[k] <= s_rc_data;
                rc_err_reg[k] <= in_err;
            end else if (w1_werr && rc_vld_reg[k] &&
                         (rc_mem_reg[k][`OMR_RC_QPN_LSB+:QPN_W] == w1_qpn_reg)) begin
                rc_err_reg[k] <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        for (k = 0; k < RC_DEPTH; k = k + 1) begin
            if ((rc_wp_reg == k[RCP_W-1:0]) && !rc_vld_reg[k]) begin
                rc_life_reg[k] <= 1'b0;
            end else if (s_ntc_valid && rc_vld_reg[k] &&
                         (rc_mem_reg[k][`OMR_RC_QPN_LSB+:QPN_W] == s_ntc_qpn)) begin
                rc_life_reg[k] <= 1'b1;
            end
        end
    end

    omr_fifo_sync #(
        .WIDTH(16),
        .DEPTH(8)
    ) u_seq_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_seq_valid),
        .s_ready(s_seq_ready),
        .s_data (s_seq),
        .m_valid(seq_valid),
        .m_ready(seq_pop),
        .m_data (seq),
        .level  (unused_seq_level)
    );

    wire [15:0] seq_gap = rsp_cnt_reg - seq;
    // Responses reached the wait sequence: rsp_cnt - seq in 0 .. 2^15 - 1 (modulo 2^16)
    wire seq_done = seq_valid && !seq_gap[15];

    // A release record (no CQE) passes the output register too: one slot release per cycle
    reg o_valid_reg;
    reg o_emit_reg;
    wire o_free = !o_valid_reg || !o_emit_reg || m_rcqe_ready;
    // A record ended by a QP notice (marked, or of the QPN served now) writes no CQE; it still
    // releases its slot after the writes of every earlier action
    wire        rc_life = rc_life_reg[rc_rp_reg] ||
                          (s_ntc_valid && (rc[`OMR_RC_QPN_LSB+:QPN_W] == s_ntc_qpn));
    wire rc_emit = rc[`OMR_RC_EMIT_LSB] && !rc_life;

    assign rc_pop     = rc_valid && seq_done && o_free;
    assign seq_pop    = rc_pop;
    assign m_ct_rd_en = rc_pop && rc_emit;
    assign m_ct_slot  = rc[`OMR_RC_SLOT_LSB+:RSW];

    reg [RC_W-1:0] o_rc_reg;
    reg [15:0] o_seq_reg;
    reg [7:0] o_status_reg;
    reg o_err_reg;
    wire [7:0] rc_status = rc[`OMR_RC_STATUS_LSB+:8];
    wire rc_marked = rc_err_reg[rc_rp_reg] ||
                     (w1_werr && (rc[`OMR_RC_QPN_LSB+:QPN_W] == w1_qpn_reg));
    wire rc_fail = (rc_status != `OMR_CQS_SUCCESS) || rc_marked;

    always @(posedge clk) begin
        if (rst) begin
            o_valid_reg <= 1'b0;
        end else if (o_free) begin
            o_valid_reg <= rc_pop;
        end
    end

    always @(posedge clk) begin
        if (rc_pop) begin
            o_emit_reg   <= rc_emit;
            o_rc_reg     <= rc;
            o_seq_reg    <= seq;
            o_err_reg    <= rc_fail;
            o_status_reg <= (rc_status == `OMR_CQS_SUCCESS) ? `OMR_CQS_LOC_DMA_ERR : rc_status;
        end
    end

    // An error CQE: byte count 0, immediate 0, flags receive side only (Data structures, CQE)
    wire [7:0] o_flags = o_rc_reg[`OMR_RC_FLAGS_LSB+:8];

    assign m_rcqe_valid    = o_valid_reg && o_emit_reg;
    assign m_rcqe_cqn      = o_rc_reg[`OMR_RC_CQN_LSB+:16];
    assign m_rcqe_qpn      = o_rc_reg[`OMR_RC_QPN_LSB+:QPN_W];
    assign m_rcqe_wr_id    = s_ct_wr_id;
    assign m_rcqe_byte_len = o_err_reg ? 32'd0 : o_rc_reg[`OMR_RC_BYTE_LEN_LSB+:32];
    assign m_rcqe_imm      = o_err_reg ? 32'd0 : o_rc_reg[`OMR_RC_IMM_LSB+:32];
    assign m_rcqe_op       = o_rc_reg[`OMR_RC_OP_LSB+:8];
    assign m_rcqe_status   = o_err_reg ? o_status_reg : `OMR_CQS_SUCCESS;
    assign m_rcqe_flags    = o_err_reg ? (o_flags & ~(8'd1 << `OMR_CQE_FLAG_IMM)) : o_flags;
    assign m_rcqe_wqe_idx  = s_ct_wqe_idx;
    assign m_rcqe_wait_seq = o_seq_reg;

    reg life_evt_reg;

    always @(posedge clk) begin
        if (rst) begin
            life_evt_reg <= 1'b0;
        end else begin
            life_evt_reg <= rc_pop && rc[`OMR_RC_EMIT_LSB] && rc_life;
        end
    end

    assign evt_life = life_evt_reg;

    assign m_free_valid    = o_valid_reg && (m_rcqe_ready || !o_emit_reg) &&
                             o_rc_reg[`OMR_RC_FREE_LSB];
    assign m_free_slot = o_rc_reg[`OMR_RC_SLOT_LSB+:RSW];

    // The kind bits and the slot field's unused high bits are not needed at the output
    wire unused_rc = &{1'b0, o_rc_reg, seq_gap[14:0]};

    // Tags index the write records by their low bits only
    wire unused_tag = &{1'b0, s_tag, s_wr_rsp_tag};

endmodule

`default_nettype wire
