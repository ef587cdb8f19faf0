// omr_completion_aeq: asynchronous error event queue and CQ error status of the completion unit.
// Events {code[7:0], id[23:0]} come from three sources: a (the CQ context pipeline) is taken at
// once, b (write responses) waits in a one-entry register for the next free cycle, c (the QP
// error path, a valid/ready stream with its code; id = {cause[7:0], qpn[15:0]}) is taken when
// neither a nor b pushes. With cfg_aeq_en 0 events go to an on-chip DEPTH-entry queue: firmware
// reads the head (sts_aeq_valid, sts_aeq_data) and removes it with cfg_aeq_pop.
// With cfg_aeq_en 1 events go to a ring of 2^cfg_aeq_log_size 32-byte entries in DRAM at
// cfg_aeq_base (aligned to the ring size, so the entry address is the base ORed with the slot):
// each event takes the slot of the producer index sts_aeq_pi (owner bit 1 on the first pass of
// the ring, flipping on each pass), waits in a one-entry write register (the slot is kept; the
// address is the base ORed with it) and leaves as a write on m_aeqw, which the completion unit
// writes through its DMA write client like a CQE, raising the queue's own vector when the write
// is complete. Overflow: an event that finds the ring full (pi - cfg_aeq_ci >= size) is not
// written (no entry is overwritten) and sets sts_aeq_ovf.
// An event that finds the on-chip queue or the write register full, or source b's register still
// occupied, is lost and sets sts_aeq_lost. cfg_aeq_clear_lost clears lost, ovf and wr_err;
// cfg_aeq_reset (a write of the ring configuration) sets the producer index to 0.
// CQ error status: sticky bits {write_err, invalid, overflow} with the CQN of the latest, set by
// err_set pulses, cleared by cfg_cq_err_clear (write 1 to clear; a set in the same cycle wins).
`default_nettype none
`include "omr_defs.vh"

module omr_completion_aeq #(
    parameter DEPTH = 16
) (
    // Clock and reset
    input  wire                     clk,
    input  wire                     rst,
    // Event sources: a_data, b_data {code, id}
    input  wire                     a_valid,
    input  wire [             31:0] a_data,
    input  wire                     b_valid,
    input  wire [             31:0] b_data,
    input  wire                     s_qp_valid,
    output wire                     s_qp_ready,
    input  wire [             15:0] s_qp_qpn,
    input  wire [   `OMR_CQS_W-1:0] s_qp_cause,
    input  wire [              7:0] s_qp_code,
    // CQ error status inputs
    input  wire [              2:0] err_set,
    input  wire [   `OMR_CQN_W-1:0] err_cqn,
    // Ring configuration
    input  wire                     cfg_aeq_en,
    input  wire [  `OMR_ADDR_W-1:5] cfg_aeq_base,
    input  wire [              3:0] cfg_aeq_log_size,
    input  wire [`OMR_CQ_IDX_W-1:0] cfg_aeq_ci,
    input  wire                     cfg_aeq_reset,
    // Entry writes to DRAM (queue head)
    output wire                     m_aeqw_valid,
    input  wire                     m_aeqw_ready,
    output wire [  `OMR_ADDR_W-1:0] m_aeqw_addr,
    output wire [   `OMR_CQE_W-1:0] m_aeqw_data,
    // An entry write got an error response
    input  wire                     aeqw_err,
    // Firmware access
    input  wire                     cfg_aeq_pop,
    input  wire                     cfg_aeq_clear_lost,
    input  wire [              2:0] cfg_cq_err_clear,
    output wire                     sts_aeq_valid,
    output wire [             31:0] sts_aeq_data,
    output wire [              5:0] sts_aeq_count,
    output wire                     sts_aeq_lost,
    output wire [`OMR_CQ_IDX_W-1:0] sts_aeq_pi,
    output wire                     sts_aeq_ovf,
    output wire                     sts_aeq_wr_err,
    output wire [              2:0] sts_cq_err,
    output wire [   `OMR_CQN_W-1:0] sts_cq_err_cqn,
    // Event: an entry was queued (on chip or in DRAM)
    output wire                     evt_queued
);

    localparam LEVEL_W = $clog2(DEPTH + 1);
    localparam EV_W = 32;
    localparam IDX_W = `OMR_CQ_IDX_W;
    localparam BASE_W = `OMR_ADDR_W - 5;

    generate
        if ((DEPTH < 2) || (DEPTH > 63)) begin : g_bad_depth
            omr_param_error_completion_aeq_depth u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Source b holding register and push selection (a > b > QP errors)
    // ---------------------------------------------------------------------------------------------
    reg b_pend_reg;
    reg b_pend_next;
    reg [31:0] b_data_reg;
    wire dst_ready;
    wire push_valid = a_valid || b_pend_reg || s_qp_valid;
    wire push_b = !a_valid && b_pend_reg;
    wire push_qp = !a_valid && !b_pend_reg && s_qp_valid;
    wire [EV_W-1:0] push_data = a_valid ? a_data :
        (b_pend_reg ? b_data_reg : {s_qp_code, s_qp_cause, s_qp_qpn});
    // A QP error waits for a free destination; a CQ event finding none is lost
    wire push_lost = (a_valid || b_pend_reg) && !dst_ready;
    wire b_lost = b_valid && b_pend_reg && !push_b;

    assign s_qp_ready = push_qp && dst_ready;

    always @* begin
        b_pend_next = b_pend_reg;
        if (b_valid) begin
            b_pend_next = 1'b1;
        end else if (push_b) begin
            b_pend_next = 1'b0;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            b_pend_reg <= 1'b0;
        end else begin
            b_pend_reg <= b_pend_next;
        end
    end

    // The held event is replaced only after it was pushed (or counted lost)
    always @(posedge clk) begin
        if (b_valid) begin
            b_data_reg <= b_data;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // On-chip queue (ring disabled)
    // ---------------------------------------------------------------------------------------------
    wire [LEVEL_W-1:0] level;
    wire               fifo_ready;
    wire [   EV_W-1:0] fifo_m_data;
    wire               fifo_push = push_valid && !cfg_aeq_en && fifo_ready;

    omr_fifo_sync #(
        .WIDTH(EV_W),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(fifo_push),
        .s_ready(fifo_ready),
        .s_data (push_data),
        .m_valid(sts_aeq_valid),
        .m_ready(cfg_aeq_pop),
        .m_data (fifo_m_data),
        .level  (level)
    );

    assign sts_aeq_data = fifo_m_data;

    // ---------------------------------------------------------------------------------------------
    // Ring in DRAM: slot, full check, entry write register
    // ---------------------------------------------------------------------------------------------
    reg  [IDX_W-1:0] pi_reg;
    wire [IDX_W-1:0] ring_size = {{(IDX_W - 1) {1'b0}}, 1'b1} << cfg_aeq_log_size;
    wire [IDX_W-1:0] ring_used = pi_reg - cfg_aeq_ci;
    wire             ring_full = (ring_used >= ring_size);
    reg              wq_valid_reg;
    wire             wq_ready = !wq_valid_reg || m_aeqw_ready;
    // A full ring drops the event (it is not written, ovf is set): the destination is free
    wire             ring_ready = ring_full || wq_ready;
    wire             ring_push = push_valid && cfg_aeq_en && ring_ready;
    wire             ring_write = ring_push && !ring_full;
    wire [IDX_W-1:0] slot = pi_reg & (ring_size - 1'b1);
    wire             owner = !pi_reg[cfg_aeq_log_size];

    assign dst_ready = cfg_aeq_en ? ring_ready : fifo_ready;

    always @(posedge clk) begin
        if (rst) begin
            pi_reg <= {IDX_W{1'b0}};
        end else if (cfg_aeq_reset) begin
            pi_reg <= {IDX_W{1'b0}};
        end else if (ring_write) begin
            pi_reg <= pi_reg + 1'b1;
        end
    end

    reg             wq_owner_reg;
    reg [ EV_W-1:0] wq_event_reg;
    reg [IDX_W-1:0] wq_slot_reg;

    always @(posedge clk) begin
        if (rst) begin
            wq_valid_reg <= 1'b0;
        end else if (wq_ready) begin
            wq_valid_reg <= ring_write;
        end
    end

    always @(posedge clk) begin
        if (ring_write) begin
            wq_owner_reg <= owner;
            wq_event_reg <= push_data;
            wq_slot_reg  <= slot;
        end
    end

    // Entry image: event word in bytes 0 to 3, owner bit at the CQE's position
    reg [`OMR_CQE_W-1:0] entry;

    always @* begin
        entry                          = {`OMR_CQE_W{1'b0}};
        entry[`OMR_AEQE_EVENT_LSB+:32] = wq_event_reg;
        entry[`OMR_AEQE_OWNER_LSB]     = wq_owner_reg;
    end

    wire [BASE_W-1:0] slot_ext = {{(BASE_W - IDX_W) {1'b0}}, wq_slot_reg};

    assign m_aeqw_valid = wq_valid_reg;
    assign m_aeqw_addr  = {cfg_aeq_base | slot_ext, 5'd0};
    assign m_aeqw_data  = entry;
    assign sts_aeq_pi   = pi_reg;

    // ---------------------------------------------------------------------------------------------
    // Sticky flags
    // ---------------------------------------------------------------------------------------------
    reg lost_reg;
    reg ovf_reg;
    reg wr_err_reg;

    always @(posedge clk) begin
        if (rst) begin
            lost_reg   <= 1'b0;
            ovf_reg    <= 1'b0;
            wr_err_reg <= 1'b0;
        end else begin
            if (push_lost || b_lost) begin
                lost_reg <= 1'b1;
            end else if (cfg_aeq_clear_lost) begin
                lost_reg <= 1'b0;
            end
            if (ring_push && ring_full) begin
                ovf_reg <= 1'b1;
            end else if (cfg_aeq_clear_lost) begin
                ovf_reg <= 1'b0;
            end
            if (aeqw_err) begin
                wr_err_reg <= 1'b1;
            end else if (cfg_aeq_clear_lost) begin
                wr_err_reg <= 1'b0;
            end
        end
    end

    assign sts_aeq_count  = {{(6 - LEVEL_W) {1'b0}}, level};
    assign sts_aeq_lost   = lost_reg;
    assign sts_aeq_ovf    = ovf_reg;
    assign sts_aeq_wr_err = wr_err_reg;
    assign evt_queued     = fifo_push || ring_write;

    // ---------------------------------------------------------------------------------------------
    // CQ error status
    // ---------------------------------------------------------------------------------------------
    reg [           2:0] err_reg;
    reg [`OMR_CQN_W-1:0] err_cqn_reg;

    always @(posedge clk) begin
        if (rst) begin
            err_reg     <= 3'd0;
            err_cqn_reg <= {`OMR_CQN_W{1'b0}};
        end else begin
            err_reg <= err_set | (err_reg & ~cfg_cq_err_clear);
            if (err_set != 3'd0) begin
                err_cqn_reg <= err_cqn;
            end
        end
    end

    assign sts_cq_err     = err_reg;
    assign sts_cq_err_cqn = err_cqn_reg;

endmodule

`default_nettype wire
