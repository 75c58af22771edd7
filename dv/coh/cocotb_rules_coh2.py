import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import gsl_codec as codec
from cocotb_coh import INGRESS, LINK_HOLD_SHORT, check_registers, row_line, setup, starve_rsp, wait_for
from gsl_cohagent import R_COH_CNT, R_COH_REFUSE_ADDR, R_COH_REFUSE_LOG, R_COH_SNP_CREDIT, R_COH_STATUS
from gsl_cohagent import SNP_INGRESS, SNP_POOL, TRACKER
from gsl_cohmodel import GslCohModelOwnReset
from gsl_env import AGENT, CTRL_LINK_EN, CTRL_LINK_RESET, CTRL_ROOT, MAP, R_CNT, R_CTRL, Env
from gsl_linkmodel import PEER
from gsl_model import LINK_ACTIVE, LINK_DOWN, ST_OKAY, ST_SLVERR, Window
from gsl_traffic import Traffic

REQUEST_OPS = (codec.OP_RD_S, codec.OP_WR_S, codec.OP_RD_L, codec.OP_WR_L, codec.OP_ATOM)

LAT_GO = 17
LAT_SNP = 18
LAT_RX = 10
STAGE = 2                               # output stage of every coh_*_rx channel
SRSP_QUEUE = 2


class Lines:
    """Fresh line addresses, one row apart, so that no two cases meet by accident."""

    def __init__(self, base):
        self.next = base

    def __call__(self):
        line = row_line(self.next)
        self.next += 0x100
        return line


def entry_of(env, side, channel, message):
    for entry in reversed(env.coh.accepted[side]):
        if entry.channel == channel and entry.txn == message["txn"]:
            return entry
    return None


def track_deliveries(env):
    """Delivery cycles per side and channel, and one-shot releases of a held channel."""
    env.rx_cycles = {side: {c: [] for c in ("go", "snp", "srsp")} for side in ("a", "b")}
    env.one_shot = {side: {c: False for c in ("go", "snp", "srsp")} for side in ("a", "b")}
    for side in ("a", "b"):
        for channel in ("go", "snp", "srsp"):
            def handler(cycle, agent, txn, ctype, line, entry, side=side, channel=channel):
                env.rx_cycles[side][channel].append(cycle)
                if env.one_shot[side][channel]:
                    env.one_shot[side][channel] = False
                    env.agent[side].hold[channel] = True
            env.agent[side].handlers[channel].append(handler)


async def take_one(env, side, channel, limit=400):
    """Let the held channel take exactly one message."""
    count = len(env.rx_cycles[side][channel])
    env.one_shot[side][channel] = True
    env.agent[side].hold[channel] = False
    for _ in range(limit):
        await env.cycles(1, side)
        if len(env.rx_cycles[side][channel]) > count:
            return True
    env.one_shot[side][channel] = False
    env.agent[side].hold[channel] = True
    env.error(f"{side}: held coh_{channel}_rx did not deliver when released for one message")
    return False


async def offer(env, side, channel, line=0, gap=40, limit=300):
    """Offer one message on an otherwise quiet port and wait until it is taken."""
    agent = env.agent[side]
    count = len(agent.accepts[channel])
    message = agent.send(channel, line)
    for _ in range(limit):
        await env.cycles(1, side)
        if len(agent.accepts[channel]) > count:
            await env.cycles(gap, side)
            return entry_of(env, side, channel, message)
    return None


def send_latency(entry):
    return None if entry is None or entry.packed is None else entry.packed - entry.cycle


def expect_latency(env, entries, want, what):
    bad = [(e.channel, e.txn, send_latency(e)) for e in entries if send_latency(e) != want]
    if bad:
        env.error(f"{what}: {len(bad)} of {len(entries)} left at other than {want} cycles, first {bad[:4]}")


def no_go_snoop_same_cycle(env):
    for side in ("a", "b"):
        both = set(env.agent[side].accepts["go"]) & set(env.agent[side].accepts["snp"])
        if both:
            env.error(f"{side}: a GO and a snoop were taken in the same cycle {sorted(both)[:4]}")


async def coh_fields(env, side):
    status = await env.csr_read(side, R_COH_STATUS)
    credit = await env.csr_read(side, R_COH_SNP_CREDIT)
    return {"tracker": status & 0x7F, "pool": status >> 8 & 0xF, "snp_ingress": status >> 16 & 0x7F,
            "snp_credit": credit & 0x1FF, "go_undelivered": credit >> 16 & 0x1FF}


async def expect_fields(env, side, when, **want):
    fields = await coh_fields(env, side)
    for name, value in want.items():
        low, high = value if isinstance(value, tuple) else (value, value)
        if not low <= fields[name] <= high:
            env.error(f"{side}: {name} reads {fields[name]} {when}, expected {value}")
    return fields


# SNOOP BEHIND SEVERAL GOS

@cocotb.test()
async def snoop_behind_gos_many_lines(dut):
    """GO(X), GO(Y), GO(X), GO(V) wait in the tracker without RSP credits. Snoops to X, Z, Y and W
    follow. Z and W leave at once, Y only after GO(Y) and X only after the second GO(X), as credits
    come back one at a time."""
    env = await setup(dut)
    track_deliveries(env)
    await env.bring_up()
    a = env.agent["a"]
    fresh = Lines(0x60000)
    held_before = await env.csr_read("a", R_COH_CNT["SNP_HELD"])
    await starve_rsp(env, "a", [])
    await env.cycles(200)
    x, y, v, z, w = (fresh() for _ in range(5))
    gos = [a.send("go", line) for line in (x, y, x, v)]
    await wait_for(env, lambda: a.pending() == 0, 400, "the four GOs to be taken")
    snoops = {name: a.send("snp", line) for name, line in (("x", x), ("z", z), ("y", y), ("w", w))}
    await env.cycles(300)
    go_x1, go_y, go_x2, go_v = (entry_of(env, "a", "go", m) for m in gos)
    snp = {name: entry_of(env, "a", "snp", m) for name, m in snoops.items()}
    if any(e is None for e in (go_x1, go_y, go_x2, go_v, *snp.values())):
        env.error("a: the GOs and snoops were not all taken with RSP credits exhausted")
        await env.finish(drain=False, memory=False, balanced=False)
        return
    for name in ("z", "w"):
        if snp[name].packed is None:
            env.error(f"a: SNP({name.upper()}) to a line without a GO was not sent while other snoops waited")
    for name in ("x", "y"):
        if snp[name].packed is not None:
            env.error(f"a: SNP({name.upper()}) sent at {snp[name].packed} with a GO to its line in the tracker")
    await expect_fields(env, "a", "with four GOs and two snoops held", tracker=4, pool=2)

    # one credit at a time, so the tracker grants its GOs one by one
    steps = [("GO(X) first", go_x1), ("GO(Y)", go_y), ("GO(X) second", go_x2), ("GO(V)", go_v)]
    for index, (name, go) in enumerate(steps):
        await take_one(env, "b", "go")
        await env.cycles(150)
        if go.packed is None:
            env.error(f"a: {name} not sent after {index + 1} credits came back")
        if index == 0 and (snp["x"].packed is not None or snp["y"].packed is not None):
            env.error("a: a snoop left before the GO to its line")
        if index == 1:
            if snp["y"].packed is None:
                env.error("a: SNP(Y) still held after GO(Y) was sent")
            if snp["x"].packed is not None:
                env.error(f"a: SNP(X) sent at {snp['x'].packed} while the second GO(X) was in the tracker")
        if index == 2 and snp["x"].packed is None:
            env.error("a: SNP(X) still held after the second GO(X) was sent")
    if go_y.packed is not None and snp["y"].packed is not None and snp["y"].packed < go_y.packed:
        env.error(f"a: SNP(Y) packed at {snp['y'].packed} before GO(Y) at {go_y.packed}")
    if go_x2.packed is not None and snp["x"].packed is not None and snp["x"].packed < go_x2.packed:
        env.error(f"a: SNP(X) packed at {snp['x'].packed} before the second GO(X) at {go_x2.packed}")
    env.agent["b"].hold["go"] = False
    await env.coh_drain()
    for name in ("z", "w"):
        if snp[name].delivered is None or snp[name].delivered <= go_x1.delivered:
            env.error(f"b: SNP({name.upper()}) delivered at {snp[name].delivered}, before the GOs packed "
                      f"ahead of it (GO(X) at {go_x1.delivered})")
    held = await env.csr_read("a", R_COH_CNT["SNP_HELD"]) - held_before
    if held != 2:
        env.error(f"a: CNT_SNP_HELD rose by {held}, expected 2 (SNP(X) and SNP(Y))")
    env.log.info(f"packed: GO(X) {go_x1.packed}, GO(Y) {go_y.packed}, GO(X) {go_x2.packed}, GO(V) {go_v.packed}, "
                 + ", ".join(f"SNP({n.upper()}) {e.packed}" for n, e in snp.items()))
    no_go_snoop_same_cycle(env)
    await env.cycles(200)
    await check_registers(env)
    await env.finish()


# GOS AND SNOOPS INTERLEAVED AT FULL RATE

@cocotb.test()
async def go_snoop_interleaved_full_rate(dut):
    """Bursts of ten GOs, ten snoops and ten SRSPs offered at once while A's flits run back to back
    under writes, and GO and snoop pairs to one line offered in the same cycle."""
    env = await setup(dut)
    track_deliveries(env)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    a = env.agent["a"]
    fresh = Lines(0x68000)
    held_before = await env.csr_read("a", R_COH_CNT["SNP_HELD"])
    writes = cocotb.start_soon(Traffic(env, "a", random.Random(rng.getrandbits(32)), full_rows=True,
                                       coherent=0, exclusive=0, fixed=0).run(500, outstanding=24, write=True))
    await env.cycles(150)
    bursts = []
    pairs = []
    for burst in range(6):
        mark = {c: len(a.accepts[c]) for c in ("go", "snp", "srsp")}
        sent = {c: [a.send(c, fresh() if c != "srsp" else 0) for _ in range(10)] for c in ("go", "snp", "srsp")}
        await wait_for(env, lambda: a.pending() == 0, 800, "a burst to be taken")
        bursts.append((mark, sent))
        await env.cycles(200 + burst)
        # a GO and a snoop to one line, presented together
        for _ in range(3):
            line = fresh()
            pairs.append((a.send("go", line), a.send("snp", line)))
            await env.cycles(rng.randrange(30, 50))
        await env.cycles(100)
    await writes
    await env.drain()
    await env.coh_drain()

    for index, (mark, sent) in enumerate(bursts):
        for channel, messages in sent.items():
            entries = [entry_of(env, "a", channel, m) for m in messages]
            want = LAT_SNP if channel == "snp" else LAT_GO
            expect_latency(env, entries, want, f"burst {index} {channel}")
            accepts = a.accepts[channel][mark[channel]:mark[channel] + 10]
            gaps = sorted({later - earlier for earlier, later in zip(accepts, accepts[1:])})
            env.log.info(f"burst {index} {channel}: taken at {accepts[0]} with gaps {gaps}")
            if accepts[-1] - accepts[0] > 2 * 9 + 4:
                env.error(f"burst {index}: ten {channel} messages took {accepts[-1] - accepts[0]} cycles, "
                          f"not one per flit")
        gos = [entry_of(env, "a", "go", m) for m in sent["go"]]
        late = [(e.txn, e.delivered - e.packed) for e in gos if e.delivered is not None
                and e.delivered - e.packed not in range(0, 200)]
        if late:
            env.error(f"burst {index}: GO delivered long after its flit {late[:3]}")
    for go_message, snoop_message in pairs:
        go = entry_of(env, "a", "go", go_message)
        snoop = entry_of(env, "a", "snp", snoop_message)
        if go is None or snoop is None or not go.cycle < snoop.cycle:
            env.error(f"a: GO and snoop to line {go_message['line']:#x} presented together were taken at "
                      f"{go and go.cycle} and {snoop and snoop.cycle}, expected the GO first")
    rx = {}
    go_flits = {m.packed for m in env.coh.accepted["a"] if m.channel == "go"}
    for channel, values in env.coh.rx_latency.items():
        rx[channel] = sorted({latency for latency, _ in values})
        for shared in (True, False):
            seen = sorted({latency for latency, e in values if (e.packed in go_flits) == shared})
            env.log.info(f"delivery latencies at b of {channel} {'with' if shared else 'without'} a GO in "
                         f"the flit: {seen}")
    if rx.get("go") != [LAT_RX]:
        env.error(f"b: GO delivery latencies {rx.get('go')}, expected {LAT_RX} with nothing ahead of a GO")
    held = await env.csr_read("a", R_COH_CNT["SNP_HELD"]) - held_before
    env.log.info(f"a: CNT_SNP_HELD rose by {held} for {len(pairs)} pairs")
    if held != len(pairs):
        env.error(f"a: CNT_SNP_HELD rose by {held}, expected one for each of the {len(pairs)} snoops taken "
                  f"while the GO to their line was in the tracker")
    no_go_snoop_same_cycle(env)
    await env.cycles(200)
    await check_registers(env)
    await env.finish()


# EACH RECEIVE CHANNEL HELD

@cocotb.test()
async def rx_held_each_channel(dut):
    """B holds coh_snp_rx, then coh_srsp_rx, then coh_go_rx for long stretches while A sends on the
    other channels and B reads from A. The SNP channel never holds back RSP traffic. A GO or SRSP at
    the head of RSP ingress holds back what is behind it. Every message sent with a credit leaves at
    its send figure, the last credit included, and the counts of messages taken are exact."""
    env = await setup(dut, watchdog=600000, link_hold=None)
    track_deliveries(env)
    await env.bring_up()
    a, b = env.agent["a"], env.agent["b"]
    fresh = Lines(0x70000)
    credits = INGRESS[env.layout]
    snp_ingress = SNP_INGRESS[env.layout]
    pool = SNP_POOL[env.layout]
    tracker = TRACKER[env.layout]
    reads = {"n": 0}

    def b_reads(count):
        for _ in range(count):
            env.req["b"].read(env.remote("b", 0x20000 + 0x100 * (reads["n"] % 64)), length=1, arid=reads["n"] % 8)
            reads["n"] += 1

    def reads_done():
        return sum(1 for t in env.completed["b"] if t.kind == "read")

    # SNP HELD
    b.hold["snp"] = True
    sent = []
    for _ in range(snp_ingress + STAGE):
        entry = await offer(env, "a", "snp", fresh())
        if entry is None:
            env.error(f"a: snoop {len(sent)} not taken with {snp_ingress + STAGE - len(sent)} credits and stage "
                      f"places left")
            break
        sent.append(entry)
    await env.cycles(60)
    expect_latency(env, sent, LAT_SNP, "snoops with credits while b holds coh_snp_rx")
    for _ in range(pool + 3):
        a.send("snp", fresh())
    moving = []
    for index in range(40):
        moving.append(("go", a.send("go", fresh())))
        moving.append(("srsp", a.send("srsp")))
        if index % 4 == 0:
            b_reads(1)
        await env.cycles(12)
    await env.cycles(800)
    taken = len(a.accepts["snp"])
    if taken != snp_ingress + STAGE + pool:
        env.error(f"a: {taken} snoops taken with b holding coh_snp_rx, expected {snp_ingress} SNP credits, "
                  f"the stage of {STAGE} and the pool of {pool}")
    entries = [entry_of(env, "a", channel, m) for channel, m in moving]
    stuck = [e for e in entries if e is None or e.delivered is None]
    if stuck:
        env.error(f"b: {len(stuck)} of 80 GOs and SRSPs not delivered while only coh_snp_rx was held")
    if reads_done() != reads["n"]:
        env.error(f"b: {reads['n'] - reads_done()} reads of A not completed while only coh_snp_rx was held")
    await expect_fields(env, "b", "with coh_snp_rx held", snp_ingress=snp_ingress)
    await expect_fields(env, "a", "with b holding coh_snp_rx", snp_credit=0, pool=pool, tracker=0)
    b.hold["snp"] = False
    await env.coh_drain()
    await env.drain()
    await env.cycles(200)

    # SRSP HELD
    b.hold["srsp"] = True
    start = env.now("a")
    first = [await offer(env, "a", "srsp") for _ in range(STAGE + 1)]
    done = reads_done()
    b_reads(2)
    snoops = [a.send("snp", fresh()) for _ in range(6)]
    await env.cycles(600)
    if reads_done() != done:
        env.error("b: a read completed from behind an SRSP held at the head of RSP ingress")
    late = [m for m in snoops if (e := entry_of(env, "a", "snp", m)) is None or e.delivered is None]
    if late:
        env.error(f"b: {len(late)} of 6 snoops not delivered while only coh_srsp_rx was held")
    # RSP ingress now holds the third SRSP and the two read completions
    rest = []
    for _ in range(credits - 1 - 2):
        entry = await offer(env, "a", "srsp", gap=24)
        if entry is None:
            break
        rest.append(entry)
    packed = [e for e in first + rest if e is not None]
    await env.cycles(60)
    expect_latency(env, packed, LAT_GO, "SRSPs with credits while b holds coh_srsp_rx")
    for _ in range(SRSP_QUEUE + 2):
        a.send("srsp")
    await env.cycles(300)
    taken = sum(1 for m in env.coh.accepted["a"] if m.channel == "srsp" and m.cycle >= start)
    want = STAGE + (credits - 2) + SRSP_QUEUE
    if taken != want:
        env.error(f"a: {taken} SRSPs taken with b holding coh_srsp_rx, expected {want} (stage, RSP credits less "
                  f"two read completions, and the queue)")
    b.hold["srsp"] = False
    await env.coh_drain()
    await env.drain()
    if reads_done() != reads["n"]:
        env.error("b: reads behind the held SRSPs did not complete after release")
    await env.cycles(200)

    # GO HELD
    b.hold["go"] = True
    start = env.now("a")
    first = [await offer(env, "a", "go", fresh()) for _ in range(STAGE + 1)]
    done = reads_done()
    b_reads(2)
    await env.cycles(100)
    srsps = [await offer(env, "a", "srsp", gap=20) for _ in range(4)]
    snoops = [await offer(env, "a", "snp", fresh(), gap=20) for _ in range(4)]
    await env.cycles(500)
    if reads_done() != done:
        env.error("b: a read completed from behind a GO held at the head of RSP ingress")
    if any(e is None or e.delivered is not None for e in srsps):
        env.error("b: an SRSP behind a held GO was delivered, or was not taken")
    if any(e is None or e.packed is None or e.delivered is not None for e in snoops):
        env.error("a/b: a snoop behind held GOs was not sent, or was delivered before them")
    expect_latency(env, [e for e in first + srsps if e is not None], LAT_GO, "GOs and SRSPs with credits")
    expect_latency(env, [e for e in snoops if e is not None], LAT_SNP, "snoops with no GO to their line")
    await expect_fields(env, "b", "with three GOs held", go_undelivered=STAGE + 1,
                        snp_ingress=(len(snoops) - STAGE, len(snoops)))
    rest = []
    for _ in range(credits - 1 - 2 - 4):
        entry = await offer(env, "a", "go", fresh(), gap=24)
        if entry is None:
            break
        rest.append(entry)
    await env.cycles(60)
    expect_latency(env, rest, LAT_GO, "GOs up to the last RSP credit")
    for _ in range(tracker + 4):
        a.send("go", fresh())
    await env.cycles(400)
    taken = sum(1 for m in env.coh.accepted["a"] if m.channel == "go" and m.cycle >= start)
    want = STAGE + (credits - 2 - 4) + tracker
    if taken != want:
        env.error(f"a: {taken} GOs taken with b holding coh_go_rx, expected {want}")
    await expect_fields(env, "a", "with the tracker full", tracker=tracker)
    await expect_fields(env, "b", "with the GOs held", go_undelivered=STAGE + credits - 2 - 4)
    b.hold["go"] = False
    await env.coh_drain()
    await env.drain()
    if reads_done() != reads["n"]:
        env.error("b: reads behind the held GOs did not complete after release")
    for entry in srsps + snoops:
        if entry is not None and entry.delivered is not None and entry.delivered < first[-1].delivered:
            env.error(f"b: {entry.channel.upper()} txn {entry.txn:#x} delivered at {entry.delivered}, before the "
                      f"GO ahead of it at {first[-1].delivered}")
    no_go_snoop_same_cycle(env)
    await env.cycles(200)
    await check_registers(env)
    await env.finish()


# LINK RESET WITH MESSAGES IN EVERY STAGE

async def link_reset_and_first_cycle(env, side, channels):
    """Write CTRL.LINK_RESET at the root and offer one message on each channel named from the first
    cycle after the link reset. Returns the link reset cycle and the cycles they were taken."""
    port = env.ports[side]
    agent = env.agent[side]
    marks = {c: len(agent.accepts[c]) for c in channels}
    resets = len(env.link_resets[side])
    await env.csr_write(side, R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET)
    env.link_state[side] = LINK_DOWN
    for _ in range(50):
        if len(env.link_resets[side]) > resets:
            break
        await RisingEdge(port.clk)
    reset = env.link_resets[side][-1]
    for channel in channels:
        if agent.showing[channel] is None:
            agent.show_now(channel, {"dst": AGENT[PEER[side]], "txn": 0xF00 + len(agent.accepts[channel]),
                                     "ctype": 3, "line": row_line(0x7F000)})
    for _ in range(100):
        await RisingEdge(port.clk)
        await ReadOnly()
        if all(len(agent.accepts[c]) > marks[c] for c in channels):
            break
    return reset, {c: agent.accepts[c][marks[c]] if len(agent.accepts[c]) > marks[c] else None for c in channels}


@cocotb.test()
async def link_reset_every_stage(dut):
    """B holds every coh_*_rx. A fills B's SNP ingress and stage, B's RSP ingress and GO stage, its own
    tracker, snoop pool and SRSP queue. A link reset at A then counts exactly what A holds plus the GO
    and SRSP taken in the first cycle after it, and B's reset counts what B holds. A second link reset
    at rest counts only a snoop taken in its first cycle."""
    env = await setup(dut, watchdog=400000, link_hold=LINK_HOLD_SHORT)
    track_deliveries(env)
    await env.bring_up()
    a, b = env.agent["a"], env.agent["b"]
    fresh = Lines(0x78000)
    credits = INGRESS[env.layout]
    snp_ingress = SNP_INGRESS[env.layout]
    pool = SNP_POOL[env.layout]
    tracker = TRACKER[env.layout]
    for channel in ("go", "snp", "srsp"):
        b.hold[channel] = True

    for _ in range(snp_ingress + STAGE):
        await offer(env, "a", "snp", fresh(), gap=20)
    gos = 20
    for _ in range(gos):
        await offer(env, "a", "go", fresh(), gap=20)
    # the third GO waits at the head of RSP ingress, so the SRSPs stay in ingress behind it
    srsps = credits - (gos - STAGE)
    for _ in range(srsps + SRSP_QUEUE):
        await offer(env, "a", "srsp", gap=20)
    tracked = [fresh() for _ in range(tracker)]
    for line in tracked:
        a.send("go", line)
    await wait_for(env, lambda: a.pending() == 0, 2000, "the tracker to fill")
    for line in (tracked[0], fresh(), tracked[5], fresh()):
        a.send("snp", line)
    await wait_for(env, lambda: a.pending() == 0, 400, "the snoop pool to fill")
    # one more of each of GO and SRSP stays on the port, and is taken in the first cycle after the reset
    a.send("go", fresh())
    a.send("srsp")
    await env.cycles(300)
    if a.pending() != 2:
        env.error(f"a: {a.pending()} messages left on the port, expected the GO and SRSP beyond the limits")
    await expect_fields(env, "a", "before the link reset", tracker=tracker, pool=pool, snp_credit=0)
    await expect_fields(env, "b", "before the link reset", snp_ingress=snp_ingress, go_undelivered=gos)
    drop = {side: await env.csr_read(side, R_COH_CNT["COH_DROP"]) for side in ("a", "b")}

    env.mark_outstanding_fuzzy("a")
    env.mark_outstanding_fuzzy("b")
    resets_b = len(env.link_resets["b"])
    reset, taken = await link_reset_and_first_cycle(env, "a", ("go", "srsp"))
    env.log.info(f"a: link reset at {reset}, GO and SRSP taken at {taken}")
    for channel, cycle in taken.items():
        if cycle != reset + 1:
            env.error(f"a: the {channel.upper()} on the port at the link reset (cycle {reset}) was taken at "
                      f"{cycle}, not in the first cycle after it")
    await env.cycles(4)
    count = await env.csr_read("a", R_COH_CNT["COH_DROP"]) - drop["a"]
    want = tracker + pool + SRSP_QUEUE + 2
    if count != want:
        env.error(f"a: CNT_COH_DROP rose by {count} at its link reset, expected {want} (tracker {tracker}, "
                  f"pool {pool}, SRSP queue {SRSP_QUEUE} and the two taken in the first cycle)")
    await expect_fields(env, "a", "after its link reset", tracker=0, pool=0)
    await wait_for(env, lambda: len(env.link_resets["b"]) > resets_b, 20000, "b's link reset")
    await env.cycles(4)
    for channel in ("go", "snp", "srsp"):
        if int(b.sig(f"coh_{channel}_rx_valid").value):
            env.error(f"b: coh_{channel}_rx_valid high after its link reset with the message dropped")
    count = await env.csr_read("b", R_COH_CNT["COH_DROP"]) - drop["b"]
    held = snp_ingress + gos + srsps
    # the specification lists the snoops in SNP ingress, not those in the snoop output stage
    if not held <= count <= held + STAGE:
        env.error(f"b: CNT_COH_DROP rose by {count} at its link reset, expected {held} to {held + STAGE} "
                  f"(SNP ingress {snp_ingress}, {gos} GOs in RSP ingress and stage, {srsps} SRSPs, "
                  f"and up to {STAGE} snoops in the output stage)")
    env.log.info(f"b: CNT_COH_DROP rose by {count} at its link reset")
    await expect_fields(env, "b", "after its link reset", snp_ingress=0, go_undelivered=0)
    for channel in ("go", "snp", "srsp"):
        b.hold[channel] = False
    for side in ("a", "b"):
        await env.wait_active(side)
        env.link_state[side] = LINK_ACTIVE
    env.fuzzy["a"] = False
    env.fuzzy["b"] = False
    await env.cycles(200)
    await expect_fields(env, "a", "with the link back", tracker=0, pool=0, snp_credit=snp_ingress)

    # a link reset at rest counts only what is taken in its first cycle
    drop = {side: await env.csr_read(side, R_COH_CNT["COH_DROP"]) for side in ("a", "b")}
    resets_b = len(env.link_resets["b"])
    reset, taken = await link_reset_and_first_cycle(env, "a", ("snp",))
    if taken["snp"] != reset + 1:
        env.error(f"a: the snoop offered from the first cycle after the link reset ({reset + 1}) was taken at "
                  f"{taken['snp']}")
    await wait_for(env, lambda: len(env.link_resets["b"]) > resets_b, 20000, "b's second link reset")
    await env.cycles(4)
    for side, want in (("a", 1), ("b", 0)):
        count = await env.csr_read(side, R_COH_CNT["COH_DROP"]) - drop[side]
        if count != want:
            env.error(f"{side}: CNT_COH_DROP rose by {count} at a link reset at rest, expected {want}")
    for side in ("a", "b"):
        await env.wait_active(side)
        env.link_state[side] = LINK_ACTIVE

    # GO counts start again at zero, so new snoops are not held by GOs from before
    for side in ("a", "b"):
        for index in range(12):
            line = fresh()
            env.agent[side].send("go", line)
            env.agent[side].send("snp", line if index % 2 else fresh())
    await env.coh_drain()
    no_go_snoop_same_cycle(env)
    await env.finish()


# QUIET LINK AND THE EDGE OF THE TRACKER

@cocotb.test()
async def coh_quiet_link_edges(dut):
    """On a quiet link a GO or SRSP is taken within a cycle of being offered. A snoop to the line of a GO
    just taken waits while the GO is in the tracker and leaves at the snoop figure once it is granted."""
    env = await setup(dut)
    track_deliveries(env)
    await env.bring_up()
    a = env.agent["a"]
    port = env.ports["a"]
    fresh = Lines(0x7C000)
    waits = {"go": [], "srsp": []}
    for index in range(16):
        channel = ("go", "srsp")[index % 2]
        await env.cycles(60 + index)
        await RisingEdge(port.clk)
        await ReadOnly()
        offered = env.now("a") + 1
        count = len(a.accepts[channel])
        a.send(channel, fresh() if channel == "go" else 0)
        await wait_for(env, lambda: len(a.accepts[channel]) > count, 200, f"a quiet {channel}")
        waits[channel].append(a.accepts[channel][count] - offered)
    env.log.info(f"cycles from offer to handshake on a quiet link: {waits}")
    for channel, values in waits.items():
        if any(value > 1 for value in values):
            env.error(f"a: a {channel.upper()} on a quiet link waited {max(values)} cycles for its handshake")

    # a snoop offered k cycles after the GO to its line is taken
    results = []
    for delay in range(1, 9):
        await env.cycles(80)
        line = fresh()
        held = await env.csr_read("a", R_COH_CNT["SNP_HELD"])
        count = len(a.accepts["go"])
        go = a.send("go", line)
        await wait_for(env, lambda: len(a.accepts["go"]) > count, 200, "the GO")
        go_cycle = a.accepts["go"][count]
        while env.now("a") < go_cycle + delay - 1:
            await env.cycles(1)
        snoop = a.send("snp", line)
        await env.cycles(80)
        go_entry = entry_of(env, "a", "go", go)
        snoop_entry = entry_of(env, "a", "snp", snoop)
        held = await env.csr_read("a", R_COH_CNT["SNP_HELD"]) - held
        after = snoop_entry.cycle - go_entry.cycle
        results.append((after, send_latency(go_entry), send_latency(snoop_entry), held))
        grant = go_entry.packed - 14
        if snoop_entry.cycle > grant and (send_latency(snoop_entry) != LAT_SNP or held):
            env.error(f"a: snoop taken {after} cycles after its GO, after the GO's grant, left after "
                      f"{send_latency(snoop_entry)} cycles with CNT_SNP_HELD +{held}")
        if snoop_entry.cycle < grant and held != 1:
            env.error(f"a: snoop taken {after} cycles after its GO, before the GO's grant, rose CNT_SNP_HELD "
                      f"by {held}")
    env.log.info(f"snoop after GO (cycles after, GO latency, snoop latency, held): {results}")
    await env.coh_drain()
    no_go_snoop_same_cycle(env)
    await env.cycles(200)
    await check_registers(env)
    await env.finish()


# COHERENT REQUESTS AT WINDOW EDGES

@cocotb.test()
async def coherent_window_edges(dut):
    """Coherent bursts across the edge of a non-coherent window into a coherent one, each piece with
    its own status, plain bursts over the same rows, and coherent atomics to the non-coherent window,
    which count in CNT_COH_REFUSED as coherent requests."""
    env = await setup(dut, exclusive=True)
    env._allowed = lambda txn, status, expected: Env._allowed(env, txn, status, expected)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    edge = 0x160800
    await env.set_window("b", 8, Window(0x160000, edge - 1, noncoh=True))
    await env.set_window("b", 9, Window(edge, 0x160FFF))
    env.fill_memory(regions=("noncoh",))
    data = env.rng.randbytes(0x1000)
    env.mem["b"].mem.write(0x160000, data)
    env.model.memory["b"].write(0x160000, data)
    req = env.req["a"]
    before = {name: await env.csr_read("b", addr) for name, addr in
              (("coh", R_COH_CNT["COH_REFUSED"]), ("all", R_CNT["REFUSED"]))}
    await env.csr_write("b", R_COH_REFUSE_LOG, 0)

    # four rows from two below the edge: two refused pieces, two executed
    req.read(env.remote("a", edge - 0x200), length=7, arid=1, user=1)
    await env.drain()
    req.write(env.remote("a", edge - 0x100), [(rng.getrandbits(1024), (1 << 128) - 1) for _ in range(4)],
              awid=2, user=1)
    req.read(env.remote("a", edge - 0x200), length=7, arid=3, user=0)
    req.write(env.remote("a", edge - 0x100), [(rng.getrandbits(1024), (1 << 128) - 1) for _ in range(4)],
              awid=4, user=0)
    await env.drain()
    atomic = MAP["noncoh"][0] + 0x3040
    operand = rng.getrandbits(64)
    lanes = (atomic % 128) * 8
    req.write(env.remote("a", atomic), [(operand << lanes, 0xFF << (atomic % 128))], awid=0x41, size=3,
              atop=0b100000, user=1)
    req.write(env.remote("a", atomic + 0x100), [(operand << lanes, 0xFF << (atomic % 128))], awid=0x42, size=3,
              atop=0b100000, user=0)
    await env.drain()
    # the scoreboard checks each read beat against its own piece's status
    statuses = {t.axid: t.status for t in env.completed["a"] if t.kind == "write"}
    want = {2: ST_SLVERR, 4: ST_OKAY, 0x41: ST_SLVERR, 0x42: ST_OKAY}
    for axid, status in want.items():
        if statuses.get(axid) != status:
            env.error(f"a: write with ID {axid:#x} completed with {statuses.get(axid)}, expected {status}")
    coh = await env.csr_read("b", R_COH_CNT["COH_REFUSED"]) - before["coh"]
    refused = await env.csr_read("b", R_CNT["REFUSED"]) - before["all"]
    # read pieces at edge-0x200 and edge-0x100, the write piece at edge-0x100, the atomic
    if coh != 4 or refused != 4:
        env.error(f"b: CNT_COH_REFUSED rose by {coh} and CNT_REFUSED by {refused}, expected 4 and 4 (two read "
                  f"pieces, one write piece and the coherent atomic)")
    log = await env.csr_read("b", R_COH_REFUSE_LOG)
    where = await env.csr_read("b", R_COH_REFUSE_ADDR)
    if log != 1 << 31 | AGENT["a"] << 16 or where != (edge - 0x200) >> 8:
        env.error(f"b: COH_REFUSE_LOG {log:#x} ADDR {where:#x}, expected the first read piece "
                  f"{(edge - 0x200) >> 8:#x}")
    await env.csr_write("b", R_COH_REFUSE_LOG, 0)
    req.write(env.remote("a", atomic + 0x200), [(operand << lanes, 0xFF << (atomic % 128))], awid=0x43, size=3,
              atop=0b100000, user=1)
    await env.drain()
    log = await env.csr_read("b", R_COH_REFUSE_LOG)
    where = await env.csr_read("b", R_COH_REFUSE_ADDR)
    if log != 1 << 31 | AGENT["a"] << 16 or where != (atomic + 0x200) >> 8:
        env.error(f"b: after a coherent atomic to the non-coherent window COH_REFUSE_LOG {log:#x} ADDR "
                  f"{where:#x}, expected valid with {(atomic + 0x200) >> 8:#x}")

    # the log keeps address bits 39 to 8 of a request above bit 39
    high = (1 << 41) + 0x5A00
    await env.set_window("b", 10, Window(1 << 41, (1 << 41) + 0xFFFF, noncoh=True))
    await env.csr_write("b", R_COH_REFUSE_LOG, 0)
    req.read(env.remote("a", high), length=1, arid=5, user=1)
    await env.drain()
    log = await env.csr_read("b", R_COH_REFUSE_LOG)
    where = await env.csr_read("b", R_COH_REFUSE_ADDR)
    if log != 1 << 31 | AGENT["a"] << 16 or where != high >> 8 & 0xFFFFFFFF:
        env.error(f"b: for a refused read at {high:#x} COH_REFUSE_LOG {log:#x} ADDR {where:#x}, expected "
                  f"{high >> 8 & 0xFFFFFFFF:#x}")
    for index in (8, 9, 10):
        await env.set_window("b", index, Window(0, 0, valid=False))
    await env.finish()


# MEMORY BUILD PEER

@cocotb.test()
async def memory_peer_coherent_requests(dut):
    """A coherent-attach A beside a memory-build B. A's coherent reads, writes and atomics run at B,
    with AxUSER on B's m_axi, and B refuses those to its non-coherent window. B's own AxUSER requests
    complete at B with SLVERR without a message."""
    env = await setup(dut, exclusive=True)
    env._allowed = lambda txn, status, expected: Env._allowed(env, txn, status, expected)
    model = env.model
    # the model takes one build for both sides; B's requests are checked as the memory build's
    for name in ("expect_write", "expect_read"):
        original = getattr(model, name)

        def wrapped(peer, *args, original=original, **kwargs):
            model.coherent = env.side_coherent[PEER[peer]]
            try:
                return original(peer, *args, **kwargs)
            finally:
                model.coherent = True
        setattr(model, name, wrapped)
    from cocotb_rules_coh import UserLog
    users = UserLog(env, "b")
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    rw = MAP["rw"][0] + 0x9000
    noncoh = MAP["noncoh"][0] + 0x9000
    refused_before = await env.csr_read("b", R_CNT["REFUSED"])
    req = env.req["a"]
    for index, base in enumerate((rw, noncoh)):
        req.read(env.remote("a", base), length=1, arid=index, user=1)
        req.write(env.remote("a", base + 0x100), [(rng.getrandbits(1024), (1 << 128) - 1) for _ in range(2)],
                  awid=index, user=1)
        addr = base + 0x208
        req.write(env.remote("a", addr), [(rng.getrandbits(64) << (addr % 128) * 8, 0xFF << (addr % 128))],
                  awid=0x40 + index, size=3, atop=0b110000, user=1)
    await env.drain()
    for index, base in enumerate((rw, noncoh)):
        want = ST_OKAY if base == rw else ST_SLVERR
        for txn in env.completed["a"]:
            if txn.axid in (index, 0x40 + index) and txn.status != want:
                env.error(f"a: coherent {txn.kind} to {txn.addr & 0xFFFFFF:#x} completed {txn.status}, "
                          f"expected {want}")
    seen = [(channel, addr, user) for _, channel, _, addr, user in users.seen if rw <= addr < rw + 0x300]
    if len(seen) < 4 or any(user != 1 for _, _, user in seen):
        env.error(f"b: m_axi accesses for A's coherent requests {seen}, expected AxUSER set on each")
    refused = await env.csr_read("b", R_CNT["REFUSED"]) - refused_before
    if refused != 3:
        env.error(f"b: CNT_REFUSED rose by {refused}, expected 3 for the coherent requests to its "
                  f"non-coherent window")
    for index in range(4):
        env.req["b"].read(env.remote("b", MAP["rw"][0] + 0xA000 + 0x100 * index), length=1, arid=index, user=1)
        env.req["b"].write(env.remote("b", MAP["rw"][0] + 0xA800 + 0x100 * index),
                           [(rng.getrandbits(1024), (1 << 128) - 1) for _ in range(2)], awid=index, user=1)
    await env.drain()
    for txn in env.completed["b"]:
        if txn.user and txn.status != ST_SLVERR:
            env.error(f"b: memory build AxUSER {txn.kind} completed with {txn.status}, not SLVERR")
    requests = [m for r in env.link.tx_log["b"] for m in r.messages if m.op in REQUEST_OPS]
    if any(MAP["rw"][0] + 0xA000 <= m.get("addr", 0) < MAP["rw"][0] + 0xB000 for m in requests):
        env.error("b: a memory build AxUSER request was sent to the peer")
    await env.finish()


# FIELDS AT THEIR LIMITS

@cocotb.test()
async def coh_fields_at_limits(dut):
    """Every payload field at its extremes, and destination agents other than the peer's own ID, are
    carried unchanged and delivered with the sender's agent ID as source."""
    env = await setup(dut)
    track_deliveries(env)
    await env.bring_up()
    top = (1 << 48) - 1
    cases = [(0x3FF, 0xFFF, 7, top), (0x000, 0x000, 0, 0), (0x200, 0x800, 4, 1 << 47),
             (0x155, 0xAAA, 5, 0x555555555555), (AGENT["a"], 0x001, 1, top ^ 1)]
    for side in ("a", "b"):
        for dst, txn, ctype, line in cases:
            for channel in ("go", "snp", "srsp"):
                env.agent[side].send(channel, line, ctype=ctype, txn=txn, dst=dst)
                await env.cycles(30, side)
    await env.coh_drain()
    for side in ("a", "b"):
        delivered = [m for m in env.coh.accepted[side] if m.delivered is not None]
        if len(delivered) != 3 * len(cases):
            env.error(f"{side}: {len(delivered)} of {3 * len(cases)} messages with fields at their limits "
                      f"delivered")
    no_go_snoop_same_cycle(env)
    await env.cycles(200)
    await check_registers(env)
    await env.finish()


# A SNOOP IN THE FLIT OF A GO

@cocotb.test()
async def snoop_counts_go_in_its_flit(dut):
    """A snoop to one line and a GO to another, offered so that they share a flit, while B holds
    coh_go_rx. The snoop counts the GO ahead of it in the flit and waits for its delivery."""
    env = await setup(dut)
    track_deliveries(env)
    await env.bring_up()
    a = env.agent["a"]
    port = env.ports["a"]
    fresh = Lines(0x7E000)
    env.agent["b"].hold["go"] = True
    pairs = []
    for lead in range(4):
        await env.cycles(60)
        await RisingEdge(port.clk)
        await ReadOnly()
        snoop = a.send("snp", fresh())
        for _ in range(lead):
            await RisingEdge(port.clk)
            await ReadOnly()
        go = a.send("go", fresh())
        await env.cycles(80)
        pairs.append((lead, entry_of(env, "a", "snp", snoop), entry_of(env, "a", "go", go)))
        await env.cycles(200)
        snoop_entry, go_entry = pairs[-1][1], pairs[-1][2]
        if snoop_entry.packed >= go_entry.packed and snoop_entry.delivered is not None:
            env.error(f"b: snoop packed at {snoop_entry.packed} with a held GO packed at {go_entry.packed} was "
                      f"delivered at {snoop_entry.delivered}")
        await take_one(env, "b", "go")
        await env.cycles(100)
    env.agent["b"].hold["go"] = False
    await env.coh_drain()
    shared = [(lead, s, g) for lead, s, g in pairs if s.packed == g.packed]
    env.log.info("snoop and GO flits: " + ", ".join(f"lead {lead}: SNP {s.packed} GO {g.packed}"
                                                    for lead, s, g in pairs))
    if not shared:
        env.error("a: no snoop shared a flit with the GO offered after it")
    for lead, snoop_entry, go_entry in shared:
        if snoop_entry.delivered is None or go_entry.delivered is None or snoop_entry.delivered <= go_entry.delivered:
            env.error(f"b: snoop delivered at {snoop_entry.delivered}, GO packed ahead of it at "
                      f"{go_entry.delivered}")
    no_go_snoop_same_cycle(env)
    await env.cycles(200)
    await check_registers(env)
    await env.finish()


# LINK RESET AT THE CALENDAR

async def offer_pair(env, port, fresh):
    """A GO and, one cycle later, a snoop to another line."""
    a = env.agent["a"]
    await ReadOnly()
    messages = [("go", a.send("go", fresh()))]
    await RisingEdge(port.clk)
    await ReadOnly()
    messages.append(("snp", a.send("snp", fresh())))
    return messages


@cocotb.test()
async def link_reset_at_grant(dut):
    """A GO and a snoop offered a few cycles either side of a written link reset. One still in the
    tracker or the pool at the link reset is dropped and counted, one granted and not yet on pcs_tx is
    lost uncounted and never delivered, and one whose flit has begun is delivered."""
    env = await setup(dut, watchdog=600000, link_hold=LINK_HOLD_SHORT)
    track_deliveries(env)
    await env.bring_up()
    port = env.ports["a"]
    fresh = Lines(0x7F800)
    outcome = []
    lead = 10                           # cycles from the start of the write to the link reset, measured first
    for offset in [None] + list(range(-24, 2, 2)):
        await env.cycles(200)
        drop = await env.csr_read("a", R_COH_CNT["COH_DROP"])
        go_tx = await env.csr_read("a", R_COH_CNT["GO_TX"])
        resets = {side: len(env.link_resets[side]) for side in ("a", "b")}
        messages = []
        # a message sent in a settled cycle is shown in the next one and taken in the one after
        wait = 0 if offset is None else offset + lead - 2
        if wait < 0:
            messages = await offer_pair(env, port, fresh)
            await env.cycles(-wait - 1)
        await RisingEdge(port.clk)
        start = env.now("a")
        writer = cocotb.start_soon(env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET))
        if wait >= 0 and offset is not None:
            if wait:
                await env.cycles(wait)
            messages = await offer_pair(env, port, fresh)
        await writer
        env.link_state["a"] = LINK_DOWN
        await wait_for(env, lambda: len(env.link_resets["a"]) > resets["a"], 200, "a's link reset")
        reset = env.link_resets["a"][-1]
        if offset is None:
            lead = reset - start
            env.log.info(f"a: link reset {lead} cycles after the write started")
        await env.cycles(4)
        counted = await env.csr_read("a", R_COH_CNT["COH_DROP"]) - drop
        granted = await env.csr_read("a", R_COH_CNT["GO_TX"]) - go_tx
        await wait_for(env, lambda: len(env.link_resets["b"]) > resets["b"], 20000, "b's link reset")
        for side in ("a", "b"):
            await env.wait_active(side)
            env.link_state[side] = LINK_ACTIVE
        await env.cycles(100)
        want_low = want_high = 0
        for channel, message in messages:
            entry = entry_of(env, "a", channel, message)
            if entry is None:
                env.error(f"a: {channel.upper()} offered near the link reset was not taken")
                continue
            grant = entry.cycle + (LAT_SNP if channel == "snp" else LAT_GO) - 14
            start_tx = grant + 14
            if entry.cycle >= reset:
                state = "after"
                want_low += 1
                want_high += 1
            elif grant > reset:
                state = "held"
                want_low += 1
                want_high += 1
            elif grant == reset:
                state = "grant cycle"
                want_high += 1
            elif start_tx > reset:
                state = "granted"
            else:
                state = "on the wire"
            outcome.append((offset, channel, entry.cycle - reset, state, entry.packed, entry.delivered, counted))
            # CNT_GO_TX counts a GO at its grant, so one lost with the calendar still counts
            if channel == "go" and state != "grant cycle" and granted != int(state in ("granted", "on the wire")):
                env.error(f"a: CNT_GO_TX rose by {granted} for a GO {state} at the link reset (offset {offset})")
            if state in ("after", "held", "granted") and entry.delivered is not None:
                env.error(f"a: {channel.upper()} taken {entry.cycle - reset} cycles from the link reset "
                          f"({state}) was delivered at {entry.delivered}")
            if state == "on the wire" and entry.delivered is None:
                env.error(f"a: {channel.upper()} whose flit began before the link reset was not delivered")
        if offset is not None and not want_low <= counted <= want_high:
            env.error(f"a: CNT_COH_DROP rose by {counted} at the link reset with offset {offset}, expected "
                      f"{want_low} to {want_high}; {outcome[-len(messages):]}")
    env.log.info("GO and snoop at the link reset (offset, channel, taken from reset, stage, packed, "
                 f"delivered, counted at that reset): {outcome}")
    env.fuzzy["a"] = False
    env.fuzzy["b"] = False
    for side in ("a", "b"):
        for index in range(6):
            env.agent[side].send(("go", "snp", "srsp")[index % 3], fresh())
    await env.coh_drain()
    await env.finish()


# MESSAGES DURING BRING-UP

@cocotb.test()
async def coh_drop_during_bringup(dut):
    """Messages offered in INIT, BOOT and CAP are taken, dropped and counted, and never delivered."""
    env = await setup(dut, link_hold=None)
    track_deliveries(env)
    fresh = Lines(0x7FC00)
    await env.enable_link()
    seen = set()
    stop = {"now": False}

    async def offer_loop(side):
        agent = env.agent[side]
        index = 0
        while not stop["now"]:
            if agent.pending() < 2:
                agent.send(("go", "srsp", "snp")[index % 3], fresh())
                index += 1
            await env.cycles(5, side)

    tasks = [cocotb.start_soon(offer_loop(side)) for side in ("a", "b")]
    for _ in range(4000):
        states = [await env.link_state_of(side) for side in ("a", "b")]
        seen.update(states)
        if any(state >= 3 for state in states):
            break
    stop["now"] = True
    for task in tasks:
        await task
    for side in ("a", "b"):
        for channel in env.agent[side].queues:
            env.agent[side].queues[channel].clear()
    env.log.info(f"link states seen while offering: {sorted(seen)}")
    for side in ("a", "b"):
        await env.wait_active(side)
        env.link_state[side] = LINK_ACTIVE
    await env.cycles(200)
    for side in ("a", "b"):
        taken = len(env.coh.accepted[side])
        count = await env.csr_read(side, R_COH_CNT["COH_DROP"])
        if not taken or count != taken:
            env.error(f"{side}: {taken} messages taken before ACTIVE and CNT_COH_DROP {count}")
    for state in (1, 2):
        if state not in seen:
            env.error(f"bring-up passed state {state} unseen, so the messages did not meet it")
    for side in ("a", "b"):
        for index in range(6):
            env.agent[side].send(("go", "snp", "srsp")[index % 3], fresh())
    await env.coh_drain()
    await env.finish()


# A SNOOP BEHIND A GO STILL ON THE PORT

@cocotb.test()
async def snoop_behind_waiting_go(dut):
    """With the tracker full, GO(X) waits on coh_go_tx. SNP(X) offered after it must not be taken
    before it, and is delivered after it."""
    env = await setup(dut)
    track_deliveries(env)
    await env.bring_up()
    a = env.agent["a"]
    fresh = Lines(0x7A000)
    tracker = TRACKER[env.layout]
    await starve_rsp(env, "a", [fresh() for _ in range(tracker)])
    await wait_for(env, lambda: a.pending() == 0, 600, "the tracker to fill")
    x = fresh()
    go_x = a.send("go", x)
    await env.cycles(20)
    snoop_x = a.send("snp", x)
    await env.cycles(300)
    snp_x = entry_of(env, "a", "snp", snoop_x)
    if entry_of(env, "a", "go", go_x) is not None:
        env.error("a: GO(X) taken with the tracker full")
    if snp_x is not None:
        env.error(f"a: SNP(X) taken at {snp_x.cycle} while GO(X) to its line waited on coh_go_tx")
    env.agent["b"].hold["go"] = False
    await env.coh_drain()
    go_entry = entry_of(env, "a", "go", go_x)
    snp_x = entry_of(env, "a", "snp", snoop_x)
    if go_entry is None or snp_x is None or not go_entry.cycle < snp_x.cycle:
        env.error(f"a: GO(X) taken at {go_entry and go_entry.cycle}, SNP(X) at {snp_x and snp_x.cycle}, "
                  f"expected the GO first")
    elif snp_x.delivered is None or snp_x.delivered <= go_entry.delivered:
        env.error(f"b: SNP(X) delivered at {snp_x.delivered}, GO(X) at {go_entry.delivered}")
    no_go_snoop_same_cycle(env)
    await check_registers(env)
    await env.finish()


# SNOOP POOL ORDER

@cocotb.test()
async def snoop_pool_order(dut):
    """With both SNP and RSP credits out, the pool holds S1 to line P, S2 to line Q (held by GO(Q) in
    the tracker), S3 to line P and S4 to line R. As SNP credits come back one at a time, S1, S3 and S4
    leave in that order, and S2 leaves only after GO(Q)."""
    env = await setup(dut, watchdog=400000)
    track_deliveries(env)
    await env.bring_up()
    a, b = env.agent["a"], env.agent["b"]
    fresh = Lines(0x7B000)
    snp_ingress = SNP_INGRESS[env.layout]
    b.hold["snp"] = True
    for _ in range(snp_ingress + STAGE):
        await offer(env, "a", "snp", fresh(), gap=10)
    await starve_rsp(env, "a", [])
    await env.cycles(100)
    p, q, r = fresh(), fresh(), fresh()
    go_q = a.send("go", q)
    await wait_for(env, lambda: a.pending() == 0, 200, "GO(Q)")
    names = ("S1", "S2", "S3", "S4")
    snoops = [a.send("snp", line) for line in (p, q, p, r)]
    await wait_for(env, lambda: a.pending() == 0, 400, "the pool to fill")
    await env.cycles(100)
    await expect_fields(env, "a", "with the pool full", pool=4, tracker=1, snp_credit=0)
    entries = [entry_of(env, "a", "snp", m) for m in snoops]
    if any(e is None for e in entries):
        env.error("a: the four snoops were not all taken into the pool")
        await env.finish(drain=False, memory=False, balanced=False)
        return
    order = []
    for step in range(3):
        await take_one(env, "b", "snp")
        await env.cycles(120)
        sent = [name for name, e in zip(names, entries) if e.packed is not None and name not in order]
        order += sent
        env.log.info(f"after SNP credit {step + 1}: sent {sent}")
    if order != ["S1", "S3", "S4"]:
        env.error(f"a: with one SNP credit at a time the pool sent {order}, expected S1, S3, S4 and S2 held")
    b.hold["snp"] = False
    await env.cycles(200)
    if entries[1].packed is not None:
        env.error(f"a: S2 sent at {entries[1].packed} while GO(Q) waited in the tracker")
    b.hold["go"] = False
    await env.coh_drain()
    go_entry = entry_of(env, "a", "go", go_q)
    if entries[1].packed is None or go_entry.packed is None or entries[1].packed < go_entry.packed:
        env.error(f"a: S2 packed at {entries[1].packed}, GO(Q) at {go_entry.packed}")
    no_go_snoop_same_cycle(env)
    await check_registers(env)
    await env.finish()


# COHERENCE OPCODES AT A MEMORY BUILD

@cocotb.test()
async def coh_opcode_at_memory_build(dut):
    """A memory-build B receives a GO, an SRSP and a SNP written into A's flits by the link model. Each
    is a protocol error at B, a link reset with PROTOCOL there and PEER_RESET at A."""
    from cocotb_errors import ERRU_PROTOCOL, MgtInjector, back_up, before_fault, clear_status, expect_status
    from cocotb_errors import keep_sending
    from gsl_env import ERRC_PEER_RESET, R_RESET_QUAR, R_RESP_LIFETIME

    env = await setup(dut, link_hold=None)
    await env.bring_up()
    # tags outstanding at each link reset come back after RESET_QUAR, which must exceed the peer's
    # RESP_LIFETIME plus one
    for side in ("a", "b"):
        await env.csr_write(side, R_RESP_LIFETIME, 1)
        await env.csr_write(side, R_RESET_QUAR, 3)
    line = row_line(0x4E000)
    cases = [("GO", codec.OP_GO, "rsp"), ("SRSP", codec.OP_SRSP, "rsp"), ("SNP", codec.OP_SNP, "snp")]
    for name, op, channel in cases:
        for side in ("a", "b"):
            await clear_status(env, side)
        resets = {side: await env.csr_read(side, R_CNT["LINK_RESET"]) for side in ("a", "b")}
        marks = before_fault(env)
        injector = MgtInjector(env, "a", channel=channel)
        stop = {"done": False}
        sender = cocotb.start_soon(keep_sending(env, "a", stop))
        injector.send(codec.encode_coherence(op, 0x321, AGENT["a"], AGENT["b"], 6, line))
        await injector.wait()
        await env.cycles(100)
        stop["done"] = True
        await sender
        await expect_status(env, "b", uncor=1 << ERRU_PROTOCOL)
        await back_up(env, marks)
        await expect_status(env, "a", uncor=0, cor_has=(ERRC_PEER_RESET,))
        for side in ("a", "b"):
            count = await env.csr_read(side, R_CNT["LINK_RESET"])
            if count != resets[side] + 1:
                env.error(f"{side}: {name} at the memory build gave {count - resets[side]} link resets, expected 1")
        env.link.mutate_when("a", None)
        env.__dict__.pop("mutate_chains", None)
    await env.drain()
    await env.finish()


# FIRST CYCLE OF RST

@cocotb.test()
async def rst_first_cycle_coh(dut):
    """B's local agent keeps GOs, snoops and SRSPs on every coh_*_tx channel while rst of B rises.
    Every coh_*_tx_ready is low from the first cycle of rst, so nothing is taken in it."""
    env = await setup(dut, watchdog=400000, link_hold=None)
    # after rst of B alone, A keeps delivering what it holds until its own link reset
    env.coh = GslCohModelOwnReset(dict(AGENT), TRACKER[env.layout])
    track_deliveries(env)
    await env.bring_up()
    b = env.agent["b"]
    port = env.ports["b"]
    fresh = Lines(0x7D000)
    for _ in range(40):
        b.send("go", fresh())
        b.send("snp", fresh())
        b.send("srsp")
    await env.cycles(37, "b")
    if not b.pending():
        env.error("b: the agent ran out of messages before rst")
    env.mark_outstanding_fuzzy("a")
    env.void_requester("b")
    await RisingEdge(port.clk)
    port.rst.value = 1
    env.link_state["b"] = LINK_DOWN
    await ReadOnly()
    flags = int(b.mon.value)
    readies = {c: int(b.sig(f"coh_{c}_tx_ready").value) for c in ("go", "snp", "srsp")}
    valids = {c: int(b.sig(f"coh_{c}_tx_valid").value) for c in ("go", "snp", "srsp")}
    env.log.info(f"b: first cycle of rst, coh_*_tx_valid {valids}, coh_*_tx_ready {readies}")
    if any(readies.values()) or flags & 0x7:
        env.error(f"b: coh_*_tx_ready {readies} in the first cycle of rst with valid {valids}")
    await RisingEdge(port.clk)
    b.withdraw()
    for channel in b.queues:
        b.queues[channel].clear()
    await env.cycles(6, "b")
    await RisingEdge(port.clk)
    port.rst.value = 0
    await env.cycles(20, "b")
    resets_a = len(env.link_resets["a"])
    await env.program_windows("b")
    await env.csr_write("b", R_CTRL, CTRL_LINK_EN)
    await wait_for(env, lambda: len(env.link_resets["a"]) > resets_a, 20000, "a's peer reset")
    for side in ("a", "b"):
        await env.wait_active(side)
        env.link_state[side] = LINK_ACTIVE
    env.fuzzy["a"] = False
    env.resync_unknown()
    for side in ("a", "b"):
        for index in range(9):
            env.agent[side].send(("go", "snp", "srsp")[index % 3], fresh())
    await env.coh_drain()
    no_go_snoop_same_cycle(env)
    await env.finish()


# A GO AND A SNOOP ON A LINK THAT IS NOT ACTIVE

@cocotb.test()
async def go_snoop_one_cycle_link_down(dut):
    """A GO and a snoop presented in the same cycle while the link is DOWN, before it is enabled and
    after a written link reset, to another line and to the GO's own line. Both are taken and dropped,
    never in the same cycle, and the GO first."""
    env = await setup(dut, link_hold=None)
    track_deliveries(env)
    a = env.agent["a"]
    port = env.ports["a"]
    fresh = Lines(0x7DC00)
    seen = []

    async def present_pairs(when):
        for same in (False, True):
            await env.cycles(20)
            await RisingEdge(port.clk)
            await ReadOnly()
            line = fresh()
            go = a.send("go", line)
            snoop = a.send("snp", line if same else fresh())
            await env.cycles(20)
            go_entry = entry_of(env, "a", "go", go)
            snoop_entry = entry_of(env, "a", "snp", snoop)
            if go_entry is None or snoop_entry is None:
                env.error(f"a: {when}, the GO or the snoop was not taken on a DOWN link")
                continue
            seen.append((when, "same line" if same else "other line", go_entry.cycle, snoop_entry.cycle))
            if not go_entry.cycle < snoop_entry.cycle:
                env.error(f"a: {when}, a GO and a snoop to {'its' if same else 'another'} line presented together "
                          f"were taken at {go_entry.cycle} and {snoop_entry.cycle}, expected the GO first")

    await present_pairs("before the link is enabled")
    await env.bring_up()
    resets = len(env.link_resets["a"])
    await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET)
    env.link_state["a"] = LINK_DOWN
    await wait_for(env, lambda: len(env.link_resets["a"]) > resets, 200, "a's link reset")
    await present_pairs("after a link reset")
    env.log.info(f"GO and snoop handshake cycles (when, line, GO, snoop): {seen}")
    for side in ("a", "b"):
        await env.wait_active(side, limit=40000)
        env.link_state[side] = LINK_ACTIVE
    for index in range(6):
        a.send(("go", "snp", "srsp")[index % 3], fresh())
    await env.coh_drain()
    no_go_snoop_same_cycle(env)
    await env.finish()


# SNOOPS TAKEN WITH COH_SNP_RX HELD, BOTH SIZES

@cocotb.test()
async def snoops_taken_snp_held(dut):
    """Each side grants its SNP ingress size. With B holding coh_snp_rx, A takes exactly its SNP credits,
    the stage of two and the pool: 22 at the layout size and 74 at full size. COH_STATUS and
    COH_SNP_CREDIT show them."""
    env = await setup(dut)
    track_deliveries(env)
    await env.bring_up()
    a, b = env.agent["a"], env.agent["b"]
    fresh = Lines(0x5C000)
    snp_ingress = SNP_INGRESS[env.layout]
    pool = SNP_POOL[env.layout]
    for side in ("a", "b"):
        grants = [m for r in env.link.tx_log[side] if r.flit.ftype == codec.FT_PROT
                  for m in r.messages if m.op == codec.OP_GRANT]
        if len(grants) != 1 or grants[0]["snp"] != snp_ingress:
            env.error(f"{side}: GRANT SNP credits {[m['snp'] for m in grants]}, expected one grant of "
                      f"{snp_ingress}")
    b.hold["snp"] = True
    want = snp_ingress + STAGE + pool
    for _ in range(want + 4):
        a.send("snp", fresh())
    await env.cycles(8 * want + 400)
    taken = len(a.accepts["snp"])
    env.log.info(f"a: {taken} snoops taken with b holding coh_snp_rx")
    if taken != want:
        env.error(f"a: {taken} snoops taken with b holding coh_snp_rx, expected {want}")
    await expect_fields(env, "a", "with b holding coh_snp_rx", pool=pool, snp_credit=0)
    await expect_fields(env, "b", "with coh_snp_rx held", snp_ingress=snp_ingress)
    b.hold["snp"] = False
    await env.coh_drain()
    no_go_snoop_same_cycle(env)
    await env.cycles(200)
    await check_registers(env)
    await env.finish()


# AGENT ID OF A NEW GRANT

@cocotb.test()
async def coh_agent_id_regrant(dut):
    """The root assigns the endpoint a new agent ID at a link reset. Coherence messages from then on
    carry the new ID as source and are delivered with it, and the root's own ID is unchanged."""
    from gsl_env import R_AGENT, R_STATUS

    env = await setup(dut, watchdog=400000, link_hold=LINK_HOLD_SHORT)
    track_deliveries(env)
    await env.bring_up()
    fresh = Lines(0x5E000)
    for side in ("a", "b"):
        for index in range(6):
            env.agent[side].send(("go", "snp", "srsp")[index % 3], fresh())
    await env.coh_drain()
    old = AGENT["b"]
    new = 0x2C7
    await env.csr_write("a", R_AGENT, AGENT["a"] | new << 16)
    resets = {side: len(env.link_resets[side]) for side in ("a", "b")}
    await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET)
    env.link_state["a"] = LINK_DOWN
    await wait_for(env, lambda: all(len(env.link_resets[s]) > resets[s] for s in ("a", "b")), 20000,
                   "both link resets")
    # the environment and the model read the agent IDs from this table
    AGENT["b"] = new
    env.coh.agents["b"] = new
    try:
        for side in ("a", "b"):
            await env.wait_active(side)
            env.link_state[side] = LINK_ACTIVE
        agent_id = (await env.csr_read("b", R_STATUS)) >> 4 & 0x3FF
        if agent_id != new:
            env.error(f"b: STATUS.AGENT_ID {agent_id:#x} after the new grant, expected {new:#x}")
        mark = env.now("b")
        for side in ("a", "b"):
            for index in range(12):
                env.agent[side].send(("go", "snp", "srsp")[index % 3], fresh())
        await env.coh_drain()
        late = [m for m in env.coh.accepted["b"] if m.delivered is not None and m.cycle > mark]
        if len(late) != 12:
            env.error(f"a: {len(late)} of 12 messages from b delivered after the new grant")
        no_go_snoop_same_cycle(env)
        await env.finish(memory=False)
    finally:
        AGENT["b"] = old


# GOS IN REPLAYED AND DUPLICATE FLITS

@cocotb.test()
async def go_counts_across_replay(dut):
    """GOs and snoops to other lines back to back while B holds coh_go_rx and every flit from B to A is
    dropped for a while, so A's replay timer sends again flits that B has already taken. Every GO is
    counted once at B: no snoop is delivered while the GOs ahead of it are held, and all are delivered
    once B takes its GOs."""
    from gsl_env import R_REPLAY_TIMER

    env = await setup(dut)
    track_deliveries(env)
    await env.bring_up()
    a = env.agent["a"]
    fresh = Lines(0x5F000)
    # above the round trip and ACK_CFG.T, so it stays within the rule of the register
    await env.csr_write("a", R_REPLAY_TIMER, 300)
    before = {name: await env.csr_read(side, R_CNT[name]) for side, name in (("b", "DUP"), ("a", "REPLAY"))}
    go_tx = await env.csr_read("a", R_COH_CNT["GO_TX"])
    env.agent["b"].hold["go"] = True
    env.link.drop_when("b", lambda record: True)
    count = 12
    for _ in range(count):
        a.send("go", fresh())
        a.send("snp", fresh())
    await wait_for(env, lambda: a.pending() == 0, 2000, "the GOs and snoops to be taken")
    await env.cycles(700)
    env.link.drop_when("b", None)
    await env.cycles(300)
    early = [m for m in env.coh.accepted["a"] if m.channel == "snp" and m.delivered is not None]
    if early:
        env.error(f"b: {len(early)} snoops delivered while every GO ahead of them was held")
    env.agent["b"].hold["go"] = False
    await env.coh_drain()
    dup = await env.csr_read("b", R_CNT["DUP"]) - before["DUP"]
    replays = await env.csr_read("a", R_CNT["REPLAY"]) - before["REPLAY"]
    granted = await env.csr_read("a", R_COH_CNT["GO_TX"]) - go_tx
    env.log.info(f"b CNT_DUP +{dup}, a CNT_REPLAY +{replays}, CNT_GO_TX +{granted}")
    if not replays or not dup:
        env.error(f"the case did not replay flits that b had taken: CNT_REPLAY +{replays}, CNT_DUP +{dup}")
    if granted != count:
        env.error(f"a: CNT_GO_TX rose by {granted} for {count} GOs, replays included")
    await env.csr_write("a", R_REPLAY_TIMER, 2048)
    no_go_snoop_same_cycle(env)
    await env.cycles(200)
    await check_registers(env)
    await env.finish()
