from collections import defaultdict, deque
from dataclasses import dataclass

from gsl_codec import (
    AK_COMPARE, AK_LOAD, AK_STORE, OP_ATOM, OP_RD_L, OP_RD_S, OP_WR_L, OP_WR_S, ST_OKAY,
    ST_SLVERR, atomic_result,
)
from gsl_model import BEAT_BYTES, RADDR_MASK, SparseBytes, atop_valid

# AWATOP encodings
ATOP_STORE = 0b010000
ATOP_LOAD = 0b100000
ATOP_SWAP = 0b110000
ATOP_COMPARE = 0b110001


def atomic_read_beats(atop, length):
    """R beats of an atomic on s_axi: one for a legal request, and for one with AWLEN above 0
    the write's beat count, halved and rounded up for AtomicCompare."""
    if atop >> 4 not in (0b10, 0b11):
        return 0
    if length == 0:
        return 1
    if atop == ATOP_COMPARE:
        return (length + 2) // 2
    return length + 1


def every_atomic():
    """(AWATOP, AWSIZE) of every legal atomic operation, size and endianness."""
    out = []
    for group in (ATOP_STORE, ATOP_LOAD):
        for endian in (0, 1):
            for operation in range(8):
                for size in (2, 3):
                    out.append((group | endian << 3 | operation, size))
    for size in (2, 3):
        out.append((ATOP_SWAP, size))
    for size in (3, 4):
        out.append((ATOP_COMPARE, size))
    return out


@dataclass(frozen=True)
class AtomicKey:
    addr: int
    kind: int
    operation: int
    size: int                       # operand bytes
    big_endian: int
    operand: int                    # operand, or compare value
    swap: int


def key_from_axi(addr, atop, size, data):
    """Key of an s_axi atomic from its AW and its one W beat."""
    kind, operation, endian, operand = atop_valid(atop, size, 0, 1, addr)
    nbytes = 1 << size
    block = (addr & ~(nbytes - 1)) % BEAT_BYTES
    outbound = (data >> (8 * block)) & ((1 << (8 * nbytes)) - 1)
    swap = 0
    if kind == AK_COMPARE:
        half = 8 * operand
        low = outbound & ((1 << half) - 1)
        high = outbound >> half
        value, swap = (low, high) if addr % (2 * operand) == 0 else (high, low)
    else:
        value = outbound
    if kind not in (AK_STORE, AK_LOAD):
        operation = 0
        endian = 0
    return AtomicKey(addr & RADDR_MASK, kind, operation, operand, endian, value, swap)


def key_from_message(message):
    size = 8 if message["size64"] else 4
    mask = (1 << (8 * size)) - 1
    units = message["operands"]
    swap = 0
    kind = message["kind"]
    if kind == AK_COMPARE:
        if size == 8:
            value, swap = units[0], units[1]
        else:
            value, swap = units[0] & mask, units[0] >> 32 & mask
    else:
        value = units[0] & mask
    operation = message["operation"] if kind in (AK_STORE, AK_LOAD) else 0
    endian = message["big_endian"] if kind in (AK_STORE, AK_LOAD) else 0
    return AtomicKey(message["addr"], kind, operation, size, endian, value, swap)


class ArrivalOrder:
    """One completer's memory with requests applied one at a time in arrival order.

    Writes from the one source and atomics are serialized in arrival order by the ordering rules.
    A read may see any state of its row between the last update completed before it was issued
    and the last update that arrived before its data returned.
    """

    def __init__(self, model, side):
        self.model = model
        self.side = side
        self.memory = SparseBytes()
        for row, data in model.memory[side].rows.items():
            self.memory.rows[row] = bytearray(data)
        self.history = {}               # row -> [row bytes after 0, 1, 2 ... updates]
        self.results = defaultdict(deque)   # AtomicKey -> (status, old)
        self.issued = defaultdict(list)     # row -> [done flag] per requester update, in W order
        self.arrivals = 0
        self.errors = []

    def _row(self, row):
        if row not in self.history:
            self.history[row] = [bytes(self.memory.read(row << 8, 256))]
        return self.history[row]

    def _updated(self, row):
        self._row(row).append(bytes(self.memory.read(row << 8, 256)))

    # ARRIVALS AT THE COMPLETER

    def arrive(self, message):
        op = message.op
        self.arrivals += 1
        if op in (OP_RD_S, OP_RD_L):
            return
        row = message["addr"] >> 8
        if op in (OP_WR_S, OP_WR_L):
            history = self._row(row)
            status = self.model.completer_status(self.side, row, "write", bool(message["coherent"]))
            if status == ST_OKAY and message["strobe"] and row not in self.model.error_rows[self.side]:
                data = message["row"]
                for byte in range(256):
                    if message["strobe"] >> byte & 1:
                        self.memory[(row << 8) + byte] = data[byte]
            self._updated(row)
            return
        if op != OP_ATOM:
            return
        self._row(row)
        key = key_from_message(message)
        status = self.model.completer_status(self.side, row, "atomic", bool(message["coherent"]))
        if status == ST_OKAY and row in self.model.error_rows[self.side]:
            status = ST_SLVERR
        if status != ST_OKAY:
            self.results[key].append((status, None))
            self._updated(row)
            return
        addr = key.addr
        old = int.from_bytes(self.memory.read(addr, key.size), "little")
        if key.kind == AK_COMPARE:
            new = atomic_result(AK_COMPARE, 0, key.size, 0, old, key.operand, key.swap)
        else:
            new = atomic_result(key.kind, key.operation, key.size, key.big_endian, old, key.operand)
        self.memory.write(addr, new.to_bytes(key.size, "little"))
        self.results[key].append((ST_OKAY, old))
        self._updated(row)

    # REQUESTER VIEW

    def note_update(self, row):
        """A write piece or atomic to row left s_axi; returns its index among the row's updates."""
        self.issued[row].append(False)
        return len(self.issued[row]) - 1

    def completed(self, row, index):
        self.issued[row][index] = True

    def visible_from(self, row):
        """Updates of row that a read issued now must see."""
        flags = self.issued[row]
        last = max((i for i, flag in enumerate(flags) if flag), default=-1)
        return last + 1

    def atomic_result(self, key):
        queue = self.results.get(key)
        if not queue:
            return None
        return queue.popleft()

    def read_matches(self, row, first, data, mask, beat_half):
        """True when some state of row from update first on, among those arrived, gives data."""
        history = self._row(row)
        offset = 128 * beat_half
        for state in history[first:]:
            word = int.from_bytes(state[offset:offset + 128], "little")
            if not (word ^ data) & mask:
                return True
        return False
