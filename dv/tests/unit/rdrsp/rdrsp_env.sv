// rdrsp_env: the environment of the omr_rdrsp unit test: the reference model, the Read
// ordering counts, the responder-side driver and the TX-side sink, stepped together once per
// cycle at the falling edge in a fixed order: the events of the cycle (a duplicate's decision
// goes to the model), the packet offered (for a notice served in this cycle), the handshakes
// (packets to the model), the ordering counts, then the pushes and notices. During reset
// everything is idle, the inputs not yet pushed are dropped and the model, the sink and the
// event counts start again. report() compares the event counts since the last reset with the
// model: event 0 with the new Reads, 1 and 2 with the duplicates answered and dropped, 3 with
// the packets handed out.
class rdrsp_env extends omr_env;
    virtual tb_rdrsp_if vif;
    rdrsp_model model;
    rdrsp_order order;
    rdrsp_drv drv;
    rdrsp_sink sink;
    longint unsigned cycle;
    int unsigned n_evt[4];

    function new(string name, virtual tb_rdrsp_if vif, int unsigned entries, int unsigned margin);
        super.new(name);
        this.vif = vif;
        order    = new("order", vif);
        model    = new("model", entries, margin, order);
        drv      = new("drv", vif, model, order);
        sink     = new("sink", vif, model);
        add_child(model);
        add_child(order);
        add_child(drv);
        add_child(sink);
        cycle = 0;
        foreach (n_evt[i]) n_evt[i] = 0;
        drv.idle_drive();
        order.drive();
        vif.rsp_ready = 1'b0;
        vif.slc_ready = 1'b0;
    endfunction

    virtual task run();
        forever begin
            @(negedge vif.clk);
            cycle++;
            model.cycle = cycle;
            if (vif.rst) begin
                drv.idle_drive();
                drv.flush();
                vif.rsp_ready = 1'b0;
                vif.slc_ready = 1'b0;
                model.reset();
                sink.reset();
                foreach (n_evt[i]) n_evt[i] = 0;
                continue;
            end
            begin
                bit          [ 3:0] ev;
                int unsigned        oq;
                bit          [23:0] op;
                bit                 offered;
                ev = vif.evt;
                for (int b = 0; b < 4; b++) if (ev[b] === 1'b1) n_evt[b]++;
                if (ev[1] === 1'b1) model.dup_event(1'b1);
                if (ev[2] === 1'b1) model.dup_event(1'b0);
                offered = sink.offer(oq, op);
                model.serve(offered, oq, op);
                sink.step(cycle);
                order.step(cycle);
                drv.step(cycle);
            end
        end
    endtask

    virtual function void report();
        if (n_evt[0] != model.n_new)
            omr_log::error("RDRSP_EVT", $sformatf(
                           "event 0: %0d, %0d new Reads pushed", n_evt[0], model.n_new));
        if (n_evt[1] != model.n_answer || n_evt[2] != model.n_drop)
            omr_log::error("RDRSP_EVT", $sformatf(
                           "events 1 and 2: %0d and %0d, the model %0d answered, %0d dropped",
                           n_evt[1],
                           n_evt[2],
                           model.n_answer,
                           model.n_drop
                           ));
        if (n_evt[3] != sink.n_pkt)
            omr_log::error("RDRSP_EVT", $sformatf(
                           "event 3: %0d, %0d packets handed out", n_evt[3], sink.n_pkt));
        omr_log::info(
            "ENV", $sformatf(
            "events %0d %0d %0d %0d over %0d cycles", n_evt[0], n_evt[1], n_evt[2], n_evt[3], cycle
            ));
        super.report();
    endfunction
endclass
