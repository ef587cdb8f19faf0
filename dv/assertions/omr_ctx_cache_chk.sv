// omr_ctx_cache_chk: bound checker of omr_ctx_cache (client ports and DMA client ports).
// Handshake rules on every stream (the source holds valid and payload until accepted), no
// ready before init_done, at most one client request accepted per cycle, the DMA requests'
// address and length (one 128-byte context), and per-client per-QP response order: a response
// may not pass an older outstanding read of the same client for the same QP (checked for every
// response whose tag is unique among its client's outstanding reads). A read carries operation
// 0; a write with operation 1 to 3 masks only words of OMR_CTX_OP_WORDS (the others have no
// operation select).
`default_nettype none
`include "omr_defs.vh"

module omr_ctx_cache_chk #(
    parameter int QPN_W       = 14,
    parameter int DATA_W      = 512,
    parameter int NUM_CLIENTS = 5
) (
    input wire                         clk,
    input wire                         rst,
    input wire [      NUM_CLIENTS-1:0] s_ctx_req_valid,
    input wire [      NUM_CLIENTS-1:0] s_ctx_req_ready,
    input wire [NUM_CLIENTS*QPN_W-1:0] s_ctx_req_qpn,
    input wire [      NUM_CLIENTS-1:0] s_ctx_req_write,
    input wire [    NUM_CLIENTS*2-1:0] s_ctx_req_op,
    input wire [   NUM_CLIENTS*16-1:0] s_ctx_req_wmask,
    input wire [ NUM_CLIENTS*1024-1:0] s_ctx_req_wdata,
    input wire [    NUM_CLIENTS*8-1:0] s_ctx_req_tag,
    input wire [      NUM_CLIENTS-1:0] m_ctx_rsp_valid,
    input wire [      NUM_CLIENTS-1:0] m_ctx_rsp_ready,
    input wire [    NUM_CLIENTS*8-1:0] m_ctx_rsp_tag,
    input wire [ NUM_CLIENTS*1024-1:0] m_ctx_rsp_data,
    input wire                         m_rd_req_valid,
    input wire                         m_rd_req_ready,
    input wire [                 47:0] m_rd_req_addr,
    input wire [                 12:0] m_rd_req_len,
    input wire [                  7:0] m_rd_req_tag,
    input wire                         m_wr_req_valid,
    input wire                         m_wr_req_ready,
    input wire [                 47:0] m_wr_req_addr,
    input wire [                 12:0] m_wr_req_len,
    input wire [                  7:0] m_wr_req_tag,
    input wire                         m_wr_data_valid,
    input wire                         m_wr_data_ready,
    input wire [           DATA_W-1:0] m_wr_data_data,
    input wire                         m_wr_data_last,
    input wire                         s_wr_rsp_ready,
    input wire                         init_done
);

    localparam int NC = NUM_CLIENTS;

    // ---------------------------------------------------------------------------------------------
    // Client handshakes
    // ---------------------------------------------------------------------------------------------
    // Previous-cycle values are kept in registers per client ($stable is not used inside a
    // generate loop: Verilator shares its sampled value between the loop's instances).
    genvar c;
    generate
        for (c = 0; c < NC; c++) begin : g_client
            wire [QPN_W+3+16+1024+8-1:0] req_payload = {
                s_ctx_req_qpn[c*QPN_W+:QPN_W],
                s_ctx_req_write[c],
                s_ctx_req_op[c*2+:2],
                s_ctx_req_wmask[c*16+:16],
                s_ctx_req_wdata[c*1024+:1024],
                s_ctx_req_tag[c*8+:8]
            };
            wire [8+1024-1:0] rsp_payload = {m_ctx_rsp_tag[c*8+:8], m_ctx_rsp_data[c*1024+:1024]};
            logic [QPN_W+3+16+1024+8-1:0] req_prev;
            logic [8+1024-1:0] rsp_prev;
            logic req_wait_prev;
            logic rsp_wait_prev;

            always @(posedge clk) begin
                req_prev      <= req_payload;
                rsp_prev      <= rsp_payload;
                req_wait_prev <= !rst && s_ctx_req_valid[c] && !s_ctx_req_ready[c];
                rsp_wait_prev <= !rst && m_ctx_rsp_valid[c] && !m_ctx_rsp_ready[c];
            end

            a_req_hold :
            assert property (@(posedge clk) disable iff (rst)
                req_wait_prev |-> s_ctx_req_valid[c] && (req_payload == req_prev))
            else $error("omr_ctx_cache: client %0d request dropped or changed before ready", c);

            a_req_op :
            assert property (@(posedge clk) disable iff (rst)
                s_ctx_req_valid[c] |-> (s_ctx_req_write[c] ? ((s_ctx_req_op[c*2+:2] == 2'd0) ||
                ((s_ctx_req_wmask[c*16+:16] & ~`OMR_CTX_OP_WORDS) == 16'd0)) :
                (s_ctx_req_op[c*2+:2] == 2'd0)))
            else
                $error(
                    "omr_ctx_cache: client %0d operation %0d on words %h",
                    c,
                    s_ctx_req_op[c*2+:2],
                    s_ctx_req_wmask[c*16+:16]
                );

            a_req_ready_valid :
            assert property (@(posedge clk) disable iff (rst)
                s_ctx_req_ready[c] |-> s_ctx_req_valid[c] && init_done)
            else $error("omr_ctx_cache: client %0d ready without valid or before init", c);

            a_rsp_hold :
            assert property (@(posedge clk) disable iff (rst)
                rsp_wait_prev |-> m_ctx_rsp_valid[c] && (rsp_payload == rsp_prev))
            else $error("omr_ctx_cache: client %0d response dropped or changed before ready", c);
        end
    endgenerate

    a_one_accept :
    assert property (@(posedge clk) disable iff (rst) $onehot0(s_ctx_req_valid & s_ctx_req_ready))
    else $error("omr_ctx_cache: more than one client request accepted in a cycle");

    // ---------------------------------------------------------------------------------------------
    // DMA client handshakes and request contents
    // ---------------------------------------------------------------------------------------------
    logic [47+13+8:0] rd_req_prev;
    logic [47+13+8:0] wr_req_prev;
    logic [ DATA_W:0] wr_data_prev;
    logic             rd_req_wait_prev;
    logic             wr_req_wait_prev;
    logic             wr_data_wait_prev;

    always @(posedge clk) begin
        rd_req_prev       <= {m_rd_req_addr, m_rd_req_len, m_rd_req_tag};
        wr_req_prev       <= {m_wr_req_addr, m_wr_req_len, m_wr_req_tag};
        wr_data_prev      <= {m_wr_data_data, m_wr_data_last};
        rd_req_wait_prev  <= !rst && m_rd_req_valid && !m_rd_req_ready;
        wr_req_wait_prev  <= !rst && m_wr_req_valid && !m_wr_req_ready;
        wr_data_wait_prev <= !rst && m_wr_data_valid && !m_wr_data_ready;
    end

    a_rd_req_hold :
    assert property (@(posedge clk) disable iff (rst)
        rd_req_wait_prev |-> m_rd_req_valid &&
        ({m_rd_req_addr, m_rd_req_len, m_rd_req_tag} == rd_req_prev))
    else $error("omr_ctx_cache: DMA read request dropped or changed before ready");

    a_rd_req_shape :
    assert property (@(posedge clk) disable iff (rst)
        m_rd_req_valid |-> (m_rd_req_len == 13'd128) && (m_rd_req_addr[6:0] == 7'd0))
    else $error("omr_ctx_cache: DMA read request is not one aligned 128-byte context");

    a_wr_req_hold :
    assert property (@(posedge clk) disable iff (rst)
        wr_req_wait_prev |-> m_wr_req_valid &&
        ({m_wr_req_addr, m_wr_req_len, m_wr_req_tag} == wr_req_prev))
    else $error("omr_ctx_cache: DMA write request dropped or changed before ready");

    a_wr_req_shape :
    assert property (@(posedge clk) disable iff (rst)
        m_wr_req_valid |-> (m_wr_req_len == 13'd128) && (m_wr_req_addr[6:0] == 7'd0))
    else $error("omr_ctx_cache: DMA write request is not one aligned 128-byte context");

    a_wr_data_hold :
    assert property (@(posedge clk) disable iff (rst)
        wr_data_wait_prev |-> m_wr_data_valid && ({m_wr_data_data, m_wr_data_last} == wr_data_prev))
    else $error("omr_ctx_cache: DMA write data dropped or changed before ready");

    // Write data never runs ahead of its request: beats sent <= requests taken * beats per line
    int wr_reqs_taken;
    int wr_beats_sent;

    always @(posedge clk) begin
        if (rst) begin
            wr_reqs_taken <= 0;
            wr_beats_sent <= 0;
        end else begin
            wr_reqs_taken <= wr_reqs_taken + int'(m_wr_req_valid && m_wr_req_ready);
            wr_beats_sent <= wr_beats_sent + int'(m_wr_data_valid && m_wr_data_ready);
        end
    end

    a_wr_data_after_req :
    assert property (@(posedge clk) disable iff (rst)
        m_wr_data_valid |-> (wr_beats_sent < wr_reqs_taken * (1024 / DATA_W)))
    else $error("omr_ctx_cache: DMA write data before its request");

    a_rsp_ready_high :
    assert property (@(posedge clk) disable iff (rst) s_wr_rsp_ready)
    else $error("omr_ctx_cache: write response not taken");

    // ---------------------------------------------------------------------------------------------
    // Per-client per-QP response order
    // ---------------------------------------------------------------------------------------------
    typedef struct {
        int tag;
        int qpn;
    } read_t;
    read_t outstanding[NC][$];

    always @(posedge clk) begin
        if (rst) begin
            for (int k = 0; k < NC; k++) outstanding[k].delete();
        end else begin
            for (int k = 0; k < NC; k++) begin
                if (m_ctx_rsp_valid[k] && m_ctx_rsp_ready[k]) begin
                    int t;
                    int hits;
                    int first;
                    t     = int'(m_ctx_rsp_tag[k*8+:8]);
                    hits  = 0;
                    first = -1;
                    foreach (outstanding[k][i]) begin
                        if (outstanding[k][i].tag == t) begin
                            hits++;
                            if (first < 0) first = i;
                        end
                    end
                    if (first < 0) begin
                        $error("omr_ctx_cache: client %0d response tag %0d without a read", k, t);
                    end else begin
                        if (hits == 1) begin
                            for (int i = 0; i < first; i++) begin
                                if (outstanding[k][i].qpn == outstanding[k][first].qpn) begin
                                    $error("omr_ctx_cache: client %0d QP %0d response tag %0d %s",
                                           k, outstanding[k][first].qpn, t,
                                           "passed an older read of the same QP");
                                end
                            end
                        end
                        outstanding[k].delete(first);
                    end
                end
                if (s_ctx_req_valid[k] && s_ctx_req_ready[k] && !s_ctx_req_write[k]) begin
                    read_t r;
                    r.tag = int'(s_ctx_req_tag[k*8+:8]);
                    r.qpn = int'(s_ctx_req_qpn[k*QPN_W+:QPN_W]);
                    outstanding[k].push_back(r);
                end
            end
        end
    end

    c_rsp_out_of_order :
    cover property (@(posedge clk) disable iff (rst)
        m_ctx_rsp_valid[0] && m_ctx_rsp_ready[0] && (outstanding[0].size() > 1) &&
        (int'(m_ctx_rsp_tag[7:0]) != outstanding[0][0].tag));

endmodule

bind omr_ctx_cache omr_ctx_cache_chk #(
    .QPN_W      (QPN_W),
    .DATA_W     (DATA_W),
    .NUM_CLIENTS(NUM_CLIENTS)
) u_omr_ctx_cache_chk (.*);

`default_nettype wire
