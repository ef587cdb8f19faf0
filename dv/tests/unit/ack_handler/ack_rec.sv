// ack_rec: one outstanding send WQE as the segmenter reports it on the sent stream (Architecture,
// streams between units, sent WQE): QP, first and last PSN, SQ index and segments, work request
// fields. The test creates it when the WQE's first packet is planned; it becomes a record of
// the unit when its sent transfer is accepted.
class ack_rec extends omr_transaction;
    int unsigned qpn;
    bit [23:0] first_psn;
    bit [23:0] last_psn;
    bit [15:0] wqe_idx;
    bit [2:0] nseg;
    bit [63:0] wr_id;
    bit [7:0] opcode;
    bit signaled;
    bit [31:0] byte_len;
    longint unsigned accept_cycle;

    function new();
        super.new();
    endfunction

    // First PSN after the WQE (the una_psn its release allows)
    function bit [23:0] end_psn();
        return 24'(last_psn + 24'd1);
    endfunction

    // SQ index of the WQE that follows (the sq_done its release writes)
    function bit [15:0] next_idx();
        return 16'(wqe_idx + 16'(nseg));
    endfunction

    // CQE opcode of the WQE opcode (Data structures, CQE: 0 WRITE, 2 SEND, 4 READ, send side)
    function bit [7:0] cqe_op();
        case (opcode)
            `OMR_WQE_OP_WRITE, `OMR_WQE_OP_WRITE_IMM: return `OMR_CQE_OP_WRITE;
            `OMR_WQE_OP_SEND, `OMR_WQE_OP_SEND_IMM: return `OMR_CQE_OP_SEND;
            default: return `OMR_CQE_OP_READ;
        endcase
    endfunction

    virtual function string convert2string();
        return $sformatf(
            "qp %0d psn %06h..%06h idx %04h nseg %0d wr_id %h op %0d sig %0d len %0d",
            qpn,
            first_psn,
            last_psn,
            wqe_idx,
            nseg,
            wr_id,
            opcode,
            signaled,
            byte_len
        );
    endfunction
endclass
