#!/usr/bin/env python3
"""Test runner"""

import argparse
import concurrent.futures
import glob
import hashlib
import os
import shlex
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TIMES = "dv/test_times.tsv"

# A run whose log passes LOG_LIMIT is stopped and its log cut to LOG_KEEP
LOG_LIMIT = 256 << 20
LOG_KEEP = 16 << 20

# Simulator cache: one folder per image for its first run, and one per run slot
CACHE = os.path.join("build", "simcache")


def read_lines(path):
    with open(path) as f:
        for number, line in enumerate(f, 1):
            line = line.split("#", 1)[0].strip()
            if line:
                yield number, line.split()


def find_tests():
    tests = {}
    lists = sorted(glob.glob("dv/unit/*/test.list")) + glob.glob("dv/top/test.list") + glob.glob("dv/lookaside/test.list") + sorted(glob.glob("dv/*/full.list"))
    for path in lists:
        # Tests of full.list run only when named
        by_name = path.endswith("full.list")
        for number, words in read_lines(path):
            if len(words) < 3 or not words[2].isdigit():
                sys.exit(f"{path}:{number}: expected NAME TOP SEED [+FILES=LIST] [+plusargs]")
            name = words[0]
            if name in tests:
                sys.exit(f"{path}:{number}: test {name} is listed twice")
            files = os.path.join(os.path.dirname(path), "files.f")
            files = next((word[7:] for word in words[3:] if word.startswith("+FILES=")), files)
            # A test that needs more wall time than the others names it with +TIMEOUT=SECONDS
            timeout = next((word[9:] for word in words[3:] if word.startswith("+TIMEOUT=")), "0")
            if not timeout.isdigit():
                sys.exit(f"{path}:{number}: +TIMEOUT takes whole seconds")
            args = [word for word in words[3:] if not word.startswith(("+FILES=", "+TIMEOUT="))]
            tests[name] = dict(name=name, top=words[1], seed=words[2], args=args, files=files, by_name=by_name,
                               timeout=float(timeout))
    return tests


def read_known():
    path = "dv/known_failing.list"
    if not os.path.exists(path):
        return {}
    return {words[0]: " ".join(words[1:]) for _, words in read_lines(path)}


def read_times(path=TIMES):
    """Seconds of each test in an earlier run, used to start the longest first"""
    times = {}
    if os.path.exists(path):
        for number, words in read_lines(path):
            try:
                times[words[0]] = float(words[1])
            except (IndexError, ValueError):
                sys.exit(f"{path}:{number}: expected NAME SECONDS")
    return times


def save_times(path, measured):
    times = read_times(path)
    times.update(measured)
    with open(path, "w") as f:
        f.write("# NAME SECONDS: CPU time of each test in its last run, written by dv/run_tests.py.\n"
                "# A copy from a full run of make test is kept as dv/test_times.tsv, from which\n"
                "# the runner starts the longest tests first.\n")
        for name in sorted(times):
            f.write(f"{name} {times[name]:.0f}\n")


def command(template, test, folder, cache):
    words = []
    for word in shlex.split(template):
        if word == "{args}":
            words += test["args"]
        else:
            words.append(word.format(files=test["files"], top=test["top"], seed=test["seed"], dir=folder,
                                     cache=cache))
    return words


def check_template(template):
    """Return why a simulator command cannot run, or None"""
    try:
        words = shlex.split(template)
    except ValueError as error:
        return f"the simulator command does not parse: {error}"
    if not words:
        return "the simulator command is empty"
    test = dict(files="files.f", top="top", seed="1", args=[])
    try:
        command(template, test, "folder", "cache")
    except (KeyError, IndexError, ValueError) as error:
        return f"the simulator command has an unknown field {error}; fields: {{files}} {{top}} {{seed}} {{args}} {{dir}} {{cache}}"
    return None


def seed_folder(key):
    """Cache folder of the first run of an image, which later runs copy"""
    digest = hashlib.sha1(repr(key).encode()).hexdigest()[:12]
    return os.path.join(CACHE, "first", f"{key[0]}-{digest}")


def slot_folder(slot):
    return os.path.join(CACHE, f"slots-{os.getpid()}", f"slot{slot}")


def load_slot(folder, source):
    """Fill a run slot's cache folder with an image as its first run left it. The
    simulator rewrites a cached image in place on every run, so two runs of one image
    must never share a folder."""
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    if os.path.isdir(source):
        for name in os.listdir(source):
            if not name.endswith(".slow"):
                shutil.copy2(os.path.join(source, name), os.path.join(folder, name))


def scan_log(log):
    """First TEST FAILED line, first error line and whether TEST PASSED was printed"""
    failed = error = None
    passed = False
    with open(log, errors="replace") as f:
        next(f, None)
        for line in f:
            line = line.strip()
            if failed is None and line.startswith("TEST FAILED"):
                failed = line
            if error is None and ("error" in line.lower() or "fatal" in line.lower()):
                error = line
            if line == "TEST PASSED":
                passed = True
    return failed, error, passed


def cache_notes(log):
    """Lines in which the simulator command reports a change to its cache"""
    with open(log, errors="replace") as f:
        return [line.strip() for line in f if line.startswith("simulator cache:")]


def verdict(returncode, log):
    failed, error, passed = scan_log(log)
    if failed:
        return failed
    if returncode != 0:
        return f"exit code {returncode}" + (f": {error}" if error else "")
    if not passed:
        return "no TEST PASSED line"
    return None


def flood_verdict(log):
    """Stop a run whose log passed LOG_LIMIT, and keep only the head of the log"""
    failed, error, _ = scan_log(log)
    with open(log, "r+b") as f:
        f.truncate(LOG_KEEP)
        f.seek(0, os.SEEK_END)
        f.write(f"\n# log cut to its first {LOG_KEEP >> 20} MB by the test runner\n".encode())
    limit = LOG_LIMIT >> 20
    if failed or error:
        return f"log over {limit} MB after a failure: {failed or error}"
    return f"stopped with a log over {limit} MB and no failure in it"


class SlotFolders:
    """Remove the run slots' copies of the cache when the runner ends"""

    def __enter__(self):
        return self

    def __exit__(self, *error):
        shutil.rmtree(os.path.dirname(slot_folder(0)), ignore_errors=True)
        return False


def run(test, template, timeout, cache):
    folder = os.path.join("build", "test", test["name"])
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    log = os.path.join(folder, "sim.log")
    words = command(template, test, folder, cache)
    start = time.monotonic()
    with open(log, "w") as out:
        out.write("# " + shlex.join(words) + "\n")
        out.flush()
        try:
            process = subprocess.Popen(words, stdin=subprocess.DEVNULL, stdout=out,
                                       stderr=subprocess.STDOUT, start_new_session=True)
        except OSError as error:
            return f"cannot start: {error}", log, 0.0, 0.0
        # Wait for the test and take its CPU time with its exit status
        cpu = 0.0
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                process.returncode = os.waitstatus_to_exitcode(status)
                cpu = usage.ru_utime + usage.ru_stime
                reason = verdict(process.returncode, log)
                break
            if time.monotonic() - start > timeout:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                reason = f"timed out after {timeout} s"
                break
            # Stop a run that floods its log, which would fill the disk
            if os.path.getsize(log) > LOG_LIMIT:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                out.flush()
                reason = flood_verdict(log)
                break
            time.sleep(0.2)
    with open(os.path.join(folder, "verdict.txt"), "w") as f:
        f.write("PASS\n" if reason is None else reason + "\n")
    return reason, log, time.monotonic() - start, cpu


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True, help="simulator command with {files} {top} {seed} {args} {dir}")
    parser.add_argument("-j", type=int, default=4, help="tests run at once")
    parser.add_argument("--timeout", type=float, default=600, help="wall seconds per test")
    parser.add_argument("--only", nargs="+", metavar="NAME", help="run only these tests")
    parser.add_argument("--drop-cache", action="store_true",
                        help="remove the cache of each build once its last test has ended, to save disk")
    parser.add_argument("--save-times", metavar="FILE", default=os.path.join("build", "test", "times.tsv"),
                        help="record the time of every finished test in FILE, which dv/test_times.tsv copies")
    options = parser.parse_args()
    os.chdir(ROOT)
    problem = check_template(options.sim)
    if problem:
        print(f"error: {problem}", file=sys.stderr)
        return 2

    # Select tests
    tests = find_tests()
    known = read_known()
    for name in known:
        if name not in tests and not options.only:
            print(f"note: {name} is in known_failing.list but in no test list")
    if options.only:
        missing = [name for name in options.only if name not in tests]
        if missing:
            sys.exit("no such test: " + " ".join(missing))
        tests = {name: tests[name] for name in options.only}
    else:
        tests = {name: test for name, test in tests.items() if not test["by_name"]}
    print(f"running {len(tests)} tests, {options.j} at a time")

    # Start the longest test of each build first, alone and with a cache folder of its
    # own, and then the rest longest first. Every later run copies that folder into the
    # folder of its run slot, unless the slot already holds the image. A test with no
    # recorded time counts as the longest.
    def build_key(test):
        return (test["top"], test["files"], tuple(arg for arg in test["args"] if arg.startswith("+define+")))

    expected = read_times()
    unknown = max(expected.values(), default=0.0) + 1.0

    def cost(test):
        return expected.get(test["name"], unknown)

    groups = {}
    for test in tests.values():
        groups.setdefault(build_key(test), []).append(test)
    for members in groups.values():
        max(members, key=cost)["leader"] = True
    waiting = sorted(tests.values(), key=lambda test: (not test.get("leader"), -cost(test)))
    built = set()
    compiling = set()
    slots = max(1, options.j)
    free_slots = list(range(slots))
    slot_image = {}

    def next_test(slot):
        ready = [test for test in waiting if build_key(test) in built or
                 (test.get("leader") and build_key(test) not in compiling)]
        if not ready:
            return None

        # Keep a slot on its image while a test of that image is near the head
        same = [test for test in ready[:slots] if build_key(test) == slot_image.get(slot)]
        test = same[0] if same else ready[0]
        waiting.remove(test)
        compiling.add(build_key(test))
        return test

    def cache_for(test, slot):
        """Cache folder of a run, and whether the slot must load the image first"""
        key = build_key(test)
        if "{cache}" not in options.sim:
            return None, False
        if test.get("leader"):
            slot_image.pop(slot, None)
            return seed_folder(key), False
        load = slot_image.get(slot) != key
        slot_image[slot] = key
        return slot_folder(slot), load

    def start(test, cache, load):
        if cache and load:
            load_slot(cache, seed_folder(build_key(test)))
        elif cache:
            os.makedirs(cache, exist_ok=True)
        return run(test, options.sim, max(options.timeout, test["timeout"]), cache)

    # Run and report as each ends
    passed = failed = known_failing = marks_cleared = 0
    measured = {}
    start_time = time.monotonic()
    with SlotFolders(), concurrent.futures.ThreadPoolExecutor(max_workers=slots) as pool:
        jobs = {}
        while waiting or jobs:
            while free_slots:
                slot = free_slots[0]
                test = next_test(slot)
                if test is None:
                    break
                free_slots.pop(0)
                cache, load = cache_for(test, slot)
                jobs[pool.submit(start, test, cache, load)] = (test, slot)
            if not jobs:
                print("error: tests left that no run can start: " + " ".join(test["name"] for test in waiting),
                      file=sys.stderr)
                return 2
            done, _ = concurrent.futures.wait(jobs, return_when=concurrent.futures.FIRST_COMPLETED)
            for job in done:
                test, slot = jobs.pop(job)
                free_slots.append(slot)
                name = test["name"]
                built.add(build_key(test))

                # Drop a finished build's cache, which no later test reads
                key = build_key(test)
                if options.drop_cache and not any(build_key(other) == key for other in waiting) and \
                        not any(build_key(other) == key for other, _ in jobs.values()):
                    shutil.rmtree(seed_folder(key), ignore_errors=True)
                    for other_slot, image in list(slot_image.items()):
                        if image == key and other_slot in free_slots:
                            shutil.rmtree(slot_folder(other_slot), ignore_errors=True)
                            slot_image.pop(other_slot)
                reason, log, seconds, cpu = job.result()
                if not (reason or "").startswith(("timed out", "cannot start")):
                    measured[name] = cpu
                for note in cache_notes(log):
                    marks_cleared += 1
                    print(f"note: {name}: {note}", flush=True)
                if reason is None:
                    passed += 1
                    note = ", listed as failing: trim known_failing.list" if name in known else ""
                    print(f"PASS  {name} ({seconds:.1f} s, {cpu:.1f} s of CPU{note})", flush=True)
                elif name in known:
                    known_failing += 1
                    print(f"KNOWN {name}: {reason} ({known[name]}) ({seconds:.1f} s, {cpu:.1f} s of CPU); {log}",
                          flush=True)
                else:
                    failed += 1
                    print(f"FAIL  {name}: {reason} ({seconds:.1f} s, {cpu:.1f} s of CPU); {log}", flush=True)

    # Name the tests that take longest
    if measured:
        longest = sorted(measured.items(), key=lambda item: -item[1])[:10]
        print(f"tests done after {time.monotonic() - start_time:.0f} s, {sum(measured.values()):.0f} s of CPU; "
              "longest in CPU time: " + ", ".join(f"{name} {seconds:.0f} s" for name, seconds in longest))
    if measured and options.save_times:
        os.makedirs(os.path.dirname(options.save_times) or ".", exist_ok=True)
        save_times(options.save_times, measured)

    if len(tests) == 0:
        print("no test ran")
    if marks_cleared:
        print(f"simulator cache: {marks_cleared} slow marks cleared")
    if known_failing:
        print(f"known issues: {known_failing} failing as listed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
