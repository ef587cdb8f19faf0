// omr_rdq_place: payload placement of the Read response placement unit, in arrival order. Takes
// one job per response (s_job_*): discard (the payload beats are consumed and dropped; none for
// a payload of length 0) or place (write requests along the Read record's SGE RAM entries from
// the record's walk position, one request per piece of min(bytes left, bytes left in the
// entry), tag = slot). The walk position (entry, offset inside it) is read by record when the
// job starts and written back after its last piece, for the Read's next response; jobs are
// taken one at a time, so the next job of the record reads what this one wrote. Request side: a
// discard takes one cycle; a piece takes three (entry read, piece size, issue). Data side (in
// order, through a job queue of pieces): each piece's bytes are packed from byte 0 of its first
// beat; a piece that starts inside a payload beat is realigned from the held beat and the next
// one (two byte shifters), so a payload of one piece passes at one beat per cycle.
// m_issued pulses with the slot when the job's last request (or its discard) is queued;
// m_req pulses with the slot for each request.
// Handshakes: valid/ready everywhere; payload beats are never consumed without a job.
`default_nettype none
`include "omr_defs.vh"

module omr_rdq_place #(
    parameter DATA_W = 512,
    parameter SLOTS  = 16
) (
    // Clock and reset
    input  wire                      clk,
    input  wire                      rst,
    // Jobs in arrival order
    input  wire                      s_job_valid,
    output wire                      s_job_ready,
    input  wire [ $clog2(SLOTS)-1:0] s_job_slot,
    input  wire [ $clog2(SLOTS)-1:0] s_job_rec,
    input  wire                      s_job_place,
    input  wire [`OMR_DMA_LEN_W-1:0] s_job_len,
    // Walk position of record s_job_rec (read at the job's start) and its write-back
    input  wire [               3:0] s_pos_idx,
    input  wire [              31:0] s_pos_in,
    output wire                      m_pos_wr,
    output wire [               3:0] m_pos_idx,
    output wire [              31:0] m_pos_in,
    // Payload beats (RX parser response queue)
    input  wire                      s_data_valid,
    output wire                      s_data_ready,
    input  wire [        DATA_W-1:0] s_data_data,
    input  wire                      s_data_last,
    // SGE RAM read: {address[47:0], length[31:0]}, one cycle latency
    output wire                      m_sge_rd_en,
    output wire [ $clog2(SLOTS)+3:0] m_sge_rd_addr,
    input  wire [              79:0] s_sge_rd_data,
    // DMA write client: request and data
    output wire                      m_wr_req_valid,
    input  wire                      m_wr_req_ready,
    output wire [   `OMR_ADDR_W-1:0] m_wr_req_addr,
    output wire [`OMR_DMA_LEN_W-1:0] m_wr_req_len,
    output wire [`OMR_DMA_TAG_W-1:0] m_wr_req_tag,
    output wire                      m_wr_data_valid,
    input  wire                      m_wr_data_ready,
    output wire [        DATA_W-1:0] m_wr_data_data,
    output wire                      m_wr_data_last,
    // Progress of the slots
    output wire                      m_req,
    output wire                      m_issued,
    output wire [ $clog2(SLOTS)-1:0] m_slot
);

    localparam integer SLOT_W = $clog2(SLOTS);
    localparam integer LW = `OMR_DMA_LEN_W;
    localparam integer REQ_W = `OMR_ADDR_W + LW + `OMR_DMA_TAG_W;
    localparam integer JOB_W = 2 + LW;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((DATA_W != 128) && (DATA_W != 256) && (DATA_W != 512)) begin : g_bad_data_w
            omr_param_error_rdq_place_data_w u_error ();
        end
        if ((SLOTS < 2) || (SLOTS > 64) || (SLOTS != (1 << SLOT_W))) begin : g_bad_slots
            omr_param_error_rdq_place_slots u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Request side
    // ---------------------------------------------------------------------------------------------
    localparam [1:0] RS_IDLE = 2'd0;
    localparam [1:0] RS_READ = 2'd1;
    localparam [1:0] RS_EVAL = 2'd2;
    localparam [1:0] RS_ISSUE = 2'd3;

    reg  [            1:0] rs_reg;
    reg  [            1:0] rs_next;
    reg  [            3:0] w_idx_reg;  // SGE RAM entry of the next piece
    reg  [           31:0] w_in_reg;  // bytes of that entry already placed
    reg  [         LW-1:0] w_rem_reg;  // bytes of the payload not yet in a request
    reg  [         LW-1:0] w_piece_reg;
    reg  [`OMR_ADDR_W-1:0] w_addr_reg;
    reg                    w_whole_reg;  // the piece ends its entry

    wire                   req_ready;
    wire                   job_ready;
    reg                    req_push;
    reg                    job_push;
    reg  [      JOB_W-1:0] job_in;
    reg                    issued;
    reg                    job_pop_in;

    // Piece of the current entry: what is left of it, at most the bytes left of the payload
    wire [           31:0] sg_len = s_sge_rd_data[31:0];
    wire [           31:0] sg_avail = sg_len - w_in_reg;
    wire                   sg_short = (sg_avail < {{(32 - LW) {1'b0}}, w_rem_reg});
    wire [         LW-1:0] sg_piece = sg_short ? sg_avail[LW-1:0] : w_rem_reg;
    wire                   sg_whole = (sg_avail <= {{(32 - LW) {1'b0}}, w_rem_reg});
    wire                   w_final = (w_piece_reg == w_rem_reg);
    wire                   len_zero = (s_job_len == {LW{1'b0}});

    always @* begin
        rs_next    = rs_reg;
        req_push   = 1'b0;
        job_push   = 1'b0;
        job_in     = {1'b1, 1'b1, s_job_len};
        issued     = 1'b0;
        job_pop_in = 1'b0;
        case (rs_reg)
            RS_IDLE: begin
                if (s_job_valid) begin
                    if (!s_job_place || len_zero) begin
                        // a discard of a payload, or nothing to move
                        if (job_ready || len_zero) begin
                            job_push   = !len_zero;
                            issued     = 1'b1;
                            job_pop_in = 1'b1;
                        end
                    end else begin
                        rs_next = RS_READ;
                    end
                end
            end
            RS_READ: begin
                rs_next = RS_EVAL;
            end
            RS_EVAL: begin
                rs_next = RS_ISSUE;
            end
            default: begin
                job_in = {1'b0, w_final, w_piece_reg};
                if (job_ready && req_ready) begin
                    req_push = 1'b1;
                    job_push = 1'b1;
                    if (w_final) begin
                        issued     = 1'b1;
                        job_pop_in = 1'b1;
                        rs_next    = RS_IDLE;
                    end else begin
                        rs_next = RS_READ;
                    end
                end
            end
        endcase
    end

    assign s_job_ready = job_pop_in;

    always @(posedge clk) begin
        if (rst) begin
            rs_reg <= RS_IDLE;
        end else begin
            rs_reg <= rs_next;
        end
    end

    always @(posedge clk) begin
        if ((rs_reg == RS_IDLE) && s_job_valid) begin
            w_idx_reg <= s_pos_idx;
            w_in_reg  <= s_pos_in;
            w_rem_reg <= s_job_len;
        end
        if (rs_reg == RS_EVAL) begin
            w_piece_reg <= sg_piece;
            w_whole_reg <= sg_whole;
            w_addr_reg  <= s_sge_rd_data[79:32] + {16'd0, w_in_reg};
        end
        if ((rs_reg == RS_ISSUE) && req_push) begin
            w_rem_reg <= w_rem_reg - w_piece_reg;
            if (w_whole_reg) begin
                w_idx_reg <= w_idx_reg + 4'd1;
                w_in_reg  <= 32'd0;
            end else begin
                w_in_reg <= w_in_reg + {{(32 - LW) {1'b0}}, w_piece_reg};
            end
        end
    end

    // The position after a job's last piece, for the Read's next response
    assign m_pos_wr      = (rs_reg == RS_ISSUE) && req_push && w_final;
    assign m_pos_idx     = w_whole_reg ? (w_idx_reg + 4'd1) : w_idx_reg;
    assign m_pos_in      = w_whole_reg ? 32'd0 : (w_in_reg + {{(32 - LW) {1'b0}}, w_piece_reg});

    assign m_sge_rd_en   = (rs_reg == RS_READ);
    assign m_sge_rd_addr = {s_job_rec, w_idx_reg};
    assign m_req         = req_push;
    assign m_issued      = issued;
    assign m_slot        = s_job_slot;

    wire [`OMR_DMA_TAG_W-1:0] req_tag = {{(`OMR_DMA_TAG_W - SLOT_W) {1'b0}}, s_job_slot};

    omr_skid_buffer #(
        .WIDTH(REQ_W)
    ) u_req_slice (
        .clk    (clk),
        .rst    (rst),
        .s_valid(req_push),
        .s_ready(req_ready),
        .s_data ({w_addr_reg, w_piece_reg, req_tag}),
        .m_valid(m_wr_req_valid),
        .m_ready(m_wr_req_ready),
        .m_data ({m_wr_req_addr, m_wr_req_len, m_wr_req_tag})
    );

    // ---------------------------------------------------------------------------------------------
    // Data side: jobs {discard, last piece of the payload, bytes} in request order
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

    wire unused_sg_avail = &{1'b0, sg_avail[31:LW]};

endmodule

`default_nettype wire
