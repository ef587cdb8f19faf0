// tb_ram_sp: self-checking test of omr_ram_sp against an array model. Every address is
// written first, then random reads and writes (+read_pct/+write_pct of cycles, default 40/40;
// addresses are drawn from a small window half of the time so that a read follows a write to
// the same address often). Checked: rdata equals the model's word in the cycle after each
// read (en && !we); rdata holds in every other cycle, writes included. +seed=N (default 1).
module tb_ram_sp #(
    parameter int WIDTH    = 32,
    parameter int DEPTH    = 64,
    parameter int CYCLES   = 20000,
    parameter bit AUTO_RUN = 1       // 0: wait for run_all() (tb_ram_sweep: many sets, one build)
);

    localparam int ADDR_W = $clog2(DEPTH);

    logic              clk = 1'b0;
    logic              en = 1'b0;
    logic              we = 1'b0;
    logic [ADDR_W-1:0] addr = '0;
    logic [ WIDTH-1:0] wdata = '0;
    logic [ WIDTH-1:0] rdata;

    always #5 clk = ~clk;

    omr_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) dut (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    logic [WIDTH-1:0] model               [DEPTH];
    int               errors = 0;
    int               reads = 0;
    int               writes = 0;
    int               seed = 1;
    int               read_pct = 40;
    int               write_pct = 40;
    bit               checking = 1'b0;
    bit               read_pending = 1'b0;
    logic [WIDTH-1:0] expected;
    logic [WIDTH-1:0] held;
    bit               held_valid = 1'b0;

    task automatic fail(string msg);
        errors++;
        if (errors <= 10) $display("[%0t] ERROR tb_ram_sp: %s", $time, msg);
    endtask

    function automatic logic [WIDTH-1:0] random_word();
        logic [((WIDTH + 31) / 32) * 32 - 1:0] w;
        for (int k = 0; k < (WIDTH + 31) / 32; k++) w[32*k+:32] = $urandom;
        return w[WIDTH-1:0];
    endfunction

    // Monitor: the result of the read issued at the previous edge, or unchanged rdata
    always @(posedge clk) begin
        if (checking) begin
            if (read_pending) begin
                if (rdata !== expected)
                    fail($sformatf("read data %h, expected %h", rdata, expected));
                reads++;
            end else if (held_valid && rdata !== held) begin
                fail($sformatf("rdata changed to %h without a read (was %h)", rdata, held));
            end
        end
        held         = rdata;
        held_valid   = checking && (read_pending || held_valid);
        read_pending = en && !we;
        if (en && !we) expected = model[addr];
        if (en && we) begin
            model[addr] = wdata;
            writes++;
        end
    end

    initial begin
        if (AUTO_RUN) run_all();
    end

    task automatic run_all();
        int window;
        void'($value$plusargs("seed=%d", seed));
        void'($value$plusargs("read_pct=%d", read_pct));
        void'($value$plusargs("write_pct=%d", write_pct));
        void'($urandom(seed));
        @(posedge clk);
        // Fill every address
        for (int a = 0; a < DEPTH; a++) begin
            en    <= 1'b1;
            we    <= 1'b1;
            addr  <= ADDR_W'(a);
            wdata <= random_word();
            @(posedge clk);
        end
        en       <= 1'b0;
        we       <= 1'b0;
        checking <= 1'b1;
        @(posedge clk);
        window = $urandom_range(0, DEPTH - 1);
        for (int c = 0; c < CYCLES; c++) begin
            int r;
            r = $urandom_range(0, 99);
            en <= (r < read_pct + write_pct);
            we <= (r >= read_pct);
            if ($urandom_range(0, 1) == 0) begin
                addr <= ADDR_W'((window + $urandom_range(0, 3)) % DEPTH);
            end else begin
                addr <= ADDR_W'($urandom_range(0, DEPTH - 1));
            end
            if ($urandom_range(0, 255) == 0) window = $urandom_range(0, DEPTH - 1);
            wdata <= random_word();
            @(posedge clk);
        end
        en <= 1'b0;
        repeat (3) @(posedge clk);
        $display("tb_ram_sp: WIDTH=%0d DEPTH=%0d, %0d reads checked, %0d writes", WIDTH, DEPTH,
                 reads, writes);
        if (reads < CYCLES / 10) fail("too few reads checked");
        if (errors == 0) $display("TEST PASSED");
        else $display("TEST FAILED: %0d errors", errors);
        $finish;
    endtask

endmodule
