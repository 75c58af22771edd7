import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gsl_codec as c  # noqa: E402
from gsl_cohmodel import GslCohModel  # noqa: E402

AGENTS = {"a": 5, "b": 9}


def wire(channel, txn, ctype, line=0, src=5, dst=9):
    op = {"snp": c.OP_SNP, "srsp": c.OP_SRSP, "go": c.OP_GO}[channel]
    return c.decode_message(c.encode_coherence(op, txn, src, dst, ctype, line))


def model():
    return GslCohModel(AGENTS, 16)


def pass_through(coh, channel, txn, ctype, line, cycle):
    coh.packed("a", cycle, wire(channel, txn, ctype, line), 5)
    return coh.delivered("b", channel, cycle + 20, 5, txn, ctype, line)


def test_in_order_traffic_is_clean():
    coh = model()
    coh.accept("a", "go", 1, 9, 1, 2, 0x40)
    coh.accept("a", "snp", 1, 9, 2, 3, 0x40)
    coh.accept("a", "srsp", 2, 9, 3, 4)
    pass_through(coh, "go", 1, 2, 0x40, 10)
    pass_through(coh, "snp", 2, 3, 0x40, 12)
    pass_through(coh, "srsp", 3, 4, 0, 14)
    assert coh.finish() == []
    assert coh.outstanding() == 0


def test_snoop_packed_ahead_of_earlier_go():
    coh = model()
    coh.accept("a", "go", 1, 9, 1, 0, 0x40)
    coh.accept("a", "snp", 2, 9, 2, 0, 0x40)
    coh.packed("a", 20, wire("snp", 2, 0, 0x40), 5)
    assert any("ahead of GO" in e for e in coh.errors)


def test_snoop_to_another_line_may_pass_in_the_packer():
    coh = model()
    coh.accept("a", "go", 1, 9, 1, 0, 0x40)
    coh.accept("a", "snp", 2, 9, 2, 0, 0x80)
    coh.packed("a", 20, wire("snp", 2, 0, 0x80), 5)
    assert coh.errors == []


def test_snoop_delivered_before_counted_go():
    coh = model()
    coh.accept("a", "go", 1, 9, 1, 0, 0x40)
    coh.accept("a", "snp", 2, 9, 2, 0, 0x80)
    coh.packed("a", 20, wire("go", 1, 0, 0x40), 5)
    coh.packed("a", 22, wire("snp", 2, 0, 0x80), 5)
    coh.delivered("b", "snp", 40, 5, 2, 0, 0x80)
    assert any("were packed before it" in e for e in coh.errors)


def test_duplicate_and_changed_fields():
    coh = model()
    coh.accept("a", "go", 1, 9, 7, 1, 0x40)
    pass_through(coh, "go", 7, 1, 0x40, 10)
    coh.delivered("b", "go", 50, 5, 7, 1, 0x40)
    assert any("delivered twice" in e for e in coh.errors)
    coh = model()
    coh.accept("a", "go", 1, 9, 7, 1, 0x40)
    coh.packed("a", 10, wire("go", 7, 1, 0x40), 5)
    coh.delivered("b", "go", 30, 5, 7, 1, 0x41)
    assert coh.errors and coh.finish()


def test_wrong_source_agent():
    coh = model()
    coh.accept("a", "srsp", 1, 9, 3, 2)
    coh.packed("a", 10, wire("srsp", 3, 2), 5)
    coh.delivered("b", "srsp", 30, 6, 3, 2)
    assert any("expected the source" in e for e in coh.errors)


def test_lost_message_is_reported():
    coh = model()
    coh.accept("a", "go", 1, 9, 1, 0, 0x40)
    assert any("never delivered" in e for e in coh.finish())


def test_link_reset_makes_loss_legal():
    coh = model()
    coh.accept("a", "go", 1, 9, 1, 0, 0x40)
    coh.link_reset("a")
    assert coh.finish() == []
    assert len(coh.lost) == 1


def test_tracker_peak():
    coh = model()
    for k in range(4):
        coh.accept("a", "go", k, 9, k, 0, 0x40 + k)
    for k in range(4):
        coh.packed("a", 30 + 2 * k, wire("go", k, 0, 0x40 + k), 5)
    assert coh.tracker_peak("a", 14) == 4


def test_go_order_and_dropped_messages():
    coh = model()
    coh.accept("a", "go", 1, 9, 1, 0, 0x40)
    coh.accept("a", "go", 2, 9, 2, 0, 0x80)
    coh.packed("a", 20, wire("go", 2, 0, 0x80), 5)
    assert any("ahead of GO" in e for e in coh.errors)
    coh = model()
    coh.accept("a", "go", 1, 9, 1, 0, 0x40, time=10, active=False)
    coh.packed("a", 20, wire("go", 1, 0, 0x40), 5)
    coh.delivered("b", "go", 40, 5, 1, 0, 0x40)
    assert len(coh.errors) == 2
    coh = model()
    coh.accept("a", "go", 1, 9, 1, 0, 0x40, time=10)
    coh.link_reset("a", time=20, cycle=20)
    coh.packed("a", 19, wire("go", 1, 0, 0x40), 5)
    coh.delivered("b", "go", 40, 5, 1, 0, 0x40, time=30)
    assert coh.errors == []
    coh.accept("a", "srsp", 50, 9, 2, 1, time=50)
    coh.link_reset("b", time=60, cycle=60)
    coh.packed("a", 52, wire("srsp", 2, 1), 5)
    coh.delivered("b", "srsp", 70, 5, 2, 1, time=70)
    assert any("delivered after it" in e for e in coh.errors)


def test_delivery_order_per_channel():
    coh = model()
    coh.accept("a", "srsp", 1, 9, 1, 0)
    coh.accept("a", "srsp", 2, 9, 2, 0)
    coh.packed("a", 20, wire("srsp", 1, 0), 5)
    coh.packed("a", 22, wire("srsp", 2, 0), 5)
    coh.delivered("b", "srsp", 40, 5, 2, 0)
    assert any("ahead of SRSP" in e for e in coh.errors)
