// omr_txb_rsp_err: gather errors of read-response frames. Each accepted read-response command
// writes its QPN, PSN, MSN and destination bundle into a ring (omr_ram_1r1w, DEPTH words) in
// frame order; each read-response frame result (frame order too) marks its word failed when the
// gather had an error. A release pointer follows the results one word per cycle: a word that
// did not fail is freed at once; a failed word is read and held in an output register until it
// has been taken both as a QP error report (m_qperr, to the completion unit) and as a NAK remote
// operational error request (m_nak, to the ACK path) with the response's PSN and MSN, then it
// is freed. room is 1 while a word is free; the TX frame builder accepts a read-response
// command only then, so every failed frame has its word and no report or NAK is lost; words
// that wait to be taken hold only new read-response commands.
// Latency: result to m_qperr_valid and m_nak_valid 3 cycles (release step, RAM read, register)
// when the words before it are released.
// Handshakes: s_cmd and s_res are pulses (no ready); m_qperr and m_nak valid/ready, each held
// and stable until taken.
`default_nettype none
`include "omr_defs.vh"

module omr_txb_rsp_err #(
    parameter integer QPN_W = 14,
    // Ring words: a power of two, 4 to 64, at least the read-response commands accepted and
    // without a result at any time
    parameter integer DEPTH = 32
) (
    // Clock and reset
    input  wire                        clk,
    input  wire                        rst,
    // Accepted read-response commands (frame order)
    input  wire                        s_cmd_valid,
    input  wire [           QPN_W-1:0] s_cmd_qpn,
    input  wire [      `OMR_PSN_W-1:0] s_cmd_psn,
    input  wire [      `OMR_MSN_W-1:0] s_cmd_msn,
    input  wire [      `OMR_MAC_W-1:0] s_cmd_dmac,
    input  wire [       `OMR_IP_W-1:0] s_cmd_dip,
    input  wire                        s_cmd_vlan_en,
    input  wire [ `OMR_VLAN_TCI_W-1:0] s_cmd_vlan_tci,
    input  wire [`OMR_QPN_FIELD_W-1:0] s_cmd_rqpn,
    input  wire [ `OMR_UDP_PORT_W-1:0] s_cmd_sport,
    input  wire [                 5:0] s_cmd_dscp,
    // Read-response frame results (frame order)
    input  wire                        s_res_valid,
    input  wire                        s_res_err,
    // A command may be accepted (a word is free)
    output wire                        room,
    // QP error report
    output wire                        m_qperr_valid,
    input  wire                        m_qperr_ready,
    output wire [           QPN_W-1:0] m_qperr_qpn,
    // NAK request to the ACK path
    output wire                        m_nak_valid,
    input  wire                        m_nak_ready,
    output wire [           QPN_W-1:0] m_nak_qpn,
    output wire [      `OMR_PSN_W-1:0] m_nak_psn,
    output wire [      `OMR_MSN_W-1:0] m_nak_msn,
    output wire [     `OMR_SYND_W-1:0] m_nak_synd,
    output wire [      `OMR_MAC_W-1:0] m_nak_dmac,
    output wire [       `OMR_IP_W-1:0] m_nak_dip,
    output wire                        m_nak_vlan_en,
    output wire [ `OMR_VLAN_TCI_W-1:0] m_nak_vlan_tci,
    output wire [`OMR_QPN_FIELD_W-1:0] m_nak_rqpn,
    output wire [ `OMR_UDP_PORT_W-1:0] m_nak_sport,
    output wire [                 5:0] m_nak_dscp
);

    localparam integer AW = $clog2(DEPTH);
    localparam integer INFO_W = QPN_W + `OMR_PSN_W + `OMR_MSN_W + `OMR_MAC_W + `OMR_IP_W + 1 +
        `OMR_VLAN_TCI_W + `OMR_QPN_FIELD_W + `OMR_UDP_PORT_W + 6;
    // NAK remote operational error
    localparam [`OMR_SYND_W-1:0] SYND_REMOTE_OP = {`OMR_SYND_KIND_NAK, 5'd3};
    localparam [1:0] R_SCAN = 2'd0;  // release words that did not fail; read a failed one
    localparam [1:0] R_LOAD = 2'd1;  // the failed word arrives from the RAM
    localparam [1:0] R_HOLD = 2'd2;  // report and NAK offered until both are taken

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((DEPTH < 4) || (DEPTH > 64) || (DEPTH != (1 << AW))) begin : g_bad_depth
            omr_param_error_txb_rsp_err_depth u_error ();
        end
        if ((QPN_W < 1) || (QPN_W > 24)) begin : g_bad_qpn_w
            omr_param_error_txb_rsp_err_qpn_w u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Ring pointers (one extra bit tells full from empty) and failed flags
    // ---------------------------------------------------------------------------------------------
    reg [AW:0] wr_ptr_reg;  // next command's word
    reg [AW:0] res_ptr_reg;  // next result's word
    reg [AW:0] rel_ptr_reg;  // next word to release
    reg [DEPTH-1:0] fail_reg;
    reg [1:0] r_reg;
    reg q_pend_reg;  // report not yet taken
    reg n_pend_reg;  // NAK not yet taken

    wire [AW:0] used = wr_ptr_reg - rel_ptr_reg;
    wire scan_any = (r_reg == R_SCAN) && (rel_ptr_reg != res_ptr_reg);
    wire scan_fail = scan_any && fail_reg[rel_ptr_reg[AW-1:0]];
    wire scan_free = scan_any && !fail_reg[rel_ptr_reg[AW-1:0]];
    wire q_take = q_pend_reg && m_qperr_ready;
    wire n_take = n_pend_reg && m_nak_ready;
    // both offers taken, in this cycle or before
    wire hold_done = (r_reg == R_HOLD) && (!q_pend_reg || q_take) && (!n_pend_reg || n_take);

    assign room = !used[AW];

    always @(posedge clk) begin
        if (rst) begin
            wr_ptr_reg  <= {(AW + 1) {1'b0}};
            res_ptr_reg <= {(AW + 1) {1'b0}};
            rel_ptr_reg <= {(AW + 1) {1'b0}};
            r_reg       <= R_SCAN;
            q_pend_reg  <= 1'b0;
            n_pend_reg  <= 1'b0;
        end else begin
            if (s_cmd_valid) begin
                wr_ptr_reg <= wr_ptr_reg + 1'b1;
            end
            if (s_res_valid) begin
                res_ptr_reg <= res_ptr_reg + 1'b1;
            end
            if (scan_free || hold_done) begin
                rel_ptr_reg <= rel_ptr_reg + 1'b1;
            end
            case (r_reg)
                R_SCAN: begin
                    if (scan_fail) begin
                        r_reg <= R_LOAD;
                    end
                end
                R_LOAD: begin
                    r_reg      <= R_HOLD;
                    q_pend_reg <= 1'b1;
                    n_pend_reg <= 1'b1;
                end
                default: begin
                    if (q_take) begin
                        q_pend_reg <= 1'b0;
                    end
                    if (n_take) begin
                        n_pend_reg <= 1'b0;
                    end
                    if (hold_done) begin
                        r_reg <= R_SCAN;
                    end
                end
            endcase
        end
    end

    // A result's flag is written before the release pointer can reach its word (a result
    // advances res_ptr in the same cycle, and the release stops at res_ptr)
    always @(posedge clk) begin
        if (s_res_valid) begin
            fail_reg[res_ptr_reg[AW-1:0]] <= s_res_err;
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Word RAM: written at the command's word (free: the room rule), read at a failed word
    // (occupied); the two addresses never meet
    // ---------------------------------------------------------------------------------------------
    wire [INFO_W-1:0] info_rd;
    reg  [INFO_W-1:0] out_reg;

    omr_ram_1r1w #(
        .WIDTH(INFO_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk(clk),
        .wr_en(s_cmd_valid),
        .wr_addr(wr_ptr_reg[AW-1:0]),
        .wr_data({
            s_cmd_qpn,
            s_cmd_psn,
            s_cmd_msn,
            s_cmd_dmac,
            s_cmd_dip,
            s_cmd_vlan_en,
            s_cmd_vlan_tci,
            s_cmd_rqpn,
            s_cmd_sport,
            s_cmd_dscp
        }),
        .rd_en(scan_fail),
        .rd_addr(rel_ptr_reg[AW-1:0]),
        .rd_data(info_rd)
    );

    always @(posedge clk) begin
        if (r_reg == R_LOAD) begin
            out_reg <= info_rd;
        end
    end

    assign m_qperr_valid = q_pend_reg;
    assign m_nak_valid = n_pend_reg;
    assign m_nak_synd = SYND_REMOTE_OP;
    assign {m_nak_qpn, m_nak_psn, m_nak_msn, m_nak_dmac, m_nak_dip, m_nak_vlan_en, m_nak_vlan_tci,
            m_nak_rqpn, m_nak_sport, m_nak_dscp} = out_reg;
    assign m_qperr_qpn = m_nak_qpn;

endmodule

`default_nettype wire
