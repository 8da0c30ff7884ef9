Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second reading of the plan added the cases
marked R. The table keeps each failing case, its severity, the fix now in the
architecture or the reason for none, and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - case
     - failing case
     - severity
     - fix
     - covering test or run
   * - DR-1
     - Partner credits taken at commit: two writes granted before the first
       commits both pass the check on one posted header credit.
     - serious
     - Credits are taken at the grant and given back on rollback or nullify.
     - egress tests ``test_one_posted_credit`` and
       ``test_failover_tight_credits``, credit bound checker, top-level tests
       ``one_posted_credit`` and ``one_posted_credit_at_slot``. Egress tests
       ``test_one_queue_tight_credits``, ``test_sources_tight_credits`` and
       ``test_mixed_tight_credits``, top-level test
       ``short_writes_one_payload_credit``.
   * - DR-2
     - Reserving ceil(D/4) cells per class: 32 eight-byte writes on 32
       header and 32 data credits need 32 cells, not 8.
     - serious
     - Reserve min(D, ceil((D + 3H)/4)) cells and lend within that bound.
     - shared buffer test ``reservation_exhaustion``, top-level tests ``credit_allowance`` and ``credit_allowance_completions``.
   * - DR-3
     - The tracker freed an entry at the header of a cut-through completion
       that then failed LCRC, so its replay was dropped as stale.
     - serious
     - Lock at the header, update at a good close, release unchanged otherwise.
     - ingress tests ``test_ct_completion_lcrc`` and ``test_split_voided_part``, tracker tests ``lock_and_bad_close`` and ``split_bad_part_voids_later_parts``.
   * - DR-4
     - Back-to-back split completions at x16 line rate read the remaining
       count before the previous update was written.
     - serious
     - Forward in-flight updates by entry index.
     - tracker tests ``split_back_to_back`` and ``split_line_rate`` (one part per cycle per ingress), ingress test ``test_split_completions``, failover model (``make model``), the case file ``failover_split_completion_lock`` and ``dma_read_throughput`` at the top level.
   * - DR-5
     - A read rolled back after DL-down was also re-issued from the tracker,
       and an AtomicOp was both written off and executed.
     - serious
     - Reserve the entry at the grant, write its key at commit, free it on
       rollback.
     - tracker test ``reserve_commit_free`` (rollback frees the entry), top-level tests ``failover_acceptance_seed1`` to ``failover_acceptance_seed6`` (DL-down at random cycles under reads and AtomicOps), ``failover_write_progress`` (DL-down at chosen cycles from 0 to 60 after a write's last dword, with a read and a FetchAdd behind it), ``failover_completion_races_abort`` and the case file ``failover_completion_races_write_off`` at the top level. Top-level tests ``failover_stuck_ingress_discarded`` (a completion stuck in the dead ingress never follows the re-issue of its read) and ``failover_reissue_withdrawn`` (a read answered while its re-issue waits is not sent twice). Proof ``fover_xfer`` (no non-posted request is copied, bounded at ten cycles).
   * - DR-6
     - Per-queue rollback let a completion pass a nullified write of its own
       flow, and rolling back to head re-sent a TLP still in the transmit DLL.
     - serious
     - Roll back egress-wide from the nullified descriptor.
     - egress test ``test_cut_through_underrun``, top-level tests
       ``cut_through_errors``, ``cut_through_bad_tlp`` and
       ``failover_mid_cut_through`` (the upstream dies inside a TLP a slot is
       cutting through). Top-level test ``containment_cut_through_nullified``
       requires a nullified copy. Proof ``egr_ord`` (commits in issue order,
       a rollback returns every later entry; bounded).
   * - DR-7
     - Synthesized completions for drained requests, never tracked, were
       dropped as stale.
     - serious
     - Mark them and let them bypass the tracker lookup.
     - containment tests ``drain_requests`` and ``quiesce_live_slot``, ingress
       test ``test_injection``. Top-level tests
       ``contained_uncorrectable_request``, ``contained_damaged_address`` and
       ``contained_damaged_requester``. Proof ``cont_synth`` (one completion
       per request taken, tracked only for tracker entries and write-offs).
   * - DR-8
     - Re-issued reads stayed in the dead path's tracker, and a dead port's
       replay buffer was reset.
     - serious
     - One upstream table whose entries name their path, rewritten at
       re-issue. A dead port stays in DL_Inactive until its TLPs are moved.
     - failover model (``make model``), failover unit tests
       ``failover_kill_return_kill`` and ``failover_both_down_one_returns``,
       top-level tests ``failover_kill_return_kill_mixed`` and
       ``failover_failback``. Failover unit tests
       ``both_paths_return_together`` and
       ``both_paths_return_one_cycle_apart``, top-level tests
       ``failover_both_return_holding``, ``tracker_row_failover`` and
       ``failover_return_dies_again``. Top-level tests
       ``failover_return_dies_in_staging`` and
       ``failover_resume_drops_in_training``, and the case file
       ``failover_return_dies_before_own_run_ends`` at the top level.
       Failover unit tests ``return_dies_in_survivor_transfer``,
       ``return_dies_before_survivor_copy`` and
       ``survivor_returns_and_dies_in_split_read``, the data link layer
       test ``failover_split_held``, the failover model's run
       ``failover_thrice``, and the top-level tests of
       ``top_failover_return_dies`` (``failover_returned_dies_in_copies_seed1``
       to ``seed3`` on the full build and their four-slot variants).
   * - DR-9
     - Broadcast replicated into eight descriptors freed the shared cell at
       the first commit and returned eight credits for one.
     - serious
     - One descriptor with a target mask in a broadcast queue, freed once.
     - queue tests ``broadcast``, ``broadcast_burst``, ``broadcast_random``,
       ``broadcast_rollback`` and ``broadcast_bad_posted``, top-level test
       ``broadcast_under_posted`` (with the PME_Turn_Off exchange). Queue tests
       ``broadcast_burst_eight``, ``broadcast_interleaved``,
       ``broadcast_take_meets_skip`` and ``stamp_wrap_holds_broadcast``,
       top-level test ``broadcast_burst_under_traffic`` (0.963 of the other
       traffic's throughput, on the take port).
   * - DR-10
     - One packet start per receive beat cannot carry 4-dword reads at the
       x8 link's TLP rate.
     - serious
     - 4-dword segments with up to 4 (x8) or 8 (x16) starts per beat, a packed
       receive FIFO and an extractor of one TLP per cycle.
     - data link layer tests of minimum-TLP and DLLP bursts on x8 and x16.
   * - DR-11
     - Peer reads redirected upstream were never retired when their
       completions went straight to the requesting slot.
     - serious
     - Slot completions routed to another slot are also looked up upstream.
     - tracker test ``redirected_peer_reads`` (1,100 reads), top-level tests ``redirected_peer_reads`` and ``acs_redirect``.
   * - DR-12
     - Cut-through from x8 into x16 had no header before the close and ran
       dry at half a 512-byte TLP.
     - serious
     - Header written at link, x16 egress fed by x8 starts with at most a
       quarter left, underruns counted.
     - egress tests ``test_cut_through_underrun``, ``test_cut_through_random``
       and ``test_cut_through_digest``, top-level tests ``cut_through_widths``,
       ``idle_latency``, ``ecrc_cut_through_digest`` (digests x8 to x16 and x16
       to x8), ``containment_cut_through_source``, ``cut_through_start`` and
       ``cut_through_slow_slot``, data link layer tests
       ``pause_after_every_beat`` and ``one_beat_in_48_cycles``, ingress test
       ``test_pause_every_beat``.
   * - DR-13
     - A first-fit allocator placed one TLP's cells in one bank, so an x16
       egress read one cell per cycle against 1.23 needed.
     - serious
     - Rotating start bank per writer, distinct banks within a TLP preferred.
     - shared buffer test ``x16_read_rate`` (1.59 cells per cycle), egress
       tests ``test_upstream_busy`` and ``test_short_writes_line_rate``,
       top-level tests ``upstream_busy_512b_writes`` and ``upstream_busy_mix``.
       Top-level tests ``short_writes_start_rate`` and
       ``short_writes_one_payload_credit``.
   * - DR-14
     - Read arbitration and write allocation did not fit one cycle.
     - minor
     - Reads arbitrated two cycles and writes allocated one cycle ahead.
     - ``make synth-unit UNIT=sbuf`` (99 ps to spare at the slow corner).
   * - DR-15
     - The 512-cycle failover bound had unstated conditions.
     - minor
     - The interface specification states them.
     - stated in the interface specification. Failover unit test
       ``case_failover_survivor_zero_credits`` and top-level tests
       ``failover_zero_credit_survivor`` and the case file
       ``failover_survivor_zero_credits`` cover the survivor without credits,
       ``failover_survivor_replay_full`` a full survivor replay buffer and
       ``failover_survivor_nak_replay`` a NAK replay in progress. Data link
       layer test ``nak_during_held_read``, top-level tests
       ``failover_nak_during_held_read`` and ``failover_reissue_last_credit``.
   * - DR-16
     - The replay buffers hold 1 us of line-rate traffic only when packed by
       dword.
     - minor
     - Dword packing.
     - data link layer test of replay buffer occupancy at 1 us of ACK latency.
   * - DR-17
     - An APB reset during a toggle-handshake crossing caused a stale access.
     - minor
     - Four-phase handshake with a synchronized out-of-reset flag.
     - APB tests ``presetn_in_traffic`` and ``rst_n_in_traffic``, top-level
       tests ``apb_reset_alone`` and ``core_reset_mid_traffic``. APB test
       ``short_presetn_during_access``, top-level test
       ``hot_reset_from_host_seed2``.
   * - DR-18
     - Type 1 to Type 0 conversion ignored the Device Number.
     - minor
     - Non-zero devices get Unsupported Request unless ARI Forwarding is on.
     - ingress test ``test_config_device1``, top-level test ``type1_conversion``.
   * - DR-19
     - A completion replayed after failover can reach the host twice, and a
       request the host re-sends can execute twice at a slot.
     - accepted
     - None in the switch: only an end-to-end sequence on the upstream paths
       removes such duplicates. Listed as a known issue.
     - top-level test ``failover_duplicate_after_ack`` shows the accepted duplicate.
   * - R-1
     - A late completion for a written-off AtomicOp matches the requester's
       next request with the same tag.
     - serious
     - Quarantine the key of every written-off or re-issued request.
     - tracker tests ``quarantine_write_off``, ``quarantine_reissue``, ``quarantine_key_reused`` and ``quarantine_timeout``, egress test ``test_key_quarantine``, failover model, and the case file ``failover_late_completion_tag_reuse`` at the top level.
   * - R-2
     - A slot's replay buffer kept over containment sends old TLPs to a newly
       inserted module.
     - serious
     - Purge the replay buffer and receive FIFO of a slot before its link
       leaves DL_Inactive. A release also waits until the slot's egress
       holds nothing and no queue offers it a head, and an egress withdraws a
       beat that its data link layer has not started when the link goes
       down.
     - data link layer test of link down in mid-TLP on a slot build,
       containment test ``release_waits_for_egress``, egress tests
       ``test_blocked_link_loss_short`` and ``test_blocked_link_loss_long``,
       top-level tests ``hot_swap_under_traffic``, ``slot_reinsert``,
       ``containment_peer_write_in_flight``, ``containment_completion_race``
       and ``containment_cut_through_target``. Top-level tests
       ``start_table_single_bit``, ``start_table_double_bit`` and
       ``containment_cut_through_nullified``.
   * - R-3
     - Insisting on distinct banks refuses a TLP whose credits are valid when
       few banks hold free cells.
     - serious
     - Distinct banks are a preference, never a reason to refuse a write.
     - shared buffer test ``reservation_exhaustion``.
   * - R-4
     - Failover deadlocks when posted writes and completions of held sources
       wait behind re-issued reads.
     - serious
     - Release posted and completion queues of held sources once the replay
       has been transferred, and hold only their new requests.
     - failover model, failover unit tests ``case_failover_held_completion_deadlock`` and ``failover_new_np_waits_for_reissue``, top-level test ``failover_reads_outstanding`` and the case file ``failover_held_completion_deadlock`` at the top level.
   * - R-5
     - A survivor that dies during the transfer leads to older writes being
       replayed after newer ones.
     - serious
     - After an interrupted transfer replay the destination's buffer first,
       then the source's TLPs not yet committed there.
     - failover unit tests ``case_failover_survivor_dies_during_transfer`` and
       ``survivor_dies_and_returns_first``, data link layer test
       ``failover_resume_keeps_held``, top-level tests
       ``failover_second_down_during_transfer`` and
       ``failover_second_down_survivor_returns`` and the case file
       ``failover_survivor_dies_during_transfer`` at the top level (an
       expected failure). Top-level tests ``failover_return_dies_again`` and
       ``failover_damaged_header_aborted`` and the case file
       ``failover_second_down_frees_in_held_order`` at the top level.
       Proof ``fover_xfer`` (copies leave in held order, bounded at ten
       cycles). The failover model's second run (``failover_twice``) covers a
       second DL-down during a transfer and a return followed by a death; it
       found the case ``model_return_dies_during_write_off`` and passes with
       the rules now in the model.
   * - R-6
     - A bit flip in a descriptor entry sends wrong inline data or another
       TLP's cell, and frees a cell still in use.
     - serious
     - SECDED over the whole descriptor entry.
     - queue test ``secded_injection``, top-level tests
       ``descriptor_single_bit``, ``descriptor_double_bit`` and
       ``descriptor_double_bit_nonposted``. Top-level tests
       ``free_record_single_bit``, ``free_record_double_bit``,
       ``free_record_upstream_double_bit``,
       ``contained_uncorrectable_request``, ``tracker_row_single_bit``,
       ``tracker_row_double_bit`` and ``tracker_row_failover``, tracker
       tests ``row_check_slot_walk`` and ``row_check_failover_walk``.
