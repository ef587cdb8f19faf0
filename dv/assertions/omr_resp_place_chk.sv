// omr_resp_place_chk: bound checker of omr_resp_place.
// A write request is queued only into a free slice entry; the action queue accepts a pushed
// action (the processing pipeline checks room first); write tags count up by one per request; a
// pushed job and wait sequence find room. That payload beats are consumed only for a job of the
// data side is checked by omr_place_align_chk.
`default_nettype none

module omr_resp_place_chk (
    input wire       clk,
    input wire       rst,
    input wire       s_data_valid,
    input wire       s_data_ready,
    input wire       job_push,
    input wire       job_ready,
    input wire       req_push,
    input wire       req_ready,
    input wire       s_act_valid,
    input wire       s_act_ready,
    input wire       m_seq_valid,
    input wire       m_seq_ready,
    input wire       m_wr_req_valid,
    input wire       m_wr_req_ready,
    input wire [7:0] m_wr_req_tag
);

    logic [7:0] next_tag;

    always @(posedge clk) begin
        if (rst) begin
            next_tag <= 8'd0;
        end else if (m_wr_req_valid && m_wr_req_ready) begin
            next_tag <= next_tag + 1'b1;
        end
    end

    a_req_room :
    assert property (@(posedge clk) disable iff (rst) req_push |-> req_ready)
    else $error("omr_resp_place: write request pushed into a full slice");

    a_job_room :
    assert property (@(posedge clk) disable iff (rst) job_push |-> job_ready)
    else $error("omr_resp_place: job pushed into a full queue");

    a_seq_room :
    assert property (@(posedge clk) disable iff (rst) m_seq_valid |-> m_seq_ready)
    else $error("omr_resp_place: wait sequence pushed into a full queue");

    a_act_room :
    assert property (@(posedge clk) disable iff (rst) s_act_valid |-> s_act_ready)
    else $error("omr_resp_place: action pushed into a full queue");

    a_tag_order :
    assert property (@(posedge clk) disable iff (rst) m_wr_req_valid |-> (m_wr_req_tag == next_tag))
    else $error("omr_resp_place: write tag %0d, expected %0d", m_wr_req_tag, next_tag);

endmodule

bind omr_resp_place omr_resp_place_chk u_omr_resp_place_chk (.*);

`default_nettype wire
