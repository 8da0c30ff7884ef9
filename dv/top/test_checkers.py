from model.builder import HOST, HOST_MEMORY, slot_id, slot_window
from model.tlp import ATTR_RO, make_completion, make_mem_read, make_mem_write
from top.checkers import HostOrder, Invariants


def write(slot, fill, attr=0):
    return make_mem_write(HOST_MEMORY + 64 * fill, bytes([fill]) * 16, slot_id(slot), attr=attr)


def test_request_needs_exactly_one_completion():
    check = Invariants()
    read = make_mem_read(slot_window(0), 4, HOST, 1)
    answer = make_completion(read, slot_id(0), payload=bytes(16))
    check.tlp(1, "UP0", "rx", read.raw)
    check.tlp(2, "DS0", "tx", read.raw, seq=0)
    check.tlp(3, "DS0", "rx", answer.raw)
    check.tlp(4, "UP0", "tx", answer.raw, seq=0)
    check.finish(5)
    assert check.errors == []
    check.tlp(6, "UP0", "tx", answer.raw, seq=1)
    assert any("second completion" in error for error in check.errors)
    lone = Invariants()
    lone.tlp(1, "UP0", "rx", read.raw)
    lone.finish(2)
    assert any("no completion" in error for error in lone.errors)


def test_posted_order_within_a_flow():
    check = Invariants()
    first, second = write(0, 1), write(0, 2)
    check.tlp(1, "DS0", "rx", first.raw)
    check.tlp(2, "DS0", "rx", second.raw)
    check.tlp(3, "UP0", "tx", second.raw, seq=0)
    check.tlp(4, "UP1", "tx", first.raw, seq=0)
    assert any("passed posted" in error for error in check.errors)
    relaxed = Invariants()
    late = write(0, 2, attr=ATTR_RO)
    relaxed.tlp(1, "DS0", "rx", first.raw)
    relaxed.tlp(2, "DS0", "rx", late.raw)
    relaxed.tlp(3, "UP0", "tx", late.raw, seq=0)
    relaxed.tlp(4, "UP0", "tx", first.raw, seq=1)
    assert relaxed.errors == []
    flows = Invariants()
    other = write(1, 3)
    flows.tlp(1, "DS0", "rx", first.raw)
    flows.tlp(2, "DS1", "rx", other.raw)
    flows.tlp(3, "UP0", "tx", other.raw, seq=0)
    flows.tlp(4, "UP0", "tx", first.raw, seq=1)
    assert flows.errors == []


def test_credits_at_both_transmitters():
    check = Invariants()
    check.fc(1, "UP0", "rx", "init1", 0, 1, 0)
    check.fc(1, "UP0", "tx", "init1", 0, 1, 0)
    check.tlp(2, "UP0", "tx", write(0, 1).raw, seq=0)
    check.tlp(3, "UP0", "tx", write(0, 2).raw, seq=1)
    check.tlp(4, "UP0", "rx", write(0, 3).raw)
    assert len(check.errors) == 1 and "switch exceeded" in check.errors[0]
    check.tlp(5, "UP0", "rx", write(0, 4).raw)
    assert "partner exceeded" in check.errors[-1]
    check.tlp(6, "UP0", "tx", write(0, 1).raw, seq=0)
    assert len(check.errors) == 2


def test_transaction_id_once_per_live_upstream_link():
    check = Invariants()
    read = make_mem_read(HOST_MEMORY, 32, slot_id(0), 5)
    first = make_completion(read, HOST, payload=bytes(64), byte_count=128)
    check.tlp(1, "UP0", "tx", read.raw, seq=0)
    check.tlp(2, "UP0", "rx", first.raw)
    check.tlp(3, "UP0", "tx", read.raw, seq=1)
    assert any("outstanding on this link" in error for error in check.errors)
    answered = Invariants()
    answered.tlp(1, "UP0", "tx", read.raw, seq=0)
    answered.tlp(2, "UP0", "rx", make_completion(read, HOST, payload=bytes(128)).raw)
    answered.tlp(3, "UP0", "tx", read.raw, seq=1)
    assert answered.errors == []
    moved = Invariants()
    moved.tlp(1, "UP0", "tx", read.raw, seq=0)
    moved.tlp(2, "UP1", "tx", read.raw, seq=0)
    moved.link(3, "UP0", False)
    moved.link(4, "UP0", True)
    moved.tlp(5, "UP0", "tx", read.raw, seq=0)
    assert moved.errors == []
    moved.tlp(6, "UP1", "tx", read.raw, seq=1)
    assert len(moved.errors) == 1


def host_view(events):
    check = HostOrder()
    for cycle, kind, port, *rest in events:
        if kind == "tlp":
            direction, tlp, seq = rest
            item = {"ev": "tlp", "cycle": cycle, "port": port, "dir": direction, "tlp": tlp.raw.hex()}
            if seq is not None:
                item["seq"] = seq
        elif kind == "ack":
            item = {"ev": "ack", "cycle": cycle, "port": port, "seq": rest[0], "kind": "ack"}
        else:
            item = {"ev": "link", "cycle": cycle, "port": port, "up": rest[0]}
        check.event(item)
    return check.finish()


def test_host_order_replay_sends_older_writes_first():
    first, second, third = write(0, 1), write(0, 2), write(0, 3)
    received = [(1, "tlp", "DS0", "rx", tlp, None) for tlp in (first, second, third)]
    sent = [(2, "tlp", "UP0", "tx", first, 0), (3, "tlp", "UP0", "tx", second, 1), (4, "link", "UP0", False)]
    replayed = [(5, "tlp", "UP1", "tx", first, 0), (6, "tlp", "UP1", "tx", second, 1),
                (7, "tlp", "UP1", "tx", third, 2)]
    assert host_view(received + sent + replayed) == []
    passed = [(5, "tlp", "UP1", "tx", first, 0), (6, "tlp", "UP1", "tx", third, 1),
              (7, "tlp", "UP1", "tx", second, 2)]
    errors = host_view(received + sent + passed)
    assert len(errors) == 1 and "still to be delivered" in errors[0] and errors[0].startswith("cycle 6 UP1")
    relaxed = write(0, 3, attr=ATTR_RO)
    received[2] = (1, "tlp", "DS0", "rx", relaxed, None)
    passed[1] = (6, "tlp", "UP1", "tx", relaxed, 1)
    assert host_view(received + sent + passed) == []


def test_host_order_copy_after_acknowledgement():
    first = write(0, 1)
    events = [(1, "tlp", "DS0", "rx", first, None), (2, "tlp", "UP0", "tx", first, 0)]
    late = events + [(150, "ack", "UP0", 0), (200, "link", "UP0", False), (210, "tlp", "UP1", "tx", first, 0)]
    assert host_view(late) == []
    early = events + [(100, "ack", "UP0", 0), (200, "link", "UP0", False), (210, "tlp", "UP1", "tx", first, 0)]
    errors = host_view(early)
    assert len(errors) == 1 and "acknowledged in cycle 100" in errors[0]
    live = events + [(210, "tlp", "UP1", "tx", first, 0)]
    assert "stayed up" in host_view(live)[0]


def test_host_order_every_write_and_completion_delivered():
    lost = host_view([(1, "tlp", "DS0", "rx", write(0, 1), None)])
    assert len(lost) == 1 and "never left the switch" in lost[0]
    read = make_mem_read(slot_window(0), 4, HOST, 1)
    answer = make_completion(read, slot_id(0), payload=bytes(16))
    missing = host_view([(1, "tlp", "DS0", "rx", answer, None), (2, "tlp", "DS1", "tx", answer, 0)])
    assert len(missing) == 1 and "never reached the host" in missing[0]


def test_transaction_id_freed_by_a_peer_completion_past_the_host():
    read = make_mem_read(slot_window(1), 32, slot_id(0), 6)
    first, second = (make_completion(read, slot_id(1), payload=bytes(64), byte_count=count) for count in (128, 64))

    def reflected(parts):
        check = Invariants()
        check.tlp(1, "UP0", "tx", read.raw, seq=0)
        check.tlp(2, "UP0", "rx", read.raw)
        check.tlp(3, "DS1", "tx", read.raw, seq=0)
        for index, part in enumerate(parts):
            check.tlp(4 + index, "DS1", "rx", part.raw)
            check.tlp(4 + index, "DS0", "tx", part.raw, seq=index)
        check.tlp(9, "UP0", "tx", read.raw, seq=1)
        return check.errors

    assert reflected([first, second]) == []
    assert any("outstanding on this link" in error for error in reflected([first]))
    kept = Invariants()
    kept.tlp(1, "UP0", "tx", read.raw, seq=0)
    kept.tlp(2, "DS1", "rx", first.raw)
    kept.tlp(3, "DS0", "tx", first.raw, seq=0)
    kept.tlp(4, "DS1", "rx", second.raw)
    kept.tlp(5, "DS0", "tx", second.raw, seq=1)
    kept.tlp(6, "UP0", "tx", read.raw, seq=1)
    assert any("outstanding on this link" in error for error in kept.errors)
    redirected = Invariants()
    redirected.tlp(1, "UP0", "tx", read.raw, seq=0)
    redirected.tlp(2, "UP0", "rx", read.raw)
    redirected.tlp(3, "DS1", "rx", first.raw)
    redirected.tlp(4, "UP0", "tx", first.raw, seq=1)
    redirected.tlp(5, "UP0", "rx", first.raw)
    redirected.tlp(6, "DS0", "tx", first.raw, seq=0)
    redirected.tlp(7, "UP0", "tx", read.raw, seq=2)
    assert any("outstanding on this link" in error for error in redirected.errors)
