#!/usr/bin/env python3
"""Check the frames of an Omaha-RNIC TX pcap file against the wire format.

Every frame is decoded with scapy (Ethernet II, optional 802.1Q tag, IPv4, UDP) and checked
against the Transport document, "Frame layout", "Transport header" and "CRC-32 trailer":

- EtherType 0x0800, or 0x8100 then 0x0800;
- IPv4 version 4, IHL 5 (no options), ECN 0, identification 0, flags DF with offset 0,
  TTL 64, protocol 17, total length equal to the frame after the Ethernet header (no padding),
  header checksum recomputed;
- UDP destination port, length (8 + 32 + payload + 4), checksum recomputed over the IPv4
  pseudo header (a computed 0 must be sent as 0xFFFF; 0 means not computed and is an error on
  TX);
- transport header: known opcode, reserved flag bits zero, syndrome zero except on ACK (and a
  defined kind on ACK), key zero except on Write and Read request, payload length by opcode
  (first and middle packets one MTU, last and only packets up to one MTU, ACK and Read request
  none), message length equal to the payload on only packets;
- CRC-32 trailer (zlib.crc32 over transport header and payload, least significant byte first);
- frame length at most 4178 bytes.

Options add checks of the source addresses, the MTU, the QPN range and, with --sequence, the
PSN, MSN, message length and remote address progression of request packets per connection
(valid only for traces without retransmission).

The constants come from rtl/include/omr_defs.vh. The script prints one line per bad frame and
a last line "frames: N checked, M bad"; it exits 1 when a frame is bad or the file holds no
frame (unless --allow-empty), 2 when the file cannot be read.
"""

import argparse
import os
import re
import sys
import zlib

from scapy.layers.inet import IP, UDP, in4_chksum
from scapy.layers.l2 import Dot1Q, Ether
from scapy.utils import RawPcapReader, checksum

REPO = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
DEFS_PATH = os.path.join(REPO, "rtl", "include", "omr_defs.vh")

_DEFINE_RE = re.compile(r"^\s*`define\s+(OMR_\w+)\s+([0-9]*'[bdhBDH][0-9a-fA-F_]+|\d+)\b")


def load_defs(path=DEFS_PATH):
    """Return {name: int} for every `define OMR_* with a plain numeric value."""
    defs = {}
    with open(path, encoding="ascii") as f:
        for line in f:
            m = _DEFINE_RE.match(line)
            if not m:
                continue
            text = m.group(2).replace("_", "")
            if "'" in text:
                base = {"b": 2, "d": 10, "h": 16}[text.split("'")[1][0].lower()]
                value = int(text.split("'")[1][1:], base)
            else:
                value = int(text)
            defs[m.group(1)] = value
    return defs


class Wire:
    """Wire-format constants taken from omr_defs.vh."""

    def __init__(self, defs):
        self.defs = defs
        self.opcodes = {v: k[len("OMR_OP_"):] for k, v in defs.items() if k.startswith("OMR_OP_")}
        self.op = {name: code for code, name in self.opcodes.items()}
        self.drop_reasons = {k: v for k, v in defs.items() if k.startswith("OMR_DROP_")}
        self.bth_bytes = defs["OMR_BTH_BYTES"]
        self.crc_bytes = defs["OMR_CRC_BYTES"]
        self.udp_port = defs["OMR_UDP_DPORT_RESET"]
        self.ttl = defs["OMR_IP_TTL"]
        self.flags_df = defs["OMR_IP_FLAGS_DF"]
        self.max_payload = 4096
        self.max_frame = defs["OMR_HDR_BYTES_VLAN"] + self.max_payload + self.crc_bytes
        o = self.op
        self.imm_ops = {o["WRITE_LAST_IMM"], o["WRITE_ONLY_IMM"], o["SEND_LAST_IMM"],
                        o["SEND_ONLY_IMM"]}
        self.first_middle = {o["WRITE_FIRST"], o["WRITE_MIDDLE"], o["SEND_FIRST"],
                             o["SEND_MIDDLE"], o["READ_RESP_FIRST"], o["READ_RESP_MIDDLE"]}
        self.first = {o["WRITE_FIRST"], o["SEND_FIRST"], o["READ_RESP_FIRST"]}
        self.middle = {o["WRITE_MIDDLE"], o["SEND_MIDDLE"], o["READ_RESP_MIDDLE"]}
        self.last = {o["WRITE_LAST"], o["WRITE_LAST_IMM"], o["SEND_LAST"], o["SEND_LAST_IMM"],
                     o["READ_RESP_LAST"]}
        self.only = {o["WRITE_ONLY"], o["WRITE_ONLY_IMM"], o["SEND_ONLY"], o["SEND_ONLY_IMM"],
                     o["READ_RESP_ONLY"]}
        self.key_ops = {o["WRITE_FIRST"], o["WRITE_MIDDLE"], o["WRITE_LAST"], o["WRITE_LAST_IMM"],
                        o["WRITE_ONLY"], o["WRITE_ONLY_IMM"], o["READ_REQ"]}
        self.no_payload = {o["READ_REQ"], o["ACK"]}
        self.requests = {c for c in self.opcodes if (c >> 3) in (defs["OMR_OPC_WRITE"],
                                                                  defs["OMR_OPC_SEND"])}
        self.requests.add(o["READ_REQ"])
        self.synd_kinds = {defs["OMR_SYND_KIND_ACK"], defs["OMR_SYND_KIND_RNR"],
                           defs["OMR_SYND_KIND_NAK"]}
        self.nak_kind = defs["OMR_SYND_KIND_NAK"]
        self.nak_codes = {defs[k] for k in ("OMR_NAK_PSN_SEQ", "OMR_NAK_INV_REQ",
                                            "OMR_NAK_REM_ACCESS", "OMR_NAK_REM_OP")}


def parse_mac(text):
    return bytes(int(x, 16) for x in text.split(":"))


def decode_bth(b):
    """Fields of the 32-byte transport header (big-endian on the wire)."""
    return {
        "opcode": b[0],
        "psn": int.from_bytes(b[1:4], "big"),
        "flags": b[4],
        "ack_req": b[4] >> 7 & 1,
        "solicited": b[4] >> 6 & 1,
        "dqpn": int.from_bytes(b[5:8], "big"),
        "synd": b[8],
        "msn": int.from_bytes(b[9:12], "big"),
        "raddr": int.from_bytes(b[12:20], "big"),
        "key": int.from_bytes(b[20:24], "big"),
        "msg_len": int.from_bytes(b[24:28], "big"),
        "imm": int.from_bytes(b[28:32], "big"),
    }


def check_frame(data, wire, opts):
    """Check one frame; return (errors, fields). fields holds the decoded transport header,
    the payload length and the connection key when the headers could be decoded."""
    errors = []
    fields = {}
    n = len(data)
    if n > wire.max_frame:
        errors.append(f"frame of {n} bytes, longer than {wire.max_frame}")
    if n < 14:
        return [f"frame of {n} bytes, shorter than an Ethernet header"], fields
    # Each layer is decoded from its own bytes, so that a header error in one layer (for
    # example a fragment offset) does not stop scapy from decoding the next.
    eth = Ether(data[:14])
    if opts.src_mac is not None and data[6:12] != opts.src_mac:
        errors.append(f"source MAC {eth.src}, expected {opts.src_mac.hex(':')}")
    l2 = 14
    if eth.type == 0x8100:
        if n < 18:
            return errors + ["802.1Q tag cut short"], fields
        l2 = 18
        tag = Dot1Q(data[14:18])
        fields["vlan_tci"] = int.from_bytes(data[14:16], "big")
        if tag.type != 0x0800:
            return errors + [f"EtherType 0x{tag.type:04x} after the 802.1Q tag, not IPv4"], fields
    elif eth.type != 0x0800:
        return errors + [f"EtherType 0x{eth.type:04x}, not IPv4"], fields
    if n < l2 + 20:
        return errors + ["IPv4 header cut short"], fields
    raw_ip = data[l2:]
    ip = IP(raw_ip[:20])
    if ip.version != 4:
        errors.append(f"IPv4 version {ip.version}")
    if ip.ihl != 5:
        return errors + [f"IPv4 IHL {ip.ihl}, options not expected"], fields
    if ip.tos & 3:
        errors.append(f"IPv4 ECN {ip.tos & 3}, expected 0")
    fields["dscp"] = ip.tos >> 2
    if ip.id != 0:
        errors.append(f"IPv4 identification {ip.id}, expected 0")
    flags_frag = int.from_bytes(raw_ip[6:8], "big")
    if flags_frag != wire.flags_df:
        errors.append(f"IPv4 flags/fragment 0x{flags_frag:04x}, expected DF only "
                      f"(0x{wire.flags_df:04x})")
    if ip.ttl != wire.ttl:
        errors.append(f"IPv4 TTL {ip.ttl}, expected {wire.ttl}")
    if ip.proto != 17:
        return errors + [f"IPv4 protocol {ip.proto}, not UDP"], fields
    hdr = bytearray(raw_ip[:20])
    hdr[10:12] = b"\x00\x00"
    ip_csum = checksum(bytes(hdr))
    if ip.chksum != ip_csum:
        errors.append(f"IPv4 header checksum 0x{ip.chksum:04x}, computed 0x{ip_csum:04x}")
    if ip.len != n - l2:
        errors.append(f"IPv4 total length {ip.len}, frame carries {n - l2} bytes after the "
                      "Ethernet header")
    if opts.src_ip is not None and ip.src != opts.src_ip:
        errors.append(f"source IP {ip.src}, expected {opts.src_ip}")
    fields["dip"] = ip.dst
    ip_end = min(n, l2 + ip.len)
    if ip_end - l2 < 28:
        return errors + ["UDP header cut short"], fields
    raw_udp = data[l2 + 20:ip_end]
    udp = UDP(raw_udp[:8])
    fields["sport"] = udp.sport
    if udp.dport != opts.udp_port:
        errors.append(f"UDP destination port 0x{udp.dport:04x}, expected 0x{opts.udp_port:04x}")
    if udp.len != len(raw_udp):
        errors.append(f"UDP length {udp.len}, IPv4 payload is {len(raw_udp)} bytes")
    zeroed = bytearray(raw_udp)
    zeroed[6:8] = b"\x00\x00"
    udp_csum = in4_chksum(17, ip, bytes(zeroed))
    if udp_csum == 0:
        udp_csum = 0xFFFF
    if udp.chksum == 0:
        errors.append("UDP checksum 0 (not computed)")
    elif udp.chksum != udp_csum:
        errors.append(f"UDP checksum 0x{udp.chksum:04x}, computed 0x{udp_csum:04x}")
    body = raw_udp[8:]
    if len(body) < wire.bth_bytes + wire.crc_bytes:
        return errors + [f"UDP payload of {len(body)} bytes, shorter than transport header "
                         "and trailer"], fields
    bth = body[:wire.bth_bytes]
    payload = body[wire.bth_bytes:len(body) - wire.crc_bytes]
    trailer = body[len(body) - wire.crc_bytes:]
    crc = zlib.crc32(bth + payload) & 0xFFFFFFFF
    got = int.from_bytes(trailer, "little")
    if got != crc:
        errors.append(f"CRC-32 trailer 0x{got:08x} (least significant byte first), computed "
                      f"0x{crc:08x}")
    t = decode_bth(bth)
    fields.update(t)
    fields["payload_len"] = len(payload)
    fields["conn"] = (ip.dst, t["dqpn"])
    errors += check_bth(t, len(payload), wire, opts)
    return errors, fields


def check_bth(t, plen, wire, opts):
    errors = []
    op = t["opcode"]
    name = wire.opcodes.get(op)
    if name is None:
        return [f"unknown opcode 0x{op:02x}"]
    if t["flags"] & 0x3F:
        errors.append(f"{name}: reserved flag bits 0x{t['flags'] & 0x3F:02x} set")
    if op == wire.op["ACK"]:
        kind = t["synd"] >> 5
        if kind not in wire.synd_kinds:
            errors.append(f"ACK syndrome kind {kind:03b} not defined")
        elif kind == wire.nak_kind and (t["synd"] & 0x1F) not in wire.nak_codes:
            errors.append(f"NAK code {t['synd'] & 0x1F} not defined")
    elif t["synd"] != 0:
        errors.append(f"{name}: syndrome 0x{t['synd']:02x}, expected 0")
    if op not in wire.key_ops and t["key"] != 0:
        errors.append(f"{name}: key 0x{t['key']:08x}, expected 0")
    if opts.num_qp is not None and t["dqpn"] >= opts.num_qp:
        errors.append(f"{name}: destination QPN {t['dqpn']} out of range ({opts.num_qp} QPs)")
    mtu = opts.mtu
    if op in wire.no_payload:
        if plen != 0:
            errors.append(f"{name} with {plen} payload bytes")
    elif op in wire.first_middle:
        if mtu is not None:
            if plen != mtu:
                errors.append(f"{name} with {plen} payload bytes, MTU {mtu}")
        elif plen not in (256, 512, 1024, 2048, 4096):
            errors.append(f"{name} with {plen} payload bytes, not an MTU")
        if plen > t["msg_len"]:
            errors.append(f"{name}: payload {plen} larger than message length {t['msg_len']}")
    else:
        limit = mtu if mtu is not None else wire.max_payload
        if plen > limit:
            errors.append(f"{name} with {plen} payload bytes, over {limit}")
        if op in wire.only and plen != t["msg_len"]:
            errors.append(f"{name}: payload {plen} but message length {t['msg_len']}")
    return errors


# MTUs a connection may use (Transport document, "RDMA Read": a Read request takes the PSNs of
# its response packets)
MTUS = (256, 512, 1024, 2048, 4096)


def read_span(msg_len, mtu):
    """PSNs taken by a Read request of msg_len bytes at this MTU: max(1, ceil(len / MTU))."""
    return max(1, (msg_len + mtu - 1) // mtu)


class SequenceChecker:
    """Per connection (destination IP, destination QPN): request PSNs advance by one (by the
    Read's response count after a Read request: at the --mtu MTU, else at the connection's MTU
    once a first or middle packet has shown it, else at any MTU of 256 to 4096 bytes), message
    sequence numbers by one per message, and within a message the opcodes run first, middle...,
    last with constant message length and, for Writes, remote addresses that advance by each
    packet's payload."""

    def __init__(self, wire, mtu=None):
        self.wire = wire
        self.mtu = mtu
        self.state = {}

    def check(self, f):
        w = self.wire
        op = f["opcode"]
        if op not in w.requests:
            return []
        errors = []
        st = self.state.setdefault(f["conn"], {"psn": None, "msn": None, "msg": None,
                                               "adv": {1}, "mtu": self.mtu})
        if st["psn"] is not None:
            ok = {(st["psn"] + a) & 0xFFFFFF for a in st["adv"]}
            if f["psn"] not in ok:
                errors.append(f"PSN {f['psn']} after {st['psn']} on QPN {f['dqpn']}")
        st["psn"] = f["psn"]
        if st["mtu"] is None and (op in w.first or op in w.middle):
            st["mtu"] = f["payload_len"]
        if op == w.op["READ_REQ"]:
            mtus = (st["mtu"],) if st["mtu"] is not None else MTUS
            st["adv"] = {read_span(f["msg_len"], m) for m in mtus}
        else:
            st["adv"] = {1}
        starts = op in w.first or op in w.only or op == w.op["READ_REQ"]
        if starts:
            if st["msg"] is not None:
                errors.append(f"new message on QPN {f['dqpn']} before the last packet of the "
                              "previous one")
            if st["msn"] is not None and f["msn"] != (st["msn"] + 1) & 0xFFFFFF:
                errors.append(f"MSN {f['msn']} after {st['msn']} on QPN {f['dqpn']}")
            st["msn"] = f["msn"]
            st["msg"] = None
            if op in w.first:
                st["msg"] = {"len": f["msg_len"], "raddr": f["raddr"] + f["payload_len"],
                             "done": f["payload_len"], "cls": op >> 3}
        else:
            m = st["msg"]
            if m is None:
                errors.append(f"{w.opcodes[op]} on QPN {f['dqpn']} outside a message")
                return errors
            if f["msn"] != st["msn"]:
                errors.append(f"MSN {f['msn']} inside message {st['msn']}")
            if f["msg_len"] != m["len"]:
                errors.append(f"message length {f['msg_len']} changed from {m['len']}")
            if (op >> 3) != m["cls"]:
                errors.append(f"{w.opcodes[op]} inside a message of another kind")
            expect_addr = m["raddr"] if (op >> 3) == w.defs["OMR_OPC_WRITE"] else m["done"]
            if f["raddr"] != expect_addr:
                errors.append(f"remote address 0x{f['raddr']:x}, expected 0x{expect_addr:x}")
            m["raddr"] += f["payload_len"]
            m["done"] += f["payload_len"]
            if op in w.last:
                if m["done"] != m["len"]:
                    errors.append(f"message of length {m['len']} ends after {m['done']} bytes")
                st["msg"] = None
        return errors


def main(argv=None):
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("pcap", help="pcap file (classic format, Ethernet link type)")
    ap.add_argument("--udp-port", type=lambda s: int(s, 0), default=None,
                    help="UDP destination port (default: the UDP_PORT reset value)")
    ap.add_argument("--src-mac", type=parse_mac, default=None, help="expected source MAC")
    ap.add_argument("--src-ip", default=None, help="expected source IPv4 address")
    ap.add_argument("--mtu", type=int, default=None,
                    help="MTU in bytes: first and middle packets must carry exactly this")
    ap.add_argument("--num-qp", type=int, default=None,
                    help="destination QPNs must be below this")
    ap.add_argument("--sequence", action="store_true",
                    help="check PSN, MSN and message progression per connection")
    ap.add_argument("--expect-frames", type=int, default=None, help="exact number of frames")
    ap.add_argument("--allow-empty", action="store_true", help="a file without frames passes")
    ap.add_argument("--defs", default=DEFS_PATH, help="path of omr_defs.vh")
    ap.add_argument("-v", "--verbose", action="store_true", help="print every frame's fields")
    opts = ap.parse_args(argv)
    try:
        wire = Wire(load_defs(opts.defs))
    except (OSError, KeyError) as e:
        print(f"check_frames: cannot read the definitions in {opts.defs}: {e}")
        return 2
    if opts.udp_port is None:
        opts.udp_port = wire.udp_port
    seq = SequenceChecker(wire, opts.mtu) if opts.sequence else None
    checked = 0
    bad = 0
    try:
        reader = RawPcapReader(opts.pcap)
    except Exception as e:  # OSError, or scapy.error.Scapy_Exception for a bad magic
        print(f"check_frames: cannot read {opts.pcap}: {e}")
        return 2
    with reader:
        if reader.linktype != 1:
            print(f"check_frames: {opts.pcap}: link type {reader.linktype}, not Ethernet")
            return 2
        for data, meta in reader:
            checked += 1
            if meta.caplen != meta.wirelen:
                errors = [f"captured {meta.caplen} of {meta.wirelen} bytes"]
                fields = {}
            else:
                errors, fields = check_frame(bytes(data), wire, opts)
            if seq is not None and not errors and "opcode" in fields:
                errors += seq.check(fields)
            if opts.verbose and "opcode" in fields:
                print(f"frame {checked}: {len(data)} bytes "
                      f"{wire.opcodes.get(fields['opcode'], 'opcode?')} psn={fields['psn']} "
                      f"dqpn={fields['dqpn']} msn={fields['msn']} raddr=0x{fields['raddr']:x} "
                      f"len={fields['msg_len']} payload={fields['payload_len']}")
            if errors:
                bad += 1
                print(f"frame {checked}: " + "; ".join(errors))
    status = 0
    if bad:
        status = 1
    if checked == 0 and not opts.allow_empty:
        print(f"check_frames: {opts.pcap} holds no frame")
        status = 1
    if opts.expect_frames is not None and checked != opts.expect_frames:
        print(f"check_frames: {checked} frames, expected {opts.expect_frames}")
        status = 1
    print(f"frames: {checked} checked, {bad} bad")
    return status


if __name__ == "__main__":
    sys.exit(main())
