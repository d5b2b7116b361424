"""Top-level test of the synthesized netlist of the small build"""

import sys
import time
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "gate"))
import gate_reset  # noqa: E402
import simrun  # noqa: E402
import test_top  # noqa: E402

pytestmark = pytest.mark.gate

GATE_TB_SOURCES = ["dv/tb/hd_apb_bfm.sv", "dv/tb/hd_tx_bfm.sv", "dv/tb/hd_chan_bfm.sv",
                   "dv/tb/hd_axis_sink_bfm.sv", "dv/tb/hd_tb.sv"]
RAM_MODEL = "dv/gate/fakeram7_2048x39.v"
SEQ_CELLS = "dv/gate/asap7_seq_cells.v"

# Port widths of hd_top in the small build, one polarization
SMALL_PORTS = {"i_s_axis_tvalid": 1, "i_s_axis_tdata": 32, "o_m_axis_tvalid": 1, "i_m_axis_tready": 1,
               "o_m_axis_tdata": 72, "o_m_axis_tuser": 40, "i_paddr": 12, "i_pwdata": 32, "o_prdata": 32}


def gate_netlist(config):
    path = config.getoption("gate_netlist")
    assert path, "no netlist given (--gate-netlist, or make gate-top GATE_NETLIST=...)"
    path = Path(path).resolve()
    assert path.is_file(), f"netlist {path} is missing"
    return path


def check_ports(netlist):
    """Fail on a netlist whose hd_top is not the small build, because Verilator pads a wrong width."""
    ports = {name: width for _, width, name in gate_reset.read_ports(netlist, "hd_top")}
    wrong = {name: ports.get(name) for name, width in SMALL_PORTS.items() if ports.get(name) != width}
    assert not wrong, f"hd_top of {netlist} has port widths {wrong}, expected the small build's {SMALL_PORTS}"


def cell_count(netlist):
    """Standard cells and RAM macros instantiated in the netlist."""
    count = 0
    with open(netlist, errors="replace") as handle:
        for line in handle:
            words = line.split()
            if len(words) >= 2 and (words[0].endswith("_ASAP7_75t_R") or words[0].startswith("fakeram7_")):
                count += 1
    return count


def build_gate(netlist):
    """Verilator build of hd_tb around the netlist, the ASAP7 cell models and the RAM model."""
    defines, sources = simrun.file_list("small")

    # Take the combinational cells from the PDK and the sequential ones from dv/gate. A netlist
    # with another sequential cell than those fails the build on the missing module.
    models = [str(path) for path in gate_reset.cell_models() if "_SEQ_" not in path.name]

    # Put the cell models after the testbench, because their timescale would carry over into it
    files = ["rtl/hd_pkg.sv"] + GATE_TB_SOURCES + [RAM_MODEL, SEQ_CELLS] + models + [str(netlist)]
    assert "rtl/hd_pkg.sv" in sources
    print(f"[gate] building hd_tb on {netlist.name} ({cell_count(netlist)} cells and macros)", flush=True)
    started = time.monotonic()

    # Compile the netlist's code at -O1, which takes two thirds of the time of -O2 on it
    binary = simrun.build("tb_gate_small", "hd_tb", files, defines + ["HD_GATE"],
                          extra_args=["--timescale", "1ps/1ps", "-Wno-SPECIFYIGN", "-MAKEFLAGS", "OPT_FAST=-O1"])
    print(f"[gate] testbench ready after {time.monotonic() - started:.0f} s", flush=True)
    return binary


class GateRun(test_top.TopRun):
    folder = "tb_gate"
    tag = "gate"
    timeout = 6 * 3600
    netlist = None

    def testbench(self):
        return build_gate(self.netlist)


def test_qpsk_rtl_reset_rebuild():
    """The RTL twin of the gate case, checking the testbench's rebuilt datapath reset every cycle."""
    compared = test_top.run_qpsk("small", 110e6, 200.0, name="qpsk_110M_rebuild", flags=["check_dp_rebuild"])
    print(f"[gate] RTL: {compared} beats equal to the model with the rebuilt datapath reset checked", flush=True)


def test_qpsk_gate(request):
    netlist = gate_netlist(request.config)
    check_ports(netlist)
    GateRun.netlist = netlist
    started = time.monotonic()
    compared = test_top.run_qpsk("small", 110e6, 200.0, run_class=GateRun)
    print(f"[gate] netlist: {compared} beats equal to the model, {time.monotonic() - started:.0f} s", flush=True)
