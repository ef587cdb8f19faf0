// key_mem: DRAM as the key and translation unit's DMA read client sees it (Architecture, "DMA
// read client"): a sparse byte memory holding the key table and the page tables, with SLVERR
// on the reads of chosen entry addresses. Read requests are accepted with random ready; the
// data of each (packed from byte 0 of its first beat, last on the final beat, the request's
// tag, err on every beat of a failed read) is returned in request order after a random latency
// (lat_min .. lat_max cycles from the request, never before an earlier request's data).
// It counts the reads in flight (issued, data not yet ended) and their largest number.
class key_mem #(
    int DATA_W = 512
) extends omr_component;
    localparam int DB = DATA_W / 8;
    typedef struct {
        bit [47:0] addr;
        int unsigned len;
        bit [7:0] tag;
        longint unsigned due;
    } rd_t;

    virtual tb_key_if #(.DATA_W(DATA_W)) vif;
    bit [7:0] bytes[longint unsigned];
    bit err_at[longint unsigned];  // reads at these addresses answer SLVERR
    longint unsigned cycle;
    int unsigned req_ready_pct;
    int unsigned lat_min;
    int unsigned lat_max;
    rd_t issued[$];  // accepted, data not yet ended (request order)
    protected int unsigned beat;
    protected bit dvalid;
    protected longint unsigned last_due;
    int unsigned n_inflight;
    int unsigned max_inflight;
    int unsigned n_key_reads;
    int unsigned n_pte_reads;
    rd_t new_reads[$];  // reads accepted this cycle, for the test's checks

    function new(string name, virtual tb_key_if #(.DATA_W(DATA_W)) vif);
        super.new(name);
        this.vif      = vif;
        req_ready_pct = 80;
        lat_min       = 10;
        lat_max       = 120;
        beat          = 0;
        dvalid        = 1'b0;
        last_due      = 0;
        n_inflight    = 0;
        max_inflight  = 0;
        n_key_reads   = 0;
        n_pte_reads   = 0;
        cycle         = 0;
    endfunction

    function bit [7:0] rd8(longint unsigned a);
        a = a & 64'hFFFF_FFFF_FFFF;
        return bytes.exists(a) ? bytes[a] : 8'h00;
    endfunction

    function bit [63:0] rd64(longint unsigned a);
        bit [63:0] v;
        for (int i = 0; i < 8; i++) v[8*i+:8] = rd8(a + 64'(i));
        return v;
    endfunction

    function void wr_bytes(longint unsigned a, bit [255:0] v, int unsigned n);
        for (int unsigned i = 0; i < n; i++) bytes[(a+64'(i))&64'hFFFF_FFFF_FFFF] = v[8*i+:8];
    endfunction

    function bit [255:0] rd256(longint unsigned a);
        bit [255:0] v;
        for (int i = 0; i < 32; i++) v[8*i+:8] = rd8(a + 64'(i));
        return v;
    endfunction

    function bit idle();
        return issued.size() == 0 && !dvalid;
    endfunction

    function void observe();
        new_reads.delete();
        if (vif.rst) begin
            issued.delete();
            beat       = 0;
            dvalid     = 1'b0;
            n_inflight = 0;
            return;
        end
        if (vif.rd_req_valid && vif.rd_req_ready) begin
            rd_t r;
            r.addr = vif.rd_req_addr;
            r.len  = int'(vif.rd_req_len);
            r.tag  = vif.rd_req_tag;
            r.due  = cycle + 64'(rng.range(lat_min, lat_max));
            if (r.due <= last_due) r.due = last_due + 1;
            last_due = r.due;
            issued.push_back(r);
            new_reads.push_back(r);
            if (r.len == 32) n_key_reads++;
            else n_pte_reads++;
            n_inflight++;
            if (n_inflight > max_inflight) max_inflight = n_inflight;
        end
        if (dvalid && vif.rd_data_ready) begin
            int unsigned nb;
            dvalid = 1'b0;
            nb     = (issued[0].len + DB - 1) / DB;
            beat++;
            if (beat == nb) begin
                void'(issued.pop_front());
                beat = 0;
                n_inflight--;
            end
        end
    endfunction

    function void drive();
        if (vif.rst) begin
            vif.rd_req_ready  <= 1'b0;
            vif.rd_data_valid <= 1'b0;
            return;
        end
        vif.rd_req_ready <= rng.percent(req_ready_pct);
        if (!dvalid && issued.size() != 0 && issued[0].due <= cycle) begin
            bit          [DATA_W-1:0] d;
            int unsigned              nb;
            rd_t                      r;
            r  = issued[0];
            nb = (r.len + DB - 1) / DB;
            d  = '0;
            for (int unsigned j = 0; j < DB; j++) begin
                int unsigned o;
                o = beat * DB + j;
                if (o < r.len) d[8*j+:8] = rd8(64'(r.addr) + 64'(o));
            end
            vif.rd_data_data <= d;
            vif.rd_data_last <= (beat + 1 == nb);
            vif.rd_data_tag  <= r.tag;
            vif.rd_data_err  <= err_at.exists(longint'(r.addr));
            dvalid = 1'b1;
        end
        vif.rd_data_valid <= dvalid;
    endfunction
endclass
