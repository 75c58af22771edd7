from collections import defaultdict, deque
from dataclasses import dataclass

from gsl_codec import OP_GO, OP_SNP, OP_SRSP

PEER = {"a": "b", "b": "a"}
CHANNELS = ("snp", "srsp", "go")
OPCODE = {"snp": OP_SNP, "srsp": OP_SRSP, "go": OP_GO}
CHANNEL_OF = {op: name for name, op in OPCODE.items()}

# handshakes in one cycle are taken in this order, so a GO counts as earlier than a snoop
ACCEPT_ORDER = ("go", "srsp", "snp")


@dataclass
class CohMessage:
    channel: str
    sender: str
    dst: int
    txn: int
    ctype: int
    line: int
    cycle: int                          # coh_<channel>_tx handshake, sender's cycles
    order: int                          # acceptance order at the sender, all channels
    epoch: int = 0                      # sender's link-reset count at acceptance
    packed: int = None                  # pcs_tx cycle of the flit holding the header
    gos_before: int = None              # SNP: GOs packed ahead of it since the last link reset
    delivered: int = None               # coh_<channel>_rx handshake, receiver's cycles
    lossy: bool = False                 # a link reset may have dropped it
    time: int = 0                       # simulation time of acceptance
    dropped: bool = False               # must never be delivered
    dropped_at: int = None              # sender's link reset cycle that dropped it
    waited_for_go: bool = False

    def key(self):
        return (self.channel, self.txn, self.ctype, self.line if self.channel != "srsp" else 0)


class GslCohModel:
    """Coherence channels of the coherent-attach build, one direction per sending side."""

    def __init__(self, agents, tracker):
        self.agents = agents
        self.tracker = tracker
        self.errors = []
        self.order = {"a": 0, "b": 0}
        self.accepted = {"a": [], "b": []}
        self.unpacked = {"a": defaultdict(deque), "b": defaultdict(deque)}
        self.undelivered = {"a": defaultdict(deque), "b": defaultdict(deque)}
        self.packed_gos = {"a": 0, "b": 0}
        self.delivered_gos = {"a": 0, "b": 0}
        self.epoch = {"a": 0, "b": 0}
        self.go_grants = {"a": [], "b": []}
        self.go_accepts = {"a": [], "b": []}
        self.tx_latency = {c: [] for c in CHANNELS}
        self.rx_latency = {c: [] for c in CHANNELS}
        self.rx_arrival = {"a": defaultdict(deque), "b": defaultdict(deque)}
        self.reset_times = {"a": [], "b": []}
        self.counts = defaultdict(int)
        self.lost = []

    def error(self, text):
        self.errors.append(text)

    # SENDER PORT

    def accept(self, side, channel, cycle, dst, txn, ctype, line=0, time=0, active=True):
        message = CohMessage(channel, side, dst, txn, ctype, line if channel != "srsp" else 0, cycle,
                             self.order[side], self.epoch[side], time=time)
        if not active:
            # taken while the link is not ACTIVE, so it is dropped
            message.dropped = True
            message.lossy = True
        self.order[side] += 1
        self.accepted[side].append(message)
        self.unpacked[side][message.key()].append(message)
        if channel == "go":
            self.go_accepts[side].append(cycle)
        self.counts[f"accepted_{channel}"] += 1
        return message

    def _earlier_gos(self, side, snoop, packed_only):
        found = []
        for queue in self.unpacked[side].values():
            for message in queue:
                if message.channel == "go" and message.line == snoop.line and message.order < snoop.order:
                    found.append(message)
        if not packed_only:
            for queue in self.undelivered[side].values():
                for message in queue:
                    if message.channel == "go" and message.line == snoop.line and message.order < snoop.order:
                        found.append(message)
        # a GO that a link reset may have dropped no longer holds back a later snoop
        return [go for go in found if not go.lossy or go.epoch == snoop.epoch and snoop.lossy]

    def _unpacked_before(self, side, entry):
        return [m for queue in self.unpacked[side].values() for m in queue
                if m.order < entry.order and not m.lossy]

    def _undelivered_before(self, side, entry):
        found = []
        for table in (self.unpacked[side], self.undelivered[side]):
            found += [m for queue in table.values() for m in queue if m.order < entry.order and not m.lossy]
        return found

    # WIRE, NEW PROTOCOL FLITS ONLY

    def packed(self, side, cycle, message, agent_id):
        channel = CHANNEL_OF[message.op]
        line = message["line"] if channel != "srsp" else 0
        key = (channel, message["txn"], message["ctype"], line)
        queue = self.unpacked[side][key]
        if not queue:
            self.error(f"{side}: {channel.upper()} txn {message['txn']:#x} line {line:#x} packed at cycle "
                       f"{cycle} matches no accepted message")
            return
        entry = queue.popleft()
        if entry.dropped and entry.dropped_at is not None and cycle <= entry.dropped_at:
            # its flit was already on pcs_tx at the link reset and is finished
            entry.dropped = False
        if entry.dropped:
            self.error(f"{side}: {channel.upper()} txn {entry.txn:#x} taken while the link was not ACTIVE "
                       f"was packed at cycle {cycle}")
        for other in self._unpacked_before(side, entry):
            if other.channel == "go" and channel == "go":
                self.error(f"{side}: GO txn {entry.txn:#x} packed at cycle {cycle} ahead of GO txn "
                           f"{other.txn:#x} accepted before it")
            elif other.channel == "snp" and channel == "snp" and other.line == entry.line:
                self.error(f"{side}: SNP txn {entry.txn:#x} packed at cycle {cycle} ahead of SNP txn "
                           f"{other.txn:#x} to the same line accepted before it")
        if message["dst"] != entry.dst or message["src"] != agent_id:
            self.error(f"{side}: {channel.upper()} txn {entry.txn:#x} packed with destination "
                       f"{message['dst']:#x} source {message['src']:#x}, expected {entry.dst:#x} and "
                       f"{agent_id:#x}")
        entry.packed = cycle
        self.tx_latency[channel].append((cycle - entry.cycle, entry))
        if channel == "go":
            self.packed_gos[side] += 1
            self.go_grants[side].append(cycle)
        elif channel == "snp":
            entry.gos_before = self.packed_gos[side]
            for go in self._earlier_gos(side, entry, packed_only=True):
                self.error(f"{side}: SNP txn {entry.txn:#x} to line {entry.line:#x} packed at cycle {cycle} "
                           f"ahead of GO txn {go.txn:#x} accepted at cycle {go.cycle}")
        self.undelivered[side][key].append(entry)

    # RECEIVER PORT

    def arrived(self, side, cycle, message):
        """A coherence message in a flit accepted on pcs_rx."""
        self.rx_arrival[side][CHANNEL_OF[message.op]].append(cycle)

    def delivered(self, side, channel, cycle, agent, txn, ctype, line=0, time=None):
        sender = PEER[side]
        key = (channel, txn, ctype, line if channel != "srsp" else 0)
        queue = self.undelivered[sender][key]
        if not queue:
            early = self.unpacked[sender][key]
            if early:
                # the wire monitor has not decoded the flit yet, which cannot happen in order
                self.error(f"{side}: {channel.upper()} txn {txn:#x} delivered at cycle {cycle} before its "
                           f"flit was seen on the wire")
                queue = early
            else:
                self.error(f"{side}: {channel.upper()} txn {txn:#x} type {ctype} line {line:#x} delivered at "
                           f"cycle {cycle}, never accepted or delivered twice")
                return None
        entry = queue.popleft()
        entry.delivered = cycle
        self.counts[f"delivered_{channel}"] += 1
        if entry.dropped:
            self.error(f"{side}: {channel.upper()} txn {txn:#x} delivered at cycle {cycle}, but it was taken "
                       f"while the link was not ACTIVE or held at a link reset of its sender")
        elif time is not None and any(entry.time < reset < time for reset in self.reset_times[side]):
            self.error(f"{side}: {channel.upper()} txn {txn:#x} accepted before a link reset of {side} was "
                       f"delivered after it, at cycle {cycle}")
        if agent != self.agents[sender]:
            self.error(f"{side}: {channel.upper()} txn {txn:#x} delivered with agent {agent:#x}, expected "
                       f"the source {self.agents[sender]:#x}")
        arrivals = self.rx_arrival[side][channel]
        if arrivals:
            self.rx_latency[channel].append((cycle - arrivals.popleft(), entry))
        for other in self._undelivered_before(sender, entry):
            if other.channel == channel and (channel != "snp" or other.line == entry.line):
                self.error(f"{side}: {channel.upper()} txn {txn:#x} delivered at cycle {cycle} ahead of "
                           f"{channel.upper()} txn {other.txn:#x} accepted before it")
                break
        if channel == "go":
            self.delivered_gos[side] += 1
        elif channel == "snp":
            if entry.gos_before is not None and self.delivered_gos[side] < entry.gos_before:
                self.error(f"{side}: SNP txn {txn:#x} delivered at cycle {cycle} after "
                           f"{self.delivered_gos[side]} GOs, but {entry.gos_before} were packed before it")
            for go in self._earlier_gos(sender, entry, packed_only=False):
                self.error(f"{side}: SNP txn {txn:#x} line {entry.line:#x} delivered at cycle {cycle} ahead of "
                           f"GO txn {go.txn:#x} accepted earlier on {sender} (cycle {go.cycle})")
            if any(m.channel == "go" and m.line == entry.line and m.order < entry.order
                   and m.delivered is not None for m in self.accepted[sender][-256:]):
                entry.waited_for_go = True
        return entry

    # LINK RESET

    def link_reset(self, side, time=0, cycle=None):
        """Messages not yet delivered in either direction may be lost; those still delivered count once.
        Those still held in the sender's transmit path are dropped and never delivered."""
        self.epoch[side] += 1
        self.reset_times[side].append(time)
        for queue in self.unpacked[side].values():
            for message in queue:
                message.dropped = True
                message.dropped_at = cycle
        for sender in (side, PEER[side]):
            for table in (self.unpacked[sender], self.undelivered[sender]):
                for queue in table.values():
                    for message in queue:
                        message.lossy = True
        self.packed_gos[side] = 0
        self.delivered_gos[PEER[side]] = 0
        self.rx_arrival[PEER[side]].clear()
        self.rx_arrival[side].clear()

    # CHECKS AT REST

    def outstanding(self, side=None):
        sides = (side,) if side else ("a", "b")
        count = 0
        for sender in sides:
            for table in (self.unpacked[sender], self.undelivered[sender]):
                count += sum(1 for queue in table.values() for m in queue if not m.lossy)
        return count

    def finish(self):
        for sender in ("a", "b"):
            for table in (self.unpacked[sender], self.undelivered[sender]):
                for queue in table.values():
                    for message in queue:
                        if message.lossy:
                            self.lost.append(message)
                            continue
                        where = "never packed" if message.packed is None else f"packed at {message.packed}"
                        self.error(f"{sender}: {message.channel.upper()} txn {message.txn:#x} accepted at cycle "
                                   f"{message.cycle} was never delivered ({where})")
        return self.errors

    def tracker_peak(self, side, latency):
        """Most GOs held at once, taking a GO's grant as its pcs_tx cycle less the calendar latency."""
        events = [(c, 0, 1) for c in self.go_accepts[side]] + [(c - latency, 1, -1) for c in self.go_grants[side]]
        held = peak = 0
        for _, _, step in sorted(events):
            held += step
            peak = max(peak, held)
        return peak


class GslCohModelOwnReset(GslCohModel):
    """The receiver's GO count restarts at its own link reset. When one side is reset alone the peer
    keeps delivering what it holds until its link reset follows, so the count must not restart earlier."""

    def link_reset(self, side, time=0, cycle=None):
        peer_count = self.delivered_gos[PEER[side]]
        super().link_reset(side, time=time, cycle=cycle)
        self.delivered_gos[PEER[side]] = peer_count
        self.delivered_gos[side] = 0
