// omr_ctx_drain: logical request queues of the context cache, their descriptor pool, the spill
// queue, and the drain. Requests that cannot execute yet (their line is being filled or has
// queued requests ahead, or their miss is parked) wait in a logical queue of an
// omr_multi_queue whose queue id is a queue descriptor, not the QPN: descriptors 1 .. CTX_QDS-1
// form a pool, one taken by each new miss (the lookup keeps it in the line's way state or the
// blocked-miss entry) and returned when the queue drains; queue 0 is the spill queue, where a
// client miss that found no descriptor or table entry waits, with every later client request
// that might be of the same QP, in acceptance order. The spill controller counts the requests in
// the spill queue and sends them back one at a time, each only when a descriptor and a table
// entry are free, so that a spilled request never spills again.
// Drain jobs ("pop count requests of queue qid", from the lookup, and one-request jobs of the
// spill queue) are served in order: one dequeue per cycle; dequeued requests go to a small
// re-injection FIFO and from there back into the lookup pipeline.
// Room in the re-injection FIFO is reserved for every dequeue in flight (the multi-queue answers
// a fixed DEQ_LATENCY later with no backpressure). Cells: every queued request holds a
// reorder-buffer credit, so CTX_ROB_ENTRIES cells suffice; CELL_MARGIN more cover cells on their
// way back to the multi-queue's free list. After reset the multi-queue clears CTX_QDS queues and
// an init walk puts the pool's descriptors in the free list (CTX_QDS cycles).
// Handshakes: valid/ready; the enqueue, job and release inputs are registered by the lookup and
// always have room (sizing); the descriptor free list head (qd_avail) is a flop FIFO's output.
`default_nettype none

`include "omr_defs.vh"

module omr_ctx_drain #(
    parameter NUM_CLIENTS     = 5,
    parameter QPN_W           = 14,
    parameter CTX_ROB_ENTRIES = 256,
    parameter CTX_QDS         = 256
) (
    // Clock and reset
    input  wire                                 clk,
    input  wire                                 rst,
    // Enqueue of a waiting request
    input  wire                                 s_enq_valid,
    output wire                                 s_enq_ready,
    input  wire [          $clog2(CTX_QDS)-1:0] s_enq_qid,
    input  wire [                    QPN_W-1:0] s_enq_qpn,
    input  wire [      $clog2(NUM_CLIENTS)-1:0] s_enq_client,
    input  wire [           `OMR_CTX_TAG_W-1:0] s_enq_tag,
    input  wire                                 s_enq_write,
    input  wire [            `OMR_CTX_OP_W-1:0] s_enq_wr_op,
    input  wire [           `OMR_CTX_WORDS-1:0] s_enq_wmask,
    input  wire [  $clog2(CTX_ROB_ENTRIES)-1:0] s_enq_slot,
    // Drain jobs
    input  wire                                 s_job_valid,
    output wire                                 s_job_ready,
    input  wire [          $clog2(CTX_QDS)-1:0] s_job_qid,
    input  wire [$clog2(CTX_ROB_ENTRIES+1)-1:0] s_job_count,
    // Queue descriptor pool: free-list head, take (lookup decision), release (registered)
    output wire                                 qd_avail,
    output wire [          $clog2(CTX_QDS)-1:0] qd_free_idx,
    input  wire                                 qd_take,
    input  wire                                 s_qd_release_valid,
    input  wire [          $clog2(CTX_QDS)-1:0] s_qd_release_idx,
    // Spill queue: a request spilled; a spilled request decided again; a table entry is free
    input  wire                                 spill_inc,
    input  wire                                 spill_done,
    input  wire                                 bmt_free_any,
    output wire                                 spill_active,
    // Requests back to the lookup pipeline
    output wire                                 m_reinj_valid,
    input  wire                                 m_reinj_ready,
    output wire [                    QPN_W-1:0] m_reinj_qpn,
    output wire [      $clog2(NUM_CLIENTS)-1:0] m_reinj_client,
    output wire [           `OMR_CTX_TAG_W-1:0] m_reinj_tag,
    output wire                                 m_reinj_write,
    output wire [            `OMR_CTX_OP_W-1:0] m_reinj_wr_op,
    output wire [           `OMR_CTX_WORDS-1:0] m_reinj_wmask,
    output wire [  $clog2(CTX_ROB_ENTRIES)-1:0] m_reinj_slot,
    output wire                                 m_reinj_spill,
    // Status
    output wire                                 init_done
);

    localparam CL_W = $clog2(NUM_CLIENTS);
    localparam WORDS = `OMR_CTX_WORDS;
    localparam TAGC_W = `OMR_CTX_TAG_W;
    localparam SLOT_W = $clog2(CTX_ROB_ENTRIES);
    localparam CNT_W = $clog2(CTX_ROB_ENTRIES + 1);
    localparam CELL_MARGIN = 8;
    localparam MQ_CELLS = CTX_ROB_ENTRIES + CELL_MARGIN;
    localparam QD_W = $clog2(CTX_QDS);
    localparam [QD_W-1:0] QD_SPILL = 0;
    localparam integer LAST_QD = CTX_QDS - 1;
    localparam [QD_W-1:0] QD_LAST = LAST_QD[QD_W-1:0];
    localparam [QD_W-1:0] QD_FIRST = 1;
    // Free-list head buffer (flops): the lookup pops it; it refills from the RAM free list
    localparam QD_HEAD_DEPTH = 4;
    // Queued request: {qpn, slot, wmask, wr_op, write, tag, client}; a write's data stays in the
    // write-data RAM, the slot field names its entry
    localparam Q_CLIENT = 0;
    localparam Q_TAG = CL_W;
    localparam Q_WRITE = CL_W + TAGC_W;
    localparam Q_WR_OP = Q_WRITE + 1;
    localparam Q_WMASK = Q_WR_OP + `OMR_CTX_OP_W;
    localparam Q_SLOT = Q_WMASK + WORDS;
    localparam Q_QPN = Q_SLOT + SLOT_W;
    localparam QREQ_W = Q_QPN + QPN_W;
    // Re-injection FIFO: {queued request, spilled}; depth covers the dequeue latency plus two
    localparam REINJ_DEPTH = 4;
    localparam RI_W = QREQ_W + 1;
    localparam RL_W = $clog2(REINJ_DEPTH + 1);
    localparam [CNT_W-1:0] CNT_ONE = 1;
    localparam [RL_W-1:0] REINJ_FULL = REINJ_DEPTH;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (CTX_QDS < 4 || (CTX_QDS & (CTX_QDS - 1)) != 0) begin : g_bad_qds
            omr_param_error_ctx_drain_qds u_error ();
        end
        if (CTX_ROB_ENTRIES < 4) begin : g_bad_rob
            omr_param_error_ctx_drain_rob_entries u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Logical queues (queue id = descriptor)
    // ---------------------------------------------------------------------------------------------
    wire [            QREQ_W-1:0] enq_data;
    wire                          deq_valid;
    wire                          deq_ready;
    wire                          rsp_valid;
    wire [              QD_W-1:0] rsp_qid;
    wire [            QREQ_W-1:0] rsp_data;
    wire                          rsp_empty;
    wire [$clog2(MQ_CELLS+1)-1:0] mq_free_count;
    reg  [              QD_W-1:0] cur_qid_reg;
    wire                          mq_init_done;

    assign enq_data = {
        s_enq_qpn, s_enq_slot, s_enq_wmask, s_enq_wr_op, s_enq_write, s_enq_tag, s_enq_client
    };

    omr_multi_queue #(
        .NUM_QUEUES(CTX_QDS),
        .NUM_CELLS (MQ_CELLS),
        .WIDTH     (QREQ_W)
    ) u_queues (
        .clk        (clk),
        .rst        (rst),
        .s_enq_valid(s_enq_valid),
        .s_enq_ready(s_enq_ready),
        .s_enq_qid  (s_enq_qid),
        .s_enq_data (enq_data),
        .s_deq_valid(deq_valid),
        .s_deq_ready(deq_ready),
        .s_deq_qid  (cur_qid_reg),
        .m_deq_valid(rsp_valid),
        .m_deq_qid  (rsp_qid),
        .m_deq_data (rsp_data),
        .m_deq_empty(rsp_empty),
        .free_count (mq_free_count),
        .init_done  (mq_init_done)
    );

    // ---------------------------------------------------------------------------------------------
    // Queue descriptor pool: RAM free list (filled by an init walk), flop head buffer
    // ---------------------------------------------------------------------------------------------
    reg                                qd_init_busy_reg;
    reg  [                   QD_W-1:0] qd_init_idx_reg;
    wire                               fl_s_valid;
    wire                               fl_s_ready;
    wire [                   QD_W-1:0] fl_s_data;
    wire                               fl_m_valid;
    wire                               fl_m_ready;
    wire [                   QD_W-1:0] fl_m_data;
    wire [                     QD_W:0] fl_level;
    wire [$clog2(QD_HEAD_DEPTH+1)-1:0] hd_level;

    assign fl_s_valid = qd_init_busy_reg || s_qd_release_valid;
    assign fl_s_data  = qd_init_busy_reg ? qd_init_idx_reg : s_qd_release_idx;

    always @(posedge clk) begin
        if (rst) begin
            qd_init_busy_reg <= 1'b1;
            qd_init_idx_reg  <= QD_FIRST;
        end else if (qd_init_busy_reg && fl_s_ready) begin
            qd_init_idx_reg <= qd_init_idx_reg + 1'b1;
            if (qd_init_idx_reg == QD_LAST) begin
                qd_init_busy_reg <= 1'b0;
            end
        end
    end

    omr_fifo_sync #(
        .WIDTH(QD_W),
        .DEPTH(CTX_QDS)
    ) u_qd_free_list (
        .clk    (clk),
        .rst    (rst),
        .s_valid(fl_s_valid),
        .s_ready(fl_s_ready),
        .s_data (fl_s_data),
        .m_valid(fl_m_valid),
        .m_ready(fl_m_ready),
        .m_data (fl_m_data),
        .level  (fl_level)
    );

    // The lookup decision pops this flop FIFO, never the RAM free list directly.
    omr_fifo_sync #(
        .WIDTH(QD_W),
        .DEPTH(QD_HEAD_DEPTH)
    ) u_qd_head (
        .clk    (clk),
        .rst    (rst),
        .s_valid(fl_m_valid),
        .s_ready(fl_m_ready),
        .s_data (fl_m_data),
        .m_valid(qd_avail),
        .m_ready(qd_take),
        .m_data (qd_free_idx),
        .level  (hd_level)
    );

    assign init_done = mq_init_done && !qd_init_busy_reg;

    // ---------------------------------------------------------------------------------------------
    // Spill controller: requests in the spill queue (or on their way back), one sent at a time
    // ---------------------------------------------------------------------------------------------
    reg  [CNT_W-1:0] spill_count_reg;
    reg              spill_busy_reg;
    wire             spill_job_valid;

    // While the spill queue is active only spilled requests take descriptors or table entries,
    // and only one is on its way back, so what is free when it is sent is still free when it is
    // decided.
    assign spill_job_valid = (spill_count_reg != {CNT_W{1'b0}}) && !spill_busy_reg &&
        bmt_free_any && qd_avail && !s_job_valid;
    assign spill_active = (spill_count_reg != {CNT_W{1'b0}});

    always @(posedge clk) begin
        if (rst) begin
            spill_count_reg <= {CNT_W{1'b0}};
            spill_busy_reg  <= 1'b0;
        end else begin
            if (spill_inc && !spill_done) begin
                spill_count_reg <= spill_count_reg + 1'b1;
            end else if (spill_done && !spill_inc) begin
                spill_count_reg <= spill_count_reg - 1'b1;
            end
            if (spill_job_valid) begin
                spill_busy_reg <= 1'b1;
            end else if (spill_done) begin
                spill_busy_reg <= 1'b0;
            end
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Drain jobs: the lookup's, else a spill queue job of one request
    // ---------------------------------------------------------------------------------------------
    wire job_valid;
    wire job_ready;
    wire [QD_W+CNT_W-1:0] job_data;
    wire [$clog2(CTX_ROB_ENTRIES+1)-1:0] job_level;
    wire job_s_valid = s_job_valid || spill_job_valid;
    wire [QD_W+CNT_W-1:0] job_s_data = s_job_valid ? {s_job_count, s_job_qid} : {CNT_ONE, QD_SPILL};

    omr_fifo_sync #(
        .WIDTH(QD_W + CNT_W),
        .DEPTH(CTX_ROB_ENTRIES)
    ) u_job_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(job_s_valid),
        .s_ready(s_job_ready),
        .s_data (job_s_data),
        .m_valid(job_valid),
        .m_ready(job_ready),
        .m_data (job_data),
        .level  (job_level)
    );

    // ---------------------------------------------------------------------------------------------
    // Drain engine: one dequeue per cycle while the re-injection FIFO has room reserved
    // ---------------------------------------------------------------------------------------------
    reg              cur_valid_reg;
    reg  [CNT_W-1:0] cur_left_reg;
    reg  [ RL_W-1:0] inflight_reg;
    wire [ RL_W-1:0] ri_level;
    wire             room = ({1'b0, ri_level} + {1'b0, inflight_reg}) < {1'b0, REINJ_FULL};
    wire             deq_take = deq_valid && deq_ready;
    wire             last_take = deq_take && (cur_left_reg == CNT_ONE);

    assign deq_valid = cur_valid_reg && room;
    // The next job loads in the cycle its predecessor issues its last dequeue.
    assign job_ready = !cur_valid_reg || last_take;

    always @(posedge clk) begin
        if (rst) begin
            cur_valid_reg <= 1'b0;
        end else if (job_valid && job_ready) begin
            cur_valid_reg <= 1'b1;
        end else if (last_take) begin
            cur_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (job_valid && job_ready) begin
            cur_qid_reg  <= job_data[QD_W-1:0];
            cur_left_reg <= job_data[QD_W+:CNT_W];
        end else if (deq_take) begin
            cur_left_reg <= cur_left_reg - 1'b1;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            inflight_reg <= {RL_W{1'b0}};
        end else if (deq_take && !rsp_valid) begin
            inflight_reg <= inflight_reg + 1'b1;
        end else if (rsp_valid && !deq_take) begin
            inflight_reg <= inflight_reg - 1'b1;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Re-injection FIFO
    // ---------------------------------------------------------------------------------------------
    wire              ri_s_ready;
    wire [  RI_W-1:0] ri_m_data;
    wire [QREQ_W-1:0] ri_req;

    omr_fifo_sync #(
        .WIDTH(RI_W),
        .DEPTH(REINJ_DEPTH)
    ) u_reinj_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(rsp_valid && !rsp_empty),
        .s_ready(ri_s_ready),
        .s_data ({rsp_data, rsp_qid == QD_SPILL}),
        .m_valid(m_reinj_valid),
        .m_ready(m_reinj_ready),
        .m_data (ri_m_data),
        .level  (ri_level)
    );

    assign m_reinj_spill  = ri_m_data[0];
    assign ri_req         = ri_m_data[1+:QREQ_W];
    assign m_reinj_qpn    = ri_req[Q_QPN+:QPN_W];
    assign m_reinj_client = ri_req[Q_CLIENT+:CL_W];
    assign m_reinj_tag    = ri_req[Q_TAG+:TAGC_W];
    assign m_reinj_write  = ri_req[Q_WRITE];
    assign m_reinj_wr_op  = ri_req[Q_WR_OP+:`OMR_CTX_OP_W];
    assign m_reinj_wmask  = ri_req[Q_WMASK+:WORDS];
    assign m_reinj_slot   = ri_req[Q_SLOT+:SLOT_W];

    // Observed by the bound checker only: the FIFO always has room, no dequeue finds its queue
    // empty, the cell count never runs out.
    wire unused_status = ri_s_ready ^ rsp_empty ^ (^mq_free_count) ^ (^job_level) ^
        (^fl_level) ^ (^hd_level);

endmodule

`default_nettype wire
