// desc_refill: one refill read of the descriptor cache as the DMA model saw it: the request,
// the QP and ring slot its address falls in, the segments it covers, the cycles it was
// accepted and delivered, the error flag of each segment and whether a request of another QP
// of the same cell was accepted after it and before its data (the reassignment race).
class desc_refill extends omr_transaction;
    longint unsigned addr;
    int unsigned len;
    bit [7:0] tag;
    int qpn;  // -1: address outside every send queue
    int slot;
    int unsigned nseg;
    longint unsigned acc_cycle;
    longint unsigned done_cycle;
    int unsigned beats_sent;
    bit seg_err[];
    bit raced;  // another QP of the cell had a refill accepted after this one, before its data
    bit started;  // first beat delivered
    bit forced;  // the test asked for an error on one of its segments

    function new();
        super.new();
        qpn        = -1;
        slot       = -1;
        beats_sent = 0;
        raced      = 1'b0;
        started    = 1'b0;
        forced     = 1'b0;
    endfunction

    virtual function string convert2string();
        return $sformatf(
            "refill #%0d QP %0d slot %0d addr=0x%012h len=%0d tag=0x%02h",
            id,
            qpn,
            slot,
            addr,
            len,
            tag
        );
    endfunction
endclass
