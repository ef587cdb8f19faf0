// tb_fifo_async: self-checking test of omr_fifo_async with two unrelated clocks
// (+s_period_ps, +m_period_ps; default 2500 and 3200, i.e. 400 and 312.5 MHz; m_clk starts
// with an offset that keeps the edges of the two clocks apart) against a queue model.
// Phases: random valid/ready (+in_pct, +out_pct, default 50/50), both sides always on
// (throughput measured; at LOG_DEPTH >= 4 the slower side must move data on at least 90% of
// its cycles), reset of both sides under traffic (both asserted together for 6 cycles of the
// slower clock, the sequencing the design documents), random traffic again, drain.
// Checked: data order and contents; at most 2^LOG_DEPTH + 1 entries accepted ahead of the
// reader (storage plus an output register); m_valid only with data; m_valid/m_data hold while
// not accepted; m_valid rises soon after data is written and s_ready soon after fewer than
// 2^LOG_DEPTH entries are held (bounds in cycles of both clocks); s_ready within 16 cycles
// of the slower clock after reset; nothing from before a reset appears after it.
// +seed=N (default 1). A cycle watchdog ends a hung run as a failure.
module tb_fifo_async #(
    parameter int WIDTH       = 16,
    parameter int LOG_DEPTH   = 4,
    parameter int RAM_STORAGE = 0,
    parameter int CYCLES      = 20000
);

    localparam int DEPTH = 1 << LOG_DEPTH;
    localparam int WATCHDOG_CYCLES = 8 * CYCLES + 20000;

    int               s_period = 2500;
    int               m_period = 3200;
    int               slow_period;
    int               in_pct = 50;
    int               out_pct = 50;
    int               seed = 1;

    logic             s_clk = 1'b0;
    logic             m_clk = 1'b0;
    logic             s_rst = 1'b1;
    logic             m_rst = 1'b1;
    logic             s_valid = 1'b0;
    logic             s_ready;
    logic [WIDTH-1:0] s_data = '0;
    logic             m_valid;
    logic             m_ready = 1'b0;
    logic [WIDTH-1:0] m_data;

    initial begin
        void'($value$plusargs("s_period_ps=%d", s_period));
        void'($value$plusargs("m_period_ps=%d", m_period));
        forever #(s_period / 2) s_clk = ~s_clk;
    end

    initial begin
        #1013;
        forever #(m_period / 2) m_clk = ~m_clk;
    end

    omr_fifo_async #(
        .WIDTH      (WIDTH),
        .LOG_DEPTH  (LOG_DEPTH),
        .RAM_STORAGE(RAM_STORAGE)
    ) dut (
        .s_clk  (s_clk),
        .s_rst  (s_rst),
        .s_valid(s_valid),
        .s_ready(s_ready),
        .s_data (s_data),
        .m_clk  (m_clk),
        .m_rst  (m_rst),
        .m_valid(m_valid),
        .m_ready(m_ready),
        .m_data (m_data)
    );

    logic [WIDTH-1:0] model               [$];
    int               errors = 0;
    int               s_cycles = 0;
    int               m_cycles = 0;
    int               pushes = 0;
    int               pops = 0;
    int               s_pct = 0;
    int               m_pct = 0;
    bit               measuring = 1'b0;
    int               win_s_cycles = 0;
    int               win_m_cycles = 0;
    int               win_pushes = 0;
    int               win_pops = 0;
    bit               m_prev_stall = 1'b0;
    logic [WIDTH-1:0] m_prev_data;
    time              data_since = 0;
    int               max_held = 0;
    time              space_since = 0;

    task automatic fail(string msg);
        errors++;
        if (errors <= 10) $display("[%0t] ERROR tb_fifo_async: %s", $time, msg);
    endtask

    // Write side: model push, capacity
    always @(posedge s_clk) begin
        s_cycles <= s_cycles + 1;
        if (s_cycles > WATCHDOG_CYCLES) begin
            $display("TEST FAILED: watchdog after %0d write-side cycles", s_cycles);
            $finish;
        end
        if (!s_rst) begin
            if (measuring) begin
                win_s_cycles++;
                if (s_valid && s_ready) win_pushes++;
            end
            if (s_valid && s_ready) begin
                model.push_back(s_data);
                pushes++;
                if (model.size() > max_held) max_held = model.size();
                if (model.size() > DEPTH + 1) begin
                    fail($sformatf("%0d entries accepted ahead of the reader", model.size()));
                end
            end
            // s_ready must come back soon after space is free (pointer return path).
            if (model.size() >= DEPTH || s_ready) begin
                space_since = $time;
            end else if ($time - space_since > 2 * m_period + 6 * s_period) begin
                fail("s_ready low long after space was freed");
                space_since = $time;
            end
        end else begin
            space_since = $time;
        end
    end

    // Read side: model pop and compare, FWFT and stability
    always @(posedge m_clk) begin
        m_cycles <= m_cycles + 1;
        if (!m_rst) begin
            if (measuring) begin
                win_m_cycles++;
                if (m_valid && m_ready) win_pops++;
            end
            if (m_prev_stall && !(m_valid && m_data == m_prev_data)) begin
                fail("m_valid/m_data changed while not accepted");
            end
            m_prev_stall <= m_valid && !m_ready;
            m_prev_data  <= m_data;
            if (m_valid && model.size() == 0) fail("m_valid with no data written");
            if (m_valid && m_ready && model.size() > 0) begin
                if (m_data !== model[0])
                    fail($sformatf("popped %h, expected %h", m_data, model[0]));
                void'(model.pop_front());
                pops++;
            end
            if (model.size() == 0 || m_valid) begin
                data_since = $time;
            end else if ($time - data_since > 2 * s_period + 6 * m_period) begin
                fail("m_valid low long after data was written");
                data_since = $time;
            end
        end else begin
            m_prev_stall <= 1'b0;
            data_since = $time;
        end
    end

    function automatic logic [WIDTH-1:0] random_word();
        logic [((WIDTH + 31) / 32) * 32 - 1:0] w;
        for (int k = 0; k < (WIDTH + 31) / 32; k++) w[32*k+:32] = $urandom;
        return w[WIDTH-1:0];
    endfunction

    // Write-side driver: keeps an unaccepted request, draws a new one otherwise
    initial begin
        forever begin
            @(posedge s_clk);
            if (!s_valid || s_ready || s_rst) begin
                s_valid <= !s_rst && ($urandom_range(0, 99) < s_pct);
                s_data  <= random_word();
            end
        end
    end

    // Read-side driver
    initial begin
        forever begin
            @(posedge m_clk);
            m_ready <= ($urandom_range(0, 99) < m_pct);
        end
    end

    task automatic wait_slow(int n);
        #(n * slow_period);
    endtask

    // Both resets asserted together for 6 cycles of the slower clock, each released at an edge
    // of its own clock; no writes until both sides are out of reset.
    task automatic reset_both();
        s_pct = 0;
        @(posedge s_clk);
        s_rst <= 1'b1;
        @(posedge m_clk);
        m_rst <= 1'b1;
        wait_slow(6);
        model.delete();
        @(posedge s_clk);
        s_rst <= 1'b0;
        @(posedge m_clk);
        m_rst <= 1'b0;
        wait_slow(2);
        for (int i = 0; i < 16 && !(s_ready === 1'b1); i++) wait_slow(1);
        if (s_ready !== 1'b1) fail("s_ready low 16 cycles after reset");
    endtask

    initial begin
        void'($value$plusargs("seed=%d", seed));
        void'($value$plusargs("in_pct=%d", in_pct));
        void'($value$plusargs("out_pct=%d", out_pct));
        void'($urandom(seed));
        #1;
        slow_period = (s_period > m_period) ? s_period : m_period;
        reset_both();
        if (m_valid !== 1'b0) fail("m_valid after reset");

        // Random traffic
        s_pct = in_pct;
        m_pct = out_pct;
        wait_slow(CYCLES / 2);

        // Throughput: both sides always on
        s_pct = 100;
        m_pct = 100;
        wait_slow(4 * DEPTH + 20);
        measuring = 1'b1;
        wait_slow(2000);
        measuring = 1'b0;
        if (s_period >= m_period) begin
            $display("MEASURE fifo_async LOG_DEPTH=%0d write side (slower) %0d of %0d cycles",
                     LOG_DEPTH, win_pushes, win_s_cycles);
            if (LOG_DEPTH >= 4 && win_pushes * 10 < win_s_cycles * 9) fail("throughput below 90%");
        end else begin
            $display("MEASURE fifo_async LOG_DEPTH=%0d read side (slower) %0d of %0d cycles",
                     LOG_DEPTH, win_pops, win_m_cycles);
            if (LOG_DEPTH >= 4 && win_pops * 10 < win_m_cycles * 9) fail("throughput below 90%");
        end

        // Reset under traffic
        s_pct = in_pct;
        m_pct = out_pct;
        wait_slow(CYCLES / 8);
        reset_both();
        if (m_valid !== 1'b0) fail("m_valid after reset under traffic");
        s_pct = in_pct;
        wait_slow(CYCLES / 4);

        // Drain
        s_pct = 0;
        m_pct = 100;
        wait_slow(4 * DEPTH + 20);
        if (model.size() != 0) fail($sformatf("%0d entries left after drain", model.size()));
        if (s_valid) fail("write request still pending after drain");

        $display("tb_fifo_async: %0d pushes, %0d pops, at most %0d entries held", pushes, pops,
                 max_held);
        if (errors == 0) $display("TEST PASSED");
        else $display("TEST FAILED: %0d errors", errors);
        $finish;
    end

endmodule
