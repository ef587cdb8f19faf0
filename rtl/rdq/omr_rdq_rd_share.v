// omr_rdq_rd_share: one DMA read client shared by two requesters: the requester ACK handling's
// WQE re-reads (port a, tags below 128) and the Read response placement unit's WQE reads (port
// b, tags 128 and above). Requests: round-robin between the two when both are valid, one
// request per cycle, through a register slice (omr_skid_buffer). Data beats go back by bit 7 of
// their tag; the client port's ready is that of the beat's owner.
// Latency: request 1 cycle (the slice); data 0 cycles (combinational demultiplexer).
// Handshakes: valid/ready on every stream.
`default_nettype none
`include "omr_defs.vh"

module omr_rdq_rd_share #(
    // DMA read data width
    parameter DATA_W = 512
) (
    // Clock and reset
    input  wire                      clk,
    input  wire                      rst,
    // Requester a: ACK handling
    input  wire                      s_a_req_valid,
    output wire                      s_a_req_ready,
    input  wire [   `OMR_ADDR_W-1:0] s_a_req_addr,
    input  wire [`OMR_DMA_LEN_W-1:0] s_a_req_len,
    input  wire [`OMR_DMA_TAG_W-1:0] s_a_req_tag,
    output wire                      m_a_data_valid,
    input  wire                      m_a_data_ready,
    // Requester b: Read response placement
    input  wire                      s_b_req_valid,
    output wire                      s_b_req_ready,
    input  wire [   `OMR_ADDR_W-1:0] s_b_req_addr,
    input  wire [`OMR_DMA_LEN_W-1:0] s_b_req_len,
    input  wire [`OMR_DMA_TAG_W-1:0] s_b_req_tag,
    output wire                      m_b_data_valid,
    input  wire                      m_b_data_ready,
    // DMA read client
    output wire                      m_rd_req_valid,
    input  wire                      m_rd_req_ready,
    output wire [   `OMR_ADDR_W-1:0] m_rd_req_addr,
    output wire [`OMR_DMA_LEN_W-1:0] m_rd_req_len,
    output wire [`OMR_DMA_TAG_W-1:0] m_rd_req_tag,
    input  wire                      s_rd_data_valid,
    output wire                      s_rd_data_ready,
    input  wire [`OMR_DMA_TAG_W-1:0] s_rd_data_tag
);

    localparam REQ_W = `OMR_ADDR_W + `OMR_DMA_LEN_W + `OMR_DMA_TAG_W;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((DATA_W != 128) && (DATA_W != 256) && (DATA_W != 512)) begin : g_bad_data_w
            omr_param_error_rdq_rd_share_data_w u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Requests: b goes first when both are valid and a went last
    // ---------------------------------------------------------------------------------------------
    reg  b_turn_reg;
    wire sl_ready;
    wire pick_b = s_b_req_valid && (!s_a_req_valid || b_turn_reg);
    wire sl_valid = s_a_req_valid || s_b_req_valid;

    always @(posedge clk) begin
        if (rst) begin
            b_turn_reg <= 1'b0;
        end else if (sl_valid && sl_ready) begin
            b_turn_reg <= !pick_b;
        end
    end

    assign s_a_req_ready = sl_ready && !pick_b;
    assign s_b_req_ready = sl_ready && pick_b;

    omr_skid_buffer #(
        .WIDTH(REQ_W)
    ) u_req_slice (
        .clk(clk),
        .rst(rst),
        .s_valid(sl_valid),
        .s_ready(sl_ready),
        .s_data (pick_b ? {s_b_req_addr, s_b_req_len, s_b_req_tag} :
                          {s_a_req_addr, s_a_req_len, s_a_req_tag}),
        .m_valid(m_rd_req_valid),
        .m_ready(m_rd_req_ready),
        .m_data({m_rd_req_addr, m_rd_req_len, m_rd_req_tag})
    );

    // ---------------------------------------------------------------------------------------------
    // Data beats by tag owner
    // ---------------------------------------------------------------------------------------------
    wire to_b = s_rd_data_tag[`OMR_DMA_TAG_W-1];

    wire unused_tag = ^s_rd_data_tag[`OMR_DMA_TAG_W-2:0];

    assign m_a_data_valid  = s_rd_data_valid && !to_b;
    assign m_b_data_valid  = s_rd_data_valid && to_b;
    assign s_rd_data_ready = to_b ? m_b_data_ready : m_a_data_ready;

endmodule

`default_nettype wire
