// tb_doorbell_sched: top of the doorbell scheduler unit test. CONFIG selects the parameters of
// a shipped configuration: 0 enclosure-100g (16,384 QPs, QPN_W 14), 1 boot-25g (64 QPs,
// QPN_W 6); the doorbell FIFO is 64 deep in both. core_clk with a power-on reset ORed with the
// omr_clk_if reset request. The design's bound checker (omr_doorbell_sched_chk) and those of
// the cells it uses come with their files in files.f. The test is sched_test, or with
// +test=cache_<case> the class cache test sched_cache_test of that case.
`include "omr_defs.vh"

module tb_doorbell_sched #(
    parameter int CONFIG = 0
);
    import omr_dv_pkg::*;
    import tb_doorbell_sched_pkg::*;

    localparam int NUM_QP = `OMR_CFG_SEL(CONFIG, 16384, 64);
    localparam int QPN_W = `OMR_CFG_SEL(CONFIG, 14, 6);
    localparam int DB_DEPTH = 64;
    localparam int CLS_CACHE = `OMR_CFG_SEL(CONFIG, 256, 8);

    logic clk;
    logic por;
    logic rst;

    initial begin
        clk = 1'b0;
        forever #1250 clk = ~clk;
    end

    initial begin
        por = 1'b1;
        repeat (20) @(posedge clk);
        por <= 1'b0;
    end

    omr_clk_if ci (
        .clk(clk),
        .rst(rst)
    );
    assign rst = por | ci.rst_req;

    tb_sched_if sif (
        .clk(clk),
        .rst(rst)
    );

    // Port adapter: the scheduler hands out no producer index and takes no class stream. The QP
    // context fields these stand for are kept here, as the register file and the segmenter see
    // them: sq_pi (word 11) from each accepted doorbell, the class (word 0) from each class
    // write. The hand-out's producer index is the QP's sq_pi when it is taken (the segmenter
    // reads it with the context); turn done reports work remaining as sq_next short of that
    // index, with the QP's class (or the class the test gives, as a segmenter that read word 0
    // before a class write), both held from the first cycle of its valid. The scheduler's class
    // lookups read the class when they are requested and are answered in request order,
    // lk_lat_min to lk_lat_max cycles later (3 to 10 unless the test sets other figures).
    logic            [     15:0] ctx_sq_pi     [NUM_QP];
    logic            [      1:0] ctx_class     [NUM_QP];
    logic            [     15:0] ho_sq_pi      [NUM_QP];
    logic            [QPN_W-1:0] dut_sched_qpn;
    logic            [QPN_W-1:0] lk_req_qpn;
    logic            [      7:0] lk_req_tag;
    logic                        lk_req_valid;
    logic                        lk_rsp_valid;
    logic            [      7:0] lk_rsp_tag;
    logic            [     63:0] lk_rsp_word0;
    longint unsigned             adp_cycle;
    typedef struct {
        longint unsigned due;
        logic [7:0] tag;
        int unsigned qpn;
        logic [1:0] cls;
    } lk_t;
    lk_t lk_q[$];
    logic turn_held;
    logic turn_more_h;
    logic [1:0] turn_cls_h;
    wire [QPN_W-1:0] turn_q = sif.turn_qpn[QPN_W-1:0];
    wire turn_more_c = turn_held ? turn_more_h : (sif.turn_sq_next != ho_sq_pi[turn_q]);
    wire [1:0] turn_cls_c =
        turn_held ? turn_cls_h : (sif.turn_cls_force ? sif.turn_cls_val : ctx_class[turn_q]);

    assign sif.qpcfg_ready          = sif.init_done;
    assign sif.sched_sq_pi          = ctx_sq_pi[dut_sched_qpn];
    assign sif.sched_qpn[QPN_W-1:0] = dut_sched_qpn;
    assign sif.ctx_req_valid        = lk_req_valid;
    assign sif.ctx_req_qpn          = 16'(lk_req_qpn);

    always @(posedge clk) begin
        adp_cycle   <= adp_cycle + 1;
        turn_held   <= !rst && sif.turn_valid && !sif.turn_ready;
        turn_more_h <= turn_more_c;
        turn_cls_h  <= turn_cls_c;
        if (rst) begin
            lk_q.delete();
            lk_rsp_valid      <= 1'b0;
            sif.ctx_rsp_valid <= 1'b0;
        end else begin
            if (sif.db_valid && sif.db_ready) ctx_sq_pi[sif.db_qpn[QPN_W-1:0]] <= sif.db_sq_pi;
            if (sif.qpcfg_valid && sif.qpcfg_ready)
                ctx_class[sif.qpcfg_qpn[QPN_W-1:0]] <= sif.qpcfg_class;
            if (sif.sched_valid && sif.sched_ready) ho_sq_pi[dut_sched_qpn] <= sif.sched_sq_pi;
            if (lk_req_valid) begin
                lk_t             e;
                longint unsigned last;
                last  = (lk_q.size() != 0) ? lk_q[$].due : adp_cycle;
                e.due = adp_cycle + 64'($urandom_range(sif.lk_lat_min, sif.lk_lat_max));
                if (e.due < last) e.due = last;
                e.tag = lk_req_tag;
                e.qpn = int'(lk_req_qpn);
                e.cls = ctx_class[lk_req_qpn];
                lk_q.push_back(e);
            end
            lk_rsp_valid      <= 1'b0;
            sif.ctx_rsp_valid <= 1'b0;
            if (lk_q.size() != 0 && lk_q[0].due <= adp_cycle) begin
                lk_t e;
                e = lk_q.pop_front();
                lk_rsp_valid      <= 1'b1;
                lk_rsp_tag        <= e.tag;
                lk_rsp_word0      <= 64'(e.cls) << `OMR_CTX_CLASS_LSB;
                sif.ctx_rsp_valid <= 1'b1;
                sif.ctx_rsp_qpn   <= 16'(e.qpn);
                sif.ctx_rsp_class <= e.cls;
            end
        end
    end

    initial begin
        adp_cycle = 0;
        foreach (ctx_sq_pi[q]) begin
            ctx_sq_pi[q] = '0;
            ctx_class[q] = '0;
            ho_sq_pi[q]  = '0;
        end
    end

    omr_doorbell_sched #(
        .NUM_QP           (NUM_QP),
        .QPN_W            (QPN_W),
        .DB_FIFO_DEPTH    (DB_DEPTH),
        .TURN_ENTRIES     (`OMR_CFG_SEL(CONFIG, 32, 16)),
        .CLS_LOOKUPS      (`OMR_CFG_SEL(CONFIG, 32, 8)),
        .CLS_CACHE_ENTRIES(CLS_CACHE)
    ) dut (
        .clk              (clk),
        .rst              (rst),
        .s_db_valid       (sif.db_valid),
        .s_db_ready       (sif.db_ready),
        .s_db_qpn         (sif.db_qpn[QPN_W-1:0]),
        .s_db_sq_pi       (sif.db_sq_pi),
        .m_sched_valid    (sif.sched_valid),
        .m_sched_ready    (sif.sched_ready),
        .m_sched_qpn      (dut_sched_qpn),
        .m_sched_class    (sif.sched_class),
        .s_turn_valid     (sif.turn_valid),
        .s_turn_ready     (sif.turn_ready),
        .s_turn_qpn       (sif.turn_qpn[QPN_W-1:0]),
        .s_turn_sq_next   (sif.turn_sq_next),
        .s_turn_more      (turn_more_c),
        .s_turn_class     (turn_cls_c),
        .s_turn_pkts      (sif.turn_pkts),
        .s_turn_reason    (sif.turn_reason),
        .s_wake_valid     (sif.wake_valid),
        .s_wake_ready     (sif.wake_ready),
        .s_wake_qpn       (sif.wake_qpn[QPN_W-1:0]),
        .s_wake_kick      (1'b0),
        .s_qp_valid       (sif.qp_valid),
        .s_qp_ready       (sif.qp_ready),
        .s_qp_qpn         (sif.qp_qpn[QPN_W-1:0]),
        .s_flush_valid    (1'b0),
        .s_flush_ready    (),
        .s_flush_qpn      ('0),
        .m_ctx_req_valid  (lk_req_valid),
        .m_ctx_req_ready  (1'b1),
        .m_ctx_req_qpn    (lk_req_qpn),
        .m_ctx_req_tag    (lk_req_tag),
        .s_ctx_rsp_valid  (lk_rsp_valid),
        .s_ctx_rsp_ready  (),
        .s_ctx_rsp_tag    (lk_rsp_tag),
        .s_ctx_rsp_word0  (lk_rsp_word0),
        .cfg_enable       (sif.enable),
        .cfg_sched_quantum(sif.quantum),
        .cfg_sched_freeze (sif.freeze),
        .cfg_sched_step   (sif.step),
        .evt              (sif.evt),
        .init_done        (sif.init_done)
    );
    assign sif.sched_qpn[15:QPN_W] = '0;

    initial begin
        string           tname;
        sched_test       t;
        sched_cache_test ct;
        sif.lk_lat_min = 3;
        sif.lk_lat_max = 10;
        if ($value$plusargs("test=%s", tname)) begin
            ct = new(ci, sif, NUM_QP, DB_DEPTH, CLS_CACHE, tname);
            t  = ct;
        end else t = new(ci, sif, NUM_QP, DB_DEPTH, CLS_CACHE);
        t.run();
    end
endmodule
