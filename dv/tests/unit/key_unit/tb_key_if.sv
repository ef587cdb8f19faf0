// tb_key_if: the ports of omr_key_unit for its unit test (Key and translation unit document,
// "Ports"): lookup requests and responses, invalidation, the DMA read client of the table
// walks, the configuration inputs and the counter events. Testbench classes sample at the
// rising edge and drive with nonblocking assignments after it.
interface tb_key_if #(
    parameter int DATA_W = 512
) (
    input logic clk,
    input logic rst
);
    // Lookup request
    logic              req_valid;
    logic              req_ready;
    logic [      31:0] req_key;
    logic [      15:0] req_pd;
    logic [       1:0] req_acc;
    logic [      63:0] req_va;
    logic [      31:0] req_len;
    logic [       7:0] req_tag;
    // Lookup response
    logic              rsp_valid;
    logic              rsp_ready;
    logic [       7:0] rsp_tag;
    logic [       3:0] rsp_code;
    logic [      47:0] rsp_addr;
    logic [      31:0] rsp_xlen;
    // Invalidation
    logic              inv_valid;
    logic              inv_ready;
    logic [       1:0] inv_op;
    logic [      23:0] inv_index;
    logic              inv_busy;
    // DMA read client
    logic              rd_req_valid;
    logic              rd_req_ready;
    logic [      47:0] rd_req_addr;
    logic [      12:0] rd_req_len;
    logic [       7:0] rd_req_tag;
    logic              rd_data_valid;
    logic              rd_data_ready;
    logic [DATA_W-1:0] rd_data_data;
    logic              rd_data_last;
    logic [       7:0] rd_data_tag;
    logic              rd_data_err;
    // Configuration
    logic              cfg_key_en;
    logic [      47:0] cfg_key_base;
    logic [       4:0] cfg_key_log;
    // Events
    logic [       7:0] evt;
endinterface
