#!/usr/bin/env python3
"""Mutant runner"""

import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import draw  # noqa: E402

BUILD = os.path.join("build", "mutants")


def set_build(folder):
    global BUILD
    BUILD = folder


def copy_tree(folder):
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    for name in ("rtl", "dv", "formal"):
        shutil.copytree(name, os.path.join(folder, name), symlinks=True,
                        ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))

    # Share the generated test cases
    cases = os.path.abspath(os.path.join("build", "cases"))
    if os.path.isdir(cases):
        os.makedirs(os.path.join(folder, "build"), exist_ok=True)
        os.symlink(cases, os.path.join(folder, "build", "cases"))


def cell_lines(text):
    """Lines of an old or new cell; a row that changes adjacent lines joins them with a literal \\n"""
    return [line.strip() for line in text.split("\\n")]


def find_line(path, number, old):
    """Return the index of the line holding the old text, or of the first of its lines, or None if it is gone"""
    with open(path) as f:
        lines = f.read().splitlines(keepends=True)
    block = cell_lines(old)

    def matches(index):
        return index + len(block) <= len(lines) and all(
            lines[index + k].strip() == text for k, text in enumerate(block))

    if 0 < number <= len(lines) and matches(number - 1):
        return lines, number - 1
    same = [index for index in range(len(lines)) if matches(index)]
    if len(same) == 1:
        return lines, same[0]
    return lines, None


def apply_row(row, folder):
    path = os.path.join(folder, row["file"])
    if not os.path.exists(path):
        return None
    lines, index = find_line(path, int(row["line"]), row["old"])
    if index is None:
        return None
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    ending = "\n" if text.endswith("\n") else ""
    count = len(cell_lines(row["old"]))
    lines[index:index + count] = [indent + line + ending for line in row["new"].split("\\n")]
    with open(path, "w") as f:
        f.writelines(lines)
    return index + 1


def test_entry(name, folder):
    lists = glob.glob(os.path.join(folder, "dv", "unit", "*", "test.list"))
    lists += glob.glob(os.path.join(folder, "dv", "top", "test.list"))
    for listing in sorted(lists):
        with open(listing) as f:
            for line in f:
                words = line.split("#", 1)[0].split()
                if words and words[0] == name:
                    files = os.path.join(os.path.dirname(listing), "files.f")
                    return os.path.relpath(files, folder), words[1]
    return None


def elaborate(test, folder, timeout):
    """Return the error lines of slang on a tree, or a one-line problem"""
    entry = test_entry(test, folder)
    if entry is None:
        return None, f"test {test} is in no test.list"
    files, top = entry
    try:
        result = subprocess.run(["slang", "-q", "--top", top, "-f", files], cwd=folder,
                                capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return None, "elaboration timed out"
    if result.returncode == 0:
        return [], None
    output = (result.stdout + result.stderr).strip().splitlines()
    errors = [line for line in output if re.search(r": error: ", line)]
    if not errors:
        return None, output[0] if output else f"slang exit code {result.returncode}"
    return errors, None


BASE_ERRORS = {}


def build_check(test, folder, timeout):
    """Elaborate the mutant with slang, so a bad edit is never counted as a kill"""
    errors, problem = elaborate(test, folder, timeout)
    if problem or not errors:
        return problem

    # Count only errors that the tree without the fault does not give, since
    # some testbenches write RAM models from outside and slang refuses that
    if test not in BASE_ERRORS:
        BASE_ERRORS[test] = elaborate(test, ".", timeout)
    base, base_problem = BASE_ERRORS[test]
    if base_problem:
        return f"{errors[0]} (without the fault: {base_problem})"
    new = [line for line in errors if line not in base]
    return new[0] if new else None


def run_test(test, folder, sim, timeout):
    """Run one test in a tree and return (outcome, detail)"""
    command = [sys.executable, os.path.join("dv", "run_tests.py"), "--sim", sim, "-j", "1",
               "--timeout", str(timeout), "--only", test]
    try:
        result = subprocess.run(command, cwd=folder, capture_output=True, text=True,
                                timeout=timeout + 60)
    except subprocess.TimeoutExpired:
        return "timeout", f"runner passed {timeout + 60} s"
    for line in result.stdout.splitlines():
        words = line.split(None, 1)
        if not words or words[0] not in ("PASS", "FAIL", "KNOWN"):
            continue
        detail = words[1].split(":", 1)[1].strip() if ":" in words[1] else ""
        if words[0] == "PASS":
            return "passed", ""
        if words[0] == "KNOWN":
            return "known", detail
        if re.search(r"timed out after|stopped with a log over", detail):
            return "timeout", detail
        return "failed", detail
    output = (result.stdout + result.stderr).strip().splitlines()
    return "error", output[-1] if output else f"runner exit code {result.returncode}"


def reuse_baseline(test, folder):
    """The verdict of a test in a run of make test newer than every source, or None"""
    if not folder:
        return None
    path = os.path.join(folder, test, "verdict.txt")
    if not os.path.exists(path):
        return None
    stamp = os.path.getmtime(path)
    for top in ("rtl", "dv", "formal"):
        for where, folders, names in os.walk(top):
            folders[:] = [name for name in folders if name != "__pycache__"]
            if any(os.path.getmtime(os.path.join(where, name)) > stamp for name in names):
                return None
    with open(path) as f:
        verdict = f.read().strip()
    if verdict == "PASS":
        return "passed", f"from {path}"
    return "failed", f"{verdict}, from {path}"


def proof_file(row):
    """Return the equivalence proof named in the waived column, or None"""
    if row["waived"].startswith("equivalent: "):
        return row["waived"][len("equivalent: "):].strip()
    return None


def run_proof(row, proof, folder, timeout):
    """Prove the mutant equal to the design with eqy, so the row counts as equivalent"""
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)

    # Lay out the design as gold and the mutant as gate, both at the formal
    # sizes and then at the proof's own sizes where it has a _sizes.sed file
    scripts = [os.path.join("formal", "small_sizes.sed")]
    sizes = os.path.splitext(proof)[0] + "_sizes.sed"
    if os.path.isfile(sizes):
        scripts.append(sizes)
    with open(os.path.join("rtl", "pkg", "txd_pkg.sv")) as f:
        package = f.read()
    for script in scripts:
        result = subprocess.run(["sed", "-f", script], input=package, capture_output=True, text=True)
        if result.returncode != 0 or result.stdout == package:
            return "proof failed", f"{script} did not apply"
        package = result.stdout
    for side in ("gold", "gate"):
        copy_tree(os.path.join(folder, side))
        os.makedirs(os.path.join(folder, side, "pkg"))
        with open(os.path.join(folder, side, "pkg", "txd_pkg.sv"), "w") as f:
            f.write(package)
    if apply_row(row, os.path.join(folder, "gate")) is None:
        return "gone", "old text not found"
    if not os.path.isfile(proof):
        return "proof failed", f"no proof file {proof}"

    # Run the proof and fail the row on anything short of a full pass
    command = ["eqy", "-f", os.path.abspath(proof), "-d", "proof", "-j", "2"]
    try:
        result = subprocess.run(command, cwd=folder, capture_output=True, text=True, timeout=timeout)
    except FileNotFoundError:
        return "proof failed", "eqy is not installed"
    except subprocess.TimeoutExpired:
        return "proof failed", f"eqy passed {timeout:.0f} s"
    with open(os.path.join(folder, "eqy.log"), "w") as f:
        f.write(result.stdout + result.stderr)
    if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
        return "equivalent", proof
    return "proof failed", f"{proof} did not pass; {os.path.join(folder, 'eqy.log')}"


def run_row(row, sim, timeout, baseline):
    start = time.monotonic()
    proof = proof_file(row)
    if proof:
        folder = os.path.join(BUILD, f"{row['id']}-proof")
        status, reason = run_proof(row, proof, folder, max(timeout, 1800))
        return row, status, reason, time.monotonic() - start
    folder = os.path.join(BUILD, f"{row['id']}-{row['test']}")
    copy_tree(folder)

    # Plant the fault
    where = apply_row(row, folder)
    if where is None:
        return row, "gone", "old text not found", 0.0
    detail = f"line {where}" if str(where) != row["line"] else ""
    problem = build_check(row["test"], folder, timeout)
    if problem:
        return row, "build error", problem, time.monotonic() - start

    # Run the row's test
    if baseline.get(row["test"]) != "passed":
        return row, "no baseline", f"{row['test']} fails without the mutant", 0.0
    outcome, reason = run_test(row["test"], folder, sim, timeout)
    reason = re.sub(r"; (build/test/\S+)$", lambda match: "; " + os.path.join(folder, match.group(1)), reason)
    status = {"failed": "killed", "passed": "survived", "timeout": "time-out",
              "known": "known failing", "error": "runner error"}[outcome]
    if status == "survived" and row["waived"]:
        status = "waived"
    if detail:
        reason = f"{reason} (moved to {detail})".strip()
    return row, status, reason, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True, help="simulator command with {files} {top} {seed} {args} {dir}")
    parser.add_argument("--table", default=draw.TABLE)
    parser.add_argument("--ci", action="store_true", help="run only the rows in CI, by unit or by id")
    parser.add_argument("--rows", nargs="+", metavar="ID", help="run only these rows")
    parser.add_argument("-j", type=int, default=4, help="mutants run at once")
    parser.add_argument("--timeout", type=float, default=600, help="wall seconds per test")
    parser.add_argument("--keep", action="store_true", help="keep the mutant trees")
    parser.add_argument("--test", help="run the rows against this test instead of their own")
    parser.add_argument("--build", default=BUILD, help="folder for the mutant trees")
    parser.add_argument("--baseline-from", metavar="DIR",
                        help="take each test's result without a mutant from a finished run of make test in DIR")
    options = parser.parse_args()
    os.chdir(ROOT)
    set_build(options.build)

    # Select rows
    header, rows = draw.read_table(options.table)
    if not rows:
        sys.exit(f"no rows in {options.table}")
    waived = [row for row in rows if row["waived"] and not proof_file(row)]
    if len(waived) > 2:
        sys.exit(f"{len(waived)} rows waived, at most 2 may be")
    for row in waived:
        if not row["waived"].startswith("waived: ") or len(row["waived"]) < 20:
            sys.exit(f"{row['id']}: a waiver reads 'waived: REASON'")
    if options.ci:
        units = (draw.header_value(header, "ci") or "").split()
        extra = (draw.header_value(header, "ci rows") or "").split()
        rows = [row for row in rows if row["unit"] in units or row["id"] in extra]
    if options.rows:
        missing = set(options.rows) - {row["id"] for row in rows}
        if missing:
            sys.exit("no such row: " + " ".join(sorted(missing)))
        rows = [row for row in rows if row["id"] in options.rows]
    if options.test:
        rows = [dict(row, test=options.test) for row in rows]
    print(f"running {len(rows)} mutants, {options.j} at a time")

    # Check that each test passes without a mutant
    baseline = {}
    tests = sorted({row["test"] for row in rows if not proof_file(row)})

    def check(test):
        reused = reuse_baseline(test, options.baseline_from)
        if reused is not None:
            return reused
        base = os.path.join(BUILD, f"base-{test}")
        copy_tree(base)
        return run_test(test, base, options.sim, options.timeout)

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.j)) as pool:
        for test, (outcome, reason) in zip(tests, pool.map(check, tests)):
            baseline[test] = outcome
            print(f"baseline {test}: {outcome}{': ' + reason if reason else ''}", flush=True)

    # Run every mutant
    counts = {}
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.j)) as pool:
        jobs = [pool.submit(run_row, row, options.sim, options.timeout, baseline) for row in rows]
        for job in concurrent.futures.as_completed(jobs):
            row, status, reason, seconds = job.result()
            counts[status] = counts.get(status, 0) + 1
            results.append((row, status, reason))
            print(f"{row['id']} {status:13} {row['file']}:{row['line']} {row['operator']}, "
                  f"{row['test']} ({seconds:.1f} s){': ' + reason if reason else ''}", flush=True)
            if not options.keep and status in ("killed", "waived", "equivalent"):
                shutil.rmtree(os.path.join(BUILD, f"{row['id']}-{row['test']}"), ignore_errors=True)
                shutil.rmtree(os.path.join(BUILD, f"{row['id']}-proof"), ignore_errors=True)

    # Report
    for status in ("build error", "gone"):
        for row, got, reason in sorted(results, key=lambda item: item[0]["id"]):
            if got == status:
                print(f"{row['id']}: {status}, so the row leaves the table")
    others = ", ".join(f"{count} {status}" for status, count in sorted(counts.items())
                       if status not in ("killed", "survived"))
    print(f"{counts.get('killed', 0)} killed, {counts.get('survived', 0)} survived"
          + (f" ({others})" if others else ""))
    not_killed = sum(count for status, count in counts.items()
                     if status not in ("killed", "waived", "equivalent"))
    return 1 if not_killed else 0


if __name__ == "__main__":
    sys.exit(main())
