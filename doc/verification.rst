Verification
============

The block is verified at the top level by a C++ testbench around the
Verilator model of ``dfh_top``. Every test replays pcap files of market-data
feeds into the eight MAC ports, collects what leaves on the message stream and
in host memory, and compares it with a transaction-level reference model. The
model and the tests are written from the interface specification alone.

Testbench
---------

The testbench (``dv/top/harness.cpp``) drives the block cycle by cycle. Its
parts are listed below.

.. list-table::
   :header-rows: 1

   * - Part
     - Behaviour
   * - MAC drivers
     - One per port. Each frame of the port's pcap is sent no earlier than its
       capture time (converted to cycles at 384 MHz), one 128-bit beat per
       cycle, with optional idle cycles inside a frame. A frame can follow the
       previous one on the next cycle. ``i_rx_tuser`` is set on the last beat
       of frames that the scenario marks as bad FCS.
   * - PTP time
     - ``i_ptp_time_ns`` is a fixed 64-bit base plus the cycle count in
       nanoseconds, so every packet timestamp is known to the testbench.
   * - Stream sink
     - Random ``i_out_tready`` with a programmable ready rate and occasional
       long stalls. Checks that a beat is held unchanged until accepted, that
       ``o_out_tkeep`` is contiguous and only the last beat is partial, and
       that marker and session-start records are single 32-byte beats.
   * - Host memory
     - AXI4 write slave with random ``awready`` and ``wready``, in-order write
       responses after a random latency, and SLVERR on a chosen data burst.
       Write data may arrive before its address. Checks burst attributes, the
       64-burst limit, 4 KiB and ring-end crossings, and ``wlast``.
   * - Ring software
     - Follows each ring's producer write-back, parses the records from host
       memory, checks zero padding, and writes ``CONSUMER``. A ring can be
       held (no consumer updates) to fill it.
   * - AXI4-Lite driver
     - One write and one read at a time, or both at once in the first cycle
       after reset.
   * - Watchdog
     - Every test ends with a failure when it passes its cycle budget (400,000
       cycles unless the scenario sets another).

Tests start from random initial state: the model is built with
``--x-assign unique --x-initial unique`` and run with
``+verilator+rand+reset+2`` and a fixed seed per test. Assertions are on.

Reference model
---------------

The model (``dv/top/model.cpp``) follows the specification at the level of
packets and records. Frames are applied in the order of their last beat (ports
in ascending order within a cycle), and register writes in the order in which
they completed. It covers:

* frame acceptance and the port counters in the specified order of causes,
* the lookup table and its command results,
* descriptor extraction, heartbeats and the malformed rules,
* sessions (establish, stale, restart, halt), reset-state commands,
* 32-bit widening against the frontier, after a restart against the new one,
* arbitration modes and staleness, duplicates, trims and lost ranges,
* the message walk, including the malformed lost range after an overrun,
* records, destinations, ring slot accounting with per-channel overflow
  markers (written as soon as one slot is free), disabled and stopped rings,
* channel counters, channel status E and H, skew and last arrivals.

The model reads the gap-record count from ``CAPABILITY`` bits 8:0. This build
reports zero, so every missing range is marked lost at once. Sequencing has a
single place where a gap would open, and the model reports an error there
until held packets are modelled.

The scenario generator and the model classify every bad frame independently,
and a test fails when they disagree.

Stimulus
--------

``dv/scripts/gen_feeds.py`` (Python 3 with scapy) writes one directory per
test under ``build/top/cases``: a pcap per port with nanosecond timestamps and
a ``scenario.txt`` with descriptors, channels, lookup keys, rings, bad-FCS
marks, expected drop causes, test parameters and timed events (register
writes, channel commands, consumer changes, a reset). A fixed seed per test
makes the files reproducible.

Framing descriptors used by the tests:

.. list-table::
   :header-rows: 1

   * - Name
     - Layout
   * - mold
     - MoldUDP64-like: 10-byte session, 8-byte big-endian sequence, 2-byte
       big-endian count, messages with a 2-byte big-endian length prefix,
       ``len_adder`` 2, count zero is a heartbeat.
   * - pp32le
     - 4-byte little-endian sequence, per packet, heartbeat flag bit 7 of
       byte 4.
   * - pp32be
     - 4-byte big-endian sequence, per packet.
   * - pm32be
     - 4-byte session, 4-byte big-endian sequence, 1-byte count, messages
       whose second byte is their whole length.
   * - pp64le
     - 2-byte session, 8-byte little-endian sequence, per packet, heartbeat by
       the pattern 0xE0 under mask 0xF0 in byte 10.
   * - pm64le
     - 8-byte little-endian sequence, 2-byte little-endian count and message
       length.
   * - moldle
     - mold with every field little endian, used for retransmission replies.

Copies of one channel on different ports are placed at least 16 cycles apart
at their last beat, because the order in which the port arbiter merges closer
copies is not specified. Tests that send copies on consecutive cycles on
purpose accept either copy as the winner, and then compare the sum of
``DELIVERED`` and ``DROPPED`` over the ports instead of each port.

Checks
------

Each test compares, per channel, the records on the stream and in every ring
with the model: type, flags, channel, length, sequence, count and message
bytes always, and line, port and timestamp for messages and pipeline lost
ranges. For session starts and ring-overflow markers, whose line, port and
timestamp the specification does not fix, a difference is logged as a note.
After a reset, the records seen before it must be a prefix of what the model
expected, and the records after it must match a fresh model exactly.

Independently of the model, the records of each channel must tile the
sequence space: a session start first, then messages and lost ranges that
continue exactly where the previous record ended. A destination added to a
running channel starts at the model's first record for it instead.

When a quiesce command reports done, every stream record that the model
expects of the channel must already have left the block.

Every test also counts cover points: model events (trims, duplicates, lost
ranges, heartbeat gaps, stale packets, restarts, halts, line-policy drops,
failovers, recovered messages, widening across 2^32, walk overruns, full
rings) and testbench events (stream stalls, bursts ending at a ring end or a
4 KiB boundary, ring-overflow markers, error responses, copies that won
against the model's order). They are printed on the ``cover:`` line of the log. A test fails
when a cover point listed in its scenario was not reached.

At the end of a test every port counter, the channel counters and status (E,
H, session and halt bits) of the configured channels, ring ``PRODUCER`` and
``DROPPED``, ``IRQ_STATUS`` and ``o_irq[16]`` are read and compared. The port
causes must add up to ``FRAMES``. ``o_req_tvalid`` must stay low, and no
output may start while ``i_rst_n`` is low.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 14 40 28 18

   * - Test
     - Stimulus and checks
     - Cover points
     - Covers
   * - csr
     - Identity and reset values, SLVERR for partial, read-only and unmapped
       accesses, recovery and PMU ranges without their units, table and ring
       register read-back, lookup insert, search, delete with every status,
       ``LKP_ENTRIES``, counter high-word latch.
     - every lookup status, W1C of the lookup-done bit
     - register map
   * - inorder
     - Two single-line channels (pp32le, mold) in order.
     - direct delivery, per-message walk
     - exactly-once order
   * - init_discard
     - Five frames before initialization completes, confirmed by a status
       read after their first beats. A global register answers at once, and a
       channel table read is held off until ``STATUS`` bit 0 is set.
     - ``INIT_DISCARD``, held-off table access
     - reset and initialization
   * - ab_skew
     - A/B first arrival, independent loss, reordering and duplication, B
       behind A and then A behind B. A third pair within one packet of each
       other has its skew read during both halves.
     - lost ranges, duplicates, skew sample, last arrivals
     - A/B arbitration
   * - ab_consecutive
     - A and B copies on consecutive cycles in both orders, with loss.
     - same-channel packets on adjacent pipeline slots
     - corner case A and B on consecutive cycles
   * - dup_trim
     - mold and pm32be channels where B repacks ranges that straddle the
       frontier.
     - trims of 1 to 3 messages, duplicates on one line
     - trimming at message granularity
   * - lines
     - One channel on four lines: A, B, retransmission replies (own
       descriptor, some ahead of the live lines) and snapshot packets without
       snapshot recovery. A second channel receives four copies of every
       packet within four cycles on four ports.
     - recovered flag, ``RECOVERED``, snapshot line policy, four adjacent
       same-channel pipeline slots
     - lines and descriptors per line
   * - heartbeat
     - Heartbeats by count zero and by byte pattern, revealing gaps and at or
       below H.
     - heartbeat lost range, heartbeat dropped
     - heartbeats open gaps
   * - numbering
     - Six descriptors, both byte orders and widths, per-packet and
       per-message, first sequences up to 2^32 + 5.
     - 32-bit values at and above 2^31
     - framing descriptors
   * - wrap32
     - Three 32-bit channels across 2^32, with reordering, an old copy from
       before the wrap and A/B.
     - widening across the wrap
     - 32-bit wrap
   * - session
     - Restart with B lagging 20 us (stale drops), a new session whose first
       three packets are lost, halt with ``HALTED_CHANNEL`` and
       ``IRQ_STATUS`` bit 1 then reset-state, join on first.
     - stale, restart, halt, reset-state
     - DR-8
   * - session_review
     - A 32-bit channel at E = 3,000,000,000 restarting at ``first_seq`` 1,
       and a second one whose B copy of the restarting packet follows on the
       next cycle.
     - restart widening against the new frontier
     - R2-6
   * - bad_frames
     - Every drop cause of the port counter table, VLAN variants (one tag,
       0x88A8, two tags, three tags), IHL 6 and 15, zero UDP checksum,
       padding, jumbo payloads of 9,000 and 9,001 bytes, lookup misses,
       disabled channel, malformed descriptors, walk overruns.
     - each port counter, malformed lost range
     - parse and drop rules
   * - lookup_live
     - Forty lookup inserts, searches and deletes of other keys while four
       channels run, and one channel whose key is deleted and inserted again
       between its packets.
     - ``LOOKUP_MISS`` between the two commands, every command status
     - lookup commands under traffic
   * - backpressure
     - Four A/B channels in four classes with ``i_out_tready`` at 55 % and
       1,500-cycle stalls.
     - held beats, no ``OVERFLOW``
     - stream backpressure
   * - overflow
     - Eight ports of 1 to 4 large messages per packet with ``i_out_tready``
       at 3 %, so the port FIFOs fill.
     - ``OVERFLOW``, stalls on every class
     - backpressure drops frames whole, never records
   * - arb_modes
     - A primary with A silent twice for 10 us, and single line.
     - line policy drops, failover after staleness
     - arbitration modes
   * - ring_full
     - Two channels sharing a 4 KiB ring whose consumer is held, then drained,
       and a third channel with multi-slot records to the stream and a ring.
     - per-channel overflow markers, records wrapping at the ring end
     - R2-4
   * - dma
     - Three rings of 4 KiB to 64 KiB, one shared by two channels, random
       AXI backpressure and latency, count and time interrupt moderation. The
       count-moderated ring interrupts at most once per ``IRQ_COUNT`` records,
       the time-moderated one between ``IRQ_TIME`` and ``IRQ_TIME`` plus 100
       cycles after its first completed record, and a ring without moderation
       never.
     - bursts split at 4 KiB, write-back order, interrupts
     - host memory
   * - axi_error
     - SLVERR on the sixth data burst of one ring, ``STATUS.stopped``,
       ``IRQ_STATUS`` bit 0 and ``o_irq[16]``, then re-enable. The stream and
       a second ring continue.
     - stopped ring, re-enable from slot 0
     - AXI write error
   * - reset
     - ``i_rst_n`` in mid-traffic, requests held during the last reset cycles
       and an AXI4-Lite read and write in the first cycle after reset.
     - no output during reset, first-cycle access
     - reset under traffic
   * - quiesce
     - One A/B channel disabled, quiesced and switched to single line while
       two others run, and a reset-state command on a running channel.
     - ``DISABLED`` during the window, command done, quiesced status bit, new
       session after reset-state
     - run-time mode change
   * - latency
     - One uncontended in-order packet every 400 cycles.
     - latency from the last ingress beat to the first ``o_out`` beat
     - latency target, at most 40 cycles
   * - line_rate
     - Eight ports of 60-byte frames at one per 10.32 cycles, 1,200 per port.
     - no drop, output done within 200 cycles of the last frame
     - line rate
   * - burst
     - 100 back-to-back 60-byte frames on every port at one beat per cycle.
     - no drop
     - port FIFO absorption
   * - many
     - 48 A/B channels in four classes over all eight ports, four
       descriptors, loss, reordering and duplication, with ``i_test_mode``
       set.
     - 96 lookup keys, all ports active
     - exactly-once order at scale
   * - latency_deep
     - One packet every 400 cycles with two VLAN tags and IHL 15, messages of
       4 to 300 bytes, to the stream and a ring.
     - latency with the deepest headers
     - latency target with a ring-and-stream destination
   * - lookup_rate
     - Eight ports at line rate while 60 lookup commands on other keys run,
       searches and repeated inserts of the live keys, and a delete and
       insert of port 7's key between its packets.
     - ``LOOKUP_MISS`` on the deleted key, no miss on the others
     - lookup commands at line rate
   * - quiesce_rate
     - Seven ports at line rate while channel 59 is disabled, quiesced, given
       a big-endian descriptor and re-enabled with a ring added. The stream
       stalls at random.
     - quiesce done only after the channel's records left, ``DISABLED``
       during the window
     - run-time descriptor and destination change
   * - counters_live
     - Four A/B channels up to channel 511 with counters and status read 60
       times during traffic. Low words of two channels are read before both
       high words, and one channel's status words are read across another
       channel's snapshot.
     - every read between the model before the previous read and the model
       at the read, high words zero, E never above the later H
     - counter latch and status snapshot under traffic
   * - dual_backpressure
     - Four A/B channels to the stream and three rings with ``i_out_tready``
       at 60 %, 800-cycle stalls, ``awready`` at 40 % and ``wready`` at 50 %.
     - stream stalls, bursts to the ring end
     - stream and AXI backpressure together
   * - ring_hold_stream
     - Two channels to the stream and a held 4 KiB ring, drained later, and a
       ring-only channel beside them.
     - full ring, overflow markers, the stream copy complete
     - full ring beside the stream
   * - class_share
     - Eight ports, two per class, with ``CLASS_SHARE`` 0x0410_30A0 and
       ``i_out_tready`` at 10 %.
     - ``OVERFLOW``, class beats while every port is backlogged
     - class shares under overload
   * - all_channels
     - All 512 channels with random descriptors, arbitration, classes, join
       and destinations, and A, B and reply keys (1,536 lookup entries).
     - full lookup table, session on every channel
     - every channel at once
   * - reset_commands
     - Two resets in mid-traffic, two cycles after a lookup insert starts and
       three cycles after a quiesce starts, each followed by an access in the
       first cycle after reset.
     - no output during reset, first-cycle access
     - reset during commands
   * - random_1 to random_3
     - Six channels of random descriptors, arbitration, classes and
       destinations, loss, reordering and duplication, random backpressure.
     - mixed traffic
     - exactly-once order

Measured results
----------------

The measurements are printed by the tests as lines starting with ``measure``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - Latency, last ingress beat to first ``o_out`` beat
     - at most 40 cycles
     - 27 to 28 cycles
   * - Eight ports, 60-byte frames at 37.2 Mpps each
     - no drop
     - no drop, output finished 28 cycles after the last frame
   * - Eight ports, 100 back-to-back 60-byte frames each
     - no drop
     - no drop, output finished 537 cycles after the last frame
   * - Stream ready on 3 % of cycles, eight ports
     - frames dropped whole, records never
     - 911 of 1,200 frames dropped as ``OVERFLOW``, every record intact
   * - Latency with two VLAN tags and IHL 15, stream and ring
     - at most 40 cycles
     - 27 to 28 cycles
   * - Class beats at ``CLASS_SHARE`` 0x0410_30A0, stream ready on 10 %
     - loose
     - 664, 677, 650 and 511 beats for classes 0 to 3
   * - Ring interrupt with ``IRQ_TIME`` 2 us
     - 768 cycles after the first completed record
     - 770 to 771 cycles

Running
-------

``make -f dv/top/top.mk test-top`` builds the testbench, generates the cases
and runs every test of ``dv/top/tests.txt`` on two parallel jobs. It prints
one line per test and then ``N passed, N failed``. It exits with an error when
a test fails that ``dv/known_failures.txt`` does not list. Logs are written to
``build/top/logs``. A single test is rerun with

.. code-block:: sh

   build/top/obj/Vdfh_top +test=NAME +seed=N +case=build/top/cases/NAME \
     +verilator+rand+reset+2 +verilator+seed+N

and the model alone is checked against a generated case with ``+model_only``.

Not yet tested
--------------

* Held packets, open gaps, retransmission and snapshot recovery, request
  frames and the power manager are not in this build. The model stops with an
  error if ``CAPABILITY`` reports gap records.
* Which frames a full port FIFO drops depends on cycle timing that the model
  does not follow. The overflow test therefore checks the tiling, the bytes of
  every message against the one sent with its sequence, and ``FRAMES``, and
  not the record list or the other counters.
* The order of records across channels and classes is not checked. Only
  per-channel order is compared. Class shares are checked loosely, each class
  getting at least half its share capped at a quarter of the beats, because a
  nearly full class queue stops the port arbiter for every class.
* Lookup table fill beyond the 1,536 keys of the specification is left to the
  unit testbench of ``dfh_lkp``.
* A ring whose consumer is written while it is nearly full is not compared
  exactly, because the model and the block reserve slots at different times.
  The ring-full test fills the ring with the consumer held.
* The line, port and timestamp of session-start and ring-overflow records are
  logged, not checked.

Planned tests
-------------

The cases below concern units that are not in this build. Their rules are in
the specification or the architecture, and the protocol models of
``make model`` check them at small sizes. Each becomes a top-level or unit
test when its unit lands.

.. list-table::
   :header-rows: 1

   * - Case
     - Planned test
   * - Anchor node reuse
     - Channel X drains its release queue to a last element in cell 40, the cell is freed and reused by channel Y's held packet, then X splices a segment onto its queue. Y's records must be Y's, and X's segment must follow X's anchor.
   * - Snapshot end after the gap closed
     - E = 100, gap [100, 110), 110 to 199 held, a snapshot begins with L = 149, the gap is filled before the end flag. At the end flag nothing changes, no coverage record is written, and live packet 200 is delivered.
   * - Marker popped while a later range is lost
     - A release queue holding only a lost range is popped in the cycle a heartbeat reveals a range wider than the maximum gap. Both ranges must leave as separate records.
   * - Wide range behind an open gap
     - E = 100, gap [100, 110), 110 to 119 held, packet 5,000 with a maximum gap of 1,000. The lost range [120, 5000) must leave after 119, once the reply fills the gap.
   * - Every packet held at line rate
     - Eight single-line ports at minimum size with a gap on each channel for 50 us, then full release, with no frame dropped.
   * - Release behind a backed-up port
     - The packet that fills the first gap waits in a port FIFO behind other channels' deliveries; its payload must be released only after it is copied.
   * - Low-class wait beside high-class recovery
     - A low-share channel with a gap next to a high-class channel in recovery; the second must not drop.
   * - Return to direct delivery
     - A single reorder on a line-rate channel, after which its packets stop entering the reorder buffer within a bounded time.
   * - Quota with the first gap open
     - A channel at its quota with gap 1 open receives the reply; it is delivered and no lost range is written.
   * - Control-element pool exhausted
     - Lost ranges on many channels with busy release queues until no control element is free; the dropped packet's range is covered by a later record.
   * - Sustained single-line loss
     - Loss of 1 in 10,000 on one line, filled by the other, with a one-second gap bound; the gap-record pool never empties.
   * - Shared retransmission server
     - Two channels on one recovery session with overlapping gap ranges; each channel's replies reach only that channel.
   * - Stale timer expiry after a restart
     - A session restart frees a gap while its expiry is in flight, and a new gap takes the record. The old expiry must be ignored.
   * - Gap split keeps its age
     - A packet splits a gap whose bound is near. The upper part must become a lost range at the original bound, not later.
