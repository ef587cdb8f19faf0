// omr_trace: trace buffer (Trace buffer document): DEPTH records of 128 bits in a ring in RAM,
// taken from seven observed source handshakes (omr_trace_src: filter, trigger match, input
// register), one written per cycle by fixed priority (source 0 first), with a trigger after a
// pre-trigger depth and a post-trigger depth, and the TRACE_* registers at offsets 0x000 to
// 0x04C of the register page 0x1000.
// Latency: source handshake to RAM write 1 cycle when no lower-numbered record waits; a passing
// event whose input register is still full is counted in TRACE_LOST. Never backpressures.
// Register access: wr_en performs a write (never held; wr_be byte mask on storage fields, command
// bits act on the whole word); rd_en at rd_addr gives rd_data one cycle later (registers
// registered in the request cycle, TRACE_RD_DATA words from the RAM's registered output).
`default_nettype none

module omr_trace #(
    parameter DEPTH = 4096
) (
    // Clock and reset
    input  wire         clk,
    input  wire         rst,
    // Register access (offset within the trace page)
    input  wire         wr_en,
    input  wire [ 11:0] wr_addr,
    input  wire [ 31:0] wr_data,
    input  wire [ 23:0] wr_be,
    input  wire         rd_en,
    input  wire [ 11:0] rd_addr,
    output wire [ 31:0] rd_data,
    // Observed source handshakes (source s at bit s, 24s, 8s, 24s and 32s)
    input  wire [  6:0] src_valid,
    input  wire [167:0] src_qpn,
    input  wire [ 55:0] src_opcode,
    input  wire [167:0] src_psn,
    input  wire [223:0] src_info
);

    localparam NSRC = 7;
    localparam IDX_W = $clog2(DEPTH);
    // Sources the opcode filter applies to (Trace buffer, Sources)
    localparam [NSRC-1:0] SRC_HAS_OPC = 7'b0011111;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((DEPTH < 16) || (DEPTH > 65536) || (DEPTH != (1 << IDX_W))) begin : g_bad_depth
            omr_param_error_trace_depth u_error ();
        end
    endgenerate

    // Register offsets (Registers, trace page)
    localparam [11:0] A_CTRL = 12'h000;
    localparam [11:0] A_STATUS = 12'h004;
    localparam [11:0] A_WR_PTR = 12'h008;
    localparam [11:0] A_TRIG_IDX = 12'h00C;
    localparam [11:0] A_COUNT = 12'h010;
    localparam [11:0] A_LOST = 12'h014;
    localparam [11:0] A_PRE = 12'h018;
    localparam [11:0] A_POST = 12'h01C;
    localparam [11:0] A_QPN_MATCH = 12'h020;
    localparam [11:0] A_QPN_MASK = 12'h024;
    localparam [11:0] A_OPC_FILTER = 12'h028;
    localparam [11:0] A_TRIG_CTRL = 12'h02C;
    localparam [11:0] A_TRIG_QPN_MATCH = 12'h030;
    localparam [11:0] A_TRIG_QPN_MASK = 12'h034;
    localparam [11:0] A_DEPTH = 12'h038;
    localparam [11:0] A_RD_IDX = 12'h03C;
    localparam [9:0] A_RD_DATA_WORD = 10'h010;  // TRACE_RD_DATA[0..3], 0x040 to 0x04C
    // TRACE_CTRL fields
    localparam CTRL_START = 0;
    localparam CTRL_STOP = 1;
    localparam CTRL_FORCE = 2;
    localparam CTRL_SRC_EN = 8;  // [14:8]
    // States
    localparam [1:0] S_IDLE = 2'd0;
    localparam [1:0] S_PRE = 2'd1;
    localparam [1:0] S_POST = 2'd2;
    localparam [1:0] S_DONE = 2'd3;
    localparam [31:0] COUNT_MAX = 32'hFFFF_FFFF;

    // ---------------------------------------------------------------------------------------------
    // Configuration registers (storage fields under the byte mask)
    // ---------------------------------------------------------------------------------------------
    reg  [NSRC-1:0] src_en_reg;
    reg  [    15:0] pre_reg;
    reg  [    15:0] post_reg;
    reg  [    23:0] qpn_match_reg;
    reg  [    23:0] qpn_mask_reg;
    reg  [    15:0] opc_filter_reg;  // [7:0] match, [15:8] mask
    // [6:0] source mask, [15:8] opcode match, [23:16] opcode mask; bit 7 reads 0
    reg  [    23:0] trig_ctrl_reg;
    reg  [    23:0] trig_qpn_match_reg;
    reg  [    23:0] trig_qpn_mask_reg;
    reg  [    15:0] rd_idx_reg;

    wire            we_ctrl = wr_en && (wr_addr == A_CTRL);
    wire            start_cmd = we_ctrl && wr_data[CTRL_START];
    wire            stop_cmd = we_ctrl && wr_data[CTRL_STOP] && !wr_data[CTRL_START];
    wire            force_cmd = we_ctrl && wr_data[CTRL_FORCE];

    // Byte-masked update of a storage field of bits [HI:LO]
    `define OMR_TRC_MERGE(old_value, HI, LO) \
        (((old_value) & ~wr_be[HI:LO]) | (wr_data[HI:LO] & wr_be[HI:LO]))

    always @(posedge clk) begin
        if (rst) begin
            src_en_reg         <= {NSRC{1'b0}};
            pre_reg            <= 16'd0;
            post_reg           <= 16'd0;
            qpn_match_reg      <= 24'd0;
            qpn_mask_reg       <= 24'd0;
            opc_filter_reg     <= 16'd0;
            trig_ctrl_reg      <= 24'd0;
            trig_qpn_match_reg <= 24'd0;
            trig_qpn_mask_reg  <= 24'd0;
            rd_idx_reg         <= 16'd0;
        end else if (wr_en) begin
            case (wr_addr)
                A_CTRL:
                src_en_reg <= `OMR_TRC_MERGE(src_en_reg, CTRL_SRC_EN + NSRC - 1, CTRL_SRC_EN);
                A_PRE: pre_reg <= `OMR_TRC_MERGE(pre_reg, 15, 0);
                A_POST: post_reg <= `OMR_TRC_MERGE(post_reg, 15, 0);
                A_QPN_MATCH: qpn_match_reg <= `OMR_TRC_MERGE(qpn_match_reg, 23, 0);
                A_QPN_MASK: qpn_mask_reg <= `OMR_TRC_MERGE(qpn_mask_reg, 23, 0);
                A_OPC_FILTER: opc_filter_reg <= `OMR_TRC_MERGE(opc_filter_reg, 15, 0);
                A_TRIG_CTRL: begin
                    trig_ctrl_reg[23:8] <= `OMR_TRC_MERGE(trig_ctrl_reg[23:8], 23, 8);
                    trig_ctrl_reg[6:0]  <= `OMR_TRC_MERGE(trig_ctrl_reg[6:0], 6, 0);
                end
                A_TRIG_QPN_MATCH: trig_qpn_match_reg <= `OMR_TRC_MERGE(trig_qpn_match_reg, 23, 0);
                A_TRIG_QPN_MASK: trig_qpn_mask_reg <= `OMR_TRC_MERGE(trig_qpn_mask_reg, 23, 0);
                A_RD_IDX: rd_idx_reg <= `OMR_TRC_MERGE(rd_idx_reg, 15, 0);
                default: ;
            endcase
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Sources
    // ---------------------------------------------------------------------------------------------
    reg  [         1:0] state_reg;
    reg  [        31:0] ts_reg;
    wire                cap = (state_reg == S_PRE) || (state_reg == S_POST);
    wire                flush;
    wire [    NSRC-1:0] rec_valid;
    wire [    NSRC-1:0] rec_trig;
    wire [    NSRC-1:0] rec_taken;
    wire [    NSRC-1:0] lost;
    wire [128*NSRC-1:0] rec_data;

    genvar s;
    generate
        for (s = 0; s < NSRC; s = s + 1) begin : g_src
            omr_trace_src #(
                .SRC_ID (s),
                .HAS_OPC(SRC_HAS_OPC[s])
            ) u_src (
                .clk               (clk),
                .rst               (rst),
                .cap               (cap),
                .flush             (flush),
                .timestamp         (ts_reg),
                .cfg_src_en        (src_en_reg[s]),
                .cfg_qpn_match     (qpn_match_reg),
                .cfg_qpn_mask      (qpn_mask_reg),
                .cfg_opc_match     (opc_filter_reg[7:0]),
                .cfg_opc_mask      (opc_filter_reg[15:8]),
                .cfg_trig_en       (trig_ctrl_reg[s]),
                .cfg_trig_qpn_match(trig_qpn_match_reg),
                .cfg_trig_qpn_mask (trig_qpn_mask_reg),
                .cfg_trig_opc_match(trig_ctrl_reg[15:8]),
                .cfg_trig_opc_mask (trig_ctrl_reg[23:16]),
                .ev_valid          (src_valid[s]),
                .ev_qpn            (src_qpn[24*s+:24]),
                .ev_opcode         (src_opcode[8*s+:8]),
                .ev_psn            (src_psn[24*s+:24]),
                .ev_info           (src_info[32*s+:32]),
                .rec_valid         (rec_valid[s]),
                .rec_data          (rec_data[128*s+:128]),
                .rec_trig          (rec_trig[s]),
                .rec_taken         (rec_taken[s]),
                .lost              (lost[s])
            );
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Write port: the valid input register of the lowest source number; none in a start or stop
    // cycle (those discard the input registers)
    // ---------------------------------------------------------------------------------------------
    wire    [NSRC-1:0] pick = rec_valid & ~(rec_valid -{{(NSRC - 1) {1'b0}}, 1'b1});
    wire               ram_wr_en = (rec_valid != {NSRC{1'b0}}) && !start_cmd && !stop_cmd;
    reg     [   127:0] ram_wr_data;
    integer            k;

    always @* begin
        ram_wr_data = 128'd0;
        for (k = 0; k < NSRC; k = k + 1) begin
            ram_wr_data = ram_wr_data | ({128{pick[k]}} & rec_data[128*k+:128]);
        end
    end

    assign rec_taken = ram_wr_en ? pick : {NSRC{1'b0}};

    // ---------------------------------------------------------------------------------------------
    // Capture state, write index, trigger
    // ---------------------------------------------------------------------------------------------
    reg [1:0] state_next;
    reg triggered_reg;
    reg triggered_next;
    reg wrapped_reg;
    reg wrapped_next;
    reg force_reg;
    reg force_next;
    reg [IDX_W-1:0] wr_ptr_reg;
    reg [IDX_W-1:0] wr_ptr_next;
    reg [IDX_W-1:0] trig_idx_reg;
    reg [IDX_W-1:0] trig_idx_next;
    reg [15:0] pre_left_reg;
    reg [15:0] pre_left_next;
    reg [15:0] post_left_reg;
    reg [15:0] post_left_next;
    wire pre_met = (pre_left_reg == 16'd0);
    wire wr_trig = ((pick & rec_trig) != {NSRC{1'b0}});
    wire is_trig = ram_wr_en && (state_reg == S_PRE) && (force_reg || (pre_met && wr_trig));
    wire post_end = ram_wr_en && (state_reg == S_POST) && (post_left_reg == 16'd1);
    wire trig_end = is_trig && (post_reg == 16'd0);

    assign flush = start_cmd || stop_cmd || post_end || trig_end;

    always @* begin
        state_next     = state_reg;
        triggered_next = triggered_reg;
        trig_idx_next  = trig_idx_reg;
        post_left_next = post_left_reg;
        if (start_cmd) begin
            state_next     = S_PRE;
            triggered_next = 1'b0;
        end else if (stop_cmd) begin
            state_next = S_IDLE;
        end else if (is_trig) begin
            state_next     = trig_end ? S_DONE : S_POST;
            triggered_next = 1'b1;
            trig_idx_next  = wr_ptr_reg;
            post_left_next = post_reg;
        end else if (ram_wr_en && (state_reg == S_POST)) begin
            state_next     = post_end ? S_DONE : S_POST;
            post_left_next = post_left_reg - 16'd1;
        end
    end

    always @* begin
        wr_ptr_next   = wr_ptr_reg;
        wrapped_next  = wrapped_reg;
        pre_left_next = pre_left_reg;
        if (start_cmd) begin
            wr_ptr_next   = {IDX_W{1'b0}};
            wrapped_next  = 1'b0;
            pre_left_next = pre_reg;
        end else if (ram_wr_en) begin
            wr_ptr_next  = wr_ptr_reg + {{(IDX_W - 1) {1'b0}}, 1'b1};
            wrapped_next = wrapped_reg || (wr_ptr_reg == {IDX_W{1'b1}});
            if (!pre_met) begin
                pre_left_next = pre_left_reg - 16'd1;
            end
        end
    end

    // A forced trigger waits for the next record written in PRE
    always @* begin
        force_next = force_reg || (force_cmd && (state_reg == S_PRE));
        if (start_cmd || (state_next != S_PRE)) begin
            force_next = 1'b0;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            state_reg     <= S_IDLE;
            triggered_reg <= 1'b0;
            wrapped_reg   <= 1'b0;
            force_reg     <= 1'b0;
            wr_ptr_reg    <= {IDX_W{1'b0}};
            trig_idx_reg  <= {IDX_W{1'b0}};
            pre_left_reg  <= 16'd0;
            post_left_reg <= 16'd0;
        end else begin
            state_reg     <= state_next;
            triggered_reg <= triggered_next;
            wrapped_reg   <= wrapped_next;
            force_reg     <= force_next;
            wr_ptr_reg    <= wr_ptr_next;
            trig_idx_reg  <= trig_idx_next;
            pre_left_reg  <= pre_left_next;
            post_left_reg <= post_left_next;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Timestamp, record count, lost count (saturating)
    // ---------------------------------------------------------------------------------------------
    reg [31:0] count_reg;
    reg [31:0] count_next;
    reg [31:0] lost_reg;
    reg [31:0] lost_next;
    reg [ 2:0] lost_num;
    reg [32:0] lost_sum;

    always @* begin
        lost_num = 3'd0;
        for (k = 0; k < NSRC; k = k + 1) begin
            lost_num = lost_num + {2'd0, lost[k]};
        end
    end

    always @* begin
        lost_sum   = {1'b0, lost_reg} + {30'd0, lost_num};
        lost_next  = lost_sum[32] ? COUNT_MAX : lost_sum[31:0];
        count_next = count_reg;
        if (ram_wr_en && (count_reg != COUNT_MAX)) begin
            count_next = count_reg + 32'd1;
        end
        if (start_cmd) begin
            lost_next  = 32'd0;
            count_next = 32'd0;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            ts_reg    <= 32'd0;
            count_reg <= 32'd0;
            lost_reg  <= 32'd0;
        end else begin
            ts_reg    <= start_cmd ? 32'd0 : ts_reg + 32'd1;
            count_reg <= count_next;
            lost_reg  <= lost_next;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Record RAM: written by the write port, read by TRACE_RD_DATA
    // ---------------------------------------------------------------------------------------------
    wire         rd_ram = rd_en && (rd_addr[11:4] == A_RD_DATA_WORD[9:2]);
    wire [127:0] ram_rd_data;

    omr_ram_1r1w #(
        .WIDTH(128),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (ram_wr_en),
        .wr_addr(wr_ptr_reg),
        .wr_data(ram_wr_data),
        .rd_en  (rd_ram),
        .rd_addr(rd_idx_reg[IDX_W-1:0]),
        .rd_data(ram_rd_data)
    );

    // ---------------------------------------------------------------------------------------------
    // Register reads: registered in the request cycle; RAM words selected one cycle later
    // ---------------------------------------------------------------------------------------------
    reg [31:0] rd_reg;
    reg [31:0] rd_mux;
    reg        rd_ram_reg;
    reg [ 1:0] rd_word_reg;
    localparam [31:0] DEPTH_VALUE = DEPTH;

    always @* begin
        case (rd_addr)
            A_CTRL:           rd_mux = {17'd0, src_en_reg, 8'd0};
            A_STATUS:         rd_mux = {28'd0, wrapped_reg, triggered_reg, state_reg};
            A_WR_PTR:         rd_mux = {{(32 - IDX_W) {1'b0}}, wr_ptr_reg};
            A_TRIG_IDX:       rd_mux = {{(32 - IDX_W) {1'b0}}, trig_idx_reg};
            A_COUNT:          rd_mux = count_reg;
            A_LOST:           rd_mux = lost_reg;
            A_PRE:            rd_mux = {16'd0, pre_reg};
            A_POST:           rd_mux = {16'd0, post_reg};
            A_QPN_MATCH:      rd_mux = {8'd0, qpn_match_reg};
            A_QPN_MASK:       rd_mux = {8'd0, qpn_mask_reg};
            A_OPC_FILTER:     rd_mux = {16'd0, opc_filter_reg};
            A_TRIG_CTRL:      rd_mux = {8'd0, trig_ctrl_reg};
            A_TRIG_QPN_MATCH: rd_mux = {8'd0, trig_qpn_match_reg};
            A_TRIG_QPN_MASK:  rd_mux = {8'd0, trig_qpn_mask_reg};
            A_DEPTH:          rd_mux = DEPTH_VALUE;
            A_RD_IDX:         rd_mux = {16'd0, rd_idx_reg};
            default:          rd_mux = 32'd0;
        endcase
    end

    always @(posedge clk) begin
        if (rd_en) begin
            rd_reg      <= rd_mux;
            rd_word_reg <= rd_addr[3:2];
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            rd_ram_reg <= 1'b0;
        end else if (rd_en) begin
            rd_ram_reg <= rd_ram;
        end
    end

    assign rd_data = rd_ram_reg ? ram_rd_data[32*rd_word_reg+:32] : rd_reg;

    `undef OMR_TRC_MERGE

endmodule

`default_nettype wire
