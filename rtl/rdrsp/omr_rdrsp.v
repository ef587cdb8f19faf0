// omr_rdrsp: RDMA Read responder: the read-request table and the response segmentation. New and
// duplicate Reads arrive from the responder on rdreq (a two-entry input FIFO); the table control
// serves one operation at a time: a new Read takes the entry at the allocation pointer (ring
// order; the record is written once into the entry RAM) and queues it on the send queue; a
// duplicate compares its QPN with every entry's tag (one cycle), then checks the candidates'
// PSN ranges one by one through the entry RAM and restarts, lowers the start of, or re-queues the
// entry that holds its PSN (Transport, RDMA Read); a start pops the send queue and loads the
// entry into omr_rdrsp_seg, which hands packet commands and slices to the TX frame builder.
// Read ordering: the loaded entry hands out nothing until the scatter writes of the packets
// before its Read have their write responses (placement action counts, scatter_done_seq).
// rdreq_room: none of the MARGIN entries from the allocation pointer is queued or being sent, so
// a Read the responder accepts now finds its entry without waiting for TX. QP notice (qpcfg,
// observed) with a state other than ready-to-send: registered, served the next cycle on the tag
// comparator (before a duplicate's match); it ends the QPN's entries (tags invalid, a queued one
// dropped at its start, the one being sent stopped at its next packet boundary) and its Reads in
// the input FIFO (ended bits: a new Read recorded ended, a duplicate dropped).
// Latency: rdreq to the first response command about 7 cycles with the engine idle. Throughput:
// one new Read per cycle; a duplicate 2 + 2 cycles per candidate entry of its QP.
// Handshakes: rdreq is a push stream (ready is the FIFO's registered ready, independent of
// valid); rdrsp and rdrsp_slice valid/ready. Events evt[3:0]: Read recorded, duplicate answered,
// duplicate dropped (not found or about to be reused), response packet handed out.
`default_nettype none
`include "omr_defs.vh"

module omr_rdrsp #(
    parameter integer QPN_W   = 14,
    parameter integer ENTRIES = 256,
    parameter integer MARGIN  = 6
) (
    // Clock and reset
    input  wire                        clk,
    input  wire                        rst,
    // Read requests from the responder (push stream)
    input  wire                        s_rdreq_valid,
    output wire                        s_rdreq_ready,
    input  wire                        s_rdreq_dup,
    input  wire [           QPN_W-1:0] s_rdreq_qpn,
    input  wire [      `OMR_PSN_W-1:0] s_rdreq_psn,
    input  wire [      `OMR_PSN_W-1:0] s_rdreq_cnt,
    input  wire [     `OMR_ADDR_W-1:0] s_rdreq_addr,
    input  wire [  `OMR_MSG_LEN_W-1:0] s_rdreq_len,
    input  wire [      `OMR_MSN_W-1:0] s_rdreq_msn,
    input  wire [ `OMR_MTU_CODE_W-1:0] s_rdreq_mtu,
    input  wire [      `OMR_MAC_W-1:0] s_rdreq_dmac,
    input  wire [       `OMR_IP_W-1:0] s_rdreq_dip,
    input  wire                        s_rdreq_vlan_en,
    input  wire [ `OMR_VLAN_TCI_W-1:0] s_rdreq_vlan_tci,
    input  wire [`OMR_QPN_FIELD_W-1:0] s_rdreq_rqpn,
    input  wire [ `OMR_UDP_PORT_W-1:0] s_rdreq_sport,
    input  wire [                 5:0] s_rdreq_dscp,
    // Read ordering: the responder placement's action counts (the taken count read with each
    // rdreq push) and scatter request count, and the scatter write responses (DMA engine)
    input  wire [                39:0] s_act_in_cnt,
    input  wire [                39:0] s_act_done_cnt,
    input  wire [                15:0] s_scatter_req_cnt,
    input  wire [                15:0] s_scatter_done_seq,
    // QP notices (observed: one per notice taken on qpcfg); a state other than ready-to-send
    // ends every entry of the QPN
    input  wire                        s_qpcfg_valid,
    input  wire [           QPN_W-1:0] s_qpcfg_qpn,
    input  wire [      `OMR_QPS_W-1:0] s_qpcfg_state,
    // Table room for a new Read (level, registered)
    output wire                        rdreq_room,
    // Read-response packet commands to the TX frame builder
    output wire                        m_rdrsp_valid,
    input  wire                        m_rdrsp_ready,
    output wire [           QPN_W-1:0] m_rdrsp_qpn,
    output wire [   `OMR_OPCODE_W-1:0] m_rdrsp_opcode,
    output wire [      `OMR_PSN_W-1:0] m_rdrsp_psn,
    output wire                        m_rdrsp_ack_req,
    output wire                        m_rdrsp_solicited,
    output wire [      `OMR_MSN_W-1:0] m_rdrsp_msn,
    output wire [                63:0] m_rdrsp_raddr,
    output wire [      `OMR_KEY_W-1:0] m_rdrsp_rkey,
    output wire [  `OMR_MSG_LEN_W-1:0] m_rdrsp_msg_len,
    output wire [      `OMR_IMM_W-1:0] m_rdrsp_imm,
    output wire [  `OMR_PKT_LEN_W-1:0] m_rdrsp_payload_len,
    output wire [                 4:0] m_rdrsp_nslices,
    output wire [      `OMR_MAC_W-1:0] m_rdrsp_dmac,
    output wire [       `OMR_IP_W-1:0] m_rdrsp_dip,
    output wire                        m_rdrsp_vlan_en,
    output wire [ `OMR_VLAN_TCI_W-1:0] m_rdrsp_vlan_tci,
    output wire [`OMR_QPN_FIELD_W-1:0] m_rdrsp_rqpn,
    output wire [ `OMR_UDP_PORT_W-1:0] m_rdrsp_sport,
    output wire [                 5:0] m_rdrsp_dscp,
    // Read-response gather slices to the TX frame builder
    output wire                        m_rdrsp_slice_valid,
    input  wire                        m_rdrsp_slice_ready,
    output wire [     `OMR_ADDR_W-1:0] m_rdrsp_slice_addr,
    output wire [  `OMR_DMA_LEN_W-1:0] m_rdrsp_slice_len,
    output wire                        m_rdrsp_slice_last,
    // Counter events
    output wire [                 3:0] evt
);

    localparam integer EW = $clog2(ENTRIES);
    localparam integer PSN_W = `OMR_PSN_W;
    localparam integer ACT_W = 40;
    localparam integer DEST_W = `OMR_MAC_W + `OMR_IP_W + 1 + `OMR_VLAN_TCI_W + `OMR_QPN_FIELD_W +
        `OMR_UDP_PORT_W + 6;
    // Entry record, least significant field first
    localparam integer O_DEST = 0;
    localparam integer O_MTU = O_DEST + DEST_W;
    localparam integer O_MSN = O_MTU + `OMR_MTU_CODE_W;
    localparam integer O_LEN = O_MSN + `OMR_MSN_W;
    localparam integer O_ADDR = O_LEN + `OMR_MSG_LEN_W;
    localparam integer O_CNT = O_ADDR + `OMR_ADDR_W;
    localparam integer O_PSN = O_CNT + PSN_W;
    localparam integer O_QPN = O_PSN + PSN_W;
    localparam integer REC_W = O_QPN + QPN_W;
    localparam integer IN_W = 1 + REC_W + ACT_W;
    // Start RAM word: {actions before the Read (its wait count), start packet}
    localparam integer ST_W = ACT_W + PSN_W;
    localparam [2:0] C_IDLE = 3'd0;
    localparam [2:0] C_MATCH = 3'd1;  // register the tag match vector of a duplicate
    localparam [2:0] C_PICK = 3'd2;  // next candidate: read its entry and start
    localparam [2:0] C_EVAL = 3'd3;  // range check and action
    localparam [2:0] C_START = 3'd4;  // entry and start arrive: load the engine

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (QPN_W < 1 || QPN_W > 24) begin : g_bad_qpn_w
            omr_param_error_rdrsp_qpn_w u_error ();
        end
        if ((ENTRIES & (ENTRIES - 1)) != 0 || ENTRIES < 8 || ENTRIES > 1024) begin : g_bad_entries
            omr_param_error_rdrsp_entries u_error ();
        end
        if (MARGIN < 4 || 2 * MARGIN > ENTRIES) begin : g_bad_margin
            omr_param_error_rdrsp_margin u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Input FIFO
    // ---------------------------------------------------------------------------------------------
    wire            in_valid;
    wire            in_pop;
    wire [IN_W-1:0] in_data;
    wire [     1:0] in_level_unused;

    omr_fifo_sync #(
        .WIDTH(IN_W),
        .DEPTH(2)
    ) u_in_fifo (
        .clk(clk),
        .rst(rst),
        .s_valid(s_rdreq_valid),
        .s_ready(s_rdreq_ready),
        .s_data({
            s_act_in_cnt,
            s_rdreq_dup,
            s_rdreq_qpn,
            s_rdreq_psn,
            s_rdreq_cnt - 1'b1,
            s_rdreq_addr,
            s_rdreq_len,
            s_rdreq_msn,
            s_rdreq_mtu,
            s_rdreq_dmac,
            s_rdreq_dip,
            s_rdreq_vlan_en,
            s_rdreq_vlan_tci,
            s_rdreq_rqpn,
            s_rdreq_sport,
            s_rdreq_dscp
        }),
        .m_valid(in_valid),
        .m_ready(in_pop),
        .m_data(in_data),
        .level(in_level_unused)
    );

    wire [ACT_W-1:0] in_act = in_data[IN_W-1-:ACT_W];
    wire             in_dup = in_data[REC_W];
    wire [QPN_W-1:0] in_qpn = in_data[O_QPN+:QPN_W];
    wire [PSN_W-1:0] in_psn = in_data[O_PSN+:PSN_W];

    // ---------------------------------------------------------------------------------------------
    // Notice register: a QP notice that ends entries (state not ready-to-send), served in the
    // cycle after it is taken, so it holds one notice for one cycle and none is ever lost
    // ---------------------------------------------------------------------------------------------
    wire             ntc_v;
    wire [QPN_W-1:0] ntc_qpn;

    // The table only sends for the QP: every notice out of ready-to-send ends its entries, the
    // error state's included
    omr_qp_notice #(
        .QPN_W        (QPN_W),
        .STOP_ON_ERROR(1)
    ) u_notice (
        .clk      (clk),
        .rst      (rst),
        .s_valid  (s_qpcfg_valid),
        .s_qpn    (s_qpcfg_qpn),
        .s_state  (s_qpcfg_state),
        .end_valid(ntc_v),
        .end_qpn  (ntc_qpn)
    );

    // Ended bits of the input FIFO's entries: beside the FIFO, per entry, a copy of its QPN and
    // an ended bit, with pointers that move with the FIFO's push and pop. A served notice ends
    // every entry of its QPN in the FIFO (a push in that cycle is not of the notice's QPN: the
    // responder keeps such Reads back). The head is ended by its bit or by the notice served in
    // the cycle it is popped.
    reg                 inq_wr_reg;
    reg                 inq_rd_reg;
    reg     [QPN_W-1:0] inq_qpn_reg                              [0:1];
    reg     [      1:0] inq_end_reg;
    reg     [      1:0] inq_end_next;
    wire                in_push = s_rdreq_valid && s_rdreq_ready;
    wire    [QPN_W-1:0] inq_head_qpn = inq_qpn_reg[inq_rd_reg];
    integer             ki;

    always @* begin
        inq_end_next = inq_end_reg;
        for (ki = 0; ki < 2; ki = ki + 1) begin
            if (ntc_v && (inq_qpn_reg[ki] == ntc_qpn)) begin
                inq_end_next[ki] = 1'b1;
            end
        end
        if (in_push) begin
            inq_end_next[inq_wr_reg] = 1'b0;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            inq_wr_reg  <= 1'b0;
            inq_rd_reg  <= 1'b0;
            inq_end_reg <= 2'b00;
        end else begin
            inq_end_reg <= inq_end_next;
            if (in_push) begin
                inq_wr_reg <= !inq_wr_reg;
            end
            if (in_pop) begin
                inq_rd_reg <= !inq_rd_reg;
            end
        end
    end

    always @(posedge clk) begin
        if (in_push) begin
            inq_qpn_reg[inq_wr_reg] <= s_rdreq_qpn;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Table state: tags, valid and queued bits (flops), allocation pointer, busy and room
    // ---------------------------------------------------------------------------------------------
    reg  [              2:0] c_reg;
    reg  [              2:0] c_next;
    reg  [           EW-1:0] tail_reg;
    reg  [      ENTRIES-1:0] tag_v_reg;
    reg  [      ENTRIES-1:0] tag_v_next;
    reg  [      ENTRIES-1:0] queued_reg;
    reg  [      ENTRIES-1:0] queued_next;
    // QPN tags in flops (compared all at once), entry e at [e*QPN_W +: QPN_W]
    reg  [ENTRIES*QPN_W-1:0] tag_reg;
    reg                      room_reg;

    wire                     seg_active;
    wire [           EW-1:0] seg_idx;
    wire [        PSN_W-1:0] seg_next_idx;
    wire [      ENTRIES-1:0] seg_onehot = {{(ENTRIES - 1) {1'b0}}, seg_active} << seg_idx;
    wire [      ENTRIES-1:0] busy = queued_reg | seg_onehot;
    wire [       MARGIN-1:0] ahead_busy;
    wire                     room_now = (ahead_busy == {MARGIN{1'b0}});

    genvar g;
    generate
        for (g = 0; g < MARGIN; g = g + 1) begin : g_ahead
            localparam [EW-1:0] AHEAD = g;
            wire [EW-1:0] idx = tail_reg + AHEAD;
            assign ahead_busy[g] = busy[idx];
        end
    endgenerate

    integer j;

    always @(posedge clk) begin
        if (rst) begin
            room_reg <= 1'b0;
        end else begin
            room_reg <= room_now;
        end
    end

    assign rdreq_room = room_reg;

    // ---------------------------------------------------------------------------------------------
    // Send queue of entry indices (each entry at most once)
    // ---------------------------------------------------------------------------------------------
    wire          sq_push;
    reg  [EW-1:0] sq_push_idx;
    wire          sq_valid;
    wire          sq_pop;
    wire [EW-1:0] sq_idx;
    wire [  EW:0] sq_level_unused;
    wire          sq_ready_unused;

    omr_fifo_sync #(
        .WIDTH(EW),
        .DEPTH(ENTRIES)
    ) u_send_queue (
        .clk    (clk),
        .rst    (rst),
        .s_valid(sq_push),
        .s_ready(sq_ready_unused),
        .s_data (sq_push_idx),
        .m_valid(sq_valid),
        .m_ready(sq_pop),
        .m_data (sq_idx),
        .level  (sq_level_unused)
    );

    // ---------------------------------------------------------------------------------------------
    // Table control
    // ---------------------------------------------------------------------------------------------
    reg  [     EW-1:0] cur_reg;  // entry being read (candidate or start)
    reg  [  QPN_W-1:0] dup_qpn_reg;
    reg  [  PSN_W-1:0] dup_psn_reg;
    reg  [  ACT_W-1:0] dup_act_reg;
    reg  [ENTRIES-1:0] cand_reg;
    reg  [ENTRIES-1:0] cand_next;
    reg  [  QPN_W-1:0] cmp_qpn;

    wire [  REC_W-1:0] rec_rd;
    wire [  PSN_W-1:0] start_rd;
    wire [  ACT_W-1:0] st_act_rd;

    // Idle: a new Read (its entry is free by the room rule), a duplicate, or a start
    wire               idle = (c_reg == C_IDLE);
    wire               do_new = idle && in_valid && !in_dup && !busy[tail_reg];
    wire               do_dup = idle && in_valid && in_dup;
    // A start does not wait behind the input (a new Read never waits for a start either)
    wire               do_start = idle && !do_new && !do_dup && sq_valid && !seg_active;
    // The head ended in the FIFO or by the notice served now: a new Read is recorded ended (its
    // tag is not yet compared), a duplicate is dropped at once. A notice served now that names
    // the duplicate being looked up ends the look-up (every candidate carries that QPN)
    wire               head_ntc = ntc_v && (inq_head_qpn == ntc_qpn);
    wire               new_end = inq_end_reg[inq_rd_reg] || head_ntc;
    wire               dup_end = ntc_v && (dup_qpn_reg == ntc_qpn);
    wire               dup_go = do_dup && !new_end;
    wire               dup_drop = do_dup && new_end;
    // The notice has the tag comparator; a duplicate's match stage waits for it
    wire               match_go = (c_reg == C_MATCH) && !ntc_v;

    // Candidates: lowest index first
    wire               cand_any;
    wire [     EW-1:0] cand_idx;
    wire [ENTRIES-1:0] cand_onehot;

    omr_prio_enc #(
        .N        (ENTRIES),
        .MSB_FIRST(0)
    ) u_cand (
        .in        (cand_reg),
        .out_valid (cand_any),
        .out_idx   (cand_idx),
        .out_onehot(cand_onehot)
    );

    wire             pick = (c_reg == C_PICK) && cand_any && !dup_end;
    wire             pick_none = (c_reg == C_PICK) && (!cand_any || dup_end);

    // Evaluation of a candidate: packet offset k = q - p within 0 .. n - 1
    wire             eval = (c_reg == C_EVAL);
    // A candidate ended in its evaluation cycle is not answered (the duplicate is dropped)
    wire             eval_end = eval && dup_end;
    wire             eval_live = eval && !dup_end;
    wire [PSN_W-1:0] ev_k = dup_psn_reg - rec_rd[O_PSN+:PSN_W];
    wire             ev_hit = (ev_k <= rec_rd[O_CNT+:PSN_W]);
    wire [   EW-1:0] ev_ahead = cur_reg - tail_reg;
    wire             ev_margin = ({{(32 - EW) {1'b0}}, ev_ahead} < MARGIN);
    wire             ev_sending = seg_active && (seg_idx == cur_reg);
    wire             hit_ok = eval_live && ev_hit && !ev_margin;
    wire             hit_drop = eval_live && ev_hit && ev_margin;
    wire             hit_restart = hit_ok && ev_sending && (ev_k < seg_next_idx);
    wire             hit_queued = hit_ok && !ev_sending && queued_reg[cur_reg];
    wire             hit_idle = hit_ok && !ev_sending && !queued_reg[cur_reg];
    // Start, second cycle: an entry ended since it was queued (valid bit 0) is dropped
    wire             start_cyc = (c_reg == C_START);
    wire             start_load = start_cyc && tag_v_reg[cur_reg];

    assign in_pop  = do_new || do_dup;
    assign sq_pop  = do_start;
    assign sq_push = (do_new && !new_end) || hit_idle;

    always @* begin
        sq_push_idx = do_new ? tail_reg : cur_reg;
    end

    always @* begin
        c_next = c_reg;
        case (c_reg)
            C_IDLE: begin
                if (dup_go) begin
                    c_next = C_MATCH;
                end else if (do_start) begin
                    c_next = C_START;
                end
            end
            C_MATCH: c_next = match_go ? C_PICK : C_MATCH;
            C_PICK:  c_next = pick ? C_EVAL : C_IDLE;
            C_EVAL:  c_next = (ev_hit || dup_end) ? C_IDLE : C_PICK;
            default: c_next = C_IDLE;
        endcase
    end

    // Tag match against every valid entry: of the notice's QPN when one is served, else of the
    // duplicate's (one comparator for both)
    reg [ENTRIES-1:0] match;

    always @* begin
        cmp_qpn = ntc_v ? ntc_qpn : dup_qpn_reg;
    end

    always @* begin
        for (j = 0; j < ENTRIES; j = j + 1) begin
            match[j] = tag_v_reg[j] && (tag_reg[j*QPN_W+:QPN_W] == cmp_qpn);
        end
    end

    // Tag write: one enable per entry (a decoded pointer, not a shifted vector)
    generate
        for (g = 0; g < ENTRIES; g = g + 1) begin : g_tag
            localparam [EW-1:0] IDX = g;

            always @(posedge clk) begin
                if (do_new && (tail_reg == IDX)) begin
                    tag_reg[g*QPN_W+:QPN_W] <= in_qpn;
                end
            end
        end
    endgenerate

    always @* begin
        cand_next = cand_reg;
        if (match_go) begin
            cand_next = match;
        end else if (pick) begin
            cand_next = cand_reg & ~cand_onehot;
        end
    end

    always @* begin
        queued_next = queued_reg;
        if (do_new) begin
            queued_next[tail_reg] = !new_end;
        end
        if (hit_idle) begin
            queued_next[cur_reg] = 1'b1;
        end
        if (start_cyc) begin
            queued_next[cur_reg] = 1'b0;
        end
    end

    // Valid bits: a served notice clears its QPN's; a new Read sets its own (not when ended now)
    always @* begin
        tag_v_next = tag_v_reg;
        if (ntc_v) begin
            tag_v_next = tag_v_reg & ~match;
        end
        if (do_new) begin
            tag_v_next[tail_reg] = !new_end;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            c_reg      <= C_IDLE;
            tail_reg   <= {EW{1'b0}};
            tag_v_reg  <= {ENTRIES{1'b0}};
            queued_reg <= {ENTRIES{1'b0}};
        end else begin
            c_reg      <= c_next;
            queued_reg <= queued_next;
            tag_v_reg  <= tag_v_next;
            if (do_new) begin
                tail_reg <= tail_reg + 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        cand_reg <= cand_next;
        if (dup_go) begin
            dup_qpn_reg <= in_qpn;
            dup_psn_reg <= in_psn;
            dup_act_reg <= in_act;
        end
        if (pick) begin
            cur_reg <= cand_idx;
        end else if (do_start) begin
            cur_reg <= sq_idx;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Entry RAM and start RAM
    // ---------------------------------------------------------------------------------------------
    wire rd_en = pick || do_start;
    wire [EW-1:0] rd_addr = pick ? cand_idx : sq_idx;
    // Start of a queued entry lowered to the duplicate's packet, or set for a re-queued one. The
    // wait count: a new Read's, kept for a queued entry, the duplicate's for a re-queued one
    wire st_wr = do_new || hit_queued || hit_idle;
    wire [EW-1:0] st_addr = do_new ? tail_reg : cur_reg;
    wire [PSN_W-1:0] st_start = do_new ? {PSN_W{1'b0}} :
        ((hit_queued && (start_rd < ev_k)) ? start_rd : ev_k);
    wire [ACT_W-1:0] st_act = do_new ? in_act : (hit_queued ? st_act_rd : dup_act_reg);

    omr_ram_1r1w #(
        .WIDTH(REC_W),
        .DEPTH(ENTRIES)
    ) u_entry_ram (
        .clk    (clk),
        .wr_en  (do_new),
        .wr_addr(tail_reg),
        .wr_data(in_data[REC_W-1:0]),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rec_rd)
    );

    omr_ram_1r1w #(
        .WIDTH(ST_W),
        .DEPTH(ENTRIES)
    ) u_start_ram (
        .clk    (clk),
        .wr_en  (st_wr),
        .wr_addr(st_addr),
        .wr_data({st_act, st_start}),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data({st_act_rd, start_rd})
    );

    // ---------------------------------------------------------------------------------------------
    // Read ordering: the entry being sent hands out nothing (so no gather read is issued) until
    // the scatter writes of the packets before its Read have their write responses. Wait 1: the
    // responder's placement has taken every action before the Read into its requests (done count
    // at the Read's wait count); the request count then bounds those writes. Wait 2: the scatter
    // write responses reach it. Every Write before the Read in PSN order, of its QP or another,
    // is so answered, and AXI orders the gather read after it. 40-bit action counts do not wrap
    // in practice; the 16-bit request count is compared only against a count a few hundred apart.
    // ---------------------------------------------------------------------------------------------
    localparam [1:0] W_ACT = 2'd0;
    localparam [1:0] W_RSP = 2'd1;
    localparam [1:0] W_GO = 2'd2;

    reg  [      1:0] w_reg;
    reg  [ACT_W-1:0] w_act_reg;
    reg  [     15:0] w_seq_reg;
    reg  [ACT_W-1:0] act_done_reg;
    reg  [     15:0] req_cnt_reg;
    reg  [     15:0] done_seq_reg;
    // act_done - w_act and done - w_seq: not negative once reached
    wire [ACT_W-1:0] w_act_gap = act_done_reg - w_act_reg;
    wire [     15:0] w_seq_gap = done_seq_reg - w_seq_reg;
    wire             seg_go = (w_reg == W_GO);
    wire             unused_gap = &{1'b0, w_act_gap[ACT_W-2:0], w_seq_gap[14:0]};

    // The done and request counts are registered together, so they stay a consistent pair
    always @(posedge clk) begin
        act_done_reg <= s_act_done_cnt;
        req_cnt_reg  <= s_scatter_req_cnt;
        done_seq_reg <= s_scatter_done_seq;
        if (start_load) begin
            w_act_reg <= st_act_rd;
        end
        if ((w_reg == W_ACT) && !w_act_gap[ACT_W-1]) begin
            w_seq_reg <= req_cnt_reg;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            w_reg <= W_GO;
        end else if (start_load) begin
            w_reg <= W_ACT;
        end else if ((w_reg == W_ACT) && !w_act_gap[ACT_W-1]) begin
            w_reg <= W_RSP;
        end else if ((w_reg == W_RSP) && !w_seq_gap[15]) begin
            w_reg <= W_GO;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Segmentation engine
    // ---------------------------------------------------------------------------------------------
    wire             evt_pkt;
    wire             seg_rdrsp_valid;
    wire             seg_slice_valid;
    wire [QPN_W-1:0] ld_qpn = rec_rd[O_QPN+:QPN_W];

    assign m_rdrsp_valid       = seg_rdrsp_valid && seg_go;
    assign m_rdrsp_slice_valid = seg_slice_valid && seg_go;

    omr_rdrsp_seg #(
        .QPN_W(QPN_W),
        .EW   (EW)
    ) u_seg (
        .clk                (clk),
        .rst                (rst),
        .s_load             (start_load),
        .s_load_idx         (cur_reg),
        .s_load_start       (start_rd),
        .s_load_qpn         (ld_qpn),
        .s_load_psn         (rec_rd[O_PSN+:PSN_W]),
        .s_load_cnt_m1      (rec_rd[O_CNT+:PSN_W]),
        .s_load_addr        (rec_rd[O_ADDR+:`OMR_ADDR_W]),
        .s_load_len         (rec_rd[O_LEN+:`OMR_MSG_LEN_W]),
        .s_load_msn         (rec_rd[O_MSN+:`OMR_MSN_W]),
        .s_load_mtu         (rec_rd[O_MTU+:`OMR_MTU_CODE_W]),
        .s_load_dmac        (rec_rd[O_DEST+DEST_W-`OMR_MAC_W+:`OMR_MAC_W]),
        .s_load_dip         (rec_rd[O_DEST+DEST_W-`OMR_MAC_W-`OMR_IP_W+:`OMR_IP_W]),
        .s_load_vlan_en     (rec_rd[O_DEST+6+`OMR_UDP_PORT_W+`OMR_QPN_FIELD_W+`OMR_VLAN_TCI_W]),
        .s_load_vlan_tci    (rec_rd[O_DEST+6+`OMR_UDP_PORT_W+`OMR_QPN_FIELD_W+:`OMR_VLAN_TCI_W]),
        .s_load_rqpn        (rec_rd[O_DEST+6+`OMR_UDP_PORT_W+:`OMR_QPN_FIELD_W]),
        .s_load_sport       (rec_rd[O_DEST+6+:`OMR_UDP_PORT_W]),
        .s_load_dscp        (rec_rd[O_DEST+:6]),
        .s_restart          (hit_restart),
        .s_restart_k        (ev_k),
        .s_end_valid        (ntc_v),
        .s_end_qpn          (ntc_qpn),
        .s_hold             (!seg_go),
        .active             (seg_active),
        .active_idx         (seg_idx),
        .next_idx           (seg_next_idx),
        .m_rdrsp_valid      (seg_rdrsp_valid),
        .m_rdrsp_ready      (m_rdrsp_ready && seg_go),
        .m_rdrsp_qpn        (m_rdrsp_qpn),
        .m_rdrsp_opcode     (m_rdrsp_opcode),
        .m_rdrsp_psn        (m_rdrsp_psn),
        .m_rdrsp_ack_req    (m_rdrsp_ack_req),
        .m_rdrsp_solicited  (m_rdrsp_solicited),
        .m_rdrsp_msn        (m_rdrsp_msn),
        .m_rdrsp_raddr      (m_rdrsp_raddr),
        .m_rdrsp_rkey       (m_rdrsp_rkey),
        .m_rdrsp_msg_len    (m_rdrsp_msg_len),
        .m_rdrsp_imm        (m_rdrsp_imm),
        .m_rdrsp_payload_len(m_rdrsp_payload_len),
        .m_rdrsp_nslices    (m_rdrsp_nslices),
        .m_rdrsp_dmac       (m_rdrsp_dmac),
        .m_rdrsp_dip        (m_rdrsp_dip),
        .m_rdrsp_vlan_en    (m_rdrsp_vlan_en),
        .m_rdrsp_vlan_tci   (m_rdrsp_vlan_tci),
        .m_rdrsp_rqpn       (m_rdrsp_rqpn),
        .m_rdrsp_sport      (m_rdrsp_sport),
        .m_rdrsp_dscp       (m_rdrsp_dscp),
        .m_rdrsp_slice_valid(seg_slice_valid),
        .m_rdrsp_slice_ready(m_rdrsp_slice_ready && seg_go),
        .m_rdrsp_slice_addr (m_rdrsp_slice_addr),
        .m_rdrsp_slice_len  (m_rdrsp_slice_len),
        .m_rdrsp_slice_last (m_rdrsp_slice_last),
        .evt_pkt            (evt_pkt)
    );

    // ---------------------------------------------------------------------------------------------
    // Events (registered pulses)
    // ---------------------------------------------------------------------------------------------
    reg [3:0] evt_reg;

    always @(posedge clk) begin
        if (rst) begin
            evt_reg <= 4'd0;
        end else begin
            evt_reg <= {evt_pkt, pick_none || hit_drop || eval_end || dup_drop, hit_ok, do_new};
        end
    end

    assign evt = evt_reg;

endmodule

`default_nettype wire
