// tb_ctx_cache: unit test top of omr_ctx_cache. Clock (period 2 time units), reset from power-on
// (20 cycles) ORed with omr_clk_if.rst_req (reset under traffic), five client interfaces joined to
// the cache's packed client vectors, the DMA client interface, the status interface (with the QP
// error output m_qperr_*, whose ready the environment drives). The bound checkers of the cache and
// its common cells come with the sources of files.f. The test is chosen with +test=NAME: random
// (default), race, reset, tput, noblock, err, spill, poison_many.
module tb_ctx_cache #(
    parameter int NUM_QP          = 16384,
    parameter int QPN_W           = 14,
    parameter int CTX_ENTRIES     = 512,
    parameter int CTX_WAYS        = 4,
    parameter int CTX_ROB_ENTRIES = 256,
    parameter int DATA_W          = 512
);
    import omr_dv_pkg::*;
    import ctx_tb_pkg::*;

    localparam int NC = 5;  // the five clients the test drives (OMR_CTXC_* 0 to 4)
    localparam int CW = `OMR_CTX_W;
    localparam int TW = `OMR_CTX_TAG_W;
    localparam int MW = `OMR_CTX_WORDS;

    logic clk = 1'b0;
    logic por = 1'b1;
    wire  rst;

    always #1 clk = ~clk;

    initial begin
        repeat (20) @(posedge clk);
        por <= 1'b0;
    end

    omr_clk_if ci (
        .clk(clk),
        .rst(rst)
    );
    assign rst = por | ci.rst_req;

    ctx_client_if cif[NC] (
        .clk(clk),
        .rst(rst)
    );
    ctx_dma_if dif (
        .clk(clk),
        .rst(rst)
    );
    ctx_status_if sif (
        .clk(clk),
        .rst(rst)
    );

    // Client vectors (client i at bits [i*W +: W])
    wire [      NC-1:0] req_valid;
    wire [      NC-1:0] req_ready;
    wire [NC*QPN_W-1:0] req_qpn;
    wire [      NC-1:0] req_write;
    wire [   NC*MW-1:0] req_wmask;
    wire [   NC*CW-1:0] req_wdata;
    wire [   NC*TW-1:0] req_tag;
    wire [      NC-1:0] rsp_valid;
    wire [      NC-1:0] rsp_ready;
    wire [   NC*TW-1:0] rsp_tag;
    wire [   NC*CW-1:0] rsp_data;
    wire [  DATA_W-1:0] wr_data_data;
    wire [   QPN_W-1:0] qperr_qpn;

    for (genvar i = 0; i < NC; i++) begin : g_client
        assign req_valid[i]            = cif[i].req_valid;
        assign req_qpn[i*QPN_W+:QPN_W] = cif[i].req_qpn[QPN_W-1:0];
        assign req_write[i]            = cif[i].req_write;
        assign req_wmask[i*MW+:MW]     = cif[i].req_wmask;
        assign req_wdata[i*CW+:CW]     = cif[i].req_wdata;
        assign req_tag[i*TW+:TW]       = cif[i].req_tag;
        assign rsp_ready[i]            = cif[i].rsp_ready;
        assign cif[i].req_ready        = req_ready[i];
        assign cif[i].rsp_valid        = rsp_valid[i];
        assign cif[i].rsp_tag          = rsp_tag[i*TW+:TW];
        assign cif[i].rsp_data         = rsp_data[i*CW+:CW];
    end
    assign dif.wr_data_data = 512'(wr_data_data);
    assign sif.qperr_qpn    = 16'(qperr_qpn);

    omr_ctx_cache #(
        .NUM_QP         (NUM_QP),
        .QPN_W          (QPN_W),
        .CTX_ENTRIES    (CTX_ENTRIES),
        .CTX_WAYS       (CTX_WAYS),
        .CTX_ROB_ENTRIES(CTX_ROB_ENTRIES),
        .DATA_W         (DATA_W),
        .NUM_CLIENTS    (NC)
    ) dut (
        .clk            (clk),
        .rst            (rst),
        .cfg_ctx_base   (sif.cfg_ctx_base),
        .s_ctx_req_valid(req_valid),
        .s_ctx_req_ready(req_ready),
        .s_ctx_req_qpn  (req_qpn),
        .s_ctx_req_write(req_write),
        .s_ctx_req_op   ({(NC * `OMR_CTX_OP_W) {1'b0}}),
        .s_ctx_req_wmask(req_wmask),
        .s_ctx_req_wdata(req_wdata),
        .s_ctx_req_tag  (req_tag),
        .m_ctx_rsp_valid(rsp_valid),
        .m_ctx_rsp_ready(rsp_ready),
        .m_ctx_rsp_tag  (rsp_tag),
        .m_ctx_rsp_data (rsp_data),
        .m_rd_req_valid (dif.rd_req_valid),
        .m_rd_req_ready (dif.rd_req_ready),
        .m_rd_req_addr  (dif.rd_req_addr),
        .m_rd_req_len   (dif.rd_req_len),
        .m_rd_req_tag   (dif.rd_req_tag),
        .s_rd_data_valid(dif.rd_data_valid),
        .s_rd_data_ready(dif.rd_data_ready),
        .s_rd_data_data (dif.rd_data_data[DATA_W-1:0]),
        .s_rd_data_last (dif.rd_data_last),
        .s_rd_data_tag  (dif.rd_data_tag),
        .s_rd_data_err  (dif.rd_data_err),
        .m_wr_req_valid (dif.wr_req_valid),
        .m_wr_req_ready (dif.wr_req_ready),
        .m_wr_req_addr  (dif.wr_req_addr),
        .m_wr_req_len   (dif.wr_req_len),
        .m_wr_req_tag   (dif.wr_req_tag),
        .m_wr_data_valid(dif.wr_data_valid),
        .m_wr_data_ready(dif.wr_data_ready),
        .m_wr_data_data (wr_data_data),
        .m_wr_data_last (dif.wr_data_last),
        .s_wr_rsp_valid (dif.wr_rsp_valid),
        .s_wr_rsp_ready (dif.wr_rsp_ready),
        .s_wr_rsp_tag   (dif.wr_rsp_tag),
        .s_wr_rsp_err   (dif.wr_rsp_err),
        .m_qperr_valid  (sif.qperr_valid),
        .m_qperr_ready  (sif.qperr_ready),
        .m_qperr_qpn    (qperr_qpn),
        .m_qperr_status (sif.qperr_status),
        .evt            (sif.evt),
        .init_done      (sif.init_done)
    );

    initial begin
        virtual ctx_client_if cv   [NC];
        string                name;
        cv[0] = cif[0];
        cv[1] = cif[1];
        cv[2] = cif[2];
        cv[3] = cif[3];
        cv[4] = cif[4];
        name  = "random";
        void'($value$plusargs("test=%s", name));
        case (name)
            "race": begin
                ctx_race_test t;
                t = new(ci, cv, dif, sif, NUM_QP, QPN_W, CTX_ENTRIES, CTX_WAYS, CTX_ROB_ENTRIES,
                        DATA_W);
                t.run();
            end
            "reset": begin
                ctx_reset_test t;
                t = new(ci, cv, dif, sif, NUM_QP, QPN_W, CTX_ENTRIES, CTX_WAYS, CTX_ROB_ENTRIES,
                        DATA_W);
                t.run();
            end
            "tput": begin
                ctx_tput_test t;
                t = new(ci, cv, dif, sif, NUM_QP, QPN_W, CTX_ENTRIES, CTX_WAYS, CTX_ROB_ENTRIES,
                        DATA_W);
                t.run();
            end
            "noblock": begin
                ctx_noblock_test t;
                t = new(ci, cv, dif, sif, NUM_QP, QPN_W, CTX_ENTRIES, CTX_WAYS, CTX_ROB_ENTRIES,
                        DATA_W);
                t.run();
            end
            "spill": begin
                ctx_spill_test t;
                t = new(ci, cv, dif, sif, NUM_QP, QPN_W, CTX_ENTRIES, CTX_WAYS, CTX_ROB_ENTRIES,
                        DATA_W);
                t.run();
            end
            "err": begin
                ctx_err_test t;
                t = new(ci, cv, dif, sif, NUM_QP, QPN_W, CTX_ENTRIES, CTX_WAYS, CTX_ROB_ENTRIES,
                        DATA_W);
                t.run();
            end
            "poison_many": begin
                ctx_poison_many_test t;
                t = new(ci, cv, dif, sif, NUM_QP, QPN_W, CTX_ENTRIES, CTX_WAYS, CTX_ROB_ENTRIES,
                        DATA_W);
                t.run();
            end
            "random": begin
                ctx_random_test t;
                t = new(ci, cv, dif, sif, NUM_QP, QPN_W, CTX_ENTRIES, CTX_WAYS, CTX_ROB_ENTRIES,
                        DATA_W);
                t.run();
            end
            default: begin
                $display("TEST FAILED: unknown +test=%s", name);
                $finish;
            end
        endcase
    end
endmodule
