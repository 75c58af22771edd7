"""Link-layer environment: packer and credit models, PCS channel and reference checks."""

import random
import zlib
from collections import deque

from cocotb.triggers import FallingEdge

SEQ_MOD = 4096
T_REPLAY = 24
LAT_LTX = 4  # handoff to the first beat on pcs_tx
LAT_LRX = 3  # last beat on pcs_rx to the receiver outputs
LAT_CAL = 14  # grant to the first beat on pcs_tx
START_LEAD = T_REPLAY - LAT_LRX - LAT_LTX  # NAK to the first replay read
GAP_WINDOW = 8192  # 4,096 flit slots
CREDIT_BOUND = 32
CU_CADENCE = 8
UNITS = 31
UNIT_MASK = (1 << 64) - 1
UNITS_MASK = (1 << (64 * UNITS)) - 1

FT_IDLE, FT_PROT, FT_INIT, FT_RSVD = 0, 1, 2, 3
LS_DOWN, LS_INIT, LS_BOOT, LS_CAP, LS_ACTIVE = 0, 1, 2, 3, 4

# Bits of the status vector of tb_link
S_TX_VALID, S_TX_SOF, S_STOP, S_GAP_REQ, S_ACK_SENT, S_INIT_SENT = 0, 1, 2, 3, 4, 5
S_FLIT_SENT, S_NAK_SENT, S_REPLAY_START, S_RETRY_LIMIT = 6, 7, 8, 9
S_FLIT_VALID, S_FLIT_CU, S_FLIT_REPLAYED, S_INIT_VALID, S_INIT_SEEN, S_INIT_ROOT = 10, 11, 12, 13, 14, 15
S_CU_VALID, S_PEER_ACK_VALID, S_PEER_NAK, S_ACK_DUE, S_NAK_PEND, S_BAD_FLIT, S_DUP = 16, 17, 18, 19, 20, 21, 22
RX_EVENTS = (S_FLIT_VALID, S_INIT_VALID, S_CU_VALID, S_PEER_ACK_VALID, S_PEER_NAK, S_BAD_FLIT, S_DUP)
RX_EVENT_MASK = sum(1 << b for b in RX_EVENTS)

FAULTS = ("flip0", "flip1", "err0", "err1", "drop", "drop0", "drop1")


def bit(value, index):
    return (value >> index) & 1


def linked(state):
    return state not in (LS_DOWN, LS_INIT)


class Failure(AssertionError):
    pass


class Flit:
    """Fields of one 256-byte flit. The CRC is checked with zlib."""

    __slots__ = ("type", "nak", "replayed", "seq", "ack", "zero", "unit0", "units", "crc_ok")

    def __init__(self, raw):
        data = raw.to_bytes(256, "little")
        self.crc_ok = zlib.crc32(data[:252]) == int.from_bytes(data[252:], "little")
        header = raw & 0xFFFFFFFF
        self.type = header & 3
        self.nak = (header >> 2) & 1
        self.replayed = (header >> 3) & 1
        self.seq = (header >> 4) & 0xFFF
        self.ack = (header >> 16) & 0xFFF
        self.zero = header >> 28
        self.units = (raw >> 32) & UNITS_MASK
        self.unit0 = self.units & UNIT_MASK

    def has_cu(self):
        return self.type == FT_IDLE or (self.type == FT_PROT and self.seq % CU_CADENCE == 0)

    def text(self):
        kind = "IPNR"[self.type]
        return f"{kind} seq {self.seq} ack {self.ack} nak {self.nak} rp {self.replayed}"


def random_faults(rng, rate, kinds=FAULTS):
    """Fault plan that hits a share of the flits with one of `kinds`."""

    def fault(flit, cycle):
        return rng.choice(kinds) if rng.random() < rate else "ok"

    return fault


class Channel:
    """Carries beats from one side's pcs_tx to the other's pcs_rx, with delay and faults."""

    def __init__(self, delay, rng):
        self.delay = delay
        self.rng = rng
        self.queue = deque()
        self.fate = "ok"
        self.fault = None  # fault(flit, cycle) -> fate, decided on beat 0
        self.stall = 0.0  # chance of holding a due beat back a cycle
        self.counts = {}

    def push(self, cycle, beat, sof, flit):
        if sof:
            self.fate = self.fault(flit, cycle) if self.fault else "ok"
            self.counts[self.fate] = self.counts.get(self.fate, 0) + 1
        index = 0 if sof else 1
        if self.fate in ("drop", f"drop{index}"):
            return
        if self.fate == f"flip{index}":
            beat ^= 1 << self.rng.randrange(1024)
        err = 1 if self.fate == f"err{index}" else 0
        self.queue.append((cycle + self.delay, beat, sof, err))

    def pop(self, cycle):
        if not self.queue or self.queue[0][0] > cycle:
            return None
        if self.stall and len(self.queue) < 8 and self.rng.random() < self.stall:
            return None
        return self.queue.popleft()


class Side:
    """A gsl_link_tx and gsl_link_rx pair with its packer, credit and reference models."""

    def __init__(self, env, name, seed):
        dut = env.dut
        self.env = env
        self.name = name
        self.depth = env.depth
        self.rng = random.Random(seed)
        self.h_status = getattr(dut, f"{name}_status")
        self.h_drive = getattr(dut, f"{name}_drive")
        self.h_units = getattr(dut, f"{name}_xt_flit_units")
        self.h_cr_cu = getattr(dut, f"{name}_cr_cu")
        self.h_rx_data = getattr(dut, f"{name}_pcs_rx_data")
        self.h_tx_data = getattr(dut, f"{name}_pcs_tx_data")
        self.h_lr_units = getattr(dut, f"{name}_lr_flit_units")
        self.h_lr_cu = getattr(dut, f"{name}_lr_cu")
        self.peer = None
        self.tx_channel = None
        self.rx_channel = None

        # what the testbench drives in place of gsl_mgmt
        self.states = [(-1, LS_ACTIVE)]  # (first cycle, link state)
        self.init_seen = 0
        self.init_seen_at = {}
        self.root = 1 if name == "a" else 0
        self.link_rst_cycle = -1

        # packer load: a chance per cycle, and an optional number of flits
        self.load = 0.0
        self.budget = None
        # credit frees per channel and cycle
        self.free_rate = 0.0

        self.status = 0
        self.drive_last = None
        self.cr_written = None
        self.cu_now = 0
        self.handoff = None
        self.busy = 0
        self.rx_pending = None  # first beat waiting for its second
        self.tx_beat0 = None
        self.idle_run = 2
        self.last_hole = 0
        self.ignore_wire_until = -1
        self.check_rx_from = 0
        self.idle_runs = []
        self.ack_sent_before = 0
        self.stats = {
            "granted": 0,
            "delivered": 0,
            "protocol": 0,
            "idle": 0,
            "init": 0,
            "naks_sent": 0,
            "bad": 0,
            "dup": 0,
            "replay_starts": 0,
            "timer_replays": 0,
            "t_replay": [],
            "retry_limit": [],
            "holes": 0,
            "max_hole_distance": 0,
            "max_credit_wait": 0,
            "max_replay": 0,
            "replay_gaps": 0,
        }
        self.trigger_log = []
        self.nak_log = []  # cycles of the NAK checks
        self.after_replay = []  # (cycles from the last replayed flit to the next new one, replay length)
        self.run_length = 0
        self.new_epoch(0)

    def new_epoch(self, cycle):
        """State that a link reset clears."""
        # packer
        self.next_msg = 0
        self.calendar = deque()  # (start, msg, units)
        self.last_start = -100
        self.handoffs = {}  # msg -> units
        self.newest_msg = -1
        self.newest_hist = deque([(cycle - 1, -1)])  # (handoff cycle, msg)
        # sender reference
        self.acked_msg = -1
        self.acked_hist = {cycle: -1}
        self.triggers = deque()
        self.start_checks = deque()  # (read cycle, NAK last beat or None)
        self.expected_starts = {}  # wire cycle -> (first msg or None, NAK last beat)
        self.run_end = {}
        self.run_last = None
        self.last_send = {}
        self.prev_wire = None  # (cycle, replayed, msg)
        self.newest_sent = -1
        # receiver reference
        self.expected_msg = 0
        self.discard = False
        self.discard_since = None
        self.predict = {}  # cycle -> (events, flit, msg)
        self.last_accept = deque([(cycle - 1, -1)])  # (visible cycle, msg)
        self.nak_events = deque()  # (visible cycle, "start" or "end")
        self.nak_pend = False
        self.nak_pend_at = {}
        self.delivered_msg = -1
        self.cu_received = None
        self.ack_count = 0
        self.ack_age = 0
        self.dup_ack = False
        self.rx_events = 0
        self.replay_pulses = set()
        # credits
        self.cr_counts = [0, 0, 0, 0]
        self.cu_hist = {}
        self.frees = [deque(), deque(), deque(), deque()]

    # HELPERS
    def note(self, text):
        self.env.history.append(f"{self.env.cycle} {self.name}: {text}")

    def fail(self, text):
        recent = "\n".join(self.env.history)
        raise Failure(f"{self.name} @{self.env.cycle}: {text}\nrecent events:\n{recent}")

    def state_at(self, cycle):
        state = self.states[0][1]
        for first, value in self.states:
            if first <= cycle:
                state = value
        return state

    def set_state(self, state, cycle):
        """Change ls_state from `cycle` on. Three cycles' notice keeps the reference exact."""
        self.states = [entry for entry in self.states if entry[0] < cycle][-4:] + [(cycle, state)]

    def newest_at(self, cycle):
        """Newest message handed to gsl_link_tx before `cycle`."""
        newest = -1
        for when, msg in self.newest_hist:
            if when < cycle:
                newest = msg
        return newest

    def last_accept_at(self, cycle):
        value = -1
        for when, msg in self.last_accept:
            if when <= cycle:
                value = msg
        return value

    def msg_of_seq(self, seq):
        """Message number of a sequence number on the wire (at or below the newest)."""
        return self.newest_msg - ((self.newest_msg - seq) % SEQ_MOD)

    # WIRE MONITOR
    def monitor_tx(self, cycle):
        status = self.status
        if not bit(status, S_TX_VALID):
            self.idle_run += 1
            if self.idle_run > 2:
                self.last_hole = cycle
            elif self.idle_run == 2:
                distance = cycle - self.last_hole
                self.stats["holes"] += 1
                self.stats["max_hole_distance"] = max(self.stats["max_hole_distance"], distance)
                if distance >= GAP_WINDOW:
                    self.fail(f"no empty flit slot for {distance} cycles")
                self.last_hole = cycle
            if self.tx_beat0 is not None:
                self.fail("beat 1 missing")
            return
        if self.idle_run and self.env.measure_from <= cycle:
            self.idle_runs.append((cycle - self.idle_run, self.idle_run))
        self.idle_run = 0
        beat = self.h_tx_data.value.to_unsigned()
        sof = bit(status, S_TX_SOF)
        if bit(status, S_FLIT_SENT) != sof:
            self.fail("lt_flit_sent does not mark the first beat")
        if sof:
            if self.tx_beat0 is not None:
                self.fail("sof where beat 1 was due")
            self.tx_beat0 = (cycle, beat, bit(status, S_INIT_SENT), bit(status, S_NAK_SENT))
            self.tx_channel.push(cycle, beat, 1, Flit(beat))
            return
        if self.tx_beat0 is None:
            self.fail("beat without sof")
        start, beat0, init_sent, nak_sent = self.tx_beat0
        self.tx_beat0 = None
        self.tx_channel.push(cycle, beat, 0, None)
        if start > self.ignore_wire_until:
            self.check_sent(start, Flit(beat0 | (beat << 1024)), init_sent, nak_sent)

    def check_sent(self, cycle, flit, init_sent, nak_sent):
        """Check a flit whose first beat left in `cycle`."""
        self.note(f"sent {flit.text()} at {cycle}")
        if not flit.crc_ok:
            self.fail("CRC of a sent flit differs from zlib")
        if flit.zero or flit.type == FT_RSVD:
            self.fail("reserved header bits or type sent")
        fix = cycle - (LAT_LTX - 1)  # cycle in which gsl_link_tx fixed the header
        if nak_sent != flit.nak:
            self.fail("lt_nak_sent does not match the NAK bit")
        if flit.type == FT_INIT:
            self.stats["init"] += 1
            seen = self.init_seen_at.get(fix, self.init_seen)
            if flit.unit0 != seen | (self.root << 1) | (1 << 4):
                self.fail(f"init flit unit 0 is {flit.unit0:#x}")
            if flit.units >> 64 or flit.seq or flit.ack or flit.nak or flit.replayed:
                self.fail("init flit with other fields set")
            if init_sent != seen:
                self.fail("lt_init_sent does not match the seen bit")
            self.check_run_end(cycle)
            self.prev_wire = (cycle, 0, None)
            return
        if not linked(self.state_at(cycle - LAT_LTX)):
            self.fail("idle or protocol flit sent before BOOT")

        # link fields are those of the header cycle
        ack = self.last_accept_at(fix) % SEQ_MOD
        if flit.ack != ack:
            self.fail(f"ack field {flit.ack}, but {ack} was the last accepted")
        nak = self.nak_pend_at.get(fix)
        if nak is not None and flit.nak != nak:
            self.fail(f"NAK bit {flit.nak}, lr_nak_pend was {nak}")
        self.stats["naks_sent"] += flit.nak
        if flit.has_cu():
            expected = self.cu_hist.get(fix)
            if expected is not None and flit.unit0 != expected:
                self.fail(f"credit unit {flit.unit0:#x}, cr_cu was {expected:#x}")
            self.credit_sent(cycle, flit.unit0)

        if flit.type == FT_IDLE:
            self.stats["idle"] += 1
            if flit.units >> 64 or flit.seq or flit.replayed:
                self.fail("idle flit with other fields set")
            self.check_run_end(cycle)
            self.prev_wire = (cycle, 0, None)
            return

        self.stats["protocol"] += 1
        msg = self.msg_of_seq(flit.seq)
        units = self.handoffs.get(msg)
        if units is None:
            self.fail(f"sequence {flit.seq} was never handed over")
        mask = UNITS_MASK ^ UNIT_MASK if flit.seq % CU_CADENCE == 0 else UNITS_MASK
        if (flit.units ^ units) & mask:
            self.fail(f"units of sequence {flit.seq} changed")
        self.check_replay(cycle, flit, msg)
        self.last_send[msg] = cycle
        self.prev_wire = (cycle, flit.replayed, msg)

    # REPLAY REFERENCE
    def replay_started(self, cycle):
        """lt_replay_start marks the cycle after the read of the first replayed flit."""
        pulse = cycle - LAT_LTX + 1
        if pulse not in self.replay_pulses:
            self.fail(f"no lt_replay_start at {pulse}")
        self.replay_pulses.discard(pulse)
        self.stats["replay_starts"] += 1

    def check_replay(self, cycle, flit, msg):
        expected = self.expected_starts.pop(cycle, None)
        previous = self.prev_wire
        continuation = (
            flit.replayed
            and expected is None
            and previous is not None
            and cycle - previous[0] in (2, 4)  # 4 when a gap was left inside the replay
            and previous[1]
            and previous[2] == msg - 1
        )
        if not continuation:
            self.check_run_end(cycle)
        if not flit.replayed:
            if expected is not None and expected[0] is not None:
                self.fail(f"replay due at {cycle} but a new flit left")
            if msg != self.newest_sent + 1:
                self.fail(f"new flit {msg} after {self.newest_sent}")
            if previous is not None and previous[1]:
                self.after_replay.append((cycle - previous[0], self.run_length))
            self.newest_sent = msg
            self.run_last = None
            return
        if expected is not None:
            first, nak_beat = expected
            if first is None:
                self.fail("replay although every flit was acknowledged")
            if msg != first:
                self.fail(f"replay starts at message {msg}, the oldest unacknowledged is {first}")
            if nak_beat is not None:
                self.stats["t_replay"].append(cycle - nak_beat)
            self.replay_started(cycle)
            self.run_last = self.run_end.pop(cycle)
            self.run_length = self.run_last - msg + 1
            self.stats["max_replay"] = max(self.stats["max_replay"], self.run_length)
            return
        if continuation:
            self.stats["replay_gaps"] += cycle - self.prev_wire[0] == 4
            read = cycle - LAT_LTX
            if any(read - START_LEAD <= trigger <= read for trigger in self.triggers):
                self.fail("replay went on after a NAK")
            if self.run_last is None or msg > self.run_last:
                self.fail("replay went past the newest flit")
            return
        # any other replay must have been started by the replay timer
        trigger = cycle - (T_REPLAY - LAT_LRX)
        read = cycle - LAT_LTX
        oldest = self.acked_hist.get(read, self.acked_msg) + 1
        if msg != oldest:
            self.fail(f"timer replay starts at {msg}, the oldest is {oldest}")
        sent = self.last_send.get(msg)
        if sent is None or trigger - sent < self.env.replay_timer:
            self.fail(f"replay with no NAK before the timer expired (last sent {sent})")
        if self.env.exact_timer and trigger - sent != self.env.replay_timer:
            self.fail(f"timer expired {trigger - sent} cycles after the last send")
        self.note(f"timer replay, expired at {trigger}")
        self.stats["timer_replays"] += 1
        self.replay_started(cycle)
        self.triggers.append(trigger)
        self.trigger_log.append(trigger)
        self.run_last = self.newest_at(read)
        self.run_length = self.run_last - msg + 1
        self.stats["max_replay"] = max(self.stats["max_replay"], self.run_length)

    def check_run_end(self, cycle):
        """A replay that stops short of its newest flit must have been cut by a NAK or the timer."""
        previous = self.prev_wire
        if self.run_last is None or previous is None or not previous[1] or previous[2] >= self.run_last:
            return
        read = previous[0] + 2 - LAT_LTX
        if not any(read - START_LEAD - 2 <= trigger <= cycle for trigger in self.triggers):
            self.fail(f"replay stopped at {previous[2]} before {self.run_last}")
        self.run_last = None

    def sender_ack(self, cycle, ack):
        """A peer ack that gsl_link_tx applies at the end of `cycle`."""
        distance = (ack - self.acked_msg) % SEQ_MOD
        if 0 < distance <= self.newest_at(cycle) - self.acked_msg:
            self.acked_msg += distance
            for msg in [m for m in self.last_send if m <= self.acked_msg]:
                del self.last_send[msg]

    def sender_nak(self, cycle, ack):
        # A flit is unacknowledged from the cycle its first beat is on pcs_tx,
        # LAT_LTX cycles after its handoff.
        self.nak_log.append(cycle)
        begun = self.newest_at(cycle - LAT_LTX + 1)
        if begun == self.acked_hist.get(cycle, self.acked_msg) or begun % SEQ_MOD == ack:
            return  # nothing to replay
        if cycle - 1 in self.triggers:
            return  # taken into the replay triggered a cycle earlier
        self.note(f"replay trigger at {cycle}")
        self.triggers.append(cycle)
        self.trigger_log.append(cycle)
        self.start_checks.append((cycle + START_LEAD, cycle - LAT_LRX))

    def sender_step(self, cycle):
        self.acked_hist[cycle + 1] = self.acked_msg
        self.acked_hist.pop(cycle - 64, None)
        while self.triggers and self.triggers[0] < cycle - 64:
            self.triggers.popleft()
        while self.start_checks and self.start_checks[0][0] == cycle:
            _, nak_beat = self.start_checks.popleft()
            acked = self.acked_hist.get(cycle, self.acked_msg)
            newest = self.newest_at(cycle)
            wire = cycle + LAT_LTX
            self.note(f"replay read: acked {acked} newest {newest}")
            self.expected_starts[wire] = (None if newest == acked else acked + 1, nak_beat)
            self.run_end[wire] = newest
        for wire in [w for w in self.expected_starts if w < cycle - 2]:
            first, _ = self.expected_starts.pop(wire)
            if first is not None:
                self.fail(f"no replay on pcs_tx at {wire}")
        acked = self.acked_hist.get(cycle, self.acked_msg) % SEQ_MOD
        if linked(self.state_at(cycle)) and ((self.status >> 24) & 0xFFF) != acked:
            self.fail(f"lt_acked_seq is {(self.status >> 24) & 0xFFF}, expected {acked}")
        if bit(self.status, S_RETRY_LIMIT):
            self.stats["retry_limit"].append(cycle)
        if bit(self.status, S_REPLAY_START):
            self.replay_pulses.add(cycle)

    # RECEIVER REFERENCE
    def receive(self, cycle, beat):
        """Frame the beats on pcs_rx and predict the outputs three cycles after each flit."""
        if cycle == self.link_rst_cycle:
            # A first beat in the cycle of a link reset begins a flit of the
            # new link. Any other beat there leaves with the old link.
            self.rx_pending = None
            if beat is None or not beat[2]:
                return
        self.frame(cycle, beat)

    def frame(self, cycle, beat):
        if beat is None:
            return
        _, data, sof, err = beat
        if sof:
            if self.rx_pending is not None:
                self.rx_bad(cycle)
            self.rx_pending = (data, err)
            return
        if self.rx_pending is None:
            self.rx_bad(cycle)
            return
        data0, err0 = self.rx_pending
        self.rx_pending = None
        flit = Flit(data0 | (data << 1024))
        if not flit.crc_ok or err or err0 or flit.type == FT_RSVD or flit.zero:
            self.rx_bad(cycle)
        else:
            self.rx_good(cycle, flit)

    def rx_bad(self, cycle):
        self.note(f"bad flit received at {cycle}")
        self.stats["bad"] += 1
        state = self.state_at(cycle + 2)
        self.predict[cycle + LAT_LRX] = ((1 << S_BAD_FLIT) if state != LS_DOWN else 0, None, None)
        if linked(state):
            self.start_discard(cycle)

    def start_discard(self, cycle):
        if not self.discard:
            self.discard = True
            self.nak_events.append((cycle + LAT_LRX, "start"))

    def rx_good(self, cycle, flit):
        if flit.type == FT_INIT:
            self.predict[cycle + LAT_LRX] = (1 << S_INIT_VALID, flit, None)
            return
        if not linked(self.state_at(cycle + 2)):
            self.predict[cycle + LAT_LRX] = (0, flit, None)
            return
        events = 1 << S_PEER_ACK_VALID
        events |= flit.nak << S_PEER_NAK
        events |= flit.has_cu() << S_CU_VALID
        msg = None
        if flit.type == FT_PROT:
            distance = (flit.seq - self.expected_msg) % SEQ_MOD
            if distance == 0:
                events |= 1 << S_FLIT_VALID
                msg = self.expected_msg
                self.expected_msg += 1
                self.last_accept.append((cycle + LAT_LRX, msg))
                if len(self.last_accept) > 40:
                    self.last_accept.popleft()
                if self.discard:
                    self.nak_events.append((cycle + LAT_LRX, "end"))
                self.discard = False
            elif distance >= SEQ_MOD // 2:
                events |= 1 << S_DUP
                self.stats["dup"] += 1
            else:
                self.start_discard(cycle)
        self.predict[cycle + LAT_LRX] = (events, flit, msg)

    def nak_step(self, cycle):
        """Reference for lr_nak_pend: set when discard starts and every NAK_TIMER cycles of it."""
        if self.discard_since is not None and cycle > self.discard_since:
            if (cycle - self.discard_since) % self.env.nak_timer == 0:
                self.nak_pend = True
        while self.nak_events and self.nak_events[0][0] <= cycle:
            when, what = self.nak_events.popleft()
            if what == "start":
                self.nak_pend = True
                self.discard_since = when
            else:
                self.discard_since = None
        self.nak_pend_at[cycle] = self.nak_pend
        self.nak_pend_at.pop(cycle - 64, None)
        if cycle >= self.check_rx_from and bit(self.status, S_NAK_PEND) != self.nak_pend:
            self.fail(f"lr_nak_pend is {bit(self.status, S_NAK_PEND)}, expected {int(self.nak_pend)}")
        if bit(self.status, S_ACK_SENT):
            self.nak_pend = False

    def ack_step(self, cycle):
        """Reference for lr_ack_due: ACK_N accepted flits, ACK_T cycles, or a duplicate."""
        sent = self.ack_sent_before
        accept = bit(self.rx_events, S_FLIT_VALID)
        age_base = 0 if sent or self.ack_count == 0 else min(self.ack_age + 1, 0xFFFF)
        self.ack_count = min((0 if sent else self.ack_count) + accept, 0xFF)
        self.ack_age = age_base
        self.dup_ack = bool(bit(self.rx_events, S_DUP)) or (self.dup_ack and not sent)
        enough = self.ack_count >= self.env.ack_n or self.ack_age >= self.env.ack_t
        due = self.dup_ack or (self.ack_count != 0 and enough)
        self.ack_sent_before = bit(self.status, S_ACK_SENT)
        if cycle >= self.check_rx_from and bit(self.status, S_ACK_DUE) != due:
            self.fail(f"lr_ack_due is {bit(self.status, S_ACK_DUE)}, expected {int(due)}")

    def check_rx_outputs(self, cycle):
        events, flit, msg = self.predict.pop(cycle, (0, None, None))
        self.rx_events = events
        if cycle < self.check_rx_from:
            return
        status = self.status
        if status & RX_EVENT_MASK != events:
            self.fail(f"receiver events {status & RX_EVENT_MASK:#x}, expected {events:#x}")
        if not events:
            return
        if events & (1 << S_INIT_VALID):
            if bit(status, S_INIT_SEEN) != (flit.unit0 & 1) or bit(status, S_INIT_ROOT) != ((flit.unit0 >> 1) & 1):
                self.fail("lr_init_seen or lr_init_root")
            self.env.on_init(self, flit)
        if events & (1 << S_PEER_ACK_VALID):
            if (status >> 36) & 0xFFF != flit.ack:
                self.fail("lr_peer_ack")
            self.sender_ack(cycle, flit.ack)
            if flit.nak:
                self.sender_nak(cycle, flit.ack)
        if events & (1 << S_CU_VALID):
            if self.h_lr_cu.value.to_unsigned() != flit.unit0:
                self.fail("lr_cu")
            self.cu_received = flit.unit0
        if events & (1 << S_FLIT_VALID):
            units = self.h_lr_units.value.to_unsigned()
            sent = self.peer.handoffs.get(msg)
            if sent is None:
                self.fail(f"delivered message {msg} was never sent")
            mask = UNITS_MASK ^ UNIT_MASK if flit.seq % CU_CADENCE == 0 else UNITS_MASK
            if (units ^ sent) & mask or units != flit.units:
                self.fail(f"units of delivered message {msg}")
            if bit(status, S_FLIT_CU) != (flit.seq % CU_CADENCE == 0):
                self.fail("lr_flit_cu")
            if bit(status, S_FLIT_REPLAYED) != flit.replayed:
                self.fail("lr_flit_replayed")
            self.stats["delivered"] += 1
            self.delivered_msg = msg

    # CREDIT MODEL
    def credit_step(self, cycle):
        """gsl_credit: cr_cu carries the frees of earlier cycles."""
        packed = 0
        for channel in range(4):
            packed |= (self.cr_counts[channel] % SEQ_MOD) << (12 * channel)
        self.cu_now = packed
        self.cu_hist[cycle] = packed
        self.cu_hist.pop(cycle - 64, None)
        if linked(self.state_at(cycle)) and self.free_rate:
            for channel in range(4):
                if self.rng.random() < self.free_rate:
                    self.cr_counts[channel] += 1
                    self.frees[channel].append((cycle, self.cr_counts[channel]))
        for frees in self.frees:
            if frees and cycle - frees[0][0] > CREDIT_BOUND:
                self.fail(f"credit freed at {frees[0][0]} still not on pcs_tx")

    def credit_sent(self, cycle, unit):
        for channel in range(4):
            count = self.cr_counts[channel]
            value = count - ((count - ((unit >> (12 * channel)) & 0xFFF)) % SEQ_MOD)
            frees = self.frees[channel]
            while frees and frees[0][1] <= value:
                self.stats["max_credit_wait"] = max(self.stats["max_credit_wait"], cycle - frees[0][0])
                frees.popleft()

    # PACKER MODEL
    def packer_step(self, cycle):
        """gsl_xfr_tx: grant LAT_CAL cycles ahead, hand over LAT_LTX cycles ahead."""
        status = self.status
        while self.calendar and self.calendar[0][0] < cycle - 1:
            self.calendar.popleft()
        busy = 0
        for start, _, _ in self.calendar:
            for offset in (start - cycle, start + 1 - cycle):
                if 0 <= offset < 14:
                    busy |= 1 << offset
        self.busy = busy

        start = cycle + LAT_CAL
        acked = (status >> 24) & 0xFFF
        wants = self.load >= 1.0 or (self.load > 0 and self.rng.random() < self.load)
        if self.budget is not None and self.stats["granted"] >= self.budget:
            wants = False
        if (
            wants
            and linked(self.state_at(cycle))
            and cycle != self.link_rst_cycle
            and not bit(status, S_STOP)
            and not bit(status, S_GAP_REQ)
            and self.last_start < start - 1
            and (self.next_msg - acked) % SEQ_MOD <= self.depth
        ):
            self.calendar.append((start, self.next_msg, self.rng.getrandbits(64 * UNITS)))
            self.last_start = start
            self.next_msg += 1
            self.stats["granted"] += 1

        self.handoff = None
        for start, msg, units in self.calendar:
            if start == cycle + LAT_LTX:
                self.handoff = (msg, units)
                self.handoffs[msg] = units
                self.newest_msg = msg
                self.newest_hist.append((cycle, msg))
                if len(self.newest_hist) > 40:
                    self.newest_hist.popleft()

    # DRIVE
    def write(self, cycle, beat):
        drive = 0
        if self.handoff is not None:
            msg, units = self.handoff
            seq = msg % SEQ_MOD
            drive |= 1 | ((seq % CU_CADENCE == 0) << 1) | (seq << 2)
            self.h_units.value = units
        drive |= self.busy << 14
        if beat is not None:
            _, data, sof, err = beat
            drive |= (1 << 28) | (sof << 29) | (err << 30)
            self.h_rx_data.value = data
        state = self.state_at(cycle)
        self.init_seen_at[cycle] = self.init_seen
        self.init_seen_at.pop(cycle - 64, None)
        drive |= (cycle == self.link_rst_cycle) << 31
        drive |= (state << 32) | (self.init_seen << 35) | (self.root << 36)
        if drive != self.drive_last:
            self.h_drive.value = drive
            self.drive_last = drive
        if self.cu_now != self.cr_written:
            self.h_cr_cu.value = self.cu_now
            self.cr_written = self.cu_now


class LinkEnv:
    """Two link pairs joined by two channels, stepped once a cycle."""

    def __init__(
        self,
        dut,
        seed=1,
        delay=6,
        replay_timer=2048,
        retry_limit=4,
        nak_timer=1024,
        ack_n=8,
        ack_t=32,
    ):
        self.dut = dut
        self.cycle = 0
        self.depth = int(dut.REPLAY_DEPTH.value)
        self.replay_timer = replay_timer
        self.nak_timer = nak_timer
        self.ack_n = ack_n
        self.ack_t = ack_t
        self.exact_timer = False
        self.measure_from = 1 << 60
        self.history = deque(maxlen=80)
        self.a = Side(self, "a", seed * 7 + 1)
        self.b = Side(self, "b", seed * 7 + 2)
        self.a.peer, self.b.peer = self.b, self.a
        self.ab = Channel(delay, random.Random(seed * 7 + 3))
        self.ba = Channel(delay, random.Random(seed * 7 + 4))
        self.a.tx_channel, self.a.rx_channel = self.ab, self.ba
        self.b.tx_channel, self.b.rx_channel = self.ba, self.ab
        dut.cfg_replay_timer.value = replay_timer
        dut.cfg_retry_limit.value = retry_limit
        dut.cfg_nak_timer.value = nak_timer
        dut.cfg_ack_n.value = ack_n
        dut.cfg_ack_t.value = ack_t

    def sides(self):
        return (self.a, self.b)

    def on_init(self, side, flit):
        """gsl_mgmt in place: an init flit received sets the seen bit of the flits sent."""
        side.init_seen = 1

    def link_reset(self, cycle, sides=None):
        """Link reset in `cycle`, as gsl_mgmt raises it, then INIT. Both sides unless named."""
        for side in sides or self.sides():
            side.note("link reset")
            side.link_rst_cycle = cycle
            side.set_state(LS_INIT, cycle)
            side.init_seen = 0
            side.new_epoch(cycle)
            side.ignore_wire_until = cycle
            side.check_rx_from = cycle + LAT_LRX + 1
            side.handoff = None

    def step(self):
        """One cycle at the falling edge: check the outputs, then drive the inputs of the same cycle."""
        cycle = self.cycle
        sides = (self.a, self.b)
        for side in sides:
            side.status = side.h_status.value.to_unsigned()
        for side in sides:
            side.check_rx_outputs(cycle)
            side.sender_step(cycle)
            side.nak_step(cycle)
            side.ack_step(cycle)
        for side in sides:
            side.monitor_tx(cycle)
        beats = {}
        for side in sides:
            beats[side.name] = side.rx_channel.pop(cycle)
            side.receive(cycle, beats[side.name])
        for side in sides:
            side.packer_step(cycle)
            side.credit_step(cycle)
            side.write(cycle, beats[side.name])
        self.cycle += 1

    async def run(self, cycles, until=None):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.step()
            if until is not None and until(self):
                return True
        return False

    async def drain(self, limit=20000):
        """Stop new traffic and run until both directions are delivered and acknowledged."""
        for side in self.sides():
            side.budget = side.stats["granted"]

        def done(env):
            return all(
                s.peer.delivered_msg == s.next_msg - 1 and s.acked_msg == s.next_msg - 1 and not s.calendar
                for s in env.sides()
            )

        if not await self.run(limit, until=done):
            raise Failure(
                "traffic did not drain: "
                + ", ".join(
                    f"{s.name} sent {s.next_msg} acked {s.acked_msg + 1} delivered {s.peer.delivered_msg + 1}"
                    for s in self.sides()
                )
            )
