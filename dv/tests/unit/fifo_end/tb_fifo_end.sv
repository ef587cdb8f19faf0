// tb_fifo_end: self-checking test of omr_fifo_end against a queue model with ended bits, written
// from the Common cells document, omr_fifo_end. Model: the entries held, in order, each a key,
// data and an ended bit. In every cycle the head, when held, is presented (m_valid, m_key,
// m_data) if not ended, or dropped (drop high, m_valid low) if ended; s_ready is high exactly
// while fewer than DEPTH entries are held. At a clock edge the head leaves on a pop or a drop;
// end_valid then ends every entry still held whose key is end_key, but the head presented and
// not taken, and the entry pushed in that cycle when its key is end_key.
// Keys are drawn from a few values (+nkeys, default 3) so that strobes match often; a strobe's
// key is the presented head's, the pushed entry's, one of the few keys or (rarely) none of them.
// Phases: random valid/ready (+in_pct, +out_pct, +end_pct), nearly full, nearly empty (strobes
// on an empty FIFO), bursty, both sides always on without strobes (one push and one pop per
// cycle expected), reset under traffic, drain. Checked every cycle: m_valid, m_key, m_data,
// drop and s_ready against the model; no output follows any input within a cycle. The run fails
// unless every listed case was reached. +seed=N (default 1). A cycle watchdog ends a hung run.
module tb_fifo_end #(
    parameter int WIDTH  = 8,
    parameter int KEY_W  = 14,
    parameter int DEPTH  = 4,
    parameter int CYCLES = 20000
);

    localparam int WATCHDOG_CYCLES = 4 * CYCLES + 10000;
    localparam int MAX_KEYS = 8;

    logic             clk = 1'b0;
    logic             rst = 1'b1;
    logic             s_valid = 1'b0;
    logic             s_ready;
    logic [KEY_W-1:0] s_key = '0;
    logic [WIDTH-1:0] s_data = '0;
    logic             m_valid;
    logic             m_ready = 1'b0;
    logic [KEY_W-1:0] m_key;
    logic [WIDTH-1:0] m_data;
    logic             end_valid = 1'b0;
    logic [KEY_W-1:0] end_key = '0;
    logic             drop;

    always #5 clk = ~clk;

    omr_fifo_end #(
        .WIDTH(WIDTH),
        .KEY_W(KEY_W),
        .DEPTH(DEPTH)
    ) dut (
        .clk      (clk),
        .rst      (rst),
        .s_valid  (s_valid),
        .s_ready  (s_ready),
        .s_key    (s_key),
        .s_data   (s_data),
        .m_valid  (m_valid),
        .m_ready  (m_ready),
        .m_key    (m_key),
        .m_data   (m_data),
        .end_valid(end_valid),
        .end_key  (end_key),
        .drop     (drop)
    );

    typedef struct {
        logic [KEY_W-1:0] key;
        logic [WIDTH-1:0] data;
        bit               ended;
    } entry_t;

    entry_t model[$];
    logic [KEY_W-1:0] keys[MAX_KEYS];
    int nkeys = 3;
    int errors = 0;
    int cycle = 0;
    int seed = 1;
    int in_pct = 50;
    int out_pct = 50;
    int end_pct = 20;
    bit first_after_reset = 1'b1;
    bit reset_seen = 1'b0;  // a reset edge came: the outputs are defined
    bit s_taken = 1'b0;  // the last edge took the push offered
    bit prev_drop = 1'b0;
    bit measuring = 1'b0;
    int window_cycles = 0;
    int window_pushes = 0;
    int window_pops = 0;
    // Counts of the cases the run must reach
    int n_pushes = 0;
    int n_pops = 0;
    int n_drops = 0;
    int n_drops_b2b = 0;  // drops in two consecutive cycles
    int n_strobes = 0;
    int n_head_kept = 0;  // strobe of the presented head's key, head not taken
    int n_head_taken = 0;  // strobe of the presented head's key, head taken
    int n_push_ended = 0;  // entry ended by the strobe of its push cycle
    int n_held_ended = 0;  // entries held ended by a strobe
    int n_empty_strobe = 0;  // strobe on an empty FIFO, no push
    int n_strobe_at_drop = 0;  // strobe in a cycle that drops
    int n_kept_shown = 0;  // a head kept at a strobe, then taken
    int n_resets = 0;  // resets with entries held
    bit kept_pending = 1'b0;  // the head presented was kept at a strobe

    task automatic fail(string msg);
        errors++;
        if (errors <= 10) $display("[%0t] ERROR tb_fifo_end: %s", $time, msg);
    endtask

    // Monitor and model: sample at the rising edge; the driver changes inputs at falling edges.
    always @(posedge clk) begin
        bit               exp_valid;
        bit               exp_drop;
        bit               popped;
        bit               head_kept;
        bit               pushed;
        logic [KEY_W-1:0] head_key;
        cycle <= cycle + 1;
        if (cycle > WATCHDOG_CYCLES) begin
            $display("TEST FAILED: watchdog after %0d cycles", cycle);
            $finish;
        end
        // The outputs seen at this edge were set by the previous one: checked from the first
        // reset edge on, so the cycle in which a reset starts is checked too
        exp_valid = (model.size() > 0) && !model[0].ended;
        exp_drop  = (model.size() > 0) && model[0].ended;
        if (reset_seen) begin
            if (m_valid !== exp_valid)
                fail($sformatf(
                     "m_valid %b, expected %b (%0d held)", m_valid, exp_valid, model.size()));
            if (drop !== exp_drop)
                fail($sformatf("drop %b, expected %b (%0d held)", drop, exp_drop, model.size()));
            if (exp_valid && (m_key !== model[0].key || m_data !== model[0].data))
                fail($sformatf(
                     "head key %h data %h, expected key %h data %h",
                     m_key,
                     m_data,
                     model[0].key,
                     model[0].data
                     ));
            // s_ready is a register: it may rise one cycle after a reset edge
            if (s_ready !== (model.size() < DEPTH) && !(first_after_reset && s_ready === 1'b0))
                fail($sformatf(
                     "s_ready %b with %0d of %0d entries held", s_ready, model.size(), DEPTH));
        end
        if (rst) begin
            model.delete();
            reset_seen        = 1'b1;
            first_after_reset = 1'b1;
            s_taken           = 1'b0;
            prev_drop         = 1'b0;
            kept_pending      = 1'b0;
        end else begin
            first_after_reset = 1'b0;
            pushed            = s_valid && (s_ready === 1'b1);
            s_taken           = pushed;
            if (measuring) begin
                window_cycles++;
                if (pushed) window_pushes++;
                if (exp_valid && m_ready) window_pops++;
            end
            // The head leaves on a pop or a drop
            popped    = 1'b0;
            head_kept = 1'b0;
            head_key  = (model.size() > 0) ? model[0].key : '0;
            if (exp_drop) begin
                void'(model.pop_front());
                n_drops++;
                if (prev_drop) n_drops_b2b++;
            end else if (exp_valid && m_ready) begin
                void'(model.pop_front());
                popped = 1'b1;
                n_pops++;
                if (kept_pending) n_kept_shown++;
                kept_pending = 1'b0;
            end else if (exp_valid) begin
                head_kept = 1'b1;
            end
            prev_drop = exp_drop;
            // The strobe ends the entries held of its key but the head presented and not taken
            if (end_valid) begin
                n_strobes++;
                if (model.size() == 0 && !exp_drop && !popped && !pushed) n_empty_strobe++;
                if (exp_drop) n_strobe_at_drop++;
                if (exp_valid && end_key == head_key) begin
                    if (head_kept) begin
                        n_head_kept++;
                        kept_pending = 1'b1;
                    end else begin
                        n_head_taken++;
                    end
                end
                foreach (model[i]) begin
                    if (model[i].key == end_key && !(i == 0 && head_kept) && !model[i].ended) begin
                        model[i].ended = 1'b1;
                        n_held_ended++;
                    end
                end
            end
            if (pushed) begin
                entry_t e;
                e.key   = s_key;
                e.data  = s_data;
                e.ended = end_valid && (s_key == end_key);
                if (e.ended) n_push_ended++;
                model.push_back(e);
                n_pushes++;
            end
        end
    end

    function automatic logic [WIDTH-1:0] random_word();
        logic [((WIDTH + 31) / 32) * 32 - 1:0] w;
        for (int k = 0; k < (WIDTH + 31) / 32; k++) w[32*k+:32] = $urandom;
        return w[WIDTH-1:0];
    endfunction

    function automatic logic [KEY_W-1:0] random_key();
        return keys[$urandom_range(0, nkeys-1)];
    endfunction

    // A key none of the few keys is, if there is one
    function automatic logic [KEY_W-1:0] other_key();
        logic [KEY_W-1:0] k;
        repeat (16) begin
            bit used;
            k    = KEY_W'($urandom);
            used = 1'b0;
            for (int i = 0; i < nkeys; i++) if (keys[i] == k) used = 1'b1;
            if (!used) return k;
        end
        return k;
    endfunction

    // Drive one cycle at the falling edge (the outputs of the cycle are settled): keep an
    // unaccepted push and its payload (handshake rule), draw new ones else; draw m_ready and a
    // strobe whose key is the presented head's, the offered push's, one of the few keys or
    // another key.
    task automatic drive(int ipct, int opct, int epct);
        @(negedge clk);
        if (!s_valid || s_taken) begin
            s_valid = ($urandom_range(0, 99) < ipct);
            s_key   = random_key();
            s_data  = random_word();
        end
        m_ready   = ($urandom_range(0, 99) < opct);
        end_valid = ($urandom_range(0, 99) < epct);
        begin
            int unsigned p;
            p = $urandom_range(0, 99);
            if (p < 30 && m_valid === 1'b1) end_key = m_key;
            else if (p < 60 && s_valid) end_key = s_key;
            else if (p < 95) end_key = random_key();
            else end_key = other_key();
        end
        // Probe: no output follows an input within a cycle
        if ($urandom_range(0, 3) == 0) begin
            logic             sr;
            logic             mv;
            logic             dr;
            logic [KEY_W-1:0] mk;
            logic [WIDTH-1:0] md;
            logic             sv;
            logic [KEY_W-1:0] sk;
            logic [WIDTH-1:0] sd;
            logic             mr;
            logic             ev;
            logic [KEY_W-1:0] ek;
            #1;
            sr        = s_ready;
            mv        = m_valid;
            dr        = drop;
            mk        = m_key;
            md        = m_data;
            sv        = s_valid;
            sk        = s_key;
            sd        = s_data;
            mr        = m_ready;
            ev        = end_valid;
            ek        = end_key;
            s_valid   = ~sv;
            s_key     = ~sk;
            s_data    = ~sd;
            m_ready   = ~mr;
            end_valid = ~ev;
            end_key   = (m_valid === 1'b1) ? m_key : ~ek;
            #1;
            if (s_ready !== sr || m_valid !== mv || drop !== dr || m_key !== mk || m_data !== md)
                fail("an output follows an input within a cycle");
            end_valid = 1'b1;
            end_key   = mk;
            #1;
            if (s_ready !== sr || m_valid !== mv || drop !== dr || m_key !== mk || m_data !== md)
                fail("an output follows the end strobe within a cycle");
            s_valid   = sv;
            s_key     = sk;
            s_data    = sd;
            m_ready   = mr;
            end_valid = ev;
            end_key   = ek;
        end
    endtask

    task automatic do_reset(int n);
        @(negedge clk);
        if (model.size() > 0) n_resets++;
        rst = 1'b1;
        repeat (n) drive(50, 50, 30);
        @(negedge clk);
        rst       = 1'b0;
        s_valid   = 1'b0;
        end_valid = 1'b0;
    endtask

    initial begin
        void'($value$plusargs("seed=%d", seed));
        void'($value$plusargs("in_pct=%d", in_pct));
        void'($value$plusargs("out_pct=%d", out_pct));
        void'($value$plusargs("end_pct=%d", end_pct));
        void'($value$plusargs("nkeys=%d", nkeys));
        void'($urandom(seed));
        if (nkeys < 1) nkeys = 1;
        if (nkeys > MAX_KEYS) nkeys = MAX_KEYS;
        if (KEY_W < 8 && nkeys > (1 << KEY_W)) nkeys = 1 << KEY_W;
        // Few distinct keys, drawn once
        for (int i = 0; i < nkeys; i++) begin
            bit used;
            do begin
                keys[i] = KEY_W'($urandom);
                used    = 1'b0;
                for (int j = 0; j < i; j++) if (keys[j] == keys[i]) used = 1'b1;
            end while (used);
        end
        repeat (3) @(negedge clk);
        rst = 1'b0;
        @(negedge clk);
        if (m_valid !== 1'b0 || drop !== 1'b0) fail("not empty after reset");

        // Random valid/ready and strobes
        repeat (CYCLES / 2) drive(in_pct, out_pct, end_pct);
        // Nearly full: strobes end entries deep in the FIFO, drops follow one another
        repeat (CYCLES / 8) drive(90, 25, end_pct);
        // Nearly empty: strobes on an empty FIFO and on a push into it
        repeat (CYCLES / 8) drive(15, 100, 40);
        // Bursty: on/off periods on each side, strobes in bursts
        for (int b = 0; b < CYCLES / 64; b++) begin
            int ip;
            int op;
            int ep;
            ip = $urandom_range(0, 1) ? 100 : 0;
            op = $urandom_range(0, 1) ? 100 : 0;
            ep = $urandom_range(0, 1) ? 60 : 0;
            repeat ($urandom_range(1, 2 * DEPTH)) drive(ip, op, ep);
        end

        // Throughput: both sides always on, no strobe
        repeat (2 * DEPTH + 4) drive(100, 100, 0);
        @(negedge clk);
        measuring = 1'b1;
        repeat (500) drive(100, 100, 0);
        measuring = 1'b0;
        $display("MEASURE fifo_end DEPTH=%0d pushes %0d pops %0d in %0d cycles", DEPTH,
                 window_pushes, window_pops, window_cycles);
        if (window_pushes != window_cycles || window_pops != window_cycles)
            fail("not one push and one pop per cycle with both sides always on");

        // Reset under traffic
        repeat (8) begin
            repeat ($urandom_range(DEPTH, 8 * DEPTH)) drive(80, 40, end_pct);
            do_reset($urandom_range(1, 3));
            if (m_valid !== 1'b0 || drop !== 1'b0) fail("not empty after reset under traffic");
        end
        repeat (CYCLES / 8) drive(in_pct, out_pct, end_pct);

        // Drain (an unaccepted push stays until accepted, then none), strobes still on
        repeat (2 * DEPTH + 8) drive(0, 100, end_pct);
        if (model.size() != 0) fail($sformatf("%0d entries left after drain", model.size()));

        $display("tb_fifo_end: DEPTH %0d KEY_W %0d WIDTH %0d, %0d keys", DEPTH, KEY_W, WIDTH,
                 nkeys);
        $display("tb_fifo_end: %0d pushes, %0d pops, %0d drops (%0d back to back)", n_pushes,
                 n_pops, n_drops, n_drops_b2b);
        $display("tb_fifo_end: %0d strobes: %0d held entries ended, %0d pushes ended", n_strobes,
                 n_held_ended, n_push_ended);
        $display("tb_fifo_end: strobes on empty %0d, at a drop %0d, at a taken head %0d",
                 n_empty_strobe, n_strobe_at_drop, n_head_taken);
        $display(
            "tb_fifo_end: strobes at a kept head %0d (then taken %0d), resets with entries %0d",
            n_head_kept, n_kept_shown, n_resets);
        if (n_pops < CYCLES / 20) fail($sformatf("only %0d pops", n_pops));
        if (n_drops < CYCLES / 100) fail($sformatf("only %0d drops", n_drops));
        if (n_held_ended < CYCLES / 100) fail($sformatf("only %0d ended", n_held_ended));
        if (n_push_ended < 20) fail($sformatf("only %0d pushes ended", n_push_ended));
        if (n_empty_strobe < 20) fail($sformatf("only %0d strobes on empty", n_empty_strobe));
        if (n_head_kept < 20) fail($sformatf("only %0d strobes at a kept head", n_head_kept));
        if (n_kept_shown < 20) fail($sformatf("only %0d kept heads taken", n_kept_shown));
        if (n_head_taken < 20) fail($sformatf("only %0d strobes at a taken head", n_head_taken));
        if (n_strobe_at_drop < 20) fail($sformatf("only %0d strobes at a drop", n_strobe_at_drop));
        if (n_drops_b2b < 5) fail($sformatf("only %0d drops back to back", n_drops_b2b));
        if (n_resets < 4) fail($sformatf("only %0d resets with entries held", n_resets));
        if (errors == 0) $display("TEST PASSED");
        else $display("TEST FAILED: %0d errors", errors);
        $finish;
    end

endmodule
