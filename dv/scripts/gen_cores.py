#!/usr/bin/env python3
"""Generate the FuseSoC core files of the shipped configurations from rtl/omr.f.

One CAPI2 core per configuration, beside the file list: rtl/omr_enclosure-100g.core (CONFIG 0)
and rtl/omr_boot-25g.core (CONFIG 1). Each lists the RTL sources of rtl/omr.f in its order, the
include files of its +incdir+ folders, the top module omr_top and its CONFIG parameter; targets
default (the sources) and lint (Verilator -Wall; the waivers of lint/verilator.vlt are applied by
make lint, not by the core). Synthesis for ASAP7 runs through make synth, not through the core.
Run from the repository root:

    python3 dv/scripts/gen_cores.py           write both cores
    python3 dv/scripts/gen_cores.py --check   fail if a committed core differs from a fresh one
"""
import argparse
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
FILELIST = ROOT / "rtl/omr.f"
CONFIGS = [("enclosure-100g", 0), ("boot-25g", 1)]
NOTE = "Generated from rtl/omr.f by `python3 dv/scripts/gen_cores.py`; do not edit."


def read_filelist():
    """Sources and include folders of rtl/omr.f, relative to rtl/ (the cores' folder)."""
    sources, incdirs = [], []
    for num, line in enumerate(FILELIST.read_text().splitlines(), 1):
        line = line.split("//", 1)[0].strip()
        if not line:
            continue
        if line.startswith("+incdir+"):
            incdirs.append(pathlib.Path(line[len("+incdir+"):]))
        elif line.endswith(".v"):
            sources.append(pathlib.Path(line))
        else:
            sys.exit(f"gen_cores: {FILELIST.name}:{num}: cannot parse '{line}'")
    for path in sources + incdirs:
        if not (ROOT / path).exists():
            sys.exit(f"gen_cores: {path} named in {FILELIST.name} does not exist")
    headers = sorted(h for d in incdirs for h in (ROOT / d).glob("*.vh"))
    rel = lambda p: (ROOT / p).relative_to(ROOT / "rtl").as_posix()
    return [rel(s) for s in sources], [rel(h) for h in headers]


def make_core(name, config, sources, headers):
    core = name.replace("-", "_")
    lines = [
        "CAPI=2:",
        f"# {NOTE}",
        f"name: omaha-rnic:omr:omr_{core}:1.0",
        f"description: \"Omaha-RNIC RDMA NIC datapath, configuration {name} (CONFIG {config})\"",
        "",
        "filesets:",
        "  rtl:",
        "    file_type: verilogSource",
        "    files:",
    ]
    lines += [f"      - {h}: {{is_include_file: true}}" for h in headers]
    lines += [f"      - {s}" for s in sources]
    lines += [
        "",
        "parameters:",
        "  CONFIG:",
        "    datatype: int",
        f"    default: {config}",
        f"    description: \"Configuration ({config}: {name})\"",
        "    paramtype: vlogparam",
        "",
        "targets:",
        "  default: &default",
        "    filesets: [rtl]",
        "    toplevel: omr_top",
        "    parameters: [CONFIG]",
        "  lint:",
        "    <<: *default",
        "    default_tool: verilator",
        "    tools:",
        "      verilator:",
        "        mode: lint-only",
        "        verilator_options: [-Wall]",
    ]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true", help="compare instead of writing")
    args = parser.parse_args()
    sources, headers = read_filelist()
    stale = []
    for name, config in CONFIGS:
        path = ROOT / "rtl" / f"omr_{name}.core"
        text = make_core(name, config, sources, headers)
        if args.check:
            if not path.exists() or path.read_text() != text:
                stale.append(path.relative_to(ROOT).as_posix())
        else:
            path.write_text(text)
    if stale:
        print("gen_cores: out of date: " + ", ".join(stale) +
              " (run python3 dv/scripts/gen_cores.py)")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
