#!/usr/bin/env python3
"""Self-test of dv/scripts/check_frames.py and dv/scripts/make_rx_cases.py (no simulator).

Builds good and bad TX frames with scapy, writes them to pcap files in the format of the
testbench's pcap writer (classic pcap, microsecond or nanosecond time stamps, Ethernet link
type) and checks that check_frames.py accepts the good ones and rejects each bad one with the
expected message. Checks that the committed RX cases are what make_rx_cases.py generates and
that check_frames.py judges each of them as its expected drop reason implies.

Plain asserts, no test framework: python3 dv/tests/py/test_check_frames.py. Prints one line
per test and a last line "test_check_frames: N passed, M failed"; exits 1 on any failure.
"""

import contextlib
import io
import os
import struct
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
SCRIPTS = os.path.join(REPO, "dv", "scripts")
CASES = os.path.join(REPO, "dv", "tests", "cases", "rx_malformed")
sys.path.insert(0, SCRIPTS)

import check_frames as cf  # noqa: E402  (path set above)
import make_rx_cases as mk  # noqa: E402

CHECK = os.path.join(SCRIPTS, "check_frames.py")
TMP = tempfile.mkdtemp(prefix="omr_check_frames_")

OP = {"WRITE_FIRST": 0x00, "WRITE_MIDDLE": 0x01, "WRITE_LAST": 0x02, "WRITE_ONLY": 0x04,
      "WRITE_ONLY_IMM": 0x05, "SEND_ONLY": 0x0C, "READ_REQ": 0x10, "ACK": 0x18}


def write_pcap(path, frames, ns=False, linktype=1):
    """Classic pcap, little-endian, as omr_pcap_writer writes it."""
    with open(path, "wb") as f:
        f.write(struct.pack("<IHHiIII", 0xA1B23C4D if ns else 0xA1B2C3D4, 2, 4, 0, 0, 65535,
                            linktype))
        for i, fr in enumerate(frames):
            t_ps = 1000000 * (i + 1) + 3200 * i
            sec = t_ps // 10**12
            frac = (t_ps // 1000) % 10**9 if ns else (t_ps // 10**6) % 10**6
            f.write(struct.pack("<IIII", sec, frac, len(fr), len(fr)))
            f.write(fr)


def run_check(frames, *args, ns=False, linktype=1, name="t", subprocess_run=False):
    """Write the frames to a pcap file and check it: in this process through
    check_frames.main(), or as a separate command when subprocess_run."""
    path = os.path.join(TMP, f"{name}.pcap")
    write_pcap(path, frames, ns=ns, linktype=linktype)
    if subprocess_run:
        p = subprocess.run([sys.executable, CHECK, path, *args], capture_output=True, text=True,
                           check=False)
        return p.returncode, p.stdout + p.stderr
    buf = io.StringIO()
    with contextlib.redirect_stdout(buf):
        rc = cf.main([path, *args])
    return rc, buf.getvalue()


def tx_body(opcode, payload=b"", psn=0, qpn=5, msn=1, raddr=0, key=0, msg_len=None, synd=0,
            imm=0):
    h = mk.bth(opcode, psn=psn, dqpn=qpn, synd=synd, msn=msn, raddr=raddr, key=key,
               msg_len=len(payload) if msg_len is None else msg_len, imm=imm)
    return h + payload + mk.crc_trailer(h + payload)


def tx_frame(body, **kw):
    return mk.build_frame(body, to_dut=False, **kw)


def good_frames():
    """A Write of 600 bytes at MTU 256 (first, middle, last), a WRITE_ONLY_IMM, a zero-length
    WRITE_ONLY, a Read request, an ACK and a tagged SEND_ONLY."""
    data = mk.pattern(600, seed=9)
    base = 0x1_0000_0000
    fr = [
        tx_frame(tx_body(OP["WRITE_FIRST"], data[:256], psn=10, raddr=base, key=0x201,
                         msg_len=600)),
        tx_frame(tx_body(OP["WRITE_MIDDLE"], data[256:512], psn=11, raddr=base + 256,
                         key=0x201, msg_len=600)),
        tx_frame(tx_body(OP["WRITE_LAST"], data[512:], psn=12, raddr=base + 512, key=0x201,
                         msg_len=600)),
        tx_frame(tx_body(OP["WRITE_ONLY_IMM"], mk.pattern(100), psn=13, msn=2, raddr=0x4000,
                         key=0x201, imm=0xCAFE)),
        tx_frame(tx_body(OP["WRITE_ONLY"], b"", psn=14, msn=3, raddr=0x8000, key=0x201)),
        tx_frame(tx_body(OP["READ_REQ"], b"", psn=15, msn=4, raddr=0x9000, key=0x202,
                         msg_len=8192)),
        tx_frame(tx_body(OP["ACK"], b"", psn=77, msn=9, msg_len=0), dst_ip="10.77.0.3"),
        tx_frame(tx_body(OP["SEND_ONLY"], mk.pattern(40), psn=0, qpn=6, msn=1),
                 vlan_tci=0x2064),
    ]
    return fr


def mutate(frame, off, value):
    return mk.set_bytes(frame, off, value)


TESTS = []


def test(fn):
    TESTS.append(fn)
    return fn


@test
def good_frames_pass():
    fr = good_frames()
    rc, out = run_check(fr, subprocess_run=True)
    assert rc == 0, out
    assert out.strip().splitlines()[-1] == f"frames: {len(fr)} checked, 0 bad", out


@test
def command_exit_code_on_bad_frame():
    fr = good_frames()
    rc, out = run_check([fr[0], mutate(fr[3], 12, b"\x86\xdd")], subprocess_run=True)
    assert rc == 1, out
    assert out.strip().splitlines()[-1] == "frames: 2 checked, 1 bad", out


@test
def good_frames_pass_with_options():
    fr = good_frames()
    rc, out = run_check(fr, "--mtu", "256", "--sequence", "--num-qp", "64", "--src-mac",
                        mk.FRAME_DEFAULTS["dut_mac"], "--src-ip", mk.FRAME_DEFAULTS["dut_ip"],
                        "--expect-frames", str(len(fr)), ns=True)
    assert rc == 0, out


@test
def nanosecond_pcap_reads():
    rc, out = run_check(good_frames()[:2], ns=True)
    assert rc == 0 and "frames: 2 checked, 0 bad" in out, out


def expect_bad(frame, text, *args):
    rc, out = run_check([good_frames()[0], frame], *args)
    assert rc == 1, f"accepted a frame that should fail ({text}):\n{out}"
    assert "frames: 2 checked, 1 bad" in out, out
    assert text in out, f"missing '{text}' in:\n{out}"


@test
def bad_ethertype():
    expect_bad(mutate(good_frames()[3], 12, b"\x86\xdd"), "not IPv4")


@test
def bad_ip_fields():
    g = good_frames()[3]
    expect_bad(mk.fix_ip_checksum(mutate(g, 14, b"\x65")), "IPv4 version 6")
    expect_bad(mk.fix_ip_checksum(mutate(g, 22, b"\x3f")), "TTL 63")
    expect_bad(mk.fix_ip_checksum(mutate(g, 20, b"\x00\x00")), "flags/fragment 0x0000")
    expect_bad(mk.fix_ip_checksum(mutate(g, 18, b"\x00\x01")), "identification 1")
    expect_bad(mk.fix_ip_checksum(mutate(g, 15, b"\x01")), "ECN 1")
    expect_bad(mk.fix_ip_checksum(mutate(g, 23, b"\x06")), "protocol 6")
    expect_bad(tx_frame(tx_body(OP["WRITE_ONLY"], mk.pattern(8), key=1),
                        ip_fields={"options": [b"\x01\x01\x01\x00"]}), "IHL 6")


@test
def bad_ip_checksum():
    g = good_frames()[3]
    expect_bad(mutate(g, 24, bytes([g[24] ^ 0x80])), "IPv4 header checksum")


@test
def bad_ip_length():
    g = good_frames()[3]
    expect_bad(mk.fix_ip_checksum(mutate(g, 16, (len(g) - 14 + 4).to_bytes(2, "big"))),
               "IPv4 total length")
    expect_bad(g + b"\x00" * 4, "IPv4 total length")


@test
def bad_udp():
    g = good_frames()[3]
    expect_bad(tx_frame(tx_body(OP["WRITE_ONLY"], mk.pattern(8), key=1), dport=4791),
               "UDP destination port 0x12b7")
    expect_bad(tx_frame(tx_body(OP["WRITE_ONLY"], mk.pattern(8), key=1),
                        udp_fields={"len": 60}), "UDP length 60")
    expect_bad(mutate(g, 40, b"\x12\x34"), "UDP checksum 0x1234")
    expect_bad(mutate(g, 40, b"\x00\x00"), "UDP checksum 0 (not computed)")


@test
def bad_crc():
    body = tx_body(OP["WRITE_ONLY"], mk.pattern(32), key=1)
    expect_bad(tx_frame(body[:-4] + bytes(b ^ 1 for b in body[-4:])), "CRC-32 trailer")
    expect_bad(tx_frame(body[:-4] + body[-4:][::-1]), "CRC-32 trailer")


@test
def bad_transport_fields():
    expect_bad(tx_frame(tx_body(0x07, mk.pattern(8))), "unknown opcode 0x07")
    expect_bad(tx_frame(tx_body(OP["WRITE_ONLY"], mk.pattern(8), key=1)[:4] + b"\x81"
                        + tx_body(OP["WRITE_ONLY"], mk.pattern(8), key=1)[5:]),
               "CRC-32 trailer")
    h = bytearray(mk.bth(OP["WRITE_ONLY"], dqpn=5, key=1, msg_len=8))
    h[4] = 0x81
    pay = mk.pattern(8)
    expect_bad(tx_frame(bytes(h) + pay + mk.crc_trailer(bytes(h) + pay)), "reserved flag bits")
    expect_bad(tx_frame(tx_body(OP["WRITE_ONLY"], mk.pattern(8), key=1, synd=3)),
               "syndrome 0x03")
    expect_bad(tx_frame(tx_body(OP["SEND_ONLY"], mk.pattern(8), key=7)), "key 0x00000007")
    expect_bad(tx_frame(tx_body(OP["ACK"], b"", synd=0x40)), "syndrome kind 010")
    expect_bad(tx_frame(tx_body(OP["ACK"], b"", synd=0x64)), "NAK code 4")
    expect_bad(tx_frame(tx_body(OP["ACK"], mk.pattern(4))), "ACK with 4 payload bytes")
    expect_bad(tx_frame(tx_body(OP["READ_REQ"], mk.pattern(4), key=1)),
               "READ_REQ with 4 payload bytes")
    expect_bad(tx_frame(tx_body(OP["WRITE_FIRST"], mk.pattern(300), key=1, msg_len=900)),
               "not an MTU")
    expect_bad(tx_frame(tx_body(OP["WRITE_ONLY"], mk.pattern(8), key=1, msg_len=9)),
               "payload 8 but message length 9")


@test
def mtu_and_qpn_options():
    fr = tx_frame(tx_body(OP["WRITE_FIRST"], mk.pattern(512), key=1, msg_len=2048))
    rc, out = run_check([fr], "--mtu", "256")
    assert rc == 1 and "MTU 256" in out, out
    rc, out = run_check([fr], "--mtu", "512")
    assert rc == 0, out
    fr = tx_frame(tx_body(OP["WRITE_ONLY"], mk.pattern(8), key=1, qpn=64))
    rc, out = run_check([fr], "--num-qp", "64")
    assert rc == 1 and "out of range" in out, out
    rc, out = run_check([fr], "--num-qp", "65")
    assert rc == 0, out


@test
def too_long_frame():
    fr = tx_frame(tx_body(OP["WRITE_ONLY"], mk.pattern(4097), key=1), vlan_tci=1)
    assert len(fr) == 4179
    expect_bad(fr, "longer than 4178")


@test
def sequence_errors():
    fr = good_frames()
    gap = fr[:1] + fr[2:3]  # FIRST then LAST: PSN gap and missing bytes
    rc, out = run_check(gap)
    assert rc == 0, out
    rc, out = run_check(gap, "--sequence")
    assert rc == 1 and "PSN 12 after 10" in out, out
    wrong_addr = [fr[0], tx_frame(tx_body(OP["WRITE_MIDDLE"], mk.pattern(256), psn=11,
                                          raddr=0x1_0000_0000, key=0x201, msg_len=600))]
    rc, out = run_check(wrong_addr, "--sequence")
    assert rc == 1 and "remote address" in out, out


@test
def read_request_takes_its_response_psns():
    # A Read of 8192 bytes at MTU 256 takes 32 PSNs (Transport document, "RDMA Read")
    fr = good_frames()[:6]
    after = tx_frame(tx_body(OP["WRITE_ONLY"], b"", psn=15 + 32, msn=5, raddr=0x8000, key=0x201))
    rc, out = run_check(fr + [after], "--sequence")
    assert rc == 0, out
    rc, out = run_check(fr + [after], "--sequence", "--mtu", "256")
    assert rc == 0, out
    one = tx_frame(tx_body(OP["WRITE_ONLY"], b"", psn=16, msn=5, raddr=0x8000, key=0x201))
    rc, out = run_check(fr + [one], "--sequence")
    assert rc == 1 and "PSN 16 after 15" in out, out
    # at 1024 (given) the Read takes 8 PSNs, so 32 is wrong
    rc, out = run_check(fr[5:6] + [after], "--sequence", "--mtu", "1024")
    assert rc == 1 and "PSN 47 after 15" in out, out


@test
def empty_and_unreadable_files():
    rc, out = run_check([])
    assert rc == 1 and "holds no frame" in out and "frames: 0 checked, 0 bad" in out, out
    rc, out = run_check([], "--allow-empty")
    assert rc == 0, out
    rc, out = run_check(good_frames()[:1], linktype=101)
    assert rc == 2 and "not Ethernet" in out, out
    path = os.path.join(TMP, "garbage.pcap")
    with open(path, "wb") as f:
        f.write(b"not a pcap file at all")
    buf = io.StringIO()
    with contextlib.redirect_stdout(buf):
        rc = cf.main([path])
    assert rc == 2, buf.getvalue()
    rc, out = run_check(good_frames()[:1], "--expect-frames", "2")
    assert rc == 1 and "expected 2" in out, out


@test
def rx_cases_are_current():
    p = subprocess.run([sys.executable, os.path.join(SCRIPTS, "make_rx_cases.py"), "--check"],
                       capture_output=True, text=True, check=False)
    assert p.returncode == 0, p.stdout + p.stderr


def load_hex(path):
    data = bytearray()
    nbytes = None
    with open(path, encoding="ascii") as f:
        for line in f:
            if line.startswith("// bytes:"):
                nbytes = int(line.split(":")[1])
            line = line.split("//")[0].split("#")[0]
            data += bytes(int(t, 16) for t in line.split())
    assert nbytes == len(data), f"{path}: header says {nbytes} bytes, file has {len(data)}"
    return bytes(data)


@test
def rx_cases_judged_as_expected():
    """A case expected to pass the RX parser (NONE, or MAC_ERR, whose bytes are good) passes
    check_frames.py, except the UDP checksum 0 control (accepted on receive, an error on
    transmit); every other case fails. QPN cases are judged with the configuration's QP
    count."""
    with open(os.path.join(CASES, "index.txt"), encoding="ascii") as f:
        rows = [ln.split(None, 4) for ln in f if ln.strip() and not ln.startswith("#")]
    assert len(rows) >= 20, rows
    reasons = {r[1] for r in rows} | {r[2] for r in rows}
    for needed in ("MAC_ERR", "ETHERTYPE", "IP_HDR", "IP_CSUM", "LENGTH", "UDP_PORT",
                   "UDP_CSUM", "CRC", "OPCODE", "QPN", "TOO_LONG"):
        assert "OMR_DROP_" + needed in reasons, f"no case for OMR_DROP_{needed}"
    for name, r_enc, r_boot, tuser, _desc in rows:
        frame = load_hex(os.path.join(CASES, name))
        assert tuser in ("0", "1")
        for reason, nqp in ((r_enc, 16384), (r_boot, 64)):
            rc, out = run_check([frame], "--num-qp", str(nqp), name="case")
            accept = reason in ("OMR_DROP_NONE", "OMR_DROP_MAC_ERR")
            if name in ("good_udp_csum_zero.hex", "ip_dst_other.hex"):
                # UDP checksum 0 is legal on receive only; the destination IP check needs
                # the receiver's address, which check_frames.py does not take.
                accept = name == "ip_dst_other.hex"
            assert (rc == 0) == accept, f"{name} ({reason}, {nqp} QPs): rc {rc}\n{out}"


def main():
    passed = 0
    failed = 0
    for fn in TESTS:
        try:
            fn()
        except AssertionError as e:
            failed += 1
            print(f"FAIL {fn.__name__}: {e}")
        else:
            passed += 1
            print(f"ok   {fn.__name__}")
    print(f"test_check_frames: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
