// omr_raw_parse: classification stages of the raw-queue RX steering (P1 and P2).
// P1 registers the fields of one frame header record: drop flag (MAC error or too long), 802.1Q
// tag, IPv4 validity (EtherType, version, IHL, length), protocol, fragment field, addresses and
// the ports at the IHL's offset (a 12-way select), with the length conditions decided against
// fixed bounds. P2 registers the class, the raw flag and the 96-bit hash input in the RSS order
// (zero for the classes that are not hashed). Class codes and rules: raw steering document.
// Latency: m_valid 2 cycles after s_valid; one record per cycle, no backpressure.
// cfg_udp_port is compared in P2 and must be stable while records are in flight.
`default_nettype none

`include "omr_raw_defs.vh"

module omr_raw_parse #(
    parameter integer MAX_MTU = 4096,  // largest transport payload; too long past 78 + it + 4
    parameter integer TAG_W   = 9      // frame handle width (1 to 16)
) (
    // Clock and reset
    input  wire                            clk,
    input  wire                            rst,
    // Configuration
    input  wire [                    15:0] cfg_udp_port,
    // Frame header record
    input  wire                            s_valid,
    input  wire [8*`OMR_RAW_HDR_BYTES-1:0] s_data,
    input  wire [                    15:0] s_len,
    input  wire                            s_err,
    input  wire [               TAG_W-1:0] s_tag,
    // Classified record
    output wire                            m_valid,
    output wire [               TAG_W-1:0] m_tag,
    output wire [    `OMR_RAW_CLASS_W-1:0] m_class,
    output wire                            m_raw,
    output wire [                    95:0] m_hash_in
);

    localparam integer MAX_FRAME = 78 + MAX_MTU + 4;
    // Length bounds as 16-bit constants (frame length L = s_len)
    localparam [15:0] LEN_MAX = MAX_FRAME[15:0];
    localparam [15:0] LEN_TYPE = 14;
    localparam [15:0] LEN_TYPE_VLAN = 18;
    localparam integer ETH_TYPE_OFF = 12;
    localparam integer IP_OFF = 14;
    localparam integer IP_FRAG_OFF = 6;
    localparam integer IP_PROTO_OFF = 9;
    localparam integer IP_SRC_OFF = 12;
    localparam integer IP_DST_OFF = 16;
    localparam integer IP_COPY_BYTES = 20;
    localparam integer TAG_BYTES = 4;
    localparam integer IHL_MIN = 5;
    localparam [3:0] IHL_MIN_4 = IHL_MIN[3:0];
    // Port word positions: layer-4 offset 34 + 4 x m, m = IHL - 5 + (tagged ? 1 : 0)
    localparam integer PORT_POS = 12;
    localparam integer L4_BASE = IP_OFF + 4 * IHL_MIN;
    // Length bounds L >= L4_BASE + 4 x j, j = 0 to PORT_POS
    localparam integer GE_N = PORT_POS + 1;

    localparam [15:0] ETHERTYPE_IPV4 = 16'h0800;
    localparam [15:0] ETHERTYPE_VLAN = 16'h8100;
    localparam [3:0] IP_VERSION_4 = 4'd4;
    localparam [7:0] PROTO_TCP = 8'd6;
    localparam [7:0] PROTO_UDP = 8'd17;

    // Parameter checks
    generate
        if (MAX_MTU < 256 || MAX_MTU > 4096) begin : g_bad_max_mtu
            omr_param_error_raw_steer_max_mtu u_error ();
        end
        if (TAG_W < 1 || TAG_W > 16) begin : g_bad_tag_w
            omr_param_error_raw_steer_tag_w u_error ();
        end
    endgenerate

    genvar gi;

    // ---------------------------------------------------------------------------------------------
    // P1: fields of the record
    // ---------------------------------------------------------------------------------------------
    wire [15:0] type_outer;
    wire [15:0] type_inner;
    wire        vlan_tagged;
    wire [15:0] ether_type;
    wire        long_enough_type;
    wire        drop;

    assign type_outer = {s_data[8*ETH_TYPE_OFF+:8], s_data[8*(ETH_TYPE_OFF+1)+:8]};
    assign type_inner = {
        s_data[8*(ETH_TYPE_OFF+TAG_BYTES)+:8], s_data[8*(ETH_TYPE_OFF+TAG_BYTES+1)+:8]
    };
    assign vlan_tagged = (s_len >= LEN_TYPE) && (type_outer == ETHERTYPE_VLAN);
    assign ether_type = vlan_tagged ? type_inner : type_outer;
    assign long_enough_type = vlan_tagged ? (s_len >= LEN_TYPE_VLAN) : (s_len >= LEN_TYPE);
    assign drop = s_err || (s_len > LEN_MAX);

    // The IPv4 header's first 20 bytes, after the tag when there is one
    wire [8*IP_COPY_BYTES-1:0] ip_hdr;

    assign ip_hdr = vlan_tagged ? s_data[8*(IP_OFF+TAG_BYTES)+:8*IP_COPY_BYTES]
                           : s_data[8*IP_OFF+:8*IP_COPY_BYTES];

    wire [ 3:0] ip_version;
    wire [ 3:0] ip_ihl;
    wire [ 7:0] ip_proto;
    wire [15:0] ip_frag;
    wire [31:0] ip_src;
    wire [31:0] ip_dst;

    assign ip_version = ip_hdr[7:4];
    assign ip_ihl = ip_hdr[3:0];
    assign ip_proto = ip_hdr[8*IP_PROTO_OFF+:8];
    assign ip_frag = {ip_hdr[8*IP_FRAG_OFF+:8], ip_hdr[8*(IP_FRAG_OFF+1)+:8]};
    assign ip_src = {
        ip_hdr[8*IP_SRC_OFF+:8],
        ip_hdr[8*(IP_SRC_OFF+1)+:8],
        ip_hdr[8*(IP_SRC_OFF+2)+:8],
        ip_hdr[8*(IP_SRC_OFF+3)+:8]
    };
    assign ip_dst = {
        ip_hdr[8*IP_DST_OFF+:8],
        ip_hdr[8*(IP_DST_OFF+1)+:8],
        ip_hdr[8*(IP_DST_OFF+2)+:8],
        ip_hdr[8*(IP_DST_OFF+3)+:8]
    };

    // Length bounds, all against constants: len_ge[j] = L >= 34 + 4j
    wire [GE_N-1:0] len_ge;

    generate
        for (gi = 0; gi < GE_N; gi = gi + 1) begin : g_len_ge
            localparam integer LEN_BOUND_I = L4_BASE + 4 * gi;
            localparam [15:0] LEN_BOUND = LEN_BOUND_I[15:0];

            assign len_ge[gi] = (s_len >= LEN_BOUND);
        end
    endgenerate

    // Port position m = IHL - 5 + vlan_tagged (meaningful when IHL >= 5; at most 11)
    wire       ihl_ok;
    wire [3:0] port_pos;

    assign ihl_ok   = (ip_ihl >= IHL_MIN_4);
    assign port_pos = ip_ihl - IHL_MIN_4 + {3'd0, vlan_tagged};

    // 12-way select of the port word and of its two length bounds (one-hot on port_pos)
    wire [32*PORT_POS-1:0] port_sel_terms;
    wire [   PORT_POS-1:0] hdr_fit_terms;
    wire [   PORT_POS-1:0] port_fit_terms;

    generate
        for (gi = 0; gi < PORT_POS; gi = gi + 1) begin : g_port
            localparam integer OFF = L4_BASE + 4 * gi;
            wire hit;

            assign hit = (port_pos == gi);
            assign port_sel_terms[32*gi+:32] = {32{hit}} & {
                s_data[8*OFF+:8], s_data[8*(OFF+1)+:8], s_data[8*(OFF+2)+:8], s_data[8*(OFF+3)+:8]
            };
            assign hdr_fit_terms[gi] = hit && len_ge[gi];
            assign port_fit_terms[gi] = hit && len_ge[gi+1];
        end
    endgenerate

    reg     [31:0] port_word;
    integer        k;

    always @(*) begin
        port_word = 32'd0;
        for (k = 0; k < PORT_POS; k = k + 1) begin
            port_word = port_word | port_sel_terms[32*k+:32];
        end
    end

    wire ipv4_next;
    wire ports_fit_next;

    // len_ge[vlan_tagged] (L >= 34 + o) is implied by the header-fit bound, as IHL >= 5
    assign ipv4_next = long_enough_type && (ether_type == ETHERTYPE_IPV4) &&
        (ip_version == IP_VERSION_4) && ihl_ok && (|hdr_fit_terms);
    assign ports_fit_next = |port_fit_terms;

    reg             p1_valid_reg;
    reg [TAG_W-1:0] p1_tag_reg;
    reg             p1_drop_reg;
    reg             p1_ipv4_reg;
    reg             p1_ports_fit_reg;
    reg [      7:0] p1_proto_reg;
    reg             p1_frag_zero_reg;
    reg             p1_mf_reg;
    reg [     31:0] p1_src_reg;
    reg [     31:0] p1_dst_reg;
    reg [     31:0] p1_ports_reg;

    always @(posedge clk) begin
        if (rst) begin
            p1_valid_reg <= 1'b0;
        end else begin
            p1_valid_reg <= s_valid;
        end
    end

    always @(posedge clk) begin
        if (s_valid) begin
            p1_tag_reg       <= s_tag;
            p1_drop_reg      <= drop;
            p1_ipv4_reg      <= ipv4_next;
            p1_ports_fit_reg <= ports_fit_next;
            p1_proto_reg     <= ip_proto;
            p1_frag_zero_reg <= (ip_frag[12:0] == 13'd0);
            p1_mf_reg        <= ip_frag[13];
            p1_src_reg       <= ip_src;
            p1_dst_reg       <= ip_dst;
            p1_ports_reg     <= port_word;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // P2: class, raw flag, hash input
    // ---------------------------------------------------------------------------------------------
    wire is_udp;
    wire is_tcp;
    wire transport;
    wire ports_present;

    assign is_udp = (p1_proto_reg == PROTO_UDP);
    assign is_tcp = (p1_proto_reg == PROTO_TCP);
    assign transport = is_udp && p1_frag_zero_reg && p1_ports_fit_reg &&
        (p1_ports_reg[15:0] == cfg_udp_port);
    assign ports_present = p1_frag_zero_reg && !p1_mf_reg && p1_ports_fit_reg;

    reg [`OMR_RAW_CLASS_W-1:0] class_next;

    always @(*) begin
        if (p1_drop_reg) begin
            class_next = `OMR_RAW_CLASS_DROP;
        end else if (!p1_ipv4_reg) begin
            class_next = `OMR_RAW_CLASS_L2;
        end else if (transport) begin
            class_next = `OMR_RAW_CLASS_TRANSPORT;
        end else if (ports_present && is_tcp) begin
            class_next = `OMR_RAW_CLASS_IPV4_TCP;
        end else if (ports_present && is_udp) begin
            class_next = `OMR_RAW_CLASS_IPV4_UDP;
        end else begin
            class_next = `OMR_RAW_CLASS_IPV4;
        end
    end

    wire        hashed;
    wire        with_ports;
    wire [95:0] hash_in_next;

    assign hashed = (class_next == `OMR_RAW_CLASS_IPV4) || with_ports;
    assign with_ports = (class_next == `OMR_RAW_CLASS_IPV4_TCP) ||
        (class_next == `OMR_RAW_CLASS_IPV4_UDP);
    assign hash_in_next = {
        {64{hashed}} & {p1_src_reg, p1_dst_reg}, {32{with_ports}} & p1_ports_reg
    };

    reg                        p2_valid_reg;
    reg [           TAG_W-1:0] p2_tag_reg;
    reg [`OMR_RAW_CLASS_W-1:0] p2_class_reg;
    reg                        p2_raw_reg;
    reg [                95:0] p2_hash_in_reg;

    always @(posedge clk) begin
        if (rst) begin
            p2_valid_reg <= 1'b0;
        end else begin
            p2_valid_reg <= p1_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (p1_valid_reg) begin
            p2_tag_reg     <= p1_tag_reg;
            p2_class_reg   <= class_next;
            p2_raw_reg     <= hashed || (class_next == `OMR_RAW_CLASS_L2);
            p2_hash_in_reg <= hash_in_next;
        end
    end

    assign m_valid   = p2_valid_reg;
    assign m_tag     = p2_tag_reg;
    assign m_class   = p2_class_reg;
    assign m_raw     = p2_raw_reg;
    assign m_hash_in = p2_hash_in_reg;

    // Header bytes the unit never reads: the MAC addresses, and the IPv4 header fields that
    // take no part (type of service, total length, identification, reserved and DF flags, TTL,
    // header checksum)
    wire unused_hdr_bits;

    assign unused_hdr_bits = ^{s_data[8*ETH_TYPE_OFF-1:0], ip_hdr[8*IP_FRAG_OFF-1:8],
                               ip_frag[15:14], ip_hdr[8*IP_PROTO_OFF-1:8*(IP_FRAG_OFF+2)],
                               ip_hdr[8*IP_SRC_OFF-1:8*(IP_PROTO_OFF+1)]};

endmodule

`default_nettype wire
