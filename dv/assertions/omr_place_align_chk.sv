// omr_place_align_chk: bound checker of omr_place_align (the data side of the responder's
// payload placement and of the Read response placement): a payload beat is consumed only for a
// job, and a job is pushed only into a free queue entry.
`default_nettype none

module omr_place_align_chk (
    input wire clk,
    input wire rst,
    input wire s_data_ready,
    input wire job_valid,
    input wire s_job_valid,
    input wire s_job_ready
);

    a_beat_job :
    assert property (@(posedge clk) disable iff (rst) s_data_ready |-> job_valid)
    else $error("omr_place_align: payload beat accepted without a job");

    a_job_room :
    assert property (@(posedge clk) disable iff (rst) s_job_valid |-> s_job_ready)
    else $error("omr_place_align: job pushed into a full queue");

endmodule

bind omr_place_align omr_place_align_chk u_omr_place_align_chk (.*);

`default_nettype wire
