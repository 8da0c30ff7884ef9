import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer, with_timeout
from cocotbext.pcie.core.utils import PcieId

from common.pcie_link import BeatPacker, make_tlp_packet
from model.config import BRIDGE_CONTROL, VSEC, VSEC_AFFINITY, VSEC_MODE, VSEC_SLOT_CTL
from model.tlp import make_mem_write
from top.env import DS_DW, PCLOCK_NS, UP_DW, read_int
from top.scenario import REFERENCE, SEED, bar, bring_up, config_status, enumerate_and_enable
from top.top_config import SLOT_CONTAINED, VOLATILE, VSEC_SLOT_STS, VSEC_SP_EN, compare, offsets, register_map
from top.traffic import HostRegions, dma_worker, run_workers

SECONDARY_BUS_RESET = 1 << 22
# cycles of DMA before a seeded hot reset
HOT_RESET_EARLIEST = 100
HOT_RESET_LATEST = 3000
INTERRUPT_LINE = 0x03C
AER_UNC_MASK = 0x108
KEPT_AER_MASK = 0x00400000 | 1 << 12
KEPT_SLOT_CTL = 0x1F
KEPT_SP_EN = 0x155
# the RW1C status halves, and the sticky AER status, error pointer and
# header log, may hold events from the traffic before the reset
EVENT_MASKS = {0x004: 0x0000FFFF, 0x01C: 0x0000FFFF, 0x050: 0x0000FFFF, 0x104: 0, 0x110: 0, 0x118: 0x00000100,
               0x11C: 0, 0x120: 0, 0x124: 0, 0x128: 0}
# the vendor-specific registers up to the slot status, compared before and
# after the reset
VSEC_KEPT = range(VSEC, VSEC + 0x080, 4)


def first_beat(width, body):
    """One whole TLP with sequence number 0 as a single receive beat."""
    packer = BeatPacker(width)
    packet = make_tlp_packet(0, body)
    queue = [packet]
    beat, _ = packer.next_beat(lambda peek=True: (queue[0] if peek else queue.pop(0)) if queue else None,
                               lambda: 0)
    return beat


def start_dma(env, regions, slots, rounds, tag):
    return [cocotb.start_soon(env.guarded(dma_worker(env, env.endpoints[slot][0], regions.take((tag, slot), 8192),
                                                     rounds)))
            for slot in slots]


def ports_quiet(env):
    """What no port may do while rst_n is asserted."""
    problems = []
    for group in (env.up, env.ds):
        full = (1 << group.count) - 1
        if group.read("tx_valid"):
            problems.append(f"{group.prefix}_tx_valid high")
        if group.read("dl_down") != full:
            problems.append(f"{group.prefix}_dl_down {group.read('dl_down'):#x}")
    if env.ds.read("link_disable") != (1 << env.slots) - 1:
        problems.append(f"ds_link_disable {env.ds.read('link_disable'):#x}")
    if env.ds.read("perst_n"):
        problems.append(f"ds_perst_n {env.ds.read('perst_n'):#x}")
    return problems


@cocotb.test(skip=REFERENCE)
async def core_reset_mid_traffic(dut):
    env = await bring_up(dut, "core_reset_mid_traffic", modules=[0, 1])
    regions = HostRegions(env)
    tasks = start_dma(env, regions, (0, 1), 100, "before")
    await env.cycles(1200)
    env._enter_reset()
    problems = []
    for _ in range(40):
        await RisingEdge(dut.clk)
        problems += ports_quiet(env)
    error = (await env.apb_raw(False, 0x000))[0]
    for task in tasks:
        task.cancel()
    assert not problems, f"ports active during rst_n: {sorted(set(problems))}"
    assert error, "APB read while rst_n is asserted did not end with PSLVERR"

    # a whole TLP placed on the receive streams in the first cycle after
    # the release must be ignored, and the links come up through InitFC
    env.rx_override = {"UP0": first_beat(UP_DW, make_mem_write(0x1000, bytes(16), 0x0100).raw),
                       "DS0": first_beat(DS_DW, make_mem_write(0x2000, bytes(16), 0x0300).raw)}
    env._leave_reset()
    error, _ = await env.apb_raw(False, 0x000)
    assert error, "APB read at the first pclk edge after rst_n did not end with PSLVERR"
    env.new_host()
    await env.release_slots([0, 1])
    await env.set_mode()
    await env.links_active()
    await with_timeout(enumerate_and_enable(env), 400, "us")
    regions = HostRegions(env)
    await run_workers(env, [dma_worker(env, env.endpoints[slot][0], regions.take(slot, 8192), 3)
                            for slot in (0, 1)], limit_us=300)
    await env.drain()
    regions.report()
    env.check()


@cocotb.test(skip=REFERENCE)
async def apb_reset_alone(dut):
    """presetn alone in mid-traffic, during an APB write: the core keeps
    switching, the write lands whole or not at all, and the first access
    after the release is served."""
    env = await bring_up(dut, "apb_reset_alone", modules=[0, 1])
    regions = HostRegions(env)
    old = await env.apb_read(0, VSEC_AFFINITY)
    tasks = start_dma(env, regions, (0, 1), 4, "dma")
    await env.cycles(300)
    new = (old ^ 0x5A) & ((1 << env.slots) - 1)
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 1
    dut.paddr.value = VSEC_AFFINITY
    dut.pwdata.value = old ^ 0x5A
    dut.pstrb.value = 0xF
    await RisingEdge(dut.pclk)
    dut.penable.value = 1
    await RisingEdge(dut.pclk)
    dut.presetn.value = 0
    dut.psel.value = 0
    dut.penable.value = 0
    for _ in range(6):
        await RisingEdge(dut.pclk)
    dut.presetn.value = 1
    error, value = await env.apb_raw(False, VSEC_AFFINITY)
    assert not error, "first APB read after presetn ended with PSLVERR"
    assert value in (old, new), f"AFFINITY {value:#x} after a write cut by presetn, neither {old:#x} nor {new:#x}"
    if value == new:
        env.trace.cfg_write(env.cycle, 0, VSEC_AFFINITY, new, 0xF)
    error, mode = await env.apb_raw(False, VSEC_MODE)
    assert not error and mode == 0, f"MODE after presetn: error {error}, value {mode:#x}"
    for task in tasks:
        result = await with_timeout(task, 400, "us")
        assert not isinstance(result, Exception), f"DMA during presetn: {result!r}"
    await env.drain()
    regions.report()
    env.check()


@cocotb.test(skip=REFERENCE)
async def presetn_release_synchronized(dut):
    """presetn released a third of a pclk cycle after an edge ends the reset
    of the APB bridge's flops on the second pclk edge after the release, and
    a read whose setup phase is the first pclk cycle after the release
    returns the register's value."""
    env = await bring_up(dut, "presetn_release_synchronized", modules=[0])
    old = await env.apb_read(0, VSEC_AFFINITY)
    await RisingEdge(dut.pclk)
    dut.presetn.value = 0
    for _ in range(4):
        await RisingEdge(dut.pclk)
    await Timer(round(PCLOCK_NS * 1000 / 3), "ps")
    dut.presetn.value = 1
    read = cocotb.start_soon(env.apb_raw(False, VSEC_AFFINITY))
    levels = []
    await ReadOnly()
    levels.append(read_int(dut.u_apb.presetn))
    for _ in range(2):
        await RisingEdge(dut.pclk)
        await ReadOnly()
        levels.append(read_int(dut.u_apb.presetn))
    assert levels == [0, 0, 1], f"reset of the APB flops at the release and the next two pclk edges: {levels}"
    error, value = await read
    assert not error and value == old, f"first read after presetn: error {error}, AFFINITY {value:#x}"
    await env.drain()
    env.check()


@cocotb.test(skip=REFERENCE)
async def hot_reset_from_host(dut):
    """A hot reset received on UP0 under DMA is a conventional reset of the
    switch's configuration: every bridge returns to its reset values except
    the sticky AER bits, the vendor-specific capability keeps its state,
    every slot sees ds_hot_reset and stays contained after it, and the host
    enumerates again and carries traffic."""
    await hot_reset_run(dut, "hot_reset_from_host")


@cocotb.test(skip=REFERENCE)
async def hot_reset_from_host_seed2(dut):
    """The same on stimulus seed 2, with the hot reset at a cycle drawn
    from the seed."""
    await hot_reset_run(dut, "hot_reset_from_host_seed2", seed=2)


@cocotb.test(skip=REFERENCE)
async def hot_reset_from_host_seeded(dut):
    """The same on the seed that CS_SEED gives."""
    await hot_reset_run(dut, f"hot_reset_from_host_seeded{SEED}", seed=SEED)


async def hot_reset_run(dut, name, seed=None):
    """With no seed the hot reset comes 800 cycles into the DMA of the
    default stimulus seed; a seed draws the DMA and that delay."""
    env = await bring_up(dut, name, modules=[0, 1], seed=seed)
    delay = 800 if seed is None else random.Random(seed).randrange(HOT_RESET_EARLIEST, HOT_RESET_LATEST)
    regions = HostRegions(env)
    await env.apb_write(0, VSEC_SLOT_CTL + 4, KEPT_SLOT_CTL, 0x1)
    await env.apb_write(0, VSEC_SP_EN, KEPT_SP_EN)
    dsp = env.rc_dsp_id(0)
    await env.rc.config_write_dword(dsp, AER_UNC_MASK, KEPT_AER_MASK)
    await env.rc.config_write_dword(dsp, INTERRUPT_LINE, 0x5A)
    tasks = start_dma(env, regions, (0, 1), 100, "before")
    kept = {offset: await env.apb_read(0, offset) for offset in VSEC_KEPT}
    await env.cycles(delay)

    seen = [0]

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            seen[0] |= env.ds.read("hot_reset")

    watcher = cocotb.start_soon(watch())
    # a one-cycle pulse, so it starts just after a clk edge
    await RisingEdge(dut.clk)
    env.trace.hot_reset(env.cycle, "UP0")
    dut.up_hot_reset.value = 1
    await RisingEdge(dut.clk)
    dut.up_hot_reset.value = 0
    for task in tasks:
        task.cancel()
    await env.cycles(200)
    assert seen[0] == (1 << env.slots) - 1, f"ds_hot_reset reached slots {seen[0]:#x} only"
    # the modules are reset with their slots, so they forget their requests
    for function in env._functions()[1:]:
        for queue in function.rx_cpl_queues:
            while not queue.empty():
                queue.get_nowait()
        function.tag_active = [False] * len(function.tag_active)
    for name in env.port_names[2:]:
        env.partners[name].upper.clear()
    await env.wait_for(lambda: not env.ds.read("hot_reset"), 4000, "ds_hot_reset released")
    watcher.cancel()

    table = register_map(env.slots)
    table[1][AER_UNC_MASK] = KEPT_AER_MASK
    table[0].update(kept)
    problems = []
    for function in range(1 + env.slots):
        for offset in offsets(function):
            if offset >= VSEC + 0x080:
                break
            mask = EVENT_MASKS.get(offset, 0xFFFFFFFF) & ~VOLATILE.get(offset, 0)
            if offset in range(VSEC_SLOT_STS, VSEC_SLOT_STS + 4 * env.slots):
                # every slot is contained by the hot reset, with CAUSE zero
                mask, table[0][offset] = 0xF1, SLOT_CONTAINED
            value = await env.apb_read(function, offset)
            problems += compare(f"function {function}", offset, value, table[function].get(offset, 0), mask)
    assert kept[VSEC_SP_EN] == KEPT_SP_EN and kept[VSEC_SLOT_CTL + 4] & 0x1F == KEPT_SLOT_CTL
    assert not problems, "registers after the hot reset:\n  " + "\n  ".join(problems[:30])

    env.new_host()
    await env.release_slots([0, 1])
    await env.links_active()
    await with_timeout(enumerate_and_enable(env), 400, "us")
    regions = HostRegions(env)
    await run_workers(env, [dma_worker(env, env.endpoints[slot][0], regions.take(slot, 8192), 3)
                            for slot in (0, 1)], limit_us=300)
    await env.drain()
    regions.report()
    env.check()


@cocotb.test(skip=REFERENCE)
async def secondary_bus_reset(dut):
    """Secondary Bus Reset of slot 1 while slots 0 and 2 carry DMA: slot 1
    alone is reset, its requests get Unsupported Request meanwhile, and it
    serves again after the reset and a release."""
    env = await bring_up(dut, "secondary_bus_reset", modules=[0, 1, 2])
    regions = HostRegions(env)
    tasks = start_dma(env, regions, (0, 2), 6, "dma")
    dsp = env.rc_dsp_id(1)
    control = await env.rc.config_read_dword(dsp, BRIDGE_CONTROL)
    await env.rc.config_write_dword(dsp, BRIDGE_CONTROL, control | SECONDARY_BUS_RESET)
    await env.wait_for(lambda: env.hot_reset["DS1"], 200, "ds_hot_reset of slot 1")
    assert not env.hot_reset["DS0"] and not env.hot_reset["DS2"], "Secondary Bus Reset reached other slots"
    await env.wait_for(lambda: not env.partners["DS1"].link_up, 200, "slot 1 link down")
    bus = env.endpoints[1][0].pcie_id.bus
    status, _ = await config_status(env, PcieId(bus, 0, 0))
    assert status == "UR", f"configuration read of a slot in reset got {status}"
    await env.rc.config_write_dword(dsp, BRIDGE_CONTROL, control)
    status, _ = await config_status(env, PcieId(bus, 0, 0))
    assert status == "UR", f"configuration read in the first cycles after the reset got {status}"
    await env.wait_for(lambda: not env.hot_reset["DS1"], 400, "ds_hot_reset of slot 1 released")
    await env.release_slots([1])
    await env.links_active(["DS1"])
    device = env.rc.find_device(env.endpoints[1][0].pcie_id)
    await device.enable_device()
    await device.set_master()
    await with_timeout(bar(env, 1).write(0x40, b"\x77" * 32), 50, "us")
    assert await with_timeout(bar(env, 1).read(0x40, 32), 50, "us") == b"\x77" * 32
    for task in tasks:
        result = await with_timeout(task, 400, "us")
        assert not isinstance(result, Exception), f"DMA of another slot failed: {result!r}"
    await env.drain()
    regions.report()
    env.check()
