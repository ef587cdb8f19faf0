// ack_rsp: one received response header (Architecture, received response; Transport, syndrome
// table). kind: ACK, NAK (sequence error or another code), RNR NAK, or a header the unit
// drops without a job (Read response opcodes, reserved syndrome kinds). ub is the first PSN
// the response does not acknowledge: psn + 1 for an ACK, psn for a NAK or RNR NAK.
class ack_rsp extends omr_transaction;
    typedef enum int {
        K_ACK,
        K_NAK,
        K_RNR,
        K_OTHER
    } kind_e;

    int unsigned qpn;
    kind_e kind;
    bit [7:0] opcode;
    bit [23:0] psn;
    bit [7:0] synd;
    int unsigned nbeats;  // payload beats that follow (Read response headers only)
    bit legal;  // boundary within the PSNs sent when the test made it
    longint unsigned accept_cycle;

    function new();
        super.new();
    endfunction

    static function ack_rsp make(int unsigned qpn, kind_e kind, bit [23:0] psn,
                                 bit [4:0] value = 5'd0);
        ack_rsp r;
        r        = new();
        r.qpn    = qpn;
        r.kind   = kind;
        r.psn    = psn;
        r.opcode = `OMR_OP_ACK;
        r.nbeats = 0;
        r.legal  = 1'b1;
        case (kind)
            K_ACK:   r.synd = {`OMR_SYND_KIND_ACK, 5'd0};
            K_NAK:   r.synd = {`OMR_SYND_KIND_NAK, value};
            K_RNR:   r.synd = {`OMR_SYND_KIND_RNR, value};
            default: r.synd = 8'd0;
        endcase
        return r;
    endfunction

    function bit [23:0] ub();
        return (kind == K_ACK) ? 24'(psn + 24'd1) : psn;
    endfunction

    function bit is_nak();
        return kind == K_NAK || kind == K_RNR;
    endfunction

    virtual function string convert2string();
        return
            $sformatf("qp %0d %s psn %06h synd %02h op %02h", qpn, kind.name(), psn, synd, opcode);
    endfunction
endclass
