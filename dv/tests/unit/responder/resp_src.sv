// resp_src: the RX parser side: presents the queued packets' headers in order with random
// valid gaps, hands each accepted header to the reference model (the responder processes in
// header order), and sends the payloads in the same order on the payload stream (packed, last
// on the final beat, no beats for an empty payload), independently of later headers. A packet
// of a QP the model holds (a scatter write error of the QP is on its way, resp_dma) is taken
// off the queue without being sent; the QP of the presented header is shown to the model.
class resp_src #(
    int DATA_W = 512
) extends omr_component;
    localparam int DB = DATA_W / 8;

    virtual tb_resp_if #(.DATA_W(DATA_W)) vif;
    resp_model model;
    longint unsigned cycle;
    int unsigned hdr_pct;
    int unsigned data_pct;
    resp_pkt todo[$];
    protected resp_pkt cur;
    protected resp_pkt dq[$];
    protected int unsigned dbeat;
    protected bit dvalid;
    int unsigned n_hdr;
    int unsigned n_held;  // packets not sent: their QP was held
    longint unsigned last_hdr_cycle;

    function new(string name, virtual tb_resp_if #(.DATA_W(DATA_W)) vif, resp_model model);
        super.new(name);
        this.vif   = vif;
        this.model = model;
        hdr_pct    = 70;
        data_pct   = 80;
        cur        = null;
        dbeat      = 0;
        dvalid     = 1'b0;
        n_hdr      = 0;
        n_held     = 0;
        cycle      = 0;
    endfunction

    function bit idle();
        return todo.size() == 0 && cur == null && dq.size() == 0;
    endfunction

    function void sample ();
        if (vif.rst) begin
            // payloads of accepted headers are gone with the responder's slots
            dq.delete();
            dbeat  = 0;
            dvalid = 1'b0;
            return;
        end
        if (cur != null && vif.hdr_valid && vif.hdr_ready) begin
            cur.acc_cycle = cycle;
            model.process(cur, cycle);
            if (cur.payload_len != 0) dq.push_back(cur);
            cur               = null;
            model.src_cur_qpn = -1;
            n_hdr++;
            last_hdr_cycle = cycle;
        end
        if (dvalid && vif.data_valid && vif.data_ready) begin
            dvalid = 1'b0;
            dbeat++;
            if (dbeat * DB >= dq[0].payload_len) begin
                void'(dq.pop_front());
                dbeat = 0;
            end
        end
    endfunction

    function void drive();
        if (vif.rst) begin
            vif.hdr_valid  <= 1'b0;
            vif.data_valid <= 1'b0;
            return;
        end
        while (cur == null && todo.size() != 0 && model.hold.exists(
            todo[0].qpn
        )) begin
            void'(todo.pop_front());
            n_held++;
        end
        if (cur == null && todo.size() != 0 && rng.percent(hdr_pct)) begin
            cur               = todo.pop_front();
            model.src_cur_qpn = int'(cur.qpn);
        end
        vif.hdr_valid <= (cur != null);
        if (cur != null) begin
            vif.hdr_qpn         <= 16'(cur.qpn);
            vif.hdr_opcode      <= cur.opcode;
            vif.hdr_psn         <= cur.psn;
            vif.hdr_ack_req     <= cur.ack_req;
            vif.hdr_solicited   <= 1'b0;
            vif.hdr_msn         <= cur.msn;
            vif.hdr_raddr       <= cur.raddr;
            vif.hdr_key         <= cur.key;
            vif.hdr_msg_len     <= cur.msg_len;
            vif.hdr_imm         <= cur.imm;
            vif.hdr_payload_len <= 13'(cur.payload_len);
            vif.hdr_smac        <= 48'h02_00_00_00_00_01;
            vif.hdr_sip         <= 32'h0a00_0001;
            vif.hdr_sport       <= 16'hc123;
            vif.hdr_vlan_en     <= 1'b0;
            vif.hdr_vlan_tci    <= 16'h0;
        end
        if (!dvalid && dq.size() != 0 && rng.percent(data_pct)) begin
            bit      [DATA_W-1:0] d;
            resp_pkt              p;
            p = dq[0];
            for (int unsigned j = 0; j < DB; j++) begin
                int unsigned o;
                o         = dbeat * DB + j;
                d[8*j+:8] = (o < p.payload_len) ? p.payload[o] : 8'h00;
            end
            vif.data_data <= d;
            vif.data_last <= ((dbeat + 1) * DB >= p.payload_len);
            dvalid = 1'b1;
        end
        vif.data_valid <= dvalid;
    endfunction
endclass
