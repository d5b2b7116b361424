#!/usr/bin/env python3
"""Gate-level reset check of a synthesized netlist in Icarus Verilog"""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent

# Outputs that must be known in reset and after it, per top module
CONTROL_OUTPUTS = {
    "hd_top": ["o_m_axis_tvalid", "o_m_axis_tuser", "o_pready", "o_pslverr", "o_irq"],
    "hd_out": ["o_tvalid", "o_tuser", "o_overflow", "o_tag_done", "o_level"],
    "hd_regs": ["o_pready", "o_pslverr", "o_irq", "o_dp_rst_n", "o_srst", "o_idle", "o_run",
                "o_cfg", "o_commit_arm", "o_restart", "o_capture", "o_snapshot", "o_tap_we",
                "o_cap_rd"],
    "hd_pwr": ["o_src_open", "o_en_front", "o_en_timing", "o_en_feq", "o_en_adapt", "o_en_carrier",
               "o_en_slicer", "o_en_acq", "o_en_mon", "o_en_out", "o_bank_en", "o_trim"],
    "hd_mon": ["o_cap_rvalid", "o_cap_busy", "o_snap_hold", "o_capture_done", "o_snapshot_done",
               "o_sat"],
    "hd_acq": ["o_eq_mode", "o_track", "o_fd_mode", "o_restart", "o_restart_init", "o_lock",
               "o_lock_stream", "o_mse_valid", "o_state", "o_restarts", "o_fail", "o_sat"],
}
CLOCK = "i_clk"
RESET = "i_rst_n"
PORT_RE = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?([A-Za-z_]\w*)\s*;")


def fail(message):
    print(f"[gate] FAIL: {message}")
    sys.exit(1)


def cell_models():
    """ASAP7 RVT cell models of the flow, with the empty physical cells last."""
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        fail("FLOW_HOME is not set")
    cells = Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(cells.glob("*RVT*.v")) + [cells / "empty.v"]
    if len(models) < 2 or not all(model.is_file() for model in models):
        fail(f"no ASAP7 cell models in {cells}")
    return models


def read_ports(netlist, top):
    ports = []
    inside = False
    with open(netlist, errors="replace") as handle:
        for line in handle:
            if not inside:
                inside = re.match(rf"^\s*module\s+{top}\s*\(", line) is not None
                continue
            if line.lstrip().startswith("endmodule"):
                break
            match = PORT_RE.match(line)
            if match:
                direction, msb, lsb, name = match.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                ports.append((direction, width, name))
    if not ports:
        fail(f"no port list of {top} in {netlist}")
    return ports


def write_ports(path, top, ports):
    names = {name for _, _, name in ports}
    controls = CONTROL_OUTPUTS[top]
    missing = [name for name in controls + [CLOCK, RESET] if name not in names]
    if missing:
        fail(f"{top} has no port named {', '.join(missing)}")

    lines = []
    for direction, width, name in ports:
        kind = "reg" if direction == "input" else "wire"
        vector = f"[{width - 1}:0] " if width > 1 else ""
        lines.append(f"  {kind} {vector}{name};")

    # Drive every input but the clock and reset low
    lines.append("")
    lines.append("  task automatic drive_idle;")
    lines.append("    begin")
    for direction, _, name in ports:
        if direction == "input" and name not in (CLOCK, RESET):
            lines.append(f"      {name} = '0;")
    lines.append("    end")
    lines.append("  endtask")

    # Count control outputs holding X or Z
    lines.append("")
    lines.append("  task automatic check_known(input string when);")
    lines.append("    begin")
    for name in controls:
        lines.append(f"      if (^{name} === 1'bx) begin")
        lines.append(f"        if (errors < 20) $display(\"[gate] {name} unknown %s: %b\", when, {name});")
        lines.append("        errors++;")
        lines.append("      end")
    lines.append("    end")
    lines.append("  endtask")
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--top", required=True, choices=sorted(CONTROL_OUTPUTS))
    parser.add_argument("--work", type=Path, required=True)
    args = parser.parse_args()

    models = cell_models()
    if not args.netlist.is_file():
        fail(f"netlist {args.netlist} is missing")

    # Generate the port declarations and build
    args.work.mkdir(parents=True, exist_ok=True)
    print(f"[gate] reading the ports of {args.top} from {args.netlist}")
    write_ports(args.work / "gate_ports.vh", args.top, read_ports(args.netlist, args.top))
    binary = args.work / f"{args.top}.vvp"
    build = ["iverilog", "-g2012", "-o", str(binary), f"-DGATE_TOP={args.top}", f"-I{args.work}",
             *map(str, models), str(HERE / "fakeram7_2048x39.v"),
             str(args.netlist), str(HERE / "hd_gate_tb.sv")]
    print(f"[gate] building with {len(models)} cell model files")
    if subprocess.run(build).returncode != 0:
        fail("iverilog did not build the netlist")

    # Run and take the verdict from the testbench
    print("[gate] running")
    run = subprocess.run(["vvp", "-n", str(binary)], capture_output=True, text=True)
    print(run.stdout, end="")
    if run.returncode != 0:
        fail(f"vvp exited with {run.returncode}: {run.stderr.strip()}")
    if "[gate] PASS" not in run.stdout.splitlines():
        fail("the testbench did not pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
