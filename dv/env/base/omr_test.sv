// omr_test: base of every class-based test. The constructor reads +seed=N (default 1) into
// omr_rng::global_seed before a derived constructor builds its environment, and the cycle limit
// +max_cycles=N (cycles of clk_vif.clk; +watchdog=N is the older name; default given by the
// test) and +max_errors=N (the unexpected errors that end a run, omr_log::max_errors; 0 = never).
// run() starts the cycle watchdog and the environment, calls body(), then wait_idle(),
// report() and final_check(), and ends the simulation with "TEST PASSED" or "TEST FAILED:
// <first error>". The cycle watchdog ends a run that reaches its limit as a failure whose
// error names the watchdog (ERROR WATCHDOG). measure_target() prints a measured figure
// against its target and fails the test on a missed target or on too few samples. rng is the
// test's own random generator.
class omr_test;
    string name;
    int unsigned seed;
    longint unsigned watchdog_cycles;
    virtual omr_clk_if clk_vif;
    omr_env env;
    omr_rng rng;  // the test's own generator, seeded from +seed and the test name
    protected bit finished;

    function new(string name, virtual omr_clk_if clk_vif,
                 longint unsigned watchdog_cycles = 1000000);
        longint unsigned wd;
        this.name            = name;
        this.clk_vif         = clk_vif;
        this.watchdog_cycles = watchdog_cycles;
        seed                 = 1;
        void'($value$plusargs("seed=%d", seed));
        if ($value$plusargs("watchdog=%d", wd)) this.watchdog_cycles = wd;
        if ($value$plusargs("max_cycles=%d", wd)) this.watchdog_cycles = wd;
        void'($value$plusargs("max_errors=%d", omr_log::max_errors));
        omr_rng::global_seed = seed;
        rng                  = new(name);
        finished             = 1'b0;
        env                  = null;
    endfunction

    // The test's stimulus and directed checks.
    virtual task body();
    endtask

    // Checks after the environment's report(); override to add end-of-test checks.
    virtual function void final_check();
    endfunction

    task wait_cycles(int unsigned n);
        repeat (n) @(posedge clk_vif.clk);
    endtask

    protected task watchdog();
        for (longint unsigned i = 0; i < watchdog_cycles; i++) @(posedge clk_vif.clk);
        omr_log::error(
            "WATCHDOG", $sformatf(
            "cycle limit: %s did not end within %0d cycles (+max_cycles)", name, watchdog_cycles));
        finish();
    endtask

    // Print one measurement as
    //   MEASURE <name> <figure> <unit> target <op> <value> : met|MISSED (<samples> samples)
    // and judge it: op is "<=", "<", ">=" or ">". A missed target fails the test (counted by
    // omr_log::missed, named on the TEST FAILED line). Fewer than min_samples samples is an
    // error (MEASURE_SAMPLES): a run that measured nothing never passes, whatever figure its
    // empty counters give. The note goes to an INFO line after it. Returns 1 when met.
    function bit measure_target(string mname, real value, string unit, string op, real target,
                                longint unsigned samples, longint unsigned min_samples,
                                string note = "");
        bit    ok;
        string verdict;
        case (op)
            "<=": ok = value <= target;
            "<":  ok = value < target;
            ">=": ok = value >= target;
            ">":  ok = value > target;
            default: begin
                omr_log::error("MEASURE_OP", $sformatf("%s: unknown operator '%s'", mname, op));
                ok = 1'b0;
            end
        endcase
        if (samples < min_samples) ok = 1'b0;
        // a string variable, not a ternary of literals: "met" would be padded to "MISSED"
        if (ok) verdict = "met";
        else verdict = "MISSED";
        $display("MEASURE %s %0.2f %s target %s %0.2f : %s (%0d samples)", mname, value, unit, op,
                 target, verdict, samples);
        if (note != "") omr_log::info("MEASURE", {mname, ": ", note});
        if (samples < min_samples)
            omr_log::error(
                "MEASURE_SAMPLES", $sformatf(
                "%s: %0d samples, at least %0d needed for a figure", mname, samples, min_samples));
        else if (!ok) omr_log::missed(mname);
        return ok;
    endfunction

    virtual task run();
        omr_log::info("TEST", $sformatf(
                      "%s: seed %0d, watchdog %0d cycles", name, seed, watchdog_cycles));
        fork
            watchdog();
        join_none
        if (env != null) env.start();
        body();
        if (env != null) begin
            env.wait_idle();
            env.report();
        end
        final_check();
        finish();
    endtask

    // Print the result line and end the simulation (once).
    function void finish();
        if (finished) return;
        finished = 1'b1;
        if (omr_log::passed()) begin
            $display("[%0t] %s: %0d warnings, %0d expected errors", $time, name,
                     omr_log::n_warnings, omr_log::n_expected);
            $display("TEST PASSED");
        end else begin
            if (omr_log::n_errors != 0)
                $display(
                    "TEST FAILED: %0d errors, first: %s%s",
                    omr_log::n_errors,
                    omr_log::first_error,
                    (omr_log::missed_names.size() != 0) ? {"; ", omr_log::missed_list()} : ""
                );
            else $display("TEST FAILED: 0 errors, missed targets: %s", omr_log::missed_list());
        end
        $finish;
    endfunction
endclass
