// omr_txb_writer: builds each frame's message (32-byte transport header, then the payload
// gathered from its slices) as packed beats (message byte i at lane i mod DATA_W/8), writes them
// to the frame's packet-buffer lines, and streams them into omr_crc32 and omr_csum_tree; the UDP
// checksum is completed by omr_txb_csum_final and the result (checksum, CRC, gather error) goes
// to the frame queue of the frame's class. Two job queues, one per class, each served in its
// admission order, which is also the order of its class's DMA gather data (requests on rd_data,
// read responses on rsp_rd_data). At a message boundary the writer starts a read-response job
// whose first gather beat is there (or that has no payload) before any request job, else a
// request job whose first beat is there, so a read response waits at most for the request
// message being written, and a job never holds the writer while its gather data is still away.
// Merge: each input (a header chunk, or a gather beat of n bytes; a slice's last beat has
// (tag[LBB-1:0] + 1) bytes) is rotated up by the fill position and merged below it with the
// bytes held; a full beat goes out and the remainder is held. When a message's last input leaves
// bytes held after a full beat, a flush cycle emits them (gather data is not accepted then).
// Bytes past the message end in its last beat are zero (the emitter ORs beats together).
// A job whose gather was cut (its frame ended by a QP notice, the frame ring) ends after the data
// of the slice reads issued for it: no data when none was issued.
// Handshakes: job valid/ready per class (ready = taken), rd_data valid/ready per class.
// Latency: input to buffer write 1 cycle; last beat to result CRC LATENCY + 4 cycles.
`default_nettype none
`include "omr_defs.vh"

module omr_txb_writer #(
    parameter integer DATA_W      = 512,
    parameter integer LINE_W      = 9,
    parameter integer TOTAL_LINES = 512,
    parameter integer REQ_LINES   = 384,
    parameter integer CUT_K_W     = 5
) (
    // Clock and reset
    input  wire                        clk,
    input  wire                        rst,
    // Request jobs in admission order
    input  wire                        s_job_valid,
    output wire                        s_job_ready,
    input  wire [          LINE_W-1:0] s_job_line,
    input  wire                        s_job_has_data,
    input  wire [8*`OMR_BTH_BYTES-1:0] s_job_bth,
    input  wire [                15:0] s_job_hdr_sum,
    input  wire                        s_job_p0,
    // The head request job's gather was stopped before any read (its frame was ended)
    input  wire                        s_job_cut0,
    // Read-response jobs in admission order
    input  wire                        s_rjob_valid,
    output wire                        s_rjob_ready,
    input  wire [          LINE_W-1:0] s_rjob_line,
    input  wire                        s_rjob_has_data,
    input  wire [8*`OMR_BTH_BYTES-1:0] s_rjob_bth,
    input  wire [                15:0] s_rjob_hdr_sum,
    input  wire                        s_rjob_p0,
    input  wire                        s_rjob_cut0,
    // The current job of each class: its gather was stopped after cut_k slice reads
    input  wire                        s_cut_req,
    input  wire [         CUT_K_W-1:0] s_cut_req_k,
    input  wire                        s_cut_rsp,
    input  wire [         CUT_K_W-1:0] s_cut_rsp_k,
    // DMA gather data of requests (packed per slice)
    input  wire                        s_rd_data_valid,
    output wire                        s_rd_data_ready,
    input  wire [          DATA_W-1:0] s_rd_data_data,
    input  wire                        s_rd_data_last,
    input  wire [  `OMR_DMA_TAG_W-1:0] s_rd_data_tag,
    input  wire                        s_rd_data_err,
    // DMA gather data of read responses (packed per slice)
    input  wire                        s_rsp_rd_data_valid,
    output wire                        s_rsp_rd_data_ready,
    input  wire [          DATA_W-1:0] s_rsp_rd_data_data,
    input  wire                        s_rsp_rd_data_last,
    input  wire [  `OMR_DMA_TAG_W-1:0] s_rsp_rd_data_tag,
    input  wire                        s_rsp_rd_data_err,
    // Packet-buffer write port
    output wire                        m_buf_wr_en,
    output wire [          LINE_W-1:0] m_buf_wr_addr,
    output wire [          DATA_W-1:0] m_buf_wr_data,
    // Frame result to the frame queues (no backpressure: credits)
    output wire                        m_res_valid,
    output wire                        m_res_rsp,
    output wire [                15:0] m_res_udp_csum,
    output wire [                31:0] m_res_crc,
    output wire                        m_res_err
);

    localparam integer BB = DATA_W / 8;
    localparam integer LBB = $clog2(BB);
    localparam integer BTH_B = `OMR_BTH_BYTES;
    localparam integer BTH_BEATS = (BTH_B + BB - 1) / BB;
    localparam integer BTH_N_I = (BTH_B < BB) ? BTH_B : BB;
    localparam [LBB:0] BTH_N = BTH_N_I[LBB:0];
    localparam [LBB:0] FULL_N = BB[LBB:0];
    localparam integer BTH_LAST_I = BTH_BEATS - 1;
    localparam [1:0] BTH_LAST_IDX = BTH_LAST_I[1:0];
    localparam [LINE_W-1:0] REQ_FIRST = {LINE_W{1'b0}};
    localparam integer REQ_LAST_I = REQ_LINES - 1;
    localparam integer RSP_LAST_I = TOTAL_LINES - 1;
    localparam [LINE_W-1:0] REQ_LAST = REQ_LAST_I[LINE_W-1:0];
    localparam [LINE_W-1:0] RSP_FIRST = REQ_LINES[LINE_W-1:0];
    localparam [LINE_W-1:0] RSP_LAST = RSP_LAST_I[LINE_W-1:0];
    localparam [1:0] ST_IDLE = 2'd0;
    localparam [1:0] ST_BTH = 2'd1;  // further header chunks (DATA_W below 256 only)
    localparam [1:0] ST_DATA = 2'd2;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((DATA_W & (DATA_W - 1)) != 0 || DATA_W < 128 || LBB > 7) begin : g_bad_data_w
            omr_param_error_txb_writer_data_w u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Job state
    // ---------------------------------------------------------------------------------------------
    reg  [               1:0] st_reg;
    reg  [               1:0] st_next;
    reg                       job_rsp_reg;
    reg                       job_has_data_reg;
    reg  [       8*BTH_B-1:0] job_bth_reg;
    reg  [              15:0] job_hdr_sum_reg;
    reg                       job_p0_reg;
    reg  [               1:0] bth_idx_reg;
    reg                       flush_reg;
    reg  [       CUT_K_W-1:0] nsl_reg;  // slices of the current message taken

    // Job choice at a message boundary: a read response whose data has started to arrive (or
    // that has none, or whose gather was stopped before any read) first, then a request likewise
    wire                      rjob_data = s_rjob_has_data && !s_rjob_cut0;
    wire                      job_data = s_job_has_data && !s_job_cut0;
    wire                      at_boundary = (st_reg == ST_IDLE) && !flush_reg;
    wire                      rsp_go = s_rjob_valid && (!rjob_data || s_rsp_rd_data_valid);
    wire                      req_go = s_job_valid && (!job_data || s_rd_data_valid);
    wire                      start_rsp = at_boundary && rsp_go;
    wire                      start_req = at_boundary && !rsp_go && req_go;
    wire                      job_start = start_rsp || start_req;
    wire                      in_bth = job_start || (st_reg == ST_BTH);
    wire                      cur_rsp = job_start ? start_rsp : job_rsp_reg;
    // A cut message ends after the data of its cut_k slice reads: with its last beat when the
    // cut is known by then, else in a terminal cycle once that data is taken (cut_stop)
    wire                      cut = job_rsp_reg ? s_cut_rsp : s_cut_req;
    wire [       CUT_K_W-1:0] cut_k = job_rsp_reg ? s_cut_rsp_k : s_cut_req_k;
    wire                      cut_all = cut && (nsl_reg == cut_k);
    wire                      cut_stop = (st_reg == ST_DATA) && !flush_reg && cut_all;
    wire                      data_ok = (st_reg == ST_DATA) && !flush_reg && !cut_stop;
    // Gather data of the current job's class
    wire                      d_valid = cur_rsp ? s_rsp_rd_data_valid : s_rd_data_valid;
    wire [        DATA_W-1:0] d_data = cur_rsp ? s_rsp_rd_data_data : s_rd_data_data;
    wire                      d_last = cur_rsp ? s_rsp_rd_data_last : s_rd_data_last;
    wire [`OMR_DMA_TAG_W-1:0] d_tag = cur_rsp ? s_rsp_rd_data_tag : s_rd_data_tag;
    wire                      d_err = cur_rsp ? s_rsp_rd_data_err : s_rd_data_err;
    wire                      in_data = data_ok && d_valid;
    wire                      in_take = in_bth || in_data;
    wire                      new_has_data = start_rsp ? rjob_data : job_data;
    wire                      cur_has_data = job_start ? new_has_data : job_has_data_reg;
    wire [               1:0] cur_bth_idx = job_start ? 2'd0 : bth_idx_reg;
    wire                      bth_last_chunk = (cur_bth_idx == BTH_LAST_IDX);
    wire [        LINE_W-1:0] new_line = start_rsp ? s_rjob_line : s_job_line;
    wire [       8*BTH_B-1:0] new_bth = start_rsp ? s_rjob_bth : s_job_bth;
    wire [              15:0] new_hdr_sum = start_rsp ? s_rjob_hdr_sum : s_job_hdr_sum;
    wire                      new_p0 = start_rsp ? s_rjob_p0 : s_job_p0;

    assign s_job_ready         = start_req;
    assign s_rjob_ready        = start_rsp;
    assign s_rd_data_ready     = data_ok && !cur_rsp;
    assign s_rsp_rd_data_ready = data_ok && cur_rsp;

    // Header chunk: the whole header in the low lanes, or DATA_W-bit pieces of it
    wire [8*BTH_B-1:0] bth_src = job_start ? new_bth : job_bth_reg;
    wire [ DATA_W-1:0] bth_chunk;

    generate
        if (BTH_BEATS == 1) begin : g_bth_one
            assign bth_chunk = {{(DATA_W - 8 * BTH_B) {1'b0}}, bth_src};
        end else begin : g_bth_many
            assign bth_chunk = bth_src[cur_bth_idx*DATA_W+:DATA_W];
        end
    endgenerate

    // Input beat of this cycle
    wire [DATA_W-1:0] in_beat = in_bth ? bth_chunk : d_data;
    wire [LBB-1:0] rd_lbm1 = d_tag[LBB-1:0];
    wire [LBB:0] in_n = in_bth ? BTH_N : (d_last ? {1'b0, rd_lbm1} + 1'b1 : FULL_N);
    wire [CUT_K_W-1:0] nsl_inc = nsl_reg + 1'b1;
    wire in_last_msg = in_bth ? (bth_last_chunk && !cur_has_data) :
        (d_last && (d_tag[`OMR_DMA_TAG_W-1] || (cut && (nsl_inc == cut_k))));
    wire [`OMR_DMA_TAG_W-LBB-2:0] tag_mid_unused = d_tag[`OMR_DMA_TAG_W-2:LBB];

    always @* begin
        st_next = st_reg;
        if (job_start) begin
            if (BTH_BEATS > 1) begin
                st_next = ST_BTH;
            end else begin
                st_next = cur_has_data ? ST_DATA : ST_IDLE;
            end
        end else if ((st_reg == ST_BTH) && bth_last_chunk) begin
            st_next = cur_has_data ? ST_DATA : ST_IDLE;
        end else if ((in_data && in_last_msg) || cut_stop) begin
            st_next = ST_IDLE;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            st_reg      <= ST_IDLE;
            bth_idx_reg <= 2'd0;
        end else begin
            st_reg <= st_next;
            if (in_bth) begin
                bth_idx_reg <= cur_bth_idx + 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (job_start) begin
            nsl_reg <= {CUT_K_W{1'b0}};
        end else if (in_data && d_last) begin
            nsl_reg <= nsl_inc;
        end
    end

    always @(posedge clk) begin
        if (job_start) begin
            job_rsp_reg      <= start_rsp;
            job_has_data_reg <= new_has_data;
            job_bth_reg      <= new_bth;
            job_hdr_sum_reg  <= new_hdr_sum;
            job_p0_reg       <= new_p0;
        end
    end

    wire [      15:0] cur_hdr_sum = job_start ? new_hdr_sum : job_hdr_sum_reg;
    wire              cur_p0 = job_start ? new_p0 : job_p0_reg;

    // ---------------------------------------------------------------------------------------------
    // Merge
    // ---------------------------------------------------------------------------------------------
    reg  [   LBB-1:0] pos_reg;
    reg  [DATA_W-1:0] acc_reg;
    reg               first_pend_reg;  // the next output beat is the first of its message
    reg               err_reg;
    reg  [LINE_W-1:0] line_reg;

    wire [DATA_W-1:0] rot;

    omr_dma_byte_rotate #(
        .DATA_W(DATA_W),
        .LEFT  (1)
    ) u_rot (
        .amt(pos_reg),
        .in (in_beat),
        .out(rot)
    );

    wire [    BB-1:0] held_mask = ~({BB{1'b1}} << pos_reg);
    wire [DATA_W-1:0] comb;

    genvar k;
    generate
        for (k = 0; k < BB; k = k + 1) begin : g_lane
            assign comb[8*k+:8] = held_mask[k] ? acc_reg[8*k+:8] : rot[8*k+:8];
        end
    endgenerate

    wire [LBB:0] total = {1'b0, pos_reg} + in_n;
    wire full = total[LBB];
    wire [LBB-1:0] rem = total[LBB-1:0];

    // Output of this cycle: a flush or a cut message's terminal beat (the held bytes, at least
    // one: the CRC takes a last beat of 1 to DATA_W/8 bytes), a full beat, or a short last beat
    wire term = flush_reg || cut_stop;
    wire [LBB:0] term_n = (cut_stop && (pos_reg == {LBB{1'b0}})) ? {{LBB{1'b0}}, 1'b1} :
        {1'b0, pos_reg};
    wire out_valid = term || (in_take && (full || in_last_msg));
    wire out_last = term || (in_take && in_last_msg && (!full || (rem == {LBB{1'b0}})));
    wire [LBB:0] out_n = term ? term_n : (full ? FULL_N : total);
    wire [DATA_W-1:0] out_raw = term ? acc_reg : comb;
    wire [BB-1:0] out_keep = ~({BB{1'b1}} << out_n);
    wire [DATA_W-1:0] out_data;
    // Gather error of the current message (a new job starts clean in its first cycle)
    wire err_now = (err_reg && !job_start) || (in_data && d_err);

    generate
        for (k = 0; k < BB; k = k + 1) begin : g_keep
            assign out_data[8*k+:8] = out_raw[8*k+:8] & {8{out_keep[k]}};
        end
    endgenerate

    wire [LINE_W-1:0] out_line = job_start ? new_line : line_reg;
    wire [LINE_W-1:0] line_after = cur_rsp ?
        ((out_line == RSP_LAST) ? RSP_FIRST : out_line + 1'b1) :
        ((out_line == REQ_LAST) ? REQ_FIRST : out_line + 1'b1);

    always @(posedge clk) begin
        if (rst) begin
            flush_reg      <= 1'b0;
            first_pend_reg <= 1'b1;
            pos_reg        <= {LBB{1'b0}};
            err_reg        <= 1'b0;
        end else begin
            if (term) begin
                flush_reg <= 1'b0;
                pos_reg   <= {LBB{1'b0}};
            end else if (in_take) begin
                flush_reg <= in_last_msg && full && (rem != {LBB{1'b0}});
                pos_reg   <= (in_last_msg && !full) ? {LBB{1'b0}} : rem;
            end
            if (out_valid) begin
                first_pend_reg <= out_last;
            end
            err_reg <= err_now;
        end
    end

    // The held bytes: the rotated input (remainder after a full beat) or the merged beat
    always @(posedge clk) begin
        if (!flush_reg && in_take) begin
            acc_reg <= full ? rot : comb;
        end
    end

    always @(posedge clk) begin
        if (job_start && !out_valid) begin
            line_reg <= new_line;
        end else if (out_valid) begin
            line_reg <= line_after;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Output register: buffer write, CRC and checksum streams, frame info
    // ---------------------------------------------------------------------------------------------
    reg              o_valid_reg;
    reg [DATA_W-1:0] o_data_reg;
    reg [    BB-1:0] o_keep_reg;
    reg              o_first_reg;
    reg              o_last_reg;
    reg [LINE_W-1:0] o_line_reg;
    reg              o_rsp_reg;
    reg              o_err_reg;
    reg [      15:0] o_hdr_sum_reg;
    reg              o_p0_reg;

    always @(posedge clk) begin
        if (rst) begin
            o_valid_reg <= 1'b0;
        end else begin
            o_valid_reg <= out_valid;
        end
    end

    always @(posedge clk) begin
        if (out_valid) begin
            o_data_reg    <= out_data;
            o_keep_reg    <= out_keep;
            o_first_reg   <= first_pend_reg;
            o_last_reg    <= out_last;
            o_line_reg    <= out_line;
            o_rsp_reg     <= cur_rsp;
            o_err_reg     <= err_now;
            o_hdr_sum_reg <= cur_hdr_sum;
            o_p0_reg      <= cur_p0;
        end
    end

    assign m_buf_wr_en   = o_valid_reg;
    assign m_buf_wr_addr = o_line_reg;
    assign m_buf_wr_data = o_data_reg;

    wire        crc_valid;
    wire [31:0] crc;
    wire        sum_valid;
    wire [15:0] sum;

    omr_crc32 #(
        .DATA_W(DATA_W)
    ) u_crc (
        .clk    (clk),
        .rst    (rst),
        .s_valid(o_valid_reg),
        .s_first(o_first_reg),
        .s_last (o_last_reg),
        .s_data (o_data_reg),
        .s_keep (o_keep_reg),
        .m_valid(crc_valid),
        .m_crc  (crc)
    );

    omr_csum_tree #(
        .DATA_W(DATA_W)
    ) u_sum (
        .clk    (clk),
        .rst    (rst),
        .s_valid(o_valid_reg),
        .s_first(o_first_reg),
        .s_last (o_last_reg),
        .s_data (o_data_reg),
        .s_keep (o_keep_reg),
        .m_valid(sum_valid),
        .m_sum  (sum)
    );

    wire [1:0] res_side;

    omr_txb_csum_final #(
        .SIDE_W    (2),
        .JOIN_DEPTH(16)
    ) u_final (
        .clk           (clk),
        .rst           (rst),
        .s_info_valid  (o_valid_reg && o_last_reg),
        .s_info_hdr_sum(o_hdr_sum_reg),
        .s_info_p0     (o_p0_reg),
        .s_info_side   ({o_rsp_reg, o_err_reg}),
        .s_crc_valid   (crc_valid),
        .s_crc         (crc),
        .s_sum_valid   (sum_valid),
        .s_sum         (sum),
        .m_valid       (m_res_valid),
        .m_side        (res_side),
        .m_crc         (m_res_crc),
        .m_udp_csum    (m_res_udp_csum)
    );

    assign m_res_rsp = res_side[1];
    assign m_res_err = res_side[0];

endmodule

`default_nettype wire
