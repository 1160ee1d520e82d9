Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was worked through as a concrete
case, and the plan was changed. The test column names the test or run that
covers the finding in this repository. A named test that does not pass on
this build is listed in ``dv/known_failures.txt`` with its reason.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - Eight single-line ports at minimum size with every packet held overflow the port FIFOs, because one-port even/odd banks move one held packet per two cycles.
     - High
     - Each bank is a 1R1W RAM with four rows per cell, one beat in and one out per cycle.
     - ``make test-buf`` rate case (one beat in and one out per cycle with eight ports of one-row packets) and the top-level test ``gap_line_rate``.
   * - DR-2
     - An append in the cycle the release engine pops the last element is stranded.
     - High
     - Two-lock release queue with append and pop counts.
     - ``make model`` (channel pipeline model), ``make test-gap`` (append in the cycle of the last pop) and the top-level test ``gap_last_pop``.
   * - DR-3
     - The release engine emits a cell whose payload has not yet been copied from a backed-up port FIFO.
     - High
     - Written bit on each first cell; a channel is eligible only when its head is written or is a marker.
     - ``make test-buf`` (a dequeue of an unwritten packet is asserted against) and the top-level test ``gap_backlog_fill``.
   * - DR-4
     - A low-class channel's popped element waiting behind its own direct deliveries blocks a high-class channel's release.
     - High
     - Pop only channels without outstanding direct deliveries, and stage release work per class.
     - ``make test-gap`` (a waiting channel beside a releasing one), ``make test-out`` (no cross-class blocking of release entries) and the top-level test ``gap_class_block``.
   * - DR-5
     - A line-rate channel never returns to direct delivery after one reorder.
     - High
     - The release queue is empty when append and pop counts are equal.
     - ``make model`` (channel pipeline model) and the top-level test ``gap_return_direct``.
   * - DR-6
     - A channel at its quota can never close its first gap, because the filling reply must be held.
     - High
     - A packet at the frontier is delivered directly whenever the release queue is empty.
     - ``make test-seq`` quota case and the top-level test ``gap_quota_reply``.
   * - DR-7
     - A lost range or session start behind a non-empty release queue has no element to carry it.
     - High
     - A pool of 64 control elements; with none free, the packet is dropped and H kept.
     - ``make model`` (channel pipeline model), ``make test-seq`` no-control-element case and the top-level test ``gap_pool_empty``.
   * - DR-8
     - Old-session copies on the lagging line restart the channel again, and a new session started at its first seen packet loses its first sequences without a marker.
     - High
     - Keep the previous session ID and drop its packets as stale; start a new session at the configured first sequence.
     - ``make test-seq`` (session cases) and the top-level tests ``session`` and ``session_review`` in ``make test``.
   * - DR-9
     - A snapshot whose last-applied sequence lies below E or above H moves E backwards or lets a late live packet in.
     - High
     - Skip a snapshot with L + 1 at or below E; otherwise E = L + 1, H = max(H, E).
     - ``make model`` (gap-recovery model), ``make test-seq`` snapshot cases and the top-level tests ``gap_snapshot_bounds``, ``gap_snapshot_straddle`` and ``gap_snapshot_held``.
   * - DR-10
     - Lazily cancelled timers hold gap records until their bound and empty the pool.
     - High
     - One wheel entry per record, doubly linked slot lists, immediate return of a closed gap's record.
     - ``make test-rcv`` (a close removes its timer entry at once) and the top-level test ``gap_sustained``, which reads ``GAP_STATUS``.
   * - DR-11
     - The single-cycle sequencing decision with 64-bit arithmetic does not fit 2.604 ns.
     - High
     - Arithmetic one stage earlier, also against the same-channel packet one cycle ahead; the decision only selects.
     - ``make test-seq`` forwarding cases at full rate; timing by ``make synth-seq``, worst setup slack +58.5 ps before placement at the slow corner.
   * - DR-12
     - Channels sharing a retransmission server cannot tell their replies apart, and a one-slot cuckoo table fills to only about half.
     - High
     - Per-channel reply port (and optional session ID) in requests; two-entry buckets.
     - ``make test-lkp`` fill test, the top-level test ``all_channels`` with 1,536 keys, ``make test-rcv`` (two channels sharing a session) and the top-level test ``gap_shared_session``.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R2-1
     - The anchor element of a drained release queue is freed and reused by another channel, whose list is then spliced through it.
     - High
     - Links live in their own node pool, one node per element plus one per channel, and only the anchor node is kept.
     - ``make model`` (channel pipeline model, anchor rule), ``make test-gap`` (cell reuse across two channels) and the top-level tests ``gap_anchor_reuse`` and ``cx_anchor_pool``.
   * - R2-2
     - A snapshot end after the gap was resolved moves E backwards and leaves the channel with no matching decision.
     - High
     - Compare L + 1 with E again at the end flag and change nothing when it is at or below E.
     - ``make model`` (gap-recovery model) and the top-level tests ``gap_snapshot_end`` and ``cx_snapshot_recheck``.
   * - R2-3
     - Extending a queued marker loses a range when the release engine pops that marker in the same cycle.
     - High
     - A queued marker is never modified; every later lost range appends its own control element.
     - ``make model`` (channel pipeline model), ``make test-gap`` (a marker popped in the cycle of a second lost range) and the top-level tests ``gap_marker_pop`` and ``cx_new_marker``.
   * - R2-4
     - One ring-overflow marker cannot describe losses of several channels that share a ring.
     - High
     - Per-channel dropped ranges, each written as its own lost-range record before the channel's next record.
     - ``make test-dma`` shared-ring case and the top-level tests ``ring_full`` and ``ring_hold_stream``.
   * - R2-5
     - A range too wide to recover is marked lost ahead of earlier open gaps.
     - High
     - While a gap is open, the lost range is appended behind the last gap's held segment.
     - ``make test-seq`` wide-range case and the top-level test ``gap_wide_behind``.
   * - R2-6
     - A 32-bit channel restarting its session is widened against the old frontier and emits a false lost range of about 2^32.
     - High
     - Widen and compare against the new session's frontier for the restarting packet and the same-channel packet behind it.
     - ``make test-seq`` restart-widening case and the top-level test ``session_review``.

Third review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R3-4
     - A direct arrival, a release arrival and a leave can update the counts of three channels in one cycle. With the counts in a RAM, the read for a leave is issued before the write of a same-channel direct arrival, the leave clears direct-busy, a popped element overtakes the direct delivery, and the delivery is dropped below the next sequence.
     - High
     - ``dfh_out`` keeps its per-channel counts in flops.
     - ``make test-out`` (a direct arrival followed one cycle later by a leave of the same channel while a popped element of the channel waits, counted and required by the testbench) and the top-level tests ``inorder``, ``gap_last_pop`` and ``gap_return_direct``.
