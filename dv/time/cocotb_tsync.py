import os
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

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
