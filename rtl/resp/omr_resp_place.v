// omr_resp_place: payload placement of the responder (DMA scatter write client).
// Takes one action per packet in packet order (s_act_*): write (one request at the packet's own
// address), send (requests along the receive WQE's SGEs from the message position, one per
// piece, zero-length SGEs skipped), discard (the beats are consumed and dropped) or mark (no
// payload). Requests are numbered in issue order (tag = count modulo 256, the DMA engine's
// scatter_done_seq); each request's QPN goes to the write records (m_tag_*), and a request
// waits for room in them (s_wr_room). An action with cqe set pushes the request count after its
// last request on m_seq_* (the wait sequence of its receive CQE).
// Request side: write and discard actions take one cycle; a send piece takes three (SGE read,
// piece size, issue). Data side (through a job queue of pieces): each piece's bytes are packed
// from byte 0 of its first beat; a piece that starts inside a payload beat is realigned from the
// held beat and the next one, so a packet of one piece passes at one beat per cycle.
// Send position: SGE index, offset and message bytes per receive-WQE slot, reset by an action
// with first set; a send action that does not fit in the rest of the receive buffer is
// discarded whole and counted (evt_bound; the request checks refuse such packets before).
// QP notice (s_ntc_*): every queued action of its QPN is ended (QPN copy and earlier-life bit
// per action); an ended write or send action not yet started is placed as a discard (evt_life);
// a send action whose walk began finishes it, its requests marked (m_tag_life).
// Handshakes: valid/ready everywhere; payload beats are never consumed without a job.
`default_nettype none
`include "omr_defs.vh"
`include "omr_resp_defs.vh"

module omr_resp_place #(
    parameter integer DATA_W     = 512,
    parameter integer QPN_W      = 14,
    parameter integer RWQE_SLOTS = 16,
    parameter integer ACT_DEPTH  = 8
) (
    // Clock and reset
    input  wire                          clk,
    input  wire                          rst,
    // Packet actions
    input  wire                          s_act_valid,
    output wire                          s_act_ready,
    input  wire [   `OMR_ACT_KIND_W-1:0] s_act_kind,
    input  wire                          s_act_cqe,
    input  wire                          s_act_first,
    input  wire [             QPN_W-1:0] s_act_qpn,
    input  wire [       `OMR_ADDR_W-1:0] s_act_addr,
    input  wire [$clog2(RWQE_SLOTS)-1:0] s_act_slot,
    input  wire [    `OMR_DMA_LEN_W-1:0] s_act_len,
    // QP notice to serve: ends the queued actions of its QPN
    input  wire                          s_ntc_valid,
    input  wire [             QPN_W-1:0] s_ntc_qpn,
    // Packed payload beats (RX parser)
    input  wire                          s_data_valid,
    output wire                          s_data_ready,
    input  wire [            DATA_W-1:0] s_data_data,
    input  wire                          s_data_last,
    // Receive-WQE SGE read
    output wire                          m_sg_rd_en,
    output wire [$clog2(RWQE_SLOTS)-1:0] m_sg_slot,
    output wire [                   3:0] m_sg_idx,
    input  wire [       `OMR_ADDR_W-1:0] s_sg_addr,
    input  wire [                  31:0] s_sg_len,
    input  wire [                  36:0] s_sg_total,
    // DMA write client: request
    output wire                          m_wr_req_valid,
    input  wire                          m_wr_req_ready,
    output wire [       `OMR_ADDR_W-1:0] m_wr_req_addr,
    output wire [    `OMR_DMA_LEN_W-1:0] m_wr_req_len,
    output wire [    `OMR_DMA_TAG_W-1:0] m_wr_req_tag,
    // Room in the responder's write records for one more request
    input  wire                          s_wr_room,
    // DMA write client: data
    output wire                          m_wr_data_valid,
    input  wire                          m_wr_data_ready,
    output wire [            DATA_W-1:0] m_wr_data_data,
    output wire                          m_wr_data_last,
    // Tag map write: the QP of each request
    output wire                          m_tag_wr_en,
    output wire [    `OMR_DMA_TAG_W-1:0] m_tag,
    output wire [             QPN_W-1:0] m_tag_qpn,
    output wire                          m_tag_life,
    // Wait sequence of a receive CQE
    output wire                          m_seq_valid,
    input  wire                          m_seq_ready,
    output wire [                  15:0] m_seq,
    // A send action discarded by the buffer bound; an action ended by a QP notice (pulses)
    output wire                          evt_bound,
    output wire                          evt_life,
    // Read ordering counts: actions taken, actions with all their requests queued, requests
    output wire [                  39:0] m_act_in_cnt,
    output wire [                  39:0] m_act_done_cnt,
    output wire [                  15:0] m_req_cnt
);

    localparam integer RSW = $clog2(RWQE_SLOTS);
    localparam integer LW = `OMR_DMA_LEN_W;
    localparam integer ACT_W = `OMR_ACT_KIND_W + 2 + QPN_W + `OMR_ADDR_W + RSW + LW;
    localparam integer REQ_W = `OMR_ADDR_W + LW + `OMR_DMA_TAG_W;
    localparam integer JOB_W = 2 + LW;
    localparam integer AQ_W = $clog2(ACT_DEPTH);
    localparam integer AQ_LAST = ACT_DEPTH - 1;
    localparam [AQ_W-1:0] AQ_LAST_PTR = AQ_LAST[AQ_W-1:0];

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (ACT_DEPTH < 2) begin : g_bad_act_depth
            omr_param_error_resp_place_act_depth u_error ();
        end
        if ((DATA_W != 128) && (DATA_W != 256) && (DATA_W != 512)) begin : g_bad_data_w
            omr_param_error_resp_place_data_w u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Action queue
    // ---------------------------------------------------------------------------------------------
    wire                           act_valid;
    reg                            act_pop;
    wire [              ACT_W-1:0] act;
    wire [$clog2(ACT_DEPTH+1)-1:0] unused_act_level;

    omr_fifo_sync #(
        .WIDTH(ACT_W),
        .DEPTH(ACT_DEPTH)
    ) u_act_fifo (
        .clk(clk),
        .rst(rst),
        .s_valid(s_act_valid),
        .s_ready(s_act_ready),
        .s_data({s_act_kind, s_act_cqe, s_act_first, s_act_qpn, s_act_addr, s_act_slot, s_act_len}),
        .m_valid(act_valid),
        .m_ready(act_pop),
        .m_data(act),
        .level(unused_act_level)
    );

    wire    [`OMR_ACT_KIND_W-1:0] a_kind = act[ACT_W-1-:`OMR_ACT_KIND_W];
    wire                          a_cqe = act[ACT_W-1-`OMR_ACT_KIND_W];
    wire                          a_first = act[ACT_W-2-`OMR_ACT_KIND_W];
    wire    [          QPN_W-1:0] a_qpn = act[LW+RSW+`OMR_ADDR_W+:QPN_W];
    wire    [    `OMR_ADDR_W-1:0] a_addr = act[LW+RSW+:`OMR_ADDR_W];
    wire    [            RSW-1:0] a_slot = act[LW+:RSW];
    wire    [             LW-1:0] a_len = act[0+:LW];

    // Earlier-life bits of the queued actions: a copy of each action's QPN in flops beside the
    // queue (same push and pop), compared with a QP notice. The head is also compared with the
    // notice served now, so no action of the QPN starts after the notice. The free entry at the
    // write pointer follows the input QPN in every cycle (the push enables its valid bit only).
    reg     [          QPN_W-1:0] aq_qpn_reg                             [0:ACT_DEPTH-1];
    reg     [      ACT_DEPTH-1:0] aq_life_reg;
    reg     [      ACT_DEPTH-1:0] aq_vld_reg;
    reg     [           AQ_W-1:0] aq_wp_reg;
    reg     [           AQ_W-1:0] aq_rp_reg;
    wire                          aq_push = s_act_valid && s_act_ready;
    integer                       kq;

    always @(posedge clk) begin
        for (kq = 0; kq < ACT_DEPTH; kq = kq + 1) begin
            if ((aq_wp_reg == kq[AQ_W-1:0]) && !aq_vld_reg[kq]) begin
                aq_qpn_reg[kq]  <= s_act_qpn;
                aq_life_reg[kq] <= 1'b0;
            end else if (s_ntc_valid && aq_vld_reg[kq] && (aq_qpn_reg[kq] == s_ntc_qpn)) begin
                aq_life_reg[kq] <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            aq_vld_reg <= {ACT_DEPTH{1'b0}};
            aq_wp_reg  <= {AQ_W{1'b0}};
            aq_rp_reg  <= {AQ_W{1'b0}};
        end else begin
            if (act_pop) begin
                aq_vld_reg[aq_rp_reg] <= 1'b0;
                aq_rp_reg <= (aq_rp_reg == AQ_LAST_PTR) ? {AQ_W{1'b0}} : aq_rp_reg + 1'b1;
            end
            if (aq_push) begin
                aq_vld_reg[aq_wp_reg] <= 1'b1;
                aq_wp_reg <= (aq_wp_reg == AQ_LAST_PTR) ? {AQ_W{1'b0}} : aq_wp_reg + 1'b1;
            end
        end
    end

    wire a_life = aq_life_reg[aq_rp_reg] || (s_ntc_valid && (a_qpn == s_ntc_qpn));
    // An ended write or send action that has not started is placed as a discard
    wire a_ended = a_life && ((a_kind == `OMR_ACT_WRITE) || (a_kind == `OMR_ACT_SEND));
    wire [`OMR_ACT_KIND_W-1:0] a_kind_eff = a_ended ? `OMR_ACT_DISCARD : a_kind;

    // ---------------------------------------------------------------------------------------------
    // Request side: one request per write action, one per SGE piece of a send action
    // ---------------------------------------------------------------------------------------------
    localparam [1:0] RS_IDLE = 2'd0;
    localparam [1:0] RS_READ = 2'd1;
    localparam [1:0] RS_EVAL = 2'd2;
    localparam [1:0] RS_ISSUE = 2'd3;

    reg [1:0] rs_reg;
    reg [1:0] rs_next;
    reg [15:0] req_cnt_reg;
    reg [4:0] w_idx_reg;  // walk position: SGE index and offset in it
    reg [31:0] w_off_reg;
    reg [LW-1:0] w_rem_reg;  // bytes of the packet not yet in a request
    reg [LW-1:0] w_piece_reg;
    reg [`OMR_ADDR_W-1:0] w_addr_reg;
    reg w_whole_reg;  // the piece ends its SGE
    reg [4:0] pos_idx_reg[0:RWQE_SLOTS-1];
    reg [31:0] pos_off_reg[0:RWQE_SLOTS-1];
    reg [32:0] pos_byte_reg[0:RWQE_SLOTS-1];
    reg [32:0] w_end_reg;  // message bytes after this action
    reg w_chk_reg;  // the first SGE read of the action: check the bound
    reg w_over_reg;

    wire req_ready;
    wire req_room;
    wire job_ready;
    reg req_push;
    reg [`OMR_ADDR_W-1:0] req_addr;
    reg [LW-1:0] req_len;
    reg job_push;
    reg [JOB_W-1:0] job_in;
    reg seq_push;

    // Piece of the current SGE: what is left of it, at most the bytes left of the packet
    wire [31:0] sg_avail = s_sg_len - w_off_reg;
    wire sg_empty = (sg_avail == 32'd0);
    wire sg_short = (sg_avail < {{(32 - LW) {1'b0}}, w_rem_reg});
    wire [LW-1:0] sg_piece = sg_short ? sg_avail[LW-1:0] : w_rem_reg;
    wire w_final = (w_piece_reg == w_rem_reg);
    wire seq_ok = !a_cqe || m_seq_ready;

    always @* begin
        rs_next  = rs_reg;
        act_pop  = 1'b0;
        req_push = 1'b0;
        req_addr = a_addr;
        req_len  = a_len;
        job_push = 1'b0;
        job_in   = {1'b0, 1'b1, a_len};
        seq_push = 1'b0;
        case (rs_reg)
            RS_IDLE: begin
                if (act_valid) begin
                    case (a_kind_eff)
                        `OMR_ACT_DISCARD: begin
                            if (job_ready && seq_ok) begin
                                job_push = 1'b1;
                                job_in   = {1'b1, 1'b1, a_len};
                                seq_push = a_cqe;
                                act_pop  = 1'b1;
                            end
                        end
                        `OMR_ACT_WRITE: begin
                            if (job_ready && req_room && seq_ok) begin
                                req_push = 1'b1;
                                job_push = 1'b1;
                                seq_push = a_cqe;
                                act_pop  = 1'b1;
                            end
                        end
                        `OMR_ACT_SEND: begin
                            rs_next = RS_READ;
                        end
                        default: begin
                            if (seq_ok) begin
                                seq_push = a_cqe;
                                act_pop  = 1'b1;
                            end
                        end
                    endcase
                end
            end
            RS_READ: begin
                rs_next = RS_EVAL;
            end
            RS_EVAL: begin
                if (w_chk_reg && w_over_reg) begin
                    job_in = {1'b1, 1'b1, a_len};
                    if (job_ready && seq_ok) begin
                        job_push = 1'b1;
                        seq_push = a_cqe;
                        act_pop  = 1'b1;
                        rs_next  = RS_IDLE;
                    end
                end else begin
                    rs_next = sg_empty ? RS_READ : RS_ISSUE;
                end
            end
            default: begin
                req_addr = w_addr_reg;
                req_len  = w_piece_reg;
                job_in   = {1'b0, w_final, w_piece_reg};
                if (job_ready && req_room && (!w_final || seq_ok)) begin
                    req_push = 1'b1;
                    job_push = 1'b1;
                    if (w_final) begin
                        seq_push = a_cqe;
                        act_pop  = 1'b1;
                        rs_next  = RS_IDLE;
                    end else begin
                        rs_next = RS_READ;
                    end
                end
            end
        endcase
    end

    wire send_start = (rs_reg == RS_IDLE) && act_valid && (a_kind_eff == `OMR_ACT_SEND);
    wire life_drop = (rs_reg == RS_IDLE) && act_pop && a_ended;

    always @(posedge clk) begin
        if (rst) begin
            rs_reg      <= RS_IDLE;
            req_cnt_reg <= 16'd0;
            w_chk_reg   <= 1'b0;
        end else begin
            rs_reg <= rs_next;
            // the bound is checked once per action: at its first SGE evaluation
            if (send_start) begin
                w_chk_reg <= 1'b1;
            end else if ((rs_reg == RS_EVAL) && (rs_next != RS_EVAL)) begin
                w_chk_reg <= 1'b0;
            end
            if (req_push) begin
                req_cnt_reg <= req_cnt_reg + 1'b1;
            end
        end
    end

    wire [32:0] start_byte = a_first ? 33'd0 : pos_byte_reg[a_slot];
    wire        bound_drop = (rs_reg == RS_EVAL) && w_chk_reg && w_over_reg && act_pop;

    always @(posedge clk) begin
        if (send_start) begin
            w_idx_reg <= a_first ? 5'd0 : pos_idx_reg[a_slot];
            w_off_reg <= a_first ? 32'd0 : pos_off_reg[a_slot];
            w_rem_reg <= a_len;
            w_end_reg <= start_byte + {{(33 - LW) {1'b0}}, a_len};
        end
        // The bound: the slot's size is read in the SGE read cycle, used in the next
        if (rs_reg == RS_READ) begin
            w_over_reg <= ({4'd0, w_end_reg} > s_sg_total);
        end
        if (rs_reg == RS_EVAL) begin
            if (sg_empty) begin
                w_idx_reg <= w_idx_reg + 1'b1;
                w_off_reg <= 32'd0;
            end
            w_piece_reg <= sg_piece;
            w_whole_reg <= sg_short || (sg_avail == {{(32 - LW) {1'b0}}, w_rem_reg});
            w_addr_reg  <= s_sg_addr + {16'd0, w_off_reg};
        end
        if ((rs_reg == RS_ISSUE) && req_push) begin
            w_rem_reg <= w_rem_reg - w_piece_reg;
            if (w_whole_reg) begin
                w_idx_reg <= w_idx_reg + 1'b1;
                w_off_reg <= 32'd0;
            end else begin
                w_off_reg <= w_off_reg + {{(32 - LW) {1'b0}}, w_piece_reg};
            end
        end
    end

    // The position after a send action's last piece, for the message's next packet
    wire [ 4:0] end_idx = w_whole_reg ? (w_idx_reg + 1'b1) : w_idx_reg;
    wire [31:0] end_off = w_whole_reg ? 32'd0 : (w_off_reg + {{(32 - LW) {1'b0}}, w_piece_reg});

    always @(posedge clk) begin
        if ((rs_reg == RS_ISSUE) && req_push && w_final) begin
            pos_idx_reg[a_slot]  <= end_idx;
            pos_off_reg[a_slot]  <= end_off;
            pos_byte_reg[a_slot] <= w_end_reg;
        end
    end

    assign m_sg_rd_en  = (rs_reg == RS_READ);
    assign m_sg_slot   = a_slot;
    assign m_sg_idx    = w_idx_reg[3:0];

    assign m_tag_wr_en = req_push;
    assign m_tag       = req_cnt_reg[`OMR_DMA_TAG_W-1:0];
    assign m_tag_qpn   = a_qpn;
    assign m_tag_life  = a_life;

    reg evt_bound_reg;
    reg evt_life_reg;

    always @(posedge clk) begin
        if (rst) begin
            evt_bound_reg <= 1'b0;
            evt_life_reg  <= 1'b0;
        end else begin
            evt_bound_reg <= bound_drop;
            evt_life_reg  <= life_drop;
        end
    end

    assign evt_bound   = evt_bound_reg;
    assign evt_life    = evt_life_reg;

    assign m_seq_valid = seq_push;
    assign m_seq       = req_cnt_reg + {15'd0, req_push};

    // A request needs the slice and a free write record
    assign req_room    = req_ready && s_wr_room;

    omr_skid_buffer #(
        .WIDTH(REQ_W)
    ) u_req_slice (
        .clk    (clk),
        .rst    (rst),
        .s_valid(req_push),
        .s_ready(req_ready),
        .s_data ({req_addr, req_len, req_cnt_reg[`OMR_DMA_TAG_W-1:0]}),
        .m_valid(m_wr_req_valid),
        .m_ready(m_wr_req_ready),
        .m_data ({m_wr_req_addr, m_wr_req_len, m_wr_req_tag})
    );

    // ---------------------------------------------------------------------------------------------
    // Data side: jobs {discard, last piece of the packet, bytes} in request order
    // ---------------------------------------------------------------------------------------------
    omr_place_align #(
        .DATA_W(DATA_W)
    ) u_align (
        .clk         (clk),
        .rst         (rst),
        .s_job_valid (job_push),
        .s_job_ready (job_ready),
        .s_job_data  (job_in),
        .s_data_valid(s_data_valid),
        .s_data_ready(s_data_ready),
        .s_data_data (s_data_data),
        .s_data_last (s_data_last),
        .m_data_valid(m_wr_data_valid),
        .m_data_ready(m_wr_data_ready),
        .m_data_data (m_wr_data_data),
        .m_data_last (m_wr_data_last)
    );

    // ---------------------------------------------------------------------------------------------
    // Read ordering counts (to the read-request table)
    // ---------------------------------------------------------------------------------------------
    // When act_done_cnt has reached the act_in_cnt a Read saw, every request of the actions before
    // it is in req_cnt (both registers change in the same cycle)
    reg [39:0] act_in_cnt_reg;
    reg [39:0] act_done_cnt_reg;

    always @(posedge clk) begin
        if (rst) begin
            act_in_cnt_reg   <= 40'd0;
            act_done_cnt_reg <= 40'd0;
        end else begin
            if (s_act_valid && s_act_ready) begin
                act_in_cnt_reg <= act_in_cnt_reg + 1'b1;
            end
            if (act_pop) begin
                act_done_cnt_reg <= act_done_cnt_reg + 1'b1;
            end
        end
    end

    assign m_act_in_cnt   = act_in_cnt_reg;
    assign m_act_done_cnt = act_done_cnt_reg;
    assign m_req_cnt      = req_cnt_reg;

endmodule

`default_nettype wire
