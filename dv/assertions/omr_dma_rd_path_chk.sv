// omr_dma_rd_path_chk: bound checker of omr_dma_rd_path. Reserved reorder lines never exceed a
// client's partition; the arbiter grants one requesting client and only with an ARID and room in
// the AR register; a client marked in RD_ALIGNED requests only from a beat boundary.
`default_nettype none

module omr_dma_rd_path_chk #(
    parameter int                   NUM_RD     = 3,
    parameter int                   DATA_W     = 512,
    parameter logic [NUM_RD*16-1:0] PART_LINES = '0,
    parameter logic [   NUM_RD-1:0] RD_ALIGNED = '0
) (
    input wire                 clk,
    input wire                 rst,
    input wire [   NUM_RD-1:0] s_rd_req_valid,
    input wire [   NUM_RD-1:0] s_rd_req_ready,
    input wire [NUM_RD*48-1:0] s_rd_req_addr,
    input wire [   NUM_RD-1:0] grant,
    input wire [   NUM_RD-1:0] cand_req,
    input wire                 take,
    input wire                 id_valid,
    input wire                 ar_ready
);

    a_grant_onehot :
    assert property (@(posedge clk) disable iff (rst) $onehot0(
        grant
    ) && ((grant & ~cand_req) == '0))
    else $error("omr_dma_rd_path: burst grant not one-hot among requesting clients");

    a_grant_resources :
    assert property (@(posedge clk) disable iff (rst) take |-> id_valid && ar_ready)
    else $error("omr_dma_rd_path: burst granted without an ARID or AR room");

    for (genvar c = 0; c < NUM_RD; c++) begin : g_c
        a_used_range :
        assert property (@(posedge clk) disable iff (rst)
                        g_client[c].free_reg <= PART_LINES[c*16+:16])
        else $error("omr_dma_rd_path: client %0d freed more lines than it reserved", c);

        if (RD_ALIGNED[c]) begin : g_aligned
            a_aligned_req :
            assert property (@(posedge clk) disable iff (rst)
                            s_rd_req_valid[c] && s_rd_req_ready[c] |->
                                s_rd_req_addr[c*48+:$clog2(
                DATA_W/8
            )] == '0)
            else $error("omr_dma_rd_path: client %0d (aligned) requested an unaligned address", c);
        end
    end

endmodule

bind omr_dma_rd_path omr_dma_rd_path_chk #(
    .NUM_RD    (NUM_RD),
    .DATA_W    (DATA_W),
    .PART_LINES(PART_LINES),
    .RD_ALIGNED(RD_ALIGNED)
) u_omr_dma_rd_path_chk (.*);

`default_nettype wire
