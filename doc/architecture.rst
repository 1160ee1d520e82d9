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

.. code-block:: text

   i_rx[0..7] -> dfh_rx x8 --summary--> dfh_lkp --> dfh_hdr --> dfh_seq
                   |  ^                  (arbiter,   (tables,    |   |
                   |  +---- decisions ----------------------------+   |
                   |                      cuckoo)    extraction)     |
                   +---- delivered rows ----> dfh_out <-- entries ---+
                                               |   |
                                  o_out (AXIS) <+   +--> dfh_dma --> AXI4 master
   AXI4-Lite --> dfh_csr (registers, counters, commands, events into dfh_hdr)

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
   * - ``dfh_out``
     - Delivery-order queues per class, port payload selection, class scheduling with minimum shares, message walk, records, destinations, per-channel next-sequence check.
   * - ``dfh_dma``
     - Message staging, ring slot allocation, AXI4 bursts, producer write-back, per-channel ring-overflow ranges, interrupt moderation.
   * - ``dfh_csr``
     - AXI4-Lite slave, global and ring registers, command registers, port counters, channel counter RAM, initialization status, interrupts.

The gap tracker (``dfh_gap``), the reorder buffer (``dfh_buf``), the recovery
engine (``dfh_rcv``) and the power manager (``dfh_pmu``) are not part of this
build. Their interfaces are kept open: ``dfh_rx`` has a held-payload output,
the delivery-order entry carries what a release needs, and ``seq_event_t``
carries timer and request events.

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
