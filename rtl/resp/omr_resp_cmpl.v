// omr_resp_cmpl: receive CQE requests, scatter write responses and QP errors of the responder.
// Write responses (s_wr_rsp_*): counted in order; the tag map (written at request issue) gives
// each response's QP. An error response records its QP in a scatter-error table (ERR_ENTRIES
// entries), asks the intake for an internal entry of that QP (m_serr_*: the processing pipeline
// then NAKs and marks the QP) and sends m_qperr_* with status LOC_DMA_ERR; the table is full:
// responses wait.
// Receive CQE records (s_rc_*, processing order) pair with the wait sequences of their actions
// (s_seq_*). A record is taken once the responses have reached its wait sequence, so every write
// of its message is answered: its status becomes LOC_DMA_ERR if its QP is in the table. Its
// slot's wr_id and RQ index are read from the receive-WQE control RAM, and the request leaves on
// m_rcqe_* one cycle later; the slot is freed when it is taken if the record says so. A record
// with only the clear bit removes its QP from the table (all earlier CQEs of the QP are out).
// A fetch error of the processing pipeline (s_fqerr_*) also sends m_qperr_* (status 8).
// Latency: record at the head with its responses in to m_rcqe_valid 1 cycle; write response to
// its count 2 cycles. Handshakes: valid/ready everywhere.
`default_nettype none
`include "omr_defs.vh"
`include "omr_resp_defs.vh"

module omr_resp_cmpl #(
    parameter integer QPN_W       = 14,
    parameter integer RWQE_SLOTS  = 16,
    parameter integer ERR_ENTRIES = 4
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
    // Receive-WQE fetch error (processing pipeline)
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
    localparam integer EW = $clog2(ERR_ENTRIES);
    localparam integer TAGS = 1 << `OMR_DMA_TAG_W;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((ERR_ENTRIES < 2) || ((ERR_ENTRIES & (ERR_ENTRIES - 1)) != 0)) begin : g_bad_entries
            omr_param_error_resp_cmpl_err_entries u_error ();
        end
        if (RSW > `OMR_RWQE_SLOT_W) begin : g_bad_slots
            omr_param_error_resp_cmpl_rwqe_slots u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Write responses: W0 tag map read, W1 count and error record
    // ---------------------------------------------------------------------------------------------
    reg              w1_valid_reg;
    reg              w1_err_reg;
    wire [QPN_W-1:0] w1_qpn;
    reg  [     15:0] rsp_cnt_reg;
    wire             w1_stall;

    assign s_wr_rsp_ready = !w1_valid_reg || !w1_stall;

    wire rsp_take = s_wr_rsp_valid && s_wr_rsp_ready;

    omr_ram_1r1w #(
        .WIDTH(QPN_W),
        .DEPTH(TAGS)
    ) u_tag_ram (
        .clk    (clk),
        .wr_en  (s_tag_wr_en),
        .wr_addr(s_tag),
        .wr_data(s_tag_qpn),
        .rd_en  (rsp_take),
        .rd_addr(s_wr_rsp_tag),
        .rd_data(w1_qpn)
    );

    // Scatter-error table
    reg  [ERR_ENTRIES-1:0] ev_reg;  // entry valid
    reg  [ERR_ENTRIES-1:0] ep_reg;  // internal entry not yet taken by the intake
    reg  [      QPN_W-1:0] eq_reg                                                [0:ERR_ENTRIES-1];
    wire [ERR_ENTRIES-1:0] w1_hit;
    wire [ERR_ENTRIES-1:0] rc_hit;
    wire [ERR_ENTRIES-1:0] clr_hit;
    wire [      QPN_W-1:0] rc_qpn;
    wire                   rc_clear_take;

    genvar ge;
    generate
        for (ge = 0; ge < ERR_ENTRIES; ge = ge + 1) begin : g_ent
            assign w1_hit[ge]  = ev_reg[ge] && (eq_reg[ge] == w1_qpn);
            assign rc_hit[ge]  = ev_reg[ge] && (eq_reg[ge] == rc_qpn);
            assign clr_hit[ge] = rc_hit[ge] && !ep_reg[ge];
        end
    endgenerate

    wire                   any_free;
    wire [         EW-1:0] free_idx;
    wire [ERR_ENTRIES-1:0] free_onehot;
    wire                   any_pend;
    wire [         EW-1:0] pend_idx;
    wire [ERR_ENTRIES-1:0] pend_onehot;

    omr_prio_enc #(
        .N        (ERR_ENTRIES),
        .MSB_FIRST(0)
    ) u_free_enc (
        .in        (~ev_reg),
        .out_valid (any_free),
        .out_idx   (free_idx),
        .out_onehot(free_onehot)
    );

    omr_prio_enc #(
        .N        (ERR_ENTRIES),
        .MSB_FIRST(0)
    ) u_pend_enc (
        .in        (ep_reg),
        .out_valid (any_pend),
        .out_idx   (pend_idx),
        .out_onehot(pend_onehot)
    );

    // qperr register: a new table entry first, then a fetch error
    reg              qe_valid_reg;
    reg  [QPN_W-1:0] qe_qpn_reg;
    wire             qe_free = !qe_valid_reg || m_qperr_ready;
    wire             w1_new = w1_valid_reg && w1_err_reg && !(|w1_hit);

    assign w1_stall = w1_new && (!any_free || !qe_free);

    wire w1_done = w1_valid_reg && !w1_stall;
    wire w1_alloc = w1_done && w1_new;

    assign s_fqerr_ready = qe_free && !w1_alloc;

    always @(posedge clk) begin
        if (rst) begin
            w1_valid_reg <= 1'b0;
            rsp_cnt_reg  <= 16'd0;
            qe_valid_reg <= 1'b0;
        end else begin
            if (s_wr_rsp_ready) begin
                w1_valid_reg <= s_wr_rsp_valid;
            end
            if (w1_done) begin
                rsp_cnt_reg <= rsp_cnt_reg + 1'b1;
            end
            if (qe_free) begin
                qe_valid_reg <= w1_alloc || s_fqerr_valid;
            end
        end
    end

    always @(posedge clk) begin
        if (rsp_take) begin
            w1_err_reg <= s_wr_rsp_err;
        end
        if (qe_free) begin
            qe_qpn_reg <= w1_alloc ? w1_qpn : s_fqerr_qpn;
        end
    end

    // A record with the clear bit removes the table entry of its QP; an entry whose internal
    // entry is still to be sent is never cleared (its record comes after that entry)
    integer k;
    integer kq;

    always @(posedge clk) begin
        if (rst) begin
            ev_reg <= {ERR_ENTRIES{1'b0}};
            ep_reg <= {ERR_ENTRIES{1'b0}};
        end else begin
            for (k = 0; k < ERR_ENTRIES; k = k + 1) begin
                if (rc_clear_take && clr_hit[k]) begin
                    ev_reg[k] <= 1'b0;
                end
                if (m_serr_ready && any_pend && pend_onehot[k]) begin
                    ep_reg[k] <= 1'b0;
                end
                if (w1_alloc && free_onehot[k]) begin
                    ev_reg[k] <= 1'b1;
                    ep_reg[k] <= 1'b1;
                end
            end
        end
    end

    always @(posedge clk) begin
        for (kq = 0; kq < ERR_ENTRIES; kq = kq + 1) begin
            if (w1_alloc && free_onehot[kq]) begin
                eq_reg[kq] <= w1_qpn;
            end
        end
    end

    assign m_serr_valid   = any_pend;
    assign m_serr_qpn     = eq_reg[pend_idx];

    assign m_qperr_valid  = qe_valid_reg;
    assign m_qperr_qpn    = qe_qpn_reg;
    assign m_qperr_status = `OMR_CQS_LOC_DMA_ERR;

    reg err_evt_reg;

    always @(posedge clk) begin
        if (rst) begin
            err_evt_reg <= 1'b0;
        end else begin
            err_evt_reg <= w1_done && w1_err_reg;
        end
    end

    assign evt_wr_err = err_evt_reg;

    // ---------------------------------------------------------------------------------------------
    // Receive CQE records and wait sequences
    // ---------------------------------------------------------------------------------------------
    wire            rc_valid;
    wire [RC_W-1:0] rc;
    wire            rc_pop;
    wire            seq_valid;
    wire [    15:0] seq;
    wire            seq_pop;
    wire [     2:0] unused_rc_level;
    wire [     3:0] unused_seq_level;

    omr_fifo_sync #(
        .WIDTH(RC_W),
        .DEPTH(4)
    ) u_rc_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_rc_valid),
        .s_ready(s_rc_ready),
        .s_data (s_rc_data),
        .m_valid(rc_valid),
        .m_ready(rc_pop),
        .m_data (rc),
        .level  (unused_rc_level)
    );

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

    wire        rc_emit = rc[`OMR_RC_EMIT_LSB];
    wire        rc_clear = rc[`OMR_RC_CLEAR_LSB];
    wire [15:0] seq_gap = rsp_cnt_reg - seq;
    // Responses reached the wait sequence: rsp_cnt - seq in 0 .. 2^15 - 1 (modulo 2^16)
    wire        seq_done = seq_valid && !seq_gap[15];

    reg         o_valid_reg;
    wire        o_free = !o_valid_reg || m_rcqe_ready;

    assign rc_qpn        = rc[`OMR_RC_QPN_LSB+:QPN_W];
    assign rc_pop        = rc_valid && (rc_emit ? (seq_done && o_free) : 1'b1);
    assign seq_pop       = rc_pop && rc_emit;
    assign rc_clear_take = rc_pop && rc_clear;
    assign m_ct_rd_en    = rc_pop && rc_emit;
    assign m_ct_slot     = rc[`OMR_RC_SLOT_LSB+:RSW];

    reg  [RC_W-1:0] o_rc_reg;
    reg  [    15:0] o_seq_reg;
    reg  [     7:0] o_status_reg;
    wire [     7:0] rc_status = rc[`OMR_RC_STATUS_LSB+:8];

    always @(posedge clk) begin
        if (rst) begin
            o_valid_reg <= 1'b0;
        end else if (o_free) begin
            o_valid_reg <= rc_pop && rc_emit;
        end
    end

    always @(posedge clk) begin
        if (rc_pop && rc_emit) begin
            o_rc_reg <= rc;
            o_seq_reg <= seq;
            o_status_reg <= ((rc_status == `OMR_CQS_SUCCESS) && (|rc_hit)) ?
                            `OMR_CQS_LOC_DMA_ERR : rc_status;
        end
    end

    assign m_rcqe_valid    = o_valid_reg;
    assign m_rcqe_cqn      = o_rc_reg[`OMR_RC_CQN_LSB+:16];
    assign m_rcqe_qpn      = o_rc_reg[`OMR_RC_QPN_LSB+:QPN_W];
    assign m_rcqe_wr_id    = s_ct_wr_id;
    assign m_rcqe_byte_len = o_rc_reg[`OMR_RC_BYTE_LEN_LSB+:32];
    assign m_rcqe_imm      = o_rc_reg[`OMR_RC_IMM_LSB+:32];
    assign m_rcqe_op       = o_rc_reg[`OMR_RC_OP_LSB+:8];
    assign m_rcqe_status   = o_status_reg;
    assign m_rcqe_flags    = o_rc_reg[`OMR_RC_FLAGS_LSB+:8];
    assign m_rcqe_wqe_idx  = s_ct_wqe_idx;
    assign m_rcqe_wait_seq = o_seq_reg;

    assign m_free_valid    = o_valid_reg && m_rcqe_ready && o_rc_reg[`OMR_RC_FREE_LSB];
    assign m_free_slot     = o_rc_reg[`OMR_RC_SLOT_LSB+:RSW];

    // The kind bits and the slot field's unused high bits are not needed at the output
    wire unused_rc = &{1'b0, o_rc_reg, free_idx, seq_gap[14:0]};

endmodule

`default_nettype wire
