// omr_key_unit_chk: bound checker of the key and translation unit.
// Handshake rules on every stream, table read shape (32-byte key entries, 8-byte page table
// entries, aligned, tagged with a walk slot), table data only for a walk in flight, one response
// per accepted lookup (by tag, in any order), no lookup accepted while an invalidation is
// pending, at most one way hit per cache lookup (an entry is never cached twice), room in the
// response FIFO for every push, and the request-slot and walk-slot bookkeeping (a slot is
// allocated only when free and released only when in use, at most WALKS reads in flight), and
// a lookup replayed after a walk that filled the cache hits it.
module omr_key_unit_chk #(
    parameter int WALKS     = 4,
    parameter int REQ_SLOTS = 16
) (
    input logic                 clk,
    input logic                 rst,
    // Ports
    input logic                 s_req_valid,
    input logic                 s_req_ready,
    input logic [         31:0] s_req_key,
    input logic [         15:0] s_req_pd,
    input logic [          1:0] s_req_acc,
    input logic [         63:0] s_req_va,
    input logic [         31:0] s_req_len,
    input logic [          7:0] s_req_tag,
    input logic                 m_rsp_valid,
    input logic                 m_rsp_ready,
    input logic [          7:0] m_rsp_tag,
    input logic [          3:0] m_rsp_code,
    input logic [         47:0] m_rsp_addr,
    input logic [         31:0] m_rsp_xlen,
    input logic                 s_inv_valid,
    input logic                 s_inv_ready,
    input logic [          1:0] s_inv_op,
    input logic [         23:0] s_inv_index,
    input logic                 inv_busy,
    input logic                 m_rd_req_valid,
    input logic                 m_rd_req_ready,
    input logic [         47:0] m_rd_req_addr,
    input logic [         12:0] m_rd_req_len,
    input logic [          7:0] m_rd_req_tag,
    input logic                 s_rd_data_valid,
    input logic                 s_rd_data_ready,
    input logic                 s_rd_data_last,
    input logic [          7:0] s_rd_data_tag,
    // Internals
    input logic                 f_valid,
    input logic                 rsp_s_ready,
    input logic [          3:0] khit_ways,
    input logic [          3:0] phit_ways,
    input logic [REQ_SLOTS-1:0] slot_free,
    input logic                 alloc_en,
    input logic                 free_en,
    input logic [          5:0] free_slot,
    input logic [    WALKS-1:0] walk_busy,
    input logic                 kbyp_cached,
    input logic                 khit,
    input logic                 pbyp_cached,
    input logic                 phit
);

    default clocking cb @(posedge clk);
    endclocking
    default disable iff (rst);

    // Handshakes
    a_req_hold :
    assert property (s_req_valid && !s_req_ready |=> s_req_valid && $stable(
        {s_req_key, s_req_pd, s_req_acc, s_req_va, s_req_len, s_req_tag}
    ));
    a_rsp_hold :
    assert property (m_rsp_valid && !m_rsp_ready |=> m_rsp_valid && $stable(
        {m_rsp_tag, m_rsp_code, m_rsp_addr, m_rsp_xlen}
    ));
    a_inv_hold :
    assert property (s_inv_valid && !s_inv_ready |=> s_inv_valid && $stable(
        {s_inv_op, s_inv_index}
    ));
    a_rd_req_hold :
    assert property (m_rd_req_valid && !m_rd_req_ready |=> m_rd_req_valid && $stable(
        {m_rd_req_addr, m_rd_req_len, m_rd_req_tag}
    ));

    // Table reads: a key entry (32 bytes, 32-byte aligned) or a page table entry (8 bytes,
    // 8-byte aligned), tagged with a walk slot that is busy
    a_rd_req_shape :
    assert property (m_rd_req_valid |-> ((m_rd_req_len == 13'd32 && m_rd_req_addr[4:0] == 5'd0) ||
                                         (m_rd_req_len == 13'd8 && m_rd_req_addr[2:0] == 3'd0)) &&
                     (m_rd_req_tag < WALKS) && walk_busy[m_rd_req_tag]);
    a_rd_data_walk :
    assert property (s_rd_data_valid |-> s_rd_data_tag < WALKS && walk_busy[s_rd_data_tag]);
    a_rd_data_ready :
    assert property (s_rd_data_ready);

    // No lookup is accepted while an invalidation is pending
    a_inv_holds_req :
    assert property (inv_busy |-> !s_req_ready);

    // An entry is never cached twice: at most one way of a set hits
    a_key_one_way :
    assert property ($onehot0(khit_ways));
    a_page_one_way :
    assert property ($onehot0(phit_ways));

    // A lookup replayed after a walk that filled the cache finds the entry (its way is pinned)
    a_key_replay_hits :
    assert property (kbyp_cached |-> khit);
    a_page_replay_hits :
    assert property (pbyp_cached |-> phit);

    // The response FIFO has one entry per request slot: a push always finds room
    a_rsp_fifo_room :
    assert property (f_valid |-> rsp_s_ready);

    // Request slots: allocated only when one is free, released only when in use
    a_alloc_free :
    assert property (alloc_en |-> slot_free != '0);
    a_free_used :
    assert property (free_en |-> !slot_free[free_slot]);

    // One response per accepted lookup, matched by tag in any order; table reads in flight
    // (issued, last beat not yet returned) never exceed WALKS
    int unsigned open_tags [256];
    int          reads_out;

    always @(posedge clk) begin
        if (rst) begin
            foreach (open_tags[i]) open_tags[i] = 0;
            reads_out = 0;
        end else begin
            if (m_rsp_valid && m_rsp_ready) begin
                a_rsp_has_req : assert (open_tags[m_rsp_tag] != 0);
                if (open_tags[m_rsp_tag] != 0) open_tags[m_rsp_tag]--;
            end
            if (s_req_valid && s_req_ready) begin
                open_tags[s_req_tag]++;
            end
            if (m_rd_req_valid && m_rd_req_ready) begin
                reads_out++;
            end
            if (s_rd_data_valid && s_rd_data_ready && s_rd_data_last) begin
                reads_out--;
            end
            a_reads_bound : assert (reads_out >= 0 && reads_out <= WALKS);
        end
    end

endmodule

bind omr_key_unit omr_key_unit_chk #(
    .WALKS    (WALKS),
    .REQ_SLOTS(REQ_SLOTS)
) u_omr_key_unit_chk (
    .clk(clk),
    .rst(rst),
    .s_req_valid(s_req_valid),
    .s_req_ready(s_req_ready),
    .s_req_key(s_req_key),
    .s_req_pd(s_req_pd),
    .s_req_acc(s_req_acc),
    .s_req_va(s_req_va),
    .s_req_len(s_req_len),
    .s_req_tag(s_req_tag),
    .m_rsp_valid(m_rsp_valid),
    .m_rsp_ready(m_rsp_ready),
    .m_rsp_tag(m_rsp_tag),
    .m_rsp_code(m_rsp_code),
    .m_rsp_addr(m_rsp_addr),
    .m_rsp_xlen(m_rsp_xlen),
    .s_inv_valid(s_inv_valid),
    .s_inv_ready(s_inv_ready),
    .s_inv_op(s_inv_op),
    .s_inv_index(s_inv_index),
    .inv_busy(inv_busy),
    .m_rd_req_valid(m_rd_req_valid),
    .m_rd_req_ready(m_rd_req_ready),
    .m_rd_req_addr(m_rd_req_addr),
    .m_rd_req_len(m_rd_req_len),
    .m_rd_req_tag(m_rd_req_tag),
    .s_rd_data_valid(s_rd_data_valid),
    .s_rd_data_ready(s_rd_data_ready),
    .s_rd_data_last(s_rd_data_last),
    .s_rd_data_tag(s_rd_data_tag),
    .f_valid(f_valid),
    .rsp_s_ready(rsp_s_ready),
    .khit_ways(u_pipe.u_kcache.way_hit),
    .phit_ways(u_pipe.u_pcache.way_hit),
    .slot_free(u_slots.free_reg),
    .alloc_en(req_take),
    .free_en(rsp_pop),
    .free_slot(6'(rsp_slot)),
    .walk_busy(u_walk.busy),
    .kbyp_cached(u_pipe.b_valid_reg && u_pipe.b_kbyp && u_pipe.b_ent_valid && !u_pipe.b_ent_err),
    .khit(u_pipe.khit),
    .pbyp_cached(u_pipe.e_valid_reg && u_pipe.e_pbyp && u_pipe.e_pvalid && !u_pipe.e_perr),
    .phit(u_pipe.phit)
);
