// omr_ack_sel: one-hot select of one of N words of W bits (AND-OR), for the requester ACK
// handling's job table: the job's field chosen by a pick or by a beat's slot. sel has at most
// one bit set; with none set the output is zero. Combinational, no handshake.
`default_nettype none

module omr_ack_sel #(
    // Word width, at least 1
    parameter W = 8,
    // Number of words, at least 2
    parameter N = 8
) (
    input  wire [N*W-1:0] in,
    input  wire [  N-1:0] sel,
    output wire [  W-1:0] out
);

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((W < 1) || (N < 2)) begin : g_bad_size
            omr_param_error_ack_sel_size u_error ();
        end
    endgenerate

    // Partial ORs: stage k holds the OR of words 0 .. k, each gated by its select bit
    wire [N*W-1:0] acc;

    genvar k;
    generate
        for (k = 0; k < N; k = k + 1) begin : g_word
            wire [W-1:0] gated = in[W*k+:W] & {W{sel[k]}};
            if (k == 0) begin : g_first
                assign acc[0+:W] = gated;
            end else begin : g_next
                assign acc[W*k+:W] = acc[W*(k-1)+:W] | gated;
            end
        end
    endgenerate

    assign out = acc[W*(N-1)+:W];

endmodule

`default_nettype wire
