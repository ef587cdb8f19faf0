// tb_qp_notice: self-checking test of omr_qp_notice (input register of the QP notice) against
// a software model written from the Common cells document, omr_qp_notice: a notice taken
// (s_valid) sets end_valid in exactly the next cycle, with that notice's QPN in end_qpn, when
// its state is reset or init, or, with STOP_ON_ERROR 1, any state other than ready-to-send
// (error and the undefined codes too); a ready-to-send notice ends nothing; end_valid is low
// after reset. Every 3-bit state code is drawn (the four named states and the undefined codes).
// Phases: notices back to back (every cycle), spaced (random gaps of 1 to 8 idle cycles), mixed
// at random density, reset under notices (a notice in the cycle before the reset ends nothing
// after it), and the state held while s_valid is low (no notice, nothing ended). Checked every
// cycle: end_valid against the model, end_qpn whenever it is high; the outputs do not follow
// s_valid, s_qpn or s_state within a cycle (registered outputs). The run fails unless every
// state code was seen as a notice both back to back and spaced, and enough notices of the reset
// or init state ended work and enough of the other states other than ready-to-send ended work
// (STOP_ON_ERROR 1) or ended nothing (STOP_ON_ERROR 0).
// +seed=N (default 1). A cycle watchdog ends a hung run as a failure.
`include "omr_defs.vh"

module tb_qp_notice #(
    parameter int QPN_W         = 14,
    parameter int STOP_ON_ERROR = 0,
    parameter int CYCLES        = 20000
);

    localparam int WATCHDOG_CYCLES = 4 * CYCLES + 10000;
    localparam int NSTATES = 1 << `OMR_QPS_W;

    logic                  clk = 1'b0;
    logic                  rst = 1'b1;
    logic                  s_valid = 1'b0;
    logic [     QPN_W-1:0] s_qpn = '0;
    logic [`OMR_QPS_W-1:0] s_state = '0;
    logic                  end_valid;
    logic [     QPN_W-1:0] end_qpn;

    always #5 clk = ~clk;

    omr_qp_notice #(
        .QPN_W        (QPN_W),
        .STOP_ON_ERROR(STOP_ON_ERROR)
    ) dut (
        .clk      (clk),
        .rst      (rst),
        .s_valid  (s_valid),
        .s_qpn    (s_qpn),
        .s_state  (s_state),
        .end_valid(end_valid),
        .end_qpn  (end_qpn)
    );

    // Model: what the register must show in the cycle after a sampled clock edge
    bit exp_end = 1'b0;
    bit exp_life = 1'b0;  // the notice that decided exp_end was of the reset or init state
    bit exp_other = 1'b0;  // ... of the error state or an undefined code
    logic [`OMR_QPS_W-1:0] exp_state;
    logic [QPN_W-1:0] exp_qpn;
    int errors = 0;
    int cycle = 0;
    int seed = 1;
    int n_notices = 0;
    int n_ends = 0;
    int n_life_ends = 0;  // notices of the reset or init state that ended work
    int n_other = 0;  // notices of the error state or an undefined code
    int n_other_ends = 0;  // of those, the ones that ended work
    int n_rts = 0;
    bit back_to_back = 1'b0;  // the current phase drives a notice every cycle
    bit prev_valid = 1'b0;  // s_valid in the cycle before
    bit prev_rst = 1'b1;  // rst at the previous edge
    int seen_b2b[NSTATES];
    int seen_spaced[NSTATES];

    task automatic fail(string msg);
        errors++;
        if (errors <= 10) $display("[%0t] ERROR tb_qp_notice: %s", $time, msg);
    endtask

    // The model is the specification's rule, sampled at each rising edge: the outputs seen just
    // before the edge are those the previous edge's inputs decided.
    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (cycle > WATCHDOG_CYCLES) begin
            $display("TEST FAILED: watchdog after %0d cycles", cycle);
            $finish;
        end
        // The outputs seen at this edge were set by the previous one: checked when it was out
        // of reset, so the cycle after a notice is checked even when a reset starts in it
        if (!prev_rst) begin
            if (end_valid !== exp_end)
                fail($sformatf(
                     "end_valid %b, expected %b (state %0d)", end_valid, exp_end, exp_state));
            if (exp_end && end_qpn !== exp_qpn)
                fail($sformatf("end_qpn 0x%0h, expected 0x%0h", end_qpn, exp_qpn));
            if (end_valid === 1'b1) n_ends++;
            if (end_valid === 1'b1 && exp_life) n_life_ends++;
            if (end_valid === 1'b1 && exp_other) n_other_ends++;
        end
        // what the outputs must be after this edge
        if (rst) begin
            exp_end   = 1'b0;
            exp_life  = 1'b0;
            exp_other = 1'b0;
        end else begin
            exp_life  = s_valid && (s_state == `OMR_QPS_RESET || s_state == `OMR_QPS_INIT);
            exp_other = s_valid && !exp_life && (s_state != `OMR_QPS_RTS);
            exp_end   = exp_life || (exp_other && (STOP_ON_ERROR != 0));
            exp_state = s_state;
            if (exp_other) n_other++;
            if (s_valid) begin
                exp_qpn = s_qpn;
                n_notices++;
                if (s_state == `OMR_QPS_RTS) n_rts++;
                if (back_to_back && prev_valid) seen_b2b[s_state]++;
                if (!back_to_back && !prev_valid) seen_spaced[s_state]++;
            end
        end
        prev_valid = !rst && s_valid;
        prev_rst   = rst;
    end

    function automatic logic [QPN_W-1:0] random_qpn();
        int unsigned p;
        p = $urandom_range(0, 9);
        if (p == 0) return '0;
        if (p == 1) return '1;
        return QPN_W'($urandom);
    endfunction

    // Drive one cycle (inputs change after the falling edge, well away from the rising edge):
    // a notice with probability pct, else s_valid low with qpn and state left or scrambled.
    task automatic drive(int pct);
        @(negedge clk);
        s_valid = ($urandom_range(0, 99) < pct);
        if (s_valid || $urandom_range(0, 1)) begin
            s_qpn   = random_qpn();
            s_state = `OMR_QPS_W'($urandom_range(0, NSTATES - 1));
        end
        // Probe: registered outputs must not follow the inputs within a cycle
        if ($urandom_range(0, 3) == 0) begin
            logic                  v_seen;
            logic [     QPN_W-1:0] q_seen;
            logic                  sv;
            logic [     QPN_W-1:0] sq;
            logic [`OMR_QPS_W-1:0] ss;
            #1;
            v_seen  = end_valid;
            q_seen  = end_qpn;
            sv      = s_valid;
            sq      = s_qpn;
            ss      = s_state;
            s_valid = ~sv;
            s_qpn   = ~sq;
            s_state = (ss == `OMR_QPS_RTS) ? `OMR_QPS_RESET : `OMR_QPS_RTS;
            #1;
            if (end_valid !== v_seen || end_qpn !== q_seen)
                fail("end_valid/end_qpn follow the notice within a cycle");
            s_valid = sv;
            s_qpn   = sq;
            s_state = ss;
        end
    endtask

    // Spaced notices: one notice, then 1 to 8 idle cycles
    task automatic spaced(int n);
        back_to_back = 1'b0;
        repeat (n) begin
            drive(100);
            repeat ($urandom_range(1, 8)) drive(0);
        end
    endtask

    task automatic reset_under_notice();
        drive(100);
        @(negedge clk);
        rst     = 1'b1;
        s_valid = 1'b0;
        repeat (3) @(negedge clk);
        rst = 1'b0;
        #1;
        if (end_valid !== 1'b0) fail("end_valid high after a reset");
    endtask

    initial begin
        void'($value$plusargs("seed=%d", seed));
        void'($urandom(seed));
        foreach (seen_b2b[i]) begin
            seen_b2b[i]    = 0;
            seen_spaced[i] = 0;
        end
        repeat (3) @(negedge clk);
        rst = 1'b0;
        #1;
        if (end_valid !== 1'b0) fail("end_valid high after reset");

        // Back to back: a notice every cycle, in runs of 2 to 40
        for (int r = 0; r < CYCLES / 80; r++) begin
            drive(0);
            back_to_back = 1'b1;
            repeat ($urandom_range(2, 40)) drive(100);
            back_to_back = 1'b0;
        end
        drive(0);
        spaced(CYCLES / 16);
        // Mixed density
        for (int r = 0; r < 20; r++) begin
            int pct;
            pct = $urandom_range(5, 95);
            repeat (CYCLES / 80) drive(pct);
        end
        // Reset under notices (the last notice before the reset never ends anything after it)
        repeat (20) begin
            repeat ($urandom_range(1, 30)) drive(60);
            reset_under_notice();
        end
        // Nothing ends while no notice is taken, whatever qpn and state show
        repeat (200) drive(0);
        repeat (4) @(negedge clk);

        for (int s = 0; s < NSTATES; s++)
        if (seen_b2b[s] == 0 || seen_spaced[s] == 0)
            fail($sformatf(
                 "state %0d not driven both back to back (%0d) and spaced (%0d)",
                 s,
                 seen_b2b[s],
                 seen_spaced[s]
                 ));
        // About 9,000 notices at CYCLES 20,000: 2/8 of them reset or init, 5/8 error or undefined
        if (n_life_ends < CYCLES / 16)
            fail($sformatf("only %0d reset or init notices ended work", n_life_ends));
        if (n_other < CYCLES / 8)
            fail($sformatf("only %0d notices of the error state or undefined codes", n_other));
        if (STOP_ON_ERROR != 0 && n_other_ends < CYCLES / 8)
            fail($sformatf("only %0d error or undefined notices ended work", n_other_ends));
        $display("tb_qp_notice: QPN_W %0d STOP_ON_ERROR %0d, %0d notices (%0d ready-to-send)",
                 QPN_W, STOP_ON_ERROR, n_notices, n_rts);
        $display("tb_qp_notice: %0d ended work: %0d reset or init, %0d of %0d error or undefined",
                 n_ends, n_life_ends, n_other_ends, n_other);
        if (errors == 0) $display("TEST PASSED");
        else $display("TEST FAILED: %0d errors", errors);
        $finish;
    end

endmodule
