// omr_seg_wqe_loader: WQE parser of the segmenter. Takes the descriptor cache responses
// (s_wqe_rsp, tag = segmenter slot; responses of different slots may come in any order, the beats
// of one response back to back), captures the control segment fields of a hit, and writes the
// WQE's non-empty SGEs, one per cycle, into the slot's part of the SGE RAM (compacted: a
// zero-length SGE is skipped). While writing it sums the SGE lengths; at the SGE that holds the
// slot's message position msg_off (the first with msg_off below the sum of the lengths up to and
// including it) it takes the SGE's index and the offset inside it, so a position recomputed from
// a PSN offset alone (replay) is found like a saved one. At the end of the
// WQE two stages (D1 adds, D2 compares) check opcode, SGE and segment counts and that the SGE
// lengths cover the WQE length, compute the walk's starting point (address, bytes left, offset)
// and the first packet's plan inputs (bytes left, fits in one MTU, SQ left after the WQE,
// outstanding segments after it within the limit, PSNs of a Read), then report done.
// A response with hit 0 is one beat: err 0 means no refill credit (retry), err 1 a refill error.
// Latency: one cycle per beat plus one per SGE; done 2 cycles after the last SGE.
// Handshakes: s_wqe_rsp_ready is high when the beat register is empty. Outputs are pulses.
`default_nettype none

`include "omr_defs.vh"

module omr_seg_wqe_loader #(
    parameter SLOTS  = 16,  // segmenter slots, power of two, 2..32
    parameter SLOT_W = 4    // log2(SLOTS)
) (
    // Clock and reset
    input  wire                      clk,
    input  wire                      rst,
    // WQE response from the descriptor cache
    input  wire                      s_wqe_rsp_valid,
    output wire                      s_wqe_rsp_ready,
    input  wire [`OMR_DMA_TAG_W-1:0] s_wqe_rsp_tag,
    input  wire                      s_wqe_rsp_hit,
    input  wire                      s_wqe_rsp_err,
    input  wire [    `OMR_SEG_W-1:0] s_wqe_rsp_seg,
    input  wire                      s_wqe_rsp_last,
    // Message position of the slot being loaded (ld_slot)
    output wire [        SLOT_W-1:0] ld_slot,
    input  wire [`OMR_MSG_LEN_W-1:0] ld_msg_off,
    input  wire [               3:0] ld_mtu_log,
    input  wire [`OMR_SEG_IDX_W-1:0] ld_sq_next,
    input  wire [`OMR_SEG_IDX_W-1:0] ld_sq_pi,
    input  wire [`OMR_SEG_IDX_W-1:0] ld_segs_out,
    // SGE RAM write port: {address[47:0], length[31:0]}
    output wire                      sge_wr_en,
    output wire [        SLOT_W+3:0] sge_wr_addr,
    output wire [              79:0] sge_wr_data,
    // Done: starting point of the SGE walk and the result
    output wire                      done_valid,
    output wire [        SLOT_W-1:0] done_slot,
    output wire                      done_hit,
    output wire                      done_err,
    output wire                      done_rsp_err,
    output wire                      done_len_err,
    output wire [              31:0] done_sge_off,
    output wire [               4:0] done_sge_idx,
    // Per-slot WQE fields, walk start and first-packet plan inputs, read at es_slot
    input  wire [        SLOT_W-1:0] es_slot,
    output wire [               7:0] es_op,
    output wire [               7:0] es_flags,
    output wire [               2:0] es_nseg,
    output wire [`OMR_MSG_LEN_W-1:0] es_len,
    output wire [              63:0] es_raddr,
    output wire [    `OMR_KEY_W-1:0] es_rkey,
    output wire [    `OMR_IMM_W-1:0] es_imm,
    output wire [   `OMR_ADDR_W-1:0] es_sge_addr,
    output wire [              31:0] es_sge_avail,
    output wire [`OMR_MSG_LEN_W-1:0] es_rem,
    output wire                      es_fits,
    output wire                      es_sq_more,
    output wire                      es_segs_ok,
    output wire [`OMR_SEG_IDX_W-1:0] es_segs_after,
    output wire [    `OMR_PSN_W-1:0] es_psn_adv,
    // Configuration
    input  wire [              15:0] cfg_seg_limit
);

    localparam SEG_W = `OMR_SEG_W;
    localparam SGE_W = `OMR_SGE_W;
    localparam ADDR_W = `OMR_ADDR_W;
    localparam PSN_W = `OMR_PSN_W;
    localparam integer FIRST_LANE_I = `OMR_WQE_SGE0_LSB / SGE_W;
    localparam [1:0] FIRST_SGE_LANE = FIRST_LANE_I[1:0];

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (SLOTS != (1 << SLOT_W) || SLOTS < 2 || SLOTS > 32) begin : g_bad_slots
            omr_param_error_seg_wqe_loader_slots u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Beat register and WQE state
    // ---------------------------------------------------------------------------------------------
    reg               beat_valid_reg;
    reg  [ SEG_W-1:0] beat_reg;
    reg  [       1:0] lane_reg;
    reg               beat_last_reg;
    reg               hit_reg;
    reg               rsp_err_reg;
    reg  [       7:0] nseg_need_reg;
    reg  [SLOT_W-1:0] slot_reg;
    reg  [       4:0] sge_num_reg;
    reg  [       4:0] sge_cnt_reg;
    reg  [      32:0] sum_reg;
    reg  [       7:0] nsge_reg;
    reg  [       7:0] nseg_reg;
    reg  [       7:0] op_reg;
    reg  [      31:0] len_reg;
    reg  [       2:0] beats_reg;
    reg               found_reg;

    wire              accept = s_wqe_rsp_valid && !beat_valid_reg;
    // Segments the SGE count needs: 1 + ceil(max(0, nsge - 2) / 4), from the control segment
    wire [       7:0] nsge_in = s_wqe_rsp_seg[`OMR_WQE_NSGE_LSB+:8];
    wire [       7:0] nsge_ext_in = (nsge_in > 8'd2) ? (nsge_in - 8'd2) : 8'd0;
    wire [       7:0] nseg_need_in = 8'd1 + ((nsge_ext_in + 8'd3) >> 2);
    wire              first_beat = accept && (beats_reg == 3'd0);

    assign s_wqe_rsp_ready = !beat_valid_reg;
    assign ld_slot         = slot_reg;

    // Current lane: the SGE it holds, and whether it is the last lane to look at in this beat
    wire [SGE_W-1:0] lane_sge = beat_reg[lane_reg*SGE_W+:SGE_W];
    wire [63:0] sge_addr = lane_sge[`OMR_SGE_ADDR_LSB+:64];
    wire [31:0] sge_len = lane_sge[`OMR_SGE_LEN_LSB+:32];
    wire lane_used = hit_reg && ({3'd0, sge_num_reg} < nsge_reg);
    wire beat_done = (lane_reg == 2'd3) || !hit_reg || ({3'd0, sge_num_reg} + 8'd1 >= nsge_reg);
    wire write_sge = beat_valid_reg && lane_used && (sge_len != 32'd0) && (sge_cnt_reg != 5'd16);
    // Offset of the message position from the start of this SGE (negative: already passed)
    wire [32:0] rs_rel = {1'b0, ld_msg_off} - sum_reg;
    wire at_resume = write_sge && !found_reg && !rs_rel[32] && (rs_rel[31:0] < sge_len);
    wire wqe_end = beat_valid_reg && beat_done && beat_last_reg;

    always @(posedge clk) begin
        if (rst) begin
            beat_valid_reg <= 1'b0;
            beats_reg      <= 3'd0;
        end else if (accept) begin
            beat_valid_reg <= 1'b1;
            beats_reg      <= s_wqe_rsp_last ? 3'd0 : beats_reg + 3'd1;
        end else if (beat_valid_reg && beat_done) begin
            beat_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (accept) begin
            beat_reg      <= s_wqe_rsp_seg;
            beat_last_reg <= s_wqe_rsp_last;
            lane_reg      <= first_beat ? FIRST_SGE_LANE : 2'd0;
        end else if (beat_valid_reg && !beat_done) begin
            lane_reg <= lane_reg + 2'd1;
        end
        if (first_beat) begin
            hit_reg       <= s_wqe_rsp_hit;
            rsp_err_reg   <= !s_wqe_rsp_hit && s_wqe_rsp_err;
            nseg_need_reg <= nseg_need_in;
            slot_reg      <= s_wqe_rsp_tag[SLOT_W-1:0];
            nsge_reg      <= s_wqe_rsp_seg[`OMR_WQE_NSGE_LSB+:8];
            nseg_reg      <= s_wqe_rsp_seg[`OMR_WQE_NSEG_LSB+:8];
            op_reg        <= s_wqe_rsp_seg[`OMR_WQE_OP_LSB+:8];
            len_reg       <= s_wqe_rsp_seg[`OMR_WQE_LEN_LSB+:32];
            sge_num_reg   <= 5'd0;
            sge_cnt_reg   <= 5'd0;
            sum_reg       <= 33'd0;
            found_reg     <= 1'b0;
        end else begin
            if (beat_valid_reg && lane_used) begin
                sge_num_reg <= sge_num_reg + 5'd1;
            end
            if (write_sge) begin
                sge_cnt_reg <= sge_cnt_reg + 5'd1;
                sum_reg     <= sum_reg + {1'b0, sge_len};
            end
            if (at_resume) begin
                found_reg <= 1'b1;
            end
        end
    end

    // Beats seen in this WQE, for the segment count check (the first beat counts as one)
    reg [2:0] wqe_beats_reg;

    always @(posedge clk) begin
        if (accept) begin
            wqe_beats_reg <= beats_reg + 3'd1;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Per-slot WQE fields, from the control segment on the first beat of a hit (datapath, no
    // reset); the engine reads them only after the slot's done
    // ---------------------------------------------------------------------------------------------
    reg  [       7:0] wq_op                               [0:SLOTS-1];
    reg  [       7:0] wq_flags                            [0:SLOTS-1];
    reg  [       2:0] wq_nseg                             [0:SLOTS-1];
    reg  [      31:0] wq_len                              [0:SLOTS-1];
    reg  [      63:0] wq_raddr                            [0:SLOTS-1];
    reg  [      31:0] wq_rkey                             [0:SLOTS-1];
    reg  [      31:0] wq_imm                              [0:SLOTS-1];
    wire [SLOT_W-1:0] in_slot = s_wqe_rsp_tag[SLOT_W-1:0];

    always @(posedge clk) begin
        if (first_beat && s_wqe_rsp_hit) begin
            wq_op[in_slot]    <= s_wqe_rsp_seg[`OMR_WQE_OP_LSB+:8];
            wq_flags[in_slot] <= s_wqe_rsp_seg[`OMR_WQE_FLAGS_LSB+:8];
            wq_nseg[in_slot]  <= s_wqe_rsp_seg[`OMR_WQE_NSEG_LSB+:3];
            wq_len[in_slot]   <= s_wqe_rsp_seg[`OMR_WQE_LEN_LSB+:32];
            wq_raddr[in_slot] <= s_wqe_rsp_seg[`OMR_WQE_RADDR_LSB+:64];
            wq_rkey[in_slot]  <= s_wqe_rsp_seg[`OMR_WQE_RKEY_LSB+:32];
            wq_imm[in_slot]   <= s_wqe_rsp_seg[`OMR_WQE_IMM_LSB+:32];
        end
    end

    assign es_op       = wq_op[es_slot];
    assign es_flags    = wq_flags[es_slot];
    assign es_nseg     = wq_nseg[es_slot];
    assign es_len      = wq_len[es_slot];
    assign es_raddr    = wq_raddr[es_slot];
    assign es_rkey     = wq_rkey[es_slot];
    assign es_imm      = wq_imm[es_slot];

    assign sge_wr_en   = write_sge;
    assign sge_wr_addr = {slot_reg, sge_cnt_reg[3:0]};
    assign sge_wr_data = {sge_addr[ADDR_W-1:0], sge_len};

    // ---------------------------------------------------------------------------------------------
    // End-of-WQE checks: opcode known, SGE count in range, segment count as the SGE count needs
    // and as delivered (at the end, D1), SGE lengths covering the WQE length (sum in D1, compare
    // in D2)
    // ---------------------------------------------------------------------------------------------
    wire op_ok = (op_reg <= `OMR_WQE_OP_READ);
    wire counts_ok = (nsge_reg <= `OMR_WQE_MAX_SGE) && (nseg_reg == nseg_need_reg) &&
        ({5'd0, wqe_beats_reg} == nseg_reg);
    wire [32:0] sum_final = sum_reg + (write_sge ? {1'b0, sge_len} : 33'd0);

    // ---------------------------------------------------------------------------------------------
    // Walk start and first-packet plan inputs. At the SGE that holds msg_off, offset = msg_off -
    // (lengths before it) is taken with the SGE. D1 (the cycle after the end of the WQE) computes
    // bytes left in the WQE, the SQ index and outstanding segments after it and the rounded length
    // of a Read; D2 computes bytes left in the SGE and its address, compares (fits in one MTU, SQ
    // left, segment limit, length covered) and shifts the Read's PSN count. The next WQE's first
    // SGE comes two cycles after the end of this one at the earliest, so the resume registers are
    // not overwritten before use; every slot input is captured at the end of the WQE.
    // ---------------------------------------------------------------------------------------------
    reg [ADDR_W-1:0] rs_addr_reg;
    reg [31:0] rs_len_reg;
    reg [31:0] rs_off_reg;
    reg [4:0] rs_idx_reg;
    reg d1_valid_reg;
    reg [SLOT_W-1:0] d1_slot_reg;
    reg d1_hit_reg;
    reg d1_rsp_err_reg;
    reg d1_shape_ok_reg;
    reg d1_found_reg;
    reg [32:0] d1_sum_reg;
    reg [31:0] d1_len_reg;
    reg [31:0] d1_rem_reg;
    reg [3:0] d1_mtu_log_reg;
    reg [15:0] d1_sq_after_reg;
    reg [15:0] d1_sq_pi_reg;
    reg [16:0] d1_segs_after_reg;
    reg [32:0] d1_rd_round_reg;
    reg d2_valid_reg;
    reg [SLOT_W-1:0] d2_slot_reg;
    reg d2_hit_reg;
    reg d2_err_reg;
    reg d2_rsp_err_reg;
    reg d2_len_err_reg;
    reg [ADDR_W-1:0] d2_addr_reg;
    reg [31:0] d2_avail_reg;
    reg [31:0] d2_off_reg;
    reg [4:0] d2_idx_reg;
    reg [31:0] d2_rem_reg;
    reg d2_fits_reg;
    reg d2_sq_more_reg;
    reg d2_segs_ok_reg;
    reg [15:0] d2_segs_after_reg;
    reg [PSN_W-1:0] d2_psn_adv_reg;

    wire [12:0] ld_mtu_m1 = ~(13'h1FFF << ld_mtu_log);
    wire [12:0] d1_mtu = 13'd1 << d1_mtu_log_reg;
    wire d1_len_ok = (d1_sum_reg >= {1'b0, d1_len_reg});
    wire [32:0] d1_rd_pkts = d1_rd_round_reg >> d1_mtu_log_reg;

    always @(posedge clk) begin
        if (at_resume) begin
            rs_addr_reg <= sge_addr[ADDR_W-1:0];
            rs_len_reg  <= sge_len;
            rs_off_reg  <= rs_rel[31:0];
            rs_idx_reg  <= sge_cnt_reg;
        end
        if (wqe_end) begin
            d1_slot_reg       <= slot_reg;
            d1_hit_reg        <= hit_reg;
            d1_rsp_err_reg    <= rsp_err_reg;
            d1_shape_ok_reg   <= op_ok && counts_ok;
            d1_found_reg      <= found_reg || at_resume;
            d1_sum_reg        <= sum_final;
            d1_len_reg        <= len_reg;
            d1_rem_reg        <= len_reg - ld_msg_off;
            d1_mtu_log_reg    <= ld_mtu_log;
            d1_sq_after_reg   <= ld_sq_next + {8'd0, nseg_reg};
            d1_sq_pi_reg      <= ld_sq_pi;
            d1_segs_after_reg <= {1'b0, ld_segs_out} + {9'd0, nseg_reg};
            // a Read replayed from inside it spans the response PSNs of the rest only
            d1_rd_round_reg   <= {1'b0, len_reg - ld_msg_off} + {20'd0, ld_mtu_m1};
        end
        if (d1_valid_reg) begin
            d2_slot_reg <= d1_slot_reg;
            d2_hit_reg <= d1_hit_reg;
            d2_err_reg <= d1_hit_reg && !(d1_shape_ok_reg && d1_len_ok);
            d2_rsp_err_reg <= d1_rsp_err_reg;
            // a well-formed WQE whose SGE sum is short of its length: local length error
            d2_len_err_reg <= d1_hit_reg && d1_shape_ok_reg && !d1_len_ok;
            d2_addr_reg <= d1_found_reg ? (rs_addr_reg + {{(ADDR_W - 32) {1'b0}}, rs_off_reg}) :
                {ADDR_W{1'b0}};
            d2_avail_reg <= d1_found_reg ? (rs_len_reg - rs_off_reg) : 32'd0;
            d2_off_reg <= d1_found_reg ? rs_off_reg : 32'd0;
            d2_idx_reg <= d1_found_reg ? rs_idx_reg : 5'd0;
            d2_rem_reg <= d1_rem_reg;
            d2_fits_reg <= (d1_rem_reg[31:13] == 19'd0) && (d1_rem_reg[12:0] <= d1_mtu);
            d2_sq_more_reg <= (d1_sq_after_reg != d1_sq_pi_reg);
            d2_segs_ok_reg <= (cfg_seg_limit == 16'd0) ||
                (d1_segs_after_reg < {1'b0, cfg_seg_limit});
            d2_segs_after_reg <= d1_segs_after_reg[15:0];
            d2_psn_adv_reg <= (d1_rem_reg == 32'd0) ? {{(PSN_W - 1) {1'b0}}, 1'b1} :
                d1_rd_pkts[PSN_W-1:0];
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            d1_valid_reg <= 1'b0;
            d2_valid_reg <= 1'b0;
        end else begin
            d1_valid_reg <= wqe_end;
            d2_valid_reg <= d1_valid_reg;
        end
    end

    // Walk start and plan inputs of each slot, written at done
    reg [ADDR_W-1:0] pl_sge_addr  [0:SLOTS-1];
    reg [      31:0] pl_sge_avail [0:SLOTS-1];
    reg [      31:0] pl_rem       [0:SLOTS-1];
    reg              pl_fits      [0:SLOTS-1];
    reg              pl_sq_more   [0:SLOTS-1];
    reg              pl_segs_ok   [0:SLOTS-1];
    reg [      15:0] pl_segs_after[0:SLOTS-1];
    reg [ PSN_W-1:0] pl_psn_adv   [0:SLOTS-1];

    always @(posedge clk) begin
        if (d2_valid_reg) begin
            pl_sge_addr[d2_slot_reg]   <= d2_addr_reg;
            pl_sge_avail[d2_slot_reg]  <= d2_avail_reg;
            pl_rem[d2_slot_reg]        <= d2_rem_reg;
            pl_fits[d2_slot_reg]       <= d2_fits_reg;
            pl_sq_more[d2_slot_reg]    <= d2_sq_more_reg;
            pl_segs_ok[d2_slot_reg]    <= d2_segs_ok_reg;
            pl_segs_after[d2_slot_reg] <= d2_segs_after_reg;
            pl_psn_adv[d2_slot_reg]    <= d2_psn_adv_reg;
        end
    end

    assign done_valid    = d2_valid_reg;
    assign done_slot     = d2_slot_reg;
    assign done_hit      = d2_hit_reg;
    assign done_err      = d2_err_reg;
    assign done_rsp_err  = d2_rsp_err_reg;
    assign done_len_err  = d2_len_err_reg;
    assign done_sge_off  = d2_off_reg;
    assign done_sge_idx  = d2_idx_reg;
    assign es_sge_addr   = pl_sge_addr[es_slot];
    assign es_sge_avail  = pl_sge_avail[es_slot];
    assign es_rem        = pl_rem[es_slot];
    assign es_fits       = pl_fits[es_slot];
    assign es_sq_more    = pl_sq_more[es_slot];
    assign es_segs_ok    = pl_segs_ok[es_slot];
    assign es_segs_after = pl_segs_after[es_slot];
    assign es_psn_adv    = pl_psn_adv[es_slot];

    wire unused_ok = &{1'b0, sge_addr[63:ADDR_W], s_wqe_rsp_tag[`OMR_DMA_TAG_W-1:SLOT_W], lane_sge,
        d1_rd_pkts[32:PSN_W]};

endmodule

`default_nettype wire
