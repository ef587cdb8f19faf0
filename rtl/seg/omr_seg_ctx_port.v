// omr_seg_ctx_port: context cache port of the segmenter. Issues the word-6 writes that precede
// packets requesting an ACK (first), the slots' end-of-turn write-backs of words 6-8 (after
// every queued word-6 write) and the slots' context reads (tag = slot), each port step through a
// round-robin arbiter into the registered request; captures each context response (C1), decides
// the turn start (replay: a new replay_seq rewinds the position for Go-Back-N or sets up the one
// packet at una_psn for selective repeat; ready-to-send, SQ not drained, PSN window and segment
// limit) and runs the token-bucket refill (omr_seg_rate_refill) beside it. Keeps the rate-limiter
// tick. A new turn's read goes straight to the port when nothing else waits. C1 also gives the
// turn's SQ producer index (word 11) and service class (word 0).
// Latency: read request 1 cycle after the slot's request (or the hand-out); C1 results 1 cycle
// after the response; refilled tokens 4 cycles after C1.
// A turn a QP notice ended (c1_end at C1, ret_end at retire) takes no replay, goes no further
// than C1 (STOPPED) and writes nothing back.
// Handshakes: m_ctx_req valid/ready (registered, held until accepted); s_ctx_rsp_ready is
// always high (the segmenter has room for every response it asked for). wb_done and ret_nowr
// are one-hot pulses per slot: its write-back was accepted, or it retired without one.
`default_nettype none

`include "omr_defs.vh"

module omr_seg_ctx_port #(
    parameter QPN_W = 14,  // QP number width, 2..14
    parameter MAX_MTU = 4096,  // largest MTU in bytes, power of two, 256..4096
    parameter SLOTS = 16,  // segmenter slots, power of two, 2..32
    parameter SLOT_W = 4,  // log2(SLOTS)
    // Destination bundle of the packet commands: dmac, dip, vlan_en, vlan_tci, rqpn, sport, dscp
    parameter DEST_W  = `OMR_MAC_W + `OMR_IP_W + 1 + `OMR_VLAN_TCI_W + `OMR_QPN_FIELD_W +
        `OMR_UDP_PORT_W + 6
) (
    // Clock and reset
    input  wire                          clk,
    input  wire                          rst,
    // Slot requests and the retiring / reading slot's view
    input  wire [             SLOTS-1:0] retire_req,
    input  wire [             SLOTS-1:0] rd_req,
    output wire [            SLOT_W-1:0] ret_idx,
    output wire [            SLOT_W-1:0] rd_idx,
    input  wire                          ret_has_pkts,
    input  wire [             QPN_W-1:0] ret_qpn,
    // The retiring slot's turn was ended by a QP notice: it writes nothing back
    input  wire                          ret_end,
    input  wire [                 191:0] ret_words,
    input  wire [             QPN_W-1:0] rd_qpn,
    // Word-6 writes (before packets that request an ACK), and their acceptance
    input  wire                          s_w6_valid,
    output wire                          s_w6_ready,
    // A word-6 write is queued (offered or being dropped): write-backs and reads wait
    input  wire                          s_w6_pend,
    // The request register holds a word-6 write not yet accepted
    output wire                          w6_busy,
    input  wire [             QPN_W-1:0] s_w6_qpn,
    input  wire [                  63:0] s_w6_word,
    // The turn ends with the write's packet: words 6-8 are written (word 8 from the fields below
    // and the slot's token time and replay_seen), and the slot's turn end writes nothing more
    input  wire                          s_w6_turn_end,
    input  wire [            SLOT_W-1:0] s_w6_slot,
    input  wire [                   7:0] s_w6_ackcnt,
    input  wire [                  31:0] s_w6_tokens,
    input  wire [                  63:0] s_w6_word7,
    output wire                          w6_done,
    output wire [             SLOTS-1:0] ret_clr,
    output wire [             SLOTS-1:0] rd_clr,
    output wire [             SLOTS-1:0] wb_done,
    output wire [             SLOTS-1:0] ret_nowr,
    // New turn (direct read)
    input  wire                          new_valid,
    input  wire [             QPN_W-1:0] new_qpn,
    input  wire [            SLOT_W-1:0] new_slot,
    output wire                          rd_direct,
    // Context cache client
    output wire                          m_ctx_req_valid,
    input  wire                          m_ctx_req_ready,
    output wire [             QPN_W-1:0] m_ctx_req_qpn,
    output wire                          m_ctx_req_write,
    output wire [    `OMR_CTX_WORDS-1:0] m_ctx_req_wmask,
    output wire [        `OMR_CTX_W-1:0] m_ctx_req_wdata,
    output wire [    `OMR_CTX_TAG_W-1:0] m_ctx_req_tag,
    input  wire                          s_ctx_rsp_valid,
    output wire                          s_ctx_rsp_ready,
    input  wire [    `OMR_CTX_TAG_W-1:0] s_ctx_rsp_tag,
    input  wire [        `OMR_CTX_W-1:0] s_ctx_rsp_data,
    // C1: captured context of the responding slot, and the turn-start decision
    output wire                          c1_valid,
    output wire [            SLOT_W-1:0] c1_slot,
    input  wire [             QPN_W-1:0] c1_qpn,
    // The responding slot's turn was ended by a QP notice (STOPPED, whatever the line says)
    input  wire                          c1_end,
    output wire [    `OMR_SEG_IDX_W-1:0] c1_sq_pi,
    output wire [      `OMR_CLASS_W-1:0] c1_class,
    output wire                          c1_go,
    output wire                          c1_stop,
    // The turn found the QP in the error state with WQEs posted past sq_next (work posted to an
    // errored QP: a WR_FLUSH report)
    output wire                          c1_flush,
    output wire [`OMR_TURN_REASON_W-1:0] c1_reason,
    output wire [       `OMR_ADDR_W-1:0] c1_sq_base,
    output wire [                   3:0] c1_sq_log,
    output wire [        `OMR_PSN_W-1:0] c1_npsn,
    output wire [    `OMR_SEG_IDX_W-1:0] c1_sq_next,
    output wire [        `OMR_MSN_W-1:0] c1_ssn,
    output wire [    `OMR_MSG_LEN_W-1:0] c1_msg_off,
    output wire [                   4:0] c1_sge_idx,
    output wire [                   7:0] c1_ackcnt,
    output wire [        `OMR_PSN_W-1:0] c1_inflight,
    output wire [    `OMR_SEG_IDX_W-1:0] c1_segs_out,
    // Per-slot context configuration (written at C1), read at the slots the parent selects
    input  wire [            SLOT_W-1:0] es_slot,
    input  wire [            SLOT_W-1:0] wq_slot,
    input  wire [            SLOT_W-1:0] ld_slot,
    output wire [                   3:0] es_mtu_log,
    output wire [                   8:0] es_burst,
    output wire [                  15:0] es_rate,
    output wire                          es_vlan_en,
    output wire [            DEST_W-1:0] es_dest,
    output wire [       `OMR_ADDR_W-1:0] wq_sq_base,
    output wire [                   3:0] wq_sq_log,
    output wire [                   3:0] ld_mtu_log,
    output wire [                  15:0] ret_tok_time,
    output wire [ `OMR_REPLAY_SEQ_W-1:0] ret_seen,
    output wire                          es_sr,
    // The engine's selective-repeat replay at es_slot became a Go-Back-N rewind (its WQE kind)
    input  wire                          sr_rewind,
    input  wire [            SLOT_W-1:0] tn_slot,
    output wire [                   4:0] tn_tmo_code,
    // Refilled tokens
    output wire                          rf_valid,
    output wire [            SLOT_W-1:0] rf_slot,
    output wire [                  31:0] rf_tokens,
    // Configuration
    input  wire [                  15:0] cfg_rate_tick,
    input  wire [                  15:0] cfg_psn_window,
    input  wire [                  15:0] cfg_seg_limit
);

    localparam ADDR_W = `OMR_ADDR_W;
    localparam PSN_W = `OMR_PSN_W;
    localparam SQ_W = `OMR_SEG_IDX_W;
    localparam CLS_W = `OMR_CLASS_W;
    localparam MAX_MTU_LOG = $clog2(MAX_MTU);
    localparam [3:0] MTU_LOG_MIN = 4'd8;
    localparam [3:0] MTU_LOG_MAX = MAX_MTU_LOG[3:0];
    localparam RSQ_W = `OMR_REPLAY_SEQ_W;
    // Write masks over words 6, 7, 8: word 6 alone, word 8 alone, all three
    localparam [2:0] M3_W6 = 3'b001;
    localparam [2:0] M3_W8 = 3'b100;
    localparam [2:0] M3_ALL = 3'b111;
    localparam [SLOTS-1:0] ONE = {{(SLOTS - 1) {1'b0}}, 1'b1};

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (SLOTS != (1 << SLOT_W) || SLOTS < 2 || SLOTS > 32) begin : g_bad_slots
            omr_param_error_seg_ctx_port_slots u_error ();
        end
        if (QPN_W < 2 || QPN_W > 14) begin : g_bad_qpn_w
            omr_param_error_seg_ctx_port_qpn_w u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Rate-limiter tick
    // ---------------------------------------------------------------------------------------------
    reg  [15:0] tick_cnt_reg;
    reg  [15:0] now_tick_reg;
    wire [16:0] tick_period = (cfg_rate_tick == 16'd0) ? 17'd256 : {1'b0, cfg_rate_tick};
    wire        tick = ({1'b0, tick_cnt_reg} + 17'd1 >= tick_period);

    always @(posedge clk) begin
        if (rst) begin
            tick_cnt_reg <= 16'd0;
            now_tick_reg <= 16'd0;
        end else if (tick) begin
            tick_cnt_reg <= 16'd0;
            now_tick_reg <= now_tick_reg + 16'd1;
        end else begin
            tick_cnt_reg <= tick_cnt_reg + 16'd1;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Request port: word-6 writes first, then write-backs of retiring slots (only once no word-6
    // write is queued, so a QP's turn-end write follows its word-6 writes), then context reads
    // ---------------------------------------------------------------------------------------------
    wire [ SLOTS-1:0] ret_grant;
    wire              ret_valid;
    wire [ SLOTS-1:0] rd_grant;
    wire              rd_valid;
    wire              ret_write;  // the retiring slot writes back (packets sent, or a replay taken)
    wire [       2:0] ret_mask3;

    reg               ctx_out_valid_reg;
    reg               ctx_out_write_reg;
    reg               ctx_out_w6_reg;
    reg  [       2:0] ctx_out_mask3_reg;
    reg  [ QPN_W-1:0] ctx_out_qpn_reg;
    reg  [SLOT_W-1:0] ctx_out_slot_reg;
    reg  [     191:0] ctx_out_words_reg;
    wire [      63:0] w6_word8;  // word 8 of a turn-end word-6 write

    wire              ctx_fire = m_ctx_req_valid && m_ctx_req_ready;
    wire              ctx_load_ok = !ctx_out_valid_reg || m_ctx_req_ready;
    wire              w6_accept = s_w6_valid && ctx_load_ok;
    wire              ret_wr_ok = ctx_load_ok && !s_w6_pend;
    wire              ret_accept = ret_valid && (!ret_write || ret_wr_ok);
    wire              port_busy = s_w6_pend || (ret_valid && ret_write);
    wire              rd_accept = rd_valid && ctx_load_ok && !port_busy;
    assign rd_direct  = new_valid && ctx_load_ok && !port_busy && !rd_valid;
    assign s_w6_ready = w6_accept;

    omr_arb_rr #(
        .N(SLOTS)
    ) u_retire_arb (
        .clk        (clk),
        .rst        (rst),
        .req        (retire_req),
        .accept     (ret_accept),
        .grant      (ret_grant),
        .grant_valid(ret_valid),
        .grant_idx  (ret_idx)
    );

    omr_arb_rr #(
        .N(SLOTS)
    ) u_ctx_rd_arb (
        .clk        (clk),
        .rst        (rst),
        .req        (rd_req),
        .accept     (rd_accept),
        .grant      (rd_grant),
        .grant_valid(rd_valid),
        .grant_idx  (rd_idx)
    );

    always @(posedge clk) begin
        if (rst) begin
            ctx_out_valid_reg <= 1'b0;
        end else if (ctx_load_ok) begin
            ctx_out_valid_reg <= w6_accept || (ret_accept && ret_write) || rd_accept || rd_direct;
        end
    end

    always @(posedge clk) begin
        if (w6_accept) begin
            ctx_out_write_reg <= 1'b1;
            ctx_out_w6_reg <= 1'b1;
            ctx_out_mask3_reg <= s_w6_turn_end ? M3_ALL : M3_W6;
            ctx_out_qpn_reg <= s_w6_qpn;
            ctx_out_words_reg <= s_w6_turn_end ? {w6_word8, s_w6_word7, s_w6_word} :
                {128'd0, s_w6_word};
        end else if (ret_accept && ret_write) begin
            ctx_out_write_reg <= 1'b1;
            ctx_out_w6_reg    <= 1'b0;
            ctx_out_mask3_reg <= ret_mask3;
            ctx_out_qpn_reg   <= ret_qpn;
            ctx_out_slot_reg  <= ret_idx;
            ctx_out_words_reg <= ret_words;
        end else if (ctx_load_ok && rd_accept) begin
            ctx_out_write_reg <= 1'b0;
            ctx_out_w6_reg    <= 1'b0;
            ctx_out_qpn_reg   <= rd_qpn;
            ctx_out_slot_reg  <= rd_idx;
        end else if (rd_direct) begin
            ctx_out_write_reg <= 1'b0;
            ctx_out_w6_reg    <= 1'b0;
            ctx_out_qpn_reg   <= new_qpn;
            ctx_out_slot_reg  <= new_slot;
        end
    end

    assign m_ctx_req_valid = ctx_out_valid_reg;
    assign m_ctx_req_qpn = ctx_out_qpn_reg;
    assign m_ctx_req_write = ctx_out_write_reg;
    assign m_ctx_req_wmask = ctx_out_write_reg ?
        ({{(`OMR_CTX_WORDS - 3) {1'b0}}, ctx_out_mask3_reg} << `OMR_CTXW_REQ_POS) :
        {`OMR_CTX_WORDS{1'b0}};
    assign m_ctx_req_wdata = {
        {(`OMR_CTX_W - 576) {1'b0}}, ctx_out_words_reg, {(`OMR_CTX_NPSN_LSB) {1'b0}}
    };
    assign m_ctx_req_tag = {{(`OMR_CTX_TAG_W - SLOT_W) {1'b0}}, ctx_out_slot_reg};

    assign ret_clr = ret_accept ? ret_grant : {SLOTS{1'b0}};
    assign rd_clr = rd_accept ? rd_grant : {SLOTS{1'b0}};
    // Turn done may go once the write-back is accepted, or at once without one
    wire wb_fire = ctx_fire && ctx_out_write_reg && !ctx_out_w6_reg;
    assign wb_done  = wb_fire ? (ONE << ctx_out_slot_reg) : {SLOTS{1'b0}};
    assign ret_nowr = (ret_accept && !ret_write) ? ret_grant : {SLOTS{1'b0}};
    assign w6_done  = ctx_fire && ctx_out_w6_reg;
    assign w6_busy  = ctx_out_valid_reg && ctx_out_w6_reg;

    // ---------------------------------------------------------------------------------------------
    // C1: capture the fields of the response; the window differences are taken at capture
    // ---------------------------------------------------------------------------------------------
    reg               c1_valid_reg;
    reg  [SLOT_W-1:0] c1_slot_reg;
    reg  [       2:0] c1_state_reg;
    reg  [       2:0] c1_mtu_reg;
    reg  [       7:0] c1_burst_reg;
    reg               c1_vlan_en_reg;
    reg  [      15:0] c1_vlan_tci_reg;
    reg  [      47:0] c1_dmac_reg;
    reg  [      15:0] c1_sport_reg;
    reg  [      31:0] c1_dip_reg;
    reg  [      23:0] c1_rqpn_reg;
    reg  [       5:0] c1_dscp_reg;
    reg  [ADDR_W-1:0] c1_sq_base_reg;
    reg  [       3:0] c1_sq_log_reg;
    reg  [      15:0] c1_rate_reg;
    reg  [ PSN_W-1:0] c1_npsn_reg;
    reg  [  SQ_W-1:0] c1_sq_next_reg;
    reg  [      23:0] c1_ssn_reg;
    reg  [      31:0] c1_msg_off_reg;
    reg  [       4:0] c1_sge_idx_reg;
    reg  [       7:0] c1_ackcnt_reg;
    reg  [      15:0] c1_tok_time_reg;
    reg  [      15:0] c1_now_reg;
    reg  [ PSN_W-1:0] c1_inflight_reg;
    reg  [  SQ_W-1:0] c1_segs_out_reg;
    reg  [       4:0] c1_tmo_reg;
    reg  [  SQ_W-1:0] c1_sq_pi_reg;
    reg  [ CLS_W-1:0] c1_class_reg;
    // Replay inputs: replay_seq (ACK handling) against replay_seen (segmenter), the window's
    // oldest position and the PSN offset of una_psn inside the WQE at sq_done
    reg               c1_rpl_new_reg;
    reg  [ RSQ_W-1:0] c1_rpl_seq_reg;
    reg               c1_sr_mode_reg;
    reg  [ PSN_W-1:0] c1_una_reg;
    reg  [  SQ_W-1:0] c1_sq_done_reg;
    reg  [      23:0] c1_msn_done_reg;
    reg  [ PSN_W-1:0] c1_pkt_off_reg;
    reg               c1_fence_reg;  // word 8's Read fence
    reg               c1_rnr_reg;  // word 15's RNR NAK count is not 0 (no progress since one)

    wire [ PSN_W-1:0] rsp_npsn = s_ctx_rsp_data[`OMR_CTX_NPSN_LSB+:PSN_W];
    wire [ PSN_W-1:0] rsp_una = s_ctx_rsp_data[`OMR_CTX_UNA_PSN_LSB+:PSN_W];
    wire [  SQ_W-1:0] rsp_sq_next = s_ctx_rsp_data[`OMR_CTX_SQ_NEXT_LSB+:SQ_W];
    wire [  SQ_W-1:0] rsp_sq_done = s_ctx_rsp_data[`OMR_CTX_SQ_DONE_LSB+:SQ_W];
    wire [ PSN_W-1:0] rsp_una_wqe = s_ctx_rsp_data[`OMR_CTX_UNA_WQE_PSN_LSB+:PSN_W];
    wire [ RSQ_W-1:0] rsp_rpl_seq = s_ctx_rsp_data[`OMR_CTX_REPLAY_SEQ_LSB+:RSQ_W];
    wire [ RSQ_W-1:0] rsp_rpl_seen = s_ctx_rsp_data[`OMR_CTX_REPLAY_SEEN_LSB+:RSQ_W];

    assign s_ctx_rsp_ready = 1'b1;

    always @(posedge clk) begin
        if (rst) begin
            c1_valid_reg <= 1'b0;
        end else begin
            c1_valid_reg <= s_ctx_rsp_valid;
        end
    end

    always @(posedge clk) begin
        if (s_ctx_rsp_valid) begin
            c1_slot_reg     <= s_ctx_rsp_tag[SLOT_W-1:0];
            c1_state_reg    <= s_ctx_rsp_data[`OMR_CTX_STATE_LSB+:3];
            c1_mtu_reg      <= s_ctx_rsp_data[`OMR_CTX_MTU_LSB+:3];
            c1_burst_reg    <= s_ctx_rsp_data[`OMR_CTX_BURST_LSB+:8];
            c1_vlan_en_reg  <= s_ctx_rsp_data[`OMR_CTX_VLAN_EN_LSB];
            c1_vlan_tci_reg <= s_ctx_rsp_data[`OMR_CTX_VLAN_TCI_LSB+:16];
            c1_dmac_reg     <= s_ctx_rsp_data[`OMR_CTX_DMAC_LSB+:48];
            c1_sport_reg    <= s_ctx_rsp_data[`OMR_CTX_SPORT_LSB+:16];
            c1_dip_reg      <= s_ctx_rsp_data[`OMR_CTX_DIP_LSB+:32];
            c1_rqpn_reg     <= s_ctx_rsp_data[`OMR_CTX_RQPN_LSB+:24];
            c1_dscp_reg     <= s_ctx_rsp_data[`OMR_CTX_DSCP_LSB+:6];
            c1_sq_base_reg  <= s_ctx_rsp_data[`OMR_CTX_SQ_BASE_LSB+:48];
            c1_sq_log_reg   <= s_ctx_rsp_data[`OMR_CTX_SQ_LOG_LSB+:4];
            c1_rate_reg     <= s_ctx_rsp_data[`OMR_CTX_RATE_LSB+:16];
            c1_npsn_reg     <= rsp_npsn;
            c1_sq_next_reg  <= rsp_sq_next;
            c1_ssn_reg      <= s_ctx_rsp_data[`OMR_CTX_SSN_LSB+:24];
            c1_msg_off_reg  <= s_ctx_rsp_data[`OMR_CTX_MSG_OFF_LSB+:32];
            c1_sge_idx_reg  <= s_ctx_rsp_data[`OMR_CTX_SGE_IDX_LSB+:5];
            c1_ackcnt_reg   <= s_ctx_rsp_data[`OMR_CTX_ACKCNT_LSB+:8];
            c1_tok_time_reg <= s_ctx_rsp_data[`OMR_CTX_TOKEN_TIME_LSB+:16];
            c1_now_reg      <= now_tick_reg;
            c1_inflight_reg <= rsp_npsn - rsp_una;
            c1_segs_out_reg <= rsp_sq_next - rsp_sq_done;
            c1_tmo_reg      <= s_ctx_rsp_data[`OMR_CTX_TIMEOUT_LSB+:5];
            c1_sq_pi_reg    <= s_ctx_rsp_data[`OMR_CTX_SQ_PI_LSB+:SQ_W];
            c1_class_reg    <= s_ctx_rsp_data[`OMR_CTX_CLASS_LSB+:CLS_W];
            c1_rpl_new_reg  <= (rsp_rpl_seq != rsp_rpl_seen);
            c1_rpl_seq_reg  <= rsp_rpl_seq;
            c1_sr_mode_reg  <= s_ctx_rsp_data[`OMR_CTX_RETX_MODE_LSB];
            c1_una_reg      <= rsp_una;
            c1_sq_done_reg  <= rsp_sq_done;
            c1_msn_done_reg <= s_ctx_rsp_data[`OMR_CTX_MSN_DONE_LSB+:24];
            c1_pkt_off_reg  <= rsp_una - rsp_una_wqe;
            c1_fence_reg    <= s_ctx_rsp_data[`OMR_CTX_RD_FENCE_BIT];
            c1_rnr_reg      <= (s_ctx_rsp_data[`OMR_CTX_RNR_CNT_LSB+:3] != 3'd0);
        end
    end

    // Rate-limiter refill runs beside C1 and delivers the slot's tokens 4 cycles after it
    omr_seg_rate_refill #(
        .TAG_W(SLOT_W)
    ) u_rate_refill (
        .clk         (clk),
        .rst         (rst),
        .s_valid     (s_ctx_rsp_valid),
        .s_tag       (s_ctx_rsp_tag[SLOT_W-1:0]),
        .s_tokens    (s_ctx_rsp_data[`OMR_CTX_TOKENS_LSB+:32]),
        .s_token_time(s_ctx_rsp_data[`OMR_CTX_TOKEN_TIME_LSB+:16]),
        .s_rate      (s_ctx_rsp_data[`OMR_CTX_RATE_LSB+:16]),
        .s_bucket    (s_ctx_rsp_data[`OMR_CTX_BUCKET_LSB+:16]),
        .s_now       (now_tick_reg),
        .m_valid     (rf_valid),
        .m_tag       (rf_slot),
        .m_tokens    (rf_tokens)
    );

    // ---------------------------------------------------------------------------------------------
    // C1 replay: a replay_seq the segmenter has not seen, with packets outstanding, restarts the
    // position at una_psn inside the WQE at sq_done (message offset = PSN offset x MTU; the WQE
    // loader finds the SGE). Go-Back-N keeps it (the turn goes on from there); selective repeat
    // sends that one packet (burst 1) and writes back only word 8, so the saved position of words
    // 6 and 7 is where the next turn goes on; a selective-repeat replay after an RNR NAK, with
    // the Read fence set, or whose WQE is of a kind the responder discards out of sequence (the
    // engine's sr_rewind), is a Go-Back-N rewind. Without packets outstanding only replay_seen
    // moves. A QP not in ready-to-send takes no replay.
    // ---------------------------------------------------------------------------------------------
    wire [3:0] mtu_log_raw = {1'b0, c1_mtu_reg} + 4'd7;
    wire [3:0] c1_mtu_log = (mtu_log_raw < MTU_LOG_MIN) ? MTU_LOG_MIN :
        ((mtu_log_raw > MTU_LOG_MAX) ? MTU_LOG_MAX : mtu_log_raw);
    wire [15:0] qpn16 = {{(16 - QPN_W) {1'b0}}, c1_qpn};
    wire rts = (c1_state_reg == `OMR_QPS_RTS) && !c1_end;
    wire rpl = rts && c1_rpl_new_reg && (c1_inflight_reg != {PSN_W{1'b0}});
    // A replay after an RNR NAK rewinds as Go-Back-N in both modes: the responder discarded
    // every packet behind the one it refused. So does a replay with the Read fence set: the Read
    // sent last is outstanding behind una_psn, and the responder discarded its out-of-sequence
    // READ_REQ after a loss; the rewind sends the Read again and sets the fence again (a
    // one-packet replay would leave the fence to a turn that goes on behind the Read).
    wire rpl_sr = rpl && c1_sr_mode_reg && !c1_rnr_reg && !c1_fence_reg;
    wire rpl_seen_only = rts && c1_rpl_new_reg && !rpl;
    wire [SQ_W-1:0] e_sq_next = rpl ? c1_sq_done_reg : c1_sq_next_reg;
    wire [PSN_W-1:0] e_inflight = rpl ? {PSN_W{1'b0}} : c1_inflight_reg;
    wire [SQ_W-1:0] e_segs_out = rpl ? {SQ_W{1'b0}} : c1_segs_out_reg;
    wire [31:0] rpl_msg_off = {8'd0, c1_pkt_off_reg} << c1_mtu_log;

    // ---------------------------------------------------------------------------------------------
    // C1 decision: the turn goes on to its first WQE request, or ends at once
    // ---------------------------------------------------------------------------------------------
    wire drained = (e_sq_next == c1_sq_pi_reg);
    wire window_ok = (cfg_psn_window == 16'd0) || (e_inflight < {8'd0, cfg_psn_window});
    wire segs_ok = (cfg_seg_limit == 16'd0) || (e_segs_out < cfg_seg_limit);
    // Read fence: the Read sent last is not released yet (a replay has moved sq_next to sq_done)
    wire fence_ok = !c1_fence_reg || (e_sq_next == c1_sq_done_reg);
    reg [`OMR_TURN_REASON_W-1:0] reason;

    always @* begin
        if (!rts) begin
            reason = `OMR_TURN_STOPPED;
        end else if (drained) begin
            reason = `OMR_TURN_DRAINED;
        end else if (!(window_ok && segs_ok && fence_ok)) begin
            reason = `OMR_TURN_WINDOW;
        end else begin
            reason = `OMR_TURN_DRAINED;
        end
    end

    assign c1_valid   = c1_valid_reg;
    assign c1_slot    = c1_slot_reg;
    assign c1_go      = c1_valid_reg && rts && !drained && window_ok && segs_ok && fence_ok;
    assign c1_stop    = c1_valid_reg && !rts;
    assign c1_flush   = c1_valid_reg && (c1_state_reg == `OMR_QPS_ERROR) && !drained && !c1_end;
    assign c1_reason  = reason;
    assign c1_sq_base = c1_sq_base_reg;
    assign c1_sq_pi   = c1_sq_pi_reg;
    assign c1_class   = c1_class_reg;
    assign c1_sq_log  = c1_sq_log_reg;

    wire [15:0] c1_sport = (c1_sport_reg != 16'd0) ? c1_sport_reg :
        (`OMR_UDP_SPORT_BASE | {2'b00, qpn16[13:0]});

    // ---------------------------------------------------------------------------------------------
    // Per-slot context configuration, written from C1 (datapath, no reset)
    // ---------------------------------------------------------------------------------------------
    reg [3:0] cf_mtu_log[0:SLOTS-1];
    reg [8:0] cf_burst[0:SLOTS-1];
    reg [15:0] cf_rate[0:SLOTS-1];
    reg cf_vlan_en[0:SLOTS-1];
    reg [DEST_W-1:0] cf_dest[0:SLOTS-1];
    reg [ADDR_W-1:0] cf_sq_base[0:SLOTS-1];
    reg [3:0] cf_sq_log[0:SLOTS-1];
    reg [15:0] cf_tok_time[0:SLOTS-1];
    reg [RSQ_W-1:0] cf_seen[0:SLOTS-1];
    reg cf_sr[0:SLOTS-1];  // selective-repeat replay turn: one packet, only word 8 written
    reg cf_wr8[0:SLOTS-1];  // write back even without packets (Go-Back-N rewind, replay_seen)
    // The turn's words 6-8 went with the word-6 write of its last packet: no write-back
    reg cf_wb_sent[0:SLOTS-1];
    reg [4:0] cf_tmo[0:SLOTS-1];

    always @(posedge clk) begin
        if (c1_valid_reg) begin
            cf_mtu_log[c1_slot_reg] <= c1_mtu_log;
            cf_burst[c1_slot_reg] <= (c1_burst_reg == 8'd0) ? 9'd256 : {1'b0, c1_burst_reg};
            cf_rate[c1_slot_reg] <= c1_rate_reg;
            cf_vlan_en[c1_slot_reg] <= c1_vlan_en_reg;
            cf_dest[c1_slot_reg] <= {
                c1_dmac_reg,
                c1_dip_reg,
                c1_vlan_en_reg,
                c1_vlan_tci_reg,
                c1_rqpn_reg,
                c1_sport,
                c1_dscp_reg
            };
            cf_sq_base[c1_slot_reg] <= c1_sq_base_reg;
            cf_sq_log[c1_slot_reg] <= c1_sq_log_reg;
            cf_tok_time[c1_slot_reg] <= (c1_rate_reg == 16'd0) ? c1_tok_time_reg : c1_now_reg;
            cf_seen[c1_slot_reg] <= c1_rpl_seq_reg;
            cf_sr[c1_slot_reg] <= rpl_sr;
            cf_wr8[c1_slot_reg] <= (rpl && !rpl_sr) || rpl_seen_only;
            cf_tmo[c1_slot_reg] <= c1_tmo_reg;
            cf_wb_sent[c1_slot_reg] <= 1'b0;
        end
        // After C1: the slot's turn-end write was accepted, and its new turn's read (which
        // writes C1) is accepted only after it
        if (w6_accept && s_w6_turn_end) begin
            cf_wb_sent[s_w6_slot] <= 1'b1;
        end
        // After C1 (a slot is at C1 or in the engine, never both)
        if (sr_rewind) begin
            cf_sr[es_slot] <= 1'b0;
        end
    end

    assign es_mtu_log = cf_mtu_log[es_slot];
    assign es_burst = cf_burst[es_slot];
    assign es_rate = cf_rate[es_slot];
    assign es_vlan_en = cf_vlan_en[es_slot];
    assign es_dest = cf_dest[es_slot];
    assign wq_sq_base = cf_sq_base[wq_slot];
    assign wq_sq_log = cf_sq_log[wq_slot];
    assign ld_mtu_log = cf_mtu_log[ld_slot];
    assign w6_word8 = {
        s_w6_ackcnt, 5'd0, 1'b0, cf_seen[s_w6_slot], cf_tok_time[s_w6_slot], s_w6_tokens
    };
    assign ret_tok_time = cf_tok_time[ret_idx];
    assign ret_seen = cf_seen[ret_idx];
    // A slot whose turn-end write went with its last word-6 write retires once that write has
    // been accepted (until then the flag is clear and the write-back waits behind the word-6
    // FIFO), so its turn done still follows the write
    assign ret_write = !cf_wb_sent[ret_idx] && (ret_has_pkts || cf_wr8[ret_idx]) && !ret_end;
    assign ret_mask3 = cf_sr[ret_idx] ? M3_W8 : M3_ALL;
    assign es_sr = cf_sr[es_slot];
    assign tn_tmo_code = cf_tmo[tn_slot];
    assign c1_npsn = rpl ? c1_una_reg : c1_npsn_reg;
    assign c1_sq_next = e_sq_next;
    assign c1_ssn = rpl ? c1_msn_done_reg : c1_ssn_reg;
    assign c1_msg_off = rpl ? rpl_msg_off : c1_msg_off_reg;
    assign c1_sge_idx = rpl ? 5'd0 : c1_sge_idx_reg;
    assign c1_ackcnt = c1_ackcnt_reg;
    assign c1_inflight = e_inflight;
    assign c1_segs_out = e_segs_out;

    // The context line carries other units' words; only the fields above are used here
    wire unused_ok = &{1'b0, ret_valid, rd_valid, qpn16[15:14], s_ctx_rsp_tag, s_ctx_rsp_data};

endmodule

`default_nettype wire
