Known issues
============

This list holds every feature not yet built, every target not yet met, every
failing test and every weakness found by a test, a review or by reasoning.
Each line gives the reason. A failing top-level test stays in the suite and is
marked as an expected failure in ``dv/top/test_top.py`` (``KNOWN_FAILING``),
so that ``make test`` runs it without failing.

Features not built or not shown
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - feature
     - state
   * - layout of every unit
     - ``make pnr`` lays out the four-slot build unit by unit, outside CI. On
       the current RTL (last changed in ``410d610``) and constraints, ``apb``,
       ``hp``, ``fover``, ``cont``, ``xbar``, ``err``, ``cfg``, ``credit``,
       ``ing_mgmt``, ``ing_ds``, ``ing_up``, ``voq_mgmt``, ``voq_ds``,
       ``voq_up``, ``egr_mgmt``, ``egr_ds``, ``egr_up`` and ``dll_ds`` pass
       every layout check, recovery and removal at every asynchronous clear
       included. ``dll_up`` misses setup at the slow corner on its output
       ``dll_fo_rd_bad``, which leaves the replay banks' SECDED check without
       a flip-flop and is timed from the ideal clock behind about 500 ps of
       clock latency at ``u_rply.rs_rot_q``. Its best figure is -35 ps (on
       ``75a374b``, with the settings that met the clock by 61 ps on
       ``aabc27d``); a setup margin of 50 ps gave -66 ps and a skew bound of
       100 ps -39 ps, and every other check of the three runs passes
       (doc/synthesis.rst, Layout results). Registering the output would move
       the bad flag of the failover read one cycle behind its last beat.
       ``ort`` misses in its fourth attempt, on
       ``75a374b`` with four threads (902,147 cells after synthesis). It
       routed every net without a router fault and met hold and removal at
       both corners, but it missed setup at the slow corner by 1,147 ps, from
       the input ``egr_ort_qk_key`` through the compare with every
       quarantined entry into ``u_up.g_quar.sup_vec_q``, and recovery by
       85 ps, from ``rst_n`` into the upstream table's ``tbl_keyv_q``. It
       took 147 minutes and peaked at 18.2 GB. Its equivalence check gave no
       answer within its 30-minute budget, so its netlist is not proved, and
       from X the output ``ort_fo_walk_bad`` stays unknown after reset,
       because the walk's output register ``walk_out_bad_q`` has no reset and
       is qualified only by ``ort_fo_walk_valid``. The third attempt (on
       ``8f6b182``) missed setup by 1,042 ps and recovery by 161 ps. The best figures remain
       those of the second attempt (on the RTL of ``36bde69``): setup
       -673 ps and recovery -198 ps. The first attempt (on the RTL of
       ``169f550``) was stopped in the clock tree stage, 683 ps short of
       setup. ``sbuf`` has no layout. Its banks
       now map to four macros of 32 x 144 bits each, in place of one of
       32 x 576 bits that took 152,000 of its 183,000 um2.
       Every reader selects from every bank and every bank from every writer,
       576 bits wide. With the macros grouped by bit slice the global router
       lacked tracks on about 100,000 edges at 30% utilization, and at 20% (a
       die of 607 um) it stopped with 151,174 tracks over on 95,763 edges, with
       setup met after the clock tree stage and hold missed by 843 ps at inputs
       behind 870 ps of clock tree. The unit needs fewer wires between its
       banks and ports before it can be routed. See doc/synthesis.rst (Layout).
   * - gate-level and start-from-X runs
     - ``make gate`` starts each routed netlist from X through reset. Those
       of the units that pass their layout on the current RTL and
       constraints leave reset with every one-bit output known. The
       tracker's does not (``ort_fo_walk_bad``, see the layout row above).
       No top-level test runs on a netlist.
   * - unit tests on synthesized netlists
     - ``make gate GATE_UNITS=...`` runs them, and no test failed on
       ``b09a8c2``. The runs of the slot egress, the ordering queues, both
       data link layers, the upstream ingress port, the configuration space
       and the error unit were stopped before their last test, and the
       tracker's was not started, on a machine shared by far more jobs than
       cores. The upstream egress and the shared buffer have no run, because
       every one of their tests reads internal registers. The figures are in
       doc/verification.rst (Unit tests on netlists).
   * - top-level tests on the four-slot netlist
     - ``main_path`` and ``failover_acceptance_seed1`` did not run. The
       synthesis of the four-slot build with the RAM macros was stopped
       after 76 minutes on one thread (2.2 GB), and the simulator is expected
       to need far more than 8 GB for that netlist.
   * - layout of the four-slot build as a whole
     - Not attempted. The top with the units' layouts as blocks (the stock
       flow's hierarchical block support) needs an abstract of every unit
       layout on the current RTL, one block per port variant (the ingress,
       queue and egress variants share a module name). Every unit but
       ``ort`` and ``sbuf`` has a passing layout of the current RTL, but
       those two have none that passes, so ``make pnr`` ends with one layout
       per unit and no GDS or timing of the whole build. The tracker's run
       alone peaked at about 19 GB and wrote about 10 GB of final files, so
       a top that holds it needs more memory and disk than the machine that
       made the unit runs.
   * - bound checkers in the team simulator
     - The checkers of the credit manager, the allocator, the crossbar, the
       queues, the containment engine and the replay buffer run in it on unit
       testbenches (``make formal-sim``). The other checkers, the egress order
       list and failover transfer checkers among them, run only on Verilator.
   * - named port widths
     - Every unit takes its port widths and register fields from the include
       files. Literal numbers remain where Verilog-2005 allows no name from an
       include file (the default values of module parameters, such as the
       vendor and device IDs of cs_cfg and the parameter vectors of
       cs_credit), in the zero fields of the TLP header constants of
       cs_cfg_mgmt, cs_err and cs_cont_synth, and in ``cfg_usp_id[15:8]`` of
       the ``cs_switch`` body.
   * - top-level fault injection
     - The free lists of the shared buffer and the tracker are flops, so no
       test flips them. Flips of the start, end and EDB marks of a receive
       FIFO row (bits 128 to 132) are not tested and their outcome is not
       specified beyond the LCRC check that follows the FIFO. No top-level
       test flips two bits of a row of the upstream table, and
       ``tracker_row_double_bit`` is the only one that flips two bits of a
       slot's table.
   * - long regression
     - ``make test-long`` was last run whole on commit ``e39bc84``, with the
       switch in the team simulator: its 145 cases beyond CI at that time
       (the failover acceptance seeds 7 to 30, hot reset seeds 3 to 8, the
       16 cases of ``test_long``, the 93 four-slot tests then in
       ``LONG_ONLY`` and ``LONG_ONLY_FURTHER``, the five tests of the full
       build and ``test_cfg_slots4``) ran and none failed, and ``make test``
       passed on the same RTL with the seven runs against the reference
       switch. It has not been run whole on the current RTL, where it holds
       192 top-level cases beyond CI, and it was not run on Verilator. Of
       the long cases added with the current RTL, the full-build runs of
       ``reflected_split_slow_return``, ``reflected_split_dead_port``,
       ``failover_returned_dies_before_sending_same_returns`` and
       ``failover_returned_dies_before_sending_survivor_dies``, the four
       seeds of ``reflected_split_slow_return_seeded`` in ``test_long``, the
       four-slot runs of ``reflected_split_slow_return_seeded``,
       ``failover_both_split_survivor_returns`` and
       ``failover_returned_dies_before_sending_seed1`` to ``seed6`` were run
       on it and passed.

Targets not met
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - target
     - best figure
     - reason
   * - full switch meets 2.5 ns at the slow corner (``make synth``)
     - -397 ps (path report) and -585 ps (layout estimate) in the second and
       last attempt of the redesign (commit ``b09a8c2``); -548 ps and
       -903 ps in its first; -351 ps and -742 ps in the last attempt
       before it. The full switch was not synthesized again on the current
       RTL (last changed in ``410d610``).
     - The redesign registers the unit boundaries (doc/unit_interfaces.rst,
       Registered boundaries) and has had its two attempts. The clock is
       still out of reach because outputs listed below still pass logic from
       one unit into the next. The worst path crosses four units: from the
       egress's transmit ring (``g_port[0].u_egr/g_tx.u_tx.ring_rptr_q``)
       through the containment engine and the failover engine into the
       tracker's walk (``u_ort/u_up.u_walk.walk_out_*_q``, -397 ps, 27
       cells). Next come the request handshake from the egress through the
       crossbar into a queue's candidate (``voq_xb_cand``, -343 ps), which
       needs a registered request in the crossbar, and the ingress's ready
       into the data link layer's receive buffer (``rxb_win_q``, -331 ps).
       doc/synthesis.rst gives the run. On the final RTL every unit but the
       slot ingress meets 2.5 ns alone, the crossbar with the least to spare
       (16 ps).
   * - every unit meets 2.5 ns at the slow corner alone (``make
       synth-unit``)
     - slot ingress -60.5 ps (path report), 4 ps to spare in the layout
       estimate, on the RTL of ``410d610``; its best figures were -20.9 ps
       at ``edf7ff9`` and -21.4 ps at ``36bde69``
     - The room check of the ingress's link decision, from
       ``u_link.info_rd_q`` to ``u_link.g_room[0].data_left_q``, is 34
       cells deep and ends in a carry chain (doc/synthesis.rst, Unit
       timing). The head's verdict now also selects whether a TLP of a
       dead link is kept, which lengthened it. The slot ingress's layout
       meets setup with 231 ps to spare.

Continuous integration
----------------------

``.ci/run`` passed on a clean clone of ``bcd0f2c`` bound to two cores in
5,065 s, over the 80 minutes aimed at. On eight cores, on ``5dd02a0``, it had
taken 1,588 s up to ``make formal``, so it is expected to exceed the 30
minutes aimed at, and its whole time was not seen (doc/verification.rst,
Tests in CI). CI then left four more of its slower tests (648 s of one core
in the two-core run) to the long regression and holds 97 four-slot tests.
The times of that selection were not measured, so whether CI is within its
80 and 30 minutes is not shown. CI leaves 129 four-slot tests to the long
regression (``LONG_ONLY`` and ``LONG_ONLY_FURTHER`` of
``dv/top/test_top.py``).

Failing tests
-------------

No test fails on the current RTL. ``KNOWN_FAILING`` is empty in
``dv/top/test_top.py`` and in ``dv/unit/fover/test_fover_spec.py``.

Registered boundaries
---------------------

The outputs below do not leave a flip-flop, although they are no handshake
(doc/unit_interfaces.rst, Registered boundaries). Depths are cells after the
nearest flip-flop in the netlist of the unit's own run, leaving out inverters
and buffers. Each one lets a path cross into the next unit, which the unit
runs do not time.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - unit
     - outputs
   * - cs_fover
     - ``fo_xb_hold`` (6 cells), ``fo_cfg_held`` (6), ``fo_cfg_status`` (4),
       ``fo_cont_wo_valid`` (7), ``fo_dll_free`` (5), ``fo_ort_walk_en`` (3),
       ``fo_cfg_move_busy`` (3) and the failover stream ``fo_egr_*`` (3 to 8,
       ``fo_egr_valid`` from ``dll_fo_active``, ``cred_fo_np_ok`` and
       ``ort_fo_chk_*``). The failover engine's own change registers
       ``fo_xb_hold`` and ``fo_xb_bind``; the others are open.
   * - cs_dll
     - The receive stream ``dll_ing_valid``, ``dll_ing_sop``,
       ``dll_ing_eop``, ``dll_ing_cnt`` (1 cell) and ``dll_ing_bad`` (7), the
       link state ``dll_egr_active`` and ``dll_cred_dl_active`` (1 cell after
       ``u_ctl.dl_state_q``, fanned out by the top level as
       ``dll_dl_active``), the failover read port ``dll_fo_rd_data`` (17) and
       ``dll_fo_rd_bad`` (21), ``dll_fo_unacked`` (14), ``dll_rply_empty``
       (14) and ``dll_rx_drained`` (2). The registered link state comes with
       the failover engine's change, and the receive stream with the rework
       of the receive path.
   * - cs_egr
     - The failover stream is multiplexed into ``egr_dll_*`` (1 to 2 cells,
       from ``fo_egr_*``), and ``egr_cred_take_*`` and ``egr_dll_nullify``
       leave one cell after their registers. ``egr_cont_np_valid`` (7),
       ``egr_cont_np_hdr`` (6), ``egr_cont_err_valid`` (8),
       ``egr_cont_err_hdr`` (6), ``egr_cont_err_addr_ok`` (5),
       ``egr_fo_idle`` (4) and ``egr_fo_pend`` (5) come from the head of the
       transmit ring and the ordered list.
   * - cs_ing
     - ``ing_voq_link_valid``, ``ing_voq_close_bad``, ``ing_voq_drop_valid``
       (2 cells) and the open-TLP bus ``ing_ct`` (3) apply the tracker's
       ``ort_ing_cl_void`` of the same cycle, so a path runs from the
       tracker's hold queue through the ingress into the queues.
       ``ing_sb_wr_data`` (5) and ``ing_sb_wr_par`` (4) are read from the
       cell buffer by its pointer, and ``ing_idle`` leaves one cell.
   * - cs_ort
     - ``ort_ing_cl_void`` (4 cells, the head of the hold queue and its
       count), which the ingress applies in the same cycle,
       ``ort_egr_rsv_avail`` (5), ``ort_cont_empty`` (4), and the walk
       outputs ``ort_fo_walk_valid``, ``ort_cont_walk_valid`` (1) and
       ``ort_fo_walk_idle`` (13) and ``ort_cont_walk_idle`` (7), which pass
       the ready of the walk's reader.
   * - cs_cont
     - ``cont_egr_hold``, ``cont_egr_drain``, ``cont_ort_walk_en`` (1 cell
       each, from the registered slot link) and ``cont_cfg_status`` (2).
   * - cs_cfg, cs_err, cs_hp
     - ``cfg_err_acc_valid`` (5 cells), ``cfg_err_hlog_valid`` (1),
       ``err_cfg_rdata`` (3, the answer to a register read in the cycle of
       the access) and ``hp_err_present`` (1).
   * - cs_credit
     - ``cred_ing_lim_valid`` and ``cred_ing_rx_clr`` pass
       ``dll_cred_dl_active`` through, and become registered with it.
   * - cs_voq
     - ``voq_ing_link_idx`` is read from the free list by its pointer (two
       levels of the RTL) although doc/unit_interfaces.rst calls it
       registered.
   * - top level
     - ``dll_cred_rx_start`` is formed from ``dll_ing_valid``,
       ``ing_dll_ready`` and ``dll_ing_sop``, so a path runs from the
       containment engine through the ingress's ready (16 cells) into the
       credit manager. ``cred_fo_np_ok`` ORs the registered offers,
       ``egr_cont_queued`` ORs the crossbar's candidates and the held
       candidates of a quiescing slot are masked before the egress.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - unit
     - weakness
   * - cs_fover
     - A path whose last link holds unacknowledged copies of the other
       path's held TLPs ahead of its own last link's range (it died while it
       took the other path's older TLPs) is not resumed until the other path
       has taken those copies. If only its own link returns, it stays down,
       link up, until the other path returns. If that path is then resumed,
       is itself split behind such copies and dies while it takes them, both
       paths hold such copies and neither is resumed, so upstream traffic
       stays held. This needs four DL-downs in a row, each during a transfer
       (found by reasoning; the unit test ``split_path_dies_behind_other_range``
       covers the first three, no test the fourth). The engine sees those
       copies from ``dll_fo_seq_next`` and ``dll_fo_seq_acked`` of the down
       port, so it relies on the data link layer keeping them between
       ACKD_SEQ and NEXT_TRANSMIT_SEQ. A
       path that came back as the source of the last transfer takes the other
       path's transfer while its own held TLPs sit ahead of the copies in its
       replay buffer, and acknowledged copies are not reused until those are
       freed, so a transfer larger than the room left stalls. The own read of a
       resumed split path's last link's range stalls in the same way when its
       copies need more room than is left (cs_dll, below). Both were found by
       reasoning and not seen in a test. A TLP of a dead port that is still in its receive
       side when the run gives up is dropped only when it finishes in the
       ingress, and the run waits at most ``DISCARD_WAIT`` (15) cycles for
       the ingress. During a run from a
       path with tracked requests, slots
       already on the survivor send no non-posted request (about 600 cycles
       with 300 reads to re-issue). The width of ``egr_fo_pend`` is defined in
       the failover include file and must match the egress's ring count. Its
       first unit testbench was written by its designer. A second one, written
       from the specification without reading the RTL (doc/verification.rst,
       Failover engine testbench from the specification), passes except for
       its five tests of split paths, but drives
       no non-posted write, damaged tracker row or damaged held TLP, checks
       FO_STS DEAD only in its tests of split paths and never checks
       UNANSWERED, and answers reads on the other
       path in one part only: with split answers, one seed gave a re-issue
       byte count that the reference model disagreed with, and whether the
       bench's host model or the engine was wrong was not settled.
   * - cs_dll
     - A TLP that starts inside a receive beat (behind a DLLP or the end of
       another TLP), or whose first beat was extracted behind a backlog, has
       ingress beats that straddle two receive beats, so a pause in its stream
       holds up to W-4 delivered dwords until the next receive beat. TLPs
       taken between a NAK and
       the next held-TLP boundary of a live port's held-range read are dropped
       by the partner and replayed. A TLP whose replayed header is damaged is
       lost, with the uncorrectable internal error reported. An upstream port
       keeps one largest TLP (133 dwords) of its replay buffer out of use, so
       that the copies of its own held TLPs always find room. While a port
       holds TLPs of an earlier link, its transmitter takes no new TLP in a
       cycle in which another is numbered, so one-beat TLPs leave at half
       rate. A receiver error marks the TLP on the stream
       in its cycle, so the MAC must raise ``rx_err`` while the cut TLP is on
       the stream. Its verilated code is still about a third of the switch's,
       29% of an x16 layer being the 17 SECDED decoders, whose generate blocks
       Verilator copies per instance. The ``dll_window`` proof
       covers split ports only as a bounded proof of 16 cycles (also run to
       24 cycles once). Its induction, which proved it with split ports left
       out, gave no answer within 20 minutes with them, nor did a property
       directed run within 25 minutes. The buffer's memory is reclaimed only
       from the front of the held range, so the own read of a resumed split
       port's last link's range needs room for all its copies beyond the
       held range, the split range and the acknowledged TLPs between them.
       If they need more than the room left at the resume, the read stalls
       and the port sends nothing more. Copies taken into the reserve and
       still unacknowledged when it closes keep new TLPs out until they are
       acknowledged, and a DL-down in that window can leave a held range
       larger than the buffer less the reserve, whose next own read may then
       stall in the same way. A live split port starts its own read of the
       split range only once every TLP of its new link is acknowledged. A
       DL-down during that read that met a TLP with a lost header rolls the
       split range back one entry too far for each such TLP, so that many
       acknowledged copies are sent again. An uncorrectable start-table
       entry met in the split range drops the rest of that range. A split
       port that died holding the other path's unacknowledged copies is not
       resumed until the other path has taken them (cs_fover, above). These
       were found by reasoning or in unit tests, not in a top-level test.
   * - cs_egr
     - A request chosen from a visible head is charged the OR of its class's
       visible head sizes for one cycle (heads of 16 and 15 credits are charged
       31), and a blind request is charged the largest payload until it is on
       offer, so a single queue asked alone needs room for one largest payload
       beyond the TLPs in flight and its head. A refused blind request costs a
       request slot and a round-robin turn. The quarantine check is made after
       the crossbar's grant, because the queues offer no key, so a held key
       costs one rollback of the egress, and a read leaves 6 cycles after its
       request at every egress but the management port. One held key is kept
       per source. A TLP that the data link layer takes after a rollback walk has
       started would still be returned; this was not seen in a test, and the
       checker's ``a_list_bound`` would catch it. The slot egress has 64 ps
       and the upstream egress 119 ps to spare in the layout estimate of
       their unit runs.
   * - cs_ort
     - UP0 and UP1 allocate from their own halves of the upstream table. A path
       whose requests were rewritten to the other path is short by the moved
       entries until they finish (with 300 moved, each path can still reserve
       212). Within six entries of a table's limit it reserves one entry at a
       time. Quarantined entries hold their region entries for up to 75 us. A
       late copy whose last part fails its LCRC still counts as answered. A
       slot does not chain holds on the upstream entry, so split completions of
       redirected peer reads still wait for each other. Corrected rows of UP1's
       region count on UP0's share of the correctable error count. A row read
       by a walk that is then disabled is not counted. An upstream entry left
       by a hot reset keeps its place until its tag is used again. Parts of a read
       looked up through the slots' shared port are not held in order against
       parts on UP0 and UP1, which can meet only if the ACS redirect settings
       change while a peer read is outstanding. An upstream ingress sets aside at
       most four later parts of redirected peer reads, and a fifth one stops
       the ingress for as long as its read is tracked. Two cases can then
       hold an upstream ingress until a read is written off, a requester
       uses a waiting part's requester ID and tag again (after its
       Completion Timeout), a hot reset or a DL-down (found by reasoning, no
       test). In the first, the earlier parts of four reads set aside at a
       port and of the fifth come back on the same port behind the fifth,
       which the host does when the port on which they went up has gone
       DL-down. In the second, UP0 and UP1 each stop at a fifth part whose
       earlier part sits behind the other port's fifth, which needs at least
       five such reads in each direction and a host that returns the
       completions of a link out of the order in which it received them. A
       completion queued at an upstream ingress and not yet answered by the
       tracker when its key is checked again at an upstream egress is not
       given up, and can pass as a part of the new request if its byte count
       matches. Only keys checked at UP0 and UP1 give parts up, so a
       requester that uses the tag again for a request to a slot leaves the
       older read's parts kept. A retry in flight that hits when its key is
       checked again is dropped with a stale event, but the tracker's
       own count (``ort_stale_count``) takes it as a hit. A kept waiting part at a dead port keeps
       that ingress busy, so its run still gives up on it after 256 cycles
       (FO_STS bits 15:8 count once), and the ingress stays busy, holding the
       credit manager's link-down loan, while the part waits. Whether a
       dead-link part behind a kept part belongs to a re-issued read is known
       from the tracker's copy count, which ends 20,000 to 30,000 cycles after
       the last copy was sent, so such a part held that long behind a kept
       part could leave after its read's re-issue. In the same way a late part of the first copy of a
       re-issued peer read waits like a later part of the re-issue's answer,
       and can pass in its place. A request held by its key check keeps its
       own entry marked as checked until its egress rolls it back, so the
       polls of its source are held until then. A new request whose key is
       live in the upstream table waits for the end of every failover walk on
       either path.
   * - cs_ing
     - The link decision is one cycle later than before its outputs were
       registered, events and credit reports leave two cycles after it, a
       cut-through completion that hit the tracker waits while a close is on its
       way to the tracker, and the overflow check uses limits one cycle old.
       The ECRC path has 20 ps to spare in the unit's layout estimate. The
       ingress's own unit model was written by its designer; its outcomes are
       also judged by the reference model.
   * - cs_sbuf
     - The write allocator is not a full matching. In ``full_rate_writers``
       4.4% of writer requests were refused while another writer's bank was
       free, none while a bank of the writer's own set was free.
   * - cs_voq
     - A ninth pending broadcast stops the intake. The take port answers one
       broadcast record a cycle, so targets that ask for different records in
       one cycle take them in turn, and its eight descriptor copies are flops
       without SECDED, about 2,600 flops in every queue although only the
       upstream ingresses receive broadcasts. A posted rollback costs one
       cycle of offers. An ingress whose posted write
       or broadcast waits while about 2,000 other TLPs are linked stops its
       intake for every target until that entry commits (after 2,034 and 2,033
       links in ``stamp_wrap_holds_read`` and ``stamp_wrap_holds_broadcast``),
       because the order stamps wrap at 4,096, and no mutant row covers that
       guard. The ID-based ordering rule is narrower than the Base
       Specification's: after a posted rollback an IDO TLP waits for every
       unissued posted entry of its flow, older or younger. ``cs_voq.v`` holds
       about 950 lines, past the split guideline.
   * - cs_credit
     - A partner that stops sending with its link up keeps the cells of
       borrowed credits it has not used, because advertised credits are never
       taken back. A received TLP that the ingress ends without a report (a
       nullified one) holds a link-down loan until the ingress has been idle
       for three cycles. No assertion guards the count of open received TLPs.
       Reservations and maximums are parameters not yet tuned by the
       performance tests. The model of ``test_local_credits`` was last changed
       by the unit's designer.
   * - cs_cont, cs_err, cs_cfg, cs_hp
     - The upstream ingress logs Poisoned TLP Received for every poisoned TLP it
       forwards. A slot's Surprise Down, and the link-loss trigger with it,
       comes 16 cycles after DL-down, and a module whose presence contact opens
       later than that is still reported as Surprise Down. The containment
       engine sees a slot's link loss one cycle late, because the link state is
       registered on its way for timing. An uncorrectable free record leaks its
       cells and credits until reset, as specified, so repeated faults slowly
       starve a port. ``pclk`` must not be faster than ``clk``.
   * - RAM macros
     - The macro views of the layout are written by ``layout/macro_views.py``
       in the style of the platform's placeholders, not by a memory compiler.
       Every shape takes the access, setup and hold times of the platform view
       of its kind whatever its size, its area follows the platform's area per
       bit, and it has pins along one edge only, so the wide shapes are tall
       and narrow (``fakeram7_32x144`` is 7.5 by 44.5 um). The views have no GDS
       (``GDS_ALLOW_EMPTY``). The replay buffer keeps one register file per
       bank, 16 and 32 of them, because each bank takes its own row address.
       The descriptor store of the ordering queues registers its writes ahead
       of its RAMs and forwards the staged row to a read of the next cycle,
       which adds about 1,000 flops to each queue.
   * - reference model
     - It treats TLPs that finish on a slot's receive stream within 32 cycles
       after a containment as allowed either way. It does not check AER,
       hot-plug or register contents, which the tests compare themselves. Its
       link error model runs online only, because the trace does not carry
       bad DLLPs and ``rx_err`` cycles, and it treats an ACK within 30 cycles
       of a replay timer expiry as uncertain, because the pipeline latencies
       between the MAC interface and the timer are not specified.
   * - top-level tests
     - Most tests run on one stimulus seed, each from its own random initial
       state. The top-level tests of duplicate completions and of completions
       dropped behind a bad LCRC pass on the RTL before the drop records of the
       ordering queues were given room, so the overflow of those records is
       shown only by the queue and ingress unit tests. Only the ingress checker's reset property checks the first clock
       edge in reset; the other properties are off while the reset is low.
       ``config_apb_same_register`` sweeps 24 relative timings but cannot show
       that it hit the exact coincident cycle. No peer AtomicOps are driven,
       because the root complex model cannot route them.
       ``replay_rollover_random_faults`` runs about two minutes, over the
       one-minute aim for a CI test, so it runs in the long regression only
       beside the directed rollover tests of CI. In Verilator, ``$past`` of a signal
       declared inside a generate block gave wrong values in the failover
       checker, which now keeps its own registers. Every ``$past``,
       ``$stable``, ``$rose`` and ``$fell`` of the bound checkers was searched
       for such a signal. None remains: the generate blocks of the other
       checkers take ``$past`` only of ports indexed by the loop variable
       (``cs_ort_chk``, ``cs_sbuf_chk``, ``cs_xbar_chk``, ``cs_ing_chk``,
       ``cs_fover_chk``), and the new checkers keep their own registers. A testbench coroutine that wakes on a
       ``pclk`` edge and then drives a ``clk`` handshake loses the request when
       the two edges coincide, which they do every 25 ``pclk`` cycles. The
       periphery testbench's configuration driver waits for a ``clk`` edge
       first. ``dv/top`` and ``dv/common`` were searched for every write to a
       signal of the switch and every wait on ``pclk``. Configuration requests
       and the MAC streams are driven only by the harness's clock loop, which
       wakes on ``clk`` alone, so they cannot be lost this way. The RAM error
       injection of the fault tests (``flip_rows``, ``flip_parallel``,
       ``flip_all``) and the one-cycle ``up_hot_reset`` pulse of the hot reset
       tests drive ``clk`` signals straight from the test, and every caller
       reached them from a ``clk`` edge, so no flip or pulse was lost. They now
       wait for a ``clk`` edge first all the same. The APB accesses driven by
       hand start on a ``pclk`` edge, except the read during reset of
       ``reset_under_traffic``, which now waits for one.
   * - mutants
     - The table holds 129 rows. Two are waived, the most that may be. Row
       86 (egress ordered list) is neither killed nor proved: its mutant
       marks an entry sent in a cycle without a report, and no test or proof
       shows whether that can change an output. Row 100 (data link layer
       transmit packer) is not run in the team simulator, where its test
       never returns to the testbench, and it was not run on Verilator. Rows
       25, 28, 30, 53, 113, 119, 121 and 124 are proved equivalent in
       ``make formal``: row 25 with one slot only, row 113 at one slot and
       eight entries, and row 53 under the read stream contract of the data
       link layers, which the checker of the data link layer asserts. Row 20
       is killed only in the team simulator, whose four-state values show
       its extra loop pass. Rows 122 and 123 were confirmed killed in the
       team simulator only. The clock gate cell ``cs_clk_gate``, whose rows
       34 and 39 are killed by its own unit test, is instantiated by no
       unit.

Accepted
--------

A completion replayed after an upstream failover can reach the host twice,
and a request the host re-sends on the survivor can execute twice at a slot.
Only an end-to-end sequence on the upstream paths removes such duplicates,
and that is later work.
