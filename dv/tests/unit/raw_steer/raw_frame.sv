// raw_frame: one random frame of a chosen class for the raw steering test: the bytes of the
// frame from the destination MAC address on (Ethernet II, optional 802.1Q tag, IPv4 with or
// without options, UDP or TCP header, or another payload), with the fields kept beside them so
// the test can report what it sent. The expected steering is computed by raw_model from the
// bytes, not from these fields.
typedef enum int {
    RAW_CLS_TRANSPORT,   // IPv4, UDP to the transport's port: not a raw frame
    RAW_CLS_UDP,         // IPv4, UDP to another port
    RAW_CLS_TCP,         // IPv4, TCP
    RAW_CLS_IPV4_OTHER,  // IPv4, another protocol (ICMP, GRE, ...)
    RAW_CLS_NON_IP,      // another EtherType (ARP, IPv6, LLDP, random)
    RAW_CLS_NUM
} raw_class_e;

class raw_frame;
    raw_class_e cls;
    bit vlan;
    bit [15:0] ethertype;
    int ihl;  // IPv4 header length in 32-bit words (5..15)
    bit [7:0] proto;
    byte unsigned src_ip[4];
    byte unsigned dst_ip[4];
    int src_port;
    int dst_port;
    bit [15:0] frag;  // IPv4 flags and fragment offset field
    byte unsigned data[$];
    int unsigned id;  // position in the test's stream, from 0
    // The record presented to the unit
    string kind;  // stimulus kind (record())
    int unsigned len;  // s_hdr_len
    bit err;  // s_hdr_err
    byte unsigned hdr[82];  // s_hdr_data bytes; bytes at or past len random
    bit [31:0] pub_hash;  // published RSS hash of a frame built from a verification vector

    function string describe();
        return $sformatf(
            {
                "frame %0d %s/%s len %0d err %0d vlan %0d type %04h ihl %0d proto %0d ",
                "%0d.%0d.%0d.%0d:%0d > %0d.%0d.%0d.%0d:%0d frag %04h bytes %0d"
            },
            id,
            kind,
            cls.name(),
            len,
            err,
            vlan,
            ethertype,
            ihl,
            proto,
            src_ip[0],
            src_ip[1],
            src_ip[2],
            src_ip[3],
            src_port,
            dst_ip[0],
            dst_ip[1],
            dst_ip[2],
            dst_ip[3],
            dst_port,
            frag,
            data.size()
        );
    endfunction

    local function void push16(int v);
        data.push_back(8'(v >> 8));
        data.push_back(8'(v));
    endfunction

    // Build a random frame of class c. udp_port is the transport's UDP port (a UDP frame of
    // another class never uses it); vlan_pct and opt_pct give the share of tagged frames and of
    // IPv4 headers with options; frag_pct the share of IPv4 fragments (flags and offset set).
    function void build(omr_rng rng, raw_class_e c, int udp_port, int vlan_pct, int opt_pct,
                        int frag_pct, int min_len = 60);
        int payload;
        cls  = c;
        vlan = rng.percent(vlan_pct);
        data.delete();
        for (int i = 0; i < 12; i++) data.push_back(rng.next8());  // destination, source MAC
        if (vlan) begin
            push16(16'h8100);
            push16(int'(rng.next32() & 32'hffff));
        end
        ihl      = 5;
        proto    = 8'd0;
        src_port = 0;
        dst_port = 0;
        frag     = 16'h4000;  // don't fragment
        foreach (src_ip[i]) src_ip[i] = rng.next8();
        foreach (dst_ip[i]) dst_ip[i] = rng.next8();
        if (c == RAW_CLS_NON_IP) begin
            case (rng.range(
                0, 4
            ))
                0: ethertype = 16'h0806;  // ARP
                1: ethertype = 16'h86dd;  // IPv6
                2: ethertype = 16'h88cc;  // LLDP
                3: ethertype = 16'h8100;  // a second 802.1Q tag (QinQ) or a tag after none
                default: begin
                    ethertype = 16'(rng.next32());
                    if (ethertype == 16'h0800) ethertype = 16'h0801;
                end
            endcase
            push16(ethertype);
            payload = rng.range(46, 200);
            for (int i = 0; i < payload; i++) data.push_back(rng.next8());
        end else begin
            int l4_len;
            int ip_start;
            ethertype = 16'h0800;
            push16(ethertype);
            if (rng.percent(opt_pct)) ihl = rng.range(6, 15);
            case (c)
                RAW_CLS_TRANSPORT, RAW_CLS_UDP: proto = 8'd17;
                RAW_CLS_TCP: proto = 8'd6;
                default: begin
                    case (rng.range(
                        0, 3
                    ))
                        0: proto = 8'd1;  // ICMP
                        1: proto = 8'd47;  // GRE
                        2: proto = 8'd50;  // ESP
                        default: begin
                            proto = rng.next8();
                            if (proto == 8'd6 || proto == 8'd17) proto = 8'd132;  // SCTP
                        end
                    endcase
                end
            endcase
            src_port = int'(rng.next32() & 32'hffff);
            dst_port = int'(rng.next32() & 32'hffff);
            if (c == RAW_CLS_TRANSPORT) dst_port = udp_port;
            else if (c == RAW_CLS_UDP && dst_port == udp_port) dst_port = (udp_port + 1) & 16'hffff;
            if (rng.percent(frag_pct)) begin
                // a first (MF, offset 0), middle (MF, offset) or last (offset) fragment; the
                // reserved and DF bits random
                case (rng.range(
                    0, 2
                ))
                    0: frag = 16'h2000;
                    1: frag = 16'h2000 | 16'(rng.range(1, 8191));
                    default: frag = 16'(rng.range(1, 8191));
                endcase
                frag |= 16'(rng.range(0, 3) << 14);
            end else if (rng.percent(50)) begin
                frag = 16'h0000;
            end
            l4_len   = (proto == 8'd6) ? 20 : 8;
            payload  = rng.range(0, 120);
            ip_start = data.size();
            data.push_back(8'(8'h40 | ihl));
            data.push_back(8'h00);
            push16(ihl * 4 + l4_len + payload);
            push16(int'(rng.next32() & 32'hffff));  // identification
            push16(int'(frag));
            data.push_back(8'd64);  // TTL
            data.push_back(proto);
            push16(0);  // checksum, filled below
            foreach (src_ip[i]) data.push_back(src_ip[i]);
            foreach (dst_ip[i]) data.push_back(dst_ip[i]);
            for (int i = 20; i < ihl * 4; i++) data.push_back(rng.next8());  // options
            begin
                int sum = 0;
                for (int i = 0; i < ihl * 4; i += 2)
                sum += (int'(data[ip_start+i]) << 8) | int'(data[ip_start+i+1]);
                while (sum >> 16 != 0) sum = (sum & 16'hffff) + (sum >> 16);
                data[ip_start+10] = 8'(~sum >> 8);
                data[ip_start+11] = 8'(~sum);
            end
            push16(src_port);
            push16(dst_port);
            if (proto == 8'd6) begin
                for (int i = 4; i < 20; i++) data.push_back(rng.next8());
                data[data.size()-8] = 8'h50;  // data offset 5
            end else if (proto == 8'd17) begin
                push16(8 + payload);
                push16(0);  // no checksum
            end else begin
                for (int i = 4; i < l4_len; i++) data.push_back(rng.next8());
            end
            for (int i = 0; i < payload; i++) data.push_back(rng.next8());
        end
        while (data.size() < min_len) data.push_back(8'h00);
    endfunction

    // A random record of a random stimulus kind (weights in pct, indexed by kind): the built
    // frame, then its record: the length as built (a longer frame now and then: only its first
    // 82 bytes are presented), cut short, flagged with a MAC error or too long. max_len is the
    // specification's too-long limit, 78 + MAX_MTU + 4.
    function void record(omr_rng rng, int udp_port, int unsigned max_len, int unsigned id,
                         int vlan_pct);
        int unsigned pick = rng.range(0, 99);
        this.id = id;
        err     = 1'b0;
        if (pick < 10) begin
            kind = "transport";
            build(rng, RAW_CLS_TRANSPORT, udp_port, vlan_pct, 15, 10);
        end else if (pick < 24) begin
            kind = "udp";
            build(rng, RAW_CLS_UDP, udp_port, vlan_pct, 15, 0);
        end else if (pick < 38) begin
            kind = "tcp";
            build(rng, RAW_CLS_TCP, udp_port, vlan_pct, 15, 0);
        end else if (pick < 48) begin
            kind = "ipv4_other";
            build(rng, RAW_CLS_IPV4_OTHER, udp_port, vlan_pct, 15, 20);
        end else if (pick < 56) begin
            kind = "fragment";
            build(rng, rng.percent(50) ? RAW_CLS_UDP : RAW_CLS_TCP, udp_port, vlan_pct, 15, 100);
        end else if (pick < 60) begin
            kind = "fragment_transport";
            build(rng, RAW_CLS_TRANSPORT, udp_port, vlan_pct, 15, 100);
        end else if (pick < 70) begin
            kind = "non_ip";
            build(rng, RAW_CLS_NON_IP, udp_port, vlan_pct, 0, 0);
        end else if (pick < 76) begin
            int o;
            kind = "bad_ipv4";
            build(rng, rng.percent(50) ? RAW_CLS_UDP : RAW_CLS_TCP, udp_port, vlan_pct, 15, 0);
            o = vlan ? 4 : 0;
            if (rng.percent(50)) data[14+o][7:4] = 4'(rng.percent(50) ? 6 : rng.range(0, 15));
            else data[14+o][3:0] = 4'(rng.range(0, 4));
        end else if (pick < 88) begin
            kind = "cut";
            build(rng, raw_class_e'(rng.range(0, RAW_CLS_NUM - 1)), udp_port, vlan_pct, 30, 5, 0);
        end else if (pick < 94) begin
            kind = "mac_err";
            build(rng, raw_class_e'(rng.range(0, RAW_CLS_NUM - 1)), udp_port, vlan_pct, 15, 5);
            err = 1'b1;
        end else begin
            kind = "too_long";
            build(rng, raw_class_e'(rng.range(0, RAW_CLS_NUM - 1)), udp_port, vlan_pct, 15, 5);
        end
        len = data.size();
        case (kind)
            "cut": len = rng.range(0, data.size());
            "too_long": len = rng.percent(30) ? max_len + 1 : rng.range(max_len + 1, 65535);
            default: begin
                // a frame longer than its headers: up to the limit, now and then exactly it
                if (rng.percent(20)) len = rng.percent(20) ? max_len : rng.range(len, max_len);
            end
        endcase
        if (rng.percent(3)) err = 1'b1;
        foreach (hdr[k]) hdr[k] = (k < len && k < data.size()) ? data[k] : rng.next8();
    endfunction

    // Overwrite the addresses and ports of a built IPv4 frame (the ports only where the layer-4
    // header starts), and present it as built: length as built, no error
    function void set_tuple(byte unsigned src[4], byte unsigned dst[4], int sport, int dport,
                            omr_rng rng);
        int o = vlan ? 4 : 0;
        int p = 14 + o + 4 * ihl;
        src_ip   = src;
        dst_ip   = dst;
        src_port = sport;
        dst_port = dport;
        for (int i = 0; i < 4; i++) data[26+o+i] = src[i];
        for (int i = 0; i < 4; i++) data[30+o+i] = dst[i];
        data[p]   = 8'(sport >> 8);
        data[p+1] = 8'(sport);
        data[p+2] = 8'(dport >> 8);
        data[p+3] = 8'(dport);
        kind      = "vector";
        err       = 1'b0;
        len       = data.size();
        foreach (hdr[k]) hdr[k] = (k < len) ? data[k] : rng.next8();
    endfunction
endclass
