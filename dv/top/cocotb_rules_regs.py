import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import gsl_codec as codec
import gsl_env
from gsl_env import (
    CTRL_LINK_EN, CTRL_LINK_RESET, CTRL_ROOT, CTRL_RSTPREP, ERRC_BAD_FLIT, ERRC_LATE_RSP, ERRC_PEER_RESET,
    ERRC_REPLAY, ERRC_TIMEOUT, R_AGENT, R_TAG_TIMEOUT, R_QUAR_THRESH,
    R_ATOM_PEAK, R_ATOM_STATUS, R_CNT, R_CNT_ATOM, R_CTRL, R_ERR_COR_MASK, R_ERR_COR_STATUS, R_ERR_UNCOR_MASK, R_ERR_UNCOR_STATUS,
    R_FIRST_ERR, R_LINK_HOLD, R_NAK_TIMER, R_RESET_QUAR, R_PEER_CAP0_HI, R_PEER_CAP1_LO, R_REPLAY_TIMER, R_RETRY_LIMIT, R_PEER_CAP0_LO, R_STATUS, R_WIN_BASE_HI, R_WIN_BASE_LO, R_WIN_CTRL, R_WIN_INDEX, R_WIN_LIMIT_HI, R_WIN_LIMIT_LO,
    WINDOWS,
)
from gsl_linkmodel import PEER
from gsl_model import LINK_ACTIVE, LINK_DOWN, LINK_RSTPREP
from gsl_atomicmodel import ATOP_LOAD
from cocotb_errors import (
    ERRU_LINK_DOWN, FIRST_UNCOR, FIRST_VALID, R_CNT_TSYNC, R_TSYNC_CFG, R_TSYNC_STATUS, TSYNC_EN, MgtInjector,
    back_up, before_fault, chain, clear_status, expect_counter, expect_status, full_row, setup, traffic_both,
)
from cocotb_rules_link import carries, expect_counter_delta, wait_for
from cocotb_rules_peer import Injector, no_management
from cocotb_rules_xact import TagLog
from cocotb_top import atomic_beat, cap_vectors, start_serial

SIDES = ("a", "b")

R_TB_INCR_NS = 0x060
R_TB_INCR_FRAC = 0x064
R_TSYNC_INCR_NS = 0x0BC
R_TSYNC_INCR_FRAC = 0x0C0
R_CNT_ALL = list(R_CNT.values()) + list(R_CNT_ATOM.values()) + list(R_CNT_TSYNC.values())

INCREMENT = 2 << 32 | 0x80000000
TB_MOD = 1 << 96
# cycles allowed for irq to follow a status or mask write, as in the register tests
IRQ_SLACK = 2
# jitter of a time-sync request against its tick, for the flit slot it waits for
TICK_SLACK = 16

# RW values written before bring-up, chosen to keep the link working
KEPT = {
    "a": {0x040: 0x0007A120, 0x044: 0x1F3, 0x048: 3000, 0x04C: 9, 0x050: 1500, 0x054: 40 << 8 | 6,
          0x058: 900, 0x05C: 2000, 0x068: 20 | 5 << 5, 0x06C: 500, R_ERR_COR_MASK: 1 << 4,
          R_ERR_UNCOR_MASK: 1 << 3},
    "b": {0x040: 0x00091230, 0x044: 0x2C7, 0x048: 3100, 0x04C: 6, 0x050: 1300, 0x054: 36 << 8 | 5,
          0x058: 950, 0x05C: 2100, 0x068: 9 | 5 << 5, 0x06C: 700, R_ERR_COR_MASK: 1 << 3,
          R_ERR_UNCOR_MASK: 1 << 2, R_AGENT: 0x123 | 0x045 << 16},
}
KEPT_WIN_INDEX = 5


# HELPERS

def level(env, side, name):
    value = getattr(env.dut, f"{side}_{name}").value
    return int(value) if value.is_resolvable else None


async def irq_is(env, side, want, when):
    await env.cycles(IRQ_SLACK, side)
    await ReadOnly()
    got = level(env, side, "irq")
    await RisingEdge(env.ports[side].clk)
    if got != want:
        env.error(f"{side}: irq is {got} {when}, expected {want}")


async def first_is(env, side, want, when):
    value = await env.csr_read(side, R_FIRST_ERR)
    if value != want:
        env.error(f"{side}: FIRST_ERR {value:#010x} {when}, expected {want:#010x}")


async def apb_write(env, side, addr, value, strobe):
    """A write with chosen byte strobes; the environment's helper always sets all four."""
    await env.apb[side].write(addr, value.to_bytes(4, "little"), strb=strobe)


async def one_bad_flit(env, rng, row):
    """One protocol flit of a corrupted under a few writes, then the link at rest again."""
    hit = []

    def select(record):
        if not hit and record.flit.ftype == codec.FT_PROT and not record.flit.replayed:
            hit.append(record.cycle)
            return True
        return False
    env.link.corrupt_when("a", select)
    for index in range(3):
        env.req["a"].write(env.remote("a", row + index * 0x100), full_row(rng), awid=index)
    await env.drain()
    await env.cycles(300)
    env.link.corrupt_when("a", None)
    if not hit:
        env.error("no protocol flit of a was corrupted")


class TimebaseWatch:
    """Every cycle, each side's timebase must rise by the increment that side has in use."""

    def __init__(self, env, increments):
        self.env = env
        self.increments = dict(increments)
        self.samples = {side: 0 for side in SIDES}
        self.bad = {side: 0 for side in SIDES}
        self.tasks = [cocotb.start_soon(self._run(side)) for side in SIDES]

    async def _run(self, side):
        env = self.env
        clk = env.ports[side].clk
        ns = getattr(env.dut, f"{side}_tb_ns")
        frac = getattr(env.dut, f"{side}_tb_frac")
        last = None
        while True:
            await RisingEdge(clk)
            await ReadOnly()
            if not (ns.value.is_resolvable and frac.value.is_resolvable):
                env.error(f"{side}: timebase unknown at cycle {env.now(side)}")
                last = None
                continue
            value = int(ns.value) << 32 | int(frac.value)
            want = self.increments[side]
            if last is not None and want is not None:
                self.samples[side] += 1
                step = (value - last) % TB_MOD
                if step != want:
                    self.bad[side] += 1
                    if self.bad[side] <= 4:
                        env.error(f"{side}: timebase rose by {step / 2 ** 32:.9f} ns at cycle {env.now(side)}, "
                                  f"expected {want / 2 ** 32:.9f} ns")
            last = value

    def stop(self):
        for task in self.tasks:
            task.cancel()


async def read_kept(env, side, when):
    for addr, value in KEPT[side].items():
        got = await env.csr_read(side, addr)
        if got != value:
            env.error(f"{side}: register {addr:#05x} reads {got:#x} {when}, written {value:#x}")
    for index, window in enumerate(WINDOWS):
        await env.csr_write(side, R_WIN_INDEX, index)
        want = {
            R_WIN_BASE_LO: window.base & 0xFFFFFF00, R_WIN_BASE_HI: window.base >> 32 & 0x3FFFFF,
            R_WIN_LIMIT_LO: window.limit & 0xFFFFFF00, R_WIN_LIMIT_HI: window.limit >> 32 & 0x3FFFFF,
            R_WIN_CTRL: window.ctrl & 0x1F,
        }
        for addr, value in want.items():
            got = await env.csr_read(side, addr)
            if got != value:
                env.error(f"{side}: window {index} register {addr:#05x} reads {got:#x} {when}, "
                          f"expected {value:#x}")
    await env.csr_write(side, R_WIN_INDEX, KEPT_WIN_INDEX)
    got = await env.csr_read(side, R_WIN_INDEX)
    if got != KEPT_WIN_INDEX:
        env.error(f"{side}: WIN_INDEX reads {got} {when}")


async def snapshot(env, side):
    values = {addr: await env.csr_read(side, addr) for addr in R_CNT_ALL}
    for addr in (R_ERR_COR_STATUS, R_ERR_UNCOR_STATUS, R_FIRST_ERR, R_TSYNC_INCR_NS, R_TSYNC_INCR_FRAC):
        values[addr] = await env.csr_read(side, addr)
    return values


def tsync_log(env):
    """Time-sync requests of b and responses of a on the wire, first transmissions only."""
    log = {"req": [], "rsp": []}

    def watch(record):
        if record.flit.ftype != codec.FT_PROT or record.flit.replayed:
            return
        for message in record.messages:
            if message.op != codec.OP_MGT:
                continue
            if record.side == "b" and message["mtype"] == codec.MT_TSYNC_REQ:
                log["req"].append((record.cycle, message["index"]))
            elif record.side == "a" and message["mtype"] == codec.MT_TSYNC_RSP:
                log["rsp"].append((record.cycle, message["index"]))
    env.link.tx_listeners.append(watch)
    return log


def check_ticks(env, requests, interval, what):
    cycles = [cycle for cycle, _ in requests]
    gaps = [later - earlier for earlier, later in zip(cycles, cycles[1:])]
    env.log.info(f"{what}: request gaps {gaps[:6]}{' ...' if len(gaps) > 6 else ''}, interval {interval}")
    wrong = [gap for gap in gaps if abs(gap - interval) > TICK_SLACK]
    if wrong:
        env.error(f"b: {what}: {len(wrong)} request gaps {wrong[:4]} away from {interval} cycles")
    if gaps and abs(cycles[-1] - cycles[0] - interval * len(gaps)) > TICK_SLACK:
        env.error(f"b: {what}: {len(gaps)} intervals span {cycles[-1] - cycles[0]} cycles, "
                  f"expected {interval * len(gaps)}")


# CSRS ACROSS LINK RESETS

@cocotb.test()
async def registers_across_link_reset(dut):
    """RW registers, window entries, status bits, counters and the timebase keep their state over
    a written link reset, a loss of pcs_link_up and LINK_EN cleared at a. Each gives b one
    PEER_RESET pulse, and the loss one LINK_DOWN pulse at a."""
    env = await setup(dut)
    rng = random.Random(env.rng.getrandbits(32))
    for side in SIDES:
        for addr, value in KEPT[side].items():
            await env.csr_write(side, addr, value)
    watch = TimebaseWatch(env, {"a": INCREMENT, "b": INCREMENT})
    await env.bring_up()
    for side in SIDES:
        await read_kept(env, side, "after bring-up")
    await one_bad_flit(env, rng, 0x7000)
    env.req["b"].read(env.remote("b", 0x120000), length=1, arid=2)
    await env.drain()
    before = {side: await snapshot(env, side) for side in SIDES}
    if before["b"][R_ERR_COR_STATUS] != 1 << ERRC_BAD_FLIT or before["a"][R_ERR_COR_STATUS] != 1 << ERRC_REPLAY:
        env.error(f"status a {before['a'][R_ERR_COR_STATUS]:#x}, b {before['b'][R_ERR_COR_STATUS]:#x} after one "
                  f"bad flit, expected REPLAY at a and BAD_FLIT at b")

    for cause in ("written", "link_up", "link_en"):
        await env.cycles(300)
        pulses = {side: dict(env.pulses[side]) for side in SIDES}
        marks = before_fault(env)
        if cause == "written":
            await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET)
        elif cause == "link_up":
            env.link.link_up["a"] = 0
            await env.cycles(20, "a")
            env.link.link_up["a"] = 1
        else:
            await env.csr_write("a", R_CTRL, CTRL_ROOT)
            await env.cycles(60, "a")
            await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT)
        await back_up(env, marks)
        await env.cycles(300)
        when = f"after the link reset ({cause})"
        for side in SIDES:
            await read_kept(env, side, when)
        after = {side: await snapshot(env, side) for side in SIDES}

        # pulses
        want = {"a": {"err_cor": 0, "err_uncor": int(cause == "link_up")}, "b": {"err_cor": 1, "err_uncor": 0}}
        for side in SIDES:
            for name in ("err_cor", "err_uncor"):
                seen = env.pulses[side][name] - pulses[side][name]
                if seen != want[side][name]:
                    env.error(f"{side}: {seen} {name} pulses {when}, expected {want[side][name]}")

        # status keeps every bit, with the new error added
        added = {"a": (0, 1 << ERRU_LINK_DOWN if cause == "link_up" else 0), "b": (1 << ERRC_PEER_RESET, 0)}
        for side in SIDES:
            cor = before[side][R_ERR_COR_STATUS] | added[side][0]
            uncor = before[side][R_ERR_UNCOR_STATUS] | added[side][1]
            await expect_status(env, side, cor=cor, uncor=uncor)
            if after[side][R_FIRST_ERR] != before[side][R_FIRST_ERR]:
                env.error(f"{side}: FIRST_ERR {after[side][R_FIRST_ERR]:#010x} {when}, "
                          f"was {before[side][R_FIRST_ERR]:#010x}")
            for addr in (R_TSYNC_INCR_NS, R_TSYNC_INCR_FRAC):
                if after[side][addr] != before[side][addr]:
                    env.error(f"{side}: increment register {addr:#05x} changed {when}")

        # counters are never cleared by a link reset
        for side in SIDES:
            for addr in R_CNT_ALL:
                if after[side][addr] < before[side][addr]:
                    env.error(f"{side}: counter {addr:#05x} fell from {before[side][addr]} to "
                              f"{after[side][addr]} {when}")
        rise_b = after["b"][R_CNT["LINK_RESET"]] - before["b"][R_CNT["LINK_RESET"]]
        rise_a = after["a"][R_CNT["LINK_RESET"]] - before["a"][R_CNT["LINK_RESET"]]
        if rise_b != 1:
            env.error(f"b: CNT_LINK_RESET rose by {rise_b} for one peer reset {when}")
        if not (rise_a == 1 if cause == "link_up" else rise_a in (0, 1)):
            env.error(f"a: CNT_LINK_RESET rose by {rise_a} {when}")
        env.log.info(f"{cause}: CNT_LINK_RESET at a rose by {rise_a}")
        for side in SIDES:
            before[side] = after[side]
            before[side][R_ERR_COR_STATUS] |= added[side][0]
            before[side][R_ERR_UNCOR_STATUS] |= added[side][1]

    env.log.info(f"timebase steps checked: {watch.samples}")
    watch.stop()
    await traffic_both(env, 20)
    await env.finish()


# IRQ, MASKS AND CLEARING

@cocotb.test()
async def irq_follows_masks(dut):
    """irq is the level of the unmasked status bits: it falls when the only set bit is masked and
    rises again when it is unmasked, for both classes, with no pulse for mask or status writes.
    FIRST_ERR ignores writes while valid, and a W1C write with no byte lane clears nothing."""
    env = await setup(dut)
    rng = random.Random(env.rng.getrandbits(32))
    await env.bring_up()
    for side in SIDES:
        await clear_status(env, side)
    first_bad = FIRST_VALID | ERRC_BAD_FLIT

    await one_bad_flit(env, rng, 0x7000)
    await expect_status(env, "b", cor=1 << ERRC_BAD_FLIT, uncor=0)
    await irq_is(env, "b", 1, "with BAD_FLIT set")
    pulses = dict(env.pulses["b"])

    # correctable: mask, unmask
    await env.csr_write("b", R_ERR_COR_MASK, 1 << ERRC_BAD_FLIT)
    await irq_is(env, "b", 0, "with BAD_FLIT masked")
    await env.csr_write("b", R_ERR_COR_MASK, 0)
    await irq_is(env, "b", 1, "after BAD_FLIT was unmasked again")

    # a masked repeat: no pulse, FIRST_ERR kept
    await env.csr_write("b", R_ERR_COR_MASK, 1 << ERRC_BAD_FLIT)
    await one_bad_flit(env, rng, 0x7400)
    await expect_status(env, "b", cor=1 << ERRC_BAD_FLIT, uncor=0)
    await first_is(env, "b", first_bad, "after a second, masked, bad flit")
    await irq_is(env, "b", 0, "with BAD_FLIT masked")

    # FIRST_ERR is read-only, and W1C with no lane selected clears nothing
    for value in (0xFFFFFFFF, 0):
        await env.csr_write("b", R_FIRST_ERR, value)
        await first_is(env, "b", first_bad, f"after writing {value:#x} to it")
    await apb_write(env, "b", R_ERR_COR_STATUS, 0xFFFFFFFF, 0)
    await expect_status(env, "b", cor=1 << ERRC_BAD_FLIT, uncor=0)
    await env.csr_write("b", R_ERR_COR_MASK, 0)
    await irq_is(env, "b", 1, "after BAD_FLIT was unmasked")

    # uncorrectable: LINK_DOWN recorded while masked
    await env.csr_write("b", R_ERR_UNCOR_MASK, 1 << ERRU_LINK_DOWN)
    marks = before_fault(env)
    env.link.link_up["b"] = 0
    await env.cycles(30, "b")
    env.link.link_up["b"] = 1
    await back_up(env, marks)
    await expect_status(env, "b", cor=1 << ERRC_BAD_FLIT, uncor=1 << ERRU_LINK_DOWN)
    await first_is(env, "b", first_bad, "after LINK_DOWN")
    await env.csr_write("b", R_ERR_COR_MASK, 1 << ERRC_BAD_FLIT)
    await irq_is(env, "b", 0, "with BAD_FLIT and LINK_DOWN masked")
    await env.csr_write("b", R_ERR_UNCOR_MASK, 0)
    await irq_is(env, "b", 1, "after LINK_DOWN was unmasked")
    if env.pulses["b"] != pulses:
        env.error(f"b: pulses {env.pulses['b']} after masked errors and mask writes, were {pulses}")

    # clearing the correctable bit keeps FIRST_ERR and irq while LINK_DOWN is set
    await env.csr_write("b", R_ERR_COR_MASK, 0)
    await env.csr_write("b", R_ERR_COR_STATUS, 1 << ERRC_BAD_FLIT)
    await expect_status(env, "b", cor=0, uncor=1 << ERRU_LINK_DOWN)
    await first_is(env, "b", first_bad, "with only LINK_DOWN left")
    await irq_is(env, "b", 1, "with LINK_DOWN set and unmasked")
    await apb_write(env, "b", R_ERR_UNCOR_STATUS, 1 << ERRU_LINK_DOWN, 0x1)
    await expect_status(env, "b", cor=0, uncor=0)
    await first_is(env, "b", 0, "with both status registers clear")
    await irq_is(env, "b", 0, "with both status registers clear")

    # the next error, unmasked, is recorded with one pulse
    await env.csr_write("b", R_ERR_UNCOR_MASK, 0)
    pulses = dict(env.pulses["b"])
    await one_bad_flit(env, rng, 0x7800)
    await first_is(env, "b", first_bad, "after a bad flit with both registers clear")
    if env.pulses["b"]["err_cor"] != pulses["err_cor"] + 1:
        env.error(f"b: {env.pulses['b']['err_cor'] - pulses['err_cor']} err_cor pulses for one bad flit")
    await clear_status(env, "a")
    await clear_status(env, "b")
    await traffic_both(env, 20)
    await env.finish()


@cocotb.test()
async def counter_clear_any_strobe(dut):
    """A write clears a WC register whatever its data and byte strobes, none included."""
    env = await setup(dut)
    rng = random.Random(env.rng.getrandbits(32))
    await env.bring_up()
    await one_bad_flit(env, rng, 0x7000)
    env.req["a"].read(env.remote("a", 0x120000), length=1, arid=2)
    env.req["a"].write(env.remote("a", 0x7C00), [atomic_beat(rng, 0x7C00, ATOP_LOAD, 3, 5)], size=3,
                       atop=ATOP_LOAD, awid=4)
    await env.drain()
    await env.cycles(200)

    cases = [
        ("b", R_CNT["CRC_ERR"], 0x00000000, 0x0),
        ("b", R_CNT["NAK_TX"], 0xFFFFFFFF, 0x0),
        ("b", R_CNT["REFUSED"], 0x00000000, 0x4),
        ("a", R_CNT["REPLAY"], 0x12345678, 0x8),
        ("b", R_CNT_ATOM["DONE"], 0x00000000, 0x0),
        ("b", R_ATOM_PEAK, 0x00000000, 0x0),
    ]
    for side, addr, data, strobe in cases:
        value = await env.csr_read(side, addr)
        if not value:
            env.error(f"{side}: register {addr:#05x} is zero before the clear, the case proves nothing")
            continue
        await apb_write(env, side, addr, data, strobe)
        after = await env.csr_read(side, addr)
        env.log.info(f"{side}: {addr:#05x} read {value}, then {after} after a write of {data:#x} with "
                     f"strobes {strobe:#x}")
        if after:
            env.error(f"{side}: WC register {addr:#05x} reads {after} after a write of {data:#x} with "
                      f"strobes {strobe:#x}, expected 0")
    await clear_status(env, "a")
    await clear_status(env, "b")
    await traffic_both(env, 10)
    await env.finish()


# TIME-SYNC CONFIGURATION

@cocotb.test()
async def tsync_number_wrap(dut):
    """With 2^K below the round trip every exchange is lost and a request leaves at every tick.
    Over 260 ticks of K = 5 the exchange number runs from 1 past 255 to 0 and on, the requests
    keep exactly to the 32-cycle ticks, and TSYNC_STATUS follows the last request (at the root,
    the last answer). The root, with EN set too, sends no request and stays unlocked. The numbers
    go on over EN cleared and set."""
    env = await setup(dut)
    await env.bring_up()
    log = tsync_log(env)
    count = 260
    # the root runs no exchange whatever its TSYNC_CFG
    await env.csr_write("a", R_TSYNC_CFG, 5 | TSYNC_EN)
    await env.csr_write("b", R_TSYNC_CFG, 5 | TSYNC_EN)
    await env.cycles(1000, "b")
    status = await env.csr_read("b", R_TSYNC_STATUS)
    if not status >> 8 & 1:
        env.error(f"b: TSYNC_STATUS {status:#x} with an exchange open at every tick, expected bit 8 set")
    await wait_for(env, lambda: len(log["req"]) >= count, 32 * count + 2000, f"{count} requests", side="b")
    if level(env, "a", "tb_locked") != 0 or (await env.csr_read("a", R_STATUS)) >> 14 & 1:
        env.error("a: the root shows tb_locked with TSYNC_CFG.EN set")
    await env.csr_write("b", R_TSYNC_CFG, 5)
    await env.csr_write("a", R_TSYNC_CFG, 5)
    await env.cycles(300)
    requests = list(log["req"])
    numbers = [number for _, number in requests]
    want = [(k + 1) & 0xFF for k in range(len(numbers))]
    if numbers != want:
        wrong = next(k for k in range(len(numbers)) if numbers[k] != want[k])
        env.error(f"b: request {wrong} numbered {numbers[wrong]}, expected {want[wrong]} "
                  f"(numbers {numbers[max(0, wrong - 2):wrong + 3]})")
    check_ticks(env, requests, 32, "K = 5, J = 0")
    status = await env.csr_read("b", R_TSYNC_STATUS)
    if status & 0xFFF != len(numbers) & 0xFF:
        env.error(f"b: TSYNC_STATUS {status:#x} after {len(numbers)} requests and EN cleared, expected "
                  f"number {len(numbers) & 0xFF}, none open, not locked, no rate update")
    answers = log["rsp"]
    status = await env.csr_read("a", R_TSYNC_STATUS)
    if not answers or status & 0xFF != answers[-1][1]:
        env.error(f"a: TSYNC_STATUS {status:#x}, last answer {answers[-1:]}")
    done = await env.csr_read("a", R_CNT_TSYNC["DONE"])
    if done != len(answers):
        env.error(f"a: CNT_TSYNC_DONE {done}, {len(answers)} answers on the wire")
    done = await env.csr_read("b", R_CNT_TSYNC["DONE"])
    if done:
        env.error(f"b: CNT_TSYNC_DONE {done} with every exchange lost")
    others = [m for r in env.link.tx_log["a"] for m in r.messages if m.op == codec.OP_MGT
              and m["mtype"] == codec.MT_TSYNC_REQ]
    others += [m for r in env.link.tx_log["b"] for m in r.messages if m.op == codec.OP_MGT
               and m["mtype"] == codec.MT_TSYNC_RSP]
    if others:
        env.error(f"{len(others)} TSYNC_REQ from the root or TSYNC_RSP from the endpoint")
    env.log.info(f"b: {len(numbers)} requests, a: {len(answers)} answers")

    # EN set again: the numbers go on
    mark = len(log["req"])
    await env.csr_write("b", R_TSYNC_CFG, 5 | TSYNC_EN)
    await wait_for(env, lambda: len(log["req"]) >= mark + 3, 2000, "three more requests", side="b")
    await env.csr_write("b", R_TSYNC_CFG, 5)
    more = [number for _, number in log["req"][mark:mark + 3]]
    if more != [(len(numbers) + k + 1) & 0xFF for k in range(3)]:
        env.error(f"b: requests numbered {more} after EN was set again, following {numbers[-1]}")
    await env.cycles(300)
    await traffic_both(env, 10)
    await env.finish()


@cocotb.test()
async def tsync_j_limit(dut):
    """Values of J above 7 act as 7: with K = 5 the start-up interval is 2^12 cycles for J of 8
    and of 31. With K of 25 and 31 no request follows the first within 5,000 cycles."""
    env = await setup(dut)
    await env.bring_up()
    log = tsync_log(env)
    for j in (8, 31):
        mark = len(log["req"])
        interval = 1 << (5 + 7)
        await env.csr_write("b", R_TSYNC_CFG, 5 | j << 5 | TSYNC_EN)
        await wait_for(env, lambda: len(log["req"]) >= mark + 3, 3 * interval + 2000,
                       f"three requests at J = {j}", side="b")
        await env.csr_write("b", R_TSYNC_CFG, 5 | j << 5)
        # two start-up intervals come before the second rate update
        check_ticks(env, log["req"][mark:mark + 3], interval, f"K = 5, J = {j}")
        await env.cycles(400)

    # K above 24 acts as 24, so nothing follows the start-up request for 2^24 cycles
    for k, j in ((25, 0), (31, 7)):
        mark = len(log["req"])
        await env.csr_write("b", R_TSYNC_CFG, k | j << 5 | TSYNC_EN)
        await env.cycles(5000, "b")
        await env.csr_write("b", R_TSYNC_CFG, k | j << 5)
        sent = [cycle for cycle, _ in log["req"][mark:]]
        env.log.info(f"K = {k}, J = {j}: requests at {sent}")
        if len(sent) != 1:
            env.error(f"b: {len(sent)} requests in 5,000 cycles at K = {k}, J = {j}, expected the first only")
        await env.cycles(400)
    await traffic_both(env, 10)
    await env.finish()


@cocotb.test()
async def timebase_kept_across_link_reset(dut):
    """The endpoint's timebase and corrected increment survive its link reset: the time keeps
    rising by the increment in use through the reset, TSYNC_INCR is unchanged and tb_locked
    falls. CTRL.ROOT set on a locked endpoint also ends the exchanges and clears tb_locked."""
    env = await setup(dut)
    k = 8
    interval = 1 << k
    # b's own increment is about 100 ppm fast, so the correction is visible
    await env.csr_write("b", R_TB_INCR_FRAC, 0x80000000 + 0x00100000)
    await env.bring_up()
    log = tsync_log(env)
    locked = getattr(dut, "b_tb_locked")
    await env.csr_write("b", R_TSYNC_CFG, k | TSYNC_EN)
    await wait_for(env, lambda: locked.value.is_resolvable and int(locked.value), 40 * interval,
                   "tb_locked at b", side="b")
    mark = len(log["req"])
    await wait_for(env, lambda: len(log["req"]) >= mark + 3, 4 * interval, "three more exchanges", side="b")
    corrected = (await env.csr_read("b", R_TSYNC_INCR_NS)) << 32 | await env.csr_read("b", R_TSYNC_INCR_FRAC)
    own = 2 << 32 | 0x80000000 + 0x00100000
    env.log.info(f"b: increment {corrected / 2 ** 32:.9f} ns in use, {own / 2 ** 32:.9f} ns programmed")
    if not abs(corrected - INCREMENT) < abs(own - INCREMENT):
        env.error(f"b: corrected increment {corrected / 2 ** 32:.9f} ns is no nearer 2.5 ns than its own")

    # link reset of b just after a request leaves, so no offset falls in the watched window
    mark = len(log["req"])
    await wait_for(env, lambda: len(log["req"]) > mark, 2 * interval, "a request", side="b")
    watch = TimebaseWatch(env, {"a": INCREMENT, "b": None})
    await env.cycles(2, "b")
    watch.increments["b"] = (await env.csr_read("b", R_TSYNC_INCR_NS)) << 32 | \
        await env.csr_read("b", R_TSYNC_INCR_FRAC)
    marks = before_fault(env)
    await env.csr_write("b", R_CTRL, CTRL_LINK_EN | CTRL_LINK_RESET)
    await env.cycles(4, "b")
    await ReadOnly()
    still = int(locked.value)
    await RisingEdge(env.ports["b"].clk)
    if still:
        env.error("b: tb_locked still set four cycles after its link reset")
    await env.cycles(200, "b")
    after = (await env.csr_read("b", R_TSYNC_INCR_NS)) << 32 | await env.csr_read("b", R_TSYNC_INCR_FRAC)
    if after != watch.increments["b"]:
        env.error(f"b: TSYNC_INCR {after / 2 ** 32:.9f} ns after its link reset, "
                  f"{watch.increments['b'] / 2 ** 32:.9f} ns before")
    env.log.info(f"timebase steps checked across b's link reset: {watch.samples}")
    watch.stop()
    mark = len(log["req"])
    await back_up(env, marks)
    await wait_for(env, lambda: int(locked.value), 40 * interval, "tb_locked at b after the link reset", side="b")
    if log["req"][mark][1] != 1:
        env.error(f"b: first request after its link reset numbered {log['req'][mark][1]}, expected 1")

    # CTRL.ROOT set on the endpoint ends the exchanges
    await env.csr_write("b", R_CTRL, CTRL_LINK_EN | CTRL_ROOT)
    set_at = env.now("b")
    await env.cycles(4, "b")
    await ReadOnly()
    still = int(locked.value)
    await RisingEdge(env.ports["b"].clk)
    if still:
        env.error("b: tb_locked still set four cycles after CTRL.ROOT was set")
    status = await env.csr_read("b", R_STATUS)
    if status >> 14 & 1:
        env.error("b: STATUS.TB_LOCKED set with CTRL.ROOT set")
    await env.cycles(3 * interval, "b")
    # a request may already have been granted when ROOT was written
    late = [cycle for cycle, _ in log["req"] if cycle > set_at + 20]
    if late:
        env.error(f"b: TSYNC_REQ sent at cycles {late[:4]} with CTRL.ROOT set (from cycle {set_at})")
    last = log["req"][-1][1]
    mark = len(log["req"])
    await env.csr_write("b", R_CTRL, CTRL_LINK_EN)
    await wait_for(env, lambda: len(log["req"]) > mark, 2 * interval, "a request after CTRL.ROOT cleared", side="b")
    if log["req"][mark][1] != (last + 1) & 0xFF:
        env.error(f"b: request {log['req'][mark][1]} after CTRL.ROOT cleared, the last one was {last}")
    await wait_for(env, lambda: int(locked.value), 40 * interval, "tb_locked at b after CTRL.ROOT cleared",
                   side="b")
    await env.csr_write("b", R_TSYNC_CFG, k)
    await env.cycles(2 * interval)
    for side in SIDES:
        if await env.link_state_of(side) != LINK_ACTIVE:
            env.error(f"{side}: link left ACTIVE")
    await traffic_both(env, 20)
    await env.finish()


# RESET-PREPARE AND CAPABILITIES

@cocotb.test()
async def rstprep_outside_active(dut):
    """CTRL.RSTPREP written in DOWN and during bring-up does nothing: both sides reach ACTIVE and
    stay there, no RSTPREP_REQ is sent and the peer's RSTPREP_RX stays clear."""
    env = await setup(dut)
    for side in SIDES:
        await env.program_windows(side)
    env.fill_memory()
    await env.csr_write("a", R_CTRL, CTRL_ROOT | CTRL_RSTPREP)
    await env.cycles(50)
    if await env.link_state_of("a") != LINK_DOWN:
        env.error("a: left DOWN after CTRL.RSTPREP with LINK_EN clear")
    await env.enable_link(windows=False, fill=False)
    written = set()
    for _ in range(4000):
        state = await env.link_state_of("a")
        if state == LINK_ACTIVE:
            break
        if state not in written and state != LINK_DOWN:
            written.add(state)
            await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_RSTPREP)
    env.log.info(f"a: CTRL.RSTPREP written in DOWN and in link states {sorted(written)}")
    for side in SIDES:
        await env.wait_active(side)
        env.link_state[side] = LINK_ACTIVE
    for _ in range(10):
        await env.cycles(200)
        for side in SIDES:
            status = await env.csr_read(side, R_STATUS)
            if status & 7 != LINK_ACTIVE or status >> 3 & 1:
                env.error(f"{side}: STATUS {status:#x} after CTRL.RSTPREP outside ACTIVE, expected ACTIVE, "
                          f"RSTPREP_RX clear")
                break
    sent = [r.cycle for r in env.link.tx_log["a"] if carries(r, codec.MT_RSTPREP_REQ)]
    if sent:
        env.error(f"a: RSTPREP_REQ sent at cycles {sent[:4]}")
    for side in SIDES:
        resets = await env.csr_read(side, R_CNT["LINK_RESET"])
        if resets:
            env.error(f"{side}: {resets} link resets")
    await traffic_both(env, 30)
    await env.finish()


@cocotb.test()
async def cap_answered_in_rstprep(dut):
    """b starts reset-prepare with three reads held at a's memory. While b waits in RSTPREP for
    them, CAP_REQ 0 and 1 written into a's completion flits are answered by b with its vectors."""
    env = await setup(dut, scripted=("a",))
    await env.bring_up()
    rows = [0x9000, 0x9400, 0x9800]
    hold = env.slave["a"].read_if
    hold.hold_rows.update(raddr >> 8 for raddr in rows)
    for index, raddr in enumerate(rows):
        env.req["b"].read(env.remote("b", raddr), length=1, arid=1 + index)
    await env.cycles(300)
    injector = MgtInjector(env, "a")
    marks = before_fault(env)
    await env.csr_write("b", R_CTRL, CTRL_LINK_EN | CTRL_RSTPREP)
    entered = env.now("b")
    env.link_state["b"] = LINK_RSTPREP
    for side in ("b", "a"):
        for _ in range(200):
            if await env.link_state_of(side) == LINK_RSTPREP:
                break
        else:
            env.error(f"{side}: never in RSTPREP")
        env.link_state[side] = LINK_RSTPREP
    for side, want in (("b", 0), ("a", 1)):
        status = await env.csr_read(side, R_STATUS)
        if status >> 3 & 1 != want:
            env.error(f"{side}: STATUS {status:#x} in RSTPREP, expected RSTPREP_RX {want}")

    # one completion flit of a for each request
    for index, raddr in enumerate(rows[:2]):
        injector.send(codec.encode_mgt(codec.MT_CAP_REQ, index=index))
        hold.release(raddr >> 8)
        await injector.wait(limit=2000)
        await env.cycles(300)
        state = await env.link_state_of("b")
        if state != LINK_RSTPREP:
            env.error(f"b: link state {state} while a read is still held")
    resets = env.link_resets["b"][marks["b"]:]
    if resets:
        env.error(f"b: link reset at cycle {resets[0]} before the last read was released")
    hold.release(rows[2] >> 8)
    await back_up(env, marks)
    reset = env.link_resets["b"][marks["b"]]
    answers = [(r.cycle, m) for r in env.link.tx_log["b"] if entered < r.cycle < reset for m in r.messages
               if m.op == codec.OP_MGT and m["mtype"] == codec.MT_CAP_RSP]
    vec0, vec1 = cap_vectors(env, "b", 1024)
    got = [(m["index"], m["last"], m["empty"], [unit & ~3 if m["index"] == 1 else unit for unit in m["payload"]])
           for _, m in answers]
    env.log.info(f"b: in RSTPREP from cycle {entered} to its link reset at {reset}, answers "
                 f"{[(cycle, m['index']) for cycle, m in answers]}, injected {injector.done}")
    if got != [(0, 0, 0, [vec0]), (1, 1, 0, [vec1])]:
        env.error(f"b: CAP_RSP in RSTPREP {got}, expected vector 0 then vector 1 with the last flag")
    for side in SIDES:
        await expect_status(env, side, uncor=0)
    await traffic_both(env, 20)
    await env.finish()


# BRING-UP

AGENT_HEADERS = (codec.OP_RD_S, codec.OP_WR_S, codec.OP_RD_L, codec.OP_WR_L, codec.OP_ATOM, codec.OP_CPL,
                 codec.OP_CPL_D, codec.OP_CPL_A)


@cocotb.test()
async def bring_up_root_b(dut):
    """b is root with agent IDs at the top of the range, and a's own AGENT register holds other
    values, which an endpoint does not use. Every header carries the assigned IDs. With 100 cycles
    of wire delay, each side asks for capability vector 1 only after vector 0 has arrived. Then the
    roles are swapped over a link reset, and a's AGENT register gives both IDs."""
    gsl_env.AGENT.update({"a": 0x2A5, "b": 0x3FF})
    agent = gsl_env.AGENT
    env = await setup(dut, delay=100)
    ignored = 0x111 | 0x222 << 16
    await env.csr_write("a", R_AGENT, ignored)
    await env.bring_up(root="b")
    if await env.csr_read("a", R_AGENT) != ignored:
        env.error("a: AGENT changed by the bring-up")

    # grants, init flits and capability vectors
    for side in SIDES:
        root = side == "b"
        inits = [r for r in env.link.tx_log[side] if r.flit.ftype == codec.FT_INIT]
        bits = {codec.unpack_init_unit(r.flit.units[0])["root"] for r in inits}
        if bits != {int(root)}:
            env.error(f"{side}: init flits with root bits {bits}, expected {int(root)}")
        grants = [m for r in env.link.tx_log[side] if r.flit.ftype == codec.FT_PROT for m in r.messages
                  if m.op == codec.OP_GRANT]
        if len(grants) != 1 or grants[0]["root"] != int(root) or grants[0]["agent"] != (agent["a"] if root else 0):
            env.error(f"{side}: grants {[(g['root'], hex(g['agent'])) for g in grants]}")
        peer = PEER[side]
        vec0, _ = cap_vectors(env, peer, 1024)
        got = [await env.csr_read(side, addr) for addr in (R_PEER_CAP0_LO, R_PEER_CAP0_HI)]
        if got != [vec0 & 0xFFFFFFFF, vec0 >> 32]:
            env.error(f"{side}: PEER_CAP0 {[hex(v) for v in got]}, expected {vec0:#x} with agent {agent[peer]:#x}")

    # one capability request at a time
    for side in SIDES:
        sent = [(r.cycle, m["index"]) for r in env.link.tx_log[side] if r.flit.ftype == codec.FT_PROT
                and not r.flit.replayed for m in r.messages if m.op == codec.OP_MGT and m["mtype"] == codec.MT_CAP_REQ]
        answers = [(r.cycle, m["index"]) for r in env.link.rx_log[side] if r.accepted for m in r.messages
                   if m.op == codec.OP_MGT and m["mtype"] == codec.MT_CAP_RSP]
        env.log.info(f"{side}: CAP_REQ sent at {sent}, CAP_RSP received at {answers}")
        if [index for _, index in sent] != [0, 1] or len(answers) < 2:
            env.error(f"{side}: capability requests {sent}, answers {answers}")
        elif sent[1][0] <= answers[0][0]:
            env.error(f"{side}: CAP_REQ 1 sent at cycle {sent[1][0]}, before CAP_RSP 0 arrived at {answers[0][0]}")

    await traffic_both(env, 30)
    await env.drain()
    check_header_agents(env, 0)

    # roles swapped over a link reset: a is root with the IDs of its AGENT register
    marks = before_fault(env)
    mark = {side: env.now(side) for side in SIDES}
    await env.csr_write("b", R_CTRL, CTRL_LINK_EN)
    await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET)
    agent.update({"a": ignored & 0x3FF, "b": ignored >> 16})
    await back_up(env, marks)
    for side in SIDES:
        status = await env.csr_read(side, R_STATUS)
        if status >> 4 & 0x3FF != agent[side]:
            env.error(f"{side}: STATUS.AGENT_ID {status >> 4 & 0x3FF:#x} after the roles were swapped, "
                      f"expected {agent[side]:#x}")
        vec0, _ = cap_vectors(env, PEER[side], 1024)
        got = await env.csr_read(side, R_PEER_CAP0_LO)
        if got != vec0:
            env.error(f"{side}: PEER_CAP0_LO {got:#x} after the roles were swapped, expected {vec0:#x}")
    await traffic_both(env, 30)
    await env.drain()
    check_header_agents(env, mark)
    await env.finish()


def check_header_agents(env, after):
    agent = gsl_env.AGENT
    for side in SIDES:
        start = after[side] if isinstance(after, dict) else after
        wrong = [(r.cycle, m.name) for r in env.link.tx_log[side] if r.flit.ftype == codec.FT_PROT
                 and r.cycle > start for m in r.messages if m.op in AGENT_HEADERS and
                 (m.header[0] >> 13 & 0x3FF, m.header[0] >> 23 & 0x3FF) != (agent[side], agent[PEER[side]])]
        if wrong:
            env.error(f"{side}: {len(wrong)} headers without source {agent[side]:#x} and destination "
                      f"{agent[PEER[side]]:#x}, first {wrong[0]}")


@cocotb.test()
async def no_root_stays_in_boot(dut):
    """Two endpoints: both pass the init handshake and wait in BOOT for a grant that never comes,
    sending idle flits and no protocol flit, and requests complete with SLVERR. A link reset
    written with ROOT set on a brings the link up."""
    env = await setup(dut)
    for side in SIDES:
        await env.program_windows(side)
    env.fill_memory()
    for side in SIDES:
        await env.csr_write(side, R_CTRL, CTRL_LINK_EN)
    await env.cycles(3000)
    for side in SIDES:
        state = await env.link_state_of(side)
        if state != 2:
            env.error(f"{side}: link state {state} with no root, expected BOOT")
    rng = random.Random(env.rng.getrandbits(32))
    for side in SIDES:
        env.req[side].write(env.remote(side, 0x3000), full_row(rng), awid=1)
        env.req[side].read(env.remote(side, 0x3000), length=1, arid=1)
    await env.drain(limit=4000)
    for side in SIDES:
        kinds = {r.flit.ftype for r in env.link.tx_log[side]}
        if codec.FT_PROT in kinds or codec.FT_IDLE not in kinds:
            env.error(f"{side}: flit types {sorted(kinds)} sent with no root, expected init and idle only")
        done = [t.status for t in env.completed[side]]
        if len(done) != 2 or set(done) != {gsl_env.ST_SLVERR}:
            env.error(f"{side}: requests completed with {done} in BOOT")

    marks = before_fault(env)
    await env.csr_write("a", R_AGENT, gsl_env.AGENT["a"] | gsl_env.AGENT["b"] << 16)
    await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET)
    await back_up(env, marks)
    await expect_status(env, "a", cor=0, uncor=0)
    cor, _ = await expect_status(env, "b", uncor=0)
    if cor & ~(1 << ERRC_PEER_RESET):
        env.error(f"b: ERR_COR_STATUS {cor:#x}")
    await traffic_both(env, 30)
    await env.finish()


# RESET-PREPARE FROM BOTH SIDES

@cocotb.test()
async def rstprep_both_sides(dut):
    """CTRL.RSTPREP written on both sides in the same cycle, then five cycles apart. Each side
    answers the other's request and takes exactly one link reset, with no error recorded."""
    env = await setup(dut)
    await env.bring_up()
    for lag in (0, 5):
        await traffic_both(env, 20)
        await env.drain()
        await env.cycles(200)
        for side in SIDES:
            await clear_status(env, side)
        resets = {side: await env.csr_read(side, R_CNT["LINK_RESET"]) for side in SIDES}
        marks = before_fault(env)
        started = {side: env.now(side) for side in SIDES}

        async def start(side, wait):
            await env.cycles(wait, side)
            await env.csr_write(side, R_CTRL, CTRL_LINK_EN | (CTRL_ROOT if side == "a" else 0) | CTRL_RSTPREP)
        tasks = [cocotb.start_soon(start("a", 0)), cocotb.start_soon(start("b", lag))]
        for task in tasks:
            await task
        for side in SIDES:
            env.link_state[side] = LINK_RSTPREP
        await back_up(env, marks)
        await env.cycles(2000)
        for side in SIDES:
            await expect_counter_delta(env, side, "LINK_RESET", resets[side], 1)
            await expect_status(env, side, cor=0, uncor=0)
            status = await env.csr_read(side, R_STATUS)
            if status & 0xF != LINK_ACTIVE:
                env.error(f"{side}: STATUS {status:#x} after the handshake, expected ACTIVE and RSTPREP_RX clear")
        sent = {side: [m["mtype"] for r in env.link.tx_log[side] if started[side] < r.cycle
                       <= env.link_resets[side][marks[side]] for m in r.messages if m.op == codec.OP_MGT]
                for side in SIDES}
        env.log.info(f"lag {lag}: reset-prepare messages {sent}, link resets a "
                     f"{env.link_resets['a'][marks['a']:]}, b {env.link_resets['b'][marks['b']:]}")
    await traffic_both(env, 20)
    await env.finish()


# TIMEBASE AND ATOMIC REGISTERS

@cocotb.test()
async def tb_frac_read_one_time(dut):
    """TB_FRAC and the TB_NS_* it latches are the time on the pins in one cycle of the read, at
    increments where the nanoseconds change every cycle. TB_INCR_NS keeps bits 7:0, and the
    timebase adds what it reads back."""
    env = await setup(dut)
    rng = random.Random(env.rng.getrandbits(32))
    increments = {"a": (3, 0x9E3779B9), "b": (0x1FF, 0x12345678)}
    history = {side: {} for side in SIDES}

    async def sample(side):
        ns = getattr(dut, f"{side}_tb_ns")
        frac = getattr(dut, f"{side}_tb_frac")
        while True:
            await RisingEdge(env.ports[side].clk)
            await ReadOnly()
            history[side][env.now(side)] = int(ns.value) << 32 | int(frac.value)
    tasks = [cocotb.start_soon(sample(side)) for side in SIDES]
    for side in SIDES:
        whole, fraction = increments[side]
        await env.csr_write(side, R_TB_INCR_NS, whole)
        await env.csr_write(side, R_TB_INCR_FRAC, fraction)
        got = await env.csr_read(side, R_TB_INCR_NS)
        want = (whole & 0xFF) << 32 | fraction
        if got != whole & 0xFF:
            env.error(f"{side}: TB_INCR_NS reads {got:#x} after a write of {whole:#x}")
        await env.cycles(8, side)
        steps = {(history[side][c] - history[side][c - 1]) % TB_MOD for c in range(env.now(side) - 4, env.now(side))}
        if steps != {want}:
            env.error(f"{side}: timebase steps {[hex(v) for v in steps]}, expected {want:#x}")
        reads = 0
        for trial in range(24):
            await env.cycles(rng.randrange(1, 9), side)
            start = env.now(side)
            fraction = await env.csr_read(side, 0x0B0)
            end = env.now(side)
            low = await env.csr_read(side, 0x0B4)
            high = await env.csr_read(side, 0x0B8)
            time = (high << 32 | low) << 32 | fraction
            cycles = [c for c in range(start, end + 1) if history[side].get(c) == time]
            reads += 1
            if not cycles:
                near = {c: hex(history[side].get(c, 0)) for c in range(start, end + 1)}
                env.error(f"{side}: TB_FRAC read {fraction:#010x} with TB_NS {high << 32 | low:#x}, no cycle of "
                          f"the access {start} to {end} shows that time: {near}")
                break
        env.log.info(f"{side}: {reads} TB_FRAC reads matched one cycle of the pins")

        # only a read of TB_FRAC copies the nanoseconds
        await env.csr_read(side, 0x0B0)
        latched = await env.csr_read(side, 0x0B4)
        await env.cycles(20, side)
        await env.csr_write(side, 0x0B0, 0xFFFFFFFF)
        for addr in (0x0B4, 0x0B8, 0x0BC, 0x0C0):
            await env.csr_read(side, addr)
        got = await env.csr_read(side, 0x0B4)
        if got != latched:
            env.error(f"{side}: TB_NS_LO {got:#x} after a write of TB_FRAC and other reads, latched {latched:#x}")
    for task in tasks:
        task.cancel()
    env.watchdog.stop()
    if env.errors:
        raise AssertionError(f"{len(env.errors)} errors, first: {env.errors[0]}")


@cocotb.test()
async def atom_peak_after_write(dut):
    """ATOM_PEAK is the highest count of hazard entries in use since the last write, so entries
    still in use when it is written count again at once."""
    env = await setup(dut, exclusive=True, mem_latency=600)
    await env.bring_up()
    start_serial(env)
    rng = random.Random(env.rng.getrandbits(32))
    base = 0x58000
    count = 3
    env.touched_rows["b"].update(range(base >> 8, (base >> 8) + count))
    for index in range(count):
        raddr = base + index * 0x100
        env.req["a"].write(env.remote("a", raddr), [atomic_beat(rng, raddr, ATOP_LOAD, 3, rng.getrandbits(64))],
                           awid=0x40 + index, size=3, atop=ATOP_LOAD)
    await env.cycles(200)
    status = await env.csr_read("b", R_ATOM_STATUS)
    if status & 0x3F != count:
        env.error(f"b: ATOM_STATUS {status:#x} with {count} atomics waiting on memory")
    peak = await env.csr_read("b", R_ATOM_PEAK)
    await env.csr_write("b", R_ATOM_PEAK, 0)
    await env.cycles(4, "b")
    again = await env.csr_read("b", R_ATOM_PEAK)
    still = await env.csr_read("b", R_ATOM_STATUS)
    env.log.info(f"b: ATOM_PEAK {peak} before the write, {again} after it with ATOM_STATUS {still:#x}")
    if peak != count:
        env.error(f"b: ATOM_PEAK {peak} with {count} entries in use")
    if still & 0x3F == count and again != count:
        env.error(f"b: ATOM_PEAK reads {again} just after a write, with {count} entries still in use")
    await env.drain(limit=20000)
    await env.cycles(100)
    status = await env.csr_read("b", R_ATOM_STATUS)
    peak = await env.csr_read("b", R_ATOM_PEAK)
    if status & 0x3F or peak != count:
        env.error(f"b: ATOM_STATUS {status:#x}, ATOM_PEAK {peak} at rest, expected 0 and {count}")
    await env.csr_write("b", R_ATOM_PEAK, 0)
    peak = await env.csr_read("b", R_ATOM_PEAK)
    if peak:
        env.error(f"b: ATOM_PEAK {peak} after a write at rest")
    await env.finish()


# TAG TIMEOUTS

@cocotb.test()
async def timeout_pulses(dut):
    """Reads held at b's memory time out at a: one err_cor pulse and one CNT_TIMEOUT count per
    tag, each tag quarantined, and one LATE_RSP pulse per late response. A masked bit records
    without pulses."""
    env = await setup(dut)
    await env.bring_up()
    timeout = 1500
    await env.csr_write("a", R_TAG_TIMEOUT, timeout)
    await env.csr_write("a", R_QUAR_THRESH, 60)
    await clear_status(env, "a")
    r_channel = env.slave["b"].read_if.r_channel

    async def batch(count, masks, row):
        await env.csr_write("a", R_ERR_COR_MASK, masks[0])
        before = {name: await env.csr_read("a", R_CNT[name]) for name in ("TIMEOUT", "LATE_RSP")}
        pulses = env.pulses["a"]["err_cor"]
        r_channel.pause = True
        env.fuzzy["a"] = True
        for index in range(count):
            env.req["a"].read(env.remote("a", row + index * 0x100), length=1, arid=0x20 + index)
        await env.cycles(100)
        env.fuzzy["a"] = False
        reads = [env.r_expect["a"][0x20 + index][-1] for index in range(count) if env.r_expect["a"][0x20 + index]]
        await env.cycles(timeout + env.tags + 100)
        timed = env.pulses["a"]["err_cor"] - pulses
        late = [t for t in reads if not (t.done and t.status == gsl_env.ST_SLVERR)]
        if len(reads) != count or late:
            env.error(f"a: {len(late)} of {count} held reads not completed with SLVERR by the timeout")
        quarantined = (await env.csr_read("a", R_STATUS)) >> 16 & 0x3FF
        await expect_counter_delta(env, "a", "TIMEOUT", before["TIMEOUT"], count)
        if quarantined != count:
            env.error(f"a: STATUS.QUARANTINED {quarantined} after {count} timeouts")
        await env.csr_write("a", R_ERR_COR_MASK, masks[1])
        pulses = env.pulses["a"]["err_cor"]
        r_channel.pause = False
        await env.cycles(400)
        lates = env.pulses["a"]["err_cor"] - pulses
        await expect_counter_delta(env, "a", "LATE_RSP", before["LATE_RSP"], count)
        quarantined = (await env.csr_read("a", R_STATUS)) >> 16 & 0x3FF
        if quarantined:
            env.error(f"a: STATUS.QUARANTINED {quarantined} after the late responses")
        return timed, lates

    # unmasked timeouts, masked late responses
    timed, lates = await batch(6, (0, 1 << ERRC_LATE_RSP), 0x60000)
    if (timed, lates) != (6, 0):
        env.error(f"a: {timed} err_cor pulses for six timeouts and {lates} for six masked late responses")
    await first_is(env, "a", FIRST_VALID | ERRC_TIMEOUT, "after the timeouts")
    await expect_status(env, "a", cor=1 << ERRC_TIMEOUT | 1 << ERRC_LATE_RSP, uncor=0)
    await irq_is(env, "a", 1, "with TIMEOUT set and unmasked")

    # masked timeouts, unmasked late responses
    timed, lates = await batch(3, (1 << ERRC_TIMEOUT, 0), 0x61000)
    if (timed, lates) != (0, 3):
        env.error(f"a: {timed} err_cor pulses for three masked timeouts and {lates} for three late responses")
    await env.csr_write("a", R_ERR_COR_MASK, 0)
    await clear_status(env, "a")
    await traffic_both(env, 20)
    await env.finish()


@cocotb.test()
async def init_seen_in_active(dut):
    """An idle flit of a turned into an init flit with seen set, in ACTIVE, is no peer reset: b
    records nothing, takes no link reset and answers with no init flit. The same with seen clear
    is one link reset with PEER_RESET."""
    env = await setup(dut)
    await env.bring_up()
    for side in SIDES:
        await clear_status(env, side)
    state = {"seen": None, "cycle": None}

    def rewrite(record):
        if state["seen"] is None or record.flit.ftype != codec.FT_IDLE:
            return None
        state["cycle"] = record.cycle
        flit = codec.init_flit(state["seen"], 1)
        state["seen"] = None
        return flit
    env.link.mutate_when("a", rewrite)
    resets = len(env.link_resets["b"])
    for seen in (1, 1):
        mark = env.now("b")
        state["seen"] = seen
        await wait_for(env, lambda: state["seen"] is None, 2000, "an idle flit of a")
        await env.cycles(400)
        inits = [r.cycle for r in env.link.tx_log["b"] if r.cycle > mark and r.flit.ftype == codec.FT_INIT]
        if inits:
            env.error(f"b: init flits at cycles {inits[:4]} after an init flit with seen set in ACTIVE")
        if len(env.link_resets["b"]) != resets or await env.link_state_of("b") != LINK_ACTIVE:
            env.error(f"b: link reset at {env.link_resets['b'][resets:]} after an init flit with seen set in "
                      f"ACTIVE")
        await expect_status(env, "b", cor=0, uncor=0)
    await traffic_both(env, 10)
    await env.drain()

    marks = before_fault(env)
    state["seen"] = 0
    await wait_for(env, lambda: state["seen"] is None, 2000, "an idle flit of a")
    await back_up(env, marks)
    env.link.mutate_when("a", None)
    await expect_status(env, "b", cor=1 << ERRC_PEER_RESET, uncor=0)
    await expect_counter_delta(env, "b", "LINK_RESET", 0, 1)
    await traffic_both(env, 20)
    await env.finish()


@cocotb.test()
async def rstprep_written_in_rstprep(dut):
    """a starts reset-prepare with a read held at b's memory. b, already in RSTPREP, writes
    CTRL.RSTPREP too: b sends no RSTPREP_REQ, and once the read is released each side takes one
    link reset."""
    env = await setup(dut, scripted=("b",))
    await env.bring_up()
    raddr = 0xA000
    env.slave["b"].read_if.hold_rows.add(raddr >> 8)
    env.req["a"].read(env.remote("a", raddr), length=1, arid=1)
    await env.cycles(200)
    marks = before_fault(env)
    mark = env.now("b")
    await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_RSTPREP)
    for side in SIDES:
        env.link_state[side] = LINK_RSTPREP
    for _ in range(200):
        if await env.link_state_of("b") == LINK_RSTPREP:
            break
    else:
        env.error("b: never in RSTPREP")
    await env.csr_write("b", R_CTRL, CTRL_LINK_EN | CTRL_RSTPREP)
    await env.cycles(400)
    for side in SIDES:
        state = await env.link_state_of(side)
        if state != LINK_RSTPREP:
            env.error(f"{side}: link state {state} while the read is held")
    env.slave["b"].read_if.release(raddr >> 8)
    await back_up(env, marks)
    await env.cycles(2000)
    reset = env.link_resets["b"][marks["b"]]
    sent = [m["mtype"] for r in env.link.tx_log["b"] if mark < r.cycle <= reset for m in r.messages
            if m.op == codec.OP_MGT]
    env.log.info(f"b: management types {sent} sent in RSTPREP")
    if codec.MT_RSTPREP_REQ in sent:
        env.error("b: sent RSTPREP_REQ after CTRL.RSTPREP was written in RSTPREP")
    for side in SIDES:
        await expect_counter_delta(env, side, "LINK_RESET", 0, 1)
        await expect_status(env, side, uncor=0)
    await traffic_both(env, 20)
    await env.finish()


@cocotb.test()
async def ignored_nak_records_nothing(dut):
    """Idle flits of a corrupted at rest: b records BAD_FLIT and sends a NAK each time, but a has
    nothing unacknowledged, so it starts no replay and records no REPLAY error, count or pulse.
    The write that a sends next ends b's discard."""
    env = await setup(dut)
    await env.bring_up()
    await env.cycles(300)
    for side in SIDES:
        await clear_status(env, side)
    before = {side: {name: await env.csr_read(side, R_CNT[name]) for name in ("CRC_ERR", "NAK_TX", "REPLAY")}
              for side in SIDES}
    pulses = {side: dict(env.pulses[side]) for side in SIDES}
    hits = []
    state = {"armed": False}

    def select(record):
        if state["armed"] and record.flit.ftype == codec.FT_IDLE:
            state["armed"] = False
            hits.append(record.cycle)
            return True
        return False
    env.link.corrupt_when("a", select)
    rng = random.Random(env.rng.getrandbits(32))
    for trial in range(3):
        state["armed"] = True
        await wait_for(env, lambda: not state["armed"], 2000, "an idle flit of a")
        # b discards until a protocol flit with the expected number arrives, so one write from a,
        # sent after the NAK has reached a, ends the discard
        await env.cycles(100)
        env.req["a"].write(env.remote("a", 0x7000 + 0x100 * trial), full_row(rng), awid=1)
        await env.drain()
        await env.cycles(300)
    env.link.corrupt_when("a", None)
    naks = [r.cycle for r in env.link.tx_log["b"] if r.cycle > hits[0] and r.flit.nak]
    replayed = [r.cycle for r in env.link.tx_log["a"] if r.cycle > hits[0] and r.flit.replayed]
    env.log.info(f"a: idle flits corrupted at {hits}, b's NAK-carrying flits at {naks}, replayed flits {replayed}")
    if replayed:
        env.error(f"a: replayed flits at {replayed[:4]} with nothing unacknowledged")
    await expect_counter_delta(env, "b", "CRC_ERR", before["b"]["CRC_ERR"], 3)
    await expect_counter_delta(env, "b", "NAK_TX", before["b"]["NAK_TX"], 3)
    await expect_counter_delta(env, "a", "REPLAY", before["a"]["REPLAY"], 0)
    await expect_status(env, "a", cor=0, uncor=0)
    await expect_status(env, "b", cor=1 << ERRC_BAD_FLIT, uncor=0)
    want = {"a": 0, "b": 3}
    for side in SIDES:
        seen = env.pulses[side]["err_cor"] - pulses[side]["err_cor"]
        if seen != want[side]:
            env.error(f"{side}: {seen} err_cor pulses, expected {want[side]}")
    await clear_status(env, "b")
    await traffic_both(env, 20)
    await env.finish()


@cocotb.test()
async def link_hold_exact(dut):
    """The first init flit follows the start of the hold (LINK_EN written, a link reset, or
    pcs_link_up back high) by LINK_HOLD and a fixed pipeline delay, at holds of 64, 300 and 1,024.
    In INIT init flits fill every flit slot."""
    env = await setup(dut)
    for side in SIDES:
        await env.program_windows(side)
    env.fill_memory()
    await env.csr_write("a", R_AGENT, gsl_env.AGENT["a"] | gsl_env.AGENT["b"] << 16)
    extra = {"enable": [], "reset": [], "link_up": []}

    def first_init(side, after):
        return next((r.cycle for r in env.link.tx_log[side] if r.cycle > after and r.flit.ftype == codec.FT_INIT),
                    None)

    for hold in (64, 300, 1024):
        for side in SIDES:
            await env.csr_write(side, R_LINK_HOLD, hold)

        # LINK_EN written; the write takes effect in its access cycle
        for side in SIDES:
            await env.csr_write(side, R_CTRL, CTRL_ROOT if side == "a" else 0)
        await env.cycles(200)
        starts = {}
        for side in SIDES:
            starts[side] = env.now(side)
            await env.apb[side].write(R_CTRL, (CTRL_LINK_EN | (CTRL_ROOT if side == "a" else 0)).to_bytes(4, "little"))
            env.enable_cycle[side] = env.now(side) - 1
            env.hold_value[side] = hold
        for side in SIDES:
            await env.wait_active(side)
            cycle = first_init(side, starts[side])
            extra["enable"].append(cycle - env.enable_cycle[side] - hold)
        check_init_slots(env, starts)

        # a written link reset of a, then pcs_link_up low for 30 cycles at a
        for cause in ("reset", "link_up"):
            marks = before_fault(env)
            if cause == "reset":
                await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET)
            else:
                env.link.link_up["a"] = 0
                await env.cycles(30, "a")
                env.link.link_up["a"] = 1
                back = env.now("a")
            await back_up(env, marks)
            reset = env.link_resets["a"][marks["a"]]
            cycle = first_init("a", reset)
            extra[cause].append(cycle - (reset if cause == "reset" else back) - hold)
        for side in SIDES:
            env.link_state[side] = LINK_ACTIVE
    env.log.info(f"cycles from the start of the hold to the first init flit, less LINK_HOLD: {extra}")
    for cause, values in extra.items():
        if max(values) - min(values) > 1 or not 0 <= min(values) <= 16:
            env.error(f"first init flit after {cause} is LINK_HOLD plus {values} cycles at holds of 64, 300 "
                      f"and 1,024, expected one small constant")
    await clear_status(env, "a")
    await clear_status(env, "b")
    await traffic_both(env, 10)
    await env.finish()


def check_init_slots(env, starts):
    """From its first init flit until it leaves INIT, a side starts an init flit every two cycles,
    except for the one empty flit slot allowed in 4,096."""
    for side in SIDES:
        flits = [r for r in env.link.tx_log[side] if r.cycle > starts[side]]
        cycles = []
        for record in flits:
            if record.flit.ftype != codec.FT_INIT:
                break
            cycles.append(record.cycle)
        gaps = [later - earlier for earlier, later in zip(cycles, cycles[1:])]
        odd = [gap for gap in gaps if gap != 2]
        if len(odd) > 1 or any(gap != 4 for gap in odd):
            env.error(f"{side}: init flit gaps {sorted(set(gaps))} in INIT, expected 2 with one empty slot at most")


@cocotb.test()
async def quar_thresh_written_down(dut):
    """Three tags quarantined under a threshold of 10 leave the link up. QUAR_THRESH written to 3,
    the count already quarantined, raises the link reset with QUARANTINE. Where it does not, a
    fourth timeout must."""
    env = await setup(dut)
    await env.bring_up()
    timeout = 1500
    await env.csr_write("a", R_TAG_TIMEOUT, timeout)
    await env.csr_write("a", R_QUAR_THRESH, 10)
    await clear_status(env, "a")
    r_channel = env.slave["b"].read_if.r_channel
    r_channel.pause = True
    env.fuzzy["a"] = True
    for index in range(3):
        env.req["a"].read(env.remote("a", 0x62000 + index * 0x100), length=1, arid=0x30 + index)
    await env.cycles(100)
    env.fuzzy["a"] = False
    await env.cycles(timeout + env.tags + 100)
    quarantined = (await env.csr_read("a", R_STATUS)) >> 16 & 0x3FF
    if quarantined != 3 or await env.link_state_of("a") != LINK_ACTIVE:
        env.error(f"a: STATUS.QUARANTINED {quarantined} and link state {await env.link_state_of('a')} "
                  f"with a threshold of 10")
    marks = before_fault(env)
    await env.csr_write("a", R_QUAR_THRESH, 3)
    await env.cycles(200)
    resets = env.link_resets["a"][marks["a"]:]
    _, uncor = await expect_status(env, "a")
    env.log.info(f"a: QUAR_THRESH written to 3 with 3 tags quarantined: link resets {resets}, "
                 f"uncorrectable status {uncor:#x}")
    if not resets or not uncor >> 3 & 1:
        env.error("a: no QUARANTINE link reset after QUAR_THRESH was written down to the quarantined count")
        # a fourth timeout takes the count past the threshold
        env.fuzzy["a"] = True
        env.req["a"].read(env.remote("a", 0x62300), length=1, arid=0x33)
        await env.cycles(timeout + env.tags + 100)
        resets = env.link_resets["a"][marks["a"]:]
        _, uncor = await expect_status(env, "a")
        quarantined = (await env.csr_read("a", R_STATUS)) >> 16 & 0x3FF
        env.log.info(f"a: after a fourth timeout: link resets {resets}, uncorrectable status {uncor:#x}, "
                     f"STATUS.QUARANTINED {quarantined}")
        if not resets:
            env.error(f"a: {quarantined} tags quarantined with QUAR_THRESH 3 and no link reset")
            await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET)
    r_channel.pause = False
    await back_up(env, marks)
    await clear_status(env, "a")
    await clear_status(env, "b")
    await traffic_both(env, 20)
    await env.finish()


# LIMITS WRITTEN WHILE IN USE

async def held_read(env, raddr, arid):
    """A read from a that b's paused R channel holds; returns its scoreboard entry."""
    env.fuzzy["a"] = True
    env.req["a"].read(env.remote("a", raddr), length=1, arid=arid)
    await wait_for(env, lambda: env.r_expect["a"][arid], 200, "the AR handshake")
    env.fuzzy["a"] = False
    return env.r_expect["a"][arid][-1]


@cocotb.test()
async def tag_timeout_written(dut):
    """TAG_TIMEOUT written while a read is outstanding applies to it: lowered from 100,000 to
    1,000 at an age of 500 cycles, the read times out 1,001 to 1,000 + TAGS + 5 cycles after its
    handshake; raised from 1,000 to 3,000 at an age of 500, it times out in the window of 3,000."""
    env = await setup(dut)
    await env.bring_up()
    r_channel = env.slave["b"].read_if.r_channel
    r_channel.pause = True
    for first, second, raddr in ((100000, 1000, 0x63000), (1000, 3000, 0x63100)):
        await env.csr_write("a", R_TAG_TIMEOUT, first)
        txn = await held_read(env, raddr, 0x34)
        while env.now("a") < txn.cycle + 500:
            await env.cycles(4, "a")
        await env.csr_write("a", R_TAG_TIMEOUT, second)
        limit = txn.cycle + second + env.tags + 5 + 16
        while env.now("a") < limit and not txn.done:
            await env.cycles(4, "a")
        waited = getattr(txn, "r_cycle", None)
        waited = None if waited is None else waited - txn.cycle
        env.log.info(f"a: TAG_TIMEOUT {first} then {second} at an age of 500: SLVERR {waited} cycles after the "
                     f"handshake")
        if not txn.done or txn.status != gsl_env.ST_SLVERR or not second + 1 <= waited <= limit - txn.cycle:
            env.error(f"a: read with TAG_TIMEOUT written from {first} to {second} completed {waited} cycles after "
                      f"its handshake, expected {second + 1} to {limit - txn.cycle}")
            await env.csr_write("a", R_TAG_TIMEOUT, 500)
            await env.cycles(env.tags + 600)
    r_channel.pause = False
    await env.cycles(300)
    await clear_status(env, "a")
    await traffic_both(env, 20)
    await env.finish()


@cocotb.test()
async def retry_limit_written_down(dut):
    """Every protocol flit of a dropped, so its replay timer retries the oldest flit. RETRY_LIMIT
    written from 15 to 2 after three retries raises the link reset with RETRY_LIMIT at the next
    retry."""
    env = await setup(dut)
    await env.bring_up()
    timer = 300
    await env.csr_write("a", R_REPLAY_TIMER, timer)
    await env.csr_write("a", R_RETRY_LIMIT, 15)
    await clear_status(env, "a")
    state = {"on": True}
    env.link.drop_when("a", lambda record: state["on"] and record.flit.ftype == codec.FT_PROT)
    marks = before_fault(env)
    mark = env.now("a")
    env.req["a"].write(env.remote("a", 0x64000), full_row(random.Random(env.rng.getrandbits(32))), awid=3)

    def replays():
        sent = [r for r in env.link.tx_log["a"] if r.cycle > mark and r.flit.ftype == codec.FT_PROT]
        first = next((r for r in sent if not r.flit.replayed), None)
        return [r.cycle for r in sent if first and r.flit.replayed and r.flit.seq == first.flit.seq]
    # the first replay and three retries
    await wait_for(env, lambda: len(replays()) >= 4, 6 * (timer + 40), "four replays of the oldest flit")
    await env.csr_write("a", R_RETRY_LIMIT, 2)
    written = env.now("a")
    await env.cycles(3 * (timer + 40), "a")
    resets = env.link_resets["a"][marks["a"]:]
    _, uncor = await expect_status(env, "a")
    env.log.info(f"a: oldest flit replayed at {replays()}, RETRY_LIMIT 2 written at {written}, link resets "
                 f"{resets}, uncorrectable status {uncor:#x}")
    if not resets or not uncor & 1:
        env.error(f"a: no RETRY_LIMIT link reset within {3 * (timer + 40)} cycles of RETRY_LIMIT written "
                  f"below the running retry count")
        await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET)
    state["on"] = False
    await back_up(env, marks)
    await clear_status(env, "a")
    await clear_status(env, "b")
    await traffic_both(env, 20)
    await env.finish()


async def hold_written(env, first, second, at):
    """LINK_HOLD first on both sides, LINK_EN set, LINK_HOLD second written at cycle at of the hold.
    Returns the cycles from LINK_EN to the first init flit of each side."""
    for side in SIDES:
        await env.program_windows(side)
    env.fill_memory()
    await env.csr_write("a", R_AGENT, gsl_env.AGENT["a"] | gsl_env.AGENT["b"] << 16)
    for side in SIDES:
        await env.csr_write(side, R_LINK_HOLD, first)
    enabled = {}
    for side in SIDES:
        await env.csr_write(side, R_CTRL, CTRL_LINK_EN | (CTRL_ROOT if side == "a" else 0))
        enabled[side] = env.enable_cycle[side]
    while env.now("b") < enabled["b"] + at:
        await env.cycles(1, "b")
    for side in SIDES:
        await env.csr_write(side, R_LINK_HOLD, second)
    await env.cycles(max(first, second) + 400)
    starts = {}
    for side in SIDES:
        cycle = next((r.cycle for r in env.link.tx_log[side] if r.flit.ftype == codec.FT_INIT), None)
        starts[side] = None if cycle is None else cycle - enabled[side]
    env.log.info(f"LINK_HOLD {first}, then {second} at cycle {at} of the hold: first init flit {starts} cycles "
                 f"after LINK_EN")
    return starts


@cocotb.test()
async def link_hold_written_down(dut):
    """LINK_HOLD lowered from 3,000 to 300 when the link has been enabled and up for 600 cycles:
    DOWN is left at once, and the link comes up."""
    env = await setup(dut)
    starts = await hold_written(env, 3000, 300, 600)
    for side in SIDES:
        if starts[side] is None or not 600 <= starts[side] <= 700:
            env.error(f"{side}: first init flit {starts[side]} cycles after LINK_EN, expected soon after "
                      f"LINK_HOLD was lowered below the cycles already held")
            await env.csr_write(side, R_CTRL, CTRL_ROOT if side == "a" else 0)
            await env.cycles(20, side)
            await env.csr_write(side, R_CTRL, CTRL_LINK_EN | (CTRL_ROOT if side == "a" else 0))
    for side in SIDES:
        await env.wait_active(side)
        env.link_state[side] = LINK_ACTIVE
    await traffic_both(env, 20)
    await env.finish()


@cocotb.test()
async def link_hold_written_up(dut):
    """LINK_HOLD raised from 300 to 2,000 after 100 cycles of the hold: DOWN is left only after
    2,000 cycles."""
    env = await setup(dut)
    starts = await hold_written(env, 300, 2000, 100)
    for side in SIDES:
        if starts[side] is None or not 2000 <= starts[side] <= 2100:
            env.error(f"{side}: first init flit {starts[side]} cycles after LINK_EN, expected just after the "
                      f"raised LINK_HOLD of 2,000")
    for side in SIDES:
        await env.wait_active(side)
        env.link_state[side] = LINK_ACTIVE
    await traffic_both(env, 20)
    await env.finish()


@cocotb.test()
async def nak_timer_written(dut):
    """b discards after a corrupted idle flit of a, with a at rest. NAK_TIMER lowered from 1,024
    to 100 after 300 cycles of discard repeats the NAK at once; raised from 200 to 1,500 after
    100 cycles, the NAK is repeated only after 1,500."""
    env = await setup(dut)
    await env.bring_up()
    await env.cycles(300)
    rng = random.Random(env.rng.getrandbits(32))
    state = {"armed": False, "hit": None}

    def select(record):
        if state["armed"] and record.flit.ftype == codec.FT_IDLE:
            state["armed"] = False
            state["hit"] = record.cycle
            return True
        return False
    env.link.corrupt_when("a", select)
    for trial, (first, second, at, low, high) in enumerate(((1024, 100, 300, 300, 430), (200, 1500, 100, 1500, 1560))):
        await env.csr_write("b", R_NAK_TIMER, first)
        state["armed"] = True
        await wait_for(env, lambda: not state["armed"], 2000, "an idle flit of a")
        naks = lambda: [r.cycle for r in env.link.tx_log["b"] if r.cycle > state["hit"] and r.flit.nak]
        await wait_for(env, lambda: naks(), 200, "b's NAK", side="b")
        start = naks()[0]
        while env.now("b") < start + at:
            await env.cycles(1, "b")
        await env.csr_write("b", R_NAK_TIMER, second)
        await env.cycles(high + 100 - at, "b")
        repeats = [cycle - start for cycle in naks()[1:]]
        env.log.info(f"b: NAK_TIMER {first}, then {second} at cycle {at} of the discard: NAKs repeated "
                     f"{repeats[:4]} cycles after the first")
        if not repeats or not low <= repeats[0] <= high:
            env.error(f"b: first repeated NAK {repeats[:1]} cycles after the first, NAK_TIMER written from "
                      f"{first} to {second} at cycle {at}, expected {low} to {high}")
            await env.cycles(2500, "b")
            env.log.info(f"b: NAKs repeated {[cycle - start for cycle in naks()[1:]][:4]} cycles after the first, "
                         f"watched for {env.now('b') - start} cycles")
        # a write from a ends the discard
        env.req["a"].write(env.remote("a", 0x65000 + 0x100 * trial), full_row(rng), awid=1)
        await env.drain()
        await env.cycles(300)
    env.link.corrupt_when("a", None)
    await env.csr_write("b", R_NAK_TIMER, 1024)
    await clear_status(env, "b")
    await traffic_both(env, 20)
    await env.finish()


@cocotb.test()
async def replay_timer_written(dut):
    """Every protocol flit of a dropped. REPLAY_TIMER lowered from 3,000 to 300 when the oldest
    flit has waited 1,000 cycles starts its replay at once; raised from 300 to 2,000 100 cycles
    after that replay, the next one waits for 2,000."""
    env = await setup(dut)
    await env.bring_up()
    await env.csr_write("a", R_REPLAY_TIMER, 3000)
    await env.csr_write("a", R_RETRY_LIMIT, 15)
    state = {"on": True}
    env.link.drop_when("a", lambda record: state["on"] and record.flit.ftype == codec.FT_PROT)
    marks = before_fault(env)
    mark = env.now("a")
    env.req["a"].write(env.remote("a", 0x66000), full_row(random.Random(env.rng.getrandbits(32))), awid=3)

    def sends():
        sent = [r for r in env.link.tx_log["a"] if r.cycle > mark and r.flit.ftype == codec.FT_PROT]
        first = next((r for r in sent if not r.flit.replayed), None)
        return [r.cycle for r in sent if first and r.flit.seq == first.flit.seq]
    await wait_for(env, lambda: sends(), 200, "the write's first flit")
    first = sends()[0]
    while env.now("a") < first + 1000:
        await env.cycles(1, "a")
    await env.csr_write("a", R_REPLAY_TIMER, 300)
    written = env.now("a")
    await wait_for(env, lambda: len(sends()) >= 2, 3000, "a replay of the oldest flit")
    replay = sends()[1]
    while env.now("a") < replay + 100:
        await env.cycles(1, "a")
    await env.csr_write("a", R_REPLAY_TIMER, 2000)
    await wait_for(env, lambda: len(sends()) >= 3, 4000, "a second replay of the oldest flit")
    again = sends()[2]
    env.log.info(f"a: oldest flit first sent at {first}, REPLAY_TIMER 300 written at {written}, replayed at "
                 f"{replay}, REPLAY_TIMER 2000 written at {replay + 100}, replayed again at {again}")
    if not replay - written <= 60:
        env.error(f"a: replay {replay - written} cycles after REPLAY_TIMER was lowered below the wait")
    if not 2000 + 21 - 10 <= again - replay <= 2000 + 21 + 40:
        env.error(f"a: second replay {again - replay} cycles after the first, REPLAY_TIMER raised to 2,000")
    state["on"] = False
    await env.cycles(3000)
    resets = env.link_resets["a"][marks["a"]:]
    if resets:
        env.error(f"a: link reset at {resets}")
    env.fuzzy["a"] = False
    await env.csr_write("a", R_REPLAY_TIMER, 2048)
    await clear_status(env, "a")
    await clear_status(env, "b")
    await traffic_both(env, 20)
    await env.finish()


@cocotb.test()
async def tsync_k_written_down(dut):
    """K lowered from 12 to 8 (J = 0) 1,000 cycles after a request: the next request follows
    within the new interval of 256 cycles."""
    env = await setup(dut)
    await env.bring_up()
    log = tsync_log(env)
    await env.csr_write("b", R_TSYNC_CFG, 12 | TSYNC_EN)
    await wait_for(env, lambda: len(log["req"]) >= 2, 3 * 4096, "two requests", side="b")
    last = log["req"][-1][0]
    while env.now("b") < last + 1000:
        await env.cycles(1, "b")
    mark = len(log["req"])
    await env.csr_write("b", R_TSYNC_CFG, 8 | TSYNC_EN)
    written = env.now("b")
    await env.cycles(2000, "b")
    await env.csr_write("b", R_TSYNC_CFG, 8)
    after = [cycle - written for cycle, _ in log["req"][mark:]]
    env.log.info(f"b: K lowered to 8 at cycle {written}: requests {after[:6]} cycles later")
    if not after or after[0] > 256 + TICK_SLACK:
        env.error(f"b: first request {after[:1]} cycles after K was lowered to 8, expected within "
                  f"{256 + TICK_SLACK}")
    await env.cycles(400)
    await traffic_both(env, 10)
    await env.finish()


@cocotb.test()
async def reset_quar_written_during(dut):
    """Twelve tags outstanding at a link reset with RESET_QUAR 32 (8,192 cycles), and RESET_QUAR
    written to 4 (1,024 cycles) 3,000 cycles after the reset. With every other tag held by a read at
    b's memory, those tags stay out of use for at least 1,024 cycles and are all back within the
    2,400 cycles that reset_quarantine_tags allows after the end of the 8,192."""
    env = await setup(dut, scripted=("b",))
    await env.bring_up()
    await env.csr_write("a", R_RESET_QUAR, 32)
    tags = TagLog(env, "a")
    read_if = env.slave["b"].read_if
    held = [(0x67000 >> 8) + index for index in range(12)]
    read_if.hold_rows.update(held)
    for index, row in enumerate(held):
        env.req["a"].read(env.remote("a", row << 8), length=1, arid=index % 4)
    while len(read_if.parked) < len(held):
        await env.cycles(8)
    out = tags.tags_of(set(held))
    marks = before_fault(env)
    await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET)
    await back_up(env, marks)
    reset_cycle = env.link_resets["a"][marks["a"]]
    for row in held:
        read_if.release(row)
    await env.cycles(200)
    start = len(tags.sent)

    fresh = [(0x68000 >> 8) + index for index in range(env.tags)]
    read_if.hold_rows.update(fresh)
    for index, row in enumerate(fresh):
        env.req["a"].read(env.remote("a", row << 8), length=1, arid=4 + index % 4)
    while env.now("a") < reset_cycle + 3000:
        await env.cycles(8)
    before = len(read_if.parked)
    await env.csr_write("a", R_RESET_QUAR, 4)
    written = env.now("a")
    end = reset_cycle + 32 * 256
    while len(read_if.parked) < env.tags and env.now("a") < end + 2400:
        await env.cycles(8)
    back = env.now("a")
    env.log.info(f"a: link reset at {reset_cycle}, {before} of {env.tags} reads taken when RESET_QUAR 4 was "
                 f"written at {written}, all {len(read_if.parked)} by cycle {back}, {back - reset_cycle} cycles "
                 f"after the reset")
    if before > env.tags - len(out):
        env.error(f"a: {before} reads taken within 3,000 cycles of the link reset, {env.tags - len(out)} tags free")
    if len(read_if.parked) != env.tags:
        env.error(f"a: {len(read_if.parked)} of {env.tags} reads taken 2,400 cycles after the 8,192-cycle quarantine")
    for cycle, tag, _ in tags.sent[start:]:
        if tag in out and cycle - reset_cycle < 4 * 256:
            env.error(f"a: tag {tag:#x} used again at cycle {cycle}, within 1,024 cycles of the link reset")
    for row in fresh:
        read_if.release(row)
    await env.drain()
    await traffic_both(env, 20)
    await env.finish()


# AGENT WRITTEN WHILE IN USE

NEW_LOCAL = 0x1E6


@cocotb.test()
async def agent_written_in_active(dut):
    """a is root and ACTIVE with traffic both ways when AGENT.LOCAL is written three times, the
    last with 0x1E6. Every request and completion keeps the ID in use, and STATUS.AGENT_ID with it,
    until a link reset. After the bring-up that follows, the written ID is in use everywhere."""
    agent = gsl_env.AGENT
    saved = dict(agent)
    env = await setup(dut, link_hold=300)
    await env.bring_up()
    first = agent["a"]
    task = cocotb.start_soon(traffic_both(env, 80))
    for value in (0x2B4, 0x0C3, NEW_LOCAL):
        await env.cycles(150, "a")
        await env.csr_write("a", R_AGENT, value | agent["b"] << 16)
        for _ in range(3):
            status = await env.csr_read("a", R_STATUS)
            if status >> 4 & 0x3FF != first:
                env.error(f"a: STATUS.AGENT_ID {status >> 4 & 0x3FF:#x} after AGENT.LOCAL was written with "
                          f"{value:#x} in ACTIVE, expected {first:#x} until the next bring-up")
                break
            await env.cycles(40, "a")
    await task
    await env.drain()
    check_header_agents(env, 0)
    if await env.csr_read("a", R_AGENT) != NEW_LOCAL | agent["b"] << 16:
        env.error("a: AGENT does not read back the value written")

    # the written ID from the next bring-up on
    marks = before_fault(env)
    mark = {side: env.now(side) for side in SIDES}
    await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET)
    agent["a"] = NEW_LOCAL
    try:
        await back_up(env, marks)
        status = await env.csr_read("a", R_STATUS)
        if status >> 4 & 0x3FF != NEW_LOCAL:
            env.error(f"a: STATUS.AGENT_ID {status >> 4 & 0x3FF:#x} after the bring-up, expected {NEW_LOCAL:#x}")
        vec0, _ = cap_vectors(env, "a", 1024)
        got = await env.csr_read("b", R_PEER_CAP0_LO)
        if got != vec0:
            env.error(f"b: PEER_CAP0_LO {got:#x} after the bring-up, expected {vec0:#x}")
        await traffic_both(env, 30)
        await env.drain()
        check_header_agents(env, mark)
        await env.finish()
    finally:
        agent.update(saved)


# POISONED HANDSHAKE MESSAGES

T_MGT_RETRY = 65536
# slot alignment of a repeated request on pcs_tx
RETRY_SLACK = 64
# from a dropped handshake message to the end of its handshake, beyond one retry interval
HANDSHAKE_BOUND = T_MGT_RETRY + 4000


def poison(env, sender, mtype, index=None):
    """Sets the poisoned bit of the first such management message of the sender on the wire.
    Returns the list that receives its flit record."""
    hits = []

    def mutate(record):
        flit = record.flit
        if hits or flit.ftype != codec.FT_PROT or flit.replayed:
            return None
        for message in record.messages:
            if message.op == codec.OP_MGT and message["mtype"] == mtype and index in (None, message["index"]):
                changed = codec.flit_from_bytes(flit.to_bytes())
                changed.units[message.first_unit] |= 1 << 14
                hits.append(record)
                env.log.info(f"{sender}: poisoned management type {mtype:#x} index {message['index']} in flit "
                             f"{flit.seq}, cycle {record.cycle}")
                return changed.reseal()
        return None
    chain(env, sender, mutate)
    return hits


def arrival(env, receiver, hits):
    found = [r.cycle for r in env.link.rx_log[receiver] if hits and r.tx is hits[0] and r.good]
    return found[0] if found else None


async def active_within(env, side, start, bound, what):
    while env.now(side) - start <= bound:
        if await env.link_state_of(side) == LINK_ACTIVE:
            return env.now(side) - start
        await env.cycles(16, side)
    env.error(f"{side}: not ACTIVE {bound} cycles after {what}")
    return None


def copies(env, side, mtype, after, index=None):
    """First-beat cycles of the side's requests of one type on pcs_tx since a cycle."""
    return [r.cycle for r in env.link.tx_log[side] if r.cycle > after and r.flit.ftype == codec.FT_PROT
            and not r.flit.replayed for m in r.messages if m.op == codec.OP_MGT and m["mtype"] == mtype
            and index in (None, m["index"])]


def check_retry(env, side, sent, what):
    gaps = [later - earlier for earlier, later in zip(sent, sent[1:])]
    env.log.info(f"{side}: {what} on pcs_tx at {sent}, gaps {gaps}")
    if len(sent) != 2 or not T_MGT_RETRY <= gaps[0] <= T_MGT_RETRY + RETRY_SLACK:
        env.error(f"{side}: {what} sent at {sent}, expected once more {T_MGT_RETRY} to "
                  f"{T_MGT_RETRY + RETRY_SLACK} cycles after the first")


async def poison_logged(env, side, before, want=1):
    count = await env.csr_read(side, R_CNT["MGT_POISON"])
    if (count - before) % (1 << 32) != want:
        env.error(f"{side}: CNT_MGT_POISON rose by {(count - before) % (1 << 32)}, expected {want}")
    await expect_status(env, side, uncor=0, cor_has=(gsl_env.ERRC_MGT_POISON,))


async def recover(env):
    """A link reset written on a after a handshake that did not finish, so the next stage can run."""
    marks = before_fault(env)
    await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET)
    await back_up(env, marks)


@cocotb.test()
async def poisoned_capability_messages(dut):
    """Bring-up with b's CAP_RSP 1 poisoned on the wire, then, after a link reset, with a's CAP_REQ 0
    poisoned. The receiver logs MGT_POISON, and both sides reach ACTIVE without software, with the
    peer's vectors read, after a repeats its request once T_MGT_RETRY cycles later. A stage that
    does not finish is written down and ended by a link reset."""
    env = await setup(dut, link_hold=300, watchdog=500000)
    for side in SIDES:
        await env.program_windows(side)
    env.fill_memory()
    for stage, (sender, mtype, index) in enumerate((("b", codec.MT_CAP_RSP, 1), ("a", codec.MT_CAP_REQ, 0))):
        receiver = PEER[sender]
        name = f"{'CAP_RSP' if mtype == codec.MT_CAP_RSP else 'CAP_REQ'} {index}"
        asked = 1 if stage == 0 else 0
        before = await env.csr_read(receiver, R_CNT["MGT_POISON"])
        resets = {side: await env.csr_read(side, R_CNT["LINK_RESET"]) for side in SIDES}
        hits = poison(env, sender, mtype, index)
        mark = env.now("a")
        if stage:
            marks = before_fault(env)
            await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET)
            await wait_for(env, lambda: len(env.link_resets["b"]) > marks["b"], 4000, "the link reset of b")
        else:
            await env.enable_link(windows=False, fill=False)
        await wait_for(env, lambda: hits and arrival(env, receiver, hits) is not None, 20000, f"the poisoned {name}")
        start = arrival(env, receiver, hits)
        finished = True
        for side in SIDES:
            took = await active_within(env, side, start, HANDSHAKE_BOUND, f"the poisoned {name}")
            env.log.info(f"{side}: ACTIVE {took} cycles after the poisoned {name} reached {receiver}")
            finished = finished and took is not None
        await poison_logged(env, receiver, before)
        if not finished:
            await recover(env)
            continue
        for side in SIDES:
            env.link_state[side] = LINK_ACTIVE
        check_retry(env, "a", copies(env, "a", codec.MT_CAP_REQ, mark, asked), f"CAP_REQ {asked}")
        for side in SIDES:
            vec0, vec1 = cap_vectors(env, PEER[side], 1024)
            got = [await env.csr_read(side, addr) for addr in (R_PEER_CAP0_LO, R_PEER_CAP1_LO)]
            if got[0] != vec0 or got[1] & ~3 != vec1:
                env.error(f"{side}: PEER_CAP0_LO, PEER_CAP1_LO {[hex(v) for v in got]} after the poisoned {name}, "
                          f"expected {vec0:#x}, {vec1:#x} in bits other than 1:0")
            status = await env.csr_read(side, R_STATUS)
            if status >> 4 & 0x3FF != gsl_env.AGENT[side]:
                env.error(f"{side}: STATUS.AGENT_ID {status >> 4 & 0x3FF:#x} after the poisoned {name}")
            await expect_counter_delta(env, side, "LINK_RESET", resets[side], stage)
        env.fuzzy["a"] = env.fuzzy["b"] = False
        await traffic_both(env, 20)
        await env.drain()
    await env.finish()


@cocotb.test()
async def poisoned_rstprep_messages(dut):
    """CTRL.RSTPREP written on a in ACTIVE, first with b's RSTPREP_RSP poisoned on the wire, then
    with a's RSTPREP_REQ poisoned. The receiver logs MGT_POISON, and the handshake finishes without
    software: a repeats its request once T_MGT_RETRY cycles later, each side takes one link reset
    and both come back to ACTIVE. A stage that does not finish is written down and ended by a link
    reset."""
    env = await setup(dut, link_hold=300, watchdog=500000)
    await env.bring_up()
    for sender, mtype in (("b", codec.MT_RSTPREP_RSP), ("a", codec.MT_RSTPREP_REQ)):
        receiver = PEER[sender]
        name = "RSTPREP_RSP" if mtype == codec.MT_RSTPREP_RSP else "RSTPREP_REQ"
        await traffic_both(env, 20)
        await env.drain()
        await env.cycles(200)
        for side in SIDES:
            await clear_status(env, side)
        resets = {side: await env.csr_read(side, R_CNT["LINK_RESET"]) for side in SIDES}
        before = await env.csr_read(receiver, R_CNT["MGT_POISON"])
        hits = poison(env, sender, mtype)
        mark = env.now("a")
        marks = before_fault(env)
        await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_RSTPREP)
        for side in SIDES:
            env.link_state[side] = LINK_RSTPREP
        await wait_for(env, lambda: hits and arrival(env, receiver, hits) is not None, 4000, f"the poisoned {name}")
        start = arrival(env, receiver, hits)
        try:
            await back_up(env, marks, limit=HANDSHAKE_BOUND)
        except AssertionError as failure:
            states = {side: await env.link_state_of(side) for side in SIDES}
            rx = {side: (await env.csr_read(side, R_STATUS)) >> 3 & 1 for side in SIDES}
            env.error(f"reset-prepare with a poisoned {name}: {failure}; link states {states}, RSTPREP_RX {rx}")
            await poison_logged(env, receiver, before)
            await recover(env)
            continue
        took = {side: env.link_resets[side][marks[side]] - start for side in SIDES}
        env.log.info(f"link resets {took} cycles after the poisoned {name} reached {receiver}")
        check_retry(env, "a", copies(env, "a", codec.MT_RSTPREP_REQ, mark), "RSTPREP_REQ")
        await poison_logged(env, receiver, before)

        # b takes its link reset on a's init flits, so it records PEER_RESET
        for side in SIDES:
            want = 1 << ERRC_PEER_RESET if side == "b" else 0
            if side == receiver:
                want |= 1 << gsl_env.ERRC_MGT_POISON
            await expect_status(env, side, cor=want, uncor=0)
            await expect_counter_delta(env, side, "LINK_RESET", resets[side], 1)
    await traffic_both(env, 20)
    await env.finish()


# RESET-PREPARE REQUEST IN CAP

@cocotb.test()
async def rstprep_req_in_cap(dut):
    """Both sides in CAP. Every CAP_REQ 1 of a reaches b as an unknown management type until b has
    sent its RSTPREP_REQ, so a's answer comes late. b reads a's vectors, enters ACTIVE and writes
    CTRL.RSTPREP at once, and its RSTPREP_REQ reaches a in CAP. a sets RSTPREP_RX, goes from CAP to
    RSTPREP, sends RSTPREP_RSP with no tag outstanding, and both sides finish the reset-prepare."""
    env = await setup(dut, link_hold=300, delay=100)
    for side in SIDES:
        await env.program_windows(side)
    env.fill_memory()
    asked = []
    withheld = []

    def withhold(record):
        flit = record.flit
        if asked or flit.ftype != codec.FT_PROT or flit.replayed:
            return None
        for message in record.messages:
            if message.op == codec.OP_MGT and message["mtype"] == codec.MT_CAP_REQ and message["index"] == 1:
                changed = codec.flit_from_bytes(flit.to_bytes())
                changed.units[message.first_unit] = codec.encode_mgt(0x7E, index=1)[0]
                withheld.append(record.cycle)
                return changed.reseal()
        return None

    def watch(record):
        if record.side == "b" and carries(record, codec.MT_RSTPREP_REQ):
            asked.append(record)
    chain(env, "a", withhold)
    env.link.tx_listeners.append(watch)

    async def start_rstprep():
        while await env.link_state_of("b") != LINK_ACTIVE:
            pass
        await env.csr_write("b", R_CTRL, CTRL_LINK_EN | CTRL_RSTPREP)
    marks = {side: len(env.link_resets[side]) for side in SIDES}
    starter = cocotb.start_soon(start_rstprep())
    await env.enable_link(windows=False, fill=False)

    # a's link states until its link reset
    states = []
    rx_seen = False
    limit = env.now("a") + 30000
    while len(env.link_resets["a"]) <= marks["a"] and env.now("a") < limit:
        status = await env.csr_read("a", R_STATUS)
        if not states or states[-1] != status & 7:
            states.append(status & 7)
        if status >> 3 & 1:
            rx_seen = True
    await starter
    names = {0: "DOWN", 1: "INIT", 2: "BOOT", 3: "CAP", 4: "ACTIVE", 5: "RSTPREP"}
    env.log.info(f"a: link states {[names.get(s, s) for s in states]}, CAP_REQ 1 withheld at {withheld}, "
                 f"b's RSTPREP_REQ at {[r.cycle for r in asked]}")
    if not asked:
        env.error("b: no RSTPREP_REQ sent")
    else:
        got = [r.cycle for r in env.link.rx_log["a"] if r.tx is asked[0] and r.accepted]
        if not withheld or not got:
            env.error("a: the RSTPREP_REQ did not arrive in CAP")
    if LINK_RSTPREP not in states or 3 not in states or states.index(LINK_RSTPREP) < states.index(3) or \
            LINK_ACTIVE in states[states.index(3):states.index(LINK_RSTPREP)]:
        env.error(f"a: link states {[names.get(s, s) for s in states]}, expected CAP then RSTPREP")
    if not rx_seen:
        env.error("a: STATUS.RSTPREP_RX never set")
    answers = [r.cycle for r in env.link.tx_log["a"] if carries(r, codec.MT_RSTPREP_RSP)]
    if not answers:
        env.error("a: no RSTPREP_RSP sent")
    if len(env.link_resets["a"]) <= marks["a"]:
        env.error(f"a: no link reset within 30000 cycles, link state {await env.link_state_of('a')}, "
                  f"b's {await env.link_state_of('b')}")
    else:
        await back_up(env, marks)
        for side in SIDES:
            await expect_counter(env, side, "LINK_RESET", 1)
            await expect_status(env, side, uncor=0)
        await traffic_both(env, 20)
    await env.finish()


# RESET-PREPARE REQUEST IN RSTPREP

@cocotb.test()
async def rstprep_req_in_rstprep(dut):
    """b writes CTRL.RSTPREP with two reads held at a's memory, and a writes it 40 cycles later,
    before b's RSTPREP_REQ reaches it. a's RSTPREP_REQ reaches b in RSTPREP, and a copy of it comes
    with the completion of the first read. b sets RSTPREP_RX and sends one RSTPREP_RSP, once the
    second read has completed, and each side takes one link reset."""
    env = await setup(dut, link_hold=300, delay=100, scripted=("a",))
    await env.bring_up()
    await traffic_both(env, 20)
    await env.drain()
    for side in SIDES:
        await clear_status(env, side)
    resets = {side: await env.csr_read(side, R_CNT["LINK_RESET"]) for side in SIDES}
    rows = (0x4C400, 0x4C500)
    for arid, row in enumerate(rows, 2):
        env.slave["a"].read_if.hold_rows.add(row >> 8)
        env.req["b"].read(env.remote("b", row), length=1, arid=arid)
    await env.cycles(300, "b")
    held = [env.r_expect["b"][arid][-1] for arid in (2, 3)]
    injector = Injector(env, "a", spacing=0)
    marks = before_fault(env)
    mark = {side: env.now(side) for side in SIDES}

    async def start(side, wait):
        await env.cycles(wait, side)
        await env.csr_write(side, R_CTRL, CTRL_LINK_EN | (CTRL_ROOT if side == "a" else 0) | CTRL_RSTPREP)
    tasks = [cocotb.start_soon(start("b", 0)), cocotb.start_soon(start("a", 40))]
    for task in tasks:
        await task
    for side in SIDES:
        env.link_state[side] = LINK_RSTPREP

    def requests():
        return [r for r in env.link.tx_log["a"] if r.cycle > mark["a"] and carries(r, codec.MT_RSTPREP_REQ)]
    await wait_for(env, lambda: requests(), 2000, "a's RSTPREP_REQ")
    first = requests()[0]
    await wait_for(env, lambda: any(r.tx is first for r in env.link.rx_log["b"]), 2000, "a's RSTPREP_REQ at b",
                   side="b")
    reached = [r.cycle for r in env.link.rx_log["b"] if r.tx is first][0]
    await env.cycles(400, "b")

    # b waits for its reads
    status = await env.csr_read("b", R_STATUS)
    env.log.info(f"b: CTRL.RSTPREP from {mark['b']}, a's RSTPREP_REQ reached b at {reached}, STATUS {status:#x}")
    if status & 7 != LINK_RSTPREP or not status >> 3 & 1:
        env.error(f"b: STATUS {status:#x} after a's RSTPREP_REQ reached it in RSTPREP, expected RSTPREP and "
                  f"RSTPREP_RX")

    # the copy arrives while the answer waits for the second read
    copy = injector.send(codec.encode_mgt(codec.MT_RSTPREP_REQ), frees={"mgt": 1}, select=no_management)
    released = [env.now("b")]
    env.slave["a"].read_if.release(rows[0] >> 8)
    await wait_for(env, lambda: copy.done, 2000, "the copy of a's RSTPREP_REQ", side="a")
    await env.cycles(400, "b")
    answered = [r.cycle for r in env.link.tx_log["b"] if r.cycle > mark["b"] and carries(r, codec.MT_RSTPREP_RSP)]
    if answered:
        env.error(f"b: RSTPREP_RSP sent at {answered} with a read outstanding")
    released.append(env.now("b"))
    env.slave["a"].read_if.release(rows[1] >> 8)
    await back_up(env, marks)

    # one answer, after the last read's completion
    reset = env.link_resets["b"][marks["b"]]
    answered = [r.cycle for r in env.link.tx_log["b"] if mark["b"] < r.cycle <= reset
                and carries(r, codec.MT_RSTPREP_RSP)]
    completed = [r.cycle for r in env.link.rx_log["b"] if r.cycle > released[1] and r.accepted
                 and any(m.op == codec.OP_CPL_D for m in r.messages)]
    env.log.info(f"b: reads released at {released}, the copy of a's RSTPREP_REQ in a's flit at {copy.done}, "
                 f"the last CPL_D at {completed[:1]}, RSTPREP_RSP at {answered}, link reset at {reset}")
    if len(answered) != 1 or not completed or answered[0] <= completed[0]:
        env.error(f"b: RSTPREP_RSP sent at {answered}, expected once after the last CPL_D at {completed[:1]}")
    for txn in held:
        if not txn.done or txn.status != gsl_env.ST_OKAY:
            env.error(f"b: the held read of {txn.addr:#x} ended "
                      f"{'with status ' + str(txn.status) if txn.done else 'never'}, expected OKAY")
    for side in SIDES:
        await expect_counter_delta(env, side, "LINK_RESET", resets[side], 1)
        await expect_status(env, side, cor=0, uncor=0)
    await traffic_both(env, 20)
    await env.finish()
