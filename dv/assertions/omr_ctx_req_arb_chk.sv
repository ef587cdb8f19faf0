// omr_ctx_req_arb_chk: bound checker of omr_ctx_req_arb.
// Reorder-buffer credits: never negative (no client accepted without a credit), never above
// CTX_ROB_ENTRIES, and always equal to CTX_ROB_ENTRIES minus the requests in flight counted
// here independently (accepted, not yet returned). The slot free list holds exactly the slots of
// the reads not in flight once the init walk is done. At most one operation enters the lookup
// pipeline per cycle, of exactly one kind; a read is accepted only with a free slot.
`default_nettype none

module omr_ctx_req_arb_chk #(
    parameter int NUM_CLIENTS     = 5,
    parameter int CTX_ROB_ENTRIES = 256,
    parameter int BMT_ENTRIES     = 8
) (
    input wire                                 clk,
    input wire                                 rst,
    input wire                                 run,
    input wire [              NUM_CLIENTS-1:0] s_ctx_req_valid,
    input wire [              NUM_CLIENTS-1:0] s_ctx_req_ready,
    input wire [              NUM_CLIENTS-1:0] s_ctx_req_write,
    input wire                                 s_fill_valid,
    input wire                                 s_fill_ready,
    input wire                                 s_pmark_valid,
    input wire                                 s_pmark_ready,
    input wire                                 s_reinj_valid,
    input wire                                 s_reinj_ready,
    input wire                                 s_retry_valid,
    input wire                                 s_retry_ready,
    input wire                                 wr_credit_ret,
    input wire                                 slot_free_valid,
    input wire                                 m_op_valid,
    input wire                                 m_op_client_req,
    input wire                                 m_op_reinj,
    input wire                                 m_op_fill,
    input wire                                 m_op_retry,
    input wire                                 m_op_spill,
    input wire                                 m_op_pmark,
    input wire                                 free_init_done,
    input wire [$clog2(CTX_ROB_ENTRIES+1)-1:0] credit_reg,
    input wire [$clog2(CTX_ROB_ENTRIES+1)-1:0] fl_level,
    input wire                                 fl_m_valid,
    input wire                                 client_accept
);

    int                    reads_out;
    int                    writes_out;
    wire [NUM_CLIENTS-1:0] take = s_ctx_req_valid & s_ctx_req_ready;
    wire                   take_read = |(take & ~s_ctx_req_write);
    wire                   take_write = |(take & s_ctx_req_write);

    always @(posedge clk) begin
        if (rst) begin
            reads_out  <= 0;
            writes_out <= 0;
        end else begin
            reads_out  <= reads_out + int'(take_read) - int'(slot_free_valid);
            writes_out <= writes_out + int'(take_write) - int'(wr_credit_ret);
        end
    end

    a_credit_not_negative :
    assert property (@(posedge clk) disable iff (rst) client_accept |-> (credit_reg != 0))
    else $error("omr_ctx_req_arb: client accepted with no credit");

    a_credit_range :
    assert property (@(posedge clk) disable iff (rst) int'(credit_reg) <= CTX_ROB_ENTRIES)
    else $error("omr_ctx_req_arb: credit %0d above %0d", credit_reg, CTX_ROB_ENTRIES);

    a_credit_count :
    assert property (@(posedge clk) disable iff (rst)
        int'(credit_reg) == CTX_ROB_ENTRIES - reads_out - writes_out)
    else
        $error(
            "omr_ctx_req_arb: credit %0d, in flight %0d reads %0d writes",
            credit_reg,
            reads_out,
            writes_out
        );

    a_in_flight_range :
    assert property (@(posedge clk) disable iff (rst) (reads_out >= 0) && (writes_out >= 0))
    else $error("omr_ctx_req_arb: more credits returned than taken");

    a_free_list :
    assert property (@(posedge clk) disable iff (rst)
        free_init_done |-> int'(fl_level) == CTX_ROB_ENTRIES - reads_out)
    else
        $error(
            "omr_ctx_req_arb: free list holds %0d slots, %0d reads in flight", fl_level, reads_out
        );

    a_read_slot :
    assert property (@(posedge clk) disable iff (rst) take_read |-> fl_m_valid)
    else $error("omr_ctx_req_arb: read accepted with no free slot");

    a_one_op :
    assert property (@(posedge clk) disable iff (rst) $onehot0(
        {
            take_read || take_write,
            s_fill_valid && s_fill_ready,
            s_pmark_valid && s_pmark_ready,
            s_reinj_valid && s_reinj_ready,
            s_retry_valid && s_retry_ready
        }
    ))
    else $error("omr_ctx_req_arb: more than one operation taken in a cycle");

    a_op_kind :
    assert property (@(posedge clk) disable iff (rst)
        m_op_valid == (m_op_client_req || m_op_reinj || m_op_fill || m_op_retry || m_op_spill ||
                       m_op_pmark) &&
        $onehot0(
        {m_op_client_req, m_op_reinj, m_op_fill, m_op_retry, m_op_spill, m_op_pmark}
    ))
    else $error("omr_ctx_req_arb: operation kind not one-hot");

    a_run :
    assert property (@(posedge clk) disable iff (rst)
        !run |-> !(|take) && !(s_fill_valid && s_fill_ready) && !(s_retry_valid && s_retry_ready) &&
        !(s_pmark_valid && s_pmark_ready))
    else $error("omr_ctx_req_arb: operation taken before init");

    c_no_credit :
    cover property (@(posedge clk) disable iff (rst) credit_reg == 0);

endmodule

bind omr_ctx_req_arb omr_ctx_req_arb_chk #(
    .NUM_CLIENTS    (NUM_CLIENTS),
    .CTX_ROB_ENTRIES(CTX_ROB_ENTRIES),
    .BMT_ENTRIES    (BMT_ENTRIES)
) u_omr_ctx_req_arb_chk (.*);

`default_nettype wire
