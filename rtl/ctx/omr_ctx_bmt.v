// omr_ctx_bmt: blocked-miss table of the context cache. An entry holds a QP whose miss could not
// start a fill (its set had a fill in flight, no way could be evicted, no write-back buffer entry
// was free for a dirty victim, or the QP's own write-back was still in flight) and the number of
// its requests waiting in its per-QP queue. Later requests of that QP join the queue and count
// here, so they stay behind the miss; requests of other QPs are not held. The entry keeps the
// QP's queue descriptor (handed to the line its retry allocates) and the spill mark (the entry
// was made by a spilled request).
// An entry is retried through the lookup pipeline after an event that can unblock it: a change
// of its set (fill completed, line left queued mode, another entry of the set left, last hit
// FIFO request of a line in the set executed) or a write-back response. A retry that fails
// waits for the next event; events during a retry in flight mark the entry again.
// Compare outputs are combinational from the entries (parallel compare, BMT_ENTRIES compares);
// every update takes effect at the next clock edge. Retry requests: m_retry_valid/m_retry_ready
// with round-robin choice among marked entries (the choice may change before it is taken).
`default_nettype none

module omr_ctx_bmt #(
    parameter BMT_ENTRIES     = 8,
    parameter QPN_W           = 14,
    parameter SET_W           = 7,
    parameter CTX_ROB_ENTRIES = 256,
    parameter CTX_QDS         = 256
) (
    // Clock and reset
    input  wire                                 clk,
    input  wire                                 rst,
    // Compare with the QP in lookup stage 2
    input  wire [                    QPN_W-1:0] cmp_qpn,
    output wire                                 match_valid,
    output wire [      $clog2(BMT_ENTRIES)-1:0] match_idx,
    output wire                                 set_any,
    output wire [          $clog2(CTX_QDS)-1:0] match_qd,
    output wire                                 match_spill,
    // Queued count of the entry retried in lookup stage 2
    input  wire [      $clog2(BMT_ENTRIES)-1:0] rd_idx,
    output wire [$clog2(CTX_ROB_ENTRIES+1)-1:0] rd_count,
    output wire [          $clog2(CTX_QDS)-1:0] rd_qd,
    output wire                                 rd_spill,
    // Free entries (registered)
    output wire [    $clog2(BMT_ENTRIES+1)-1:0] free_count,
    output wire                                 free_any_reg,
    // Updates from the lookup decision
    input  wire                                 inc_valid,
    input  wire [      $clog2(BMT_ENTRIES)-1:0] inc_idx,
    input  wire                                 alloc_valid,
    input  wire [                    QPN_W-1:0] alloc_qpn,
    input  wire [          $clog2(CTX_QDS)-1:0] alloc_qd,
    input  wire                                 alloc_spill,
    input  wire                                 release_valid,
    input  wire [      $clog2(BMT_ENTRIES)-1:0] release_idx,
    input  wire                                 fail_valid,
    input  wire [      $clog2(BMT_ENTRIES)-1:0] fail_idx,
    // Wake-up events
    input  wire                                 ev_set_valid,
    input  wire [                    SET_W-1:0] ev_set,
    input  wire                                 ev_hc_valid,
    input  wire [                    SET_W-1:0] ev_hc_set,
    input  wire                                 ev_all,
    // Retry request to the lookup pipeline
    output wire                                 m_retry_valid,
    input  wire                                 m_retry_ready,
    output wire [      $clog2(BMT_ENTRIES)-1:0] m_retry_idx,
    output wire [                    QPN_W-1:0] m_retry_qpn
);

    localparam N = BMT_ENTRIES;
    localparam IDX_W = $clog2(BMT_ENTRIES);
    localparam FC_W = $clog2(BMT_ENTRIES + 1);
    localparam CNT_W = $clog2(CTX_ROB_ENTRIES + 1);
    localparam QD_W = $clog2(CTX_QDS);
    localparam [CNT_W-1:0] CNT_ONE = 1;
    localparam [FC_W-1:0] FREE_ALL = BMT_ENTRIES;

    // ---------------------------------------------------------------------------------------------
    // Parameter checks
    // ---------------------------------------------------------------------------------------------
    generate
        if (BMT_ENTRIES < 2) begin : g_bad_entries
            omr_param_error_ctx_bmt_entries u_error ();
        end
        if (SET_W < 1 || SET_W >= QPN_W) begin : g_bad_set_w
            omr_param_error_ctx_bmt_set_w u_error ();
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Entries
    // ---------------------------------------------------------------------------------------------
    wire [      N-1:0] valid_vec;
    wire [N*QPN_W-1:0] qpn_vec;
    wire [N*CNT_W-1:0] count_vec;
    wire [ N*QD_W-1:0] qd_vec;
    wire [      N-1:0] spill_vec;
    // flag: an event since the last retry was issued; busy: a retry is in the lookup pipeline
    wire [      N-1:0] flag_vec;
    wire [      N-1:0] busy_vec;
    wire [      N-1:0] free_onehot;
    wire [  IDX_W-1:0] free_idx;
    wire               free_any;
    wire [      N-1:0] retry_grant;
    wire               retry_grant_valid;
    wire [  IDX_W-1:0] retry_grant_idx;
    wire               retry_take = m_retry_valid && m_retry_ready;

    // Event match of a set
    function automatic ev_match;
        input [SET_W-1:0] set;
        begin
            ev_match = ev_all || (ev_set_valid && (ev_set == set)) ||
                (ev_hc_valid && (ev_hc_set == set));
        end
    endfunction

    omr_prio_enc #(
        .N        (N),
        .MSB_FIRST(0)
    ) u_free_enc (
        .in        (~valid_vec),
        .out_valid (free_any),
        .out_idx   (free_idx),
        .out_onehot(free_onehot)
    );

    genvar i;
    generate
        for (i = 0; i < N; i = i + 1) begin : g_entry
            localparam [IDX_W-1:0] IDX = i;
            reg              valid_e_reg;
            reg              flag_e_reg;
            reg              busy_e_reg;
            reg  [QPN_W-1:0] qpn_e_reg;
            reg  [CNT_W-1:0] count_e_reg;
            reg  [ QD_W-1:0] qd_e_reg;
            reg              spill_e_reg;
            wire             alloc_here = alloc_valid && free_onehot[i];
            wire             release_here = release_valid && (release_idx == IDX);
            wire             fail_here = fail_valid && (fail_idx == IDX);
            wire             inc_here = inc_valid && (inc_idx == IDX);
            wire             issue_here = retry_take && (retry_grant_idx == IDX);

            always @(posedge clk) begin
                if (rst) begin
                    valid_e_reg <= 1'b0;
                    flag_e_reg  <= 1'b0;
                    busy_e_reg  <= 1'b0;
                end else begin
                    if (alloc_here) begin
                        valid_e_reg <= 1'b1;
                    end else if (release_here) begin
                        valid_e_reg <= 1'b0;
                    end
                    // An event in the cycle of the allocation counts: the decision that parked
                    // the miss saw the state before it.
                    if (alloc_here) begin
                        flag_e_reg <= ev_match(alloc_qpn[SET_W-1:0]);
                    end else begin
                        flag_e_reg <= (flag_e_reg && !issue_here) || ev_match(qpn_e_reg[SET_W-1:0]);
                    end
                    if (issue_here) begin
                        busy_e_reg <= 1'b1;
                    end else if (alloc_here || release_here || fail_here) begin
                        busy_e_reg <= 1'b0;
                    end
                end
            end

            always @(posedge clk) begin
                if (alloc_here) begin
                    qpn_e_reg   <= alloc_qpn;
                    count_e_reg <= CNT_ONE;
                    qd_e_reg    <= alloc_qd;
                    spill_e_reg <= alloc_spill;
                end else if (inc_here) begin
                    count_e_reg <= count_e_reg + 1'b1;
                end
            end

            assign valid_vec[i]              = valid_e_reg;
            assign flag_vec[i]               = flag_e_reg;
            assign busy_vec[i]               = busy_e_reg;
            assign qpn_vec[i*QPN_W+:QPN_W]   = qpn_e_reg;
            assign count_vec[i*CNT_W+:CNT_W] = count_e_reg;
            assign qd_vec[i*QD_W+:QD_W]      = qd_e_reg;
            assign spill_vec[i]              = spill_e_reg;
        end
    endgenerate

    // ---------------------------------------------------------------------------------------------
    // Compares, free count, retry choice
    // ---------------------------------------------------------------------------------------------
    reg     [    N-1:0] match_vec;
    reg     [    N-1:0] set_vec;
    reg     [IDX_W-1:0] match_idx_or;
    reg     [ QD_W-1:0] match_qd_or;
    reg                 match_spill_or;
    reg     [ FC_W-1:0] free_count_reg;
    reg     [ FC_W-1:0] free_count_next;
    reg                 free_any_r;
    integer             k;

    always @* begin
        match_idx_or   = {IDX_W{1'b0}};
        match_qd_or    = {QD_W{1'b0}};
        match_spill_or = 1'b0;
        for (k = 0; k < N; k = k + 1) begin
            match_vec[k] = valid_vec[k] && (qpn_vec[k*QPN_W+:QPN_W] == cmp_qpn);
            set_vec[k]   = valid_vec[k] && (qpn_vec[k*QPN_W+:SET_W] == cmp_qpn[SET_W-1:0]);
            if (match_vec[k]) begin
                match_idx_or   = match_idx_or | k[IDX_W-1:0];
                match_qd_or    = match_qd_or | qd_vec[k*QD_W+:QD_W];
                match_spill_or = match_spill_or | spill_vec[k];
            end
        end
    end

    // Free entries, counted in a register beside the valid bits (always equal to the number of
    // invalid entries): the request arbiter's acceptance path then starts at a flop instead of
    // a population count of the valid bits. An allocation and a release come from the decision
    // of different operations, so at most one happens per cycle; both are handled anyway.
    wire       alloc_take = alloc_valid && free_any;
    wire       release_take = release_valid && valid_vec[release_idx];
    wire [1:0] alloc_release = {alloc_take, release_take};

    always @* begin
        case (alloc_release)
            2'b10:   free_count_next = free_count_reg - 1'b1;
            2'b01:   free_count_next = free_count_reg + 1'b1;
            default: free_count_next = free_count_reg;
        endcase
    end

    always @(posedge clk) begin
        if (rst) begin
            free_count_reg <= FREE_ALL;
            free_any_r     <= 1'b1;
        end else begin
            free_count_reg <= free_count_next;
            free_any_r     <= (free_count_next != {FC_W{1'b0}});
        end
    end

    assign match_valid  = |match_vec;
    assign match_idx    = match_idx_or;
    assign set_any      = |set_vec;
    assign match_qd     = match_qd_or;
    assign match_spill  = match_spill_or;
    assign rd_count     = count_vec[rd_idx*CNT_W+:CNT_W];
    assign rd_qd        = qd_vec[rd_idx*QD_W+:QD_W];
    assign rd_spill     = spill_vec[rd_idx];
    assign free_count   = free_count_reg;
    assign free_any_reg = free_any_r;

    omr_arb_rr #(
        .N(N)
    ) u_retry_arb (
        .clk        (clk),
        .rst        (rst),
        .req        (valid_vec & flag_vec & ~busy_vec),
        .accept     (retry_take),
        .grant      (retry_grant),
        .grant_valid(retry_grant_valid),
        .grant_idx  (retry_grant_idx)
    );

    assign m_retry_valid = retry_grant_valid;
    assign m_retry_idx   = retry_grant_idx;
    assign m_retry_qpn   = qpn_vec[retry_grant_idx*QPN_W+:QPN_W];

    // The one-hot grant and the free flag are observed by the bound checker only.
    wire unused_bmt = ^retry_grant ^ free_any ^ (^free_idx);

endmodule

`default_nettype wire
