// omr_axi4_manager_chk: protocol checker for an AXI4 manager port (omr_top m_axi_*), bound by
// omr_top_binds.sv. Concurrent assertions, disabled in reset:
// - valid stays high and the payload stable while valid && !ready, on all five channels
//   (B and R check the subordinate side);
// - no unknown value on the manager's valid and ready outputs after reset (4-state simulators);
// - INCR bursts, AxSIZE not above the bus width, at most MAX_BURST_BYTES per burst, no crossing
//   of a BOUNDARY_BYTES boundary; AW attributes as in the integration description
//   (awcache 0011, awprot 000, awqos 0) when CHECK_AW_ATTR;
// - wlast on exactly beat awlen of each burst (data before its address is matched once the
//   address arrives); R beats per burst equal arlen + 1 for the oldest read of that ID;
// - at most MAX_RD_OUT reads (AR to last R) and MAX_WR_OUT writes (AW to B) outstanding; with
//   UNIQUE_RID no AR reuses an ID that is still outstanding;
// - a B or R beat only for an ID with an outstanding request (B: address and all data done).
// Bookkeeping registers are updated with nonblocking assignments, so each assertion sees the
// state before the clock edge. REPORT_ERROR = 0 counts failures (fail_count, last_fail) without
// $error, for self-tests that plant faults.
module omr_axi4_manager_chk #(
    parameter int DATA_W          = 512,
    parameter int ADDR_W          = 48,
    parameter int WID_W           = 5,
    parameter int RID_W           = 6,
    parameter int MAX_RD_OUT      = 64,
    parameter int MAX_WR_OUT      = 32,
    parameter int MAX_BURST_BYTES = 1024,
    parameter int BOUNDARY_BYTES  = 4096,
    parameter bit UNIQUE_RID      = 1'b1,
    parameter bit CHECK_AW_ATTR   = 1'b1,
    parameter bit REPORT_ERROR    = 1'b1,
    // Check the manager valids low in reset: on for the block's port (omr_top_binds.sv); off
    // by default, for testbench managers that keep a burst going through a reset
    parameter bit RESET_IDLE      = 1'b0
) (
    input logic                clk,
    input logic                rst,
    // Write address channel
    input logic [   WID_W-1:0] awid,
    input logic [  ADDR_W-1:0] awaddr,
    input logic [         7:0] awlen,
    input logic [         2:0] awsize,
    input logic [         1:0] awburst,
    input logic                awlock,
    input logic [         3:0] awcache,
    input logic [         2:0] awprot,
    input logic [         3:0] awqos,
    input logic                awvalid,
    input logic                awready,
    // Write data channel
    input logic [  DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic                wlast,
    input logic                wvalid,
    input logic                wready,
    // Write response channel
    input logic [   WID_W-1:0] bid,
    input logic [         1:0] bresp,
    input logic                bvalid,
    input logic                bready,
    // Read address channel
    input logic [   RID_W-1:0] arid,
    input logic [  ADDR_W-1:0] araddr,
    input logic [         7:0] arlen,
    input logic [         2:0] arsize,
    input logic [         1:0] arburst,
    input logic                arlock,
    input logic [         3:0] arcache,
    input logic [         2:0] arprot,
    input logic [         3:0] arqos,
    input logic                arvalid,
    input logic                arready,
    // Read data channel
    input logic [   RID_W-1:0] rid,
    input logic [  DATA_W-1:0] rdata,
    input logic [         1:0] rresp,
    input logic                rlast,
    input logic                rvalid,
    input logic                rready
);
    localparam int SIZE_FULL = $clog2(DATA_W / 8);
    localparam int NUM_WID = 1 << WID_W;
    localparam int NUM_RID = 1 << RID_W;
    localparam int RDEPTH = MAX_RD_OUT;  // per-ID read FIFO depth
    localparam int WDEPTH = 2 * MAX_WR_OUT;  // address / early-data FIFO depth
    localparam logic [1:0] BURST_INCR = 2'b01;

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

    // ----- Handshakes and burst geometry -----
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

    function automatic int unsigned span_bytes(logic [7:0] len, logic [2:0] size);
        return (int'(len) + 1) << size;
    endfunction

    // Offset within the boundary of the size-aligned start plus the span
    function automatic int unsigned span_end(logic [ADDR_W-1:0] addr, logic [7:0] len,
                                             logic [2:0] size);
        longint unsigned aligned;
        aligned = 64'(addr) & ~((64'd1 << size) - 64'd1);
        return 32'(aligned % 64'(BOUNDARY_BYTES)) + span_bytes(len, size);
    endfunction

    // ----- Write tracking: addresses waiting for data, data bursts waiting for an address -----
    logic [7:0] aw_len_mem[WDEPTH];
    logic [WID_W-1:0] aw_id_mem[WDEPTH];
    int unsigned aw_rp;
    int unsigned aw_wp;
    int unsigned aw_count;
    logic [8:0] wl_mem[WDEPTH];  // beats of data bursts completed before their address
    int unsigned wl_rp;
    int unsigned wl_wp;
    int unsigned wl_count;
    int unsigned wbeats;  // beats of the data burst in progress
    int unsigned wr_out;  // AW accepted, B not yet
    int unsigned wr_done_cnt[NUM_WID];  // writes with address and data complete, per ID

    logic aw_push;
    logic wl_pop;
    logic w_done;
    logic w_head_avail;
    logic aw_pop;
    logic wl_push;
    logic [WID_W-1:0] w_head_id;
    logic [7:0] w_head_len;
    logic w_exp_last;
    assign aw_push      = aw_hs && (wl_count == 0);
    assign wl_pop       = aw_hs && (wl_count != 0);
    assign w_done       = w_hs && wlast;
    assign w_head_avail = (aw_count != 0) || aw_push;
    assign aw_pop       = w_done && w_head_avail;
    assign wl_push      = w_done && !w_head_avail;
    assign w_head_id    = (aw_count != 0) ? aw_id_mem[aw_rp] : awid;
    assign w_head_len   = (aw_count != 0) ? aw_len_mem[aw_rp] : awlen;
    assign w_exp_last   = (wbeats == int'(w_head_len));

    always @(posedge clk) begin
        if (rst) begin
            aw_rp    <= 0;
            aw_wp    <= 0;
            aw_count <= 0;
            wl_rp    <= 0;
            wl_wp    <= 0;
            wl_count <= 0;
            wbeats   <= 0;
            wr_out   <= 0;
            for (int i = 0; i < NUM_WID; i++) wr_done_cnt[i] <= 0;
        end else begin
            if (aw_push) begin
                aw_len_mem[aw_wp] <= awlen;
                aw_id_mem[aw_wp]  <= awid;
                aw_wp             <= (aw_wp + 1) % WDEPTH;
            end
            if (aw_pop) aw_rp <= (aw_rp + 1) % WDEPTH;
            aw_count <= aw_count + (aw_push ? 1 : 0) - (aw_pop ? 1 : 0);
            if (wl_push) begin
                wl_mem[wl_wp] <= 9'(wbeats + 1);
                wl_wp         <= (wl_wp + 1) % WDEPTH;
            end
            if (wl_pop) wl_rp <= (wl_rp + 1) % WDEPTH;
            wl_count <= wl_count + (wl_push ? 1 : 0) - (wl_pop ? 1 : 0);
            if (w_hs) wbeats <= wlast ? 0 : wbeats + 1;
            // A B without a matching write has already failed an assertion; counts stay at 0.
            wr_out <= wr_out + (aw_hs ? 1 : 0) - ((b_hs && wr_out != 0) ? 1 : 0);
            for (int i = 0; i < NUM_WID; i++) begin
                wr_done_cnt[i] <= wr_done_cnt[i] + ((wl_pop && int'(awid) == i) ? 1 : 0) +
            ((aw_pop && int'(w_head_id) == i) ? 1 : 0) -
            ((b_hs && int'(bid) == i && wr_done_cnt[i] != 0) ? 1 : 0);
            end
        end
    end

    // ----- Read tracking: per-ID FIFO of burst lengths, per-ID beat counter -----
    logic        [7:0] rlen_mem   [NUM_RID*RDEPTH];
    int unsigned       r_wp       [       NUM_RID];
    int unsigned       r_rp       [       NUM_RID];
    int unsigned       r_cnt      [       NUM_RID];
    int unsigned       r_beat     [       NUM_RID];
    int unsigned       rd_out;
    logic        [7:0] r_head_len;
    logic              r_known;
    logic              r_done;
    assign r_head_len = rlen_mem[int'(rid)*RDEPTH+r_rp[rid]];
    assign r_known    = (r_cnt[rid] != 0);
    assign r_done     = r_hs && rlast && r_known;

    always @(posedge clk) begin
        if (rst) begin
            for (int i = 0; i < NUM_RID; i++) begin
                r_wp[i]   <= 0;
                r_rp[i]   <= 0;
                r_cnt[i]  <= 0;
                r_beat[i] <= 0;
            end
            rd_out <= 0;
        end else begin
            if (ar_hs) begin
                rlen_mem[int'(arid)*RDEPTH+r_wp[arid]] <= arlen;
                r_wp[arid]                             <= (r_wp[arid] + 1) % RDEPTH;
            end
            if (r_hs && r_known) begin
                if (rlast) begin
                    r_rp[rid]   <= (r_rp[rid] + 1) % RDEPTH;
                    r_beat[rid] <= 0;
                end else begin
                    r_beat[rid] <= r_beat[rid] + 1;
                end
            end
            for (int i = 0; i < NUM_RID; i++) begin
                r_cnt[i] <= r_cnt[i] + ((ar_hs && int'(arid) == i) ? 1 : 0) -
            ((r_done && int'(rid) == i) ? 1 : 0);
            end
            rd_out <= rd_out + (ar_hs ? 1 : 0) - (r_done ? 1 : 0);
        end
    end

    // ----- Handshake stability -----
    a_aw_stable :
    assert property (@(posedge clk) disable iff (rst) awvalid && !awready |=> awvalid && $stable(
        {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}
    ))
    else fail("AW valid dropped or payload changed before awready");

    a_w_stable :
    assert property (@(posedge clk) disable iff (rst) wvalid && !wready |=> wvalid && $stable(
        {wdata, wstrb, wlast}
    ))
    else fail("W valid dropped or payload changed before wready");

    a_ar_stable :
    assert property (@(posedge clk) disable iff (rst) arvalid && !arready |=> arvalid && $stable(
        {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos}
    ))
    else fail("AR valid dropped or payload changed before arready");

    a_b_stable :
    assert property (@(posedge clk) disable iff (rst) bvalid && !bready |=> bvalid && $stable(
        {bid, bresp}
    ))
    else fail("B valid dropped or payload changed before bready (subordinate side)");

    a_r_stable :
    assert property (@(posedge clk) disable iff (rst) rvalid && !rready |=> rvalid && $stable(
        {rid, rdata, rresp, rlast}
    ))
    else fail("R valid dropped or payload changed before rready (subordinate side)");

    // rst at the previous clock edge (0 before the first edge: until that edge the registers of
    // a synchronous reset still hold their random initial values)
    bit rst_d = 1'b0;
    always @(posedge clk) rst_d <= rst;

    // Manager valids low in reset (AMBA AXI, reset): from the second reset cycle on, since a
    // synchronous reset takes effect at the first edge. This replaces a check for unknown
    // values, which a two-state simulation cannot see; a valid that is not reset is caught here
    // from a random initial state.
    a_reset_idle :
    assert property (@(posedge clk) RESET_IDLE && rst && rst_d |-> !awvalid && !wvalid && !arvalid)
    else fail("manager valid high in reset");

    // ----- Burst geometry -----
    a_aw_incr :
    assert property (@(posedge clk) disable iff (rst) awvalid |-> awburst == BURST_INCR)
    else fail($sformatf("AW burst type %0d is not INCR", awburst));

    a_ar_incr :
    assert property (@(posedge clk) disable iff (rst) arvalid |-> arburst == BURST_INCR)
    else fail($sformatf("AR burst type %0d is not INCR", arburst));

    a_aw_size :
    assert property (@(posedge clk) disable iff (rst) awvalid |-> int'(awsize) <= SIZE_FULL)
    else fail($sformatf("AW size %0d wider than the bus", awsize));

    a_ar_size :
    assert property (@(posedge clk) disable iff (rst) arvalid |-> int'(arsize) <= SIZE_FULL)
    else fail($sformatf("AR size %0d wider than the bus", arsize));

    a_aw_max_burst :
    assert property (@(posedge clk) disable iff (rst) awvalid |-> span_bytes(
        awlen, awsize
    ) <= MAX_BURST_BYTES)
    else fail($sformatf("AW burst of %0d bytes", span_bytes(awlen, awsize)));

    a_ar_max_burst :
    assert property (@(posedge clk) disable iff (rst) arvalid |-> span_bytes(
        arlen, arsize
    ) <= MAX_BURST_BYTES)
    else fail($sformatf("AR burst of %0d bytes", span_bytes(arlen, arsize)));

    a_aw_boundary :
    assert property (@(posedge clk) disable iff (rst) awvalid |-> span_end(
        awaddr, awlen, awsize
    ) <= BOUNDARY_BYTES)
    else
        fail($sformatf(
             "AW burst at 0x%0h len %0d crosses a %0d-byte boundary", awaddr, awlen, BOUNDARY_BYTES
             ));

    a_ar_boundary :
    assert property (@(posedge clk) disable iff (rst) arvalid |-> span_end(
        araddr, arlen, arsize
    ) <= BOUNDARY_BYTES)
    else
        fail($sformatf(
             "AR burst at 0x%0h len %0d crosses a %0d-byte boundary", araddr, arlen, BOUNDARY_BYTES
             ));

    if (CHECK_AW_ATTR) begin : g_aw_attr
        a_aw_attr :
        assert property (@(posedge clk) disable iff (rst)
        awvalid |-> awcache == 4'b0011 && awprot == 3'b000 && awqos == 4'd0)
        else fail($sformatf("AW attributes cache %b prot %b qos %0d", awcache, awprot, awqos));
    end

    // ----- Write data count -----
    a_wlast :
    assert property (@(posedge clk) disable iff (rst) w_hs && w_head_avail |-> wlast == w_exp_last)
    else
        fail($sformatf(
             "wlast %0b on beat %0d of a burst with awlen %0d", wlast, wbeats + 1, w_head_len));

    a_w_before_aw_len :
    assert property (@(posedge clk) disable iff (rst)
      aw_hs && wl_count != 0 |-> int'(awlen) + 1 == int'(wl_mem[wl_rp]))
    else
        fail($sformatf(
             "awlen %0d for a data burst of %0d beats sent before its address", awlen, wl_mem[wl_rp]
             ));

    a_w_before_aw_partial :
    assert property (@(posedge clk) disable iff (rst)
      aw_hs && wl_count == 0 && aw_count == 0 |-> wbeats <= int'(awlen))
    else fail($sformatf("%0d data beats already sent for awlen %0d", wbeats, awlen));

    a_w_fifo :
    assert property (@(posedge clk) disable iff (rst) aw_count < WDEPTH && wl_count < WDEPTH)
    else fail("write tracking overflow: far more addresses or data bursts than outstanding");

    // ----- Outstanding limits and response IDs -----
    a_wr_outstanding :
    assert property (@(posedge clk) disable iff (rst) wr_out <= MAX_WR_OUT)
    else fail($sformatf("%0d writes outstanding, limit %0d", wr_out, MAX_WR_OUT));

    a_rd_outstanding :
    assert property (@(posedge clk) disable iff (rst) rd_out <= MAX_RD_OUT)
    else fail($sformatf("%0d reads outstanding, limit %0d", rd_out, MAX_RD_OUT));

    if (UNIQUE_RID) begin : g_unique_rid
        a_rid_unique :
        assert property (@(posedge clk) disable iff (rst)
        ar_hs |-> r_cnt[arid] == 0 || (r_cnt[arid] == 1 && r_done && rid == arid))
        else fail($sformatf("AR with ID %0d while a read with that ID is outstanding", arid));
    end

    a_b_id :
    assert property (@(posedge clk) disable iff (rst) bvalid |-> wr_done_cnt[bid] != 0)
    else fail($sformatf("B with ID %0d and no complete write of that ID outstanding", bid));

    a_r_id :
    assert property (@(posedge clk) disable iff (rst) rvalid |-> r_known)
    else fail($sformatf("R with ID %0d and no read of that ID outstanding", rid));

    a_rlast :
    assert property (@(posedge clk) disable iff (rst)
      r_hs && r_known |-> rlast == (r_beat[rid] == int'(r_head_len)))
    else
        fail($sformatf(
             "rlast %0b on beat %0d of a read with arlen %0d (ID %0d)",
             rlast,
             r_beat[rid] + 1,
             r_head_len,
             rid
             ));
endmodule
