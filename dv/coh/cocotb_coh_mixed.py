import random

import cocotb
from cocotb.triggers import RisingEdge

from cocotb_coh import atomics, check_drops, check_registers, coherence_traffic, coherent_load, row_line, wait_for
from cocotb_coh import setup as setup_pair
from gsl_cohagent import ANY_CONTROL, R_COH_CNT, R_COH_SNP_CREDIT, R_COH_STATUS, SNP_INGRESS, SNP_POOL, TRACKER
from gsl_cohmodel import GslCohModelOwnReset
from gsl_env import AGENT, CTRL_LINK_EN, CTRL_LINK_RESET, CTRL_ROOT, CTRL_RSTPREP, R_AGENT, R_CNT, R_CTRL
from gsl_model import LINK_ACTIVE, LINK_DOWN, LINK_RSTPREP
from gsl_traffic import Traffic

# snoops that wait on the port beyond the SNP credits
SNP_STAGE = 2


async def setup(dut, **kwargs):
    env = await setup_pair(dut, **kwargs)
    env.coh = GslCohModelOwnReset(dict(AGENT), TRACKER[env.layout])
    return env


async def coh_fields(env, side):
    status = await env.csr_read(side, R_COH_STATUS)
    credit = await env.csr_read(side, R_COH_SNP_CREDIT)
    return {"tracker": status & 0x7F, "pool": status >> 8 & 0xF, "snp_ingress": status >> 16 & 0x7F,
            "snp_credit": credit & 0x1FF, "go_undelivered": credit >> 16 & 0x1FF}


def check_bounds(env, side, fields, when):
    limits = {"tracker": TRACKER[env.layout], "pool": SNP_POOL[env.layout],
              "snp_ingress": SNP_INGRESS[env.layout], "snp_credit": SNP_INGRESS[env.layout]}
    for name, limit in limits.items():
        if fields[name] > limit:
            env.error(f"{side}: {name} {fields[name]} above {limit} {when}")


async def stall_ports(env, side, rng, stop):
    """Hold one coh_*_rx channel at a time for a while, so credits run out and a GO or SRSP at the head
    of RSP ingress holds back completions."""
    agent = env.agent[side]
    while not stop["now"]:
        channel = rng.choice(("go", "srsp", "snp"))
        agent.hold[channel] = True
        await env.cycles(rng.randrange(40, 300), side)
        agent.hold[channel] = False
        await env.cycles(rng.randrange(20, 200), side)


async def sample_registers(env, stop):
    while not stop["now"]:
        for side in ("a", "b"):
            check_bounds(env, side, await coh_fields(env, side), f"at cycle {env.now(side)}")
        await env.cycles(97)


def watch_link_resets(env):
    """Every coherence ready and valid output is low in the cycle of a link reset."""
    def check(side, cycle):
        if int(env.ports[side].mon.value) >> 16 & 1:
            return
        env.checks["coh_link_reset_cycle"] += 1
        if int(env.agent[side].mon.value) & ANY_CONTROL:
            env.error(f"{side}: a coherence ready or valid output is high in the link reset cycle {cycle}")
    env.link_reset_hooks.append(check)


def check_go_stage_empty(env, side):
    if int(env.ports[side].sig("coh_go_rx_valid").value):
        env.error(f"{side}: coh_go_rx_valid high after the link reset with the GO stage dropped")


def dropped_since(env, side, cycle):
    return sum(1 for m in env.coh.accepted[side] if m.dropped and m.cycle > cycle)


def check_peer_drop(env, rst_end, count):
    """b's drops at the peer reset: its own messages never packed, and a's messages packed and still
    waiting at b. Nothing is on the wire, because a stopped sending at its rst."""
    reset = env.link_resets["b"][-1]
    own = sum(1 for m in env.coh.accepted["b"] if m.packed is None)
    waiting = [m for m in env.coh.accepted["a"] if m.packed is not None and m.delivered is None
               and m.cycle < rst_end]
    want = own + len(waiting)
    # snoops in the output stage have left SNP ingress, and the specification lists only ingress
    low = want - min(SNP_STAGE, sum(1 for m in waiting if m.channel == "snp"))
    env.log.info(f"b: CNT_COH_DROP {count} at its link reset (cycle {reset}), {own} of its own never packed, "
                 f"{len(waiting)} of a's waiting")
    if not low <= count <= want:
        env.error(f"b: CNT_COH_DROP {count} after the peer reset, expected {low} to {want}")


# MIXED TRAFFIC WITH BACKPRESSURE

@cocotb.test()
async def coh_mixed_backpressure(dut):
    env = await setup(dut, watchdog=400000)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    lines = [row_line(0xA000 + 0x40 * k) for k in range(5)]
    stop = {"now": False}
    tasks = []
    helpers = [cocotb.start_soon(sample_registers(env, stop))]
    for side in ("a", "b"):
        side_rng = random.Random(rng.getrandbits(32))
        env.agent[side].backpressure(valid_gap=0.3, ready_gap=0.5)
        env.req[side].backpressure(side_rng, valid_gap=0.3, ready_gap=0.4)
        env.memory_backpressure(side, side_rng, 0.4)
        tasks.append(cocotb.start_soon(coherence_traffic(env, side, random.Random(side_rng.getrandbits(32)),
                                                         250, lines, gap=(0, 8))))
        tasks.append(cocotb.start_soon(Traffic(env, side, random.Random(side_rng.getrandbits(32)),
                                               coherent=0.2).run(150)))
        tasks.append(cocotb.start_soon(atomics(env, side, random.Random(side_rng.getrandbits(32)), 8)))
        helpers.append(cocotb.start_soon(stall_ports(env, side, random.Random(side_rng.getrandbits(32)), stop)))
    for task in tasks:
        await task
    stop["now"] = True
    for task in helpers:
        await task
    for side in ("a", "b"):
        env.agent[side].backpressure(valid_gap=0.0, ready_gap=0.0)
        for channel in env.agent[side].hold:
            env.agent[side].hold[channel] = False
    await env.drain()
    await env.coh_drain()
    await env.cycles(200)
    await check_registers(env)
    for side in ("a", "b"):
        dropped = await env.csr_read(side, R_COH_CNT["COH_DROP"])
        if dropped:
            env.error(f"{side}: CNT_COH_DROP {dropped} with the link ACTIVE throughout")
    await env.finish()
    delivered = dict(env.coh.counts)
    env.log.info(f"coherence counts {delivered}")
    if min(delivered.get(f"delivered_{c}", 0) for c in ("go", "snp", "srsp")) == 0:
        raise AssertionError("a coherence channel carried nothing")


# RST OF THE ROOT ALONE WITH MESSAGES HELD

@cocotb.test()
async def rst_root_held(dut):
    env = await setup(dut, watchdog=400000, link_hold=None)
    watch_link_resets(env)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    lines = [row_line(0xB000 + 0x40 * k) for k in range(4)]

    # load both ways, b holding GOs and a holding snoops
    stop = {"now": False}
    loads = [cocotb.start_soon(coherent_load(env, side, random.Random(rng.getrandbits(32)), lines, stop))
             for side in ("a", "b")]
    traffic = [cocotb.start_soon(Traffic(env, side, random.Random(rng.getrandbits(32))).run(40))
               for side in ("a", "b")]
    env.agent["b"].hold["go"] = True
    env.agent["a"].hold["snp"] = True
    await env.cycles(500)
    stop["now"] = True
    for task in loads:
        await task
    env.agent["b"].stopped = True
    await traffic[0]
    before = {side: await coh_fields(env, side) for side in ("a", "b")}
    env.log.info(f"held before rst: {before}")
    if before["a"]["snp_ingress"] == 0 or before["b"]["go_undelivered"] == 0:
        env.error("no coherence message was held at the rst")

    # rst of a, with its agent and requester
    env.mark_outstanding_fuzzy("b")
    traffic[0].cancel()
    port = env.ports["a"]
    await RisingEdge(port.clk)
    env.agent["a"].withdraw()
    for channel in env.agent["a"].queues:
        env.agent["a"].queues[channel].clear()
    port.rst.value = 1
    env.link_state["a"] = LINK_DOWN
    # A B that completes before the rst takes effect still belongs to a's requests.
    await env.cycles(6, "a")
    env.void_requester("a")
    await RisingEdge(port.clk)
    port.rst.value = 0
    rst_end = env.rst_last["a"]
    env.agent["a"].hold["snp"] = False

    # a is DOWN, every message it takes is dropped and counted
    for k in range(3):
        env.agent["a"].send(("go", "snp", "srsp")[k], lines[k])
    await wait_for(env, lambda: env.agent["a"].pending() == 0, 400, "a to take messages on a DOWN link", "a")
    await env.cycles(4, "a")
    after = await coh_fields(env, "a")
    if after != {"tracker": 0, "pool": 0, "snp_ingress": 0, "snp_credit": 0, "go_undelivered": 0}:
        env.error(f"a: coherence registers after rst {after}, expected all zero")
    dropped = await env.csr_read("a", R_COH_CNT["COH_DROP"])
    if dropped != 3 or dropped_since(env, "a", rst_end) != 3:
        env.error(f"a: CNT_COH_DROP {dropped} after rst and three messages on a DOWN link")
    for name in ("GO_TX", "SNP_HELD"):
        if await env.csr_read("a", R_COH_CNT[name]):
            env.error(f"a: CNT_{name} nonzero after rst")

    # b keeps its GO stage until its own link reset, then must deliver none of it
    resets = await env.csr_read("b", R_CNT["LINK_RESET"])
    await env.program_windows("a")
    await env.csr_write("a", R_AGENT, AGENT["a"] | AGENT["b"] << 16)
    await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT)
    await wait_for(env, lambda: len(env.link_resets["b"]) > 0 and env.link_resets["b"][-1] > rst_end, 20000,
                   "b to take a link reset", "b")
    env.link_state["b"] = LINK_DOWN
    await env.cycles(4, "b")
    if await env.csr_read("b", R_CNT["LINK_RESET"]) != resets + 1:
        env.error("b: CNT_LINK_RESET did not count the peer reset")
    check_go_stage_empty(env, "b")
    fields = await coh_fields(env, "b")
    state = await env.link_state_of("b")
    check_peer_drop(env, rst_end, await env.csr_read("b", R_COH_CNT["COH_DROP"]))
    if state != LINK_ACTIVE:
        for name in ("tracker", "pool", "snp_ingress", "snp_credit", "go_undelivered"):
            if fields[name]:
                env.error(f"b: {name} {fields[name]} after its link reset, expected 0")
    env.agent["b"].hold["go"] = False
    env.agent["b"].stopped = False
    await traffic[1]

    # both back, new messages once each
    for side in ("a", "b"):
        await env.wait_active(side)
        env.link_state[side] = LINK_ACTIVE
    await env.drain(limit=40000)
    env.fuzzy["b"] = False
    env.resync_unknown()
    for side in ("a", "b"):
        for k in range(24):
            env.agent[side].send(("go", "snp", "srsp")[k % 3], lines[k % 4])
    tasks = [cocotb.start_soon(Traffic(env, side, random.Random(rng.getrandbits(32))).run(20))
             for side in ("a", "b")]
    for task in tasks:
        await task
    await env.coh_drain()
    await check_drops(env, "b")
    await env.cycles(200)
    await check_registers(env)
    await env.finish()
    env.log.info(f"messages lost at the reset: {len(env.coh.lost)}")


# RESET-PREPARE WITH MESSAGES HELD

@cocotb.test()
async def rstprep_coh_held(dut):
    env = await setup(dut, watchdog=400000, link_hold=None)
    watch_link_resets(env)
    await env.bring_up()
    pool = SNP_POOL[env.layout]
    ingress = SNP_INGRESS[env.layout]

    # a's snoops fill b's SNP ingress, the stage and a's pool
    env.agent["b"].hold["snp"] = True
    snoops = ingress + SNP_STAGE + pool
    for index in range(snoops):
        env.agent["a"].send("snp", row_line(0xC000 + 0x100 * index))
    await wait_for(env, lambda: env.agent["a"].pending() == 0, 2000, "the snoops to be taken", "a")
    await env.cycles(300)
    fields = {side: await coh_fields(env, side) for side in ("a", "b")}
    env.log.info(f"held before reset-prepare: {fields}")
    if fields["a"]["pool"] != pool or fields["a"]["snp_credit"] != 0 or fields["b"]["snp_ingress"] != ingress:
        env.error(f"snoops held {fields}, expected a pool of {pool} with no SNP credit and {ingress} in b's "
                  f"SNP ingress")

    # b holds GOs too, so completions to b wait behind them and the handshake stays open
    env.agent["b"].hold["go"] = True
    for index in range(8):
        env.agent["a"].send("go", row_line(0xD000 + 0x100 * index))
        env.req["b"].read(env.remote("b", 0x1000 + 0x100 * index), length=1, arid=index)
    await env.cycles(200)
    env.mark_outstanding_fuzzy("a")
    env.mark_outstanding_fuzzy("b")
    await env.csr_write("a", R_CTRL, CTRL_LINK_EN | CTRL_ROOT | CTRL_RSTPREP)
    env.link_state["a"] = LINK_RSTPREP
    prepared = env.now("b")
    entered = False
    for _ in range(200):
        if await env.link_state_of("b") == LINK_RSTPREP:
            entered = True
            break
        await env.cycles(4)
    if not entered:
        env.error("b: never entered RSTPREP")
    env.link_state["b"] = LINK_RSTPREP

    # messages are still sent in RSTPREP
    for index in range(4):
        env.agent["b"].send(("go", "srsp")[index % 2], row_line(0xE000 + 0x100 * index))
    await env.cycles(400)
    for side in ("a", "b"):
        state = await env.link_state_of(side)
        if state != LINK_RSTPREP:
            env.error(f"{side}: link state {state} with completions held behind GOs, expected RSTPREP")
    sent = [m for m in env.coh.accepted["b"] if m.cycle > prepared]
    if len(sent) != 4 or not all(m.delivered is not None for m in sent):
        env.error("b: a GO or SRSP accepted in RSTPREP was not delivered")
    drop_before = {side: await env.csr_read(side, R_COH_CNT["COH_DROP"]) for side in ("a", "b")}
    fields = {side: await coh_fields(env, side) for side in ("a", "b")}
    env.log.info(f"held in RSTPREP: {fields}")
    if fields["b"]["go_undelivered"] != 8:
        env.error(f"b: COH_SNP_CREDIT shows {fields['b']['go_undelivered']} GOs not delivered, expected the 8 held")

    # GOs released, snoops still held through the link reset
    resets = {side: len(env.link_resets[side]) for side in ("a", "b")}
    env.agent["b"].hold["go"] = False
    for side in ("a", "b"):
        await wait_for(env, lambda s=side: len(env.link_resets[s]) > resets[s], 20000,
                       f"{side} to take the link reset", side)
        env.link_state[side] = LINK_DOWN
    await env.cycles(8)
    for side in ("a", "b"):
        dropped = await env.csr_read(side, R_COH_CNT["COH_DROP"]) - drop_before[side]
        held = fields[side]["pool"] + fields[side]["tracker"]
        if side == "b":
            held += fields[side]["snp_ingress"]
        # snoops in b's output stage have left SNP ingress, and the specification lists only ingress
        low = held
        high = held + (SNP_STAGE if side == "b" else 0)
        env.log.info(f"{side}: CNT_COH_DROP rose by {dropped} at the link reset, held {held}")
        if not low <= dropped <= high:
            env.error(f"{side}: CNT_COH_DROP rose by {dropped} at the link reset, expected {low} to {high}")
        after = await coh_fields(env, side)
        for name in ("tracker", "pool", "snp_ingress", "go_undelivered"):
            if after[name]:
                env.error(f"{side}: {name} {after[name]} after the link reset, expected 0")

    # nothing from before is delivered, and the link comes back
    env.agent["b"].hold["snp"] = False
    for side in ("a", "b"):
        await env.wait_active(side, limit=40000)
        env.link_state[side] = LINK_ACTIVE
    await env.drain(limit=40000)
    env.fuzzy["a"] = False
    env.fuzzy["b"] = False
    env.resync_unknown()
    for side in ("a", "b"):
        for k in range(24):
            env.agent[side].send(("go", "snp", "srsp")[k % 3], row_line(0xF000 + 0x40 * (k % 4)))
    await env.coh_drain()
    await env.cycles(200)
    await check_registers(env)
    await env.finish()
    env.log.info(f"messages lost at the reset: {len(env.coh.lost)}")


async def back_active(env, resets):
    """a reads ACTIVE until the peer's init flits reach it, so wait for its own link reset first."""
    await wait_for(env, lambda: len(env.link_resets["a"]) > resets, 20000, "a to take the peer reset")
    env.link_state["a"] = LINK_DOWN
    for side in ("a", "b", "a"):
        await env.wait_active(side, limit=40000)
    for side in ("a", "b"):
        env.link_state[side] = LINK_ACTIVE


# RST OF THE ENDPOINT, THEN A LINK RESET, WITH MESSAGES IN FLIGHT

@cocotb.test()
async def rst_endpoint_inflight(dut):
    env = await setup(dut, watchdog=600000, link_hold=None)
    watch_link_resets(env)
    await env.bring_up()
    rng = random.Random(env.rng.getrandbits(32))
    lines = [row_line(0xB800 + 0x40 * k) for k in range(4)]
    stops = {side: {"now": False} for side in ("a", "b")}
    loads = {}
    traffic = {}
    for side in ("a", "b"):
        side_rng = random.Random(rng.getrandbits(32))
        env.agent[side].backpressure(valid_gap=0.2, ready_gap=0.3)
        env.req[side].backpressure(side_rng, valid_gap=0.2, ready_gap=0.3)
        env.memory_backpressure(side, side_rng, 0.3)
        loads[side] = cocotb.start_soon(coherent_load(env, side, random.Random(side_rng.getrandbits(32)), lines,
                                                      stops[side]))
        traffic[side] = cocotb.start_soon(Traffic(env, side, random.Random(side_rng.getrandbits(32))).run(80))
    for side in ("a", "b"):
        env.link.corrupt_random(side, 0.02)
    await env.cycles(400)

    # rst of b in mid-traffic, replays in flight
    for side in ("a", "b"):
        stops[side]["now"] = True
        await loads[side]
    traffic["b"].cancel()
    # b's requester goes quiet first, so no AR or AW is left valid into the cycle after rst
    await wait_for(env, env.req["b"].idle, 2000, "b's s_axi to go idle", "b")
    # R and B are held too, because a beat may still be taken in the first cycle of rst. The wait lets
    # requests already taken reach pcs_tx, so the scoreboard still knows them when their flits leave.
    for sink in (env.req["b"].r, env.req["b"].b):
        sink.clear_pause_generator()
        sink.pause = True
    await env.cycles(64, "b")
    env.mark_outstanding_fuzzy("a")
    env.void_requester("b")
    port = env.ports["b"]
    await RisingEdge(port.clk)
    env.agent["b"].withdraw()
    for channel in env.agent["b"].queues:
        env.agent["b"].queues[channel].clear()
    port.rst.value = 1
    env.link_state["b"] = LINK_DOWN
    await env.cycles(6, "b")
    await RisingEdge(port.clk)
    port.rst.value = 0
    env.log.info(f"b: rst ends at cycle {env.rst_last['b']}")
    for sink in (env.req["b"].r, env.req["b"].b):
        sink.pause = False
    for side in ("a", "b"):
        env.link.corrupt_random(side, 0)
    resets = len(env.link_resets["a"])
    await env.program_windows("b")
    await env.csr_write("b", R_CTRL, CTRL_LINK_EN)
    await back_active(env, resets)

    # traffic again, then a link reset written at b
    side_rng = random.Random(rng.getrandbits(32))
    for side in ("a", "b"):
        # the model takes the link as ACTIVE only once STATUS says so, so the load stops across resets
        stops[side]["now"] = False
        loads[side] = cocotb.start_soon(coherent_load(env, side, random.Random(side_rng.getrandbits(32)), lines,
                                                      stops[side]))
    traffic["b"] = cocotb.start_soon(Traffic(env, "b", random.Random(side_rng.getrandbits(32))).run(40))
    for side in ("a", "b"):
        env.link.corrupt_random(side, 0.02)
    await env.cycles(300)

    # CNT_GO_TX counts GOs granted in the calendar, which the link reset may then lose before the
    # wire, so the coherence load stops first and only requests and replays are in flight
    for side in ("a", "b"):
        stops[side]["now"] = True
        await loads[side]
    await wait_for(env, lambda: all(env.agent[s].pending() == 0 for s in ("a", "b")), 2000,
                   "the coherence load to stop")
    await env.cycles(100)
    env.mark_outstanding_fuzzy("a")
    env.mark_outstanding_fuzzy("b")
    resets = len(env.link_resets["a"])
    await env.csr_write("b", R_CTRL, CTRL_LINK_EN | CTRL_LINK_RESET)
    env.link_state["b"] = LINK_DOWN
    for side in ("a", "b"):
        env.link.corrupt_random(side, 0)
    for side in ("a", "b"):
        await traffic[side]
    await back_active(env, resets)
    await env.drain(limit=60000)
    env.fuzzy["a"] = False
    env.fuzzy["b"] = False
    env.resync_unknown()
    if len(env.link_resets["a"]) < 2:
        env.error(f"a: {len(env.link_resets['a'])} link resets, expected one for the peer's rst and one for "
                  f"its link reset")

    # back to normal, new messages once each
    for side in ("a", "b"):
        env.agent[side].backpressure(valid_gap=0.0, ready_gap=0.0)
        for k in range(24):
            env.agent[side].send(("go", "snp", "srsp")[k % 3], lines[k % 4])
    tasks = [cocotb.start_soon(Traffic(env, side, random.Random(rng.getrandbits(32))).run(20))
             for side in ("a", "b")]
    for task in tasks:
        await task
    await env.coh_drain()
    await check_drops(env, "a")
    await env.cycles(200)
    await check_registers(env)
    await env.finish()
    env.log.info(f"messages lost at the resets: {len(env.coh.lost)}")
