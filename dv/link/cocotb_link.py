"""Link-layer tests: two gsl_link_tx and gsl_link_rx pairs joined by a Python channel."""

import cocotb

from gsl_tb import CycleWatchdog, reset, start_clock
from link_env import (
    CU_CADENCE,
    LAT_CAL,
    LAT_LRX,
    S_STOP,
    START_LEAD,
    FT_IDLE,
    FT_INIT,
    FT_PROT,
    LS_ACTIVE,
    LS_INIT,
    SEQ_MOD,
    T_REPLAY,
    Failure,
    Flit,
    LinkEnv,
    bit,
    random_faults,
)


async def start(dut, cycles, **options):
    start_clock(dut.clk)
    watchdog = CycleWatchdog(dut.clk, cycles)
    for name in ("a", "b"):
        getattr(dut, f"{name}_drive").value = 0
        getattr(dut, f"{name}_cr_cu").value = 0
    await reset(dut.clk, dut.rst)
    return LinkEnv(dut, **options), watchdog


def finish(env, watchdog):
    for side in env.sides():
        stats = dict(side.stats)
        stats["t_replay"] = sorted(set(stats["t_replay"]))
        env.dut._log.info(f"{side.name}: {stats} faults {side.tx_channel.counts}")
        if any(value != T_REPLAY for value in side.stats["t_replay"]):
            raise Failure(f"{side.name}: replay latencies {stats['t_replay']}")
        if any(pulse < env.cycle - 10 for pulse in side.replay_pulses):
            raise Failure(f"{side.name}: lt_replay_start without a replay {sorted(side.replay_pulses)}")
    watchdog.stop()


def expect(condition, text):
    if not condition:
        raise Failure(text)


def first_sends(select):
    """Fault plan that corrupts the first transmission of the flits `select` picks."""

    def fault(flit, cycle):
        return "flip0" if flit.type == FT_PROT and not flit.replayed and select(flit, cycle) else "ok"

    return fault


@cocotb.test()
async def test_throughput(dut):
    """Back-to-back flits both ways: no bubble except the PCS gap, credit units in time."""
    env, watchdog = await start(dut, 20000, seed=1, delay=4)
    for side in env.sides():
        side.load = 1.0
        side.free_rate = 0.3
    env.measure_from = 200
    # The PCS gap falls due 7,165 cycles after the last hole, so one gap shows at
    # about cycle 7,200 and the run ends soon after it.
    await env.run(7600)
    for side in env.sides():
        runs = side.idle_runs
        env.dut._log.info(f"{side.name}: idle runs after warm-up {runs}")
        expect(len(runs) >= 1, "no gap left for the PCS under full load")
        expect(all(2 <= length <= 4 for _, length in runs), f"{side.name}: bubble in the flit stream {runs}")
        expect(len(runs) <= 2, f"{side.name}: too many gaps {runs}")
        expect(side.stats["max_credit_wait"] <= 32, "credit return")
    await env.drain()
    finish(env, watchdog)


@cocotb.test()
async def test_random_errors(dut):
    """Corrupted, failed and lost beats both ways: exactly-once delivery, T_REPLAY for every NAK."""
    env, watchdog = await start(dut, 60000, seed=2, delay=9, replay_timer=500, nak_timer=300)
    for side in env.sides():
        side.load = 0.9
        side.free_rate = 0.3
        side.tx_channel.fault = random_faults(side.rng, 0.01)
    env.ba.stall = 0.05
    await env.run(12000)
    for side in env.sides():
        side.tx_channel.fault = None
    await env.drain()
    for side in env.sides():
        expect(side.stats["replay_starts"] >= 20, f"{side.name}: too few replays")
    finish(env, watchdog)


@cocotb.test()
async def test_seq_wrap_replay(dut):
    """A replay across the wrap of the sequence number, and a gap left inside a replay."""
    env, watchdog = await start(dut, 30000, seed=3, delay=12)
    a = env.a
    a.load = 1.0
    a.free_rate = 1.0  # idle flits fill every free slot, so only the gap logic leaves one
    env.b.load = 0.3
    env.b.free_rate = 0.2
    replayed = set()
    timed = []

    def fault(flit, cycle):
        if flit.type == FT_PROT and flit.replayed:
            replayed.add(flit.seq)
        if flit.type != FT_PROT or flit.replayed:
            return "ok"
        # The gap falls due 7,165 cycles after the last hole, and the replay
        # of a flit corrupted here runs from 60 to about 110 cycles later.
        if not timed and cycle >= a.last_hole + 7093 and a.next_msg < 4000:
            timed.append(cycle)
            return "flip1"
        if a.next_msg > 4000 and flit.seq == SEQ_MOD - 2:
            return "flip0"
        return "ok"

    env.ab.fault = fault
    await env.run(12000, until=lambda e: e.b.delivered_msg >= SEQ_MOD + 100)
    expect(SEQ_MOD - 1 in replayed and 0 in replayed, f"no replay across the wrap {sorted(replayed)[:8]}")
    expect(a.stats["replay_gaps"] >= 1, "no gap inside a replay")
    # a replay of six flits or more is followed by the next new flit without a bubble
    long_replays = [step for step, length in a.after_replay if length >= 6]
    expect(long_replays and all(step == 2 for step in long_replays), f"bubble after a replay {a.after_replay}")
    await env.drain()
    finish(env, watchdog)


def replay_gap_bound(length):
    """Cycles from the last replayed flit to the next new flit, first beat to first beat."""
    # lt_stop holds the packer until START_LEAD + 1 cycles after the NAK, and a
    # grant reaches pcs_tx LAT_CAL cycles later.
    latest_new = START_LEAD + 1 + LAT_CAL
    last_replayed = T_REPLAY - LAT_LRX + 2 * (length - 1)
    return max(2, latest_new - last_replayed)


@cocotb.test()
async def test_short_replay_gap(dut):
    """Replays of one to eight flits with new flits waiting: the gap stays within its bound."""
    env, watchdog = await start(dut, 40000, seed=11, delay=4)
    a = env.a
    a.load = 1.0
    env.b.load = 0.2
    env.b.free_rate = 0.2
    armed = []

    def fault(flit, cycle):
        if armed and flit.type == FT_PROT and not flit.replayed:
            armed.clear()
            return "flip0"
        return "ok"

    env.ab.fault = fault
    for _ in range(2):
        for extra in range(8):
            # Everything acknowledged, then 1 + extra flits with the first
            # corrupted, and the packer waits for lt_stop to offer more.
            a.budget = a.stats["granted"]
            await env.run(300)
            a.budget = a.stats["granted"] + 1 + extra
            armed.append(True)
            stopped = await env.run(400, until=lambda e: bit(e.a.status, S_STOP))
            expect(stopped, "no NAK for the corrupted flit")
            a.budget = None
            await env.run(200)
    env.ab.fault = None
    await env.drain()
    env.dut._log.info(f"a: (gap, replay length) {sorted(set(a.after_replay))}")
    lengths = {length for _, length in a.after_replay}
    expect(set(range(1, 9)) <= lengths, f"replay lengths {sorted(lengths)}")
    for gap, length in a.after_replay:
        expect(gap <= replay_gap_bound(length), f"gap of {gap} cycles after a replay of {length}")
    finish(env, watchdog)


@cocotb.test()
async def test_nak_during_replay(dut):
    """A NAK during a replay, and two NAKs closer than T_REPLAY."""
    env, watchdog = await start(dut, 20000, seed=4, delay=6)
    a = env.a
    a.load = 1.0
    a.budget = 300
    env.b.load = 0.5
    hits = []

    def fault(flit, cycle):
        # first transmission of 100, then its third replayed flit
        if flit.type == FT_PROT and flit.seq == 100 and not flit.replayed and not hits:
            hits.append(cycle)
            return "flip0"
        if flit.type == FT_PROT and flit.seq == 102 and flit.replayed and len(hits) == 1:
            hits.append(cycle)
            return "flip1"
        return "ok"

    env.ab.fault = fault
    await env.run(1500)
    await env.drain()
    expect(len(hits) == 2 and a.stats["replay_starts"] >= 2, "second NAK did not meet a replay")

    # A corrupted idle flit and the protocol flit after it give two NAKs a few cycles apart.
    a.budget = None
    a.load = 0.4
    a.free_rate = 0.5
    close = []

    def close_fault(flit, cycle):
        # bad idle flit, a good protocol flit that ends the discard, then a bad one
        if env.cycle < 2500 or len(close) == 3:
            return "ok"
        if not close and flit.type == FT_IDLE:
            close.append(cycle)
            return "err1"
        if len(close) == 1 and flit.type == FT_PROT and not flit.replayed:
            close.append(cycle)
            return "ok"
        if len(close) == 2:
            close.append(cycle)
            return "err0"
        return "ok"

    env.ab.fault = close_fault
    await env.run(1500)
    env.ab.fault = None
    await env.drain()
    triggers = sorted(a.trigger_log)
    spacing = [later - earlier for earlier, later in zip(triggers, triggers[1:])]
    expect(any(step < T_REPLAY - 3 for step in spacing), f"no NAKs closer than the replay start {triggers}")
    finish(env, watchdog)


@cocotb.test()
async def test_lost_ack(dut):
    """Every ack lost: the replay timer resends, the receiver drops duplicates and acks again."""
    env, watchdog = await start(dut, 10000, seed=5, delay=6, replay_timer=300)
    env.exact_timer = True
    env.a.load = 1.0
    env.a.budget = 20
    env.ba.fault = lambda flit, cycle: "drop" if cycle < 250 else "ok"
    await env.run(200)
    await env.drain()
    await env.run(100)
    expect(env.a.stats["timer_replays"] == 1, "replay timer did not resend exactly once")
    expect(env.b.stats["dup"] == 20, f"{env.b.stats['dup']} duplicates, expected 20")
    finish(env, watchdog)


@cocotb.test()
async def test_lost_nak(dut):
    """A lost NAK: the replay timer starts the replay T_REPLAY - 3 cycles after it expires."""
    env, watchdog = await start(dut, 10000, seed=6, delay=6, replay_timer=300, nak_timer=4000)
    env.exact_timer = True
    env.a.load = 1.0
    env.a.budget = 20
    env.ab.fault = first_sends(lambda flit, cycle: flit.seq == 5)
    env.ba.fault = lambda flit, cycle: "drop" if flit.nak else "ok"
    await env.run(100)
    await env.drain()
    expect(env.b.stats["naks_sent"] == 1, "the NAK was not sent once")
    expect(env.a.stats["timer_replays"] == 1, "replay timer did not fire")
    finish(env, watchdog)


@cocotb.test()
async def test_retry_limit(dut):
    """Replays without progress reach the retry limit, then a link reset and fresh traffic."""
    env, watchdog = await start(dut, 20000, seed=7, delay=6, replay_timer=200, retry_limit=2)
    a = env.a
    a.load = 1.0
    a.budget = 10
    env.ab.fault = lambda flit, cycle: "drop" if flit.type == FT_PROT and flit.seq >= 4 else "ok"
    await env.run(3000, until=lambda e: e.a.stats["retry_limit"])
    expect(a.stats["retry_limit"], "retry limit not reached")
    await env.run(5)
    expect(a.stats["timer_replays"] == 3, f"{a.stats['timer_replays']} replays before the limit, expected 3")
    env.ab.fault = None

    # gsl_mgmt takes a link reset, runs the init handshake, then traffic starts from sequence 0
    await env.run(5)
    env.link_reset(env.cycle)
    await env.run(120)
    for side in env.sides():
        expect(side.init_seen and side.stats["init"] > 0, "init flits not exchanged")
        side.set_state(LS_ACTIVE, env.cycle + 3)
        side.budget = side.stats["granted"] + 30
        side.load = 1.0
        side.free_rate = 0.2
    await env.run(200)
    await env.drain()
    expect(env.b.delivered_msg == 29 and env.a.delivered_msg == 29, "traffic after the link reset")
    finish(env, watchdog)


@cocotb.test()
async def test_credit_unit_crc(dut):
    """CRC errors on flits that carry credit units: the cumulative counts still arrive."""
    env, watchdog = await start(dut, 20000, seed=8, delay=6)
    for side in env.sides():
        side.load = 0.6
        side.free_rate = 0.4

    def fault(flit, cycle):
        carries = flit.type == FT_IDLE or (flit.type == FT_PROT and flit.seq % CU_CADENCE == 0)
        return env.ab.rng.choice(("flip0", "flip1")) if carries and env.ab.rng.random() < 0.2 else "ok"

    env.ab.fault = fault
    await env.run(3000)
    env.ab.fault = None
    for side in env.sides():
        side.free_rate = 0.0
    await env.drain()
    await env.run(100)
    expect(env.ab.counts.get("flip0", 0) + env.ab.counts.get("flip1", 0) > 20, "too few credit units hit")
    expect(env.b.cu_received == env.a.cu_now, "credit counts differ after the errors")
    finish(env, watchdog)


@cocotb.test()
async def test_full_window(dut):
    """A loop longer than the replay buffer: the window stops the packer, a full window is replayed."""
    env, watchdog = await start(dut, 20000, seed=9, delay=40)
    for side in env.sides():
        side.load = 1.0
        side.free_rate = 0.3
    env.ab.fault = first_sends(lambda flit, cycle: cycle > 1500 and not env.ab.counts.get("flip0"))
    await env.run(3000)
    env.ab.fault = None
    await env.drain()
    expect(env.a.stats["max_replay"] == env.depth, f"longest replay {env.a.stats['max_replay']} flits")
    expect(env.a.stats["granted"] < 3000 // 2 * 0.9, "the window did not limit the packer")
    finish(env, watchdog)


@cocotb.test()
async def test_init(dut):
    """Init flits back to back in INIT, then idle and protocol flits from ACTIVE on."""
    env, watchdog = await start(dut, 10000, seed=10, delay=6)
    for side in env.sides():
        side.states = [(-1, LS_INIT)]
    env.measure_from = 20
    await env.run(200)
    for side in env.sides():
        expect(side.init_seen and side.stats["init"] >= 90, f"{side.name}: init flits")
        expect(not side.idle_runs, f"{side.name}: init flits not back to back {side.idle_runs}")
        side.set_state(LS_ACTIVE, env.cycle + 3)
        side.load = 0.5
        side.free_rate = 0.2
    await env.run(1000)
    await env.drain()
    finish(env, watchdog)


@cocotb.test()
async def test_nak_before_first_beat(dut):
    """A NAK checked before a launched flit's first beat is ignored, one checked in that cycle replays it."""
    env, watchdog = await start(dut, 20000, seed=12, delay=12)
    a, b = env.a, env.b
    a.load = 1.0
    a.budget = 9
    await env.run(100)
    await env.drain()

    for lead in (1, 2, 3, 0):
        # A corrupted idle flit from A gets a NAK carrying the ack of A's
        # newest flit. A's next two flits are granted so that the first one's
        # first beat is on pcs_tx `lead` cycles after the NAK is checked.
        plan = {"replayed": []}

        def to_b(flit, cycle):
            if flit.type == FT_IDLE and "bad" not in plan:
                plan["bad"] = cycle
                return "flip0"
            if flit.type == FT_PROT and flit.replayed:
                plan["replayed"].append(flit.seq)
            elif flit.type == FT_PROT and "first" not in plan:
                plan["first"] = cycle
            return "ok"

        def to_a(flit, cycle):
            if flit.nak and "bad" in plan and "check" not in plan:
                plan["check"] = cycle + 1 + env.ba.delay + LAT_LRX
                plan["grant"] = plan["check"] + lead - LAT_CAL
            return "ok"

        env.ab.fault, env.ba.fault = to_b, to_a
        replays, dups = a.stats["replay_starts"], b.stats["dup"]
        found = await env.run(600, until=lambda e: "check" in plan)
        expect(found and env.cycle <= plan["grant"], "no NAK for the corrupted idle flit in time")
        while env.cycle < plan["grant"]:
            await env.run(1)
        a.budget = a.stats["granted"] + 2
        await env.run(200)
        env.ab.fault = env.ba.fault = None
        await env.drain()

        expect(plan["check"] in a.nak_log, f"lead {lead}: the NAK was not checked at {plan['check']}")
        expect(plan.get("first") == plan["check"] + lead, f"lead {lead}: first beat at {plan.get('first')}")
        if lead == 0:
            expect(len(plan["replayed"]) == 2, f"lead 0: replayed {plan['replayed']}, expected both flits")
            expect(a.stats["replay_starts"] == replays + 1, "lead 0: one replay expected")
            expect(b.stats["dup"] == dups + 2, "lead 0: two duplicates expected")
        else:
            expect(not plan["replayed"], f"lead {lead}: replayed {plan['replayed']} for an ignored NAK")
            expect(a.stats["replay_starts"] == replays, f"lead {lead}: replay counted")
            expect(b.stats["dup"] == dups, f"lead {lead}: the peer received a flit twice")
    finish(env, watchdog)


@cocotb.test()
async def test_link_reset_half_flit(dut):
    """A link reset between the two beats of a flit on pcs_rx: the first beat leaves with the old link."""
    env, watchdog = await start(dut, 10000, seed=13, delay=6)
    a, b = env.a, env.b
    for side in env.sides():
        side.load = 0.5
        side.free_rate = 0.2
    await env.run(300)
    b.load = 0.0
    b.free_rate = 0.0
    await env.run(100)

    # beat 1 of A's next new flit is lost, and the link reset comes in the
    # cycle after beat 0 reaches B
    cut = []

    def fault(flit, cycle):
        if not cut and flit.type == FT_PROT and not flit.replayed:
            cut.append(cycle)
            return "drop1"
        return "ok"

    def beat0_at_b(e):
        return bool(cut) and e.cycle > cut[0] + e.ab.delay

    env.ab.fault = fault
    expect(await env.run(200, until=beat0_at_b), "no flit to cut")
    expect(b.rx_pending is not None, "B holds no first beat at the link reset")
    env.ab.fault = None
    env.link_reset(env.cycle)
    bad_at_reset = b.stats["bad"]

    # INIT both ways, then traffic from sequence 0
    await env.run(120)
    for side in env.sides():
        expect(side.init_seen and side.stats["init"] > 0, "init flits not exchanged")
        side.set_state(LS_ACTIVE, env.cycle + 3)
        side.budget = side.stats["granted"] + 30
        side.load = 0.5
    await env.run(200)
    await env.drain()
    expect(b.stats["bad"] == bad_at_reset, f"{b.stats['bad'] - bad_at_reset} bad flits after the link reset")
    expect(b.delivered_msg == 29 and a.delivered_msg == 29, "traffic after the link reset")
    finish(env, watchdog)


@cocotb.test()
async def test_link_reset_first_beat(dut):
    """A first beat on pcs_rx in the cycle of a link reset begins a flit of the new link."""
    env, watchdog = await start(dut, 10000, seed=14, delay=6)
    a, b = env.a, env.b
    for side in env.sides():
        side.load = 0.5
        side.free_rate = 0.2
    await env.run(300)
    for side in env.sides():
        side.load = 0.0
        side.free_rate = 0.0
    await env.run(100)

    # A is reset first and sends init flits. B's link reset comes in the
    # cycle the first beat of one of them reaches B, and B takes that flit.
    env.link_reset(env.cycle, sides=(a,))

    def init_beat0_next(e):
        queue = e.ab.queue
        return bool(queue) and queue[0][0] == e.cycle and queue[0][2] and Flit(queue[0][1]).type == FT_INIT

    expect(await env.run(100, until=init_beat0_next), "no init flit from A")
    env.link_reset(env.cycle, sides=(b,))
    bad_at_reset = b.stats["bad"]
    await env.run(LAT_LRX + 2)
    expect(b.init_seen, "the init flit begun in the cycle of the link reset was not taken")

    # INIT both ways, then traffic from sequence 0
    await env.run(120)
    for side in env.sides():
        expect(side.init_seen and side.stats["init"] > 0, "init flits not exchanged")
        side.set_state(LS_ACTIVE, env.cycle + 3)
        side.budget = side.stats["granted"] + 30
        side.load = 0.5
    await env.run(200)
    await env.drain()
    expect(b.stats["bad"] == bad_at_reset, f"{b.stats['bad'] - bad_at_reset} bad flits after the link reset")
    expect(b.delivered_msg == 29 and a.delivered_msg == 29, "traffic after the link reset")
    finish(env, watchdog)
