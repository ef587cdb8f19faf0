// omr_ram_2c: one-read-port, one-write-port synchronous RAM technology wrapper with a clock per
// port, DEPTH words of WIDTH bits (omr_ram_1r1w is this cell with both ports on one clock).
// Write: wr_en writes wr_data to word wr_addr at the wr_clk edge.
// Read: rd_en reads word rd_addr at the rd_clk edge; rd_data is registered in rd_clk, carries the
// word the cycle after rd_en and holds its value in every other cycle. Contents are not reset.
// Hazard: with one clock, a read and a write of the same word in one cycle return the OLD word.
// With two clocks the caller never reads a word in the window where it is being written from the
// other clock (a FIFO reads an entry only after its write pointer has crossed a synchronizer).
// Implementation: a behavioural array by default. With OMR_ASAP7_MACROS defined and WIDTH*DEPTH
// above MACRO_MIN_BITS, the array is tiled from the ASAP7 fakeregfile macro (read and write ports
// with their own clock pins, rclk and wclk, and the same old-word behaviour), choosing the macro
// of smallest total area with its placement halo: ROWS macros deep, COLS macros wide. Each port
// enables only its addressed row; a registered row select (rd_clk) picks the read row's output.
`default_nettype none

module omr_ram_2c #(
    parameter WIDTH          = 32,
    parameter DEPTH          = 256,
    parameter MACRO_MIN_BITS = 0     // arrays of more bits go on macros (0: every array)
) (
    // Write port (wr_clk)
    input  wire                     wr_clk,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    // Read port (rd_clk)
    input  wire                     rd_clk,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

    localparam ADDR_W = $clog2(DEPTH);

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (WIDTH < 1) begin : g_bad_width
            omr_param_error_ram_2c_width u_error ();
        end
        if (DEPTH < 2) begin : g_bad_depth
            omr_param_error_ram_2c_depth u_error ();
        end
        if (MACRO_MIN_BITS < 0) begin : g_bad_macro_min
            omr_param_error_ram_2c_macro_min_bits u_error ();
        end
    endgenerate

`ifdef OMR_ASAP7_MACROS
    localparam USE_MACROS = (WIDTH * DEPTH > MACRO_MIN_BITS);
`else
    localparam USE_MACROS = 0;
`endif

    // ---------------------------------------------------------------------------------------------
    // ASAP7 one-read-one-write macro table: words, bits, and area in square micrometres including
    // the 2 um placement halo on each side (from the LEF SIZE of each macro).
    // ---------------------------------------------------------------------------------------------
    localparam NUM_MACROS = 3;

    function integer macro_depth;
        input integer sel;
        begin
            case (sel)
                0:       macro_depth = 32;
                1:       macro_depth = 64;
                default: macro_depth = 128;
            endcase
        end
    endfunction

    function integer macro_width;
        input integer sel;
        begin
            case (sel)
                0:       macro_width = 46;
                default: macro_width = 64;
            endcase
        end
    endfunction

    function integer macro_area;
        input integer sel;
        begin
            case (sel)
                0:       macro_area = 210;
                1:       macro_area = 396;
                default: macro_area = 465;
            endcase
        end
    endfunction

    // Index of the macro giving the smallest tiled area; the first one wins a tie
    function integer best_macro;
        input integer width;
        input integer depth;
        integer sel;
        integer cost;
        integer best_cost;
        begin
            best_macro = 0;
            best_cost  = 0;
            for (sel = 0; sel < NUM_MACROS; sel = sel + 1) begin
                cost = ((width + macro_width(sel) - 1) / macro_width(sel)) *
                    ((depth + macro_depth(sel) - 1) / macro_depth(sel)) * macro_area(sel);
                if (sel == 0 || cost < best_cost) begin
                    best_macro = sel;
                    best_cost  = cost;
                end
            end
        end
    endfunction

    generate
        if (USE_MACROS == 0) begin : g_array
            // -------------------------------------------------------------------------------------
            // Behavioural array
            // -------------------------------------------------------------------------------------
            reg [WIDTH-1:0] mem_reg     [0:DEPTH-1];
            reg [WIDTH-1:0] rd_data_reg;

            always @(posedge wr_clk) begin
                if (wr_en) begin
                    mem_reg[wr_addr] <= wr_data;
                end
            end

            always @(posedge rd_clk) begin
                if (rd_en) begin
                    rd_data_reg <= mem_reg[rd_addr];
                end
            end

            assign rd_data = rd_data_reg;
        end else begin : g_macros
            // -------------------------------------------------------------------------------------
            // Tiled ASAP7 macros
            // -------------------------------------------------------------------------------------
            localparam SEL = best_macro(WIDTH, DEPTH);
            localparam MACRO_DEPTH = macro_depth(SEL);
            localparam MACRO_WIDTH = macro_width(SEL);
            localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
            localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
            localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
            localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
            localparam PAD_W = COLS * MACRO_WIDTH - WIDTH;

            wire [     COLS*MACRO_WIDTH-1:0] wr_data_pad;
            wire [         MACRO_ADDR_W-1:0] macro_wr_addr;
            wire [         MACRO_ADDR_W-1:0] macro_rd_addr;
            wire [                 ROWS-1:0] wr_row_en;
            wire [                 ROWS-1:0] rd_row_en;
            wire [ROWS*COLS*MACRO_WIDTH-1:0] rd_data_all;

            if (PAD_W > 0) begin : g_pad
                assign wr_data_pad = {{PAD_W{1'b0}}, wr_data};
            end else begin : g_no_pad
                assign wr_data_pad = wr_data;
            end

            if (ROWS > 1) begin : g_rows
                wire [ROW_W-1:0] wr_row = wr_addr[ADDR_W-1:MACRO_ADDR_W];
                wire [ROW_W-1:0] rd_row = rd_addr[ADDR_W-1:MACRO_ADDR_W];
                reg  [ROW_W-1:0] rd_row_reg;

                assign macro_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
                assign macro_rd_addr = rd_addr[MACRO_ADDR_W-1:0];

                // The row of the last read is kept, so rd_data holds until the next read
                always @(posedge rd_clk) begin
                    if (rd_en) begin
                        rd_row_reg <= rd_row;
                    end
                end

                assign rd_data = rd_data_all[rd_row_reg*COLS*MACRO_WIDTH+:WIDTH];

                genvar r_sel;
                for (r_sel = 0; r_sel < ROWS; r_sel = r_sel + 1) begin : g_row_en
                    assign wr_row_en[r_sel] = wr_en && (wr_row == r_sel);
                    assign rd_row_en[r_sel] = rd_en && (rd_row == r_sel);
                end
            end else begin : g_one_row
                if (MACRO_ADDR_W > ADDR_W) begin : g_addr_pad
                    assign macro_wr_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
                    assign macro_rd_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
                end else begin : g_addr
                    assign macro_wr_addr = wr_addr;
                    assign macro_rd_addr = rd_addr;
                end

                assign rd_data   = rd_data_all[WIDTH-1:0];
                assign wr_row_en = wr_en;
                assign rd_row_en = rd_en;

                if (PAD_W > 0) begin : g_pad_out
                    // Output bits of the padding columns carry no data
                    wire unused_pad_bits = ^rd_data_all[COLS*MACRO_WIDTH-1:WIDTH];
                end
            end

            genvar r;
            genvar c;
            for (r = 0; r < ROWS; r = r + 1) begin : g_row
                for (c = 0; c < COLS; c = c + 1) begin : g_col
                    wire [MACRO_WIDTH-1:0] wd = wr_data_pad[c*MACRO_WIDTH+:MACRO_WIDTH];
                    wire [MACRO_WIDTH-1:0] rd;

                    assign rd_data_all[(r*COLS+c)*MACRO_WIDTH+:MACRO_WIDTH] = rd;

                    case (SEL)
                        0: begin : g_m
                            fakeregfile_32x46 u_macro (
                                .wclk     (wr_clk),
                                .wen_in   (wr_row_en[r]),
                                .waddr_in (macro_wr_addr),
                                .wdata_in (wd),
                                .wmask_in ({MACRO_WIDTH{1'b1}}),
                                .rclk     (rd_clk),
                                .ren_in   (rd_row_en[r]),
                                .raddr_in (macro_rd_addr),
                                .rdata_out(rd)
                            );
                        end
                        1: begin : g_m
                            fakeregfile_64x64 u_macro (
                                .wclk     (wr_clk),
                                .wen_in   (wr_row_en[r]),
                                .waddr_in (macro_wr_addr),
                                .wdata_in (wd),
                                .wmask_in ({MACRO_WIDTH{1'b1}}),
                                .rclk     (rd_clk),
                                .ren_in   (rd_row_en[r]),
                                .raddr_in (macro_rd_addr),
                                .rdata_out(rd)
                            );
                        end
                        default:
                        begin : g_m
                            fakeregfile_128x64 u_macro (
                                .wclk     (wr_clk),
                                .wen_in   (wr_row_en[r]),
                                .waddr_in (macro_wr_addr),
                                .wdata_in (wd),
                                .wmask_in ({MACRO_WIDTH{1'b1}}),
                                .rclk     (rd_clk),
                                .ren_in   (rd_row_en[r]),
                                .raddr_in (macro_rd_addr),
                                .rdata_out(rd)
                            );
                        end
                    endcase
                end
            end
        end
    endgenerate

endmodule

`default_nettype wire
