"""Reset of the synthesized netlist from unknown register contents."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

CLOCK_PS = 2600
RESET_CYCLES = 4
CYCLES_AFTER_RESET = 32

SLAVE_PORTS = ("s0", "s1", "s2", "s3")
MASTER_PORTS = ("m0", "m1", "m2", "m3", "mw")

SLAVE_INPUTS = (
    "awid awaddr awlen awsize awburst awlock awcache awprot awqos awregion awuser awvalid "
    "wdata wstrb wlast wvalid bready "
    "arid araddr arlen arsize arburst arlock arcache arprot arqos arregion aruser arvalid rready"
).split()
MASTER_INPUTS = "awready wready bid bresp bvalid arready rid rdata rresp rlast rvalid".split()
APB_INPUTS = "paddr psel penable pwrite pwdata pstrb pprot".split()
PAGE_REQUEST_INPUTS = "prq_valid prq_did prq_pid prq_pid_valid prq_read prq_write prq_exec prq_priv prq_addr prq_group prq_last prs_ready".split()

SLAVE_CONTROLS = "awready wready bvalid arready rvalid".split()
MASTER_CONTROLS = "awvalid wvalid bready arvalid rready".split()
OTHER_CONTROLS = ("apb_pready", "irq_o", "qacceptn_o", "qdeny_o", "qactive_o")


def control_outputs(dut):
    names = [f"{port}_axi_{name}" for port in SLAVE_PORTS for name in SLAVE_CONTROLS]
    names += [f"{port}_axi_{name}" for port in MASTER_PORTS for name in MASTER_CONTROLS]
    names += [f"{port}_{name}" for port in SLAVE_PORTS for name in ("prq_ready", "prs_valid")]
    names += list(OTHER_CONTROLS)
    return [(name, getattr(dut, name)) for name in names]


def idle_inputs(dut):
    for port in SLAVE_PORTS:
        for name in SLAVE_INPUTS:
            getattr(dut, f"{port}_axi_{name}").value = 0
        for name in PAGE_REQUEST_INPUTS:
            getattr(dut, f"{port}_{name}").value = 0
    for port in MASTER_PORTS:
        for name in MASTER_INPUTS:
            getattr(dut, f"{port}_axi_{name}").value = 0
    for name in APB_INPUTS:
        getattr(dut, f"apb_{name}").value = 0
    dut.qreqn_i.value = 1


@cocotb.test()
async def reset_from_unknown(dut):
    """Every control output is known from the end of reset on, with the inputs idle."""
    idle_inputs(dut)
    dut.rst_ni.value = 0
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_PS, unit="ps").start())
    await ClockCycles(dut.clk_i, RESET_CYCLES)
    outputs = control_outputs(dut)
    unknown = set()

    await FallingEdge(dut.clk_i)
    for name, handle in outputs:
        if not handle.value.is_resolvable:
            unknown.add(name)
    dut.rst_ni.value = 1

    for _ in range(CYCLES_AFTER_RESET):
        await FallingEdge(dut.clk_i)
        for name, handle in outputs:
            if not handle.value.is_resolvable:
                unknown.add(name)

    assert not unknown, f"control outputs unknown after reset: {sorted(unknown)}"
