// omr_ref_pkt: one request packet as the reference model predicts it (Transport, "Transport
// header"; Architecture, "Work-queue model"): transport header fields, payload bytes and the
// frame's addressing (Ethernet, IPv4, UDP). msg links it to its message. A READ_REQ spans the
// PSNs of its response count (span); a Read response packet is predicted by the same class.
class omr_ref_pkt extends omr_transaction;
    bit [7:0] opcode;
    bit [23:0] psn;
    bit ack_req;
    bit solicited;
    bit [23:0] dqpn;
    bit [23:0] msn;
    bit [63:0] raddr;
    bit [31:0] rkey;
    bit [31:0] msg_len;
    bit [31:0] imm;
    byte unsigned payload[$];
    // Addressing
    bit [47:0] dmac;
    bit [47:0] smac;
    bit vlan_en;
    bit [15:0] vlan_tci;
    bit [31:0] sip;
    bit [31:0] dip;
    bit [5:0] dscp;
    bit [15:0] sport;
    bit [15:0] dport;
    int unsigned span;  // PSNs the packet occupies: 1, or a Read's response count
    // Position in the message
    int unsigned index;
    bit first;
    bit last;
    omr_ref_msg msg;

    function new();
        super.new();
        payload.delete();
        msg  = null;
        span = 1;
    endfunction

    // Every field of o (the payload too), for a variant of a predicted packet
    function void copy_from(omr_ref_pkt o);
        opcode    = o.opcode;
        psn       = o.psn;
        ack_req   = o.ack_req;
        solicited = o.solicited;
        dqpn      = o.dqpn;
        msn       = o.msn;
        raddr     = o.raddr;
        rkey      = o.rkey;
        msg_len   = o.msg_len;
        imm       = o.imm;
        payload   = o.payload;
        dmac      = o.dmac;
        smac      = o.smac;
        vlan_en   = o.vlan_en;
        vlan_tci  = o.vlan_tci;
        sip       = o.sip;
        dip       = o.dip;
        dscp      = o.dscp;
        sport     = o.sport;
        dport     = o.dport;
        span      = o.span;
        index     = o.index;
        first     = o.first;
        last      = o.last;
        msg       = o.msg;
    endfunction

    virtual function string convert2string();
        return $sformatf(
            "PKT op=0x%02h psn=0x%06h ack=%0b dqpn=%0d msn=%0d raddr=0x%0h len=%0d/%0d imm=0x%08h",
            opcode,
            psn,
            ack_req,
            dqpn,
            msn,
            raddr,
            payload.size(),
            msg_len,
            imm
        );
    endfunction
endclass
