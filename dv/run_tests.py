#!/usr/bin/env python3
"""Run the unit and top-level tests and the extra checks, and print one line a test."""

import argparse
import fcntl
import os
import pathlib
import queue
import re
import shlex
import signal
import subprocess
import sys
import threading
import time

PASS_LINE = "TEST PASSED"


class Test:
    def __init__(self, name, seed, command, log, needs_pass_line=True, missing=None):
        self.name = name
        self.seed = seed
        self.command = command
        self.log = log
        self.needs_pass_line = needs_pass_line
        self.missing = missing
        self.passed = False
        self.reason = ""
        self.seconds = 0.0
        self.build_args = None
        self.post = None
        self.post_expect_fail = False
        self.top = False
        self.bench = None

    @property
    def label(self):
        return self.name if self.seed is None else f"{self.name} seed {self.seed}"


class JobSlots:
    """At most jobs at once, and under make -j every job past the first also holds a jobserver token."""

    def __init__(self, jobs):
        self.jobs = max(1, jobs)
        self.running = 0
        self.own_free = True
        self.condition = threading.Condition()
        self.reader = None
        self.writer = None
        match = re.search(r"--jobserver-auth=(fifo:(\S+)|(\d+),(\d+))", os.environ.get("MAKEFLAGS", ""))
        if match:
            # a descriptor of our own, so that non-blocking reads leave make's descriptor alone
            path = match.group(2) or f"/proc/self/fd/{match.group(3)}"
            try:
                self.reader = os.open(path, os.O_RDONLY | os.O_NONBLOCK)
                self.writer = os.open(path, os.O_WRONLY) if match.group(2) else int(match.group(4))
            except OSError:
                self.reader = self.writer = None
        self.shared = self.reader is not None
        self.alone = match is None

    def acquire(self):
        with self.condition:
            while self.running >= self.jobs:
                self.condition.wait()
            self.running += 1
            if self.alone:
                return None
        while True:
            with self.condition:
                if self.own_free:
                    self.own_free = False
                    return None
            if self.shared:
                try:
                    token = os.read(self.reader, 1)
                    if token:
                        return token
                except BlockingIOError:
                    pass
            time.sleep(0.2)

    def release(self, token):
        if token is not None:
            os.write(self.writer, token)
        with self.condition:
            if token is None and not self.alone:
                self.own_free = True
            self.running -= 1
            self.condition.notify()

    def call(self, function, *args):
        token = self.acquire()
        try:
            return function(*args)
        finally:
            self.release(token)


class Cores:
    """One core of this process's own set for each run.

    Where the simulator may use more than one core it starts helper threads, which cost more
    processor time than they save once its cache holds the testbench's optimized code. A core is
    claimed through a lock file in lock_dir, which the runners of one make call share, so that
    runs side by side, the mutant rows among them, take different cores while one is free."""

    def __init__(self, lock_dir):
        self.cores = sorted(os.sched_getaffinity(0)) if hasattr(os, "sched_getaffinity") else []
        self.lock_dir = pathlib.Path(lock_dir) if lock_dir else None
        self.mutex = threading.Lock()
        self.held = {core: 0 for core in self.cores}
        self.turn = 0
        if self.lock_dir:
            self.lock_dir.mkdir(parents=True, exist_ok=True)

    def claim(self):
        """Pin the calling thread, whose children inherit it, and return what release takes."""
        if len(self.cores) < 2:
            return None
        with self.mutex:
            core, lock = self.free_core()
            if core is None:
                # more runs than cores: the next of ours in turn
                core = min(self.cores, key=lambda core: (self.held[core], (core - self.turn) % len(self.cores)))
                self.turn = core + 1
            self.held[core] += 1
        os.sched_setaffinity(0, {core})
        return core, lock

    def free_core(self):
        for core in sorted(self.cores, key=lambda core: (core - self.turn) % len(self.cores)):
            if self.held[core]:
                continue
            if self.lock_dir is None:
                self.turn = core + 1
                return core, None
            lock = os.open(self.lock_dir / f"core{core}.lock", os.O_RDWR | os.O_CREAT, 0o644)
            try:
                fcntl.flock(lock, fcntl.LOCK_EX | fcntl.LOCK_NB)
            except OSError:
                os.close(lock)
                continue
            self.turn = core + 1
            return core, lock
        return None, None

    def release(self, claim):
        if claim is None:
            return
        core, lock = claim
        os.sched_setaffinity(0, self.cores)
        with self.mutex:
            self.held[core] -= 1
            if lock is not None:
                os.close(lock)


def read_lines(path):
    lines = []
    for raw in path.read_text().splitlines():
        text = raw.split("#", 1)[0].strip()
        if text:
            lines.append(text)
    return lines


def read_known_failing(path):
    known = {}
    if path.exists():
        for line in read_lines(path):
            name, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit(f"{path}: {name} has no reason")
            known[name] = reason.strip()
    return known


def sim_command(template, filelist, seed, plusargs):
    return template.format(filelist=filelist, seed=seed, plusargs=" ".join(plusargs))


def collect(args, out):
    tests = []
    for filelist in sorted(pathlib.Path("dv/unit").glob("*/sim.f")):
        name = filelist.parent.name
        seeds_file = filelist.parent / "seeds"
        seeds = read_lines(seeds_file) if seeds_file.exists() else args.seeds
        for seed in seeds:
            command = sim_command(args.sim, filelist, seed, [])
            tests.append(Test(name, seed, command, out / f"{name}_{seed}.log"))
            tests[-1].build_args = (filelist, seed, [])
            tests[-1].bench = str(filelist)

    top_list = pathlib.Path("dv/top/tests.list")
    if top_list.exists():
        top_filelist = pathlib.Path("dv/top/sim.f")
        for line in read_lines(top_list):
            words = line.split()
            if len(words) < 2:
                sys.exit(f"{top_list}: cannot read line '{line}'")
            name, seed, plusargs = words[0], words[1], words[2:]
            label = name
            for word in plusargs:
                if word.startswith("+script="):
                    label = "script_" + pathlib.Path(word.split("=", 1)[1]).stem
            expect_bad = "+pcap_expect_bad" in plusargs
            plusargs = [word for word in plusargs if word != "+pcap_expect_bad"]
            captures = out / "top"
            captures.mkdir(parents=True, exist_ok=True)
            plusargs = [f"+test={name}", f"+seed={seed}", f"+out={captures}"] + plusargs
            command = sim_command(args.sim, top_filelist, seed, plusargs)
            missing = None if top_filelist.exists() else f"{top_filelist} missing"
            tests.append(Test(label, seed, command, out / f"{label}_{seed}.log", missing=missing))
            tests[-1].build_args = (top_filelist, seed, plusargs)
            tests[-1].post = ["sh", "dv/top/check_pcap.sh"] + [
                str(captures / f"{label}_{seed}_port{port}.pcap") for port in range(4)
            ]
            tests[-1].post_expect_fail = expect_bad
            tests[-1].top = True
            tests[-1].bench = str(top_filelist)

    for check in args.check:
        name, _, command = check.partition("=")
        tests.append(Test(name, None, command, out / f"{name}.log", needs_pass_line=False))

    if args.only:
        tests = [test for test in tests if test.name == args.only]
        if not tests:
            sys.exit(f"no test named {args.only}")
    if args.build_only:
        for test in tests:
            if test.seed is not None:
                test.command = sim_command(args.build_only, *test.build_args)
            test.needs_pass_line = False
            test.post = None

    # top-level runs start first, in the order of tests.list, which lists the longest first, and
    # the short unit runs fill the last gaps, so that no core waits behind one long run at the end
    tests.sort(key=lambda test: not test.top)

    labels = [test.label for test in tests]
    for label in set(labels):
        if labels.count(label) > 1:
            sys.exit(f"test {label} is defined twice")
    return tests


def run(test, timeout):
    if test.missing:
        test.reason = test.missing
        return test
    start = time.monotonic()
    with open(test.log, "w") as log:
        log.write(f"# {test.command}\n")
        log.flush()
        process = subprocess.Popen(
            shlex.split(test.command),
            stdout=log,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            start_new_session=True,
        )
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            status = None
    test.seconds = time.monotonic() - start

    if status is None:
        test.reason = f"timed out after {timeout} s"
        return test
    if status != 0:
        test.reason = f"exit status {status}"
        return test
    if test.needs_pass_line:
        lines = [line.strip() for line in test.log.read_text(errors="replace").splitlines()]
        lines = [line for line in lines if line]
        if not lines or lines[-1] != PASS_LINE:
            test.reason = f"last line is not {PASS_LINE}"
            return test
    if test.post:
        with open(test.log, "a") as log:
            log.write(f"# {' '.join(test.post)}\n")
            log.flush()
            status = subprocess.call(test.post, stdout=log, stderr=subprocess.STDOUT,
                                     stdin=subprocess.DEVNULL)
        if test.post_expect_fail and status == 0:
            test.reason = "capture check passed on captures that must fail it"
            return test
        if not test.post_expect_fail and status != 0:
            test.reason = "capture check failed"
            return test
    test.passed = True
    return test


def dispatch(tests, slots, cores, timeout, report):
    # The last run of each testbench in the order fills the compile cache alone, and the other runs
    # of that testbench start once it has ended. Two runs that start on an empty cache would each
    # compile the same image, and on one core each would also build the same optimized code in its
    # own thread.
    primers = {}
    for test in tests:
        if test.bench is not None and not test.missing:
            primers[test.bench] = test
    compiled = set()
    ended = queue.Queue()
    pending = list(tests)
    running = 0

    def ready(test):
        return test.bench not in primers or primers[test.bench] is test or test.bench in compiled

    def finish(test):
        nonlocal running
        running -= 1
        if test.bench in primers and primers[test.bench] is test:
            compiled.add(test.bench)
        report(test)

    def work(test, token):
        claim = None
        try:
            claim = cores.claim()
            run(test, timeout)
        except Exception as error:
            test.passed = False
            test.reason = f"runner error: {error}"
        finally:
            cores.release(claim)
            slots.release(token)
            ended.put(test)

    while pending:
        # a slot is held only while a test is ready for it, so that make's jobserver keeps its
        # tokens for other steps while runs wait for a compile
        while not any(ready(test) for test in pending):
            finish(ended.get())
        token = slots.acquire()
        while True:
            try:
                finish(ended.get_nowait())
            except queue.Empty:
                break
        test = next(test for test in pending if ready(test))
        pending.remove(test)
        running += 1
        threading.Thread(target=work, args=(test, token), daemon=True).start()

    while running:
        finish(ended.get())


def main():
    parser = argparse.ArgumentParser(description="run every test and report")
    parser.add_argument("--sim", required=True, help="simulator command with {filelist} {seed} {plusargs}")
    parser.add_argument("--seeds", nargs="+", default=["1", "2"])
    parser.add_argument("--check", action="append", default=[], help="NAME=COMMAND, passes on exit 0")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock limit per test, seconds")
    parser.add_argument("--known-failing", default="dv/known_failing.txt")
    parser.add_argument("--only", help="run this test alone, on all its seeds")
    parser.add_argument("--build-only", metavar="COMMAND", help="compile with this command, run nothing")
    parser.add_argument("--core-locks", metavar="DIR", help="lock files by which runners side by side share cores")
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    known = read_known_failing(pathlib.Path(args.known_failing))
    tests = collect(args, out)

    names = {test.name for test in tests}
    for name in sorted(set(known) - names) if not args.only else []:
        print(f"NOTE   {name} is listed as known failing but no such test exists")

    passed = failed = expected = unexpected = 0

    def report(test):
        nonlocal passed, failed, expected, unexpected
        timing = f"{test.seconds:.1f} s"
        if test.name in known:
            if test.passed:
                unexpected += 1
                passed += 1
                print(f"XPASS  {test.label} ({timing}), listed as known failing", flush=True)
            else:
                expected += 1
                print(f"XFAIL  {test.label}: {test.reason}; known: {known[test.name]}", flush=True)
        elif test.passed:
            passed += 1
            print(f"PASS   {test.label} ({timing})", flush=True)
        else:
            failed += 1
            print(f"FAIL   {test.label}: {test.reason}, log {test.log}", flush=True)

    dispatch(tests, JobSlots(args.jobs), Cores(args.core_locks), args.timeout, report)

    if expected:
        print(f"{expected} known failing (XFAIL), not counted below")
    if unexpected:
        print(f"{unexpected} known failing passed (XPASS), counted as passed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
