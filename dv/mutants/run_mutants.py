#!/usr/bin/env python3
"""Run the mutant table."""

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

VERDICT = re.compile(r"^(PASS|FAIL|KNOWN-PASS|KNOWN-FAIL)\s+(\S+)\s+([\d.]+) s\s+(\S+)(?:\s+\((.*)\))?\s*$")
TEST_FAILED = re.compile(r"TEST FAILED")
ASSERTION_FAILED = re.compile(r"assertion \S+ failed")
WATCHDOG = re.compile(r"watchdog", re.IGNORECASE)
WALL_TIME = "wall-time limit reached"

# Outcomes counted as passed, and those counted neither way
PASSED = ("killed",)
SETTLED = ("waived", "equivalent")


def read_test_lines(list_path):
    """Map each test name of the list to the fields of its line."""
    tests = {}
    with open(list_path, encoding="utf-8") as handle:
        for line in handle:
            text = line.split("#", 1)[0].strip()
            if text:
                fields = text.split()
                tests[fields[0]] = fields
    return tests


def one_line_list(fields):
    """Return the list line of a test as one mutant run uses it."""
    kept = fields[:5] + ["req"] + [f for f in fields[6:] if f != "sim=verilator"]
    return " ".join(kept) + "\n"


def lint_command(fields):
    """Return the elaboration command that tells whether a copy builds."""
    build, top, tb_list = fields[1:4]
    command = ["slang", "--quiet", "-f", f"rtl/tcms_{build}.f", "-f", "rtl/sim_models.f",
               "-f", tb_list, "--top", top]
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
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("$ " + " ".join(shlex.quote(c) for c in command) + "\n")
        log.flush()
        try:
            return subprocess.run(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return None


def run_test(folder, fields):
    """Build-check and run one test in a folder; return (outcome, detail, seconds)."""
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
    status, _, _, log_path, reason = verdict.groups()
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
    proof = os.path.join("dv", "mutants", "proofs", row["id"] + ".sby")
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
    parser.add_argument("--table", default=mutant_table.TABLE)
    parser.add_argument("--list", default="dv/tests.list", help="test list the rows name tests from")
    parser.add_argument("--build-dir", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--units", default="", help="comma-separated units to run")
    parser.add_argument("--ids", default="", help="comma-separated mutant ids to run")
    parser.add_argument("--passing", action="store_true",
                        help="run the units whose tests pass on the unchanged design (the default "
                             "when no unit or id is given)")
    parser.add_argument("--slots", help="folder of job slots shared with other runners")
    parser.add_argument("--record", action="store_true",
                        help="write outcomes and moved line numbers back into the table")
    args = parser.parse_args()

    for name in ("TCMS_SIM_TEST", "TCMS_SIM_TEST_PARAM", "TCMS_SIM_TEST_INIT", "TCMS_SIM_TEST_C"):
        if name not in os.environ:
            print(f"run_mutants: {name} is not set; run the mutants through make", flush=True)
            return 1
    if not os.path.exists(args.table):
        print(f"run_mutants: there is no mutant table {args.table}", flush=True)
        return 1

    rows = mutant_table.read_table(args.table)
    tests = read_test_lines(args.list)
    waived = [r for r in rows if r["note"].startswith("waived:")]
    if len(waived) > MAX_WAIVED:
        print(f"run_mutants: {len(waived)} rows are waived, at most {MAX_WAIVED} may be", flush=True)
        return 1

    units = [u for u in args.units.split(",") if u]
    ids = [i for i in args.ids.split(",") if i]
    for unit in units:
        if unit not in mutant_table.UNIT_NAMES:
            print(f"run_mutants: unknown unit {unit}", flush=True)
            return 1
    passing_mode = args.passing or not (units or ids)
    selected = [r for r in rows
                if (not units or r["unit"] in units) and (not ids or r["id"] in ids)]
    if ids and len(selected) != len(ids):
        print(f"run_mutants: unknown id among {args.ids}", flush=True)
        return 1

    # Snapshot the sources once, so edits during the run do not mix in
    build_dir = os.path.abspath(args.build_dir)
    os.makedirs(build_dir, exist_ok=True)
    snapshot = os.path.join(build_dir, "snapshot")
    copy_tree(".", snapshot)
    print(f"Copied {', '.join(COPIED)} to {snapshot}", flush=True)

    # Run every named test on the unchanged design first
    names = sorted({r["test"] for r in selected})
    baseline = {}
    missing = [n for n in names if n not in tests]
    for name in missing:
        baseline[name] = ("missing", f"{name} is not in {args.list}")
    print(f"Running {len(names) - len(missing)} tests on the unchanged design", flush=True)

    def run_baseline(name):
        folder = os.path.join(build_dir, "baseline", name)
        copy_tree(snapshot, folder)
        outcome, detail, seconds = run_test(folder, tests[name])
        return name, outcome, detail, seconds

    jobs = max(1, args.jobs)
    slots = run_tests.Slots(jobs, args.slots)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for name, outcome, detail, seconds in pool.map(lambda n: slots.run(run_baseline, n),
                                                       [n for n in names if n not in missing]):
            ok = outcome == "survived"
            reason = detail if outcome == "killed" else f"{outcome}, {detail}"
            baseline[name] = ("passed" if ok else "failed", "" if ok else reason)
            note = f"  ({baseline[name][1]})" if not ok else ""
            print(f"BASELINE {'PASS' if ok else 'FAIL':4s} {name:24s} {seconds:7.1f} s{note}", flush=True)
    for name in missing:
        print(f"BASELINE MISSING {name}: {baseline[name][1]}", flush=True)

    # Keep the units whose tests pass
    unit_ok = {}
    for row in selected:
        good = baseline[row["test"]][0] == "passed"
        unit_ok[row["unit"]] = unit_ok.get(row["unit"], True) and good
    if passing_mode:
        qualified = [u for u in mutant_table.UNIT_NAMES if unit_ok.get(u)]
        waiting = [u for u in mutant_table.UNIT_NAMES if u in unit_ok and not unit_ok[u]]
        print(f"Units whose tests pass: {', '.join(qualified) or 'none'}", flush=True)
        if waiting:
            print(f"Units left out because a test fails or is missing: {', '.join(waiting)}",
                  flush=True)
        selected = [r for r in selected if r["unit"] in qualified]
        if not selected:
            print("No unit qualified, so no mutant ran", flush=True)
            print("0 passed, 1 failed", flush=True)
            return 1

    # Run the mutants
    results = {}

    def run_mutant(row):
        if baseline[row["test"]][0] != "passed":
            detail = "the test does not pass on the unchanged design: " + baseline[row["test"]][1]
            return row, "not run", detail, 0.0, None
        folder = os.path.join(build_dir, row["id"])
        copy_tree(snapshot, folder)
        line = apply_fault(folder, row)
        if line is None:
            return row, "line gone", "old text not found at or near its line", 0.0, None
        outcome, detail, seconds = run_test(folder, tests[row["test"]])
        if outcome == "survived" and row["note"].startswith("equivalent:"):
            proved, detail = run_proof(snapshot, folder, row)
            outcome = "equivalent" if proved else "survived"
        elif outcome == "survived" and row["note"].startswith("waived:"):
            outcome = "waived"
        return row, outcome, detail, seconds, line

    print(f"Running {len(selected)} mutants on {jobs} jobs", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(slots.run, run_mutant, r) for r in selected]
        for future in concurrent.futures.as_completed(futures):
            row, outcome, detail, seconds, line = future.result()
            moved = f" (now line {line})" if line and line != int(row["line"]) else ""
            results[row["id"]] = (outcome, line)
            print(f"{outcome.upper():15s} {row['id']:4s} {row['unit']:10s} "
                  f"{row['file']}:{row['line']}{moved} {row['test']} {seconds:6.1f} s  "
                  f"[{row['operator']}] {detail}", flush=True)

    counts = {}
    for outcome, _ in results.values():
        counts[outcome] = counts.get(outcome, 0) + 1
    passed = sum(counts.get(o, 0) for o in PASSED)
    settled = sum(counts.get(o, 0) for o in SETTLED)
    failed = len(results) - passed - settled
    print("Outcomes: " + ", ".join(f"{n} {o}" for o, n in sorted(counts.items())), flush=True)
    if settled:
        print(f"Waived or proved equivalent, counted neither way: {settled}", flush=True)

    if args.record:
        for row in rows:
            if row["id"] in results and results[row["id"]][0] != "not run":
                outcome, line = results[row["id"]]
                row["outcome"] = outcome
                if line:
                    row["line"] = str(line)
        mutant_table.write_table(rows, args.table)
        print(f"Recorded {len(results)} outcomes in {args.table}", flush=True)

    print(f"{passed} passed, {failed} failed", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
