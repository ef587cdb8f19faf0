// omr_place_align: the data side of a DMA scatter writer, shared by the responder's payload
// placement and the Read response placement. Jobs {discard, last piece of the payload, bytes}
// arrive in request order (s_job_*, a 4-entry queue). A discard job consumes the payload's beats
// up to s_data_last and writes nothing; a placement job packs its bytes from byte 0 of its first
// write beat: a piece that starts inside a payload beat is realigned from the held beat and the
// next one (two byte shifters), so a payload of one piece passes at one beat per cycle. A piece's
// own length decides its end; m_data_last marks its last beat. Payload beats are never consumed
// without a job.
// Handshakes: valid/ready; m_data_* is registered (skid buffer).
`default_nettype none
`include "omr_defs.vh"

module omr_place_align #(
    parameter integer DATA_W = 512
) (
    input  wire                      clk,
    input  wire                      rst,
    // Jobs in request order: {discard, last piece of the payload, bytes}
    input  wire                      s_job_valid,
    output wire                      s_job_ready,
    input  wire [`OMR_DMA_LEN_W+1:0] s_job_data,
    // Payload beats
    input  wire                      s_data_valid,
    output wire                      s_data_ready,
    input  wire [        DATA_W-1:0] s_data_data,
    input  wire                      s_data_last,
    // Write data to the DMA write client
    output wire                      m_data_valid,
    input  wire                      m_data_ready,
    output wire [        DATA_W-1:0] m_data_data,
    output wire                      m_data_last
);

    localparam integer LW = `OMR_DMA_LEN_W;
    localparam integer BB = DATA_W / 8;
    localparam integer OW = $clog2(BB);
    localparam integer JOB_W = 2 + LW;
    localparam [LW-1:0] BB_LEN = BB[LW-1:0];

    wire             job_valid;
    reg              job_pop;
    wire [JOB_W-1:0] job;
    wire [      2:0] unused_job_level;

    omr_fifo_sync #(
        .WIDTH(JOB_W),
        .DEPTH(4)
    ) u_job_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_job_valid),
        .s_ready(s_job_ready),
        .s_data (s_job_data),
        .m_valid(job_valid),
        .m_ready(job_pop),
        .m_data (job),
        .level  (unused_job_level)
    );

    wire j_discard = job[JOB_W-1];
    wire j_last = job[JOB_W-2];
    wire [LW-1:0] j_len = job[0+:LW];

    // hold: the rest of a beat that a piece ended inside, from byte offset o
    reg [DATA_W-1:0] hold_reg;
    reg hold_valid_reg;
    reg [OW-1:0] o_reg;
    reg [LW-1:0] jrem_reg;
    reg jbusy_reg;
    wire wdata_ready;

    wire [LW-1:0] cur_rem = jbusy_reg ? jrem_reg : j_len;
    wire j_final = (cur_rem <= BB_LEN);
    wire [OW:0] n = j_final ? cur_rem[OW:0] : BB_LEN[OW:0];
    wire [OW+1:0] e = {2'b00, o_reg} + {1'b0, n};
    wire e_over = (e > BB_LEN[OW+1:0]);
    wire e_full = (e == BB_LEN[OW+1:0]);
    wire need_in = !hold_valid_reg || e_over;
    wire place_job = job_valid && !j_discard;
    wire fire = place_job && (!need_in || s_data_valid) && wdata_ready;
    wire drop_beat = job_valid && j_discard && s_data_valid;
    wire [OW+3-1:0] sh_lo = {o_reg, 3'b000};
    wire [OW+3:0] sh_hi = {BB_LEN[OW:0], 3'b000} - {1'b0, o_reg, 3'b000};
    wire [DATA_W-1:0] out_data = hold_valid_reg ?
                                 ((hold_reg >> sh_lo) | (s_data_data << sh_hi)) : s_data_data;

    assign s_data_ready = (fire && need_in) || (job_valid && j_discard);

    always @* begin
        job_pop = 1'b0;
        if (fire && j_final) begin
            job_pop = 1'b1;
        end
        if (drop_beat && s_data_last) begin
            job_pop = 1'b1;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            hold_valid_reg <= 1'b0;
            o_reg          <= {OW{1'b0}};
            jbusy_reg      <= 1'b0;
        end else if (fire) begin
            jbusy_reg <= !j_final;
            if (j_final && j_last) begin
                // the packet ends here: whatever is left of the beat is past its payload
                hold_valid_reg <= 1'b0;
                o_reg          <= {OW{1'b0}};
            end else if (!hold_valid_reg) begin
                hold_valid_reg <= !e_full;
                o_reg          <= e_full ? {OW{1'b0}} : e[OW-1:0];
            end else if (e_over) begin
                o_reg <= e[OW-1:0];
            end else if (e_full) begin
                hold_valid_reg <= 1'b0;
                o_reg          <= {OW{1'b0}};
            end else begin
                o_reg <= e[OW-1:0];
            end
        end
    end

    always @(posedge clk) begin
        if (fire) begin
            jrem_reg <= cur_rem - BB_LEN;
            if (need_in) begin
                hold_reg <= s_data_data;
            end
        end
    end

    omr_skid_buffer #(
        .WIDTH(DATA_W + 1)
    ) u_data_slice (
        .clk    (clk),
        .rst    (rst),
        .s_valid(fire),
        .s_ready(wdata_ready),
        .s_data ({j_final, out_data}),
        .m_valid(m_data_valid),
        .m_ready(m_data_ready),
        .m_data ({m_data_last, m_data_data})
    );

    // A piece's own length decides its end; the payload's last flag is used for discards only
    wire unused_last = &{1'b0, s_data_last && fire};

endmodule

`default_nettype wire
