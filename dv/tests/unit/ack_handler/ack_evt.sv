// ack_evt: one event of the ACK handling (Requester ACK handling, events: inputs and jobs): an
// ACK, a NAK (sequence error or a remote error code), an RNR NAK, a timer fire (timeout or RNR
// wait over) or a flush, with the cycle it was accepted. ub is the boundary of a response: the
// first PSN it does not acknowledge (psn + 1 for an ACK, psn for a NAK or RNR NAK).
class ack_evt;
    typedef enum int {
        E_ACK,
        E_NAK,
        E_RNR,
        E_FIRE_TO,
        E_FIRE_RNR,
        E_FLUSH,
        E_OTHER
    } kind_e;

    int unsigned qpn;
    kind_e kind;
    bit [23:0] psn;
    bit [23:0] msn;
    bit [4:0] code;  // NAK code or RNR timer code
    bit [7:0] status;  // flush status
    bit [7:0] opcode;  // header opcode (E_OTHER: a header the unit drops)
    bit [7:0] synd;
    longint unsigned cycle;

    static function ack_evt make(int unsigned qpn, kind_e kind, bit [23:0] psn = 24'd0,
                                 bit [23:0] msn = 24'd0, bit [4:0] code = 5'd0);
        ack_evt e;
        e        = new();
        e.qpn    = qpn;
        e.kind   = kind;
        e.psn    = psn;
        e.msn    = msn;
        e.code   = code;
        e.status = 8'd0;
        e.opcode = `OMR_OP_ACK;
        case (kind)
            E_ACK:   e.synd = {3'b000, 5'd0};
            E_NAK:   e.synd = {3'b011, code};
            E_RNR:   e.synd = {3'b001, code};
            default: e.synd = 8'd0;
        endcase
        return e;
    endfunction

    function bit is_rsp();
        return kind == E_ACK || kind == E_NAK || kind == E_RNR;
    endfunction

    function bit [23:0] ub();
        return (kind == E_ACK) ? 24'(psn + 24'd1) : psn;
    endfunction

    function string str();
        return $sformatf(
            "%s psn %06h msn %06h code %0d status %0d @%0d",
            kind.name(),
            psn,
            msn,
            code,
            status,
            cycle
        );
    endfunction
endclass
