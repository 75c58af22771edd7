import random
from collections import deque
from dataclasses import dataclass, field

from gsl_codec import (
    CHANNELS, FT_IDLE, FT_INIT, FT_PROT, SEQ_MOD, OP_GRANT, crc32,
    flit_from_beats, message_channels, placement_problems, unpack_credit_unit, unpack_init_unit,
    write_problems, StreamParser, ProtocolError,
)

KEEP_ALIVE = 255
# pipeline allowance between the quiet count running out and beat 0 on pcs_tx
KEEP_ALIVE_SLACK = 8
# init flits still in the receive pipeline when a side leaves INIT may be answered too
ECHO_SLACK = 2

PEER = {"a": "b", "b": "a"}


@dataclass
class TxRecord:
    side: str
    cycle: int                      # beat 0 on pcs_tx, in the sender's cycles
    time: int                       # simulation time of beat 0
    flit: object
    fate: str = "pass"
    messages: list = field(default_factory=list)
    epoch_start: bool = False           # first init flit after a link reset or rst
    echo: bool = False                  # init flit sent after leaving INIT
    gap: int = None                     # cycles since the previous flit started


@dataclass
class RxRecord:
    side: str                       # receiving side
    cycle: int                      # last beat on pcs_rx, in the receiver's cycles
    flit: object
    good: bool
    accepted: bool
    messages: list = field(default_factory=list)
    tx: object = None


@dataclass
class Beat:
    due: int
    sof: int
    data: int
    err: int
    last: bool
    record: object


class Direction:
    """One way of the link, from the sender's pcs_tx to the receiver's pcs_rx."""

    def __init__(self, sender, delay, rng):
        self.sender = sender
        self.receiver = PEER[sender]
        self.delay = delay
        self.rng = rng
        self.corrupt_rate = 0.0
        self.corrupt_select = None      # callable(record) -> bool
        self.drop_select = None
        self.mutate = None              # callable(record) -> Flit or None
        self.err_select = None          # corrupt with pcs_rx_err instead of data
        self.in_flight = deque()
        self.elastic = deque()
        self.elastic_depth = 0
        self.elastic_max = 0
        self.overflow = 0
        self.partial = None
        self.counts = {"flits": 0, "corrupted": 0, "dropped": 0, "mutated": 0}


class LinkModel:
    """Python link between two PCS ports with delay, corruption, drops and an elastic buffer."""

    def __init__(self, delay=8, seed=1, elastic_depth=0, log=None):
        self.rng = random.Random(seed)
        self.dirs = {"a": Direction("a", delay, self.rng), "b": Direction("b", delay, self.rng)}
        for direction in self.dirs.values():
            direction.elastic_depth = elastic_depth
        self.log = log
        self.errors = []
        self.tx_log = {"a": [], "b": []}
        self.rx_log = {"a": [], "b": []}
        self.keep_log = True
        self.tx_listeners = []
        self.rx_listeners = []
        self.link_up = {"a": 1, "b": 1}
        self.periods = {"a": 1, "b": 1}
        # emulated state per side
        self.tx_parser = {"a": StreamParser(), "b": StreamParser()}
        self.rx_parser = {"a": StreamParser(), "b": StreamParser()}
        self.expected = {"a": 0, "b": 0}
        self.booted = {"a": False, "b": False}
        self.sent_seen = {"a": False, "b": False}
        self.seen_sent_after = {"a": 0, "b": 0}
        self.got_seen = {"a": False, "b": False}
        self.last_type = {"a": None, "b": None}
        self.tx_cycle_last = {"a": None, "b": None}
        self.gap_run = {"a": 0, "b": 0}
        self.gap_max = {"a": 0, "b": 0}
        self.idle_run = {"a": 0, "b": 0}
        self.beats = {"a": 0, "b": 0}
        self.last_init_seen = {"a": 0, "b": 0}
        self.epoch_after = {"a": None, "b": None}
        self.left_init = {"a": False, "b": False}
        self.peer_flit_seen = {"a": False, "b": False}
        self.echo_due = {"a": 0, "b": 0}
        self.echoes = {"a": 0, "b": 0}
        self.last_start = {"a": None, "b": None}
        self.quiet_max = {"a": 0, "b": 0}

    # CONFIGURATION

    def set_delay(self, sender, cycles):
        self.dirs[sender].delay = cycles

    def corrupt_random(self, sender, rate):
        self.dirs[sender].corrupt_rate = rate

    def corrupt_when(self, sender, select):
        self.dirs[sender].corrupt_select = select

    def err_when(self, sender, select):
        self.dirs[sender].err_select = select

    def drop_when(self, sender, select):
        self.dirs[sender].drop_select = select

    def mutate_when(self, sender, mutate):
        self.dirs[sender].mutate = mutate

    def error(self, text):
        self.errors.append(text)
        if self.log:
            self.log.error(text)

    # SENDER SIDE

    def sample_tx(self, side, cycle, time, valid, sof, data_fn, reset=False):
        """Called once per sender cycle with the settled pcs_tx values."""
        direction = self.dirs[side]
        if reset:
            # rst may cut a flit short; the sender starts over
            direction.partial = None
            self.last_type[side] = None
            self.last_init_seen[side] = 0
            self.last_start[side] = None
            self.link_reset_seen(side)
            return
        if not valid:
            self.tx_quiet(side, cycle)
            return
        self.idle_run[side] = 0
        self.beats[side] += 1
        self.gap_run[side] += 1
        self.gap_max[side] = max(self.gap_max[side], self.gap_run[side])
        data = data_fn()
        if direction.partial is None:
            if not sof:
                self.error(f"{side}: pcs_tx beat without sof at cycle {cycle}")
                return
            direction.partial = (cycle, time, data)
            return
        if sof:
            self.error(f"{side}: pcs_tx sof on beat 1 at cycle {cycle}")
            direction.partial = (cycle, time, data)
            return
        start_cycle, start_time, beat0 = direction.partial
        direction.partial = None
        flit = flit_from_beats(beat0, data)
        record = TxRecord(side=side, cycle=start_cycle, time=start_time, flit=flit)
        self._sent(record)
        self._launch(direction, record, beat0, data, start_time, time)

    def tx_quiet(self, side, cycle):
        """sample_tx for a cycle without pcs_tx_valid."""
        idle = self.idle_run[side] + 1
        self.idle_run[side] = idle
        if idle >= 2:
            self.gap_run[side] = 0
        else:
            self.gap_run[side] += 1
        direction = self.dirs[side]
        if direction.partial is not None:
            self.error(f"{side}: pcs_tx gap between the beats of a flit at cycle {cycle}")
            direction.partial = None

    def _sent(self, record):
        side = record.side
        flit = record.flit
        if not flit.crc_ok:
            self.error(f"{side}: flit at cycle {record.cycle} leaves with a bad CRC "
                       f"({flit.crc:#010x}, zlib {crc32(flit.body()):#010x})")
        if flit.high or flit.ftype == 3:
            self.error(f"{side}: flit at cycle {record.cycle} has a reserved type or high bits")
        if flit.ftype != FT_PROT and flit.seq != 0:
            self.error(f"{side}: {flit.ftype=} flit at cycle {record.cycle} has sequence {flit.seq}")
        previous = self.last_start[side]
        self.last_start[side] = record.cycle
        if flit.ftype == FT_INIT:
            init = unpack_init_unit(flit.units[0])
            # A new handshake follows a link reset or starts with seen clear. Its first flit may
            # have seen set already, when a peer init flit came in before it was built.
            pending = self.epoch_after[side] is not None and record.cycle > self.epoch_after[side]
            fresh = pending or not init["seen"] and (
                self.last_type[side] not in (None, FT_INIT) or self.last_init_seen[side])
            if pending:
                self.epoch_after[side] = None
            if fresh:
                record.epoch_start = True
                self.link_reset_seen(side)
            elif self.last_type[side] is None:
                record.epoch_start = True
            if self.left_init[side]:
                record.echo = True
                self.echoes[side] += 1
                if not init["seen"]:
                    self.error(f"{side}: init flit with seen clear after leaving INIT at cycle {record.cycle}")
                elif self.echo_due[side] < -ECHO_SLACK:
                    self.error(f"{side}: init flit after leaving INIT at cycle {record.cycle} answers no "
                               f"init flit received")
                self.echo_due[side] -= 1
            self.last_init_seen[side] = init["seen"]
            if init["seen"] and self.got_seen[side]:
                self.seen_sent_after[side] += 1
                self._check_boot(side)
            if any(flit.units[1:]) or init["rest"] or init["version"] != 1:
                self.error(f"{side}: malformed init flit at cycle {record.cycle}")
            if flit.ack or flit.nak or flit.replayed:
                self.error(f"{side}: init flit with link fields set at cycle {record.cycle}")
        else:
            if previous is not None and self.last_type[side] is not None:
                record.gap = record.cycle - previous
                if self.left_init[side]:
                    self.quiet_max[side] = max(self.quiet_max[side], record.gap)
                    if record.gap > 2 + KEEP_ALIVE + KEEP_ALIVE_SLACK:
                        self.error(f"{side}: {record.gap} cycles between flit starts at cycle {record.cycle}, "
                                   f"no keep-alive idle flit after {KEEP_ALIVE} quiet cycles")
            if not self.left_init[side]:
                if self.last_type[side] == FT_INIT and not self.booted[side]:
                    self.error(f"{side}: left INIT at cycle {record.cycle} with {self.seen_sent_after[side]} "
                               f"init flits with seen set sent after the first received")
                if flit.ftype != FT_IDLE:
                    self.error(f"{side}: first flit after INIT at cycle {record.cycle} is not an idle flit")
                self.left_init[side] = True
        if flit.ftype == FT_IDLE and any(flit.units[1:]):
            self.error(f"{side}: idle flit with nonzero units at cycle {record.cycle}")
        self.last_type[side] = flit.ftype
        if flit.ftype == FT_PROT and not flit.replayed:
            try:
                record.messages, tally = self.tx_parser[side].feed(flit)
            except ProtocolError as exc:
                self.error(f"{side}: {exc}")
                self.tx_parser[side].reset()
                record.messages, tally = [], None
            if tally is not None:
                for problem in tally.cap_violations():
                    self.error(f"{side}: flit {flit.seq} breaks a per-flit cap: {problem}")
                for problem in placement_problems(self.tx_parser[side].started, record.messages):
                    self.error(f"{side}: flit {flit.seq}: {problem}")
                for message in record.messages:
                    for problem in write_problems(message):
                        self.error(f"{side}: {problem}")
        if self.keep_log:
            self.tx_log[side].append(record)
        for listener in self.tx_listeners:
            listener(record)

    def link_reset_seen(self, side):
        """The side went back to init flits: its link layer was reset."""
        if self.booted[side] and self.log:
            self.log.info(f"{side}: link layer reset seen on the wire")
        self.tx_parser[side].reset()
        self.rx_parser[side].reset()
        self.expected[side] = 0
        self.booted[side] = False
        self.sent_seen[side] = False
        self.seen_sent_after[side] = 0
        self.got_seen[side] = False
        self.left_init[side] = False
        self.peer_flit_seen[side] = False
        self.echo_due[side] = 0

    def rx_reset(self, side, cycle):
        """The side's link layer was reset in this cycle; its receiver starts over at once and its
        next init flit that starts later opens a new handshake."""
        self.epoch_after[side] = cycle
        self.rx_parser[side].reset()
        self.expected[side] = 0
        self.booted[side] = False
        self.sent_seen[side] = False
        self.seen_sent_after[side] = 0
        self.got_seen[side] = False

    def _check_boot(self, side):
        # INIT is left once eight init flits with seen set follow the first one received
        if self.got_seen[side] and self.seen_sent_after[side] >= 8:
            self.booted[side] = True

    def _launch(self, direction, record, beat0, beat1, time0, time1):
        direction.counts["flits"] += 1
        flit = record.flit
        if direction.mutate is not None:
            changed = direction.mutate(record)
            if changed is not None:
                direction.counts["mutated"] += 1
                record.fate = "mutated"
                beat0, beat1 = changed.beats()
                record.flit = flit = changed
        if direction.drop_select is not None and direction.drop_select(record):
            direction.counts["dropped"] += 1
            record.fate = "dropped"
            return
        # err_select answers 2 to put pcs_rx_err on beat 1
        err = int(direction.err_select(record) or 0) if direction.err_select is not None else 0
        corrupt = not err and bool(
            (direction.corrupt_select is not None and direction.corrupt_select(record))
            or (direction.corrupt_rate and direction.rng.random() < direction.corrupt_rate))
        if corrupt:
            bit = direction.rng.randrange(2048)
            if bit < 1024:
                beat0 ^= 1 << bit
            else:
                beat1 ^= 1 << (bit - 1024)
        if corrupt or err:
            direction.counts["corrupted"] += 1
            record.fate = "corrupted"
        shift = direction.delay * self.periods[direction.receiver]
        direction.in_flight.append(Beat(time0 + shift, 1, beat0, int(err == 1), False, record))
        direction.in_flight.append(Beat(time1 + shift, 0, beat1, int(err == 2), True, record))

    # RECEIVER SIDE

    def next_rx(self, side, cycle, time):
        """Called at each receiver clock edge; returns the pcs_rx beat to drive or None."""
        direction = self.dirs[PEER[side]]
        if not direction.in_flight and not direction.elastic:
            return None
        while direction.in_flight and direction.in_flight[0].due <= time:
            direction.elastic.append(direction.in_flight.popleft())
        backlog = len(direction.elastic)
        direction.elastic_max = max(direction.elastic_max, backlog)
        if direction.elastic_depth and backlog > direction.elastic_depth:
            if not direction.overflow:
                self.error(f"{side}: elastic buffer overflow ({backlog} beats) at cycle {cycle}")
            direction.overflow += 1
        if not direction.elastic:
            return None
        beat = direction.elastic.popleft()
        if beat.last:
            self._received(side, cycle, beat.record)
        return beat

    def _received(self, side, cycle, tx):
        flit = tx.flit
        good = tx.fate in ("pass", "mutated")
        record = RxRecord(side=side, cycle=cycle, flit=flit, good=good, accepted=False, tx=tx)
        if good and flit.ftype == FT_INIT:
            if unpack_init_unit(flit.units[0])["seen"]:
                self.got_seen[side] = True
                self._check_boot(side)
                if self.booted[side] and not self.peer_flit_seen[side]:
                    self.echo_due[side] += 1
        elif good and self.booted[side]:
            # only a peer flit that comes after this side has left INIT ends the echoes
            self.peer_flit_seen[side] = True
        if good and flit.ftype == FT_PROT and self.booted[side] and flit.seq == self.expected[side]:
            record.accepted = True
            self.expected[side] = (self.expected[side] + 1) % SEQ_MOD
            try:
                record.messages, _ = self.rx_parser[side].feed(flit)
            except ProtocolError as exc:
                self.error(f"{side}: received {exc}")
                self.rx_parser[side].reset()
        if self.keep_log:
            self.rx_log[side].append(record)
        for listener in self.rx_listeners:
            listener(record)


class CreditAudit:
    """Credit conservation per direction and channel, from the decoded flits."""

    def __init__(self, link, coherent=False):
        self.link = link
        self.channels = [c for c in CHANNELS if coherent or c != "snp"]
        self.errors = []
        self.state = {}
        for sender in ("a", "b"):
            self._clear(sender)
        link.tx_listeners.append(self.on_tx)
        link.rx_listeners.append(self.on_rx)
        self.max_outstanding = {s: {c: 0 for c in self.channels} for s in ("a", "b")}

    def _clear(self, sender):
        self.state[sender] = {
            "armed": False,
            "grant": None,
            "sent": {c: 0 for c in self.channels},
            "returned": {c: 0 for c in self.channels},
            "last_cu": {c: 0 for c in self.channels},
        }

    def link_reset(self, side):
        """Both directions start over: the side's credits and the peer's credits at the side."""
        self._clear(side)
        self._clear(PEER[side])

    def on_tx(self, record):
        side = record.side
        flit = record.flit
        if flit.ftype == FT_INIT:
            # echo flits after INIT leave the credits alone
            if record.epoch_start:
                if self.state[side]["armed"] or self.state[side]["grant"] is not None:
                    self._clear(side)
                peer = PEER[side]
                if self.state[peer]["armed"]:
                    self._clear(peer)
            return
        state = self.state[side]
        for message in record.messages:
            if message.op == OP_GRANT:
                # this grant gives the peer its credits
                self.state[PEER[side]]["grant"] = {c: message[c] for c in self.channels}
                self.state[PEER[side]]["armed"] = True
                continue
            for channel in message_channels(message.op):
                if channel in state["sent"]:
                    state["sent"][channel] += 1
        if state["armed"]:
            for channel in self.channels:
                outstanding = state["sent"][channel] - state["returned"][channel]
                self.max_outstanding[side][channel] = max(self.max_outstanding[side][channel], outstanding)
                if outstanding > state["grant"][channel]:
                    self.errors.append(
                        f"{side}->{PEER[side]} {channel}: {outstanding} messages outstanding "
                        f"against {state['grant'][channel]} credits at cycle {record.cycle}")

    def on_rx(self, record):
        # credit units coming back to the side that receives them
        side = record.side
        flit = record.flit
        if not record.good or not flit.cu or flit.ftype == FT_INIT:
            return
        state = self.state[side]
        if not state["armed"]:
            return
        counts = unpack_credit_unit(flit.units[0])
        for channel in self.channels:
            step = (counts[channel] - state["last_cu"][channel]) % SEQ_MOD
            state["last_cu"][channel] = counts[channel]
            state["returned"][channel] += step
            if state["returned"][channel] > state["sent"][channel]:
                self.errors.append(
                    f"{PEER[side]} returned {state['returned'][channel]} {channel} credits to {side} "
                    f"for {state['sent'][channel]} messages, cycle {record.cycle}")

    def balanced(self):
        found = []
        for side in ("a", "b"):
            state = self.state[side]
            if not state["armed"]:
                continue
            for channel in self.channels:
                if state["sent"][channel] != state["returned"][channel]:
                    found.append(f"{side}->{PEER[side]} {channel}: sent {state['sent'][channel]}, "
                                 f"returned {state['returned'][channel]}")
        return found
