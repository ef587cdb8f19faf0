// omr_wire_pkt: the fields of one frame of the protocol, decoded from an omr_eth_frame as laid
// out in the Transport document ("Frame layout", "Transport header"): Ethernet with an optional
// 802.1Q tag, IPv4, UDP, the 32-byte transport header, the payload position and the CRC-32
// trailer (least significant byte first). decode() returns 0 and sets err for a frame too short
// for its headers or with another EtherType; field values are not judged here.
class omr_wire_pkt;
    bit ok;
    string err;
    int unsigned frame_len;
    bit [47:0] dmac;
    bit [47:0] smac;
    bit vlan_en;
    bit [15:0] vlan_tci;
    bit [7:0] ip_vihl;
    bit [7:0] ip_tos;
    bit [15:0] ip_len;
    bit [15:0] ip_id;
    bit [15:0] ip_frag;
    bit [7:0] ip_ttl;
    bit [7:0] ip_proto;
    bit [31:0] sip;
    bit [31:0] dip;
    bit [15:0] sport;
    bit [15:0] dport;
    bit [15:0] udp_len;
    bit [7:0] opcode;
    bit [23:0] psn;
    bit [7:0] flags;
    bit [23:0] dqpn;
    bit [7:0] synd;
    bit [23:0] msn;
    bit [63:0] raddr;
    bit [31:0] key;
    bit [31:0] msg_len;
    bit [31:0] imm;
    int unsigned bth_off;
    int unsigned payload_off;
    int unsigned payload_len;
    bit [31:0] crc;

    function new();
        ok  = 1'b0;
        err = "";
    endfunction

    function bit ack_req();
        return flags[`OMR_BTH_FLAG_ACKREQ];
    endfunction

    function bit solicited();
        return flags[`OMR_BTH_FLAG_SOLICITED];
    endfunction

    function bit is_ack();
        return opcode == `OMR_OP_ACK;
    endfunction

    function bit is_read_resp();
        return opcode >= `OMR_OP_READ_RESP_FIRST && opcode <= `OMR_OP_READ_RESP_ONLY;
    endfunction

    function bit is_request();
        return opcode[7:3] == `OMR_OPC_WRITE || opcode[7:3] == `OMR_OPC_SEND ||
            opcode == `OMR_OP_READ_REQ;
    endfunction

    protected static function bit [63:0] be(const ref byte unsigned d[$], input int unsigned off,
                                            input int unsigned n);
        bit [63:0] v;
        v = '0;
        for (int unsigned i = 0; i < n; i++) v = (v << 8) | 64'(d[off+i]);
        return v;
    endfunction

    static function omr_wire_pkt decode(omr_eth_frame f);
        omr_wire_pkt p;
        int unsigned l2;
        int unsigned n;
        p           = new();
        n           = f.data.size();
        p.frame_len = n;
        if (n < `OMR_HDR_BYTES_NOVLAN + `OMR_CRC_BYTES) begin
            p.err = $sformatf("frame of %0d bytes is shorter than the headers", n);
            return p;
        end
        p.dmac = 48'(be(f.data, 0, 6));
        p.smac = 48'(be(f.data, 6, 6));
        l2     = `OMR_ETH_HDR_BYTES;
        if (16'(be(f.data, 12, 2)) == `OMR_ETHERTYPE_VLAN) begin
            p.vlan_en  = 1'b1;
            p.vlan_tci = 16'(be(f.data, 14, 2));
            l2         = `OMR_ETH_HDR_BYTES + `OMR_VLAN_TAG_BYTES;
        end else begin
            p.vlan_en  = 1'b0;
            p.vlan_tci = '0;
        end
        if (16'(be(f.data, l2 - 2, 2)) != `OMR_ETHERTYPE_IPV4) begin
            p.err = $sformatf("EtherType 0x%04h", 16'(be(f.data, l2 - 2, 2)));
            return p;
        end
        if (n < l2 + `OMR_IPV4_HDR_BYTES + `OMR_UDP_HDR_BYTES + `OMR_BTH_BYTES + `OMR_CRC_BYTES)
        begin
            p.err = $sformatf("tagged frame of %0d bytes is shorter than the headers", n);
            return p;
        end
        p.ip_vihl     = f.data[l2];
        p.ip_tos      = f.data[l2+1];
        p.ip_len      = 16'(be(f.data, l2 + 2, 2));
        p.ip_id       = 16'(be(f.data, l2 + 4, 2));
        p.ip_frag     = 16'(be(f.data, l2 + 6, 2));
        p.ip_ttl      = f.data[l2+8];
        p.ip_proto    = f.data[l2+9];
        p.sip         = 32'(be(f.data, l2 + 12, 4));
        p.dip         = 32'(be(f.data, l2 + 16, 4));
        p.sport       = 16'(be(f.data, l2 + 20, 2));
        p.dport       = 16'(be(f.data, l2 + 22, 2));
        p.udp_len     = 16'(be(f.data, l2 + 24, 2));
        p.bth_off     = l2 + `OMR_IPV4_HDR_BYTES + `OMR_UDP_HDR_BYTES;
        p.opcode      = f.data[p.bth_off+`OMR_BTH_OFF_OPCODE];
        p.psn         = 24'(be(f.data, p.bth_off + `OMR_BTH_OFF_PSN, 3));
        p.flags       = f.data[p.bth_off+`OMR_BTH_OFF_FLAGS];
        p.dqpn        = 24'(be(f.data, p.bth_off + `OMR_BTH_OFF_DQPN, 3));
        p.synd        = f.data[p.bth_off+`OMR_BTH_OFF_SYND];
        p.msn         = 24'(be(f.data, p.bth_off + `OMR_BTH_OFF_MSN, 3));
        p.raddr       = be(f.data, p.bth_off + `OMR_BTH_OFF_RADDR, 8);
        p.key         = 32'(be(f.data, p.bth_off + `OMR_BTH_OFF_KEY, 4));
        p.msg_len     = 32'(be(f.data, p.bth_off + `OMR_BTH_OFF_LEN, 4));
        p.imm         = 32'(be(f.data, p.bth_off + `OMR_BTH_OFF_IMM, 4));
        p.payload_off = p.bth_off + `OMR_BTH_BYTES;
        p.payload_len = n - p.payload_off - `OMR_CRC_BYTES;
        p.crc         = {f.data[n-1], f.data[n-2], f.data[n-3], f.data[n-4]};
        p.ok          = 1'b1;
        return p;
    endfunction

    function string convert2string();
        if (!ok) return {"undecodable frame: ", err};
        return $sformatf(
            "op=0x%02h psn=0x%06h fl=0x%02h dqpn=%0d synd=0x%02h msn=%0d raddr=0x%0h key=0x%0h len=%0d imm=0x%08h payload=%0d",
            opcode,
            psn,
            flags,
            dqpn,
            synd,
            msn,
            raddr,
            key,
            msg_len,
            imm,
            payload_len
        );
    endfunction
endclass
