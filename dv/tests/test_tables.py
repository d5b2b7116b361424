"""Generated constant tables match their generators"""

import subprocess
import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]


@pytest.mark.parametrize("generator,table", [
    ("gen_sincos.py", "hd_sincos_rom.sv"),
    ("gen_mer_log.py", "hd_mon_log_rom.sv"),
])
def test_table_matches_generator(tmp_path, generator, table):
    out = tmp_path / table
    subprocess.run([sys.executable, str(ROOT / "scripts" / generator), "--out", str(out)], check=True)
    print(f"comparing {table} with a fresh run of {generator}")
    assert out.read_text() == (ROOT / "rtl" / table).read_text()
