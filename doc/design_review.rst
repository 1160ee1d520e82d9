Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was worked through as a concrete
case, and the plan was changed. The last column names the unit cases, proofs,
model runs and top-level tests that cover the finding. All of them passed on
this build in ``make test`` and ``make formal``, and ``make model`` found no
error in either model. A named test that fails is listed in
``dv/known_failures.txt`` with its reason, and none is listed now.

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
     - ``make test-buf`` rate case (one beat in and one out per cycle with eight ports of one-row packets) and the top-level test ``gap_line_rate``, in which seven of every eight packets on all eight ports, at the spacing of minimum frames, pass through the buffer for 52 us with no drop. Holding every packet for 50 us would need about 14,900 of the 8,192 cells, so each block of eight is held for seven packet slots instead.
   * - DR-2
     - An append in the cycle the release engine pops the last element is stranded.
     - High
     - Two-lock release queue with append and pop counts.
     - ``make model`` (channel pipeline model), ``make formal`` proof ``gap_rel_queue``, ``make test-gap`` case ``test_append_at_pop`` and the top-level test ``gap_last_pop``.
   * - DR-3
     - The release engine emits a cell whose payload has not yet been copied from a backed-up port FIFO.
     - High
     - Written bit on each first cell; a channel is eligible only when its head is written or is a marker.
     - ``make test-buf`` (assertion ``a_deq_written`` in ``dfh_buf``), ``make test-gap`` case ``test_waiting_channel`` (a channel whose head is not yet written releases nothing while another releases 40 elements) and the top-level test ``gap_backlog_fill``.
   * - DR-4
     - A low-class channel's popped element waiting behind its own direct deliveries blocks a high-class channel's release.
     - High
     - Pop only channels without outstanding direct deliveries, and stage release work per class.
     - ``make test-gap`` case ``test_waiting_channel``, ``make test-out`` (a waiting element of a low class beside the release of a high class) and the top-level tests ``gap_class_block`` and ``latency_recovery``. In ``latency_recovery`` an in-order channel on port 6 keeps its latency within 40 cycles while a channel of the same class on ports 0 and 1 holds data behind gaps that both lines miss and releases it on the replies.
   * - DR-5
     - A line-rate channel never returns to direct delivery after one reorder.
     - High
     - The release queue is empty when append and pop counts are equal.
     - The top-level test ``gap_return_direct``, which requires the ``HELD`` count of each port to stay unchanged from 1,000 cycles after the reorder to the end of the run. The channel pipeline model of ``make model`` takes the same empty test but does not check that direct delivery resumes.
   * - DR-6
     - A channel at its quota can never close its first gap, because the filling reply must be held.
     - High
     - A packet at the frontier is delivered directly whenever the release queue is empty.
     - ``make test-seq`` case ``test_gap_limits`` (quota reached) and the top-level tests ``gap_quota_reply`` and ``gap_watermark``. In ``gap_watermark`` the global watermark is full, and the replies at the frontier of three channels far below their quotas are delivered directly. The assertion ``a_quota_held`` (``dfh_seq_quota_props``, simulation only) is bound to ``dfh_seq`` in both and fails when a reservation takes a channel past its quota.
   * - DR-7
     - A lost range or session start behind a non-empty release queue has no element to carry it.
     - High
     - A pool of 64 control elements; with none free, the packet is dropped and H kept.
     - ``make model`` (channel pipeline model), ``make test-seq`` case ``test_gap_limits`` (no control element) and the top-level tests ``gap_pool_empty``, ``gap_control_empty`` (64 control elements taken, the next six channels drop their packet and a later marker covers it) and ``gap_control_reveal``.
   * - DR-8
     - Old-session copies on the lagging line restart the channel again, and a new session started at its first seen packet loses its first sequences without a marker.
     - High
     - Keep the previous session ID and drop its packets as stale; start a new session at the configured first sequence.
     - ``make test-seq`` case ``test_sessions`` and the top-level tests ``session``, ``session_review`` and ``gap_session``.
   * - DR-9
     - A snapshot whose last-applied sequence lies below E or above H moves E backwards or lets a late live packet in.
     - High
     - Skip a snapshot with L + 1 at or below E; otherwise E = L + 1, H = max(H, E).
     - ``make model`` (channel pipeline model), ``make test-seq`` case ``test_gap_snapshot`` and the top-level tests ``gap_snapshot_bounds``, ``gap_snapshot_straddle`` and ``gap_snapshot_held``.
   * - DR-10
     - Lazily cancelled timers hold gap records until their bound and empty the pool.
     - High
     - One wheel entry per record, doubly linked slot lists, immediate return of a closed gap's record.
     - ``make formal`` proofs ``rcv_wheel_lists`` and ``rcv_wheel``, ``make test-rcv`` case ``cancel`` (closed gaps never expire) and the top-level test ``gap_sustained``. It opens 1,290 gaps with a bound of 1 s, which would empty the pool of 256 if records waited for their bound, and requires that no sequence is lost. It fails when a poll of ``GAP_STATUS`` finds fewer than 128 free records, because its 32 channels with four gaps each can take no more, and when the pool is not full again after the run. On this build (``make -f dv/top/top.mk test-top``) it never saw fewer than 252.
   * - DR-11
     - The single-cycle sequencing decision with 64-bit arithmetic does not fit 2.604 ns.
     - High
     - Arithmetic one stage earlier, also against the same-channel packet one cycle ahead; the decision only selects.
     - ``make model`` (channel pipeline model, rule ``FORWARD``) and ``make test-seq`` cases ``test_copies`` and ``test_gap_forwarding`` at full rate. Before placement at the slow corner, ``make synth-seq`` gives +13.8 ps on the decision loop, the worst path of the unit, and ``make synth`` gave +142.7 ps for ``dfh_seq`` in place on the RTL before a refusal extended the last gap and a session start took a second control element.
   * - DR-12
     - Channels sharing a retransmission server cannot tell their replies apart, and a one-slot cuckoo table fills to only about half.
     - High
     - Per-channel reply port (and optional session ID) in requests; two-entry buckets.
     - ``make test-lkp`` fill test, the top-level test ``all_channels`` with 1,536 keys, ``make test-rcv`` case ``shared_session`` and the top-level test ``gap_shared_session``.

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
     - ``make model`` (channel pipeline model, rule ``ANCHOR_POOL``), ``make formal`` proof ``gap_rel_queue``, ``make test-gap`` case ``test_cell_reuse`` and the top-level tests ``gap_anchor_reuse`` and ``cx_anchor_pool``.
   * - R2-2
     - A snapshot end after the gap was resolved moves E backwards and leaves the channel with no matching decision.
     - High
     - Compare L + 1 with E again at the end flag and change nothing when it is at or below E.
     - ``make model`` (channel pipeline model, rule ``SNAPSHOT_RECHECK``) and the top-level tests ``gap_snapshot_end`` and ``cx_snapshot_recheck``.
   * - R2-3
     - Extending a queued marker loses a range when the release engine pops that marker in the same cycle.
     - High
     - A queued marker is never modified; every later lost range appends its own control element.
     - ``make test-gap`` case ``test_marker_at_pop`` and the top-level tests ``gap_marker_pop`` and ``cx_new_marker``. The channel pipeline model of ``make model`` keeps the rule (``NEW_MARKER``) but is too small to reach the case.
   * - R2-4
     - One ring-overflow marker cannot describe losses of several channels that share a ring.
     - High
     - Per-channel dropped ranges, each written as its own lost-range record before the channel's next record.
     - ``make test-dma`` shared-ring case and the top-level tests ``ring_full`` and ``ring_hold_stream``.
   * - R2-5
     - A range too wide to recover is marked lost ahead of earlier open gaps.
     - High
     - While a gap is open, the lost range is appended behind the last gap's held segment.
     - ``make model`` (channel pipeline model, rule ``LOST_BEHIND_GAP``), ``make test-seq`` case ``test_gap_rows`` (too wide behind open gaps) and the top-level tests ``gap_wide_behind`` and ``cx_lost_behind_gap``.
   * - R2-6
     - A 32-bit channel restarting its session is widened against the old frontier and emits a false lost range of about 2^32.
     - High
     - Widen and compare against the new session's frontier for the restarting packet and the same-channel packet behind it.
     - ``make test-seq`` case ``test_sessions`` (restart at ``first_seq`` 1 from 3,000,000,000) and the top-level test ``session_review``.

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
   * - R3-1
     - With the per-queue tables in RAM, a read of the winner's head, anchor and pop count in the pop cycle, or of tail and append count before a command applies, adds a cycle to the pop path, and a minimum-frame channel never returns to direct delivery after a reorder.
     - High
     - The command stage reads its rows in the cycle the command arrives, from the command queue's next head. The one release candidate carries its head entry (link, node to free, pops before it) and append count, read while it is picked. Heads are banked by writer (install, fetch).
     - ``make test-gap`` case ``test_first_pop`` (four cycles from command to pop for a held packet, three for a control element) and the top-level tests ``gap_return_direct`` and ``gap_direct_leave``. The path is shown in the architecture document, Gap path.
   * - R3-2
     - A pop count forwarded to ``dfh_seq`` in the pop cycle counts the pop twice, and a fetch that sees an append count in its write cycle reads the old link row.
     - High
     - No count crosses the two sides of the queue earlier than a flop would show it. Each reader keeps its own copy written in the owner's write cycle.
     - ``make test-gap`` random run, which counts and requires pipeline reads of a channel in the cycle of its pops and fetches in the cycle of an append to their queue, with assertions that every pop and fetch uses exactly the counts written before its cycle, and the top-level tests ``gap_swap_rate`` and ``gap_fill_pair``.
   * - R3-3
     - With the timer-wheel links in one-write RAM, a remove and insert writes the next links twice, the previous links three times and two slot heads. At three cycles per list operation the walk of 256 records takes 9.3 us against the 8 us tolerance, and the 32-entry update queue, which has no backpressure, overflows after about 70 cycles of pairwise reordering at line rate and loses gap opens.
     - High
     - Links, slot heads and one armed bit per record stay in flops, one list operation per cycle. Only the record fields move to RAM, in two copies for the update stages and the walker. The update queue is four RAM banks, one bank per update of a decision, and it stalls the issue point before it can overflow (R4-3).
     - ``make formal`` proof ``rcv_wheel_lists``, ``make test-rcv`` cases ``one_deadline_256`` (256 records on one level-1 deadline, every line wait and bound within the tolerance at 384 cycles per microsecond) and ``split_reorder`` (reordering with splits at line rate under ``a_no_overflow``), and the top-level tests ``gap_pool_deadline``, ``gap_pool_cascade``, ``gap_pairwise`` and ``gap_record_reuse`` under the same assertion.
   * - R3-4
     - A direct arrival, a release arrival and a leave can update the counts of three channels in one cycle. With the counts in a RAM, the read for a leave is issued before the write of a same-channel direct arrival, the leave clears direct-busy, a popped element overtakes the direct delivery, and the delivery is dropped below the next sequence.
     - High
     - ``dfh_out`` keeps its per-channel counts in flops.
     - ``make test-out`` (a direct arrival followed one cycle later by a leave of the same channel while a popped element of the channel waits, counted and required by the testbench) and the top-level tests ``gap_last_pop``, ``gap_return_direct`` and ``gap_direct_leave``, in which direct deliveries meet popped elements of their own channel.
   * - R3-5
     - One command step reads two segments, a split writes two records and a close re-reads the segment it has just written.
     - Medium
     - Class per channel stays in flops. The segment table has two read copies, the split's second write waits in a buffer that is forwarded to both reads, and the re-read is forwarded.
     - ``make test-gap`` cases ``test_split_close`` (a close of the same record in the cycle after a split), ``test_two_records`` (two records of one channel changed by back-to-back decisions) and ``test_class_change``, and the top-level tests ``gap_class_change``, ``gap_split_packet`` and ``gap_split_expiry``.

Review of the RAM conversion
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R4-1
     - A split that takes two command cycles needs 1.07 command cycles per cycle when 32 channels at line rate each reorder groups of eight packets into three splits and four direct closes, so ``o_stall`` stays up and the ports drop frames.
     - High
     - The split writes the moved segment at once and its own new segment through an eight-entry buffer that drains in cycles without a segment write, so a split costs one command cycle.
     - ``make test-gap`` case ``test_split_rate``, which fails on any cycle with ``o_stall``.
   * - R4-2
     - A pick of a refetched head in the cycle its fetch lands would read the head bank in its write cycle and pop the old head again.
     - High
     - The pick uses the flop bits, which show the landing from the next cycle, so one queue pops at most every third cycle, as before.
     - ``make test-gap`` cases ``test_throughput`` (release rate of one channel) and ``test_back_to_back``.
   * - R4-3
     - Every channel receives each group of eight sequences as n+7, n+1, n+3, n+5, n, n+2, n+4, n+6 at line rate. Each of the three splits also changes its parent, so 8 packets send 11 updates, 1.066 updates per cycle against a drain of one. The update queue, which had no backpressure, overflows after about 970 cycles and loses opens and closes.
     - High
     - The queue holds 128 updates and raises the issue stall while fewer than 96 entries are free, room for the decisions past the issue point.
     - ``make test-rcv`` case ``split_reorder`` (this pattern at 0.775 decisions per cycle, the stall honoured 20 cycles late, under ``a_no_overflow``).
   * - R4-4
     - Opening 256 records four per cycle overflows the update queue before the expiry bound is measured.
     - Low
     - The test opens one record per cycle on average, all within one microsecond.
     - ``make test-rcv`` case ``one_deadline_256``.
