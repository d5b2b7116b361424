#!/usr/bin/env python3
"""Line, branch and cover point coverage of the RTL from the coverage data of the test runs"""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")
# Exclusion text of a file that holds only instances, in which Verilator places no point
NO_POINTS = "no points"
COVER_FILES = ["dv/tb/hd_cover.sv", "dv/tb/hd_cover_regs.sv", "dv/tb/hd_cover_adapt.sv"]
BUILD_LISTS = ["rtl/hd_large.f", "rtl/hd_small.f"]


class CoverageError(Exception):
    pass


def report(text):
    print(f"[coverage] {text}", flush=True)


def check_data(paths):
    """Refuse a data file that is empty or has a line that is not a coverage point."""
    if not paths:
        raise CoverageError("no coverage data files, run make test first")
    for path in paths:
        lines = path.read_text(errors="replace").splitlines()
        if not lines or lines[0] != HEADER:
            raise CoverageError(f"{path.name}: empty or missing the coverage header")
        if len(lines) < 2:
            raise CoverageError(f"{path.name}: no coverage points")
        for number, line in enumerate(lines[1:], start=2):
            if not POINT.match(line):
                raise CoverageError(f"{path.name} line {number}: cannot parse {line[:80]!r}")


def merge(paths, out):
    """Merge the data files with verilator_coverage into one data file and an lcov file."""
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "merged.dat"
    info = out / "merged.info"
    for stale in (merged, info):
        stale.unlink(missing_ok=True)
    list_file = out / "inputs.txt"
    list_file.write_text("".join(f"{p}\n" for p in paths))
    cmd = ["verilator_coverage", "--write", str(merged), "--write-info", str(info)]
    result = subprocess.run(cmd + [str(p) for p in paths], capture_output=True, text=True)
    if result.returncode != 0 or not merged.exists() or not info.exists():
        sys.stdout.write(result.stdout[-2000:] + result.stderr[-2000:])
        raise CoverageError(f"verilator_coverage failed (exit {result.returncode})")
    return merged, info


def relative(name):
    path = Path(name)
    if not path.is_absolute():
        path = ROOT / path
    try:
        return path.resolve().relative_to(ROOT).as_posix()
    except ValueError:
        return None


def read_info(info):
    """Return {file: {line: count}} and {file: {(line, block, branch): count}} for the files in rtl/."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    current = None
    for number, text in enumerate(info.read_text().splitlines(), start=1):
        text = text.strip()
        if not text or text.startswith(("TN:", "FN", "LF:", "LH:", "BRF:", "BRH:")):
            continue
        if text.startswith("SF:"):
            name = relative(text[3:])
            current = name if name and name.startswith("rtl/") else None
        elif text == "end_of_record":
            current = None
        elif text.startswith("DA:"):
            fields = text[3:].split(",")
            if len(fields) < 2:
                raise CoverageError(f"{info.name} line {number}: cannot parse {text!r}")
            if current:
                line = int(fields[0])
                lines[current][line] = max(lines[current].get(line, 0), int(fields[1]))
        elif text.startswith("BRDA:"):
            fields = text[5:].split(",")
            if len(fields) != 4:
                raise CoverageError(f"{info.name} line {number}: cannot parse {text!r}")
            if current:
                count = 0 if fields[3] == "-" else int(fields[3])
                key = (int(fields[0]), fields[1], fields[2])
                branches[current][key] = branches[current].get(key, 0) + count
        else:
            raise CoverageError(f"{info.name} line {number}: cannot parse {text!r}")
    return lines, branches


def read_bins(merged):
    """Return {group.point.bin: count} of every covergroup bin in the merged data."""
    bins = {}
    for text in merged.read_text().splitlines()[1:]:
        match = POINT.match(text)
        if not match:
            raise CoverageError(f"{merged.name}: cannot parse {text[:80]!r}")
        fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if "\x02" in part)
        if fields.get("t") != "covergroup":
            continue
        if "h" not in fields:
            raise CoverageError(f"{merged.name}: covergroup point without a name: {text[:80]!r}")
        bins[fields["h"]] = bins.get(fields["h"], 0) + int(match.group(2))
    return bins


def expected_groups():
    """Names of the covergroups declared in the cover point files."""
    groups = set()
    for name in COVER_FILES:
        path = ROOT / name
        if not path.exists():
            raise CoverageError(f"{name} is missing")
        groups.update(re.findall(r"^\s*covergroup\s+(\w+)", path.read_text(), re.M))
    if not groups:
        raise CoverageError("no covergroups declared in the cover point files")
    return groups


def read_exclusions(path):
    """Rows of the exclusion file: (kind or file, text, reason)."""
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 3 or not all(f.strip() for f in fields):
            raise CoverageError(f"{path.name} line {number}: want file, text and reason separated by tabs")
        rows.append((number, fields[0].strip(), fields[1].strip(), fields[2].strip()))
    return rows


def apply_exclusions(rows, lines, branches, bins):
    """Drop the excluded points; return the problems of rows that no longer match."""
    problems = []
    excluded_bins = set()
    pointless = set()
    for number, target, text, _ in rows:
        where = f"exclusion line {number}"
        if target == "bin":
            if text not in bins:
                problems.append(f"{where}: no cover bin {text}")
            elif bins[text] > 0:
                problems.append(f"{where}: bin {text} is hit {bins[text]} times, remove the exclusion")
            else:
                excluded_bins.add(text)
            continue
        source = ROOT / target
        if not source.exists():
            problems.append(f"{where}: no file {target}")
            continue
        if text == NO_POINTS:
            if target in lines or target in branches:
                problems.append(f"{where}: {target} carries coverage points, remove the exclusion")
            else:
                pointless.add(target)
            continue
        source_lines = source.read_text().splitlines()
        found = [n for n, line in enumerate(source_lines, start=1) if text in line]
        if len(found) != 1:
            problems.append(f"{where}: {len(found)} lines of {target} contain {text!r}, want exactly one")
            continue
        span = block_span(source_lines, found[0])
        line_points = [n for n in span if n in lines.get(target, {})]
        points = [k for k in branches.get(target, {}) if k[0] in span]
        if not line_points and not points:
            problems.append(f"{where}: {target}:{found[0]} carries no coverage point")
            continue
        missed_lines = [n for n in line_points if lines[target][n] == 0]
        missed = [k for k in points if branches[target][k] == 0]
        if not missed_lines and not missed:
            problems.append(f"{where}: {target}:{found[0]} is covered, remove the exclusion")
            continue
        for number in missed_lines:
            del lines[target][number]
        for key in missed:
            del branches[target][key]
    return problems, excluded_bins, pointless


def block_span(source_lines, first):
    """Line numbers from `first` to the end that closes its begin, or `first` alone."""
    depth = 0
    for number in range(first, len(source_lines) + 1):
        code = source_lines[number - 1].split("//")[0]
        depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
        if depth <= 0:
            return range(first, number + 1)
    return range(first, first + 1)


def build_files():
    names = []
    for listing in BUILD_LISTS:
        for word in (ROOT / listing).read_text().split():
            if word.startswith("rtl/") and word not in names:
                names.append(word)
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", default="build/coverage", help="folder of the run data files")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.tsv")
    parser.add_argument("--min", type=float, default=90.0, help="lowest line and branch coverage, percent")
    parser.add_argument("--out", default="build/coverage_report")
    args = parser.parse_args()

    try:
        data = ROOT / args.data
        paths = sorted(data.glob("*.dat")) if data.is_dir() else []
        check_data(paths)
        report(f"{len(paths)} data files in {args.data}")
        by_bench = defaultdict(int)
        for path in paths:
            by_bench[path.name.rsplit("-", 1)[0]] += 1
        report("runs per testbench: " + ", ".join(f"{k} {v}" for k, v in sorted(by_bench.items())))

        merged, info = merge(paths, ROOT / args.out)
        lines, branches = read_info(info)
        bins = read_bins(merged)
        rows = read_exclusions(ROOT / args.exclusions)
        problems, excluded_bins, pointless = apply_exclusions(rows, lines, branches, bins)
        report(f"{len(rows)} exclusions in {args.exclusions}")
    except CoverageError as error:
        report(f"FAIL: {error}")
        return 1

    # Line and branch coverage per file
    print(f"{'File':34} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6}")
    total = [0, 0, 0, 0]
    for name in build_files():
        if name not in lines and name not in branches:
            if name in pointless:
                print(f"{name:34} {'no points':>13}")
                continue
            print(f"{name:34} {'no data':>13}")
            problems.append(f"{name} has no coverage data, so no run simulated it")
            continue
        line_hit = sum(1 for c in lines[name].values() if c > 0)
        line_all = len(lines[name])
        branch_hit = sum(1 for c in branches[name].values() if c > 0)
        branch_all = len(branches[name])
        total = [total[0] + line_hit, total[1] + line_all, total[2] + branch_hit, total[3] + branch_all]
        print(f"{name:34} {line_hit:6}/{line_all:<6} {percent(line_hit, line_all):6.1f} "
              f"{branch_hit:6}/{branch_all:<6} {percent(branch_hit, branch_all):6.1f}")
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    print(f"{'Total':34} {total[0]:6}/{total[1]:<6} {line_pct:6.1f} {total[2]:6}/{total[3]:<6} {branch_pct:6.1f}")
    if total[1] == 0 or total[3] == 0:
        problems.append("no line or branch points of the RTL in the data")
    if line_pct < args.min:
        problems.append(f"line coverage {line_pct:.1f} % is under {args.min:g} %")
    if branch_pct < args.min:
        problems.append(f"branch coverage {branch_pct:.1f} % is under {args.min:g} %")

    # Uncovered lines, for the next test to write
    missed_file = ROOT / args.out / "missed.txt"
    with open(missed_file, "w") as fh:
        for name in sorted(set(lines) | set(branches)):
            for line in sorted(n for n, c in lines.get(name, {}).items() if c == 0):
                fh.write(f"{name}:{line} line\n")
            for key in sorted(k for k, c in branches.get(name, {}).items() if c == 0):
                fh.write(f"{name}:{key[0]} branch {key[2]}\n")
    report(f"uncovered lines and branches listed in {args.out}/missed.txt")

    # Cover points bin by bin
    try:
        groups = expected_groups()
    except CoverageError as error:
        problems.append(str(error))
        groups = set()
    seen = {name.split(".")[0] for name in bins}
    for group in sorted(groups - seen):
        problems.append(f"covergroup {group} has no data")
    print(f"{'Cover bin':52} {'Hits':>10}")
    for name in sorted(bins):
        state = "excluded" if name in excluded_bins else ("" if bins[name] > 0 else "MISSED")
        print(f"{name:52} {bins[name]:10} {state}")
        if bins[name] == 0 and name not in excluded_bins:
            problems.append(f"cover bin {name} never hit")

    for problem in problems:
        report(f"FAIL: {problem}")
    if problems:
        return 1
    report(f"PASS: lines {line_pct:.1f} %, branches {branch_pct:.1f} %, {len(bins)} cover bins")
    return 0


if __name__ == "__main__":
    sys.exit(main())
