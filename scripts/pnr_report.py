#!/usr/bin/env python3
"""Layout sign-off check of one unit"""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    return path.read_text(errors="replace")


def last_match(pattern, text, what):
    found = re.findall(pattern, text, re.MULTILINE)
    if not found:
        raise Missing(f"no {what} in the logs")
    return found[-1]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="flow work folder of the unit")
    parser.add_argument("design", help="design nickname, such as hd_out_HD_LARGE")
    parser.add_argument("--result", type=Path, help="file that receives PASS or FAIL")
    args = parser.parse_args()
    verdict = check(args)
    if args.result:
        args.result.write_text("PASS\n" if verdict == 0 else "FAIL\n")
    return verdict


def check(args):
    try:
        return decide(args)
    except Missing as error:
        print(f"[pnr] {args.design} FAIL: {error}")
        return 1


def decide(args):
    logs = args.work / "logs" / "asap7" / args.design / "base"
    signoff = read(logs / "signoff.log")
    route = read(logs / "5_2_route.log")

    # Gather the figures
    cells, macros = last_match(r"^layout cells (\d+) macros (\d+)$", signoff, "cell count")
    area, util = last_match(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization", signoff,
                            "design area")
    routable, unrouted = last_match(r"^layout nets routable (\d+) unrouted (\d+)$", signoff,
                                    "net count")
    drc = last_match(r"Number of violations = (\d+)", route, "router violation count")
    timing = {}
    for corner in CORNERS:
        for check in CHECKS:
            wns, tns = last_match(
                rf"^layout timing {corner} {check} wns (-?[\d.]+|INF|-INF) tns (-?[\d.]+)$",
                signoff, f"{check} timing at {corner}")
            timing[corner, check] = (float(wns), float(tns))

    # Print the summary
    print(f"[pnr] {args.design}")
    print(f"  cells           {int(cells):,} ({macros} macros)")
    print(f"  area            {float(area):,.0f} um^2, {float(util):.0f}% utilization")
    print(f"  routed nets     {int(routable) - int(unrouted):,} of {int(routable):,}")
    print(f"  router DRC      {drc}")
    for (corner, check), (wns, tns) in timing.items():
        print(f"  {corner} {check:5}       WNS {wns:8.1f} ps  TNS {tns:10.1f} ps")

    # Decide
    failures = []
    if int(unrouted):
        failures.append(f"{unrouted} unrouted nets")
    if int(drc):
        failures.append(f"{drc} router DRC violations")
    for (corner, check), (wns, tns) in timing.items():
        if wns < 0 or tns < 0:
            failures.append(f"negative {check} slack at {corner}")
    if failures:
        print("[pnr] FAIL: " + ", ".join(failures))
        return 1
    print("[pnr] PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
