import cocotb
from cocotb.triggers import RisingEdge, Timer

from unit.cfg.periph_env import (
    INT_BUS, NUM_FN, NUM_SLOTS, USP_BUS, VSEC_DW, Periph, SwitchModel,
    cfg_header, msg_header, split,
)

UE_POISONED = 12

IMPLEMENTED = [0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17,
               18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31, 32, 40,
               64, 65, 66, 67, 68, 69, 70, 71, 72, 73, 74, 80, 81, 100, 1023]
VSEC_RELS = list(range(0, 13)) + list(range(16, 32)) + list(range(32, 72)) + [72, 100]


async def setup(dut, seed):
    env = Periph(dut, seed)
    model = SwitchModel()
    env.set_status_inputs(model)
    await env.start()
    await write_checked(env, model, 0, 6, USP_BUS | INT_BUS << 8 | 0x1F << 16, 0x7)
    return env, model


async def write_checked(env, model, func, dw, data, be):
    status, _, hdr = await env.config(True, func, dw, data, be)
    assert status == 0, f"write fn {func} dw {dw} status {status}"
    model.write(func, dw, data, be)
    if func == 0:
        model.usp_bus, model.usp_dev = USP_BUS, 0
    check_cid(model, func, hdr)
    if func > 0 and dw == 24 and be & 3:
        await env.cycles(24)


def check_cid(model, func, hdr):
    cid = split(hdr)[1] >> 16
    want = (model.usp_bus << 8 | model.usp_dev << 3) if func == 0 else (INT_BUS << 8 | (func - 1) << 3)
    assert cid == want, f"completer id {cid:#x} want {want:#x}"


async def read_checked(env, model, func, dw):
    status, data, hdr = await env.config(False, func, dw)
    assert status == 0, f"read fn {func} dw {dw} status {status}"
    want = model.read(func, dw)
    assert data == want, f"fn {func} dw {dw:#x}: read {data:#010x} want {want:#010x}"
    check_cid(model, func, hdr)


@cocotb.test()
async def reset_values(dut):
    env, model = await setup(dut, 11)
    for func in range(NUM_FN):
        for dw in IMPLEMENTED:
            await read_checked(env, model, func, dw)
    for rel in VSEC_RELS:
        await read_checked(env, model, 0, VSEC_DW + rel)


def writable_dw(rng, func):
    if func == 0 and rng.random() < 0.3:
        return VSEC_DW + rng.choice(VSEC_RELS)
    return rng.choice(IMPLEMENTED)


async def random_writes(env, model, count):
    rng = env.rng
    for _ in range(count):
        func = rng.randrange(NUM_FN)
        dw = writable_dw(rng, func)
        if rng.random() < 0.45:
            data = rng.getrandbits(32)
            be = rng.randrange(16)
            if func == 0 and dw == 6:
                be &= 0x5
            if func == 0 and dw == 1:
                data &= ~(1 << 8)
            if func == 0 and dw == 20:
                data &= ~0xF
            if func > 0 and dw == 15:
                data &= ~(1 << 17)
            await write_checked(env, model, func, dw, data, be)
        else:
            await read_checked(env, model, func, dw)
        env.ready_rate = rng.choice([0.2, 0.7, 1.0])


async def read_all(env, model):
    for func in range(NUM_FN):
        for dw in IMPLEMENTED:
            await read_checked(env, model, func, dw)


@cocotb.test()
async def random_access(dut):
    env, model = await setup(dut, 12)
    await random_writes(env, model, 700)
    await read_all(env, model)


@cocotb.test()
async def hot_reset_from_host(dut):
    env, model = await setup(dut, 16)
    await random_writes(env, model, 300)
    await write_checked(env, model, 0, 66, 0, 0xF)
    await write_checked(env, model, 0, 65, 0xFFFFFFFF, 0xF)
    status, _, _ = await env.config(False, 2, 0, bus=INT_BUS, dev=1, fnum=1)
    assert status == 1
    model.log_uncorrectable(0, 20, cfg_header(False, INT_BUS, 1, 1, 0, 0xF, env.tag))
    await env.cycles(4)

    # a write in the cycles of the reset is lost or applied whole
    for _ in range(3):
        dut.up_hot_reset.value = 1
        await RisingEdge(dut.clk)
    dut.up_hot_reset.value = 0
    model.hot_reset()
    await env.cycles(2)

    # the host numbers the buses again
    await write_checked(env, model, 0, 6, USP_BUS | INT_BUS << 8 | 0x1F << 16, 0x7)
    await read_all(env, model)
    for rel in VSEC_RELS:
        await read_checked(env, model, 0, VSEC_DW + rel)


@cocotb.test()
async def unsupported_and_aer(dut):
    env, model = await setup(dut, 13)

    # device 1 function 1 on the internal bus: no ari, so unsupported
    status, _, hdr = await env.config(False, 2, 0, bus=INT_BUS, dev=1, fnum=1)
    assert status == 1
    assert split(hdr)[1] >> 16 == (INT_BUS << 8 | 1 << 3 | 1)
    first = cfg_header(False, INT_BUS, 1, 1, 0, 0xF, env.tag)
    model.log_uncorrectable(0, 20, first)
    await env.cycles(4)
    for dw in (20, 65, 70, 71, 72, 73, 74):
        await read_checked(env, model, 0, dw)

    # device beyond the last slot, a type 1 request, a long request
    cases = [
        dict(bus=INT_BUS, dev=NUM_SLOTS),
        dict(bus=INT_BUS, dev=31),
        dict(bus=USP_BUS, dev=0, type1=True),
        dict(bus=USP_BUS, dev=0, length=2),
        dict(bus=USP_BUS, dev=0, fnum=3),
    ]
    for case in cases:
        status, data, _ = await env.config(False, 0, 1, **case)
        assert status == 1 and data is None
        model.log_uncorrectable(0, 20, 0)

    # the log still holds the first header
    for dw in (65, 70, 71, 72, 73, 74):
        await read_checked(env, model, 0, dw)

    # a poisoned write gets UR and is not applied, and the upstream bridge
    # logs Poisoned TLP Received with its header and Detected Parity Error
    await write_checked(env, model, 0, 65, 1 << 20, 0xF)
    status, _, _ = await env.config(True, 1, 15, 0x55, 0x1, ep=True)
    assert status == 1
    model.log_uncorrectable(0, UE_POISONED, cfg_header(True, INT_BUS, 0, 0, 15, 0x1, env.tag, ep=True))
    model.fn[0].regs[1].value |= 1 << 31
    await env.cycles(4)
    await read_checked(env, model, 1, 15)
    for dw in (1, 20, 65, 70, 71, 72, 73, 74):
        await read_checked(env, model, 0, dw)

    # a poisoned write to a missing device is an unsupported request only,
    # because Unsupported Request outranks Poisoned TLP Received
    await write_checked(env, model, 0, 65, 1 << UE_POISONED, 0xF)
    status, _, _ = await env.config(True, 0, 15, 0x55, 0x1, bus=INT_BUS, dev=NUM_SLOTS, ep=True)
    assert status == 1
    poisoned = cfg_header(True, INT_BUS, NUM_SLOTS, 0, 15, 0x1, env.tag, ep=True)
    model.log_uncorrectable(0, 20, poisoned)
    await env.cycles(4)
    for dw in (20, 65, 70, 71, 72, 73, 74):
        await read_checked(env, model, 0, dw)

    # with ur reporting and non-fatal reporting on, an err_nonfatal leaves
    await write_checked(env, model, 0, 20, 0x2810 | 0xA, 0x3)
    await write_checked(env, model, 0, 65, 0xFFFFFFFF, 0xF)
    env.messages.clear()
    status, _, _ = await env.config(False, 0, 0, bus=INT_BUS, dev=NUM_SLOTS)
    assert status == 1
    await env.cycles(20)
    codes = [split(m)[1] & 0xFF for m in env.messages]
    assert codes == [0x31], f"messages {codes}"
    assert split(env.messages[0])[1] >> 16 == model.usp_bus << 8
    assert split(env.messages[0])[0] >> 24 == 0x30


@cocotb.test()
async def intx_and_pme(dut):
    env, model = await setup(dut, 14)
    for slot in range(NUM_SLOTS):
        sec = 0x20 + 0x10 * slot
        await write_checked(env, model, slot + 1, 6, INT_BUS | sec << 8 | (sec + 0xF) << 16, 0x7)
    active = 0b1111_0111
    dut.dl_active.value = active << 2
    await env.cycles(4)
    env.messages.clear()

    # slot 2 asserts inta, which reaches the host as intc
    await env.send(msg_header(0x4000, 0x20, 0b100))
    await env.cycles(12)
    assert [split(m)[1] & 0xFF for m in env.messages] == [0x22]
    # slot 6 asserts inta, also intc upstream, so no new message
    await env.send(msg_header(0x8000, 0x20, 0b100))
    await env.cycles(12)
    assert len(env.messages) == 1
    await env.send(msg_header(0x4000, 0x24, 0b100))
    await env.cycles(12)
    assert len(env.messages) == 1
    await env.send(msg_header(0x8000, 0x24, 0b100))
    await env.cycles(12)
    assert [split(m)[1] & 0xFF for m in env.messages] == [0x22, 0x26]
    assert all(split(m)[0] >> 24 == 0x34 for m in env.messages)

    # a wire of a slot whose link drops is released
    await env.send(msg_header(0x7000, 0x21, 0b100))
    await env.cycles(12)
    dut.dl_active.value = (active & ~(1 << 5)) << 2
    await env.cycles(12)
    assert [split(m)[1] & 0xFF for m in env.messages][-2:] == [0x22, 0x26]
    dut.dl_active.value = active << 2
    await env.cycles(4)
    env.messages.clear()

    # slot 0 maps its wires straight through: each of the four upstream wires
    # is asserted and deasserted alone, with exactly one message each
    for pin in range(4):
        await env.send(msg_header(0x2000, 0x20 + pin, 0b100))
        await env.cycles(12)
        assert [split(m)[1] & 0xFF for m in env.messages] == [0x20 + pin], \
            f"assert INT{'ABCD'[pin]}: messages {[hex(split(m)[1] & 0xFF) for m in env.messages]}"
        env.messages.clear()
        await env.send(msg_header(0x2000, 0x24 + pin, 0b100))
        await env.cycles(12)
        assert [split(m)[1] & 0xFF for m in env.messages] == [0x24 + pin], \
            f"deassert INT{'ABCD'[pin]}: messages {[hex(split(m)[1] & 0xFF) for m in env.messages]}"
        env.messages.clear()

    # two wires released in one cycle by the link drop: one message each
    await env.send(msg_header(0x2000, 0x20, 0b100))
    await env.send(msg_header(0x2000, 0x21, 0b100))
    await env.cycles(12)
    assert [split(m)[1] & 0xFF for m in env.messages] == [0x20, 0x21]
    env.messages.clear()
    dut.dl_active.value = (active & ~1) << 2
    await env.cycles(12)
    codes = sorted(split(m)[1] & 0xFF for m in env.messages)
    assert codes == [0x24, 0x25], f"slot 0 link drop: messages {[hex(code) for code in codes]}"
    dut.dl_active.value = active << 2
    await env.cycles(4)
    env.messages.clear()

    # pme_turn_off: one ack upstream once every active slot acknowledged
    await env.send(msg_header(0x0000, 0x19, 0b011))
    acks = [slot for slot in range(NUM_SLOTS) if active >> slot & 1]
    early = acks.pop(0)
    await env.send(msg_header((0x20 + 0x10 * early) << 8, 0x1B, 0b101))
    for slot in acks:
        await env.cycles(10)
        assert env.messages == []
        await env.send(msg_header((0x20 + 0x10 * slot + 1) << 8, 0x1B, 0b101))
    await env.cycles(12)
    assert len(env.messages) == 1
    words = split(env.messages[0])
    assert words[1] & 0xFF == 0x1B and words[0] >> 24 == 0x35


@cocotb.test()
async def reset_in_traffic(dut):
    env, model = await setup(dut, 15)
    rng = env.rng
    for _ in range(40):
        func = rng.randrange(NUM_FN)
        await write_checked(env, model, func, rng.choice([1, 8, 9, 20, 22]), rng.getrandbits(32) & ~0x10F, 0xF)

    # reset while a request is crossing
    tag = 0x77
    dut.egr_cfg_valid.value = 1
    dut.egr_cfg_hdr.value = cfg_header(True, USP_BUS, 0, 0, 8, 0xF, tag)
    dut.egr_cfg_data.value = 0x12345678
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.egr_cfg_valid.value = 0
    await Timer(20, unit="ns")
    dut.rst_n.value = 1
    env.completions.clear()
    model = SwitchModel()
    await env.cycles(3)
    await write_checked(env, model, 0, 6, USP_BUS | INT_BUS << 8 | 0x1F << 16, 0x7)
    for func in range(NUM_FN):
        for dw in (1, 8, 9, 20, 22, 65, 66):
            await read_checked(env, model, func, dw)


@cocotb.test()
async def link_active_reporting(dut):
    env, model = await setup(dut, 15)
    dut.dl_active.value = (1 << (2 + NUM_SLOTS)) - 1
    await env.cycles(4)

    # an upstream port hardwires both bits to 0
    for func, width, active in ((0, 16, 0), (1, 8, 1), (NUM_SLOTS, 8, 1)):
        _, linkcap, _ = await env.config(False, func, 21)
        _, linkctl, _ = await env.config(False, func, 22)
        status = linkctl >> 16
        assert linkcap >> 20 & 1 == active, f"fn {func} Link Capabilities {linkcap:#010x}"
        assert status >> 13 & 1 == active, f"fn {func} Link Status {status:#06x}"
        assert status & 0x3FF == width << 4 | 4, f"fn {func} Link Status {status:#06x}"

    # Link Status shows what each link trained to: slot 0 at 8 GT/s x4, and
    # UP1 at 5 GT/s x8, which the upstream bridge shows once UP0 is down
    speeds = int(dut.link_speed.value)
    widths = int(dut.link_width.value)
    speeds = speeds & ~(0xF << 4 * 2) | 3 << 4 * 2
    widths = widths & ~(0x3F << 6 * 2) | 4 << 6 * 2
    speeds = speeds & ~(0xF << 4 * 1) | 2 << 4 * 1
    widths = widths & ~(0x3F << 6 * 1) | 8 << 6 * 1
    dut.link_speed.value = speeds
    dut.link_width.value = widths
    await env.cycles(4)
    _, linkctl, _ = await env.config(False, 1, 22)
    assert linkctl >> 16 & 0x3FF == 4 << 4 | 3, f"fn 1 Link Status {linkctl >> 16:#06x}"
    _, linkctl, _ = await env.config(False, 0, 22)
    assert linkctl >> 16 & 0x3FF == 16 << 4 | 4, f"fn 0 Link Status {linkctl >> 16:#06x} with UP0 up"
    dut.dl_active.value = (1 << (2 + NUM_SLOTS)) - 1 & ~1
    await env.cycles(4)
    _, linkctl, _ = await env.config(False, 0, 22)
    assert linkctl >> 16 & 0x3FF == 8 << 4 | 2, f"fn 0 Link Status {linkctl >> 16:#06x} with UP0 down"
