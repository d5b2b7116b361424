#!/usr/bin/env python3
"""Run SymbiYosys proofs and print one verdict line per task."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent
OUT = ROOT / "build" / "formal"


def sections(path):
    """Sections of an .sby file as {name: [lines]}."""
    result = {}
    name = None
    for line in path.read_text().splitlines():
        match = re.match(r"^\[(\w+)\]\s*$", line.strip())
        if match:
            name = match.group(1)
            result[name] = []
        elif name and line.strip() and not line.strip().startswith("#"):
            result[name].append(line.strip())
    return result


def for_task(lines, task):
    """Lines that apply to one task, without their task prefix."""
    kept = []
    for line in lines:
        match = re.match(r"^(\w+):\s*(.*)$", line)
        if match and match.group(1) not in ("read_slang", "prep"):
            if match.group(1) == task:
                kept.append(match.group(2))
        else:
            kept.append(line)
    return kept


def tasks(path):
    """(task, method, timeout) for every task of an .sby file."""
    parts = sections(path)
    names = parts.get("tasks") or [None]
    found = []
    for task in names:
        options = dict(line.split(None, 1) for line in for_task(parts.get("options", []), task))
        engine = " ".join(for_task(parts.get("engines", []), task))
        mode = options.get("mode", "bmc")
        depth = options.get("depth", "20")
        if mode == "prove" and engine.startswith("abc pdr"):
            method = "unbounded, abc pdr"
        elif mode == "prove":
            method = f"k-induction at depth {depth}, {engine.replace('smtbmc ', '')}"
        elif mode == "cover":
            method = f"cover within {depth} steps, {engine.replace('smtbmc ', '')}"
        else:
            method = f"bounded to {depth} steps, {engine.replace('smtbmc ', '')}"
        if "timeout" not in options:
            raise SystemExit(f"[formal] {path.name}: task {task} has no timeout")
        found.append((task, method, int(options["timeout"])))
    return found


def run_task(path, task, method, timeout):
    """Run one task; an error, a time-out or an undecided result is a failure."""
    name = path.stem if task is None else f"{path.stem}_{task}"

    # Give every task a folder of its own, because tasks of one file that share a prefix also share
    # one status database, which parallel tasks corrupt
    prefix = OUT / name / path.stem
    workdir = prefix if task is None else Path(f"{prefix}_{task}")
    cmd = ["sby", "-f", "--prefix", str(prefix)]
    cmd += [path.name] if task is None else [path.name, task]
    started = time.monotonic()
    # Give abc a short temporary folder, because it hangs under a long TMPDIR
    env = {**os.environ, "TMPDIR": "/tmp"}
    log = OUT / f"{name}.log"
    try:
        with open(log, "w") as fh:
            # Allow the tool a minute beyond its own limit to write its status
            result = subprocess.run(cmd, cwd=HERE, stdout=fh, stderr=subprocess.STDOUT, env=env,
                                    timeout=timeout + 60)
        status_file = workdir / "status"
        status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
        passed = result.returncode == 0 and status == "PASS"
    except subprocess.TimeoutExpired:
        status, passed = "TIMEOUT", False
    seconds = time.monotonic() - started
    verdict = "PASS" if passed else f"FAIL ({status})"
    line = f"[formal] {name}: {verdict}, {method}, {seconds:.0f} s"
    if not passed:
        line += f", see {log.relative_to(ROOT)}"
    return passed, line


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("proofs", nargs="*", help="names of .sby files in formal/, all when empty")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    args = parser.parse_args()
    files = [HERE / f"{name}.sby" for name in args.proofs] or sorted(HERE.glob("*.sby"))
    OUT.mkdir(parents=True, exist_ok=True)
    work = []
    for path in files:
        if not path.exists():
            print(f"[formal] {path.name}: FAIL (no such proof)")
            return 1
        work += [(path, *entry) for entry in tasks(path)]
    print(f"[formal] {len(work)} tasks, {args.jobs} at a time", flush=True)
    started = time.monotonic()
    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # Start the longest proofs first so that the short ones fill the gaps
        work.sort(key=lambda item: -item[3])
        futures = [pool.submit(run_task, *item) for item in work]
        for future in concurrent.futures.as_completed(futures):
            passed, line = future.result()
            print(line, flush=True)
            failures += not passed
    minutes = (time.monotonic() - started) / 60
    print(f"[formal] {len(work) - failures} passed, {failures} failed, {minutes:.1f} minutes")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
