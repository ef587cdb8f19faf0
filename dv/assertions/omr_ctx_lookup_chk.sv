// omr_ctx_lookup_chk: bound checker of omr_ctx_lookup (the decision stage).
// No stall: every output the decision pushes has room in that cycle. At most one way matches.
// One fill per set: an independent count of fills in flight per set (fill command pushed, fill
// completion decided) never exceeds one, and no allocation happens in a busy set. Replacement
// never evicts a line with requests pending (queued mode, or requests in the hit FIFO). A
// returning request finds its line filled and in queued mode with a queued count; a fill finds
// its way allocated and not yet filled; a retry finds no line for its QP. The per-line hit FIFO
// counts never underflow or exceed the hit FIFO depth. A request coming back from the spill
// queue never spills again and always finds the descriptor (and table entry) it needs; a
// descriptor is taken only when the free list offers one; a released descriptor is never the
// spill queue.
`default_nettype none

module omr_ctx_lookup_chk #(
    parameter int QPN_W           = 14,
    parameter int CTX_ENTRIES     = 512,
    parameter int CTX_WAYS        = 4,
    parameter int CTX_ROB_ENTRIES = 256,
    parameter int HIT_DEPTH       = 2,
    parameter int CTX_QDS         = 256
) (
    input wire                                       clk,
    input wire                                       rst,
    input wire                                       m_hit_valid,
    input wire                                       m_hit_ready,
    input wire                                       m_hit_req,
    input wire                                       m_hit_victim,
    input wire                                       m_hit_fill,
    input wire                                       m_enq_valid,
    input wire                                       m_enq_ready,
    input wire                                       m_job_valid,
    input wire                                       m_job_ready,
    input wire [      $clog2(CTX_ROB_ENTRIES+1)-1:0] m_job_count,
    input wire                                       m_miss_valid,
    input wire                                       m_miss_ready,
    input wire [                          QPN_W-1:0] m_miss_qpn,
    input wire                                       hc_dec_valid,
    input wire [            $clog2(CTX_ENTRIES)-1:0] hc_dec_line,
    input wire [CTX_ENTRIES*$clog2(HIT_DEPTH+1)-1:0] hcnt_vec,
    input wire                                       hit_push_req,
    input wire [            $clog2(CTX_ENTRIES)-1:0] hit_line,
    input wire [            $clog2(CTX_ENTRIES)-1:0] req_line,
    input wire                                       l2_client_reg,
    input wire                                       l2_reinj_reg,
    input wire                                       l2_fill_reg,
    input wire                                       l2_retry_reg,
    input wire                                       l2_spill_reg,
    input wire                                       act_spill,
    input wire                                       act_park,
    input wire                                       can_park,
    input wire                                       qd_take,
    input wire                                       qd_avail,
    input wire                                       m_qd_release_valid,
    input wire [                $clog2(CTX_QDS)-1:0] m_qd_release_idx,
    input wire [                       CTX_WAYS-1:0] hit_vec,
    input wire                                       sel_qmode,
    input wire                                       sel_filled,
    input wire [      $clog2(CTX_ROB_ENTRIES+1)-1:0] sel_qcnt,
    input wire [                       CTX_WAYS-1:0] way_valid,
    input wire [                       CTX_WAYS-1:0] way_qmode,
    input wire [                       CTX_WAYS-1:0] way_filled,
    input wire [                       CTX_WAYS-1:0] way_pend,
    input wire [               $clog2(CTX_WAYS)-1:0] l2_way_reg,
    input wire                                       act_alloc,
    input wire                                       act_fill,
    input wire [               $clog2(CTX_WAYS)-1:0] vic_way,
    input wire                                       set_busy,
    input wire [   $clog2(CTX_ENTRIES/CTX_WAYS)-1:0] l2_set
);

    localparam int NUM_SETS = CTX_ENTRIES / CTX_WAYS;
    localparam int SET_W = $clog2(NUM_SETS);
    localparam int HCNT_W = $clog2(HIT_DEPTH + 1);
    // Only the set bits of a fill command's QPN are counted
    wire unused_qpn_tag = ^m_miss_qpn[QPN_W-1:SET_W];

    // ---------------------------------------------------------------------------------------------
    // No stall: the decision never waits for an output
    // ---------------------------------------------------------------------------------------------
    a_hit_room :
    assert property (@(posedge clk) disable iff (rst) m_hit_valid |-> m_hit_ready)
    else $error("omr_ctx_lookup: hit FIFO full at a push");

    a_enq_room :
    assert property (@(posedge clk) disable iff (rst) m_enq_valid |-> m_enq_ready)
    else $error("omr_ctx_lookup: per-QP queue refused an enqueue");

    a_job_room :
    assert property (@(posedge clk) disable iff (rst) m_job_valid |-> m_job_ready)
    else $error("omr_ctx_lookup: drain job FIFO full at a push");

    a_miss_room :
    assert property (@(posedge clk) disable iff (rst) m_miss_valid |-> m_miss_ready)
    else $error("omr_ctx_lookup: miss FIFO full at a push");

    a_hit_kind :
    assert property (@(posedge clk) disable iff (rst) m_hit_valid |-> $onehot(
        {m_hit_req, m_hit_victim, m_hit_fill}
    ))
    else $error("omr_ctx_lookup: hit FIFO operation kind not one-hot");

    a_job_count :
    assert property (@(posedge clk) disable iff (rst) m_job_valid |-> (m_job_count != 0))
    else $error("omr_ctx_lookup: drain job with no request");

    // ---------------------------------------------------------------------------------------------
    // Compare and decision consistency
    // ---------------------------------------------------------------------------------------------
    a_one_way :
    assert property (@(posedge clk) disable iff (rst)
        (l2_client_reg || l2_reinj_reg || l2_retry_reg || l2_spill_reg) |-> $onehot0(
        hit_vec
    ))
    else $error("omr_ctx_lookup: more than one way matches");

    a_reinj_line :
    assert property (@(posedge clk) disable iff (rst)
        l2_reinj_reg |-> (hit_vec != 0) && sel_qmode && sel_filled && (sel_qcnt != 0))
    else $error("omr_ctx_lookup: returning request without a filled queued line");

    a_fill_line :
    assert property (@(posedge clk) disable iff (rst)
        l2_fill_reg |-> hit_vec[l2_way_reg] && way_qmode[l2_way_reg] && !way_filled[l2_way_reg])
    else $error("omr_ctx_lookup: fill of a way that is not waiting for it");

    a_fill_queued :
    assert property (@(posedge clk) disable iff (rst) l2_fill_reg |-> (sel_qcnt != 0))
    else $error("omr_ctx_lookup: fill completes a line with no queued request");

    a_retry_no_line :
    assert property (@(posedge clk) disable iff (rst) l2_retry_reg |-> (hit_vec == 0))
    else $error("omr_ctx_lookup: a parked QP has a line");

    // Spill queue and descriptor pool
    a_spill_once :
    assert property (@(posedge clk) disable iff (rst) l2_spill_reg |-> !act_spill)
    else $error("omr_ctx_lookup: a request from the spill queue spilled again");

    a_park_resources :
    assert property (@(posedge clk) disable iff (rst) act_park |-> can_park)
    else $error("omr_ctx_lookup: parked without a table entry or descriptor");

    a_qd_take :
    assert property (@(posedge clk) disable iff (rst) qd_take |-> qd_avail)
    else $error("omr_ctx_lookup: descriptor taken from an empty pool");

    a_qd_release :
    assert property (@(posedge clk) disable iff (rst)
        m_qd_release_valid |-> (m_qd_release_idx != 0))
    else $error("omr_ctx_lookup: the spill queue released as a descriptor");

    // Replacement never evicts a line with requests pending, and never in a busy set
    a_victim_idle :
    assert property (@(posedge clk) disable iff (rst)
        act_alloc && way_valid[vic_way] |-> !way_qmode[vic_way] && !way_pend[vic_way])
    else $error("omr_ctx_lookup: victim way %0d has requests pending", vic_way);

    a_alloc_not_busy :
    assert property (@(posedge clk) disable iff (rst) act_alloc |-> !set_busy)
    else $error("omr_ctx_lookup: allocation in set %0d with a fill in flight", l2_set);

    // ---------------------------------------------------------------------------------------------
    // One fill per set, counted independently
    // ---------------------------------------------------------------------------------------------
    int fills[NUM_SETS];

    always @(posedge clk) begin
        if (rst) begin
            for (int s = 0; s < NUM_SETS; s++) fills[s] <= 0;
        end else begin
            if (m_miss_valid) begin
                if (fills[int'(m_miss_qpn[SET_W-1:0])] != 0) begin
                    $error("omr_ctx_lookup: second fill in flight in set %0d",
                           m_miss_qpn[SET_W-1:0]);
                end
                fills[int'(m_miss_qpn[SET_W-1:0])] <= 1;
            end
            if (act_fill) begin
                if (fills[int'(l2_set)] != 1) begin
                    $error("omr_ctx_lookup: fill completion in set %0d with no fill in flight",
                           l2_set);
                end
                fills[int'(l2_set)] <= 0;
            end
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Hit FIFO counts per line
    // ---------------------------------------------------------------------------------------------
    a_hcnt_underflow :
    assert property (@(posedge clk) disable iff (rst)
        hc_dec_valid |-> (hcnt_vec[hc_dec_line*HCNT_W+:HCNT_W] != 0))
    else $error("omr_ctx_lookup: hit FIFO count of line %0d underflows", hc_dec_line);

    // The line count of a request pushed into the hit FIFO names the line the FIFO entry names
    a_hcnt_line :
    assert property (@(posedge clk) disable iff (rst) hit_push_req |-> (req_line == hit_line))
    else $error("omr_ctx_lookup: counted line %0d, pushed line %0d", req_line, hit_line);

    a_hcnt_overflow :
    assert property (@(posedge clk) disable iff (rst)
        hit_push_req && !(hc_dec_valid && (hc_dec_line == hit_line)) |->
        (int'(hcnt_vec[hit_line*HCNT_W+:HCNT_W]) < HIT_DEPTH))
    else $error("omr_ctx_lookup: hit FIFO count of line %0d overflows", hit_line);

    c_merge :
    cover property (@(posedge clk) disable iff (rst)
        l2_client_reg && (hit_vec != 0) && sel_qmode && !sel_filled);

    c_spill :
    cover property (@(posedge clk) disable iff (rst) act_spill);

    c_spill_back :
    cover property (@(posedge clk) disable iff (rst) l2_spill_reg);

    c_queue_drain_phase :
    cover property (@(posedge clk) disable iff (rst)
        l2_client_reg && (hit_vec != 0) && sel_qmode && sel_filled);

endmodule

bind omr_ctx_lookup omr_ctx_lookup_chk #(
    .QPN_W          (QPN_W),
    .CTX_ENTRIES    (CTX_ENTRIES),
    .CTX_WAYS       (CTX_WAYS),
    .CTX_ROB_ENTRIES(CTX_ROB_ENTRIES),
    .HIT_DEPTH      (HIT_DEPTH),
    .CTX_QDS        (CTX_QDS)
) u_omr_ctx_lookup_chk (.*);

`default_nettype wire
