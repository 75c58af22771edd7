"""Clock, reset and cycle watchdog shared by the Gongola-SUL testbenches."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotb.utils import get_sim_time

CLOCK_NS = 2.5


class CycleWatchdog:
    """Fails the running test when it has not finished within a cycle budget."""

    def __init__(self, clk, cycles, name="watchdog"):
        self.clk = clk
        self.cycles = cycles
        self.name = name
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        # One timer over the budget, at the period of the first two edges, costs no
        # wake-up per cycle as a ClockCycles count would.
        if self.cycles > 2:
            edge = RisingEdge(self.clk)
            await edge
            first = get_sim_time("step")
            await edge
            await Timer((get_sim_time("step") - first) * (self.cycles - 2), "step")
        else:
            await ClockCycles(self.clk, self.cycles)
        raise AssertionError(f"{self.name}: no progress within {self.cycles} cycles")

    def stop(self):
        self.task.cancel()


def start_clock(clk, period_ns=CLOCK_NS):
    # The first rising edge comes half a period in, after the test has driven
    # reset, so checkers never sample the random initial state.
    clk.value = 0
    return cocotb.start_soon(Clock(clk, period_ns, unit="ns").start(start_high=False))


async def reset(clk, rst, cycles=5):
    rst.value = 1
    await ClockCycles(clk, cycles)
    rst.value = 0
    await RisingEdge(clk)
