// key_test: unit test of omr_key_unit (Key and translation unit document; Data structures, "Key
// table entry" and "Page table entry") against key_model, with the key table and page tables
// in key_mem. Keys: NKEYS entries at random indices of a 2^LOG-entry table (more than the key
// cache holds, so sets overflow and entries are evicted), valid or not, random rights, tags,
// protection domains (four), regions contiguous or paged (up to 48 pages, a tenth of the page
// table entries not valid), some regions ending at 2^64; a few key and page table entries
// answer SLVERR. Every lookup's response is checked by tag against the model (code, address,
// translated length; out of request order allowed), every table read against the lookups in
// flight (a key read only for a lookup whose index is in range, a page table read only for a
// lookup that passed every key check on a paged entry, no second read of an entry while one is
// in flight: merges), the read tags below WALKS, no lookup accepted while inv_busy is high,
// and the events 4 to 7 against the reads and responses seen. Phases:
//   pass      - enable 0: code 0, address va mod 2^48, length len; no read, no event;
//   random    - random lookups (mostly inside a region, some across its bounds, some with a
//               wrong tag, PD or right, some out of range or at unused indices), memory
//               latency 10 to 120 and then 150 to 400 cycles (walks pile up: four in flight),
//               response ready 70 %;
//   directed  - one lookup of every code 1 to 9 and of a zero-length access at a region's end;
//   inval     - entries changed in memory while the unit is idle, then invalidation op 0 (the
//               changed key), op 1, op 2 (a changed page table entry) and op 3, each followed
//               by lookups that must see the new entries; one invalidation under traffic.
// The test fails if four walks were never in flight at once, a code was never answered, or no
// key or page entry was seen evicted (read again while valid, with no invalidation between).
class key_test #(
    int DATA_W = 512
) extends omr_test;
    localparam int unsigned NPD = 4;

    virtual tb_key_if #(.DATA_W(DATA_W)) vif;
    int unsigned walks;
    int unsigned key_entries;
    int unsigned page_entries;
    key_mem #(DATA_W) mem;
    key_model #(DATA_W) model;
    longint unsigned cycle;
    // keys
    int unsigned idx_used[$];  // table indices holding an entry
    bit [15:0] pds[NPD];
    int unsigned log_size;
    int unsigned nkeys;
    // lookups in flight, by tag
    key_req pend[int unsigned];
    key_req todo[$];
    protected key_req cur;
    int unsigned rsp_ready_pct;
    // observations
    int unsigned n_req;
    int unsigned n_rsp;
    int unsigned n_code[16];
    int unsigned n_evt[8];
    int unsigned n_viol_rsp;
    int unsigned n_err_rsp;
    int unsigned n_key_evict;
    int unsigned n_pte_evict;
    bit cached_key[longint unsigned];  // entries read valid, without error, since the last inval
    bit cached_pte[longint unsigned];
    int unsigned rd_open[longint unsigned];  // reads in flight by address
    bit [47:0] rd_addr_by_tag[int unsigned];  // walk slot -> address of its read in flight

    function new(virtual omr_clk_if ci, virtual tb_key_if #(.DATA_W(DATA_W)) vif,
                 int unsigned walks, int unsigned key_entries, int unsigned page_entries);
        super.new("key_test", ci, 3000000);
        this.vif          = vif;
        this.walks        = walks;
        this.key_entries  = key_entries;
        this.page_entries = page_entries;
        env               = new("env");
        mem               = new("mem", vif);
        model             = new("model", mem);
        cycle             = 0;
        cur               = null;
        rsp_ready_pct     = 70;
        n_req             = 0;
        n_rsp             = 0;
        n_viol_rsp        = 0;
        n_err_rsp         = 0;
        n_key_evict       = 0;
        n_pte_evict       = 0;
        foreach (n_code[i]) n_code[i] = 0;
        foreach (n_evt[i]) n_evt[i] = 0;
        // more keys than the key cache holds, in a table twice as large
        nkeys    = 3 * key_entries;
        log_size = $clog2(4 * nkeys);
    endfunction

    // ----- tables -----
    protected function bit [255:0] make_entry(int unsigned i, output bit [63:0] start,
                                              output bit [63:0] length, output bit paged,
                                              output bit [47:0] pt);
        bit [255:0] e;
        e      = '0;
        paged  = rng.percent(50);
        length = rng.percent(10) ? 64'd0 : 64'(rng.range(1, paged ? 48 * 4096 : 1 << 20));
        if (rng.percent(8)) start = 64'hFFFF_FFFF_FFFF_FFFF - length + 64'd1;  // ends at 2^64
        else start = rng.next64() & 64'h0000_7FFF_FFFF_FFFF;
        e[`OMR_KEYE_VALID_LSB]     = rng.percent(92);
        e[`OMR_KEYE_ACC_LSB+:4]    = 4'(rng.next32()) | 4'(1 << rng.range(0, 3));
        e[`OMR_KEYE_PAGED_LSB]     = paged;
        e[`OMR_KEYE_TAG_LSB+:8]    = 8'(rng.next32());
        e[`OMR_KEYE_PD_LSB+:16]    = pds[rng.range(0, NPD-1)];
        e[`OMR_KEYE_START_LSB+:64] = start;
        e[`OMR_KEYE_LEN_LSB+:64]   = length;
        if (paged) pt = 48'h0000_4000_0000 + 48'(i) * 48'h1000 + 48'(rng.range(0, 7));
        else pt = 48'(rng.range64(0, 64'h0000_8000_0000_0000 - 64'h20_0000));
        e[`OMR_KEYE_BASE_LSB+:48] = pt;
        return e;
    endfunction

    protected function void write_ptes(bit [63:0] start, bit [63:0] length, bit [47:0] pt);
        longint unsigned        npages;
        bit              [47:0] b;
        b      = {pt[47:3], 3'd0};
        npages = (length == 0) ? 1 : ((start + length - 1) >> 12) - (start >> 12) + 1;
        for (longint unsigned p = 0; p < npages; p++) begin
            bit [63:0] pte;
            pte                        = '0;
            pte[`OMR_PTE_VALID_LSB]    = rng.percent(90);
            pte[`OMR_PTE_PAGE_LSB+:36] = 36'(rng.next64());
            pte[63:48]                 = '0;
            mem.wr_bytes(64'(b) + 64'(8 * p), 256'(pte), 8);
        end
    endfunction

    protected function void build_tables();
        int unsigned used[int unsigned];
        foreach (pds[i]) pds[i] = 16'(rng.next32());
        model.base     = 48'h0000_2000_0000 | 48'(rng.range(0, 31));  // bits 4:0 ignored
        model.log_size = 5'(log_size);
        for (int unsigned k = 0; k < nkeys; k++) begin
            int unsigned         i;
            bit          [255:0] e;
            bit          [ 63:0] st;
            bit          [ 63:0] ln;
            bit                  pg;
            bit          [ 47:0] pt;
            do i = rng.range(0, (1 << log_size) - 1); while (used.exists(i));
            used[i] = 1;
            idx_used.push_back(i);
            e = make_entry(i, st, ln, pg, pt);
            mem.wr_bytes(64'(model.key_entry_addr(24'(i))), e, 32);
            if (pg) write_ptes(st, ln, pt);
        end
        // a few reads that fail
        for (int unsigned k = 0; k < 3; k++)
        mem.err_at[longint'(model.key_entry_addr(24'(idx_used[rng.range(0, nkeys-1)])))] = 1;
    endfunction

    // Mark a few page table entries of paged keys as failing reads
    protected function void pte_errors();
        int unsigned n;
        n = 0;
        foreach (idx_used[k]) begin
            bit [255:0] e;
            e = mem.rd256(64'(model.key_entry_addr(24'(idx_used[k]))));
            if (e[`OMR_KEYE_PAGED_LSB] && n < 3 && rng.percent(20)) begin
                mem.err_at[longint'({e[`OMR_KEYE_BASE_LSB+3+:45], 3'd0})+8] = 1;
                n++;
            end
        end
    endfunction

    // ----- lookups -----
    protected function key_req rand_req();
        key_req              r;
        int unsigned         i;
        bit          [255:0] e;
        bit          [ 63:0] s;
        bit          [ 63:0] l;
        int unsigned         p;
        r = new();
        p = rng.range(0, 99);
        if (p < 3) i = rng.range(1 << log_size, (1 << 24) - 1);  // RANGE
        else if (p < 6) i = rng.range(0, (1 << log_size) - 1);  // often an unused index
        else i = idx_used[rng.range(0, idx_used.size()-1)];
        e     = mem.rd256(64'(model.key_entry_addr(24'(i))));
        s     = e[`OMR_KEYE_START_LSB+:64];
        l     = e[`OMR_KEYE_LEN_LSB+:64];
        r.key = {24'(i), rng.percent(95) ? e[`OMR_KEYE_TAG_LSB+:8] : 8'(rng.next32())};
        r.pd  = rng.percent(95) ? e[`OMR_KEYE_PD_LSB+:16] : pds[rng.range(0, NPD-1)];
        r.acc = 2'(rng.range(0, 3));
        p     = rng.range(0, 99);
        if (p < 80 && l != 0) begin
            longint unsigned o;
            longint unsigned room;
            o     = rng.range64(0, l - 1);
            room  = l - o;
            r.va  = s + o;
            r.len = 32'(rng.range64(0, (room < 9000) ? room : 9000));
        end else if (p < 85) begin
            r.va  = s + l;  // at the end: only a zero length fits
            r.len = rng.percent(50) ? 32'd0 : 32'(rng.range(1, 64));
        end else if (p < 92) begin
            r.va  = s - 64'(rng.range(1, 64));  // before the start
            r.len = 32'(rng.range(0, 512));
        end else begin
            r.va  = s + l - 64'(rng.range(0, 32));  // across the end (or past 2^64)
            r.len = 32'(rng.range(33, 5000));
        end
        return r;
    endfunction

    protected task send(key_req r);
        while (todo.size() >= 2) @(posedge clk_vif.clk);
        todo.push_back(r);
    endtask

    function bit idle();
        return todo.size() == 0 && cur == null && pend.size() == 0 && mem.idle();
    endfunction

    protected task quiesce(string phase);
        int unsigned n;
        n = 0;
        while (!idle() && n < 200000) begin
            @(posedge clk_vif.clk);
            n++;
        end
        if (!idle())
            omr_log::error("KEY_HANG", $sformatf(
                           "%s: %0d lookups unanswered after %0d cycles, %0d reads in flight",
                           phase,
                           pend.size(),
                           n,
                           mem.issued.size()
                           ));
        repeat (10) @(posedge clk_vif.clk);
    endtask

    protected function int free_tag();
        for (int t = 0; t < 256; t++)
        if (!pend.exists(t) && (cur == null || cur.tag != t)) return t;
        return -1;
    endfunction

    // ----- per-cycle checks -----
    protected function void check_rsp();
        key_req      r;
        int unsigned t;
        t = int'(vif.rsp_tag);
        n_rsp++;
        if (!pend.exists(t)) begin
            omr_log::error("KEY_RSP_UNEXPECTED", $sformatf(
                           "response tag %0d code %0d with no lookup of that tag", t, vif.rsp_code
                           ));
            return;
        end
        r = pend[t];
        pend.delete(t);
        n_code[vif.rsp_code]++;
        if (vif.rsp_code >= 1 && vif.rsp_code <= 7) n_viol_rsp++;
        if (vif.rsp_code == 8 || vif.rsp_code == 9) n_err_rsp++;
        if (vif.rsp_code != r.code || vif.rsp_addr != r.addr || vif.rsp_xlen != r.xlen)
            omr_log::error("KEY_RSP", $sformatf(
                           "lookup %s: response code %0d addr %012h xlen %0d",
                           r.convert2string(),
                           vif.rsp_code,
                           vif.rsp_addr,
                           vif.rsp_xlen
                           ));
    endfunction

    // A table read must serve a lookup in flight, one read per entry at a time
    protected function void check_read(key_mem#(DATA_W)::rd_t rd);
        bit legit;
        bit is_key;
        is_key = (rd.len == 32);
        if (rd.len != 32 && rd.len != 8)
            omr_log::error("KEY_RD_LEN", $sformatf(
                           "table read of %0d bytes at %012h (32 or 8)", rd.len, rd.addr));
        if (int'(rd.tag) >= walks)
            omr_log::error("KEY_RD_TAG", $sformatf(
                           "table read tag %0d, not a walk slot below %0d", rd.tag, walks));
        legit = 1'b0;
        foreach (pend[t]) begin
            if (is_key && pend[t].reads_key && pend[t].key_addr == rd.addr) legit = 1'b1;
            if (!is_key && pend[t].reads_pte && pend[t].pte_addr == rd.addr) legit = 1'b1;
        end
        if (!legit)
            omr_log::error("KEY_RD_STRAY", $sformatf(
                           "%s table read at %012h that no lookup in flight needs",
                           is_key ? "key" : "page",
                           rd.addr
                           ));
        if (rd_open.exists(longint'(rd.addr)) && rd_open[longint'(rd.addr)] != 0)
            omr_log::error("KEY_RD_MERGE", $sformatf(
                           "second read of the entry at %012h while one is in flight", rd.addr));
        if (is_key && cached_key.exists(longint'(rd.addr))) n_key_evict++;
        if (!is_key && cached_pte.exists(longint'(rd.addr))) n_pte_evict++;
        if (rd_open.exists(longint'(rd.addr))) rd_open[longint'(rd.addr)]++;
        else rd_open[longint'(rd.addr)] = 1;
        rd_addr_by_tag[int'(rd.tag)] = rd.addr;
    endfunction

    // The head read's data ended: a valid entry read without error is now cached
    protected function void read_landed(key_mem#(DATA_W)::rd_t rd);
        bit [255:0] e;
        rd_open[longint'(rd.addr)]--;
        if (mem.err_at.exists(longint'(rd.addr))) return;
        e = mem.rd256(64'(rd.addr));
        if (rd.len == 32 && e[`OMR_KEYE_VALID_LSB]) cached_key[longint'(rd.addr)] = 1'b1;
        if (rd.len == 8 && e[`OMR_PTE_VALID_LSB]) cached_pte[longint'(rd.addr)] = 1'b1;
    endfunction

    protected task tick();
        forever begin
            key_mem #(DATA_W)::rd_t head;
            int unsigned            n_before;
            @(posedge clk_vif.clk);
            cycle++;
            mem.cycle = cycle;
            n_before  = mem.issued.size();
            if (n_before != 0) head = mem.issued[0];
            mem.observe();
            if (!vif.rst) begin
                foreach (mem.new_reads[i]) check_read(mem.new_reads[i]);
                // the head read ended when the queue shrank beyond the reads just added
                if (n_before != 0 && mem.issued.size() + 1 == n_before + mem.new_reads.size())
                    read_landed(head);
                // no lookup is accepted while an accepted invalidation has not taken effect
                if (vif.req_valid && vif.req_ready && vif.inv_busy)
                    omr_log::error("KEY_INV_ACCEPT", $sformatf(
                                   "lookup %s accepted while an invalidation is pending",
                                   (cur != null) ? cur.convert2string() : "?"
                                   ));
                if (cur != null && vif.req_valid && vif.req_ready) begin
                    cur.acc_cycle = cycle;
                    model.compute(cur);
                    pend[int'(cur.tag)] = cur;
                    cur                 = null;
                    n_req++;
                end
                if (vif.rsp_valid && vif.rsp_ready) check_rsp();
                for (int b = 0; b < 8; b++) if (vif.evt[b]) n_evt[b]++;
            end
            mem.drive();
            if (vif.rst) begin
                vif.req_valid <= 1'b0;
                vif.rsp_ready <= 1'b0;
                continue;
            end
            if (cur == null && todo.size() != 0) begin
                int t;
                t = free_tag();
                if (t >= 0) begin
                    cur     = todo.pop_front();
                    cur.tag = 8'(t);
                end
            end
            vif.req_valid <= (cur != null);
            if (cur != null) begin
                vif.req_key <= cur.key;
                vif.req_pd  <= cur.pd;
                vif.req_acc <= cur.acc;
                vif.req_va  <= cur.va;
                vif.req_len <= cur.len;
                vif.req_tag <= cur.tag;
            end
            vif.rsp_ready <= rng.percent(rsp_ready_pct);
        end
    endtask

    protected task set_cfg(bit en);
        model.en = en;
        vif.cfg_key_en   <= en;
        vif.cfg_key_base <= model.base;
        vif.cfg_key_log  <= model.log_size;
        @(posedge clk_vif.clk);
    endtask

    // Invalidation command; waits until it has taken effect (inv_busy low)
    protected task invalidate(bit [1:0] op, bit [23:0] index);
        vif.inv_op    <= op;
        vif.inv_index <= index;
        vif.inv_valid <= 1'b1;
        do @(posedge clk_vif.clk); while (!vif.inv_ready);
        vif.inv_valid <= 1'b0;
        @(posedge clk_vif.clk);
        while (vif.inv_busy) @(posedge clk_vif.clk);
        if (op == `OMR_KEY_INV_KEYS || op == `OMR_KEY_INV_ALL) cached_key.delete();
        if (op == `OMR_KEY_INV_PAGES || op == `OMR_KEY_INV_ALL) cached_pte.delete();
        if (op == `OMR_KEY_INV_ONE) begin
            longint unsigned a;
            a = longint'(model.key_entry_addr(index));
            if (cached_key.exists(a)) cached_key.delete(a);
        end
    endtask

    // ----- phases -----
    protected task phase_pass(int unsigned n);
        int unsigned ev0[8];
        set_cfg(1'b0);
        ev0 = n_evt;
        for (int unsigned i = 0; i < n; i++) begin
            key_req r;
            r     = new();
            r.key = rng.next32();
            r.pd  = 16'(rng.next32());
            r.acc = 2'(rng.range(0, 3));
            r.va  = rng.next64();
            r.len = rng.next32();
            send(r);
        end
        quiesce("pass-through");
        if (mem.n_key_reads + mem.n_pte_reads != 0)
            omr_log::error("KEY_PASS", "a table was read in pass-through mode");
        foreach (ev0[b])
            if (n_evt[b] != ev0[b])
                omr_log::error("KEY_PASS", $sformatf("event %0d pulsed in pass-through mode", b));
    endtask

    protected task phase_random(int unsigned n);
        for (int unsigned i = 0; i < n; i++) send(rand_req());
        quiesce("random");
    endtask

    // One lookup of each code, built from the tables
    protected task phase_directed();
        int unsigned need  [int unsigned];
        int unsigned guard;
        for (int c = 1; c <= 9; c++) need[c] = 1;
        guard = 0;
        while (need.size() != 0 && guard < 20000) begin
            key_req r;
            r = rand_req();
            model.compute(r);
            if (need.exists(int'(r.code))) begin
                need.delete(int'(r.code));
                send(r);
            end
            guard++;
        end
        foreach (need[c])
            omr_log::error("KEY_NOT_REACHED", $sformatf("no lookup with code %0d could be built", c
                           ));
        quiesce("directed");
    endtask

    // Change a used key entry and a page table entry in memory, then invalidate (ops 0..3)
    protected task phase_inval();
        for (int op = 0; op < 4; op++) begin
            int unsigned         i;
            bit          [255:0] e;
            bit          [ 63:0] st;
            bit          [ 63:0] ln;
            bit                  pg;
            bit          [ 47:0] pt;
            // warm the caches on a few keys, then change them
            for (int unsigned k = 0; k < 40; k++) send(rand_req());
            quiesce("invalidation warm-up");
            i                      = idx_used[rng.range(0, idx_used.size()-1)];
            e                      = make_entry(i, st, ln, pg, pt);
            e[`OMR_KEYE_VALID_LSB] = 1'b1;
            if (op < 2 && pg) begin
                // ops 0 and 1 leave the page cache: the changed key is made contiguous, as its
                // page table entries may be cached (firmware would need op 2 to change them)
                pg                        = 1'b0;
                e[`OMR_KEYE_PAGED_LSB]    = 1'b0;
                e[`OMR_KEYE_BASE_LSB+:48] = 48'(rng.range64(0, 64'h0000_7FFF_FFE0_0000));
            end
            if (op == 0 || op == 1 || op == 3) begin
                mem.wr_bytes(64'(model.key_entry_addr(24'(i))), e, 32);
                if (mem.err_at.exists(longint'(model.key_entry_addr(24'(i)))))
                    mem.err_at.delete(longint'(model.key_entry_addr(24'(i))));
                if (pg) write_ptes(st, ln, pt);
            end
            if (op == 2 || op == 3) begin
                // rewrite every page table entry of every paged key (new pages)
                foreach (idx_used[k]) begin
                    bit [255:0] x;
                    x = mem.rd256(64'(model.key_entry_addr(24'(idx_used[k]))));
                    if (x[`OMR_KEYE_PAGED_LSB])
                        write_ptes(x[`OMR_KEYE_START_LSB+:64], x[`OMR_KEYE_LEN_LSB+:64],
                                   x[`OMR_KEYE_BASE_LSB+:48]);
                end
            end
            invalidate(2'(op), 24'(i));
            for (int unsigned k = 0; k < 60; k++) begin
                key_req r;
                r = rand_req();
                if (k < 20) begin
                    // lookups of the changed key
                    r.key = {24'(i), e[`OMR_KEYE_TAG_LSB+:8]};
                    r.pd  = e[`OMR_KEYE_PD_LSB+:16];
                    r.va  = e[`OMR_KEYE_START_LSB+:64];
                    r.len = 32'(rng.range(0, 100));
                end
                send(r);
            end
            quiesce($sformatf("after invalidation op %0d", op));
        end
        // an invalidation under traffic, no table change: no hang, lookups all answered
        fork
            for (int unsigned k = 0; k < 200; k++) send(rand_req());
            begin
                repeat (rng.range(50, 300)) @(posedge clk_vif.clk);
                invalidate(`OMR_KEY_INV_ALL, '0);
            end
        join
        quiesce("invalidation under traffic");
    endtask

    virtual task body();
        fork
            tick();
        join_none
        vif.inv_valid    <= 1'b0;
        vif.cfg_key_en   <= 1'b0;
        vif.cfg_key_base <= '0;
        vif.cfg_key_log  <= '0;
        while (clk_vif.rst !== 1'b1) @(posedge clk_vif.clk);
        while (clk_vif.rst !== 1'b0) @(posedge clk_vif.clk);
        repeat (5) @(posedge clk_vif.clk);
        build_tables();
        phase_pass(200);
        set_cfg(1'b1);
        phase_random(1500);
        pte_errors();
        mem.lat_min = 150;
        mem.lat_max = 400;
        phase_random(800);
        mem.lat_min = 10;
        mem.lat_max = 120;
        phase_directed();
        phase_inval();
        phase_random(600);
    endtask

    virtual function void final_check();
        $display(
            "MEASURE key: %0d lookups, %0d responses, codes %0d/%0d/%0d/%0d/%0d/%0d/%0d/%0d/%0d/%0d (0..9), %0d key reads, %0d page reads, at most %0d in flight, %0d key and %0d page entries read again (evicted)",
            n_req, n_rsp, n_code[0], n_code[1], n_code[2], n_code[3], n_code[4], n_code[5],
            n_code[6], n_code[7], n_code[8], n_code[9], mem.n_key_reads, mem.n_pte_reads,
            mem.max_inflight, n_key_evict, n_pte_evict);
        $display(
            "MEASURE key events: key hit %0d miss %0d, page hit %0d miss %0d, key reads %0d, page reads %0d, violations %0d, read errors %0d",
            n_evt[0], n_evt[1], n_evt[2], n_evt[3], n_evt[4], n_evt[5], n_evt[6], n_evt[7]);
        if (n_evt[4] != mem.n_key_reads || n_evt[5] != mem.n_pte_reads)
            omr_log::error("KEY_EVT", $sformatf(
                           "read events key %0d page %0d, reads issued key %0d page %0d",
                           n_evt[4],
                           n_evt[5],
                           mem.n_key_reads,
                           mem.n_pte_reads
                           ));
        if (n_evt[6] != n_viol_rsp || n_evt[7] != n_err_rsp)
            omr_log::error("KEY_EVT", $sformatf(
                           "violation events %0d and read error events %0d; responses %0d and %0d",
                           n_evt[6],
                           n_evt[7],
                           n_viol_rsp,
                           n_err_rsp
                           ));
        if (n_evt[0] == 0 || n_evt[1] == 0 || n_evt[2] == 0 || n_evt[3] == 0)
            omr_log::error("KEY_NOT_REACHED", "a cache hit or miss event never pulsed");
        if (pend.size() != 0)
            omr_log::error("KEY_RSP_MISSING", $sformatf("%0d lookups never answered", pend.size()));
        for (int c = 0; c <= 9; c++)
        if (n_code[c] == 0)
            omr_log::error("KEY_NOT_REACHED", $sformatf("no response with code %0d", c));
        if (mem.max_inflight < walks)
            omr_log::error("KEY_NOT_REACHED", $sformatf(
                           "at most %0d table reads in flight, never %0d", mem.max_inflight, walks
                           ));
        if (n_key_evict == 0 || n_pte_evict == 0)
            omr_log::error("KEY_NOT_REACHED", "no key or no page table entry was seen evicted");
    endfunction
endclass
