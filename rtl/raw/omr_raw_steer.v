// omr_raw_steer: raw-queue RX steering. Classifies each frame header record as the transport,
// a drop (MAC error, too long) or firmware traffic for the raw queues (omr_raw_parse, stages P1
// and P2), hashes the IPv4 addresses and ports of raw IPv4 frames with the Toeplitz hash of the
// RSS definition (omr_toeplitz, stages H1 and H2) and picks the raw queue from the indirection
// table by the hash's low bits (stage T). The key and the table are written through the
// register-side port into a staging copy and made active by a commit (omr_raw_table): a record
// presented in the commit's cycle or earlier is steered with the old key and table, a later one
// with the new key and table, never a mix.
// Latency: m_steer_valid exactly LATENCY = 5 cycles after s_hdr_valid, in record order; one
// record per cycle, no backpressure. Register side: s_reg_wr valid/ready; reads one cycle.
// Raw steering document: classes, hash input order, address map, update rule.
`default_nettype none

`include "omr_raw_defs.vh"

module omr_raw_steer #(
    parameter integer RAW_QUEUES  = 64,    // raw queues (power of two, 2 to 256)
    parameter integer RSS_ENTRIES = 128,   // indirection table entries (power of two, 4 to 128)
    parameter integer MAX_MTU     = 4096,  // largest transport payload (256 to 4096)
    parameter integer TAG_W       = 9      // frame handle width (1 to 16)
) (
    // Clock and reset
    input  wire                            clk,
    input  wire                            rst,
    // Configuration
    input  wire [                    15:0] cfg_udp_port,
    // Frame header records
    input  wire                            s_hdr_valid,
    input  wire [8*`OMR_RAW_HDR_BYTES-1:0] s_hdr_data,
    input  wire [                    15:0] s_hdr_len,
    input  wire                            s_hdr_err,
    input  wire [               TAG_W-1:0] s_hdr_tag,
    // Steering result
    output wire                            m_steer_valid,
    output wire [               TAG_W-1:0] m_steer_tag,
    output wire [    `OMR_RAW_CLASS_W-1:0] m_steer_class,
    output wire                            m_steer_raw,
    output wire [  $clog2(RAW_QUEUES)-1:0] m_steer_queue,
    output wire [                    31:0] m_steer_hash,
    // Register-side write port
    input  wire                            s_reg_wr_valid,
    output wire                            s_reg_wr_ready,
    input  wire [     `OMR_RAW_ADDR_W-1:0] s_reg_wr_addr,
    input  wire [                    31:0] s_reg_wr_data,
    // Register-side read port
    input  wire                            s_reg_rd_valid,
    input  wire [     `OMR_RAW_ADDR_W-1:0] s_reg_rd_addr,
    output wire                            m_reg_rd_valid,
    output wire [                    31:0] m_reg_rd_data
);

    localparam integer QUEUE_W = $clog2(RAW_QUEUES);
    localparam integer IDX_W = $clog2(RSS_ENTRIES);
    localparam integer CLASS_W = `OMR_RAW_CLASS_W;
    localparam integer KEY_W = `OMR_RAW_KEY_W;
    localparam integer HASH_IN_W = 96;

    // ---------------------------------------------------------------------------------------------
    // Key and table
    // ---------------------------------------------------------------------------------------------
    wire [              KEY_W-1:0] key_active;
    wire [RSS_ENTRIES*QUEUE_W-1:0] tbl_active;

    omr_raw_table #(
        .RAW_QUEUES (RAW_QUEUES),
        .RSS_ENTRIES(RSS_ENTRIES)
    ) u_table (
        .clk       (clk),
        .rst       (rst),
        .s_wr_valid(s_reg_wr_valid),
        .s_wr_ready(s_reg_wr_ready),
        .s_wr_addr (s_reg_wr_addr),
        .s_wr_data (s_reg_wr_data),
        .s_rd_valid(s_reg_rd_valid),
        .s_rd_addr (s_reg_rd_addr),
        .m_rd_valid(m_reg_rd_valid),
        .m_rd_data (m_reg_rd_data),
        .key_active(key_active),
        .tbl_active(tbl_active)
    );

    // ---------------------------------------------------------------------------------------------
    // P1, P2: classification and hash input
    // ---------------------------------------------------------------------------------------------
    wire                 cls_valid;
    wire [    TAG_W-1:0] cls_tag;
    wire [  CLASS_W-1:0] cls_class;
    wire                 cls_raw;
    wire [HASH_IN_W-1:0] cls_hash_in;

    omr_raw_parse #(
        .MAX_MTU(MAX_MTU),
        .TAG_W  (TAG_W)
    ) u_parse (
        .clk         (clk),
        .rst         (rst),
        .cfg_udp_port(cfg_udp_port),
        .s_valid     (s_hdr_valid),
        .s_data      (s_hdr_data),
        .s_len       (s_hdr_len),
        .s_err       (s_hdr_err),
        .s_tag       (s_hdr_tag),
        .m_valid     (cls_valid),
        .m_tag       (cls_tag),
        .m_class     (cls_class),
        .m_raw       (cls_raw),
        .m_hash_in   (cls_hash_in)
    );

    // ---------------------------------------------------------------------------------------------
    // H1, H2: Toeplitz hash under the active key (sampled while the record is in P2 output)
    // ---------------------------------------------------------------------------------------------
    wire        hash_valid;
    wire [31:0] hash;

    omr_toeplitz #(
        .IN_W (HASH_IN_W),
        .KEY_W(KEY_W)
    ) u_hash (
        .clk    (clk),
        .rst    (rst),
        .s_valid(cls_valid),
        .s_data (cls_hash_in),
        .key    (key_active),
        .m_valid(hash_valid),
        .m_hash (hash)
    );

    // Record fields beside the hash pipeline (omr_toeplitz LATENCY = 2)
    reg [  TAG_W-1:0] h1_tag_reg;
    reg [CLASS_W-1:0] h1_class_reg;
    reg               h1_raw_reg;
    reg               h1_valid_reg;
    reg [  TAG_W-1:0] h2_tag_reg;
    reg [CLASS_W-1:0] h2_class_reg;
    reg               h2_raw_reg;

    always @(posedge clk) begin
        if (rst) begin
            h1_valid_reg <= 1'b0;
        end else begin
            h1_valid_reg <= cls_valid;
        end
    end

    always @(posedge clk) begin
        if (cls_valid) begin
            h1_tag_reg   <= cls_tag;
            h1_class_reg <= cls_class;
            h1_raw_reg   <= cls_raw;
        end
    end

    always @(posedge clk) begin
        if (h1_valid_reg) begin
            h2_tag_reg   <= h1_tag_reg;
            h2_class_reg <= h1_class_reg;
            h2_raw_reg   <= h1_raw_reg;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // T: table read by the hash's low bits under the active table
    // ---------------------------------------------------------------------------------------------
    wire               hashed;
    wire [  IDX_W-1:0] tbl_index;
    wire [QUEUE_W-1:0] queue_next;

    // Classes 3 to 5 are hashed; the hash of the others is 0 (zero input) but their queue is 0 by
    // rule, not table entry 0
    assign hashed     = (h2_class_reg == `OMR_RAW_CLASS_IPV4) ||
        (h2_class_reg == `OMR_RAW_CLASS_IPV4_TCP) || (h2_class_reg == `OMR_RAW_CLASS_IPV4_UDP);
    assign tbl_index = hash[IDX_W-1:0];
    assign queue_next = hashed ? tbl_active[QUEUE_W*tbl_index+:QUEUE_W] : {QUEUE_W{1'b0}};

    reg               m_valid_reg;
    reg [  TAG_W-1:0] m_tag_reg;
    reg [CLASS_W-1:0] m_class_reg;
    reg               m_raw_reg;
    reg [QUEUE_W-1:0] m_queue_reg;
    reg [       31:0] m_hash_reg;

    always @(posedge clk) begin
        if (rst) begin
            m_valid_reg <= 1'b0;
        end else begin
            m_valid_reg <= hash_valid;
        end
    end

    always @(posedge clk) begin
        if (hash_valid) begin
            m_tag_reg   <= h2_tag_reg;
            m_class_reg <= h2_class_reg;
            m_raw_reg   <= h2_raw_reg;
            m_queue_reg <= queue_next;
            m_hash_reg  <= hash;
        end
    end

    assign m_steer_valid = m_valid_reg;
    assign m_steer_tag   = m_tag_reg;
    assign m_steer_class = m_class_reg;
    assign m_steer_raw   = m_raw_reg;
    assign m_steer_queue = m_queue_reg;
    assign m_steer_hash  = m_hash_reg;

endmodule

`default_nettype wire
