// omr_resp_own: ownership of the receive-WQE slots bound to open Send messages, and the slot
// checks that take back a slot whose message the transport has ended.
// Per slot: bound (a Send message of QP own_qpn holds it through context word 12), the QPN and
// a check request. Bind and unbind come from the retire of the processing pipeline.
// Check requests: (a) the P2 entry of a QP that owns a slot its responder state no longer
// names (the QP was created again, or a newer first packet bound another slot), or that it
// names while the QP is out of the ready-to-send state; (b) pressure: a receive WQE found no
// free slot, so the next owned slot after the last one checked (round robin) is checked. One
// check entry per request or pressure event goes to the intake (m_chk_*, QPN and slot); P3
// decides with the slot's owner read on s_q3_* (combinational): owned by that QP and no longer
// named: the slot is released; named by a QP out of the ready-to-send state: its message is
// ended and its receive WQE completed with an error CQE; otherwise (a message of a
// ready-to-send QP, however slow) nothing.
// Latency: request to m_chk_valid 1 cycle. Handshakes: valid/ready on m_chk.
`default_nettype none
`include "omr_defs.vh"

module omr_resp_own #(
    // QPN width (1 to 24)
    parameter integer QPN_W = 14,
    // Receive-WQE slots (power of two, 2 to 16)
    parameter integer SLOTS = 16
) (
    // Clock and reset
    input  wire                     clk,
    input  wire                     rst,
    // Retire: a first packet binds a slot, a last packet, an error or a check unbinds it
    input  wire                     s_bind_valid,
    input  wire [$clog2(SLOTS)-1:0] s_bind_slot,
    input  wire [        QPN_W-1:0] s_bind_qpn,
    input  wire                     s_unbind_valid,
    input  wire [$clog2(SLOTS)-1:0] s_unbind_slot,
    // P2 entry: its QP, the slot its responder state names (if any), and whether the QP is
    // ready-to-send (its context's state, and no scatter error)
    input  wire                     s_p2_valid,
    input  wire [        QPN_W-1:0] s_p2_qpn,
    input  wire                     s_p2_bound,
    input  wire [$clog2(SLOTS)-1:0] s_p2_slot,
    input  wire                     s_p2_rts,
    // A receive WQE found no free slot (single-cycle pulse)
    input  wire                     s_press,
    // Check entry to the intake
    output wire                     m_chk_valid,
    input  wire                     m_chk_ready,
    output wire [        QPN_W-1:0] m_chk_qpn,
    output wire [$clog2(SLOTS)-1:0] m_chk_slot,
    // P3 check entry: whether the slot is owned by the entry's QP
    input  wire [$clog2(SLOTS)-1:0] s_q3_slot,
    input  wire [        QPN_W-1:0] s_q3_qpn,
    output wire                     m_q3_own
);

    localparam integer SW = $clog2(SLOTS);

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((SLOTS < 2) || ((SLOTS & (SLOTS - 1)) != 0)) begin : g_bad_slots
            omr_param_error_resp_own_slots u_error ();
        end
        if ((QPN_W < 1) || (QPN_W > 24)) begin : g_bad_qpn_w
            omr_param_error_resp_own_qpn_w u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Owner table
    // ---------------------------------------------------------------------------------------------
    reg  [SLOTS-1:0] bound_reg;
    reg  [QPN_W-1:0] qpn_reg                               [0:SLOTS-1];
    reg  [SLOTS-1:0] req_reg;
    wire [SLOTS-1:0] stale;
    wire             chk_take = m_chk_valid && m_chk_ready;

    // A slot of the P2 entry's QP that its state does not name, or names while the QP is out of
    // the ready-to-send state (the transport has ended its message). The bind of a slot is
    // written at the retire of its first packet, before any later entry of the QP reaches P2
    // (the same-QP hold of P1), so a bound slot of the QP is always named unless word 12 was
    // rewritten.
    genvar gs;
    generate
        for (gs = 0; gs < SLOTS; gs = gs + 1) begin : g_stale
            assign stale[gs] = s_p2_valid && bound_reg[gs] && (qpn_reg[gs] == s_p2_qpn) &&
                               (!(s_p2_bound && (s_p2_slot == gs[SW-1:0])) || !s_p2_rts);
        end
    endgenerate

    integer k;

    always @(posedge clk) begin
        if (rst) begin
            bound_reg <= {SLOTS{1'b0}};
        end else begin
            if (s_unbind_valid) begin
                bound_reg[s_unbind_slot] <= 1'b0;
            end
            if (s_bind_valid) begin
                bound_reg[s_bind_slot] <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (s_bind_valid) begin
            qpn_reg[s_bind_slot] <= s_bind_qpn;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Check requests: stale slots first, then one pressure check in round-robin order
    // ---------------------------------------------------------------------------------------------
    reg  [   SW-1:0] rr_reg;  // the slot checked last under pressure
    reg              press_reg;
    wire [SLOTS-1:0] req_bound = req_reg & bound_reg;
    wire             any_req;
    wire [   SW-1:0] req_idx;
    wire [SLOTS-1:0] unused_req_onehot;
    // Owned slots after rr_reg first, then from slot 0
    wire [  SLOTS:0] rr_le = ({{SLOTS{1'b0}}, 1'b1} << rr_reg) << 1;  // bit rr_reg + 1
    wire [SLOTS-1:0] up_to_rr = rr_le[SLOTS-1:0] - 1'b1;  // slots 0 .. rr_reg (0 at the top)
    wire [SLOTS-1:0] after_rr = bound_reg & ~up_to_rr & {SLOTS{!rr_le[SLOTS]}};
    wire             any_after;
    wire [   SW-1:0] after_idx;
    wire [SLOTS-1:0] unused_after_onehot;
    wire             any_bound;
    wire [   SW-1:0] bound_idx;
    wire [SLOTS-1:0] unused_bound_onehot;

    omr_prio_enc #(
        .N        (SLOTS),
        .MSB_FIRST(0)
    ) u_req_enc (
        .in        (req_bound),
        .out_valid (any_req),
        .out_idx   (req_idx),
        .out_onehot(unused_req_onehot)
    );

    omr_prio_enc #(
        .N        (SLOTS),
        .MSB_FIRST(0)
    ) u_after_enc (
        .in        (after_rr),
        .out_valid (any_after),
        .out_idx   (after_idx),
        .out_onehot(unused_after_onehot)
    );

    omr_prio_enc #(
        .N        (SLOTS),
        .MSB_FIRST(0)
    ) u_bound_enc (
        .in        (bound_reg),
        .out_valid (any_bound),
        .out_idx   (bound_idx),
        .out_onehot(unused_bound_onehot)
    );

    // The check register: loaded with a request, or under pressure with the next owned slot
    reg           chk_valid_reg;
    reg  [SW-1:0] chk_slot_reg;
    wire          chk_free = !chk_valid_reg || m_chk_ready;
    wire          load_req = chk_free && any_req;
    wire          load_press = chk_free && !any_req && press_reg && any_bound;
    wire [SW-1:0] press_idx = any_after ? after_idx : bound_idx;

    always @(posedge clk) begin
        if (rst) begin
            req_reg       <= {SLOTS{1'b0}};
            press_reg     <= 1'b0;
            rr_reg        <= {SW{1'b0}};
            chk_valid_reg <= 1'b0;
        end else begin
            for (k = 0; k < SLOTS; k = k + 1) begin
                if (load_req && (req_idx == k[SW-1:0])) begin
                    req_reg[k] <= 1'b0;
                end else if (stale[k]) begin
                    req_reg[k] <= 1'b1;
                end
            end
            if (s_press) begin
                press_reg <= 1'b1;
            end else if (load_press || !any_bound) begin
                press_reg <= 1'b0;
            end
            if (load_press) begin
                rr_reg <= press_idx;
            end
            if (chk_free) begin
                chk_valid_reg <= load_req || load_press;
            end
        end
    end

    always @(posedge clk) begin
        if (load_req) begin
            chk_slot_reg <= req_idx;
        end else if (load_press) begin
            chk_slot_reg <= press_idx;
        end
    end

    assign m_chk_valid = chk_valid_reg;
    assign m_chk_slot  = chk_slot_reg;
    assign m_chk_qpn   = qpn_reg[chk_slot_reg];

    assign m_q3_own    = bound_reg[s_q3_slot] && (qpn_reg[s_q3_slot] == s_q3_qpn);

    wire unused_take = &{1'b0, chk_take};

endmodule

`default_nettype wire
