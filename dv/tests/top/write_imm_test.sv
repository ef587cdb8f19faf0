// write_imm: RDMA Write with immediate (receive CQE on the responder: wr_id 0, the consumed RQ
// index, the immediate, byte_len, opcode RECV_WRITE_IMM, flags immediate valid and receive
// side), mixed with plain Writes, on one QP pair: lengths 0, 1, 63, MTU - 1, MTU, MTU + 1 and
// 3 MTU + 17, 0 to 4 SGEs (a zero-length WQE without SGEs, zero-length SGEs), unsignaled sends
// in between. With
// +recv_multiseg=1 the receive WQEs have 0 to 6 SGEs (1 or 2 segments), so the consumed RQ index
// must advance by each WQE's nseg (Data structures, "Receive WQE").
class write_imm_test #(
    int CONFIG = 0
) extends omr_top_test #(CONFIG);
    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new("write_imm", vifs, 800000);
    endfunction

    virtual task body();
        omr_fw_cq    cq;
        omr_fw_qp    q;
        int unsigned mtu;
        int unsigned lens     [$];
        bit          multiseg;
        multiseg = plusarg_int("recv_multiseg", 0) != 0;
        e.bring_up();
        e.create_cq("A", 0, 8, cq);
        e.create_cq("B", 3, 8, cq);
        e.create_cq("B", 4, 8, cq);
        q          = e.new_pair(1, 2, `OMR_MTU_512);
        q.scq      = 0;
        q.rcq      = 0;
        q.peer.scq = 3;
        q.peer.rcq = 4;
        e.create_pair(q);
        mtu  = q.mtu_bytes();
        lens = '{0, 1, 63, mtu - 1, mtu, mtu + 1, 3 * mtu + 17, 64, 0, 2 * mtu};
        foreach (lens[i]) begin
            omr_fw_wqe   w;
            omr_ref_msg  m;
            bit          imm;
            int unsigned rn;
            imm        = (i % 3) != 2;
            w          = e.make_write(q, lens[i], (i == 0) ? 0 : 1 + (i % 4), imm);
            w.signaled = (i % 4) != 1;
            rn         = multiseg ? (i * 5) % 7 : 1;
            e.post_write(q, w, m, 1'b1, 1'b0, rn);
            if (i % 3 == 0) e.wait_done(200000);
        end
        e.wait_done(400000);
    endtask
endclass
