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
  channels by priority class and round robin. Its per-queue and per-record
  tables are RAMs, read a cycle ahead with the writes in flight forwarded.
- A 2 MiB reorder buffer in eight banks of 256-byte cells with per-bank free
  lists, one enqueue and one dequeue beat per cycle, written bits, and bank
  sleep.
- A recovery engine with a three-level timer wheel (one entry per gap, record
  fields in RAM, links and slot heads in flops), the line wait, exponential
  backoff, the retry limit and the gap bound; request frames built from 16
  session templates with the IPv4 and UDP lengths and checksums filled in, a
  token bucket per session, split by the maximum count. Microsecond time runs
  in a small always-clocked time base, so the engine's clock stops with no gap
  open and no deadline moves.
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
  (the gap tracker, buffer, recovery engine and DMA unit included), gates the
  per-channel flops of `dfh_gap` and `dfh_out` by group of 64 channels, and
  puts empty buffer banks to sleep, enabled by `PMU_CONTROL`. The register
  file, channel counters and port counters of `dfh_csr` are clocked only in
  cycles that can change them.
- AXI4-Lite registers with 64-bit per-channel counters in SRAM, per-port
  counters, and a C register header in `sw/dfh_regs.h`. `VERSION` reads 1.0.

## Documents

- `doc/interface.rst`: ports, record format, registers, sequencing and power management.
- `doc/architecture.rst`: units, the gap path, event slot, flow control, latency budget and memories.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `doc/verification.rst`: test plan, formal proofs and coverage.
- `model/README.rst`: the Murphi models.

## Building and testing

The tools are Verilator 5.052, Yosys 0.69 with read_slang, slang, SymbiYosys
with yices and ABC, OpenROAD, Icarus Verilog, rumur, tshark, ccache, and
Python 3 with scapy. `.ci/run` installs what is missing and runs the test
command:

```
make ci
```

`make ci` runs `lint`, `test` (every unit testbench on seed 1, each built
once, and every top-level test), `elab`, `formal` and `mutants-ci` (every
fifth row of each unit's mutant table). The targets below run outside CI,
because each takes from half an hour to several hours or needs the OpenROAD
flow.

| Target | What it runs |
|---|---|
| `make regress` | the unit testbenches on seeds 2 and 3 |
| `make mutants` | every row of the mutant table |
| `make coverage` | line, branch and cover-point coverage of all tests |
| `make model` | the Murphi protocol models with rumur |
| `make synth`, `make synth-<unit>` | synthesis and timing of the block or one unit |
| `make power` | dynamic power of the two workloads |
| `make pnr UNIT=<unit>` | layout of one unit with the stock OpenROAD flow |
| `make gls` | the netlist test of `dfh_seq` in Icarus |

## Synthesis, layout and power

`make synth-<unit>` synthesizes one unit with Yosys onto the ASAP7 RVT cells,
every module with `syn/abc.script`, and times it in OpenSTA at the slow corner
before placement with 520 ps on its data ports. `make synth` synthesizes every
unit, stitches the netlists beneath the top and times the whole block from
`syn/dfh_top.sdc`. Every RAM wrapper above 4,096 bits becomes a macro of its
own shape. `syn/macros.py` writes LEF, Liberty and simulation views of each
shape at run time, scaled from the platform's fakeregfile views as
`doc/architecture.rst` states, so RAM read and write paths are timed and the
layout places the macros. `make pnr UNIT=<unit>` runs the stock flow from
`syn/pnr/config.mk` and `syn/pnr/dfh.sdc` on one unit, or on a sub-module with
`PNR_TOP=<module>`, and `syn/pnr/report.py` reads its reports into one line.
The whole block is above the size that routes in 24 GB, so layouts are per
unit.

`make power` plays the two workloads of `doc/verification.rst` into the RTL
with `dv/power/workload.cpp`, reduces each VCD to toggle rates, annotates the
register, latch and clock-gate outputs of the synthesized netlist with them in
`syn/power.tcl` and reports OpenSTA's dynamic power. Full load is eight ports
at line rate as A and B copies on four port pairs with loss on both lines, so
gaps open, packets are held and released and retransmission requests and
replies flow, and every record goes to the stream and to a DMA ring. Session
closed is one heartbeat every 100 us on two ports. The driver fails the run if
a workload did not do what it claims. The memory macros have no power model.

## Measured results

Figures from this build. Each names the make target that measured it.

| Figure | Requirement | Measured | Target |
|---|---|---|---|
| Latency, last ingress beat of an uncontended in-order packet to its first `o_out` beat | at most 40 cycles | 28 to 29 cycles (tests `latency`, `latency_deep`) | `make test` |
| Eight ports of back-to-back 60-byte frames at 37.2 Mpps each | no drop, no backpressure | no drop, output done 29 cycles after the last frame (test `line_rate`) | `make test` |
| Eight ports at line rate with held packets, then release | no drop | no drop (test `gap_line_rate`) | `make test` |
| Return to full throughput after an idle period with every port and unit gated | within 64 cycles, no frame lost | steady latency from the first resumed beat, no frame lost (test `pmu_resume`) | `make test` |
| Reorder buffer, eight ports of one-row packets held and released at once | one beat in and one out per cycle | 1,000 beats in and 1,000 rows out per 1,000 cycles (`dfh_buf` rate case) | `make test-buf` |
| Lookup fill with the A, B and reply keys of 512 channels | all 1,536 insert | all insert | `make test-lkp` |
| 256 gap records on one deadline | every expiry within the bound | every line wait and bound within -1 to +8 us (`dfh_rcv` case `one_deadline_256`, test `gap_pool_deadline`) | `make test-rcv`, `make test` |
| Ring interrupt by time, `IRQ_TIME` 2 us | 768 cycles | 771 to 801 cycles (test `dma`) | `make test` |
| Top-level tests | every test passes | 102 of 102 pass | `make test` |
| Unit testbenches | every case passes | 11 of 11 pass on seed 1, and on seeds 2 and 3 | `make test`, `make regress` |
| Mutants killed by their unit tests | at least 90% killed, at most 5% waived | 177 drawn, 166 live: 154 killed (93%), 3 waived as equivalent, 9 survived and not yet killed (see known issues), 11 dropped because their lines are gone | `make mutants` |
| Formal proofs | every proof passes | 7 of 7: FIFOs, buffer free-list counts, cell accounting and allocation, port arbiter and gap command queue without a depth bound, timer wheel bounded to depth 14 | `make formal` |
| Line and branch coverage per unit | at least 90% of each | every unit at least 97.0% of lines and 95.4% of branches, 99.5% and 99.0% over the block, on the RTL this build started from (see known issues) | `make coverage` |
| Cells, `dfh_gap` and `dfh_rcv` | at most 150,000 each | `dfh_gap` 115,195, `dfh_rcv` 217,594 (not met) | `make synth` |
| Worst setup slack at 384 MHz, ASAP7 slow corner, before placement, unit alone with 520 ps on its ports, RAM paths timed | at least 0 ps | `dfh_dma` +186.6 ps, `dfh_buf` +73.4 ps, `dfh_seq` +58.5 ps, `dfh_out` +322.8 ps, `dfh_rx` +632.1 ps, `dfh_csr` +890.1 ps, `dfh_pmu` +957.8 ps, `dfh_lkp` +1,020.2 ps, `dfh_hdr` +1,414.2 ps; `dfh_gap` 0.0 ps and `dfh_rcv` +255.4 ps with their RAM paths not timed (see known issues) | `make synth-<unit>` |
| Whole block, synthesized and timed as one netlist | slack at least 0 ps, within 60 minutes and 20 GB | not measured: the run of this build stopped when the disk filled during the synthesis of `dfh_rcv` (see known issues) | `make synth` |
| Layout, stock OpenROAD flow, routed | every net routed, no DRC violation, no negative setup (WC) or hold (BC) slack | `dfh_pmu` passes: setup +11.3 ps (WC), hold +10.1 ps (BC), no DRC violation, 6,788 cells, 805 um2, 42% utilization. `dfh_rx` and `dfh_hdr` stopped in detailed routing, `dfh_seq` and `dfh_out` not laid out | `make pnr UNIT=<unit>` |
| Netlist of `dfh_seq` from X in Icarus, reset in mid-traffic | control outputs known after reset, outputs as in RTL | passes, 3,000 cycles compared | `make gls` |
| Dynamic power, session closed over full load, ASAP7 slow corner, memory macros not modelled | at most 10% | 5.2% (1.653 mW over 31.78 mW), with the flop-table netlists of `dfh_gap` and `dfh_rcv` (see known issues) | `make power` |
| Protocol models, no error found | gap recovery and channel pipeline | 1,168,268 and 1,629,051 states | `make model` |
| CI run in a fresh clone on two cores (`taskset -c 0,1`) | at most 45 minutes, aims at half an hour | 30 min 49 s with 102 top-level tests and 18 mutant rows, on a loaded machine; a run of this build on eight cores, with other jobs beside it, took 25 min 23 s | `.ci/run` |

## Known issues

- `dfh_rcv` is 217,594 cells against at most 150,000. Moving its record
  fields and update queue into RAM took it from 801,015 cells. A second
  attempt that builds the request frame one 16-byte beat at a time came to
  about 188,000 cells but had not passed its synthesis and whole top-level
  suite in time, so it is not in this build. Most of what remains is the
  logic around the timer wheel's link and slot-head flops, which stay in flops
  because one list operation writes several of them in a cycle.
- The power figure was measured with the earlier flop-table netlists of
  `dfh_gap` and `dfh_rcv`. In it `dfh_rcv` takes 0.72 mW of the 1.653 mW with
  the session closed, although its clock does not toggle in that window.
  `dfh_dma` stays clocked in the closed session because a ring's interrupt
  timer counts while `IRQ_COUNT` and `IRQ_TIME` are zero. The memory macros
  have no power model, and 12,700 registers take OpenSTA's default activity.
- Only `dfh_pmu` has a routed layout that passes (`make pnr UNIT=pmu`).
  `dfh_rx` (68,851 cells) reached detailed routing twice: the first attempt
  stopped in hold repair at clock-tree synthesis, which the port delays from
  a unit flop fixed, and the router of the second was killed at 10.4 GB with
  other jobs on the machine. After global routing it had +575.3 ps of setup
  and +0.04 ps of hold slack. `dfh_hdr` was stopped in detailed routing for
  time, with +1,004 ps of setup slack after global routing. `dfh_seq` and
  `dfh_out` are above the 60,000 cells that route in 24 GB and none of their
  sub-modules was laid out. No unit other than `dfh_seq` has a netlist test.
- The whole block has no slack figure. `make synth` reuses the unit
  netlists, and in this build it finished every unit up to `dfh_buf` and then
  stopped, because the disk filled during the synthesis of `dfh_rcv`. An
  earlier attempt did not finish the full ABC script on the flop-table
  versions of `dfh_gap` and `dfh_rcv`. The per-unit figures of `dfh_gap` and
  `dfh_rcv` were taken before the RAM macros had timing views, so their RAM
  read and write paths are not timed.
- Nine mutant rows survive and are neither killed nor waived (`make mutants`
  fails on them): M087 and M112 (the `dfh_seq` testbench ties the pop reports
  low), M107 (`dfh_seq`, no case reaches the high-word compare it changes),
  M128 (`dfh_out`, a command-queue stall one entry early only costs
  throughput), M136 and M146 (`dfh_gap`), M163, M166 and M167 (`dfh_rcv`,
  M166 needs a stop of two 2^24 us laps). CI runs every tenth row of each
  unit, which holds none of them.
- Coverage was last measured on the RTL this build started from, before the
  tables of `dfh_gap` and `dfh_rcv` moved into RAM and before the sequencing
  split, and it is not measured again on this build. The three model cover
  points that no test had reached are now required by the tests
  `gap_split_packet`, `gap_pool_deadline` and `gap_control_empty`.
- The release queue of `dfh_gap` has no formal proof, because its sizes are
  not yet parameters of the unit. The timer-wheel proof is bounded to depth 14
  at four records, which only just reaches the first expiry, and an unbounded
  proof did not converge within five minutes.
- A channel at line rate with minimum frames returns to direct delivery after
  a reorder with no cycle to spare (test `gap_return_direct`). Packets that
  bunch closer than 10 cycles apart cost one more held packet each time.
- The per-channel counts of `dfh_out` (about 57,000 cells) stay in flops,
  because three updates can meet in one cycle. The new RAMs of `dfh_gap` run
  on the unit clock, not on the channel-group clocks.
- A priority-class change is tested under traffic only at unit level. An
  element staged by `dfh_out` under the old class could overtake one staged
  under the new class, so a class change must follow a quiesce, as
  `doc/interface.rst` states.
- The specification does not say whether `GAPS` counts the range of a packet
  dropped for lack of a control element. The model counts it and the block
  does not, so that counter is not checked on such channels.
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
- The RAM macro views are scaled from the platform's fakeregfile views, not
  taken from a real memory compiler.
- CI on two cores is past its half-hour aim. The unit testbench builds and the
  102 top-level tests take most of it.
