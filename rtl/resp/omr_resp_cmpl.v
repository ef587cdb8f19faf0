// omr_resp_cmpl: receive CQE requests, scatter write responses and QP errors of the responder.
// Write responses (s_wr_rsp_*): taken every cycle and counted in order; the tag map (written at
// request issue) gives each response's QP. An error response is announced on m_werr_* (the
// intake marks the QP's entries in flight) and marks the QP's records waiting here; unless its
// QP is the newest entry of the error log, the QP enters the log (ERR_LOG_DEPTH entries), whose
// head is the internal entry offered to the intake (m_serr_*: the processing pipeline then
// NAKs and marks the QP and reports it). Nothing on this path waits for the records or the
// pipeline, so the response count never stops (the log's depth bound is in the Responder
// document, Scatter write errors).
// Receive CQE records (s_rc_*, processing order, 4 entries) pair with the wait sequences of
// their actions (s_seq_*). A record is taken once the responses have reached its wait sequence,
// so every write of its message is answered; a record marked by a scatter error of its QP (at
// entry or while waiting) leaves with status LOC_DMA_ERR, byte count 0, immediate 0 and flags
// receive side only. Its slot's wr_id and RQ index are read from the receive-WQE control RAM,
// and the request leaves on m_rcqe_* one cycle later; the slot is freed when it is taken if the
// record says so; a record without a CQE only releases its slot (after the writes of every
// earlier action). A QP error of the processing pipeline (s_fqerr_*) sends m_qperr_* (status 8).
// Latency: record at the head with its responses in to m_rcqe_valid 1 cycle; write response to
// its count 2 cycles. Handshakes: valid/ready; s_wr_rsp_ready is always high.
`default_nettype none
`include "omr_defs.vh"
`include "omr_resp_defs.vh"

module omr_resp_cmpl #(
    parameter integer QPN_W         = 14,
    parameter integer RWQE_SLOTS    = 16,
    parameter integer ERR_LOG_DEPTH = 64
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
    // Tag map write (placement)
    input  wire                             s_tag_wr_en,
    input  wire [       `OMR_DMA_TAG_W-1:0] s_tag,
    input  wire [                QPN_W-1:0] s_tag_qpn,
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
    // Scatter write error response (single-cycle pulse)
    output wire                             evt_wr_err
);

    localparam integer RSW = $clog2(RWQE_SLOTS);
    localparam integer RC_W = `OMR_RC_FIXED_W + QPN_W;
    localparam integer TAGS = 1 << `OMR_DMA_TAG_W;
    localparam integer RC_DEPTH = 4;
    localparam integer RCP_W = 2;
    localparam integer LOG_LVL_W = $clog2(ERR_LOG_DEPTH + 1);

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
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Write responses: W0 tag map read, W1 count and error (never stalls)
    // ---------------------------------------------------------------------------------------------
    reg              w1_valid_reg;
    reg              w1_err_reg;
    wire [QPN_W-1:0] w1_qpn;
    reg  [     15:0] rsp_cnt_reg;

    assign s_wr_rsp_ready = 1'b1;

    omr_ram_1r1w #(
        .WIDTH(QPN_W),
        .DEPTH(TAGS)
    ) u_tag_ram (
        .clk    (clk),
        .wr_en  (s_tag_wr_en),
        .wr_addr(s_tag),
        .wr_data(s_tag_qpn),
        .rd_en  (s_wr_rsp_valid),
        .rd_addr(s_wr_rsp_tag),
        .rd_data(w1_qpn)
    );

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
            w1_err_reg <= s_wr_rsp_err;
        end
    end

    wire w1_werr = w1_valid_reg && w1_err_reg;

    assign m_werr_valid = w1_werr;
    assign m_werr_qpn   = w1_qpn;

    // Error log: the QPs whose internal entry is still to be taken by the intake. The errors of
    // one placement action are consecutive responses, so comparing with the newest entry keeps
    // at most one entry per action; its depth covers every action that can have writes in
    // flight while the log holds an entry (the intake takes no header meanwhile).
    wire                 log_ready;
    wire [LOG_LVL_W-1:0] log_level;
    reg  [    QPN_W-1:0] log_last_reg;
    wire                 log_dup = (log_level != {LOG_LVL_W{1'b0}}) && (log_last_reg == w1_qpn);
    wire                 log_push = w1_werr && !log_dup;

    omr_fifo_sync #(
        .WIDTH(QPN_W),
        .DEPTH(ERR_LOG_DEPTH)
    ) u_err_log (
        .clk    (clk),
        .rst    (rst),
        .s_valid(log_push),
        .s_ready(log_ready),
        .s_data (w1_qpn),
        .m_valid(m_serr_valid),
        .m_ready(m_serr_ready),
        .m_data (m_serr_qpn),
        .level  (log_level)
    );

    always @(posedge clk) begin
        if (log_push) begin
            log_last_reg <= w1_qpn;
        end
    end

    // The depth bound makes a full log unreachable
    wire unused_log_ready = &{1'b0, log_ready};

    reg  err_evt_reg;

    always @(posedge clk) begin
        if (rst) begin
            err_evt_reg <= 1'b0;
        end else begin
            err_evt_reg <= w1_werr;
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
    wire in_err = s_rc_data[`OMR_RC_ERR_LSB] || (w1_werr && (in_qpn == w1_qpn));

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

    // Marks: an error response marks every waiting record of its QP
    always @(posedge clk) begin
        for (k = 0; k < RC_DEPTH; k = k + 1) begin
            if (rc_push && (rc_wp_reg == k[RCP_W-1:0])) begin
                rc_mem_reg[k] <= s_rc_data;
                rc_err_reg[k] <= in_err;
            end else if (w1_werr && rc_vld_reg[k] &&
                         (rc_mem_reg[k][`OMR_RC_QPN_LSB+:QPN_W] == w1_qpn)) begin
                rc_err_reg[k] <= 1'b1;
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
    wire        seq_done = seq_valid && !seq_gap[15];

    // A release record (no CQE) passes the output register too: one slot release per cycle
    reg         o_valid_reg;
    reg         o_emit_reg;
    wire        o_free = !o_valid_reg || !o_emit_reg || m_rcqe_ready;
    wire        rc_emit = rc[`OMR_RC_EMIT_LSB];

    assign rc_pop     = rc_valid && seq_done && o_free;
    assign seq_pop    = rc_pop;
    assign m_ct_rd_en = rc_pop && rc_emit;
    assign m_ct_slot  = rc[`OMR_RC_SLOT_LSB+:RSW];

    reg [RC_W-1:0] o_rc_reg;
    reg [15:0] o_seq_reg;
    reg [7:0] o_status_reg;
    reg o_err_reg;
    wire [7:0] rc_status = rc[`OMR_RC_STATUS_LSB+:8];
    wire rc_marked = rc_err_reg[rc_rp_reg] || (w1_werr && (rc[`OMR_RC_QPN_LSB+:QPN_W] == w1_qpn));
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

    assign m_rcqe_valid = o_valid_reg && o_emit_reg;
    assign m_rcqe_cqn = o_rc_reg[`OMR_RC_CQN_LSB+:16];
    assign m_rcqe_qpn = o_rc_reg[`OMR_RC_QPN_LSB+:QPN_W];
    assign m_rcqe_wr_id = s_ct_wr_id;
    assign m_rcqe_byte_len = o_err_reg ? 32'd0 : o_rc_reg[`OMR_RC_BYTE_LEN_LSB+:32];
    assign m_rcqe_imm = o_err_reg ? 32'd0 : o_rc_reg[`OMR_RC_IMM_LSB+:32];
    assign m_rcqe_op = o_rc_reg[`OMR_RC_OP_LSB+:8];
    assign m_rcqe_status = o_err_reg ? o_status_reg : `OMR_CQS_SUCCESS;
    assign m_rcqe_flags = o_err_reg ? (o_flags & ~(8'd1 << `OMR_CQE_FLAG_IMM)) : o_flags;
    assign m_rcqe_wqe_idx = s_ct_wqe_idx;
    assign m_rcqe_wait_seq = o_seq_reg;

    assign m_free_valid    = o_valid_reg && (m_rcqe_ready || !o_emit_reg) &&
                             o_rc_reg[`OMR_RC_FREE_LSB];
    assign m_free_slot = o_rc_reg[`OMR_RC_SLOT_LSB+:RSW];

    // The kind bits and the slot field's unused high bits are not needed at the output
    wire unused_rc = &{1'b0, o_rc_reg, seq_gap[14:0]};

endmodule

`default_nettype wire
