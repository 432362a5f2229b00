"""The top-level smoke test on the synthesized netlist, started from X."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from env.testbench import build_from_env
from top import cocotb_smoke

HOST_CONTROLS = [
    "s_axi_awready", "s_axi_wready", "s_axi_bvalid", "s_axi_arready", "s_axi_rvalid",
    "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
    "apb_pready", "irq_valid",
]
PORT_CONTROLS = [
    "link_disable", "tx_valid", "rx_ready",
    "fc_release_posted_valid", "fc_release_posted_hdr", "fc_release_posted_data",
    "fc_release_nonposted_valid", "fc_release_nonposted_hdr", "fc_release_nonposted_data",
]


def unknown_controls(dut, ports):
    names = HOST_CONTROLS + [f"p{port}_{name}" for port in range(ports) for name in PORT_CONTROLS]
    seen = {name: str(getattr(dut, name).value) for name in names}
    return {name: value for name, value in seen.items() if set(value.lower()) - {"0", "1"}}


async def check_reset_exit(dut, ports, results):
    # Sampled at the first clock edge after reset ends and again once that edge has settled
    await RisingEdge(dut.rst_n)
    await RisingEdge(dut.clk)
    results["at the edge"] = unknown_controls(dut, ports)
    await ReadOnly()
    results["after the edge"] = unknown_controls(dut, ports)
    for when, unknown in results.items():
        assert not unknown, f"control outputs unknown {when} after reset: {unknown}"


@cocotb.test()
async def smoke(dut):
    results = {}
    ports = build_from_env().ports
    cocotb.start_soon(check_reset_exit(dut, ports, results))
    await cocotb_smoke.smoke.func(dut)
    assert len(results) == 2, "the check after reset did not run"
