// rdrsp_drv: the responder side of omr_rdrsp: pushes the queued rdreq items as the responder
// does (valid only in a cycle in which the registered ready is high, one cycle per item; a new
// Read only while rdreq_room is 1 when wait_room is set, as the responder decides a new Read only
// with room), and the QP notices (one per cycle, observe-only, no ready), each handed to the
// reference model in the cycle it is driven. act_in_cnt of the cycle goes with each push.
class rdrsp_drv extends omr_component;
    virtual tb_rdrsp_if vif;
    rdrsp_model model;
    rdrsp_order order;
    bit wait_room;
    rdrsp_read req_q[$];
    protected int unsigned ntc_qpn_q[$];
    protected bit [2:0] ntc_state_q[$];
    protected longint unsigned ntc_at_q[$];
    longint unsigned last_push[int unsigned];  // per QPN, the cycle of its last push
    longint unsigned cycle;
    int unsigned n_push;
    int unsigned n_notice;

    function new(string name, virtual tb_rdrsp_if vif, rdrsp_model model, rdrsp_order order);
        super.new(name);
        this.vif   = vif;
        this.model = model;
        this.order = order;
        wait_room  = 1'b1;
        n_push     = 0;
        n_notice   = 0;
        cycle      = 0;
    endfunction

    function void idle_drive();
        vif.rdreq_valid    = 1'b0;
        vif.rdreq_dup      = 1'b0;
        vif.rdreq_qpn      = '0;
        vif.rdreq_psn      = '0;
        vif.rdreq_cnt      = '0;
        vif.rdreq_addr     = '0;
        vif.rdreq_len      = '0;
        vif.rdreq_msn      = '0;
        vif.rdreq_mtu      = '0;
        vif.rdreq_dmac     = '0;
        vif.rdreq_dip      = '0;
        vif.rdreq_vlan_en  = 1'b0;
        vif.rdreq_vlan_tci = '0;
        vif.rdreq_rqpn     = '0;
        vif.rdreq_sport    = '0;
        vif.rdreq_dscp     = '0;
        vif.qpcfg_valid    = 1'b0;
        vif.qpcfg_qpn      = '0;
        vif.qpcfg_state    = '0;
    endfunction

    // Push r as soon as the stream allows, not before cycle at (r.cycle)
    function void push(rdrsp_read r, longint unsigned at = 0);
        r.cycle = at;
        req_q.push_back(r);
    endfunction

    // A notice in the first cycle from at on that has no notice yet
    function void notice(int unsigned qpn, bit [2:0] state, longint unsigned at = 0);
        ntc_qpn_q.push_back(qpn);
        ntc_state_q.push_back(state);
        ntc_at_q.push_back(at);
    endfunction

    // Drop everything not yet pushed (a reset of the block)
    function void flush();
        req_q.delete();
        ntc_qpn_q.delete();
        ntc_state_q.delete();
        ntc_at_q.delete();
    endfunction

    function bit qpn_queued(int unsigned qpn);
        foreach (req_q[i]) if (req_q[i].qpn == qpn) return 1'b1;
        return 1'b0;
    endfunction

    // What is still waiting, for a stuck run's message
    function string pending();
        string s;
        s = $sformatf("%0d inputs, %0d notices", req_q.size(), ntc_qpn_q.size());
        if (req_q.size() != 0)
            s = {
                s,
                $sformatf(
                    "; next input %s at cycle %0d (ready %b, room %b)",
                    req_q[0].convert2string(),
                    req_q[0].cycle,
                    vif.rdreq_ready,
                    vif.rdreq_room
                )
            };
        if (ntc_qpn_q.size() != 0)
            s = {s, $sformatf("; next notice QPN %0d at cycle %0d", ntc_qpn_q[0], ntc_at_q[0])};
        return s;
    endfunction

    function bit busy();
        return req_q.size() != 0 || ntc_qpn_q.size() != 0;
    endfunction

    // One cycle at the falling edge, after the ordering counts of the cycle are driven
    function void step(longint unsigned now);
        cycle           = now;
        vif.rdreq_valid = 1'b0;
        vif.qpcfg_valid = 1'b0;
        if (req_q.size() != 0 && req_q[0].cycle <= now && vif.rdreq_ready === 1'b1 &&
            (req_q[0].dup || !wait_room || vif.rdreq_room === 1'b1)) begin
            rdrsp_read r;
            r                  = req_q.pop_front();
            r.act              = order.act_in;
            r.cycle            = now;
            vif.rdreq_valid    = 1'b1;
            vif.rdreq_dup      = r.dup;
            vif.rdreq_qpn      = 16'(r.qpn);
            vif.rdreq_psn      = r.psn;
            vif.rdreq_cnt      = r.dup ? 24'(rng.next32()) : 24'(r.count());
            vif.rdreq_addr     = r.dup ? 48'(rng.next64()) : r.addr;
            vif.rdreq_len      = r.dup ? rng.next32() : r.len;
            vif.rdreq_msn      = r.dup ? 24'(rng.next32()) : r.msn;
            vif.rdreq_mtu      = r.dup ? 3'(rng.next32()) : r.mtu;
            vif.rdreq_dmac     = r.dmac;
            vif.rdreq_dip      = r.dip;
            vif.rdreq_vlan_en  = r.vlan_en;
            vif.rdreq_vlan_tci = r.vlan_tci;
            vif.rdreq_rqpn     = r.rqpn;
            vif.rdreq_sport    = r.sport;
            vif.rdreq_dscp     = r.dscp;
            last_push[r.qpn]   = now;
            n_push++;
            model.push(r);
        end
        if (ntc_qpn_q.size() != 0 && ntc_at_q[0] <= now) begin
            int unsigned       q;
            bit          [2:0] s;
            q = ntc_qpn_q.pop_front();
            s = ntc_state_q.pop_front();
            void'(ntc_at_q.pop_front());
            vif.qpcfg_valid = 1'b1;
            vif.qpcfg_qpn   = 16'(q);
            vif.qpcfg_state = s;
            n_notice++;
            model.notice(q, s);
        end
    endfunction
endclass
