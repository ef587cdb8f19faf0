// omr_top_cov: functional coverage of the top-level tests (test plan, cover points):
// - cg_msg: WQE opcode x MTU x SGE count, sampled for every predicted message;
// - cg_pkt: packet opcode x MTU, sampled for every request packet matched on the wire;
// - cg_psn: PSN wrap (inside a message, at a message start) x retransmission mode, sampled per
//   message from the packets' PSNs;
// - cg_resend: resends seen on the wire (a PSN sent again) x retransmission mode x whether the
//   packet is the first of its message, sampled by the scoreboard;
// - cg_ack: ACK/NAK kinds (ACK, RNR NAK, NAK sequence error, invalid request, remote access,
//   remote operational), sampled from every ACK frame on the wire;
// - cg_ctx: context cache hit, miss and eviction counts (none / some), sampled from the counter
//   registers at the end of a test.
// get_coverage() returns 0 in Verilator, so each sample is also counted per bin name and
// report() prints the counts ("COVER" lines); the covergroup bins land in coverage.dat with
// --coverage-user.
class omr_top_cov;
    int unsigned c_op;
    int unsigned c_mtu;
    int unsigned c_nsge;
    int unsigned c_pkt_op;
    int unsigned c_wrap;
    int unsigned c_sr;
    int unsigned c_kind;
    longint unsigned c_hit;
    longint unsigned c_miss;
    longint unsigned c_evict;
    int unsigned hits[string];

    covergroup cg_msg;
        cp_op: coverpoint c_op {
            bins write = {0}; bins write_imm = {1}; bins send = {2}; bins send_imm = {3};
        }
        cp_mtu: coverpoint c_mtu {
            bins m256 = {1}; bins m512 = {2}; bins m1024 = {3}; bins m2048 = {4}; bins m4096 = {5};
        }
        cp_nsge: coverpoint c_nsge {
            bins none = {0};
            bins one = {1};
            bins two = {2};
            bins ext1 = {[3 : 6]};
            bins ext2 = {[7 : 10]};
            bins ext3 = {[11 : 14]};
            bins ext4 = {[15 : 16]};
        }
        x_op_mtu_nsge: cross cp_op, cp_mtu, cp_nsge;
    endgroup

    covergroup cg_pkt;
        cp_pkt_op: coverpoint c_pkt_op {
            bins first = {0};
            bins middle = {1};
            bins last = {2};
            bins last_imm = {3};
            bins only = {4};
            bins only_imm = {5};
            bins send_first = {8};
            bins send_middle = {9};
            bins send_last = {10};
            bins send_last_imm = {11};
            bins send_only = {12};
            bins send_only_imm = {13};
        }
        cp_mtu: coverpoint c_mtu {
            bins m256 = {1}; bins m512 = {2}; bins m1024 = {3}; bins m2048 = {4}; bins m4096 = {5};
        }
        x_op_mtu: cross cp_pkt_op, cp_mtu;
    endgroup

    covergroup cg_psn;
        cp_wrap: coverpoint c_wrap {bins none = {0}; bins in_msg = {1}; bins at_start = {2};}
        cp_sr: coverpoint c_sr {bins gbn = {0}; bins sr = {1};}
        x_wrap_mode: cross cp_wrap, cp_sr;
    endgroup

    int unsigned c_first;

    covergroup cg_resend;
        cp_sr: coverpoint c_sr {bins gbn = {0}; bins sr = {1};}
        cp_first: coverpoint c_first {bins first = {1}; bins later = {0};}
        x_sr_first: cross cp_sr, cp_first;
    endgroup

    covergroup cg_ack;
        cp_kind: coverpoint c_kind {
            bins ack = {0};
            bins rnr = {1};
            bins nak_seq = {2};
            bins nak_inv = {3};
            bins nak_access = {4};
            bins nak_op = {5};
        }
    endgroup

    covergroup cg_ctx;
        cp_hit: coverpoint c_hit {bins none = {0}; bins some = {[1 : $]};}
        cp_miss: coverpoint c_miss {bins none = {0}; bins some = {[1 : $]};}
        cp_evict: coverpoint c_evict {bins none = {0}; bins some = {[1 : $]};}
    endgroup

    function new();
        cg_msg    = new();
        cg_pkt    = new();
        cg_psn    = new();
        cg_ack    = new();
        cg_ctx    = new();
        cg_resend = new();
    endfunction

    protected function void count(string bin);
        if (!hits.exists(bin)) hits[bin] = 0;
        hits[bin]++;
    endfunction

    static function string nsge_bin(int unsigned n);
        if (n <= 2) return $sformatf("%0d", n);
        if (n <= 6) return "3-6";
        if (n <= 10) return "7-10";
        if (n <= 14) return "11-14";
        return "15-16";
    endfunction

    function void sample_msg(omr_ref_msg m, int unsigned mtu_code, bit sr);
        bit wrap_in;
        c_op   = int'(m.wqe.opcode);
        c_mtu  = mtu_code;
        c_nsge = m.wqe.nsge();
        cg_msg.sample();
        count($sformatf("msg op=%0d mtu=%0d nsge=%s", c_op, 128 << mtu_code, nsge_bin(c_nsge)));
        wrap_in = (m.last_psn < m.first_psn);
        c_wrap  = wrap_in ? 1 : (m.first_psn == 24'h0 ? 2 : 0);
        c_sr    = sr;
        cg_psn.sample();
        if (c_wrap != 0)
            count($sformatf(
                  "psn wrap %s %s",
                  wrap_in ? "inside a message" : "at a message start",
                  sr ? "SR" : "GBN"
                  ));
    endfunction

    function void sample_pkt(bit [7:0] opcode, int unsigned mtu_code);
        c_pkt_op = opcode;
        c_mtu    = mtu_code;
        cg_pkt.sample();
        count($sformatf("pkt op=0x%02h mtu=%0d", opcode, 128 << mtu_code));
    endfunction

    function void sample_resend(bit sr, bit first);
        c_sr    = sr;
        c_first = first;
        cg_resend.sample();
        count($sformatf("resend %s %s packet", sr ? "SR" : "GBN", first ? "first" : "later"));
    endfunction

    function void sample_ack(bit [7:0] synd);
        case (synd[7:5])
            `OMR_SYND_KIND_ACK: c_kind = 0;
            `OMR_SYND_KIND_RNR: c_kind = 1;
            default: c_kind = 2 + int'(synd[4:0]);
        endcase
        cg_ack.sample();
        count($sformatf("ack kind=%0d (synd 0x%02h)", c_kind, (synd[7:5] == 3'b001) ? 8'h20 : synd
              ));
    endfunction

    function void sample_ctx(longint unsigned hit, longint unsigned miss, longint unsigned evict);
        c_hit   = hit;
        c_miss  = miss;
        c_evict = evict;
        cg_ctx.sample();
        count($sformatf(
              "ctx hit=%s miss=%s evict=%s",
              hit != 0 ? "some" : "none",
              miss != 0 ? "some" : "none",
              evict != 0 ? "some" : "none"
              ));
    endfunction

    function void report();
        foreach (hits[b]) $display("COVER %s: %0d", b, hits[b]);
    endfunction
endclass
