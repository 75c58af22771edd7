import os
import random

import cocotb

import gsl_cases
from gsl_env import Env
from gsl_traffic import Traffic

LAYOUT = int(os.environ.get("GSL_LAYOUT", "1"))


async def setup(dut, **kwargs):
    env = Env(dut, seed=gsl_cases.seed(), layout=LAYOUT, **kwargs)
    await env.start()
    return env


def short_writer(env, rng):
    return Traffic(env, "a", random.Random(rng.getrandbits(32)), regions=[("rw", 1)], narrow=0.5,
                   wrap=0.0, fixed=0.0, sparse=0.3, exclusive=0.0, coherent=0.0, max_len=1)


def peer_reader(env, rng):
    return Traffic(env, "b", random.Random(rng.getrandbits(32)), regions=[("rw", 1)], narrow=0.3,
                   wrap=0.0, fixed=0.0, exclusive=0.0, coherent=0.0, max_len=3)


async def finish_soon(env):
    await env.drain(limit=20000)
    await env.cycles(400)
    await env.finish(drain=False)


# SHORT WRITES AGAINST A STALLED PEER
# Writes of one or two beats take a staging row each. The peer's memory is
# slowed so DAT credits run out and staged rows pile up, and the peer's reads
# put response rows into the same flits when the credits come back.
@cocotb.test()
async def short_writes_steady_peer(dut):
    env = await setup(dut, watchdog=400000)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    env.req["a"].backpressure(rng, valid_gap=0.05, ready_gap=0.2)
    env.memory_backpressure("b", rng, 0.6)
    tasks = [cocotb.start_soon(short_writer(env, rng).run(1000, outstanding=48, write=True)),
             cocotb.start_soon(peer_reader(env, rng).run(300, outstanding=8, write=False))]
    for task in tasks:
        await task
    await finish_soon(env)


@cocotb.test()
async def short_writes_stalled_peer(dut):
    env = await setup(dut, watchdog=400000)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    env.req["a"].backpressure(rng, valid_gap=0.05, ready_gap=0.2)
    for level in (0.3, 0.6, 0.8, 0.5):
        env.memory_backpressure("b", rng, level)
        tasks = [cocotb.start_soon(short_writer(env, rng).run(300, outstanding=48, write=True)),
                 cocotb.start_soon(peer_reader(env, rng).run(100, outstanding=8, write=False))]
        for task in tasks:
            await task
    env.memory_backpressure("b", rng, 0.0)
    await finish_soon(env)
