#!/usr/bin/env python3
"""Run the tests of one or more test lists in parallel and report each as it ends.

The simulator commands come from the environment (TCMS_SIM_TEST and its
kin), which the Makefile fills from the tool include.
"""

import argparse
import collections
import concurrent.futures
import fcntl
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time

BUILDS = ("large", "small", "formal", "salu_large", "salu_small", "salu_formal",
          "lpm_large", "lpm_small", "lpm_formal")
STATUSES = ("req", "known")
DEFAULT_TIMEOUT_S = 600
SLOT_POLL_S = 0.5
WAIT_POLL_S = 0.2

PASS_LINE = re.compile(r"^\s*TEST PASSED\b", re.MULTILINE)
FAIL_LINES = (
    re.compile(r"TEST FAILED"),
    re.compile(r"(^|[\s%\[])(Error|ERROR)\b"),
    re.compile(r"[Aa]ssertion\b.*\bfail", re.IGNORECASE),
)


class Test:
    def __init__(self, lineno, fields, list_path="dv/tests.list"):
        if len(fields) < 6:
            raise ValueError("needs name, build, top, file list, seed and status")
        self.lineno = lineno
        self.list_path = list_path
        self.name, self.build, self.top, self.tb_list, seed, self.status = fields[:6]
        if self.build not in BUILDS:
            raise ValueError(f"unknown build {self.build!r}")
        if self.status not in STATUSES:
            raise ValueError(f"unknown status {self.status!r}")
        self.seed = int(seed)
        self.timeout = DEFAULT_TIMEOUT_S
        self.c_files = []
        self.params = []
        self.init_module = None
        self.verilator = False
        self.plusargs = []
        for field in fields[6:]:
            if field.startswith("+"):
                self.plusargs.append(field)
                continue
            key, sep, value = field.partition("=")
            if not sep or not value:
                raise ValueError(f"unreadable option {field!r}")
            if key == "timeout":
                self.timeout = int(value)
            elif key == "c":
                self.c_files.append(value)
            elif key.startswith("param:"):
                self.params.append((key[len("param:"):], value))
            elif key == "init" and value.startswith("random:"):
                self.init_module = value[len("random:"):]
            elif key == "sim" and value == "verilator":
                self.verilator = True
            else:
                raise ValueError(f"unknown option {field!r}")
        if self.init_module:
            self.plusargs.append("+two_state")


class Slots:
    """Job slots, shared between runners through lock files in one folder.

    A job holds the lock of one free file while it runs, and the kernel drops the
    lock when the holder exits. Without a folder the slots are local to one runner.
    """

    def __init__(self, count, folder=None):
        self.paths = []
        self.local = threading.BoundedSemaphore(max(1, count))
        if folder:
            os.makedirs(folder, exist_ok=True)
            self.paths = [os.path.join(folder, str(n)) for n in range(1, max(1, count) + 1)]

    def take(self):
        if not self.paths:
            self.local.acquire()
            return None
        while True:
            for path in self.paths:
                handle = open(path, "a", encoding="utf-8")
                try:
                    fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
                    return handle
                except BlockingIOError:
                    handle.close()
            time.sleep(SLOT_POLL_S)

    def give(self, handle):
        if handle is None:
            self.local.release()
        else:
            handle.close()

    def run(self, function, *args):
        handle = self.take()
        try:
            return function(*args)
        finally:
            self.give(handle)


def read_list(paths):
    """Read one test list or several; names must be unique across all of them."""
    if isinstance(paths, str):
        paths = [paths]
    tests = []
    errors = []
    for path in paths:
        if not os.path.exists(path):
            errors.append(f"{path}: there is no such test list")
            continue
        with open(path, encoding="utf-8") as handle:
            for lineno, line in enumerate(handle, 1):
                text = line.split("#", 1)[0].strip()
                if not text:
                    continue
                try:
                    tests.append(Test(lineno, text.split(), path))
                except ValueError as err:
                    errors.append(f"{path}:{lineno}: {err}")
    names = [t.name for t in tests]
    for name in sorted({n for n in names if names.count(n) > 1}):
        errors.append(f"{', '.join(paths)}: test name {name} appears more than once")
    return tests, errors


def core_seconds(usage):
    return usage.ru_utime + usage.ru_stime


def template(name):
    value = os.environ.get(name)
    if value is None:
        raise SystemExit(f"run_tests: {name} is not set; run the tests through make")
    return value


def fill_str(text, **fields):
    for key, value in fields.items():
        text = text.replace("{" + key + "}", value)
    return text


def fill(text, **fields):
    text = fill_str(text, **fields)
    if re.search(r"\{[a-z_]+\}", text):
        raise SystemExit(f"run_tests: unfilled field in {text!r}")
    return shlex.split(text)


def commands(test, flavor, test_dir):
    """Return the build and run commands of one test in one simulator."""
    prefix = "TCMS_SIM" if flavor == "sim" else "TCMS_VSIM"
    param_t = template(prefix + "_TEST_PARAM")
    init_t = template(prefix + "_TEST_INIT")
    c_t = template(prefix + "_TEST_C")
    params = " ".join(fill_str(param_t, name=n, value=v) for n, v in test.params)
    c_files = " ".join(fill_str(c_t, file=f) for f in test.c_files)
    init = ""
    if test.init_module:
        init = fill_str(init_t, seed=str(test.seed), module=test.init_module)
    fields = dict(
        design=f"rtl/tcms_{test.build}.f",
        models="rtl/sim_models.f",
        tb=test.tb_list,
        top=test.top,
        seed=str(test.seed),
        params=params,
        init=init,
        c=c_files,
        plusargs=" ".join(test.plusargs),
        dir=test_dir,
    )
    if flavor == "sim":
        return [fill(template("TCMS_SIM_TEST"), **fields)]
    return [fill(template("TCMS_VSIM_TEST_BUILD"), **fields),
            fill(template("TCMS_VSIM_TEST_RUN"), **fields)]


def run_command(cmd, log, deadline, usage=None, cwd=None):
    """Run one command into the log; return its exit code or None on time-out.

    The core time (user and system) of the command and its children is added
    to usage[0] when a list is given.
    """
    log.write("$ " + " ".join(shlex.quote(c) for c in cmd) + "\n")
    log.flush()
    proc = subprocess.Popen(cmd, stdout=log, stderr=subprocess.STDOUT, cwd=cwd,
                            stdin=subprocess.DEVNULL, start_new_session=True)
    code = None
    while True:
        # Reap the process here rather than in Popen, to read its resource use
        pid, status, rusage = os.wait4(proc.pid, os.WNOHANG)
        if pid:
            code = os.waitstatus_to_exitcode(status)
            break
        if time.monotonic() >= deadline:
            os.killpg(proc.pid, signal.SIGKILL)
            _, _, rusage = os.wait4(proc.pid, 0)
            break
        time.sleep(WAIT_POLL_S)
    proc.returncode = code if code is not None else -signal.SIGKILL
    if usage is not None:
        usage[0] += core_seconds(rusage)
    return code


def judge(log_path, code):
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        text = handle.read()
    if code is None:
        return False, "wall-time limit reached"
    if code != 0:
        return False, f"exit code {code}"
    for pattern in FAIL_LINES:
        match = pattern.search(text)
        if match:
            line = text[text.rfind("\n", 0, match.start()) + 1:text.find("\n", match.start())]
            return False, line.strip()[:120]
    if not PASS_LINE.search(text):
        return False, "no TEST PASSED line"
    return True, ""


def run_one(test, flavor, build_dir):
    label = test.name if flavor == "sim" else f"{test.name}.verilator"
    test_dir = os.path.join(build_dir, label)
    os.makedirs(test_dir, exist_ok=True)
    log_path = os.path.join(test_dir, "sim.log")
    start = time.monotonic()
    deadline = start + test.timeout
    usage = [0.0]
    with open(log_path, "w", encoding="utf-8") as log:
        code = 0
        for cmd in commands(test, flavor, os.path.abspath(test_dir)):
            code = run_command(cmd, log, deadline, usage)
            if code != 0:
                break
    passed, reason = judge(log_path, code)
    return label, test.status, passed, reason, time.monotonic() - start, usage[0], log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", action="append", dest="lists",
                        help="test list, may be given more than once (default dv/tests.list)")
    parser.add_argument("--build-dir", default="build/tests")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--only", default="", help="run only tests whose name matches this regex")
    parser.add_argument("--counts", help="write 'passed failed' here instead of the closing line")
    parser.add_argument("--results", help="write one 'name verdict' line per run here")
    parser.add_argument("--slots", help="folder of job slots shared with other runners")
    parser.add_argument("--verilator-left", default="",
                        help="builds whose Verilator runs are left to make coverage, space separated")
    parser.add_argument("--verilator-left-lists", default="",
                        help="test lists that make coverage reads, space separated; only their "
                             "Verilator runs are left to it (default every list)")
    args = parser.parse_args()
    lists = args.lists or ["dv/tests.list"]

    tests, errors = read_list(lists)
    for error in errors:
        print(error)
    if args.only:
        tests = [t for t in tests if re.search(args.only, t.name)]
    left_builds = set(args.verilator_left.split())
    left_lists = set(args.verilator_left_lists.split()) or set(lists)
    left = [t for t in tests if t.verilator and t.build in left_builds and t.list_path in left_lists]
    runs = [(t, "sim") for t in tests] + [(t, "vsim") for t in tests if t.verilator and t not in left]
    print(f"Running {len(runs)} tests from {' '.join(lists)} on {args.jobs} jobs", flush=True)
    for test in left:
        print(f"{'LEFT':10s} {test.name + '.verilator':32s} runs in make coverage, "
              "in Verilator with coverage on", flush=True)
    slots = Slots(args.jobs, args.slots)

    lock = threading.Lock()
    waiting = collections.deque(runs)

    def start_next():
        # Pick the run once a slot is free, so the runs start in order
        with lock:
            test, flavor = waiting.popleft()
        return run_one(test, flavor, args.build_dir)

    start = time.monotonic()
    passed = failed = 0
    total_core = 0.0
    known_failed = []
    verdicts = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(slots.run, start_next) for _ in runs]
        for future in concurrent.futures.as_completed(futures):
            label, status, ok, reason, seconds, core, log_path = future.result()
            if status == "known":
                verdict = "KNOWN-PASS" if ok else "KNOWN-FAIL"
            else:
                verdict = "PASS" if ok else "FAIL"
            with lock:
                total_core += core
                verdicts.append((label, verdict))
                if ok:
                    passed += 1
                elif status == "known":
                    known_failed.append(label)
                else:
                    failed += 1
                note = f"  ({reason})" if reason else ""
                print(f"{verdict:10s} {label:32s} {seconds:7.1f} s {core:8.1f} s core  "
                      f"{log_path}{note}", flush=True)

    failed += len(errors)
    if not runs:
        print("No test ran")
        failed += 1
    if known_failed:
        print(f"Known issues failing (not counted as failed): {len(known_failed)}: "
              + ", ".join(sorted(known_failed)))
    print(f"Test wall time {time.monotonic() - start:.0f} s, core time of the runs "
          f"{total_core:.0f} s", flush=True)
    if args.results:
        with open(args.results, "w", encoding="utf-8") as handle:
            for label, verdict in sorted(verdicts):
                handle.write(f"{label} {verdict}\n")
    if args.counts:
        with open(args.counts, "w", encoding="utf-8") as handle:
            handle.write(f"{passed} {failed}\n")
        print(f"Tests done: {passed} passing and {failed} failing")
    else:
        print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
