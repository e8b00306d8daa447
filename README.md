# Birdwing-TSB

Birdwing-TSB is a 24-link streaming time-slice builder for the data
concentrator of a hybrid pixel tracker. It takes hits from 24 front-end
links at 1.28 Gb/s each, sorts them into time-slices of a programmed number
of 40 MHz ticks inside a 512 KiB shared page buffer, and sends each slice,
or in triggered mode each event, whole on one of two or four 64-bit
AXI4-Stream uplinks. The core runs on one 600 MHz clock. Run control is
over APB4.

```
 24 x PHY --> link receivers --> hit router (2 items/cycle) --> page assembly
                  |                   ^   |                           |
                  v                   |   v                           v
             watermark -------> slice table <--- trigger matcher   buffer manager
                                 |    ^   |            ^           (4 SRAM banks)
                                 |    |   |      timing stream          |
                                 |    |   +--> admission --> fe_hold    |
                                 v    |                                 v
  4 x AXI4-Stream <-- uplink scheduler <-- formatter lanes (4) <-- page reads
                      APB4 (pclk) --> bridge --> configuration, monitor --> irq
```

The interface, with every port, format and register, is in
[doc/interface.rst](doc/interface.rst). The design is described in
[doc/microarchitecture.rst](doc/microarchitecture.rst), the design review
table is in [doc/design_review.rst](doc/design_review.rst), and the test
plan is in [doc/test_plan.rst](doc/test_plan.rst). Software uses the
register header [include/bw_tsb_regs.h](include/bw_tsb_regs.h).

## Features

These work in this release and are covered by the tests named in
`dv/tests.list`, apart from the known issues at the end.

- Link receivers with frame lock, header, hit, trailer and idle decoding,
  CRC-16 and hit-count checks, frames held uncommitted until their trailer
  checks, 48-bit timestamp extension against local time, plausibility and
  regression checks, idles as time markers, and per-link counters.
- A hit router that takes two items per cycle from different links, forms
  window offsets with before and beyond flags in a stage of its own, and
  places or drops each hit as stale, masked, truncated or pre-run.
- Page assembly into one 16-hit staging page per link, and a buffer manager
  with 8,192 pages in four SECDED-protected banks, linked free lists with one
  owner each, a two-per-cycle ready queue, SECDED-protected chain
  descriptors and a release engine. Corrected and uncorrectable errors are
  reported per link block in the record trailer and counted.
- A watermark tracker that keeps every link's time against its own base and
  closes the oldest slice once every live link of its mask has passed its
  end, with dead-link timeout, readmission at the next close and per-record
  dead masks. Window depth, forced close and run stop remain as the other
  close reasons.
- A slice table of 32 slots with up to 16 open slices, in-order dispatch,
  release, and commits armed at a named slice with epoch numbering.
- Admission control with HOLD and TRUNCATE policies, hysteresis between
  `HIGH` and `LOW`, a slot reserve, and overload held until the window has
  caught up with the links after a stall. Under TRUNCATE, hits that wait
  beyond a full window or a busy slot are dropped and counted. Under HOLD,
  links past the oldest open slice, links that wait and links of an armed
  commit are held. A forced close needs the pages at or above `LOW`.
- Triggered mode: a 64-entry trigger queue against a trigger horizon, event
  windows that straddle slice and epoch boundaries, clipping, and a hit
  copied into every event whose window holds it. Triggered slices are held
  until no later trigger can reach them.
- Four formatter lanes building slice and event records with header,
  per-link blocks and a three-beat trailer with CRC-32, each walking up to
  eight page chains at once, and an uplink scheduler that gives each record
  whole to the lowest idle uplink not in XOFF.
- APB4 registers with shadow sets validated by the checks of the
  specification, run start and stop, status, per-link counter snapshots,
  dead and held links, admission and trigger counters, an occupancy
  histogram, worst latency, ECC counters and eleven interrupt causes.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Hits lost at full load, 4 uplinks, 256-tick slices, 302 slices | 0 | 0 of 1,624,008 | `make full-load` |
| Hit rate at full load | 1.6 hits per cycle (one hit per link and tick) | 1.409 hits per cycle, links at 0.99 PHY words per tick | `make full-load` |
| Peak buffer occupancy at full load | below 75% | 31.7% (2,595 pages) | `make full-load` |
| Worst slice latency, all links live | window + 4 periods = 3,072 ticks | 2,321 ticks | `make full-load` |
| Worst slice latency, one link silent, `LINK_TIMEOUT` 120,000 cycles (8,000 ticks) | timeout + 1 period = 8,256 ticks | 2,566 ticks | `make full-load` |
| Worst slice latency, one link silent, `LINK_TIMEOUT` 24,000 cycles (40 us) | timeout + 1 period = 1,856 ticks | 2,290 ticks, missed (known issue) | `make full-load` |
| Slices truncated, 2 uplinks, bursty sources at 60% mean load, TRUNCATE | below 1 in 100 | 0 of 1,004 | `make overload` |
| Hits lost on the same load under HOLD | 0 | 0 of 3,688,329 | `make overload` |
| Reconfiguration, 20 random commits of slice length, window, mask, uplink count and policy under full load | no hit lost, duplicated or in the wrong epoch | met (`tb_top_reconfig`) | `make test` |
| Reconfiguration over all six fields, mode included, at three seeds | the same | met (`tb_top_reconfig_modes`, `_seed2`, `_seed3`) | `make test` |
| Triggered readout, 512-tick slices, before 16, after 48, full load | none stated | 586,599 events per second at the offered trigger rate, 62.7% of the four uplinks' beat rate (`tb_top_trig_throughput`) | `make test` |
| Page reads per cycle of a lane walking an event, read latency 4 | 1 (review case DR-11) | 0.25 to 0.40 over the five seeds of `tb_formatter`, missed (known issue) | `make test` |
| Tests of `dv/tests.list` under the second simulator | every test passes | 109 of 111 pass. `tb_top_reconfig_modes` fails (known issue) and the DR-9 known-issue test fails as it does under the default simulator | `make test SIM=verilator` |
| Line and branch coverage of `rtl/`, the 64 tests of `dv/coverage/tests.list` under Verilator | 90% each | lines 969 of 970 (99.9%), branches 1,153 of 1,158 (99.6%), exclusions with reasons in `dv/coverage/exclusions.tsv` | `make coverage` |
| Mutants | every row killed or proved equivalent, at most 2 waived | 50 rows: 40 killed, 7 proved equivalent, 2 waived, 1 open (known issue) | `make mutants`, `make equiv` |

The full-load runs drive every link at one PHY word per tick. With a header
and a trailer around every 16 hits, that is 0.88 hits per link and tick, so
the hit rate and the occupancy lie below the requirements' figures, which
assume one hit per tick. At the 60% load of `make overload` the buffer peaks
at 1,660 pages and overload is never entered, so that run shows the
truncation target met but does not exercise admission control. The
admission tests in `dv/tests.list` do.

### Synthesis

`make synth` synthesizes the whole `bw_tsb_top` for ASAP7 at the slow
corner (RVT cells, SS libraries) against the 600 MHz clock of
`syn/bw_tsb_top.sdc`. The page banks and the chain descriptor RAM are
mapped to the PDK's `fakeram7_2048x39` and `fakeram7_256x32` macros through
`bw_ram_1p`, and the macros are timed from their Liberty models. The netlist
slack is timed with ideal clocks, wire loads by fan-out and no buffering,
so nets that drive many macro pins or wide enables are timed unbuffered.
The layout estimate times the same netlist with the buffers, clock tree and
wires that place and route are expected to add. Neither is a sign-off
figure.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Cells (flops) | none | 767,236 (191,508) | `make synth` |
| Cell area | none | 333,350 um² | `make synth` |
| Worst setup slack, slow corner, netlist | 0 ps or more at 1,667 ps | -119 ps | `make synth` |
| Total negative setup slack, netlist | 0 ps | -21,982 ps | `make synth` |
| Worst setup slack, slow corner, layout estimate | 0 ps or more at 1,667 ps | -1 ps | `make synth` |
| Failing path groups, netlist | 0 | 14 | `make synth` |

The paths that still fail are listed in the known issues.

## Mutants

`dv/mutants/mutants.tsv` holds one-line faults drawn across the units by
`dv/mutants/mutants.py`, with the old text, the new text and the test that
must catch each. They are deliberate test bugs, each applied only to a copy
of the RTL under `build/mutants`. Rows 1 to 32 were drawn with the first
units, and the watermark tracker, admission control and the trigger matcher
added four each (rows 33 to 44). Later draws added four rows for admission
control (45 to 48), four for the chain walker (50 to 53) and three for the
chain descriptor code (54 to 56). A row leaves the table only when its line
is gone from the RTL (rows 2, 3, 4, 13 and 32). Of the ten rows that
survive their tests, rows 17, 22, 25, 39, 40, 43 and 53 are proved
equivalent by `make equiv`, rows 14 and 16 are waived with their reasons
in the table, and row 20 is open (see the known issues). How the proofs
work is described in [dv/mutants/equiv/README.rst](dv/mutants/equiv/README.rst).

## Running the checks

You need Verilator 5.052, slang and Verible, plus the simulator and
synthesis tool listed in [tools/README.rst](tools/README.rst), which also
says which tool runs each step.

| Command | Result |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the design, then on the design with its checkers. Waivers are in `lint/verilator.vlt`, each with its reason. |
| `make elab` | Synthesis lint of `bw_tsb_top`. Latches, combinational loops and undriven or multiply driven nets fail. |
| `make test` | Every test in `dv/tests.list`, in parallel, with the default simulator. This is the test command. |
| `make test SIM=verilator` | The same list under Verilator, with the C++ compiled at `-O1` on four jobs per build (`VERILATOR_CXX_OPT`, `VERILATOR_BUILD_JOBS`). |
| `make test-verilator-units` | The primitive tests under Verilator. |
| `make test TESTS=regex` | Only the tests whose names match. |
| `make full-load` | The four 300-slice full-load runs of `dv/tests/full_load.list`, all links live and one link silent, at link timeouts of 120,000 and 24,000 cycles. |
| `make overload` | The two 1,000-slice overload runs of `dv/tests/overload.list`, under TRUNCATE and HOLD. |
| `make mutants` | Each row of `dv/mutants/mutants.tsv` applied to a copy of the RTL and run against its test. |
| `make equiv` | The equivalence proofs of the surviving mutants that have one. |
| `make coverage` | Line and branch coverage of the RTL under Verilator over the tests of `dv/coverage/tests.list`, reported per module against the 90% target (see [dv/coverage/README.rst](dv/coverage/README.rst)). |
| `make synth` | Synthesis of `bw_tsb_top` at the slow corner of ASAP7 into `build/synth/`. It prints cells, area, worst setup slack and the failing paths by module, and fails if synthesis or a report fails. `FLOW_HOME` must name the OpenROAD-flow-scripts folder that holds the ASAP7 platform. |

The runner first compiles one build for each file list, top and set of
random-init build options, so tests that differ only in their seed or
random-init module share a build, and runs the tests of each build as soon
as it is ready. It prints a line as each build and test starts and finishes, and ends with
`N passed, N failed`. Builds are in `build/test/build/` and the logs of each
test in `build/test/<name>/`. A build is stopped after `BUILD_TIMEOUT`
seconds (1,800) and a run after `TEST_TIMEOUT` seconds (600), and either
counts as a failure. A test passes only when the simulator exits 0 and the last `TEST` line of its log is
`TEST PASSED: <name>`. A line of `dv/tests.list` reads
`name file-list top seed`, optionally followed by `random-init=MODULE`,
which starts that module from random register values, and then by
`known-issue reason`. A known-issue test is still run, and its failure is
reported on its own line without failing the run. CI runs `.ci/run`, which
runs lint, elab, the tests, the primitive tests under Verilator, the mutants
and the equivalence proofs, and ends with one `N passed, N failed` line over
all of them.

## Known issues

- The silent-link latency clause is missed at the smallest link timeout.
  With `LINK_TIMEOUT` at 24,000 cycles (40 us) the worst slice leaves 2,290
  ticks after its final tick against a target of 1,856 (`make full-load`,
  `tb_top_full_load_silent_t24k`). A full 256-tick slice takes 3.0 periods
  to send on one 10.24 Gb/s uplink, so no design that keeps whole-slice
  emission can leave a slice that waited the whole timeout within one more
  period. The clause is met at 8,000 ticks. The short CI version of the run
  is listed as a known issue for the same reason.
- Synthesis misses the 600 MHz clock at the slow corner (`make synth`), on
  the netlist by 119 ps and on the layout estimate by 1 ps. The slacks move
  by up to about 200 ps from one RTL change to the next, because synthesis
  trades spare time for area over the whole design, so groups that pass in
  one run can fail in the next. These groups fail, each with its worst
  slack:
  - Router: the watermark and pair times and the granted item
    (`wm_time_q` and `pair_time_q`, -119 ps, `item_s1`, -114 ps, 35 logic
    levels from `item_s2`), and the monitor and pair valids (-30 and
    -24 ps). The grant still depends on the page assembly stall through
    the arbiter request.
  - Formatter lanes: the record hit count (`rec_hit_items_q`, -97 ps), the
    chain walker's chase state (`u_walk.chase_q`, -80 ps), the read tag
    queue (`u_walk.u_tags.mem`, -40 ps), the read request (`fmt_bm_req`,
    -43 ps), the walker's output page (`out_info_q` and `out_data_q`,
    -10 ps) and the event window bound (`u_pairs.bound_hi_q`, -11 ps).
  - Buffer manager: the lost page count (`u_free.lost_q`, -30 ps).
  - Configuration: the commit target snapshot (`snap_target_q`, -6 ps).
- A lane walking an event reads 0.25 to 0.40 pages per cycle
  (`tb_formatter`), not the one page per cycle that review case DR-11
  budgets for. The walker follows up to eight chains at once, up from one,
  which doubled the rate, but the oldest chain's pages before the window
  must still be read one after another, and later chains stop at their
  first kept page to keep the page slots free. Under full load with many
  triggers the queue of 64 pending triggers fills and triggers overflow
  (584 in `tb_top_reconfig_modes_seed3`). The throughput figure above is at
  the offered trigger rate, not the block's limit.
- A commit accepted less than 80 ticks before the slice ahead of its target
  opens can still lose hits of a link that the commit adds to the mask,
  because hold reaches that link's front end too late. The specification
  states this limit.
- A link that a commit adds back to the mask can have hits that belong to
  the new epoch counted as MASKED while the window lags behind it, because
  the next slice to open still leaves the link out. The specification
  allows it, but it sits badly with the reconfiguration target.
- The pages of a chain whose chain descriptor is uncorrectable when the
  slice is released stay counted in PAGES_USED until a core reset, because
  their count cannot be trusted. Repeated errors of this kind can hold
  admission control in overload.
- A slice record's link block announces its hit count before the pages are
  read, so an uncorrectable page descriptor found later is reported by pad
  items in the rest of the block, the link's bit in T2 and record flag 7.
- The top-level scoreboard cannot tell which frames a receiver dropped, so
  receiver overflow is checked exactly only in the receiver's own testbench.
- The triggered-mode checks allow a truncation only where admission control
  could have made it, but never require one, and their page bound is loose
  (8,864 pages against a measured peak of 7,164 in one run).
- `make overload` at 60% mean load never enters overload (peak 1,660
  pages), so it meets the truncation target without exercising admission
  control. The admission tests in the CI list do exercise it.
- Mutant row 20 (the reset value of the page assembly's close-walk slot)
  survives its test and has no proof. Its proof passes the base case to
  depth 3, but the induction step does not finish in 20 minutes. Rows 14
  and 16 use the two waivers without a full proof, with their reasons in
  the table.
- `bw_hit_router.sv` holds about 680 lines of logic, above the 600-line
  guide, and should be split.
- `tb_top_reconfig_modes` (seed 1) fails under Verilator
  (`make test SIM=verilator`): the hit at tick 16 of link 1 in slice 65706,
  in a streaming HOLD epoch with 128-tick slices, is missing from its
  record. The second simulator draws a different random commit schedule
  from the same seed, so this run is not the one that passes under the
  default simulator. The cause has not been found yet.
- CI runs only the primitive tests under Verilator. The whole list there
  needs about 9,000 s of CPU time, which is over the CI budget.
- Verilator counts a line point per block of statements rather than per
  source line, so the line figure of `make coverage` is coarser than its
  name suggests. The testbench has no cover properties or covergroups yet,
  so the test plan's cover points are not measured. The coverage run takes
  about 99 CPU-minutes and is not part of CI.
- Formal proofs and place and route targets are not built yet.
