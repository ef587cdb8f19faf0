// omr_seg_wqe_req: WQE request port of the segmenter. Slots that want a WQE (the first of a turn,
// or the next one after the end of a WQE) are served by a round-robin arbiter into the
// registered request to the descriptor cache (tag = slot). A turn's first request goes straight
// to the port from the context response (C1) when no other slot waits.
// Latency: 1 cycle from the slot's request bit (or from C1) to m_wqe_req_valid.
// Handshakes: m_wqe_req valid/ready, registered and held until accepted. wq_clr is a per-slot
// pulse when the slot's request is taken into the register.
`default_nettype none

`include "omr_defs.vh"

module omr_seg_wqe_req #(
    parameter QPN_W  = 14,  // QP number width, 2..14
    parameter SLOTS  = 16,  // segmenter slots, power of two, 2..32
    parameter SLOT_W = 4    // log2(SLOTS)
) (
    // Clock and reset
    input  wire                      clk,
    input  wire                      rst,
    // Slot requests and the granted slot's view
    input  wire [         SLOTS-1:0] wq_req,
    output wire [        SLOT_W-1:0] wq_idx,
    output wire [         SLOTS-1:0] wq_clr,
    input  wire [         QPN_W-1:0] v_qpn,
    input  wire [`OMR_SEG_IDX_W-1:0] v_sq_next,
    input  wire [`OMR_SEG_IDX_W-1:0] v_sq_pi,
    input  wire [   `OMR_ADDR_W-1:0] v_sq_base,
    input  wire [               3:0] v_sq_log,
    // First request of a turn, from C1
    input  wire                      c1_go,
    input  wire [        SLOT_W-1:0] c1_slot,
    input  wire [         QPN_W-1:0] c1_qpn,
    input  wire [`OMR_SEG_IDX_W-1:0] c1_sq_next,
    input  wire [`OMR_SEG_IDX_W-1:0] c1_sq_pi,
    input  wire [   `OMR_ADDR_W-1:0] c1_sq_base,
    input  wire [               3:0] c1_sq_log,
    output wire                      wq_direct,
    // WQE request to the descriptor cache
    output wire                      m_wqe_req_valid,
    input  wire                      m_wqe_req_ready,
    output wire [         QPN_W-1:0] m_wqe_req_qpn,
    output wire [`OMR_SEG_IDX_W-1:0] m_wqe_req_idx,
    output wire [`OMR_SEG_IDX_W-1:0] m_wqe_req_sq_pi,
    output wire [   `OMR_ADDR_W-1:0] m_wqe_req_sq_base,
    output wire [               3:0] m_wqe_req_sq_log,
    output wire [`OMR_DMA_TAG_W-1:0] m_wqe_req_tag
);

    localparam SQ_W = `OMR_SEG_IDX_W;
    localparam ADDR_W = `OMR_ADDR_W;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (SLOTS != (1 << SLOT_W) || SLOTS < 2 || SLOTS > 32) begin : g_bad_slots
            omr_param_error_seg_wqe_req_slots u_error ();
        end
        if (QPN_W < 2 || QPN_W > 14) begin : g_bad_qpn_w
            omr_param_error_seg_wqe_req_qpn_w u_error ();
        end
    endgenerate

    wire [ SLOTS-1:0] wq_grant;
    wire              wq_valid;
    reg               wq_out_valid_reg;
    reg  [SLOT_W-1:0] wq_out_slot_reg;
    reg  [ QPN_W-1:0] wq_out_qpn_reg;
    reg  [  SQ_W-1:0] wq_out_idx_reg;
    reg  [  SQ_W-1:0] wq_out_pi_reg;
    reg  [ADDR_W-1:0] wq_out_base_reg;
    reg  [       3:0] wq_out_log_reg;
    wire              wq_load_ok = !wq_out_valid_reg || m_wqe_req_ready;
    wire              wq_accept = wq_valid && wq_load_ok;

    assign wq_direct = c1_go && wq_load_ok && !wq_valid;

    omr_arb_rr #(
        .N(SLOTS)
    ) u_wqe_req_arb (
        .clk        (clk),
        .rst        (rst),
        .req        (wq_req),
        .accept     (wq_accept),
        .grant      (wq_grant),
        .grant_valid(wq_valid),
        .grant_idx  (wq_idx)
    );

    always @(posedge clk) begin
        if (rst) begin
            wq_out_valid_reg <= 1'b0;
        end else if (wq_load_ok) begin
            wq_out_valid_reg <= wq_valid || wq_direct;
        end
    end

    always @(posedge clk) begin
        if (wq_accept) begin
            wq_out_slot_reg <= wq_idx;
            wq_out_qpn_reg  <= v_qpn;
            wq_out_idx_reg  <= v_sq_next;
            wq_out_pi_reg   <= v_sq_pi;
            wq_out_base_reg <= v_sq_base;
            wq_out_log_reg  <= v_sq_log;
        end else if (wq_direct) begin
            wq_out_slot_reg <= c1_slot;
            wq_out_qpn_reg  <= c1_qpn;
            wq_out_idx_reg  <= c1_sq_next;
            wq_out_pi_reg   <= c1_sq_pi;
            wq_out_base_reg <= c1_sq_base;
            wq_out_log_reg  <= c1_sq_log;
        end
    end

    assign m_wqe_req_valid   = wq_out_valid_reg;
    assign m_wqe_req_qpn     = wq_out_qpn_reg;
    assign m_wqe_req_idx     = wq_out_idx_reg;
    assign m_wqe_req_sq_pi   = wq_out_pi_reg;
    assign m_wqe_req_sq_base = wq_out_base_reg;
    assign m_wqe_req_sq_log  = wq_out_log_reg;
    assign m_wqe_req_tag     = {{(`OMR_DMA_TAG_W - SLOT_W) {1'b0}}, wq_out_slot_reg};

    assign wq_clr            = wq_accept ? wq_grant : {SLOTS{1'b0}};

endmodule

`default_nettype wire
