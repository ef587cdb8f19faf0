// tb_top: top-level testbench. Two omr_top instances, A and B, each with its own AXI4 memory
// model and AXI4-Lite port, joined through their MAC client streams by the link model; the
// protocol checkers are bound to every bus port of both (dv/assertions/omr_top_binds.sv).
// Clocks: core_clk 400 MHz (2.5 ns) and mac_clk 312.5 MHz (3.2 ns), shared by both instances.
// Resets: a power-on reset of 32 mac_clk cycles on all four domains, ORed per domain and
// instance with the domain's omr_clk_if rst_req (resets under traffic). The test is chosen
// with +test=<name> (default write_basic); CONFIG selects the configuration of both instances.
// Every test ends the simulation with TEST PASSED or TEST FAILED. Two watchdogs end a hung run
// as a failure whose first error names the watchdog: the test's cycle limit (core_clk of A,
// +max_cycles=N, given per run in tests.list) and the progress watchdog below (+stall_cycles).
`include "omr_defs.vh"

module tb_top #(
    parameter int CONFIG = 0
);
    import omr_dv_pkg::*;
    import omr_top_tb_pkg::*;

    localparam int DATA_W = (CONFIG == `OMR_CFG_BOOT_25G) ? 128 : 512;
    localparam int WID_W = (CONFIG == `OMR_CFG_BOOT_25G) ? 3 : 5;
    localparam int RID_W = (CONFIG == `OMR_CFG_BOOT_25G) ? 3 : 6;

    logic                    core_clk;
    logic                    mac_clk;
    logic                    por;
    logic                    core_rst_a;
    logic                    core_rst_b;
    logic                    mac_rst_a;
    logic                    mac_rst_b;
    logic [`OMR_NUM_IRQ-1:0] irq_a;
    logic [`OMR_NUM_IRQ-1:0] irq_b;

    initial begin
        core_clk = 1'b0;
        forever #1250 core_clk = ~core_clk;
    end

    initial begin
        mac_clk = 1'b0;
        #700;
        forever #1600 mac_clk = ~mac_clk;
    end

    // The power-on reset is released with a nonblocking assignment after a mac_clk edge, so
    // that every mac_clk flop (and the reset synchronizers into mac_clk) sees the change at the
    // next edge; no core_clk edge falls on a mac_clk edge with these periods.
    initial begin
        por = 1'b1;
        repeat (32) @(posedge mac_clk);
        por <= 1'b0;
    end

    omr_clk_if core_ci_a (
        .clk(core_clk),
        .rst(core_rst_a)
    );
    omr_clk_if core_ci_b (
        .clk(core_clk),
        .rst(core_rst_b)
    );
    omr_clk_if mac_ci_a (
        .clk(mac_clk),
        .rst(mac_rst_a)
    );
    omr_clk_if mac_ci_b (
        .clk(mac_clk),
        .rst(mac_rst_b)
    );

    assign core_rst_a = por | core_ci_a.rst_req;
    assign core_rst_b = por | core_ci_b.rst_req;
    assign mac_rst_a  = por | mac_ci_a.rst_req;
    assign mac_rst_b  = por | mac_ci_b.rst_req;

    omr_axi_if #(
        .DATA_W(DATA_W),
        .ADDR_W(`OMR_ADDR_W),
        .WID_W (WID_W),
        .RID_W (RID_W)
    ) axi_a (
        .clk(core_clk),
        .rst(core_rst_a)
    );
    omr_axi_if #(
        .DATA_W(DATA_W),
        .ADDR_W(`OMR_ADDR_W),
        .WID_W (WID_W),
        .RID_W (RID_W)
    ) axi_b (
        .clk(core_clk),
        .rst(core_rst_b)
    );
    omr_axil_if axil_a (
        .clk(core_clk),
        .rst(core_rst_a)
    );
    omr_axil_if axil_b (
        .clk(core_clk),
        .rst(core_rst_b)
    );
    omr_axis_if #(
        .DATA_W(DATA_W)
    ) tx_a (
        .clk(mac_clk),
        .rst(mac_rst_a)
    );
    omr_axis_if #(
        .DATA_W(DATA_W)
    ) rx_a (
        .clk(mac_clk),
        .rst(mac_rst_a)
    );
    omr_axis_if #(
        .DATA_W(DATA_W)
    ) tx_b (
        .clk(mac_clk),
        .rst(mac_rst_b)
    );
    omr_axis_if #(
        .DATA_W(DATA_W)
    ) rx_b (
        .clk(mac_clk),
        .rst(mac_rst_b)
    );

    assign rx_a.tready = 1'b1;
    assign rx_b.tready = 1'b1;

    omr_top #(
        .CONFIG(CONFIG)
    ) u_dut_a (
        .core_clk        (core_clk),
        .core_rst        (core_rst_a),
        .mac_clk         (mac_clk),
        .mac_rst         (mac_rst_a),
        .m_axi_awid      (axi_a.awid),
        .m_axi_awaddr    (axi_a.awaddr),
        .m_axi_awlen     (axi_a.awlen),
        .m_axi_awsize    (axi_a.awsize),
        .m_axi_awburst   (axi_a.awburst),
        .m_axi_awlock    (axi_a.awlock),
        .m_axi_awcache   (axi_a.awcache),
        .m_axi_awprot    (axi_a.awprot),
        .m_axi_awqos     (axi_a.awqos),
        .m_axi_awvalid   (axi_a.awvalid),
        .m_axi_awready   (axi_a.awready),
        .m_axi_wdata     (axi_a.wdata),
        .m_axi_wstrb     (axi_a.wstrb),
        .m_axi_wlast     (axi_a.wlast),
        .m_axi_wvalid    (axi_a.wvalid),
        .m_axi_wready    (axi_a.wready),
        .m_axi_bid       (axi_a.bid),
        .m_axi_bresp     (axi_a.bresp),
        .m_axi_bvalid    (axi_a.bvalid),
        .m_axi_bready    (axi_a.bready),
        .m_axi_arid      (axi_a.arid),
        .m_axi_araddr    (axi_a.araddr),
        .m_axi_arlen     (axi_a.arlen),
        .m_axi_arsize    (axi_a.arsize),
        .m_axi_arburst   (axi_a.arburst),
        .m_axi_arlock    (axi_a.arlock),
        .m_axi_arcache   (axi_a.arcache),
        .m_axi_arprot    (axi_a.arprot),
        .m_axi_arqos     (axi_a.arqos),
        .m_axi_arvalid   (axi_a.arvalid),
        .m_axi_arready   (axi_a.arready),
        .m_axi_rid       (axi_a.rid),
        .m_axi_rdata     (axi_a.rdata),
        .m_axi_rresp     (axi_a.rresp),
        .m_axi_rlast     (axi_a.rlast),
        .m_axi_rvalid    (axi_a.rvalid),
        .m_axi_rready    (axi_a.rready),
        .s_axil_awaddr   (axil_a.awaddr),
        .s_axil_awprot   (axil_a.awprot),
        .s_axil_awvalid  (axil_a.awvalid),
        .s_axil_awready  (axil_a.awready),
        .s_axil_wdata    (axil_a.wdata),
        .s_axil_wstrb    (axil_a.wstrb),
        .s_axil_wvalid   (axil_a.wvalid),
        .s_axil_wready   (axil_a.wready),
        .s_axil_bresp    (axil_a.bresp),
        .s_axil_bvalid   (axil_a.bvalid),
        .s_axil_bready   (axil_a.bready),
        .s_axil_araddr   (axil_a.araddr),
        .s_axil_arprot   (axil_a.arprot),
        .s_axil_arvalid  (axil_a.arvalid),
        .s_axil_arready  (axil_a.arready),
        .s_axil_rdata    (axil_a.rdata),
        .s_axil_rresp    (axil_a.rresp),
        .s_axil_rvalid   (axil_a.rvalid),
        .s_axil_rready   (axil_a.rready),
        .m_axis_tx_tdata (tx_a.tdata),
        .m_axis_tx_tkeep (tx_a.tkeep),
        .m_axis_tx_tlast (tx_a.tlast),
        .m_axis_tx_tuser (tx_a.tuser),
        .m_axis_tx_tvalid(tx_a.tvalid),
        .m_axis_tx_tready(tx_a.tready),
        .s_axis_rx_tdata (rx_a.tdata),
        .s_axis_rx_tkeep (rx_a.tkeep),
        .s_axis_rx_tlast (rx_a.tlast),
        .s_axis_rx_tuser (rx_a.tuser),
        .s_axis_rx_tvalid(rx_a.tvalid),
        .irq             (irq_a)
    );

    omr_top #(
        .CONFIG(CONFIG)
    ) u_dut_b (
        .core_clk        (core_clk),
        .core_rst        (core_rst_b),
        .mac_clk         (mac_clk),
        .mac_rst         (mac_rst_b),
        .m_axi_awid      (axi_b.awid),
        .m_axi_awaddr    (axi_b.awaddr),
        .m_axi_awlen     (axi_b.awlen),
        .m_axi_awsize    (axi_b.awsize),
        .m_axi_awburst   (axi_b.awburst),
        .m_axi_awlock    (axi_b.awlock),
        .m_axi_awcache   (axi_b.awcache),
        .m_axi_awprot    (axi_b.awprot),
        .m_axi_awqos     (axi_b.awqos),
        .m_axi_awvalid   (axi_b.awvalid),
        .m_axi_awready   (axi_b.awready),
        .m_axi_wdata     (axi_b.wdata),
        .m_axi_wstrb     (axi_b.wstrb),
        .m_axi_wlast     (axi_b.wlast),
        .m_axi_wvalid    (axi_b.wvalid),
        .m_axi_wready    (axi_b.wready),
        .m_axi_bid       (axi_b.bid),
        .m_axi_bresp     (axi_b.bresp),
        .m_axi_bvalid    (axi_b.bvalid),
        .m_axi_bready    (axi_b.bready),
        .m_axi_arid      (axi_b.arid),
        .m_axi_araddr    (axi_b.araddr),
        .m_axi_arlen     (axi_b.arlen),
        .m_axi_arsize    (axi_b.arsize),
        .m_axi_arburst   (axi_b.arburst),
        .m_axi_arlock    (axi_b.arlock),
        .m_axi_arcache   (axi_b.arcache),
        .m_axi_arprot    (axi_b.arprot),
        .m_axi_arqos     (axi_b.arqos),
        .m_axi_arvalid   (axi_b.arvalid),
        .m_axi_arready   (axi_b.arready),
        .m_axi_rid       (axi_b.rid),
        .m_axi_rdata     (axi_b.rdata),
        .m_axi_rresp     (axi_b.rresp),
        .m_axi_rlast     (axi_b.rlast),
        .m_axi_rvalid    (axi_b.rvalid),
        .m_axi_rready    (axi_b.rready),
        .s_axil_awaddr   (axil_b.awaddr),
        .s_axil_awprot   (axil_b.awprot),
        .s_axil_awvalid  (axil_b.awvalid),
        .s_axil_awready  (axil_b.awready),
        .s_axil_wdata    (axil_b.wdata),
        .s_axil_wstrb    (axil_b.wstrb),
        .s_axil_wvalid   (axil_b.wvalid),
        .s_axil_wready   (axil_b.wready),
        .s_axil_bresp    (axil_b.bresp),
        .s_axil_bvalid   (axil_b.bvalid),
        .s_axil_bready   (axil_b.bready),
        .s_axil_araddr   (axil_b.araddr),
        .s_axil_arprot   (axil_b.arprot),
        .s_axil_arvalid  (axil_b.arvalid),
        .s_axil_arready  (axil_b.arready),
        .s_axil_rdata    (axil_b.rdata),
        .s_axil_rresp    (axil_b.rresp),
        .s_axil_rvalid   (axil_b.rvalid),
        .s_axil_rready   (axil_b.rready),
        .m_axis_tx_tdata (tx_b.tdata),
        .m_axis_tx_tkeep (tx_b.tkeep),
        .m_axis_tx_tlast (tx_b.tlast),
        .m_axis_tx_tuser (tx_b.tuser),
        .m_axis_tx_tvalid(tx_b.tvalid),
        .m_axis_tx_tready(tx_b.tready),
        .s_axis_rx_tdata (rx_b.tdata),
        .s_axis_rx_tkeep (rx_b.tkeep),
        .s_axis_rx_tlast (rx_b.tlast),
        .s_axis_rx_tuser (rx_b.tuser),
        .s_axis_rx_tvalid(rx_b.tvalid),
        .irq             (irq_b)
    );

    omr_top_test #(CONFIG) t;

    // Progress watchdog. Progress is a handshake on any AXI4 channel of either instance (CQE
    // writes included) or a beat on any of the four MAC streams. When there has been none for
    // +stall_cycles core_clk cycles (default 100,000: longer than the enclosure-100g init walk)
    // and work is still awaited (the scoreboard's messages not completed, and the completions a
    // test that checks its QPs itself waits for: omr_top_test::n_pending()), the run fails and
    // prints what was pending: outstanding WQEs per requester QP and the first messages not
    // completed. With nothing pending the count starts again (a test between phases, or one
    // only reading registers); a run that keeps making handshakes without ending is ended by
    // the cycle limit.
    localparam int STALL_SHOW = 8;  // messages printed in full
    localparam int STALL_QPS = 32;  // requester QPs listed
    longint unsigned stall_limit;
    longint unsigned stall_cnt;
    longint unsigned mac_beats;  // beats on the four MAC streams (mac_clk domain)
    longint unsigned mac_beats_seen;
    wire axi_hs_a = (axi_a.awvalid && axi_a.awready) || (axi_a.wvalid && axi_a.wready) ||
        (axi_a.bvalid && axi_a.bready) || (axi_a.arvalid && axi_a.arready) ||
        (axi_a.rvalid && axi_a.rready);
    wire axi_hs_b = (axi_b.awvalid && axi_b.awready) || (axi_b.wvalid && axi_b.wready) ||
        (axi_b.bvalid && axi_b.bready) || (axi_b.arvalid && axi_b.arready) ||
        (axi_b.rvalid && axi_b.rready);
    wire mac_beat = (tx_a.tvalid && tx_a.tready) || (tx_b.tvalid && tx_b.tready) ||
        (rx_a.tvalid && rx_a.tready) || (rx_b.tvalid && rx_b.tready);

    // Waveform of the whole testbench with +waves, when built with --trace-fst (make sim WAVES=1)
    initial begin
        if ($test$plusargs("waves")) begin
            $dumpfile("tb_top.fst");
            $dumpvars(0, tb_top);
        end
    end

    initial begin
        if (!$value$plusargs("stall_cycles=%d", stall_limit)) stall_limit = 100000;
        stall_cnt      = 0;
        mac_beats      = 0;
        mac_beats_seen = 0;
    end

    always @(posedge mac_clk) begin
        if (mac_beat) mac_beats <= mac_beats + 1;
    end

    always @(posedge core_clk) begin
        if (axi_hs_a || axi_hs_b || mac_beats != mac_beats_seen) begin
            stall_cnt      <= 0;
            mac_beats_seen <= mac_beats;
        end else if (stall_cnt + 1 >= stall_limit) begin
            stall_cnt <= 0;
            if (t != null && t.n_pending() != 0) stall_report();
        end else begin
            stall_cnt <= stall_cnt + 1;
        end
    end

    // A string variable, not a ternary of literals (which pads the shorter text with spaces)
    function automatic string cqe_state(bit expected, bit seen);
        string r;
        if (!expected) r = "none expected";
        else if (seen) r = "seen";
        else r = "missing";
        return r;
    endfunction

    function automatic void stall_report();
        omr_e2e_sb   sb;
        int unsigned per_qp[string];
        int unsigned n;
        sb = t.e.sb;
        omr_log::error("WATCHDOG", $sformatf(
                       "progress: no AXI handshake or MAC beat on either instance for %0d core_clk cycles with %0d messages not completed (+stall_cycles)",
                       stall_limit,
                       t.n_pending()
                       ));
        foreach (sb.msgs[i]) begin
            if (!sb.msgs[i].may_be_lost && !sb.msgs[i].complete())
                per_qp[$sformatf("%s QP %0d", sb.msgs[i].req_inst, sb.msgs[i].req_qpn)]++;
        end
        omr_log::info("WATCHDOG", $sformatf(
                      "pending: %0d requester QPs with WQEs outstanding; request packets predicted and not yet seen: A %0d, B %0d",
                      per_qp.size(),
                      sb.pending.exists(
                          "A"
                      ) ? sb.pending["A"] : 0,
                      sb.pending.exists(
                          "B"
                      ) ? sb.pending["B"] : 0
                      ));
        n = 0;
        foreach (per_qp[k]) begin
            if (n < STALL_QPS)
                omr_log::info("WATCHDOG", $sformatf("  %s: %0d WQEs outstanding", k, per_qp[k]));
            n++;
        end
        if (n > STALL_QPS)
            omr_log::info("WATCHDOG", $sformatf("  ... and %0d more QPs", n - STALL_QPS));
        n = 0;
        foreach (sb.msgs[i]) begin
            if (!sb.msgs[i].may_be_lost && !sb.msgs[i].complete() && n < STALL_SHOW) begin
                omr_log::info("WATCHDOG", $sformatf(
                              "  not completed: %0d of %0d packets seen, send CQE %s, receive CQE %s: %s",
                              sb.msgs[i].pkts_seen,
                              sb.msgs[i].pkts.size(),
                              cqe_state(
                                  sb.msgs[i].send_cqe != null, sb.msgs[i].send_cqe_seen
                              ),
                              cqe_state(
                                  sb.msgs[i].recv_cqe != null, sb.msgs[i].recv_cqe_seen
                              ),
                              sb.msgs[i].convert2string()
                              ));
                n++;
            end
        end
        t.finish();
    endfunction

    // The interrupt outputs for the tests that check them (omr_tb_probe_pkg)
    initial omr_tb_probe_pkg::irq_on = 1'b1;
    always @(posedge core_clk) begin
        omr_tb_probe_pkg::irq_a = 8'(irq_a);
        omr_tb_probe_pkg::irq_b = 8'(irq_b);
    end

    initial begin
        omr_top_vifs #(DATA_W, WID_W, RID_W) v;
        string                               name;
        v        = new();
        v.core_a = core_ci_a;
        v.core_b = core_ci_b;
        v.mac_a  = mac_ci_a;
        v.mac_b  = mac_ci_b;
        v.axi_a  = axi_a;
        v.axi_b  = axi_b;
        v.axil_a = axil_a;
        v.axil_b = axil_b;
        v.tx_a   = tx_a;
        v.rx_a   = rx_a;
        v.tx_b   = tx_b;
        v.rx_b   = rx_b;
        if (!$value$plusargs("test=%s", name)) name = "write_basic";
        case (name)
            "write_basic": begin
                write_basic_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "trace": begin
                trace_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "write_imm": begin
                write_imm_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "write_random": begin
                write_random_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "write_backpressure": begin
                write_backpressure_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "write_reset": begin
                write_reset_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "rx_malformed": begin
                rx_malformed_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "regs_check": begin
                regs_check_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "lat_doorbell": begin
                lat_doorbell_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "lat_ack": begin
                lat_ack_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "tput_4k_64qp": begin
                tput_4k_64qp_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "tput_64b_256qp": begin
                tput_64b_256qp_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "tput_ctx_miss": begin
                tput_ctx_miss_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "rx_protocol": begin
                rx_protocol_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "rx_refuse": begin
                rx_refuse_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "write_dup_reorder": begin
                write_dup_reorder_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "write_loss": begin
                write_loss_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "axi_err": begin
                axi_err_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "cq_overflow": begin
                cq_overflow_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "irq_aeq": begin
                irq_aeq_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "write_reset_cut": begin
                write_reset_cut_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "sim_write": begin
                sim_write_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "rate_limit": begin
                rate_limit_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "sched_drr": begin
                sched_drr_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "sched_cls_change": begin
                sched_cls_change_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "send_basic": begin
                send_basic_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "send_random": begin
                send_random_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "send_rnr": begin
                send_rnr_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "retx_random": begin
                retx_random_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "retx_exhaust": begin
                retx_exhaust_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "tput_sr_loss": begin
                tput_sr_loss_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "read_resp": begin
                read_resp_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "read_dup": begin
                read_dup_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "read_recreate": begin
                read_recreate_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "rdsmoke": begin
                rdsmoke_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "read_req": begin
                read_req_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "read_dup_release": begin
                read_dup_release_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "park_recreate": begin
                park_recreate_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "retx_arm_lost": begin
                retx_arm_lost_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "retx_exhaust_many": begin
                retx_exhaust_many_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "read_long": begin
                read_long_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "read_fence_sr": begin
                read_fence_sr_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "sr_rnr_resend": begin
                sr_rnr_resend_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "tput_64b_db": begin
                tput_64b_db_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "driver_write": begin
                driver_write_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "resp_serr_multi": begin
                resp_serr_multi_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "rwqe_slot_leak": begin
                rwqe_slot_leak_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "send_sr_resync": begin
                send_sr_resync_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "resp_err_cqe": begin
                resp_err_cqe_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "read_after_write": begin
                read_after_write_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "read_gather_err": begin
                read_gather_err_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "resp_recreate_psn": begin
                resp_recreate_psn_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "aeq_full": begin
                aeq_full_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "ctx_poison": begin
                ctx_poison_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "ctx_poison_set": begin
                ctx_poison_set_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "rx_cut": begin
                rx_cut_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "resp_recreate_rwqe": begin
                resp_recreate_rwqe_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "resp_recreate_wb": begin
                resp_recreate_wb_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "retx_recreate": begin
                retx_recreate_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "resp_recreate_serr": begin
                resp_recreate_serr_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "ack_recreate_flush": begin
                ack_recreate_flush_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "rwqe_slot_live": begin
                rwqe_slot_live_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "read_reset_stop": begin
                read_reset_stop_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "read_recreate_race": begin
                read_recreate_race_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "seg_recreate": begin
                seg_recreate_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            "txb_recreate": begin
                txb_recreate_test #(CONFIG) x;
                x = new(v);
                t = x;
            end
            default: begin
                $display("TEST FAILED: unknown test '%s'", name);
                $finish;
            end
        endcase
        t.run();
    end
endmodule
