// send_basic: Send and Send with immediate (Transport, "Opcodes"; Data structures, "Receive WQE"
// and "CQE") mixed with Write and Write with immediate on two QP pairs, one Go-Back-N from A to
// B and one selective repeat from B to A with its initial PSN just below 2^24 (PSN wrap inside a
// Send): lengths 0, 1, 63, MTU - 1, MTU, MTU + 1, 3 MTU + 17 and 16 KB + 5, send SGEs 0 to 4,
// receive WQEs of 1 to 16 SGEs (zero-length SGEs included) at most 64 bytes longer than the
// message, unsignaled sends in between. The reference model places each Send's payload across
// its receive WQE's SGEs and predicts its receive CQE (wr_id from the receive WQE, byte_len,
// immediate, opcode RECV or RECV_IMM, wqe_idx the receive WQE's RQ index); a Write with
// immediate's receive CQE carries its receive WQE's wr_id. The scoreboard checks every packet,
// both CQEs of every message, the placed bytes, that the bytes past the message in its last
// SGE and the guard bytes around each SGE stay unwritten, and that each receive CQE is written
// after its payload's write responses.
class send_basic_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("send_basic", vifs, 2000000);
    endfunction

    virtual task body();
        omr_fw_cq    cq;
        omr_fw_qp    q   [2];
        int unsigned mtu;
        int unsigned lens[$];
        e.enable_recv();
        e.bring_up();
        e.create_cq("A", 0, 8, cq);
        e.create_cq("A", 1, 8, cq);
        e.create_cq("B", 2, 8, cq);
        e.create_cq("B", 3, 8, cq);
        q[0]             = e.new_pair(1, 2, `OMR_MTU_512, 1'b0);
        q[0].scq         = 0;
        q[0].rcq         = 1;
        q[0].peer.scq    = 2;
        q[0].peer.rcq    = 3;
        q[0].peer.rq_log = 8;
        e.create_pair(q[0]);
        q[1]             = e.new_pair(5, 6, `OMR_MTU_256, 1'b1);
        q[1]             = q[1].peer;  // requester on B
        q[1].scq         = 2;
        q[1].rcq         = 3;
        q[1].peer.scq    = 0;
        q[1].peer.rcq    = 1;
        q[1].init_psn    = 24'hFF_FFF0;
        q[1].peer.rq_log = 8;
        e.create_pair(q[1].peer);
        for (int p = 0; p < 2; p++) begin
            mtu  = q[p].mtu_bytes();
            lens = '{0, 1, 63, mtu - 1, mtu, mtu + 1, 3 * mtu + 17, 16389, 0, 2 * mtu, 200};
            foreach (lens[i]) begin
                omr_fw_wqe   w;
                omr_ref_msg  m;
                int unsigned kind;
                kind = (i + p) % 4;  // 0 Send, 1 Send with immediate, 2 Write, 3 Write w/ imm
                if (i < 3) kind = i % 2;
                w = e.make_write(q[p], lens[i], (lens[i] == 0) ? 0 : 1 + (i % 4), kind == 3);
                if (kind == 0) w.opcode = `OMR_WQE_OP_SEND;
                if (kind == 1) w.opcode = `OMR_WQE_OP_SEND_IMM;
                if (kind == 1) w.imm = rng.next32();
                w.signaled  = (i % 5) != 3;
                w.solicited = (i % 3) == 0;
                e.post_write(q[p], w, m, 1'b1, 1'b0, 1 + ((i * 7 + p) % 16), 64);
            end
        end
        e.wait_done();
    endtask
endclass
