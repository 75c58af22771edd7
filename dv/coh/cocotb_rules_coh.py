import os
import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import gsl_codec as codec
from cocotb_coh import setup
from cocotb_rules_xact import FormLog, atomic_beat, fill, full_row
from gsl_atomicmodel import ATOP_COMPARE, ATOP_LOAD, ATOP_STORE, ATOP_SWAP
from gsl_env import Env
from gsl_model import ST_OKAY
from gsl_traffic import Traffic

LAYOUT = int(os.environ.get("GSL_LAYOUT", "1"))


class UserLog:
    """AxUSER of every address handshake on one side's m_axi, by address."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.seen = []                  # (cycle, channel, id, addr, user)
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        port = self.env.ports[self.side]
        sig = port.sig
        while True:
            await RisingEdge(port.clk)
            await ReadOnly()
            for channel in ("aw", "ar"):
                if int(sig(f"m_axi_{channel}valid").value) and int(sig(f"m_axi_{channel}ready").value):
                    self.seen.append((self.env.now(self.side), channel, int(sig(f"m_axi_{channel}id").value),
                                      int(sig(f"m_axi_{channel}addr").value), int(sig(f"m_axi_{channel}user").value)))


@cocotb.test()
async def coherent_flag_paths(dut):
    """Coherent and plain reads, writes and atomics from A to B's coherent window. A coherent request
    goes in the long form with its coherent bit set, reaches B's m_axi with AxUSER set, and every
    atomic completes OKAY with its result."""
    env = await setup(dut, exclusive=True)
    # atomics are checked exactly here, without the coherent environment's allowance for SLVERR
    env._allowed = lambda txn, status, expected: Env._allowed(env, txn, status, expected)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    forms = FormLog(env, "a")
    users = UserLog(env, "b")
    base = 0x9C000
    fill(env, "b", base, 0x2000, rng)
    req = env.req["a"]
    cases = []
    for index in range(8):
        user = index & 1
        raddr = base + 0x100 * index
        req.write(env.remote("a", raddr), full_row(rng), awid=index % 4, user=user)
        cases.append((raddr, "aw", user, codec.OP_WR_L if user else codec.OP_WR_S))
    await env.drain()
    for index in range(8):
        user = index >> 1 & 1
        raddr = base + 0x100 * index
        req.read(env.remote("a", raddr), length=1, arid=index % 4, user=user)
        cases.append((raddr, "ar", user, codec.OP_RD_L if user else codec.OP_RD_S))
    await env.drain()
    atomics = [(ATOP_STORE | 0, 3, 0x18), (ATOP_LOAD | 6, 2, 0x84), (ATOP_SWAP, 3, 0xF8), (ATOP_COMPARE, 4, 0x40)]
    for index, (atop, size, offset) in enumerate(atomics):
        for user in (0, 1):
            raddr = base + 0x1000 + 0x100 * (2 * index + user) + offset
            if atop == ATOP_COMPARE:
                old = int.from_bytes(env.model.memory["b"].read(raddr, 8), "little")
                operand = old | rng.getrandbits(64) << 64
            else:
                operand = rng.getrandbits(8 << size)
            req.write(env.remote("a", raddr), [atomic_beat(raddr, size, operand, rng)], awid=0x40 + index,
                      size=size, atop=atop, user=user)
            await env.drain()
            cases.append((raddr, "atomic", user, codec.OP_ATOM))
    await env.cycles(100)

    for raddr, kind, user, op in cases:
        sent = [m for m in forms.rows.get(raddr >> 8, []) if m.op == op]
        if kind == "atomic":
            sent = [m for m in sent if m["addr"] == raddr]
        if len(sent) != 1 or sent[0]["coherent"] != user:
            env.error(f"a: {kind} to {raddr:#x} with AxUSER {user} went as {sent}, expected one "
                      f"{codec.OP_NAMES[op]} with coherent {user}")
        if kind == "atomic":
            seen = [(channel, flag) for _, channel, axid, addr, flag in users.seen if addr == raddr and axid >> 10]
            wanted = {"ar", "aw"}
        else:
            seen = [(channel, flag) for _, channel, axid, addr, flag in users.seen
                    if addr == raddr and channel == kind and not axid >> 10]
            wanted = {kind}
        if {channel for channel, _ in seen} != wanted or any(flag != user for _, flag in seen):
            env.error(f"b: m_axi accesses for the {kind} to {raddr:#x} with AxUSER {user}: {seen}")
    bad = [txn for txn in env.completed["a"] if txn.status != ST_OKAY]
    if bad:
        env.error(f"a: {len(bad)} requests did not complete OKAY, first {bad[0].kind} {bad[0].addr:#x} "
                  f"atop {bad[0].atop:#x} status {bad[0].status}")
    await env.finish()


LAT_COH_TX = {"go": 17, "srsp": 17, "snp": 18}
LAT_COH_RX = 10


@cocotb.test()
async def coh_latency_under_writes(dut):
    """GOs, snoops and snoop responses, 60 to 100 cycles apart, while A's flits are full of
    256-byte writes and B answers reads. Every message is sent and delivered at the figures of
    the specification, which do not depend on request traffic."""
    env = await setup(dut)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    writes = cocotb.start_soon(Traffic(env, "a", random.Random(rng.getrandbits(32)), full_rows=True,
                                       coherent=0, exclusive=0, fixed=0).run(300, outstanding=24, write=True))
    reads = cocotb.start_soon(Traffic(env, "a", random.Random(rng.getrandbits(32)), full_rows=True,
                                      coherent=0, exclusive=0, fixed=0).run(100, outstanding=8, write=False))
    await env.cycles(100)
    for index in range(24):
        channel = ("go", "snp", "srsp")[index % 3]
        env.agent["a"].send(channel, (0x9E000 + 0x100 * index) >> 6)
        await env.cycles(rng.randrange(60, 100))
    await writes
    await reads
    await env.drain()
    await env.coh_drain()
    for way, table, figures in (("send", env.coh.tx_latency, LAT_COH_TX), ("delivery", env.coh.rx_latency, None)):
        for channel, values in table.items():
            want = figures[channel] if figures else LAT_COH_RX
            seen = sorted({latency for latency, _ in values})
            env.log.info(f"{way} latency of {channel}: {len(values)} messages, {seen}")
            if not values or seen != [want]:
                env.error(f"a: {way} latency of {channel} took the values {seen}, the specification states {want}")
    await env.finish()
