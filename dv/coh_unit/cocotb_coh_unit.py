"""Coherence port of two coherent-attach instances: latencies, snoop and GO order, link reset."""

import os
import random

import cocotb

import gsl_codec as codec
from cocotb_coh import LINK_HOLD_SHORT
from gsl_cohagent import R_COH_CNT, CohEnv
from gsl_cohmodel import OPCODE
from gsl_env import AGENT, CTRL_LINK_EN, CTRL_LINK_RESET, CTRL_ROOT, R_CTRL, R_PEER_CAP1_LO, R_STATUS
from gsl_model import LINK_ACTIVE, LINK_DOWN

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", os.environ.get("RANDOM_SEED", "1")))
LAYOUT = int(os.environ.get("GSL_LAYOUT", "1"))

# Figures of the specification, Slot calendar and latencies
LAT_TX = {"go": 17, "srsp": 17, "snp": 18}
LAT_RX = 10

CHANNELS = ("snp", "srsp", "go")
LS_ACTIVE = 4


class Bench:
    """Own record of what each port took and delivered, and of the flits on both wires."""

    def __init__(self, env):
        self.env = env
        self.rng = random.Random(SEED)
        self.sent = {side: {ch: [] for ch in CHANNELS} for side in "ab"}
        self.delivered = {side: {ch: [] for ch in CHANNELS} for side in "ab"}  # (cycle, message)
        self.tx_flits = {"a": [], "b": []}  # (cycle, record) of protocol flits on pcs_tx
        self.rx_flits = {"a": [], "b": []}  # (cycle, record) of flits taken from pcs_rx
        env.link.tx_listeners.append(self._on_tx)
        env.link.rx_listeners.append(self._on_rx)
        for side in "ab":
            for ch in CHANNELS:
                env.agent[side].handlers[ch].append(self._deliver(side, ch))

    def _on_tx(self, record):
        if record.flit.ftype == codec.FT_PROT and not record.flit.replayed:
            self.tx_flits[record.side].append((record.cycle, record))

    def _on_rx(self, record):
        if record.accepted:
            self.rx_flits[record.side].append((record.cycle, record))

    def _deliver(self, side, channel):
        def handler(cycle, agent, txn, ctype, line, entry):
            message = {"agent": agent, "txn": txn, "type": ctype}
            if channel != "srsp":
                message["line"] = line
            self.delivered[side][channel].append((cycle, message))
        return handler

    def send(self, side, channel, message):
        self.sent[side][channel].append(message)
        self.env.agent[side].send(channel, line=message.get("line", 0), ctype=message["type"],
                                  txn=message["txn"], dst=message["agent"])

    def accepted(self, side, channel):
        """(cycle, message) of each taken message; the agent takes its queue in order."""
        cycles = self.env.agent[side].accepts[channel]
        return list(zip(cycles, self.sent[side][channel]))

    def ready(self, side, probability):
        for ch in CHANNELS:
            self.env.agent[side].ready_gap[ch] = 1.0 - probability[ch]

    def error(self, text):
        self.env.error(text)

    async def check(self):
        # Fail on the port checks before the drain at the end, which waits long for a lost message.
        if self.env.errors:
            raise AssertionError(f"{len(self.env.errors)} errors, first: {self.env.errors[0]}")
        await self.env.finish()


def message(rng, lines, txn):
    return {"agent": rng.randrange(1 << 10), "txn": txn, "type": rng.randrange(8),
            "line": rng.choice(lines)}


def carries(record, channel, msg):
    return any(m.op == OPCODE[channel] and m["txn"] == msg["txn"] for m in record.messages)


def strip(msg, channel, source):
    """The message as the peer delivers it, with the sender's agent ID."""
    out = {"agent": AGENT[source], "txn": msg["txn"], "type": msg["type"]}
    if channel != "srsp":
        out["line"] = msg["line"]
    return out


async def start(dut):
    env = CohEnv(dut, seed=SEED, layout=LAYOUT, link_hold=LINK_HOLD_SHORT)
    await env.start()
    bench = Bench(env)
    await env.bring_up(fill=False)
    return env, bench


@cocotb.test()
async def latency(dut):
    """One message at a time on an idle link: exact transmit and receive latencies."""
    env, bench = await start(dut)
    a = env.agent["a"]
    for round_index in range(6):
        for channel in CHANNELS:
            await env.cycles(bench.rng.randrange(60, 90))
            msg = message(bench.rng, [0x123456 + round_index], 100 + round_index)
            count = len(a.accepts[channel])
            bench.send("a", channel, msg)
            while len(a.accepts[channel]) == count:
                await env.cycles(1)
            accept = a.accepts[channel][-1]
            delivered = len(bench.delivered["b"][channel])
            for _ in range(80):
                await env.cycles(1)
                if len(bench.delivered["b"][channel]) > delivered:
                    break
            flits = [(c, r) for c, r in bench.tx_flits["a"] if c > accept and carries(r, channel, msg)]
            if not flits or flits[0][0] - accept != LAT_TX[channel]:
                bench.error(f"{channel}: accept {accept}, sent in the flit at {[c for c, _ in flits[:1]]}, "
                            f"expected {LAT_TX[channel]} cycles later")
                continue
            lasts = [c for c, r in bench.rx_flits["b"] if r.tx is flits[0][1]]
            got = bench.delivered["b"][channel][delivered:]
            if not lasts or not got or got[0][0] - lasts[0] != LAT_RX:
                bench.error(f"{channel}: last beat {lasts[:1]}, valid {[c for c, _ in got[:1]]}, expected {LAT_RX}")
            if [m for _, m in got] != [strip(msg, channel, "a")]:
                bench.error(f"{channel}: delivered {got} for {msg}")
    await bench.check()


@cocotb.test()
async def order(dut):
    """Random GOs, snoops and snoop responses both ways with slow receivers: order and exactly once."""
    env, bench = await start(dut)
    rng = bench.rng
    lines = [0x1000, 0x1001, 0x2002]
    for side in "ab":
        bench.ready(side, {"go": 0.3, "srsp": 0.6, "snp": 0.5})
    txn = 0
    for _ in range(1500):
        for side in "ab":
            for channel in CHANNELS:
                if len(env.agent[side].queues[channel]) < 3 and rng.random() < 0.25:
                    bench.send(side, channel, message(rng, lines, txn))
                    txn = (txn + 1) % 4096
        await env.cycles(1)
    for side in "ab":
        bench.ready(side, {ch: 1.0 for ch in CHANNELS})
    await env.cycles(600)
    for tx_name, rx_name in (("a", "b"), ("b", "a")):
        for channel in CHANNELS:
            sent = [strip(m, channel, tx_name) for _, m in bench.accepted(tx_name, channel)]
            got = [m for _, m in bench.delivered[rx_name][channel]]
            if channel == "snp":
                if sorted(sent, key=lambda m: m["txn"]) != sorted(got, key=lambda m: m["txn"]):
                    bench.error(f"{tx_name} {channel}: {len(sent)} sent, {len(got)} delivered")
            elif sent != got:
                bench.error(f"{tx_name} {channel}: {len(sent)} sent, {len(got)} delivered or out of order")
        # each snoop is delivered after every GO to its line accepted in its cycle or earlier
        go_delivered = {m["txn"]: c for c, m in bench.delivered[rx_name]["go"]}
        snp_delivered = {m["txn"]: c for c, m in bench.delivered[rx_name]["snp"]}
        gos = bench.accepted(tx_name, "go")
        for s_cycle, snoop in bench.accepted(tx_name, "snp"):
            for g_cycle, go in gos:
                if g_cycle <= s_cycle and go["line"] == snoop["line"]:
                    if go_delivered.get(go["txn"], 1 << 30) >= snp_delivered.get(snoop["txn"], -1):
                        bench.error(f"{tx_name}: snoop {snoop['txn']} delivered before GO {go['txn']}")
        held = await env.csr_read(tx_name, R_COH_CNT["SNP_HELD"])
        count = await env.csr_read(tx_name, R_COH_CNT["GO_TX"])
        if count != len(gos):
            bench.error(f"{tx_name}: CNT_GO_TX {count}, {len(gos)} GOs")
        if held == 0:
            bench.error(f"{tx_name}: no snoop waited for a GO")
    await bench.check()


@cocotb.test()
async def link_reset_drops(dut):
    """Messages held at a link reset are dropped and counted; the port works again after bring-up."""
    env, bench = await start(dut)
    for ch in CHANNELS:
        env.agent["b"].hold[ch] = True
    for index in range(6):
        bench.send("a", "go", message(bench.rng, [0x77], index))
        bench.send("a", "snp", message(bench.rng, [0x77], 100 + index))
        bench.send("a", "srsp", message(bench.rng, [0x77], 200 + index))
    await env.cycles(300)
    env.mark_outstanding_fuzzy("a")
    env.mark_outstanding_fuzzy("b")
    await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_LINK_RESET)
    env.link_state["a"] = LINK_DOWN
    # B keeps what it holds until its own link reset, when it sees A's init flits.
    for _ in range(100):
        if await env.csr_read("b", R_STATUS) & 7 != LS_ACTIVE:
            break
        await env.cycles(10)
    else:
        bench.error("B never left ACTIVE")
    env.link_state["b"] = LINK_DOWN
    for ch in CHANNELS:
        env.agent["b"].hold[ch] = False
    for side in "ab":
        await env.wait_active(side)
        env.link_state[side] = LINK_ACTIVE
    env.fuzzy["a"] = False
    env.fuzzy["b"] = False
    delivered_before = {ch: len(bench.delivered["b"][ch]) for ch in CHANNELS}
    if any(delivered_before.values()):
        bench.error(f"delivered from before the link reset: {delivered_before}")
    drops_a = await env.csr_read("a", R_COH_CNT["COH_DROP"])
    drops_b = await env.csr_read("b", R_COH_CNT["COH_DROP"])
    # every accepted message sits on one side or the other at the reset
    accepted = sum(len(env.agent["a"].accepts[ch]) for ch in CHANNELS)
    if drops_a + drops_b != accepted:
        bench.error(f"CNT_COH_DROP {drops_a} + {drops_b}, {accepted} accepted")
    msg = message(bench.rng, [0x88], 999)
    bench.send("a", "go", msg)
    await env.cycles(100)
    if [m for _, m in bench.delivered["b"]["go"]] != [strip(msg, "go", "a")]:
        bench.error(f"after bring-up: {bench.delivered['b']['go']}")
    if not await env.csr_read("b", R_PEER_CAP1_LO) & 4:
        bench.error("peer capability vector 1 bit 2 clear")
    await bench.check()


@cocotb.test()
async def full_rate(dut):
    """Fourteen of each kind offered at once, within credits: one GO, one SNP and one SRSP per flit."""
    env, bench = await start(dut)
    count = 14
    await env.cycles(bench.rng.randrange(20, 40))
    first = env.now("a")
    for index in range(count):
        for channel in CHANNELS:
            line = (0x5000 if channel == "snp" else 0x4000) + index
            bench.send("a", channel, message(bench.rng, [line], 300 + index))
    await env.cycles(150)
    flits = [c for c, _ in bench.tx_flits["a"] if c > first]
    for channel in CHANNELS:
        if len(bench.delivered["b"][channel]) != count:
            bench.error(f"{channel}: {len(bench.delivered['b'][channel])} of {count} delivered")
    # The first bundle has no snoop yet, which needs a cycle more, so the last snoop
    # rides alone: count + 1 flits, back to back.
    if len(flits) > count + 1:
        bench.error(f"{len(flits)} protocol flits for {count} bundles")
    elif flits and flits[-1] - flits[0] > 2 * count:
        bench.error(f"flits span {flits[-1] - flits[0]} cycles")
    await bench.check()
