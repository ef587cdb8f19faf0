// omr_txb_frame_ring: the commands of one class of the TX frame builder (request packets or read
// responses), one word each in acceptance order, from the command's acceptance until its frame
// has left the frame queue and any QP error report (and NAK) of it has been taken. Each word
// keeps, in flops, a copy of the command's QPN and the flags ended (a QP notice ended it), cut
// and cut_k (its gather was stopped after cut_k slice reads) and failed (its gather had an
// error); with NAK = 1 a RAM beside it holds the NAK fields (INFO_W bits) of the word.
// QP notice: a served notice (s_end_valid, the registered notice of omr_qp_notice) ends every
// word of its QPN (one comparator per word); a command accepted in that cycle, or offered then
// and accepted later, is ended too. An ended word's frame is dropped by the emitter (head_ended)
// and its failed gather gives no report and no NAK. Pointers, in ring order: acc (next command),
// adm (head command of the command slice), job (head writer job), res (next result), pop (frame
// queue head), rel (report scan), free (oldest word; it follows rel and pop).
// Report scan: rel follows the results one word per cycle; a failed word that is not ended is
// loaded (RAM read, one cycle) and offered as a QP error report and a NAK until both are taken;
// a word ended before its offer is skipped. room is 1 while a word is free.
// Latency: result to m_qperr_valid 3 cycles when no word before it waits. Outputs are registers
// or selects of registers; s_* are pulses (no ready) but for m_qperr and m_nak (valid/ready,
// held and stable until taken).
`default_nettype none
`include "omr_defs.vh"

module omr_txb_frame_ring #(
    // Words: at least the commands of the class accepted and not released (frame credits of the
    // class + the command slice's 2 + 2); 4 to 128, any number
    parameter integer QPN_W   = 14,
    parameter integer DEPTH   = 68,
    // 1: a failed word also gives a NAK with its INFO_W-bit fields (RAM); 0: report only
    parameter integer NAK     = 0,
    parameter integer INFO_W  = 1,
    // Width of a cut's slice-read count (slices per packet below 2^CUT_K_W)
    parameter integer CUT_K_W = 5
) (
    // Clock and reset
    input  wire               clk,
    input  wire               rst,
    // QP notice served (ends the words of its QPN)
    input  wire               s_end_valid,
    input  wire [  QPN_W-1:0] s_end_qpn,
    // Command stream of the class at the builder's input (observed)
    input  wire               s_cmd_valid,
    input  wire               s_cmd_ready,
    input  wire [  QPN_W-1:0] s_cmd_qpn,
    input  wire [ INFO_W-1:0] s_cmd_info,
    output wire               room,
    // Admission of the head command; its word's ended flag (with the notice served now)
    input  wire               s_adm_valid,
    output wire               adm_ended,
    // Gather of the packet admitted last stopped after s_cut_k slice reads
    input  wire               s_cut_valid,
    input  wire [CUT_K_W-1:0] s_cut_k,
    // Writer: head job taken; head job cut before any read; the current job's cut
    input  wire               s_job_start,
    output wire               job_cut0,
    output wire               cur_cut,
    output wire [CUT_K_W-1:0] cur_k,
    // Frame results (frame order)
    input  wire               s_res_valid,
    input  wire               s_res_err,
    // Frame queue head taken by the emitter (sent or dropped); the head's ended flag and QPN
    input  wire               s_pop,
    output wire               head_ended,
    output wire [  QPN_W-1:0] head_qpn,
    // QP error report
    output wire               m_qperr_valid,
    input  wire               m_qperr_ready,
    output wire [  QPN_W-1:0] m_qperr_qpn,
    // NAK (NAK = 1)
    output wire               m_nak_valid,
    input  wire               m_nak_ready,
    output wire [ INFO_W-1:0] m_nak_info
);

    localparam integer AW = $clog2(DEPTH);
    localparam integer K_W = CUT_K_W;
    localparam integer LAST_I = DEPTH - 1;
    localparam [AW-1:0] LAST = LAST_I[AW-1:0];
    localparam [1:0] R_SCAN = 2'd0;  // skip words without a report; read a failed one
    localparam [1:0] R_LOAD = 2'd1;  // the failed word arrives from the RAM
    localparam [1:0] R_HOLD = 2'd2;  // report and NAK offered until both are taken

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if ((DEPTH < 4) || (DEPTH > 128)) begin : g_bad_depth
            omr_param_error_txb_frame_ring_depth u_error ();
        end
        if ((QPN_W < 1) || (QPN_W > 24)) begin : g_bad_qpn_w
            omr_param_error_txb_frame_ring_qpn_w u_error ();
        end
        if ((NAK != 0 && NAK != 1) || (INFO_W < 1)) begin : g_bad_nak
            omr_param_error_txb_frame_ring_nak u_error ();
        end
    endgenerate

    // Ring pointers with a wrap bit ({wrap, index}) where two are compared; index only else
    function [AW:0] ptr_inc;
        input [AW:0] p;
        begin
            ptr_inc = (p[AW-1:0] == LAST) ? {~p[AW], {AW{1'b0}}} : {p[AW], p[AW-1:0] + 1'b1};
        end
    endfunction

    function [AW-1:0] idx_inc;
        input [AW-1:0] p;
        begin
            idx_inc = (p == LAST) ? {AW{1'b0}} : p + 1'b1;
        end
    endfunction

    reg [AW:0] acc_ptr_reg;
    reg [AW:0] res_ptr_reg;
    reg [AW:0] pop_ptr_reg;
    reg [AW:0] rel_ptr_reg;
    reg [AW:0] free_ptr_reg;
    reg [AW-1:0] adm_ptr_reg;
    reg [AW-1:0] seq_ptr_reg;  // word of the packet admitted last
    reg [AW-1:0] job_ptr_reg;
    reg [AW-1:0] cur_ptr_reg;  // word of the writer job taken last
    reg [1:0] r_reg;
    reg q_pend_reg;  // report offered, not yet taken
    reg n_pend_reg;  // NAK offered, not yet taken
    reg offer_end_reg;  // the command offered at the input is of an ended QPN

    // Words
    reg [QPN_W-1:0] qpn_reg[0:DEPTH-1];
    reg [K_W-1:0] k_reg[0:DEPTH-1];
    reg [DEPTH-1:0] ended_reg;
    reg [DEPTH-1:0] cut_reg;
    reg [DEPTH-1:0] fail_reg;
    reg [DEPTH-1:0] match;
    wire [DEPTH-1:0] ended_now = ended_reg | match;

    wire acc = s_cmd_valid && s_cmd_ready;
    wire in_match = s_end_valid && (s_cmd_qpn == s_end_qpn);
    wire acc_ended = in_match || offer_end_reg;
    wire [AW-1:0] acc_idx = acc_ptr_reg[AW-1:0];
    wire [AW-1:0] res_idx = res_ptr_reg[AW-1:0];
    wire [AW-1:0] rel_idx = rel_ptr_reg[AW-1:0];
    integer j;

    // The command offered and not taken stays offered (handshake rule), so a notice that names it
    // is remembered until it is accepted
    always @(posedge clk) begin
        if (rst) begin
            offer_end_reg <= 1'b0;
        end else begin
            offer_end_reg <= s_cmd_valid && !s_cmd_ready && acc_ended;
        end
    end

    // Notice compare: one comparator per word (free words too: their flags are rewritten at
    // acceptance)
    always @* begin
        for (j = 0; j < DEPTH; j = j + 1) begin
            match[j] = s_end_valid && (qpn_reg[j] == s_end_qpn);
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Word writes: one enable per word (decoded pointers)
    // ---------------------------------------------------------------------------------------------
    genvar g;
    generate
        for (g = 0; g < DEPTH; g = g + 1) begin : g_word
            localparam [AW-1:0] IDX = g;
            wire acc_here = acc && (acc_idx == IDX);
            wire adm_here = s_adm_valid && (adm_ptr_reg == IDX);
            wire cut_here = s_cut_valid && (seq_ptr_reg == IDX);

            always @(posedge clk) begin
                if (acc_here) begin
                    qpn_reg[g] <= s_cmd_qpn;
                end
            end

            // An ended packet admitted is cut before any read; a later cut names its reads
            always @(posedge clk) begin
                if (adm_here) begin
                    k_reg[g] <= {K_W{1'b0}};
                end else if (cut_here) begin
                    k_reg[g] <= s_cut_k;
                end
            end

            always @(posedge clk) begin
                if (rst) begin
                    ended_reg[g] <= 1'b0;
                    cut_reg[g]   <= 1'b0;
                    fail_reg[g]  <= 1'b0;
                end else begin
                    ended_reg[g] <= acc_here ? acc_ended : ended_now[g];
                    if (acc_here) begin
                        cut_reg[g] <= 1'b0;
                    end else if (adm_here) begin
                        cut_reg[g] <= ended_now[g];
                    end else if (cut_here) begin
                        cut_reg[g] <= 1'b1;
                    end
                    if (acc_here) begin
                        fail_reg[g] <= 1'b0;
                    end else if (s_res_valid && (res_idx == IDX)) begin
                        fail_reg[g] <= s_res_err;
                    end
                end
            end
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Pointers
    // ---------------------------------------------------------------------------------------------
    wire full = (acc_ptr_reg[AW-1:0] == free_ptr_reg[AW-1:0]) &&
        (acc_ptr_reg[AW] != free_ptr_reg[AW]);
    // The oldest word is released once the report scan and the frame queue have both passed it
    wire free_adv = (free_ptr_reg != rel_ptr_reg) && (free_ptr_reg != pop_ptr_reg);
    wire scan_any = (r_reg == R_SCAN) && (rel_ptr_reg != res_ptr_reg);
    wire scan_fail = scan_any && fail_reg[rel_idx] && !ended_now[rel_idx];
    wire scan_skip = scan_any && !scan_fail;
    wire load_abort = (r_reg == R_LOAD) && ended_now[rel_idx];
    wire q_take = q_pend_reg && m_qperr_ready;
    wire n_take = n_pend_reg && m_nak_ready;
    // both offers taken, in this cycle or before
    wire hold_done = (r_reg == R_HOLD) && (!q_pend_reg || q_take) && (!n_pend_reg || n_take);

    assign room = !full;

    always @(posedge clk) begin
        if (rst) begin
            acc_ptr_reg  <= {(AW + 1) {1'b0}};
            res_ptr_reg  <= {(AW + 1) {1'b0}};
            pop_ptr_reg  <= {(AW + 1) {1'b0}};
            rel_ptr_reg  <= {(AW + 1) {1'b0}};
            free_ptr_reg <= {(AW + 1) {1'b0}};
            adm_ptr_reg  <= {AW{1'b0}};
            seq_ptr_reg  <= {AW{1'b0}};
            job_ptr_reg  <= {AW{1'b0}};
            cur_ptr_reg  <= {AW{1'b0}};
        end else begin
            if (acc) begin
                acc_ptr_reg <= ptr_inc(acc_ptr_reg);
            end
            if (s_adm_valid) begin
                adm_ptr_reg <= idx_inc(adm_ptr_reg);
                seq_ptr_reg <= adm_ptr_reg;
            end
            if (s_job_start) begin
                job_ptr_reg <= idx_inc(job_ptr_reg);
                cur_ptr_reg <= job_ptr_reg;
            end
            if (s_res_valid) begin
                res_ptr_reg <= ptr_inc(res_ptr_reg);
            end
            if (s_pop) begin
                pop_ptr_reg <= ptr_inc(pop_ptr_reg);
            end
            if (scan_skip || load_abort || hold_done) begin
                rel_ptr_reg <= ptr_inc(rel_ptr_reg);
            end
            if (free_adv) begin
                free_ptr_reg <= ptr_inc(free_ptr_reg);
            end
        end
    end

    // ---------------------------------------------------------------------------------------------
    // Report and NAK of a failed word
    // ---------------------------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst) begin
            r_reg      <= R_SCAN;
            q_pend_reg <= 1'b0;
            n_pend_reg <= 1'b0;
        end else begin
            case (r_reg)
                R_SCAN: begin
                    if (scan_fail) begin
                        r_reg <= R_LOAD;
                    end
                end
                R_LOAD: begin
                    if (load_abort) begin
                        r_reg <= R_SCAN;
                    end else begin
                        r_reg      <= R_HOLD;
                        q_pend_reg <= 1'b1;
                        n_pend_reg <= (NAK != 0);
                    end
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

    reg [QPN_W-1:0] out_qpn_reg;

    always @(posedge clk) begin
        if (r_reg == R_LOAD) begin
            out_qpn_reg <= qpn_reg[rel_idx];
        end
    end

    // NAK fields: written at the command's word (free: the room rule), read at a failed word
    // (occupied); the two addresses never meet
    generate
        if (NAK != 0) begin : g_info
            wire [INFO_W-1:0] info_rd;
            reg  [INFO_W-1:0] out_info_reg;

            omr_ram_1r1w #(
                .WIDTH(INFO_W),
                .DEPTH(DEPTH)
            ) u_ram (
                .clk    (clk),
                .wr_en  (acc),
                .wr_addr(acc_idx),
                .wr_data(s_cmd_info),
                .rd_en  (scan_fail),
                .rd_addr(rel_idx),
                .rd_data(info_rd)
            );

            always @(posedge clk) begin
                if (r_reg == R_LOAD) begin
                    out_info_reg <= info_rd;
                end
            end

            assign m_nak_info = out_info_reg;
        end else begin : g_no_info
            wire unused_info = ^{s_cmd_info, m_nak_ready};

            assign m_nak_info = {INFO_W{1'b0}};
        end
    endgenerate

    assign m_qperr_valid = q_pend_reg;
    assign m_qperr_qpn   = out_qpn_reg;
    assign m_nak_valid   = n_pend_reg;

    // ---------------------------------------------------------------------------------------------
    // Flags for the sequencer, the writer and the emitter
    // ---------------------------------------------------------------------------------------------
    assign adm_ended     = ended_now[adm_ptr_reg];
    assign job_cut0      = cut_reg[job_ptr_reg] && (k_reg[job_ptr_reg] == {K_W{1'b0}});
    assign cur_cut       = cut_reg[cur_ptr_reg];
    assign cur_k         = k_reg[cur_ptr_reg];
    assign head_ended    = ended_reg[pop_ptr_reg[AW-1:0]];
    assign head_qpn      = qpn_reg[pop_ptr_reg[AW-1:0]];

endmodule

`default_nettype wire
