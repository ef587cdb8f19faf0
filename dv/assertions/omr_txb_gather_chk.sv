// omr_txb_gather_chk: bound checker of omr_txb_gather. Credits: frame-queue entries per class and
// writer jobs of each class stay within their depths; a command is admitted only when its lines fit;
// each class's slices are issued only for an admitted packet of that class; at most one class is
// admitted per cycle.
`default_nettype none

module omr_txb_gather_chk #(
    parameter int REQ_FRAMES = 64,
    parameter int RSP_FRAMES = 16,
    parameter int JOB_DEPTH  = 30,
    parameter int RSP_JOBS   = 2
) (
    input wire                           clk,
    input wire                           rst,
    input wire [                    1:0] head_pop,
    input wire [                    1:0] fits,
    input wire [                    1:0] slice_issue,
    input wire [$clog2(JOB_DEPTH+1)-1:0] job_cnt_reg,
    input wire [ $clog2(RSP_JOBS+1)-1:0] rjob_cnt_reg
);

    a_one_class :
    assert property (@(posedge clk) disable iff (rst) $onehot0(head_pop))
    else $error("omr_txb_gather: two classes admitted in one cycle");

    a_admit_fits :
    assert property (@(posedge clk) disable iff (rst) (head_pop & ~fits) == 2'b00)
    else $error("omr_txb_gather: command admitted without buffer space");

    a_slice_active_req :
    assert property (@(posedge clk) disable iff (rst) slice_issue[0] |-> g_seq[0].active_reg)
    else $error("omr_txb_gather: request slice issued without an admitted packet");

    a_slice_active_rsp :
    assert property (@(posedge clk) disable iff (rst) slice_issue[1] |-> g_seq[1].active_reg)
    else $error("omr_txb_gather: read-response slice issued without an admitted packet");

    a_job_credit :
    assert property (@(posedge clk) disable iff (rst) job_cnt_reg <= JOB_DEPTH)
    else $error("omr_txb_gather: writer job credits exceeded");

    a_rjob_credit :
    assert property (@(posedge clk) disable iff (rst) rjob_cnt_reg <= RSP_JOBS)
    else $error("omr_txb_gather: writer read-response job credits exceeded");

    a_req_credit :
    assert property (@(posedge clk) disable iff (rst) g_credit[0].cnt_reg <= REQ_FRAMES)
    else $error("omr_txb_gather: request frame-queue credits exceeded");

    a_rsp_credit :
    assert property (@(posedge clk) disable iff (rst) g_credit[1].cnt_reg <= RSP_FRAMES)
    else $error("omr_txb_gather: read-response frame-queue credits exceeded");

endmodule

bind omr_txb_gather omr_txb_gather_chk #(
    .REQ_FRAMES(REQ_FRAMES),
    .RSP_FRAMES(RSP_FRAMES),
    .JOB_DEPTH (JOB_DEPTH),
    .RSP_JOBS  (RSP_JOBS)
) u_omr_txb_gather_chk (.*);

`default_nettype wire
