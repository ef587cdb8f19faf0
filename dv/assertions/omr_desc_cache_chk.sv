// omr_desc_cache_chk: bound checker of the descriptor cache.
// Handshake rules on every stream, response shape (one response per accepted request, matched
// by tag in any order; a hit of k segments as k beats with last on the final one; hit 0 and err
// as one beat, err only with hit 0), refill data only for issued refills and with the DMA's last
// flag on the final beat, no overflow of the FIFOs whose room is reserved (response, issue,
// tracking, replay), the one-request-at-a-time rule of stage 2 and the sequencer, the refill
// credit bound and the bound on waiting requests. QP notice: a request waiting in a cell whose
// window a notice ended is answered hit 0 at its replay (never from the window, never err).
module omr_desc_cache_chk #(
    parameter int DATA_W     = 512,
    parameter int QPN_W      = 14,
    parameter int REFILL_OUT = 16,
    parameter int ROUT_W     = 5,
    parameter int PARK_MAX   = 16,
    parameter int PARK_W     = 5,
    parameter int CELL_W     = 8
) (
    input logic              clk,
    input logic              rst,
    // Ports
    input logic              s_wqe_req_valid,
    input logic              s_wqe_req_ready,
    input logic [ QPN_W-1:0] s_wqe_req_qpn,
    input logic [      15:0] s_wqe_req_idx,
    input logic [      15:0] s_wqe_req_sq_pi,
    input logic [      47:0] s_wqe_req_sq_base,
    input logic [       3:0] s_wqe_req_sq_log,
    input logic [       7:0] s_wqe_req_tag,
    input logic              m_wqe_rsp_valid,
    input logic              m_wqe_rsp_ready,
    input logic [       7:0] m_wqe_rsp_tag,
    input logic              m_wqe_rsp_hit,
    input logic              m_wqe_rsp_err,
    input logic [     511:0] m_wqe_rsp_seg,
    input logic              m_wqe_rsp_last,
    input logic              m_rd_req_valid,
    input logic              m_rd_req_ready,
    input logic [      47:0] m_rd_req_addr,
    input logic [      12:0] m_rd_req_len,
    input logic [       7:0] m_rd_req_tag,
    input logic              s_rd_data_valid,
    input logic              s_rd_data_ready,
    input logic              s_rd_data_last,
    // Internals of the refill issue and return
    input logic              trk_m_valid,
    input logic              beat_fire,
    input logic              land_beat_last,
    input logic              land_last_seg,
    input logic              sz_valid_reg,
    input logic              iss_s_ready,
    input logic              rd_req_fire,
    input logic              trk_s_ready,
    // Internals of the cache
    input logic              outf_s_valid,
    input logic              outf_s_ready,
    input logic              rp_s_valid,
    input logic              rp_s_ready,
    input logic              s2_req,
    input logic              seq_busy_reg,
    input logic              req_grant,
    input logic              seq_rd,
    input logic              land_fire,
    input logic [ROUT_W-1:0] refill_out_reg,
    input logic [PARK_W-1:0] park_cnt_reg,
    // QP notice in stage 2 and the replay decisions
    input logic              s2_new,
    input logic              owner_match,
    input logic              r_wait,
    input logic              s2_replay_reg,
    input logic [CELL_W-1:0] s2_cell_reg,
    input logic              rsp_push,
    input logic              hit,
    input logic              rsp_err,
    input logic              new_wake
);

    default clocking cb @(posedge clk);
    endclocking
    default disable iff (rst);

    // Cells whose waiting request was held when a QP notice ended the window: its replay is the
    // cell's next request decision and is answered hit 0, without err
    logic [(1<<CELL_W)-1:0] ended_wait;
    always_ff @(posedge clk) begin
        if (rst) begin
            ended_wait <= '0;
        end else begin
            if (s2_req && s2_replay_reg && ended_wait[s2_cell_reg]) begin
                a_ended_replay_hit0 :
                assert (rsp_push && !hit && !rsp_err)
                else
                    $error(
                        "omr_desc_cache: replay in cell %0d after a QP notice not hit 0",
                        s2_cell_reg
                    );
                ended_wait[s2_cell_reg] <= 1'b0;
            end
            if (s2_new && owner_match && r_wait) ended_wait[s2_cell_reg] <= 1'b1;
        end
    end

    c_notice_wake :
    cover property (new_wake);
    c_notice_held :
    cover property (s2_new && owner_match && r_wait);

    // Handshakes
    a_rsp_hold :
    assert property (m_wqe_rsp_valid && !m_wqe_rsp_ready |=> m_wqe_rsp_valid && $stable(
        {m_wqe_rsp_tag, m_wqe_rsp_hit, m_wqe_rsp_err, m_wqe_rsp_seg, m_wqe_rsp_last}
    ));
    a_rd_req_hold :
    assert property (m_rd_req_valid && !m_rd_req_ready |=> m_rd_req_valid && $stable(
        {m_rd_req_addr, m_rd_req_len, m_rd_req_tag}
    ));
    a_req_hold :
    assert property (s_wqe_req_valid && !s_wqe_req_ready |=> s_wqe_req_valid && $stable(
        {s_wqe_req_qpn, s_wqe_req_idx, s_wqe_req_sq_pi, s_wqe_req_sq_base,
                              s_wqe_req_sq_log, s_wqe_req_tag}
    ));
    // Refill requests are whole segments, at most one cell's worth, 64-byte aligned
    a_rd_req_shape :
    assert property (m_rd_req_valid |-> (m_rd_req_len != 13'd0) && (m_rd_req_len[5:0] == 6'd0) &&
                     (m_rd_req_len <= 13'd512) && (m_rd_req_addr[5:0] == 6'd0));

    // Refill data arrives only for an issued refill, and the DMA's last flag marks exactly the
    // final beat of each refill
    a_data_for_refill :
    assert property (s_rd_data_valid |-> trk_m_valid);
    a_data_last :
    assert property (beat_fire |-> (s_rd_data_last == (land_beat_last && land_last_seg)));

    // Reserved room is never exceeded
    a_rsp_fifo_room :
    assert property (outf_s_valid |-> outf_s_ready);
    a_issue_fifo_room :
    assert property (sz_valid_reg |-> iss_s_ready);
    a_track_fifo_room :
    assert property (rd_req_fire |-> trk_s_ready);
    a_replay_fifo_room :
    assert property (rp_s_valid |-> rp_s_ready);
    a_refill_credit :
    assert property (refill_out_reg <= REFILL_OUT[ROUT_W-1:0]);
    a_park_bound :
    assert property (park_cnt_reg <= PARK_MAX[PARK_W-1:0]);

    // One request in stage 2 and the sequencer at a time; one data RAM read per cycle
    a_one_request :
    assert property (s2_req |-> !seq_busy_reg && !req_grant);
    a_one_data_read :
    assert property (!(req_grant && seq_rd));
    a_one_stage1_event :
    assert property (!(req_grant && land_fire));

    // Response shape: the first beat of each response answers an accepted request not yet
    // answered (by tag, in any order); continuation beats are hits of the same tag; hit 0 and err
    // are one beat, err only with hit 0
    int unsigned       open_tags[256];
    logic              in_rsp;
    logic        [7:0] rsp_tag;

    always @(posedge clk) begin
        if (rst) begin
            foreach (open_tags[i]) open_tags[i] = 0;
            in_rsp <= 1'b0;
        end else begin
            if (m_wqe_rsp_valid && m_wqe_rsp_ready) begin
                if (!in_rsp) begin
                    a_rsp_has_req : assert (open_tags[m_wqe_rsp_tag] != 0);
                    if (open_tags[m_wqe_rsp_tag] != 0) open_tags[m_wqe_rsp_tag]--;
                    rsp_tag <= m_wqe_rsp_tag;
                end else begin
                    a_rsp_same_tag : assert (m_wqe_rsp_tag == rsp_tag && m_wqe_rsp_hit);
                end
                a_miss_one_beat : assert (m_wqe_rsp_hit || m_wqe_rsp_last);
                a_err_no_hit : assert (!(m_wqe_rsp_err && m_wqe_rsp_hit));
                in_rsp <= !m_wqe_rsp_last;
            end
            if (s_wqe_req_valid && s_wqe_req_ready) begin
                open_tags[s_wqe_req_tag]++;
            end
        end
    end

endmodule

bind omr_desc_cache omr_desc_cache_chk #(
    .DATA_W    (DATA_W),
    .QPN_W     (QPN_W),
    .REFILL_OUT(REFILL_OUT),
    .ROUT_W    (ROUT_W),
    .PARK_MAX  (PARK_MAX),
    .PARK_W    (PARK_W),
    .CELL_W    (CELL_W)
) u_omr_desc_cache_chk (
    .clk              (clk),
    .rst              (rst),
    .s_wqe_req_valid  (s_wqe_req_valid),
    .s_wqe_req_ready  (s_wqe_req_ready),
    .s_wqe_req_qpn    (s_wqe_req_qpn),
    .s_wqe_req_idx    (s_wqe_req_idx),
    .s_wqe_req_sq_pi  (s_wqe_req_sq_pi),
    .s_wqe_req_sq_base(s_wqe_req_sq_base),
    .s_wqe_req_sq_log (s_wqe_req_sq_log),
    .s_wqe_req_tag    (s_wqe_req_tag),
    .m_wqe_rsp_valid  (m_wqe_rsp_valid),
    .m_wqe_rsp_ready  (m_wqe_rsp_ready),
    .m_wqe_rsp_tag    (m_wqe_rsp_tag),
    .m_wqe_rsp_hit    (m_wqe_rsp_hit),
    .m_wqe_rsp_err    (m_wqe_rsp_err),
    .m_wqe_rsp_seg    (m_wqe_rsp_seg),
    .m_wqe_rsp_last   (m_wqe_rsp_last),
    .m_rd_req_valid   (m_rd_req_valid),
    .m_rd_req_ready   (m_rd_req_ready),
    .m_rd_req_addr    (m_rd_req_addr),
    .m_rd_req_len     (m_rd_req_len),
    .m_rd_req_tag     (m_rd_req_tag),
    .s_rd_data_valid  (s_rd_data_valid),
    .s_rd_data_ready  (s_rd_data_ready),
    .s_rd_data_last   (s_rd_data_last),
    .trk_m_valid      (u_refill.trk_m_valid),
    .beat_fire        (u_refill.beat_fire),
    .land_beat_last   (u_refill.land_beat_last),
    .land_last_seg    (u_refill.land_last_seg),
    .sz_valid_reg     (u_refill.sz_valid_reg),
    .iss_s_ready      (u_refill.iss_s_ready),
    .rd_req_fire      (u_refill.rd_req_fire),
    .trk_s_ready      (u_refill.trk_s_ready),
    .outf_s_valid     (u_rsp.outf_s_valid),
    .outf_s_ready     (u_rsp.outf_s_ready),
    .rp_s_valid       (rp_s_valid),
    .rp_s_ready       (rp_s_ready),
    .s2_req           (s2_req),
    .seq_busy_reg     (u_rsp.seq_busy_reg),
    .req_grant        (req_grant),
    .seq_rd           (seq_rd),
    .land_fire        (land_fire),
    .refill_out_reg   (refill_out_reg),
    .park_cnt_reg     (park_cnt_reg),
    .s2_new           (s2_new),
    .owner_match      (owner_match),
    .r_wait           (r_wait),
    .s2_replay_reg    (s2_replay_reg),
    .s2_cell_reg      (s2_cell_reg),
    .rsp_push         (rsp_push),
    .hit              (hit),
    .rsp_err          (rsp_err),
    .new_wake         (new_wake)
);
