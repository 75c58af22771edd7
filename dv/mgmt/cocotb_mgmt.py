"""gsl_mgmt handshakes with dropped, late and repeated management messages."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

LS_DOWN = 0
LS_INIT = 1
LS_BOOT = 2
LS_CAP = 3
LS_ACTIVE = 4
LS_RSTPREP = 5

OP_MGT = 12
OP_GRANT = 13
CAP_REQ = 0x01
CAP_RSP = 0x02
RSTPREP_REQ = 0x03
RSTPREP_RSP = 0x04

T_MGT_RETRY = 65536
# a request is ready for a grant again this many cycles after its last grant
REPEAT_AFTER = T_MGT_RETRY + 1
LINK_HOLD = 4

INPUTS = (
    "cfg_link_en", "cfg_root", "cfg_link_reset", "cfg_rstprep", "cfg_peer_agent", "cfg_resp_lifetime",
    "cfg_link_hold", "pcs_link_up", "lr_init_valid", "lr_init_seen", "lr_init_root", "lt_init_sent",
    "lr_peer_ack_valid", "lt_retry_limit", "xr_proto_err", "cr_proto_err", "cp_quar_limit",
    "xr_grant_valid", "xr_grant", "cr_grant_rx", "cr_grant_cred", "cr_agent_id", "xr_empty",
    "ex_drained", "cp_outstanding", "xr_mgt_valid", "xr_mgt_hdr", "xr_mgt_pay", "xr_mgt_replayed",
    "mgt_res_grant", "tm_req_valid", "tm_req_hdr", "tm_req_inl", "tm_req_inl_units",
)


def mgt(kind, index=0, last=False, poisoned=False, empty=False):
    return OP_MGT | kind << 4 | int(poisoned) << 14 | index << 16 | int(last) << 24 | int(empty) << 25


class Bench:
    """Drives gsl_mgmt cycle by cycle: a scheduler that grants every offer one cycle after
    it appears, an MGT ingress queue, and a record of the messages granted."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.ingress = []
        self.granted = []  # (cycle, header) of each message granted
        self.pops = []  # (cycle, header) of each message taken from ingress
        self.link_resets = []
        self.poisons = []  # cycles of mg_mgt_poison

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
        for name in INPUTS:
            getattr(dut, name).value = 0
        dut.cfg_link_hold.value = LINK_HOLD
        dut.xr_empty.value = 1
        dut.ex_drained.value = 1
        dut.rst.value = 1
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst.value = 0
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        grant_next = 0
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            dut.mgt_res_grant.value = grant_next
            head = self.ingress[0] if self.ingress else None
            dut.xr_mgt_valid.value = head is not None
            dut.xr_mgt_hdr.value = head or 0
            await ReadOnly()
            valid = int(dut.mgt_res_valid.value)
            taken = valid and grant_next
            if taken:
                self.granted.append((self.cycle, int(dut.mgt_res_hdr.value)))
            grant_next = int(valid and not taken)
            if head is not None and int(dut.mg_mgt_pop.value):
                self.pops.append((self.cycle, self.ingress.pop(0)))
            if int(dut.link_rst.value):
                self.link_resets.append(self.cycle)
            if int(dut.mg_mgt_poison.value):
                self.poisons.append(self.cycle)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)
        await ReadOnly()

    async def until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.cycles(1)
        assert condition(), f"{what} not seen within {limit} cycles"

    def state(self):
        return int(self.dut.ls_state.value)

    def sent(self, kind, after=0, index=None):
        return [cycle for cycle, header in self.granted if cycle > after and header & 0xF == OP_MGT
                and header >> 4 & 0xFF == kind and index in (None, header >> 16 & 0xFF)]

    async def receive(self, header):
        """Puts one message in MGT ingress and waits until gsl_mgmt has taken it."""
        self.ingress.append(header)
        await self.until(lambda: not self.ingress, 64, f"the take of {header:#x}")

    async def drive(self, name, value):
        await RisingEdge(self.dut.clk)
        getattr(self.dut, name).value = value

    async def bring_up_to_cap(self):
        """DOWN, INIT and BOOT of an endpoint, with the peer's grant and init flits driven."""
        dut = self.dut
        await self.drive("cfg_link_en", 1)
        dut.pcs_link_up.value = 1
        await self.until(lambda: self.state() == LS_INIT, 64, "INIT")
        await self.drive("lr_init_valid", 1)
        dut.lr_init_seen.value = 1
        dut.lt_init_sent.value = 1
        await self.until(lambda: self.state() == LS_BOOT, 64, "BOOT")
        await self.drive("lr_init_valid", 0)
        dut.lt_init_sent.value = 0
        dut.lr_peer_ack_valid.value = 1
        await self.drive("cr_grant_rx", 1)
        await self.drive("cr_grant_rx", 0)
        await self.until(lambda: self.state() == LS_CAP, 64, "CAP")

    async def answer_cap(self, index, poisoned=False):
        await self.receive(mgt(CAP_RSP, index, last=index == 1, poisoned=poisoned))

    async def bring_up(self):
        await self.bring_up_to_cap()
        for index in (0, 1):
            await self.until(lambda: self.sent(CAP_REQ, index=index), 64, f"CAP_REQ {index}")
            await self.answer_cap(index)
        await self.until(lambda: self.state() == LS_ACTIVE, 8, "ACTIVE")

    async def expect_repeat(self, kind, first, what):
        """The request granted at `first` is offered again exactly REPEAT_AFTER cycles later."""
        await self.until(lambda: len(self.sent(kind, first - 1)) > 1, REPEAT_AFTER + 64, f"the repeat of {what}")
        repeat = self.sent(kind, first)[0]
        # the bench grants an offer one cycle after it appears
        assert repeat - first == REPEAT_AFTER + 1, \
            f"{what} granted at {first} and again at {repeat}, expected {REPEAT_AFTER + 1} cycles later"
        return repeat


@cocotb.test()
async def cap_answer_poisoned(dut):
    """A poisoned CAP_RSP 1 is dropped and logged, CAP_REQ 1 is repeated once T_MGT_RETRY cycles
    have passed, and its answer ends the exchange."""
    bench = Bench(dut)
    await bench.start()
    await bench.bring_up_to_cap()
    await bench.until(lambda: bench.sent(CAP_REQ, index=0), 64, "CAP_REQ 0")
    await bench.answer_cap(0)
    await bench.until(lambda: bench.sent(CAP_REQ, index=1), 64, "CAP_REQ 1")
    first = bench.sent(CAP_REQ, index=1)[0]
    await bench.answer_cap(1, poisoned=True)
    await bench.cycles(2)
    assert bench.poisons == [bench.pops[-1][0] + 1], "poisoned CAP_RSP not logged once"
    assert bench.state() == LS_CAP
    await bench.expect_repeat(CAP_REQ, first, "CAP_REQ 1")
    assert len(bench.sent(CAP_REQ)) == 3, "a request other than CAP_REQ 1 was repeated"
    await bench.answer_cap(1)
    await bench.until(lambda: bench.state() == LS_ACTIVE, 8, "ACTIVE after the repeated answer")


@cocotb.test()
async def cap_answer_after_repeat(dut):
    """The first answer to CAP_REQ 0 is taken while the repeat is offered, then in the cycle of
    the repeat's grant. Either way the exchange moves on to index 1 at once, the repeat starts no
    new wait, and the answer to the repeat is ignored."""
    bench = Bench(dut)
    await bench.start()
    for late in (0, 1):
        await bench.bring_up_to_cap()
        await bench.until(lambda: bench.sent(CAP_REQ, bench.cycle - 64, 0), 64, "CAP_REQ 0")
        first = bench.sent(CAP_REQ, bench.cycle - 64, 0)[0]
        await bench.until(lambda: bench.cycle == first + REPEAT_AFTER - 1 + late, REPEAT_AFTER + 8,
                          "the cycle before the repeat")
        bench.ingress.append(mgt(CAP_RSP, 0))
        await bench.until(lambda: len(bench.sent(CAP_REQ, first - 1)) == 3, 64, "CAP_REQ 1")
        assert bench.pops[-1] == (first + REPEAT_AFTER + late, mgt(CAP_RSP, 0))
        assert bench.sent(CAP_REQ, first - 1, 0) == [first, first + REPEAT_AFTER + 1]
        index1 = bench.sent(CAP_REQ, first - 1, 1)[0]
        await bench.answer_cap(0)
        assert bench.state() == LS_CAP
        await bench.answer_cap(1)
        await bench.until(lambda: bench.state() == LS_ACTIVE, 8, "ACTIVE")
        await bench.cycles(REPEAT_AFTER + 16)
        assert len(bench.sent(CAP_REQ, first - 1)) == 3, \
            f"CAP_REQ repeated after the exchange: {bench.sent(CAP_REQ, index1)}"
        await bench.drive("cfg_link_reset", 1)
        await bench.drive("cfg_link_reset", 0)
        await bench.drive("lr_peer_ack_valid", 0)
        await bench.until(lambda: bench.state() == LS_DOWN, 8, "DOWN")


@cocotb.test()
async def cap_request_in_boot(dut):
    """A CAP_REQ that reaches the root while it is still in BOOT is held and answered in CAP."""
    bench = Bench(dut)
    dut.cfg_root.value = 1
    await bench.start()
    await bench.drive("cfg_link_en", 1)
    dut.cfg_root.value = 1
    dut.pcs_link_up.value = 1
    await bench.until(lambda: bench.state() == LS_INIT, 64, "INIT")
    await bench.drive("lr_init_valid", 1)
    dut.lr_init_seen.value = 1
    dut.lt_init_sent.value = 1
    await bench.until(lambda: bench.state() == LS_BOOT, 64, "BOOT")
    await bench.drive("lr_init_valid", 0)
    dut.lt_init_sent.value = 0
    dut.lr_peer_ack_valid.value = 1
    await bench.until(lambda: bench.granted, 64, "the root's GRANT")
    await bench.drive("cr_grant_rx", 1)
    bench.ingress.append(mgt(CAP_REQ, 0))
    await bench.drive("cr_grant_rx", 0)
    await bench.until(lambda: bench.state() == LS_CAP, 8, "CAP")
    await bench.until(lambda: bench.sent(CAP_RSP, index=0), 64, "CAP_RSP 0")
    took = bench.pops[0][0]
    assert all(cycle > took for cycle in bench.sent(CAP_RSP)), "answer before the request was taken"


@cocotb.test()
async def rstprep_answer_poisoned(dut):
    """A poisoned RSTPREP_RSP is dropped, RSTPREP_REQ is repeated once T_MGT_RETRY cycles have
    passed, and the answer to the repeat ends the handshake with a link reset."""
    bench = Bench(dut)
    await bench.start()
    await bench.bring_up()
    await bench.drive("cfg_rstprep", 1)
    await bench.drive("cfg_rstprep", 0)
    await bench.until(lambda: bench.sent(RSTPREP_REQ), 64, "RSTPREP_REQ")
    first = bench.sent(RSTPREP_REQ)[0]
    await bench.receive(mgt(RSTPREP_RSP, poisoned=True))
    await bench.cycles(2)
    assert bench.poisons == [bench.pops[-1][0] + 1], "poisoned RSTPREP_RSP not logged once"
    assert bench.state() == LS_RSTPREP
    await bench.expect_repeat(RSTPREP_REQ, first, "RSTPREP_REQ")
    await bench.receive(mgt(RSTPREP_RSP))
    await bench.until(lambda: bench.link_resets, 8, "the link reset")


@cocotb.test()
async def rstprep_both_started(dut):
    """Both sides start reset-prepare. The side under test gets its answer while a tag is
    outstanding and the peer's RSTPREP_REQ is still unanswered. Once the tag completes it sends
    RSTPREP_RSP and takes its link reset 17 cycles after that grant, when the answer's flit,
    which starts 14 cycles after the grant, has begun."""
    bench = Bench(dut)
    await bench.start()
    await bench.bring_up()
    await bench.drive("cp_outstanding", 1)
    await bench.drive("cfg_rstprep", 1)
    await bench.drive("cfg_rstprep", 0)
    await bench.until(lambda: bench.sent(RSTPREP_REQ), 64, "RSTPREP_REQ")
    await bench.receive(mgt(RSTPREP_REQ))
    await bench.receive(mgt(RSTPREP_RSP))
    await bench.cycles(32)
    assert not bench.sent(RSTPREP_RSP) and not bench.link_resets
    await bench.drive("cp_outstanding", 0)
    await bench.until(lambda: bench.link_resets, 64, "the link reset")
    answers = bench.sent(RSTPREP_RSP)
    assert len(answers) == 1, f"RSTPREP_RSP granted at {answers}, link reset at {bench.link_resets}"
    assert bench.link_resets[0] == answers[0] + 17, \
        f"link reset at {bench.link_resets[0]}, RSTPREP_RSP granted at {answers[0]}"


@cocotb.test()
async def rstprep_request_in_cap(dut):
    """An RSTPREP_REQ taken in CAP sets RSTPREP_RX, moves CAP to RSTPREP and is answered, and a
    repeat of it is answered again. The capability wait ends without a repeat."""
    bench = Bench(dut)
    await bench.start()
    await bench.bring_up_to_cap()
    await bench.until(lambda: bench.sent(CAP_REQ, index=0), 64, "CAP_REQ 0")
    await bench.answer_cap(0)
    await bench.until(lambda: bench.sent(CAP_REQ, index=1), 64, "CAP_REQ 1")
    await bench.drive("cp_outstanding", 1)
    await bench.receive(mgt(RSTPREP_REQ))
    await bench.cycles(1)
    assert bench.state() == LS_RSTPREP, f"link state {bench.state()} after RSTPREP_REQ in CAP"
    assert int(dut.mg_rstprep_rx.value), "RSTPREP_RX not set"
    await bench.cycles(32)
    assert not bench.sent(RSTPREP_RSP), "RSTPREP_RSP sent with a tag outstanding"
    await bench.drive("cp_outstanding", 0)
    await bench.until(lambda: bench.sent(RSTPREP_RSP), 64, "RSTPREP_RSP")
    await bench.receive(mgt(RSTPREP_REQ))
    await bench.until(lambda: len(bench.sent(RSTPREP_RSP)) == 2, 64, "the answer to a repeated RSTPREP_REQ")
    await bench.cycles(REPEAT_AFTER + 16)
    assert len(bench.sent(CAP_REQ)) == 2 and len(bench.sent(RSTPREP_RSP)) == 2
    assert bench.state() == LS_RSTPREP and not bench.link_resets


@cocotb.test()
async def retry_meets_link_reset(dut):
    """A link reset while CAP_REQ 0 waits for its answer ends the wait. The next bring-up sends
    CAP_REQ 0 once and repeats it T_MGT_RETRY cycles after that grant, not after the first one."""
    bench = Bench(dut)
    await bench.start()
    await bench.bring_up_to_cap()
    await bench.until(lambda: bench.sent(CAP_REQ, index=0), 64, "CAP_REQ 0")
    await bench.cycles(T_MGT_RETRY - 200)
    await bench.drive("cfg_link_reset", 1)
    await bench.drive("cfg_link_reset", 0)
    await bench.until(lambda: bench.state() == LS_DOWN, 8, "DOWN")
    await bench.drive("lr_peer_ack_valid", 0)
    await bench.bring_up_to_cap()
    await bench.until(lambda: len(bench.sent(CAP_REQ)) == 2, 64, "CAP_REQ 0 after the link reset")
    second = bench.sent(CAP_REQ)[1]
    await bench.expect_repeat(CAP_REQ, second, "CAP_REQ 0 after the link reset")
