// omr_completion_irq: interrupt moderation and the level interrupt outputs of the completion
// unit, one per vector.
// A CQE whose write response has arrived (done_valid, done_vector) counts towards its vector.
// Vector v fires when cfg_irq_mod_count (0 means 1) CQEs are pending, or cfg_irq_mod_timer
// (0: no timer) units of the shared time base after its first pending CQE (one unit every
// cfg_irq_mod_tick cycles, 0 and 1 meaning every cycle; the first unit ends at the next time base
// boundary); firing sets the status bit and clears the pending count and the timer. A CQE
// arriving in the firing cycle is part of that interrupt.
// Status bits are cleared by cfg_irq_clear pulses (write 1 to clear); a fire in the same cycle
// wins. irq[v] = status[v] && cfg_irq_enable[v], registered.
// Latency: done_valid to irq 2 cycles when the count threshold is 1.
`default_nettype none
`include "omr_defs.vh"

module omr_completion_irq (
    // Clock and reset
    input  wire                       clk,
    input  wire                       rst,
    // CQE completed in memory
    input  wire                       done_valid,
    input  wire [                2:0] done_vector,
    // Configuration
    input  wire [ `OMR_NUM_IRQ*8-1:0] cfg_irq_mod_count,
    input  wire [`OMR_NUM_IRQ*16-1:0] cfg_irq_mod_timer,
    input  wire [               15:0] cfg_irq_mod_tick,
    input  wire [   `OMR_NUM_IRQ-1:0] cfg_irq_enable,
    input  wire [   `OMR_NUM_IRQ-1:0] cfg_irq_clear,
    // Status, interrupt outputs, event
    output wire [   `OMR_NUM_IRQ-1:0] sts_irq_status,
    output wire [   `OMR_NUM_IRQ-1:0] irq,
    output wire                       evt_fire
);

    localparam NIRQ = `OMR_NUM_IRQ;

    wire [NIRQ-1:0] fire;

    // Time base: tick_reg pulses once every cfg_irq_mod_tick cycles (registered)
    reg [15:0] base_cnt_reg;
    reg tick_reg;
    wire base_wrap = (cfg_irq_mod_tick <= 16'd1) || (base_cnt_reg >= cfg_irq_mod_tick - 16'd1);

    always @(posedge clk) begin
        if (rst) begin
            base_cnt_reg <= 16'd0;
            tick_reg     <= 1'b0;
        end else begin
            base_cnt_reg <= base_wrap ? 16'd0 : base_cnt_reg + 16'd1;
            tick_reg     <= base_wrap;
        end
    end

    genvar v;
    generate
        for (v = 0; v < NIRQ; v = v + 1) begin : g_vector
            reg  [ 7:0] count_reg;
            reg  [ 7:0] count_next;
            reg  [15:0] timer_reg;
            reg  [15:0] timer_next;
            reg         status_reg;
            reg         status_next;
            reg         irq_reg;

            wire [ 7:0] mod_count = cfg_irq_mod_count[8*v+:8];
            wire [15:0] mod_timer = cfg_irq_mod_timer[16*v+:16];
            wire [ 7:0] threshold = (mod_count == 8'd0) ? 8'd1 : mod_count;
            wire        hit = done_valid && (done_vector == v);
            // Saturating pending count including this cycle's CQE
            wire [ 7:0] count_after = (hit && (count_reg != 8'hFF)) ? count_reg + 8'd1 : count_reg;
            wire        pending = (count_reg != 8'd0);
            wire        timer_due = pending && (mod_timer != 16'd0) && (timer_reg >= mod_timer);

            assign fire[v] = (count_after >= threshold) || timer_due;

            always @* begin
                count_next = count_after;
                timer_next = timer_reg;
                if (fire[v]) begin
                    count_next = 8'd0;
                    timer_next = 16'd0;
                end else if (pending && tick_reg && (timer_reg != 16'hFFFF)) begin
                    timer_next = timer_reg + 16'd1;
                end
            end

            always @* begin
                status_next = status_reg;
                if (fire[v]) begin
                    status_next = 1'b1;
                end else if (cfg_irq_clear[v]) begin
                    status_next = 1'b0;
                end
            end

            always @(posedge clk) begin
                if (rst) begin
                    count_reg  <= 8'd0;
                    timer_reg  <= 16'd0;
                    status_reg <= 1'b0;
                    irq_reg    <= 1'b0;
                end else begin
                    count_reg  <= count_next;
                    timer_reg  <= timer_next;
                    status_reg <= status_next;
                    irq_reg    <= status_reg && cfg_irq_enable[v];
                end
            end

            assign sts_irq_status[v] = status_reg;
            assign irq[v]            = irq_reg;
        end
    endgenerate

    assign evt_fire = |fire;

endmodule

`default_nettype wire
