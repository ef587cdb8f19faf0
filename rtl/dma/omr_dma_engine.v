// omr_dma_engine: the block's AXI4 manager, shared by NUM_RD read clients (descriptor, context,
// gather) and NUM_WR write clients (context write-back, scatter, completion), ports as packed
// vectors (client i at [i*W +: W]). Reads: per-client burst splitting (INCR, <= RD_MAX_BURST,
// never across 4 KB), weighted arbitration, reorder-buffer space reserved at issue in a
// per-client partition of the RD_ROB_BYTES read reorder buffer, ARID = burst slot (out-of-order
// return), per-client in-order release and realignment to packed data (omr_dma_rd_path,
// omr_dma_rd_rob). Writes:
// weighted arbitration per request, realignment with strobes, 1 KB bursts, per-client responses
// in request order after all write responses (omr_dma_wr_path). SLVERR/DECERR reach the issuing
// client (rd_data err per beat, wr_rsp err per request); every beat is still carried.
// Latency: read request to AR 4 cycles, R beat to rd_data 5 cycles; write request to AW 4 cycles.
// Throughput: one AR, one R beat, one AW and one W beat per cycle.
// Handshakes: valid/ready on every client stream and AXI channel; rready and bready are always
// high (reads have reserved space; write records are updated one per cycle).
// Events evt[7:0]: see the DMA engine document.
`default_nettype none
`include "omr_defs.vh"

module omr_dma_engine #(
    parameter integer                DATA_W       = 512,
    parameter integer                AXI_RID_W    = 6,
    parameter integer                AXI_WID_W    = 5,
    parameter integer                MAX_RD_OUT   = 64,
    parameter integer                MAX_WR_OUT   = 32,
    parameter integer                RD_ROB_BYTES = 16384,
    parameter integer                NUM_RD       = `OMR_DMA_NUM_RD,
    parameter integer                NUM_WR       = `OMR_DMA_NUM_WR,
    // Reorder-buffer share of read client c at [5c +: 5], in sixteenths (sum 16): by default 2
    // each and the request gather 6 for six clients, descriptor 4, context 2, gather 10 for
    // three; omr_top passes its own (see the DMA engine document, reorder-buffer sizing)
    parameter         [NUM_RD*5-1:0] RD_SHARE     = `OMR_DMA_RD_SHARE_DFLT(NUM_RD),
    // Longest read burst in bytes (power of two, one beat to 1 KB): the memory returns a burst's
    // beats without interleaving, so it bounds how long one burst holds the R channel while
    // another client's data waits (omr_top: 1 KB at 512 bits, 256 B at 128 bits, 16 beats each)
    parameter integer                RD_MAX_BURST = 1024,
    // Client index counted by scatter_done_seq
    parameter integer                SCATTER_IDX  = `OMR_DMA_WR_SCATTER,
    // Arbitration weights, client c at [4c +: 4], 1..15: DRR quantum = weight x one 1 KB burst
    parameter         [NUM_RD*4-1:0] RD_WEIGHTS   = `OMR_DMA_RD_WEIGHTS_DFLT(NUM_RD),
    // (by default context write-back 1, scatter 2, completion 1, any further client 1)
    parameter         [NUM_WR*4-1:0] WR_WEIGHTS   = {{(NUM_WR - 2) {4'h1}}, 8'h21},
    // Read client c's requests all start at a beat boundary (bit c): its data needs no
    // realignment, and the client has no realignment hold register (omr_top: the clients whose
    // addresses are 64-byte aligned by the specification, OMR_DMA_RD_ALIGNED)
    parameter         [  NUM_RD-1:0] RD_ALIGNED   = {NUM_RD{1'b0}}
) (
    // Clock and reset
    input  wire                             clk,
    input  wire                             rst,
    // Read clients: requests
    input  wire [               NUM_RD-1:0] s_rd_req_valid,
    output wire [               NUM_RD-1:0] s_rd_req_ready,
    input  wire [   NUM_RD*`OMR_ADDR_W-1:0] s_rd_req_addr,
    input  wire [NUM_RD*`OMR_DMA_LEN_W-1:0] s_rd_req_len,
    input  wire [NUM_RD*`OMR_DMA_TAG_W-1:0] s_rd_req_tag,
    // Read clients: packed data in each client's request order
    output wire [               NUM_RD-1:0] m_rd_data_valid,
    input  wire [               NUM_RD-1:0] m_rd_data_ready,
    output wire [        NUM_RD*DATA_W-1:0] m_rd_data_data,
    output wire [               NUM_RD-1:0] m_rd_data_last,
    output wire [NUM_RD*`OMR_DMA_TAG_W-1:0] m_rd_data_tag,
    output wire [               NUM_RD-1:0] m_rd_data_err,
    // Write clients: requests
    input  wire [               NUM_WR-1:0] s_wr_req_valid,
    output wire [               NUM_WR-1:0] s_wr_req_ready,
    input  wire [   NUM_WR*`OMR_ADDR_W-1:0] s_wr_req_addr,
    input  wire [NUM_WR*`OMR_DMA_LEN_W-1:0] s_wr_req_len,
    input  wire [NUM_WR*`OMR_DMA_TAG_W-1:0] s_wr_req_tag,
    // Write clients: packed data in request order
    input  wire [               NUM_WR-1:0] s_wr_data_valid,
    output wire [               NUM_WR-1:0] s_wr_data_ready,
    input  wire [        NUM_WR*DATA_W-1:0] s_wr_data_data,
    input  wire [               NUM_WR-1:0] s_wr_data_last,
    // Write clients: one response per request, in request order
    output wire [               NUM_WR-1:0] m_wr_rsp_valid,
    input  wire [               NUM_WR-1:0] m_wr_rsp_ready,
    output wire [NUM_WR*`OMR_DMA_TAG_W-1:0] m_wr_rsp_tag,
    output wire [               NUM_WR-1:0] m_wr_rsp_err,
    // Completed scatter-client write requests, modulo 2^16, in request order
    output wire [                     15:0] scatter_done_seq,
    // AXI4 manager: write address channel
    output wire [            AXI_WID_W-1:0] m_axi_awid,
    output wire [          `OMR_ADDR_W-1:0] m_axi_awaddr,
    output wire [                      7:0] m_axi_awlen,
    output wire [                      2:0] m_axi_awsize,
    output wire [                      1:0] m_axi_awburst,
    output wire                             m_axi_awlock,
    output wire [                      3:0] m_axi_awcache,
    output wire [                      2:0] m_axi_awprot,
    output wire [                      3:0] m_axi_awqos,
    output wire                             m_axi_awvalid,
    input  wire                             m_axi_awready,
    // AXI4 manager: write data channel
    output wire [               DATA_W-1:0] m_axi_wdata,
    output wire [             DATA_W/8-1:0] m_axi_wstrb,
    output wire                             m_axi_wlast,
    output wire                             m_axi_wvalid,
    input  wire                             m_axi_wready,
    // AXI4 manager: write response channel
    input  wire [            AXI_WID_W-1:0] m_axi_bid,
    input  wire [                      1:0] m_axi_bresp,
    input  wire                             m_axi_bvalid,
    output wire                             m_axi_bready,
    // AXI4 manager: read address channel
    output wire [            AXI_RID_W-1:0] m_axi_arid,
    output wire [          `OMR_ADDR_W-1:0] m_axi_araddr,
    output wire [                      7:0] m_axi_arlen,
    output wire [                      2:0] m_axi_arsize,
    output wire [                      1:0] m_axi_arburst,
    output wire                             m_axi_arlock,
    output wire [                      3:0] m_axi_arcache,
    output wire [                      2:0] m_axi_arprot,
    output wire [                      3:0] m_axi_arqos,
    output wire                             m_axi_arvalid,
    input  wire                             m_axi_arready,
    // AXI4 manager: read data channel
    input  wire [            AXI_RID_W-1:0] m_axi_rid,
    input  wire [               DATA_W-1:0] m_axi_rdata,
    input  wire [                      1:0] m_axi_rresp,
    input  wire                             m_axi_rlast,
    input  wire                             m_axi_rvalid,
    output wire                             m_axi_rready,
    // Counter events
    output wire [                      7:0] evt
);

    localparam integer BB = DATA_W / 8;
    localparam integer ROB_LINES = RD_ROB_BYTES / BB;
    localparam integer LINE_W = $clog2(ROB_LINES);

    // Partition of client c: lines, first line, burst boundary (bytes, power of two, at most
    // RD_MAX_BURST)
    function integer part_lines;
        input integer c;
        begin
            part_lines = (ROB_LINES * {27'd0, RD_SHARE[c*5+:5]}) / 16;
        end
    endfunction

    function integer share_sum;
        input integer dummy;
        integer c;
        begin
            share_sum = dummy;
            for (c = 0; c < NUM_RD; c = c + 1) begin
                share_sum = share_sum + {27'd0, RD_SHARE[c*5+:5]};
            end
        end
    endfunction

    function integer min_part_lines;
        input integer dummy;
        integer c;
        begin
            min_part_lines = ROB_LINES + dummy;
            for (c = 0; c < NUM_RD; c = c + 1) begin
                if (part_lines(c) < min_part_lines) begin
                    min_part_lines = part_lines(c);
                end
            end
        end
    endfunction

    function [NUM_RD*16-1:0] part_vec;
        input integer kind;  // 0 first line, 1 lines, 2 burst boundary
        integer c;
        integer acc;
        integer bound;
        integer lines;
        begin
            part_vec = {(NUM_RD * 16) {1'b0}};
            acc      = 0;
            for (c = 0; c < NUM_RD; c = c + 1) begin
                bound = RD_MAX_BURST;
                lines = part_lines(c);
                while (bound > lines * BB) begin
                    bound = bound / 2;
                end
                if (kind == 0) begin
                    part_vec[c*16+:16] = acc[15:0];
                end else if (kind == 1) begin
                    part_vec[c*16+:16] = lines[15:0];
                end else begin
                    part_vec[c*16+:16] = bound[15:0];
                end
                acc = acc + lines;
            end
        end
    endfunction

    localparam [NUM_RD*16-1:0] PART_BASE = part_vec(0);
    localparam [NUM_RD*16-1:0] PART_LINES = part_vec(1);
    localparam [NUM_RD*16-1:0] PART_BOUND = part_vec(2);

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((DATA_W & (DATA_W - 1)) != 0 || DATA_W < 64 || DATA_W > 1024) begin : g_bad_data_w
            omr_param_error_dma_engine_data_w u_error ();
        end
        if (NUM_RD < 2 || NUM_WR < 2 || SCATTER_IDX >= NUM_WR) begin : g_bad_clients
            omr_param_error_dma_engine_clients u_error ();
        end
        if (MAX_RD_OUT < 2 || MAX_RD_OUT > (1 << AXI_RID_W)) begin : g_bad_max_rd_out
            omr_param_error_dma_engine_max_rd_out u_error ();
        end
        if (MAX_WR_OUT < 2 || MAX_WR_OUT > (1 << AXI_WID_W)) begin : g_bad_max_wr_out
            omr_param_error_dma_engine_max_wr_out u_error ();
        end
        if ((RD_ROB_BYTES & (RD_ROB_BYTES - 1)) != 0 || ROB_LINES > 32768 || min_part_lines(
                0
            ) * BB < 256) begin : g_bad_rob_bytes
            omr_param_error_dma_engine_rd_rob_bytes u_error ();
        end
        if ((RD_MAX_BURST & (RD_MAX_BURST - 1)) != 0 || RD_MAX_BURST < BB ||
            RD_MAX_BURST > `OMR_AXI_MAX_BURST_BYTES) begin : g_bad_rd_max_burst
            omr_param_error_dma_engine_rd_max_burst u_error ();
        end
        if (share_sum(0) != 16) begin : g_bad_rd_share
            omr_param_error_dma_engine_rd_share_sum_not_16 u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Reads
    // ---------------------------------------------------------------------------------------------
    localparam integer ORD_W = `OMR_DMA_TAG_W + 2 * $clog2(BB) + $clog2(4096 / BB + 2) + 1;

    wire                      ord_valid;
    wire [$clog2(NUM_RD)-1:0] ord_client;
    wire [         ORD_W-1:0] ord_data;
    wire [        NUM_RD-1:0] ord_room;
    wire                      slot_valid;
    wire [     AXI_RID_W-1:0] slot_id;
    wire [$clog2(NUM_RD)-1:0] slot_client;
    wire [        LINE_W-1:0] slot_line;
    wire [        NUM_RD-1:0] line_free;
    wire                      id_free_valid;
    wire [     AXI_RID_W-1:0] id_free_id;
    wire                      evt_ar;
    wire                      evt_rob_stall;
    wire                      evt_rd_id_stall;
    wire                      evt_r_beat;
    wire                      evt_r_err;

    omr_dma_rd_path #(
        .DATA_W    (DATA_W),
        .NUM_RD    (NUM_RD),
        .MAX_RD_OUT(MAX_RD_OUT),
        .AXI_RID_W (AXI_RID_W),
        .ROB_LINES (ROB_LINES),
        .LINE_W    (LINE_W),
        .PART_BASE (PART_BASE),
        .PART_LINES(PART_LINES),
        .PART_BOUND(PART_BOUND),
        .RD_WEIGHTS(RD_WEIGHTS),
        .RD_ALIGNED(RD_ALIGNED)
    ) u_rd_path (
        .clk            (clk),
        .rst            (rst),
        .s_rd_req_valid (s_rd_req_valid),
        .s_rd_req_ready (s_rd_req_ready),
        .s_rd_req_addr  (s_rd_req_addr),
        .s_rd_req_len   (s_rd_req_len),
        .s_rd_req_tag   (s_rd_req_tag),
        .m_ord_valid    (ord_valid),
        .m_ord_client   (ord_client),
        .m_ord_data     (ord_data),
        .s_ord_room     (ord_room),
        .m_slot_valid   (slot_valid),
        .m_slot_id      (slot_id),
        .m_slot_client  (slot_client),
        .m_slot_line    (slot_line),
        .s_line_free    (line_free),
        .s_id_free_valid(id_free_valid),
        .s_id_free_id   (id_free_id),
        .m_axi_arid     (m_axi_arid),
        .m_axi_araddr   (m_axi_araddr),
        .m_axi_arlen    (m_axi_arlen),
        .m_axi_arsize   (m_axi_arsize),
        .m_axi_arburst  (m_axi_arburst),
        .m_axi_arlock   (m_axi_arlock),
        .m_axi_arcache  (m_axi_arcache),
        .m_axi_arprot   (m_axi_arprot),
        .m_axi_arqos    (m_axi_arqos),
        .m_axi_arvalid  (m_axi_arvalid),
        .m_axi_arready  (m_axi_arready),
        .evt_ar         (evt_ar),
        .evt_rob_stall  (evt_rob_stall),
        .evt_id_stall   (evt_rd_id_stall)
    );

    omr_dma_rd_rob #(
        .DATA_W    (DATA_W),
        .NUM_RD    (NUM_RD),
        .MAX_RD_OUT(MAX_RD_OUT),
        .AXI_RID_W (AXI_RID_W),
        .ROB_LINES (ROB_LINES),
        .LINE_W    (LINE_W),
        .ORD_DEPTH (MAX_RD_OUT),
        .PART_BASE (PART_BASE),
        .PART_LINES(PART_LINES),
        .RD_ALIGNED(RD_ALIGNED)
    ) u_rd_rob (
        .clk            (clk),
        .rst            (rst),
        .s_slot_valid   (slot_valid),
        .s_slot_id      (slot_id),
        .s_slot_client  (slot_client),
        .s_slot_line    (slot_line),
        .s_ord_valid    (ord_valid),
        .s_ord_client   (ord_client),
        .s_ord_data     (ord_data),
        .m_ord_room     (ord_room),
        .m_line_free    (line_free),
        .m_id_free_valid(id_free_valid),
        .m_id_free_id   (id_free_id),
        .m_axi_rid      (m_axi_rid),
        .m_axi_rdata    (m_axi_rdata),
        .m_axi_rresp    (m_axi_rresp),
        .m_axi_rlast    (m_axi_rlast),
        .m_axi_rvalid   (m_axi_rvalid),
        .m_axi_rready   (m_axi_rready),
        .m_rd_data_valid(m_rd_data_valid),
        .m_rd_data_ready(m_rd_data_ready),
        .m_rd_data_data (m_rd_data_data),
        .m_rd_data_last (m_rd_data_last),
        .m_rd_data_tag  (m_rd_data_tag),
        .m_rd_data_err  (m_rd_data_err),
        .evt_r_beat     (evt_r_beat),
        .evt_r_err      (evt_r_err)
    );

    // ---------------------------------------------------------------------------------------------
    // Writes
    // ---------------------------------------------------------------------------------------------
    wire              evt_aw;
    wire              evt_w;
    wire              evt_b_err;
    wire              evt_wr_id_stall;

    // The data path counts beats from the request length; last is checked by the bound checker
    wire [NUM_WR-1:0] wr_data_last_unused = s_wr_data_last;

    omr_dma_wr_path #(
        .DATA_W     (DATA_W),
        .NUM_WR     (NUM_WR),
        .MAX_WR_OUT (MAX_WR_OUT),
        .AXI_WID_W  (AXI_WID_W),
        .SCATTER_IDX(SCATTER_IDX),
        .WR_WEIGHTS (WR_WEIGHTS)
    ) u_wr_path (
        .clk             (clk),
        .rst             (rst),
        .s_wr_req_valid  (s_wr_req_valid),
        .s_wr_req_ready  (s_wr_req_ready),
        .s_wr_req_addr   (s_wr_req_addr),
        .s_wr_req_len    (s_wr_req_len),
        .s_wr_req_tag    (s_wr_req_tag),
        .s_wr_data_valid (s_wr_data_valid),
        .s_wr_data_ready (s_wr_data_ready),
        .s_wr_data_data  (s_wr_data_data),
        .m_wr_rsp_valid  (m_wr_rsp_valid),
        .m_wr_rsp_ready  (m_wr_rsp_ready),
        .m_wr_rsp_tag    (m_wr_rsp_tag),
        .m_wr_rsp_err    (m_wr_rsp_err),
        .scatter_done_seq(scatter_done_seq),
        .m_axi_awid      (m_axi_awid),
        .m_axi_awaddr    (m_axi_awaddr),
        .m_axi_awlen     (m_axi_awlen),
        .m_axi_awsize    (m_axi_awsize),
        .m_axi_awburst   (m_axi_awburst),
        .m_axi_awlock    (m_axi_awlock),
        .m_axi_awcache   (m_axi_awcache),
        .m_axi_awprot    (m_axi_awprot),
        .m_axi_awqos     (m_axi_awqos),
        .m_axi_awvalid   (m_axi_awvalid),
        .m_axi_awready   (m_axi_awready),
        .m_axi_wdata     (m_axi_wdata),
        .m_axi_wstrb     (m_axi_wstrb),
        .m_axi_wlast     (m_axi_wlast),
        .m_axi_wvalid    (m_axi_wvalid),
        .m_axi_wready    (m_axi_wready),
        .m_axi_bid       (m_axi_bid),
        .m_axi_bresp     (m_axi_bresp),
        .m_axi_bvalid    (m_axi_bvalid),
        .m_axi_bready    (m_axi_bready),
        .evt_aw          (evt_aw),
        .evt_w           (evt_w),
        .evt_b_err       (evt_b_err),
        .evt_id_stall    (evt_wr_id_stall)
    );

    // ---------------------------------------------------------------------------------------------
    // Events (registered, single-cycle pulses)
    // ---------------------------------------------------------------------------------------------
    reg [7:0] evt_reg;

    always @(posedge clk) begin
        if (rst) begin
            evt_reg <= 8'd0;
        end else begin
            evt_reg <= {
                evt_rd_id_stall || evt_wr_id_stall,
                evt_rob_stall,
                evt_b_err,
                evt_r_err,
                evt_w,
                evt_r_beat,
                evt_aw,
                evt_ar
            };
        end
    end

    assign evt = evt_reg;

endmodule

`default_nettype wire
