#!/usr/bin/env python3
"""Power figures of the block from a Verilator VCD of the whole-block testbench."""

import argparse
import json
import os
import re
import subprocess
import sys
import threading
import time
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv" / "tests"))
sys.path.insert(0, str(ROOT / "dv" / "model"))
import numpy as np  # noqa: E402
import simrun  # noqa: E402
import test_acq_top as acq_top  # noqa: E402
import test_adapt_top as adapt_top  # noqa: E402
import test_top as top  # noqa: E402
from hd_model import acq, channel, registers  # noqa: E402

OUT = ROOT / "build" / "power"
ENABLE_UNITS = ["u_timing", "u_feq", "u_adapt", "u_carrier", "u_dfe", "u_slicer", "u_acq", "u_mon", "g_out"]
ENABLE_LIMIT = 0.30

# The unit gate of hd_timing clocks the NCO, the divider, the loop filter and the input delay line,
# which run at the sample rate by nature like hd_front, so it stays out of the enable figure
SAMPLE_RATE_GATES = {"u_timing.u_gate_unit"}
TOGGLE_LIMIT = 0.35
TOGGLE_SYMBOLS = 20000
TOGGLE_SETTLE = 4096
SAMPLE_RATE = 480e6
GATE = "hd_clock_gate"

# Trace the widest registers too (the equalizer line is 5,376 bits), not only the 256 bits that
# Verilator traces by default
TRACE_MAX_WIDTH = 8192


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


def gate_weights(modules):
    """Flop bits per gate path below hd_top, and the free-running bits of each top instance."""
    flops = FlopMap({"modules": modules})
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
    """Time-weighted share of the high level of every latched gate enable, keyed by gate path.

    Only the time while the wrapper's window signal is high counts, because Verilator keeps
    dumping after $dumpoff.
    """
    ids = {}
    scope = []
    level = {}
    since = {}
    high = defaultdict(int)
    window_code = None
    inside = False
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
                elif ".".join(scope + [fields[4]]) == WINDOW_SIGNAL:
                    window_code = fields[3]
            elif line.startswith("#"):
                now = int(line[1:])
            elif line[:1] in "01" and line[1:] == window_code:
                if line[0] == "1" and not inside:
                    inside = True
                    start = now
                    since = {code: now for code in level}
                elif line[0] == "0" and inside:
                    inside = False
                    end = now
                    for code, value in level.items():
                        if value == 1:
                            high[code] += now - since[code]
            elif line[:1] in "01" and line[1:] in ids:
                code = line[1:]
                value = int(line[0])
                if inside and level.get(code) == 1:
                    high[code] += now - since[code]
                level[code] = value
                since[code] = now
    if window_code is None or start is None or end is None:
        raise SystemExit("[power] the VCD has no complete window")
    share = {}
    for code, paths in ids.items():
        for scope_path in paths:
            share[scope_path] = high[code] / max(end - start, 1)
    return share, end - start


def vcd_key(scope_path):
    """Gate path below hd_top from a VCD scope, with generate indices as the netlist writes them."""
    parts = scope_path.split(".")
    below = parts[parts.index("u_top") + 1:]
    return re.sub(r"\((\d+)\)", r"[\1]", ".".join(below))


def traced_testbench(modules):
    """The power wrapper traced on the flop names, the clock-gate enables and the idle controls."""
    bits = flop_bits(modules)
    print(f"[power] {len(bits)} flop bits in the netlist", flush=True)
    config = OUT / "trace.vlt"
    trace_config(bits, config)
    defines, sources = simrun.file_list("large")
    print("[power] building the traced testbench", flush=True)
    binary = simrun.build("tb_power_trace_large", "hd_power_tb",
                          sources + top.TB_SOURCES + ["dv/tb/hd_power_tb.sv"], defines,
                          extra_args=["--trace", "--trace-max-width", str(TRACE_MAX_WIDTH), str(config)])
    return binary, bits


def enable_figure(args):
    if args.phase != "fixed":
        return enable_sequencer_figure(args)
    build = top.Build("large")
    baud = 28e6
    OUT.mkdir(parents=True, exist_ok=True)
    modules = netlist("large")["modules"]
    binary, _ = traced_testbench(modules)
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
    plusargs = [f"+{k}={v}" for k, v in sim.plusargs.items()] + ["+mute", "+enable"]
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
    share, span = parse_vcd(vcd)
    vcd.unlink()
    return enable_table(modules, share, span, "with fixed taps")


def enable_table(modules, share, span, label):
    weights, free = gate_weights(modules)
    print(f"[power] {len(share)} traced enables over {span} time units", flush=True)
    shares = {vcd_key(path): value for path, value in share.items()}
    missing = [g for g in weights if g not in shares]
    if missing:
        raise SystemExit(f"[power] {len(missing)} gates have no traced enable, first {missing[:3]}")
    total = high = 0
    print(f"{'unit':<12}{'gated flops':>12}{'enable':>9}{'free flops':>12}")
    for unit in ENABLE_UNITS:
        gates = [g for g in weights if g.split(".")[0].split("[")[0] == unit and g not in SAMPLE_RATE_GATES]
        unit_flops = sum(weights[g] for g in gates)
        unit_high = sum(weights[g] * shares[g] for g in gates)
        free_flops = sum(v for k, v in free.items() if k.split("[")[0] == unit)
        if unit_flops:
            print(f"{unit:<12}{unit_flops:>12}{unit_high / unit_flops:>9.1%}{free_flops:>12}")
        total += unit_flops
        high += unit_high
    figure = high / total
    verdict = "met" if figure <= ENABLE_LIMIT else "missed"
    print(f"[power] datapath enables high in {figure:.1%} of cycles at 28 Mbaud {label}, limit "
          f"{ENABLE_LIMIT:.0%}: {verdict}", flush=True)
    return 0 if figure <= ENABLE_LIMIT else 1


def enable_sequencer_figure(args):
    """Enable figure in CMA or in tracking at decimation 8, on the flat channel of the toggle runs."""
    OUT.mkdir(parents=True, exist_ok=True)
    modules = netlist("large")["modules"]
    binary, _ = traced_testbench(modules)
    baud = 28e6
    name = f"enable_{args.phase}"
    scenario, window, settle = toggle_scenario(name, args.phase, False, baud=baud, symbols=args.symbols,
                                               lock_limit=40000)
    sim = scenario.sim
    sim.finish()
    run_dir = OUT / name
    run_dir.mkdir(parents=True, exist_ok=True)
    sim.band_limit_noise(run_dir)
    (run_dir / "script.txt").write_text("\n".join(sim.lines) + "\n")
    fifo = run_dir / "dump.vcd"
    if fifo.exists():
        fifo.unlink()
    os.mkfifo(fifo)
    plusargs = [f"+{k}={v}" for k, v in sim.plusargs.items()] + ["+mute"]
    plusargs += [f"+script={run_dir / 'script.txt'}", f"+outdir={run_dir}", f"+max_cycles={sim.max_cycles}",
                 f"+vcd={fifo}", f"+window={window}", f"+settle={settle}", f"+toggle={args.phase}",
                 f"+decim={TOGGLE_DECIM}"]

    # Read the VCD from the pipe while the simulation writes it
    parsed = {}
    reader = threading.Thread(target=lambda: parsed.update(zip(("share", "span"), parse_vcd(fifo))), daemon=True)
    reader.start()
    print(f"[power] simulating {args.symbols} symbols at 28 Mbaud, phase {args.phase}", flush=True)
    result = subprocess.run([str(binary), "+verilator+seed+1", "+verilator+rand+reset+2"] + plusargs,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, cwd=run_dir,
                            timeout=3600)
    (run_dir / "sim.log").write_text(result.stdout)
    if reader.is_alive() and not parsed:
        try:
            os.close(os.open(fifo, os.O_WRONLY | os.O_NONBLOCK))
        except OSError:
            pass
    reader.join(timeout=600)
    fifo.unlink()
    lines = [line for line in result.stdout.splitlines() if line.startswith(("POWER", "TB"))]
    for line in lines:
        print(f"[power]   {line}", flush=True)
    ends = [line for line in lines if "window ends" in line]
    if result.returncode != 0 or "TB PASSED" not in result.stdout or not ends or "share" not in parsed:
        sys.stdout.write(result.stdout[-3000:])
        raise SystemExit("[power] the enable run failed")
    outside = int(ends[-1].split()[ends[-1].split().index("cycles") - 1])
    if outside > OUT_OF_PHASE * window:
        raise SystemExit(f"[power] {outside} window cycles out of phase {args.phase}")
    return enable_table(modules, parsed["share"], parsed["span"], f"in phase {args.phase}")


# Units whose flops must hold while their enable is low, with the enable that judges them. The read
# side of hd_out and the host read path of hd_mon run on purpose in idle mode, and hd_regs and
# hd_pwr are never gated. The sample-rate enables fall one cycle after en_feq and rise one cycle
# before it, so the front end and the timing unit are judged by their own enables.
GATED_UNITS = {"g_front": "en_front", "u_timing": "en_timing", "u_feq": "en_feq", "u_adapt": "en_feq",
               "u_carrier": "en_feq", "u_dfe": "en_feq", "u_slicer": "en_feq", "u_acq": "en_feq", "u_mon": "en_feq"}
UNGATED_NAMES = re.compile(r"^(rd_|read_)")


def gating_check(_args):
    build = top.Build("large")
    baud = 110e6
    OUT.mkdir(parents=True, exist_ok=True)
    binary, _ = traced_testbench(netlist("large")["modules"])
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
    windows = result.stdout.count("POWER: idle at count")
    if result.returncode != 0 or "TB PASSED" not in result.stdout or windows < 3:
        sys.stdout.write(result.stdout[-3000:])
        raise SystemExit(f"[power] the simulation failed ({windows} idle periods seen)")
    changes = flop_changes(vcd)
    drains = drain_depths(vcd)
    vcd.unlink()
    print(f"{'unit':<12}{'flop bits':>10}{'changes running':>18}{'changes gated':>16}")
    failed = False
    for unit in GATED_UNITS:
        bits, count, names, running = changes.get(unit, (0, 0, set(), 0))
        print(f"{unit:<12}{bits:>10}{running:>18}{count:>16}  {' '.join(sorted(names)[:4])}")

        # A unit whose registers never change while running is missing from the VCD
        failed |= count > 0 or running == 0
    verdict = "some units toggle" if failed else "no flop toggles"
    print(f"[power] {windows} idle periods checked: {verdict} while their enable is low", flush=True)

    # The last register change of the symbol-rate units must come before their enables fall
    for close, depth, drain, names in drains:
        print(f"[power] drain from cycle {close}: last register change {depth} cycles after the close "
              f"({' '.join(sorted(names)[:4])}), enables low after {drain}, margin {drain - depth}", flush=True)
    if len(drains) < windows or any(drain - depth < 1 for _, depth, drain, _ in drains):
        print(f"[power] drain margin not shown in every idle period ({len(drains)} of {windows} measured)", flush=True)
        failed = True
    return 1 if failed else 0


def clock_period():
    text = (ROOT / "dv" / "tb" / "hd_tb.sv").read_text()
    match = re.search(r"HALF_PERIOD\s*=\s*(\d+)", text)
    if not match:
        raise SystemExit("[power] no clock period in the testbench")
    return 2 * int(match.group(1))


def drain_depths(path):
    """(close cycle, cycles to the last register change, cycles to the enable fall, names) per idle entry.

    The close is the fall of the source flag of hd_pwr. A register change counts when it belongs to
    a symbol-rate unit and comes at or before the edge at which en_feq falls, because the gates
    latched their enables in the low phase before that edge.
    """
    period = clock_period()
    symbol_units = {unit for unit, enable in GATED_UNITS.items() if enable == "en_feq"}
    codes = {}
    source = None
    enable = None
    scope = []
    drains = []
    close = None
    last = None
    last_names = set()
    now = 0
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
                    if scope and scope[-1] == "u_pwr" and name == "src_open_r":
                        source = fields[3]
                    elif scope and scope[-1] == "u_top" and name == "en_feq":
                        enable = fields[3]
                    elif "u_top" in scope and name.endswith("_r") and not UNGATED_NAMES.match(name):
                        below = scope[scope.index("u_top") + 1:]
                        unit = re.sub(r"[\\[(].*", "", below[0]) if below else ""
                        if unit in symbol_units:
                            codes.setdefault(fields[3], []).append(f"{unit}.{name}")
                elif line.startswith("$enddefinitions"):
                    header = False
                    if source is None or enable is None:
                        raise SystemExit("[power] src_open_r or en_feq not in the VCD")
                continue
            if not line:
                continue
            if line.startswith("#"):
                now = int(line[1:])
                continue
            if line[:1] in "01xz":
                code, value = line[1:], line[0]
            elif line[:1] in "br":
                code, value = line.split()[1], None
            else:
                continue
            if code == source and value == "0":
                close, last, last_names = now, None, set()
            elif code == enable and value == "0" and close is not None:
                if last is not None:
                    drains.append((close // period, round((last - close) / period), round((now - close) / period),
                                   last_names))
                close = None
            elif close is not None and code in codes:
                if last != now:
                    last_names = set()
                last = now
                last_names.update(codes[code])
    return drains


def flop_changes(path):
    """Changes of registers (names ending in _r) per unit at clock edges that its enable blocked.

    A change at time t counts when the unit enable held 0 and the datapath reset was inactive
    before t, because every gate latches its enable while the clock is low and a reset opens every
    gate.
    """
    codes = {}
    bits = defaultdict(int)
    scope = []
    count = defaultdict(int)
    running = defaultdict(int)
    names = defaultdict(set)
    control = {}
    level = {name: 1 for name in set(GATED_UNITS.values())}
    level["dp_rst_n"] = 0
    block = []

    def flush():
        gated = {unit for unit, enable in GATED_UNITS.items() if level[enable] == 0 and level["dp_rst_n"] == 1}
        for code, value in block:
            for name in control.get(code, ()):
                level[name] = value
            for unit, name in codes.get(code, ()):
                if unit in gated:
                    count[unit] += 1
                    names[unit].add(name)
                else:
                    running[unit] += 1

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
                    if scope and scope[-1] == "u_top" and name in level:
                        control.setdefault(fields[3], []).append(name)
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
    missing = set(level) - {name for names_of in control.values() for name in names_of}
    if missing:
        raise SystemExit(f"[power] {' '.join(sorted(missing))} not in the VCD")
    return {unit: (bits[unit], count[unit], names[unit], running[unit]) for unit in bits}


# Toggle runs: 16-QAM at 110 Mbaud, Es/N0 30 dB, -20 dB cross-polar coupling on both channels
TOGGLE_BAUD = 110e6
TOGGLE_ORDER = 1
TOGGLE_DECIM = 8
XPOL_COUPLING = 0.1
TWO_RAY = [(0.0, 1.0), (3.0, 0.5 * np.exp(0.25j * np.pi))]
TRIM_MASK = 0x2E0
OUT_OF_PHASE = 0.01
TRIM_THRESH, RELEASE_MSE = 0x2C4, 0x2C8
TOGGLE_TRIM_THRESH = 0x20
TOGGLE_RELEASE_MSE = 0x8000
PWR_CTRL = 0x2C0
WINDOW_SIGNAL = "hd_power_tb.window"
TB_PREFIX = "hd_power_tb.u_tb.u_top"
RAM_WRAPPER = "hd_ram_sp"


def module_path(module_name):
    """Instance path below hd_top of a uniquified netlist module, '' for hd_top itself."""
    if "$" not in module_name:
        return None if module_name != "hd_top" else ""
    path = module_name.split("$", 1)[1]
    if path != "hd_top" and not path.startswith("hd_top."):
        return None
    return path[len("hd_top."):] if path != "hd_top" else ""


def flop_bits(modules):
    """Every flop bit below hd_top as (instance path, names that carry it, bit), from the netlist.

    A flop bit can carry several names (a register and the output port it drives), and any of them
    may be the one the VCD keeps. Small arrays that the netlist holds as memories count as flops.
    The RAM wrappers map to macros and are left out.
    """
    bits = []
    for module_name, module in modules.items():
        path = module_path(module_name)
        if path is None:
            continue
        names = defaultdict(list)
        for name, net in module["netnames"].items():
            if net["hide_name"]:
                continue
            offset = net.get("offset", 0)
            for index, bit in enumerate(net["bits"]):
                if isinstance(bit, int):
                    names[bit].append((name, index + offset))
        for cell in module["cells"].values():
            if cell["type"] == "$dff":
                for bit in cell["connections"]["Q"]:
                    carried = sorted(names[bit], key=lambda item: not item[0].endswith("_r"))
                    bits.append((path, tuple(carried)))
        if module_name.split("$")[0] == RAM_WRAPPER:
            continue
        for name, memory in module.get("memories", {}).items():
            if memory["hide_name"]:
                continue
            start = memory.get("start_offset", 0)
            for word in range(memory["size"]):
                for index in range(memory["width"]):
                    bits.append((path, ((f"{name}[{word + start}]", index),)))
    return bits


def unit_of(path):
    return re.sub(r"\[\d+\]$", "", path.split(".")[0]) if path else "hd_top"


def trace_config(bits, path):
    """Verilator configuration that traces the flop names, the gate enables and the idle controls only."""
    leaves = sorted({name.rsplit(".", 1)[-1].split("[")[0] for _, carried in bits for name, _ in carried})
    lines = ["`verilator_config", 'tracing_off -scope "*"', f'tracing_on -scope "{WINDOW_SIGNAL}"',
             f'tracing_on -scope "{TB_PREFIX}*.en_latched"']
    controls = ("en_front", "en_timing", "en_feq", "dp_rst_n", "idle")
    lines += [f'tracing_on -scope "{TB_PREFIX}.{name}"' for name in controls]
    lines += [f'tracing_on -scope "{TB_PREFIX}*.{leaf}"' for leaf in leaves]
    path.write_text("\n".join(lines) + "\n")
    print(f"[power] tracing {len(leaves)} flop names", flush=True)


def toggle_counter():
    source = ROOT / "scripts" / "vcd_toggles.c"
    binary = OUT / "vcd_toggles"
    if not binary.exists() or binary.stat().st_mtime < source.stat().st_mtime:
        print("[power] compiling the VCD toggle counter", flush=True)
        subprocess.run(["gcc", "-O2", "-o", str(binary), str(source)], check=True)
    return binary


def read_toggles(path):
    """Toggle counts by (scope path below hd_top with generate indices in brackets, name, bit)."""
    counts = {}
    names = set()
    window = None
    with open(path) as fh:
        for line in fh:
            fields = line.split()
            if fields[0] == "#":
                window = [int(v) for v in fields[2:]]
                continue
            full = fields[0]
            if not full.startswith(TB_PREFIX + "."):
                continue
            below = re.sub(r"\((\d+)\)", r"[\1]", full[len(TB_PREFIX) + 1:])
            scope, _, name = below.rpartition(".")
            names.add((scope, name))
            for item in fields[3:]:
                bit, count = item.split(":")
                counts[(scope, name, int(bit))] = int(count)
    return counts, names, window


def toggle_totals(bits, counts, names):
    """Toggles per unit over the flop bits, and how many flop bits the VCD carried."""
    per_unit = defaultdict(int)
    flops = defaultdict(int)
    missing = defaultdict(int)
    for path, carried in bits:
        unit = unit_of(path)
        flops[unit] += 1
        for name, index in carried:
            scope, _, leaf = f"{path}.{name}".lstrip(".").rpartition(".")
            if (scope, leaf) in names:
                per_unit[unit] += counts.get((scope, leaf, index), 0)
                break
        else:
            missing[unit] += 1
    return per_unit, flops, missing


def toggle_scenario(name, phase, two_ray, baud=TOGGLE_BAUD, symbols=TOGGLE_SYMBOLS,
                    lock_limit=acq_top.IID_LOCK_LIMIT):
    """Host script of one toggle run: the sequencer acquires, and the window opens in the phase."""
    scenario = acq_top.Scenario(name, order=TOGGLE_ORDER, esn0=30.0, baud=baud)
    sim = scenario.sim
    sim.plusargs.update({"xpol_re": XPOL_COUPLING, "pn_seed_v": 0x5A5A5})
    if two_ray:
        path = OUT / "toggle" / "two_ray.txt"
        path.parent.mkdir(parents=True, exist_ok=True)
        channel.write_channel(path, channel.echo_channel(TWO_RAY, baud))
        sim.plusargs["channel"] = path
    if phase == "cma":
        # Hold the sequencer in CMA: an eye that never counts as open and a timer that never ends
        scenario.cfg["acq"].update({"disp_open": 0, "t_cma": 0xFFFFFF})
    sim.w(PWR_CTRL, 1 | 4 << 8)
    sim.w(TRIM_THRESH, TOGGLE_TRIM_THRESH)
    sim.w(RELEASE_MSE, TOGGLE_RELEASE_MSE)
    scenario.start()
    window = int(symbols * SAMPLE_RATE / baud) + 1
    settle = int(TOGGLE_SETTLE * SAMPLE_RATE / baud)
    if phase == "track":
        scenario.wait_lock(lock_limit)
        fields = dict(registers.reset_cfg("large")["adapt"], decim_m1=TOGGLE_DECIM - 1)
        for addr, value in adapt_top.adapt_writes(fields):
            sim.w(addr, value)
        sim.commit_wait()
    else:
        sim.wait_symbols(3000)
    sim.add("WAIT", window + settle * 2 + 2000)
    sim.d(acq_top.ACQ_STATUS)
    sim.d(top.STATUS)
    for path_index in range(4):
        sim.d(TRIM_MASK + 4 * path_index)
    return scenario, window, settle


def toggle_run(binary, counter, bits, name, phase, two_ray):
    scenario, window, settle = toggle_scenario(name, phase, two_ray)
    sim = scenario.sim
    sim.finish()
    run_dir = OUT / "toggle" / name
    run_dir.mkdir(parents=True, exist_ok=True)
    sim.band_limit_noise(run_dir)
    (run_dir / "script.txt").write_text("\n".join(sim.lines) + "\n")
    fifo = run_dir / "dump.vcd"
    if fifo.exists():
        fifo.unlink()
    os.mkfifo(fifo)
    report = run_dir / "toggles.txt"
    plusargs = [f"+{k}={v}" for k, v in sim.plusargs.items()] + ["+mute"]
    plusargs += [f"+script={run_dir / 'script.txt'}", f"+outdir={run_dir}", f"+max_cycles={sim.max_cycles}",
                 f"+vcd={fifo}", f"+window={window}", f"+settle={settle}", f"+toggle={phase}",
                 f"+decim={TOGGLE_DECIM}"]
    print(f"[power] {name}: simulating, the VCD streams into the counter", flush=True)
    start = time.time()
    reader = subprocess.Popen([str(counter), str(fifo), str(report), WINDOW_SIGNAL], stderr=subprocess.PIPE,
                              text=True)
    result = subprocess.run([str(binary), "+verilator+seed+1", "+verilator+rand+reset+2"] + plusargs,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, cwd=run_dir,
                            timeout=4 * 3600)
    (run_dir / "sim.log").write_text(result.stdout)

    # Release a counter still waiting for a writer, so a run that never opened the window ends
    if reader.poll() is None:
        try:
            os.close(os.open(fifo, os.O_WRONLY | os.O_NONBLOCK))
        except OSError:
            pass
    _, errors = reader.communicate(timeout=600)
    fifo.unlink()
    print(f"[power] {name}: {time.time() - start:.0f} s, {errors.strip()}", flush=True)
    lines = [line for line in result.stdout.splitlines() if line.startswith(("POWER", "TB"))]
    for line in lines:
        print(f"[power]   {line}", flush=True)
    ends = [line for line in lines if "window ends" in line]
    if result.returncode != 0 or "TB PASSED" not in result.stdout or not ends or reader.returncode != 0:
        sys.stdout.write(result.stdout[-3000:])
        raise SystemExit(f"[power] {name}: the run failed")
    words = ends[-1].split()
    symbols = int(words[words.index("symbols,") - 1])
    outside = int(words[words.index("cycles") - 1])
    trim = words[-1]
    counts, names, _ = read_toggles(report)
    per_unit, flops, missing = toggle_totals(bits, counts, names)
    records = top.Records(run_dir, top.Build("large"), result)
    status = records.reads(acq_top.ACQ_STATUS)[-1]
    masks = [records.reads(TRIM_MASK + 4 * q)[-1] for q in range(4)]
    return {"symbols": symbols, "outside": outside, "trim": trim, "per_unit": per_unit, "flops": flops,
            "missing": missing, "state": acq.STATE_NAMES[status & 15], "restarts": status >> 8 & 15,
            "masks": masks}


def toggle_figure(args):
    OUT.mkdir(parents=True, exist_ok=True)
    binary, bits = traced_testbench(netlist("large")["modules"])
    counter = toggle_counter()
    channels = [("flat", False), ("two_ray", True)]
    if args.channel:
        channels = [c for c in channels if c[0] == args.channel]
    failed = False
    for channel_name, two_ray in channels:
        runs = {}
        for phase in ("cma", "track"):
            runs[phase] = toggle_run(binary, counter, bits, f"{channel_name}_{phase}", phase, two_ray)
        cma, track = runs["cma"], runs["track"]
        units = sorted(set(cma["flops"]) | set(track["flops"]))
        print(f"[power] {channel_name} channel, toggles per symbol")
        print(f"{'unit':<12}{'flop bits':>10}{'traced':>10}{'CMA':>12}{'tracking':>12}{'ratio':>10}")
        for unit in units:
            c = cma["per_unit"][unit] / cma["symbols"]
            t = track["per_unit"][unit] / track["symbols"]
            ratio = f"{t / c:.1%}" if c >= 1 else "-"
            traced = cma["flops"][unit] - cma["missing"][unit]
            print(f"{unit:<12}{cma['flops'][unit]:>10}{traced:>10}{c:>12.1f}{t:>12.1f}{ratio:>10}")
        total_cma = sum(cma["per_unit"].values()) / cma["symbols"]
        total_track = sum(track["per_unit"].values()) / track["symbols"]
        figure = total_track / total_cma
        traced = sum(cma["flops"].values()) - sum(cma["missing"].values())
        print(f"[power] {channel_name}: {traced} of {sum(cma['flops'].values())} flop bits traced; "
              f"CMA {total_cma:.0f} and tracking {total_track:.0f} toggles per symbol over "
              f"{cma['symbols']} and {track['symbols']} symbols", flush=True)
        for phase, run in runs.items():
            masks = " ".join(f"{m:04x}" for m in run["masks"])
            print(f"[power] {channel_name} {phase}: ends in {run['state']} after {run['restarts']} restarts, "
                  f"{run['outside']} window cycles out of phase, TRIM_MASK {masks}", flush=True)
            failed |= run["outside"] > OUT_OF_PHASE * run["symbols"] * SAMPLE_RATE / TOGGLE_BAUD
        verdict = "met" if figure <= TOGGLE_LIMIT else "missed"
        print(f"[power] {channel_name}: tracking at decimation {TOGGLE_DECIM} toggles {figure:.1%} of CMA, "
              f"limit {TOGGLE_LIMIT:.0%}: {verdict}", flush=True)
        failed |= figure > TOGGLE_LIMIT
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    p_enable = sub.add_parser("enable", help="share of cycles with the datapath enables high")
    p_enable.add_argument("--symbols", type=int, default=2000)
    p_enable.add_argument("--phase", choices=["fixed", "cma", "track"], default="fixed",
                          help="fixed taps with the sequencer off, CMA, or tracking after a lock")
    p_toggle = sub.add_parser("toggle", help="flop toggles per symbol in tracking against CMA")
    p_toggle.add_argument("--channel", choices=["flat", "two_ray"])
    sub.add_parser("gating", help="no register of a gated unit changes while its enable is low")
    args = parser.parse_args()
    if args.command == "enable":
        return enable_figure(args)
    if args.command == "gating":
        return gating_check(args)
    return toggle_figure(args)


if __name__ == "__main__":
    sys.exit(main())
