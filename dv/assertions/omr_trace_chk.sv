// omr_trace_chk: bound assertions for omr_trace: the write port's select is one-hot (at most one
// input register written per cycle), records are written only in PRE or POST, the write index
// advances by one per record written (modulo DEPTH) and returns to 0 at a start, and an input
// register is never valid outside a capture.
module omr_trace_chk #(
    parameter int DEPTH = 4096
) (
    input logic                     clk,
    input logic                     rst,
    input logic [              6:0] pick,
    input logic [              6:0] rec_valid,
    input logic                     ram_wr_en,
    input logic                     start_cmd,
    input logic [              1:0] state,
    input logic [$clog2(DEPTH)-1:0] wr_ptr
);
    localparam int IDX_W = $clog2(DEPTH);

    a_pick_onehot :
    assert property (@(posedge clk) disable iff (rst) $onehot0(pick))
    else $error("omr_trace_chk: more than one input register selected");

    a_pick_valid :
    assert property (@(posedge clk) disable iff (rst) (pick & ~rec_valid) == 7'd0)
    else $error("omr_trace_chk: an empty input register selected");

    a_write_capturing :
    assert property (@(posedge clk) disable iff (rst)
      ram_wr_en |-> (state == 2'd1 || state == 2'd2))
    else $error("omr_trace_chk: record written outside PRE and POST");

    a_idle_empty :
    assert property (@(posedge clk) disable iff (rst)
      (state == 2'd0 || state == 2'd3) |-> rec_valid == 7'd0)
    else $error("omr_trace_chk: input register valid outside a capture");

    a_ptr_advance :
    assert property (@(posedge clk) disable iff (rst)
      ram_wr_en && !start_cmd |=> wr_ptr == IDX_W'($past(
        wr_ptr
    ) + 1))
    else $error("omr_trace_chk: write index did not advance by one record");

    a_ptr_hold :
    assert property (@(posedge clk) disable iff (rst) !ram_wr_en && !start_cmd |=> wr_ptr == $past(
        wr_ptr
    ))
    else $error("omr_trace_chk: write index moved without a record");

    a_ptr_start :
    assert property (@(posedge clk) disable iff (rst) start_cmd |=> wr_ptr == '0)
    else $error("omr_trace_chk: write index not 0 after a start");

    c_lost_cycle :
    cover property (@(posedge clk) disable iff (rst) (rec_valid & ~pick) != 7'd0);
endmodule

bind omr_trace omr_trace_chk #(
    .DEPTH(DEPTH)
) u_omr_trace_chk (
    .clk      (clk),
    .rst      (rst),
    .pick     (pick),
    .rec_valid(rec_valid),
    .ram_wr_en(ram_wr_en),
    .start_cmd(start_cmd),
    .state    (state_reg),
    .wr_ptr   (wr_ptr_reg)
);
