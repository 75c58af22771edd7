from collections import defaultdict
from dataclasses import dataclass, field

from gsl_codec import (
    FT_PROT, HEADER_UNITS, OP_ATOM, OP_CPL, OP_CPL_A, OP_CPL_D, OP_GRANT, OP_MGT, OP_NAMES,
    OP_NOP, OP_RD_L, OP_RD_S, OP_WR_L, OP_WR_S, ROW_OPS, UNITS, Flit, ProtocolError, bits,
    data_units_for, header_channel,
)

# message classes of the memory build, as the placement order names them
CLASS_OF = {
    OP_MGT: "mgt", OP_GRANT: "grant", OP_CPL: "cpl", OP_CPL_A: "cpl_a", OP_RD_S: "read", OP_RD_L: "read",
    OP_ATOM: "atom", OP_WR_S: "row_write", OP_WR_L: "row_write", OP_CPL_D: "cpl_d",
}
PLACED_CLASSES = ("mgt", "cpl", "cpl_a", "read", "atom", "row_write", "cpl_d")


@dataclass
class Segment:
    unit: int                       # first unit of the segment in this flit
    length: int
    op: int
    head: bool                      # header unit 0 of the message is here
    ends: bool                      # the last unit of the message is here

    @property
    def name(self):
        return OP_NAMES.get(self.op, f"OP{self.op}")


@dataclass
class Layout:
    seq: int
    cu: bool
    carry_in: int                   # units of an earlier message at the start of the flit
    segments: list = field(default_factory=list)
    carry_out: int = 0

    def classes(self):
        found = set()
        if self.cu:
            found.add("cu")
        for segment in self.segments:
            if not segment.head:
                found.add("cont")
            else:
                found.add(CLASS_OF.get(segment.op, segment.name))
        return found

    def whole(self):
        return [s for s in self.segments if s.head and s.ends]

    def tail(self):
        return next((s for s in self.segments if s.head and not s.ends), None)


class FlitWalker:
    """Segments of the unit stream of one direction, flit by flit in sequence order.

    The units that an open message still owes at the start of each flit are kept by sequence
    number, so a replayed flit is laid out as it was the first time.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.open_op = None
        self.owed = 0
        self.carry = {}

    def layout(self, flit):
        if flit.ftype != FT_PROT:
            raise ValueError("only protocol flits carry the unit stream")
        if flit.replayed and flit.seq in self.carry:
            open_op, owed = self.carry[flit.seq]
            return walk(flit, open_op, owed)[0]
        self.carry[flit.seq] = (self.open_op, self.owed)
        layout, self.open_op, self.owed = walk(flit, self.open_op, self.owed)
        return layout


def walk(flit, open_op, owed):
    """Lays out one protocol flit that starts with owed units of open_op."""
    first = 1 if flit.cu else 0
    layout = Layout(seq=flit.seq, cu=flit.cu, carry_in=owed)
    index = first
    if owed:
        take = min(owed, UNITS - index)
        layout.segments.append(Segment(index, take, open_op, head=False, ends=take == owed))
        owed -= take
        index += take
        if owed:
            layout.carry_out = owed
            return layout, open_op, owed
        open_op = None
    while index < UNITS:
        unit = flit.units[index]
        op = bits(unit, 3, 0)
        if op == OP_NOP:
            index += 1
            continue
        if op not in HEADER_UNITS:
            raise ProtocolError(f"reserved opcode {op} in flit {flit.seq} unit {index}")
        needed = HEADER_UNITS[op] + data_units_for(op, unit)
        take = min(needed, UNITS - index)
        layout.segments.append(Segment(index, take, op, head=True, ends=take == needed))
        index += take
        if take < needed:
            layout.carry_out = needed - take
            return layout, op, needed - take
    return layout, None, 0


def room(layout):
    """First and end unit of the part of a flit whose whole messages can move, and its free units."""
    start = (1 if layout.cu else 0) + next((s.length for s in layout.segments if not s.head), 0)
    tail = layout.tail()
    end = tail.unit if tail is not None else UNITS
    return start, end, end - start - sum(s.length for s in layout.whole())


def reachable(layout, index):
    """Units at which whole message index of the flit can be made to start."""
    start, _, free = room(layout)
    lowest = start + sum(s.length for s in layout.whole()[:index])
    return range(lowest, lowest + max(free, 0) + 1)


def spread(flit, layout, rng, target=None):
    """The same flit with its whole messages moved apart by NOP units.

    The continuation at the start and a message that runs into the next flit keep their units,
    so the next flit is unchanged. target (message index, unit) asks for one message to start at
    a given unit when that unit is reachable. Returns None when there is nothing to move.
    """
    whole = layout.whole()
    if not whole:
        return None
    start, end, free = room(layout)
    if free <= 0:
        return None
    gaps = [0] * (len(whole) + 1)
    if target is not None:
        pick, unit = target
        pick %= len(whole)
        before = sum(s.length for s in whole[:pick])
        lowest = start + before
        want = min(max(unit, lowest), lowest + free)
        lead = want - lowest
        for _ in range(lead):
            gaps[rng.randrange(pick + 1)] += 1
        for _ in range(free - lead):
            gaps[pick + 1 + rng.randrange(len(whole) - pick)] += 1
    else:
        for _ in range(free):
            gaps[rng.randrange(len(gaps))] += 1
    units = list(flit.units)
    for index in range(start, end):
        units[index] = 0
    position = start
    for gap, segment in zip(gaps, whole):
        position += gap
        units[position:position + segment.length] = flit.units[segment.unit:segment.unit + segment.length]
        position += segment.length
    return Flit(ftype=flit.ftype, seq=flit.seq, ack=flit.ack, nak=flit.nak, replayed=flit.replayed,
                units=units, high=flit.high)


MIX_CLASSES = ("cu", "cont") + PLACED_CLASSES


def mix_key(classes):
    """A flit's classes with both row classes taken as one, since one row message starts per flit."""
    rows = {"row_write", "cpl_d"}
    return frozenset("row" if name in rows else name for name in classes if name != "grant")


def possible_mixes():
    """Class sets a protocol flit of the memory build can hold outside the bootstrap."""
    names = ("cu", "cont", "mgt", "cpl", "cpl_a", "read", "atom", "row")
    found = set()
    for mask in range(1, 1 << len(names)):
        mix = frozenset(n for k, n in enumerate(names) if mask >> k & 1)
        if mix - {"cu"}:
            found.add(mix)
    return found


def class_pairs():
    names = ("cu", "cont", "mgt", "cpl", "cpl_a", "read", "atom", "row")
    return {frozenset((x, y)) for k, x in enumerate(names) for y in names[k + 1:]}


class PackCoverage:
    """Header positions, class mixes and continuations seen in protocol flits of one side."""

    def __init__(self):
        self.starts = defaultdict(set)          # class -> units where a header starts
        self.mixes = defaultdict(int)           # frozenset of classes -> flits
        self.row_heads = defaultdict(int)       # unit of a row message header -> count
        self.op_heads = defaultdict(set)        # row message name -> units of its header
        self.headers = defaultdict(int)         # (channel, headers started in one flit) -> flits
        self.spans = defaultdict(int)           # flits a row message covers -> count
        self.cont_with = defaultdict(int)       # class placed after a continuation -> count
        self.cu_cont = 0                        # credit unit followed by a continuation
        self.cu_only_cont = 0                   # credit unit and a continuation that fills the flit
        self.shortest = {}                      # class -> fewest units of a whole message seen
        self.flits = 0

    def add(self, layout):
        self.flits += 1
        classes = layout.classes()
        self.mixes[frozenset(classes)] += 1
        started = defaultdict(int)
        for segment in layout.segments:
            if segment.head and header_channel(segment.op):
                started[header_channel(segment.op)] += 1
        for channel, count in started.items():
            self.headers[(channel, count)] += 1
        for segment in layout.segments:
            if segment.head:
                name = CLASS_OF.get(segment.op, segment.name)
                self.starts[name].add(segment.unit)
                if segment.ends:
                    self.shortest[name] = min(segment.length, self.shortest.get(name, UNITS))
                if segment.op in ROW_OPS:
                    self.row_heads[segment.unit] += 1
                    self.op_heads[segment.name].add(segment.unit)
            elif layout.cu:
                self.cu_cont += 1
                if segment.length == UNITS - 1:
                    self.cu_only_cont += 1
        if "cont" in classes:
            for name in classes - {"cont", "cu"}:
                self.cont_with[name] += 1

    def note_span(self, flits):
        self.spans[flits] += 1

    def richest(self):
        return max((len(mix - {"cu"}) for mix in self.mixes), default=0)

    def summary(self):
        lines = [f"{self.flits} protocol flits"]
        for name in sorted(self.starts):
            units = sorted(self.starts[name])
            lines.append(f"  {name}: headers at {len(units)} units {units}")
        lines.append(f"  row headers by unit {dict(sorted(self.row_heads.items()))}")
        for name in sorted(self.op_heads):
            lines.append(f"  {name} headers at units {sorted(self.op_heads[name])}")
        lines.append(f"  flits by headers started per channel {dict(sorted(self.headers.items()))}")
        lines.append(f"  row messages by flits covered {dict(sorted(self.spans.items()))}")
        lines.append(f"  after a continuation {dict(self.cont_with)}; credit unit then continuation "
                     f"{self.cu_cont}, of which filling the flit {self.cu_only_cont}")
        seen = {mix_key(mix) for mix in self.mixes}
        possible = possible_mixes()
        pairs = {pair for pair in class_pairs() if any(pair <= mix for mix in seen)}
        lines.append(f"  {len(seen & possible)} of {len(possible)} class mixes, {len(pairs)} of {len(class_pairs())} "
                     f"class pairs in one flit, richest {self.richest()} classes besides the credit unit")
        missing = sorted(tuple(sorted(pair)) for pair in class_pairs() - pairs)
        if missing:
            lines.append(f"  pairs never in one flit {missing}")
        return lines


def spread_target(counter):
    """Message index and unit to aim at, cycling through every unit of a flit."""
    return counter % 4, counter * 7 % UNITS
