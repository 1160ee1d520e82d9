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
  backoff, the retry limit and the gap bound; request frames built one 16-byte
  beat at a time from 16 session templates, with the IPv4 and UDP lengths and
  checksums summed in a pass ahead of the first beat, a token bucket per
  session, split by the maximum count. Microsecond time runs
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
  puts empty buffer banks to sleep, enabled by `PMU_CONTROL`. Every clock
  enable is a flop, set a cycle ahead by the blocks that feed the gated one, so
  no enable logic runs into a gate latch. The register file, channel counters
  and port counters of `dfh_csr` are clocked only in cycles that can change
  them, and a ring's interrupt timer runs only while its `IRQ_TIME` is set.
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

`make ci` runs `lint`, `test` (every unit testbench on seed 1 and every
top-level test, each testbench built once with line and user coverage and
assertions on), `coverage` (merges the counts of those same runs and fails a
unit below 90% of lines or branches, an exclusion without a reason or a missed
cover point of the test plan), `elab`, `formal` and `mutants-ci` (every tenth
row of each unit's mutant table). The targets below run outside CI, because
each takes from half an hour to several hours or needs the OpenROAD flow.

| Target | What it runs |
|---|---|
| `make regress` | the unit testbenches on seeds 2 and 3 |
| `make mutants` | every row of the mutant table |
| `make model` | the Murphi protocol models with rumur |
| `make synth`, `make synth-<unit>` | synthesis and timing of the block or one unit |
| `make power` | dynamic power of the two workloads |
| `make pnr UNIT=<unit>` | layout of one unit with the stock OpenROAD flow |
| `make gls` | the netlist test of `dfh_seq` in Icarus |

## Synthesis, layout and power

`make synth-<unit>` synthesizes one unit with Yosys onto the ASAP7 RVT cells,
every module with `syn/abc.script`, and times it in OpenSTA at the slow corner
before placement with 520 ps on its data ports. `make synth` synthesizes every
unit, two side by side while memory allows, keeps only each unit's netlist and
reports, stitches the netlists beneath the top and times the whole block.
Both time from `syn/dfh_top.sdc`, which adds 260 ps of setup uncertainty for
wires and skew and holds the static `i_test_mode` at 0. A clock gate's enable
is timed through its latch against the edge it gates, with no time borrowed.
Every RAM wrapper above 4,096 bits becomes a macro of its own shape. `syn/macros.py` writes LEF, Liberty and simulation views of each
shape at run time, scaled from the platform's fakeregfile views as
`doc/architecture.rst` states, so RAM read and write paths are timed and the
layout places the macros. `make pnr UNIT=<unit>` runs the stock flow from
`syn/pnr/config.mk` and `syn/pnr/dfh.sdc` on one unit, or on a sub-module with
`PNR_TOP=<module>`, and `syn/pnr/report.py` reads its reports into one line
with the peak memory and summed step time of the run.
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
a workload did not do what it claims. The memory macros have no power model,
and `make power` was not run on this build.

## Measured results

Figures from this build. Each names the make target that measured it.

| Figure | Requirement | Measured | Target |
|---|---|---|---|
| Latency, last ingress beat of an uncontended in-order packet to its first `o_out` beat | at most 40 cycles | 28 to 29 cycles (tests `latency`, `latency_deep`) | `make test` |
| Eight ports of back-to-back 60-byte frames at 37.2 Mpps each | no drop, no backpressure | no drop, output done 29 cycles after the last frame (test `line_rate`) | `make test` |
| Eight ports at line rate with held packets, then release | no drop | no drop (test `gap_line_rate`) | `make test` |
| Return to full throughput after an idle period with every port and unit gated | within 64 cycles, no frame lost | steady latency from the first resumed beat (0 cycles), no frame lost (test `pmu_resume`) | `make test` |
| Reorder buffer, eight ports of one-row packets held and released at once | one beat in and one out per cycle | 1,000 beats in and 1,000 rows out per 1,000 cycles (`dfh_buf` rate case) | `make test-buf` |
| Lookup fill with the A, B and reply keys of 512 channels | all 1,536 insert | all insert | `make test-lkp` |
| 256 gap records on one deadline | every expiry within the bound | every line wait and bound within the bound (`dfh_rcv` case `one_deadline_256`, test `gap_pool_deadline`) | `make test-rcv`, `make test` |
| Ring interrupt by time, `IRQ_TIME` 2 us | 768 cycles | 771 to 801 cycles (test `dma`) | `make test` |
| Top-level tests | every test passes | 102 of 102 pass | `make test` |
| Unit testbenches | every case passes | 11 of 11 pass on seed 1; `make regress` was not run on the merged RTL of this build | `make test`, `make regress` |
| Line and branch coverage per unit, from the runs of `make test` | at least 90% of each, every cover point of the test plan | every unit at least 99.1% of lines and 98.0% of branches, 99.7% and 99.2% over the block, all 46 cover points of the test plan hit; `rtl/gap/dfh_gap_pick.sv` is built without coverage points (see known issues) | `make coverage` |
| Mutants killed by their unit tests | at least 90% killed, at most 5% waived | 183 drawn, 166 live: 162 killed (97.6%), 2 waived as equivalent (1.2%), 2 survived and not killed (M107, M180, see known issues), 17 dropped because their lines are gone. Rows of changed units that were not run again on this RTL keep their earlier results (`doc/verification.rst`) | `make mutants` |
| Formal proofs | every proof passes | 8 of 8: FIFOs, buffer free-list counts, cell accounting and allocation, port arbiter and gap command queue without a depth bound, timer wheel bounded to depth 14, release queue bounded to depth 11 | `make formal` |
| Cells, `dfh_out` and `dfh_rcv` | at most 150,000 each | `dfh_out` 194,225 (not met, was 222,181); `dfh_rcv` not measured on this build (217,594 before the request builder changed, see known issues) | `make synth-out`, `make synth-rcv` |
| Worst setup slack at 384 MHz, ASAP7 slow corner, before placement, 260 ps setup uncertainty, unit alone with 520 ps on its ports, RAM paths timed | at least 0 ps | `dfh_buf` +235.2 ps, `dfh_dma` +80.3 ps, `dfh_gap` +138.6 ps, `dfh_out` +169.2 ps, `dfh_csr` +378.6 ps, `dfh_lkp` +760.2 ps, `dfh_hdr` +1,154.2 ps, `dfh_pmu` +724.0 ps, `dfh_rx` +981.5 ps (its gate enables, flops +1,019.9 ps); every clock-gate enable of `dfh_gap`, `dfh_out`, `dfh_csr` and `dfh_pmu` +981.5 ps; `dfh_seq` -244.8 ps before its decision was split into three copies and not measured since, `dfh_rcv` not measured (see known issues) | `make synth-<unit>` |
| Whole block, synthesized and timed as one netlist | slack at least 0 ps, within 60 minutes on two cores and 24 GB | not measured on this build (see known issues) | `make synth` |
| Layout, stock OpenROAD flow, routed | every net routed, no DRC violation, no negative setup (WC) or hold (BC) slack | `dfh_pmu` passes on the RTL of the previous build: setup +11.3 ps (WC), hold +10.1 ps (BC), no DRC violation, 6,788 cells. `dfh_hdr` stopped in detailed routing on both attempts; on this build it had +1,004.2 ps of setup and +2.4 ps of hold slack after global routing and 3,912 router violations after the first pass, at 9.7 GB. No other unit was laid out on this build | `make pnr UNIT=<unit>` |
| Netlist of `dfh_seq` from X in Icarus, reset in mid-traffic | control outputs known after reset, outputs as in RTL | passed on the `dfh_seq` of the previous build, 3,000 cycles compared; not run on this build | `make gls` |
| Dynamic power, session closed over full load, ASAP7 slow corner, memory macros not modelled | at most 10% | 5.2% (1.653 mW over 31.78 mW) on the netlists of an earlier build with flop tables in `dfh_gap` and `dfh_rcv`; not run on this build | `make power` |
| Protocol models, no error found | gap recovery and channel pipeline | 1,168,268 and 1,629,051 states | `make model` |
| CI run in a fresh clone on two cores (`taskset -c 0,1`) | at most 45 minutes, aims at half an hour | not measured on two cores for this build. `.ci/run` in a fresh clone passed in 31 min 49 s on eight cores with 6,357 s of user and system time, which on two cores is at least 53 minutes (see known issues) | `.ci/run` |

## Known issues

- `dfh_seq` had -244.8 ps of setup slack with the 260 ps uncertainty, on
  paths from the same-channel select of stage 3 into the decision outputs
  (`make synth-seq`). The decision is now built in three copies behind a row
  select that ends the cycle before, but that RTL has not been synthesized, so
  its slack is not known.
- `dfh_rcv` has no cell count or slack on this build. Its request builder now
  works one 16-byte beat at a time, and Yosys counts 212,117 gates before
  technology mapping against 255,296 for the previous builder, but every
  `make synth-rcv` run was stopped in ABC on a loaded machine. It is likely
  still above the 150,000-cell target. Most of what remains is the timer
  wheel's link and slot-head logic, and a rewrite of their writes as one
  decoded write per port (about half the gates) is not in this build because
  its simulation was too slow for the unit testbench.
- `dfh_out` is 194,225 cells against at most 150,000 (`make synth-out`). The
  per-channel counts of `dfh_out_track` step as linear feedback sequences and
  are applied a cycle after their update, which gives the group gates flop
  enables but is larger than the per-channel adders it replaced (60,673 cells
  against 53,995 with the hierarchy kept). A version that reads the addressed
  counts once per update port was larger still (59,374 against 55,293
  synthesized alone), because the 512-to-1 reads cost more than the adders.
  The counts stay in flops because three updates can meet in one cycle.
- The whole block has no slack figure, and the 60-minute two-core target of
  `make synth` is not measured. The per-unit syntheses of this build ran on a
  machine with a load average of 20 to 40, where one unit took up to an hour.
  `dfh_rcv` has no figure with the 260 ps uncertainty.
- ABC maps every unit with `-D 2604`, the full period, while
  `syn/dfh_top.sdc` times with 260 ps of uncertainty, so ABC can leave paths
  that fail by the uncertainty.
- Power was not measured on this build. The last figure (5.2%) used
  netlists with flop tables in `dfh_gap` and `dfh_rcv`, in which `dfh_rcv`
  took 0.72 mW of the closed-session 1.653 mW with its clock stopped, a source
  not yet found. The memory macros have no power model, so bank sleep and RAM
  accesses count as zero, and 12,700 registers took OpenSTA's default
  activity. The group gates of `dfh_gap` now stay open while a command of
  their group is in the step stage, and `dfh_buf` is clocked while `dfh_seq`
  is active, because a hold takes its first cell in the decision cycle and no
  registered output of `dfh_seq` announces it. Both raise full-load clock
  activity. `pmu_resume` now checks `dfh_buf` no longer, as
  `doc/interface.rst` states the new wake rule.
- Only `dfh_pmu` has a routed layout that passes (`make pnr UNIT=pmu`), and
  it is a layout of the previous build's `dfh_pmu`, whose enables have changed
  since. `dfh_hdr` (26,104 cells placed) reached detailed routing a second
  time: after global routing it had +1,004.2 ps of setup (WC) and +2.4 ps of
  hold slack, and the router's first pass ran for over an hour at up to 9.7 GB
  on a loaded machine and ended with 3,912 violations still to repair. It is
  listed as failed after two attempts. `dfh_rx`, `dfh_lkp`, `dfh_csr` and the
  critical sub-modules of the units above 60,000 cells were not laid out on
  this build.
- Netlist tests: only the `dfh_seq` netlist has one (`make gls`), and it was
  not run on this build. No other unit's netlist is swapped into `dfh_top`,
  and the whole-block netlist is not started from X in Icarus.
- Two mutant rows stay waived as equivalent by argument, without an eqy
  proof: M041 and M143 (casts of `listed_delta` in `dfh_gap_cmd`). eqy did not
  get past its partition step on `dfh_gap_cmd` within 15 minutes. Two rows
  survive, so `make mutants` fails: M107 (`dfh_seq`, the high-word candidate
  one below the view), because no case makes the packet one stage ahead
  resolve below its view while a packet of its channel follows, and M180
  (`dfh_seq`, the watermark cap compared with `>=`), which is equivalent by
  argument but has no proof and cannot be waived as a third row. Most rows of
  the units changed in this build were not run again on this RTL.
- The release-queue proof (`gap_rel_queue`) is bounded to depth 11 at three
  queues and six nodes with single-element appends, and the timer-wheel
  proof to depth 14 at four records. k-induction of the release queue came
  back undecided for lack of invariants over its head, count and link tables.
- `rtl/gap/dfh_gap_pick.sv` is built without coverage points, because its
  counters doubled the run time of the instrumented top-level suite. Its lines
  and branches are not measured.
- A channel at line rate with minimum frames returns to direct delivery after
  a reorder with no cycle to spare (test `gap_return_direct`). Packets that
  bunch closer than 10 cycles apart cost one more held packet each time.
- The new RAMs of `dfh_gap` run on the unit clock, not on the channel-group
  clocks.
- An expiry event to `dfh_hdr` or a beat to `dfh_dma` waits one cycle when
  that unit's clock was stopped, because every enable is set a cycle ahead.
  The wake of `dfh_rcv` relies on `dfh_seq` sending a gap update at most two
  cycles after it takes a gap record, which `a_unit_work_clocked` checks.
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
- CI on two cores is likely past its 45-minute limit. `.ci/run` of this build
  took 6,357 s of processor time (31 min 49 s on eight cores), so on two
  cores it needs at least 53 minutes. Coverage instrumentation roughly doubles
  the top-level build and adds about 14% to the top-level runs, and the
  elaboration check now takes 13 minutes on one core, 612 s of it in Yosys's
  `check`.
