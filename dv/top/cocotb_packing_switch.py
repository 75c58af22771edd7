import os
import random

import cocotb

import gsl_cases
import gsl_codec as codec
from gsl_atomicmodel import ATOP_LOAD, ATOP_STORE
from gsl_packmodel import FlitWalker, PackCoverage, class_pairs, mix_key, possible_mixes, spread, spread_target, \
    walk
from switch_env import SIDES, SwitchEnv
from switch_model import ENDPOINT, SWITCH


ROWS = 48                       # rows each requester owns at each completer
READ_ONLY = 0x200000            # rows nobody writes, for reads and zero-operand atomics


def row_beats(data):
    return [(int.from_bytes(data[:128], "little"), (1 << 128) - 1),
            (int.from_bytes(data[128:], "little"), (1 << 128) - 1)]


def beats_bytes(beats):
    return b"".join(data.to_bytes(128, "little") for data, _ in beats)


class EndpointWatch:
    """Lays out the flits each endpoint accepts from the switch, whose packer fills flits to the caps."""

    def __init__(self, env, spread_seed=None):
        self.env = env
        self.state = {side: (None, 0) for side in SIDES}
        self.cover = {side: PackCoverage() for side in SIDES}
        self.errors = []
        self.moved = 0
        for side in SIDES:
            link = env.switch.ports[side].link
            link.rx_listeners.append(lambda record, side=side: self.on_rx(side, record))
            if spread_seed is not None:
                walker = FlitWalker()
                rng = random.Random(spread_seed + SIDES.index(side))
                link.mutate_when(SWITCH, lambda record, w=walker, r=rng: self.mutate(w, r, record))

    def mutate(self, walker, rng, record):
        flit = record.flit
        if flit.ftype != codec.FT_PROT:
            return None
        layout = walker.layout(flit)
        changed = spread(flit, layout, rng, spread_target(rng.randrange(1 << 16)))
        self.moved += changed is not None
        return changed

    def on_rx(self, side, record):
        if record.side != ENDPOINT or not record.accepted:
            return
        open_op, owed = self.state[side]
        try:
            layout, open_op, owed = walk(record.flit, open_op, owed)
        except codec.ProtocolError as exc:
            self.errors.append(f"{side}: {exc}")
            return
        self.state[side] = (open_op, owed)
        self.cover[side].add(layout)

    def report(self):
        seen = set()
        for side in SIDES:
            for line in self.cover[side].summary():
                self.env.log.info(f"{side} received {line}")
            seen |= {mix_key(mix) for mix in self.cover[side].mixes}
        possible = possible_mixes()
        return len(seen & possible), len(possible), max(self.cover[s].richest() for s in SIDES)


async def traffic(env, side, rng, rounds, expect, problems):
    """Writes, reads and zero-operand atomics from one side to both others, on eight IDs at once."""
    others = [s for s in SIDES if s != side]
    handles = []
    written = {dst: 0 for dst in others}
    atomic_ids = {}
    for index in range(rounds):
        dst = others[index % 2]
        base = 0x100000 + SIDES.index(side) * 0x10000
        roll = rng.random()
        if roll < 0.35:
            # every row is written once, so its final value does not depend on the order of writes
            raddr = base + written[dst] * 256
            written[dst] += 1
            data = rng.randbytes(256)
            handles.append(("write", dst, raddr, data, env.write(side, dst, raddr, row_beats(data),
                                                                 awid=rng.randrange(8))))
            expect[(dst, raddr)] = data
        elif roll < 0.75:
            raddr = READ_ONLY + rng.randrange(ROWS) * 256
            handles.append(("read", dst, raddr, None, env.read(side, dst, raddr, arid=rng.randrange(8))))
        else:
            # AtomicLoad or AtomicStore ADD of zero returns the row value and leaves it unchanged
            raddr = READ_ONLY + rng.randrange(ROWS) * 256 + rng.randrange(32) * 8
            atop = rng.choice([ATOP_LOAD, ATOP_STORE])
            axid = 0x40 + index % 64
            if axid in atomic_ids:
                # an atomic's ID must not be in use by another transaction
                await atomic_ids[axid].wait()
            atomic_ids[axid] = env.write(side, dst, raddr, [(0, 0xFF << (raddr % 128))], awid=axid, size=3,
                                         atop=atop)
            handles.append(("atomic", dst, raddr, atop, atomic_ids[axid]))
        if rng.random() < 0.4:
            await env.cycles(1)
    for kind, dst, raddr, extra, handle in handles:
        await handle.wait()
        if kind == "write" and handle.bresp:
            problems.append(f"{side} -> {dst}: write {raddr:#x} BRESP {handle.bresp}")
        elif kind == "read":
            want = env.model.memory[dst].read(raddr, 256)
            if any(resp for _, resp in handle.beats) or beats_bytes(handle.beats) != want:
                problems.append(f"{side} -> {dst}: read {raddr:#x} returned other data or an error")
        elif kind == "atomic":
            if handle.bresp:
                problems.append(f"{side} -> {dst}: atomic {raddr:#x} BRESP {handle.bresp}")
            if extra == ATOP_LOAD:
                data, resp = handle.beats[0]
                got = data >> (8 * (raddr % 128)) & (1 << 64) - 1
                want = int.from_bytes(env.model.memory[dst].read(raddr, 8), "little")
                if resp or got != want:
                    problems.append(f"{side} -> {dst}: atomic load {raddr:#x} returned {got:#x}, memory holds "
                                    f"{want:#x}")


@cocotb.test()
async def unpack_switch_mix(dut):
    env = SwitchEnv(dut, seed=gsl_cases.seed(), mem_latency=8, watchdog=300000)
    await env.start()
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    for side in SIDES:
        env.fill(side, READ_ONLY, rng.randbytes(256 * ROWS))
    watch = EndpointWatch(env, spread_seed=gsl_cases.seed() * 7)
    expect = {}
    problems = []
    tasks = [cocotb.start_soon(traffic(env, side, random.Random(rng.getrandbits(32)), 1200, expect, problems))
             for side in SIDES]
    for task in tasks:
        await task
    for (dst, raddr), data in expect.items():
        if env.peek(dst, raddr, 256) != data:
            problems.append(f"{dst}: row {raddr:#x} does not hold the last write")
    seen, possible, richest = watch.report()
    pairs = {pair for pair in class_pairs()
             if any(pair <= mix_key(mix) for side in SIDES for mix in watch.cover[side].mixes)}
    env.log.info(f"endpoints received {seen} of {possible} class mixes, {len(pairs)} class pairs, richest "
                 f"{richest} classes besides the credit unit; flits spread {watch.moved}")
    for text in problems[:20] + watch.errors[:20]:
        env.error(text)
    if richest < 5:
        env.error(f"no endpoint received a flit of more than {richest} classes besides the credit unit")
    for channel, count in (("rsp", 4), ("req", 3)):
        if not any(watch.cover[side].headers.get((channel, count)) for side in SIDES):
            env.error(f"no endpoint received a flit that starts {count} {channel.upper()} headers")
    await env.finish()
