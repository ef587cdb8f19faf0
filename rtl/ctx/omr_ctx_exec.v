// omr_ctx_exec: execute stage of the context cache: the data array (CTX_ENTRIES lines of 128
// bytes in omr_ram_1r1w) and its read-modify-write. Operations come in order from the hit FIFO:
//   request  read: read the line, write it into the request's reorder-buffer slot and report
//            the slot to the response stage; write: merge the masked 64-bit words into the line
//            and write it back (posted, no response);
//   victim   read the line being evicted into its write-back buffer entry;
//   fill     write the line from DRAM (or the error state) into its way.
// Pipeline: X1 = hit register (data RAM read issued; the hit FIFO is one register stage, as X1
// takes every operation the cycle after its push), X2 = RAM data, forwarding and
// merge, X3 = RAM write, reorder-buffer write, completion and write-back outputs, X4 = record of
// the X3 line for forwarding. An X2 operation takes the line from X3 if X3 holds the same line
// (its write is not in the RAM yet), else from X4 (written while this read was issued: the RAM
// returns the old word), else from the RAM. One operation per cycle, never stalls: its outputs
// (reorder buffer, completion FIFOs, write-back buffer) have room reserved upstream.
// Latency: hit FIFO push to completion output four cycles.
`default_nettype none

`include "omr_defs.vh"

module omr_ctx_exec #(
    parameter NUM_CLIENTS     = 5,
    parameter CTX_ENTRIES     = 512,
    parameter CTX_ROB_ENTRIES = 256,
    parameter WB_ENTRIES      = 4,
    parameter HIT_DEPTH       = 2
) (
    // Clock and reset
    input  wire                               clk,
    input  wire                               rst,
    // Hit FIFO push (from the lookup decision)
    input  wire                               s_hit_valid,
    output wire                               s_hit_ready,
    input  wire                               s_hit_req,
    input  wire                               s_hit_victim,
    input  wire                               s_hit_fill,
    input  wire [    $clog2(CTX_ENTRIES)-1:0] s_hit_line,
    input  wire [    $clog2(NUM_CLIENTS)-1:0] s_hit_client,
    input  wire [         `OMR_CTX_TAG_W-1:0] s_hit_tag,
    input  wire                               s_hit_write,
    input  wire [          `OMR_CTX_OP_W-1:0] s_hit_wr_op,
    input  wire [         `OMR_CTX_WORDS-1:0] s_hit_wmask,
    input  wire [$clog2(CTX_ROB_ENTRIES)-1:0] s_hit_slot,
    input  wire [     $clog2(WB_ENTRIES)-1:0] s_hit_wb_idx,
    // Write data of accepted writes, one entry each (written at acceptance, read at X1)
    input  wire                               s_wd_valid,
    input  wire [$clog2(CTX_ROB_ENTRIES)-1:0] s_wd_entry,
    input  wire [             `OMR_CTX_W-1:0] s_wd_data,
    // The line of the fill at X2: the fill unit holds it until the fill's operation leaves X2
    input  wire [             `OMR_CTX_W-1:0] s_fill_line,
    // A request left the hit FIFO (line count, write credit)
    output wire                               hc_dec_valid,
    output wire [    $clog2(CTX_ENTRIES)-1:0] hc_dec_line,
    output wire                               wr_credit_ret,
    output wire [$clog2(CTX_ROB_ENTRIES)-1:0] wr_entry_free,
    // Read completion: reorder-buffer write and the slot for the client's response queue
    output wire                               cmp_valid,
    output wire [    $clog2(NUM_CLIENTS)-1:0] cmp_client,
    output wire [$clog2(CTX_ROB_ENTRIES)-1:0] cmp_slot,
    output wire [         `OMR_CTX_TAG_W-1:0] cmp_tag,
    output wire [             `OMR_CTX_W-1:0] cmp_data,
    // Victim line to the write-back buffer
    output wire                               wbd_valid,
    output wire [     $clog2(WB_ENTRIES)-1:0] wbd_idx,
    output wire [             `OMR_CTX_W-1:0] wbd_data
);

    localparam CL_W = $clog2(NUM_CLIENTS);
    localparam LINE_W = `OMR_CTX_W;
    localparam WORDS = `OMR_CTX_WORDS;
    localparam WORD_W = LINE_W / WORDS;
    // Field write: the low half of a word under the bit mask in the argument's high half
    localparam FIELD_W = WORD_W / 2;
    localparam [WORDS-1:0] OP_WORDS = `OMR_CTX_OP_WORDS;
    localparam TAGC_W = `OMR_CTX_TAG_W;
    localparam LIDX_W = $clog2(CTX_ENTRIES);
    localparam SLOT_W = $clog2(CTX_ROB_ENTRIES);
    localparam WB_W = $clog2(WB_ENTRIES);
    // Hit FIFO word: {wb_idx, slot, wmask, wr_op, write, tag, client, line, fill, victim, req};
    // a write's slot field is its write-data entry
    localparam H_REQ = 0;
    localparam H_VICTIM = 1;
    localparam H_FILL = 2;
    localparam H_LINE = 3;
    localparam H_CLIENT = H_LINE + LIDX_W;
    localparam H_TAG = H_CLIENT + CL_W;
    localparam H_WRITE = H_TAG + TAGC_W;
    localparam H_WR_OP = H_WRITE + 1;
    localparam H_WMASK = H_WR_OP + `OMR_CTX_OP_W;
    localparam H_SLOT = H_WMASK + WORDS;
    localparam H_WB = H_SLOT + SLOT_W;
    localparam HOP_W = H_WB + WB_W;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (CTX_ENTRIES < 4) begin : g_bad_entries
            omr_param_error_ctx_exec_entries u_error ();
        end
        if (HIT_DEPTH < 2) begin : g_bad_hit_depth
            omr_param_error_ctx_exec_hit_depth u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Hit register (X1): the lookup's hit output is taken the next cycle, every cycle, so one
    // register stage holds it (a FIFO would never hold a second entry)
    // ---------------------------------------------------------------------------------------------
    wire [HOP_W-1:0] hit_s_data;
    reg              x1_valid_reg;
    reg  [HOP_W-1:0] x1_data_reg;
    wire             x1_valid = x1_valid_reg;
    wire [HOP_W-1:0] x1_data = x1_data_reg;

    assign hit_s_data = {
        s_hit_wb_idx,
        s_hit_slot,
        s_hit_wmask,
        s_hit_wr_op,
        s_hit_write,
        s_hit_tag,
        s_hit_client,
        s_hit_line,
        s_hit_fill,
        s_hit_victim,
        s_hit_req
    };

    always @(posedge clk) begin
        if (rst) begin
            x1_valid_reg <= 1'b0;
        end else begin
            x1_valid_reg <= s_hit_valid;
        end
    end

    always @(posedge clk) begin
        if (s_hit_valid) begin
            x1_data_reg <= hit_s_data;
        end
    end

    assign s_hit_ready = 1'b1;

    wire              x1_req = x1_valid && x1_data[H_REQ];
    wire [LIDX_W-1:0] x1_line = x1_data[H_LINE+:LIDX_W];

    assign hc_dec_valid  = x1_req;
    assign hc_dec_line   = x1_line;
    assign wr_credit_ret = x1_req && x1_data[H_WRITE];
    assign wr_entry_free = x1_data[H_SLOT+:SLOT_W];

    // Write-data RAM: one line per write in flight, at the entry its acceptance took; read at X1
    // (the entry is freed in the same cycle: its next write is at least two cycles later)
    wire [LINE_W-1:0] wd_rd_data;

    omr_ram_1r1w #(
        .WIDTH(LINE_W),
        .DEPTH(CTX_ROB_ENTRIES)
    ) u_wd_ram (
        .clk    (clk),
        .wr_en  (s_wd_valid),
        .wr_addr(s_wd_entry),
        .wr_data(s_wd_data),
        .rd_en  (wr_credit_ret),
        .rd_addr(wr_entry_free),
        .rd_data(wd_rd_data)
    );

    // ---------------------------------------------------------------------------------------------
    // X2: RAM data, forwarding, merge
    // ---------------------------------------------------------------------------------------------
    reg                  x2_valid_reg;
    reg     [ HOP_W-1:0] x2_data_reg;
    reg                  x3_valid_reg;
    reg     [LIDX_W-1:0] x3_line_reg;
    reg     [LINE_W-1:0] x3_line_data_reg;
    reg                  x4_valid_reg;
    reg     [LIDX_W-1:0] x4_line_reg;
    reg     [LINE_W-1:0] x4_line_data_reg;
    wire    [LINE_W-1:0] ram_rd_data;
    reg     [LINE_W-1:0] x2_base;
    reg     [LINE_W-1:0] x2_result;
    integer              k;

    always @(posedge clk) begin
        if (rst) begin
            x2_valid_reg <= 1'b0;
        end else begin
            x2_valid_reg <= x1_valid;
        end
    end

    always @(posedge clk) begin
        if (x1_valid) begin
            x2_data_reg <= x1_data;
        end
    end

    wire                     x2_req = x2_data_reg[H_REQ];
    wire                     x2_victim = x2_data_reg[H_VICTIM];
    wire                     x2_fill = x2_data_reg[H_FILL];
    wire [       LIDX_W-1:0] x2_line = x2_data_reg[H_LINE+:LIDX_W];
    wire                     x2_write = x2_data_reg[H_WRITE];
    wire [`OMR_CTX_OP_W-1:0] x2_wr_op = x2_data_reg[H_WR_OP+:`OMR_CTX_OP_W];
    wire [        WORDS-1:0] x2_wmask = x2_data_reg[H_WMASK+:WORDS];
    wire [       LINE_W-1:0] x2_wdata = x2_fill ? s_fill_line : wd_rd_data;

    // The youngest older copy of the line wins.
    always @* begin
        if (x3_valid_reg && (x3_line_reg == x2_line)) begin
            x2_base = x3_line_data_reg;
        end else if (x4_valid_reg && (x4_line_reg == x2_line)) begin
            x2_base = x4_line_data_reg;
        end else begin
            x2_base = ram_rd_data;
        end
    end

    // A write modifies each 64-bit word in its mask by its operation, on the youngest copy of the
    // line: this is where the per-QP order makes set and clear atomic (no read-modify-write by the
    // client, so two clients' updates of one word never overwrite each other). Only the words of
    // OMR_CTX_OP_WORDS have the operation select; the others are replaced whatever the operation
    // (clients ask for operations on those words only: checked by the bound checker). A fill
    // replaces the line.
    function automatic [WORD_W-1:0] word_op;
        input [`OMR_CTX_OP_W-1:0] op;
        input [WORD_W-1:0] old_word;
        input [WORD_W-1:0] arg;
        begin
            case (op)
                `OMR_CTX_OP_SET: word_op = old_word | arg;
                `OMR_CTX_OP_CLEAR: word_op = old_word & ~arg;
                `OMR_CTX_OP_FIELD: begin
                    word_op = {
                        old_word[WORD_W-1:FIELD_W],
                        (old_word[FIELD_W-1:0] & ~arg[WORD_W-1:FIELD_W]) |
                            (arg[FIELD_W-1:0] & arg[WORD_W-1:FIELD_W])
                    };
                end
                default: word_op = arg;
            endcase
        end
    endfunction

    always @* begin
        x2_result = x2_base;
        if (x2_fill) begin
            x2_result = x2_wdata;
        end else if (x2_req && x2_write) begin
            for (k = 0; k < WORDS; k = k + 1) begin
                if (x2_wmask[k] && OP_WORDS[k]) begin
                    x2_result[k*WORD_W+:WORD_W] =
                        word_op(x2_wr_op, x2_base[k*WORD_W+:WORD_W], x2_wdata[k*WORD_W+:WORD_W]);
                end else if (x2_wmask[k]) begin
                    x2_result[k*WORD_W+:WORD_W] = x2_wdata[k*WORD_W+:WORD_W];
                end
            end
        end
    end

    // ---------------------------------------------------------------------------------------------
    // X3: write the line, deliver the read and the victim; X4: forwarding record
    // ---------------------------------------------------------------------------------------------
    reg              x3_req_reg;
    reg              x3_victim_reg;
    reg              x3_fill_reg;
    reg              x3_write_reg;
    reg [  CL_W-1:0] x3_client_reg;
    reg [TAGC_W-1:0] x3_tag_reg;
    reg [SLOT_W-1:0] x3_slot_reg;
    reg [  WB_W-1:0] x3_wb_reg;

    always @(posedge clk) begin
        if (rst) begin
            x3_valid_reg <= 1'b0;
            x4_valid_reg <= 1'b0;
        end else begin
            x3_valid_reg <= x2_valid_reg;
            x4_valid_reg <= x3_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (x2_valid_reg) begin
            x3_req_reg       <= x2_req;
            x3_victim_reg    <= x2_victim;
            x3_fill_reg      <= x2_fill;
            x3_write_reg     <= x2_write;
            x3_client_reg    <= x2_data_reg[H_CLIENT+:CL_W];
            x3_tag_reg       <= x2_data_reg[H_TAG+:TAGC_W];
            x3_slot_reg      <= x2_data_reg[H_SLOT+:SLOT_W];
            x3_wb_reg        <= x2_data_reg[H_WB+:WB_W];
            x3_line_reg      <= x2_line;
            x3_line_data_reg <= x2_result;
        end
    end

    always @(posedge clk) begin
        if (x3_valid_reg) begin
            x4_line_reg      <= x3_line_reg;
            x4_line_data_reg <= x3_line_data_reg;
        end
    end

    omr_ram_1r1w #(
        .WIDTH(LINE_W),
        .DEPTH(CTX_ENTRIES)
    ) u_data_ram (
        .clk    (clk),
        .wr_en  (x3_valid_reg && (x3_fill_reg || (x3_req_reg && x3_write_reg))),
        .wr_addr(x3_line_reg),
        .wr_data(x3_line_data_reg),
        .rd_en  (x1_valid),
        .rd_addr(x1_line),
        .rd_data(ram_rd_data)
    );

    assign cmp_valid  = x3_valid_reg && x3_req_reg && !x3_write_reg;
    assign cmp_client = x3_client_reg;
    assign cmp_slot   = x3_slot_reg;
    assign cmp_tag    = x3_tag_reg;
    assign cmp_data   = x3_line_data_reg;

    assign wbd_valid  = x3_valid_reg && x3_victim_reg;
    assign wbd_idx    = x3_wb_reg;
    assign wbd_data   = x3_line_data_reg;

endmodule

`default_nettype wire
