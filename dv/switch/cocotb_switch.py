import os
import random

import cocotb

from switch_env import SIDES, SwitchEnv

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", os.environ.get("RANDOM_SEED", "1")))


async def setup(dut, **kwargs):
    env = SwitchEnv(dut, seed=SEED, **kwargs)
    await env.start()
    await env.bring_up()
    return env


def row_beats(data):
    return [(int.from_bytes(data[:128], "little"), (1 << 128) - 1),
            (int.from_bytes(data[128:], "little"), (1 << 128) - 1)]


def beats_bytes(beats):
    return b"".join(data.to_bytes(128, "little") for data, _ in beats)


# ROUTING

@cocotb.test()
async def routing(dut):
    env = await setup(dut)
    rng = random.Random(env.rng.getrandbits(32))
    writes = []
    for index, side in enumerate(SIDES):
        for dst in SIDES:
            if dst == side:
                continue
            for k in range(4):
                raddr = 0x10000 + (SIDES.index(side) * 16 + k) * 0x100
                data = rng.randbytes(256)
                writes.append((side, dst, raddr, data, env.write(side, dst, raddr, row_beats(data), awid=k)))
    for side, dst, raddr, data, handle in writes:
        await handle.wait()
        if handle.bresp != 0:
            env.error(f"{side} -> {dst}: write {raddr:#x} BRESP {handle.bresp}")
        if env.peek(dst, raddr, 256) != data:
            env.error(f"{side} -> {dst}: row {raddr:#x} not written")
    reads = []
    for side, dst, raddr, data, _ in writes:
        reads.append((side, dst, raddr, data, env.read(side, dst, raddr, arid=rng.randrange(4))))
    for side, dst, raddr, data, handle in reads:
        await handle.wait()
        if any(resp for _, resp in handle.beats) or beats_bytes(handle.beats) != data:
            env.error(f"{side} -> {dst}: read {raddr:#x} returned other data or an error")
    await env.finish()
