// raw_toeplitz: the testbench's own Toeplitz hash, written from the Microsoft RSS definition
// ("RSS hashing functions", Microsoft RSS documentation): for each bit of the input byte stream,
// from the most significant bit of the first byte on, when the bit is 1 the result is XORed
// with the leftmost 32 bits of the key, and the key is shifted left by one bit. The key is the
// 40-byte (320-bit) secret key, key byte 0 leftmost.
// check_rss_vectors() hashes the published verification vectors ("Verifying the RSS hash
// calculation", same documentation: the verification key and its IPv4 table, with and without
// ports), typed in below, and reports each mismatch as an error. It is called before any
// expected value of the test is computed, so the test fails if the hash itself is wrong.
class raw_toeplitz;
    localparam int KEY_BYTES = 40;

    // Hash of a byte stream under a 40-byte key (key[0] leftmost)
    static function bit [31:0] hash(byte unsigned in[$], byte unsigned key[KEY_BYTES]);
        bit [KEY_BYTES*8-1:0] k;
        bit [           31:0] result;
        for (int i = 0; i < KEY_BYTES; i++) k[(KEY_BYTES-1-i)*8+:8] = key[i];
        result = '0;
        foreach (in[n]) begin
            for (int b = 7; b >= 0; b--) begin
                if (in[n][b]) result ^= k[KEY_BYTES*8-1-:32];
                k = k << 1;
            end
        end
        return result;
    endfunction

    // The verification key of the RSS documentation, byte 0 first
    static function void rss_key(output byte unsigned key[KEY_BYTES]);
        byte unsigned k[KEY_BYTES] = '{
            8'h6d,
            8'h5a,
            8'h56,
            8'hda,
            8'h25,
            8'h5b,
            8'h0e,
            8'hc2,
            8'h41,
            8'h67,
            8'h25,
            8'h3d,
            8'h43,
            8'ha3,
            8'h8f,
            8'hb0,
            8'hd0,
            8'hca,
            8'h2b,
            8'hcb,
            8'hae,
            8'h7b,
            8'h30,
            8'hb4,
            8'h77,
            8'hcb,
            8'h2d,
            8'ha3,
            8'h80,
            8'h30,
            8'hf2,
            8'h0c,
            8'h6a,
            8'h42,
            8'hb7,
            8'h3b,
            8'hbe,
            8'hac,
            8'h01,
            8'hfa
        };
        key = k;
    endfunction

    // Input of the IPv4 hash types: source address, destination address (IPv4 only) and then
    // source port, destination port (IPv4 with ports), each in network byte order
    static function void tuple_bytes(byte unsigned src[4], byte unsigned dst[4], int src_port,
                                     int dst_port, bit with_ports, ref byte unsigned q[$]);
        q.delete();
        for (int i = 0; i < 4; i++) q.push_back(src[i]);
        for (int i = 0; i < 4; i++) q.push_back(dst[i]);
        if (with_ports) begin
            q.push_back(8'(src_port >> 8));
            q.push_back(8'(src_port));
            q.push_back(8'(dst_port >> 8));
            q.push_back(8'(dst_port));
        end
    endfunction

    // Hash the published IPv4 vectors; returns the number of mismatches (each also an error)
    static function int check_rss_vectors(string id);
        // destination address and port, source address and port, hash of IPv4 only, hash of
        // IPv4 with TCP
        typedef struct {
            byte unsigned dst[4];
            int dst_port;
            byte unsigned src[4];
            int src_port;
            bit [31:0] hash_ip;
            bit [31:0] hash_ports;
        } vec_t;
        vec_t         v   [        5];
        byte unsigned key [KEY_BYTES];
        byte unsigned q   [        $];
        int           bad;
        v[0] = '{'{161, 142, 100, 80}, 1766, '{66, 9, 149, 187}, 2794, 32'h323e8fc2, 32'h51ccc178};
        v[1] = '{'{65, 69, 140, 83}, 4739, '{199, 92, 111, 2}, 14230, 32'hd718262a, 32'hc626b0ea};
        v[2] = '{'{12, 22, 207, 184}, 38024, '{24, 19, 198, 95}, 12898, 32'hd2d0a5de, 32'h5c2b394a};
        v[3] = '{'{209, 142, 163, 6}, 2217, '{38, 27, 205, 30}, 48228, 32'h82989176, 32'hafc7327f};
        v[4] = '{
            '{202, 188, 127, 2},
            1303,
            '{153, 39, 163, 191},
            44251,
            32'h5d1809c5,
            32'h10e828a2
        };
        rss_key(key);
        bad = 0;
        foreach (v[i]) begin
            bit [31:0] h;
            tuple_bytes(v[i].src, v[i].dst, v[i].src_port, v[i].dst_port, 1'b0, q);
            h = hash(q, key);
            if (h != v[i].hash_ip) begin
                bad++;
                omr_log::error(
                    id, $sformatf(
                    "RSS vector %0d, IPv4 only: hash %08h, published %08h", i, h, v[i].hash_ip));
            end
            tuple_bytes(v[i].src, v[i].dst, v[i].src_port, v[i].dst_port, 1'b1, q);
            h = hash(q, key);
            if (h != v[i].hash_ports) begin
                bad++;
                omr_log::error(id, $sformatf(
                               "RSS vector %0d, IPv4 with ports: hash %08h, published %08h",
                               i,
                               h,
                               v[i].hash_ports
                               ));
            end
        end
        if (bad == 0) omr_log::info(id, "testbench Toeplitz matches the 10 published RSS vectors");
        return bad;
    endfunction
endclass
