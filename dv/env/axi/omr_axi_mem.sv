// omr_axi_mem: AXI4 subordinate memory model, driven through a virtual omr_axi_if.
//
// Storage is sparse (64-byte lines allocated on first write) and reachable by backdoor
// functions (write_bytes, read_bytes, write_u32, ...) for the firmware agent, the reference
// model and the scoreboard. Bytes never written read as uninit_byte (or an address pattern).
//
// Timing, all in cycles of vif.clk:
// - AW, W and AR ready are high in each cycle with probability aw/w/ar_ready_pct, and low while
//   max_wr_accept / max_rd_accept bursts are outstanding in the model (0 = no limit).
// - A write's data is written to memory when its last beat arrives (or, with
//   wr_visible_at_resp, at its B handshake, as AXI4 allows: a read issued before the response
//   may return the old bytes); its B response may be presented wr_lat_fixed +
//   random(0..wr_lat_rand) cycles after the last beat. A read's first beat may be
//   presented rd_lat_fixed + random(0..rd_lat_rand) cycles after its AR handshake.
// - rd_reorder = 1 returns read bursts in any order across IDs (random choice among the ready
//   bursts that are the oldest of their ID), always in order within one ID; 0 returns them in
//   AR order. wr_reorder does the same for B responses. The beats of one read burst are never
//   interleaved with another burst's.
// - Before each R beat and each B response the valid stays low for a cycle with probability
//   r_gap_pct / b_gap_pct; once high it stays high until the handshake.
// Errors: add_error_range() makes every burst that touches [lo, hi] answer SLVERR or DECERR (for
// reads on every beat, with data bytes err_data_byte; an errored write leaves memory unchanged
// unless write_on_error). Protocol checks (reported through omr_log as errors): burst type INCR,
// AxSIZE not above the bus width, span <= max_burst_bytes (1 KB), no crossing of a
// boundary_bytes (4 KB) boundary, wlast on exactly the last beat, strobes only on the beat's
// byte lanes. A burst that fails a check is still carried out as INCR.
// Reset (vif.rst high at a clock edge) drops every burst in flight and keeps the memory.
class omr_axi_mem #(
    int DATA_W = 512,
    int ADDR_W = 48,
    int WID_W  = 5,
    int RID_W  = 6
) extends omr_component;
    localparam int DB = DATA_W / 8;
    localparam int SIZE_FULL = $clog2(DB);
    localparam bit [63:0] BUS_MASK = (DB >= 64) ? '1 : ((64'd1 << DB) - 64'd1);  // bytes of a beat

    virtual omr_axi_if #(
        .DATA_W(DATA_W),
        .ADDR_W(ADDR_W),
        .WID_W (WID_W),
        .RID_W (RID_W)
    ) vif;

    // ----- Configuration (may be changed at any time; applies to bursts accepted afterwards) -----
    int unsigned rd_lat_fixed;
    int unsigned rd_lat_rand;
    int unsigned wr_lat_fixed;
    int unsigned wr_lat_rand;
    bit rd_reorder;
    bit wr_reorder;
    int unsigned aw_ready_pct;
    int unsigned w_ready_pct;
    int unsigned ar_ready_pct;
    int unsigned b_gap_pct;
    int unsigned r_gap_pct;
    int unsigned max_rd_accept;
    int unsigned max_wr_accept;
    bit write_on_error;
    bit wr_visible_at_resp;  // a write's bytes reach the memory at its B handshake (set it idle)
    byte unsigned err_data_byte;
    byte unsigned uninit_byte;
    bit uninit_pattern;
    bit check_full_size;  // also report bursts narrower than the bus
    bit check_idle_at_end;  // report() flags bursts still outstanding
    int unsigned max_burst_bytes;
    int unsigned boundary_bytes;

    // ----- Statistics -----
    longint unsigned cycle;
    int unsigned n_wr_bursts;
    int unsigned n_rd_bursts;
    longint unsigned n_wr_beats;
    longint unsigned n_rd_beats;
    int unsigned n_wr_err;
    int unsigned n_rd_err;
    int unsigned n_rd_reordered;  // read bursts returned ahead of an older outstanding burst
    int unsigned n_b_reordered;  // B responses returned ahead of an older outstanding write
    int unsigned n_protocol_errors;
    int unsigned max_rd_outstanding;
    int unsigned max_wr_outstanding;
    int unsigned n_resets;

    typedef struct {
        longint unsigned lo;
        longint unsigned hi;
        bit [1:0] resp;
        bit on_read;
        bit on_write;
        bit limited;
        int unsigned remaining;
    } err_range_t;

    protected err_range_t err_ranges[$];
    protected bit [511:0] lines[longint unsigned];
    protected bit [63:0] line_mask[longint unsigned];
    protected omr_axi_burst aw_wait[$];  // address accepted, data not complete
    protected bit [DATA_W-1:0] w_data_q[$];  // data beats not yet matched to an address
    protected bit [DB-1:0] w_strb_q[$];
    protected bit w_last_q[$];
    protected omr_axi_burst b_pend[$];  // data complete, response not yet presented
    protected omr_axi_burst rd_pend[$];  // address accepted, first beat not yet presented
    protected omr_axi_burst cur_b;
    protected omr_axi_burst cur_r;
    protected int unsigned cur_r_beat;
    protected bit b_valid_q;
    protected bit r_valid_q;
    protected mailbox #(omr_axi_burst) wr_subs[$];
    protected mailbox #(omr_axi_burst) rd_subs[$];

    function new(
        string name,
        virtual omr_axi_if #(
            .DATA_W(DATA_W),
            .ADDR_W(ADDR_W),
            .WID_W (WID_W),
            .RID_W (RID_W)
        ) vif);
        super.new(name);
        this.vif           = vif;
        rd_lat_fixed       = 20;
        rd_lat_rand        = 0;
        wr_lat_fixed       = 10;
        wr_lat_rand        = 0;
        rd_reorder         = 1'b1;
        wr_reorder         = 1'b1;
        aw_ready_pct       = 100;
        w_ready_pct        = 100;
        ar_ready_pct       = 100;
        b_gap_pct          = 0;
        r_gap_pct          = 0;
        max_rd_accept      = 0;
        max_wr_accept      = 0;
        write_on_error     = 1'b0;
        wr_visible_at_resp = 1'b0;
        err_data_byte      = 8'hEE;
        uninit_byte        = 8'h00;
        uninit_pattern     = 1'b0;
        check_full_size    = 1'b0;
        check_idle_at_end  = 1'b1;
        max_burst_bytes    = 1024;
        boundary_bytes     = 4096;
        if (DATA_W < 8 || DATA_W > 512 || (DATA_W & (DATA_W - 1)) != 0) begin
            omr_log::error("AXI_MEM_CFG", $sformatf(
                           "%s: DATA_W %0d not a power of two in 8..512", name, DATA_W));
        end
        clear_stats();
        cycle      = 0;
        cur_b      = null;
        cur_r      = null;
        cur_r_beat = 0;
        b_valid_q  = 1'b0;
        r_valid_q  = 1'b0;
    endfunction

    function void clear_stats();
        n_wr_bursts        = 0;
        n_rd_bursts        = 0;
        n_wr_beats         = 0;
        n_rd_beats         = 0;
        n_wr_err           = 0;
        n_rd_err           = 0;
        n_rd_reordered     = 0;
        n_b_reordered      = 0;
        n_protocol_errors  = 0;
        max_rd_outstanding = 0;
        max_wr_outstanding = 0;
        n_resets           = 0;
    endfunction

    // Set every ready probability and valid gap at once (pct = probability of ready / of a gap).
    function void set_backpressure(int unsigned ready_pct, int unsigned gap_pct);
        aw_ready_pct = ready_pct;
        w_ready_pct  = ready_pct;
        ar_ready_pct = ready_pct;
        b_gap_pct    = gap_pct;
        r_gap_pct    = gap_pct;
    endfunction

    function void set_latency(int unsigned rd_fixed, int unsigned rd_rand, int unsigned wr_fixed,
                              int unsigned wr_rand);
        rd_lat_fixed = rd_fixed;
        rd_lat_rand  = rd_rand;
        wr_lat_fixed = wr_fixed;
        wr_lat_rand  = wr_rand;
    endfunction

    // ----- Subscribers: completed bursts -----
    function void subscribe_writes(mailbox#(omr_axi_burst) mbx);
        wr_subs.push_back(mbx);
    endfunction

    function void subscribe_reads(mailbox#(omr_axi_burst) mbx);
        rd_subs.push_back(mbx);
    endfunction

    // ----- Error injection -----
    // Every burst touching [lo, hi] (inclusive byte addresses) answers resp; count = 0: every such
    // burst until clear_error_ranges(), else only the next count bursts. The first matching range
    // applies.
    function void add_error_range(longint unsigned lo, longint unsigned hi, bit [1:0] resp,
                                  bit on_read = 1'b1, bit on_write = 1'b1, int unsigned count = 0);
        err_range_t r;
        r.lo        = lo;
        r.hi        = hi;
        r.resp      = resp;
        r.on_read   = on_read;
        r.on_write  = on_write;
        r.limited   = (count != 0);
        r.remaining = count;
        err_ranges.push_back(r);
    endfunction

    function void clear_error_ranges();
        err_ranges.delete();
    endfunction

    protected function bit [1:0] find_error(longint unsigned lo, longint unsigned hi, bit is_write);
        foreach (err_ranges[i]) begin
            if ((is_write ? err_ranges[i].on_write : err_ranges[i].on_read) &&
          (!err_ranges[i].limited || err_ranges[i].remaining != 0) &&
          lo <= err_ranges[i].hi && hi >= err_ranges[i].lo) begin
                if (err_ranges[i].limited) err_ranges[i].remaining--;
                return err_ranges[i].resp;
            end
        end
        return `OMR_AXI_RESP_OKAY;
    endfunction

    // ----- Backdoor access (zero time; also usable while traffic runs) -----
    protected function byte unsigned uninit_value(longint unsigned addr);
        if (uninit_pattern) return 8'(addr ^ (addr >> 8) ^ (addr >> 16) ^ 64'h5a);
        return uninit_byte;
    endfunction

    function byte unsigned read_byte(longint unsigned addr);
        longint unsigned         k;
        int unsigned             o;
        bit              [511:0] l;
        k = addr >> 6;
        o = int'(addr & 64'd63);
        if (line_mask.exists(k) && line_mask[k][o]) begin
            l = lines[k];
            return l[8*o+:8];
        end
        return uninit_value(addr);
    endfunction

    function void write_byte(longint unsigned addr, byte unsigned b);
        longint unsigned         k;
        int unsigned             o;
        bit              [511:0] l;
        bit              [ 63:0] m;
        k = addr >> 6;
        o = int'(addr & 64'd63);
        if (lines.exists(k)) begin
            l = lines[k];
            m = line_mask[k];
        end else begin
            l = '0;
            m = '0;
        end
        l[8*o+:8]    = b;
        m[o]         = 1'b1;
        lines[k]     = l;
        line_mask[k] = m;
    endfunction

    function bit is_written(longint unsigned addr);
        longint unsigned k;
        k = addr >> 6;
        return line_mask.exists(k) && line_mask[k][int'(addr&64'd63)];
    endfunction

    function void write_bytes(longint unsigned addr, const ref byte unsigned data[$]);
        foreach (data[i]) write_byte(addr + 64'(i), data[i]);
    endfunction

    function void read_bytes(longint unsigned addr, int unsigned len, ref byte unsigned data[$]);
        data.delete();
        for (int unsigned i = 0; i < len; i++) data.push_back(read_byte(addr + 64'(i)));
    endfunction

    function void fill(longint unsigned addr, int unsigned len, byte unsigned b);
        for (int unsigned i = 0; i < len; i++) write_byte(addr + 64'(i), b);
    endfunction

    // Fill with bytes from this model's random generator.
    function void fill_random(longint unsigned addr, int unsigned len);
        for (int unsigned i = 0; i < len; i++) write_byte(addr + 64'(i), rng.next8());
    endfunction

    // Little-endian multi-byte access of nbytes (1..64) bytes
    function void write_le(longint unsigned addr, bit [511:0] value, int unsigned nbytes);
        for (int unsigned i = 0; i < nbytes; i++) write_byte(addr + 64'(i), value[8*i+:8]);
    endfunction

    function bit [511:0] read_le(longint unsigned addr, int unsigned nbytes);
        bit [511:0] v;
        v = '0;
        for (int unsigned i = 0; i < nbytes; i++) v[8*i+:8] = read_byte(addr + 64'(i));
        return v;
    endfunction

    function void write_u32(longint unsigned addr, bit [31:0] value);
        write_le(addr, 512'(value), 4);
    endfunction

    function void write_u64(longint unsigned addr, bit [63:0] value);
        write_le(addr, 512'(value), 8);
    endfunction

    function bit [31:0] read_u32(longint unsigned addr);
        return 32'(read_le(addr, 4));
    endfunction

    function bit [63:0] read_u64(longint unsigned addr);
        return 64'(read_le(addr, 8));
    endfunction

    // Index of the first byte that differs from exp, or -1 when all are equal.
    function int compare_bytes(longint unsigned addr, const ref byte unsigned exp[$]);
        foreach (exp[i]) if (read_byte(addr + 64'(i)) != exp[i]) return i;
        return -1;
    endfunction

    // Forget every byte written (memory reads as uninitialized again).
    function void clear();
        lines.delete();
        line_mask.delete();
    endfunction

    // ----- Bus-word access -----
    protected function bit [DATA_W-1:0] read_bus_word(longint unsigned bus_addr);
        longint unsigned              k;
        int unsigned                  off;
        bit              [     511:0] l;
        bit              [DATA_W-1:0] w;
        k   = bus_addr >> 6;
        off = int'(bus_addr & 64'd63);
        if (line_mask.exists(k) && ((line_mask[k] >> off) | ~BUS_MASK) == '1) begin
            l = lines[k];
            return DATA_W'(l >> (8 * off));
        end
        for (int unsigned i = 0; i < DB; i++) w[8*i+:8] = read_byte(bus_addr + 64'(i));
        return w;
    endfunction

    protected function void write_bus_word(longint unsigned bus_addr, bit [DATA_W-1:0] data,
                                           bit [DB-1:0] strb);
        longint unsigned         k;
        int unsigned             off;
        bit              [511:0] l;
        bit              [ 63:0] m;
        k   = bus_addr >> 6;
        off = int'(bus_addr & 64'd63);
        if (lines.exists(k)) begin
            l = lines[k];
            m = line_mask[k];
        end else begin
            l = '0;
            m = '0;
        end
        for (int unsigned i = 0; i < DB; i++) begin
            if (strb[i]) begin
                l[8*(off+i)+:8] = data[8*i+:8];
                m[off+i]        = 1'b1;
            end
        end
        lines[k]     = l;
        line_mask[k] = m;
    endfunction

    // Byte lanes a beat at byte address a may use (INCR, size): [lo, hi]
    protected function void beat_lanes(longint unsigned a, int unsigned size,
                                       output int unsigned lo, output int unsigned hi);
        longint unsigned sz;
        sz = 64'd1 << size;
        lo = int'(a % 64'(DB));
        hi = int'((a & ~(sz - 64'd1)) % 64'(DB)) + int'(sz) - 1;
    endfunction

    // ----- Checks at the address handshake -----
    protected function void check_addr(omr_axi_burst b);
        string           ch;
        longint unsigned sz;
        longint unsigned aligned;
        ch      = b.is_write ? "AW" : "AR";
        sz      = 64'd1 << b.size;
        aligned = b.addr & ~(sz - 64'd1);
        if (b.burst != `OMR_AXI_BURST_INCR) begin
            protocol_error("AXI_BURST_TYPE", $sformatf(
                           "%s burst type %0d, not INCR: %s", ch, b.burst, b.convert2string()));
        end
        if (b.size > SIZE_FULL) begin
            protocol_error(
                "AXI_SIZE", $sformatf(
                "%s size %0d wider than the %0d-bit bus: %s", ch, b.size, DATA_W, b.convert2string()
                ));
        end else if (check_full_size && b.size != SIZE_FULL) begin
            protocol_error("AXI_SIZE", $sformatf("%s narrow burst: %s", ch, b.convert2string()));
        end
        if (b.span_bytes() > max_burst_bytes) begin
            protocol_error("AXI_BURST_LEN", $sformatf(
                           "%s burst of %0d bytes over %0d: %s",
                           ch,
                           b.span_bytes(),
                           max_burst_bytes,
                           b.convert2string()
                           ));
        end
        if ((aligned % 64'(boundary_bytes)) + 64'(b.span_bytes()) > 64'(boundary_bytes)) begin
            protocol_error(
                "AXI_4K_CROSS", $sformatf(
                "%s burst crosses a %0d-byte boundary: %s", ch, boundary_bytes, b.convert2string()
                ));
        end
    endfunction

    protected function void protocol_error(string id, string msg);
        n_protocol_errors++;
        omr_log::error(id, {name, ": ", msg});
    endfunction

    function int unsigned rd_outstanding();
        return rd_pend.size() + ((cur_r != null) ? 1 : 0);
    endfunction

    function int unsigned wr_outstanding();
        return aw_wait.size() + b_pend.size() + ((cur_b != null) ? 1 : 0);
    endfunction

    function bit idle();
        return rd_outstanding() == 0 && wr_outstanding() == 0 && w_data_q.size() == 0;
    endfunction

    protected function int unsigned latency(int unsigned fixed, int unsigned rnd);
        return fixed + ((rnd != 0) ? rng.range(0, rnd) : 0);
    endfunction

    // Remove and return the burst to answer next: the oldest when not reordering, else a random
    // one among the due bursts that are the oldest of their ID.
    protected function omr_axi_burst pick(ref omr_axi_burst q[$], input bit reorder,
                                          output bit reordered);
        int unsigned  cand[$];
        bit           seen[int unsigned];
        int unsigned  k;
        omr_axi_burst b;
        reordered = 1'b0;
        if (q.size() == 0) return null;
        if (!reorder) begin
            if (q[0].due_cycle > cycle) return null;
            b = q[0];
            q.delete(0);
            return b;
        end
        foreach (q[i]) begin
            if (!seen.exists(q[i].axi_id)) begin
                seen[q[i].axi_id] = 1'b1;
                if (q[i].due_cycle <= cycle) cand.push_back(i);
            end
        end
        if (cand.size() == 0) return null;
        k = cand[rng.range(0, cand.size()-1)];
        b = q[k];
        q.delete(k);
        reordered = (k != 0);
        return b;
    endfunction

    // ----- Channel handling, once per clock edge -----
    protected function void sample_aw();
        omr_axi_burst b;
        if (!(vif.awvalid && vif.awready)) return;
        b            = new();
        b.is_write   = 1'b1;
        b.axi_id     = int'(vif.awid);
        b.addr       = 64'(vif.awaddr);
        b.len        = int'(vif.awlen);
        b.size       = int'(vif.awsize);
        b.burst      = vif.awburst;
        b.addr_cycle = cycle;
        check_addr(b);
        b.resp = find_error(b.addr, b.last_addr(), 1'b1);
        aw_wait.push_back(b);
        n_wr_bursts++;
    endfunction

    protected function void sample_w();
        if (!(vif.wvalid && vif.wready)) return;
        w_data_q.push_back(vif.wdata);
        w_strb_q.push_back(vif.wstrb);
        w_last_q.push_back(vif.wlast);
        n_wr_beats++;
    endfunction

    // Match buffered data beats to the oldest write addresses; complete full bursts.
    protected function void match_writes();
        while (aw_wait.size() != 0 && w_data_q.size() != 0) begin
            omr_axi_burst              b;
            bit           [DATA_W-1:0] d;
            bit           [    DB-1:0] s;
            bit                        last;
            int unsigned               n;
            int unsigned               lo;
            int unsigned               hi;
            bit                        done;
            b    = aw_wait[0];
            d    = w_data_q.pop_front();
            s    = w_strb_q.pop_front();
            last = w_last_q.pop_front();
            n    = b.beat_data.size();
            beat_lanes(b.beat_addr(n), b.size, lo, hi);
            for (int unsigned i = 0; i < DB; i++) begin
                if (s[i] && (i < lo || i > hi)) begin
                    protocol_error("AXI_WSTRB", $sformatf(
                                   "W beat %0d strobe 0x%0h outside lanes %0d..%0d: %s",
                                   n,
                                   s,
                                   lo,
                                   hi,
                                   b.convert2string()
                                   ));
                    break;
                end
            end
            b.beat_data.push_back(512'(d));
            b.beat_strb.push_back(64'(s));
            done = 1'b0;
            if (n == b.len) begin
                if (!last)
                    protocol_error(
                        "AXI_WLAST", $sformatf(
                        "no wlast on beat %0d of %0d: %s", n + 1, b.len + 1, b.convert2string()));
                done = 1'b1;
            end else if (last) begin
                protocol_error("AXI_WLAST", $sformatf(
                               "wlast on beat %0d of %0d: %s", n + 1, b.len + 1, b.convert2string()
                               ));
                done = 1'b1;
            end
            if (done) begin
                void'(aw_wait.pop_front());
                complete_write(b);
            end
        end
    endfunction

    protected function void complete_write(omr_axi_burst b);
        b.data_cycle = cycle;
        if (!wr_visible_at_resp) apply_write(b);
        if (b.resp != `OMR_AXI_RESP_OKAY) n_wr_err++;
        b.due_cycle = cycle + 64'(latency(wr_lat_fixed, wr_lat_rand));
        b_pend.push_back(b);
    endfunction

    // The burst's bytes into the memory (none for an error response unless write_on_error)
    protected function void apply_write(omr_axi_burst b);
        int unsigned lo;
        int unsigned hi;
        if (b.resp == `OMR_AXI_RESP_OKAY || write_on_error) begin
            foreach (b.beat_data[i]) begin
                longint unsigned          a;
                bit              [DB-1:0] m;
                a = b.beat_addr(i);
                beat_lanes(a, b.size, lo, hi);
                m = '0;
                for (int unsigned j = lo; j <= hi && j < DB; j++) m[j] = 1'b1;
                write_bus_word(a & ~64'(DB - 1), b.beat_data[i][DATA_W-1:0],
                               b.beat_strb[i][DB-1:0] & m);
            end
        end
    endfunction

    protected function void sample_ar();
        omr_axi_burst b;
        if (!(vif.arvalid && vif.arready)) return;
        b            = new();
        b.is_write   = 1'b0;
        b.axi_id     = int'(vif.arid);
        b.addr       = 64'(vif.araddr);
        b.len        = int'(vif.arlen);
        b.size       = int'(vif.arsize);
        b.burst      = vif.arburst;
        b.addr_cycle = cycle;
        check_addr(b);
        b.resp = find_error(b.addr, b.last_addr(), 1'b0);
        if (b.resp != `OMR_AXI_RESP_OKAY) n_rd_err++;
        b.due_cycle = cycle + 64'(latency(rd_lat_fixed, rd_lat_rand));
        rd_pend.push_back(b);
        n_rd_bursts++;
    endfunction

    protected function void sample_b();
        if (!(b_valid_q && vif.bready)) return;
        if (wr_visible_at_resp) apply_write(cur_b);
        cur_b.done_cycle = cycle;
        foreach (wr_subs[i]) void'(wr_subs[i].try_put(cur_b));
        cur_b     = null;
        b_valid_q = 1'b0;
    endfunction

    protected function void sample_r();
        if (!(r_valid_q && vif.rready)) return;
        r_valid_q = 1'b0;
        n_rd_beats++;
        cur_r_beat++;
        if (cur_r_beat == cur_r.len + 1) begin
            cur_r.done_cycle = cycle;
            foreach (rd_subs[i]) void'(rd_subs[i].try_put(cur_r));
            cur_r = null;
        end
    endfunction

    protected function void drive_ready();
        vif.awready <= rng.percent(
            aw_ready_pct
        ) && (max_wr_accept == 0 || wr_outstanding() < max_wr_accept);
        vif.wready <= rng.percent(w_ready_pct);
        vif.arready <= rng.percent(
            ar_ready_pct
        ) && (max_rd_accept == 0 || rd_outstanding() < max_rd_accept);
    endfunction

    protected function void drive_b();
        bit reordered;
        if (!b_valid_q && !rng.percent(b_gap_pct)) begin
            cur_b = pick(b_pend, wr_reorder, reordered);
            if (cur_b != null) begin
                if (reordered) n_b_reordered++;
                vif.bid   <= WID_W'(cur_b.axi_id);
                vif.bresp <= cur_b.resp;
                b_valid_q = 1'b1;
            end
        end
        vif.bvalid <= b_valid_q;
    endfunction

    protected function void drive_r();
        bit reordered;
        if (!r_valid_q) begin
            if (cur_r == null) begin
                cur_r      = pick(rd_pend, rd_reorder, reordered);
                cur_r_beat = 0;
                if (cur_r != null) begin
                    if (reordered) n_rd_reordered++;
                    cur_r.data_cycle = cycle;
                end
            end
            if (cur_r != null && !rng.percent(r_gap_pct)) begin
                bit              [DATA_W-1:0] d;
                int unsigned                  lo;
                int unsigned                  hi;
                longint unsigned              a;
                bit              [      63:0] m;
                a = cur_r.beat_addr(cur_r_beat);
                beat_lanes(a, cur_r.size, lo, hi);
                m = '0;
                for (int unsigned j = lo; j <= hi && j < DB; j++) m[j] = 1'b1;
                if (cur_r.resp == `OMR_AXI_RESP_OKAY) d = read_bus_word(a & ~64'(DB - 1));
                else d = {DB{err_data_byte}};
                cur_r.beat_data.push_back(512'(d));
                cur_r.beat_strb.push_back(m);
                vif.rid   <= RID_W'(cur_r.axi_id);
                vif.rdata <= d;
                vif.rresp <= cur_r.resp;
                vif.rlast <= (cur_r_beat == cur_r.len);
                r_valid_q = 1'b1;
            end
        end
        vif.rvalid <= r_valid_q;
    endfunction

    protected function void drive_reset();
        vif.awready <= 1'b0;
        vif.wready  <= 1'b0;
        vif.arready <= 1'b0;
        vif.bvalid  <= 1'b0;
        vif.rvalid  <= 1'b0;
        vif.bid     <= '0;
        vif.bresp   <= '0;
        vif.rid     <= '0;
        vif.rdata   <= '0;
        vif.rresp   <= '0;
        vif.rlast   <= 1'b0;
    endfunction

    protected function void do_reset();
        if (wr_outstanding() != 0 || rd_outstanding() != 0 || w_data_q.size() != 0) n_resets++;
        aw_wait.delete();
        w_data_q.delete();
        w_strb_q.delete();
        w_last_q.delete();
        b_pend.delete();
        rd_pend.delete();
        cur_b      = null;
        cur_r      = null;
        cur_r_beat = 0;
        b_valid_q  = 1'b0;
        r_valid_q  = 1'b0;
        drive_reset();
    endfunction

    virtual task run();
        drive_reset();
        forever begin
            @(posedge vif.clk);
            cycle++;
            if (vif.rst) begin
                do_reset();
            end else begin
                sample_aw();
                sample_w();
                sample_ar();
                sample_b();
                sample_r();
                match_writes();
                if (rd_outstanding() > max_rd_outstanding) max_rd_outstanding = rd_outstanding();
                if (wr_outstanding() > max_wr_outstanding) max_wr_outstanding = wr_outstanding();
                drive_ready();
                drive_b();
                drive_r();
            end
        end
    endtask

    virtual function void report();
        string msg;
        msg = $sformatf("%s: %0d write bursts (%0d beats, %0d errors)", name, n_wr_bursts,
                        n_wr_beats, n_wr_err);
        msg = {
            msg,
            $sformatf(
                ", %0d read bursts (%0d beats, %0d errors)", n_rd_bursts, n_rd_beats, n_rd_err
            )
        };
        msg = {msg, $sformatf(", %0d reads and %0d B reordered", n_rd_reordered, n_b_reordered)};
        msg = {
            msg,
            $sformatf(
                ", max outstanding %0d rd / %0d wr, %0d resets with traffic",
                max_rd_outstanding,
                max_wr_outstanding,
                n_resets
            )
        };
        omr_log::info("AXI_MEM", msg);
        if (check_idle_at_end && !idle()) begin
            omr_log::error("AXI_MEM_BUSY", $sformatf(
                           "%s: at end of test %0d reads, %0d writes, %0d W beats outstanding",
                           name,
                           rd_outstanding(),
                           wr_outstanding(),
                           w_data_q.size()
                           ));
        end
        super.report();
    endfunction
endclass
