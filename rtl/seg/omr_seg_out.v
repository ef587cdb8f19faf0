// omr_seg_out: output stage of the segmenter. Packet-command, gather-slice and word-6 write
// FIFOs between the packet engine and the TX frame builder / the context port, the turn-done
// port to the scheduler (round-robin over the slots whose turn is over) and the timer arm of a
// turn that sent packets (a 2-entry FIFO to the retransmit timer wheel).
// Word-6 ordering: the engine pushes context word 6 (next PSN, sq_next, SSN after the packet)
// with every packet command that requests an ACK; the write goes to the context port at once,
// and that command is released on m_pkt only after the context cache has accepted the write
// (w6_done; rel_cnt counts writes accepted whose command is still held), so the ACK handling's
// read of next_psn for that ACK, ordered after the write by the context cache, is current. This
// cannot deadlock: the context cache accepts posted writes without waiting for the segmenter; a
// held command waits only for its own write; the commands and slices behind it wait only for it
// or for the TX frame builder.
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
    parameter PKT_W   = 8,   // packet command bits, the word-6 hold mark in bit 0
    parameter SLICE_W = 8,   // gather slice bits
    parameter W6_W    = 8    // word-6 write record bits
) (
    // Clock and reset
    input  wire                          clk,
    input  wire                          rst,
    // Pushes from the packet engine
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
    input  wire                          w6_done,
    // Turn done: slot requests and the granted slot's view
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

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (SLOTS != (1 << SLOT_W) || SLOTS < 2 || SLOTS > 32) begin : g_bad_slots
            omr_param_error_seg_out_slots u_error ();
        end
        if (PKT_W < 2 || SLICE_W < 1 || W6_W < 1) begin : g_bad_widths
            omr_param_error_seg_out_widths u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Packet commands, held at a command that requests an ACK until its word-6 write is accepted
    // ---------------------------------------------------------------------------------------------
    wire [PKT_W-1:0] pktf_m_data;
    wire             pktf_m_valid;
    wire [      2:0] pktf_level;
    wire [      4:0] slicef_level;
    wire [      2:0] w6f_level;
    reg  [REL_W-1:0] rel_cnt_reg;
    wire             head_hold = pktf_m_data[0];
    wire             pkt_release = !head_hold || (rel_cnt_reg != {REL_W{1'b0}});
    wire             pkt_fire = m_pkt_valid && m_pkt_ready;

    omr_fifo_sync #(
        .WIDTH(PKT_W),
        .DEPTH(CMD_DEPTH)
    ) u_pkt_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(pkt_push),
        .s_ready(pkt_room),
        .s_data (pkt_data),
        .m_valid(pktf_m_valid),
        .m_ready(m_pkt_ready && pkt_release),
        .m_data (pktf_m_data),
        .level  (pktf_level)
    );

    assign m_pkt_valid = pktf_m_valid && pkt_release;
    assign m_pkt_data  = pktf_m_data[PKT_W-1:1];

    omr_fifo_sync #(
        .WIDTH(SLICE_W),
        .DEPTH(SLICE_DEPTH)
    ) u_slice_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(slice_push),
        .s_ready(slice_room),
        .s_data (slice_data),
        .m_valid(m_slice_valid),
        .m_ready(m_slice_ready),
        .m_data (m_slice_data),
        .level  (slicef_level)
    );

    omr_fifo_sync #(
        .WIDTH(W6_W),
        .DEPTH(CMD_DEPTH)
    ) u_w6_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(w6_push),
        .s_ready(w6_room),
        .s_data (w6_data),
        .m_valid(m_w6_valid),
        .m_ready(m_w6_ready),
        .m_data (m_w6_data),
        .level  (w6f_level)
    );

    // Writes accepted ahead of their command; at most CMD_DEPTH, as each write is pushed with its
    // command
    always @(posedge clk) begin
        if (rst) begin
            rel_cnt_reg <= {REL_W{1'b0}};
        end else begin
            rel_cnt_reg <= rel_cnt_reg + {{(REL_W - 1) {1'b0}}, w6_done} -
                {{(REL_W - 1) {1'b0}}, (pkt_fire && head_hold)};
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
    wire [                   1:0] armf_level;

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

    // Arm of a turn that sent packets, with the QP's timeout code (an armed timer is left alone)
    omr_fifo_sync #(
        .WIDTH(QPN_W + 5),
        .DEPTH(ARM_DEPTH)
    ) u_arm_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(tn_accept && (v_pkts != 9'd0)),
        .s_ready(arm_room),
        .s_data ({v_qpn, v_tmo_code}),
        .m_valid(m_tmr_arm_valid),
        .m_ready(m_tmr_arm_ready),
        .m_data ({m_tmr_arm_qpn, m_tmr_arm_code}),
        .level  (armf_level)
    );

    wire unused_ok = &{1'b0, pktf_level, slicef_level, w6f_level, armf_level};

endmodule

`default_nettype wire
