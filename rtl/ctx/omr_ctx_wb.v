// omr_ctx_wb: write-back engine of the context cache. A dirty victim takes, at the lookup
// decision, a write-back entry (WB_ENTRIES: its QPN, then its 128-byte line in the line RAM once
// the execute stage has copied it). The line becomes one DMA write of 128 bytes at cfg_ctx_base
// + qpn * 128 (DMA tag = entry). A write response without error frees the entry; one with an
// error sends the line again, up to WB_RETRIES times. After the last failure the QP is poisoned
// (its DRAM copy is stale) and reported: the entry carries its QP's mark (mark_match) until the
// lookup has written the QP's bit in the per-QP poison RAM, which it does when the entry's
// poison write (m_pmark, a lookup operation) reaches stage 2; mark_clr ends the entry's mark
// then, or earlier when the register file rewrites the QP's line. The entry frees once its mark
// ended, its poison write was taken and its report was taken. Context cache document, section
// "Errors".
// Write-back race: while an entry has a write-back pending, pend_match makes a new miss of that QP
// wait (parked) until the write response, so its fill never reads DRAM before the write-back has
// reached it; ev_free wakes parked misses when an entry frees or a write-back fails.
// Latency: victim data to m_wr_req_valid two cycles; first data beat one cycle after the request
// is taken. Handshakes: valid/ready; s_wr_rsp_ready is always high.
`default_nettype none

`include "omr_defs.vh"

module omr_ctx_wb #(
    parameter QPN_W      = 14,
    parameter DATA_W     = 512,
    parameter WB_ENTRIES = 16,
    parameter WB_RETRIES = 2
) (
    // Clock and reset
    input  wire                          clk,
    input  wire                          rst,
    // Configuration
    input  wire [       `OMR_ADDR_W-1:0] cfg_ctx_base,
    // Lookup stage 2 QP: pending write-back, mark held by a failed entry; free entry for a dirty
    // victim, allocation
    input  wire [             QPN_W-1:0] cmp_qpn,
    output wire                          pend_match,
    output wire                          mark_match,
    output wire                          free_valid,
    output wire [$clog2(WB_ENTRIES)-1:0] free_idx,
    input  wire                          alloc_valid,
    input  wire [             QPN_W-1:0] alloc_qpn,
    // The marks of the stage 2 QP's entries end: its poison bit is written, or the register file
    // rewrote its line
    input  wire                          mark_clr_valid,
    // Poison writes of failed write-backs (lookup operations)
    output wire                          m_pmark_valid,
    input  wire                          m_pmark_ready,
    output wire [             QPN_W-1:0] m_pmark_qpn,
    // Victim line from the execute stage
    input  wire                          s_wbd_valid,
    input  wire [$clog2(WB_ENTRIES)-1:0] s_wbd_idx,
    input  wire [        `OMR_CTX_W-1:0] s_wbd_data,
    // DMA write client
    output wire                          m_wr_req_valid,
    input  wire                          m_wr_req_ready,
    output wire [       `OMR_ADDR_W-1:0] m_wr_req_addr,
    output wire [    `OMR_DMA_LEN_W-1:0] m_wr_req_len,
    output wire [    `OMR_DMA_TAG_W-1:0] m_wr_req_tag,
    output wire                          m_wr_data_valid,
    input  wire                          m_wr_data_ready,
    output wire [            DATA_W-1:0] m_wr_data_data,
    output wire                          m_wr_data_last,
    input  wire                          s_wr_rsp_valid,
    output wire                          s_wr_rsp_ready,
    input  wire [    `OMR_DMA_TAG_W-1:0] s_wr_rsp_tag,
    input  wire                          s_wr_rsp_err,
    // QP error reports: write-backs that failed every retry
    output wire                          m_qerr_valid,
    input  wire                          m_qerr_ready,
    output wire [             QPN_W-1:0] m_qerr_qpn,
    // Wake-up event and counter event (a write-back request taken)
    output wire                          ev_free,
    output wire                          evt_wb
);

    localparam N = WB_ENTRIES;
    localparam IDX_W = $clog2(WB_ENTRIES);
    localparam TRY_W = $clog2(WB_RETRIES + 1);
    localparam LINE_W = `OMR_CTX_W;
    localparam ADDR_W = `OMR_ADDR_W;
    localparam DTAG_W = `OMR_DMA_TAG_W;
    localparam BEATS = LINE_W / DATA_W;
    localparam BEAT_W = $clog2(BEATS);
    localparam CTX_SHIFT = $clog2(`OMR_CTX_BYTES);
    localparam [`OMR_DMA_LEN_W-1:0] CTX_LEN = `OMR_CTX_BYTES;
    localparam integer LAST_BEAT_I = BEATS - 1;
    localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_I[BEAT_W-1:0];
    localparam [TRY_W-1:0] TRIES_MAX = WB_RETRIES;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (DATA_W != 128 && DATA_W != 256 && DATA_W != 512) begin : g_bad_data_w
            omr_param_error_ctx_wb_data_w u_error ();
        end
        if (WB_ENTRIES < 2 || WB_ENTRIES > 256) begin : g_bad_entries
            omr_param_error_ctx_wb_entries u_error ();
        end
        if (WB_RETRIES < 1 || WB_RETRIES > 7) begin : g_bad_retries
            omr_param_error_ctx_wb_retries u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Write-back entries: allocated at the decision; free at the write response, or, after the
    // last failed attempt, once the QP's mark left the entry (its poison bit written, or its line
    // rewritten), its poison write was taken and its report was taken
    // ---------------------------------------------------------------------------------------------
    wire [      N-1:0] alloc_vec;  // allocated entries
    wire [      N-1:0] valid_vec;  // entries with a write-back pending (not failed)
    wire [      N-1:0] retire_vec;  // failed entries to free this cycle
    wire [      N-1:0] mark_vec;  // failed entries carrying their QP's mark
    wire [N*QPN_W-1:0] qpn_vec;
    wire [N*TRY_W-1:0] tries_vec;
    wire [      N-1:0] free_onehot;
    wire               free_any;
    wire [  IDX_W-1:0] rsp_idx = s_wr_rsp_tag[IDX_W-1:0];
    wire               rsp_take = s_wr_rsp_valid && s_wr_rsp_ready;
    wire [  TRY_W-1:0] rsp_tries = tries_vec[rsp_idx*TRY_W+:TRY_W];
    // Response kinds: done (no error), retry (error, attempts left), failed (error, none left)
    wire               rsp_retry = rsp_take && s_wr_rsp_err && (rsp_tries != TRIES_MAX);
    wire               rsp_failed = rsp_take && s_wr_rsp_err && (rsp_tries == TRIES_MAX);
    wire               rsp_done = rsp_take && !s_wr_rsp_err;
    // Reports of failed write-backs: the entry index waits in the report FIFO
    wire               rep_valid;
    wire [  IDX_W-1:0] rep_idx;
    wire               rep_take = rep_valid && m_qerr_ready;
    // Poison writes of failed write-backs: the entry index waits in the poison-write FIFO
    wire               pm_valid;
    wire [  IDX_W-1:0] pm_idx;
    wire               pm_take = pm_valid && m_pmark_ready;

    omr_prio_enc #(
        .N        (N),
        .MSB_FIRST(0)
    ) u_free_enc (
        .in        (~alloc_vec),
        .out_valid (free_any),
        .out_idx   (free_idx),
        .out_onehot(free_onehot)
    );

    // Parallel compare of every entry with the QP in lookup stage 2: a pending write-back (the
    // miss waits for its response), a mark (the fill is refused)
    reg     [N-1:0] eq_vec;
    integer         k;

    always @* begin
        for (k = 0; k < N; k = k + 1) begin
            eq_vec[k] = (qpn_vec[k*QPN_W+:QPN_W] == cmp_qpn);
        end
    end

    genvar i;
    generate
        for (i = 0; i < N; i = i + 1) begin : g_entry
            localparam [IDX_W-1:0] IDX = i;
            reg              valid_e_reg;
            reg              failed_e_reg;
            reg              rep_e_reg;  // the report of the failure is not yet taken
            reg              mark_e_reg;  // the QP's poison bit is not yet written
            reg              pm_e_reg;  // the poison write is not yet taken by the arbiter
            reg  [QPN_W-1:0] qpn_e_reg;
            reg  [TRY_W-1:0] tries_e_reg;
            wire             alloc_here = alloc_valid && free_onehot[i];
            wire             rsp_here = rsp_take && (rsp_idx == IDX);
            wire             rep_here = rep_take && (rep_idx == IDX);
            wire             pm_here = pm_take && (pm_idx == IDX);
            wire             clr_here = mark_clr_valid && eq_vec[i];

            assign retire_vec[i] = valid_e_reg && failed_e_reg && !rep_e_reg && !mark_e_reg &&
                !pm_e_reg;

            always @(posedge clk) begin
                if (rst) begin
                    valid_e_reg  <= 1'b0;
                    failed_e_reg <= 1'b0;
                    rep_e_reg    <= 1'b0;
                    mark_e_reg   <= 1'b0;
                    pm_e_reg     <= 1'b0;
                end else begin
                    if (alloc_here) begin
                        valid_e_reg <= 1'b1;
                    end else if ((rsp_here && rsp_done) || retire_vec[i]) begin
                        valid_e_reg <= 1'b0;
                    end
                    if (alloc_here) begin
                        failed_e_reg <= 1'b0;
                    end else if (rsp_here && rsp_failed) begin
                        failed_e_reg <= 1'b1;
                    end
                    if (rsp_here && rsp_failed) begin
                        rep_e_reg <= 1'b1;
                    end else if (rep_here) begin
                        rep_e_reg <= 1'b0;
                    end
                    // The mark starts at the edge that ends the pending write-back, so no
                    // decision finds the QP neither pending nor marked
                    if (rsp_here && rsp_failed) begin
                        mark_e_reg <= 1'b1;
                    end else if (clr_here) begin
                        mark_e_reg <= 1'b0;
                    end
                    if (rsp_here && rsp_failed) begin
                        pm_e_reg <= 1'b1;
                    end else if (pm_here) begin
                        pm_e_reg <= 1'b0;
                    end
                end
            end

            always @(posedge clk) begin
                if (alloc_here) begin
                    qpn_e_reg   <= alloc_qpn;
                    tries_e_reg <= {TRY_W{1'b0}};
                end else if (rsp_here && rsp_retry) begin
                    tries_e_reg <= tries_e_reg + 1'b1;
                end
            end

            assign alloc_vec[i]              = valid_e_reg;
            assign valid_vec[i]              = valid_e_reg && !failed_e_reg;
            assign mark_vec[i]               = valid_e_reg && mark_e_reg;
            assign qpn_vec[i*QPN_W+:QPN_W]   = qpn_e_reg;
            assign tries_vec[i*TRY_W+:TRY_W] = tries_e_reg;
        end
    endgenerate

    assign pend_match = |(eq_vec & valid_vec);
    assign mark_match = |(eq_vec & mark_vec);
    assign free_valid = free_any;
    // A failed write-back wakes the QP's parked misses too: their fills are now refused
    assign ev_free    = rsp_done || rsp_failed || (|retire_vec);

    // ---------------------------------------------------------------------------------------------
    // Poison writes of failed write-backs. One per failed entry at most, and the entry stays
    // allocated until it is taken, so the FIFO never refuses a push.
    // ---------------------------------------------------------------------------------------------
    wire                   pm_s_ready;
    wire [$clog2(N+1)-1:0] pm_level;

    omr_fifo_sync #(
        .WIDTH(IDX_W),
        .DEPTH(N)
    ) u_pmark_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(rsp_failed),
        .s_ready(pm_s_ready),
        .s_data (rsp_idx),
        .m_valid(pm_valid),
        .m_ready(m_pmark_ready),
        .m_data (pm_idx),
        .level  (pm_level)
    );

    assign m_pmark_valid = pm_valid;
    assign m_pmark_qpn   = qpn_vec[pm_idx*QPN_W+:QPN_W];

    // ---------------------------------------------------------------------------------------------
    // QP error reports of failed write-backs
    // ---------------------------------------------------------------------------------------------
    // One report per failed entry at most, and the entry stays allocated until its report is
    // taken, so the FIFO never refuses a push.
    wire                   qerr_s_ready;
    wire [$clog2(N+1)-1:0] qerr_level;

    omr_fifo_sync #(
        .WIDTH(IDX_W),
        .DEPTH(N)
    ) u_qerr_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(rsp_failed),
        .s_ready(qerr_s_ready),
        .s_data (rsp_idx),
        .m_valid(rep_valid),
        .m_ready(m_qerr_ready),
        .m_data (rep_idx),
        .level  (qerr_level)
    );

    assign m_qerr_valid   = rep_valid;
    assign m_qerr_qpn     = qpn_vec[rep_idx*QPN_W+:QPN_W];
    assign s_wr_rsp_ready = 1'b1;

    // ---------------------------------------------------------------------------------------------
    // Line storage; issue FIFO of entries whose line is stored, retry FIFO of failed ones
    // ---------------------------------------------------------------------------------------------
    wire                   iss_valid;
    wire                   iss_ready;
    wire [      IDX_W-1:0] iss_idx;
    wire                   iss_s_ready;
    wire [$clog2(N+1)-1:0] iss_level;
    wire                   rty_valid;
    wire                   rty_ready;
    wire [      IDX_W-1:0] rty_idx;
    wire                   rty_s_ready;
    wire [$clog2(N+1)-1:0] rty_level;
    wire                   ram_rd_en;
    wire [      IDX_W-1:0] ram_rd_idx;
    wire [     LINE_W-1:0] ram_rd_data;

    omr_ram_1r1w #(
        .WIDTH(LINE_W),
        .DEPTH(N)
    ) u_line_ram (
        .clk    (clk),
        .wr_en  (s_wbd_valid),
        .wr_addr(s_wbd_idx),
        .wr_data(s_wbd_data),
        .rd_en  (ram_rd_en),
        .rd_addr(ram_rd_idx),
        .rd_data(ram_rd_data)
    );

    omr_fifo_sync #(
        .WIDTH(IDX_W),
        .DEPTH(N)
    ) u_issue_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_wbd_valid),
        .s_ready(iss_s_ready),
        .s_data (s_wbd_idx),
        .m_valid(iss_valid),
        .m_ready(iss_ready),
        .m_data (iss_idx),
        .level  (iss_level)
    );

    omr_fifo_sync #(
        .WIDTH(IDX_W),
        .DEPTH(N)
    ) u_retry_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(rsp_retry),
        .s_ready(rty_s_ready),
        .s_data (rsp_idx),
        .m_valid(rty_valid),
        .m_ready(rty_ready),
        .m_data (rty_idx),
        .level  (rty_level)
    );

    // ---------------------------------------------------------------------------------------------
    // DMA write request (a retry first); once taken, the entry waits in the data-order FIFO
    // ---------------------------------------------------------------------------------------------
    reg               wr_valid_reg;
    reg  [ADDR_W-1:0] wr_addr_reg;
    reg  [ IDX_W-1:0] wr_idx_reg;
    wire              dord_s_ready;
    wire              load_room = !wr_valid_reg || m_wr_req_ready;
    wire              load = (rty_valid || iss_valid) && load_room;
    wire [ IDX_W-1:0] load_idx = rty_valid ? rty_idx : iss_idx;
    wire [ QPN_W-1:0] load_qpn = qpn_vec[load_idx*QPN_W+:QPN_W];

    assign rty_ready = rty_valid && load_room;
    assign iss_ready = !rty_valid && iss_valid && load_room;

    always @(posedge clk) begin
        if (rst) begin
            wr_valid_reg <= 1'b0;
        end else if (load) begin
            wr_valid_reg <= 1'b1;
        end else if (m_wr_req_ready) begin
            wr_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (load) begin
            wr_addr_reg <= cfg_ctx_base + {{(ADDR_W - QPN_W - CTX_SHIFT) {1'b0}}, load_qpn,
                                           {CTX_SHIFT{1'b0}}};
            wr_idx_reg <= load_idx;
        end
    end

    assign m_wr_req_valid = wr_valid_reg;
    assign m_wr_req_addr  = wr_addr_reg;
    assign m_wr_req_len   = CTX_LEN;
    assign m_wr_req_tag   = {{(DTAG_W - IDX_W) {1'b0}}, wr_idx_reg};
    assign evt_wb         = wr_valid_reg && m_wr_req_ready;

    wire                   dord_valid;
    wire                   dord_ready;
    wire [      IDX_W-1:0] dord_idx;
    wire [$clog2(N+1)-1:0] dord_level;

    omr_fifo_sync #(
        .WIDTH(IDX_W),
        .DEPTH(N)
    ) u_data_order_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(evt_wb),
        .s_ready(dord_s_ready),
        .s_data (wr_idx_reg),
        .m_valid(dord_valid),
        .m_ready(dord_ready),
        .m_data (dord_idx),
        .level  (dord_level)
    );

    // ---------------------------------------------------------------------------------------------
    // Data beats: read the entry's line, then send its beats from the RAM output (which holds)
    // ---------------------------------------------------------------------------------------------
    reg               snd_busy_reg;
    reg  [BEAT_W-1:0] snd_beat_reg;
    wire              snd_take = m_wr_data_valid && m_wr_data_ready;
    wire              snd_last = (snd_beat_reg == LAST_BEAT);
    wire              snd_start = dord_valid && (!snd_busy_reg || (snd_take && snd_last));

    assign dord_ready = snd_start;
    assign ram_rd_en  = snd_start;
    assign ram_rd_idx = dord_idx;

    always @(posedge clk) begin
        if (rst) begin
            snd_busy_reg <= 1'b0;
            snd_beat_reg <= {BEAT_W{1'b0}};
        end else begin
            if (snd_start) begin
                snd_busy_reg <= 1'b1;
            end else if (snd_take && snd_last) begin
                snd_busy_reg <= 1'b0;
            end
            if (snd_start || (snd_take && snd_last)) begin
                snd_beat_reg <= {BEAT_W{1'b0}};
            end else if (snd_take) begin
                snd_beat_reg <= snd_beat_reg + 1'b1;
            end
        end
    end

    assign m_wr_data_valid = snd_busy_reg;
    assign m_wr_data_data  = ram_rd_data[snd_beat_reg*DATA_W+:DATA_W];
    assign m_wr_data_last  = snd_last;

    // Observed by the bound checker only.
    wire unused_wb = iss_s_ready ^ dord_s_ready ^ rty_s_ready ^ qerr_s_ready ^ (^iss_level) ^
        (^dord_level) ^
        (^rty_level) ^ (^qerr_level) ^ (^s_wr_rsp_tag) ^ pm_s_ready ^ (^pm_level);

endmodule

`default_nettype wire
