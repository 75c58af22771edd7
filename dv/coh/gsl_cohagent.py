import logging
import random
import sys
from collections import deque
from pathlib import Path
from types import SimpleNamespace

from cocotb.utils import get_sim_time

HERE = Path(__file__).resolve().parent
for folder in (HERE.parent / "top", HERE.parent / "model", HERE.parent / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import gsl_codec as codec  # noqa: E402
from gsl_env import AGENT, PROBE_FLAG, RST_FLAG, Env  # noqa: E402
from gsl_linkmodel import PEER, CreditAudit  # noqa: E402
from gsl_model import ST_OKAY, ST_SLVERR, GslModel  # noqa: E402
from gsl_cohmodel import ACCEPT_ORDER, CHANNELS, GslCohModel  # noqa: E402

# coh_mon bits
TX_BIT = {"snp": 0, "srsp": 1, "go": 2}
RX_BIT = {"snp": 3, "srsp": 4, "go": 5}
ANY_HANDSHAKE = 0x3F
ANY_CONTROL = 1 << 6
ANY_PAYLOAD = 1 << 7
COH_SHIFT = 27                  # coh_mon within the monitor vector

TRACKER = {1: 16, 0: 64}
SNP_POOL = {1: 4, 0: 8}
SNP_INGRESS = {1: 16, 0: 64}

# coherent build registers
R_COH_STATUS = 0x0D0
R_COH_SNP_CREDIT = 0x0D4
R_COH_REFUSE_LOG = 0x0D8
R_COH_REFUSE_ADDR = 0x0DC
R_COH_CNT = {"GO_TX": 0x160, "SNP_HELD": 0x164, "COH_DROP": 0x168, "COH_REFUSED": 0x16C}

# order of coherence messages within one flit
FLIT_ORDER = {codec.OP_GO: 0, codec.OP_SNP: 1, codec.OP_SRSP: 2}


class CohPort:
    """The local coherent agent's side of one instance's coherence port."""

    def __init__(self, env, side, rng):
        self.env = env
        self.side = side
        self.rng = rng
        self.sig = env.ports[side].sig
        self.mon = self.sig("coh_mon")
        self.queues = {c: deque() for c in CHANNELS}
        self.showing = {c: None for c in CHANNELS}
        self.valid_gap = {c: 0.0 for c in CHANNELS}
        self.ready_gap = {c: 0.0 for c in CHANNELS}
        self.hold = {c: False for c in CHANNELS}
        self.ready = {c: None for c in CHANNELS}
        self.valid = {c: 0 for c in CHANNELS}
        self.handlers = {c: [] for c in CHANNELS}
        self.accepts = {c: [] for c in CHANNELS}
        self.next_txn = {c: 0 for c in CHANNELS}
        self.stopped = False
        self.blocked = False

    def idle_inputs(self):
        for channel in CHANNELS:
            self.sig(f"coh_{channel}_tx_valid").value = 0
            for name in ("agent", "txn", "type"):
                self.sig(f"coh_{channel}_tx_{name}").value = 0
            if channel != "srsp":
                self.sig(f"coh_{channel}_tx_line").value = 0
            self.sig(f"coh_{channel}_rx_ready").value = 0

    def send(self, channel, line=0, ctype=None, txn=None, dst=None):
        if txn is None:
            txn = self.next_txn[channel]
            self.next_txn[channel] = (txn + 1) % (1 << 12)
        if ctype is None:
            ctype = self.rng.randrange(8)
        dst = AGENT[PEER[self.side]] if dst is None else dst
        message = {"dst": dst, "txn": txn, "ctype": ctype, "line": line if channel != "srsp" else 0}
        self.queues[channel].append(message)
        return message

    def pending(self):
        return sum(len(q) for q in self.queues.values())

    def backpressure(self, valid_gap=0.0, ready_gap=0.0):
        for channel in CHANNELS:
            self.valid_gap[channel] = valid_gap
            self.ready_gap[channel] = ready_gap

    # DRIVE, AFTER THE EDGE

    def drive(self):
        sig = self.sig
        for channel in CHANNELS:
            queue = self.queues[channel]
            prefix = f"coh_{channel}_tx_"
            if self.showing[channel] is None:
                if queue and not self.stopped and self.rng.random() >= self.valid_gap[channel]:
                    shown = queue[0]
                    sig(prefix + "agent").value = shown["dst"]
                    sig(prefix + "txn").value = shown["txn"]
                    sig(prefix + "type").value = shown["ctype"]
                    if channel != "srsp":
                        sig(prefix + "line").value = shown["line"]
                    sig(prefix + "valid").value = 1
                    self.showing[channel] = shown
                    self.valid[channel] = 1
                elif self.valid[channel]:
                    sig(prefix + "valid").value = 0
                    self.valid[channel] = 0
            ready = int(not self.hold[channel] and not self.blocked
                        and self.rng.random() >= self.ready_gap[channel])
            if ready != self.ready[channel]:
                sig(f"coh_{channel}_rx_ready").value = ready
                self.ready[channel] = ready

    def show_now(self, channel, message):
        """Put a message on the channel in the current cycle, ahead of the queue."""
        prefix = f"coh_{channel}_tx_"
        self.sig(prefix + "agent").value = message["dst"]
        self.sig(prefix + "txn").value = message["txn"]
        self.sig(prefix + "type").value = message["ctype"]
        if channel != "srsp":
            self.sig(prefix + "line").value = message["line"]
        self.sig(prefix + "valid").value = 1
        self.queues[channel].appendleft(message)
        self.showing[channel] = message
        self.valid[channel] = 1

    def withdraw(self):
        """Drop every valid, as a local agent in reset does."""
        for channel in CHANNELS:
            self.sig(f"coh_{channel}_tx_valid").value = 0
            self.showing[channel] = None
            self.valid[channel] = 0

    # SAMPLE, IN THE SETTLED CYCLE

    def sample(self, flags, cycle):
        sig = self.sig
        model = self.env.coh
        for channel in ACCEPT_ORDER:
            if flags >> TX_BIT[channel] & 1:
                shown = self.showing[channel]
                self.showing[channel] = None
                if shown is None or not self.queues[channel]:
                    self.env.error(f"{self.side}: coh_{channel}_tx handshake with no valid driven, cycle {cycle}")
                    continue
                self.queues[channel].popleft()
                self.accepts[channel].append(cycle)
                if model is not None:
                    model.accept(self.side, channel, cycle, shown["dst"], shown["txn"], shown["ctype"],
                                 shown["line"], time=get_sim_time("step"),
                                 active=self.env.coh_state[self.side] != "down"
                                 and self.env.peer_snoop[self.side])
        for channel in CHANNELS:
            if flags >> RX_BIT[channel] & 1:
                prefix = f"coh_{channel}_rx_"
                agent = int(sig(prefix + "agent").value)
                txn = int(sig(prefix + "txn").value)
                ctype = int(sig(prefix + "type").value)
                line = int(sig(prefix + "line").value) if channel != "srsp" else 0
                entry = None
                if model is not None:
                    entry = model.delivered(self.side, channel, cycle, agent, txn, ctype, line,
                                            time=get_sim_time("step"))
                for handler in self.handlers[channel]:
                    handler(cycle, agent, txn, ctype, line, entry)


class CohEnv(Env):
    """The pair environment with the coherence ports driven by agent models and checked against the
    coherence reference model."""

    def __init__(self, dut, coherent=True, coherent_b=None, **kwargs):
        super().__init__(dut, **kwargs)
        self.coherent = coherent
        coherent_b = coherent if coherent_b is None else coherent_b
        self.side_coherent = {"a": coherent, "b": coherent_b}
        # a side sends coherence messages only to a peer with a snoop channel
        self.peer_snoop = {"a": coherent_b, "b": coherent}
        self.model = GslModel(coherent=coherent)
        self.link.tx_listeners.remove(self.audit.on_tx)
        self.link.rx_listeners.remove(self.audit.on_rx)
        self.audit = CreditAudit(self.link, coherent=coherent)
        self.coh = GslCohModel(dict(AGENT), TRACKER[self.layout]) if coherent else None
        self.agent = {}
        self.atomic_slverr = 0
        self.atomic_okay = 0
        self.m_axi_hooks = []
        self.link_reset_hooks = []
        self.coh_in_reset = {"a": 0, "b": 0}
        self.coh_state = {"a": "down", "b": "down"}
        self.rst_last = {"a": 0, "b": 0}
        self.coh_refused = {"a": [], "b": []}
        self.link.tx_listeners.append(self._coh_tx)
        self.link.rx_listeners.append(self._coh_rx)

    async def start(self, reset_cycles=8):
        for side in ("a", "b"):
            for name in (f"cocotb.tb_pair_coh.{side}_s_axi", f"cocotb.tb_pair_coh.{side}_m_axi"):
                logging.getLogger(name).setLevel(logging.WARNING)
        for side in ("a", "b"):
            self.agent[side] = CohPort(self, side, random.Random(self.rng.getrandbits(32)))
            self.agent[side].idle_inputs()
        await super().start(reset_cycles)
        # the coherence port joins the cycle loop from the next edge of each side on
        self.cycle_hooks = SimpleNamespace(since=get_sim_time("step"), drive=self._coh_drive,
                                           sample=self._coh_sample)

    def _coh_drive(self, side):
        self.agent[side].drive()

    def _coh_sample(self, side, cycle, mon_flags):
        agent = self.agent[side]
        if mon_flags & PROBE_FLAG:
            flags = mon_flags >> COH_SHIFT & 0xFF
        else:
            value = agent.mon.value
            if value.is_resolvable:
                flags = int(value)
            else:
                # Only a netlist in four-state simulation gets here. Its payload fields may be
                # unknown while no valid is high, so that top bit is taken as zero in the
                # coherent build. Every other flag must be known.
                text = str(value)
                if not set(text[1:]) <= {"0", "1"} or not self.side_coherent[side]:
                    self.error(f"{side}: coherence port flags {text} unknown at cycle {cycle}")
                    return
                flags = int(text[1:], 2)
        if mon_flags & RST_FLAG:
            self.rst_last[side] = cycle
            self.coh_in_reset[side] += 1
            if self.coh_in_reset[side] > 1 and flags & ANY_CONTROL:
                self.error(f"{side}: a coherence port ready or valid is high in cycle "
                           f"{self.coh_in_reset[side]} of rst")
        else:
            if self.coh_in_reset[side]:
                # entries dropped during rst may pulse the free probe, and the counts start at zero
                for name in self.free_log[side]:
                    self.free_log[side][name].clear()
                    self.free_total[side][name] = 0
                self.free_fresh[side] = True
            self.coh_in_reset[side] = 0
        if not self.side_coherent[side]:
            if flags & (ANY_CONTROL | ANY_PAYLOAD | ANY_HANDSHAKE):
                self.error(f"{side}: memory build drives its coherence port ({flags:#04x}) at cycle {cycle}")
            return
        if flags & ANY_HANDSHAKE:
            agent.sample(flags, cycle)

    # WIRE MONITOR

    def _coh_tx(self, record):
        flit = record.flit
        if flit.ftype != codec.FT_PROT or flit.replayed:
            return
        ops = [m.op for m in record.messages if m.op in codec.COHERENCE]
        if ops and self.coherent:
            for op in set(ops):
                if ops.count(op) > 1:
                    self.error(f"{record.side}: flit at cycle {record.cycle} carries {ops.count(op)} "
                               f"{codec.OP_NAMES[op]} messages")
            ranks = [FLIT_ORDER[op] for op in ops]
            if ranks != sorted(ranks):
                self.error(f"{record.side}: flit at cycle {record.cycle} has its coherence messages in the order "
                           f"{[codec.OP_NAMES[op] for op in ops]}, not GO, SNP, SRSP")
        for message in record.messages:
            if message.op in codec.COHERENCE:
                if not self.side_coherent[record.side] or not self.peer_snoop[record.side]:
                    self.error(f"{record.side}: memory build sends {codec.OP_NAMES[message.op]} at cycle "
                               f"{record.cycle}")
                elif not message["zero_ok"]:
                    self.error(f"{record.side}: {codec.OP_NAMES[message.op]} at cycle {record.cycle} has nonzero "
                               f"unused bits")
                else:
                    self.coh.packed(record.side, record.cycle, message, AGENT[record.side])

    def _coh_rx(self, record):
        if not record.accepted or self.coh is None:
            return
        for message in record.messages:
            if message.op in codec.COHERENCE:
                self.coh.arrived(record.side, record.cycle, message)

    # HOOKS

    def _m_axi_start(self, side, cycle, channel):
        super()._m_axi_start(side, cycle, channel)
        if self.m_axi_hooks:
            read = self.ports[side].read
            prefix = "m_axi_aw" if channel == "aw" else "m_axi_ar"
            addr = read(prefix + "addr")
            user = read(prefix + "user")
            for hook in self.m_axi_hooks:
                hook(side, cycle, channel, addr, user)

    def _link_rst(self, side, cycle):
        super()._link_rst(side, cycle)
        # a link reset clears the replay buffer, so a NAK taken just before it starts no replay
        self.nak_pending[side] = []
        self.coh_state[side] = "down"
        if self.coh is not None:
            self.coh.link_reset(side, time=get_sim_time("step"), cycle=cycle)
        for hook in self.link_reset_hooks:
            hook(side, cycle)

    def _credit_unit(self, side, record):
        # A flit whose beat 0 was on pcs_tx at a link reset is finished with the counts from before
        # it, so it must not set the base for the counts that start again at zero.
        resets = self.link_resets[side]
        if resets and record.cycle <= resets[-1]:
            return
        super()._credit_unit(side, record)

    async def wait_active(self, side, limit=20000):
        waited = await super().wait_active(side, limit)
        self.coh_state[side] = "active"
        return waited

    def _arrived(self, side, cycle, message):
        super()._arrived(side, cycle, message)
        if message.op == codec.OP_ATOM or not message["coherent"]:
            return
        kind = "read" if message.op in (codec.OP_RD_S, codec.OP_RD_L) else "write"
        window = self.model.lookup(side, message["addr"] >> 8)
        if window is not None and window.noncoh and {"read": window.r, "write": window.w}[kind]:
            self.coh_refused[side].append((cycle, message["src"], message["addr"]))

    # ATOMICS

    def _allowed(self, txn, status, expected):
        if txn.atop and status == ST_SLVERR and expected == ST_OKAY:
            self.atomic_slverr += 1
        if txn.atop and status == expected == ST_OKAY:
            self.atomic_okay += 1
        return super()._allowed(txn, status, expected)

    # END OF TEST

    async def coh_drain(self, limit=20000):
        start = self.now()
        while self.now() - start < limit:
            busy = any(self.agent[s].pending() for s in ("a", "b"))
            if not busy and (self.coh is None or self.coh.outstanding() == 0):
                return True
            await self.cycles(16)
        self.error(f"coherence traffic did not drain within {limit} cycles: "
                   f"{self.coh.outstanding() if self.coh else 0} messages outstanding, "
                   f"{[self.agent[s].pending() for s in ('a', 'b')]} not accepted")
        return False

    async def finish(self, drain=True, memory=True, balanced=True):
        if drain and self.coh is not None:
            await self.coh_drain()
        if self.coh is not None:
            for text in self.coh.finish()[:20]:
                self.errors.append(f"coherence: {text}")
            self.log.info(f"coherence counts {dict(self.coh.counts)}, lost at link resets {len(self.coh.lost)}")
        if self.atomic_slverr or self.atomic_okay:
            self.log.info(f"atomics: {self.atomic_okay} OKAY, {self.atomic_slverr} SLVERR")
        await super().finish(drain=drain, memory=memory, balanced=balanced)

    def coh_figures(self):
        figures = {}
        if self.coh is None:
            return figures
        for way, table in (("tx", self.coh.tx_latency), ("rx", self.coh.rx_latency)):
            for channel, values in table.items():
                if values:
                    cycles = [v for v, _ in values]
                    figures[f"{way} {channel}"] = (min(cycles), max(cycles), len(cycles))
        return figures
