import random
import sys
import zlib
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gsl_codec as c  # noqa: E402
import gsl_model as m  # noqa: E402


def bitwise_crc(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def random_row(rng):
    return bytes(rng.getrandbits(8) for _ in range(256))


def random_message(rng):
    kind = rng.randrange(12)
    tag, src, dst = rng.randrange(512), rng.randrange(1024), rng.randrange(1024)
    if kind == 0:
        return c.encode_read(tag, src, dst, rng.randrange(1 << 31) << 8)
    if kind == 1:
        return c.encode_read(tag, src, dst, rng.randrange(1 << 46) << 8, coherent=rng.random() < 0.5)
    if kind == 2:
        return c.encode_write(tag, src, dst, rng.randrange(1 << 31) << 8, random_row(rng))
    if kind == 3:
        strobe = rng.getrandbits(256) if rng.random() < 0.7 else c.ALL_STROBES
        return c.encode_write(tag, src, dst, rng.randrange(1 << 46) << 8, random_row(rng), strobe)
    if kind == 4:
        akind = rng.randrange(4)
        size64 = rng.randrange(2)
        count = 2 if akind == c.AK_COMPARE and size64 else 1
        operands = [rng.getrandbits(64) for _ in range(count)]
        return c.encode_atomic(tag, src, dst, rng.randrange(1 << 51) << 3, akind, rng.randrange(8),
                               size64, rng.randrange(2), operands)
    if kind == 5:
        return c.encode_cpl(tag, src, dst, rng.choice([0, 2, 3]))
    if kind == 6:
        return c.encode_cpl_d(tag, src, dst, random_row(rng))
    if kind == 7:
        return c.encode_cpl_a(tag, src, dst, rng.getrandbits(64), rng.randrange(2))
    if kind == 8:
        count = rng.randrange(4)
        return c.encode_mgt(rng.randrange(256), rng.randrange(256),
                            [rng.getrandbits(64) for _ in range(count)],
                            poisoned=rng.random() < 0.3, last=rng.random() < 0.5)
    if kind == 9:
        credits = {"req": 256, "rsp": 256, "dat": 256, "mgt": 4, "snp": rng.randrange(512)}
        return c.encode_grant(rng.randrange(1024), rng.randrange(2), credits)
    if kind == 10:
        return c.encode_coherence(rng.choice([c.OP_SNP, c.OP_GO]), rng.randrange(4096),
                                  src, dst, rng.randrange(8), rng.getrandbits(48))
    return c.encode_coherence(c.OP_SRSP, rng.randrange(4096), src, dst, rng.randrange(8))


def test_crc_matches_zlib_and_bitwise():
    rng = random.Random(3)
    for _ in range(50):
        body = bytes(rng.getrandbits(8) for _ in range(252))
        assert c.crc32(body + b"\0" * 4) == zlib.crc32(body) == bitwise_crc(body)
    flit = c.Flit(ftype=c.FT_PROT, seq=17, ack=4095, units=[rng.getrandbits(64) for _ in range(31)])
    raw = flit.to_bytes()
    assert int.from_bytes(raw[252:], "little") == bitwise_crc(raw[:252])


def test_flit_layout():
    units = [0x1111111111111111 * (u % 15 + 1) for u in range(31)]
    flit = c.Flit(ftype=c.FT_PROT, seq=0xABC, ack=0x123, nak=1, replayed=1, units=units)
    raw = flit.to_bytes()
    assert int.from_bytes(raw[0:4], "little") == 0x01 | 4 | 8 | 0xABC << 4 | 0x123 << 16
    for u in range(31):
        assert int.from_bytes(raw[4 + 8 * u:12 + 8 * u], "little") == units[u]
    beat0, beat1 = flit.beats()
    assert beat0 & 0xFFFFFFFF == int.from_bytes(raw[0:4], "little")
    # unit 15 spans the beats: bytes 124 to 131
    assert (beat0 >> (124 * 8)) | ((beat1 & 0xFFFFFFFF) << 32) == units[15]
    back = c.flit_from_beats(beat0, beat1)
    assert back.good and back.units == units and back.seq == 0xABC and back.ack == 0x123
    assert back.nak == 1 and back.replayed == 1
    broken = c.flit_from_beats(beat0 ^ (1 << 700), beat1)
    assert not broken.good
    high = c.flit_from_bytes(c.Flit(ftype=c.FT_IDLE, high=1).to_bytes())
    assert high.crc_ok and not high.good
    assert not c.flit_from_bytes(c.Flit(ftype=c.FT_RSVD).to_bytes()).good


def test_credit_and_init_units():
    counts = {"req": 4095, "rsp": 1, "dat": 2048, "mgt": 7, "snp": 0}
    unit = c.pack_credit_unit(counts)
    assert c.unpack_credit_unit(unit) == counts
    assert unit == 4095 | 1 << 12 | 2048 << 24 | 7 << 36
    assert c.pack_init_unit(1, 1) == 0x13
    assert c.has_credit_unit(c.FT_IDLE, 0)
    assert c.has_credit_unit(c.FT_PROT, 4088)
    assert not c.has_credit_unit(c.FT_PROT, 4089)
    assert not c.has_credit_unit(c.FT_INIT, 0)


def test_message_fields():
    units = c.encode_read(0x1FF, 0x3FF, 0x155, 0x7F_FFFF_FF00)
    assert len(units) == 1 and units[0] & 0xF == c.OP_RD_S
    msg = c.decode_message(units)
    assert (msg["tag"], msg["src"], msg["dst"], msg["addr"]) == (0x1FF, 0x3FF, 0x155, 0x7F_FFFF_FF00)
    long_read = c.encode_read(1, 2, 3, 1 << 39)
    assert long_read[0] & 0xF == c.OP_RD_L and long_read[1] == 1 << 39
    row = bytes(range(256))
    write = c.encode_write(5, 6, 7, 0x100, row)
    assert write[0] & 0xF == c.OP_WR_S and len(write) == 33
    assert write[1] == int.from_bytes(row[0:8], "little")
    sparse = c.encode_write(5, 6, 7, 0x100, row, strobe=1 << 64 | 3)
    assert sparse[0] >> 34 & 1 and len(sparse) == 38
    assert sparse[2] == 3 and sparse[3] == 1
    msg = c.decode_message(sparse)
    assert msg["strobe"] == 1 << 64 | 3 and msg["row"] == row
    cpl = c.encode_cpl(9, 10, 11, c.ST_DECERR)
    assert cpl[0] == 7 | 9 << 4 | 10 << 13 | 11 << 23 | 3 << 33
    grant = c.encode_grant(0x2AA, 1, {"req": 256, "rsp": 256, "dat": 256, "mgt": 4})
    assert grant[0] == 13 | 0x2AA << 4 | 1 << 14
    assert grant[1] == 256 | 256 << 9 | 256 << 18 | 4 << 27
    mgt = c.encode_mgt(c.MT_CAP_RSP, 1, [0xDEAD], last=True)
    assert mgt[0] == 12 | 2 << 4 | 1 << 12 | 1 << 16 | 1 << 24
    atom = c.encode_atomic(1, 2, 3, 0x108, c.AK_COMPARE, 0, 1, 0, [5, 6])
    assert len(atom) == 4 and atom[0] >> 35 & 3 == 3 and atom[0] >> 40 & 1
    cpl_a = c.encode_cpl_a(1, 2, 3, 0x89ABCDEF, 0)
    assert cpl_a[1] == 0x89ABCDEF89ABCDEF
    go = c.encode_coherence(c.OP_GO, 0xFFF, 1, 2, 5, 0xFFFF_FFFF_FFFF)
    assert go[1] == 0xFFFF_FFFF_FFFF << 6


def test_random_roundtrip_and_stream():
    rng = random.Random(11)
    for trial in range(20):
        messages = [random_message(rng) for _ in range(rng.randrange(1, 40))]
        stream = []
        for units in messages:
            stream.append(units)
            for _ in range(rng.randrange(3)):
                stream.append([0])
        start = rng.randrange(4096)
        flits = c.pack_stream(stream, start_seq=start)
        parser = c.StreamParser()
        got = []
        for flit in flits:
            again = c.flit_from_bytes(flit.to_bytes())
            assert again.good
            done, _ = parser.feed(again)
            got.extend(done)
        assert not parser.open
        assert [g.units for g in got] == messages
        for units, message in zip(messages, got):
            assert c.decode_message(units).fields == message.fields


def test_stream_skips_credit_unit_and_continues():
    row = bytes(range(256))
    messages = [c.encode_write(t, 1, 2, t << 8, row) for t in range(3)]
    flits = c.pack_stream(messages, start_seq=4095, counts={"req": 9})
    assert flits[1].seq == 0 and flits[1].cu
    assert c.unpack_credit_unit(flits[1].units[0])["req"] == 9
    parser = c.StreamParser()
    done0, tally0 = parser.feed(flits[0])
    assert done0 == [] and parser.open and tally0.headers["req"] == 1
    done1, tally1 = parser.feed(flits[1])
    assert [d["tag"] for d in done1] == [0] and done1[0].first_seq == 4095 and done1[0].last_seq == 0
    assert tally1.ends["write"] == 1


def test_reserved_opcode_is_protocol_error():
    flit = c.Flit(ftype=c.FT_PROT, seq=1, units=[14] + [0] * 30)
    with pytest.raises(c.ProtocolError):
        c.StreamParser().feed(flit)


def test_model_bursts():
    assert m.beat_addresses(0x1C0, 3, 6, m.BURST_WRAP) == [0x1C0, 0x100, 0x140, 0x180]
    assert m.beat_addresses(0x103, 2, 7, m.BURST_INCR) == [0x103, 0x180, 0x200]
    pieces = m.split_pieces(0x180, 3, 7, m.BURST_WRAP)
    assert [p.row for p in pieces] == [1, 0, 1]
    pieces = m.split_pieces(0x30, 3, 4, m.BURST_WRAP, read=True)
    assert [[b.addr for b in p.beats] for p in pieces] == [[0x30], [0x00, 0x10, 0x20]]
    assert len(m.split_pieces(0x30, 3, 4, m.BURST_WRAP)) == 1
    pieces = m.split_pieces(0x80, 1, 7, m.BURST_WRAP, read=True)
    assert [(p.row, len(p.beats)) for p in pieces] == [(0, 1), (0, 1)]
    assert list(m.beat_lanes(0x103, 2)) == [3]
    assert list(m.beat_lanes(0x105, 3)) == list(range(5, 8))


def test_model_windows_and_atomics():
    model = m.GslModel()
    model.set_window("b", 0, m.Window(0x1000, 0x1F00, w=False))
    model.set_window("b", 1, m.Window(0x0, 0xFF00))
    assert model.completer_status("b", 0x10, "write") == c.ST_SLVERR
    assert model.completer_status("b", 0x10, "read") == c.ST_OKAY
    assert model.completer_status("b", 0x20, "read") == c.ST_OKAY
    assert model.completer_status("b", 0x100, "read") == c.ST_DECERR
    assert c.atomic_result(c.AK_STORE, 0, 4, 0, 0xFFFFFFFF, 1) == 0
    assert c.atomic_result(c.AK_STORE, 4, 4, 0, 0xFFFFFFFF, 1) == 1
    assert c.atomic_result(c.AK_STORE, 6, 4, 0, 0xFFFFFFFF, 1) == 0xFFFFFFFF
    assert c.atomic_result(c.AK_STORE, 0, 4, 1, 0x000000FF, 0x01000000) == 0x010000FF
    assert c.atomic_result(c.AK_COMPARE, 0, 8, 0, 5, 5, 9) == 9
    assert c.atomic_result(c.AK_COMPARE, 0, 8, 0, 5, 4, 9) == 5


def test_placement_and_write_rules():
    rng = random.Random(9)
    read = c.encode_read(1, 2, 3, 0x100)
    cpl = c.encode_cpl(4, 3, 2)
    write = c.encode_write(5, 2, 3, 0x200, random_row(rng))
    parser = c.StreamParser()
    done, _ = parser.feed(c.pack_stream([cpl, read, write])[0])
    assert c.placement_problems(parser.started, done) == []
    parser = c.StreamParser()
    done, _ = parser.feed(c.pack_stream([read, cpl])[0])
    assert "placement order" in c.placement_problems(parser.started, done)[0]
    row = bytes(range(256))
    strobe = c.ALL_STROBES & ~(1 << 7)
    sparse = c.decode_message(c.encode_write(6, 2, 3, 0x300, row, strobe))
    assert "nonzero data in byte 7" in c.write_problems(sparse)[0]
    clean = bytes(0 if k == 7 else row[k] for k in range(256))
    assert c.write_problems(c.decode_message(c.encode_write(6, 2, 3, 0x300, clean, strobe))) == []
    forced = c.decode_message(c.encode_write(6, 2, 3, 0x300, row, force_be=True))
    assert "every strobe set" in c.write_problems(forced)[0]
