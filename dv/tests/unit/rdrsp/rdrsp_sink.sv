// rdrsp_sink: the TX frame builder side of omr_rdrsp: drives ready of the command (rdrsp) and
// slice (rdrsp_slice) outputs, each on its own (ready_pct chance per cycle, 0 holds it low; a
// budget, when not negative, lets that many more handshakes through and then holds it low; both
// are low before cycle open_at), and
// joins the handshakes into packets: a command with payload and the next slice form one packet,
// a command without payload is a packet alone. A slice that arrives with no command waiting is
// kept for the next command (the two handshakes are independent); a second slice before its
// command, or a command after a slice whose packet has no payload, is an error. Each packet
// goes to the reference model when both handshakes are done. offer() names the packet offered
// in the current cycle (command valid, or the slice of a packet whose command was taken).
class rdrsp_sink extends omr_component;
    virtual tb_rdrsp_if vif;
    rdrsp_model model;
    int unsigned cmd_pct;
    int unsigned slc_pct;
    int cmd_budget;  // handshakes still allowed (-1: no limit)
    int slc_budget;
    longint unsigned open_at;  // both ready low before this cycle
    protected rdrsp_pkt cmd_wait[$];  // commands with payload whose slice has not come
    protected rdrsp_pkt slc_wait[$];  // slices that came before their command
    longint unsigned cycle;
    longint unsigned last_hs;  // cycle of the last handshake
    int unsigned n_cmd;
    int unsigned n_slc;
    int unsigned n_pkt;

    function new(string name, virtual tb_rdrsp_if vif, rdrsp_model model);
        super.new(name);
        this.vif   = vif;
        this.model = model;
        cmd_pct    = 100;
        slc_pct    = 100;
        cmd_budget = -1;
        slc_budget = -1;
        open_at    = 0;
        n_cmd      = 0;
        n_slc      = 0;
        n_pkt      = 0;
        last_hs    = 0;
    endfunction

    function void set_ready(int unsigned cmd, int unsigned slc);
        cmd_pct    = cmd;
        slc_pct    = slc;
        cmd_budget = -1;
        slc_budget = -1;
    endfunction

    // Hold both outputs (ready low) until set_ready()
    function void hold();
        set_ready(0, 0);
    endfunction

    // Let n more commands and s more slices through at full rate, then hold
    function void allow(int n, int s);
        cmd_pct    = 100;
        slc_pct    = 100;
        cmd_budget = n;
        slc_budget = s;
    endfunction

    // A reset of the block: a packet half taken is gone, the packet count starts again
    function void reset();
        cmd_wait.delete();
        slc_wait.delete();
        n_pkt = 0;
    endfunction

    // The packet offered now: 1 with its QPN and PSN, 0 when none is offered
    function bit offer(output int unsigned qpn, output bit [23:0] psn);
        if (vif.rsp_valid === 1'b1) begin
            qpn = int'(vif.rsp_qpn);
            psn = vif.rsp_psn;
            return 1'b1;
        end
        if (vif.slc_valid === 1'b1 && cmd_wait.size() != 0) begin
            qpn = cmd_wait[0].qpn;
            psn = cmd_wait[0].psn;
            return 1'b1;
        end
        return 1'b0;
    endfunction

    protected function rdrsp_pkt sample_cmd();
        rdrsp_pkt p;
        p             = new();
        p.qpn         = int'(vif.rsp_qpn);
        p.opcode      = vif.rsp_opcode;
        p.psn         = vif.rsp_psn;
        p.ack_req     = vif.rsp_ack_req;
        p.solicited   = vif.rsp_solicited;
        p.msn         = vif.rsp_msn;
        p.raddr       = vif.rsp_raddr;
        p.rkey        = vif.rsp_rkey;
        p.msg_len     = vif.rsp_msg_len;
        p.imm         = vif.rsp_imm;
        p.payload_len = vif.rsp_payload_len;
        p.nslices     = vif.rsp_nslices;
        p.dmac        = vif.rsp_dmac;
        p.dip         = vif.rsp_dip;
        p.vlan_en     = vif.rsp_vlan_en;
        p.vlan_tci    = vif.rsp_vlan_tci;
        p.rqpn        = vif.rsp_rqpn;
        p.sport       = vif.rsp_sport;
        p.dscp        = vif.rsp_dscp;
        p.cmd_cycle   = cycle;
        return p;
    endfunction

    protected function void complete(rdrsp_pkt p, rdrsp_pkt s);
        if (s != null) begin
            p.has_slice  = 1'b1;
            p.slice_addr = s.slice_addr;
            p.slice_len  = s.slice_len;
            p.slice_last = s.slice_last;
        end
        p.done = cycle;
        n_pkt++;
        model.observe(p);
    endfunction

    // One cycle at the falling edge: drive ready for the coming rising edge and take the
    // handshakes that happen at it
    function void step(longint unsigned now);
        bit cmd_rdy;
        bit slc_rdy;
        bit cmd_hs;
        bit slc_hs;
        cycle         = now;
        cmd_rdy       = (cmd_budget != 0) && rng.percent(cmd_pct) && now >= open_at;
        slc_rdy       = (slc_budget != 0) && rng.percent(slc_pct) && now >= open_at;
        vif.rsp_ready = cmd_rdy;
        vif.slc_ready = slc_rdy;
        cmd_hs        = cmd_rdy && (vif.rsp_valid === 1'b1);
        slc_hs        = slc_rdy && (vif.slc_valid === 1'b1);
        if (cmd_hs && cmd_budget > 0) cmd_budget--;
        if (slc_hs && slc_budget > 0) slc_budget--;
        if (cmd_hs || slc_hs) last_hs = now;
        // the slice first: a slice and its command may complete together
        if (slc_hs) begin
            rdrsp_pkt s;
            n_slc++;
            s            = new();
            s.slice_addr = vif.slc_addr;
            s.slice_len  = vif.slc_len;
            s.slice_last = vif.slc_last;
            if (cmd_wait.size() != 0) begin
                complete(cmd_wait.pop_front(), s);
            end else begin
                if (slc_wait.size() != 0)
                    omr_log::error("RDRSP_SLICE", $sformatf(
                                   "cycle %0d: a second slice before the command of its packet", now
                                   ));
                slc_wait.push_back(s);
            end
        end
        if (cmd_hs) begin
            rdrsp_pkt p;
            n_cmd++;
            p = sample_cmd();
            if (p.payload_len == 0) begin
                if (slc_wait.size() != 0)
                    omr_log::error("RDRSP_SLICE", $sformatf(
                                   "cycle %0d: a slice handed out for a packet without payload", now
                                   ));
                complete(p, null);
            end else if (slc_wait.size() != 0) begin
                complete(p, slc_wait.pop_front());
            end else begin
                cmd_wait.push_back(p);
            end
        end
    endfunction

    virtual function void report();
        if (cmd_wait.size() != 0 || slc_wait.size() != 0)
            omr_log::error("RDRSP_SLICE", $sformatf(
                           "end: %0d commands without their slice, %0d slices without command",
                           cmd_wait.size(),
                           slc_wait.size()
                           ));
        omr_log::info("SINK", $sformatf("%0d commands, %0d slices, %0d packets", n_cmd, n_slc, n_pkt
                      ));
        super.report();
    endfunction
endclass
