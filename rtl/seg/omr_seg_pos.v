// omr_seg_pos: per-slot position table of the segmenter (datapath registers, no reset). Holds
// each turn's requester position (next PSN, SSN, sq_next, message offset, SGE index and offset),
// rate-limiter tokens, packets since the last ack request, packets in the turn, PSNs and SQ
// segments outstanding, and the turn-done reason. Written from the context response (C1), by
// the WQE loader's done (SGE index and offset, retry / stop reason), by the rate refill (tokens)
// and by the packet engine's save at the end of each service; read at the slots the units select.
// A slot is in one phase at a time, so the writers of one cycle meet on one slot only in the
// orders written below (the engine's save wins over the loader and refill, C1 over the rest).
// Latency: writes take effect the next cycle; reads are combinational.
`default_nettype none

`include "omr_defs.vh"

module omr_seg_pos #(
    parameter SLOTS  = 16,  // segmenter slots, power of two, 2..32
    parameter SLOT_W = 4    // log2(SLOTS)
) (
    input  wire                          clk,
    // Turn start (C1)
    input  wire                          c1_valid,
    input  wire [            SLOT_W-1:0] c1_slot,
    input  wire [        `OMR_PSN_W-1:0] c1_npsn,
    input  wire [    `OMR_SEG_IDX_W-1:0] c1_sq_next,
    input  wire [        `OMR_MSN_W-1:0] c1_ssn,
    input  wire [    `OMR_MSG_LEN_W-1:0] c1_msg_off,
    input  wire [                   4:0] c1_sge_idx,
    input  wire [                   7:0] c1_ackcnt,
    input  wire [        `OMR_PSN_W-1:0] c1_inflight,
    input  wire [    `OMR_SEG_IDX_W-1:0] c1_segs_out,
    input  wire [`OMR_TURN_REASON_W-1:0] c1_reason,
    // WQE loader done
    input  wire                          ld_done,
    input  wire [            SLOT_W-1:0] ld_slot,
    input  wire [                  31:0] ld_sge_off,
    input  wire [                   4:0] ld_sge_idx,
    input  wire                          ld_fail,
    input  wire                          ld_retry,
    // Rate refill
    input  wire                          rf_valid,
    input  wire [            SLOT_W-1:0] rf_slot,
    input  wire [                  31:0] rf_tokens,
    // Engine save
    input  wire                          save_valid,
    input  wire [            SLOT_W-1:0] save_slot,
    input  wire                          save_msg_done,
    input  wire                          save_rd_fence,
    input  wire [`OMR_TURN_REASON_W-1:0] save_reason,
    input  wire [        `OMR_PSN_W-1:0] save_npsn,
    input  wire [        `OMR_MSN_W-1:0] save_ssn,
    input  wire [    `OMR_SEG_IDX_W-1:0] save_sq_next,
    input  wire [    `OMR_MSG_LEN_W-1:0] save_msg_off,
    input  wire [                   4:0] save_sge_idx,
    input  wire [                  31:0] save_sge_off,
    input  wire [                  31:0] save_tokens,
    input  wire [                   7:0] save_ackcnt,
    input  wire [                   8:0] save_pkts,
    input  wire [        `OMR_PSN_W-1:0] save_inflight,
    input  wire [    `OMR_SEG_IDX_W-1:0] save_segs_out,
    // View of the engine's slot
    input  wire [            SLOT_W-1:0] es_slot,
    output wire [        `OMR_PSN_W-1:0] es_npsn,
    output wire [        `OMR_MSN_W-1:0] es_ssn,
    output wire [    `OMR_SEG_IDX_W-1:0] es_sq_next,
    output wire [    `OMR_MSG_LEN_W-1:0] es_msg_off,
    output wire [                   4:0] es_sge_idx,
    output wire [                  31:0] es_sge_off,
    output wire [                  31:0] es_tokens,
    output wire [                   7:0] es_ackcnt,
    output wire [                   8:0] es_pkts,
    output wire [        `OMR_PSN_W-1:0] es_inflight,
    // Write-back words 6-8 of the retiring slot (token time from the context port)
    input  wire [            SLOT_W-1:0] ret_slot,
    input  wire [                  15:0] ret_tok_time,
    input  wire [ `OMR_REPLAY_SEQ_W-1:0] ret_seen,
    output wire [                 191:0] ret_words,
    output wire                          ret_has_pkts,
    // Views for the WQE request, the WQE loader and turn done
    input  wire [            SLOT_W-1:0] wq_slot,
    output wire [    `OMR_SEG_IDX_W-1:0] wq_sq_next,
    input  wire [            SLOT_W-1:0] ldv_slot,
    output wire [    `OMR_MSG_LEN_W-1:0] ldv_msg_off,
    output wire [    `OMR_SEG_IDX_W-1:0] ldv_sq_next,
    output wire [    `OMR_SEG_IDX_W-1:0] ldv_segs_out,
    input  wire [            SLOT_W-1:0] tn_slot,
    output wire [    `OMR_SEG_IDX_W-1:0] tn_sq_next,
    output wire [                   8:0] tn_pkts,
    output wire [`OMR_TURN_REASON_W-1:0] tn_reason
);

    localparam PSN_W = `OMR_PSN_W;
    localparam SQ_W = `OMR_SEG_IDX_W;
    localparam RSN_W = `OMR_TURN_REASON_W;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (SLOTS != (1 << SLOT_W) || SLOTS < 2 || SLOTS > 32) begin : g_bad_slots
            omr_param_error_seg_pos_slots u_error ();
        end
    endgenerate

    reg [PSN_W-1:0] p_npsn    [0:SLOTS-1];
    reg [     23:0] p_ssn     [0:SLOTS-1];
    reg [ SQ_W-1:0] p_sq_next [0:SLOTS-1];
    reg [     31:0] p_msg_off [0:SLOTS-1];
    reg [      4:0] p_sge_idx [0:SLOTS-1];
    reg [     31:0] p_sge_off [0:SLOTS-1];
    reg [     31:0] p_tokens  [0:SLOTS-1];
    reg [      7:0] p_ackcnt  [0:SLOTS-1];
    reg [      8:0] p_pkts    [0:SLOTS-1];
    reg [PSN_W-1:0] p_inflight[0:SLOTS-1];  // next PSN - oldest unacknowledged PSN
    reg [ SQ_W-1:0] p_segs_out[0:SLOTS-1];  // sq_next - sq_done
    reg [RSN_W-1:0] p_reason  [0:SLOTS-1];
    // Read fence: cleared at C1 (a turn that goes on passed the fence check: the Read is
    // released, or a Go-Back-N rewind sends it again; a one-packet selective-repeat replay is
    // never taken with the fence set); set when a Read's request is sent
    reg             p_fence   [0:SLOTS-1];

    always @(posedge clk) begin
        if (c1_valid) begin
            p_fence[c1_slot] <= 1'b0;
        end
        if (save_valid && save_rd_fence) begin
            p_fence[save_slot] <= 1'b1;
        end
    end

    always @(posedge clk) begin
        if (c1_valid) begin
            p_npsn[c1_slot]     <= c1_npsn;
            p_ssn[c1_slot]      <= c1_ssn;
            p_sq_next[c1_slot]  <= c1_sq_next;
            p_msg_off[c1_slot]  <= c1_msg_off;
            p_ackcnt[c1_slot]   <= c1_ackcnt;
            p_pkts[c1_slot]     <= 9'd0;
            p_inflight[c1_slot] <= c1_inflight;
            p_segs_out[c1_slot] <= c1_segs_out;
        end
        if (save_valid) begin
            p_npsn[save_slot]     <= save_npsn;
            p_ssn[save_slot]      <= save_ssn;
            p_sq_next[save_slot]  <= save_sq_next;
            p_msg_off[save_slot]  <= save_msg_off;
            p_ackcnt[save_slot]   <= save_ackcnt;
            p_pkts[save_slot]     <= save_pkts;
            p_inflight[save_slot] <= save_inflight;
            if (save_msg_done) begin
                p_segs_out[save_slot] <= save_segs_out;
            end
        end
    end

    // SGE index and offset: loader done (found from msg_off), or the engine's save; tokens:
    // refill, or the engine's save
    always @(posedge clk) begin
        if (ld_done) begin
            p_sge_off[ld_slot] <= ld_sge_off;
            p_sge_idx[ld_slot] <= ld_sge_idx;
        end
        if (rf_valid) begin
            p_tokens[rf_slot] <= rf_tokens;
        end
        if (save_valid) begin
            p_sge_idx[save_slot] <= save_sge_idx;
            p_sge_off[save_slot] <= save_sge_off;
            p_tokens[save_slot]  <= save_tokens;
        end
        if (c1_valid) begin
            p_sge_idx[c1_slot] <= c1_sge_idx;
        end
    end

    // Turn-done reason: the engine's save, the loader's failure, or C1 (last write wins)
    always @(posedge clk) begin
        if (save_valid) begin
            p_reason[save_slot] <= save_reason;
        end
        if (ld_done && ld_fail) begin
            p_reason[ld_slot] <= ld_retry ? `OMR_TURN_RETRY : `OMR_TURN_STOPPED;
        end
        if (c1_valid) begin
            p_reason[c1_slot] <= c1_reason;
        end
    end

    assign es_npsn     = p_npsn[es_slot];
    assign es_ssn      = p_ssn[es_slot];
    assign es_sq_next  = p_sq_next[es_slot];
    assign es_msg_off  = p_msg_off[es_slot];
    assign es_sge_idx  = p_sge_idx[es_slot];
    assign es_sge_off  = p_sge_off[es_slot];
    assign es_tokens   = p_tokens[es_slot];
    assign es_ackcnt   = p_ackcnt[es_slot];
    assign es_pkts     = p_pkts[es_slot];
    assign es_inflight = p_inflight[es_slot];

    // Context words 6 (next PSN, sq_next, SSN), 7 (message position), 8 (rate state, replay_seen
    // in bits 49:48, packets since the last ack request in bits 63:56)
    wire [63:0] word6 = {p_ssn[ret_slot], p_sq_next[ret_slot], p_npsn[ret_slot]};
    wire [63:0] word7 = {p_sge_off[ret_slot][23:0], 3'd0, p_sge_idx[ret_slot], p_msg_off[ret_slot]};
    wire [63:0] word8 = {
        p_ackcnt[ret_slot], 5'd0, p_fence[ret_slot], ret_seen, ret_tok_time, p_tokens[ret_slot]
    };

    assign ret_words    = {word8, word7, word6};
    assign ret_has_pkts = (p_pkts[ret_slot] != 9'd0);
    assign wq_sq_next   = p_sq_next[wq_slot];
    assign ldv_msg_off  = p_msg_off[ldv_slot];
    assign ldv_sq_next  = p_sq_next[ldv_slot];
    assign ldv_segs_out = p_segs_out[ldv_slot];
    assign tn_sq_next   = p_sq_next[tn_slot];
    assign tn_pkts      = p_pkts[tn_slot];
    assign tn_reason    = p_reason[tn_slot];

endmodule

`default_nettype wire
