// omr_axil_driver: AXI4-Lite manager, through a virtual omr_axil_if.
// write() and read() are blocking tasks that any number of threads may call: writes are
// carried out one at a time, reads one at a time, and a read may overlap a write. Before each
// address and data transfer the driver waits a random 0..max_delay cycles (AW and W
// independently, so either may come first); bready and rready are high in each cycle with
// probability bready_pct / rready_pct while a response is awaited. An access that has no
// handshake or response within timeout_cycles is reported as an error and abandoned. Items
// put() into the request mailbox are carried out in order through the same tasks.
// write_pipelined() carries out a list of writes back to back, without waiting for responses.
// A reset of the port's domain (vif.rst) cuts an access in flight: it ends at once without an
// error, with cut set (write_cut(), read_cut(); write32() and read32() report it as information),
// and counts in n_cut, so that a test can reset the domain under AXI4-Lite traffic.
class omr_axil_driver extends omr_driver #(omr_axil_item);
    virtual omr_axil_if vif;
    int unsigned max_delay;
    int unsigned bready_pct;
    int unsigned rready_pct;
    int unsigned timeout_cycles;
    int unsigned n_writes;
    int unsigned n_reads;
    int unsigned n_err_resp;
    int unsigned n_cut;
    int unsigned n_active;  // accesses in progress (between the first handshake wait and the end)
    protected semaphore wr_lock;
    protected semaphore rd_lock;

    function new(string name, virtual omr_axil_if vif);
        super.new(name);
        this.vif       = vif;
        max_delay      = 3;
        bready_pct     = 70;
        rready_pct     = 70;
        timeout_cycles = 20000;
        n_writes       = 0;
        n_reads        = 0;
        n_err_resp     = 0;
        n_cut          = 0;
        n_active       = 0;
        wr_lock        = new(1);
        rd_lock        = new(1);
    endfunction

    // Drive every manager output to its idle value (call before reset is released).
    function void init();
        vif.awvalid <= 1'b0;
        vif.awaddr  <= '0;
        vif.awprot  <= '0;
        vif.wvalid  <= 1'b0;
        vif.wdata   <= '0;
        vif.wstrb   <= '0;
        vif.bready  <= 1'b0;
        vif.arvalid <= 1'b0;
        vif.araddr  <= '0;
        vif.arprot  <= '0;
        vif.rready  <= 1'b0;
    endfunction

    protected task delay();
        repeat (rng.range(0, max_delay)) @(posedge vif.clk);
    endtask

    task write(bit [31:0] addr, bit [31:0] data, bit [3:0] strb, output bit [1:0] resp);
        bit cut;
        write_cut(addr, data, strb, resp, cut);
    endtask

    task write_cut(bit [31:0] addr, bit [31:0] data, bit [3:0] strb, output bit [1:0] resp,
                   output bit cut);
        bit          ok_aw;
        bit          ok_w;
        int unsigned t;
        wr_lock.get();
        n_active++;
        ok_aw = 1'b0;
        ok_w  = 1'b0;
        cut   = 1'b0;
        fork
            begin
                delay();
                vif.awaddr  <= addr;
                vif.awprot  <= '0;
                vif.awvalid <= 1'b1;
                t = 0;
                do begin
                    @(posedge vif.clk);
                    t++;
                end while (!vif.awready && t < timeout_cycles && !vif.rst);
                ok_aw = vif.awready;
                vif.awvalid <= 1'b0;
            end
            begin
                int unsigned tw;
                delay();
                vif.wdata  <= data;
                vif.wstrb  <= strb;
                vif.wvalid <= 1'b1;
                tw = 0;
                do begin
                    @(posedge vif.clk);
                    tw++;
                end while (!vif.wready && tw < timeout_cycles && !vif.rst);
                ok_w = vif.wready;
                vif.wvalid <= 1'b0;
            end
        join
        resp = 2'b11;
        if (vif.rst) begin
            cut = 1'b1;
        end else if (!ok_aw || !ok_w) begin
            omr_log::error("AXIL_TIMEOUT", $sformatf(
                           "%s: write 0x%08h: no %s handshake in %0d cycles",
                           name,
                           addr,
                           ok_aw ? "W" : "AW",
                           timeout_cycles
                           ));
        end else begin
            t = 0;
            forever begin
                @(posedge vif.clk);
                if (vif.rst) begin
                    cut = 1'b1;
                    break;
                end
                if (vif.bvalid && vif.bready) begin
                    resp = vif.bresp;
                    break;
                end
                if (++t >= timeout_cycles) begin
                    omr_log::error(
                        "AXIL_TIMEOUT", $sformatf(
                        "%s: write 0x%08h: no response in %0d cycles", name, addr, timeout_cycles));
                    break;
                end
                vif.bready <= rng.percent(bready_pct);
            end
            vif.bready <= 1'b0;
        end
        n_writes++;
        n_active--;
        if (cut) begin
            n_cut++;
            omr_log::info("AXIL", $sformatf("%s: write 0x%08h cut by a reset", name, addr));
        end else if (resp != `OMR_AXI_RESP_OKAY) n_err_resp++;
        omr_log::debug("AXIL", $sformatf(
                       "%s: write 0x%08h = 0x%08h strb 0x%0h resp %0d", name, addr, data, strb, resp
                       ));
        wr_lock.put();
    endtask

    task read(bit [31:0] addr, output bit [31:0] data, output bit [1:0] resp);
        bit cut;
        read_cut(addr, data, resp, cut);
    endtask

    task read_cut(bit [31:0] addr, output bit [31:0] data, output bit [1:0] resp, output bit cut);
        int unsigned t;
        bit          ok;
        rd_lock.get();
        n_active++;
        cut = 1'b0;
        delay();
        vif.araddr  <= addr;
        vif.arprot  <= '0;
        vif.arvalid <= 1'b1;
        t = 0;
        do begin
            @(posedge vif.clk);
            t++;
        end while (!vif.arready && t < timeout_cycles && !vif.rst);
        ok = vif.arready;
        vif.arvalid <= 1'b0;
        data = '0;
        resp = 2'b11;
        if (vif.rst) begin
            cut = 1'b1;
        end else if (!ok) begin
            omr_log::error(
                "AXIL_TIMEOUT", $sformatf(
                "%s: read 0x%08h: no AR handshake in %0d cycles", name, addr, timeout_cycles));
        end else begin
            t = 0;
            forever begin
                @(posedge vif.clk);
                if (vif.rst) begin
                    cut = 1'b1;
                    break;
                end
                if (vif.rvalid && vif.rready) begin
                    data = vif.rdata;
                    resp = vif.rresp;
                    break;
                end
                if (++t >= timeout_cycles) begin
                    omr_log::error(
                        "AXIL_TIMEOUT", $sformatf(
                        "%s: read 0x%08h: no data in %0d cycles", name, addr, timeout_cycles));
                    break;
                end
                vif.rready <= rng.percent(rready_pct);
            end
            vif.rready <= 1'b0;
        end
        n_reads++;
        n_active--;
        if (cut) begin
            n_cut++;
            omr_log::info("AXIL", $sformatf("%s: read 0x%08h cut by a reset", name, addr));
        end else if (resp != `OMR_AXI_RESP_OKAY) n_err_resp++;
        omr_log::debug("AXIL", $sformatf("%s: read 0x%08h = 0x%08h resp %0d", name, addr, data, resp
                       ));
        rd_lock.put();
    endtask

    // Pipelined writes, all strobes: AW and W stay valid from one write to the next (each
    // address and its data presented together, the next pair in the cycle after the handshake,
    // without waiting for earlier responses) and bready is high throughout; returns once every
    // response has come. An error response or a missing handshake or response is an error.
    task write_pipelined(bit [31:0] addrs[$], bit [31:0] data[$]);
        int unsigned n_resp;
        int unsigned t;
        wr_lock.get();
        n_active++;
        n_resp = 0;
        vif.bready <= 1'b1;
        fork
            begin
                foreach (addrs[i]) begin
                    bit aw_done;
                    bit w_done;
                    vif.awaddr  <= addrs[i];
                    vif.awprot  <= '0;
                    vif.awvalid <= 1'b1;
                    vif.wdata   <= data[i];
                    vif.wstrb   <= 4'hf;
                    vif.wvalid  <= 1'b1;
                    aw_done = 1'b0;
                    w_done  = 1'b0;
                    t       = 0;
                    while (!(aw_done && w_done) && t < timeout_cycles) begin
                        @(posedge vif.clk);
                        t++;
                        if (vif.awvalid && vif.awready) begin
                            aw_done = 1'b1;
                            vif.awvalid <= 1'b0;
                        end
                        if (vif.wvalid && vif.wready) begin
                            w_done = 1'b1;
                            vif.wvalid <= 1'b0;
                        end
                    end
                    if (!(aw_done && w_done)) begin
                        omr_log::error("AXIL_TIMEOUT", $sformatf(
                                       "%s: pipelined write 0x%08h: no %s handshake in %0d cycles",
                                       name,
                                       addrs[i],
                                       aw_done ? "W" : "AW",
                                       timeout_cycles
                                       ));
                        break;
                    end
                end
                vif.awvalid <= 1'b0;
                vif.wvalid  <= 1'b0;
            end
            begin
                int unsigned tb;
                tb = 0;
                while (n_resp < addrs.size() && tb < timeout_cycles) begin
                    @(posedge vif.clk);
                    tb++;
                    if (vif.bvalid && vif.bready) begin
                        tb = 0;
                        if (vif.bresp != `OMR_AXI_RESP_OKAY) begin
                            n_err_resp++;
                            omr_log::error(
                                "AXIL_RESP", $sformatf(
                                "%s: pipelined write %0d answered %0d", name, n_resp, vif.bresp));
                        end
                        n_resp++;
                    end
                end
                if (n_resp < addrs.size())
                    omr_log::error(
                        "AXIL_TIMEOUT", $sformatf(
                        "%s: pipelined writes: %0d of %0d responses", name, n_resp, addrs.size()));
            end
        join
        vif.bready <= 1'b0;
        n_writes += n_resp;
        n_active--;
        wr_lock.put();
    endtask

    // Write with all strobes; an error response is reported as an error.
    task write32(bit [31:0] addr, bit [31:0] data);
        bit [1:0] resp;
        bit       cut;
        write_cut(addr, data, 4'hf, resp, cut);
        if (!cut && resp != `OMR_AXI_RESP_OKAY) begin
            omr_log::error("AXIL_RESP", $sformatf("%s: write 0x%08h answered %0d", name, addr, resp
                           ));
        end
    endtask

    // Read; an error response is reported as an error.
    task read32(bit [31:0] addr, output bit [31:0] data);
        bit [1:0] resp;
        bit       cut;
        read_cut(addr, data, resp, cut);
        if (!cut && resp != `OMR_AXI_RESP_OKAY) begin
            omr_log::error("AXIL_RESP", $sformatf("%s: read 0x%08h answered %0d", name, addr, resp
                           ));
        end
    endtask

    // Read until (data & mask) == value, at most max_polls reads, wait_cycles apart; returns 1
    // when the value was seen.
    task poll32(bit [31:0] addr, bit [31:0] mask, bit [31:0] value, int unsigned max_polls,
                int unsigned wait_cycles, output bit seen, output bit [31:0] data);
        seen = 1'b0;
        for (int unsigned i = 0; i < max_polls; i++) begin
            read32(addr, data);
            if ((data & mask) == value) begin
                seen = 1'b1;
                return;
            end
            repeat (wait_cycles) @(posedge vif.clk);
        end
    endtask

    virtual task drive_item(omr_axil_item item);
        bit [31:0] d;
        if (item.is_write) begin
            write(item.addr, item.data, item.strb, item.resp);
        end else begin
            read(item.addr, d, item.resp);
            item.data = d;
        end
        item.done = 1'b1;
        ->item.done_ev;
    endtask

    virtual function void report();
        omr_log::info(
            "AXIL", $sformatf(
            "%s: %0d writes, %0d reads, %0d error responses", name, n_writes, n_reads, n_err_resp));
        super.report();
    endfunction
endclass
