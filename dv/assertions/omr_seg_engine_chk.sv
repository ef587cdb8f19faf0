// omr_seg_engine_chk: bound checker of the segmenter's packet engine. Per-packet slice
// accounting at the pushes: the slices pushed for a packet add up to its payload, the last one
// (pushed with the command) is marked last and no earlier one is, the command carries their
// count; a word-6 write is pushed only with a command that requests an ACK (the hold mark).
module omr_seg_engine_chk (
    input logic        clk,
    input logic        rst,
    input logic        pkt_push,
    input logic [12:0] pkt_payload_len,
    input logic [ 4:0] pkt_nslices,
    input logic        pkt_hold,
    input logic        slice_push,
    input logic [12:0] slice_len,
    input logic        slice_last,
    input logic        w6_push
);

    default clocking cb @(posedge clk);
    endclocking
    default disable iff (rst); a_w6_with_held_pkt :
    assert property (w6_push |-> pkt_push && pkt_hold);
    a_slice_nonzero :
    assert property (slice_push |-> slice_len != 13'd0);

    logic [12:0] acc_len;
    logic [ 4:0] acc_cnt;

    always @(posedge clk) begin
        if (rst) begin
            acc_len <= 13'd0;
            acc_cnt <= 5'd0;
        end else begin
            if (pkt_push) begin
                a_pkt_slice_sum :
                assert ((acc_len + (slice_push ? slice_len : 13'd0)) == pkt_payload_len);
                a_pkt_slice_cnt : assert ((acc_cnt + (slice_push ? 5'd1 : 5'd0)) == pkt_nslices);
                a_pkt_last_slice : assert (!slice_push || slice_last);
                acc_len <= 13'd0;
                acc_cnt <= 5'd0;
            end else if (slice_push) begin
                a_slice_not_last : assert (!slice_last);
                acc_len <= acc_len + slice_len;
                acc_cnt <= acc_cnt + 5'd1;
            end
        end
    end

endmodule
