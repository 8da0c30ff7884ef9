from collections import defaultdict

from model.switch import CreditCheck, logical
from model.tlp import CLS_CPL, CLS_NP, CLS_P, CPL_SC, Tlp, bdf_text
from model.trace import read_trace

SEQ_MOD = 4096


class Invariants:
    """The three properties that hold in every test, checked at the port
    boundaries independently of the transaction model:

    - every non-posted request gets exactly one completion;
    - no source's posted TLP is passed within its flow where the ordering
      rules forbid it;
    - no transmitter exceeds the credits its partner advertised;
    - no Transaction ID is outstanding twice at the host on one live
      upstream link."""

    def __init__(self):
        self.errors = []
        self.reset()

    def reset(self, cycle=0):
        self.outstanding = {}
        self.failovers = 0
        self.switch_credit = defaultdict(CreditCheck)
        self.partner_credit = defaultdict(CreditCheck)
        self.next_seq = {}
        self.received = defaultdict(list)
        self.arrival = 0
        self.left = defaultdict(list)
        self.host_ids = defaultdict(dict)

    def error(self, cycle, port, text):
        self.errors.append(f"cycle {cycle} {port}: {text}")

    # port events

    def link(self, cycle, port, up):
        self.switch_credit[port].reset()
        self.partner_credit[port].reset()
        self.next_seq[port] = 0
        # the host's root port forgets what it owed on a link that went down
        self.host_ids.pop(port, None)
        if up:
            return
        if port.startswith("UP"):
            self.failovers += 1
            return
        for key in [key for key in self.outstanding if key[0] == port]:
            del self.outstanding[key]

    def fc(self, cycle, port, direction, kind, cls, hdr, data):
        target = self.switch_credit if direction == "rx" else self.partner_credit
        target[port].advertise(kind, cls, hdr, data)

    def ack(self, cycle, port, seq, kind="ack"):
        pass

    def tlp(self, cycle, port, direction, data, seq=None, status="good"):
        if status != "good":
            return
        tlp = Tlp(data)
        if direction == "rx":
            self._credit(cycle, port, self.partner_credit[port], tlp, "partner")
            if tlp.is_completion and port.startswith("UP"):
                self._host_completion(port, tlp)
            elif tlp.cls == CLS_NP and port.startswith("UP"):
                self._host_reflects(port, tlp)
            self._request_in(cycle, port, tlp)
            self._arrive(port, tlp)
            return
        if seq is not None:
            expected = self.next_seq.get(port, 0)
            if seq != expected:
                return
            self.next_seq[port] = (seq + 1) % SEQ_MOD
        self._credit(cycle, port, self.switch_credit[port], tlp, "switch")
        if tlp.is_completion:
            self._completion_out(cycle, port, tlp)
            if not port.startswith("UP") and not self._source(tlp).startswith("UP"):
                self._peer_completion(tlp)
        elif tlp.cls == CLS_NP and port.startswith("UP"):
            self._host_request(cycle, port, tlp)
        self._leave(cycle, port, tlp)

    # credits at every transmit interface

    def _credit(self, cycle, port, check, tlp, who):
        exceeded = check.consume(tlp.cls, tlp.data_credits)
        if exceeded:
            self.error(cycle, port, f"{who} exceeded advertised {('P', 'NP', 'Cpl')[tlp.cls]} "
                                    f"{'/'.join(exceeded)} credits with {tlp.describe()}")

    # one completion per request

    def _request_in(self, cycle, port, tlp):
        if tlp.cls != CLS_NP:
            return
        for (other, rid, tag), state in self.outstanding.items():
            if (rid, tag) == tlp.key and other != logical(port):
                return
        self.outstanding[(logical(port),) + tlp.key] = {"remaining": tlp.request_byte_count(),
                                                        "read": tlp.is_mem_read, "done": False}

    def _completion_out(self, cycle, port, tlp):
        key = (logical(port),) + tlp.key
        state = self.outstanding.get(key)
        if state is None:
            return
        if state["done"]:
            if port.startswith("UP") and self.failovers:
                return
            self.error(cycle, port, f"second completion {tlp.describe()}")
            return
        if tlp.status != CPL_SC or not state["read"]:
            state["done"] = True
            return
        carried = 4 * tlp.length_dw - (tlp.lower_address & 3) if tlp.has_data else 0
        if tlp.byte_count <= carried:
            state["done"] = True
        else:
            state["remaining"] -= carried

    # Transaction IDs outstanding at the host, per upstream link

    def _host_request(self, cycle, port, tlp):
        outstanding = self.host_ids[port]
        earlier = outstanding.get(tlp.key)
        if earlier is not None:
            self.error(cycle, port, f"{tlp.describe()} reached the host while the same Transaction ID, "
                                    f"sent in cycle {earlier[0]}, was outstanding on this link")
        outstanding[tlp.key] = [cycle, tlp.request_byte_count() if tlp.is_mem_read else 0, False]

    def _host_completion(self, port, tlp):
        # the host may answer on the other link, so the answer ends the
        # request wherever it is outstanding, its own link first
        for link in (port, self._other(port)):
            if self._answer(link, tlp):
                return

    def _host_reflects(self, port, tlp):
        for link in (port, self._other(port)):
            state = self.host_ids.get(link, {}).get(tlp.key)
            if state is not None:
                state[2] = True
                return

    def _peer_completion(self, tlp):
        # without P2P Completion Redirect the completer's answer to a request
        # that the host turned back goes from slot to slot, and ends the
        # request at the host without passing it
        for link in ("UP0", "UP1"):
            state = self.host_ids.get(link, {}).get(tlp.key)
            if state is not None and state[2] and self._answer(link, tlp):
                return

    def _answer(self, link, tlp):
        state = self.host_ids.get(link, {}).get(tlp.key)
        if state is None:
            return False
        if tlp.status == CPL_SC and tlp.has_data and state[1]:
            carried = 4 * tlp.length_dw - (tlp.lower_address & 3)
            if tlp.byte_count > carried:
                state[1] -= carried
                return True
        del self.host_ids[link][tlp.key]
        return True

    @staticmethod
    def _other(port):
        return "UP1" if port == "UP0" else "UP0"

    def _source(self, tlp):
        waiting = self.received.get(tlp.raw)
        return waiting[0][1] if waiting else ""

    # posted order within a flow

    def _arrive(self, port, tlp):
        self.arrival += 1
        self.received[tlp.raw].append((self.arrival, port, tlp))

    def _leave(self, cycle, port, tlp):
        waiting = self.received.get(tlp.raw)
        if not waiting:
            return
        arrival, source, _ = waiting.pop(0)
        flow = (source, logical(port))
        sent = self.left[flow]
        if tlp.cls == CLS_P:
            for other_arrival, other in sent:
                if other_arrival > arrival and not self._may_pass(other, tlp):
                    self.error(cycle, port, f"{other.describe()} from {source} passed posted "
                                            f"{tlp.describe()}")
                    break
        sent.append((arrival, tlp))
        if len(sent) > 512:
            del sent[:256]

    @staticmethod
    def _may_pass(later, posted):
        if later.cls in (CLS_P, CLS_CPL) and later.ro:
            return True
        if later.ido:
            own = later.completer_id if later.is_completion else later.requester_id
            return own != posted.requester_id
        return False

    def finish(self, cycle, quiescent=True):
        if not quiescent:
            return
        for (port, rid, tag), state in self.outstanding.items():
            if not state["done"]:
                self.error(cycle, port, f"request tag {tag} of {rid:04x} got no completion")


LATE_ACK_CYCLES = 64
UP_PORTS = ("UP0", "UP1")
HOST_BUS = 0
ORDER_ERRORS_SHOWN = 3


class HostOrder:
    """Posted writes and completions of the slots as the host sees them,
    from the port trace. Each requester's posted writes are numbered in the
    order the switch received them. A write may reach the host more than
    once after a failover, but its first copies and its last copies must
    each arrive in that order, so no write reaches the host while an
    earlier write of its requester is still to be delivered (a write with
    Relaxed Ordering set may pass). Every write leaves the switch, every
    completion for the host reaches it, and a copy follows another only
    when the link of the earlier copy went down with it unacknowledged, or
    acknowledged at most 64 cycles before the DL-down."""

    def __init__(self):
        self.errors = []
        self.instances = []
        self.by_body = defaultdict(list)
        self.writes = defaultdict(list)
        self.next_seq = {}
        self.unacked = {port: [] for port in UP_PORTS}
        self.recent = {port: [] for port in UP_PORTS}
        self.arrival = 0

    def event(self, item):
        kind = item["ev"]
        port = item.get("port")
        if kind == "reset":
            self.__init__()
        elif kind == "link":
            self.next_seq.pop((port, "rx"), None)
            self.next_seq.pop((port, "tx"), None)
            if port in UP_PORTS and not item["up"]:
                self._link_down(port, item["cycle"])
        elif kind == "ack" and port in UP_PORTS:
            self._ack(port, item["cycle"], item["seq"])
        elif kind == "tlp" and item.get("status", "good") == "good" and self._new(item):
            body = bytes.fromhex(item["tlp"])
            tlp = Tlp(body)
            posted = tlp.is_mem_write
            upward = tlp.is_completion and tlp.requester_id >> 8 == HOST_BUS
            if not (posted or upward):
                return
            if port.startswith("DS") and item["dir"] == "rx":
                self._received(item["cycle"], port, tlp, posted)
            elif item["dir"] == "tx":
                self._sent(item["cycle"], port, item.get("seq"), body)

    def _new(self, item):
        seq = item.get("seq")
        if seq is None:
            return True
        key = (item["port"], item["dir"])
        expected = self.next_seq.get(key, 0)
        if seq != expected:
            return False
        self.next_seq[key] = (seq + 1) % SEQ_MOD
        return True

    def _received(self, cycle, port, tlp, posted):
        instance = {"tlp": tlp, "port": port, "cycle": cycle, "arrivals": [], "left": False}
        self.instances.append(instance)
        self.by_body[tlp.raw].append(instance)
        if posted:
            self.writes[tlp.requester_id].append(instance)

    def _sent(self, cycle, port, seq, body):
        instances = self.by_body.get(body)
        if not instances:
            return
        # a repeated body belongs to the newest instance received so far
        instance = instances[-1]
        instance["left"] = True
        if port not in UP_PORTS:
            return
        self.arrival += 1
        copy = {"cycle": cycle, "port": port, "seq": seq, "order": self.arrival, "acked": None, "down": None}
        instance["arrivals"].append(copy)
        self.unacked[port].append(copy)

    def _ack(self, port, cycle, seq):
        unacked = self.unacked[port]
        recent = self.recent[port]
        while unacked and (seq - unacked[0]["seq"]) % SEQ_MOD < SEQ_MOD // 2:
            copy = unacked.pop(0)
            copy["acked"] = cycle
            recent.append(copy)
        # only an ACK close to the DL-down lets its TLP be sent again
        while recent and cycle - recent[0]["acked"] > LATE_ACK_CYCLES:
            recent.pop(0)

    def _link_down(self, port, cycle):
        for copy in self.unacked[port] + self.recent[port]:
            copy["down"] = cycle
        self.unacked[port] = []
        self.recent[port] = []

    def finish(self):
        for instance in self.instances:
            self._delivery(instance)
        for requester, writes in self.writes.items():
            self._order(requester, writes)
        return self.errors

    def _delivery(self, instance):
        tlp = instance["tlp"]
        arrivals = instance["arrivals"]
        described = f"{tlp.describe()} received on {instance['port']} in cycle {instance['cycle']}"
        if not instance["left"]:
            self.errors.append(f"{described} never left the switch")
            return
        if tlp.is_completion and not arrivals:
            self.errors.append(f"{described} never reached the host")
            return
        for copy, again in zip(arrivals, arrivals[1:]):
            owed = copy["down"] is not None and (copy["acked"] is None
                                                 or copy["down"] - copy["acked"] <= LATE_ACK_CYCLES)
            if owed:
                continue
            if copy["acked"] is None:
                why = "on a link that stayed up"
            else:
                why = f"acknowledged in cycle {copy['acked']}"
            self.errors.append(f"cycle {again['cycle']} {again['port']}: {described} reached the host again, "
                               f"its copy of cycle {copy['cycle']} on {copy['port']} {why}")

    def _order(self, requester, writes):
        # the latest first and last copies of the earlier writes, and the
        # write that holds each
        first_max = last_max = None
        found = 0
        for instance in writes:
            arrivals = instance["arrivals"]
            if not arrivals:
                continue
            first, last = arrivals[0], arrivals[-1]
            if not instance["tlp"].ro:
                for name, copy, earlier in (("first", first, first_max), ("last", last, last_max)):
                    if earlier is None or earlier[0]["order"] < copy["order"]:
                        continue
                    older = earlier[1]
                    found += 1
                    if found > ORDER_ERRORS_SHOWN:
                        break
                    self.errors.append(
                        f"cycle {copy['cycle']} {copy['port']}: {instance['tlp'].describe()}, received on "
                        f"{instance['port']} in cycle {instance['cycle']}, "
                        f"reached the host while the earlier {older['tlp'].describe()}, received in cycle "
                        f"{older['cycle']}, was still to be delivered ({name} copy in cycle "
                        f"{earlier[0]['cycle']} on {earlier[0]['port']})")
                    break
            if first_max is None or first["order"] > first_max[0]["order"]:
                first_max = (first, instance)
            if last_max is None or last["order"] > last_max[0]["order"]:
                last_max = (last, instance)
        if found > ORDER_ERRORS_SHOWN:
            self.errors.append(f"{bdf_text(requester)}: {found - ORDER_ERRORS_SHOWN} more posted writes reached "
                               f"the host ahead of an earlier write still to be delivered")


def host_order_problems(path):
    """The host's view of posted order and delivery over a whole trace."""
    checker = HostOrder()
    for item in read_trace(path):
        checker.event(item)
    return checker.finish()
