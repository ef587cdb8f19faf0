// omr_frame_builder: builds one request or ACK frame of the protocol as the Transport document
// lays it out ("Frame layout", "Transport header", "CRC-32 trailer"), for tests that send frames
// of their own choosing into a DUT's RX: Ethernet II with an optional 802.1Q tag, IPv4 (IHL 5,
// header checksum computed), UDP (checksum computed over the pseudo header, or 0 when
// udp_csum_zero), the 32-byte transport header, the payload and the CRC-32 trailer (the IEEE
// 802.3 CRC of transport header and payload, least significant byte first), written here from
// the specification's definitions, not from the design. Fields left at their defaults give the
// values the specification states for frames a block sends (TTL 64, DF, identification 0).
class omr_frame_builder;
    bit           [47:0] dmac;
    bit           [47:0] smac;
    bit                  vlan_en;
    bit           [15:0] vlan_tci;
    bit           [ 7:0] tos;
    bit           [15:0] ip_id;
    bit           [15:0] ip_frag;
    bit           [ 7:0] ttl;
    bit           [31:0] sip;
    bit           [31:0] dip;
    bit           [15:0] sport;
    bit           [15:0] dport;
    bit                  udp_csum_zero;
    bit           [ 7:0] opcode;
    bit           [23:0] psn;
    bit           [ 7:0] flags;
    bit           [23:0] dqpn;
    bit           [ 7:0] synd;
    bit           [23:0] msn;
    bit           [63:0] raddr;
    bit           [31:0] key;
    bit           [31:0] msg_len;
    bit           [31:0] imm;
    byte unsigned        payload       [$];

    function new();
        dmac          = '0;
        smac          = '0;
        vlan_en       = 1'b0;
        vlan_tci      = '0;
        tos           = '0;
        ip_id         = '0;
        ip_frag       = 16'h4000;
        ttl           = 8'd64;
        sip           = '0;
        dip           = '0;
        sport         = 16'hC001;
        dport         = 16'h4D52;
        udp_csum_zero = 1'b0;
        opcode        = 8'h04;
        psn           = '0;
        flags         = 8'h80;
        dqpn          = '0;
        synd          = '0;
        msn           = '0;
        raddr         = '0;
        key           = '0;
        msg_len       = '0;
        imm           = '0;
        payload.delete();
    endfunction

    // CRC-32 of IEEE 802.3 (reflected polynomial 0xEDB88320, initial value and final XOR all ones)
    static function bit [31:0] crc32(const ref byte unsigned d[$], input int unsigned from,
                                     input int unsigned n);
        bit [31:0] c;
        c = 32'hFFFF_FFFF;
        for (int unsigned i = from; i < from + n; i++) begin
            c ^= 32'(d[i]);
            for (int b = 0; b < 8; b++) c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
        end
        return ~c;
    endfunction

    // One's-complement sum of 16-bit big-endian words of d[from +: n] (odd length padded)
    static function bit [31:0] ones_sum(const ref byte unsigned d[$], input int unsigned from,
                                        input int unsigned n, input bit [31:0] acc);
        for (int unsigned i = 0; i < n; i += 2) begin
            acc += {16'd0, d[from+i], (i + 1 < n) ? d[from+i+1] : 8'h00};
            acc = (acc & 32'hFFFF) + (acc >> 16);
        end
        return acc;
    endfunction

    static function bit [15:0] fold(bit [31:0] acc);
        while (acc >> 16 != 0) acc = (acc & 32'hFFFF) + (acc >> 16);
        return 16'(acc);
    endfunction

    protected static function void put(ref byte unsigned d[$], input bit [63:0] v,
                                       input int unsigned nbytes);
        for (int i = int'(nbytes) - 1; i >= 0; i--) d.push_back(byte'(v >> (8 * i)));
    endfunction

    function omr_eth_frame build();
        omr_eth_frame        f;
        byte unsigned        d       [$];
        int unsigned         l2;
        int unsigned         ip_len;
        int unsigned         udp_len;
        bit           [31:0] crc;
        bit           [31:0] acc;
        bit           [15:0] cs;
        put(d, 64'(dmac), 6);
        put(d, 64'(smac), 6);
        if (vlan_en) begin
            put(d, 64'h8100, 2);
            put(d, 64'(vlan_tci), 2);
        end
        put(d, 64'h0800, 2);
        l2      = d.size();
        udp_len = 8 + 32 + payload.size() + 4;
        ip_len  = 20 + udp_len;
        put(d, 64'h45, 1);
        put(d, 64'(tos), 1);
        put(d, 64'(ip_len), 2);
        put(d, 64'(ip_id), 2);
        put(d, 64'(ip_frag), 2);
        put(d, 64'(ttl), 1);
        put(d, 64'd17, 1);
        put(d, 64'd0, 2);  // header checksum, below
        put(d, 64'(sip), 4);
        put(d, 64'(dip), 4);
        cs       = ~fold(ones_sum(d, l2, 20, 0));
        d[l2+10] = cs[15:8];
        d[l2+11] = cs[7:0];
        put(d, 64'(sport), 2);
        put(d, 64'(dport), 2);
        put(d, 64'(udp_len), 2);
        put(d, 64'd0, 2);  // UDP checksum, below
        put(d, 64'(opcode), 1);
        put(d, 64'(psn), 3);
        put(d, 64'(flags), 1);
        put(d, 64'(dqpn), 3);
        put(d, 64'(synd), 1);
        put(d, 64'(msn), 3);
        put(d, raddr, 8);
        put(d, 64'(key), 4);
        put(d, 64'(msg_len), 4);
        put(d, 64'(imm), 4);
        foreach (payload[i]) d.push_back(payload[i]);
        crc = crc32(d, l2 + 28, 32 + payload.size());
        for (int i = 0; i < 4; i++) d.push_back(byte'(crc >> (8 * i)));
        if (!udp_csum_zero) begin
            // pseudo header: source and destination address, zero, protocol, UDP length
            acc = ones_sum(d, l2 + 12, 8, 0);
            acc += 32'd17 + 32'(udp_len);
            acc = ones_sum(d, l2 + 20, udp_len, acc);
            cs  = ~fold(acc);
            if (cs == 16'h0000) cs = 16'hFFFF;
            d[l2+26] = cs[15:8];
            d[l2+27] = cs[7:0];
        end
        f      = new();
        f.data = d;
        return f;
    endfunction
endclass
