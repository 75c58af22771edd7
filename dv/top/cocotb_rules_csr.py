import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import gsl_codec as codec
from gsl_apb import WAIT_STATES, ApbPort, ApbResult
from gsl_env import (
    CTRL_LINK_EN, ERRC_BAD_FLIT, ERRC_PEER_RESET, ERRC_REPLAY, ERRC_TIMEOUT, R_CTRL, R_QUAR_THRESH, R_TAG_TIMEOUT,
    WINDOWS,
)
from gsl_model import LINK_ACTIVE, LINK_DOWN
from gsl_regmodel import RO, RW, W1C, W1P, WC, WINDOW_DATA, WINDOW_ENTRY
from gsl_atomicmodel import ATOP_LOAD
from cocotb_errors import (
    ERRU_LINK_DOWN, ERRU_QUARANTINE, FIRST_VALID, back_up, before_fault, clear_status, full_row, traffic_both,
)
from cocotb_regs import check_reset_values, setup as bench_setup
from cocotb_top import atomic_beat
from gsl_traffic import Traffic

SIDES = ("a", "b")
STROBES = range(16)
IRQ_SLACK = 2
# counts allowed between a clear and the next read, for keep-alive idle flits and credit waits
COUNTING = {"CNT_FLIT_TX": 2, "CNT_FLIT_RX": 2, "CNT_CREDIT_STALL": 8}


class ProtPort(ApbPort):
    """The pin-level APB requester with a chosen pprot."""

    prot = 0

    async def access(self, addr, write=False, data=0, strobe=0xF, aligned=True):
        if not aligned:
            await RisingEdge(self.clk)
        self.psel.value = 1
        self.penable.value = 0
        self.pwrite.value = int(write)
        self.paddr.value = addr
        self.pwdata.value = data if write else 0
        self.pstrb.value = strobe if write else 0
        self.pprot.value = self.prot
        await RisingEdge(self.clk)
        self.penable.value = 1
        waits = 0
        while True:
            await ReadOnly()
            ready = self.pready.value
            if ready.is_resolvable and int(ready):
                result = ApbResult(int(self.prdata.value) if not write else 0, int(self.pslverr.value), waits)
                break
            waits += 1
            if waits > self.limit:
                raise AssertionError(f"APB {addr:#x}: no pready within {self.limit} access cycles")
            await RisingEdge(self.clk)
        await RisingEdge(self.clk)
        self.idle()
        self.pprot.value = 0
        self.accesses += 1
        if waits != WAIT_STATES:
            self.errors.append(f"APB {'write' if write else 'read'} {addr:#x} pprot {self.prot}: pready after "
                               f"{waits} wait states, expected {WAIT_STATES}")
        return result


async def setup(dut, **kwargs):
    env, bench = await bench_setup(dut, **kwargs)
    for side in SIDES:
        bench.apb[side] = ProtPort(env.dut, f"{side}_s_apb", env.ports[side].clk)
        bench.apb[side].idle()
    await bench.align("a")
    return env, bench


def finish_bench(env, bench):
    bench.finish()
    env.watchdog.stop()
    if env.errors:
        raise AssertionError(f"{len(env.errors)} errors, first: {env.errors[0]}")


def level(env, side, name):
    value = getattr(env.dut, f"{side}_{name}").value
    return int(value) if value.is_resolvable else None


async def irq_is(env, bench, side, want, when):
    await env.cycles(IRQ_SLACK, side)
    await ReadOnly()
    got = level(env, side, "irq")
    await RisingEdge(env.ports[side].clk)
    if got != want:
        bench.error(f"{side}: irq is {got} {when}, expected {want}")


def walking(exclude=0):
    values = [0xFFFFFFFF, 0]
    values += [1 << bit for bit in range(32)]
    values += [0xFFFFFFFF ^ 1 << bit for bit in range(32)]
    return [value & ~exclude for value in values]


def fixed_registers(model):
    """Registers without an RW field, which hold their reset value at rest with the link down."""
    return [register for offset, register in sorted(model.registers.items())
            if not register.mask(RW) and register.name != "TB_FRAC"]


def rw_registers(model):
    return [register for offset, register in sorted(model.registers.items())
            if register.mask(RW) and register.name not in WINDOW_ENTRY]


def unmapped_edges(model):
    """First and last word of every run of word addresses without a register."""
    edges = []
    previous = True
    for offset in range(0, 0x1000, 4):
        mapped = model.mapped(offset)
        if not mapped and previous:
            edges.append(offset)
        if not mapped and (offset + 4 >= 0x1000 or model.mapped(offset + 4)) and offset not in edges:
            edges.append(offset)
        previous = mapped
    return edges


# RW FIELDS

@cocotb.test()
async def rw_walking_bits(dut):
    """Every RW register written with all ones, all zeros, a walking one and a walking zero, each
    read back in the next access with unlisted bits zero, then window entries the same way."""
    env, bench = await setup(dut)
    side = "a"
    model = bench.model[side]
    registers = rw_registers(model)
    for register in registers:
        # W1P bits are left out, so no link reset or reset-prepare is asked for
        for value in walking(register.mask(W1P)):
            await bench.write(side, register.offset, value)
            await bench.read(side, register.offset)
        await bench.write(side, register.offset, register.reset_value(bench.build))

    # a write, a write to another register, then both reads, all back to back
    rng = bench.rng
    for first, second in zip(registers, registers[1:] + registers[:1]):
        one = rng.getrandbits(32) & ~first.mask(W1P)
        two = rng.getrandbits(32) & ~second.mask(W1P)
        await bench.write(side, first.offset, one)
        await bench.write(side, second.offset, two)
        await bench.read(side, first.offset)
        await bench.read(side, second.offset)
        await bench.read(side, first.offset)
    for register in registers:
        await bench.write(side, register.offset, register.reset_value(bench.build))

    # window entries through the staging registers
    for index in (0, bench.build.windows - 1):
        await bench.write(side, model.offset("WIN_INDEX"), index)
        for value in walking():
            await bench.write(side, model.offset("WIN_BASE_LO"), value)
            await bench.write(side, model.offset("WIN_BASE_HI"), value)
            await bench.write(side, model.offset("WIN_LIMIT_LO"), ~value & 0xFFFFFFFF)
            await bench.write(side, model.offset("WIN_LIMIT_HI"), ~value & 0xFFFFFFFF)
            await bench.write(side, model.offset("WIN_CTRL"), value)
            for name in WINDOW_ENTRY:
                await bench.read(side, model.offset(name))

    # pprot is ignored
    ident = model.offset("ID")
    timeout = model.offset("TAG_TIMEOUT")
    for prot in range(8):
        bench.apb[side].prot = prot
        await bench.read(side, ident)
        await bench.write(side, timeout, rng.getrandbits(32))
        await bench.read(side, timeout)
        await bench.read(side, 0x024)
        await bench.write(side, 0x024, 0xFFFFFFFF)
    bench.apb[side].prot = 0
    await bench.read_all(side)
    env.log.info(f"figure csr: {len(registers)} RW registers walked, accesses {bench.counts}")
    finish_bench(env, bench)


# BYTE STROBES

@cocotb.test()
async def every_strobe(dut):
    """Every register and a word at each end of every unmapped run, written with each of the
    16 pstrb patterns. RO, W1C and WC registers keep their reset value at rest, RW registers
    merge the written lanes, and unmapped words answer pslverr and read zero."""
    env, bench = await setup(dut)
    side = "b"
    model = bench.model[side]
    rng = bench.rng

    async def fixed_at_reset():
        for register in fixed_registers(model):
            await bench.read(side, register.offset, expect=register.reset_value(bench.build))

    # registers without an RW field, at rest
    for register in fixed_registers(model) + [model.by_name["TB_FRAC"]]:
        for strobe in STROBES:
            await bench.write(side, register.offset, 0xFFFFFFFF if strobe & 1 else rng.getrandbits(32), strobe)
            if register.name != "TB_FRAC":
                await bench.read(side, register.offset, expect=register.reset_value(bench.build))
    await fixed_at_reset()

    # unmapped words, each access followed at once by one to ID, which must not see pslverr
    edges = unmapped_edges(model)
    ident = model.offset("ID")
    for offset in edges:
        for strobe in STROBES:
            await bench.write(side, offset, rng.getrandbits(32) | 0x01010101, strobe)
            await bench.read(side, ident)
            await bench.read(side, offset)
            await bench.read(side, ident)
    await fixed_at_reset()
    await bench.read_all(side)

    # RW registers merge the written lanes
    for register in rw_registers(model):
        for strobe in STROBES:
            await bench.write(side, register.offset, rng.getrandbits(32) & ~register.mask(W1P), strobe)
            await bench.read(side, register.offset)
        await bench.write(side, register.offset, register.reset_value(bench.build))

    # window staging and WIN_CTRL
    index_reg = model.offset("WIN_INDEX")
    await bench.write(side, index_reg, 3)
    for name in WINDOW_DATA:
        for strobe in STROBES:
            await bench.write(side, model.offset(name), rng.getrandbits(32), strobe)
            await bench.write(side, model.offset("WIN_CTRL"), rng.getrandbits(32) | 1)
            await bench.read(side, model.offset(name))
    for strobe in STROBES:
        for name in WINDOW_DATA:
            await bench.write(side, model.offset(name), rng.getrandbits(32))
        await bench.write(side, model.offset("WIN_CTRL"), rng.getrandbits(32), strobe)
        for name in WINDOW_ENTRY:
            await bench.read(side, model.offset(name))
    for index in (bench.build.windows, 63):
        await bench.write(side, index_reg, index)
        for strobe in STROBES:
            await bench.write(side, model.offset("WIN_CTRL"), rng.getrandbits(32), strobe)
            await bench.read(side, model.offset("WIN_CTRL"))
    for index in range(bench.build.windows):
        await bench.write(side, index_reg, index)
        for name in WINDOW_ENTRY:
            await bench.read(side, model.offset(name))
    env.log.info(f"figure csr: {len(edges)} unmapped words, accesses {bench.counts}")
    finish_bench(env, bench)


# READ-ONLY REGISTERS WITH THE LINK UP

@cocotb.test()
async def read_only_active(dut):
    """With the link up and at rest, writes to every RO register (STATUS, PEER_CAP and the
    others that now hold values) change nothing, return no pslverr and cause no link reset."""
    env, bench = await setup(dut)
    await env.bring_up()
    await bench.align("a")
    rng = bench.rng
    for side in SIDES:
        model = bench.model[side]
        await bench.apb[side].read(model.offset("TB_FRAC"))
        registers = [r for r in fixed_registers(model) if r.mask(RO) and not r.mask(W1C, WC)]
        before = {}
        for register in registers:
            before[register.offset] = (await bench.apb[side].read(register.offset)).data
        held = [name for name in ("STATUS", "PEER_CAP0_LO", "PEER_CAP1_LO", "TB_NS_LO")
                if not before[model.offset(name)]]
        if held:
            bench.error(f"{side}: {', '.join(held)} read zero with the link up, the case proves little")
        for register in registers:
            value = before[register.offset]
            for data, strobe in ((~value & 0xFFFFFFFF, 0xF), (0xFFFFFFFF, rng.randrange(16)), (0, 0xF)):
                await bench.write(side, register.offset, data, strobe)
                await bench.read(side, register.offset, expect=value)
        for name in ("CNT_LINK_RESET", "ERR_COR_STATUS", "ERR_UNCOR_STATUS", "FIRST_ERR"):
            await bench.read(side, model.offset(name), expect=0)
        state = (await bench.apb[side].read(model.offset("STATUS"))).data & 7
        if state != LINK_ACTIVE:
            bench.error(f"{side}: link state {state} after writes to RO registers")
    bench.finish()
    await traffic_both(env, 10)
    await env.finish()


# ACCESSES UNDER TRAFFIC

def load_windows(model, windows):
    """The model's window table, staging and index as the environment's bring-up left them."""
    for index, window in enumerate(windows):
        words = {"WIN_BASE_LO": window.base & 0xFFFFFF00, "WIN_BASE_HI": window.base >> 32 & 0x3FFFFF,
                 "WIN_LIMIT_LO": window.limit & 0xFFFFFF00, "WIN_LIMIT_HI": window.limit >> 32 & 0x3FFFFF}
        model.entries[index].update(words, WIN_CTRL=window.ctrl)
        model.staging.update(words)
    model.value[model.offset("WIN_INDEX")] = len(windows) - 1


# RW registers that change nothing on the link while it is up
QUIET = ("ERR_COR_MASK", "ERR_UNCOR_MASK", "LINK_HOLD", "WIN_INDEX", "WIN_BASE_LO", "WIN_BASE_HI",
         "WIN_LIMIT_LO", "WIN_LIMIT_HI")


@cocotb.test()
async def registers_under_traffic(dut):
    """Random traffic both ways while both sides write and read back quiet RW registers, read
    ID and STATUS, and read counters, which never go back. Every access takes one wait state."""
    env, bench = await setup(dut)
    await env.bring_up()
    for side in SIDES:
        load_windows(bench.model[side], WINDOWS)
    await bench.align("a")
    tasks = [cocotb.start_soon(Traffic(env, side, random.Random(env.rng.getrandbits(32))).run(120))
             for side in SIDES]
    rng = bench.rng
    last = {side: {} for side in SIDES}
    rounds = 0
    while not all(task.done() for task in tasks):
        rounds += 1
        for side in SIDES:
            model = bench.model[side]
            offset = model.offset(rng.choice(QUIET))
            await bench.write(side, offset, rng.getrandbits(32), rng.randrange(16))
            await bench.read(side, offset)
            await bench.read(side, model.offset("ID"))
            state = (await bench.apb[side].read(model.offset("STATUS"))).data & 7
            if state != LINK_ACTIVE:
                bench.error(f"{side}: link state {state} under traffic")
            counter = rng.choice([r for r in model.registers.values() if r.mask(WC) and r.name.startswith("CNT_")])
            value = (await bench.apb[side].read(counter.offset)).data
            if value < last[side].get(counter.name, 0):
                bench.error(f"{side}: {counter.name} went back from {last[side][counter.name]} to {value}")
            last[side][counter.name] = value
    env.log.info(f"figure csr: {rounds} rounds of accesses under traffic, {bench.counts}")
    if rounds < 20:
        bench.error(f"only {rounds} rounds of accesses ran under traffic")
    for side in SIDES:
        for name in ("ERR_COR_MASK", "ERR_UNCOR_MASK", "LINK_HOLD", "WIN_INDEX"):
            register = bench.model[side].by_name[name]
            await bench.write(side, register.offset, register.reset_value(bench.build))
    bench.finish()
    await env.finish()


# W1C STATUS BITS

async def corrupt_one(env, sender, row, rng):
    """One protocol flit of sender corrupted under a few writes, then the link at rest."""
    hit = []

    def select(record):
        if not hit and record.flit.ftype == codec.FT_PROT and not record.flit.replayed:
            hit.append(record.cycle)
            return True
        return False
    env.link.corrupt_when(sender, select)
    for index in range(3):
        env.req[sender].write(env.remote(sender, row + index * 0x100), full_row(rng), awid=index)
    await env.drain()
    await env.cycles(300)
    env.link.corrupt_when(sender, None)
    if not hit:
        env.error(f"no protocol flit of {sender} was corrupted")


async def statuses(bench, side):
    model = bench.model[side]
    cor = (await bench.apb[side].read(model.offset("ERR_COR_STATUS"))).data
    uncor = (await bench.apb[side].read(model.offset("ERR_UNCOR_STATUS"))).data
    first = (await bench.apb[side].read(model.offset("FIRST_ERR"))).data
    return cor, uncor, first


async def w1c_checks(env, bench, side, want_first, cor_has, uncor_has):
    model = bench.model[side]
    rng = bench.rng
    registers = {"cor": model.offset("ERR_COR_STATUS"), "uncor": model.offset("ERR_UNCOR_STATUS")}
    cor, uncor, first = await statuses(bench, side)
    env.log.info(f"{side}: status {cor:#x} {uncor:#x}, FIRST_ERR {first:#010x} before the W1C writes")
    if cor & cor_has != cor_has or uncor & uncor_has != uncor_has:
        bench.error(f"{side}: status {cor:#x} {uncor:#x}, expected at least {cor_has:#x} {uncor_has:#x}")
    if first != want_first:
        bench.error(f"{side}: FIRST_ERR {first:#010x}, expected {want_first:#010x}")
    held = (cor, uncor, first)
    pulses = dict(env.pulses[side])

    # writes that clear nothing
    writes = [(0xFFFFFFFF, strobe) for strobe in STROBES if not strobe & 1]
    writes += [(0xFFFFFF00 | 0xC0, 0xF), (0, 0xF)]
    for data, strobe in writes:
        for name, offset in registers.items():
            await bench.write(side, offset, data, strobe)
            now = await statuses(bench, side)
            if now != held:
                bench.error(f"{side}: write of {data:#010x} strobe {strobe:#x} to the {name} status changed "
                            f"status and FIRST_ERR from {held} to {now}")
                held = now

    # one bit at a time, correctable first
    left = {"cor": cor, "uncor": uncor}
    for name in ("cor", "uncor"):
        for bit in range(32):
            if not left[name] >> bit & 1:
                continue
            strobe = rng.choice((0x1, 0x3, 0x5, 0x9, 0xF))
            await bench.write(side, registers[name], 1 << bit | rng.getrandbits(24) << 8, strobe)
            left[name] &= ~(1 << bit)
            got_cor, got_uncor, got_first = await statuses(bench, side)
            want = want_first if left["cor"] or left["uncor"] else 0
            if (got_cor, got_uncor) != (left["cor"], left["uncor"]) or got_first != want:
                bench.error(f"{side}: after clearing {name} bit {bit} with strobe {strobe:#x}: status "
                            f"{got_cor:#x} {got_uncor:#x}, FIRST_ERR {got_first:#010x}, expected "
                            f"{left['cor']:#x} {left['uncor']:#x}, {want:#010x}")
                left = {"cor": got_cor, "uncor": got_uncor}
            await irq_is(env, bench, side, int(bool(left["cor"] or left["uncor"])),
                         f"after clearing {name} bit {bit}")
    if env.pulses[side] != pulses:
        bench.error(f"{side}: pulses {env.pulses[side]} after the W1C writes, were {pulses}")


@cocotb.test()
async def w1c_each_bit_and_lane(dut):
    """Several status bits of both classes set on each side. Writes without lane 0, with zeros
    in the status bits or with no lane clear nothing, and each bit is cleared alone by a one in
    lane 0, keeping the others, FIRST_ERR and irq until both registers are clear."""
    env, bench = await setup(dut)
    rng = random.Random(env.rng.getrandbits(32))
    await env.bring_up()
    await bench.align("a")
    for side in SIDES:
        await clear_status(env, side)

    # BAD_FLIT at a first, then REPLAY at b, then the other direction
    await corrupt_one(env, "b", 0x7000, rng)
    await corrupt_one(env, "a", 0x7400, rng)

    # two timeouts at a with QUAR_THRESH 2: TIMEOUT, then QUARANTINE and a link reset
    await env.csr_write("a", R_TAG_TIMEOUT, 1000)
    await env.csr_write("a", R_QUAR_THRESH, 2)
    r_channel = env.slave["b"].read_if.r_channel
    r_channel.pause = True
    marks = before_fault(env)
    for index in range(2):
        env.req["a"].read(env.remote("a", 0x60000 + index * 0x100), length=1, arid=0x20 + index)
    await env.cycles(1000 + env.tags + 200)
    r_channel.pause = False
    await back_up(env, marks)
    await env.cycles(200)

    # pcs_link_up lost at a: LINK_DOWN
    marks = before_fault(env)
    env.link.link_up["a"] = 0
    await env.cycles(30, "a")
    env.link.link_up["a"] = 1
    await back_up(env, marks)
    await env.cycles(200)
    await env.csr_write("a", R_QUAR_THRESH, 64)
    await env.csr_write("a", R_TAG_TIMEOUT, 0x00100000)

    await bench.align("a")
    await w1c_checks(env, bench, "a", FIRST_VALID | ERRC_BAD_FLIT,
                     1 << ERRC_BAD_FLIT | 1 << ERRC_REPLAY | 1 << ERRC_TIMEOUT,
                     1 << ERRU_QUARANTINE | 1 << ERRU_LINK_DOWN)
    await w1c_checks(env, bench, "b", FIRST_VALID | ERRC_REPLAY,
                     1 << ERRC_BAD_FLIT | 1 << ERRC_REPLAY | 1 << ERRC_PEER_RESET, 0)
    bench.finish()
    await traffic_both(env, 10)
    await env.finish()


# WC COUNTERS

@cocotb.test()
async def counter_clear_decode(dut):
    """A write to one counter clears that counter alone. Other counters, status bits, and writes
    to RW registers and to unmapped words around the counters clear none."""
    env, bench = await setup(dut)
    rng = random.Random(env.rng.getrandbits(32))
    await env.bring_up()
    await traffic_both(env, 20)
    await corrupt_one(env, "b", 0x7000, rng)
    await corrupt_one(env, "a", 0x7400, rng)
    env.req["b"].read(env.remote("b", 0x120000), length=1, arid=2)
    env.req["a"].write(env.remote("a", 0x7C00), [atomic_beat(rng, 0x7C00, ATOP_LOAD, 3, 5)], size=3,
                       atop=ATOP_LOAD, awid=4)
    await env.drain()
    await env.cycles(200)
    await bench.align("a")

    for side in SIDES:
        model = bench.model[side]
        counters = [r for r in sorted(model.registers.values(), key=lambda r: r.offset) if r.mask(WC)]
        port = bench.apb[side]

        async def snapshot():
            return {r.name: (await port.read(r.offset)).data for r in counters}

        last = await snapshot()
        status = (await port.read(model.offset("ERR_COR_STATUS"))).data
        counting = [name for name, value in last.items() if value]
        env.log.info(f"{side}: {len(counting)} of {len(counters)} counters nonzero: {counting}")
        if len(counting) < 6:
            bench.error(f"{side}: only {counting} hold a count, the case proves little")

        # writes elsewhere clear nothing
        others = [0x138, 0x13C, 0x160, 0x170, 0x0A8, 0x094]
        for offset in others:
            await bench.write(side, offset, 0xFFFFFFFF)
        await bench.write(side, model.offset("ERR_COR_STATUS"), 0xFFFFFFFF, 0xE)
        await bench.write(side, model.offset("TAG_TIMEOUT"), 0x00100000)
        now = await snapshot()
        fell = [name for name in last if now[name] < last[name]]
        if fell:
            bench.error(f"{side}: {fell} fell after writes to other registers and unmapped words")
        last = now

        for register in counters:
            await bench.write(side, register.offset, rng.getrandbits(32), rng.randrange(16))
            now = await snapshot()
            slack = COUNTING.get(register.name, 0)
            if now[register.name] > slack:
                bench.error(f"{side}: {register.name} reads {now[register.name]} after a write, expected at most "
                            f"{slack}")
            fell = [name for name in last if name != register.name and now[name] < last[name]]
            if fell:
                bench.error(f"{side}: a write to {register.name} also cleared {fell}")
            last = now
        after = (await port.read(model.offset("ERR_COR_STATUS"))).data
        if after != status:
            bench.error(f"{side}: ERR_COR_STATUS went from {status:#x} to {after:#x} as the counters were cleared")
    bench.finish()
    for side in SIDES:
        await clear_status(env, side)
    await traffic_both(env, 10)
    await env.finish()


# RESET FROM USE

@cocotb.test()
async def reset_values_after_use(dut):
    """rst of b after bring-up, traffic and errors. pready and irq are low from the second cycle
    of rst with an access held on the bus, a write in the first cycle after rst takes one wait
    state and reads back, every register and window entry then reads its reset value, and the
    window staging registers are zero."""
    env, bench = await setup(dut)
    rng = random.Random(env.rng.getrandbits(32))
    await env.bring_up()
    await traffic_both(env, 20)
    await corrupt_one(env, "a", 0x7400, rng)
    for offset, value in ((0x040, 0x00054321), (0x048, 3000), (0x054, 40 << 8 | 6), (0x084, 0x30),
                          (0x068, 0x0000004C)):
        await env.csr_write("b", offset, value)
    await bench.align("b")
    side = "b"
    model = bench.model[side]
    port = env.ports[side]
    apb = bench.apb[side]
    dirty = {name: (await apb.read(model.offset(name))).data
             for name in ("STATUS", "PEER_CAP0_LO", "ERR_COR_STATUS", "CNT_CRC_ERR", "CNT_FLIT_RX", "TAG_TIMEOUT")}
    zero = [name for name, value in dirty.items() if not value]
    if zero:
        bench.error(f"{side}: {zero} read zero before rst, the case proves little")
    await ReadOnly()
    if level(env, side, "irq") != 1:
        bench.error(f"{side}: irq low before rst with BAD_FLIT set and unmasked")

    # an access held across rst
    marks = before_fault(env)
    env.void_requester(side)
    await RisingEdge(port.clk)
    port.rst.value = 1
    env.link_state[side] = LINK_DOWN
    apb.psel.value = 1
    apb.penable.value = 0
    apb.pwrite.value = 0
    apb.paddr.value = model.offset("ID")
    high = []
    for cycle in range(6):
        await RisingEdge(port.clk)
        apb.penable.value = 1
        await ReadOnly()
        for name in ("s_apb_pready", "irq", "err_cor", "err_uncor"):
            if level(env, side, name) != 0:
                high.append(f"{name} in rst cycle {cycle + 2}")
    if high:
        bench.error(f"{side}: {high[:4]} not low")
    await RisingEdge(port.clk)
    port.rst.value = 0
    apb.idle()
    model.reset()

    # the first cycle after rst starts a write
    timeout = model.offset("TAG_TIMEOUT")
    await bench.write(side, timeout, 0x00ABCDEF)
    await bench.read(side, timeout)
    await bench.write(side, timeout, model.registers[timeout].reset_value(bench.build))
    await check_reset_values(bench, side)

    # staging was cleared too, so an entry stored now has base and limit zero
    await bench.write(side, model.offset("WIN_INDEX"), 2)
    await bench.write(side, model.offset("WIN_CTRL"), 0x1F)
    for name in WINDOW_ENTRY:
        await bench.read(side, model.offset(name))
    await bench.write(side, model.offset("WIN_CTRL"), 0)
    await bench.write(side, model.offset("WIN_INDEX"), 0)
    bench.finish()

    # software brings b back, a then sees init flits with seen clear
    await env.program_windows(side)
    await env.csr_write(side, R_CTRL, CTRL_LINK_EN)
    await back_up(env, marks)
    for each in SIDES:
        await clear_status(env, each)
    await traffic_both(env, 10)
    await env.finish()
