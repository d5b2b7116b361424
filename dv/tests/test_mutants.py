"""Baseline check of the mutant runner"""

import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

UNIT = "def add(a, b):\n    return a + b\n"

TESTS = {
    "test_unit.py": (
        "import sys\n"
        "from pathlib import Path\n"
        "sys.path.insert(0, str(Path(__file__).resolve().parents[1] / 'src'))\n"
        "from unit import add\n\n\n"
        "def test_add():\n"
        "    assert add(2, 3) == 5\n"),
    "test_broken.py": "def test_broken():\n    assert False\n",
    "test_hang.py": "import time\n\n\ndef test_hang():\n    time.sleep(60)\n",
}

HEADER = "id\tkind\tfile\tline\told\tnew\ttest\n"
ROWS = {
    "M01": ("return a + b", "return a - b", "tests/test_unit.py"),
    "M02": ("return a + b", "return a * b", "tests/test_unit.py"),
    "M03": ("return a + b", "return a - b", "tests/test_broken.py"),
    "M04": ("return a + b", "return a - b", "tests/test_hang.py"),
    "M05": ("return a + b", "return a - b", "tests/test_unit.py::test_missing"),
}


def report(text):
    print(f"[mutants] {text}", flush=True)


def make_tree(path):
    (path / "scripts").mkdir(parents=True)
    shutil.copy2(ROOT / "scripts" / "mutants.py", path / "scripts" / "mutants.py")
    (path / "src").mkdir()
    (path / "src" / "unit.py").write_text(UNIT)
    (path / "tests").mkdir()
    for name, text in TESTS.items():
        (path / "tests" / name).write_text(text)
    (path / "pytest.ini").write_text("[pytest]\n")
    (path / ".gitignore").write_text("build/\n__pycache__/\n")
    table = HEADER + "".join(f"{ident}\tdatapath\tsrc/unit.py\t2\t{old}\t{new}\t{test}\n"
                             for ident, (old, new, test) in ROWS.items())
    (path / "table.tsv").write_text(table)
    subprocess.run(["git", "init", "-q"], cwd=path, check=True)


def run_rows(path, *args):
    cmd = [sys.executable, "scripts/mutants.py", "run", "--table", "table.tsv", "--jobs", "2", *args]
    report(" ".join(cmd[1:]))
    result = subprocess.run(cmd, cwd=path, capture_output=True, text=True, timeout=120)
    lines = [line for line in result.stdout.splitlines() if line.startswith("[")]
    for line in lines:
        report(f"  {line}")
    return result.returncode, lines


def test_failing_test_is_no_kill(tmp_path):
    make_tree(tmp_path)
    code, lines = run_rows(tmp_path, "M01", "M02", "M03")

    # One clean run per distinct test, ahead of its mutants
    baselines = [line.split(" in ")[0] for line in lines if line.startswith("[baseline] tests/")]
    assert sorted(baselines) == ["[baseline] tests/test_broken.py failed", "[baseline] tests/test_unit.py passed"]
    clean = next(index for index, line in enumerate(lines) if line.startswith("[baseline] tests/test_unit.py"))
    assert all(index > clean for index, line in enumerate(lines) if "killed" in line)

    # Kills on the passing test, no mutant applied for the failing one
    assert any(line.startswith("[mutants] M01 src/unit.py:2 killed by tests/test_unit.py::test_add")
               for line in lines)
    assert any(line.startswith("[mutants] M02 src/unit.py:2 killed by tests/test_unit.py::test_add")
               for line in lines)
    assert "[mutants] M03 src/unit.py:2 baseline failed" in lines
    assert not (tmp_path / "build" / "mutants" / "M03").exists()
    assert any(line.startswith("[mutants] 2 killed, 0 failed, 1 baseline failed,") for line in lines)
    assert code == 1


def test_timeout_and_error_fail_baseline(tmp_path):
    make_tree(tmp_path)
    code, lines = run_rows(tmp_path, "M04", "M05", "--timeout", "5")
    assert any(line.startswith("[baseline] tests/test_hang.py timeout") for line in lines)
    assert any(line.startswith("[baseline] tests/test_unit.py::test_missing error") for line in lines)
    assert "[mutants] M04 src/unit.py:2 baseline failed" in lines
    assert "[mutants] M05 src/unit.py:2 baseline failed" in lines
    assert any(line.startswith("[mutants] 0 killed, 0 failed, 2 baseline failed,") for line in lines)
    assert code == 1


def test_no_baseline_counts_any_failure(tmp_path):
    make_tree(tmp_path)
    code, lines = run_rows(tmp_path, "M03", "--no-baseline")
    assert not any(line.startswith("[baseline]") for line in lines)
    assert any(line.startswith("[mutants] M03 src/unit.py:2 killed by tests/test_broken.py::test_broken")
               for line in lines)
    assert code == 0
