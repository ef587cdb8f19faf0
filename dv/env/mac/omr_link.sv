// omr_link: joins two MAC agents: frames that end A's DUT sends (A's TX sink) are delivered to
// end B's RX source (direction OMR_LINK_A2B), and B's to A (OMR_LINK_B2A).
//
// Each direction counts the frames entering it from 1 (reset_counts() restarts the count) and
// applies, per frame, independent random impairments at rates in parts per million:
// drop_ppm, dup_ppm (the frame is delivered twice), reorder_ppm (the frame is held back until
// reorder_depth later frames have passed it, or reorder_timeout cycles have passed) and
// corrupt_ppm (one bit flipped at a random offset at or beyond corrupt_min_offset, 18 by default
// so that every corruption falls in a field a check on receive covers; with corrupt_sets_tuser
// the frame also carries tuser, as a MAC reports a bad FCS). target(dir, n, action) applies an
// action to the n-th frame of a direction instead of the random draw. Delivered frames are
// copies: the TX side's frame objects are never changed. Each delivery waits latency_cycles of
// the receiving end's clock. set_enabled(dir, 0) drops every frame (link down).
// history() lists every impairment applied (with the frame it was applied to), for the test's
// expectations. delivered(dir) gives a mailbox of every frame as it is handed to the receiving
// end, in delivery order (after drops, duplicates, reordering and corruption; a corrupted copy
// has its corrupted flag set): what the receiving DUT sees, for the reference model.
class omr_link #(
    int DATA_W = 512
) extends omr_component;
    typedef struct {
        omr_link_dir_e dir;
        int unsigned n;
        omr_link_action_e action;
        omr_eth_frame frame;  // the frame as it entered the link (not to be changed)
    } event_t;

    omr_mac_agent #(DATA_W) end_a;
    omr_mac_agent #(DATA_W) end_b;

    int unsigned drop_ppm[2];
    int unsigned dup_ppm[2];
    int unsigned reorder_ppm[2];
    int unsigned corrupt_ppm[2];
    int unsigned latency_cycles[2];
    bit enabled[2];
    int unsigned reorder_depth;
    int unsigned reorder_timeout;
    bit corrupt_sets_tuser;
    int unsigned corrupt_min_offset;

    int unsigned n_in[2];
    int unsigned n_out[2];
    int unsigned n_drop[2];
    int unsigned n_dup[2];
    int unsigned n_reorder[2];
    int unsigned n_corrupt[2];

    protected mailbox #(omr_eth_frame) in_mbx[2];
    protected bit [4:0] targets[longint unsigned];
    protected event_t events[$];
    protected mailbox #(omr_eth_frame) deliv_subs[2][$];

    localparam int ACT_DROP = 0;
    localparam int ACT_DUP = 1;
    localparam int ACT_REORDER = 2;
    localparam int ACT_CORRUPT = 3;
    localparam int ACT_FCS = 4;

    function new(string name, omr_mac_agent#(DATA_W) end_a, omr_mac_agent#(DATA_W) end_b);
        super.new(name);
        this.end_a = end_a;
        this.end_b = end_b;
        in_mbx[0]  = end_a.tx_frames();
        in_mbx[1]  = end_b.tx_frames();
        for (int d = 0; d < 2; d++) begin
            drop_ppm[d]       = 0;
            dup_ppm[d]        = 0;
            reorder_ppm[d]    = 0;
            corrupt_ppm[d]    = 0;
            latency_cycles[d] = 0;
            enabled[d]        = 1'b1;
        end
        reorder_depth      = 1;
        reorder_timeout    = 2000;
        corrupt_sets_tuser = 1'b0;
        corrupt_min_offset = 18;
        reset_counts();
    endfunction

    function void reset_counts();
        for (int d = 0; d < 2; d++) begin
            n_in[d]      = 0;
            n_out[d]     = 0;
            n_drop[d]    = 0;
            n_dup[d]     = 0;
            n_reorder[d] = 0;
            n_corrupt[d] = 0;
        end
        targets.delete();
        events.delete();
    endfunction

    // Index of a direction in the per-direction arrays
    protected static function bit idx(omr_link_dir_e dir);
        return dir == OMR_LINK_B2A;
    endfunction

    // Random impairment rates of one direction, in parts per million
    function void set_rates(omr_link_dir_e dir, int unsigned drop, int unsigned dup,
                            int unsigned reorder, int unsigned corrupt);
        drop_ppm[idx(dir)]    = drop;
        dup_ppm[idx(dir)]     = dup;
        reorder_ppm[idx(dir)] = reorder;
        corrupt_ppm[idx(dir)] = corrupt;
    endfunction

    function void set_enabled(omr_link_dir_e dir, bit en);
        enabled[idx(dir)] = en;
    endfunction

    // Apply action to the n-th frame (from 1) entering direction dir; several actions may be
    // given to one frame by calling target() for each.
    function void target(omr_link_dir_e dir, int unsigned n, omr_link_action_e action);
        longint unsigned       k;
        bit              [4:0] a;
        k = {31'd0, idx(dir), n};
        a = targets.exists(k) ? targets[k] : 5'b0;
        if (action == OMR_LINK_DROP) a[ACT_DROP] = 1'b1;
        if (action == OMR_LINK_DUP) a[ACT_DUP] = 1'b1;
        if (action == OMR_LINK_REORDER) a[ACT_REORDER] = 1'b1;
        if (action == OMR_LINK_CORRUPT || action == OMR_LINK_CORRUPT_FCS) a[ACT_CORRUPT] = 1'b1;
        if (action == OMR_LINK_CORRUPT_FCS) a[ACT_FCS] = 1'b1;
        targets[k] = a;
    endfunction

    // Every frame delivered in direction dir from now on, in delivery order
    function mailbox#(omr_eth_frame) delivered(omr_link_dir_e dir);
        mailbox #(omr_eth_frame) m;
        m = new();
        deliv_subs[idx(dir)].push_back(m);
        return m;
    endfunction

    function int unsigned history_size();
        return events.size();
    endfunction

    function event_t history(int unsigned i);
        return events[i];
    endfunction

    // Impairments of the n-th frame of direction d: targeted, else drawn at random.
    // Override to impair frames by content.
    virtual function bit [4:0] decide(omr_link_dir_e d, int unsigned n, omr_eth_frame f);
        longint unsigned       k;
        bit              [4:0] a;
        k = {31'd0, idx(d), n};
        if (targets.exists(k)) return targets[k];
        a              = '0;
        a[ACT_DROP]    = rng.ppm(drop_ppm[d]);
        a[ACT_DUP]     = rng.ppm(dup_ppm[d]);
        a[ACT_REORDER] = rng.ppm(reorder_ppm[d]);
        a[ACT_CORRUPT] = rng.ppm(corrupt_ppm[d]);
        a[ACT_FCS]     = a[ACT_CORRUPT] && corrupt_sets_tuser;
        return a;
    endfunction

    protected function void log_event(omr_link_dir_e d, int unsigned n, omr_link_action_e a,
                                      omr_eth_frame f);
        event_t e;
        e.dir    = d;
        e.n      = n;
        e.action = a;
        e.frame  = f;
        events.push_back(e);
        omr_log::debug("LINK", $sformatf("%s: %s frame %0d: %s", name, d.name(), n, a.name()));
    endfunction

    protected function void corrupt(omr_eth_frame g, bit set_tuser);
        int unsigned off;
        int unsigned lo;
        lo          = (corrupt_min_offset < g.data.size()) ? corrupt_min_offset : 0;
        off         = rng.range(lo, g.data.size() - 1);
        g.data[off] = g.data[off] ^ (8'h01 << rng.range(0, 7));
        if (set_tuser) g.tuser = 1'b1;
        g.corrupted   = 1'b1;
        g.corrupt_off = int'(off);
    endfunction

    protected task run_dir(omr_link_dir_e d);
        omr_mac_agent #(DATA_W) dst;
        omr_eth_frame           held      [$];
        int unsigned            held_left [$];
        longint unsigned        held_since[$];
        omr_eth_frame           flight    [$];
        longint unsigned        flight_due[$];
        longint unsigned        cyc;
        dst = (d == OMR_LINK_A2B) ? end_b : end_a;
        cyc = 0;
        forever begin
            omr_eth_frame f;
            @(posedge dst.rx.vif.clk);
            cyc++;
            while (in_mbx[d].num() != 0) begin
                int unsigned        n;
                bit           [4:0] a;
                omr_eth_frame       g;
                in_mbx[d].get(f);
                n_in[d]++;
                n = n_in[d];
                a = decide(d, n, f);
                if (!enabled[d] || a[ACT_DROP]) begin
                    n_drop[d]++;
                    log_event(d, n, OMR_LINK_DROP, f);
                    continue;
                end
                g = f.copy();
                if (a[ACT_CORRUPT]) begin
                    corrupt(g, a[ACT_FCS]);
                    n_corrupt[d]++;
                    log_event(d, n, a[ACT_FCS] ? OMR_LINK_CORRUPT_FCS : OMR_LINK_CORRUPT, f);
                end
                if (a[ACT_DUP]) begin
                    n_dup[d]++;
                    log_event(d, n, OMR_LINK_DUP, f);
                end
                if (a[ACT_REORDER]) begin
                    n_reorder[d]++;
                    log_event(d, n, OMR_LINK_REORDER, f);
                    held.push_back(g);
                    held_left.push_back(reorder_depth);
                    held_since.push_back(cyc);
                    if (a[ACT_DUP]) begin
                        flight.push_back(g.copy());
                        flight_due.push_back(cyc + 64'(latency_cycles[d]));
                    end
                    continue;
                end
                flight.push_back(g);
                flight_due.push_back(cyc + 64'(latency_cycles[d]));
                if (a[ACT_DUP]) begin
                    flight.push_back(g.copy());
                    flight_due.push_back(cyc + 64'(latency_cycles[d]));
                end
                // A frame passed the held ones: release those that have been passed often enough.
                for (int i = 0; i < held.size(); i++) begin
                    if (held_left[i] != 0) held_left[i]--;
                end
                while (held.size() != 0 && held_left[0] == 0) begin
                    flight.push_back(held.pop_front());
                    flight_due.push_back(cyc + 64'(latency_cycles[d]));
                    void'(held_left.pop_front());
                    void'(held_since.pop_front());
                end
            end
            while (held.size() != 0 && cyc - held_since[0] >= 64'(reorder_timeout)) begin
                flight.push_back(held.pop_front());
                flight_due.push_back(cyc + 64'(latency_cycles[d]));
                void'(held_left.pop_front());
                void'(held_since.pop_front());
            end
            while (flight.size() != 0 && flight_due[0] <= cyc) begin
                omr_eth_frame h;
                h = flight.pop_front();
                void'(flight_due.pop_front());
                h.cycle  = cyc;
                h.origin = name;
                foreach (deliv_subs[d][k]) void'(deliv_subs[d][k].try_put(h));
                dst.send(h);
                n_out[d]++;
            end
        end
    endtask

    virtual task run();
        fork
            run_dir(OMR_LINK_A2B);
            run_dir(OMR_LINK_B2A);
        join_none
    endtask

    virtual function void report();
        for (int d = 0; d < 2; d++) begin
            string msg;
            msg = $sformatf(
                "%s %s: %0d in, %0d out, %0d dropped, %0d duplicated",
                name,
                (d == 0) ? "A to B" : "B to A",
                n_in[d],
                n_out[d],
                n_drop[d],
                n_dup[d]
            );
            omr_log::info("LINK", $sformatf(
                          "%s, %0d reordered, %0d corrupted", msg, n_reorder[d], n_corrupt[d]));
        end
        super.report();
    endfunction
endclass
