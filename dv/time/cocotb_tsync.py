import os
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

import gsl_codec as codec  # noqa: E402
from cocotb_errors import MgtInjector, chain, keep_sending  # noqa: E402
from gsl_env import Env  # noqa: E402

R_TSYNC_CFG = 0x068
R_REPLAY_TIMER = 0x048
R_NAK_TIMER = 0x050
R_TSYNC_STATUS = 0x0C8
INCR = (2 << 32) | 0x8000_0000
TSYNC_EN = 1 << 10

DELAY = int(os.environ.get("TSYNC_DELAY", "100"))
PPM = int(os.environ.get("TSYNC_PPM", "100"))
K = int(os.environ.get("TSYNC_K", "11"))
J = int(os.environ.get("TSYNC_J", "3"))
EXCHANGES = int(os.environ.get("TSYNC_EXCHANGES", "12"))
ROOT_PERIOD = 20000


def timebase(dut, side):
    return int(getattr(dut, f"{side}_tb_ns").value) << 32 | int(getattr(dut, f"{side}_tb_frac").value)


class Watch:
    def __init__(self, dut, env):
        self.dut = dut
        self.env = env
        self.history = {"a": {}, "b": {}}
        self.tx_sof = {"a": set(), "b": set()}
        self.rx_last = {"a": set(), "b": set()}
        self.rx_open = {"a": False, "b": False}
        self.root_sample = None
        self.done = 0
        self.done_cycle = None
        self.worst = 0.0
        self.checked = 0
        self.stamp_errors = []

    async def side_loop(self, side, period):
        dut = self.dut
        clk = getattr(dut, f"{side}_clk")
        top = getattr(dut, f"u_{side}")
        cycle = 0
        while True:
            await RisingEdge(clk)
            await ReadOnly()
            cycle += 1
            now = get_sim_time("ps")
            value = timebase(dut, side)
            self.history[side][cycle] = value
            self.history[side].pop(cycle - 40000, None)
            if int(getattr(dut, f"{side}_pcs_tx_valid").value) and \
                    int(getattr(dut, f"{side}_pcs_tx_sof").value):
                self.tx_sof[side].add(cycle)
            if int(getattr(dut, f"{side}_pcs_rx_valid").value):
                if int(getattr(dut, f"{side}_pcs_rx_sof").value):
                    self.rx_open[side] = True
                elif self.rx_open[side]:
                    self.rx_last[side].add(cycle)
                    self.rx_open[side] = False
            if side == "a":
                self.root_sample = (now, value)
                continue
            previous = self.history[side].get(cycle - 1)
            if previous is not None and abs(value - previous - INCR) > INCR >> 12 and self.rx_last["b"]:
                last = max(self.rx_last["b"])
                self.dut._log.info(f"step {cycle - last} cycles after the last beat of cycle {last}")
            if int(top.u_time.ev_done_reg.value):
                self.done += 1
                self.done_cycle = cycle
                self.check_stamps(top, cycle)
                root_time, root_value = self.root_sample
                root_now = root_value + INCR * (now - root_time) / ROOT_PERIOD
                offset = int(top.u_time.offset_view_reg.value)
                offset -= (1 << 32) if offset >> 31 else 0
                self.dut._log.info(f"exchange {self.done}: offset {offset / 65536 / 2.5:.3f} cycles, "
                                   f"error before the step {(value - root_now) / INCR:.3f} cycles, "
                                   f"increment {int(top.u_time.incr_reg.value):#x}")
            if self.done >= 3 and cycle > self.done_cycle + 8 or self.done > 3:
                root_time, root_value = self.root_sample
                root_now = root_value + INCR * (now - root_time) / ROOT_PERIOD
                error = (value - root_now) / INCR
                self.worst = max(self.worst, abs(error))
                self.checked += 1

    def check_stamps(self, top, cycle):
        time = top.u_time
        t1 = int(time.t1_reg.value)
        t2 = int(time.t2_reg.value)
        t3 = int(time.t3_reg.value)
        # the ALU keeps t2 + t3 - t1 - t4 after the step
        t4 = (t2 + t3 - t1 - int(time.acc_reg.value)) % (1 << 96)
        for name, stamp, side, cycles in (("t1", t1, "b", self.tx_sof["b"]),
                                          ("t2", t2, "a", self.rx_last["a"]),
                                          ("t3", t3, "a", self.tx_sof["a"]),
                                          ("t4", t4, "b", self.rx_last["b"])):
            where = [c for c, v in self.history[side].items() if v == stamp]
            if not where or where[0] not in cycles:
                self.stamp_errors.append(f"exchange {self.done}: {name} {stamp:#x} at cycles {where}")


@cocotb.test()
async def agreement(dut):
    env = Env(dut, seed=1, layout=1, delay=DELAY, periods=(ROOT_PERIOD, ROOT_PERIOD + ROOT_PERIOD * PPM // 1_000_000),
              watchdog=2_000_000)
    env.credit_check = False
    await env.start()
    if DELAY > 500:
        # timers must outlast the round trip, and the handshakes take several of them
        for side in ("a", "b"):
            await env.csr_write(side, R_REPLAY_TIMER, 4 * DELAY + 2048)
            await env.csr_write(side, R_NAK_TIMER, 3 * DELAY + 1024)
        await env.enable_link(root="a")
        for side in ("a", "b"):
            await env.wait_active(side, limit=40 * DELAY)
    else:
        await env.bring_up(root="a")
    watch = Watch(dut, env)
    cocotb.start_soon(watch.side_loop("a", ROOT_PERIOD))
    cocotb.start_soon(watch.side_loop("b", None))
    await env.csr_write("b", R_TSYNC_CFG, TSYNC_EN | J << 5 | K)
    clk = dut.b_clk
    while watch.done < EXCHANGES:
        await RisingEdge(clk)
    status = await env.csr_read("b", R_TSYNC_STATUS)
    dut._log.info(f"delay {DELAY} ppm {PPM} K {K} J {J}: worst {watch.worst:.3f} cycles over "
                  f"{watch.checked} cycles after exchange 3, status {status:#x}")
    for line in watch.stamp_errors[:10]:
        dut._log.error(line)
    assert not watch.stamp_errors
    assert watch.checked > 0
    assert watch.worst < 1.0
    assert status >> 9 & 1, "tb_locked is low"


# TWO TIME-SYNC MESSAGES CLOSE TOGETHER

R_TSYNC_OFFSET = 0x0C4
R_CNT_TSYNC_DONE = 0x150
TB_MOD = 1 << 96


def signed96(value):
    value %= TB_MOD
    return value - TB_MOD if value >> 95 else value


def response_times(message):
    payload = message["payload"]
    t2 = payload[0] << 32 | payload[2] & 0xFFFFFFFF
    t3 = payload[1] << 32 | payload[2] >> 32
    return t2, t3


def offset_register(t1, t2, t3, t4):
    offset = signed96(t2 + t3 - t1 - t4) >> 1
    value = max(-(1 << 31), min((1 << 31) - 1, offset >> 16))
    return value & 0xFFFFFFFF


def tsync_messages(records, mtype):
    return [(record, message) for record in records for message in record.messages
            if message.op == codec.OP_MGT and message["mtype"] == mtype]


async def sample_timebases(env, history):
    """The timebase of each side in each of its cycles, by the cycle numbers of the link records."""
    async def side_loop(side):
        clk = getattr(env.dut, f"{side}_clk")
        while True:
            await RisingEdge(clk)
            await ReadOnly()
            history[side][env.now(side)] = timebase(env.dut, side)
    for side in ("a", "b"):
        cocotb.start_soon(side_loop(side))


@cocotb.test()
async def second_message(dut):
    """Each time-sync message keeps the stamp of its own flit when another one follows it on the
    receive path: two requests at the root in consecutive flits, and a response at the endpoint
    followed by a request in the next flit."""
    env = Env(dut, seed=1, layout=1, delay=8)
    await env.start()
    await env.bring_up(root="a")
    history = {"a": {}, "b": {}}
    await sample_timebases(env, history)
    to_a = MgtInjector(env, "b")
    stop = {"done": False}
    senders = [cocotb.start_soon(keep_sending(env, side, stop)) for side in ("a", "b")]
    await env.cycles(200)

    # root: two requests in consecutive flits, the second written only into the flit two cycles
    # after the first; a pair whose second flit does not take it is dropped and tried again
    pairs = 0
    for attempt in range(16):
        if pairs >= 2:
            break
        first, second = 0x30 + 2 * attempt, 0x31 + 2 * attempt
        mark = env.now("a")
        to_a.send(codec.encode_mgt(codec.MT_TSYNC_REQ, index=first))
        to_a.send(codec.encode_mgt(codec.MT_TSYNC_REQ, index=second), close=True,
                  select=lambda record: bool(to_a.done) and record.cycle - to_a.done[-1][0] == 2)
        start = env.now("b")
        while to_a.queue and env.now("b") - start < 2000:
            await env.cycles(4, "b")
        to_a.queue.clear()
        await env.cycles(300)
        arrived = {message["index"]: record.cycle for record, message in
                   tsync_messages(env.link.rx_log["a"], codec.MT_TSYNC_REQ) if record.cycle > mark}
        answers = {message["index"]: message for _, message in
                   tsync_messages(env.link.tx_log["a"], codec.MT_TSYNC_RSP)}
        if first not in arrived:
            env.error(f"a: request {first:#x} not received")
            continue
        gap = arrived[second] - arrived[first] if second in arrived else None
        env.log.info(f"a: requests {first:#x} and {second:#x}, last beats {gap} cycles apart")
        pairs += gap == 2
        if gap == 2 and second in answers:
            env.error(f"a: request {second:#x} answered while {first:#x} was in progress")
        for number in (first, second):
            if number not in arrived:
                continue
            if number not in answers:
                if number == first:
                    env.error(f"a: request {number:#x} not answered")
                continue
            t2, _ = response_times(answers[number])
            want = history["a"][arrived[number]]
            if t2 != want:
                env.error(f"a: TSYNC_RSP {number:#x} carries t2 {t2:#x}, {(t2 - want) / INCR:+.2f} cycles "
                          f"from its timebase at the request's last beat")
    if pairs < 2:
        env.error(f"a: only {pairs} request pairs ended on pcs_rx two cycles apart")

    # endpoint: a request written into the root's flit two cycles after a response
    rsp_cycle = {"value": None}

    def track(record):
        if tsync_messages([record], codec.MT_TSYNC_RSP):
            rsp_cycle["value"] = record.cycle
        return None

    chain(env, "a", track)
    to_b = MgtInjector(env, "a")
    done = await env.csr_read("b", R_CNT_TSYNC_DONE)
    await env.csr_write("b", R_TSYNC_CFG, TSYNC_EN | 0 << 5 | 10)
    checked = 0
    followed = 0
    sent = 0
    while followed < 3 and checked < 30:
        if not to_b.queue:
            to_b.send(codec.encode_mgt(codec.MT_TSYNC_REQ, index=0x50 + sent), close=True,
                      select=lambda record: rsp_cycle["value"] is not None and
                      record.cycle - rsp_cycle["value"] == 2)
            sent += 1
        start = env.now("b")
        while await env.csr_read("b", R_CNT_TSYNC_DONE) == done:
            if env.now("b") - start > 8000:
                break
            await env.cycles(16, "b")
        count = await env.csr_read("b", R_CNT_TSYNC_DONE)
        if count == done:
            env.error("b: no exchange completed in 8000 cycles")
            break
        done = count
        offset = await env.csr_read("b", R_TSYNC_OFFSET)
        record, response = tsync_messages(env.link.rx_log["b"], codec.MT_TSYNC_RSP)[-1]
        number = response["index"]
        requests = [r for r, m in tsync_messages(env.link.tx_log["b"], codec.MT_TSYNC_REQ) if m["index"] == number]
        t2, t3 = response_times(response)
        want = offset_register(history["b"][requests[-1].cycle], t2, t3, history["b"][record.cycle])
        after = [m for r, m in tsync_messages(env.link.rx_log["b"], codec.MT_TSYNC_REQ)
                 if r.cycle == record.cycle + 2]
        followed += bool(after)
        env.log.info(f"b: exchange {number}, TSYNC_OFFSET {offset:#x}, request in the next flit: {bool(after)}")
        if offset != want:
            env.error(f"b: TSYNC_OFFSET {offset:#x} after exchange {number}, expected {want:#x} from the "
                      f"times at its flits")
        checked += 1
    if followed < 3:
        env.error(f"b: only {followed} of {checked} responses were followed by a request in the next flit")
    to_b.queue.clear()
    await env.csr_write("b", R_TSYNC_CFG, 10)
    stop["done"] = True
    for task in senders:
        await task
    await env.cycles(2000)
    await env.finish()
