Registers
---------

The switch has nine configuration functions: the upstream bridge (function
index 0) and one downstream bridge per slot (index 1 + k for slot k). Each is
a Type 1 function with the PCI Express Capability and AER, and every
downstream bridge adds the ACS extended capability. The upstream bridge
carries the vendor-specific extended capability (VSEC) that holds the failover,
containment and error-counting controls. Layouts follow the PCI Express Base
Specification, so only the implemented fields, their reset values and the
choices the specification leaves open are listed here. A field that is not
listed reads zero and ignores writes.

Access codes are RO (read only), RW (read and write), RW1C (a one written
clears the bit), WO (write only, reads zero), W1P (a one written produces a
one-cycle pulse, reads zero) and WC (any write with at least one byte enable
clears the whole register). Byte enables apply to every access, so a field is
written only from enabled bytes. A hardware event that sets a RW1C bit in the
same cycle as a write clears it leaves the bit set. RWS, RW1CS and ROS are the
sticky forms of RW, RW1C and RO. A hot reset received from the host returns
every other field of the nine functions to its reset value, while sticky
fields, the VSEC and the APB-only state keep theirs. Only ``rst_n`` resets
them all.

Address map
~~~~~~~~~~~

==========  ============================  ===================================
offset      structure                     functions
==========  ============================  ===================================
000h-03Fh   Type 1 header                 all
040h-047h   PCI Power Management          all
048h-083h   PCI Express Capability        all
100h-12Bh   AER                           all
140h-147h   ACS                           downstream bridges
200h-33Fh   VSEC                          upstream bridge
==========  ============================  ===================================

The capability list runs 040h, 048h. The extended list starts with AER at
100h, which points to ACS at 140h on a downstream bridge and to the VSEC at
200h on the upstream bridge.

APB reaches the same space. ``paddr[15:12]`` selects the function index and
``paddr[11:0]`` is the configuration offset, so a VSEC register has the same
address over APB as in the configuration space of the upstream bridge. APB
writes are accepted only in the VSEC range of function 0. An APB write
anywhere else, or any access to a function index above ``NUM_SLOTS``, ends
with PSLVERR and changes nothing. APB reads of the other ranges return the
register contents without side effects.

Configuration requests
~~~~~~~~~~~~~~~~~~~~~~

Configuration requests reach the switch's functions through the management
port as Type 0 requests. A request whose bus number equals the upstream
bridge's Secondary Bus Number (when that number is non-zero) addresses the
internal bus, where device k is the downstream bridge of slot k. Any other
Type 0 request addresses the upstream bridge, whatever its device number. The
upstream bridge captures the bus and device numbers of every Type 0
configuration write it completes and uses them as its own ID. A hot reset from
the host clears the captured numbers, as ``rst_n`` does, because they are not
sticky and a hot reset is a conventional reset (PCI Express Base
Specification, Revision 4.0, section 6.6.1). Messages that the switch sends
before the host's next configuration write therefore carry bus and device 0.

The request gets Unsupported Request, and is not applied, in the following
cases:

- it is a Type 1 request;
- its function number is not 0 (no function implements ARI).

Each of these is logged as an Unsupported Request in the AER of the upstream
bridge, with the request header. A poisoned write is not applied and gets
Unsupported Request as well, as the PCI Express Base Specification, Revision
4.0, section 2.7.2.2 requires of a poisoned configuration write. Its error is
Poisoned TLP Received, logged in the upstream bridge with the header. A
poisoned write that also meets one of the cases above is logged as an
Unsupported Request only, because section 6.2.3.2.3 of the same
specification ranks Unsupported Request above Poisoned TLP Received. Both
are logged by the configuration space, and the ingress of the upstream port
logs no Poisoned TLP Received for a configuration request that it routes to
the switch's own functions. Completions carry the completer ID of the
addressed function (the request's bus, device and function numbers for an
Unsupported Request), the requester ID, tag, traffic class and attributes of
the request, a byte count of 4 and a lower address of 0. A successful read
returns one data dword.

A Type 1 request to the internal bus for a device number of ``NUM_SLOTS`` or
above does not reach the management port. The ingress answers it with
Unsupported Request and the upstream bridge's Completer ID (its primary bus
number, device 0, function 0). A configuration request whose Length is not one
dword or whose Last DW BE is not zero is a Malformed TLP, which the ingress
drops without a completion.

Requests are served one at a time, from their arrival at the management port
to the completion about eight cycles later, which configuration traffic never
notices.

Type 1 header
~~~~~~~~~~~~~

==========  ========================  ======  ======  ==========  ===================================================
offset      field                     bits    access  reset       meaning
==========  ========================  ======  ======  ==========  ===================================================
000h        Vendor ID                 15:0    RO      parameter   ``VENDOR_ID``, C157h by default
000h        Device ID                 31:16   RO      parameter   0100h upstream, 0101h downstream by default
004h        Command                   0       RW      0           I/O Space Enable
004h        Command                   1       RW      0           Memory Space Enable
004h        Command                   2       RW      0           Bus Master Enable
004h        Command                   6       RW      0           Parity Error Response
004h        Command                   8       RW      0           SERR# Enable
004h        Command                   10      RW      0           Interrupt Disable (hot-plug interrupt of the bridge)
004h        Status                    19      RO      0           Interrupt Status, downstream bridges
004h        Status                    20      RO      1           Capabilities List
004h        Status                    30      RW1C    0           Signaled System Error
004h        Status                    31      RW1C    0           Detected Parity Error (poisoned TLP received on an upstream port)
008h        Class Code                31:8    RO      060400h     PCI-to-PCI bridge
00Ch        Cache Line Size           7:0     RW      0
00Ch        Header Type               23:16   RO      01h
018h        Primary Bus Number        7:0     RW      0
018h        Secondary Bus Number      15:8    RW      0           the internal bus on the upstream bridge
018h        Subordinate Bus Number    23:16   RW      0
01Ch        I/O Base                  7:0     RW      01h         bits 7:4 RW, 32-bit I/O addressing
01Ch        I/O Limit                 15:8    RW      01h         bits 15:12 RW
01Ch        Secondary Status          30      RW1C    0           Received System Error (ERR_FATAL or ERR_NONFATAL from below)
01Ch        Secondary Status          31      RW1C    0           Detected Parity Error (poisoned TLP received from the slot)
020h        Memory Base               15:4    RW      0           address bits 31:20
020h        Memory Limit              31:20   RW      0           address bits 31:20
024h        Prefetchable Base         15:0    RW      0001h       bits 15:4 RW, 64-bit
024h        Prefetchable Limit        31:16   RW      0001h       bits 31:20 RW, 64-bit
028h        Prefetchable Base Upper   31:0    RW      0
02Ch        Prefetchable Limit Upper  31:0    RW      0
030h        I/O Base Upper            15:0    RW      0
030h        I/O Limit Upper           31:16   RW      0
034h        Capabilities Pointer      7:0     RO      40h
03Ch        Interrupt Line            7:0     RW      0
03Ch        Interrupt Pin             15:8    RO      01h/0       INTA on downstream bridges, none upstream
03Ch        Bridge Control            16      RW      0           Parity Error Response
03Ch        Bridge Control            17      RW      0           SERR# Enable, forwards error messages from below
03Ch        Bridge Control            18      RW      0           ISA Enable
03Ch        Bridge Control            19      RW      0           VGA Enable
03Ch        Bridge Control            22      RW      0           Secondary Bus Reset
==========  ========================  ======  ======  ==========  ===================================================

There are no Base Address Registers and no expansion ROM. The routing fields
are published on ``cfg_br`` in the layout of ``rtl/include/cs_cfg.vh`` in the
cycle after the write.

Power management
~~~~~~~~~~~~~~~~

The PCI Power Management capability at 040h reports version 3 with no
optional states. PowerState (044h bits 1:0) is RW with reset 0 and has no
effect, and No_Soft_Reset (bit 3) reads 1.

PCI Express Capability
~~~~~~~~~~~~~~~~~~~~~~

==========  ========================  ======  ======  ==========  ===================================================
offset      field                     bits    access  reset       meaning
==========  ========================  ======  ======  ==========  ===================================================
048h        Capabilities              19:16   RO      2           version
048h        Capabilities              23:20   RO      5/6         Upstream Port, Downstream Port
048h        Capabilities              24      RO      0/1         Slot Implemented on downstream bridges
04Ch        Device Capabilities       2:0     RO      2           Max Payload Size Supported, 512 bytes
04Ch        Device Capabilities       15      RO      1           Role-Based Error Reporting
050h        Device Control            3:0     RW      0           correctable, non-fatal, fatal and UR reporting enables
050h        Device Control            4       RW      1           Enable Relaxed Ordering
050h        Device Control            7:5     RW      0           Max Payload Size, 0 to 2; a larger value leaves the field unchanged
050h        Device Control            8       RW      0           Extended Tag Field Enable
050h        Device Control            11      RW      1           Enable No Snoop
050h        Device Control            14:12   RW      2           Max Read Request Size
050h        Device Status             19:16   RW1C    0           correctable, non-fatal, fatal, unsupported request detected
054h        Link Capabilities         3:0     RO      4           16 GT/s
054h        Link Capabilities         9:4     RO      16/8        x16 upstream, x8 downstream
054h        Link Capabilities         19      RO      0/1         Surprise Down Error Reporting, downstream bridges
054h        Link Capabilities         20      RO      0/1         Data Link Layer Link Active Reporting, downstream bridges
054h        Link Capabilities         31:24   RO      index       Port Number, the function index
058h        Link Control              1:0     RW      0           ASPM Control, no effect
058h        Link Control              4       RW      0           Link Disable, downstream bridges
058h        Link Control              5       W1P     0           Retrain Link, downstream bridges
058h        Link Control              7:6     RW      0           Common Clock Configuration, Extended Synch
058h        Link Status               19:16   RO      0           Current Link Speed from the MAC while the link is active
058h        Link Status               25:20   RO      0           Negotiated Link Width from the MAC while the link is active
058h        Link Status               29      RO      0           Data Link Layer Link Active, downstream bridges
05Ch        Slot Capabilities         6:0     RO      5Fh         button, power controller, MRL sensor, both indicators, hot-plug capable
05Ch        Slot Capabilities         31:19   RO      k + 1       Physical Slot Number
060h        Slot Control              5:0     RW      0           ABP, PFD, MRLSC, PDC, CC and hot-plug interrupt enables
060h        Slot Control              7:6     RW      3           Attention Indicator Control
060h        Slot Control              9:8     RW      3           Power Indicator Control
060h        Slot Control              10      RW      0           Power Controller Control, 1 is off
060h        Slot Control              12      RW      0           Data Link Layer State Changed Enable
060h        Slot Status               20:16   RW1C    0           ABP, PFD, MRLSC, PDC, Command Completed
060h        Slot Status               21      RO      input       MRL Sensor State, 1 is open
060h        Slot Status               22      RO      input       Presence Detect State
060h        Slot Status               24      RW1C    0           Data Link Layer State Changed
06Ch        Device Capabilities 2     5       RO      0/1         ARI Forwarding Supported, downstream bridges
06Ch        Device Capabilities 2     6       RO      1           AtomicOp Routing Supported
06Ch        Device Capabilities 2     16      RO      1           10-Bit Tag Completer Supported
070h        Device Control 2          5       RW      0           ARI Forwarding Enable, downstream bridges
070h        Device Control 2          7       RW      0           AtomicOp Egress Blocking, downstream bridges
074h        Link Capabilities 2       7:1     RO      0Fh         2.5 to 16 GT/s
078h        Link Control 2            3:0     RWS     4           Target Link Speed, no effect
==========  ========================  ======  ======  ==========  ===================================================

Slot registers exist only on downstream bridges. Data Link Layer Link Active
Reporting Capable and Data Link Layer Link Active are hardwired to 0 on the
upstream bridge, as the PCI Express Base Specification, Revision 4.0, sections
7.5.3.6 and 7.5.3.8, requires of an upstream port. Current Link Speed and
Negotiated Link Width show the port's ``*_link_speed`` and ``*_link_width``
inputs, sampled one cycle earlier. The upstream bridge shows UP0's while UP0's
data link layer is up and UP1's otherwise. Any write to Slot Control with byte 0 or 1 enabled
is a command: Command Completed is set ``CMD_CYCLES`` cycles later (64 by
default), and a second command restarts the count.

Presence Detect State, MRL Sensor State and the attention button are debounced
after their synchronizer. A new level is taken once it has held for the
number of cycles in HP_DEBOUNCE (1,600,000 at reset), so a bouncing contact
raises one event and a pulse shorter than that raises none. The power fault input is not
debounced, and its rising edge sets Power Fault Detected. A power fault
removes slot power and asserts PERST# at once, whatever Power Controller
Control holds, because the Base Specification lets the power controller remove
power on a fault independently of that field. The field keeps the value
software wrote, and power returns only after software has written it to 1
(off) while the fault input is low, and then to 0.

AER
~~~

==========  ========================  ======  ======  ==========  ===================================================
offset      field                     bits    access  reset       meaning
==========  ========================  ======  ======  ==========  ===================================================
100h        header                    31:0    RO      see text    ID 0001h, version 2, next 140h or 200h
104h        Uncorrectable Status      22:0    RW1CS   0           bits 4, 5, 12, 13, 15 to 22
108h        Uncorrectable Mask        22:0    RWS     00400000h   same bits, Uncorrectable Internal Error masked
10Ch        Uncorrectable Severity    22:0    RWS     00462030h   same bits
110h        Correctable Status        15:0    RW1CS   0           bits 0, 6, 7, 8, 12 to 15
114h        Correctable Mask          15:0    RWS     E000h       Advisory, Corrected Internal and Header Log Overflow masked
118h        Capabilities/Control      4:0     ROS     0           First Error Pointer
118h        Capabilities/Control      7       RO      1           ECRC Check Capable
118h        Capabilities/Control      8       RWS     0           ECRC Check Enable, published as ``CS_BR_ECRC_CHK_BIT``
11Ch-128h   Header Log                127:0   ROS     0           header of the first error, first TLP dword at 11Ch
                                                                    (for a 3DW header the fourth dword is undefined)
==========  ========================  ======  ======  ==========  ===================================================

Events of slot k are logged in function 1 + k, where an unmasked uncorrectable
one also reaches the slot's containment trigger. They include the internal
errors of the slot port's own storage, its replay buffer and the descriptor
store of its ingress. Events of the upstream ports, including the internal
errors of their replay buffers and descriptor stores, internal errors of the
shared buffer and of the management port, and errors found by the
configuration space itself are logged in function 0.

Only downstream bridges report Surprise Down, as their Link Capabilities
say. A slot's Surprise Down is logged 16 cycles after its link went down. It
is dropped when Link Disable, Secondary Bus Reset, a hot reset or containment
held the link down, or when the slot's presence input showed no module in any
of those cycles, because the loss of a removed module's link is reported as
Presence Detect Changed.

Every event sets its status bit, masked or not, and the Device Status detected
bits by its severity. An unmasked uncorrectable error also sets the First
Error Pointer and the Header Log when the status bit that the pointer names is
clear, so the log is held until software clears that bit. When several errors
arrive in one cycle the pointer takes the lowest bit, and the header comes
from the first unit that supplies one, in the order ingress of UP0, egress of
UP0, ingress of UP1, egress of UP1, management port, descriptor stores of UP0,
UP1 and the management port, configuration space. For a slot the order is
ingress, its descriptor store, egress. An uncorrectable descriptor supplies
its header as read, damaged dword included.

An unmasked error produces an error message from the function's own ID:
ERR_FATAL or ERR_NONFATAL by severity when Device Control enables that
severity or Command SERR# Enable is set, and ERR_COR when correctable
reporting is enabled. An Unsupported Request is reported only while the
Unsupported Request Reporting Enable is set. Messages of a downstream bridge
also need SERR# Enable in the upstream bridge's Bridge Control, because they
cross the internal bus. Signaled System Error is set when a fatal or
non-fatal message leaves under Command SERR# Enable. While a message of one
severity waits for the management port, further errors of that severity in
that function are merged into it.

Error messages received from slot k are forwarded upstream unchanged when
SERR# Enable is set in the Bridge Control of downstream bridge k and of the
upstream bridge. ERR_FATAL and ERR_NONFATAL set Received System Error in the
Secondary Status of bridge k, and in that of the upstream bridge when bridge
k forwards them. The slot is identified by the message's requester bus
number, which must lie within the bridge's secondary to subordinate range.
Messages that match no bridge are dropped.

ACS
~~~

The ACS capability at 140h on each downstream bridge advertises Source
Validation, Translation Blocking, P2P Request Redirect, P2P Completion
Redirect, Upstream Forwarding and Direct Translated P2P (capability 005Fh).
The matching control bits (144h bits 16 to 20 and 22) are RW with reset 0 and
drive the ``CS_BR_ACS_*`` bits of ``cfg_br``. Egress Control is not
implemented.

Vendor-specific extended capability
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Offsets are from the capability base, 200h in function 0, which is also the
APB address of the register. Slot fields exist for slots below ``NUM_SLOTS``
and port fields for ports below ``NUM_SLOTS + 2`` (UP0, UP1, DS0 to DS7);
the others read zero.

=======  ===============  =============  =====  ======  =========  ===================================================================
offset   register         field          bits   access  reset      meaning
=======  ===============  =============  =====  ======  =========  ===================================================================
000h     HDR              ID             31:0   RO      0001000Bh  extended capability ID 000Bh, version 1, last in the list
004h     VHDR             ID             15:0   RO      0C51h      VSEC ID
004h     VHDR             REV            19:16  RO      1          VSEC revision
004h     VHDR             LENGTH         31:20  RO      140h       VSEC length in bytes
008h     MODE             ACTIVE_ACTIVE  0      RW      0          redundancy: 0 active/standby, 1 active/active
008h     MODE             DIRECTED       1      RW      0          failover: 0 automatic, 1 directed
008h     MODE             ACTIVE_PATH    2      RW      0          active path in active/standby mode (0 UP0, 1 UP1)
008h     MODE             MGMT_PATH      3      RW      0          path of the MGMT source in active/active mode
00Ch     AFFINITY         SLOT           7:0    RW      0          path of slot k in active/active mode, bit k
010h     FO_CMD           PROCEED        0      W1P     0          continue a directed failover
010h     FO_CMD           MOVE           1      W1P     0          move one source between live paths
010h     FO_CMD           SRC            11:8   WO      0          source of MOVE, 0 to 7 for slots, 8 for MGMT
010h     FO_CMD           PATH           12     WO      0          target path of MOVE
014h     FO_STS           BUSY           0      RO      input      a failover or move is in progress
014h     FO_STS           WAIT           1      RO      input      directed mode: stopped, waiting for PROCEED
014h     FO_STS           UP             3:2    RO      input      DL_Active of UP0 and UP1
014h     FO_STS           DEAD           5:4    RO      input      dead path still holds untransferred TLPs or requests
014h     FO_STS           UNANSWERED     7:6    RO      input      written-off requests of the walked path still tracked after the walk
014h     FO_STS           DRAIN_WAITS    15:8   RO      input      runs that stopped waiting for the dead ingress, saturating
014h     FO_STS           COUNT          31:16  RO      input      failovers completed, including one at bring-up
                                                                   when the standby path reaches DL_Active first
018h     CT_EN            PORT           9:0    RW      0          cut-through enable of port p, bit p
01Ch     UP_LINK          DIS            1:0    RW      0          hold UP0, UP1 disabled
01Ch     UP_LINK          RETRAIN        9:8    W1P     0          retrain UP0, UP1
020h     SP_STS           EVENT          10:0   RW1C    0          service-processor interrupt status, table below
024h     SP_EN            EVENT          10:0   RW      0          interrupt enables, ``sp_irq`` is the OR of STS and EN
028h     FO_BIND          SLOT           7:0    RO      input      path slot k is bound to, bit k (0 UP0, 1 UP1)
028h     FO_BIND          MGMT           8      RO      input      path the MGMT source is bound to
02Ch     FO_HELD          SLOT           7:0    RO      input      slot k has a class held by the failover engine, bit k
02Ch     FO_HELD          MGMT           8      RO      input      the MGMT source has a class held by the failover engine
030h     HP_DEBOUNCE      CYCLES         20:0   RW      186A00h    stable cycles before presence, MRL or button takes a new level
040h+4k  SLOT_CTL[k]      TRIG           3:0    RW      Fh         containment triggers: link loss, malformed, poisoned, uncorrectable
040h+4k  SLOT_CTL[k]      CPL_CA         4      RW      0          synthesized completion status: 0 UR, 1 CA
040h+4k  SLOT_CTL[k]      TRIG_REQ       5      RW      0          the uncorrectable trigger also takes UR, ACS Violation and CA
040h+4k  SLOT_CTL[k]      RELEASE        8      W1P     0          release the slot
040h+4k  SLOT_CTL[k]      QUIESCE        9      W1P     0          quiesce the slot
060h+4k  SLOT_STS[k]      CONTAINED      0      RO      1          contained
060h+4k  SLOT_STS[k]      DRAINING       1      RO      input      draining: TLPs for the slot still being dropped or answered
060h+4k  SLOT_STS[k]      QUIESCING      2      RO      0          quiescing
060h+4k  SLOT_STS[k]      QUIESCED       3      RO      0          quiesced
060h+4k  SLOT_STS[k]      CAUSE          7:4    RO      0          triggers that contained the slot, as in SLOT_CTL
060h+4k  SLOT_STS[k]      OUTSTANDING    15:8   RO      input      requests outstanding to the slot, saturating at 255
080h+4p  REPLAY_CNT[p]    COUNT          31:0   WC      0          replays of port p
0B0h+4p  LINK_ERR_CNT[p]  COUNT          31:0   WC      0          link errors of port p
0E0h+4p  COR_CNT[p]       COUNT          31:0   WC      0          correctable errors of port p
110h     SBE_CNT          COUNT          31:0   WC      0          corrected single-bit SECDED errors
114h     DBE_CNT          COUNT          31:0   WC      0          uncorrectable double-bit SECDED errors
118h     STALE_CNT        COUNT          31:0   WC      0          stale completions dropped
11Ch     UNDERRUN_CNT     COUNT          31:0   WC      0          cut-through underruns
120h+4k  MSG_CNT[k]       COUNT          31:0   WC      0          error messages received on the port of slot k,
                                                                   whatever their requester bus
=======  ===============  =============  =====  ======  =========  ===================================================================

FO_STS and SLOT_STS show ``fo_cfg_status`` and ``cont_cfg_status`` as driven by
the failover and containment engines, and FO_BIND and FO_HELD show the
engine's ``fo_cfg_bind`` and ``fo_cfg_held`` for the slots and MGMT. The bits
of slots that are not built read 0. A write to FO_CMD with MOVE set carries
its source and path in the same write. A write to SLOT_CTL[k] acts on slot k
only, so one register holds the policy and the commands of a slot.

The uncorrectable trigger (TRIG bit 3) takes every unmasked uncorrectable
error logged in the slot's downstream bridge, an Uncorrectable Internal Error
included, except Unsupported Request, ACS Violation and Completer Abort.
Those three are the switch's own answers to the slot's requests, and they
take part in the trigger only while TRIG_REQ is set. At reset a slot is therefore contained by
link loss, a malformed or poisoned TLP and any other unmasked uncorrectable
error, and not by a request that the switch refuses.

Counters saturate at FFFFFFFFh. Each counts the events of its kind reported in
a cycle by the units of its port (data link layer, ingress, egress, and for a
slot the descriptor store of its ingress), where one kind reported by two
units of one port in the same cycle counts once.
LINK_ERR_CNT counts Receiver Error, Bad TLP, Bad DLLP, REPLAY_NUM Rollover and
Replay Timer Timeout. COR_CNT counts those and Advisory Non-Fatal and Corrected
Internal Error. SBE_CNT and DBE_CNT add the corrected and uncorrectable words
reported in a cycle by every unit, where the shared buffer reports how many of
its banks corrected a word, so several banks in one cycle count one each.
STALE_CNT and UNDERRUN_CNT add the events of every unit in the cycle. Each
ingress looks up at most one completion per cycle, so the stale count is exact.
MSG_CNT[k] counts the ERR_COR, ERR_NONFATAL and ERR_FATAL messages received
on the port of slot k, whether or not the bridges forward them.

HP_DEBOUNCE applies to the presence, MRL sensor and attention button inputs of
every slot. Its reset value of 1,600,000 cycles is 4 ms at 400 MHz, and a
value of 0 acts as 1.

SLOT_STS[k] shows the containment state of slot k. CONTAINED is set at reset,
while the slot is in hot reset (``ds_hot_reset``), by a trigger that SLOT_CTL
enables, by any change of the slot's Presence Detect State, and when a quiesce
finishes. A QUIESCE on a live slot sets QUIESCING,
and from then on no new posted or non-posted request is sent to the slot, while
completions still are. Once the slot's tracker is empty, its replay buffer is
acknowledged and its egress is idle, the slot is contained and QUIESCED is set.
On a slot that is already contained the quiesce finishes when DRAINING falls.
A trigger, hot reset or presence change that contains the slot first, or a RELEASE, ends
QUIESCING without QUIESCED, and a QUIESCE on a quiesced slot is ignored. CAUSE
holds the enabled trigger bits of the cycle that contained the slot, and reads
zero when reset, a hot reset, a presence change or a quiesce contained it. A RELEASE takes
effect once DRAINING has fallen, which also waits until every TLP queued for
the slot has been dropped or answered, and then clears CAUSE and QUIESCED. A trigger, hot reset or
presence change while the release waits cancels it.

=====  ==========  ======================================================
bit    name        set by
=====  ==========  ======================================================
0      COR         an unmasked correctable error in any function
1      NONFATAL    an unmasked non-fatal error in any function, except an
                    Unsupported Request while the function's Unsupported
                    Request Reporting Enable is clear
2      FATAL       an unmasked fatal error in any function
3      SBE         a corrected SECDED error
4      DBE         an uncorrectable SECDED error
5      STALE       a stale completion
6      FAILOVER    a failover completed, as FO_STS COUNT counts it
                    (``fo_err_sp_evt[0]``)
7      FO_WAIT     a directed failover waits for PROCEED (``fo_err_sp_evt[1]``)
8      CONTAIN     a slot was contained (``cont_err_sp_evt[0]``)
9      QUIESCED    a quiesce finished (``cont_err_sp_evt[1]``)
10     HOTPLUG     any slot status change or command completion
=====  ==========  ======================================================

Concurrent access
~~~~~~~~~~~~~~~~~

Configuration requests and APB accesses share one register port in the
``clk`` domain, which takes one whole access per cycle. A configuration
request that reaches the port in the same cycle as an APB access goes first
and the APB access follows in the next cycle. Both are applied whole, with
their own byte enables, so where their enabled bytes overlap the register
ends with the APB value, and a read sees either all of an earlier write or
none of it. A read-modify-write by software on one side is not protected
against a write from the other.

Resets
~~~~~~

``rst_n`` resets every register of this section and the core side of the APB
bridge. ``presetn`` resets only the APB side of the bridge and never changes a
register.

========================  ====================================================
situation                 outcome
========================  ====================================================
``rst_n`` asserted        an APB access that starts, or is waiting for the
                          core, completes with PSLVERR and no effect; the
                          core-side reset is seen on ``pclk`` until the
                          second ``pclk`` edge after ``rst_n`` is released
first ``pclk`` cycle      an access whose setup phase is sampled at the
after ``rst_n`` ends      first or second ``pclk`` edge after the release
                          completes with PSLVERR; later ones are served
``presetn`` asserted      the core keeps switching and serves configuration
                          requests; an APB write that was already handed to
                          the core is applied whole, one that was not is
                          dropped
first ``pclk`` cycle      the access is accepted; it is held with PREADY
after ``presetn`` ends    low until the acknowledge of any access crossing
                          before the reset has dropped, then served
``up_hot_reset``          every field of the nine functions that is not
                          sticky reads its reset value from the second cycle
                          after the pulse starts, and a configuration write
                          that lands meanwhile is lost; sticky fields, the
                          VSEC and APB accesses are not affected
========================  ====================================================

An APB write is handed to the core when the synchronized request is seen
there. Its address, data and strobes are held in ``pclk`` registers that
``presetn`` does not reset, so a write never reaches a register with part of
its bytes. The core acts on a request only while the synchronized flag from
the APB side shows that side out of reset, and only after it has seen the
request low once since its own reset, so a request raised before a core reset
is never executed after it. ``pclk`` must not be faster than ``clk``.
