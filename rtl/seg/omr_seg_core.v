// omr_seg_core: WQE and packet path of the segmenter. The WQE loader (omr_seg_wqe_loader) takes
// the descriptor cache's responses into the slot's WQE fields, the SGE RAM and the first
// packet's plan; a round-robin arbiter hands slots whose WQE is loaded and whose tokens are
// refilled to the packet engine (omr_seg_engine), which reads the slot's position from the
// position table (omr_seg_pos) and saves it back at the end of each service. The table also
// gives the context write-back words, the next WQE index and the turn-done fields.
// Latency: WQE response to loader done 2 cycles after its last SGE; done to the engine's LOAD 2
// cycles (flag, arbiter); LOAD to the first packet command push 1 cycle (one slice).
// Handshakes: s_wqe_rsp valid/ready; pushes into FIFOs whose room is registered; eng_clr and
// the loader results are per-cycle pulses to the parent's slot flags.
`default_nettype none

`include "omr_defs.vh"

module omr_seg_core #(
    parameter QPN_W   = 14,  // QP number width, 2..14
    parameter SLOTS   = 16,  // segmenter slots, power of two, 2..32
    parameter SLOT_W  = 4,   // log2(SLOTS)
    parameter DEST_W  = 8,   // destination bundle bits of the packet command
    parameter PKT_W   = 8,   // packet command record bits, word-6 hold in bit 0
    parameter SLICE_W = 8,   // gather slice record bits
    parameter W6_W    = 8    // word-6 write record bits
) (
    // Clock and reset
    input  wire                          clk,
    input  wire                          rst,
    // WQE response from the descriptor cache
    input  wire                          s_wqe_rsp_valid,
    output wire                          s_wqe_rsp_ready,
    input  wire [    `OMR_DMA_TAG_W-1:0] s_wqe_rsp_tag,
    input  wire                          s_wqe_rsp_hit,
    input  wire                          s_wqe_rsp_err,
    input  wire [        `OMR_SEG_W-1:0] s_wqe_rsp_seg,
    input  wire                          s_wqe_rsp_last,
    // Loader: slot being loaded, its context values, and the result per WQE
    output wire [            SLOT_W-1:0] ld_slot,
    input  wire [                   3:0] ld_mtu_log,
    input  wire [    `OMR_SEG_IDX_W-1:0] ld_sq_pi,
    output wire                          ld_done,
    output wire [            SLOT_W-1:0] ld_done_slot,
    output wire                          ld_ok,
    output wire                          ld_retry,
    output wire                          ld_stop,
    output wire                          ld_len_err,
    // Engine: slots ready (WQE loaded, tokens refilled), slot served and its turn values
    input  wire [             SLOTS-1:0] eng_req,
    output wire [             SLOTS-1:0] eng_clr,
    output wire [            SLOT_W-1:0] eng_slot,
    // Slots whose turn a QP notice ended; the engine's pushes of an ended turn enter ended
    input  wire [             SLOTS-1:0] end_vec,
    output wire                          push_end,
    input  wire [             QPN_W-1:0] es_qpn,
    input  wire [            DEST_W-1:0] es_dest,
    input  wire [                   3:0] es_mtu_log,
    input  wire [                   8:0] es_burst,
    input  wire [                  15:0] es_rate,
    input  wire                          es_vlan_en,
    input  wire                          es_sr,
    // Position table writes from the turn start (C1) and the rate refill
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
    // A selective-repeat replay of the engine's slot (eng_slot) turned into a Go-Back-N rewind
    output wire                          sr_rewind,
    input  wire                          rf_valid,
    input  wire [            SLOT_W-1:0] rf_slot,
    input  wire [                  31:0] rf_tokens,
    // Position table views: write-back words, WQE request, turn done
    input  wire [            SLOT_W-1:0] ret_slot,
    input  wire [                  15:0] ret_tok_time,
    input  wire [ `OMR_REPLAY_SEQ_W-1:0] ret_seen,
    output wire [                 191:0] ret_words,
    output wire                          ret_has_pkts,
    input  wire [            SLOT_W-1:0] wq_slot,
    output wire [    `OMR_SEG_IDX_W-1:0] wq_sq_next,
    input  wire [            SLOT_W-1:0] tn_slot,
    output wire [    `OMR_SEG_IDX_W-1:0] tn_sq_next,
    output wire [                   8:0] tn_pkts,
    output wire [`OMR_TURN_REASON_W-1:0] tn_reason,
    // Packet command, gather slice and word-6 write pushes
    output wire                          pkt_push,
    input  wire                          pkt_room,
    output wire [             PKT_W-1:0] pkt_data,
    output wire                          slice_push,
    input  wire                          slice_room,
    output wire [           SLICE_W-1:0] slice_data,
    output wire                          w6_push,
    input  wire                          w6_room,
    output wire [              W6_W-1:0] w6_data,
    // End of service
    output wire                          save_valid,
    output wire                          save_next_wqe,
    output wire [`OMR_TURN_REASON_W-1:0] save_reason,
    output wire                          save_carry,
    // Configuration
    input  wire [                   7:0] cfg_ack_req_interval,
    input  wire [                  15:0] cfg_psn_window,
    input  wire [                  15:0] cfg_seg_limit
);

    localparam SQ_W = `OMR_SEG_IDX_W;
    localparam PSN_W = `OMR_PSN_W;
    localparam ADDR_W = `OMR_ADDR_W;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (SLOTS != (1 << SLOT_W) || SLOTS < 2 || SLOTS > 32) begin : g_bad_slots
            omr_param_error_seg_core_slots u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // WQE loader and SGE RAM (16 entries per slot, written by the loader, read by the engine)
    // ---------------------------------------------------------------------------------------------
    wire              sge_wr_en;
    wire [SLOT_W+3:0] sge_wr_addr;
    wire [      79:0] sge_wr_data;
    wire              sge_rd_en;
    wire [SLOT_W+3:0] sge_rd_addr;
    wire [      79:0] sge_rd_data;
    wire              ld_hit;
    wire              ld_err;
    wire              ld_rsp_err;
    wire              ld_len_bad;
    wire [      31:0] ld_sge_off;
    wire [       4:0] ld_sge_idx;
    wire [      31:0] ldv_msg_off;
    wire [  SQ_W-1:0] ldv_sq_next;
    wire [  SQ_W-1:0] ldv_segs_out;
    wire [       7:0] es_op;
    wire [       7:0] es_flags;
    wire [       2:0] es_nseg;
    wire [      31:0] es_len;
    wire [      63:0] es_raddr;
    wire [      31:0] es_rkey;
    wire [      31:0] es_imm;
    wire [ADDR_W-1:0] es_sge_addr;
    wire [      31:0] es_sge_avail;
    wire [      31:0] es_rem;
    wire              es_fits;
    wire              es_sq_more;
    wire              es_segs_ok;
    wire [  SQ_W-1:0] es_segs_after;
    wire [ PSN_W-1:0] es_psn_adv;

    omr_seg_wqe_loader #(
        .SLOTS (SLOTS),
        .SLOT_W(SLOT_W)
    ) u_loader (
        .clk            (clk),
        .rst            (rst),
        .s_wqe_rsp_valid(s_wqe_rsp_valid),
        .s_wqe_rsp_ready(s_wqe_rsp_ready),
        .s_wqe_rsp_tag  (s_wqe_rsp_tag),
        .s_wqe_rsp_hit  (s_wqe_rsp_hit),
        .s_wqe_rsp_err  (s_wqe_rsp_err),
        .s_wqe_rsp_seg  (s_wqe_rsp_seg),
        .s_wqe_rsp_last (s_wqe_rsp_last),
        .ld_slot        (ld_slot),
        .ld_msg_off     (ldv_msg_off),
        .ld_mtu_log     (ld_mtu_log),
        .ld_sq_next     (ldv_sq_next),
        .ld_sq_pi       (ld_sq_pi),
        .ld_segs_out    (ldv_segs_out),
        .sge_wr_en      (sge_wr_en),
        .sge_wr_addr    (sge_wr_addr),
        .sge_wr_data    (sge_wr_data),
        .done_valid     (ld_done),
        .done_slot      (ld_done_slot),
        .done_hit       (ld_hit),
        .done_err       (ld_err),
        .done_rsp_err   (ld_rsp_err),
        .done_len_err   (ld_len_bad),
        .done_sge_off   (ld_sge_off),
        .done_sge_idx   (ld_sge_idx),
        .es_slot        (eng_slot),
        .es_op          (es_op),
        .es_flags       (es_flags),
        .es_nseg        (es_nseg),
        .es_len         (es_len),
        .es_raddr       (es_raddr),
        .es_rkey        (es_rkey),
        .es_imm         (es_imm),
        .es_sge_addr    (es_sge_addr),
        .es_sge_avail   (es_sge_avail),
        .es_rem         (es_rem),
        .es_fits        (es_fits),
        .es_sq_more     (es_sq_more),
        .es_segs_ok     (es_segs_ok),
        .es_segs_after  (es_segs_after),
        .es_psn_adv     (es_psn_adv),
        .cfg_seg_limit  (cfg_seg_limit)
    );

    // A WQE is served when it hit and is valid; a miss retries the turn; a refill error or an
    // invalid WQE stops the QP
    assign ld_ok      = ld_done && ld_hit && !ld_err;
    assign ld_retry   = ld_done && !ld_hit && !ld_rsp_err;
    assign ld_stop    = ld_done && (ld_rsp_err || (ld_hit && ld_err));
    // the stop is a local length error (not a refill error or another failed check)
    assign ld_len_err = !ld_rsp_err && ld_len_bad;

    omr_ram_1r1w #(
        .WIDTH(80),
        .DEPTH(SLOTS * 16)
    ) u_sge_ram (
        .clk    (clk),
        .wr_en  (sge_wr_en),
        .wr_addr(sge_wr_addr),
        .wr_data(sge_wr_data),
        .rd_en  (sge_rd_en),
        .rd_addr(sge_rd_addr),
        .rd_data(sge_rd_data)
    );

    // ---------------------------------------------------------------------------------------------
    // Engine arbiter and position table
    // ---------------------------------------------------------------------------------------------
    wire [ SLOTS-1:0] eng_grant;
    wire              start_valid;
    wire [SLOT_W-1:0] start_slot;
    wire              start_ready;
    wire              start_fire = start_valid && start_ready;
    wire              save_msg_done;
    wire              save_rd_fence;
    wire [ PSN_W-1:0] save_npsn;
    wire [      23:0] save_ssn;
    wire [  SQ_W-1:0] save_sq_next;
    wire [      31:0] save_msg_off;
    wire [       4:0] save_sge_idx;
    wire [      31:0] save_sge_off;
    wire [      31:0] save_tokens;
    wire [       7:0] save_ackcnt;
    wire [       8:0] save_pkts;
    wire [ PSN_W-1:0] save_inflight;
    wire [ PSN_W-1:0] v_npsn;
    wire [      23:0] v_ssn;
    wire [  SQ_W-1:0] v_sq_next;
    wire [      31:0] v_msg_off;
    wire [       4:0] v_sge_idx;
    wire [      31:0] v_sge_off;
    wire [      31:0] v_tokens;
    wire [       7:0] v_ackcnt;
    wire [       8:0] v_pkts;
    wire [ PSN_W-1:0] v_inflight;

    omr_arb_rr #(
        .N(SLOTS)
    ) u_eng_arb (
        .clk        (clk),
        .rst        (rst),
        .req        (eng_req),
        .accept     (start_fire),
        .grant      (eng_grant),
        .grant_valid(start_valid),
        .grant_idx  (start_slot)
    );

    assign eng_clr = start_fire ? eng_grant : {SLOTS{1'b0}};

    omr_seg_pos #(
        .SLOTS (SLOTS),
        .SLOT_W(SLOT_W)
    ) u_pos (
        .clk          (clk),
        .c1_valid     (c1_valid),
        .c1_slot      (c1_slot),
        .c1_npsn      (c1_npsn),
        .c1_sq_next   (c1_sq_next),
        .c1_ssn       (c1_ssn),
        .c1_msg_off   (c1_msg_off),
        .c1_sge_idx   (c1_sge_idx),
        .c1_ackcnt    (c1_ackcnt),
        .c1_inflight  (c1_inflight),
        .c1_segs_out  (c1_segs_out),
        .c1_reason    (c1_reason),
        .ld_done      (ld_done),
        .ld_slot      (ld_done_slot),
        .ld_sge_off   (ld_sge_off),
        .ld_sge_idx   (ld_sge_idx),
        .ld_fail      (!ld_ok),
        .ld_retry     (ld_retry),
        .rf_valid     (rf_valid),
        .rf_slot      (rf_slot),
        .rf_tokens    (rf_tokens),
        .save_valid   (save_valid),
        .save_slot    (eng_slot),
        .save_msg_done(save_msg_done),
        .save_rd_fence(save_rd_fence),
        .save_reason  (save_reason),
        .save_npsn    (save_npsn),
        .save_ssn     (save_ssn),
        .save_sq_next (save_sq_next),
        .save_msg_off (save_msg_off),
        .save_sge_idx (save_sge_idx),
        .save_sge_off (save_sge_off),
        .save_tokens  (save_tokens),
        .save_ackcnt  (save_ackcnt),
        .save_pkts    (save_pkts),
        .save_inflight(save_inflight),
        .save_segs_out(es_segs_after),
        .es_slot      (eng_slot),
        .es_npsn      (v_npsn),
        .es_ssn       (v_ssn),
        .es_sq_next   (v_sq_next),
        .es_msg_off   (v_msg_off),
        .es_sge_idx   (v_sge_idx),
        .es_sge_off   (v_sge_off),
        .es_tokens    (v_tokens),
        .es_ackcnt    (v_ackcnt),
        .es_pkts      (v_pkts),
        .es_inflight  (v_inflight),
        .ret_slot     (ret_slot),
        .ret_tok_time (ret_tok_time),
        .ret_seen     (ret_seen),
        .ret_words    (ret_words),
        .ret_has_pkts (ret_has_pkts),
        .wq_slot      (wq_slot),
        .wq_sq_next   (wq_sq_next),
        .ldv_slot     (ld_slot),
        .ldv_msg_off  (ldv_msg_off),
        .ldv_sq_next  (ldv_sq_next),
        .ldv_segs_out (ldv_segs_out),
        .tn_slot      (tn_slot),
        .tn_sq_next   (tn_sq_next),
        .tn_pkts      (tn_pkts),
        .tn_reason    (tn_reason)
    );

    // ---------------------------------------------------------------------------------------------
    // Packet engine
    // ---------------------------------------------------------------------------------------------
    omr_seg_engine #(
        .QPN_W  (QPN_W),
        .SLOTS  (SLOTS),
        .SLOT_W (SLOT_W),
        .DEST_W (DEST_W),
        .PKT_W  (PKT_W),
        .SLICE_W(SLICE_W),
        .W6_W   (W6_W)
    ) u_engine (
        .clk                 (clk),
        .rst                 (rst),
        .start_valid         (start_valid),
        .start_ready         (start_ready),
        .start_slot          (start_slot),
        .eng_slot            (eng_slot),
        .end_vec             (end_vec),
        .push_end            (push_end),
        .v_qpn               (es_qpn),
        .v_dest              (es_dest),
        .v_mtu_log           (es_mtu_log),
        .v_burst             (es_burst),
        .v_rate              (es_rate),
        .v_vlan_en           (es_vlan_en),
        .v_op                (es_op),
        .v_flags             (es_flags),
        .v_nseg              (es_nseg),
        .v_len               (es_len),
        .v_raddr             (es_raddr),
        .v_rkey              (es_rkey),
        .v_imm               (es_imm),
        .v_rem0              (es_rem),
        .v_fits0             (es_fits),
        .v_sq_more0          (es_sq_more),
        .v_segs_ok0          (es_segs_ok),
        .v_psn_adv0          (es_psn_adv),
        .v_sge_addr          (es_sge_addr),
        .v_sge_avail         (es_sge_avail),
        .v_npsn              (v_npsn),
        .v_ssn               (v_ssn),
        .v_sq_next           (v_sq_next),
        .v_msg_off           (v_msg_off),
        .v_sge_idx           (v_sge_idx),
        .v_sge_off           (v_sge_off),
        .v_tokens            (v_tokens),
        .v_ackcnt            (v_ackcnt),
        .v_pkts              (v_pkts),
        .v_inflight          (v_inflight),
        .v_sr                (es_sr),
        .sr_rewind           (sr_rewind),
        .sge_rd_en           (sge_rd_en),
        .sge_rd_addr         (sge_rd_addr),
        .sge_rd_data         (sge_rd_data),
        .pkt_push            (pkt_push),
        .pkt_room            (pkt_room),
        .pkt_data            (pkt_data),
        .slice_push          (slice_push),
        .slice_room          (slice_room),
        .slice_data          (slice_data),
        .w6_push             (w6_push),
        .w6_room             (w6_room),
        .w6_data             (w6_data),
        .save_valid          (save_valid),
        .save_next_wqe       (save_next_wqe),
        .save_reason         (save_reason),
        .save_carry          (save_carry),
        .save_msg_done       (save_msg_done),
        .save_rd_fence       (save_rd_fence),
        .save_npsn           (save_npsn),
        .save_ssn            (save_ssn),
        .save_sq_next        (save_sq_next),
        .save_msg_off        (save_msg_off),
        .save_sge_idx        (save_sge_idx),
        .save_sge_off        (save_sge_off),
        .save_tokens         (save_tokens),
        .save_ackcnt         (save_ackcnt),
        .save_pkts           (save_pkts),
        .save_inflight       (save_inflight),
        .cfg_ack_req_interval(cfg_ack_req_interval),
        .cfg_psn_window      (cfg_psn_window)
    );

endmodule

`default_nettype wire
