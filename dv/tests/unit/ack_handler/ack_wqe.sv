// ack_wqe: one send WQE as the test posts it into a QP's send queue (Data structures, send
// WQE): SQ index, segments, opcode, signaled flag, length, wr_id, and its PSN span for the
// QP's MTU (1 for a length of 0, else ceil(length / MTU); ACK handling, release walk), the
// first PSN and the SSN the segmenter gives it.
class ack_wqe;
    bit [15:0] idx;
    int unsigned nseg;  // segments in the ring (1 to 5)
    bit [7:0] nseg_field;  // the control segment's nseg (0 is taken as 1)
    bit [7:0] opcode;
    bit signaled;
    bit [31:0] length;
    bit [63:0] wr_id;
    bit [23:0] psn0;
    bit [23:0] span;
    bit [23:0] ssn;

    function bit [23:0] end_psn();
        return 24'(psn0 + span);
    endfunction

    // The control segment (segment 0), 512 bits
    function bit [511:0] ctrl_seg(omr_rng rng);
        bit [511:0] s;
        for (int i = 0; i < 8; i++) s[64*i+:64] = rng.next64();
        s[7:0]     = opcode;
        s[15:8]    = {7'(rng.next32()), signaled};
        s[23:16]   = 8'((nseg == 1) ? rng.range(0, 2) : 2 + 4 * (nseg - 2) + rng.range(1, 4));
        s[31:24]   = nseg_field;
        s[63:32]   = length;
        s[255:192] = wr_id;
        return s;
    endfunction

    // CQE opcode of a send CQE (ACK handling, send CQEs)
    function bit [7:0] cqe_op();
        if (opcode == 8'd2 || opcode == 8'd3) return 8'd2;
        if (opcode == 8'd4) return 8'd4;
        return 8'd0;
    endfunction

    function string str();
        return $sformatf(
            "wqe idx %04h nseg %0d op %0d sig %0d len %0d psn %06h+%0d ssn %06h",
            idx,
            nseg,
            opcode,
            signaled,
            length,
            psn0,
            span,
            ssn
        );
    endfunction
endclass
