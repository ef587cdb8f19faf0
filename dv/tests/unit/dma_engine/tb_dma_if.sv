// tb_dma_if: the client side of omr_dma_engine for the unit test: three read clients and the
// OMR_DMA_NUM_WR write clients as unpacked arrays (client i at index i), the scatter completion
// count and the counter events. The top module packs them into the engine's port vectors.
// Testbench classes sample at the rising edge and drive with nonblocking assignments after it.
interface tb_dma_if #(
    parameter int DATA_W = 512
) (
    input logic clk,
    input logic rst
);
    localparam int NRD = 3;
    localparam int NWR = `OMR_DMA_NUM_WR;
    // Read clients: requests
    logic              rd_req_valid     [NRD];
    logic              rd_req_ready     [NRD];
    logic [      47:0] rd_req_addr      [NRD];
    logic [      12:0] rd_req_len       [NRD];
    logic [       7:0] rd_req_tag       [NRD];
    // Read clients: data
    logic              rd_data_valid    [NRD];
    logic              rd_data_ready    [NRD];
    logic [DATA_W-1:0] rd_data_data     [NRD];
    logic              rd_data_last     [NRD];
    logic [       7:0] rd_data_tag      [NRD];
    logic              rd_data_err      [NRD];
    // Write clients: requests
    logic              wr_req_valid     [NWR];
    logic              wr_req_ready     [NWR];
    logic [      47:0] wr_req_addr      [NWR];
    logic [      12:0] wr_req_len       [NWR];
    logic [       7:0] wr_req_tag       [NWR];
    // Write clients: data
    logic              wr_data_valid    [NWR];
    logic              wr_data_ready    [NWR];
    logic [DATA_W-1:0] wr_data_data     [NWR];
    logic              wr_data_last     [NWR];
    // Write clients: responses
    logic              wr_rsp_valid     [NWR];
    logic              wr_rsp_ready     [NWR];
    logic [       7:0] wr_rsp_tag       [NWR];
    logic              wr_rsp_err       [NWR];
    // Scatter completion count and events
    logic [      15:0] scatter_done_seq;
    logic [       7:0] evt;
endinterface
