// omr_ack_handler: requester ACK handling. Keeps every QP's outstanding WQE records (sent
// stream) in order in omr_multi_queue (one queue per QP) and processes ACK/NAK headers (rxrsp):
// an ACK with PSN p (a NAK or RNR NAK: p - 1) releases each outstanding WQE whose last PSN is at
// or before it, asks for a send CQE for each signaled one (scqe), writes una_psn and sq_done
// (context word 9) and the NAK count (word 15) through its context client, then sends a wake.
// Jobs: NJOBS slots; an ACK/NAK for a QP with a job merges into it (the boundary moves to the
// later PSN, a NAK is counted), else it takes a free slot; the input holds only when no slot is
// free (or the QP's job holds 255 responses). Stages, one job each per cycle: input register,
// job table (match, merge, allocate), context request (write-backs first), context response,
// release issue (multi-queue head look-up or pop, oldest job first), release result (covered:
// CQE request, sq_done), QP-state drop report. A job's slot is freed when its write-back enters
// the request register; a later job of the QP reads the context after that write. Latency: ACK
// accepted to send CQE valid L + 7 cycles (L: context latency), to wake valid L + 13.
// Wakes: one per write-back of word 9, pushed when the context cache accepts it, in a FIFO that
// merges a wake for the QP at its tail and never drops one. una_psn never passes the later of
// the context's next_psn and the end of the last released WQE. NAKs are counted (no
// retransmission yet). A response for a QP not in ready-to-send is dropped and reported on
// m_qps_drop_* (one per response, with evt[3]); Read response headers are dropped and counted.
// evt[7:0]: 0 ACK, 1 NAK, 2 RNR NAK, 3 QP-state drop, 4 WQE released, 5 send CQE requested,
// 6 header other than ACK/NAK dropped, 7 cycle with an ACK held at the input.
`default_nettype none
`include "omr_defs.vh"

module omr_ack_handler #(
    parameter CONFIG     = `OMR_CFG_ENCLOSURE_100G,
    // Number of QPs (a power of two, 2 to 16,384) and log2 of it
    parameter NUM_QP     = `OMR_CFG_SEL(CONFIG, 16384, 64),
    parameter QPN_W      = `OMR_CFG_SEL(CONFIG, 14, 6),
    // Outstanding WQE records shared by all QPs (at least 2 * NJOBS)
    parameter NUM_CELLS  = `OMR_CFG_SEL(CONFIG, 1024, 128),
    // Job slots (a power of two, 2 to 64)
    parameter NJOBS      = 8,
    // Wake FIFO entries (1 to 16)
    parameter WAKE_DEPTH = 4
) (
    // Clock and reset
    input  wire                       clk,
    input  wire                       rst,
    // Sent WQEs (segmenter)
    input  wire                       s_sent_valid,
    output wire                       s_sent_ready,
    input  wire [          QPN_W-1:0] s_sent_qpn,
    input  wire [     `OMR_PSN_W-1:0] s_sent_last_psn,
    input  wire [ `OMR_SEG_IDX_W-1:0] s_sent_wqe_idx,
    input  wire [                2:0] s_sent_nseg,
    input  wire [    `OMR_WRID_W-1:0] s_sent_wr_id,
    input  wire [  `OMR_OPCODE_W-1:0] s_sent_opcode,
    input  wire                       s_sent_signaled,
    input  wire [ `OMR_MSG_LEN_W-1:0] s_sent_byte_len,
    // Received responses (RX parser): header and payload
    input  wire                       s_rxrsp_hdr_valid,
    output wire                       s_rxrsp_hdr_ready,
    input  wire [          QPN_W-1:0] s_rxrsp_hdr_qpn,
    input  wire [  `OMR_OPCODE_W-1:0] s_rxrsp_hdr_opcode,
    input  wire [     `OMR_PSN_W-1:0] s_rxrsp_hdr_psn,
    input  wire [    `OMR_SYND_W-1:0] s_rxrsp_hdr_synd,
    input  wire                       s_rxrsp_data_valid,
    output wire                       s_rxrsp_data_ready,
    input  wire                       s_rxrsp_data_last,
    // Context cache client port
    output wire                       m_ctx_req_valid,
    input  wire                       m_ctx_req_ready,
    output wire [          QPN_W-1:0] m_ctx_req_qpn,
    output wire                       m_ctx_req_write,
    output wire [ `OMR_CTX_WORDS-1:0] m_ctx_req_wmask,
    output wire [     `OMR_CTX_W-1:0] m_ctx_req_wdata,
    output wire [ `OMR_CTX_TAG_W-1:0] m_ctx_req_tag,
    input  wire                       s_ctx_rsp_valid,
    output wire                       s_ctx_rsp_ready,
    input  wire [ `OMR_CTX_TAG_W-1:0] s_ctx_rsp_tag,
    input  wire [     `OMR_CTX_W-1:0] s_ctx_rsp_data,
    // Send CQE requests to the completion unit
    output wire                       m_scqe_valid,
    input  wire                       m_scqe_ready,
    output wire [     `OMR_CQN_W-1:0] m_scqe_cqn,
    output wire [          QPN_W-1:0] m_scqe_qpn,
    output wire [    `OMR_WRID_W-1:0] m_scqe_wr_id,
    output wire [ `OMR_MSG_LEN_W-1:0] m_scqe_byte_len,
    output wire [     `OMR_IMM_W-1:0] m_scqe_imm,
    output wire [                7:0] m_scqe_op,
    output wire [     `OMR_CQS_W-1:0] m_scqe_status,
    output wire [                7:0] m_scqe_flags,
    output wire [ `OMR_SEG_IDX_W-1:0] m_scqe_wqe_idx,
    output wire [               15:0] m_scqe_wait_seq,
    // Wake to the scheduler: the QP's una_psn or sq_done moved
    output wire                       m_wake_valid,
    input  wire                       m_wake_ready,
    output wire [          QPN_W-1:0] m_wake_qpn,
    // QP-state drop report (to the RX parser's drop record)
    output wire                       m_qps_drop_valid,
    output wire [          QPN_W-1:0] m_qps_drop_qpn,
    // Initialization done (multi-queue init walk), events
    output wire                       init_done,
    output wire [`OMR_EVT_UNIT_W-1:0] evt
);

    localparam PSN_W = `OMR_PSN_W;
    localparam SLOT_W = $clog2(NJOBS);
    localparam QID_W = QPN_W + 1;  // look-up bit and queue number of a multi-queue request
    // Outstanding WQE record
    localparam W_END = 0;  // last PSN + 1, 24
    localparam W_IDX = 24;  // WQE SQ index, 16
    localparam W_NSEG = 40;  // segments, 3
    localparam W_WRID = 43;  // 64
    localparam W_OP = 107;  // WQE opcode, 8
    localparam W_SIG = 115;  // signaled
    localparam W_LEN = 116;  // byte length, 32
    localparam REC_W = 148;
    // Job phases
    localparam PH_W = 3;
    localparam [PH_W-1:0] PH_FREE = 3'd0;
    localparam [PH_W-1:0] PH_ALLOC = 3'd1;  // context read to issue
    localparam [PH_W-1:0] PH_CTX = 3'd2;  // context read issued, response awaited
    localparam [PH_W-1:0] PH_PEEK = 3'd3;  // head look-up to issue
    localparam [PH_W-1:0] PH_POP = 3'd4;  // covered head to remove
    localparam [PH_W-1:0] PH_WAIT = 3'd5;  // head look-up in flight
    localparam [PH_W-1:0] PH_FIN = 3'd6;  // write-back to issue (or nothing to write)
    localparam [PH_W-1:0] PH_DROP = 3'd7;  // QP not in ready-to-send: drops to report
    // Response kinds
    localparam [1:0] K_ACK = 2'd0;
    localparam [1:0] K_NAK = 2'd1;
    localparam [1:0] K_RNR = 2'd2;
    // Responses merged into one job (QP-state drops to report, NAKs to count)
    localparam CNT_W = 8;
    localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
    localparam [CNT_W-1:0] CNT_ONE = 1;
    // Send CQE output queue; a credit per head look-up in flight keeps the result stage stall-free
    localparam CQE_DEPTH = 4;
    localparam CREDIT_W = $clog2(CQE_DEPTH + 1);
    localparam [CREDIT_W-1:0] CREDIT_INIT = CQE_DEPTH;
    localparam SCQE_W = `OMR_CQN_W + QPN_W + REC_W - PSN_W;
    localparam WAKE_LVL_W = $clog2(WAKE_DEPTH + 1);
    localparam [WAKE_LVL_W-1:0] WAKE_FULL = WAKE_DEPTH;
    localparam [WAKE_LVL_W-1:0] WAKE_ONE = 1;
    // Context fields, relative to their 64-bit word; word 9 bits other than una_psn and sq_done
    localparam UNA_OFF = `OMR_CTX_UNA_PSN_LSB - 64 * `OMR_CTXW_ACK;
    localparam SQ_DONE_OFF = `OMR_CTX_SQ_DONE_LSB - 64 * `OMR_CTXW_ACK;
    localparam NAK_OFF = `OMR_CTX_NAK_COUNT_LSB - 64 * `OMR_CTXW_COUNTS;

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
        if ((NJOBS < 2) || (NJOBS > 64) || (NJOBS != (1 << SLOT_W))) begin : g_bad_jobs
            omr_param_error_ack_handler_njobs u_error ();
        end
        if (NUM_CELLS < 2 * NJOBS) begin : g_bad_cells
            omr_param_error_ack_handler_num_cells u_error ();
        end
        if ((WAKE_DEPTH < 1) || (WAKE_DEPTH > 16)) begin : g_bad_wake
            omr_param_error_ack_handler_wake_depth u_error ();
        end
    endgenerate

    // PSN a is at or before PSN b: (b - a) mod 2^24 below 2^23
    function at_or_before;
        input [PSN_W-1:0] a;
        input [PSN_W-1:0] b;
        reg [PSN_W-1:0] diff;
        begin
            diff         = b - a;
            at_or_before = !diff[PSN_W-1];
        end
    endfunction

    // ---------------------------------------------------------------------------------------------
    // Job table registers. ub: boundary + 1 (first PSN the job does not acknowledge); lim: the
    // latest PSN una_psn may take (context next_psn, or the end of the last released WQE)
    // ---------------------------------------------------------------------------------------------
    reg [NJOBS*PH_W-1:0] ph_reg;
    reg [NJOBS*PH_W-1:0] ph_next;
    reg [NJOBS*QPN_W-1:0] qpn_reg;
    reg [NJOBS*PSN_W-1:0] ub_reg;
    reg [NJOBS*CNT_W-1:0] nrsp_reg;  // responses in the job
    reg [NJOBS*CNT_W-1:0] nnak_reg;  // NAKs and RNR NAKs in the job
    reg [NJOBS*PSN_W-1:0] una_reg;  // una_psn read from the context
    reg [NJOBS*PSN_W-1:0] lim_reg;
    reg [NJOBS*16-1:0] sqd_reg;  // sq_done, advanced by each release
    reg [NJOBS-1:0] rel_reg;  // the job released a WQE
    reg [NJOBS*64-1:0] w9_reg;  // context word 9 as read
    reg [NJOBS*64-1:0] w15_reg;  // context word 15 as read
    reg [NJOBS*16-1:0] scq_reg;

    wire [NJOBS-1:0] is_free;
    wire [NJOBS-1:0] is_alloc;
    wire [NJOBS-1:0] is_fin;
    wire [NJOBS-1:0] is_drop;
    wire [NJOBS-1:0] mergeable;

    // ---------------------------------------------------------------------------------------------
    // Input register: ACK/NAK headers classified; others dropped and counted at once
    // ---------------------------------------------------------------------------------------------
    wire [2:0] synd_kind = s_rxrsp_hdr_synd[7:5];
    wire       hdr_is_ack = (s_rxrsp_hdr_opcode == `OMR_OP_ACK) &&
        ((synd_kind == `OMR_SYND_KIND_ACK) || (synd_kind == `OMR_SYND_KIND_NAK) ||
         (synd_kind == `OMR_SYND_KIND_RNR));
    wire [1:0] hdr_kind = (synd_kind == `OMR_SYND_KIND_ACK) ? K_ACK :
        ((synd_kind == `OMR_SYND_KIND_RNR) ? K_RNR : K_NAK);
    // An ACK acknowledges its PSN, a NAK the PSNs before it
    wire [PSN_W-1:0] hdr_ub = (hdr_kind == K_ACK) ? s_rxrsp_hdr_psn + 1'b1 : s_rxrsp_hdr_psn;
    wire in_s_ready;
    wire in_valid;
    wire in_ready;
    wire [QPN_W-1:0] in_qpn;
    wire [1:0] in_kind;
    wire [PSN_W-1:0] in_ub;

    omr_skid_buffer #(
        .WIDTH(QPN_W + 2 + PSN_W)
    ) u_in_reg (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_rxrsp_hdr_valid && hdr_is_ack),
        .s_ready(in_s_ready),
        .s_data ({s_rxrsp_hdr_qpn, hdr_kind, hdr_ub}),
        .m_valid(in_valid),
        .m_ready(in_ready),
        .m_data ({in_qpn, in_kind, in_ub})
    );

    assign s_rxrsp_hdr_ready  = hdr_is_ack ? in_s_ready : 1'b1;
    assign s_rxrsp_data_ready = 1'b1;

    // ---------------------------------------------------------------------------------------------
    // Job table stage: match the QP's accepting job (at most one), merge or allocate
    // ---------------------------------------------------------------------------------------------
    wire [ NJOBS-1:0] match;
    wire [ NJOBS-1:0] later;  // the input's boundary is after the job's
    wire              free_any;
    wire [SLOT_W-1:0] free_idx;
    wire [ NJOBS-1:0] free_onehot;
    wire [ NJOBS-1:0] full;  // the job holds CNT_MAX responses

    genvar j;
    generate
        for (j = 0; j < NJOBS; j = j + 1) begin : g_flags
            wire [ PH_W-1:0] ph = ph_reg[PH_W*j+:PH_W];
            wire [PSN_W-1:0] ub_diff = in_ub - ub_reg[PSN_W*j+:PSN_W];
            assign is_free[j]   = (ph == PH_FREE);
            assign is_alloc[j]  = (ph == PH_ALLOC);
            assign is_fin[j]    = (ph == PH_FIN);
            assign is_drop[j]   = (ph == PH_DROP);
            assign mergeable[j] = !is_free[j] && !is_drop[j];
            assign match[j]     = mergeable[j] && (qpn_reg[QPN_W*j+:QPN_W] == in_qpn);
            assign later[j]     = (ub_diff != {PSN_W{1'b0}}) && !ub_diff[PSN_W-1];
            assign full[j]      = (nrsp_reg[CNT_W*j+:CNT_W] == CNT_MAX);
        end
    endgenerate

    omr_prio_enc #(
        .N(NJOBS)
    ) u_free_enc (
        .in        (is_free),
        .out_valid (free_any),
        .out_idx   (free_idx),
        .out_onehot(free_onehot)
    );

    // match has at most one bit set (checked), so it serves as the one-hot merge select
    wire             match_any = |match;
    wire             in_merge = in_valid && match_any && !(|(match & full));
    wire             in_alloc = in_valid && !match_any && free_any;
    wire             in_nak = (in_kind != K_ACK);
    // Per job: merged into in this cycle, and its boundary moved (a decision taken this cycle
    // on the old boundary must be taken again)
    wire [NJOBS-1:0] merge_oh = in_merge ? match : {NJOBS{1'b0}};
    wire [NJOBS-1:0] moved = merge_oh & later;
    assign in_ready = in_merge || in_alloc;

    // ---------------------------------------------------------------------------------------------
    // Context request register: write-backs first, then reads of new jobs. A job being merged
    // into in this cycle is not picked for its write-back (its fields change at this edge).
    // ---------------------------------------------------------------------------------------------
    wire              fin_any;
    wire [SLOT_W-1:0] fin_idx;
    wire [ NJOBS-1:0] fin_onehot;
    wire              rd_any;
    wire [SLOT_W-1:0] rd_idx;
    wire [ NJOBS-1:0] rd_onehot;

    omr_prio_enc #(
        .N(NJOBS)
    ) u_fin_enc (
        .in        (is_fin & ~merge_oh),
        .out_valid (fin_any),
        .out_idx   (fin_idx),
        .out_onehot(fin_onehot)
    );

    omr_prio_enc #(
        .N(NJOBS)
    ) u_rd_enc (
        .in        (is_alloc),
        .out_valid (rd_any),
        .out_idx   (rd_idx),
        .out_onehot(rd_onehot)
    );

    reg creq_valid_reg;
    reg creq_write_reg;
    reg creq_wake_reg;  // the write-back, once accepted, sends a wake
    reg [QPN_W-1:0] creq_qpn_reg;
    reg [15:0] creq_wmask_reg;
    reg [63:0] creq_w9_reg;
    reg [63:0] creq_w15_reg;
    reg [SLOT_W-1:0] creq_slot_reg;
    wire [WAKE_LVL_W-1:0] wake_level;

    wire creq_take = creq_valid_reg && m_ctx_req_ready;
    wire creq_free = !creq_valid_reg || m_ctx_req_ready;
    wire wb_done = creq_take && creq_write_reg;

    // The picked job's write-back: una_psn moves to ub when the job acknowledged new packets
    // (boundary at or after the old una_psn), limited to lim
    wire [PSN_W-1:0] fin_ub = ub_reg[PSN_W*fin_idx+:PSN_W];
    wire [PSN_W-1:0] fin_una_old = una_reg[PSN_W*fin_idx+:PSN_W];
    wire [PSN_W-1:0] fin_lim = lim_reg[PSN_W*fin_idx+:PSN_W];
    wire [PSN_W-1:0] fin_prog_diff = fin_ub + ~fin_una_old;  // boundary - una_psn
    wire [PSN_W-1:0] fin_lim_diff = fin_lim - fin_ub;
    wire fin_prog = !fin_prog_diff[PSN_W-1];
    wire [PSN_W-1:0] fin_una = !fin_prog ? fin_una_old : (fin_lim_diff[PSN_W-1] ? fin_lim : fin_ub);
    wire fin_rel = rel_reg[fin_idx];
    wire [CNT_W-1:0] fin_nnak = nnak_reg[CNT_W*fin_idx+:CNT_W];
    wire fin_w9 = fin_prog || fin_rel;
    wire fin_w15 = (fin_nnak != {CNT_W{1'b0}});
    wire [63:0] fin_w9_old = w9_reg[64*fin_idx+:64];
    wire [63:0] fin_w15_old = w15_reg[64*fin_idx+:64];
    reg [63:0] fin_w9_new;
    reg [63:0] fin_w15_new;

    always @* begin
        fin_w9_new                  = fin_w9_old;
        fin_w9_new[UNA_OFF+:PSN_W]  = fin_una;
        fin_w9_new[SQ_DONE_OFF+:16] = sqd_reg[16*fin_idx+:16];
    end

    always @* begin
        fin_w15_new              = fin_w15_old;
        fin_w15_new[NAK_OFF+:32] = fin_w15_old[NAK_OFF+:32] + {{(32 - CNT_W) {1'b0}}, fin_nnak};
    end

    // Room in the wake FIFO for this write-back's wake and for the one in the request register
    // (not in the FIFO's level yet, even in the cycle it is accepted)
    wire creq_wake_held = creq_valid_reg && creq_wake_reg;
    wire wake_room = ({1'b0, wake_level} + {{WAKE_LVL_W{1'b0}}, creq_wake_held}) <
        {1'b0, WAKE_FULL};
    wire fin_skip = fin_any && !fin_w9 && !fin_w15;  // nothing changed: no write, no wake
    wire fin_load = fin_any && !fin_skip && creq_free && (!fin_w9 || wake_room);
    wire rd_load = rd_any && creq_free && !fin_load;

    always @(posedge clk) begin
        if (rst) begin
            creq_valid_reg <= 1'b0;
        end else if (fin_load || rd_load) begin
            creq_valid_reg <= 1'b1;
        end else if (creq_take) begin
            creq_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (fin_load) begin
            creq_write_reg <= 1'b1;
            creq_wake_reg <= fin_w9;
            creq_qpn_reg <= qpn_reg[QPN_W*fin_idx+:QPN_W];
            creq_wmask_reg <= ({15'd0, fin_w9} << `OMR_CTXW_ACK) |
                ({15'd0, fin_w15} << `OMR_CTXW_COUNTS);
            creq_w9_reg <= fin_w9_new;
            creq_w15_reg <= fin_w15_new;
            creq_slot_reg <= fin_idx;
        end else if (rd_load) begin
            creq_write_reg <= 1'b0;
            creq_wake_reg  <= 1'b0;
            creq_qpn_reg   <= qpn_reg[QPN_W*rd_idx+:QPN_W];
            creq_wmask_reg <= 16'd0;
            creq_slot_reg  <= rd_idx;
        end
    end

    assign m_ctx_req_valid = creq_valid_reg;
    assign m_ctx_req_write = creq_write_reg;
    assign m_ctx_req_qpn = creq_qpn_reg;
    assign m_ctx_req_wmask = creq_wmask_reg;
    assign m_ctx_req_tag = {{(`OMR_CTX_TAG_W - SLOT_W) {1'b0}}, creq_slot_reg};
    assign m_ctx_req_wdata = {
        creq_w15_reg,
        {(64 * (`OMR_CTXW_COUNTS - `OMR_CTXW_ACK - 1)) {1'b0}},
        creq_w9_reg,
        {(64 * `OMR_CTXW_ACK) {1'b0}}
    };
    assign s_ctx_rsp_ready = 1'b1;

    // ---------------------------------------------------------------------------------------------
    // Context response: QP state check; releases start when the boundary is at or after una_psn
    // ---------------------------------------------------------------------------------------------
    wire [     SLOT_W-1:0] rsp_idx = s_ctx_rsp_tag[SLOT_W-1:0];
    wire [            2:0] rsp_state = s_ctx_rsp_data[`OMR_CTX_STATE_LSB+:`OMR_QPS_W];
    wire                   rsp_rts = (rsp_state == `OMR_QPS_RTS);
    wire [      PSN_W-1:0] rsp_una = s_ctx_rsp_data[`OMR_CTX_UNA_PSN_LSB+:PSN_W];
    wire [      PSN_W-1:0] rsp_prog_diff = ub_reg[PSN_W*rsp_idx+:PSN_W] + ~rsp_una;
    wire                   rsp_prog = !rsp_prog_diff[PSN_W-1];

    // ---------------------------------------------------------------------------------------------
    // Release issue: one job per cycle, oldest first; a head look-up takes a send CQE credit
    // ---------------------------------------------------------------------------------------------
    reg  [   CREDIT_W-1:0] credit_reg;
    reg  [   CREDIT_W-1:0] credit_next;
    wire                   mq_deq_ready;
    wire                   rel_grant_valid;
    wire [      NJOBS-1:0] rel_grant;
    wire [      NJOBS-1:0] rel_onehot;
    wire [     SLOT_W-1:0] rel_idx;
    wire                   pend_ready;
    wire [      NJOBS-1:0] rel_req;
    reg  [NJOBS*NJOBS-1:0] older_reg;  // bit NJOBS*a+b: job a was allocated before job b
    wire                   rel_issue = rel_grant_valid && mq_deq_ready && pend_ready;
    wire                   rel_peek = (ph_reg[PH_W*rel_idx+:PH_W] == PH_PEEK);
    wire [      QID_W-1:0] rel_qid = {rel_peek, qpn_reg[QPN_W*rel_idx+:QPN_W]};

    generate
        for (j = 0; j < NJOBS; j = j + 1) begin : g_rel_req
            wire [PH_W-1:0] ph = ph_reg[PH_W*j+:PH_W];
            assign rel_req[j] = (ph == PH_POP) || ((ph == PH_PEEK) && (credit_reg != 0));
        end
    endgenerate

    // Oldest job first: the job that started first finishes first and frees its slot for the
    // next ACK, whose context read then overlaps the releases of the others (round robin would
    // move all jobs in step and leave the context port idle while they release)
    generate
        for (j = 0; j < NJOBS; j = j + 1) begin : g_age
            wire [NJOBS-1:0] older_than_j;
            genvar k;
            for (k = 0; k < NJOBS; k = k + 1) begin : g_col
                assign older_than_j[k] = older_reg[NJOBS*k+j];
            end
            assign rel_grant[j] = rel_req[j] && !(|(rel_req & older_than_j));

            // A new job is younger than every other
            always @(posedge clk) begin
                if (rst) begin
                    older_reg[NJOBS*j+:NJOBS] <= {NJOBS{1'b0}};
                end else if (in_alloc) begin
                    if (free_idx == j) begin
                        older_reg[NJOBS*j+:NJOBS] <= {NJOBS{1'b0}};
                    end else begin
                        older_reg[NJOBS*j+:NJOBS] <= older_reg[NJOBS*j+:NJOBS] | free_onehot;
                    end
                end
            end
        end
    endgenerate

    omr_prio_enc #(
        .N(NJOBS)
    ) u_rel_enc (
        .in        (rel_grant),
        .out_valid (rel_grant_valid),
        .out_idx   (rel_idx),
        .out_onehot(rel_onehot)
    );

    // Jobs of multi-queue requests in flight, in request order (responses return in that order)
    wire                           pend_valid;
    wire [    $clog2(NJOBS+1)-1:0] pend_level;
    wire [             SLOT_W-1:0] pend_idx;
    wire                           pend_peek;
    wire                           mq_deq_valid;
    wire [              QID_W-1:0] mq_deq_qid;
    wire [              REC_W-1:0] mq_deq_data;
    wire                           mq_deq_empty;
    wire [$clog2(NUM_CELLS+1)-1:0] mq_free_count;

    omr_fifo_sync #(
        .WIDTH(SLOT_W + 1),
        .DEPTH(NJOBS)
    ) u_pend_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(rel_issue),
        .s_ready(pend_ready),
        .s_data ({rel_peek, rel_idx}),
        .m_valid(pend_valid),
        .m_ready(mq_deq_valid),
        .m_data ({pend_peek, pend_idx}),
        .level  (pend_level)
    );

    // ---------------------------------------------------------------------------------------------
    // Release result: a looked-up head is covered when its last PSN is before the job's ub; the
    // pop of a covered head follows (its response carries the same record and is not used)
    // ---------------------------------------------------------------------------------------------
    wire res_peek = mq_deq_valid && pend_peek;
    wire [PSN_W-1:0] res_end = mq_deq_data[W_END+:PSN_W];
    wire [PSN_W-1:0] res_cov_diff = ub_reg[PSN_W*pend_idx+:PSN_W] - res_end;
    wire [PSN_W-1:0] res_lim_diff = lim_reg[PSN_W*pend_idx+:PSN_W] - res_end;
    wire res_release = res_peek && !mq_deq_empty && !res_cov_diff[PSN_W-1];
    wire res_cqe = res_release && mq_deq_data[W_SIG];
    wire res_lim_up = res_lim_diff[PSN_W-1];  // the WQE ends after lim
    wire [15:0] res_sq_done = mq_deq_data[W_IDX+:16] + {13'd0, mq_deq_data[W_NSEG+:3]};

    // ---------------------------------------------------------------------------------------------
    // Sent records go straight into the QP's queue (the segmenter holds the WQE's last packet
    // until its record is accepted); the record stores last PSN + 1
    // ---------------------------------------------------------------------------------------------
    wire [REC_W-1:0] sent_rec = {
        s_sent_byte_len,
        s_sent_signaled,
        s_sent_opcode,
        s_sent_wr_id,
        s_sent_nseg,
        s_sent_wqe_idx,
        s_sent_last_psn + 1'b1
    };

    omr_multi_queue #(
        .NUM_QUEUES(NUM_QP),
        .NUM_CELLS (NUM_CELLS),
        .WIDTH     (REC_W),
        .PEEK      (1)
    ) u_wqe_queue (
        .clk        (clk),
        .rst        (rst),
        .s_enq_valid(s_sent_valid),
        .s_enq_ready(s_sent_ready),
        .s_enq_qid  (s_sent_qpn),
        .s_enq_data (sent_rec),
        .s_deq_valid(rel_issue),
        .s_deq_ready(mq_deq_ready),
        .s_deq_qid  (rel_qid),
        .m_deq_valid(mq_deq_valid),
        .m_deq_qid  (mq_deq_qid),
        .m_deq_data (mq_deq_data),
        .m_deq_empty(mq_deq_empty),
        .free_count (mq_free_count),
        .init_done  (init_done)
    );

    // ---------------------------------------------------------------------------------------------
    // QP-state drops: one report per response of a dropped job, one per cycle
    // ---------------------------------------------------------------------------------------------
    wire              drop_any;
    wire [SLOT_W-1:0] drop_idx;
    wire [ NJOBS-1:0] drop_onehot;

    omr_prio_enc #(
        .N(NJOBS)
    ) u_drop_enc (
        .in        (is_drop),
        .out_valid (drop_any),
        .out_idx   (drop_idx),
        .out_onehot(drop_onehot)
    );

    // ---------------------------------------------------------------------------------------------
    // Job table next state: each stage acts on one slot per cycle. A merge may coincide with the
    // context response, the release result or a phase wait of the same slot; every other pair of
    // stages acts on slots in different phases.
    // ---------------------------------------------------------------------------------------------
    generate
        for (j = 0; j < NJOBS; j = j + 1) begin : g_job
            wire [ PH_W-1:0] ph = ph_reg[PH_W*j+:PH_W];
            wire             alloc_j = in_alloc && (free_idx == j);
            wire             merge_j = merge_oh[j];
            wire             rd_j = rd_load && (rd_idx == j);
            wire             rsp_j = s_ctx_rsp_valid && (rsp_idx == j) && (ph == PH_CTX);
            wire             iss_j = rel_issue && (rel_idx == j);
            wire             res_j = res_peek && (pend_idx == j);
            wire             fin_j = (fin_load || fin_skip) && (fin_idx == j);
            wire             drop_j = drop_any && (drop_idx == j);
            wire [CNT_W-1:0] nrsp = nrsp_reg[CNT_W*j+:CNT_W];

            always @* begin
                ph_next[PH_W*j+:PH_W] = ph;
                if (alloc_j) begin
                    ph_next[PH_W*j+:PH_W] = PH_ALLOC;
                end else if (rd_j) begin
                    ph_next[PH_W*j+:PH_W] = PH_CTX;
                end else if (rsp_j) begin
                    if (!rsp_rts) begin
                        ph_next[PH_W*j+:PH_W] = PH_DROP;
                    end else if (rsp_prog || moved[j]) begin
                        ph_next[PH_W*j+:PH_W] = PH_PEEK;
                    end else begin
                        ph_next[PH_W*j+:PH_W] = PH_FIN;
                    end
                end else if (iss_j) begin
                    ph_next[PH_W*j+:PH_W] = (ph == PH_PEEK) ? PH_WAIT : PH_PEEK;
                end else if (res_j) begin
                    if (res_release) begin
                        ph_next[PH_W*j+:PH_W] = PH_POP;
                    end else begin
                        ph_next[PH_W*j+:PH_W] = moved[j] ? PH_PEEK : PH_FIN;
                    end
                end else if ((ph == PH_FIN) && moved[j]) begin
                    ph_next[PH_W*j+:PH_W] = PH_PEEK;
                end else if (fin_j) begin
                    ph_next[PH_W*j+:PH_W] = PH_FREE;
                end else if (drop_j && (nrsp == CNT_ONE)) begin
                    ph_next[PH_W*j+:PH_W] = PH_FREE;
                end
            end

            // Input fields: written at allocation, advanced by merges
            always @(posedge clk) begin
                if (alloc_j) begin
                    qpn_reg[QPN_W*j+:QPN_W]  <= in_qpn;
                    ub_reg[PSN_W*j+:PSN_W]   <= in_ub;
                    nrsp_reg[CNT_W*j+:CNT_W] <= CNT_ONE;
                    nnak_reg[CNT_W*j+:CNT_W] <= {{(CNT_W - 1) {1'b0}}, in_nak};
                end else begin
                    if (moved[j]) begin
                        ub_reg[PSN_W*j+:PSN_W] <= in_ub;
                    end
                    if (merge_j) begin
                        nrsp_reg[CNT_W*j+:CNT_W] <= nrsp + 1'b1;
                        nnak_reg[CNT_W*j+:CNT_W] <= nnak_reg[CNT_W*j+:CNT_W] + {
                            {(CNT_W - 1) {1'b0}}, in_nak
                        };
                    end else if (drop_j) begin
                        nrsp_reg[CNT_W*j+:CNT_W] <= nrsp - 1'b1;
                    end
                end
            end

            // Context fields: written by the response, advanced by releases
            always @(posedge clk) begin
                if (rsp_j) begin
                    una_reg[PSN_W*j+:PSN_W] <= rsp_una;
                    lim_reg[PSN_W*j+:PSN_W] <= s_ctx_rsp_data[`OMR_CTX_NPSN_LSB+:PSN_W];
                    sqd_reg[16*j+:16]       <= s_ctx_rsp_data[`OMR_CTX_SQ_DONE_LSB+:16];
                    rel_reg[j]              <= 1'b0;
                    w9_reg[64*j+:64]        <= s_ctx_rsp_data[64*`OMR_CTXW_ACK+:64];
                    w15_reg[64*j+:64]       <= s_ctx_rsp_data[64*`OMR_CTXW_COUNTS+:64];
                    scq_reg[16*j+:16]       <= s_ctx_rsp_data[`OMR_CTX_SCQ_LSB+:16];
                end else if (res_j && res_release) begin
                    sqd_reg[16*j+:16] <= res_sq_done;
                    rel_reg[j]        <= 1'b1;
                    if (res_lim_up) begin
                        lim_reg[PSN_W*j+:PSN_W] <= res_end;
                    end
                end
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (rst) begin
            ph_reg <= {NJOBS{PH_FREE}};
        end else begin
            ph_reg <= ph_next;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Wake FIFO: one entry per accepted write-back of word 9; a wake for the QP at the tail
    // (still queued after this cycle) is merged into it. Never full at a push (wake_room).
    // ---------------------------------------------------------------------------------------------
    reg [QPN_W-1:0] wake_tail_reg;
    wire wake_fifo_ready;
    wire wake_pop = m_wake_valid && m_wake_ready;
    wire wake_tail_stays = (wake_level > WAKE_ONE) || ((wake_level == WAKE_ONE) && !wake_pop);
    wire wake_new = wb_done && creq_wake_reg;
    wire wake_merge = wake_tail_stays && (wake_tail_reg == creq_qpn_reg);
    wire wake_push = wake_new && !wake_merge;

    always @(posedge clk) begin
        if (wake_push) begin
            wake_tail_reg <= creq_qpn_reg;
        end
    end

    omr_fifo_sync #(
        .WIDTH(QPN_W),
        .DEPTH(WAKE_DEPTH)
    ) u_wake_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(wake_push),
        .s_ready(wake_fifo_ready),
        .s_data (creq_qpn_reg),
        .m_valid(m_wake_valid),
        .m_ready(m_wake_ready),
        .m_data (m_wake_qpn),
        .level  (wake_level)
    );

    // ---------------------------------------------------------------------------------------------
    // Send CQE queue
    // ---------------------------------------------------------------------------------------------
    wire cqe_out_valid;
    wire cqe_out_pop = m_scqe_valid && m_scqe_ready;
    wire [SCQE_W-1:0] cqe_in = {
        scq_reg[16*pend_idx+:16], qpn_reg[QPN_W*pend_idx+:QPN_W], mq_deq_data[REC_W-1:PSN_W]
    };
    wire [SCQE_W-1:0] cqe_out;
    wire cqe_fifo_ready;
    wire [$clog2(CQE_DEPTH+1)-1:0] cqe_level;
    wire credit_take = rel_issue && rel_peek;
    wire credit_back = res_peek && !res_cqe;

    always @* begin
        credit_next = credit_reg;
        case ({
            credit_take, cqe_out_pop, credit_back
        })
            3'b100:  credit_next = credit_reg - 1'b1;
            3'b010:  credit_next = credit_reg + 1'b1;
            3'b001:  credit_next = credit_reg + 1'b1;
            3'b011:  credit_next = credit_reg + 2'd2;
            3'b111:  credit_next = credit_reg + 1'b1;
            default: credit_next = credit_reg;
        endcase
    end

    always @(posedge clk) begin
        if (rst) begin
            credit_reg <= CREDIT_INIT;
        end else begin
            credit_reg <= credit_next;
        end
    end

    omr_fifo_sync #(
        .WIDTH(SCQE_W),
        .DEPTH(CQE_DEPTH)
    ) u_cqe_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(res_cqe),
        .s_ready(cqe_fifo_ready),
        .s_data (cqe_in),
        .m_valid(cqe_out_valid),
        .m_ready(m_scqe_ready),
        .m_data (cqe_out),
        .level  (cqe_level)
    );

    // WQE opcode to CQE opcode; record fields shifted down by the PSN field left out of the queue
    localparam C_IDX = W_IDX - PSN_W;
    localparam C_WRID = W_WRID - PSN_W;
    localparam C_OP = W_OP - PSN_W;
    localparam C_LEN = W_LEN - PSN_W;
    wire [7:0] out_wqe_op = cqe_out[C_OP+:8];
    reg  [7:0] out_cqe_op;

    always @* begin
        case (out_wqe_op)
            `OMR_WQE_OP_SEND, `OMR_WQE_OP_SEND_IMM: out_cqe_op = `OMR_CQE_OP_SEND;
            `OMR_WQE_OP_READ:                       out_cqe_op = `OMR_CQE_OP_READ;
            default:                                out_cqe_op = `OMR_CQE_OP_WRITE;
        endcase
    end

    assign m_scqe_valid    = cqe_out_valid;
    assign m_scqe_cqn      = cqe_out[SCQE_W-1-:16];
    assign m_scqe_qpn      = cqe_out[REC_W-PSN_W+:QPN_W];
    assign m_scqe_wr_id    = cqe_out[C_WRID+:64];
    assign m_scqe_byte_len = cqe_out[C_LEN+:32];
    assign m_scqe_imm      = {`OMR_IMM_W{1'b0}};
    assign m_scqe_op       = out_cqe_op;
    assign m_scqe_status   = `OMR_CQS_SUCCESS;
    assign m_scqe_flags    = 8'd0;
    assign m_scqe_wqe_idx  = cqe_out[C_IDX+:16];
    assign m_scqe_wait_seq = 16'd0;

    // ---------------------------------------------------------------------------------------------
    // Events (registered) and the QP-state drop report
    // ---------------------------------------------------------------------------------------------
    reg [`OMR_EVT_UNIT_W-1:0] evt_reg;
    wire in_take = in_valid && in_ready;
    wire [`OMR_EVT_UNIT_W-1:0] evt_next = {
        in_valid && !in_ready,
        s_rxrsp_hdr_valid && !hdr_is_ack,
        res_cqe,
        res_release,
        drop_any,
        in_take && (in_kind == K_RNR),
        in_take && (in_kind == K_NAK),
        in_take && (in_kind == K_ACK)
    };

    always @(posedge clk) begin
        if (rst) begin
            evt_reg <= {`OMR_EVT_UNIT_W{1'b0}};
        end else begin
            evt_reg <= evt_next;
        end
    end

    reg [QPN_W-1:0] qps_drop_qpn_reg;

    always @(posedge clk) begin
        if (drop_any) begin
            qps_drop_qpn_reg <= qpn_reg[QPN_W*drop_idx+:QPN_W];
        end
    end

    assign evt              = evt_reg;
    assign m_qps_drop_valid = evt_reg[3];
    assign m_qps_drop_qpn   = qps_drop_qpn_reg;

    // Checked by the bound checker: the credit keeps cqe_fifo_ready high on every push, wake_room
    // keeps wake_fifo_ready high, the response queue number repeats the request's, one-hot and
    // level outputs agree. Not used yet: payload beats (Read responses), the NAK code and RNR
    // timer value, tag bits above the job index, context words other than 0, 4, 6, 9 and 15.
    wire unused_ok = ^{cqe_fifo_ready, wake_fifo_ready, mq_deq_qid, pend_valid, pend_level,
        cqe_level, free_onehot, fin_onehot, rd_onehot, drop_onehot, rel_onehot, mq_free_count,
        s_rxrsp_data_valid, s_rxrsp_data_last, s_rxrsp_hdr_synd[4:0], s_ctx_rsp_tag,
        s_ctx_rsp_data, mq_deq_data[W_END+:PSN_W], cqe_out[W_SIG-PSN_W],
        cqe_out[W_NSEG-PSN_W+:3]};

endmodule

`default_nettype wire
