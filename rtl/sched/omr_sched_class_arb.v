// omr_sched_class_arb: the doorbell scheduler's class arbitration, deficit round-robin over the
// four classes (omr_arb_drr) with quanta in packets. The packets of a turn are known only at
// turn done, so each class accumulates the packets its finished turns sent (owed, 16-bit
// saturating, from add_*) and a decision for the class is charged max(1, owed), which clears
// owed one cycle later. A class with quantum 0 is served only while no class with a non-zero
// quantum has a QP ready, and then with a quantum of 1. The quanta are registered.
// Handshakes: grant_valid/grant_idx are the arbiter's offer for the non-empty classes; take
// accepts it (the caller never takes in the cycle after a take).
// Latency: combinational grant; a take or an add in cycle t is seen from cycle t+1.
`default_nettype none

`include "omr_defs.vh"

module omr_sched_class_arb (
    // Clock and reset
    input  wire                           clk,
    input  wire                           rst,
    // Classes with a QP ready, and the configured quanta
    input  wire [   `OMR_NUM_CLASSES-1:0] nonempty,
    input  wire [`OMR_NUM_CLASSES*16-1:0] cfg_sched_quantum,
    // Decision
    output wire                           grant_valid,
    output wire [       `OMR_CLASS_W-1:0] grant_idx,
    input  wire                           take,
    // Packets of a finished turn, to its class
    input  wire                           add_valid,
    input  wire [       `OMR_CLASS_W-1:0] add_cls,
    input  wire [                    8:0] add_pkts
);

    localparam CLS_W = `OMR_CLASS_W;
    localparam NCLS = `OMR_NUM_CLASSES;
    localparam QNT_W = 16;
    localparam COST_W = 16;
    localparam PKTS_W = 9;

    wire                   drr_take = take;
    wire [      CLS_W-1:0] drr_grant_idx;
    wire [       NCLS-1:0] lists_nonempty = nonempty;
    wire                   w_turn_reg = add_valid;
    wire [      CLS_W-1:0] w_cls_reg = add_cls;
    wire [     PKTS_W-1:0] w_pkts_reg = add_pkts;

    // ---------------------------------------------------------------------------------------------
    // Class arbitration: deficit round-robin over the non-empty classes. The packets of a turn
    // are known only at turn done, so each class accumulates the packets its finished turns sent
    // (owed) and a decision for the class is charged max(1, owed), which clears owed.
    // A class with quantum 0 is served only while no class with a non-zero quantum has a QP
    // ready, and then with a quantum of 1. A class whose head is being loaded (the cycle after
    // its dequeue) keeps requesting, so its deficit is kept, but is not taken in that cycle.
    // ---------------------------------------------------------------------------------------------
    wire [       NCLS-1:0] drr_req;
    wire [NCLS*COST_W-1:0] drr_cost;
    wire [       NCLS-1:0] drr_grant;
    wire                   drr_grant_valid;
    reg  [       NCLS-1:0] q_zero_reg;
    reg  [ NCLS*QNT_W-1:0] drr_quantum_reg;
    wire [NCLS*COST_W-1:0] owed_flat;
    wire [       NCLS-1:0] owed_zero;
    wire                   weighted_ready = |(lists_nonempty & ~q_zero_reg);

    genvar c;
    generate
        for (c = 0; c < NCLS; c = c + 1) begin : g_cls_req
            wire [COST_W-1:0] owed = owed_flat[c*COST_W+:COST_W];
            wire [ QNT_W-1:0] quantum = cfg_sched_quantum[c*QNT_W+:QNT_W];
            wire              quantum_zero = (quantum == {QNT_W{1'b0}});
            wire [ QNT_W-1:0] quantum_used = quantum_zero ? {{(QNT_W - 1) {1'b0}}, 1'b1} : quantum;

            // The quanta are configuration (changed only while idle): registered, so that the
            // zero test and its substitute stay out of the arbiter's adder path
            always @(posedge clk) begin
                q_zero_reg[c]                   <= quantum_zero;
                drr_quantum_reg[c*QNT_W+:QNT_W] <= quantum_used;
            end

            assign drr_req[c] = lists_nonempty[c] && (!q_zero_reg[c] || !weighted_ready);
            // max(1, owed): owed_zero is registered with owed
            assign drr_cost[c*COST_W+:COST_W] = {owed[COST_W-1:1], owed[0] | owed_zero[c]};
        end
    endgenerate

    omr_arb_drr #(
        .N        (NCLS),
        .QUANTUM_W(QNT_W),
        .COST_W   (COST_W)
    ) u_class_arb (
        .clk        (clk),
        .rst        (rst),
        .req        (drr_req),
        .cost       (drr_cost),
        .quantum    (drr_quantum_reg),
        .accept     (drr_take),
        .grant      (drr_grant),
        .grant_valid(drr_grant_valid),
        .grant_idx  (drr_grant_idx)
    );


    // Owed packets per class: a turn done in W adds its packets (saturating); a decision clears
    // them. The clear is applied one cycle after the decision, from registers, so the arbiter's
    // grant never feeds this adder: the packets added in the decision's cycle are kept
    // (add_prev_reg) and the stale owed of the next cycle is never charged, because no decision
    // is taken in the cycle after a decision (the decision register is still full).
    generate
        for (c = 0; c < NCLS; c = c + 1) begin : g_owed
            localparam [CLS_W-1:0] CI = c;

            reg  [COST_W-1:0] owed_reg;
            reg               owed_zero_reg;
            reg               charged_reg;
            reg  [PKTS_W-1:0] add_prev_reg;
            wire              add_here = w_turn_reg && (w_cls_reg == CI);
            wire [PKTS_W-1:0] add = add_here ? w_pkts_reg : {PKTS_W{1'b0}};
            wire [COST_W-1:0] add_prev_ext = {{(COST_W - PKTS_W) {1'b0}}, add_prev_reg};
            wire [COST_W-1:0] base = charged_reg ? add_prev_ext : owed_reg;
            wire [  COST_W:0] sum = {1'b0, base} + {{(COST_W + 1 - PKTS_W) {1'b0}}, add};
            wire [COST_W-1:0] owed_next = sum[COST_W] ? {COST_W{1'b1}} : sum[COST_W-1:0];

            assign owed_flat[c*COST_W+:COST_W] = owed_reg;
            assign owed_zero[c]                = owed_zero_reg;

            always @(posedge clk) begin
                if (rst) begin
                    owed_reg      <= {COST_W{1'b0}};
                    owed_zero_reg <= 1'b1;
                    charged_reg   <= 1'b0;
                end else begin
                    owed_reg      <= owed_next;
                    owed_zero_reg <= (owed_next == {COST_W{1'b0}});
                    charged_reg   <= drr_take && (drr_grant_idx == CI);
                end
            end

            always @(posedge clk) begin
                if (drr_take) begin
                    add_prev_reg <= add;
                end
            end
        end
    endgenerate


    assign grant_valid = drr_grant_valid;
    assign grant_idx   = drr_grant_idx;

    // The one-hot grant is not used (grant_idx is)
    wire unused_ok = &{1'b0, drr_grant};

endmodule

`default_nettype wire
