// omr_seg_end_fifo: first-word-fall-through FIFO of the segmenter's outputs (DEPTH entries in
// flops) whose entries a QP notice can end. Each entry carries an ended bit beside its data; the
// entry's QPN is the data field at QPN_LSB. A notice served (end_valid, end_qpn from
// omr_qp_notice) ends every held entry of that QPN, the entry pushed in that cycle included,
// except the head while head_keep is high (the parent presents it on a stream, where it must
// complete its handshake). An entry pushed with s_end enters ended. The parent pops the head
// (m_pop) when it is taken, or drops it unseen when it is ended.
// Latency: an entry pushed into an empty FIFO is on m_data the next cycle; its ended bit is on
// m_end in that cycle (a notice served in the push cycle included).
// Handshakes: s_valid/s_ready (s_ready a register: a pop makes room the following cycle); m_valid
// (a register) is high while an entry is held, ended or not; m_data and m_end come from
// registers only.
`default_nettype none

module omr_seg_end_fifo #(
    parameter WIDTH   = 8,  // entry bits
    parameter DEPTH   = 4,  // entries, power of two, 2..16
    parameter QPN_W   = 4,  // QP number width
    parameter QPN_LSB = 0   // position of the entry's QPN in its data
) (
    // Clock and reset
    input  wire             clk,
    input  wire             rst,
    // Write side
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    input  wire             s_end,
    // QP notice served: end the entries of this QP
    input  wire             end_valid,
    input  wire [QPN_W-1:0] end_qpn,
    // The head is presented on the parent's output: a notice leaves it
    input  wire             head_keep,
    // Read side
    output wire             m_valid,
    output wire             m_end,
    output wire [WIDTH-1:0] m_data,
    input  wire             m_pop
);

    localparam PTR_W = $clog2(DEPTH);
    localparam LEVEL_W = PTR_W + 1;
    localparam [LEVEL_W-1:0] FULL_LEVEL = DEPTH[LEVEL_W-1:0];

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (DEPTH != (1 << PTR_W) || DEPTH < 2 || DEPTH > 16) begin : g_bad_depth
            omr_param_error_seg_end_fifo_depth u_error ();
        end
        if (QPN_W < 1 || QPN_LSB < 0 || QPN_LSB + QPN_W > WIDTH) begin : g_bad_qpn
            omr_param_error_seg_end_fifo_qpn u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Level, registered ready and valid, pointers (control, reset)
    // ---------------------------------------------------------------------------------------------
    reg  [LEVEL_W-1:0] level_reg;
    reg  [LEVEL_W-1:0] level_next;
    reg                s_ready_reg;
    reg                m_valid_reg;
    reg  [  PTR_W-1:0] wr_ptr_reg;
    reg  [  PTR_W-1:0] rd_ptr_reg;
    wire               push = s_valid && s_ready_reg;
    wire               pop = m_valid_reg && m_pop;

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
            level_reg   <= {LEVEL_W{1'b0}};
            s_ready_reg <= 1'b0;
            m_valid_reg <= 1'b0;
            wr_ptr_reg  <= {PTR_W{1'b0}};
            rd_ptr_reg  <= {PTR_W{1'b0}};
        end else begin
            level_reg   <= level_next;
            s_ready_reg <= (level_next != FULL_LEVEL);
            m_valid_reg <= (level_next != {LEVEL_W{1'b0}});
            if (push) begin
                wr_ptr_reg <= wr_ptr_reg + 1'b1;
            end
            if (pop) begin
                rd_ptr_reg <= rd_ptr_reg + 1'b1;
            end
        end
    end

    assign s_ready = s_ready_reg;
    assign m_valid = m_valid_reg;

    // ---------------------------------------------------------------------------------------------
    // Entries (data: datapath, no reset) and their ended bits (control, reset). An entry not held
    // may be marked by a notice; its push rewrites the bit.
    // ---------------------------------------------------------------------------------------------
    wire [DEPTH*WIDTH-1:0] entries;
    wire [      DEPTH-1:0] ended;
    wire                   s_match = end_valid && (s_data[QPN_LSB+:QPN_W] == end_qpn);

    genvar i;
    generate
        for (i = 0; i < DEPTH; i = i + 1) begin : g_entry
            reg  [WIDTH-1:0] data_reg;
            reg              end_reg;
            wire             mine = push && (wr_ptr_reg == i);
            wire             keep = head_keep && (rd_ptr_reg == i);
            wire             match = end_valid && (data_reg[QPN_LSB+:QPN_W] == end_qpn) && !keep;

            always @(posedge clk) begin
                if (mine) begin
                    data_reg <= s_data;
                end
            end

            always @(posedge clk) begin
                if (rst) begin
                    end_reg <= 1'b0;
                end else if (mine) begin
                    end_reg <= s_end || s_match;
                end else if (match) begin
                    end_reg <= 1'b1;
                end
            end

            assign entries[i*WIDTH+:WIDTH] = data_reg;
            assign ended[i]                = end_reg;
        end
    endgenerate

    assign m_data = entries[rd_ptr_reg*WIDTH+:WIDTH];
    assign m_end  = ended[rd_ptr_reg];

endmodule

`default_nettype wire
