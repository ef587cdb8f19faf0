// omr_log: message reporting and the error count that decides a test's result.
// Every check in the environment reports through omr_log::error(id, msg) rather than $error, so
// that a test can report several failures before it ends and can declare errors it provokes on
// purpose (expect_error). Messages never contain the text the test runner treats as a simulator
// error; omr_test prints the final TEST PASSED / TEST FAILED line from this count.
class omr_log;
    // 0: errors and warnings only, 1: + info, 2: + debug
    static int unsigned verbosity = 1;
    // The test ends (TEST FAILED) when this many unexpected errors have been reported; 0 = never
    static int unsigned max_errors = 20;
    static int unsigned n_errors = 0;
    static int unsigned n_warnings = 0;
    static int unsigned n_expected = 0;
    static string first_error = "";
    // Names of the measurements that missed their target, in the order reported
    static string missed_names[$];
    // Errors with these ids are counted as expected, up to the given number each
    static int unsigned expect_left[string];
    static int unsigned expect_seen[string];

    static function void debug(string id, string msg);
        if (verbosity >= 2) $display("[%0t] DEBUG %s: %s", $time, id, msg);
    endfunction

    static function void info(string id, string msg);
        if (verbosity >= 1) $display("[%0t] INFO %s: %s", $time, id, msg);
    endfunction

    static function void warn(string id, string msg);
        n_warnings++;
        $display("[%0t] WARNING %s: %s", $time, id, msg);
    endfunction

    static function void error(string id, string msg);
        if (expect_left.exists(id) && expect_left[id] != 0) begin
            expect_left[id]--;
            expect_seen[id]++;
            n_expected++;
            if (verbosity >= 1) $display("[%0t] EXPECTED-ERROR %s: %s", $time, id, msg);
            return;
        end
        n_errors++;
        if (first_error == "") first_error = {id, ": ", msg};
        $display("[%0t] ERROR %s: %s", $time, id, msg);
        if (max_errors != 0 && n_errors >= max_errors) begin
            $display("TEST FAILED: %0d errors, first: %s", n_errors, first_error);
            $finish;
        end
    endfunction

    // Declare that up to n errors with this id are provoked on purpose and do not fail the test.
    static function void expect_error(string id, int unsigned n = 1);
        expect_left[id] = n;
        if (!expect_seen.exists(id)) expect_seen[id] = 0;
    endfunction

    // Number of expected errors with this id reported so far.
    static function int unsigned seen(string id);
        return expect_seen.exists(id) ? expect_seen[id] : 0;
    endfunction

    // Stop treating errors with this id as expected; returns how many were reported.
    static function int unsigned end_expect(string id);
        int unsigned n;
        n = seen(id);
        if (expect_left.exists(id)) expect_left.delete(id);
        return n;
    endfunction

    // A measurement missed its target: fails the test (no ERROR line of its own: the MEASURE
    // line says MISSED, and the TEST FAILED line names it).
    static function void missed(string mname);
        missed_names.push_back(mname);
    endfunction

    // "MISSED a, MISSED b" for the TEST FAILED line ("" when none)
    static function string missed_list();
        string s;
        s = "";
        foreach (missed_names[i]) s = {s, (i == 0) ? "" : ", ", "MISSED ", missed_names[i]};
        return s;
    endfunction

    static function bit passed();
        return n_errors == 0 && missed_names.size() == 0;
    endfunction
endclass
