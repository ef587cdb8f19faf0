// omr_ack_rsp: classification of RDMA Read responses for the requester ACK handling's job table
// (Transport, "RDMA Read, requester", step 3), one job's head response at a time. Three ways in:
// - a response job's walk stops at a control segment (s_stop_*, from the release step): the stop
//   WQE (Read or not, span n, length L, nseg) is kept for the job, and its head is classified;
// - a job's head advanced from its merged responses (s_cont_*, when no stop comes): classified
//   against the kept stop WQE; stage S1 takes the stop WQE (its first PSN w and SQ index are the
//   job's una_wqe_psn and sq_done) and the job's fields and finds e (the job's una_psn, or w
//   when that is before w) and the order of q against e and next_psn; stage S2 checks position
//   and payload length of a response at e and gives the result: DUP, UNEXPECTED, IMPLIED_NAK
//   (force ubx := e; e + 1 flagged), MALFORMED, or accepted (force ubx := q + 1; wait for the
//   placement report when it is the last response);
// - a response job without a stop (drop job, re-read AXI error, no WQE outstanding) is picked in
//   the write-back phase (fin_cand, lowest first, when S2 is idle): QP_STATE, UNEXPECTED or DUP.
// Each result updates its job (res_*) and registers one decision to the placement unit (m_dec).
// Latency: stop beat or cont to result 2 cycles, to decision valid 3 cycles; a pick to result 0.
// Handshakes: none (the job table never stalls a stop; the decision output is always taken).
`default_nettype none
`include "omr_defs.vh"

module omr_ack_rsp #(
    // QPN width, 1 to 14
    parameter QPN_W   = 14,
    // Job slots, a power of two from 2 to 32
    parameter NJOBS   = 8,
    // Placement slot index width, 1 to 6
    parameter RSLOT_W = 4
) (
    // Clock and reset
    input  wire                             clk,
    input  wire                             rst,
    // Stop of a response job's walk at a control segment
    input  wire                             s_stop_valid,
    input  wire [        $clog2(NJOBS)-1:0] s_stop_slot,
    input  wire                             s_stop_read,
    input  wire [           `OMR_PSN_W-1:0] s_stop_span,
    input  wire [       `OMR_MSG_LEN_W-1:0] s_stop_len,
    input  wire [                      2:0] s_stop_nseg,
    // Head of a job with a kept stop WQE to classify (never with s_stop_valid)
    input  wire                             s_cont_valid,
    input  wire [        $clog2(NJOBS)-1:0] s_cont_slot,
    // Job fields: head response PSN, una_wqe_psn and sq_done (the stop WQE's first PSN and SQ
    // index), una_psn as the job's classifications left it, next_psn read, MTU code (clamped),
    // QPN, the head's placement slot, SQ base and log
    input  wire [     NJOBS*`OMR_PSN_W-1:0] job_q,
    input  wire [     NJOBS*`OMR_PSN_W-1:0] job_w,
    input  wire [ NJOBS*`OMR_SEG_IDX_W-1:0] job_sqd,
    // Per placement slot: the response's {first, last} and payload length
    input  wire [         (2<<RSLOT_W)-1:0] slot_rpos,
    input  wire [        (13<<RSLOT_W)-1:0] slot_plen,
    input  wire [     NJOBS*`OMR_PSN_W-1:0] job_una,
    input  wire [     NJOBS*`OMR_PSN_W-1:0] job_npsn,
    input  wire [              NJOBS*3-1:0] job_mtu,
    input  wire [          NJOBS*QPN_W-1:0] job_qpn,
    input  wire [        NJOBS*RSLOT_W-1:0] job_rslot,
    input  wire [NJOBS*(`OMR_ADDR_W-6)-1:0] job_sqb,
    input  wire [              NJOBS*4-1:0] job_sqlog,
    // Write-back phase candidates without a stop, and their kind
    input  wire [                NJOBS-1:0] fin_cand,
    input  wire [                NJOBS-1:0] fin_drop,
    input  wire [                NJOBS-1:0] fin_dmaerr,
    // Jobs ended by a QP notice: a result for one is a discard with reason QP_STATE
    input  wire [                NJOBS-1:0] job_end,
    // Result for one job per cycle
    output wire                             res_valid,
    output wire [        $clog2(NJOBS)-1:0] res_slot,
    output wire                             res_force,
    output wire [           `OMR_PSN_W-1:0] res_fval,
    output wire                             res_pwait,
    output wire                             res_seq,
    // The implied NAK's PSN is e + 1
    output wire                             res_inext,
    // Decision to the placement unit (registered)
    output reg                              m_dec_valid,
    output reg  [              RSLOT_W-1:0] m_dec_slot,
    output reg                              m_dec_place,
    output reg  [                      2:0] m_dec_reason,
    output reg  [                QPN_W-1:0] m_dec_qpn,
    output reg                              m_dec_last,
    output reg  [          `OMR_ADDR_W-7:0] m_dec_sq_base,
    output reg  [                      3:0] m_dec_sq_log,
    output reg  [       `OMR_SEG_IDX_W-1:0] m_dec_sq_idx,
    output reg  [                      2:0] m_dec_nseg,
    output reg  [                     31:0] m_dec_off
);

    localparam PSN_W = `OMR_PSN_W;
    localparam SLOT_W = $clog2(NJOBS);
    localparam SQ_W = `OMR_SEG_IDX_W;
    localparam BASE_W = `OMR_ADDR_W - 6;
    localparam [2:0] R_NONE = 3'd0;
    localparam [2:0] R_DUP = 3'd1;
    localparam [2:0] R_UNEXP = 3'd2;
    localparam [2:0] R_MALF = 3'd3;
    localparam [2:0] R_IMPL = 3'd4;
    localparam [2:0] R_QPS = 3'd5;
    localparam RSLOTS = 1 << RSLOT_W;
    localparam LEN_W = `OMR_MSG_LEN_W;
    localparam JF_W = PSN_W + PSN_W + SQ_W + PSN_W + PSN_W + 3 + QPN_W + RSLOT_W + BASE_W + 4 +
        1 + PSN_W + LEN_W + 3;
    localparam FF_W = PSN_W + PSN_W + QPN_W + RSLOT_W;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((NJOBS < 2) || (NJOBS > 32) || (NJOBS != (1 << SLOT_W))) begin : g_bad_jobs
            omr_param_error_ack_rsp_njobs u_error ();
        end
        if ((RSLOT_W < 1) || (RSLOT_W > 6)) begin : g_bad_rslot_w
            omr_param_error_ack_rsp_rslot_w u_error ();
        end
    endgenerate

    function psn_before;  // PSN a is before PSN b (half range)
        input [PSN_W-1:0] a;
        input [PSN_W-1:0] b;
        reg [PSN_W-1:0] d;
        begin
            d          = b - a;
            psn_before = (d != {PSN_W{1'b0}}) && !d[PSN_W-1];
        end
    endfunction

    // ---------------------------------------------------------------------------------------------
    // Stop WQE per job, kept from the stop beat for the job's later heads
    // ---------------------------------------------------------------------------------------------
    reg [      NJOBS-1:0] st_read_reg;
    reg [NJOBS*PSN_W-1:0] st_span_reg;
    reg [NJOBS*LEN_W-1:0] st_len_reg;
    reg [    NJOBS*3-1:0] st_nseg_reg;
    genvar j;
    generate
        for (j = 0; j < NJOBS; j = j + 1) begin : g_st
            always @(posedge clk) begin
                if (s_stop_valid && (s_stop_slot == j)) begin
                    st_read_reg[j]              <= s_stop_read;
                    st_span_reg[PSN_W*j+:PSN_W] <= s_stop_span;
                    st_len_reg[LEN_W*j+:LEN_W]  <= s_stop_len;
                    st_nseg_reg[3*j+:3]         <= s_stop_nseg;
                end
            end
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Job fields by slot (one select for S1, one for the write-back pick)
    // ---------------------------------------------------------------------------------------------
    wire [NJOBS*JF_W-1:0] jf_vec;
    generate
        for (j = 0; j < NJOBS; j = j + 1) begin : g_jf
            assign jf_vec[JF_W*j+:JF_W] = {
                job_q[PSN_W*j+:PSN_W],
                job_w[PSN_W*j+:PSN_W],
                job_sqd[SQ_W*j+:SQ_W],
                job_una[PSN_W*j+:PSN_W],
                job_npsn[PSN_W*j+:PSN_W],
                job_mtu[3*j+:3],
                job_qpn[QPN_W*j+:QPN_W],
                job_rslot[RSLOT_W*j+:RSLOT_W],
                job_sqb[BASE_W*j+:BASE_W],
                job_sqlog[4*j+:4],
                st_read_reg[j],
                st_span_reg[PSN_W*j+:PSN_W],
                st_len_reg[LEN_W*j+:LEN_W],
                st_nseg_reg[3*j+:3]
            };
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // S1: the stop WQE and the job's fields; e and the PSN order of q. The job's fields are read
    // here, a cycle after the stop beat or the cont pick: a stop releases nothing, and a result
    // (S2) updates its job's una_psn before the next head of that job can be picked.
    // ---------------------------------------------------------------------------------------------
    reg              v1_reg;
    reg [SLOT_W-1:0] slot1_reg;

    always @(posedge clk) begin
        if (rst) begin
            v1_reg <= 1'b0;
        end else begin
            v1_reg <= s_stop_valid || s_cont_valid;
        end
    end

    always @(posedge clk) begin
        if (s_stop_valid || s_cont_valid) begin
            slot1_reg <= s_stop_valid ? s_stop_slot : s_cont_slot;
        end
    end

    wire [  PSN_W-1:0] q1;
    wire [  PSN_W-1:0] w1;
    wire [   SQ_W-1:0] sqd1;
    wire [  PSN_W-1:0] una1;
    wire [  PSN_W-1:0] npsn1;
    wire [        2:0] mtu1;
    wire [  QPN_W-1:0] qpn1;
    wire [RSLOT_W-1:0] rslot1;
    wire [ BASE_W-1:0] sqb1;
    wire [        3:0] sqlog1;
    wire               read1;
    wire [  PSN_W-1:0] span1;
    wire [  LEN_W-1:0] len1;
    wire [        2:0] nseg1;
    wire [        1:0] rpos1;
    wire [       12:0] plen1;

    omr_ack_sel #(
        .W(JF_W),
        .N(NJOBS)
    ) u_s1_sel (
        .in(jf_vec),
        .idx(slot1_reg),
        .out({
            q1, w1, sqd1, una1, npsn1, mtu1, qpn1, rslot1, sqb1, sqlog1, read1, span1, len1, nseg1
        })
    );

    wire [RSLOTS*15-1:0] sf_vec;
    generate
        for (j = 0; j < RSLOTS; j = j + 1) begin : g_sf
            assign sf_vec[15*j+:15] = {slot_rpos[2*j+:2], slot_plen[13*j+:13]};
        end
    endgenerate

    omr_ack_sel #(
        .W(15),
        .N(RSLOTS)
    ) u_s1_slot_sel (
        .in (sf_vec),
        .idx(rslot1),
        .out({rpos1, plen1})
    );

    wire [  PSN_W-1:0] e1 = (read1 && psn_before(una1, w1)) ? w1 : una1;
    wire [  PSN_W-1:0] i1 = q1 - w1;
    wire               dup1 = psn_before(q1, e1);
    wire               unexp1 = !read1 || !psn_before(q1, npsn1);
    wire               impl1 = psn_before(e1, q1);

    // ---------------------------------------------------------------------------------------------
    // S2: position and payload checks of a response at e; the result
    // ---------------------------------------------------------------------------------------------
    reg                v2_reg;
    reg  [ SLOT_W-1:0] slot2_reg;
    reg  [        2:0] cls2_reg;  // R_DUP, R_UNEXP, R_IMPL, or R_NONE (q == e)
    reg  [  PSN_W-1:0] i2_reg;
    reg                first2_reg;
    reg                last2_reg;
    reg  [        1:0] rpos2_reg;
    reg  [       12:0] plen2_reg;
    reg  [       31:0] len2_reg;
    reg  [        3:0] mlog2_reg;
    reg  [  PSN_W-1:0] e2_reg;
    reg  [  PSN_W-1:0] q2_reg;
    reg  [  QPN_W-1:0] qpn2_reg;
    reg  [RSLOT_W-1:0] rslot2_reg;
    reg  [ BASE_W-1:0] sqb2_reg;
    reg  [        3:0] sqlog2_reg;
    reg  [   SQ_W-1:0] sqd2_reg;
    reg  [        2:0] nseg2_reg;

    always @(posedge clk) begin
        if (rst) begin
            v2_reg <= 1'b0;
        end else begin
            v2_reg <= v1_reg;
        end
    end

    always @(posedge clk) begin
        if (v1_reg) begin
            slot2_reg  <= slot1_reg;
            cls2_reg   <= dup1 ? R_DUP : (unexp1 ? R_UNEXP : (impl1 ? R_IMPL : R_NONE));
            i2_reg     <= i1;
            first2_reg <= (i1 == {PSN_W{1'b0}});
            last2_reg  <= (i1 == span1 - 1'b1);
            rpos2_reg  <= rpos1;
            plen2_reg  <= plen1;
            len2_reg   <= len1;
            mlog2_reg  <= {1'b0, mtu1} + 4'd7;
            e2_reg     <= e1;
            q2_reg     <= q1;
            qpn2_reg   <= qpn1;
            rslot2_reg <= rslot1;
            sqb2_reg   <= sqb1;
            sqlog2_reg <= sqlog1;
            sqd2_reg   <= sqd1;
            nseg2_reg  <= nseg1;
        end
    end

    wire [      31:0] mtu2 = 32'd1 << mlog2_reg;
    wire [      31:0] off2 = {8'd0, i2_reg} << mlog2_reg;
    wire [      31:0] rem2 = len2_reg - off2;
    wire [      31:0] exp2 = (rem2 > mtu2) ? mtu2 : rem2;
    wire              ok2 = (rpos2_reg == {first2_reg, last2_reg}) && (exp2 == {19'd0, plen2_reg});
    wire              at_e2 = (cls2_reg == R_NONE);
    // A job ended while its head was in the two stages places nothing (the notice ends the QP's
    // Read in the placement unit too); its job is dropped, so only the decision matters
    wire              end2 = job_end[slot2_reg];
    wire              acc2 = at_e2 && ok2 && !end2;
    wire [       2:0] reason2 = end2 ? R_QPS : (at_e2 ? (ok2 ? R_NONE : R_MALF) : cls2_reg);

    // ---------------------------------------------------------------------------------------------
    // Write-back phase pick (when S2 is idle)
    // ---------------------------------------------------------------------------------------------
    wire              f_any;
    wire [SLOT_W-1:0] f_idx;
    wire [ NJOBS-1:0] unused_f_oh;

    omr_prio_enc #(
        .N(NJOBS)
    ) u_fin_enc (
        .in        (fin_cand),
        .out_valid (f_any),
        .out_idx   (f_idx),
        .out_onehot(unused_f_oh)
    );

    wire [NJOBS*FF_W-1:0] ff_vec;
    wire [     PSN_W-1:0] qf;
    wire [     PSN_W-1:0] unaf;
    wire [     QPN_W-1:0] qpnf;
    wire [   RSLOT_W-1:0] rslotf;

    generate
        for (j = 0; j < NJOBS; j = j + 1) begin : g_ff
            assign ff_vec[FF_W*j+:FF_W] = {
                job_q[PSN_W*j+:PSN_W],
                job_una[PSN_W*j+:PSN_W],
                job_qpn[QPN_W*j+:QPN_W],
                job_rslot[RSLOT_W*j+:RSLOT_W]
            };
        end
    endgenerate

    omr_ack_sel #(
        .W(FF_W),
        .N(NJOBS)
    ) u_f_sel (
        .in (ff_vec),
        .idx(f_idx),
        .out({qf, unaf, qpnf, rslotf})
    );

    wire f_take = f_any && !v2_reg;
    wire [2:0] reasonf = fin_drop[f_idx] ? R_QPS : ((fin_dmaerr[f_idx] || !psn_before(
        qf, unaf
    )) ? R_UNEXP : R_DUP);

    assign res_valid = v2_reg || f_take;
    assign res_slot  = v2_reg ? slot2_reg : f_idx;
    assign res_force = v2_reg && (acc2 || (cls2_reg == R_IMPL));
    assign res_fval  = acc2 ? (q2_reg + 1'b1) : e2_reg;
    assign res_pwait = v2_reg && acc2 && last2_reg;
    assign res_seq   = v2_reg && (cls2_reg == R_IMPL);
    // An implied NAK at e + 1: the response after the lost one
    localparam [PSN_W-1:0] PSN_ONE = {{(PSN_W - 1) {1'b0}}, 1'b1};
    wire [PSN_W-1:0] q2_minus_e2 = q2_reg - e2_reg;
    assign res_inext = v2_reg && (cls2_reg == R_IMPL) && (q2_minus_e2 == PSN_ONE);

    // ---------------------------------------------------------------------------------------------
    // Decision register
    // ---------------------------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst) begin
            m_dec_valid <= 1'b0;
        end else begin
            m_dec_valid <= v2_reg || f_take;
        end
    end

    always @(posedge clk) begin
        if (v2_reg) begin
            m_dec_slot    <= rslot2_reg;
            m_dec_place   <= acc2;
            m_dec_reason  <= reason2;
            m_dec_qpn     <= qpn2_reg;
            m_dec_last    <= last2_reg;
            m_dec_sq_base <= sqb2_reg;
            m_dec_sq_log  <= sqlog2_reg;
            m_dec_sq_idx  <= sqd2_reg;
            m_dec_nseg    <= nseg2_reg;
            m_dec_off     <= off2;
        end else if (f_take) begin
            m_dec_slot   <= rslotf;
            m_dec_place  <= 1'b0;
            m_dec_reason <= reasonf;
            m_dec_qpn    <= qpnf;
            m_dec_last   <= 1'b0;
        end
    end

endmodule

`default_nettype wire
