// omr_fifo_end: first-word-fall-through synchronous FIFO of DEPTH entries (flops), each a key
// (a QPN) and WIDTH bits of data, whose entries an end strobe can end by key: the queue of a
// unit that ends the work of a QP's earlier life (Architecture document, "QP notice").
// end_valid ends every entry held whose key equals end_key, except the head while it is
// presented (m_valid high: the handshake rules keep it until it is taken), and an entry pushed in
// the same cycle with that key. An ended entry is dropped when it reaches the head, one per
// cycle, without being presented (drop high in that cycle).
// Handshakes: valid/ready on both sides; one push and one pop per cycle. s_ready is a register
// (room for one more, from the next level); m_valid, m_key, m_data and drop come from registers
// only: no path from any input to any output. Latency: a push into an empty FIFO is on m_data
// the next cycle. DEPTH need not be a power of two; pointers wrap at DEPTH-1.
`default_nettype none

module omr_fifo_end #(
    parameter WIDTH = 8,
    parameter KEY_W = 14,
    parameter DEPTH = 4
) (
    // Clock and reset
    input  wire             clk,
    input  wire             rst,
    // Write side
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [KEY_W-1:0] s_key,
    input  wire [WIDTH-1:0] s_data,
    // Read side
    output wire             m_valid,
    input  wire             m_ready,
    output wire [KEY_W-1:0] m_key,
    output wire [WIDTH-1:0] m_data,
    // End strobe: ends the entries of end_key
    input  wire             end_valid,
    input  wire [KEY_W-1:0] end_key,
    // An ended entry left the head without being presented
    output wire             drop
);

    localparam LEVEL_W = $clog2(DEPTH + 1);
    localparam PTR_W = $clog2(DEPTH);
    localparam integer LAST = DEPTH - 1;
    localparam [LEVEL_W-1:0] FULL_LEVEL = DEPTH[LEVEL_W-1:0];
    localparam [PTR_W-1:0] LAST_PTR = LAST[PTR_W-1:0];

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (WIDTH < 1) begin : g_bad_width
            omr_param_error_fifo_end_width u_error ();
        end
        if (KEY_W < 1) begin : g_bad_key_w
            omr_param_error_fifo_end_key_w u_error ();
        end
        if ((DEPTH < 2) || (DEPTH > 16)) begin : g_bad_depth
            omr_param_error_fifo_end_depth u_error ();
        end
    endgenerate

    reg [KEY_W-1:0] key_reg[0:DEPTH-1];
    reg [WIDTH-1:0] data_reg[0:DEPTH-1];
    reg [DEPTH-1:0] used_reg;
    reg [DEPTH-1:0] used_next;
    reg [DEPTH-1:0] end_reg;
    reg [DEPTH-1:0] end_next;
    reg [PTR_W-1:0] wr_reg;
    reg [PTR_W-1:0] rd_reg;
    reg [LEVEL_W-1:0] level_reg;
    reg [LEVEL_W-1:0] level_next;
    reg room_reg;
    integer f;

    wire head_used = used_reg[rd_reg];
    wire head_end = end_reg[rd_reg];
    wire push = s_valid && room_reg;
    wire pop = (head_used && !head_end && m_ready) || (head_used && head_end);

    assign s_ready = room_reg;
    assign m_valid = head_used && !head_end;
    assign m_key   = key_reg[rd_reg];
    assign m_data  = data_reg[rd_reg];
    assign drop    = head_used && head_end;

    // ---------------------------------------------------------------------------------------------
    // Ended bits: the strobe marks its key's entries but the presented head; a push takes the
    // strobe's verdict for its own key
    // ---------------------------------------------------------------------------------------------
    always @* begin
        end_next = end_reg;
        for (f = 0; f < DEPTH; f = f + 1) begin
            if (end_valid && used_reg[f] && (key_reg[f] == end_key) &&
                !(m_valid && (rd_reg == f[PTR_W-1:0]))) begin
                end_next[f] = 1'b1;
            end
        end
        if (push) begin
            end_next[wr_reg] = end_valid && (s_key == end_key);
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Occupancy, pointers and level
    // ---------------------------------------------------------------------------------------------
    always @* begin
        used_next = used_reg;
        if (pop) begin
            used_next[rd_reg] = 1'b0;
        end
        if (push) begin
            used_next[wr_reg] = 1'b1;
        end
    end

    always @* begin
        case ({
            push, pop
        })
            2'b10:   level_next = level_reg + 1'b1;
            2'b01:   level_next = level_reg - 1'b1;
            default: level_next = level_reg;
        endcase
    end

    always @(posedge clk) begin
        if (rst) begin
            used_reg  <= {DEPTH{1'b0}};
            end_reg   <= {DEPTH{1'b0}};
            wr_reg    <= {PTR_W{1'b0}};
            rd_reg    <= {PTR_W{1'b0}};
            level_reg <= {LEVEL_W{1'b0}};
            room_reg  <= 1'b1;
        end else begin
            used_reg  <= used_next;
            end_reg   <= end_next;
            level_reg <= level_next;
            room_reg  <= (level_next != FULL_LEVEL);
            if (push) begin
                wr_reg <= (wr_reg == LAST_PTR) ? {PTR_W{1'b0}} : wr_reg + 1'b1;
            end
            if (pop) begin
                rd_reg <= (rd_reg == LAST_PTR) ? {PTR_W{1'b0}} : rd_reg + 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (push) begin
            key_reg[wr_reg]  <= s_key;
            data_reg[wr_reg] <= s_data;
        end
    end

endmodule

`default_nettype wire
