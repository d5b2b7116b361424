"""Verilator build and run helpers shared by the tests."""

import fcntl
import hashlib
import os
import subprocess
import sys
import time
import uuid
from contextlib import contextmanager
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BUILD = ROOT / "build"

# Line, branch and covergroup coverage, turned on by the test target of the Makefile
COVERAGE = os.environ.get("HD_COVERAGE", "0") == "1"
COVERAGE_DIR = BUILD / "coverage"
COVERAGE_CONFIG = "dv/coverage.vlt"
# Cover point files, each bound into the module that a build must contain for it
COVER_BINDS = {"dv/tb/hd_tb.sv": "dv/tb/hd_cover.sv", "rtl/hd_regs.sv": "dv/tb/hd_cover_regs.sv",
               "rtl/hd_adapt.sv": "dv/tb/hd_cover_adapt.sv"}


def file_list(build="large"):
    """Return (defines, sources) of an RTL file list, paths relative to the repository."""
    defines = []
    sources = []
    for line in (ROOT / "rtl" / f"hd_{build}.f").read_text().split():
        if line.startswith("+define+"):
            defines.append(line[len("+define+"):])
        elif line.startswith("+incdir+"):
            continue
        else:
            sources.append(line)
    return defines, sources


def _memory_gb():
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemTotal:"):
            return int(line.split()[1]) // (1024 * 1024)
    return 8


@contextmanager
def build_slot():
    """Hold one of a few build slots, because a full testbench build takes up to 4 GB.

    HD_BUILD_SLOTS sets the number of slots (default: one per 5 GB of memory) and HD_BUILD_LOCK_DIR
    where their locks live, so that several checkouts on one machine can share them.
    """
    slots = int(os.environ.get("HD_BUILD_SLOTS", "0")) or max(1, _memory_gb() // 5)
    lock_dir = Path(os.environ.get("HD_BUILD_LOCK_DIR", str(BUILD)))
    lock_dir.mkdir(parents=True, exist_ok=True)
    while True:
        for slot in range(slots):
            handle = open(lock_dir / f"slot{slot}.lock", "w")
            try:
                fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
            except BlockingIOError:
                handle.close()
                continue
            try:
                yield
            finally:
                fcntl.flock(handle, fcntl.LOCK_UN)
                handle.close()
            return
        time.sleep(1)


def build(name, top, sources, defines=(), extra_args=(), threads=None):
    """Build a Verilator binary for `top` in build/<name>, skipping the build when nothing changed."""
    out = BUILD / name
    out.mkdir(parents=True, exist_ok=True)
    paths = [ROOT / s for s in sources]
    # Compile on two threads at most, because a build slot holds 5 GB and each compiler of the full
    # testbench takes about 1.5 GB besides Verilator's own 1.7 GB
    jobs = threads or int(os.environ.get("HD_BUILD_JOBS", "0")) or min(2, len(os.sched_getaffinity(0)))
    cmd = [
        "verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "-x-assign", "unique", "-x-initial", "unique",
        "--top-module", top, "-Mdir", str(out / "obj"),
        # Keep gcc 12 from vectorizing copies of wide signals with aligned stores to members that
        # are only 8-byte aligned, which crashed the full testbench
        "-CFLAGS", "-fno-tree-vectorize -I" + str(ROOT / "rtl"),
        # Optimize the per-cycle code and compile the run-once code (constructors, coverage
        # registration) without optimization, which takes most of the compile time otherwise
        "-MAKEFLAGS", "OPT_FAST=-O2 OPT_SLOW=-O0",
    ]
    cmd += [f"+define+{d}" for d in defines]
    cmd += list(extra_args)

    # Instrument the RTL only, and bind the cover points into the top-level testbench
    if COVERAGE:
        cmd += ["--coverage-line", "--coverage-user"]
        paths.insert(0, ROOT / COVERAGE_CONFIG)
        paths += [ROOT / bound for target, bound in COVER_BINDS.items() if target in sources]
    cmd += [str(p) for p in paths]

    # Skip the build when neither the sources nor the command changed. The thread count stays out of
    # the digest, so that a binary built up front on every core serves the test workers.
    digest = hashlib.sha256(repr(cmd).encode())

    # Compile every C++ file on its own. Verilator concatenates them into one part per thread by
    # default, and gcc takes several times longer on such a part than on its files one by one.
    cmd[cmd.index("-Mdir") + 2:cmd.index("-Mdir") + 2] = ["-j", str(jobs), "--output-groups", "0"]
    for p in paths:
        digest.update(p.read_bytes())
    stamp = out / "stamp"
    binary = out / "obj" / f"V{top}"

    # Serialize builds of one folder, because parallel test workers share it
    with open(BUILD / f"{name}.build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if stamp.exists() and binary.exists() and stamp.read_text() == digest.hexdigest():
            return binary
        print(f"[build] {name}: verilator {top}", flush=True)
        log = out / "build.log"
        with build_slot(), open(log, "w") as fh:
            result = subprocess.run(cmd, stdout=fh, stderr=subprocess.STDOUT, cwd=ROOT)
        if result.returncode != 0:
            sys.stdout.write(log.read_text()[-4000:])
            raise RuntimeError(f"verilator build of {name} failed, see {log}")
        stamp.write_text(digest.hexdigest())
    return binary


def coverage_args(binary):
    """Return the plusarg that gives one run its own coverage data file, or nothing without coverage."""
    if not COVERAGE:
        return []
    COVERAGE_DIR.mkdir(parents=True, exist_ok=True)
    path = COVERAGE_DIR / f"{Path(binary).parent.parent.name}-{uuid.uuid4().hex[:12]}.dat"
    return [f"+verilator+coverage+file+{path}"]


def run(binary, plusargs=(), seed=1, timeout=1800, cwd=None):
    """Run a built simulation with random initial state; return its stdout. Fails on a non-zero exit."""
    cmd = [str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2"] + list(plusargs)
    cmd += coverage_args(binary)
    result = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            timeout=timeout, cwd=cwd or binary.parent.parent)
    if result.returncode != 0 or "%Error" in result.stdout or "ASSERTION FAILED" in result.stdout.upper():
        sys.stdout.write(result.stdout[-6000:])
        raise AssertionError(f"simulation {binary.name} failed (exit {result.returncode})")
    return result.stdout
