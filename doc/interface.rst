Drabant-FH interface specification
==================================

Drabant-FH receives eight 25GbE MAC client streams, keeps the messages of 512
market-data channels in sequence order and delivers each message once, as a
32-byte record followed by the message bytes, to a 512-bit AXI4-Stream and to
16 host DMA rings. This document specifies everything seen at the block's ports
and registers. The type package ``rtl/dfh_pkg.sv`` carries the same layouts as
SystemVerilog types, and ``sw/dfh_regs.h`` carries the register map for
software.

All ports are synchronous to ``i_clk`` (384 MHz). Multi-byte fields in
records, registers and tables are little endian unless a field says otherwise.
Byte 0 of a stream beat is bits 7:0 of its data.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Description
   * - ``i_clk``
     - 1
     - in
     - Core clock.
   * - ``i_rst_n``
     - 1
     - in
     - Synchronous active-low reset of all control state.
   * - ``i_test_mode``
     - 1
     - in
     - Forces every clock gate open. A static scan pin that never toggles in
       mission mode.
   * - ``i_ptp_time_ns``
     - 64
     - in
     - PTP time in nanoseconds, sampled at the first beat of each frame.
   * - ``i_rx_tvalid[p]``, ``i_rx_tdata[p]``, ``i_rx_tkeep[p]``, ``i_rx_tlast[p]``, ``i_rx_tuser[p]``
     - 1, 128, 16, 1, 1 per port
     - in
     - MAC receive stream of port p (0 to 7), without tready.
   * - ``o_out_tvalid``, ``i_out_tready``, ``o_out_tdata``, ``o_out_tkeep``, ``o_out_tlast``
     - 1, 1, 512, 64, 1
     - out/in
     - Message stream, one record per AXI4-Stream packet.
   * - ``o_req_tvalid``, ``i_req_tready``, ``o_req_tdata``, ``o_req_tkeep``, ``o_req_tlast``, ``o_req_tdest``
     - 1, 1, 128, 16, 1, 3
     - out/in
     - Recovery request frames, complete Ethernet frames without FCS; tdest names the egress MAC.
   * - ``o_axi_aw*``, ``o_axi_w*``, ``i_axi_b*``
     - see below
     - out/in
     - AXI4 write master into host memory, 512-bit data, 64-bit address.
   * - ``i_csr_*``, ``o_csr_*``
     - 20-bit address, 32-bit data
     - in/out
     - AXI4-Lite register slave.
   * - ``o_irq[15:0]``
     - 16
     - out
     - Ring interrupts, level, one per ring.
   * - ``o_irq[16]``
     - 1
     - out
     - Block interrupt, level, ``IRQ_STATUS & IRQ_ENABLE`` not zero.

MAC receive
~~~~~~~~~~~

A beat can arrive on every cycle of every port and is never refused, and
``i_rx_tvalid`` may be low between the beats of a frame. Frames arrive without
FCS. ``i_rx_tkeep`` is contiguous from byte 0 and only the last
beat of a frame may be partial. ``i_rx_tuser`` on the last beat marks a frame
whose FCS was bad.

A frame is accepted when it is Ethernet with zero, one or two VLAN tags (TPID
0x8100 or 0x88A8) and ethertype 0x0800, IPv4 version 4 with IHL 5 to 15, a
correct header checksum, MF clear, fragment offset zero and protocol 17, and UDP
whose length equals the IPv4 total length less the IPv4 header. The frame must
hold every byte of the IPv4 total length, and any bytes after it (Ethernet
padding) are ignored. A nonzero UDP checksum must be correct over the IPv4
pseudo-header, and a zero checksum is not checked. The UDP payload must be 1 to
9,000 bytes.

Each frame ends in exactly one of the port counters below, evaluated in this
order, and every frame also counts in ``FRAMES``.

.. list-table::
   :header-rows: 1

   * - Index
     - Counter
     - Cause
   * - 0
     - ``FRAMES``
     - Every frame, at its last beat.
   * - 8
     - ``INIT_DISCARD``
     - First beat before initialization completed.
   * - 1
     - ``FCS``
     - ``i_rx_tuser`` set on the last beat.
   * - 4
     - ``NOT_UDP``
     - Ethertype not IPv4, IP version not 4, or protocol not UDP.
   * - 6
     - ``LENGTH``
     - Runt (fewer than 60 bytes), IHL below 5, inconsistent IPv4 or UDP length, payload empty or over 9,000 bytes. A frame that ends before its IPv4 protocol byte counts in ``NOT_UDP`` or in ``LENGTH``, and the choice is free.
   * - 5
     - ``FRAGMENT``
     - MF set or fragment offset nonzero.
   * - 2
     - ``IP_CHECKSUM``
     - Wrong IPv4 header checksum.
   * - 3
     - ``UDP_CHECKSUM``
     - Wrong nonzero UDP checksum.
   * - 7
     - ``OVERFLOW``
     - The port's 16 KiB payload FIFO or its 256-entry packet queue was full.
   * - 9
     - ``LOOKUP_MISS``
     - No lookup entry for the packet's key.
   * - 10
     - ``DISABLED``
     - The channel is disabled or halted.
   * - 11
     - ``MALFORMED``
     - A framing field lies outside the payload or the first 64 bytes.
   * - 12
     - ``DELIVERED``
     - Delivered directly.
   * - 13
     - ``HELD``
     - Held in the reorder buffer.
   * - 14
     - ``DROPPED``
     - Dropped by sequencing (duplicate, stale session, line policy, no room, heartbeat).

A packet's timestamp is ``i_ptp_time_ns`` at the first beat of its frame.
Bytes past the payload in a packet's last FIFO row are not defined and never
leave the block.

Message stream
~~~~~~~~~~~~~~

A lost-range record made by the channel pipeline and a session-start record
take line, port and timestamp from the packet that caused them. A session-start
record has flags zero, except the ring-overflow flag of one that a full ring
owed (Host memory). The lost-range record of a malformed message walk carries
the malformed flag alone. Bytes of a beat outside ``o_out_tkeep`` are zero.

Every record leaves as one AXI4-Stream packet. Its first beat holds the 32-byte
record in bytes 0 to 31 and the first 32 message bytes in bytes 32 to 63. Later
beats carry 64 message bytes each. ``o_out_tkeep`` is contiguous from byte 0
and only the last beat may be partial. A marker or session-start record is one
beat with ``o_out_tkeep`` = 0x0000_0000_FFFF_FFFF. ``o_out_tvalid`` stays high
and the beat stays unchanged until ``i_out_tready``. Backpressure on the stream
never drops a record. It stalls the block's output and, once the port FIFOs are
full, frames are dropped as ``OVERFLOW``. Under such overload the port arbiter
admits packets in port round-robin order, so the class priority and the minimum
shares order only the records already admitted to the output queues.

Records leave in the order in which the output scheduler takes their entries
(a packet with all its messages, a lost range or a session start). In each
cycle it takes one entry from the heads of the class queues that can start in
that cycle: the highest class below its minimum share (``CLASS_SHARE``) in the
current window, and otherwise the highest class. Within a class, the class
queue goes ahead of released held data. A packet delivered directly can start
only once its port presents its payload, so a head whose packet its port has
not yet presented lets a lower class start first. At most 14 taken
entries wait between the scheduler and ``o_out``, and they leave in the order
taken, so after ``o_out`` stalls up to 14 entries can still leave ahead of a
higher class's head.

The first beat of an in-order packet of a channel with nothing held is offered
on ``o_out`` within 40 cycles of the packet's last ingress beat when no other
record is leaving. While records of other channels share the output and
``i_out_tready`` stays high, the bound grows by one cycle for every beat, on
``o_out`` or to a ring, that leaves ahead of the packet's first beat.

Record format
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Description
   * - 0
     - type
     - 0x01 message, 0x02 lost range, 0x03 session start.
   * - 1
     - flags
     - Bit 0 snapshot, 1 recovered, 2 snapshot-covered, 3 malformed, 4 ring overflow, 5 gap bound, 6 session end, 7 quiesce.
   * - 2 to 3
     - channel
     - Channel number, 0 to 511.
   * - 4
     - line, port
     - Bits 1:0 line (0 A, 1 B, 2 retransmission, 3 snapshot), bits 4:2 ingress port. Zero for a lost range made by a timer expiry, a quiesce or a reset-state command.
   * - 5
     - reserved
     - Zero.
   * - 6 to 7
     - length
     - Message length in bytes. Zero for lost-range and session-start records.
   * - 8 to 15
     - sequence
     - Sequence of the message, first lost sequence, or the new session's first sequence.
   * - 16 to 23
     - timestamp
     - Arrival time of the packet that carried the message or revealed the loss. Zero for a lost range made by a timer expiry, a quiesce or a reset-state command.
   * - 24 to 31
     - count
     - Sequences covered: 1 for a message, the lost count for a lost range, 0 for a session start.

A lost range made at a gap's bound carries the gap-bound flag. A lost range
made at the line wait in mark-lost mode, at the retry limit, or for a range
wider than ``max_gap`` carries no flag. One made by a session change or a
reset-state command carries the session-end flag, and one made by a quiesce the
quiesce flag. The lost range written at the
end of a snapshot carries the snapshot-covered flag.

A message from a snapshot packet carries the snapshot flag and the snapshot
packet's own sequence ``s + i``. Snapshot messages are not part of the channel's
sequence space, so they are never trimmed and the rule below does not apply to
them.

Per channel, the records ``[sequence, sequence + count)`` of other messages and
lost ranges tile the sequence space from the session's first sequence in strictly
increasing order, without overlap or hole. A session-start record precedes the
first record of every session, including the first after channel reset.

Request frames
~~~~~~~~~~~~~~

Request frames are complete Ethernet frames built from a recovery session's
template, with the IPv4 total length, header checksum, UDP length and UDP
checksum filled in, as "Recovery sessions and templates" describes. A frame
leaves as consecutive beats of ``o_req`` with ``o_req_tkeep`` contiguous from
byte 0, and only its last beat may be partial. ``o_req_tdest`` names the
session's egress port. ``o_req_tvalid`` stays high and the beat unchanged until
``i_req_tready``.

Host memory
~~~~~~~~~~~

The AXI4 write master uses ``awsize`` 6, ``awburst`` INCR, ``awcache`` 0b0011,
``awprot`` 0, and ``awid`` 0, so responses return in order. At most 64 bursts
are outstanding, no burst is longer than 64 beats, and no burst crosses a 4 KiB
boundary or the end of a ring. Write data follows the order of the addresses.
Only ``bresp`` OKAY counts as written.

Each ring is ``2^SIZE`` bytes at ``BASE`` (aligned to its size, ``SIZE`` 12 to
30) divided into 64-byte slots. A record with its message takes
``ceil((32 + length) / 64)`` consecutive slots starting at slot ``PRODUCER mod
(2^SIZE / 64)``, wrapping at the ring's end. Bytes of the last slot past the
record are written as zero. ``PRODUCER`` and ``CONSUMER`` are free-running
32-bit slot counts. A record is written only when all its slots fit in
``2^SIZE / 64 - (reserved - CONSUMER)``, where reserved counts the slots of
records already accepted. The check is made once per record, with the
``CONSUMER`` value of that cycle.

When every write up to a producer value has completed with OKAY, that value is
written as a 32-bit word at ``WRITEBACK`` (4-byte aligned), and ``PRODUCER``
shows it. A write-back never passes data that has not been acknowledged.

A record that does not fit is dropped and counted in ``DROPPED``. For each
channel the block keeps the records it owes the ring for what was dropped, at
most three, in this order: a lost range for the sequences dropped (a message
covers its sequence and a lost range its own range), a session start when a
session-start record was dropped, and a lost range for the sequences dropped
after that session start. A dropped snapshot message adds nothing to what is
owed and is only counted in ``DROPPED``. A dropped session start closes the
range before it, so no lost range covers sequences of two sessions. A session
start dropped while another is still owed replaces it and the range behind it,
and the records of the session between them are only counted in ``DROPPED``.
Once the ring has room, the owed records are written in this order, always
before that channel's next record in that ring. An owed range is a lost-range
record with the ring-overflow flag, and an owed session start is a
session-start record with the ring-overflow flag, the new session's first
sequence and count zero. A full ring never stalls the stream or the other
rings.

Owed records are written with line, port and timestamp zero, each as soon as
one slot is free. They wait for a cycle in which no record starts, and after 16
cycles of waiting for a ring with free slots, the block takes that cycle from
the stream. While a channel owes more than one record and their ring has a free
slot, a record of the channel first writes the oldest owed record, one per
cycle, and the stream stops for each of those cycles. A record of the channel
that comes while its last owed record waits, into a ring without room for both,
is dropped into what the channel owes, so one owed range can cover two drops in
a row. While a channel owes records in one ring and sends a record
to another, the owed records go into the old ring first. If the old ring is
still full, the record is dropped into what the channel owes and counted in
``DROPPED`` of the ring it was sent to.

A disabled ring discards its records, counting them in ``DROPPED``, and
writes no lost-range record for them. The owed records of a disabled or
stopped ring are discarded. Enabling a ring restarts ``PRODUCER`` and
the reserved count at zero. The restart waits until every write of the ring's
previous enable has received its response, and until then the ring behaves
as disabled. A write response other than OKAY stops the ring
(``STATUS.stopped``), sets ``IRQ_STATUS.dma_error``, and from then on the ring
behaves as disabled until software clears and sets its enable.

A ring's interrupt rises when, since its last acknowledgement, the number of
records (lost-range records included) whose writes completed reaches ``IRQ_COUNT`` (if not zero), or
``IRQ_TIME`` microseconds (384 cycles each, if not zero) have passed since the
first such record. The timer advances only in cycles in which ``IRQ_TIME`` is
not zero, so time spent with ``IRQ_TIME`` at zero is not counted. Writing 1 to
``STATUS`` bit 1 acknowledges it and restarts the count and the timer.

Registers
---------

The AXI4-Lite slave takes one write and one read at a time, each independently
of the other, so the order of a write and a read in flight together is free.
Address bits 1:0 are ignored, and reserved bits read zero. Only full-word
writes (``wstrb`` 0xF) take effect. A partial write, a write to a read-only
register and an access to an unmapped address answer SLVERR and change nothing.
``arprot`` and ``awprot`` are ignored. Registers are 32 bits wide and reset to
zero unless the table says otherwise.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields
   * - 0x00000
     - ``ID``
     - RO
     - 0x4446_4831.
   * - 0x00004
     - ``VERSION``
     - RO
     - 31:16 major, 15:0 minor. Reads 0x0001_0000 (1.0).
   * - 0x00008
     - ``CAPABILITY``
     - RO
     - 8:0 gap records available, 9 reorder buffer present, 10 recovery engine present, 11 power manager present, 23:16 ports (8), 31:24 rings (16).
   * - 0x0000C
     - ``CONTROL``
     - RW
     - Reserved, reads zero.
   * - 0x00010
     - ``STATUS``
     - RO
     - 0 initialization complete, 1 lookup command busy, 2 channel command busy.
   * - 0x00014
     - ``IRQ_STATUS``
     - RW1C
     - 0 DMA write error, 1 channel halted on a session change, 2 lookup command done.
   * - 0x00018
     - ``IRQ_ENABLE``
     - RW
     - Same bits as ``IRQ_STATUS``.
   * - 0x0001C
     - ``CLASS_SHARE``
     - RW
     - Byte c is the minimum share of priority class c, in output beats per window of 256 (stream and ring beats alike). Reset 0x0808_0808.
   * - 0x00020
     - ``WATERMARK``
     - RW
     - 13:0 global held-cell watermark. Values above 8,184 act as 8,184. Reset 7,936.
   * - 0x00024
     - ``HALTED_CHANNEL``
     - RO
     - 8:0 last channel halted, 31 valid. Cleared by writing 1 to ``IRQ_STATUS`` bit 1.
   * - 0x00028
     - ``GAP_STATUS``
     - RO
     - 8:0 free gap records, 24:16 fewest free gap records since the last read of this register (256 after reset).
   * - 0x00040
     - ``LKP_KEY_SRC``
     - RW
     - Source IPv4 address of the key.
   * - 0x00044
     - ``LKP_KEY_DST``
     - RW
     - Destination (group) IPv4 address of the key.
   * - 0x00048
     - ``LKP_KEY_PORT``
     - RW
     - 15:0 UDP destination port, 18:16 ingress port.
   * - 0x0004C
     - ``LKP_VALUE``
     - RW
     - 8:0 channel, 17:16 line.
   * - 0x00050
     - ``LKP_COMMAND``
     - RW
     - Writing 1:0 starts a command: 1 insert, 2 delete, 3 search. Reads bit 0 busy. The command uses the key and value registers as they are at this write.
   * - 0x00054
     - ``LKP_RESULT``
     - RO
     - 1:0 status of the last command (0 done, 1 table full, 2 key exists, 3 not found), 8 valid, 24:16 channel, 27:26 line. Cleared when a command starts. Channel and line are set by a successful search.
   * - 0x00058
     - ``LKP_ENTRIES``
     - RO
     - 11:0 keys in the table.
   * - 0x00060
     - ``CH_COMMAND``
     - RW
     - 8:0 channel, 17:16 command (1 quiesce, 2 reset state). Writing starts it. Codes 0 and 3 start nothing.
   * - 0x00064
     - ``CH_COMMAND_STATUS``
     - RO
     - 0 busy, 1 done. Done clears when a command starts. A reset-state command is done when it has entered the channel pipeline.
   * - 0x00080
     - ``PMU_CONTROL``
     - RW
     - 0 clock gating enable, 1 bank sleep enable (takes effect only with bit 0 set).
   * - 0x00084
     - ``PMU_STATUS``
     - RO
     - 7:0 ports gated, 15:8 units gated, 23:16 channel groups with no per-channel flop clocked, 31:24 buffer banks asleep. Bit n of a field is port, unit, group or bank n, with the unit order of the power management table. The value is that of the previous cycle.
   * - 0x00088
     - ``PMU_IDLE``
     - RW
     - 15:0 idle cycles before a clock is stopped. Values below 16 act as 16. Reset 256.

A command register written while its command is busy answers SLVERR.

Port counters
~~~~~~~~~~~~~

Port p's counter k is the read-only 32-bit wrapping count at ``0x01000 + 0x40 p
+ 4 k``, with k as in the port counter table above. They reset to zero.
Counter 15 reads zero.

Ring registers
~~~~~~~~~~~~~~

Ring r's registers are at ``0x02000 + 0x40 r`` plus the offset below. Offsets
0x30 to 0x3C are unmapped.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - ``BASE_LO``
     - RW
     - Ring base, bits 31:0. Bits 11:0 must be zero.
   * - 0x04
     - ``BASE_HI``
     - RW
     - Ring base, bits 63:32.
   * - 0x08
     - ``SIZE``
     - RW
     - 4:0 log2 of the ring size in bytes, 12 to 30.
   * - 0x0C
     - ``CONTROL``
     - RW
     - 0 enable.
   * - 0x10
     - ``PRODUCER``
     - RO
     - Acknowledged producer slot count.
   * - 0x14
     - ``CONSUMER``
     - RW
     - Consumer slot count, written by software.
   * - 0x18
     - ``WRITEBACK_LO``
     - RW
     - Producer write-back address, bits 31:0, 4-byte aligned.
   * - 0x1C
     - ``WRITEBACK_HI``
     - RW
     - Producer write-back address, bits 63:32.
   * - 0x20
     - ``IRQ_COUNT``
     - RW
     - 15:0 records per interrupt, zero disables.
   * - 0x24
     - ``IRQ_TIME``
     - RW
     - 23:0 microseconds per interrupt, zero disables.
   * - 0x28
     - ``STATUS``
     - RO, bit 1 W1C
     - 0 stopped, 1 interrupt pending.
   * - 0x2C
     - ``DROPPED``
     - RO
     - Records dropped, wrapping.

Recovery sessions and templates
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A channel in retransmission or snapshot recovery names one of 16 recovery
sessions in its ``recovery_session`` field, and channels may share a session.
Session s is eight words at ``0x03000 + 0x20 s`` and its 64-byte request
template is at ``0x04000 + 0x40 s``. Template word w holds template bytes
``4 w`` to ``4 w + 3``, byte ``4 w`` in bits 7:0. Both blocks read zero after
reset. Words 6 and 7 of a session read zero and ignore writes, and the offsets
between the two blocks (0x03200 to 0x03FFF and 0x04400 to 0x04FFF) are
unmapped. A session must not be changed while a channel that uses it is in
recovery, because a frame being built can mix old and new values.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 0
     - ``enable``
     - Requests of the session are sent. When clear, no frame is sent and the timers run unchanged.
   * - 0
     - 1
     - ``snapshot_request``
     - Snapshot mode sends one request at the line wait.
   * - 0
     - 2
     - ``insert_id``
     - The channel's session ID is inserted.
   * - 0
     - 14:8
     - ``template_len``
     - Frame length in bytes, 1 to 64. Zero acts as 1 and values above 64 as 64.
   * - 0
     - 18:16
     - ``egress_port``
     - MAC port of the requests, given on ``o_req_tdest``.
   * - 0
     - 29:24
     - ``ip_offset``
     - Offset of the IPv4 header in the template, even (14 untagged, 18 with one VLAN tag).
   * - 1
     - 5:0
     - ``seq_offset``
     - Offset of the start sequence.
   * - 1
     - 8
     - ``seq_64``
     - The start sequence is 8 bytes, else its low 4 bytes.
   * - 1
     - 9
     - ``seq_big_endian``
     - Byte order of the start sequence.
   * - 1
     - 21:16
     - ``count_offset``
     - Offset of the count.
   * - 1
     - 24
     - ``count_32``
     - The count is 4 bytes, else 2.
   * - 1
     - 25
     - ``count_big_endian``
     - Byte order of the count.
   * - 2
     - 5:0
     - ``id_offset``
     - Offset of the session ID.
   * - 2
     - 12:8
     - ``id_len``
     - Session ID bytes inserted, 0 to 16, from its first byte.
   * - 3
     - 31:0
     - ``max_count``
     - Most sequences in one request. Zero acts as 1.
   * - 4
     - 7:0
     - ``retry_limit``
     - Requests of a gap after its first.
   * - 4
     - 31:8
     - ``first_backoff_us``
     - Wait after the first request, in microseconds. It doubles after every retry.
   * - 5
     - 15:0
     - ``token_interval_us``
     - One token is added every this many microseconds. Zero means no limit.
   * - 5
     - 23:16
     - ``bucket_depth``
     - Most tokens the bucket holds.

The template is a complete frame: an Ethernet header, an IPv4 header at
``ip_offset`` whose IHL is taken from its first byte, the UDP header behind it
and the payload. A request is the template with these fields written, in this
order, so that a later one wins where two overlap:

#. the channel's session ID, when ``insert_id`` is set,
#. the start sequence and then the count, each in its width and byte order,
#. the IPv4 total length (``template_len - ip_offset``), the channel's
   ``reply_port`` as the UDP source port and the UDP length
   (``template_len`` less the UDP header offset), big endian,
#. the IPv4 header checksum and the UDP checksum over the IPv4 pseudo-header,
   header and payload. A UDP checksum that computes to zero is sent as 0xFFFF.

Bytes of an inserted field past byte 63 are dropped. The frame leaves on
``o_req`` in ``ceil(template_len / 16)`` beats with ``o_req_tkeep`` contiguous
from byte 0, and the beat stays unchanged until ``i_req_tready``.

A retransmission gap ``[start, end)`` is requested once its line wait has
passed. The requests cover it from ``start`` in order, each for
``min(end - start', max_count)`` sequences from the first sequence ``start'``
not yet requested. When the gap is still open after ``first_backoff_us``, it is
requested again from its start, and again after twice and four times that
wait, up to ``retry_limit`` retries, with no wait above 16,711,680 us. A gap
that is still open when the wait after its last retry ends expires at the retry
limit. Requests made while the gap shrinks cover only what is still missing,
except that a request can still use the old bounds when its build starts no
later than four cycles after the change's gap update reaches ``dfh_rcv``, or
later while earlier gap updates wait in the engine's queue (see Recovery
engine). Sequences added to a retransmission gap after its line wait are
requested in the round under way, also when its requests wait for the request
port or for a token, or have all been built. A raised end is requested from the
first sequence not yet requested. The upper part of a split is requested from
its own start when the lower part's round had not built its last request by
the time the change that comes with the split was applied, or was started
again before the split was applied, so it can repeat sequences that the round
requested before the split. Otherwise the round's requests reached the upper part's end,
and a raised end of the upper part is requested from there. A gap in
snapshot mode with ``snapshot_request`` set gets one request at its line wait,
for ``min(end - start, max_count)`` sequences from its start. The upper part
of a split gap keeps the lower part's opening time, retry count and backoff,
and it is due at once when the split meets the lower part's expiry.

Every request takes a token from its session. The bucket is empty after reset
and after every write of word 5 of the session, and the write starts its
interval. A bucket below ``bucket_depth`` gains a token when
``token_interval_us`` have passed since its interval started, and the next
interval starts then. A full bucket gains nothing, and the request that takes a
token from a full bucket starts the next interval. A request without a token
waits while other sessions' requests go ahead. A bucket of depth zero with a
nonzero interval sends nothing.

The timers count whole microseconds of 384 cycles. A gap's line wait, retries
and bound expire between 1 us before and 8 us after their nominal time, counted
from the cycle its gap opened, and the gap's expiry then waits for its slot in
the channel pipeline. While eight expiries wait for slots, the block's later
timers wait with them. A line wait or gap bound above 16,711,680 us acts as
16,711,680 us.

Descriptor table
~~~~~~~~~~~~~~~~

Descriptor d (0 to 63) is eight words at ``0x08000 + 0x20 d``, of which words
5 to 7 are reserved. A field at byte offset ``o`` of the packet means byte
``o`` of the UDP payload.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 5:0
     - ``seq_offset``
     - Byte offset of the sequence field.
   * - 0
     - 8
     - ``seq_64``
     - Sequence field is 8 bytes, else 4.
   * - 0
     - 9
     - ``seq_big_endian``
     - Sequence field byte order.
   * - 0
     - 10
     - ``per_message``
     - Per-message numbering, else per-packet.
   * - 0
     - 21:16
     - ``count_offset``
     - Byte offset of the message count.
   * - 0
     - 25:24
     - ``count_width``
     - 0 one byte, 1 two bytes. Other values make every per-message packet malformed.
   * - 0
     - 26
     - ``count_big_endian``
     - Count field byte order.
   * - 1
     - 0
     - ``hb_match``
     - Recognize heartbeats by a byte pattern.
   * - 1
     - 1
     - ``hb_count_zero``
     - Recognize a per-message packet with count zero as a heartbeat.
   * - 1
     - 13:8
     - ``hb_offset``
     - Byte offset of the heartbeat pattern byte.
   * - 1
     - 23:16
     - ``hb_value``
     - Pattern value.
   * - 1
     - 31:24
     - ``hb_mask``
     - Pattern mask.
   * - 2
     - 5:0
     - ``session_offset``
     - Byte offset of the session ID.
   * - 2
     - 12:8
     - ``session_len``
     - Session ID length in bytes, 0 to 16.
   * - 3
     - 7:0
     - ``first_msg_offset``
     - Byte offset of the first message.
   * - 3
     - 15:8
     - ``len_offset``
     - Offset of the length field within a message.
   * - 3
     - 17:16
     - ``len_width``
     - 0 one byte, 1 two bytes. Values 2 and 3 must not be written.
   * - 3
     - 18
     - ``len_big_endian``
     - Length field byte order.
   * - 3
     - 31:24
     - ``len_adder``
     - Added to the length field to give the message's whole length.
   * - 4
     - 5:0
     - ``last_applied_offset``
     - Snapshot line: offset of the last-applied sequence (width and order as the sequence).
   * - 4
     - 13:8
     - ``flag_offset``
     - Snapshot line: offset of the flag byte.
   * - 4
     - 23:16
     - ``begin_mask``
     - Snapshot line: begin flag mask.
   * - 4
     - 31:24
     - ``end_mask``
     - Snapshot line: end flag mask.

A packet is a heartbeat when ``per_message`` and ``hb_count_zero`` are set and
its count is zero, or when ``hb_match`` is set and ``(byte[hb_offset] &
hb_mask) == hb_value``. A heartbeat carries no message and its sequence field is
the next expected sequence. A per-message packet with count zero that is not a
heartbeat is malformed.

A packet is malformed when a field that its descriptor uses (sequence, count,
session ID, heartbeat byte, and on the snapshot line the last-applied sequence
and flag byte) reaches past the 64th byte or past the payload, when
``session_len`` exceeds 16, or when ``first_msg_offset`` exceeds the payload
length.

With per-packet numbering a packet is one message from ``first_msg_offset`` to
the end of the payload and covers one sequence. With per-message numbering it
covers ``count`` sequences, and message i starts where message i - 1 ended, the
first at ``first_msg_offset``. Its length is its length field plus
``len_adder``. A message whose length is zero, shorter than the end of its
length field, or that reaches past the payload ends the walk, and the messages
of the packet that were not found are covered by one lost-range record with the
malformed flag. This holds for the one message of a per-packet packet too, so
``first_msg_offset`` equal to the payload length gives the malformed lost range
``[s, s + 1)``.

Channel table
~~~~~~~~~~~~~

Channel c is eight words at ``0x10000 + 0x20 c``. The table reads zero after
reset.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 0
     - ``enable``
     - Channel enabled.
   * - 0
     - 2:1
     - ``arb_mode``
     - 0 first arrival, 1 A primary with B failover, 2 single line (A only).
   * - 0
     - 4:3
     - ``recovery_mode``
     - 0 mark lost, 1 retransmission, 2 snapshot.
   * - 0
     - 5
     - ``halt_on_session``
     - Session change halts the channel, else restarts it.
   * - 0
     - 6
     - ``join_on_first``
     - A new session starts at its first packet's sequence, else at ``first_seq``.
   * - 0
     - 9:8
     - ``class``
     - Priority class, 0 highest.
   * - 0
     - 10
     - ``dest_stream``
     - Deliver to the message stream.
   * - 0
     - 11
     - ``dest_ring``
     - Deliver to ring ``ring``.
   * - 0
     - 15:12
     - ``ring``
     - DMA ring.
   * - 0
     - 19:16
     - ``recovery_session``
     - Recovery session.
   * - 1
     - 5:0
     - ``live_desc``
     - Descriptor of lines A and B.
   * - 1
     - 13:8
     - ``reply_desc``
     - Descriptor of the retransmission line.
   * - 1
     - 21:16
     - ``snapshot_desc``
     - Descriptor of the snapshot line.
   * - 2
     - 13:0
     - ``quota_cells``
     - Reorder-buffer cells the channel may hold.
   * - 2
     - 31:16
     - ``reply_port``
     - UDP source port of the channel's requests, so that replies carry a lookup key of the channel's own.
   * - 3
     - 23:0
     - ``line_wait_us``
     - Wait for the other line before recovery, microseconds.
   * - 4
     - 31:0
     - ``staleness_ns``
     - A-primary mode: A is stale after this many nanoseconds without an A packet.
   * - 5
     - 23:0
     - ``gap_bound_us``
     - Time after which an open gap becomes a lost range, microseconds.
   * - 6
     - 31:0
     - ``max_gap``
     - A missing range of more sequences than this is marked lost at once.
   * - 7
     - 31:0
     - ``first_seq``
     - First sequence of a new session.

Channel status
~~~~~~~~~~~~~~

Channel c's status is eight read-only words at ``0x20000 + 0x20 c``. Reading
word 0 takes a snapshot of the channel's state through the channel pipeline,
and words 1 to 7 then return that snapshot. A read of words 1 to 7 of a channel
other than the last snapshot's takes a new snapshot.

The snapshot is the channel state after every decision taken by the pipeline
ahead of the read's own slot, which comes at least 4 cycles after the read was
accepted. E in the snapshot is therefore at least the end (sequence + count) of
every message and lost-range record of the channel, snapshot messages aside,
whose first beat was offered on ``o_out`` or written to a ring before the read
was accepted. This holds when the channel receives no packet of a new session
and no reset-state command between that record and the read. The snapshot also
includes the decision of every packet of the channel whose due cycle (see Port
order) came before the read was accepted, and it never includes a packet whose
last beat came after the read's data was returned. Which of the packets in
between it includes is free, and so is its order with timer expiries, which the
ports do not show until their records leave.

.. list-table::
   :header-rows: 1

   * - Word
     - Field
   * - 0, 1
     - Release frontier E, low and high word.
   * - 2, 3
     - High mark H, low and high word.
   * - 4
     - Last sampled A-B skew, signed nanoseconds (B arrival minus A arrival).
   * - 5
     - Last A arrival, low 32 bits of the timestamp.
   * - 6
     - Last B arrival, low 32 bits of the timestamp.
   * - 7
     - 2:0 open gaps, 3 session established, 4 enable clear (also after reset), 5 halted, 6 A stale.

Channel counters
~~~~~~~~~~~~~~~~

Channel c's counter k is 64 bits at ``0x40000 + 0x40 c + 8 k`` (low word) and
``+ 4`` (high word). Reading a low word returns it and latches the high word of
the same counter in the block's one high-word latch, which the next read of
that high word returns and releases. Reading a high word that is not latched
returns the current high word. The counters reset to zero during initialization.

Each decision updates the counters of its channel in the cycle in which it
hands its records to the output, so the update always comes before any of its
records can leave. A read accepted in or after the cycle in which the first
beat of a record is offered on ``o_out`` or written to a ring sees every
counter update of the decision that made the record and of every earlier
decision of that channel. The updates of a packet whose decision makes no
record, such as a duplicate or a drop, and of a packet still held behind a gap,
are seen by every read accepted 11 cycles or more after the packet's due cycle
(see Port order). A read can also see an update whose records have not yet left, so
between these bounds the order of a read and an update is free.

A lost range made by a timer expiry, a quiesce or a session change is counted
in ``LOST`` by the decision that makes its record, so the rule above holds for
it as for a range that a packet revealed. A lost range that waits behind a gap,
and the marker of a gap that expired behind another gap, are counted when they
are made, and the messages of a retransmission packet are counted in
``RECOVERED`` when it is held. When a merge into the last gap or a run (see
Trimming) later discards such held data, it makes no record, and the decision
that discards it takes its sequences out of ``LOST`` and its messages out of
``RECOVERED`` again. Once ``CH_COMMAND_STATUS`` shows a quiesce done, every
read sees the ``LOST`` of the ranges that the quiesce made.

The part of a lost range that release trims at C (see Snapshot recovery)
leaves ``LOST`` when the range is released, and the messages that the trim
drops from a released retransmission-line packet leave ``RECOVERED`` then.
These corrections are not updates of a decision, so the rule above does not
cover them. A correction is applied in the first cycle, at least 7 cycles after
the release, in which the channel pipeline sends no counter update and no
earlier correction waits. Reads and corrections are in free order, and a read
before a correction returns the higher value, so ``LOST`` and ``RECOVERED`` can
fall. Every correction of a release made before a quiesce completes is applied
before ``CH_COMMAND_STATUS`` shows the quiesce done, so every read after done
sees it.

.. list-table::
   :header-rows: 1

   * - k
     - Counter
     - Counts
   * - 0 to 3
     - ``PACKETS_A`` .. ``PACKETS_SNAPSHOT``
     - Packets of the channel on each line that passed the lookup, enable and malformed checks, including heartbeats, duplicates, stale and line-policy drops and a packet that halts the channel.
   * - 4
     - ``DUPLICATES``
     - Packets dropped because every sequence they cover was already delivered, held or marked lost. A copy of a held packet counts.
   * - 5
     - ``GAPS``
     - Missing ranges detected. A packet or heartbeat dropped for lack of a control element is not counted, and since H is kept, its range counts only if a later decision finds it missing again.
   * - 6
     - ``RECOVERED``
     - Messages delivered from the retransmission or snapshot line, after trimming.
   * - 7
     - ``LOST``
     - Sequences covered by lost-range records that the channel pipeline created. Ranges lost to a malformed message walk or to a full ring are not counted here.

Lookup
------

The key of a packet is its source IPv4 address, destination IPv4 address, UDP
destination port and ingress port, and the value is its channel and line. An
insert of a present key answers key exists and a delete of an absent key
answers not found, both changing nothing. The table takes the A, B and reply
keys of all 512 channels (1,536 keys). An insert that finds no place answers
table full and leaves the table unchanged. A key stays findable while other
keys are moved during an insert.

Sequencing
----------

Every packet that reaches the channel pipeline is decided in the order in which
the pipeline takes it. A decision delivers, holds or drops the packet, and it
can put a session start and one lost range ahead of the packet.

Port order
~~~~~~~~~~

The pipeline takes each port's packets in the order of their last beats and
merges the ports with a round-robin arbiter. A port offers its packets one at
a time. A packet is offered 6 cycles after its last beat when no earlier packet
of its port is waiting, and otherwise a few cycles after that packet is taken.
An offered packet is passed by at most seven packets of other ports, and one
cycle in eight carries no packet, so the arbiter takes it within 9 cycles.

The due cycle of a packet is 15 cycles after its last beat, or 16 cycles after
the due cycle of the port's previous packet when that is later. Frames that the
port drops (see MAC receive) have no due cycle and are not counted as previous
packets. The pipeline takes every packet no later than its due cycle and no
earlier than 6 cycles after its last beat. A packet can therefore be taken
ahead of a packet of another port whose last beat came first only when its own
last beat came at least 7 cycles before that packet's due cycle. For a port
whose packets end at least 16 cycles apart, the due cycle is 15 cycles after
the last beat, so a packet of that port can be passed only by packets of other
ports whose last beats came at most 8 cycles after its own.

Cycles in which the block holds back new packets are not counted in these
bounds. It holds them back while its delivery-order queues, its gap command
queue or its recovery update queue are nearly full, which happens when records
are made faster than the stream and the rings take them or when many gap
updates come together. Under such load the order between ports is free, and
only each port's own order is kept.

Checks before sequencing
~~~~~~~~~~~~~~~~~~~~~~~~

In this order, a packet is dropped as a lookup miss when its key has no entry,
as disabled when its channel's ``enable`` is clear or the channel is halted,
as malformed by the descriptor rules, and by line policy (see Arbitration).
These packets never establish or change a session, and only line-policy drops
count in the channel's packet counters.

Sessions
~~~~~~~~

The channel state keeps the current and the previous session ID. A channel
after reset or a reset-state command has no session. The first packet or
heartbeat of a channel without a session establishes its session ID, with E
and H at ``first_seq``, or at the packet's own sequence when ``join_on_first``
is set, and a session-start record is emitted before anything else of the
channel. A packet that carries the previous session's ID is dropped as stale.
A packet that carries neither ID is a session change:

* With ``halt_on_session`` clear, every open gap of the old session becomes a
  lost range with the session-end flag, in order, and the held data behind them
  is released. Then a session-start record follows, the previous ID becomes the
  current one, the packet's ID becomes current, E and H restart as for the first
  session, and the packet is then sequenced against the new state.
* With ``halt_on_session`` set, the packet is dropped as disabled, the channel is halted,
  ``HALTED_CHANNEL`` records it and ``IRQ_STATUS`` bit 1 is set. A halted
  channel drops every packet as disabled until a reset-state command, and its
  open gaps keep their timers.

With ``session_len`` zero every packet carries the same, empty, ID. A packet
that establishes or restarts a session and is then a duplicate still emits the
session-start record. A 4-byte sequence taken as a session's first sequence
(``join_on_first``) is zero-extended.

Sequence numbers
~~~~~~~~~~~~~~~~

Sequences are 64-bit. A 4-byte sequence field (and a 4-byte last-applied
field) is widened to the non-negative 64-bit value nearest to E with the same
low 32 bits, the larger on a tie. After a session change the packet is widened
against the new session's E. A packet with first sequence s covers ``[s, e)``
with ``e = s + count`` (per-message numbering) or ``e = s + 1`` (per-packet).

Decisions
~~~~~~~~~

E is the release frontier and H the high mark, as in the architecture. Without
an open gap E equals H. The decision for a packet ``[s, e)`` on a line that the
arbitration mode accepts is:

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - ``e <= H`` and no open gap covers any of it
     - Dropped as duplicate. Above E this is a copy of held data or of a queued lost range.
   * - ``s <= E < e``, no open gap
     - Delivered from E with its first ``E - s`` messages trimmed. E = H = e.
   * - ``s > H``, ``s - H <= max_gap``, fewer than four gaps open and a gap record free
     - A gap ``[H, s)`` opens, the packet is held. H = e.
   * - ``s > H``, ``s - H <= max_gap``, a gap open, and four gaps open or no gap record free
     - The channel's last gap is widened to end at ``s``, the held segment behind it is discarded, and the packet is held. H = e.
   * - ``s > H`` otherwise
     - The range ``[H, s)`` is marked lost at once and the packet is delivered (or queued) behind it. E = H = e when no gap is open.
   * - heartbeat with next expected N above H
     - The range ``[H, N)`` is missing and is treated as for a packet starting at N. H = N.
   * - heartbeat with N at or below H
     - Dropped, no effect but the line's arrival time.

The gap records, the held segments, the release queue and the recovery engine
follow the architecture's rules. A channel has at most four gaps open, and
every open gap takes a record from a pool that all channels share, of the size
given by ``CAPABILITY`` bits 8:0. When a fifth gap or a record from an empty
pool would be needed, the missing range is merged into the channel's last gap
and the packets held behind that gap are discarded, so the state of a channel
stays bounded under heavy loss. A block built with no records marks every
missing range lost at once, so E always equals H and every packet that is not
a duplicate is delivered directly.

A packet is held only while the channel's held cells plus its own cells stay
within ``quota_cells`` and the block's held cells plus its own stay within
``WATERMARK``. Room is counted before a run (see Trimming) discards anything,
and a refused packet discards no held data, except where its range is merged
into the last gap as described below. A held packet takes
``ceil((32 + payload_len) / 256)`` cells. A packet that may not be held,
because of these limits or because no cell is free, is dropped and counted in
``DROPPED``, and H moves to the packet's end with ``[H, e)`` covered as
follows. With ``s <= H``, the channel's last gap is extended over ``[H, e)``
when that gap ends at H with nothing held behind it. Otherwise ``[H, e)`` is
covered as a missing range would be (a new gap, a merge into the last gap, or a
queued lost range when no gap is open and no record is free), except that
``max_gap`` is not applied and ``GAPS`` is not counted. With ``s > H``,
``[H, s)`` is a missing range counted in ``GAPS``, and ``[H, e)`` is covered as
that range would be. A refused packet is dropped with H kept, and ``GAPS`` not
counted, when ``s > H`` and ``s - H`` exceeds ``max_gap``, when ``s > H`` and
no gap is open and no record is free, or when its queued lost range finds no
control element free.

A lost range that cannot leave at once because the channel's release queue is
not empty or a gap is open is a control element behind the last open gap's
held segment, or at the release queue's tail. A queued lost range is never
extended by a later one. Control elements come from a pool of 64 that all
channels share.

Gaps, release and recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~

The rules below apply where the gap-record pool is not empty. They settle
cases that the protocol models of ``make model`` found, and each is checked
there.

* The link to the release engine's last popped element lives in a node pool of
  its own, one node per element and one per channel, so a cell or control
  element freed by release and reused by another channel is never linked
  through.
* A queued lost range is never extended. A later lost range appends its own
  control element, and with none free the packet is dropped and H kept.
* While a gap is open, a range marked lost for exceeding ``max_gap`` is
  appended behind the last gap's held segment, so it leaves after the data
  below it.
* A snapshot's last-applied sequence L is compared with E at the begin flag and
  again at the end flag. When L + 1 is at or below E at the end flag, nothing
  changes and no snapshot-covered range is written.
* A timer expiry carries its gap record's tag, and the pipeline ignores an
  expiry whose record is free or carries another tag. A record is never given
  a tag that an expiry in flight still names.
* A gap's one timer entry is for the earlier of its next retry and its bound.
* When a packet splits a gap, the upper part takes the lower part's age, retry
  count and backoff. If the lower part's expiry is in flight, the upper part is
  due at once. A split with no record free or with four gaps open drops the
  packet.
* Adjacent gaps are not merged and keep their own timers.

Trimming works at message granularity. A packet that straddles E is delivered
from the first message at or above E, and the skipped messages are not walked
out. A packet that overlaps an open gap keeps its messages in that gap. When it
also covers the whole held segment behind the gap, it runs on: it takes the
place of that segment and keeps its messages in the next gap, or above H when
the gap is the last one, in which case H moves to ``e``. The packets, queued
lost ranges and gap markers of that segment are discarded and make no record.
The run goes on through later gaps and segments in the same way and stops short
of a segment that the packet covers only in part. Every gap that the kept range
covers whole closes, and a gap that it covers in part keeps the rest. A packet
that starts in the held data behind the last gap and ends above H keeps its
messages from H, held behind that data, and H moves to ``e``. The other
messages of the packet were already delivered, held or marked lost and are not
kept. Messages of a delivered packet carry sequences ``s + i``.

Arbitration
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Mode
     - Rule
   * - First arrival
     - Lines A and B are sequenced alike; the first copy of a sequence wins.
   * - A primary
     - While A is fresh, a B packet is dropped by line policy unless it overlaps an open gap, and a B heartbeat is always dropped. A is fresh when an A packet or heartbeat of the channel arrived less than ``staleness_ns`` before the B packet's timestamp. Once A is stale, B is sequenced as in first-arrival mode.
   * - Single line
     - B packets are dropped by line policy.

Retransmission-line packets are sequenced like live packets and their messages
carry the recovered flag. Snapshot-line packets are sequenced only by a channel
in snapshot recovery, as described below. Otherwise they are dropped by line
policy.

Skew. When a packet's first sequence equals the first sequence of the last
packet of the other line, the skew ``B arrival - A arrival`` is sampled into
the channel status. Arrival times and skew are updated by every A or B packet
that passes the lookup, enable and malformed checks, whatever its decision.
Status bit ``A stale`` shows whether the last B packet found A stale, and an
A packet clears it.

Snapshot recovery
~~~~~~~~~~~~~~~~~

In snapshot recovery (``recovery_mode`` 2) a gap whose line wait has passed is
marked as waiting for a snapshot, and a request is sent when the session's
``snapshot_request`` is set. The mark stays with the gap until it closes, and
both parts of a split gap keep it. Snapshot-line packets are framed by the
channel's ``snapshot_desc``, and their last-applied sequence L is widened like
the sequence, to the value nearest to E. The begin and end flags may be carried
by one packet.

A snapshot-line packet is dropped when the channel has no session, and when its
session ID is neither zero nor the current session's. An ID field of zero, which
is what a descriptor with ``session_len`` 0 gives, matches any session.

A packet with the begin flag is dropped, and a snapshot in progress ends, when
no open gap of the channel is waiting for a snapshot or when L + 1 is at or
below E. Otherwise a snapshot is in progress with C = L + 1, which replaces the
C of an earlier begin flag.

While a snapshot is in progress, every snapshot-line packet, including the
packets with the begin and end flags, is delivered at the frontier. It goes out
directly when the channel's release queue is empty and is otherwise queued
behind its elements as a held packet, within the channel's quota. Its messages
carry the snapshot flag and count in ``RECOVERED``. E and H do not move. A
snapshot-line packet that arrives while no snapshot is in progress is dropped.

At the end flag the snapshot ends and C is compared with E again, because live
packets or expiries can have moved E since the begin flag. When C is at or below
E nothing else changes. Otherwise, behind the end packet's own messages:

#. one lost range ``[E, C)`` with the snapshot-covered flag is queued behind
   every element queued before it, and ``C - E`` is added to ``LOST``,
#. every gap that ends at or below C closes, and the packets held behind it
   are released,
#. a gap that straddles C then starts at C,
#. E becomes the start of the first remaining gap, or the larger of H and C when
   no gap remains, and H becomes the larger of H and C.

The range ``[E, C)`` takes the first gap's record, or a control element when
the first gap straddles C or no gap is open. With no control element free, the
end packet is dropped and the snapshot stays in progress.

Released messages below C are dropped, and a released packet that straddles C
leaves from its first message at C. A released lost range, whether queued
behind a gap or made by a gap that expired, is trimmed at C in the same way. A
range that ends at or below C makes no record, and one that straddles C leaves
as ``[C, end)``.

A session restart, a quiesce and a reset-state command end a snapshot in
progress. A snapshot-line packet dropped for lack of room changes nothing, and
a snapshot-line heartbeat has no messages, so its flags take effect and the
packet itself is dropped.

Two cases follow from the pipeline. A 4-byte L is widened against E as it
stood before the two pipeline slots ahead of the packet, which gives a different
value only if one of those slots moved E by about 2^31. A packet with the end
flag alone that follows, in the next pipeline slot, a begin packet of the same
channel that passed the checks before sequencing and was then dropped is itself
dropped for lack of room.

Quiesce and reset-state
~~~~~~~~~~~~~~~~~~~~~~~

To change a channel's modes while others run, software clears ``enable``,
writes the quiesce command, and waits for ``CH_COMMAND_STATUS`` done. The
quiesce turns the channel's open gaps into lost ranges, releases what it
holds, and completes once every record of the channel decided before it has
left the block. A record for a ring has left once the write response for its
last slot has been received, or once it was dropped or discarded. The quiesce
also waits for the write responses of records of other channels decided before
it, but never for records that a full ring owes. It then waits until no counter
correction of any channel is on its way from ``dfh_out`` to the counters, so
corrections of other channels that follow each other without a gap can delay
it. The modes can then be
changed, and setting ``enable`` resumes the channel with its sequence state. The reset-state command ends the
session first, as a session change does: every open gap becomes a lost range
with the session-end flag, in order, and the held data behind the gaps is
released. It then clears the channel's
sequence state, including a halt, so that its next packet starts a session
with a session-start record. Packets of the channel that reach the pipeline while ``enable`` is
clear are dropped as disabled, and a reset-state command of an enabled channel
takes effect between two of its packets.

Power management
----------------

The power manager stops the clock of every port and central unit that has been
idle for ``PMU_IDLE`` consecutive cycles and restarts it for the first cycle
that brings work. A port is gated behind its input register. Gating is off
after reset and is enabled by ``PMU_CONTROL`` bit 0.

A block counts as active in a cycle in which it is asked for work or busy, and
as idle in any other cycle. Every clock enable is a flop, so the decision to
clock a block in a cycle is taken in the cycle before. A block is clocked in a
cycle when gating is off, when it was active or woken in the cycle before, or
when fewer than ``PMU_IDLE`` idle cycles have passed since it was last active.
A block is woken by the blocks that feed it, one cycle ahead of the work they
may send, as the table below gives. A wake opens the clock for one cycle and
does not restart the idle count, which advances only in cycles in which the
block is clocked. A unit counts as recently active in a cycle in which it is
active or was active in one of the 16 cycles before.

The busy lines of ``dfh_gap``, ``dfh_buf`` and ``dfh_dma`` are exact: each is
set whenever the unit's state would change at the next edge without a request.
The other blocks report the work they hold at their boundaries, and
``PMU_IDLE`` values below 16 act as 16 so that their pipelines drain before
the clock stops.

.. list-table::
   :header-rows: 1

   * - Block
     - Status bit
     - Woken by
     - Requests
     - Busy
   * - Port p
     - p
     - A MAC beat at the input register.
     - None.
     - A beat in the input register or beat buffer, a frame or summary in the
       port FIFO, a row on its way out.
   * - ``dfh_lkp``
     - 8
     - A port recently active, the register file clocked.
     - A summary offered by any port, a command.
     - Initialization, a command or lookup in flight.
   * - ``dfh_hdr``
     - 9
     - ``dfh_lkp`` recently active, an expiry event offered by ``dfh_rcv``,
       the register file clocked.
     - A lookup result, an event from the register file, an expiry event
       taken, a table access.
     - Initialization, a packet or table read in flight.
   * - ``dfh_seq``
     - 10
     - ``dfh_hdr``, ``dfh_gap`` or ``dfh_buf`` recently active.
     - A packet or event from ``dfh_hdr``.
     - Initialization, a decision or any of its outputs in flight.
   * - ``dfh_gap``
     - 11
     - ``dfh_hdr``, ``dfh_seq`` or ``dfh_buf`` recently active.
     - A command, a gap record or control element taken, a pipeline read,
       freed cells from ``dfh_buf``.
     - Initialization, a queued command, a release queue with elements (head,
       fetch, written-bit poll or candidate), a pop, dequeue request or
       release entry in flight, a node read, an empty offer with free entries.
   * - ``dfh_buf``
     - 12
     - A port, ``dfh_seq`` or ``dfh_gap`` recently active.
     - A first cell taken, a hold entry, a hold row from any port, a dequeue
       request.
     - Initialization, a header or row write waiting in the skid, a tail row,
       a packet being read or discarded, release rows not yet taken, cells or
       a packet report being freed, a free-list or offer refill, an empty offer
       or spare while a free list has cells, a bank wake request, a change of
       ``o_bank_sleep``, the cycle after a free-list push or pop.
   * - ``dfh_rcv``
     - 13
     - A gap record taken by ``dfh_seq`` in the cycle or the cycle before, the
       register file clocked.
     - A gap update, a register access.
     - Initialization, a register read in flight, a gap update not yet
       applied, an open gap record, an expiry waiting for its slot, a request
       job queued, a request frame being built or sent.
   * - ``dfh_out``
     - 14
     - A port, ``dfh_seq``, ``dfh_gap`` or ``dfh_buf`` recently active.
     - A delivery-order entry, a delivered row, a release entry or row.
     - A record in progress, its own stall, a quiesce report, a direct
       delivery outstanding, a release element staged, a release selected in
       the cycle before or a counter correction being formed.
   * - ``dfh_dma``
     - 15
     - A message beat offered, the register file clocked.
     - A message beat taken, a write response, an interrupt acknowledgement, a
       quiesce report of ``dfh_out``.
     - A ring enable or disable not yet taken, an interrupt due, an interrupt
       timer of a ring with ``IRQ_TIME`` not zero between its first record and
       its interrupt (at most 2^24 us), a
       beat or lost-range record being admitted, a queued lost-range record, a
       staged row or burst, an address or data beat or write-back waiting, a
       write response outstanding, a quiesce report waiting for its writes.

A port keeps its input register and a buffer of four beats clocked at all
times. The first beat of a frame at a gated port wakes the port as it enters
the input register, so the port's clock runs in the cycle the beat leaves it
and the frame is neither lost nor delayed. The buffer holds beats that leave
the input register while the port's clock is stopped and replays them in
order. In the block this does not happen, because the wake comes a cycle
ahead.

``dfh_hdr`` takes an expiry event from ``dfh_rcv``, and ``dfh_dma`` takes a
message beat from ``dfh_out``, only in a cycle in which its own clock runs. An
event or beat offered to a stopped unit wakes it and is taken one cycle later,
so an open gap or a message stream that does not reach the rings keeps
neither unit clocked.

Because every enable is known a cycle ahead, a unit that receives its work in
the cycle it is decided must be clocked whenever that work can come.
``dfh_seq`` takes a first cell from ``dfh_buf`` in its decision cycle, so
``dfh_buf`` runs in every cycle after one in which ``dfh_seq`` was recently
active, also at line rate with nothing held.

Recovery engine
~~~~~~~~~~~~~~~

The busy line of ``dfh_rcv`` is exact. A gap record is open from the ``OPEN``
or ``SPLIT`` update that names it to the ``CLOSE`` update that names it, and an
update is applied within five cycles of its arrival when no earlier updates,
and no request rounds restarted by earlier updates, are queued. With no gap record open, the engine's clock therefore stops
``PMU_IDLE`` cycles after the last of these: a gap update, a register access,
the application of the update that closed the last open record, the
``o_req_tlast`` beat of the last request frame, and the acceptance of the last
expiry by the channel pipeline. The timer tick and the token buckets never keep
it clocked.

Time runs on while the engine is stopped. A gap opened by an update that
restarts the clock is timed from the cycle of the update, as at any other time.
A token bucket gains, when the clock restarts, the tokens that its interval
rule gives for the stopped time, so requests sent after a stop find the same
tokens as without one.

Register file
~~~~~~~~~~~~~

``dfh_csr`` keeps its AXI4-Lite front stage (the address and data holding
registers and the ready outputs) and its interrupt outputs on the free-running
clock. The register file, the channel-counter pipeline and the port counters
sit behind three clock gates of their own. Each gate is open in every cycle
that can change the state behind it and closed in every other cycle while
``PMU_CONTROL`` bit 0 is set, so it needs no idle time and never delays an
access. ``i_test_mode`` or ``i_rst_n`` low opens all three.

.. list-table::
   :header-rows: 1

   * - Gate
     - Open in a cycle with
   * - Register file
     - An AXI4-Lite read address, write address or write data held by the
       front stage, a lookup or channel command in flight, a request to the
       table port of ``dfh_hdr`` or the register window of ``dfh_rcv`` in
       flight, a channel event waiting for ``dfh_hdr``, a ring interrupt
       acknowledgement, or a DMA write error or channel halt arriving.
   * - Channel counters
     - A counter event from ``dfh_seq``, a counter correction arriving from
       ``dfh_out`` or queued, a counter read waiting for its slot, an update
       or read in the counter pipeline, or the initialization walk.
   * - Port counters
     - A counter pulse from any port, or a registered pulse not yet added.

The fewest free gap records of ``GAP_STATUS`` are tracked on the
free-running clock, because the count can dip for a single cycle. Every
enable of these gates is a flop of the block or of the unit that sends the
event, with a few gates after it.

Nothing seen at the ports depends on these gates. An access accepted in the
first cycle after a long idle period is answered with the latency and the
value that it would have with gating off, and a register that reflects an
input (``PMU_STATUS``, ``GAP_STATUS``, ``LKP_ENTRIES``, the ring ``PRODUCER``,
``STATUS`` and ``DROPPED``) returns the input's value at the access. A counter
event or port pulse that arrives in the first cycle after its clock stopped is
counted, and the counter rules above hold unchanged. The block interrupt
follows ``IRQ_STATUS`` and ``IRQ_ENABLE`` in every cycle. ``PMU_STATUS`` has no
bits for these gates, because any read of it opens the register file.

Channel groups
~~~~~~~~~~~~~~

The per-channel flops of ``dfh_gap`` (release-queue heads, anchors, tails,
append and pop counts, queue flags, freed-cell counts and priority classes)
and of ``dfh_out`` (direct and popped counts) sit behind one clock gate per
group of 64 channels in each unit. Group g holds channels 64 g to 64 g + 63.
The enable of a group's gate is the OR of that group's write enables in the
cycle, so the gate is open exactly in the cycles that may write one of its
channels and needs no idle time. The gates close only while ``PMU_CONTROL``
bit 0 is set, and every gate in a unit is closed while the unit's own clock is
stopped.

``PMU_STATUS`` bit 16 + g is set for a cycle in which no per-channel flop of
group g was clocked. Under traffic the bit changes from cycle to cycle. The
channel state RAM of ``dfh_seq`` and the other per-channel RAMs are not gated
by group.

Bank sleep
~~~~~~~~~~

A buffer bank with no cells in use is put to sleep after the same idle time
when ``PMU_CONTROL`` bits 0 and 1 are set. A bank that holds cells never
sleeps. Two banks with free cells stay awake, the partly used banks and then
the lowest empty ones, because ``dfh_buf`` asks for a wake whenever fewer than
two awake banks have free cells or fewer than 256 free cells are awake. It
checks this on the sleep state of the cycle before, so a request follows the
bank sleep change that causes it by two cycles while its clock runs. A new
bank sleep opens the clock of ``dfh_buf`` for the next two cycles, so when the
unit was idle the request follows by three cycles. The
offered first cell and the enqueue spare count as used, so the banks that hold
them are partly used even when the buffer holds no packet, and which two banks
stay awake depends on where those cells were taken. A sleeping bank is
woken in the cycle ``dfh_buf`` asks for it, and ``dfh_buf`` never allocates a
cell in a sleeping bank.

``i_test_mode`` and ``i_rst_n`` low open every clock gate, including the group
gates, and wake every bank in the same cycle.

Closed session
~~~~~~~~~~~~~~

With heartbeats every 100 us on two ports and nothing else, the following
stay clocked:

.. list-table::
   :header-rows: 1

   * - Logic
     - Why
   * - Power manager, the AXI4-Lite front stage of ``dfh_csr``, the input
       register and beat buffer of every port, the clock-gate latches
     - Never gated, because they must see arriving work and register
       accesses.
   * - ``dfh_dma``
     - Busy while the interrupt timer of a ring with ``IRQ_TIME`` not zero
       runs, from the ring's first completed record after an acknowledgement
       until its interrupt rises, or for 2^24 us when it does not rise. With
       ``IRQ_TIME`` zero on every ring, the unit is clocked only for its writes.
   * - Two buffer banks
     - Kept awake for the next allocation.

Each heartbeat clocks its port, ``dfh_lkp``, ``dfh_hdr``, ``dfh_seq`` and
``dfh_gap`` (one pipeline read), each for ``PMU_IDLE`` idle cycles after its
last work, and ``dfh_out`` when the heartbeat produces a marker. ``dfh_buf`` and
``dfh_out`` also run, with no idle time of their own, in the cycles in which the
port and the pipeline units wake them, which end 17 cycles after the last of
these was active. The port counters and the channel counters of ``dfh_csr`` run
only in the cycles of the heartbeat's counter updates. ``dfh_rcv`` is clocked
only while a gap that a heartbeat opened is waiting. A channel group is clocked
only in the cycles in
which an entry of one of its channels arrives at ``dfh_out`` or is selected
there, or ``dfh_gap`` writes one of its channels.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Channel or descriptor table write while the pipeline reads the entry
     - Each packet sees the whole entry before or after the write. Which packets see the new value is free, so software quiesces a channel before changing anything but ``enable``.
   * - Lookup insert or delete under traffic
     - A key present before the command and not deleted by it is found by every lookup during the command. A key being inserted or deleted may or may not be found until the command completes.
   * - Counter read during its update
     - The low word read is the value before or after the update. The latched high word matches it.
   * - Ring ``CONSUMER`` write during DMA writes
     - A record's fit is decided with the consumer value of that cycle. A later write only adds space.
   * - Quiesce during recovery
     - The open gaps become lost ranges at once. Later replies for them are dropped as duplicates or disabled.
   * - Status read during traffic
     - The snapshot is the channel state between two pipeline slots, bounded by the records and due cycles that Channel status gives.
   * - Lookup command and channel command at once
     - Independent; they complete in any order.
   * - ``PMU_CONTROL`` or ``PMU_IDLE`` write while blocks are gated
     - The new value applies from the cycle after the write. Clearing bit 0 restarts every clock and bank at once. A larger ``PMU_IDLE`` restarts a block whose idle count is below it, from the cycle after the new value applies.
   * - MAC beat in the cycle its port is gated
     - The beat wakes the port, whose clock runs from the next cycle, when the beat leaves the input register.

Reset and initialization
------------------------

``i_rst_n`` resets every control state of the block in one cycle. RAM contents
are not reset. While ``i_rst_n`` is low, the AXI4-Lite slave accepts nothing,
the stream and the AXI4 master start nothing, and MAC beats are ignored. The
neighbours on the AXI4 master, the AXI4-Lite slave, ``o_out`` and ``o_req`` are
reset with ``i_rst_n``, and a transfer under way when it falls is abandoned.

After reset the block clears the lookup valid bits, the channel and descriptor
tables, the channel state and the counters. ``STATUS`` bit 0 rises when this
initialization completes, after at most 8,200 cycles. Until then frames whose
first beat arrives are discarded and counted as ``INIT_DISCARD``, accesses to
the tables, channel status and counters are held off until it completes, and
every other register answers from the first cycle after reset.
