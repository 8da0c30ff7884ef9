import subprocess
import sys
from pathlib import Path

import pytest

from model.config import BRIDGE_CONTROL, TRIG_LINK, TRIG_MAL, TRIG_POIS
from model.builder import (ACS_CR, ACS_RR, ACS_SV, HOST, HOST_MEMORY, INTERNAL_BUS, Builder,
                           slot_bus, slot_id, slot_window)
from model.tlp import (ATTR_IDO, ATTR_RO, CPL_CA, CPL_SC, CPL_UR, MRT_TO_RC, TYPE_FETCHADD, Tlp,
                       bdf, convert_type1, make_atomic, make_cfg, make_completion, make_mem_read,
                       make_mem_write, make_message)
from model.trace import TraceWriter, read_trace, run_trace
from model import switch


def host_write(slot, offset=0, size=64, fill=1):
    return make_mem_write(slot_window(slot) + offset, bytes([fill]) * size, HOST)


def slot_write(slot, offset=0, size=64, fill=1, attr=0):
    return make_mem_write(HOST_MEMORY + 0x10000 * slot + offset, bytes([fill]) * size, slot_id(slot), attr=attr)


def slot_read(slot, tag, offset=0, length=16, attr=0):
    return make_mem_read(HOST_MEMORY + 0x10000 * slot + offset, length, slot_id(slot), tag, attr=attr)


def answer(request, parts=1, completer=HOST, status=CPL_SC):
    total = request.request_byte_count()
    if status != CPL_SC:
        return [make_completion(request, completer, status=status)]
    size = total // parts
    completions = []
    for index in range(parts):
        remaining = total - index * size
        completions.append(make_completion(request, completer, payload=bytes(size),
                                           byte_count=remaining,
                                           lower_address=(request.address + index * size) & 0x7F))
    return completions


def messages(model, text):
    return [item for item in model.violations if text in item]


# tlp encodings

def test_header_fields_and_byte_counts():
    read = make_mem_read(0x1_0000_0040, 4, slot_id(2), 0x2A5, first_be=0xE, last_be=0x7)
    assert read.header4 and read.address == 0x1_0000_0040
    assert read.tag == 0x2A5 and read.requester_id == slot_id(2)
    assert read.request_byte_count() == 16 - 1 - 1
    assert read.request_lower_address() == 0x41
    one = make_mem_read(0x100, 1, HOST, 1, first_be=0x6)
    assert one.request_byte_count() == 2
    atomic = make_atomic(TYPE_FETCHADD, 0x2000, bytes(8), slot_id(0), 7)
    assert atomic.is_atomic and atomic.cls == 1 and atomic.request_byte_count() == 8
    write = make_mem_write(0x100, bytes(8), HOST, attr=ATTR_IDO | ATTR_RO)
    assert write.ido and write.ro and write.cls == 0
    completion = make_completion(read, HOST, payload=bytes(16))
    assert completion.key == read.key and completion.byte_count == 14
    assert completion.lower_address == 0x41


def test_trace_round_trip_and_check_script(tmp_path):
    path = tmp_path / "trace.jsonl"
    writer = TraceWriter(path, slots=2)
    writer.cfg(1, bridges=[{"function": 1, "bus": [2, 3, 3], "mem": [0x9000_0000, 0x900F_FFFF],
                            "command": 6}])
    writer.link(2, "DS0", True)
    writer.release(3, 0)
    write = make_mem_write(0x9000_0000, bytes(4), HOST)
    writer.tlp(4, "UP0", "rx", write.raw)
    writer.end(5)
    writer.close()
    model = run_trace(read_trace(path))
    assert messages(model, "never left")
    script = Path(__file__).with_name("check_trace.py")
    result = subprocess.run([sys.executable, str(script), str(path)], capture_output=True, text=True)
    assert result.returncode == 1
    assert "0 passed, 1 failed" in result.stdout


# routing

def test_host_write_and_read_to_slot():
    builder = Builder().standard()
    write = host_write(3, size=128)
    read = make_mem_read(slot_window(3), 8, HOST, 9)
    builder.rx("UP1", write)
    builder.rx("UP1", read)
    builder.tx("DS3", write)
    builder.tx("DS3", read)
    for completion in answer(read, parts=2, completer=slot_id(3)):
        builder.rx("DS3", completion)
        builder.tx("UP0", completion)
    model = builder.run()
    assert model.violations == []


def test_unclaimed_address_from_host_gets_unsupported_request():
    builder = Builder().standard()
    read = make_mem_read(0xA000_0000, 1, HOST, 3)
    builder.rx("UP0", read)
    builder.tx("UP0", make_completion(read, bdf(1, 0, 0), status=CPL_UR))
    assert builder.run().violations == []
    builder = Builder().standard()
    builder.rx("UP0", read)
    builder.tx("UP0", make_completion(read, bdf(1, 0, 0), status=CPL_CA))
    assert messages(builder.run(), "expected UR")


def test_slot_write_to_unclaimed_address_goes_upstream():
    builder = Builder().standard()
    write = slot_write(1)
    builder.rx("DS1", write)
    builder.tx("UP0", write)
    assert builder.run().violations == []


def test_peer_write_routed_and_redirected():
    peer = make_mem_write(slot_window(5) + 0x40, bytes(32), slot_id(2))
    builder = Builder().standard()
    builder.rx("DS2", peer)
    builder.tx("DS5", peer)
    assert builder.run().violations == []
    builder = Builder().standard(acs=ACS_RR)
    builder.rx("DS2", peer)
    builder.tx("DS5", peer)
    model = builder.run()
    assert messages(model, "unexpected MWr") and messages(model, "never left")
    builder = Builder().standard(acs=ACS_RR)
    builder.rx("DS2", peer)
    builder.tx("UP0", peer)
    assert builder.run().violations == []


def test_source_validation_completes_with_completer_abort():
    builder = Builder().standard(acs=ACS_SV)
    builder.add({"ev": "cfg", "slot_ctl": {"2": TRIG_LINK | TRIG_MAL | TRIG_POIS}})
    forged = make_mem_read(HOST_MEMORY, 1, slot_id(4), 1)
    builder.rx("DS2", forged)
    builder.tx("DS2", make_completion(forged, bdf(INTERNAL_BUS, 2, 0), status=CPL_CA))
    model = builder.run()
    assert model.violations == [] and not model.contained[2]


def test_acs_violation_contains_under_the_uncorrectable_trigger():
    for masked in (False, True):
        builder = Builder().standard(acs=ACS_SV)
        # ACS Violation takes part in the trigger only with TRIG_REQ set
        builder.add({"ev": "cfg_write", "function": 0, "offset": 0x248, "value": 0x2F, "be": 0x1})
        if masked:
            builder.add({"ev": "cfg_write", "function": 3, "offset": 0x108, "value": 1 << 21, "be": 0xF})
        forged = make_mem_read(HOST_MEMORY, 1, slot_id(4), 1)
        builder.rx("DS2", forged)
        if masked:
            builder.tx("DS2", make_completion(forged, bdf(INTERNAL_BUS, 2, 0), status=CPL_CA))
        model = builder.run()
        assert model.violations == [] and model.contained[2] != masked


def test_type1_conversion_and_device_number_rule():
    builder = Builder().standard()
    device0 = make_cfg(1, bdf(slot_bus(1), 0, 0), 0x000, HOST, 1)
    device1 = make_cfg(1, bdf(slot_bus(1), 1, 0), 0x000, HOST, 2)
    builder.rx("UP0", device0)
    builder.rx("UP0", device1)
    builder.tx("DS1", convert_type1(device0))
    builder.tx("UP0", make_completion(device1, bdf(INTERNAL_BUS, 1, 0), status=CPL_UR))
    completion = make_completion(device0, slot_id(1), payload=bytes(4))
    builder.rx("DS1", completion)
    builder.tx("UP0", completion)
    assert builder.run().violations == []

    builder = Builder().standard()
    builder.rx("UP0", device0)
    builder.tx("DS1", device0)
    assert messages(builder.run(), "unexpected CfgRd1")


def test_ari_forwarding_converts_any_device():
    builder = Builder().standard()
    builder.add({"ev": "cfg", "bridges": [{"function": 2, "ari": True}]})
    device3 = make_cfg(1, bdf(slot_bus(1), 3, 0), 0x000, HOST, 2)
    builder.rx("UP0", device3)
    builder.tx("DS1", convert_type1(device3))
    completion = make_completion(device3, bdf(slot_bus(1), 3, 0), payload=bytes(4))
    builder.rx("DS1", completion)
    builder.tx("UP0", completion)
    assert builder.run().violations == []


def test_configuration_write_snooped_for_bus_numbers():
    builder = Builder(slots=2)
    builder.link("UP0", True)
    builder.link("DS1", True)
    builder.release(1)
    usp_bus = make_cfg(0, bdf(1, 0, 0), 0x018, HOST, 1, data=0x00050200)
    dsp_bus = make_cfg(1, bdf(2, 1, 0), 0x018, HOST, 2, data=0x00040402)
    for request in (usp_bus, dsp_bus):
        builder.rx("UP0", request)
        builder.tx("UP0", make_completion(request, bdf(1, 0, 0)))
    probe = make_cfg(1, bdf(4, 0, 0), 0x000, HOST, 3)
    builder.rx("UP0", probe)
    builder.tx("DS1", convert_type1(probe))
    answer_ = make_completion(probe, bdf(4, 0, 0), payload=bytes(4))
    builder.rx("DS1", answer_)
    builder.tx("UP0", answer_)
    assert builder.run().violations == []


def test_broadcast_reaches_every_live_slot():
    builder = Builder(slots=4).standard()
    turn_off = make_message(0x19, 3, HOST)
    builder.contain(2)
    builder.rx("UP0", turn_off)
    for slot in (0, 1, 3):
        builder.tx(f"DS{slot}", turn_off)
    assert builder.run().violations == []
    builder = Builder(slots=4).standard()
    builder.rx("UP0", turn_off)
    builder.tx("DS0", turn_off)
    assert len(messages(builder.run(), "never left")) == 3


# ordering

def test_posted_may_not_pass_posted_of_its_flow():
    first, second = slot_write(0, 0, fill=1), slot_write(0, 64, fill=2)
    builder = Builder().standard()
    builder.rx("DS0", first)
    builder.rx("DS0", second)
    builder.tx("UP0", second)
    builder.tx("UP0", first)
    assert messages(builder.run(), "passed MWr")


def test_flows_are_not_ordered_against_each_other():
    first, second = slot_write(0, 0), slot_write(1, 0)
    builder = Builder().standard()
    builder.rx("DS0", first)
    builder.rx("DS1", second)
    builder.tx("UP0", second)
    builder.tx("UP0", first)
    assert builder.run().violations == []
    write = host_write(2)
    later = host_write(2, 64, fill=3)
    builder = Builder().standard()
    builder.rx("UP0", write)
    builder.rx("UP1", later)
    builder.tx("DS2", later)
    builder.tx("DS2", write)
    assert builder.run().violations == []


def test_posted_passes_read_and_completion_passes_read():
    read = make_mem_read(slot_window(1), 1, HOST, 4)
    write = host_write(1)
    builder = Builder().standard()
    builder.rx("UP0", read)
    builder.rx("UP0", write)
    builder.tx("DS1", write)
    builder.tx("DS1", read)
    for completion in answer(read, completer=slot_id(1)):
        builder.rx("DS1", completion)
        builder.tx("UP0", completion)
    assert builder.run().violations == []


def test_read_may_not_pass_write_unless_ido_with_other_requester():
    write = slot_write(0)
    read = slot_read(0, 1)
    builder = Builder().standard()
    builder.rx("DS0", write)
    builder.rx("DS0", read)
    builder.tx("UP0", read)
    builder.tx("UP0", write)
    assert messages(builder.run(), "passed MWr")

    other = make_mem_read(HOST_MEMORY, 1, slot_id(0, 1), 2, attr=ATTR_IDO)
    builder = Builder().standard()
    builder.rx("DS0", write)
    builder.rx("DS0", other)
    builder.tx("UP0", other)
    builder.tx("UP0", write)
    model = builder.run(end=False)
    assert model.violations == []

    same = slot_read(0, 3, attr=ATTR_IDO)
    builder = Builder().standard()
    builder.rx("DS0", write)
    builder.rx("DS0", same)
    builder.tx("UP0", same)
    assert messages(builder.run(end=False), "passed MWr")


def test_completion_with_relaxed_ordering_may_pass_write():
    read = make_mem_read(HOST_MEMORY, 4, slot_id(0), 6)
    builder = Builder().standard()
    builder.rx("DS0", read)
    builder.tx("UP0", read)
    write = host_write(0)
    completion = make_completion(read, HOST, payload=bytes(16))
    relaxed = Tlp(completion.raw[:1] + bytes([completion.raw[1]]) + bytes([completion.raw[2] | 0x20])
                  + completion.raw[3:])
    builder.rx("UP0", write)
    builder.rx("UP0", relaxed)
    builder.tx("DS0", relaxed)
    builder.tx("DS0", write)
    assert builder.run().violations == []

    builder = Builder().standard()
    builder.rx("DS0", read)
    builder.tx("UP0", read)
    builder.rx("UP0", write)
    builder.rx("UP0", completion)
    builder.tx("DS0", completion)
    builder.tx("DS0", write)
    assert messages(builder.run(), "passed MWr")


def test_split_completions_keep_their_order():
    read = slot_read(0, 2, length=32)
    first, second = answer(read, parts=2)
    builder = Builder().standard()
    builder.rx("DS0", read)
    builder.tx("UP0", read)
    builder.rx("UP0", first)
    builder.rx("UP0", second)
    builder.tx("DS0", second)
    builder.tx("DS0", first)
    assert messages(builder.run(), "passed Cpl")


def serr_enable(builder, functions):
    for function in functions:
        builder.add({"ev": "cfg_write", "function": function, "offset": BRIDGE_CONTROL, "value": 1 << 17,
                     "be": 0x4})


def test_posted_may_not_pass_a_forwarded_error_message_of_its_flow():
    for code in (0x30, 0x31, 0x33):
        error = make_message(code, MRT_TO_RC, slot_id(0))
        for behind in (slot_write(0), make_message(0x18, MRT_TO_RC, slot_id(0))):
            builder = Builder().standard()
            serr_enable(builder, (0, 1))
            builder.rx("DS0", error)
            builder.rx("DS0", behind)
            builder.tx("UP0", behind)
            builder.tx("UP0", error)
            assert messages(builder.run(), f"passed Msg code {code:02x}")

            builder = Builder().standard()
            serr_enable(builder, (0, 1))
            builder.rx("DS0", error)
            builder.rx("DS0", behind)
            builder.tx("UP0", error)
            builder.tx("UP0", behind)
            assert builder.run().violations == []


def test_error_message_forwarded_only_under_serr_enable_of_both_bridges():
    error = make_message(0x31, MRT_TO_RC, slot_id(1))
    for functions in ((), (0,), (2,)):
        for sent in (False, True):
            builder = Builder().standard()
            serr_enable(builder, functions)
            builder.rx("DS1", error)
            if sent:
                builder.tx("UP0", error)
                assert messages(builder.run(), "must be dropped")
            else:
                assert builder.run().violations == []
    builder = Builder().standard()
    serr_enable(builder, (0, 2))
    builder.rx("DS1", error)
    assert messages(builder.run(), "never left")


# tracker

def test_stale_completion_is_dropped():
    read = slot_read(0, 5)
    (completion,) = answer(read)
    builder = Builder().standard()
    builder.rx("DS0", read)
    builder.tx("UP0", read)
    builder.rx("UP0", completion)
    builder.tx("DS0", completion)
    builder.rx("UP0", completion)
    model = builder.run()
    assert model.violations == [] and model.counts["stale"] == 1
    builder.events.pop()
    builder.tx("DS0", completion)
    model = builder.run()
    assert messages(model, "must be dropped")


def test_byte_count_mismatch_is_stale():
    read = slot_read(0, 5, length=16)
    wrong = make_completion(read, HOST, payload=bytes(64), byte_count=60)
    builder = Builder().standard()
    builder.rx("DS0", read)
    builder.tx("UP0", read)
    builder.rx("UP0", wrong)
    model = builder.run(end=False)
    assert model.counts["stale"] == 1


def test_redirected_peer_read_retires_upstream_entry():
    builder = Builder().standard(acs=ACS_RR)
    peer = make_mem_read(slot_window(1), 1, slot_id(0), 4)
    builder.rx("DS0", peer)
    builder.tx("UP0", peer)
    builder.rx("UP0", peer)
    builder.tx("DS1", peer)
    (completion,) = answer(peer, completer=slot_id(1))
    builder.rx("DS1", completion)
    builder.tx("DS0", completion)
    model = builder.run()
    assert model.violations == []
    assert model.tables["UP"] == {} and model.tables["DS1"] == {}


def test_completion_redirect_sends_peer_completion_up():
    builder = Builder().standard(acs=ACS_RR | ACS_CR)
    peer = make_mem_read(slot_window(1), 1, slot_id(0), 4)
    builder.rx("DS0", peer)
    builder.tx("UP0", peer)
    builder.rx("UP0", peer)
    builder.tx("DS1", peer)
    (completion,) = answer(peer, completer=slot_id(1))
    builder.rx("DS1", completion)
    builder.tx("UP0", completion)
    builder.rx("UP0", completion)
    builder.tx("DS0", completion)
    assert builder.run().violations == []


def split_peer_read(parts=2, length=32):
    """DS0 reads DS1's window under both redirects, and the read goes up on
    UP0 and comes back down to DS1. DS1's parts are returned for the test
    to place."""
    builder = Builder().standard(acs=ACS_RR | ACS_CR)
    read = make_mem_read(slot_window(1), length, slot_id(0), 9)
    builder.rx("DS0", read)
    builder.tx("UP0", read)
    builder.rx("UP0", read)
    builder.tx("DS1", read)
    return builder, read, answer(read, parts=parts, completer=slot_id(1))


def parts_up_both_ports(builder, first, second):
    """DS1 sends the first part up on UP0, which the host keeps, and the
    second on UP1 after a move, which the host turns straight back down."""
    builder.rx("DS1", first)
    builder.ack("UP0", builder.tx("UP0", first))
    builder.add({"ev": "bind", "source": "DS1", "path": 1})
    builder.rx("DS1", second)
    builder.tx("UP1", second)
    builder.rx("UP1", second)


def reissue_answer(builder, read):
    """The re-issue comes back down UP1 to DS1, and DS1 answers it in one
    part, which goes up and back down on UP1."""
    builder.rx("UP1", read)
    builder.tx("DS1", read)
    (whole,) = answer(read, completer=slot_id(1))
    builder.rx("DS1", whole)
    builder.tx("UP1", whole)
    builder.rx("UP1", whole)
    return whole


def peer_read_timeout(builder, cycle=None):
    builder.add({"ev": "completion_timeout", "port": "DS0", "requester": slot_id(0), "tag": 9}, cycle=cycle)


def test_later_peer_part_waits_for_the_earlier_part(monkeypatch):
    monkeypatch.setattr(switch, "PEER_PARK_SLOTS", 0)
    builder, read, (first, second) = split_peer_read()
    parts_up_both_ports(builder, first, second)
    builder.rx("UP0", first, cycle=builder.cycle + 1000)
    builder.tx("DS0", first)
    builder.tx("DS0", second)
    model = builder.run()
    assert model.violations == []
    assert model.counts["peer_wait"] == 1 and model.counts["peer_wait_passed"] == 1
    assert model.counts["stale"] == 0


@pytest.mark.parametrize("slots", [0, switch.PEER_PARK_SLOTS], ids=["waiting", "parked"])
def test_later_peer_part_leaving_first_is_caught(monkeypatch, slots):
    monkeypatch.setattr(switch, "PEER_PARK_SLOTS", slots)
    builder, read, (first, second) = split_peer_read()
    builder.rx("UP1", second)
    builder.tx("DS0", second)
    builder.rx("UP0", first)
    builder.tx("DS0", first)
    assert messages(builder.run(), "left while it waited")


def reuse_tag(builder, read, whole_on="UP1"):
    """DS0 gives the read up and sends it again with the same tag. The new
    read goes up and back down to DS1, which answers it in one part with
    other data, and that part goes up and back down on `whole_on`."""
    peer_read_timeout(builder)
    builder.rx("DS0", read)
    builder.tx("UP0", read)
    builder.rx("UP0", read)
    builder.tx("DS1", read)
    whole = make_completion(read, slot_id(1), payload=bytes([0xA5]) * read.request_byte_count(),
                            byte_count=read.request_byte_count(), lower_address=read.address & 0x7F)
    builder.rx("DS1", whole)
    builder.tx(whole_on, whole)
    builder.rx(whole_on, whole)
    return whole


def copy(builder):
    other = Builder(builder.slots)
    other.events = [dict(item) for item in builder.events]
    other.cycle = builder.cycle
    other.seq = dict(builder.seq)
    return other


def test_later_peer_part_waits_until_the_tag_is_reused(monkeypatch):
    """The host never returns the first part. The second waits at the lookup
    with no bound and the third behind it, until DS0 gives the read up and
    reuses its tag. Both are then stale, and the answer to the new read
    alone reaches DS0."""
    monkeypatch.setattr(switch, "PEER_PARK_SLOTS", 0)
    builder, read, (first, second, third, fourth) = split_peer_read(parts=4)
    parts_up_both_ports(builder, first, second)
    builder.rx("DS1", third)
    builder.tx("UP1", third)
    builder.rx("DS1", fourth)
    builder.tx("UP1", fourth)
    builder.rx("UP1", third)
    builder.add({"ev": "note"}, cycle=builder.cycle + 20000)
    early = builder.run(end=False)
    assert early.counts["peer_wait"] == 1 and early.counts["stale"] == 0
    assert len(early.peer_waits["UP1"]) == 2
    builder.tx("DS0", reuse_tag(builder, read))
    model = builder.run()
    assert model.violations == []
    assert model.counts["stale"] == 2 and model.counts["tracked_key_reused"] == 1
    assert not model.peer_waits["UP1"]


def test_earlier_peer_part_behind_the_waiting_part_stays(monkeypatch):
    """The host turns the first part down on the link where the second
    waits, so the first is stuck behind it for as long as the read is
    tracked, and leaving is a fault. A new read with the tag drops both,
    and neither may pass as a part of it."""
    monkeypatch.setattr(switch, "PEER_PARK_SLOTS", 0)
    builder, read, (first, second) = split_peer_read()
    parts_up_both_ports(builder, first, second)
    builder.rx("UP1", first)
    builder.add({"ev": "note"}, cycle=builder.cycle + 10000)
    stuck = copy(builder).run()
    assert messages(stuck, "never completed") and stuck.counts["stale"] == 0
    early = copy(builder)
    early.tx("DS0", first)
    assert messages(early.run(), "left while it waited")
    whole = reuse_tag(builder, read)
    swapped = copy(builder)
    builder.tx("DS0", whole)
    model = builder.run()
    assert model.violations == []
    assert model.counts["stale"] == 2
    swapped.tx("DS0", first)
    assert messages(swapped.run(), "must be dropped")


def test_earlier_peer_part_passes_the_parked_part():
    """The host turns the first part down behind the second on one link.
    The second is set aside, the first passes it, and the second follows."""
    builder, read, (first, second) = split_peer_read()
    builder.rx("UP1", second)
    builder.rx("UP1", first)
    builder.tx("DS0", first)
    builder.tx("DS0", second)
    model = builder.run()
    assert model.violations == []
    assert model.counts["peer_parked"] == 1 and model.counts["stale"] == 0
    swapped, read, (first, second) = split_peer_read()
    swapped.rx("UP1", second)
    swapped.rx("UP1", first)
    swapped.tx("DS0", second)
    swapped.tx("DS0", first)
    assert messages(swapped.run(), "requester expects 128")


def test_parked_peer_part_kept_without_bound():
    """A part set aside follows its earlier part however late the host
    returns it, and a part set aside for good is no fault of the switch."""
    builder, read, (first, second) = split_peer_read()
    builder.rx("UP1", second)
    builder.rx("UP0", first, cycle=builder.cycle + 9000)
    builder.tx("DS0", first)
    builder.tx("DS0", second)
    model = builder.run()
    assert model.violations == []
    assert model.counts["peer_parked"] == 1 and model.counts["stale"] == 0
    forever, read, (first, second) = split_peer_read()
    forever.rx("UP1", second)
    peer_read_timeout(forever, cycle=forever.cycle + 30000)
    model = forever.run()
    assert model.violations == [] and model.counts["stale"] == 0
    assert len(model.peer_parked["UP1"]) == 1


def test_parked_peer_part_never_counts_for_a_new_read():
    """A part set aside when DS0 reuses the tag is stale, also though its
    Byte Count fits the new read once the new read's first part has
    passed."""
    builder, read, (first, second) = split_peer_read()
    parts_up_both_ports(builder, first, second)
    peer_read_timeout(builder, cycle=builder.cycle + 6000)
    builder.rx("DS0", read)
    builder.tx("UP0", read)
    builder.rx("UP0", read)
    builder.tx("DS1", read)
    new_first, new_second = [make_completion(read, slot_id(1), payload=bytes([0xA5]) * 64, byte_count=count,
                                             lower_address=(read.address + offset) & 0x7F)
                             for offset, count in ((0, 128), (64, 64))]
    builder.rx("DS1", new_first)
    builder.tx("UP1", new_first)
    builder.rx("UP1", new_first)
    builder.tx("DS0", new_first)
    passed = copy(builder)
    builder.rx("DS1", new_second)
    builder.tx("UP1", new_second)
    builder.rx("UP1", new_second)
    builder.tx("DS0", new_second)
    model = builder.run()
    assert model.violations == []
    assert model.counts["stale"] == 1 and not model.peer_parked["UP1"]
    passed.tx("DS0", second)
    assert messages(passed.run(), "must be dropped")


def test_host_part_of_the_same_shape_is_stale_at_once():
    builder = Builder().standard()
    read = slot_read(0, 3, length=32)
    first, second = answer(read, parts=2)
    builder.rx("DS0", read)
    builder.tx("UP0", read)
    builder.rx("UP1", second)
    builder.rx("UP0", first)
    builder.tx("DS0", first)
    builder.add({"ev": "completion_timeout", "port": "DS0", "requester": slot_id(0), "tag": 3})
    model = builder.run()
    assert model.violations == []
    assert model.counts["stale"] == 1 and model.counts["peer_wait"] == 0


def test_walk_leaves_a_peer_part_waiting(monkeypatch):
    """The walk re-issues the read on UP1 while the part waits at UP1's
    lookup. A re-issue does not end the read, so the part and the
    re-issue's answer behind it stay until DS0 gives the read up."""
    monkeypatch.setattr(switch, "PEER_PARK_SLOTS", 0)
    builder, read, (first, second) = split_peer_read()
    parts_up_both_ports(builder, first, second)
    builder.link("UP0", False)
    builder.tx("UP1", read)
    reissue_answer(builder, read)
    peer_read_timeout(builder, cycle=builder.cycle + 20000)
    model = builder.run()
    assert model.violations == []
    assert model.counts["stale"] == 0 and len(model.peer_waits["UP1"]) == 2


def test_parked_peer_part_lets_the_reissue_answer_pass():
    builder, read, (first, second) = split_peer_read()
    parts_up_both_ports(builder, first, second)
    builder.link("UP0", False)
    builder.tx("UP1", read)
    builder.tx("DS0", reissue_answer(builder, read))
    model = builder.run()
    assert model.violations == []
    assert model.counts["peer_parked"] == 1 and model.counts["stale"] == 1
    assert model.counts["peer_wait_timeout"] == 0


def test_fifth_later_peer_part_stops_the_ingress():
    """Four later parts are set aside on UP1 and the fifth waits at the
    lookup with a host completion behind it; all follow the first part in
    address order."""
    builder, read, parts = split_peer_read(parts=6, length=96)
    host = slot_read(2, 4)
    builder.rx("DS2", host)
    builder.tx("UP0", host)
    (behind,) = answer(host)
    for part in parts[1:]:
        builder.rx("UP1", part)
    builder.rx("UP1", behind)
    early = builder.run(end=False)
    assert len(early.peer_parked["UP1"]) == 4 and len(early.peer_waits["UP1"]) == 2
    builder.rx("UP0", parts[0])
    for part in parts + [behind]:
        builder.tx("DS2" if part is behind else "DS0", part)
    model = builder.run()
    assert model.violations == []
    assert model.counts["peer_parked"] == 4 and model.counts["peer_wait_passed"] == 5


def test_drain_timeout_discards_parked_peer_parts_of_the_dead_path():
    """The read goes up on UP1 and its second part is set aside at UP1, which
    goes down. The part is discarded with UP1's TLPs and the walk re-issues
    the read on UP0 for all its bytes."""
    builder = Builder().standard(acs=ACS_RR | ACS_CR, mode=1, affinity=0b1)
    read = make_mem_read(slot_window(1), 32, slot_id(0), 9)
    builder.rx("DS0", read)
    builder.tx("UP1", read)
    builder.rx("UP1", read)
    builder.tx("DS1", read)
    first, second = answer(read, parts=2, completer=slot_id(1))
    builder.rx("DS1", first)
    builder.tx("UP0", first)
    builder.rx("DS1", second)
    builder.tx("UP0", second)
    builder.rx("UP1", second)
    builder.link("UP1", False)
    builder.add({"ev": "drain_timeout", "port": "UP1"}, cycle=builder.cycle + 300)
    model = builder.run(end=False)
    assert not model.peer_parked["UP1"] and model.counts["peer_kept"] == 0
    builder.tx("UP0", read)
    builder.rx("UP0", read)
    builder.tx("DS1", read)
    (whole,) = answer(read, completer=slot_id(1))
    builder.rx("DS1", whole)
    builder.tx("UP0", whole)
    builder.rx("UP0", whole)
    builder.tx("DS0", whole)
    model = builder.run()
    assert model.violations == []


def kept_behind_full_park():
    """Five reads of DS0 into DS1's window go up on UP0. DS1 sends each first
    part on UP0, which the host keeps, and each second part on UP1 after a
    move, which the host turns straight back down with a host write to DS2
    behind them. Four second parts are set aside at UP1, and the fifth
    waits at the lookup with the write behind it. UP1 then goes down."""
    builder = Builder().standard(acs=ACS_RR | ACS_CR)
    reads = [make_mem_read(slot_window(1) + 0x400 * index, 32, slot_id(0), 20 + index) for index in range(5)]
    parts = []
    for read in reads:
        builder.rx("DS0", read)
        builder.tx("UP0", read)
        builder.rx("UP0", read)
        builder.tx("DS1", read)
        parts.append(answer(read, parts=2, completer=slot_id(1)))
    for first, _ in parts:
        builder.rx("DS1", first)
        builder.ack("UP0", builder.tx("UP0", first))
    builder.add({"ev": "bind", "source": "DS1", "path": 1})
    for _, second in parts:
        builder.rx("DS1", second)
        builder.ack("UP1", builder.tx("UP1", second))
    for _, second in parts:
        builder.rx("UP1", second)
    write = host_write(2)
    builder.rx("UP1", write)
    builder.link("UP1", False)
    return builder, parts, write


def test_dl_down_keeps_parts_of_reads_on_a_live_path():
    """The five parts are kept across UP1's discard and its return, the
    write that the dead link delivered behind the fifth is discarded, and a
    write on the returned link is not. Once the host returns the first
    parts on UP0, DS0 receives every read in address order."""
    builder, parts, write = kept_behind_full_park()
    builder.add({"ev": "drain_timeout", "port": "UP1"}, cycle=builder.cycle + 300)
    builder.link("UP1", True, cycle=builder.cycle + 2000)
    again = host_write(2, offset=0x40, fill=2)
    builder.rx("UP1", again)
    early = builder.run(end=False)
    assert len(early.peer_parked["UP1"]) == 4 and len(early.peer_waits["UP1"]) == 1
    assert early.counts["peer_kept"] == 5 and early.counts["discarded_behind_kept"] == 1
    for first, second in parts:
        builder.rx("UP0", first, cycle=builder.cycle + 600)
        builder.tx("DS0", first)
        builder.tx("DS0", second)
    builder.tx("DS2", again)
    model = builder.run()
    assert model.violations == []
    leaked = copy(builder)
    leaked.tx("DS2", write)
    assert messages(leaked.run(), "must be dropped")


def test_kept_parts_discarded_when_their_path_goes_down():
    """UP0, which tracks the reads, goes down as well. The kept parts are
    discarded, and the walk re-issues every read whole."""
    builder, parts, write = kept_behind_full_park()
    builder.link("UP0", False, cycle=builder.cycle + 300)
    model = builder.run(end=False)
    assert not model.peer_parked["UP1"] and not model.peer_waits["UP1"]
    assert model.counts["kept_discarded"] == 5 and len(model.reissues) == 5


def test_exactly_one_completion_per_request():
    read = slot_read(0, 5)
    (completion,) = answer(read)
    builder = Builder().standard()
    builder.rx("DS0", read)
    builder.tx("UP0", read)
    model = builder.run()
    assert messages(model, "never completed")


# credits

def test_posted_credit_bound_at_transmit():
    credits = {("UP0", "P"): (1, 0)}
    first, second = slot_write(0, 0), slot_write(1, 0)
    builder = Builder().standard(credits=credits)
    builder.rx("DS0", first)
    builder.rx("DS1", second)
    builder.tx("UP0", first)
    builder.tx("UP0", second)
    assert messages(builder.run(), "exceeded the partner's P hdr credits")

    builder = Builder().standard(credits=credits)
    builder.rx("DS0", first)
    builder.rx("DS1", second)
    builder.tx("UP0", first)
    builder.fc("UP0", "rx", "update", "P", 2, 0)
    builder.tx("UP0", second)
    assert builder.run().violations == []


def test_data_credit_bound():
    credits = {("DS0", "P"): (0, 4)}
    builder = Builder().standard(credits=credits)
    write = host_write(0, size=128)
    builder.rx("UP0", write)
    builder.tx("DS0", write)
    assert messages(builder.run(), "P data credits")


def test_dll_replay_is_not_a_second_tlp():
    builder = Builder().standard()
    builder.link("DS0", False)
    builder.link("DS0", True, seq=4094)
    builder.release(0)
    writes = [host_write(0, 64 * index, fill=index) for index in range(3)]
    for write in writes:
        builder.rx("UP0", write)
    sequences = [builder.tx("DS0", write) for write in writes]
    assert sequences == [4094, 4095, 0]
    for write, seq in zip(writes, sequences):
        builder.tx("DS0", write, seq=seq)
    builder.ack("DS0", 0)
    model = builder.run()
    assert model.violations == [] and model.counts["dll_replay"] == 3


# containment

def test_containment_completes_outstanding_and_later_requests():
    builder = Builder().standard()
    sent = make_mem_read(slot_window(4), 1, HOST, 1)
    queued = make_mem_read(slot_window(4) + 4, 1, HOST, 2)
    posted = host_write(4)
    builder.rx("UP0", sent)
    builder.tx("DS4", sent)
    builder.rx("UP0", queued)
    builder.rx("UP0", posted)
    builder.contain(4)
    later = make_mem_read(slot_window(4) + 8, 1, HOST, 3)
    builder.rx("UP0", later)
    dsp = bdf(INTERNAL_BUS, 4, 0)
    for request in (sent, queued, later):
        builder.tx("UP0", make_completion(request, dsp, status=CPL_UR))
    builder.release(4)
    (late,) = answer(sent, completer=slot_id(4))
    builder.rx("DS4", late)
    model = builder.run()
    assert model.violations == []
    assert model.counts["stale"] == 1


def test_containment_with_completer_abort_policy():
    builder = Builder().standard()
    builder.add({"ev": "cfg", "slot_ctl": {"4": 0x1F}})
    read = make_mem_read(slot_window(4), 1, HOST, 1)
    builder.contain(4)
    builder.rx("UP0", read)
    builder.tx("UP0", make_completion(read, bdf(INTERNAL_BUS, 4, 0), status=CPL_UR))
    assert messages(builder.run(), "expected CA")


def test_posted_write_to_contained_slot_must_drop():
    builder = Builder().standard()
    builder.contain(2)
    write = host_write(2)
    builder.rx("UP0", write)
    builder.tx("DS2", write)
    assert messages(builder.run(), "must be dropped")


def test_race_of_real_and_synthesized_completion():
    read = make_mem_read(slot_window(6), 1, HOST, 1)
    (real,) = answer(read, completer=slot_id(6))
    synthesized = make_completion(read, bdf(INTERNAL_BUS, 6, 0), status=CPL_UR)
    for second in (None, real):
        builder = Builder().standard()
        builder.rx("UP0", read)
        builder.tx("DS6", read)
        builder.rx("DS6", real)
        builder.contain(6)
        builder.tx("UP0", synthesized if second is None else real)
        if second is not None:
            builder.tx("UP0", synthesized)
        model = builder.run()
        assert (model.violations == []) == (second is None), model.violations


def test_slot_link_loss_contains_and_rejects():
    builder = Builder().standard()
    read = make_mem_read(slot_window(3), 1, HOST, 1)
    builder.rx("UP0", read)
    builder.tx("DS3", read)
    builder.link("DS3", False)
    builder.tx("UP0", make_completion(read, bdf(INTERNAL_BUS, 3, 0), status=CPL_UR))
    model = builder.run()
    assert model.violations == [] and model.contained[3]


def test_link_disable_is_no_link_loss_trigger():
    builder = Builder().standard()
    read = make_mem_read(slot_window(3), 1, HOST, 1)
    builder.rx("UP0", read)
    builder.tx("DS3", read)
    builder.add({"ev": "cfg_write", "function": 4, "offset": 0x058, "value": 1 << 4, "be": 0x1})
    builder.link("DS3", False)
    builder.tx("UP0", make_completion(read, bdf(INTERNAL_BUS, 3, 0), status=CPL_UR))
    model = builder.run()
    assert model.violations == [] and not model.contained[3]


def test_hot_reset_of_a_slot_contains_without_the_link_trigger():
    builder = Builder().standard()
    builder.add({"ev": "cfg", "slot_ctl": {"3": 0}})
    builder.add({"ev": "note", "port": "DS3", "hot_reset": True})
    builder.release(3)
    builder.link("DS3", False)
    builder.add({"ev": "note", "port": "DS3", "hot_reset": False})
    model = builder.run()
    assert model.violations == [] and model.contained[3]
    builder.release(3)
    assert not builder.run().contained[3]


def test_hot_reset_from_host_resets_bridges_but_not_sticky_or_vendor_state():
    builder = Builder().standard()
    builder.add({"ev": "cfg", "slot_ctl": {"1": 0x13}, "mode": 1})
    builder.add({"ev": "cfg_write", "function": 2, "offset": 0x108, "value": 1 << 20, "be": 0xF})
    read = make_mem_read(slot_window(1), 1, HOST, 1)
    builder.rx("UP0", read)
    builder.add({"ev": "hot_reset", "port": "UP0"})
    model = builder.run()
    assert model.violations == []
    bridge = model.config.dsp[1]
    assert bridge.secondary == 0 and not bridge.memory_enable and bridge.read(0x050) == 0x2810
    assert bridge.read(0x108) == 1 << 20 and model.config.slot_ctl[1] == 0x13 and model.config.mode == 1


def test_hot_reset_from_host_keeps_the_other_link_and_lets_in_flight_tlps_leave_on_either_path():
    credits = {("UP1", "P"): (8, 64)}
    builder = Builder().standard(credits=credits)
    first, second, third = (slot_write(0, 64 * index, fill=index + 1) for index in range(3))
    for write in (first, second, third):
        builder.rx("DS0", write)
    builder.add({"ev": "hot_reset", "port": "UP0"})
    builder.fc("UP1", "rx", "update", "P", 9, 68)
    # active/standby binds slot 0 to UP0, yet what was in flight may leave
    # on UP1 with UP1's credits and sequence numbers kept, or be lost
    builder.tx("UP1", first)
    builder.tx("UP0", second)
    model = builder.run()
    assert model.violations == []
    assert model.tx_credit["UP1"].available(0, "hdr") == 8


def test_malformed_tlp_from_slot_is_dropped_and_contains():
    builder = Builder().standard()
    too_long = make_mem_write(HOST_MEMORY, bytes(256), slot_id(1))
    builder.rx("DS1", too_long)
    model = builder.run()
    assert model.violations == [] and model.contained[1]
    assert model.counts["malformed"] == 1


# host memory

def test_host_memory_keeps_each_source_last_write():
    builder = Builder().standard()
    writes = [slot_write(0, 0, size=8, fill=value) for value in (1, 2)]
    other = make_mem_write(HOST_MEMORY, bytes([7]) * 8, slot_id(1))
    for write in writes + [other]:
        builder.rx(write.requester_id == slot_id(0) and "DS0" or "DS1", write)
    for write in writes + [other]:
        builder.tx("UP0", write)
    builder.host_memory(HOST_MEMORY, bytes([2]) * 8)
    assert builder.run().violations == []
    builder.events.pop()
    builder.host_memory(HOST_MEMORY, bytes([1]) * 8)
    assert messages(builder.run(), "memory 0x10000000 holds 01")


# queries

def test_queries_name_pending_and_allowed_tlps():
    builder = Builder().standard()
    write, read = slot_write(0), slot_read(0, 1)
    builder.rx("DS0", write)
    builder.rx("DS0", read)
    model = builder.run(end=False)
    assert [tlp.raw for tlp in model.expected("UP1")] == [write.raw, read.raw]
    assert [tlp.raw for tlp in model.allowed_next("UP0")] == [write.raw]
    assert model.to_drop() == []


def test_nothing_held_for_a_failed_slot_reaches_the_new_module():
    builder = Builder().standard()
    write = host_write(5)
    builder.rx("UP0", write)
    builder.contain(5)
    builder.link("DS5", False)
    builder.release(5)
    builder.link("DS5", True)
    builder.tx("DS5", write)
    assert messages(builder.run(), "must be dropped")


def test_slot_control_write_keeps_the_bytes_not_enabled():
    builder = Builder().standard()
    builder.add({"ev": "cfg_write", "function": 0, "offset": 0x240 + 4 * 3, "value": 0x100, "be": 0x2})
    model = builder.run()
    assert model.config.slot_ctl[3] == 0xF and not model.contained[3]
