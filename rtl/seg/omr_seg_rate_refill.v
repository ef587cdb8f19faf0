// omr_seg_rate_refill: token-bucket refill of one QP's rate limiter, pipelined.
// tokens_out = min(tokens + (now - token_time) * rate, bucket * 64), tokens signed bytes;
// rate 0 means unlimited and leaves tokens unchanged. Ticks are 16-bit and wrap, so an idle
// time of 65,536 ticks or more is counted modulo 2^16 (the bucket is normally full by then).
// Stage 1: elapsed ticks (16-bit subtract). Stage 2: two 16 x 8 partial products of elapsed *
// rate, and the room left in the bucket (bucket * 64 - tokens). Stage 3: gain = the partial
// products added. Stage 4: tokens + gain, and gain compared with the room, in parallel; the
// bucket size when the gain exceeds the room. One adder level or one 16 x 8 multiply per stage.
// Latency 4 cycles, one QP per cycle, no backpressure.
`default_nettype none

module omr_seg_rate_refill #(
    parameter TAG_W = 4  // tag width carried with each refill, at least 1
) (
    // Clock and reset
    input  wire             clk,
    input  wire             rst,
    // Input: QP state at the start of its turn
    input  wire             s_valid,
    input  wire [TAG_W-1:0] s_tag,
    input  wire [     31:0] s_tokens,
    input  wire [     15:0] s_token_time,
    input  wire [     15:0] s_rate,
    input  wire [     15:0] s_bucket,
    input  wire [     15:0] s_now,
    // Output: refilled tokens
    output wire             m_valid,
    output wire [TAG_W-1:0] m_tag,
    output wire [     31:0] m_tokens
);

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (TAG_W < 1) begin : g_bad_tag_w
            omr_param_error_seg_rate_refill_tag_w u_error ();
        end
    endgenerate

    reg             v1_reg;
    reg             v2_reg;
    reg             v3_reg;
    reg             v4_reg;
    reg [TAG_W-1:0] tag1_reg;
    reg [TAG_W-1:0] tag2_reg;
    reg [TAG_W-1:0] tag3_reg;
    reg [TAG_W-1:0] tag4_reg;
    reg [     31:0] tok1_reg;
    reg [     31:0] tok2_reg;
    reg [     31:0] tok3_reg;
    reg [     31:0] tok4_reg;
    reg [     15:0] rate1_reg;
    reg [     15:0] bucket1_reg;
    reg [     33:0] cap2_reg;
    reg [     33:0] cap3_reg;
    reg [     15:0] elapsed1_reg;
    reg [     23:0] prod_lo2_reg;
    reg [     23:0] prod_hi2_reg;
    reg [     34:0] room2_reg;
    reg [     34:0] room3_reg;
    reg [     31:0] gain3_reg;
    reg             unlim1_reg;
    reg             unlim2_reg;
    reg             unlim3_reg;

    always @(posedge clk) begin
        if (rst) begin
            v1_reg <= 1'b0;
            v2_reg <= 1'b0;
            v3_reg <= 1'b0;
            v4_reg <= 1'b0;
        end else begin
            v1_reg <= s_valid;
            v2_reg <= v1_reg;
            v3_reg <= v2_reg;
            v4_reg <= v3_reg;
        end
    end

    // Stage 1: elapsed ticks
    always @(posedge clk) begin
        if (s_valid) begin
            tag1_reg     <= s_tag;
            tok1_reg     <= s_tokens;
            rate1_reg    <= s_rate;
            bucket1_reg  <= s_bucket;
            elapsed1_reg <= s_now - s_token_time;
            unlim1_reg   <= (s_rate == 16'd0);
        end
    end

    // Stage 2: partial products and the room left in the bucket (signed, 35 bits)
    wire [33:0] cap1 = {12'd0, bucket1_reg, 6'd0};

    always @(posedge clk) begin
        if (v1_reg) begin
            tag2_reg     <= tag1_reg;
            tok2_reg     <= tok1_reg;
            cap2_reg     <= cap1;
            prod_lo2_reg <= elapsed1_reg * rate1_reg[7:0];
            prod_hi2_reg <= elapsed1_reg * rate1_reg[15:8];
            room2_reg    <= {1'b0, cap1} - {{3{tok1_reg[31]}}, tok1_reg};
            unlim2_reg   <= unlim1_reg;
        end
    end

    // Stage 3: bytes gained
    always @(posedge clk) begin
        if (v2_reg) begin
            tag3_reg   <= tag2_reg;
            tok3_reg   <= tok2_reg;
            cap3_reg   <= cap2_reg;
            gain3_reg  <= {8'd0, prod_lo2_reg} + {prod_hi2_reg, 8'd0};
            room3_reg  <= room2_reg;
            unlim3_reg <= unlim2_reg;
        end
    end

    // Stage 4: add (signed tokens, unsigned gain); clamp to the bucket when the gain exceeds the
    // room (room may be negative when tokens were above the bucket: then always clamp)
    wire [33:0] sum = {{2{tok3_reg[31]}}, tok3_reg} + {2'b00, gain3_reg};
    wire        over = room3_reg[34] || ({3'b000, gain3_reg} > room3_reg);

    always @(posedge clk) begin
        if (v3_reg) begin
            tag4_reg <= tag3_reg;
            tok4_reg <= unlim3_reg ? tok3_reg : (over ? cap3_reg[31:0] : sum[31:0]);
        end
    end

    assign m_valid  = v4_reg;
    assign m_tag    = tag4_reg;
    assign m_tokens = tok4_reg;

    wire unused_ok = &{1'b0, sum[33:32], cap3_reg[33:32]};

endmodule

`default_nettype wire
