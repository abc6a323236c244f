#!/usr/bin/env python3
"""Records check results under build/results and prints the closing summary."""
import argparse
import pathlib
import resource
import subprocess
import sys
import time

PASS_LINE = "TEST PASSED"
FAIL_LINE = "TEST FAILED"
TIMEOUT_RC = 124
BUILD_FAILED_RC = 126


def write_status(root, name, verdict, reason):
    path = root / (name + ".status")
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text(f"{verdict} {reason}\n")


class Stopwatch:
    """Wall time and the processor time of finished child processes."""

    def __init__(self):
        self.wall = time.monotonic()
        self.cpu = self.child_cpu()

    @staticmethod
    def child_cpu():
        usage = resource.getrusage(resource.RUSAGE_CHILDREN)
        return usage.ru_utime + usage.ru_stime

    def write(self, path):
        """Wall and processor seconds, and the peak memory in MB of the largest process so far."""
        peak = resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 1024
        path.parent.mkdir(parents=True, exist_ok=True)
        path.write_text(f"{time.monotonic() - self.wall:.1f} {self.child_cpu() - self.cpu:.1f} {peak:.0f}\n")


def run(args):
    root = pathlib.Path(args.dir)
    log = root / (args.name + ".log")
    log.parent.mkdir(parents=True, exist_ok=True)
    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    watch = Stopwatch()
    with open(log, "w") as out:
        try:
            rc = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT,
                                timeout=args.timeout or None).returncode
        except subprocess.TimeoutExpired:
            rc = TIMEOUT_RC
        except OSError as error:
            out.write(f"cannot run {command[0]}: {error}\n")
            rc = 127
    watch.write(root / (args.name + ".time"))
    text = log.read_text(errors="replace")
    if not args.quiet or rc != 0:
        sys.stdout.write(text)
    if rc == 0:
        write_status(root, args.name, "pass", "")
    elif rc == TIMEOUT_RC:
        write_status(root, args.name, "fail", f"timed out after {args.timeout} s")
    else:
        write_status(root, args.name, "fail", f"exit code {rc}")
    print(f"{'PASS' if rc == 0 else 'FAIL'} {args.name}")
    return rc


def timed(args):
    """Runs a step with its output passed through, keeps its exit code and records its times."""
    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    watch = Stopwatch()
    try:
        rc = subprocess.run(command).returncode
    except OSError as error:
        print(f"cannot run {command[0]}: {error}")
        rc = 127
    watch.write(pathlib.Path(args.dir) / "steps" / (args.name + ".time"))
    return rc


def times(args):
    """Wall and processor seconds of every recorded step and check, longest first."""
    root = pathlib.Path(args.dir)
    rows = []
    for path in root.rglob("*.time"):
        name = str(path.relative_to(root).with_suffix(""))
        try:
            wall, cpu, peak = (float(v) for v in path.read_text().split()[:3])
        except ValueError:
            print(f"unreadable time file: {name}")
            continue
        rows.append((wall, cpu, peak, name))
    rows.sort(reverse=True)
    print("  wall s     cpu s  peak MB  step")
    for wall, cpu, peak, name in rows[:args.limit or None]:
        print(f"{wall:8.1f} {cpu:9.1f} {peak:8.0f}  {name}")
    return 0


def judge(log, rc_file):
    """A simulation passes on exit code 0 with a pass line and no fail line."""
    if not log.exists() or not rc_file.exists():
        return "fail", "no log or exit code"
    rc = int(rc_file.read_text().split()[0])
    text = log.read_text(errors="replace")
    if rc == TIMEOUT_RC:
        return "fail", "timed out"
    if rc == BUILD_FAILED_RC:
        return "fail", "build failed"
    if FAIL_LINE in text:
        return "fail", "testbench reported failure"
    if rc != 0:
        return "fail", f"exit code {rc}"
    if PASS_LINE not in text:
        return "fail", "no pass line"
    return "pass", ""


def judge_dir(args):
    root = pathlib.Path(args.dir)
    source = pathlib.Path(args.logs)
    names = [line.split()[0] for line in pathlib.Path(args.list).read_text().splitlines()
             if line.strip()]
    for name in names:
        verdict, reason = judge(source / (name + ".log"), source / (name + ".rc"))
        write_status(root, f"{args.group}/{name}", verdict, reason)
        print(f"{verdict.upper()} {args.group}/{name} {reason}".rstrip())
    return 0


def known_issues(path):
    issues = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                issues[name] = reason.strip()
    return issues


def summary(args):
    root = pathlib.Path(args.dir)
    issues = {}
    for known in args.known or ["dv/known_issues.txt"]:
        issues.update(known_issues(pathlib.Path(known)))
    groups = args.groups
    if not groups and root.exists():
        groups = sorted(p.name for p in root.iterdir() if p.is_dir())
    passed = failed = unexpected = 0
    for group in groups:
        for path in sorted((root / group).rglob("*.status")):
            name = str(path.relative_to(root).with_suffix(""))
            verdict, _, reason = path.read_text().strip().partition(" ")
            if verdict == "pass":
                passed += 1
                if name in issues:
                    print(f"known issue now passes: {name}")
                continue
            failed += 1
            if name in issues:
                print(f"FAIL {name} (known issue: {issues[name]})")
            else:
                unexpected += 1
                print(f"FAIL {name} {reason}".rstrip())
    if passed + failed == 0:
        print("no check ran")
        unexpected += 1
    elif failed > unexpected:
        print(f"{failed - unexpected} of the failures are listed known issues")
    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", default="build/results")
    sub = parser.add_subparsers(dest="action", required=True)
    p = sub.add_parser("run", help="run a command and record its exit code")
    p.add_argument("name")
    p.add_argument("--timeout", type=int, default=0)
    p.add_argument("--quiet", action="store_true")
    p.add_argument("command", nargs=argparse.REMAINDER)
    p.set_defaults(handler=run)
    p = sub.add_parser("time", help="run a step as it is and record its wall and processor time")
    p.add_argument("name")
    p.add_argument("command", nargs=argparse.REMAINDER)
    p.set_defaults(handler=timed)
    p = sub.add_parser("times", help="list the recorded times, longest first")
    p.add_argument("--limit", type=int, default=0)
    p.set_defaults(handler=times)
    p = sub.add_parser("judge", help="judge simulation logs named in a list")
    p.add_argument("group")
    p.add_argument("list")
    p.add_argument("logs")
    p.set_defaults(handler=judge_dir)
    p = sub.add_parser("summary", help="print every failure and the closing counts")
    p.add_argument("groups", nargs="*")
    p.add_argument("--known", action="append", help="a known-issues list, once for each")
    p.set_defaults(handler=summary)
    args = parser.parse_args()
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
