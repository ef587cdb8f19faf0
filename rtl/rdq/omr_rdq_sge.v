// omr_rdq_sge: WQE loader of the Read response placement unit. Takes the beats of a Read
// record's WQE read (one WQE at a time, in request order: its one or two requests are
// contiguous) into a beat register and handles one 128-bit quad per cycle: quad 0 gives nsge,
// quads 2 .. nsge + 1 are SGEs. Every non-empty SGE is written to the record's SGE RAM entries
// 0, 1, ... in order. At the WQE's last quad the record is reported loaded with the sum of the
// SGE lengths and the walk position of byte off of the Read's local buffer (the entry holding it
// and the offset inside that entry); failed when a beat had an error.
// Latency: a beat's last quad 1 cycle per quad after the beat (DATA_W / 128 cycles per beat);
// loaded report 1 cycle after the last quad.
// Handshakes: s_data valid/ready (ready while the beat register is empty or on its last quad);
// the load parameters (nseg, off of the beat's record) are read combinationally by record.
`default_nettype none
`include "omr_defs.vh"

module omr_rdq_sge #(
    parameter DATA_W = 512,
    parameter SLOTS  = 16
) (
    // Clock and reset
    input  wire                     clk,
    input  wire                     rst,
    // WQE read beats (record in the low tag bits)
    input  wire                     s_data_valid,
    output wire                     s_data_ready,
    input  wire [       DATA_W-1:0] s_data_data,
    input  wire [$clog2(SLOTS)-1:0] s_data_slot,
    input  wire                     s_data_err,
    // Load parameters of record ld_slot
    output wire [$clog2(SLOTS)-1:0] ld_slot,
    input  wire [              2:0] ld_nseg,
    input  wire [             31:0] ld_off,
    // SGE RAM write: entry {record, index}, {address[47:0], length[31:0]}
    output wire                     m_sge_wr_en,
    output wire [$clog2(SLOTS)+3:0] m_sge_wr_addr,
    output wire [             79:0] m_sge_wr_data,
    // Record loaded (fail: read error), SGE length sum, walk position of byte off
    output wire                     m_done_valid,
    output wire [$clog2(SLOTS)-1:0] m_done_slot,
    output wire                     m_done_fail,
    output wire [             32:0] m_done_total,
    output wire [              3:0] m_done_pos_idx,
    output wire [             31:0] m_done_pos_in
);

    localparam SLOT_W = $clog2(SLOTS);
    localparam Q = DATA_W / 128;
    localparam QW = (Q > 1) ? $clog2(Q) : 1;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((DATA_W != 128) && (DATA_W != 256) && (DATA_W != 512)) begin : g_bad_data_w
            omr_param_error_rdq_sge_data_w u_error ();
        end
        if ((SLOTS < 2) || (SLOTS > 64) || (SLOTS != (1 << SLOT_W))) begin : g_bad_slots
            omr_param_error_rdq_sge_slots u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Beat register and quad select
    // ---------------------------------------------------------------------------------------------
    reg               bv_reg;
    reg  [DATA_W-1:0] beat_reg;
    reg  [SLOT_W-1:0] slot_reg;
    reg               berr_reg;
    reg  [    QW-1:0] lane_reg;
    // Position in the current WQE: quad index, SGEs seen, entries written, bytes before, found
    // (the entry holding byte off and the offset inside it)
    reg  [       4:0] qidx_reg;
    reg  [       4:0] nsge_reg;
    reg  [       4:0] widx_reg;
    reg  [      32:0] sum_reg;
    reg               found_reg;
    reg  [       3:0] fidx_reg;
    reg  [      31:0] fin_reg;
    reg               err_reg;

    wire              lane_last = (lane_reg == Q[QW-1:0] - 1'b1) || (Q == 1);
    wire              take = s_data_valid && s_data_ready;
    wire [     127:0] quad = beat_reg[128*lane_reg+:128];
    wire [       4:0] nq = {ld_nseg, 2'b00};  // quads in the WQE
    wire              wqe_last = bv_reg && (qidx_reg == nq - 1'b1);

    assign s_data_ready = !bv_reg || lane_last;
    assign ld_slot      = slot_reg;

    always @(posedge clk) begin
        if (rst) begin
            bv_reg   <= 1'b0;
            lane_reg <= {QW{1'b0}};
        end else if (take) begin
            bv_reg   <= 1'b1;
            lane_reg <= {QW{1'b0}};
        end else if (bv_reg) begin
            bv_reg   <= !lane_last;
            lane_reg <= lane_reg + 1'b1;
        end
    end

    always @(posedge clk) begin
        if (take) begin
            beat_reg <= s_data_data;
            slot_reg <= s_data_slot;
            berr_reg <= s_data_err;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Quad step: nsge from quad 0, SGEs from quad 2 on
    // ---------------------------------------------------------------------------------------------
    wire [ 4:0] sge_i = qidx_reg - 5'd2;
    wire        is_sge = (qidx_reg >= 5'd2) && (sge_i < nsge_reg) && (qidx_reg != 5'd0);
    wire [47:0] sg_addr = quad[47:0];
    wire [31:0] sg_len = quad[95:64];
    wire        sg_use = bv_reg && is_sge && (sg_len != 32'd0);
    wire [32:0] sum_next = sum_reg + {1'b0, sg_len};
    // The SGE holds byte off when the bytes before it are at most off and with it above off
    wire        holds = !found_reg && (sum_next > {1'b0, ld_off});
    wire [31:0] in_off = ld_off - sum_reg[31:0];
    wire        wr = sg_use && (widx_reg[4] == 1'b0);

    always @(posedge clk) begin
        if (rst) begin
            qidx_reg  <= 5'd0;
            nsge_reg  <= 5'd0;
            widx_reg  <= 5'd0;
            sum_reg   <= 33'd0;
            found_reg <= 1'b0;
            fidx_reg  <= 4'd0;
            fin_reg   <= 32'd0;
            err_reg   <= 1'b0;
        end else if (bv_reg) begin
            if (wqe_last) begin
                qidx_reg  <= 5'd0;
                nsge_reg  <= 5'd0;
                widx_reg  <= 5'd0;
                sum_reg   <= 33'd0;
                found_reg <= 1'b0;
                fidx_reg  <= 4'd0;
                fin_reg   <= 32'd0;
                err_reg   <= 1'b0;
            end else begin
                qidx_reg <= qidx_reg + 5'd1;
                if (qidx_reg == 5'd0) begin
                    nsge_reg <= (quad[23:16] > 8'd16) ? 5'd16 : quad[20:16];
                end
                if (sg_use) begin
                    sum_reg <= sum_next;
                end
                if (holds && sg_use) begin
                    found_reg <= 1'b1;
                    fidx_reg  <= widx_reg[3:0];
                    fin_reg   <= in_off;
                end
                if (wr) begin
                    widx_reg <= widx_reg + 5'd1;
                end
                if (berr_reg) begin
                    err_reg <= 1'b1;
                end
            end
        end
    end

    assign m_sge_wr_en   = wr;
    assign m_sge_wr_addr = {slot_reg, widx_reg[3:0]};
    assign m_sge_wr_data = {sg_addr, sg_len};

    // ---------------------------------------------------------------------------------------------
    // Loaded report (registered). Byte off beyond every SGE leaves position 0: the placement's
    // length check (off + plen against the sum) fails every payload byte there.
    // ---------------------------------------------------------------------------------------------
    reg               dv_reg;
    reg  [SLOT_W-1:0] dslot_reg;
    reg               dfail_reg;
    reg  [      32:0] dtotal_reg;
    reg  [       3:0] dpos_idx_reg;
    reg  [      31:0] dpos_in_reg;
    wire [      32:0] sum_final = sg_use ? sum_next : sum_reg;
    wire              hold_last = holds && sg_use;

    always @(posedge clk) begin
        if (rst) begin
            dv_reg <= 1'b0;
        end else begin
            dv_reg <= wqe_last;
        end
    end

    always @(posedge clk) begin
        if (wqe_last) begin
            dslot_reg    <= slot_reg;
            dfail_reg    <= err_reg || berr_reg;
            dtotal_reg   <= sum_final;
            dpos_idx_reg <= hold_last ? widx_reg[3:0] : fidx_reg;
            dpos_in_reg  <= hold_last ? in_off : fin_reg;
        end
    end

    wire unused_quad = ^{quad[127:96], quad[63:48]};

    assign m_done_valid   = dv_reg;
    assign m_done_slot    = dslot_reg;
    assign m_done_fail    = dfail_reg;
    assign m_done_total   = dtotal_reg;
    assign m_done_pos_idx = dpos_idx_reg;
    assign m_done_pos_in  = dpos_in_reg;

endmodule

`default_nettype wire
