Drabant-FH microarchitecture
============================

The block runs on one 384 MHz clock (2.604 ns). A frame is parsed and checked
in its port's ``dfh_rx``, and its UDP payload waits in the port's 16 KiB
store-and-forward FIFO. Only a summary (key, length, timestamp, arrival tag and
the first 64 payload bytes) travels through lookup, header extraction and
sequencing. The channel pipeline returns one decision per packet to its port,
in the port's arrival order, and sends one delivery-order entry per decision to
``dfh_out``. A delivered packet is read from the port FIFO straight into
``dfh_out``, which walks its messages, prepends the 32-byte record and sends
each record to the message stream, to ``dfh_dma``, or to both.

A held packet is copied from the port FIFO into ``dfh_buf``, and the release
engine of ``dfh_gap`` later streams it from ``dfh_buf`` into ``dfh_out``.
``dfh_rcv`` times every open gap and sends request frames on ``o_req``.
``dfh_pmu`` stops the clocks of idle ports and units and puts empty buffer
banks to sleep.

.. code-block:: text

   i_rx[0..7] -> dfh_rx x8 --summary--> dfh_lkp --> dfh_hdr --> dfh_seq ---> dfh_gap
                   |  ^                            ^  (events)   |   |  \    | release
                   |  +---- decisions -------------|-------------+   |   \   v engine
                   |                               +-- dfh_rcv <-----+    +-> dfh_buf
                   +---- held rows ---------------------------------------->    |
                   +---- delivered rows ----> dfh_out <-- entries, release -----+
                                               |   |
                                  o_out (AXIS) <+   +--> dfh_dma --> AXI4 master
   AXI4-Lite --> dfh_csr (registers, counters, commands)     dfh_rcv --> o_req

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Contents
   * - ``dfh_rx``
     - Parser, checksums, payload realignment into 512-bit rows, payload FIFO and packet queue, summary with header window, decision queue, FIFO read side in arrival order.
   * - ``dfh_lkp``
     - Eight-to-one round-robin port arbiter issuing at most seven packets in eight cycles, two-way cuckoo table with stash, insert and delete engine.
   * - ``dfh_hdr``
     - Channel and descriptor tables, field extraction, event insertion in free slots, table port for ``dfh_csr``.
   * - ``dfh_seq``
     - Channel state row with forwarding, session and arbitration rules, widening, trimming, lost ranges, decisions, delivery-order entries, counter events, status snapshots.
   * - ``dfh_gap``
     - Gap records and control elements with free lists, per-channel release queues and held segments in a node pool, command queue, release engine, freed-cell counts, exact busy line, one clock gate per channel group for the per-channel flops.
   * - ``dfh_buf``
     - Eight banks of 4096 x 512 bits, per-bank free lists and cell chains, first-cell offers, header writes, port hold arbitration, realigned dequeue, written bits, bank occupancy and sleep, exact busy line.
   * - ``dfh_rcv``
     - Gap timers in a three-level wheel, request builder with checksum fill, token buckets, backoff and retry limit, recovery session registers and templates.
   * - ``dfh_out``
     - Delivery-order queues per class, release staging per class, port and release payload selection, class scheduling with minimum shares, message walk, records, destinations, per-channel next-sequence check and release trim, per-channel counts behind one clock gate per channel group (``dfh_group_gate``).
   * - ``dfh_pmu``
     - Idle detection per port and central unit, clock enables for the gates at the top and in each port, permission for the channel-group gates in ``dfh_gap`` and ``dfh_out``, status, bank sleep.
   * - ``dfh_dma``
     - Message staging, ring slot allocation, AXI4 bursts, producer write-back, per-channel ring-overflow ranges, interrupt moderation.
   * - ``dfh_csr``
     - AXI4-Lite slave, global and ring registers, command registers, port counters, channel counter RAM, initialization status, interrupts.

Event slot
----------

The port arbiter issues packets on at most seven of every eight cycles and on
none while ``dfh_out`` signals that a delivery-order queue is nearly full.
Every stage after the issue point has a fixed latency, so the free cycle
reaches ``dfh_hdr``, which inserts a pending event (status read, quiesce,
reset-state) or a table access from ``dfh_csr`` there. Events therefore pass
through the channel pipeline in order with packets, and a status snapshot is
the state between two slots.

Flow control
------------

Nothing upstream of the port FIFOs can stall. ``dfh_out`` raises its stall when
any class queue has fewer free entries than the entries that can still be in
flight behind the issue point. The arbiter then stops issuing, summaries wait
in the port packet queues, and a port whose FIFO fills drops whole frames as
``OVERFLOW``. Decisions return to the ports without flow control, because every
decision frees or consumes an entry of the port's own queue.

Gap path
--------

The channel pipeline owns every sequence decision. ``dfh_gap`` owns the lists,
``dfh_buf`` the cells, and ``dfh_rcv`` the timers, so that each unit's state
has one writer.

Each channel has a release queue, which holds elements that are in order and
may leave, and one held segment behind each open gap. An element is a held
packet (named by its first cell), a gap record that has become a marker, or a
control element (a lost range, a session start or a quiesce that had to queue).
``dfh_seq`` keeps E, H, the open gaps in order with their record numbers, the
element count of each gap's segment and a bit that marks the gap as waiting
for a snapshot, the cells it has reserved for the channel, the channel's
release-queue append count, and whether a snapshot is in progress with its
C = L + 1. It sends ``dfh_gap`` one ``gap_cmd_t`` per decision that changes a
list. A command is a short ordered list of steps (``gap_uop_t``), each on the
channel's release queue or on the segment behind one gap record:

.. list-table::
   :header-rows: 1

   * - Step
     - Effect
   * - ``GOP_APPEND``
     - The element is appended to the release queue or to the named segment.
   * - ``GOP_PREPEND``
     - The element is put at the front of the segment behind ``record``.
   * - ``GOP_OPEN``
     - ``record`` has just been taken. Its segment is the element, or empty
       for a heartbeat.
   * - ``GOP_SPLIT``
     - ``new_record`` has just been taken and gets the segment of ``record``,
       which becomes the element alone.
   * - ``GOP_CLOSE``
     - The element (a filling packet, the record's own marker, or none when a
       direct delivery closed the gap) and then the segment behind ``record``
       are appended to the release queue or the named segment. A record closed
       by a packet or a direct delivery is free at once, a marker's record when
       its marker leaves.
   * - ``GOP_DISCARD``
     - The segment behind ``record`` is discarded. Its packets are read out
       and freed in order like released ones but emit nothing. The gap stays
       open.

A marker's or control element's record (``elem_record_t``) travels in its
step. The steps of one command are applied in order, and commands in pipeline
order, so the lists always match the state row of the last decision applied.
``dfh_gap`` may apply steps over several cycles and raises ``o_stall`` into the
issue stall while its command queue is nearly full.

The release queue is a two-lock queue. ``dfh_seq`` counts appends in the state
row, including every element that a ``GOP_CLOSE`` into the release queue makes
releasable, and ``dfh_gap`` counts pops. ``dfh_seq`` reads the pop count in
stage 1, adds the pops of the channel that ``dfh_gap`` reports (``o_pop_valid``
and ``o_pop_channel``, one cycle after each pop) during stages 1 to 3, and
treats the queue as empty when the counts are equal. The pop count can only be
late, which makes the queue look non-empty and costs an extra append, never an
order error. With the reports counted, a channel that receives one packet every
10 cycles or more returns to direct delivery after a reorder, because a lone
held element is popped 12 cycles after the stage-0 read of its packet, once its
last row has set the written bit. The release engine follows its own copy of the
append count, which counts the steps it has applied.

``dfh_seq`` takes resources in its decision cycle from offers that the owners
keep ready, at most one of each per decision: a first cell from ``dfh_buf``, a
gap record and its new tag from ``dfh_gap``, and a control element from
``dfh_gap``. A decision that needs an offer that is not valid takes the
architecture's no-room path. A held packet takes ``ceil((32 + payload_len) /
256)`` cells. ``dfh_seq`` keeps the cells it has reserved per channel and in
total as wrapping counts, and ``dfh_gap`` keeps the cells freed per channel and
in total, read in stage 1. The difference is the held figure, late only upward.

A hold decision sends a ``hold_entry_t`` to ``dfh_buf`` in the cycle its port
decision leaves. ``dfh_buf`` writes the item header into the first 32 bytes of
the first cell at once, and takes the port's hold rows in decision order,
allocating the other cells as rows arrive. The last row sets the first cell's
written bit. The release engine pops a channel's head element only when the
element is written or is not a packet, ``dfh_out`` has no direct delivery of the
channel outstanding (``o_direct_busy``), and ``dfh_out``'s release staging of
the channel's class has room. A popped packet is read out by ``dfh_buf`` in pop
order as rows realigned to byte 0 with the item header beside its rows, and its
cells are freed as they are read, reported per packet as ``cell_free_t``. The
rows wait in an eight-entry release FIFO, which takes two rows and gives one in
a cycle and therefore stays in flops. Its row data (8 x 512 bits) and the rest
of each row are kept in separate tables, so that neither is above the 4,096 bits
at which arrays map to macros. Markers and control elements carry their record
in the ``rel_entry_t`` that the engine sends to ``dfh_out``.

``dfh_out`` counts a channel's direct deliveries from the cycle their entries
arrive and its popped elements from the cycle their ``rel_entry_t`` arrives,
until their last record leaves. A direct delivery waits while popped elements of
its channel are counted. The counts are kept in flops, because a direct arrival,
a release arrival and a leave can change three channels in one cycle. With a
RAM, the read for a leave would be issued before the write of a same-channel
arrival in the cycle before it, the leave would clear the channel's direct-busy
flag, and a popped element could overtake the direct delivery. ``dfh_gap`` takes
at least three cycles from a command to the first pop that the command allows,
so a direct delivery decided before that pop is already counted when the engine
checks ``o_direct_busy``. A released packet or message below the channel's next
sequence is trimmed or dropped at release, which is how snapshot-covered data
leaves. Every selected entry moves the channel's next sequence except a quiesce
and a snapshot packet, direct or held, whose sequences are those of the snapshot
line. ``dfh_out`` leaves both out of the selections that it passes to
``dfh_out_relrow``. A discarded packet never reaches ``dfh_out``, because
``dfh_buf`` frees its cells without reading them out.

``dfh_buf`` grants a port's hold stream for a whole packet and takes the
ports in round robin between packets. A header write and a row for the same
bank meet on one write port, so the header goes first and the row waits in a
four-entry queue, which stalls the hold streams while it is full. Every first
cell taken from the offer is followed by exactly one hold entry for it. A
popped element is presented to ``dfh_out`` in the cycle after the pop, and the
engine pops only on ``i_rel_room``.

``dfh_seq`` reports every gap it opens, changes, splits or closes to
``dfh_rcv`` as ``gap_update_t`` (up to four per decision). ``dfh_rcv`` arms the
record's timer and sends its expiries and request outcomes back as
``seq_event_t`` through the event slot. An expiry carries the record and its
tag in ``event_arg``, and the pipeline ignores it when the record is not open
on that channel with that tag. The line wait of a gap in snapshot recovery
sends an expiry with the reason ``EXPIRE_SNAPSHOT_WAIT``, which makes no marker
and only sets the gap's waiting bit. When a request is also due, the expiry
goes first and the gap comes back due at once for its request, because one
wheel decision carries an event or a request job, never both.

A snapshot packet's C is compared in stage 2, like the packet's own range,
against every value that a bound can take after the decision one stage ahead,
that decision's own C included. A packet with the begin flag takes its own L,
widened in stage 1 against E as read. Any other packet takes the stored C, or
the C of a begin packet of its channel one stage ahead. If that begin packet is
then dropped, an end packet right behind it is dropped for lack of room,
because its compares were made against the wrong C. The decision cycle selects
the gaps that C closes and the one it straddles from these compares.

Sequencing stages
-----------------

``dfh_seq`` reads the state row in stage 0, and stage 1 forwards rows that are
still on their way into the RAM. Stage 2 does every comparison that the decision
needs. The packet is compared with the row as read, forwarded from older
packets, and with every value that the same-channel packet one stage ahead can
write into a bound. These are that packet's first and end sequence (for a 4-byte
range, at each high word that its own decision can pick), its snapshot C, the
configured first sequence, and the packet's own first sequence for a session
start. The C of a snapshot packet is compared with the same set. The high word
of every bound is also matched with the high word of E. For the row that the
packet ahead has just written, that match is taken from its flops at the start
of stage 3. Stage 3 then only selects among these results by the bound sources
that the decision ahead reports. The widened sequence and the counts of the new
row are still added in stage 3, but no decision waits for them. Stage 4 turns
range ends into counts.

The stages sit in their own modules. ``dfh_seq_read`` holds the initialization
walk, the state RAM and stages 0 and 1, ``dfh_seq_prep`` holds stage 2, and
``dfh_seq_write`` holds stage 4 and the output registers. Stage 3 stays in
``dfh_seq``. Each ``dfh_seq_decide`` takes the row as the decision ahead leaves
it from ``dfh_seq_view``, the session checks and the widened range from
``dfh_seq_admit``, and the list steps of events and snapshot packets from
``dfh_seq_event``, and builds its outputs in ``dfh_seq_result``. A decision
collects its list steps, updates and new bounds in one ``seq_steps_t``. The
steps themselves are functions of ``dfh_seq_pkg`` that the decision and the
event unit share, so closing every open gap as a marker at a session start, a
quiesce or a channel reset is written once.

The offer takes leave the unit in the decision cycle, and the next-state selects
of the decision have hundreds of loads each. A second copy of the decision logic,
fed from its own copies of the stage-3 flops, therefore drives the takes and the
outcome that the next decision reads. The 64-bit sums and compares are split
into two words, with the high word selected by the low word's carry. This holds
for L + 1 in stage 0, the widening of L in stage 1, the compares of stage 2 and
the range lengths of stage 4. The lost count of a decision adds up to seven
ranges in carry-save form before its one carry chain.

Timer wheel
-----------

``dfh_rcv_wheel`` keeps one list entry for every open gap, either in the due
list or in one of three levels of 256 slots. A level-0 slot spans 1 us, a
level-1 slot 256 us and a level-2 slot 65,536 us. The lists are doubly linked
through ``next_r`` and ``prev_r``, and one list operation (a remove followed by
an insert) is made per cycle. An update from ``dfh_seq`` takes the list
operation in the cycle it arrives, and the walker waits behind it.

The walker takes the due list first and then, at each wheel time, the slots
that the time selects at levels 2, 1 and 0. A record walked at level 2 or 1 is
only cascaded one level down. A record walked at level 0 or in the due list
expires and gets its decision.

.. list-table::
   :header-rows: 1

   * - Walk
     - Cycles
     - States
   * - Cascade
     - 3
     - ``WALK_FREE``, ``WALK_READ``, ``WALK_OP``
   * - Expiry
     - 5
     - ``WALK_FREE``, ``WALK_READ``, ``WALK_DECIDE``, ``WALK_PLACE``, ``WALK_OP``

The new place of a walked record is registered before its list write, in
``WALK_READ`` for a cascade and in ``WALK_PLACE`` for an expiry. It stays valid
because the wheel time moves only in ``WALK_FREE``. The lookups that tell
whether the walked entry is still live are registered in every cycle, and the
walker stays in ``WALK_OP`` for one more cycle after a list operation from an
update. A job decision waits for the job queue even when its record already has
a queue entry, so the builder's acknowledgement reaches only the record flags
and the job output, never the list writes.
The deadline of a split's parent is read in the update's first stage, with a
deadline that the walker or an update writes in that cycle forwarded.

In the worst case all 256 records share a deadline on a level-2 boundary and
each is walked three times, which takes 256 x (3 + 3 + 5) = 2,816 cycles or
7.3 us. This is within the timer tolerance of the interface specification.
The assertion ``a_wheel_lag`` checks that the wheel time trails the tick count
by at most ``LAG_LIMIT`` microseconds, except after an expiry has waited for
the event queue.

Latency budget
--------------

From the last ingress beat of an uncontended in-order packet to its first beat
on ``o_out``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
   * - ``dfh_rx``, last beat to summary ready (checksum final)
     - 4
   * - Port arbitration and header-window read
     - 4
   * - ``dfh_lkp``
     - 5
   * - ``dfh_hdr``
     - 4
   * - Channel pipeline
     - 8
   * - Decision to first payload row at ``dfh_out``
     - 3
   * - ``dfh_out`` to the ``o_out`` register
     - 6
   * - Margin
     - 6
   * - Total
     - 40

Memories
--------

Every RAM sits behind ``dfh_ram_1r1w`` or ``dfh_ram_1p``. The wrappers' models
return the old row when a row is read in the cycle it is written, and units
that read back a row they may have just written forward the new value
themselves.

.. list-table::
   :header-rows: 1

   * - Memory
     - Size
     - Unit
   * - Port payload FIFO, x8
     - 256 x 512 bits
     - ``dfh_rx``
   * - Port packet queue, x8
     - 256 entries
     - ``dfh_rx``
   * - Lookup ways, x2
     - 512 buckets x 2 entries
     - ``dfh_lkp``
   * - Channel table
     - 512 x 256 bits
     - ``dfh_hdr``
   * - Descriptor table
     - 64 x 256 bits
     - ``dfh_hdr``
   * - Channel sequence state
     - 512 rows
     - ``dfh_seq``
   * - Delivery-order queues
     - one per class
     - ``dfh_out``
   * - Next sequence per channel
     - 512 x 64 bits
     - ``dfh_out``
   * - Buffer banks, x8
     - 4096 x 512 bits
     - ``dfh_buf``
   * - Cell links and free lists
     - 8192 x 13 bits
     - ``dfh_buf``
   * - Release-queue links
     - 9025 nodes
     - ``dfh_gap``
   * - Counters
     - 512 x 512 bits
     - ``dfh_csr``
   * - DMA staging and ring-overflow ranges
     - about 8 KiB, 512 entries
     - ``dfh_dma``

Reset
-----

The block has one clock domain and one reset. Reset clears every control
register in one cycle. Each unit that owns a table clears it afterwards in an
initialization walk of at most 512 cycles, and ``dfh_csr`` combines the units'
done signals into ``STATUS`` bit 0. Until then ``dfh_rx`` discards frames and
``dfh_csr`` holds off table accesses.
