// omr_seg_out_chk: bound checker of the segmenter's output stage. Word-6 ordering: a packet
// command marked to hold (it requests an ACK) is accepted on m_pkt only while a word-6 write
// accepted by the context cache waits for it (rel_cnt_reg > 0); the count stays within the
// command FIFO depth (4); every accepted write is matched by a held command pushed earlier.
module omr_seg_out_chk (
    input logic       clk,
    input logic       rst,
    input logic       pkt_push,
    input logic       pkt_hold,
    input logic       w6_push,
    input logic       m_pkt_valid,
    input logic       m_pkt_ready,
    input logic       head_hold,
    input logic       w6_done,
    input logic [2:0] rel_cnt_reg
);

    default clocking cb @(posedge clk);
    endclocking
    default disable iff (rst); a_held_cmd_after_write :
    assert property (m_pkt_valid && m_pkt_ready && head_hold |-> rel_cnt_reg != 3'd0);
    a_rel_cnt_max :
    assert property (rel_cnt_reg <= 3'd4);
    a_write_with_held_cmd :
    assert property (w6_push |-> pkt_push && pkt_hold);

    // Writes accepted never outnumber held commands pushed (counts modulo 2^16)
    logic [15:0] n_last;
    logic [15:0] n_sent;

    always @(posedge clk) begin
        if (rst) begin
            n_last <= 16'd0;
            n_sent <= 16'd0;
        end else begin
            n_last <= n_last + ((pkt_push && pkt_hold) ? 16'd1 : 16'd0);
            n_sent <= n_sent + (w6_done ? 16'd1 : 16'd0);
            a_sent_not_ahead : assert ((n_last - n_sent) < 16'h8000);
        end
    end

endmodule
