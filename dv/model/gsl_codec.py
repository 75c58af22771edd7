import zlib
from dataclasses import dataclass, field

# FLIT LAYOUT
FLIT_BYTES = 256
BEAT_BYTES = 128
CRC_SPAN = 252
UNITS = 31
UNIT_MASK = (1 << 64) - 1
SEQ_MOD = 4096
CU_CADENCE = 8
ROW_BYTES = 256
ROW_UNITS = 32
BE_UNITS = 4

FT_IDLE = 0
FT_PROT = 1
FT_INIT = 2
FT_RSVD = 3

# OPCODES
OP_NOP = 0
OP_RD_S = 1
OP_WR_S = 2
OP_RD_L = 3
OP_WR_L = 4
OP_ATOM = 5
OP_SNP = 6
OP_CPL = 7
OP_CPL_D = 8
OP_CPL_A = 9
OP_SRSP = 10
OP_GO = 11
OP_MGT = 12
OP_GRANT = 13

OP_NAMES = {
    OP_NOP: "NOP", OP_RD_S: "RD_S", OP_WR_S: "WR_S", OP_RD_L: "RD_L",
    OP_WR_L: "WR_L", OP_ATOM: "ATOM", OP_SNP: "SNP", OP_CPL: "CPL",
    OP_CPL_D: "CPL_D", OP_CPL_A: "CPL_A", OP_SRSP: "SRSP", OP_GO: "GO",
    OP_MGT: "MGT", OP_GRANT: "GRANT",
}

HEADER_UNITS = {
    OP_NOP: 1, OP_RD_S: 1, OP_WR_S: 1, OP_RD_L: 2, OP_WR_L: 2, OP_ATOM: 2,
    OP_SNP: 2, OP_CPL: 1, OP_CPL_D: 1, OP_CPL_A: 1, OP_SRSP: 1, OP_GO: 2,
    OP_MGT: 1, OP_GRANT: 2,
}

READS = (OP_RD_S, OP_RD_L)
WRITES = (OP_WR_S, OP_WR_L)
REQUESTS = (OP_RD_S, OP_RD_L, OP_WR_S, OP_WR_L, OP_ATOM)
COMPLETIONS = (OP_CPL, OP_CPL_D, OP_CPL_A)
COHERENCE = (OP_SNP, OP_SRSP, OP_GO)

# atomic kinds
AK_STORE = 0
AK_LOAD = 1
AK_SWAP = 2
AK_COMPARE = 3

# completion status
ST_OKAY = 0
ST_SLVERR = 2
ST_DECERR = 3

# management types
MT_CAP_REQ = 0x01
MT_CAP_RSP = 0x02
MT_RSTPREP_REQ = 0x03
MT_RSTPREP_RSP = 0x04
MT_TSYNC_REQ = 0x10
MT_TSYNC_RSP = 0x11
MT_KNOWN = (MT_CAP_REQ, MT_CAP_RSP, MT_RSTPREP_REQ, MT_RSTPREP_RSP,
            MT_TSYNC_REQ, MT_TSYNC_RSP)

# channels
CHANNELS = ("req", "rsp", "dat", "mgt", "snp")
CU_SHIFT = {"req": 0, "rsp": 12, "dat": 24, "mgt": 36, "snp": 48}
GRANT_FIELDS = {"req": (0, 9), "rsp": (9, 9), "dat": (18, 9), "mgt": (27, 4),
                "snp": (31, 9)}


class ProtocolError(Exception):
    pass


def bits(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def put(value, high, low):
    width = high - low + 1
    if value >> width:
        raise ValueError(f"{value:#x} does not fit in [{high}:{low}]")
    return value << low


def crc32(body):
    return zlib.crc32(bytes(body[:CRC_SPAN])) & 0xFFFFFFFF


def has_credit_unit(ftype, seq):
    return ftype == FT_IDLE or (ftype == FT_PROT and seq % CU_CADENCE == 0)


# FLIT HEADER

def pack_header(ftype, seq=0, ack=0, nak=0, replayed=0):
    return (put(ftype, 1, 0) | put(nak, 2, 2) | put(replayed, 3, 3)
            | put(seq, 15, 4) | put(ack, 27, 16))


@dataclass
class Flit:
    ftype: int = FT_IDLE
    seq: int = 0
    ack: int = 0
    nak: int = 0
    replayed: int = 0
    units: list = field(default_factory=lambda: [0] * UNITS)
    high: int = 0                   # header bits 31:28, zero when well formed
    crc: int = None                 # as received; None means computed

    @property
    def header(self):
        return pack_header(self.ftype, self.seq, self.ack, self.nak,
                           self.replayed) | (self.high << 28)

    @property
    def cu(self):
        return has_credit_unit(self.ftype, self.seq)

    def body(self):
        out = bytearray(self.header.to_bytes(4, "little"))
        for unit in self.units:
            out += (unit & UNIT_MASK).to_bytes(8, "little")
        return out

    def to_bytes(self):
        body = self.body()
        crc = crc32(body) if self.crc is None else self.crc
        return bytes(body + crc.to_bytes(4, "little"))

    def beats(self):
        raw = self.to_bytes()
        return (int.from_bytes(raw[:BEAT_BYTES], "little"),
                int.from_bytes(raw[BEAT_BYTES:], "little"))

    @property
    def crc_ok(self):
        return self.crc is None or self.crc == crc32(self.body())

    @property
    def good(self):
        return self.crc_ok and self.high == 0 and self.ftype != FT_RSVD

    def reseal(self):
        self.crc = None
        return self


def flit_from_bytes(raw):
    raw = bytes(raw)
    if len(raw) != FLIT_BYTES:
        raise ValueError("a flit is 256 bytes")
    head = int.from_bytes(raw[0:4], "little")
    units = [int.from_bytes(raw[4 + 8 * u:12 + 8 * u], "little") for u in range(UNITS)]
    return Flit(ftype=bits(head, 1, 0), nak=bits(head, 2, 2),
                replayed=bits(head, 3, 3), seq=bits(head, 15, 4),
                ack=bits(head, 27, 16), high=bits(head, 31, 28), units=units,
                crc=int.from_bytes(raw[CRC_SPAN:], "little"))


def flit_from_beats(beat0, beat1):
    return flit_from_bytes(beat0.to_bytes(BEAT_BYTES, "little")
                           + beat1.to_bytes(BEAT_BYTES, "little"))


def units_to_int(units):
    value = 0
    for index, unit in enumerate(units):
        value |= (unit & UNIT_MASK) << (64 * index)
    return value


def int_to_units(value, count=UNITS):
    return [(value >> (64 * index)) & UNIT_MASK for index in range(count)]


# CREDIT, INIT, IDLE

def pack_credit_unit(counts):
    unit = 0
    for name in CHANNELS:
        unit |= (counts.get(name, 0) % SEQ_MOD) << CU_SHIFT[name]
    return unit


def unpack_credit_unit(unit):
    return {name: (unit >> CU_SHIFT[name]) & 0xFFF for name in CHANNELS}


def credit_unit_ok(unit):
    return bits(unit, 63, 60) == 0


def pack_init_unit(seen, root, version=1):
    return put(seen, 0, 0) | put(root, 1, 1) | put(version, 7, 4)


def unpack_init_unit(unit):
    return {"seen": bits(unit, 0, 0), "root": bits(unit, 1, 1),
            "version": bits(unit, 7, 4), "rest": bits(unit, 63, 8)}


def init_flit(seen, root):
    units = [0] * UNITS
    units[0] = pack_init_unit(seen, root)
    return Flit(ftype=FT_INIT, units=units)


def idle_flit(counts, ack=0, nak=0):
    units = [0] * UNITS
    units[0] = pack_credit_unit(counts)
    return Flit(ftype=FT_IDLE, ack=ack, nak=nak, units=units)


# MESSAGES

@dataclass
class Message:
    op: int
    fields: dict = field(default_factory=dict)
    header: list = field(default_factory=list)
    data: list = field(default_factory=list)
    first_seq: int = None           # flit holding header unit 0
    last_seq: int = None            # flit holding the last unit
    first_unit: int = None          # unit index of header unit 0 in its flit

    @property
    def units(self):
        return self.header + self.data

    @property
    def name(self):
        return OP_NAMES.get(self.op, f"OP{self.op}")

    def __getitem__(self, key):
        return self.fields[key]

    def get(self, key, default=None):
        return self.fields.get(key, default)

    @property
    def channels(self):
        return message_channels(self.op)

    @property
    def cap_class(self):
        if self.op in READS:
            return "read"
        if self.op in WRITES or self.op == OP_ATOM:
            return "write"
        if self.op in (OP_CPL_D, OP_CPL_A):
            return "dcpl"
        return None

    def __repr__(self):
        shown = ", ".join(f"{k}={v:#x}" if isinstance(v, int) else f"{k}={v}"
                          for k, v in self.fields.items() if k not in ("row", "strobe"))
        return f"{self.name}({shown})"


def message_channels(op):
    if op in REQUESTS:
        return ("req", "dat") if op in (OP_WR_S, OP_WR_L, OP_ATOM) else ("req",)
    if op in (OP_CPL, OP_CPL_D, OP_CPL_A, OP_SRSP, OP_GO):
        return ("rsp",)
    if op == OP_MGT:
        return ("mgt",)
    if op == OP_SNP:
        return ("snp",)
    return ()


def header_channel(op):
    if op in REQUESTS:
        return "req"
    if op in (OP_CPL, OP_CPL_D, OP_CPL_A, OP_SRSP, OP_GO):
        return "rsp"
    if op in (OP_MGT, OP_GRANT):
        return "mgt"
    if op == OP_SNP:
        return "snp"
    return None


def data_units_for(op, unit0):
    if op in (OP_WR_S, OP_CPL_D):
        return ROW_UNITS
    if op == OP_WR_L:
        return ROW_UNITS + (BE_UNITS if bits(unit0, 34, 34) else 0)
    if op == OP_ATOM:
        kind = bits(unit0, 36, 35)
        return 2 if kind == AK_COMPARE and bits(unit0, 40, 40) else 1
    if op == OP_CPL_A:
        return 1
    if op == OP_MGT:
        return bits(unit0, 13, 12)
    if op in HEADER_UNITS:
        return 0
    raise ProtocolError(f"reserved opcode {op}")


def row_to_units(row):
    row = bytes(row)
    if len(row) != ROW_BYTES:
        raise ValueError("a row is 256 bytes")
    return [int.from_bytes(row[8 * k:8 * k + 8], "little") for k in range(ROW_UNITS)]


def units_to_row(units):
    return b"".join((u & UNIT_MASK).to_bytes(8, "little") for u in units)


def strobe_to_units(strobe):
    return [(strobe >> (64 * j)) & UNIT_MASK for j in range(BE_UNITS)]


def units_to_strobe(units):
    value = 0
    for j, unit in enumerate(units):
        value |= (unit & UNIT_MASK) << (64 * j)
    return value


ALL_STROBES = (1 << ROW_BYTES) - 1


def short_form_ok(addr, coherent=False, strobe=ALL_STROBES):
    return not coherent and bits(addr, 53, 39) == 0 and strobe == ALL_STROBES


def _request_unit0(op, tag, src, dst):
    return put(op, 3, 0) | put(tag, 12, 4) | put(src, 22, 13) | put(dst, 32, 23)


def encode_read(tag, src, dst, addr, coherent=False, force_long=False):
    if addr & 0xFF:
        raise ValueError("reads move whole rows")
    if short_form_ok(addr, coherent) and not force_long:
        return [_request_unit0(OP_RD_S, tag, src, dst) | put(bits(addr, 38, 8), 63, 33)]
    unit0 = _request_unit0(OP_RD_L, tag, src, dst) | put(int(coherent), 33, 33)
    return [unit0, put(addr, 53, 0)]


def encode_write(tag, src, dst, addr, row, strobe=ALL_STROBES, coherent=False,
                 force_long=False, force_be=False):
    if addr & 0xFF:
        raise ValueError("writes move whole rows")
    data = row_to_units(row)
    if short_form_ok(addr, coherent, strobe) and not force_long and not force_be:
        return [_request_unit0(OP_WR_S, tag, src, dst) | put(bits(addr, 38, 8), 63, 33)] + data
    with_be = strobe != ALL_STROBES or force_be
    unit0 = (_request_unit0(OP_WR_L, tag, src, dst) | put(int(coherent), 33, 33)
             | put(int(with_be), 34, 34))
    body = (strobe_to_units(strobe) if with_be else []) + data
    return [unit0, put(addr, 53, 0)] + body


def encode_atomic(tag, src, dst, addr, kind, operation, size64, big_endian,
                  operands, coherent=False):
    unit0 = (_request_unit0(OP_ATOM, tag, src, dst) | put(int(coherent), 33, 33)
             | put(kind, 36, 35) | put(operation, 39, 37) | put(int(size64), 40, 40)
             | put(int(big_endian), 41, 41))
    expected = 2 if kind == AK_COMPARE and size64 else 1
    if len(operands) != expected:
        raise ValueError(f"atomic needs {expected} operand units")
    return [unit0, put(addr, 53, 0)] + [u & UNIT_MASK for u in operands]


def encode_cpl(tag, src, dst, status=ST_OKAY):
    return [put(OP_CPL, 3, 0) | put(tag, 12, 4) | put(src, 22, 13) | put(dst, 32, 23)
            | put(status, 34, 33)]


def encode_cpl_d(tag, src, dst, row):
    return [put(OP_CPL_D, 3, 0) | put(tag, 12, 4) | put(src, 22, 13)
            | put(dst, 32, 23)] + row_to_units(row)


def encode_cpl_a(tag, src, dst, value, size64):
    if size64:
        unit = value & UNIT_MASK
    else:
        unit = (value & 0xFFFFFFFF) | ((value & 0xFFFFFFFF) << 32)
    return [put(OP_CPL_A, 3, 0) | put(tag, 12, 4) | put(src, 22, 13)
            | put(dst, 32, 23), unit]


def encode_mgt(mtype, index=0, payload=(), poisoned=False, last=False, empty=False):
    payload = list(payload)
    if len(payload) > 3:
        raise ValueError("at most three payload units")
    unit0 = (put(OP_MGT, 3, 0) | put(mtype, 11, 4) | put(len(payload), 13, 12)
             | put(int(poisoned), 14, 14) | put(index, 23, 16) | put(int(last), 24, 24)
             | put(int(empty), 25, 25))
    return [unit0] + [u & UNIT_MASK for u in payload]


def encode_grant(agent, root, credits):
    unit0 = put(OP_GRANT, 3, 0) | put(agent, 13, 4) | put(int(root), 14, 14)
    unit1 = 0
    for name, (low, width) in GRANT_FIELDS.items():
        unit1 |= put(credits.get(name, 0), low + width - 1, low)
    return [unit0, unit1]


def encode_coherence(op, txn, src, dst, ctype, line=None):
    unit0 = (put(op, 3, 0) | put(txn, 15, 4) | put(src, 25, 16) | put(dst, 35, 26)
             | put(ctype, 38, 36))
    if op == OP_SRSP:
        return [unit0]
    return [unit0, put(line, 47, 0) << 6]


def decode_message(units):
    """Decode one whole message given as its list of units."""
    unit0 = units[0]
    op = bits(unit0, 3, 0)
    if op not in HEADER_UNITS or op == OP_NOP:
        raise ProtocolError(f"reserved or empty opcode {op}")
    nhdr = HEADER_UNITS[op]
    ndata = data_units_for(op, unit0)
    if len(units) != nhdr + ndata:
        raise ValueError(f"{OP_NAMES[op]} has {nhdr + ndata} units, got {len(units)}")
    header = list(units[:nhdr])
    data = list(units[nhdr:])
    f = {}
    zero_ok = True
    if op in (OP_RD_S, OP_WR_S):
        f.update(tag=bits(unit0, 12, 4), src=bits(unit0, 22, 13),
                 dst=bits(unit0, 32, 23), addr=bits(unit0, 63, 33) << 8, coherent=0)
    elif op in (OP_RD_L, OP_WR_L, OP_ATOM):
        f.update(tag=bits(unit0, 12, 4), src=bits(unit0, 22, 13),
                 dst=bits(unit0, 32, 23), coherent=bits(unit0, 33, 33),
                 addr=bits(header[1], 53, 0))
        zero_ok &= bits(unit0, 63, 42) == 0 and bits(header[1], 63, 54) == 0
        if op == OP_WR_L:
            f["be"] = bits(unit0, 34, 34)
            zero_ok &= bits(unit0, 41, 35) == 0 and f["addr"] & 0xFF == 0
        if op == OP_RD_L:
            zero_ok &= bits(unit0, 41, 34) == 0 and f["addr"] & 0xFF == 0
        if op == OP_ATOM:
            f.update(kind=bits(unit0, 36, 35), operation=bits(unit0, 39, 37),
                     size64=bits(unit0, 40, 40), big_endian=bits(unit0, 41, 41),
                     operands=list(data))
            zero_ok &= bits(unit0, 34, 34) == 0
    if op in (OP_WR_S, OP_WR_L):
        if op == OP_WR_L and f["be"]:
            f["strobe"] = units_to_strobe(data[:BE_UNITS])
            f["row"] = units_to_row(data[BE_UNITS:])
        else:
            f["strobe"] = ALL_STROBES
            f["row"] = units_to_row(data)
    if op in COMPLETIONS:
        f.update(tag=bits(unit0, 12, 4), src=bits(unit0, 22, 13),
                 dst=bits(unit0, 32, 23), status=bits(unit0, 34, 33))
        zero_ok &= bits(unit0, 63, 35) == 0
        if op == OP_CPL_D:
            f["row"] = units_to_row(data)
        if op == OP_CPL_A:
            f["value"] = data[0]
    if op in COHERENCE:
        f.update(txn=bits(unit0, 15, 4), src=bits(unit0, 25, 16),
                 dst=bits(unit0, 35, 26), ctype=bits(unit0, 38, 36))
        zero_ok &= bits(unit0, 63, 39) == 0
        if op != OP_SRSP:
            f["line"] = bits(header[1], 53, 6)
    if op == OP_MGT:
        f.update(mtype=bits(unit0, 11, 4), plen=bits(unit0, 13, 12),
                 poisoned=bits(unit0, 14, 14), index=bits(unit0, 23, 16),
                 last=bits(unit0, 24, 24), empty=bits(unit0, 25, 25), payload=list(data))
        zero_ok &= bits(unit0, 15, 15) == 0 and bits(unit0, 63, 26) == 0
    if op == OP_GRANT:
        f.update(agent=bits(unit0, 13, 4), root=bits(unit0, 14, 14))
        for name, (low, width) in GRANT_FIELDS.items():
            f[name] = bits(header[1], low + width - 1, low)
        zero_ok &= bits(unit0, 63, 15) == 0 and bits(header[1], 63, 40) == 0
    f["zero_ok"] = zero_ok
    return Message(op=op, fields=f, header=header, data=data)


# PLACEMENT ORDER

# CPL_A has one inline unit and no row, so it is ranked with the other completions
PLACEMENT_RANK = {
    OP_MGT: 0, OP_GRANT: 0, OP_SNP: 1, OP_SRSP: 1, OP_GO: 1, OP_CPL: 2, OP_CPL_A: 2,
    OP_RD_S: 3, OP_RD_L: 3, OP_ATOM: 4, OP_WR_S: 5, OP_WR_L: 5, OP_CPL_D: 5,
}
ROW_OPS = (OP_WR_S, OP_WR_L, OP_CPL_D)


def placement_problems(started, done):
    """Order, row-message and one-flit rules for the messages started and ended in one flit."""
    found = []
    ranks = [PLACEMENT_RANK.get(op, 9) for _, op, _ in started]
    if ranks != sorted(ranks):
        found.append("messages out of placement order "
                     f"{[OP_NAMES.get(op) for _, op, _ in started]}")
    if sum(op in ROW_OPS for _, op, _ in started) > 1:
        found.append("more than one message with row data starts")
    for index, op, _ in started:
        if index + HEADER_UNITS.get(op, 1) > UNITS:
            found.append(f"the header of {OP_NAMES.get(op)} is split across flits")
    for message in done:
        if message.op not in ROW_OPS and message.first_seq != message.last_seq:
            found.append(f"{message} has no row data but spans flits {message.first_seq} "
                         f"to {message.last_seq}")
    return found


def write_problems(message):
    """Byte-enable rules of a write on the wire."""
    found = []
    if message.op == OP_WR_L and message["be"] and message["strobe"] == ALL_STROBES:
        found.append(f"{message} carries byte enables with every strobe set")
    if message.op in WRITES:
        data = int.from_bytes(message["row"], "little")
        for byte in range(ROW_BYTES):
            if not message["strobe"] >> byte & 1 and data >> (8 * byte) & 0xFF:
                found.append(f"{message} has nonzero data in byte {byte}, whose enable is clear")
                break
    return found


# STREAM PARSER

@dataclass
class FlitTally:
    seq: int
    headers: dict = field(default_factory=lambda: {c: 0 for c in ("req", "rsp", "snp", "mgt")})
    ends: dict = field(default_factory=lambda: {"read": 0, "write": 0, "dcpl": 0})

    def cap_violations(self):
        found = []
        for channel, limit in (("req", 4), ("rsp", 4), ("snp", 1), ("mgt", 1)):
            if self.headers[channel] > limit:
                found.append(f"{self.headers[channel]} {channel} headers")
        for cls, count in self.ends.items():
            if count > 1:
                found.append(f"{count} {cls} messages end")
        return found


class StreamParser:
    """Unit stream of protocol flits in sequence order, continuing across flits."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.last_end = None
        self.started = []
        self._close()

    def _close(self):
        self.pending = None
        self.pending_units = []
        self.pending_needed = 0
        self.pending_first = None

    @property
    def open(self):
        return self.pending is not None

    def feed(self, flit):
        """Returns (messages completed in this flit, tally of the flit)."""
        if flit.ftype != FT_PROT:
            raise ValueError("only protocol flits carry the stream")
        first = 1 if flit.cu else 0
        done = []
        tally = FlitTally(seq=flit.seq)
        self.last_end = None
        self.started = []
        for index in range(first, UNITS):
            unit = flit.units[index]
            if self.pending is None:
                op = bits(unit, 3, 0)
                if op == OP_NOP:
                    continue
                if op not in HEADER_UNITS:
                    raise ProtocolError(f"reserved opcode {op} in flit {flit.seq} unit {index}")
                channel = header_channel(op)
                if channel:
                    tally.headers[channel] += 1
                self.started.append((index, op, unit))
                self.pending = op
                self.pending_units = [unit]
                self.pending_needed = HEADER_UNITS[op] + data_units_for(op, unit)
                self.pending_first = (flit.seq, index)
            else:
                self.pending_units.append(unit)
            if len(self.pending_units) == self.pending_needed:
                message = decode_message(self.pending_units)
                message.first_seq, message.first_unit = self.pending_first
                message.last_seq = flit.seq
                if message.cap_class:
                    tally.ends[message.cap_class] += 1
                done.append(message)
                self._close()
                self.last_end = index
        return done, tally


def pack_stream(messages, start_seq=0, counts=None):
    """Pack messages into protocol flits back to back; used by the codec's own tests."""
    flits = []
    queue = [u for m in messages for u in m]
    seq = start_seq
    while queue or not flits:
        units = [0] * UNITS
        first = 0
        if has_credit_unit(FT_PROT, seq):
            units[0] = pack_credit_unit(counts or {})
            first = 1
        for index in range(first, UNITS):
            if not queue:
                break
            units[index] = queue.pop(0)
        flits.append(Flit(ftype=FT_PROT, seq=seq, units=units))
        seq = (seq + 1) % SEQ_MOD
    return flits


# ATOMIC ARITHMETIC

def atomic_result(kind, operation, size, big_endian, original, operand, swap=None):
    """New memory value of an atomic; values are integers of size bytes, little-endian in memory."""
    width = 8 * size
    mask = (1 << width) - 1

    def swap_bytes(value):
        return int.from_bytes(value.to_bytes(size, "little"), "big")

    if kind == AK_SWAP:
        return operand & mask
    if kind == AK_COMPARE:
        return swap & mask if original == operand else original
    old = swap_bytes(original) if big_endian else original
    arg = swap_bytes(operand) if big_endian else operand

    def signed(value):
        return value - (1 << width) if value >> (width - 1) else value

    if operation == 0:
        new = (old + arg) & mask
    elif operation == 1:
        new = old & ~arg & mask
    elif operation == 2:
        new = old ^ arg
    elif operation == 3:
        new = old | arg
    elif operation == 4:
        new = old if signed(old) >= signed(arg) else arg
    elif operation == 5:
        new = old if signed(old) <= signed(arg) else arg
    elif operation == 6:
        new = max(old, arg)
    else:
        new = min(old, arg)
    return swap_bytes(new) if big_endian else new
