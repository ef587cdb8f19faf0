// dma_engine_test: unit test of omr_dma_engine (architecture document, DMA read and write client
// ports; DMA engine document; requirements: AXI4 manager). Three read clients and the four
// write clients (OMR_DMA_NUM_WR) with random requests against omr_axi_mem (latency, read data out
// of order across IDs, B responses out of order, backpressure on every channel); the bound
// omr_axi4_manager_chk checks the AXI4 rules and the outstanding limits. Phases, each ending
// when every client and the bus are idle:
//   random   - mixed lengths 1..4096, boundary-crossing addresses, random ready everywhere;
//   errors   - whole 4 KB pages answer SLVERR or DECERR (reads and writes), requests aimed at
//              them: err reported on exactly the affected requests, every beat delivered;
//   stall    - the gather client holds rd_data ready low for 5,000 cycles; every other read
//              and write client must keep completing requests: at least MIN_PROGRESS in the
//              window, and no read client's oldest request waiting the whole window (a
//              progress check, not a throughput figure: in boot-25g a read client's rate is
//              bounded by its own 256- or 512-byte reorder share against the memory latency);
//   deep     - 200-cycle latency, short requests at full rate: the outstanding-read and -write
//              counts must reach at least half of MAX_RD_OUT / MAX_WR_OUT (measured);
//   reset    - a reset under traffic, then more traffic.
// Every cycle: the scatter completion count (scatter_done_seq) never runs ahead of the
// completed prefix of scatter-client requests (all bytes answered by B), and equals the number
// of scatter requests at the end. At the end every byte of every write region is compared with
// the requests' data, and every guard byte between requests must never have been written.
class dma_engine_test #(
    int DATA_W     = 512,
    int WID_W      = 5,
    int RID_W      = 6,
    int MAX_RD_OUT = 64,
    int MAX_WR_OUT = 32
) extends omr_test;
    localparam int DB = DATA_W / 8;
    localparam int NRD = 3;  // read clients of the engine under test
    localparam int NWR = `OMR_DMA_NUM_WR;  // write clients
    localparam longint unsigned RD_BASE = 64'h0000_0A5A_0000_0000;
    localparam int unsigned RD_SIZE = 256 * 1024;
    localparam longint unsigned WR_BASE = 64'h0000_0123_4000_0000;
    localparam longint unsigned WR_STRIDE = 64'h0000_0000_1000_0000;
    localparam longint unsigned LATENCY_LIMIT = 40000;  // oldest request of a running client
    localparam int unsigned MIN_PROGRESS = 4;  // requests per client in the stall window

    virtual tb_dma_if #(.DATA_W(DATA_W)) vif;
    omr_axi_mem #(DATA_W, 48, WID_W, RID_W) mem;
    dma_shared sh;
    dma_rd_client #(DATA_W) rd[NRD];
    dma_wr_client #(DATA_W) wr[NWR];
    dma_axi_wr_mon #(DATA_W, WID_W, RID_W) wmon;
    // Scatter completion count check
    protected longint unsigned sc_done;  // completions reported by scatter_done_seq
    protected int unsigned sc_prefix;  // accepted scatter requests completed in order
    protected bit [15:0] sc_last;
    protected bit sc_first;
    protected longint unsigned sc_max_lag;
    protected bit running;
    // AXI model statistics gathered across phases (the deep phase clears the model's own)
    protected int unsigned st_rd_reord;
    protected int unsigned st_b_reord;
    protected int unsigned st_rd_err;
    protected int unsigned st_wr_err;

    function new(
        virtual omr_clk_if ci, virtual tb_dma_if #(.DATA_W(DATA_W)) vif,
        virtual omr_axi_if #(
            .DATA_W(DATA_W),
            .ADDR_W(48),
            .WID_W (WID_W),
            .RID_W (RID_W)
        ) axi);
        super.new("dma_engine_test", ci, 3000000);
        this.vif = vif;
        env      = new("env");
        mem      = new("mem", axi);
        env.add_child(mem);
        sh   = new(RD_BASE, RD_SIZE);
        wmon = new("wmon", axi, sh);
        for (int i = 0; i < NRD; i++) begin
            rd[i] = new($sformatf("rd%0d", i), vif, sh, i);
        end
        for (int i = 0; i < NWR; i++) begin
            wr[i] = new($sformatf("wr%0d", i), vif, sh, i, WR_BASE + WR_STRIDE * i);
        end
        sc_done     = 0;
        sc_prefix   = 0;
        sc_first    = 1'b1;
        sc_last     = '0;
        sc_max_lag  = 0;
        running     = 1'b0;
        st_rd_reord = 0;
        st_b_reord  = 0;
        st_rd_err   = 0;
        st_wr_err   = 0;
    endfunction

    protected function void gather_mem_stats();
        st_rd_reord += mem.n_rd_reordered;
        st_b_reord += mem.n_b_reordered;
        st_rd_err += mem.n_rd_err;
        st_wr_err += mem.n_wr_err;
    endfunction

    // ----- Per-cycle activity in a fixed order: monitor, clients, cross checks, then drives -----
    protected function void check_scatter();
        bit                     [15:0] obs;
        dma_wr_client #(DATA_W)        sc;
        sc = wr[`OMR_DMA_WR_SCATTER];
        if (vif.rst) begin
            sc_done   = 0;
            sc_prefix = 0;
            sc_first  = 1'b1;
            return;
        end
        obs = vif.scatter_done_seq;
        if (sc_first) begin
            if (obs != 16'd0) begin
                omr_log::error("DMA_SCATTER_SEQ", $sformatf(
                               "scatter_done_seq is %0d after reset, not 0", obs));
            end
            sc_last  = obs;
            sc_first = 1'b0;
        end
        sc_done += 64'(obs - sc_last);
        sc_last = obs;
        while (sc_prefix < sc.accepted_q.size() &&
               sc.accepted_q[sc_prefix].b_bytes == sc.accepted_q[sc_prefix].len) begin
            sc_prefix++;
        end
        if (sc_done > 64'(sc_prefix)) begin
            omr_log::error("DMA_SCATTER_SEQ", $sformatf(
                           {
                               "scatter_done_seq counts %0d completed requests; only %0d have all ",
                               "their write responses in order"
                           },
                           sc_done,
                           sc_prefix
                           ));
            sc_done = sc_prefix;
        end
        if (64'(sc_prefix) - sc_done > sc_max_lag) sc_max_lag = 64'(sc_prefix) - sc_done;
    endfunction

    protected function void check_progress();
        for (int i = 0; i < NRD; i++) begin
            if (!rd[i].stall && rd[i].oldest_age() > LATENCY_LIMIT) begin
                omr_log::error(
                    "DMA_RD_HANG", $sformatf(
                    "%s: oldest request waiting %0d cycles", rd[i].name, rd[i].oldest_age()));
                rd[i].kill();
            end
        end
    endfunction

    protected task tick();
        forever begin
            @(posedge clk_vif.clk);
            sh.cycle++;
            wmon.sample();
            for (int i = 0; i < NRD; i++) rd[i].sample();
            for (int i = 0; i < NWR; i++) wr[i].sample();
            check_scatter();
            check_progress();
            for (int i = 0; i < NRD; i++) rd[i].drive();
            for (int i = 0; i < NWR; i++) wr[i].drive();
        end
    endtask

    // ----- Phase helpers -----
    protected function bit all_idle();
        for (int i = 0; i < NRD; i++) if (!rd[i].idle()) return 1'b0;
        for (int i = 0; i < NWR; i++) if (!wr[i].idle()) return 1'b0;
        return mem.idle() && wmon.outstanding() == 0;
    endfunction

    protected task quiesce(string phase, int unsigned max_cycles);
        int unsigned n;
        n = 0;
        while (!all_idle()) begin
            @(posedge clk_vif.clk);
            n++;
            if (n == max_cycles) begin
                omr_log::error("DMA_PHASE_HANG", $sformatf(
                               {
                                   "%s: not idle after %0d cycles (rd in flight %0d/%0d/%0d, wr ",
                                   "%0d/%0d/%0d, AXI rd %0d wr %0d)"
                               },
                               phase,
                               n,
                               rd[0].in_flight(),
                               rd[1].in_flight(),
                               rd[2].in_flight(),
                               wr[0].in_flight(),
                               wr[1].in_flight(),
                               wr[2].in_flight(),
                               mem.rd_outstanding(),
                               mem.wr_outstanding()
                               ));
                return;
            end
        end
        repeat (20) @(posedge clk_vif.clk);
        omr_log::info("DMA_PHASE", $sformatf("%s: done at cycle %0d", phase, sh.cycle));
    endtask

    protected function void randomize_clients();
        for (int i = 0; i < NRD; i++) begin
            rd[i].req_pct        = rng.range(20, 90);
            rd[i].ready_pct      = rng.range(40, 100);
            rd[i].max_pending    = rng.range(4, 32);
            rd[i].len_max        = 4096;
            rd[i].err_target_pct = 0;
            rd[i].stall          = 1'b0;
        end
        for (int i = 0; i < NWR; i++) begin
            wr[i].req_pct     = rng.range(20, 90);
            wr[i].ready_pct   = rng.range(40, 100);
            wr[i].data_pct    = rng.range(50, 100);
            wr[i].max_pending = rng.range(4, 32);
            wr[i].len_max     = 4096;
        end
    endfunction

    protected function void issue_all(int unsigned n_rd, int unsigned n_wr);
        for (int i = 0; i < NRD; i++) begin
            rd[i].to_issue = n_rd;
        end
        for (int i = 0; i < NWR; i++) begin
            wr[i].to_issue = n_wr;
        end
    endfunction

    // ----- Phases -----
    protected task phase_random();
        mem.set_latency(30, 60, 10, 40);
        mem.set_backpressure(80, 10);
        randomize_clients();
        issue_all(120, 120);
        quiesce("random", 1500000);
    endtask

    protected task phase_errors();
        longint unsigned p;
        randomize_clients();
        for (int k = 0; k < 2; k++) begin
            p                 = (RD_BASE >> 12) + 64'(rng.range(4 + 24 * k, 20 + 24 * k));
            sh.rd_err_page[p] = 1'b1;
            mem.add_error_range(p << 12, (p << 12) + 64'hfff,
                                (k == 0) ? `OMR_AXI_RESP_SLVERR : `OMR_AXI_RESP_DECERR, 1'b1, 1'b0,
                                0);
        end
        for (int i = 0; i < NWR; i++) begin
            for (int k = 0; k < 2; k++) begin
                p                 = ((wr[i].region_next + 64'd6000 + 64'(k) * 64'd30000) >> 12);
                sh.wr_err_page[p] = 1'b1;
                mem.add_error_range(p << 12, (p << 12) + 64'hfff,
                                    (k == 0) ? `OMR_AXI_RESP_DECERR : `OMR_AXI_RESP_SLVERR, 1'b0,
                                    1'b1, 0);
            end
            rd[i].err_target_pct = 40;
        end
        issue_all(80, 60);
        quiesce("errors", 1500000);
        mem.clear_error_ranges();
        sh.rd_err_page.delete();
        sh.wr_err_page.delete();
        for (int i = 0; i < NRD; i++) rd[i].err_target_pct = 0;
    endtask

    protected task phase_stall();
        int unsigned     done0   [NRD];
        int unsigned     wdone0  [NWR];
        longint unsigned bytes0  [NRD];
        longint unsigned max_age [NRD];
        int unsigned     stalled;
        int unsigned     window;
        stalled = `OMR_DMA_RD_GATHER;
        window  = 5000;
        mem.set_latency(30, 60, 10, 40);
        mem.set_backpressure(90, 5);
        randomize_clients();
        rd[stalled].req_pct     = 100;
        rd[stalled].max_pending = 64;
        rd[stalled].len_max     = 4096;
        rd[stalled].to_issue    = 64;
        rd[stalled].stall       = 1'b1;
        for (int i = 0; i < NRD; i++) begin
            if (i != stalled) rd[i].to_issue = 100000;
        end
        for (int i = 0; i < NWR; i++) begin
            wr[i].to_issue = 100000;
        end
        // Let the stalled client fill its share of the reorder buffer
        repeat (1000) @(posedge clk_vif.clk);
        for (int i = 0; i < NRD; i++) begin
            done0[i]   = rd[i].n_done;
            bytes0[i]  = rd[i].n_bytes;
            max_age[i] = 0;
        end
        for (int i = 0; i < NWR; i++) begin
            wdone0[i] = wr[i].n_done;
        end
        for (int i = 0; i < NWR; i++) omr_log::info("DMA_STALL", wr[i].status());
        for (int unsigned c = 0; c < window; c++) begin
            @(posedge clk_vif.clk);
            for (int i = 0; i < NRD; i++) begin
                if (rd[i].oldest_age() > max_age[i]) max_age[i] = rd[i].oldest_age();
            end
        end
        for (int i = 0; i < NRD; i++) begin
            if (i == stalled) continue;
            $display("%s", $sformatf(
                               {"MEASURE dma stall: read client %0d completed %0d requests (%0d ",
                                "bytes) in %0d ",
                                "cycles while client %0d held ready low; oldest request waited at ",
                                "most %0d cycles"}, i, rd[i].n_done - done0[i],
                                   rd[i].n_bytes - bytes0[i], window, stalled, max_age[i]));
            if (rd[i].n_done - done0[i] < MIN_PROGRESS || max_age[i] >= 64'(window)) begin
                omr_log::error("DMA_STALL_BLOCKS", $sformatf(
                               {
                                   "read client %0d completed only %0d requests while client %0d ",
                                   "stalled"
                               },
                               i,
                               rd[i].n_done - done0[i],
                               stalled
                               ));
            end
        end
        for (int i = 0; i < NWR; i++) begin
            $display("MEASURE dma stall: write client %0d completed %0d requests in %0d cycles", i,
                     wr[i].n_done - wdone0[i], window);
            if (wr[i].n_done - wdone0[i] < MIN_PROGRESS) begin
                omr_log::error("DMA_STALL_BLOCKS", $sformatf(
                               {
                                   "write client %0d completed only %0d requests while ",
                                   "read client ",
                                   "%0d stalled (%s)"
                               },
                               i,
                               wr[i].n_done - wdone0[i],
                               stalled,
                               wr[i].status()
                               ));
            end
        end
        if (rd[stalled].n_done - done0[stalled] > 0) begin
            // it may only finish what it took before ready went low: nothing, since ready is low
            omr_log::error("DMA_STALL", $sformatf(
                           "stalled client %0d completed %0d requests with ready low",
                           stalled,
                           rd[stalled].n_done - done0[stalled]
                           ));
        end
        for (int i = 0; i < NRD; i++) begin
            rd[i].to_issue = 0;
        end
        for (int i = 0; i < NWR; i++) begin
            wr[i].to_issue = 0;
        end
        rd[stalled].stall = 1'b0;
        quiesce("stall", 1500000);
    endtask

    protected task phase_deep();
        int unsigned want_rd;
        int unsigned want_wr;
        mem.set_latency(200, 0, 100, 0);
        mem.set_backpressure(100, 0);
        gather_mem_stats();
        mem.clear_stats();
        for (int i = 0; i < NRD; i++) begin
            rd[i].req_pct     = 100;
            rd[i].ready_pct   = 100;
            rd[i].max_pending = 64;
            rd[i].len_max     = 64;
            wr[i].req_pct     = 100;
        end
        for (int i = 0; i < NWR; i++) begin
            wr[i].ready_pct   = 100;
            wr[i].data_pct    = 100;
            wr[i].max_pending = 64;
            wr[i].len_max     = 64;
        end
        issue_all(200, 150);
        quiesce("deep", 1500000);
        want_rd = MAX_RD_OUT / 2;
        want_wr = MAX_WR_OUT / 2;
        $display("MEASURE dma deep: max outstanding reads %0d (limit %0d), writes %0d (limit %0d)",
                 mem.max_rd_outstanding, MAX_RD_OUT, mem.max_wr_outstanding, MAX_WR_OUT);
        if (mem.max_rd_outstanding < want_rd) begin
            omr_log::error("DMA_OUTSTANDING", $sformatf(
                           "at most %0d reads outstanding with 200-cycle latency, expected >= %0d",
                           mem.max_rd_outstanding,
                           want_rd
                           ));
        end
        if (mem.max_wr_outstanding < want_wr) begin
            omr_log::error("DMA_OUTSTANDING", $sformatf(
                           "at most %0d writes outstanding with 100-cycle latency, expected >= %0d",
                           mem.max_wr_outstanding,
                           want_wr
                           ));
        end
    endtask

    protected task phase_reset();
        int unsigned n;
        mem.set_latency(30, 60, 10, 40);
        mem.set_backpressure(80, 10);
        randomize_clients();
        issue_all(300, 300);
        repeat (rng.range(300, 1500)) @(posedge clk_vif.clk);
        n = rng.range(2, 20);
        omr_log::info("DMA_PHASE", $sformatf("reset for %0d cycles at cycle %0d", n, sh.cycle));
        clk_vif.pulse_reset(n);
        @(posedge clk_vif.clk);
        issue_all(60, 60);
        quiesce("reset", 1500000);
    endtask

    // ----- End checks -----
    protected function void scan_writes();
        int unsigned n_err;
        for (int i = 0; i < NWR; i++) begin
            int unsigned     k;
            longint unsigned a_end;
            dma_req          q     [$];
            q     = wr[i].all_reqs;
            k     = 0;
            n_err = 0;
            a_end = wr[i].region_next + 64'd256;
            for (longint unsigned a = wr[i].region_base; a < a_end; a++) begin
                bit written;
                written = mem.is_written(a);
                while (k < q.size() && q[k].addr + 64'(q[k].len) <= a) k++;
                if (k < q.size() && q[k].contains(a)) begin
                    dma_req       r;
                    int unsigned  off;
                    byte unsigned got;
                    bit           in_err;
                    r      = q[k];
                    off    = int'(a - r.addr);
                    got    = mem.read_byte(a);
                    in_err = 1'b0;
                    foreach (r.err_pages[j]) if (r.err_pages[j] == (a >> 12)) in_err = 1'b1;
                    if (r.killed) begin
                        if (written && got != r.data[off]) begin
                            omr_log::error("DMA_MEM_DATA", $sformatf(
                                           {
                                               "byte 0x%012h of %s (in flight at reset) ",
                                               "is 0x%02h, ",
                                               "exp 0x%02h or unwritten"
                                           },
                                           a,
                                           r.convert2string(),
                                           got,
                                           r.data[off]
                                           ));
                            n_err++;
                        end
                    end else if (in_err) begin
                        if (written) begin
                            omr_log::error("DMA_MEM_DATA", $sformatf(
                                           "byte 0x%012h of %s in an error page was written",
                                           a,
                                           r.convert2string()
                                           ));
                            n_err++;
                        end
                    end else if (!written || got != r.data[off]) begin
                        omr_log::error("DMA_MEM_DATA", $sformatf(
                                       "byte 0x%012h (offset %0d) of %s: %s 0x%02h, exp 0x%02h",
                                       a,
                                       off,
                                       r.convert2string(),
                                       written ? "got" : "unwritten",
                                       got,
                                       r.data[off]
                                       ));
                        n_err++;
                    end
                end else if (written) begin
                    omr_log::error(
                        "DMA_MEM_GUARD", $sformatf(
                        "guard byte 0x%012h outside every request of %s was written", a, wr[i].name
                        ));
                    n_err++;
                end
                if (n_err >= 4) break;
            end
            omr_log::info("DMA_SCAN", $sformatf(
                          "%s: %0d requests, bytes 0x%012h..0x%012h scanned",
                          wr[i].name,
                          q.size(),
                          wr[i].region_base,
                          a_end
                          ));
        end
    endfunction

    virtual task body();
        byte unsigned img[$];
        foreach (sh.rd_image[i]) sh.rd_image[i] = rng.next8();
        for (int unsigned i = 0; i < RD_SIZE; i++) img.push_back(sh.rd_image[i]);
        mem.write_bytes(RD_BASE, img);
        fork
            tick();
        join_none
        while (clk_vif.rst !== 1'b0) @(posedge clk_vif.clk);
        repeat (5) @(posedge clk_vif.clk);
        phase_random();
        phase_errors();
        phase_stall();
        phase_deep();
        phase_reset();
    endtask

    virtual function void final_check();
        int unsigned            total_rd;
        int unsigned            total_wr;
        dma_wr_client #(DATA_W) sc;
        sc = wr[`OMR_DMA_WR_SCATTER];
        scan_writes();
        gather_mem_stats();
        $display("%s",
                 $sformatf(
                     {"MEASURE dma axi: %0d read bursts returned ahead of an older one, %0d B ",
                      "responses ",
                      "ahead of an older one, %0d read and %0d write bursts answered SLVERR/DECERR"
                         }, st_rd_reord, st_b_reord, st_rd_err, st_wr_err));
        if (st_rd_reord == 0 || st_b_reord == 0 || st_rd_err == 0 || st_wr_err == 0) begin
            omr_log::error(
                "DMA_NOT_REACHED",
                "out-of-order read data, out-of-order B or an error response was never produced");
        end
        if (sc_done != 64'(sc.accepted_q.size())) begin
            omr_log::error("DMA_SCATTER_SEQ", $sformatf(
                           {
                               "scatter_done_seq counts %0d, %0d scatter requests completed since ",
                               "reset"
                           },
                           sc_done,
                           sc.accepted_q.size()
                           ));
        end
        total_rd = 0;
        total_wr = 0;
        for (int i = 0; i < NRD; i++) begin
            total_rd += rd[i].n_done;
            omr_log::info("DMA_STATS", $sformatf(
                          "rd%0d: %0d requests, %0d bytes, max latency %0d",
                          i,
                          rd[i].n_done,
                          rd[i].n_bytes,
                          rd[i].max_latency
                          ));
        end
        for (int i = 0; i < NWR; i++) begin
            total_wr += wr[i].n_done;
            omr_log::info("DMA_STATS", $sformatf(
                          "wr%0d: %0d requests, %0d bytes, max latency %0d",
                          i,
                          wr[i].n_done,
                          wr[i].n_bytes,
                          wr[i].max_latency
                          ));
        end
        $display("%s", $sformatf(
                           {"MEASURE dma: %0d read and %0d write requests checked, %0d AXI write ",
                            "bursts, scatter ", "count lag at most %0d"}, total_rd, total_wr,
                               wmon.n_bursts, sc_max_lag));
        if (total_rd < 600 || total_wr < 600) begin
            omr_log::error("DMA_TOO_FEW", $sformatf(
                           "only %0d reads and %0d writes completed", total_rd, total_wr));
        end
    endfunction
endclass
