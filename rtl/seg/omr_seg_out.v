// omr_seg_out: output stage of the segmenter. Packet-command, gather-slice and word-6 write
// FIFOs between the packet engine and the TX frame builder / the context port, the turn-done
// port to the scheduler (round-robin over the slots whose turn is over) and the timer arm of a
// turn that sent packets (a 2-entry FIFO to the retransmit timer wheel).
// Word-6 ordering: the engine pushes context word 6 (next PSN, sq_next, SSN after the packet)
// with every packet command that requests an ACK; the write goes to the context port at once,
// and that command is released on m_pkt only after the context cache has accepted the write
// (rel_cnt counts writes accepted, or dropped, whose command is still held), so the ACK
// handling's read of next_psn for that ACK, ordered after the write, is current. This cannot
// deadlock: the context cache accepts posted writes without waiting for the segmenter; a held
// command waits only for its own write; the commands and slices behind it wait only for it or
// for the TX frame builder. A slice is presented only once its command is presented or taken.
// QP notice: entries of the command, word-6 and arm FIFOs of the notice's QP are ended (not the
// head a stream presented in the previous cycle); an ended command is dropped at the head with
// its slices, an ended write unwritten, an ended arm unsent (omr_seg_end_fifo).
// Latency: FIFO entries are on the outputs 1 cycle after the push; turn done and its arm 1 cycle
// after the slot's request bit.
// Handshakes: valid/ready on every stream; room outputs are the FIFOs' registered s_ready; a
// turn done is taken only with room for its arm.
`default_nettype none

`include "omr_defs.vh"

module omr_seg_out #(
    parameter QPN_W   = 14,  // QP number width, 2..14
    parameter SLOTS   = 16,  // segmenter slots, power of two, 2..32
    parameter SLOT_W  = 4,   // log2(SLOTS)
    parameter PKT_W   = 8,   // packet command bits, QPN on top, the word-6 hold mark in bit 0
    parameter NSL_LSB = 1,   // position of the command's 5-bit slice count
    parameter SLICE_W = 8,   // gather slice bits
    parameter W6_W    = 8,   // word-6 write record bits
    parameter W6_QPN  = 0    // position of the word-6 write's QPN
) (
    // Clock and reset
    input  wire                          clk,
    input  wire                          rst,
    // QP notice served: end the queued entries of this QP
    input  wire                          end_valid,
    input  wire [             QPN_W-1:0] end_qpn,
    // Pushes from the packet engine; push_end: the engine's turn is ended, the entries with it
    input  wire                          push_end,
    input  wire                          pkt_push,
    output wire                          pkt_room,
    input  wire [             PKT_W-1:0] pkt_data,
    input  wire                          slice_push,
    output wire                          slice_room,
    input  wire [           SLICE_W-1:0] slice_data,
    input  wire                          w6_push,
    output wire                          w6_room,
    input  wire [              W6_W-1:0] w6_data,
    // Packet commands, gather slices, word-6 writes to the context port and their acceptance
    output wire                          m_pkt_valid,
    input  wire                          m_pkt_ready,
    output wire [             PKT_W-2:0] m_pkt_data,
    output wire                          m_slice_valid,
    input  wire                          m_slice_ready,
    output wire [           SLICE_W-1:0] m_slice_data,
    output wire                          m_w6_valid,
    input  wire                          m_w6_ready,
    output wire [              W6_W-1:0] m_w6_data,
    // A word-6 write is queued (ended or not): the context port's write-backs wait behind it
    output wire                          m_w6_pend,
    input  wire                          w6_done,
    // The context port's request register holds a word-6 write not yet accepted
    input  wire                          w6_busy,
    // Turn done: slot requests and the granted slot's view (v_end: its turn was ended, no arm)
    input  wire [             SLOTS-1:0] turn_req,
    output wire [            SLOT_W-1:0] tn_idx,
    output wire [             SLOTS-1:0] tn_clr,
    input  wire [             QPN_W-1:0] v_qpn,
    input  wire [    `OMR_SEG_IDX_W-1:0] v_sq_next,
    input  wire                          v_more,
    input  wire [      `OMR_CLASS_W-1:0] v_class,
    input  wire [                   8:0] v_pkts,
    input  wire [`OMR_TURN_REASON_W-1:0] v_reason,
    input  wire [                   4:0] v_tmo_code,
    input  wire                          v_end,
    output wire                          m_turn_valid,
    input  wire                          m_turn_ready,
    output wire [             QPN_W-1:0] m_turn_qpn,
    output wire [    `OMR_SEG_IDX_W-1:0] m_turn_sq_next,
    output wire                          m_turn_more,
    output wire [      `OMR_CLASS_W-1:0] m_turn_class,
    output wire [                   8:0] m_turn_pkts,
    output wire [`OMR_TURN_REASON_W-1:0] m_turn_reason,
    // Timer arm at the end of a turn that sent packets
    output wire                          m_tmr_arm_valid,
    input  wire                          m_tmr_arm_ready,
    output wire [             QPN_W-1:0] m_tmr_arm_qpn,
    output wire [                   4:0] m_tmr_arm_code
);

    localparam SLICE_DEPTH = 16;  // the most slices one packet can have
    localparam CMD_DEPTH = 4;  // packet commands and word-6 writes
    localparam ARM_DEPTH = 2;
    localparam REL_W = 3;  // counts 0..CMD_DEPTH
    localparam SLR_W = 6;  // released slices, -16..16 (two's complement)

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (SLOTS != (1 << SLOT_W) || SLOTS < 2 || SLOTS > 32) begin : g_bad_slots
            omr_param_error_seg_out_slots u_error ();
        end
        if (PKT_W < QPN_W + 7 || NSL_LSB < 1 || NSL_LSB + 5 > PKT_W - QPN_W || SLICE_W < 1 ||
            W6_W < 1 || W6_QPN + QPN_W > W6_W) begin : g_bad_widths
            omr_param_error_seg_out_widths u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Packet commands, held at a command that requests an ACK until its word-6 write is accepted.
    // An ended command is never presented: at the head it waits for its write like a held one
    // (so the writes and held commands stay matched in order), drops its slices once every
    // slice of the commands before it has been taken, then leaves.
    // ---------------------------------------------------------------------------------------------
    wire [PKT_W-1:0] pktf_m_data;
    wire             pktf_m_valid;
    wire             pktf_m_end;
    wire [      4:0] slicef_level;
    reg  [REL_W-1:0] rel_cnt_reg;
    reg  [SLR_W-1:0] sl_rel_reg;  // slices of taken commands not yet taken themselves
    reg  [      4:0] drop_cnt_reg;  // slices of the ended head dropped so far
    wire             head_hold = pktf_m_data[0];
    wire [      4:0] head_nsl = pktf_m_data[NSL_LSB+:5];
    wire             pkt_release = !head_hold || (rel_cnt_reg != {REL_W{1'b0}});
    wire             pkt_fire = m_pkt_valid && m_pkt_ready;
    wire             slicef_m_valid;
    wire             slice_fire = m_slice_valid && m_slice_ready;
    wire             head_ended = pktf_m_valid && pktf_m_end;
    wire             sl_rel_zero = (sl_rel_reg == {SLR_W{1'b0}});
    wire             drop_all = (drop_cnt_reg == head_nsl);
    wire             slice_drop = head_ended && sl_rel_zero && !drop_all && slicef_m_valid;
    wire             pkt_drop = head_ended && pkt_release && drop_all;

    // A head not presented in the previous cycle is not presented when the notice served in this
    // cycle ends it (its ended bit is set at the end of the cycle)
    reg              pkt_wait_reg;  // presented and not taken in the previous cycle
    wire             pkt_head_match = end_valid && (pktf_m_data[PKT_W-1-:QPN_W] == end_qpn);

    assign m_pkt_valid = pktf_m_valid && !pktf_m_end && pkt_release &&
        !(pkt_head_match && !pkt_wait_reg);
    assign m_pkt_data = pktf_m_data[PKT_W-1:1];

    omr_seg_end_fifo #(
        .WIDTH  (PKT_W),
        .DEPTH  (CMD_DEPTH),
        .QPN_W  (QPN_W),
        .QPN_LSB(PKT_W - QPN_W)
    ) u_pkt_fifo (
        .clk      (clk),
        .rst      (rst),
        .s_valid  (pkt_push),
        .s_ready  (pkt_room),
        .s_data   (pkt_data),
        .s_end    (push_end),
        .end_valid(end_valid),
        .end_qpn  (end_qpn),
        .head_keep(m_pkt_valid),
        .m_valid  (pktf_m_valid),
        .m_end    (pktf_m_end),
        .m_data   (pktf_m_data),
        .m_pop    (pkt_fire || pkt_drop)
    );

    // Slices wait in order behind their command: the released ones are those of taken commands
    // and of the presented head, so an ended command's slices are all still here when it drops
    wire [SLR_W-1:0] head_nsl_w = {{(SLR_W - 5) {1'b0}}, head_nsl};
    wire [SLR_W-1:0] sl_released = sl_rel_reg + (m_pkt_valid ? head_nsl_w : {SLR_W{1'b0}});
    wire             sl_any = !sl_released[SLR_W-1] && (sl_released != {SLR_W{1'b0}});

    assign m_slice_valid = slicef_m_valid && sl_any;

    omr_fifo_sync #(
        .WIDTH(SLICE_W),
        .DEPTH(SLICE_DEPTH)
    ) u_slice_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(slice_push),
        .s_ready(slice_room),
        .s_data (slice_data),
        .m_valid(slicef_m_valid),
        .m_ready((m_slice_ready && sl_any) || slice_drop),
        .m_data (m_slice_data),
        .level  (slicef_level)
    );

    always @(posedge clk) begin
        if (rst) begin
            pkt_wait_reg <= 1'b0;
            sl_rel_reg   <= {SLR_W{1'b0}};
            drop_cnt_reg <= 5'd0;
        end else begin
            pkt_wait_reg <= m_pkt_valid && !m_pkt_ready;
            sl_rel_reg <= sl_rel_reg + (pkt_fire ? head_nsl_w : {SLR_W{1'b0}}) -
                {{(SLR_W - 1) {1'b0}}, slice_fire};
            if (pkt_drop) begin
                drop_cnt_reg <= 5'd0;
            end else if (slice_drop) begin
                drop_cnt_reg <= drop_cnt_reg + 5'd1;
            end
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Word-6 writes. The head is offered to the context port unless it is ended, or ended by the
    // notice served in this cycle. An ended write leaves unwritten, only while no earlier write
    // waits in the context port's register, so writes accepted and dropped count in order.
    // ---------------------------------------------------------------------------------------------
    wire w6f_m_valid;
    wire w6f_m_end;
    wire w6_head_match = end_valid && (m_w6_data[W6_QPN+:QPN_W] == end_qpn);
    wire w6_drop = w6f_m_valid && w6f_m_end && !w6_busy;
    wire w6_fire = m_w6_valid && m_w6_ready;

    assign m_w6_valid = w6f_m_valid && !w6f_m_end && !w6_head_match;
    assign m_w6_pend  = w6f_m_valid;

    omr_seg_end_fifo #(
        .WIDTH  (W6_W),
        .DEPTH  (CMD_DEPTH),
        .QPN_W  (QPN_W),
        .QPN_LSB(W6_QPN)
    ) u_w6_fifo (
        .clk      (clk),
        .rst      (rst),
        .s_valid  (w6_push),
        .s_ready  (w6_room),
        .s_data   (w6_data),
        .s_end    (push_end),
        .end_valid(end_valid),
        .end_qpn  (end_qpn),
        .head_keep(1'b0),
        .m_valid  (w6f_m_valid),
        .m_end    (w6f_m_end),
        .m_data   (m_w6_data),
        .m_pop    (w6_fire || w6_drop)
    );

    // Writes accepted (or dropped) ahead of their command; at most CMD_DEPTH, as each write is
    // pushed with its command
    wire [REL_W-1:0] rel_inc = {{(REL_W - 1) {1'b0}}, w6_done} + {{(REL_W - 1) {1'b0}}, w6_drop};
    wire             rel_dec = (pkt_fire || pkt_drop) && head_hold;

    always @(posedge clk) begin
        if (rst) begin
            rel_cnt_reg <= {REL_W{1'b0}};
        end else begin
            rel_cnt_reg <= rel_cnt_reg + rel_inc - {{(REL_W - 1) {1'b0}}, rel_dec};
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Turn done
    // ---------------------------------------------------------------------------------------------
    wire [             SLOTS-1:0] tn_grant;
    wire                          tn_valid;
    reg                           tn_out_valid_reg;
    reg  [             QPN_W-1:0] tn_out_qpn_reg;
    reg  [    `OMR_SEG_IDX_W-1:0] tn_out_sq_next_reg;
    reg                           tn_out_more_reg;
    reg  [      `OMR_CLASS_W-1:0] tn_out_class_reg;
    reg  [                   8:0] tn_out_pkts_reg;
    reg  [`OMR_TURN_REASON_W-1:0] tn_out_reason_reg;
    wire                          arm_room;
    wire                          tn_load_ok = !tn_out_valid_reg || m_turn_ready;
    wire                          tn_accept = tn_valid && tn_load_ok && arm_room;

    omr_arb_rr #(
        .N(SLOTS)
    ) u_turn_arb (
        .clk        (clk),
        .rst        (rst),
        .req        (turn_req),
        .accept     (tn_accept),
        .grant      (tn_grant),
        .grant_valid(tn_valid),
        .grant_idx  (tn_idx)
    );

    always @(posedge clk) begin
        if (rst) begin
            tn_out_valid_reg <= 1'b0;
        end else if (tn_load_ok) begin
            tn_out_valid_reg <= tn_accept;
        end
    end

    always @(posedge clk) begin
        if (tn_accept) begin
            tn_out_qpn_reg     <= v_qpn;
            tn_out_sq_next_reg <= v_sq_next;
            tn_out_more_reg    <= v_more;
            tn_out_class_reg   <= v_class;
            tn_out_pkts_reg    <= v_pkts;
            tn_out_reason_reg  <= v_reason;
        end
    end

    assign m_turn_valid   = tn_out_valid_reg;
    assign m_turn_qpn     = tn_out_qpn_reg;
    assign m_turn_sq_next = tn_out_sq_next_reg;
    assign m_turn_more    = tn_out_more_reg;
    assign m_turn_class   = tn_out_class_reg;
    assign m_turn_pkts    = tn_out_pkts_reg;
    assign m_turn_reason  = tn_out_reason_reg;
    assign tn_clr         = tn_accept ? tn_grant : {SLOTS{1'b0}};

    // Arm of a turn that sent packets, with the QP's timeout code (an armed timer is left alone);
    // none for an ended turn
    wire armf_m_valid;
    wire armf_m_end;
    wire arm_fire = m_tmr_arm_valid && m_tmr_arm_ready;

    omr_seg_end_fifo #(
        .WIDTH  (QPN_W + 5),
        .DEPTH  (ARM_DEPTH),
        .QPN_W  (QPN_W),
        .QPN_LSB(5)
    ) u_arm_fifo (
        .clk      (clk),
        .rst      (rst),
        .s_valid  (tn_accept && (v_pkts != 9'd0) && !v_end),
        .s_ready  (arm_room),
        .s_data   ({v_qpn, v_tmo_code}),
        .s_end    (1'b0),
        .end_valid(end_valid),
        .end_qpn  (end_qpn),
        .head_keep(m_tmr_arm_valid),
        .m_valid  (armf_m_valid),
        .m_end    (armf_m_end),
        .m_data   ({m_tmr_arm_qpn, m_tmr_arm_code}),
        .m_pop    (arm_fire || (armf_m_valid && armf_m_end))
    );

    reg  arm_wait_reg;  // presented and not taken in the previous cycle
    wire arm_head_match = end_valid && (m_tmr_arm_qpn == end_qpn);

    always @(posedge clk) begin
        if (rst) begin
            arm_wait_reg <= 1'b0;
        end else begin
            arm_wait_reg <= m_tmr_arm_valid && !m_tmr_arm_ready;
        end
    end

    assign m_tmr_arm_valid = armf_m_valid && !armf_m_end && !(arm_head_match && !arm_wait_reg);

    wire unused_ok = &{1'b0, slicef_level};

endmodule

`default_nettype wire
