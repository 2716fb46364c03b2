#!/usr/bin/env python3
"""Run one or more mutant tables."""

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
import mutant_table  # noqa: E402
import run_tests  # noqa: E402

COPIED = ("rtl", "dv", "formal")
SEARCH_LINES = 50
MAX_WAIVED = 2

VERDICT = re.compile(r"^(PASS|FAIL|KNOWN-PASS|KNOWN-FAIL)\s+(\S+)\s+([\d.]+) s\s+([\d.]+) s core\s+(\S+)"
                     r"(?:\s+\((.*)\))?\s*$")
TEST_FAILED = re.compile(r"TEST FAILED")
ASSERTION_FAILED = re.compile(r"assertion \S+ failed")
WATCHDOG = re.compile(r"watchdog", re.IGNORECASE)
WALL_TIME = "wall-time limit reached"

# Outcomes counted as passed, and those counted neither way
PASSED = ("killed",)
SETTLED = ("waived", "equivalent")


def read_test_lines(list_paths):
    """Map each test name of the lists to the fields of its line."""
    tests = {}
    for list_path in list_paths:
        with open(list_path, encoding="utf-8") as handle:
            for line in handle:
                text = line.split("#", 1)[0].strip()
                if text:
                    fields = text.split()
                    tests[fields[0]] = fields
    return tests


def read_baseline(path):
    """Map each test of a results file of the test runner to whether its run passed."""
    verdicts = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 2 and not fields[0].endswith(".verilator"):
                verdicts[fields[0]] = fields[1] in ("PASS", "KNOWN-PASS")
    return verdicts


def one_line_list(fields):
    """Return the list line of a test as one mutant run uses it."""
    kept = fields[:5] + ["req"] + [f for f in fields[6:] if f != "sim=verilator"]
    return " ".join(kept) + "\n"


def lint_command(fields):
    """Return the elaboration command that tells whether a copy builds."""
    build, top, tb_list = fields[1:4]
    # The stage's counter-wrap test forces one counter of the register unit's
    # array, which the simulator takes and slang refuses by default
    command = ["slang", "--quiet", "-Wno-bad-procedural-force", "-f", f"rtl/tcms_{build}.f",
               "-f", "rtl/sim_models.f", "-f", tb_list, "--top", top]
    for field in fields[6:]:
        if field.startswith("param:"):
            command += ["-G", field[len("param:"):]]
    return command


def copy_tree(source, folder):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    for name in COPIED:
        shutil.copytree(os.path.join(source, name), os.path.join(folder, name), symlinks=True)


def locate(lines, number, old):
    """Return the index of the old text at its line or uniquely nearby, or None."""
    index = number - 1
    if 0 <= index < len(lines) and lines[index].strip() == old:
        return index
    low = max(0, index - SEARCH_LINES)
    high = min(len(lines), index + SEARCH_LINES + 1)
    found = [k for k in range(low, high) if lines[k].strip() == old]
    return found[0] if len(found) == 1 else None


def apply_fault(folder, row):
    """Apply the row to the copy; return the line number used, or None if the line is gone."""
    path = os.path.join(folder, row["file"])
    if not os.path.exists(path):
        return None
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = locate(lines, int(row["line"]), row["old"])
    if index is None:
        return None
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return index + 1


def run_logged(command, folder, log_path, timeout):
    """Run a command in a folder into its log; write its core time to LOG.core."""
    usage = [0.0]
    with open(log_path, "w", encoding="utf-8") as log:
        deadline = time.monotonic() + (timeout if timeout else 10 ** 9)
        code = run_tests.run_command(command, log, deadline, usage, cwd=folder)
    with open(log_path + ".core", "w", encoding="utf-8") as handle:
        handle.write(f"{usage[0]:.1f}\n")
    return code


def run_test(folder, fields):
    """Build-check and run one test in a folder; return (outcome, detail, seconds, core seconds)."""
    outcome, detail, seconds = check_and_run(folder, fields)
    core = 0.0
    for log_name in ("build_check.log", "runner.log"):
        path = os.path.join(folder, log_name + ".core")
        if os.path.exists(path):
            with open(path, encoding="utf-8") as handle:
                core += float(handle.read())
    return outcome, detail, seconds, core


def check_and_run(folder, fields):
    start = time.monotonic()
    lint_log = os.path.join(folder, "build_check.log")
    code = run_logged(lint_command(fields), folder, lint_log, 600)
    if code != 0:
        return "no build", f"elaboration failed, see {lint_log}", time.monotonic() - start

    with open(os.path.join(folder, "one.list"), "w", encoding="utf-8") as handle:
        handle.write(one_line_list(fields))
    runner = [sys.executable, "dv/run_tests.py", "--list", "one.list", "--build-dir", "out",
              "--jobs", "1"]
    runner_log = os.path.join(folder, "runner.log")
    run_logged(runner, folder, runner_log, None)
    seconds = time.monotonic() - start

    verdict = None
    with open(runner_log, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            match = VERDICT.match(line.strip())
            if match:
                verdict = match
    if not verdict:
        return "error", f"no verdict from the test runner, see {runner_log}", seconds
    status, _, _, _, log_path, reason = verdict.groups()
    reason = reason or ""
    if status.endswith("PASS"):
        return "survived", "the test passed", seconds
    if reason == WALL_TIME:
        return "timeout", "wall-clock limit of the test reached", seconds
    sim_log = os.path.join(folder, log_path)
    text = ""
    if os.path.exists(sim_log):
        with open(sim_log, encoding="utf-8", errors="replace") as handle:
            text = handle.read()
    first = [m for m in (TEST_FAILED.search(text), ASSERTION_FAILED.search(text), WATCHDOG.search(text))
             if m]
    if TEST_FAILED.search(text) or ASSERTION_FAILED.search(text):
        match = min(first, key=lambda m: m.start())
        start = text.rfind("\n", 0, match.start()) + 1
        end = text.find("\n", match.start())
        return "killed", text[start:end if end >= 0 else None].strip()[:100], seconds
    return "error", f"failed without a testbench verdict ({reason}), see {sim_log}", seconds


def proof_tasks(path):
    """Return the tasks of an sby file, or [None] when it has none."""
    tasks = []
    section = None
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            text = line.split("#", 1)[0].strip()
            if text.startswith("[") and text.endswith("]"):
                section = text[1:-1]
            elif section == "tasks" and text:
                tasks.append(text.split()[0])
    return tasks or [None]


def run_proof(snapshot, folder, row):
    """Run the equivalence proof of a row on the unchanged design; return (passed, detail)."""
    proof = os.path.join(os.path.dirname(row["table"]), "proofs", row["id"] + ".sby")
    if not os.path.exists(os.path.join(snapshot, proof)):
        return False, f"the note claims equivalence but there is no {proof}"
    env = dict(os.environ, TMPDIR="/tmp")
    for task in proof_tasks(os.path.join(snapshot, proof)):
        name = "proof" + (f"_{task}" if task else "")
        command = ["sby", "-f", "-d", os.path.join(folder, name), proof] + ([task] if task else [])
        log_path = os.path.join(folder, name + ".log")
        with open(log_path, "w", encoding="utf-8") as log:
            try:
                code = subprocess.run(command, cwd=snapshot, stdout=log, stderr=subprocess.STDOUT,
                                      stdin=subprocess.DEVNULL, env=env, timeout=1800).returncode
            except subprocess.TimeoutExpired:
                code = None
        if code != 0:
            return False, f"equivalence proof {name} did not pass, see {log_path}"
    return True, f"the test passed and {proof} proved it equivalent"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", action="append", dest="tables",
                        help=f"mutant table, may be given more than once (default {mutant_table.TABLE})")
    parser.add_argument("--list", action="append", dest="lists",
                        help="test list the rows name tests from, may be given more than once "
                             "(default dv/tests.list)")
    parser.add_argument("--build-dir", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--units", default="", help="comma-separated units to run")
    parser.add_argument("--ids", default="", help="comma-separated mutant ids to run")
    parser.add_argument("--passing", action="store_true",
                        help="run the units whose tests pass on the unchanged design (the default "
                             "when no unit or id is given)")
    parser.add_argument("--baseline",
                        help="results file of the test runner, whose verdicts stand for the runs "
                             "on the unchanged design")
    parser.add_argument("--slots", help="folder of job slots shared with other runners")
    parser.add_argument("--record", action="store_true",
                        help="write outcomes and moved line numbers back into the tables")
    args = parser.parse_args()
    tables = args.tables or [mutant_table.TABLE]
    lists = args.lists or ["dv/tests.list"]
    start = time.monotonic()

    for name in ("TCMS_SIM_TEST", "TCMS_SIM_TEST_PARAM", "TCMS_SIM_TEST_INIT", "TCMS_SIM_TEST_C"):
        if name not in os.environ:
            print(f"run_mutants: {name} is not set; run the mutants through make", flush=True)
            return 1
    for path in tables + lists + ([args.baseline] if args.baseline else []):
        if not os.path.exists(path):
            print(f"run_mutants: there is no {path}", flush=True)
            return 1

    # Read every table. A row of a later table is labelled with its folder, so ids may repeat.
    rows_of = {}
    rows = []
    for number, table in enumerate(tables):
        rows_of[table] = mutant_table.read_table(table)
        prefix = "" if number == 0 else os.path.basename(os.path.dirname(os.path.abspath(table))) + "_"
        for row in rows_of[table]:
            row["table"] = table
            row["label"] = prefix + row["id"]
            rows.append(row)
        waived = [r for r in rows_of[table] if r["note"].startswith("waived:")]
        if len(waived) > MAX_WAIVED:
            print(f"run_mutants: {len(waived)} rows of {table} are waived, at most {MAX_WAIVED} may be",
                  flush=True)
            return 1
    labels = [r["label"] for r in rows]
    for label in sorted({x for x in labels if labels.count(x) > 1}):
        print(f"run_mutants: mutant {label} appears more than once", flush=True)
        return 1
    tests = read_test_lines(lists)
    unit_names = list(mutant_table.UNIT_NAMES)
    unit_names += [u for u in dict.fromkeys(r["unit"] for r in rows) if u not in unit_names]

    units = [u for u in args.units.split(",") if u]
    ids = [i for i in args.ids.split(",") if i]
    for unit in units:
        if unit not in unit_names:
            print(f"run_mutants: unknown unit {unit}", flush=True)
            return 1
    passing_mode = args.passing or not (units or ids)
    selected = [r for r in rows
                if (not units or r["unit"] in units) and (not ids or r["label"] in ids)]
    if ids and len(selected) != len(ids):
        print(f"run_mutants: unknown id among {args.ids}", flush=True)
        return 1

    # Snapshot the sources once, so edits during the run do not mix in
    build_dir = os.path.abspath(args.build_dir)
    os.makedirs(build_dir, exist_ok=True)
    snapshot = os.path.join(build_dir, "snapshot")
    copy_tree(".", snapshot)
    print(f"Copied {', '.join(COPIED)} to {snapshot}", flush=True)

    # Take each named test's verdict on the unchanged design from the test run, or run it first
    names = sorted({r["test"] for r in selected})
    baseline = {}
    missing = [n for n in names if n not in tests]
    for name in missing:
        baseline[name] = ("missing", f"{name} is not in {' '.join(lists)}")
    given = read_baseline(args.baseline) if args.baseline else {}
    for name in names:
        if name in given and name not in missing:
            ok = given[name]
            baseline[name] = ("passed" if ok else "failed",
                              "" if ok else f"it failed in the test run of {args.baseline}")
            print(f"BASELINE {'PASS' if ok else 'FAIL':4s} {name:24s} from the test run", flush=True)
    to_run = [n for n in names if n not in baseline]
    print(f"Running {len(to_run)} tests on the unchanged design", flush=True)

    def run_baseline(name):
        folder = os.path.join(build_dir, "baseline", name)
        copy_tree(snapshot, folder)
        outcome, detail, seconds, core = run_test(folder, tests[name])
        return name, outcome, detail, seconds, core

    jobs = max(1, args.jobs)
    slots = run_tests.Slots(jobs, args.slots)
    total_core = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for name, outcome, detail, seconds, core in pool.map(lambda n: slots.run(run_baseline, n),
                                                             to_run):
            total_core += core
            ok = outcome == "survived"
            reason = detail if outcome == "killed" else f"{outcome}, {detail}"
            baseline[name] = ("passed" if ok else "failed", "" if ok else reason)
            note = f"  ({baseline[name][1]})" if not ok else ""
            print(f"BASELINE {'PASS' if ok else 'FAIL':4s} {name:24s} {seconds:7.1f} s "
                  f"{core:8.1f} s core{note}", flush=True)
    for name in missing:
        print(f"BASELINE MISSING {name}: {baseline[name][1]}", flush=True)

    # Keep the units whose tests pass
    unit_ok = {}
    for row in selected:
        good = baseline[row["test"]][0] == "passed"
        unit_ok[row["unit"]] = unit_ok.get(row["unit"], True) and good
    if passing_mode:
        qualified = [u for u in unit_names if unit_ok.get(u)]
        waiting = [u for u in unit_names if u in unit_ok and not unit_ok[u]]
        print(f"Units whose tests pass: {', '.join(qualified) or 'none'}", flush=True)
        if waiting:
            print(f"Units left out because a test fails or is missing: {', '.join(waiting)}",
                  flush=True)
        selected = [r for r in selected if r["unit"] in qualified]
        if not selected:
            print("No unit qualified, so no mutant ran", flush=True)
            print("0 passed, 1 failed", flush=True)
            return 1

    # Run the mutants, each against the one test of its row
    results = {}

    def run_mutant(row):
        if baseline[row["test"]][0] != "passed":
            detail = "the test does not pass on the unchanged design: " + baseline[row["test"]][1]
            return row, "not run", detail, 0.0, 0.0, None
        folder = os.path.join(build_dir, row["label"])
        copy_tree(snapshot, folder)
        line = apply_fault(folder, row)
        if line is None:
            return row, "line gone", "old text not found at or near its line", 0.0, 0.0, None
        outcome, detail, seconds, core = run_test(folder, tests[row["test"]])
        if outcome == "survived" and row["note"].startswith("equivalent:"):
            proved, detail = run_proof(snapshot, folder, row)
            outcome = "equivalent" if proved else "survived"
        elif outcome == "survived" and row["note"].startswith("waived:"):
            outcome = "waived"
        return row, outcome, detail, seconds, core, line

    print(f"Running {len(selected)} mutants on {jobs} jobs", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(slots.run, run_mutant, r) for r in selected]
        for future in concurrent.futures.as_completed(futures):
            row, outcome, detail, seconds, core, line = future.result()
            total_core += core
            moved = f" (now line {line})" if line and line != int(row["line"]) else ""
            results[row["label"]] = (outcome, line)
            print(f"{outcome.upper():15s} {row['label']:4s} {row['unit']:10s} "
                  f"{row['file']}:{row['line']}{moved} {row['test']} {seconds:6.1f} s "
                  f"{core:7.1f} s core  [{row['operator']}] {detail}", flush=True)

    counts = {}
    for outcome, _ in results.values():
        counts[outcome] = counts.get(outcome, 0) + 1
    passed = sum(counts.get(o, 0) for o in PASSED)
    settled = sum(counts.get(o, 0) for o in SETTLED)
    failed = len(results) - passed - settled
    print("Outcomes: " + ", ".join(f"{n} {o}" for o, n in sorted(counts.items())), flush=True)
    if settled:
        print(f"Waived or proved equivalent, counted neither way: {settled}", flush=True)
    print(f"Mutant wall time {time.monotonic() - start:.0f} s, core time of the test runs "
          f"{total_core:.0f} s", flush=True)

    if args.record:
        for table, table_rows in rows_of.items():
            for row in table_rows:
                if row["label"] in results and results[row["label"]][0] != "not run":
                    outcome, line = results[row["label"]]
                    row["outcome"] = outcome
                    if line:
                        row["line"] = str(line)
            mutant_table.write_table(table_rows, table)
            print(f"Recorded the outcomes of {table}", flush=True)

    print(f"{passed} passed, {failed} failed", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
