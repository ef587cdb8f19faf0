// omr_multi_queue_chk: bound assertions for omr_multi_queue: request handshakes (valid held
// with stable payload until accepted), queue numbers in range, no acceptance before the init
// walk ends, response DEQ_LATENCY cycles after each accepted dequeue with its queue number,
// free-cell accounting (free_count in range, no enqueue accepted without a free cell, the
// free-cell FIFO never refuses a freed cell) and the head of a non-empty queue being a cell.
// With PEEK, a head look-up leaves free_count unchanged (no cell is freed by it).
module omr_multi_queue_chk #(
    parameter int NUM_QUEUES  = 16,
    parameter int NUM_CELLS   = 64,
    parameter int WIDTH       = 32,
    parameter int DEQ_LATENCY = 2,
    parameter int PEEK        = 0
) (
    input logic                               clk,
    input logic                               rst,
    input logic                               s_enq_valid,
    input logic                               s_enq_ready,
    input logic [     $clog2(NUM_QUEUES)-1:0] s_enq_qid,
    input logic [                  WIDTH-1:0] s_enq_data,
    input logic                               s_deq_valid,
    input logic                               s_deq_ready,
    input logic [$clog2(NUM_QUEUES)+PEEK-1:0] s_deq_qid,
    input logic                               m_deq_valid,
    input logic [$clog2(NUM_QUEUES)+PEEK-1:0] m_deq_qid,
    input logic                               m_deq_empty,
    input logic [  $clog2(NUM_CELLS + 1)-1:0] free_count,
    input logic                               init_done,
    // internal
    input logic                               free_push_valid,
    input logic                               d2_found_reg,
    input logic                               d2_peek_reg,
    input logic                               free_push_ready,
    input logic                               d1_valid,
    input logic                               d1_pop,
    input logic [      $clog2(NUM_CELLS)-1:0] d1_head
);

    logic        enq_fire;
    logic        deq_fire;
    int unsigned cycles_out_of_reset;

    assign enq_fire = s_enq_valid && s_enq_ready;
    assign deq_fire = s_deq_valid && s_deq_ready;

    always_ff @(posedge clk) begin
        if (rst) begin
            cycles_out_of_reset <= 0;
        end else if (cycles_out_of_reset <= DEQ_LATENCY) begin
            cycles_out_of_reset <= cycles_out_of_reset + 1;
        end
    end

    a_enq_hold :
    assert property (@(posedge clk) disable iff (rst)
      s_enq_valid && !s_enq_ready |=> s_enq_valid && $stable(
        s_enq_qid
    ) && $stable(
        s_enq_data
    ))
    else $error("omr_multi_queue_chk: enqueue request dropped or changed before acceptance");

    a_deq_hold :
    assert property (@(posedge clk) disable iff (rst)
      s_deq_valid && !s_deq_ready |=> s_deq_valid && $stable(
        s_deq_qid
    ))
    else $error("omr_multi_queue_chk: dequeue request dropped or changed before acceptance");

    a_enq_qid_range :
    assert property (@(posedge clk) disable iff (rst) s_enq_valid |-> int'(s_enq_qid) < NUM_QUEUES)
    else $error("omr_multi_queue_chk: enqueue queue number out of range");

    a_deq_qid_range :
    assert property (@(posedge clk) disable iff (rst) s_deq_valid |-> int'(s_deq_qid[$clog2(
        NUM_QUEUES
    )-1:0]) < NUM_QUEUES)
    else $error("omr_multi_queue_chk: dequeue queue number out of range");

    a_ready_after_init :
    assert property (@(posedge clk) disable iff (rst) !init_done |-> !s_enq_ready && !s_deq_ready)
    else $error("omr_multi_queue_chk: request accepted during the init walk");

    a_init_done_stays :
    assert property (@(posedge clk) disable iff (rst) init_done |=> init_done)
    else $error("omr_multi_queue_chk: init_done fell without reset");

    a_response_after_latency :
    assert property (@(posedge clk) disable iff (rst)
      deq_fire |-> ##DEQ_LATENCY m_deq_valid && (m_deq_qid == $past(
        s_deq_qid, DEQ_LATENCY
    )))
    else $error("omr_multi_queue_chk: no response DEQ_LATENCY cycles after a dequeue");

    a_no_spurious_response :
    assert property (@(posedge clk) disable iff (rst)
      m_deq_valid && (cycles_out_of_reset > DEQ_LATENCY) |-> $past(
        deq_fire, DEQ_LATENCY
    ))
    else $error("omr_multi_queue_chk: response without a dequeue request");

    // rst at the previous clock edge (0 before the first edge: until that edge the registers of
    // a synchronous reset still hold their random initial values)
    bit rst_d = 1'b0;
    always @(posedge clk) rst_d <= rst;

    // No response in reset, from the second reset cycle on (replaces a check for an unknown
    // empty flag, which a two-state simulation cannot see)
    a_reset_idle :
    assert property (@(posedge clk) rst && rst_d |-> !m_deq_valid)
    else $error("omr_multi_queue_chk: response valid in reset");

    a_free_count_range :
    assert property (@(posedge clk) disable iff (rst) int'(free_count) <= NUM_CELLS)
    else $error("omr_multi_queue_chk: free_count above NUM_CELLS");

    a_no_enq_without_free_cell :
    assert property (@(posedge clk) disable iff (rst) s_enq_ready |-> free_count != 0)
    else $error("omr_multi_queue_chk: enqueue ready with no free cell");

    a_free_fifo_no_overflow :
    assert property (@(posedge clk) disable iff (rst) free_push_valid |-> free_push_ready)
    else $error("omr_multi_queue_chk: free-cell FIFO refused a freed cell");

    // A cell is freed exactly by a response that found the queue non-empty and was no look-up
    logic rsp_lookup;

    assign rsp_lookup = (PEEK != 0) && m_deq_qid[$bits(m_deq_qid)-1];

    a_free_only_on_pop :
    assert property (@(posedge clk) disable iff (rst)
        free_push_valid == (m_deq_valid && !m_deq_empty && !rsp_lookup))
    else $error("omr_multi_queue_chk: cell freed without a pop, or a pop freed no cell");

    a_head_is_cell :
    assert property (@(posedge clk) disable iff (rst)
        d1_valid && d1_pop |-> int'(d1_head) < NUM_CELLS)
    else $error("omr_multi_queue_chk: head of a non-empty queue is not a cell");

endmodule

bind omr_multi_queue omr_multi_queue_chk #(
    .NUM_QUEUES (NUM_QUEUES),
    .NUM_CELLS  (NUM_CELLS),
    .WIDTH      (WIDTH),
    .DEQ_LATENCY(DEQ_LATENCY),
    .PEEK       (PEEK)
) u_omr_multi_queue_chk (
    .clk            (clk),
    .rst            (rst),
    .s_enq_valid    (s_enq_valid),
    .s_enq_ready    (s_enq_ready),
    .s_enq_qid      (s_enq_qid),
    .s_enq_data     (s_enq_data),
    .s_deq_valid    (s_deq_valid),
    .s_deq_ready    (s_deq_ready),
    .s_deq_qid      (s_deq_qid),
    .m_deq_valid    (m_deq_valid),
    .m_deq_qid      (m_deq_qid),
    .m_deq_empty    (m_deq_empty),
    .free_count     (free_count),
    .init_done      (init_done),
    .free_push_valid(free_push_valid),
    .free_push_ready(free_push_ready),
    .d1_valid       (d1_valid),
    .d1_pop         (d1_pop),
    .d1_head        (d1_head)
);
