# Drabant-FH

Drabant-FH is a market-data feed handler IP block in SystemVerilog. It takes
eight 25GbE MAC client streams, maps each UDP multicast packet to one of 512
channels and its line (A, B, retransmission, snapshot), keeps every channel's
messages in sequence order, and delivers each message once, behind a 32-byte
record, to a 512-bit AXI4-Stream and to 16 host DMA rings. One 384 MHz clock
drives the whole block.

```
 i_rx[0..7] --> dfh_rx x8 --summary--> dfh_lkp --> dfh_hdr --> dfh_seq
 (128-bit AXIS)   |    ^                (arbiter,   (tables,     |   |
                  |    +----------- decisions ---------------------+   |
                  |                      cuckoo)     extraction)      |
                  +-------- delivered rows --------> dfh_out <-- entries
                                                      |     |
                                   o_out (512-bit AXIS) <-+     +--> dfh_dma --> AXI4 master
 AXI4-Lite --> dfh_csr (registers, counters, lookup and channel commands)
```

## Features in this build

- Eight ports: Ethernet with up to two VLAN tags, IPv4 with options, UDP,
  header and UDP checksums, FCS flag, fragment and length checks, each drop
  counted per port and cause. Packets are timestamped from the PTP time input
  and held in a 16 KiB store-and-forward FIFO per port.
- Lookup of (source, group, UDP port, ingress port) to channel and line in a
  two-way cuckoo table (512 buckets of two entries per way) with an eight-entry
  stash, and hardware insert and delete under traffic.
- A framing descriptor table (64 entries): 32- or 64-bit sequence at any offset
  in either byte order, per-packet or per-message numbering, count and length
  fields, heartbeat recognition, session ID.
- Sequencing of one packet per cycle across 512 channels with forwarding for
  same-channel packets on consecutive cycles: first-arrival, A-primary with
  staleness failover and single-line arbitration, duplicate drop, message-level
  trimming, heartbeats that reveal missing ranges, 32-bit sequence widening,
  session change with restart or halt policy, quiesce and reset of one channel
  while the others run.
- Output of one record per message with lost-range and session-start records,
  four priority classes with minimum shares, and destinations stream, ring or
  both.
- DMA into 16 host rings with 64 bursts outstanding, producer write-back,
  per-channel lost-range records for a full ring, and interrupt moderation by
  count and time.
- AXI4-Lite registers with 64-bit per-channel counters in SRAM, per-port
  counters, and a C register header in `sw/dfh_regs.h`.

The gap tracker, the 2 MiB reorder buffer, the recovery engine (retransmission
requests, snapshot recovery) and the power manager are not in this build. The
block reports a gap-record pool of zero in its `CAPABILITY` register, so every
missing range is marked lost at once, as the specification prescribes for an
empty pool.

## Documents

- `doc/interface.rst`: ports, record format, registers and sequencing rules.
- `doc/architecture.rst`: units, event slot, flow control, latency budget and memories.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `doc/verification.rst`: test plan.
- `model/README.rst`: the Murphi models.

## Building and testing

The tools are Verilator 5.052, Yosys 0.69 with read_slang, slang, OpenROAD,
rumur, and Python 3 with scapy. `.ci/run` installs what is missing and runs
the test command:

```
make ci
```

`make ci` runs `lint`, `test`, `elab` and `mutants`. `make model` runs the
protocol models with rumur, and `make synth` synthesizes and times the design
(neither runs in CI).

## Measured results

Figures from this build. Each names the make target that measured it.

| Figure | Requirement | Measured | Target |
|---|---|---|---|
| Latency, last ingress beat of an uncontended in-order packet to its first `o_out` beat | at most 40 cycles | 27 to 28 cycles (tests `latency`, `latency_deep`) | `make test` |
| Eight ports of back-to-back 60-byte frames at 37.2 Mpps each | no drop, no backpressure | no drop, output done 28 cycles after the last frame (test `line_rate`) | `make test` |
| Eight ports, 100 frames each at one beat per cycle | no drop | no drop (test `burst`) | `make test` |
| Lookup fill with the A, B and reply keys of 512 channels | all 1,536 insert | all insert; random keys fill to 1,788 to 1,851 before table full | `make test-lkp` |
| Ring interrupt by time, `IRQ_TIME` 2 us | 768 cycles | 770 to 771 cycles (test `dma`) | `make test` |
| Mutants killed by their unit tests | 30 drawn, at most 2 waived | 30 of 30 killed | `make mutants` |
| Worst setup slack at 384 MHz, ASAP7 slow corner, before placement | at least 0 ps | -231 ps (see known issues) | `make synth` |
| Protocol models, no error found | gap recovery and channel pipeline | 1,168,268 and 1,629,051 states, 22 s and 17 s on eight cores | `make model` |
| CI run in a fresh clone | aims at ten minutes | 6 min 44 s on eight cores, 34 CPU-minutes | `.ci/run` |

## Known issues

- Timing at 384 MHz is not met before placement. `make synth` (Yosys with the
  slang front end, RAM wrappers over 4,096 bits kept as macros, ASAP7 RVT slow
  corner, OpenROAD buffering of high fan-out nets with zero wire load) gives a
  worst slack of -231 ps and a total of -99 ns on 731,074 cells. A complete
  run of the flow on a design that differed only in the `dfh_csr` read path
  gave -417 ps, so single figures vary by about 200 ps. The failing paths are the output FIFO pointer
  to `o_out_tdata` through a serial buffer chain that synthesis inserts, the
  64-bit sequence arithmetic of the `dfh_out` message walk (-106 ps) and the
  64-bit range end in the `dfh_dma` admission stage (-83 ps). Every other unit
  passes, `dfh_seq` by 191 ps. Placement, routing and hold have not been run.
- The gap tracker, the reorder buffer, the recovery engine and the power
  manager are not built. Every missing range becomes a lost-range record at
  once, no request frame is sent, snapshot-line packets are dropped by line
  policy, and the power requirement (session-closed dynamic power at most 10%
  of full load, return to full throughput within 64 cycles) is not measured.
- The port arbiter admits packets in port round-robin order. Under sustained
  output overload this evens out the classes, and the minimum shares and
  priorities act only on records already admitted (test `class_share` checks
  only a loose bound).
- A channel whose descriptors disagree on the sequence width (8-byte live, 4-byte
  replies) compares an 8-byte packet that follows a 4-byte one on the next cycle
  on the low 32 bits only. No test covers mixed widths.
- `dfh_dma` tells ring restarts apart by a 2-bit generation. Four disable and
  enable cycles of one ring while its old bursts are still outstanding could
  let a stale response count for the new ring. No test covers it.
- A ring-overflow record of a channel that sends nothing more waits for a cycle
  without a first beat, so under an unbroken run of single-beat records it is
  delayed.
- The `o_out` latency of 27 to 28 cycles holds when the first message's length
  field lies in the payload's first 64 bytes and no message is trimmed. Each
  further row or trimmed message adds a cycle.
- The port FIFO's packet-queue-full drop can never happen, because the 256 rows
  run out before the 256 queue entries. The check is kept and asserted.
- The 64-bit counters' high-word latch is exercised at the top level only with
  high words of zero. The `dfh_csr` testbench covers nonzero high words.
- CI takes about 34 CPU-minutes, so on a two-core machine it runs past its
  ten-minute aim. The mutant builds take most of it.
- The gap-recovery model checks one full channel, and the second channel only
  takes and returns gap records, because two full channels pass 30 million
  states within the five-minute limit (`model/README.rst`).
- Not yet run: coverage, formal proofs, `make pnr`, the tshark check of request
  frames and the power measurement. They join once every unit is built.
