#!/usr/bin/env python3
"""Power figures of the block from a Verilator VCD of the whole-block testbench."""

import argparse
import json
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv" / "tests"))
sys.path.insert(0, str(ROOT / "dv" / "model"))
import simrun  # noqa: E402
import test_top as top  # noqa: E402

OUT = ROOT / "build" / "power"
ENABLE_UNITS = ["u_timing", "u_feq", "u_adapt", "u_carrier", "u_slicer", "u_acq", "u_mon", "g_out"]
ENABLE_LIMIT = 0.30
TOGGLE_LIMIT = 0.35
GATE = "hd_clock_gate"



def flop_width(cell):
    return int(cell["parameters"].get("WIDTH", "1"), 2)


def is_flop(cell):
    return cell["type"].startswith("$") and "dff" in cell["type"]


class FlopMap:
    """Flop bits behind every clock gate, from the elaborated netlist."""

    def __init__(self, netlist):
        self.modules = netlist["modules"]
        self.memo = {}

    def by_clock(self, name):
        """Map a clock source of module `name` to the flop bits it clocks, through the hierarchy."""
        if name in self.memo:
            return self.memo[name]
        module = self.modules[name]
        gate_out = {}
        for cell_name, cell in module["cells"].items():
            if cell["type"].startswith(GATE):
                for bit in cell["connections"]["o_clk"]:
                    gate_out[bit] = cell_name
        port_bit = {}
        for port_name, port in module["ports"].items():
            if port["direction"] == "input":
                for index, bit in enumerate(port["bits"]):
                    port_bit[bit] = (port_name, index)

        def classify(bit):
            if bit in gate_out:
                return ("gate", gate_out[bit])
            if bit in port_bit:
                return ("port",) + port_bit[bit]
            return ("other",)

        result = defaultdict(int)
        for cell_name, cell in module["cells"].items():
            if is_flop(cell):
                result[classify(cell["connections"]["CLK"][0])] += flop_width(cell)
            elif cell["type"] in self.modules and not cell["type"].startswith(GATE):
                for key, count in self.by_clock(cell["type"]).items():
                    if key[0] == "port":
                        result[classify(cell["connections"][key[1]][key[2]])] += count
                    elif key[0] == "gate":
                        result[("gate", f"{cell_name}.{key[1]}")] += count
                    else:
                        result[key] += count
        self.memo[name] = dict(result)
        return self.memo[name]


def netlist(build_name):
    path = OUT / f"{build_name}.json"
    script = OUT / f"{build_name}.ys"
    script.write_text(f"read_slang --keep-hierarchy --ignore-assertions -f rtl/hd_{build_name}.f "
                      f"--top hd_top\nproc\nopt_clean\nwrite_json {path}\n")
    print(f"[power] elaborating the {build_name} build with yosys", flush=True)
    subprocess.run(["yosys", "-q", "-s", str(script)], cwd=ROOT, check=True,
                   env={"TMPDIR": "/tmp", "PATH": subprocess.os.environ["PATH"]})
    return json.loads(path.read_text())


def gate_weights(build_name):
    """Flop bits per gate path below hd_top, and the free-running bits of each top instance."""
    flops = FlopMap(netlist(build_name))
    weights = {}
    free = defaultdict(int)
    top_cells = flops.modules["hd_top"]["cells"]
    for cell_name, cell in top_cells.items():
        if cell["type"] not in flops.modules or cell["type"].startswith(GATE):
            continue
        for key, count in flops.by_clock(cell["type"]).items():
            if key[0] == "gate":
                weights[f"{cell_name}.{key[1]}"] = count
            else:
                free[cell_name] += count
    return weights, free


def parse_vcd(path):
    """Time-weighted share of the high level of every latched gate enable, keyed by gate path."""
    ids = {}
    scope = []
    level = {}
    since = {}
    high = defaultdict(int)
    start = end = None
    now = 0
    with open(path) as fh:
        for line in fh:
            line = line.strip()
            if line.startswith("$scope"):
                scope.append(line.split()[2])
            elif line.startswith("$upscope"):
                scope.pop()
            elif line.startswith("$var"):
                fields = line.split()
                if fields[4] == "en_latched":
                    ids.setdefault(fields[3], []).append(".".join(scope))
            elif line.startswith("#"):
                now = int(line[1:])
                start = now if start is None else start
                end = now
            elif line[:1] in "01" and line[1:] in ids:
                code = line[1:]
                value = int(line[0])
                if level.get(code) == 1:
                    high[code] += now - since[code]
                level[code] = value
                since[code] = now
    share = {}
    for code, paths in ids.items():
        if level.get(code) == 1:
            high[code] += end - since[code]
        for scope_path in paths:
            share[scope_path] = high[code] / max(end - start, 1)
    return share, end - start


def vcd_key(scope_path):
    """Gate path below hd_top from a VCD scope, with generate indices as the netlist writes them."""
    parts = scope_path.split(".")
    below = parts[parts.index("u_top") + 1:]
    return re.sub(r"\((\d+)\)", r"[\1]", ".".join(below))


def traced_testbench():
    defines, sources = simrun.file_list("large")
    print("[power] building the traced testbench", flush=True)
    return simrun.build("tb_power_large", "hd_power_tb",
                        sources + top.TB_SOURCES + ["dv/tb/hd_power_tb.sv"], defines,
                        extra_args=["--trace"])


def enable_figure(args):
    build = top.Build("large")
    baud = 28e6
    OUT.mkdir(parents=True, exist_ok=True)
    binary = traced_testbench()
    sim = top.TopRun("power_enable", build, baud, order=0, esn0=25.0, cfo=2000.0)
    cfg = top.run_cfg(build, baud, order=0)
    sim.preamble(cfg, top.centre_taps(build))
    cycles = args.symbols * int(round(480e6 / baud))
    sim.add("WAIT", cycles + 4000)
    sim.finish()
    run_dir = OUT / "enable"
    run_dir.mkdir(parents=True, exist_ok=True)
    (run_dir / "script.txt").write_text("\n".join(sim.lines) + "\n")
    vcd = run_dir / "enable.vcd"
    plusargs = [f"+{k}={v}" for k, v in sim.plusargs.items()] + ["+mute"]
    plusargs += [f"+script={run_dir / 'script.txt'}", f"+outdir={run_dir}",
                 f"+max_cycles={cycles + 200000}", f"+vcd={vcd}", f"+window={cycles}"]
    print(f"[power] simulating {args.symbols} symbols at 28 Mbaud", flush=True)
    result = subprocess.run([str(binary), "+verilator+seed+1", "+verilator+rand+reset+2"] + plusargs,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            cwd=run_dir, timeout=3600)
    (run_dir / "sim.log").write_text(result.stdout)
    if result.returncode != 0 or "TB PASSED" not in result.stdout:
        sys.stdout.write(result.stdout[-3000:])
        raise SystemExit("[power] the simulation failed")
    weights, free = gate_weights("large")
    share, span = parse_vcd(vcd)
    print(f"[power] {len(share)} traced enables over {span} time units", flush=True)
    shares = {vcd_key(path): value for path, value in share.items()}
    missing = [g for g in weights if g not in shares]
    if missing:
        raise SystemExit(f"[power] {len(missing)} gates have no traced enable, first {missing[:3]}")
    total = high = 0
    print(f"{'unit':<12}{'gated flops':>12}{'enable':>9}{'free flops':>12}")
    for unit in ENABLE_UNITS:
        gates = [g for g in weights if g.split(".")[0].split("[")[0] == unit]
        unit_flops = sum(weights[g] for g in gates)
        unit_high = sum(weights[g] * shares[g] for g in gates)
        free_flops = sum(v for k, v in free.items() if k.split("[")[0] == unit)
        if unit_flops:
            print(f"{unit:<12}{unit_flops:>12}{unit_high / unit_flops:>9.1%}{free_flops:>12}")
        total += unit_flops
        high += unit_high
    figure = high / total
    verdict = "met" if figure <= ENABLE_LIMIT else "missed"
    print(f"[power] datapath enables high in {figure:.1%} of cycles at 28 Mbaud, limit "
          f"{ENABLE_LIMIT:.0%}: {verdict}", flush=True)
    return 0 if figure <= ENABLE_LIMIT else 1


# Units whose flops must hold while their enable is low. The sample-rate units, the read side of
# hd_out and the host read path of hd_mon run on purpose in idle mode, and hd_regs and hd_pwr are
# never gated.
GATED_UNITS = ["u_feq", "u_adapt", "u_carrier", "u_slicer", "u_acq", "u_mon"]
UNGATED_NAMES = re.compile(r"^(rd_|read_)")


def gating_check(_args):
    build = top.Build("large")
    baud = 110e6
    OUT.mkdir(parents=True, exist_ok=True)
    binary = traced_testbench()
    sim = top.TopRun("power_gating", build, baud, order=0, esn0=30.0)
    cfg = top.run_cfg(build, baud, order=0)
    sim.preamble(cfg, top.centre_taps(build))
    sim.wait_symbols(300)
    for pol in range(build.npol):
        sim.add("READY", pol, 500, 0, 1, 1)
    for _ in range(3):
        sim.w(top.CTRL, 1 << 3)
        sim.add("WAIT", 3000)
        sim.w(top.CTRL, 0)
        sim.wait_symbols(300)
    sim.finish()
    run_dir = OUT / "gating"
    run_dir.mkdir(parents=True, exist_ok=True)
    (run_dir / "script.txt").write_text("\n".join(sim.lines) + "\n")
    vcd = run_dir / "gating.vcd"
    plusargs = [f"+{k}={v}" for k, v in sim.plusargs.items()] + ["+mute", "+gating"]
    plusargs += [f"+script={run_dir / 'script.txt'}", f"+outdir={run_dir}",
                 f"+max_cycles={sim.max_cycles}", f"+vcd={vcd}"]
    print("[power] simulating three idle periods at 110 Mbaud", flush=True)
    result = subprocess.run([str(binary), "+verilator+seed+1", "+verilator+rand+reset+2"] + plusargs,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            cwd=run_dir, timeout=3600)
    (run_dir / "sim.log").write_text(result.stdout)
    windows = result.stdout.count("POWER: enables low")
    if result.returncode != 0 or "TB PASSED" not in result.stdout or windows < 3:
        sys.stdout.write(result.stdout[-3000:])
        raise SystemExit(f"[power] the simulation failed ({windows} idle periods seen)")
    changes = flop_changes(vcd)
    print(f"{'unit':<12}{'flop bits':>10}{'changes while gated':>22}")
    failed = False
    for unit in GATED_UNITS:
        bits, count, names = changes.get(unit, (0, 0, set()))
        if bits == 0:
            continue
        print(f"{unit:<12}{bits:>10}{count:>22}  {' '.join(sorted(names)[:4])}")
        failed |= count > 0
    verdict = "some units toggle" if failed else "no flop toggles"
    print(f"[power] {windows} idle periods checked: {verdict} while their enable is low", flush=True)
    return 1 if failed else 0


def flop_changes(path):
    """Changes of registers (names ending in _r) per unit at clock edges that the enable blocked.

    A change at time t counts when en_feq held 0 and the datapath reset was inactive before t,
    because every gate latches its enable while the clock is low, the unit enables all follow
    en_feq, and a reset opens every gate.
    """
    codes = {}
    bits = defaultdict(int)
    scope = []
    count = defaultdict(int)
    names = defaultdict(set)
    enable_code = None
    reset_code = None
    enable = 1
    reset_n = 0
    block = []

    def flush():
        nonlocal enable, reset_n
        gated = enable == 0 and reset_n == 1
        for code, value in block:
            if code == enable_code:
                enable = value
            elif code == reset_code:
                reset_n = value
            elif gated:
                for unit, name in codes.get(code, ()):
                    count[unit] += 1
                    names[unit].add(name)

    with open(path) as fh:
        header = True
        for line in fh:
            line = line.strip()
            if header:
                if line.startswith("$scope"):
                    scope.append(line.split()[2])
                elif line.startswith("$upscope"):
                    scope.pop()
                elif line.startswith("$var"):
                    fields = line.split()
                    name = re.sub(r"[\\[(].*", "", fields[4])
                    if scope and scope[-1] == "u_top" and name == "en_feq":
                        enable_code = fields[3]
                    if scope and scope[-1] == "u_top" and name == "dp_rst_n":
                        reset_code = fields[3]
                    if "u_top" in scope and name.endswith("_r") and not UNGATED_NAMES.match(name):
                        below = scope[scope.index("u_top") + 1:]
                        unit = re.sub(r"[\\[(].*", "", below[0]) if below else ""
                        if unit in GATED_UNITS:
                            codes.setdefault(fields[3], []).append((unit, name))
                            bits[unit] += int(fields[2])
                elif line.startswith("$enddefinitions"):
                    header = False
                continue
            if not line:
                continue
            if line.startswith("#"):
                flush()
                block = []
            elif line[:1] in "01xz":
                block.append((line[1:], 1 if line[0] == "1" else 0))
            elif line[:1] in "br":
                block.append((line.split()[1], None))
        flush()
    if enable_code is None or reset_code is None:
        raise SystemExit("[power] en_feq or dp_rst_n is not in the VCD")
    return {unit: (bits[unit], count[unit], names[unit]) for unit in bits}


def toggle_figure(_args):
    # Fail until the tracking and CMA runs with a full VCD are written
    print("[power] the toggle figure needs a 20,000-symbol tracking run after a sequencer lock and a "
          "CMA run, both with a full VCD; that run is not written, so nothing was measured.", flush=True)
    return 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    p_enable = sub.add_parser("enable", help="share of cycles with the datapath enables high")
    p_enable.add_argument("--symbols", type=int, default=500)
    sub.add_parser("toggle", help="flop toggles per symbol in tracking against CMA")
    sub.add_parser("gating", help="no register of a gated unit changes while its enable is low")
    args = parser.parse_args()
    if args.command == "enable":
        return enable_figure(args)
    if args.command == "gating":
        return gating_check(args)
    return toggle_figure(args)


if __name__ == "__main__":
    sys.exit(main())
