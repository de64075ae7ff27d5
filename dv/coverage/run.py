#!/usr/bin/env python3
"""Coverage runner"""

import argparse
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.dirname(HERE))
import run_tests  # noqa: E402

BUILD = os.path.join("build", "coverage")
TARGET = 90.0
TB_FOLDERS = ("dv/",)

# Cover modules and the RTL module each one binds to
COVER_FILES = ["dv/coverage/txd_cover_pkg.sv"]
BINDS = {
    "txd_mshr": ["dv/coverage/txd_cover_mshr.sv", "dv/coverage/bind_txd_mshr.sv"],
    "txd_l1_bank": ["dv/coverage/txd_cover_l1_bank.sv", "dv/coverage/bind_txd_l1_bank.sv"],
    "txd_cluster": ["dv/coverage/txd_cover_cluster.sv", "dv/coverage/bind_txd_cluster.sv"],
    "txd_core": ["dv/coverage/txd_cover_core.sv", "dv/coverage/bind_txd_core.sv"],
    "txd_payload_buf": ["dv/coverage/txd_cover_payload_buf.sv", "dv/coverage/bind_txd_payload_buf.sv"],
}

# Options of single testbenches. Verilator unrolls the lane and bank loops of the
# transition pipeline testbench's checks into every inlined call and runs out of
# memory, so that testbench is built with its loops kept as loops.
TB_OPTIONS = {
    "tb_xpipe": ["--unroll-count", "1", "--unroll-stmts", "1"],
}


def log(message):
    print(message, flush=True)


# Test selection and builds

def read_selection(path):
    return [words[0] for _, words in run_tests.read_lines(path)]


def expand_files(path, seen=None):
    """Source files of a file list, following -f"""
    seen = seen if seen is not None else set()
    files = []
    for _, words in run_tests.read_lines(path):
        if words[0] == "-f" and len(words) > 1:
            files += expand_files(words[1], seen)
        elif not words[0].startswith(("+", "-")) and words[0] not in seen:
            seen.add(words[0])
            files.append(words[0])
    return files


def module_names(files):
    names = set()
    for path in files:
        with open(path, errors="replace") as f:
            names.update(re.findall(r"^\s*module\s+(\w+)", f.read(), re.M))
    return names


def build_key(test):
    return (test["top"], test["files"], tuple(arg for arg in test["args"] if arg.startswith("+define+")))


def build_name(key):
    top, files, defines = key
    name = top
    if files != os.path.join(os.path.dirname(files), "files.f") or "top/files_" in files:
        name += "-" + os.path.splitext(os.path.basename(files))[0]
    for define in defines:
        name += "-" + define[len("+define+"):].replace("=", "_").lower()
    return name


def newest_source(files, extra):
    newest = 0.0
    for path in expand_files(files) + extra + [files]:
        if os.path.exists(path):
            newest = max(newest, os.path.getmtime(path))
    return newest


def build_command(key, jobs, opt):
    top, files, defines = key
    folder = os.path.join(BUILD, "obj", build_name(key))
    binds = module_names(expand_files(files))
    extra = []
    for module, sources in BINDS.items():
        if module in binds:
            extra += sources
    if extra:
        extra = COVER_FILES + extra
    config = os.path.join("dv", "coverage", "coverage.vlt")
    # Optimize only the code that runs every cycle. The constructors, which hold the
    # coverage declarations, stay at Verilator's default of no optimization.
    words = ["verilator", "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
             "--timescale", "1ns/1ps", "--threads", "1", "-j", str(jobs), "--output-groups", str(4 * jobs),
             "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module", top, "-Mdir", folder,
             "-MAKEFLAGS", f"OPT_FAST={opt}", "-MAKEFLAGS", f"OPT_GLOBAL={opt}"]
    words += TB_OPTIONS.get(top, []) + [config, "-f", files] + list(defines) + extra
    return words, folder, extra + [config]


def stamp_path(key):
    """The command of a build's last image, kept beside its object folder, which may be deleted"""
    return os.path.join(BUILD, "obj", build_name(key) + ".command")


def same_image(key, opt):
    """True when the last image of a build had the sources and command of this call"""
    top, files, _ = key
    words, _, extra = build_command(key, 1, opt)
    stamp = stamp_path(key)
    if not os.path.exists(stamp):
        return False
    with open(stamp) as f:
        same = f.read() == stamp_text(words)
    return same and os.path.getmtime(stamp) > newest_source(files, extra)


def reusable(key, opt):
    """The image of a build whose sources and command are unchanged, or None"""
    top = key[0]
    binary = os.path.join(BUILD, "obj", build_name(key), "V" + top)
    if os.path.exists(binary) and same_image(key, opt):
        return binary
    return None


def stamp_text(words):
    """The build command without its job count, which does not change the image"""
    words = list(words)
    for option in ("-j", "--output-groups"):
        index = words.index(option)
        del words[index:index + 2]
    return shlex.join(words)


def build(key, jobs, opt):
    """Build a testbench, or reuse its image when the sources and command are unchanged"""
    top, files, _ = key
    words, folder, extra = build_command(key, jobs, opt)
    log_path = folder + ".log"
    binary = os.path.join(folder, "V" + top)
    stamp = stamp_path(key)
    if reusable(key, opt):
        return binary, log_path, 0.0, 0.0
    shutil.rmtree(folder, ignore_errors=True)
    if os.path.exists(stamp):
        os.remove(stamp)
    os.makedirs(folder)
    start = time.monotonic()
    with open(log_path, "w") as out:
        out.write("# " + shlex.join(words) + "\n")
        out.flush()
        process = subprocess.Popen(words, stdin=subprocess.DEVNULL, stdout=out, stderr=subprocess.STDOUT)
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
    seconds = time.monotonic() - start
    cpu = usage.ru_utime + usage.ru_stime
    if process.returncode != 0 or not os.path.exists(binary):
        return None, log_path, seconds, cpu
    with open(stamp, "w") as f:
        f.write(stamp_text(words))
    return binary, log_path, seconds, cpu


def read_waivers(path):
    """Waived assertions, each with the instances it covers and its reason"""
    waivers = {}
    if os.path.exists(path):
        with open(path) as f:
            for number, line in enumerate(f, 1):
                if not line.strip() or line.startswith("#"):
                    continue
                columns = line.rstrip("\n").split("\t")
                if len(columns) != 3 or columns[1] not in ("after-first", "all") or not columns[2].strip():
                    raise ValueError(f"{path}:{number}: expected ASSERTION, INSTANCES (after-first or all) "
                                     "and REASON separated by tabs")
                waivers[columns[0]] = (columns[1], columns[2])
    return waivers


def past_first_iteration(path):
    """True when an assertion sits in a generate iteration other than the first of its module"""
    scopes = path.split(".")[:-1]
    indices = []
    while scopes and re.fullmatch(r"g_\w+\[\d+\]", scopes[-1]):
        indices.append(int(scopes.pop()[:-1].rsplit("[", 1)[1]))
    return any(indices)


def waived_failure(line, waivers):
    """The failure of a line as (assertion, instances, scope) when a waiver covers it, or None"""
    match = re.search(r"Assertion failed in (\S*\.(\w+)):", line)
    if not match:
        return None
    instances = waivers.get(match.group(2), (None,))[0]
    if instances == "all" or (instances == "after-first" and past_first_iteration(match.group(1))):
        return match.group(2), instances, match.group(1)
    return None


SET_ASIDE = re.compile(r"waived (\d+) failures of (\w+) \((after-first|all)\)")


def coverage_verdict(returncode, log_path, waivers, waived):
    """The test runner's verdict, after failures of waived assertions are set aside"""
    with open(log_path, errors="replace") as f:
        next(f, None)
        for line in f:
            # Count the failures that the run set aside, while their waiver still covers them
            match = SET_ASIDE.match(line)
            if match:
                count, name, instances = int(match.group(1)), match.group(2), match.group(3)
                if waivers.get(name, (None,))[0] not in (instances, "all"):
                    return f"{count} failures of {name} were set aside by a waiver that has changed"
                waived[name] = waived.get(name, 0) + count
                continue

            # Waive a listed assertion in the instances that its line names
            failure = waived_failure(line, waivers)
            if failure:
                waived[failure[0]] = waived.get(failure[0], 0) + 1
            elif "%Error" in line:
                return line.strip()
    return run_tests.verdict(returncode, log_path)


def run_words(test, binary):
    data = os.path.join(BUILD, "runs", test["name"], "coverage.dat")
    args = [arg for arg in test["args"] if not arg.startswith("+define+")]
    return [binary, f"+verilator+seed+{test['seed']}", f"+verilator+coverage+file+{data}",
            "+verilator+error+limit+1000000000"] + args


def kept(test, binary, built):
    """True when an earlier run passed with the same image and command and left its data"""
    folder = os.path.join(BUILD, "runs", test["name"])
    paths = [os.path.join(folder, name) for name in ("verdict.txt", "coverage.dat", "sim.log")]
    if not all(os.path.exists(path) for path in paths):
        return False
    with open(paths[0]) as f:
        passed = f.read().strip() == "PASS"
    with open(paths[2], errors="replace") as f:
        same = f.readline() == "# " + shlex.join(run_words(test, binary)) + "\n"
    return passed and same and os.path.getmtime(paths[1]) > built


def run(test, binary, timeout, waivers, waived):
    folder = os.path.join(BUILD, "runs", test["name"])
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    log_path = os.path.join(folder, "sim.log")
    data = os.path.join(folder, "coverage.dat")
    words = run_words(test, binary)
    start = time.monotonic()
    with open(log_path, "w", buffering=1) as out:
        out.write("# " + shlex.join(words) + "\n")
        process = subprocess.Popen(words, stdin=subprocess.DEVNULL, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT)
        expired = threading.Event()
        timer = threading.Timer(timeout, lambda: (expired.set(), process.kill()))
        timer.start()

        # Count the failures of waived assertions in place of logging them, because they come
        # every cycle from dozens of instances and make logs of gigabytes
        set_aside = {}
        for raw in process.stdout:
            line = raw.decode(errors="replace")
            failure = waived_failure(line, waivers) if "Assertion failed in" in line else None
            if failure is None:
                out.write(line)
            elif failure[:2] in set_aside:
                set_aside[failure[:2]][0] += 1
            else:
                set_aside[failure[:2]] = [1, line.split("]", 1)[0].lstrip("["), failure[2]]
        returncode = process.wait()
        timer.cancel()
        for (name, instances), (count, first_time, first_scope) in sorted(set_aside.items()):
            out.write(f"waived {count} failures of {name} ({instances}), the first at {first_time} in {first_scope}\n")
    if expired.is_set():
        return f"timed out after {timeout:.0f} s", log_path, None, time.monotonic() - start
    with open(os.path.join(folder, "exit_code.txt"), "w") as f:
        f.write(f"{returncode}\n")
    reason = judge(folder, returncode, waivers, waived)
    return reason, log_path, data, time.monotonic() - start


def judge(folder, returncode, waivers, waived):
    """Write the verdict of a finished run from its log, exit code and data"""
    reason = coverage_verdict(returncode, os.path.join(folder, "sim.log"), waivers, waived)
    if reason is None and not os.path.exists(os.path.join(folder, "coverage.dat")):
        reason = "no coverage data written"
    with open(os.path.join(folder, "verdict.txt"), "w") as f:
        f.write("PASS\n" if reason is None else reason + "\n")
    return reason


# Coverage data

def parse_points(path):
    """Points of a coverage file as (fields, count)"""
    points = []
    with open(path, errors="replace") as f:
        for number, line in enumerate(f, 1):
            if not line.startswith("C "):
                continue
            match = re.match(r"C '(.*)' (\d+)\s*$", line)
            if not match:
                raise ValueError(f"{path}:{number}: unreadable coverage line")
            fields = {}
            for item in match.group(1).split("\x01"):
                key, _, value = item.partition("\x02")
                if key:
                    fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def read_exclusions(path):
    """Exclusions as dicts of file, kind, text and reason"""
    rules = []
    with open(path) as f:
        for number, line in enumerate(f, 1):
            if not line.strip() or line.startswith("#"):
                continue
            columns = line.rstrip("\n").split("\t")
            if len(columns) != 4 or not columns[3].strip():
                raise ValueError(f"{path}:{number}: expected FILE, KIND, TEXT and REASON separated by tabs")
            if columns[1] not in ("synthesis-off", "function", "line", "branch", "all"):
                raise ValueError(f"{path}:{number}: unknown kind {columns[1]}")
            rules.append(dict(file=columns[0], kind=columns[1], text=columns[2].strip(),
                              reason=columns[3].strip(), where=f"{path}:{number}", lines=set()))
    return rules


def synthesis_off_lines(path):
    """Lines inside `ifndef SYNTHESIS blocks, which hold assertion support only"""
    lines = set()
    depth = 0
    inside = 0
    with open(path, errors="replace") as f:
        for number, text in enumerate(f, 1):
            word = text.strip()
            if word.startswith("`ifndef SYNTHESIS"):
                if not inside:
                    inside = depth + 1
                depth += 1
            elif word.startswith(("`ifdef", "`ifndef")):
                depth += 1
            elif word.startswith("`endif"):
                if inside == depth:
                    inside = 0
                depth -= 1
            if inside:
                lines.add(number)
    return lines


def function_lines(path, header):
    """Lines of the function that begins with a header line, through its endfunction"""
    lines = set()
    inside = False
    with open(path, errors="replace") as f:
        for number, text in enumerate(f, 1):
            if text.strip() == header:
                inside = True
            if inside:
                lines.add(number)
                if text.strip().startswith("endfunction"):
                    inside = False
    return lines


def resolve_exclusions(rules, files):
    """Find the source lines of every rule; a rule that matches nothing is an error"""
    errors = []
    for rule in rules:
        targets = [rule["file"]] if rule["file"] != "*" else files
        for path in targets:
            if not os.path.exists(path):
                continue
            if rule["kind"] == "synthesis-off":
                found = synthesis_off_lines(path)
            elif rule["kind"] == "function":
                found = function_lines(path, rule["text"])
            else:
                with open(path, errors="replace") as f:
                    found = {n for n, text in enumerate(f, 1) if text.strip() == rule["text"]}
            rule["lines"].update((path, n) for n in found)
        if not rule["lines"]:
            errors.append(f"{rule['where']}: exclusion matches no line of {rule['file']}")
    return errors


def excluded_by(rules, path, line, kind):
    for rule in rules:
        if rule["kind"] not in ("synthesis-off", "function", "line", "branch", "all"):
            continue
        if rule["kind"] in ("line", "branch") and rule["kind"] != kind:
            continue
        if (path, line) in rule["lines"]:
            return rule
    return None


def span_lines(fields):
    """Source lines of a point, from its span such as 4-5,8"""
    lines = set()
    for part in (fields.get("S") or fields["l"]).split(","):
        first, _, last = part.partition("-")
        if first.isdigit():
            lines.update(range(int(first), int(last or first) + 1))
    return lines


def summarize(points, rules):
    """Lines and branches reached per RTL file, and the cover points"""
    merged = {}
    covers = {}
    for fields, count in points:
        kind = fields.get("t")
        path = fields.get("f", "")
        if kind == "user":
            if path.startswith("dv/coverage/"):
                name = fields.get("o", "?")
                covers[name] = covers.get(name, 0) + count
            continue
        if kind not in ("line", "branch") or not path.startswith("rtl/"):
            continue
        key = (path, kind, fields["l"], fields.get("n", ""), fields.get("o", ""))
        if key in merged:
            merged[key][1] += count
        else:
            merged[key] = [fields, count]

    # A source line is reached when any block that holds it is
    per_file = {}
    excluded = {}
    lines = {}
    for (path, kind, _, _, _), (fields, count) in merged.items():
        entry = per_file.setdefault(path, {"line": [0, 0], "branch": [0, 0], "missed": []})
        if kind == "branch":
            rule = excluded_by(rules, path, int(fields["l"]), "branch")
            if rule is not None:
                excluded[rule["where"]] = excluded.get(rule["where"], 0) + 1
                continue
            entry["branch"][1] += 1
            if count > 0:
                entry["branch"][0] += 1
            else:
                entry["missed"].append((int(fields["l"]), "branch", fields.get("o", "")))
            continue
        for line in span_lines(fields):
            rule = excluded_by(rules, path, line, "line")
            if rule is not None:
                excluded[rule["where"]] = excluded.get(rule["where"], 0) + 1
                continue
            lines[(path, line)] = lines.get((path, line), False) or count > 0
    for (path, line), hit in lines.items():
        entry = per_file[path]
        entry["line"][1] += 1
        if hit:
            entry["line"][0] += 1
        else:
            entry["missed"].append((line, "line", ""))
    return per_file, covers, excluded


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(per_file, covers, expected_covers, rules, excluded, out):
    def both(line):
        out.write(line + "\n")
        print(line)

    both(f"{'File':<44} {'Lines':>15} {'Branches':>15}")
    totals = {"line": [0, 0], "branch": [0, 0]}
    for path in sorted(per_file):
        entry = per_file[path]
        for kind in totals:
            totals[kind][0] += entry[kind][0]
            totals[kind][1] += entry[kind][1]
        both(f"{path:<44} {percent(*entry['line']):6.1f}% {entry['line'][0]:>4}/{entry['line'][1]:<4}"
             f"{percent(*entry['branch']):6.1f}% {entry['branch'][0]:>4}/{entry['branch'][1]:<4}")
    line_pct = percent(*totals["line"])
    branch_pct = percent(*totals["branch"])
    both(f"{'Total over rtl/':<44} {line_pct:6.1f}% {totals['line'][0]:>4}/{totals['line'][1]:<4}"
         f"{branch_pct:6.1f}% {totals['branch'][0]:>4}/{totals['branch'][1]:<4}")

    both("")
    both("Exclusions:")
    for rule in rules:
        both(f"  {rule['where']}: {excluded.get(rule['where'], 0)} points, {rule['file']} "
             f"({rule['kind']}): {rule['reason']}")

    both("")
    both("Cover points:")
    missing = []
    for name in expected_covers:
        count = covers.get(name, 0)
        both(f"  {'reached' if count else 'NOT REACHED':<12} {name} ({count})")
        if not count:
            missing.append(name)
    for name in sorted(set(covers) - set(expected_covers)):
        both(f"  {'reached' if covers[name] else 'NOT REACHED':<12} {name} ({covers[name]}), not in the plan list")

    out.write("\nPoints not reached, by file:\n")
    for path in sorted(per_file):
        for line, kind, comment in sorted(per_file[path]["missed"]):
            out.write(f"  {path}:{line} {kind} {comment}\n")
    return line_pct, branch_pct, missing


def cover_names(paths):
    names = []
    for path in paths:
        with open(path) as f:
            names += re.findall(r"^\s*(cp_\w+)\s*:", f.read(), re.M)
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", type=int, default=4, help="cores for builds and runs together")
    parser.add_argument("--builds", type=int, default=2, help="builds at once")
    parser.add_argument("--build-jobs", type=int, default=2, help="compile jobs per build")
    parser.add_argument("--opt", default="-O1", help="optimization of the C++ that runs every cycle")
    parser.add_argument("--timeout", type=float, default=600, help="wall seconds per run")
    parser.add_argument("--tests", default="dv/coverage/tests.list", help="the tests to run")
    parser.add_argument("--only", nargs="+", metavar="NAME", help="run these tests in place of the list")
    parser.add_argument("--exclude", default="dv/coverage/exclude.tsv", help="the exclusions")
    parser.add_argument("--ci", action="store_true",
                        help="pass when the figure misses but coverage is listed in known_failing.list")
    parser.add_argument("--report-only", action="store_true", help="merge and report the existing runs")
    parser.add_argument("--keep", action="store_true",
                        help="keep the passing runs of an earlier call whose image and command are unchanged, "
                        "and keep each build's object folder for the next call")
    options = parser.parse_args()
    os.chdir(ROOT)
    start = time.monotonic()

    # Select tests and builds
    every = run_tests.find_tests()
    names = options.only or read_selection(options.tests)
    missing = [name for name in names if name not in every]
    if missing:
        sys.exit("coverage: no such test: " + " ".join(missing))
    tests = [every[name] for name in names]
    builds = {}
    for test in tests:
        builds.setdefault(build_key(test), []).append(test)
    known = run_tests.read_known()
    failed = []
    waivers = read_waivers(os.path.join(HERE, "assert_waivers.tsv"))
    waived = {}

    if not options.report_only:
        log(f"coverage: {len(builds)} builds, {len(tests)} runs, {options.j} cores for builds and runs together")
        order = {test["name"]: index for index, test in enumerate(tests)}
        capacity = max(1, options.j)
        state = dict(free=capacity, building=0, finished=0)
        waiting_builds = sorted(builds, key=lambda key: min(order[test["name"]] for test in builds[key]))
        waiting_runs = []
        pending = {}
        lock = threading.Condition()
        workers = []

        # Delete a build's objects once its runs have written their data, because the
        # folders of all builds together fill the disk of a CI machine
        def done_with(key):
            if not options.keep:
                folder = os.path.join(BUILD, "obj", build_name(key))
                shutil.rmtree(folder, ignore_errors=True)
                log(f"removed {folder}")

        def queue_runs(key, binary):
            pending[key] = 0
            for test in builds[key]:
                if options.keep and kept(test, binary, os.path.getmtime(stamp_path(key))):
                    state["finished"] += 1
                    log(f"kept  {test['name']} [{state['finished']}/{len(tests)}]")
                else:
                    waiting_runs.append((test, binary, key))
                    pending[key] += 1
            waiting_runs.sort(key=lambda item: order[item[0]["name"]])
            if not pending[key]:
                done_with(key)

        def release(cores):
            with lock:
                state["free"] += cores
                lock.notify_all()

        def build_one(key, cores):
            try:
                binary, log_path, seconds, cpu = build(key, cores, options.opt)
            except Exception as error:
                binary, log_path, seconds, cpu = None, str(error), 0.0, 0.0
            with lock:
                state["building"] -= 1
                if binary is None:
                    log(f"FAIL  build {build_name(key)} ({seconds:.0f} s); {log_path}")
                    failed.extend(test["name"] for test in builds[key])
                    state["finished"] += len(builds[key])
                    done_with(key)
                else:
                    log(f"built {build_name(key)} ({seconds:.0f} s, {cpu:.0f} s of CPU, {cores} jobs)")
                    queue_runs(key, binary)
            release(cores)

        def run_one(test, binary, key):
            try:
                reason, log_path, _, seconds = run(test, binary, options.timeout, waivers, waived)
            except Exception as error:
                reason, log_path, seconds = f"runner error: {error}", "", 0.0
            with lock:
                state["finished"] += 1
                count = f"[{state['finished']}/{len(tests)}]"
                if reason is None:
                    log(f"PASS  {test['name']} ({seconds:.1f} s) {count}")
                else:
                    failed.append(test["name"])
                    log(f"FAIL  {test['name']}: {reason}; {log_path} {count}")
                pending[key] -= 1
                if not pending[key]:
                    done_with(key)
            release(1)

        def launch(target, *args):
            worker = threading.Thread(target=target, args=args)
            workers.append(worker)
            worker.start()

        # Reuse unchanged builds, then build and run in the order of the test list as cores free
        for key in list(waiting_builds):
            binary = reusable(key, options.opt)
            image = os.path.join(BUILD, "obj", build_name(key), "V" + key[0])
            if binary:
                log(f"reused {build_name(key)}")
                waiting_builds.remove(key)
                queue_runs(key, binary)
            elif options.keep and same_image(key, options.opt) and all(
                    kept(test, image, os.path.getmtime(stamp_path(key))) for test in builds[key]):
                # Skip a deleted build whose runs all passed with the same image
                waiting_builds.remove(key)
                for test in builds[key]:
                    state["finished"] += 1
                    log(f"kept  {test['name']} [{state['finished']}/{len(tests)}]")
        with lock:
            while waiting_builds or waiting_runs or state["free"] < capacity:
                # Leave one core to the waiting runs, because a build that takes every free core
                # holds them back until the last build is done. A build past the limit may take
                # cores that no run is waiting for.
                spare = state["free"] - (1 if waiting_runs and capacity > 1 else 0)
                if spare > 0 and waiting_builds and (state["building"] < options.builds or not waiting_runs):
                    key = waiting_builds.pop(0)
                    cores = min(spare, options.build_jobs)
                    state["free"] -= cores
                    state["building"] += 1
                    log(f"build {build_name(key)} with {cores} jobs")
                    launch(build_one, key, cores)
                elif state["free"] and waiting_runs:
                    test, binary, key = waiting_runs.pop(0)
                    state["free"] -= 1
                    log(f"run   {test['name']}")
                    launch(run_one, test, binary, key)
                else:
                    lock.wait()
        for worker in workers:
            worker.join()
        log(f"coverage: runs done after {time.monotonic() - start:.0f} s")

    # Judge the finished runs again, so that a change of waivers needs no rerun
    if options.report_only:
        for test in tests:
            folder = os.path.join(BUILD, "runs", test["name"])
            code = os.path.join(folder, "exit_code.txt")
            if os.path.exists(code):
                with open(code) as f:
                    reason = judge(folder, int(f.read()), waivers, waived)
                if reason is not None:
                    log(f"FAIL  {test['name']}: {reason}")

    # Merge the data of the runs that passed
    data = []
    not_run = []
    for test in tests:
        folder = os.path.join(BUILD, "runs", test["name"])
        verdict = os.path.join(folder, "verdict.txt")
        if not os.path.exists(verdict):
            not_run.append(test["name"])
            continue
        with open(verdict) as f:
            passed = f.read().strip() == "PASS"
        if passed:
            data.append(os.path.join(folder, "coverage.dat"))
        elif test["name"] not in failed:
            failed.append(test["name"])
    merged = os.path.join(BUILD, "merged.dat")
    if not data:
        log("coverage: FAILED, no coverage data")
        return 1
    result = subprocess.run(["verilator_coverage", "--write", merged] + data,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        log("coverage: FAILED, verilator_coverage could not merge the data\n" + result.stdout[-2000:])
        return 1
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(BUILD, "annotated"), merged],
                   stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)

    # Report by RTL file
    try:
        points = parse_points(merged)
        rules = read_exclusions(options.exclude)
    except (OSError, ValueError) as error:
        log(f"coverage: FAILED, {error}")
        return 1
    rtl_files = sorted({fields["f"] for fields, _ in points if fields.get("f", "").startswith("rtl/")})
    errors = resolve_exclusions(rules, rtl_files)
    for error in errors:
        log(f"coverage: {error}")
    per_file, covers, excluded = summarize(points, rules)
    if not per_file:
        log("coverage: FAILED, no RTL point in the data")
        return 1
    expected = cover_names(sorted(os.path.join("dv", "coverage", name) for name in os.listdir(HERE)
                                  if name.startswith("txd_cover_") and name.endswith(".sv")))
    with open(os.path.join(BUILD, "report.txt"), "w") as out:
        line_pct, branch_pct, unreached = report(per_file, covers, expected, rules, excluded, out)
    for name, (instances, reason) in waivers.items():
        log(f"coverage: waived assertion {name} ({instances}): {waived.get(name, 0)} failures; {reason}")
    log(f"coverage: report in {BUILD}/report.txt, annotated sources in {BUILD}/annotated")

    # Every RTL module file must have data from a passing run
    modules = sorted(os.path.join(folder, name) for folder, _, names in os.walk("rtl") for name in names
                     if name.endswith(".sv") and module_names([os.path.join(folder, name)]))
    seen = set()
    for test in tests:
        path = os.path.join(BUILD, "runs", test["name"], "coverage.dat")
        if os.path.exists(path):
            seen.update(fields.get("f") for fields, _ in parse_points(path))
    absent = [path for path in modules if path not in per_file and path in seen]
    for path in absent:
        log(f"coverage: only failed runs reached {path}")
    # Every RTL file of the shipped builds that has an always block must be measured.
    # A top of instances only gets no point at all. The macro models are left out,
    # because the macro sizes that a build uses depend on its array sizes.
    shipped = set()
    for listing in ("rtl/txd_inline.f", "rtl/txd_lookaside.f"):
        for path in expand_files(listing):
            if path.startswith("rtl/") and not path.startswith("rtl/lib/macros/"):
                with open(path, errors="replace") as f:
                    if re.search(r"^\s*always(_ff|_comb|_latch)?\b", f.read(), re.M):
                        shipped.add(path)
    unmeasured = []
    for path in modules:
        if path not in per_file and path not in seen:
            log(f"coverage: no run has points in {path}")
            if path in shipped:
                unmeasured.append(path)

    # Verdict
    problems = []
    if absent:
        problems.append(f"{len(absent)} RTL files have no data and are not in the figure")
    if unmeasured:
        problems.append(f"{len(unmeasured)} RTL files of the shipped builds have no data: {' '.join(unmeasured)}")
    if failed:
        problems.append(f"{len(failed)} runs failed: {' '.join(failed)}")
    missing_data = sorted(set(not_run) - set(failed))
    if missing_data:
        problems.append(f"{len(missing_data)} runs left no data: {' '.join(missing_data)}")
    if errors:
        problems.append(f"{len(errors)} exclusions match nothing")
    if unreached:
        problems.append(f"cover points not reached: {' '.join(unreached)}")
    if line_pct < TARGET or branch_pct < TARGET:
        problems.append(f"line {line_pct:.1f}% and branch {branch_pct:.1f}% against a target of {TARGET:.0f}%")
    log(f"coverage: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, "
        f"{len(expected) - len(unreached)} of {len(expected)} cover points, {time.monotonic() - start:.0f} s")
    if not problems:
        log("coverage: PASSED")
        return 0
    for problem in problems:
        log(f"coverage: {problem}")

    # A listed known failure passes in CI, but a report that cannot be made or a stale exclusion never does
    if options.ci and "coverage" in known and not errors:
        log(f"KNOWN coverage: {known['coverage']}")
        return 0
    log("coverage: FAILED")
    return 1


if __name__ == "__main__":
    sys.exit(main())
