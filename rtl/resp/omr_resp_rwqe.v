// omr_resp_rwqe: receive-WQE slots of the responder and their fetch (DMA read client
// OMR_DMA_RD_RWQE). A pool of SLOTS slots, each holding one receive WQE while its message is
// open: the raw WQE in the SGE RAM (up to five 64-byte segments per slot), wr_id and the RQ
// index in the control RAM. Slots are handed out lowest free first and freed by s_free_*.
// Requests (s_fq_* from the processing pipeline, s_pf_* prefetches, which leave one slot free)
// take their slot at once and queue; up to 4 fetches are in flight: the WQE at RQ index idx is
// read as min(5, pi - idx) segments (pi: the RQ producer index the requester saw) from
// rq_base + 64 * (idx mod 2^log), in two requests when the ring wraps inside them, and the
// lengths of SGEs 0 .. nsge-1 are summed as the beats land (in request order). Two cycles after
// the last beat the slot is ready, with nseg, the sum and err (an error response; nseg 0, above
// 5 or above the segments read; nsge above 16 or past the segments read), read on s_q_*/m_q_*;
// s_rel_* frees it.
// SGE read (s_sg_*): SGE idx of a slot, address and length the cycle after s_sg_rd_en.
// Control read (s_ct_*): wr_id and RQ index of a slot, the cycle after s_ct_rd_en.
// Message position of a slot (s_mp_*: the bytes of its Send message accepted in order, set by
// the first packet's action, advanced by each later one) and its buffer size, read on s_b_* by
// the request checks and on s_sg_slot by the placement (combinational, per-slot registers).
// Latency: request at the queue head to the first read request 3 cycles; last beat to ready 2.
// Handshakes: valid/ready on s_fq and the DMA request; read data is always accepted.
`default_nettype none
`include "omr_defs.vh"

module omr_resp_rwqe #(
    parameter integer DATA_W = 512,
    parameter integer SLOTS  = 16
) (
    // Clock and reset
    input  wire                      clk,
    input  wire                      rst,
    // Fetch request of the processing pipeline (first) and prefetch at context arrival; an
    // accepted request takes the slot on m_fq_slot
    input  wire                      s_fq_valid,
    output wire                      s_fq_ready,
    input  wire [   `OMR_ADDR_W-1:0] s_fq_base,
    input  wire [               3:0] s_fq_log,
    input  wire [`OMR_SEG_IDX_W-1:0] s_fq_idx,
    input  wire [`OMR_SEG_IDX_W-1:0] s_fq_pi,
    input  wire                      s_pf_valid,
    output wire                      s_pf_ready,
    input  wire [   `OMR_ADDR_W-1:0] s_pf_base,
    input  wire [               3:0] s_pf_log,
    input  wire [`OMR_SEG_IDX_W-1:0] s_pf_idx,
    input  wire [`OMR_SEG_IDX_W-1:0] s_pf_pi,
    output wire [ $clog2(SLOTS)-1:0] m_fq_slot,
    // Fetch result of a slot (combinational)
    input  wire [ $clog2(SLOTS)-1:0] s_q_slot,
    output wire                      m_q_rdy,
    output wire [               2:0] m_q_nseg,
    output wire [              36:0] m_q_total,
    output wire                      m_q_err,
    // Release of a prefetched slot that was not used (freed once its fetch is done)
    input  wire                      s_rel_valid,
    input  wire [ $clog2(SLOTS)-1:0] s_rel_slot,
    // SGE read (placement)
    input  wire                      s_sg_rd_en,
    input  wire [ $clog2(SLOTS)-1:0] s_sg_slot,
    input  wire [               3:0] s_sg_idx,
    output wire [   `OMR_ADDR_W-1:0] m_sg_addr,
    output wire [              31:0] m_sg_len,
    output wire [              36:0] m_sg_total,
    // Message position: update at retire (a Send action) and read by the request checks
    input  wire                      s_mp_valid,
    input  wire [ $clog2(SLOTS)-1:0] s_mp_slot,
    input  wire                      s_mp_first,
    input  wire [`OMR_DMA_LEN_W-1:0] s_mp_len,
    input  wire [ $clog2(SLOTS)-1:0] s_b_slot,
    output wire [              36:0] m_b_pos,
    output wire [              36:0] m_b_total,
    // Control read (completion)
    input  wire                      s_ct_rd_en,
    input  wire [ $clog2(SLOTS)-1:0] s_ct_slot,
    output wire [              63:0] m_ct_wr_id,
    output wire [`OMR_SEG_IDX_W-1:0] m_ct_wqe_idx,
    // Slot release
    input  wire                      s_free_valid,
    input  wire [ $clog2(SLOTS)-1:0] s_free_slot,
    // DMA read client: request
    output wire                      m_rd_req_valid,
    input  wire                      m_rd_req_ready,
    output wire [   `OMR_ADDR_W-1:0] m_rd_req_addr,
    output wire [`OMR_DMA_LEN_W-1:0] m_rd_req_len,
    output wire [`OMR_DMA_TAG_W-1:0] m_rd_req_tag,
    // DMA read client: packed data in request order
    input  wire                      s_rd_data_valid,
    output wire                      s_rd_data_ready,
    input  wire [        DATA_W-1:0] s_rd_data_data,
    input  wire                      s_rd_data_last,
    input  wire [`OMR_DMA_TAG_W-1:0] s_rd_data_tag,
    input  wire                      s_rd_data_err
);

    localparam integer SW = $clog2(SLOTS);
    localparam integer BB = DATA_W / 8;
    // 128-bit chunks per beat; a WQE is 20 chunks: control 0-1, SGE k at chunk 2 + k
    localparam integer CPB = DATA_W / `OMR_SGE_W;
    localparam integer CPB_W = (CPB > 1) ? $clog2(CPB) : 1;
    localparam integer WQE_BYTES = `OMR_WQE_MAX_SEG * `OMR_SEG_BYTES;
    localparam integer NB = WQE_BYTES / BB;
    localparam integer ROW_W = $clog2(NB);
    // Beats per 64-byte segment, as a power of two
    localparam integer SEG_BEATS_LOG = $clog2(`OMR_SEG_BYTES / BB);
    localparam integer CT_W = 64 + `OMR_SEG_IDX_W;
    localparam [2:0] MAX_SEG = `OMR_WQE_MAX_SEG;
    localparam [7:0] MAX_SGE = `OMR_WQE_MAX_SGE;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((DATA_W != 128) && (DATA_W != 256) && (DATA_W != 512)) begin : g_bad_data_w
            omr_param_error_resp_rwqe_data_w u_error ();
        end
        if ((SLOTS < 2) || (SLOTS > (1 << `OMR_RWQE_SLOT_W)) || ((SLOTS & (SLOTS - 1)) != 0))
        begin : g_bad_slots
            omr_param_error_resp_rwqe_slots u_error ();
        end
    endgenerate

    // Fetch state used by the slot bookkeeping below (declared here, driven further down)
    reg              done_reg;  // the current fetch is done (single-cycle pulse)
    reg  [     36:0] total_reg;
    reg              err_reg;
    reg  [   SW-1:0] slot_reg;
    wire [      7:0] nseg_f;
    wire             bad_wqe;
    // Results of the fetch whose sum completes with done_reg (the fetch's last beat landed
    // three cycles before)
    reg  [   SW-1:0] fin_slot_reg;
    reg  [     15:0] fin_idx_reg;
    reg  [     63:0] fin_wrid_reg;
    reg  [      2:0] fin_nseg_reg;
    reg              fin_bad_reg;
    reg              fin_err_reg;

    // ---------------------------------------------------------------------------------------------
    // Free slots
    // ---------------------------------------------------------------------------------------------
    reg  [SLOTS-1:0] free_reg;
    reg  [SLOTS-1:0] free_next;
    reg              busy_reg;
    wire             any_free;
    wire [   SW-1:0] alloc_slot;
    wire [SLOTS-1:0] unused_alloc_onehot;

    omr_prio_enc #(
        .N        (SLOTS),
        .MSB_FIRST(0)
    ) u_alloc (
        .in        (free_reg),
        .out_valid (any_free),
        .out_idx   (alloc_slot),
        .out_onehot(unused_alloc_onehot)
    );

    // Requests wait in a queue with their slot; the fetches run one at a time
    localparam integer RQ_W = SW + `OMR_ADDR_W + 4 + 2 * `OMR_SEG_IDX_W;

    wire             rq_ready;
    wire             rq_valid;
    wire [ RQ_W-1:0] rq_out;
    wire             rq_pop;
    wire             infl_ready;
    wire [      2:0] unused_rq_level;
    // A prefetch leaves at least one slot for the pipeline's own requests
    wire             two_free = (free_reg & (free_reg - 1'b1)) != {SLOTS{1'b0}};
    wire             fq_take = s_fq_valid && s_fq_ready;
    wire             pf_take = s_pf_valid && s_pf_ready;
    wire             take = fq_take || pf_take;
    reg  [SLOTS-1:0] rdy_reg;  // the slot's fetch is done
    reg  [SLOTS-1:0] fod_reg;  // released while fetching: free when done
    reg  [      2:0] r_nseg_reg                                                 [0:SLOTS-1];
    reg  [     36:0] r_total_reg                                                [0:SLOTS-1];
    reg  [SLOTS-1:0] r_err_reg;

    assign s_fq_ready = rq_ready && any_free;
    assign s_pf_ready = rq_ready && two_free && !s_fq_valid;
    assign m_fq_slot  = alloc_slot;

    omr_fifo_sync #(
        .WIDTH(RQ_W),
        .DEPTH(4)
    ) u_rq_fifo (
        .clk(clk),
        .rst(rst),
        .s_valid(take),
        .s_ready(rq_ready),
        .s_data (fq_take ? {alloc_slot, s_fq_base, s_fq_log, s_fq_idx, s_fq_pi} :
                           {alloc_slot, s_pf_base, s_pf_log, s_pf_idx, s_pf_pi}),
        .m_valid(rq_valid),
        .m_ready(rq_pop),
        .m_data(rq_out),
        .level(unused_rq_level)
    );

    assign rq_pop = rq_valid && !busy_reg && infl_ready;

    wire rel_now = s_rel_valid && rdy_reg[s_rel_slot];

    always @* begin
        free_next = free_reg;
        if (take) begin
            free_next[alloc_slot] = 1'b0;
        end
        if (s_free_valid) begin
            free_next[s_free_slot] = 1'b1;
        end
        if (rel_now) begin
            free_next[s_rel_slot] = 1'b1;
        end
        if (done_reg && fod_reg[fin_slot_reg]) begin
            free_next[fin_slot_reg] = 1'b1;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            rdy_reg <= {SLOTS{1'b0}};
            fod_reg <= {SLOTS{1'b0}};
        end else begin
            if (take) begin
                rdy_reg[alloc_slot] <= 1'b0;
                fod_reg[alloc_slot] <= 1'b0;
            end
            if (s_rel_valid && !rdy_reg[s_rel_slot]) begin
                fod_reg[s_rel_slot] <= 1'b1;
            end
            if (done_reg) begin
                rdy_reg[fin_slot_reg] <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (done_reg) begin
            r_nseg_reg[fin_slot_reg]  <= fin_nseg_reg;
            r_total_reg[fin_slot_reg] <= total_reg;
            r_err_reg[fin_slot_reg]   <= fin_err_reg || fin_bad_reg;
        end
    end

    // Message position: the first packet's payload, then each later packet's added (the request
    // checks keep it within the buffer size, so it never wraps)
    reg  [36:0] mp_reg                                              [0:SLOTS-1];
    wire [36:0] mp_len = {{(37 - `OMR_DMA_LEN_W) {1'b0}}, s_mp_len};

    always @(posedge clk) begin
        if (s_mp_valid) begin
            mp_reg[s_mp_slot] <= s_mp_first ? mp_len : (mp_reg[s_mp_slot] + mp_len);
        end
    end

    assign m_b_pos    = mp_reg[s_b_slot];
    assign m_b_total  = r_total_reg[s_b_slot];
    assign m_sg_total = r_total_reg[s_sg_slot];

    assign m_q_rdy    = rdy_reg[s_q_slot];
    assign m_q_nseg   = r_nseg_reg[s_q_slot];
    assign m_q_total  = r_total_reg[s_q_slot];
    assign m_q_err    = r_err_reg[s_q_slot];

    // ---------------------------------------------------------------------------------------------
    // Read requests: segments at the ring position, then the wrapped rest from the ring start
    // ---------------------------------------------------------------------------------------------
    localparam [1:0] ST_IDLE = 2'd0;
    localparam [1:0] ST_REQ1 = 2'd1;
    localparam [1:0] ST_REQ2 = 2'd2;

    reg [1:0] st_reg;
    reg [1:0] st_next;
    reg [1:0] calc_reg;  // 1: the request fields below are being computed
    reg [`OMR_ADDR_W-1:0] base_reg;
    reg [3:0] log_reg;
    reg [`OMR_SEG_IDX_W-1:0] idx_reg;
    reg [`OMR_SEG_IDX_W-1:0] pos_reg;
    reg [2:0] nread_reg;  // segments of the fetch (1 .. 5)
    reg [2:0] seg1_reg;  // segments read at the position (1 .. nread)
    reg [`OMR_ADDR_W-1:0] addr1_reg;

    // Segments read: those posted from the WQE's index (rq_pi - idx, at most 5), so a WQE posted
    // last is read without the segments after it. A posted WQE never extends past rq_pi (the
    // doorbell follows the whole WQE); the requester asks only when idx != rq_pi (0 reads 5).
    wire [`OMR_SEG_IDX_W-1:0] pop_pi = rq_out[0+:`OMR_SEG_IDX_W];
    wire [`OMR_SEG_IDX_W-1:0] pop_idx = rq_out[`OMR_SEG_IDX_W+:`OMR_SEG_IDX_W];
    wire [`OMR_SEG_IDX_W-1:0] pop_avail = pop_pi - pop_idx;
    wire pop_few = (pop_avail != {`OMR_SEG_IDX_W{1'b0}}) &&
                   (pop_avail < {{(`OMR_SEG_IDX_W - 3) {1'b0}}, MAX_SEG});
    wire [2:0] pop_nread = pop_few ? pop_avail[2:0] : MAX_SEG;

    wire [`OMR_SEG_IDX_W:0] ring_size = {{`OMR_SEG_IDX_W{1'b0}}, 1'b1} << log_reg;
    wire [`OMR_SEG_IDX_W:0] room = ring_size - {1'b0, pos_reg};
    wire [2:0] seg1 = (room < {{(`OMR_SEG_IDX_W - 2) {1'b0}}, nread_reg}) ? room[2:0] : nread_reg;
    wire [2:0] seg2 = nread_reg - seg1_reg;
    wire [`OMR_SEG_IDX_W-1:0] pos_mask = ring_size[`OMR_SEG_IDX_W-1:0] - 1'b1;

    always @* begin
        st_next = st_reg;
        case (st_reg)
            ST_IDLE: begin
                if (calc_reg == 2'd2) begin
                    st_next = ST_REQ1;
                end
            end
            ST_REQ1: begin
                if (m_rd_req_ready) begin
                    st_next = (seg1_reg == nread_reg) ? ST_IDLE : ST_REQ2;
                end
            end
            default: begin
                if (m_rd_req_ready) begin
                    st_next = ST_IDLE;
                end
            end
        endcase
    end

    always @(posedge clk) begin
        if (rst) begin
            free_reg <= {SLOTS{1'b1}};
            busy_reg <= 1'b0;
            st_reg   <= ST_IDLE;
            calc_reg <= 2'd0;
        end else begin
            free_reg <= free_next;
            st_reg   <= st_next;
            if (rq_pop) begin
                busy_reg <= 1'b1;
                calc_reg <= 2'd1;
            end else if (calc_reg == 2'd1) begin
                calc_reg <= 2'd2;
            end else begin
                calc_reg <= 2'd0;
            end
            // The issue side is free once the fetch's last read request is accepted; the beats
            // of several fetches may be in flight behind it
            if ((st_reg != ST_IDLE) && (st_next == ST_IDLE)) begin
                busy_reg <= 1'b0;
            end
        end
    end

    // Position and sizes: accept -> position (calc 1) -> first request fields (calc 2)
    always @(posedge clk) begin
        if (rq_pop) begin
            {slot_reg, base_reg, log_reg, idx_reg} <= rq_out[RQ_W-1:`OMR_SEG_IDX_W];
            nread_reg                              <= pop_nread;
        end
        if (calc_reg == 2'd1) begin
            pos_reg <= idx_reg & pos_mask;
        end
        if (calc_reg == 2'd2) begin
            seg1_reg  <= seg1;
            addr1_reg <= base_reg + {{(`OMR_ADDR_W - `OMR_SEG_IDX_W - 6) {1'b0}}, pos_reg, 6'd0};
        end
    end

    wire req2 = (st_reg == ST_REQ2);

    assign m_rd_req_valid = (st_reg == ST_REQ1) || req2;
    assign m_rd_req_addr  = req2 ? base_reg : addr1_reg;
    assign m_rd_req_len   = {{(`OMR_DMA_LEN_W - 9) {1'b0}}, (req2 ? seg2 : seg1_reg), 6'd0};
    assign m_rd_req_tag   = {{(`OMR_DMA_TAG_W - SW) {1'b0}}, slot_reg};

    // ---------------------------------------------------------------------------------------------
    // Read data: beats into the SGE RAM, control fields, SGE length sum
    // ---------------------------------------------------------------------------------------------
    reg  [         ROW_W-1:0] bcnt_reg;
    reg  [             255:0] ctrl_reg;
    wire                      beat = s_rd_data_valid;
    wire                      beat_first = beat && (bcnt_reg == {ROW_W{1'b0}});
    // Fetches in flight, in request order (the data returns in that order): slot, RQ index and
    // segments read
    wire [            SW-1:0] infl_slot;
    wire [`OMR_SEG_IDX_W-1:0] infl_idx;
    wire [               2:0] infl_nread;
    reg  [            SW-1:0] d_slot_reg;
    reg  [`OMR_SEG_IDX_W-1:0] d_idx_reg;
    reg  [               2:0] d_nread_reg;
    wire                      bcnt_zero = (bcnt_reg == {ROW_W{1'b0}});
    wire [            SW-1:0] beat_slot = bcnt_zero ? infl_slot : d_slot_reg;
    wire [`OMR_SEG_IDX_W-1:0] beat_idx = bcnt_zero ? infl_idx : d_idx_reg;
    wire [               2:0] beat_nread = bcnt_zero ? infl_nread : d_nread_reg;
    // Last beat of the fetch: nread segments of SEG_BEATS beats
    wire [               7:0] beat_end = ({5'd0, beat_nread} << SEG_BEATS_LOG) - 8'd1;
    wire                      beat_last = beat && (bcnt_reg == beat_end[ROW_W-1:0]);
    wire                      unused_infl_valid;
    wire [               2:0] unused_infl_level;

    omr_fifo_sync #(
        .WIDTH(SW + `OMR_SEG_IDX_W + 3),
        .DEPTH(4)
    ) u_infl_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(rq_pop),
        .s_ready(infl_ready),
        .s_data ({rq_out[2*`OMR_SEG_IDX_W+4+`OMR_ADDR_W+:SW], pop_idx, pop_nread}),
        .m_valid(unused_infl_valid),
        .m_ready(beat_first),
        .m_data ({infl_slot, infl_idx, infl_nread}),
        .level  (unused_infl_level)
    );

    // The WQE's control fields as of this beat: a one-beat fetch (one segment at 512 bits) has
    // them only on the beat itself
    wire [255:0] ctrl_cur;
    wire         err_cur = (!beat_first && err_reg) || s_rd_data_err;
    // SGEs held by the segments read: 2 in the control segment, 4 in each further one
    wire [  7:0] sge_cap = {3'd0, beat_nread, 2'd0} - 8'd2;
    wire [  7:0] nseg_c = ctrl_cur[`OMR_WQE_NSEG_LSB+:8];
    wire [  7:0] nsge_c = ctrl_cur[`OMR_WQE_NSGE_LSB+:8];
    // Besides a malformed WQE: one that extends past the segments posted, or whose SGEs do
    // not all lie in the segments read
    wire         bad_read = (nseg_c > {5'd0, beat_nread}) || (nsge_c > sge_cap);

    always @(posedge clk) begin
        if (beat_first) begin
            d_slot_reg  <= infl_slot;
            d_idx_reg   <= infl_idx;
            d_nread_reg <= infl_nread;
        end
    end

    assign s_rd_data_ready = 1'b1;

    always @(posedge clk) begin
        if (rst) begin
            bcnt_reg <= {ROW_W{1'b0}};
        end else if (beat) begin
            bcnt_reg <= beat_last ? {ROW_W{1'b0}} : (bcnt_reg + 1'b1);
        end
    end

    // Control segment bytes 0..31 (opcode .. wr_id), from the first beat or beats
    genvar gb;
    generate
        if (BB >= 32) begin : g_ctrl_one
            always @(posedge clk) begin
                if (beat && (bcnt_reg == {ROW_W{1'b0}})) begin
                    ctrl_reg <= s_rd_data_data[255:0];
                end
            end
            assign ctrl_cur = bcnt_zero ? s_rd_data_data[255:0] : ctrl_reg;
        end else begin : g_ctrl_many
            // A fetch has at least one segment, four or more beats: the control fields are
            // complete before its last beat
            assign ctrl_cur = ctrl_reg;
            for (gb = 0; gb < 32 / BB; gb = gb + 1) begin : g_part
                always @(posedge clk) begin
                    if (beat && (bcnt_reg == gb)) begin
                        ctrl_reg[gb*DATA_W+:DATA_W] <= s_rd_data_data;
                    end
                end
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (beat_first) begin
            err_reg <= s_rd_data_err;
        end else if (beat && s_rd_data_err) begin
            err_reg <= 1'b1;
        end
    end

    // Length sum: the beat is registered, its lanes masked and added (two adder levels), then
    // accumulated
    reg [DATA_W-1:0] rb_reg;
    reg [ROW_W-1:0] rb_k_reg;
    reg rb_valid_reg;
    reg rb_last_reg;
    reg rb_first_reg;
    reg [7:0] rb_nsge_reg;  // nsge of the beat's own WQE (the next WQE's beats may follow)
    reg [36:0] part_reg;
    reg part_valid_reg;
    reg part_last_reg;
    reg part_first_reg;
    wire [7:0] nsge_use = (rb_nsge_reg > MAX_SGE) ? MAX_SGE : rb_nsge_reg;
    reg [36:0] part_sum;
    integer l;

    always @* begin
        part_sum = 37'd0;
        for (l = 0; l < CPB; l = l + 1) begin
            // chunk c = k * CPB + l is SGE c - 2
            if (((rb_k_reg * CPB + l) >= 2) && ((rb_k_reg * CPB + l - 2) < nsge_use)) begin
                part_sum = part_sum + {5'd0, rb_reg[l*`OMR_SGE_W+`OMR_SGE_LEN_LSB+:32]};
            end
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            rb_valid_reg   <= 1'b0;
            part_valid_reg <= 1'b0;
            done_reg       <= 1'b0;
        end else begin
            rb_valid_reg   <= beat;
            part_valid_reg <= rb_valid_reg;
            done_reg       <= part_valid_reg && part_last_reg;
        end
    end

    always @(posedge clk) begin
        if (beat) begin
            rb_reg <= s_rd_data_data;
            rb_k_reg <= bcnt_reg;
            rb_last_reg <= beat_last;
            rb_first_reg <= beat_first;
            rb_nsge_reg <= beat_first ? s_rd_data_data[`OMR_WQE_NSGE_LSB+:8] :
                                        ctrl_reg[`OMR_WQE_NSGE_LSB+:8];
        end
        if (rb_valid_reg) begin
            part_reg       <= part_sum;
            part_last_reg  <= rb_last_reg;
            part_first_reg <= rb_first_reg;
        end
        if (part_valid_reg) begin
            total_reg <= part_first_reg ? part_reg : (total_reg + part_reg);
        end
    end

    assign nseg_f  = nseg_c;
    assign bad_wqe = (nseg_f == 8'd0) || (nseg_f > {5'd0, MAX_SEG}) || (nsge_c > MAX_SGE);


    // The results travel beside the length sum (rb, part stages): a fetch can be one beat long
    // (one segment at 512 bits), so the next fetch's last beat may land while a fetch's sum is
    // still being added
    localparam integer FIN_W = SW + `OMR_SEG_IDX_W + 64 + 3 + 2;
    reg [FIN_W-1:0] lb_fin_reg;  // at the last beat
    reg [FIN_W-1:0] rb_fin_reg;  // beside rb_reg

    always @(posedge clk) begin
        if (beat_last) begin
            lb_fin_reg <= {
                beat_slot,
                beat_idx,
                ctrl_cur[`OMR_WQE_WRID_LSB+:64],
                ctrl_cur[`OMR_WQE_NSEG_LSB+:3],
                bad_wqe || bad_read,
                err_cur
            };
        end
        if (rb_valid_reg && rb_last_reg) begin
            rb_fin_reg <= lb_fin_reg;
        end
        if (part_valid_reg && part_last_reg) begin
            {fin_slot_reg, fin_idx_reg, fin_wrid_reg, fin_nseg_reg, fin_bad_reg, fin_err_reg} <=
                rb_fin_reg;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // SGE RAM: raw beats, row = beat of the slot's WQE
    // ---------------------------------------------------------------------------------------------
    wire [DATA_W-1:0] sg_raw;
    reg  [ CPB_W-1:0] sg_lane_reg;
    wire [       4:0] sg_chunk = {1'b0, s_sg_idx} + 5'd2;
    wire [ ROW_W-1:0] sg_row;
    wire [ CPB_W-1:0] sg_lane;

    generate
        if (CPB > 1) begin : g_lanes
            wire [4:0] row_full = sg_chunk >> CPB_W;
            // a chunk index below 20 leaves the row's high bits zero
            wire       unused_row = &{1'b0, row_full};
            assign sg_row  = row_full[ROW_W-1:0];
            assign sg_lane = sg_chunk[CPB_W-1:0];
        end else begin : g_one_lane
            assign sg_row  = sg_chunk[ROW_W-1:0];
            assign sg_lane = 1'b0;
        end
    endgenerate

    always @(posedge clk) begin
        if (s_sg_rd_en) begin
            sg_lane_reg <= sg_lane;
        end
    end

    omr_ram_1r1w #(
        .WIDTH(DATA_W),
        .DEPTH(SLOTS << ROW_W)
    ) u_sge_ram (
        .clk    (clk),
        .wr_en  (beat),
        .wr_addr({beat_slot, bcnt_reg}),
        .wr_data(s_rd_data_data),
        .rd_en  (s_sg_rd_en),
        .rd_addr({s_sg_slot, sg_row}),
        .rd_data(sg_raw)
    );

    wire [`OMR_SGE_W-1:0] sg_sel = sg_raw[sg_lane_reg*`OMR_SGE_W+:`OMR_SGE_W];

    assign m_sg_addr = sg_sel[`OMR_SGE_ADDR_LSB+:`OMR_ADDR_W];
    assign m_sg_len  = sg_sel[`OMR_SGE_LEN_LSB+:32];

    // ---------------------------------------------------------------------------------------------
    // Control RAM: wr_id and RQ index, written when the fetch is done
    // ---------------------------------------------------------------------------------------------
    wire [CT_W-1:0] ct_out;

    omr_ram_1r1w #(
        .WIDTH(CT_W),
        .DEPTH(SLOTS)
    ) u_ctrl_ram (
        .clk    (clk),
        .wr_en  (done_reg),
        .wr_addr(fin_slot_reg),
        .wr_data({fin_wrid_reg, fin_idx_reg}),
        .rd_en  (s_ct_rd_en),
        .rd_addr(s_ct_slot),
        .rd_data(ct_out)
    );

    assign m_ct_wr_id   = ct_out[`OMR_SEG_IDX_W+:64];
    assign m_ct_wqe_idx = ct_out[0+:`OMR_SEG_IDX_W];

    // Fields of the WQE the responder does not use: opcode, flags, length, raddr, rkey, imm; the
    // data tag and last flag (data comes in request order, counted by beats); SGE keys and
    // address bits 63:48 (no key unit yet)
    wire unused_rd = &{1'b0, s_rd_data_tag, s_rd_data_last, ctrl_cur[191:32], ctrl_cur[15:0],
                       sg_sel[127:80], sg_sel[63:48], beat_end[7:ROW_W]};

endmodule

`default_nettype wire
