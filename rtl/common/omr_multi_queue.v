// omr_multi_queue: dynamic multi-queue, NUM_QUEUES logical FIFOs kept as linked lists of cells
// in one shared buffer of NUM_CELLS cells, with a free list (JingZhao: A Framework for Rapid
// NIC Prototyping, section 4.1.3 and appendix A). Cell data, next pointers and per-queue state
// are in omr_ram_1r1w RAMs; the free list is an omr_fifo_sync of cell indices plus a counter of
// never-used cells. The enqueue side owns tail, an epoch bit and the first cell of a refilled
// queue; the dequeue side owns head, an epoch bit and an "emptied" flag. A queue is empty when
// the two epoch bits are equal; head = tail is its last cell. One enqueue and one dequeue
// request per cycle, any queues, back to back on one queue; same-cycle enqueue and dequeue are
// ordered enqueue first. Hazards: state read one cycle before use is overridden by the requests
// accepted two (enqueue) or three (dequeue) cycles before; a next pointer written in the cycle
// it is read is bypassed. Next-pointer RAM output -> head mux -> RAM read address is the loop.
// PEEK = 1 adds a head look-up: s_deq_qid gets one more bit at the top; with it set the request
// returns the head's data and emptiness and leaves the queue unchanged (PEEK = 0: as before).
// Dequeue response: m_deq_* DEQ_LATENCY = 2 cycles after acceptance, in request order, no
// backpressure, m_deq_qid repeats the request word; m_deq_empty = 1: the queue was empty
// (m_deq_data undefined). s_enq_ready is low while no cell is free; free_count counts freed
// cells at once. RAM ports idle while rst is high; then an init walk of NUM_QUEUES cycles
// clears the per-queue state, with both readys and init_done low until it completes.
`default_nettype none

module omr_multi_queue #(
    parameter integer NUM_QUEUES = 16,
    parameter integer NUM_CELLS  = 64,
    parameter integer WIDTH      = 32,
    // 1: the dequeue request word has a look-up bit above the queue number (see the header)
    parameter integer PEEK       = 0
) (
    // Clock and reset
    input  wire                               clk,
    input  wire                               rst,
    // Enqueue request
    input  wire                               s_enq_valid,
    output wire                               s_enq_ready,
    input  wire [     $clog2(NUM_QUEUES)-1:0] s_enq_qid,
    input  wire [                  WIDTH-1:0] s_enq_data,
    // Dequeue request
    input  wire                               s_deq_valid,
    output wire                               s_deq_ready,
    input  wire [$clog2(NUM_QUEUES)+PEEK-1:0] s_deq_qid,
    // Dequeue response
    output wire                               m_deq_valid,
    output wire [$clog2(NUM_QUEUES)+PEEK-1:0] m_deq_qid,
    output wire [                  WIDTH-1:0] m_deq_data,
    output wire                               m_deq_empty,
    // Status
    output wire [  $clog2(NUM_CELLS + 1)-1:0] free_count,
    output wire                               init_done
);

    localparam integer QID_W = $clog2(NUM_QUEUES);
    localparam integer CELL_W = $clog2(NUM_CELLS);
    localparam integer CNT_W = $clog2(NUM_CELLS + 1);
    localparam integer DEQ_LATENCY = 2;
    // Enqueue-side state word: {tail cell, enqueue epoch}
    localparam integer ES_W = CELL_W + 1;
    // Dequeue-side state word: {head cell, dequeue epoch, emptied}
    localparam integer DS_W = CELL_W + 2;
    localparam [31:0] NUM_CELLS_32 = NUM_CELLS;
    localparam [31:0] LAST_QID_32 = NUM_QUEUES - 1;
    localparam [CNT_W-1:0] CELLS_TOTAL = NUM_CELLS_32[CNT_W-1:0];
    localparam [QID_W-1:0] LAST_QID = LAST_QID_32[QID_W-1:0];
    localparam [DS_W-1:0] DS_INIT = 1;

    // Parameter checks
    generate
        if (NUM_QUEUES < 2) begin : g_bad_num_queues
            omr_param_error_multi_queue_num_queues_lt_2 u_error ();
        end
        if (NUM_CELLS < 2) begin : g_bad_num_cells
            omr_param_error_multi_queue_num_cells_lt_2 u_error ();
        end
        if (WIDTH < 1) begin : g_bad_width
            omr_param_error_multi_queue_width_lt_1 u_error ();
        end
        if ((PEEK != 0) && (PEEK != 1)) begin : g_bad_peek
            omr_param_error_multi_queue_peek u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------
    // Declarations
    // ---------------------------------------------------------------------------------------
    // Init walk
    reg                            init_done_reg;
    reg                            init_done_next;
    reg  [              QID_W-1:0] init_qid_reg;
    reg  [              QID_W-1:0] init_qid_next;
    // Cell allocation
    reg  [              CNT_W-1:0] fresh_count_reg;
    reg  [              CNT_W-1:0] fresh_count_next;
    reg  [              CNT_W-1:0] free_count_reg;
    reg  [              CNT_W-1:0] free_count_next;
    wire                           fresh_avail;
    wire [             CELL_W-1:0] alloc_cell;
    wire                           free_pop_valid;
    wire                           free_pop_ready;
    wire [             CELL_W-1:0] free_pop_cell;
    wire                           free_push_valid;
    wire                           free_push_ready;
    wire [             CELL_W-1:0] free_push_cell;
    wire [$clog2(NUM_CELLS+1)-1:0] free_fifo_level;
    wire                           enq_fire;
    wire                           deq_fire;
    // deq_valid_pipe_reg[k]: a dequeue request is in stage k + 1
    reg  [        DEQ_LATENCY-1:0] deq_valid_pipe_reg;
    // Stage 1 (state read back from RAM, hazards resolved, enqueue commits)
    reg                            e1_valid_reg;
    reg  [              QID_W-1:0] e1_qid_reg;
    reg  [             CELL_W-1:0] e1_cell_reg;
    reg                            e1_hit_e2_reg;
    reg                            e1_hit_d2_reg;
    reg                            e1_hit_d3_reg;
    wire                           d1_valid;
    wire [              QID_W-1:0] deq_qid;
    wire                           deq_peek;
    reg  [              QID_W-1:0] d1_qid_reg;
    reg                            d1_peek_reg;
    reg                            d1_hit_e1_reg;
    reg                            d1_hit_e2_reg;
    reg                            d1_hit_d2_reg;
    reg                            d1_hit_d3_reg;
    reg  [             CELL_W-1:0] e1_tail;
    reg                            e1_enq_epoch;
    reg                            e1_deq_epoch;
    wire                           e1_empty;
    wire                           e1_enq_epoch_next;
    reg  [             CELL_W-1:0] d1_tail;
    reg                            d1_enq_epoch;
    reg  [             CELL_W-1:0] d1_first_cell;
    reg  [             CELL_W-1:0] d1_head_cell;
    reg                            d1_deq_epoch;
    reg                            d1_emptied;
    wire                           d1_pop;
    wire                           d1_last;
    wire [             CELL_W-1:0] d1_head;
    wire                           d1_bypass;
    // Stage 2 (dequeue: data and next pointer back from RAM, dequeue commits)
    reg  [             CELL_W-1:0] e2_cell_reg;
    reg                            e2_enq_epoch_reg;
    reg                            e2_empty_reg;
    wire                           d2_valid;
    reg                            d2_pop_reg;
    reg  [              QID_W-1:0] d2_qid_reg;
    reg                            d2_peek_reg;
    reg                            d2_found_reg;
    reg                            d2_last_reg;
    reg                            d2_deq_epoch_reg;
    reg  [             CELL_W-1:0] d2_head_reg;
    reg                            d2_bypass_reg;
    reg  [             CELL_W-1:0] d2_bypass_cell_reg;
    wire [             CELL_W-1:0] d2_next_cell;
    // Stage 3 (dequeue results written to RAM in the previous cycle)
    reg                            d3_pop_reg;
    reg                            d3_deq_epoch_reg;
    reg                            d3_last_reg;
    reg  [             CELL_W-1:0] d3_next_cell_reg;
    // RAM ports
    wire [               ES_W-1:0] es_rd_data;
    wire [               ES_W-1:0] ec_rd_data;
    wire [             CELL_W-1:0] ef_rd_data;
    wire [               DS_W-1:0] ds_rd_data;
    wire                           dc_rd_data;
    wire [             CELL_W-1:0] next_rd_data;
    wire                           es_wr_en;
    wire [              QID_W-1:0] es_wr_qid;
    wire [               ES_W-1:0] es_wr_data;
    wire                           ef_wr_en;
    wire                           ds_wr_en;
    wire [              QID_W-1:0] ds_wr_qid;
    wire [               DS_W-1:0] ds_wr_data;
    wire                           dc_wr_data;
    wire                           next_wr_en;
    wire                           data_rd_en;
    wire                           ram_on;

    // ---------------------------------------------------------------------------------------
    // Init walk: make every queue empty (equal epoch bits) and emptied
    // ---------------------------------------------------------------------------------------
    always @* begin
        init_done_next = init_done_reg;
        init_qid_next  = init_qid_reg;
        if (!init_done_reg) begin
            init_qid_next  = init_qid_reg + 1'b1;
            init_done_next = (init_qid_reg == LAST_QID);
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            init_done_reg <= 1'b0;
            init_qid_reg  <= {QID_W{1'b0}};
        end else begin
            init_done_reg <= init_done_next;
            init_qid_reg  <= init_qid_next;
        end
    end

    assign init_done   = init_done_reg;

    // ---------------------------------------------------------------------------------------
    // Stage 0: acceptance and cell allocation
    // ---------------------------------------------------------------------------------------
    // A cell comes from the recycled free list first, else from the never-used cells.
    assign fresh_avail = (fresh_count_reg != CELLS_TOTAL);
    assign alloc_cell  = free_pop_valid ? free_pop_cell : fresh_count_reg[CELL_W-1:0];
    assign s_enq_ready = init_done_reg & (free_pop_valid | fresh_avail);
    assign s_deq_ready = init_done_reg;
    assign enq_fire    = s_enq_valid & s_enq_ready;
    assign deq_fire    = s_deq_valid & s_deq_ready;

    // Queue number and look-up bit of the dequeue request
    assign deq_qid     = s_deq_qid[QID_W-1:0];
    generate
        if (PEEK != 0) begin : g_peek
            assign deq_peek = s_deq_qid[QID_W+PEEK-1];
        end else begin : g_no_peek
            assign deq_peek = 1'b0;
        end
    endgenerate
    assign free_pop_ready = enq_fire & free_pop_valid;

    always @* begin
        fresh_count_next = fresh_count_reg;
        if (enq_fire & ~free_pop_valid) begin
            fresh_count_next = fresh_count_reg + 1'b1;
        end
    end

    always @* begin
        free_count_next = free_count_reg;
        if (enq_fire & ~free_push_valid) begin
            free_count_next = free_count_reg - 1'b1;
        end else if (~enq_fire & free_push_valid) begin
            free_count_next = free_count_reg + 1'b1;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            fresh_count_reg <= {CNT_W{1'b0}};
            free_count_reg  <= CELLS_TOTAL;
        end else begin
            fresh_count_reg <= fresh_count_next;
            free_count_reg  <= free_count_next;
        end
    end

    assign free_count = free_count_reg;

    // Stage 1 request registers and same-queue compares against the requests ahead.
    // e1_hit_*: the new enqueue's queue equals that of the enqueue in stage 2 / dequeue in
    // stage 2 / dequeue in stage 3 by the time the new enqueue reaches stage 1.
    always @(posedge clk) begin
        if (rst) begin
            e1_valid_reg       <= 1'b0;
            deq_valid_pipe_reg <= {DEQ_LATENCY{1'b0}};
        end else begin
            e1_valid_reg       <= enq_fire;
            deq_valid_pipe_reg <= {deq_valid_pipe_reg[DEQ_LATENCY-2:0], deq_fire};
        end
    end

    assign d1_valid = deq_valid_pipe_reg[0];
    assign d2_valid = deq_valid_pipe_reg[DEQ_LATENCY-1];

    always @(posedge clk) begin
        if (enq_fire) begin
            e1_qid_reg    <= s_enq_qid;
            e1_cell_reg   <= alloc_cell;
            e1_hit_e2_reg <= e1_valid_reg & (s_enq_qid == e1_qid_reg);
            e1_hit_d2_reg <= d1_valid & (s_enq_qid == d1_qid_reg);
            e1_hit_d3_reg <= d2_valid & (s_enq_qid == d2_qid_reg);
        end
    end

    always @(posedge clk) begin
        if (deq_fire) begin
            d1_qid_reg    <= deq_qid;
            d1_peek_reg   <= deq_peek;
            d1_hit_e1_reg <= enq_fire & (deq_qid == s_enq_qid);
            d1_hit_e2_reg <= e1_valid_reg & (deq_qid == e1_qid_reg);
            d1_hit_d2_reg <= d1_valid & (deq_qid == d1_qid_reg);
            d1_hit_d3_reg <= d2_valid & (deq_qid == d2_qid_reg);
        end
    end

    // ---------------------------------------------------------------------------------------
    // Stage 1, enqueue: resolve tail and epoch bits, link the new cell
    // ---------------------------------------------------------------------------------------
    // Tail and enqueue epoch: the enqueue one cycle ahead committed while this one read RAM.
    always @* begin
        if (e1_hit_e2_reg) begin
            e1_tail      = e2_cell_reg;
            e1_enq_epoch = e2_enq_epoch_reg;
        end else begin
            {e1_tail, e1_enq_epoch} = es_rd_data;
        end
    end

    // Dequeue epoch: dequeues accepted one and two cycles ahead have not reached RAM yet.
    always @* begin
        if (e1_hit_d2_reg & d2_pop_reg) begin
            e1_deq_epoch = d2_deq_epoch_reg;
        end else if (e1_hit_d3_reg & d3_pop_reg) begin
            e1_deq_epoch = d3_deq_epoch_reg;
        end else begin
            e1_deq_epoch = dc_rd_data;
        end
    end

    assign e1_empty          = (e1_enq_epoch == e1_deq_epoch);
    assign e1_enq_epoch_next = e1_enq_epoch ^ e1_empty;

    // An enqueue to an empty queue records its cell as the first cell; otherwise it links the
    // cell behind the tail. The copy for the dequeue side gets the same word.
    assign es_wr_en          = e1_valid_reg | ~init_done_reg;
    assign es_wr_qid         = init_done_reg ? e1_qid_reg : init_qid_reg;
    assign es_wr_data        = init_done_reg ? {e1_cell_reg, e1_enq_epoch_next} : {ES_W{1'b0}};
    assign ef_wr_en          = e1_valid_reg & e1_empty;
    assign next_wr_en        = e1_valid_reg & ~e1_empty;

    // ---------------------------------------------------------------------------------------
    // Stage 1, dequeue: resolve head and emptiness, read data and next pointer
    // ---------------------------------------------------------------------------------------
    // Tail, enqueue epoch and first cell: the enqueue accepted with this dequeue (ordered first)
    // and the one a cycle ahead have not reached RAM yet.
    always @* begin
        if (d1_hit_e1_reg) begin
            d1_tail      = e1_cell_reg;
            d1_enq_epoch = e1_enq_epoch_next;
        end else if (d1_hit_e2_reg) begin
            d1_tail      = e2_cell_reg;
            d1_enq_epoch = e2_enq_epoch_reg;
        end else begin
            {d1_tail, d1_enq_epoch} = ec_rd_data;
        end
    end

    always @* begin
        if (d1_hit_e1_reg & e1_empty) begin
            d1_first_cell = e1_cell_reg;
        end else if (d1_hit_e2_reg & e2_empty_reg) begin
            d1_first_cell = e2_cell_reg;
        end else begin
            d1_first_cell = ef_rd_data;
        end
    end

    // Dequeue-side state: the dequeue one cycle ahead is in stage 2 (its next pointer arrives
    // from RAM now), the one two cycles ahead committed while this one read RAM.
    always @* begin
        if (d1_hit_d2_reg & d2_pop_reg) begin
            d1_head_cell = d2_next_cell;
            d1_deq_epoch = d2_deq_epoch_reg;
            d1_emptied   = d2_last_reg;
        end else if (d1_hit_d3_reg & d3_pop_reg) begin
            d1_head_cell = d3_next_cell_reg;
            d1_deq_epoch = d3_deq_epoch_reg;
            d1_emptied   = d3_last_reg;
        end else begin
            {d1_head_cell, d1_deq_epoch, d1_emptied} = ds_rd_data;
        end
    end

    assign d1_pop     = (d1_enq_epoch != d1_deq_epoch);
    // After the queue was emptied its head is the first cell enqueued since.
    assign d1_head    = d1_emptied ? d1_first_cell : d1_head_cell;
    // Cells of one queue are distinct: the head is the last cell when it is the tail.
    assign d1_last    = (d1_head == d1_tail);
    assign data_rd_en = d1_valid & d1_pop;
    // The next pointer being read is written in this cycle by the enqueue in stage 1.
    assign d1_bypass  = next_wr_en & (e1_tail == d1_head);

    // ---------------------------------------------------------------------------------------
    // Stage 2 registers
    // ---------------------------------------------------------------------------------------
    // d2_found_reg: the queue was not empty; d2_pop_reg: the head is removed (not a look-up).
    // A look-up commits nothing, so the hazard overrides of later requests skip it.
    always @(posedge clk) begin
        if (rst) begin
            d2_pop_reg   <= 1'b0;
            d2_found_reg <= 1'b0;
        end else begin
            d2_pop_reg   <= d1_valid & d1_pop & ~d1_peek_reg;
            d2_found_reg <= d1_valid & d1_pop;
        end
    end

    always @(posedge clk) begin
        if (e1_valid_reg) begin
            e2_cell_reg      <= e1_cell_reg;
            e2_enq_epoch_reg <= e1_enq_epoch_next;
            e2_empty_reg     <= e1_empty;
        end
    end

    always @(posedge clk) begin
        if (d1_valid) begin
            d2_qid_reg         <= d1_qid_reg;
            d2_peek_reg        <= d1_peek_reg;
            d2_last_reg        <= d1_last;
            d2_deq_epoch_reg   <= d1_deq_epoch ^ d1_last;
            d2_head_reg        <= d1_head;
            d2_bypass_reg      <= d1_bypass;
            d2_bypass_cell_reg <= e1_cell_reg;
        end
    end

    // ---------------------------------------------------------------------------------------
    // Stage 2, dequeue: commit head, epoch bit and emptied flag; free the cell; respond
    // ---------------------------------------------------------------------------------------
    assign d2_next_cell = d2_bypass_reg ? d2_bypass_cell_reg : next_rd_data;

    assign ds_wr_en = d2_pop_reg | ~init_done_reg;
    assign ds_wr_qid = init_done_reg ? d2_qid_reg : init_qid_reg;
    assign ds_wr_data = init_done_reg ? {d2_next_cell, d2_deq_epoch_reg, d2_last_reg} : DS_INIT;
    assign dc_wr_data = init_done_reg & d2_deq_epoch_reg;

    assign free_push_valid = d2_pop_reg;
    assign free_push_cell = d2_head_reg;

    assign m_deq_valid = d2_valid;
    assign m_deq_empty = ~d2_found_reg;

    generate
        if (PEEK != 0) begin : g_peek_rsp
            assign m_deq_qid = {d2_peek_reg, d2_qid_reg};
        end else begin : g_no_peek_rsp
            assign m_deq_qid = d2_qid_reg;
            // The look-up bit is constant 0 without PEEK
            wire unused_peek = d2_peek_reg;
        end
    endgenerate

    // ---------------------------------------------------------------------------------------
    // Stage 3 registers
    // ---------------------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst) begin
            d3_pop_reg <= 1'b0;
        end else begin
            d3_pop_reg <= d2_pop_reg;
        end
    end

    always @(posedge clk) begin
        if (d2_pop_reg) begin
            d3_deq_epoch_reg <= d2_deq_epoch_reg;
            d3_last_reg      <= d2_last_reg;
            d3_next_cell_reg <= d2_next_cell;
        end
    end

    // ---------------------------------------------------------------------------------------
    // RAMs
    // ---------------------------------------------------------------------------------------
    // Every RAM port is idle while rst is high: in the first reset cycle the pipeline registers
    // still hold power-up or pre-reset values (addresses possibly beyond the RAM depth), and the
    // RAMs have no reset of their own. The init walk starts when rst falls.
    assign ram_on = ~rst;

    // Enqueue state {tail, enqueue epoch}: read and written by the enqueue side.
    omr_ram_1r1w #(
        .WIDTH(ES_W),
        .DEPTH(NUM_QUEUES)
    ) u_enq_state_ram (
        .clk    (clk),
        .wr_en  (es_wr_en & ram_on),
        .wr_addr(es_wr_qid),
        .wr_data(es_wr_data),
        .rd_en  (enq_fire & ram_on),
        .rd_addr(s_enq_qid),
        .rd_data(es_rd_data)
    );

    // Copy of the enqueue state for the dequeue side.
    omr_ram_1r1w #(
        .WIDTH(ES_W),
        .DEPTH(NUM_QUEUES)
    ) u_enq_copy_ram (
        .clk    (clk),
        .wr_en  (es_wr_en & ram_on),
        .wr_addr(es_wr_qid),
        .wr_data(es_wr_data),
        .rd_en  (deq_fire & ram_on),
        .rd_addr(deq_qid),
        .rd_data(ec_rd_data)
    );

    // First cell enqueued into an empty queue: written by the enqueue side, read by dequeue.
    omr_ram_1r1w #(
        .WIDTH(CELL_W),
        .DEPTH(NUM_QUEUES)
    ) u_first_cell_ram (
        .clk    (clk),
        .wr_en  (ef_wr_en & ram_on),
        .wr_addr(e1_qid_reg),
        .wr_data(e1_cell_reg),
        .rd_en  (deq_fire & ram_on),
        .rd_addr(deq_qid),
        .rd_data(ef_rd_data)
    );

    // Dequeue state {head, dequeue epoch, emptied}: read and written by the dequeue side.
    omr_ram_1r1w #(
        .WIDTH(DS_W),
        .DEPTH(NUM_QUEUES)
    ) u_deq_state_ram (
        .clk    (clk),
        .wr_en  (ds_wr_en & ram_on),
        .wr_addr(ds_wr_qid),
        .wr_data(ds_wr_data),
        .rd_en  (deq_fire & ram_on),
        .rd_addr(deq_qid),
        .rd_data(ds_rd_data)
    );

    // Copy of the dequeue epoch for the enqueue side.
    omr_ram_1r1w #(
        .WIDTH(1),
        .DEPTH(NUM_QUEUES)
    ) u_deq_epoch_ram (
        .clk    (clk),
        .wr_en  (ds_wr_en & ram_on),
        .wr_addr(ds_wr_qid),
        .wr_data(dc_wr_data),
        .rd_en  (enq_fire & ram_on),
        .rd_addr(s_enq_qid),
        .rd_data(dc_rd_data)
    );

    // Next pointer of each cell.
    omr_ram_1r1w #(
        .WIDTH(CELL_W),
        .DEPTH(NUM_CELLS)
    ) u_next_ram (
        .clk    (clk),
        .wr_en  (next_wr_en & ram_on),
        .wr_addr(e1_tail),
        .wr_data(e1_cell_reg),
        .rd_en  (data_rd_en & ram_on),
        .rd_addr(d1_head),
        .rd_data(next_rd_data)
    );

    // Cell data, written when the enqueue is accepted.
    omr_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(NUM_CELLS)
    ) u_data_ram (
        .clk    (clk),
        .wr_en  (enq_fire & ram_on),
        .wr_addr(alloc_cell),
        .wr_data(s_enq_data),
        .rd_en  (data_rd_en & ram_on),
        .rd_addr(d1_head),
        .rd_data(m_deq_data)
    );

    // Recycled free cells. It never overflows: it holds at most NUM_CELLS cells.
    omr_fifo_sync #(
        .WIDTH(CELL_W),
        .DEPTH(NUM_CELLS)
    ) u_free_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(free_push_valid),
        .s_ready(free_push_ready),
        .s_data (free_push_cell),
        .m_valid(free_pop_valid),
        .m_ready(free_pop_ready),
        .m_data (free_pop_cell),
        .level  (free_fifo_level)
    );

    // free_push_ready and the FIFO level are checked by the bound assertions only.
    wire unused_free_fifo_status;

    assign unused_free_fifo_status = free_push_ready ^ (^free_fifo_level);

endmodule

`default_nettype wire
