// omr_fifo_end_chk: bound checker of omr_fifo_end.
// Handshake rules on both sides (the presented head is never withdrawn by an end strobe), level
// bookkeeping with drops counted as pops, and no entry of an ended key presented after the strobe
// unless it was the head presented at the strobe.
`default_nettype none

module omr_fifo_end_chk #(
    parameter int WIDTH = 8,
    parameter int KEY_W = 14,
    parameter int DEPTH = 4
) (
    input wire                       clk,
    input wire                       rst,
    input wire                       s_valid,
    input wire                       s_ready,
    input wire [          KEY_W-1:0] s_key,
    input wire [          WIDTH-1:0] s_data,
    input wire                       m_valid,
    input wire                       m_ready,
    input wire [          KEY_W-1:0] m_key,
    input wire [          WIDTH-1:0] m_data,
    input wire                       end_valid,
    input wire [          KEY_W-1:0] end_key,
    input wire                       drop,
    input wire [$clog2(DEPTH+1)-1:0] level_reg
);

    wire push = s_valid && s_ready;
    wire pop = (m_valid && m_ready) || drop;

    a_s_valid_hold :
    assert property (@(posedge clk) disable iff (rst) s_valid && !s_ready |=> s_valid)
    else $error("omr_fifo_end: s_valid dropped before s_ready");

    a_m_valid_hold :
    assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid)
    else $error("omr_fifo_end: m_valid dropped before m_ready (an end strobe withdrew the head)");

    a_m_stable :
    assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> $stable(
        {m_key, m_data}
    ))
    else $error("omr_fifo_end: head changed while waiting for m_ready");

    a_drop_not_valid :
    assert property (@(posedge clk) disable iff (rst) !(drop && m_valid))
    else $error("omr_fifo_end: drop and m_valid in one cycle");

    a_level_range :
    assert property (@(posedge clk) disable iff (rst) int'(level_reg) <= DEPTH)
    else $error("omr_fifo_end: level %0d above DEPTH %0d", level_reg, DEPTH);

    a_level_step :
    assert property (@(posedge clk) disable iff (rst) 1'b1 |=> (int'(level_reg) == int'($past(
        level_reg
    )) + int'($past(
        push
    )) - int'($past(
        pop
    ))))
    else $error("omr_fifo_end: level does not follow pushes, pops and drops");

    a_no_overflow :
    assert property (@(posedge clk) disable iff (rst) s_ready |-> (int'(level_reg) < DEPTH))
    else $error("omr_fifo_end: s_ready high while full");

    a_held_shown :
    assert property (@(posedge clk) disable iff (rst) (level_reg != 0) |-> (m_valid || drop))
    else $error("omr_fifo_end: entries held but neither presented nor dropped");

    // An entry held (or pushed) at a strobe whose key is the strobe's is not presented later,
    // unless it was the head presented at the strobe: tracked for the last strobe's key over
    // the entries held then (trk_cnt: those not yet popped); later pushes are not tracked
    int unsigned             trk_cnt;
    logic        [KEY_W-1:0] trk_key_q;
    logic                    trk_head_q;

    always_ff @(posedge clk) begin
        if (rst) begin
            trk_cnt    <= 0;
            trk_head_q <= 1'b0;
        end else if (end_valid) begin
            trk_cnt    <= int'(level_reg) + int'(push) - int'(pop);
            trk_key_q  <= end_key;
            trk_head_q <= m_valid && !m_ready && (m_key == end_key);
        end else if (pop && (trk_cnt != 0)) begin
            trk_cnt    <= trk_cnt - 1;
            trk_head_q <= 1'b0;
        end
    end

    a_ended_not_shown :
    assert property (@(posedge clk) disable iff (rst) !(!end_valid && (trk_cnt != 0) && m_valid &&
                                                        (m_key == trk_key_q) && !trk_head_q))
    else $error("omr_fifo_end: an entry of ended key %0h presented after the strobe", trk_key_q);

endmodule

bind omr_fifo_end omr_fifo_end_chk #(
    .WIDTH(WIDTH),
    .KEY_W(KEY_W),
    .DEPTH(DEPTH)
) u_omr_fifo_end_chk (.*);

`default_nettype wire
