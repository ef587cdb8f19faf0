// omr_ctx_cache: non-blocking QP context cache (JingZhao: A Framework for Rapid NIC Prototyping,
// section 4.1.1). CTX_ENTRIES lines of 128 bytes, CTX_WAYS-way set associative (set = low QPN
// bits), contexts in DRAM at cfg_ctx_base + qpn * 128. Five client ports (packed vectors, client
// i at bits [i*W +: W], order of OMR_CTXC_*): reads return the line, writes are posted and update
// the 64-bit words in their mask. All requests of one QP take effect in acceptance order; a miss
// holds only its own QP: the QP's later requests wait in its logical queue (omr_multi_queue)
// while other QPs hit and miss freely. Misses to a QP with a fill in flight merge into it; one
// fill per set in flight; dirty victims are written back; a QP's fill waits for its own pending
// write-back. A QP whose fill or write-back failed is poisoned (one bit per QP in an on-chip RAM):
// its fills are refused (the error line, no read) until the register file rewrites its whole
// line. CTX_ROB_ENTRIES reorder-buffer slots bound the requests in flight.
// Pipeline: request arbiter (accept) -> lookup stage 1 (tag and poison RAM read) -> stage 2
// (decision) -> hit FIFO -> execute X1..X3 (data RAM read-modify-write) -> reorder buffer ->
// response register.
// Latency (all hit, no contention): request accepted to m_ctx_rsp_valid 8 cycles. Throughput:
// one request per cycle accepted; one response per cycle, one per two cycles per client.
// Handshakes: valid/ready; s_ctx_req_ready depends on s_ctx_req_valid (round-robin grant).
// After reset, init walks clear the tag RAM and the poison RAM, fill the slot free list and the
// descriptor free list and clear the multi-queue (CTX_QDS cycles at most; 256 at enclosure-100g);
// every ready stays low until init_done. evt: single-cycle counter events,
// listed in the context cache document, section "Counter events".
`default_nettype none

`include "omr_defs.vh"

module omr_ctx_cache #(
    parameter NUM_QP          = 16384,
    parameter QPN_W           = 14,
    parameter CTX_ENTRIES     = 512,
    parameter CTX_WAYS        = 4,
    parameter CTX_ROB_ENTRIES = 256,
    parameter DATA_W          = 512,
    parameter NUM_CLIENTS     = `OMR_CTX_NUM_CLIENTS
) (
    // Clock and reset
    input  wire                                  clk,
    input  wire                                  rst,
    // Configuration
    input  wire [               `OMR_ADDR_W-1:0] cfg_ctx_base,
    // Context cache client requests
    input  wire [               NUM_CLIENTS-1:0] s_ctx_req_valid,
    output wire [               NUM_CLIENTS-1:0] s_ctx_req_ready,
    input  wire [         NUM_CLIENTS*QPN_W-1:0] s_ctx_req_qpn,
    input  wire [               NUM_CLIENTS-1:0] s_ctx_req_write,
    input  wire [ NUM_CLIENTS*`OMR_CTX_OP_W-1:0] s_ctx_req_op,
    input  wire [NUM_CLIENTS*`OMR_CTX_WORDS-1:0] s_ctx_req_wmask,
    input  wire [    NUM_CLIENTS*`OMR_CTX_W-1:0] s_ctx_req_wdata,
    input  wire [NUM_CLIENTS*`OMR_CTX_TAG_W-1:0] s_ctx_req_tag,
    // Context cache client responses
    output wire [               NUM_CLIENTS-1:0] m_ctx_rsp_valid,
    input  wire [               NUM_CLIENTS-1:0] m_ctx_rsp_ready,
    output wire [NUM_CLIENTS*`OMR_CTX_TAG_W-1:0] m_ctx_rsp_tag,
    output wire [    NUM_CLIENTS*`OMR_CTX_W-1:0] m_ctx_rsp_data,
    // DMA read client (fills)
    output wire                                  m_rd_req_valid,
    input  wire                                  m_rd_req_ready,
    output wire [               `OMR_ADDR_W-1:0] m_rd_req_addr,
    output wire [            `OMR_DMA_LEN_W-1:0] m_rd_req_len,
    output wire [            `OMR_DMA_TAG_W-1:0] m_rd_req_tag,
    input  wire                                  s_rd_data_valid,
    output wire                                  s_rd_data_ready,
    input  wire [                    DATA_W-1:0] s_rd_data_data,
    input  wire                                  s_rd_data_last,
    input  wire [            `OMR_DMA_TAG_W-1:0] s_rd_data_tag,
    input  wire                                  s_rd_data_err,
    // DMA write client (write-backs)
    output wire                                  m_wr_req_valid,
    input  wire                                  m_wr_req_ready,
    output wire [               `OMR_ADDR_W-1:0] m_wr_req_addr,
    output wire [            `OMR_DMA_LEN_W-1:0] m_wr_req_len,
    output wire [            `OMR_DMA_TAG_W-1:0] m_wr_req_tag,
    output wire                                  m_wr_data_valid,
    input  wire                                  m_wr_data_ready,
    output wire [                    DATA_W-1:0] m_wr_data_data,
    output wire                                  m_wr_data_last,
    input  wire                                  s_wr_rsp_valid,
    output wire                                  s_wr_rsp_ready,
    input  wire [            `OMR_DMA_TAG_W-1:0] s_wr_rsp_tag,
    input  wire                                  s_wr_rsp_err,
    // QP errors (to the completion unit): a failed fill, a write-back that failed every retry
    output wire                                  m_qperr_valid,
    input  wire                                  m_qperr_ready,
    output wire [                     QPN_W-1:0] m_qperr_qpn,
    output wire [                `OMR_CQS_W-1:0] m_qperr_status,
    // Counter events and status
    output wire [           `OMR_EVT_UNIT_W-1:0] evt,
    output wire                                  init_done
);

    localparam CL_W = $clog2(NUM_CLIENTS);
    localparam LINE_W = `OMR_CTX_W;
    localparam WORDS = `OMR_CTX_WORDS;
    localparam OP_W = `OMR_CTX_OP_W;
    localparam TAGC_W = `OMR_CTX_TAG_W;
    localparam NUM_SETS = CTX_ENTRIES / CTX_WAYS;
    localparam SET_W = $clog2(NUM_SETS);
    localparam WAY_W = $clog2(CTX_WAYS);
    localparam LIDX_W = $clog2(CTX_ENTRIES);
    localparam SLOT_W = $clog2(CTX_ROB_ENTRIES);
    localparam CNT_W = $clog2(CTX_ROB_ENTRIES + 1);
    // Blocked-miss table, write-back buffer and hit FIFO sizes (context cache document,
    // section "Parameters")
    localparam BMT_ENTRIES = (NUM_SETS >= 64) ? 16 : 8;
    localparam BMT_W = $clog2(BMT_ENTRIES);
    localparam BMTC_W = $clog2(BMT_ENTRIES + 1);
    // Write-back entries (each holds a victim's line until its write response) and write
    // attempts after a failed one
    localparam WB_ENTRIES = (NUM_SETS >= 16) ? 16 : NUM_SETS;
    localparam WB_W = $clog2(WB_ENTRIES);
    localparam WB_RETRIES = 2;
    localparam HIT_DEPTH = 2;
    // Logical queues: queue 0 is the spill queue, the others the descriptor pool (context cache
    // document, section "Queue descriptor pool")
    localparam CTX_QDS = 1 << $clog2(CTX_ROB_ENTRIES);
    localparam QD_W = $clog2(CTX_QDS);
    // Counter event bits
    localparam EVT_HIT = 0;
    localparam EVT_MISS = 1;
    localparam EVT_MERGE = 2;
    localparam EVT_EVICT = 3;
    localparam EVT_WB = 4;
    localparam EVT_STALL = 5;
    localparam EVT_PARK = 6;
    localparam EVT_QP_ERR = 7;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (NUM_QP != (1 << QPN_W) || QPN_W < 2 || QPN_W > 24) begin : g_bad_num_qp
            omr_param_error_ctx_cache_num_qp u_error ();
        end
        if (CTX_WAYS < 2 || (CTX_WAYS & (CTX_WAYS - 1)) != 0) begin : g_bad_ways
            omr_param_error_ctx_cache_ways u_error ();
        end
        if (NUM_SETS < 2 || (NUM_SETS & (NUM_SETS - 1)) != 0 || NUM_SETS * CTX_WAYS != CTX_ENTRIES)
        begin : g_bad_entries
            omr_param_error_ctx_cache_entries u_error ();
        end
        if (NUM_QP <= NUM_SETS) begin : g_bad_qp_vs_sets
            omr_param_error_ctx_cache_qp_vs_sets u_error ();
        end
        if (CTX_ROB_ENTRIES < 4 || CTX_ROB_ENTRIES > 4096) begin : g_bad_rob
            omr_param_error_ctx_cache_rob_entries u_error ();
        end
        if (DATA_W != 128 && DATA_W != 256 && DATA_W != 512) begin : g_bad_data_w
            omr_param_error_ctx_cache_data_w u_error ();
        end
        if (NUM_CLIENTS < 2 || NUM_CLIENTS > 8) begin : g_bad_clients
            omr_param_error_ctx_cache_num_clients u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Interconnect
    // ---------------------------------------------------------------------------------------------
    // Init
    wire              arb_init_done;
    wire              lookup_init_done;
    wire              drain_init_done;
    wire              run;
    // Completed fills to the arbiter
    wire              fill_valid;
    wire              fill_ready;
    wire [ QPN_W-1:0] fill_qpn;
    wire [ WAY_W-1:0] fill_way;
    wire [LINE_W-1:0] fill_data;
    wire              fill_err;
    // Poison writes of failed write-backs to the arbiter
    wire              pmark_valid;
    wire              pmark_ready;
    wire [ QPN_W-1:0] pmark_qpn;
    // Requests back from the per-QP queues
    wire              reinj_valid;
    wire              reinj_ready;
    wire [ QPN_W-1:0] reinj_qpn;
    wire [  CL_W-1:0] reinj_client;
    wire [TAGC_W-1:0] reinj_tag;
    wire              reinj_write;
    wire [  OP_W-1:0] reinj_wr_op;
    wire [ WORDS-1:0] reinj_wmask;
    wire [SLOT_W-1:0] reinj_slot;
    wire              reinj_spill;
    // Blocked-miss retries
    wire              retry_valid;
    wire              retry_ready;
    wire [ BMT_W-1:0] retry_idx;
    wire [ QPN_W-1:0] retry_qpn;
    // Credits
    wire              wr_credit_ret;
    wire [SLOT_W-1:0] wr_entry_free;
    // Write data into the write-data RAM at acceptance
    wire              wd_valid;
    wire [SLOT_W-1:0] wd_entry;
    wire [LINE_W-1:0] wd_data;
    wire              slot_free_valid;
    wire [SLOT_W-1:0] slot_free;
    // Arbiter to lookup stage 1
    wire              op_valid;
    wire              op_client_req;
    wire              op_reinj;
    wire              op_fill;
    wire              op_retry;
    wire              op_spill;
    wire              op_pmark;
    wire [ QPN_W-1:0] op_qpn;
    wire [  CL_W-1:0] op_client;
    wire [TAGC_W-1:0] op_tag;
    wire              op_write;
    wire [  OP_W-1:0] op_wr_op;
    wire [ WORDS-1:0] op_wmask;
    wire [SLOT_W-1:0] op_slot;
    wire [ WAY_W-1:0] op_way;
    wire [ BMT_W-1:0] op_bmt;
    wire              op_err;
    // Blocked-miss table
    wire [ QPN_W-1:0] bmt_cmp_qpn;
    wire              bmt_match_valid;
    wire [ BMT_W-1:0] bmt_match_idx;
    wire              bmt_set_any;
    wire [  QD_W-1:0] bmt_match_qd;
    wire              bmt_match_spill;
    wire              bmt_free_any;
    wire [  QD_W-1:0] bmt_rd_qd;
    wire              bmt_rd_spill;
    wire [  QD_W-1:0] bmt_alloc_qd;
    wire              bmt_alloc_spill;
    wire [ BMT_W-1:0] bmt_rd_idx;
    wire [ CNT_W-1:0] bmt_rd_count;
    wire [BMTC_W-1:0] bmt_free_count;
    wire              bmt_inc_valid;
    wire [ BMT_W-1:0] bmt_inc_idx;
    wire              bmt_alloc_valid;
    wire [ QPN_W-1:0] bmt_alloc_qpn;
    wire              bmt_release_valid;
    wire [ BMT_W-1:0] bmt_release_idx;
    wire              bmt_fail_valid;
    wire [ BMT_W-1:0] bmt_fail_idx;
    wire              ev_set_valid;
    wire [ SET_W-1:0] ev_set;
    wire              ev_hc_valid;
    wire [ SET_W-1:0] ev_hc_set;
    wire              ev_wb_free;
    // Write-back buffer
    wire [ QPN_W-1:0] wb_cmp_qpn;
    wire              wb_pend_match;
    wire              wb_mark_match;
    wire              wb_mark_clr_valid;
    wire              miss_refuse;
    wire              fqerr_valid;
    wire              fqerr_ready;
    wire [ QPN_W-1:0] fqerr_qpn;
    wire              fqerr_pushed;
    wire              wqerr_valid;
    wire              wqerr_ready;
    wire [ QPN_W-1:0] wqerr_qpn;
    wire              wb_free_valid;
    wire [  WB_W-1:0] wb_free_idx;
    wire              wb_alloc_valid;
    wire [ QPN_W-1:0] wb_alloc_qpn;
    wire              wbd_valid;
    wire [  WB_W-1:0] wbd_idx;
    wire [LINE_W-1:0] wbd_data;
    // Hit FIFO push
    wire              hit_valid;
    wire              hit_ready;
    wire              hit_req;
    wire              hit_victim;
    wire              hit_fill;
    wire [LIDX_W-1:0] hit_line;
    wire [  CL_W-1:0] hit_client;
    wire [TAGC_W-1:0] hit_tag;
    wire              hit_write;
    wire [  OP_W-1:0] hit_wr_op;
    wire [ WORDS-1:0] hit_wmask;
    wire [SLOT_W-1:0] hit_slot;
    wire [  WB_W-1:0] hit_wb_idx;
    wire              hc_dec_valid;
    wire [LIDX_W-1:0] hc_dec_line;
    // Queue descriptors and the spill queue
    wire              qd_avail;
    wire [  QD_W-1:0] qd_free_idx;
    wire              qd_take;
    wire              qd_release_valid;
    wire [  QD_W-1:0] qd_release_idx;
    wire              spill_active;
    wire              spill_inc;
    wire              spill_done;
    // Logical queue enqueue and drain jobs
    wire              enq_valid;
    wire              enq_ready;
    wire [  QD_W-1:0] enq_qid;
    wire [ QPN_W-1:0] enq_qpn;
    wire [  CL_W-1:0] enq_client;
    wire [TAGC_W-1:0] enq_tag;
    wire              enq_write;
    wire [  OP_W-1:0] enq_wr_op;
    wire [ WORDS-1:0] enq_wmask;
    wire [SLOT_W-1:0] enq_slot;
    wire              job_valid;
    wire              job_ready;
    wire [  QD_W-1:0] job_qid;
    wire [ CNT_W-1:0] job_count;
    // Fill commands
    wire              miss_valid;
    wire              miss_ready;
    wire [ QPN_W-1:0] miss_qpn;
    wire [ WAY_W-1:0] miss_way;
    // Read completions
    wire              cmp_valid;
    wire [  CL_W-1:0] cmp_client;
    wire [SLOT_W-1:0] cmp_slot;
    wire [TAGC_W-1:0] cmp_tag;
    wire [LINE_W-1:0] cmp_data;
    // Events
    wire              evt_hit;
    wire              evt_miss;
    wire              evt_merge;
    wire              evt_evict;
    wire              evt_park;
    wire              evt_stall;
    wire              evt_wb;

    assign run = arb_init_done && lookup_init_done && drain_init_done;

    // The table's free count is observed by its bound checker only (the decision uses the
    // registered free flag), and so is the fill engine's report push.
    wire unused_bmt_free_count = ^bmt_free_count ^ fqerr_pushed;
    assign init_done = run;

    // ---------------------------------------------------------------------------------------------
    // Request arbiter (credits, slot free list, lookup stage 1 register)
    // ---------------------------------------------------------------------------------------------
    omr_ctx_req_arb #(
        .NUM_CLIENTS    (NUM_CLIENTS),
        .QPN_W          (QPN_W),
        .CTX_WAYS       (CTX_WAYS),
        .CTX_ROB_ENTRIES(CTX_ROB_ENTRIES),
        .BMT_ENTRIES    (BMT_ENTRIES)
    ) u_req_arb (
        .clk            (clk),
        .rst            (rst),
        .run            (run),
        .s_ctx_req_valid(s_ctx_req_valid),
        .s_ctx_req_ready(s_ctx_req_ready),
        .s_ctx_req_qpn  (s_ctx_req_qpn),
        .s_ctx_req_write(s_ctx_req_write),
        .s_ctx_req_op   (s_ctx_req_op),
        .s_ctx_req_wmask(s_ctx_req_wmask),
        .s_ctx_req_wdata(s_ctx_req_wdata),
        .s_ctx_req_tag  (s_ctx_req_tag),
        .s_fill_valid   (fill_valid),
        .s_fill_ready   (fill_ready),
        .s_fill_qpn     (fill_qpn),
        .s_fill_way     (fill_way),
        .s_fill_err     (fill_err),
        .s_pmark_valid  (pmark_valid),
        .s_pmark_ready  (pmark_ready),
        .s_pmark_qpn    (pmark_qpn),
        .s_reinj_valid  (reinj_valid),
        .s_reinj_ready  (reinj_ready),
        .s_reinj_qpn    (reinj_qpn),
        .s_reinj_client (reinj_client),
        .s_reinj_tag    (reinj_tag),
        .s_reinj_write  (reinj_write),
        .s_reinj_wr_op  (reinj_wr_op),
        .s_reinj_wmask  (reinj_wmask),
        .s_reinj_slot   (reinj_slot),
        .s_reinj_spill  (reinj_spill),
        .s_retry_valid  (retry_valid),
        .s_retry_ready  (retry_ready),
        .s_retry_idx    (retry_idx),
        .s_retry_qpn    (retry_qpn),
        .wr_credit_ret  (wr_credit_ret),
        .wr_entry_free  (wr_entry_free),
        .slot_free_valid(slot_free_valid),
        .slot_free      (slot_free),
        .m_wd_valid     (wd_valid),
        .m_wd_entry     (wd_entry),
        .m_wd_data      (wd_data),
        .m_op_valid     (op_valid),
        .m_op_client_req(op_client_req),
        .m_op_reinj     (op_reinj),
        .m_op_fill      (op_fill),
        .m_op_retry     (op_retry),
        .m_op_spill     (op_spill),
        .m_op_pmark     (op_pmark),
        .m_op_qpn       (op_qpn),
        .m_op_client    (op_client),
        .m_op_tag       (op_tag),
        .m_op_write     (op_write),
        .m_op_wr_op     (op_wr_op),
        .m_op_wmask     (op_wmask),
        .m_op_slot      (op_slot),
        .m_op_way       (op_way),
        .m_op_bmt       (op_bmt),
        .m_op_err       (op_err),
        .free_init_done (arb_init_done),
        .evt_stall      (evt_stall)
    );

    // ---------------------------------------------------------------------------------------------
    // Lookup pipeline (tag RAM, decision)
    // ---------------------------------------------------------------------------------------------
    omr_ctx_lookup #(
        .NUM_CLIENTS    (NUM_CLIENTS),
        .QPN_W          (QPN_W),
        .CTX_ENTRIES    (CTX_ENTRIES),
        .CTX_WAYS       (CTX_WAYS),
        .CTX_ROB_ENTRIES(CTX_ROB_ENTRIES),
        .BMT_ENTRIES    (BMT_ENTRIES),
        .WB_ENTRIES     (WB_ENTRIES),
        .HIT_DEPTH      (HIT_DEPTH),
        .CTX_QDS        (CTX_QDS)
    ) u_lookup (
        .clk               (clk),
        .rst               (rst),
        .s_op_valid        (op_valid),
        .s_op_client_req   (op_client_req),
        .s_op_reinj        (op_reinj),
        .s_op_fill         (op_fill),
        .s_op_retry        (op_retry),
        .s_op_spill        (op_spill),
        .s_op_pmark        (op_pmark),
        .s_op_qpn          (op_qpn),
        .s_op_client       (op_client),
        .s_op_tag          (op_tag),
        .s_op_write        (op_write),
        .s_op_wr_op        (op_wr_op),
        .s_op_wmask        (op_wmask),
        .s_op_slot         (op_slot),
        .s_op_way          (op_way),
        .s_op_bmt          (op_bmt),
        .s_op_err          (op_err),
        .hc_dec_valid      (hc_dec_valid),
        .hc_dec_line       (hc_dec_line),
        .bmt_cmp_qpn       (bmt_cmp_qpn),
        .bmt_match_valid   (bmt_match_valid),
        .bmt_match_idx     (bmt_match_idx),
        .bmt_set_any       (bmt_set_any),
        .bmt_match_qd      (bmt_match_qd),
        .bmt_match_spill   (bmt_match_spill),
        .bmt_free_any      (bmt_free_any),
        .bmt_rd_idx        (bmt_rd_idx),
        .bmt_rd_count      (bmt_rd_count),
        .bmt_rd_qd         (bmt_rd_qd),
        .bmt_rd_spill      (bmt_rd_spill),
        .bmt_inc_valid     (bmt_inc_valid),
        .bmt_inc_idx       (bmt_inc_idx),
        .bmt_alloc_valid   (bmt_alloc_valid),
        .bmt_alloc_qpn     (bmt_alloc_qpn),
        .bmt_alloc_qd      (bmt_alloc_qd),
        .bmt_alloc_spill   (bmt_alloc_spill),
        .bmt_release_valid (bmt_release_valid),
        .bmt_release_idx   (bmt_release_idx),
        .bmt_fail_valid    (bmt_fail_valid),
        .bmt_fail_idx      (bmt_fail_idx),
        .ev_set_valid      (ev_set_valid),
        .ev_set            (ev_set),
        .ev_hc_valid       (ev_hc_valid),
        .ev_hc_set         (ev_hc_set),
        .wb_cmp_qpn        (wb_cmp_qpn),
        .wb_pend_match     (wb_pend_match),
        .wb_mark_match     (wb_mark_match),
        .wb_mark_clr_valid (wb_mark_clr_valid),
        .wb_free_valid     (wb_free_valid),
        .wb_free_idx       (wb_free_idx),
        .wb_alloc_valid    (wb_alloc_valid),
        .wb_alloc_qpn      (wb_alloc_qpn),
        .qd_avail          (qd_avail),
        .qd_free_idx       (qd_free_idx),
        .qd_take           (qd_take),
        .m_qd_release_valid(qd_release_valid),
        .m_qd_release_idx  (qd_release_idx),
        .spill_active      (spill_active),
        .spill_inc         (spill_inc),
        .spill_done        (spill_done),
        .m_hit_valid       (hit_valid),
        .m_hit_ready       (hit_ready),
        .m_hit_req         (hit_req),
        .m_hit_victim      (hit_victim),
        .m_hit_fill        (hit_fill),
        .m_hit_line        (hit_line),
        .m_hit_client      (hit_client),
        .m_hit_tag         (hit_tag),
        .m_hit_write       (hit_write),
        .m_hit_wr_op       (hit_wr_op),
        .m_hit_wmask       (hit_wmask),
        .m_hit_slot        (hit_slot),
        .m_hit_wb_idx      (hit_wb_idx),
        .m_enq_valid       (enq_valid),
        .m_enq_ready       (enq_ready),
        .m_enq_qid         (enq_qid),
        .m_enq_qpn         (enq_qpn),
        .m_enq_client      (enq_client),
        .m_enq_tag         (enq_tag),
        .m_enq_write       (enq_write),
        .m_enq_wr_op       (enq_wr_op),
        .m_enq_wmask       (enq_wmask),
        .m_enq_slot        (enq_slot),
        .m_job_valid       (job_valid),
        .m_job_ready       (job_ready),
        .m_job_qid         (job_qid),
        .m_job_count       (job_count),
        .m_miss_valid      (miss_valid),
        .m_miss_ready      (miss_ready),
        .m_miss_qpn        (miss_qpn),
        .m_miss_way        (miss_way),
        .m_miss_refuse     (miss_refuse),
        .evt_hit           (evt_hit),
        .evt_miss          (evt_miss),
        .evt_merge         (evt_merge),
        .evt_evict         (evt_evict),
        .evt_park          (evt_park),
        .init_done         (lookup_init_done)
    );

    // ---------------------------------------------------------------------------------------------
    // Blocked-miss table
    // ---------------------------------------------------------------------------------------------
    omr_ctx_bmt #(
        .BMT_ENTRIES    (BMT_ENTRIES),
        .QPN_W          (QPN_W),
        .SET_W          (SET_W),
        .CTX_ROB_ENTRIES(CTX_ROB_ENTRIES),
        .CTX_QDS        (CTX_QDS)
    ) u_bmt (
        .clk          (clk),
        .rst          (rst),
        .cmp_qpn      (bmt_cmp_qpn),
        .match_valid  (bmt_match_valid),
        .match_idx    (bmt_match_idx),
        .set_any      (bmt_set_any),
        .match_qd     (bmt_match_qd),
        .match_spill  (bmt_match_spill),
        .rd_idx       (bmt_rd_idx),
        .rd_count     (bmt_rd_count),
        .rd_qd        (bmt_rd_qd),
        .rd_spill     (bmt_rd_spill),
        .free_count   (bmt_free_count),
        .free_any_reg (bmt_free_any),
        .inc_valid    (bmt_inc_valid),
        .inc_idx      (bmt_inc_idx),
        .alloc_valid  (bmt_alloc_valid),
        .alloc_qpn    (bmt_alloc_qpn),
        .alloc_qd     (bmt_alloc_qd),
        .alloc_spill  (bmt_alloc_spill),
        .release_valid(bmt_release_valid),
        .release_idx  (bmt_release_idx),
        .fail_valid   (bmt_fail_valid),
        .fail_idx     (bmt_fail_idx),
        .ev_set_valid (ev_set_valid),
        .ev_set       (ev_set),
        .ev_hc_valid  (ev_hc_valid),
        .ev_hc_set    (ev_hc_set),
        .ev_all       (ev_wb_free),
        .m_retry_valid(retry_valid),
        .m_retry_ready(retry_ready),
        .m_retry_idx  (retry_idx),
        .m_retry_qpn  (retry_qpn)
    );

    // ---------------------------------------------------------------------------------------------
    // Logical queues, descriptor pool, spill queue and drain
    // ---------------------------------------------------------------------------------------------
    omr_ctx_drain #(
        .NUM_CLIENTS    (NUM_CLIENTS),
        .QPN_W          (QPN_W),
        .CTX_ROB_ENTRIES(CTX_ROB_ENTRIES),
        .CTX_QDS        (CTX_QDS)
    ) u_drain (
        .clk               (clk),
        .rst               (rst),
        .s_enq_valid       (enq_valid),
        .s_enq_ready       (enq_ready),
        .s_enq_qid         (enq_qid),
        .s_enq_qpn         (enq_qpn),
        .s_enq_client      (enq_client),
        .s_enq_tag         (enq_tag),
        .s_enq_write       (enq_write),
        .s_enq_wr_op       (enq_wr_op),
        .s_enq_wmask       (enq_wmask),
        .s_enq_slot        (enq_slot),
        .s_job_valid       (job_valid),
        .s_job_ready       (job_ready),
        .s_job_qid         (job_qid),
        .s_job_count       (job_count),
        .qd_avail          (qd_avail),
        .qd_free_idx       (qd_free_idx),
        .qd_take           (qd_take),
        .s_qd_release_valid(qd_release_valid),
        .s_qd_release_idx  (qd_release_idx),
        .spill_inc         (spill_inc),
        .spill_done        (spill_done),
        .bmt_free_any      (bmt_free_any),
        .spill_active      (spill_active),
        .m_reinj_valid     (reinj_valid),
        .m_reinj_ready     (reinj_ready),
        .m_reinj_qpn       (reinj_qpn),
        .m_reinj_client    (reinj_client),
        .m_reinj_tag       (reinj_tag),
        .m_reinj_write     (reinj_write),
        .m_reinj_wr_op     (reinj_wr_op),
        .m_reinj_wmask     (reinj_wmask),
        .m_reinj_slot      (reinj_slot),
        .m_reinj_spill     (reinj_spill),
        .init_done         (drain_init_done)
    );

    // ---------------------------------------------------------------------------------------------
    // Execute stage (hit FIFO, data RAM)
    // ---------------------------------------------------------------------------------------------
    omr_ctx_exec #(
        .NUM_CLIENTS    (NUM_CLIENTS),
        .CTX_ENTRIES    (CTX_ENTRIES),
        .CTX_ROB_ENTRIES(CTX_ROB_ENTRIES),
        .WB_ENTRIES     (WB_ENTRIES),
        .HIT_DEPTH      (HIT_DEPTH)
    ) u_exec (
        .clk          (clk),
        .rst          (rst),
        .s_hit_valid  (hit_valid),
        .s_hit_ready  (hit_ready),
        .s_hit_req    (hit_req),
        .s_hit_victim (hit_victim),
        .s_hit_fill   (hit_fill),
        .s_hit_line   (hit_line),
        .s_hit_client (hit_client),
        .s_hit_tag    (hit_tag),
        .s_hit_write  (hit_write),
        .s_hit_wr_op  (hit_wr_op),
        .s_hit_wmask  (hit_wmask),
        .s_hit_slot   (hit_slot),
        .s_hit_wb_idx (hit_wb_idx),
        .s_wd_valid   (wd_valid),
        .s_wd_entry   (wd_entry),
        .s_wd_data    (wd_data),
        .s_fill_line  (fill_data),
        .hc_dec_valid (hc_dec_valid),
        .hc_dec_line  (hc_dec_line),
        .wr_credit_ret(wr_credit_ret),
        .wr_entry_free(wr_entry_free),
        .cmp_valid    (cmp_valid),
        .cmp_client   (cmp_client),
        .cmp_slot     (cmp_slot),
        .cmp_tag      (cmp_tag),
        .cmp_data     (cmp_data),
        .wbd_valid    (wbd_valid),
        .wbd_idx      (wbd_idx),
        .wbd_data     (wbd_data)
    );

    // ---------------------------------------------------------------------------------------------
    // Response stage (reorder buffer, per-client completion FIFOs, response registers)
    // ---------------------------------------------------------------------------------------------
    omr_ctx_rsp #(
        .NUM_CLIENTS    (NUM_CLIENTS),
        .CTX_ROB_ENTRIES(CTX_ROB_ENTRIES)
    ) u_rsp (
        .clk            (clk),
        .rst            (rst),
        .s_cmp_valid    (cmp_valid),
        .s_cmp_client   (cmp_client),
        .s_cmp_slot     (cmp_slot),
        .s_cmp_tag      (cmp_tag),
        .s_cmp_data     (cmp_data),
        .m_ctx_rsp_valid(m_ctx_rsp_valid),
        .m_ctx_rsp_ready(m_ctx_rsp_ready),
        .m_ctx_rsp_tag  (m_ctx_rsp_tag),
        .m_ctx_rsp_data (m_ctx_rsp_data),
        .slot_free_valid(slot_free_valid),
        .slot_free      (slot_free)
    );

    // ---------------------------------------------------------------------------------------------
    // Fill engine (DMA read client)
    // ---------------------------------------------------------------------------------------------
    omr_ctx_fill #(
        .QPN_W      (QPN_W),
        .CTX_ENTRIES(CTX_ENTRIES),
        .CTX_WAYS   (CTX_WAYS),
        .DATA_W     (DATA_W)
    ) u_fill (
        .clk            (clk),
        .rst            (rst),
        .cfg_ctx_base   (cfg_ctx_base),
        .s_miss_valid   (miss_valid),
        .s_miss_ready   (miss_ready),
        .s_miss_qpn     (miss_qpn),
        .s_miss_way     (miss_way),
        .s_miss_refuse  (miss_refuse),
        .m_rd_req_valid (m_rd_req_valid),
        .m_rd_req_ready (m_rd_req_ready),
        .m_rd_req_addr  (m_rd_req_addr),
        .m_rd_req_len   (m_rd_req_len),
        .m_rd_req_tag   (m_rd_req_tag),
        .s_rd_data_valid(s_rd_data_valid),
        .s_rd_data_ready(s_rd_data_ready),
        .s_rd_data_data (s_rd_data_data),
        .s_rd_data_last (s_rd_data_last),
        .s_rd_data_tag  (s_rd_data_tag),
        .s_rd_data_err  (s_rd_data_err),
        .m_fill_valid   (fill_valid),
        .m_fill_ready   (fill_ready),
        .m_fill_qpn     (fill_qpn),
        .m_fill_way     (fill_way),
        .m_fill_data    (fill_data),
        .m_fill_err     (fill_err),
        .m_qerr_valid   (fqerr_valid),
        .m_qerr_ready   (fqerr_ready),
        .m_qerr_qpn     (fqerr_qpn),
        .m_poison_valid (fqerr_pushed)
    );

    // ---------------------------------------------------------------------------------------------
    // Write-back engine (DMA write client)
    // ---------------------------------------------------------------------------------------------
    omr_ctx_wb #(
        .QPN_W     (QPN_W),
        .DATA_W    (DATA_W),
        .WB_ENTRIES(WB_ENTRIES),
        .WB_RETRIES(WB_RETRIES)
    ) u_wb (
        .clk            (clk),
        .rst            (rst),
        .cfg_ctx_base   (cfg_ctx_base),
        .cmp_qpn        (wb_cmp_qpn),
        .pend_match     (wb_pend_match),
        .mark_match     (wb_mark_match),
        .mark_clr_valid (wb_mark_clr_valid),
        .m_pmark_valid  (pmark_valid),
        .m_pmark_ready  (pmark_ready),
        .m_pmark_qpn    (pmark_qpn),
        .free_valid     (wb_free_valid),
        .free_idx       (wb_free_idx),
        .alloc_valid    (wb_alloc_valid),
        .alloc_qpn      (wb_alloc_qpn),
        .s_wbd_valid    (wbd_valid),
        .s_wbd_idx      (wbd_idx),
        .s_wbd_data     (wbd_data),
        .m_wr_req_valid (m_wr_req_valid),
        .m_wr_req_ready (m_wr_req_ready),
        .m_wr_req_addr  (m_wr_req_addr),
        .m_wr_req_len   (m_wr_req_len),
        .m_wr_req_tag   (m_wr_req_tag),
        .m_wr_data_valid(m_wr_data_valid),
        .m_wr_data_ready(m_wr_data_ready),
        .m_wr_data_data (m_wr_data_data),
        .m_wr_data_last (m_wr_data_last),
        .s_wr_rsp_valid (s_wr_rsp_valid),
        .s_wr_rsp_ready (s_wr_rsp_ready),
        .s_wr_rsp_tag   (s_wr_rsp_tag),
        .s_wr_rsp_err   (s_wr_rsp_err),
        .ev_free        (ev_wb_free),
        .evt_wb         (evt_wb),
        .m_qerr_valid   (wqerr_valid),
        .m_qerr_ready   (wqerr_ready),
        .m_qerr_qpn     (wqerr_qpn)
    );

    // ---------------------------------------------------------------------------------------------
    // QP error output: fill errors first, then failed write-backs (each from its engine's report
    // FIFO). A failed fill's QP is marked by the lookup decision of its fill completion, before
    // any request merged into the fill sees the error line; the fill engine's report push
    // (fqerr_pushed) is observed by its bound checker only.
    // ---------------------------------------------------------------------------------------------
    assign m_qperr_valid  = fqerr_valid || wqerr_valid;
    assign m_qperr_qpn    = fqerr_valid ? fqerr_qpn : wqerr_qpn;
    assign m_qperr_status = `OMR_CQS_LOC_DMA_ERR;
    assign fqerr_ready    = m_qperr_ready;
    assign wqerr_ready    = m_qperr_ready && !fqerr_valid;

    // ---------------------------------------------------------------------------------------------
    // Counter events (registered)
    // ---------------------------------------------------------------------------------------------
    reg [`OMR_EVT_UNIT_W-1:0] evt_reg;
    reg [`OMR_EVT_UNIT_W-1:0] evt_next;

    always @* begin
        evt_next             = {`OMR_EVT_UNIT_W{1'b0}};
        evt_next[EVT_HIT]    = evt_hit;
        evt_next[EVT_MISS]   = evt_miss;
        evt_next[EVT_MERGE]  = evt_merge;
        evt_next[EVT_EVICT]  = evt_evict;
        evt_next[EVT_WB]     = evt_wb;
        evt_next[EVT_STALL]  = evt_stall;
        evt_next[EVT_PARK]   = evt_park;
        evt_next[EVT_QP_ERR] = m_qperr_valid && m_qperr_ready;
    end

    always @(posedge clk) begin
        if (rst) begin
            evt_reg <= {`OMR_EVT_UNIT_W{1'b0}};
        end else begin
            evt_reg <= evt_next;
        end
    end

    assign evt = evt_reg;

endmodule

`default_nettype wire
