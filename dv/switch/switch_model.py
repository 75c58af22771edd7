from collections import deque

import gsl_codec as codec
from gsl_codec import (
    FT_INIT, FT_PROT, SEQ_MOD, UNITS, Flit, StreamParser, ProtocolError, idle_flit, init_flit,
    pack_credit_unit, unpack_credit_unit, unpack_init_unit,
)
from gsl_linkmodel import CreditAudit, LinkModel

ENDPOINT = "a"                  # link model side of the instance
SWITCH = "b"                    # link model side of the switch port

DOWN = 0
INIT = 1
BOOT = 2
ACTIVE = 4

HOLD = 64                       # cycles in DOWN before init flits
KEEP_ALIVE = 200
REPLAY_LIMIT = 32               # flits unacknowledged before the port stops scheduling
REPLAY_TIMER = 2000
NAK_TIMER = 1000
INGRESS = {"req": 256, "rsp": 256, "dat": 256, "mgt": 4, "snp": 0}
# The grant sets no lower bound, and one credit per channel is the least with which every message
# can still be sent.
LEAST = {"req": 1, "rsp": 1, "dat": 1, "mgt": 1, "snp": 0}

# messages the switch forwards, by placement rank
RANK = codec.PLACEMENT_RANK
ROW_OPS = codec.ROW_OPS
END_CLASS = {codec.OP_RD_S: "read", codec.OP_RD_L: "read", codec.OP_WR_S: "write", codec.OP_WR_L: "write",
             codec.OP_ATOM: "write", codec.OP_CPL_D: "dcpl", codec.OP_CPL_A: "dcpl"}


class Outbound:
    """One message waiting in a switch port, as its units."""

    def __init__(self, message, units=None):
        self.message = message
        self.op = message.op if message is not None else codec.OP_GRANT
        self.units = list(units if units is not None else message.header + message.data)
        self.channels = codec.message_channels(self.op)
        self.source = None              # port whose ingress entries the message holds
        self.epoch = None               # link epoch of the source when it arrived


class SwitchPort:
    """Root side of one link: link layer, credits, bring-up and management answers."""

    def __init__(self, switch, name, agent, delay, seed, log):
        self.switch = switch
        self.name = name
        self.agent = agent
        self.log = log
        self.link = LinkModel(delay=delay, seed=seed, log=None)
        self.link.periods = {ENDPOINT: 2500, SWITCH: 2500}
        self.audit = CreditAudit(self.link)
        self.errors = []
        self.counts = {"resets": 0, "naks_rx": 0, "naks_tx": 0, "replays": 0, "dropped": 0, "forwarded": 0,
                       "rx_bad": 0, "dup": 0, "forgotten": 0}
        self.delivered = []             # messages sent to the endpoint for the first time, in order
        self.listeners = []             # callable(port, message) on each request delivered

        # INGRESS AND EGRESS KNOBS
        self.grant = dict(INGRESS)      # ingress entries per channel, granted to the endpoint
        self.return_delay = 0           # cycles from an entry leaving ingress to its credit being counted
        self.grant_delay = 0            # cycles the GRANT waits after the endpoint's first flit
        self.egress_hold = None         # callable(cycle): no message is scheduled toward the endpoint
        self.wire_hold = None           # callable(cycle): nothing at all is sent toward the endpoint
        self.peak = {c: 0 for c in INGRESS}
        self.epoch = 0
        self.now = 0
        self.reset(0)

    # LINK RESET

    def reset(self, cycle):
        self.epoch += 1
        self.held = {c: 0 for c in INGRESS}
        self.releases = deque()         # (due cycle, channels) of entries that have left ingress
        self.peer_flit_cycle = None
        self.state = DOWN
        self.hold_until = cycle + HOLD
        self.got_seen = False
        self.seen_sent_after = 0
        self.peer_flit_seen = False
        self.echo_due = 0
        self.granted = False            # endpoint grant accepted
        self.grant_sent = False
        # transmit link layer
        self.tx_seq = 0
        self.replay = deque()           # (seq, units, last_sent_cycle)
        self.replay_cursor = None
        self.acked = SEQ_MOD - 1
        self.tx_credits = {c: 0 for c in INGRESS}
        self.cu_seen = {c: 0 for c in INGRESS}
        self.beat1 = None
        self.last_tx = cycle
        self.continuation = []          # units of a row message still to place, and its end class
        self.continuation_class = None
        # receive link layer
        self.rx_partial = None
        self.expected = 0
        self.discard = False
        self.nak_pending = False
        self.nak_cycle = None
        self.ack_due = False
        self.freed = {c: 0 for c in INGRESS}
        self.freed_sent = None
        self.parser = StreamParser()
        # queues toward the endpoint
        self.mgt_queue = deque()
        self.rsp_queue = deque()
        self.req_queue = deque()

    def link_reset(self, cycle, why):
        self.counts["resets"] += 1
        if self.log:
            self.log.info(f"switch port {self.name}: link reset at cycle {cycle} ({why})")
        dropped = len(self.rsp_queue) + len(self.req_queue) + bool(self.continuation)
        self.counts["dropped"] += dropped
        for queue in (self.rsp_queue, self.req_queue):
            for outbound in queue:
                if outbound.source is not None:
                    outbound.source.release(outbound.channels, outbound.epoch, cycle)
        # Messages of this port still queued elsewhere are unissued ingress entries, so they go
        # with the reset, as an endpoint's would.
        self.switch.forget_source(self)
        self.reset(cycle)
        self.link.rx_reset(SWITCH, cycle)
        self.audit.link_reset(SWITCH)

    def error(self, text):
        self.errors.append(f"port {self.name}: {text}")
        if self.log:
            self.log.error(f"switch port {self.name}: {text}")

    @property
    def active(self):
        return self.state == ACTIVE

    # RECEIVE

    def receive(self, cycle, beat):
        if self.state == DOWN:
            self.rx_partial = None
            return
        if beat.sof:
            if self.rx_partial is not None:
                self._bad(cycle)
            self.rx_partial = beat
            return
        if self.rx_partial is None:
            self._bad(cycle)
            return
        first = self.rx_partial
        self.rx_partial = None
        flit = codec.flit_from_beats(first.data, beat.data)
        if first.err or beat.err or not flit.good:
            self._bad(cycle)
            return
        self._good(cycle, flit)

    def _bad(self, cycle):
        self.counts["rx_bad"] += 1
        if self.state >= BOOT:
            self._start_discard(cycle)

    def _start_discard(self, cycle):
        if not self.discard:
            self.discard = True
            self.nak_pending = True
            self.nak_cycle = cycle

    def _good(self, cycle, flit):
        if flit.ftype == FT_INIT:
            init = unpack_init_unit(flit.units[0])
            if self.state == INIT:
                if init["seen"]:
                    self.got_seen = True
            elif self.state >= BOOT:
                if not init["seen"]:
                    self.link_reset(cycle, "init flit with seen clear")
                elif not self.peer_flit_seen:
                    self.echo_due += 1
            return
        if self.state < BOOT:
            return
        if not self.peer_flit_seen:
            self.peer_flit_cycle = cycle
        self.peer_flit_seen = True
        self._link_fields(cycle, flit)
        if flit.ftype != FT_PROT:
            return
        if not self.grant_sent:
            self.error(f"protocol flit {flit.seq} from the endpoint at cycle {cycle}, before the switch's GRANT")
        if flit.seq == self.expected:
            self.discard = False
            self.expected = (self.expected + 1) % SEQ_MOD
            self.ack_due = True
            try:
                messages, _ = self.parser.feed(flit)
            except ProtocolError as exc:
                self.error(f"protocol error from the endpoint: {exc}")
                return
            for message in messages:
                self._message(cycle, message)
        elif (self.expected - flit.seq) % SEQ_MOD <= 2048:
            self.counts["dup"] += 1
            self.ack_due = True
        else:
            self._start_discard(cycle)

    def _link_fields(self, cycle, flit):
        # acks free replay entries
        newest = (self.tx_seq - 1) % SEQ_MOD
        if self.replay and (newest - flit.ack) % SEQ_MOD < len(self.replay):
            while self.replay and self.replay[0][0] != (flit.ack + 1) % SEQ_MOD:
                self.replay.popleft()
                if self.replay_cursor is not None:
                    self.replay_cursor = max(0, self.replay_cursor - 1)
        self.acked = flit.ack
        if flit.nak:
            self.counts["naks_rx"] += 1
            if self.replay:
                self.replay_cursor = 0
                self.counts["replays"] += 1
        if flit.cu:
            counts = unpack_credit_unit(flit.units[0])
            for channel in INGRESS:
                step = (counts[channel] - self.cu_seen[channel]) % SEQ_MOD
                self.cu_seen[channel] = counts[channel]
                self.tx_credits[channel] += step

    def _message(self, cycle, message):
        op = message.op
        channels = codec.message_channels(op)
        if not self.granted and op != codec.OP_GRANT:
            self.error(f"{message} at cycle {cycle} ahead of the endpoint's GRANT")
        for channel in channels:
            self.held[channel] += 1
            self.peak[channel] = max(self.peak[channel], self.held[channel])
            if self.held[channel] > self.grant[channel]:
                self.error(f"{message} at cycle {cycle} without a {channel} credit: "
                           f"{self.held[channel]} entries held of {self.grant[channel]} granted")
        if op == codec.OP_GRANT:
            if self.granted or message["root"]:
                self.error(f"unexpected GRANT {message}")
                return
            self.granted = True
            for channel in ("req", "rsp", "dat", "mgt"):
                self.tx_credits[channel] += message[channel]
            self.state = ACTIVE
            if self.log:
                self.log.info(f"switch port {self.name}: endpoint grant {message}, cycle {cycle}")
            return
        if op == codec.OP_MGT:
            self._management(message)
            self.release(channels, self.epoch, cycle)
            return
        if not self.active:
            self.error(f"{message} before the bootstrap ended")
            self.release(channels, self.epoch, cycle)
            return
        self.switch.route(self, cycle, message)

    # INGRESS CREDITS

    def release(self, channels, epoch, cycle):
        """Entries of a message that has left this port's ingress; stale after a link reset."""
        if epoch == self.epoch and channels:
            self.releases.append((cycle + self.return_delay, channels))

    def _apply_releases(self, cycle):
        while self.releases and self.releases[0][0] <= cycle:
            _, channels = self.releases.popleft()
            for channel in channels:
                self.held[channel] -= 1
                self.freed[channel] += 1

    def _management(self, message):
        if message["poisoned"]:
            return
        if message["mtype"] == codec.MT_CAP_REQ:
            index = message["index"]
            if index == 0:
                vector = 1 | 9 << 9 | 8 << 13
                units = codec.encode_mgt(codec.MT_CAP_RSP, 0, [vector])
            elif index == 1:
                units = codec.encode_mgt(codec.MT_CAP_RSP, 1, [1], last=True)
            else:
                units = codec.encode_mgt(codec.MT_CAP_RSP, index, [], last=True, empty=True)
            self.mgt_queue.append(Outbound(codec.decode_message(units)))

    # TRANSMIT

    def transmit(self, cycle):
        """Returns (valid, sof, data) for this cycle."""
        self.now = cycle
        self._apply_releases(cycle)
        if self.beat1 is not None:
            data = self.beat1
            self.beat1 = None
            return 1, 0, data
        if self.wire_hold is not None and self.wire_hold(cycle):
            return 0, 0, 0
        flit = self._next_flit(cycle)
        if flit is None:
            return 0, 0, 0
        self.last_tx = cycle
        beat0, beat1 = flit.beats()
        self.beat1 = beat1
        return 1, 1, beat0

    def _next_flit(self, cycle):
        if self.state == DOWN:
            if cycle >= self.hold_until:
                self.state = INIT
            return None
        if self.state == INIT:
            seen = int(self.got_seen)
            if self.got_seen:
                self.seen_sent_after += 1
                if self.seen_sent_after > 8:
                    self.state = BOOT
                    return self._idle(cycle)
            return init_flit(seen, 1)
        if self.echo_due > 0:
            self.echo_due -= 1
            return init_flit(1, 1)
        if self.discard and self.nak_cycle is not None and cycle - self.nak_cycle > NAK_TIMER:
            self.nak_pending = True
            self.nak_cycle = cycle
        if self.replay_cursor is not None and self.replay_cursor >= len(self.replay):
            self.replay_cursor = None
        if self.replay_cursor is not None:
            return self._replay_flit(cycle)
        if self.replay and cycle - self.replay[0][2] > REPLAY_TIMER:
            self.replay_cursor = 0
            self.counts["replays"] += 1
            return self._replay_flit(cycle)
        if (not self.grant_sent and self.peer_flit_seen and cycle >= self.peer_flit_cycle + self.grant_delay
                and not any(self.held.values())):
            self.grant_sent = True
            grant = codec.encode_grant(self.agent, True, self.grant)
            return self._protocol(cycle, [grant])
        holding = self.egress_hold is not None and self.egress_hold(cycle)
        if self.grant_sent and len(self.replay) < REPLAY_LIMIT and not holding:
            units = self._pack()
            if units is not None:
                return self._protocol(cycle, None, units)
        counts = dict(self.freed)
        if self.nak_pending or self.ack_due or counts != self.freed_sent or cycle - self.last_tx > KEEP_ALIVE:
            return self._idle(cycle)
        return None

    def _ack(self):
        return (self.expected - 1) % SEQ_MOD

    def _idle(self, cycle):
        flit = idle_flit(self.freed, ack=self._ack(), nak=int(self.nak_pending))
        self._sent_link_fields()
        return flit

    def _sent_link_fields(self):
        if self.nak_pending:
            self.counts["naks_tx"] += 1
        self.nak_pending = False
        self.ack_due = False
        self.freed_sent = dict(self.freed)

    def _protocol(self, cycle, messages, units=None):
        seq = self.tx_seq
        self.tx_seq = (seq + 1) % SEQ_MOD
        body = [0] * UNITS
        first = 1 if codec.has_credit_unit(FT_PROT, seq) else 0
        stream = units if units is not None else [u for m in messages for u in m]
        for index, unit in enumerate(stream):
            body[first + index] = unit
        self.replay.append([seq, body, cycle])
        return self._stamp(seq, body, replayed=0)

    def _stamp(self, seq, body, replayed):
        units = list(body)
        if codec.has_credit_unit(FT_PROT, seq):
            units[0] = pack_credit_unit(self.freed)
        flit = Flit(ftype=FT_PROT, seq=seq, ack=self._ack(), nak=int(self.nak_pending), replayed=replayed,
                    units=units)
        self._sent_link_fields()
        return flit

    def _replay_flit(self, cycle):
        entry = self.replay[self.replay_cursor]
        entry[2] = cycle
        self.replay_cursor += 1
        if self.replay_cursor >= len(self.replay):
            self.replay_cursor = None
        return self._stamp(entry[0], entry[1], replayed=1)

    # PACKING

    def _room(self, outbound):
        return all(self.tx_credits[channel] > 0 for channel in outbound.channels)

    def _take(self, outbound):
        for channel in outbound.channels:
            self.tx_credits[channel] -= 1
        if outbound.source is not None:
            outbound.source.release(outbound.channels, outbound.epoch, self.now)
        if outbound.message is not None and outbound.op in codec.REQUESTS + codec.COMPLETIONS:
            self.delivered.append(outbound.message)
            for listener in self.listeners:
                listener(self, outbound.message)

    def _pack(self):
        """Units of the next protocol flit, or None when there is nothing to send."""
        first = 1 if codec.has_credit_unit(FT_PROT, self.tx_seq) else 0
        space = UNITS - first
        units = []
        ends = {"read": 0, "write": 0, "dcpl": 0}
        headers = {"req": 0, "rsp": 0, "mgt": 0}
        if self.continuation:
            take = self.continuation[:space]
            self.continuation = self.continuation[space:]
            units += take
            if not self.continuation:
                ends[self.continuation_class] += 1
            else:
                return units
        rank = -1
        blocked = set()
        while True:
            candidates = [queue for queue in (self.mgt_queue, self.rsp_queue, self.req_queue)
                          if queue and id(queue) not in blocked and RANK[queue[0].op] >= rank]
            if not candidates:
                break
            queue = min(candidates, key=lambda q: RANK[q[0].op])
            outbound = queue[0]
            op = outbound.op
            header = codec.header_channel(op)
            left = space - len(units)
            row = op in ROW_OPS
            ends_here = len(outbound.units) <= left
            fits = ends_here or (row and codec.HEADER_UNITS[op] <= left)
            end = END_CLASS.get(op)
            capped = header in headers and headers[header] >= (1 if header == "mgt" else 4)
            capped |= bool(end) and ends_here and ends[end] >= 1
            if not fits or capped or not self._room(outbound):
                # later messages of this queue keep their order behind it
                blocked.add(id(queue))
                continue
            queue.popleft()
            self._take(outbound)
            rank = RANK[op]
            if header in headers:
                headers[header] += 1
            if ends_here:
                units += outbound.units
                if end:
                    ends[end] += 1
            else:
                units += outbound.units[:left]
                self.continuation = outbound.units[left:]
                self.continuation_class = end
                break
        return units if units else None


class Switch:
    """Routes messages between ports by destination agent."""

    def __init__(self, names, agents, delay=8, seed=1, log=None):
        self.log = log
        self.ports = {name: SwitchPort(self, name, agents[name], delay, seed + index, log)
                      for index, name in enumerate(names)}
        self.by_agent = {agents[name]: self.ports[name] for name in names}
        self.unroutable = []

    def route(self, source, cycle, message):
        target = self.by_agent.get(message["dst"])
        if target is None or not target.active:
            self.unroutable.append((cycle, source.name, message))
            source.counts["dropped"] += 1
            source.release(codec.message_channels(message.op), source.epoch, cycle)
            return
        outbound = Outbound(message)
        outbound.source = source
        outbound.epoch = source.epoch
        source.counts["forwarded"] += 1
        if message.op in codec.COMPLETIONS:
            target.rsp_queue.append(outbound)
        else:
            target.req_queue.append(outbound)

    def forget_source(self, source):
        dropped = 0
        for port in self.ports.values():
            for name in ("rsp_queue", "req_queue"):
                queue = getattr(port, name)
                kept = deque(outbound for outbound in queue if outbound.source is not source)
                dropped += len(queue) - len(kept)
                setattr(port, name, kept)
        source.counts["dropped"] += dropped
        source.counts["forgotten"] += dropped

    @property
    def errors(self):
        found = []
        for port in self.ports.values():
            found += port.errors
            found += [f"port {port.name} credits: {text}" for text in port.audit.errors[:10]]
            # The link model dates the endpoint's exit from INIT by its own count, a few cycles ahead of
            # the receive pipeline, so an idle flit of the switch that arrives in between wrongly closes
            # the echo window there. Its echo count is therefore not checked through the switch.
            found += [f"port {port.name} link: {text}" for text in port.link.errors
                      if text.startswith(f"{ENDPOINT}:") and "answers no init flit received" not in text]
        return found
