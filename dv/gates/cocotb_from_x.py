import random

import cocotb

from cocotb_pair import drain, reset_from_x, watch_unknowns
from cocotb_top import LAYOUT, SEED, full_row
from gsl_env import Env

WATCHDOG_CYCLES = 12000


# Both instances are RTL and keep the X start of Icarus, so any state that a
# write relies on without a reset shows up as an unknown output or a lost B.
@cocotb.test()
async def write_from_x(dut):
    await reset_from_x(dut)
    for side in ("a", "b"):
        cocotb.start_soon(watch_unknowns(dut, side))
    env = Env(dut, seed=SEED, layout=LAYOUT, watchdog=WATCHDOG_CYCLES)
    await env.start()
    await env.bring_up()
    env.log.info(f"link up in both directions at cycle {env.now()}")
    rng = random.Random(7)
    for side in ("a", "b"):
        env.req[side].write(env.remote(side, 0x3000), full_row(rng), awid=1)
        await drain(env)
        env.log.info(f"{side}: remote write completed at cycle {env.now()}")
    await env.finish()
