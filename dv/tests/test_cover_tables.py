"""Constant tables read at every address against the model's tables"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import simrun  # noqa: E402
from hd_model import carrier, mon  # noqa: E402

SOURCES = ["rtl/hd_sincos_rom.sv", "rtl/hd_mon_log_rom.sv", "dv/tb/hd_rom_tb.sv"]


def read_tables(tmp_path):
    binary = simrun.build("rom_tb", "hd_rom_tb", SOURCES)
    dump = tmp_path / "tables.txt"
    print("[tables] reading every address of the sine and log tables", flush=True)
    simrun.run(binary, [f"+dump={dump}"])
    tables = {"SINE": {}, "LOG": {}}
    for line in dump.read_text().splitlines():
        name, address, value = line.split()
        tables[name][int(address)] = int(value)
    return tables


def test_every_table_address(tmp_path):
    tables = read_tables(tmp_path)
    sine = [tables["SINE"].get(a) for a in range(1024)]
    log = [tables["LOG"].get(a) for a in range(128)]
    wrong_sine = [a for a in range(1024) if sine[a] != carrier.TABLE[a]]
    wrong_log = [a for a in range(128) if log[a] != int(mon.LOG_TABLE[a])]
    print(f"[tables] sine: {1024 - len(wrong_sine)} of 1024 match, log: {128 - len(wrong_log)} of 128 match",
          flush=True)
    assert not wrong_sine, f"sine table differs from the carrier model at addresses {wrong_sine[:8]}"
    assert not wrong_log, f"log table differs from the monitor model at addresses {wrong_log[:8]}"
