import re
from pathlib import Path

import cocotb
from cocotbext.apb import Apb4Bus, ApbMaster
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from unit.cfg.periph_env import (
    INT_BUS, NUM_SLOTS, USP_BUS, VSEC, VSEC_DW, Periph, SwitchModel,
    apb_access_phase, cfg_header,
)

VSEC_REGS = [2, 3, 4, 5, 6, 7, 8, 9] + list(range(16, 32)) + list(range(32, 72))
MODE = VSEC + 0x008
CT_EN = VSEC + 0x018
SP_EN = VSEC + 0x024
RTL = Path(__file__).resolve().parents[3] / "rtl"


async def setup(dut, seed, pclk_ns=7.3):
    env = Periph(dut, seed)
    model = SwitchModel()
    env.set_status_inputs(model)
    await env.start(pclk_ns)
    status, _, _ = await env.config(True, 0, 6, USP_BUS | INT_BUS << 8 | 0x1F << 16, 0x7)
    assert status == 0
    model.write(0, 6, USP_BUS | INT_BUS << 8 | 0x1F << 16, 0x7)
    return env, model


def check_outputs(dut, model):
    vsec = model.vsec.regs
    assert int(dut.cfg_fo_mode.value) == vsec[2].value
    assert int(dut.cfg_fo_affinity.value) == vsec[3].value
    assert int(dut.cfg_ct_en.value) == vsec[6].value
    assert int(dut.cfg_link_dis.value) & 3 == vsec[7].value & 3
    trig = 0
    for slot in range(NUM_SLOTS):
        trig |= (vsec[16 + slot].value & 0xF) << (4 * slot)
    assert int(dut.cfg_cont_trig_en.value) == trig


async def apb_now(dut, addr):
    """A read whose setup phase starts at once, without waiting for a pclk edge."""
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.paddr.value = addr
    dut.pstrb.value = 0
    await RisingEdge(dut.pclk)
    dut.penable.value = 1
    return await apb_access_phase(dut)


@cocotb.test()
async def vsec_access(dut):
    env, model = await setup(dut, 21)
    rng = env.rng
    master = ApbMaster(Apb4Bus.from_entity(dut), dut.pclk)
    master.return_int = True
    for _ in range(160):
        rel = rng.choice(VSEC_REGS)
        addr = VSEC + 4 * rel
        if rng.random() < 0.5:
            data = rng.getrandbits(32)
            strb = rng.randrange(16)
            await master.write(addr, data, strb)
            model.write(0, VSEC_DW + rel, data, strb)
        else:
            rdata = await master.read(addr)
            want = model.read(0, VSEC_DW + rel)
            assert rdata == want, f"vsec {4 * rel:#x}: {rdata:#x} want {want:#x}"
    await master.read(0x9000, error_expected=True)
    await master.write(VSEC + 0x40, 0x1F, 0xF)
    model.write(0, VSEC_DW + 16, 0x1F, 0xF)
    await RisingEdge(dut.pclk)
    dut.psel.value = 0
    dut.penable.value = 0
    await env.cycles(4)
    check_outputs(dut, model)

    # the rest of configuration space reads through the window and refuses writes
    for func in (0, 3, NUM_SLOTS):
        for dw in (0, 6, 20, 64, 70):
            rdata, err = await env.apb(False, func << 12 | dw << 2)
            assert err == 0 and rdata == model.read(func, dw)
        _, err = await env.apb(True, func << 12 | 6 << 2, 0xFFFFFFFF)
        assert err == 1
        rdata, _ = await env.apb(False, func << 12 | 6 << 2)
        assert rdata == model.read(func, 6)
    rdata, err = await env.apb(False, (NUM_SLOTS + 1) << 12)
    assert err == 1 and rdata == 0

    # release and quiesce pulse once per write
    pulses = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            value = int(dut.cfg_cont_release.value) | int(dut.cfg_cont_quiesce.value) << 8
            if value:
                pulses.append(value)

    watcher = cocotb.start_soon(watch())
    moves = []

    async def watch_move():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.cfg_fo_move.value):
                moves.append((int(dut.cfg_fo_move_src.value), int(dut.cfg_fo_move_path.value)))

    move_watcher = cocotb.start_soon(watch_move())
    await env.apb(True, VSEC + 0x010, 0x1302)
    await env.apb(True, VSEC + 0x010, 0x0802)
    await env.apb(True, VSEC + 0x010, 0x0902)
    await env.cycles(4)
    move_watcher.cancel()
    assert moves == [(5, 1), (NUM_SLOTS + 2, 0), (15, 0)]
    await env.apb(True, VSEC + 0x40 + 4 * 5, 0x100, 0x2)
    await env.apb(True, VSEC + 0x40 + 4 * 2, 0x200, 0x2)
    await env.cycles(4)
    watcher.cancel()
    assert pulses == [1 << 5, 1 << 10]


@cocotb.test()
async def presetn_in_traffic(dut):
    env, model = await setup(dut, 22)
    old = model.read(0, VSEC_DW + 6)
    for delay in range(0, 40, 3):
        data = 0x2AA if delay & 1 else 0x155
        start = cocotb.start_soon(env.apb(True, CT_EN, data, 0xF))
        await Timer(delay * 1900 + 1000, unit="ps")
        dut.presetn.value = 0
        start.cancel()
        dut.psel.value = 0
        dut.penable.value = 0

        # the core keeps serving configuration requests meanwhile
        status, cdata, _ = await env.config(False, 0, VSEC_DW + 6)
        assert status == 0 and cdata in (old, data)
        await Timer(25, unit="ns")
        await RisingEdge(dut.pclk)
        dut.presetn.value = 1

        # setup phase in the first pclk cycle after the reset ends
        rdata, err = await apb_now(dut, CT_EN)
        assert err == 0
        assert rdata in (old, data), f"delay {delay}: torn value {rdata:#x}"
        old = rdata
    model.vsec.regs[6].value = old
    rdata, err = await env.apb(False, CT_EN)
    assert (rdata, err) == (old, 0)


@cocotb.test()
async def rst_n_in_traffic(dut):
    env, model = await setup(dut, 23, pclk_ns=11.1)
    for delay in (0, 7, 19, 33, 48):
        await env.apb(True, MODE, 0x5)
        start = cocotb.start_soon(env.apb(True, CT_EN, 0x3FF))
        await Timer(delay * 1000 + 100, unit="ps")
        dut.rst_n.value = 0
        await Timer(30, unit="ns")
        await start

        # accesses during the core reset end in an error
        rdata, err = await env.apb(False, MODE)
        assert err == 1 and rdata == 0

        # an access whose setup phase is the first pclk cycle after the release
        await RisingEdge(dut.pclk)
        dut.rst_n.value = 1
        rdata, err = await apb_now(dut, MODE)
        assert err == 1
        for _ in range(3):
            await RisingEdge(dut.pclk)
        rdata, err = await env.apb(False, MODE)
        assert (rdata, err) == (0, 0)
        rdata, err = await env.apb(False, CT_EN)
        assert (rdata, err) == (0, 0)


@cocotb.test()
async def short_rst_n_during_request(dut):
    """A core reset shorter than a pclk cycle, just after the APB side raised
    its request, ends the transfer with PSLVERR. The request was raised
    before the reset, so the core never executes it after the release."""
    env, _ = await setup(dut, 28, pclk_ns=11.1)
    start = cocotb.start_soon(env.apb(True, CT_EN, 0x3FF))
    for _ in range(10):
        await RisingEdge(dut.pclk)
        await ReadOnly()
        if int(dut.u_apb.req_q.value):
            break
    else:
        raise AssertionError("the bridge never raised its request")
    await Timer(200, unit="ps")
    dut.rst_n.value = 0
    await Timer(1000, unit="ps")
    dut.rst_n.value = 1
    _, err = await start
    assert err == 1, "the transfer across the core reset did not end in PSLVERR"

    # the core executes nothing while the request falls
    executed = 0
    for _ in range(20):
        await RisingEdge(dut.clk)
        executed += int(dut.u_apb.apb_cfg_valid.value)
    assert executed == 0, "the core executed the request raised before its reset"
    rdata, err = await env.apb(False, CT_EN)
    assert (rdata, err) == (0, 0), f"CT_EN {rdata:#x} after the reset"


@cocotb.test()
async def access_at_core_reset_edge(dut):
    """rst_n falls 100 ps before the pclk edge that samples the setup phase
    of a write. A flop that samples the core-up flag at that edge can still
    see it high, so req_q is given the value of the request branch whatever
    the other flops took. The write ends with PSLVERR and is not applied,
    and the next two reads after the release complete within a few wait
    states."""
    pclk_ns = 11.1
    env, _ = await setup(dut, 29, pclk_ns=pclk_ns)
    await RisingEdge(dut.pclk)
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 1
    dut.paddr.value = CT_EN
    dut.pwdata.value = 0x3FF
    dut.pstrb.value = 0xF
    await Timer(int(pclk_ns * 1000) - 100, unit="ps")
    dut.rst_n.value = 0
    await RisingEdge(dut.pclk)
    dut.u_apb.req_q.value = 1
    dut.penable.value = 1
    rdata, err = await apb_access_phase(dut, max_cycles=20)
    assert err == 1 and rdata == 0, f"write in the core reset: error {err}, data {rdata:#x}"
    await Timer(30, unit="ns")
    dut.rst_n.value = 1
    for _ in range(6):
        await RisingEdge(dut.pclk)
    for _ in range(2):
        rdata, err = await env.apb(False, CT_EN, max_cycles=20)
        assert (rdata, err) == (0, 0), f"CT_EN {rdata:#x}, error {err} after the reset"


@cocotb.test()
async def request_after_short_core_reset(dut):
    """A 2 ns rst_n that ends 8 ns before the pclk edge sampling the setup
    phase of a write. The APB side sees the reset only after that edge, so
    it raises the request, but the core, out of reset by then, must not
    execute it. The write ends with PSLVERR and CT_EN keeps its reset
    value."""
    pclk_ns = 11.1
    env, _ = await setup(dut, 30, pclk_ns=pclk_ns)
    executed = [0]

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            executed[0] += int(dut.u_apb.apb_cfg_valid.value)

    await RisingEdge(dut.pclk)
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 1
    dut.paddr.value = CT_EN
    dut.pwdata.value = 0x3FF
    dut.pstrb.value = 0xF
    await Timer(1000, unit="ps")
    dut.rst_n.value = 0
    await Timer(2000, unit="ps")
    dut.rst_n.value = 1
    watcher = cocotb.start_soon(watch())
    await RisingEdge(dut.pclk)
    dut.penable.value = 1
    rdata, err = await apb_access_phase(dut, max_cycles=20)
    assert err == 1 and rdata == 0, f"write across the core reset: error {err}, data {rdata:#x}"
    for _ in range(10):
        await RisingEdge(dut.pclk)
    watcher.cancel()
    assert executed[0] == 0, "the core executed a write answered with PSLVERR"
    rdata, err = await env.apb(False, CT_EN, max_cycles=20)
    assert (rdata, err) == (0, 0), f"CT_EN {rdata:#x}, error {err} after the reset"


@cocotb.test()
async def config_and_apb_same_register(dut):
    env, model = await setup(dut, 24)
    grants = []
    collisions = 0

    async def watch():
        nonlocal collisions
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cfg = dut.u_cfg
            if int(cfg.acc_valid_p1.value) and int(cfg.acc_write_p1.value):
                grants.append("apb" if int(cfg.acc_apb_p1.value) else "cfg")
            if int(cfg.mreq_valid.value) and int(cfg.apb_cfg_valid.value) and not int(cfg.apb_busy_q.value):
                collisions += 1

    watcher = cocotb.start_soon(watch())
    values = {"cfg": 0x0000_00A5, "apb": 0x0000_015A}
    for offset in range(0, 60):
        grants.clear()
        apb = cocotb.start_soon(env.apb(True, CT_EN, values["apb"], 0xF))
        await Timer(offset * 500 + 100, unit="ps")
        await env.send(cfg_header(True, USP_BUS, 0, 0, VSEC_DW + 6, 0xF, offset), values["cfg"])
        await apb
        await env.cycles(10)
        rdata, _ = await env.apb(False, CT_EN)
        assert len(grants) == 2
        assert rdata == values[grants[-1]], f"offset {offset}: {rdata:#x} after {grants}"
        await env.apb(True, CT_EN, 0)
    watcher.cancel()
    assert collisions > 0, "no same-cycle meeting was produced"


def one_bit_outputs(source):
    """Names of the one-bit outputs declared in a module's port list."""
    text = (RTL / source).read_text()
    return re.findall(r"^\s*output\s+(?:wire|reg)\s+(\w+)\s*[,;]?\s*$", text, re.M)


@cocotb.test()
async def one_bit_outputs_after_reset(dut):
    """A reset leaves every one-bit output of the bridge and the configuration
    space in one state, whatever the last access before it was. A flop left
    out of the reset keeps the write flag of the access before it."""
    env, _ = await setup(dut, 25)
    blocks = ((dut.u_apb, one_bit_outputs("apb/cs_apb.v")),
              (dut.u_cfg, one_bit_outputs("cfg/cs_cfg.v")))
    assert len(blocks[0][1]) >= 4 and len(blocks[1][1]) >= 8
    snapshots = []
    for write in (True, False):
        _, err = await env.apb(write, SP_EN, 0x1)
        assert err == 0
        await env.cycles(2)
        dut.rst_n.value = 0
        dut.presetn.value = 0
        await Timer(30, unit="ns")
        dut.rst_n.value = 1
        dut.presetn.value = 1
        await env.cycles(4)
        await ReadOnly()
        snapshots.append({f"{block._name}.{name}": int(getattr(block, name).value)
                          for block, names in blocks for name in names})
        await RisingEdge(dut.clk)
    differ = [name for name in snapshots[0] if snapshots[0][name] != snapshots[1][name]]
    assert not differ, f"outputs that depend on the access before the reset: {differ}"


@cocotb.test()
async def short_presetn_during_access(dut):
    """A presetn pulse shorter than the core's access ends while the core
    still works on an accepted write. The read that follows must see the
    written value, and never the answer of the write."""
    env, model = await setup(dut, 26, pclk_ns=3.1)
    await env.apb(True, CT_EN, 0x155)
    start = cocotb.start_soon(env.apb(True, CT_EN, 0x2AA))
    for _ in range(100):
        if int(dut.u_apb.apb_cfg_valid.value):
            break
        await RisingEdge(dut.clk)
    else:
        raise AssertionError("the bridge never passed the write to the core")
    await Timer(100, unit="ps")
    dut.presetn.value = 0
    await Timer(3300, unit="ps")
    dut.presetn.value = 1
    start.cancel()
    rdata, err = await apb_now(dut, CT_EN)
    assert err == 0
    assert rdata == 0x2AA, f"read after the reset returned {rdata:#x}"


@cocotb.test()
async def config_after_transfer_on_shared_edge(dut):
    """A configuration request issued straight after an APB transfer that
    ends on a pclk edge falling at the same instant as a clk edge must still
    be sampled and answered."""
    env, _ = await setup(dut, 27)
    clk_ps = 2500
    await RisingEdge(dut.clk)
    clk_edge = get_sim_time("ps")
    for round_index in range(3):
        for _ in range(100):
            await RisingEdge(dut.pclk)
            if (get_sim_time("ps") - clk_edge) % clk_ps == 0:
                break
        else:
            raise AssertionError("no pclk edge met a clk edge")
        value = 0x10 | round_index
        status, _, _ = await env.config(True, 0, VSEC_DW + 6, value, 0xF)
        assert status == 0
        rdata, err = await env.apb(False, CT_EN)
        assert err == 0 and rdata == value, f"round {round_index}: {rdata:#x}"
