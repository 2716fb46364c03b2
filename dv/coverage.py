#!/usr/bin/env python3
"""Measure line, branch and cover point coverage of the RTL in Verilator.

Runs the selected tests of the test lists with coverage on, one build per
testbench configuration, merges the data of each part of the design (the
sketch and the stateful stage) on its own, applies that part's waivers and
checks its totals against the limits. The tool commands come from the
environment (TCMS_COV_BUILD and its kin), which the Makefile fills from the
tool include.
"""

import argparse
import concurrent.futures
import heapq
import os
import re
import shlex
import sys
import threading
import time

# Reuse the test runner's list reader and verdicts, without leaving bytecode in dv/
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

LINE_LIMIT = 90.0
BRANCH_LIMIT = 90.0
BUILD_TIMEOUT_S = 3600
# Coverage runs are slower than the simulator's and share the machine with the other checks of
# make ci, so each gets three times the wall-clock limit of its test-list line.
RUN_TIMEOUT_SCALE = 3
COVER_NAME = re.compile(r"^\s*(\w+_C)\s*:", re.MULTILINE)

# Shorter runs of the long tests, by list name or by +test= value. A plusarg
# given here replaces the list's plusarg of the same name.
SHORTER_RUNS = {
    "throughput_uniform": ["+updates=40000"],
    "throughput_zipf": ["+updates=40000"],
    "salu_target_throughput_zipf": ["+target_requests=20000"],
    "salu_target_throughput_mixed": ["+target_requests=20000"],
    "salu_target_one_entry": ["+target_requests=20000"],
    "salu_target_reads_writes": ["+target_requests=20000"],
}

# Tests that coverage runs. With coverage on, every test of the large and
# small builds was run once (the stress test on its first seed of each build),
# and these tests were then picked by core time to reach every point that the
# whole list reached, and every cover point in two tests where two reached it.
# The tests marked sim=verilator are among them, because make ci leaves their
# Verilator runs to coverage. Every other test runs in make test only.
COVERAGE_TESTS = (
    "top_stress_short_reset",
    "ram_tiles", "ram_flops", "fifo_depth2", "skid", "fifo_ram_tiles", "fifo_ram_flops",
    "ram_wide_tiles", "hash_large", "drain_small", "reporter_large", "regs_large",
    "epoch_sources",
    "top_smoke", "top_gaps_backpressure", "top_saturation", "top_swap_sources",
    "top_slverr_reset", "top_apb_regs", "top_apb_regs_small", "top_idle",
    "top_rep_threshold_limits", "top_rep_apply_weight_zero", "top_rep_apply_held",
    "top_rep_marker_wait_merge", "top_rep_merge_interrupt", "top_rules_drain_responses",
    "top_rst_clear_restart",
)
STRESS_SEED = re.compile(r"^top_stress_(large|small)_[2-9]$")

# Tests of the stateful stage that coverage runs, chosen in the same way from a run of every
# test of its list. The small build's top-level tests reach every point that the large
# build's reach, so only the small build's top-level testbench is built.
SALU_COVERAGE_TESTS = (
    "salu_random_full_small_1", "salu_alu_large",
    "salu_rtl_review_apply_clear_small", "salu_reset_traffic_small_1",
    "salu_rtl_review_reset_states_small", "salu_random_test_en_small",
    "salu_rtl_review_cpu_edges_small", "salu_closure_whole_fill_small",
)


class Part:
    """A part of the design, measured and limited on its own."""

    def __init__(self, name, title, builds, test_list, tests, cover_files, cover_include,
                 counted, subdir, build_template, stress=None):
        self.name = name
        self.title = title
        self.builds = builds
        self.test_list = test_list
        self.tests = tests
        self.cover_files = cover_files
        self.cover_include = cover_include
        self.counted = counted
        self.subdir = subdir
        self.build_template = build_template
        self.stress = stress
        self.waivers = None
        self.core = 0.0


# The sketch counts the shared wrappers, the stage only its own files. The
# sketch's cover points include the register map of its top-level testbench.
PARTS = (
    Part("sketch", "Sketch", ("large", "small", "formal"), "dv/tests.list", COVERAGE_TESTS,
         ("dv/cover/tcms_cover_points.sv",), "+incdir+dv/top",
         lambda path: not path.startswith("rtl/salu/"), "", "TCMS_COV_BUILD", STRESS_SEED),
    Part("stage", "Stateful stage", ("salu_large", "salu_small", "salu_formal"),
         "dv/salu/tests.list", SALU_COVERAGE_TESTS,
         ("dv/salu/cover/tcms_salu_cover_points.sv", "dv/salu/cover/tcms_salu_ram_cover_points.sv"),
         "", lambda path: path.startswith("rtl/salu/"), "salu", "TCMS_COV_SALU_BUILD"),
)


def part_of(build):
    return next(p for p in PARTS if build in p.builds)


class Group:
    """One Verilator build, shared by every test of one configuration."""

    def __init__(self, test, directory):
        self.top = test.top
        self.build = test.build
        self.tb_list = test.tb_list
        self.params = list(test.params)
        self.c_files = list(test.c_files)
        self.dir = directory
        self.tests = []
        self.ok = False
        self.reason = ""


def group_key(test):
    return (test.top, test.build, test.tb_list, tuple(test.params), tuple(test.c_files))


def group_name(test):
    parts = [test.top, test.build]
    parts += [f"{name}{value}" for name, value in test.params]
    parts += [os.path.splitext(os.path.basename(c))[0] for c in test.c_files]
    return re.sub(r"[^A-Za-z0-9_.-]", "_", "-".join(parts))


def plusarg_name(arg):
    return arg[1:].split("=", 1)[0]


def shorter_plusargs(test):
    test_value = next((a.split("=", 1)[1] for a in test.plusargs if a.startswith("+test=")), "")
    extra = SHORTER_RUNS.get(test.name) or SHORTER_RUNS.get(test_value) or []
    names = {plusarg_name(a) for a in extra}
    return [a for a in test.plusargs if plusarg_name(a) not in names] + extra


def template(name):
    value = os.environ.get(name)
    if value is None:
        raise SystemExit(f"coverage: {name} is not set; run the coverage through make")
    return value


def fields_of(group, **more):
    params = " ".join(run_tests.fill_str(template("TCMS_COV_PARAM"), name=n, value=v)
                      for n, v in group.params)
    c_files = " ".join(run_tests.fill_str(template("TCMS_COV_C"), file=f) for f in group.c_files)
    part = part_of(group.build)
    cover = " ".join([part.cover_include] + list(part.cover_files)).strip()
    fields = dict(design=f"rtl/tcms_{group.build}.f", models="rtl/sim_models.f",
                  tb=group.tb_list, top=group.top, params=params, c=c_files,
                  cover=cover, dir=group.dir)
    fields.update(more)
    return fields


CORE_TIME = [0.0]
CORE_LOCK = threading.Lock()


def run_logged(cmd, log_path, timeout, part=None):
    """Run one command into its log; return its exit code, wall time and core time."""
    usage = [0.0]
    with open(log_path, "w", encoding="utf-8") as log:
        start = time.monotonic()
        code = run_tests.run_command(cmd, log, start + timeout, usage)
    with CORE_LOCK:
        CORE_TIME[0] += usage[0]
        if part:
            part.core += usage[0]
    return code, time.monotonic() - start, usage[0]


class Runner:
    def __init__(self, args):
        self.args = args
        self.lock = threading.Lock()
        self.results = []
        self.run_pool = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)
        self.pending = []
        self.ready = []
        self.slots = run_tests.Slots(args.jobs, args.slots)
        self.builds_waiting = 0

    def say(self, text):
        with self.lock:
            print(text, flush=True)

    def build(self, group):
        os.makedirs(group.dir, exist_ok=True)
        cmd = run_tests.fill(template(part_of(group.build).build_template), **fields_of(group))
        log_path = os.path.join(group.dir, "build.log")
        with self.lock:
            self.builds_waiting += 1
        handle = self.slots.take()
        with self.lock:
            self.builds_waiting -= 1
        try:
            self.say(f"BUILD      {os.path.basename(group.dir)} started")
            code, seconds, core = run_logged(cmd, log_path, BUILD_TIMEOUT_S, part_of(group.build))
        finally:
            self.slots.give(handle)
        group.ok = code == 0
        if code is None:
            group.reason = "wall-time limit reached"
        elif code != 0:
            group.reason = f"exit code {code}"
        verdict = "BUILT" if group.ok else "BUILD-FAIL"
        note = f"  ({group.reason})" if group.reason else ""
        self.say(f"{verdict:10s} {os.path.basename(group.dir):40s} {seconds:7.1f} s {core:8.1f} s core  "
                 f"{log_path}{note}")
        for test in group.tests:
            if group.ok:
                with self.lock:
                    heapq.heappush(self.ready, (test.lineno, test.name, group, test))
                self.pending.append(self.run_pool.submit(self.run_after_builds))
            else:
                self.record(test, False, "build failed", 0.0, 0.0, log_path, None)

    def run_after_builds(self):
        # Let a waiting build take the next free slot, so that no testbench is built last
        while self.builds_waiting:
            time.sleep(run_tests.SLOT_POLL_S)
        self.slots.run(self.start_next)

    def start_next(self):
        # Pick the test once a slot is free, so the earliest in the list goes first
        with self.lock:
            _, _, group, test = heapq.heappop(self.ready)
        self.run_test(group, test)

    def run_test(self, group, test):
        test_dir = os.path.abspath(os.path.join(self.args.build_dir, "tests", test.name))
        os.makedirs(test_dir, exist_ok=True)
        data = os.path.join(test_dir, "coverage.dat")
        if os.path.exists(data):
            os.remove(data)
        log_path = os.path.join(test_dir, "sim.log")
        cmd = run_tests.fill(template("TCMS_COV_RUN"),
                             **fields_of(group, seed=str(test.seed), data=data,
                                         plusargs=" ".join(shorter_plusargs(test))))
        code, seconds, core = run_logged(cmd, log_path, RUN_TIMEOUT_SCALE * test.timeout,
                                         part_of(test.build))
        passed, reason = run_tests.judge(log_path, code)
        if passed and not os.path.exists(data):
            passed, reason = False, "no coverage data written"
        if not passed and os.path.exists(data):
            os.replace(data, os.path.join(test_dir, "failed.dat"))
        self.record(test, passed, reason, seconds, core, log_path, data if passed else None)

    def record(self, test, passed, reason, seconds, core, log_path, data):
        with self.lock:
            self.results.append((test, passed, reason, data))
            if test.status == "known":
                verdict = "KNOWN-PASS" if passed else "KNOWN-FAIL"
            else:
                verdict = "PASS" if passed else "FAIL"
            note = f"  ({reason})" if reason else ""
            print(f"{verdict:10s} {test.name:40s} {seconds:7.1f} s {core:8.1f} s core  {log_path}{note}",
                  flush=True)


def left_out_reason(test):
    part = part_of(test.build)
    if test.name in part.tests:
        return None
    if part.stress and part.stress.match(test.name):
        return "a further seed of the stress test, whose first seed reached no point that the tests of coverage miss"
    return "every point that it reached is reached by the tests that coverage runs"


def select_tests(args):
    """Return the tests to run, the tests left out with their reasons, and list errors."""
    tests, errors = run_tests.read_list(args.lists)
    names = {t.name for t in tests}
    for part in PARTS:
        if part.test_list in args.lists:
            errors += [f"{name}, a coverage test of the {part.title.lower()}, is not in "
                       f"{part.test_list}" for name in part.tests if name not in names]
    tops = set(args.tops.split())
    builds = set(args.builds.split())
    verilator_left = set(args.verilator_left.split())
    chosen = []
    left = []
    for test in tests:
        if test.top not in tops or test.build not in builds:
            if test.verilator and test.build in verilator_left:
                errors.append(f"make test left the Verilator run of {test.name} to coverage, "
                              "which does not select its testbench or build")
            continue
        if args.only and not re.search(args.only, test.name):
            continue
        reason = None if args.all_tests else left_out_reason(test)
        if reason and test.verilator:
            # make ci leaves these Verilator runs to coverage, so none may drop out here
            errors.append(f"{test.name} runs in Verilator and must not be left out of coverage")
            reason = None
        if reason:
            left.append((test, reason))
        else:
            chosen.append(test)
    return chosen, left, errors


# ----------------------------------------------------------------------
# Coverage data
# ----------------------------------------------------------------------

def read_points(path):
    """Return {(file, line, column, kind, comment): (count, hierarchy)} of one data file."""
    points = {}
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)\s*$", line)
            if not match:
                raise SystemExit(f"coverage: {path}:{number}: unreadable line")
            fields = {}
            for part in match.group(1).split("\x01"):
                if part:
                    key, _, value = part.partition("\x02")
                    fields[key] = value
            key = (fields.get("f", ""), int(fields.get("l", "0")), fields.get("n", ""),
                   fields.get("t", ""), fields.get("o", ""))
            count, _ = points.get(key, (0, ""))
            points[key] = (count + int(match.group(2)), fields.get("h", ""))
    return points


def read_waivers(path):
    waivers = []
    errors = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            fields = [f.strip() for f in text.split("|")]
            location = re.match(r"^(\S+):(\d+)$", fields[0]) if fields else None
            kind = re.match(r"^(line|branch|all)(?::(\w+))?$", fields[1]) if len(fields) > 1 else None
            if len(fields) != 4 or not location or not kind or not fields[2] or not fields[3]:
                errors.append(f"{path}:{number}: needs FILE:LINE | KIND[:ARM] | "
                              "text on that line | reason")
                continue
            waivers.append(dict(file=location.group(1), line=int(location.group(2)),
                                kind=kind.group(1), arm=kind.group(2), anchor=fields[2],
                                reason=fields[3], where=f"{path}:{number}", used=0, hit=0))
    return waivers, errors


def design_files(part, builds):
    files = []
    for build in builds:
        with open(f"rtl/tcms_{build}.f", encoding="utf-8") as handle:
            for line in handle:
                name = line.split("//", 1)[0].strip()
                if name.endswith(".sv") and name.startswith("rtl/") and part.counted(name) \
                        and name not in files:
                    files.append(name)
    return files


def has_procedural_code(path):
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    return re.search(r"^\s*(always\w*|initial|function|task)\b", text, re.MULTILINE) is not None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(args, part, points, tests_by_cover):
    failures = []
    rtl = design_files(part, [b for b in args.builds.split() if b in part.builds])
    waivers, waiver_errors = read_waivers(part.waivers)
    failures += waiver_errors
    source_lines = {}

    def source_line(path, number):
        if path not in source_lines:
            with open(path, encoding="utf-8") as handle:
                source_lines[path] = handle.read().splitlines()
        lines = source_lines[path]
        return lines[number - 1] if 0 < number <= len(lines) else ""

    for waiver in waivers:
        if waiver["file"] not in rtl:
            failures.append(f"{waiver['where']}: {waiver['file']} is not a design file")
        elif waiver["anchor"] not in source_line(waiver["file"], waiver["line"]):
            failures.append(f"{waiver['where']}: line {waiver['line']} of {waiver['file']} "
                            f"no longer holds '{waiver['anchor']}'")

    def waiver_of(key):
        for waiver in waivers:
            if waiver["file"] == key[0] and waiver["line"] == key[1] and \
                    waiver["kind"] in ("all", key[3]) and waiver["arm"] in (None, key[4]):
                return waiver
        return None

    # Tally each design file
    tally = {f: {"line": [0, 0], "branch": [0, 0], "waived": 0} for f in rtl}
    holes = []
    for key, (count, hierarchy) in sorted(points.items()):
        path, line, _, kind, comment = key
        if path not in tally or kind not in ("line", "branch"):
            continue
        waiver = waiver_of(key)
        if waiver:
            waiver["used"] += 1
            if count:
                waiver["hit"] += 1
            tally[path]["waived"] += 1
            continue
        tally[path][kind][1] += 1
        if count:
            tally[path][kind][0] += 1
        else:
            holes.append(f"{path}:{line}  {kind:6s} {comment:8s} {hierarchy}")
    for waiver in waivers:
        if waiver["used"] == 0:
            failures.append(f"{waiver['where']}: matches no {waiver['kind']} point "
                            f"at {waiver['file']}:{waiver['line']}")
        elif waiver["hit"]:
            print(f"NOTE       waived point hit {waiver['hit']} times at "
                  f"{waiver['file']}:{waiver['line']}, check {waiver['where']}")

    print()
    print(f"{part.title} coverage")
    print(f"{'Design file':32s} {'Lines':>16s} {'Branches':>16s} {'Waived':>7s}")
    totals = {"line": [0, 0], "branch": [0, 0], "waived": 0}
    for path in rtl:
        counts = tally[path]
        if counts["line"][1] + counts["branch"][1] + counts["waived"] == 0:
            # Verilator places no points in the functions of a package, so a package is
            # shown without figures, also where it holds functions
            if has_procedural_code(path) and "_pkg" not in path:
                failures.append(f"{path}: no coverage data, no selected test elaborates it")
                print(f"{path:32s} {'not measured':>16s}")
            elif "_pkg" not in path:
                print(f"{path:32s} {'no points':>16s}")
            continue
        cells = []
        for kind in ("line", "branch"):
            hit, total = counts[kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            cells.append(f"{hit:5d}/{total:<5d}{percent(hit, total):5.1f}%")
        totals["waived"] += counts["waived"]
        print(f"{path:32s} {cells[0]:>16s} {cells[1]:>16s} {counts['waived']:7d}")
    line_pct = percent(*totals["line"])
    branch_pct = percent(*totals["branch"])
    print(f"{'Total':32s} {totals['line'][0]:5d}/{totals['line'][1]:<5d}{line_pct:5.1f}% "
          f"{totals['branch'][0]:5d}/{totals['branch'][1]:<5d}{branch_pct:5.1f}% "
          f"{totals['waived']:7d}")
    if line_pct < LINE_LIMIT:
        failures.append(f"{part.title} line coverage {line_pct:.1f}% is below {LINE_LIMIT:.0f}%")
    if branch_pct < BRANCH_LIMIT:
        failures.append(f"{part.title} branch coverage {branch_pct:.1f}% is below "
                        f"{BRANCH_LIMIT:.0f}%")
    print(f"{len(waivers)} waivers in {part.waivers}")

    holes_path = os.path.join(part_dir(args, part), "holes.txt")
    with open(holes_path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(holes) + ("\n" if holes else ""))
    print(f"{len(holes)} points not reached, listed in {holes_path}")

    # Test plan cover points
    planned = []
    for path in part.cover_files:
        with open(path, encoding="utf-8") as handle:
            planned += [(path, name) for name in COVER_NAME.findall(handle.read())]
    user = {}
    for (path, _, _, kind, comment), (count, _) in points.items():
        if kind == "user":
            name = comment.split(".")[-1]
            user[(path, name)] = user.get((path, name), 0) + count
    print()
    print(f"{'Cover point':32s} {'Hits':>10s}  Tests")
    for path, name in planned:
        count = user.get((path, name))
        if count is None:
            failures.append(f"cover point {name} was not measured")
            print(f"{name:32s} {'absent':>10s}")
            continue
        hitters = sorted(tests_by_cover.get(name, []))
        shown = ", ".join(hitters[:4]) + (f" and {len(hitters) - 4} more" if len(hitters) > 4 else "")
        print(f"{name:32s} {count:10d}  {shown}")
        if count == 0:
            failures.append(f"cover point {name} was not hit")
    print(f"{sum(1 for p, n in planned if user.get((p, n)))} of {len(planned)} cover points hit")
    design_covers = sorted((p, n, c) for (p, n), c in user.items()
                           if p not in part.cover_files and part.counted(p))
    if design_covers:
        print()
        print("Design cover points (informative)")
        for path, name, count in design_covers:
            print(f"  {path}:{name:28s} {count:10d}")
    return failures


def part_dir(args, part):
    return os.path.join(args.build_dir, part.subdir) if part.subdir else args.build_dir


def measure(args, part, results, tests):
    """Merge, annotate and report one part; return its failures."""
    failures = []
    directory = part_dir(args, part)
    os.makedirs(directory, exist_ok=True)
    merged = os.path.join(directory, "merged.dat")
    if not tests:
        return [f"no test of the {part.title.lower()} was selected"]
    if not args.report_only:
        data_files = [data for test, passed, _, data in results
                      if passed and part_of(test.build) is part]
        if os.path.exists(merged):
            os.remove(merged)
        if data_files:
            cmd = run_tests.fill(template("TCMS_COV_MERGE"), out=merged,
                                 inputs=" ".join(shlex.quote(d) for d in data_files))
            code, _, _ = run_logged(cmd, os.path.join(directory, "merge.log"), BUILD_TIMEOUT_S,
                                    part)
            if code != 0:
                failures.append(f"merging the coverage data of the {part.title.lower()} failed, "
                                f"see {directory}/merge.log")
    else:
        data_files = [os.path.join(args.build_dir, "tests", t.name, "coverage.dat") for t in tests]
        data_files = [d for d in data_files if os.path.exists(d)]
        print(f"Coverage: reporting on {merged} of an earlier run")

    if not os.path.exists(merged):
        failures.append(f"there is no merged coverage data of the {part.title.lower()}")
        return failures
    points = read_points(merged)
    tests_by_cover = {}
    for data in data_files:
        name = os.path.basename(os.path.dirname(data))
        for (path, _, _, kind, comment), (count, _) in read_points(data).items():
            if kind == "user" and path in part.cover_files and count:
                tests_by_cover.setdefault(comment.split(".")[-1], set()).add(name)
    annotate = os.path.join(directory, "annotated")
    cmd = run_tests.fill(template("TCMS_COV_ANNOTATE"), dir=annotate, data=merged)
    code, _, _ = run_logged(cmd, os.path.join(directory, "annotate.log"), BUILD_TIMEOUT_S, part)
    if code != 0:
        failures.append(f"annotating the sources failed, see {directory}/annotate.log")
    else:
        print(f"Annotated sources in {annotate}")
    if not points:
        return failures + [f"{merged} holds no coverage points"]
    return failures + report(args, part, points, tests_by_cover)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", action="append", dest="lists",
                        help="test list, may be given more than once (default dv/tests.list)")
    parser.add_argument("--build-dir", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build-jobs", type=int, default=0,
                        help="builds at once (default: half of --jobs)")
    parser.add_argument("--slots", help="folder of job slots shared with other runners")
    parser.add_argument("--tops", required=True, help="testbench tops to run, space separated")
    parser.add_argument("--builds", default="large small")
    parser.add_argument("--only", default="", help="run only tests whose name matches this regex")
    parser.add_argument("--all-tests", action="store_true",
                        help="also run the tests that coverage leaves out by default")
    parser.add_argument("--verilator-left", default="",
                        help="builds whose Verilator test runs make test left to this run; every "
                             "such test must then be selected")
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt",
                        help="waivers of the sketch")
    parser.add_argument("--salu-waivers", default="dv/salu/coverage_waivers.txt",
                        help="waivers of the stateful stage")
    parser.add_argument("--report-only", action="store_true",
                        help="report on the data of an earlier run without running tests")
    args = parser.parse_args()
    args.lists = args.lists or ["dv/tests.list"]
    args.build_dir = os.path.abspath(args.build_dir)
    PARTS[0].waivers = args.waivers
    PARTS[1].waivers = args.salu_waivers
    start = time.monotonic()

    tests, left, errors = select_tests(args)
    for error in errors:
        print(error)
    for test, reason in left:
        print(f"{'LEFT OUT':10s} {test.name:40s} runs in make test only: {reason}", flush=True)
    failures = list(errors)
    builds = set(args.builds.split())
    parts = [part for part in PARTS if builds & set(part.builds)]
    if not parts:
        failures.append(f"no part of the design has a build among '{args.builds}'")

    results = []
    if not args.report_only:
        groups = {}
        for test in tests:
            key = group_key(test)
            if key not in groups:
                groups[key] = Group(test, os.path.join(args.build_dir, "builds", group_name(test)))
            groups[key].tests.append(test)
        build_jobs = args.build_jobs or max(1, args.jobs // 2)
        print(f"Coverage: {len(tests)} tests in {len(groups)} builds, {build_jobs} builds "
              f"and {args.jobs} tests at once", flush=True)
        runner = Runner(args)
        with concurrent.futures.ThreadPoolExecutor(max_workers=build_jobs) as build_pool:
            # Start the builds whose tests have the longest time limits first. The top-level
            # testbench is the longest build, also where only one of its tests runs.
            ordered = sorted(groups.values(), key=lambda g: sum(t.timeout for t in g.tests),
                             reverse=True)
            list(build_pool.map(runner.build, ordered))
        for future in runner.pending:
            future.result()
        runner.run_pool.shutdown()
        results = runner.results
        for test, passed, reason, _ in results:
            if passed:
                continue
            if test.status == "known":
                print(f"Known issue {test.name} failed ({reason}), so its data is not merged")
            else:
                failures.append(f"test {test.name} failed ({reason}), so its data is not merged")

    for part in parts:
        part_tests = [t for t in tests if part_of(t.build) is part]
        failures += measure(args, part, results, part_tests)
    print()
    for failure in failures:
        print(f"COVERAGE FAIL: {failure}")
    for part in parts:
        print(f"{part.title} core time of its builds and runs: {part.core:.0f} s")
    print(f"Coverage wall time: {time.monotonic() - start:.0f} s, core time of its tool runs "
          f"{CORE_TIME[0]:.0f} s")
    if failures:
        print(f"COVERAGE FAILED: {len(failures)} problems")
        return 1
    print("COVERAGE PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
