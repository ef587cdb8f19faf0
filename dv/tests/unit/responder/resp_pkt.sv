// resp_pkt: one received request packet as the RX parser hands it to the responder: the
// header fields of the received-request stream and the packed payload. A PSN of a QP always
// stands for the same packet, so a retransmission or a duplicate is this object again.
class resp_pkt extends omr_transaction;
    int unsigned qpn;
    bit [7:0] opcode;
    bit [23:0] psn;
    bit ack_req;
    bit [23:0] msn;
    longint unsigned raddr;
    bit [31:0] key;
    bit [31:0] msg_len;
    bit [31:0] imm;
    int unsigned payload_len;
    byte unsigned payload[];
    longint unsigned acc_cycle;  // header accepted (latest copy)

    function new();
        super.new();
    endfunction

    function bit is_write();
        return opcode <= `OMR_OP_WRITE_ONLY_IMM;
    endfunction

    function bit is_send();
        return opcode >= `OMR_OP_SEND_FIRST && opcode <= `OMR_OP_SEND_ONLY_IMM;
    endfunction

    function bit is_read_req();
        return opcode == `OMR_OP_READ_REQ;
    endfunction

    function bit is_imm();
        return opcode == `OMR_OP_WRITE_LAST_IMM || opcode == `OMR_OP_WRITE_ONLY_IMM;
    endfunction

    function bit ends_msg();
        return opcode == `OMR_OP_WRITE_LAST || opcode == `OMR_OP_WRITE_LAST_IMM ||
            opcode == `OMR_OP_WRITE_ONLY || opcode == `OMR_OP_WRITE_ONLY_IMM;
    endfunction

    virtual function string convert2string();
        return $sformatf(
            "QP %0d psn 0x%06h op 0x%02h len %0d ack_req %0d raddr 0x%012h",
            qpn,
            psn,
            opcode,
            payload_len,
            ack_req,
            raddr
        );
    endfunction
endclass
