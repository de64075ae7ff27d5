#!/usr/bin/env python3
"""Run a command within a CPU and a wall-time budget"""

import argparse
import ctypes
import errno
import os
import resource
import signal
import sys
import time

PR_SET_CHILD_SUBREAPER = 36
EXIT_WALL = 124
EXIT_CPU = 125
EXIT_UNREAD = 126
CLOCK_TICKS = os.sysconf("SC_CLK_TCK")


class Unreadable(Exception):
    pass


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--label", default="run", help="prefix of every message")
    parser.add_argument("--cpu", type=float, help="CPU budget in seconds, user and system time")
    parser.add_argument("--wall", type=float, help="wall-time limit in seconds")
    parser.add_argument("--log", required=True, help="file that takes the command's output")
    parser.add_argument("--report", required=True, help="file that takes the CPU and wall time")
    parser.add_argument("--cwd", default=".", help="folder to run the command in")
    parser.add_argument("--interval", type=float, default=1.0, help="seconds between live checks")
    parser.add_argument("--grace", type=float, default=10.0,
                        help="seconds between SIGTERM and SIGKILL when stopping")
    parser.add_argument("command", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    if args.command[:1] == ["--"]:
        args.command = args.command[1:]
    if not args.command:
        parser.error("no command given")
    return args


def say(args, text):
    print(f"{args.label} {text}", flush=True)


# Read every process's parent and CPU ticks from /proc
def process_table():
    table = {}
    for name in os.listdir("/proc"):
        if not name.isdigit():
            continue
        try:
            with open(f"/proc/{name}/stat") as stat:
                text = stat.read()
        except OSError:
            continue
        fields = text[text.rindex(")") + 2:].split()
        parent = int(fields[1])
        ticks = int(fields[11]) + int(fields[12]) + int(fields[13]) + int(fields[14])
        table[int(name)] = (parent, ticks, fields[0])
    return table


def descendants(table, root):
    children = {}
    for pid, (parent, _, _) in table.items():
        children.setdefault(parent, []).append(pid)
    found = []
    stack = list(children.get(root, []))
    while stack:
        pid = stack.pop()
        found.append(pid)
        stack.extend(children.get(pid, []))
    return found


def reaped_cpu():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


# Sum the CPU time of the live tree and of everything already reaped
def live_cpu(main_pid):
    table = process_table()
    if main_pid not in table:
        raise Unreadable(f"process {main_pid} is not in /proc")
    ticks = sum(table[pid][1] for pid in descendants(table, os.getpid()))
    return ticks / CLOCK_TICKS + reaped_cpu()


# Reap every child that has ended, returning the main child's status once seen
def reap(main_pid):
    status = None
    while True:
        try:
            pid, code, _ = os.wait4(-1, os.WNOHANG)
        except ChildProcessError:
            return status, True
        if pid == 0:
            return status, False
        if pid == main_pid:
            status = code


def signal_tree(sig):
    table = process_table()
    pids = [pid for pid in descendants(table, os.getpid()) if table[pid][2] != "Z"]
    for pid in pids:
        try:
            os.kill(pid, sig)
        except ProcessLookupError:
            pass
    return len(pids)


# Stop every process below this one and reap them all
def stop_tree(args, main_pid):
    status = None
    count = signal_tree(signal.SIGTERM)
    deadline = time.monotonic() + args.grace
    while time.monotonic() < deadline:
        found, empty = reap(main_pid)
        status = found if found is not None else status
        if empty:
            return status, count
        time.sleep(0.1)
    while True:
        signal_tree(signal.SIGKILL)
        found, empty = reap(main_pid)
        status = found if found is not None else status
        if empty:
            return status, count
        time.sleep(0.1)


def start(args):
    log_fd = os.open(args.log, os.O_WRONLY | os.O_CREAT | os.O_TRUNC, 0o644)
    pid = os.fork()
    if pid == 0:
        try:
            os.chdir(args.cwd)
            os.dup2(log_fd, 1)
            os.dup2(log_fd, 2)
            os.close(log_fd)
            os.execvp(args.command[0], args.command)
        except OSError as error:
            os.write(2, f"cannot run {args.command[0]}: {error}\n".encode())
        os._exit(127)
    os.close(log_fd)
    return pid


def exit_code(status):
    if os.WIFEXITED(status):
        return os.WEXITSTATUS(status)
    return 128 + os.WTERMSIG(status)


def main():
    args = parse_args()
    if os.path.exists(args.report):
        os.remove(args.report)

    # Adopt orphaned descendants so that their time is reaped here
    libc = ctypes.CDLL(None, use_errno=True)
    if libc.prctl(PR_SET_CHILD_SUBREAPER, 1, 0, 0, 0) != 0:
        say(args, f"FAILED, cannot adopt orphaned processes ({errno.errorcode.get(ctypes.get_errno())}), "
            "so their CPU time could not be counted")
        return EXIT_UNREAD
    try:
        live_cpu(os.getpid())
    except (OSError, ValueError, IndexError, Unreadable) as error:
        say(args, f"FAILED, cannot read process times from /proc: {error}")
        return EXIT_UNREAD

    stop_reason = []

    def on_signal(number, frame):
        stop_reason.append(f"signal {signal.Signals(number).name}")

    for number in (signal.SIGINT, signal.SIGTERM, signal.SIGHUP):
        signal.signal(number, on_signal)

    # Run the command and check its tree while it runs
    begin = time.monotonic()
    main_pid = start(args)
    status = None
    previous = 0.0
    sampled = 0.0
    result = None
    while True:
        found, _ = reap(main_pid)
        if found is not None:
            status = found
            break
        # Take the lower of two samples, because a child reaped during a scan
        # of /proc can be counted twice in that one scan.
        try:
            current = live_cpu(main_pid)
            sampled = max(sampled, min(previous, current))
            previous = current
        except (OSError, ValueError, IndexError, Unreadable) as error:
            say(args, f"FAILED, CPU time of the run could not be read: {error}")
            result = EXIT_UNREAD
            break
        wall = time.monotonic() - begin
        if args.cpu is not None and sampled > args.cpu:
            result = EXIT_CPU
            break
        if args.wall is not None and wall > args.wall:
            result = EXIT_WALL
            break
        if stop_reason:
            result = 128 + signal.SIGTERM
            break
        time.sleep(args.interval)

    # Stop what is left and reap it, so that its time is counted
    found, leftover = stop_tree(args, main_pid)
    status = found if found is not None else status
    wall = time.monotonic() - begin
    cpu = reaped_cpu()
    with open(args.report, "w") as report:
        report.write(f"cpu_s {cpu:.2f}\nwall_s {wall:.1f}\nsampled_cpu_s {sampled:.2f}\n"
                     f"leftover {leftover}\n")
    if result == EXIT_CPU:
        say(args, f"FAILED, stopped at {cpu:.0f} s of CPU, over the budget of {args.cpu:.0f} s")
        return result
    if result == EXIT_WALL:
        say(args, f"FAILED, stopped at the wall-time limit of {args.wall:.0f} s, "
            f"with {cpu:.0f} s of CPU")
        return result
    if result is not None and stop_reason:
        say(args, f"FAILED, stopped by {stop_reason[0]} with {cpu:.0f} s of CPU")
        return result
    if result is not None:
        return result
    if leftover:
        say(args, f"stopped {leftover} processes that outlived the command")
    if status is None:
        say(args, "FAILED, the command's exit status was never reaped")
        return EXIT_UNREAD

    # Check the final count against the live one and the budget
    if cpu <= 0.0 or cpu + 1.0 + 0.02 * sampled < sampled:
        say(args, f"FAILED, CPU time could not be read consistently ({cpu:.1f} s reaped, "
            f"{sampled:.1f} s seen while running)")
        return EXIT_UNREAD
    if args.cpu is not None and cpu > args.cpu:
        say(args, f"FAILED, {cpu:.0f} s of CPU is over the budget of {args.cpu:.0f} s")
        return EXIT_CPU
    return exit_code(status)


if __name__ == "__main__":
    sys.exit(main())
