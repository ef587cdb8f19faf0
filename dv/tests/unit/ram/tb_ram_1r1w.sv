// tb_ram_1r1w: self-checking test of omr_ram_1r1w against an array model. Every address is
// written first, then random independent reads and writes (+read_pct/+write_pct of cycles,
// default 60/60; addresses from a small window half of the time, and a read of the address
// being written in the same cycle on about one read in eight). Checked: rd_data equals the
// model's word in the cycle after each read, the word before the write when a write to the
// same address happens in the read's cycle; rd_data holds in cycles after no read.
// +seed=N (default 1).
module tb_ram_1r1w #(
    parameter int WIDTH    = 32,
    parameter int DEPTH    = 64,
    parameter int CYCLES   = 20000,
    parameter bit AUTO_RUN = 1       // 0: wait for run_all() (tb_ram_sweep: many sets, one build)
);

    localparam int ADDR_W = $clog2(DEPTH);

    logic              clk = 1'b0;
    logic              wr_en = 1'b0;
    logic [ADDR_W-1:0] wr_addr = '0;
    logic [ WIDTH-1:0] wr_data = '0;
    logic              rd_en = 1'b0;
    logic [ADDR_W-1:0] rd_addr = '0;
    logic [ WIDTH-1:0] rd_data;

    always #5 clk = ~clk;

    omr_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) dut (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );

    logic [WIDTH-1:0] model               [DEPTH];
    int               errors = 0;
    int               reads = 0;
    int               writes = 0;
    int               collisions = 0;
    int               seed = 1;
    int               read_pct = 60;
    int               write_pct = 60;
    bit               checking = 1'b0;
    bit               read_pending = 1'b0;
    logic [WIDTH-1:0] expected;
    logic [WIDTH-1:0] held;
    bit               held_valid = 1'b0;

    task automatic fail(string msg);
        errors++;
        if (errors <= 10) $display("[%0t] ERROR tb_ram_1r1w: %s", $time, msg);
    endtask

    function automatic logic [WIDTH-1:0] random_word();
        logic [((WIDTH + 31) / 32) * 32 - 1:0] w;
        for (int k = 0; k < (WIDTH + 31) / 32; k++) w[32*k+:32] = $urandom;
        return w[WIDTH-1:0];
    endfunction

    function automatic logic [ADDR_W-1:0] pick_addr(int window);
        if ($urandom_range(0, 1) == 0) return ADDR_W'((window + $urandom_range(0, 3)) % DEPTH);
        return ADDR_W'($urandom_range(0, DEPTH - 1));
    endfunction

    // Monitor: the read sees the array before this edge's write (old data on a collision)
    always @(posedge clk) begin
        if (checking) begin
            if (read_pending) begin
                if (rd_data !== expected) begin
                    fail($sformatf("read data %h, expected %h", rd_data, expected));
                end
                reads++;
            end else if (held_valid && rd_data !== held) begin
                fail($sformatf("rd_data changed to %h without a read (was %h)", rd_data, held));
            end
        end
        held         = rd_data;
        held_valid   = checking && (read_pending || held_valid);
        read_pending = rd_en;
        if (rd_en) expected = model[rd_addr];
        if (rd_en && wr_en && rd_addr == wr_addr) collisions++;
        if (wr_en) begin
            model[wr_addr] = wr_data;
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
            wr_en   <= 1'b1;
            wr_addr <= ADDR_W'(a);
            wr_data <= random_word();
            @(posedge clk);
        end
        wr_en    <= 1'b0;
        checking <= 1'b1;
        @(posedge clk);
        window = $urandom_range(0, DEPTH - 1);
        for (int c = 0; c < CYCLES; c++) begin
            logic [ADDR_W-1:0] wa;
            wa = pick_addr(window);
            wr_en   <= ($urandom_range(0, 99) < write_pct);
            wr_addr <= wa;
            wr_data <= random_word();
            rd_en   <= ($urandom_range(0, 99) < read_pct);
            rd_addr <= ($urandom_range(0, 7) == 0) ? wa : pick_addr(window);
            if ($urandom_range(0, 255) == 0) window = $urandom_range(0, DEPTH - 1);
            @(posedge clk);
        end
        wr_en <= 1'b0;
        rd_en <= 1'b0;
        repeat (3) @(posedge clk);
        $display("tb_ram_1r1w: WIDTH=%0d DEPTH=%0d, %0d reads checked (%0d during a write of the",
                 WIDTH, DEPTH, reads, collisions);
        $display("tb_ram_1r1w: same address), %0d writes", writes);
        if (reads < CYCLES / 10) fail("too few reads checked");
        if (collisions < CYCLES / 100) fail("too few same-address reads and writes");
        if (errors == 0) $display("TEST PASSED");
        else $display("TEST FAILED: %0d errors", errors);
        $finish;
    endtask

endmodule
