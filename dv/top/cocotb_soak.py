import os
import random
import re
from collections import defaultdict
from types import SimpleNamespace

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import gsl_codec as codec
import gsl_env
from cocotb_coh import LAT_COH_RX, LAT_COH_TX, coherent_load, row_line
from cocotb_coh_mixed import stall_ports
from cocotb_packing import AtomicTraffic, ReadMix, ReorderRam, gated
from cocotb_top import AtomicIds, atomic_beat, atomic_errors, first_cycle_read, first_cycle_write, start_serial
from gsl_atomicmodel import ATOP_COMPARE, every_atomic
from gsl_cohagent import CohEnv, TRACKER
from gsl_cohmodel import GslCohModelOwnReset
from gsl_env import (
    AGENT, CTRL_LINK_EN, CTRL_LINK_RESET, CTRL_ROOT, LAT_WRITE, MAP, R_ACK_CFG, R_AGENT, R_CNT, R_CNT_ATOM, R_CTRL,
    R_ERR_COR_STATUS, R_ERR_UNCOR_STATUS, R_FIRST_ERR, R_LINK_HOLD, R_NAK_TIMER, R_REPLAY_TIMER, R_RESET_QUAR,
    R_RESP_LIFETIME, R_STATUS, R_TAG_TIMEOUT, T_REPLAY, Env,
)
from gsl_linkmodel import PEER
from gsl_model import LINK_ACTIVE, LINK_DOWN, ST_OKAY, ST_SLVERR, lanes_mask, split_pieces, worst
from gsl_traffic import Traffic

LAYOUT = int(os.environ.get("GSL_LAYOUT", "1"))
COHERENT = int(os.environ.get("GSL_COHERENT", "0"))
SEED = int(os.environ.get("COCOTB_RANDOM_SEED", os.environ.get("RANDOM_SEED", "1")))
EPOCHS = int(os.environ.get("GSL_SOAK_EPOCHS", "10"))
# a comma list of epoch kinds replaces the random choice, for replaying one case
KINDS = [k for k in os.environ.get("GSL_SOAK_KINDS", "").split(",") if k]

EPOCH_WEIGHTS = [("mixed", 4), ("race", 2), ("link_reset", 2), ("rst", 1), ("timeout", 1), ("exhaust", 1)]

# rows that only the race epochs use, in the part of rw that the random bursts never reach
HOT_BASE = 0x40000
HOT_ROWS = 6
COLD_BASE = 0x41000
# rows read by the timeout epochs, which the memory answers late
SLOW_BASE = 0x50000
SLOW_ROWS = 16
# first-cycle accesses after a reset
FIRST_READ = 0x60000
FIRST_WRITE = 0x60800
FIRST_ID = 0x77
# Tags outstanding at a link reset stay out of use for RESET_QUAR x 256 cycles, 524,288 at reset,
# which stalls a requester that had every tag out. Both are cut so that a run goes on, keeping
# RESET_QUAR above the peer's RESP_LIFETIME plus one and the lifetime above the slow reads of the
# timeout epoch.
RESP_LIFETIME = 40
RESET_QUAR = 48
# An epoch fails when no burst completes for EPOCH_STALL cycles or when it runs past EPOCH_LIMIT. Losses of
# a few percent at a long delay keep the replay buffer in recovery most of the time, which slows an epoch
# several times over without stopping it.
EPOCH_LIMIT = int(os.environ.get("GSL_SOAK_EPOCH_LIMIT", "400000"))
EPOCH_STALL = 30000
# A fifth of the epochs other than timeout run at this wire delay, about the full-size replay loop, with a
# quarter of the traffic, as the layout size's 32-flit replay buffer then allows about one flit in 30 cycles.
LONG_DELAY = 400
LONG_SCALE = 0.25
# cycles of a round trip beyond twice the wire delay (calendar, receive check, ack), generously
ROUND_TRIP_EXTRA = 150
# pcs_rx gaps and the elastic buffer stretch the round trip under load, so those epochs keep long timers
STRETCH = 2048
RESET_TIMERS = {"REPLAY_TIMER": 2048, "NAK_TIMER": 1024, "ACK_CFG": 0x2008, "LINK_HOLD": 1024}
TIMER_REGS = {"REPLAY_TIMER": R_REPLAY_TIMER, "NAK_TIMER": R_NAK_TIMER, "ACK_CFG": R_ACK_CFG,
              "LINK_HOLD": R_LINK_HOLD}
LINES = [row_line(0xA000 + 0x40 * k) for k in range(6)]
R_TSYNC_CFG = 0x068
R_CNT_TSYNC_DONE = 0x150
TSYNC_EN = 1 << 10
# exchanges every 2^10 cycles keep MGT messages in the mix and exceed the round trip at the long delay
TSYNC_K = 10


class SoakEnv(CohEnv):
    """The coherence pair environment with atomics scored exactly, as the memory has an exclusive monitor,
    and every response checked against the completions of its own pieces on the wire."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.open_tags = {"a": {}, "b": {}}         # tag -> piece record, at the requester
        self.quarantine_end = {"a": {}, "b": {}}    # tag -> first cycle it may be used after a link reset
        self.served = {"a": {}, "b": {}}            # tag -> (op, refusal status), at the completer
        self.tally = {side: defaultdict(int) for side in ("a", "b")}
        self.timeouts_allowed = False
        self.link.tx_listeners.append(self._completer_tx)
        self.link.rx_listeners.append(self._tag_rx)

    def _allowed(self, txn, status, expected):
        return Env._allowed(self, txn, status, expected)

    # PIECES AND TAGS

    # The testbench learns that a link is ACTIVE again only by polling STATUS, so a request taken in
    # between is scored as refused while the design may still send it. Its pieces are therefore
    # awaited on the wire too.
    def _piece_ends(self, txn):
        ends = super()._piece_ends(txn)
        if ends or not txn.fuzzy or txn.link_state == LINK_ACTIVE:
            return ends
        raddr = txn.addr & ((1 << 54) - 1)
        if self.model.local_status(txn.burst, txn.user, LINK_ACTIVE, txn.atop, txn.size, txn.length,
                                   raddr) is not None:
            return ends
        if txn.atop:
            return {0: raddr >> 8}
        return {piece.beats[-1].index: piece.row
                for piece in split_pieces(raddr, txn.length, txn.size, txn.burst)}

    def _axi_monitor(self, side, cycle, flags):
        super()._axi_monitor(side, cycle, flags)
        if not flags >> 4 & 1:
            return
        txn = self.recent_reads[side][-1]
        if txn.fuzzy and not txn.expect.remote:
            active = self.model.expect_read(PEER[side], txn.axid, txn.addr & ((1 << 54) - 1), txn.length, txn.size,
                                            txn.burst, txn.user, LINK_ACTIVE)
            for piece in active.pieces:
                self.lat_pending[side].append([cycle, "read", piece.row, False, txn])

    def _finish(self, txn, what):
        super()._finish(txn, what)
        if txn.done:
            # pieces of a burst that completed locally are never sent
            pending = self.lat_pending[txn.side]
            pending[:] = [entry for entry in pending if entry[4] is not txn]

    def _piece_sent(self, side, record, message, entry):
        txn = entry[4]
        tag = message["tag"]
        cycle = record.cycle
        row = message["addr"] >> 8
        if tag in self.open_tags[side]:
            old = self.open_tags[side][tag]
            self.error(f"{side}: tag {tag:#x} sent at cycle {cycle} for {txn.kind} {txn.addr:#x} while still "
                       f"outstanding for {old.txn.kind} {old.txn.addr:#x} (sent at cycle {old.cycle})")
        free_from = self.quarantine_end[side].pop(tag, None)
        if free_from is not None and cycle - LAT_WRITE < free_from - 8:
            self.error(f"{side}: tag {tag:#x} sent at cycle {cycle}, within RESET_QUAR of the link reset "
                       f"(free from cycle {free_from})")
        for other in self.lat_pending[side]:
            if other[1] == entry[1] and other[2] == entry[2] and other[4] is not txn:
                # two pieces of one row and kind wait, so which tag went to which is not known
                txn.tags_unsure = True
                other[4].tags_unsure = True
        piece = SimpleNamespace(txn=txn, tag=tag, row=row, cycle=cycle, status=None, op=None, done=None)
        txn.__dict__.setdefault("sent", []).append(piece)
        self.open_tags[side][tag] = piece
        self.checks["pieces_sent"] += 1

    def _tag_rx(self, record):
        side = record.side
        for message in record.messages:
            if message.op in codec.REQUESTS:
                self._served(side, message)
            if message.op not in codec.COMPLETIONS:
                continue
            piece = self.open_tags[side].pop(message["tag"], None)
            if piece is None:
                self.error(f"{side}: {message} received at cycle {record.cycle} for a tag with no piece outstanding")
                continue
            piece.status = message["status"]
            piece.op = message.op
            piece.done = record.cycle
            txn = piece.txn
            atomic = getattr(txn.expect, "atomic", None) if txn.expect is not None else None
            if piece.status != ST_OKAY:
                want = codec.OP_CPL
            elif txn.kind == "read":
                want = codec.OP_CPL_D
            elif atomic is not None and atomic.returns:
                want = codec.OP_CPL_A
            else:
                want = codec.OP_CPL
            if message.op != want:
                self.error(f"{side}: {message} answers a {txn.kind} of {txn.addr:#x} (atop {txn.atop:#x}), "
                           f"expected {codec.OP_NAMES[want]}")

    def _served(self, side, message):
        """A request taken by this side's completer, with the status the window table gives it."""
        kind = "atomic" if message.op == codec.OP_ATOM else "read" if message.op in codec.READS else "write"
        refusal = self.model.completer_status(side, message["addr"] >> 8, kind, bool(message["coherent"]))
        if refusal != ST_OKAY:
            self.tally[side]["refused"] += 1
        self.served[side][message["tag"]] = (message.op, refusal)

    def _completer_tx(self, record):
        side = record.side
        flit = record.flit
        if flit.ftype != codec.FT_PROT or flit.replayed:
            return
        resets = self.link_resets[side]
        for message in record.messages:
            if message.op not in codec.COMPLETIONS:
                continue
            served = self.served[side].pop(message["tag"], None)
            if served is None:
                if not resets or record.cycle > resets[-1] + 4:
                    self.error(f"{side}: {message} sent at cycle {record.cycle} answers no request taken")
                continue
            op, refusal = served
            if op == codec.OP_ATOM:
                if message["status"] == ST_OKAY:
                    self.tally[side]["atom_done"] += 1
                elif refusal == ST_OKAY:
                    self.tally[side]["atom_err"] += 1

    def _link_rst(self, side, cycle):
        super()._link_rst(side, cycle)
        free_from = cycle + RESET_QUAR * 256
        for tag in self.open_tags[side]:
            self.quarantine_end[side].setdefault(tag, free_from)
        self.open_tags[side].clear()
        self.served[side].clear()

    def _rst_seen(self, side):
        super()._rst_seen(side)
        self.quarantine_end[side].clear()

    def _piece_status(self, txn, index, cycle, what):
        """The status a response must carry for piece index, or None when it cannot be told."""
        if getattr(txn, "tags_unsure", False):
            return None
        sent = getattr(txn, "sent", [])
        if index >= len(sent):
            if not txn.fuzzy:
                self.error(f"{txn.side}: {what} of {txn.kind} {txn.addr:#x} id {txn.axid:#x} (cycle {txn.cycle}) "
                           f"at cycle {cycle} before piece {index} was sent")
            return ST_SLVERR
        piece = sent[index]
        if piece.row != txn.expect.pieces[index].row:
            return None
        if piece.done is None or piece.done >= cycle:
            if not (txn.fuzzy or self.timeouts_allowed):
                self.error(f"{txn.side}: {what} of {txn.kind} {txn.addr:#x} id {txn.axid:#x} (cycle {txn.cycle}) "
                           f"at cycle {cycle} before the completion of piece {index} (tag {piece.tag:#x})")
            return ST_SLVERR
        return piece.status

    def _b_seen(self, side, cycle, bid, bresp):
        queue = self.b_expect[side][bid]
        txn = queue[0] if queue else None
        if txn is not None and txn.expect is not None and txn.expect.remote:
            statuses = [self._piece_status(txn, k, cycle, "B") for k in range(len(txn.expect.pieces))]
            if None not in statuses:
                want = worst(statuses)
                self.checks["b_pieces"] += 1
                if bresp != want and not (txn.fuzzy and bresp in (ST_SLVERR, worst([want, ST_SLVERR]))):
                    self.error(f"{side}: write {txn.addr:#x} id {bid:#x} (AW cycle {txn.cycle}): BRESP {bresp}, "
                               f"its pieces completed with {statuses}")
        super()._b_seen(side, cycle, bid, bresp)

    def _r_seen(self, side, cycle, rid, rdata, rresp, rlast):
        queue = self.r_expect[side][rid]
        txn = queue[0] if queue else None
        if txn is not None and txn.expect is not None and txn.expect.remote:
            if txn.kind == "write":
                index = 0
            else:
                if not hasattr(txn, "beat_piece"):
                    txn.beat_piece = {beat.index: k for k, piece in enumerate(txn.expect.pieces)
                                      for beat in piece.beats}
                    txn.piece_resp = {}
                index = txn.beat_piece.get(txn.rbeats)
            if index is not None:
                want = self._piece_status(txn, index, cycle, "R")
                if txn.kind == "read":
                    # every beat of one piece carries that piece's status
                    first = txn.piece_resp.setdefault(index, rresp)
                    if first != rresp:
                        self.error(f"{side}: read {txn.addr:#x} id {rid:#x}: beat {txn.rbeats} of piece {index} "
                                   f"has RRESP {rresp}, an earlier beat of the piece had {first}")
                if want is not None:
                    self.checks["r_pieces"] += 1
                    if rresp != want and not (txn.fuzzy and rresp == ST_SLVERR):
                        self.error(f"{side}: {txn.kind} {txn.addr:#x} id {rid:#x} (cycle {txn.cycle}) R beat "
                                   f"{txn.rbeats} at cycle {cycle}: RRESP {rresp}, piece {index} completed with "
                                   f"{want}")
        if txn is not None and txn.kind == "read" and txn.fuzzy and not txn.expect.remote and rresp == ST_OKAY:
            self._fuzzy_read_data(txn, rdata)
        super()._r_seen(side, cycle, rid, rdata, rresp, rlast)

    def _fuzzy_read_data(self, txn, rdata):
        """A read taken around a link reset that still went over the link returns the memory's data."""
        peer = PEER[txn.side]
        if not hasattr(txn, "active"):
            txn.active = self.model.expect_read(peer, txn.axid, txn.addr & ((1 << 54) - 1), txn.length, txn.size,
                                                txn.burst, txn.user, LINK_ACTIVE)
        if any(piece.row in self.unknown_rows[peer] for piece in txn.active.pieces):
            return
        data, lanes, status = txn.active.beats[txn.rbeats]
        self.checks["fuzzy_read_data"] += 1
        if status == ST_OKAY and (rdata ^ data) & lanes_mask(lanes):
            self.error(f"{txn.side}: read {txn.addr:#x} id {txn.axid:#x} beat {txn.rbeats} (AR cycle {txn.cycle}), "
                       f"taken around a link reset, returned OKAY with data that differs from memory")


class Soak:
    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.gate = {"a": False, "b": False}
        self.faults = {"a": (0.0, 0.0, 0.0), "b": (0.0, 0.0, 0.0)}
        self.rx_gap = 0.0
        self.coh_stop = {"now": True}
        self.coh_tasks = []
        self.backpressure = {}
        self.fault_rng = random.Random(rng.getrandbits(32))
        self.log = env.log
        self.base_delay = env.link.dirs["a"].delay
        self.delay = self.base_delay
        self.scale = 1.0
        self.max_len = None
        self.timers = dict(RESET_TIMERS)
        self.info = {}

    # KNOBS

    def pick_knobs(self, quiet_link=False, no_drops=False):
        env = self.env
        rng = self.rng
        knobs = {}
        for side in ("a", "b"):
            valid_gap = rng.choice([0.0, 0.0, 0.1, 0.3])
            ready_gap = rng.choice([0.0, 0.2, 0.5])
            memory_gap = rng.choice([0.0, 0.0, 0.1, 0.3])
            fail = rng.choice([0.0, 0.1, 0.3])
            spread = rng.choice([1, 1, 40, 300])
            corrupt = 0.0 if quiet_link else rng.choice([0.0, 0.0, 0.003, 0.01, 0.03])
            err = 0.0 if quiet_link else rng.choice([0.0, 0.0, 0.002, 0.01])
            drop = 0.0 if quiet_link or no_drops else rng.choice([0.0, 0.0, 0.002, 0.01])
            knobs[side] = dict(valid_gap=valid_gap, ready_gap=ready_gap, memory_gap=memory_gap, fail=fail,
                               spread=spread, corrupt=corrupt, err=err, drop=drop)
            self.backpressure[side] = (valid_gap, ready_gap)
            env.req[side].backpressure(random.Random(rng.getrandbits(32)), valid_gap=valid_gap, ready_gap=ready_gap)
            env.memory_backpressure(side, None, memory_gap)
            ram = env.slave[side]
            ram.fail_rate = fail
            ram.spread = spread
            self.faults[side] = (corrupt, err, drop)
        if not env.link.dirs["a"].elastic_depth:
            self.rx_gap = rng.choice([0.0, 0.0, 0.1, 0.25])
            knobs["rx_gap"] = self.rx_gap
        self.apply_faults()
        return knobs

    def apply_faults(self, on=True):
        env = self.env
        frng = self.fault_rng
        for side in ("a", "b"):
            corrupt, err, drop = self.faults[side] if on else (0.0, 0.0, 0.0)
            env.link.corrupt_random(side, corrupt)
            env.link.err_when(side, (lambda record, p=err: (frng.random() < p) * frng.choice((1, 2)))
                              if err else None)
            env.link.drop_when(side, (lambda record, p=drop: record.flit.ftype != codec.FT_INIT
                                      and frng.random() < p) if drop else None)
        if not on:
            self.rx_gap = 0.0

    async def knobs(self, long_delay=True, **kwargs):
        """Faults, backpressure, the wire delay and the link timers of one epoch."""
        knobs = self.pick_knobs(**kwargs)
        knobs["link"] = await self.pick_link(long_delay)
        return knobs

    async def pick_link(self, long_delay=True):
        env = self.env
        rng = self.rng
        # Beats launched after a cut in delay queue behind those already on the wire and then arrive back to
        # back, which would overflow the elastic buffer, so runs with one keep their delay.
        long_delay = long_delay and not env.link.dirs["a"].elastic_depth
        delay = LONG_DELAY if long_delay and rng.random() < 0.2 else self.base_delay
        for side in ("a", "b"):
            env.link.set_delay(side, delay)
        self.scale = LONG_SCALE if delay == LONG_DELAY else 1.0
        self.max_len = 15 if delay == LONG_DELAY else None
        self.delay = delay
        self.timers = dict(RESET_TIMERS) if rng.random() < 0.3 else self.choose_timers()
        env.link_hold = self.timers["LINK_HOLD"]
        for side in ("a", "b"):
            await self.program_timers(side)
        return dict(delay=delay, **self.timers)

    def choose_timers(self, ack_floor=0):
        """Timers from the round trip up; REPLAY_TIMER also covers an ACK_CFG.T of ack_floor."""
        rng = self.rng
        round_trip = 2 * self.delay + ROUND_TRIP_EXTRA
        spare = STRETCH if self.rx_gap or self.env.link.dirs["a"].elastic_depth else 0
        ack_n = rng.choice([0, 1, 8, 8, 32])
        ack_t = rng.choice([1, 32, 32, 100])
        return {
            "REPLAY_TIMER": min(0xFFFF, round_trip + max(ack_t, ack_floor) + spare + rng.choice([100, 400, 2048])),
            "NAK_TIMER": min(0xFFFF, round_trip + spare + rng.choice([100, 400, 1024])),
            "ACK_CFG": ack_n | ack_t << 8,
            "LINK_HOLD": round_trip + 64 + rng.choice([0, 300, 1000]),
        }

    async def retime(self, rng):
        """REPLAY_TIMER and then ACK_CFG written again under traffic, so the timer covers the old and the new
        ACK_CFG.T at every moment. NAK_TIMER is left alone, as lowering it during a discard is a known issue."""
        env = self.env
        await env.cycles(rng.randrange(100, 3000))
        timers = self.choose_timers(ack_floor=self.timers["ACK_CFG"] >> 8)
        self.timers.update(REPLAY_TIMER=timers["REPLAY_TIMER"], ACK_CFG=timers["ACK_CFG"])
        self.log.info(f"cycle {env.now()}: REPLAY_TIMER {timers['REPLAY_TIMER']}, ACK_CFG {timers['ACK_CFG']:#x} "
                      f"written under traffic")
        for name in ("REPLAY_TIMER", "ACK_CFG"):
            for side in ("a", "b"):
                await env.csr_write(side, TIMER_REGS[name], timers[name])

    async def program_timers(self, side):
        for name, value in self.timers.items():
            await self.env.csr_write(side, TIMER_REGS[name], value)

    async def time_sync(self, rng, stop):
        """Time-sync exchanges of the endpoint while the epoch's traffic runs."""
        env = self.env
        config = TSYNC_K | rng.choice([0, 1]) << 5
        before = await env.csr_read("b", R_CNT_TSYNC_DONE)
        await env.csr_write("b", R_TSYNC_CFG, config | TSYNC_EN)
        while not stop["now"]:
            await env.cycles(64)
        await env.csr_write("b", R_TSYNC_CFG, config)
        # an exchange still on the wire would leave its MGT credit out at rest
        await env.cycles(2 * self.delay + 600)
        done = (await env.csr_read("b", R_CNT_TSYNC_DONE) - before) % (1 << 32)
        self.log.info(f"time sync: {done} exchanges completed under traffic")

    def count(self, count):
        return max(4, int(count * self.scale))

    def install_rx_gaps(self):
        deliver = self.env.link.next_rx
        rng = random.Random(self.rng.getrandbits(32))

        def gappy(side, cycle, time):
            if self.rx_gap and rng.random() < self.rx_gap:
                return None
            return deliver(side, cycle, time)
        self.env.link.next_rx = gappy

    def quiet(self):
        env = self.env
        self.apply_faults(on=False)
        for side in ("a", "b"):
            env.req[side].backpressure(self.rng, 0.0, 0.0)
            env.memory_backpressure(side, None, 0.0)
            env.slave[side].fail_rate = 0.0

    # GENERATORS

    def side_traffic(self, side, count, atomics=True):
        env = self.env
        rng = random.Random(self.rng.getrandbits(32))
        tasks = []
        size_mix = rng.choice([(0.1, 0.1, 0.1), (0.3, 0.15, 0.3), (0.7, 0.3, 0.6)])
        count = self.count(count)
        max_len = rng.choice([3, 15, 63, 255])
        if self.max_len is not None:
            max_len = min(max_len, self.max_len)
        bursts = gated(Traffic(env, side, random.Random(rng.getrandbits(32)), narrow=size_mix[0], wrap=size_mix[1],
                               sparse=size_mix[2], max_len=max_len), self.gate)
        tasks.append(cocotb.start_soon(bursts.run(count, outstanding=rng.choice([4, 12, 24]))))
        rows = gated(Traffic(env, side, random.Random(rng.getrandbits(32)), full_rows=True, regions=[("rw", 1)]),
                     self.gate)
        tasks.append(cocotb.start_soon(rows.run(count // 2, outstanding=rng.choice([4, 16, 32]))))
        if atomics:
            atoms = AtomicTraffic(env, side, random.Random(rng.getrandbits(32)))
            tasks.append(cocotb.start_soon(atoms.run(count // 3, gap=rng.choice([4, 24, 80]), gate=self.gate)))
        return tasks

    def start_coherence(self):
        env = self.env
        if not COHERENT:
            return
        self.coh_stop = {"now": False}
        for side in ("a", "b"):
            rng = random.Random(self.rng.getrandbits(32))
            gap = rng.choice([0.0, 0.3])
            env.agent[side].backpressure(valid_gap=gap, ready_gap=rng.choice([0.0, 0.3, 0.5]))
            self.coh_tasks.append(cocotb.start_soon(coherent_load(env, side, rng, LINES, self.coh_stop)))
            if rng.random() < 0.3:
                self.coh_tasks.append(cocotb.start_soon(stall_ports(env, side, random.Random(rng.getrandbits(32)),
                                                                    self.coh_stop)))

    async def stop_coherence(self):
        env = self.env
        if not COHERENT:
            return
        self.coh_stop["now"] = True
        for task in self.coh_tasks:
            await task
        self.coh_tasks = []
        for side in ("a", "b"):
            for channel in env.agent[side].hold:
                env.agent[side].hold[channel] = False
        await wait_until(env, lambda: all(env.agent[s].pending() == 0 for s in ("a", "b")), 4000,
                         "the coherence agents to hand over their messages")

    async def settle(self, limit=150000):
        env = self.env
        self.apply_faults(on=False)
        await self.stop_coherence()
        await env.drain(limit=limit)
        if COHERENT:
            await env.coh_drain(limit=40000)
        await env.cycles(300)

    # RESETS

    async def hold_requester(self, side):
        """Stop new bursts from side and wait until its s_axi sources are idle."""
        env = self.env
        self.gate[side] = True
        await wait_until(env, env.req[side].idle, 20000, f"{side}'s s_axi sources to go idle", side)

    async def wait_back(self, side, peer_resets):
        """The side that was reset comes back; its peer first takes its own link reset."""
        env = self.env
        peer = PEER[side]
        await wait_until(env, lambda: len(env.link_resets[peer]) > peer_resets, 40000,
                         f"{peer} to take the peer's link reset", peer)
        for name in (side, peer, side):
            await env.wait_active(name, limit=60000)
        for name in ("a", "b"):
            env.link_state[name] = LINK_ACTIVE
            env.fuzzy[name] = False

    async def after_reset(self):
        env = self.env
        await wait_until(env, lambda: not fuzzy_outstanding(env), 150000,
                         "requests from around the reset to complete")
        env.resync_unknown()

    async def first_cycle_accesses(self, side, start):
        """A read and a write offered from the current cycle on; returns both handshake cycles."""
        env = self.env
        rng = random.Random(self.rng.getrandbits(32))
        writer = cocotb.start_soon(first_cycle_write(env, side, FIRST_WRITE, FIRST_ID, rng))
        read_cycle, _ = await first_cycle_read(env, side, FIRST_READ, FIRST_ID)
        write_cycle = await writer
        return read_cycle, write_cycle

    def check_first(self, side, start, read_cycle, write_cycle, what, read_slack=0):
        """The accesses offered in the first cycle after a reset are taken then and complete with SLVERR."""
        env = self.env
        if write_cycle != start:
            env.error(f"{side}: the AW offered in the first cycle after {what} (cycle {start}) was taken "
                      f"in cycle {write_cycle}")
        if not start <= read_cycle <= start + read_slack:
            env.error(f"{side}: the AR offered in the first cycle after {what} (cycle {start}) was taken "
                      f"in cycle {read_cycle}")
        for txn in env.completed[side]:
            if txn.axid == FIRST_ID and txn.cycle in (read_cycle, write_cycle) and txn.status != ST_SLVERR:
                env.error(f"{side}: the {txn.kind} taken in cycle {txn.cycle} after {what} completed with "
                          f"{txn.status}, not SLVERR")

    def first_done(self, side, cycles):
        env = self.env
        found = [t for t in env.completed[side] if t.axid == FIRST_ID and t.cycle in cycles]
        return len(found) == 2


def fuzzy_outstanding(env):
    return any(txn.fuzzy for side in ("a", "b") for queues in (env.b_expect[side], env.r_expect[side])
               for queue in queues.values() for txn in queue)


async def wait_until(env, condition, limit, what, side="a"):
    for _ in range(limit // 4):
        if condition():
            return True
        await env.cycles(4, side)
    env.error(f"timed out after {limit} cycles waiting for {what}")
    return False


async def await_all(tasks):
    for task in tasks:
        await task


# REGISTER AUDIT

FLIT_COUNTERS = ("FLIT_TX", "FLIT_RX", "CRC_ERR", "NAK_TX", "REPLAY", "DUP")
# cycles either side of a register read in which a counted event may fall on either side of it
EDGE_SLACK = 20
COR = {"BAD_FLIT": 0, "REPLAY": 1, "MGT_POISON": 2, "TIMEOUT": 3, "LATE_RSP": 4, "PEER_RESET": 5}
UNCOR = {"RETRY_LIMIT": 0, "PROTOCOL": 1, "UNEXP_CPL": 2, "QUARANTINE": 3, "LINK_DOWN": 4}


class WireEvents:
    """Cycles of the events the flit counters count, from the wire, in the counting side's cycles."""

    def __init__(self, env):
        self.env = env
        self.events = {side: defaultdict(list) for side in ("a", "b")}
        self.previous = {"a": None, "b": None}
        env.link.tx_listeners.append(self._on_tx)
        env.link.rx_listeners.append(self._on_rx)

    def _on_tx(self, record):
        side = record.side
        flit = record.flit
        events = self.events[side]
        events["FLIT_TX"].append(record.cycle)
        if flit.ftype != codec.FT_INIT and flit.nak:
            events["NAK_TX"].append(record.cycle)
        if flit.ftype == codec.FT_PROT and flit.replayed:
            before = self.previous[side]
            follows = (before is not None and before.ftype == codec.FT_PROT and before.replayed
                       and flit.seq == (before.seq + 1) % codec.SEQ_MOD)
            if not follows:
                events["REPLAY"].append(record.cycle)
        self.previous[side] = flit

    def _on_rx(self, record):
        side = record.side
        flit = record.flit
        link = self.env.link
        events = self.events[side]
        if not record.good:
            events["CRC_ERR"].append(record.cycle)
            return
        if record.accepted:
            events["FLIT_RX"].append(record.cycle)
        elif flit.ftype == codec.FT_PROT and link.booted[side]:
            behind = (link.expected[side] - flit.seq) % codec.SEQ_MOD
            if 1 <= behind <= codec.SEQ_MOD // 2:
                events["DUP"].append(record.cycle)
        if flit.ftype != codec.FT_INIT and flit.nak and link.booted[side]:
            events["NAK_RX"].append(record.cycle)

    def count(self, side, name, first, last):
        return sum(1 for cycle in self.events[side][name] if first <= cycle <= last)

    def first(self, side, name, after):
        return next((cycle for cycle in self.events[side][name] if cycle > after), None)


class RegisterAudit:
    """Counters, error status and FIRST_ERR of both sides read around every epoch and compared with the
    events of the wire and of the scoreboard."""

    def __init__(self, soak):
        self.soak = soak
        self.env = soak.env
        self.wire = WireEvents(self.env)
        self.before = {}

    async def counters(self, side):
        env = self.env
        values = {}
        for name, addr in list(R_CNT.items()) + [("ATOM_" + n, a) for n, a in R_CNT_ATOM.items()]:
            low = env.now(side)
            values[name] = (await env.csr_read(side, addr), low, env.now(side))
        return values

    async def open(self):
        env = self.env
        for side in ("a", "b"):
            await env.csr_write(side, R_ERR_COR_STATUS, 0xFFFFFFFF)
            await env.csr_write(side, R_ERR_UNCOR_STATUS, 0xFFFFFFFF)
            first = await env.csr_read(side, R_FIRST_ERR)
            if first >> 31:
                env.error(f"{side}: FIRST_ERR {first:#x} still valid with both status registers cleared")
            self.before[side] = dict(counters=await self.counters(side), tally=dict(env.tally[side]),
                                     retries=env.slave[side].counts["ex_fail"], resets=len(env.link_resets[side]),
                                     cycle=env.now(side))

    def link_resets(self, side):
        """Link resets since the epoch opened, each run of link_rst cycles counted once."""
        cycles = self.env.link_resets[side][self.before[side]["resets"]:]
        return sum(1 for k, cycle in enumerate(cycles) if k == 0 or cycles[k - 1] != cycle - 1)

    async def close(self, kind):
        env = self.env
        info = self.soak.info
        for side in ("a", "b"):
            cor = await env.csr_read(side, R_ERR_COR_STATUS)
            uncor = await env.csr_read(side, R_ERR_UNCOR_STATUS)
            first = await env.csr_read(side, R_FIRST_ERR)
            self.check_first_err(side, cor, uncor, first)
            if info.get("rst") == side:
                # rst cleared the counters and the status, and nothing since may be uncorrectable
                if uncor:
                    env.error(f"{side}: ERR_UNCOR_STATUS {uncor:#x} after its own rst and link bring-up")
                continue
            before = self.before[side]
            after = await self.counters(side)
            delta = {name: (after[name][0] - before["counters"][name][0]) % (1 << 32) for name in after}
            resets = self.link_resets(side)
            env.log.info(f"{side}: counters rose by {delta}, ERR_COR_STATUS {cor:#x}, ERR_UNCOR_STATUS "
                         f"{uncor:#x}, FIRST_ERR {first:#x}, {resets} link resets")
            for name in ("MGT_POISON", "MGT_UNKNOWN"):
                self.expect(side, name, delta[name], 0)
            if info.get("reset") or info.get("rst"):
                self.check_reset(side, delta, cor, uncor, resets)
                continue
            self.check_flits(side, before["counters"], after, delta)
            for name in ("RSP_DROP", "LINK_RESET"):
                self.expect(side, name, delta[name], 0)
            if resets:
                env.error(f"{side}: {resets} link resets in a {kind} epoch")
            if not info.get("timeouts"):
                for name in ("TIMEOUT", "LATE_RSP"):
                    self.expect(side, name, delta[name], 0)
            tally = {name: env.tally[side][name] - before["tally"].get(name, 0)
                     for name in ("refused", "atom_done", "atom_err")}
            self.expect(side, "REFUSED", delta["REFUSED"], tally["refused"])
            self.expect(side, "ATOM_DONE", delta["ATOM_DONE"], tally["atom_done"])
            self.expect(side, "ATOM_ERR", delta["ATOM_ERR"], tally["atom_err"])
            self.expect(side, "ATOM_RETRY", delta["ATOM_RETRY"], env.slave[side].counts["ex_fail"] - before["retries"])
            if uncor:
                env.error(f"{side}: ERR_UNCOR_STATUS {uncor:#x} after a {kind} epoch")
            want = 0
            for name, counter in (("BAD_FLIT", "CRC_ERR"), ("REPLAY", "REPLAY"), ("TIMEOUT", "TIMEOUT"),
                                  ("LATE_RSP", "LATE_RSP")):
                if delta[counter]:
                    want |= 1 << COR[name]
            if cor != want:
                env.error(f"{side}: ERR_COR_STATUS {cor:#x} after a {kind} epoch, the counters give {want:#x}")
            elif cor and not info.get("timeouts"):
                self.check_first_order(side, first)

    def expect(self, side, name, got, want):
        self.env.checks["counters"] += 1
        if got != want:
            self.env.error(f"{side}: CNT_{name} rose by {got} in the epoch, expected {want}")

    def check_flits(self, side, before, after, delta):
        env = self.env
        for name in FLIT_COUNTERS:
            _, low0, high0 = before[name]
            _, low1, high1 = after[name]
            inside = self.wire.count(side, name, high0 + EDGE_SLACK, low1 - EDGE_SLACK)
            around = self.wire.count(side, name, low0 - EDGE_SLACK, high1 + EDGE_SLACK)
            if name == "REPLAY":
                # a NAK that stops a replay restarts it, and the restart may continue the sequence
                around += self.wire.count(side, "NAK_RX", low0 - EDGE_SLACK, high1 + EDGE_SLACK)
            env.checks["counters"] += 1
            if not inside <= delta[name] <= around:
                env.error(f"{side}: CNT_{name} rose by {delta[name]} between cycles {high0} and {low1}, the wire "
                          f"shows {inside} to {around}")

    def check_reset(self, side, delta, cor, uncor, resets):
        env = self.env
        info = self.soak.info
        reset_side = info.get("reset") or info.get("rst")
        allowed = 0
        if side == reset_side and info.get("cause") == "link_down":
            allowed = 1 << UNCOR["LINK_DOWN"]
            if not uncor & allowed:
                env.error(f"{side}: ERR_UNCOR_STATUS {uncor:#x} without LINK_DOWN after pcs_link_up fell")
        if side != reset_side:
            # the peer's replay timer may run out of retries while the reset side is silent
            allowed = 1 << UNCOR["RETRY_LIMIT"]
            if not (cor >> COR["PEER_RESET"] & 1 or uncor & allowed):
                env.error(f"{side}: neither PEER_RESET nor RETRY_LIMIT recorded (ERR_COR_STATUS {cor:#x}, "
                          f"ERR_UNCOR_STATUS {uncor:#x}) after the peer's reset")
        if uncor & ~allowed:
            env.error(f"{side}: ERR_UNCOR_STATUS {uncor:#x} after a reset epoch, only {allowed:#x} may be set")
        if not 1 <= resets <= 2:
            env.error(f"{side}: {resets} link resets in an epoch with one reset")
        self.expect(side, "LINK_RESET", delta["LINK_RESET"], resets)
        self.expect(side, "TIMEOUT", delta["TIMEOUT"], 0)

    def check_first_err(self, side, cor, uncor, first):
        env = self.env
        valid = first >> 31 & 1
        if valid != bool(cor | uncor):
            env.error(f"{side}: FIRST_ERR {first:#x} with ERR_COR_STATUS {cor:#x}, ERR_UNCOR_STATUS {uncor:#x}")
        elif valid:
            status = uncor if first >> 8 & 1 else cor
            if not status >> (first & 0x1F) & 1:
                env.error(f"{side}: FIRST_ERR {first:#x} names a bit clear in its status register ({status:#x})")

    def check_first_order(self, side, first):
        """With bad flits and replays both recorded, FIRST_ERR names the one that came first, unless the two
        are too close for the wire to tell."""
        opened = self.before[side]["cycle"]
        bad = self.wire.first(side, "CRC_ERR", opened)
        replay = self.wire.first(side, "REPLAY", opened)
        if bad is None or replay is None:
            return
        # a replay is recorded between its NAK check and its first replayed beat, a bad flit a few
        # cycles after its last beat
        want = None
        if bad + 10 < replay - T_REPLAY - 6:
            want = COR["BAD_FLIT"]
        elif replay + 5 < bad:
            want = COR["REPLAY"]
        self.env.checks["first_err"] += 1
        if want is not None and first & 0x11F != want:
            self.env.error(f"{side}: FIRST_ERR {first:#x}, but the first bad flit was at cycle {bad} and the first "
                           f"replay at cycle {replay}")


# EPOCHS

async def epoch_mixed(soak, index):
    env = soak.env
    rng = soak.rng
    knobs = await soak.knobs()
    count = rng.randrange(40, 160)
    soak.log.info(f"epoch {index} mixed: {count} bursts per generator, {knobs}")
    error_rows = {}
    if rng.random() < 0.3:
        # memory that answers SLVERR on a few rows of each side
        for side in ("a", "b"):
            rows = {(MAP["rw"][0] >> 8) + rng.randrange(256) for _ in range(4)}
            error_rows[side] = rows
            env.model.error_rows[side] |= rows
            env.slave[side].error_rows |= rows
    soak.start_coherence()
    tasks = soak.side_traffic("a", count) + soak.side_traffic("b", count)
    if rng.random() < 0.5:
        tasks.append(cocotb.start_soon(soak.retime(random.Random(rng.getrandbits(32)))))
    stop = {"now": False}
    syncing = None
    if rng.random() < 0.4:
        syncing = cocotb.start_soon(soak.time_sync(random.Random(rng.getrandbits(32)), stop))
    await await_all(tasks)
    stop["now"] = True
    if syncing is not None:
        await syncing
    await soak.settle()
    for side, rows in error_rows.items():
        env.model.error_rows[side] -= rows
        env.slave[side].error_rows -= rows
    if rng.random() < 0.25:
        soak.quiet()
        await atomic_errors(env, random.Random(rng.getrandbits(32)))


async def epoch_exhaust(soak, index):
    """More reads than tags from one side while its R and B are held back."""
    env = soak.env
    rng = soak.rng
    knobs = await soak.knobs()
    side = rng.choice(("a", "b"))
    hold = rng.randrange(300, 2500)
    soak.log.info(f"epoch {index} exhaust: {side} holds R and B for {hold} cycles, {knobs}")
    soak.start_coherence()
    tasks = soak.side_traffic("a", 60) + soak.side_traffic("b", 60)
    reads = Traffic(env, side, random.Random(rng.getrandbits(32)), full_rows=True, regions=[("rw", 1)])
    tasks.append(cocotb.start_soon(reads.run(2 * env.tags, outstanding=2 * env.tags, write=False)))
    await env.cycles(rng.randrange(50, 400), side)
    requester = env.req[side]
    for sink in (requester.r, requester.b):
        sink.clear_pause_generator()
        sink.pause = True
    await env.cycles(hold, side)
    valid_gap, ready_gap = soak.backpressure[side]
    requester.backpressure(random.Random(rng.getrandbits(32)), valid_gap=valid_gap, ready_gap=ready_gap)
    await await_all(tasks)
    await soak.settle()


async def epoch_race(soak, index):
    """Atomics, compare-and-swaps among them, reads and writes on a few shared rows, in arrival order."""
    env = soak.env
    rng = soak.rng
    knobs = await soak.knobs()
    count = soak.count(rng.randrange(80, 250))
    soak.log.info(f"epoch {index} race: {count} requests per side, {knobs}")
    hot_rows = [(HOT_BASE >> 8) + k for k in range(HOT_ROWS)]
    for side in ("a", "b"):
        env.touched_rows[side].update(hot_rows)
        env.touched_rows[side].update(range(COLD_BASE >> 8, (COLD_BASE >> 8) + 64))
    start_serial(env)
    soak.start_coherence()
    tasks = [cocotb.start_soon(race_stream(env, side, count, hot_rows, random.Random(rng.getrandbits(32))))
             for side in ("a", "b")]
    if rng.random() < 0.5:
        tasks.append(cocotb.start_soon(soak.retime(random.Random(rng.getrandbits(32)))))
    stop = {"now": False}
    syncing = None
    if rng.random() < 0.4:
        syncing = cocotb.start_soon(soak.time_sync(random.Random(rng.getrandbits(32)), stop))
    await await_all(tasks)
    stop["now"] = True
    if syncing is not None:
        await syncing
    await soak.settle()
    # later epochs score against the memory the arrival order gave
    for side in ("a", "b"):
        env.model.memory[side] = env.serial[side].memory
    env.serial = None


async def race_stream(env, side, count, hot_rows, rng):
    requester = env.req[side]
    peer = PEER[side]
    ids = AtomicIds(env, side, 0x40, 12)
    legal = every_atomic()
    compares = [(atop, size) for atop, size in legal if atop == ATOP_COMPARE]
    cold = 0
    issued = 0
    while issued < count:
        while env.outstanding[side] >= 20 or requester.aw.count() > 4 or requester.ar.count() > 4:
            await env.cycles(2, side)
        roll = rng.random()
        hot = rng.random() < 0.8
        row = rng.choice(hot_rows) if hot else (COLD_BASE >> 8) + cold % 64
        if roll < 0.15:
            # several compare-and-swaps on one word, all expecting its current value: one wins
            atop, size = rng.choice(compares)
            operand = (1 << size) // 2
            raddr = (row << 8) + rng.choice((0, 16, 128)) + rng.choice((0, operand))
            expect = int.from_bytes(env.serial[peer].memory.read(raddr, operand), "little")
            for _ in range(rng.randrange(2, 6)):
                axid, info = await ids.take()
                beat = atomic_beat(rng, raddr, atop, size, expect, rng.getrandbits(8 * operand))
                requester.write(env.remote(side, raddr), [beat], awid=axid, size=size, atop=atop, info=info)
                issued += 1
        elif roll < 0.5:
            atop, size = rng.choice(legal)
            nbytes = 1 << size
            operand = nbytes // 2 if atop == ATOP_COMPARE else nbytes
            raddr = (row << 8) + rng.choice((0, 8, 16, 128, 136)) // operand * operand
            if atop == ATOP_COMPARE and rng.random() < 0.5:
                raddr = (row << 8) + rng.choice((0, 16, 128)) + operand
            value = rng.getrandbits(8 * operand)
            if atop == ATOP_COMPARE and rng.random() < 0.5:
                value = int.from_bytes(env.serial[peer].memory.read(raddr, operand), "little")
            axid, info = await ids.take()
            requester.write(env.remote(side, raddr), [atomic_beat(rng, raddr, atop, size, value,
                                                                  rng.getrandbits(8 * operand))],
                            awid=axid, size=size, atop=atop, info=info)
            issued += 1
        elif roll < 0.75:
            axid = rng.randrange(6)
            if rng.random() < 0.5:
                requester.read(env.remote(side, row << 8), length=1, arid=axid, size=7)
            else:
                requester.read(env.remote(side, (row << 8) + rng.randrange(32) * 8), length=0, arid=axid, size=3)
            issued += 1
        else:
            axid = rng.randrange(6)
            if rng.random() < 0.5:
                beats = [(rng.getrandbits(1024), (1 << 128) - 1) for _ in range(2)]
                requester.write(env.remote(side, row << 8), beats, awid=axid, size=7)
            else:
                offset = rng.randrange(32) * 8
                beat = (rng.getrandbits(1024), 0xFF << (offset % 128))
                requester.write(env.remote(side, (row << 8) + offset), [beat], awid=axid, size=3)
            issued += 1
        if not hot:
            cold += 1
        if rng.random() < 0.1:
            await env.cycles(rng.randrange(40), side)


async def epoch_link_reset(soak, index):
    """A link reset of one side in mid-traffic, by CTRL.LINK_RESET or by pcs_link_up falling. With the side's
    requester held first, a read and a write are offered in the first cycle after it; otherwise the reset
    meets open bursts on s_axi."""
    env = soak.env
    rng = soak.rng
    knobs = await soak.knobs()
    side = rng.choice(("a", "b"))
    peer = PEER[side]
    cause = rng.choice(("write", "write", "link_down"))
    held = rng.random() < 0.6
    soak.info.update(reset=side, cause=cause)
    soak.log.info(f"epoch {index} link_reset of {side} by {cause}, requester {'held' if held else 'running'}: "
                  f"{knobs}")
    soak.start_coherence()
    tasks = soak.side_traffic("a", 150) + soak.side_traffic("b", 150)
    await env.cycles(rng.randrange(200, 1500), side)

    # coherence messages granted just before a link reset are lost uncounted, so their load stops first
    await soak.stop_coherence()
    if held:
        await soak.hold_requester(side)
    await env.cycles(rng.randrange(0, 30), side)
    env.mark_outstanding_fuzzy("a")
    env.mark_outstanding_fuzzy("b")
    peer_resets = len(env.link_resets[peer])
    watcher = cocotb.start_soon(watch_link_reset(soak, side, first_cycle=held))
    if cause == "write":
        await env.csr_write(side, R_CTRL, CTRL_LINK_EN | (CTRL_ROOT if side == "a" else 0) | CTRL_LINK_RESET)
        env.link_state[side] = LINK_DOWN
    else:
        env.link.link_up[side] = 0
        env.link_state[side] = LINK_DOWN
        await env.cycles(rng.randrange(16, 400), side)
        env.link.link_up[side] = 1
    result = await watcher
    await soak.wait_back(side, peer_resets)
    soak.gate[side] = False
    await soak.after_reset()
    if result is not None:
        start, read_cycle, write_cycle = result
        await wait_until(env, lambda: soak.first_done(side, (read_cycle, write_cycle)), 20000,
                         "the first-cycle accesses to complete", side)
        # the AR is registered first, so it may be taken one cycle later
        soak.check_first(side, start, read_cycle, write_cycle, "the link reset", read_slack=1)
    soak.start_coherence()
    await await_all(tasks)
    await soak.settle()


async def watch_link_reset(soak, side, limit=2000, first_cycle=True):
    env = soak.env
    port = env.ports[side]
    if port.link_rst is None:
        env.error(f"{side}: no link_rst probe, the first cycle after a link reset is not found")
        return None
    for _ in range(limit):
        await RisingEdge(port.clk)
        await ReadOnly()
        if int(port.link_rst.value):
            if int(port.mon.value) >> 14 & 3:
                env.error(f"{side}: s_axi awready or arready high in the link reset cycle {env.now(side)}")
            if not first_cycle:
                return None
            start = env.now(side) + 1
            await RisingEdge(port.clk)
            read_cycle, write_cycle = await soak.first_cycle_accesses(side, start)
            return start, read_cycle, write_cycle
    env.error(f"{side}: no link_rst pulse within {limit} cycles of the link reset's cause")
    return None


async def epoch_rst(soak, index):
    """rst of one side alone in mid-traffic, then a read and a write in the first cycle after it."""
    env = soak.env
    rng = soak.rng
    knobs = await soak.knobs()
    side = rng.choice(("a", "b"))
    peer = PEER[side]
    length = rng.randrange(2, 12)
    soak.info.update(rst=side)
    soak.log.info(f"epoch {index} rst of {side} for {length} cycles: {knobs}")
    soak.start_coherence()
    tasks = soak.side_traffic("a", 120) + soak.side_traffic("b", 120)
    await env.cycles(rng.randrange(200, 1500), side)
    await soak.stop_coherence()
    await soak.hold_requester(side)

    # R and B are held too, because a beat may still be taken in the first cycle of rst
    requester = env.req[side]
    for sink in (requester.r, requester.b):
        sink.clear_pause_generator()
        sink.pause = True
    await env.cycles(64, side)
    env.mark_outstanding_fuzzy(peer)
    env.void_requester(side)
    port = env.ports[side]
    peer_resets = len(env.link_resets[peer])
    await RisingEdge(port.clk)
    if COHERENT:
        env.agent[side].withdraw()
        for channel in env.agent[side].queues:
            env.agent[side].queues[channel].clear()
    port.rst.value = 1
    env.link_state[side] = LINK_DOWN
    soak.log.info(f"{side}: rst asserted in cycle {env.now(side) + 1}")
    await env.cycles(length, side)
    await ReadOnly()
    start = env.now(side) + 1
    await RisingEdge(port.clk)
    port.rst.value = 0
    for sink in (requester.r, requester.b):
        sink.pause = False
    read_cycle, write_cycle = await soak.first_cycle_accesses(side, start)

    # software brings the side back
    await env.program_windows(side)
    await program_lifetimes(env, side)
    if side == "a":
        await env.csr_write(side, R_AGENT, AGENT["a"] | AGENT["b"] << 16)
    await soak.program_timers(side)
    valid_gap, ready_gap = soak.backpressure[side]
    requester.backpressure(random.Random(rng.getrandbits(32)), valid_gap=valid_gap, ready_gap=ready_gap)
    await env.csr_write(side, R_CTRL, CTRL_LINK_EN | (CTRL_ROOT if side == "a" else 0))
    await soak.wait_back(side, peer_resets)
    soak.gate[side] = False
    await soak.after_reset()
    await wait_until(env, lambda: soak.first_done(side, (read_cycle, write_cycle)), 20000,
                     "the first-cycle accesses to complete", side)
    soak.check_first(side, start, read_cycle, write_cycle, "rst", read_slack=1)
    soak.start_coherence()
    await await_all(tasks)
    await soak.settle()


async def epoch_timeout(soak, index):
    """Reads of rows the memory answers after TAG_TIMEOUT; they complete with SLVERR and come back late."""
    env = soak.env
    rng = soak.rng
    knobs = await soak.knobs(long_delay=False, no_drops=True)
    # pcs_rx gaps under a full sender and a widely spread memory latency stretch ordinary requests
    # towards the timeout, so this epoch keeps both small
    soak.rx_gap = 0.0
    for side in ("a", "b"):
        env.slave[side].spread = min(env.slave[side].spread, 40)
        knobs[side]["spread"] = env.slave[side].spread
    knobs["rx_gap"] = 0.0
    timeout = rng.choice([4000, 6000])
    soak.info.update(timeouts=True)
    env.timeouts_allowed = True
    slow_latency = timeout + env.tags + rng.randrange(200, 1500)
    assert slow_latency < RESP_LIFETIME * 256 - 1000
    slow_rows = {(SLOW_BASE >> 8) + k for k in range(SLOW_ROWS)}
    soak.log.info(f"epoch {index} timeout: TAG_TIMEOUT {timeout}, slow reads answered after {slow_latency}, "
                  f"{knobs}")
    before = {}
    for side in ("a", "b"):
        await env.csr_write(side, R_TAG_TIMEOUT, timeout)
        env.slave[side].slow_rows = slow_rows
        env.slave[side].slow_latency = slow_latency
        before[side] = [await env.csr_read(side, R_CNT[name]) for name in ("TIMEOUT", "LATE_RSP")]
    memory_status = env.model.memory_status

    def status(peer, row, kind, coherent=False):
        if kind == "read" and row in slow_rows:
            return ST_SLVERR
        return memory_status(peer, row, kind, coherent)
    env.model.memory_status = status
    soak.start_coherence()
    tasks = soak.side_traffic("a", 80) + soak.side_traffic("b", 80)
    mixes = {}
    for side, ids in (("a", list(range(0x10, 0x18))), ("b", list(range(0x18, 0x20)))):
        mix = ReadMix(env, side, random.Random(rng.getrandbits(32)), ids, pages=1, slow_rows=slow_rows,
                      slow_share=1.0)
        mixes[side] = mix
        tasks.append(cocotb.start_soon(mix.run(rng.randrange(1, 6), outstanding=4)))
    await await_all(tasks)
    await soak.settle()
    await env.cycles(slow_latency + 600)
    env.model.memory_status = memory_status
    env.timeouts_allowed = False
    for side in ("a", "b"):
        env.slave[side].slow_rows = set()
        await env.csr_write(side, R_TAG_TIMEOUT, 0x00100000)
        slow = mixes[side].slow_issued
        after = [await env.csr_read(side, R_CNT[name]) for name in ("TIMEOUT", "LATE_RSP")]
        counted = [a - b for a, b in zip(after, before[side])]
        if counted != [slow, slow]:
            env.error(f"{side}: CNT_TIMEOUT and CNT_LATE_RSP rose by {counted}, expected {slow} each")
        quarantined = (await env.csr_read(side, R_STATUS)) >> 16 & 0x3FF
        uncorrectable = await env.csr_read(side, R_ERR_UNCOR_STATUS)
        if quarantined or uncorrectable:
            env.error(f"{side}: {quarantined} tags quarantined, uncorrectable status {uncorrectable:#x} after "
                      f"the late responses")


async def dump_hang(env):
    now = env.now()
    for side in ("a", "b"):
        tx = [r for r in env.link.tx_log[side] if r.cycle > now - 20000]
        rx = [r for r in env.link.rx_log[side] if r.cycle > now - 20000]
        accepted = [r.cycle for r in rx if r.accepted]
        quiet = max((b - a for a, b in zip(accepted, accepted[1:])), default=None)
        env.log.info(f"{side}: last 20000 cycles: {len(tx)} flits sent, {sum(r.flit.replayed for r in tx)} replayed, "
                     f"{sum(bool(r.flit.nak) for r in tx)} with NAK, {sum(r.fate != 'pass' for r in tx)} lost; "
                     f"{len(rx)} received, {sum(not r.good for r in rx)} bad, {len(accepted)} accepted, longest "
                     f"gap between accepted flits {quiet}")
    dump_wire(env, f"cycle {now}", before=1500, after=0)
    for side in ("a", "b"):
        requester = env.req[side]
        open_aws = [(t.axid, len(t.wbeats), t.length + 1) for t in env.aw_open[side]]
        env.log.info(f"{side}: queued on s_axi AW {requester.aw.count()}, W {requester.w.count()}, AR "
                     f"{requester.ar.count()}, open AWs {open_aws}")
        names = ("awvalid", "awready", "wvalid", "wready", "arvalid", "arready", "bvalid", "bready", "rvalid", "rready")
        for _ in range(4):
            await RisingEdge(env.ports[side].clk)
            await ReadOnly()
            env.log.info(f"{side}: s_axi " + " ".join(f"{n} {int(env.ports[side].sig('s_axi_' + n).value)}"
                                                       for n in names))
        await RisingEdge(env.ports[side].clk)
        status = await env.csr_read(side, R_STATUS)
        env.log.info(f"{side}: STATUS {status:#x}, quarantined {status >> 16 & 0x3FF}")
    for side in ("a", "b"):
        state = await env.link_state_of(side)
        env.log.info(f"{side}: link state {state}, outstanding {env.outstanding[side]}, s_axi sources idle "
                     f"{env.req[side].idle()}, m_axi outstanding {env.m_outstanding[side]}")
        for kind, queues in (("B", env.b_expect[side]), ("R", env.r_expect[side])):
            for axid, queue in queues.items():
                if queue:
                    txn = queue[0]
                    env.log.info(f"{side}: {kind} of ID {axid:#x} waits for {txn.kind} {txn.addr:#x} len "
                                 f"{txn.length} size {txn.size} atop {txn.atop:#x} from cycle {txn.cycle}, "
                                 f"{len(queue)} queued")


def dump_wire(env, text, before=400, after=100):
    """Flits on both ends of the wire around the first cycle named in a failure, for its reduction."""
    found = re.search(r"cycle (\d+)", text)
    if found is None:
        return
    cycle = int(found.group(1))
    for side in ("a", "b"):
        for name, log in (("tx", env.link.tx_log[side]), ("rx", env.link.rx_log[side])):
            inits = 0
            for record in log:
                if cycle - before <= record.cycle <= cycle + after:
                    flit = record.flit
                    if flit.ftype == codec.FT_INIT:
                        inits += 1
                        continue
                    if inits:
                        env.log.info(f"wire {side} {name} {inits} init flits")
                        inits = 0
                    extra = f" fate {record.fate}" if name == "tx" else \
                        f" good {record.good} accepted {record.accepted}"
                    env.log.info(f"wire {side} {name} cycle {record.cycle} type {flit.ftype} seq {flit.seq} "
                                 f"ack {flit.ack} nak {flit.nak} replayed {flit.replayed}{extra} "
                                 f"{[codec.OP_NAMES.get(m.op, m.op) for m in record.messages]}")
    for side in ("a", "b"):
        env.log.info(f"{side}: link resets at {env.link_resets[side][-4:]}")


EPOCHS_BY_NAME = {"mixed": epoch_mixed, "race": epoch_race, "link_reset": epoch_link_reset, "rst": epoch_rst,
                  "timeout": epoch_timeout, "exhaust": epoch_exhaust}


def pick_kind(rng):
    total = sum(weight for _, weight in EPOCH_WEIGHTS)
    roll = rng.randrange(total)
    for name, weight in EPOCH_WEIGHTS:
        if roll < weight:
            return name
        roll -= weight
    return EPOCH_WEIGHTS[-1][0]


async def soak_env(dut, rng):
    delay = rng.choice([2, 8, 40, 150])
    ppm = rng.random() < 0.25
    periods = (20002, 20000) if ppm else (2500, 2500)
    ReorderRam.spread = 1
    ReorderRam.write_spread = 1
    original = gsl_env.ExclusiveRam
    gsl_env.ExclusiveRam = ReorderRam
    try:
        env = SoakEnv(dut, coherent=bool(COHERENT), seed=SEED, layout=LAYOUT, exclusive=True,
                      mem_latency=rng.choice([4, 20, 100]), delay=delay, periods=periods,
                      elastic_depth=2 if ppm else 0, watchdog=(EPOCHS + 2) * 400000)
        if COHERENT:
            env.coh = GslCohModelOwnReset(dict(AGENT), TRACKER[env.layout])
        await env.start()
    finally:
        gsl_env.ExclusiveRam = original
    env.log.info(f"soak seed {SEED}: coherent {COHERENT}, link delay {delay}, clocks "
                 f"{'100 ppm apart' if ppm else 'equal'}, memory latency {env.mem_latency}")
    return env


async def program_lifetimes(env, side):
    await env.csr_write(side, R_RESP_LIFETIME, RESP_LIFETIME)
    await env.csr_write(side, R_RESET_QUAR, RESET_QUAR)


async def heartbeat(env, period=20000):
    while True:
        await env.cycles(period)
        env.log.info(f"cycle {env.now()}: outstanding {dict(env.outstanding)}, completed "
                     f"{len(env.completed['a'])} and {len(env.completed['b'])}, link resets "
                     f"{len(env.link_resets['a'])} and {len(env.link_resets['b'])}")


@cocotb.test()
async def soak(dut):
    rng = random.Random(SEED * 7919 + COHERENT)
    env = await soak_env(dut, rng)
    soak = Soak(env, random.Random(rng.getrandbits(32)))
    soak.install_rx_gaps()
    cocotb.start_soon(heartbeat(env))
    for side in ("a", "b"):
        await program_lifetimes(env, side)
    await env.bring_up()
    audit = RegisterAudit(soak)
    kinds = []
    for index in range(len(KINDS) if KINDS else EPOCHS):
        kind = KINDS[index] if KINDS else pick_kind(soak.rng)
        kinds.append(kind)
        soak.info = {}
        await audit.open()
        start = env.now()
        task = cocotb.start_soon(EPOCHS_BY_NAME[kind](soak, index))
        done = 0
        progress = start
        while not task.done() and env.now() - start < EPOCH_LIMIT and env.now() - progress < EPOCH_STALL:
            await env.cycles(64)
            if len(env.completed["a"]) + len(env.completed["b"]) != done:
                done = len(env.completed["a"]) + len(env.completed["b"])
                progress = env.now()
        if not task.done():
            task.cancel()
            env.error(f"epoch {index} ({kind}) did not finish: {env.now() - start} cycles in all, the last "
                      f"{env.now() - progress} without a completed burst")
            await dump_hang(env)
        else:
            task.result()
            if not env.errors:
                await audit.close(kind)
        env.log.info(f"epoch {index} {kind} ended at cycle {env.now()} after {env.now() - start} cycles, "
                     f"completed {len(env.completed['a'])} and {len(env.completed['b'])} bursts")
        if env.errors:
            env.log.error(f"soak seed {SEED} coherent {COHERENT}: first failure in epoch {index} ({kind})")
            dump_wire(env, env.errors[0])
            break
    soak.quiet()
    env.log.info(f"soak seed {SEED} coherent {COHERENT}: epochs {kinds}, {env.now()} cycles of a")
    if COHERENT:
        # the coherence latencies are exact only with nothing ahead, and never shorter
        for way, table, floor in (("send", env.coh.tx_latency, LAT_COH_TX), ("delivery", env.coh.rx_latency,
                                                                             None)):
            for channel, values in table.items():
                low = floor[channel] if floor else LAT_COH_RX
                short = [cycles for cycles, _ in values if cycles < low]
                env.log.info(f"coherence {way} latency {channel}: n={len(values)} "
                             f"min={min((c for c, _ in values), default=None)}")
                if short:
                    env.error(f"coherence {channel} {way} latency {min(short)} cycles, below {low}")
    if env.errors:
        await env.finish(drain=False, memory=False, balanced=False)
    await env.finish()


# REGRESSIONS

async def at_cycle(env, side, cycle):
    """Return just after the rising edge that starts the given cycle of side."""
    port = env.ports[side]
    while True:
        await RisingEdge(port.clk)
        await ReadOnly()
        if env.now(side) >= cycle - 1:
            break
    await RisingEdge(port.clk)


def header_start(env, side, after):
    """Start on pcs_tx of the first new protocol flit of side at or after a cycle."""
    for record in env.link.tx_log[side]:
        if record.cycle >= after and record.flit.ftype == codec.FT_PROT and not record.flit.replayed:
            return record.cycle
    return None


@cocotb.test()
async def regress_nak_before_send(dut):
    """A NAK that reaches a when its only unacknowledged flit is scheduled but not yet on pcs_tx."""
    delay = 100
    env = SoakEnv(dut, coherent=False, seed=SEED, layout=LAYOUT, exclusive=True, delay=delay, watchdog=60000)
    await env.start()
    await env.bring_up()
    await env.cycles(600)
    rng = random.Random(SEED)

    # cycles from offering a write on an idle link to the start of its flit
    await at_cycle(env, "a", env.now("a") + 4)
    offered = env.now("a")
    await first_cycle_write(env, "a", 0x1000, 1, rng)
    await env.cycles(60)
    lead = header_start(env, "a", offered) - offered
    env.log.info(f"a write offered in cycle {offered} starts its flit {lead} cycles later")
    await env.drain()
    await env.cycles(400)

    naks = []
    env.link.tx_listeners.append(lambda record: naks.append(record.cycle)
                                 if record.side == "b" and record.flit.nak else None)
    outcomes = set()
    for trial, target in enumerate((4, 8, 12)):
        # one corrupted idle flit of a makes b send a NAK, which takes delay cycles to reach a
        armed = {"left": 1}

        def corrupt_one(record, armed=armed):
            if armed["left"] and record.flit.ftype == codec.FT_IDLE:
                armed["left"] = 0
                return True
            return False
        naks.clear()
        env.link.corrupt_when("a", corrupt_one)
        await wait_until(env, lambda: naks, 1000, "b's NAK", "b")
        env.link.corrupt_when("a", None)
        # beat 1 of the NAK-carrying flit reaches a's pcs_rx delay + 1 cycles after beat 0 left b
        arrival = naks[0] + delay + 1
        await at_cycle(env, "a", arrival + target - lead)
        await first_cycle_write(env, "a", 0x2000 + 0x100 * trial, 2, rng)
        await env.cycles(300)
        nak = [r.cycle for r in env.link.rx_log["a"] if r.flit.nak and r.cycle >= naks[0]]
        start = header_start(env, "a", arrival - 20)
        replays = [c for c in env.replay_starts["a"] if c >= arrival - 20]
        env.log.info(f"trial {trial}: NAK last beat on a's pcs_rx in cycle {nak[:1]}, a's new flit starts in "
                     f"cycle {start}, replays at {replays}")
        # The NAK is checked 3 cycles after its last beat. A flit whose first beat is on pcs_tx by then
        # is unacknowledged and replayed; a later one leaves once and the NAK is ignored.
        checked = nak[0] + 3
        assert start <= checked + 13, f"trial {trial}: a's flit started in cycle {start}, after the replay set"
        if start <= checked:
            assert replays[:1] == [nak[0] + gsl_env.T_REPLAY], f"trial {trial}: expected a replay at {nak[0] + gsl_env.T_REPLAY}"
        else:
            assert not replays, f"trial {trial}: a NAK that found nothing sent started a replay at {replays}"
        outcomes.add(start <= checked)
        await env.drain()
        await env.cycles(400)
    assert outcomes == {True, False}, "the trials did not reach both a flit sent before the check and one after it"
    await env.finish()
