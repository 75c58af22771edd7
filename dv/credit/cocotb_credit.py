"""gsl_credit cases found by the formal proof of the credit bootstrap."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge

LS_DOWN = 0
LS_INIT = 1
LS_BOOT = 2
LS_CAP = 3
LS_ACTIVE = 4
OPCODE_GRANT = 13


def grant(agent, req=8, rsp=8, dat=8, mgt=4, snp=8):
    unit0 = OPCODE_GRANT | (agent << 4) | (1 << 14)
    unit1 = req | (rsp << 9) | (dat << 18) | (mgt << 27) | (snp << 31)
    return unit0 | (unit1 << 64)


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
    for name in ("link_rst", "cfg_root", "cfg_local_agent", "xr_grant_valid", "xr_grant",
                 "lr_cu_valid", "lr_cu", "xt_take_req", "xt_take_rsp", "xt_take_dat",
                 "xt_take_mgt", "xt_take_snp", "rx_free_req", "rx_free_rsp", "rx_free_dat",
                 "rx_free_mgt", "rx_free_snp"):
        getattr(dut, name).value = 0
    dut.ls_state.value = LS_DOWN
    dut.rst.value = 1
    await ClockCycles(dut.clk, 3)
    dut.rst.value = 0
    await RisingEdge(dut.clk)


async def apply_grant(dut, agent):
    dut.ls_state.value = LS_BOOT
    dut.xr_grant.value = grant(agent)
    dut.xr_grant_valid.value = 1
    await RisingEdge(dut.clk)
    dut.xr_grant_valid.value = 0


@cocotb.test()
async def grant_with_link_reset(dut):
    """A grant that meets a link reset leaves the endpoint's agent ID alone."""
    await start(dut)
    await apply_grant(dut, 5)
    await RisingEdge(dut.clk)
    assert int(dut.cr_agent_id.value) == 5

    # a link reset, then the first grant after it in the cycle of a second
    # link reset, as in the proof's counterexample
    dut.link_rst.value = 1
    await RisingEdge(dut.clk)
    dut.link_rst.value = 0
    await RisingEdge(dut.clk)
    dut.link_rst.value = 1
    await apply_grant(dut, 9)
    dut.link_rst.value = 0
    dut.ls_state.value = LS_DOWN
    await ClockCycles(dut.clk, 2)
    assert int(dut.cr_agent_id.value) == 5, "agent ID taken from a grant cancelled by a link reset"
    assert int(dut.cr_req.value) == 0

    # the next grant after the link reset sets it
    await apply_grant(dut, 9)
    await RisingEdge(dut.clk)
    assert int(dut.cr_agent_id.value) == 9
    assert int(dut.cr_req.value) == 8


@cocotb.test()
async def bootstrap_and_returns(dut):
    """Credits are zero before the grant, and every freed entry is counted once."""
    await start(dut)
    dut.ls_state.value = LS_BOOT
    for _ in range(4):
        await RisingEdge(dut.clk)
        assert int(dut.cr_req.value) == 0 and int(dut.cr_dat.value) == 0
    await apply_grant(dut, 3)
    dut.ls_state.value = LS_ACTIVE
    await RisingEdge(dut.clk)
    assert int(dut.cr_req.value) == 8

    # take three, then see them come back in two credit units
    dut.xt_take_req.value = 2
    await RisingEdge(dut.clk)
    dut.xt_take_req.value = 1
    await RisingEdge(dut.clk)
    dut.xt_take_req.value = 0
    await RisingEdge(dut.clk)
    assert int(dut.cr_req.value) == 5
    for count in (1, 3):
        dut.lr_cu.value = count
        dut.lr_cu_valid.value = 1
        await RisingEdge(dut.clk)
    dut.lr_cu_valid.value = 0
    await ClockCycles(dut.clk, 2)
    assert int(dut.cr_req.value) == 8
    assert int(dut.cr_proto_err.value) == 0

    # local frees count once each in the outgoing credit unit
    dut.rx_free_req.value = 2
    dut.rx_free_dat.value = 1
    await RisingEdge(dut.clk)
    dut.rx_free_req.value = 1
    dut.rx_free_dat.value = 0
    await RisingEdge(dut.clk)
    dut.rx_free_req.value = 0
    await RisingEdge(dut.clk)
    unit = int(dut.cr_cu.value)
    assert unit & 0xFFF == 3
    assert (unit >> 24) & 0xFFF == 1


@cocotb.test()
async def root_agent_until_bring_up(dut):
    """The root's agent ID is AGENT.LOCAL as it was in the last cycle of INIT, and a later write
    waits for the next bring-up, so capability vector 0 and every header carry one ID per link."""
    await start(dut)
    dut.cfg_root.value = 1
    dut.cfg_local_agent.value = 0x0C3
    await ClockCycles(dut.clk, 3)
    assert int(dut.cr_agent_id.value) == 0, "root agent ID in use before the first INIT"
    dut.ls_state.value = LS_INIT
    await ClockCycles(dut.clk, 3)
    for state in (LS_BOOT, LS_CAP, LS_ACTIVE):
        dut.ls_state.value = state
        await ClockCycles(dut.clk, 2)
    assert int(dut.cr_agent_id.value) == 0x0C3

    # a write in ACTIVE, and one in DOWN after a link reset
    dut.cfg_local_agent.value = 0x1E6
    for _ in range(8):
        await RisingEdge(dut.clk)
        assert int(dut.cr_agent_id.value) == 0x0C3, "root agent ID changed in ACTIVE"
    dut.link_rst.value = 1
    await RisingEdge(dut.clk)
    dut.link_rst.value = 0
    dut.ls_state.value = LS_DOWN
    await ClockCycles(dut.clk, 4)
    assert int(dut.cr_agent_id.value) == 0x0C3, "root agent ID changed before the next bring-up"

    # the next bring-up takes the value of INIT
    dut.cfg_local_agent.value = 0x2A5
    dut.ls_state.value = LS_INIT
    await ClockCycles(dut.clk, 2)
    dut.ls_state.value = LS_BOOT
    await RisingEdge(dut.clk)
    dut.cfg_local_agent.value = 0x111
    await ClockCycles(dut.clk, 2)
    assert int(dut.cr_agent_id.value) == 0x2A5

    # a write in CAP leaves capability vector 0 and the headers on one ID
    dut.ls_state.value = LS_CAP
    dut.cfg_local_agent.value = 0x0F0
    await ClockCycles(dut.clk, 4)
    assert int(dut.cr_agent_id.value) == 0x2A5, "root agent ID changed in CAP"
