// omr_completion_aeq: asynchronous error event queue and CQ error status of the completion unit.
// Events {code[7:0], id[23:0]} come from three sources: a (the CQ context pipeline) is taken at
// once, b (CQE write error responses: code 3, id = CQN) waits in a B_DEPTH-entry queue for the
// next free cycle, c (the QP error path, a valid/ready stream with its code; id = {cause[7:0],
// qpn[15:0]}) is taken when neither a nor b pushes. All enter a DEPTH-entry queue.
// cfg_aeq_en 0: the queue is the destination; firmware reads the head (sts_aeq_valid, _data) and
// pops it (cfg_aeq_pop). An event that finds it full, a QP error too, is lost (sts_aeq_lost).
// cfg_aeq_en 1: the queue stages events for a ring of 2^cfg_aeq_log_size 32-byte entries at
// cfg_aeq_base (aligned to its size: address = base ORed with the slot). The head takes the slot
// of the producer index sts_aeq_pi (owner bit 1 on the first pass, flipping on each pass) into a
// one-entry write register and leaves on m_aeqw, written through the DMA write client like a
// CQE; a head that finds the ring full (pi - cfg_aeq_ci >= size) is not written and sets
// sts_aeq_ovf. No event is lost while the ring has room: a QP error waits for queue room, a is
// given room by a_room (the CQ pipeline issues a CQE only while two entries are free), and b by
// a credit: a CQE write starts (b_start) only while b_room says its b queue has a place for the
// event it may raise; the place returns at its success response (b_done) or when its event
// leaves the b queue.
// cfg_aeq_clear_lost clears lost, ovf and wr_err; cfg_aeq_reset (a write of the ring
// configuration) sets the producer index to 0.
// CQ error status: sticky bits {write_err, invalid, overflow} with the CQN of the latest, set by
// err_set pulses, cleared by cfg_cq_err_clear (write 1 to clear; a set in the same cycle wins).
`default_nettype none
`include "omr_defs.vh"

module omr_completion_aeq #(
    // Event queue entries (2 to 63): the on-chip destination, or the ring's staging queue
    parameter DEPTH   = 16,
    // CQ number bits of a write error event (1 to 16)
    parameter CQN_W   = 10,
    // Write error events that may wait (2 or more): CQE writes in flight, the write client's
    // outstanding limit
    parameter B_DEPTH = 32
) (
    // Clock and reset
    input  wire                     clk,
    input  wire                     rst,
    // Source a: a CQ event {code, id}
    input  wire                     a_valid,
    input  wire [             31:0] a_data,
    // Room for an event of source a in the cycle after this one (gates the CQ pipeline's issue)
    output wire                     a_room,
    // Source b: a CQE write error response (its CQN)
    input  wire                     b_valid,
    input  wire [        CQN_W-1:0] b_cqn,
    // Source b's credit: a CQE write started (it may end in a b event), a CQE write ended
    // without error (it raises none); b_room: a CQE write may start (a register)
    input  wire                     b_start,
    input  wire                     b_done,
    output wire                     b_room,
    // Source c: QP error events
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
    localparam B_LEVEL_W = $clog2(B_DEPTH + 1);
    localparam [B_LEVEL_W-1:0] B_FULL = B_DEPTH[B_LEVEL_W-1:0];
    localparam [B_LEVEL_W-1:0] B_ONE = 1;
    localparam [B_LEVEL_W-1:0] B_TWO = 2;
    localparam EV_W = 32;
    localparam [7:0] CODE_CQE_WRITE_ERR = 8'd3;
    localparam IDX_W = `OMR_CQ_IDX_W;
    localparam BASE_W = `OMR_ADDR_W - 5;

    generate
        if ((DEPTH < 2) || (DEPTH > 63)) begin : g_bad_depth
            omr_param_error_completion_aeq_depth u_error ();
        end
        if ((CQN_W < 1) || (CQN_W > 16)) begin : g_bad_cqn_w
            omr_param_error_completion_aeq_cqn_w u_error ();
        end
        if (B_DEPTH < 2) begin : g_bad_b_depth
            omr_param_error_completion_aeq_b_depth u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Source b queue and its credit, push selection (a > b > QP errors)
    // ---------------------------------------------------------------------------------------------
    // Every event enters the DEPTH-entry queue. With the ring disabled the queue is the
    // destination: an event that finds it full is lost (a QP error is taken and lost, so the QP
    // error path never waits for firmware). With the ring enabled the queue only stages events
    // for the ring write, so an event waits for room instead: a QP error by its handshake, b in
    // its queue, and a never finds the queue full, since the CQ pipeline issues a CQE only
    // while two entries are free (a_room: the CQE raises its event the cycle after its issue,
    // and one other push may come first).
    // The b queue never overflows: b_cnt counts the CQE writes started and not yet ended plus
    // the events in the b queue, each write raises at most one event, and a write starts only
    // while b_cnt is below B_DEPTH. A write's error response moves its place from the writes
    // to the queue (b_cnt unchanged); its success response or its event's pop frees it. The b
    // queue drains into the event queue, which drains by ring writes that never wait for b_room
    // (omr_completion_out: a CQE head without room is not presented), so no cycle closes.
    reg [B_LEVEL_W-1:0] b_cnt_reg;
    reg [B_LEVEL_W-1:0] b_cnt_next;
    wire b_q_valid;
    wire [CQN_W-1:0] b_q_cqn;
    wire b_q_ready;
    wire [B_LEVEL_W-1:0] b_q_level;
    wire fifo_ready;
    wire push_b = !a_valid && b_q_valid;
    wire push_qp = !a_valid && !b_q_valid && s_qp_valid;
    wire [EV_W-1:0] b_event = {CODE_CQE_WRITE_ERR, 8'd0, {(16 - CQN_W) {1'b0}}, b_q_cqn};
    wire [   EV_W-1:0] push_data = a_valid ? a_data :
        (b_q_valid ? b_event : {s_qp_code, s_qp_cause, s_qp_qpn});
    // b and QP errors are taken when the queue has room, or at once on chip (lost if full)
    wire take_b = push_b && (fifo_ready || !cfg_aeq_en);
    wire take_qp = push_qp && (fifo_ready || !cfg_aeq_en);
    wire push_valid = a_valid || take_b || take_qp;
    wire push_lost = push_valid && !fifo_ready;

    assign s_qp_ready = take_qp;

    omr_fifo_sync #(
        .WIDTH(CQN_W),
        .DEPTH(B_DEPTH)
    ) u_b_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(b_valid),
        .s_ready(b_q_ready),
        .s_data (b_cqn),
        .m_valid(b_q_valid),
        .m_ready(take_b),
        .m_data (b_q_cqn),
        .level  (b_q_level)
    );

    // The credit guarantees room (b_q_ready, checked by the queue's bound checker)
    wire unused_b_q = ^{b_q_ready, b_q_level};

    always @* begin
        b_cnt_next = b_cnt_reg;
        case ({
            b_start, b_done, take_b
        })
            3'b100:  b_cnt_next = b_cnt_reg + B_ONE;
            3'b010:  b_cnt_next = b_cnt_reg - B_ONE;
            3'b001:  b_cnt_next = b_cnt_reg - B_ONE;
            3'b011:  b_cnt_next = b_cnt_reg - B_TWO;
            3'b111:  b_cnt_next = b_cnt_reg - B_ONE;
            default: b_cnt_next = b_cnt_reg;
        endcase
    end

    always @(posedge clk) begin
        if (rst) begin
            b_cnt_reg <= {B_LEVEL_W{1'b0}};
        end else begin
            b_cnt_reg <= b_cnt_next;
        end
    end

    assign b_room = (b_cnt_reg != B_FULL);

    // ---------------------------------------------------------------------------------------------
    // Event queue: the destination on chip (ring disabled), the ring's staging queue otherwise
    // ---------------------------------------------------------------------------------------------
    wire [LEVEL_W-1:0] level;
    wire               fifo_valid;
    wire               fifo_pop;
    wire [   EV_W-1:0] fifo_m_data;
    wire               fifo_push = push_valid && fifo_ready;
    localparam [LEVEL_W-1:0] ROOM_LEVEL = DEPTH - 2;

    omr_fifo_sync #(
        .WIDTH(EV_W),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(fifo_push),
        .s_ready(fifo_ready),
        .s_data (push_data),
        .m_valid(fifo_valid),
        .m_ready(fifo_pop),
        .m_data (fifo_m_data),
        .level  (level)
    );

    assign sts_aeq_valid = fifo_valid && !cfg_aeq_en;
    assign sts_aeq_data  = fifo_m_data;
    // The level is a register: two entries free now leave one for the event of a CQE issued now
    assign a_room        = !cfg_aeq_en || (level <= ROOM_LEVEL);

    // ---------------------------------------------------------------------------------------------
    // Ring in DRAM: slot, full check, entry write register (fed by the queue head)
    // ---------------------------------------------------------------------------------------------
    reg  [IDX_W-1:0] pi_reg;
    wire [IDX_W-1:0] ring_size = {{(IDX_W - 1) {1'b0}}, 1'b1} << cfg_aeq_log_size;
    wire [IDX_W-1:0] ring_used = pi_reg - cfg_aeq_ci;
    wire             ring_full = (ring_used >= ring_size);
    reg              wq_valid_reg;
    wire             wq_ready = !wq_valid_reg || m_aeqw_ready;
    wire             ring_head = fifo_valid && cfg_aeq_en;
    // The head leaves when the write register is free; a full ring drops it (not written, ovf
    // set), so no unread entry is overwritten
    wire             ring_drop = ring_head && ring_full;
    wire             ring_write = ring_head && !ring_full && wq_ready;
    wire [IDX_W-1:0] slot = pi_reg & (ring_size - 1'b1);
    wire             owner = !pi_reg[cfg_aeq_log_size];

    assign fifo_pop = cfg_aeq_en ? (ring_drop || ring_write) : cfg_aeq_pop;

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
            wq_event_reg <= fifo_m_data;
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
            if (push_lost) begin
                lost_reg <= 1'b1;
            end else if (cfg_aeq_clear_lost) begin
                lost_reg <= 1'b0;
            end
            if (ring_drop) begin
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

    assign sts_aeq_count  = cfg_aeq_en ? 6'd0 : {{(6 - LEVEL_W) {1'b0}}, level};
    assign sts_aeq_lost   = lost_reg;
    assign sts_aeq_ovf    = ovf_reg;
    assign sts_aeq_wr_err = wr_err_reg;
    // Queued: an entry in the on-chip queue, or an entry written to the ring
    assign evt_queued     = cfg_aeq_en ? ring_write : fifo_push;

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
