Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was worked through as a concrete
case, and the plan was changed. The test column names the test or run that
covers the finding in this repository. A finding whose unit is not in this
build is marked as not yet covered, and its rule is carried in the
specification or the architecture.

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
     - Not yet covered: the reorder buffer is not in this build. Planned top-level test: line rate on eight ports with every packet held for 50 us, then full release.
   * - DR-2
     - An append in the cycle the release engine pops the last element is stranded.
     - High
     - Two-lock release queue with append and pop counts.
     - ``make model`` (channel pipeline model). Unit test of the release queue not yet covered: the gap tracker is not in this build.
   * - DR-3
     - The release engine emits a cell whose payload has not yet been copied from a backed-up port FIFO.
     - High
     - Written bit on each first cell; a channel is eligible only when its head is written or is a marker.
     - Not yet covered: the reorder buffer is not in this build.
   * - DR-4
     - A low-class channel's popped element waiting behind its own direct deliveries blocks a high-class channel's release.
     - High
     - Pop only channels without outstanding direct deliveries, and stage release work per class.
     - Not yet covered: the release path is not in this build.
   * - DR-5
     - A line-rate channel never returns to direct delivery after one reorder.
     - High
     - The release queue is empty when append and pop counts are equal.
     - ``make model`` (channel pipeline model). Top-level test not yet covered: the release path is not in this build.
   * - DR-6
     - A channel at its quota can never close its first gap, because the filling reply must be held.
     - High
     - A packet at the frontier is delivered directly whenever the release queue is empty.
     - Not yet covered: holding is not in this build.
   * - DR-7
     - A lost range or session start behind a non-empty release queue has no element to carry it.
     - High
     - A pool of 64 control elements; with none free, the packet is dropped and H kept.
     - ``make model`` (channel pipeline model). Not yet covered in RTL: the release queue is not in this build.
   * - DR-8
     - Old-session copies on the lagging line restart the channel again, and a new session started at its first seen packet loses its first sequences without a marker.
     - High
     - Keep the previous session ID and drop its packets as stale; start a new session at the configured first sequence.
     - ``make test-seq`` (session cases) and the top-level tests ``session`` and ``session_review`` in ``make test``.
   * - DR-9
     - A snapshot whose last-applied sequence lies below E or above H moves E backwards or lets a late live packet in.
     - High
     - Skip a snapshot with L + 1 at or below E; otherwise E = L + 1, H = max(H, E).
     - ``make model`` (gap-recovery model). Not yet covered in RTL: snapshot recovery is not in this build.
   * - DR-10
     - Lazily cancelled timers hold gap records until their bound and empty the pool.
     - High
     - One wheel entry per record, doubly linked slot lists, immediate return of a closed gap's record.
     - Not yet covered: the recovery engine is not in this build.
   * - DR-11
     - The single-cycle sequencing decision with 64-bit arithmetic does not fit 2.604 ns.
     - High
     - Arithmetic one stage earlier, also against the same-channel packet one cycle ahead; the decision only selects.
     - ``make test-seq`` forwarding cases at full rate; timing by ``make synth`` (see the known issues in the README).
   * - DR-12
     - Channels sharing a retransmission server cannot tell their replies apart, and a one-slot cuckoo table fills to only about half.
     - High
     - Per-channel reply port (and optional session ID) in requests; two-entry buckets.
     - ``make test-lkp`` fill test and the top-level test ``all_channels`` with 1,536 keys. Request building not yet covered: the recovery engine is not in this build.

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
     - ``make model`` (channel pipeline model, anchor rule). Not yet covered in RTL: the gap tracker is not in this build.
   * - R2-2
     - A snapshot end after the gap was resolved moves E backwards and leaves the channel with no matching decision.
     - High
     - Compare L + 1 with E again at the end flag and change nothing when it is at or below E.
     - ``make model`` (gap-recovery model). Not yet covered in RTL: snapshot recovery is not in this build.
   * - R2-3
     - Extending a queued marker loses a range when the release engine pops that marker in the same cycle.
     - High
     - A queued marker is never modified; every later lost range appends its own control element.
     - ``make model`` (channel pipeline model). Not yet covered in RTL: the release queue is not in this build.
   * - R2-4
     - One ring-overflow marker cannot describe losses of several channels that share a ring.
     - High
     - Per-channel dropped ranges, each written as its own lost-range record before the channel's next record.
     - ``make test-dma`` shared-ring case and the top-level tests ``ring_full`` and ``ring_hold_stream``.
   * - R2-5
     - A range too wide to recover is marked lost ahead of earlier open gaps.
     - High
     - While a gap is open, the lost range is appended behind the last gap's held segment.
     - ``make model`` (channel pipeline model). Not yet covered in RTL: gaps are never open in this build.
   * - R2-6
     - A 32-bit channel restarting its session is widened against the old frontier and emits a false lost range of about 2^32.
     - High
     - Widen and compare against the new session's frontier for the restarting packet and the same-channel packet behind it.
     - ``make test-seq`` restart-widening case and the top-level test ``session_review``.
