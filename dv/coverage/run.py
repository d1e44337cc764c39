#!/usr/bin/env python3
"""Measure line and branch coverage of the RTL with Verilator over the unit and top-level tests."""

import argparse
import concurrent.futures
import fnmatch
import os
import pathlib
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent))
from run_tests import JobSlots  # noqa: E402

PASS_LINE = "TEST PASSED"
VERILATOR_MESSAGE = re.compile(r"^- (S i m u l a t i o n|Verilator:|\S+:\d+: Verilog \$finish)")
COVER_DIR = pathlib.Path("dv/coverage/cover")
POINT_FIELDS = re.compile("\x01([^\x02]+)\x02([^\x01']*)")
DISPATCH = re.compile(r'chosen\(name, "(\w+)"\)')
IMPLICIT_IN_COVER = re.compile(rf"^%Warning-IMPLICIT: {COVER_DIR}/.*$", re.M)
HUGE_SOURCE_LINES = 200_000
ONE_FILE_LINES = 300_000

# A unit's seeds run for seconds at most, so its model is compiled without optimization, which takes
# about a third of the compile time at -Os. A unit whose runs are long names its own level in its
# coverage_opt file.
UNIT_OPT_FAST = "-O0"

# Verilator's gate optimization took 850 of the 875 s of processor time that the host testbench
# took to verilate, and inlined three signals. Unit models are built without it, and the top level,
# whose runs are long, keeps it.
UNIT_OPTIONS = ["-fno-gate"]

BUILD_OPTIONS = [
    "--cc",
    "--exe",
    "--main",
    "--timing",
    "--assert",
    "--coverage-line",
    "--coverage-user",
    "--top-module",
    "tb",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wwarn-IMPLICIT",
    "-Wno-style",
]


class Bench:
    def __init__(self, name, filelist):
        self.name = name
        self.filelist = filelist
        self.covers = cover_files(filelist)
        self.opt_fast = None
        self.size = sum(os.path.getsize(path) for path in listed_files(filelist) if os.path.isfile(path))
        self.error = ""
        self.sources = set()
        self.seconds = 0.0
        self.cpu = 0.0
        self.options = []
        self.one_file = False


class Run:
    def __init__(self, bench, label, seed, plusargs, name=None):
        self.bench = bench
        self.name = name or bench.name
        self.label = label
        self.seed = seed
        self.plusargs = plusargs
        self.error = ""
        self.data = None
        self.log = None
        self.seconds = 0.0
        self.cpu = 0.0


def read_lines(path):
    lines = []
    for raw in path.read_text().splitlines():
        text = raw.split("#", 1)[0].strip()
        if text:
            lines.append(text)
    return lines


def listed_files(filelist):
    files = []
    words = filelist.read_text().split()
    for index, word in enumerate(words):
        if index > 0 and words[index - 1] == "-f":
            files += [word] + listed_files(pathlib.Path(word))
        elif word != "-f":
            files.append(word)
    return files


def cover_files(filelist):
    """Bind the cover points of every unit whose file list the testbench reads, and top.sv to stg_top."""
    listed = listed_files(filelist)
    covers = []
    for path in sorted(COVER_DIR.glob("*.sv")):
        if f"rtl/{path.stem}/{path.stem}.f" in listed or (path.stem == "top" and "rtl/stg_top.sv" in listed):
            covers.append(str(path))
    return covers


def read_exclusions(path):
    exclusions = []
    if not path.exists():
        return exclusions
    for line in read_lines(path):
        where, _, reason = line.partition(" ")
        if not reason.strip():
            sys.exit(f"{path}: {where} has no reason")
        pattern, _, lines = where.partition(":")
        if lines and not re.fullmatch(r"\d+(-\d+)?", lines):
            sys.exit(f"{path}: cannot read line range in {where}")
        exclusions.append((pattern, lines, reason.strip()))
    return exclusions


def write_exclusion_config(exclusions, path):
    text = ["`verilator_config"]

    # testbench lines are never reported, and counting them slows the top-level runs
    for folder in sorted(pathlib.Path("dv").iterdir()):
        if folder.is_dir() and folder != COVER_DIR.parent:
            text.append(f'coverage_off -file "*{folder}/*"')
    for pattern, lines, _ in exclusions:
        entry = f'coverage_off -file "*{pattern}"'
        if lines:
            entry += f" -lines {lines}"
        text.append(entry)
    path.write_text("\n".join(text) + "\n")


def whole_file_excluded(path, exclusions):
    return any(not lines and fnmatch.fnmatch(path, pattern) for pattern, lines, _ in exclusions)


def collect(args):
    benches = []
    runs = []
    for filelist in sorted(pathlib.Path("dv/unit").glob("*/sim.f")):
        if not reads_rtl_module(filelist):
            args.no_rtl.append(filelist.parent.name)
            continue
        bench = Bench(filelist.parent.name, filelist)
        opt_file = filelist.parent / "coverage_opt"
        bench.opt_fast = " ".join(read_lines(opt_file)) if opt_file.exists() else UNIT_OPT_FAST
        bench.options = UNIT_OPTIONS
        bench.one_file = True
        benches.append(bench)
        seeds_file = filelist.parent / "seeds"
        seeds = read_lines(seeds_file) if seeds_file.exists() else args.seeds
        for seed in seeds:
            runs.append(Run(bench, f"{bench.name} seed {seed}", seed, []))

    top_filelist = pathlib.Path("dv/top/sim.f")
    top_list = pathlib.Path("dv/top/tests.list")
    if top_filelist.exists() and top_list.exists():
        bench = Bench("top", top_filelist)
        benches.append(bench)

        # the runs of the coverage list only, each a line of tests.list, in the order of the list
        listed = [line.split() for line in read_lines(top_list)]
        selected = [line.split() for line in read_lines(pathlib.Path(args.top_runs))]
        for words in selected:
            line = " ".join(words)
            if words not in listed:
                sys.exit(f"{args.top_runs}: '{line}' is not a line of {top_list}")
            if selected.count(words) > 1 or len(words) < 2:
                sys.exit(f"{args.top_runs}: cannot read line '{line}'")
        args.top_counts = (len(selected), len(listed))

        # the tests that no listed run names are left out of the build
        dispatched = set()
        for source in sorted(pathlib.Path("dv/top").glob("*.sv*")):
            dispatched |= set(DISPATCH.findall(source.read_text()))
        for words in selected:
            if words[0] not in dispatched:
                sys.exit(f"{args.top_runs}: no test named {words[0]} in dv/top")
        needed = {words[0] for words in selected}
        bench.options = [f"+define+STG_TB_SKIP_{name}" for name in sorted(dispatched - needed)]
        for words in selected:
            name, seed, plusargs = words[0], words[1], words[2:]
            label = f"top {name} seed {seed}"
            if plusargs:
                label += " " + " ".join(plusargs)
            test = name
            for word in plusargs:
                if word.startswith("+script="):
                    test = "script_" + pathlib.Path(word.split("=", 1)[1]).stem
            runs.append(Run(bench, label, seed, [f"+test={name}"] + plusargs, test))
    elif top_filelist.exists() or top_list.exists():
        sys.exit("dv/top/sim.f and dv/top/tests.list must exist together")
    if args.bench:
        unknown = set(args.bench) - {bench.name for bench in benches}
        if unknown:
            sys.exit(f"no testbench named {', '.join(sorted(unknown))}")
        benches = [bench for bench in benches if bench.name in args.bench]
        runs = [item for item in runs if item.bench.name in args.bench]
    return benches, runs


def reads_rtl_module(filelist):
    """A testbench that reads no RTL module, only packages, measures nothing of the RTL."""
    for path in listed_files(filelist):
        if path.startswith("rtl/") and path.endswith(".sv") and os.path.isfile(path):
            if re.search(r"^\s*module\b", pathlib.Path(path).read_text(), re.M):
                return True
    return False


class Runtime:
    """Verilator's runtime library, compiled once and copied into every testbench's build."""

    def __init__(self, folder):
        self.folder = folder
        self.lock = threading.Lock()
        self.objects = None
        self.command = None
        self.cpu = 0.0

    def provide(self, bench, obj, make, step, handle):
        names = global_objects(obj)
        command = dry_run(make, names)
        with self.lock:
            if self.objects is None:
                before = bench.cpu
                status = step(make + names, handle)
                self.cpu = bench.cpu - before
                if status != 0:
                    return status
                self.folder.mkdir(parents=True, exist_ok=True)
                for name in names:
                    shutil.copyfile(obj / name, self.folder / name)
                self.objects = names
                self.command = command
                return 0

        # copied after the model's own makefile was written, so make takes them as up to date
        if names != self.objects or command != self.command:
            return step(make + names, handle)
        for name in names:
            shutil.copyfile(self.folder / name, obj / name)
        return 0


def global_objects(obj):
    names = []
    collecting = False
    for line in (obj / "Vtb_classes.mk").read_text().splitlines():
        if line.startswith("VM_GLOBAL_"):
            collecting = True
            continue
        word = line.strip().rstrip("\\").strip()
        if collecting and word and not line.startswith("VM_"):
            names.append(word + ".o")
        elif not line.startswith(" "):
            collecting = False
    return sorted(names)


def dry_run(make, names):
    """The compiler commands that make would run for these objects."""
    result = subprocess.run(make + ["--no-print-directory", "-n", "-B"] + names, capture_output=True, text=True)
    return result.stdout


def read_known_failing(path):
    known = {}
    if path.exists():
        for line in read_lines(path):
            name, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit(f"{path}: {name} has no reason")
            known[name] = reason.strip()
    return known


def timed_call(command, handle, timeout):
    """Exit status, None after the timeout, and the processor seconds of a command and its children."""
    process = subprocess.Popen(
        command, stdout=handle, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL, start_new_session=True,
    )
    deadline = time.monotonic() + timeout
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime
        if time.monotonic() > deadline:
            os.killpg(process.pid, signal.SIGKILL)
            _, _, usage = os.wait4(process.pid, 0)
            process.returncode = -signal.SIGKILL
            return None, usage.ru_utime + usage.ru_stime
        time.sleep(0.2)


def first_errors(log_text, count=6):
    lines = [line for line in log_text.splitlines() if line.startswith("%Error")]
    if not lines:
        lines = [line for line in log_text.splitlines() if "error" in line.lower()]
    return "\n".join(lines[:count]) or "no error message; see the log"


def build(bench, out, config, build_jobs, timeout, runtime):
    obj = out / "obj" / bench.name
    log = out / "logs" / f"{bench.name}.build.log"
    start = time.monotonic()

    def step(command, handle):
        handle.write("# " + shlex.join(command) + "\n")
        handle.flush()
        status, cpu = timed_call(command, handle, max(1.0, timeout - (time.monotonic() - start)))
        bench.cpu += cpu
        return status

    verilate = (
        ["verilator"]
        + BUILD_OPTIONS
        + ["-Mdir", str(obj), "-o", "Vtb"]
        + bench.options
        + ["-f", str(bench.filelist), str(config)]
        + bench.covers
    )
    make = ["make", "-C", str(obj), "-f", "coverage.mk"]
    if build_jobs:
        make += ["-j", str(build_jobs)]
    with open(log, "w") as handle:
        status = step(verilate, handle)
        # a cover bind that names a signal its target lacks would watch an implicit net of its own
        if status == 0 and IMPLICIT_IN_COVER.search(log.read_text(errors="replace")):
            handle.write("%Error: a cover bind connects a signal that its target does not have\n")
            status = 1

        # Each generated file of a unit model took about 0.9 s of processor time at -O0 however small
        # it was, most of it for the headers, so a unit model is compiled as one file unless it is
        # large enough to keep both jobs busy.
        source_lines = {}
        if status == 0:
            for source in sorted(obj.glob("*.cpp")):
                with open(source, errors="replace") as text:
                    source_lines[source] = sum(1 for _ in text)
        if status == 0 and bench.one_file:
            bench.one_file = sum(source_lines.values()) < ONE_FILE_LINES
        if bench.one_file:
            make += ["VM_PARALLEL_BUILDS=0"]

        # A file of several hundred thousand lines, as the top-level test sequence once became, was
        # not optimized by the compiler in 15 minutes. Such a file is compiled without optimization
        # and without the precompiled header, whose options differ, and it is named first so that it
        # starts at once and the other files are compiled beside it.
        goals = []
        rules = ["include Vtb.mk"]
        if bench.opt_fast is not None:
            rules.append(f"OPT_FAST = {bench.opt_fast}")
        if status == 0:
            for source, lines in source_lines.items() if not bench.one_file else []:
                if lines > HUGE_SOURCE_LINES:
                    target = source.with_suffix(".o").name
                    goals.append(target)
                    rules += [f"{target}: private OPT_FAST = -O0", f"{target}: private VK_PCH_I_FAST ="]

            # The slow objects and any file compiled without optimization carry their own copies of
            # the runtime's inline helpers (wide-word inserts among them), and the linker keeps the
            # first copy it meets. Linked through the archive, the unoptimized copies won, and the
            # top-level runs took half as long again, so the optimized objects are named first.
            late = " ".join(goals)
            rules += [
                ".PHONY: coverage_binary",
                "ifeq ($(VM_PARALLEL_BUILDS),1)",
                f"coverage_binary: $(VK_USER_OBJS) $(VK_GLOBAL_OBJS) $(filter-out {late},$(VK_OBJS_FAST)) "
                f"{late} $(VK_OBJS_SLOW)",
                "\t$(LINK) $(LDFLAGS) $^ $(LOADLIBES) $(LDLIBS) $(LIBS) $(SC_LIBS) -o Vtb",
                "else",
                "coverage_binary: Vtb",
                "endif",
            ]
            (obj / "coverage.mk").write_text("\n".join(rules) + "\n")

            # Every fast object waits for the precompiled header, and once it was made, make went on
            # with the other objects and left the large one to the end. The header is therefore made
            # in a call of its own.
            status = runtime.provide(bench, obj, make, step, handle)
            if status == 0 and goals:
                status = step(make + ["Vtb__pch.h.fast.gch"], handle)
            if status == 0:
                status = step(make + goals + ["coverage_binary"], handle)
    bench.seconds = time.monotonic() - start
    if status is None:
        bench.error = f"build timed out after {timeout} s"
    elif status != 0:
        bench.error = first_errors(log.read_text(errors="replace"))
    else:
        listing = obj / "Vtb__verFiles.dat"
        for line in listing.read_text(errors="replace").splitlines():
            words = line.split()
            if len(words) >= 3 and words[0] == "S":
                bench.sources.add(os.path.relpath(words[-1].strip('"')))
    return bench


def run(item, out, timeout):
    name = re.sub(r"[^A-Za-z0-9_.=+-]+", "_", item.label)
    item.log = out / "logs" / f"{name}.log"
    item.data = out / "data" / f"{name}.dat"
    binary = out / "obj" / item.bench.name / "Vtb"
    # the top level writes its captures here; the capture check belongs to make test
    captures = out / "captures"
    command = [
        str(binary),
        f"+seed={item.seed}",
        f"+out={captures}",
        f"+verilator+seed+{item.seed}",
        f"+verilator+coverage+file+{item.data}",
    ] + item.plusargs
    start = time.monotonic()
    with open(item.log, "w") as handle:
        handle.write("# " + shlex.join(command) + "\n")
        handle.flush()
        status, item.cpu = timed_call(command, handle, timeout)
    item.seconds = time.monotonic() - start

    lines = [line.strip() for line in item.log.read_text(errors="replace").splitlines()[1:]]
    lines = [line for line in lines if line and not VERILATOR_MESSAGE.match(line)]
    if status is None:
        item.error = f"timed out after {timeout} s"
    elif status != 0:
        item.error = f"exit status {status}: " + first_errors("\n".join(lines), 2)
    elif not lines or lines[-1] != PASS_LINE:
        item.error = f"last line is not {PASS_LINE}"
    elif not item.data.exists():
        item.error = "no coverage data written"
    return item


def coverage_tool(arguments, log):
    command = ["verilator_coverage"] + arguments
    result = subprocess.run(command, capture_output=True, text=True)
    log.write_text("# " + shlex.join(command) + "\n" + result.stdout + result.stderr)
    if result.returncode != 0:
        sys.exit(f"verilator_coverage failed, see {log}")
    return result.stdout


def source_points(merged):
    """Counts of the RTL line and branch points, keyed by their place in the source."""
    points = {}
    for line in merged.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = dict(POINT_FIELDS.findall(match.group(1)))
        kind = fields.get("t")
        path = fields.get("f", "")
        if kind not in ("line", "branch") or not path.startswith("rtl/"):
            continue
        place = (fields.get("l"), fields.get("n"), fields.get("o"))
        hits = points.setdefault((path, kind), {})
        hits[place] = max(hits.get(place, 0), int(match.group(2)))
    return points


def cover_counts(merged):
    """Hits of each cover property and covergroup bin, summed over instances."""
    counts = {}
    for line in merged.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = dict(POINT_FIELDS.findall(match.group(1)))
        if fields.get("t") == "user":
            name = fields.get("o", "")
        elif fields.get("t") == "covergroup":
            name = fields.get("h", "").split(".", 1)[-1]
        else:
            continue
        counts[name] = counts.get(name, 0) + int(match.group(2))
    return counts


def rtl_misses(points):
    """RTL line and branch points that no run reached in any instance, as file, line and kind."""
    misses = []
    for (path, kind), hits in points.items():
        for (line, _, what), count in hits.items():
            if count == 0:
                misses.append((path, int(line or 0), kind, what))
    return sorted(misses)


def plan_report(plan, counts):
    rows = []
    used = set()
    for line in plan.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        key, _, point = line.partition(" ")
        point = point.strip()
        if key == "-":
            rows.append(("not measured", point))
            continue
        names = sorted(name for name in counts if fnmatch.fnmatch(name, key))
        used.update(names)
        if not names:
            rows.append(("not built", f"{point} ({key})"))
        else:
            missed = [name for name in names if counts[name] == 0]
            state = "missed" if missed else "hit"
            detail = f"{key}: " + ", ".join(f"{name} {counts[name]}" for name in names)
            rows.append((state, f"{point} ({detail})"))
    for name in sorted(set(counts) - used):
        rows.append(("extra", f"{name} {counts[name]}"))
    return rows


def percent(hit, total):
    return f"{100.0 * hit / total:.1f}" if total else "-"


def main():
    parser = argparse.ArgumentParser(description="line and branch coverage of the RTL")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--seeds", nargs="+", default=["1", "2"], help="seeds of a unit without a seeds file")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build-timeout", type=int, default=3600, help="wall-clock limit per build, seconds")
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock limit per run, seconds")
    parser.add_argument("--target", type=float, default=90.0, help="percent of lines and of branches")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions")
    parser.add_argument("--plan", default="dv/coverage/plan_points")
    parser.add_argument("--top-runs", default="dv/coverage/top_runs", help="top-level runs measured")
    parser.add_argument("--known-failing", default="dv/known_failing.txt")
    parser.add_argument("--bench", action="append", help="build and run this testbench only (top for the top level); "
                        "a partial run measures no target")
    args = parser.parse_args()
    started = time.monotonic()

    out = pathlib.Path(args.out)
    for folder in ("logs", "data", "obj", "captures"):
        (out / folder).mkdir(parents=True, exist_ok=True)
    for stale in (out / "data").glob("*.dat"):
        stale.unlink()

    exclusions = read_exclusions(pathlib.Path(args.exclusions))
    config = out / "exclusions.vlt"
    write_exclusion_config(exclusions, config)
    args.no_rtl = []
    benches, runs = collect(args)
    runtime = Runtime(out / "obj" / "runtime")
    known = read_known_failing(pathlib.Path(args.known_failing))
    failures = []
    expected = []

    # the top level is built first with every job and its runs start first, as the longest chain
    benches.sort(key=lambda bench: (bench.name != "top", -bench.size))
    runs.sort(key=lambda item: item.bench.name != "top")
    runnable = []
    run_futures = []
    slots = JobSlots(args.jobs)

    # under make -j the compiler's make takes its extra jobs from the same jobserver
    build_jobs = max(1, args.jobs) if slots.alone else None
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as run_pool:
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as build_pool:
            futures = [build_pool.submit(slots.call, build, bench, out, config, build_jobs, args.build_timeout,
                                   runtime)
                       for bench in benches]
            for future in concurrent.futures.as_completed(futures):
                bench = future.result()
                if bench.error:
                    failures.append(f"build {bench.name} failed:\n{bench.error}")
                    print(f"BUILD FAIL {bench.name} ({bench.seconds:.0f} s, processor {bench.cpu:.0f} s), "
                          f"log {out}/logs/{bench.name}.build.log", flush=True)
                    continue
                print(f"BUILD      {bench.name} ({bench.seconds:.0f} s, processor {bench.cpu:.0f} s)", flush=True)
                for item in runs:
                    if item.bench is bench:
                        runnable.append(item)
                        run_futures.append(run_pool.submit(slots.call, run, item, out, args.timeout))
        for future in concurrent.futures.as_completed(run_futures):
            item = future.result()
            if item.error and item.name in known:
                expected.append(item)
                print(f"RUN XFAIL  {item.label}: {item.error}; known: {known[item.name]}", flush=True)
            elif item.error:
                failures.append(f"run {item.label} failed: {item.error}")
                print(f"RUN FAIL   {item.label}: {item.error}, log {item.log}", flush=True)
            elif item.name in known:
                print(f"RUN XPASS  {item.label} ({item.seconds:.1f} s, processor {item.cpu:.1f} s), listed as known failing",
                      flush=True)
            else:
                print(f"RUN        {item.label} ({item.seconds:.1f} s, processor {item.cpu:.1f} s)", flush=True)

    # merge the passing runs
    passed = [item for item in runnable if not item.error]
    if not passed:
        print("no run passed, nothing to merge")
        return 1
    merged = out / "merged.dat"
    coverage_tool(["--write", str(merged)] + [str(item.data) for item in passed], out / "logs" / "merge.log")
    coverage_tool(["--report", "summary,hier", str(merged)], out / "report.txt")
    coverage_tool(["--annotate", str(out / "annotated"), "--annotate-points", "--annotate-min", "1", str(merged)],
                  out / "logs" / "annotate.log")

    # per-file table; a point counts once however many instances and parameter sets share it
    points = source_points(merged)
    per_file = {}
    for (path, kind), hits in points.items():
        entry = per_file.setdefault(path, {"line": [0, 0], "branch": [0, 0]})
        entry[kind][0] += sum(1 for count in hits.values() if count > 0)
        entry[kind][1] += len(hits)

    compiled = set()
    for bench in benches:
        if not bench.error:
            compiled |= bench.sources
    rtl_files = sorted(str(path) for path in pathlib.Path("rtl").rglob("*.sv"))
    rows = []
    totals = {"line": [0, 0], "branch": [0, 0]}
    for path in rtl_files:
        if whole_file_excluded(path, exclusions):
            rows.append((path, "excluded", "excluded"))
            continue
        if path not in compiled:
            failures.append(f"{path} is built by no passing testbench")
            rows.append((path, "not built", "not built"))
            continue
        entry = per_file.get(path)
        if entry is None:
            # a file read by a build but without points is fine for packages and plain assigns only
            if re.search(r"\balways(_ff|_comb|_latch)?\b", pathlib.Path(path).read_text()):
                failures.append(f"{path} has procedural code but no coverage points, so no test reached it")
                rows.append((path, "not reached", "not reached"))
                continue
            entry = {"line": [0, 0], "branch": [0, 0]}
        cells = []
        for kind in ("line", "branch"):
            hit, total = entry[kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            cells.append(f"{percent(hit, total)} ({hit}/{total})" if total else "no points")
        rows.append((path, *cells))
    cells = [f"{percent(*totals[kind])} ({totals[kind][0]}/{totals[kind][1]})" for kind in ("line", "branch")]
    rows.append(("total", *cells))

    width = max(len(row[0]) for row in rows)
    table = [f"{'file':<{width}}  {'lines':>20}  {'branches':>20}"]
    table += [f"{row[0]:<{width}}  {row[1]:>20}  {row[2]:>20}" for row in rows]
    (out / "table.txt").write_text("\n".join(table) + "\n")

    misses = rtl_misses(points)
    (out / "misses.txt").write_text("".join(f"{path}:{line} {kind} {what}\n" for path, line, kind, what in misses))

    # test plan cover points
    points = plan_report(pathlib.Path(args.plan), cover_counts(merged))
    (out / "cover_points.txt").write_text("".join(f"{state:<13} {text}\n" for state, text in points))
    states = [state for state, _ in points]
    for state in ("missed", "not built", "not measured"):
        if state in states:
            failures.append(f"{states.count(state)} test plan cover points {state}, see {out}/cover_points.txt")
    cover_text = (f"test plan cover points: {states.count('hit')} hit, {states.count('missed')} missed, "
                  f"{states.count('not built')} not built, {states.count('not measured')} not measured")

    print()
    print("\n".join(table))
    print(cover_text)
    if hasattr(args, "top_counts"):
        print(f"{args.top_counts[0]} of the {args.top_counts[1]} top-level runs of make test are measured "
              f"(the lines of {args.top_runs}), and the others are not run under coverage")
    if args.no_rtl:
        print(f"not built, because they read no RTL module: {', '.join(args.no_rtl)}")
    if expected:
        print(f"{len(expected)} known failing runs (XFAIL) are not merged")
    print(f"annotated sources in {out}/annotated, summary in {out}/report.txt, "
          f"unreached RTL points in {out}/misses.txt")
    for pattern, lines, reason in exclusions:
        print(f"excluded {pattern}{':' + lines if lines else ''}: {reason}")

    for kind in ("line", "branch"):
        hit, total = totals[kind]
        if not total or 100.0 * hit / total < args.target:
            failures.append(f"RTL {kind} coverage {percent(hit, total)} % is below the target of {args.target} %")
    if args.bench:
        failures.append(f"only {', '.join(args.bench)} ran, so the figures above are partial")
    built = [bench for bench in benches if bench.cpu]
    print(f"processor time {sum(bench.cpu for bench in built):.0f} s in {len(built)} builds "
          f"(the runtime library {runtime.cpu:.0f} s of it, compiled once) and "
          f"{sum(item.cpu for item in runnable):.0f} s in {len(runnable)} runs")
    print(f"wall time {time.monotonic() - started:.0f} s")
    if failures:
        print()
        print("\n".join(failures))
        return 1
    print(f"RTL line and branch coverage meet the target of {args.target} %")
    return 0


if __name__ == "__main__":
    sys.exit(main())
