import cocotb
from cocotb.triggers import RisingEdge, Timer

from unit.cfg.periph_env import INT_BUS, USP_BUS, Periph, SwitchModel, split

ABP, PFD, MRLSC, PDC, CC, MRLSS, PDS, DLLSC = 0, 1, 2, 3, 4, 5, 6, 8
ABPE, PFDE, MRLSCE, PDCE, CCIE, HPIE, PCC, DLLSCE = 0, 1, 2, 3, 4, 5, 10, 12
CMD_CYCLES = 16
PERST_CYCLES = 32
DEBOUNCE_CYCLES = 8
# synchronizer, debounce and edge register
SETTLE = DEBOUNCE_CYCLES + 6


async def setup(dut, seed):
    env = Periph(dut, seed)
    model = SwitchModel()
    env.set_status_inputs(model)
    await env.start()
    status, _, _ = await env.config(True, 0, 6, USP_BUS | INT_BUS << 8 | 0x1F << 16, 0x7)
    assert status == 0
    return env


async def slot_status(env, slot):
    status, data, _ = await env.config(False, slot + 1, 24)
    assert status == 0
    return data >> 16


async def slot_control(env, slot, value):
    status, _, _ = await env.config(True, slot + 1, 24, value, 0x3)
    assert status == 0


async def clear_status(env, slot, bits):
    status, _, _ = await env.config(True, slot + 1, 24, bits << 16, 0xC)
    assert status == 0


def bit(signal, index):
    return int(signal.value) >> index & 1


@cocotb.test()
async def sideband_events(dut):
    env = await setup(dut, 41)
    slot = 2
    assert await slot_status(env, slot) == 0

    dut.ds_present.value = 1 << slot
    await env.cycles(SETTLE)
    assert await slot_status(env, slot) == (1 << PDC | 1 << PDS)
    await clear_status(env, slot, 1 << PDC)
    assert await slot_status(env, slot) == 1 << PDS

    # button press and release set the pressed bit once
    dut.ds_attn_button.value = 1 << slot
    await env.cycles(SETTLE)
    dut.ds_attn_button.value = 0
    await env.cycles(SETTLE)
    assert await slot_status(env, slot) == (1 << ABP | 1 << PDS)

    # mrl opens: changed bit, state bit, and the slot loses power
    assert bit(dut.ds_pwr_en, slot) == 1
    dut.ds_mrl_open.value = 1 << slot
    await env.cycles(SETTLE)
    assert await slot_status(env, slot) == (1 << ABP | 1 << PDS | 1 << MRLSC | 1 << MRLSS)
    assert bit(dut.ds_pwr_en, slot) == 0 and bit(dut.ds_perst_n, slot) == 0

    dut.ds_pwr_fault.value = 1 << slot
    dut.dl_active.value = 1 << (slot + 2)
    await env.cycles(6)
    assert await slot_status(env, slot) & (1 << PFD | 1 << DLLSC) == (1 << PFD | 1 << DLLSC)
    await clear_status(env, slot, 0x11F)
    assert await slot_status(env, slot) == (1 << PDS | 1 << MRLSS)
    for other in range(8):
        if other != slot:
            assert await slot_status(env, other) == 0


@cocotb.test()
async def debounce_and_power_fault(dut):
    env = await setup(dut, 45)
    slot = 3
    changes = []

    async def watch():
        last = int(dut.hp_slot_present.value)
        while True:
            await RisingEdge(dut.clk)
            now = int(dut.hp_slot_present.value)
            if now != last:
                changes.append(now)
                last = now

    watcher = cocotb.start_soon(watch())

    # a contact that bounces for less than the debounce time changes nothing
    for width in (1, 3, DEBOUNCE_CYCLES - 1, 2):
        dut.ds_present.value = 1 << slot
        await env.cycles(width)
        dut.ds_present.value = 0
        await env.cycles(2)
    await env.cycles(SETTLE)
    assert changes == [] and await slot_status(env, slot) == 0

    # bounces, then a firm insertion: one change, one Presence Detect Changed
    for width in (2, 5, 1):
        dut.ds_present.value = 1 << slot
        await env.cycles(width)
        dut.ds_present.value = 0
        await env.cycles(1)
    dut.ds_present.value = 1 << slot
    await env.cycles(SETTLE)
    assert changes == [1 << slot]
    assert await slot_status(env, slot) == (1 << PDC | 1 << PDS)
    await clear_status(env, slot, 1 << PDC)
    watcher.cancel()

    # a power fault removes power although Power Controller Control says on
    await env.cycles(PERST_CYCLES + 4)
    assert bit(dut.ds_pwr_en, slot) == 1 and bit(dut.ds_perst_n, slot) == 1
    dut.ds_pwr_fault.value = 1 << slot
    await env.cycles(6)
    assert bit(dut.ds_pwr_en, slot) == 0 and bit(dut.ds_perst_n, slot) == 0
    dut.ds_pwr_fault.value = 0
    await env.cycles(8)
    assert await slot_status(env, slot) == (1 << PFD | 1 << PDS)
    status, control, _ = await env.config(False, slot + 1, 24)
    assert control >> PCC & 1 == 0, "Power Controller Control changed by the fault"
    assert bit(dut.ds_pwr_en, slot) == 0

    # power returns after software writes off, then on
    await slot_control(env, slot, 1 << PCC | 0x3C0)
    await env.cycles(4)
    assert bit(dut.ds_pwr_en, slot) == 0
    await slot_control(env, slot, 0x3C0)
    await env.cycles(4)
    assert bit(dut.ds_pwr_en, slot) == 1
    await env.cycles(PERST_CYCLES + 4)
    assert bit(dut.ds_perst_n, slot) == 1

    # a fault still present keeps power off after the on command
    dut.ds_pwr_fault.value = 1 << slot
    await env.cycles(6)
    await slot_control(env, slot, 1 << PCC | 0x3C0)
    await slot_control(env, slot, 0x3C0)
    await env.cycles(4)
    assert bit(dut.ds_pwr_en, slot) == 0
    dut.ds_pwr_fault.value = 0


@cocotb.test()
async def power_and_indicators(dut):
    env = await setup(dut, 42)
    slot = 5
    await env.cycles(PERST_CYCLES + 4)
    assert bit(dut.ds_pwr_en, slot) == 1 and bit(dut.ds_perst_n, slot) == 1
    assert (int(dut.ds_attn_ind.value) >> (2 * slot)) & 3 == 3

    # power off, then on: perst# follows after the delay
    await slot_control(env, slot, 1 << PCC | 0b01 << 6 | 0b10 << 8)
    await env.cycles(2)
    assert bit(dut.ds_pwr_en, slot) == 0 and bit(dut.ds_perst_n, slot) == 0
    assert (int(dut.ds_attn_ind.value) >> (2 * slot)) & 3 == 0b01
    assert (int(dut.ds_pwr_ind.value) >> (2 * slot)) & 3 == 0b10
    await env.cycles(CMD_CYCLES + 2)
    assert await slot_status(env, slot) == 1 << CC
    await clear_status(env, slot, 1 << CC)

    await slot_control(env, slot, 0b11 << 6 | 0b01 << 8)
    await env.cycles(2)
    assert bit(dut.ds_pwr_en, slot) == 1 and bit(dut.ds_perst_n, slot) == 0
    await env.cycles(PERST_CYCLES + 2)
    assert bit(dut.ds_perst_n, slot) == 1


@cocotb.test()
async def hotplug_interrupt(dut):
    env = await setup(dut, 43)
    slot = 6
    env.messages.clear()
    # the other enables have no event behind them, so no interrupt yet
    await slot_control(env, slot, 1 << HPIE | 1 << PDCE | 1 << ABPE | 1 << PFDE | 1 << MRLSCE | 0x3C0)
    await env.cycles(CMD_CYCLES + 4)
    assert env.messages == []

    dut.ds_present.value = 1 << slot
    await env.cycles(SETTLE + 6)
    codes = [split(m)[1] & 0xFF for m in env.messages]
    assert codes == [0x20 + slot % 4], f"messages {codes}"
    status, data, _ = await env.config(False, slot + 1, 1)
    assert data >> 19 & 1 == 1

    # interrupt disable in the command register drops the wire
    status, _, _ = await env.config(True, slot + 1, 1, 1 << 10, 0x3)
    await env.cycles(8)
    assert [split(m)[1] & 0xFF for m in env.messages][-1] == 0x24 + slot % 4
    status, _, _ = await env.config(True, slot + 1, 1, 0, 0x3)
    await env.cycles(8)
    await clear_status(env, slot, 1 << PDC)
    await env.cycles(8)
    codes = [split(m)[1] & 0xFF for m in env.messages]
    assert codes[-2:] == [0x20 + slot % 4, 0x24 + slot % 4]


@cocotb.test()
async def reset_with_sideband(dut):
    env = await setup(dut, 44)
    dut.ds_present.value = 0b1010_0101
    await env.cycles(2)
    dut.rst_n.value = 0
    await Timer(10, unit="ns")
    dut.ds_mrl_open.value = 0b0000_0001
    dut.ds_pwr_fault.value = 0b0000_0100
    dut.rst_n.value = 1

    # an open mrl or a fault found at reset never lets power on
    for _ in range(8):
        await RisingEdge(dut.clk)
        assert int(dut.ds_pwr_en.value) & 0b0000_0101 == 0, "slot powered before its inputs settled"
    status, _, _ = await env.config(True, 0, 6, USP_BUS | INT_BUS << 8 | 0x1F << 16, 0x7)

    # values present at reset release are the starting state, not events
    for slot in range(8):
        want = (0b1010_0101 >> slot & 1) << PDS | (slot == 0) << MRLSS
        assert await slot_status(env, slot) == want
    assert bit(dut.ds_pwr_en, 0) == 0 and bit(dut.ds_pwr_en, 1) == 1 and bit(dut.ds_pwr_en, 2) == 0
    dut.ds_pwr_fault.value = 0
