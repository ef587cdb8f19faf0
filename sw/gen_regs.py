#!/usr/bin/env python3
"""Generate sw/omr_regs.h, sw/omr_regs.xml and doc/registers.rst from rtl/regs/omr_regs.rdl.

The C header comes from the PeakRDL C-header exporter, the IP-XACT (IEEE 1685-2014) memory map
from the PeakRDL IP-XACT exporter; the reStructuredText reference is printed from the
systemrdl-compiler register model. Run from the repository root:

    python3 sw/gen_regs.py           write the three files
    python3 sw/gen_regs.py --check   fail if any committed file differs from a fresh output
"""
import argparse
import os
import sys
import tempfile

from peakrdl_cheader.exporter import CHeaderExporter
from peakrdl_ipxact import IPXACTExporter
from systemrdl import RDLCompiler
from systemrdl.node import FieldNode, RegNode, RegfileNode
from systemrdl.rdltypes import OnWriteType

RDL = "rtl/regs/omr_regs.rdl"
HEADER = "sw/omr_regs.h"
IPXACT = "sw/omr_regs.xml"
DOC = "doc/registers.rst"
NUM_QP = 16384
NOTE = ("Generated from " + RDL + " by `python3 sw/gen_regs.py`; do not edit. "
        "Doorbell array sized for enclosure-100g (NUM_QP = 16384).")


def compile_rdl():
    rdlc = RDLCompiler()
    rdlc.compile_file(RDL)
    return rdlc.elaborate(top_def_name="omr_regs", parameters={"NUM_QP": NUM_QP}).top


def make_header(top):
    with tempfile.TemporaryDirectory() as tmp:
        path = os.path.join(tmp, "omr_regs.h")
        CHeaderExporter().export(top, path)
        with open(path) as f:
            body = f.read()
    return "// " + NOTE + "\n" + body


def make_ipxact(top):
    with tempfile.TemporaryDirectory() as tmp:
        path = os.path.join(tmp, "omr_regs.xml")
        IPXACTExporter(vendor="omaha-rnic", library="omr", version="1.0").export(
            top, path, component_name="omr_regs")
        with open(path) as f:
            body = f.read()
    decl, sep, rest = body.partition("?>")
    if not sep:
        sys.exit("gen_regs: IP-XACT output has no XML declaration")
    return decl + sep + "\n<!-- " + NOTE + " -->" + rest


def one_line(text):
    return " ".join((text or "").split())


def access(field):
    sw = field.get_property("sw").name
    if field.get_property("onwrite") == OnWriteType.woclr:
        return "RW1C"
    if field.get_property("singlepulse"):
        return "WO, pulse"
    return {"r": "RO", "w": "WO", "rw": "RW"}.get(sw, sw.upper())


def reset_text(field):
    value = field.get_property("reset")
    if value is None:
        return "hardware"
    return "0x%X" % value


def offset_text(base, node):
    text = "0x%08X" % (base + node.raw_address_offset)
    if node.is_array:
        text += " + 0x%X * n" % node.array_stride
    return text


def array_name(node):
    if node.is_array:
        return "%s[%d]" % (node.inst_name, node.array_dimensions[0])
    return node.inst_name


def walk(node, base, prefix, rows):
    """Collect (offset, name, register node) for every register, arrays not unrolled."""
    for child in node.children(unroll=False):
        if isinstance(child, RegNode):
            rows.append((offset_text(base, child), prefix + array_name(child), child))
        elif isinstance(child, RegfileNode):
            start = base + child.raw_address_offset
            stride = child.array_stride if child.is_array else 0
            for reg in child.children(unroll=False):
                off = "0x%08X" % (start + reg.raw_address_offset)
                if stride:
                    off += " + 0x%X * n" % stride
                rows.append((off, prefix + array_name(child) + "." + reg.inst_name, reg))


def list_table(lines, header, rows, widths):
    lines.append(".. list-table::")
    lines.append("   :header-rows: 1")
    lines.append("   :widths: " + " ".join(str(w) for w in widths))
    lines.append("")
    for row in [header] + rows:
        lines.append("   * - " + row[0])
        for cell in row[1:]:
            lines.append("     - " + (cell if cell else " "))
    lines.append("")


def make_doc(top):
    rows = []
    walk(top, 0, "", rows)
    lines = [".. " + NOTE, "", "Registers", "=========", ""]
    for paragraph in top.get_property("desc").split("\n\n"):
        lines += [one_line(paragraph), ""]
    lines += ["Map", "---", ""]
    summary = []
    for off, name, reg in rows:
        summary.append(["``%s``" % off, "``%s``" % name, one_line(reg.get_property("name"))])
    list_table(lines, ["Offset", "Register", "Function"], summary, [22, 28, 50])
    lines += ["Fields", "------", ""]
    for off, name, reg in rows:
        title = "%s (%s)" % (name, off)
        lines += [title, "~" * len(title), ""]
        desc = reg.get_property("desc", default=None)
        if desc:
            lines += [one_line(desc), ""]
        fields = []
        for field in reg.children():
            if not isinstance(field, FieldNode):
                continue
            bits = "%d" % field.lsb if field.msb == field.lsb else "%d:%d" % (field.msb, field.lsb)
            fields.append([bits, "``%s``" % field.inst_name, access(field), reset_text(field),
                           one_line(field.get_property("desc"))])
        list_table(lines, ["Bits", "Field", "Access", "Reset", "Meaning"], fields,
                   [8, 16, 10, 10, 56])
    return "\n".join(lines).rstrip() + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true", help="compare instead of writing")
    args = parser.parse_args()
    top = compile_rdl()
    outputs = {HEADER: make_header(top), IPXACT: make_ipxact(top), DOC: make_doc(top)}
    stale = []
    for path, text in outputs.items():
        if args.check:
            old = open(path).read() if os.path.exists(path) else None
            if old != text:
                stale.append(path)
        else:
            with open(path, "w") as f:
                f.write(text)
    if stale:
        print("gen_regs: out of date: " + ", ".join(stale) + " (run python3 sw/gen_regs.py)")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
