#!/usr/bin/env python3
"""Draw and run one-line RTL mutants.

Every mutant is a deliberate test bug. It is applied to a copy of the repository under
build/mutants/ and never to the product sources.
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
WORK = ROOT / "build" / "mutants"
FIELDS = ["id", "kind", "file", "line", "old", "new", "test"]

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
    (" + ", " - "),
    (" - ", " + "),
    (" < ", " <= "),
    (" > ", " >= "),
    (" >= ", " > "),
    (">>>", ">>"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("'1", "'0"),
    ("~", ""),
    ("!", ""),
]

CONTROL_WORDS = re.compile(
    r"valid|vld|state|count|cnt|ptr|rst_n|_en\b|\ben_|tag|full|empty|phase|strobe|last|pending|"
    r"commit|ready|level|gap|start|done|busy|arm|\bwe\b|_we\b|wr_|rd_|sel\b|restart|tvalid")

SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|localparam|parameter|typedef|input|output|"
                  r"logic|genvar|function|endfunction|assert|assume|cover|property|endproperty|"
                  r"\$error|\$fatal|else\s*\$)")


def candidate_lines(path):
    lines = path.read_text().splitlines()
    in_props = False
    for number, text in enumerate(lines, start=1):
        if re.search(r"\bproperty\b|assert property|\|->|\|=>", text):
            in_props = True if "property" in text and "endproperty" not in text else in_props
            continue
        if "endproperty" in text:
            in_props = False
            continue
        if in_props or SKIP.match(text) or "=" not in text and "if (" not in text:
            continue
        if any(old in text for old, _ in OPERATORS):
            yield number, text


def shuf(items, count, seed):
    """Pick `count` items with the shuf command, seeded for repeatability."""
    source = WORK / f"seed_{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((str(seed) * 4096).encode())
    text = "\n".join(items) + "\n"
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input=text, capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def read_table(path):
    if not path.exists():
        return []
    with open(path, newline="") as fh:
        return list(csv.DictReader((line for line in fh if not line.startswith("#")),
                                   delimiter="\t"))


def draw(args):
    table = Path(args.table)
    rows = read_table(table)
    taken = {(r["file"], r["line"]) for r in rows}
    next_id = max((int(r["id"][1:]) for r in rows), default=0) + 1
    pool = []
    for name in args.files:
        for number, text in candidate_lines(ROOT / name):
            kind = "control" if CONTROL_WORDS.search(text) else "datapath"
            if kind == args.kind and (name, str(number)) not in taken:
                pool.append(f"{name}:{number}")
    new_rows = []
    for pick in shuf(pool, args.count, args.seed):
        name, number = pick.rsplit(":", 1)
        text = (ROOT / name).read_text().splitlines()[int(number) - 1]
        ops = [op for op in OPERATORS if op[0] in text]
        old, new = ops[int(shuf([str(i) for i in range(len(ops))], 1, args.seed + int(number))[0])]
        mutated = text.replace(old, new, 1)
        new_rows.append({"id": f"M{next_id:02d}", "kind": args.kind, "file": name, "line": number,
                         "old": text.strip(), "new": mutated.strip(), "test": args.test})
        next_id += 1
    header = not table.exists()
    with open(table, "a", newline="") as fh:
        if header:
            fh.write("# One-line RTL mutants. These are deliberate test bugs, applied only to a copy\n")
            fh.write("# of the repository by scripts/mutants.py run, never to the product sources.\n")
        writer = csv.DictWriter(fh, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        if header:
            writer.writeheader()
        writer.writerows(new_rows)
    for row in new_rows:
        print(f"[draw] {row['id']} {row['file']}:{row['line']}  {row['old']}  ->  {row['new']}")


def copy_tree(dest):
    if dest.exists():
        shutil.rmtree(dest)
    files = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT,
                           capture_output=True, text=True, check=True).stdout.split()
    for name in files:
        if name.startswith("build/"):
            continue
        target = dest / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / name, target)


def line_present(row):
    lines = (ROOT / row["file"]).read_text().splitlines()
    number = int(row["line"])
    return number <= len(lines) and lines[number - 1].strip() == row["old"]


def default_jobs():
    """One mutant per core, and no more than the memory holds at 4 GB per testbench build."""
    cores = len(os.sched_getaffinity(0))
    memory_gb = 8
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            memory_gb = int(line.split()[1]) // (1024 * 1024)
    return max(1, min(cores, memory_gb // 4))


def mutant_env(build_jobs):
    """Environment of a mutant run: its share of the cores and no coverage instrumentation."""
    env = {key: value for key, value in os.environ.items() if not key.startswith("HD_COVERAGE")}
    env["HD_BUILD_JOBS"] = str(build_jobs)
    return env


def run_proof(row, timeout, jobs):
    """Prove an equivalent mutant again, with eqy or with the proof in formal/ that its row names."""
    if not line_present(row):
        return row, "line-gone", ""
    started = time.monotonic()
    if row["test"].startswith("formal/"):
        cmd = [sys.executable, str(ROOT / "formal" / "run.py"), "--jobs", str(jobs), Path(row["test"]).stem]
        try:
            result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=timeout)
        except subprocess.TimeoutExpired:
            return row, "proof timeout", ""
        proved = result.returncode == 0
        detail = result.stdout[-2000:]
    else:
        _, verdict = equiv_one(row, jobs)
        proved = verdict == "proved equivalent"
        detail = verdict
    seconds = time.monotonic() - started
    if proved:
        return row, f"proved equivalent in {seconds:.0f} s", ""
    return row, "not proved", detail


def is_proof(test):
    return test.startswith("formal/") or test.startswith("scripts/mutants.py equiv")


def run_test(dest, test, timeout, build_jobs):
    """Run one row's test in a copy of the repository, the same way for a mutant and for its baseline.

    Returns the outcome (passed, failed, timeout, build-error or error), the wall and CPU seconds and
    the end of the output.
    """
    # Run a case named with its parameters whatever its mark, because some rows name large unit cases
    # that make test leaves to make test-slow. Any other row runs its CI cases only.
    cmd = [sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider", test]
    if "[" not in test:
        cmd[-1:-1] = ["-m", "not slow"]

    # Reap the run with wait4 to get the CPU time of pytest and every build and simulation below it,
    # and kill its whole process group at the time-out so that no simulation is left behind
    started = time.monotonic()
    with tempfile.TemporaryFile(mode="w+", errors="replace") as log:
        process = subprocess.Popen(cmd, cwd=dest, stdout=log, stderr=subprocess.STDOUT,
                                   env=mutant_env(build_jobs), start_new_session=True)
        timed_out = False
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if time.monotonic() - started > timeout:
                os.killpg(process.pid, signal.SIGKILL)
                _, status, usage = os.wait4(process.pid, 0)
                timed_out = True
                break
            time.sleep(0.2)
        process.returncode = os.waitstatus_to_exitcode(status)
        log.seek(0)
        output = log.read()
    seconds = time.monotonic() - started
    cpu = usage.ru_utime + usage.ru_stime

    if timed_out:
        outcome = "timeout"
    elif "verilator build of" in output and "failed" in output:
        outcome = "build-error"
    elif process.returncode == 0:
        outcome = "passed"
    elif process.returncode == 1:
        outcome = "failed"
    else:
        outcome = "error"
    return outcome, seconds, cpu, output[-2000:]


def run_baseline(dest, test, timeout, build_jobs):
    return test, *run_test(dest, test, timeout, build_jobs)


def run_one(row, timeout, build_jobs):
    if not line_present(row):
        return row, "line-gone", ""
    dest = WORK / row["id"]
    copy_tree(dest)
    path = dest / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    original = lines[number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    outcome, seconds, cpu, output = run_test(dest, row["test"], timeout, build_jobs)
    if outcome == "passed":
        return row, "survived", output
    if outcome == "failed":
        failed = re.findall(r"^FAILED (\S+)", output, re.M)
        # Drop the copy of a killed mutant to keep its build from filling the disk
        shutil.rmtree(dest, ignore_errors=True)
        return row, f"killed by {failed[0] if failed else row['test']} in {seconds:.0f} s ({cpu:.0f} CPU-s)", ""
    return row, outcome, "" if outcome == "timeout" else output


def expected_cost(row):
    """Rank of a row's run time, so that the longest runs start first and the short ones fill in."""
    test = row["test"]
    if "_top.py" in test:
        return 0
    if not test.startswith("dv/"):
        return 1
    return 2 if "::" not in test else 3


def run(args):
    rows = read_table(Path(args.table))
    if not rows:
        print("[mutants] no mutants in the table")
        return 1
    waived = set(args.waive or [])
    proved = set(args.equivalent or [])
    if len(waived) > 2:
        print(f"[mutants] {len(waived)} waivers, at most 2 are allowed")
        return 1

    # Pick the listed rows, and try one of them against another test before its row names it
    if args.ids:
        known = {row["id"] for row in rows}
        missing = [ident for ident in args.ids if ident not in known]
        if missing:
            print(f"[mutants] no such rows: {' '.join(missing)}")
            return 1
        rows = [row for row in rows if row["id"] in args.ids]
    if args.test:
        if len(rows) != 1 or rows[0]["id"] in proved:
            print("[mutants] --test takes exactly one row that is not proved equivalent")
            return 1
        rows[0] = dict(rows[0], test=args.test)

    killed = failures = skipped = baseline_failed = 0
    started = time.monotonic()
    jobs = args.jobs or default_jobs()
    cores = len(os.sched_getaffinity(0))

    # Share the cores among the mutants that run at once, each building its own testbench
    build_jobs = max(1, cores // jobs)
    print(f"[mutants] {len(rows)} mutants, {jobs} at a time, {build_jobs} build threads each", flush=True)

    # Prove the equivalent mutants again beside the test runs, one run per proof file. Every other
    # row waits for its test to pass on an unchanged copy, unless its line is gone or it names a proof.
    proofs = {}
    tests = []
    waiting = {}
    for row in rows:
        if row["id"] in proved:
            proofs.setdefault(row["test"] if row["test"].startswith("formal/") else row["id"], []).append(row)
        elif not args.no_baseline and not is_proof(row["test"]) and line_present(row):
            waiting.setdefault(row["test"], []).append(row)
        else:
            tests.append(row)
    tests.sort(key=expected_cost)
    baselines = sorted(waiting, key=lambda test: expected_cost(waiting[test][0]))
    clean = WORK / "baseline"
    if baselines:
        print(f"[baseline] {len(baselines)} tests on an unchanged copy", flush=True)
        copy_tree(clean)
    baseline_open = len(baselines)
    baseline_cpu = 0.0

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        pending = {pool.submit(run_proof, group[0], args.timeout, build_jobs): group for group in proofs.values()}
        pending.update({pool.submit(run_baseline, clean, test, args.timeout, build_jobs): test
                        for test in baselines})
        pending.update({pool.submit(run_one, row, args.timeout, build_jobs): [row] for row in tests})
        while pending:
            done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for job in done:
                item = pending.pop(job)

                # Start the mutants of a test that passed unchanged, and fail the rows of any other
                if isinstance(item, str):
                    _, outcome, seconds, cpu, detail = job.result()
                    baseline_cpu += cpu
                    baseline_open -= 1
                    print(f"[baseline] {item} {outcome} in {seconds:.0f} s ({cpu:.0f} CPU-s)", flush=True)
                    if outcome == "passed":
                        pending.update({pool.submit(run_one, row, args.timeout, build_jobs): [row]
                                        for row in waiting[item]})
                    else:
                        if outcome != "timeout":
                            print(detail)
                        for row in waiting[item]:
                            baseline_failed += 1
                            print(f"[mutants] {row['id']} {row['file']}:{row['line']} baseline failed", flush=True)
                    if baseline_open == 0:
                        shutil.rmtree(clean, ignore_errors=True)
                    continue

                _, verdict, detail = job.result()
                for row in item:
                    if verdict.startswith("proved"):
                        skipped += 1
                    elif verdict == "survived" and row["id"] in waived:
                        verdict = "survived, waived"
                        skipped += 1
                    elif verdict.startswith("killed"):
                        killed += 1
                    else:
                        failures += 1
                        if detail:
                            print(detail)
                    print(f"[mutants] {row['id']} {row['file']}:{row['line']} {verdict}", flush=True)
    minutes = (time.monotonic() - started) / 60
    if baselines:
        print(f"[baseline] {len(baselines)} tests, {baseline_cpu / 60:.1f} CPU-minutes")
    print(f"[mutants] {killed} killed, {failures} failed, {baseline_failed} baseline failed, "
          f"{skipped} proved or waived, {minutes:.1f} minutes")
    return 1 if failures or baseline_failed else 0


def equiv_one(row, jobs=1):
    """Prove one surviving mutant equivalent to the original unit with eqy, on `jobs` partitions at once."""
    ident = row["id"]
    dest = WORK / "equiv" / ident
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    source = (ROOT / row["file"]).read_text()
    lines = source.splitlines(keepends=True)
    number = int(row["line"])
    original = lines[number - 1]
    if original.strip() != row["old"]:
        return ident, "line gone"
    indent = original[:len(original) - len(original.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    (dest / "gate.sv").write_text("".join(lines))
    top = re.search(r"^module\s+(\w+)", source, re.M).group(1)
    others = [str(ROOT / name) for name in file_sources() if name != row["file"]]

    # Try the matched-register proof of Yosys first and fall back to eqy
    if structural_equiv(dest, top, others, ROOT / row["file"], dest / "gate.sv"):
        return ident, "proved equivalent"
    config = ""
    for side, path in (("gold", ROOT / row["file"]), ("gate", dest / "gate.sv")):
        config += (f"[{side}]\nread_slang -D HD_SMALL --ignore-assertions {' '.join(others)} {path} "
                   f"--top {top}\nprep -top {top}\n\n")
    config += "[strategy sat]\nuse sat\ndepth 5\n"
    (dest / "proof.eqy").write_text(config)
    print(f"[equiv] {ident}: eqy on {top}", flush=True)
    result = subprocess.run(["eqy", "-f", "-j", str(jobs), "proof.eqy"], cwd=dest, capture_output=True, text=True,
                            env={**os.environ, "TMPDIR": "/tmp"})
    proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
    return ident, "proved equivalent" if proved else "not proved"


def structural_equiv(dest, top, others, gold, gate):
    """Prove a mutated unit equivalent with registers matched by name, in one Yosys run.

    equiv_struct -icells merges the identical cones of the two copies before any SAT call, which
    eqy's partitions do not do, so identical multipliers cost nothing here.
    """
    renamed = dest / "gate_renamed.sv"
    renamed.write_text(re.sub(rf"^module\s+{top}\b", f"module {top}_gate", gate.read_text(), flags=re.M))
    script = dest / "structural.ys"
    script.write_text(
        f"read_slang -D HD_SMALL --ignore-assertions {' '.join(others)} {gold} {renamed} "
        f"--top {top} --top {top}_gate\n"
        "setattr -mod -unset top *\n"
        "proc\nflatten\nasync2sync\nopt_clean\n"
        f"equiv_make {top} {top}_gate equiv\n"
        "hierarchy -top equiv\n"
        "equiv_struct -icells\n"
        "equiv_simple -seq 2\n"
        "equiv_induct\n"
        "equiv_status -assert\n")
    try:
        result = subprocess.run(["yosys", "-q", "-l", "structural.log", "structural.ys"], cwd=dest,
                                capture_output=True, text=True, timeout=600, env={**os.environ, "TMPDIR": "/tmp"})
    except subprocess.TimeoutExpired:
        print(f"[equiv] {dest.name}: structural proof timed out, trying eqy", flush=True)
        return False
    log = (dest / "structural.log").read_text() if (dest / "structural.log").exists() else ""
    found = re.search(r"Found (\d+) \$equiv cells in", log)
    proved = result.returncode == 0 and found is not None and int(found.group(1)) > 0
    print(f"[equiv] {dest.name}: structural proof {'passed' if proved else 'failed, trying eqy'}", flush=True)
    return proved


def equiv(args):
    """Prove the listed surviving mutants equivalent, in parallel."""
    rows = {r["id"]: r for r in read_table(Path(args.table))}
    failures = 0
    jobs = max(1, len(os.sched_getaffinity(0)) // len(args.ids))
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(args.ids)) as pool:
        for ident, verdict in pool.map(equiv_one, [rows[i] for i in args.ids], [jobs] * len(args.ids)):
            print(f"[equiv] {ident} {verdict}", flush=True)
            failures += verdict != "proved equivalent"
    print(f"{len(args.ids) - failures} passed, {failures} failed")
    return 1 if failures else 0


def file_sources():
    names = (ROOT / "rtl" / "hd_large.f").read_text().split()
    return [name for name in names if not name.startswith("+")]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw", help="draw new mutants and append them to the table")
    p_draw.add_argument("--table", required=True)
    p_draw.add_argument("--files", nargs="+", required=True)
    p_draw.add_argument("--kind", choices=["control", "datapath"], required=True)
    p_draw.add_argument("--count", type=int, required=True)
    p_draw.add_argument("--seed", type=int, required=True)
    p_draw.add_argument("--test", required=True)
    p_run = sub.add_parser("run", help="apply every mutant to a copy and run its test")
    p_run.add_argument("--table", required=True)
    p_run.add_argument("ids", nargs="*", help="rows to run, all when empty")
    p_run.add_argument("--test", help="test to run the one listed row against instead of its own")
    p_run.add_argument("--jobs", type=int, default=0,
                       help="mutants at a time, by default from the cores and the memory")
    p_run.add_argument("--timeout", type=int, default=900)
    p_run.add_argument("--no-baseline", action="store_true",
                       help="start every mutant without first running its test on an unchanged copy")
    p_run.add_argument("--waive", nargs="*", help="survivors waived with a reason in the table")
    p_run.add_argument("--equivalent", nargs="*", help="survivors proved equivalent by eqy or by a proof in formal/")
    p_equiv = sub.add_parser("equiv", help="prove surviving mutants equivalent with eqy")
    p_equiv.add_argument("--table", required=True)
    p_equiv.add_argument("ids", nargs="+")
    args = parser.parse_args()
    WORK.mkdir(parents=True, exist_ok=True)
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "equiv":
        return equiv(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
