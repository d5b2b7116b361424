#!/usr/bin/env python3
"""Generate the mantissa log table of the MER monitor."""

import argparse
import math
from pathlib import Path

from romgen import round_entry, write_rom

IDX_W = 7
FRAC = 12
OUT_W = 12


def table():
    """Return T[i] = round(2^FRAC * log2(1 + i / 2^IDX_W)), i = 0 .. 2^IDX_W - 1."""
    values = [0]
    for i in range(1, 1 << IDX_W):
        values.append(round_entry((1 << FRAC) * math.log2(1.0 + i / (1 << IDX_W)), i))
    return values


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    root = Path(__file__).resolve().parents[1]
    parser.add_argument("--out", type=Path, default=root / "rtl" / "hd_mon_log_rom.sv")
    args = parser.parse_args()
    print(f"[gen_mer_log] computing {1 << IDX_W} entries", flush=True)
    values = table()
    assert max(values) < (1 << OUT_W)
    write_rom(args.out, "MER log table", "gen_mer_log.py", "hd_mon_log_rom", IDX_W, OUT_W, values)
    print(f"[gen_mer_log] wrote {args.out.name}, max {max(values)}", flush=True)


if __name__ == "__main__":
    main()
