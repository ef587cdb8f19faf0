// omr_top_link: the link model of tb_top with impairments chosen by frame content. A rule
// (direction, destination QPN, PSN, action) applies its action to the first frame that matches
// it (then the rule is spent; a rule added with every set applies to every matching frame and
// must match at least one). Random impairments of the base class apply only where the test
// allows them: random reordering only to frames whose destination QPN is in reorder_ok (QPs
// that can take it without retransmission: selective repeat, no Write with immediate), random
// drops and corruption only to frames whose destination QPN is in loss_ok. Every request frame
// that is reordered, dropped or corrupted is reported to the responder model (resp_model), as
// only such QPs may see out-of-sequence packets. At the end every rule must have fired (a test
// that targets an impairment fails when its frame never came), and report() prints the rules.
// With retransmission: ACK frames to the QPNs in ack_ok[dir] are dropped at random
// (ack_drop_ppm) and duplicated at the direction's dup rate, and unplug(dir, qpn) drops every
// frame to that QPN in that direction (a peer that went away), counted in n_unplugged, until
// replug(dir, qpn).
// RDMA Read responses: a rule matches them too (by the requester's QPN and the response PSN),
// and random drops and corruption apply to responses to the QPNs in resp_loss_ok (the
// requester's implied NAK and timeout recover them).
class omr_top_link #(
    int DATA_W = 512
) extends omr_link #(DATA_W);
    typedef struct {
        omr_link_dir_e dir;
        int unsigned dqpn;
        bit [23:0] psn;
        omr_link_action_e action;
        bit every;
        bit spent;
        int unsigned hits;
    } rule_t;

    rule_t rules[$];
    bit reorder_ok[2][int unsigned];
    bit loss_ok[2][int unsigned];
    bit resp_loss_ok[2][int unsigned];
    bit ack_ok[2][int unsigned];
    int unsigned ack_drop_ppm;
    bit unplugged[2][int unsigned];
    int unsigned n_unplugged;
    int unsigned n_rule_hits;
    omr_ref_resp resp_model;

    function new(string name, omr_mac_agent#(DATA_W) end_a, omr_mac_agent#(DATA_W) end_b);
        super.new(name, end_a, end_b);
        n_rule_hits  = 0;
        resp_model   = null;
        ack_drop_ppm = 0;
        n_unplugged  = 0;
    endfunction

    function void unplug(omr_link_dir_e dir, int unsigned qpn);
        unplugged[(dir==OMR_LINK_B2A)?1 : 0][qpn] = 1'b1;
    endfunction

    function void replug(omr_link_dir_e dir, int unsigned qpn);
        unplugged[(dir==OMR_LINK_B2A)?1 : 0].delete(qpn);
    endfunction

    function void add_rule(omr_link_dir_e dir, int unsigned dqpn, bit [23:0] psn,
                           omr_link_action_e action, bit every = 1'b0);
        rule_t r;
        r.dir    = dir;
        r.dqpn   = dqpn;
        r.psn    = psn;
        r.action = action;
        r.every  = every;
        r.spent  = 1'b0;
        r.hits   = 0;
        rules.push_back(r);
    endfunction

    // Frames the rules matched so far for (direction, destination QPN, PSN)
    function int unsigned rule_hits(omr_link_dir_e dir, int unsigned dqpn, bit [23:0] psn);
        int unsigned n;
        n = 0;
        foreach (rules[i])
        if (rules[i].dir == dir && rules[i].dqpn == dqpn && rules[i].psn == psn) n += rules[i].hits;
        return n;
    endfunction

    function bit idle();
        for (int d = 0; d < 2; d++) begin
            if (n_in[d] + n_dup[d] != n_out[d] + n_drop[d]) return 1'b0;
        end
        return 1'b1;
    endfunction

    virtual function bit [4:0] decide(omr_link_dir_e d, int unsigned n, omr_eth_frame f);
        omr_wire_pkt       w;
        bit          [4:0] a;
        a = decide_actions(d, n, f, w);
        if (resp_model != null && w.ok && w.is_request() &&
            (a[ACT_REORDER] || a[ACT_DROP] || a[ACT_CORRUPT] || !enabled[idx(
                d
            )]))
            resp_model.mark_impaired((d == OMR_LINK_A2B) ? "B" : "A", int'(w.dqpn));
        return a;
    endfunction

    protected function bit [4:0] decide_actions(omr_link_dir_e d, int unsigned n, omr_eth_frame f,
                                                output omr_wire_pkt w);
        bit          [4:0] a;
        int unsigned       di;
        di = (d == OMR_LINK_B2A) ? 1 : 0;
        w  = omr_wire_pkt::decode(f);
        if (w.ok) begin
            foreach (rules[i]) begin
                if (!rules[i].spent && rules[i].dir == d && rules[i].dqpn == int'(w.dqpn) &&
                    rules[i].psn == w.psn && (w.is_request() || w.is_read_resp())) begin
                    rules[i].spent = !rules[i].every;
                    rules[i].hits++;
                    n_rule_hits++;
                    a = '0;
                    case (rules[i].action)
                        OMR_LINK_DROP:    a[ACT_DROP] = 1'b1;
                        OMR_LINK_DUP:     a[ACT_DUP] = 1'b1;
                        OMR_LINK_REORDER: a[ACT_REORDER] = 1'b1;
                        OMR_LINK_CORRUPT: a[ACT_CORRUPT] = 1'b1;
                        OMR_LINK_CORRUPT_FCS: begin
                            a[ACT_CORRUPT] = 1'b1;
                            a[ACT_FCS]     = 1'b1;
                        end
                        default:          ;
                    endcase
                    return a;
                end
            end
        end
        if (w.ok && unplugged[di].exists(int'(w.dqpn))) begin
            a           = '0;
            a[ACT_DROP] = 1'b1;
            n_unplugged++;
            return a;
        end
        a = super.decide(d, n, f);
        if (w.ok && w.is_ack() && ack_ok[di].exists(int'(w.dqpn))) begin
            a[ACT_DROP]    = rng.ppm(ack_drop_ppm);
            a[ACT_REORDER] = 1'b0;
            a[ACT_CORRUPT] = 1'b0;
            a[ACT_FCS]     = 1'b0;
            return a;
        end
        if (!w.ok || !w.is_request() || !reorder_ok[di].exists(int'(w.dqpn))) a[ACT_REORDER] = 1'b0;
        if (w.ok && w.is_read_resp() && resp_loss_ok[di].exists(int'(w.dqpn))) begin
            a[ACT_REORDER] = 1'b0;
            return a;
        end
        if (!w.ok || !w.is_request() || !loss_ok[di].exists(int'(w.dqpn))) begin
            a[ACT_DROP]    = 1'b0;
            a[ACT_CORRUPT] = 1'b0;
            a[ACT_FCS]     = 1'b0;
        end
        return a;
    endfunction

    virtual function void report();
        int unsigned n_fired;
        n_fired = 0;
        foreach (rules[i]) begin
            if (rules[i].hits != 0) n_fired++;
            if (rules[i].hits == 0)
                omr_log::error("LINK_RULE", $sformatf(
                               "%s: targeted %s of the frame to QP %0d PSN 0x%06h (%s) never fired",
                               name,
                               rules[i].action.name(),
                               rules[i].dqpn,
                               rules[i].psn,
                               rules[i].dir.name()
                               ));
        end
        if (rules.size() != 0)
            omr_log::info("LINK", $sformatf(
                          "%s: %0d of %0d targeted rules fired", name, n_fired, rules.size()));
        super.report();
    endfunction
endclass
