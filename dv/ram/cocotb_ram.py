"""RAM wrappers in their macro form against a dictionary model of each array."""

import random

import cocotb
from cocotb.triggers import FallingEdge

from gsl_tb import start_clock

# (width, depth, address field offset, rdata handle)
ONE_PORT = [(2016, 256, 0, "sp0_rdata"), (12, 1024, 10, "sp1_rdata"), (2304, 16, 20, "sp2_rdata"),
            (2048, 512, 30, "sp3_rdata")]
REGISTER_FILES = [(12, 1024, 0, "rf0_rdata"), (1024, 64, 10, "rf1_rdata"), (20, 256, 20, "rf2_rdata"),
                  (29, 576, 30, "rf3_rdata"), (40, 32, 40, "rf4_rdata"), (7, 128, 50, "rf5_rdata"),
                  (32, 64, 60, "rf6_rdata")]


@cocotb.test()
async def test_random_access(dut):
    """Random writes and reads on every shape; a read returns the last write, old data on a clash."""
    rng = random.Random(1)
    start_clock(dut.clk)
    sp_mem = [dict() for _ in ONE_PORT]
    rf_mem = [dict() for _ in REGISTER_FILES]
    sp_expect = [None] * len(ONE_PORT)
    rf_expect = [None] * len(REGISTER_FILES)
    checked = 0
    for cycle in range(6000):
        await FallingEdge(dut.clk)

        # results of last cycle's reads
        for index, (_, _, _, name) in enumerate(ONE_PORT):
            if sp_expect[index] is not None:
                seen = getattr(dut, name).value.to_unsigned()
                assert seen == sp_expect[index], f"{name} cycle {cycle}: {seen:#x} != {sp_expect[index]:#x}"
                checked += 1
        for index, (_, _, _, name) in enumerate(REGISTER_FILES):
            if rf_expect[index] is not None:
                seen = getattr(dut, name).value.to_unsigned()
                assert seen == rf_expect[index], f"{name} cycle {cycle}: {seen:#x} != {rf_expect[index]:#x}"
                checked += 1

        # one-port arrays share the write data
        wdata = rng.getrandbits(2304)
        en = we = addr = 0
        for index, (width, depth, offset, _) in enumerate(ONE_PORT):
            sp_expect[index] = None
            if rng.random() < 0.7:
                row = rng.randrange(depth)
                en |= 1 << index
                addr |= row << offset
                if rng.random() < 0.5:
                    we |= 1 << index
                    sp_mem[index][row] = wdata & ((1 << width) - 1)
                elif row in sp_mem[index]:
                    sp_expect[index] = sp_mem[index][row]
        dut.sp_en.value = en
        dut.sp_we.value = we
        dut.sp_addr.value = addr
        dut.sp_wdata.value = wdata

        rdata = rng.getrandbits(1024)
        we = re = waddr = raddr = 0
        for index, (width, depth, offset, _) in enumerate(REGISTER_FILES):
            rf_expect[index] = None
            write_row = rng.randrange(depth)
            read_row = write_row if rng.random() < 0.1 else rng.randrange(depth)
            if rng.random() < 0.6:
                re |= 1 << index
                raddr |= read_row << offset
                rf_expect[index] = rf_mem[index].get(read_row)
            if rng.random() < 0.6:
                we |= 1 << index
                waddr |= write_row << offset
                rf_mem[index][write_row] = rdata & ((1 << width) - 1)
        dut.rf_we.value = we
        dut.rf_waddr.value = waddr
        dut.rf_wdata.value = rdata
        dut.rf_re.value = re
        dut.rf_raddr.value = raddr
    assert checked > 10000, f"only {checked} reads checked"
