from dataclasses import dataclass

from gsl_codec import (
    AK_COMPARE, AK_LOAD, AK_STORE, AK_SWAP, ST_DECERR, ST_OKAY, ST_SLVERR, atomic_result,
)

BEAT_BYTES = 128
RADDR_MASK = (1 << 54) - 1

BURST_FIXED = 0
BURST_INCR = 1
BURST_WRAP = 2

SEVERITY = {ST_OKAY: 0, 1: 0, ST_SLVERR: 1, ST_DECERR: 2}

LINK_DOWN = 0
LINK_ACTIVE = 4
LINK_RSTPREP = 5


@dataclass
class Window:
    base: int
    limit: int
    r: bool = True
    w: bool = True
    a: bool = True
    noncoh: bool = False
    valid: bool = True

    @property
    def ctrl(self):
        return (int(self.valid) | int(self.r) << 1 | int(self.w) << 2 | int(self.a) << 3
                | int(self.noncoh) << 4)


@dataclass
class Beat:
    index: int
    addr: int                       # AXI address of the beat
    lanes: range                    # byte lanes of the beat within 128 bytes


@dataclass
class Piece:
    row: int                        # remote row address, bits 53:8
    beats: list
    status: int = ST_OKAY
    local: bool = False


@dataclass
class WriteExpect:
    awid: int
    status: int
    pieces: list
    updates: list                   # (remote byte address, bytes) applied on completion
    remote: bool
    allowed: tuple = ()
    atomic: object = None


@dataclass
class ReadExpect:
    arid: int
    beats: list                     # (data or None, lane range, status)
    pieces: list
    remote: bool
    allowed: tuple = ()
    zero_data: bool = False


@dataclass
class AtomicExpect:
    kind: int
    size: int
    addr: int
    returns: bool
    old: int
    new: int
    lanes: range


def beat_addresses(addr, length, size, burst):
    """Addresses of each beat of an AXI burst, as AXI4 defines them."""
    count = length + 1
    nbytes = 1 << size
    aligned = addr & ~(nbytes - 1)
    out = []
    if burst == BURST_WRAP:
        total = nbytes * count
        lower = (addr // total) * total
        return [lower + (addr - lower + k * nbytes) % total for k in range(count)]
    for k in range(count):
        if burst == BURST_FIXED:
            out.append(addr)
        elif k == 0:
            out.append(addr)
        else:
            out.append(aligned + k * nbytes)
    return out


def beat_lanes(addr, size):
    nbytes = 1 << size
    start = addr % BEAT_BYTES
    end = (addr & ~(nbytes - 1)) % BEAT_BYTES + nbytes
    return range(start, end)


def split_pieces(addr, length, size, burst, read=False):
    """Pieces of a burst: consecutive beats in one 256-byte row of the remote address."""
    pieces = []
    previous = None
    for index, beat_addr in enumerate(beat_addresses(addr, length, size, burst)):
        row = (beat_addr & RADDR_MASK) >> 8
        beat = Beat(index, beat_addr, beat_lanes(beat_addr, size))
        # a read piece needs rising addresses, so a wrap inside a row starts a new piece
        wrapped = read and previous is not None and beat_addr < previous
        if pieces and pieces[-1].row == row and not wrapped:
            pieces[-1].beats.append(beat)
        else:
            pieces.append(Piece(row=row, beats=[beat]))
        previous = beat_addr
    return pieces


def atop_kind(atop):
    if atop >> 4 == 0b01:
        return AK_STORE
    if atop >> 4 == 0b10:
        return AK_LOAD
    if atop == 0b110000:
        return AK_SWAP
    if atop == 0b110001:
        return AK_COMPARE
    return None


def returns_read(atop):
    """AtomicLoad, AtomicSwap and AtomicCompare, and the reserved codes of their groups."""
    return atop >> 4 in (0b10, 0b11)


def atop_valid(atop, size, length, burst, addr):
    """Local checks of an atomic request; returns (kind, operation, endian, operand size) or None."""
    kind = None
    operation = atop & 7
    endian = (atop >> 3) & 1
    if atop >> 4 == 0b01:
        kind = AK_STORE
    elif atop >> 4 == 0b10:
        kind = AK_LOAD
    elif atop == 0b110000:
        kind = AK_SWAP
    elif atop == 0b110001:
        kind = AK_COMPARE
    if kind is None:
        return None
    if length != 0 or burst != BURST_INCR:
        return None
    if kind == AK_COMPARE:
        if size not in (3, 4):
            return None
        operand = 1 << (size - 1)
    else:
        if size not in (2, 3):
            return None
        operand = 1 << size
    if addr % operand:
        return None
    return kind, operation, endian, operand


class GslModel:
    """Transaction-level model of the memory build: one requester side and its peer's memory."""

    def __init__(self, coherent=False):
        self.coherent = coherent
        self.windows = {"a": [], "b": []}       # completer window tables
        self.memory = {"a": SparseBytes(), "b": SparseBytes()}
        self.error_rows = {"a": set(), "b": set()}     # rows whose memory answers SLVERR

    # WINDOWS

    def set_window(self, side, index, window):
        table = self.windows[side]
        while len(table) <= index:
            table.append(Window(0, 0, valid=False))
        table[index] = window

    def lookup(self, side, row):
        for window in self.windows[side]:
            if window.valid and (window.base >> 8) <= row <= (window.limit >> 8):
                return window
        return None

    def completer_status(self, side, row, kind, coherent=False):
        window = self.lookup(side, row)
        if window is None:
            return ST_DECERR
        allowed = {"read": window.r, "write": window.w, "atomic": window.a}[kind]
        if not allowed or (coherent and window.noncoh):
            return ST_SLVERR
        return ST_OKAY

    def memory_status(self, side, row, kind, coherent=False):
        """Completion status once the request has run on memory, which may answer SLVERR."""
        status = self.completer_status(side, row, kind, coherent)
        if status == ST_OKAY and row in self.error_rows[side]:
            return ST_SLVERR
        return status

    # LOCAL CHECKS

    def local_status(self, burst, user, link_state, atop=0, size=0, length=0, addr=0):
        if burst not in (BURST_INCR, BURST_WRAP):
            return ST_SLVERR
        if burst == BURST_WRAP and length not in (1, 3, 7, 15):
            return ST_SLVERR
        if atop and atop_valid(atop, size, length, burst, addr) is None:
            return ST_SLVERR
        if user and not self.coherent:
            return ST_SLVERR
        if link_state != LINK_ACTIVE:
            return ST_SLVERR
        return None

    # WRITES

    def expect_write(self, peer, awid, addr, length, size, burst, wbeats, user=0, atop=0,
                     link_state=LINK_ACTIVE):
        """wbeats: list of (data int, strobe int) in beat order."""
        local = self.local_status(burst, user, link_state, atop, size, length, addr)
        if local is not None:
            expect = WriteExpect(awid, local, [], [], remote=False)
            if returns_read(atop):
                # AXI5 returns the read beat of these atomics even when they fail
                start = addr % BEAT_BYTES
                expect.atomic = AtomicExpect(kind=atop_kind(atop), size=1, addr=addr, returns=True,
                                             old=0, new=0, lanes=range(start, start + 1))
            return expect
        if atop:
            return self._expect_atomic(peer, awid, addr, size, atop, wbeats[0], bool(user))
        pieces = split_pieces(addr, length, size, burst)
        updates = []
        worst = ST_OKAY
        for piece in pieces:
            piece.status = self.memory_status(peer, piece.row, "write", bool(user))
            if SEVERITY[piece.status] > SEVERITY[worst]:
                worst = piece.status
            if piece.status != ST_OKAY:
                continue
            for beat in piece.beats:
                data, strobe = wbeats[beat.index]
                for lane in beat.lanes:
                    if strobe >> lane & 1:
                        target = (piece.row << 8) | (beat.addr & 0x80) | lane
                        updates.append((target, (data >> (8 * lane)) & 0xFF))
        return WriteExpect(awid, worst, pieces, updates, remote=True)

    def apply_write(self, peer, expect):
        memory = self.memory[peer]
        for target, value in expect.updates:
            memory[target] = value
        if expect.atomic is not None and expect.status == ST_OKAY:
            atom = expect.atomic
            memory[atom.addr:atom.addr + atom.size] = atom.new.to_bytes(atom.size, "little")

    def _expect_atomic(self, peer, awid, addr, size, atop, wbeat, coherent=False):
        kind, operation, endian, operand = atop_valid(atop, size, 0, BURST_INCR, addr)
        raddr = addr & RADDR_MASK
        row = raddr >> 8
        piece = Piece(row=row, beats=[Beat(0, addr, beat_lanes(addr, size))])
        piece.status = self.memory_status(peer, row, "atomic", coherent)
        data, _ = wbeat
        nbytes = 1 << size
        block = (addr & ~(nbytes - 1)) % BEAT_BYTES
        outbound = (data >> (8 * block)) & ((1 << (8 * nbytes)) - 1)
        memory = self.memory[peer]
        old = int.from_bytes(memory[raddr:raddr + operand], "little")
        if kind == AK_COMPARE:
            half = 8 * operand
            low = outbound & ((1 << half) - 1)
            high = outbound >> half
            at_low = addr % (2 * operand) == 0
            compare, swap = (low, high) if at_low else (high, low)
            new = atomic_result(kind, 0, operand, 0, old, compare, swap)
        else:
            new = atomic_result(kind, operation, operand, endian, old, outbound)
        atom = AtomicExpect(kind=kind, size=operand, addr=raddr, returns=kind != AK_STORE,
                            old=old, new=new, lanes=range(addr % BEAT_BYTES, addr % BEAT_BYTES + operand))
        return WriteExpect(awid, piece.status, [piece], [], remote=True, atomic=atom)

    # READS

    def expect_read(self, peer, arid, addr, length, size, burst, user=0, link_state=LINK_ACTIVE):
        local = self.local_status(burst, user, link_state, length=length)
        beats = beat_addresses(addr, length, size, burst)
        if local is not None:
            out = [(0, beat_lanes(b, size), local) for b in beats]
            return ReadExpect(arid, out, [], remote=False, zero_data=True)
        pieces = split_pieces(addr, length, size, burst, read=True)
        out = [None] * len(beats)
        memory = self.memory[peer]
        for piece in pieces:
            piece.status = self.memory_status(peer, piece.row, "read", bool(user))
            for beat in piece.beats:
                if piece.status == ST_OKAY:
                    base = (piece.row << 8) | (beat.addr & 0x80)
                    word = int.from_bytes(memory[base:base + BEAT_BYTES], "little")
                    out[beat.index] = (word, beat.lanes, ST_OKAY)
                else:
                    out[beat.index] = (0, beat.lanes, piece.status)
        return ReadExpect(arid, out, pieces, remote=True)

    def snapshot(self, side, addr, length):
        return bytes(self.memory[side][addr:addr + length])


def worst(statuses):
    result = ST_OKAY
    for status in statuses:
        if SEVERITY[status] > SEVERITY[result]:
            result = status
    return result


def lanes_mask(lanes):
    mask = 0
    for lane in lanes:
        mask |= 0xFF << (8 * lane)
    return mask


class SparseBytes:
    """Byte store for the model's remote memory."""

    def __init__(self):
        self.rows = {}

    def read(self, addr, length):
        out = bytearray()
        while length:
            row = addr >> 8
            offset = addr & 0xFF
            take = min(length, 256 - offset)
            data = self.rows.get(row)
            out += data[offset:offset + take] if data is not None else bytes(take)
            addr += take
            length -= take
        return bytes(out)

    def write(self, addr, data):
        data = bytes(data)
        while data:
            row = addr >> 8
            offset = addr & 0xFF
            take = min(len(data), 256 - offset)
            store = self.rows.setdefault(row, bytearray(256))
            store[offset:offset + take] = data[:take]
            addr += take
            data = data[take:]

    def __getitem__(self, key):
        if isinstance(key, slice):
            return self.read(key.start, key.stop - key.start)
        return self.read(key, 1)[0]

    def __setitem__(self, key, value):
        if isinstance(key, slice):
            self.write(key.start, value)
        else:
            self.write(key, bytes([value]))
