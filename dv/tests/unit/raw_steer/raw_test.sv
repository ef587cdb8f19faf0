// raw_test: unit test of the raw-queue RX steering unit (Raw-queue RX steering), written from its
// specification. The test drives header records, the register-side write and read ports and
// cfg_udp_port, and checks every result against raw_model (class, raw flag, hash, queue, tag,
// exactly LATENCY cycles after its record, in order, none missing or extra), every read against
// the model's staging copy, and s_reg_wr_ready against the commit rule (low in the COMMIT_BUSY
// cycles after an accepted commit and in reset, high otherwise). Before anything else the
// testbench's Toeplitz is checked against the published RSS vectors. +test=
//   vectors - the RSS verification key committed; TCP, UDP and other-protocol IPv4 frames of the
//             published vectors, tagged and untagged, with and without options: each hash
//             compared with the published figure as well as the model;
//   reset   - no write: the reset staging copy read back (keys 0, entry e = e mod RAW_QUEUES),
//             random traffic steered by it (every hash 0);
//   random  - a random key and table committed, then random records of every stimulus kind
//             (+idle_pct idle cycles), random reads; cfg_udp_port changed between phases with
//             the pipeline empty;
//   rewrite - back-to-back records while the table is rewritten (all or some words) and
//             committed again and again, the key rewritten and committed now and then, words
//             written and left uncommitted for a while, random reads: fails unless commits met
//             records in their cycle and in the next one whose old and new results differ (the
//             torn-free rule fired and was observed on both sides), and unless the commit
//             status was read during a commit and a word read in the cycle its write was
//             accepted (the old word returned);
//   resets  - random traffic and rewrites with the unit reset under traffic (+resets): results
//             of records presented before a reset are not expected, and the model returns to
//             its reset values.
// Every run also fails unless each class 0 to 5 was produced (+min_class, default 20). A cycle
// watchdog (+max_cycles) ends a hung run. Knobs: +records, +idle_pct, +vlan_pct, +rd_pct,
// +wr_gap_pct, +debug.
class raw_test extends omr_test;
    localparam int LATENCY = 5;
    localparam int COMMIT_BUSY = 4;
    localparam int HDR_BYTES = 82;

    typedef struct {
        raw_result_t r;
        longint unsigned due;
        int unsigned tag;
        bit has_pub;
        bit [31:0] pub_hash;
        string what;
    } exp_t;

    typedef struct {
        int unsigned addr;
        bit [31:0]   data;
    } wr_t;

    virtual tb_raw_if vif;
    int unsigned raw_queues;
    int unsigned rss_entries;
    int unsigned max_mtu;
    int unsigned tag_w;
    string mode;
    raw_model model;
    longint unsigned cycle;
    // Knobs
    int unsigned records;
    int unsigned idle_pct;
    int unsigned vlan_pct;
    int unsigned rd_pct;
    int unsigned wr_gap_pct;
    int unsigned min_class;
    int unsigned resets;
    // Stimulus state
    bit traffic_on;
    raw_frame frame_q[$];  // directed records, sent before random ones
    int unsigned n_sent;
    int unsigned n_random_left;
    wr_t wr_q[$];
    bit wr_on;
    wr_t wr_cur;
    int unsigned rd_q[$];  // directed reads, before random ones
    bit rd_pending;
    bit [31:0] rd_expect;
    int unsigned rd_addr_prev;
    bit [31:0] rd_last;
    bit rd_seen;
    // Checking state
    exp_t exp_q[$];
    longint unsigned commit_cycle;
    bit committed_once;
    bit rst_prev;
    // Counts
    int unsigned n_checked;
    int unsigned n_class[8];
    int unsigned n_pub;
    int unsigned n_reads;
    int unsigned n_writes;
    int unsigned n_commits;
    int unsigned n_wr_wait;  // cycles a write or commit waited for ready
    int unsigned n_edge_old;  // a record in its commit's cycle whose new result differs
    int unsigned n_edge_new;  // a record in the cycle after a commit whose old result differs
    int unsigned n_resets;
    int unsigned n_rd_busy;  // reads of the commit status while a commit was in progress
    int unsigned n_rd_wr_same;  // reads of a word in the cycle a write of it was accepted

    function new(virtual omr_clk_if ci, virtual tb_raw_if vif, int unsigned raw_queues,
                 int unsigned rss_entries, int unsigned max_mtu, int unsigned tag_w);
        super.new("raw_test", ci, 2000000);
        this.vif         = vif;
        this.raw_queues  = raw_queues;
        this.rss_entries = rss_entries;
        this.max_mtu     = max_mtu;
        this.tag_w       = tag_w;
        mode             = "random";
        void'($value$plusargs("test=%s", mode));
        model      = new(raw_queues, rss_entries, max_mtu);
        records    = 20000;
        idle_pct   = 20;
        vlan_pct   = 30;
        rd_pct     = 5;
        wr_gap_pct = 30;
        min_class  = 20;
        resets     = 4;
        void'($value$plusargs("records=%d", records));
        void'($value$plusargs("idle_pct=%d", idle_pct));
        void'($value$plusargs("vlan_pct=%d", vlan_pct));
        void'($value$plusargs("rd_pct=%d", rd_pct));
        void'($value$plusargs("wr_gap_pct=%d", wr_gap_pct));
        void'($value$plusargs("min_class=%d", min_class));
        void'($value$plusargs("resets=%d", resets));
        if ($test$plusargs("debug")) omr_log::verbosity = 2;
        cycle          = 0;
        traffic_on     = 1'b0;
        n_sent         = 0;
        n_random_left  = 0;
        wr_on          = 1'b0;
        rd_pending     = 1'b0;
        rd_seen        = 1'b0;
        rd_last        = '0;
        commit_cycle   = 0;
        committed_once = 1'b0;
        rst_prev       = 1'b1;
        n_checked      = 0;
        foreach (n_class[i]) n_class[i] = 0;
        n_pub        = 0;
        n_reads      = 0;
        n_writes     = 0;
        n_commits    = 0;
        n_wr_wait    = 0;
        n_edge_old   = 0;
        n_edge_new   = 0;
        n_resets     = 0;
        n_rd_busy    = 0;
        n_rd_wr_same = 0;
    endfunction

    // ----- Sampling and checks (values of the cycle that ends at this edge) -----

    function bit commit_busy();
        return committed_once && cycle >= commit_cycle + 1 && cycle <= commit_cycle + COMMIT_BUSY;
    endfunction

    function bit [31:0] tag_mask();
        return (32'd1 << tag_w) - 1;
    endfunction

    function void check_result();
        exp_t e;
        if (!vif.steer_valid) return;
        if (exp_q.size() == 0 || exp_q[0].due > cycle) begin
            omr_log::error(
                "RAW_EXTRA", $sformatf(
                "m_steer_valid at cycle %0d with no result due (tag %0h)", cycle, vif.steer_tag));
            return;
        end
        e = exp_q.pop_front();
        n_checked++;
        if (vif.steer_tag != 16'(e.tag))
            omr_log::error("RAW_TAG", $sformatf(
                           "tag %0h, expected %0h: %s", vif.steer_tag, e.tag, e.what));
        if (vif.steer_class != 3'(e.r.cls))
            omr_log::error("RAW_CLASS", $sformatf(
                           "class %0d, expected %0d: %s", vif.steer_class, e.r.cls, e.what));
        if (vif.steer_raw != e.r.raw)
            omr_log::error("RAW_FLAG", $sformatf(
                           "raw %0d, expected %0d: %s", vif.steer_raw, e.r.raw, e.what));
        if (vif.steer_hash != e.r.hash)
            omr_log::error("RAW_HASH", $sformatf(
                           "hash %08h, expected %08h: %s", vif.steer_hash, e.r.hash, e.what));
        if (32'(vif.steer_queue) != e.r.queue)
            omr_log::error("RAW_QUEUE", $sformatf(
                           "queue %0d, expected %0d (hash %08h, entry %0d): %s",
                           vif.steer_queue,
                           e.r.queue,
                           e.r.hash,
                           e.r.hash & (rss_entries - 1),
                           e.what
                           ));
        if (e.has_pub) begin
            n_pub++;
            if (vif.steer_hash != e.pub_hash)
                omr_log::error("RAW_RSS_VECTOR", $sformatf(
                               "hash %08h, published %08h: %s", vif.steer_hash, e.pub_hash, e.what
                               ));
        end
    endfunction

    function void check_missing();
        while (exp_q.size() != 0 && exp_q[0].due <= cycle) begin
            omr_log::error("RAW_MISSING", $sformatf(
                           "no result at cycle %0d for %s", exp_q[0].due, exp_q[0].what));
            void'(exp_q.pop_front());
        end
    endfunction

    function void check_read();
        if (rd_pending) begin
            if (!vif.reg_rd_ack)
                omr_log::error(
                    "RAW_RD_ACK", $sformatf(
                    "no m_reg_rd_valid one cycle after the read of word %0d", rd_addr_prev));
            else if (vif.reg_rd_data != rd_expect)
                omr_log::error(
                    "RAW_RD_DATA", $sformatf(
                    "word %0d read %08h, expected %08h", rd_addr_prev, vif.reg_rd_data, rd_expect));
            rd_last = rd_expect;
            rd_seen = 1'b1;
        end else begin
            if (vif.reg_rd_ack)
                omr_log::error("RAW_RD_ACK", $sformatf(
                               "m_reg_rd_valid at cycle %0d without a read", cycle));
            else if (rd_seen && vif.reg_rd_data != rd_last)
                omr_log::error("RAW_RD_HOLD", $sformatf(
                               "m_reg_rd_data changed to %08h without a read (last %08h)",
                               vif.reg_rd_data,
                               rd_last
                               ));
        end
        rd_pending = 1'b0;
    endfunction

    function void sample ();
        byte unsigned b[HDR_BYTES];
        if (vif.rst) begin
            if (vif.reg_wr_ready)
                omr_log::error("RAW_WR_READY", "s_reg_wr_ready high during reset");
            exp_q.delete();
            frame_meta.delete();
            rd_q.delete();
            prev_valid = 1'b0;
            model.reset();
            committed_once = 1'b0;
            rd_pending     = 1'b0;
            rd_seen        = 1'b0;
            wr_on          = 1'b0;
            rst_prev       = 1'b1;
            return;
        end
        rst_prev = 1'b0;
        // Outputs
        check_result();
        check_missing();
        check_read();
        if (vif.reg_wr_ready == commit_busy())
            omr_log::error("RAW_WR_READY", $sformatf(
                           "s_reg_wr_ready %0d at cycle %0d, %0d cycles after the last commit",
                           vif.reg_wr_ready,
                           cycle,
                           cycle - commit_cycle
                           ));
        // A record of this cycle, steered by the active copies as they are now
        if (vif.hdr_valid) begin
            exp_t        e;
            raw_result_t alt;
            int unsigned len = vif.hdr_len;
            for (int k = 0; k < HDR_BYTES; k++) b[k] = vif.hdr_data[8*k+:8];
            e.r       = model.steer(b, len, vif.hdr_err);
            e.due     = cycle + LATENCY;
            e.tag     = vif.hdr_tag & tag_mask();
            e.has_pub = 1'b0;
            e.what    = "";
            if (frame_meta.size() != 0) begin
                raw_frame f = frame_meta.pop_front();
                e.what = f.describe();
                if (f.kind == "vector") begin
                    e.has_pub  = 1'b1;
                    e.pub_hash = f.pub_hash;
                end
            end
            n_class[e.r.cls]++;
            // Records next to a commit: the result under the other copies
            if (vif.reg_wr_valid && vif.reg_wr_ready && vif.reg_wr_addr == 6'd16) begin
                raw_model m2 = new(raw_queues, rss_entries, max_mtu);
                m2.udp_port   = model.udp_port;
                m2.active_key = model.stage_key;
                m2.active_tbl = model.stage_tbl;
                alt           = m2.steer(b, len, vif.hdr_err);
                if (alt.queue != e.r.queue || alt.hash != e.r.hash) n_edge_old++;
            end else if (committed_once && cycle == commit_cycle + 1 && prev_valid) begin
                raw_model m2 = new(raw_queues, rss_entries, max_mtu);
                m2.udp_port   = model.udp_port;
                m2.active_key = prev_key;
                m2.active_tbl = prev_tbl;
                alt           = m2.steer(b, len, vif.hdr_err);
                if (alt.queue != e.r.queue || alt.hash != e.r.hash) n_edge_new++;
            end
            exp_q.push_back(e);
        end
        // A read of this cycle: the word as it is before a write accepted in this cycle
        if (vif.reg_rd_valid) begin
            n_reads++;
            rd_pending   = 1'b1;
            rd_addr_prev = vif.reg_rd_addr;
            if (vif.reg_rd_addr == 6'd16 && commit_busy()) n_rd_busy++;
            if (vif.reg_wr_valid && vif.reg_wr_ready && vif.reg_wr_addr == vif.reg_rd_addr &&
                vif.reg_rd_addr != 6'd16)
                n_rd_wr_same++;
            if (vif.reg_rd_addr == 6'd16) rd_expect = {31'd0, commit_busy()};
            else rd_expect = model.read_word(vif.reg_rd_addr);
        end
        // A write or commit accepted in this cycle
        if (vif.reg_wr_valid && !vif.reg_wr_ready) n_wr_wait++;
        if (vif.reg_wr_valid && vif.reg_wr_ready) begin
            if (vif.reg_wr_addr == 6'd16) begin
                prev_key   = model.active_key;
                prev_tbl   = model.active_tbl;
                prev_valid = 1'b1;
                model.commit();
                commit_cycle   = cycle;
                committed_once = 1'b1;
                n_commits++;
            end else begin
                model.write_word(vif.reg_wr_addr, vif.reg_wr_data);
                n_writes++;
            end
            wr_on = 1'b0;
        end
    endfunction

    byte unsigned prev_key[40];
    int unsigned prev_tbl[];
    bit prev_valid = 1'b0;
    raw_frame frame_meta[$];  // the frames presented, in order, for the messages

    // ----- Driving (inputs of the next cycle) -----

    function void drive();
        raw_frame f;
        bit       send;
        // Header records
        send = 1'b0;
        if (!vif.rst && traffic_on) begin
            if (frame_q.size() != 0) begin
                send = !rng.percent(idle_pct);
                if (send) f = frame_q.pop_front();
            end else if (n_random_left != 0 && !rng.percent(idle_pct)) begin
                f = new();
                f.record(rng, int'(model.udp_port), 78 + max_mtu + 4, n_sent, vlan_pct);
                n_random_left--;
                send = 1'b1;
            end
        end
        if (send) begin
            f.id = n_sent;
            vif.hdr_valid <= 1'b1;
            for (int k = 0; k < HDR_BYTES; k++) vif.hdr_data[8*k+:8] <= f.hdr[k];
            vif.hdr_len <= 16'(f.len);
            vif.hdr_err <= f.err;
            vif.hdr_tag <= 16'(n_sent & tag_mask());
            frame_meta.push_back(f);
            n_sent++;
        end else begin
            vif.hdr_valid <= 1'b0;
            for (int k = 0; k < 82; k += 4) vif.hdr_data[8*k+:32] <= rng.next32();
            vif.hdr_len <= 16'(rng.next32());
            vif.hdr_err <= rng.percent(50);
            vif.hdr_tag <= 16'(rng.next32());
        end
        // Register writes: valid, address and data held until ready
        if (!vif.rst && !wr_on && wr_q.size() != 0 && !rng.percent(wr_gap_pct)) begin
            wr_cur = wr_q.pop_front();
            wr_on  = 1'b1;
        end
        if (wr_on) begin
            vif.reg_wr_valid <= 1'b1;
            vif.reg_wr_addr  <= 6'(wr_cur.addr);
            vif.reg_wr_data  <= wr_cur.data;
        end else begin
            vif.reg_wr_valid <= 1'b0;
            vif.reg_wr_addr  <= 6'(rng.next32());
            vif.reg_wr_data  <= rng.next32();
        end
        // Register reads: directed ones first, else any address now and then
        if (!vif.rst && rd_q.size() != 0) begin
            vif.reg_rd_valid <= 1'b1;
            vif.reg_rd_addr  <= 6'(rd_q.pop_front());
        end else if (!vif.rst && wr_on && rng.percent(2 * rd_pct)) begin
            // the word being written (a read and a write of one word in one cycle)
            vif.reg_rd_valid <= 1'b1;
            vif.reg_rd_addr  <= 6'(wr_cur.addr);
        end else if (!vif.rst && !vif.reg_wr_ready && rng.percent(30)) begin
            // the commit status while a commit is in progress
            vif.reg_rd_valid <= 1'b1;
            vif.reg_rd_addr  <= 6'd16;
        end else if (!vif.rst && rng.percent(rd_pct)) begin
            vif.reg_rd_valid <= 1'b1;
            vif.reg_rd_addr  <= 6'(rng.range(0, 63));
        end else begin
            vif.reg_rd_valid <= 1'b0;
            vif.reg_rd_addr  <= 6'(rng.next32());
        end
    endfunction

    protected task clock_loop();
        forever begin
            @(posedge clk_vif.clk);
            cycle++;
            sample ();
            drive();
        end
    endtask

    // ----- Stimulus -----

    function void queue_write(int unsigned addr, bit [31:0] data);
        wr_t w;
        w.addr = addr;
        w.data = data;
        wr_q.push_back(w);
    endfunction

    function void queue_commit();
        queue_write(16, rng.next32());
    endfunction

    function void queue_key(byte unsigned key[40]);
        for (int w = 0; w < 10; w++) queue_write(w, {key[4*w], key[4*w+1], key[4*w+2], key[4*w+3]});
    endfunction

    // Table words with random entries (random upper bits in each byte, ignored by the unit)
    function void queue_table_words(int unsigned first, int unsigned count);
        for (int j = first; j < first + count && j < rss_entries / 4; j++)
        queue_write(32 + j, rng.next32());
    endfunction

    function void random_key(output byte unsigned key[40]);
        foreach (key[i]) key[i] = rng.next8();
    endfunction

    // Writes to reserved words (ignored) now and then
    function void queue_reserved();
        int unsigned a;
        case (rng.range(
            0, 2
        ))
            0: a = rng.range(10, 15);
            1: a = rng.range(17, 31);
            default: a = (rss_entries / 4 + 32 <= 63) ? rng.range(32 + rss_entries / 4, 63) : 15;
        endcase
        queue_write(a, rng.next32());
    endfunction

    task wait_writes();
        while (wr_q.size() != 0 || wr_on) @(posedge clk_vif.clk);
        repeat (COMMIT_BUSY + 2) @(posedge clk_vif.clk);
    endtask

    task wait_traffic();
        while (frame_q.size() != 0 || n_random_left != 0) @(posedge clk_vif.clk);
        repeat (LATENCY + 3) @(posedge clk_vif.clk);
    endtask

    task set_udp_port(int unsigned port);
        // quasi-static: changed with no record in the pipeline
        traffic_on = 1'b0;
        repeat (LATENCY + 3) @(posedge clk_vif.clk);
        vif.cfg_udp_port <= 16'(port);
        model.udp_port = port;
        @(posedge clk_vif.clk);
        traffic_on = 1'b1;
    endtask

    task read_all();
        // every word once, checked against the staging copy
        for (int a = 0; a < 64; a++) rd_q.push_back(a);
        while (rd_q.size() != 0) @(posedge clk_vif.clk);
        repeat (2) @(posedge clk_vif.clk);
    endtask

    // ----- Tests -----

    task run_vectors();
        byte unsigned key[40];
        typedef struct {
            byte unsigned dst[4];
            int dst_port;
            byte unsigned src[4];
            int src_port;
            bit [31:0] hash_ip;
            bit [31:0] hash_ports;
        } vec_t;
        vec_t v[5];
        // The published IPv4 table, typed in again (raw_toeplitz checks its own copy)
        v[0] = '{'{161, 142, 100, 80}, 1766, '{66, 9, 149, 187}, 2794, 32'h323e8fc2, 32'h51ccc178};
        v[1] = '{'{65, 69, 140, 83}, 4739, '{199, 92, 111, 2}, 14230, 32'hd718262a, 32'hc626b0ea};
        v[2] = '{'{12, 22, 207, 184}, 38024, '{24, 19, 198, 95}, 12898, 32'hd2d0a5de, 32'h5c2b394a};
        v[3] = '{'{209, 142, 163, 6}, 2217, '{38, 27, 205, 30}, 48228, 32'h82989176, 32'hafc7327f};
        v[4] = '{
            '{202, 188, 127, 2},
            1303,
            '{153, 39, 163, 191},
            44251,
            32'h5d1809c5,
            32'h10e828a2
        };
        raw_toeplitz::rss_key(key);
        queue_key(key);
        queue_table_words(0, rss_entries / 4);
        queue_commit();
        wait_writes();
        for (int round = 0; round < 8; round++) begin
            foreach (v[i]) begin
                for (int c = 0; c < 3; c++) begin
                    raw_frame   f = new();
                    raw_class_e cls;
                    cls = (c == 0) ? RAW_CLS_TCP : (c == 1) ? RAW_CLS_UDP : RAW_CLS_IPV4_OTHER;
                    f.build(rng, cls, int'(model.udp_port), (round % 2) * 100,
                            (round >= 4) ? 100 : 0, 0);
                    if (cls == RAW_CLS_UDP && v[i].dst_port == int'(model.udp_port)) continue;
                    f.set_tuple(v[i].src, v[i].dst, v[i].src_port, v[i].dst_port, rng);
                    f.pub_hash = (c == 2) ? v[i].hash_ip : v[i].hash_ports;
                    frame_q.push_back(f);
                end
            end
        end
        traffic_on = 1'b1;
        wait_traffic();
        if (n_pub == 0) omr_log::error("RAW_RSS_VECTOR", "no published vector was checked");
    endtask

    task run_reset();
        read_all();
        traffic_on    = 1'b1;
        n_random_left = records;
        wait_traffic();
        read_all();
    endtask

    task run_random();
        byte unsigned key[40];
        random_key(key);
        queue_key(key);
        queue_table_words(0, rss_entries / 4);
        queue_reserved();
        queue_commit();
        wait_writes();
        read_all();
        for (int ph = 0; ph < 4; ph++) begin
            set_udp_port((ph == 0) ? 4791 : rng.range(0, 65535));
            n_random_left = records / 4;
            wait_traffic();
        end
    endtask

    task run_rewrite();
        byte unsigned key[40];
        idle_pct   = 0;
        wr_gap_pct = 0;
        random_key(key);
        queue_key(key);
        queue_table_words(0, rss_entries / 4);
        queue_commit();
        wait_writes();
        set_udp_port(rng.range(0, 65535));
        n_random_left = records;
        while (n_random_left > 50) begin
            case (rng.range(
                0, 9
            ))
                0, 1, 2, 3: begin  // whole table
                    queue_table_words(0, rss_entries / 4);
                    queue_commit();
                end
                4, 5: begin  // some table words
                    queue_table_words(rng.range(0, rss_entries / 4 - 1), rng.range(1, 3));
                    queue_commit();
                end
                6: begin  // the key
                    random_key(key);
                    queue_key(key);
                    queue_commit();
                end
                7: begin  // key and table, with a reserved write among them
                    random_key(key);
                    queue_key(key);
                    queue_reserved();
                    queue_table_words(0, rss_entries / 4);
                    queue_commit();
                end
                8: begin  // words left uncommitted for a while, then committed
                    queue_table_words(0, rss_entries / 4);
                    for (int w = 0; w < 3; w++) queue_write(rng.range(0, 9), rng.next32());
                    wait_writes();
                    repeat (rng.range(20, 200)) @(posedge clk_vif.clk);
                    queue_commit();
                end
                default: begin  // commits back to back, nothing written in between
                    queue_commit();
                    queue_commit();
                end
            endcase
            wait_writes();
            repeat (rng.range(0, 30)) @(posedge clk_vif.clk);
        end
        wait_traffic();
        read_all();
        if (n_edge_old == 0 || n_edge_new == 0)
            omr_log::error("RAW_COMMIT_EDGE", $sformatf(
                           {
                               "commit rule not reached on both sides: %0d records in a commit's",
                               " cycle and %0d in the next one",
                               " with old and new results differing"
                           },
                           n_edge_old,
                           n_edge_new
                           ));
        if (n_rd_busy == 0 || n_rd_wr_same == 0)
            omr_log::error("RAW_READ_CORNER", $sformatf(
                           {
                               "reads not reached: %0d of the commit status during a commit, %0d",
                               " of a word in the cycle its write was accepted"
                           },
                           n_rd_busy,
                           n_rd_wr_same
                           ));
    endtask

    task run_resets();
        byte unsigned key[40];
        for (int r = 0; r <= resets; r++) begin
            random_key(key);
            queue_key(key);
            queue_table_words(0, rss_entries / 4);
            queue_commit();
            traffic_on    = 1'b1;
            n_random_left = records / (resets + 1);
            repeat (rng.range(20, 60)) @(posedge clk_vif.clk);
            for (int k = 0; k < 3; k++) begin
                queue_table_words(rng.range(0, rss_entries / 4 - 1), 2);
                queue_commit();
                repeat (rng.range(20, 200)) @(posedge clk_vif.clk);
            end
            if (r < resets) begin
                // reset under traffic, a write possibly waiting; the stimulus restarts after it
                repeat (rng.range(0, 7)) @(posedge clk_vif.clk);
                clk_vif.pulse_reset(rng.range(1, 4));
                n_resets++;
                wr_q.delete();
                frame_meta.delete();
                n_random_left = 0;
                repeat (2) @(posedge clk_vif.clk);
                read_all();
            end
        end
        wait_traffic();
    endtask

    virtual task body();
        vif.cfg_udp_port <= 16'd4791;
        model.udp_port = 4791;
        vif.hdr_valid    <= 1'b0;
        vif.reg_wr_valid <= 1'b0;
        vif.reg_rd_valid <= 1'b0;
        if (raw_toeplitz::check_rss_vectors("RAW_TB_TOEPLITZ") != 0) return;
        fork
            clock_loop();
        join_none
        while (vif.rst) @(posedge clk_vif.clk);
        repeat (3) @(posedge clk_vif.clk);
        omr_log::info("TEST", $sformatf(
                      "raw_steer %s: RAW_QUEUES %0d, RSS_ENTRIES %0d, MAX_MTU %0d, TAG_W %0d",
                      mode,
                      raw_queues,
                      rss_entries,
                      max_mtu,
                      tag_w
                      ));
        case (mode)
            "vectors": run_vectors();
            "reset":   run_reset();
            "random":  run_random();
            "rewrite": run_rewrite();
            "resets":  run_resets();
            default:   omr_log::error("RAW_TEST", {"unknown +test=", mode});
        endcase
        wait_writes();
        wait_traffic();
        repeat (LATENCY + 4) @(posedge clk_vif.clk);
    endtask

    virtual function void final_check();
        omr_log::info("RAW", $sformatf(
                      {
                          "%0d records sent, %0d results checked (%0d against published vectors),",
                          " %0d writes, %0d commits, %0d cycles a write waited,",
                          " %0d reads (%0d of the commit status during a commit,",
                          " %0d with a write of their word),",
                          " %0d resets"
                      },
                      n_sent,
                      n_checked,
                      n_pub,
                      n_writes,
                      n_commits,
                      n_wr_wait,
                      n_reads,
                      n_rd_busy,
                      n_rd_wr_same,
                      n_resets
                      ));
        omr_log::info("RAW", $sformatf(
                      {
                          "classes: transport %0d, drop %0d, L2 %0d, IPv4 %0d, IPv4 TCP %0d,",
                          " IPv4 UDP %0d;",
                          " commit edges: %0d old side, %0d new side"
                      },
                      n_class[0],
                      n_class[1],
                      n_class[2],
                      n_class[3],
                      n_class[4],
                      n_class[5],
                      n_edge_old,
                      n_edge_new
                      ));
        if (exp_q.size() != 0)
            omr_log::error("RAW_MISSING", $sformatf("%0d results never came", exp_q.size()));
        if (n_checked == 0) omr_log::error("RAW_NOTHING", "no result was checked");
        if (mode != "vectors") begin
            for (int c = 0; c < 6; c++) begin
                if (n_class[c] < min_class)
                    omr_log::error("RAW_CLASS_COVER", $sformatf(
                                   "class %0d produced %0d times, at least %0d needed",
                                   c,
                                   n_class[c],
                                   min_class
                                   ));
            end
        end
    endfunction
endclass
