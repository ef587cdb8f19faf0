// omr_regfile_db: doorbell decoder of the register file. A write to a doorbell page
// (0x0400_0000 + qpn * 0x1000) at offset 0x0 is an SQ doorbell: it loads the db output register
// (qpn, sq_pi) towards the scheduler's doorbell FIFO and, in the same cycle, hands the QP command
// engine the write of sq_pi into context word 11 (sq_en); the doorbell is released (m_db_valid)
// only once the context cache has accepted that write (sq_ctx_pend low), so every unit the
// doorbell reaches reads the new sq_pi. Offset 0x8 is an RQ doorbell, handed to the QP command
// engine as a field write of word 11 (rq_pi).
// Backpressure: sq_hold is high while the output register holds a doorbell the scheduler has not
// taken (its FIFO is full, or the context write is pending); the register file then holds the
// write and its write response, so no doorbell is lost. The output register is refilled in the
// cycle it empties.
// Latency: the doorbell is on m_db one cycle after its context write is accepted (at least two
// cycles after the write is performed).
`default_nettype none
`include "omr_defs.vh"

module omr_regfile_db #(
    parameter QPN_W = 14
) (
    // Clock and reset
    input  wire                      clk,
    input  wire                      rst,
    // Doorbell write (performed this cycle), decoded by the register file
    input  wire                      sq_db_en,
    input  wire                      rq_db_en,
    input  wire [         QPN_W-1:0] db_qpn,
    input  wire [`OMR_SEG_IDX_W-1:0] db_pi,
    output wire                      sq_hold,
    // The SQ doorbell's context write is waiting for the context cache
    input  wire                      sq_ctx_pend,
    // SQ doorbell to the QP command engine (context write of sq_pi; qpn and pi on rq_*)
    output wire                      sq_en,
    // RQ doorbell to the QP command engine
    output wire                      rq_en,
    output wire [         QPN_W-1:0] rq_qpn,
    output wire [`OMR_SEG_IDX_W-1:0] rq_pi,
    // Doorbell stream to the scheduler
    output wire                      m_db_valid,
    input  wire                      m_db_ready,
    output wire [         QPN_W-1:0] m_db_qpn,
    output wire [`OMR_SEG_IDX_W-1:0] m_db_sq_pi
);

    reg                       db_valid_reg;
    reg                       db_valid_next;
    reg  [         QPN_W-1:0] db_qpn_reg;
    reg  [`OMR_SEG_IDX_W-1:0] db_pi_reg;

    wire                      db_take = m_db_valid && m_db_ready;

    always @* begin
        db_valid_next = db_valid_reg;
        if (sq_db_en) begin
            db_valid_next = 1'b1;
        end else if (db_take) begin
            db_valid_next = 1'b0;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            db_valid_reg <= 1'b0;
        end else begin
            db_valid_reg <= db_valid_next;
        end
    end

    always @(posedge clk) begin
        if (sq_db_en) begin
            db_qpn_reg <= db_qpn;
            db_pi_reg  <= db_pi;
        end
    end

    assign sq_hold    = db_valid_reg && !db_take;
    assign m_db_valid = db_valid_reg && !sq_ctx_pend;
    assign sq_en      = sq_db_en;
    assign m_db_qpn   = db_qpn_reg;
    assign m_db_sq_pi = db_pi_reg;
    assign rq_en      = rq_db_en;
    assign rq_qpn     = db_qpn;
    assign rq_pi      = db_pi;

endmodule

`default_nettype wire
