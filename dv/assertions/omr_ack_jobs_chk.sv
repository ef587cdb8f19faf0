// omr_ack_jobs_chk: bound checker of omr_ack_jobs (the requester ACK handling's job table).
// At most one job that accepts merges per QP (the per-QP read-modify-write order and the merge
// rule depend on it); a context response names a job awaiting it; a parsed beat belongs to a
// job with a re-read in flight; an event never takes the last free slot (kept for a flush).
// A job ended by a QP notice is marked the cycle after the notice is served, and is never picked
// for a context read, a re-read or a write-back, forms no CQE and takes no merge.
`default_nettype none

module omr_ack_jobs_chk #(
    parameter int QPN_W = 14,
    parameter int NJOBS = 8,
    parameter int PH_W  = 3
) (
    input wire                     clk,
    input wire                     rst,
    input wire [   NJOBS*PH_W-1:0] ph_reg,
    input wire [  NJOBS*QPN_W-1:0] qpn_reg,
    input wire [        NJOBS-1:0] mergeable,
    input wire                     ev_alloc,
    input wire                     ev_merge,
    input wire                     ctx_rsp_valid,
    input wire [              7:0] ctx_rsp_tag,
    input wire                     p_valid,
    input wire [$clog2(NJOBS)-1:0] p_slot,
    input wire [        NJOBS-1:0] end_reg,
    input wire [        NJOBS-1:0] ntc_hit,
    input wire [        NJOBS-1:0] merge_oh,
    input wire                     rd_any,
    input wire [$clog2(NJOBS)-1:0] rd_idx,
    input wire                     rq_valid,
    input wire [$clog2(NJOBS)-1:0] rq_slot,
    input wire                     fin_any,
    input wire [$clog2(NJOBS)-1:0] fin_idx,
    input wire                     cqe_valid
);

    localparam logic [PH_W-1:0] PH_FREE = 0;
    localparam logic [PH_W-1:0] PH_CTX = 2;
    localparam logic [PH_W-1:0] PH_READ = 5;

    logic dup_qpn;
    logic all_busy;
    int   n_free;

    always_comb begin
        dup_qpn  = 1'b0;
        all_busy = 1'b1;
        n_free   = 0;
        for (int a = 0; a < NJOBS; a++) begin
            if (ph_reg[PH_W*a+:PH_W] == PH_FREE) begin
                all_busy = 1'b0;
                n_free   = n_free + 1;
            end
            for (int b = a + 1; b < NJOBS; b++) begin
                if (mergeable[a] && mergeable[b] &&
                    (qpn_reg[QPN_W*a+:QPN_W] == qpn_reg[QPN_W*b+:QPN_W])) begin
                    dup_qpn = 1'b1;
                end
            end
        end
    end

    a_one_job_per_qp :
    assert property (@(posedge clk) disable iff (rst) !dup_qpn)
    else $error("omr_ack_jobs: two merging jobs for one QP");

    a_rsp_tag :
    assert property (@(posedge clk) disable iff (rst)
        ctx_rsp_valid |-> (int'(ctx_rsp_tag) < NJOBS) &&
        (ph_reg[PH_W*ctx_rsp_tag[$clog2(
        NJOBS
    )-1:0]+:PH_W] == PH_CTX))
    else $error("omr_ack_jobs: context response tag %0d names no waiting job", ctx_rsp_tag);

    a_beat_job :
    assert property (@(posedge clk) disable iff (rst)
        p_valid |-> (ph_reg[PH_W*p_slot+:PH_W] == PH_READ))
    else $error("omr_ack_jobs: re-read beat for job %0d without a read in flight", p_slot);

    a_flush_slot :
    assert property (@(posedge clk) disable iff (rst) ev_alloc |-> (n_free >= 2))
    else $error("omr_ack_jobs: event took the last free slot");

    // The jobs hit by the notice served in the previous cycle
    logic [NJOBS-1:0] hit_d;

    always_ff @(posedge clk) begin
        if (rst) hit_d <= '0;
        else hit_d <= ntc_hit;
    end

    a_end_set :
    assert property (@(posedge clk) disable iff (rst) (end_reg & hit_d) == hit_d)
    else $error("omr_ack_jobs: a job of a served notice's QPN is not ended");

    a_end_no_read :
    assert property (@(posedge clk) disable iff (rst) rd_any |-> !end_reg[rd_idx])
    else $error("omr_ack_jobs: context read picked for ended job %0d", rd_idx);

    a_end_no_reread :
    assert property (@(posedge clk) disable iff (rst) rq_valid |-> !end_reg[rq_slot])
    else $error("omr_ack_jobs: re-read requested for ended job %0d", rq_slot);

    a_end_no_writeback :
    assert property (@(posedge clk) disable iff (rst) fin_any |-> !end_reg[fin_idx])
    else $error("omr_ack_jobs: write-back picked for ended job %0d", fin_idx);

    a_end_no_cqe :
    assert property (@(posedge clk) disable iff (rst) cqe_valid |-> !end_reg[p_slot])
    else $error("omr_ack_jobs: CQE formed for ended job %0d", p_slot);

    a_end_no_merge :
    assert property (@(posedge clk) disable iff (rst) !(|(merge_oh & end_reg)))
    else $error("omr_ack_jobs: event merged into an ended job");

    c_end :
    cover property (@(posedge clk) disable iff (rst) |ntc_hit);

    c_merge :
    cover property (@(posedge clk) disable iff (rst) ev_merge);

    c_all_jobs_busy :
    cover property (@(posedge clk) disable iff (rst) all_busy);

endmodule

bind omr_ack_jobs omr_ack_jobs_chk #(
    .QPN_W(QPN_W),
    .NJOBS(NJOBS),
    .PH_W (PH_W)
) u_omr_ack_jobs_chk (
    .clk          (clk),
    .rst          (rst),
    .ph_reg       (ph_reg),
    .qpn_reg      (qpn_reg),
    .mergeable    (mergeable),
    .ev_alloc     (ev_alloc),
    .ev_merge     (ev_merge),
    .ctx_rsp_valid(ctx_rsp_valid),
    .ctx_rsp_tag  (ctx_rsp_tag),
    .p_valid      (p_valid),
    .p_slot       (p_slot),
    .end_reg      (end_reg),
    .ntc_hit      (ntc_hit),
    .merge_oh     (merge_oh),
    .rd_any       (rd_any),
    .rd_idx       (rd_idx),
    .rq_valid     (rq_valid),
    .rq_slot      (rq_slot),
    .fin_any      (fin_any),
    .fin_idx      (fin_idx),
    .cqe_valid    (cqe_valid)
);
