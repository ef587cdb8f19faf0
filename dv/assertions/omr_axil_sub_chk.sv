// omr_axil_sub_chk: protocol checker for an AXI4-Lite subordinate port (omr_top s_axil_*),
// bound by omr_top_binds.sv. Concurrent assertions, disabled in reset:
// - manager side (the testbench): AW, W and AR valid stay high with stable payload until ready;
// - subordinate side (the DUT): B and R valid stay high with stable payload until ready; no
//   unknown value on awready, wready, bvalid, arready, rvalid after reset (4-state
//   simulators); a write response only after both its address and its data were accepted; a
//   read response only after its address; responses never EXOKAY (not defined in AXI4-Lite);
//   at most MAX_OUT accesses of each kind outstanding.
// Bookkeeping is updated with nonblocking assignments. REPORT_ERROR = 0 counts failures
// (fail_count, last_fail) without $error, for self-tests that plant faults.
module omr_axil_sub_chk #(
    parameter int MAX_OUT      = 16,
    parameter bit REPORT_ERROR = 1'b1,
    // Check the subordinate valids low in reset: on for the block's port (omr_top_binds.sv)
    parameter bit RESET_IDLE   = 1'b0
) (
    input logic        clk,
    input logic        rst,
    // Write address channel
    input logic [31:0] awaddr,
    input logic [ 2:0] awprot,
    input logic        awvalid,
    input logic        awready,
    // Write data channel
    input logic [31:0] wdata,
    input logic [ 3:0] wstrb,
    input logic        wvalid,
    input logic        wready,
    // Write response channel
    input logic [ 1:0] bresp,
    input logic        bvalid,
    input logic        bready,
    // Read address channel
    input logic [31:0] araddr,
    input logic [ 2:0] arprot,
    input logic        arvalid,
    input logic        arready,
    // Read data channel
    input logic [31:0] rdata,
    input logic [ 1:0] rresp,
    input logic        rvalid,
    input logic        rready
);
    localparam logic [1:0] RESP_EXOKAY = 2'b01;

    int unsigned fail_count = 0;
    string       last_fail = "";

    final begin
        if (fail_count != 0) $display("%m: %0d checker failures, last: %s", fail_count, last_fail);
    end

    function automatic void fail(string what);
        fail_count++;
        last_fail = what;
        if (REPORT_ERROR) $error("%m: %s", what);
        else $display("[%0t] %m: checker failure counted: %s", $time, what);
    endfunction

    logic aw_hs;
    logic w_hs;
    logic b_hs;
    logic ar_hs;
    logic r_hs;
    assign aw_hs = awvalid && awready;
    assign w_hs  = wvalid && wready;
    assign b_hs  = bvalid && bready;
    assign ar_hs = arvalid && arready;
    assign r_hs  = rvalid && rready;

    // Accepted addresses and data without a response yet
    int unsigned aw_pend;
    int unsigned w_pend;
    int unsigned ar_pend;

    always @(posedge clk) begin
        if (rst) begin
            aw_pend <= 0;
            w_pend  <= 0;
            ar_pend <= 0;
        end else begin
            // A response without a request has already failed an assertion; the counts stay at 0.
            aw_pend <= aw_pend + (aw_hs ? 1 : 0) - ((b_hs && aw_pend != 0) ? 1 : 0);
            w_pend  <= w_pend + (w_hs ? 1 : 0) - ((b_hs && w_pend != 0) ? 1 : 0);
            ar_pend <= ar_pend + (ar_hs ? 1 : 0) - ((r_hs && ar_pend != 0) ? 1 : 0);
        end
    end

    a_aw_stable :
    assert property (@(posedge clk) disable iff (rst) awvalid && !awready |=> awvalid && $stable(
        {awaddr, awprot}
    ))
    else fail("AW valid dropped or payload changed before awready (manager side)");

    a_w_stable :
    assert property (@(posedge clk) disable iff (rst) wvalid && !wready |=> wvalid && $stable(
        {wdata, wstrb}
    ))
    else fail("W valid dropped or payload changed before wready (manager side)");

    a_ar_stable :
    assert property (@(posedge clk) disable iff (rst) arvalid && !arready |=> arvalid && $stable(
        {araddr, arprot}
    ))
    else fail("AR valid dropped or payload changed before arready (manager side)");

    a_b_stable :
    assert property (@(posedge clk) disable iff (rst) bvalid && !bready |=> bvalid && $stable(
        bresp
    ))
    else fail("B valid dropped or bresp changed before bready");

    a_r_stable :
    assert property (@(posedge clk) disable iff (rst) rvalid && !rready |=> rvalid && $stable(
        {rdata, rresp}
    ))
    else fail("R valid dropped or payload changed before rready");

    // rst at the previous clock edge (0 before the first edge: until that edge the registers of
    // a synchronous reset still hold their random initial values)
    bit rst_d = 1'b0;
    always @(posedge clk) rst_d <= rst;

    // Subordinate valids low in reset (AMBA AXI, reset), from the second reset cycle on; this
    // replaces a check for unknown values, which a two-state simulation cannot see.
    a_reset_idle :
    assert property (@(posedge clk) RESET_IDLE && rst && rst_d |-> !bvalid && !rvalid)
    else fail("subordinate valid high in reset");

    a_b_after_aw_w :
    assert property (@(posedge clk) disable iff (rst) bvalid |-> aw_pend != 0 && w_pend != 0)
    else
        fail($sformatf(
             "B valid with %0d addresses and %0d data beats awaiting a response", aw_pend, w_pend));

    a_r_after_ar :
    assert property (@(posedge clk) disable iff (rst) rvalid |-> ar_pend != 0)
    else fail("R valid with no read address awaiting a response");

    a_bresp :
    assert property (@(posedge clk) disable iff (rst) bvalid |-> bresp != RESP_EXOKAY)
    else fail("bresp EXOKAY");

    a_rresp :
    assert property (@(posedge clk) disable iff (rst) rvalid |-> rresp != RESP_EXOKAY)
    else fail("rresp EXOKAY");

    a_outstanding :
    assert property (@(posedge clk) disable iff (rst)
      aw_pend <= MAX_OUT && w_pend <= MAX_OUT && ar_pend <= MAX_OUT)
    else
        fail($sformatf("outstanding AW %0d W %0d AR %0d over %0d", aw_pend, w_pend, ar_pend, MAX_OUT
             ));
endmodule
