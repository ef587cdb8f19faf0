// tb_prio_enc: self-checking test of the combinational omr_prio_enc against a software
// priority search. Every input value for N <= 12, else +vectors random values (default
// 20000) drawn with densities from one set bit to all bits set, plus every one-hot and every
// "all bits from i upward / downward" pattern. Checked per input: out_valid = |in; out_idx is
// the lowest set bit (highest if MSB_FIRST); out_onehot has only that bit; zero input gives
// out_valid = 0 and out_onehot = 0. +seed=N (default 1). With AUTO_RUN = 0 it waits for
// run_all() (tb_prio_enc_sweep: every parameter set of the test list in one build).
module tb_prio_enc #(
    parameter int N         = 8,
    parameter int MSB_FIRST = 0,
    parameter bit AUTO_RUN  = 1
);

    localparam int IDX_W = $clog2(N);

    logic [    N-1:0] in = '0;
    logic             out_valid;
    logic [IDX_W-1:0] out_idx;
    logic [    N-1:0] out_onehot;

    omr_prio_enc #(
        .N(N),
        .MSB_FIRST(MSB_FIRST)
    ) dut (
        .in        (in),
        .out_valid (out_valid),
        .out_idx   (out_idx),
        .out_onehot(out_onehot)
    );

    int errors = 0;
    int checked = 0;
    int seed = 1;
    int vectors = 20000;

    task automatic fail(string msg);
        errors++;
        if (errors <= 10) $display("[%0t] ERROR tb_prio_enc: %s", $time, msg);
    endtask

    // Apply one input and compare with the software search.
    task automatic check(logic [N-1:0] value);
        int           expected;
        logic [N-1:0] onehot;
        in = value;
        #1;
        expected = -1;
        for (int i = 0; i < N; i++) begin
            int k;
            k = (MSB_FIRST != 0) ? N - 1 - i : i;
            if (expected < 0 && value[k]) expected = k;
        end
        onehot = '0;
        if (expected >= 0) onehot[expected] = 1'b1;
        checked++;
        if (out_valid !== (expected >= 0)) begin
            fail($sformatf("in %h: out_valid %b", value, out_valid));
        end else if (out_onehot !== onehot) begin
            fail($sformatf("in %h: out_onehot %h, expected %h", value, out_onehot, onehot));
        end else if (expected >= 0 && int'(out_idx) != expected) begin
            fail($sformatf("in %h: out_idx %0d, expected %0d", value, out_idx, expected));
        end
    endtask

    function automatic logic [N-1:0] random_value(int density_pct);
        logic [N-1:0] v;
        for (int i = 0; i < N; i++) v[i] = ($urandom_range(0, 99) < density_pct);
        return v;
    endfunction

    initial begin
        if (AUTO_RUN) run_all();
    end

    task automatic run_all();
        void'($value$plusargs("seed=%d", seed));
        void'($value$plusargs("vectors=%d", vectors));
        void'($urandom(seed));
        if (N <= 12) begin
            for (int v = 0; v < (1 << N); v++) check(N'(v));
        end else begin
            check('0);
            check('1);
            for (int i = 0; i < N; i++) begin
                logic [N-1:0] one;
                logic [N-1:0] up;
                one    = '0;
                one[i] = 1'b1;
                up     = '1 << i;
                check(one);
                check(up);
                check(~up);
            end
            for (int v = 0; v < vectors; v++) begin
                int density;
                density = $urandom_range(0, 3) == 0 ? 2 : $urandom_range(1, 99);
                check(random_value(density));
            end
        end
        $display("tb_prio_enc: N=%0d MSB_FIRST=%0d, %0d inputs checked", N, MSB_FIRST, checked);
        if (errors == 0) $display("TEST PASSED");
        else $display("TEST FAILED: %0d errors", errors);
        $finish;
    endtask

endmodule
