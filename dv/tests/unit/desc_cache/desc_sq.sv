// desc_sq: one QP's send queue as firmware keeps it (Send WQE layout of the data structures
// document): a ring of 2^sq_log 64-byte segments at sq_base, the producer index sq_pi and the
// consumer index (the SQ index of the next WQE the segmenter asks for). post() writes a WQE of
// 1 to 5 segments when the ring has room, with nsge and nseg consistent; every segment carries
// its QPN and SQ index in a signature field and random filler elsewhere, so a segment handed
// for the wrong QP or index never compares equal. expected() keeps each posted segment by SQ
// index (the ring slot may since have been reused) for checking hits.
class desc_sq extends omr_component;
    int unsigned qpn;
    longint unsigned sq_base;
    int unsigned sq_log;
    bit [15:0] sq_pi;
    bit [15:0] ci;  // next WQE to request
    bit [511:0] ring[];  // what memory holds now, by ring slot
    protected bit [511:0] by_idx[int unsigned];  // what was posted, by SQ index
    protected int unsigned nseg_at[int unsigned];  // segments of the WQE starting at an index
    int unsigned n_posted;
    int unsigned n_done;  // WQEs consumed (handed whole)
    longint unsigned last_progress;

    function new(string name, int unsigned qpn, longint unsigned sq_base, int unsigned sq_log);
        super.new(name);
        this.qpn     = qpn;
        this.sq_base = sq_base;
        this.sq_log  = sq_log;
        ring         = new[1 << sq_log];
        foreach (ring[i]) ring[i] = {16{rng.next32()}};
        // Most queues start at small indices, as new QPs do, so that QPs sharing a cell use the
        // same SQ indices (a stale refill of one QP then lines up with another's window); some
        // start just below the 16-bit index wrap
        sq_pi         = rng.percent(70) ? 16'(rng.range(0, 16)) : 16'(65536 - rng.range(1, 24));
        ci            = sq_pi;
        n_posted      = 0;
        n_done        = 0;
        last_progress = 0;
    endfunction

    function int unsigned ring_size();
        return 1 << sq_log;
    endfunction

    function int unsigned pending_segs();
        return int'(16'(sq_pi - ci));
    endfunction

    // Segments for a WQE of nsge SGEs (data structures document, control segment)
    static function int unsigned nseg_of(int unsigned nsge);
        return (nsge <= 2) ? 1 : 1 + (nsge - 2 + 3) / 4;
    endfunction

    // Post a WQE of nsge SGEs if it fits; nseg_field overrides the nseg byte (0: consistent)
    // to build a WQE whose nseg field is out of range (it then occupies one segment).
    function bit post(int unsigned nsge, int unsigned nseg_field = 0);
        int unsigned         n;
        int unsigned         slot;
        bit          [511:0] s;
        n = (nseg_field != 0) ? 1 : nseg_of(nsge);
        if (pending_segs() + n > ring_size()) return 1'b0;
        for (int unsigned k = 0; k < n; k++) begin
            bit [15:0] idx;
            idx = 16'(sq_pi + 16'(k));
            s   = {16{rng.next32()}};
            if (k == 0) begin
                s[7:0]     = 8'h00;  // WRITE
                s[15:8]    = 8'(rng.range(0, 7));
                s[23:16]   = 8'(nsge);
                s[31:24]   = 8'((nseg_field != 0) ? nseg_field : n);
                s[255:224] = {16'(qpn), idx};
            end else begin
                s[511:480] = {16'(qpn), idx};
            end
            slot              = int'(idx) & (ring_size() - 1);
            ring[slot]        = s;
            by_idx[int'(idx)] = s;
        end
        nseg_at[int'(sq_pi)] = n;
        sq_pi                = 16'(sq_pi + 16'(n));
        n_posted++;
        return 1'b1;
    endfunction

    // Move an empty queue's indices to idx (as if the QP were created again there)
    function void restart_at(bit [15:0] idx);
        ci    = idx;
        sq_pi = idx;
    endfunction

    function bit [511:0] expected(bit [15:0] idx);
        if (!by_idx.exists(int'(idx))) return '0;
        return by_idx[int'(idx)];
    endfunction

    // Segments the WQE at the consumer index occupies, and what its nseg byte says
    function int unsigned cur_nseg();
        return nseg_at.exists(int'(ci)) ? nseg_at[int'(ci)] : 1;
    endfunction

    // The consumer moves past the WQE at ci
    function void consume(longint unsigned cycle);
        bit [15:0] old;
        if (cur_nseg() > pending_segs()) begin
            omr_log::error("DESC_TB_CONSUME", $sformatf(
                           "QP %0d: WQE at %0d consumed past the producer index %0d", qpn, ci, sq_pi
                           ));
        end
        old = ci;
        ci  = 16'(ci + 16'(cur_nseg()));
        nseg_at.delete(int'(old));
        n_done++;
        last_progress = cycle;
    endfunction

    // Ring slot of an address inside the ring, or -1
    function int slot_of(longint unsigned addr);
        if (addr < sq_base || addr >= sq_base + 64 * longint'(ring_size())) return -1;
        return int'((addr - sq_base) >> 6);
    endfunction
endclass
