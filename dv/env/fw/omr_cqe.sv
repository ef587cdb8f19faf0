// omr_cqe: one 32-byte CQE (Data structures, "CQE"), as read from a CQ ring by the firmware
// agent or as predicted by the reference model. inst and cqn say where it was found; slot and
// cycle are stamps of the observation. compare() checks every architectural field except the
// owner bit, which the firmware agent checks against the ring pass when it polls.
class omr_cqe extends omr_transaction;
    bit [63:0] wr_id;
    bit [31:0] byte_len;
    bit [31:0] imm;
    bit [23:0] qpn;
    bit [7:0] opcode;
    bit [7:0] status;
    bit [7:0] flags;
    bit [15:0] wqe_idx;
    bit owner;
    bit [255:0] raw;
    bit any_len;  // expected CQE whose byte_len is not judged (an error completion)
    string inst;
    int unsigned cqn;
    int unsigned slot;
    longint unsigned cycle;

    function new();
        super.new();
        wr_id    = '0;
        byte_len = '0;
        imm      = '0;
        qpn      = '0;
        opcode   = '0;
        status   = '0;
        flags    = '0;
        wqe_idx  = '0;
        owner    = 1'b0;
        raw      = '0;
        inst     = "";
        cqn      = 0;
        slot     = 0;
        cycle    = 0;
    endfunction

    function void unpack(bit [255:0] v);
        raw      = v;
        wr_id    = v[`OMR_CQE_WRID_LSB+:64];
        byte_len = v[`OMR_CQE_BYTELEN_LSB+:32];
        imm      = v[`OMR_CQE_IMM_LSB+:32];
        qpn      = v[`OMR_CQE_QPN_LSB+:24];
        opcode   = v[`OMR_CQE_OP_LSB+:8];
        status   = v[`OMR_CQE_STATUS_LSB+:8];
        flags    = v[`OMR_CQE_FLAGS_LSB+:8];
        wqe_idx  = v[`OMR_CQE_WQEIDX_LSB+:16];
        owner    = v[`OMR_CQE_OWNER_LSB];
    endfunction

    // Reserved bits 247:192 and 255:249 must be zero
    function bit reserved_zero();
        return raw[247:192] == '0 && raw[255:249] == '0;
    endfunction

    function bit is_recv();
        return flags[`OMR_CQE_FLAG_RECV];
    endfunction

    virtual function bit compare(omr_transaction rhs, output string diff);
        omr_cqe r;
        diff = "";
        if (!$cast(r, rhs) || r == null) begin
            diff = "not a CQE";
            return 1'b0;
        end
        if (r.wr_id != wr_id) diff = {diff, $sformatf(" wr_id 0x%0h/0x%0h", r.wr_id, wr_id)};
        if (!any_len && r.byte_len != byte_len)
            diff = {diff, $sformatf(" byte_len %0d/%0d", r.byte_len, byte_len)};
        if (r.imm != imm) diff = {diff, $sformatf(" imm 0x%08h/0x%08h", r.imm, imm)};
        if (r.qpn != qpn) diff = {diff, $sformatf(" qpn %0d/%0d", r.qpn, qpn)};
        if (r.opcode != opcode) diff = {diff, $sformatf(" opcode %0d/%0d", r.opcode, opcode)};
        if (r.status != status) diff = {diff, $sformatf(" status %0d/%0d", r.status, status)};
        if (r.flags != flags) diff = {diff, $sformatf(" flags 0x%0h/0x%0h", r.flags, flags)};
        if (r.wqe_idx != wqe_idx) diff = {diff, $sformatf(" wqe_idx %0d/%0d", r.wqe_idx, wqe_idx)};
        if (diff != "") diff = {"observed/expected:", diff};
        return diff == "";
    endfunction

    virtual function string convert2string();
        return $sformatf(
            "CQE %s cq=%0d slot=%0d qpn=%0d op=%0d st=%0d fl=0x%0h idx=%0d len=%0d imm=0x%08h wr_id=0x%0h own=%0b",
            inst,
            cqn,
            slot,
            qpn,
            opcode,
            status,
            flags,
            wqe_idx,
            byte_len,
            imm,
            wr_id,
            owner
        );
    endfunction
endclass
