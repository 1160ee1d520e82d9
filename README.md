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
cover point of the test plan), `elab`, `formal` and `mutants` (every row of
the mutant table). The six targets run side by side under the job server of
`make ci`, each with its own log and result line in `build/ci/`. The targets
below run outside CI, because each takes from half an hour to several hours or
needs the OpenROAD flow.

| Target | What it runs |
|---|---|
| `make regress` | the unit testbenches on seeds 2 and 3 |
| `make mutants-equiv` | the equivalence proofs of the mutant rows marked equivalent |
| `make mutants-m107` | the equivalence proof of M107 over the whole of `dfh_seq` |
| `make model` | the Murphi protocol models with rumur |
| `make synth`, `make synth-<unit>` | synthesis and timing of the block or one unit |
| `make power`, `make power POWER_PARTS="<groups>"`, `make power POWER_ALONE="<units>"` | dynamic power of the two workloads, of the block in one run or in parts, or of single units |
| `make pnr UNIT=<unit>` | layout of one unit, or of one sub-module with `PNR_TOP=<module>`, with the stock OpenROAD flow |
| `make gls`, `make gls-<unit>` | every unit's netlist under `dfh_top` with one top-level test in Verilator, and the whole-block netlist from X in Icarus (`make gls-reset`) |

`make mutants` copies the repository once per unit into `build/mutants/<unit>/`
and places every live row of that unit behind a selector, which the plusarg
`+mutant=<n>` sets to the row number. The unit testbench is built once, without
coverage, and runs once with no row selected on every seed that the rows use,
which must pass, then once per row. A row whose line cannot take the selector,
or whose unit does not build that way, is built in a copy of its own, as is
every row given to `scripts/mutants.py run --per-row <ids>`.
`scripts/mutants.py run <ids>` runs single rows. `MUTANT_UNITS` limits the run
to some units. The run ends with one count line for the table and fails unless
every live row is killed, proved equivalent or waived, with at most two rows
waived.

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
with `dv/power/workload.cpp`, reduces each VCD to toggle rates, annotates every
register, latch, macro output, tie cell and gated clock of the synthesized
netlist with them in `syn/power.tcl` and reports OpenSTA's dynamic power. The
run fails on a missing netlist or trace, an unparsed report line or a
register left to OpenSTA's default activity. `syn/macro_power.py` gives the
RAM macros read and write energy and leakage, scaled from the platform's
fakeregfile and fakeram views as `doc/architecture.rst` states. Full load is
eight ports at line rate as A and B copies on four port pairs with loss on
both lines, so gaps open, packets are held and released and retransmission
requests and replies flow, and every record goes to the stream and to a DMA
ring. Session closed is one heartbeat every 100 us on two ports. The driver
fails the run if a workload did not do what it claims.
OpenSTA needs more than 10 GB for the whole netlist, so
`make power POWER_PARTS="csr,lkp,pmu out rcv,hdr buf,dma gap,seq rx"`
measures it in parts of a few units each, with the other units as stubs that
drive their outputs from the trace, and adds the parts up so that every net
counts once with all its loads (`doc/verification.rst`).
`make power POWER_ALONE="<units>"` measures single units inside the block's
traces, without the glue and the nets between units.

## Measured results

Figures from this build. Each names the make target that measured it.

| Figure | Requirement | Measured | Target |
|---|---|---|---|
| Latency, last ingress beat of an uncontended in-order packet to its first `o_out` beat | at most 40 cycles | 29 to 30 cycles (tests `latency`, `latency_deep`) | `make test` |
| Eight ports of back-to-back 60-byte frames at 37.2 Mpps each | no drop, no backpressure | no drop, output done 30 cycles after the last frame (test `line_rate`) | `make test` |
| Eight ports at line rate with held packets, then release | no drop | no drop (test `gap_line_rate`) | `make test` |
| Return to full throughput after an idle period with every port and unit gated | within 64 cycles, no frame lost | steady latency from the first resumed beat (0 cycles), no frame lost (test `pmu_resume`) | `make test` |
| Reorder buffer, eight ports of one-row packets held and released at once | one beat in and one out per cycle | 1,000 beats in and 1,000 rows out per 1,000 cycles (`dfh_buf` rate case) | `make test-buf` |
| Lookup fill with the A, B and reply keys of 512 channels | all 1,536 insert | all insert | `make test-lkp` |
| 256 gap records on one deadline | every expiry within the bound | every line wait and bound within the bound (`dfh_rcv` case `one_deadline_256`, test `gap_pool_deadline`) | `make test-rcv`, `make test` |
| Ring interrupt by time, `IRQ_TIME` 2 us | 768 cycles | 771 to 801 cycles (test `dma`) | `make test` |
| Top-level tests | every test passes | 104 of 104 pass | `make test` |
| Unit testbenches | every case passes | 11 of 11 pass on seed 1. `make regress` was not run on this build. The runs of `make mutants` with no row selected passed every unit testbench on seeds 1, 2 and 3, without coverage, after the `dfh_buf` failure on seed 3 that they found was fixed | `make test`, `make regress` |
| Line and branch coverage per unit, from the runs of `make test` | at least 90% of each, every cover point of the test plan | every unit at least 99.1% of lines and 98.0% of branches, 99.7% and 99.3% over the block, all 46 cover points of the test plan hit; `rtl/gap/dfh_gap_pick.sv` is built without coverage points (see known issues) | `make coverage` |
| Mutants killed by their unit tests | every live row killed, proved equivalent or waived, at most two waived | 190 drawn, 165 live: 161 killed, 3 proved equivalent by the runner's module proof (M041, M143, M180, about 4 s each), 1 waived (M107, proved equivalent over `dfh_seq` by `make mutants-m107` but not by the runner's module proof), none survived, 25 dropped because their lines are gone. Six rows came back for rows dropped while their logic stayed: M185 for the survivor M146, M186 to M190 for the killed M016, M117, M118, M140 and M141. No row was ever redrawn or rewritten. The whole table ran on this build in 2,288 s of processor time at three jobs (`doc/verification.rst`) | `make mutants`, `make mutants-equiv`, `make mutants-m107` |
| Formal proofs | every proof passes | 9 of 9, none bounded in depth: FIFOs, buffer free-list counts, cell accounting and allocation, port arbiter, gap command queue, release queue, timer-wheel lists, timer-wheel single expiry and no expiry before the deadline | `make formal` |
| Cells, `dfh_out` and `dfh_rcv` | at most 150,000 each | `dfh_out` 195,167, not met; `dfh_rcv` 153,953, not met after two attempts (152,702 in the `make synth` run after the last change to the timer-wheel walk; 187,142 at the start of this build, before the timer-wheel lists took one write port per changed link, and 152,181 before its update port was registered) | `make synth-out`, `make synth-rcv` |
| Worst setup slack at 384 MHz, ASAP7 slow corner, before placement, 260 ps setup uncertainty, RAM paths timed | at least 0 ps | each unit alone with 520 ps on its ports: `dfh_rx` +981.5 ps (its gate enables, flops +1,019.9 ps), `dfh_lkp` +760.2 ps, `dfh_hdr` +1,154.2 ps, `dfh_gap` +152.8 ps, `dfh_out` +87.4 ps, `dfh_dma` +80.3 ps, `dfh_csr` +378.6 ps, `dfh_buf` +235.2 ps (on its RTL before the last change to its busy line), `dfh_rcv` +104.5 ps, `dfh_pmu` +724.0 ps, `dfh_seq` +21.8 ps (decision loop +142.7 ps); every clock-gate enable +981.5 ps | `make synth`, `make synth-<unit>` |
| Whole block, synthesized and timed as one netlist | slack at least 0 ps, within 60 minutes on two cores and 24 GB | not met on the last run, which predates the last change to `dfh_seq` and was not repeated: -43.8 ps worst and -354.8 ps total, only in the `dfh_seq` paths that failed alone then; every other unit and every path between units passes in place (`dfh_out` +63.0 ps lowest). 1,338,251 cells before buffering, 180,519 buffers added, 7.2 GB peak. From no netlists, 79 minutes of unit synthesis and 36 minutes of timing on eight cores at a load average of about 20; not measured on two cores | `make synth` |
| Layout, stock OpenROAD flow, routed | every net routed, no DRC violation, no negative setup (WC) or hold (BC) slack | `dfh_buf_alloc` passes: setup +681.1 ps (WC), hold +0.8 ps (BC), no DRC violation, 8,311 cells and 8 macros, 4.0 GB, 150 min. `dfh_pmu` passes on the RTL of the previous build. `dfh_hdr`, `dfh_dma_admit` and `dfh_rx` failed twice in detailed routing. No other unit or sub-module has a routed layout (see known issues) | `make pnr UNIT=<unit>` |
| Netlist of each unit under `dfh_top`, one top-level test, Verilator | every unit passes | 11 of 11 pass, each log equal line for line to that of the RTL run of its test. On the unit netlists of the `make synth` run above: `dfh_pmu` (4,031 cells, 264 s build at 0.7 GB, 38 s run), `dfh_hdr` (18,254 cells, 169 s at 0.8 GB, 31 s), `dfh_lkp` (41,581 cells, 382 s at 1.1 GB, 45 s), `dfh_csr` (51,867 cells, 338 s at 1.3 GB, 17 s), `dfh_rx` (50,805 cells per port, 919 s at 4.7 GB, 94 s), `dfh_seq` (116,899 cells, 813 s at 2.6 GB, 78 s), `dfh_gap` (114,951 cells, 894 s at 3.8 GB, 125 s), `dfh_buf` (117,626 cells, 982 s at 2.5 GB, 170 s), `dfh_dma` (118,309 cells, 752 s at 2.5 GB, 94 s), `dfh_rcv` (152,702 cells, 2,238 s at 3.3 GB, 390 s) and `dfh_out` (195,167 cells, 3,454 s at 3.9 GB, 114 s) | `make gls-<unit>` |
| Whole-block netlist from X in Icarus | control outputs known after reset and through the initialization walk | passes: 1,338,165 cells, every control output known and idle in all 1,240 cycles after reset, `STATUS` bit 0 within 1,040 cycles; build 616 s at 13.5 GB, run 844 s at 4.8 GB, on the netlist of `make synth` before the last change to `dfh_top` (see known issues) | `make gls-reset` |
| Dynamic power, session closed over full load, ASAP7 slow corner, RAM macros modelled | at most 10% | 0.19%: 0.326 mW with the session closed over 172.58 mW at full load, whole block in six parts and the glue, glue and nets between units included, 39.2% of full load in the RAM macros; leakage 17.0 mW with six of eight buffer banks asleep. Not run as one OpenSTA process (see known issues) | `make power POWER_PARTS="csr,lkp,pmu out rcv,hdr buf,dma gap,seq rx"` |
| Protocol models, no error found | gap recovery and channel pipeline | 1,168,268 and 1,629,051 states | `make model` |
| CI run in a fresh clone on two cores (`taskset -c 0,1`) | at most 45 minutes, aims at half an hour | not met after two attempts: 55 min 23 s and 6,504 s of processor time, with the whole mutant table in it and a whole-block Icarus run on other cores of the machine; every target passed (`test` 3,614 s of processor time, `mutants` 2,097 s, `formal` 369 s, `elab` 356 s, `lint` 56 s, `coverage` 6 s). The previous run, with every tenth mutant row only, took 48 min 29 s | `.ci/run` |

## Known issues

- `dfh_rcv` is 153,953 cells against at most 150,000 (`make synth-rcv`),
  after two attempts at its area (the request builder one beat at a time, the
  timer-wheel lists with one write port per changed link). The input register
  of its update port, which removed a failing path of -203.2 ps from the port
  into the intake RAMs, added 1,772 cells.
- `dfh_out` is 195,167 cells against at most 150,000 (`make synth-out`),
  after two attempts, 942 more than before the direct-busy flags took flops
  of their own. The per-channel counts of `dfh_out_track` step as
  linear feedback sequences and are applied a cycle after their update, which
  gives the group gates flop enables but is larger than the per-channel adders
  it replaced, and a version that reads the addressed counts once per update
  port was larger still, because the 512-to-1 reads cost more than the
  adders. The counts stay in flops because three updates can meet in one
  cycle.
- The whole block failed timing (`make synth`) by -43.8 ps worst and
  -354.8 ps total, only on the `dfh_seq` paths that then failed alone. Every
  path between units passed. That run predates the last change to `dfh_seq`,
  which now passes alone (`make synth-seq`), and it was not repeated. It was
  not measured on two cores, where it would take at least 70 minutes from no
  netlists.
- ABC maps without a delay target, because `syn/abc.script` sets none and
  Yosys passes its `-D` only to its built-in scripts. A target for `&nf` and
  the sizing commands was not tried.
- The power figure comes from `make power POWER_PARTS=...`, which measures
  the block in parts with stubs for the other units. `make power` on the
  whole netlist in one OpenSTA process was started three times on this build
  and stopped each time at 6.3 to 10.3 GB, before its report, to keep the
  machine's available memory above 2 GB, so the parts were not compared with
  it. 185 register outputs with no RTL name (19 in each `dfh_rx`) take the
  mean traced activity of their clock net. Data nets of high fanout, which
  have no buffers before layout, keep OpenSTA's cap of the toggle rate at
  one over the slew, so a busy one is undercounted. The RAM energies are scaled from the
  placeholder figures of the platform's fakeram and fakeregfile views. The
  figures were measured before a correction of `syn/power.tcl` that moves 160
  register bits of unpacked arrays from bit 0 of an array row to the mean of
  their array (`doc/verification.rst`). The 0.42 mW that ports 0 and 1 of
  `dfh_rx` showed alone with the session closed, against 0.032 mW in the
  block, was not analysed.
- Layouts: `dfh_buf_alloc` and `dfh_pmu` (on the RTL of the previous build)
  pass. `dfh_hdr` is listed as failed after two attempts: after global
  routing it had +1,004.2 ps of setup (WC) and +2.4 ps of hold slack, and the
  router's first pass ended with 3,912 violations at 9.7 GB. `dfh_rx` is
  listed as failed after two attempts, both stopped in detailed routing for
  memory: on an earlier build at 10.4 GB beside other jobs, and on this build
  at 16.1 GB at 20% of the router's first pass with no violation reported,
  its memory rising by about 7 GB for every 10% of the pass at four router
  threads. After global routing it had +581.1 ps of setup slack (WC), 57,492
  cells and 15,020 um² at 43% utilization. `dfh_dma_admit` is listed as
  failed after two attempts, both stopped in detailed routing (once by a
  restart of the machine, once for time with 3,810 violations at 60% of the
  router's first pass, 10.5 GB); after global routing it had +312.2 ps of
  setup slack (WC). `dfh_lkp`, `dfh_csr` and the critical sub-modules of
  `dfh_seq`, `dfh_gap`, `dfh_out` and `dfh_rcv` were not laid out. A layout
  takes from two hours up at three router threads and only one runs at a
  time.
- The whole-block runs of this build (`make synth`, `make power`, `make
  gls-reset`) and the unit netlist runs under `dfh_top` used `dfh_top` before
  its last change, which opens the gate of `dfh_buf` for two cycles after a
  bank falls asleep (eight flops, a compare and an OR in the glue). The
  top-level tests and `make ci` ran on the changed RTL.
- Netlist tests: Verilator gets the platform's sequential cells wrong on
  gated clocks, so its netlist runs take the stand-ins of `dv/gls/asap7_seq.v`. The properties
  bound into `dfh_lkp` and `dfh_gap` themselves are left out of those units'
  netlist runs. The `dfh_seq` replay in Icarus (`make gls-replay`) was not run
  on this build.
- M107 (`dfh_seq_prep`, the high-word candidate one below the view) is
  counted as waived, because `scripts/mutants.py` proves a row only against
  its own module, where the candidate really differs. `make mutants-m107`
  proves it equivalent over the whole of `dfh_seq`, with the state RAM and
  the three decisions cut and the decision proved apart, and is not part of
  `make ci` (about 190 s of processor time, with the solver Bitwuzla).
- `.ci/run` takes 55 min 23 s on two cores, against at most 45 minutes, after
  two attempts to shorten it (the targets side by side, then the case
  generation, test order and unit optimization levels). The whole mutant table
  costs about 2,100 s of processor time, 1,070 s of it in the eleven schema
  builds and 440 s in the runs of `dfh_rcv`, whose testbench runs 5 ms of
  traffic in each of its three runs with no row selected. `test` costs about 3,600 s, about
  1,500 s of it in the top-level runs and 1,150 s in the instrumented unit
  builds.
- The equivalence proofs of mutant rows run Yosys's own equivalence passes
  (`equiv_make`, `equiv_simple`, `equiv_induct` in
  `dv/mutants/equiv/equiv.tcl`) and, for M107, SymbiYosys, not the eqy or
  mcy front ends that the requirements name.
- Of the 25 dropped mutant rows, 19 were checked against the RTL only by
  their old text, which stands nowhere in this build. Whether a line of
  another form now does the job of one of them was not examined.
- The release-queue proof runs at three queues and six nodes, so a run
  moved onto a queue holds at most three elements.
- A fifth gap, or a gap that finds the record pool empty, is merged into the
  channel's last gap and the packets held behind that gap are discarded, as
  `doc/interface.rst` states (test `gap_fifth_range`). Marking the range lost
  behind the last held segment, as a range wider than `max_gap` is, would keep
  that data at the cost of a control element.
- `GAPS` is only bounded in the `overflow` and `class_share` tests, where the
  model cannot know which frames a full port FIFO dropped, and on a channel
  whose snapshot began near a line wait.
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
  The wake of `dfh_rcv` relies on `dfh_seq` sending a gap update at most three
  cycles after it takes a gap record, which `a_unit_work_clocked` checks.
- A priority-class change is tested under traffic only at unit level. An
  element staged by `dfh_out` under the old class could overtake one staged
  under the new class, so a class change must follow a quiesce, as
  `doc/interface.rst` states.
- A 4-byte last-applied sequence of a snapshot is widened against E as it
  stood two pipeline slots earlier, and an end-only snapshot packet directly
  behind a refused begin packet of its channel is dropped for room. Both are
  stated in `doc/interface.rst`. No top-level test sends a 4-byte snapshot
  across the 32-bit wrap (the `dfh_seq` testbench does).
- The port arbiter admits packets in port round-robin order. Under sustained
  output overload this evens out the classes, and the minimum shares and
  priorities act only on records already admitted.
- The `o_out` latency of 29 to 30 cycles holds when the first message's length
  field lies in the payload's first 64 bytes and no message is trimmed. Each
  further row or trimmed message adds a cycle.
- The port FIFO's packet-queue-full drop can never happen, because the 256 rows
  run out before the 256 queue entries. The check is kept and asserted.
- The gap-recovery model checks one full channel, and the second channel only
  takes and returns gap records, because two full channels pass 30 million
  states within the five-minute limit (`model/README.rst`).
- The RAM macro views are scaled from the platform's fakeregfile views, not
  taken from a real memory compiler.
- `.ci/run` on two cores needs more than 45 minutes on this build (see the
  results table). The instrumented top-level build and suite and the unit
  testbench builds take most of it.