// omr_completion: completion unit. Holds the CQ contexts (base, log size, producer and consumer
// index, overflow flag, vector, interrupt enable, enabled) of NUM_CQ CQs in RAM, takes send and
// receive CQE requests, writes each 32-byte CQE (owner bit = 1 on the ring's first pass) through
// the DMA completion write client, moderates the eight interrupt vectors, keeps the
// asynchronous error event queue (on chip, or a ring in DRAM: omr_completion_aeq) and runs the
// QP error path (omr_completion_qperr): QP error reports of five units set the QP's error state
// through the context cache client port, queue one asynchronous event and send one flush to the
// requester ACK handling per error episode.
// Ordering: receive CQEs wait in their own queue until scatter_done_seq reaches their wait_seq
// (16-bit modular compare), so their message's payload writes have their responses; send CQEs
// have a separate queue and never wait behind them. A full CQ drops the CQE (never overwrites),
// sets the CQ's overflow flag and reports it (CQ_ERR, event queue on the first overflow).
// Pipeline: S0 arbitration (CQ command > send/receive CQE round robin) and context RAM read, S1
// check and context update (RAM write, one-deep bypass for back-to-back requests to one CQ), S2
// CQE address and image into the output queue; credits reserved at S0 keep S1/S2 free of stalls.
// One CQE per cycle. Commands (cqcmd) create, read (answered on cqrsp), destroy, set consumer
// index. After reset an init walk clears every context (NUM_CQ cycles); init_done then rises.
// evt[7:0]: 0 send CQE written, 1 receive CQE written, 2 CQE dropped (CQ full), 3 CQE dropped
// (CQ invalid or disabled), 4 CQE write error response, 5 interrupt fired, 6 asynchronous event
// queued, 7 cycle with the head receive CQE waiting for scatter_done_seq.
`default_nettype none
`include "omr_defs.vh"

module omr_completion #(
    parameter CONFIG     = `OMR_CFG_ENCLOSURE_100G,
    parameter NUM_CQ     = `OMR_CFG_SEL(CONFIG, 1024, 16),
    parameter CQN_W      = `OMR_CFG_SEL(CONFIG, 10, 4),
    parameter QPN_W      = `OMR_CFG_SEL(CONFIG, 14, 6),
    parameter DATA_W     = `OMR_CFG_SEL(CONFIG, 512, 128),
    parameter MAX_WR_OUT = `OMR_CFG_SEL(CONFIG, 32, 8),
    parameter SCQE_DEPTH = 4,
    parameter RCQE_DEPTH = 16,
    parameter AEQ_DEPTH  = 16,
    parameter NUM_QPERR  = `OMR_QPERR_NUM_SRC
) (
    // Clock and reset
    input  wire                            clk,
    input  wire                            rst,
    // Send CQE requests (requester ACK handling)
    input  wire                            s_scqe_valid,
    output wire                            s_scqe_ready,
    input  wire [          `OMR_CQN_W-1:0] s_scqe_cqn,
    input  wire [               QPN_W-1:0] s_scqe_qpn,
    input  wire [         `OMR_WRID_W-1:0] s_scqe_wr_id,
    input  wire [      `OMR_MSG_LEN_W-1:0] s_scqe_byte_len,
    input  wire [          `OMR_IMM_W-1:0] s_scqe_imm,
    input  wire [                     7:0] s_scqe_op,
    input  wire [          `OMR_CQS_W-1:0] s_scqe_status,
    input  wire [                     7:0] s_scqe_flags,
    input  wire [      `OMR_SEG_IDX_W-1:0] s_scqe_wqe_idx,
    input  wire [                    15:0] s_scqe_wait_seq,
    // Receive CQE requests (responder)
    input  wire                            s_rcqe_valid,
    output wire                            s_rcqe_ready,
    input  wire [          `OMR_CQN_W-1:0] s_rcqe_cqn,
    input  wire [               QPN_W-1:0] s_rcqe_qpn,
    input  wire [         `OMR_WRID_W-1:0] s_rcqe_wr_id,
    input  wire [      `OMR_MSG_LEN_W-1:0] s_rcqe_byte_len,
    input  wire [          `OMR_IMM_W-1:0] s_rcqe_imm,
    input  wire [                     7:0] s_rcqe_op,
    input  wire [          `OMR_CQS_W-1:0] s_rcqe_status,
    input  wire [                     7:0] s_rcqe_flags,
    input  wire [      `OMR_SEG_IDX_W-1:0] s_rcqe_wqe_idx,
    input  wire [                    15:0] s_rcqe_wait_seq,
    // Completed scatter write requests (DMA engine), modulo 2^16
    input  wire [                    15:0] scatter_done_seq,
    // CQ commands from the register file and answers to read commands
    input  wire                            s_cqcmd_valid,
    output wire                            s_cqcmd_ready,
    input  wire [                     1:0] s_cqcmd_op,
    input  wire [               CQN_W-1:0] s_cqcmd_cqn,
    input  wire [         `OMR_ADDR_W-1:0] s_cqcmd_base,
    input  wire [                     3:0] s_cqcmd_log_size,
    input  wire [                     2:0] s_cqcmd_vector,
    input  wire                            s_cqcmd_irq_en,
    input  wire [       `OMR_CQ_IDX_W-1:0] s_cqcmd_ci,
    output wire                            m_cqrsp_valid,
    input  wire                            m_cqrsp_ready,
    output wire [       `OMR_CQ_IDX_W-1:0] m_cqrsp_pi,
    output wire [       `OMR_CQ_IDX_W-1:0] m_cqrsp_ci,
    output wire                            m_cqrsp_enabled,
    output wire                            m_cqrsp_overflow,
    output wire                            m_cqrsp_irq_en,
    output wire [                     3:0] m_cqrsp_log_size,
    output wire [                     2:0] m_cqrsp_vector,
    // DMA completion write client
    output wire                            m_wr_req_valid,
    input  wire                            m_wr_req_ready,
    output wire [         `OMR_ADDR_W-1:0] m_wr_req_addr,
    output wire [      `OMR_DMA_LEN_W-1:0] m_wr_req_len,
    output wire [      `OMR_DMA_TAG_W-1:0] m_wr_req_tag,
    output wire                            m_wr_data_valid,
    input  wire                            m_wr_data_ready,
    output wire [              DATA_W-1:0] m_wr_data_data,
    output wire                            m_wr_data_last,
    input  wire                            s_wr_rsp_valid,
    output wire                            s_wr_rsp_ready,
    input  wire [      `OMR_DMA_TAG_W-1:0] s_wr_rsp_tag,
    input  wire                            s_wr_rsp_err,
    // QP error reports, source i at bits [i*W +: W] (order of OMR_QPERR_*)
    input  wire [           NUM_QPERR-1:0] s_qperr_valid,
    output wire [           NUM_QPERR-1:0] s_qperr_ready,
    input  wire [     NUM_QPERR*QPN_W-1:0] s_qperr_qpn,
    input  wire [NUM_QPERR*`OMR_CQS_W-1:0] s_qperr_status,
    // QP notice (register file qpcfg stream, observed): closes the QP's error episode; the reset
    // or init state ends the QP's error reports and flushes held in the unit
    input  wire                            s_qpcfg_valid,
    input  wire [               QPN_W-1:0] s_qpcfg_qpn,
    input  wire [          `OMR_QPS_W-1:0] s_qpcfg_state,
    // Context cache client port (error state writes; no reads)
    output wire                            m_ctx_req_valid,
    input  wire                            m_ctx_req_ready,
    output wire [               QPN_W-1:0] m_ctx_req_qpn,
    output wire                            m_ctx_req_write,
    output wire [       `OMR_CTX_OP_W-1:0] m_ctx_req_op,
    output wire [      `OMR_CTX_WORDS-1:0] m_ctx_req_wmask,
    output wire [          `OMR_CTX_W-1:0] m_ctx_req_wdata,
    output wire [      `OMR_CTX_TAG_W-1:0] m_ctx_req_tag,
    // Flush requests to the requester ACK handling
    output wire                            m_flush_valid,
    input  wire                            m_flush_ready,
    output wire [               QPN_W-1:0] m_flush_qpn,
    output wire [          `OMR_CQS_W-1:0] m_flush_status,
    // Interrupt, event queue and error status configuration from the register file
    input  wire [      `OMR_NUM_IRQ*8-1:0] cfg_irq_mod_count,
    input  wire [     `OMR_NUM_IRQ*16-1:0] cfg_irq_mod_timer,
    input  wire [                    15:0] cfg_irq_mod_tick,
    input  wire [        `OMR_NUM_IRQ-1:0] cfg_irq_enable,
    input  wire [        `OMR_NUM_IRQ-1:0] cfg_irq_clear,
    input  wire                            cfg_aeq_pop,
    input  wire                            cfg_aeq_clear_lost,
    input  wire [                     2:0] cfg_cq_err_clear,
    input  wire                            cfg_aeq_en,
    input  wire [         `OMR_ADDR_W-1:5] cfg_aeq_base,
    input  wire [                     3:0] cfg_aeq_log_size,
    input  wire [                     2:0] cfg_aeq_vector,
    input  wire [       `OMR_CQ_IDX_W-1:0] cfg_aeq_ci,
    input  wire                            cfg_aeq_reset,
    // Status to the register file
    output wire [        `OMR_NUM_IRQ-1:0] sts_irq_status,
    output wire                            sts_aeq_valid,
    output wire [                    31:0] sts_aeq_data,
    output wire [                     5:0] sts_aeq_count,
    output wire                            sts_aeq_lost,
    output wire [       `OMR_CQ_IDX_W-1:0] sts_aeq_pi,
    output wire                            sts_aeq_ovf,
    output wire                            sts_aeq_wr_err,
    output wire [                     2:0] sts_cq_err,
    output wire [          `OMR_CQN_W-1:0] sts_cq_err_cqn,
    // Level interrupts
    output wire [        `OMR_NUM_IRQ-1:0] irq,
    // Initialization done, events
    output wire                            init_done,
    output wire [     `OMR_EVT_UNIT_W-1:0] evt
);

    // Output queue between the CQ context pipeline and the write-out
    localparam OUT_DEPTH = 4;
    localparam OUT_W = `OMR_CQN_W + 1 + 3 + `OMR_ADDR_W + `OMR_CQE_W;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks (the CQ and queue parameters are checked in omr_completion_cq)
    // ---------------------------------------------------------------------------------------------
    generate
        if ((CONFIG != `OMR_CFG_ENCLOSURE_100G) && (CONFIG != `OMR_CFG_BOOT_25G)) begin : g_bad_cfg
            omr_param_error_completion_config u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // CQ context pipeline: input queues, S0 to S2, CQ context RAM, init walk
    // ---------------------------------------------------------------------------------------------
    wire                   s2_valid;
    wire [ `OMR_CQN_W-1:0] s2_cqn;
    wire                   s2_irq_en;
    wire [            2:0] s2_vector;
    wire [`OMR_ADDR_W-1:0] s2_addr;
    wire [ `OMR_CQE_W-1:0] s2_cqe;
    wire                   out_pop;
    wire                   cq_evt_valid;
    wire [           31:0] cq_evt_data;
    wire                   cq_evt_room;
    wire [            1:0] cq_err_set;
    wire [ `OMR_CQN_W-1:0] cq_err_cqn;
    wire [            4:0] evt_cq;

    omr_completion_cq #(
        .NUM_CQ    (NUM_CQ),
        .CQN_W     (CQN_W),
        .QPN_W     (QPN_W),
        .SCQE_DEPTH(SCQE_DEPTH),
        .RCQE_DEPTH(RCQE_DEPTH),
        .OUT_DEPTH (OUT_DEPTH)
    ) u_cq (
        .clk             (clk),
        .rst             (rst),
        .s_scqe_valid    (s_scqe_valid),
        .s_scqe_ready    (s_scqe_ready),
        .s_scqe_cqn      (s_scqe_cqn),
        .s_scqe_qpn      (s_scqe_qpn),
        .s_scqe_wr_id    (s_scqe_wr_id),
        .s_scqe_byte_len (s_scqe_byte_len),
        .s_scqe_imm      (s_scqe_imm),
        .s_scqe_op       (s_scqe_op),
        .s_scqe_status   (s_scqe_status),
        .s_scqe_flags    (s_scqe_flags),
        .s_scqe_wqe_idx  (s_scqe_wqe_idx),
        .s_scqe_wait_seq (s_scqe_wait_seq),
        .s_rcqe_valid    (s_rcqe_valid),
        .s_rcqe_ready    (s_rcqe_ready),
        .s_rcqe_cqn      (s_rcqe_cqn),
        .s_rcqe_qpn      (s_rcqe_qpn),
        .s_rcqe_wr_id    (s_rcqe_wr_id),
        .s_rcqe_byte_len (s_rcqe_byte_len),
        .s_rcqe_imm      (s_rcqe_imm),
        .s_rcqe_op       (s_rcqe_op),
        .s_rcqe_status   (s_rcqe_status),
        .s_rcqe_flags    (s_rcqe_flags),
        .s_rcqe_wqe_idx  (s_rcqe_wqe_idx),
        .s_rcqe_wait_seq (s_rcqe_wait_seq),
        .scatter_done_seq(scatter_done_seq),
        .s_cqcmd_valid   (s_cqcmd_valid),
        .s_cqcmd_ready   (s_cqcmd_ready),
        .s_cqcmd_op      (s_cqcmd_op),
        .s_cqcmd_cqn     (s_cqcmd_cqn),
        .s_cqcmd_base    (s_cqcmd_base),
        .s_cqcmd_log_size(s_cqcmd_log_size),
        .s_cqcmd_vector  (s_cqcmd_vector),
        .s_cqcmd_irq_en  (s_cqcmd_irq_en),
        .s_cqcmd_ci      (s_cqcmd_ci),
        .m_cqrsp_valid   (m_cqrsp_valid),
        .m_cqrsp_ready   (m_cqrsp_ready),
        .m_cqrsp_pi      (m_cqrsp_pi),
        .m_cqrsp_ci      (m_cqrsp_ci),
        .m_cqrsp_enabled (m_cqrsp_enabled),
        .m_cqrsp_overflow(m_cqrsp_overflow),
        .m_cqrsp_irq_en  (m_cqrsp_irq_en),
        .m_cqrsp_log_size(m_cqrsp_log_size),
        .m_cqrsp_vector  (m_cqrsp_vector),
        .m_img_valid     (s2_valid),
        .m_img_cqn       (s2_cqn),
        .m_img_irq_en    (s2_irq_en),
        .m_img_vector    (s2_vector),
        .m_img_addr      (s2_addr),
        .m_img_cqe       (s2_cqe),
        .out_pop         (out_pop),
        .evt_room        (cq_evt_room),
        .cq_evt_valid    (cq_evt_valid),
        .cq_evt_data     (cq_evt_data),
        .cq_err_set      (cq_err_set),
        .cq_err_cqn      (cq_err_cqn),
        .init_done       (init_done),
        .evt_cq          (evt_cq)
    );

    wire                           out_valid;
    wire [              OUT_W-1:0] out_data;
    wire                           out_ready;
    wire                           out_fifo_ready;
    wire [$clog2(OUT_DEPTH+1)-1:0] out_level;

    omr_fifo_sync #(
        .WIDTH(OUT_W),
        .DEPTH(OUT_DEPTH)
    ) u_out_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s2_valid),
        .s_ready(out_fifo_ready),
        .s_data ({s2_cqn, s2_irq_en, s2_vector, s2_addr, s2_cqe}),
        .m_valid(out_valid),
        .m_ready(out_ready),
        .m_data (out_data),
        .level  (out_level)
    );

    assign out_pop = out_valid && out_ready;

    // The credit guarantees room (out_fifo_ready, checked by the bound checker)
    wire                  unused_out = ^{out_fifo_ready, out_level};

    // ---------------------------------------------------------------------------------------------
    // QP error path
    // ---------------------------------------------------------------------------------------------
    wire                  qpevt_valid;
    wire                  qpevt_ready;
    wire [          15:0] qpevt_qpn;
    wire [`OMR_CQS_W-1:0] qpevt_cause;
    wire [           7:0] qpevt_code;
    wire                  qperr_absorbed;
    wire                  qperr_ended;

    omr_completion_qperr #(
        .NUM_SRC(NUM_QPERR),
        .QPN_W  (QPN_W)
    ) u_qperr (
        .clk            (clk),
        .rst            (rst),
        .s_qperr_valid  (s_qperr_valid),
        .s_qperr_ready  (s_qperr_ready),
        .s_qperr_qpn    (s_qperr_qpn),
        .s_qperr_status (s_qperr_status),
        .s_qpcfg_valid  (s_qpcfg_valid),
        .s_qpcfg_qpn    (s_qpcfg_qpn),
        .s_qpcfg_state  (s_qpcfg_state),
        .m_ctx_req_valid(m_ctx_req_valid),
        .m_ctx_req_ready(m_ctx_req_ready),
        .m_ctx_req_qpn  (m_ctx_req_qpn),
        .m_ctx_req_write(m_ctx_req_write),
        .m_ctx_req_op   (m_ctx_req_op),
        .m_ctx_req_wmask(m_ctx_req_wmask),
        .m_ctx_req_wdata(m_ctx_req_wdata),
        .m_ctx_req_tag  (m_ctx_req_tag),
        .m_evt_valid    (qpevt_valid),
        .m_evt_ready    (qpevt_ready),
        .m_evt_qpn      (qpevt_qpn),
        .m_evt_cause    (qpevt_cause),
        .m_evt_code     (qpevt_code),
        .m_flush_valid  (m_flush_valid),
        .m_flush_ready  (m_flush_ready),
        .m_flush_qpn    (m_flush_qpn),
        .m_flush_status (m_flush_status),
        .evt_absorbed   (qperr_absorbed),
        .evt_ended      (qperr_ended)
    );

    // An absorbed report and a report or flush ended by a QP notice are counted by the bound
    // checker only (the event bits are all in use)
    wire unused_absorbed = qperr_absorbed || qperr_ended;

    // ---------------------------------------------------------------------------------------------
    // Write-out, interrupts, event queue
    // ---------------------------------------------------------------------------------------------
    wire wr_err_valid;
    wire evt_fire;
    wire evt_queued;
    wire head_aeq;

    omr_completion_out #(
        .DATA_W    (DATA_W),
        .MAX_WR_OUT(MAX_WR_OUT),
        .AEQ_DEPTH (AEQ_DEPTH),
        .CQN_W     (CQN_W)
    ) u_out (
        .clk               (clk),
        .rst               (rst),
        .s_cqe_valid       (out_valid),
        .s_cqe_ready       (out_ready),
        .s_cqe_cqn         (out_data[OUT_W-1-:16]),
        .s_cqe_irq_en      (out_data[OUT_W-17]),
        .s_cqe_vector      (out_data[OUT_W-18-:3]),
        .s_cqe_addr        (out_data[`OMR_CQE_W+:`OMR_ADDR_W]),
        .s_cqe_data        (out_data[`OMR_CQE_W-1:0]),
        .cq_evt_valid      (cq_evt_valid),
        .cq_evt_data       (cq_evt_data),
        .cq_evt_room       (cq_evt_room),
        .cq_err_set        (cq_err_set),
        .cq_err_cqn        (cq_err_cqn),
        .s_qpevt_valid     (qpevt_valid),
        .s_qpevt_ready     (qpevt_ready),
        .s_qpevt_qpn       (qpevt_qpn),
        .s_qpevt_cause     (qpevt_cause),
        .s_qpevt_code      (qpevt_code),
        .m_wr_req_valid    (m_wr_req_valid),
        .m_wr_req_ready    (m_wr_req_ready),
        .m_wr_req_addr     (m_wr_req_addr),
        .m_wr_req_len      (m_wr_req_len),
        .m_wr_req_tag      (m_wr_req_tag),
        .m_wr_data_valid   (m_wr_data_valid),
        .m_wr_data_ready   (m_wr_data_ready),
        .m_wr_data_data    (m_wr_data_data),
        .m_wr_data_last    (m_wr_data_last),
        .s_wr_rsp_valid    (s_wr_rsp_valid),
        .s_wr_rsp_ready    (s_wr_rsp_ready),
        .s_wr_rsp_tag      (s_wr_rsp_tag),
        .s_wr_rsp_err      (s_wr_rsp_err),
        .cfg_irq_mod_count (cfg_irq_mod_count),
        .cfg_irq_mod_timer (cfg_irq_mod_timer),
        .cfg_irq_mod_tick  (cfg_irq_mod_tick),
        .cfg_irq_enable    (cfg_irq_enable),
        .cfg_irq_clear     (cfg_irq_clear),
        .cfg_aeq_pop       (cfg_aeq_pop),
        .cfg_aeq_clear_lost(cfg_aeq_clear_lost),
        .cfg_cq_err_clear  (cfg_cq_err_clear),
        .cfg_aeq_en        (cfg_aeq_en),
        .cfg_aeq_base      (cfg_aeq_base),
        .cfg_aeq_log_size  (cfg_aeq_log_size),
        .cfg_aeq_vector    (cfg_aeq_vector),
        .cfg_aeq_ci        (cfg_aeq_ci),
        .cfg_aeq_reset     (cfg_aeq_reset),
        .sts_irq_status    (sts_irq_status),
        .sts_aeq_valid     (sts_aeq_valid),
        .sts_aeq_data      (sts_aeq_data),
        .sts_aeq_count     (sts_aeq_count),
        .sts_aeq_lost      (sts_aeq_lost),
        .sts_aeq_pi        (sts_aeq_pi),
        .sts_aeq_ovf       (sts_aeq_ovf),
        .sts_aeq_wr_err    (sts_aeq_wr_err),
        .sts_cq_err        (sts_cq_err),
        .sts_cq_err_cqn    (sts_cq_err_cqn),
        .irq               (irq),
        .wr_err_valid      (wr_err_valid),
        .evt_fire          (evt_fire),
        .evt_queued        (evt_queued),
        .head_aeq          (head_aeq)
    );

    // The head selection is observed by the bound checker only
    wire unused_head_aeq = head_aeq;

    // ---------------------------------------------------------------------------------------------
    // Events (registered)
    // ---------------------------------------------------------------------------------------------
    reg [`OMR_EVT_UNIT_W-1:0] evt_reg;
    wire [`OMR_EVT_UNIT_W-1:0] evt_next = {
        evt_cq[4], evt_queued, evt_fire, wr_err_valid, evt_cq[3:0]
    };

    always @(posedge clk) begin
        if (rst) begin
            evt_reg <= {`OMR_EVT_UNIT_W{1'b0}};
        end else begin
            evt_reg <= evt_next;
        end
    end

    assign evt = evt_reg;

endmodule

`default_nettype wire
