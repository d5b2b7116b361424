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
import subprocess
import sys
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


def run_one(row, timeout, build_jobs):
    dest = WORK / row["id"]
    copy_tree(dest)
    path = dest / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return row, "line-gone", ""
    original = lines[number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    cmd = [sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider", "-m", "not slow",
           row["test"]]
    try:
        result = subprocess.run(cmd, cwd=dest, capture_output=True, text=True, timeout=timeout,
                                env={**os.environ, "HD_BUILD_JOBS": str(build_jobs), "HD_COVERAGE": "0"})
    except subprocess.TimeoutExpired:
        return row, "timeout", ""
    output = result.stdout + result.stderr
    if "verilator build of" in output and "failed" in output:
        return row, "build-error", output[-2000:]
    if result.returncode == 0:
        return row, "survived", output[-2000:]
    if result.returncode == 1:
        return row, "killed", ""
    return row, "error", output[-2000:]


def run(args):
    rows = read_table(Path(args.table))
    if not rows:
        print("[mutants] no mutants in the table")
        return 1
    waived = set(args.waive or [])
    proved = set(args.equivalent or [])
    killed = failures = skipped = 0
    # Build each mutant's testbench on one thread, because a compile job of the larger testbenches holds
    # about 2.5 GB beside the 1.6 GB of Verilator itself
    build_jobs = 1
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_one, row, args.timeout, build_jobs) for row in rows]
        for job in concurrent.futures.as_completed(jobs):
            row, verdict, detail = job.result()
            if verdict == "survived" and row["id"] in waived:
                verdict = "survived, waived"
                skipped += 1
            elif verdict == "survived" and row["id"] in proved:
                verdict = "survived, proved equivalent"
                skipped += 1
            elif verdict == "killed":
                killed += 1
            else:
                failures += 1
                if detail:
                    print(detail)
            print(f"[mutants] {row['id']} {row['file']}:{row['line']} {verdict}", flush=True)
    print(f"{killed} passed, {failures} failed, {skipped} skipped")
    return 1 if failures else 0


def equiv_one(row):
    """Prove one surviving mutant equivalent to the original unit with eqy."""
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
    config = ""
    for side, path in (("gold", ROOT / row["file"]), ("gate", dest / "gate.sv")):
        config += (f"[{side}]\nread_slang -D HD_SMALL --ignore-assertions {' '.join(others)} {path} "
                   f"--top {top}\nprep -top {top}\n\n")
    config += "[strategy sat]\nuse sat\ndepth 5\n"
    (dest / "proof.eqy").write_text(config)
    print(f"[equiv] {ident}: eqy on {top}", flush=True)
    result = subprocess.run(["eqy", "-f", "proof.eqy"], cwd=dest, capture_output=True, text=True,
                            env={**os.environ, "TMPDIR": "/tmp"})
    proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
    return ident, "proved equivalent" if proved else "not proved"


def equiv(args):
    """Prove the listed surviving mutants equivalent, in parallel."""
    rows = {r["id"]: r for r in read_table(Path(args.table))}
    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(args.ids)) as pool:
        for ident, verdict in pool.map(equiv_one, [rows[i] for i in args.ids]):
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
    p_run.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    p_run.add_argument("--timeout", type=int, default=900)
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
