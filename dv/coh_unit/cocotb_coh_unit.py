"""Coherence port of two coherent-attach instances: latencies, snoop and GO order, link reset."""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

SEED = int(os.environ.get("GSL_SEED", "1"))

A_CTRL = 0x008
A_AGENT = 0x00C
A_STATUS = 0x010
A_CAP1_LO = 0x01C
A_LINK_HOLD = 0x06C
A_COH_STATUS = 0x0D0
A_COH_SNP_CREDIT = 0x0D4
A_COH_REFUSE_LOG = 0x0D8
A_CNT_GO_TX = 0x160
A_CNT_SNP_HELD = 0x164
A_CNT_COH_DROP = 0x168
LS_ACTIVE = 4
AGENT_ID = {"a": 1, "b": 2}

# Figures of the specification, Slot calendar and latencies
LAT_GO_TX = 17
LAT_SRSP_TX = 17
LAT_SNP_TX = 18
LAT_RX = 10

CHANNELS = ("snp", "srsp", "go")


class Side:
    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.send = {ch: deque() for ch in CHANNELS}
        self.accepted = {ch: [] for ch in CHANNELS}  # (cycle, message)
        self.delivered = {ch: [] for ch in CHANNELS}  # (cycle, message)
        self.valid_cycles = {ch: [] for ch in CHANNELS}
        self.ready_prob = {ch: 1.0 for ch in CHANNELS}
        self.tx_sof = []
        self.rx_last = []
        self.rx_pending = False

    def sig(self, name):
        return getattr(self.dut, f"{self.name}_{name}")


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.sides = {"a": Side(dut, "a"), "b": Side(dut, "b")}
        self.errors = []

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    def drive(self):
        for side in self.sides.values():
            for ch in CHANNELS:
                queue = side.send[ch]
                valid = side.sig(f"coh_{ch}_tx_valid")
                if queue:
                    msg = queue[0]
                    valid.value = 1
                    side.sig(f"coh_{ch}_tx_agent").value = msg["agent"]
                    side.sig(f"coh_{ch}_tx_txn").value = msg["txn"]
                    side.sig(f"coh_{ch}_tx_type").value = msg["type"]
                    if ch != "srsp":
                        side.sig(f"coh_{ch}_tx_line").value = msg["line"]
                else:
                    valid.value = 0
                ready = side.sig(f"coh_{ch}_rx_ready")
                ready.value = int(self.rng.random() < side.ready_prob[ch])

    def sample(self):
        for side in self.sides.values():
            for ch in CHANNELS:
                if side.send[ch] and int(side.sig(f"coh_{ch}_tx_ready").value):
                    side.accepted[ch].append((self.cycle, side.send[ch].popleft()))
                if int(side.sig(f"coh_{ch}_rx_valid").value):
                    side.valid_cycles[ch].append(self.cycle)
                    if int(side.sig(f"coh_{ch}_rx_ready").value):
                        msg = {
                            "agent": int(side.sig(f"coh_{ch}_rx_agent").value),
                            "txn": int(side.sig(f"coh_{ch}_rx_txn").value),
                            "type": int(side.sig(f"coh_{ch}_rx_type").value),
                        }
                        if ch != "srsp":
                            msg["line"] = int(side.sig(f"coh_{ch}_rx_line").value)
                        side.delivered[ch].append((self.cycle, msg))
            if int(side.sig("tx_valid").value) and int(side.sig("tx_sof").value):
                side.tx_sof.append((self.cycle, int(side.sig("tx_type").value)))
            if int(side.sig("rx_valid").value):
                if int(side.sig("rx_sof").value):
                    side.rx_pending = True
                elif side.rx_pending:
                    side.rx_last.append(self.cycle)
                    side.rx_pending = False

    async def run(self):
        # Inputs change at the falling edge, and everything is sampled once it
        # has settled, as the next rising edge sees it.
        while True:
            await FallingEdge(self.dut.clk)
            self.drive()
            await ReadOnly()
            self.sample()
            self.cycle += 1

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def apb(self, side, addr, data=None):
        dut = self.dut
        psel = getattr(dut, f"{side}_psel")
        penable = getattr(dut, f"{side}_penable")
        await RisingEdge(dut.clk)
        psel.value = 1
        penable.value = 0
        getattr(dut, f"{side}_pwrite").value = int(data is not None)
        getattr(dut, f"{side}_paddr").value = addr
        getattr(dut, f"{side}_pwdata").value = data or 0
        await RisingEdge(dut.clk)
        penable.value = 1
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(getattr(dut, f"{side}_pready").value):
                value = int(getattr(dut, f"{side}_prdata").value)
                err = int(getattr(dut, f"{side}_pslverr").value)
                break
        await RisingEdge(dut.clk)
        psel.value = 0
        penable.value = 0
        return value, err

    async def bring_up(self):
        await self.apb("a", A_LINK_HOLD, 64)
        await self.apb("b", A_LINK_HOLD, 64)
        await self.apb("a", A_AGENT, (2 << 16) | 1)
        await self.apb("a", A_CTRL, 3)
        await self.apb("b", A_CTRL, 1)
        await self.wait_active()

    async def wait_active(self, limit=20000):
        for _ in range(limit // 50):
            states = []
            for side in "ab":
                status, _ = await self.apb(side, A_STATUS)
                states.append(status & 7)
            if states == [LS_ACTIVE, LS_ACTIVE]:
                return
            await self.cycles(40)
        raise AssertionError("link not ACTIVE")

    def check(self):
        if self.errors:
            for text in self.errors[:10]:
                self.dut._log.error(text)
            raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")


def message(rng, lines, txn):
    return {"agent": rng.randrange(1 << 10), "txn": txn, "type": rng.randrange(8),
            "line": rng.choice(lines)}


async def start(dut):
    dut.rst.value = 1
    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start(start_high=False))
    for side in "ab":
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata"):
            getattr(dut, f"{side}_{name}").value = 0
        for ch in CHANNELS:
            getattr(dut, f"{side}_coh_{ch}_tx_valid").value = 0
            getattr(dut, f"{side}_coh_{ch}_rx_ready").value = 1
    dut.link_up.value = 1
    for _ in range(8):
        await RisingEdge(dut.clk)
    dut.rst.value = 0
    bench = Bench(dut, SEED)
    cocotb.start_soon(bench.run())
    await bench.bring_up()
    return bench


def strip(msg, channel, source):
    """The message as the peer delivers it, with the sender's agent ID."""
    out = {"agent": AGENT_ID[source], "txn": msg["txn"], "type": msg["type"]}
    if channel != "srsp":
        out["line"] = msg["line"]
    return out


@cocotb.test()
async def latency(dut):
    """One message at a time on an idle link: exact transmit and receive latencies."""
    bench = await start(dut)
    a = bench.sides["a"]
    b = bench.sides["b"]
    expect = {"go": LAT_GO_TX, "srsp": LAT_SRSP_TX, "snp": LAT_SNP_TX}
    for round_index in range(6):
        for channel in CHANNELS:
            await bench.cycles(bench.rng.randrange(60, 90))
            msg = message(bench.rng, [0x123456 + round_index], 100 + round_index)
            a.send[channel].append(msg)
            while not a.accepted[channel] or a.accepted[channel][-1][1] is not msg:
                await bench.cycles(1)
            accept = a.accepted[channel][-1][0]
            count = len(b.delivered[channel])
            for _ in range(80):
                await bench.cycles(1)
                if len(b.delivered[channel]) > count:
                    break
            sofs = [c for c, t in a.tx_sof if c > accept and t == 1]
            if not sofs or sofs[0] - accept != expect[channel]:
                bench.error(f"{channel}: accept {accept}, protocol flits at {sofs[:2]}, "
                            f"expected {expect[channel]}")
                continue
            lasts = [c for c in b.rx_last if c > sofs[0]]
            valid = [c for c in b.valid_cycles[channel] if c > accept]
            if not lasts or not valid or valid[0] - lasts[0] != LAT_RX:
                bench.error(f"{channel}: last beat {lasts[:1]}, valid {valid[:1]}, expected {LAT_RX}")
            if len(b.delivered[channel]) != count + 1 or b.delivered[channel][-1][1] != strip(msg, channel, "a"):
                bench.error(f"{channel}: delivered {b.delivered[channel][count:]} for {msg}")
    bench.check()


@cocotb.test()
async def order(dut):
    """Random GOs, snoops and snoop responses both ways with slow receivers: order and exactly once."""
    bench = await start(dut)
    rng = bench.rng
    lines = [0x1000, 0x1001, 0x2002]
    for side in bench.sides.values():
        side.ready_prob = {"go": 0.3, "srsp": 0.6, "snp": 0.5}
    txn = 0
    for _ in range(1500):
        for side in bench.sides.values():
            for channel in CHANNELS:
                if len(side.send[channel]) < 3 and rng.random() < 0.25:
                    side.send[channel].append(message(rng, lines, txn))
                    txn = (txn + 1) % 4096
        await bench.cycles(1)
    for side in bench.sides.values():
        side.ready_prob = {ch: 1.0 for ch in CHANNELS}
    await bench.cycles(600)
    for tx_name, rx_name in (("a", "b"), ("b", "a")):
        tx = bench.sides[tx_name]
        rx = bench.sides[rx_name]
        for channel in CHANNELS:
            sent = [strip(m, channel, tx_name) for _, m in tx.accepted[channel]]
            got = [m for _, m in rx.delivered[channel]]
            if channel == "snp":
                sent_sorted = sorted(sent, key=lambda m: m["txn"])
                got_sorted = sorted(got, key=lambda m: m["txn"])
                if sent_sorted != got_sorted:
                    bench.error(f"{tx_name} {channel}: {len(sent)} sent, {len(got)} delivered")
            elif sent != got:
                bench.error(f"{tx_name} {channel}: {len(sent)} sent, {len(got)} delivered or out of order")
        # each snoop is delivered after every GO to its line accepted in its cycle or earlier
        go_delivered = {m["txn"]: c for c, m in rx.delivered["go"]}
        snp_delivered = {m["txn"]: c for c, m in rx.delivered["snp"]}
        for s_cycle, snoop in tx.accepted["snp"]:
            for g_cycle, go in tx.accepted["go"]:
                if g_cycle <= s_cycle and go["line"] == snoop["line"]:
                    if go_delivered.get(go["txn"], 1 << 30) >= snp_delivered.get(snoop["txn"], -1):
                        bench.error(f"{tx_name}: snoop {snoop['txn']} delivered before GO {go['txn']}")
        held, _ = await bench.apb(tx_name, A_CNT_SNP_HELD)
        gos, _ = await bench.apb(tx_name, A_CNT_GO_TX)
        if gos != len(tx.accepted["go"]):
            bench.error(f"{tx_name}: CNT_GO_TX {gos}, {len(tx.accepted['go'])} GOs")
        if held == 0:
            bench.error(f"{tx_name}: no snoop waited for a GO")
    bench.check()


@cocotb.test()
async def link_reset_drops(dut):
    """Messages held at a link reset are dropped and counted; the port works again after bring-up."""
    bench = await start(dut)
    a = bench.sides["a"]
    b = bench.sides["b"]
    b.ready_prob = {ch: 0.0 for ch in CHANNELS}
    for index in range(6):
        a.send["go"].append(message(bench.rng, [0x77], index))
        a.send["snp"].append(message(bench.rng, [0x77], 100 + index))
        a.send["srsp"].append(message(bench.rng, [0x77], 200 + index))
    await bench.cycles(300)
    await bench.apb("a", A_CTRL, 3 | 4)
    # B keeps what it holds until its own link reset, when it sees A's init flits.
    for _ in range(100):
        status, _ = await bench.apb("b", A_STATUS)
        if status & 7 != LS_ACTIVE:
            break
        await bench.cycles(10)
    else:
        bench.error("B never left ACTIVE")
    b.ready_prob = {ch: 1.0 for ch in CHANNELS}
    await bench.wait_active()
    delivered_before = {ch: len(b.delivered[ch]) for ch in CHANNELS}
    if any(delivered_before.values()):
        bench.error(f"delivered from before the link reset: {delivered_before}")
    drops_a, _ = await bench.apb("a", A_CNT_COH_DROP)
    drops_b, _ = await bench.apb("b", A_CNT_COH_DROP)
    # every accepted message sits on one side or the other at the reset
    accepted = sum(len(a.accepted[ch]) for ch in CHANNELS)
    if drops_a + drops_b != accepted:
        bench.error(f"CNT_COH_DROP {drops_a} + {drops_b}, {accepted} accepted")
    msg = message(bench.rng, [0x88], 999)
    a.send["go"].append(msg)
    await bench.cycles(100)
    if [m for _, m in b.delivered["go"]] != [strip(msg, "go", "a")]:
        bench.error(f"after bring-up: {b.delivered['go']}")
    status, _ = await bench.apb("b", A_CAP1_LO)
    if not status & 4:
        bench.error("peer capability vector 1 bit 2 clear")
    bench.check()


@cocotb.test()
async def full_rate(dut):
    """Fourteen of each kind offered at once, within credits: one GO, one SNP and one SRSP per flit."""
    bench = await start(dut)
    a = bench.sides["a"]
    b = bench.sides["b"]
    count = 14
    await bench.cycles(bench.rng.randrange(20, 40))
    first = bench.cycle
    for index in range(count):
        for channel in CHANNELS:
            line = (0x5000 if channel == "snp" else 0x4000) + index
            a.send[channel].append(message(bench.rng, [line], 300 + index))
    await bench.cycles(150)
    flits = [c for c, t in a.tx_sof if c > first and t == 1]
    for channel in CHANNELS:
        if len(b.delivered[channel]) != count:
            bench.error(f"{channel}: {len(b.delivered[channel])} of {count} delivered")
    # The first bundle has no snoop yet, which needs a cycle more, so the last snoop
    # rides alone: count + 1 flits, back to back.
    if len(flits) > count + 1:
        bench.error(f"{len(flits)} protocol flits for {count} bundles")
    elif flits and flits[-1] - flits[0] > 2 * count:
        bench.error(f"flits span {flits[-1] - flits[0]} cycles")
    bench.check()
