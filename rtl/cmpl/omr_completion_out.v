// omr_completion_out: write-out side of the completion unit: the DMA completion write client
// shared by CQEs and asynchronous event queue entries, interrupt moderation, the event queue and
// the CQ error status.
// Write sharing: the CQE output queue head and the event queue's entry write head take turns
// (round robin at each entry); the chosen head stays selected until written, so a presented
// request never changes. An event queue entry raises cfg_aeq_vector when its write completes
// (the queue's own vector, moderated like the CQ vectors); a CQE raises its CQ's vector.
// Events a (CQ overflow or invalid CQ, from the context stage) and the QP error events (s_qpevt)
// enter the event queue; CQE write error responses add code 3 with the CQN. A CQE head is
// presented only while the event queue has a place for the write error event it may raise
// (b_room; the place is taken when the head is written): a CQE head without it lets the
// event queue's entry writes go first, which free places.
// Latency: a CQE head to its write request one cycle (omr_completion_wr); write response to
// irq two cycles.
`default_nettype none
`include "omr_defs.vh"

module omr_completion_out #(
    // DMA data width (128, 256 or 512)
    parameter DATA_W     = 512,
    // Outstanding writes of the client (2 or more); as many write error events may wait
    parameter MAX_WR_OUT = 32,
    // Event queue entries (2 to 63)
    parameter AEQ_DEPTH  = 16,
    // CQ number bits (1 to 16)
    parameter CQN_W      = 10
) (
    // Clock and reset
    input  wire                       clk,
    input  wire                       rst,
    // CQE writes, output queue head {cqn, irq_en, vector, addr, cqe}
    input  wire                       s_cqe_valid,
    output wire                       s_cqe_ready,
    input  wire [     `OMR_CQN_W-1:0] s_cqe_cqn,
    input  wire                       s_cqe_irq_en,
    input  wire [                2:0] s_cqe_vector,
    input  wire [    `OMR_ADDR_W-1:0] s_cqe_addr,
    input  wire [     `OMR_CQE_W-1:0] s_cqe_data,
    // CQ events of the context stage {code, id}
    input  wire                       cq_evt_valid,
    input  wire [               31:0] cq_evt_data,
    output wire                       cq_evt_room,
    input  wire [                1:0] cq_err_set,
    input  wire [     `OMR_CQN_W-1:0] cq_err_cqn,
    // QP error events
    input  wire                       s_qpevt_valid,
    output wire                       s_qpevt_ready,
    input  wire [               15:0] s_qpevt_qpn,
    input  wire [     `OMR_CQS_W-1:0] s_qpevt_cause,
    input  wire [                7:0] s_qpevt_code,
    // DMA completion write client
    output wire                       m_wr_req_valid,
    input  wire                       m_wr_req_ready,
    output wire [    `OMR_ADDR_W-1:0] m_wr_req_addr,
    output wire [ `OMR_DMA_LEN_W-1:0] m_wr_req_len,
    output wire [ `OMR_DMA_TAG_W-1:0] m_wr_req_tag,
    output wire                       m_wr_data_valid,
    input  wire                       m_wr_data_ready,
    output wire [         DATA_W-1:0] m_wr_data_data,
    output wire                       m_wr_data_last,
    input  wire                       s_wr_rsp_valid,
    output wire                       s_wr_rsp_ready,
    input  wire [ `OMR_DMA_TAG_W-1:0] s_wr_rsp_tag,
    input  wire                       s_wr_rsp_err,
    // Configuration
    input  wire [ `OMR_NUM_IRQ*8-1:0] cfg_irq_mod_count,
    input  wire [`OMR_NUM_IRQ*16-1:0] cfg_irq_mod_timer,
    input  wire [               15:0] cfg_irq_mod_tick,
    input  wire [   `OMR_NUM_IRQ-1:0] cfg_irq_enable,
    input  wire [   `OMR_NUM_IRQ-1:0] cfg_irq_clear,
    input  wire                       cfg_aeq_pop,
    input  wire                       cfg_aeq_clear_lost,
    input  wire [                2:0] cfg_cq_err_clear,
    input  wire                       cfg_aeq_en,
    input  wire [    `OMR_ADDR_W-1:5] cfg_aeq_base,
    input  wire [                3:0] cfg_aeq_log_size,
    input  wire [                2:0] cfg_aeq_vector,
    input  wire [  `OMR_CQ_IDX_W-1:0] cfg_aeq_ci,
    input  wire                       cfg_aeq_reset,
    // Status
    output wire [   `OMR_NUM_IRQ-1:0] sts_irq_status,
    output wire                       sts_aeq_valid,
    output wire [               31:0] sts_aeq_data,
    output wire [                5:0] sts_aeq_count,
    output wire                       sts_aeq_lost,
    output wire [  `OMR_CQ_IDX_W-1:0] sts_aeq_pi,
    output wire                       sts_aeq_ovf,
    output wire                       sts_aeq_wr_err,
    output wire [                2:0] sts_cq_err,
    output wire [     `OMR_CQN_W-1:0] sts_cq_err_cqn,
    // Level interrupts
    output wire [   `OMR_NUM_IRQ-1:0] irq,
    // Events: write error response of a CQE, interrupt fired, event queued; the write head is
    // an event queue entry (for the bound checker)
    output wire                       wr_err_valid,
    output wire                       evt_fire,
    output wire                       evt_queued,
    output wire                       head_aeq
);

    // ---------------------------------------------------------------------------------------------
    // Write sharing between CQEs and event queue entries
    // ---------------------------------------------------------------------------------------------
    wire                   aeqw_valid;
    wire                   aeqw_ready;
    wire [`OMR_ADDR_W-1:0] aeqw_addr;
    wire [ `OMR_CQE_W-1:0] aeqw_data;
    wire                   head_ready;
    wire                   b_room;
    reg                    sel_aeq_reg;
    reg                    sel_aeq_next;

    // b_room only rises while a CQE head is presented (places return, the head's is taken at
    // its pop), so a presented CQE request never changes
    wire                   cqe_valid = s_cqe_valid && b_room;
    wire                   head_valid = sel_aeq_reg ? aeqw_valid : cqe_valid;
    wire                   other_valid = sel_aeq_reg ? cqe_valid : aeqw_valid;
    wire                   head_pop = head_valid && head_ready;

    // The selection moves only while nothing is presented or as the head is written
    always @* begin
        sel_aeq_next = sel_aeq_reg;
        if ((!head_valid || head_pop) && other_valid) begin
            sel_aeq_next = !sel_aeq_reg;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            sel_aeq_reg <= 1'b0;
        end else begin
            sel_aeq_reg <= sel_aeq_next;
        end
    end

    assign s_cqe_ready = !sel_aeq_reg && head_ready;
    assign aeqw_ready  = sel_aeq_reg && head_ready;
    assign head_aeq    = sel_aeq_reg;

    // ---------------------------------------------------------------------------------------------
    // Write-out, interrupts, event queue
    // ---------------------------------------------------------------------------------------------
    wire                  done_valid;
    wire                  done_irq_en;
    wire [           2:0] done_vector;
    wire                  done_aeq;
    wire [`OMR_CQN_W-1:0] wr_err_cqn;
    wire                  aeqw_err;

    omr_completion_wr #(
        .DATA_W (DATA_W),
        .MAX_OUT(MAX_WR_OUT)
    ) u_wr (
        .clk            (clk),
        .rst            (rst),
        .s_cqe_valid    (head_valid),
        .s_cqe_ready    (head_ready),
        .s_cqe_cqn      (sel_aeq_reg ? {`OMR_CQN_W{1'b0}} : s_cqe_cqn),
        .s_cqe_irq_en   (sel_aeq_reg || s_cqe_irq_en),
        .s_cqe_vector   (sel_aeq_reg ? cfg_aeq_vector : s_cqe_vector),
        .s_cqe_addr     (sel_aeq_reg ? aeqw_addr : s_cqe_addr),
        .s_cqe_data     (sel_aeq_reg ? aeqw_data : s_cqe_data),
        .s_cqe_aeq      (sel_aeq_reg),
        .m_wr_req_valid (m_wr_req_valid),
        .m_wr_req_ready (m_wr_req_ready),
        .m_wr_req_addr  (m_wr_req_addr),
        .m_wr_req_len   (m_wr_req_len),
        .m_wr_req_tag   (m_wr_req_tag),
        .m_wr_data_valid(m_wr_data_valid),
        .m_wr_data_ready(m_wr_data_ready),
        .m_wr_data_data (m_wr_data_data),
        .m_wr_data_last (m_wr_data_last),
        .s_wr_rsp_valid (s_wr_rsp_valid),
        .s_wr_rsp_ready (s_wr_rsp_ready),
        .s_wr_rsp_tag   (s_wr_rsp_tag),
        .s_wr_rsp_err   (s_wr_rsp_err),
        .done_valid     (done_valid),
        .done_irq_en    (done_irq_en),
        .done_vector    (done_vector),
        .done_aeq       (done_aeq),
        .err_valid      (wr_err_valid),
        .err_cqn        (wr_err_cqn),
        .aeq_err_valid  (aeqw_err)
    );

    omr_completion_irq u_irq (
        .clk              (clk),
        .rst              (rst),
        .done_valid       (done_valid && done_irq_en),
        .done_vector      (done_vector),
        .cfg_irq_mod_count(cfg_irq_mod_count),
        .cfg_irq_mod_timer(cfg_irq_mod_timer),
        .cfg_irq_mod_tick (cfg_irq_mod_tick),
        .cfg_irq_enable   (cfg_irq_enable),
        .cfg_irq_clear    (cfg_irq_clear),
        .sts_irq_status   (sts_irq_status),
        .irq              (irq),
        .evt_fire         (evt_fire)
    );

    wire [ 2:0] err_set = {wr_err_valid, cq_err_set};
    wire [15:0] err_cqn = (cq_err_set != 2'd0) ? cq_err_cqn : wr_err_cqn;
    // A CQE write starts at its head's pop and ends at its write response
    wire        cqe_start = s_cqe_valid && s_cqe_ready;
    wire        cqe_ok = done_valid && !done_aeq;

    omr_completion_aeq #(
        .DEPTH  (AEQ_DEPTH),
        .CQN_W  (CQN_W),
        .B_DEPTH(MAX_WR_OUT)
    ) u_aeq (
        .clk               (clk),
        .rst               (rst),
        .a_valid           (cq_evt_valid),
        .a_data            (cq_evt_data),
        .a_room            (cq_evt_room),
        .b_valid           (wr_err_valid),
        .b_cqn             (wr_err_cqn[CQN_W-1:0]),
        .b_start           (cqe_start),
        .b_done            (cqe_ok),
        .b_room            (b_room),
        .s_qp_valid        (s_qpevt_valid),
        .s_qp_ready        (s_qpevt_ready),
        .s_qp_qpn          (s_qpevt_qpn),
        .s_qp_cause        (s_qpevt_cause),
        .s_qp_code         (s_qpevt_code),
        .err_set           (err_set),
        .err_cqn           (err_cqn),
        .cfg_aeq_en        (cfg_aeq_en),
        .cfg_aeq_base      (cfg_aeq_base),
        .cfg_aeq_log_size  (cfg_aeq_log_size),
        .cfg_aeq_ci        (cfg_aeq_ci),
        .cfg_aeq_reset     (cfg_aeq_reset),
        .m_aeqw_valid      (aeqw_valid),
        .m_aeqw_ready      (aeqw_ready),
        .m_aeqw_addr       (aeqw_addr),
        .m_aeqw_data       (aeqw_data),
        .aeqw_err          (aeqw_err),
        .cfg_aeq_pop       (cfg_aeq_pop),
        .cfg_aeq_clear_lost(cfg_aeq_clear_lost),
        .cfg_cq_err_clear  (cfg_cq_err_clear),
        .sts_aeq_valid     (sts_aeq_valid),
        .sts_aeq_data      (sts_aeq_data),
        .sts_aeq_count     (sts_aeq_count),
        .sts_aeq_lost      (sts_aeq_lost),
        .sts_aeq_pi        (sts_aeq_pi),
        .sts_aeq_ovf       (sts_aeq_ovf),
        .sts_aeq_wr_err    (sts_aeq_wr_err),
        .sts_cq_err        (sts_cq_err),
        .sts_cq_err_cqn    (sts_cq_err_cqn),
        .evt_queued        (evt_queued)
    );

endmodule

`default_nettype wire
