// omr_txb_gather: admission and gather requests of the TX frame builder. Two command classes,
// request packets (pkt, slice) and read-response packets (rdrsp, rdrsp_slice), each behind a
// register slice (commands) and a FIFO (slices), each with its own slice sequencer and DMA read
// client (requests: rd_req, read responses: rsp_rd_req), so a read response's gather never waits
// behind request gathers. A command is admitted when its frame's message lines (transport header
// + payload) fit in its class's packet-buffer ring, its class's frame queue and writer job queue
// have room (credits), and its class's sequencer is free; read responses are
// admitted before requests. Admission allocates the lines, starts the header arithmetic
// (omr_txb_hdr_calc, 3 cycles) whose result goes to the frame queue (meta) and the class's writer
// job queue (transport header, first line, UDP header sum), and hands the packet's slices, one
// per cycle, to its class's DMA client through a register slice. Several packets are in flight
// in the DMA while earlier frames are sent: space was reserved first, so gather data never waits
// for the buffer. QP notice: a sequencer whose packet's frame is ended (at admission, from the
// frame ring, or by a notice served while it holds the packet, on its own QPN copy) issues no
// further slice read, takes the packet's remaining slices without a read and reports the reads
// issued (m_cut_k), so the writer ends the message after their data.
// rd_req tag: [7] last slice of the packet, [LBB-1:0] (slice length - 1) mod DATA_W/8.
// Handshakes: valid/ready on commands, slices and rd_req; credits returned by pulses.
// Latency: command to rd_req valid 3 cycles; to meta/job push 5 cycles.
`default_nettype none
`include "omr_defs.vh"

module omr_txb_gather #(
    parameter integer DATA_W     = 512,
    parameter integer QPN_W      = 14,
    parameter integer LINE_W     = 9,
    parameter integer NMSG_W     = 7,
    parameter integer NB_W       = 7,
    parameter integer REQ_FRAMES = 64,
    parameter integer RSP_FRAMES = 16,
    parameter integer JOB_DEPTH  = 30,
    parameter integer RSP_JOBS   = 2,
    parameter integer CUT_K_W    = 5
) (
    // Clock and reset
    input  wire                        clk,
    input  wire                        rst,
    // QP notice served (omr_qp_notice): ends the gather of the QPN's packet a sequencer holds
    input  wire                        s_end_valid,
    input  wire [           QPN_W-1:0] s_end_qpn,
    // Per class (0 requests, 1 read responses): the head command's frame ended (frame ring)
    input  wire [                 1:0] adm_ended,
    // Per class: the gather of the packet admitted last stopped after m_cut_k slice reads
    output wire [                 1:0] m_cut_valid,
    output wire [       2*CUT_K_W-1:0] m_cut_k,
    // Configuration
    input  wire [       `OMR_IP_W-1:0] cfg_src_ip,
    input  wire [ `OMR_UDP_PORT_W-1:0] cfg_udp_port,
    // Request packet commands from the segmenter
    input  wire                        s_pkt_valid,
    output wire                        s_pkt_ready,
    input  wire [           QPN_W-1:0] s_pkt_qpn,
    input  wire [   `OMR_OPCODE_W-1:0] s_pkt_opcode,
    input  wire [      `OMR_PSN_W-1:0] s_pkt_psn,
    input  wire                        s_pkt_ack_req,
    input  wire                        s_pkt_solicited,
    input  wire [      `OMR_MSN_W-1:0] s_pkt_msn,
    input  wire [                63:0] s_pkt_raddr,
    input  wire [      `OMR_KEY_W-1:0] s_pkt_rkey,
    input  wire [  `OMR_MSG_LEN_W-1:0] s_pkt_msg_len,
    input  wire [      `OMR_IMM_W-1:0] s_pkt_imm,
    input  wire [  `OMR_PKT_LEN_W-1:0] s_pkt_payload_len,
    input  wire [                 4:0] s_pkt_nslices,
    input  wire [      `OMR_MAC_W-1:0] s_pkt_dmac,
    input  wire [       `OMR_IP_W-1:0] s_pkt_dip,
    input  wire                        s_pkt_vlan_en,
    input  wire [ `OMR_VLAN_TCI_W-1:0] s_pkt_vlan_tci,
    input  wire [`OMR_QPN_FIELD_W-1:0] s_pkt_rqpn,
    input  wire [ `OMR_UDP_PORT_W-1:0] s_pkt_sport,
    input  wire [                 5:0] s_pkt_dscp,
    // Request gather slices
    input  wire                        s_slice_valid,
    output wire                        s_slice_ready,
    input  wire [     `OMR_ADDR_W-1:0] s_slice_addr,
    input  wire [  `OMR_DMA_LEN_W-1:0] s_slice_len,
    input  wire                        s_slice_last,
    // Read-response packet commands (same fields as pkt)
    input  wire                        s_rdrsp_valid,
    output wire                        s_rdrsp_ready,
    input  wire [           QPN_W-1:0] s_rdrsp_qpn,
    input  wire [   `OMR_OPCODE_W-1:0] s_rdrsp_opcode,
    input  wire [      `OMR_PSN_W-1:0] s_rdrsp_psn,
    input  wire                        s_rdrsp_ack_req,
    input  wire                        s_rdrsp_solicited,
    input  wire [      `OMR_MSN_W-1:0] s_rdrsp_msn,
    input  wire [                63:0] s_rdrsp_raddr,
    input  wire [      `OMR_KEY_W-1:0] s_rdrsp_rkey,
    input  wire [  `OMR_MSG_LEN_W-1:0] s_rdrsp_msg_len,
    input  wire [      `OMR_IMM_W-1:0] s_rdrsp_imm,
    input  wire [  `OMR_PKT_LEN_W-1:0] s_rdrsp_payload_len,
    input  wire [                 4:0] s_rdrsp_nslices,
    input  wire [      `OMR_MAC_W-1:0] s_rdrsp_dmac,
    input  wire [       `OMR_IP_W-1:0] s_rdrsp_dip,
    input  wire                        s_rdrsp_vlan_en,
    input  wire [ `OMR_VLAN_TCI_W-1:0] s_rdrsp_vlan_tci,
    input  wire [`OMR_QPN_FIELD_W-1:0] s_rdrsp_rqpn,
    input  wire [ `OMR_UDP_PORT_W-1:0] s_rdrsp_sport,
    input  wire [                 5:0] s_rdrsp_dscp,
    // Read-response gather slices
    input  wire                        s_rdrsp_slice_valid,
    output wire                        s_rdrsp_slice_ready,
    input  wire [     `OMR_ADDR_W-1:0] s_rdrsp_slice_addr,
    input  wire [  `OMR_DMA_LEN_W-1:0] s_rdrsp_slice_len,
    input  wire                        s_rdrsp_slice_last,
    // Packet-buffer space (registers of omr_txb_pkt_buf) and allocation
    input  wire [            LINE_W:0] free_lines_req,
    input  wire [            LINE_W:0] free_lines_rsp,
    input  wire [          LINE_W-1:0] alloc_line_req,
    input  wire [          LINE_W-1:0] alloc_line_rsp,
    output wire                        m_alloc_valid,
    output wire                        m_alloc_rsp,
    output wire [          NMSG_W-1:0] m_alloc_lines,
    // Credits returned: frame queue entries (per class) and writer request jobs
    input  wire                        s_meta_pop_req,
    input  wire                        s_meta_pop_rsp,
    input  wire                        s_job_pop,
    input  wire                        s_rjob_pop,
    // DMA gather read requests: requests
    output wire                        m_rd_req_valid,
    input  wire                        m_rd_req_ready,
    output wire [     `OMR_ADDR_W-1:0] m_rd_req_addr,
    output wire [  `OMR_DMA_LEN_W-1:0] m_rd_req_len,
    output wire [  `OMR_DMA_TAG_W-1:0] m_rd_req_tag,
    // DMA gather read requests: read responses
    output wire                        m_rsp_rd_req_valid,
    input  wire                        m_rsp_rd_req_ready,
    output wire [     `OMR_ADDR_W-1:0] m_rsp_rd_req_addr,
    output wire [  `OMR_DMA_LEN_W-1:0] m_rsp_rd_req_len,
    output wire [  `OMR_DMA_TAG_W-1:0] m_rsp_rd_req_tag,
    // Frame record to the frame queues (no backpressure: credits)
    output wire                        m_meta_valid,
    output wire                        m_meta_rsp,
    output wire [      `OMR_MAC_W-1:0] m_meta_dmac,
    output wire [       `OMR_IP_W-1:0] m_meta_dip,
    output wire                        m_meta_vlan_en,
    output wire [ `OMR_VLAN_TCI_W-1:0] m_meta_vlan_tci,
    output wire [                 5:0] m_meta_dscp,
    output wire [ `OMR_UDP_PORT_W-1:0] m_meta_sport,
    output wire [                15:0] m_meta_ip_len,
    output wire [                15:0] m_meta_udp_len,
    output wire [                15:0] m_meta_ip_csum,
    output wire [                12:0] m_meta_frame_len,
    output wire [            NB_W-1:0] m_meta_nbeats,
    output wire [                12:0] m_meta_crc_off,
    output wire [          LINE_W-1:0] m_meta_line,
    output wire [          NMSG_W-1:0] m_meta_nmsg,
    // Job to the frame writer (no backpressure: credits)
    output wire                        m_job_valid,
    output wire                        m_job_rsp,
    output wire [          LINE_W-1:0] m_job_line,
    output wire                        m_job_has_data,
    output wire [8*`OMR_BTH_BYTES-1:0] m_job_bth,
    output wire [                15:0] m_job_hdr_sum,
    output wire                        m_job_p0,
    // Events: gather request issued, a command waits for packet-buffer space
    output wire                        evt_rd_req,
    output wire                        evt_space_stall
);

    localparam integer BB = DATA_W / 8;
    localparam integer LBB = $clog2(BB);
    localparam integer ADDR_W = `OMR_ADDR_W;
    localparam integer LEN_W = `OMR_DMA_LEN_W;
    localparam integer PL_W = `OMR_PKT_LEN_W;
    localparam integer BTH_W = 8 * `OMR_BTH_BYTES;
    // Command record, least significant field first
    localparam integer O_DSCP = 0;
    localparam integer O_SPORT = O_DSCP + 6;
    localparam integer O_RQPN = O_SPORT + 16;
    localparam integer O_TCI = O_RQPN + 24;
    localparam integer O_VLAN = O_TCI + 16;
    localparam integer O_DIP = O_VLAN + 1;
    localparam integer O_DMAC = O_DIP + 32;
    localparam integer O_NSL = O_DMAC + 48;
    localparam integer O_PLEN = O_NSL + 5;
    localparam integer O_IMM = O_PLEN + PL_W;
    localparam integer O_MLEN = O_IMM + 32;
    localparam integer O_RKEY = O_MLEN + 32;
    localparam integer O_RADDR = O_RKEY + 32;
    localparam integer O_MSN = O_RADDR + 64;
    localparam integer O_SOL = O_MSN + 24;
    localparam integer O_ACKR = O_SOL + 1;
    localparam integer O_PSN = O_ACKR + 1;
    localparam integer O_OPC = O_PSN + 24;
    localparam integer O_QPN = O_OPC + 8;
    localparam integer CMD_W = O_QPN + QPN_W;
    localparam integer SLICE_W = ADDR_W + LEN_W + 1;
    localparam integer SLICE_DEPTH = 8;
    localparam integer RDREQ_W = ADDR_W + LEN_W + `OMR_DMA_TAG_W;
    // Header arithmetic side data: class, line, lines, has data, BTH, Ethernet/IP fields
    localparam integer SIDE_W = 1 + LINE_W + NMSG_W + 1 + BTH_W + 48 + 32 + 1 + 16 + 6;
    localparam integer MCNT_W = $clog2(REQ_FRAMES + 1);
    localparam integer JCNT_W = $clog2(JOB_DEPTH + 1);
    localparam [MCNT_W-1:0] REQ_FULL = REQ_FRAMES[MCNT_W-1:0];
    localparam [MCNT_W-1:0] RSP_FULL = RSP_FRAMES[MCNT_W-1:0];
    localparam [JCNT_W-1:0] JOB_FULL = JOB_DEPTH[JCNT_W-1:0];
    localparam integer RCNT_W = $clog2(RSP_JOBS + 1);
    localparam [RCNT_W-1:0] RJOB_FULL = RSP_JOBS[RCNT_W-1:0];
    localparam integer MSG_ROUND_I = `OMR_BTH_BYTES + BB - 1;
    localparam [PL_W:0] MSG_ROUND = MSG_ROUND_I[PL_W:0];

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (LBB > 7 || DATA_W < 128) begin : g_bad_data_w
            omr_param_error_txb_gather_data_w u_error ();
        end
        if (RSP_FRAMES > REQ_FRAMES || RSP_FRAMES < 2 || JOB_DEPTH < 2 || RSP_JOBS < 1)
        begin : g_bad_depths
            omr_param_error_txb_gather_depths u_error ();
        end
        if ((1 << NMSG_W) <= (4096 + `OMR_BTH_BYTES) / BB + 1) begin : g_bad_nmsg_w
            omr_param_error_txb_gather_nmsg_w u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Command slices and slice FIFOs, class 0 requests and class 1 read responses
    // ---------------------------------------------------------------------------------------------
    wire [                      1:0] head_valid;
    wire [                      1:0] head_pop;
    wire [              2*CMD_W-1:0] head_data;
    wire [                      1:0] sl_valid;
    wire [                      1:0] sl_pop;
    wire [            2*SLICE_W-1:0] sl_data;
    wire [$clog2(SLICE_DEPTH+1)-1:0] sl_level_unused0;
    wire [$clog2(SLICE_DEPTH+1)-1:0] sl_level_unused1;

    omr_skid_buffer #(
        .WIDTH(CMD_W)
    ) u_req_cmd (
        .clk(clk),
        .rst(rst),
        .s_valid(s_pkt_valid),
        .s_ready(s_pkt_ready),
        .s_data({
            s_pkt_qpn,
            s_pkt_opcode,
            s_pkt_psn,
            s_pkt_ack_req,
            s_pkt_solicited,
            s_pkt_msn,
            s_pkt_raddr,
            s_pkt_rkey,
            s_pkt_msg_len,
            s_pkt_imm,
            s_pkt_payload_len,
            s_pkt_nslices,
            s_pkt_dmac,
            s_pkt_dip,
            s_pkt_vlan_en,
            s_pkt_vlan_tci,
            s_pkt_rqpn,
            s_pkt_sport,
            s_pkt_dscp
        }),
        .m_valid(head_valid[0]),
        .m_ready(head_pop[0]),
        .m_data(head_data[0+:CMD_W])
    );

    omr_skid_buffer #(
        .WIDTH(CMD_W)
    ) u_rsp_cmd (
        .clk(clk),
        .rst(rst),
        .s_valid(s_rdrsp_valid),
        .s_ready(s_rdrsp_ready),
        .s_data({
            s_rdrsp_qpn,
            s_rdrsp_opcode,
            s_rdrsp_psn,
            s_rdrsp_ack_req,
            s_rdrsp_solicited,
            s_rdrsp_msn,
            s_rdrsp_raddr,
            s_rdrsp_rkey,
            s_rdrsp_msg_len,
            s_rdrsp_imm,
            s_rdrsp_payload_len,
            s_rdrsp_nslices,
            s_rdrsp_dmac,
            s_rdrsp_dip,
            s_rdrsp_vlan_en,
            s_rdrsp_vlan_tci,
            s_rdrsp_rqpn,
            s_rdrsp_sport,
            s_rdrsp_dscp
        }),
        .m_valid(head_valid[1]),
        .m_ready(head_pop[1]),
        .m_data(head_data[CMD_W+:CMD_W])
    );

    omr_fifo_sync #(
        .WIDTH(SLICE_W),
        .DEPTH(SLICE_DEPTH)
    ) u_req_slices (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_slice_valid),
        .s_ready(s_slice_ready),
        .s_data ({s_slice_addr, s_slice_len, s_slice_last}),
        .m_valid(sl_valid[0]),
        .m_ready(sl_pop[0]),
        .m_data (sl_data[0+:SLICE_W]),
        .level  (sl_level_unused0)
    );

    omr_fifo_sync #(
        .WIDTH(SLICE_W),
        .DEPTH(SLICE_DEPTH)
    ) u_rsp_slices (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_rdrsp_slice_valid),
        .s_ready(s_rdrsp_slice_ready),
        .s_data ({s_rdrsp_slice_addr, s_rdrsp_slice_len, s_rdrsp_slice_last}),
        .m_valid(sl_valid[1]),
        .m_ready(sl_pop[1]),
        .m_data (sl_data[SLICE_W+:SLICE_W]),
        .level  (sl_level_unused1)
    );

    // ---------------------------------------------------------------------------------------------
    // Admission
    // ---------------------------------------------------------------------------------------------
    wire [2*MCNT_W-1:0] meta_cnt;
    reg  [  JCNT_W-1:0] job_cnt_reg;
    wire [         1:0] seq_free;
    reg  [  RCNT_W-1:0] rjob_cnt_reg;
    wire                job_ok = (job_cnt_reg != JOB_FULL);
    wire                rjob_ok = (rjob_cnt_reg != RJOB_FULL);

    wire [         1:0] fits;
    wire [         1:0] ok;
    wire [2*NMSG_W-1:0] nmsg_vec;

    genvar k;
    generate
        for (k = 0; k < 2; k = k + 1) begin : g_class
            wire [PL_W-1:0] plen = head_data[k*CMD_W+O_PLEN+:PL_W];
            wire [PL_W:0] msg_m1 = {1'b0, plen} + MSG_ROUND;
            wire [NMSG_W-1:0] nmsg = msg_m1[LBB+:NMSG_W];
            wire [LINE_W:0] free = (k == 0) ? free_lines_req : free_lines_rsp;
            wire mcred = (meta_cnt[k*MCNT_W+:MCNT_W] != ((k == 0) ? REQ_FULL : RSP_FULL));
            wire [PL_W-NMSG_W:0] msg_rest_unused = {msg_m1[PL_W:LBB+NMSG_W], msg_m1[LBB-1:0]};

            assign nmsg_vec[k*NMSG_W+:NMSG_W] = nmsg;
            assign fits[k] = ({{(LINE_W + 1 - NMSG_W) {1'b0}}, nmsg} <= free);
            // Writer job credits per class (one job queue per class)
            assign ok[k] = head_valid[k] && fits[k] && mcred && ((k == 1) ? rjob_ok : job_ok) &&
                seq_free[k];
        end
    endgenerate

    wire              adm_rsp = ok[1];
    wire              adm_req = ok[0] && !ok[1];
    wire              admit = adm_rsp || adm_req;
    wire [ CMD_W-1:0] sel = adm_rsp ? head_data[CMD_W+:CMD_W] : head_data[0+:CMD_W];
    wire [NMSG_W-1:0] sel_nmsg = adm_rsp ? nmsg_vec[NMSG_W+:NMSG_W] : nmsg_vec[0+:NMSG_W];
    wire [LINE_W-1:0] sel_line = adm_rsp ? alloc_line_rsp : alloc_line_req;
    wire              sel_has_data = (sel[O_NSL+:5] != 5'd0);

    assign head_pop      = {adm_rsp, adm_req};
    assign m_alloc_valid = admit;
    assign m_alloc_rsp   = adm_rsp;
    assign m_alloc_lines = sel_nmsg;

    // Credits: frame queue entries per class, writer jobs
    wire [1:0] meta_pop = {s_meta_pop_rsp, s_meta_pop_req};

    generate
        for (k = 0; k < 2; k = k + 1) begin : g_credit
            wire              inc = admit && (adm_rsp == k);
            reg  [MCNT_W-1:0] cnt_reg;

            always @(posedge clk) begin
                if (rst) begin
                    cnt_reg <= {MCNT_W{1'b0}};
                end else begin
                    cnt_reg <= cnt_reg + {{(MCNT_W - 1) {1'b0}}, inc} -
                        {{(MCNT_W - 1) {1'b0}}, meta_pop[k]};
                end
            end

            assign meta_cnt[k*MCNT_W+:MCNT_W] = cnt_reg;
        end
    endgenerate

    always @(posedge clk) begin
        if (rst) begin
            job_cnt_reg  <= {JCNT_W{1'b0}};
            rjob_cnt_reg <= {RCNT_W{1'b0}};
        end else begin
            job_cnt_reg <= job_cnt_reg + {{(JCNT_W - 1) {1'b0}}, adm_req} -
                {{(JCNT_W - 1) {1'b0}}, s_job_pop};
            rjob_cnt_reg <= rjob_cnt_reg + {{(RCNT_W - 1) {1'b0}}, adm_rsp} -
                {{(RCNT_W - 1) {1'b0}}, s_rjob_pop};
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Slice sequencers, one per class: the admitted packet's slices, one per cycle, to its rd_req
    // ---------------------------------------------------------------------------------------------
    wire [          1:0] rdreq_valid;
    wire [          1:0] rdreq_ready;
    wire [2*RDREQ_W-1:0] rdreq_data;
    wire [          1:0] slice_issue;

    generate
        for (k = 0; k < 2; k = k + 1) begin : g_seq
            reg active_reg;
            // The packet's frame was ended: its remaining slices are taken without a read
            reg discard_reg;
            reg [QPN_W-1:0] qpn_reg;
            reg [CUT_K_W-1:0] nrd_reg;  // slice reads issued for the packet
            wire adm_k = (k == 1) ? adm_rsp : adm_req;
            wire [SLICE_W-1:0] cur_slice = sl_data[k*SLICE_W+:SLICE_W];
            wire [ADDR_W-1:0] cur_addr = cur_slice[SLICE_W-1-:ADDR_W];
            wire [LEN_W-1:0] cur_len = cur_slice[1+:LEN_W];
            wire [LEN_W-1:0] cur_len_m1 = cur_len - 1'b1;
            wire last_now = cur_slice[0];
            wire rdy;
            wire [LEN_W-LBB-1:0] len_hi_unused = cur_len_m1[LEN_W-1:LBB];
            wire [`OMR_DMA_TAG_W-1:0] tag = {
                last_now, {(`OMR_DMA_TAG_W - 1 - LBB) {1'b0}}, cur_len_m1[LBB-1:0]
            };
            // A notice served now that names the packet stops its reads in this cycle
            wire cut_now = active_reg && !discard_reg && s_end_valid && (qpn_reg == s_end_qpn);
            wire discard = discard_reg || cut_now;
            wire slice_read;

            assign slice_issue[k]              = active_reg && sl_valid[k] && (discard || rdy);
            assign slice_read                  = slice_issue[k] && !discard;
            assign sl_pop[k]                   = slice_issue[k];
            assign seq_free[k]                 = !active_reg || (slice_issue[k] && last_now);
            assign m_cut_valid[k]              = cut_now;
            assign m_cut_k[k*CUT_K_W+:CUT_K_W] = nrd_reg;

            always @(posedge clk) begin
                if (rst) begin
                    active_reg  <= 1'b0;
                    discard_reg <= 1'b0;
                end else if (adm_k) begin
                    active_reg  <= sel_has_data;
                    discard_reg <= adm_ended[k];
                end else if (slice_issue[k] && last_now) begin
                    active_reg  <= 1'b0;
                    discard_reg <= 1'b0;
                end else if (cut_now) begin
                    discard_reg <= 1'b1;
                end
            end

            always @(posedge clk) begin
                if (adm_k) begin
                    qpn_reg <= sel[O_QPN+:QPN_W];
                    nrd_reg <= {CUT_K_W{1'b0}};
                end else if (slice_read) begin
                    nrd_reg <= nrd_reg + 1'b1;
                end
            end

            omr_skid_buffer #(
                .WIDTH(RDREQ_W)
            ) u_rd_req_slice (
                .clk    (clk),
                .rst    (rst),
                .s_valid(slice_read),
                .s_ready(rdy),
                .s_data ({cur_addr, cur_len, tag}),
                .m_valid(rdreq_valid[k]),
                .m_ready(rdreq_ready[k]),
                .m_data (rdreq_data[k*RDREQ_W+:RDREQ_W])
            );
        end
    endgenerate

    assign m_rd_req_valid     = rdreq_valid[0];
    assign rdreq_ready[0]     = m_rd_req_ready;
    assign m_rd_req_addr      = rdreq_data[RDREQ_W-1-:ADDR_W];
    assign m_rd_req_len       = rdreq_data[`OMR_DMA_TAG_W+:LEN_W];
    assign m_rd_req_tag       = rdreq_data[`OMR_DMA_TAG_W-1:0];
    assign m_rsp_rd_req_valid = rdreq_valid[1];
    assign rdreq_ready[1]     = m_rsp_rd_req_ready;
    assign m_rsp_rd_req_addr  = rdreq_data[2*RDREQ_W-1-:ADDR_W];
    assign m_rsp_rd_req_len   = rdreq_data[RDREQ_W+`OMR_DMA_TAG_W+:LEN_W];
    assign m_rsp_rd_req_tag   = rdreq_data[RDREQ_W+:`OMR_DMA_TAG_W];

    // ---------------------------------------------------------------------------------------------
    // Transport header and header arithmetic
    // ---------------------------------------------------------------------------------------------
    wire [BTH_W-1:0] sel_bth;

    omr_txb_bth_pack u_bth (
        .opcode   (sel[O_OPC+:8]),
        .psn      (sel[O_PSN+:24]),
        .ack_req  (sel[O_ACKR]),
        .solicited(sel[O_SOL]),
        .dqpn     (sel[O_RQPN+:24]),
        .synd     (8'd0),
        .msn      (sel[O_MSN+:24]),
        .raddr    (sel[O_RADDR+:64]),
        .key      (sel[O_RKEY+:32]),
        .msg_len  (sel[O_MLEN+:32]),
        .imm      (sel[O_IMM+:32]),
        .bth      (sel_bth)
    );

    wire [SIDE_W-1:0] side_in = {
        adm_rsp,
        sel_line,
        sel_nmsg,
        sel_has_data,
        sel_bth,
        sel[O_DMAC+:48],
        sel[O_DIP+:32],
        sel[O_VLAN],
        sel[O_TCI+:16],
        sel[O_DSCP+:6]
    };
    wire [SIDE_W-1:0] side_out;
    wire [12:0] hc_frame_len;
    wire [NB_W-1:0] hc_nbeats;

    omr_txb_hdr_calc #(
        .DATA_W(DATA_W),
        .QPN_W (QPN_W),
        .SIDE_W(SIDE_W),
        .NB_W  (NB_W)
    ) u_hdr_calc (
        .clk          (clk),
        .rst          (rst),
        .cfg_src_ip   (cfg_src_ip),
        .cfg_udp_port (cfg_udp_port),
        .s_valid      (admit),
        .s_payload_len(sel[O_PLEN+:PL_W]),
        .s_vlan_en    (sel[O_VLAN]),
        .s_dscp       (sel[O_DSCP+:6]),
        .s_dip        (sel[O_DIP+:32]),
        .s_sport      (sel[O_SPORT+:16]),
        .s_qpn        (sel[O_QPN+:QPN_W]),
        .s_side       (side_in),
        .m_valid      (m_meta_valid),
        .m_side       (side_out),
        .m_sport      (m_meta_sport),
        .m_ip_len     (m_meta_ip_len),
        .m_udp_len    (m_meta_udp_len),
        .m_ip_csum    (m_meta_ip_csum),
        .m_udp_hdr_sum(m_job_hdr_sum),
        .m_frame_len  (hc_frame_len),
        .m_nbeats     (hc_nbeats),
        .m_crc_off    (m_meta_crc_off),
        .m_p0         (m_job_p0)
    );

    // Side data unpacked, least significant field first
    assign m_meta_dscp = side_out[0+:6];
    assign m_meta_vlan_tci = side_out[6+:16];
    assign m_meta_vlan_en = side_out[22];
    assign m_meta_dip = side_out[23+:32];
    assign m_meta_dmac = side_out[55+:48];
    assign m_job_bth = side_out[103+:BTH_W];
    assign m_job_has_data = side_out[103+BTH_W];
    assign m_meta_nmsg = side_out[104+BTH_W+:NMSG_W];
    assign m_meta_line = side_out[104+BTH_W+NMSG_W+:LINE_W];
    assign m_meta_rsp = side_out[SIDE_W-1];
    assign m_meta_frame_len = hc_frame_len;
    assign m_meta_nbeats = hc_nbeats;
    assign m_job_valid = m_meta_valid;
    assign m_job_rsp = m_meta_rsp;
    assign m_job_line = m_meta_line;

    // ---------------------------------------------------------------------------------------------
    // Events
    // ---------------------------------------------------------------------------------------------
    assign evt_rd_req       = (m_rd_req_valid && m_rd_req_ready) ||
        (m_rsp_rd_req_valid && m_rsp_rd_req_ready);
    assign evt_space_stall = (head_valid[0] && !fits[0]) || (head_valid[1] && !fits[1]);

endmodule

`default_nettype wire
