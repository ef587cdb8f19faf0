// key_model: reference model of the key and translation unit's lookup, written from its unit
// document ("Lookup") and the Data structures document ("Key table entry", "Page table
// entry"). compute() gives a lookup's response from the configuration and the tables in
// memory as they are (the test changes entries only while the unit is idle, and invalidates
// after a change, so every lookup sees the tables of its time): the first failing check in the
// order RANGE, KEY_ERR, INVALID, TAG, PD, RIGHTS, BOUNDS, PTE_ERR, PAGE, or code 0 with the
// translation (unpaged: base + (va - start) mod 2^48, xlen = len; paged: the page table entry
// of va's page, page * 4096 + va mod 4096, xlen = min(len, 4096 - va mod 4096)); pass-through
// (enable 0): code 0, va mod 2^48, len. It also names the entries the lookup may read.
class key_model #(
    int DATA_W = 512
) extends omr_component;
    key_mem #(DATA_W) mem;
    bit en;
    bit [47:0] base;
    bit [4:0] log_size;

    function new(string name, key_mem#(DATA_W) mem);
        super.new(name);
        this.mem = mem;
        en       = 1'b0;
        base     = '0;
        log_size = '0;
    endfunction

    function bit [47:0] key_entry_addr(bit [23:0] idx);
        bit [47:0] b;
        b = {base[47:5], 5'd0};
        return 48'(b + 48'(idx) * 48'd32);
    endfunction

    function void compute(key_req r);
        bit          [ 23:0] idx;
        bit          [  7:0] variant;
        bit          [255:0] e;
        bit          [ 65:0] v;
        bit          [ 65:0] n;
        bit          [ 65:0] s;
        bit          [ 65:0] l;
        bit          [ 47:0] b;
        int unsigned         lg;
        r.reads_key = 1'b0;
        r.reads_pte = 1'b0;
        r.addr      = '0;
        r.xlen      = '0;
        if (!en) begin
            r.code = `OMR_KEY_OK;
            r.addr = r.va[47:0];
            r.xlen = r.len;
            return;
        end
        idx     = r.key[31:8];
        variant = r.key[7:0];
        lg      = (log_size > 24) ? 24 : int'(log_size);
        if (32'(idx) >= (32'd1 << lg)) begin
            r.code = `OMR_KEY_RANGE;
            return;
        end
        r.reads_key = 1'b1;
        r.key_addr  = key_entry_addr(idx);
        if (mem.err_at.exists(longint'(r.key_addr))) begin
            r.code = `OMR_KEY_KEY_ERR;
            return;
        end
        e = mem.rd256(64'(r.key_addr));
        if (!e[`OMR_KEYE_VALID_LSB]) begin
            r.code = `OMR_KEY_INVALID;
            return;
        end
        if (e[`OMR_KEYE_TAG_LSB+:8] != variant) begin
            r.code = `OMR_KEY_TAG;
            return;
        end
        if (e[`OMR_KEYE_PD_LSB+:16] != r.pd) begin
            r.code = `OMR_KEY_PD;
            return;
        end
        if (!e[`OMR_KEYE_ACC_LSB+int'(r.acc)]) begin
            r.code = `OMR_KEY_RIGHTS;
            return;
        end
        v = 66'(r.va);
        n = 66'(r.len);
        s = 66'(e[`OMR_KEYE_START_LSB+:64]);
        l = 66'(e[`OMR_KEYE_LEN_LSB+:64]);
        b = e[`OMR_KEYE_BASE_LSB+:48];
        if (!(s <= v && v + n <= s + l && v + n <= {2'b01, 64'd0})) begin
            r.code = `OMR_KEY_BOUNDS;
            return;
        end
        if (!e[`OMR_KEYE_PAGED_LSB]) begin
            r.code = `OMR_KEY_OK;
            r.addr = 48'(b + 48'(r.va - 64'(s)));
            r.xlen = r.len;
            return;
        end
        begin
            bit [63:0] pte;
            bit [47:0] off;
            bit [31:0] room;
            r.reads_pte = 1'b1;
            r.pte_addr  = 48'({b[47:3], 3'd0} + 48'(8 * ((r.va >> 12) - (64'(s) >> 12))));
            if (mem.err_at.exists(longint'(r.pte_addr))) begin
                r.code = `OMR_KEY_PTE_ERR;
                return;
            end
            pte = mem.rd64(64'(r.pte_addr));
            if (!pte[`OMR_PTE_VALID_LSB]) begin
                r.code = `OMR_KEY_PAGE;
                return;
            end
            off    = 48'(r.va[11:0]);
            room   = 32'd4096 - 32'(r.va[11:0]);
            r.code = `OMR_KEY_OK;
            r.addr = {pte[`OMR_PTE_PAGE_LSB+:36], 12'd0} + off;
            r.xlen = (r.len < room) ? r.len : room;
        end
    endfunction
endclass
