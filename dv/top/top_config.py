import os

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, with_timeout

from model.config import BRIDGE_CONTROL, CMD, DEVCTL, LINKCTL, SLOTCTL, VSEC, VSEC_SLOT_CTL
from model.tlp import make_mem_write
from top.env import SwitchEnv, read_int
from top.scenario import REFERENCE, bar, bar_address, bring_up, enumerate_and_enable, memory_read_status
from top.traffic import HostRegions

VSEC_SP_EN = VSEC + 0x024
VSEC_SP_STS = VSEC + 0x020
VSEC_SLOT_STS = VSEC + 0x060
VSEC_FO_BIND = VSEC + 0x028
VSEC_FO_HELD = VSEC + 0x02C
VSEC_HP_DEBOUNCE = VSEC + 0x030
AER_UNC_STATUS = 0x104
AER_UNC_MASK = 0x108
AER_UNC_SEVERITY = 0x10C
AER_COR_STATUS = 0x110
AER_CONTROL = 0x118
AER_HEADER_LOG = 0x11C

UNC_POISONED = 1 << 12
UNC_SURPRISE_DOWN = 1 << 5
UNC_MALFORMED = 1 << 18
COR_BAD_TLP = 1 << 6
ERR_COR, ERR_NONFATAL, ERR_FATAL = 0x30, 0x31, 0x33
SECONDARY_STATUS = 0x01C
ASSERT_INTA, DEASSERT_INTA = 0x20, 0x24
BRIDGE_SERR_ENABLE = 1 << 17
REPORT_ALL = 0xF
LINK_DISABLE = 1 << 4
RETRAIN_LINK = 1 << 5
SLOT_CONTAINED = 1 << 0
HOTPLUG_EVENT = 1 << 10
# Link Capabilities and Link Status, both hardwired to 0 on an upstream port
DLL_ACTIVE_REPORTING = 1 << 20
DLL_LINK_ACTIVE = 1 << 29

# slot status and control fields
ABP_ENABLE = 1 << 0
CC_ENABLE = 1 << 4
HP_INT_ENABLE = 1 << 5
ATTN_SHIFT = 6
PWR_IND_SHIFT = 8
PWR_OFF = 1 << 10
ABP_STATUS = 1 << 16
PDC_STATUS = 1 << 19
CC_STATUS = 1 << 20
PRESENCE_STATE = 1 << 22
INDICATOR_ON, INDICATOR_BLINK, INDICATOR_OFF = 1, 2, 3
INTERRUPT_STATUS = 1 << 19
SHORT_DEBOUNCE = 16
# power on to PERST# release of the build under test
PERST_CYCLES = int(os.environ.get("CS_PERST_CYCLES", "0"))


def register_map(slots):
    """Reset value of every implemented register dword, by function index,
    written from the register tables of the specification. Every dword not
    listed reads zero. Slot Status events and the service processor's
    status are left out because link-up and presence set them."""
    functions = {}
    for index in range(1 + slots):
        upstream = index == 0
        slot = index - 1
        values = {
            0x000: (0x0100 if upstream else 0x0101) << 16 | 0xC157,
            0x004: 1 << 20,
            0x008: 0x060400 << 8,
            0x00C: 0x01 << 16,
            0x01C: 0x0101,
            0x024: 0x00010001,
            0x034: 0x40,
            0x03C: 0 if upstream else 0x0100,
            0x040: 3 << 16 | 0x48 << 8 | 0x01,
            0x044: 1 << 3,
            0x048: (0 if upstream else 1 << 24) | (5 if upstream else 6) << 20 | 2 << 16 | 0x10,
            0x04C: 1 << 15 | 2,
            0x050: 2 << 12 | 1 << 11 | 1 << 4,
            0x054: (index << 24 | (0 if upstream else DLL_ACTIVE_REPORTING | 1 << 19)
                     | (16 if upstream else 8) << 4 | 4),
            0x06C: 1 << 16 | 1 << 6 | (0 if upstream else 1 << 5),
            0x074: 0x0F << 1,
            0x078: 4,
            0x100: (0x200 if upstream else 0x140) << 20 | 2 << 16 | 0x0001,
            0x108: 0x00400000,
            0x10C: 0x00462030,
            0x114: 0xE000,
            0x118: 1 << 7,
        }
        if not upstream:
            values[0x05C] = (slot + 1) << 19 | 0x5F
            values[0x060] = INDICATOR_OFF << PWR_IND_SHIFT | INDICATOR_OFF << ATTN_SHIFT
            values[0x140] = 1 << 16 | 0x000D
            values[0x144] = 0x005F
        else:
            values[VSEC] = 1 << 16 | 0x000B
            values[VSEC + 0x004] = 0x140 << 20 | 1 << 16 | 0x0C51
            # every source starts bound to UP0 in active/standby mode, unheld
            values[VSEC_FO_BIND] = 0
            values[VSEC_FO_HELD] = 0
            # 4 ms at 400 MHz
            values[VSEC_HP_DEBOUNCE] = 1_600_000
            for k in range(slots):
                values[VSEC_SLOT_CTL + 4 * k] = 0xF
                values[VSEC_SLOT_STS + 4 * k] = SLOT_CONTAINED
        functions[index] = values
    return functions


# status fields that follow the links and the sideband, as masks to leave out
VOLATILE = {0x058: 0xFFFF0000, 0x060: 0xFFFF0000, VSEC + 0x014: 0xFFFFFFFF, VSEC_SP_STS: 0xFFFFFFFF}


def volatile(function, offset):
    """The VOLATILE mask of one register. An upstream port hardwires Data
    Link Layer Link Active to 0, so the upstream bridge's bit is compared."""
    mask = VOLATILE.get(offset, 0)
    if function == 0 and offset == 0x058:
        mask &= ~DLL_LINK_ACTIVE
    return mask


RANGES = [(0x000, 0x084), (0x100, 0x12C), (0x140, 0x148)]
VSEC_END = 0x340


def offsets(function):
    ranges = RANGES + ([(VSEC, VSEC_END)] if function == 0 else [])
    return [offset for start, end in ranges for offset in range(start, end, 4)]


def compare(where, offset, value, expected, mask=0xFFFFFFFF):
    if (value ^ expected) & mask:
        return [f"{where} {offset:03x}h reads {value:08x}, expected {expected:08x} under mask {mask:08x}"]
    return []


def messages(env, code, start, requester=None):
    """Messages with `code` that reached the host since `start` (a count
    per upstream partner), optionally from one requester ID."""
    found = []
    for path, name in enumerate(("UP0", "UP1")):
        for body in env.partners[name].received[start[path]:]:
            if body[0] & 0xB8 == 0x30 and body[7] == code:
                source = int.from_bytes(body[4:6], "big")
                if requester is None or source == requester:
                    found.append(source)
    return found


def mark(env):
    return [len(env.partners[name].received) for name in ("UP0", "UP1")]


async def wait_message(env, code, start, requester, limit=3000):
    await env.wait_for(lambda: messages(env, code, start, requester), limit,
                       f"message {code:#x} from {requester:#06x}")


def header_dwords(body):
    return [int.from_bytes(body[4 * index:4 * index + 4], "big") for index in range(4)]


async def header_log(env, function):
    return [await env.apb_read(function, AER_HEADER_LOG + 4 * index) for index in range(4)]


async def clear_slot_status(env, dsp, bits):
    """Clear Slot Status bits through the upper bytes alone, because any
    write with byte 0 or 1 enabled is a new command."""
    await env.rc.config_write(dsp, SLOTCTL + 2, (bits >> 16).to_bytes(2, "little"))


async def apb_access(env, write, address, data=0, strobe=0xF, limit=400):
    """One APB transfer driven by hand, for the PSLVERR that the APB
    master does not return. Inputs change after a rising edge, and the
    outputs are sampled at the falling edge before the edge that ends the
    transfer."""
    dut = env.dut
    await RisingEdge(dut.pclk)
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = int(write)
    dut.paddr.value = address
    dut.pwdata.value = data
    dut.pstrb.value = strobe if write else 0
    await RisingEdge(dut.pclk)
    dut.penable.value = 1
    for _ in range(limit):
        await FallingEdge(dut.pclk)
        if read_int(dut.pready):
            error, value = read_int(dut.pslverr), read_int(dut.prdata)
            await RisingEdge(dut.pclk)
            # the APB master leaves pwrite as it finds it for a read
            dut.psel.value = 0
            dut.penable.value = 0
            dut.pwrite.value = 0
            dut.pstrb.value = 0
            return error, value
    raise AssertionError(f"APB access to {address:#x} got no pready")


def dsp_requester(slot):
    return 2 << 8 | slot << 3


def usp_requester():
    return 1 << 8


@cocotb.test(skip=REFERENCE)
async def config_register_map(dut):
    """Every register of every function reads its reset value over APB,
    APB errors and the read-only space behave as specified, and after
    enumeration configuration reads return what APB reads."""
    env = SwitchEnv(dut, "config_register_map", modules=[0, 1])
    await env.start()
    await env.links_active(["UP0", "UP1"])
    table = register_map(env.slots)
    problems = []
    for function in range(1 + env.slots):
        for offset in offsets(function):
            value = await env.apb_read(function, offset)
            problems += compare(f"APB function {function}", offset, value, table[function].get(offset, 0),
                                ~volatile(function, offset) & 0xFFFFFFFF)
    assert not problems, "reset values:\n  " + "\n  ".join(problems[:30])

    # function index above NUM_SLOTS and writes outside the VSEC
    error, _ = await apb_access(env, True, 1 << 12 | 0x03C, 0x5A)
    assert error, "APB write outside the VSEC ended without PSLVERR"
    assert await env.apb_read(1, 0x03C) == table[1][0x03C], "an APB write outside the VSEC changed Interrupt Line"
    error, _ = await apb_access(env, True, 0x000, 0x12345678)
    assert error, "APB write to the Vendor ID ended without PSLVERR"
    error, value = await apb_access(env, False, (1 + env.slots) << 12 | 0x000)
    assert error, f"APB read of function {1 + env.slots} ended without PSLVERR, data {value:#x}"
    error, value = await apb_access(env, False, VSEC_SLOT_CTL)
    assert not error and value == 0xF, f"APB read of SLOT_CTL[0]: error {error}, data {value:#x}"

    await env.release_slots([0, 1])
    await env.set_mode()
    await env.links_active()
    await with_timeout(enumerate_and_enable(env), 400, "us")
    targets = [(0, env.rc_usp_id()), (1, env.rc_dsp_id(0)), (2, env.rc_dsp_id(1)), (3, env.rc_dsp_id(2))]
    for function, target in targets:
        for offset in offsets(function):
            if offset >= VSEC + 0x080:
                break
            through_config = await env.rc.config_read_dword(target, offset)
            through_apb = await env.apb_read(function, offset)
            mask = ~volatile(function, offset) & 0xFFFFFFFF
            problems += compare(f"config function {function}", offset, through_config, through_apb, mask)
            expected = table[function].get(offset)
            if expected is not None and offset in (0x000, 0x008, 0x034, 0x040, 0x048, 0x04C, 0x054, 0x100,
                                                   0x140, 0x144, VSEC, VSEC + 0x004):
                problems += compare(f"config function {function}", offset, through_config, expected)
            if function == 0 and offset == 0x058:
                problems += compare("config function 0", offset, through_config, 0, DLL_LINK_ACTIVE)
    assert not problems, "configuration reads:\n  " + "\n  ".join(problems[:30])

    # the upstream bridge uses the bus and device of the last Type 0 write
    status = await env.rc.config_read_dword(env.rc_usp_id(), 0x018)
    assert status & 0xFFFFFF == await env.apb_read(0, 0x018) & 0xFFFFFF
    await env.drain()
    env.check()


@cocotb.test(skip=REFERENCE)
async def config_payload_size_and_errors(dut):
    """Max Payload Size in Device Control sets what the switch accepts:
    a value above 512 bytes leaves the field unchanged, and a host write
    above the upstream bridge's size is malformed, logged with its header
    in the upstream bridge and reported with ERR_FATAL from its ID."""
    env = await bring_up(dut, "config_payload_size_and_errors", modules=[0, 1])
    usp = env.rc_usp_id()
    control = await env.rc.config_read_dword(usp, DEVCTL)
    await env.rc.config_write_dword(usp, DEVCTL, control & ~(7 << 5) | 5 << 5)
    value = await env.rc.config_read_dword(usp, DEVCTL)
    assert value & 0xFFFF == control & 0xFFFF, f"Device Control {value:#x} after writing MPS 5"

    await env.rc.config_write_dword(usp, DEVCTL, control & ~(7 << 5) | REPORT_ALL)
    # enumeration probes left Unsupported Requests in the log
    await env.rc.config_write_dword(usp, AER_UNC_STATUS, 0xFFFFFFFF)
    data = env.rng.randbytes(128)
    await with_timeout(bar(env, 0).write(0x80, data), 50, "us")
    assert await with_timeout(bar(env, 0).read(0x80, 128), 50, "us") == data

    start = mark(env)
    oversized = make_mem_write(bar_address(env, 0) + 0x400, bytes(range(256)), 0x0000, 0x11).raw
    env.partners["UP0"].send(oversized)
    await wait_message(env, ERR_FATAL, start, usp_requester())
    status = await env.apb_read(0, AER_UNC_STATUS)
    assert status & UNC_MALFORMED, f"Uncorrectable Status {status:#x} after a write above Max Payload Size"
    pointer = await env.apb_read(0, AER_CONTROL) & 0x1F
    assert pointer == 18, f"First Error Pointer {pointer} after a Malformed TLP"
    logged = await header_log(env, 0)
    assert logged == header_dwords(oversized), f"header log {[hex(word) for word in logged]}"
    assert not messages(env, ERR_NONFATAL, start) and not messages(env, ERR_COR, start)
    device_status = await env.rc.config_read_dword(usp, DEVCTL) >> 16
    assert device_status & 0x4, f"Device Status {device_status:#x}: fatal error not detected"

    # the write was dropped, and a write within the size still passes
    assert await with_timeout(bar(env, 0).read(0x400, 4), 50, "us") != bytes(range(4))
    await with_timeout(bar(env, 0).write(0x400, data), 50, "us")
    assert await with_timeout(bar(env, 0).read(0x400, 128), 50, "us") == data
    await env.rc.config_write_dword(usp, AER_UNC_STATUS, UNC_MALFORMED)
    assert not await env.rc.config_read_dword(usp, AER_UNC_STATUS) & UNC_MALFORMED
    await env.drain()
    env.check()


@cocotb.test(skip=REFERENCE)
async def config_link_control(dut):
    """Link Disable takes a slot's link down without containing it or
    raising Surprise Down, requests to it get Unsupported Request, and
    clearing it brings the link back. Retrain Link pulses retrain_req."""
    env = await bring_up(dut, "config_link_control", modules=[0, 1, 2])
    dsp = env.rc_dsp_id(2)
    control = await env.rc.config_read_dword(dsp, LINKCTL)
    status = control >> 16
    assert status & 1 << 13 and status & 0xF == 4 and status >> 4 & 0x3F == 8, f"Link Status {status:#x}"
    start = mark(env)

    retrains = [0]

    async def count_retrains():
        while True:
            await RisingEdge(dut.clk)
            retrains[0] += env.ds.read("retrain_req") >> 2 & 1

    monitor = cocotb.start_soon(count_retrains())
    await env.rc.config_write_dword(dsp, LINKCTL, control & 0xFFFF | RETRAIN_LINK)
    await env.cycles(100)
    monitor.cancel()
    retrains = retrains[0]
    assert retrains == 1, f"Retrain Link gave {retrains} cycles of retrain_req"
    assert not (await env.rc.config_read_dword(dsp, LINKCTL)) & RETRAIN_LINK, "Retrain Link reads back set"

    await env.rc.config_write_dword(dsp, LINKCTL, control & 0xFFFF | LINK_DISABLE)
    await env.wait_for(lambda: env.ds.read("link_disable") >> 2 & 1, 200, "ds_link_disable of slot 2")
    await env.wait_for(lambda: not env.partners["DS2"].link_up, 200, "slot 2 link down")
    await env.cycles(200)
    status = await env.rc.config_read_dword(dsp, LINKCTL) >> 16
    assert not status & 1 << 13, f"Link Status {status:#x} shows the link active while disabled"
    assert await memory_read_status(env, bar_address(env, 2)) == "UR"
    slot_status = await env.apb_read(0, VSEC_SLOT_STS + 4 * 2)
    assert not slot_status & SLOT_CONTAINED, f"SLOT_STS {slot_status:#x}: Link Disable contained the slot"
    aer = await env.apb_read(3, AER_UNC_STATUS)
    assert not aer & UNC_SURPRISE_DOWN, f"Uncorrectable Status {aer:#x}: Link Disable raised Surprise Down"

    await env.rc.config_write_dword(dsp, LINKCTL, control & 0xFFFF)
    await env.links_active(["DS2"], limit=20000)
    data = env.rng.randbytes(64)
    await with_timeout(bar(env, 2).write(0x100, data), 50, "us")
    assert await with_timeout(bar(env, 2).read(0x100, 64), 50, "us") == data
    assert not messages(env, ERR_FATAL, start) and not messages(env, ERR_NONFATAL, start)
    await env.drain()
    env.check()


@cocotb.test(skip=REFERENCE)
async def config_link_status_trained(dut):
    """A slot whose link trains at 5 GT/s x4 shows that speed and width in
    its bridge's Link Status, read by the host, while the other slots and
    the upstream bridge show 16 GT/s at their full width."""
    env = await bring_up(dut, "config_link_status_trained", modules=[0, 1])
    dsp = env.rc_dsp_id(1)
    control = await env.rc.config_read_dword(dsp, LINKCTL) & 0xFFFF
    await env.rc.config_write_dword(dsp, LINKCTL, control | LINK_DISABLE)
    await env.wait_for(lambda: not env.partners["DS1"].link_up, 200, "slot 1 link down")
    env.macs["DS1"].link_speed = 2
    env.macs["DS1"].link_width = 4
    await env.rc.config_write_dword(dsp, LINKCTL, control)
    await env.links_active(["DS1"], limit=20000)

    expected = {
        "DS1": (dsp, 2, 4),
        "DS0": (env.rc_dsp_id(0), 4, 8),
        "USP": (env.rc_usp_id(), 4, 16),
    }
    for name, (function, speed, width) in expected.items():
        status = await env.rc.config_read_dword(function, LINKCTL) >> 16
        assert status & 0xF == speed and status >> 4 & 0x3F == width, \
            f"{name}: Link Status {status:#06x}, expected speed {speed} and width x{width}"
    data = env.rng.randbytes(64)
    await with_timeout(bar(env, 1).write(0x100, data), 50, "us")
    assert await with_timeout(bar(env, 1).read(0x100, 64), 50, "us") == data
    await env.drain()
    env.check()


@cocotb.test(skip=REFERENCE)
async def perst_release_delay(dut):
    """PERST# of a slot is released PERST_CYCLES cycles after its power
    comes on, the value that the build gives the top level."""
    assert PERST_CYCLES > 0, "CS_PERST_CYCLES does not give the build's PERST_CYCLES"
    env = await bring_up(dut, "perst_release_delay", modules=[0, 1])
    slot = 3
    dsp = env.rc_dsp_id(slot)

    def field(name):
        return env.ds.read(name) >> slot & 1

    control = INDICATOR_OFF << ATTN_SHIFT | INDICATOR_ON << PWR_IND_SHIFT
    await env.rc.config_write_dword(dsp, SLOTCTL, control | PWR_OFF)
    await env.wait_for(lambda: not field("pwr_en") and not field("perst_n"), 200, "slot power off")
    await env.cycles(100)
    rises = {}

    async def watch():
        while len(rises) < 2:
            await RisingEdge(dut.clk)
            for name in ("pwr_en", "perst_n"):
                if name not in rises and field(name):
                    rises[name] = env.cycle

    watcher = cocotb.start_soon(watch())
    await env.rc.config_write_dword(dsp, SLOTCTL, control)
    await with_timeout(watcher, PERST_CYCLES * 3 + 5000, "ns")
    delay = rises["perst_n"] - rises["pwr_en"]
    assert delay == PERST_CYCLES, f"PERST# released {delay} cycles after power on, not {PERST_CYCLES}"
    await env.drain()
    env.check()


@cocotb.test(skip=REFERENCE)
async def config_slot_control(dut):
    """Slot Control of an empty slot drives power, PERST# and the
    indicators, completes each command, and with its enables raises the
    bridge's hot-plug interrupt as INTx messages from the upstream bridge;
    the attention button and a presence change set their status bits."""
    env = await bring_up(dut, "config_slot_control", modules=[0, 1, 2])
    slot = 3
    dsp = env.rc_dsp_id(slot)
    command = await env.rc.config_read_dword(dsp, CMD)
    await env.rc.config_write_dword(dsp, CMD, command & 0xFFFF & ~(1 << 10))

    def field(name, width=1):
        return env.ds.read(name) >> (width * slot) & ((1 << width) - 1)

    control = INDICATOR_ON << ATTN_SHIFT | INDICATOR_BLINK << PWR_IND_SHIFT | PWR_OFF
    await env.rc.config_write_dword(dsp, SLOTCTL, control)
    await env.cycles(20)
    assert field("attn_ind", 2) == INDICATOR_ON, f"ds_attn_ind {field('attn_ind', 2)}"
    assert field("pwr_ind", 2) == INDICATOR_BLINK, f"ds_pwr_ind {field('pwr_ind', 2)}"
    assert not field("pwr_en") and not field("perst_n"), "slot power on with Power Controller Control off"
    await env.cycles(200)
    status = await env.rc.config_read_dword(dsp, SLOTCTL)
    assert status & CC_STATUS, f"Slot Status {status >> 16:#x}: no Command Completed"
    await clear_slot_status(env, dsp, CC_STATUS)

    # power on: PERST# follows once power has been on
    control = INDICATOR_OFF << ATTN_SHIFT | INDICATOR_ON << PWR_IND_SHIFT
    await env.rc.config_write_dword(dsp, SLOTCTL, control)
    await env.wait_for(lambda: field("pwr_en"), 200, "slot power on")
    await env.wait_for(lambda: field("perst_n"), 2000, "PERST# released after power on")
    assert field("pwr_ind", 2) == INDICATOR_ON and field("attn_ind", 2) == INDICATOR_OFF
    await env.cycles(200)
    await clear_slot_status(env, dsp, CC_STATUS)

    # command completed interrupt: INTx pin slot mod 4 of the upstream bridge
    start = mark(env)
    enables = control | HP_INT_ENABLE | CC_ENABLE
    await env.rc.config_write_dword(dsp, SLOTCTL, enables)
    pin = slot % 4
    await wait_message(env, ASSERT_INTA + pin, start, usp_requester(), limit=2000)
    status = await env.rc.config_read_dword(dsp, CMD)
    assert status & INTERRUPT_STATUS, f"Status {status >> 16:#x}: no Interrupt Status"
    start = mark(env)
    await clear_slot_status(env, dsp, CC_STATUS)
    await wait_message(env, DEASSERT_INTA + pin, start, usp_requester(), limit=2000)

    # attention button and presence change
    await env.apb_write(0, VSEC_HP_DEBOUNCE, SHORT_DEBOUNCE)
    start = mark(env)
    await env.rc.config_write_dword(dsp, SLOTCTL, control | HP_INT_ENABLE | ABP_ENABLE)
    await env.cycles(200)
    await clear_slot_status(env, dsp, CC_STATUS)
    dut.ds_attn_button.value = 1 << slot
    await env.cycles(20)
    dut.ds_attn_button.value = 0
    await wait_message(env, ASSERT_INTA + pin, start, usp_requester(), limit=2000)
    status = await env.rc.config_read_dword(dsp, SLOTCTL)
    assert status & ABP_STATUS, f"Slot Status {status >> 16:#x}: no Attention Button Pressed"
    present = sum(1 << k for k in range(env.slots) if env.present[f"DS{k}"])
    dut.ds_present.value = present | 1 << slot
    await env.cycles(40)
    status = await env.rc.config_read_dword(dsp, SLOTCTL)
    assert status & PDC_STATUS and status & PRESENCE_STATE, f"Slot Status {status >> 16:#x} after insertion"
    slot_status = await env.apb_read(0, VSEC_SLOT_STS + 4 * slot)
    assert slot_status & SLOT_CONTAINED, f"SLOT_STS {slot_status:#x}: an inserted module is not contained"
    sp_status = await env.apb_read(0, VSEC_SP_STS)
    assert sp_status & HOTPLUG_EVENT, f"SP_STS {sp_status:#x}: no HOTPLUG event"
    dut.ds_present.value = present
    await env.drain()
    env.check()


@cocotb.test(skip=REFERENCE)
async def config_aer_messages(dut):
    """A slot's correctable, non-fatal and fatal errors are logged in its
    own bridge and reported upstream as ERR_COR, ERR_NONFATAL and
    ERR_FATAL from that bridge's ID; a masked error sends nothing and
    keeps the header log, and the severity register moves an error to
    ERR_FATAL."""
    env = await bring_up(dut, "config_aer_messages", modules=[0, 1])
    slot = 1
    function = 1 + slot
    dsp = env.rc_dsp_id(slot)
    usp = env.rc_usp_id()
    # the slot stays in service through every error
    await env.apb_write(0, VSEC_SLOT_CTL + 4 * slot, 0, 0x1)
    control = await env.rc.config_read_dword(usp, BRIDGE_CONTROL)
    await env.rc.config_write_dword(usp, BRIDGE_CONTROL, control | BRIDGE_SERR_ENABLE)
    device = await env.rc.config_read_dword(dsp, DEVCTL)
    await env.rc.config_write_dword(dsp, DEVCTL, device & 0xFFFF | REPORT_ALL)
    regions = HostRegions(env)
    address = regions.take("errors", 4096)
    partner = env.partners[f"DS{slot}"]
    requester = int(env.endpoints[slot][0].pcie_id)
    source = dsp_requester(slot)

    # correctable: one TLP from the slot with a bad LCRC, replayed by the module
    start = mark(env)
    hit = [0]

    def bad_lcrc(packet):
        if packet.is_tlp and hit[0] == 0:
            hit[0] = 1
            packet = packet.copy()
            packet.dwords[-1] ^= 1 << 3
        return [packet]

    env.macs[f"DS{slot}"].rx_faults.hook = bad_lcrc
    data = env.rng.randbytes(64)
    await with_timeout(env.endpoints[slot][0].mem_write(address, data), 50, "us")
    assert await with_timeout(env.endpoints[slot][0].mem_read(address, 64), 50, "us") == data
    env.macs[f"DS{slot}"].rx_faults.hook = None
    await wait_message(env, ERR_COR, start, source)
    status = await env.apb_read(function, AER_COR_STATUS)
    assert status & COR_BAD_TLP, f"Correctable Status {status:#x}: no Bad TLP"

    # non-fatal: a poisoned write, with its header logged
    start = mark(env)
    poisoned = bytearray(make_mem_write(address + 0x100, bytes(32), requester, 0x41).raw)
    poisoned[2] |= 0x40
    partner.send(bytes(poisoned))
    await wait_message(env, ERR_NONFATAL, start, source)
    status = await env.apb_read(function, AER_UNC_STATUS)
    assert status & UNC_POISONED, f"Uncorrectable Status {status:#x}: no Poisoned TLP Received"
    assert await header_log(env, function) == header_dwords(bytes(poisoned)), "header log of the poisoned write"
    assert await env.apb_read(function, AER_CONTROL) & 0x1F == 12, "First Error Pointer of the poisoned write"
    assert not messages(env, ERR_FATAL, start), "a non-fatal error sent ERR_FATAL"

    # masked: status set, no message, header log kept
    await env.rc.config_write_dword(dsp, AER_UNC_STATUS, UNC_POISONED)
    await env.rc.config_write_dword(dsp, AER_UNC_MASK, 0x00400000 | UNC_POISONED)
    start = mark(env)
    masked = bytearray(make_mem_write(address + 0x200, bytes(16), requester, 0x42).raw)
    masked[2] |= 0x40
    partner.send(bytes(masked))
    await env.cycles(1500)
    status = await env.apb_read(function, AER_UNC_STATUS)
    assert status & UNC_POISONED, f"Uncorrectable Status {status:#x}: a masked error sets no status"
    assert not messages(env, ERR_NONFATAL, start, source), "a masked error sent ERR_NONFATAL"
    assert await header_log(env, function) == header_dwords(bytes(poisoned)), "a masked error replaced the log"

    # severity: the poisoned error made fatal
    await env.rc.config_write_dword(dsp, AER_UNC_STATUS, UNC_POISONED)
    await env.rc.config_write_dword(dsp, AER_UNC_MASK, 0x00400000)
    await env.rc.config_write_dword(dsp, AER_UNC_SEVERITY, 0x00462030 | UNC_POISONED)
    start = mark(env)
    fatal = bytearray(make_mem_write(address + 0x300, bytes(16), requester, 0x43).raw)
    fatal[2] |= 0x40
    partner.send(bytes(fatal))
    await wait_message(env, ERR_FATAL, start, source)
    assert not messages(env, ERR_NONFATAL, start, source), "a fatal error also sent ERR_NONFATAL"
    assert await header_log(env, function) == header_dwords(bytes(fatal)), "header log of the fatal error"
    await env.drain()
    env.check()


@cocotb.test(skip=REFERENCE)
async def config_slot_error_forwarding(dut):
    """A module's ERR_COR, ERR_NONFATAL and ERR_FATAL under each setting of
    SERR# Enable in the Bridge Control of its slot's bridge and of the
    upstream bridge: the host receives them unchanged only under both, and
    the uncorrectable ones set Received System Error in the slot's bridge
    and, when that bridge forwards them, in the upstream bridge."""
    env = await bring_up(dut, "config_slot_error_forwarding", modules=[0])
    slot = 0
    dsp = env.rc_dsp_id(slot)
    usp = env.rc_usp_id()
    await env.apb_write(0, VSEC_SLOT_CTL + 4 * slot, 0, 0x1)
    partner = env.partners[f"DS{slot}"]
    requester = int(env.endpoints[slot][0].pcie_id)

    def message(code):
        return bytes([0x30, 0, 0, 0]) + (requester << 16 | code).to_bytes(4, "big") + bytes(8)

    async def received_system_error(function):
        return await env.rc.config_read_dword(function, SECONDARY_STATUS) >> 30 & 1

    for usp_serr in (0, 1):
        for dsp_serr in (0, 1):
            for function, enable in ((usp, usp_serr), (dsp, dsp_serr)):
                control = await env.rc.config_read_dword(function, BRIDGE_CONTROL) & ~BRIDGE_SERR_ENABLE
                await env.rc.config_write_dword(function, BRIDGE_CONTROL,
                                                control | (BRIDGE_SERR_ENABLE if enable else 0))
            for code in (ERR_COR, ERR_NONFATAL, ERR_FATAL):
                for function in (usp, dsp):
                    value = await env.rc.config_read_dword(function, SECONDARY_STATUS)
                    await env.rc.config_write_dword(function, SECONDARY_STATUS, value & 0xFFFF | 1 << 30)
                start = mark(env)
                partner.send(message(code))
                where = f"SERR# Enable {usp_serr} upstream, {dsp_serr} in the slot's bridge, code {code:#x}"
                if usp_serr and dsp_serr:
                    await wait_message(env, code, start, requester)
                else:
                    await env.cycles(1500)
                    assert not messages(env, code, start), f"{where}: forwarded"
                assert len(messages(env, code, start)) <= 1, f"{where}: forwarded twice"
                uncorrectable = code in (ERR_NONFATAL, ERR_FATAL)
                assert await received_system_error(dsp) == uncorrectable, \
                    f"{where}: Received System Error of the slot's bridge"
                assert await received_system_error(usp) == (uncorrectable and dsp_serr), \
                    f"{where}: Received System Error of the upstream bridge"
    await env.drain()
    env.check()


@cocotb.test(skip=REFERENCE)
async def config_apb_same_register(dut):
    """A configuration write and an APB write to one register at every
    relative timing over a window around coincidence: with disjoint byte
    enables both are applied whole, and with one byte in common the
    register holds one whole write or the other, never a mix."""
    env = await bring_up(dut, "config_apb_same_register", modules=[0])
    usp = env.rc_usp_id()
    problems = []
    outcomes = {}
    # SP_EN has implemented bits in two bytes; every value written stays
    # below its width
    for step in range(24):
        await env.apb_write(0, VSEC_SP_EN, 0)
        overlap = step % 2 == 1
        config_value = 0x0155 if overlap else 0x0055
        apb_value = 0x02AA
        config_bytes = config_value.to_bytes(4, "little")[:2 if overlap else 1]
        apb_strobe = 0x3 if overlap else 0x2
        config_task = cocotb.start_soon(env.rc.config_write(usp, VSEC_SP_EN, config_bytes))
        for _ in range(step // 2):
            await RisingEdge(dut.pclk)
        await env.apb_write(0, VSEC_SP_EN, apb_value, apb_strobe)
        await with_timeout(config_task, 50, "us")
        value = await env.apb_read(0, VSEC_SP_EN)
        if overlap:
            allowed = {config_value, apb_value}
        else:
            allowed = {config_value & 0xFF | apb_value & 0xFF00}
        outcomes[step] = value
        if value not in allowed:
            problems.append(f"step {step}: SP_EN {value:#x}, allowed {sorted(hex(item) for item in allowed)}")
    print(f"SP_EN outcomes by step {outcomes}")
    assert not problems, "\n  ".join(problems)
    await env.apb_write(0, VSEC_SP_EN, 0)
    await env.drain()
    env.check()
