import os
import itertools
import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from gsl_cohagent import (
    R_COH_CNT, R_COH_REFUSE_ADDR, R_COH_REFUSE_LOG, R_COH_SNP_CREDIT, R_COH_STATUS, SNP_INGRESS, SNP_POOL, TRACKER,
    CohEnv,
)
import gsl_codec as codec
from gsl_env import AGENT, CTRL_LINK_EN, CTRL_LINK_RESET, CTRL_ROOT, R_CNT, R_CTRL, R_ID, R_PEER_CAP1_LO
from gsl_linkmodel import PEER
from gsl_model import LINK_ACTIVE, LINK_DOWN, ST_OKAY, ST_SLVERR
from gsl_traffic import Traffic

LAYOUT = int(os.environ.get("GSL_LAYOUT", "1"))
COHERENT = int(os.environ.get("GSL_COHERENT", "1"))
COHERENT_B = int(os.environ.get("GSL_COHERENT_B", str(COHERENT)))
SEED = int(os.environ.get("COCOTB_RANDOM_SEED", os.environ.get("RANDOM_SEED", "1")))

# coherence port latencies with credits, nothing ahead and no replay
LAT_COH_TX = {"go": 17, "srsp": 17, "snp": 18}
LAT_COH_RX = 10

INGRESS = {1: 32, 0: 256}

# LINK_HOLD written at bring-up unless a case asks otherwise. It covers the round trip at
# the default wire delay and the closing init flits, and is far below the reset value of
# 1024, which the bring-up and each link reset otherwise wait out on both sides. Cases
# with rst or with checks in DOWN keep the reset value (link_hold=None).
LINK_HOLD_SHORT = 128

# atomics go to rows that the random traffic never touches
ATOMIC_BASE = 0x80000
ATOMIC_CASES = [
    (0b010000, 2, 4), (0b010001, 3, 8), (0b100000, 3, 8), (0b100111, 2, 4),
    (0b110000, 2, 4), (0b110000, 3, 8), (0b110001, 3, 4), (0b110001, 4, 8),
]


async def setup(dut, **kwargs):
    kwargs.setdefault("link_hold", LINK_HOLD_SHORT)
    env = CohEnv(dut, coherent=bool(COHERENT), coherent_b=bool(COHERENT_B), seed=SEED, layout=LAYOUT, **kwargs)
    await env.start()
    return env


def row_line(raddr):
    return (raddr >> 6) & ((1 << 48) - 1)


def full_row(rng):
    return [(rng.getrandbits(1024), (1 << 128) - 1) for _ in range(2)]


async def atomics(env, side, rng, count):
    for index in range(count):
        atop, size, operand = ATOMIC_CASES[index % len(ATOMIC_CASES)]
        raddr = ATOMIC_BASE + index * 0x100 + (rng.randrange(8) * 16 & ~(operand - 1) & 0x7F)
        env.req[side].write(env.remote(side, raddr), [(rng.getrandbits(1024), (1 << 128) - 1)],
                            awid=0x60 + index % 8, size=size, atop=atop)
        await env.cycles(rng.randrange(20, 80), side)


async def coherence_traffic(env, side, rng, count, lines, gap=(0, 12)):
    """Random snoops, snoop responses and GOs to a few lines, so that GOs and snoops meet."""
    agent = env.agent[side]
    for _ in range(count):
        roll = rng.random()
        line = rng.choice(lines)
        if roll < 0.4:
            agent.send("go", line)
        elif roll < 0.75:
            agent.send("snp", line)
        else:
            agent.send("srsp")
        if roll < 0.1:
            # a GO and a snoop to one line back to back
            agent.send("snp", line)
        while agent.pending() > 24:
            await env.cycles(4, side)
        await env.cycles(rng.randrange(*gap), side)


def credits_left(env, sender, channel):
    state = env.audit.state[sender]
    if not state["armed"]:
        return None
    return state["grant"][channel] - (state["sent"][channel] - state["returned"][channel])


async def wait_for(env, condition, limit, what, side="a"):
    for _ in range(limit // 4):
        if condition():
            return True
        await env.cycles(4, side)
    env.error(f"timed out waiting for {what}")
    return False


async def check_registers(env, settled=True):
    """Coherence registers against the model; settled means nothing is in flight. Counters restart
    at each side's last rst."""
    for side in ("a", "b"):
        peer = PEER[side]
        since = env.rst_last[side]
        cap1 = await env.csr_read(side, R_PEER_CAP1_LO)
        if not cap1 >> 2 & 1:
            env.error(f"{side}: peer capability vector 1 has no snoop channel bit")
        granted = sum(1 for m in env.coh.accepted[side]
                      if m.channel == "go" and m.packed is not None and m.packed > since)
        count = await env.csr_read(side, R_COH_CNT["GO_TX"])
        if count != granted:
            env.error(f"{side}: CNT_GO_TX {count}, but {granted} GOs were sent")
        refused = [entry for entry in env.coh_refused[side] if entry[0] > since]
        count = await env.csr_read(side, R_COH_CNT["COH_REFUSED"])
        if count != len(refused):
            env.error(f"{side}: CNT_COH_REFUSED {count}, expected {len(refused)}")
        log = await env.csr_read(side, R_COH_REFUSE_LOG)
        if refused:
            _, source, addr = refused[0]
            want = 1 << 31 | source << 16
            where = await env.csr_read(side, R_COH_REFUSE_ADDR)
            if log != want or where != (addr >> 8) & 0xFFFFFFFF:
                env.error(f"{side}: COH_REFUSE_LOG {log:#x} ADDR {where:#x}, expected {want:#x} and "
                          f"{(addr >> 8) & 0xFFFFFFFF:#x}")
        elif log >> 31:
            env.error(f"{side}: COH_REFUSE_LOG {log:#x} with no coherent request refused")
        if settled:
            status = await env.csr_read(side, R_COH_STATUS)
            credit = await env.csr_read(side, R_COH_SNP_CREDIT)
            want = SNP_INGRESS[env.layout]
            if status != 0 or credit != want:
                env.error(f"{side}: at rest COH_STATUS {status:#x}, COH_SNP_CREDIT {credit:#x}, expected 0 and "
                          f"{want:#x}")
        held = await env.csr_read(side, R_COH_CNT["SNP_HELD"])
        env.log.info(f"{side}: CNT_SNP_HELD {held}, sent to {peer}; CNT_COH_REFUSED {len(refused)}")


def report_figures(env):
    for name, (low, high, count) in env.coh_figures().items():
        env.log.info(f"figure coherence {name}: n={count} min={low} max={high}")


# MEMORY BUILD

def by_requester(env):
    """Expect each request as the requester's own build does, since the model takes one build."""
    model = env.model
    for name in ("expect_write", "expect_read"):
        original = getattr(model, name)

        def wrapped(peer, *args, original=original, **kwargs):
            model.coherent = env.side_coherent[PEER[peer]]
            try:
                return original(peer, *args, **kwargs)
            finally:
                model.coherent = env.coherent
        setattr(model, name, wrapped)
    pieces = env._piece_ends

    def piece_ends(txn):
        model.coherent = env.side_coherent[txn.side]
        try:
            return pieces(txn)
        finally:
            model.coherent = env.coherent
    env._piece_ends = piece_ends


@cocotb.test()
async def memory_build_port(dut):
    """B is the memory build, beside a coherent-attach A, and its coherence port stays idle."""
    env = await setup(dut)
    by_requester(env)
    await env.bring_up()
    side = "b"
    protocol = [r for r in env.link.tx_log[side] if r.flit.ftype == codec.FT_PROT]
    grants = [m for r in protocol[:1] for m in r.messages if m.op == codec.OP_GRANT]
    if not grants or grants[0]["snp"] != 0:
        env.error(f"{side}: GRANT of the memory build does not grant zero SNP credits")
    rng = random.Random(SEED)
    agent = env.agent[side]
    agent.backpressure(valid_gap=0.3, ready_gap=0.3)
    for index in range(40):
        agent.send(("snp", "srsp", "go")[index % 3], line=rng.getrandbits(48))
    tasks = [cocotb.start_soon(Traffic(env, s, random.Random(rng.getrandbits(32)),
                                       coherent=0.3 if s == side else 0).run(60))
             for s in ("a", "b")]
    for index in range(4):
        env.req[side].read(env.remote(side, 0x3000 + 0x100 * index), length=1, arid=3, user=1)
        env.req[side].write(env.remote(side, 0x3800 + 0x100 * index), full_row(rng), awid=3, user=1)
    for task in tasks:
        await task
    await env.drain()
    coherent = [t for t in env.completed[side] if t.user]
    if len(coherent) < 8:
        env.error(f"only {len(coherent)} AxUSER requests completed")
    for txn in coherent:
        if txn.status != ST_SLVERR:
            env.error(f"{txn.side}: AxUSER {txn.kind} {txn.addr:#x} completed with {txn.status}, not SLVERR")
    cap1 = await env.csr_read(side, R_PEER_CAP1_LO)
    if not cap1 >> 2 & 1:
        env.error(f"{side}: the memory build does not report the snoop channel of its coherent peer")
    for addr in (R_COH_STATUS, R_COH_SNP_CREDIT, R_COH_REFUSE_LOG, R_COH_REFUSE_ADDR, *R_COH_CNT.values()):
        try:
            data = await env.apb[side].read(addr, error_expected=True)
            if int.from_bytes(data, "little"):
                env.error(f"{side}: memory build reads {addr:#x} as nonzero")
        except Exception as exc:
            env.error(f"{side}: memory build register {addr:#x}: {exc}")
    if env.agent[side].pending() != 40:
        env.error(f"{side}: the memory build took coherence messages")
    refused = await env.csr_read(PEER[side], R_CNT["REFUSED"])
    env.log.info(f"{PEER[side]}: CNT_REFUSED {refused}")
    env.agent[side].queues = {c: type(q)() for c, q in env.agent[side].queues.items()}
    await env.finish()


@cocotb.test()
async def memory_build_peer(dut):
    env = await setup(dut)
    await env.bring_up()
    cap1 = await env.csr_read("a", R_PEER_CAP1_LO)
    if cap1 >> 2 & 1:
        env.error("a: a memory-build peer reports a snoop channel")
    rng = random.Random(SEED)
    agent = env.agent["a"]
    agent.backpressure(valid_gap=0.3, ready_gap=0.3)
    for index in range(30):
        agent.send(("snp", "srsp", "go")[index % 3], line=rng.getrandbits(48))
    tasks = [cocotb.start_soon(Traffic(env, side, random.Random(rng.getrandbits(32)), coherent=0).run(40))
             for side in ("a", "b")]
    for task in tasks:
        await task
    await env.drain()
    await env.coh_drain()
    dropped = await env.csr_read("a", R_COH_CNT["COH_DROP"])
    if dropped != 30 or len(env.coh.accepted["a"]) != 30:
        env.error(f"a: {len(env.coh.accepted['a'])} messages taken, CNT_COH_DROP {dropped}, expected 30 and 30")
    resets = await env.csr_read("a", R_CNT["LINK_RESET"])
    if resets:
        env.error(f"a: {resets} link resets with a memory-build peer")
    await env.finish()


# RANDOM TRAFFIC

@cocotb.test()
async def coh_random(dut):
    env = await setup(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    lines = [row_line(0x9000 + 0x40 * k) for k in range(6)]
    tasks = []
    for side in ("a", "b"):
        side_rng = random.Random(rng.getrandbits(32))
        env.agent[side].backpressure(valid_gap=0.3, ready_gap=0.4)
        env.req[side].backpressure(side_rng, valid_gap=0.2, ready_gap=0.3)
        env.memory_backpressure(side, side_rng, 0.3)
        tasks.append(cocotb.start_soon(coherence_traffic(env, side, random.Random(side_rng.getrandbits(32)),
                                                         300, lines)))
        tasks.append(cocotb.start_soon(Traffic(env, side, random.Random(side_rng.getrandbits(32)),
                                               coherent=0.3).run(120)))
        tasks.append(cocotb.start_soon(atomics(env, side, random.Random(side_rng.getrandbits(32)), 8)))
    for side in ("a", "b"):
        env.link.corrupt_random(side, 0.01)
        env.link.drop_when(side, lambda record: random.Random(record.cycle + 7).random() < 0.003
                           and record.flit.ftype != codec.FT_INIT)
    for task in tasks:
        await task
    for side in ("a", "b"):
        env.link.corrupt_random(side, 0)
        env.link.drop_when(side, None)
    await env.drain()
    await env.coh_drain()
    await env.cycles(200)
    await check_registers(env)
    await env.finish()
    report_figures(env)
    waited = sum(1 for s in ("a", "b") for m in env.coh.accepted[s] if m.waited_for_go)
    env.log.info(f"snoops delivered after an earlier GO to their line: {waited}")
    if not waited:
        raise AssertionError("no snoop met an earlier GO to its line")


# CRC ERROR ON A FLIT WITH A CREDIT UNIT AND A GO

@cocotb.test()
async def crc_go_credit(dut):
    env = await setup(dut)
    await env.bring_up()
    hits = []

    def select(record):
        flit = record.flit
        if hits or flit.ftype != codec.FT_PROT or flit.replayed or not flit.cu:
            return False
        gos = [m for m in record.messages if m.op == codec.OP_GO]
        if gos:
            hits.append((record.cycle, flit.seq, [m["txn"] for m in gos]))
            return True
        return False
    env.link.corrupt_when("a", select)
    rng = random.Random(env.rng.getrandbits(32))
    agent = env.agent["a"]
    for _ in range(200):
        agent.send("go", rng.choice([row_line(0x5000), row_line(0x5100)]))
        if rng.random() < 0.3:
            agent.send("snp", row_line(0x5000))
        await env.cycles(rng.randrange(1, 6))
        if hits and len(env.coh.accepted["a"]) > 120:
            break
    await env.coh_drain()
    await env.cycles(200)
    await check_registers(env)
    await env.finish()
    if not hits:
        raise AssertionError("no flit with a credit unit and a GO was corrupted")
    env.log.info(f"corrupted flit at cycle {hits[0][0]}, seq {hits[0][1]}, GO txns {hits[0][2]}")
    for txn in hits[0][2]:
        copies = [m for m in env.coh.accepted["a"] if m.channel == "go" and m.txn == txn]
        if len(copies) != 1 or copies[0].delivered is None:
            raise AssertionError(f"GO txn {txn:#x} from the corrupted flit was not delivered exactly once")
        if copies[0].delivered < hits[0][0]:
            raise AssertionError(f"GO txn {txn:#x} delivered before the replay")
    crc = await env.csr_read("b", R_CNT["CRC_ERR"])
    replays = await env.csr_read("a", R_CNT["REPLAY"])
    if crc != 1 or replays < 1:
        raise AssertionError(f"CNT_CRC_ERR {crc} at b, CNT_REPLAY {replays} at a")


# SNOOP BEHIND A GO WITHOUT RSP CREDITS

async def starve_rsp(env, sender, extra_lines):
    """Fill the receiver's RSP ingress with GOs it does not take, then send the GOs to extra_lines."""
    receiver = PEER[sender]
    env.agent[receiver].hold["go"] = True
    # one GO at a time, so none is left in the tracker when the credits run out
    for index in range(INGRESS[env.layout] + 8):
        if credits_left(env, sender, "rsp") == 0:
            break
        env.agent[sender].send("go", row_line(0x20000 + 0x100 * index))
        await env.cycles(40, sender)
    if credits_left(env, sender, "rsp") != 0:
        env.error(f"{sender}: RSP credits did not run out with the receiver holding coh_go_rx_ready low")
    for line in extra_lines:
        env.agent[sender].send("go", line)


@cocotb.test()
async def snoop_behind_go_no_credit(dut):
    env = await setup(dut)
    await env.bring_up()
    line_x = row_line(0x7000)
    line_y = row_line(0x7100)
    await starve_rsp(env, "a", [line_x])
    await wait_for(env, lambda: env.agent["a"].pending() == 0, 400, "GO(X) to be accepted")
    if not env.coh.accepted["a"]:
        raise AssertionError(env.errors[0])
    go_x = env.coh.accepted["a"][-1]
    snp_x = env.agent["a"].send("snp", line_x)
    snp_y = env.agent["a"].send("snp", line_y)
    # reads both ways keep the link busy meanwhile
    for side in ("a", "b"):
        for index in range(8):
            env.req[side].read(env.remote(side, 0x1000 + 0x100 * index), length=1, arid=index)
    await env.cycles(600)
    accepted = {(m.channel, m.txn): m for m in env.coh.accepted["a"]}
    sx = accepted.get(("snp", snp_x["txn"]))
    sy = accepted.get(("snp", snp_y["txn"]))
    if sx is None or sy is None:
        env.error("the snoops were not accepted while the GO waited for credits")
    else:
        if go_x.packed is not None:
            env.error(f"GO(X) packed at cycle {go_x.packed} without RSP credits")
        if sx.packed is not None:
            env.error(f"SNP(X) packed at cycle {sx.packed} while GO(X) waited in the tracker")
        if sy.packed is None:
            env.log.info("SNP(Y) to another line was not packed while GO(X) waited")
        if sy.delivered is not None:
            env.error(f"SNP(Y) delivered at cycle {sy.delivered} before the GOs packed ahead of it")
    env.agent["b"].hold["go"] = False
    await env.coh_drain()
    await env.drain()
    await env.finish()
    if go_x.delivered is None or sx.delivered is None or sx.delivered <= go_x.delivered:
        raise AssertionError(f"GO(X) delivered at {go_x.delivered}, SNP(X) at {sx.delivered}")
    env.log.info(f"GO(X) packed {go_x.packed} delivered {go_x.delivered}; SNP(X) packed {sx.packed} delivered "
                 f"{sx.delivered}; SNP(Y) packed {sy.packed} delivered {sy.delivered}")


# SNP-CHANNEL DEADLOCK

class SnoopingHome:
    """Home agent that snoops the peer's cache before it lets a coherent read of its memory complete."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.pending = {}
        self.snooped = 0
        self.answered = 0
        env.m_axi_hooks.append(self.on_m_axi)
        env.agent[side].handlers["srsp"].append(self.on_srsp)
        env.agent[PEER[side]].handlers["snp"].append(self.on_snoop_at_cache)

    def on_m_axi(self, side, cycle, channel, addr, user):
        if side != self.side or channel != "ar" or not user:
            return
        message = self.env.agent[side].send("snp", row_line(addr), ctype=1)
        self.pending[message["txn"]] = addr >> 8
        self.snooped += 1

    def on_snoop_at_cache(self, cycle, agent, txn, ctype, line, entry):
        # the cache answers at once, whatever its own reads are waiting for
        self.env.agent[PEER[self.side]].send("srsp", txn=txn, ctype=ctype)

    def on_srsp(self, cycle, agent, txn, ctype, line, entry):
        row = self.pending.pop(txn, None)
        if row is None:
            self.env.error(f"{self.side}: snoop response txn {txn:#x} matches no snoop")
            return
        self.answered += 1
        self.env.slave[self.side].read_if.release(row)


@cocotb.test()
async def snoop_deadlock_320(dut):
    env = await setup(dut, scripted=("a", "b"), watchdog=400000)
    await env.bring_up()
    homes = {side: SnoopingHome(env, side) for side in ("a", "b")}
    count = 320
    for side in ("a", "b"):
        env.agent[side].backpressure(valid_gap=0.1, ready_gap=0.2)
        for index in range(count):
            env.slave[PEER[side]].read_if.hold_rows.add((0x10000 + 0x100 * index) >> 8)
    for index in range(count):
        for side in ("a", "b"):
            env.req[side].read(env.remote(side, 0x10000 + 0x100 * index), length=1, arid=index % 16, user=1)
        if index % 8 == 7:
            await env.cycles(4)
    await env.drain(limit=300000)
    await env.finish()
    for side in ("a", "b"):
        reads = [t for t in env.completed[side] if t.kind == "read" and t.user]
        env.log.info(f"{side}: {len(reads)} coherent reads, {homes[side].snooped} snoops sent, "
                     f"{homes[side].answered} answered, REQ credits at most "
                     f"{env.audit.max_outstanding[side]['req']} outstanding")
        if len(reads) != count or any(t.status != ST_OKAY for t in reads):
            raise AssertionError(f"{side}: {len(reads)} of {count} coherent reads completed OKAY")
        if homes[side].snooped != count or homes[side].answered != count:
            raise AssertionError(f"{side}: {homes[side].snooped} snoops, {homes[side].answered} answers")


@cocotb.test()
async def ce7_snoops_req_credits(dut):
    env = await setup(dut, scripted=("a", "b"))
    await env.bring_up()
    count = 60
    rows = {side: [(0x30000 + 0x100 * index) >> 8 for index in range(count)] for side in ("a", "b")}
    for side in ("a", "b"):
        # AR stalls park the reads in REQ ingress, as the completer has a read slot for every tag of its peer
        env.slave[PEER[side]].read_if.ar_channel.set_pause_generator(itertools.repeat(True))
        for row in rows[side]:
            env.slave[PEER[side]].read_if.hold_rows.add(row)
        for index, row in enumerate(rows[side]):
            env.req[side].read(env.remote(side, row << 8), length=1, arid=index % 8, user=1)
    ok = await wait_for(env, lambda: all(credits_left(env, s, "req") == 0 for s in ("a", "b")), 6000,
                        "REQ credits to run out both ways")
    if not ok:
        await env.finish()
        return
    # each home snoops the lines of the requests parked at its m_axi
    for side in ("a", "b"):
        for row in rows[side][:8]:
            env.agent[PEER[side]].send("snp", row_line(row << 8), ctype=2)

    def answer(side):
        def handler(cycle, agent, txn, ctype, line, entry):
            env.agent[side].send("srsp", txn=txn, ctype=ctype)
        return handler

    def release(side):
        def handler(cycle, agent, txn, ctype, line, entry):
            env.slave[side].read_if.ar_channel.pause = False
            env.slave[side].read_if.ar_channel.clear_pause_generator()
            for row in rows[PEER[side]]:
                env.slave[side].read_if.release(row)
        return handler
    await env.cycles(400)
    for side in ("a", "b"):
        delivered = [m for m in env.coh.accepted[PEER[side]] if m.channel == "snp" and m.delivered is not None]
        if len(delivered) != 8:
            env.error(f"{side}: {len(delivered)} of 8 snoops delivered while REQ credits were exhausted")
        if credits_left(env, side, "req") != 0:
            env.error(f"{side}: REQ credits came back while the requests were parked")
    for side in ("a", "b"):
        env.agent[side].handlers["snp"].append(answer(side))
        env.agent[side].handlers["srsp"].append(release(side))
        for message in env.coh.accepted[PEER[side]]:
            if message.channel == "snp" and message.delivered is not None:
                env.agent[side].send("srsp", txn=message.txn, ctype=message.ctype)
    await env.drain(limit=60000)
    await env.finish()


# CE-8, SNOOP OVERTAKING A GO

@cocotb.test()
async def ce8_snoop_overtakes_go(dut):
    env = await setup(dut)
    await env.bring_up()
    line = row_line(0x7800)
    order = []
    env.agent["b"].handlers["go"].append(lambda c, a, t, ty, li, e: order.append(("go", li, c)))
    env.agent["b"].handlers["snp"].append(lambda c, a, t, ty, li, e: order.append(("snp", li, c)))
    # a GO waiting for an RSP credit, and the receiving agent slow to take GOs
    await starve_rsp(env, "a", [line])
    env.agent["a"].send("snp", line)
    await env.cycles(300)
    env.agent["b"].hold["go"] = False
    env.agent["b"].ready_gap["go"] = 0.8
    # the GO and snoop issued in one cycle count the GO as earlier
    env.agent["a"].send("go", row_line(0x7900))
    env.agent["a"].send("snp", row_line(0x7900))
    await env.coh_drain()
    await env.finish()
    for target in (line, row_line(0x7900)):
        events = [kind for kind, li, _ in order if li == target]
        if events.index("go") > events.index("snp") if "go" in events and "snp" in events else True:
            raise AssertionError(f"line {target:#x}: deliveries {events}, expected the GO first")


# GO TRACKER FULL

@cocotb.test()
async def go_tracker_full(dut):
    env = await setup(dut, watchdog=400000)
    await env.bring_up()
    tracker = TRACKER[env.layout]
    pool = SNP_POOL[env.layout]
    credits = INGRESS[env.layout]
    env.agent["b"].hold["go"] = True
    lines = [row_line(0x40000 + 0x100 * index) for index in range(credits + tracker + 16)]
    for line in lines:
        env.agent["a"].send("go", line)
    await env.cycles(credits * 4 + 800)
    accepted = len(env.agent["a"].accepts["go"])
    env.log.info(f"figure GO tracker: {accepted} GOs accepted with the receiver holding coh_go_rx_ready low "
                 f"({credits} RSP credits, {tracker} tracker entries)")
    # two more wait in B's coh_go_rx output stage, where their credits have been freed
    if accepted != credits + tracker + 2:
        env.error(f"{accepted} GOs accepted, expected {credits} RSP credits, {tracker} tracker entries and the "
                  f"output stage of two")
    peak = env.coh.tracker_peak("a", 14)
    if peak > tracker:
        env.error(f"{peak} GOs held at once, beyond the {tracker}-entry tracker")
    status = await env.csr_read("a", R_COH_STATUS)
    if status & 0x7F != tracker:
        env.error(f"a: COH_STATUS shows {status & 0x7F} tracker entries in use, expected {tracker}")
    # snoops to held lines fill the pool, and one to another line then waits for room
    held = [m.line for m in env.coh.accepted["a"] if m.channel == "go" and m.packed is None]
    for index in range(pool + 2):
        env.agent["a"].send("snp", held[index % len(held)])
    await env.cycles(200)
    taken = len(env.agent["a"].accepts["snp"])
    if taken != pool:
        env.error(f"{taken} snoops to lines with a GO in the tracker were accepted, expected the pool of {pool}")
    status = await env.csr_read("a", R_COH_STATUS)
    if status >> 8 & 0xF != pool:
        env.error(f"a: COH_STATUS shows {status >> 8 & 0xF} snoops held, expected {pool}")
    if any(m.channel == "snp" and m.packed is not None for m in env.coh.accepted["a"]):
        env.error("a snoop was packed while a GO to its line was in the tracker")
    env.agent["b"].hold["go"] = False
    await env.coh_drain(limit=40000)
    held = await env.csr_read("a", R_COH_CNT["SNP_HELD"])
    if held != pool + 2:
        env.error(f"a: CNT_SNP_HELD {held}, expected {pool + 2}")
    await env.cycles(200)
    await check_registers(env)
    await env.finish()


# RESETS

async def coherent_load(env, side, rng, lines, stop):
    agent = env.agent[side]
    while not stop["now"]:
        if agent.pending() < 8:
            roll = rng.random()
            agent.send("go" if roll < 0.5 else "snp" if roll < 0.8 else "srsp", rng.choice(lines))
        await env.cycles(rng.randrange(1, 6), side)


async def first_cycle_go(env, side, txn):
    """Offer a GO from the current cycle on; returns the cycle it was taken, if it was."""
    agent = env.agent[side]
    for channel in agent.queues:
        # a message already offered stays valid until it is taken
        agent.queues[channel].clear()
        if agent.showing[channel] is not None:
            agent.queues[channel].append(agent.showing[channel])
    message = {"dst": AGENT[PEER[side]], "txn": txn, "ctype": 5, "line": row_line(0x7F00)}
    if agent.showing["go"] is None:
        agent.show_now("go", message)
    count = len(agent.accepts["go"])
    for _ in range(200):
        await env.cycles(1, side)
        if len(agent.accepts["go"]) > count:
            return agent.accepts["go"][count]
    await RisingEdge(env.ports[side].clk)
    agent.withdraw()
    agent.queues["go"].clear()
    return None


async def watch_link_reset(env, side, limit=600):
    """Returns the link reset cycle and the cycle the GO offered right after it was taken."""
    port = env.ports[side]
    if port.link_rst is None:
        env.error(f"{side}: no link_rst inside gsl_top to time the first access after a link reset")
        return None, None
    for _ in range(limit):
        await RisingEdge(port.clk)
        await ReadOnly()
        if int(port.link_rst.value):
            if int(env.agent[side].mon.value) & 0x3F:
                env.error(f"{side}: a coherence message was taken or delivered in the link reset cycle")
            cycle = env.now(side)
            await RisingEdge(port.clk)
            taken = await first_cycle_go(env, side, 0xABC)
            return cycle, taken
    env.error(f"{side}: no link_rst pulse seen")
    return None, None


async def check_drops(env, side):
    """CNT_COH_DROP counts what the link reset found held, which the model bounds from both sides."""
    count = await env.csr_read(side, R_COH_CNT["COH_DROP"])
    peer = PEER[side]
    dropped = [m for m in env.coh.accepted[side] if m.dropped and m.packed is None]
    # a message granted in the calendar shortly before the link reset is lost uncounted
    sure = sum(1 for m in dropped if m.dropped_at is None or m.cycle < m.dropped_at - 20)
    bound = len(dropped) + sum(1 for m in env.coh.accepted[peer] if m.lossy and m.delivered is None)
    env.log.info(f"{side}: CNT_COH_DROP {count}, model bounds {sure}..{bound}")
    if not sure <= count <= bound:
        env.error(f"{side}: CNT_COH_DROP {count}, expected {sure} to {bound}")


@cocotb.test()
async def link_reset_coh(dut):
    env = await setup(dut, watchdog=400000, link_hold=None)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    lines = [row_line(0x9000 + 0x40 * k) for k in range(4)]
    stop = {"now": False}
    tasks = [cocotb.start_soon(coherent_load(env, side, random.Random(rng.getrandbits(32)), lines, stop))
             for side in ("a", "b")]
    tasks += [cocotb.start_soon(Traffic(env, side, random.Random(rng.getrandbits(32))).run(30))
              for side in ("a", "b")]
    # GOs pile up in b's RSP ingress and a's tracker, with replays in flight
    env.agent["b"].hold["go"] = True
    for side in ("a", "b"):
        env.link.corrupt_random(side, 0.02)
    await env.cycles(400)
    stop["now"] = True
    for task in tasks[:2]:
        await task
    held = sum(1 for m in env.coh.accepted["a"] if m.channel == "go" and m.packed is None)
    env.log.info(f"a: {held} GOs in the tracker at the link reset")
    env.mark_outstanding_fuzzy("a")
    env.mark_outstanding_fuzzy("b")
    watcher = cocotb.start_soon(watch_link_reset(env, "a"))
    await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET)
    env.link_state["a"] = LINK_DOWN
    reset_cycle, taken = await watcher
    for side in ("a", "b"):
        env.link.corrupt_random(side, 0)
    env.log.info(f"a: GO offered in the cycle after the link reset (cycle {reset_cycle}) taken at {taken}")
    if reset_cycle is not None and taken != reset_cycle + 1:
        env.error(f"a: the GO offered in the cycle after the link reset (cycle {reset_cycle}) was taken at "
                  f"{taken}, not at once")
    env.agent["b"].hold["go"] = False
    for task in tasks[2:]:
        await task
    await env.drain(limit=30000)
    for side in ("a", "b"):
        await env.wait_active(side)
        env.link_state[side] = LINK_ACTIVE
    env.fuzzy["a"] = False
    env.fuzzy["b"] = False
    env.resync_unknown()
    # after the link is back, every new message is delivered exactly once
    for side in ("a", "b"):
        for k in range(20):
            env.agent[side].send(("go", "snp", "srsp")[k % 3], lines[k % 4])
    await env.coh_drain()
    await check_drops(env, "a")
    await env.cycles(200)
    await check_registers(env)
    await env.finish()
    env.log.info(f"messages lost at the link reset: {len(env.coh.lost)}")


@cocotb.test()
async def rst_one_side_coh(dut):
    env = await setup(dut, watchdog=400000, link_hold=None)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    lines = [row_line(0x9000 + 0x40 * k) for k in range(4)]
    stop = {"now": False}
    tasks = [cocotb.start_soon(coherent_load(env, side, random.Random(rng.getrandbits(32)), lines, stop))
             for side in ("a", "b")]
    env.agent["a"].hold["go"] = True
    for side in ("a", "b"):
        env.link.corrupt_random(side, 0.02)
    await env.cycles(300)
    stop["now"] = True
    for task in tasks:
        await task
    for side in ("a", "b"):
        env.link.corrupt_random(side, 0)
    # rst of b alone, its local agent with it
    env.mark_outstanding_fuzzy("a")
    env.void_requester("b")
    port = env.ports["b"]
    await RisingEdge(port.clk)
    env.agent["b"].withdraw()
    for channel in env.agent["b"].queues:
        env.agent["b"].queues[channel].clear()
    port.rst.value = 1
    env.link_state["b"] = LINK_DOWN
    await env.cycles(6, "b")
    await RisingEdge(port.clk)
    port.rst.value = 0
    taken = await first_cycle_go(env, "b", 0xBCD)
    first = env.rst_last["b"] + 1
    env.log.info(f"b: GO offered from cycle {first}, the first after rst, taken at {taken}")
    if taken != first:
        env.error(f"b: the GO offered in the first cycle after rst ({first}) was taken at {taken}")
    if await env.csr_read("b", R_ID) != 0x47534C01:
        env.error("b: APB does not answer after rst")
    env.agent["a"].hold["go"] = False
    await env.program_windows("b")
    await env.csr_write("b", R_CTRL, CTRL_LINK_EN)
    for side in ("a", "b"):
        await env.wait_active(side)
        env.link_state[side] = LINK_ACTIVE
    env.fuzzy["a"] = False
    env.resync_unknown()
    for side in ("a", "b"):
        for k in range(20):
            env.agent[side].send(("go", "snp", "srsp")[k % 3], lines[k % 4])
    await env.coh_drain()
    await check_drops(env, "a")
    await env.cycles(200)
    await check_registers(env)
    await env.finish()
    env.log.info(f"messages lost at the reset: {len(env.coh.lost)}")


# LATENCIES

@cocotb.test()
async def coh_latency(dut):
    env = await setup(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    for index in range(60):
        side = ("a", "b")[index % 2]
        channel = ("snp", "srsp", "go")[index % 3]
        env.agent[side].send(channel, row_line(0x8000 + 0x100 * index))
        await env.cycles(rng.randrange(40, 90))
    await env.coh_drain()
    await env.finish()
    figures = env.coh_figures()
    report_figures(env)
    for name, (low, high, count) in figures.items():
        if low != high:
            env.error(f"coherence {name} latency varies from {low} to {high} on an idle link")
        way, channel = name.split()
        want = LAT_COH_TX[channel] if way == "tx" else LAT_COH_RX
        if low != want or high != want:
            env.error(f"coherence {name} latency {low}, the specification states {want}")
    if env.errors:
        raise AssertionError(env.errors[0])


@cocotb.test()
async def coh_full_rate(dut):
    env = await setup(dut)
    await env.bring_up()
    channels = [c for c in os.environ.get("GSL_COH_CHANNELS", "go,snp,srsp").split(",") if c]
    # within the SNP credits and the RSP credits, so only the packer sets the pace
    count = 12
    start = env.now("a")
    for index in range(count):
        for channel in channels:
            env.agent["a"].send(channel, row_line(0x8000 + 0x100 * index))
    await env.coh_drain()
    await env.finish()
    for channel in channels:
        accepts = env.agent["a"].accepts[channel]
        span = accepts[-1] - accepts[0]
        env.log.info(f"figure full rate {channel}: {count} accepted in {span} cycles from cycle {accepts[0]} "
                     f"(test start {start})")
        if span > 2 * (count - 1) + 4:
            raise AssertionError(f"{channel}: {count} messages took {span} cycles, not one per flit")


@cocotb.test()
async def dr04_snoop_behind_70_gos(dut):
    env = await setup(dut)
    await env.bring_up()
    env.agent["b"].hold["go"] = True
    line_x = row_line(0x50000 + 0x100 * 69)
    for index in range(80):
        env.agent["a"].send("go", row_line(0x50000 + 0x100 * index))
    await wait_for(env, lambda: len(env.agent["a"].accepts["go"]) == 80, 2000, "80 GOs to be accepted")
    snoop = env.agent["a"].send("snp", line_x)
    await env.cycles(400)
    entry = next((m for m in env.coh.accepted["a"] if m.channel == "snp" and m.txn == snoop["txn"]), None)
    if entry is None or entry.packed is None:
        env.error("SNP(X) behind 80 GOs within the RSP credits was not sent")
    elif entry.gos_before < 70 or entry.delivered is not None:
        env.error(f"SNP(X) counted {entry.gos_before} GOs ahead and was delivered at {entry.delivered} with "
                  f"every GO held")
    env.agent["b"].hold["go"] = False
    await env.coh_drain()
    await env.finish()
    go_x = next(m for m in env.coh.accepted["a"] if m.channel == "go" and m.line == line_x)
    if entry is None or entry.delivered is None or entry.delivered <= go_x.delivered:
        raise AssertionError(f"GO(X) delivered at {go_x.delivered}, SNP(X) at {entry and entry.delivered}")
