// ack_out: the outcome of one job of the ACK handling as its specification defines it (job
// processing, decision, send CQEs, flush walk): whether it writes, words 9 and 15, the timer
// link command (the timer fields of word 15 and the result of a timer check), the wake and the
// QP error it sends, and the send CQEs of the WQEs it released or
// flushed, in order. una_alt: a second allowed una_psn (an AXI error on the re-read, where the
// document leaves it open).
class ack_out;
    typedef struct {
        bit [15:0] cqn;
        bit [63:0] wr_id;
        bit [31:0] byte_len;
        bit [7:0]  op;
        bit [7:0]  status;
        bit [15:0] wqe_idx;
    } cqe_t;

    bit drop;  // QP not in ready-to-send: nothing written
    int unsigned n_rsp;  // responses in the job (drop pulses)
    bit write;
    bit [63:0] w9;
    bit [63:0] w15;
    bit [63:0] w15_dc;  // bits of word 15 the specification leaves open on this path
    bit una_alt_ok;
    bit [23:0] una_alt;
    bit tmr_v;
    bit [1:0] tmr_op;
    bit [4:0] tmr_code;  // link command: exponent k
    bit rnr_wait;  // the job starts an RNR wait (its link's k from one of its RNR NAKs)
    bit wake_v;
    bit wake_kick;
    bit err_v;
    bit [7:0] err_status;
    bit replay;
    bit msn_bad;
    int unsigned n_rel;
    cqe_t cqes[$];
    string why;

    function new();
        drop       = 1'b0;
        n_rsp      = 0;
        write      = 1'b0;
        w9         = '0;
        w15        = '0;
        w15_dc     = '0;
        una_alt_ok = 1'b0;
        una_alt    = '0;
        tmr_v      = 1'b0;
        tmr_op     = '0;
        tmr_code   = '0;
        rnr_wait   = 1'b0;
        wake_v     = 1'b0;
        wake_kick  = 1'b0;
        err_v      = 1'b0;
        err_status = '0;
        replay     = 1'b0;
        msn_bad    = 1'b0;
        n_rel      = 0;
        why        = "";
    endfunction

    function bit fits(bit [63:0] o9, bit [63:0] o15);
        if (!write) return 1'b0;
        if ((o15 & ~w15_dc) != (w15 & ~w15_dc)) return 1'b0;
        if (o9 == w9) return 1'b1;
        return una_alt_ok && o9 == {w9[63:24], una_alt};
    endfunction

    function string str();
        return $sformatf(
            "%s w9 %016h w15 %016h tmr %0d/%0d/%0d wake %0d/%0d err %0d/%0d cqes %0d (%s)",
            write ? "write" : (drop ? "drop" : "no write"),
            w9,
            w15,
            tmr_v,
            tmr_op,
            tmr_code,
            wake_v,
            wake_kick,
            err_v,
            err_status,
            cqes.size(),
            why
        );
    endfunction
endclass
