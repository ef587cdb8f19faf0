// omr_fifo_async: dual-clock FIFO, 2**LOG_DEPTH entries of WIDTH bits (plus the output register).
// Handshakes: valid/ready on s_ (s_clk) and m_ (m_clk), one transfer per cycle on each side.
// s_ready, m_valid and m_data are registers; m_ is first word fall through.
// Pointers: binary and Gray registers on each side; the Gray pointer crosses through omr_sync_bit
// (PTR_SYNC_STAGES flops). Latency s_ push to m_valid: about PTR_SYNC_STAGES + 2 m_clk cycles.
// Storage: RAM_STORAGE 0: flops written on s_clk, read by m_clk through the read-pointer mux into
// the output register; 1: a two-clock RAM (omr_ram_2c, on macros), whose read register is the
// output register. An entry is read only after its write is seen through the synchronized Gray
// pointer, and written again only after its read is seen back.
// Resets: s_rst and m_rst are synchronous to their own clocks. Each side is also reset by the
// other side's reset, taken through omr_sync_reset, so a reset on either side flushes the whole
// FIFO (words held are lost). Assert both together at power-up; either may later be asserted alone.
// Either way a reset must stay high for at least 8 cycles of the slower clock. The pointer
// synchronizer is one stage longer than the reset synchronizer: the multi-bit pointer jump to
// zero caused by one side's reset reaches the other side's logic only after that side is in reset.
// Timing: the paths into the first synchronizer stages and (flops) from the entry flops to m_data
// are asynchronous; constrain them with a maximum delay of one destination clock period. The RAM's
// ports are each timed in their own clock.
`default_nettype none

module omr_fifo_async #(
    parameter WIDTH       = 8,
    parameter LOG_DEPTH   = 4,
    parameter RAM_STORAGE = 0   // 0: entries in flops; 1: entries in a two-clock RAM
) (
    // Write side (s_clk domain)
    input  wire             s_clk,
    input  wire             s_rst,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    // Read side (m_clk domain)
    input  wire             m_clk,
    input  wire             m_rst,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

    localparam DEPTH = 1 << LOG_DEPTH;
    localparam PTR_W = LOG_DEPTH + 1;
    localparam RST_SYNC_STAGES = 2;
    localparam PTR_SYNC_STAGES = RST_SYNC_STAGES + 1;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (WIDTH < 1) begin : g_bad_width
            omr_param_error_fifo_async_width u_error ();
        end
        if (LOG_DEPTH < 2) begin : g_bad_log_depth
            omr_param_error_fifo_async_log_depth u_error ();
        end
        if ((RAM_STORAGE != 0) && (RAM_STORAGE != 1)) begin : g_bad_ram_storage
            omr_param_error_fifo_async_ram_storage u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Write side
    // ---------------------------------------------------------------------------------------------
    wire             m_rst_s;  // m_rst synchronized to s_clk
    wire             s_flush = s_rst || m_rst_s;
    wire [PTR_W-1:0] rd_gray_s;  // read pointer (Gray) synchronized to s_clk

    reg  [PTR_W-1:0] wr_bin_reg;
    reg  [PTR_W-1:0] wr_bin_next;
    reg  [PTR_W-1:0] wr_gray_reg;
    reg  [PTR_W-1:0] wr_gray_next;
    reg              s_ready_reg;
    reg              s_ready_next;

    wire             push = s_valid && s_ready_reg;

    always @* begin
        wr_bin_next  = wr_bin_reg + {{(PTR_W - 1) {1'b0}}, push};
        wr_gray_next = wr_bin_next ^ (wr_bin_next >> 1);
    end

    // Full when the next write pointer is one lap ahead of the read pointer: in Gray code the two
    // top bits differ and the rest are equal.
    always @* begin
        s_ready_next = (wr_gray_next != {~rd_gray_s[PTR_W-1:PTR_W-2], rd_gray_s[PTR_W-3:0]});
    end

    always @(posedge s_clk) begin
        if (s_flush) begin
            wr_bin_reg  <= {PTR_W{1'b0}};
            wr_gray_reg <= {PTR_W{1'b0}};
            s_ready_reg <= 1'b0;
        end else begin
            wr_bin_reg  <= wr_bin_next;
            wr_gray_reg <= wr_gray_next;
            s_ready_reg <= s_ready_next;
        end
    end

    assign s_ready = s_ready_reg;

    // ---------------------------------------------------------------------------------------------
    // Read side
    // ---------------------------------------------------------------------------------------------
    wire             s_rst_m;  // s_rst synchronized to m_clk
    wire             m_flush = m_rst || s_rst_m;
    wire [PTR_W-1:0] wr_gray_m;  // write pointer (Gray) synchronized to m_clk

    reg  [PTR_W-1:0] rd_bin_reg;
    reg  [PTR_W-1:0] rd_bin_next;
    reg  [PTR_W-1:0] rd_gray_reg;
    reg  [PTR_W-1:0] rd_gray_next;
    reg              empty_reg;
    reg              empty_next;
    reg              m_valid_reg;
    reg              m_valid_next;

    // Read an entry into the output register when one is stored and the register is free
    wire             rd_inc = !empty_reg && (!m_valid_reg || m_ready);

    always @* begin
        rd_bin_next  = rd_bin_reg + {{(PTR_W - 1) {1'b0}}, rd_inc};
        rd_gray_next = rd_bin_next ^ (rd_bin_next >> 1);
        empty_next   = (rd_gray_next == wr_gray_m);
    end

    always @* begin
        m_valid_next = rd_inc || (m_valid_reg && !m_ready);
    end

    always @(posedge m_clk) begin
        if (m_flush) begin
            rd_bin_reg  <= {PTR_W{1'b0}};
            rd_gray_reg <= {PTR_W{1'b0}};
            empty_reg   <= 1'b1;
            m_valid_reg <= 1'b0;
        end else begin
            rd_bin_reg  <= rd_bin_next;
            rd_gray_reg <= rd_gray_next;
            empty_reg   <= empty_next;
            m_valid_reg <= m_valid_next;
        end
    end

    // Entries: written on s_clk at the write pointer, read on m_clk into the output register
    genvar i;
    generate
        if (RAM_STORAGE == 0) begin : g_flops
            wire [DEPTH*WIDTH-1:0] entries;
            reg  [      WIDTH-1:0] m_data_reg;

            for (i = 0; i < DEPTH; i = i + 1) begin : g_entry
                reg [WIDTH-1:0] data_reg;

                always @(posedge s_clk) begin
                    if (push && (wr_bin_reg[LOG_DEPTH-1:0] == i)) begin
                        data_reg <= s_data;
                    end
                end

                assign entries[i*WIDTH+:WIDTH] = data_reg;
            end

            always @(posedge m_clk) begin
                if (rd_inc) begin
                    m_data_reg <= entries[rd_bin_reg[LOG_DEPTH-1:0]*WIDTH+:WIDTH];
                end
            end

            assign m_data = m_data_reg;
        end else begin : g_ram
            // The RAM's read register holds the word until the next read: the output register
            omr_ram_2c #(
                .WIDTH(WIDTH),
                .DEPTH(DEPTH)
            ) u_ram (
                .wr_clk (s_clk),
                .wr_en  (push),
                .wr_addr(wr_bin_reg[LOG_DEPTH-1:0]),
                .wr_data(s_data),
                .rd_clk (m_clk),
                .rd_en  (rd_inc),
                .rd_addr(rd_bin_reg[LOG_DEPTH-1:0]),
                .rd_data(m_data)
            );
        end
    endgenerate

    assign m_valid = m_valid_reg;

    // ---------------------------------------------------------------------------------------------
    // Crossings
    // ---------------------------------------------------------------------------------------------
    omr_sync_bit #(
        .WIDTH (PTR_W),
        .STAGES(PTR_SYNC_STAGES)
    ) u_wr_gray_sync (
        .clk(m_clk),
        .d  (wr_gray_reg),
        .q  (wr_gray_m)
    );

    omr_sync_bit #(
        .WIDTH (PTR_W),
        .STAGES(PTR_SYNC_STAGES)
    ) u_rd_gray_sync (
        .clk(s_clk),
        .d  (rd_gray_reg),
        .q  (rd_gray_s)
    );

    omr_sync_reset #(
        .STAGES(RST_SYNC_STAGES)
    ) u_s_rst_sync (
        .clk    (m_clk),
        .rst_in (s_rst),
        .rst_out(s_rst_m)
    );

    omr_sync_reset #(
        .STAGES(RST_SYNC_STAGES)
    ) u_m_rst_sync (
        .clk    (s_clk),
        .rst_in (m_rst),
        .rst_out(m_rst_s)
    );

endmodule

`default_nettype wire
