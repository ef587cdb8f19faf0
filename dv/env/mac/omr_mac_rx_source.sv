// omr_mac_rx_source: MAC receive side, driving the DUT's s_axis_rx stream (no tready) through a
// virtual omr_axis_if. Frames put() or send() are driven in order, byte 0 of the frame at
// tdata[7:0] of the first beat, tkeep all ones except on the last beat, tuser on the last beat
// when the frame's tuser is set (bad FCS). Bytes outside tkeep carry random values
// (junk_fill) so that the DUT's use of them shows.
//
// Pacing (pace): OMR_PACE_ALWAYS sends beats back to back; OMR_PACE_WIRE_RATE holds the line
// rate (rate_mbps at clk_khz, with preamble, inter-frame gap, FCS and padding counted, as in
// omr_mac_tx_sink), which leaves tvalid low for some cycles inside frames when the bus is faster
// than the line; OMR_PACE_RANDOM inserts 1..16 idle cycles before a frame with probability
// idle_pct. In every mode gap_pct inserts 1..4 idle cycles before a beat other than the first.
// No frame starts while vif.rst or hold is high; a frame already started is completed.
// Stream faults (omr_eth_frame tuser_beat, keep_hole_byte, no_tlast) are driven as asked. Such a
// frame breaks the stream rules that the bound AXI4-Stream checker of the DUT's RX port asserts,
// so assertions are switched off ($assertoff) from its first beat until the cycle after its last
// beat (after the next frame's last beat when tlast was left out, as the checker then sees one
// long frame), and on again after. Verilator's $assertoff ignores a scope and switches off every
// assertion of the simulation: the window is kept to those beats, and n_fault_frames counts the
// frames driven so.
class omr_mac_rx_source #(
    int DATA_W = 512
) extends omr_driver #(omr_eth_frame);
    localparam int DB = DATA_W / 8;

    virtual omr_axis_if #(.DATA_W(DATA_W)) vif;
    omr_pace_e pace;
    int unsigned idle_pct;
    int unsigned gap_pct;
    int unsigned rate_mbps;
    int unsigned clk_khz;
    int unsigned preamble_bytes;
    int unsigned ifg_bytes;
    int unsigned fcs_bytes;
    int unsigned min_frame_bytes;
    bit junk_fill;
    bit hold;  // while set no frame starts: frames queue, sent back to back once it clears
    // The MAC starts a new frame after its reset (Transport, "A frame cut by a reset"): with
    // abort_on_reset, a frame whose beat meets vif.rst at a clock edge is not driven further
    bit abort_on_reset;

    longint unsigned cycle;
    longint unsigned n_frames;  // frames driven, cut ones included
    int unsigned n_cut_frames;  // frames ended by a reset (abort_on_reset)
    int cur_beat;  // index of the beat on the stream, -1 between frames
    longint unsigned n_bytes;
    int unsigned n_tuser_frames;
    int unsigned n_fault_frames;
    longint unsigned last_beat_cycle;  // cycle of the last beat of the latest frame

    protected longint credit;
    protected int unsigned asserts_off;  // frames still to end before assertions go on again
    protected longint unsigned credit_cycle;

    function new(string name, virtual omr_axis_if #(.DATA_W(DATA_W)) vif);
        super.new(name);
        this.vif        = vif;
        pace            = OMR_PACE_ALWAYS;
        idle_pct        = 30;
        gap_pct         = 0;
        rate_mbps       = 100000;
        clk_khz         = 312500;
        preamble_bytes  = 8;
        ifg_bytes       = 12;
        fcs_bytes       = 4;
        min_frame_bytes = 60;
        junk_fill       = 1'b1;
        hold            = 1'b0;
        abort_on_reset  = 1'b0;
        n_cut_frames    = 0;
        cur_beat        = -1;
        cycle           = 0;
        n_frames        = 0;
        n_bytes         = 0;
        n_tuser_frames  = 0;
        n_fault_frames  = 0;
        asserts_off     = 0;
        last_beat_cycle = 0;
        credit          = 0;
        credit_cycle    = 0;
    endfunction

    function void send(omr_eth_frame f);
        put(f);
    endfunction

    // Drive the stream to idle (call before reset is released).
    function void init();
        vif.tvalid <= 1'b0;
        vif.tlast  <= 1'b0;
        vif.tuser  <= 1'b0;
        vif.tkeep  <= '0;
        vif.tdata  <= '0;
    endfunction

    protected function longint per_cycle_credit();
        return longint'(rate_mbps) * 1000;
    endfunction

    protected function longint byte_cost(int unsigned bytes);
        return longint'(bytes) * 8 * longint'(clk_khz);
    endfunction

    protected function void accrue();
        credit += longint'(cycle - credit_cycle) * per_cycle_credit();
        if (credit > per_cycle_credit()) credit = per_cycle_credit();
        credit_cycle = cycle;
    endfunction

    protected task idle_cycles(int unsigned n);
        repeat (n) begin
            vif.tvalid <= 1'b0;
            @(posedge vif.clk);
        end
    endtask

    virtual task drive_item(omr_eth_frame item);
        omr_eth_frame f;
        int unsigned  len;
        int unsigned  nbeats;
        f   = item;
        len = f.data.size();
        if (len == 0) begin
            omr_log::error("MAC_RX_EMPTY", $sformatf("%s: empty frame not sent", name));
            return;
        end
        while (vif.rst || hold) idle_cycles(1);
        if (pace == OMR_PACE_RANDOM && rng.percent(idle_pct)) idle_cycles(rng.range(1, 16));
        if (f.has_stream_fault()) begin
            if (asserts_off == 0) $assertoff;
            asserts_off = 1;
            n_fault_frames++;
            omr_log::info("MAC_RX", $sformatf(
                          "%s: stream fault frame (tuser beat %0d, tkeep hole at byte %0d, no tlast %0b): assertions off",
                          name,
                          f.tuser_beat,
                          f.keep_hole_byte,
                          f.no_tlast
                          ));
        end
        nbeats = (len + DB - 1) / DB;
        for (int unsigned b = 0; b < nbeats; b++) begin
            bit          [DATA_W-1:0] d;
            bit          [    DB-1:0] keep;
            int unsigned              n;
            bit                       last;
            if (b != 0 && rng.percent(gap_pct)) idle_cycles(rng.range(1, 4));
            if (pace == OMR_PACE_WIRE_RATE) begin
                accrue();
                while (credit <= 0) begin
                    idle_cycles(1);
                    accrue();
                end
            end
            last     = (b == nbeats - 1);
            n        = last ? len - b * DB : DB;
            cur_beat = int'(b);
            for (int unsigned i = 0; i < DB; i++) begin
                d[8*i+:8] = (i < n) ? f.data[b*DB+i] : (junk_fill ? rng.next8() : 8'h00);
                keep[i]   = (i < n) && (int'(b * DB + i) != f.keep_hole_byte);
            end
            vif.tdata  <= d;
            vif.tkeep  <= keep;
            vif.tlast  <= last && !f.no_tlast;
            vif.tuser  <= (f.tuser_beat >= 0) ? (int'(b) == f.tuser_beat) : (last && f.tuser);
            vif.tvalid <= 1'b1;
            if (pace == OMR_PACE_WIRE_RATE) begin
                credit -= byte_cost(n);
                if (last) begin
                    credit -= byte_cost(((len < min_frame_bytes) ? min_frame_bytes - len : 0) +
                              preamble_bytes + ifg_bytes + fcs_bytes);
                end
            end
            @(posedge vif.clk);
            if (abort_on_reset && vif.rst) begin
                n_cut_frames++;
                omr_log::info("MAC_RX", $sformatf(
                              "%s: frame cut by a reset at beat %0d of %0d", name, b, nbeats));
                break;
            end
        end
        vif.tvalid <= 1'b0;
        vif.tlast  <= 1'b0;
        vif.tuser  <= 1'b0;
        cur_beat = -1;
        if (asserts_off != 0 && !f.no_tlast) begin
            asserts_off--;
            if (asserts_off == 0) begin
                // the last beat was sampled at the edge just passed; one idle edge more
                @(posedge vif.clk);
                $asserton;
            end
        end
        last_beat_cycle = cycle;
        n_frames++;
        n_bytes += 64'(len);
        if (f.tuser) n_tuser_frames++;
    endtask

    virtual task run();
        fork
            forever begin
                @(posedge vif.clk);
                cycle++;
            end
        join_none
        super.run();
    endtask

    virtual function void report();
        string msg;
        msg = $sformatf("%s: %0d frames, %0d bytes, %0d with tuser", name, n_frames, n_bytes,
                        n_tuser_frames);
        omr_log::info("MAC_RX", $sformatf(
                      "%s, %0d queued, last beat at cycle %0d", msg, pending(), last_beat_cycle));
        super.report();
    endfunction
endclass
