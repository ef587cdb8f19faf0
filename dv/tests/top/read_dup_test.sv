// read_dup: duplicate Reads at the responder (Transport, "PSN arithmetic": a duplicate is not
// executed as new; the read-request table answers it), by injection as read_resp. The corner
// case: a Read of +npkt packets (MTU 256) is injected, and once at least one and not all of its
// response packets have left B, the same READ_REQ frame (same PSN, address and length) is
// injected again: a duplicate arriving while its response is still being sent. Reached only when
// the duplicate's last beat went in with at least one and fewer than all responses seen (the
// test fails otherwise). The responses seen after it must be one in-order run of the Read's PSNs
// in which every PSN appears, either continued (each PSN once) or with one restart at the
// duplicate's PSN followed by the complete run from there: no packet sent twice out of order,
// none lost, each one byte-exact. Then a duplicate of a Read already completed (two Reads back)
// is answered with its whole response again, and a new Read at the expected PSN afterwards is
// served normally (the duplicate did not move the expected PSN). Repeated +rounds times with
// the duplicate sent after 1, 2, ... responses.
class read_dup_test #(
    int CONFIG = 0
) extends read_resp_test #(CONFIG);
    function new(`OMR_TB_VIFS_T(CONFIG) vifs);
        super.new(vifs, "read_dup");
    endfunction

    int unsigned n_reached;

    // Responses of Read r after its duplicate (all frames until B is quiet), judged as above
    task check_after_dup(string what, rd_t r, int unsigned seen_before);
        int unsigned psns     [$];
        int unsigned quiet;
        int unsigned restarts;
        int unsigned cur;
        bit          bad;
        quiet = 0;
        while (quiet < 6000) begin
            rx_t         x;
            int unsigned i;
            if (got.size() == 0) begin
                e.wait_cycles(8);
                quiet += 8;
                continue;
            end
            quiet = 0;
            x     = got.pop_front();
            i     = int'(24'(x.w.psn - r.psn));
            if (!x.w.ok || x.w.is_ack() || i >= r.npkt) begin
                omr_log::error(
                    "READ_DUP", $sformatf(
                    "%s: frame outside the Read's responses: %s", what, x.w.convert2string()));
                continue;
            end
            void'(check_resp(what, r, i, x));
            psns.push_back(i);
        end
        // seen_before responses 0 .. seen_before-1 came before the duplicate went in
        bad      = 1'b0;
        restarts = 0;
        cur      = seen_before;
        foreach (psns[j]) begin
            if (psns[j] == cur) cur++;
            else if (psns[j] == 0 && restarts == 0) begin
                restarts = 1;
                cur      = 1;
            end else bad = 1'b1;
        end
        if (bad || cur != r.npkt)
            omr_log::error("READ_DUP", $sformatf(
                           "%s: after %0d responses, the duplicate was followed by response indices %p: not one in-order run to the last (%0d packets)",
                           what,
                           seen_before,
                           psns,
                           r.npkt
                           ));
        else
            omr_log::info("READ_DUP", $sformatf(
                          "%s: %s after %0d responses",
                          what,
                          restarts ? "restarted" : "continued",
                          seen_before
                          ));
    endtask

    virtual task body();
        omr_fw_qp    q;
        int unsigned npkt;
        setup();
        collector();
        n_reached = 0;
        npkt      = plusarg_int("npkt", 48);
        read_qp(3, 1'b0, `OMR_MTU_256, 24'hFF_FFE0, q);
        for (int unsigned rnd = 0; rnd < plusarg_int("rounds", 3); rnd++) begin
            rd_t         r;
            rd_t         r_old;
            rd_t         r_prev;
            int unsigned seen;
            int unsigned t;
            string       what;
            what = $sformatf("round %0d", rnd);
            r    = new_read(q, 64 * rnd, npkt * 256 - 3);
            e.mac_b.send(read_frame(r));
            // wait until rnd + 1 responses have left B
            t = 0;
            while (got.size() < rnd + 1 && t < 40000) begin
                @(posedge vifs.core_b.clk);
                t++;
            end
            send(read_frame(r));
            seen = got.size();
            if (seen >= 1 && seen < r.npkt) n_reached++;
            else
                omr_log::error("CORNER_READ_DUP", $sformatf(
                               "%s: the duplicate went in with %0d of %0d responses sent: not while the response was being sent",
                               what,
                               seen,
                               r.npkt
                               ));
            for (int unsigned i = 0; i < seen; i++) begin
                rx_t x;
                x = got.pop_front();
                void'(check_resp(what, r, i, x));
            end
            check_after_dup(what, r, seen);
            // a duplicate of a completed Read, then a new Read
            r_old = new_read(q, 100, 700);
            send(read_frame(r_old));
            expect_read({what, ": Read before the old duplicate"}, r_old);
            r_prev = new_read(q, 300, 256);
            send(read_frame(r_prev));
            expect_read({what, ": second Read before the old duplicate"}, r_prev);
            send(read_frame(r_old));
            expect_read({what, ": duplicate of a completed Read"}, r_old);
            do_read({what, ": new Read after the duplicates"}, q, 5, 513);
        end
        if (n_reached == 0)
            omr_log::error(
                "CORNER_READ_DUP",
                "a duplicate Read while its response is still being sent was never reached");
        else
            omr_log::info("CORNER", $sformatf(
                          "duplicate Read while its response is still being sent: reached %0d times",
                          n_reached
                          ));
        e.wait_cycles(2000);
        while (got.size() != 0) begin
            rx_t x;
            x = got.pop_front();
            omr_log::error("READ_RESP", $sformatf(
                           "unexpected frame from B at the end: %s", x.w.convert2string()));
        end
    endtask
endclass
