// omr_retx_fire_fifo: timer-check (fire) FIFO of the retransmit timer wheel: DEPTH QPNs in flops,
// each with an ended bit. A check pushed ended, or ended while held (end_valid: every entry of
// end_qpn), is popped at the head without being presented. The head is ended also by an end in
// the cycle it is at the head; the wheel ends only when the FIFO was empty in the cycle before
// (its notice ready), so a check once presented (m_valid high) is never withdrawn.
// Handshakes: no push ready (the wheel reserves room before a push); valid/ready on the read side.
// m_valid and m_qpn come from the FIFO's registers and the end inputs (registers of the wheel).
// Latency: a check pushed into an empty FIFO is presented the next cycle.
// level: entries held, ended ones included; empty_next: the FIFO holds nothing after this cycle.
`default_nettype none

module omr_retx_fire_fifo #(
    parameter QPN_W = 14,  // QPN width, 1 to 14
    parameter DEPTH = 4    // entries, 2 to 16 (not necessarily a power of two)
) (
    // Clock and reset
    input  wire                       clk,
    input  wire                       rst,
    // Push (room reserved by the wheel)
    input  wire                       s_valid,
    input  wire [          QPN_W-1:0] s_qpn,
    input  wire                       s_ended,
    // End every held check of a QP
    input  wire                       end_valid,
    input  wire [          QPN_W-1:0] end_qpn,
    // Timer checks to the requester ACK handling
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          QPN_W-1:0] m_qpn,
    // Status
    output wire [$clog2(DEPTH+1)-1:0] level,
    output wire                       empty_next
);

    localparam LVL_W = $clog2(DEPTH + 1);
    localparam PTR_W = $clog2(DEPTH);
    localparam integer LAST_I = DEPTH - 1;
    localparam [PTR_W-1:0] LAST_PTR = LAST_I[PTR_W-1:0];

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (QPN_W < 1 || QPN_W > 14) begin : g_bad_qpn_w
            omr_param_error_retx_fire_fifo_qpn_w u_error ();
        end
        if (DEPTH < 2 || DEPTH > 16) begin : g_bad_depth
            omr_param_error_retx_fire_fifo_depth u_error ();
        end
    endgenerate

    reg [QPN_W-1:0] qpn_reg[0:DEPTH-1];
    reg [DEPTH-1:0] end_reg;
    reg [DEPTH-1:0] end_next;
    reg [PTR_W-1:0] wr_reg;
    reg [PTR_W-1:0] rd_reg;
    reg [LVL_W-1:0] cnt_reg;
    reg [LVL_W-1:0] cnt_next;
    integer ki;

    wire held = (cnt_reg != {LVL_W{1'b0}});
    wire [QPN_W-1:0] head_qpn = qpn_reg[rd_reg];
    wire head_end = end_reg[rd_reg] || (end_valid && (head_qpn == end_qpn));
    wire pop = held && (head_end || m_ready);

    assign m_valid = held && !head_end;
    assign m_qpn   = head_qpn;

    // Ended bits: an end marks every entry of its QPN (free entries too: a push overwrites the
    // bit); a push writes its own
    always @* begin
        end_next = end_reg;
        for (ki = 0; ki < DEPTH; ki = ki + 1) begin
            if (end_valid && (qpn_reg[ki] == end_qpn)) begin
                end_next[ki] = 1'b1;
            end
        end
        if (s_valid) begin
            end_next[wr_reg] = s_ended;
        end
    end

    always @* begin
        cnt_next = cnt_reg;
        if (s_valid && !pop) begin
            cnt_next = cnt_reg + 1'b1;
        end else if (!s_valid && pop) begin
            cnt_next = cnt_reg - 1'b1;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            wr_reg  <= {PTR_W{1'b0}};
            rd_reg  <= {PTR_W{1'b0}};
            cnt_reg <= {LVL_W{1'b0}};
            end_reg <= {DEPTH{1'b0}};
        end else begin
            cnt_reg <= cnt_next;
            end_reg <= end_next;
            if (s_valid) begin
                wr_reg <= (wr_reg == LAST_PTR) ? {PTR_W{1'b0}} : wr_reg + 1'b1;
            end
            if (pop) begin
                rd_reg <= (rd_reg == LAST_PTR) ? {PTR_W{1'b0}} : rd_reg + 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (s_valid) begin
            qpn_reg[wr_reg] <= s_qpn;
        end
    end

    assign level      = cnt_reg;
    assign empty_next = (cnt_next == {LVL_W{1'b0}});

endmodule

`default_nettype wire
