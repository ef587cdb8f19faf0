// omr_seg_out_chk: bound checker of the segmenter's output stage. Word-6 ordering: a packet
// command marked to hold (it requests an ACK) is accepted on m_pkt only while a word-6 write
// accepted by the context cache (or dropped, its QP ended) waits for it (rel_cnt_reg > 0); the
// count stays within the command FIFO depth (4); every accepted write is matched by a held
// command pushed earlier; a write is dropped only while no earlier one waits in the context
// port. Slices: the slices taken on m_slice never outnumber those of the commands taken plus
// the presented one's; an ended command is never presented, and drops its slices only once every
// released slice was taken, a held one only after its write.
module omr_seg_out_chk (
    input logic       clk,
    input logic       rst,
    input logic       pkt_push,
    input logic       pkt_hold,
    input logic       w6_push,
    input logic       m_pkt_valid,
    input logic       m_pkt_ready,
    input logic       head_hold,
    input logic [4:0] head_nsl,
    input logic       w6_done,
    input logic [2:0] rel_cnt_reg,
    input logic       m_slice_valid,
    input logic       m_slice_ready,
    input logic       pktf_m_valid,
    input logic       pktf_m_end,
    input logic       slice_drop,
    input logic       pkt_drop,
    input logic [5:0] sl_rel_reg,
    input logic       w6_drop,
    input logic       w6_busy
);

    default clocking cb @(posedge clk);
    endclocking
    default disable iff (rst); a_held_cmd_after_write :
    assert property (m_pkt_valid && m_pkt_ready && head_hold |-> rel_cnt_reg != 3'd0);
    a_rel_cnt_max :
    assert property (rel_cnt_reg <= 3'd4);
    a_write_with_held_cmd :
    assert property (w6_push |-> pkt_push && pkt_hold);
    a_ended_cmd_hidden :
    assert property (pktf_m_valid && pktf_m_end |-> !m_pkt_valid);
    a_drop_ended_only :
    assert property (slice_drop || pkt_drop |-> pktf_m_valid && pktf_m_end);
    a_slice_drop_own :
    assert property (slice_drop |-> !m_slice_valid && (sl_rel_reg == 6'd0));
    a_held_drop_after_write :
    assert property (pkt_drop && head_hold |-> rel_cnt_reg != 3'd0);
    a_w6_drop_in_order :
    assert property (w6_drop |-> !w6_busy);

    // Writes accepted never outnumber held commands pushed; slices taken never run ahead of their
    // commands (counts modulo 2^16)
    logic [15:0] n_last;
    logic [15:0] n_sent;
    logic [15:0] n_cmd_sl;
    logic [15:0] n_sl;
    wire         slice_fire = m_slice_valid && m_slice_ready;
    wire  [15:0] sl_allowed = n_cmd_sl + (m_pkt_valid ? {11'd0, head_nsl} : 16'd0);
    wire  [15:0] sl_taken = n_sl + (slice_fire ? 16'd1 : 16'd0);

    always @(posedge clk) begin
        if (rst) begin
            n_last   <= 16'd0;
            n_sent   <= 16'd0;
            n_cmd_sl <= 16'd0;
            n_sl     <= 16'd0;
        end else begin
            n_last   <= n_last + ((pkt_push && pkt_hold) ? 16'd1 : 16'd0);
            n_sent   <= n_sent + (w6_done ? 16'd1 : 16'd0);
            n_cmd_sl <= n_cmd_sl + ((m_pkt_valid && m_pkt_ready) ? {11'd0, head_nsl} : 16'd0);
            n_sl     <= sl_taken;
            a_sent_not_ahead : assert ((n_last - n_sent) < 16'h8000);
            a_slices_behind_cmds : assert ((sl_allowed - sl_taken) < 16'h8000);
        end
    end

endmodule
