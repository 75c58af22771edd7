import random
from collections import deque

import cocotb
from cocotb.triggers import Event, First, ReadOnly, RisingEdge, Timer

import cocotb_time as timebench
import gsl_codec as codec
from gsl_env import (
    AGENT, CTRL_LINK_EN, CTRL_LINK_RESET, CTRL_ROOT, CTRL_RSTPREP, ERRC_BAD_FLIT, ERRC_MGT_POISON, ERRC_PEER_RESET, ERRC_REPLAY, R_AGENT,
    R_CNT, R_CTRL, R_ERR_COR_MASK, R_ERR_COR_STATUS, R_ERR_UNCOR_MASK, R_ERR_UNCOR_STATUS, R_FIRST_ERR, R_LINK_HOLD,
    R_PEER_CAP0_HI, R_PEER_CAP0_LO, R_PEER_CAP1_HI, R_PEER_CAP1_LO, R_NAK_TIMER, R_REPLAY_TIMER,
    LAT_WRITE, R_RESP_LIFETIME, R_RETRY_LIMIT, R_STATUS, T_REPLAY,
)
from gsl_linkmodel import PEER, Beat
from gsl_model import LINK_ACTIVE, LINK_DOWN, LINK_RSTPREP
from gsl_traffic import Traffic
from cocotb_errors import (
    ERRU_LINK_DOWN, ERRU_RETRY_LIMIT, ERRU_UNEXP_CPL, FIRST_UNCOR, FIRST_VALID, R_CNT_TSYNC, R_TSYNC_CFG, TSYNC_EN, MgtInjector,
    back_up, before_fault, clear_status, drive_w, expect_status, full_row, hold_until_taken, keep_sending, set_aw, setup,
    traffic_both,
)
from cocotb_top import cap_vectors

SIDES = ("a", "b")
COUNTERS = ("FLIT_TX", "FLIT_RX", "CRC_ERR", "NAK_TX", "REPLAY", "DUP")
# cycles either side of a register access in which a counted event may fall on either side of it
EDGE_SLACK = 20
# a duplicate makes an ack due, and an idle flit carries it in the next free slot
ACK_AGAIN_BOUND = 48
# ACK_CFG.T at its reset value, and a generous allowance for the receive check and the calendar,
# for which the specification gives no figure
ACK_T = 32
ACK_SLACK = 48

R_TB_INCR_NS = 0x060
R_TB_INCR_FRAC = 0x064
R_TSYNC_INCR_NS = 0x0BC
R_TSYNC_INCR_FRAC = 0x0C0
R_TSYNC_OFFSET = 0x0C4


# WIRE RECORDS

class WireLog:
    """Flits on both ends of the wire, with the link fields of every transmission checked."""

    def __init__(self, env):
        self.env = env
        self.tx = {side: [] for side in SIDES}
        self.rx = {side: [] for side in SIDES}
        self.stray = {side: [] for side in SIDES}
        self.last_ack = {side: None for side in SIDES}
        self.last_counts = {side: None for side in SIDES}
        self.unacked = {side: deque() for side in SIDES}     # (cycle, seq) accepted, not yet acked
        self.ack_late = {side: 0 for side in SIDES}
        self.ack_worst = {side: 0 for side in SIDES}
        self.last_init = {side: -1 for side in SIDES}
        env.link.tx_listeners.append(self._on_tx)
        env.link.rx_listeners.append(self._on_rx)

    def _on_tx(self, record):
        side = record.side
        flit = record.flit
        self.tx[side].append(record)
        if flit.ftype == codec.FT_INIT:
            self.last_ack[side] = None
            self.last_counts[side] = None
            self.unacked[side].clear()
            self.last_init[side] = record.cycle
            return
        link = self.env.link

        # after a link reset only the flit already begun is finished, then init flits follow
        resets = self.env.link_resets[side]
        if resets and record.cycle > resets[-1] and self.last_init[side] < resets[-1]:
            self.env.error(f"{side}: flit type {flit.ftype} starts at cycle {record.cycle}, after the link reset in "
                           f"cycle {resets[-1]} and before any init flit")
        what = f"{side}: {'replayed ' if flit.replayed else ''}flit {flit.seq} type {flit.ftype} at cycle {record.cycle}"

        # ack never ahead of acceptance, never behind the previous flit
        if link.booted[side]:
            accepted = (link.expected[side] - 1) % codec.SEQ_MOD
            if (accepted - flit.ack) % codec.SEQ_MOD >= codec.SEQ_MOD // 2:
                self.env.error(f"{what} acks {flit.ack}, the receiver has accepted up to {accepted}")
        previous = self.last_ack[side]
        if previous is not None and (flit.ack - previous) % codec.SEQ_MOD >= codec.SEQ_MOD // 2:
            self.env.error(f"{what} acks {flit.ack}, older than the ack {previous} sent before it")
        self.last_ack[side] = flit.ack

        # credit counts only grow, replays included
        if flit.cu:
            counts = codec.unpack_credit_unit(flit.units[0])
            before = self.last_counts[side]
            if before is not None:
                for name in ("req", "rsp", "dat", "mgt"):
                    if (counts[name] - before[name]) % codec.SEQ_MOD >= codec.SEQ_MOD // 2:
                        self.env.error(f"{what} returns {name} count {counts[name]}, older than "
                                       f"{before[name]} sent before it")
            self.last_counts[side] = counts

        # every accepted flit acknowledged within ACK_CFG.T and the allowance
        pending = self.unacked[side]
        while pending and (flit.ack - pending[0][1]) % codec.SEQ_MOD < codec.SEQ_MOD // 2:
            accepted, _ = pending.popleft()
            self.ack_worst[side] = max(self.ack_worst[side], record.cycle - accepted)
        if pending and record.cycle - pending[0][0] > ACK_T + ACK_SLACK:
            if not self.ack_late[side]:
                self.env.error(f"{what} acks {flit.ack}, flit {pending[0][1]} was accepted at cycle "
                               f"{pending[0][0]} and is still not acknowledged")
            self.ack_late[side] += 1

    def _on_rx(self, record):
        side = record.side
        flit = record.flit
        link = self.env.link
        record.dup = False
        if record.good and flit.ftype == codec.FT_PROT and link.booted[side] and not record.accepted:
            behind = (link.expected[side] - flit.seq) % codec.SEQ_MOD
            record.dup = 1 <= behind <= codec.SEQ_MOD // 2
        if record.accepted:
            self.unacked[side].append((record.cycle, flit.seq))
        self.rx[side].append(record)

    # cycles of the events each counter counts, in the counting side's cycles

    def events(self, side, name):
        if name == "FLIT_TX":
            return [r.cycle for r in self.tx[side]]
        if name == "NAK_TX":
            return [r.cycle for r in self.tx[side] if r.flit.nak and r.flit.ftype != codec.FT_INIT]
        if name == "REPLAY":
            return self.replay_starts(side)
        if name == "FLIT_RX":
            return [r.cycle for r in self.rx[side] if r.accepted]
        if name == "DUP":
            return [r.cycle for r in self.rx[side] if r.dup]
        if name == "CRC_ERR":
            return sorted([r.cycle for r in self.rx[side] if not r.good] + self.stray[side])
        raise ValueError(name)

    def replay_gaps(self, side, after=0):
        """(flits replayed, cycles from the last replayed flit to the next new flit) of each replay
        that a new flit follows, first beat to first beat."""
        found = []
        run = []
        for record in self.tx[side]:
            flit = record.flit
            if record.cycle <= after or flit.ftype == codec.FT_INIT:
                run = []
                continue
            if flit.ftype == codec.FT_PROT and flit.replayed:
                if run and flit.seq != (run[-1].flit.seq + 1) % codec.SEQ_MOD:
                    run = []
                run.append(record)
            elif flit.ftype == codec.FT_PROT and run:
                found.append((len(run), record.cycle - run[-1].cycle))
                run = []
        return found

    def replay_ends(self, side, after=0):
        """(last flit replayed, newest new flit sent before the replay began) of each replay that a
        new flit follows. A replay runs up to the newest flit scheduled, so the two are equal."""
        found = []
        newest = None
        run = []
        for record in self.tx[side]:
            flit = record.flit
            if flit.ftype == codec.FT_INIT:
                newest, run = None, []
                continue
            if flit.ftype != codec.FT_PROT:
                continue
            if flit.replayed:
                if run and flit.seq != (run[-1].flit.seq + 1) % codec.SEQ_MOD:
                    run = []
                if not run:
                    start_newest = newest
                run.append(record)
                continue
            if run and record.cycle > after:
                found.append((run[-1].flit.seq, start_newest, run[0].cycle))
            run = []
            newest = flit.seq
        return found

    def check_replay_ends(self, side, after=0):
        ends = self.replay_ends(side, after)
        for last, newest, start in ends:
            if last != newest:
                self.env.error(f"{side}: replay from cycle {start} ends with flit {last}, the newest flit sent "
                               f"before it is {newest}")
        return ends

    def replay_starts(self, side):
        starts = []
        previous = None
        for record in self.tx[side]:
            flit = record.flit
            if flit.ftype == codec.FT_PROT and flit.replayed:
                follows = (previous is not None and previous.flit.ftype == codec.FT_PROT and previous.flit.replayed
                           and flit.seq == (previous.flit.seq + 1) % codec.SEQ_MOD)
                if not follows:
                    starts.append(record.cycle)
            previous = record
        return starts


class CounterWindow:
    """Counter values read at two instants, compared with the events on the wire between them."""

    def __init__(self, env, wire):
        self.env = env
        self.wire = wire
        self.first = {}

    async def read(self, side):
        values = {}
        for name in COUNTERS:
            before = self.env.now(side)
            value = await self.env.csr_read(side, R_CNT[name])
            values[name] = (value, before, self.env.now(side))
        return values

    async def open(self):
        for side in SIDES:
            self.first[side] = await self.read(side)

    async def close(self):
        deltas = {}
        for side in SIDES:
            last = await self.read(side)
            deltas[side] = {}
            for name in COUNTERS:
                value0, low0, high0 = self.first[side][name]
                value1, low1, high1 = last[name]
                delta = (value1 - value0) % (1 << 32)
                events = self.wire.events(side, name)
                inside = sum(1 for c in events if high0 + EDGE_SLACK < c < low1 - EDGE_SLACK)
                around = sum(1 for c in events if low0 - EDGE_SLACK <= c <= high1 + EDGE_SLACK)
                deltas[side][name] = delta
                self.env.log.info(f"{side}: CNT_{name} rose by {delta}, {inside} to {around} events on the wire")
                if not inside <= delta <= around:
                    self.env.error(f"{side}: CNT_{name} rose by {delta} between cycles {high0} and {low1}, "
                                   f"the wire shows {inside} to {around}")
        return deltas


# FAULTS

class FaultPlan:
    """Faults on chosen new protocol flits of one sender, counted from the plan's start."""

    def __init__(self, env, sender, plan):
        self.plan = dict(plan)
        self.count = 0
        self.hits = []
        link = env.link
        link.drop_when(sender, lambda record: self.kind(record) == "drop")
        link.err_when(sender, lambda record: self.kind(record) == "err0")
        link.corrupt_when(sender, lambda record: self.kind(record) == "corrupt")

    def kind(self, record):
        if not hasattr(record, "planned"):
            record.planned = None
            flit = record.flit
            if flit.ftype == codec.FT_PROT and not flit.replayed:
                self.count += 1
                record.planned = self.plan.get(self.count)
                if record.planned == "err1":
                    # pcs_rx_err goes on beat 1 at the receiver (RxTap)
                    record.fate = "corrupted"
                    record.err1 = True
                if record.planned:
                    self.hits.append((record.cycle, flit.seq, record.planned))
        return record.planned

    def done(self):
        return len(self.hits) == len(self.plan)


class RxTap:
    """Stands between the link model and pcs_rx: sets pcs_rx_err on beat 1 of marked flits and
    puts stray beats on the wire."""

    def __init__(self, env, wire):
        self.env = env
        self.wire = wire
        self.inner = env.link.next_rx
        self.rng = random.Random(env.rng.getrandbits(32))
        self.pending = {side: deque() for side in SIDES}
        self.mid = {side: None for side in SIDES}      # record whose beat 1 is due
        self.done = {side: [] for side in SIDES}
        env.link.next_rx = self.next_rx

    def inject(self, side, kinds):
        self.pending[side].extend(kinds)

    def idle(self, side):
        return not self.pending[side]

    def _beat(self, sof):
        return Beat(0, sof, self.rng.getrandbits(1024), 0, False, None)

    def next_rx(self, side, cycle, time):
        direction = self.env.link.dirs[PEER[side]]
        while direction.in_flight and direction.in_flight[0].due <= time:
            direction.elastic.append(direction.in_flight.popleft())
        if direction.elastic and self.mid[side] is None:
            head = direction.elastic[0]
            if head.sof and getattr(head.record, "hold", 0) > 0:
                # a cycle without pcs_rx_valid ahead of this flit
                head.record.hold -= 1
                return None
        queue = self.pending[side]
        if queue:
            kind = queue[0]
            if kind == "stray" and self.mid[side] is None:
                # a beat without sof where beat 0 is due: one bad flit
                queue.popleft()
                self.done[side].append((cycle, kind))
                self.wire.stray[side].append(cycle)
                return self._beat(0)
            if kind == "sof" and self.mid[side] is not None:
                # sof where beat 1 is due: the pending flit is bad, and so is the new one that the
                # real beat 1 completes
                queue.popleft()
                self.mid[side].fate = "corrupted"
                self.done[side].append((cycle, kind))
                self.wire.stray[side].append(cycle)
                return self._beat(1)
            if kind == "flit" and self.mid[side] is None:
                queue.popleft()
                queue.appendleft("tail")
                self.done[side].append((cycle, kind))
                return self._beat(1)
            if kind == "tail":
                queue.popleft()
                self.wire.stray[side].append(cycle)
                return self._beat(0)
        beat = self.inner(side, cycle, time)
        if beat is not None:
            if beat.last:
                self.mid[side] = None
                if getattr(beat.record, "err1", False):
                    beat.err = 1
            else:
                self.mid[side] = beat.record
        return beat


# HELPERS

async def expect_counter_delta(env, side, name, before, want):
    value = await env.csr_read(side, R_CNT[name])
    delta = (value - before) % (1 << 32)
    if delta != want:
        env.error(f"{side}: CNT_{name} rose by {delta}, expected {want}")
    return value


async def counters(env, side, names):
    return {name: await env.csr_read(side, R_CNT[name]) for name in names}


async def wait_for(env, condition, limit, what, side="a"):
    start = env.now(side)
    while not condition():
        if env.now(side) - start > limit:
            raise AssertionError(f"{what} not seen within {limit} cycles")
        await env.cycles(4, side)


def level(env, side, name):
    value = getattr(env.dut, f"{side}_{name}").value
    return int(value) if value.is_resolvable else None


async def bring_up_checked(env):
    wire = WireLog(env)
    await env.bring_up()
    return wire


# CASES

@cocotb.test()
async def counters_exact(dut):
    """Faults both ways under load: each link counter rises by exactly the events on the wire, and
    err_cor pulses once per correctable error."""
    env = await setup(dut)
    wire = await bring_up_checked(env)
    tap = RxTap(env, wire)
    await env.cycles(300)
    window = CounterWindow(env, wire)
    for side in SIDES:
        await clear_status(env, side)
    await window.open()
    pulses = {side: dict(env.pulses[side]) for side in SIDES}
    opened = {side: env.now(side) for side in SIDES}

    plans = {
        "a": FaultPlan(env, "a", {30: "corrupt", 110: "err0", 190: "err1", 270: "drop", 350: "corrupt"}),
        "b": FaultPlan(env, "b", {20: "corrupt", 90: "drop", 160: "err1"}),
    }
    writes = Traffic(env, "a", random.Random(env.rng.getrandbits(32)), full_rows=True, sequential=True,
                     regions=[("rw", 1)])
    tasks = [cocotb.start_soon(writes.run(400, outstanding=24, write=True)),
             cocotb.start_soon(Traffic(env, "b", random.Random(env.rng.getrandbits(32))).run(200, outstanding=16))]
    for task in tasks:
        await task
    await env.drain()
    await env.cycles(400)
    for side in SIDES:
        if not plans[side].done():
            env.error(f"{side}: only {plans[side].hits} of the planned faults were applied")
    deltas = await window.close()

    for side in SIDES:
        peer = PEER[side]
        faults = plans[peer].hits
        bad = sum(1 for _, _, kind in faults if kind != "drop")
        # one NAK per fault, since every discard ends long before the next fault
        if deltas[side]["CRC_ERR"] != bad:
            env.error(f"{side}: CNT_CRC_ERR rose by {deltas[side]['CRC_ERR']} for {bad} bad flits")
        if deltas[side]["NAK_TX"] != len(faults):
            env.error(f"{side}: CNT_NAK_TX rose by {deltas[side]['NAK_TX']} for {len(faults)} faults, "
                      f"one NAK each")
        if deltas[peer]["REPLAY"] < len(faults):
            env.error(f"{peer}: CNT_REPLAY rose by {deltas[peer]['REPLAY']} for {len(faults)} NAKs")

        # pulses, status and irq
        bad_cycles = [c for c in wire.events(side, "CRC_ERR") if c > opened[side]]
        replay_cycles = [c for c in wire.replay_starts(side) if c > opened[side]]
        recorded = len(bad_cycles) + len(replay_cycles)
        close = sum(1 for x in bad_cycles for y in replay_cycles if abs(x - y) <= 8)
        seen = env.pulses[side]["err_cor"] - pulses[side]["err_cor"]
        if not recorded - close <= seen <= recorded:
            env.error(f"{side}: {seen} err_cor pulses for {len(bad_cycles)} bad flits and "
                      f"{len(replay_cycles)} replays")
        if env.pulses[side]["err_uncor"] != pulses[side]["err_uncor"]:
            env.error(f"{side}: err_uncor pulsed without an uncorrectable error")
        want = (1 << ERRC_BAD_FLIT if bad_cycles else 0) | (1 << ERRC_REPLAY if replay_cycles else 0)
        await expect_status(env, side, cor=want, uncor=0)
        await ReadOnly()
        if level(env, side, "irq") != (1 if want else 0):
            env.error(f"{side}: irq is {level(env, side, 'irq')} with status {want:#x} unmasked")
        await RisingEdge(env.ports[side].clk)
    for side in SIDES:
        wire.check_replay_ends(side, after=opened[side])
    env.log.info(f"faults a->b {plans['a'].hits}, b->a {plans['b'].hits}, stray {tap.done}")
    await env.finish()


@cocotb.test()
async def dup_window_edges(dut):
    """Good protocol flits from a written over idle flits, with numbers 1 and 2,048 below the
    expected one (duplicates), and 2,049 below and 1 above it (gaps)."""
    env = await setup(dut)
    wire = await bring_up_checked(env)
    state = {"offset": None, "sent": None}
    last_protocol = {"cycle": -1000}

    def watch(record):
        if record.side == "a" and record.flit.ftype == codec.FT_PROT:
            last_protocol["cycle"] = record.cycle
    env.link.tx_listeners.append(watch)

    def mutate(record):
        flit = record.flit
        if state["offset"] is None or flit.ftype != codec.FT_IDLE:
            return None
        if record.cycle - last_protocol["cycle"] < 3 * env.link.dirs["a"].delay + 16:
            # a protocol flit may still be on its way, so the expected number is not known yet
            return None
        seq = (env.link.expected["b"] + state["offset"]) % codec.SEQ_MOD
        units = [0] * codec.UNITS
        if seq % codec.CU_CADENCE == 0:
            units[0] = flit.units[0]
        state["sent"] = (record.cycle, seq, env.link.expected["b"])
        state["offset"] = None
        return codec.Flit(ftype=codec.FT_PROT, seq=seq, ack=flit.ack, nak=flit.nak, units=units)
    env.link.mutate_when("a", mutate)

    rng = random.Random(env.rng.getrandbits(32))
    names = ("DUP", "NAK_TX", "CRC_ERR", "LINK_RESET", "FLIT_RX")
    for offset, kind in ((-1, "dup"), (-2048, "dup"), (-2049, "gap"), (1, "gap"), (-8, "dup")):
        env.req["a"].write(env.remote("a", 0x3000 + (offset % 64) * 0x100), [(rng.getrandbits(1024), (1 << 128) - 1)] * 2,
                           awid=1)
        await env.drain()
        await env.cycles(100)
        before = await counters(env, "b", names)
        naks_before = len(wire.events("b", "NAK_TX"))
        state["offset"] = offset
        await wait_for(env, lambda: state["offset"] is None, 2000, "an idle flit of a to rewrite")
        sent_cycle, seq, expected = state["sent"]
        await env.cycles(4 * env.link.dirs["a"].delay + 60)
        arrived = [r for r in wire.rx["b"] if r.tx is not None and r.tx.cycle == sent_cycle and r.side == "b"]
        if kind == "gap":
            # a's next new flit carries the expected number and ends the discard
            env.req["a"].write(env.remote("a", 0x8000 + (offset % 64) * 0x100),
                               [(rng.getrandbits(1024), (1 << 128) - 1)] * 2, awid=2)
            await env.drain()
        await env.cycles(300)
        after = await counters(env, "b", names)
        delta = {name: (after[name] - before[name]) % (1 << 32) for name in names}
        naks = len(wire.events("b", "NAK_TX")) - naks_before
        env.log.info(f"b: flit {seq} with {expected} expected ({kind}), counters rose by {delta}, "
                     f"{naks} NAKs on the wire")
        want = {"DUP": 1 if kind == "dup" else 0, "NAK_TX": 0 if kind == "dup" else 1, "CRC_ERR": 0,
                "LINK_RESET": 0}
        for name, value in want.items():
            if delta[name] != value:
                env.error(f"b: flit {seq} with {expected} expected ({kind}): CNT_{name} rose by "
                          f"{delta[name]}, expected {value}")
        if naks != want["NAK_TX"]:
            env.error(f"b: {naks} NAKs on the wire after flit {seq} with {expected} expected ({kind})")
        if kind == "dup" and arrived:
            # the ack is sent again
            due = arrived[0].cycle
            acks = [r for r in wire.tx["b"] if due < r.cycle <= due + ACK_AGAIN_BOUND
                    and r.flit.ftype != codec.FT_INIT and r.flit.ack == (expected - 1) % codec.SEQ_MOD]
            if not acks:
                env.error(f"b: no flit with ack {expected - 1} within {ACK_AGAIN_BOUND} cycles of the "
                          f"duplicate at cycle {due}")
        if not arrived:
            env.error(f"the rewritten flit sent at cycle {sent_cycle} was not seen at b")
    env.link.mutate_when("a", None)
    await traffic_both(env, 30)
    await env.finish()


@cocotb.test()
async def framing_and_rx_err(dut):
    """Stray beats and garbage flits in DOWN are not counted. In ACTIVE a beat without sof counts
    one bad flit, sof where beat 1 is due two, and pcs_rx_err on beat 1 alone one."""
    env = await setup(dut)
    wire = WireLog(env)
    tap = RxTap(env, wire)

    # DOWN, before LINK_EN and while LINK_HOLD runs
    for side in SIDES:
        tap.inject(side, ["stray", "flit", "stray", "stray", "flit"])
    await env.cycles(60)
    await env.enable_link()
    for side in SIDES:
        tap.inject(side, ["flit", "stray", "flit"])
    await env.cycles(60)
    for side in SIDES:
        if not tap.idle(side):
            env.error(f"{side}: injected beats still waiting")
        await env.wait_active(side)
        env.link_state[side] = LINK_ACTIVE
        status = await env.csr_read(side, R_STATUS)
        if status >> 4 & 0x3FF != AGENT[side]:
            env.error(f"{side}: STATUS.AGENT_ID {status >> 4 & 0x3FF:#x}, expected {AGENT[side]:#x}")
    for side in SIDES:
        value = await env.csr_read(side, R_CNT["CRC_ERR"])
        if value:
            env.error(f"{side}: CNT_CRC_ERR is {value} after beats received in DOWN only")
        await expect_status(env, side, cor=0, uncor=0)
    wire.stray = {side: [] for side in SIDES}

    # ACTIVE, under writes from a
    plan = FaultPlan(env, "a", {})
    writes = Traffic(env, "a", random.Random(env.rng.getrandbits(32)), full_rows=True, sequential=True,
                     regions=[("rw", 1)])
    task = cocotb.start_soon(writes.run(400, outstanding=16, write=True))
    names = ("CRC_ERR", "NAK_TX", "LINK_RESET", "REPLAY")
    steps = (("two beats without sof", ["stray", "stray"], 2),
             ("sof where beat 1 is due", ["sof"], 2),
             ("pcs_rx_err on beat 1", "err1", 1))
    for what, kinds, bad in steps:
        await env.cycles(200)
        before = await counters(env, "b", names)
        replays = await env.csr_read("a", R_CNT["REPLAY"])
        naks_before = len(wire.events("b", "NAK_TX"))
        if kinds == "err1":
            plan.plan[plan.count + 2] = "err1"
        else:
            tap.inject("b", kinds)
        await env.cycles(400)
        after = await counters(env, "b", names)
        delta = {name: (after[name] - before[name]) % (1 << 32) for name in names}
        naks = len(wire.events("b", "NAK_TX")) - naks_before
        replayed = (await env.csr_read("a", R_CNT["REPLAY"]) - replays) % (1 << 32)
        env.log.info(f"b: {what}: counters rose by {delta}, {naks} NAKs on the wire, a replayed {replayed}")
        if delta["CRC_ERR"] != bad:
            env.error(f"b: {what}: CNT_CRC_ERR rose by {delta['CRC_ERR']}, expected {bad}")
        if delta["NAK_TX"] != 1 or naks != 1:
            env.error(f"b: {what}: CNT_NAK_TX rose by {delta['NAK_TX']} with {naks} NAKs on the wire, "
                      f"expected one")
        if delta["LINK_RESET"]:
            env.error(f"b: {what}: link reset")
    await task
    if not any(kind == "err1" for _, _, kind in plan.hits):
        env.error("no flit got pcs_rx_err on beat 1")
    await env.drain()
    await env.finish()


@cocotb.test()
async def first_err_held(dut):
    """A masked error still sets its status bit and FIRST_ERR. FIRST_ERR keeps the first error
    while either status register holds a bit, and takes a new one once both are clear."""
    env = await setup(dut)
    wire = await bring_up_checked(env)
    rng = random.Random(env.rng.getrandbits(32))
    for side in SIDES:
        await clear_status(env, side)
    plan = FaultPlan(env, "a", {})

    async def one_bad_flit(row):
        plan.plan[plan.count + 1] = "corrupt"
        for index in range(3):
            env.req["a"].write(env.remote("a", row + index * 0x100), [(rng.getrandbits(1024), (1 << 128) - 1)] * 2,
                               awid=index)
        await env.drain()
        await env.cycles(300)

    async def first_is(side, want, when):
        value = await env.csr_read(side, R_FIRST_ERR)
        if value != want:
            env.error(f"{side}: FIRST_ERR {value:#010x} {when}, expected {want:#010x}")

    async def irq_is(side, want, when):
        await ReadOnly()
        if level(env, side, "irq") != want:
            env.error(f"{side}: irq is {level(env, side, 'irq')} {when}, expected {want}")
        await RisingEdge(env.ports[side].clk)

    # masked BAD_FLIT at b
    await env.csr_write("b", R_ERR_COR_MASK, 1 << ERRC_BAD_FLIT)
    pulses = dict(env.pulses["b"])
    await one_bad_flit(0x5000)
    await expect_status(env, "b", cor=1 << ERRC_BAD_FLIT, uncor=0)
    await first_is("b", FIRST_VALID | ERRC_BAD_FLIT, "after a masked bad flit")
    if env.pulses["b"]["err_cor"] != pulses["err_cor"]:
        env.error("b: err_cor pulsed for a masked error")
    await irq_is("b", 0, "with only a masked bit set")
    await first_is("a", FIRST_VALID | ERRC_REPLAY, "after its replay")

    # LINK_DOWN at b while BAD_FLIT is still set
    marks = before_fault(env)
    env.link.link_up["b"] = 0
    await env.cycles(30)
    env.link.link_up["b"] = 1
    await back_up(env, marks)
    await expect_status(env, "b", cor=1 << ERRC_BAD_FLIT, uncor=1 << ERRU_LINK_DOWN)
    await first_is("b", FIRST_VALID | ERRC_BAD_FLIT, "after LINK_DOWN with BAD_FLIT still set")
    if env.pulses["b"]["err_uncor"] != pulses["err_uncor"] + 1:
        env.error(f"b: {env.pulses['b']['err_uncor'] - pulses['err_uncor']} err_uncor pulses for one LINK_DOWN")
    await irq_is("b", 1, "with LINK_DOWN set and unmasked")

    # clearing one register keeps FIRST_ERR
    await env.csr_write("b", R_ERR_COR_STATUS, 1 << ERRC_BAD_FLIT)
    await first_is("b", FIRST_VALID | ERRC_BAD_FLIT, "with BAD_FLIT cleared and LINK_DOWN still set")
    await env.csr_write("b", R_ERR_UNCOR_STATUS, 1 << ERRU_LINK_DOWN)
    await expect_status(env, "b", cor=0, uncor=0)
    await first_is("b", 0, "with both status registers clear")
    await irq_is("b", 0, "with both status registers clear")

    # unmasked, the next error is the first again
    await env.csr_write("b", R_ERR_COR_MASK, 0)
    pulses = dict(env.pulses["b"])
    await one_bad_flit(0x6000)
    await expect_status(env, "b", cor=1 << ERRC_BAD_FLIT, uncor=0)
    await first_is("b", FIRST_VALID | ERRC_BAD_FLIT, "after a bad flit with both registers clear")
    if env.pulses["b"]["err_cor"] != pulses["err_cor"] + 1:
        env.error(f"b: {env.pulses['b']['err_cor'] - pulses['err_cor']} err_cor pulses for one bad flit")
    await irq_is("b", 1, "with BAD_FLIT set and unmasked")

    # an uncorrectable error after a correctable one does not take FIRST_ERR
    first_a = await env.csr_read("a", R_FIRST_ERR)
    status_a = await env.csr_read("a", R_ERR_COR_STATUS)
    if not status_a >> ERRC_PEER_RESET & 1:
        env.error(f"a: ERR_COR_STATUS {status_a:#x} lacks PEER_RESET after b's link reset")
    if first_a != FIRST_VALID | ERRC_REPLAY:
        env.error(f"a: FIRST_ERR {first_a:#010x}, expected the replay recorded before the peer reset")
    await traffic_both(env, 20)
    await env.finish()


@cocotb.test()
async def nak_in_discarded_flit(dut):
    """Flits corrupted both ways at once, so that each side's NAK reaches a peer that is itself
    discarding. The NAK of a good flit that is not accepted must still start a replay."""
    env = await setup(dut)
    wire = await bring_up_checked(env)
    state = {"armed": 0, "b_next": False, "hits": []}

    def pick_a(record):
        flit = record.flit
        if state["armed"] and flit.ftype == codec.FT_PROT and not flit.replayed:
            state["armed"] -= 1
            state["b_next"] = True
            state["hits"].append(("a", record.cycle, flit.seq))
            return True
        return False

    def pick_b(record):
        flit = record.flit
        if state["b_next"] and flit.ftype == codec.FT_PROT and not flit.replayed:
            state["b_next"] = False
            state["hits"].append(("b", record.cycle, flit.seq))
            return True
        return False
    env.link.corrupt_when("a", pick_a)
    env.link.corrupt_when("b", pick_b)
    tasks = []
    for side in SIDES:
        rng = random.Random(env.rng.getrandbits(32))
        tasks.append(cocotb.start_soon(Traffic(env, side, rng, full_rows=True, sequential=True,
                                               regions=[("rw", 1)]).run(260, outstanding=24, write=True)))
    for _ in range(4):
        await env.cycles(300)
        state["armed"] = 1
    for task in tasks:
        await task
    await env.drain()
    discarded = {side: [(r.cycle, r.flit.seq) for r in wire.rx[side] if r.good and r.flit.nak
                        and not r.accepted and r.flit.ftype == codec.FT_PROT] for side in SIDES}
    env.log.info(f"corrupted {state['hits']}, NAKs in discarded flits {discarded}")
    for side in SIDES:
        wire.check_replay_ends(side)
    if not any(discarded.values()):
        env.error("no NAK arrived in a flit that its receiver discarded")
    for side in SIDES:
        resets = await env.csr_read(side, R_CNT["LINK_RESET"])
        if resets:
            env.error(f"{side}: {resets} link resets")
    await env.finish()


@cocotb.test()
async def link_reset_bring_up_states(dut):
    """CTRL.LINK_RESET written while a is in INIT, BOOT and CAP, and CTRL.LINK_EN cleared in BOOT:
    each is one link reset with no error at a and none uncorrectable at b."""
    env = await setup(dut)
    wire = WireLog(env)
    for side in SIDES:
        await env.program_windows(side)
        await env.csr_write(side, R_LINK_HOLD, 200)
    env.fill_memory()
    await env.csr_write("a", R_AGENT, AGENT["a"] | AGENT["b"] << 16)
    for cause, target in (("reset", 1), ("reset", 2), ("reset", 3), ("link_en", 2), ("reset", 4)):
        # both links down, status clear, then a fresh bring-up
        for side in SIDES:
            await env.csr_write(side, R_CTRL, CTRL_ROOT if side == "a" else 0)
        await env.cycles(300)
        for side in SIDES:
            await clear_status(env, side)
        marks = {side: len(env.link_resets[side]) for side in SIDES}
        await env.csr_write("b", R_CTRL, CTRL_LINK_EN)
        await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT)
        for _ in range(3000):
            state = await env.link_state_of("a")
            if state == target:
                break
        else:
            env.error(f"a: never seen in link state {target}")
        if cause == "reset":
            await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET)
        else:
            await env.csr_write("a", R_CTRL, CTRL_ROOT)
            await env.cycles(50)
            if await env.link_state_of("a") != LINK_DOWN:
                env.error("a: not DOWN with LINK_EN clear")
            await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT)
        await env.cycles(40)
        resets = len(env.link_resets["a"]) - marks["a"]
        if resets != 1:
            env.error(f"a: {resets} link resets for {cause} in link state {target}")
        for side in SIDES:
            await env.wait_active(side, limit=40000)
        await expect_status(env, "a", cor=0, uncor=0)
        cor_b, _ = await expect_status(env, "b", uncor=0)
        if cor_b & ~(1 << ERRC_PEER_RESET):
            env.error(f"b: ERR_COR_STATUS {cor_b:#x} after a's {cause} in link state {target}")
        env.log.info(f"{cause} in link state {target}: link resets a {env.link_resets['a'][marks['a']:]}, "
                     f"b {env.link_resets['b'][marks['b']:]}, b status {cor_b:#x}")
    for side in SIDES:
        env.link_state[side] = LINK_ACTIVE
    await traffic_both(env, 30)
    await env.finish()


@cocotb.test()
async def credit_count_wrap(dut):
    """4,160 REQ entries freed at b: the REQ count in its credit units wraps, credits stay
    conserved across the wrap, and at rest the counts equal the requests and writes modulo 2^12."""
    env = await setup(dut, watchdog=400000)
    wire = await bring_up_checked(env)
    env.link.keep_log = False
    wraps = {"req": 0, "dat": 0}
    last = {}

    def watch(record):
        if record.side != "b" or not record.flit.cu or record.flit.ftype == codec.FT_INIT:
            return
        counts = codec.unpack_credit_unit(record.flit.units[0])
        for name in wraps:
            if name in last and counts[name] < last[name]:
                wraps[name] += 1
            last[name] = counts[name]
    env.link.tx_listeners.append(watch)
    rng = random.Random(env.rng.getrandbits(32))
    # no coherent-flagged requests, which the memory build completes locally
    reads = Traffic(env, "a", rng, full_rows=True, sequential=True, regions=[("rw", 1)], coherent=0)
    writes = Traffic(env, "a", random.Random(rng.getrandbits(32)), full_rows=True, sequential=True,
                     regions=[("rw", 1)], coherent=0)
    writes.next_row = 0x800
    count = 2080
    tasks = [cocotb.start_soon(reads.run(count, outstanding=24, write=False)),
             cocotb.start_soon(writes.run(count, outstanding=24, write=True))]
    for task in tasks:
        await task
    await env.drain()
    await env.finish()
    env.log.info(f"b's credit counts wrapped {wraps}, last {last}")
    if not wraps["req"]:
        raise AssertionError(f"b's REQ count never wrapped: {last}")
    # every request freed one REQ entry and every write one DAT row, modulo 2^12
    want = {"req": 2 * count % codec.SEQ_MOD, "dat": count % codec.SEQ_MOD}
    if last != want:
        raise AssertionError(f"b's credit counts at rest {last}, expected {want}")


async def grant_after_old_writes(dut, completer):
    """Writes held on the completer's m_axi W channel across its own link reset: its GRANT leaves
    only after their data has left DAT ingress, and the data reaches memory."""
    requester = PEER[completer]
    env = await setup(dut)
    wire = await bring_up_checked(env)
    for side in SIDES:
        await env.csr_write(side, R_LINK_HOLD, 64)
    rng = random.Random(env.rng.getrandbits(32))
    slave = env.slave[completer]
    slave.write_if.w_channel.pause = True
    data = {}
    for index in range(6):
        raddr = 0x9000 + index * 0x100
        beats = [(rng.getrandbits(1024), (1 << 128) - 1) for _ in range(2)]
        data[raddr >> 8] = b"".join(value.to_bytes(128, "little") for value, _ in beats)
        env.req[requester].write(env.remote(requester, raddr), beats, awid=index)

    def issued():
        return {addr >> 8 for _, channel, addr, _ in env.m_axi_issues[completer]
                if channel == "aw" and addr >> 8 in data}
    await wait_for(env, lambda: issued(), 400, f"an AW on {completer}'s m_axi")
    await env.cycles(40)

    marks = before_fault(env)
    env.unknown_rows[completer].update(data)
    ctrl = CTRL_LINK_EN | (CTRL_ROOT if completer == "a" else 0)
    await env.csr_write(completer, R_CTRL, ctrl | CTRL_LINK_RESET)
    reset_cycle = env.now(completer)
    held = issued()
    await env.cycles(3000, completer)
    released = env.now(completer)
    slave.write_if.w_channel.pause = False
    await back_up(env, marks)

    grants = [r.cycle for r in wire.tx[completer] if r.cycle > reset_cycle and r.flit.ftype == codec.FT_PROT
              and any(m.op == codec.OP_GRANT for m in r.messages)]
    env.log.info(f"{completer}: link reset at cycle {reset_cycle}, W released at {released}, GRANT at "
                 f"{grants[:1]}, {len(held)} of {len(data)} writes issued before the reset")
    if not grants:
        env.error(f"{completer}: no GRANT after its link reset")
    elif grants[0] <= released:
        env.error(f"{completer}: GRANT at cycle {grants[0]} with the data of {len(held)} issued writes still "
                  f"held in DAT ingress until cycle {released}")
    for row in sorted(held):
        got = env.mem[completer].mem.read(row << 8, 256)
        if got != data[row]:
            env.error(f"{completer}: row {row:#x} issued before the link reset does not hold its write data")
    await traffic_both(env, 30)
    await env.finish()


@cocotb.test()
async def grant_waits_for_old_writes(dut):
    """The endpoint's GRANT after a link reset waits for its old m_axi writes."""
    await grant_after_old_writes(dut, "b")


@cocotb.test()
async def grant_waits_for_old_writes_root(dut):
    """The root's GRANT after a link reset waits for its old m_axi writes."""
    await grant_after_old_writes(dut, "a")


@cocotb.test()
async def atomic_without_dat_credit(dut):
    """b's DAT ingress full of writes held on its m_axi W channel, and an ATOM written into a flit
    of a beside one of its reads. The ATOM finds no DAT row: b takes a link reset with PROTOCOL,
    and the read of that flit is never issued."""
    env = await setup(dut)
    wire = await bring_up_checked(env)
    rng = random.Random(env.rng.getrandbits(32))
    env.slave["b"].write_if.w_channel.pause = True
    for index in range(env.ingress + 8):
        env.req["a"].write(env.remote("a", 0xD000 + index * 0x100), [(rng.getrandbits(1024), (1 << 128) - 1)] * 2,
                           awid=index % 8)
    await env.cycles(600)
    sent_rows = {m["addr"] >> 8 for r in wire.tx["a"] for m in r.messages if m.op in codec.WRITES}
    if len(sent_rows) != env.ingress:
        env.error(f"a: {len(sent_rows)} writes sent, expected exactly b's {env.ingress} DAT rows")
    for side in SIDES:
        await clear_status(env, side)
    marks = before_fault(env)
    state = {"done": None}
    atom = codec.encode_atomic(0x3F, AGENT["a"], AGENT["b"], 0xE008, codec.AK_STORE, 0, True, False, [1])

    def inject(record):
        flit = record.flit
        if state["done"] is not None or flit.ftype != codec.FT_PROT or flit.replayed:
            return None
        parser = env.link.tx_parser["a"]
        reads = [m for m in record.messages if m.op in codec.READS]
        if parser.open or not reads or parser.last_end is None or parser.last_end + len(atom) > codec.UNITS - 1:
            return None
        changed = codec.flit_from_bytes(flit.to_bytes())
        for offset, unit in enumerate(atom):
            changed.units[parser.last_end + 1 + offset] = unit
        state["done"] = (record.cycle, flit.seq, reads[0]["addr"])
        return changed.reseal()
    env.link.mutate_when("a", inject)
    stop = {"done": False}
    sender = cocotb.start_soon(keep_sending(env, "a", stop))
    await wait_for(env, lambda: state["done"] is not None, 2000, "a flit of a with a read and room")
    env.link.mutate_when("a", None)
    stop["done"] = True
    await env.cycles(200)
    _, seq, read_addr = state["done"]
    resets = len(env.link_resets["b"]) - marks["b"]
    _, uncor = await expect_status(env, "b")
    first = await env.csr_read("b", R_FIRST_ERR)
    env.log.info(f"b: ATOM in flit {seq} beside a read of {read_addr:#x}, {resets} link resets, uncorrectable "
                 f"status {uncor:#x}, FIRST_ERR {first:#x}")
    if resets != 1 or uncor != 1 << 1 or first != FIRST_VALID | FIRST_UNCOR | 1:
        env.error(f"b: an ATOM without a DAT row gave {resets} link resets, uncorrectable status {uncor:#x}, "
                  f"FIRST_ERR {first:#x}, expected one PROTOCOL link reset")
    issued = [addr for _, channel, addr, _ in env.m_axi_issues["b"] if channel == "ar" and addr == read_addr]
    if issued:
        env.error(f"b: the read of {read_addr:#x} in the flit with the ATOM was issued on m_axi")
    await sender
    env.unknown_rows["b"].update(range(0xD0, 0xD0 + env.ingress + 8))
    env.slave["b"].write_if.w_channel.pause = False
    await back_up(env, marks)
    await traffic_both(env, 20)
    await env.finish()


@cocotb.test()
async def ctrl_partial_writes(dut):
    """Writes to CTRL under traffic that leave LINK_EN set, or whose byte lanes miss bits 2 and 3,
    cause no link reset and no reset-prepare. A write of LINK_RESET then causes exactly one."""
    env = await setup(dut)
    wire = await bring_up_checked(env)
    tasks = [cocotb.start_soon(Traffic(env, side, random.Random(env.rng.getrandbits(32))).run(60))
             for side in SIDES]
    own = {"a": CTRL_LINK_EN | CTRL_ROOT, "b": CTRL_LINK_EN}
    marks = {side: len(env.link_resets[side]) for side in SIDES}
    for side in SIDES:
        apb = env.apb[side]
        await env.cycles(50, side)
        # same value, then byte lanes 1 to 3 only, then byte 0 with the other lanes set high
        await env.csr_write(side, R_CTRL, own[side])
        await apb.write(R_CTRL, (0xFFFFFF00).to_bytes(4, "little"), strb=0xE)
        await apb.write(R_CTRL, (0x0C0C0C00 | own[side]).to_bytes(4, "little"), strb=0x1)
        await apb.write(R_CTRL, (0xFFFFFFFF).to_bytes(4, "little"), strb=0x0)
        value = await env.csr_read(side, R_CTRL)
        if value != own[side]:
            env.error(f"{side}: CTRL reads {value:#x} after partial writes, expected {own[side]:#x}")
    await env.cycles(200)
    for side in SIDES:
        state = await env.link_state_of(side)
        if state != LINK_ACTIVE or len(env.link_resets[side]) != marks[side]:
            env.error(f"{side}: link state {state}, {len(env.link_resets[side]) - marks[side]} link resets "
                      f"after CTRL writes that reset nothing")
    for task in tasks:
        await task
    await env.drain()

    marks = before_fault(env)
    await env.csr_write("a", R_CTRL, own["a"] | CTRL_LINK_RESET)
    await env.cycles(20)
    if len(env.link_resets["a"]) != marks["a"] + 1:
        env.error(f"a: {len(env.link_resets['a']) - marks['a']} link resets for one LINK_RESET write")
    await back_up(env, marks)
    await traffic_both(env, 30)
    await env.finish()


@cocotb.test()
async def tb_incr_same_value(dut):
    """TB_INCR_NS and TB_INCR_FRAC written with the values they hold, at the endpoint after two
    rate updates: the corrected increment stays. A changed value is loaded."""
    bench = await timebench.setup(dut)
    await bench.bring_up()
    model = bench.watch.model
    endpoint = timebench.ENDPOINT

    async def increment_in_use():
        ns = await bench.csr_read(endpoint, R_TSYNC_INCR_NS)
        frac = await bench.csr_read(endpoint, R_TSYNC_INCR_FRAC)
        return (ns & 0xFF) << 32 | frac

    for _ in range(12):
        if model.updates >= 2:
            break
        await bench.until_done(bench.done() + 1, "two rate updates")
    await Timer((timebench.STEP_WINDOW + 8) * timebench.PERIOD, unit="ps")
    corrected = await increment_in_use()
    bench.log.info(f"endpoint: increment {corrected:#x} after {model.updates} rate updates, model "
                   f"{model.increment:#x}")
    if corrected != model.increment:
        bench.error(f"endpoint: TSYNC_INCR {corrected:#x}, model {model.increment:#x}")
    if corrected == timebench.INCREMENT:
        bench.error("the rate updates left the increment at its reset value, so a reload cannot be seen")

    # same values: no reload
    await bench.csr_write(endpoint, R_TB_INCR_NS, timebench.INCREMENT >> 32)
    await bench.csr_write(endpoint, R_TB_INCR_FRAC, timebench.INCREMENT & 0xFFFFFFFF)
    kept = await increment_in_use()
    if kept != corrected:
        bench.error(f"endpoint: TSYNC_INCR {kept:#x} after TB_INCR was written with its own value, "
                    f"expected the corrected {corrected:#x}")
    await bench.until_done(bench.done() + 2, "exchanges after the writes")

    # a changed value is loaded
    changed = timebench.INCREMENT + 0x1000
    await bench.csr_write(endpoint, R_TB_INCR_FRAC, changed & 0xFFFFFFFF)
    loaded = await increment_in_use()
    if loaded != changed:
        bench.error(f"endpoint: TSYNC_INCR {loaded:#x} after TB_INCR_FRAC changed, expected {changed:#x}")
    bench.report(figure=False)
    bench.finish()


class PulseLog:
    """Cycles in which err_cor and err_uncor are high, in the side's own cycles."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.cycles = {"err_cor": [], "err_uncor": []}
        cocotb.start_soon(self._run())

    async def _run(self):
        clock = self.env.ports[self.side].clk
        signals = {name: getattr(self.env.dut, f"{self.side}_{name}") for name in self.cycles}
        while True:
            await RisingEdge(clock)
            await ReadOnly()
            for name, signal in signals.items():
                if signal.value.is_resolvable and int(signal.value):
                    self.cycles[name].append(self.env.now(self.side))


@cocotb.test()
async def first_err_same_cycle(dut):
    """A poisoned MGT or an unexpected CPL written into a flit of a, and a later flit of a
    corrupted, at a spread of distances, so that b records the two errors in the same cycle in
    some trials. FIRST_ERR must keep the uncorrectable error, else the lower bit, and otherwise
    the error recorded first (by its pulse)."""
    env = await setup(dut)
    wire = await bring_up_checked(env)
    pulses = PulseLog(env, "b")
    stop = {"done": False}
    senders = [cocotb.start_soon(keep_sending(env, "a", stop))]
    writes = Traffic(env, "a", random.Random(env.rng.getrandbits(32)), full_rows=True, sequential=True,
                     regions=[("rw", 1)])

    async def write_load():
        while not stop["done"]:
            await writes.run(4, outstanding=4, write=True)
    senders.append(cocotb.start_soon(write_load()))
    injectors = {"poison": MgtInjector(env, "a"), "unexp": MgtInjector(env, "a", channel="rsp")}
    trial = {"injector": None, "count": 0, "distance": 0, "hit": None, "hold": 0}

    def pick(record):
        flit = record.flit
        injector = trial["injector"]
        if injector is None or trial["hit"] is not None or flit.ftype != codec.FT_PROT or flit.replayed:
            return False
        if trial["count"] >= 0 and (len(injector.done) <= trial["count"]
                                    or record.cycle < injector.done[-1][0] + trial["distance"]):
            return False
        trial["hit"] = record.cycle
        record.hold = trial["hold"]
        return True
    env.link.corrupt_when("a", pick)
    RxTap(env, wire)

    # the pulse of a bad flit alone, from its last beat on pcs_rx
    trial.update(injector=injectors["poison"], count=-1, distance=0, hit=None)
    await env.cycles(200)
    bad = [r.cycle for r in wire.rx["b"] if not r.good and r.tx.cycle == trial["hit"]]
    bad_pulse = [c for c in pulses.cycles["err_cor"] if bad and c > bad[0]]
    if not bad or not bad_pulse:
        raise AssertionError("no pulse for the first bad flit")
    bad_latency = bad_pulse[0] - bad[0]
    env.log.info(f"b: err_cor {bad_latency} cycles after the last beat of a bad flit")

    bits = {"poison": (ERRC_MGT_POISON, False), "unexp": (ERRU_UNEXP_CPL, True)}
    same = {"poison": 0, "unexp": 0}
    # flits of a start back to back, so a cycle without pcs_rx_valid ahead of the bad flit gives
    # the odd distances
    # Where the injected message lands against the corrupted flit depends on the traffic, so the
    # sweep is repeated, up to three rounds, for a kind that has not yet met it in one cycle.
    sweeps = [(round_, kind, hold) for round_ in range(3)
              for kind, hold in (("unexp", 0), ("poison", 0), ("poison", 1))]
    for round_, kind, hold in sweeps:
        if round_ and same[kind]:
            continue
        injector = injectors[kind]
        for distance in range(4, 10):
            await clear_status(env, "b")
            await env.cycles(20)
            mark = env.now("b")
            trial.update(injector=injector, count=len(injector.done), distance=distance, hit=None, hold=hold)
            if kind == "poison":
                injector.send(codec.encode_mgt(codec.MT_CAP_REQ, index=0, poisoned=True))
            else:
                injector.send(codec.encode_cpl(0x2A, AGENT["a"], AGENT["b"]))
            await injector.wait()
            await wait_for(env, lambda: trial["hit"] is not None, 400, "a flit to corrupt")
            await env.cycles(200)
            cor, uncor = await expect_status(env, "b")
            first = await env.csr_read("b", R_FIRST_ERR)
            cor_pulses = [c for c in pulses.cycles["err_cor"] if c > mark]
            uncor_pulses = [c for c in pulses.cycles["err_uncor"] if c > mark]
            bad = [r.cycle for r in wire.rx["b"] if not r.good and r.tx.cycle == trial["hit"]]
            bit, uncorrectable = bits[kind]
            other = FIRST_VALID | (FIRST_UNCOR if uncorrectable else 0) | bit
            bad_first = FIRST_VALID | ERRC_BAD_FLIT
            if not bad or not cor_pulses:
                env.error(f"{kind} at distance {distance}: no bad flit or no err_cor pulse")
                continue
            bad_at = bad[0] + bad_latency
            if uncorrectable:
                if len(uncor_pulses) != 1 or len(cor_pulses) != 1:
                    env.error(f"{kind} at distance {distance}: pulses {cor_pulses} {uncor_pulses}")
                    continue
                other_at = uncor_pulses[0]
                bad_at = cor_pulses[0]
                want = other if other_at <= bad_at else bad_first
            else:
                others = [c for c in cor_pulses if c != bad_at]
                other_at = others[0] if others else bad_at
                want = bad_first if bad_at <= other_at else other
            if other_at == bad_at:
                same[kind] += 1
            env.log.info(f"{kind} at distance {distance}, hold {hold}: bad flit recorded at {bad_at}, the other at {other_at}, "
                         f"status {cor:#x} {uncor:#x}, FIRST_ERR {first:#010x}")
            if first != want:
                env.error(f"{kind} at distance {distance}: FIRST_ERR {first:#010x}, expected {want:#010x} with "
                          f"BAD_FLIT recorded in cycle {bad_at} and the other error in {other_at}")
    trial["injector"] = None
    stop["done"] = True
    for sender in senders:
        await sender
    env.log.info(f"trials with both errors in one cycle: {same}")
    for kind, count in same.items():
        if not count:
            env.error(f"no trial recorded BAD_FLIT and the {kind} error in the same cycle")
    await clear_status(env, "b")
    await traffic_both(env, 20)
    await env.finish()


def carries(record, mtype):
    return any(m.op == codec.OP_MGT and m["mtype"] == mtype for m in record.messages)


@cocotb.test()
async def bring_up_replays(dut):
    """The first protocol flits of both sides (the GRANT and the capability exchange) lost on their
    first sending, alternately corrupted and dropped. Both sides reach ACTIVE without a link reset
    and read the peer's capability vectors."""
    env = await setup(dut)
    wire = WireLog(env)
    hits = {side: [] for side in SIDES}
    marks = {side: len(env.link_resets[side]) for side in SIDES}

    def fate(side, kind):
        def select(record):
            flit = record.flit
            if flit.ftype != codec.FT_PROT or flit.replayed or flit.seq >= 6 or len(env.link_resets[side]) > marks[side]:
                return False
            want = "corrupt" if flit.seq % 2 == 0 else "drop"
            if want == kind:
                hits[side].append((record.cycle, flit.seq, kind, [m.name for m in record.messages]))
                return True
            return False
        return select
    for side in SIDES:
        env.link.corrupt_when(side, fate(side, "corrupt"))
        env.link.drop_when(side, fate(side, "drop"))
    await env.bring_up()
    for side in SIDES:
        env.link.corrupt_when(side, None)
        env.link.drop_when(side, None)
        env.log.info(f"{side}: lost on first sending {hits[side]}")
        if len(hits[side]) < 4:
            env.error(f"{side}: only {len(hits[side])} bring-up flits were lost")
        peer = PEER[side]
        vec0, vec1 = cap_vectors(env, peer, 1024)
        got0 = await env.csr_read(side, R_PEER_CAP0_LO) | await env.csr_read(side, R_PEER_CAP0_HI) << 32
        got1 = await env.csr_read(side, R_PEER_CAP1_LO) | await env.csr_read(side, R_PEER_CAP1_HI) << 32
        if got0 != vec0 or got1 & ~3 != vec1:
            env.error(f"{side}: PEER_CAP {got0:#x} {got1:#x}, expected {vec0:#x} {vec1:#x} (bits 1:0 of vector 1 free)")
        resets = await env.csr_read(side, R_CNT["LINK_RESET"])
        if resets or len(env.link_resets[side]) > marks[side]:
            env.error(f"{side}: {resets} link resets during bring-up")
        bad = sum(1 for _, _, kind, _ in hits[peer] if kind == "corrupt")
        crc = await env.csr_read(side, R_CNT["CRC_ERR"])
        if crc != bad:
            env.error(f"{side}: CNT_CRC_ERR {crc} for {bad} corrupted bring-up flits")
    await traffic_both(env, 30)
    await env.finish()


@cocotb.test()
async def tsync_replayed_credits(dut):
    """Time-sync requests, then responses, each received only in a replayed flit, five of each,
    more than the four MGT credits. The messages are ignored, their entries freed, and exchanges
    complete again afterwards."""
    env = await setup(dut)
    wire = await bring_up_checked(env)
    k = 8
    interval = 1 << k
    phase = {"kind": None, "left": 0, "hits": []}

    def pick(side, mtype):
        def select(record):
            flit = record.flit
            if phase["kind"] != mtype or phase["left"] <= 0 or flit.ftype != codec.FT_PROT or flit.replayed:
                return False
            if not carries(record, mtype):
                return False
            phase["left"] -= 1
            phase["hits"].append((side, record.cycle, flit.seq))
            return True
        return select
    env.link.corrupt_when("b", pick("b", codec.MT_TSYNC_REQ))
    env.link.corrupt_when("a", pick("a", codec.MT_TSYNC_RSP))
    done = {side: R_CNT_TSYNC["DONE"] for side in SIDES}

    async def done_counts():
        return {side: await env.csr_read(side, done[side]) for side in SIDES}

    await env.csr_write("b", R_TSYNC_CFG, k | 1 << 5 | TSYNC_EN)
    await env.cycles(4 * interval)
    for mtype, what in ((codec.MT_TSYNC_REQ, "requests"), (codec.MT_TSYNC_RSP, "responses")):
        before = await done_counts()
        mark = len(phase["hits"])
        phase.update(kind=mtype, left=5)
        limit = env.now("b") + 40 * interval
        while phase["left"] and env.now("b") < limit:
            await env.cycles(64)
        phase["kind"] = None
        await env.cycles(2 * interval)
        after = await done_counts()
        hits = phase["hits"][mark:]
        env.log.info(f"{what} lost to replays {hits}, CNT_TSYNC_DONE from {before} to {after}")
        if len(hits) != 5:
            env.error(f"only {len(hits)} flits with time-sync {what} corrupted")
        side = "a" if mtype == codec.MT_TSYNC_REQ else "b"
        # the root answers no replayed request, and the endpoint completes no exchange from a replayed response
        if after[side] - before[side] > 1:
            env.error(f"{side}: CNT_TSYNC_DONE rose by {after[side] - before[side]} while every {what[:-1]} "
                      f"arrived in a replayed flit")

    # exchanges complete again, so no MGT credit was lost
    before = await done_counts()
    await env.cycles(6 * interval)
    after = await done_counts()
    if after["b"] - before["b"] < 3:
        env.error(f"b: {after['b'] - before['b']} exchanges completed in six intervals after the replayed "
                  f"time-sync messages")
    await env.csr_write("b", R_TSYNC_CFG, k | 1 << 5)
    await env.cycles(4 * interval)
    await traffic_both(env, 20)
    await env.finish()


@cocotb.test()
async def link_up_glitches(dut):
    """pcs_link_up low for one cycle in the middle of LINK_HOLD restarts the hold and records no
    error, since the link is DOWN. Low for one cycle in ACTIVE is a link reset with LINK_DOWN."""
    env = await setup(dut)
    wire = WireLog(env)
    hold = 400
    for side in SIDES:
        await env.program_windows(side)
        await env.csr_write(side, R_LINK_HOLD, hold)
    env.fill_memory()
    await env.csr_write("a", R_AGENT, AGENT["a"] | AGENT["b"] << 16)

    async def glitch(side, cycles):
        env.link.link_up[side] = 0
        await env.cycles(cycles, side)
        env.link.link_up[side] = 1
        return env.now(side)

    # one cycle low at a and five at b, halfway through the hold
    for side in SIDES:
        await env.csr_write(side, R_CTRL, CTRL_LINK_EN | (CTRL_ROOT if side == "a" else 0))
    enabled = {side: env.enable_cycle[side] for side in SIDES}
    await env.cycles(hold // 2)
    up = {"a": await glitch("a", 1)}
    up["b"] = await glitch("b", 5)
    for side in SIDES:
        await env.wait_active(side)
        env.link_state[side] = LINK_ACTIVE
    for side in SIDES:
        first = next((r.cycle for r in wire.tx[side] if r.flit.ftype == codec.FT_INIT), None)
        env.log.info(f"{side}: enabled at {enabled[side]}, pcs_link_up back at {up[side]}, first init flit at {first}")
        if first is None or first - up[side] < hold:
            env.error(f"{side}: first init flit at cycle {first}, {None if first is None else first - up[side]} "
                      f"cycles after pcs_link_up came back, LINK_HOLD is {hold}")
        await expect_status(env, side, cor=0, uncor=0)

    # one cycle low in ACTIVE
    marks = before_fault(env)
    await glitch("a", 1)
    await env.cycles(40)
    if len(env.link_resets["a"]) != marks["a"] + 1:
        env.error(f"a: {len(env.link_resets['a']) - marks['a']} link resets for pcs_link_up low one cycle in ACTIVE")
    await expect_status(env, "a", uncor=1 << ERRU_LINK_DOWN)
    await back_up(env, marks)
    await traffic_both(env, 30)
    await env.finish()


@cocotb.test()
async def replay_depth_limit(dut):
    """A round trip far longer than the replay buffer holds: a never has more than REPLAY_DEPTH
    flits unacknowledged, counting only acks that reached it before the flit was scheduled, and
    replays of a full buffer deliver every write."""
    env = await setup(dut, delay=100, watchdog=400000)
    wire = await bring_up_checked(env)
    acks = []          # (cycle at a, ack) of good flits from b
    worst = {"count": 0, "cycle": None}
    sent = deque()     # (cycle, seq) of a's new flits

    def on_rx(record):
        if record.side == "a" and record.good and record.flit.ftype != codec.FT_INIT:
            acks.append((record.cycle, record.flit.ack))

    def on_tx(record):
        flit = record.flit
        if record.side != "a" or flit.ftype != codec.FT_PROT or flit.replayed:
            return
        # a flit is scheduled 14 cycles before its first beat, so only acks received by then count
        known = [ack for cycle, ack in acks if cycle <= record.cycle - 14]
        last = known[-1] if known else codec.SEQ_MOD - 1
        sent.append((record.cycle, flit.seq))
        open_flits = sum(1 for _, seq in sent if 0 < (seq - last) % codec.SEQ_MOD < codec.SEQ_MOD // 2)
        if open_flits > worst["count"]:
            worst.update(count=open_flits, cycle=record.cycle)
        if open_flits > env.replay_depth:
            env.error(f"a: flit {flit.seq} starts at cycle {record.cycle} with {open_flits} flits unacknowledged "
                      f"(last ack {last}), the replay buffer holds {env.replay_depth}")
        while len(sent) > 4 * env.replay_depth:
            sent.popleft()
    env.link.rx_listeners.append(on_rx)
    env.link.tx_listeners.append(on_tx)

    count = {"n": 0}

    def pick(record):
        flit = record.flit
        if flit.ftype == codec.FT_PROT and not flit.replayed:
            count["n"] += 1
            return count["n"] % 150 == 75
        return False
    env.link.corrupt_when("a", pick)
    writes = Traffic(env, "a", random.Random(env.rng.getrandbits(32)), full_rows=True, sequential=True,
                     regions=[("rw", 1)])
    await writes.run(500, outstanding=48, write=True)
    await env.drain()
    env.link.corrupt_when("a", None)
    ends = wire.check_replay_ends("a")
    env.log.info(f"a: at most {worst['count']} flits unacknowledged (cycle {worst['cycle']}), "
                 f"replays {len(env.lat['replay'])}, replay ends {ends}")
    if worst["count"] < env.replay_depth - 2:
        env.error(f"a: at most {worst['count']} flits unacknowledged, the buffer limit was never reached")
    await env.finish()


@cocotb.test()
async def reserved_header_fields(dut):
    """Flits of a rewritten with the reserved type or with header bits 31:28 set, their CRC made
    good again. b treats each as a CRC error: counted, one NAK, nothing used, and a's replay
    delivers the protocol flits."""
    env = await setup(dut)
    wire = await bring_up_checked(env)
    rng = random.Random(env.rng.getrandbits(32))
    state = {"case": None, "hits": []}

    def rewrite(record):
        flit = record.flit
        case = state["case"]
        if case is None or flit.nak or flit.replayed:
            return None
        ftype, what = case
        if flit.ftype != ftype:
            return None
        changed = codec.flit_from_bytes(flit.to_bytes())
        if what == "type":
            changed.ftype = codec.FT_RSVD
        else:
            changed.high = what
        state["case"] = None
        state["hits"].append((record.cycle, flit.ftype, flit.seq, what))
        record.rewritten = True
        return changed.reseal()

    def mark_bad(record):
        # the model must not take the rewritten flit as good
        if getattr(record, "rewritten", False):
            record.fate = "corrupted"
        return False
    env.link.mutate_when("a", rewrite)
    env.link.drop_when("a", mark_bad)

    names = ("CRC_ERR", "NAK_TX", "LINK_RESET", "FLIT_RX")
    cases = ((codec.FT_PROT, "type"), (codec.FT_PROT, 0x8), (codec.FT_PROT, 0x1), (codec.FT_IDLE, "type"),
             (codec.FT_IDLE, 0x4))
    for ftype, what in cases:
        await env.cycles(200)
        before = await counters(env, "b", names)
        naks = len(wire.events("b", "NAK_TX"))
        hits = len(state["hits"])
        state["case"] = (ftype, what)
        for index in range(4):
            env.req["a"].write(env.remote("a", 0xA000 + index * 0x100 + len(state["hits"]) * 0x1000),
                               [(rng.getrandbits(1024), (1 << 128) - 1)] * 2, awid=index)
        await env.drain()
        await wait_for(env, lambda: len(state["hits"]) > hits, 2000, f"a flit to rewrite ({ftype}, {what})")
        # a's next protocol flit ends the discard an idle flit started
        env.req["a"].write(env.remote("a", 0xF000), [(rng.getrandbits(1024), (1 << 128) - 1)] * 2, awid=5)
        await env.drain()
        await env.cycles(300)
        after = await counters(env, "b", names)
        delta = {name: (after[name] - before[name]) % (1 << 32) for name in names}
        naks = len(wire.events("b", "NAK_TX")) - naks
        env.log.info(f"b: {state['hits'][-1]}: counters rose by {delta}, {naks} NAKs on the wire")
        if delta["CRC_ERR"] != 1 or delta["NAK_TX"] != 1 or naks != 1 or delta["LINK_RESET"]:
            env.error(f"b: flit type {ftype} rewritten with {what}: counters rose by {delta}, {naks} NAKs on the "
                      f"wire, expected one CRC error, one NAK and no link reset")
        cor, _ = await expect_status(env, "b", uncor=0)
        if not cor >> ERRC_BAD_FLIT & 1:
            env.error(f"b: BAD_FLIT not recorded for a flit with {what}")
        await clear_status(env, "b")
    env.link.mutate_when("a", None)
    env.link.drop_when("a", None)
    await traffic_both(env, 30)
    await env.finish()


def reset_a(env, marks):
    resets = env.link_resets["a"]
    return resets[marks["a"]] if len(resets) > marks["a"] else env.now("a")


@cocotb.test()
async def tsync_stops_in_rstprep(dut):
    """The endpoint starts reset-prepare just after sending a TSYNC_REQ. The link has left ACTIVE,
    so tb_locked falls, no request follows, and the response is counted stale. After the link
    reset the exchanges start again and lock."""
    env = await setup(dut, delay=40)
    wire = await bring_up_checked(env)
    k = 8
    interval = 1 << k
    locked = getattr(dut, "b_tb_locked")
    requests = []

    def watch(record):
        if record.side == "b" and carries(record, codec.MT_TSYNC_REQ):
            requests.append(record.cycle)
    env.link.tx_listeners.append(watch)
    await env.csr_write("b", R_TSYNC_CFG, k | 1 << 5 | TSYNC_EN)
    await wait_for(env, lambda: locked.value.is_resolvable and int(locked.value), 40 * interval, "tb_locked at b")
    stale = await env.csr_read("b", R_CNT_TSYNC["STALE"])

    count = len(requests)
    await wait_for(env, lambda: len(requests) > count, 4 * interval, "a TSYNC_REQ from b", side="b")
    marks = before_fault(env)
    await env.csr_write("b", R_CTRL, CTRL_LINK_EN | CTRL_RSTPREP)
    entered = env.now("b")
    await env.cycles(8, "b")
    state = await env.link_state_of("b")
    if state != LINK_RSTPREP:
        env.error(f"b: link state {state} after CTRL.RSTPREP")
    await ReadOnly()
    if int(locked.value):
        env.error("b: tb_locked still set in RSTPREP")
    await RisingEdge(env.ports["b"].clk)
    status = await env.csr_read("b", R_STATUS)
    if status >> 14 & 1:
        env.error("b: STATUS.TB_LOCKED set in RSTPREP")

    await back_up(env, marks)
    answers = [r.cycle for r in wire.tx["a"] if requests[count] < r.cycle < reset_a(env, marks)
               and carries(r, codec.MT_TSYNC_RSP)]
    reset = env.link_resets["b"][marks["b"]] if len(env.link_resets["b"]) > marks["b"] else None
    late = [cycle for cycle in requests if entered < cycle and (reset is None or cycle < reset)]
    if late:
        env.error(f"b: TSYNC_REQ sent at cycles {late} in RSTPREP (entered at {entered}, link reset at {reset})")
    after = await env.csr_read("b", R_CNT_TSYNC["STALE"])
    env.log.info(f"b: request at {requests[count]}, RSTPREP from {entered}, response sent by a at {answers[:1]}, "
                 f"link reset at {reset}, CNT_TSYNC_STALE {stale} to {after}")
    if answers and after - stale != 1:
        env.error(f"b: CNT_TSYNC_STALE rose by {after - stale} for the response to the abandoned exchange")
    if not answers:
        env.error("a: no TSYNC_RSP to the last request")
    await wait_for(env, lambda: int(locked.value), 40 * interval, "tb_locked at b after the link reset")
    await env.csr_write("b", R_TSYNC_CFG, k | 1 << 5)
    await env.cycles(4 * interval)
    await traffic_both(env, 20)
    await env.finish()


@cocotb.test()
async def credit_overreturn_channels(dut):
    """One credit too many returned at rest in a credit unit of b, on RSP, DAT, MGT and SNP (which
    the memory build never grants): each is a PROTOCOL link reset at a. Bits 63:60 of the credit
    unit set are ignored."""
    env = await setup(dut, link_hold=300)
    wire = await bring_up_checked(env)
    state = {"field": None, "cycle": None}

    def extra(record):
        flit = record.flit
        if state["field"] is None or flit.ftype != codec.FT_IDLE:
            return None
        changed = codec.flit_from_bytes(flit.to_bytes())
        if state["field"] == "high":
            changed.units[0] |= 0xF << 60
        else:
            counts = codec.unpack_credit_unit(flit.units[0])
            counts[state["field"]] = (counts[state["field"]] + 1) % codec.SEQ_MOD
            changed.units[0] = codec.pack_credit_unit(counts)
        state.update(field=None, cycle=record.cycle)
        return changed.reseal()
    env.link.mutate_when("b", extra)

    for field in ("rsp", "dat", "mgt", "snp", "high"):
        await traffic_both(env, 10)
        await env.drain()
        await env.cycles(300)
        for side in SIDES:
            await clear_status(env, side)
        marks = before_fault(env)
        audit_errors = len(env.audit.errors)
        state.update(field=field, cycle=None)
        await wait_for(env, lambda: state["cycle"] is not None, 2000, "an idle flit of b")
        await env.cycles(200)
        # the audit sees the same over-return
        del env.audit.errors[audit_errors:]
        resets = len(env.link_resets["a"]) - marks["a"]
        _, uncor = await expect_status(env, "a")
        first = await env.csr_read("a", R_FIRST_ERR)
        env.log.info(f"{field}: a took {resets} link resets, uncorrectable status {uncor:#x}, FIRST_ERR {first:#x}")
        if field == "high":
            if resets or uncor:
                env.error(f"a: bits 63:60 of a credit unit set gave {resets} link resets and status {uncor:#x}")
            continue
        if resets != 1 or uncor != 1 << 1 or first != FIRST_VALID | FIRST_UNCOR | 1:
            env.error(f"a: one {field} credit too many gave {resets} link resets, uncorrectable status "
                      f"{uncor:#x}, FIRST_ERR {first:#x}, expected one PROTOCOL link reset")
        await back_up(env, marks)
    env.link.mutate_when("b", None)
    await traffic_both(env, 20)
    await env.finish()


@cocotb.test()
async def cap_request_any_index(dut):
    """CAP_REQ for indexes 0, 1, 2, 7 and 255 written into a's flits in ACTIVE. b answers each in
    turn: vector 0, vector 1 with the last flag, and an empty response with the last flag for
    every index past the last vector."""
    env = await setup(dut)
    wire = await bring_up_checked(env)
    injector = MgtInjector(env, "a")
    stop = {"done": False}
    sender = cocotb.start_soon(keep_sending(env, "a", stop))
    start = env.now("b")
    caps = [await env.csr_read("a", r) for r in (R_PEER_CAP0_LO, R_PEER_CAP0_HI, R_PEER_CAP1_LO, R_PEER_CAP1_HI)]
    indexes = (0, 1, 2, 7, 255)
    for index in indexes:
        injector.send(codec.encode_mgt(codec.MT_CAP_REQ, index=index))
    await injector.wait()
    await env.cycles(300)
    stop["done"] = True
    await sender
    answers = [m for r in wire.tx["b"] if r.cycle > start for m in r.messages
               if m.op == codec.OP_MGT and m["mtype"] == codec.MT_CAP_RSP]
    vec0, vec1 = cap_vectors(env, "b", 1024)
    want = {0: (0, 0, [vec0]), 1: (1, 0, [vec1])}
    got = [(m["index"], m["last"], m["empty"], m["payload"]) for m in answers]
    env.log.info(f"b: answers {[(i, l, e, [hex(u) for u in p]) for i, l, e, p in got]}")
    if [g[0] for g in got] != list(indexes):
        env.error(f"b: CAP_RSP indexes {[g[0] for g in got]}, expected {list(indexes)} in turn")
    for index, last, empty, payload in got:
        if index in want:
            w_last, w_empty, w_payload = want[index]
            # bits 1:0 of vector 1 depend on the build's features, as in peer_cap
            if index == 1:
                payload = [unit & ~3 for unit in payload]
            ok = (last, empty, payload) == (w_last, w_empty, w_payload)
        else:
            ok = (last, empty, payload) == (1, 1, [])
        if not ok:
            env.error(f"b: CAP_RSP {index} has last {last}, empty {empty}, payload {[hex(u) for u in payload]}")
    after = [await env.csr_read("a", r) for r in (R_PEER_CAP0_LO, R_PEER_CAP0_HI, R_PEER_CAP1_LO, R_PEER_CAP1_HI)]
    env.log.info(f"a: PEER_CAP {[hex(v) for v in caps]} before the answers, {[hex(v) for v in after]} after")
    for side in SIDES:
        await expect_status(env, side, cor=0, uncor=0)
        if await env.link_state_of(side) != LINK_ACTIVE:
            env.error(f"{side}: link left ACTIVE")
    await traffic_both(env, 20)
    await env.finish()


@cocotb.test()
async def retry_limit_in_rstprep(dut):
    """a enters RSTPREP with a read held at b's memory, and every protocol flit of a is lost from its
    RSTPREP_REQ on. The replay timer reaches RETRY_LIMIT in RSTPREP: a link reset with RETRY_LIMIT
    at a and PEER_RESET at b."""
    env = await setup(dut, scripted=("b",))
    wire = await bring_up_checked(env)
    await env.csr_write("a", R_REPLAY_TIMER, 300)
    await env.csr_write("a", R_RETRY_LIMIT, 2)
    row = 0x4C400
    env.slave["b"].read_if.hold_rows.add(row >> 8)
    env.fuzzy["a"] = True
    env.req["a"].read(env.remote("a", row), length=1, arid=2)
    await env.cycles(60)
    for side in SIDES:
        await clear_status(env, side)
    marks = before_fault(env)
    lost = {"on": True, "count": 0}

    def drop(record):
        if lost["on"] and record.flit.ftype == codec.FT_PROT:
            lost["count"] += 1
            return True
        return False
    env.link.drop_when("a", drop)
    await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_RSTPREP)
    env.link_state["a"] = LINK_RSTPREP
    await env.cycles(100)
    state = await env.link_state_of("a")
    if state != LINK_RSTPREP:
        env.error(f"a: link state {state} after CTRL.RSTPREP with a read outstanding")
    await wait_for(env, lambda: len(env.link_resets["a"]) > marks["a"], 4000, "a's link reset")
    lost["on"] = False
    env.log.info(f"a: {lost['count']} protocol flits lost, link reset at {env.link_resets['a'][marks['a']]}")
    await env.cycles(40)
    await expect_status(env, "a", cor=1 << ERRC_REPLAY, uncor=1 << ERRU_RETRY_LIMIT)
    first = await env.csr_read("a", R_FIRST_ERR)
    if first != FIRST_VALID | ERRC_REPLAY:
        env.error(f"a: FIRST_ERR {first:#010x}, expected the first replay")
    await back_up(env, marks)
    await expect_status(env, "b", cor=1 << ERRC_PEER_RESET, uncor=0)
    env.slave["b"].read_if.release(row >> 8)
    await env.cycles(300)
    await traffic_both(env, 20)
    await env.finish()


@cocotb.test()
async def nak_timer_repeat(dut):
    """b discards for several NAK_TIMER periods while every protocol flit of a is lost, and more
    bad flits arrive during the discard. b repeats its NAK every NAK_TIMER cycles and sends no
    NAK for the later bad flits."""
    env = await setup(dut)
    wire = await bring_up_checked(env)
    timer = 200
    await env.csr_write("b", R_NAK_TIMER, timer)
    # every repeated NAK replays the same oldest flit, which counts as a retry
    await env.csr_write("a", R_RETRY_LIMIT, 15)
    rng = random.Random(env.rng.getrandbits(32))
    state = {"mode": None, "bad": [], "lost": 0}

    def corrupt(record):
        flit = record.flit
        if flit.ftype != codec.FT_PROT:
            return False
        if state["mode"] == "first" and not flit.replayed:
            state["mode"] = "drop"
            state["bad"].append(record.cycle)
            return True
        if state["mode"] == "drop" and len(state["bad"]) < 3 and record.cycle > state["bad"][-1] + 150:
            state["bad"].append(record.cycle)
            return True
        return False

    def drop(record):
        if state["mode"] != "drop" or record.flit.ftype != codec.FT_PROT or record.cycle == state["bad"][-1]:
            return False
        if len(state["bad"]) < 3 and record.cycle > state["bad"][-1] + 150:
            # left to corrupt
            return False
        state["lost"] += 1
        return True
    env.link.corrupt_when("a", corrupt)
    env.link.drop_when("a", drop)
    naks_before = len(wire.events("b", "NAK_TX"))
    state["mode"] = "first"
    for index in range(3):
        env.req["a"].write(env.remote("a", 0xB000 + index * 0x100), [(rng.getrandbits(1024), (1 << 128) - 1)] * 2,
                           awid=index)
    await wait_for(env, lambda: state["mode"] == "drop", 400, "the first bad flit")
    start = env.now("a")
    await env.cycles(3 * timer + timer // 2)
    state["mode"] = None
    end = env.now("a")
    await env.drain()
    await env.cycles(300)
    naks = [c for c in wire.events("b", "NAK_TX")][naks_before:]
    inside = [c for c in naks if c < end + 2 * env.link.dirs["a"].delay + 40]
    gaps = [later - earlier for earlier, later in zip(inside, inside[1:])]
    env.log.info(f"b: bad flits sent at {state['bad']}, {state['lost']} flits lost from {start} to {end}, "
                 f"NAKs at {naks}, {gaps} apart, NAK_TIMER {timer}")
    if len(state["bad"]) < 3:
        env.error(f"only {len(state['bad'])} bad flits during the discard")
    if len(inside) < 3:
        env.error(f"b: {len(inside)} NAKs during a discard of more than three NAK_TIMER periods")
    if any(not timer - 2 <= gap <= timer + 4 for gap in gaps):
        env.error(f"b: NAKs {gaps} cycles apart during the discard, NAK_TIMER is {timer}")
    resets = await env.csr_read("a", R_CNT["LINK_RESET"])
    if resets:
        env.error(f"a: {resets} link resets")
    env.link.corrupt_when("a", None)
    env.link.drop_when("a", None)
    await traffic_both(env, 20)
    await env.finish()


@cocotb.test()
async def lost_acks_duplicates(dut):
    """Every flit of b lost for a while, so a's replay timer resends flits that b has already
    accepted. b counts each as a duplicate, exactly as on the wire, and timer replays of one oldest
    flit are at least REPLAY_TIMER + T_REPLAY - 3 cycles apart."""
    env = await setup(dut)
    wire = await bring_up_checked(env)
    timer = 300
    await env.csr_write("a", R_REPLAY_TIMER, timer)
    await env.csr_write("a", R_RETRY_LIMIT, 15)
    rng = random.Random(env.rng.getrandbits(32))
    await env.cycles(300)
    window = CounterWindow(env, wire)
    await window.open()
    lost = {"on": False}
    env.link.drop_when("b", lambda record: lost["on"] and record.flit.ftype != codec.FT_INIT)
    lost["on"] = True
    start = env.now("a")
    for index in range(8):
        env.req["a"].write(env.remote("a", 0xC000 + index * 0x100), [(rng.getrandbits(1024), (1 << 128) - 1)] * 2,
                           awid=index % 4)
    await env.cycles(3 * timer)
    lost["on"] = False
    await env.drain()
    await env.cycles(400)
    deltas = await window.close()
    starts = [c for c in wire.replay_starts("a") if c > start]
    gaps = [later - earlier for earlier, later in zip(starts, starts[1:])]
    env.log.info(f"a: replays from {starts}, {gaps} apart; b counted {deltas['b']['DUP']} duplicates")
    if deltas["b"]["DUP"] < 8:
        env.error(f"b: {deltas['b']['DUP']} duplicates, expected at least the eight writes' flits again")
    if len(starts) < 2:
        env.error(f"a: {len(starts)} timer replays while every ack was lost")
    if any(gap < timer + T_REPLAY - 3 for gap in gaps):
        env.error(f"a: timer replays {gaps} cycles apart, REPLAY_TIMER is {timer}")
    await traffic_both(env, 20)
    await env.finish()


@cocotb.test()
async def tsync_offset_register(dut):
    """TSYNC_OFFSET after each exchange is the model's offset in units of 2^-16 ns, and
    TSYNC_STATUS holds the exchange's number with none open. A response with t2 moved 70 us later
    saturates the offset high, and the exchange that corrects the step saturates it low."""
    bench = await timebench.setup(dut)
    bench.compare.judging = False
    await bench.bring_up()
    watch = bench.watch
    endpoint = timebench.ENDPOINT
    period = bench.periods[endpoint]

    def allowed(offset):
        # the rounding of a negative offset to 2^-16 ns is not given, so down and toward zero pass
        values = {offset >> 16, -(-offset >> 16)}
        return {max(-(1 << 31), min((1 << 31) - 1, value)) & 0xFFFFFFFF for value in values}

    async def next_exchange(what):
        count = len(watch.offsets)
        waited = 0
        while len(watch.offsets) == count:
            await Timer(32 * period, unit="ps")
            waited += 32
            if waited > 8 << bench.k:
                raise AssertionError(f"no exchange completed for {what}")
        await Timer(16 * period, unit="ps")
        got = await bench.csr_read(endpoint, R_TSYNC_OFFSET)
        status = await bench.csr_read(endpoint, timebench.R_TSYNC_STATUS)
        if status & 0xFF != watch.completed[-1] % 256 or status >> 8 & 1:
            bench.error(f"endpoint: TSYNC_STATUS {status:#x} after exchange {watch.completed[-1]} completed, "
                        f"expected its number with no exchange open")
        offset = watch.offsets[-1]
        bench.log.info(f"{what}: offset {offset / (1 << 32):+.4f} ns, TSYNC_OFFSET {got:#010x}")
        if got not in allowed(offset):
            bench.error(f"endpoint: TSYNC_OFFSET {got:#010x} after {what}, expected "
                        f"{' or '.join(f'{w:#010x}' for w in sorted(allowed(offset)))}")
        return got

    for index in range(4):
        await next_exchange(f"exchange {index + 1}")
    moved = timebench.OneShot(codec.MT_TSYNC_RSP, lambda record: timebench.rewrite_response(record, t2_ns=70000))
    bench.link.mutate[timebench.ROOT] = moved
    moved.armed = True
    high = await next_exchange("t2 moved 70 us later")
    low = await next_exchange("the exchange after it")
    if (high, low) != (0x7FFFFFFF, 0x80000000):
        bench.error(f"endpoint: TSYNC_OFFSET {high:#010x} and then {low:#010x}, expected saturation at "
                    f"0x7fffffff and then 0x80000000")
    bench.finish()


@cocotb.test()
async def replay_followed_without_gap(dut):
    """Reads, then writes, from a with requests always waiting on s_axi, and three corrupted flits
    in each. The first new flit after a replay of k flits starts max(2, 13 - 2k) cycles after the
    last replayed flit, so a replay of six or more is followed without an empty cycle."""
    env = await setup(dut)
    wire = await bring_up_checked(env)
    found = []
    for write in (False, True):
        plan = FaultPlan(env, "a", {30: "corrupt", 90: "corrupt", 150: "corrupt"})
        mark = env.now("a")
        traffic = Traffic(env, "a", random.Random(env.rng.getrandbits(32)), full_rows=True, sequential=True,
                          regions=[("rw", 1)])
        await traffic.run(250, outstanding=24, write=write)
        await env.drain()
        if not plan.done():
            env.error(f"only {plan.hits} of the planned faults were applied")
        gaps = wire.replay_gaps("a", after=mark)
        env.log.info(f"a: {'writes' if write else 'reads'}: replays of k flits and the cycles to the next new "
                     f"flit {gaps}")
        found += gaps
    if len(found) < 6:
        env.error(f"a: only {len(found)} replays followed by a new flit")
    for length, gap in found:
        if gap != max(2, 13 - 2 * length):
            env.error(f"a: first new flit {gap} cycles after the last of {length} replayed flits, expected "
                      f"{max(2, 13 - 2 * length)}")
    await env.finish()


@cocotb.test()
async def replay_gap_two_flits(dut):
    """Reads from a every six cycles, so few flits are unacknowledged and a read waits on s_axi at
    every NAK. Stray beats at b make it NAK. The first new flit after a replay of k flits starts
    max(2, 13 - 2k) cycles after the last replayed flit."""
    env = await setup(dut, delay=2)
    wire = await bring_up_checked(env)
    tap = RxTap(env, wire)
    stop = {"done": False}

    async def reads():
        row = 0
        while not stop["done"]:
            if env.outstanding["a"] < 40:
                row = (row + 1) % 4096
                env.req["a"].read(env.remote("a", row << 8), length=1, arid=row % 8)
            await env.cycles(6)
    task = cocotb.start_soon(reads())
    await env.cycles(300)
    mark = env.now("a")
    for _ in range(8):
        tap.inject("b", ["stray"])
        await env.cycles(250)
    stop["done"] = True
    await task
    await env.drain()
    gaps = wire.replay_gaps("a", after=mark)
    env.log.info(f"a: replays of k flits and the cycles to the next new flit {gaps}")
    if len([1 for length, _ in gaps if length < 6]) < 3:
        env.error(f"a: fewer than three short replays followed by a new flit: {gaps}")
    for length, gap in gaps:
        if gap != max(2, 13 - 2 * length):
            env.error(f"a: first new flit {gap} cycles after the last of {length} replayed flits, expected "
                      f"{max(2, 13 - 2 * length)}")
    await env.finish()


@cocotb.test()
async def peer_cap_cleared(dut):
    """A link reset clears the capability vectors: a's PEER_CAP registers read zero while its link
    is disabled. After the next bring-up they hold the peer's vectors again, with the
    RESP_LIFETIME that b was given in the meantime."""
    env = await setup(dut)
    wire = await bring_up_checked(env)
    registers = (R_PEER_CAP0_LO, R_PEER_CAP0_HI, R_PEER_CAP1_LO, R_PEER_CAP1_HI)
    marks = before_fault(env)
    await env.csr_write("a", R_CTRL, CTRL_ROOT)
    await env.cycles(50)
    cleared = [await env.csr_read("a", r) for r in registers]
    if any(cleared):
        env.error(f"a: PEER_CAP {[hex(v) for v in cleared]} after its link reset, expected zero")
    await env.csr_write("b", R_RESP_LIFETIME, 700)
    await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT)
    await back_up(env, marks)
    vec0, vec1 = cap_vectors(env, "b", 700)
    got0 = await env.csr_read("a", R_PEER_CAP0_LO) | await env.csr_read("a", R_PEER_CAP0_HI) << 32
    got1 = await env.csr_read("a", R_PEER_CAP1_LO) | await env.csr_read("a", R_PEER_CAP1_HI) << 32
    if got0 != vec0 or got1 & ~3 != vec1:
        env.error(f"a: PEER_CAP {got0:#x} {got1:#x} after the new bring-up, expected {vec0:#x} {vec1:#x} "
                  f"(bits 1:0 of vector 1 free)")
    await traffic_both(env, 20)
    await env.finish()


# NAK CHECK AND LINK LOSS MID FLIT

# last beat of a NAK-carrying flit on pcs_rx to the cycle the NAK is checked
NAK_CHECK = 3
# first beat of the write's flit, in cycles after the NAK's last beat. At NAK_CHECK or less the flit
# has begun by the check, and at 14 or less it was scheduled before the NAK arrived.
NAK_LEADS = (0, 1, 2, 3, 4, 5, 6, 7, 8, 11, 14)
# cycles with no flit either way before a fault is aimed
QUIET_CYCLES = 48
# cycles of pcs_link_up low at both sides, more than the wire delay, so that no beat sent before
# the loss arrives after it
LINK_LOW = 32


async def start_of(env, side, cycle):
    """Returns just after the edge that begins the side's cycle, so that what is written then is
    on the pins in that cycle."""
    port = env.ports[side]
    await ReadOnly()
    if env.now(side) >= cycle:
        raise AssertionError(f"{side}: cycle {cycle} has begun already, now {env.now(side)}")
    while env.now(side) < cycle - 1:
        await RisingEdge(port.clk)
        await ReadOnly()
    await RisingEdge(port.clk)


async def quiet_link(env, wire, limit=4000):
    """Nothing outstanding and no flit either way for QUIET_CYCLES cycles."""
    start = env.now("a")
    while env.now("a") - start < limit:
        if any(env.outstanding[side] for side in SIDES):
            await env.cycles(16)
            continue
        sent = [len(wire.tx[side]) for side in SIDES]
        await env.cycles(QUIET_CYCLES)
        if sent == [len(wire.tx[side]) for side in SIDES]:
            return
    raise AssertionError(f"link not quiet within {limit} cycles")


async def write_at(env, side, raddr, cycle, rng):
    """A 256-byte write with its AW and W beats offered from the cycle on. Returns the handshake
    cycles of the AW and of the W beats."""
    await start_of(env, side, cycle)
    set_aw(env, side, raddr, raddr >> 8 & 0xF)
    address = cocotb.start_soon(hold_until_taken(env, side, "s_axi_awvalid", "s_axi_awready"))
    beats = await drive_w(env, side, full_row(rng))
    return await address, beats


def nak_after(wire, side, cycle):
    """The first good NAK-carrying flit received by the side after the cycle."""
    return next((record for record in wire.rx[side] if record.cycle > cycle and record.good and record.flit.nak
                 and record.flit.ftype != codec.FT_INIT), None)


async def watch_level(env, side, name, state):
    port = env.ports[side]
    while state["run"]:
        await RisingEdge(port.clk)
        await ReadOnly()
        if level(env, side, name):
            state["high"].append(env.now(side))


class IdleFault:
    """Corrupts the sender's next idle flit once armed."""

    def __init__(self, env, sender):
        self.env = env
        self.armed = False
        self.cycles = []
        self.event = Event()
        env.link.corrupt_when(sender, self._select)

    def _select(self, record):
        if not self.armed or record.flit.ftype != codec.FT_IDLE:
            return False
        self.armed = False
        self.cycles.append(record.cycle)
        self.event.set()
        return True

    async def next(self, limit=1000):
        self.event.clear()
        self.armed = True
        if not await wait_or_cycles(self.env, self.event, limit):
            raise AssertionError(f"no idle flit to corrupt within {limit} cycles")
        # the flit is taken in the read-only phase of its beat 1
        await Timer(1, unit="step")
        return self.cycles[-1]


async def wait_or_cycles(env, event, limit):
    timer = Timer(limit * env.periods["a"], unit="ps")
    await First(event.wait(), timer)
    return event.is_set()


async def nak_round(env, wire, fault, lead, raddr, reach, taken, rng):
    """One corrupted idle flit of A and a write whose first flit is aimed lead cycles after B's NAK.
    Returns the NAK, the write's handshake cycles and its new flits."""
    await quiet_link(env, wire)
    await clear_status(env, "a")
    corrupted = await fault.next()
    handshake = corrupted + reach + lead - LAT_WRITE
    address, beats = await write_at(env, "a", raddr, handshake - taken, rng)
    await env.cycles(T_REPLAY + 48)
    nak = nak_after(wire, "a", corrupted)
    flits = [r for r in wire.tx["a"] if r.cycle > beats[-1] and r.flit.ftype == codec.FT_PROT and not r.flit.replayed]
    return corrupted, nak, address, beats, flits


@cocotb.test()
async def nak_check_at_first_beat(dut):
    """Idle flits of A corrupted on a quiet link, so that B's NAK, carried by an idle flit, finds no
    flit of A unacknowledged but a 256-byte write already scheduled. The write's first beat is aimed
    0 to 14 cycles after the NAK's last beat on pcs_rx. When it is on pcs_tx by the check, three
    cycles after that beat, its flits are replayed from T_REPLAY after the NAK, and CNT_REPLAY, the
    REPLAY status bit and err_cor count one replay. Later, the NAK is ignored and nothing is counted.
    Either way B accepts each flit once and the write completes once."""
    env = await setup(dut)
    wire = await bring_up_checked(env)
    rng = random.Random(env.rng.getrandbits(32))
    fault = IdleFault(env, "a")

    # calibration, with the write sent after the check
    await quiet_link(env, wire)
    corrupted = await fault.next()
    await wait_for(env, lambda: nak_after(wire, "a", corrupted) is not None, 400, "B's NAK")
    reach = nak_after(wire, "a", corrupted).cycle - corrupted
    offered = env.now("a") + 8
    address, beats = await write_at(env, "a", 0xD000, offered, rng)
    # the write is granted with its last W beat
    taken = beats[-1] - offered
    env.log.info(f"a: idle flit corrupted at cycle {corrupted}, B's NAK ends on pcs_rx {reach} cycles later; a "
                 f"write offered at {offered} is taken with AW at {address} and W at {beats}")

    outcomes = []
    for index, lead in enumerate(NAK_LEADS):
        replays = await env.csr_read("a", R_CNT["REPLAY"])
        pulses = env.pulses["a"]["err_cor"]
        corrupted, nak, address, beats, flits = await nak_round(env, wire, fault, lead, 0xD100 + index * 0x100,
                                                                reach, taken, rng)
        if nak is None or not flits:
            env.error(f"a: lead {lead}: no NAK after the idle flit corrupted at cycle {corrupted}, or no flit "
                      f"of the write")
            continue
        check = nak.cycle + NAK_CHECK
        seen = flits[0].cycle - nak.cycle
        seqs = [r.flit.seq for r in flits]
        begun = seen <= NAK_CHECK
        replayed = [r for r in wire.tx["a"] if r.cycle > nak.cycle and r.flit.replayed]
        env.log.info(f"a: lead {lead}: idle flit corrupted at {corrupted}, NAK (ack {nak.flit.ack}, type "
                     f"{nak.flit.ftype}) ends on pcs_rx at {nak.cycle}, AW at {address}, W at {beats}, flits "
                     f"{seqs} begin at {[r.cycle for r in flits]} ({seen} cycles after the NAK), replayed "
                     f"{[(r.cycle, r.flit.seq) for r in replayed]}")

        # the case: an idle flit's NAK acknowledging everything before the write, granted by the check
        if nak.flit.ftype != codec.FT_IDLE or seen != lead or beats[-1] > check \
                or nak.flit.ack != (seqs[0] - 1) % codec.SEQ_MOD:
            env.error(f"a: lead {lead} missed the case: NAK type {nak.flit.ftype} ack {nak.flit.ack}, write "
                      f"granted at {beats[-1]}, its first flit {seqs[0]} {seen} cycles after the NAK")
            continue

        # replay only of a flit begun by the check
        count = (await env.csr_read("a", R_CNT["REPLAY"]) - replays) % (1 << 32)
        status = await env.csr_read("a", R_ERR_COR_STATUS)
        pulsed = env.pulses["a"]["err_cor"] - pulses
        again = [r.flit.seq for r in replayed]
        if begun:
            want = 1, 1 << ERRC_REPLAY, 1
            if again != seqs or replayed[0].cycle != nak.cycle + T_REPLAY:
                env.error(f"a: lead {lead}: flits {seqs} begun by the check, replayed "
                          f"{[(r.cycle, r.flit.seq) for r in replayed]}, expected all of them from cycle "
                          f"{nak.cycle + T_REPLAY}")
        else:
            want = 0, 0, 0
            if replayed:
                env.error(f"a: lead {lead}: flits {again} replayed from cycle {replayed[0].cycle} after a NAK "
                          f"checked at {check}, before flit {seqs[0]} began at {flits[0].cycle}")
        if (count, status, pulsed) != want:
            env.error(f"a: lead {lead}: CNT_REPLAY rose by {count}, ERR_COR_STATUS {status:#x}, {pulsed} err_cor "
                      f"pulses; expected {want[0]}, {want[1]:#x}, {want[2]}")

        # the peer takes each flit once, and drops the replayed copies as duplicates
        for record in flits:
            taken_by_b = [r.cycle for r in wire.rx["b"] if r.cycle > nak.cycle and r.accepted
                          and r.flit.seq == record.flit.seq]
            if len(taken_by_b) != 1:
                env.error(f"b: flit {record.flit.seq} accepted at cycles {taken_by_b}, expected once")
        duplicates = [r.flit.seq for r in wire.rx["b"] if r.cycle > nak.cycle and r.dup]
        if duplicates != (again if begun else []):
            env.error(f"b: lead {lead}: duplicates {duplicates} received, replayed {again}")
        outcomes.append((lead, seen, seqs[0], "replayed" if again else "once"))

    env.log.info(f"a: (lead, cycles seen, first flit, outcome) {outcomes}")
    await clear_status(env, "a")
    await traffic_both(env, 20)
    await env.finish()


class LinkCut:
    """Stands between the link model and pcs_rx of both sides. Once armed, it takes pcs_link_up of
    both sides low, at one side in the cycle after beat 0 of the next flit it receives, for low
    cycles. Every beat due while a side's pcs_link_up is low is dropped, beat 1 of that flit first,
    as by a PCS that has lost lane lock, and after it the PCS starts on a flit boundary."""

    def __init__(self, env, side, low):
        self.env = env
        self.side = side
        self.low = low
        self.state = None
        self.beat0 = None
        self.flit = None
        self.down = {}
        self.up = {}
        self.dropped = 0
        self.inner = env.link.next_rx
        env.link.next_rx = self.next_rx

    def arm(self):
        self.state = "armed"

    def _drop(self, side, time, whole):
        direction = self.env.link.dirs[PEER[side]]
        while direction.in_flight and direction.in_flight[0].due <= time:
            direction.elastic.append(direction.in_flight.popleft())
        while direction.elastic and (whole or not direction.elastic[0].sof):
            direction.elastic.popleft()
            self.dropped += 1
        if not whole and not direction.elastic:
            while direction.in_flight and not direction.in_flight[0].sof:
                direction.in_flight.popleft()
                self.dropped += 1

    def next_rx(self, side, cycle, time):
        if self.state is None or side in self.up:
            return self.inner(side, cycle, time)
        link = self.env.link
        if self.state == "armed":
            beat = self.inner(side, cycle, time)
            if side == self.side and beat is not None and beat.sof:
                self.state = "cut"
                self.beat0 = cycle
                self.flit = beat.record.flit
            return beat
        if side not in self.down:
            self.down[side] = cycle
            link.link_up[side] = 0
        elif cycle >= self.down[side] + self.low:
            link.link_up[side] = 1
            self.up[side] = cycle
            if len(self.up) == len(SIDES):
                self.state = None
            self._drop(side, time, whole=False)
            return self.inner(side, cycle, time)
        self._drop(side, time, whole=True)
        return None


@cocotb.test()
async def half_flit_at_link_loss(dut):
    """Beat 0 of a flit of B on A's pcs_rx in ACTIVE, then pcs_link_up low at both sides for 32
    cycles from the next cycle, before beat 1. A takes a link reset with LINK_DOWN (masked), the
    link comes up again, and the first beat A receives after the loss is B's first init flit. The
    half flit goes with the old link: CNT_CRC_ERR stays 0, BAD_FLIT stays clear, and neither irq
    nor err_cor rises at A."""
    env = await setup(dut)
    wire = await bring_up_checked(env)
    await traffic_both(env, 20)
    await quiet_link(env, wire)
    await env.csr_write("a", R_ERR_UNCOR_MASK, 1 << ERRU_LINK_DOWN)
    await clear_status(env, "a")
    crc_before = await env.csr_read("a", R_CNT["CRC_ERR"])
    resets_before = await env.csr_read("a", R_CNT["LINK_RESET"])
    pulses = dict(env.pulses["a"])
    irq = {"high": [], "run": True}
    watcher = cocotb.start_soon(watch_level(env, "a", "irq", irq))

    marks = before_fault(env)
    cut = LinkCut(env, "a", LINK_LOW)
    cut.arm()
    await wait_for(env, lambda: len(cut.up) == len(SIDES), 1000, "a flit of B to cut")
    await back_up(env, marks)
    await env.cycles(200)
    irq["run"] = False
    await watcher

    resets = env.link_resets["a"][marks["a"]:]
    received = [r for r in wire.rx["a"] if r.cycle > cut.up["a"]]
    env.log.info(f"a: beat 0 of flit type {cut.flit.ftype} at cycle {cut.beat0}, pcs_link_up low at both sides "
                 f"from {cut.down} to {cut.up}, {cut.dropped} beats dropped, link resets at {resets}, first flit "
                 f"received after it of type {received[0].flit.ftype if received else None} at "
                 f"{received[0].cycle if received else None}")
    if cut.down.get("a") != cut.beat0 + 1 or not resets or not received or received[0].flit.ftype != codec.FT_INIT:
        env.error("a: the half flit, the link reset or B's init flit as the next flit received were not seen")
    crc = await env.csr_read("a", R_CNT["CRC_ERR"])
    if crc != crc_before:
        env.error(f"a: CNT_CRC_ERR rose by {(crc - crc_before) % (1 << 32)} after a half flit cut by link loss")
    count = await env.csr_read("a", R_CNT["LINK_RESET"])
    if count - resets_before != 1:
        env.error(f"a: CNT_LINK_RESET rose by {count - resets_before}, expected 1")
    await expect_status(env, "a", cor=0, uncor=1 << ERRU_LINK_DOWN)
    for name in ("err_cor", "err_uncor"):
        if env.pulses["a"][name] != pulses[name]:
            env.error(f"a: {env.pulses['a'][name] - pulses[name]} {name} pulses, expected none")
    if irq["high"]:
        env.error(f"a: irq high in {len(irq['high'])} cycles from cycle {irq['high'][0]}, with LINK_DOWN masked")
    await env.csr_write("a", R_ERR_UNCOR_MASK, 0)
    await clear_status(env, "a")
    await traffic_both(env, 20)
    await env.finish()
