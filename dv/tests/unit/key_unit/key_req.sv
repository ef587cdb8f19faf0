// key_req: one lookup of the key and translation unit test: the request fields, the expected
// response (code, DRAM address, translated length) that key_model computed from the tables in
// memory, and the table entries the lookup may read (its key table entry, and its page table
// entry when every key check passes on a paged entry).
class key_req extends omr_transaction;
    bit [31:0] key;
    bit [15:0] pd;
    bit [1:0] acc;
    bit [63:0] va;
    bit [31:0] len;
    bit [7:0] tag;
    // Expected response
    bit [3:0] code;
    bit [47:0] addr;
    bit [31:0] xlen;
    // Entries the lookup may read
    bit reads_key;
    bit [47:0] key_addr;
    bit reads_pte;
    bit [47:0] pte_addr;
    longint unsigned acc_cycle;

    function new();
        super.new();
        reads_key = 1'b0;
        reads_pte = 1'b0;
    endfunction

    virtual function string convert2string();
        return $sformatf(
            "key %08h pd %04h acc %0d va %016h len %0d tag %0d: code %0d addr %012h xlen %0d",
            key,
            pd,
            acc,
            va,
            len,
            tag,
            code,
            addr,
            xlen
        );
    endfunction
endclass
