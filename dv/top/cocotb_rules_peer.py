import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge

import gsl_codec as codec
from gsl_apb import ApbPort
from gsl_env import (
    AGENT, CTRL_LINK_EN, CTRL_ROOT, CTRL_RSTPREP, ERRC_PEER_RESET, ERRC_REPLAY, R_CTRL, R_FIRST_ERR, R_NAK_TIMER,
    R_CNT, R_RESET_QUAR, R_RESP_LIFETIME, R_STATUS, R_TAG_TIMEOUT, R_WIN_BASE_HI, R_WIN_BASE_LO, R_WIN_CTRL,
    R_WIN_INDEX, R_WIN_LIMIT_HI, R_WIN_LIMIT_LO,
)
from gsl_linkmodel import PEER
from gsl_model import LINK_ACTIVE, LINK_RSTPREP, GslModel, Window
from gsl_atomicmodel import ATOP_COMPARE, ATOP_LOAD, ATOP_STORE, ATOP_SWAP
from gsl_traffic import Traffic
from cocotb_errors import (
    ERRU_PROTOCOL, ERRU_UNEXP_CPL, FIRST_UNCOR, FIRST_VALID, R_CNT_TSYNC, R_TSYNC_CFG, TSYNC_EN, back_up, before_fault,
    chain, clear_status, expect_counter, expect_status, full_row, last_count, setup, traffic_both,
)
from cocotb_rules_link import counters, wait_for
from cocotb_top import atomic_beat

SIDES = ("a", "b")
LINK_HOLD = 300
PROTOCOL_FIRST = FIRST_VALID | FIRST_UNCOR | ERRU_PROTOCOL
UNEXP_FIRST = FIRST_VALID | FIRST_UNCOR | ERRU_UNEXP_CPL
LINK_COUNTERS = ("FLIT_RX", "CRC_ERR", "NAK_TX", "REPLAY", "DUP", "LINK_RESET", "MGT_UNKNOWN", "MGT_POISON")


# INJECTION

@dataclass
class Planned:
    units: list
    frees: dict                     # ingress entries the receiver frees for the message, per channel
    select: object = None
    span: bool = False              # may run on into the next protocol flit
    start: int = None               # first unit, else the one after the last message
    done: list = field(default_factory=list)


class Injector:
    """Writes messages into a sender's new protocol flits after their last message, and hides from
    the sender the ingress entries its peer frees for them.

    A spanning message that does not fit runs on into the head of the sender's next protocol flit,
    whose own units move up to make room. Both flits must then hold only short messages."""

    def __init__(self, env, sender, spacing=40):
        self.env = env
        self.sender = sender
        self.receiver = PEER[sender]
        self.spacing = spacing
        self.queue = deque()
        self.rest = None
        self.last_cycle = -10000
        self.resets = len(env.link_resets[self.receiver])
        self.hidden = {c: 0 for c in ("req", "rsp", "dat", "mgt")}
        self.shown = dict.fromkeys(self.hidden, 0)
        self.base = dict.fromkeys(self.hidden)
        self.seen = {c: last_count(env, self.receiver, c) for c in self.hidden}
        chain(env, sender, self._inject)
        chain(env, self.receiver, self._hide)

    def send(self, units, frees=None, select=None, span=False, start=None):
        item = Planned(list(units), dict(frees or {}), select, span, start)
        self.queue.append(item)
        return item

    def _inject(self, record):
        flit = record.flit
        if flit.ftype != codec.FT_PROT or flit.replayed:
            return None
        parser = self.env.link.tx_parser[self.sender]
        if self.rest is not None:
            return self._finish_span(record, parser)
        if not self.queue:
            return None
        item = self.queue[0]
        if parser.open or not record.messages or parser.last_end is None:
            return None
        if record.cycle - self.last_cycle < self.spacing:
            return None
        if item.select is not None and not item.select(record):
            return None
        used = parser.last_end
        if item.start is not None:
            if item.start <= used:
                return None
            used = item.start - 1
        room = codec.UNITS - 1 - used
        if len(item.units) > room and (not item.span or room < 2):
            return None
        self.queue.popleft()
        changed = codec.flit_from_bytes(flit.to_bytes())
        head = item.units[:room]
        for offset, unit in enumerate(head):
            changed.units[used + 1 + offset] = unit
        if len(item.units) > room:
            self.rest = item.units[room:]
        for channel, count in item.frees.items():
            self.hidden[channel] += count
        self.last_cycle = record.cycle
        item.done.append((record.cycle, flit.seq))
        self.env.log.info(f"{self.sender}: wrote {len(head)} of {len(item.units)} units from "
                          f"{item.units[0]:#x} into flit {flit.seq} at unit {used + 1}, cycle {record.cycle}")
        return changed.reseal()

    def _finish_span(self, record, parser):
        flit = record.flit
        rest = self.rest
        self.rest = None
        first = 1 if flit.cu else 0
        used = parser.last_end
        if parser.open or used is None or used + len(rest) > codec.UNITS - 1:
            self.env.error(f"{self.sender}: flit {flit.seq} has no room for the {len(rest)} units that run on "
                           f"into it")
            return None
        changed = codec.flit_from_bytes(flit.to_bytes())
        own = flit.units[first:used + 1]
        changed.units[first:first + len(rest)] = rest
        changed.units[first + len(rest):first + len(rest) + len(own)] = own
        self.env.log.info(f"{self.sender}: wrote the last {len(rest)} units into flit {flit.seq}, cycle "
                          f"{record.cycle}")
        return changed.reseal()

    def _hide(self, record):
        flit = record.flit
        resets = len(self.env.link_resets[self.receiver])
        if resets != self.resets:
            # counts start again from zero
            self.resets = resets
            for channel in self.hidden:
                self.hidden[channel] = 0
                self.shown[channel] = 0
                self.base[channel] = None
                self.seen[channel] = 0
        if not flit.cu or flit.ftype == codec.FT_INIT:
            return None
        counts = codec.unpack_credit_unit(flit.units[0])
        rewrite = False
        for channel, hidden in self.hidden.items():
            if self.base[channel] is None:
                if not hidden:
                    self.seen[channel] = counts[channel]
                    continue
                self.base[channel] = self.seen[channel]
            freed = (counts[channel] - self.base[channel]) % codec.SEQ_MOD
            self.shown[channel] = max(self.shown[channel], freed - hidden)
            shown = (self.base[channel] + self.shown[channel]) % codec.SEQ_MOD
            if shown != counts[channel]:
                counts[channel] = shown
                rewrite = True
        if not rewrite:
            return None
        changed = codec.flit_from_bytes(flit.to_bytes())
        changed.units[0] = codec.pack_credit_unit(counts)
        return changed.reseal()

    async def wait(self, limit=20000):
        start = self.env.now(self.sender)
        while (self.queue or self.rest is not None) and self.env.now(self.sender) - start < limit:
            await self.env.cycles(4, self.sender)
        if self.queue:
            self.env.error(f"{self.sender}: {len(self.queue)} planned messages never written into a flit")
            self.queue.clear()


def without(classes):
    """Flits in which none of the given per-flit cap classes already ends."""
    def select(record):
        return not any(m.cap_class in classes for m in record.messages)
    return select


def no_management(record):
    return not any(m.op in (codec.OP_MGT, codec.OP_GRANT) for m in record.messages)


async def keep_reading(env, side, stop):
    """Reads of rows no other request touches, one piece each, so the side keeps sending protocol
    flits with room in them."""
    traffic = Traffic(env, side, random.Random(env.rng.getrandbits(32)), full_rows=True, sequential=True,
                      regions=[("rw", 1)])
    traffic.next_row = 0x400
    while not stop["done"]:
        await traffic.run(8, write=False)


# CHECK HELPERS

def issued_rows(env, side, after=0):
    return {addr >> 8 for cycle, _, addr, _ in env.m_axi_issues[side] if cycle > after}


def sent_messages(env, side, after, ops):
    return [m for r in env.link.tx_log[side] if r.cycle > after for m in r.messages if m.op in ops]


async def deltas(env, side, before, names=LINK_COUNTERS):
    after = await counters(env, side, names)
    return {name: (after[name] - before[name]) % (1 << 32) for name in names}


def expect_zero(env, side, changes, names, what):
    for name in names:
        if changes[name]:
            env.error(f"{side}: CNT_{name} rose by {changes[name]} after {what}")


async def expect_protocol_reset(env, receiver, marks, what, also=()):
    """One link reset with PROTOCOL at the receiver, taken since the marks, and PEER_RESET at the peer."""
    peer = PEER[receiver]
    limit = env.now(receiver) + 2000
    while len(env.link_resets[receiver]) <= marks[receiver] and env.now(receiver) < limit:
        await env.cycles(8, receiver)
    resets = len(env.link_resets[receiver]) - marks[receiver]
    _, uncor = await expect_status(env, receiver)
    first = await env.csr_read(receiver, R_FIRST_ERR)
    env.log.info(f"{what}: {receiver} took {resets} link resets, uncorrectable status {uncor:#x}, "
                 f"FIRST_ERR {first:#x}")
    allowed = {1 << ERRU_PROTOCOL} | {1 << ERRU_PROTOCOL | 1 << bit for bit in also}
    firsts = {PROTOCOL_FIRST} | {FIRST_VALID | FIRST_UNCOR | bit for bit in also}
    if resets != 1 or uncor not in allowed or first not in firsts:
        env.error(f"{receiver}: {what} gave {resets} link resets, uncorrectable status {uncor:#x}, FIRST_ERR "
                  f"{first:#x}, expected one PROTOCOL link reset")
        if not resets:
            return False
    await back_up(env, marks)
    await expect_status(env, peer, uncor=0, cor_has=(ERRC_PEER_RESET,))
    return True


async def quick_reset_recovery(env):
    # tags outstanding at a link reset come back soon
    for side in SIDES:
        await env.csr_write(side, R_RESP_LIFETIME, 1)
        await env.csr_write(side, R_RESET_QUAR, 3)


# UNITS OUTSIDE MESSAGES

@cocotb.test()
async def units_outside_messages(dut):
    """Idle flits of a carrying a read, an atomic, a completion and a management request in units
    1 to 30, with the sequence number b expects: b takes none of them. Then NOP units with nonzero
    bits 63:4 after the last message of a's protocol flits under traffic change nothing."""
    env = await setup(dut, link_hold=LINK_HOLD)
    await env.bring_up()
    for side in SIDES:
        await clear_status(env, side)
    await env.cycles(200)
    rng = random.Random(env.rng.getrandbits(32))
    row, atom_row = 0x9A00, 0x9B00
    planted = (codec.encode_read(0x30, AGENT["a"], AGENT["b"], row)
               + codec.encode_atomic(0x31, AGENT["a"], AGENT["b"], atom_row + 8, codec.AK_STORE, 0, True, False, [1])
               + codec.encode_cpl(0x32, AGENT["a"], AGENT["b"])
               + codec.encode_mgt(codec.MT_CAP_REQ, index=0))
    state = {"left": 3, "last": -1000, "done": []}

    def plant(record):
        flit = record.flit
        if not state["left"] or flit.ftype != codec.FT_IDLE or record.cycle - state["last"] < 100:
            return None
        changed = codec.flit_from_bytes(flit.to_bytes())
        changed.seq = env.link.expected["b"]
        for offset, unit in enumerate(planted):
            changed.units[1 + offset] = unit
        state["left"] -= 1
        state["last"] = record.cycle
        state["done"].append((record.cycle, changed.seq))
        return changed.reseal()

    before = {side: await counters(env, side, LINK_COUNTERS) for side in SIDES}
    mark = env.now("b")
    env.link.mutate_when("a", plant)
    await wait_for(env, lambda: not state["left"], 3000, "three idle flits of a")
    await env.cycles(300)
    env.link.mutate_when("a", None)
    env.log.info(f"a: idle flits with planted units at {state['done']}")
    for side in SIDES:
        changes = await deltas(env, side, before[side])
        expect_zero(env, side, changes, LINK_COUNTERS, "idle flits with units in them")
        await expect_status(env, side, cor=0, uncor=0)
    if {row >> 8, atom_row >> 8} & issued_rows(env, "b", mark):
        env.error("b: m_axi access for a request carried in an idle flit")
    answered = sent_messages(env, "b", mark, codec.COMPLETIONS + (codec.OP_MGT,))
    if answered:
        env.error(f"b: sent {answered[:3]} after idle flits with units in them")
    await traffic_both(env, 20)
    await env.drain()

    # NOP units that carry bits above the opcode
    filled = {"flits": 0}

    def fill(record):
        flit = record.flit
        parser = env.link.tx_parser["a"]
        if flit.ftype != codec.FT_PROT or flit.replayed or parser.open or parser.last_end is None:
            return None
        if parser.last_end >= codec.UNITS - 1:
            return None
        changed = codec.flit_from_bytes(flit.to_bytes())
        for index in range(parser.last_end + 1, codec.UNITS):
            changed.units[index] = rng.getrandbits(60) << 4 | 1 << 4
        filled["flits"] += 1
        return changed.reseal()
    before = await counters(env, "b", LINK_COUNTERS)
    env.link.mutate_when("a", fill)
    await traffic_both(env, 60)
    await env.drain()
    env.link.mutate_when("a", None)
    env.log.info(f"a: NOP units written into {filled['flits']} protocol flits")
    if filled["flits"] < 20:
        env.error(f"a: only {filled['flits']} protocol flits had room for NOP units")
    changes = await deltas(env, "b", before)
    expect_zero(env, "b", changes, ("CRC_ERR", "NAK_TX", "DUP", "LINK_RESET", "MGT_UNKNOWN"), "NOP units")
    for side in SIDES:
        await expect_status(env, side, cor=0, uncor=0)
    await env.finish()


# INIT FLITS AND GRANTS

@cocotb.test()
async def init_flit_link_fields(dut):
    """Idle flits of a rewritten in ACTIVE as init flits with seen, NAK and an old ack set, while b
    has flits unacknowledged. Link fields are never taken from init flits, so b replays nothing."""
    env = await setup(dut, link_hold=LINK_HOLD)
    await env.bring_up()
    for side in SIDES:
        await clear_status(env, side)
    latest = {"cycle": -1000}

    def watch(record):
        if record.side == "b" and record.flit.ftype == codec.FT_PROT and not record.flit.replayed:
            latest["cycle"] = record.cycle
    env.link.tx_listeners.append(watch)
    state = {"left": 0, "last": -1000, "done": []}

    def rewrite(record):
        flit = record.flit
        if not state["left"] or flit.ftype != codec.FT_IDLE or record.cycle - state["last"] < 150:
            return None
        if env.now("b") - latest["cycle"] > 6:
            return None
        changed = codec.init_flit(1, 1)
        changed.nak = 1
        changed.ack = (flit.ack - 3) % codec.SEQ_MOD
        state["left"] -= 1
        state["last"] = record.cycle
        state["done"].append(record.cycle)
        return changed
    env.link.mutate_when("a", rewrite)
    before = await counters(env, "b", LINK_COUNTERS)
    mark = env.now("b")
    state["left"] = 3
    writes = Traffic(env, "b", random.Random(env.rng.getrandbits(32)), full_rows=True, sequential=True,
                     regions=[("rw", 1)])
    task = cocotb.start_soon(writes.run(150, outstanding=16, write=True))
    await wait_for(env, lambda: not state["left"], 6000, "three idle flits of a beside b's writes")
    await task
    await env.drain()
    env.link.mutate_when("a", None)
    env.log.info(f"a: init flits with NAK set at {state['done']}")
    changes = await deltas(env, "b", before)
    expect_zero(env, "b", changes, ("REPLAY", "LINK_RESET", "CRC_ERR"), "init flits with link fields")
    replayed = [r.cycle for r in env.link.tx_log["b"] if r.cycle > mark and r.flit.replayed]
    if replayed:
        env.error(f"b: replayed flits at {replayed[:4]} after NAKs in init flits")
    inits = [r.cycle for r in env.link.tx_log["b"] if r.cycle > mark and r.flit.ftype == codec.FT_INIT]
    if inits:
        env.error(f"b: init flits at {inits[:4]} answered init flits in ACTIVE")
    await expect_status(env, "b", cor=0, uncor=0)
    await traffic_both(env, 20)
    await env.finish()


@cocotb.test()
async def flits_in_init(dut):
    """b's first init flit rewritten as protocol flit 0 with a read and a credit unit, and its
    second as an idle flit with NAK, an ack and credit counts. a receives both in INIT and takes
    nothing from them: the bring-up ends with no link reset, no replay and no read on a's m_axi."""
    env = await setup(dut, link_hold=LINK_HOLD)
    row = 0x9C00
    state = {"count": 0, "cycles": []}

    def rewrite(record):
        if record.flit.ftype != codec.FT_INIT or state["count"] >= 2:
            return None
        state["count"] += 1
        state["cycles"].append(record.cycle)
        units = [0] * codec.UNITS
        if state["count"] == 1:
            units[0] = codec.pack_credit_unit({"req": 3, "rsp": 2, "dat": 1})
            units[1] = codec.encode_read(0x3A, AGENT["b"], AGENT["a"], row)[0]
            return codec.Flit(ftype=codec.FT_PROT, seq=0, units=units)
        units[0] = codec.pack_credit_unit({"req": 5, "dat": 2, "mgt": 1})
        return codec.Flit(ftype=codec.FT_IDLE, ack=7, nak=1, units=units)
    env.link.mutate_when("b", rewrite)
    await env.enable_link(stagger=200)
    for side in SIDES:
        await env.wait_active(side)
        env.link_state[side] = LINK_ACTIVE
    env.link.mutate_when("b", None)
    first_a = next((r.cycle for r in env.link.tx_log["a"] if r.flit.ftype == codec.FT_INIT), None)
    env.log.info(f"a: first init flit at {first_a}, b's rewritten flits sent at {state['cycles']}")
    if state["count"] != 2 or first_a is None or first_a > state["cycles"][0]:
        env.error(f"b's rewritten flits at {state['cycles']} did not reach a in INIT (a's first init flit "
                  f"at {first_a})")
    for side in SIDES:
        await expect_counter(env, side, "LINK_RESET", 0)
        await expect_counter(env, side, "REPLAY", 0)
        await expect_status(env, side, cor=0, uncor=0)
    if row >> 8 in issued_rows(env, "a"):
        env.error("a: issued the read of a protocol flit received in INIT")
    if [r.cycle for r in env.link.tx_log["a"] if r.flit.replayed]:
        env.error("a: replayed flits after a NAK received in INIT")
    await traffic_both(env, 40)
    await env.finish()


@cocotb.test()
async def grant_fields_ignored(dut):
    """Both GRANT messages with their zero bits set, and the endpoint's with an agent ID. The root
    keeps its own ID, the endpoint takes the one assigned, and the credits are the ingress sizes."""
    env = await setup(dut, link_hold=LINK_HOLD)
    rng = random.Random(env.rng.getrandbits(32))
    garbled = {"a": 0, "b": 0}

    def garble(side):
        def run(record):
            flit = record.flit
            if flit.ftype != codec.FT_PROT or flit.replayed:
                return None
            grants = [m for m in record.messages if m.op == codec.OP_GRANT]
            if not grants:
                return None
            index = grants[0].first_unit
            changed = codec.flit_from_bytes(flit.to_bytes())
            changed.units[index] |= (rng.getrandbits(49) | 1) << 15
            changed.units[index + 1] |= (rng.getrandbits(24) | 1) << 40
            if side == "b":
                changed.units[index] |= 0x2AA << 4
            garbled[side] += 1
            return changed.reseal()
        return run
    for side in SIDES:
        env.link.mutate_when(side, garble(side))
    await env.bring_up()
    for side in SIDES:
        env.link.mutate_when(side, None)
    if garbled != {"a": 1, "b": 1}:
        env.error(f"grants rewritten {garbled}, expected one each")
    for side in SIDES:
        await expect_counter(env, side, "LINK_RESET", 0)
        await expect_status(env, side, cor=0, uncor=0)
    # enough writes both ways to take every REQ and DAT credit of the grants
    rng_a, rng_b = (random.Random(env.rng.getrandbits(32)) for _ in SIDES)
    tasks = [cocotb.start_soon(Traffic(env, "a", rng_a, full_rows=True, sequential=True, regions=[("rw", 1)])
                               .run(120, outstanding=48, write=True)),
             cocotb.start_soon(Traffic(env, "b", rng_b).run(60, outstanding=24))]
    for task in tasks:
        await task
    await env.finish()


# CREDITS

@cocotb.test()
async def credit_return_in_grant_flit(dut):
    """The credit unit of b's first protocol flit, the one with its GRANT, returns one REQ credit
    that a never used. a takes one PROTOCOL link reset, and the next bring-up works."""
    env = await setup(dut, link_hold=LINK_HOLD)
    state = {"cycle": None}

    def extra(record):
        flit = record.flit
        if state["cycle"] is not None or flit.ftype != codec.FT_PROT or flit.replayed or not flit.cu:
            return None
        if not any(m.op == codec.OP_GRANT for m in record.messages):
            return None
        counts = codec.unpack_credit_unit(flit.units[0])
        counts["req"] = (counts["req"] + 1) % codec.SEQ_MOD
        changed = codec.flit_from_bytes(flit.to_bytes())
        changed.units[0] = codec.pack_credit_unit(counts)
        state["cycle"] = record.cycle
        return changed.reseal()
    env.link.mutate_when("b", extra)
    marks = before_fault(env)
    audit_errors = len(env.audit.errors)
    await env.enable_link()
    await wait_for(env, lambda: state["cycle"] is not None, 8000, "b's GRANT flit")
    await env.cycles(300)
    del env.audit.errors[audit_errors:]
    env.link.mutate_when("b", None)
    await expect_protocol_reset(env, "a", marks, "a REQ credit returned with the GRANT")
    await traffic_both(env, 30)
    await env.finish()


@cocotb.test()
async def credit_count_back(dut):
    """An idle flit of b whose REQ count, then RSP count, is one below the last one sent. The
    modular difference returns 4,095 credits, more than were taken, so a takes a PROTOCOL link
    reset each time."""
    env = await setup(dut, link_hold=LINK_HOLD)
    await env.bring_up()
    await quick_reset_recovery(env)
    state = {"field": None, "cycle": None}

    def back(record):
        flit = record.flit
        if state["field"] is None or flit.ftype != codec.FT_IDLE:
            return None
        counts = codec.unpack_credit_unit(flit.units[0])
        counts[state["field"]] = (counts[state["field"]] - 1) % codec.SEQ_MOD
        changed = codec.flit_from_bytes(flit.to_bytes())
        changed.units[0] = codec.pack_credit_unit(counts)
        env.log.info(f"b: {state['field']} count {counts[state['field']]} in the idle flit at {record.cycle}")
        state.update(field=None, cycle=record.cycle)
        return changed.reseal()
    env.link.mutate_when("b", back)
    for name in ("req", "rsp"):
        await traffic_both(env, 10)
        await env.drain()
        await env.cycles(300)
        for side in SIDES:
            await clear_status(env, side)
        marks = before_fault(env)
        audit_errors = len(env.audit.errors)
        state.update(field=name, cycle=None)
        await wait_for(env, lambda: state["cycle"] is not None, 2000, "an idle flit of b")
        await env.cycles(200)
        del env.audit.errors[audit_errors:]
        await expect_protocol_reset(env, "a", marks, f"a {name} count that went back")
    env.link.mutate_when("b", None)
    await traffic_both(env, 20)
    await env.finish()


# PROTOCOL ERRORS

@cocotb.test()
async def grant_in_cap(dut):
    """b's first CAP_REQ replaced by a GRANT, so a receives a GRANT in CAP after the bootstrap has
    ended. a takes one PROTOCOL link reset, and the next bring-up works."""
    env = await setup(dut, link_hold=LINK_HOLD)
    state = {"cycle": None}
    grant = codec.encode_grant(0, 0, {"req": env.ingress, "rsp": env.ingress, "dat": env.ingress, "mgt": 4})

    def replace(record):
        flit = record.flit
        if state["cycle"] is not None or flit.ftype != codec.FT_PROT or flit.replayed:
            return None
        found = [m for m in record.messages if m.op == codec.OP_MGT and m["mtype"] == codec.MT_CAP_REQ]
        if not found:
            return None
        index = found[0].first_unit
        if index + 1 >= codec.UNITS or flit.units[index + 1]:
            return None
        changed = codec.flit_from_bytes(flit.to_bytes())
        changed.units[index:index + 2] = grant
        state["cycle"] = record.cycle
        return changed.reseal()
    env.link.mutate_when("b", replace)
    marks = before_fault(env)
    await env.enable_link()
    await wait_for(env, lambda: state["cycle"] is not None, 8000, "b's first CAP_REQ")
    await env.cycles(300)
    env.link.mutate_when("b", None)
    # the link model sees the GRANT that b never sent
    env.link.errors = [text for text in env.link.errors if "GRANT" not in text]
    await expect_protocol_reset(env, "a", marks, "a GRANT in CAP")
    await traffic_both(env, 30)
    await env.finish()


@cocotb.test()
async def grant_in_rstprep(dut):
    """Both sides in RSTPREP, held there by a read at b's memory, and an idle flit of a rewritten
    as the protocol flit b expects next, holding a GRANT. b takes one PROTOCOL link reset."""
    env = await setup(dut, link_hold=LINK_HOLD, scripted=("b",))
    await env.bring_up()
    await quick_reset_recovery(env)
    held = 0xA100
    env.slave["b"].read_if.hold_rows.add(held >> 8)
    env.req["a"].read(env.remote("a", held), length=1, arid=1)
    await env.cycles(200)
    for side in SIDES:
        await clear_status(env, side)
    marks = before_fault(env)
    await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_RSTPREP)
    for side in SIDES:
        env.link_state[side] = LINK_RSTPREP
    for _ in range(100):
        if await env.link_state_of("b") == LINK_RSTPREP:
            break
    else:
        env.error("b: never in RSTPREP")
    latest = {"cycle": env.now("a")}

    def watch(record):
        if record.side == "a" and record.flit.ftype == codec.FT_PROT:
            latest["cycle"] = record.cycle
    env.link.tx_listeners.append(watch)
    grant = codec.encode_grant(0x3FF, 1, {"req": env.ingress, "rsp": env.ingress, "dat": env.ingress, "mgt": 4})
    state = {"sent": None}

    def forge(record):
        flit = record.flit
        if state["sent"] is not None or flit.ftype != codec.FT_IDLE:
            return None
        if record.cycle - latest["cycle"] < 3 * env.link.dirs["a"].delay + 16:
            # a protocol flit may still be on its way, so the expected number is not known yet
            return None
        seq = env.link.expected["b"]
        units = [0] * codec.UNITS
        first = 0
        if seq % codec.CU_CADENCE == 0:
            units[0] = flit.units[0]
            first = 1
        units[first:first + 2] = grant
        state["sent"] = (record.cycle, seq)
        return codec.Flit(ftype=codec.FT_PROT, seq=seq, ack=flit.ack, units=units)
    env.link.mutate_when("a", forge)
    await wait_for(env, lambda: state["sent"] is not None, 3000, "an idle flit of a in RSTPREP")
    env.link.mutate_when("a", None)
    env.log.info(f"a: GRANT in protocol flit {state['sent'][1]} at cycle {state['sent'][0]}")
    await env.cycles(200)
    env.link.errors = [text for text in env.link.errors if "GRANT" not in text]
    await expect_protocol_reset(env, "b", marks, "a GRANT in RSTPREP")
    env.slave["b"].read_if.release(held >> 8)
    await env.drain()
    await traffic_both(env, 20)
    await env.finish()



@cocotb.test()
async def coherence_opcodes(dut):
    """SNP, SRSP and GO, which the memory build does not carry, and reserved opcode 15, each written
    into a flit of a: one PROTOCOL link reset at b each."""
    env = await setup(dut, link_hold=LINK_HOLD)
    await env.bring_up()
    await quick_reset_recovery(env)
    injector = Injector(env, "a")
    stop = {"done": False}
    sender = cocotb.start_soon(keep_reading(env, "a", stop))
    line = 0x9F00 >> 6
    cases = [
        ("SNP", codec.encode_coherence(codec.OP_SNP, 0x12, AGENT["a"], AGENT["b"], 1, line)),
        ("SRSP", codec.encode_coherence(codec.OP_SRSP, 0x13, AGENT["a"], AGENT["b"], 2)),
        ("GO", codec.encode_coherence(codec.OP_GO, 0x14, AGENT["a"], AGENT["b"], 3, line)),
        ("opcode 15", [0xF | 0x5A5A5 << 4]),
    ]
    for name, units in cases:
        for side in SIDES:
            await clear_status(env, side)
        marks = before_fault(env)
        injector.send(units)
        await injector.wait()
        await env.cycles(100)
        await expect_protocol_reset(env, "b", marks, name)
    stop["done"] = True
    await sender
    env.link.errors = [text for text in env.link.errors if "received reserved opcode" not in text]
    await env.drain()
    env.resync_unknown()
    await traffic_both(env, 20)
    await env.finish()


@cocotb.test()
async def two_ends_per_flit(dut):
    """Two ATOMs written into a flit of a that ends a read, and two CPL_A into a flit of b. Each
    breaks the cap on messages ending in one flit: a PROTOCOL link reset at the receiver, and b
    issues neither the atomics nor the read of that flit."""
    env = await setup(dut, link_hold=LINK_HOLD)
    await env.bring_up()
    await quick_reset_recovery(env)
    stop = {"done": False}

    # two atomics beside a read, a to b
    to_b = Injector(env, "a")
    sender = cocotb.start_soon(keep_reading(env, "a", stop))
    atoms = (codec.encode_atomic(0x3C, AGENT["a"], AGENT["b"], 0x20D08, codec.AK_STORE, 0, True, False, [5])
             + codec.encode_atomic(0x3D, AGENT["a"], AGENT["b"], 0x20E10, codec.AK_SWAP, 0, False, False, [7]))
    reads = {}

    def beside_read(record):
        found = [m for m in record.messages if m.op in codec.READS]
        if not found or any(m.cap_class == "write" for m in record.messages):
            return False
        reads["addr"] = found[0]["addr"]
        return True
    for side in SIDES:
        await clear_status(env, side)
    marks = before_fault(env)
    mark = env.now("b")
    to_b.send(atoms, select=beside_read)
    await to_b.wait()
    stop["done"] = True
    await sender
    await env.cycles(100)
    await expect_protocol_reset(env, "b", marks, "two atomics ending in one flit")
    issued = issued_rows(env, "b", mark)
    if {0x20D, 0x20E, reads.get("addr", 0) >> 8} & issued:
        env.error(f"b: issued a request of the flit with two atomics ({reads}, rows {sorted(issued)[:6]})")
    env.resync_unknown()

    # two atomic completions, b to a
    stop["done"] = False
    to_a = Injector(env, "b")
    sender = cocotb.start_soon(keep_reading(env, "b", stop))
    completions = codec.encode_cpl_a(0x1E, AGENT["b"], AGENT["a"], 0x1234, True) + \
        codec.encode_cpl_a(0x1F, AGENT["b"], AGENT["a"], 0x5678, False)
    for side in SIDES:
        await clear_status(env, side)
    marks = before_fault(env)
    to_a.send(completions, select=without(("dcpl",)))
    await to_a.wait()
    stop["done"] = True
    await sender
    await env.cycles(100)
    # the specification does not say whether completions of such a flit are applied first
    await expect_protocol_reset(env, "a", marks, "two CPL_A ending in one flit", also=(ERRU_UNEXP_CPL,))
    await env.drain()
    env.resync_unknown()
    await traffic_both(env, 20)
    await env.finish()


# UNUSED FIELDS

def fill_unused(rng, units, index, op):
    """Set the unused bits of the message header at units[index] (and its operand unit)."""
    unit0 = units[index]
    if op == codec.OP_RD_L:
        units[index] |= rng.getrandbits(8) << 34 | (rng.getrandbits(22) | 1) << 42
    elif op == codec.OP_WR_L:
        units[index] |= rng.getrandbits(7) << 35 | (rng.getrandbits(22) | 1) << 42
    elif op == codec.OP_ATOM:
        units[index] |= 1 << 34 | (rng.getrandbits(22) | 1) << 42
        kind = codec.bits(unit0, 36, 35)
        if kind in (codec.AK_SWAP, codec.AK_COMPARE):
            units[index] |= rng.getrandbits(3) << 37 | 1 << 41
        if kind != codec.AK_COMPARE and not codec.bits(unit0, 40, 40):
            units[index + 2] |= (rng.getrandbits(32) | 1) << 32
    elif op in codec.COMPLETIONS:
        units[index] |= (rng.getrandbits(29) | 1) << 35
        return
    else:
        return
    units[index + 1] |= (rng.getrandbits(10) | 1) << 54


@cocotb.test()
async def unused_fields_ignored(dut):
    """Every long request header of a, the operand bits a 32-bit atomic does not use and every
    completion header of b carry ones in their unused fields, as does a CAP_REQ. Unused fields are
    ignored on receipt, so every request completes as the model gives."""
    env = await setup(dut, link_hold=LINK_HOLD)
    await env.bring_up()
    for side in SIDES:
        await clear_status(env, side)
    rng = random.Random(env.rng.getrandbits(32))
    touched = {"a": 0, "b": 0}

    def garble(side):
        ops = codec.REQUESTS if side == "a" else codec.COMPLETIONS

        def run(record):
            flit = record.flit
            if flit.ftype != codec.FT_PROT or flit.replayed:
                return None
            started = [(index, op) for index, op, _ in env.link.tx_parser[side].started if op in ops]
            if not started:
                return None
            changed = codec.flit_from_bytes(flit.to_bytes())
            for index, op in started:
                fill_unused(rng, changed.units, index, op)
            if changed.units == flit.units:
                return None
            touched[side] += len(started)
            return changed.reseal()
        return run
    for side in SIDES:
        chain(env, side, garble(side))

    # long forms above address bit 39 and with byte enables, beside short ones
    traffic = Traffic(env, "a", random.Random(env.rng.getrandbits(32)), regions=[("rw", 2), ("high", 2)],
                      sparse=0.5, wrap=0.1, fixed=0, coherent=0)
    await traffic.run(80, outstanding=16)
    await env.drain()

    # every atomic kind, one at a time
    atomics = [
        (0x8008, ATOP_STORE | 0, 2, rng.getrandbits(32)),
        (0x8104, ATOP_LOAD | 6, 2, rng.getrandbits(32)),
        (0x8210, ATOP_SWAP, 2, rng.getrandbits(32)),
        (0x8318, ATOP_SWAP, 3, rng.getrandbits(64)),
        (0x8420, ATOP_LOAD | 8 | 4, 3, rng.getrandbits(64)),
        (0x8528, ATOP_COMPARE, 3, None),
        (0x8630, ATOP_COMPARE, 4, None),
    ]
    for index, (raddr, atop, size, operand) in enumerate(atomics):
        swap = 0
        if operand is None:
            half = (1 << size) // 2
            operand = int.from_bytes(env.model.memory["b"].read(raddr, half), "little")
            swap = rng.getrandbits(8 * half)
        env.req["a"].write(env.remote("a", raddr), [atomic_beat(rng, raddr, atop, size, operand, swap)],
                           awid=0x20 + index, size=size, atop=atop)
        await env.drain()

    # a capability request with its unused bits set
    injector = Injector(env, "a")
    stop = {"done": False}
    sender = cocotb.start_soon(keep_reading(env, "a", stop))
    mark = env.now("b")
    request = codec.encode_mgt(codec.MT_CAP_REQ, index=1, last=True, empty=True)
    request[0] |= 1 << 15 | 0x2AAAAAAAAA << 26
    injector.send(request, frees={"mgt": 1}, select=no_management)
    await injector.wait()
    await env.cycles(300)
    stop["done"] = True
    await sender
    answers = [m for m in sent_messages(env, "b", mark, (codec.OP_MGT,)) if m["mtype"] == codec.MT_CAP_RSP]
    if [(m["index"], m["last"], m["empty"], m["plen"]) for m in answers] != [(1, 1, 0, 1)]:
        env.error(f"b: answered a CAP_REQ for index 1 with unused bits set with {answers}")
    env.log.info(f"unused bits set in {touched['a']} request and {touched['b']} completion headers")
    if touched["a"] < 20 or touched["b"] < 20:
        env.error(f"only {touched} headers had their unused fields set")
    for side in SIDES:
        await expect_counter(env, side, "LINK_RESET", 0)
        await expect_status(env, side, cor=0, uncor=0)
    await env.finish()


@cocotb.test()
async def row_address_low_bits(dut):
    """Address bits 7:0 of every RD_L and WR_L of a set, which the sender leaves zero. The completer
    takes the request's address with bits 7:0 cleared, so each moves its whole row as the model
    gives and b's m_axi sees only row-aligned addresses."""
    env = await setup(dut, link_hold=LINK_HOLD)
    await env.bring_up()
    for side in SIDES:
        await clear_status(env, side)
    rng = random.Random(env.rng.getrandbits(32))
    touched = {"headers": 0}

    def low_bits(record):
        flit = record.flit
        if flit.ftype != codec.FT_PROT or flit.replayed:
            return None
        started = [index for index, op, _ in env.link.tx_parser["a"].started if op in (codec.OP_RD_L, codec.OP_WR_L)]
        if not started:
            return None
        changed = codec.flit_from_bytes(flit.to_bytes())
        for index in started:
            changed.units[index + 1] |= rng.randrange(1, 256)
        touched["headers"] += len(started)
        return changed.reseal()
    env.link.mutate_when("a", low_bits)
    traffic = Traffic(env, "a", random.Random(env.rng.getrandbits(32)), regions=[("high", 1)], sparse=0.5,
                      fixed=0, coherent=0)
    await traffic.run(60, outstanding=16)
    await env.drain()
    env.link.mutate_when("a", None)
    env.log.info(f"a: low address bits set in {touched['headers']} long headers")
    if touched["headers"] < 30:
        env.error(f"a: only {touched['headers']} long headers were sent")
    for side in SIDES:
        await expect_counter(env, side, "LINK_RESET", 0)
        await expect_status(env, side, cor=0, uncor=0)
    await traffic_both(env, 20)
    await env.finish()


# INGRESS AND THE UNIT STREAM

@cocotb.test()
async def req_ingress_overflow(dut):
    """a holds every read slot of b with 64 reads held at b's memory, and then reads written into
    a's flits one per flit, for which a never had credits, fill b's 32 REQ ingress entries. The
    33rd finds REQ ingress full: b takes one PROTOCOL link reset, not before it, and issues none of
    the written reads."""
    env = await setup(dut, link_hold=LINK_HOLD, scripted=("b",))
    await env.bring_up()
    await quick_reset_recovery(env)
    held = list(range(0x300, 0x300 + env.tags))
    env.slave["b"].read_if.hold_rows.update(held)
    for index, row in enumerate(held):
        env.req["a"].read(env.remote("a", row << 8), length=1, arid=index % 8)
    await env.cycles(600)
    issued = issued_rows(env, "b") & set(held)
    if len(issued) != env.tags:
        env.error(f"b: {len(issued)} of the {env.tags} held reads reached m_axi")
    for side in SIDES:
        await clear_status(env, side)
    marks = before_fault(env)
    mark = env.now("b")
    # b's reads make a send completions, with room after them
    injector = Injector(env, "a", spacing=0)
    stop = {"done": False}
    sender = cocotb.start_soon(keep_reading(env, "b", stop))
    rows = [0x380 + k for k in range(env.ingress + 1)]
    items = [injector.send(codec.encode_read(0x80 + k, AGENT["a"], AGENT["b"], row << 8), select=without(("read",)))
             for k, row in enumerate(rows)]
    await injector.wait()
    await env.cycles(200)
    stop["done"] = True
    await sender
    arrivals = []
    for item in items:
        seq = item.done[0][1] if item.done else None
        cycle = next((r.cycle for r in env.link.rx_log["b"] if r.cycle > mark and r.accepted and r.flit.seq == seq),
                     None)
        arrivals.append(cycle)
    resets = [c for c in env.link_resets["b"][marks["b"]:]]
    env.log.info(f"b: written reads arrived at {arrivals}, link resets at {resets}")
    if None in arrivals:
        env.error("b: a written read never arrived")
    elif not resets or resets[0] < arrivals[-1] or resets[0] > arrivals[-1] + 50:
        env.error(f"b: link resets at {resets[:2]}, expected one within 50 cycles after the {len(rows)}th read "
                  f"arrived at {arrivals[-1]} and none before")
    if set(rows) & issued_rows(env, "b", mark):
        env.error(f"b: issued written reads {sorted(set(rows) & issued_rows(env, 'b', mark))[:4]}")
    await expect_protocol_reset(env, "b", marks, "a read beyond REQ ingress")
    env.slave["b"].read_if.hold_rows.clear()
    await env.drain()
    await traffic_both(env, 20)
    await env.finish()


@cocotb.test()
async def mgt_continues(dut):
    """An MGT of unknown type whose last two payload units continue into the next protocol flit.
    The unit stream runs on across flits, so b counts one unknown message and reads the two units,
    which look like CPL headers, as payload. The specification has the sender keep such messages in
    one flit and names no outcome for the receiver, so this follows the message rule alone."""
    env = await setup(dut, link_hold=LINK_HOLD)
    await env.bring_up()
    await quick_reset_recovery(env)
    for side in SIDES:
        await clear_status(env, side)
    before = await counters(env, "b", LINK_COUNTERS)
    marks = before_fault(env)
    injector = Injector(env, "a")
    stop = {"done": False}
    sender = cocotb.start_soon(keep_reading(env, "a", stop))
    payload = [0x5A5A << 16] + [codec.encode_cpl(0x50 + k, AGENT["a"], AGENT["b"])[0] for k in range(2)]
    units = codec.encode_mgt(0x7C, payload=payload)
    injector.send(units, frees={"mgt": 1}, select=no_management, span=True, start=codec.UNITS - 2)
    await injector.wait()
    await env.cycles(300)
    stop["done"] = True
    await sender
    changes = await deltas(env, "b", before)
    cor, uncor = await expect_status(env, "b")
    resets = len(env.link_resets["b"]) - marks["b"]
    env.log.info(f"b: after an MGT that continues into the next flit, counters rose by {changes}, status "
                 f"{cor:#x}/{uncor:#x}, {resets} link resets")
    if changes["MGT_UNKNOWN"] != 1 or uncor or resets:
        env.error(f"b: an unknown MGT continuing into the next flit gave CNT_MGT_UNKNOWN +{changes['MGT_UNKNOWN']}, "
                  f"uncorrectable status {uncor:#x} and {resets} link resets, expected one unknown message only")
    if resets or len(env.link_resets["a"]) > marks["a"]:
        await back_up(env, marks)
    else:
        env.fuzzy["a"] = False
        env.fuzzy["b"] = False
    await traffic_both(env, 20)
    await env.finish()


# COMPLETIONS

def last_tag(env, side, row):
    """Tag of the last request of the side to a row, from the wire."""
    found = [m["tag"] for r in env.link.tx_log[side] for m in r.messages
             if m.op in codec.REQUESTS and m["addr"] >> 8 == row]
    return found[-1] if found else None


@cocotb.test()
async def unexpected_completion_kinds(dut):
    """A CPL_A and a CPL_D for tags a never issued, a second CPL for a write that has just
    completed, and a CPL whose tag is that of a held read plus 64, beyond the layout size's tags,
    written into b's flits. a drops each, records UNEXP_CPL with one err_uncor pulse each, reads the
    CPL_D's 32 data units as data, and the held read completes with its own data."""
    env = await setup(dut, link_hold=LINK_HOLD, scripted=("b",))
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    held, row = 0x9800, 0x9700
    env.slave["b"].read_if.hold_rows.add(held >> 8)
    env.req["a"].read(env.remote("a", held), length=1, arid=1)
    await env.cycles(100)
    env.req["a"].write(env.remote("a", row), full_row(rng), awid=3)
    await env.cycles(200)
    held_tag = last_tag(env, "a", held >> 8)
    tag = last_tag(env, "a", row >> 8)
    for side in SIDES:
        await clear_status(env, side)
    pulses = env.pulses["a"]["err_uncor"]
    injector = Injector(env, "b")
    stop = {"done": False}
    sender = cocotb.start_soon(keep_reading(env, "b", stop))
    data = rng.randbytes(256)
    plan = [
        codec.encode_cpl_a(0x21, AGENT["b"], AGENT["a"], 0xABCD, False),
        codec.encode_cpl(tag, AGENT["b"], AGENT["a"]),
        codec.encode_cpl_d(0x22, AGENT["b"], AGENT["a"], data),
        codec.encode_cpl(held_tag | 0x40, AGENT["b"], AGENT["a"]),
    ]
    env.log.info(f"a: duplicate completion for tag {tag:#x}, held read on tag {held_tag:#x}")
    for units in plan:
        injector.send(units, frees={"rsp": 1}, select=without(("dcpl", "write")), span=len(units) > 20)
    await injector.wait()
    await env.cycles(300)
    stop["done"] = True
    await sender
    env.slave["b"].read_if.release(held >> 8)
    await env.drain()
    await expect_status(env, "a", cor=0, uncor=1 << ERRU_UNEXP_CPL)
    first = await env.csr_read("a", R_FIRST_ERR)
    if first != UNEXP_FIRST:
        env.error(f"a: FIRST_ERR {first:#010x}, expected UNEXP_CPL")
    seen = env.pulses["a"]["err_uncor"] - pulses
    if seen != len(plan):
        env.error(f"a: {seen} err_uncor pulses for {len(plan)} unexpected completions")
    await expect_counter(env, "a", "LINK_RESET", 0)
    if await env.link_state_of("a") != LINK_ACTIVE:
        env.error("a: link left ACTIVE after unexpected completions")
    await traffic_both(env, 30)
    await env.finish()


@cocotb.test()
async def completion_wrong_kind(dut):
    """Completions of the wrong kind for tags that a has outstanding: a CPL_A and an OKAY CPL for
    two reads, and a CPL_D for a write, each held at b's memory. The specification gives no outcome,
    so the case checks that a does not hang and that later traffic is correct."""
    env = await setup(dut, link_hold=LINK_HOLD, scripted=("b",))
    await env.bring_up()
    await env.csr_write("a", R_TAG_TIMEOUT, 6000)
    rng = random.Random(env.rng.getrandbits(32))
    rows = {"read_a": 0x9100, "read_b": 0x9200, "write": 0x9300}
    env.slave["b"].read_if.hold_rows.update({rows["read_a"] >> 8, rows["read_b"] >> 8})
    env.slave["b"].write_if.b_channel.pause = True
    env.req["a"].read(env.remote("a", rows["read_a"]), length=1, arid=1)
    env.req["a"].read(env.remote("a", rows["read_b"]), length=1, arid=2)
    env.req["a"].write(env.remote("a", rows["write"]), full_row(rng), awid=4)
    await env.cycles(200)
    tags = {name: last_tag(env, "a", row >> 8) for name, row in rows.items()}
    env.log.info(f"a: held tags {tags}")
    marks = before_fault(env)
    for queues in (env.r_expect["a"], env.b_expect["a"]):
        for queue in list(queues.values()):
            for txn in queue:
                txn.alt_status = (codec.ST_OKAY, codec.ST_SLVERR, codec.ST_DECERR)
                if txn.kind == "read":
                    txn.expect.beats = [(None, lanes, status) for _, lanes, status in txn.expect.beats]
    env.unknown_rows["b"].add(rows["write"] >> 8)
    for side in SIDES:
        await clear_status(env, side)
    pulses = env.pulses["a"]["err_uncor"]
    injector = Injector(env, "b")
    stop = {"done": False}
    sender = cocotb.start_soon(keep_reading(env, "b", stop))
    plan = [
        codec.encode_cpl_a(tags["read_a"], AGENT["b"], AGENT["a"], 0x1111, True),
        codec.encode_cpl(tags["read_b"], AGENT["b"], AGENT["a"]),
        codec.encode_cpl_d(tags["write"], AGENT["b"], AGENT["a"], rng.randbytes(256)),
    ]
    for units in plan:
        injector.send(units, frees={"rsp": 1}, select=without(("dcpl", "write")), span=len(units) > 20)
    await injector.wait()
    await env.cycles(300)
    stop["done"] = True
    await sender
    for row in rows.values():
        env.slave["b"].read_if.release(row >> 8)
    env.slave["b"].write_if.b_channel.pause = False
    await env.drain(limit=20000)
    cor, uncor = await expect_status(env, "a")
    first = await env.csr_read("a", R_FIRST_ERR)
    resets = len(env.link_resets["a"]) - marks["a"]
    statuses = {txn.addr & 0xFFFF: txn.status for txn in env.completed["a"][-3:]}
    dropped = await env.csr_read("b", R_CNT["RSP_DROP"])
    env.log.info(f"a: after wrong-kind completions, status {cor:#x}/{uncor:#x}, FIRST_ERR {first:#x}, "
                 f"{env.pulses['a']['err_uncor'] - pulses} err_uncor pulses, {resets} link resets, last statuses "
                 f"{statuses}, CNT_RSP_DROP at b {dropped}")
    if resets:
        await back_up(env, marks)
    else:
        env.fuzzy["a"] = False
        env.fuzzy["b"] = False
        env.resync_unknown()
    await traffic_both(env, 30)
    await env.finish()


async def held_reads(env, rows):
    """Reads of a held at b's memory, with any status but EXOKAY and any data allowed. Returns
    their tags."""
    env.slave["b"].read_if.hold_rows.update(row >> 8 for row in rows)
    for index, row in enumerate(rows):
        env.req["a"].read(env.remote("a", row), length=1, arid=1 + index)
    await env.cycles(200)
    tags = [last_tag(env, "a", row >> 8) for row in rows]
    for queue in list(env.r_expect["a"].values()):
        for txn in queue:
            txn.fuzzy = True
            txn.alt_status = (codec.ST_OKAY, codec.ST_SLVERR, codec.ST_DECERR)
            txn.expect.beats = [(None, lanes, status) for _, lanes, status in txn.expect.beats]
    return tags


async def written_completions(env, plan):
    """Completions written into b's flits while b reads from a, each freeing its RSP entries."""
    injector = Injector(env, "b")
    stop = {"done": False}
    sender = cocotb.start_soon(keep_reading(env, "b", stop))
    for units, count in plan:
        injector.send(units, frees={"rsp": count}, select=without(("dcpl", "write")), span=len(units) > 20)
    await injector.wait()
    await env.cycles(300)
    stop["done"] = True
    await sender


async def after_odd_completions(env, marks, what, pulses):
    cor, uncor = await expect_status(env, "a")
    first = await env.csr_read("a", R_FIRST_ERR)
    resets = len(env.link_resets["a"]) - marks["a"]
    statuses = [txn.status for txn in env.completed["a"][-2:]]
    dropped = await env.csr_read("b", R_CNT["RSP_DROP"])
    env.log.info(f"a: after {what}, status {cor:#x}/{uncor:#x}, FIRST_ERR {first:#x}, "
                 f"{env.pulses['a']['err_uncor'] - pulses} err_uncor pulses, {resets} link resets, last statuses "
                 f"{statuses}, CNT_RSP_DROP at b {dropped}")
    if resets:
        await back_up(env, marks)
    else:
        env.fuzzy["a"] = False
        env.fuzzy["b"] = False
    await traffic_both(env, 30)
    await env.finish()


@cocotb.test()
async def completion_unused_status(dut):
    """A CPL with status 1, which is not used, for a read of a held at b's memory. The specification
    gives the message no outcome, but s_axi is an AXI4 slave that answers OKAY and never EXOKAY, so
    the read must complete once with OKAY, SLVERR or DECERR."""
    env = await setup(dut, link_hold=LINK_HOLD, scripted=("b",))
    await env.bring_up()
    await env.csr_write("a", R_TAG_TIMEOUT, 6000)
    rows = [0x9400]
    tags = await held_reads(env, rows)
    marks = before_fault(env)
    for side in SIDES:
        await clear_status(env, side)
    pulses = env.pulses["a"]["err_uncor"]
    status_one = codec.encode_cpl(tags[0], AGENT["b"], AGENT["a"])
    status_one[0] |= 1 << 33
    await written_completions(env, [(status_one, 1)])
    env.slave["b"].read_if.release(rows[0] >> 8)
    await env.drain(limit=20000)
    await after_odd_completions(env, marks, "a CPL with status 1", pulses)


@cocotb.test()
async def completion_wrong_source(dut):
    """A CPL_D from source agent 0x3FF for a read of a held at b's memory. The specification gives
    no outcome, so the case checks that a does not hang and that later traffic is correct."""
    env = await setup(dut, link_hold=LINK_HOLD, scripted=("b",))
    await env.bring_up()
    await env.csr_write("a", R_TAG_TIMEOUT, 6000)
    rng = random.Random(env.rng.getrandbits(32))
    rows = [0x9500]
    tags = await held_reads(env, rows)
    marks = before_fault(env)
    for side in SIDES:
        await clear_status(env, side)
    pulses = env.pulses["a"]["err_uncor"]
    await written_completions(env, [(codec.encode_cpl_d(tags[0], 0x3FF, AGENT["a"], rng.randbytes(256)), 1)])
    env.slave["b"].read_if.release(rows[0] >> 8)
    await env.drain(limit=20000)
    await after_odd_completions(env, marks, "a CPL_D from another source", pulses)


@cocotb.test()
async def data_completion_error_status(dut):
    """A CPL_D with SLVERR and nonzero data for a read of a held at b's memory, and a CPL_A with
    DECERR and a nonzero value for a held AtomicLoad. A piece whose status is not OKAY returns zero
    data, so the read ends with SLVERR and the atomic with DECERR, both with zero data."""
    env = await setup(dut, link_hold=LINK_HOLD, scripted=("b",))
    await env.bring_up()
    await env.csr_write("a", R_TAG_TIMEOUT, 6000)
    rng = random.Random(env.rng.getrandbits(32))
    read_row, atom_addr = 0x9800, 0x9908
    env.slave["b"].read_if.hold_rows.update({read_row >> 8, atom_addr >> 8})
    env.req["a"].read(env.remote("a", read_row), length=1, arid=1)
    env.req["a"].write(env.remote("a", atom_addr), [atomic_beat(rng, atom_addr, ATOP_LOAD, 3, rng.getrandbits(64))],
                       awid=0x20, size=3, atop=ATOP_LOAD)
    await env.cycles(200)
    tags = {"read": last_tag(env, "a", read_row >> 8), "atomic": last_tag(env, "a", atom_addr >> 8)}
    for queue in list(env.r_expect["a"].values()) + list(env.b_expect["a"].values()):
        for txn in queue:
            if txn.kind == "read":
                txn.expect.beats = [(None, lanes, codec.ST_SLVERR) for _, lanes, _ in txn.expect.beats]
            else:
                txn.expect.status = codec.ST_DECERR
    env.unknown_rows["b"].add(atom_addr >> 8)
    for side in SIDES:
        await clear_status(env, side)
    pulses = env.pulses["a"]["err_uncor"]
    plan = [
        (codec.encode_cpl_d(tags["read"], AGENT["b"], AGENT["a"], rng.randbytes(256)), 1),
        (codec.encode_cpl_a(tags["atomic"], AGENT["b"], AGENT["a"], rng.getrandbits(64) | 1, True), 1),
    ]
    plan[0][0][0] |= codec.ST_SLVERR << 33
    plan[1][0][0] |= codec.ST_DECERR << 33
    await written_completions(env, plan)
    for row in (read_row, atom_addr):
        env.slave["b"].read_if.release(row >> 8)
    await env.drain(limit=20000)
    await expect_counter(env, "a", "LINK_RESET", 0)
    env.resync_unknown()
    marks = before_fault(env)
    await after_odd_completions(env, marks, "completions with data and an error status", pulses)


@cocotb.test()
async def five_completions_in_flit(dut):
    """Five CPL headers in one flit of b, one more than a flit may carry, for tags a never issued.
    The specification caps RSP headers for the sender but names no outcome at the receiver, so the
    case checks only that a does not hang and that later traffic is correct."""
    env = await setup(dut, link_hold=LINK_HOLD)
    await env.bring_up()
    await quick_reset_recovery(env)
    marks = before_fault(env)
    for side in SIDES:
        await clear_status(env, side)
    pulses = env.pulses["a"]["err_uncor"]
    five = [unit for k in range(5) for unit in codec.encode_cpl(0x70 + k, AGENT["b"], AGENT["a"])]
    await written_completions(env, [(five, 5)])
    await after_odd_completions(env, marks, "five CPL headers in one flit", pulses)


# ACK AND NAK

@cocotb.test()
async def spurious_nak(dut):
    """b's flits given a NAK three times while b accepts a's writes without fault. a replays from
    the oldest unacknowledged flit each time, and b drops and counts every replayed flit it had
    already accepted as a duplicate."""
    env = await setup(dut, link_hold=LINK_HOLD)
    await env.bring_up()
    for side in SIDES:
        await clear_status(env, side)
    state = {"left": 0, "last": -1000, "done": []}

    def nak(record):
        flit = record.flit
        if not state["left"] or flit.ftype == codec.FT_INIT or flit.nak or record.cycle - state["last"] < 300:
            return None
        newest = env.last_new_seq["a"]
        if newest is None or (newest - flit.ack) % codec.SEQ_MOD < 4:
            return None
        changed = codec.flit_from_bytes(flit.to_bytes())
        changed.nak = 1
        state["left"] -= 1
        state["last"] = record.cycle
        state["done"].append((record.cycle, flit.ack, newest))
        return changed.reseal()
    env.link.mutate_when("b", nak)
    before = {side: await counters(env, side, LINK_COUNTERS) for side in SIDES}
    mark = env.now("b")
    state["left"] = 3
    replays = len(env.lat["replay"])
    writes = Traffic(env, "a", random.Random(env.rng.getrandbits(32)), full_rows=True, sequential=True,
                     regions=[("rw", 1)])
    task = cocotb.start_soon(writes.run(500, outstanding=24, write=True))
    await wait_for(env, lambda: not state["left"], 8000, "three flits of b to give a NAK")
    await task
    await env.drain()
    await env.cycles(200)
    env.link.mutate_when("b", None)
    env.log.info(f"b: NAK set in flits at (cycle, ack, newest of a) {state['done']}")
    duplicates = sum(1 for r in env.link.rx_log["b"] if r.cycle > mark and r.good
                     and r.flit.ftype == codec.FT_PROT and not r.accepted)
    changes = {side: await deltas(env, side, before[side]) for side in SIDES}
    # a NAK whose flits are all acknowledged before the replay set is fixed replays nothing, and
    # every NAK that must replay is matched to its replay by the environment
    replays = len(env.lat["replay"]) - replays
    if changes["a"]["REPLAY"] != replays or replays < 2:
        env.error(f"a: CNT_REPLAY rose by {changes['a']['REPLAY']} for three NAKs, {replays} replays on the wire")
    if changes["b"]["DUP"] != duplicates or not duplicates:
        env.error(f"b: CNT_DUP rose by {changes['b']['DUP']}, {duplicates} replayed flits were duplicates")
    expect_zero(env, "b", changes["b"], ("NAK_TX", "CRC_ERR", "LINK_RESET"), "spurious NAKs")
    expect_zero(env, "a", changes["a"], ("NAK_TX", "CRC_ERR", "LINK_RESET"), "spurious NAKs")
    await expect_status(env, "a", cor=1 << ERRC_REPLAY, uncor=0)
    await expect_status(env, "b", cor=0, uncor=0)
    await env.finish()


@cocotb.test()
async def discard_and_duplicates(dut):
    """Idle flits of a rewritten at rest as empty protocol flits: one 5 ahead of the number b
    expects starts discard with one NAK, one 9 ahead and a duplicate during that discard send no
    further NAK, the duplicate is counted, and a's next real flit ends the discard. Then a
    duplicate flit of b with NAK set, under a's writes, is dropped and counted at a and still
    starts a replay."""
    env = await setup(dut, link_hold=LINK_HOLD)
    await env.bring_up()
    await env.csr_write("b", R_NAK_TIMER, 8000)
    for side in SIDES:
        await clear_status(env, side)
    rng = random.Random(env.rng.getrandbits(32))
    latest = {"a": -1000, "b": -1000}

    def watch(record):
        if record.flit.ftype == codec.FT_PROT:
            latest[record.side] = record.cycle
    env.link.tx_listeners.append(watch)
    state = {"offset": None, "nak": 0, "sent": []}

    def forge(sender):
        receiver = PEER[sender]

        def run(record):
            flit = record.flit
            if state["offset"] is None or flit.ftype != codec.FT_IDLE:
                return None
            if sender == "a" and record.cycle - latest["a"] < 3 * env.link.dirs["a"].delay + 16:
                return None
            if sender == "b":
                newest = env.last_new_seq["a"]
                if newest is None or (newest - env.link.expected["a"] + 1) % codec.SEQ_MOD < 4:
                    return None
            seq = (env.link.expected[receiver] + state["offset"]) % codec.SEQ_MOD
            units = [0] * codec.UNITS
            if seq % codec.CU_CADENCE == 0:
                units[0] = flit.units[0]
            state["sent"].append((sender, record.cycle, seq, env.link.expected[receiver]))
            state["offset"] = None
            return codec.Flit(ftype=codec.FT_PROT, seq=seq, ack=flit.ack, nak=state["nak"], units=units)
        return run

    # gaps and a duplicate during discard, a to b
    before = await counters(env, "b", LINK_COUNTERS)
    env.link.mutate_when("a", forge("a"))
    for offset in (5, 9, -1):
        state["offset"] = offset
        await wait_for(env, lambda: state["offset"] is None, 3000, "an idle flit of a")
    env.link.mutate_when("a", None)
    await env.cycles(100)
    mid = await deltas(env, "b", before)
    env.req["a"].write(env.remote("a", 0x9600), full_row(rng), awid=2)
    await env.drain()
    await env.cycles(200)
    changes = await deltas(env, "b", before)
    env.log.info(f"a: forged flits {state['sent']}; b counters rose by {mid} in discard, {changes} in all")
    if changes["NAK_TX"] != 1 or changes["DUP"] != 1 or mid["FLIT_RX"]:
        env.error(f"b: two gaps and a duplicate in one discard gave CNT_NAK_TX +{changes['NAK_TX']} and "
                  f"CNT_DUP +{changes['DUP']}, expected one NAK and one duplicate")
    expect_zero(env, "b", changes, ("CRC_ERR", "LINK_RESET", "REPLAY"), "gaps and a duplicate")
    if not changes["FLIT_RX"]:
        env.error("b: accepted no flit of a after the discard")

    # a duplicate with NAK set, b to a
    before = await counters(env, "a", LINK_COUNTERS)
    replays = len(env.lat["replay"])
    writes = Traffic(env, "a", random.Random(env.rng.getrandbits(32)), full_rows=True, sequential=True,
                     regions=[("rw", 1)])
    task = cocotb.start_soon(writes.run(200, outstanding=24, write=True))
    await env.cycles(200)
    state["nak"] = 1
    state["offset"] = -1
    env.link.mutate_when("b", forge("b"))
    await wait_for(env, lambda: state["offset"] is None, 3000, "an idle flit of b")
    env.link.mutate_when("b", None)
    await task
    await env.drain()
    changes = await deltas(env, "a", before)
    replays = len(env.lat["replay"]) - replays
    env.log.info(f"b: forged flit {state['sent'][-1]}; a counters rose by {changes}, {replays} replays")
    if changes["DUP"] != 1 or changes["REPLAY"] != 1 or replays != 1:
        env.error(f"a: a duplicate with NAK set gave CNT_DUP +{changes['DUP']}, CNT_REPLAY +{changes['REPLAY']} "
                  f"and {replays} replays, expected one each")
    await expect_status(env, "a", cor=1 << ERRC_REPLAY, uncor=0)
    await expect_status(env, "b", uncor=0)
    await env.finish()


@cocotb.test()
async def replayed_bit_on_new_flits(dut):
    """a's new protocol flits sent with the replayed bit set. A flit is accepted on its sequence
    number alone, so b takes each once and every request completes."""
    env = await setup(dut, link_hold=LINK_HOLD)
    await env.bring_up()
    for side in SIDES:
        await clear_status(env, side)
    marked = {"flits": 0}

    def replayed(record):
        flit = record.flit
        if flit.ftype != codec.FT_PROT or flit.replayed:
            return None
        changed = codec.flit_from_bytes(flit.to_bytes())
        changed.replayed = 1
        marked["flits"] += 1
        return changed.reseal()
    env.link.mutate_when("a", replayed)
    before = await counters(env, "b", LINK_COUNTERS)
    await traffic_both(env, 60)
    await env.drain()
    env.link.mutate_when("a", None)
    changes = await deltas(env, "b", before)
    env.log.info(f"a: {marked['flits']} new flits marked replayed, b counters rose by {changes}")
    if changes["FLIT_RX"] < marked["flits"]:
        env.error(f"b: CNT_FLIT_RX rose by {changes['FLIT_RX']} for {marked['flits']} flits of a")
    expect_zero(env, "b", changes, ("DUP", "NAK_TX", "CRC_ERR", "LINK_RESET"), "new flits marked replayed")
    for side in SIDES:
        await expect_status(env, side, cor=0, uncor=0)
    await env.finish()


@cocotb.test()
async def ack_beyond_sent(dut):
    """An idle flit of b at rest with an ack 100 flits ahead of the newest that a has sent, and a
    later one 100 flits behind. The specification gives no outcome, so the case checks that traffic
    with two corrupted flits of a still completes, through a link reset if one is taken."""
    env = await setup(dut, link_hold=LINK_HOLD)
    await env.bring_up()
    await quick_reset_recovery(env)
    await traffic_both(env, 20)
    await env.drain()
    for side in SIDES:
        await clear_status(env, side)
    marks = before_fault(env)
    before = await counters(env, "a", LINK_COUNTERS)
    state = {"offset": None, "done": []}

    def ack(record):
        flit = record.flit
        if state["offset"] is None or flit.ftype != codec.FT_IDLE:
            return None
        newest = env.last_new_seq["a"] or 0
        changed = codec.flit_from_bytes(flit.to_bytes())
        changed.ack = (newest + state["offset"]) % codec.SEQ_MOD
        state["done"].append((record.cycle, newest, changed.ack))
        state["offset"] = None
        return changed.reseal()
    env.link.mutate_when("b", ack)
    for offset in (100, -100):
        await env.cycles(300)
        state["offset"] = offset
        await wait_for(env, lambda: state["offset"] is None, 2000, "an idle flit of b")
    await env.cycles(300)
    env.link.mutate_when("b", None)
    bad = {"left": 2, "last": -1000}

    def corrupt(record):
        if bad["left"] and record.flit.ftype == codec.FT_PROT and not record.flit.replayed \
                and record.cycle - bad["last"] > 300:
            bad["left"] -= 1
            bad["last"] = record.cycle
            return True
        return False
    env.link.corrupt_when("a", corrupt)
    await traffic_both(env, 40)
    await env.drain(limit=30000)
    env.link.corrupt_when("a", None)
    changes = await deltas(env, "a", before)
    cor, uncor = await expect_status(env, "a")
    resets = len(env.link_resets["a"]) - marks["a"]
    env.log.info(f"a: acks written {state['done']}; then {resets} link resets, status {cor:#x}/{uncor:#x}, "
                 f"counters rose by {changes}")
    if resets:
        await back_up(env, marks)
    else:
        env.fuzzy["a"] = False
        env.fuzzy["b"] = False
    await traffic_both(env, 20)
    await env.finish()


# REQUESTS

@cocotb.test()
async def misaligned_atomic(dut):
    """ATOMs whose address is not aligned to their size, written into a's flits: b completes each
    with an SLVERR CPL and no access on m_axi, and a records UNEXP_CPL for the tags it never
    issued."""
    env = await setup(dut, link_hold=LINK_HOLD)
    await env.bring_up()
    for side in SIDES:
        await clear_status(env, side)
    # tags above 63 are never outstanding at the layout size, and rows above 0x200 see no other traffic
    row = 0x209
    env.touched_rows["b"].add(row)
    injector = Injector(env, "a")
    stop = {"done": False}
    sender = cocotb.start_soon(keep_reading(env, "a", stop))
    mark = env.now("b")
    pulses = env.pulses["a"]["err_uncor"]
    plan = {
        0x6C: codec.encode_atomic(0x6C, AGENT["a"], AGENT["b"], row << 8 | 0x04, codec.AK_LOAD, 0, True, False, [3]),
        0x6D: codec.encode_atomic(0x6D, AGENT["a"], AGENT["b"], row << 8 | 0x22, codec.AK_SWAP, 0, False, False, [9]),
        0x6E: codec.encode_atomic(0x6E, AGENT["a"], AGENT["b"], row << 8 | 0x4C, codec.AK_COMPARE, 0, True, False,
                                  [0, 1]),
    }
    for units in plan.values():
        injector.send(units, frees={"req": 1, "dat": 1}, select=without(("write",)))
    await injector.wait()
    await env.cycles(300)
    stop["done"] = True
    await sender
    answers = {m["tag"]: m for m in sent_messages(env, "b", mark, codec.COMPLETIONS) if m["tag"] in plan}
    for tag in plan:
        message = answers.get(tag)
        if message is None or message.op != codec.OP_CPL or message["status"] != codec.ST_SLVERR:
            env.error(f"b: misaligned ATOM with tag {tag:#x} answered with {message}, expected an SLVERR CPL")
    if row in issued_rows(env, "b", mark):
        env.error("b: m_axi access for a misaligned ATOM")
    await expect_status(env, "b", cor=0, uncor=0)
    await expect_status(env, "a", cor=0, uncor=1 << ERRU_UNEXP_CPL)
    if env.pulses["a"]["err_uncor"] - pulses != len(plan):
        env.error(f"a: {env.pulses['a']['err_uncor'] - pulses} err_uncor pulses for {len(plan)} completions of "
                  f"tags it never issued")
    for side in SIDES:
        await expect_counter(env, side, "LINK_RESET", 0)
    await traffic_both(env, 20)
    await env.finish()


@cocotb.test()
async def request_foreign_destination(dut):
    """Two atomics whose destination agent is not b (0x3FF and 0x000), written into a's flits. The
    specification gives no outcome, so the case logs what b does and checks that the link stays
    usable and later traffic is correct."""
    env = await setup(dut, link_hold=LINK_HOLD)
    await env.bring_up()
    await quick_reset_recovery(env)
    rng = random.Random(env.rng.getrandbits(32))
    for side in SIDES:
        await clear_status(env, side)
    rows = (0x20A, 0x20B)
    for row in rows:
        env.unknown_rows["b"].add(row)
        env.touched_rows["b"].add(row)
    marks = before_fault(env)
    injector = Injector(env, "a")
    stop = {"done": False}
    sender = cocotb.start_soon(keep_reading(env, "a", stop))
    mark = env.now("b")
    tags = (0x6A, 0x6B)
    for tag, row, agent in zip(tags, rows, (0x3FF, 0x000)):
        injector.send(codec.encode_atomic(tag, AGENT["a"], agent, row << 8, codec.AK_STORE, 0, False, False,
                                          [rng.getrandbits(32)]), frees={"req": 1, "dat": 1},
                      select=without(("write",)))
    await injector.wait()
    await env.cycles(400)
    stop["done"] = True
    await sender
    issued = issued_rows(env, "b", mark) & set(rows)
    answers = [m for m in sent_messages(env, "b", mark, codec.COMPLETIONS) if m["tag"] in tags]
    resets = len(env.link_resets["b"]) - marks["b"]
    cor, uncor = await expect_status(env, "b")
    requester = await expect_status(env, "a")
    env.log.info(f"b: foreign-destination requests issued to rows {sorted(issued)}, answered {answers}, "
                 f"{resets} link resets, status {cor:#x}/{uncor:#x}, a's status {requester[0]:#x}/{requester[1]:#x}")
    for channel in ("aw", "ar"):
        queue = env.issue_queue["b"][channel]
        kept = [entry for entry in queue if entry[1]["addr"] >> 8 not in rows]
        queue.clear()
        queue.extend(kept)
    if resets or len(env.link_resets["a"]) > marks["a"]:
        await back_up(env, marks)
    else:
        env.fuzzy["a"] = False
        env.fuzzy["b"] = False
        env.resync_unknown()
    await traffic_both(env, 20)
    await env.finish()


# MANAGEMENT

@cocotb.test()
async def mgt_payload_count(dut):
    """A CAP_REQ whose header gives three payload units that look like CPL headers, followed in
    the same flit by one CPL for a tag b never issued. b reads the payload as payload, so exactly one
    unexpected completion is recorded. Then an RSTPREP_RSP that b never asked for. What b answers to
    either is not specified and is only logged."""
    env = await setup(dut, link_hold=LINK_HOLD)
    await env.bring_up()
    await quick_reset_recovery(env)
    for side in SIDES:
        await clear_status(env, side)
    injector = Injector(env, "a")
    stop = {"done": False}
    sender = cocotb.start_soon(keep_reading(env, "a", stop))
    mark = env.now("b")
    pulses = env.pulses["b"]["err_uncor"]
    payload = [codec.encode_cpl(0x10 + k, AGENT["a"], AGENT["b"])[0] for k in range(3)]
    units = codec.encode_mgt(codec.MT_CAP_REQ, index=0, payload=payload) + \
        codec.encode_cpl(0x13, AGENT["a"], AGENT["b"])
    injector.send(units, frees={"mgt": 1, "rsp": 1}, select=no_management)
    await injector.wait()
    await env.cycles(300)
    seen = env.pulses["b"]["err_uncor"] - pulses
    await expect_status(env, "b", cor=0, uncor=1 << ERRU_UNEXP_CPL)
    if seen != 1:
        env.error(f"b: {seen} err_uncor pulses for one unexpected completion after a CAP_REQ with payload")
    answers = [m for m in sent_messages(env, "b", mark, (codec.OP_MGT,))]
    env.log.info(f"b: answered the CAP_REQ with three payload units with {answers}")

    # reset-prepare response without a request
    marks = before_fault(env)
    mark = env.now("b")
    injector.send(codec.encode_mgt(codec.MT_RSTPREP_RSP), frees={"mgt": 1}, select=no_management)
    await injector.wait()
    await env.cycles(400)
    stop["done"] = True
    await sender
    state = await env.csr_read("b", R_STATUS)
    resets = len(env.link_resets["b"]) - marks["b"]
    cor, uncor = await expect_status(env, "b")
    env.log.info(f"b: after an RSTPREP_RSP it never asked for, STATUS {state:#x}, {resets} link resets, "
                 f"status {cor:#x}/{uncor:#x}")
    if resets or len(env.link_resets["a"]) > marks["a"]:
        await back_up(env, marks)
    else:
        env.fuzzy["a"] = False
        env.fuzzy["b"] = False
    if await env.link_state_of("b") != LINK_ACTIVE:
        env.error(f"b: link state {await env.link_state_of('b')} 400 cycles after an RSTPREP_RSP it never "
                  f"asked for, and no link reset")
    await traffic_both(env, 20)
    await env.finish()


# TIME SYNC

@cocotb.test()
async def tsync_wrong_number(dut):
    """A TSYNC_RSP numbered one past the open exchange, written into a flit of the root while the
    endpoint waits for the real answer, until two have reached it first. Each is stale, and the open
    exchange still completes with the real answer."""
    env = await setup(dut, link_hold=LINK_HOLD, delay=100)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    requests = []

    def watch(record):
        if record.side == "b":
            for message in record.messages:
                if message.op == codec.OP_MGT and message["mtype"] == codec.MT_TSYNC_REQ:
                    requests.append((record.cycle, message["index"]))
    env.link.tx_listeners.append(watch)
    injector = Injector(env, "a", spacing=0)
    stop = {"done": False}
    sender = cocotb.start_soon(keep_reading(env, "a", stop))
    before = {name: await env.csr_read("b", addr) for name, addr in R_CNT_TSYNC.items()}
    for side in SIDES:
        await env.csr_write(side, R_TSYNC_CFG, 10 | TSYNC_EN)
    early = 0
    written = 0
    while early < 2 and written < 6:
        count = len(requests)
        await wait_for(env, lambda: len(requests) > count, 4000, "a TSYNC_REQ of b", side="b")
        request = requests[-1]
        number = (request[1] + 1) & 0xFF
        units = codec.encode_mgt(codec.MT_TSYNC_RSP, index=number, payload=[rng.getrandbits(64) for _ in range(3)])
        item = injector.send(units, frees={"mgt": 1}, select=no_management)
        await injector.wait()
        written += 1
        await env.cycles(400, "b")
        # only a stale answer that reaches b before the real one meets an open exchange
        real = [r.cycle for r in env.link.tx_log["a"] if r.cycle > request[0] for m in r.messages
                if m.op == codec.OP_MGT and m["mtype"] == codec.MT_TSYNC_RSP and m["index"] == request[1]]
        if real and item.done and item.done[0][0] < real[0]:
            early += 1
        env.log.info(f"a: TSYNC_RSP {number} written at {item.done} for request {request}, real answer at {real}")
    if early < 2:
        env.error(f"only {early} of {written} stale answers were written before the real answer")
    await env.cycles(1500, "b")
    for side in SIDES:
        await env.csr_write(side, R_TSYNC_CFG, 10)
    await env.cycles(400, "b")
    stop["done"] = True
    await sender
    after = {name: await env.csr_read("b", addr) for name, addr in R_CNT_TSYNC.items()}
    change = {name: (after[name] - before[name]) % (1 << 32) for name in after}
    env.log.info(f"b: {len(requests)} requests, time-sync counters rose by {change}")
    if change["STALE"] != written or change["LOST"] or change["DONE"] != len(requests):
        env.error(f"b: time-sync counters rose by {change} for {len(requests)} requests and {written} stale answers, "
                  f"expected every exchange done and two stale")
    for side in SIDES:
        await expect_status(env, side, cor=0, uncor=0)
    await env.finish()


# WINDOW TABLE WRITTEN BETWEEN TWO LOOKUPS

RACE_WINDOW = 8                             # above the environment's own windows
RACE_BASE = 0x150000                        # rows 0x1500 and 0x1501, in the hole of the address map
RACE_DELAY = 40
RACE_OFFSETS = range(-4, 21)


async def keep_writing(env, side, stop):
    """Full-row writes to rows no other request touches, so the peer keeps sending CPL flits."""
    traffic = Traffic(env, side, random.Random(env.rng.getrandbits(32)), full_rows=True, sequential=True,
                      regions=[("rw", 1)])
    traffic.next_row = 0x600
    while not stop["done"]:
        await traffic.run(8, write=True)


async def timed_write(port, edges, addr, value):
    """An APB write whose setup phase is in the cycle after the given number of edges. Returns the
    number of edges from the start to the cycle with pready."""
    for _ in range(edges):
        await RisingEdge(port.clk)
    result = await port.write(addr, value)
    return edges + 1 + result.waits


def outcome(env, side, after, tag, accepted):
    """Status of the completion the side sent for a tag: OKAY for the accepting kind, else the
    refusal status."""
    for record in env.link.tx_log[side]:
        if record.cycle <= after or record.flit.ftype != codec.FT_PROT or record.flit.replayed:
            continue
        for message in record.messages:
            if message.op in codec.COMPLETIONS and message["tag"] == tag:
                if message.op == accepted and message["status"] == codec.ST_OKAY:
                    return codec.ST_OKAY
                if message.op == codec.OP_CPL and message["status"] != codec.ST_OKAY:
                    return message["status"]
                return f"{codec.OP_NAMES[message.op]} status {message['status']}"
    return None


def race_request(env, kind, tag):
    """Units of one request of b to a, the read to the first row and the atomic to the second, with
    the completion that accepts it."""
    if kind == "read":
        return codec.encode_read(tag, AGENT["b"], AGENT["a"], RACE_BASE), codec.OP_CPL_D
    return (codec.encode_atomic(tag, AGENT["b"], AGENT["a"], RACE_BASE + 0x108, codec.AK_SWAP, 0, True, False,
                                [env.rng.getrandbits(64)]), codec.OP_CPL_A)


@cocotb.test()
async def window_write_between_lookups(dut):
    """One window of a covers two rows with R, W and A. A flit of b ends an RD_S of the first row and
    then an ATOM to the second, and later the same two in the other order. A WIN_CTRL write that
    clears the valid bit completes at offsets from -4 to 20 cycles of the flit's last beat on a's
    pcs_rx, and then one that grants the window. The two requests see the table in arrival order:
    both the old table, the first the old and the second the new, or both the new, and the sweep
    runs from both new to both old."""
    env = await setup(dut, link_hold=LINK_HOLD, delay=RACE_DELAY)
    await env.bring_up()
    for side in SIDES:
        await clear_status(env, side)
    port = ApbPort(env.dut, "a_s_apb", env.ports["a"].clk)
    rows = {"read": RACE_BASE >> 8, "atomic": (RACE_BASE >> 8) + 1}
    granted = Window(RACE_BASE, RACE_BASE + 0x1FF)
    withdrawn = Window(RACE_BASE, RACE_BASE + 0x1FF, valid=False)
    await env.csr_write("a", R_WIN_INDEX, RACE_WINDOW)
    await env.csr_write("a", R_WIN_BASE_LO, granted.base & 0xFFFFFF00)
    await env.csr_write("a", R_WIN_BASE_HI, granted.base >> 32)
    await env.csr_write("a", R_WIN_LIMIT_LO, granted.limit & 0xFFFFFF00)
    await env.csr_write("a", R_WIN_LIMIT_HI, granted.limit >> 32)

    # statuses from the model, per table and kind
    tables = {}
    for name, window in (("granted", granted), ("withdrawn", withdrawn)):
        model = GslModel()
        model.set_window("a", RACE_WINDOW, window)
        tables[name] = {kind: model.completer_status("a", row, kind) for kind, row in rows.items()}

    injector = Injector(env, "b", spacing=60)
    stop = {"done": False}
    writer = cocotb.start_soon(keep_writing(env, "a", stop))
    trial = {}

    def launched(record):
        # beat 1 of the flit is on b's pcs_tx now, so its last beat reaches a's pcs_rx in RACE_DELAY cycles
        item = trial.get("item")
        if item is None or not item.done or "task" in trial:
            return None
        trial["flit"] = record
        trial["now"] = env.now("a")
        arrival = record.cycle + 1 + RACE_DELAY
        edges = arrival + trial["offset"] - 2 - trial["now"]
        trial["task"] = cocotb.start_soon(timed_write(port, edges, R_WIN_CTRL, trial["after"].ctrl))
        return None
    chain(env, "b", launched)

    orders = (("read", "atomic"), ("atomic", "read"))
    changes = (("granted", "withdrawn"), ("withdrawn", "granted"))
    tag = 0x80
    results = []
    for order in orders:
        for before, after in changes:
            for offset in RACE_OFFSETS:
                await env.csr_write("a", R_WIN_CTRL, (granted if before == "granted" else withdrawn).ctrl)
                await env.cycles(20, "a")
                mark = env.now("a")
                units, tags, accepts = [], [], []
                for kind in order:
                    request, accepted = race_request(env, kind, tag)
                    units += request
                    tags.append(tag)
                    accepts.append(accepted)
                    tag += 1
                trial.clear()
                trial.update(offset=offset, after=granted if after == "granted" else withdrawn)
                trial["item"] = injector.send(units, frees={"req": 2, "dat": 1},
                                              select=without(("read", "write", "dcpl")))
                await injector.wait(limit=4000)
                if "task" not in trial:
                    env.error(f"{order}: no flit of b carried the two requests for offset {offset}")
                    continue
                ready = trial["now"] + await trial["task"]
                await wait_for(env, lambda: all(outcome(env, "a", mark, t, k) is not None
                                                for t, k in zip(tags, accepts)), 2000, "both completions of a")
                arrivals = [r.cycle for r in env.link.rx_log["a"] if r.tx is trial["flit"] and r.accepted]
                if not arrivals:
                    env.error(f"{order}: a did not accept the flit with the two requests for offset {offset}")
                    continue
                got = tuple(outcome(env, "a", mark, t, k) for t, k in zip(tags, accepts))
                results.append((order, before, ready - arrivals[0], got))
    stop["done"] = True
    await writer

    names = {"both new": 0, "first old, second new": 1, "both old": 2}
    for order in orders:
        for before, after in changes:
            old = tuple(tables[before][kind] for kind in order)
            new = tuple(tables[after][kind] for kind in order)
            allowed = {old: "both old", (old[0], new[1]): "first old, second new", new: "both new"}
            what = f"{order[0]} then {order[1]}, window {before} then {after}"
            sweep = sorted((offset, got) for kinds, first, offset, got in results if kinds == order and first == before)
            env.log.info(f"{what}, WIN_CTRL pready offset from the last beat and statuses: {sweep}")
            for offset, got in sweep:
                if got not in allowed:
                    env.error(f"{what}, WIN_CTRL pready {offset} cycles after the flit: completed {got}, old "
                              f"table {old}, new table {new}")
            seen = [allowed.get(got) for _, got in sweep]
            if not sweep or seen[0] != "both new" or seen[-1] != "both old":
                env.error(f"{what}: the sweep does not run from both new to both old ({seen})")
            ranks = [names.get(name, -1) for name in seen]
            if ranks != sorted(ranks):
                env.error(f"{what}: a later WIN_CTRL write took effect from an earlier request ({seen})")
    if port.errors:
        env.error(port.errors[0])

    # every completion went to tags b never issued
    await env.drain()
    await expect_status(env, "a", cor=0, uncor=0)
    await expect_status(env, "b", cor=0, uncor=1 << ERRU_UNEXP_CPL)
    for side in SIDES:
        await expect_counter(env, side, "LINK_RESET", 0)
    await env.finish()
