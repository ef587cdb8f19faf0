#!/usr/bin/env python3
"""Build and run the self-checking tests listed in dv/tests/**/tests.list with Verilator.

Each tests.list line: <run_name> <top_module> [-G<param>=<value> ...] [+<plusarg> ...]
The directory's files.f lists the sources. Each distinct (directory, top, -G set) is built once.
Every top-level run (dv/tests/top) carries its cycle limit, +max_cycles=N; the testbench's
cycle and progress watchdogs end a hung run. The wall-clock guard (--timeout) is a last resort
only: a run it ends fails, is reported as ended by the guard, and never matches a signature.

A run passes only if the binary exits 0, printed "TEST PASSED", and printed no "TEST FAILED",
"%Error" or "%Fatal". Anything else (a build error, a crash, a missing line) is a failure. A
failed run's first error line is the first line containing ERROR (not EXPECTED-ERROR), TEST
FAILED, %Error or %Fatal, or the runner's own note when the simulation printed none. Each run
has its own working directory (<build>/.../runs/<run>/).
Top-level runs must also leave the TX dumps of both instances, <prefix>_A.pcap and
<prefix>_B.pcap, each beside a file <pcap>.args with the check_frames.py options the test
chose: the runner checks every dump again, and a missing dump, a missing options file or a bad
frame fails the run whatever the simulation printed.

Known failures (dv/tests/known_failures.txt), one line per run:
    <run name> | <signature> | <reason>
The signature is a substring of the run's first error line, or WATCHDOG for a run ended by a
cycle or progress watchdog (its first error line names the watchdog), or MISSED <measure name>
for a run whose only failure is that missed target. A listed run that fails with its signature
is KNOWN; a listed run that fails otherwise, a listed run that passes (until it leaves the
list) and a listed name that matches no run in the lists are failures.

Each result is printed as it finishes, with a running count; the summary gives the wall time,
the wall and CPU (user+sys) seconds summed over builds and over runs, and ends with the line
"N passed, M failed" (KNOWN runs are counted apart); the exit code is non-zero if M > 0.
"""
import argparse
import concurrent.futures
import hashlib
import heapq
import os
import pathlib
import re
import resource
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
FRAME_CHECK_DIRS = ("top",)  # test directories (under dv/tests) whose runs dump TX frames
CYCLE_LIMIT_DIRS = ("top",)  # test directories whose runs must carry +max_cycles=N
MEASURE_DIRS = ("top",)  # test directories whose MEASURE lines are judged measurements
CHECK_FRAMES = ROOT / "dv/scripts/check_frames.py"
KNOWN_FILE = ROOT / "dv/tests/known_failures.txt"
# --main --exe --timing is --binary without --build: the runner calls make itself (see build())
VERILATOR_FLAGS = ["--main", "--exe", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
                   "-Wno-style",
                   "--x-assign", "unique", "--x-initial", "unique", "-O2",
                   "--output-split-cfuncs", "1000"]
OUTPUT_GROUPS = 16
# C++ compile of the model, per build kind, as make variables of Verilator's verilated.mk
# (OPT_FAST: the model's evaluation code; OPT_SLOW, left empty, unoptimised: its construction
# and initialisation code; OPT_GLOBAL: the Verilator runtime). Assertions, timing and the random
# initial state are the same in every build. CPU seconds (user+sys) measured on this suite:
# - Unit builds: Verilator writes a unit bench as about 80 small files, each of which loads the
#   precompiled header of every testbench class, so the compiler's start-up work, not its
#   optimisation, took most of a build. VM_PARALLEL_BUILDS=0 compiles the model as one file
#   (V<top>__ALL.cpp, all of it at OPT_FAST). Ten unit builds and their 62 runs: 1,031 s to
#   compile and 291 s to run with the defaults, 379 s and 236 s with these settings; at
#   OPT_FAST=-O0 the benches ran about five times slower.
# - Both build kinds: OPT_FAST=-O1 instead of Verilator's -Os compiles faster and runs faster.
#   tb_top at boot-25g: the OPT_FAST files took 528 s to compile at -Os, 421 s at -O1 (the
#   rest of the build, 166 s, is the same); three of its runs 169 s at -Os, 153 s at -O1. Those
#   and 20 more of its runs, and three at enclosure-100g, gave the same transcripts and TX
#   dumps at both levels.
# OPT_GLOBAL stays Verilator's (-Os), so both build kinds share one runtime (see build()).
UNIT_MAKE_VARS = ["VM_PARALLEL_BUILDS=0", "OPT_FAST=-O1"]
TOP_MAKE_VARS = ["OPT_FAST=-O1"]
# An error line, for the first-error signature: ERROR (not an omr_log EXPECTED-ERROR line),
# TEST FAILED, %Error or %Fatal
ERROR_RE = re.compile(r"(?<!EXPECTED-)ERROR|TEST FAILED|%Error|%Fatal")
FAIL_MARKS = ("TEST FAILED", "%Error", "%Fatal")  # any of these fails a run
MEASURE_RE = re.compile(r"^MEASURE (\S+) .* :\s+(met|MISSED) \((\d+) samples\)")

_print_lock = threading.Lock()


def say(text):
    with _print_lock:
        print(text, flush=True)


def parse_lists(selected):
    """All runs of every list (selected or not), each with its 'selected' flag."""
    runs = []
    for lst in sorted(ROOT.glob("dv/tests/**/tests.list")):
        tdir = lst.parent
        for num, line in enumerate(lst.read_text().splitlines(), 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) < 2:
                sys.exit(f"{lst}:{num}: needs <run_name> <top_module>")
            name, top, rest = words[0], words[1], words[2:]
            params = [w for w in rest if w.startswith("-G")]
            plusargs = [w for w in rest if w.startswith("+")]
            bad = [w for w in rest if w not in params and w not in plusargs]
            if bad:
                sys.exit(f"{lst}:{num}: cannot parse {bad}")
            group = tdir.relative_to(ROOT / "dv/tests").parts[0]
            if group in CYCLE_LIMIT_DIRS and not any(p.startswith("+max_cycles=")
                                                     for p in plusargs):
                sys.exit(f"{lst}:{num}: a {group} run needs its cycle limit, +max_cycles=N")
            full = f"{tdir.relative_to(ROOT / 'dv/tests')}/{name}"
            # two runs of one name would share their working directory and their dumps
            if any(r["name"] == full for r in runs):
                sys.exit(f"{lst}:{num}: run name {name} is listed twice")
            sel = not selected or any(s in full for s in selected)
            runs.append({"name": full, "dir": tdir, "top": top, "params": params,
                         "plusargs": plusargs, "selected": sel})
    return runs


def parse_known():
    """{run name: (signature, reason)} from the known-failures list; exits on a bad line."""
    known = {}
    if not KNOWN_FILE.exists():
        return known
    for num, line in enumerate(KNOWN_FILE.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        parts = [p.strip() for p in line.split("|")]
        if len(parts) != 3 or not all(parts):
            sys.exit(f"{KNOWN_FILE}:{num}: needs '<run name> | <signature> | <reason>'")
        if parts[0] in known:
            sys.exit(f"{KNOWN_FILE}:{num}: {parts[0]} listed twice")
        known[parts[0]] = (parts[1], parts[2])
    return known


def run_cpu(cmd, cwd, out, timeout=None):
    """Run cmd with its output to the open file out; return (exit code, CPU seconds, timed out).

    The CPU seconds are the user and system time of cmd and of every process it waited for
    (make's compiler jobs), from wait4. A command still running after timeout seconds is killed
    and reported as timed out. The child is reaped only after the guard can no longer signal it,
    so the guard never signals a process id that has been reused.
    """
    proc = subprocess.Popen(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT)
    lock = threading.Lock()
    state = {"exited": False, "killed": False}

    def guard():
        with lock:
            if not state["exited"]:
                state["killed"] = True
                os.kill(proc.pid, signal.SIGKILL)

    timer = threading.Timer(timeout, guard) if timeout else None
    if timer:
        timer.start()
    try:
        os.waitid(os.P_PID, proc.pid, os.WEXITED | os.WNOWAIT)
        with lock:
            state["exited"] = True
        _, status, usage = os.wait4(proc.pid, 0)
    finally:
        if timer:
            timer.cancel()
    proc.returncode = os.waitstatus_to_exitcode(status)
    return proc.returncode, usage.ru_utime + usage.ru_stime, state["killed"]


def build(key, run, build_root, jobs, extra, make_vars):
    """Verilate one (directory, top, -G set), then compile it with make and make_vars.

    The Verilator runtime (verilated*.o) is the same C++ for every build with the same extra
    flags, and compiling it takes most of a small unit build. The first build of a flag set that
    compiles it leaves a copy in <build>/runtime_<digest>/; each later build of that flag set
    starts from that copy (made newer than its makefiles, so make keeps it) and compiles only
    its model. A build that finds no copy yet compiles the runtime itself.
    """
    tdir, top, params = run["dir"], run["top"], run["params"]
    # make does not rebuild objects when only its variables change: they name the folder
    digest = hashlib.sha1(" ".join([top] + params + extra + make_vars).encode()).hexdigest()[:10]
    mdir = build_root / tdir.relative_to(ROOT) / f"{top}_{digest}"
    log = mdir / "build.log"
    mdir.mkdir(parents=True, exist_ok=True)
    # the runtime is compiled at OPT_GLOBAL, the same for both build kinds unless make_vars set it
    rt_flags = extra + [v for v in make_vars if v.startswith("OPT_GLOBAL=")]
    runtime = build_root / ("runtime_" + hashlib.sha1(" ".join(rt_flags).encode()).hexdigest()[:10])
    cmd = (["verilator"] + VERILATOR_FLAGS + extra + ["-j", str(jobs), "--output-groups",
           str(OUTPUT_GROUPS), "-f",
           str((tdir / "files.f").relative_to(ROOT)), "--top-module", top, "-Mdir", str(mdir),
           "-o", "sim"] + params)
    make = ["make", "-C", str(mdir), "-f", f"V{top}.mk", "-j", str(jobs)] + make_vars
    t0 = time.monotonic()
    with open(log, "w") as out:
        out.write(f"runner: {shlex.join(cmd)}\n")
        out.flush()
        code, cpu, _ = run_cpu(cmd, ROOT, out)
        if code == 0:
            if runtime.is_dir():
                now = time.time()
                for obj in runtime.glob("verilated*.o"):
                    shutil.copy(obj, mdir / obj.name)
                    os.utime(mdir / obj.name, (now, now))
                out.write(f"runner: Verilator runtime objects taken from {runtime}\n")
            out.write(f"runner: {shlex.join(make)}\n")
            out.flush()
            code, make_cpu, _ = run_cpu(make, ROOT, out)
            cpu += make_cpu
        out.write(f"runner: build exit {code}, {time.monotonic() - t0:.0f} s, {cpu:.0f} s CPU\n")
    ok = code == 0
    if ok and not runtime.is_dir():
        tmp = build_root / f"{runtime.name}.tmp_{digest}"
        shutil.rmtree(tmp, ignore_errors=True)
        tmp.mkdir(parents=True)
        for obj in mdir.glob("verilated*.o"):
            shutil.copy(obj, tmp / obj.name)
        try:
            tmp.rename(runtime)  # atomic: a concurrent build's copy may have won
        except OSError:
            shutil.rmtree(tmp, ignore_errors=True)
    return key, ok, mdir, log, time.monotonic() - t0, cpu


def check_dumps(rundir):
    """Check the TX dumps a top-level run left; return (ok, lines for the log)."""
    notes = []
    ok = True
    for inst in ("A", "B"):
        found = sorted(rundir.glob(f"*_{inst}.pcap"))
        if len(found) != 1:
            notes.append(f"ERROR frame check: {len(found)} TX dumps *_{inst}.pcap in {rundir}, "
                         "expected one")
            ok = False
            continue
        pcap = found[0]
        args_file = pcap.with_name(pcap.name + ".args")
        if not args_file.exists():
            notes.append(f"ERROR frame check: {args_file} missing")
            ok = False
            continue
        cmd = [sys.executable, str(CHECK_FRAMES), str(pcap)]
        cmd += shlex.split(args_file.read_text())
        res = subprocess.run(cmd, cwd=rundir, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                             text=True, errors="replace")
        tail = res.stdout.strip().splitlines()[-1:] or ["(no output)"]
        if res.returncode != 0:
            notes.append(f"ERROR frame check {pcap.name}: exit {res.returncode}: {tail[0]}")
            notes.extend("  " + l for l in res.stdout.splitlines()[:20])
            ok = False
        else:
            notes.append(f"frame check {pcap.name}: exit 0: {tail[0]}")
    return ok, notes


def run_one(run, mdir, timeout):
    """Run one simulation; return a result dict (ok, first error line, measures, ...)."""
    seed = "1"
    for p in run["plusargs"]:
        if p.startswith("+seed="):
            seed = p.split("=", 1)[1]
    rundir = mdir / "runs" / run["name"].replace("/", "_")
    shutil.rmtree(rundir, ignore_errors=True)
    rundir.mkdir(parents=True)
    log = mdir / (run["name"].replace("/", "_") + ".log")
    cmd = [str(mdir / "sim"), "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
           f"+repo_root={ROOT}"]
    cmd += run["plusargs"]
    t0 = time.monotonic()
    with open(log, "w") as out:
        code, cpu, wall = run_cpu(cmd, rundir, out, timeout)
    secs = time.monotonic() - t0
    text = log.read_text(errors="replace")
    if wall:
        code = -1
    lines = text.splitlines()
    errors = [l for l in lines if ERROR_RE.search(l)]
    failed_line = any(m in text for m in FAIL_MARKS)
    notes = []
    if wall:
        notes.append(f"ERROR runner: WALL-CLOCK GUARD ended the run after {timeout} s (last "
                     "resort: no cycle or progress watchdog ended it)")
    elif not failed_line and code != 0:
        notes.append(f"ERROR runner: exit code {code} without an error line")
    elif not failed_line and "TEST PASSED" not in text:
        notes.append("ERROR runner: no TEST PASSED line")
    ok = code == 0 and "TEST PASSED" in text and not failed_line and not wall
    group = run["dir"].relative_to(ROOT / "dv/tests").parts[0]
    if group in FRAME_CHECK_DIRS:
        frames_ok, fnotes = check_dumps(rundir)
        notes += fnotes
        ok = ok and frames_ok
    errors += [n for n in notes if n.startswith("ERROR")]
    if wall:
        errors.insert(0, notes[0])  # the guard's note, whatever the run printed before it
    with open(log, "a") as out:
        out.write(("\n" if text and not text.endswith("\n") else "") +
                  "".join(n + "\n" for n in notes))
    measures = []
    for l in lines:
        m = MEASURE_RE.match(l)
        if m:
            measures.append((m.group(1), m.group(2) == "MISSED", l))
        elif l.startswith("MEASURE ") and group in MEASURE_DIRS:
            # a top-level MEASURE line the runner cannot read fails, never passes silently
            # (unit tests print free-form MEASURE lines for information)
            ok = False
            errors.append(f"ERROR runner: unreadable measurement line: {l}")
    return {"ok": ok, "log": log, "first_error": errors[0] if errors else "", "wall": wall,
            "measures": measures, "secs": secs, "cpu": cpu, "rundir": rundir}


def judge(name, res, known):
    """Verdict of one run: (word, counts as failure, explanation)."""
    missed = sorted(m[0] for m in res["measures"] if m[1])
    if name not in known:
        if res["ok"]:
            return "PASS", False, ""
        return "FAIL", True, res["first_error"]
    sig, reason = known[name]
    if res["ok"]:
        return "FAIL", True, (f"listed as a known failure ({sig}) but passed: remove it from "
                              f"{KNOWN_FILE.relative_to(ROOT)}")
    if res["wall"]:
        return "FAIL", True, res["first_error"]
    first = res["first_error"]
    if sig.startswith("MISSED "):
        want = sig.split(None, 1)[1].strip()
        matched = missed == [want] and first.find(f"MISSED {want}") >= 0
    elif sig == "WATCHDOG":
        matched = "watchdog" in first.lower() and not missed
    else:
        matched = sig in first and not missed
    if matched:
        return "KNOWN", False, f"{sig}: {reason}"
    return "FAIL", True, (f"listed with signature '{sig}', failed otherwise: {first}" +
                          (f" (missed: {', '.join(missed)})" if missed else ""))


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("select", nargs="*", help="substrings of run names to run (default: all)")
    ap.add_argument("--build", default=str(ROOT / "build/tests"))
    cpus = len(os.sched_getaffinity(0))
    ap.add_argument("--parallel", type=int, default=max(1, cpus // 2),
                    help="builds at a time (default: half the CPUs this process may use)")
    ap.add_argument("--runs", type=int, default=0,
                    help="runs at a time (default: --parallel while builds remain, then every "
                         "CPU this process may use, at least --parallel)")
    ap.add_argument("--top-jobs", type=int, default=4,
                    help="verilator -j of each top-level build (unit builds use 1)")
    ap.add_argument("--timeout", type=int, default=1800,
                    help="wall-clock guard per run, s (last resort behind the watchdogs)")
    ap.add_argument("--extra", default="", help="extra verilator flags, e.g. --coverage")
    ap.add_argument("--plusarg", action="append", default=[],
                    help="extra plusarg for every selected run, e.g. +waves")
    ap.add_argument("--transcript", action="store_true",
                    help="print each run's transcript lines (SIM ...) and its files (make sim)")
    args = ap.parse_args()
    t_start = time.monotonic()
    all_runs = parse_lists(args.select)
    known = parse_known()
    names = {r["name"] for r in all_runs}
    stale = sorted(n for n in known if n not in names)
    runs = [r for r in all_runs if r["selected"]]
    for r in runs:
        r["plusargs"] = r["plusargs"] + args.plusarg
    if not runs:
        print("0 passed, 1 failed (no test selected)")
        return 1
    extra = args.extra.split()
    build_root = pathlib.Path(args.build).resolve()
    keys = {}
    for r in runs:
        keys.setdefault((str(r["dir"]), r["top"], tuple(r["params"])), r)
    total = len(runs)
    run_slots = args.runs or max(args.parallel, cpus)
    say(f"{total} runs in {len(keys)} builds, {args.parallel} builds and up to {run_slots} runs "
        "at a time")
    state = {"done": 0, "passed": 0, "failed": 0, "known": 0, "build_s": 0.0, "run_s": 0.0,
             "build_cpu": 0.0, "run_cpu": 0.0}
    verdicts = {}

    def finish(name, res):
        word, bad, why = judge(name, res, known)
        with _print_lock:
            state["done"] += 1
            state["passed"] += word == "PASS"
            state["failed"] += bad
            state["known"] += word == "KNOWN"
            state["run_s"] += res.get("secs", 0.0)
            state["run_cpu"] += res.get("cpu", 0.0)
            verdicts[name] = (word, why, res)
            line = f"[{state['done']:>3}/{total}] {word:5} {name}"
            if "secs" in res:
                line += f" ({res['secs']:.0f} s)"
            if word != "PASS":
                line += f"  {why}  ({res['log']})"
            print(line, flush=True)
            for m in res.get("measures", []):
                print(f"          {m[2]}", flush=True)
            if args.transcript and res.get("log") and pathlib.Path(res["log"]).exists():
                for l in pathlib.Path(res["log"]).read_text(errors="replace").splitlines():
                    if l.startswith("SIM "):
                        print(l, flush=True)
                rundir = res.get("rundir")
                if rundir:
                    for f in sorted(rundir.glob("*.pcap")) + sorted(rundir.glob("*.fst")):
                        print(f"file: {f}", flush=True)
                print(f"log: {res['log']}", flush=True)

    # Verilator concatenates its C++ into as many files as build jobs unless told otherwise:
    # keep OUTPUT_GROUPS files so no single compile grows huge. The large top-level builds go
    # first, with more jobs each. A built run waits in a queue ordered by its place in the test
    # lists (the top-level list first, its longest runs at its head), and each free run slot takes
    # the first one waiting, so a long run of a build that finishes late still starts early.
    order = sorted(keys.items(), key=lambda kv: "dv/tests/top" not in kv[0][0])
    place = {r["name"]: i for i, r in enumerate(all_runs)}
    # Run slots: --parallel while builds remain (the builds take the other CPUs), then run_slots.
    waiting = []
    waiting_lock = threading.Lock()
    slots = threading.Condition()
    slot_state = {"active": 0, "builds_left": len(order)}

    def run_next():
        with slots:
            while slot_state["active"] >= (args.parallel if slot_state["builds_left"] else
                                           run_slots):
                slots.wait()
            slot_state["active"] += 1
        try:
            with waiting_lock:
                _, r, mdir = heapq.heappop(waiting)
            try:
                return r["name"], run_one(r, mdir, args.timeout)
            except Exception as exc:  # a runner fault fails the run, never passes it
                return r["name"], {"ok": False, "log": "(none)", "wall": False, "measures": [],
                                   "first_error": f"ERROR runner: {exc!r}"}
        finally:
            with slots:
                slot_state["active"] -= 1
                slots.notify_all()

    with concurrent.futures.ThreadPoolExecutor(args.parallel) as bpool, \
            concurrent.futures.ThreadPoolExecutor(run_slots) as rpool:
        bfuts = [bpool.submit(build, k, r, build_root,
                              args.top_jobs if "dv/tests/top" in k[0] else 1, extra,
                              TOP_MAKE_VARS if "dv/tests/top" in k[0] else UNIT_MAKE_VARS)
                 for k, r in order]
        rfuts = []

        def done(fut):
            name, res = fut.result()
            finish(name, res)

        for f in concurrent.futures.as_completed(bfuts):
            key, ok, mdir, log, secs, cpu = f.result()
            state["build_s"] += secs
            state["build_cpu"] += cpu
            with slots:
                slot_state["builds_left"] -= 1
                slots.notify_all()
            desc = f"{pathlib.Path(key[0]).relative_to(ROOT)} {key[1]} {' '.join(key[2])}"
            if not ok:
                say(f"BUILD FAILED {desc} ({secs:.0f} s): see {log}")
            elif "dv/tests/top" in key[0]:
                say(f"built {desc} in {secs:.0f} s ({cpu:.0f} s CPU)")
            for r in runs:
                if (str(r["dir"]), r["top"], tuple(r["params"])) != key:
                    continue
                if ok:
                    with waiting_lock:
                        heapq.heappush(waiting, (place[r["name"]], r, mdir))
                    rf = rpool.submit(run_next)
                    rf.add_done_callback(done)
                    rfuts.append(rf)
                else:
                    finish(r["name"], {"ok": False, "log": log, "wall": False, "measures": [],
                                       "first_error": f"ERROR runner: build failed ({log})"})
        concurrent.futures.wait(rfuts)
    for n in stale:
        state["failed"] += 1
        print(f"FAIL  {n}: listed in {KNOWN_FILE.relative_to(ROOT)} but no such run in the "
              "test lists", flush=True)
    print("Summary:")
    for name in sorted(verdicts):
        word, why, res = verdicts[name]
        if word != "PASS":
            print(f"  {word:5} {name}  {why}")
        for m in res.get("measures", []):
            print(f"        {m[2]}")
    print(f"time: {time.monotonic() - t_start:.0f} s wall; {state['build_s']:.0f} s in builds, "
          f"{state['run_s']:.0f} s in runs (summed; {args.parallel} builds and up to "
          f"{run_slots} runs at a time)")
    # CPU seconds (user+sys) do not grow with the machine's load as wall seconds do: their sum
    # over the available cores bounds the suite's wall time from below
    all_cpu = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"cpu: {state['build_cpu']:.0f} s in builds, {state['run_cpu']:.0f} s in runs, "
          f"{all_cpu.ru_utime + all_cpu.ru_stime:.0f} s in all (user+sys, with the frame "
          "checks)")
    if state["known"]:
        print(f"{state['known']} known failures, listed in the README's known issues")
    print(f"{state['passed']} passed, {state['failed']} failed", flush=True)
    return 1 if state["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
