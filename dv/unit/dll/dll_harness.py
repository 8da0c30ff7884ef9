import os
import random
import re
from collections import Counter, deque
from pathlib import Path

from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from common.pcie_link import (
    Beat, bytes_to_dwords, dwords_to_bytes, tlp_class,
    tlp_data_credits)
from common.pcie_mac import MacModel
from common.pcie_partner import CreditGate, PartnerDll

REPO = Path(__file__).resolve().parents[3]


def read_localparams(name):
    text = (REPO / "rtl" / "include" / name).read_text()
    pattern = r"localparam\s+integer\s+(\w+)\s*=\s*(\d+)\s*;"
    return {match.group(1): int(match.group(2)) for match in re.finditer(pattern, text)}


EVT = read_localparams("cs_err.vh")
PARAMS = read_localparams("cs_params.vh")

EVENT_NAMES = {
    EVT["CS_EVT_RX_ERR"]: "rx_err",
    EVT["CS_EVT_BAD_TLP"]: "bad_tlp",
    EVT["CS_EVT_BAD_DLLP"]: "bad_dllp",
    EVT["CS_EVT_REPLAY_ROLLOVER"]: "replay_rollover",
    EVT["CS_EVT_REPLAY_TIMEOUT"]: "replay_timeout",
    EVT["CS_EVT_REPLAY"]: "replay",
    EVT["CS_EVT_SECDED_SBE"]: "sbe",
    EVT["CS_EVT_SECDED_DBE"]: "dbe",
    EVT["CS_EVT_COR_INTERNAL"]: "cor_internal",
    EVT["CS_EVT_UNC_INTERNAL"]: "unc_internal",
    EVT["CS_EVT_DLP"]: "dlp",
    EVT["CS_EVT_SURPRISE_DOWN"]: "surprise_down",
    EVT["CS_EVT_FC_PROTOCOL"]: "fc_protocol",
    EVT["CS_EVT_RX_OVERFLOW"]: "rx_overflow",
    EVT["CS_EVT_NULLIFIED"]: "nullified",
}

# switch credits advertised to the partner, header and data per class
DEFAULT_CREDITS = ((16, 128), (16, 16), (16, 128))


class TestFailure(AssertionError):
    pass


class DllHarness:
    """Drives one cs_dll: MAC model and partner on the link side, models of
    the egress, the ingress, the credit manager and the failover engine on
    the core side. Everything runs from one coroutine, once per clock."""

    def __init__(self, dut, seed=1, credits=DEFAULT_CREDITS, partner=None,
                 mac=None, ing_ready=1.0, egr_start=1.0, mps=0, retrain_shown=True):
        self.dut = dut
        self.width = len(dut.rx_data) // 32
        self.segments = self.width // 4
        self.is_up = int(os.environ.get("DLL_IS_UP", "0"))
        self.rng = random.Random(seed)
        partner_options = dict(ack_latency=24, replay_timeout=1500)
        partner_options.update(partner or {})
        self.partner = PartnerDll("partner", **partner_options)
        mac_options = dict(seed=seed)
        mac_options.update(mac or {})
        self.mac = MacModel(self.width, self.partner, **mac_options)
        self.cycle = 0
        self.link_up = 0
        self.rst_n = 0
        self.errors = []
        self.events = Counter()
        self.event_log = []

        # egress model
        self.egr_queue = deque()
        self.egr_current = None
        self.egr_beat = None
        self.egr_start = egr_start
        self.egr_accepted = []
        self.egr_lost = []
        self.egr_started_cycle = []
        self.commits = 0
        self.egr_gates = [CreditGate() for _ in range(3)]
        self.egr_gate_init = [False] * 3
        self.egr_gating = True
        self.egr_blocked = 0
        self.egr_taken_beats = 0

        # ingress model
        self.ing_ready_rate = ing_ready
        self.ing_ready = 1
        self.ing_open = None
        self.ing_received = []
        self.ing_bad = 0

        # credit manager model
        self.credit_init = [list(pair) for pair in credits]
        self.adv = [list(pair) for pair in credits]
        self.upd_req = 0
        self.fc_reported = []

        # failover engine model
        self.fo_hold = 0
        self.fo_start = 0
        self.fo_purge = 0
        self.fo_resume = 0
        self.fo_free = 0
        self.fo_ready_rate = 1.0
        self.fo_ready = 1
        self.fo_open = None
        self.fo_read = []
        self.fo_done = 0
        self.fo_unacked = 0
        self.rply_empty = 1

        # link-side observations
        self.dl_down = 1
        self.dl_active = 0
        self.dl_active_cycles = 0
        self.retrain_pulses = 0
        self.retrain_mac_cycles = []
        self.tx_beats = 0
        self.tx_dwords = 0
        self.tx_ready_cycles = 0
        self.ack_delivered = []
        self.watchers = []
        self.last_written = {}
        self.rx_err_pending = 0

        # configuration and the retraining indication of the MAC
        self.mps = mps
        self.retrain_shown = retrain_shown
        self.tx_starts = []

    # signal access

    def _write(self, name, value):
        if self.last_written.get(name) == value:
            return
        handle = getattr(self.dut, name, None)
        if handle is None:
            return
        handle.value = value
        self.last_written[name] = value

    def _read(self, name):
        handle = getattr(self.dut, name, None)
        if handle is None:
            return 0
        return int(handle.value)

    def fail(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    # start and reset

    async def start(self, reset_cycles=8, clock=True):
        if clock:
            Clock(self.dut.clk, 2500, unit="ps").start()
        self._drive_idle()
        self.rst_n = 0
        self._write("rst_n", 0)
        for _ in range(reset_cycles):
            await RisingEdge(self.dut.clk)
        self.rst_n = 1
        self._write("rst_n", 1)

    def _drive_idle(self):
        for name in ("rx_valid", "rx_data", "rx_dw_valid", "rx_sop", "rx_dllp", "rx_eop",
                     "rx_edb", "rx_err", "link_up", "egr_dll_valid", "egr_dll_sop",
                     "egr_dll_eop", "egr_dll_data", "egr_dll_cnt", "egr_dll_nullify",
                     "cred_dll_upd_req", "fo_dll_hold", "fo_dll_rd_start", "fo_dll_purge",
                     "fo_dll_resume", "fo_dll_free",
                     "link_retrain"):
            self._write(name, 0)
        self._write("cfg_dll_mps", self.mps)
        self._write("tx_ready", 1)
        self._write("ing_dll_ready", 1)
        self._write("fo_dll_rd_ready", 1)
        self._drive_credits()

    def _drive_credits(self):
        hdr = 0
        data = 0
        for cls in range(3):
            hdr |= (self.adv[cls][0] % 256) << (8 * cls)
            data |= (self.adv[cls][1] % 4096) << (12 * cls)
        self._write("cred_dll_adv_hdr", hdr)
        self._write("cred_dll_adv_data", data)

    # layer above

    def send_egress(self, body, nullify=False):
        self.egr_queue.append((bytes(body), nullify))

    def send_partner(self, body):
        self.partner.send(body)

    # clock loop

    async def run(self, cycles, until=None):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            self._sample()
            self._drive()
            for watcher in list(self.watchers):
                watcher(self)
            if until is not None and until(self):
                return True
        return False

    async def run_until_quiet(self, limit, settle=64):
        quiet = 0

        def check(harness):
            nonlocal quiet
            quiet = quiet + 1 if harness.quiet() else 0
            return quiet >= settle

        return await self.run(limit, until=check)

    async def run_until_quiet_relaxed(self, limit, settle=200):
        """As run_until_quiet, for tests in which TLPs may be lost."""
        quiet = 0

        def check(harness):
            nonlocal quiet
            quiet = quiet + 1 if harness.quiet(strict=False) else 0
            return quiet >= settle

        return await self.run(limit, until=check)

    def quiet(self, strict=True):
        partner = self.partner
        idle = (not self.egr_queue and self.egr_current is None
                and not partner.upper and not partner.replay_buffer
                and self.dl_active and partner.active
                and not self.mac.rx_queue and not self.mac.packer.busy())
        if not strict:
            return idle
        return (idle and len(self.ing_received) == len(self.mac.delivered_expected)
                and self.commits == self.accepted_count()
                and len(partner.received) >= self.accepted_count())

    def accepted_count(self):
        return sum(1 for _, nullify in self.egr_accepted if not nullify)

    def _sample(self):
        self.cycle += 1
        dut = self.dut
        rst = self.rst_n

        # transmit stream
        tx_valid = self._read("tx_valid")
        tx_ready = self.last_written.get("tx_ready", 1)
        beat = None
        if tx_valid and not rst:
            self.fail("tx_valid high in reset")
        if tx_valid:
            beat = Beat.from_fields(
                self.width, self._read("tx_data"), self._read("tx_dw_valid"),
                self._read("tx_sop"), self._read("tx_dllp"), self._read("tx_eop"),
                self._read("tx_edb"))
            if beat.sop:
                self.tx_starts.append(self.cycle)
            if tx_ready:
                self.tx_beats += 1
                self.tx_dwords += bin(beat.dw_valid).count("1")
        if tx_ready:
            self.tx_ready_cycles += 1
        self.mac.tx_sample(tx_valid, tx_ready, beat)

        # link control
        self.dl_down = self._read("dl_down")
        if self._read("retrain_req"):
            self.retrain_pulses += 1
            self.retrain_mac_cycles.append(self.mac.cycle)
            self.mac.retrain()

        # egress handshake
        self.dl_active = self._read("dll_egr_active")
        if self.dl_active:
            self.dl_active_cycles += 1
        if self._read("dll_cred_dl_active") != self.dl_active:
            self.fail("dll_cred_dl_active differs from dll_egr_active")
        egr_ready = self._read("dll_egr_ready")
        if egr_ready and not rst:
            self.fail("dll_egr_ready high in reset")
        if self.egr_beat is not None and egr_ready:
            self._egress_taken()
        elif self.egr_beat is not None:
            self.egr_blocked += 1
        if self._read("dll_egr_commit"):
            self.commits += 1
            if self.commits > self.accepted_count():
                self.fail("commit count above the TLPs accepted")

        # ingress handshake
        if self._read("dll_ing_valid"):
            if not rst:
                self.fail("dll_ing_valid high in reset")
            if self.ing_ready:
                self._ingress_beat()

        # flow control reports
        if self._read("dll_cred_fc_valid"):
            report = (self._read("dll_cred_fc_init"), self._read("dll_cred_fc_cls"),
                      self._read("dll_cred_fc_hdr"), self._read("dll_cred_fc_data"))
            self.fc_reported.append(report)
            self._egress_fc(report)

        # error events
        events = self._read("dll_err_evt")
        if events:
            for bit in range(EVT["CS_EVT_W"]):
                if events >> bit & 1:
                    name = EVENT_NAMES.get(bit, f"bit{bit}")
                    self.events[name] += 1
                    self.event_log.append((self.cycle, name))

        # failover read port
        if self.is_up:
            self._sample_failover()

        self.mac.tick()

    def _sample_failover(self):
        self.fo_unacked = self._read("dll_fo_unacked")
        self.rply_empty = self._read("dll_rply_empty")
        if self._read("dll_fo_rd_done"):
            self.fo_done += 1
        if self._read("dll_fo_rd_valid") and self.fo_ready:
            sop = self._read("dll_fo_rd_sop")
            eop = self._read("dll_fo_rd_eop")
            count = self._read("dll_fo_rd_cnt")
            data = self._read("dll_fo_rd_data")
            dwords = [(data >> (32 * i)) & 0xFFFFFFFF for i in range(count)]
            if sop:
                if self.fo_open is not None:
                    self.fail("failover read: sop inside a TLP")
                self.fo_open = []
            elif self.fo_open is None:
                self.fail("failover read: beat outside a TLP")
                self.fo_open = []
            if not eop and count != self.width:
                self.fail("failover read: short beat before eop")
            self.fo_open.extend(dwords)
            if eop:
                self.fo_read.append(dwords_to_bytes(self.fo_open))
                self.fo_open = None

    def _ingress_beat(self):
        sop = self._read("dll_ing_sop")
        eop = self._read("dll_ing_eop")
        count = self._read("dll_ing_cnt")
        data = self._read("dll_ing_data")
        if sop:
            if self.ing_open is not None:
                self.fail("ingress: sop inside an open TLP")
            self.ing_open = []
        elif self.ing_open is None:
            self.fail("ingress: beat without sop outside a TLP")
            self.ing_open = []
        # a first beat carries W-1 dwords and every later one W, so each
        # ingress beat ends where a receive beat ends when the TLP starts one
        full = self.width - 1 if sop else self.width
        if not eop and count != full:
            self.fail(f"ingress: cnt {count} before the last beat, {full} expected")
        # only a TLP cut right behind its sequence dword ends in an empty first beat
        if count > full or (sop and count == 0 and not self._read("dll_ing_bad")):
            self.fail(f"ingress: cnt {count}")
        self.ing_open.extend((data >> (32 * i)) & 0xFFFFFFFF for i in range(count))
        if eop and count == 0 and self.ing_open and stream_dwords(self.ing_open[0]) == len(self.ing_open):
            self.fail("ingress: empty last beat of a TLP as long as its header says")
        if eop:
            body = dwords_to_bytes(self.ing_open)
            self.ing_open = None
            if self._read("dll_ing_bad"):
                self.ing_bad += 1
                return
            self.ing_received.append(body)
            self._release_credit(body)

    def _release_credit(self, body):
        cls = tlp_class(body)
        hdr_init, data_init = self.credit_init[cls]
        if hdr_init:
            self.adv[cls][0] = (self.adv[cls][0] + 1) % 256
        if data_init:
            self.adv[cls][1] = (self.adv[cls][1] + tlp_data_credits(body)) % 4096
        self.upd_req |= 1 << cls

    def _egress_fc(self, report):
        init, cls, hdr, data = report
        if cls > 2:
            self.fail(f"flow control report of class {cls}")
            return
        if init:
            if not self.egr_gate_init[cls]:
                self.egr_gates[cls].init(hdr, data)
                self.egr_gate_init[cls] = True
        else:
            self.egr_gates[cls].update(hdr, data)

    def _egress_taken(self):
        self.egr_taken_beats += 1
        current = self.egr_current
        current["taken"] += 1
        if current["taken"] == 1:
            self.egr_started_cycle.append(self.cycle)
            if not self.dl_active:
                self.fail("TLP taken from the egress outside DL_Active")
        if current["taken"] == len(current["beats"]):
            self.egr_accepted.append((current["body"], current["nullify"]))
            self.egr_current = None
        self.egr_beat = None

    def _drive(self):
        dut = self.dut

        # receive stream
        if self.rst_n:
            beat, error = self.mac.rx_beat()
        else:
            beat, error = None, 0
        error |= self.rx_err_pending
        if self.rx_err_pending:
            self.mac.expected["rx_err"] += 1
            self.rx_err_pending = 0
        self._write("rx_err", error)
        if beat is None:
            self._write("rx_valid", 0)
        else:
            self._write("rx_valid", 1)
            self._write("rx_data", beat.data_int())
            self._write("rx_dw_valid", beat.dw_valid)
            self._write("rx_sop", beat.sop)
            self._write("rx_dllp", beat.dllp)
            self._write("rx_eop", beat.eop)
            self._write("rx_edb", beat.edb)
        self._write("tx_ready", self.mac.tx_ready())
        self._write("link_up", 1 if self.mac.link_up else 0)
        self._write("link_retrain", 1 if self.retrain_shown and self.mac.retrain_left else 0)

        # link down ends the credit state of the epoch
        if self.dl_down:
            self.adv = [list(pair) for pair in self.credit_init]
            self.egr_gate_init = [False] * 3
            for gate in self.egr_gates:
                gate.reset()
            self.upd_req = 0
        self._drive_credits()
        self._write("cred_dll_upd_req", self.upd_req)
        self.upd_req = 0

        # egress
        self._drive_egress()

        # ingress ready
        self.ing_ready = 1 if self.rng.random() < self.ing_ready_rate else 0
        self._write("ing_dll_ready", self.ing_ready)

        # failover engine
        if self.is_up:
            self._write("fo_dll_hold", self.fo_hold)
            self._write("fo_dll_rd_start", self.fo_start)
            self._write("fo_dll_purge", self.fo_purge)
            self._write("fo_dll_resume", self.fo_resume)
            self._write("fo_dll_free", self.fo_free)
            self.fo_start = 0
            self.fo_purge = 0
            self.fo_resume = 0
            self.fo_free = 0
            self.fo_ready = 1 if self.rng.random() < self.fo_ready_rate else 0
            self._write("fo_dll_rd_ready", self.fo_ready)
        else:
            self._write("fo_dll_hold", 0)

    def _drive_egress(self):
        if self.egr_current is None and self.egr_queue and self.rst_n and self.dl_active:
            body, nullify = self.egr_queue[0]
            cls = tlp_class(body)
            credits = tlp_data_credits(body)
            allowed = nullify or not self.egr_gating or self.egr_gates[cls].allows(credits)
            if allowed and self.rng.random() < self.egr_start:
                self.egr_queue.popleft()
                if not nullify and self.egr_gating:
                    self.egr_gates[cls].consume(credits)
                dwords = bytes_to_dwords(body)
                beats = [dwords[i:i + self.width] for i in range(0, len(dwords), self.width)]
                self.egr_current = {"body": body, "nullify": nullify, "beats": beats, "taken": 0}
        current = self.egr_current
        if current is None:
            self.egr_beat = None
            self._write("egr_dll_valid", 0)
            return
        index = current["taken"]
        chunk = current["beats"][index]
        last = index == len(current["beats"]) - 1
        value = 0
        for position, dword in enumerate(chunk):
            value |= dword << (32 * position)
        self.egr_beat = index
        self._write("egr_dll_valid", 1)
        self._write("egr_dll_sop", 1 if index == 0 else 0)
        self._write("egr_dll_eop", 1 if last else 0)
        self._write("egr_dll_cnt", len(chunk))
        self._write("egr_dll_data", value)
        self._write("egr_dll_nullify", 1 if last and current["nullify"] else 0)

    # link control

    def set_link(self, up):
        self.mac.set_link(up)

    def kill_link(self):
        """Link down now, whatever is in flight."""
        self.mac.set_link(False)

    async def reset(self, cycles=6):
        self.rst_n = 0
        self._write("rst_n", 0)
        self.mac.set_link(False)
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            self._sample()
            self._drive()
        self.rst_n = 1
        self._write("rst_n", 1)

    async def bring_up(self, limit=3000):
        self.set_link(True)
        ok = await self.run(limit, until=lambda h: h.dl_active and h.partner.active)
        if not ok:
            raise TestFailure(f"link did not reach DL_Active (switch {self.dl_active}, partner {self.partner.state})")

    # final checks

    def check_clean(self):
        errors = list(self.errors) + list(self.mac.errors) + list(self.partner.errors)
        if errors:
            raise TestFailure("\n".join(errors[:20]))

    def check_delivery(self):
        expected = self.mac.delivered_expected
        if self.ing_received != expected:
            raise TestFailure(
                f"ingress got {len(self.ing_received)} TLPs, expected {len(expected)}; "
                f"first difference at {first_difference(self.ing_received, expected)}")
        sent = [body for body, nullify in self.egr_accepted if not nullify]
        if self.partner.received != sent:
            raise TestFailure(
                f"partner got {len(self.partner.received)} TLPs, switch accepted {len(sent)}; "
                f"first difference at {first_difference(self.partner.received, sent)}")
        if self.commits != len(sent):
            raise TestFailure(f"{self.commits} commits for {len(sent)} TLPs")

    def check_fc_reports(self):
        delivered = [(1 if kind != "update" else 0, cls, hdr, data)
                     for kind, cls, hdr, data in self.mac.fc_delivered]
        position = 0
        for report in self.fc_reported:
            while position < len(delivered) and delivered[position] != report:
                position += 1
            if position == len(delivered):
                raise TestFailure(f"flow control report {report} matches no DLLP the partner sent in order")
            position += 1

    def check_events(self, **expected):
        for name, value in expected.items():
            if self.events[name] != value:
                raise TestFailure(f"{name}: switch reported {self.events[name]}, expected {value}")


def stream_dwords(header0):
    """TLP dwords that header dword 0 announces (the receive stream rule of
    the unit interfaces), or None for a prefix or a reserved format."""
    fmt = header0 >> 29
    if fmt & 4:
        return None
    length = header0 & 0x3FF
    data = (length or 1024) if fmt & 2 else 0
    return (4 if fmt & 1 else 3) + data + (header0 >> 15 & 1)


def first_difference(got, expected):
    for index, (a, b) in enumerate(zip(got, expected)):
        if a != b:
            return index
    return min(len(got), len(expected))
