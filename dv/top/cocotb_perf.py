import os
import random
from collections import Counter

import cocotb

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
