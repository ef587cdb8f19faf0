// trc_model: reference model of the trace buffer, written from its specification (Trace buffer:
// Filter, Trigger, States, Write port and lost records, Record format), never from the RTL.
// step() takes, for one core_clk cycle, the source events and the register write of that cycle
// and advances the model to the state after the clock edge: input registers (one per source),
// the record ring, state, indices and counts.
class trc_model #(
    int DEPTH = 256
);
    localparam int NSRC = 7;
    localparam bit [NSRC-1:0] HAS_OPC = 7'b0011111;

    // Configuration (register values)
    bit [6:0] src_en;
    bit [15:0] pre, post;
    bit [23:0] qpn_match, qpn_mask, trig_qpn_match, trig_qpn_mask;
    bit [7:0] opc_match, opc_mask, trig_opc_match, trig_opc_mask;
    bit [6:0] trig_src;
    // State
    int unsigned state;  // 0 IDLE, 1 PRE, 2 POST, 3 DONE
    bit triggered, wrapped, force_pend;
    int unsigned wr_ptr, trig_idx, pre_left, post_left;
    bit [31:0] count, lost, ts;
    bit in_valid[NSRC];
    bit in_trig[NSRC];
    bit [127:0] in_rec[NSRC];
    bit [127:0] mem[int unsigned];
    int unsigned n_written, n_lost_total;

    function new();
        state = 0;
    endfunction

    function bit masked_eq(bit [23:0] a, bit [23:0] b, bit [23:0] m);
        return ((a ^ b) & m) == 0;
    endfunction

    // One cycle. ev_* are the sources' handshakes of this cycle; wr/addr/data/be the register
    // write of this cycle (the register port).
    function void step(bit [NSRC-1:0] ev_valid, bit [23:0] ev_qpn[NSRC], bit [7:0] ev_opc[NSRC],
                       bit [23:0] ev_psn[NSRC], bit [31:0] ev_info[NSRC], bit wr, bit [11:0] addr,
                       bit [31:0] data, bit [3:0] be);
        bit start, stop, force_w, cap, write, ends;
        int                  pick;
        bit                  n_valid[NSRC];
        bit                  n_trig [NSRC];
        bit          [127:0] n_rec  [NSRC];
        int unsigned         n_lost;
        start   = wr && addr == 12'h000 && data[0];
        stop    = wr && addr == 12'h000 && data[1] && !data[0];
        force_w = wr && addr == 12'h000 && data[2];
        cap     = (state == 1) || (state == 2);
        // The write port: the valid input register of the lowest source; none at start/stop
        pick    = -1;
        for (int s = NSRC - 1; s >= 0; s--) if (in_valid[s]) pick = s;
        write  = (pick >= 0) && !start && !stop;
        ends   = start || stop;
        n_lost = 0;
        // Input registers: load, keep or lose
        for (int s = 0; s < NSRC; s++) begin
            bit pass, taken;
            taken = write && (pick == s);
            pass = cap && ev_valid[s] && src_en[s] && masked_eq(ev_qpn[s], qpn_match, qpn_mask) &&
                (!HAS_OPC[s] ||
                 masked_eq({16'd0, ev_opc[s]}, {16'd0, opc_match}, {16'd0, opc_mask}));
            n_valid[s] = in_valid[s] && !taken;
            n_trig[s] = in_trig[s];
            n_rec[s] = in_rec[s];
            if (pass && n_valid[s]) n_lost++;
            else if (pass) begin
                n_valid[s] = 1;
                n_trig[s] = trig_src[s] && masked_eq(ev_qpn[s], trig_qpn_match, trig_qpn_mask) &&
                    (!HAS_OPC[s] || masked_eq({16'd0, ev_opc[s]}, {16'd0, trig_opc_match},
                                              {16'd0, trig_opc_mask}));
                n_rec[s] = {ev_info[s], ev_opc[s], ev_psn[s], 4'd0, 4'(s), ev_qpn[s], ts};
            end
        end
        // The record write and the state
        if (write) begin
            bit is_trig;
            mem[wr_ptr] = in_rec[pick];
            n_written++;
            if (count != 32'hFFFF_FFFF) count++;
            is_trig = (state == 1) && (force_pend || (pre_left == 0 && in_trig[pick]));
            if (pre_left != 0) pre_left--;
            if (is_trig) begin
                triggered  = 1;
                trig_idx   = wr_ptr;
                force_pend = 0;
                post_left  = post;
                if (post == 0) begin
                    state = 3;
                    ends  = 1;
                end else state = 2;
            end else if (state == 2) begin
                if (post_left == 1) begin
                    state = 3;
                    ends  = 1;
                end
                post_left--;
            end
            if (wr_ptr == DEPTH - 1) wrapped = 1;
            wr_ptr = (wr_ptr + 1) % DEPTH;
        end
        if (force_w && state == 1 && cap) force_pend = 1;
        if (state != 1) force_pend = 0;
        n_lost_total += n_lost;
        lost = (64'(lost) + n_lost > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : lost + n_lost;
        for (int s = 0; s < NSRC; s++) begin
            in_valid[s] = ends ? 0 : n_valid[s];
            in_trig[s]  = n_trig[s];
            in_rec[s]   = n_rec[s];
        end
        ts++;
        if (start) begin
            state      = 1;
            triggered  = 0;
            wrapped    = 0;
            force_pend = 0;
            wr_ptr     = 0;
            count      = 0;
            lost       = 0;
            ts         = 0;
            pre_left   = pre;
        end else if (stop) state = 0;
        // Configuration writes (byte strobes on storage fields)
        if (wr) begin
            bit [31:0] m;
            m = {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}};
            case (addr)
                12'h000: src_en = (src_en & ~m[14:8]) | (data[14:8] & m[14:8]);
                12'h018: pre = (pre & ~m[15:0]) | (data[15:0] & m[15:0]);
                12'h01C: post = (post & ~m[15:0]) | (data[15:0] & m[15:0]);
                12'h020: qpn_match = (qpn_match & ~m[23:0]) | (data[23:0] & m[23:0]);
                12'h024: qpn_mask = (qpn_mask & ~m[23:0]) | (data[23:0] & m[23:0]);
                12'h028: begin
                    opc_match = (opc_match & ~m[7:0]) | (data[7:0] & m[7:0]);
                    opc_mask  = (opc_mask & ~m[15:8]) | (data[15:8] & m[15:8]);
                end
                12'h02C: begin
                    trig_src       = (trig_src & ~m[6:0]) | (data[6:0] & m[6:0]);
                    trig_opc_match = (trig_opc_match & ~m[15:8]) | (data[15:8] & m[15:8]);
                    trig_opc_mask  = (trig_opc_mask & ~m[23:16]) | (data[23:16] & m[23:16]);
                end
                12'h030: trig_qpn_match = (trig_qpn_match & ~m[23:0]) | (data[23:0] & m[23:0]);
                12'h034: trig_qpn_mask = (trig_qpn_mask & ~m[23:0]) | (data[23:0] & m[23:0]);
                default: ;
            endcase
        end
    endfunction
endclass
