// ctx_status_if: configuration input, counter events, init status and the QP error output
// (m_qperr_*, QPN in the low QPN_W bits) of the context cache.
interface ctx_status_if (
    input logic clk,
    input logic rst
);
    logic [47:0] cfg_ctx_base;
    logic [ 7:0] evt;
    logic        init_done;
    logic        qperr_valid;
    logic        qperr_ready;
    logic [15:0] qperr_qpn;
    logic [ 7:0] qperr_status;
endinterface
