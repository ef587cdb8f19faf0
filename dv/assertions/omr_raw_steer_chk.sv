// omr_raw_steer_chk: bound assertions for omr_raw_steer (raw steering document, "Checks"): the
// register-side write held until accepted, one result exactly LATENCY cycles after each record
// and none otherwise, the raw flag, queue and hash consistent with the class, and the write port
// busy for exactly COMMIT_BUSY cycles after each commit.
module omr_raw_steer_chk #(
    parameter int QUEUE_W = 6
) (
    input logic               clk,
    input logic               rst,
    input logic               s_hdr_valid,
    input logic               m_steer_valid,
    input logic [        2:0] m_steer_class,
    input logic               m_steer_raw,
    input logic [QUEUE_W-1:0] m_steer_queue,
    input logic [       31:0] m_steer_hash,
    input logic               s_reg_wr_valid,
    input logic               s_reg_wr_ready,
    input logic [        5:0] s_reg_wr_addr,
    input logic [       31:0] s_reg_wr_data
);

    localparam int LATENCY = 5;
    localparam int COMMIT_BUSY = 4;
    localparam logic [5:0] ADDR_COMMIT = 6'd16;
    // Class codes (raw steering document, "Classification")
    localparam logic [2:0] CLASS_L2 = 3'd2;
    localparam logic [2:0] CLASS_LAST = 3'd5;

    int unsigned cycles_out_of_reset;

    always_ff @(posedge clk) begin
        if (rst) begin
            cycles_out_of_reset <= 0;
        end else if (cycles_out_of_reset <= LATENCY) begin
            cycles_out_of_reset <= cycles_out_of_reset + 1;
        end
    end

    logic commit;

    assign commit = s_reg_wr_valid && s_reg_wr_ready && (s_reg_wr_addr == ADDR_COMMIT);

    a_wr_held :
    assert property (@(posedge clk) disable iff (rst)
      s_reg_wr_valid && !s_reg_wr_ready |=> s_reg_wr_valid && $stable(
        s_reg_wr_addr
    ) && $stable(
        s_reg_wr_data
    ))
    else $error("omr_raw_steer_chk: register write withdrawn or changed before it was accepted");

    a_result_after_latency :
    assert property (@(posedge clk) disable iff (rst) s_hdr_valid |-> ##LATENCY m_steer_valid)
    else $error("omr_raw_steer_chk: no result LATENCY cycles after a record");

    a_no_spurious_result :
    assert property (@(posedge clk) disable iff (rst)
      m_steer_valid && (cycles_out_of_reset > LATENCY) |-> $past(
        s_hdr_valid, LATENCY
    ))
    else $error("omr_raw_steer_chk: result without a record LATENCY cycles before");

    a_class_known :
    assert property (@(posedge clk) disable iff (rst) m_steer_valid |-> m_steer_class <= CLASS_LAST)
    else $error("omr_raw_steer_chk: class code not used by the specification");

    a_raw_flag :
    assert property (@(posedge clk) disable iff (rst)
      m_steer_valid |-> m_steer_raw == (m_steer_class >= CLASS_L2))
    else $error("omr_raw_steer_chk: raw flag does not match the class");

    a_unhashed_zero :
    assert property (@(posedge clk) disable iff (rst)
      m_steer_valid && (m_steer_class <= CLASS_L2) |->
        (m_steer_queue == '0) && (m_steer_hash == '0))
    else $error("omr_raw_steer_chk: queue or hash not 0 for a class that is not hashed");

    a_commit_busy :
    assert property (@(posedge clk) disable iff (rst)
      commit |=> !s_reg_wr_ready [* COMMIT_BUSY] ##1 s_reg_wr_ready)
    else $error("omr_raw_steer_chk: write port not busy for COMMIT_BUSY cycles after a commit");

    // rst at the previous clock edge (0 before the first edge)
    bit rst_d = 1'b0;
    always @(posedge clk) rst_d <= rst;

    a_busy_only_after_commit :
    assert property (@(posedge clk) disable iff (rst) !s_reg_wr_ready && !rst_d |-> $past(
        commit, 1
    ) || $past(
        commit, 2
    ) || $past(
        commit, 3
    ) || $past(
        commit, 4
    ))
    else $error("omr_raw_steer_chk: write port busy without a commit");

    a_reset_idle :
    assert property (@(posedge clk) rst && rst_d |-> !m_steer_valid && !s_reg_wr_ready)
    else $error("omr_raw_steer_chk: result valid or write port ready in reset");

endmodule

bind omr_raw_steer omr_raw_steer_chk #(
    .QUEUE_W($clog2(RAW_QUEUES))
) u_omr_raw_steer_chk (
    .clk           (clk),
    .rst           (rst),
    .s_hdr_valid   (s_hdr_valid),
    .m_steer_valid (m_steer_valid),
    .m_steer_class (m_steer_class),
    .m_steer_raw   (m_steer_raw),
    .m_steer_queue (m_steer_queue),
    .m_steer_hash  (m_steer_hash),
    .s_reg_wr_valid(s_reg_wr_valid),
    .s_reg_wr_ready(s_reg_wr_ready),
    .s_reg_wr_addr (s_reg_wr_addr),
    .s_reg_wr_data (s_reg_wr_data)
);
