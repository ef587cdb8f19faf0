// omr_sched_class_lists: the doorbell scheduler's ready lists, one per service class, linked
// through the QPs themselves. One next-pointer RAM of NUM_QP words of QPN_W bits (word q names
// the QP after QP q in its list); heads, tails and entry counts are flops. The caller queues a
// QP at most once at a time, so NUM_QP words always suffice and there is no free list.
// Enqueue (s_enq_*): never back-pressured; appends to class s_enq_cls and writes the old tail's
// next pointer. Dequeue (deq_valid, deq_cls): only for a class whose deq_ok bit is set; deq_qpn
// is that class's head (from the head flops, combinational on deq_cls). A dequeue that leaves
// entries behind reads the head's next pointer; the RAM's registered output is loaded into the
// head flop in the next cycle, during which that class's deq_ok is low (one dequeue per class
// every two cycles), so no path leads from the RAM's output to its address within a cycle.
// Hazard: an enqueue and a dequeue of a one-entry class in one cycle make the enqueued QP head
// and tail at once (the RAM would return the old word for a read of the word being written).
// Latency: an enqueue or dequeue in cycle t shows in nonempty and deq_ok in cycle t+1.
`default_nettype none

`include "omr_defs.vh"

module omr_sched_class_lists #(
    parameter NUM_QP = 16384,  // QPs, 2^QPN_W: words of the next-pointer RAM
    parameter QPN_W  = 14      // QPN width, 1 to 16
) (
    // Clock and reset
    input  wire                        clk,
    input  wire                        rst,
    // Enqueue at the tail of a class
    input  wire                        s_enq_valid,
    input  wire [    `OMR_CLASS_W-1:0] s_enq_cls,
    input  wire [           QPN_W-1:0] s_enq_qpn,
    // Dequeue from the head of a class
    input  wire                        deq_valid,
    input  wire [    `OMR_CLASS_W-1:0] deq_cls,
    output wire [           QPN_W-1:0] deq_qpn,
    // Per class: holds an entry; may be dequeued in this cycle
    output wire [`OMR_NUM_CLASSES-1:0] nonempty,
    output wire [`OMR_NUM_CLASSES-1:0] deq_ok
);

    localparam CLS_W = `OMR_CLASS_W;
    localparam NCLS = `OMR_NUM_CLASSES;
    localparam CNT_W = QPN_W + 1;
    localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};
    localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (NUM_QP != (1 << QPN_W)) begin : g_bad_num_qp
            omr_param_error_sched_class_lists_num_qp u_error ();
        end
        if (QPN_W < 1 || QPN_W > 16) begin : g_bad_qpn_w
            omr_param_error_sched_class_lists_qpn_w u_error ();
        end
        if (NCLS != (1 << CLS_W)) begin : g_bad_classes
            omr_param_error_sched_class_lists_classes u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Per-class heads, tails and counts, flattened for the selects (class c at [c*W +: W])
    // ---------------------------------------------------------------------------------------------
    wire [NCLS*QPN_W-1:0] head_flat;
    wire [NCLS*QPN_W-1:0] tail_flat;
    wire [NCLS*CNT_W-1:0] count_flat;
    wire [      NCLS-1:0] cls_zero;
    wire [      NCLS-1:0] cls_one;

    // A head load is pending in the cycle after a dequeue that left entries behind
    reg                   pend_valid_reg;
    reg  [     CLS_W-1:0] pend_cls_reg;
    wire [     QPN_W-1:0] next_rd_data;

    wire [     QPN_W-1:0] enq_tail = tail_flat[s_enq_cls*QPN_W+:QPN_W];
    wire                  enq_cls_zero = cls_zero[s_enq_cls];
    wire                  deq_cls_one = cls_one[deq_cls];

    assign deq_qpn = head_flat[deq_cls*QPN_W+:QPN_W];

    // ---------------------------------------------------------------------------------------------
    // Next-pointer RAM. The write goes to the tail of a non-empty class (an empty class's tail
    // flop is stale and may name a QP now queued elsewhere). With one entry and a dequeue in the
    // same cycle the old tail leaves its list, so its written pointer is never read.
    // ---------------------------------------------------------------------------------------------
    omr_ram_1r1w #(
        .WIDTH(QPN_W),
        .DEPTH(NUM_QP)
    ) u_next_ram (
        .clk    (clk),
        .wr_en  (s_enq_valid && !enq_cls_zero),
        .wr_addr(enq_tail),
        .wr_data(s_enq_qpn),
        .rd_en  (deq_valid),
        .rd_addr(deq_qpn),
        .rd_data(next_rd_data)
    );

    always @(posedge clk) begin
        if (rst) begin
            pend_valid_reg <= 1'b0;
        end else begin
            pend_valid_reg <= deq_valid && !deq_cls_one;
        end
    end

    always @(posedge clk) begin
        if (deq_valid) begin
            pend_cls_reg <= deq_cls;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Per class
    // ---------------------------------------------------------------------------------------------
    genvar c;
    generate
        for (c = 0; c < NCLS; c = c + 1) begin : g_cls
            localparam [CLS_W-1:0] CI = c;

            reg  [QPN_W-1:0] head_reg;
            reg  [QPN_W-1:0] tail_reg;
            reg  [CNT_W-1:0] count_reg;

            wire             enq = s_enq_valid && (s_enq_cls == CI);
            wire             deq = deq_valid && (deq_cls == CI);
            wire             load = pend_valid_reg && (pend_cls_reg == CI);
            // The enqueued QP becomes the head of an empty class, or of a one-entry class whose
            // entry leaves in the same cycle
            wire             enq_to_head = enq && (cls_zero[c] || (cls_one[c] && deq));

            assign head_flat[c*QPN_W+:QPN_W]  = head_reg;
            assign tail_flat[c*QPN_W+:QPN_W]  = tail_reg;
            assign count_flat[c*CNT_W+:CNT_W] = count_reg;
            assign cls_zero[c]                = (count_reg == CNT_ZERO);
            assign cls_one[c]                 = (count_reg == CNT_ONE);
            assign nonempty[c]                = !cls_zero[c];
            assign deq_ok[c]                  = !cls_zero[c] && !load;

            always @(posedge clk) begin
                if (rst) begin
                    count_reg <= CNT_ZERO;
                end else if (enq != deq) begin
                    count_reg <= enq ? (count_reg + CNT_ONE) : (count_reg - CNT_ONE);
                end
            end

            always @(posedge clk) begin
                if (enq_to_head) begin
                    head_reg <= s_enq_qpn;
                end else if (load) begin
                    head_reg <= next_rd_data;
                end
            end

            always @(posedge clk) begin
                if (enq) begin
                    tail_reg <= s_enq_qpn;
                end
            end
        end
    endgenerate

    // count_flat is kept for the bound checker
    wire unused_ok = &{1'b0, count_flat};

endmodule

`default_nettype wire
