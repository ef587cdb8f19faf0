// tb_desc_if: the ports of omr_desc_cache for its unit test: the WQE request and response
// streams of the segmenter side, the doorbell hint, the QP notice, the DMA read client (refill
// requests and data), the refill threshold, the counter events and init_done. QPNs are 16 bits
// wide here; the top module connects the low QPN_W bits. Testbench classes sample at the rising
// edge and drive with nonblocking assignments after it.
interface tb_desc_if #(
    parameter int DATA_W = 512
) (
    input logic clk,
    input logic rst
);
    // WQE request (segmenter to descriptor cache)
    logic              req_valid;
    logic              req_ready;
    logic [      15:0] req_qpn;
    logic [      15:0] req_idx;
    logic [      15:0] req_sq_pi;
    logic [      47:0] req_sq_base;
    logic [       3:0] req_sq_log;
    logic [       7:0] req_tag;
    // WQE response
    logic              rsp_valid;
    logic              rsp_ready;
    logic [       7:0] rsp_tag;
    logic              rsp_hit;
    logic              rsp_err;
    logic [     511:0] rsp_seg;
    logic              rsp_last;
    // Doorbell hint (no ready)
    logic              hint_valid;
    logic [      15:0] hint_qpn;
    logic [      15:0] hint_sq_pi;
    // QP notice (no ready): the QP's context word 0 was written (creation)
    logic              qp_new_valid;
    logic [      15:0] qp_new_qpn;
    // DMA read client: refill requests
    logic              rd_req_valid;
    logic              rd_req_ready;
    logic [      47:0] rd_req_addr;
    logic [      12:0] rd_req_len;
    logic [       7:0] rd_req_tag;
    // DMA read client: refill data
    logic              rd_data_valid;
    logic              rd_data_ready;
    logic [DATA_W-1:0] rd_data_data;
    logic              rd_data_last;
    logic [       7:0] rd_data_tag;
    logic              rd_data_err;
    // Configuration, events, status
    logic [       3:0] thresh;
    logic [       7:0] evt;
    logic              init_done;
endinterface
