// omr_segmenter: WQE parser and segmenter. Up to SLOTS scheduled QPs (turns) are in flight, each
// in a slot: context read and write-back (omr_seg_ctx_port, tag = slot), rate-limiter refill and
// WQE request (omr_seg_wqe_req, tag = slot) overlap for many slots while one packet engine
// (omr_seg_engine) emits packet commands and gather slices for the slot it serves. The WQE
// loader (omr_seg_wqe_loader) parses WQE responses, in any order across slots, into the slot,
// the SGE RAM and the first packet's plan. At the end of a WQE with burst left the slot asks for
// the next WQE and the engine serves another slot meanwhile. At the end of the turn the slot
// writes context words 6-8 back (masked write, if packets were sent or a replay was taken) and,
// once the write is accepted, reports turn done with an OMR_TURN_* reason (omr_seg_out), arms
// the QP's retransmit timer if packets were sent, and is freed. A new replay_seq in the context
// rewinds the turn's position to una_psn (Go-Back-N) or sends the one packet there (selective
// repeat), recomputing the position inside the WQE at sq_done. A reset QP notice ends its QP's
// turns: nothing more is sent or written; the turn ends RETRY once its responses are in.
// Latency (context and descriptor hits): s_sched to m_ctx_req 1 cycle; context response to
// m_wqe_req 2 cycles; WQE response to the first m_pkt about 7 cycles. Throughput: one
// single-packet WQE per 2 engine cycles across slots.
// Handshakes: valid/ready on every stream; s_ctx_rsp_ready is always high. A packet command
// that requests an ACK is released on m_pkt after the write of context word 6 it leaves has
// been accepted by the context cache. A QP error report (m_qperr, valid/ready) is kept per slot
// until taken, and the slot's turn does not end before, so no report is lost.
`default_nettype none

`include "omr_defs.vh"

module omr_segmenter #(
    parameter NUM_QP  = 16384,  // QPs, 2^QPN_W
    parameter QPN_W   = 14,     // QP number width, 2..14
    parameter MAX_MTU = 4096,   // largest MTU in bytes, power of two, 256..4096
    parameter SLOTS   = 16      // turns in flight, power of two, 2..32 (WQE parser and segmenter)
) (
    // Clock and reset
    input  wire                          clk,
    input  wire                          rst,
    // Scheduled QP from the scheduler
    input  wire                          s_sched_valid,
    output wire                          s_sched_ready,
    input  wire [             QPN_W-1:0] s_sched_qpn,
    // Turn done to the scheduler
    output wire                          m_turn_valid,
    input  wire                          m_turn_ready,
    output wire [             QPN_W-1:0] m_turn_qpn,
    output wire [    `OMR_SEG_IDX_W-1:0] m_turn_sq_next,
    output wire                          m_turn_more,
    output wire [      `OMR_CLASS_W-1:0] m_turn_class,
    output wire [                   8:0] m_turn_pkts,
    output wire [`OMR_TURN_REASON_W-1:0] m_turn_reason,
    // Context cache client: request
    output wire                          m_ctx_req_valid,
    input  wire                          m_ctx_req_ready,
    output wire [             QPN_W-1:0] m_ctx_req_qpn,
    output wire                          m_ctx_req_write,
    output wire [    `OMR_CTX_WORDS-1:0] m_ctx_req_wmask,
    output wire [        `OMR_CTX_W-1:0] m_ctx_req_wdata,
    output wire [    `OMR_CTX_TAG_W-1:0] m_ctx_req_tag,
    // Context cache client: response
    input  wire                          s_ctx_rsp_valid,
    output wire                          s_ctx_rsp_ready,
    input  wire [    `OMR_CTX_TAG_W-1:0] s_ctx_rsp_tag,
    input  wire [        `OMR_CTX_W-1:0] s_ctx_rsp_data,
    // WQE request to the descriptor cache
    output wire                          m_wqe_req_valid,
    input  wire                          m_wqe_req_ready,
    output wire [             QPN_W-1:0] m_wqe_req_qpn,
    output wire [    `OMR_SEG_IDX_W-1:0] m_wqe_req_idx,
    output wire [    `OMR_SEG_IDX_W-1:0] m_wqe_req_sq_pi,
    output wire [       `OMR_ADDR_W-1:0] m_wqe_req_sq_base,
    output wire [                   3:0] m_wqe_req_sq_log,
    output wire [    `OMR_DMA_TAG_W-1:0] m_wqe_req_tag,
    // WQE response from the descriptor cache
    input  wire                          s_wqe_rsp_valid,
    output wire                          s_wqe_rsp_ready,
    input  wire [    `OMR_DMA_TAG_W-1:0] s_wqe_rsp_tag,
    input  wire                          s_wqe_rsp_hit,
    input  wire                          s_wqe_rsp_err,
    input  wire [        `OMR_SEG_W-1:0] s_wqe_rsp_seg,
    input  wire                          s_wqe_rsp_last,
    // Packet commands to the TX frame builder
    output wire                          m_pkt_valid,
    input  wire                          m_pkt_ready,
    output wire [             QPN_W-1:0] m_pkt_qpn,
    output wire [     `OMR_OPCODE_W-1:0] m_pkt_opcode,
    output wire [        `OMR_PSN_W-1:0] m_pkt_psn,
    output wire                          m_pkt_ack_req,
    output wire                          m_pkt_solicited,
    output wire [        `OMR_MSN_W-1:0] m_pkt_msn,
    output wire [                  63:0] m_pkt_raddr,
    output wire [        `OMR_KEY_W-1:0] m_pkt_rkey,
    output wire [    `OMR_MSG_LEN_W-1:0] m_pkt_msg_len,
    output wire [        `OMR_IMM_W-1:0] m_pkt_imm,
    output wire [    `OMR_PKT_LEN_W-1:0] m_pkt_payload_len,
    output wire [                   4:0] m_pkt_nslices,
    output wire [        `OMR_MAC_W-1:0] m_pkt_dmac,
    output wire [         `OMR_IP_W-1:0] m_pkt_dip,
    output wire                          m_pkt_vlan_en,
    output wire [   `OMR_VLAN_TCI_W-1:0] m_pkt_vlan_tci,
    output wire [  `OMR_QPN_FIELD_W-1:0] m_pkt_rqpn,
    output wire [   `OMR_UDP_PORT_W-1:0] m_pkt_sport,
    output wire [                   5:0] m_pkt_dscp,
    // Gather slices to the TX frame builder
    output wire                          m_slice_valid,
    input  wire                          m_slice_ready,
    output wire [       `OMR_ADDR_W-1:0] m_slice_addr,
    output wire [    `OMR_PKT_LEN_W-1:0] m_slice_len,
    output wire                          m_slice_last,
    // Retransmit timer arm at the end of a turn that sent packets
    output wire                          m_tmr_arm_valid,
    input  wire                          m_tmr_arm_ready,
    output wire [             QPN_W-1:0] m_tmr_arm_qpn,
    output wire [                   4:0] m_tmr_arm_code,
    // QP error report: the WQE load failed and the QP's turn stopped (status 1 local length
    // error, 8 refill error or another failed check)
    output wire                          m_qperr_valid,
    input  wire                          m_qperr_ready,
    output wire [             QPN_W-1:0] m_qperr_qpn,
    output wire [        `OMR_CQS_W-1:0] m_qperr_status,
    // Configuration
    input  wire [                  15:0] cfg_rate_tick,
    input  wire [                   7:0] cfg_ack_req_interval,
    input  wire [                  15:0] cfg_psn_window,
    input  wire [                  15:0] cfg_seg_limit,
    // QP notice taken (observed: one cycle per notice), state OMR_QPS_*
    input  wire                          s_qpcfg_valid,
    input  wire [             QPN_W-1:0] s_qpcfg_qpn,
    input  wire [        `OMR_QPS_W-1:0] s_qpcfg_state,
    // Counter events
    output wire [   `OMR_EVT_UNIT_W-1:0] evt
);

    localparam SLOT_W = $clog2(SLOTS);
    localparam SQ_W = `OMR_SEG_IDX_W;
    localparam PSN_W = `OMR_PSN_W;
    localparam ADDR_W = `OMR_ADDR_W;
    localparam RSN_W = `OMR_TURN_REASON_W;
    localparam CLS_W = `OMR_CLASS_W;
    localparam MAX_MTU_LOG = $clog2(MAX_MTU);
    localparam PKT_W = QPN_W + 8 + PSN_W + 2 + 24 + 64 + 32 + 32 + 32 + 13 + 5 + 48 + 32 + 1 + 16 +
        24 + 16 + 6 + 1;
    localparam SLICE_W = ADDR_W + 13 + 1;
    // Word-6 write record: turn-end flag, slot, QPN, packets since the last ack request, tokens,
    // words 7 and 6
    localparam W6_W = 1 + SLOT_W + QPN_W + 8 + 32 + 64 + 64;
    localparam W6_QPN = 8 + 32 + 64 + 64;  // position of the record's QPN
    localparam DEST_W = `OMR_MAC_W + `OMR_IP_W + 1 + `OMR_VLAN_TCI_W + `OMR_QPN_FIELD_W +
        `OMR_UDP_PORT_W + 6;
    localparam [SLOTS-1:0] ONE = {{(SLOTS - 1) {1'b0}}, 1'b1};
    localparam [SLOTS-1:0] NONE = {SLOTS{1'b0}};

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (NUM_QP != (1 << QPN_W) || QPN_W < 2 || QPN_W > 14) begin : g_bad_num_qp
            omr_param_error_segmenter_num_qp u_error ();
        end
        if (MAX_MTU != (1 << MAX_MTU_LOG) || MAX_MTU < 256 || MAX_MTU > 4096) begin : g_bad_mtu
            omr_param_error_segmenter_max_mtu u_error ();
        end
        if (SLOTS != (1 << SLOT_W) || SLOTS < 2 || SLOTS > 32) begin : g_bad_slots
            omr_param_error_segmenter_slots u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Slot flags (control, reset) and slot storage (datapath, no reset)
    // ---------------------------------------------------------------------------------------------
    reg [SLOTS-1:0] busy_reg;  // allocated to a turn
    reg [SLOTS-1:0] ctx_rd_reg;  // context read to issue
    reg [SLOTS-1:0] wqe_rq_reg;  // WQE request to issue
    reg [SLOTS-1:0] loaded_reg;  // WQE loaded, waiting for the engine
    reg [SLOTS-1:0] tok_done_reg;  // rate-limiter refill done for this turn
    reg [SLOTS-1:0] retire_reg;  // turn over: write-back and turn done to do
    reg [SLOTS-1:0] turn_rdy_reg;  // write-back accepted (or none): turn done to send
    reg [SLOTS-1:0] stop_reg;  // report sq_next = sq_pi (QP not served further)
    reg [SLOTS-1:0] qerr_pend_reg;  // QP error report not yet in the output register
    reg [SLOTS-1:0] qerr_len_reg;  // the pending report is a local length error
    reg [SLOTS-1:0] qerr_fl_reg;  // the pending report is a flush of work on an errored QP
    reg [SLOTS-1:0] end_reg;  // turn ended by a QP notice
    reg [SLOTS-1:0] qps_stop_reg;  // turn stopped by the QP's state (counter event at turn done)

    // Turn: QP handed out; SQ producer index and class read with the context (C1)
    reg [QPN_W-1:0] sl_qpn[0:SLOTS-1];
    reg [SQ_W-1:0] sl_sq_pi[0:SLOTS-1];
    reg [CLS_W-1:0] sl_cls[0:SLOTS-1];
    wire [SQ_W-1:0] c1_sq_pi;
    wire [CLS_W-1:0] c1_class;

    // ---------------------------------------------------------------------------------------------
    // Slot allocation on s_sched
    // ---------------------------------------------------------------------------------------------
    wire free_valid;
    wire [SLOT_W-1:0] free_idx;
    wire [SLOTS-1:0] free_onehot;

    omr_prio_enc #(
        .N        (SLOTS),
        .MSB_FIRST(0)
    ) u_free_enc (
        .in        (~busy_reg),
        .out_valid (free_valid),
        .out_idx   (free_idx),
        .out_onehot(free_onehot)
    );

    assign s_sched_ready = free_valid;
    wire             sched_fire = s_sched_valid && free_valid;
    wire [SLOTS-1:0] alloc_set = sched_fire ? free_onehot : NONE;

    // ---------------------------------------------------------------------------------------------
    // QP notice: a notice of the reset or init state ends the turns of its QP in the slots. end_set
    // is the match of the notice served in this cycle against the allocated slots' QPNs (a slot
    // allocated in this cycle reads the context after the notice's write and is not ended);
    // end_vec is the slots ended in this cycle or before, which every step that would raise an
    // output checks.
    // ---------------------------------------------------------------------------------------------
    wire             ntc_valid;
    wire [QPN_W-1:0] ntc_qpn;
    wire [SLOTS-1:0] end_set;

    omr_qp_notice #(
        .QPN_W(QPN_W)
    ) u_notice (
        .clk      (clk),
        .rst      (rst),
        .s_valid  (s_qpcfg_valid),
        .s_qpn    (s_qpcfg_qpn),
        .s_state  (s_qpcfg_state),
        .end_valid(ntc_valid),
        .end_qpn  (ntc_qpn)
    );

    genvar gi;
    generate
        for (gi = 0; gi < SLOTS; gi = gi + 1) begin : g_end_match
            assign end_set[gi] = ntc_valid && busy_reg[gi] && (sl_qpn[gi] == ntc_qpn);
        end
    endgenerate

    wire [ SLOTS-1:0] end_vec = end_reg | end_set;

    // ---------------------------------------------------------------------------------------------
    // Context port: word-6 writes, reads, write-backs of words 6 (next PSN, sq_next, SSN), 7
    // (message position) and 8 (rate state, replay_seen, packets since the last ack request), C1
    // capture and replay, rate refill
    // ---------------------------------------------------------------------------------------------
    wire [SLOT_W-1:0] es;  // slot served by the engine
    wire [SLOT_W-1:0] wq_idx;  // slot granted the WQE request port
    wire [SLOT_W-1:0] ld_slot;  // slot the WQE loader works on
    wire [SLOT_W-1:0] ret_idx;
    wire [SLOT_W-1:0] rd_idx;
    wire [ SLOTS-1:0] ret_clr;
    wire [ SLOTS-1:0] rd_clr;
    wire [ SLOTS-1:0] wb_done;
    wire [ SLOTS-1:0] ret_nowr;
    wire              rd_direct;
    wire              c1_valid;
    wire [SLOT_W-1:0] c1_slot;
    wire              c1_go;
    wire              c1_stop;
    wire              c1_flush;
    wire [ RSN_W-1:0] c1_reason;
    wire              sr_rewind;
    wire [ADDR_W-1:0] c1_sq_base;
    wire [       3:0] c1_sq_log;
    wire [ PSN_W-1:0] c1_npsn;
    wire [  SQ_W-1:0] c1_sq_next;
    wire [      23:0] c1_ssn;
    wire [      31:0] c1_msg_off;
    wire [       4:0] c1_sge_idx;
    wire [       7:0] c1_ackcnt;
    wire [ PSN_W-1:0] c1_inflight;
    wire [  SQ_W-1:0] c1_segs_out;
    wire [       3:0] es_mtu_log;
    wire [       8:0] es_burst;
    wire [      15:0] es_rate;
    wire              es_vlan_en;
    wire [DEST_W-1:0] es_dest;
    wire [ADDR_W-1:0] wq_sq_base;
    wire [       3:0] wq_sq_log;
    wire [       3:0] ld_mtu_log;
    wire [      15:0] ret_tok_time;
    wire [       1:0] ret_seen;
    wire              es_sr;
    wire [       4:0] tn_tmo_code;
    wire              w6_valid;
    wire              w6_ready;
    wire [  W6_W-1:0] w6_out;
    wire              w6_done;
    wire              w6_pend;
    wire              w6_busy;
    wire              rf_valid;
    wire [SLOT_W-1:0] rf_slot;
    wire [      31:0] rf_tokens;

    wire              ret_has_pkts;
    wire [     191:0] ret_words;
    wire [  SQ_W-1:0] wq_sq_next;
    wire [SLOT_W-1:0] tn_idx;
    wire [  SQ_W-1:0] tn_sq_next;
    wire [       8:0] tn_pkts;
    wire [ RSN_W-1:0] tn_reason;

    omr_seg_ctx_port #(
        .DEST_W (DEST_W),
        .QPN_W  (QPN_W),
        .MAX_MTU(MAX_MTU),
        .SLOTS  (SLOTS),
        .SLOT_W (SLOT_W)
    ) u_ctx_port (
        .clk            (clk),
        .rst            (rst),
        .retire_req     (retire_reg),
        .rd_req         (ctx_rd_reg),
        .ret_idx        (ret_idx),
        .rd_idx         (rd_idx),
        .ret_has_pkts   (ret_has_pkts),
        .ret_qpn        (sl_qpn[ret_idx]),
        .ret_end        (end_vec[ret_idx]),
        .ret_words      (ret_words),
        .rd_qpn         (sl_qpn[rd_idx]),
        .s_w6_valid     (w6_valid),
        .s_w6_ready     (w6_ready),
        .s_w6_pend      (w6_pend),
        .w6_busy        (w6_busy),
        .s_w6_turn_end  (w6_out[W6_W-1]),
        .s_w6_slot      (w6_out[W6_W-2-:SLOT_W]),
        .s_w6_qpn       (w6_out[W6_QPN+:QPN_W]),
        .s_w6_ackcnt    (w6_out[160+:8]),
        .s_w6_tokens    (w6_out[128+:32]),
        .s_w6_word7     (w6_out[64+:64]),
        .s_w6_word      (w6_out[63:0]),
        .w6_done        (w6_done),
        .ret_clr        (ret_clr),
        .rd_clr         (rd_clr),
        .wb_done        (wb_done),
        .ret_nowr       (ret_nowr),
        .new_valid      (sched_fire),
        .new_qpn        (s_sched_qpn),
        .new_slot       (free_idx),
        .rd_direct      (rd_direct),
        .m_ctx_req_valid(m_ctx_req_valid),
        .m_ctx_req_ready(m_ctx_req_ready),
        .m_ctx_req_qpn  (m_ctx_req_qpn),
        .m_ctx_req_write(m_ctx_req_write),
        .m_ctx_req_wmask(m_ctx_req_wmask),
        .m_ctx_req_wdata(m_ctx_req_wdata),
        .m_ctx_req_tag  (m_ctx_req_tag),
        .s_ctx_rsp_valid(s_ctx_rsp_valid),
        .s_ctx_rsp_ready(s_ctx_rsp_ready),
        .s_ctx_rsp_tag  (s_ctx_rsp_tag),
        .s_ctx_rsp_data (s_ctx_rsp_data),
        .c1_valid       (c1_valid),
        .c1_slot        (c1_slot),
        .c1_qpn         (sl_qpn[c1_slot]),
        .c1_end         (end_vec[c1_slot]),
        .c1_sq_pi       (c1_sq_pi),
        .c1_class       (c1_class),
        .c1_go          (c1_go),
        .c1_stop        (c1_stop),
        .c1_flush       (c1_flush),
        .c1_reason      (c1_reason),
        .c1_sq_base     (c1_sq_base),
        .c1_sq_log      (c1_sq_log),
        .c1_npsn        (c1_npsn),
        .c1_sq_next     (c1_sq_next),
        .c1_ssn         (c1_ssn),
        .c1_msg_off     (c1_msg_off),
        .c1_sge_idx     (c1_sge_idx),
        .c1_ackcnt      (c1_ackcnt),
        .c1_inflight    (c1_inflight),
        .c1_segs_out    (c1_segs_out),
        .es_slot        (es),
        .wq_slot        (wq_idx),
        .ld_slot        (ld_slot),
        .es_mtu_log     (es_mtu_log),
        .es_burst       (es_burst),
        .es_rate        (es_rate),
        .es_vlan_en     (es_vlan_en),
        .es_dest        (es_dest),
        .wq_sq_base     (wq_sq_base),
        .wq_sq_log      (wq_sq_log),
        .ld_mtu_log     (ld_mtu_log),
        .ret_tok_time   (ret_tok_time),
        .ret_seen       (ret_seen),
        .es_sr          (es_sr),
        .sr_rewind      (sr_rewind),
        .tn_slot        (tn_idx),
        .tn_tmo_code    (tn_tmo_code),
        .rf_valid       (rf_valid),
        .rf_slot        (rf_slot),
        .rf_tokens      (rf_tokens),
        .cfg_rate_tick  (cfg_rate_tick),
        .cfg_psn_window (cfg_psn_window),
        .cfg_seg_limit  (cfg_seg_limit)
    );

    wire [SLOTS-1:0] c1_onehot = ONE << c1_slot;
    wire [SLOTS-1:0] c1_ret_set = (c1_valid && !c1_go) ? c1_onehot : NONE;
    wire [SLOTS-1:0] c1_stop_set = c1_stop ? c1_onehot : NONE;
    wire [SLOTS-1:0] rf_set = rf_valid ? (ONE << rf_slot) : NONE;

    // ---------------------------------------------------------------------------------------------
    // WQE requests
    // ---------------------------------------------------------------------------------------------
    wire [SLOTS-1:0] wq_clr;
    wire             wq_direct;

    omr_seg_wqe_req #(
        .QPN_W (QPN_W),
        .SLOTS (SLOTS),
        .SLOT_W(SLOT_W)
    ) u_wqe_req (
        .clk              (clk),
        .rst              (rst),
        .wq_req           (wqe_rq_reg & ~end_vec),
        .wq_idx           (wq_idx),
        .wq_clr           (wq_clr),
        .v_qpn            (sl_qpn[wq_idx]),
        .v_sq_next        (wq_sq_next),
        .v_sq_pi          (sl_sq_pi[wq_idx]),
        .v_sq_base        (wq_sq_base),
        .v_sq_log         (wq_sq_log),
        .c1_go            (c1_go),
        .c1_slot          (c1_slot),
        .c1_qpn           (sl_qpn[c1_slot]),
        .c1_sq_next       (c1_sq_next),
        .c1_sq_pi         (c1_sq_pi),
        .c1_sq_base       (c1_sq_base),
        .c1_sq_log        (c1_sq_log),
        .wq_direct        (wq_direct),
        .m_wqe_req_valid  (m_wqe_req_valid),
        .m_wqe_req_ready  (m_wqe_req_ready),
        .m_wqe_req_qpn    (m_wqe_req_qpn),
        .m_wqe_req_idx    (m_wqe_req_idx),
        .m_wqe_req_sq_pi  (m_wqe_req_sq_pi),
        .m_wqe_req_sq_base(m_wqe_req_sq_base),
        .m_wqe_req_sq_log (m_wqe_req_sq_log),
        .m_wqe_req_tag    (m_wqe_req_tag)
    );

    wire [  SLOTS-1:0] c1_wqe_set = (c1_go && !wq_direct) ? c1_onehot : NONE;

    // ---------------------------------------------------------------------------------------------
    // WQE loader, SGE RAM, position table and packet engine
    // ---------------------------------------------------------------------------------------------
    wire               ld_done;
    wire [ SLOT_W-1:0] ld_done_slot;
    wire               ld_ok;
    wire               ld_retry;
    wire               ld_stop;
    wire               ld_len_err;
    wire [  SLOTS-1:0] eng_clr;
    wire               pkt_push;
    wire               pktf_s_ready;
    wire [  PKT_W-1:0] pkt_data;
    wire               slice_push;
    wire               slicef_s_ready;
    wire [SLICE_W-1:0] slice_data;
    wire               w6_push;
    wire               w6f_s_ready;
    wire [   W6_W-1:0] w6_data;
    wire               save_valid;
    wire               save_next_wqe;
    wire [  RSN_W-1:0] save_reason;
    wire               save_carry;
    wire               push_end;

    omr_seg_core #(
        .QPN_W  (QPN_W),
        .SLOTS  (SLOTS),
        .SLOT_W (SLOT_W),
        .DEST_W (DEST_W),
        .PKT_W  (PKT_W),
        .SLICE_W(SLICE_W),
        .W6_W   (W6_W)
    ) u_core (
        .clk                 (clk),
        .rst                 (rst),
        .s_wqe_rsp_valid     (s_wqe_rsp_valid),
        .s_wqe_rsp_ready     (s_wqe_rsp_ready),
        .s_wqe_rsp_tag       (s_wqe_rsp_tag),
        .s_wqe_rsp_hit       (s_wqe_rsp_hit),
        .s_wqe_rsp_err       (s_wqe_rsp_err),
        .s_wqe_rsp_seg       (s_wqe_rsp_seg),
        .s_wqe_rsp_last      (s_wqe_rsp_last),
        .ld_slot             (ld_slot),
        .ld_mtu_log          (ld_mtu_log),
        .ld_sq_pi            (sl_sq_pi[ld_slot]),
        .ld_done             (ld_done),
        .ld_done_slot        (ld_done_slot),
        .ld_ok               (ld_ok),
        .ld_retry            (ld_retry),
        .ld_stop             (ld_stop),
        .ld_len_err          (ld_len_err),
        .eng_req             (loaded_reg & tok_done_reg & ~end_vec),
        .eng_clr             (eng_clr),
        .eng_slot            (es),
        .end_vec             (end_vec),
        .push_end            (push_end),
        .es_qpn              (sl_qpn[es]),
        .es_dest             (es_dest),
        .es_mtu_log          (es_mtu_log),
        .es_burst            (es_burst),
        .es_rate             (es_rate),
        .es_vlan_en          (es_vlan_en),
        .es_sr               (es_sr),
        .sr_rewind           (sr_rewind),
        .c1_valid            (c1_valid),
        .c1_slot             (c1_slot),
        .c1_npsn             (c1_npsn),
        .c1_sq_next          (c1_sq_next),
        .c1_ssn              (c1_ssn),
        .c1_msg_off          (c1_msg_off),
        .c1_sge_idx          (c1_sge_idx),
        .c1_ackcnt           (c1_ackcnt),
        .c1_inflight         (c1_inflight),
        .c1_segs_out         (c1_segs_out),
        .c1_reason           (c1_reason),
        .rf_valid            (rf_valid),
        .rf_slot             (rf_slot),
        .rf_tokens           (rf_tokens),
        .ret_slot            (ret_idx),
        .ret_tok_time        (ret_tok_time),
        .ret_seen            (ret_seen),
        .ret_words           (ret_words),
        .ret_has_pkts        (ret_has_pkts),
        .wq_slot             (wq_idx),
        .wq_sq_next          (wq_sq_next),
        .tn_slot             (tn_idx),
        .tn_sq_next          (tn_sq_next),
        .tn_pkts             (tn_pkts),
        .tn_reason           (tn_reason),
        .pkt_push            (pkt_push),
        .pkt_room            (pktf_s_ready),
        .pkt_data            (pkt_data),
        .slice_push          (slice_push),
        .slice_room          (slicef_s_ready),
        .slice_data          (slice_data),
        .w6_push             (w6_push),
        .w6_room             (w6f_s_ready),
        .w6_data             (w6_data),
        .save_valid          (save_valid),
        .save_next_wqe       (save_next_wqe),
        .save_reason         (save_reason),
        .save_carry          (save_carry),
        .cfg_ack_req_interval(cfg_ack_req_interval),
        .cfg_psn_window      (cfg_psn_window),
        .cfg_seg_limit       (cfg_seg_limit)
    );

    // A WQE loaded for an ended turn is not served: the turn retires, with no QP error report
    wire               ld_end = end_vec[ld_done_slot];
    wire [  SLOTS-1:0] ld_onehot = ONE << ld_done_slot;
    wire [  SLOTS-1:0] ld_ok_set = (ld_ok && !ld_end) ? ld_onehot : NONE;
    wire [  SLOTS-1:0] ld_ret_set = (ld_done && (!ld_ok || ld_end)) ? ld_onehot : NONE;
    wire [  SLOTS-1:0] ld_stop_set = (ld_stop && !ld_end) ? ld_onehot : NONE;

    wire [  SLOTS-1:0] es_onehot = ONE << es;
    wire [  SLOTS-1:0] save_wqe_set = (save_valid && save_next_wqe) ? es_onehot : NONE;
    wire [  SLOTS-1:0] save_ret_set = (save_valid && !save_next_wqe) ? es_onehot : NONE;
    wire [  PKT_W-2:0] pkt_out;
    wire [SLICE_W-1:0] slice_out;
    wire [  SLOTS-1:0] tn_clr;
    // A stopped or ended turn reports sq_next = sq_pi (the QP is not served further)
    wire               tn_stop = stop_reg[tn_idx] || end_vec[tn_idx];

    omr_seg_out #(
        .QPN_W  (QPN_W),
        .SLOTS  (SLOTS),
        .SLOT_W (SLOT_W),
        .PKT_W  (PKT_W),
        .NSL_LSB(DEST_W + 1),
        .SLICE_W(SLICE_W),
        .W6_W   (W6_W),
        .W6_QPN (W6_QPN)
    ) u_out (
        .clk            (clk),
        .rst            (rst),
        .end_valid      (ntc_valid),
        .end_qpn        (ntc_qpn),
        .push_end       (push_end),
        .pkt_push       (pkt_push),
        .pkt_room       (pktf_s_ready),
        .pkt_data       (pkt_data),
        .slice_push     (slice_push),
        .slice_room     (slicef_s_ready),
        .slice_data     (slice_data),
        .w6_push        (w6_push),
        .w6_room        (w6f_s_ready),
        .w6_data        (w6_data),
        .m_pkt_valid    (m_pkt_valid),
        .m_pkt_ready    (m_pkt_ready),
        .m_pkt_data     (pkt_out),
        .m_slice_valid  (m_slice_valid),
        .m_slice_ready  (m_slice_ready),
        .m_slice_data   (slice_out),
        .m_w6_valid     (w6_valid),
        .m_w6_ready     (w6_ready),
        .m_w6_data      (w6_out),
        .m_w6_pend      (w6_pend),
        .w6_done        (w6_done),
        .w6_busy        (w6_busy),
        .turn_req       (turn_rdy_reg & ~(qerr_pend_reg & ~end_vec)),
        .tn_idx         (tn_idx),
        .tn_clr         (tn_clr),
        .v_qpn          (sl_qpn[tn_idx]),
        .v_sq_next      (tn_stop ? sl_sq_pi[tn_idx] : tn_sq_next),
        .v_more         (!tn_stop && (tn_sq_next != sl_sq_pi[tn_idx])),
        .v_class        (sl_cls[tn_idx]),
        .v_pkts         (tn_pkts),
        .v_reason       (end_vec[tn_idx] ? `OMR_TURN_RETRY : tn_reason),
        .v_tmo_code     (tn_tmo_code),
        .v_end          (end_vec[tn_idx]),
        .m_turn_valid   (m_turn_valid),
        .m_turn_ready   (m_turn_ready),
        .m_turn_qpn     (m_turn_qpn),
        .m_turn_sq_next (m_turn_sq_next),
        .m_turn_more    (m_turn_more),
        .m_turn_class   (m_turn_class),
        .m_turn_pkts    (m_turn_pkts),
        .m_turn_reason  (m_turn_reason),
        .m_tmr_arm_valid(m_tmr_arm_valid),
        .m_tmr_arm_ready(m_tmr_arm_ready),
        .m_tmr_arm_qpn  (m_tmr_arm_qpn),
        .m_tmr_arm_code (m_tmr_arm_code)
    );

    assign {m_pkt_qpn, m_pkt_opcode, m_pkt_psn, m_pkt_ack_req, m_pkt_solicited, m_pkt_msn,
            m_pkt_raddr, m_pkt_rkey, m_pkt_msg_len, m_pkt_imm, m_pkt_payload_len, m_pkt_nslices,
            m_pkt_dmac, m_pkt_dip, m_pkt_vlan_en, m_pkt_vlan_tci, m_pkt_rqpn, m_pkt_sport,
            m_pkt_dscp} = pkt_out;
    assign {m_slice_addr, m_slice_len, m_slice_last} = slice_out;

    // ---------------------------------------------------------------------------------------------
    // Slot flag updates: each slot is in one phase at a time, so the sets and clears of one cycle
    // never meet on one slot, except a refill landing for a slot's previous turn in the cycle
    // the slot is allocated again (allocation wins). An ended turn waiting for its WQE request
    // or for the engine retires instead (end_move); one waiting for a response retires when it
    // comes (C1 STOPPED, or the loader's result); the engine ends its service at the next packet
    // boundary.
    // ---------------------------------------------------------------------------------------------
    wire [SLOTS-1:0] end_move = (wqe_rq_reg | loaded_reg) & end_reg;
    wire [SLOTS-1:0] ret_set = c1_ret_set | ld_ret_set | save_ret_set | end_move;

    always @(posedge clk) begin
        if (rst) begin
            busy_reg     <= NONE;
            ctx_rd_reg   <= NONE;
            wqe_rq_reg   <= NONE;
            loaded_reg   <= NONE;
            tok_done_reg <= NONE;
            retire_reg   <= NONE;
            turn_rdy_reg <= NONE;
            stop_reg     <= NONE;
            end_reg      <= NONE;
            qps_stop_reg <= NONE;
        end else begin
            busy_reg     <= (busy_reg & ~tn_clr) | alloc_set;
            ctx_rd_reg   <= (ctx_rd_reg & ~rd_clr) | (rd_direct ? NONE : alloc_set);
            wqe_rq_reg   <= (wqe_rq_reg & ~wq_clr & ~end_move) | c1_wqe_set | save_wqe_set;
            loaded_reg   <= (loaded_reg & ~eng_clr & ~alloc_set & ~end_move) | ld_ok_set;
            tok_done_reg <= (tok_done_reg | rf_set) & ~alloc_set;
            retire_reg   <= (retire_reg & ~ret_clr) | ret_set;
            turn_rdy_reg <= (turn_rdy_reg & ~tn_clr) | wb_done | ret_nowr;
            stop_reg     <= (stop_reg & ~alloc_set) | c1_stop_set | ld_stop_set;
            end_reg      <= (end_reg | end_set) & ~alloc_set;
            qps_stop_reg <= (qps_stop_reg & ~alloc_set) | c1_stop_set | end_set;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Slot storage writes
    // ---------------------------------------------------------------------------------------------
    always @(posedge clk) begin
        if (sched_fire) begin
            sl_qpn[free_idx] <= s_sched_qpn;
        end
    end

    always @(posedge clk) begin
        if (c1_valid) begin
            sl_sq_pi[c1_slot] <= c1_sq_pi;
            sl_cls[c1_slot]   <= c1_class;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Counter events
    // ---------------------------------------------------------------------------------------------
    assign evt[0] = m_pkt_valid && m_pkt_ready;
    assign evt[1] = w6_done;
    assign evt[2] = m_turn_valid && m_turn_ready;
    assign evt[3] = save_valid && !save_next_wqe && (save_reason == `OMR_TURN_TOKENS);
    assign evt[4] = ld_retry;
    // A turn stopped by the QP's state (not ready-to-send at its start, or ended by a QP notice)
    // is counted once, the cycle after its turn done is taken (a register: no path from
    // m_turn_ready)
    reg evt_qps_reg;

    always @(posedge clk) begin
        if (rst) begin
            evt_qps_reg <= 1'b0;
        end else begin
            evt_qps_reg <= |(tn_clr & (qps_stop_reg | end_set));
        end
    end

    assign evt[5] = evt_qps_reg;
    assign evt[6] = ld_stop;
    assign evt[7] = save_valid && save_carry;

    wire              unused_ok = &{1'b0, free_idx};

    // ---------------------------------------------------------------------------------------------
    // QP error report: a refill error or a WQE failing its checks stops the turn, and so does
    // work posted to an errored QP (reported as WR_FLUSH, so that the error path flushes it); the
    // report is kept in the slot (its turn done waits) until it moves into the output register,
    // which holds it until taken. Lowest slot first.
    // ---------------------------------------------------------------------------------------------
    reg               qerr_valid_reg;
    reg  [ QPN_W-1:0] qerr_qpn_reg;
    reg               qerr_len_out_reg;
    reg               qerr_fl_out_reg;
    wire              qerr_any;
    wire [SLOT_W-1:0] qerr_idx;
    wire [ SLOTS-1:0] qerr_onehot;
    wire              qerr_load = qerr_any && (!qerr_valid_reg || m_qperr_ready);
    wire [ SLOTS-1:0] qerr_clr = qerr_load ? qerr_onehot : NONE;
    wire [ SLOTS-1:0] c1_flush_set = c1_flush ? c1_onehot : NONE;

    // The pending report of an ended turn is dropped (a report in the output register is sent)
    omr_prio_enc #(
        .N(SLOTS)
    ) u_qerr_enc (
        .in        (qerr_pend_reg & ~end_vec),
        .out_valid (qerr_any),
        .out_idx   (qerr_idx),
        .out_onehot(qerr_onehot)
    );

    always @(posedge clk) begin
        if (rst) begin
            qerr_pend_reg  <= NONE;
            qerr_valid_reg <= 1'b0;
        end else begin
            qerr_pend_reg <= (qerr_pend_reg & ~qerr_clr & ~end_vec) | ld_stop_set | c1_flush_set;
            if (qerr_load) begin
                qerr_valid_reg <= 1'b1;
            end else if (m_qperr_ready) begin
                qerr_valid_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (ld_stop) begin
            qerr_len_reg[ld_done_slot] <= ld_len_err;
            qerr_fl_reg[ld_done_slot]  <= 1'b0;
        end
        if (c1_flush) begin
            qerr_fl_reg[c1_slot] <= 1'b1;
        end
        if (qerr_load) begin
            qerr_qpn_reg     <= sl_qpn[qerr_idx];
            qerr_len_out_reg <= qerr_len_reg[qerr_idx];
            qerr_fl_out_reg  <= qerr_fl_reg[qerr_idx];
        end
    end

    assign m_qperr_valid = qerr_valid_reg;
    assign m_qperr_qpn = qerr_qpn_reg;
    assign m_qperr_status = qerr_fl_out_reg  ? `OMR_CQS_WR_FLUSH_ERR :
                            qerr_len_out_reg ? `OMR_CQS_LOC_LEN_ERR  : `OMR_CQS_LOC_DMA_ERR;

endmodule

`default_nettype wire
