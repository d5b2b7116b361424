#!/usr/bin/env python3
"""Generate the quarter-wave sine table of the carrier NCO."""

import argparse
import math
from pathlib import Path

from romgen import round_entry, write_rom

ADDR_W = 10
AMP = 65535
PHASE_STEPS = 4096


def table():
    """Return T[k] = round(AMP * sin(2*pi*(k + 0.5) / PHASE_STEPS)), k = 0 .. 2^ADDR_W - 1."""
    return [round_entry(AMP * math.sin(2.0 * math.pi * (k + 0.5) / PHASE_STEPS), k) for k in range(1 << ADDR_W)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    root = Path(__file__).resolve().parents[1]
    parser.add_argument("--out", type=Path, default=root / "rtl" / "hd_sincos_rom.sv")
    args = parser.parse_args()
    print(f"[gen_sincos] computing {1 << ADDR_W} entries", flush=True)
    values = table()
    assert max(values) <= AMP and min(values) >= 0
    write_rom(args.out, "Quarter-wave sine table", "gen_sincos.py", "hd_sincos_rom", ADDR_W, 16, values)
    print(f"[gen_sincos] wrote {args.out.name}, max {max(values)}, min {min(values)}", flush=True)


if __name__ == "__main__":
    main()
