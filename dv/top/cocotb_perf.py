import os
import random
from collections import Counter

import cocotb

import gsl_codec as codec
from gsl_env import Env
from gsl_traffic import Traffic

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", os.environ.get("RANDOM_SEED", "1")))

MEM_LATENCY = 200
LINK_DELAY = 40
WARM_UP = 2500
WINDOW = 6000
TARGET = 0.9


def issue_summary(env, side, channel, first, last):
    """Requests issued on m_axi in [first, last): how many met the issue latency, and why others waited."""
    met = 0
    waited = Counter()
    latencies = []
    for r_cycle, cycle, kind, latency, reasons in env.issue_log[side]:
        if kind != channel or not first <= cycle < last:
            continue
        latencies.append(latency)
        if latency == 16 and not reasons:
            met += 1
        else:
            waited[" and ".join(reasons) if reasons else "unexplained"] += 1
    return met, waited, latencies


async def completer_rate(dut, write, refused=True):
    env = Env(dut, seed=SEED, layout=0, delay=LINK_DELAY, exclusive=True, mem_latency=MEM_LATENCY,
              watchdog=200000)
    await env.start()
    await env.bring_up()
    env.link.keep_log = False
    channel = "aw" if write else "ar"
    what = "writes" if write else "reads"
    tasks = []
    for side in ("a", "b"):
        rng = random.Random(env.rng.getrandbits(32))
        mix = {} if refused else {"coherent": 0.0}
        traffic = Traffic(env, side, rng, full_rows=True, sequential=True, regions=[("rw", 1)], **mix)
        tasks.append(cocotb.start_soon(traffic.run(6000, outstanding=480, write=write)))
    await env.cycles(WARM_UP)
    first = {side: env.now(side) for side in ("a", "b")}
    await env.cycles(WINDOW)
    last = {side: env.now(side) for side in ("a", "b")}
    for task in tasks:
        task.cancel()

    rates = {}
    lines = []
    for side in ("a", "b"):
        met, waited, latencies = issue_summary(env, side, channel, first[side], last[side])
        issued = met + sum(waited.values())
        rates[side] = issued / (WINDOW / 2)
        lines.append(f"figure completer {what} at {side}: {issued} 256-byte {what} issued on m_axi in "
                     f"{WINDOW} cycles, {rates[side]:.3f} of flit bandwidth (target {TARGET}), memory "
                     f"latency {MEM_LATENCY} cycles")
        lines.append(f"figure issue latency at {side}: {met} met the 16-cycle issue latency, "
                     f"{sum(waited.values())} waited"
                     + (f" (latency {min(latencies)} to {max(latencies)})" if latencies else ""))
        for reason, count in waited.most_common():
            lines.append(f"  waited at {side}: {count} {reason}")
    for line in lines:
        env.log.info(line)
        print(line)
    with open("figures.txt", "w") as out:
        out.write("\n".join(lines) + "\n")

    await env.drain(limit=200000)
    await env.finish()
    for side, rate in rates.items():
        if rate < TARGET:
            raise AssertionError(f"{side}: completer {what} at {rate:.3f} of flit bandwidth, below {TARGET}")


@cocotb.test()
async def completer_reads(dut):
    await completer_rate(dut, write=False)


@cocotb.test()
async def completer_writes(dut):
    await completer_rate(dut, write=True)


# Without the coherent-flagged requests, which the memory build completes
# locally with SLVERR, so every request is a remote 256-byte read or write.
@cocotb.test()
async def completer_reads_remote(dut):
    await completer_rate(dut, write=False, refused=False)


@cocotb.test()
async def completer_writes_remote(dut):
    await completer_rate(dut, write=True, refused=False)


# ONE-WAY WRITES AT A LONG LINK DELAY
# 256-byte writes from a to b with the 5,000th protocol flit corrupted once,
# measured like test_top.py::test_throughput but at a chosen delay each way.
LINK_WINDOW = 20000


async def link_rate(dut, delay):
    env = Env(dut, seed=SEED, layout=0, delay=delay, watchdog=400000)
    await env.start()
    await env.bring_up()
    env.link.keep_log = False
    corrupt = {"count": 0}

    def select(record):
        if record.flit.ftype == codec.FT_PROT and not record.flit.replayed:
            corrupt["count"] += 1
            return corrupt["count"] == 5000
        return False
    env.link.corrupt_when("a", select)

    # Replay buffer occupancy of a: its new protocol flits not yet acknowledged
    # by an ack that b has sent and that has reached a.
    sent = {}
    acks = []
    loops = []
    held = {"max": 0}

    def listen(record):
        flit = record.flit
        if record.side == "b" and flit.ftype in (codec.FT_PROT, codec.FT_IDLE):
            acks.append((record.cycle + delay + 2, flit.ack))
        if record.side != "a" or flit.ftype != codec.FT_PROT or flit.replayed:
            return
        sent[flit.seq] = record.cycle
        while acks and acks[0][0] <= record.cycle:
            _, ack = acks.pop(0)
            for seq in [s for s in sent if (ack - s) % codec.SEQ_MOD < 2048]:
                loops.append(record.cycle - sent.pop(seq))
        held["max"] = max(held["max"], len(sent))
    env.link.tx_listeners.append(listen)

    rng = random.Random(env.rng.getrandbits(32))
    traffic = Traffic(env, "a", rng, full_rows=True, sequential=True, regions=[("rw", 1)])
    task = cocotb.start_soon(traffic.run(12000, outstanding=400, write=True))
    # two round trips at 200 cycles, after which the rate is steady
    await env.cycles(1000)
    start_cycle = env.now()
    start_count = env.write_pieces["a"]
    replays = len(env.lat["replay"])
    loops.clear()
    held["max"] = 0
    await env.cycles(LINK_WINDOW)
    writes = env.write_pieces["a"] - start_count
    rate = writes / (LINK_WINDOW / 2)
    loop = sum(loops) / len(loops) if loops else 0
    lines = [
        f"figure link rate: {writes} 256-byte writes in {LINK_WINDOW} cycles from cycle {start_cycle}, "
        f"{rate:.3f} of flit bandwidth (target {TARGET}), link delay {delay} cycles each way, "
        f"replays {len(env.lat['replay']) - replays}",
        f"figure replay buffer at a: at most {held['max']} flits unacknowledged, "
        f"flit start to ack back at a {loop:.0f} cycles on average",
    ]
    for line in lines:
        env.log.info(line)
        print(line)
    with open("figures.txt", "w") as out:
        out.write("\n".join(lines) + "\n")
    task.cancel()
    await env.drain()
    await env.finish()
    if rate < TARGET:
        raise AssertionError(f"sustained write rate {rate:.3f} of flit bandwidth at {delay} cycles, "
                             f"below {TARGET}")


@cocotb.test()
async def link_writes_200(dut):
    await link_rate(dut, 200)


@cocotb.test()
async def link_writes_150(dut):
    await link_rate(dut, 150)
