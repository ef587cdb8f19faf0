// rdrsp_pkt: one read-response packet as the TX frame builder takes it: the command on rdrsp and,
// for a packet with payload, its slice on rdrsp_slice (has_slice), with the cycles of both
// handshakes (done: the later one). expect_of() builds the packet that response i of a recorded
// Read must be (Transport document, RDMA Read: opcode, PSN p + i, remote address the byte offset
// i x MTU, length L, MSN as recorded, key, immediate and flags 0, payload min(MTU, L - i x MTU),
// one slice at the start address + i x MTU with last set; the destination bundle as recorded).
class rdrsp_pkt extends omr_transaction;
    int unsigned            qpn;
    bit              [ 7:0] opcode;
    bit              [23:0] psn;
    bit                     ack_req;
    bit                     solicited;
    bit              [23:0] msn;
    bit              [63:0] raddr;
    bit              [31:0] rkey;
    bit              [31:0] msg_len;
    bit              [31:0] imm;
    bit              [12:0] payload_len;
    bit              [ 4:0] nslices;
    bit              [47:0] dmac;
    bit              [31:0] dip;
    bit                     vlan_en;
    bit              [15:0] vlan_tci;
    bit              [23:0] rqpn;
    bit              [15:0] sport;
    bit              [ 5:0] dscp;
    bit                     has_slice;
    bit              [47:0] slice_addr;
    bit              [12:0] slice_len;
    bit                     slice_last;
    longint unsigned        cmd_cycle;
    longint unsigned        done;

    function new();
        super.new();
    endfunction

    static function rdrsp_pkt expect_of(rdrsp_read r, int unsigned i);
        rdrsp_pkt p;
        p             = new();
        p.qpn         = r.qpn;
        p.opcode      = r.opcode(i);
        p.psn         = r.psn + 24'(i);
        p.ack_req     = 1'b0;
        p.solicited   = 1'b0;
        p.msn         = r.msn;
        p.raddr       = 64'(longint'(i) * r.mtu_bytes());
        p.rkey        = '0;
        p.msg_len     = r.len;
        p.imm         = '0;
        p.payload_len = 13'(r.payload(i));
        p.nslices     = (r.payload(i) != 0) ? 5'd1 : 5'd0;
        p.dmac        = r.dmac;
        p.dip         = r.dip;
        p.vlan_en     = r.vlan_en;
        p.vlan_tci    = r.vlan_tci;
        p.rqpn        = r.rqpn;
        p.sport       = r.sport;
        p.dscp        = r.dscp;
        p.has_slice   = (r.payload(i) != 0);
        p.slice_addr  = r.addr + 48'(longint'(i) * r.mtu_bytes());
        p.slice_len   = 13'(r.payload(i));
        p.slice_last  = 1'b1;
        return p;
    endfunction

    virtual function bit compare(omr_transaction rhs, output string diff);
        rdrsp_pkt o;
        diff = "";
        if (!$cast(o, rhs)) begin
            diff = "not a packet";
            return 1'b0;
        end
        if (o.qpn != qpn) diff = {diff, " qpn"};
        if (o.opcode != opcode) diff = {diff, " opcode"};
        if (o.psn != psn) diff = {diff, " psn"};
        if (o.ack_req != ack_req || o.solicited != solicited) diff = {diff, " flags"};
        if (o.msn != msn) diff = {diff, " msn"};
        if (o.raddr != raddr) diff = {diff, " raddr"};
        if (o.rkey != rkey) diff = {diff, " rkey"};
        if (o.msg_len != msg_len) diff = {diff, " msg_len"};
        if (o.imm != imm) diff = {diff, " imm"};
        if (o.payload_len != payload_len) diff = {diff, " payload_len"};
        if (o.nslices != nslices) diff = {diff, " nslices"};
        if (o.dmac != dmac || o.dip != dip || o.vlan_en != vlan_en || o.vlan_tci != vlan_tci ||
            o.rqpn != rqpn || o.sport != sport || o.dscp != dscp)
            diff = {diff, " destination"};
        if (o.has_slice != has_slice) diff = {diff, " slice presence"};
        else if (has_slice && (o.slice_addr != slice_addr || o.slice_len != slice_len ||
                               o.slice_last != slice_last))
            diff = {diff, " slice"};
        return diff == "";
    endfunction

    virtual function string convert2string();
        string s;
        s = $sformatf(
            "qpn %0d op 0x%02h psn 0x%06h msn 0x%06h raddr 0x%0h len %0d pay %0d ns %0d",
            qpn,
            opcode,
            psn,
            msn,
            raddr,
            msg_len,
            payload_len,
            nslices
        );
        if (has_slice)
            s = {s, $sformatf(" slice 0x%012h/%0d/%0d", slice_addr, slice_len, slice_last)};
        return s;
    endfunction
endclass
