// omr_rdq: Read response placement. One slot per RDMA Read response packet, from its header's
// acceptance by the requester ACK handling (alloc, in header order, which is the payload order)
// to the end of its placement. A decision per slot (s_dec) says discard or place (QPN, the Read
// WQE's place in the send queue, the byte offset of the packet in the Read's local buffer,
// last response). A place decision names a Read record (SLOTS records: the Read's SGE list in
// the SGE RAM, its sum and the walk position of its next response): the record of the same
// Read (QPN, SQ index) when the packet continues it (its offset is where the Read's previous
// placed response ended, and not 0), else a free record, loaded by a WQE read (one or two
// requests on the shared DMA read client, tag = 128 + record) whose beats omr_rdq_sge turns
// into the record's SGE entries. So a Read's WQE is read once, not once per response.
// omr_rdq_place takes the slots in arrival order as each is ready (its record loaded) and writes
// or discards its payload (DMA write client, tag = slot). Write responses come back in request
// order; a slot whose requests are all answered ends: a placed last response, or a failed slot
// (WQE read error, SGEs too short, write error), is reported on m_done; then the slot is free.
// A QP notice whose state is reset or init (s_qpcfg, served the next cycle) ends the QP's
// records (no later decision continues them) and its decided place slots: one not yet taken for
// placement discards its payload, and a Read's last response is reported with err.
// Latency: decision to WQE read request 2 cycles; last WQE quad to placement start 2 cycles.
// Handshakes: valid/ready on every stream except alloc and s_dec (always accepted: a slot gets
// exactly one decision) and s_wr_rsp (ready is 1).
`default_nettype none
`include "omr_defs.vh"

module omr_rdq #(
    parameter CONFIG = `OMR_CFG_ENCLOSURE_100G,
    // QP number width
    parameter QPN_W  = `OMR_CFG_SEL(CONFIG, 14, 6),
    // Payload and DMA data width: 128, 256 or 512
    parameter DATA_W = `OMR_CFG_SEL(CONFIG, 512, 128),
    // Placement slots (a power of two, 2 to 64)
    parameter SLOTS  = `OMR_CFG_SEL(CONFIG, 16, 8)
) (
    // Clock and reset
    input  wire                       clk,
    input  wire                       rst,
    // Slot allocation (ACK handling input)
    output wire                       free_valid,
    output wire [  $clog2(SLOTS)-1:0] free_idx,
    input  wire                       alloc,
    input  wire [ `OMR_DMA_LEN_W-1:0] alloc_plen,
    // Decisions
    input  wire                       s_dec_valid,
    input  wire [  $clog2(SLOTS)-1:0] s_dec_slot,
    input  wire                       s_dec_place,
    input  wire [                2:0] s_dec_reason,
    input  wire [          QPN_W-1:0] s_dec_qpn,
    input  wire                       s_dec_last,
    input  wire [    `OMR_ADDR_W-7:0] s_dec_sq_base,
    input  wire [                3:0] s_dec_sq_log,
    input  wire [ `OMR_SEG_IDX_W-1:0] s_dec_sq_idx,
    input  wire [                2:0] s_dec_nseg,
    input  wire [               31:0] s_dec_off,
    // QP notice (observed: one per notice taken); the reset or init state ends the
    // QP's Read records and placement slots
    input  wire                       s_qpcfg_valid,
    input  wire [          QPN_W-1:0] s_qpcfg_qpn,
    input  wire [     `OMR_QPS_W-1:0] s_qpcfg_state,
    // Response payload beats
    input  wire                       s_data_valid,
    output wire                       s_data_ready,
    input  wire [         DATA_W-1:0] s_data_data,
    input  wire                       s_data_last,
    // WQE reads (shared DMA read client)
    output wire                       m_rd_req_valid,
    input  wire                       m_rd_req_ready,
    output wire [    `OMR_ADDR_W-1:0] m_rd_req_addr,
    output wire [ `OMR_DMA_LEN_W-1:0] m_rd_req_len,
    output wire [ `OMR_DMA_TAG_W-1:0] m_rd_req_tag,
    input  wire                       s_rd_data_valid,
    output wire                       s_rd_data_ready,
    input  wire [         DATA_W-1:0] s_rd_data_data,
    input  wire [ `OMR_DMA_TAG_W-1:0] s_rd_data_tag,
    input  wire                       s_rd_data_err,
    // DMA write client OMR_DMA_WR_RDPLACE
    output wire                       m_wr_req_valid,
    input  wire                       m_wr_req_ready,
    output wire [    `OMR_ADDR_W-1:0] m_wr_req_addr,
    output wire [ `OMR_DMA_LEN_W-1:0] m_wr_req_len,
    output wire [ `OMR_DMA_TAG_W-1:0] m_wr_req_tag,
    output wire                       m_wr_data_valid,
    input  wire                       m_wr_data_ready,
    output wire [         DATA_W-1:0] m_wr_data_data,
    output wire                       m_wr_data_last,
    input  wire                       s_wr_rsp_valid,
    output wire                       s_wr_rsp_ready,
    input  wire [ `OMR_DMA_TAG_W-1:0] s_wr_rsp_tag,
    input  wire                       s_wr_rsp_err,
    // Reports to the ACK handling
    output wire                       m_done_valid,
    input  wire                       m_done_ready,
    output wire [  $clog2(SLOTS)-1:0] m_done_slot,
    output wire [          QPN_W-1:0] m_done_qpn,
    output wire                       m_done_last,
    output wire                       m_done_err,
    // Events
    output wire [`OMR_EVT_UNIT_W-1:0] evt
);

    localparam SLOT_W = $clog2(SLOTS);
    localparam LW = `OMR_DMA_LEN_W;
    localparam SQ_W = `OMR_SEG_IDX_W;
    localparam BASE_W = `OMR_ADDR_W - 6;
    localparam CNT_W = 5;
    localparam [SLOTS-1:0] ONE = {{(SLOTS - 1) {1'b0}}, 1'b1};
    localparam RPT_W = SLOT_W + QPN_W + 2;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((CONFIG != `OMR_CFG_ENCLOSURE_100G) && (CONFIG != `OMR_CFG_BOOT_25G)) begin : g_bad_cfg
            omr_param_error_rdq_config u_error ();
        end
        if ((SLOTS < 2) || (SLOTS > 64) || (SLOTS != (1 << SLOT_W))) begin : g_bad_slots
            omr_param_error_rdq_slots u_error ();
        end
        if ((DATA_W != 128) && (DATA_W != 256) && (DATA_W != 512)) begin : g_bad_data_w
            omr_param_error_rdq_data_w u_error ();
        end
        if ((QPN_W < 1) || (QPN_W > 14)) begin : g_bad_qpn_w
            omr_param_error_rdq_qpn_w u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // QP notice register: a notice whose state is reset or init is served in the cycle after
    // it is taken (ntc_valid, ntc_qpn), by compares of registers: the slots' and records' QPNs,
    // and the QPN of a decision in that cycle
    // ---------------------------------------------------------------------------------------------
    wire             ntc_valid;
    wire [QPN_W-1:0] ntc_qpn;

    omr_qp_notice #(
        .QPN_W(QPN_W)
    ) u_notice (
        .clk      (clk),
        .rst      (rst),
        .s_valid  (s_qpcfg_valid),
        .s_qpn    (s_qpcfg_qpn),
        .s_state  (s_qpcfg_state),
        .end_valid(ntc_valid),
        .end_qpn  (ntc_qpn)
    );

    wire                    dec_ntc = ntc_valid && (s_dec_qpn == ntc_qpn);

    // ---------------------------------------------------------------------------------------------
    // Slot table: control bits (reset) and the decision record (datapath)
    // ---------------------------------------------------------------------------------------------
    reg  [       SLOTS-1:0] busy_reg;  // allocated
    reg  [       SLOTS-1:0] ready_reg;  // decided, and loaded when placed: the engine may take it
    reg  [       SLOTS-1:0] place_reg;  // placement (else discard)
    reg  [       SLOTS-1:0] fail_reg;  // failed placement: payload discarded, reported with err
    reg  [       SLOTS-1:0] issued_reg;  // every request (or the discard) is queued
    reg  [       SLOTS-1:0] ended_reg;  // a place slot whose QP's notice ended it
    wire [       SLOTS-1:0] ntc_slot;  // ended by the notice served now
    reg  [ SLOTS*CNT_W-1:0] nreq_reg;  // requests issued
    reg  [ SLOTS*CNT_W-1:0] nrsp_reg;  // write responses received
    reg  [       SLOTS-1:0] last_reg;
    reg  [ SLOTS*QPN_W-1:0] qpn_reg;
    reg  [    SLOTS*LW-1:0] plen_reg;
    reg  [    SLOTS*32-1:0] end_reg;  // off + plen: the SGEs must reach it
    reg  [SLOTS*SLOT_W-1:0] srec_reg;  // Read record of a place decision

    wire [       SLOTS-1:0] alloc_oh = alloc ? (ONE << free_idx) : {SLOTS{1'b0}};
    wire [       SLOTS-1:0] dec_oh = s_dec_valid ? (ONE << s_dec_slot) : {SLOTS{1'b0}};
    wire [       SLOTS-1:0] free_oh;
    wire [       SLOTS-1:0] unused_free_oh;
    wire [       SLOTS-1:0] tf_oh;
    wire [       SLOTS-1:0] iss_oh;
    wire [       SLOTS-1:0] req_oh;
    wire [       SLOTS-1:0] rsp_oh;
    wire                    ld_done_valid;
    wire [      SLOT_W-1:0] ld_done_slot;
    wire                    ld_done_fail;
    wire [            32:0] ld_done_total;
    wire [             3:0] ld_done_pos_idx;
    wire [            31:0] ld_done_pos_in;
    wire                    take_fail;
    wire [      SLOT_W-1:0] dec_rec;
    wire [            31:0] dec_end;
    wire                    eng_take;
    wire [      SLOT_W-1:0] head_slot;
    wire                    pl_req;
    wire                    pl_issued;
    wire [      SLOT_W-1:0] pl_slot;

    omr_prio_enc #(
        .N(SLOTS)
    ) u_free_enc (
        .in        (~busy_reg),
        .out_valid (free_valid),
        .out_idx   (free_idx),
        .out_onehot(unused_free_oh)
    );

    assign tf_oh  = eng_take && take_fail ? (ONE << head_slot) : {SLOTS{1'b0}};
    assign iss_oh = pl_issued ? (ONE << pl_slot) : {SLOTS{1'b0}};
    assign req_oh = pl_req ? (ONE << pl_slot) : {SLOTS{1'b0}};
    assign rsp_oh = s_wr_rsp_valid ? (ONE << s_wr_rsp_tag[SLOT_W-1:0]) : {SLOTS{1'b0}};

    genvar k;
    generate
        for (k = 0; k < SLOTS; k = k + 1) begin : g_slot
            always @(posedge clk) begin
                if (rst) begin
                    busy_reg[k]              <= 1'b0;
                    ready_reg[k]             <= 1'b0;
                    place_reg[k]             <= 1'b0;
                    fail_reg[k]              <= 1'b0;
                    issued_reg[k]            <= 1'b0;
                    ended_reg[k]             <= 1'b0;
                    nreq_reg[CNT_W*k+:CNT_W] <= {CNT_W{1'b0}};
                    nrsp_reg[CNT_W*k+:CNT_W] <= {CNT_W{1'b0}};
                end else if (alloc_oh[k]) begin
                    busy_reg[k]              <= 1'b1;
                    ready_reg[k]             <= 1'b0;
                    place_reg[k]             <= 1'b0;
                    fail_reg[k]              <= 1'b0;
                    issued_reg[k]            <= 1'b0;
                    ended_reg[k]             <= 1'b0;
                    nreq_reg[CNT_W*k+:CNT_W] <= {CNT_W{1'b0}};
                    nrsp_reg[CNT_W*k+:CNT_W] <= {CNT_W{1'b0}};
                end else begin
                    if (ntc_slot[k]) begin
                        ended_reg[k] <= 1'b1;
                    end
                    if (free_oh[k]) begin
                        busy_reg[k] <= 1'b0;
                    end
                    if (dec_oh[k]) begin
                        place_reg[k] <= s_dec_place;
                        ready_reg[k] <= 1'b1;
                    end
                    // a place decision whose record failed its load or is too short
                    if (tf_oh[k]) begin
                        fail_reg[k] <= 1'b1;
                    end
                    if (iss_oh[k]) begin
                        issued_reg[k] <= 1'b1;
                    end
                    if (req_oh[k]) begin
                        nreq_reg[CNT_W*k+:CNT_W] <= nreq_reg[CNT_W*k+:CNT_W] + 1'b1;
                    end
                    if (rsp_oh[k]) begin
                        nrsp_reg[CNT_W*k+:CNT_W] <= nrsp_reg[CNT_W*k+:CNT_W] + 1'b1;
                        if (s_wr_rsp_err) begin
                            fail_reg[k] <= 1'b1;
                        end
                    end
                end
            end

            // A place slot of the notice's QP: decided earlier, or decided now
            assign ntc_slot[k] = busy_reg[k] && ((ntc_valid && ready_reg[k] && place_reg[k] &&
                (qpn_reg[QPN_W*k+:QPN_W] == ntc_qpn)) || (dec_oh[k] && s_dec_place && dec_ntc));

            always @(posedge clk) begin
                if (alloc_oh[k]) begin
                    plen_reg[LW*k+:LW] <= alloc_plen;
                end
                if (dec_oh[k]) begin
                    last_reg[k]                <= s_dec_last;
                    qpn_reg[QPN_W*k+:QPN_W]    <= s_dec_qpn;
                    end_reg[32*k+:32]          <= dec_end;
                    srec_reg[SLOT_W*k+:SLOT_W] <= dec_rec;
                end
            end
        end
    endgenerate

    assign s_wr_rsp_ready = 1'b1;

    // ---------------------------------------------------------------------------------------------
    // Arrival-order queue: slot indices in allocation order; its head goes to the engine when
    // the slot is ready
    // ---------------------------------------------------------------------------------------------
    wire                       ord_valid;
    wire                       ord_ready_unused;
    wire [$clog2(SLOTS+1)-1:0] ord_level_unused;
    wire                       head_ready;
    wire                       pl_job_ready;

    omr_fifo_sync #(
        .WIDTH(SLOT_W),
        .DEPTH(SLOTS)
    ) u_ord_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(alloc),
        .s_ready(ord_ready_unused),
        .s_data (free_idx),
        .m_valid(ord_valid),
        .m_ready(eng_take),
        .m_data (head_slot),
        .level  (ord_level_unused)
    );

    assign eng_take = head_ready && pl_job_ready;

    // ---------------------------------------------------------------------------------------------
    // Read records: a Read's SGE list (SGE RAM entries {record, 0 .. 15}), read once from its WQE,
    // with the sum of its lengths and the walk position of its next response. A record is
    // referenced by every place decision naming it until that response's requests are queued
    // (m_issued); only an unreferenced record is taken for a new Read, so at most SLOTS - 1 are
    // referenced when a decision comes and one is always free. Same-Read match: QPN and SQ index
    // of a valid record, and the packet's offset where the Read's previous place decision ended
    // (not 0: a Read's first response, and so a WQE since written into the same SQ entry, always
    // loads its own record; a new record of a Read invalidates the older one of the same Read,
    // and the decision of a Read's last response its record).
    // ---------------------------------------------------------------------------------------------
    localparam REF_W = SLOT_W + 1;
    reg  [      SLOTS-1:0] rv_reg;  // the Read's later responses may use the record
    reg  [      SLOTS-1:0] rload_reg;  // SGEs loaded
    reg  [      SLOTS-1:0] rfail_reg;  // the WQE read had an error
    reg  [SLOTS*REF_W-1:0] rref_reg;  // place decisions referencing the record
    reg  [SLOTS*QPN_W-1:0] rqpn_reg;
    reg  [ SLOTS*SQ_W-1:0] ridx_reg;
    reg  [   SLOTS*32-1:0] rnext_reg;  // offset at which the last place decision ended
    reg  [    SLOTS*3-1:0] rnseg_reg;
    reg  [   SLOTS*32-1:0] roff_reg;  // offset of the decision that loads the record
    reg  [   SLOTS*33-1:0] rtotal_reg;  // sum of the SGE lengths
    reg  [    SLOTS*4-1:0] rpos_idx_reg;  // walk position: entry and offset inside it
    reg  [   SLOTS*32-1:0] rpos_in_reg;

    wire                   dec_pl = s_dec_valid && s_dec_place;
    wire [         LW-1:0] dec_plen = plen_reg[LW*s_dec_slot+:LW];

    assign dec_end = s_dec_off + {{(32 - LW) {1'b0}}, dec_plen};
    wire [SLOTS-1:0] tag_hit;
    wire [SLOTS-1:0] cont_hit;
    wire [SLOTS-1:0] rfree;

    generate
        for (k = 0; k < SLOTS; k = k + 1) begin : g_rec_match
            assign tag_hit[k] = rv_reg[k] && (rqpn_reg[QPN_W*k+:QPN_W] == s_dec_qpn) &&
                (ridx_reg[SQ_W*k+:SQ_W] == s_dec_sq_idx);
            assign cont_hit[k] = tag_hit[k] && (rnext_reg[32*k+:32] == s_dec_off);
            assign rfree[k] = (rref_reg[REF_W*k+:REF_W] == {REF_W{1'b0}});
        end
    endgenerate

    wire              cont_any;
    wire [SLOT_W-1:0] cont_idx;
    wire [ SLOTS-1:0] cont_oh_unused;
    wire              fresh_any;
    wire [SLOT_W-1:0] fresh_idx;
    wire [ SLOTS-1:0] fresh_oh_unused;
    wire              free_any_unused;
    wire [SLOT_W-1:0] rfree_idx;
    wire [ SLOTS-1:0] rfree_oh_unused;

    omr_prio_enc #(
        .N(SLOTS)
    ) u_cont_enc (
        .in        (cont_hit),
        .out_valid (cont_any),
        .out_idx   (cont_idx),
        .out_onehot(cont_oh_unused)
    );

    // a free record without a valid tag first, so the records of Reads in progress stay
    omr_prio_enc #(
        .N(SLOTS)
    ) u_fresh_enc (
        .in        (rfree & ~rv_reg),
        .out_valid (fresh_any),
        .out_idx   (fresh_idx),
        .out_onehot(fresh_oh_unused)
    );

    omr_prio_enc #(
        .N(SLOTS)
    ) u_rfree_enc (
        .in        (rfree),
        .out_valid (free_any_unused),
        .out_idx   (rfree_idx),
        .out_onehot(rfree_oh_unused)
    );

    wire              dec_cont = cont_any && (s_dec_off != 32'd0);
    wire              dec_new = dec_pl && !dec_cont;
    wire [SLOT_W-1:0] new_rec = fresh_any ? fresh_idx : rfree_idx;

    assign dec_rec = dec_cont ? cont_idx : new_rec;

    // Reference release: the job of a place decision has queued its requests (or its discard)
    wire              rel = pl_issued && place_reg[pl_slot];
    wire [SLOT_W-1:0] rel_rec = srec_reg[SLOT_W*pl_slot+:SLOT_W];
    wire              pos_wr;
    wire [       3:0] pos_wr_idx;
    wire [      31:0] pos_wr_in;
    reg  [SLOT_W-1:0] job_rec_reg;

    generate
        for (k = 0; k < SLOTS; k = k + 1) begin : g_rec
            localparam [SLOT_W-1:0] IDX = k;
            wire inc = dec_pl && (dec_rec == IDX);
            wire dec = rel && (rel_rec == IDX);
            wire nw = dec_new && (new_rec == IDX);
            wire ld = ld_done_valid && (ld_done_slot == IDX);

            always @(posedge clk) begin
                if (rst) begin
                    rv_reg[k]                <= 1'b0;
                    rload_reg[k]             <= 1'b0;
                    rref_reg[REF_W*k+:REF_W] <= {REF_W{1'b0}};
                end else begin
                    if (inc && !dec) begin
                        rref_reg[REF_W*k+:REF_W] <= rref_reg[REF_W*k+:REF_W] + 1'b1;
                    end else if (dec && !inc) begin
                        rref_reg[REF_W*k+:REF_W] <= rref_reg[REF_W*k+:REF_W] - 1'b1;
                    end
                    // the older record of the same Read is no longer continued, nor a record
                    // whose Read's last response is decided
                    if ((dec_new && tag_hit[k]) || (inc && s_dec_last)) begin
                        rv_reg[k] <= 1'b0;
                    end
                    if (nw) begin
                        rv_reg[k]    <= !s_dec_last;
                        rload_reg[k] <= 1'b0;
                    end else if (ld) begin
                        rload_reg[k] <= 1'b1;
                    end
                    // a notice ends the QP's records, and one its decision takes now: no later
                    // decision continues them (a slot that references one still uses it)
                    if (ntc_valid && (nw ? dec_ntc : (rqpn_reg[QPN_W*k+:QPN_W] == ntc_qpn))) begin
                        rv_reg[k] <= 1'b0;
                    end
                end
            end

            always @(posedge clk) begin
                if (nw) begin
                    rqpn_reg[QPN_W*k+:QPN_W] <= s_dec_qpn;
                    ridx_reg[SQ_W*k+:SQ_W]   <= s_dec_sq_idx;
                    rnseg_reg[3*k+:3]        <= s_dec_nseg;
                    roff_reg[32*k+:32]       <= s_dec_off;
                end
                if (inc) begin
                    rnext_reg[32*k+:32] <= dec_end;
                end
                if (ld) begin
                    rfail_reg[k]         <= ld_done_fail;
                    rtotal_reg[33*k+:33] <= ld_done_total;
                end
                // a record is loaded only while unreferenced by a job: never both at once
                if (ld) begin
                    rpos_idx_reg[4*k+:4]  <= ld_done_pos_idx;
                    rpos_in_reg[32*k+:32] <= ld_done_pos_in;
                end else if (pos_wr && (job_rec_reg == IDX)) begin
                    rpos_idx_reg[4*k+:4]  <= pos_wr_idx;
                    rpos_in_reg[32*k+:32] <= pos_wr_in;
                end
            end
        end
    endgenerate

    // The head slot may start when decided and, for a place decision, its record is loaded; it
    // fails there (payload discarded, reported with err) when the load failed or the Read's SGEs
    // end before the packet's end
    wire [SLOT_W-1:0] head_rec = srec_reg[SLOT_W*head_slot+:SLOT_W];

    assign head_ready = ord_valid && ready_reg[head_slot] &&
        (!place_reg[head_slot] || rload_reg[head_rec]);
    assign take_fail = place_reg[head_slot] && (rfail_reg[head_rec] ||
        ({1'b0, end_reg[32*head_slot+:32]} > rtotal_reg[33*head_rec+:33]));

    // ---------------------------------------------------------------------------------------------
    // WQE read queue: the loads of new records in decision order; one or two requests per WQE
    // (wrap at the ring's end), tag = 128 + record
    // ---------------------------------------------------------------------------------------------
    localparam WQ_W = SLOT_W + BASE_W + 4 + SQ_W + 3;
    wire                       wq_valid;
    wire                       wq_pop;
    wire [           WQ_W-1:0] wq_data;
    wire                       wq_ready_unused;
    wire [$clog2(SLOTS+1)-1:0] wq_level_unused;

    omr_fifo_sync #(
        .WIDTH(WQ_W),
        .DEPTH(SLOTS)
    ) u_wq_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(dec_new),
        .s_ready(wq_ready_unused),
        .s_data ({dec_rec, s_dec_sq_base, s_dec_sq_log, s_dec_sq_idx, s_dec_nseg}),
        .m_valid(wq_valid),
        .m_ready(wq_pop),
        .m_data (wq_data),
        .level  (wq_level_unused)
    );

    wire [     SLOT_W-1:0] wq_slot = wq_data[WQ_W-1-:SLOT_W];
    wire [     BASE_W-1:0] wq_base = wq_data[SQ_W+3+4+:BASE_W];
    wire [            3:0] wq_log = wq_data[SQ_W+3+:4];
    wire [       SQ_W-1:0] wq_idx = wq_data[3+:SQ_W];
    wire [            2:0] wq_nseg = wq_data[2:0];
    wire [       SQ_W-1:0] wq_mask = ~({SQ_W{1'b1}} << wq_log);
    wire [       SQ_W-1:0] wq_pos = wq_idx & wq_mask;
    wire [         SQ_W:0] wq_to_end = ({1'b0, wq_mask} + 1'b1) - {1'b0, wq_pos};
    wire                   wq_wraps = (wq_to_end < {{(SQ_W - 2) {1'b0}}, wq_nseg});
    wire [            2:0] wq_n1 = wq_wraps ? wq_to_end[2:0] : wq_nseg;

    reg                    rq_valid_reg;
    reg                    rq_part2_reg;  // the second request of a wrapping WQE is next
    reg  [`OMR_ADDR_W-1:0] rq_addr_reg;
    reg  [         LW-1:0] rq_len_reg;
    reg  [     SLOT_W-1:0] rq_slot_reg;
    wire                   rq_load_ok = !rq_valid_reg || m_rd_req_ready;
    // first request: from the WQE's segment; second: the rest from the ring's start
    wire                   wq_first = wq_valid && !rq_part2_reg && rq_load_ok;
    wire                   wq_second = wq_valid && rq_part2_reg && rq_load_ok;

    assign wq_pop = (wq_first && !wq_wraps) || wq_second;

    always @(posedge clk) begin
        if (rst) begin
            rq_valid_reg <= 1'b0;
            rq_part2_reg <= 1'b0;
        end else begin
            if (wq_first || wq_second) begin
                rq_valid_reg <= 1'b1;
            end else if (m_rd_req_ready) begin
                rq_valid_reg <= 1'b0;
            end
            if (wq_first && wq_wraps) begin
                rq_part2_reg <= 1'b1;
            end else if (wq_second) begin
                rq_part2_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (wq_first) begin
            rq_addr_reg <= {wq_base + {{(BASE_W - SQ_W) {1'b0}}, wq_pos}, 6'd0};
            rq_len_reg  <= {{(LW - 9) {1'b0}}, wq_n1, 6'd0};
            rq_slot_reg <= wq_slot;
        end else if (wq_second) begin
            rq_addr_reg <= {wq_base, 6'd0};
            rq_len_reg  <= {{(LW - 9) {1'b0}}, wq_nseg - wq_n1, 6'd0};
            rq_slot_reg <= wq_slot;
        end
    end

    assign m_rd_req_valid = rq_valid_reg;
    assign m_rd_req_addr  = rq_addr_reg;
    assign m_rd_req_len   = rq_len_reg;
    assign m_rd_req_tag   = {1'b1, {(`OMR_DMA_TAG_W - 1 - SLOT_W) {1'b0}}, rq_slot_reg};

    // ---------------------------------------------------------------------------------------------
    // WQE loader and SGE RAM (16 entries per record)
    // ---------------------------------------------------------------------------------------------
    wire              sge_wr_en;
    wire [SLOT_W+3:0] sge_wr_addr;
    wire [      79:0] sge_wr_data;
    wire              sge_rd_en;
    wire [SLOT_W+3:0] sge_rd_addr;
    wire [      79:0] sge_rd_data;
    wire [SLOT_W-1:0] ld_slot;

    omr_rdq_sge #(
        .DATA_W(DATA_W),
        .SLOTS (SLOTS)
    ) u_sge (
        .clk           (clk),
        .rst           (rst),
        .s_data_valid  (s_rd_data_valid),
        .s_data_ready  (s_rd_data_ready),
        .s_data_data   (s_rd_data_data),
        .s_data_slot   (s_rd_data_tag[SLOT_W-1:0]),
        .s_data_err    (s_rd_data_err),
        .ld_slot       (ld_slot),
        .ld_nseg       (rnseg_reg[3*ld_slot+:3]),
        .ld_off        (roff_reg[32*ld_slot+:32]),
        .m_sge_wr_en   (sge_wr_en),
        .m_sge_wr_addr (sge_wr_addr),
        .m_sge_wr_data (sge_wr_data),
        .m_done_valid  (ld_done_valid),
        .m_done_slot   (ld_done_slot),
        .m_done_fail   (ld_done_fail),
        .m_done_total  (ld_done_total),
        .m_done_pos_idx(ld_done_pos_idx),
        .m_done_pos_in (ld_done_pos_in)
    );

    omr_ram_1r1w #(
        .WIDTH(80),
        .DEPTH(SLOTS * 16)
    ) u_sge_ram (
        .clk    (clk),
        .wr_en  (sge_wr_en),
        .wr_addr(sge_wr_addr),
        .wr_data(sge_wr_data),
        .rd_en  (sge_rd_en),
        .rd_addr(sge_rd_addr),
        .rd_data(sge_rd_data)
    );

    // ---------------------------------------------------------------------------------------------
    // Placement in arrival order: the head slot's job (a failed slot discards its payload); the
    // job names the record whose SGEs and walk position it uses
    // ---------------------------------------------------------------------------------------------
    reg               job_valid_reg;
    reg  [SLOT_W-1:0] job_slot_reg;
    reg               job_place_reg;
    reg  [    LW-1:0] job_len_reg;
    wire              job_ready;

    assign pl_job_ready = !job_valid_reg || job_ready;

    always @(posedge clk) begin
        if (rst) begin
            job_valid_reg <= 1'b0;
        end else if (eng_take) begin
            job_valid_reg <= 1'b1;
        end else if (job_ready) begin
            job_valid_reg <= 1'b0;
        end
    end

    // An ended slot (by a notice before or now) is placed as a discard: it still waits for its
    // record's load at the head, so a record is never freed while its WQE read is on its way
    wire [SLOTS-1:0] slot_end = ended_reg | ntc_slot;

    always @(posedge clk) begin
        if (eng_take) begin
            job_slot_reg  <= head_slot;
            job_rec_reg   <= head_rec;
            job_place_reg <= place_reg[head_slot] && !take_fail && !slot_end[head_slot];
            job_len_reg   <= plen_reg[LW*head_slot+:LW];
        end
    end

    omr_rdq_place #(
        .DATA_W(DATA_W),
        .SLOTS (SLOTS)
    ) u_place (
        .clk            (clk),
        .rst            (rst),
        .s_job_valid    (job_valid_reg),
        .s_job_ready    (job_ready),
        .s_job_slot     (job_slot_reg),
        .s_job_rec      (job_rec_reg),
        .s_job_place    (job_place_reg),
        .s_job_len      (job_len_reg),
        .s_pos_idx      (rpos_idx_reg[4*job_rec_reg+:4]),
        .s_pos_in       (rpos_in_reg[32*job_rec_reg+:32]),
        .m_pos_wr       (pos_wr),
        .m_pos_idx      (pos_wr_idx),
        .m_pos_in       (pos_wr_in),
        .s_data_valid   (s_data_valid),
        .s_data_ready   (s_data_ready),
        .s_data_data    (s_data_data),
        .s_data_last    (s_data_last),
        .m_sge_rd_en    (sge_rd_en),
        .m_sge_rd_addr  (sge_rd_addr),
        .s_sge_rd_data  (sge_rd_data),
        .m_wr_req_valid (m_wr_req_valid),
        .m_wr_req_ready (m_wr_req_ready),
        .m_wr_req_addr  (m_wr_req_addr),
        .m_wr_req_len   (m_wr_req_len),
        .m_wr_req_tag   (m_wr_req_tag),
        .m_wr_data_valid(m_wr_data_valid),
        .m_wr_data_ready(m_wr_data_ready),
        .m_wr_data_data (m_wr_data_data),
        .m_wr_data_last (m_wr_data_last),
        .m_req          (pl_req),
        .m_issued       (pl_issued),
        .m_slot         (pl_slot)
    );

    // ---------------------------------------------------------------------------------------------
    // End of a slot: all requests queued and answered; reports of placed last responses and of
    // failures, one per cycle (lowest slot first), then the slot is free
    // ---------------------------------------------------------------------------------------------
    wire [SLOTS-1:0] ended;

    generate
        for (k = 0; k < SLOTS; k = k + 1) begin : g_end
            // not in the cycle a response for the slot arrives
            assign ended[k] = busy_reg[k] && issued_reg[k] && !rsp_oh[k] &&
                (nreq_reg[CNT_W*k+:CNT_W] == nrsp_reg[CNT_W*k+:CNT_W]);
        end
    endgenerate

    wire              end_any;
    wire [SLOT_W-1:0] end_idx;
    wire [ SLOTS-1:0] end_oh;
    wire              rpt_ready;

    omr_prio_enc #(
        .N(SLOTS)
    ) u_end_enc (
        .in        (ended),
        .out_valid (end_any),
        .out_idx   (end_idx),
        .out_onehot(end_oh)
    );

    // An ended slot reports no success and no failure of its own: a Read's last response is
    // reported with err (the ACK handling's job waits for it), any other is dropped silently
    wire e_end = slot_end[end_idx];
    wire e_fail = fail_reg[end_idx] || e_end;
    wire e_rpt = (place_reg[end_idx] && last_reg[end_idx]) || (fail_reg[end_idx] && !e_end);
    wire end_take = end_any && (!e_rpt || rpt_ready);

    assign free_oh = end_take ? end_oh : {SLOTS{1'b0}};

    wire [RPT_W-1:0] rpt_in = {end_idx, qpn_reg[QPN_W*end_idx+:QPN_W], last_reg[end_idx], e_fail};
    wire [RPT_W-1:0] rpt_out;
    wire [      2:0] rpt_level_unused;

    omr_fifo_sync #(
        .WIDTH(RPT_W),
        .DEPTH(4)
    ) u_rpt_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(end_take && e_rpt),
        .s_ready(rpt_ready),
        .s_data (rpt_in),
        .m_valid(m_done_valid),
        .m_ready(m_done_ready),
        .m_data (rpt_out),
        .level  (rpt_level_unused)
    );

    assign {m_done_slot, m_done_qpn, m_done_last, m_done_err} = rpt_out;

    // ---------------------------------------------------------------------------------------------
    // Events (registered)
    // ---------------------------------------------------------------------------------------------
    reg  [`OMR_EVT_UNIT_W-1:0] evt_reg;
    wire                       dec_drop = s_dec_valid && !s_dec_place;

    always @(posedge clk) begin
        if (rst) begin
            evt_reg <= {`OMR_EVT_UNIT_W{1'b0}};
        end else begin
            evt_reg <= {
                end_take && e_rpt && !e_fail,
                end_take && e_fail,
                dec_drop && (s_dec_reason == 3'd5),
                dec_drop && (s_dec_reason == 3'd4),
                dec_drop && (s_dec_reason == 3'd3),
                dec_drop && (s_dec_reason == 3'd2),
                dec_drop && (s_dec_reason == 3'd1),
                s_dec_valid && s_dec_place
            };
        end
    end

    assign evt = evt_reg;

    // The queues never overflow: each holds at most SLOTS entries, one per allocated slot
    wire unused_ok = ^{ord_ready_unused, ord_level_unused, wq_ready_unused, wq_level_unused,
        rpt_level_unused, s_wr_rsp_tag, s_rd_data_tag, cont_oh_unused, fresh_oh_unused,
        free_any_unused, rfree_oh_unused};

endmodule

`default_nettype wire
