// raw_model: reference model of the raw-queue RX steering unit, from its specification (Raw-queue
// RX steering: Classification, Hash and queue, Register-side port). It holds the staging and the
// active key and table, takes the register writes and commits in the cycle they are accepted,
// and predicts for a header record (first HDR_BYTES bytes, length, error flag) its class, raw
// flag, hash and queue under the active copies as they are in the record's cycle. The hash is
// raw_toeplitz (the testbench's own), never the design's cell.
typedef struct {
    int unsigned cls;
    bit raw;
    bit [31:0] hash;
    int unsigned queue;
} raw_result_t;

class raw_model;
    localparam int HDR_BYTES = 82;
    localparam int ADDR_COMMIT = 16;
    localparam int ADDR_TABLE = 32;
    // Class codes of the specification
    localparam int CLS_TRANSPORT = 0;
    localparam int CLS_DROP = 1;
    localparam int CLS_L2 = 2;
    localparam int CLS_IPV4 = 3;
    localparam int CLS_IPV4_TCP = 4;
    localparam int CLS_IPV4_UDP = 5;

    int unsigned raw_queues;
    int unsigned rss_entries;
    int unsigned max_mtu;
    int unsigned queue_w;
    int unsigned tbl_words;
    byte unsigned stage_key[40];
    byte unsigned active_key[40];
    int unsigned stage_tbl[];
    int unsigned active_tbl[];
    int unsigned udp_port;

    function new(int unsigned raw_queues, int unsigned rss_entries, int unsigned max_mtu);
        this.raw_queues  = raw_queues;
        this.rss_entries = rss_entries;
        this.max_mtu     = max_mtu;
        queue_w          = $clog2(raw_queues);
        tbl_words        = rss_entries / 4;
        stage_tbl        = new[rss_entries];
        active_tbl       = new[rss_entries];
        udp_port         = 0;
        reset();
    endfunction

    // Reset values: keys 0, entry e of both tables e mod RAW_QUEUES
    function void reset();
        foreach (stage_key[i]) stage_key[i] = 8'h00;
        active_key = stage_key;
        foreach (stage_tbl[e]) stage_tbl[e] = e % raw_queues;
        active_tbl = stage_tbl;
    endfunction

    // ----- Register side -----

    // Word read from the staging copy (before a write accepted in the same cycle)
    function bit [31:0] read_word(int unsigned addr);
        bit [31:0] w;
        w = '0;
        if (addr < 10) begin
            for (int i = 0; i < 4; i++) w[31-8*i-:8] = stage_key[4*addr+i];
        end else if (addr >= ADDR_TABLE && addr < ADDR_TABLE + tbl_words) begin
            for (int i = 0; i < 4; i++) w[8*i+:8] = 8'(stage_tbl[4*(addr-ADDR_TABLE)+i]);
        end
        return w;
    endfunction

    // A write accepted this cycle (not the commit address)
    function void write_word(int unsigned addr, bit [31:0] data);
        if (addr < 10) begin
            for (int i = 0; i < 4; i++) stage_key[4*addr+i] = data[31-8*i-:8];
        end else if (addr >= ADDR_TABLE && addr < ADDR_TABLE + tbl_words) begin
            for (int i = 0; i < 4; i++)
            stage_tbl[4*(addr-ADDR_TABLE)+i] = int'(data[8*i+:8]) & ((1 << queue_w) - 1);
        end
    endfunction

    // A commit accepted this cycle: records of this cycle were already predicted with the old
    // copies, so the new ones take effect from the next cycle
    function void commit();
        active_key = stage_key;
        active_tbl = stage_tbl;
    endfunction

    // ----- Steering -----

    static function int unsigned be16(byte unsigned b[HDR_BYTES], int k);
        return (int'(b[k]) << 8) | int'(b[k+1]);
    endfunction

    // Class of a record and, for classes 3 to 5, the hash input bytes (RSS order)
    function int unsigned classify(byte unsigned b[HDR_BYTES], int unsigned len, bit err,
                                   ref byte unsigned hin[$]);
        int unsigned o;
        int unsigned ihl;
        int unsigned p;
        int unsigned proto;
        int unsigned frag;
        bit          mf;
        int unsigned foff;
        bit          ports;
        hin.delete();
        if (err || len > 78 + max_mtu + 4) return CLS_DROP;
        o = (len >= 14 && be16(b, 12) == 16'h8100) ? 4 : 0;
        if (len < 14 + o || be16(b, 12 + o) != 16'h0800 || len < 34 + o) return CLS_L2;
        if (b[14+o][7:4] != 4'd4 || b[14+o][3:0] < 4'd5) return CLS_L2;
        ihl = b[14+o][3:0];
        if (len < 14 + o + 4 * ihl) return CLS_L2;
        proto = b[23+o];
        frag  = be16(b, 20 + o);
        mf    = frag[13];
        foff  = frag & 16'h1fff;
        p     = 14 + o + 4 * ihl;
        for (int i = 26; i < 34; i++) hin.push_back(b[i+o]);
        if (proto == 17 && foff == 0 && len >= p + 4 && be16(b, p + 2) == udp_port) begin
            hin.delete();
            return CLS_TRANSPORT;
        end
        ports = foff == 0 && !mf && (proto == 6 || proto == 17) && len >= p + 4;
        if (!ports) return CLS_IPV4;
        for (int i = 0; i < 4; i++) hin.push_back(b[p+i]);
        return (proto == 6) ? CLS_IPV4_TCP : CLS_IPV4_UDP;
    endfunction

    // Expected result of a record presented now (active copies as they are now)
    function raw_result_t steer(byte unsigned b[HDR_BYTES], int unsigned len, bit err);
        raw_result_t  r;
        byte unsigned hin[$];
        r.cls   = classify(b, len, err, hin);
        r.raw   = r.cls >= CLS_L2;
        r.hash  = '0;
        r.queue = 0;
        if (r.cls >= CLS_IPV4) begin
            r.hash  = raw_toeplitz::hash(hin, active_key);
            r.queue = active_tbl[r.hash&(rss_entries-1)];
        end
        return r;
    endfunction
endclass
