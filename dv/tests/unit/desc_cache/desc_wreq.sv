// desc_wreq: one WQE request of the descriptor cache unit test (the segmenter's view): the
// QP's send queue, the SQ index asked for, the producer index sent with it, the tag, and what
// the response was (hit, err, beats, all beats checked), with the cycles it was accepted, its
// first response beat was presented and it was answered, and its place in acceptance order.
class desc_wreq extends omr_transaction;
    desc_sq sq;
    bit [15:0] idx;
    bit [15:0] sq_pi;
    bit [7:0] tag;
    bit hit;
    bit err;
    int unsigned beats;
    bit done;
    longint unsigned acc_cycle;
    longint unsigned first_cycle;  // first cycle the response's first beat was valid
    longint unsigned done_cycle;
    longint unsigned acc_seq;  // acceptance order
    bit presented;
    bit passed;  // a hit of another cell, accepted later, was answered before this request

    function new(desc_sq sq, bit [15:0] idx);
        super.new();
        this.sq   = sq;
        this.idx  = idx;
        sq_pi     = sq.sq_pi;
        hit       = 1'b0;
        err       = 1'b0;
        beats     = 0;
        done      = 1'b0;
        presented = 1'b0;
        passed    = 1'b0;
    endfunction

    virtual function string convert2string();
        return $sformatf("request #%0d QP %0d idx %0d sq_pi %0d tag 0x%02h", id, sq.qpn, idx, sq_pi,
                         tag);
    endfunction
endclass
