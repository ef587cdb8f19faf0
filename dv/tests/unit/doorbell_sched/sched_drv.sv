// sched_drv: drives the register-file and ACK-handling side of the doorbell scheduler:
// doorbells, QP class writes, QP notices and wakes, each from its own queue, with valid held and
// payload stable until accepted and random idle cycles between items (idle_pct); passes every
// accepted item to the model in acceptance order. A class write is firmware's write of context
// word 0 through the QP command: once it is accepted (the context holds the new class) the
// register file sends the QP's notice, so each accepted class write queues a notice for its QP
// (notice() queues one without a class write). Also holds the configuration levels (enable,
// quanta, freeze) and the step pulse.
class sched_drv extends omr_component;
    typedef struct {
        int unsigned qpn;
        bit [15:0]   val;
    } item_t;

    virtual tb_sched_if vif;
    sched_model model;
    longint unsigned cycle;
    int unsigned idle_pct;
    item_t db_q[$];
    item_t cfg_q[$];
    item_t wake_q[$];
    item_t nt_q[$];
    protected bit db_busy;
    protected bit nt_busy;
    protected bit cfg_busy;
    protected bit wake_busy;
    longint unsigned last_db_cycle;  // acceptance of the latest doorbell
    int unsigned n_db_stall;  // cycles a doorbell waited for ready after init_done
    protected bit step_req;

    function new(string name, virtual tb_sched_if vif, sched_model model);
        super.new(name);
        this.vif   = vif;
        this.model = model;
        idle_pct   = 0;
        cycle      = 0;
        flush();
    endfunction

    function void flush();
        db_q.delete();
        cfg_q.delete();
        wake_q.delete();
        nt_q.delete();
        db_busy    = 1'b0;
        nt_busy    = 1'b0;
        cfg_busy   = 1'b0;
        wake_busy  = 1'b0;
        step_req   = 1'b0;
        n_db_stall = 0;
    endfunction

    function bit idle();
        return db_q.size() == 0 && cfg_q.size() == 0 && wake_q.size() == 0 && nt_q.size() == 0 &&
            !db_busy && !cfg_busy && !wake_busy && !nt_busy;
    endfunction

    function void db(int unsigned q, bit [15:0] pi);
        item_t i;
        i.qpn = q;
        i.val = pi;
        db_q.push_back(i);
    endfunction

    function void cfg(int unsigned q, bit [1:0] cls);
        item_t i;
        i.qpn = q;
        i.val = 16'(cls);
        cfg_q.push_back(i);
    endfunction

    function void wake(int unsigned q);
        item_t i;
        i.qpn = q;
        i.val = 16'd0;
        wake_q.push_back(i);
    endfunction

    function void notice(int unsigned q);
        item_t i;
        i.qpn = q;
        i.val = 16'd0;
        nt_q.push_back(i);
    endfunction

    function void step();
        step_req = 1'b1;
    endfunction

    // Handshakes of the last cycle, in a fixed order: class write, notice, wake, doorbell
    function void sample ();
        if (vif.rst) begin
            flush();
            return;
        end
        if (cfg_busy && vif.qpcfg_ready) begin
            item_t i;
            i = cfg_q.pop_front();
            model.on_cfg(i.qpn, i.val[1:0], cycle);
            cfg_busy = 1'b0;
            nt_q.push_back(i);
        end
        if (nt_busy && vif.qp_ready) begin
            item_t i;
            i = nt_q.pop_front();
            model.on_notice(i.qpn, cycle);
            nt_busy = 1'b0;
        end
        if (wake_busy && vif.wake_ready) begin
            item_t i;
            i = wake_q.pop_front();
            model.on_wake(i.qpn, cycle);
            wake_busy = 1'b0;
        end
        if (db_busy && vif.db_ready) begin
            item_t i;
            i = db_q.pop_front();
            model.on_db(i.qpn, i.val, cycle);
            db_busy       = 1'b0;
            last_db_cycle = cycle;
        end else if (db_busy && vif.init_done) n_db_stall++;
    endfunction

    function void drive();
        if (vif.rst) begin
            vif.db_valid    <= 1'b0;
            vif.qpcfg_valid <= 1'b0;
            vif.wake_valid  <= 1'b0;
            vif.qp_valid    <= 1'b0;
            vif.step        <= 1'b0;
            return;
        end
        if (!cfg_busy && cfg_q.size() != 0 && !rng.percent(idle_pct)) cfg_busy = 1'b1;
        if (!wake_busy && wake_q.size() != 0 && !rng.percent(idle_pct)) wake_busy = 1'b1;
        if (!nt_busy && nt_q.size() != 0 && !rng.percent(idle_pct)) nt_busy = 1'b1;
        if (!db_busy && db_q.size() != 0 && !rng.percent(idle_pct)) db_busy = 1'b1;
        vif.qpcfg_valid <= cfg_busy;
        vif.wake_valid  <= wake_busy;
        vif.qp_valid    <= nt_busy;
        vif.db_valid    <= db_busy;
        if (cfg_busy) begin
            vif.qpcfg_qpn   <= 16'(cfg_q[0].qpn);
            vif.qpcfg_class <= cfg_q[0].val[1:0];
        end
        if (wake_busy) vif.wake_qpn <= 16'(wake_q[0].qpn);
        if (nt_busy) vif.qp_qpn <= 16'(nt_q[0].qpn);
        if (db_busy) begin
            vif.db_qpn   <= 16'(db_q[0].qpn);
            vif.db_sq_pi <= db_q[0].val;
        end
        vif.step <= step_req;
        step_req = 1'b0;
    endfunction
endclass
