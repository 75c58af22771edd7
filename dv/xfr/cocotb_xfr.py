import os
import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import gsl_codec as codec
from gsl_tb import CycleWatchdog, start_clock

REPLAY_DEPTH = int(os.environ.get("GSL_REPLAY_DEPTH", "32"))
ING_DEPTH = int(os.environ.get("GSL_ING_DEPTH", "32"))
SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

PORTS = ("wr", "rd", "rsp0", "rsp1", "mgt", "cm")
CH_REQ, CH_RSP, CH_DAT, CH_MGT = 1, 2, 4, 8
MC_READ, MC_WRITE, MC_DCPL, MC_RSP, MC_MGT = 0, 1, 2, 3, 4
LAT_GRANT_TO_FLIT = 10           # xt_flit_valid after the grant; beat 0 four cycles later
LAT_LOOPBACK = 8                 # lr_flit_valid after xt_flit_valid
LAT_REQ = 5                      # xr_req0 after lr_flit_valid (r + 8)
LS_ACTIVE = 4
CALENDAR = 14
AGENT_SRC = 0x12
AGENT_DST = 0x34


@dataclass
class Message:
    port: str
    units: list
    hdr: list
    inl: list = field(default_factory=list)
    row_en: int = 0
    row_be: int = 0
    row: int = 0
    row_data: bytes = None
    row_strb: int = codec.ALL_STROBES
    chan: int = 0
    cls: int = 0
    grant: int = None
    flit_cycle: int = None
    decoded: object = None
    seq: int = None
    arrived: int = None


def pack(units):
    return codec.units_to_int(units)


class XfrBench:
    def __init__(self, dut, seed, packed=True, stop=False, hold_acks=False, credits=None):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.packed = packed
        self.stop = stop
        self.hold_acks = hold_acks
        self.cycle = 0
        self.errors = []
        self.tag = 0
        self.queues = {p: deque() for p in PORTS}
        self.offer = {p: None for p in PORTS}
        self.granted = []
        self.by_seq = {}
        self.parser = codec.StreamParser()
        self.flits = {}
        self.pcs_busy = set()
        self.flit_starts = set()
        self.busy_samples = deque()
        self.wrow = {}
        self.rrow = {}
        self.wrow_free = deque(range(32))
        self.rrow_free = deque(range(64))
        self.fetch_pending = {"w": deque(), "r": deque()}
        self.fetch_last_due = {"w": 0, "r": 0}
        init = credits or {"req": ING_DEPTH, "rsp": ING_DEPTH, "dat": ING_DEPTH, "mgt": 4, "snp": 0}
        self.initial = dict(init)
        self.credits = dict(init)
        self.returns = deque()
        self.acked = codec.SEQ_MOD - 1
        self.ack_queue = deque()
        self.loopback = deque()
        self.arrivals = deque()              # request messages in REQ ingress order
        self.req_seen = deque()
        self.dat_reads = deque()
        self.dat_rows_to_free = 0
        self.rsp_expect = deque()
        self.rbuf_expect = deque()
        self.mgt_expect = deque()
        self.grant_expect = deque()
        self.pops = {"req": 0, "rsp": 0, "dat": 0, "mgt": 0}
        self.frees = {"req": 0, "rsp": 0, "dat": 0, "mgt": 0}
        self.stop_until = -1
        self.gap_rises = []
        self.figures = {"wr_rd_latency": [], "other_latency": [], "req_latency": [], "gap_hole": [], "flits": 0,
                        "cu_flits": 0, "messages": 0, "continued": 0}
        self.done_messages = []

    def error(self, text):
        if len(self.errors) < 20:
            self.log.error(f"cycle {self.cycle}: {text}")
        self.errors.append(text)

    # STIMULUS

    def next_tag(self):
        self.tag = (self.tag + 1) % 512
        return self.tag

    def make(self, port):
        rng = self.rng
        tag = self.next_tag()
        if port == "rd":
            addr = (rng.getrandbits(46) if rng.random() < 0.3 else rng.getrandbits(31)) << 8
            units = codec.encode_read(tag, AGENT_SRC, AGENT_DST, addr, coherent=rng.random() < 0.1)
            return Message(port, units, hdr=units, chan=CH_REQ, cls=MC_READ)
        if port == "wr":
            if rng.random() < 0.2:
                kind = rng.randrange(4)
                size64 = rng.randrange(2)
                count = 2 if kind == codec.AK_COMPARE and size64 else 1
                operands = [rng.getrandbits(64) for _ in range(count)]
                units = codec.encode_atomic(tag, AGENT_SRC, AGENT_DST, rng.getrandbits(51) << 3, kind,
                                            rng.randrange(8), size64, rng.randrange(2), operands)
                return Message(port, units, hdr=units[:2], inl=units[2:], chan=CH_REQ | CH_DAT, cls=MC_WRITE)
            if not self.wrow_free:
                return None
            row = self.wrow_free.popleft()
            data = rng.randbytes(256)
            sparse = rng.random() < 0.3
            strobe = rng.getrandbits(256) if sparse else codec.ALL_STROBES
            high = rng.random() < 0.2
            addr = (rng.getrandbits(46) if high else rng.getrandbits(31)) << 8
            units = codec.encode_write(tag, AGENT_SRC, AGENT_DST, addr, data, strobe)
            nhdr = 1 if units[0] & 0xF == codec.OP_WR_S else 2
            self.wrow[row] = (data, strobe)
            return Message(port, units, hdr=units[:nhdr], row_en=1, row_be=int(sparse), row=row,
                           row_data=data, row_strb=strobe, chan=CH_REQ | CH_DAT, cls=MC_WRITE)
        if port in ("rsp0", "rsp1"):
            roll = rng.random()
            if roll < 0.4:
                units = codec.encode_cpl(tag, AGENT_DST, AGENT_SRC, rng.choice([0, 0, 2, 3]))
                return Message(port, units, hdr=units, chan=CH_RSP, cls=MC_RSP)
            if roll < 0.85:
                if not self.rrow_free:
                    return None
                row = self.rrow_free.popleft()
                data = rng.randbytes(256)
                self.rrow[row] = data
                units = codec.encode_cpl_d(tag, AGENT_DST, AGENT_SRC, data)
                return Message(port, units, hdr=units[:1], row_en=1, row=row, row_data=data,
                               chan=CH_RSP, cls=MC_DCPL)
            units = codec.encode_cpl_a(tag, AGENT_DST, AGENT_SRC, rng.getrandbits(64), rng.randrange(2))
            return Message(port, units, hdr=units[:1], inl=units[1:], chan=CH_RSP, cls=MC_DCPL)
        if port == "mgt":
            if rng.random() < 0.1:
                units = codec.encode_grant(rng.randrange(1024), rng.randrange(2),
                                           {"req": 256, "rsp": 256, "dat": 256, "mgt": 4})
                return Message(port, units, hdr=units, chan=0, cls=MC_MGT)
            count = rng.randrange(4)
            units = codec.encode_mgt(rng.choice([1, 2, 3, 4, 0x10, 0x11]), rng.randrange(256),
                                     [rng.getrandbits(64) for _ in range(count)],
                                     last=rng.random() < 0.5)
            return Message(port, units, hdr=units[:1], inl=units[1:], chan=CH_MGT, cls=MC_MGT)
        return None

    def covers(self, message):
        need = {"req": message.chan & CH_REQ and 1, "rsp": message.chan & CH_RSP and 1,
                "dat": message.chan & CH_DAT and 1, "mgt": message.chan & CH_MGT and 1}
        return all(self.credits[c] >= n for c, n in need.items())

    def refill(self):
        fresh = False
        if self.offer["rsp0"] is None and self.offer["rsp1"] is not None:
            self.offer["rsp0"], self.offer["rsp1"] = self.offer["rsp1"], None
            self.offer["rsp0"].port = "rsp0"
        for port in ("wr", "rd", "rsp0", "mgt"):
            if self.offer[port] is None and (self.packed or self.rng.random() < 0.15):
                if port == "mgt" and self.rng.random() < 0.7:
                    continue
                self.offer[port] = self.make(port)
                fresh |= port == "rsp0"
        # rsp1 joins only a new rsp0 offer, never one held or moved up
        if fresh and self.offer["rsp1"] is None and self.offer["rsp0"] is not None and self.rng.random() < 0.5:
            self.offer["rsp1"] = self.make("rsp1")

    def drive_offers(self):
        dut = self.dut
        for port in PORTS:
            message = self.offer[port]
            valid = message is not None
            getattr(dut, f"{port}_res_valid").value = int(valid)
            if not valid:
                continue
            getattr(dut, f"{port}_res_hdr").value = pack(message.hdr)
            getattr(dut, f"{port}_res_hdr_units").value = len(message.hdr)
            getattr(dut, f"{port}_res_inl").value = pack(message.inl)
            getattr(dut, f"{port}_res_inl_units").value = len(message.inl)
            getattr(dut, f"{port}_res_row_en").value = message.row_en
            getattr(dut, f"{port}_res_row_be").value = message.row_be
            getattr(dut, f"{port}_res_row").value = message.row
            getattr(dut, f"{port}_res_chan").value = message.chan
            getattr(dut, f"{port}_res_class").value = message.cls

    # CYCLE LOOP

    async def run(self, cycles, drain=2000):
        dut = self.dut
        self.end_offers = cycles
        total = cycles + drain
        while self.cycle < total:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.cycle < self.end_offers:
                self.refill()
            self.drive_cycle()
            await FallingEdge(dut.clk)
            self.drive_pops()
            await ReadOnly()
            self.sample()
        self.finish()

    def drive_cycle(self):
        dut = self.dut
        cycle = self.cycle
        self.drive_offers()
        # credits are registered: takes of the last cycle and returns due now
        while self.returns and self.returns[0][0] <= cycle:
            _, channel, count = self.returns.popleft()
            self.credits[channel] += count
        dut.cr_req.value = self.credits["req"]
        dut.cr_rsp.value = self.credits["rsp"]
        dut.cr_dat.value = self.credits["dat"]
        dut.cr_mgt.value = self.credits["mgt"]
        dut.cr_snp.value = 0
        # row fetch returns
        for kind, valid, data, strb in (("w", dut.at_wrow_valid, dut.at_wrow_data, dut.at_wrow_strb),
                                        ("r", dut.ex_rrow_valid, dut.ex_rrow_data, None)):
            pending = self.fetch_pending[kind]
            if pending and pending[0][0] == cycle:
                _, index = pending.popleft()
                if kind == "w":
                    row_data, row_strb = self.wrow.get(index, (bytes(256), 0))
                    data.value = int.from_bytes(row_data, "little")
                    strb.value = row_strb
                    self.wrow_free.append(index)
                else:
                    data.value = int.from_bytes(self.rrow.get(index, bytes(256)), "little")
                    self.rrow_free.append(index)
                valid.value = 1
            else:
                valid.value = 0
        # acks
        while self.ack_queue and self.ack_queue[0][0] <= cycle and not self.holding():
            _, seq = self.ack_queue.popleft()
            self.acked = seq
        dut.lt_acked_seq.value = self.acked
        stop = int(cycle <= self.stop_until)
        if self.stop and not stop and cycle % 997 == 500:
            self.stop_until = cycle + self.rng.randrange(4, 30)
            stop = 1
        dut.lt_stop.value = stop
        if self.stop and cycle % 331 == 100 and not getattr(self, "gap_held", False):
            self.gap_held = True
            self.gap_rises.append(cycle)
        dut.lt_gap_req.value = int(getattr(self, "gap_held", False))
        # accepted flits come back three cycles after their last beat
        if self.loopback and self.loopback[0][0] == cycle:
            _, units, cu = self.loopback.popleft()
            dut.lr_flit_valid.value = 1
            dut.lr_flit_units.value = codec.units_to_int(units)
            dut.lr_flit_cu.value = cu
            dut.lr_flit_replayed.value = 0
        else:
            dut.lr_flit_valid.value = 0

    def holding(self):
        return self.hold_acks and (self.cycle // 700) % 2 == 1

    def drive_pops(self):
        dut = self.dut
        rng = self.rng
        pop = 0
        if int(dut.xr_req0_valid.value) and rng.random() < 0.8:
            pop = 1
            if int(dut.xr_req1_valid.value) and rng.random() < 0.6:
                pop = 2
        dut.ex_req_pop.value = pop
        self.req_pop = pop
        self.rsp_pop = int(int(dut.xr_rsp_valid.value) and rng.random() < 0.8)
        dut.cp_rsp_pop.value = self.rsp_pop
        self.mgt_pop = int(int(dut.xr_mgt_valid.value) and rng.random() < 0.8)
        dut.mg_mgt_pop.value = self.mgt_pop
        # DAT rows are read in REQ order, then freed oldest first
        # DAT ingress is one row read per flit time
        self.dat_req = 0
        if self.dat_reads and rng.random() < 0.7 and self.cycle - getattr(self, "last_dat_req", -9) >= 2:
            row, message = self.dat_reads[0]
            if not message.row_requested:
                message.row_requested = True
                self.dat_req = 1
                self.last_dat_req = self.cycle
                dut.ex_dat_row.value = row
        dut.ex_dat_req.value = self.dat_req
        self.dat_free = 0
        if self.dat_rows_to_free and rng.random() < 0.7:
            self.dat_free = 1
            self.dat_rows_to_free -= 1
        dut.ex_dat_free.value = self.dat_free

    # CHECKS

    def sample(self):
        dut = self.dut
        cycle = self.cycle
        takes = {"req": int(dut.xt_take_req.value), "rsp": int(dut.xt_take_rsp.value),
                 "dat": int(dut.xt_take_dat.value), "mgt": int(dut.xt_take_mgt.value)}
        used = {"req": 0, "rsp": 0, "dat": 0, "mgt": 0}
        stop = int(dut.lt_stop.value)
        for port in PORTS:
            message = self.offer[port]
            if message is None or not int(getattr(dut, f"{port}_res_grant").value):
                continue
            if stop:
                self.error(f"{port} granted while lt_stop is high")
            message.grant = cycle
            self.granted.append(message)
            self.offer[port] = None
            for name, bit in (("req", CH_REQ), ("rsp", CH_RSP), ("dat", CH_DAT), ("mgt", CH_MGT)):
                if message.chan & bit:
                    used[name] += 1
        for name in used:
            if takes[name] != used[name]:
                self.error(f"xt_take_{name} is {takes[name]} for {used[name]} granted messages")
            if takes[name] > self.credits[name]:
                self.error(f"{takes[name]} {name} credits taken with {self.credits[name]} held")
            self.credits[name] -= takes[name]
        # row fetch requests
        for kind, req, idx in (("w", dut.xt_wrow_req, dut.xt_wrow_idx), ("r", dut.xt_rrow_req, dut.xt_rrow_idx)):
            if int(req.value):
                due = max(self.fetch_last_due[kind] + 1, cycle + self.rng.randrange(1, 3))
                self.fetch_last_due[kind] = due
                self.fetch_pending[kind].append((due, int(idx.value)))
        # busy ahead; a gap request ends when a two-cycle hole shows
        busy = int(dut.xt_busy_ahead.value)
        self.busy_samples.append((cycle, busy))
        if getattr(self, "gap_held", False):
            free = ~busy & 0x3FFF
            if free & (free >> 1):
                self.gap_held = False
        if int(dut.xt_flit_valid.value):
            self.flit(cycle, int(dut.xt_flit_seq.value), int(dut.xt_flit_cu.value),
                      codec.int_to_units(int(dut.xt_flit_units.value)))
        self.check_busy(cycle)
        self.rx_sample(cycle)

    def check_busy(self, cycle):
        while self.busy_samples and self.busy_samples[0][0] + 13 <= cycle + 4:
            start, bits = self.busy_samples.popleft()
            for j in range(14):
                want = (start + j) in self.pcs_busy
                if (bits >> j & 1) != want:
                    self.error(f"xt_busy_ahead[{j}] at cycle {start} is {bits >> j & 1}, pcs_tx "
                               f"{'is' if want else 'is not'} taken at {start + j}")
                    break

    def flit(self, cycle, seq, cu, units):
        self.figures["flits"] += 1
        expected_seq = getattr(self, "next_seq", 0)
        if seq != expected_seq:
            self.error(f"flit sequence {seq}, expected {expected_seq}")
        self.next_seq = (seq + 1) % codec.SEQ_MOD
        if cu != int(seq % 8 == 0):
            self.error(f"flit {seq}: credit-unit flag {cu}")
        if cu:
            self.figures["cu_flits"] += 1
        outstanding = (seq - self.acked) % codec.SEQ_MOD
        if outstanding > REPLAY_DEPTH:
            self.error(f"flit {seq} with {outstanding} unacknowledged, over {REPLAY_DEPTH}")
        self.flit_starts.add(cycle + 4)
        for beat in (cycle + 4, cycle + 5):
            if beat in self.pcs_busy:
                self.error(f"flit {seq} overlaps the previous flit on pcs_tx at cycle {beat}")
            self.pcs_busy.add(beat)
        flit = codec.Flit(ftype=codec.FT_PROT, seq=seq, units=list(units))
        try:
            done, tally = self.parser.feed(flit)
        except codec.ProtocolError as exc:
            self.error(f"flit {seq}: {exc}")
            self.parser.reset()
            done, tally = [], None
        if tally is not None:
            for problem in tally.cap_violations():
                self.error(f"flit {seq} breaks a per-flit cap: {problem}")
        for problem in codec.placement_problems(self.parser.started, done):
            self.error(f"flit {seq}: {problem}")
        for decoded in done:
            self.match(decoded, cycle)
        self.ack_queue.append((cycle + self.rng.randrange(20, 60), seq))
        looped = list(units)
        if cu:
            looped[0] = codec.pack_credit_unit({"req": seq})
        self.loopback.append((cycle + LAT_LOOPBACK, looped, cu))
        self.flits[seq] = cycle
        for decoded in done:
            self.arrive(decoded, cycle + LAT_LOOPBACK)

    def match(self, decoded, cycle):
        self.figures["messages"] += 1
        if decoded.first_seq != decoded.last_seq:
            self.figures["continued"] += 1
        for index, message in enumerate(self.granted):
            if message.units == decoded.units:
                self.granted.pop(index)
                break
        else:
            self.error(f"{decoded} in a flit matches no granted message")
            return
        message.decoded = decoded
        self.done_messages.append(message)
        first_cycle = self.flits.get(decoded.first_seq, cycle) if decoded.first_seq != decoded.last_seq else cycle
        latency = first_cycle - message.grant
        if message.port in ("wr", "rd"):
            self.figures["wr_rd_latency"].append(latency)
            if latency != LAT_GRANT_TO_FLIT:
                self.error(f"{message.port} {decoded}: header in the flit valid {latency} cycles after "
                           f"its grant, expected {LAT_GRANT_TO_FLIT}")
        else:
            self.figures["other_latency"].append(latency)
            if latency != LAT_GRANT_TO_FLIT:
                self.error(f"{message.port} {decoded}: header in the flit valid {latency} cycles after "
                           f"its grant, expected {LAT_GRANT_TO_FLIT}")

    def arrive(self, decoded, lr_cycle):
        op = decoded.op
        if op in codec.REQUESTS:
            decoded.lr = lr_cycle
            older = any(other.lr < lr_cycle for _, other in self.arrivals)
            decoded.older_pop = 1 << 40 if older else -1
            self.arrivals.append((lr_cycle, decoded))
        elif op in codec.COMPLETIONS:
            if op in (codec.OP_CPL_D, codec.OP_CPL_A):
                if op == codec.OP_CPL_D:
                    row = decoded["row"]
                else:
                    row = decoded["value"].to_bytes(8, "little") * 32
                self.rbuf_expect.append((decoded["tag"], row))
            self.rsp_expect.append(decoded)
        elif op == codec.OP_MGT:
            self.mgt_expect.append(decoded)
        elif op == codec.OP_GRANT:
            self.grant_expect.append((lr_cycle, decoded))

    def rx_sample(self, cycle):
        dut = self.dut
        # REQ ingress
        for lane, (valid, entry) in enumerate(((dut.xr_req0_valid, dut.xr_req0), (dut.xr_req1_valid, dut.xr_req1))):
            if not int(valid.value):
                break
            if lane >= len(self.arrivals):
                self.error(f"xr_req{lane} valid with no request received")
                break
            lr_cycle, decoded = self.arrivals[lane]
            if getattr(decoded, "first_valid", None) is None:
                decoded.first_valid = cycle
                latency = cycle - lr_cycle
                if decoded.older_pop < lr_cycle + LAT_REQ:
                    self.figures["req_latency"].append(latency)
                    if latency != LAT_REQ:
                        self.error(f"{decoded} on xr_req{lane} {latency} cycles after lr_flit_valid, "
                                   f"expected {LAT_REQ}")
                self.check_req_entry(decoded, int(entry.value))
        for _ in range(self.req_pop):
            if not self.arrivals:
                self.error("ex_req_pop with REQ ingress empty")
                break
            _, decoded = self.arrivals.popleft()
            self.pops["req"] += 1
            for _, other in self.arrivals:
                if other.lr > decoded.lr and not any(b.lr < other.lr for _, b in self.arrivals):
                    other.older_pop = cycle
            if decoded.op in (codec.OP_WR_S, codec.OP_WR_L, codec.OP_ATOM):
                decoded.row_requested = False
                self.dat_reads.append((decoded.dat_row, decoded))
        if self.dat_req:
            self.dat_wait = getattr(self, "dat_wait", deque())
            self.dat_wait.append(self.dat_reads.popleft()[1])
        if int(dut.xr_dat_valid.value):
            waits = getattr(self, "dat_wait", deque())
            if not waits:
                self.error("xr_dat_valid without a row read")
            else:
                decoded = waits.popleft()
                self.check_dat(decoded, int(dut.xr_dat_data.value), int(dut.xr_dat_strb.value))
                self.dat_rows_to_free += 1
        if self.dat_free:
            self.pops["dat"] += 1
        # RSP ingress and the read buffer
        if int(dut.xr_rbuf_we.value):
            if not self.rbuf_expect:
                self.error("read buffer write with no data completion received")
            else:
                tag, row = self.rbuf_expect.popleft()
                got_tag = int(dut.xr_rbuf_tag.value)
                got = int(dut.xr_rbuf_data.value).to_bytes(256, "little")
                if got_tag != tag or got != row:
                    self.error(f"read buffer write tag {got_tag:#x}, expected {tag:#x}, "
                               f"data {'matches' if got == row else 'differs'}")
                self.rbuf_done = getattr(self, "rbuf_done", set()) | {tag}
        if int(dut.xr_rsp_valid.value) and self.rsp_expect:
            decoded = self.rsp_expect[0]
            entry = int(dut.xr_rsp.value)
            if not getattr(decoded, "checked", False):
                decoded.checked = True
                self.check_rsp_entry(decoded, entry)
        elif int(dut.xr_rsp_valid.value):
            self.error("xr_rsp_valid with no completion received")
        if self.rsp_pop and self.rsp_expect:
            self.rsp_expect.popleft()
            self.pops["rsp"] += 1
        # MGT ingress
        if int(dut.xr_mgt_valid.value):
            if not self.mgt_expect:
                self.error("xr_mgt_valid with no management message received")
            else:
                decoded = self.mgt_expect[0]
                hdr = int(dut.xr_mgt_hdr.value)
                pay = codec.int_to_units(int(dut.xr_mgt_pay.value), 3)
                if hdr != decoded.header[0] or pay[:len(decoded.data)] != decoded.data:
                    self.error(f"MGT ingress {hdr:#x} {pay}, expected {decoded}")
                if int(dut.xr_mgt_replayed.value):
                    self.error("MGT entry marked replayed")
                if self.mgt_pop:
                    self.mgt_expect.popleft()
                    self.pops["mgt"] += 1
        if int(dut.xr_grant_valid.value):
            if not self.grant_expect:
                self.error("xr_grant_valid with no GRANT received")
            else:
                _, decoded = self.grant_expect.popleft()
                if int(dut.xr_grant.value) != pack(decoded.header):
                    self.error(f"xr_grant {int(dut.xr_grant.value):#x}, expected {decoded}")
        # frees go back as credits after a delay like the link's
        for name, handle in (("req", dut.xr_free_req), ("rsp", dut.xr_free_rsp), ("dat", dut.xr_free_dat),
                             ("mgt", dut.xr_free_mgt)):
            count = int(handle.value)
            if count:
                self.frees[name] += count
                self.returns.append((cycle + 12, name, count))
        if int(dut.xr_proto_err.value):
            self.error("xr_proto_err")

    def check_req_entry(self, decoded, entry):
        def field_of(high, low):
            return (entry >> low) & ((1 << (high - low + 1)) - 1)
        want = {
            "op": decoded.op, "tag": decoded["tag"], "src": decoded["src"], "dst": decoded["dst"],
            "coh": decoded["coherent"], "addr": decoded["addr"],
        }
        got = {
            "op": field_of(3, 0), "tag": field_of(12, 4), "src": field_of(22, 13), "dst": field_of(32, 23),
            "coh": field_of(33, 33), "addr": field_of(95, 42),
        }
        if decoded.op == codec.OP_WR_L:
            want["be"] = decoded["be"]
            got["be"] = field_of(34, 34)
        if decoded.op == codec.OP_ATOM:
            for name, (high, low) in (("kind", (36, 35)), ("operation", (39, 37)), ("size64", (40, 40)),
                                      ("big_endian", (41, 41))):
                want[name] = decoded[name]
                got[name] = field_of(high, low)
        if want != got:
            self.error(f"REQ entry {got} for {want}")
        decoded.dat_row = field_of(103, 96)

    def check_dat(self, decoded, data, strobe):
        if decoded.op == codec.OP_ATOM:
            return
        row = int.from_bytes(decoded["row"], "little")
        if strobe != decoded["strobe"]:
            self.error(f"DAT row strobes differ for {decoded}")
        elif self.masked(data, strobe) != self.masked(row, strobe):
            self.error(f"DAT row data differs for {decoded}")

    @staticmethod
    def masked(value, strobe):
        mask = 0
        for byte in range(256):
            if strobe >> byte & 1:
                mask |= 0xFF << (8 * byte)
        return value & mask

    def check_rsp_entry(self, decoded, entry):
        def field_of(high, low):
            return (entry >> low) & ((1 << (high - low + 1)) - 1)
        got = (field_of(3, 0), field_of(12, 4), field_of(22, 13), field_of(24, 23))
        want = (decoded.op, decoded["tag"], decoded["src"], decoded["status"])
        if got != want:
            self.error(f"RSP entry (op, tag, src, status) {got}, expected {want}")
        if decoded.op == codec.OP_CPL_A and field_of(88, 25) != decoded["value"]:
            self.error(f"RSP entry data {field_of(88, 25):#x} for {decoded}")
        if decoded.op in (codec.OP_CPL_D, codec.OP_CPL_A) and decoded["tag"] not in getattr(self, "rbuf_done", set()):
            self.error(f"RSP entry for {decoded} before its read buffer write")

    def check_gaps(self):
        """Each rise of lt_gap_req leaves a two-cycle hole on pcs_tx by the end of the calendar
        or of the continuation flits already owed, whichever is later."""
        last = max(self.pcs_busy, default=0)
        for rise in self.gap_rises:
            # a grant in the cycle of the rise is let pass, as if lt_gap_req were registered
            owed = rise + 1 + CALENDAR
            for message in self.done_messages:
                if message.grant <= rise:
                    owed = max(owed, self.flits[message.decoded.last_seq] + 4 + 2)
            hole = rise
            while hole <= last and (hole in self.pcs_busy or hole + 1 in self.pcs_busy):
                hole += 1
            self.figures["gap_hole"].append(hole - rise)
            if hole > owed:
                late = sorted({m.grant for m in self.done_messages
                               if owed - 2 <= self.flits[m.decoded.first_seq] + 4 < hole})
                self.error(f"lt_gap_req rose at cycle {rise}: first empty flit slot on pcs_tx at {hole}, "
                           f"expected by {owed}; flits in between hold messages granted at {late}")

    def finish(self):
        if self.granted:
            self.error(f"{len(self.granted)} granted messages never appeared, first {self.granted[0].units[0]:#x}")
        for name in self.pops:
            if self.pops[name] != self.frees[name]:
                self.error(f"{self.frees[name]} {name} frees for {self.pops[name]} entries removed")
        if self.arrivals or self.rsp_expect or self.mgt_expect:
            self.error(f"ingress not drained: {len(self.arrivals)} REQ, {len(self.rsp_expect)} RSP, "
                       f"{len(self.mgt_expect)} MGT")
        if not int(self.dut.xr_empty.value):
            self.error("xr_empty low after the drain")
        self.check_gaps()
        for name, values in self.figures.items():
            if isinstance(values, list) and values:
                self.log.info(f"figure {name}: n={len(values)} min={min(values)} max={max(values)}")
            elif not isinstance(values, list):
                self.log.info(f"figure {name}: {values}")
        if self.errors:
            raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")


async def start(dut, **kwargs):
    start_clock(dut.clk)
    for port in PORTS:
        getattr(dut, f"{port}_res_valid").value = 0
    for name in ("link_rst", "lr_flit_valid", "ex_req_pop", "ex_dat_req", "ex_dat_free", "cp_rsp_pop",
                 "mg_mgt_pop", "at_wrow_valid", "ex_rrow_valid", "lt_stop", "lt_gap_req", "mgt_res_stamp",
                 "cm_res_rsp2", "co_rsp_pop", "co_snp_pop"):
        getattr(dut, name).value = 0
    dut.ls_state.value = LS_ACTIVE
    dut.tm_tx_time.value = 0
    dut.lt_acked_seq.value = codec.SEQ_MOD - 1
    dut.rst.value = 1
    for _ in range(5):
        await RisingEdge(dut.clk)
    dut.rst.value = 0
    bench = XfrBench(dut, SEED, **kwargs)
    return bench


@cocotb.test()
async def packed_mix(dut):
    bench = await start(dut, packed=True)
    watchdog = CycleWatchdog(dut.clk, 20000)
    await bench.run(5000)
    watchdog.stop()


@cocotb.test()
async def sparse_mix(dut):
    bench = await start(dut, packed=False)
    watchdog = CycleWatchdog(dut.clk, 20000)
    await bench.run(4000)
    watchdog.stop()


@cocotb.test()
async def stop_gap_replay_limit(dut):
    bench = await start(dut, packed=True, stop=True, hold_acks=True)
    watchdog = CycleWatchdog(dut.clk, 20000)
    await bench.run(5000)
    watchdog.stop()


@cocotb.test()
async def few_credits(dut):
    bench = await start(dut, packed=True, credits={"req": 3, "rsp": 2, "dat": 2, "mgt": 1, "snp": 0})
    watchdog = CycleWatchdog(dut.clk, 20000)
    await bench.run(3000)
    watchdog.stop()


# RECEIVER CAPS

ERROR_WINDOW = 24


def flit_units(messages):
    units = [unit for message in messages for unit in message]
    if len(units) > codec.UNITS:
        raise ValueError(f"{len(units)} units do not fit in a flit")
    return units + [0] * (codec.UNITS - len(units))


def split_row_message(units, tail):
    """Head of a row message for one flit and its last tail units for the next."""
    return units[:-tail], units[-tail:]


class CapCase:
    def __init__(self, name, flits, error):
        self.name = name
        self.flits = flits
        self.error = error


def cap_cases(rng):
    tag = iter(range(1, 512))
    row = rng.randbytes(256)

    def read(long=False):
        return codec.encode_read(next(tag), AGENT_SRC, AGENT_DST, rng.getrandbits(31) << 8, force_long=long)

    def atomic():
        return codec.encode_atomic(next(tag), AGENT_SRC, AGENT_DST, rng.getrandbits(31) << 3, codec.AK_SWAP,
                                   0, 1, 0, [rng.getrandbits(64)])

    def cpl_a():
        return codec.encode_cpl_a(next(tag), AGENT_DST, AGENT_SRC, rng.getrandbits(64), 1)

    def mgt():
        return codec.encode_mgt(codec.MT_CAP_REQ, 0, [rng.getrandbits(64)])

    grant = codec.encode_grant(AGENT_SRC, 0, {"req": 32, "rsp": 32, "dat": 32, "mgt": 4})
    cpl = codec.encode_cpl(next(tag), AGENT_DST, AGENT_SRC)
    write_head, write_tail = split_row_message(
        codec.encode_write(next(tag), AGENT_SRC, AGENT_DST, rng.getrandbits(31) << 8, row), 2)
    cpld_head, cpld_tail = split_row_message(codec.encode_cpl_d(next(tag), AGENT_DST, AGENT_SRC, row), 2)

    return [
        CapCase("legal", [[read(), atomic(), cpl_a(), cpl, mgt()]], False),
        CapCase("two reads", [[read(), read(long=True)]], True),
        CapCase("two atomics", [[atomic(), atomic()]], True),
        CapCase("write tail and atomic", [[write_head], [write_tail, atomic()]], True),
        CapCase("two CPL_A", [[cpl_a(), cpl_a()]], True),
        CapCase("CPL_D tail and CPL_A", [[cpld_head], [cpld_tail, cpl_a()]], True),
        CapCase("two MGT", [[mgt(), mgt()]], True),
        CapCase("MGT and GRANT", [[mgt(), grant]], True),
    ]


def check_case_model(case):
    """The codec must agree that the case breaks a receiver cap, or that it does not."""
    parser = codec.StreamParser()
    problems = []
    for seq, units in enumerate(case.flits):
        _, tally = parser.feed(codec.Flit(ftype=codec.FT_PROT, seq=seq + 1, units=flit_units(units)))
        problems += tally.cap_violations()
    if bool(problems) != case.error:
        raise AssertionError(f"{case.name}: codec finds {problems or 'no cap broken'}")


async def watch(dut, seen):
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in ("xr_proto_err", "xr_req0_valid", "xr_req1_valid", "xr_rsp_valid", "xr_mgt_valid",
                     "xr_rbuf_we"):
            if int(getattr(dut, name).value):
                seen[name] = seen.get(name, 0) + 1


@cocotb.test()
async def receiver_cap_errors(dut):
    await start(dut)
    watchdog = CycleWatchdog(dut.clk, 2000)
    errors = []

    for case in cap_cases(random.Random(SEED)):
        check_case_model(case)
        dut.rst.value = 1
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst.value = 0
        for _ in range(2):
            await RisingEdge(dut.clk)

        # Sequence numbers restart at 0 after reset, so the case follows one flit with only its credit unit.
        seen = {}
        monitor = cocotb.start_soon(watch(dut, seen))
        flits = [[[codec.pack_credit_unit({})]]] + case.flits
        for index, units in enumerate(flits):
            if index == len(flits) - 1 and seen.get("xr_proto_err"):
                errors.append(f"{case.name}: xr_proto_err before the flit that breaks the cap")
            await FallingEdge(dut.clk)
            dut.lr_flit_units.value = codec.units_to_int(flit_units(units))
            dut.lr_flit_cu.value = int(index == 0)
            dut.lr_flit_valid.value = 1
            await FallingEdge(dut.clk)
            dut.lr_flit_valid.value = 0
            dut.lr_flit_cu.value = 0
            for _ in range(ERROR_WINDOW):
                await RisingEdge(dut.clk)
        monitor.cancel()

        pulses = seen.get("xr_proto_err", 0)
        if case.error and not pulses:
            errors.append(f"{case.name}: no xr_proto_err")
        if not case.error and pulses:
            errors.append(f"{case.name}: xr_proto_err on a legal flit")
        if not case.error:
            for name in ("xr_req0_valid", "xr_req1_valid", "xr_rsp_valid", "xr_mgt_valid", "xr_rbuf_we"):
                if not seen.get(name):
                    errors.append(f"{case.name}: {name} never asserted")
        dut._log.info(f"{case.name}: xr_proto_err pulses {pulses}")

    watchdog.stop()
    assert not errors, "; ".join(errors)
