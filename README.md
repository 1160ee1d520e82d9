# Drabant-FH

Drabant-FH is a market-data feed handler IP block in SystemVerilog. It takes
eight 25GbE MAC client streams, maps each UDP multicast packet to one of 512
channels and its line (A, B, retransmission, snapshot), keeps every channel's
messages in sequence order through gaps, reordering and recovery, and delivers
each message once, behind a 32-byte record, to a 512-bit AXI4-Stream and to 16
host DMA rings. One 384 MHz clock drives the whole block.

```
 i_rx[0..7] --> dfh_rx x8 --summary--> dfh_lkp --> dfh_hdr --> dfh_seq ----> dfh_gap
 (128-bit AXIS)   |    ^                (arbiter,   (tables,     |   |  \      | release
                  |    +----------- decisions ---------------------+   |   \     v engine
                  |                      cuckoo)    ^ events         |    +--> dfh_buf
                  |                                 +---- dfh_rcv <--+          |
                  +-------- held rows ----------------------------------------->|
                  +-------- delivered rows --------> dfh_out <-- entries, release rows
                                                      |     |
                                   o_out (512-bit AXIS) <-+     +--> dfh_dma --> AXI4 master
 AXI4-Lite --> dfh_csr (registers, counters)       dfh_rcv --> o_req    dfh_pmu (clock gates)
```

## Features in this build

- Eight ports: Ethernet with up to two VLAN tags, IPv4 with options, UDP,
  header and UDP checksums, FCS flag, fragment and length checks, each drop
  counted per port and cause. Packets are timestamped from the PTP time input
  and held in a 16 KiB store-and-forward FIFO per port behind an always-clocked
  input stage.
- Lookup of (source, group, UDP port, ingress port) to channel and line in a
  two-way cuckoo table (512 buckets of two entries per way) with an eight-entry
  stash, and hardware insert and delete under traffic.
- A framing descriptor table (64 entries): 32- or 64-bit sequence at any offset
  in either byte order, per-packet or per-message numbering, count and length
  fields, heartbeat recognition, session ID.
- Sequencing of one packet per cycle across 512 channels with forwarding for
  same-channel packets on consecutive cycles: first-arrival, A-primary with
  staleness failover and single-line arbitration, duplicate drop, message-level
  trimming, up to four open gaps per channel from a pool of 256 gap records,
  holds inside and above gaps, per-channel quotas and a global watermark,
  control elements for queued lost ranges and session starts, 32-bit sequence
  widening, session change with restart or halt policy, quiesce and reset of
  one channel while the others run.
- A gap tracker with per-channel release queues (two-lock, in a node pool of
  their own) and held segments between gaps, and a release engine that picks
  channels by priority class and round robin.
- A 2 MiB reorder buffer in eight banks of 256-byte cells with per-bank free
  lists, one enqueue and one dequeue beat per cycle, written bits, and bank
  sleep.
- A recovery engine with a two-level timer wheel (one entry per gap), the
  line wait, exponential backoff, the retry limit and the gap bound; request
  frames built from 16 session templates with the IPv4 and UDP lengths and
  checksums filled in, a token bucket per session, split by the maximum count.
- Output of one record per message with lost-range and session-start records,
  four priority classes with minimum shares and per-class release staging,
  and destinations stream, ring or both.
- DMA into 16 host rings with 64 bursts outstanding, producer write-back,
  per-channel lost-range records for a full ring, and interrupt moderation by
  count and time.
- A power manager that stops the clocks of idle ports and central units and
  puts empty buffer banks to sleep, enabled by `PMU_CONTROL`.
- AXI4-Lite registers with 64-bit per-channel counters in SRAM, per-port
  counters, and a C register header in `sw/dfh_regs.h`.

Snapshot recovery is not in this build: snapshot-line packets are dropped by
line policy, so a channel in snapshot mode ends its gaps at their bound.

## Documents

- `doc/interface.rst`: ports, record format, registers, sequencing and power management.
- `doc/architecture.rst`: units, the gap path, event slot, flow control, latency budget and memories.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `doc/verification.rst`: test plan.
- `model/README.rst`: the Murphi models.

## Building and testing

The tools are Verilator 5.052, Yosys 0.69 with read_slang, slang, OpenROAD,
rumur, tshark, and Python 3 with scapy. `.ci/run` installs what is missing and
runs the test command:

```
make ci
```

`make ci` runs `lint`, `test`, `elab` and `mutants`. `make model` runs the
protocol models with rumur, `make synth` synthesizes and times the design, and
`make power` measures the dynamic power of two workloads (none of the three
runs in CI).

## Measured results

Figures from this build. Each names the make target that measured it.

| Figure | Requirement | Measured | Target |
|---|---|---|---|
| Latency, last ingress beat of an uncontended in-order packet to its first `o_out` beat | at most 40 cycles | 28 to 29 cycles (tests `latency`, `latency_deep`) | `make test` |
| Eight ports of back-to-back 60-byte frames at 37.2 Mpps each | no drop, no backpressure | no drop, output done 29 cycles after the last frame (test `line_rate`) | `make test` |
| Eight ports at line rate with held packets, then release | no drop | no drop (test `gap_line_rate`) | `make test` |
| Reorder buffer, eight ports of one-row packets held and released at once | one beat in and one out per cycle | 1,000 beats in and 1,000 rows out per 1,000 cycles (`dfh_buf` rate case) | `make test-buf` |
| Lookup fill with the A, B and reply keys of 512 channels | all 1,536 insert | all insert | `make test-lkp` |
| Ring interrupt by time, `IRQ_TIME` 2 us | 768 cycles | 771 to 772 cycles (test `dma`) | `make test` |
| Top-level tests | every test passes | 71 of 75 pass, 4 listed in `dv/known_failures.txt` | `make test` |
| Mutants killed by their unit tests | 30 drawn, at most 2 waived | 46 drawn, 41 killed, 2 waived as equivalent, 3 dropped because their lines are gone | `make mutants` |
| Worst setup slack at 384 MHz, ASAP7 slow corner, before placement, unit alone with 520 ps on its ports | at least 0 ps | `dfh_seq` -1,687 ps, `dfh_dma` +197 ps, `dfh_out` +386 ps | `make synth-seq`, `make synth-dma`, `make synth-out` |
| Protocol models, no error found | gap recovery and channel pipeline | 1,168,268 and 1,629,051 states | `make model` |
| CI run in a fresh clone | aims at ten minutes | 24 min 55 s on eight cores | `.ci/run` |

## Known issues

- Snapshot recovery is not built. Snapshot-line packets are dropped by line
  policy, and the tests `gap_snapshot_bounds`, `gap_snapshot_end`,
  `cx_snapshot_recheck` and the snapshot channel of `gap_recovery_modes` fail.
- A channel at line rate with minimum frames returns to direct delivery after
  a reorder with no cycle to spare (test `gap_return_direct`). Packets that
  bunch closer than 10 cycles apart cost one more held packet each time.
- `dfh_gap` and `dfh_buf` stay clocked at all times, and the channel-group
  clock enables gate nothing because the channel state is one RAM. The power
  requirement (session-closed dynamic power at most 10% of full load) has not
  been measured on this build with `make power`.
- The per-channel counts of `dfh_out` and the per-queue and per-record tables
  of `dfh_gap` are flops (about 57,000 and 60,000 cells), not RAMs.
- Timing at 384 MHz is not met in `dfh_seq` (`make synth-seq`, one attempt).
  The output stage turns up to six range ends into counts and sums the lost
  count in one cycle (-1,687 ps), and the decision cycle takes about 3.6 ns
  from the compare results to the offer takes, because it still compares the
  high words of a 4-byte packet's widened sequence against the gap bounds, H
  and E, which the architecture wants one stage earlier (review finding DR-11).
  `make synth` of the whole block was stopped after 50 minutes in Yosys, so no
  whole-block figure exists for this build, and `dfh_gap`, `dfh_buf`,
  `dfh_rcv` and `dfh_pmu` have not been timed.
- The port arbiter admits packets in port round-robin order. Under sustained
  output overload this evens out the classes, and the minimum shares and
  priorities act only on records already admitted.
- The `o_out` latency of 28 to 29 cycles holds when the first message's length
  field lies in the payload's first 64 bytes and no message is trimmed. Each
  further row or trimmed message adds a cycle.
- The port FIFO's packet-queue-full drop can never happen, because the 256 rows
  run out before the 256 queue entries. The check is kept and asserted.
- The gap-recovery model checks one full channel, and the second channel only
  takes and returns gap records, because two full channels pass 30 million
  states within the five-minute limit (`model/README.rst`).
- CI takes about 25 minutes on eight cores, past its ten-minute aim. The
  builds of eleven unit testbenches, 75 top-level tests and 46 mutant builds
  take most of it.
- Not yet run: coverage, formal proofs and `make pnr`.
