// omr_dma_rd_rob_chk: bound checker of omr_dma_rd_rob. A reorder line is written only while
// empty and read only while valid; the release arbiter grants one client; each client's output
// credit count stays within its FIFO depth and its output FIFO is never pushed while full; an
// order ring is never written while full, its head FIFO never pushed while full, and an order
// record is popped only while present.
`default_nettype none

module omr_dma_rd_rob_chk #(
    parameter int NUM_RD    = 3,
    parameter int ROB_LINES = 256,
    parameter int ORD_DEPTH = 64
) (
    input wire                 clk,
    input wire                 rst,
    input wire [ROB_LINES-1:0] line_valid_reg,
    input wire [ROB_LINES-1:0] set_vec,
    input wire [ROB_LINES-1:0] clr_vec,
    input wire [   NUM_RD-1:0] grant,
    input wire [   NUM_RD-1:0] elig,
    input wire                 grant_valid,
    input wire [   NUM_RD-1:0] push,
    input wire [   NUM_RD-1:0] h_pop
);

    a_write_empty_line :
    assert property (@(posedge clk) disable iff (rst) (set_vec & line_valid_reg) == '0)
    else $error("omr_dma_rd_rob: R beat written to a line still holding data");

    a_read_valid_line :
    assert property (@(posedge clk) disable iff (rst) (clr_vec & ~line_valid_reg) == '0)
    else $error("omr_dma_rd_rob: release read of an empty line");

    a_grant_onehot :
    assert property (@(posedge clk) disable iff (rst) $onehot0(
        grant
    ) && ((grant & ~elig) == '0) && (grant_valid == (grant != '0)))
    else $error("omr_dma_rd_rob: release grant not one-hot among eligible clients");

    for (genvar c = 0; c < NUM_RD; c++) begin : g_c
        a_credit_range :
        assert property (@(posedge clk) disable iff (rst) g_rel[c].ocnt_reg <= g_out[c].u_out.DEPTH)
        else $error("omr_dma_rd_rob: output credits of client %0d above FIFO depth", c);

        a_out_no_overflow :
        assert property (@(posedge clk) disable iff (rst) push[c] |-> g_out[c].u_out.s_ready)
        else $error("omr_dma_rd_rob: output FIFO of client %0d pushed while full", c);

        a_head_no_overflow :
        assert property (@(posedge clk) disable iff (rst)
                        g_rel[c].landing |-> g_rel[c].u_head.s_ready)
        else $error("omr_dma_rd_rob: order head FIFO of client %0d pushed while full", c);

        a_ord_ring_no_overflow :
        assert property (@(posedge clk) disable iff (rst)
                        g_rel[c].ord_wr |-> g_rel[c].cnt_reg < ORD_DEPTH)
        else $error("omr_dma_rd_rob: order ring of client %0d written while full", c);

        a_ord_pop_valid :
        assert property (@(posedge clk) disable iff (rst) h_pop[c] |-> g_rel[c].h_valid)
        else $error("omr_dma_rd_rob: order record of client %0d popped while empty", c);
    end

endmodule

bind omr_dma_rd_rob omr_dma_rd_rob_chk #(
    .NUM_RD   (NUM_RD),
    .ROB_LINES(ROB_LINES),
    .ORD_DEPTH(ORD_DEPTH)
) u_omr_dma_rd_rob_chk (.*);

`default_nettype wire
