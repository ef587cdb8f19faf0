// omr_seg_out_chk: bound checker of the segmenter's output stage. Sent-record ordering: a WQE's
// last packet command is accepted on m_pkt only while a sent record accepted on m_sent waits for
// it (rel_cnt_reg > 0); the count stays within the command FIFO depth (4); every accepted record
// is matched by a last command pushed earlier or in the same cycle.
module omr_seg_out_chk (
    input logic       clk,
    input logic       rst,
    input logic       pkt_push,
    input logic       pkt_wqe_end,
    input logic       sent_push,
    input logic       m_pkt_valid,
    input logic       m_pkt_ready,
    input logic       head_wqe_end,
    input logic       m_sent_valid,
    input logic       m_sent_ready,
    input logic [2:0] rel_cnt_reg
);

    default clocking cb @(posedge clk);
    endclocking
    default disable iff (rst); a_last_cmd_after_record :
    assert property (m_pkt_valid && m_pkt_ready && head_wqe_end |-> rel_cnt_reg != 3'd0);
    a_rel_cnt_max :
    assert property (rel_cnt_reg <= 3'd4);
    a_record_with_last_cmd :
    assert property (sent_push |-> pkt_push && pkt_wqe_end);

    // Records accepted never outnumber last commands pushed (counts modulo 2^16)
    logic [15:0] n_last;
    logic [15:0] n_sent;

    always @(posedge clk) begin
        if (rst) begin
            n_last <= 16'd0;
            n_sent <= 16'd0;
        end else begin
            n_last <= n_last + ((pkt_push && pkt_wqe_end) ? 16'd1 : 16'd0);
            n_sent <= n_sent + ((m_sent_valid && m_sent_ready) ? 16'd1 : 16'd0);
            a_sent_not_ahead : assert ((n_last - n_sent) < 16'h8000);
        end
    end

endmodule
