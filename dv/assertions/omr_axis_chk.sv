// omr_axis_chk: protocol checker for an AXI4-Stream port carrying frames (omr_top m_axis_tx_*
// and s_axis_rx_*), bound by omr_top_binds.sv. Concurrent assertions, disabled in reset:
// - HAS_READY: tvalid stays high with tdata, tkeep, tlast and tuser stable until tready (a
//   stream without tready, such as omr_top RX, transfers on every valid beat);
// - RESET_IDLE (off by default; on for the block's TX output in omr_top_binds.sv): tvalid low
//   from the second cycle of a reset on (a valid that is not reset is caught from a random
//   initial state; two-state simulation cannot see unknown values, so there is no check of
//   unknown tkeep, tlast or data);
// - tkeep a run of ones from bit 0 on every beat, all ones on beats before the last;
// - TUSER_MODE: 0 tuser unchecked, 1 tuser only on a last beat, 2 tuser never set;
// - MIN_FRAME_BYTES / MAX_FRAME_BYTES (0 = unchecked): length of each frame without tuser.
// frame_count counts the frames transferred. REPORT_ERROR = 0 counts failures (fail_count,
// last_fail) without $error, for self-tests that plant faults.
module omr_axis_chk #(
    parameter int DATA_W          = 512,
    parameter bit HAS_READY       = 1'b1,
    parameter int TUSER_MODE      = 0,
    parameter int MIN_FRAME_BYTES = 0,
    parameter int MAX_FRAME_BYTES = 0,
    parameter bit REPORT_ERROR    = 1'b1,
    parameter bit RESET_IDLE      = 1'b0
) (
    input logic                clk,
    input logic                rst,
    input logic [  DATA_W-1:0] tdata,
    input logic [DATA_W/8-1:0] tkeep,
    input logic                tlast,
    input logic                tuser,
    input logic                tvalid,
    input logic                tready
);
    int unsigned fail_count = 0;
    string       last_fail = "";
    int unsigned frame_count;

    final begin
        if (fail_count != 0) $display("%m: %0d checker failures, last: %s", fail_count, last_fail);
    end

    function automatic void fail(string what);
        fail_count++;
        last_fail = what;
        if (REPORT_ERROR) $error("%m: %s", what);
        else $display("[%0t] %m: checker failure counted: %s", $time, what);
    endfunction

    logic hs;
    assign hs = tvalid && (tready || !HAS_READY);

    // Bytes of the earlier beats of the frame in progress; tuser seen on it
    int unsigned frame_bytes;
    logic        frame_err;
    int unsigned total_bytes;
    logic        total_err;
    assign total_bytes = frame_bytes + $countones(tkeep);
    assign total_err   = frame_err || tuser;

    always @(posedge clk) begin
        if (rst) begin
            frame_bytes <= 0;
            frame_err   <= 1'b0;
            frame_count <= 0;
        end else if (hs) begin
            if (tlast) begin
                frame_bytes <= 0;
                frame_err   <= 1'b0;
                frame_count <= frame_count + 1;
            end else begin
                frame_bytes <= total_bytes;
                frame_err   <= total_err;
            end
        end
    end

    if (HAS_READY) begin : g_ready
        a_stable :
        assert property (@(posedge clk) disable iff (rst) tvalid && !tready |=> tvalid && $stable(
            {tdata, tkeep, tlast, tuser}
        ))
        else fail("tvalid dropped or payload changed before tready");
    end

    // rst at the previous clock edge (0 before the first edge: until that edge the registers of
    // a synchronous reset still hold their random initial values)
    bit rst_d = 1'b0;
    always @(posedge clk) rst_d <= rst;

    a_reset_idle :
    assert property (@(posedge clk) RESET_IDLE && rst && rst_d |-> !tvalid)
    else fail("tvalid high in reset");


    a_keep_contiguous :
    assert property (@(posedge clk) disable iff (rst)
      tvalid |-> tkeep != '0 && (tkeep & (tkeep + 1'b1)) == '0)
    else fail($sformatf("tkeep 0x%0h is not a run of ones from bit 0", tkeep));

    a_keep_full :
    assert property (@(posedge clk) disable iff (rst) tvalid && !tlast |-> &tkeep)
    else fail($sformatf("tkeep 0x%0h on a beat before the last", tkeep));

    if (TUSER_MODE == 1) begin : g_tuser_last
        a_tuser_last :
        assert property (@(posedge clk) disable iff (rst) tvalid && tuser |-> tlast)
        else fail("tuser on a beat before the last");
    end
    if (TUSER_MODE == 2) begin : g_tuser_zero
        a_tuser_zero :
        assert property (@(posedge clk) disable iff (rst) tvalid |-> !tuser)
        else fail("tuser set");
    end

    if (MIN_FRAME_BYTES != 0) begin : g_min_len
        a_min_len :
        assert property (@(posedge clk) disable iff (rst)
        hs && tlast && !total_err |-> total_bytes >= MIN_FRAME_BYTES)
        else fail($sformatf("frame of %0d bytes, shorter than %0d", total_bytes, MIN_FRAME_BYTES));
    end
    if (MAX_FRAME_BYTES != 0) begin : g_max_len
        a_max_len :
        assert property (@(posedge clk) disable iff (rst)
        hs && !total_err |-> total_bytes <= MAX_FRAME_BYTES)
        else
            fail($sformatf(
                 "frame of %0d bytes or more, longer than %0d", total_bytes, MAX_FRAME_BYTES));
    end
endmodule
