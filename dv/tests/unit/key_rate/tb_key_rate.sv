// tb_key_rate: rate and latency test of omr_key_unit against its unit document ("Pipeline"):
// a lookup that hits (or needs no table entry) has m_rsp_valid 7 cycles after its s_req
// handshake when the response FIFO is empty, and the unit takes one lookup per cycle. Three
// phases of back-to-back lookups with m_rsp_ready high: pass-through (enable 0: code 0,
// address va mod 2^48, length len), an unpaged key (address base + va - start) and a paged key
// (address page * 4096 + va mod 4096, length up to the page's end); the first lookup of each
// key phase walks its entries through a DMA read model (data 20 cycles after the request).
// Fails unless every lookup of a phase after its warm-up is accepted in consecutive cycles,
// each response comes exactly 7 cycles after its handshake, and its fields are the expected
// ones. The unit's bound checker runs beside it.
`include "omr_defs.vh"

module tb_key_rate #(
    parameter int CONFIG = 0
);
    localparam int DATA_W = `OMR_CFG_SEL(CONFIG, 512, 128);
    localparam int KEY_ENTRIES = `OMR_CFG_SEL(CONFIG, 128, 16);
    localparam int PAGE_ENTRIES = `OMR_CFG_SEL(CONFIG, 256, 32);
    localparam int NLOOKUPS = 1000;
    localparam int HIT_LATENCY = 7;
    localparam int MEM_LATENCY = 20;
    localparam logic [47:0] KEY_BASE = 48'h0000_1000_0000;

    logic clk = 1'b0;
    logic rst = 1'b1;
    always #1250 clk = ~clk;

    // Unit ports
    logic              req_valid = 1'b0;
    logic              req_ready;
    logic [      31:0] req_key = '0;
    logic [      15:0] req_pd = '0;
    logic [       1:0] req_acc = '0;
    logic [      63:0] req_va = '0;
    logic [      31:0] req_len = '0;
    logic [       7:0] req_tag = '0;
    logic              rsp_valid;
    logic [       7:0] rsp_tag;
    logic [       3:0] rsp_code;
    logic [      47:0] rsp_addr;
    logic [      31:0] rsp_xlen;
    logic              inv_ready;
    logic              inv_busy;
    logic              rd_req_valid;
    logic              rd_req_ready = 1'b1;
    logic [      47:0] rd_req_addr;
    logic [      12:0] rd_req_len;
    logic [       7:0] rd_req_tag;
    logic              rd_data_valid = 1'b0;
    logic              rd_data_ready;
    logic [DATA_W-1:0] rd_data_data = '0;
    logic              rd_data_last = 1'b0;
    logic [       7:0] rd_data_tag = '0;
    logic              cfg_key_en = 1'b0;
    logic [       7:0] evt;

    omr_key_unit #(
        .DATA_W      (DATA_W),
        .KEY_ENTRIES (KEY_ENTRIES),
        .PAGE_ENTRIES(PAGE_ENTRIES)
    ) dut (
        .clk            (clk),
        .rst            (rst),
        .s_req_valid    (req_valid),
        .s_req_ready    (req_ready),
        .s_req_key      (req_key),
        .s_req_pd       (req_pd),
        .s_req_acc      (req_acc),
        .s_req_va       (req_va),
        .s_req_len      (req_len),
        .s_req_tag      (req_tag),
        .m_rsp_valid    (rsp_valid),
        .m_rsp_ready    (1'b1),
        .m_rsp_tag      (rsp_tag),
        .m_rsp_code     (rsp_code),
        .m_rsp_addr     (rsp_addr),
        .m_rsp_xlen     (rsp_xlen),
        .s_inv_valid    (1'b0),
        .s_inv_ready    (inv_ready),
        .s_inv_op       (2'd0),
        .s_inv_index    (24'd0),
        .inv_busy       (inv_busy),
        .m_rd_req_valid (rd_req_valid),
        .m_rd_req_ready (rd_req_ready),
        .m_rd_req_addr  (rd_req_addr),
        .m_rd_req_len   (rd_req_len),
        .m_rd_req_tag   (rd_req_tag),
        .s_rd_data_valid(rd_data_valid),
        .s_rd_data_ready(rd_data_ready),
        .s_rd_data_data (rd_data_data),
        .s_rd_data_last (rd_data_last),
        .s_rd_data_tag  (rd_data_tag),
        .s_rd_data_err  (1'b0),
        .cfg_key_en     (cfg_key_en),
        .cfg_key_base   (KEY_BASE),
        .cfg_key_log    (5'd10),
        .evt            (evt)
    );

    // ---------------------------------------------------------------------------------------------
    // Memory: the key table and page table bytes, reads answered in order after MEM_LATENCY
    // ---------------------------------------------------------------------------------------------
    bit [7:0] mem[longint unsigned];
    typedef struct {
        longint unsigned addr;
        int unsigned     len;
        bit [7:0]        tag;
        longint unsigned due;
    } rd_t;
    rd_t             reads      [$];
    longint unsigned cycle = 0;
    int              errors = 0;

    task automatic fail(string msg);
        errors++;
        if (errors <= 10) $display("[%0t] ERROR tb_key_rate: %s", $time, msg);
    endtask

    function automatic void put(longint unsigned addr, logic [255:0] value, int unsigned n);
        for (int unsigned i = 0; i < n; i++) mem[addr+i] = value[8*i+:8];
    endfunction

    function automatic bit [7:0] get(longint unsigned addr);
        return mem.exists(addr) ? mem[addr] : 8'h00;
    endfunction

    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (!rst && rd_req_valid && rd_req_ready) begin
            reads.push_back('{rd_req_addr, rd_req_len, rd_req_tag, cycle + MEM_LATENCY});
        end
    end

    // One read's beats, packed from byte 0, one beat a cycle
    initial begin
        forever begin
            @(posedge clk);
            if (reads.size() != 0 && reads[0].due <= cycle) begin
                rd_t r;
                int  beats;
                r     = reads.pop_front();
                beats = (r.len * 8 + DATA_W - 1) / DATA_W;
                for (int b = 0; b < beats; b++) begin
                    logic [DATA_W-1:0] d;
                    d = '0;
                    for (int i = 0; i < DATA_W / 8; i++) begin
                        if (b * DATA_W / 8 + i < r.len)
                            d[8*i+:8] = get(r.addr + b * DATA_W / 8 + i);
                    end
                    rd_data_valid <= 1'b1;
                    rd_data_data  <= d;
                    rd_data_last  <= (b == beats - 1);
                    rd_data_tag   <= r.tag;
                    @(posedge clk);
                end
                rd_data_valid <= 1'b0;
                rd_data_last  <= 1'b0;
            end
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Lookups and their expected responses (by tag), with the handshake cycle
    // ---------------------------------------------------------------------------------------------
    typedef struct {
        longint unsigned acc_cycle;
        logic [3:0]      code;
        logic [47:0]     addr;
        logic [31:0]     xlen;
    } exp_t;
    exp_t expect_by_tag[int unsigned];
    longint unsigned last_acc = 0;
    int n_acc = 0;
    int n_rsp = 0;
    int n_gap = 0;
    int n_late = 0;
    bit timed = 1'b0;  // phase past its warm-up: rate and latency checked

    always @(posedge clk) begin
        if (!rst && rsp_valid) begin
            n_rsp++;
            if (!expect_by_tag.exists(int'(rsp_tag))) begin
                fail($sformatf("response tag %0d without a lookup", rsp_tag));
            end else begin
                exp_t e;
                e = expect_by_tag[int'(rsp_tag)];
                expect_by_tag.delete(int'(rsp_tag));
                if (rsp_code != e.code || rsp_addr != e.addr || rsp_xlen != e.xlen)
                    fail($sformatf(
                         "tag %0d: code %0d addr %012h xlen %0d, expected %0d %012h %0d",
                         rsp_tag,
                         rsp_code,
                         rsp_addr,
                         rsp_xlen,
                         e.code,
                         e.addr,
                         e.xlen
                         ));
                if (timed && cycle - e.acc_cycle != HIT_LATENCY) begin
                    n_late++;
                    fail($sformatf(
                         "tag %0d: response %0d cycles after its handshake, not %0d",
                         rsp_tag,
                         cycle - e.acc_cycle,
                         HIT_LATENCY
                         ));
                end
            end
        end
    end

    // The phase's lookups, offered back to back: the next one is presented in the cycle after a
    // handshake. Handshakes are sampled at the clock edge, like the unit sees them.
    int          ph_n = 0;
    int          ph_k = 0;
    logic [31:0] ph_key;
    logic [63:0] ph_va0;
    logic [31:0] ph_len;
    logic [ 3:0] ph_code;
    logic [47:0] ph_addr0;
    logic [31:0] ph_xlen;

    always @(posedge clk) begin
        if (!rst && req_valid && req_ready) begin
            if (timed && n_acc != 0 && ph_k != 0 && cycle != last_acc + 1) n_gap++;
            last_acc = cycle;
            // tags are reused every 256 lookups; at most 16 lookups are inside the unit
            expect_by_tag[int'(req_tag)] = '{
                cycle,
                ph_code,
                ph_addr0 + 48'(ph_k % 64) * 48'd8,
                ph_xlen
            };
            n_acc++;
            ph_k++;
        end
        if (ph_k < ph_n) begin
            req_valid <= 1'b1;
            req_key   <= ph_key;
            req_va    <= ph_va0 + 64'(ph_k % 64) * 64'd8;
            req_len   <= ph_len;
            req_tag   <= 8'(ph_k);
        end else begin
            req_valid <= 1'b0;
        end
    end

    task automatic run_lookups(int n, logic [31:0] key, logic [63:0] va0, logic [31:0] len,
                               logic [3:0] code, logic [47:0] addr0, logic [31:0] xlen);
        int wait_cycles;
        ph_key      = key;
        ph_va0      = va0;
        ph_len      = len;
        ph_code     = code;
        ph_addr0    = addr0;
        ph_xlen     = xlen;
        ph_k        = 0;
        ph_n        = n;
        wait_cycles = 0;
        while ((ph_k < ph_n || expect_by_tag.size() != 0) && wait_cycles < 20 * n + 1000) begin
            @(posedge clk);
            wait_cycles++;
        end
        if (ph_k < ph_n) fail($sformatf("%0d of %0d lookups accepted", ph_k, ph_n));
        if (expect_by_tag.size() != 0)
            fail($sformatf("%0d lookups unanswered", expect_by_tag.size()));
        repeat (5) @(posedge clk);
    endtask

    initial begin
        logic [255:0] ent;
        logic [ 63:0] pte;
        repeat (10) @(posedge clk);
        rst <= 1'b0;
        repeat (5) @(posedge clk);

        // Pass-through: address va mod 2^48, length len
        timed = 1'b1;
        run_lookups(NLOOKUPS, 32'h0000_1234, 64'hFFFF_0000_0000_1000, 32'd100, 4'd0,
                    48'h0000_0000_1000, 32'd100);

        // Unpaged key 5 (variant 0x11): start 0x10000, length 1 MB, base 0x2000_0000
        ent                          = '0;
        ent[`OMR_KEYE_VALID_LSB]     = 1'b1;
        ent[`OMR_KEYE_ACC_LSB+:4]    = 4'hF;
        ent[`OMR_KEYE_TAG_LSB+:8]    = 8'h11;
        ent[`OMR_KEYE_PD_LSB+:16]    = 16'h0000;
        ent[`OMR_KEYE_START_LSB+:64] = 64'h1_0000;
        ent[`OMR_KEYE_LEN_LSB+:64]   = 64'h10_0000;
        ent[`OMR_KEYE_BASE_LSB+:48]  = 48'h0000_2000_0000;
        put(KEY_BASE + 5 * 32, ent, 32);
        // Paged key 6 (variant 0x22): start 0x7_3000, 4 pages; page table at 0x3000_0000, the
        // region's second page maps to DRAM page 0x4_5678
        ent                          = '0;
        ent[`OMR_KEYE_VALID_LSB]     = 1'b1;
        ent[`OMR_KEYE_ACC_LSB+:4]    = 4'hF;
        ent[`OMR_KEYE_PAGED_LSB]     = 1'b1;
        ent[`OMR_KEYE_TAG_LSB+:8]    = 8'h22;
        ent[`OMR_KEYE_START_LSB+:64] = 64'h7_3000;
        ent[`OMR_KEYE_LEN_LSB+:64]   = 64'h4000;
        ent[`OMR_KEYE_BASE_LSB+:48]  = 48'h0000_3000_0000;
        put(KEY_BASE + 6 * 32, ent, 32);
        pte                        = '0;
        pte[`OMR_PTE_VALID_LSB]    = 1'b1;
        pte[`OMR_PTE_PAGE_LSB+:36] = 36'h4_5678;
        put(48'h0000_3000_0008, {192'd0, pte}, 8);
        cfg_key_en <= 1'b1;
        @(posedge clk);

        timed = 1'b0;
        run_lookups(1, {24'd5, 8'h11}, 64'h1_0100, 32'd64, 4'd0, 48'h0000_2000_0100, 32'd64);
        timed = 1'b1;
        run_lookups(NLOOKUPS, {24'd5, 8'h11}, 64'h1_0100, 32'd64, 4'd0, 48'h0000_2000_0100, 32'd64);

        // Page 0x7_4000 of the region: DRAM 0x4_5678_000 + offset; 16 bytes each
        timed = 1'b0;
        run_lookups(1, {24'd6, 8'h22}, 64'h7_4200, 32'd16, 4'd0, 48'h0000_4567_8200, 32'd16);
        timed = 1'b1;
        run_lookups(NLOOKUPS, {24'd6, 8'h22}, 64'h7_4200, 32'd16, 4'd0, 48'h0000_4567_8200, 32'd16);

        $display(
            "MEASURE key_rate: %0d lookups, %0d responses, %0d gaps between handshakes, %0d responses not %0d cycles after their handshake",
            n_acc, n_rsp, n_gap, n_late, HIT_LATENCY);
        if (n_gap != 0) fail($sformatf("%0d gaps between back-to-back lookups", n_gap));
        if (n_rsp != n_acc) fail($sformatf("%0d lookups, %0d responses", n_acc, n_rsp));
        if (errors == 0) $display("TEST PASSED");
        else $display("TEST FAILED: %0d errors", errors);
        $finish;
    end

    initial begin
        #2000000000;
        $display("ERROR tb_key_rate: time limit");
        $display("TEST FAILED");
        $finish;
    end
endmodule
