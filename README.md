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
- A recovery engine with a three-level timer wheel (one entry per gap), the
  line wait, exponential backoff, the retry limit and the gap bound; request
  frames built from 16 session templates with the IPv4 and UDP lengths and
  checksums filled in, a token bucket per session, split by the maximum count.
- Snapshot recovery: after a gap's line wait the channel takes the next
  snapshot whose last-applied sequence lies at or above its frontier, delivers
  the snapshot messages flagged, covers the range up to the last-applied
  sequence with one snapshot-covered lost range, and releases the held live
  packets from there.
- Output of one record per message with lost-range and session-start records,
  four priority classes with minimum shares and per-class release staging,
  and destinations stream, ring or both.
- DMA into 16 host rings with 64 bursts outstanding, producer write-back,
  per-channel lost-range records for a full ring, and interrupt moderation by
  count and time.
- A power manager that stops the clocks of idle ports and central units
  (the gap tracker and buffer included), gates the per-channel flops of
  `dfh_gap` and `dfh_out` by group of 64 channels, and puts empty buffer banks
  to sleep, enabled by `PMU_CONTROL`.
- AXI4-Lite registers with 64-bit per-channel counters in SRAM, per-port
  counters, and a C register header in `sw/dfh_regs.h`.

## Documents

- `doc/interface.rst`: ports, record format, registers, sequencing and power management.
- `doc/architecture.rst`: units, the gap path, event slot, flow control, latency budget and memories.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `doc/verification.rst`: test plan, formal proofs and coverage.
- `model/README.rst`: the Murphi models.

## Building and testing

The tools are Verilator 5.052, Yosys 0.69 with read_slang, slang, SymbiYosys
with yices and ABC, OpenROAD, rumur, tshark, and Python 3 with scapy.
`.ci/run` installs what is missing and runs the test command:

```
make ci
```

`make ci` runs `lint`, `test`, `elab`, `formal` and `mutants`. Outside CI,
`make model` runs the protocol models with rumur, `make coverage` measures line,
branch and cover-point coverage, `make synth` synthesizes and times the design,
and `make power` measures the dynamic power of two workloads.

## Synthesis and power

`make synth` synthesizes each unit on its own, synthesizes the top with the
units as black boxes, stitches the unit netlists beneath it and times the whole
netlist from `syn/dfh_top.sdc`. A unit netlist is reused while its elaborated
RTL and the flow files are unchanged. Modules above 300,000 cells before
mapping (`dfh_gap` and `dfh_rcv`, whose flop tables end in wide read
multiplexers) are mapped by `syn/abc_large.script` without SAT sweeping,
choices or gate sizing. RAM wrappers above 4,096 bits become macros. Two arrays
above that size outside the wrappers (a 6,000-bit one in `dfh_buf_deq` and the
four-write 11,552-bit update queue of `dfh_rcv_intake`) are synthesized as
flops.

`make power` simulates two workloads with the Verilator driver in
`dv/power/workload.cpp` and reduces each VCD to toggles per cycle and time high
per bit. `syn/power.tcl` annotates the input ports, the register and latch
outputs (found by their RTL names) and every clock-gate output, and OpenSTA
propagates the activity through the logic. The full-load workload sends
back-to-back packets of 1 to 16 messages for 64 channels on all eight ports,
as A and B copies on four port pairs, to the stream. The closed-session workload sends a heartbeat every 100 us on two
ports. Not annotated are 13,552 of 334,591 registers (registers inside small RAM
wrappers, the row register of each port FIFO, and a few renamed registers). They
take their activity from OpenSTA's default. The memory macros have no power
model and count as zero. The full-load workload neither holds, recovers nor
writes to a DMA ring, so `dfh_buf`, `dfh_rcv` and `dfh_dma` stay gated in it
as in the closed session.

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
| Top-level tests | every test passes | 84 of 84 pass | `make test` |
| Mutants killed by their unit tests | 30 drawn, at most 2 waived | 46 drawn, 40 killed, 2 waived as equivalent, 4 dropped because their lines are gone | `make mutants` |
| Formal proofs: FIFOs, buffer free-list counts, buffer cell accounting, port arbiter | every proof passes | 5 of 5 proved without a depth bound | `make formal` |
| Line and branch coverage of the RTL, top-level suite and unit testbenches | at least 90% of each | 98.5% of lines and 98.4% of branches over the block, every unit above 93% of lines and 96% of branches (one run, see known issues) | `make coverage` |
| Worst setup slack at 384 MHz, ASAP7 slow corner, before placement, unit alone with 520 ps on its ports | at least 0 ps | `dfh_seq` +58.5 ps, `dfh_buf` +73.4 ps, `dfh_dma` +197 ps, `dfh_out` +354.7 ps, `dfh_rx` +561.7 ps, `dfh_pmu` +957.8 ps, `dfh_csr` +1,008.9 ps, `dfh_lkp` +1,020.2 ps, `dfh_hdr` +1,414.2 ps; `dfh_gap`, `dfh_rcv` and the whole block not timed | `make synth-<unit>` |
| Cells after synthesis, whole block | none | 2.84 million (`dfh_gap` 948,163 and `dfh_rcv` 801,015 with the lighter mapping) | `make synth` |
| Dynamic power, session closed (a heartbeat every 100 us on two ports) over full load, ASAP7 slow corner, memory macros not modelled | at most 10% | 17.6% (5.37 mW over 30.47 mW), not met | `make power` |
| Protocol models, no error found | gap recovery and channel pipeline | 1,168,268 and 1,629,051 states | `make model` |
| CI run in a fresh clone | aims at half an hour | 34 min 33 s on eight cores, with a power run beside it | `.ci/run` |

## Known issues

- A channel at line rate with minimum frames returns to direct delivery after
  a reorder with no cycle to spare (test `gap_return_direct`). Packets that
  bunch closer than 10 cycles apart cost one more held packet each time.
- The per-channel counts of `dfh_out` and the per-queue and per-record tables
  of `dfh_gap` are flops (about 57,000 and 60,000 cells), not RAMs. They are
  clock-gated by channel group.
- The power requirement is not met: `make power` gives 17.6% (5.37 mW with
  the session closed over 30.47 mW at full load) against at most 10%. Of the
  closed-session figure, `dfh_csr`, which is always clocked, takes 3.83 mW,
  `dfh_rcv` 0.72 mW (clocked in both workloads at about the same power),
  `dfh_seq` 0.20 mW and `dfh_pmu` 0.16 mW, and every port but the two with
  heartbeats stays gated. The run used the unit netlists of this build before
  the last `dfh_seq` merge, the timer-wheel change and the `dfh_dma` busy
  logic. The full-load workload leaves `dfh_buf`, `dfh_rcv` and `dfh_dma`
  without work, and the memory macros have no power model.
- Timing at 384 MHz is measured per unit before placement (ASAP7 slow
  corner, unit alone with 520 ps on its ports). `dfh_gap` and `dfh_rcv` at
  full size and the whole block have no slack figure. Their synthesis with
  the full ABC script did not finish in 45 to 50 minutes, so `make synth` maps
  them with a lighter script without gate sizing, and the whole-block timing
  run needs about 9 GB more memory than was free beside the power runs. The
  timer wheel of `dfh_rcv` was timed alone at 64 gap records instead of 256
  (+283.9 ps), and its record lookups grow with the record count. The
  `dfh_dma` figure predates its exact busy logic, whose compare across the 16
  rings feeds the clock-gate enable. RAM read paths are not timed in any
  unit, because the macros are empty shells in synthesis.
- A 4-byte last-applied sequence of a snapshot is widened against E as it
  stood two pipeline slots earlier, and an end-only snapshot packet directly
  behind a refused begin packet of its channel is dropped for room. Both are
  stated in `doc/interface.rst`. No top-level test sends a 4-byte snapshot
  across the 32-bit wrap (the `dfh_seq` testbench does).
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
- Coverage does not run in CI. `make coverage` took about two hours on two
  cores (the instrumented top-level build alone 39 minutes), against the
  half-hour aim of CI. Its one run, in the measured results, was taken while
  `dfh_gap`, `dfh_buf`, `dfh_seq`, `dfh_out`, `dfh_rcv` and `dfh_pmu` changed
  between the top-level and the unit builds, so their figures mix two
  versions. Three cover points of the model were not reached (`gap_split`,
  `split_no_record`, `control_pool_empty`).
- `make formal` proves the FIFOs, the buffer's cell accounting and the port
  arbiter. The release queue of `dfh_gap`, the timer wheel of `dfh_rcv` and
  cell exclusivity in `dfh_buf` are not proved, because their sizes come only
  from `dfh_pkg` and a small-size proof needs size parameters on those units.
- CI takes about 35 minutes on eight cores, past its half-hour aim. The builds
  of eleven unit testbenches, 84 top-level tests and 42 mutant builds take most
  of it.
- A recovery session's token bucket gains no token while `dfh_rcv` is gated,
  so after a long idle stretch requests wait for new tokens (test
  `pmu_idle_tokens`, listed in `dv/known_failures.txt`).
- Not yet run: `make pnr`.
