// omr_ack_wqe_parse: first stage of the requester ACK handling's WQE re-read data. Each accepted
// DMA data beat (packed send-queue segments, a request starting at a segment) is registered with
// its segment position flags: ctl (the beat that completes a segment's control fields: beat 0 of
// the segment when DATA_W >= 256, beat 1 at 128 bits) and seg_end (the segment's last beat). At
// ctl the control-segment fields are given (opcode, signaled flag, nseg with 0 taken as 1,
// length, wr_id) with the WQE's PSN span: 1 for length 0, else ceil(length / MTU), MTU = 128 <<
// code (codes outside 1..5 are taken as the nearest one) for the MTU of the beat's job
// (job_mtu, by the beat's tag). The fields are valid at every ctl beat; the job table decides
// whether the segment is a WQE's control segment.
// Latency: one cycle (m_valid the cycle after the accepted beat). No handshake on the output:
// the user accepts a beat (s_take) only when it can take the result a cycle later.
`default_nettype none
`include "omr_defs.vh"

module omr_ack_wqe_parse #(
    // DMA read data width, 128, 256 or 512
    parameter DATA_W = 512,
    // Job slots (tags 0 .. NJOBS-1), a power of two from 2 to 32
    parameter NJOBS  = 8
) (
    // Clock and reset
    input  wire                             clk,
    input  wire                             rst,
    // Accepted DMA data beat
    input  wire                             s_take,
    input  wire [               DATA_W-1:0] s_data,
    input  wire                             s_last,
    input  wire [       `OMR_DMA_TAG_W-1:0] s_tag,
    input  wire                             s_err,
    // MTU code of each job, job j at [3j +: 3]
    input  wire [NJOBS*`OMR_MTU_CODE_W-1:0] job_mtu,
    // Registered beat
    output reg                              m_valid,
    output reg  [        $clog2(NJOBS)-1:0] m_slot,
    output reg                              m_last,
    output reg                              m_err,
    output reg                              m_ctl,
    output reg                              m_seg_end,
    output reg  [        `OMR_WQE_OP_W-1:0] m_op,
    output reg                              m_signaled,
    output reg  [                      2:0] m_nseg,
    output reg  [       `OMR_MSG_LEN_W-1:0] m_len,
    output reg  [          `OMR_WRID_W-1:0] m_wr_id,
    output reg  [           `OMR_PSN_W-1:0] m_span
);

    localparam SLOT_W = $clog2(NJOBS);
    localparam SEG_BEATS = `OMR_SEG_W / DATA_W;
    localparam BEAT_W = (SEG_BEATS > 1) ? $clog2(SEG_BEATS) : 1;
    // The beat that holds wr_id (bits 255:192 of the control segment)
    localparam CTL_BEAT = (DATA_W >= 256) ? 0 : 1;
    localparam integer LAST_BEAT = SEG_BEATS - 1;
    localparam [BEAT_W-1:0] CTL_BEAT_IDX = CTL_BEAT[BEAT_W-1:0];
    localparam [BEAT_W-1:0] LAST_BEAT_IDX = LAST_BEAT[BEAT_W-1:0];
    localparam WRID_OFF = (CTL_BEAT == 0) ? `OMR_WQE_WRID_LSB : `OMR_WQE_WRID_LSB - DATA_W;
    localparam PSN_W = `OMR_PSN_W;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((DATA_W != 128) && (DATA_W != 256) && (DATA_W != 512)) begin : g_bad_data_w
            omr_param_error_ack_wqe_parse_data_w u_error ();
        end
        if ((NJOBS < 2) || (NJOBS > 32) || (NJOBS != (1 << SLOT_W))) begin : g_bad_jobs
            omr_param_error_ack_wqe_parse_njobs u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Position of the beat in its segment: requests start at a segment and hold whole segments
    // ---------------------------------------------------------------------------------------------
    reg  [BEAT_W-1:0] beat_reg;
    wire              seg_end = (SEG_BEATS == 1) || (beat_reg == LAST_BEAT_IDX);
    wire              is_ctl = (SEG_BEATS == 1) || (beat_reg == CTL_BEAT_IDX);

    always @(posedge clk) begin
        if (rst) begin
            beat_reg <= {BEAT_W{1'b0}};
        end else if (s_take) begin
            if (seg_end || s_last) begin
                beat_reg <= {BEAT_W{1'b0}};
            end else begin
                beat_reg <= beat_reg + 1'b1;
            end
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Span of a length at the job's MTU: (length >> shift) plus one if any bit below is set
    // ---------------------------------------------------------------------------------------------
    wire [SLOT_W-1:0] slot = s_tag[SLOT_W-1:0];
    wire [2:0] mtu = job_mtu[`OMR_MTU_CODE_W*slot+:`OMR_MTU_CODE_W];
    wire [31:0] len_in = s_data[`OMR_WQE_LEN_LSB+:32];
    reg [PSN_W-1:0] quot;
    reg rem;
    wire [     PSN_W-1:0] span_in = (len_in == 32'd0) ? {{(PSN_W - 1) {1'b0}}, 1'b1} :
        quot + {{(PSN_W - 1) {1'b0}}, rem};

    always @* begin
        case (mtu)
            3'd0, `OMR_MTU_256: begin
                quot = len_in[31:8];
                rem  = |len_in[7:0];
            end
            `OMR_MTU_512: begin
                quot = {1'b0, len_in[31:9]};
                rem  = |len_in[8:0];
            end
            `OMR_MTU_1024: begin
                quot = {2'b0, len_in[31:10]};
                rem  = |len_in[9:0];
            end
            `OMR_MTU_2048: begin
                quot = {3'b0, len_in[31:11]};
                rem  = |len_in[10:0];
            end
            default: begin
                quot = {4'b0, len_in[31:12]};
                rem  = |len_in[11:0];
            end
        endcase
    end

    // Fields of the control segment's first beat; at 128 bits they wait for the beat with wr_id
    wire [`OMR_WQE_OP_W-1:0] op_in = s_data[`OMR_WQE_OP_LSB+:`OMR_WQE_OP_W];
    wire                     sig_in = s_data[`OMR_WQE_FLAGS_LSB+`OMR_WQE_FLAG_SIGNALED];
    wire [              2:0] nseg_raw = s_data[`OMR_WQE_NSEG_LSB+:3];
    wire [              2:0] nseg_in = (nseg_raw == 3'd0) ? 3'd1 : nseg_raw;
    reg  [`OMR_WQE_OP_W-1:0] hold_op_reg;
    reg                      hold_sig_reg;
    reg  [              2:0] hold_nseg_reg;
    reg  [             31:0] hold_len_reg;
    reg  [        PSN_W-1:0] hold_span_reg;

    always @(posedge clk) begin
        if (s_take && (beat_reg == {BEAT_W{1'b0}})) begin
            hold_op_reg   <= op_in;
            hold_sig_reg  <= sig_in;
            hold_nseg_reg <= nseg_in;
            hold_len_reg  <= len_in;
            hold_span_reg <= span_in;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Output register
    // ---------------------------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst) begin
            m_valid <= 1'b0;
        end else begin
            m_valid <= s_take;
        end
    end

    always @(posedge clk) begin
        if (s_take) begin
            m_slot    <= slot;
            m_last    <= s_last;
            m_err     <= s_err;
            m_ctl     <= is_ctl;
            m_seg_end <= seg_end;
            m_wr_id   <= s_data[WRID_OFF+:`OMR_WRID_W];
            if (CTL_BEAT == 0) begin
                m_op       <= op_in;
                m_signaled <= sig_in;
                m_nseg     <= nseg_in;
                m_len      <= len_in;
                m_span     <= span_in;
            end else begin
                m_op       <= hold_op_reg;
                m_signaled <= hold_sig_reg;
                m_nseg     <= hold_nseg_reg;
                m_len      <= hold_len_reg;
                m_span     <= hold_span_reg;
            end
        end
    end

    // Tag bits above the slot are zero (the job table's requests); other segment bits are not used
    wire unused_ok = ^{s_tag, s_data};

endmodule

`default_nettype wire
