import random
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gsl_codec as c  # noqa: E402
import gsl_packmodel as p  # noqa: E402
from test_gsl_codec import random_message  # noqa: E402


def stream_with_gaps(rng, count):
    units = []
    for _ in range(count):
        units += random_message(rng)
        units += [0] * rng.choice([0, 0, 0, 1, 2, 5])
    return units


def pack(units, start_seq=0):
    return c.pack_stream([units], start_seq=start_seq, counts={"req": 3, "rsp": 5})


def decoded(flits):
    parser = c.StreamParser()
    out = []
    for flit in flits:
        messages, _ = parser.feed(flit)
        out += [(m.op, sorted((k, v) for k, v in m.fields.items() if k != "payload"), m.units) for m in messages]
    assert not parser.open
    return out


@pytest.mark.parametrize("seed", range(6))
def test_spread_keeps_the_stream(seed):
    rng = random.Random(seed)
    units = stream_with_gaps(rng, 200)
    units += [0] * (c.UNITS * 2)
    flits = pack(units, start_seq=rng.randrange(c.SEQ_MOD))
    walker = p.FlitWalker()
    moved = 0
    out = []
    for count, flit in enumerate(flits):
        layout = walker.layout(flit)
        changed = p.spread(flit, layout, rng, p.spread_target(count) if count % 2 else None)
        if changed is not None:
            moved += 1
            assert changed.units[0] == flit.units[0] or not flit.cu
        out.append(changed or flit)
    assert moved > len(flits) // 4
    assert decoded(out) == decoded(flits)


def test_replayed_flit_keeps_its_layout():
    rng = random.Random(9)
    flits = pack(stream_with_gaps(rng, 60))
    walker = p.FlitWalker()
    layouts = [walker.layout(flit) for flit in flits]
    for index in (1, 2, 3):
        again = c.Flit(ftype=c.FT_PROT, seq=flits[index].seq, replayed=1, units=flits[index].units)
        assert walker.layout(again) == layouts[index]


def test_target_unit_is_reached():
    rng = random.Random(4)
    messages = c.encode_cpl(1, 2, 3) + c.encode_read(4, 5, 6, 0x1000) + c.encode_cpl(7, 8, 9)
    flit = c.Flit(ftype=c.FT_PROT, seq=3, units=messages + [0] * (c.UNITS - 3))
    layout = p.FlitWalker().layout(flit)
    for unit in range(1, 29):
        changed = p.spread(flit, layout, rng, (1, unit))
        assert c.bits(changed.units[unit], 3, 0) == c.OP_RD_S


def test_continuation_and_credit_unit():
    rng = random.Random(5)
    row = bytes(range(256))
    units = c.encode_cpl(1, 2, 3) * 29 + c.encode_write(1, 2, 3, 0x100, row) + c.encode_cpl(4, 5, 6)
    flits = pack(units, start_seq=7)
    walker = p.FlitWalker()
    first = walker.layout(flits[0])
    second = walker.layout(flits[1])
    assert first.tail().unit == 29 and first.carry_out == 31
    assert second.cu and second.segments[0].head is False and second.segments[0].length == 30
    assert "cont" in second.classes() and "cu" in second.classes()
    third = walker.layout(flits[2])
    assert third.segments[0].length == 1 and third.segments[1].op == c.OP_CPL
    assert p.spread(flits[2], third, rng, (0, 20)).units[20] == flits[2].units[1]
