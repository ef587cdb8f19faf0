#!/usr/bin/env python3
"""Build the malformed RX frames of dv/tests/cases/rx_malformed/ with scapy.

One frame per check of the Transport document, "Checks on receive" (and a few frames that pass
every check, as controls), each written to <name>.hex: a header of "//" comments naming this
generator and the expected drop reason, then the frame's bytes in hex, 16 per line, from the
destination MAC to the end of the CRC-32 trailer (no FCS). index.txt lists every file with its
expected drop reason (OMR_DROP_* of omr_defs.vh) in enclosure-100g and in boot-25g, and whether
the frame is to be sent with the tuser error flag on its last beat.

fields.txt lists, in the same format, the frames of the fields that are not checked (IPv4 TTL 0,
DSCP and ECN bits, identification, the DF and reserved flag bits, the transport header's
reserved flag bits and the syndrome byte of a request: each must pass) and of stacked VLAN tags
(an 802.1ad outer tag, two 802.1Q tags: EtherType). runts.txt lists runts: each line names a
frame of index.txt to send first, a frame to cut and the length to cut it to (1 byte up to one
byte short of the end of its headers, 74 bytes untagged, 78 tagged); every runt is dropped with
reason LENGTH and a last-drop QPN of 0 whatever came before it (Transport, "Checks on receive",
step 3). Every length follows two frames of the five kinds below, the kinds rotating with the
length.

The frames are addressed to a block configured with the addresses below (FRAME_DEFAULTS): a
test that injects them programs SRC_MAC, SRC_IP and UDP_PORT to these values. Frames expected
to pass the RX parser (OMR_DROP_NONE) are Write requests to QP 1 (QP 64 for one control); they
reach the responder, which drops them with OMR_DROP_QP_STATE unless that QP is in the
ready-to-send state.

Usage: make_rx_cases.py [--out DIR] [--check]
  --check  rebuild in memory and compare with the files in DIR; exit 1 on any difference.
"""

import argparse
import os
import struct
import sys
import zlib

from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

REPO = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
OUT_DIR = os.path.join(REPO, "dv", "tests", "cases", "rx_malformed")
GENERATOR = "dv/scripts/make_rx_cases.py"

# Addresses of the receiving block (the DUT) and of its peer
FRAME_DEFAULTS = {
    "dut_mac": "02:4f:4d:52:00:01",
    "peer_mac": "02:4f:4d:52:00:02",
    "dut_ip": "10.77.0.1",
    "peer_ip": "10.77.0.2",
    "udp_port": 0x4D52,
    "qpn": 1,
    "vlan_tci": 0x0064,
}

# Opcodes (Transport, "Opcodes"); the generator keeps its own copy so that the cases do not
# change when omr_defs.vh is edited by mistake; check_frames.py reads omr_defs.vh.
OP_WRITE_ONLY = 0x04
OP_WRITE_ONLY_IMM = 0x05


def bth(opcode, psn=0, ack_req=1, solicited=0, dqpn=1, synd=0, msn=0, raddr=0, key=0,
        msg_len=0, imm=0, rsvd_flags=0):
    """32-byte transport header, big-endian fields."""
    flags = (ack_req << 7) | (solicited << 6) | (rsvd_flags & 0x3F)
    return (struct.pack(">B", opcode) + psn.to_bytes(3, "big") + struct.pack(">B", flags)
            + dqpn.to_bytes(3, "big") + struct.pack(">B", synd) + msn.to_bytes(3, "big")
            + struct.pack(">QII", raddr, key, msg_len) + struct.pack(">I", imm))


def crc_trailer(data):
    """CRC-32 (zlib) of transport header and payload, least significant byte first."""
    return (zlib.crc32(data) & 0xFFFFFFFF).to_bytes(4, "little")


def pattern(n, seed=0):
    return bytes((i * 7 + 3 + seed) & 0xFF for i in range(n))


def udp_body(opcode=OP_WRITE_ONLY, payload=None, qpn=None, psn=0x000010, raddr=0x10000,
             key=0x00000101, imm=0, crc_ok=True, msg_len=None, rsvd_flags=0, synd=0):
    """Transport header, payload and CRC trailer of one request packet."""
    if payload is None:
        payload = pattern(64)
    if qpn is None:
        qpn = FRAME_DEFAULTS["qpn"]
    h = bth(opcode, psn=psn, dqpn=qpn, msn=1, raddr=raddr, key=key,
            msg_len=len(payload) if msg_len is None else msg_len, imm=imm,
            rsvd_flags=rsvd_flags, synd=synd)
    trailer = crc_trailer(h + payload)
    if not crc_ok:
        trailer = bytes(b ^ 0xA5 for b in trailer)
    return h + payload + trailer


def build_frame(body=None, vlan_tci=None, src_mac=None, dst_mac=None, src_ip=None, dst_ip=None,
                sport=None, dport=None, ip_fields=None, udp_fields=None, to_dut=True):
    """Ethernet II / [802.1Q] / IPv4 / UDP frame with correct lengths and checksums unless
    ip_fields or udp_fields override them (scapy field names: version, ihl, flags, frag,
    proto, chksum, len, options; UDP len, chksum). to_dut addresses the frame from the peer to
    the DUT; to_dut=False from the DUT to the peer (a TX frame)."""
    d = FRAME_DEFAULTS
    if body is None:
        body = udp_body()
    if dst_mac is None:
        dst_mac = d["dut_mac"] if to_dut else d["peer_mac"]
    if src_mac is None:
        src_mac = d["peer_mac"] if to_dut else d["dut_mac"]
    if dst_ip is None:
        dst_ip = d["dut_ip"] if to_dut else d["peer_ip"]
    if src_ip is None:
        src_ip = d["peer_ip"] if to_dut else d["dut_ip"]
    if sport is None:
        sport = 0xC000 | d["qpn"]
    if dport is None:
        dport = d["udp_port"]
    ipf = {"version": 4, "ihl": None, "tos": 0, "id": 0, "flags": "DF", "frag": 0, "ttl": 64,
           "proto": 17, "src": src_ip, "dst": dst_ip}
    ipf.update(ip_fields or {})
    udpf = {"sport": sport, "dport": dport}
    udpf.update(udp_fields or {})
    eth = Ether(dst=dst_mac, src=src_mac)
    if vlan_tci is not None:
        eth = eth / Dot1Q(prio=vlan_tci >> 13, id=(vlan_tci >> 12) & 1, vlan=vlan_tci & 0xFFF)
    pkt = eth / IP(**ipf) / UDP(**udpf) / Raw(body)
    return bytes(pkt)


def set_bytes(frame, off, value):
    b = bytearray(frame)
    b[off:off + len(value)] = value
    return bytes(b)


def fix_ip_checksum(frame, l2=14):
    """Recompute the IPv4 header checksum after a change of header bytes."""
    b = bytearray(frame)
    ihl = (b[l2] & 0x0F) * 4
    b[l2 + 10:l2 + 12] = b"\x00\x00"
    s = 0
    for i in range(0, ihl, 2):
        s += (b[l2 + i] << 8) | b[l2 + i + 1]
    while s >> 16:
        s = (s & 0xFFFF) + (s >> 16)
    b[l2 + 10:l2 + 12] = ((~s) & 0xFFFF).to_bytes(2, "big")
    return bytes(b)


def cases():
    """[(name, reason_enclosure, reason_boot, tuser, description, frame bytes)]"""
    d = FRAME_DEFAULTS
    good = build_frame()
    out = []

    def add(name, reason, frame, desc, tuser=0, reason_boot=None):
        out.append((name, "OMR_DROP_" + reason, "OMR_DROP_" + (reason_boot or reason), tuser,
                    desc, frame))

    add("good_write_only", "NONE", good, "control: WRITE_ONLY of 64 bytes to QP 1")
    add("good_vlan_write_imm", "NONE",
        build_frame(udp_body(OP_WRITE_ONLY_IMM, imm=0x12345678), vlan_tci=d["vlan_tci"]),
        "control: 802.1Q-tagged WRITE_ONLY_IMM of 64 bytes to QP 1")
    add("good_udp_csum_zero", "NONE", build_frame(udp_fields={"chksum": 0}),
        "control: UDP checksum 0 (not computed) is accepted")
    add("mac_err_tuser", "MAC_ERR", good, "good frame sent with tuser on its last beat",
        tuser=1)
    add("ethertype_ipv6", "ETHERTYPE", set_bytes(good, 12, b"\x86\xdd"),
        "EtherType 0x86DD")
    add("ethertype_vlan_arp", "ETHERTYPE",
        set_bytes(build_frame(vlan_tci=d["vlan_tci"]), 16, b"\x08\x06"),
        "802.1Q tag followed by EtherType 0x0806")
    add("ip_version_6", "IP_HDR", build_frame(ip_fields={"version": 6}),
        "IPv4 header with version 6 (checksum correct)")
    add("ip_ihl_options", "IP_HDR",
        build_frame(ip_fields={"options": [b"\x01\x01\x01\x00"]}),
        "IHL 6 with four option bytes (lengths and checksums correct)")
    add("ip_fragment_mf", "IP_HDR", build_frame(ip_fields={"flags": "MF"}),
        "more-fragments flag set")
    add("ip_fragment_offset", "IP_HDR", build_frame(ip_fields={"flags": 0, "frag": 8}),
        "fragment offset 8")
    add("ip_proto_tcp", "IP_HDR", build_frame(ip_fields={"proto": 6}), "protocol 6")
    add("ip_dst_other", "IP_HDR", build_frame(dst_ip="10.77.0.9"),
        "destination IPv4 address other than the block's SRC_IP")
    add("ip_bad_checksum", "IP_CSUM", set_bytes(good, 24, bytes([good[24] ^ 0x01])),
        "IPv4 header checksum off by one bit")
    add("ip_total_length_long", "LENGTH",
        fix_ip_checksum(set_bytes(good, 16, (len(good) - 14 + 8).to_bytes(2, "big"))),
        "IPv4 total length 8 bytes more than the frame (checksum correct)")
    add("ip_total_length_short", "LENGTH",
        fix_ip_checksum(set_bytes(good, 16, (len(good) - 14 - 8).to_bytes(2, "big"))),
        "IPv4 total length 8 bytes less than the frame (checksum correct)")
    add("udp_length_long", "LENGTH",
        build_frame(udp_fields={"len": 8 + len(udp_body()) + 4}),
        "UDP length 4 bytes more than the IPv4 payload")
    add("truncated", "LENGTH", good[:-10],
        "frame cut 10 bytes short of its IPv4 total length")
    add("runt", "LENGTH", build_frame(body=udp_body()[:18]),
        "60-byte frame, lengths consistent, UDP payload shorter than transport header and "
        "trailer")
    add("udp_wrong_port", "UDP_PORT", build_frame(dport=4791), "UDP destination port 4791")
    add("udp_bad_checksum", "UDP_CSUM", build_frame(udp_fields={"chksum": 0x1234}),
        "UDP checksum wrong (non-zero)")
    add("crc_bad", "CRC", build_frame(udp_body(crc_ok=False)),
        "CRC-32 trailer wrong (UDP checksum correct)")
    add("crc_byte_order", "CRC",
        build_frame(udp_body()[:-4] + udp_body()[-4:][::-1]),
        "CRC-32 trailer sent most significant byte first")
    add("opcode_0x07", "OPCODE", build_frame(udp_body(opcode=0x07)), "opcode 0x07")
    add("opcode_0x19", "OPCODE", build_frame(udp_body(opcode=0x19)), "opcode 0x19")
    add("qpn_ffffff", "QPN", build_frame(udp_body(qpn=0xFFFFFF)), "destination QPN 0xFFFFFF")
    add("qpn_16384", "QPN", build_frame(udp_body(qpn=16384)),
        "destination QPN 16384 (out of range in both configurations)")
    add("qpn_64", "NONE", build_frame(udp_body(qpn=64)),
        "destination QPN 64 (in range in enclosure-100g only)", reason_boot="QPN")
    add("too_long", "TOO_LONG",
        build_frame(udp_body(payload=pattern(4179 - 78, seed=5))),
        "4179-byte frame (payload 4101 bytes, headers consistent)")
    return out


def field_cases():
    """Frames of the unchecked fields (must pass) and of stacked tags, index.txt format."""
    d = FRAME_DEFAULTS
    tagged = build_frame(vlan_tci=d["vlan_tci"])
    out = []

    def add(name, reason, frame, desc):
        out.append((name, "OMR_DROP_" + reason, "OMR_DROP_" + reason, 0, desc, frame))

    add("field_ttl_zero", "NONE", build_frame(ip_fields={"ttl": 0}), "IPv4 TTL 0 (not checked)")
    add("field_ecn_ce", "NONE", build_frame(ip_fields={"tos": 0x03}),
        "ECN bits 11, congestion experienced (not checked)")
    add("field_dscp_46", "NONE", build_frame(ip_fields={"tos": 46 << 2}),
        "DSCP 46 (not checked)")
    add("field_ip_id", "NONE", build_frame(ip_fields={"id": 0xBEEF}),
        "IPv4 identification 0xBEEF (not checked)")
    add("field_df_clear", "NONE", build_frame(ip_fields={"flags": 0}),
        "IPv4 DF flag clear (not checked)")
    add("field_ip_reserved_flag", "NONE", build_frame(ip_fields={"flags": "evil+DF"}),
        "IPv4 reserved flag bit set (not checked)")
    add("field_bth_reserved", "NONE", build_frame(udp_body(rsvd_flags=0x3F)),
        "transport header flag bits 5:0 all set (reserved, ignored)")
    add("field_req_synd", "NONE", build_frame(udp_body(synd=0x5A)),
        "request with syndrome byte 0x5A (ignored on requests)")
    add("field_src_other", "NONE",
        build_frame(src_mac="02:11:22:33:44:55", src_ip="10.99.0.7", sport=0x1234),
        "other source MAC, IPv4 address and UDP source port (not checked)")
    add("vlan_qinq_88a8", "ETHERTYPE", tagged[:12] + b"\x88\xa8\x00\x65" + tagged[12:],
        "802.1ad outer tag 0x88A8, then 802.1Q and IPv4")
    add("vlan_double_8100", "ETHERTYPE", tagged[:12] + b"\x81\x00\x00\x65" + tagged[12:],
        "two 802.1Q tags, then IPv4")
    add("vlan_88a8_only", "ETHERTYPE",
        set_bytes(tagged, 12, b"\x88\xa8"), "802.1ad tag 0x88A8 then IPv4 (one tag)")
    return out


# Frames of index.txt sent before a runt, rotated with the runt's length: a frame that passes,
# frames whose headers are all valid (CRC), and frames failing early header checks
RUNT_PREDECESSORS = ["good_write_only", "crc_bad", "ip_bad_checksum", "ip_version_6",
                     "ethertype_ipv6"]
# Frames cut into runts, and the end of their headers
RUNT_SOURCES = [("good_write_only", 74), ("good_vlan_write_imm", 78)]


def runts_text():
    lines = [
        f"# Generated by {GENERATOR}; do not edit (rerun the generator).",
        "# Runts (Transport, \"Checks on receive\", step 3): each line sends the first frame (of",
        "# index.txt, with its expected reason), then the second frame cut to the length given;",
        "# the runt must be dropped with reason LENGTH and last-drop QPN 0.",
        "# Columns: frame sent before, frame cut, length of the runt in bytes.",
    ]
    k = len(RUNT_PREDECESSORS)
    for src, hdr_end in RUNT_SOURCES:
        for n in range(1, hdr_end):
            for j in (0, 2):
                pred = RUNT_PREDECESSORS[(n + j) % k]
                lines.append(f"{pred}.hex {src}.hex {n}")
    return "\n".join(lines) + "\n"


def hex_text(name, reason_enc, reason_boot, tuser, desc, frame):
    lines = [
        f"// Generated by {GENERATOR}; do not edit (rerun the generator).",
        f"// case: {name}: {desc}",
        f"// expected drop reason: {reason_enc} (enclosure-100g), {reason_boot} (boot-25g)",
        f"// tuser on the last beat: {tuser}",
        f"// bytes: {len(frame)}",
    ]
    for i in range(0, len(frame), 16):
        lines.append(" ".join(f"{b:02x}" for b in frame[i:i + 16]))
    return "\n".join(lines) + "\n"


def index_text(all_cases, title=None):
    d = FRAME_DEFAULTS
    if title is None:
        title = ["# Malformed RX frames, one per check on receive (Transport, \"Checks on receive\"),",
                 "# and controls that pass every check of the RX parser."]
    lines = [
        f"# Generated by {GENERATOR}; do not edit (rerun the generator).",
    ] + title + [
        f"# Receiving block: MAC {d['dut_mac']}, IPv4 {d['dut_ip']}, UDP port "
        f"0x{d['udp_port']:04X};",
        f"# peer: MAC {d['peer_mac']}, IPv4 {d['peer_ip']}.",
        "# Columns: file, drop reason in enclosure-100g, drop reason in boot-25g, tuser on",
        "# the last beat, description.",
    ]
    for name, r_enc, r_boot, tuser, desc, _ in all_cases:
        lines.append(f"{name}.hex {r_enc} {r_boot} {tuser} {desc}")
    return "\n".join(lines) + "\n"


def main(argv=None):
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--out", default=OUT_DIR, help="output directory")
    ap.add_argument("--check", action="store_true",
                    help="compare with the files in the output directory instead of writing")
    opts = ap.parse_args(argv)
    all_cases = cases()
    extra = field_cases()
    files = {f"{c[0]}.hex": hex_text(*c) for c in all_cases + extra}
    files["index.txt"] = index_text(all_cases)
    files["fields.txt"] = index_text(extra, [
        "# Frames with fields that are not checked (each must pass) and with stacked VLAN tags",
        "# (Transport, \"Checks on receive\")."])
    files["runts.txt"] = runts_text()
    if opts.check:
        bad = 0
        for fname, text in files.items():
            path = os.path.join(opts.out, fname)
            try:
                with open(path, encoding="ascii") as f:
                    same = f.read() == text
            except OSError:
                same = False
            if not same:
                print(f"make_rx_cases: {path} is missing or differs from the generator's output")
                bad += 1
        extra = sorted(set(os.listdir(opts.out)) - set(files)) if os.path.isdir(opts.out) else []
        for fname in extra:
            print(f"make_rx_cases: {fname} is not produced by the generator")
            bad += 1
        print(f"make_rx_cases: {len(files)} files compared, {bad} differ")
        return 1 if bad else 0
    os.makedirs(opts.out, exist_ok=True)
    for fname, text in files.items():
        with open(os.path.join(opts.out, fname), "w", encoding="ascii") as f:
            f.write(text)
    print(f"make_rx_cases: wrote {len(files)} files to {opts.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
