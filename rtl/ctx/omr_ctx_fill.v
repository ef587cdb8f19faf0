// omr_ctx_fill: fill engine of the context cache. Fill commands (QPN, way and a refuse flag,
// from the lookup decision) wait in the miss FIFO; each becomes one DMA read of the 128-byte
// context at cfg_ctx_base + qpn * 128 (1024 / DATA_W beats). The DMA read client returns data in
// request order, so an order FIFO of the outstanding fills names the line each beat belongs to;
// the DMA tag carries a fill sequence number that the checker compares. The beats are assembled
// into the line; on the last beat the completed fill enters the fill-done register, from which
// the request arbiter takes it first (the next cycle, once the cache runs); the line stays in
// the register until the execute stage has read it (at most one fill per five cycles). A fill
// whose burst reported an error (SLVERR/DECERR on any beat) completes as the error line (every
// word zero except the state field, set to the error state), flagged as an error, and is
// reported as a QP error (m_qerr; the lookup marks the QP poisoned at the fill's completion). A
// refused fill (the QP is poisoned) issues no read and completes as the error line at once.
// Both FIFOs hold one entry per set (a set has at most one fill in flight), so they never fill.
// Latency: miss FIFO push to m_rd_req_valid two cycles; last data beat to m_fill_valid one cycle.
// QP error reports wait in a FIFO of one entry per set; a read is issued only while the fills in
// flight and the reports not yet taken leave an entry free, so a report never holds read data.
// Handshakes: valid/ready; s_rd_data_ready is low while the fill-done register is occupied or
// held, or a refused fill completes.
`default_nettype none

`include "omr_defs.vh"

module omr_ctx_fill #(
    parameter QPN_W       = 14,
    parameter CTX_ENTRIES = 512,
    parameter CTX_WAYS    = 4,
    parameter DATA_W      = 512
) (
    // Clock and reset
    input  wire                        clk,
    input  wire                        rst,
    // Configuration
    input  wire [     `OMR_ADDR_W-1:0] cfg_ctx_base,
    // Fill commands
    input  wire                        s_miss_valid,
    output wire                        s_miss_ready,
    input  wire [           QPN_W-1:0] s_miss_qpn,
    input  wire [$clog2(CTX_WAYS)-1:0] s_miss_way,
    input  wire                        s_miss_refuse,
    // DMA read client
    output wire                        m_rd_req_valid,
    input  wire                        m_rd_req_ready,
    output wire [     `OMR_ADDR_W-1:0] m_rd_req_addr,
    output wire [  `OMR_DMA_LEN_W-1:0] m_rd_req_len,
    output wire [  `OMR_DMA_TAG_W-1:0] m_rd_req_tag,
    input  wire                        s_rd_data_valid,
    output wire                        s_rd_data_ready,
    input  wire [          DATA_W-1:0] s_rd_data_data,
    input  wire                        s_rd_data_last,
    input  wire [  `OMR_DMA_TAG_W-1:0] s_rd_data_tag,
    input  wire                        s_rd_data_err,
    // Completed fills
    output wire                        m_fill_valid,
    input  wire                        m_fill_ready,
    output wire [           QPN_W-1:0] m_fill_qpn,
    output wire [$clog2(CTX_WAYS)-1:0] m_fill_way,
    // The line, held until the fill's operation has left the execute stage's X2
    output wire [      `OMR_CTX_W-1:0] m_fill_data,
    output wire                        m_fill_err,
    // QP error reports: fills that returned an error
    output wire                        m_qerr_valid,
    input  wire                        m_qerr_ready,
    output wire [           QPN_W-1:0] m_qerr_qpn,
    // A failed fill's report is pushed (this cycle); its QP is marked at the fill's completion
    output wire                        m_poison_valid
);

    localparam LINE_W = `OMR_CTX_W;
    localparam ADDR_W = `OMR_ADDR_W;
    localparam DTAG_W = `OMR_DMA_TAG_W;
    localparam NUM_SETS = CTX_ENTRIES / CTX_WAYS;
    localparam WAY_W = $clog2(CTX_WAYS);
    localparam BEATS = LINE_W / DATA_W;
    localparam BEAT_W = $clog2(BEATS);
    localparam CTX_SHIFT = $clog2(`OMR_CTX_BYTES);
    // Fill command: {refuse, way, qpn}
    localparam CMD_W = QPN_W + WAY_W + 1;
    localparam ORD_W = CMD_W + DTAG_W;
    localparam DONE_W = LINE_W + CMD_W + 1;
    localparam [`OMR_DMA_LEN_W-1:0] CTX_LEN = `OMR_CTX_BYTES;
    localparam integer LAST_BEAT_I = BEATS - 1;
    localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_I[BEAT_W-1:0];
    // One report entry per fill that can be in flight (one per set), reserved at the read issue
    localparam QERR_DEPTH = NUM_SETS;
    localparam LVL_W = $clog2(NUM_SETS + 1);
    localparam integer QERR_ROOM_I = NUM_SETS;
    localparam [LVL_W:0] QERR_ROOM = QERR_ROOM_I[LVL_W:0];
    // Cycles after the arbiter's take in which the line must stay (it is read at X2)
    localparam HOLD_W = 2;
    localparam [HOLD_W-1:0] FILL_HOLD = 3;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (DATA_W != 128 && DATA_W != 256 && DATA_W != 512) begin : g_bad_data_w
            omr_param_error_ctx_fill_data_w u_error ();
        end
        if (NUM_SETS < 2) begin : g_bad_sets
            omr_param_error_ctx_fill_sets u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Miss FIFO
    // ---------------------------------------------------------------------------------------------
    wire                          miss_valid;
    wire                          miss_ready;
    wire [             CMD_W-1:0] miss_data;
    wire [$clog2(NUM_SETS+1)-1:0] miss_level;

    omr_fifo_sync #(
        .WIDTH(CMD_W),
        .DEPTH(NUM_SETS)
    ) u_miss_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_miss_valid),
        .s_ready(s_miss_ready),
        .s_data ({s_miss_refuse, s_miss_way, s_miss_qpn}),
        .m_valid(miss_valid),
        .m_ready(miss_ready),
        .m_data (miss_data),
        .level  (miss_level)
    );

    // ---------------------------------------------------------------------------------------------
    // DMA read request register
    // ---------------------------------------------------------------------------------------------
    reg rd_valid_reg;
    reg [ADDR_W-1:0] rd_addr_reg;
    reg [DTAG_W-1:0] rd_tag_reg;
    reg [DTAG_W-1:0] seq_reg;
    wire ord_s_ready;
    wire [LVL_W-1:0] ord_level;
    wire [LVL_W-1:0] qerr_level;
    // Report room is reserved when the read is issued: the fills in flight and the reports not
    // yet taken never exceed the report FIFO, so a failed fill always finds room and read data
    // is never held for a report (the levels are registers; one read is issued per cycle)
    wire [LVL_W:0] resv_used = {1'b0, ord_level} + {1'b0, qerr_level};
    wire qerr_room = (resv_used < QERR_ROOM);
    wire miss_refuse = miss_data[CMD_W-1];
    wire load = miss_valid && !miss_refuse && ord_s_ready && qerr_room &&
        (!rd_valid_reg || m_rd_req_ready);
    wire [QPN_W-1:0] miss_qpn = miss_data[QPN_W-1:0];
    wire done_s_ready;
    // A refused fill completes from the miss FIFO head while no read data is taken.
    wire refuse_done = miss_valid && miss_refuse && done_s_ready;

    assign miss_ready = load || refuse_done;

    always @(posedge clk) begin
        if (rst) begin
            rd_valid_reg <= 1'b0;
            seq_reg      <= {DTAG_W{1'b0}};
        end else begin
            if (load) begin
                rd_valid_reg <= 1'b1;
                seq_reg      <= seq_reg + 1'b1;
            end else if (m_rd_req_ready) begin
                rd_valid_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (load) begin
            rd_addr_reg <= cfg_ctx_base + {{(ADDR_W - QPN_W - CTX_SHIFT) {1'b0}}, miss_qpn,
                                           {CTX_SHIFT{1'b0}}};
            rd_tag_reg <= seq_reg;
        end
    end

    assign m_rd_req_valid = rd_valid_reg;
    assign m_rd_req_addr  = rd_addr_reg;
    assign m_rd_req_len   = CTX_LEN;
    assign m_rd_req_tag   = rd_tag_reg;

    // ---------------------------------------------------------------------------------------------
    // Order FIFO of the fills in flight
    // ---------------------------------------------------------------------------------------------
    wire             ord_valid;
    wire             ord_ready;
    wire [ORD_W-1:0] ord_data;

    omr_fifo_sync #(
        .WIDTH(ORD_W),
        .DEPTH(NUM_SETS)
    ) u_order_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(load),
        .s_ready(ord_s_ready),
        .s_data ({seq_reg, miss_data}),
        .m_valid(ord_valid),
        .m_ready(ord_ready),
        .m_data (ord_data),
        .level  (ord_level)
    );

    // ---------------------------------------------------------------------------------------------
    // Beat assembly
    // ---------------------------------------------------------------------------------------------
    reg     [       BEAT_W-1:0] beat_reg;
    reg     [LINE_W-DATA_W-1:0] asm_reg;
    reg                         err_reg;
    wire                        beat_take = s_rd_data_valid && s_rd_data_ready;
    wire                        beat_last = (beat_reg == LAST_BEAT);
    reg     [       LINE_W-1:0] line;
    wire                        qerr_s_ready;
    integer                     b;

    // The report FIFO has room by the reservation at issue (checked by the bound checker)
    assign s_rd_data_ready = done_s_ready && !refuse_done;
    assign ord_ready       = beat_take && beat_last;

    always @(posedge clk) begin
        if (rst) begin
            beat_reg <= {BEAT_W{1'b0}};
            err_reg  <= 1'b0;
        end else if (beat_take) begin
            beat_reg <= beat_last ? {BEAT_W{1'b0}} : beat_reg + 1'b1;
            err_reg  <= beat_last ? 1'b0 : (err_reg || s_rd_data_err);
        end
    end

    // Beat k of the line (k < BEATS - 1) is kept at bits [k*DATA_W +: DATA_W].
    always @(posedge clk) begin
        for (b = 0; b < BEATS - 1; b = b + 1) begin
            if (beat_take && (beat_reg == b[BEAT_W-1:0])) begin
                asm_reg[b*DATA_W+:DATA_W] <= s_rd_data_data;
            end
        end
    end

    // A fill with an error, or a refused one, is the error line: no returned word is used.
    wire fill_err = err_reg || s_rd_data_err;
    wire beat_done = beat_take && beat_last;

    always @* begin
        line = {s_rd_data_data, asm_reg};
        if (fill_err || refuse_done) begin
            line                                 = {LINE_W{1'b0}};
            line[`OMR_CTX_STATE_LSB+:`OMR_QPS_W] = `OMR_QPS_ERROR;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Fill-done register
    // ---------------------------------------------------------------------------------------------
    // One register: the request arbiter takes a completed fill the next cycle once the cache runs
    // (fills come first). The line is not copied along the pipeline: the execute stage reads it
    // here at X2, FILL_HOLD cycles after the take (arbiter register, lookup stages 1 and 2, X1;
    // no stage stalls), so the register takes no new fill until then.
    reg               done_valid_reg;
    reg  [DONE_W-1:0] done_m_data;
    reg  [HOLD_W-1:0] hold_reg;
    wire              done_push = beat_done || refuse_done;

    assign done_s_ready = !done_valid_reg && (hold_reg == {HOLD_W{1'b0}});

    always @(posedge clk) begin
        if (rst) begin
            done_valid_reg <= 1'b0;
            hold_reg       <= {HOLD_W{1'b0}};
        end else begin
            if (done_push && done_s_ready) begin
                done_valid_reg <= 1'b1;
            end else if (m_fill_ready) begin
                done_valid_reg <= 1'b0;
            end
            if (done_valid_reg && m_fill_ready) begin
                hold_reg <= FILL_HOLD;
            end else if (hold_reg != {HOLD_W{1'b0}}) begin
                hold_reg <= hold_reg - 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (done_push && done_s_ready) begin
            done_m_data <= refuse_done ? {1'b1, line, miss_data} :
                {fill_err, line, ord_data[CMD_W-1:0]};
        end
    end

    assign m_fill_valid   = done_valid_reg;

    assign m_fill_qpn     = done_m_data[QPN_W-1:0];
    assign m_fill_way     = done_m_data[QPN_W+:WAY_W];
    assign m_fill_data    = done_m_data[CMD_W+:LINE_W];
    assign m_fill_err     = done_m_data[CMD_W+LINE_W];

    assign m_poison_valid = beat_done && fill_err;

    // ---------------------------------------------------------------------------------------------
    // QP error reports of failed fills
    // ---------------------------------------------------------------------------------------------
    omr_fifo_sync #(
        .WIDTH(QPN_W),
        .DEPTH(QERR_DEPTH)
    ) u_qerr_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(beat_done && fill_err),
        .s_ready(qerr_s_ready),
        .s_data (ord_data[QPN_W-1:0]),
        .m_valid(m_qerr_valid),
        .m_ready(m_qerr_ready),
        .m_data (m_qerr_qpn),
        .level  (qerr_level)
    );

    // Observed by the bound checker only: the last flag and the tag match the order FIFO.
    wire unused_fill = s_rd_data_last ^ (^s_rd_data_tag) ^ ord_valid ^
        (^ord_data[CMD_W+:DTAG_W]) ^ (^miss_level) ^ qerr_s_ready ^
        done_m_data[CMD_W-1];

endmodule

`default_nettype wire
