// omr_completion_wr: CQE write-out of the completion unit through the DMA completion write client.
// Takes CQE writes {cqn, irq_en, vector, addr, cqe[255:0]} from a first-word-fall-through queue
// head (s_cqe_*), issues one 32-byte write request and its 256/DATA_W data beats (packed: CQE
// byte 0 in byte 0 of the first beat) on independent request and data handshakes, and pops the
// head when both are done: one CQE per cycle at DATA_W 512.
// The head may also be an asynchronous event queue entry (s_cqe_aeq, same 32-byte size).
// Each issued request records {cqn, irq_en, vector, aeq} in an in-order outstanding queue (up to
// MAX_OUT; a full queue holds new requests). Each write response pops it: success reports the
// entry as in memory (done_valid, for interrupt moderation when irq_en; done_aeq for an event
// queue entry), an error response reports err_valid with the CQN for a CQE (the CQE was not
// reliably written), aeq_err_valid for an event queue entry.
`default_nettype none
`include "omr_defs.vh"

module omr_completion_wr #(
    parameter DATA_W  = 512,
    parameter MAX_OUT = 32
) (
    // Clock and reset
    input  wire                      clk,
    input  wire                      rst,
    // CQE writes, queue head
    input  wire                      s_cqe_valid,
    output wire                      s_cqe_ready,
    input  wire [    `OMR_CQN_W-1:0] s_cqe_cqn,
    input  wire                      s_cqe_irq_en,
    input  wire [               2:0] s_cqe_vector,
    input  wire [   `OMR_ADDR_W-1:0] s_cqe_addr,
    input  wire [    `OMR_CQE_W-1:0] s_cqe_data,
    input  wire                      s_cqe_aeq,
    // DMA write client
    output wire                      m_wr_req_valid,
    input  wire                      m_wr_req_ready,
    output wire [   `OMR_ADDR_W-1:0] m_wr_req_addr,
    output wire [`OMR_DMA_LEN_W-1:0] m_wr_req_len,
    output wire [`OMR_DMA_TAG_W-1:0] m_wr_req_tag,
    output wire                      m_wr_data_valid,
    input  wire                      m_wr_data_ready,
    output wire [        DATA_W-1:0] m_wr_data_data,
    output wire                      m_wr_data_last,
    input  wire                      s_wr_rsp_valid,
    output wire                      s_wr_rsp_ready,
    input  wire [`OMR_DMA_TAG_W-1:0] s_wr_rsp_tag,
    input  wire                      s_wr_rsp_err,
    // Completed CQE writes
    output wire                      done_valid,
    output wire                      done_irq_en,
    output wire [               2:0] done_vector,
    output wire                      done_aeq,
    output wire                      err_valid,
    output wire [    `OMR_CQN_W-1:0] err_cqn,
    output wire                      aeq_err_valid
);

    localparam NBEATS = (DATA_W >= `OMR_CQE_W) ? 1 : `OMR_CQE_W / DATA_W;
    localparam BEAT_W = (NBEATS > 1) ? $clog2(NBEATS) : 1;
    localparam PAD_W = (DATA_W > `OMR_CQE_W) ? DATA_W - `OMR_CQE_W : 1;
    localparam REC_W = `OMR_CQN_W + 1 + 3 + 1;
    localparam [`OMR_DMA_LEN_W-1:0] CQE_LEN = `OMR_CQE_BYTES;
    localparam integer LAST = NBEATS - 1;
    localparam [BEAT_W-1:0] LAST_BEAT = LAST[BEAT_W-1:0];

    generate
        if ((DATA_W != 128) && (DATA_W != 256) && (DATA_W != 512)) begin : g_bad_data_w
            omr_param_error_completion_wr_data_w u_error ();
        end
        if (MAX_OUT < 2) begin : g_bad_max_out
            omr_param_error_completion_wr_max_out u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Request and data progress of the head CQE
    // ---------------------------------------------------------------------------------------------
    reg               req_done_reg;  // the head's request was accepted in an earlier cycle
    reg               req_done_next;
    reg               data_sent_reg;  // every beat of the head was accepted in an earlier cycle
    reg               data_sent_next;
    reg  [BEAT_W-1:0] beat_reg;
    reg  [BEAT_W-1:0] beat_next;
    reg  [       7:0] tag_reg;
    wire              rec_ready;

    wire              req_take = m_wr_req_valid && m_wr_req_ready;
    wire              data_take = m_wr_data_valid && m_wr_data_ready;
    wire              last_beat = (beat_reg == LAST_BEAT);
    wire              req_finished = req_done_reg || req_take;
    wire              data_finished = data_take && last_beat;
    wire              head_pop = s_cqe_valid && req_finished && (data_finished || data_sent_reg);


    always @* begin
        req_done_next = req_done_reg;
        if (head_pop) begin
            req_done_next = 1'b0;
        end else if (req_take) begin
            req_done_next = 1'b1;
        end
    end

    always @* begin
        data_sent_next = data_sent_reg;
        beat_next      = beat_reg;
        if (head_pop) begin
            data_sent_next = 1'b0;
            beat_next      = {BEAT_W{1'b0}};
        end else if (data_take) begin
            if (last_beat) begin
                data_sent_next = 1'b1;
                beat_next      = {BEAT_W{1'b0}};
            end else begin
                beat_next = beat_reg + 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            req_done_reg  <= 1'b0;
            data_sent_reg <= 1'b0;
            beat_reg      <= {BEAT_W{1'b0}};
            tag_reg       <= 8'd0;
        end else begin
            req_done_reg  <= req_done_next;
            data_sent_reg <= data_sent_next;
            beat_reg      <= beat_next;
            if (req_take) begin
                tag_reg <= tag_reg + 8'd1;
            end
        end
    end

    assign s_cqe_ready     = head_pop;
    assign m_wr_req_valid  = s_cqe_valid && !req_done_reg && rec_ready;
    assign m_wr_req_addr   = s_cqe_addr;
    assign m_wr_req_len    = CQE_LEN;
    assign m_wr_req_tag    = tag_reg;
    assign m_wr_data_valid = s_cqe_valid && !data_sent_reg;
    assign m_wr_data_last  = last_beat;

    generate
        if (NBEATS == 1) begin : g_one_beat
            if (DATA_W > `OMR_CQE_W) begin : g_pad
                assign m_wr_data_data = {{PAD_W{1'b0}}, s_cqe_data};
            end else begin : g_exact
                assign m_wr_data_data = s_cqe_data;
            end
        end else begin : g_beats
            assign m_wr_data_data = s_cqe_data[beat_reg*DATA_W+:DATA_W];
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Outstanding writes, in request order; write responses come back in the same order
    // ---------------------------------------------------------------------------------------------
    wire                         rec_valid;
    wire [$clog2(MAX_OUT+1)-1:0] rec_level;
    wire [            REC_W-1:0] rec_data;

    omr_fifo_sync #(
        .WIDTH(REC_W),
        .DEPTH(MAX_OUT)
    ) u_outstanding (
        .clk    (clk),
        .rst    (rst),
        .s_valid(req_take),
        .s_ready(rec_ready),
        .s_data ({s_cqe_cqn, s_cqe_irq_en, s_cqe_vector, s_cqe_aeq}),
        .m_valid(rec_valid),
        .m_ready(s_wr_rsp_valid),
        .m_data (rec_data),
        .level  (rec_level)
    );

    reg                  done_valid_reg;
    reg                  err_valid_reg;
    reg                  aeq_err_valid_reg;
    reg                  done_irq_en_reg;
    reg [           2:0] done_vector_reg;
    reg                  done_aeq_reg;
    reg [`OMR_CQN_W-1:0] err_cqn_reg;

    always @(posedge clk) begin
        if (rst) begin
            done_valid_reg    <= 1'b0;
            err_valid_reg     <= 1'b0;
            aeq_err_valid_reg <= 1'b0;
        end else begin
            done_valid_reg    <= s_wr_rsp_valid && rec_valid && !s_wr_rsp_err;
            err_valid_reg     <= s_wr_rsp_valid && rec_valid && s_wr_rsp_err && !rec_data[0];
            aeq_err_valid_reg <= s_wr_rsp_valid && rec_valid && s_wr_rsp_err && rec_data[0];
        end
    end

    always @(posedge clk) begin
        if (s_wr_rsp_valid) begin
            done_irq_en_reg <= rec_data[4];
            done_vector_reg <= rec_data[3:1];
            done_aeq_reg    <= rec_data[0];
            err_cqn_reg     <= rec_data[REC_W-1:5];
        end
    end

    assign s_wr_rsp_ready = 1'b1;
    assign done_valid     = done_valid_reg;
    assign done_irq_en    = done_irq_en_reg;
    assign done_vector    = done_vector_reg;
    assign done_aeq       = done_aeq_reg;
    assign err_valid      = err_valid_reg;
    assign err_cqn        = err_cqn_reg;
    assign aeq_err_valid  = aeq_err_valid_reg;

    // Responses are matched by order; the tag only helps debugging
    wire unused_rsp_tag = ^{s_wr_rsp_tag, rec_level};

endmodule

`default_nettype wire
