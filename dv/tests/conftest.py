"""Shared pytest settings"""

import os
import sys
import threading
import time
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

# Files whose cases run longest, started first so that parallel workers finish together
LONG_FIRST = ["test_acq_top.py", "test_carrier_top.py", "test_idle_top.py", "test_pwr_top.py",
              "test_dfe_top.py", "test_acq_target_top.py", "test_top.py", "test_mon_top.py",
              "test_adapt_top.py"]

# Top-level builds made up front by --prebuild, and what became of them
TOP_BUILDS = ("large", "small")
_prebuild = {"threads": [], "failed": []}


def pytest_addoption(parser):
    parser.addoption("--prebuild", action="store_true",
                     help="build the top-level testbenches on every core while the first cases run")


def pytest_configure(config):
    config.addinivalue_line("markers", "slow: long run, left out of CI with -m 'not slow'")

    # Let the up-front builds of the main process go first, because every top-level case waits for them
    if config.getoption("prebuild") and hasattr(config, "workerinput"):
        os.nice(5)


def prebuild_one(name, threads):
    import test_top

    started = time.monotonic()
    try:
        test_top.build_top(name, threads=threads)
    except Exception as error:
        _prebuild["failed"].append(f"{name}: {error}")
        print(f"\n[prebuild] {name} testbench failed: {error}", flush=True)
        return
    print(f"\n[prebuild] {name} testbench ready after {time.monotonic() - started:.0f} s", flush=True)


def pytest_sessionstart(session):
    config = session.config
    if not config.getoption("prebuild") or hasattr(config, "workerinput"):
        return

    # Build every top-level testbench at once in the main process. Each build takes an equal share
    # of the cores, and a test worker that needs one waits on its build lock and then finds it done.
    cores = len(os.sched_getaffinity(0))
    threads = max(1, cores // len(TOP_BUILDS))
    print(f"\n[prebuild] top-level testbenches {', '.join(TOP_BUILDS)}, {threads} threads each", flush=True)
    for name in TOP_BUILDS:
        thread = threading.Thread(target=prebuild_one, args=(name, threads), daemon=True)
        thread.start()
        _prebuild["threads"].append(thread)


@pytest.fixture(autouse=True)
def top_builds_ready(request):
    # Wait for the up-front builds during setup, so that a case's call time is its own run
    if request.config.getoption("prebuild") and request.node.path.name.endswith("_top.py"):
        import test_top

        for name in TOP_BUILDS:
            test_top.build_top(name)


def pytest_collection_modifyitems(config, items):
    def rank(item):
        name = item.path.name
        return LONG_FIRST.index(name) if name in LONG_FIRST else len(LONG_FIRST)

    items.sort(key=rank)


def pytest_sessionfinish(session, exitstatus):
    for thread in _prebuild["threads"]:
        thread.join()

    # A failed build up front fails the run, even when no case asked for that testbench
    if _prebuild["failed"]:
        print("\n[prebuild] failed: " + "; ".join(_prebuild["failed"]), flush=True)
        session.exitstatus = 1
