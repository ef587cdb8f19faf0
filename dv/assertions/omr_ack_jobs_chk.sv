// omr_ack_jobs_chk: bound checker of omr_ack_jobs (the requester ACK handling's job table).
// At most one job that accepts merges per QP (the per-QP read-modify-write order and the merge
// rule depend on it); a context response names a job awaiting it; a parsed beat belongs to a
// job with a re-read in flight; an event never takes the last free slot (kept for a flush).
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
    input wire [$clog2(NJOBS)-1:0] p_slot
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
    .p_slot       (p_slot)
);
