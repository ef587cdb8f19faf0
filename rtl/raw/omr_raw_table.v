// omr_raw_table: secret key and indirection table of the raw-queue RX steering, with their
// register-side write and read ports and the commit that makes them active.
// Writes change the staging copy only. A commit accepted in cycle t loads the active key from
// staging at the end of cycle t + 2 and the active table at the end of cycle t + 4, the cycles in
// which a record presented to omr_raw_steer in cycle t + 1 meets the key (stage P2) and the
// table (stage T): every record is steered with one key and the table committed with it.
// s_wr_ready is low in cycles t + 1 to t + 4 (and in reset), so staging cannot change between
// the two loads. Reads return the staging copy one cycle after s_rd_valid (held until the next
// read); a read and a write of one word in the same cycle return the old word.
// Reset: keys 0, table entry e = e mod RAW_QUEUES (staging and active).
`default_nettype none

`include "omr_raw_defs.vh"

module omr_raw_table #(
    parameter integer RAW_QUEUES  = 64,  // raw queues (power of two, 2 to 256)
    parameter integer RSS_ENTRIES = 128  // indirection table entries (power of two, 4 to 128)
) (
    // Clock and reset
    input  wire                                      clk,
    input  wire                                      rst,
    // Register-side write port
    input  wire                                      s_wr_valid,
    output wire                                      s_wr_ready,
    input  wire [               `OMR_RAW_ADDR_W-1:0] s_wr_addr,
    input  wire [                              31:0] s_wr_data,
    // Register-side read port
    input  wire                                      s_rd_valid,
    input  wire [               `OMR_RAW_ADDR_W-1:0] s_rd_addr,
    output wire                                      m_rd_valid,
    output wire [                              31:0] m_rd_data,
    // Active key (to the hash stage) and table (to the lookup stage)
    output wire [                `OMR_RAW_KEY_W-1:0] key_active,
    output wire [RSS_ENTRIES*$clog2(RAW_QUEUES)-1:0] tbl_active
);

    localparam integer QUEUE_W = $clog2(RAW_QUEUES);
    localparam integer KEY_W = `OMR_RAW_KEY_W;
    localparam integer KEY_WORDS = `OMR_RAW_KEY_WORDS;
    localparam integer PER_WORD = `OMR_RAW_TBL_PER_WORD;
    localparam integer LANE_W = `OMR_RAW_TBL_LANE_W;
    localparam integer TBL_WORDS = RSS_ENTRIES / PER_WORD;
    localparam integer TBL_W = RSS_ENTRIES * QUEUE_W;
    localparam integer ADDR_W = `OMR_RAW_ADDR_W;
    // Commit pipeline: bit k set in cycle t + 1 + k after a commit accepted in cycle t
    localparam integer COMMIT_BUSY = 4;
    localparam integer KEY_LOAD_BIT = 1;
    localparam integer TBL_LOAD_BIT = 3;
    // Address bounds at the address width
    localparam [ADDR_W-1:0] KEY_WORDS_A = KEY_WORDS[ADDR_W-1:0];
    localparam [ADDR_W-1:0] TBL_WORDS_A = TBL_WORDS[ADDR_W-1:0];

    // Parameter checks
    generate
        if (RAW_QUEUES < 2 || RAW_QUEUES > 256 || (RAW_QUEUES & (RAW_QUEUES - 1)) != 0)
        begin : g_bad_raw_queues
            omr_param_error_raw_steer_raw_queues u_error ();
        end
        if (RSS_ENTRIES < 4 || RSS_ENTRIES > 128 || (RSS_ENTRIES & (RSS_ENTRIES - 1)) != 0)
        begin : g_bad_rss_entries
            omr_param_error_raw_steer_rss_entries u_error ();
        end
    endgenerate

    genvar ge;
    genvar gw;

    // ---------------------------------------------------------------------------------------------
    // Write decode
    // ---------------------------------------------------------------------------------------------
    reg  [COMMIT_BUSY-1:0] commit_pipe_reg;
    wire                   wr_fire;
    wire                   commit;
    wire                   wr_key;
    wire                   wr_tbl;
    wire [     ADDR_W-1:0] tbl_word_addr;

    assign s_wr_ready = !rst && (commit_pipe_reg == {COMMIT_BUSY{1'b0}});
    assign wr_fire = s_wr_valid && s_wr_ready;
    assign commit = wr_fire && (s_wr_addr == `OMR_RAW_ADDR_COMMIT);
    assign wr_key = wr_fire && (s_wr_addr < KEY_WORDS_A);
    assign tbl_word_addr = s_wr_addr - `OMR_RAW_ADDR_TBL;
    assign wr_tbl = wr_fire && (s_wr_addr >= `OMR_RAW_ADDR_TBL) && (tbl_word_addr < TBL_WORDS_A);

    always @(posedge clk) begin
        if (rst) begin
            commit_pipe_reg <= {COMMIT_BUSY{1'b0}};
        end else begin
            commit_pipe_reg <= {commit_pipe_reg[COMMIT_BUSY-2:0], commit};
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Staging and active key: word w holds key bytes 4w to 4w + 3 (byte 0 = key bits 319:312)
    // ---------------------------------------------------------------------------------------------
    reg [KEY_W-1:0] key_stage_reg;
    reg [KEY_W-1:0] key_active_reg;

    generate
        for (gw = 0; gw < KEY_WORDS; gw = gw + 1) begin : g_key_word
            localparam [ADDR_W-1:0] KEY_WORD_A = gw;

            always @(posedge clk) begin
                if (rst) begin
                    key_stage_reg[KEY_W-1-32*gw-:32] <= 32'd0;
                end else if (wr_key && (s_wr_addr == KEY_WORD_A)) begin
                    key_stage_reg[KEY_W-1-32*gw-:32] <= s_wr_data;
                end
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (rst) begin
            key_active_reg <= {KEY_W{1'b0}};
        end else if (commit_pipe_reg[KEY_LOAD_BIT]) begin
            key_active_reg <= key_stage_reg;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Staging and active table: entry e in bits [QUEUE_W*e +: QUEUE_W]
    // ---------------------------------------------------------------------------------------------
    reg [TBL_W-1:0] tbl_stage_reg;
    reg [TBL_W-1:0] tbl_active_reg;

    generate
        for (ge = 0; ge < RSS_ENTRIES; ge = ge + 1) begin : g_entry
            localparam integer ENTRY_RESET_I = ge % RAW_QUEUES;
            localparam [QUEUE_W-1:0] ENTRY_RESET = ENTRY_RESET_I[QUEUE_W-1:0];
            localparam integer WORD_I = ge / PER_WORD;
            localparam [ADDR_W-1:0] WORD = WORD_I[ADDR_W-1:0];
            localparam integer LANE = ge % PER_WORD;

            always @(posedge clk) begin
                if (rst) begin
                    tbl_stage_reg[QUEUE_W*ge+:QUEUE_W] <= ENTRY_RESET;
                end else if (wr_tbl && (tbl_word_addr == WORD)) begin
                    tbl_stage_reg[QUEUE_W*ge+:QUEUE_W] <= s_wr_data[LANE_W*LANE+:QUEUE_W];
                end
            end

            always @(posedge clk) begin
                if (rst) begin
                    tbl_active_reg[QUEUE_W*ge+:QUEUE_W] <= ENTRY_RESET;
                end else if (commit_pipe_reg[TBL_LOAD_BIT]) begin
                    tbl_active_reg[QUEUE_W*ge+:QUEUE_W] <= tbl_stage_reg[QUEUE_W*ge+:QUEUE_W];
                end
            end
        end
    endgenerate

    assign key_active = key_active_reg;
    assign tbl_active = tbl_active_reg;

    // ---------------------------------------------------------------------------------------------
    // Read port: staging words, the commit status, zero elsewhere
    // ---------------------------------------------------------------------------------------------
    wire [32*KEY_WORDS-1:0] key_words;
    wire [32*TBL_WORDS-1:0] tbl_words;

    generate
        for (gw = 0; gw < KEY_WORDS; gw = gw + 1) begin : g_key_rd
            assign key_words[32*gw+:32] = key_stage_reg[KEY_W-1-32*gw-:32];
        end
        for (gw = 0; gw < TBL_WORDS; gw = gw + 1) begin : g_tbl_rd
            for (ge = 0; ge < PER_WORD; ge = ge + 1) begin : g_lane
                assign tbl_words[32*gw+LANE_W*ge+:QUEUE_W] =
                    tbl_stage_reg[QUEUE_W*(PER_WORD*gw+ge)+:QUEUE_W];
                if (QUEUE_W < LANE_W) begin : g_pad
                    assign tbl_words[32*gw+LANE_W*ge+QUEUE_W+:LANE_W-QUEUE_W] = 0;
                end
            end
        end
    endgenerate

    wire [ADDR_W-1:0] rd_tbl_addr;
    reg  [      31:0] rd_data_next;

    assign rd_tbl_addr = s_rd_addr - `OMR_RAW_ADDR_TBL;

    always @(*) begin
        if (s_rd_addr < KEY_WORDS_A) begin
            rd_data_next = key_words[32*s_rd_addr[3:0]+:32];
        end else if (s_rd_addr == `OMR_RAW_ADDR_COMMIT) begin
            rd_data_next = {31'd0, !s_wr_ready};
        end else if ((s_rd_addr >= `OMR_RAW_ADDR_TBL) && (rd_tbl_addr < TBL_WORDS_A)) begin
            rd_data_next = tbl_words[32*rd_tbl_addr[4:0]+:32];
        end else begin
            rd_data_next = 32'd0;
        end
    end

    reg        m_rd_valid_reg;
    reg [31:0] m_rd_data_reg;

    always @(posedge clk) begin
        if (rst) begin
            m_rd_valid_reg <= 1'b0;
        end else begin
            m_rd_valid_reg <= s_rd_valid;
        end
    end

    always @(posedge clk) begin
        if (s_rd_valid) begin
            m_rd_data_reg <= rd_data_next;
        end
    end

    assign m_rd_valid = m_rd_valid_reg;
    assign m_rd_data  = m_rd_data_reg;

endmodule

`default_nettype wire
