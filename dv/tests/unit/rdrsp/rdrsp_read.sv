// rdrsp_read: one item of the rdreq stream. A new Read (dup 0) carries every field: QPN, first
// PSN p, response count n (the driver computes it as the Transport document, RDMA Read,
// "Response count", states it: 1 for a zero length, else ceil(L / MTU)), start address, length
// L, MSN, MTU code and the destination bundle. A duplicate (dup 1) uses the QPN and its PSN q
// only. act is the placement's action count driven with the push (the Read's wait count);
// cycle the push cycle. The packet fields a response of the Read must carry are here too.
class rdrsp_read extends omr_transaction;
    bit                     dup;
    int unsigned            qpn;
    bit              [23:0] psn;
    bit              [47:0] addr;
    bit              [31:0] len;
    bit              [23:0] msn;
    bit              [ 2:0] mtu;
    bit              [47:0] dmac;
    bit              [31:0] dip;
    bit                     vlan_en;
    bit              [15:0] vlan_tci;
    bit              [23:0] rqpn;
    bit              [15:0] sport;
    bit              [ 5:0] dscp;
    longint unsigned        act;
    longint unsigned        cycle;
    int unsigned            seq;  // push order, for messages

    function new();
        super.new();
    endfunction

    function int unsigned mtu_bytes();
        return 128 << mtu;
    endfunction

    // Response count n (Transport, RDMA Read, "Response count")
    function int unsigned count();
        if (len == 0) return 1;
        return (len + mtu_bytes() - 1) / mtu_bytes();
    endfunction

    // Payload bytes of response packet i
    function int unsigned payload(int unsigned i);
        longint unsigned off;
        longint unsigned left;
        off  = longint'(i) * mtu_bytes();
        left = longint'(len) - off;
        return (left < mtu_bytes()) ? int'(left) : mtu_bytes();
    endfunction

    // Opcode of response packet i
    function bit [7:0] opcode(int unsigned i);
        if (count() == 1) return `OMR_OP_READ_RESP_ONLY;
        if (i == 0) return `OMR_OP_READ_RESP_FIRST;
        if (i == count() - 1) return `OMR_OP_READ_RESP_LAST;
        return `OMR_OP_READ_RESP_MIDDLE;
    endfunction

    // Packet index of PSN q in this Read: (q - p) mod 2^24 (in range when below count())
    function int unsigned index_of(bit [23:0] q);
        bit [23:0] k;
        k = q - psn;
        return int'(k);
    endfunction

    function bit holds(bit [23:0] q);
        return index_of(q) < count();
    endfunction

    virtual function string convert2string();
        if (dup) return $sformatf("#%0d dup qpn %0d psn 0x%06h act %0d", seq, qpn, psn, act);
        return $sformatf(
            "#%0d new qpn %0d psn 0x%06h n %0d len %0d addr 0x%012h msn 0x%06h mtu %0d act %0d",
            seq,
            qpn,
            psn,
            count(),
            len,
            addr,
            msn,
            mtu,
            act
        );
    endfunction
endclass
