// rdrsp_job: the reference model's entry being sent: entry index, the next packet expected
// (nx), the wait count and whether its packets wait for Read ordering, a restart request
// pending (rk; must: it has to happen, else it may; slack: packets of the pass allowed before
// it), and the end by a QP notice (ended; allow: 1 when the packet offered in the cycle the
// notice was served may still complete, at_psn its PSN).
class rdrsp_job;
    int unsigned            idx;
    int unsigned            nx;
    longint unsigned        act;
    bit                     waits;
    bit                     pend;
    int unsigned            rk;
    bit                     must;
    int                     slack;
    bit                     ended;
    bit                     decided;
    int unsigned            allow;
    bit              [23:0] at_psn;
    int unsigned            npk;

    function new(int unsigned idx, int unsigned start, longint unsigned act);
        this.idx = idx;
        this.nx  = start;
        this.act = act;
        waits    = 1'b1;
        pend     = 1'b0;
        rk       = 0;
        must     = 1'b0;
        slack    = 0;
        ended    = 1'b0;
        decided  = 1'b0;
        allow    = 0;
        at_psn   = '0;
        npk      = 0;
    endfunction
endclass
