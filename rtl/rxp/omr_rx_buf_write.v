// omr_rx_buf_write: buffer allocation and writer of the RX store-and-forward buffer.
// The buffer is two partitions, each a ring of PART_DEPTH entries of DATA_W bits: the request
// partition (queue 0: Write, Send, Read request) and the response partition (queue 1: Read
// responses, ACK/NAK). Each partition also has HDR_DEPTH header credits and DD_DEPTH data
// descriptor credits (the entries of its header and data-descriptor FIFOs in omr_rx_queue).
// Stage D2 (the cycle after s_dec_valid): a frame that passed the early checks gets a header
// credit and, if it has payload, a data credit and its reserved entries, or is refused for lack
// of room (nospace, dropped as BUF_FULL unless an earlier check fails). The decision is held in
// a register until the next frame's D2, which is no earlier than three cycles after this frame's
// last R1 beat.
// Writer: the R1 beats pass a fixed three-stage delay (W1..W3) so that a frame's payload beats
// (index PB on) reach W3 after its decision; beats from PB on are written to consecutive entries
// from the reserved start, at most the reserved count. At the frame's last beat, m_wrec_* gives
// the decision to the verdict for one cycle.
// Header slots: a frame that takes a header credit also takes a header slot of its queue (the
// lowest free one of a free bitmap, found one cycle ahead), the handle under which its header
// record is written once into the queue's header RAM and passed on (m_wrec_slot).
// Credits and slots return from omr_rx_queue (header popped, data frame read or discarded) and
// from the verdict (header credit and slot of a dropped frame).
`default_nettype none
`include "omr_defs.vh"
`include "omr_rx_hdr.vh"

module omr_rx_buf_write #(
    parameter integer DATA_W     = 512,
    parameter integer PART_DEPTH = 512,
    parameter integer RES_W      = 7,
    parameter integer HDR_DEPTH  = 512,
    parameter integer DD_DEPTH   = 512
) (
    // Clock and reset
    input  wire                           clk,
    input  wire                           rst,
    // R1 beat stream
    input  wire                           s_beat_valid,
    input  wire [             DATA_W-1:0] s_beat_data,
    input  wire                           s_beat_last,
    input  wire [16-$clog2(DATA_W/8)-1:0] s_beat_idx,
    // Buffer decision inputs (omr_rx_parse)
    input  wire                           s_dec_valid,
    input  wire                           s_dec_early_ok,
    input  wire                           s_dec_rsp,
    input  wire [              RES_W-1:0] s_dec_reserve,
    input  wire [              RES_W-1:0] s_dec_nout,
    input  wire                           s_dec_vlan,
    // Credit returns: header popped by the consumer, per queue, with its slot
    input  wire [                    1:0] s_hpop,
    input  wire [2*$clog2(HDR_DEPTH)-1:0] s_hpop_slot,
    // Credit returns: header credit and slot of a frame dropped by the verdict, per queue
    input  wire [                    1:0] s_hrel,
    input  wire [  $clog2(HDR_DEPTH)-1:0] s_hrel_slot,
    // Credit returns: data frame read or discarded, per queue, with its reserved entries
    input  wire [                    1:0] s_drel,
    input  wire [              RES_W-1:0] s_drel_entries0,
    input  wire [              RES_W-1:0] s_drel_entries1,
    // Buffer write port (entry address within the partition)
    output wire [                    1:0] m_wr_en,
    output wire [ $clog2(PART_DEPTH)-1:0] m_wr_addr,
    output wire [             DATA_W-1:0] m_wr_data,
    // Decision of the frame whose last beat was just processed
    output wire                           m_wrec_valid,
    output wire                           m_wrec_hcredit,
    output wire                           m_wrec_written,
    output wire                           m_wrec_nospace,
    output wire                           m_wrec_rsp,
    output wire [ $clog2(PART_DEPTH)-1:0] m_wrec_start,
    output wire [              RES_W-1:0] m_wrec_reserve,
    output wire [              RES_W-1:0] m_wrec_nout,
    output wire                           m_wrec_vlan,
    // Header slot of the current decision (valid with m_wrec_hcredit; held until the next
    // frame's decision, so also read when the frame's header is written)
    output wire [  $clog2(HDR_DEPTH)-1:0] m_wrec_slot
);

    localparam integer BYTES = DATA_W / 8;
    localparam integer BW = $clog2(BYTES);
    localparam integer IDX_W = 16 - BW;
    localparam integer PA = $clog2(PART_DEPTH);
    localparam integer HC_W = $clog2(HDR_DEPTH + 1);
    localparam integer DC_W = $clog2(DD_DEPTH + 1);
    localparam integer FR_W = $clog2(PART_DEPTH + 1);
    localparam integer PB = `OMR_RXF_PAYLOAD / BYTES;
    localparam [IDX_W-1:0] PB_IDX = PB[IDX_W-1:0];
    localparam [HC_W-1:0] HC_MAX = HDR_DEPTH[HC_W-1:0];
    localparam [DC_W-1:0] DC_MAX = DD_DEPTH[DC_W-1:0];
    localparam [FR_W-1:0] FR_INIT = PART_DEPTH[FR_W-1:0];
    localparam integer HS_W = $clog2(HDR_DEPTH);

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((PART_DEPTH < 16) || ((PART_DEPTH & (PART_DEPTH - 1)) != 0)) begin : g_bad_depth
            omr_param_error_rx_buf_write_part_depth u_error ();
        end
        if ((1 << RES_W) > PART_DEPTH) begin : g_bad_res_w
            omr_param_error_rx_buf_write_res_w u_error ();
        end
        if ((HDR_DEPTH < 2) || (DD_DEPTH < 2) ||
            ((HDR_DEPTH & (HDR_DEPTH - 1)) != 0)) begin : g_bad_credits
            omr_param_error_rx_buf_write_credits u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Stage D2: credits and allocation, per partition
    // ---------------------------------------------------------------------------------------------
    wire [1:0] dec_sel = {s_dec_rsp, !s_dec_rsp};
    wire [1:0] h_room;
    wire [1:0] d_room;
    wire [PA-1:0] alloc_ptr[0:1];
    wire [HS_W-1:0] slot_next[0:1];
    wire [RES_W-1:0] drel_entries[0:1];
    wire p = s_dec_rsp;
    wire need_data = (s_dec_reserve != {RES_W{1'b0}});
    wire accept = s_dec_valid && s_dec_early_ok && h_room[p] && (!need_data || d_room[p]);
    wire take_data = accept && need_data;

    assign drel_entries[0] = s_drel_entries0;
    assign drel_entries[1] = s_drel_entries1;

    genvar gq;
    generate
        for (gq = 0; gq < 2; gq = gq + 1) begin : g_part
            reg  [     HC_W-1:0] hcnt_reg;
            reg  [     HC_W-1:0] hcnt_next;
            reg  [     DC_W-1:0] dcnt_reg;
            reg  [     DC_W-1:0] dcnt_next;
            reg  [     FR_W-1:0] free_reg;
            reg  [     FR_W-1:0] free_next;
            reg  [       PA-1:0] alloc_reg;
            reg  [       PA-1:0] alloc_next;

            wire                 h_take = accept && dec_sel[gq];
            wire                 d_take = take_data && dec_sel[gq];

            // Header slots: free bitmap; the slot handed out next is the lowest free one of the
            // bitmap as it stands after this cycle, registered (a slot taken now is excluded, and
            // a credit guarantees a free slot)
            reg  [HDR_DEPTH-1:0] hfree_reg;
            reg  [HDR_DEPTH-1:0] hfree_next;
            reg  [     HS_W-1:0] hslot_reg;
            wire [     HS_W-1:0] hslot_found;
            wire                 hslot_any_unused;
            wire [HDR_DEPTH-1:0] hslot_onehot_unused;

            always @* begin
                hfree_next = hfree_reg;
                if (h_take) begin
                    hfree_next[hslot_reg] = 1'b0;
                end
                if (s_hpop[gq]) begin
                    hfree_next[s_hpop_slot[gq*HS_W+:HS_W]] = 1'b1;
                end
                if (s_hrel[gq]) begin
                    hfree_next[s_hrel_slot] = 1'b1;
                end
            end

            omr_prio_enc #(
                .N(HDR_DEPTH)
            ) u_hslot_enc (
                .in        (hfree_next),
                .out_valid (hslot_any_unused),
                .out_idx   (hslot_found),
                .out_onehot(hslot_onehot_unused)
            );

            always @(posedge clk) begin
                if (rst) begin
                    hfree_reg <= {HDR_DEPTH{1'b1}};
                    hslot_reg <= {HS_W{1'b0}};
                end else begin
                    hfree_reg <= hfree_next;
                    hslot_reg <= hslot_found;
                end
            end

            assign slot_next[gq] = hslot_reg;

            assign h_room[gq] = (hcnt_reg != HC_MAX);
            assign d_room[gq]    = (dcnt_reg != DC_MAX) &&
                                   ({{(FR_W - RES_W) {1'b0}}, s_dec_reserve} <= free_reg);
            assign alloc_ptr[gq] = alloc_reg;

            // A header credit is taken at D2 and returned when the header is popped or its frame
            // is dropped; both returns may come in one cycle (different frames).
            always @* begin
                hcnt_next = hcnt_reg;
                if (h_take) begin
                    hcnt_next = hcnt_next + 1'b1;
                end
                if (s_hpop[gq]) begin
                    hcnt_next = hcnt_next - 1'b1;
                end
                if (s_hrel[gq]) begin
                    hcnt_next = hcnt_next - 1'b1;
                end
            end

            always @* begin
                dcnt_next  = dcnt_reg;
                free_next  = free_reg;
                alloc_next = alloc_reg;
                if (d_take) begin
                    dcnt_next  = dcnt_next + 1'b1;
                    free_next  = free_next - {{(FR_W - RES_W) {1'b0}}, s_dec_reserve};
                    alloc_next = alloc_reg + {{(PA - RES_W) {1'b0}}, s_dec_reserve};
                end
                if (s_drel[gq]) begin
                    dcnt_next = dcnt_next - 1'b1;
                    free_next = free_next + {{(FR_W - RES_W) {1'b0}}, drel_entries[gq]};
                end
            end

            always @(posedge clk) begin
                if (rst) begin
                    hcnt_reg  <= {HC_W{1'b0}};
                    dcnt_reg  <= {DC_W{1'b0}};
                    free_reg  <= FR_INIT;
                    alloc_reg <= {PA{1'b0}};
                end else begin
                    hcnt_reg  <= hcnt_next;
                    dcnt_reg  <= dcnt_next;
                    free_reg  <= free_next;
                    alloc_reg <= alloc_next;
                end
            end
        end
    endgenerate

    // Decision register of the current frame
    reg             dec_hcredit_reg;
    reg             dec_written_reg;
    reg             dec_nospace_reg;
    reg             dec_rsp_reg;
    reg [   PA-1:0] dec_start_reg;
    reg [RES_W-1:0] dec_reserve_reg;
    reg [RES_W-1:0] dec_nout_reg;
    reg             dec_vlan_reg;
    reg [ HS_W-1:0] dec_slot_reg;

    always @(posedge clk) begin
        if (rst) begin
            dec_hcredit_reg <= 1'b0;
            dec_written_reg <= 1'b0;
        end else if (s_dec_valid) begin
            dec_hcredit_reg <= accept;
            dec_written_reg <= take_data;
        end
    end

    always @(posedge clk) begin
        if (s_dec_valid) begin
            dec_nospace_reg <= s_dec_early_ok && !accept;
            dec_rsp_reg     <= s_dec_rsp;
            dec_start_reg   <= alloc_ptr[p];
            dec_reserve_reg <= s_dec_reserve;
            dec_nout_reg    <= s_dec_nout;
            dec_vlan_reg    <= s_dec_vlan;
            dec_slot_reg    <= slot_next[p];
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Beat delay W1..W3
    // ---------------------------------------------------------------------------------------------
    reg                  w_valid_reg[1:3];
    reg     [DATA_W-1:0] w_data_reg [1:3];
    reg                  w_last_reg [1:3];
    reg     [ IDX_W-1:0] w_idx_reg  [1:3];
    integer              s;

    always @(posedge clk) begin
        if (rst) begin
            for (s = 1; s <= 3; s = s + 1) begin
                w_valid_reg[s] <= 1'b0;
            end
        end else begin
            w_valid_reg[1] <= s_beat_valid;
            w_valid_reg[2] <= w_valid_reg[1];
            w_valid_reg[3] <= w_valid_reg[2];
        end
    end

    always @(posedge clk) begin
        if (s_beat_valid) begin
            w_data_reg[1] <= s_beat_data;
            w_last_reg[1] <= s_beat_last;
            w_idx_reg[1]  <= s_beat_idx;
        end
        for (s = 2; s <= 3; s = s + 1) begin
            if (w_valid_reg[s-1]) begin
                w_data_reg[s] <= w_data_reg[s-1];
                w_last_reg[s] <= w_last_reg[s-1];
                w_idx_reg[s]  <= w_idx_reg[s-1];
            end
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Writer (stage W3)
    // ---------------------------------------------------------------------------------------------
    reg [RES_W-1:0] wcnt_reg;
    reg [RES_W-1:0] wcnt_next;

    wire w3_valid = w_valid_reg[3];
    wire w3_last = w_last_reg[3];
    wire             w3_write = w3_valid && dec_written_reg && (w_idx_reg[3] >= PB_IDX) &&
                                (wcnt_reg != dec_reserve_reg);

    always @* begin
        wcnt_next = wcnt_reg;
        if (w3_valid && w3_last) begin
            wcnt_next = {RES_W{1'b0}};
        end else if (w3_write) begin
            wcnt_next = wcnt_reg + 1'b1;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            wcnt_reg <= {RES_W{1'b0}};
        end else begin
            wcnt_reg <= wcnt_next;
        end
    end

    assign m_wr_en[0]     = w3_write && !dec_rsp_reg;
    assign m_wr_en[1]     = w3_write && dec_rsp_reg;
    assign m_wr_addr      = dec_start_reg + {{(PA - RES_W) {1'b0}}, wcnt_reg};
    assign m_wr_data      = w_data_reg[3];

    assign m_wrec_valid   = w3_valid && w3_last;
    assign m_wrec_hcredit = dec_hcredit_reg;
    assign m_wrec_written = dec_written_reg;
    assign m_wrec_nospace = dec_nospace_reg;
    assign m_wrec_rsp     = dec_rsp_reg;
    assign m_wrec_start   = dec_start_reg;
    assign m_wrec_reserve = dec_reserve_reg;
    assign m_wrec_nout    = dec_nout_reg;
    assign m_wrec_vlan    = dec_vlan_reg;
    assign m_wrec_slot    = dec_slot_reg;

endmodule

`default_nettype wire
