// omr_ack_outq: output queue of the requester ACK handling (send CQEs, wakes, timer commands,
// QP errors) that drops the entries a QP notice ends. An omr_fifo_sync of DEPTH entries, and
// beside it per entry a copy of the entry's QPN and an ended bit, with pointers that move with
// the FIFO's push and pop. A served notice (ntc_v, ntc_qpn: the notice register) ends every
// entry of its QPN, an entry pushed in that cycle included. An ended entry at the head is popped
// without being offered, unless its valid was already raised (then it is sent: the handshake
// rule), so no entry of a QP's earlier life leaves after its notice.
// Latency: as omr_fifo_sync (a push is on m_ the next cycle); an ended head costs one cycle.
// Handshakes: valid/ready; s_ready, m_valid, m_data and level come from registers only.
// level: entries held, ended ones included until they are dropped. tail_end: the entry pushed
// last is ended (a merge into the tail must not use it).
`default_nettype none

module omr_ack_outq #(
    // Entry width in bits (1 or more)
    parameter WIDTH = 8,
    // Entries, 2 to 16
    parameter DEPTH = 4,
    // QPN width, 1 to 14
    parameter QPN_W = 14
) (
    // Clock and reset
    input  wire                       clk,
    input  wire                       rst,
    // Write side: the entry and its QPN
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [          WIDTH-1:0] s_data,
    input  wire [          QPN_W-1:0] s_qpn,
    // Read side
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    // Status
    output wire [$clog2(DEPTH+1)-1:0] level,
    output wire                       tail_end,
    // Served QP notice that ends the QPN's entries
    input  wire                       ntc_v,
    input  wire [          QPN_W-1:0] ntc_qpn
);

    localparam PTR_W = $clog2(DEPTH);
    localparam integer LAST = DEPTH - 1;
    localparam [PTR_W-1:0] LAST_PTR = LAST[PTR_W-1:0];

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((DEPTH < 2) || (DEPTH > 16)) begin : g_bad_depth
            omr_param_error_ack_outq_depth u_error ();
        end
        if ((QPN_W < 1) || (QPN_W > 14)) begin : g_bad_qpn_w
            omr_param_error_ack_outq_qpn_w u_error ();
        end
    endgenerate

    wire f_valid;
    wire f_ready;
    wire f_pop;

    omr_fifo_sync #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_valid),
        .s_ready(f_ready),
        .s_data (s_data),
        .m_valid(f_valid),
        .m_ready(f_pop),
        .m_data (m_data),
        .level  (level)
    );

    // ---------------------------------------------------------------------------------------------
    // Side copies: QPN and ended bit per entry
    // ---------------------------------------------------------------------------------------------
    reg     [PTR_W-1:0] wr_reg;
    reg     [PTR_W-1:0] rd_reg;
    reg     [PTR_W-1:0] tail_reg;
    reg     [QPN_W-1:0] qpn_reg                                  [0:DEPTH-1];
    reg     [DEPTH-1:0] end_reg;
    reg     [DEPTH-1:0] end_next;
    // The head was offered in the previous cycle and not taken: it stays offered
    reg                 shown_reg;
    wire                push = s_valid && f_ready;
    wire                head_end = end_reg[rd_reg];
    wire                drop = f_valid && head_end && !shown_reg;
    integer             k;

    assign m_valid = f_valid && (shown_reg || !head_end);
    assign f_pop   = drop || (m_valid && m_ready);
    assign s_ready = f_ready;

    always @* begin
        end_next = end_reg;
        for (k = 0; k < DEPTH; k = k + 1) begin
            if (ntc_v && (qpn_reg[k] == ntc_qpn)) begin
                end_next[k] = 1'b1;
            end
        end
        if (push) begin
            end_next[wr_reg] = ntc_v && (s_qpn == ntc_qpn);
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            wr_reg    <= {PTR_W{1'b0}};
            rd_reg    <= {PTR_W{1'b0}};
            tail_reg  <= {PTR_W{1'b0}};
            end_reg   <= {DEPTH{1'b0}};
            shown_reg <= 1'b0;
        end else begin
            end_reg   <= end_next;
            shown_reg <= m_valid && !m_ready;
            if (push) begin
                wr_reg   <= (wr_reg == LAST_PTR) ? {PTR_W{1'b0}} : wr_reg + 1'b1;
                tail_reg <= wr_reg;
            end
            if (f_pop) begin
                rd_reg <= (rd_reg == LAST_PTR) ? {PTR_W{1'b0}} : rd_reg + 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (push) begin
            qpn_reg[wr_reg] <= s_qpn;
        end
    end

    assign tail_end = end_reg[tail_reg];

endmodule

`default_nettype wire
