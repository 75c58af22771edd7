import os

import cocotb
from cocotb.triggers import Event, First, ReadOnly, RisingEdge, Timer

import gsl_codec as codec
from gsl_syncmodel import SyncModel, sync_offset, to_ns
from cocotb_time import (
    AGENT, CTRL_LINK_EN, CTRL_LINK_RESET, CTRL_ROOT, ENDPOINT, INCREMENT, PERIOD, R_AGENT, R_CNT_TSYNC, R_CTRL,
    R_STATUS, R_TB_INCR_FRAC, R_TB_INCR_NS, R_TSYNC_CFG, R_TSYNC_STATUS, ROOT, STEP_LATENCY, STEP_WINDOW, TimeBench,
    R_LINK_HOLD, OneShot, carries, counter, expect_no_link_reset, locked_falls, now_ps, rewrite_response, setup,
    TSYNC_EN, tsync_config, PEER, TRAFFIC_SLACK, WriteTraffic, open_window,
)

R_TSYNC_INCR_NS = 0x0BC
R_TSYNC_INCR_FRAC = 0x0C0
R_CNT_LINK_RESET = 0x12C
TB_MOD = 1 << 96
SIDES = (ROOT, ENDPOINT)
# end of a register write to the first beat of the first request: the 14-cycle calendar, up to
# two cycles for the write to take effect and one flit already placed
FIRST_REQUEST = (14, 18)


# HELPERS

class Steps:
    """Each side's timebase sampled in every cycle, so the step of every edge is known."""

    def __init__(self, bench):
        self.bench = bench
        self.values = {side: [] for side in SIDES}
        self.tasks = [cocotb.start_soon(self._run(side)) for side in SIDES]

    async def _run(self, side):
        pins = self.bench.pins[side]
        while True:
            await RisingEdge(pins.clk)
            await ReadOnly()
            ns, frac = pins.tb_ns.value, pins.tb_frac.value
            if not (ns.is_resolvable and frac.is_resolvable):
                self.bench.error(f"{side}: timebase unknown at {now_ps()} ps")
                self.values[side].append(None)
                continue
            self.values[side].append(int(ns) << 32 | int(frac))

    def mark(self, side):
        return len(self.values[side])

    def steps(self, side, start, end=None):
        values = self.values[side][start:end]
        return [None if a is None or b is None else (b - a) % TB_MOD for a, b in zip(values, values[1:])]

    def stop(self):
        for task in self.tasks:
            task.cancel()


async def increment_in_use(bench, side):
    return await bench.csr_read(side, R_TSYNC_INCR_NS) << 32 | await bench.csr_read(side, R_TSYNC_INCR_FRAC)


async def set_increment(bench, side, value):
    await bench.csr_write(side, R_TB_INCR_NS, value >> 32)
    await bench.csr_write(side, R_TB_INCR_FRAC, value & 0xFFFFFFFF)


async def wait_message(bench, side, mtype, limit_cycles, receive=False):
    """The next flit of side carrying mtype, sent (or received by the peer, with its last beat
    time and the receiver's timebase then)."""
    found = Event()
    seen = []

    def on_tx(record):
        if not found.is_set() and record.side == side and not record.flit.replayed and carries(record, mtype):
            seen.append((record, record.time, None))
            found.set()

    def on_rx(receiver, record, accepted, time, tb):
        if not found.is_set() and record.side == side and accepted and not record.flit.replayed \
                and carries(record, mtype):
            seen.append((record, time, tb))
            found.set()
    listeners = bench.link.rx_listeners if receive else bench.link.tx_listeners
    listener = on_rx if receive else on_tx
    listeners.append(listener)
    await First(found.wait(), Timer(limit_cycles * PERIOD, unit="ps"))
    listeners.remove(listener)
    if not found.is_set():
        raise AssertionError(f"{side}: no flit with management type {mtype:#x} in {limit_cycles} cycles")
    return seen[0]


def response_times(record):
    for message, header in record.tsync:
        if message["mtype"] == codec.MT_TSYNC_RSP and header is record:
            payload = message["payload"]
            t2 = payload[0] << 32 | payload[2] & 0xFFFFFFFF
            t3 = payload[1] << 32 | payload[2] >> 32
            return message["index"], t2, t3
    return None


# INCREMENT REGISTERS

@cocotb.test()
async def tb_incr_extremes(dut):
    """Without a link both timebases add exactly {TB_INCR_NS, TB_INCR_FRAC} in every cycle at the
    extremes of the two registers, and TSYNC_INCR reads the increment in use. Each register
    write changes the step once, from the old value straight to the new one."""
    bench = TimeBench(dut)
    await bench.start()
    await Timer(8 * PERIOD, unit="ps")
    steps = Steps(bench)
    values = (0, 1, 0xFFFFFFFF, 1 << 32, 0xFF << 32, 0xFF << 32 | 0xFFFFFFFF, 0x80 << 32 | 0x00000001, INCREMENT)
    for side in SIDES:
        old = INCREMENT
        for value in values:
            for addr, word, field in ((R_TB_INCR_NS, value >> 32, 0xFF << 32), (R_TB_INCR_FRAC, value & 0xFFFFFFFF,
                                                                              0xFFFFFFFF)):
                new = old & ~field | (word << (32 if addr == R_TB_INCR_NS else 0)) & field
                start = steps.mark(side)
                await bench.csr_write(side, addr, word)
                await Timer(12 * PERIOD, unit="ps")
                seen = steps.steps(side, start)
                changes = [k for k in range(1, len(seen)) if seen[k] != seen[k - 1]]
                if seen[0] != old or seen[-1] != new or len(changes) > 1:
                    bench.error(f"{side}: write of {word:#x} to {addr:#05x}, increment {old:#x} to {new:#x}: "
                                f"steps {[hex(s) for s in seen]}")
                old = new
            start = steps.mark(side)
            await Timer(40 * PERIOD, unit="ps")
            seen = set(steps.steps(side, start))
            if seen != {value}:
                bench.error(f"{side}: increment {value:#x} written, timebase steps {[hex(s) for s in seen]}")
            in_use = await increment_in_use(bench, side)
            if in_use != value:
                bench.error(f"{side}: TSYNC_INCR reads {in_use:#x} with {value:#x} written")
    steps.stop()
    bench.finish()


@cocotb.test()
async def incr_written_mid_exchange(dut):
    """TB_INCR_FRAC changed at the endpoint while its exchange is open is loaded at once, the
    exchange then steps the timebase by its exact offset on top of the new increment, and a
    change at the root while it answers leaves t2 and t3 equal to its timebase at the pins."""
    bench = await setup(dut)
    watch = bench.watch
    model = watch.model
    await bench.bring_up()
    await bench.until_locked()

    # endpoint, with a request on the wire in the middle of a rate window
    while True:
        await wait_message(bench, ENDPOINT, codec.MT_TSYNC_REQ, 4 << bench.k)
        if model.open is not None and model.open.ticks not in (0, model.target):
            break
    changed = INCREMENT + 0x2000
    done = bench.done()
    await bench.csr_write(ENDPOINT, R_TB_INCR_FRAC, changed & 0xFFFFFFFF)
    model.increment = changed
    in_use = await increment_in_use(bench, ENDPOINT)
    if in_use != changed:
        bench.error(f"endpoint: TSYNC_INCR {in_use:#x} after TB_INCR_FRAC was changed with an exchange open, "
                    f"expected {changed:#x}")
    number = model.open.number
    await bench.until_done(done + 1, "exchange open across the write")
    await Timer((STEP_WINDOW + 8) * PERIOD, unit="ps")
    if number not in watch.completed:
        bench.error(f"endpoint: exchange {number} open at the write was not applied")

    # root, while the request is on its way
    await wait_message(bench, ENDPOINT, codec.MT_TSYNC_REQ, 4 << bench.k)
    done = bench.done()
    await bench.csr_write(ROOT, R_TB_INCR_FRAC, 0x80000000 + 0x40)
    steps = Steps(bench)
    await Timer(8 * PERIOD, unit="ps")
    start = steps.mark(ROOT)
    await bench.until_done(done + 1, "root increment changed")
    seen = set(steps.steps(ROOT, start))
    steps.stop()
    if seen != {2 << 32 | 0x80000040}:
        bench.error(f"root: timebase steps {[hex(s) for s in seen]} while answering, expected 0x280000040")
    await bench.csr_write(ROOT, R_TB_INCR_FRAC, 0x80000000)
    await bench.until_done(bench.done() + 3, "after the root's change")
    await bench.check_counters()
    bench.report(figure=False)
    bench.finish()


# EXCHANGES CUT SHORT

@cocotb.test()
async def link_reset_before_step(dut):
    """A link reset of the endpoint written between the response's last beat and its step, so
    that it lands 5, 24 and 43 cycles after the beat. The timebase either steps by the
    exact offset 44 cycles after the beat or adds its increment throughout, tb_locked falls,
    TSYNC_INCR keeps the increment in use, and the first request after the link reset is
    number 1."""
    bench = await setup(dut)
    watch = bench.watch
    model = watch.model
    await bench.bring_up()
    await bench.until_locked()
    pins = bench.pins[ENDPOINT]
    link_rst = getattr(dut.u_b, "link_rst", None)
    outcomes = []
    for wait in (1, 20, 39):
        # an exchange whose step makes no rate update
        while True:
            await wait_message(bench, ENDPOINT, codec.MT_TSYNC_REQ, 4 << bench.k)
            if model.open is not None and model.open.ticks not in (0, model.target):
                break
        exchange = model.open
        increment = model.increment
        watch.enabled = False
        record, _, t4 = await wait_message(bench, ROOT, codec.MT_TSYNC_RSP, 4 << bench.k, receive=True)
        number, t2, t3 = response_times(record)
        if number != exchange.number:
            bench.error(f"root: response {number} to request {exchange.number}")
        offset = sync_offset(exchange.t1, t2, t3, t4)

        # timebase from the response's last beat on; the write starts at the edge after cycle wait
        values = [t4]
        reset_at = None
        for cycle in range(1, STEP_WINDOW + 1):
            if cycle == wait:
                cocotb.start_soon(bench.csr_write(ENDPOINT, R_CTRL, CTRL_LINK_EN | CTRL_LINK_RESET))
            await RisingEdge(pins.clk)
            await ReadOnly()
            values.append(pins.tb())
            if reset_at is None and link_rst is not None and link_rst.value.is_resolvable and int(link_rst.value):
                reset_at = cycle
        bench.link.side_down(ENDPOINT)
        deltas = [(b - a) % TB_MOD for a, b in zip(values, values[1:])]
        stepped = [k + 1 for k, delta in enumerate(deltas) if delta != increment]
        applied = stepped == [STEP_LATENCY] and deltas[STEP_LATENCY - 1] == (increment + offset) % TB_MOD
        outcome = "applied" if applied else "dropped" if not stepped else "wrong"
        outcomes.append((wait, reset_at, outcome))
        if outcome == "wrong":
            bench.error(f"endpoint: link reset {reset_at} cycles after the response's last beat; the timebase "
                        f"changed its step at cycles {stepped[:4]}, expected only at {STEP_LATENCY} by "
                        f"{to_ns(offset):+.6f} ns, or never")
        if pins.locked() != 0:
            bench.error("endpoint: tb_locked still set after its link reset")
        kept = await increment_in_use(bench, ENDPOINT)
        if kept != increment:
            bench.error(f"endpoint: TSYNC_INCR {kept:#x} after the link reset, {increment:#x} before")

        # bring-up again, with the model restarted and the number back to 1
        watch.enabled = True
        watch.restart("link reset after a response")
        model.increment = kept
        await relock(bench, lock=wait != 39)
    bench.log.info(f"link reset after the response (write cycle, link reset cycle, exchange): {outcomes}")
    resets = await counter(bench, ENDPOINT, R_CNT_LINK_RESET)
    if resets != 3:
        bench.error(f"endpoint: CNT_LINK_RESET {resets} after three written link resets")
    bench.report(figure=False)
    bench.finish()


@cocotb.test()
async def link_reset_mid_turnaround(dut):
    """A link reset of the root just after a request has reached it, before its answer can
    leave, and one of the endpoint while the response is on the wire. The root sends no
    response after its link reset and its timebase adds its own increment throughout. The
    endpoint, in DOWN when the response arrives, drops it and adds its increment throughout.
    Both times tb_locked falls and the next request is number 1."""
    bench = await setup(dut)
    watch = bench.watch
    model = watch.model
    await bench.bring_up()
    await bench.until_locked()
    late = []

    def on_tx(record):
        if record.side == ROOT and carries(record, codec.MT_TSYNC_RSP) and reset_done[0] is not None \
                and record.time > reset_done[0]:
            late.append(record.time)
    reset_done = [None]
    bench.link.tx_listeners.append(on_tx)

    # root, holding the request
    await wait_message(bench, ENDPOINT, codec.MT_TSYNC_REQ, 4 << bench.k, receive=True)
    steps = Steps(bench)
    start = steps.mark(ROOT)
    await bench.csr_write(ROOT, R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET)
    reset_done[0] = now_ps()
    bench.link.side_down(ROOT)
    await Timer(4 * bench.delay * PERIOD, unit="ps")
    seen = set(steps.steps(ROOT, start))
    steps.stop()
    if seen != {INCREMENT}:
        bench.error(f"root: timebase steps {[hex(s) for s in seen]} across its link reset")
    if late:
        bench.error(f"root: TSYNC_RSP sent at {late[:2]} ps, after its link reset at {reset_done[0]} ps")
    # the endpoint learns of it from init flits once the root's LINK_HOLD has run out
    hold = bench.timers()[R_LINK_HOLD]
    if not await locked_falls(bench, hold + 4 * bench.delay + 400):
        bench.error("endpoint: tb_locked still set after the root's link reset reached it")
    await relock(bench)
    reset_done[0] = None

    # endpoint, with the response on the wire
    await wait_message(bench, ROOT, codec.MT_TSYNC_RSP, 4 << bench.k)
    increment = model.increment
    steps = Steps(bench)
    start = steps.mark(ENDPOINT)
    await bench.csr_write(ENDPOINT, R_CTRL, CTRL_LINK_EN | CTRL_LINK_RESET)
    bench.link.side_down(ENDPOINT)
    watch.restart("endpoint link reset with a response on the wire")
    await Timer((bench.delay + STEP_WINDOW + 16) * PERIOD, unit="ps")
    seen = set(steps.steps(ENDPOINT, start))
    steps.stop()
    if seen != {increment}:
        bench.error(f"endpoint: timebase steps {[hex(s) for s in seen]} after its link reset, the response "
                    f"on the wire must be dropped")
    if bench.pins[ENDPOINT].locked() != 0:
        bench.error("endpoint: tb_locked still set after its link reset")
    await relock(bench, lock=False)
    resets = {side: await counter(bench, side, R_CNT_LINK_RESET) for side in SIDES}
    if resets != {ROOT: 2, ENDPOINT: 2}:
        bench.error(f"CNT_LINK_RESET {resets}, expected two at each side")
    bench.report(figure=False)
    bench.finish()


async def relock(bench, lock=True):
    """Bring-up again; the model checks that the first request is number 1."""
    for side in SIDES:
        await bench.wait_active(side, 20 * bench.delay + 8000)
    if not lock:
        await bench.until_done(1, "first exchange")
        return
    await bench.until_done(4, "relock")
    await bench.until_locked()


@cocotb.test()
async def window_loss_positions(dut):
    """Exchanges lost at chosen points of the rate windows: the second exchange after the start,
    which closes the first start-up window, then in one full window its fourth and its last
    exchange, and at once the exchange after that, which would open the next window. The
    request is lost in the fourth and the response in the others, each by a corrupted flit.
    Every completed exchange must give the model's offset, increment and lock."""
    bench = await setup(dut)
    watch = bench.watch
    model = watch.model

    # (name, side whose flit is corrupted, model state at that flit)
    pending = [
        ("second after the start", ROOT, lambda: model.updates == 0 and model.window_open and model.open.ticks == 1),
        ("middle of a window", ENDPOINT, lambda: model.updates == 2 and model.window_open and model.open.ticks == 4),
        ("last of a window", ROOT, lambda: model.updates == 2 and model.window_open
         and model.open.ticks == model.target),
        ("opening the next", ROOT, lambda: model.updates == 2 and not model.window_open),
    ]
    hits = []

    def corrupt(record):
        if not pending or record.flit.replayed or model.open is None:
            return False
        name, side, chosen = pending[0]
        mtype = codec.MT_TSYNC_REQ if side == ENDPOINT else codec.MT_TSYNC_RSP
        if record.side != side or not carries(record, mtype) or not chosen():
            return False
        hits.append((name, model.open.number, model.open.ticks, model.updates, dict(model.counts)))
        pending.pop(0)
        return True
    bench.link.corrupt[ROOT] = corrupt
    bench.link.corrupt[ENDPOINT] = corrupt
    await bench.bring_up()
    for _ in range(48):
        if not pending:
            break
        await bench.until_done(bench.done() + 1, f"waiting for the point '{pending[0][0]}'")
    bench.link.corrupt[ROOT] = None
    bench.link.corrupt[ENDPOINT] = None
    if pending:
        bench.error(f"no exchange reached the point '{pending[0][0]}'")
    bench.log.info(f"exchanges lost (point, number, ticks, rate updates, counts before): {hits}")
    await bench.until_done(bench.done() + 10, "two windows after the losses")
    if model.counts["lost"] < len(hits):
        bench.error(f"model counts {model.counts['lost']} lost exchanges for {len(hits)} lost flits")
    await bench.until_locked()
    await expect_no_link_reset(bench)
    await bench.check_counters()
    bench.report()
    bench.finish()


# START

@cocotb.test()
async def first_request_at_start(dut):
    """A start is the first cycle with EN set, ROOT clear and the link ACTIVE, and the request
    is offered in it. On a quiet link it must lead the flit that starts 14 cycles after the
    grant, so its first beat follows the end of the register write by 14 cycles plus the
    write's own effect and at most one flit in the way. The start is made by setting EN and
    by clearing ROOT, twice each."""
    bench = await setup(dut)
    bench.compare.judging = False
    await bench.bring_up()
    await bench.until_done(2, "start-up")
    config = tsync_config(bench.k)
    delays = {"EN": [], "ROOT": []}
    for _ in range(2):
        for cause in ("EN", "ROOT"):
            if cause == "EN":
                await bench.csr_write(ENDPOINT, R_TSYNC_CFG, config & ~TSYNC_EN)
            else:
                await bench.csr_write(ENDPOINT, R_CTRL, CTRL_LINK_EN | CTRL_ROOT)
            bench.watch.restart(f"{cause} ended the exchanges", renumber=False)
            await Timer((1 << bench.k) * PERIOD, unit="ps")
            sent = []

            def on_tx(record):
                if record.side == ENDPOINT and not record.flit.replayed and carries(record, codec.MT_TSYNC_REQ):
                    sent.append(record.time)
            bench.link.tx_listeners.append(on_tx)
            if cause == "EN":
                await bench.csr_write(ENDPOINT, R_TSYNC_CFG, config)
            else:
                await bench.csr_write(ENDPOINT, R_CTRL, CTRL_LINK_EN)
            written = now_ps()
            await Timer(200 * PERIOD, unit="ps")
            bench.link.tx_listeners.remove(on_tx)
            if not sent:
                bench.error(f"endpoint: no TSYNC_REQ within 200 cycles of the start by {cause}")
                continue
            delays[cause].append((sent[0] - written) // PERIOD)
    bench.log.info(f"first request, cycles from the end of the register write to its first beat: {delays}")
    for cause, seen in delays.items():
        wrong = [delay for delay in seen if not FIRST_REQUEST[0] <= delay <= FIRST_REQUEST[1]]
        if wrong:
            bench.error(f"endpoint: first request {wrong} cycles after the write that started it by {cause}, "
                        f"expected {FIRST_REQUEST[0]} to {FIRST_REQUEST[1]}")
    bench.report(figure=False)
    bench.finish()


# TIME THROUGH APB

@cocotb.test()
async def tb_frac_read_across_step(dut):
    """TB_FRAC read at the endpoint in every few cycles across the step of exchanges. Each read
    and the TB_NS_* it latches equal the timebase on the pins in one cycle of the access, the
    step cycle included."""
    bench = await setup(dut)
    await bench.bring_up()
    await bench.until_done(3, "start-up")
    pins = bench.pins[ENDPOINT]
    history = {}
    cycle = [0]

    async def sample():
        while True:
            await RisingEdge(pins.clk)
            await ReadOnly()
            cycle[0] += 1
            history[cycle[0]] = pins.tb()
    task = cocotb.start_soon(sample())
    reads = 0
    misses = []
    for _ in range(3):
        record, _, _ = await wait_message(bench, ROOT, codec.MT_TSYNC_RSP, 4 << bench.k, receive=True)
        for _ in range(STEP_WINDOW // 4):
            begin = cycle[0]
            fraction = await bench.csr_read(ENDPOINT, 0x0B0)
            end = cycle[0]
            low = await bench.csr_read(ENDPOINT, 0x0B4)
            high = await bench.csr_read(ENDPOINT, 0x0B8)
            time = (high << 32 | low) << 32 | fraction
            reads += 1
            if not any(history.get(c) == time for c in range(begin, end + 1)):
                misses.append((to_ns(time), [to_ns(history.get(c, 0)) for c in range(begin, end + 1)]))
    task.cancel()
    bench.log.info(f"{reads} TB_FRAC reads across three steps, {len(misses)} with no matching cycle")
    for time, near in misses[:4]:
        bench.error(f"endpoint: TB_FRAC and TB_NS read {time:.6f} ns, the pins in the access showed {near}")
    await bench.check_counters()
    bench.report(figure=False)
    bench.finish()


# RATE WINDOW LENGTH

@cocotb.test()
async def rate_window_j_edges(dut):
    """J at its edges, 0 and 7, with 2^K just above the round trip. Every exchange must keep to
    the start-up and later intervals and give the model's offset and increment, through two
    start-up windows and one full window of 2^J ticks."""
    j = int(os.environ.get("GSL_J", "0"))
    bench = await setup(dut)
    watch = bench.watch
    watch.model = SyncModel(bench.k, j, INCREMENT)
    model = watch.model
    # Agreement is specified at K = 14 and J = 3 only. A rate over one short interval
    # overshoots by far when the stamps slip by a cycle.
    bench.compare.judging = False

    async def configure(side, tsync=True):
        if side == ROOT:
            await bench.csr_write(side, R_AGENT, AGENT[ROOT] | AGENT[ENDPOINT] << 16)
        for addr, value in bench.timers().items():
            await bench.csr_write(side, addr, value)
        if side == ENDPOINT:
            await bench.csr_write(side, R_TSYNC_CFG, tsync_config(bench.k, j))
        await bench.csr_write(side, R_CTRL, CTRL_LINK_EN | (CTRL_ROOT if side == ROOT else 0))
    bench.configure = configure
    await bench.bring_up()
    outcomes = []
    respond = model.response

    def response(*args, **kwargs):
        outcome = respond(*args, **kwargs)
        outcomes.append(outcome)
        return outcome
    model.response = response
    while model.updates < 2:
        await bench.until_done(bench.done() + 1, "start-up windows")

    # Stamps round to whole cycles, so at J = 0 most offsets are zero and the rate moves
    # only in the windows where the clocks slip by a cycle.
    moved = []
    for _ in range((1 << j) + 240):
        updates = [index for index, outcome in enumerate(outcomes) if outcome.rate_update]
        moved = [index for index in updates[2:] if outcomes[index].increment_after != outcomes[index].increment_before]
        if moved:
            break
        await next_exchange(bench, f"a window of 2^{j} ticks")
    second = updates[1]
    bench.log.info(f"J = {j}: rate updates at {[index - second for index in updates[1:9]]} exchanges after the "
                   f"second, the first that moves the increment at {[index - second for index in moved[:1]]}, "
                   f"increment {to_ns(model.increment):.9f} ns")
    if not moved:
        bench.error(f"J = {j}: no rate update moved the increment in {(1 << j) + 240} exchanges")
    status = await bench.csr_read(ENDPOINT, R_TSYNC_STATUS)
    if status >> 10 & 3 != 2:
        bench.error(f"endpoint: TSYNC_STATUS {status:#x}, expected two rate updates")
    await bench.until_locked()

    # a 128-cycle interval leaves just room for the counter reads between two exchanges
    await next_exchange(bench, "counter check")
    await bench.check_counters()
    bench.report()
    bench.finish()


# LOCK

async def next_exchange(bench, what):
    """Until the next exchange completes, watched closely so that no later one follows it."""
    done = bench.done()
    limit = 4 << (bench.k + 3)
    for _ in range(limit // 8):
        if bench.done() > done:
            return
        await Timer(8 * PERIOD, unit="ps")
    raise AssertionError(f"{what}: no exchange completed in {limit} cycles")


def response_with_offset(bench, record, wanted):
    """The root's flit with t2 rewritten so that the exchange gives exactly the wanted offset.
    With both clocks on one period and in phase, the last beat reaches the endpoint exactly
    the wire delay after it leaves, so t4 is known here."""
    model = bench.watch.model
    for message, header in record.tsync:
        if message["mtype"] != codec.MT_TSYNC_RSP or header is not record or model.open is None:
            continue
        first = message.first_unit
        if first + 3 >= codec.UNITS or message["index"] != model.open.number:
            return None
        # keep clear of a rate update, whose new increment the lock rule might use
        if model.window_open and model.open.ticks == model.target:
            return None
        t3 = message["payload"][1] << 32 | message["payload"][2] >> 32
        t4 = bench.pins[ENDPOINT].tb() + bench.delay * model.increment
        t2 = (2 * wanted + model.open.t1 + t4 - t3) % TB_MOD
        flit = record.flit
        units = list(flit.units)
        units[first + 1] = t2 >> 32 & codec.UNIT_MASK
        units[first + 3] = units[first + 3] & ~0xFFFFFFFF | t2 & 0xFFFFFFFF
        return codec.Flit(ftype=flit.ftype, seq=flit.seq, ack=flit.ack, nak=flit.nak, replayed=flit.replayed,
                          units=units, high=flit.high)
    return None


@cocotb.test()
async def lock_offset_edges(dut):
    """tb_locked counts only offsets strictly between minus and plus the increment. Responses
    are rewritten to give offsets of exactly the increment, one 2^-32 ns less, and the same
    negative. At the increment itself the lock falls and CNT_TSYNC_UNLOCK counts one, and one
    2^-32 ns inside it the lock holds."""
    bench = await setup(dut)
    watch = bench.watch
    model = watch.model
    bench.compare.judging = False
    await bench.bring_up()
    await bench.until_locked()
    results = []
    for sign in (1, -1):
        for inside in (1, 0):
            wanted = sign * (model.increment - inside)
            armed = [True]

            def rewrite(record, wanted=wanted, armed=armed):
                if not armed[0] or record.flit.replayed or not carries(record, codec.MT_TSYNC_RSP):
                    return None
                changed = response_with_offset(bench, record, wanted)
                if changed is not None:
                    armed[0] = False
                return changed
            bench.link.mutate[ROOT] = rewrite
            was_locked = model.locked
            unlocks = model.counts["unlock"]
            register_unlocks = await counter(bench, ENDPOINT, R_CNT_TSYNC["unlock"])
            # an exchange that ends a rate window is passed over
            for _ in range(4):
                await next_exchange(bench, f"offset {to_ns(wanted):+.9f} ns")
                if not armed[0]:
                    break
            bench.link.mutate[ROOT] = None
            await Timer((STEP_WINDOW + 8) * PERIOD, unit="ps")
            got = watch.offsets[-1] if watch.offsets else None
            locked = bench.pins[ENDPOINT].locked()
            counted = await counter(bench, ENDPOINT, R_CNT_TSYNC["unlock"]) - register_unlocks
            results.append((wanted, got, was_locked, locked, counted))
            if got != wanted:
                bench.error(f"rewritten response gave offset {got}, wanted {wanted} (2^-32 ns)")
            want_locked = int(was_locked and bool(inside))
            if locked != want_locked:
                bench.error(f"endpoint: tb_locked {locked} after an offset of {wanted} (2^-32 ns) with the "
                            f"increment {model.increment}, expected {want_locked}")
            if counted != model.counts["unlock"] - unlocks:
                bench.error(f"endpoint: CNT_TSYNC_UNLOCK rose by {counted}, model {model.counts['unlock'] - unlocks}")
            await bench.until_locked()
    bench.log.info(f"lock edges (wanted offset, applied, locked before, after, unlocks): {results}")
    await bench.check_counters()
    bench.report(figure=False)
    bench.finish()


@cocotb.test()
async def lock_run_across_loss(dut):
    """The run of three offsets inside the increment that sets tb_locked counts completed
    exchanges, so an exchange lost between two of them neither ends the run nor counts in it.
    The lock is first cleared by a response with t2 20 ns late, and the exchange after the first
    good one is lost by a corrupted response."""
    bench = await setup(dut)
    watch = bench.watch
    model = watch.model
    bench.compare.judging = False
    await bench.bring_up()
    await bench.until_locked()
    late = OneShot(codec.MT_TSYNC_RSP, lambda record: rewrite_response(record, t2_ns=20))
    late.armed = True
    bench.link.mutate[ROOT] = late
    while late.armed or model.locked or model.good_run != 1:
        await next_exchange(bench, "one good exchange after the late t2")
    bench.link.mutate[ROOT] = None
    lost = model.counts["lost"]
    loss = OneShot(codec.MT_TSYNC_RSP)
    loss.armed = True
    bench.link.corrupt[ROOT] = loss
    runs = []
    while model.counts["lost"] == lost or len(runs) < 3:
        await next_exchange(bench, "the run across the loss")
        runs.append((model.good_run, int(model.locked), model.counts["lost"] - lost))
    bench.link.corrupt[ROOT] = None
    await Timer((STEP_WINDOW + 8) * PERIOD, unit="ps")
    bench.log.info(f"after the first good exchange (run, locked, lost): {runs}")
    if not loss.hits:
        bench.error("no response was corrupted")
    await bench.until_locked()
    await bench.check_counters()
    bench.report(figure=False)
    bench.finish()


# ROOT ROLE

@cocotb.test()
async def root_role_both_or_neither(dut):
    """With TSYNC_CFG.EN set on both sides and neither side root, then both root, no time-sync
    message is sent, neither side locks and each timebase adds its own increment in every
    cycle."""
    bench = TimeBench(dut)
    await bench.start()
    own = {ROOT: 3 << 32 | 0x12345678, ENDPOINT: INCREMENT + 0x100}
    for side in SIDES:
        await set_increment(bench, side, own[side])
    sent = []

    def on_tx(record):
        if record.tsync:
            sent.append((record.side, record.time))
    bench.link.tx_listeners.append(on_tx)
    for label, ctrl in (("neither root", CTRL_LINK_EN), ("both root", CTRL_LINK_EN | CTRL_ROOT)):
        for side in SIDES:
            for addr, value in bench.timers().items():
                await bench.csr_write(side, addr, value)
            await bench.csr_write(side, R_TSYNC_CFG, tsync_config(bench.k))
            await bench.csr_write(side, R_CTRL, ctrl)
        steps = Steps(bench)
        marks = {side: steps.mark(side) for side in SIDES}
        await Timer(6 * (1 << bench.k) * PERIOD, unit="ps")
        for side in SIDES:
            seen = set(steps.steps(side, marks[side]))
            if seen != {own[side]}:
                bench.error(f"{side}, {label}: timebase steps {[hex(s) for s in seen]}, own {own[side]:#x}")
            if bench.pins[side].locked() != 0:
                bench.error(f"{side}, {label}: tb_locked set")
            status = await bench.csr_read(side, R_TSYNC_STATUS)
            locked = await bench.csr_read(side, R_STATUS) >> 14 & 1
            state = await bench.csr_read(side, R_STATUS) & 7
            bench.log.info(f"{side}, {label}: link state {state}, TSYNC_STATUS {status:#x}")
            if status >> 8 & 3 or locked:
                bench.error(f"{side}, {label}: TSYNC_STATUS {status:#x}, STATUS.TB_LOCKED {locked}")
        steps.stop()
        if sent:
            bench.error(f"{label}: time-sync messages sent {sent[:4]}")
        for side in SIDES:
            await bench.csr_write(side, R_CTRL, 0)
        await Timer(200 * PERIOD, unit="ps")
    bench.finish()


# BACK-TO-BACK TIME-SYNC MESSAGES

# A write from the sender every four cycles: a write's header shares a flit with the time-sync
# message, and its last data units leave room in the next flit.
WRITE_SPACING = 4
BACK_TO_BACK_HITS = 3
BACK_TO_BACK_EXCHANGES = 16


class CreditHider:
    """Keeps from the other side the MGT credits that the receiver frees for extra messages
    written into the wire, so that no credit unit returns more than was taken."""

    def __init__(self, bench, receiver):
        self.injected = 0
        self.seen = 0
        self.base = None
        self.shown = 0
        self.changed = 0
        bench.link.mutate[receiver] = self

    def __call__(self, record):
        flit = record.flit
        if flit.ftype == codec.FT_INIT:
            # counts start again from zero
            self.injected = self.seen = self.shown = 0
            self.base = None
            return None
        if not flit.cu:
            return None
        counts = codec.unpack_credit_unit(flit.units[0])
        if self.base is None:
            if not self.injected:
                self.seen = counts["mgt"]
                return None
            self.base = self.seen
        freed = (counts["mgt"] - self.base) % codec.SEQ_MOD
        self.shown = max(self.shown, freed - self.injected)
        shown = (self.base + self.shown) % codec.SEQ_MOD
        if shown == counts["mgt"]:
            return None
        counts["mgt"] = shown
        units = list(flit.units)
        units[0] = codec.pack_credit_unit(counts)
        self.changed += 1
        return codec.Flit(ftype=flit.ftype, seq=flit.seq, ack=flit.ack, nak=flit.nak, replayed=flit.replayed,
                          units=units, high=flit.high)


class FollowUp:
    """Once armed, writes an extra time-sync message into the sender's protocol flit that follows,
    back to back, a flit carrying the sender's own message of type first. The extra message goes
    after the last message ending in that flit, and its number is the first one's plus step."""

    def __init__(self, bench, sender, first, extra, step, hider):
        self.bench = bench
        self.sender = sender
        self.first = first
        self.extra = extra
        self.step = step
        self.hider = hider
        self.period = bench.periods[sender]
        self.armed = False
        self.previous = None
        self.hits = []                      # (flit with the first message, its number, flit with the extra)
        self.misses = 0
        bench.link.mutate[sender] = self

    def __call__(self, record):
        flit = record.flit
        previous, self.previous = self.previous, None
        if flit.ftype != codec.FT_PROT or flit.replayed:
            return None
        if self.armed:
            for message, header in record.tsync:
                if message["mtype"] == self.first and header is record:
                    self.previous = (record, message["index"])
        if previous is None:
            return None
        before, number = previous
        parser = self.bench.link.parser[self.sender]
        follows = flit.seq == (before.flit.seq + 1) % codec.SEQ_MOD and record.time - before.time == 2 * self.period
        free = None if parser.open or parser.last_end is None else parser.last_end + 1
        taken = any(op in (codec.OP_MGT, codec.OP_GRANT) for _, op, _ in parser.started)
        if not follows or free is None or free >= codec.UNITS or taken:
            self.misses += 1
            return None
        units = list(flit.units)
        units[free] = codec.encode_mgt(self.extra, index=(number + self.step) % 256)[0]
        self.hits.append((before, number, record))
        self.hider.injected += 1
        self.armed = len(self.hits) < BACK_TO_BACK_HITS
        return codec.Flit(ftype=flit.ftype, seq=flit.seq, ack=flit.ack, nak=flit.nak, replayed=flit.replayed,
                          units=units, high=flit.high)


async def spaced_writes(bench, traffic, stop):
    period = bench.periods[traffic.side]
    peer = AGENT[PEER[traffic.side]]
    operations = []
    while not stop["done"]:
        address = peer << 54 | traffic.rng.randrange(0x1000) << 8
        operations.append(traffic.master.init_write(address, traffic.rng.randbytes(256)))
        traffic.sent += 1
        await Timer(WRITE_SPACING * period, unit="ps")
    for operation in operations:
        await operation.wait()
        traffic._check(operation)


async def back_to_back(dut, sender, first, extra, step, listeners=()):
    """Runs exchanges with writes from the sender until the extra message has followed its own
    message of type first in the next flit BACK_TO_BACK_HITS times. listeners are pairs of an rx
    and a tx listener of the link."""
    bench = await setup(dut)
    # the agreement figure is specified over longer wires than this one
    bench.compare.judging = False
    for on_rx, on_tx in listeners:
        bench.link.rx_listeners.append(on_rx)
        bench.link.tx_listeners.append(on_tx)
    for side in SIDES:
        await open_window(bench, side)
    traffic = {side: WriteTraffic(bench, side) for side in SIDES}
    bench.watch.slack = TRAFFIC_SLACK
    await bench.bring_up()
    hider = CreditHider(bench, PEER[sender])
    follow = FollowUp(bench, sender, first, extra, step, hider)
    stale = {side: await bench.csr_read(side, R_CNT_TSYNC["stale"]) for side in SIDES}
    stop = {"done": False}
    task = cocotb.start_soon(spaced_writes(bench, traffic[sender], stop))
    follow.armed = True
    start = bench.done()
    while len(follow.hits) < BACK_TO_BACK_HITS and bench.done() - start < BACK_TO_BACK_EXCHANGES:
        await bench.until_done(bench.done() + 1, "back-to-back time-sync messages")
    follow.armed = False
    await bench.until_done(bench.done() + 1, "the exchange after the last extra message")
    stop["done"] = True
    await task
    await Timer((STEP_WINDOW + 8) * PERIOD, unit="ps")
    flow = traffic[sender]
    bench.log.info(f"{sender}: {flow.sent} writes, {flow.okay} OKAY; extra messages after {len(follow.hits)} of "
                   f"{bench.done() - start} exchanges, {follow.misses} misses, {hider.changed} credit units "
                   f"rewritten")
    if flow.bad or flow.okay != flow.sent:
        bench.error(f"{sender}: {flow.sent} writes, {flow.okay} OKAY, other responses {flow.bad}")
    if len(follow.hits) < BACK_TO_BACK_HITS:
        bench.error(f"{sender}: the extra message followed in the next flit only {len(follow.hits)} times in "
                    f"{BACK_TO_BACK_EXCHANGES} exchanges")
    return bench, follow, stale


@cocotb.test()
async def tsync_requests_back_to_back(dut):
    """Writes from the endpoint every four cycles, and a second TSYNC_REQ, numbered one more,
    written into the endpoint's flit that follows a flit with its own TSYNC_REQ back to back.
    The root drops the second request and counts it in CNT_TSYNC_STALE, and the response to
    the first carries t2 = the root's time at the last beat of the first request's flit."""
    arrivals = {}
    responses = []
    requests = []

    def on_rx(side, record, accepted, time, tb):
        if side == ROOT and tb is not None and carries(record, codec.MT_TSYNC_REQ):
            arrivals[id(record)] = (time, tb)

    def on_tx(record):
        if record.side == ROOT and carries(record, codec.MT_TSYNC_RSP):
            number, t2, _ = response_times(record)
            responses.append((record.time, number, t2))
        elif record.side == ENDPOINT and not record.flit.replayed:
            for message, header in record.tsync:
                if message["mtype"] == codec.MT_TSYNC_REQ and header is record:
                    requests.append((record.time, message["index"]))

    bench, follow, stale = await back_to_back(dut, ENDPOINT, codec.MT_TSYNC_REQ, codec.MT_TSYNC_REQ, 1,
                                              listeners=[(on_rx, on_tx)])
    for before, number, after in follow.hits:
        second = (number + 1) % 256
        time, tb = arrivals.get(id(before), (None, None))
        answers = [t2 for t, n, t2 in responses if n == number and t > before.time]
        own = min([t for t, n in requests if n == second and t > before.time], default=float("inf"))
        dropped = [t for t, n, _ in responses if n == second and before.time < t < own]
        if tb is None or not answers:
            bench.error(f"root: request {number} (flit {before.flit.seq}) not seen arriving or not answered")
            continue
        late = (answers[0] - tb) / INCREMENT
        bench.log.info(f"root: request {number} in flit {before.flit.seq} ended on pcs_rx at {time / 1e3:.0f} ns, "
                       f"request {second} in flit {after.flit.seq} right after it; the response carries t2 "
                       f"{to_ns(answers[0]):.4f} ns, {late:+.1f} cycles from the root's time at the first flit's "
                       f"last beat")
        if answers[0] != tb:
            bench.error(f"root: TSYNC_RSP {number} carries t2 {to_ns(answers[0]):.4f} ns, the root's time at the "
                        f"last beat of its request's flit was {to_ns(tb):.4f} ns ({late:+.1f} cycles)")
        if len(answers) > 1 or dropped:
            bench.error(f"root: request {number} answered {len(answers)} times, and request {second} from the "
                        f"next flit {len(dropped)} times before the endpoint sent its own")
    count = await bench.csr_read(ROOT, R_CNT_TSYNC["stale"])
    if count - stale[ROOT] != len(follow.hits):
        bench.error(f"root: CNT_TSYNC_STALE rose by {count - stale[ROOT]} for {len(follow.hits)} requests that "
                    f"came while it was answering")
    await bench.check_counters()
    bench.report(figure=False)
    bench.finish()


@cocotb.test()
async def tsync_message_after_response(dut):
    """Writes from the root every four cycles, and a TSYNC_REQ written into the root's flit that
    follows a flit with its TSYNC_RSP back to back. The endpoint ignores the request and counts
    it in CNT_TSYNC_STALE, and the exchange uses t4 = the endpoint's time at the last beat of the
    response's flit: the sync model, fed that t4, predicts the step exactly."""
    bench, follow, stale = await back_to_back(dut, ROOT, codec.MT_TSYNC_RSP, codec.MT_TSYNC_REQ, 0)
    watch = bench.watch
    for before, number, after in follow.hits:
        applied = number in watch.completed
        bench.log.info(f"root: response {number} in flit {before.flit.seq}, a request in flit {after.flit.seq} "
                       f"right after it; exchange {'applied' if applied else 'not applied'} at the endpoint")
        if not applied:
            bench.error(f"endpoint: exchange {number}, answered in flit {before.flit.seq}, was not applied")
    # a TSYNC_REQ at the endpoint is ignored and counted as stale, which the sync model does not see
    watch.model.counts["stale"] += len(follow.hits)
    count = await bench.csr_read(ENDPOINT, R_CNT_TSYNC["stale"])
    if count - stale[ENDPOINT] != len(follow.hits):
        bench.error(f"endpoint: CNT_TSYNC_STALE rose by {count - stale[ENDPOINT]} for {len(follow.hits)} "
                    f"requests received")
    await bench.check_counters()
    bench.report(figure=False)
    bench.finish()
