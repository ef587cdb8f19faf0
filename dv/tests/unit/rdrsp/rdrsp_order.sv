// rdrsp_order: drives the Read ordering counts of omr_rdrsp as the responder's placement and
// the DMA engine produce them (Read responder document, "Read ordering"): the actions taken
// (act_in_cnt), those whose requests are all queued (act_done_cnt, act_lat_min to act_lat_max
// cycles after they are taken, in order), the scatter write requests queued with each done
// action (req_cnt, 0 to 3 per action, changed in the same cycle as the done count, a
// consistent pair), and the write responses (done_seq, one per cycle at most, each
// wr_lat_min to wr_lat_max cycles after its request, in request order). With act_pct 0 the
// counts stand still, every one reached. The 16-bit counts start near their wrap.
// The checks: a packet of a waiting entry with wait count W may be handed out only when
// act_done_cnt has reached W and done_seq has reached the request count of the cycle
// act_done_cnt first reached W (the counts driven in earlier cycles). reached() tells it.
class rdrsp_order extends omr_component;
    virtual tb_rdrsp_if vif;
    int unsigned act_pct;  // chance per cycle of a new action (0: counts stand still)
    int unsigned act_lat_min;
    int unsigned act_lat_max;
    int unsigned wr_lat_min;
    int unsigned wr_lat_max;
    longint unsigned act_in;
    longint unsigned act_done;
    bit [15:0] req_cnt;
    bit [15:0] done_seq;
    longint unsigned cycle;
    // request count at the cycle the done count first reached each value
    bit [15:0] req_at[longint unsigned];
    protected longint unsigned act_due[$];
    protected longint unsigned wr_due[$];
    int unsigned n_act;
    int unsigned n_wr;
    int unsigned max_gap;  // largest req_cnt - done_seq seen

    function new(string name, virtual tb_rdrsp_if vif);
        super.new(name);
        this.vif         = vif;
        act_pct          = 0;
        act_lat_min      = 1;
        act_lat_max      = 8;
        wr_lat_min       = 20;
        wr_lat_max       = 120;
        act_in           = 64'd1000;
        act_done         = 64'd1000;
        req_cnt          = 16'hffc0 + 16'(rng.range(0, 40));
        done_seq         = req_cnt;
        req_at[act_done] = req_cnt;
        cycle            = 0;
        n_act            = 0;
        n_wr             = 0;
        max_gap          = 0;
    endfunction

    // Initial drive (before reset ends)
    function void drive();
        vif.act_in_cnt       = act_in[39:0];
        vif.act_done_cnt     = act_done[39:0];
        vif.scatter_req_cnt  = req_cnt;
        vif.scatter_done_seq = done_seq;
    endfunction

    function bit idle();
        return act_done == act_in && done_seq == req_cnt;
    endfunction

    // One cycle, called at the falling edge by the environment
    function void step(longint unsigned now);
        cycle = now;
        if (act_pct != 0 && rng.percent(act_pct)) begin
            act_in++;
            n_act++;
            act_due.push_back(now + rng.range(act_lat_min, act_lat_max));
        end
        if (act_due.size() != 0 && act_due[0] <= now) begin
            int unsigned nreq;
            void'(act_due.pop_front());
            act_done++;
            nreq = rng.range(0, 3);
            for (int unsigned r = 0; r < nreq; r++) begin
                longint unsigned due;
                due = now + rng.range(wr_lat_min, wr_lat_max);
                if (wr_due.size() != 0 && due < wr_due[$]) due = wr_due[$];
                wr_due.push_back(due);
            end
            req_cnt += 16'(nreq);
            n_wr += nreq;
            req_at[act_done] = req_cnt;
        end
        if (wr_due.size() != 0 && wr_due[0] <= now) begin
            void'(wr_due.pop_front());
            done_seq++;
        end
        if (int'(16'(req_cnt - done_seq)) > max_gap) max_gap = int'(16'(req_cnt - done_seq));
        drive();
    endfunction

    // One action taken now whose requests are queued lat cycles later
    function void hold_action(int unsigned lat);
        longint unsigned due;
        due = cycle + lat;
        if (act_due.size() != 0 && due < act_due[$]) due = act_due[$];
        act_in++;
        n_act++;
        act_due.push_back(due);
        drive();
    endfunction

    // The writes before a Read with wait count w have their responses (counts already driven)
    function bit reached(longint unsigned w);
        bit [15:0] gap;
        if (act_done < w) return 1'b0;
        if (!req_at.exists(w)) return 1'b1;  // reached before the first recorded value
        gap = done_seq - req_at[w];
        return gap[15] == 1'b0;
    endfunction
endclass
