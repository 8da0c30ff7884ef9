import logging
import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotbext.apb import Apb4Bus, ApbMaster
from cocotbext.pcie.core import Device, MemoryEndpoint, RootComplex, Switch
from cocotbext.pcie.core.pci import PciBus
from cocotbext.pcie.core.utils import PcieId

from common.pcie_link import GEN4_RATE_DW, Beat
from common.pcie_partner import PartnerDll
from model.config import VSEC, VSEC_AFFINITY, VSEC_MODE, VSEC_SLOT_CTL
from model.switch import SwitchModel
from model.trace import TraceWriter, read_trace, run_trace
from top.adapter import PartnerPort, Sink, TracedMac, attach_device, attach_root_port, attach_switch
from top.checkers import Invariants
from top.cover import Coverage, export

CLOCK_NS = 2.5
PCLOCK_NS = 7.3
UP_DW, UP_SEG = 32, 8
DS_DW, DS_SEG = 16, 4
VSEC_CT_EN = VSEC + 0x018
SLOT_RELEASE = 1 << 8

def read_int(handle):
    """Value of a signal as an unsigned integer, X and Z read as 0. Reads the
    simulator's bit string directly, which is much cheaper than a LogicArray."""
    text = handle._handle.get_signal_val_binstr()
    try:
        return int(text, 2)
    except ValueError:
        return int(text.translate(XZ_AS_ZERO), 2)


XZ_AS_ZERO = str.maketrans("xXzZuUwWlLhH-", "0000000000010")


def release_live_tag(function, tag):
    if function.tag_active[tag]:
        function.tag_active[tag] = False
        function.tag_release.set()


class Group:
    """One packed MAC port group of cs_switch (up_* or ds_*)."""

    def __init__(self, dut, prefix, count, width, segments):
        self.dut = dut
        self.prefix = prefix
        self.count = count
        self.width = width
        self.segments = segments
        self.handles = {}
        self.last = {}

    def signal(self, name):
        handle = self.handles.get(name)
        if handle is None:
            handle = self.handles[name] = getattr(self.dut, f"{self.prefix}_{name}")
        return handle

    def drive(self, name, value):
        if self.last.get(name) != value:
            self.signal(name).value = value
            self.last[name] = value

    def read(self, name):
        return read_int(self.signal(name))

    def drive_rx(self, beats, errors):
        valid = data = dw_valid = sop = dllp = eop = edb = err = 0
        width, segments = self.width, self.segments
        for index, beat in enumerate(beats):
            if beat is not None:
                valid |= 1 << index
                data |= beat.data << (32 * width * index)
                dw_valid |= beat.dw_valid << (width * index)
                sop |= beat.sop << (segments * index)
                dllp |= beat.dllp << (segments * index)
                eop |= beat.eop << (width * index)
                edb |= beat.edb << (width * index)
            err |= errors[index] << index
        self.drive("rx_valid", valid)
        self.drive("rx_err", err)
        if valid or self.last.get("rx_dw_valid"):
            # the other fields only matter under valid, so an idle group is
            # left as it was after one cleared beat
            self.drive("rx_data", data)
            self.drive("rx_dw_valid", dw_valid)
            self.drive("rx_sop", sop)
            self.drive("rx_dllp", dllp)
            self.drive("rx_eop", eop)
            self.drive("rx_edb", edb)

    def sample_tx(self):
        valid = self.read("tx_valid")
        beats = [None] * self.count
        if not valid:
            return beats
        width, segments = self.width, self.segments
        data = self.read("tx_data")
        dw_valid = self.read("tx_dw_valid")
        sop = self.read("tx_sop")
        dllp = self.read("tx_dllp")
        eop = self.read("tx_eop")
        edb = self.read("tx_edb")
        data_mask = (1 << (32 * width)) - 1
        dw_mask = (1 << width) - 1
        seg_mask = (1 << segments) - 1
        for index in range(self.count):
            if valid >> index & 1:
                beats[index] = Beat(width, data >> (32 * width * index) & data_mask,
                                    dw_valid >> (width * index) & dw_mask, sop >> (segments * index) & seg_mask,
                                    dllp >> (segments * index) & seg_mask, eop >> (width * index) & dw_mask,
                                    edb >> (width * index) & dw_mask)
        return beats


def device_zero_only():
    """Let enumeration probe only Device 0 below a Downstream Port, as host
    software does, because no other device can exist there without ARI. The
    probes of Devices 1 to 31 of every empty slot made up about a quarter of
    a test's cycles."""
    if getattr(PciBus, "device_zero_only", False):
        return
    scan = PciBus.scan

    async def scan_device_zero_only(bus, *args, **kwargs):
        rc = bus.rc
        if bus.only_one_child() and not getattr(rc, "probe_all", False):
            read = rc.config_read_dword

            async def read_device_zero(dev, addr, *read_args, **read_kwargs):
                if dev.bus == bus.bus_num and dev.device != 0 and addr == 0x000:
                    return 0xFFFFFFFF
                return await read(dev, addr, *read_args, **read_kwargs)

            rc.config_read_dword = read_device_zero
            try:
                return await scan(bus, *args, **kwargs)
            finally:
                rc.config_read_dword = read
        return await scan(bus, *args, **kwargs)

    PciBus.scan = scan_device_zero_only
    PciBus.device_zero_only = True


class SwitchEnv:
    """cs_switch with a MAC model and partner data link layer on every port,
    the dual-path host on UP0 and UP1, endpoint modules in the slots, the
    service processor on APB, the model as scoreboard and the invariant
    checkers, all fed by one stream of port events."""

    def __init__(self, dut, name, seed=1, slots=None, modules=None, host_credits=None,
                 slot_credits=None, late_release=None, tx_rate="link", rx_gap_rate=0.0):
        logging.getLogger("cocotb.pcie").setLevel(logging.ERROR)
        device_zero_only()
        self.dut = dut
        self.name = name
        self.seed = seed
        self.rng = random.Random(seed)
        self.slots = slots or int(os.environ.get("CS_NUM_SLOTS", "8"))
        self.cycle = 0
        self.in_reset = True
        self.trace_dir = Path(os.environ.get("CS_TRACE_DIR", "."))
        self.model = SwitchModel(self.slots)
        self.trace = TraceWriter(self.trace_dir / f"trace_{name}.jsonl", slots=self.slots, model=self.model,
                                 test=name)
        self.invariants = Invariants()
        self.coverage = Coverage(self.model)
        self.sink = Sink(self.trace, self.invariants, self.coverage)

        self.port_names = ["UP0", "UP1"] + [f"DS{k}" for k in range(self.slots)]
        self.partners = {}
        self.macs = {}
        for name_ in self.port_names:
            upstream = name_.startswith("UP")
            credits = (host_credits if upstream else slot_credits) or ((32, 512), (32, 64), (0, 0))
            partner = PartnerDll(name_, credits=credits, ack_latency=100, replay_timeout=1500,
                                 fc_update_period=2000, auto_release=upstream or late_release is None)
            self.partners[name_] = partner
            self.macs[name_] = TracedMac(name_, UP_DW if upstream else DS_DW, partner, sink=self.sink,
                                         seed=seed * 31 + len(self.macs), tx_rate=tx_rate,
                                         rx_gap_rate=rx_gap_rate)
        self.late_release = late_release
        self.up = Group(dut, "up", 2, UP_DW, UP_SEG)
        self.ds = Group(dut, "ds", self.slots, DS_DW, DS_SEG)
        self.present = {name_: name_.startswith("UP") for name_ in self.port_names}
        self.ready = {name_: 0 for name_ in self.port_names}
        self.busy = {}
        self.rx_override = {}
        self.hot_reset = {name_: False for name_ in self.port_names}

        self.host_path = 0
        self.ports = [None]
        self.new_host()
        self.endpoints = {}
        self.peer_switch = None
        for slot in (modules if modules is not None else range(self.slots)):
            self.add_module(slot, switch=(slot == self.slots - 1 and modules is None))
        self.apb = None

    # modules

    def new_host(self):
        """A fresh root complex on the two upstream partners. A core reset
        loses everything the host had enumerated, so the host starts over."""
        first = getattr(self, "rc", None) is None
        self.rc = RootComplex()
        self.rc.max_payload_size = 2
        if not first:
            # host memory outlives a switch reset, so the new host's regions
            # are placed above everything the old one handed out
            self.rc.alloc_region(16 << 20)
        self.host_port = PartnerPort([self.partners["UP0"], self.partners["UP1"]], choose=self._host_choice)
        # what the old host received stays with it
        self.host_port.taken = [len(self.partners[name_].received) for name_ in ("UP0", "UP1")]
        attach_root_port(self.rc, self.host_port)
        self.ports[0] = self.host_port

    def _host_choice(self, tlp, partners):
        order = [partners[self.host_path], partners[1 - self.host_path]]
        if tlp.is_completion():
            # each root port completes the requests it received
            arrival = self._request_path(tlp, partners)
            if arrival is not None and arrival.link_up:
                order = [arrival] + [partner for partner in order if partner is not arrival]
        for partner in order:
            if partner.link_up:
                return partner
        return order[0]

    @staticmethod
    def _request_path(completion, partners, depth=4000):
        key = (int(completion.requester_id) >> 8 & 0xFF, int(completion.requester_id) & 0xFF, completion.tag & 0xFF)
        nearest, chosen = depth, None
        for partner in partners:
            received = partner.received
            for position in range(len(received) - 1, max(-1, len(received) - 1 - depth), -1):
                body = received[position]
                posted = body[0] & 0x40 and body[0] & 0x1F == 0
                if posted or body[0] & 0x1F in (0x0A, 0x0B) or body[0] & 0x18 == 0x10:
                    continue
                if (body[4], body[5], body[6]) == key:
                    # the newest request with the key wins, measured from the end of each list
                    if len(received) - position < nearest:
                        nearest, chosen = len(received) - position, partner
                    break
        return chosen

    def add_module(self, slot, switch=False):
        port = PartnerPort([self.partners[f"DS{slot}"]])
        if switch:
            peer = Switch()
            attach_switch(peer, port)
            endpoints = []
            for _ in range(2):
                endpoint = MemoryEndpoint()
                endpoint.add_mem_region(64 * 1024)
                device = Device(endpoint)
                peer.make_port().connect(device)
                endpoints.append(endpoint)
            self.peer_switch = peer
        else:
            endpoint = MemoryEndpoint()
            endpoint.add_mem_region(64 * 1024)
            attach_device(Device(endpoint), port)
            endpoints = [endpoint]
        self.endpoints[slot] = endpoints
        self.ports.append(port)
        self.present[f"DS{slot}"] = True

    # clocks, reset, service processor

    async def start(self, reset_cycles=16):
        dut = self.dut
        # both resets are driven high and then low before the first clock
        # edge. A reset that starts low in the random initial state has no
        # falling edge, so the flops would keep their random values until the
        # first clock edge.
        dut.rst_n.value = 1
        dut.presetn.value = 1
        await Timer(100, "ps")
        dut.rst_n.value = 0
        dut.presetn.value = 0
        await Timer(900, "ps")
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        cocotb.start_soon(Clock(dut.pclk, PCLOCK_NS, unit="ns").start(start_high=False))
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = 0
        dut.pwdata.value = 0
        dut.pstrb.value = 0
        dut.up_hot_reset.value = 0
        dut.ds_present.value = sum(1 << k for k in range(self.slots) if self.present[f"DS{k}"])
        dut.ds_attn_button.value = 0
        dut.ds_mrl_open.value = 0
        dut.ds_pwr_fault.value = 0
        self.up.drive("tx_ready", 0)
        self.ds.drive("tx_ready", 0)
        self.up.drive("link_up", 0)
        self.ds.drive("link_up", 0)
        self.up.drive("link_retrain", 0)
        self.ds.drive("link_retrain", 0)
        self.up.drive("link_speed", 0)
        self.ds.drive("link_speed", 0)
        self.up.drive("link_width", 0)
        self.ds.drive("link_width", 0)
        self.up.drive_rx([None] * 2, [0] * 2)
        self.ds.drive_rx([None] * self.slots, [0] * self.slots)
        cocotb.start_soon(self._run())
        if self.late_release is not None:
            from top.traffic import release_credits
            cocotb.start_soon(release_credits(self, self.port_names[2:], self.late_release))
        await self.cycles(reset_cycles)
        dut.rst_n.value = 1
        dut.presetn.value = 1
        self.in_reset = False
        self.apb = ApbMaster(Apb4Bus.from_entity(dut), dut.pclk)
        self.apb.return_int = True
        await self.cycles(8)

    def _enter_reset(self):
        self.dut.rst_n.value = 0
        self.in_reset = True
        self.trace.reset(self.cycle)
        self.invariants.reset(self.cycle)
        for name_ in self.port_names:
            self.macs[name_].set_link(False)
            self.partners[name_].upper.clear()
        for function in self._functions():
            for queue in function.rx_cpl_queues:
                while not queue.empty():
                    queue.get_nowait()
            function.tag_active = [False] * len(function.tag_active)
            # a request whose completion arrived in the reset cycle wakes to
            # an empty queue and still frees its tag, which is cleared already
            function.release_tag = lambda tag, function=function: release_live_tag(function, tag)

    def _leave_reset(self):
        self.dut.rst_n.value = 1
        self.in_reset = False

    def _functions(self):
        functions = [self.rc]
        for endpoints in self.endpoints.values():
            functions.extend(endpoints)
        return functions

    async def reset(self, cycles=16):
        """Core reset in the middle of whatever runs. Requests in flight
        are lost, so the host and the modules forget them."""
        self._enter_reset()
        await self.cycles(cycles)
        self._leave_reset()

    async def apb_write(self, function, offset, value, strobe=0xF):
        await self.apb.write(function << 12 | offset, value, strobe)
        self.trace.cfg_write(self.cycle, function, offset, value, strobe)

    async def apb_read(self, function, offset):
        return await self.apb.read(function << 12 | offset)

    async def release_slots(self, slots=None):
        for slot in (range(self.slots) if slots is None else slots):
            await self.apb_write(0, VSEC_SLOT_CTL + 4 * slot, SLOT_RELEASE, 0x2)

    async def set_mode(self, active_active=False, affinity=0, active_path=0, directed=False):
        mode = int(active_active) | int(directed) << 1 | active_path << 2
        await self.apb_write(0, VSEC_AFFINITY, affinity)
        await self.apb_write(0, VSEC_MODE, mode)

    async def set_cut_through(self, mask):
        await self.apb_write(0, VSEC_CT_EN, mask)

    # the clock loop

    def _port_signal(self, group, name, index):
        return group.read(name) >> index & 1

    async def _run(self):
        edge = RisingEdge(self.dut.clk)
        macs = [self.macs[name_] for name_ in self.port_names]
        ports = self.ports
        while True:
            await edge
            self.cycle += 1
            cycle = self.cycle
            for mac in macs:
                mac.now = cycle
            self._sample_tx()
            self._links()
            self._drive_rx()
            for mac in macs:
                mac.tick()
            for port in ports:
                port.pump()

    def _groups(self):
        return ((self.up, self.port_names[:2]), (self.ds, self.port_names[2:]))

    def _sample_tx(self):
        busy = self.busy
        for group, names in self._groups():
            beats = group.sample_tx() if not self.in_reset else [None] * group.count
            ready_bits = 0
            for index, name_ in enumerate(names):
                mac = self.macs[name_]
                beat = beats[index]
                ready = self.ready[name_]
                if busy and name_ in busy:
                    busy[name_][0] += ready
                    busy[name_][1] += int(ready and beat is not None)
                if beat is None and mac.unpacker.open is None:
                    # nothing on the stream: only the link credit moves
                    if mac.tx_rate is not None:
                        mac.tx_credit = min(mac.tx_credit + mac.tx_rate, 2.0 * mac.width)
                else:
                    mac.tx_sample(beat is not None, ready, beat)
                ready = self.ready[name_] = mac.tx_ready()
                ready_bits |= ready << index
            group.drive("tx_ready", ready_bits)

    def _links(self):
        if self.in_reset:
            return
        slot_reset = self.ds.read("hot_reset")
        for index, name_ in enumerate(self.port_names[2:]):
            held = bool(slot_reset >> index & 1)
            if held != self.hot_reset[name_]:
                self.hot_reset[name_] = held
                self.trace.write({"ev": "note", "cycle": self.cycle, "port": name_, "hot_reset": held})
        for group, names in self._groups():
            disable = group.read("link_disable")
            retrain = group.read("retrain_req")
            link_bits = 0
            retrain_bits = 0
            speed_bits = 0
            width_bits = 0
            for index, name_ in enumerate(names):
                mac = self.macs[name_]
                speed_bits |= mac.link_speed << 4 * index
                width_bits |= mac.link_width << 6 * index
                wanted = self.present[name_] and not disable >> index & 1 and not self.hot_reset[name_]
                if wanted != mac.link_up:
                    mac.set_link(wanted)
                if retrain >> index & 1:
                    mac.retrain()
                link_bits |= int(mac.link_up) << index
                retrain_bits |= int(mac.link_up and mac.retrain_left > 0) << index
            group.drive("link_up", link_bits)
            group.drive("link_retrain", retrain_bits)
            group.drive("link_speed", speed_bits)
            group.drive("link_width", width_bits)

    def _drive_rx(self):
        for group, names in self._groups():
            beats, errors = [], []
            for name_ in names:
                beat, error = self.macs[name_].rx_beat()
                if self.rx_override and name_ in self.rx_override:
                    beat = self.rx_override.pop(name_)
                beats.append(beat)
                errors.append(error)
            group.drive_rx(beats, errors)

    async def cycles(self, count):
        if count > 0:
            await ClockCycles(self.dut.clk, count)

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"{self.name}: {what} not reached within {limit} cycles")

    async def links_active(self, names=None, limit=4000):
        names = names or [name_ for name_ in self.port_names if self.present[name_]]
        await self.wait_for(lambda: all(self.partners[name_].active for name_ in names), limit,
                            f"DL_Active on {', '.join(names)}")

    def idle(self):
        return all(partner.idle() for partner in self.partners.values() if partner.link_up) and all(
            port.idle() for port in self.ports)

    async def drain(self, limit=20000, settle=300):
        quiet = 0
        for _ in range(limit):
            quiet = quiet + 1 if self.idle() else 0
            if quiet >= settle:
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"{self.name}: traffic did not drain within {limit} cycles")

    # bring-up

    async def bring_up(self, enumerate_host=True, active_active=False, affinity=0b10101010):
        """Release the present slots, set the redundancy mode, wait for every
        link, enumerate and enable every module. In active/active mode odd
        slots are bound to UP1."""
        await self.release_slots([k for k in range(self.slots) if self.present[f"DS{k}"]])
        await self.set_mode(active_active, affinity)
        await self.links_active()
        if enumerate_host:
            await self.rc.enumerate()
            for slot, endpoints in self.endpoints.items():
                for endpoint in endpoints:
                    device = self.rc.find_device(endpoint.pcie_id)
                    assert device is not None, f"slot {slot}: endpoint {endpoint.pcie_id} not enumerated"
                    await device.enable_device()
                    await device.set_master()

    # test controls

    def rc_usp_id(self):
        return PcieId(1, 0, 0)

    def rc_dsp_id(self, slot):
        return PcieId(2, slot, 0)

    def kill(self, port):
        self.present[port] = False
        self.killed_at = self.cycle
        if port.startswith("UP"):
            # the host's root port goes down with the link, and so does
            # whatever it had queued and not yet started
            self.partners[port].upper.clear()

    def block(self, port, blocked=True):
        """Hold the port's tx_ready low, or give it back its link rate."""
        mac = self.macs[port]
        mac.tx_credit = 0.0
        mac.tx_rate = 0.0 if blocked else GEN4_RATE_DW[mac.width]

    def revive(self, port):
        self.present[port] = True

    def completion_timeout(self, port, requester, tag):
        """The requester's Completion Timeout ends a request that the switch
        will not complete, so neither the model nor the invariant owes it a
        completion any more."""
        self.trace.write({"ev": "completion_timeout", "cycle": self.cycle, "port": port,
                          "requester": requester, "tag": tag})
        self.invariants.outstanding.pop((port, requester, tag), None)

    async def guarded(self, coroutine):
        try:
            return await coroutine
        except Exception as error:
            return error

    async def measure_busy(self, port, cycles):
        self.busy = {port: [0, 0]}
        await self.cycles(cycles)
        ready, busy = self.busy.pop(port)
        self.busy = {}
        return ready, busy

    async def apb_raw(self, write, address, data=0, limit=200):
        """One APB access driven by hand, for accesses during a reset."""
        dut = self.dut
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(write)
        dut.paddr.value = address
        dut.pwdata.value = data
        dut.pstrb.value = 0xF if write else 0
        await RisingEdge(dut.pclk)
        dut.penable.value = 1
        for _ in range(limit):
            await RisingEdge(dut.pclk)
            if read_int(dut.pready):
                break
        else:
            raise AssertionError(f"APB access to {address:#x} got no pready")
        error = read_int(dut.pslverr)
        rdata = read_int(dut.prdata)
        dut.psel.value = 0
        dut.penable.value = 0
        return error, rdata

    async def apb_read_error(self, function, offset):
        # the access below raises psel before its first pclk edge, so it
        # starts just after one rather than on a clk edge that may share it
        await RisingEdge(self.dut.pclk)
        self._enter_reset()
        error, rdata = await self.apb_raw(False, function << 12 | offset)
        self._leave_reset()
        assert rdata == 0, f"APB read data {rdata:#x} while rst_n is asserted"
        return error

    async def after_reset_first_cycle(self):
        """APB reads in the first pclk cycle after rst_n and after presetn
        are released: the first completes with PSLVERR, the second is served."""
        self._enter_reset()
        for _ in range(4):
            await RisingEdge(self.dut.pclk)
        self._leave_reset()
        error, _ = await self.apb_raw(False, 0x000)
        assert error, "APB read at the first pclk edge after rst_n did not end with PSLVERR"
        for _ in range(8):
            await RisingEdge(self.dut.pclk)
        before = await self.apb_read(0, 0x000)
        self.dut.presetn.value = 0
        for _ in range(4):
            await RisingEdge(self.dut.pclk)
        self.dut.presetn.value = 1
        error, rdata = await self.apb_raw(False, 0x000)
        assert not error and rdata == before, f"first APB read after presetn: error {error} data {rdata:#x}"

    # results

    def host_memory(self, regions):
        for address, memory, size in regions:
            self.trace.host_memory(self.cycle, address, bytes(memory[0:size]))

    def finish(self, quiescent=True):
        self.trace.end(self.cycle, quiescent)
        self.invariants.finish(self.cycle, quiescent)
        self.trace.close()
        self.coverage.flush()
        self.coverage.model_counts(self.model.counts)
        export(self.trace_dir / f"coverage_{self.name}.yml")
        problems = list(self.model.violations) + list(self.invariants.errors)
        offline = run_trace(read_trace(self.trace.path), slots=self.slots,
                            strict_binding=self.model.strict_binding)
        if offline.violations != self.model.violations:
            problems += [f"offline model: {text}" for text in offline.violations]
            problems.append(f"offline model found {len(offline.violations)} violations, "
                            f"online {len(self.model.violations)}")
        for name_ in self.port_names:
            problems += [f"{name_} MAC: {text}" for text in self.macs[name_].errors]
            problems += [f"{name_} partner: {text}" for text in self.partners[name_].errors]
        return problems

    def check(self, quiescent=True):
        problems = self.finish(quiescent)
        if problems:
            shown = "\n  ".join(problems[:25])
            raise AssertionError(f"{self.name}: {len(problems)} problems\n  {shown}")


def figure(name, value):
    print(f"FIGURE {name} {value}")
    target = os.environ.get("CS_FIGURE_FILE")
    if target:
        with open(target, "a") as handle:
            handle.write(f"FIGURE {name} {value}\n")
