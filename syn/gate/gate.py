"""Runs the top-level smoke test on a synthesized netlist in Icarus Verilog."""

import argparse
import os
import sys
from pathlib import Path

import cocotb_tools.runner as cocotb_runner
from cocotb_tools.check_results import get_results

REPO = Path(__file__).resolve().parents[2]
GATE = REPO / "syn" / "gate"
CELL_MODELS = ["asap7sc7p5t_AO_RVT_TT_201020.v", "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
               "asap7sc7p5t_OA_RVT_TT_201020.v", "asap7sc7p5t_SEQ_RVT_TT_220101.v",
               "asap7sc7p5t_SIMPLE_RVT_TT_201020.v", "empty.v"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--params", nargs="+", required=True, help="NAME=value build sizes")
    arguments = parser.parse_args()

    flow = os.environ.get("FLOW_HOME")
    if not flow:
        sys.exit("gate: FLOW_HOME is not set, so the ASAP7 cell models cannot be found")
    cells = [Path(flow) / "platforms" / "asap7" / "verilog" / "stdcell" / name
             for name in CELL_MODELS]
    macros = sorted((REPO / "rtl" / "asap7").glob("*.sv"))
    sources = ([REPO / "rtl" / "tcl_pkg.sv"] + cells + macros +
               [arguments.netlist, REPO / "dv" / "tb" / "tcl_tb_top.sv", GATE / "tcl_gate_top.sv"])
    for path in sources:
        if not path.exists():
            sys.exit(f"gate: {path} is missing")
    parameters = dict(item.split("=") for item in arguments.params)

    runner = cocotb_runner.get_runner("icarus")
    runner.build(
        sources=sources,
        hdl_toplevel="tcl_gate_top",
        includes=[REPO / "rtl"],
        parameters={name: int(value) for name, value in parameters.items()},
        build_dir=arguments.build,
        timescale=("1ns", "1ps"),
        build_args=["-g2012"],
        always=True,
        log_file=arguments.build / "build.log",
    )
    # A size that does not match the netlist shows only as an Icarus port warning
    log = (arguments.build / "build.log").read_text()
    mismatches = [line for line in log.splitlines() if "expects" in line and " bit" in line]
    if mismatches:
        sys.exit("gate: port widths differ from the netlist:\n" + "\n".join(mismatches))

    # The runner hands its own sys.path to the simulator as PYTHONPATH
    sys.path[:0] = [str(REPO / "dv"), str(GATE)]
    environment = {f"TCL_{name}": value for name, value in parameters.items()}
    results = runner.test(
        test_module="cocotb_gate",
        hdl_toplevel="tcl_gate_top",
        hdl_toplevel_lang="verilog",
        testcase="smoke",
        seed=1,
        build_dir=arguments.build,
        test_dir=arguments.build,
        extra_env=environment,
        results_xml=str(arguments.build / "results.xml"),
        log_file=arguments.build / "sim.log",
    )
    total, failed = get_results(results)
    if total < 1 or failed:
        sys.exit(f"gate: {failed} of {total} tests failed, see {arguments.build / 'sim.log'}")
    print(f"gate: smoke passed on {arguments.netlist}")


if __name__ == "__main__":
    main()
