// omr_ack_sel: select of one of N words of W bits by a binary index (a mux tree of N - 1
// two-input muxes per output bit), for the requester ACK handling's job table: the job's fields
// chosen by a pick or by a beat's slot. An index at or above N selects zero. Combinational.
`default_nettype none

module omr_ack_sel #(
    // Word width, at least 1
    parameter W = 8,
    // Number of words, a power of two, at least 2
    parameter N = 8
) (
    input  wire [      N*W-1:0] in,
    input  wire [$clog2(N)-1:0] idx,
    output wire [        W-1:0] out
);

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((W < 1) || (N < 2) || (N != (1 << $clog2(N)))) begin : g_bad_size
            omr_param_error_ack_sel_size u_error ();
        end
    endgenerate

    assign out = in[W*idx+:W];

endmodule

`default_nettype wire
