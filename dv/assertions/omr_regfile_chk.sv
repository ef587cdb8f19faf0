// omr_regfile_chk: bound checker of omr_regfile.
// AXI4-Lite subordinate rules on the register file's side: BVALID and RVALID stay high with a
// stable response until accepted, a write response only for an address and data taken, a read
// response only for an address taken, no EXOKAY; no unknown valid or ready after reset.
// Output streams (db, qpcfg, ctx_req, cqcmd): valid stays high with a stable payload until
// ready. No doorbell is lost: every performed SQ doorbell write reaches m_db, at most one waits,
// and it is presented as soon as its context write of sq_pi has been accepted.
// A context write request carries a non-empty mask.
`default_nettype none

module omr_regfile_chk #(
    parameter int QPN_W = 14,
    parameter int CQN_W = 10
) (
    input wire             clk,
    input wire             rst,
    // AXI4-Lite
    input wire             s_axil_awvalid,
    input wire             s_axil_awready,
    input wire             s_axil_wvalid,
    input wire             s_axil_wready,
    input wire [      1:0] s_axil_bresp,
    input wire             s_axil_bvalid,
    input wire             s_axil_bready,
    input wire             s_axil_arvalid,
    input wire             s_axil_arready,
    input wire [     31:0] s_axil_rdata,
    input wire [      1:0] s_axil_rresp,
    input wire             s_axil_rvalid,
    input wire             s_axil_rready,
    // Output streams
    input wire             m_db_valid,
    input wire             m_db_ready,
    input wire [QPN_W-1:0] m_db_qpn,
    input wire [     15:0] m_db_sq_pi,
    input wire             m_qpcfg_valid,
    input wire             m_qpcfg_ready,
    input wire [QPN_W-1:0] m_qpcfg_qpn,
    input wire [      1:0] m_qpcfg_class,
    input wire [      2:0] m_qpcfg_state,
    input wire             m_ctx_req_valid,
    input wire             m_ctx_req_ready,
    input wire [QPN_W-1:0] m_ctx_req_qpn,
    input wire             m_ctx_req_write,
    input wire [     15:0] m_ctx_req_wmask,
    input wire [   1023:0] m_ctx_req_wdata,
    input wire             m_cqcmd_valid,
    input wire             m_cqcmd_ready,
    input wire [      1:0] m_cqcmd_op,
    input wire [CQN_W-1:0] m_cqcmd_cqn,
    input wire [     47:0] m_cqcmd_base,
    input wire [     15:0] m_cqcmd_ci,
    // Internal: SQ doorbell writes performed
    input wire             we_sq_db,
    input wire             sq_ctx_pend
);

    // ---------------------------------------------------------------------------------------------
    // AXI4-Lite subordinate side
    // ---------------------------------------------------------------------------------------------
    int unsigned aw_taken;
    int unsigned w_taken;
    int unsigned ar_taken;

    always @(posedge clk) begin
        if (rst) begin
            aw_taken <= 0;
            w_taken  <= 0;
            ar_taken <= 0;
        end else begin
            aw_taken <= aw_taken + (s_axil_awvalid && s_axil_awready ? 1 : 0) -
                (s_axil_bvalid && s_axil_bready ? 1 : 0);
            w_taken <= w_taken + (s_axil_wvalid && s_axil_wready ? 1 : 0) -
                (s_axil_bvalid && s_axil_bready ? 1 : 0);
            ar_taken <= ar_taken + (s_axil_arvalid && s_axil_arready ? 1 : 0) -
                (s_axil_rvalid && s_axil_rready ? 1 : 0);
        end
    end

    a_b_hold :
    assert property (@(posedge clk) disable iff (rst)
        s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
        s_axil_bresp
    ))
    else $error("omr_regfile: BVALID dropped or BRESP changed before BREADY");

    a_r_hold :
    assert property (@(posedge clk) disable iff (rst)
        s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
        {s_axil_rdata, s_axil_rresp}
    ))
    else $error("omr_regfile: RVALID dropped or read data changed before RREADY");

    a_b_after_aw_w :
    assert property (@(posedge clk) disable iff (rst)
        s_axil_bvalid |-> (aw_taken > 0) && (w_taken > 0))
    else $error("omr_regfile: write response without an accepted address and data");

    a_r_after_ar :
    assert property (@(posedge clk) disable iff (rst) s_axil_rvalid |-> (ar_taken > 0))
    else $error("omr_regfile: read response without an accepted address");

    a_b_no_exokay :
    assert property (@(posedge clk) disable iff (rst) s_axil_bvalid |-> s_axil_bresp != 2'b01)
    else $error("omr_regfile: EXOKAY write response");

    a_r_no_exokay :
    assert property (@(posedge clk) disable iff (rst) s_axil_rvalid |-> s_axil_rresp != 2'b01)
    else $error("omr_regfile: EXOKAY read response");

    // rst at the previous clock edge (0 before the first edge: until that edge the registers of
    // a synchronous reset still hold their random initial values)
    bit rst_d = 1'b0;
    always @(posedge clk) rst_d <= rst;

    // Valid outputs low from the second reset cycle on (replaces a check for unknown valids and
    // readies, which a two-state simulation cannot see)
    a_reset_idle :
    assert property (@(posedge clk) rst && rst_d |-> !s_axil_bvalid && !s_axil_rvalid &&
        !m_db_valid && !m_qpcfg_valid && !m_ctx_req_valid && !m_cqcmd_valid)
    else $error("omr_regfile: valid output high in reset");

    // ---------------------------------------------------------------------------------------------
    // Output streams
    // ---------------------------------------------------------------------------------------------
    a_db_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_db_valid && !m_db_ready |=> m_db_valid && $stable(
        {m_db_qpn, m_db_sq_pi}
    ))
    else $error("omr_regfile: db valid dropped or payload changed before ready");

    a_qpcfg_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_qpcfg_valid && !m_qpcfg_ready |=> m_qpcfg_valid && $stable(
        {m_qpcfg_qpn, m_qpcfg_class, m_qpcfg_state}
    ))
    else $error("omr_regfile: qpcfg valid dropped or payload changed before ready");

    a_ctx_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_ctx_req_valid && !m_ctx_req_ready |=> m_ctx_req_valid &&
        $stable(
        {m_ctx_req_qpn, m_ctx_req_write, m_ctx_req_wmask, m_ctx_req_wdata}
    ))
    else $error("omr_regfile: ctx_req valid dropped or payload changed before ready");

    a_ctx_mask :
    assert property (@(posedge clk) disable iff (rst)
        m_ctx_req_valid && m_ctx_req_write |-> m_ctx_req_wmask != '0)
    else $error("omr_regfile: context write with an empty mask");

    a_cqcmd_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_cqcmd_valid && !m_cqcmd_ready |=> m_cqcmd_valid &&
        $stable(
        {m_cqcmd_op, m_cqcmd_cqn, m_cqcmd_base, m_cqcmd_ci}
    ))
    else $error("omr_regfile: cqcmd valid dropped or payload changed before ready");

    // No doorbell lost: performed doorbell writes minus doorbells handed over is 0 or 1; a waiting
    // doorbell is presented once its context write of sq_pi has been accepted (sq_ctx_pend low)
    int unsigned db_waiting;

    always @(posedge clk) begin
        if (rst) begin
            db_waiting <= 0;
        end else begin
            db_waiting <= db_waiting + (we_sq_db ? 1 : 0) - (m_db_valid && m_db_ready ? 1 : 0);
        end
    end

    a_db_kept :
    assert property (@(posedge clk) disable iff (rst)
        (db_waiting <= 1) && (m_db_valid == ((db_waiting == 1) && !sq_ctx_pend)))
    else $error("omr_regfile: doorbell lost or duplicated (%0d waiting)", db_waiting);

    c_db_backpressure :
    cover property (@(posedge clk) disable iff (rst) m_db_valid && !m_db_ready);

endmodule

bind omr_regfile omr_regfile_chk #(
    .QPN_W(QPN_W),
    .CQN_W(CQN_W)
) u_omr_regfile_chk (
    .clk            (clk),
    .rst            (rst),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .m_db_valid     (m_db_valid),
    .m_db_ready     (m_db_ready),
    .m_db_qpn       (m_db_qpn),
    .m_db_sq_pi     (m_db_sq_pi),
    .m_qpcfg_valid  (m_qpcfg_valid),
    .m_qpcfg_ready  (m_qpcfg_ready),
    .m_qpcfg_qpn    (m_qpcfg_qpn),
    .m_qpcfg_class  (m_qpcfg_class),
    .m_qpcfg_state  (m_qpcfg_state),
    .m_ctx_req_valid(m_ctx_req_valid),
    .m_ctx_req_ready(m_ctx_req_ready),
    .m_ctx_req_qpn  (m_ctx_req_qpn),
    .m_ctx_req_write(m_ctx_req_write),
    .m_ctx_req_wmask(m_ctx_req_wmask),
    .m_ctx_req_wdata(m_ctx_req_wdata),
    .m_cqcmd_valid  (m_cqcmd_valid),
    .m_cqcmd_ready  (m_cqcmd_ready),
    .m_cqcmd_op     (m_cqcmd_op),
    .m_cqcmd_cqn    (m_cqcmd_cqn),
    .m_cqcmd_base   (m_cqcmd_base),
    .m_cqcmd_ci     (m_cqcmd_ci),
    .we_sq_db       (we_sq_db),
    .sq_ctx_pend    (sq_ctx_pend)
);

`default_nettype wire
