// tb_trace: self-checking unit test of omr_trace against trc_model (written from the Trace
// buffer specification). Each round programs random filters (QPNs and opcodes from small sets,
// so that filters and triggers hit), a random trigger, pre- and post-trigger depths, starts a
// capture, drives random events on the seven sources (phases from idle to every source in every
// cycle, which reaches the lost path), sometimes forces the trigger or stops early, waits for
// DONE or a time limit, then reads TRACE_STATUS, TRACE_WR_PTR, TRACE_TRIG_IDX, TRACE_COUNT and
// TRACE_LOST and the whole ring through the register port and compares them with the model.
// Events keep coming during the read-out (they must be ignored outside PRE and POST).
// Plusargs: +seed=N (1), +rounds=N (12), +max_cycles=N (watchdog, 4,000,000).
module tb_trace #(
    parameter int DEPTH = 256
);
    localparam int NSRC = 7;

    logic               clk = 1'b0;
    logic               rst = 1'b1;
    logic               wr_en = 1'b0;
    logic [       11:0] wr_addr = '0;
    logic [       31:0] wr_data = '0;
    logic [        3:0] wr_strb = '0;
    logic [       31:0] wr_be;
    logic               rd_en = 1'b0;
    logic [       11:0] rd_addr = '0;
    wire  [       31:0] rd_data;
    logic [   NSRC-1:0] src_valid = '0;
    logic [24*NSRC-1:0] src_qpn = '0;
    logic [ 8*NSRC-1:0] src_opcode = '0;
    logic [24*NSRC-1:0] src_psn = '0;
    logic [32*NSRC-1:0] src_info = '0;

    assign wr_be = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};

    always #1 clk = ~clk;

    omr_trace #(
        .DEPTH(DEPTH)
    ) dut (
        .clk       (clk),
        .rst       (rst),
        .wr_en     (wr_en),
        .wr_addr   (wr_addr),
        .wr_data   (wr_data),
        .wr_be     (wr_be[23:0]),
        .rd_en     (rd_en),
        .rd_addr   (rd_addr),
        .rd_data   (rd_data),
        .src_valid (src_valid),
        .src_qpn   (src_qpn),
        .src_opcode(src_opcode),
        .src_psn   (src_psn),
        .src_info  (src_info)
    );

    trc_model #(DEPTH) model = new();
    int                errors = 0;
    int unsigned       seed = 1;
    int unsigned       rounds = 12;
    longint unsigned   max_cycles = 4_000_000;
    longint unsigned   cycle = 0;
    int                ev_pct = 0;  // event probability per source and cycle, percent
    int unsigned n_lost_seen = 0, n_trig_seen = 0, n_done = 0, n_records_checked = 0;

    function void fail(string msg);
        errors++;
        if (errors <= 20) $display("ERROR TRC: %s", msg);
    endfunction

    // The model takes every cycle's inputs at the clock edge
    always @(posedge clk) begin
        bit [23:0] q[NSRC];
        bit [ 7:0] o[NSRC];
        bit [23:0] p[NSRC];
        bit [31:0] i[NSRC];
        cycle++;
        if (!rst) begin
            for (int s = 0; s < NSRC; s++) begin
                q[s] = src_qpn[24*s+:24];
                o[s] = src_opcode[8*s+:8];
                p[s] = src_psn[24*s+:24];
                i[s] = src_info[32*s+:32];
            end
            model.step(src_valid, q, o, p, i, wr_en, wr_addr, wr_data, wr_strb);
        end
        if (cycle > max_cycles) begin
            $display("TEST FAILED: watchdog after %0d cycles", cycle);
            $finish;
        end
    end

    // Random events, driven at the falling edge
    always @(negedge clk) begin
        for (int s = 0; s < NSRC; s++) begin
            src_valid[s]       <= !rst && ($urandom_range(99) < ev_pct);
            src_qpn[24*s+:24]  <= ($urandom_range(9) == 0) ? 24'($urandom) : 24'($urandom_range(7));
            src_opcode[8*s+:8] <= ($urandom_range(3) == 0) ? 8'h18 : 8'($urandom_range(7));
            src_psn[24*s+:24]  <= 24'($urandom);
            src_info[32*s+:32] <= $urandom;
        end
    end

    task automatic reg_write(bit [11:0] a, bit [31:0] d, bit [3:0] strb = 4'hF);
        @(negedge clk);
        wr_en   <= 1'b1;
        wr_addr <= a;
        wr_data <= d;
        wr_strb <= strb;
        @(negedge clk);
        wr_en <= 1'b0;
    endtask

    task automatic reg_read(bit [11:0] a, output bit [31:0] d);
        @(negedge clk);
        rd_en   <= 1'b1;
        rd_addr <= a;
        @(negedge clk);
        rd_en <= 1'b0;
        d = rd_data;
    endtask

    task automatic check_reg(bit [11:0] a, bit [31:0] exp, string what);
        bit [31:0] v;
        reg_read(a, v);
        if (v !== exp) fail($sformatf("%s (0x%03h): read 0x%08h, model 0x%08h", what, a, v, exp));
    endtask

    task automatic program_round();
        bit [31:0] m;
        int unsigned pre, post;
        // Filters: often open, sometimes one QP or an opcode set
        reg_write(12'h020, $urandom_range(7));
        reg_write(12'h024, ($urandom_range(2) == 0) ? 32'h0 : (($urandom_range(1
                  )) ? 32'hFF_FFFF : 32'h6));
        reg_write(12'h028, ($urandom_range(2) == 0) ? {16'd0, 8'h00, 8'($urandom_range(7
                  ))} : {16'd0, 8'($urandom_range(7)), 8'($urandom_range(7))});
        // Trigger: a source mask (sometimes none), a QP, an opcode
        m = ($urandom_range(5) == 0) ? 32'd0 : 32'($urandom_range(127));
        reg_write(12'h02C, {8'd0, 8'($urandom_range(7)), 8'($urandom_range(24)), 1'b0, m[6:0]});
        reg_write(12'h030, $urandom_range(7));
        reg_write(12'h034, ($urandom_range(1)) ? 32'h7 : 32'h0);
        // Depths: within the ring, or past it now and then
        pre = $urandom_range(DEPTH / 2);
        post = ($urandom_range(4) == 0) ? DEPTH + $urandom_range(DEPTH) : $urandom_range(DEPTH / 2);
        if ($urandom_range(5) == 0) post = 0;
        if ($urandom_range(5) == 0) pre = 0;
        reg_write(12'h018, pre);
        // one partial-strobe write of TRACE_POST: the high byte must stay
        reg_write(12'h01C, {16'hFFFF, 16'(post)}, 4'h3);
    endtask

    task automatic run_round(int r);
        int unsigned        len;
        bit          [31:0] v;
        int unsigned        phase_len;
        program_round();
        // start with the source enables in the same write (most sources on)
        reg_write(12'h000, {17'd0, ($urandom_range(3) == 0) ? 7'($urandom) : 7'h7F, 8'd1});
        len = $urandom_range(DEPTH * 4, DEPTH * 12);
        for (int unsigned c = 0; c < len && model.state != 3; c += phase_len) begin
            case ($urandom_range(
                4
            ))
                0: ev_pct = 0;
                1: ev_pct = 5;
                2: ev_pct = 20;
                3: ev_pct = 60;
                default: ev_pct = 100;
            endcase
            phase_len = $urandom_range(10, 200);
            repeat (phase_len) @(negedge clk);
            if ($urandom_range(40) == 0) reg_write(12'h000, {17'd0, 7'h7F, 8'd4});  // force
            if ($urandom_range(200) == 0) break;  // stop early below
        end
        if (model.state != 3) reg_write(12'h000, {17'd0, 7'h7F, 8'd2});  // stop
        if (model.state == 3) n_done++;
        if (model.triggered) n_trig_seen++;
        n_lost_seen += model.lost;
        ev_pct = 30;  // events keep coming, outside the capture
        // Status
        check_reg(12'h004, {28'd0, model.wrapped, model.triggered, 2'(model.state)}, "STATUS");
        check_reg(12'h008, model.wr_ptr, "WR_PTR");
        if (model.triggered) check_reg(12'h00C, model.trig_idx, "TRIG_IDX");
        check_reg(12'h010, model.count, "COUNT");
        check_reg(12'h014, model.lost, "LOST");
        // The whole ring
        for (int unsigned idx = 0; idx < DEPTH; idx++) begin
            if (!model.mem.exists(idx)) continue;
            reg_write(12'h03C, idx);
            for (int w = 0; w < 4; w++) begin
                reg_read(12'h040 + 12'(4 * w), v);
                if (v !== model.mem[idx][32*w+:32])
                    fail($sformatf(
                         "round %0d record %0d word %0d: read 0x%08h, model 0x%08h",
                         r,
                         idx,
                         w,
                         v,
                         model.mem[idx][32*w+:32]
                         ));
            end
            n_records_checked++;
        end
        ev_pct = 0;
    endtask

    initial begin
        void'($value$plusargs("seed=%d", seed));
        void'($value$plusargs("rounds=%d", rounds));
        void'($value$plusargs("max_cycles=%d", max_cycles));
        void'($urandom(seed));
        repeat (5) @(negedge clk);
        rst <= 1'b0;
        repeat (2) @(negedge clk);
        // Reset values and the depth
        check_reg(12'h004, 32'd0, "STATUS after reset");
        check_reg(12'h038, DEPTH, "DEPTH");
        check_reg(12'h000, 32'd0, "CTRL after reset");
        for (int r = 0; r < rounds; r++) run_round(r);
        $display("MEASURE trace: rounds %0d done %0d triggered %0d lost %0d records checked %0d",
                 rounds, n_done, n_trig_seen, n_lost_seen, n_records_checked);
        if (n_trig_seen == 0) fail("no round triggered");
        if (n_lost_seen == 0) fail("no record was lost: the lost path was not reached");
        if (n_done == 0) fail("no round reached DONE");
        if (errors == 0) $display("TEST PASSED");
        else $display("TEST FAILED: %0d errors", errors);
        $finish;
    end
endmodule
