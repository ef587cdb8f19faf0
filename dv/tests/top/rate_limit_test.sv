// rate_limit: per-QP token-bucket rate limiter (Segmenter, "Rate limiter"; Data structures,
// context word 5 rate and bucket; Registers, RATE_TICK). Four QP pairs from A to B: three with
// rates of +rate0/+rate1/+rate2 bytes per tick (defaults 64, 96, 128) and one unlimited (rate 0),
// RATE_TICK +tick core_clk cycles (default 64), bucket 35 x 64 bytes, 4 KB Writes at the largest
// MTU, MAC always ready. Every frame has the fixed 74-byte header and 4-byte CRC trailer the
// limiter charges, so a QP's frame bytes on A's TX stream per core_clk cycle are its charged
// rate. The rate of a QP is the least-squares slope of its cumulative frame bytes over the start
// times of its frames, in a steady-state window from +warm cycles after the first frame to the
// start of the last frame of the QP that runs out of Writes first. Target: within 2 % of
// rate / tick, with at least MIN_SAMPLES frames in the window; the unlimited QP gets at least
// the rest of the configuration's line (line rate in frame bytes per core_clk cycle, 24 bytes
// of preamble, gap and FCS per frame, minus the three settings). A miss fails the test;
// settings that add up to more than the line are refused (a limiter caps, it does not reserve).
class rate_limit_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    localparam int N_QP = 4;
    localparam int MIN_SAMPLES = 20;
    localparam int BUCKET = 35;
    localparam int WRITE_LEN = 4096;

    int unsigned b_qpn[N_QP];  // destination QPN (on B) of each QP, as carried in the frame
    real f_t[N_QP][$];  // start of each frame, core_clk cycles
    int unsigned f_len[N_QP][$];  // its bytes on the stream
    real t_first;
    int unsigned n_unknown;
    bit mon_on;

    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("rate_limit", vifs, 4000000);
        t_first   = -1.0;
        n_unknown = 0;
        mon_on    = 1'b0;
    endfunction

    // A's TX stream: each frame's start time, length and destination QPN (transport header
    // bytes 5-7, frame bytes 47-49 without an 802.1Q tag).
    task frame_monitor();
        fork
            begin
                bit                 in_frame;
                int unsigned        pos;
                bit          [23:0] dqp;
                real                t0;
                in_frame = 1'b0;
                pos      = 0;
                forever begin
                    @(posedge vifs.tx_a.clk);
                    if (mon_on && vifs.tx_a.tvalid && vifs.tx_a.tready) begin
                        if (!in_frame) begin
                            t0  = real'($time) / CORE_PS;
                            pos = 0;
                        end
                        for (int k = 0; k < DATA_W / 8; k++) begin
                            if (vifs.tx_a.tkeep[k]) begin
                                if (pos >= 47 && pos <= 49)
                                    dqp = {dqp[15:0], vifs.tx_a.tdata[8*k+:8]};
                                pos++;
                            end
                        end
                        in_frame = !vifs.tx_a.tlast;
                        if (vifs.tx_a.tlast) begin
                            int qi;
                            qi = -1;
                            for (int i = 0; i < N_QP; i++) if (b_qpn[i] == 32'(dqp)) qi = i;
                            if (qi < 0) n_unknown++;
                            else begin
                                if (t_first < 0.0) t_first = t0;
                                f_t[qi].push_back(t0);
                                f_len[qi].push_back(pos);
                            end
                        end
                    end
                end
            end
        join_none
    endtask

    // Least-squares slope of cumulative bytes (before each frame) over the frame start times
    // in [ta, tb]; n is the number of frames used.
    function real fit_rate(int qi, real ta, real tb, output int unsigned n);
        real st;
        real sb;
        real stt;
        real stb;
        real cum;
        st  = 0.0;
        sb  = 0.0;
        stt = 0.0;
        stb = 0.0;
        cum = 0.0;
        n   = 0;
        foreach (f_t[qi][j]) begin
            if (f_t[qi][j] >= ta && f_t[qi][j] <= tb) begin
                st += f_t[qi][j];
                sb += cum;
                stt += f_t[qi][j] * f_t[qi][j];
                stb += f_t[qi][j] * cum;
                cum += real'(f_len[qi][j]);
                n++;
            end
        end
        if (n < 2) return 0.0;
        return (real'(n) * stb - st * sb) / (real'(n) * stt - st * st);
    endfunction

    virtual task body();
        omr_fw_cq    cq;
        omr_fw_qp    qps         [   $];
        int unsigned rate        [N_QP];
        int unsigned tick;
        int unsigned warm;
        int unsigned window;
        int unsigned n_wr        [N_QP];
        int unsigned frame_bytes;
        real         target      [N_QP];
        real         line;
        real         rest;
        real         ta;
        real         tb;
        int unsigned mtu_code;
        tick     = plusarg_int("tick", 64);
        rate[0]  = plusarg_int("rate0", 64);
        rate[1]  = plusarg_int("rate1", 96);
        rate[2]  = plusarg_int("rate2", 128);
        rate[3]  = 0;
        warm     = plusarg_int("warm", 6000);
        window   = plusarg_int("window", 30000);
        mtu_code = (CONFIG == `OMR_CFG_BOOT_25G) ? `OMR_MTU_1024 : `OMR_MTU_4096;
        fast_setup();
        e.fw_a.rate_tick = tick;
        e.bring_up();
        e.create_cq("A", 0, 12, cq);
        e.create_cq("B", 0, 12, cq);
        frame_bytes = e.max_mtu + `OMR_HDR_BYTES_NOVLAN + `OMR_CRC_BYTES;
        // Nominal line of the configuration (100 or 25 Gb/s) in frame bytes per core_clk cycle
        line = ((CONFIG == `OMR_CFG_BOOT_25G) ? 25.0 : 100.0) / 8.0 * 1.0e9 * CORE_PS * 1.0e-12
            * real'(frame_bytes) / real'(frame_bytes + 24);
        rest = line;
        for (int i = 0; i < N_QP; i++) begin
            omr_fw_qp q;
            q             = e.new_pair(20 + i, 40 + i, mtu_code, 1'b0);
            q.rate        = 16'(rate[i]);
            q.bucket      = (rate[i] != 0) ? 16'(BUCKET) : 16'd0;
            q.sq_log      = 10;
            q.peer.sq_log = 6;
            e.create_pair(q);
            qps.push_back(q);
            b_qpn[i]  = 40 + i;
            target[i] = real'(rate[i]) / real'(tick);
            rest -= target[i];
            // enough Writes to stay busy past the window (the unlimited QP at the whole line)
            if (rate[i] != 0)
                n_wr[i] = int'($ceil(target[i] * real'(warm + window) / real'(WRITE_LEN))) + 4;
            else n_wr[i] = 0;
        end
        // A rate limiter caps a QP, it does not reserve the line: with the settings above the
        // line the unlimited QP takes its round-robin turns and no limited QP can be held to
        // its rate, so such settings are refused rather than measured.
        if (rest <= 0.0) begin
            omr_log::error(
                "RATE", $sformatf(
                "settings of %0.3f bytes/cycle in all exceed the line of %0.3f", line - rest, line
                ));
            return;
        end
        // the unlimited QP: enough for the rest of the TX stream (DATA_W bits per mac_clk cycle)
        n_wr[N_QP-1] = int'($ceil((real'(DATA_W / 8) * CORE_PS / MAC_PS - (line - rest)) *
                                  real'(warm + window) / real'(WRITE_LEN))) + 4;
        foreach (qps[i]) begin
            for (int unsigned j = 0; j < n_wr[i]; j++) begin
                omr_fw_wqe  w;
                omr_ref_msg m;
                w          = e.make_write(qps[i], WRITE_LEN, 1, 1'b0);
                w.signaled = (j % 8 == 7) || (j == n_wr[i] - 1);
                e.post_write(qps[i], w, m, 1'b0);
            end
        end
        frame_monitor();
        mon_on = 1'b1;
        foreach (qps[i]) e.ring(qps[i]);
        e.wait_done();
        mon_on = 1'b0;
        if (n_unknown != 0)
            omr_log::error("RATE", $sformatf("%0d frames on A's TX with an unknown QPN", n_unknown
                           ));
        ta = t_first + real'(warm);
        tb = 1.0e30;
        foreach (qps[i]) begin
            if (f_t[i].size() == 0) begin
                omr_log::error("RATE", $sformatf("QP %0d sent no frame", qps[i].qpn));
                return;
            end
            if (f_t[i][f_t[i].size()-1] < tb) tb = f_t[i][f_t[i].size()-1];
        end
        omr_log::info("RATE", $sformatf(
                      "tick %0d, line %0.3f bytes/cycle, window %0.0f to %0.0f (%0.0f cycles)",
                      tick,
                      line,
                      ta,
                      tb,
                      tb - ta
                      ));
        if (tb - ta < real'(window) / 2.0)
            omr_log::error("RATE", $sformatf(
                           "steady-state window %0.0f cycles, below %0d", tb - ta, window / 2));
        foreach (qps[i]) begin
            int unsigned n;
            real         r;
            bit          ok;
            string       nm;
            r  = fit_rate(i, ta, tb, n);
            nm = $sformatf("rate_qp%0d", qps[i].qpn);
            if (rate[i] != 0) begin
                ok = (r >= 0.98 * target[i]) && (r <= 1.02 * target[i]) && n >= MIN_SAMPLES;
                $display("MEASURE %s %0.4f bytes/cycle target %0.4f +-2%% : %s (%0d samples)", nm,
                         r, target[i], ok ? "met" : "MISSED", n);
            end else begin
                ok = (r >= rest) && n >= MIN_SAMPLES;
                $display("MEASURE %s_unlimited %0.4f bytes/cycle target >= %0.4f : %s (%0d %s)",
                         nm, r, rest, ok ? "met" : "MISSED", n, "samples");
            end
            if (!ok)
                omr_log::error("RATE", $sformatf(
                               "%s: %0.4f bytes/cycle over %0d frames misses its target", nm, r, n
                               ));
        end
    endtask
endclass
