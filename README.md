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
             (close forecast)    |    ^   |            ^           (4 SRAM banks)
                                 |    |   |      timing stream          |
                                 |    |   +--> admission --> fe_hold    |
                                 v    |                                 v
  4 x AXI4-Stream <-- uplink scheduler <-- formatter lanes (4) <-- page reads,
                                                                   chain-final reports
                      APB4 (pclk) --> bridge --> configuration, monitor --> irq
```

The interface, with every port, format and register, is in
[doc/interface.rst](doc/interface.rst). The design is described in
[doc/microarchitecture.rst](doc/microarchitecture.rst), the design review
table is in [doc/design_review.rst](doc/design_review.rst), the test plan is
in [doc/test_plan.rst](doc/test_plan.rst), and the layout flow and its
results are in [doc/signoff.rst](doc/signoff.rst). Software uses the
register header [include/bw_tsb_regs.h](include/bw_tsb_regs.h).

## Features

These work in this release and are covered by the tests named in
`dv/tests.list`, apart from the known issues at the end.

- Link receivers with frame lock, header, hit, trailer and idle decoding,
  CRC-16 and hit-count checks, frames held uncommitted until their trailer
  checks, 48-bit timestamp extension against local time, plausibility and
  regression checks, idles as time markers, and per-link counters. Each
  receiver takes its link's newest time at its input from good idles and
  good trailers, for the dead-link timeout.
- A hit router that takes two items per cycle from different links, forms
  window offsets with before and beyond flags in a stage of its own, and
  places or drops each hit as stale, masked, truncated or pre-run. Its
  back-pressure from page assembly is registered through a credit-counted
  output buffer. A hit older than its link's newest slice is stale, so a
  front end that resends after a lock loss can never reopen a finished
  chain. A hit beyond the window is judged by the mask its own slice will
  open with, including an armed commit's mask.
- Page assembly into one 16-hit staging page per link, and a buffer manager
  with 8,192 pages in four SECDED-protected banks, linked free lists with one
  owner each, a two-per-cycle ready queue, SECDED-protected chain
  descriptors and a release engine. Each chain is reported final once its
  descriptor write lands. A START with no run going gives every page back,
  including pages stranded by an uncorrectable chain descriptor.
- A watermark tracker that keeps every link's time against its own base and
  closes the oldest slice once every live link of its mask has passed its
  end, and a pipelined forecast of the next slice's close. A link is dead
  once its age, counted in cycles from its own newest time, reaches
  `LINK_TIMEOUT` and it has sent no word for 1,024 cycles, so a silent link
  is declared dead at the same delay after its last time whatever its lag,
  while a link that keeps sending is never declared dead. Readmission
  follows at the next close, and every record carries its dead mask. Window
  depth, forced close and run stop remain as the other close reasons.
- Early dispatch of streaming slices: a slice whose close is forecast within
  its own emission time is handed to an uplink while it is still open, the
  blocks of links whose chains are final leave while it waits, and the
  trailer follows the close. Records are in format 3, with blocks in an
  order the lane chooses among the chains already final, and the links with
  a block and the links dead at close in the trailer. Early dispatch stops
  only while a triggered slice older than the candidate is in the table, so
  streaming slices before a switch to triggered mode keep their latency.
- A slice table of 32 slots with up to 16 open slices, in-order dispatch,
  release, and commits armed at a named slice with epoch numbering.
  Validation refuses a commit that adds a link too close to its target
  (code 11), so hold always reaches that link's front end in time.
- Admission control with HOLD and TRUNCATE policies, hysteresis between
  `HIGH` and `LOW`, a slot reserve, and overload held until the window has
  caught up with the links after a stall. A held link stays held while its
  receiver buffer holds more than 12 entries, so the buffer can take a front
  end's largest burst when hold falls. A link that a commit adds back asks
  for the window to slide like any other waiting link.
- Triggered mode: a 64-entry trigger queue against a trigger horizon, event
  windows that straddle slice and epoch boundaries, clipping, and a hit
  copied into every event whose window holds it. Triggered slices are held
  until no later trigger can reach them. The outcome of a trigger that meets
  a full queue in the cycle an entry frees is specified and tested.
- Four formatter lanes building slice and event records with header,
  per-link blocks and a four-beat trailer with CRC-32, each walking up to
  eight page chains at once, and an uplink scheduler that gives each record
  whole to the lowest idle uplink not in XOFF.
- APB4 registers with shadow sets validated by the checks of the
  specification, run start and stop, status, per-link counter snapshots,
  dead and held links, admission and trigger counters, an occupancy
  histogram, worst latency, ECC counters and eleven interrupt causes.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Hits lost at full load, 4 uplinks, 256-tick slices, 302 slices | 0 | 0 of 1,624,005 with every link live, and 0 in each of the eight runs | `make full-load` |
| Hit rate at full load | 1.6 hits per cycle (one hit per link and tick) | 1.409 hits per cycle, links at 0.99 PHY words per tick | `make full-load` |
| Peak buffer occupancy at full load | below 75% | 22.6% (1,854 pages) with every link live, at most 30.6% (2,510 pages) over the eight runs | `make full-load` |
| Worst slice latency, every link live, `LINK_TIMEOUT` 120,000 and 24,000 cycles | window + 4 periods = 3,072 ticks | 1,795 ticks in both (2,321 before early dispatch) | `make full-load` |
| Worst slice latency, one link silent from the start, `LINK_TIMEOUT` 120,000 cycles (8,000 ticks) | timeout + 1 period = 8,256 ticks | 1,989 ticks | `make full-load` |
| The same at `LINK_TIMEOUT` 24,000 cycles (40 us) | timeout + 1 period = 1,856 ticks | 1,770 ticks (2,290 before early dispatch) | `make full-load` |
| Worst slice latency, one link falling silent in mid-run with its lag drawn like the others', 120,000 and 24,000 cycles | 8,256 and 1,856 ticks | 1,942 and 1,834 ticks | `make full-load` |
| Worst slice latency, the silent link at the largest lag and every other link 30 to 40 us behind, 120,000 cycles | 8,256 ticks | 3,050 ticks, met, but two slices pass the specification's own bound (known issue) | `make full-load` |
| The same at 24,000 cycles | 1,856 ticks | 3,028 ticks, missed (known issue, review case CT-2) | `make full-load` |
| Records started before their slice closed, every link live | none stated | 296 of 302 | `make full-load` |
| Slices truncated, 2 uplinks, bursty sources at 60% mean load, TRUNCATE | below 1 in 100 | 0 of 1,004 | `make overload` |
| Hits lost on the same load under HOLD | 0 | 0 of 3,684,502 | `make overload` |
| Reconfiguration, 20 random commits of slice length, window, mask, uplink count and policy under full load | no hit lost, duplicated or in the wrong epoch | met (`tb_top_reconfig`) | `make test` |
| Reconfiguration over all six fields, mode included, with the schedule drawn from the seed before the run | the same | met at seeds 2 and 3, seed 1 fails (known issue) | `make test` |
| Tests of `dv/tests.list` | every test passes | 126 of 128 pass. `tb_top_full_load_lagging_t24k_short` and `tb_top_reconfig_modes` fail and are listed as known issues | `make test` |
| Line and branch coverage of `rtl/`, the CI selection of `dv/coverage/tests.list` under Verilator | 90% each | lines 1,135 of 1,164 points (97.5%), branches 1,369 of 1,384 (98.9%), exclusions with reasons in `dv/coverage/exclusions.tsv` | `make coverage` |
| Test plan cover points | every point hit or listed with a reason | 72 of 90 hit, the other 18 listed with reasons in `dv/coverage/unreached.tsv` | `make coverage` |
| Formal proofs | each proof passes | 6 of 6: page conservation and closure despite a dead link proved by k-induction, slice order checked to depth 10, and their three cover runs | `make formal` |
| Mutants | every row killed or proved equivalent, at most 2 waived | 68 rows: 52 killed, 8 proved equivalent, 2 waived, 6 surviving rows listed as known issues | `make mutants`, `make equiv` |

The full-load runs drive every link at one PHY word per tick, 40 us of skew
between the links. With a header and a trailer around every 16 hits, that is
0.88 hits per link and tick, so the hit rate and the occupancy lie below the
requirements' figures, which assume one hit per tick. Latency is counted from
a slice's final tick to the tick of its record's last beat. The lagging run
puts the silent link at the largest lag and every other link 30 to 40 us
behind, which is the case the specification's latency bounds describe: a
link's timeout starts only at its last word, so no dispatch rule can bring
those slices within the timeout plus one period.

### Synthesis

`make synth` synthesizes the whole `bw_tsb_top` for ASAP7 at the slow
corner (RVT cells, SS libraries) against the 600 MHz clock of
`syn/bw_tsb_top.sdc`. The page banks and the chain descriptor RAM are
mapped to the PDK's `fakeram7_2048x39` and `fakeram7_256x32` macros through
`bw_ram_1p`, and the macros are timed from their Liberty models. The netlist
slack is timed with ideal clocks, wire loads by fan-out and no buffering.
The layout estimate times the same netlist with the buffers, clock tree and
wires that place and route are expected to add. Neither is a sign-off
figure, and both move by up to about 200 ps from one run to the next,
because synthesis relaxes the whole clock when one path misses by far.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Cells (flops) | none | 820,975 (205,232) | `make synth` |
| Cell area | none | 342,226 um² | `make synth` |
| Worst setup slack, slow corner, netlist | 0 ps or more at 1,667 ps | -208.0 ps | `make synth` |
| Total negative setup slack, netlist | 0 ps | -12,878 ps | `make synth` |
| Worst setup slack, slow corner, layout estimate | 0 ps or more at 1,667 ps | -2 ps | `make synth` |
| Failing path groups, netlist | 0 | 12 | `make synth` |

The paths that still fail are listed in the known issues.

### Layout of units

`make pnr` synthesizes, places and routes one unit at a time at full size
on ASAP7 at 1,667 ps, times it at the slow (WC) and fast (BC) corners, checks
the reports and proves the routed netlist equal to its RTL (`make lec`). The
units laid out so far are those whose RTL did not change in this release.
The others join once their RTL settles and meets the clock in `make synth`.
`doc/signoff.rst` gives the flow, the port budgets and what was not run.

| Unit | Cells after layout | Cell area (um²) | Utilization | Setup WC / BC (ps) | Hold WC / BC (ps) | DRC | Equivalence |
|---|---|---|---|---|---|---|---|
| `bw_timebase` | 1,384 | 172.0 | 60.8% | 103.8 / 533.8 | 25.3 / 14.7 | 0 | proved |
| `bw_apb_bridge` | 851 | 104.9 | 61.9% | 667.4 / 751.1 | 10.3 / 7.4 | 0 | proved |
| `bw_admission` | 588 | 57.3 | 78.8% | 557.6 / 707.4 | 13.4 / 12.1 | 0 | proved |
| `bw_trigger_matcher` | 21,491 | 2,948.4 | 57.5% | 86.1 / 300.4 | 55.1 / 19.1 | 0 | proved |
| `bw_monitor` | 47,818 | 7,296.0 | 57.1% | 113.3 / 589.3 | 53.9 / 19.8 | 0 | proved |

Every net of these units is routed. `make gls` runs the synthesized
netlist of the whole top in the simulator. A short streaming run across a
commit matches the reference model (10 records, 1,112 hits,
`tb_gls_stream`), and a reset from an unknown state leaves every control
output known (`tb_gls_reset`).

## Mutants

`dv/mutants/mutants.tsv` holds one-line faults drawn across the units by
`dv/mutants/mutants.py`, with the old text, the new text and the test that
must catch each. They are deliberate test bugs, each applied only to a copy
of the RTL under `build/mutants`. Rows 1 to 56 were drawn with the units as
they were built. Rows 57 to 74 were drawn only from lines changed by early
dispatch, the router, the configuration, the buffer manager and the
receivers (`mutants.py draw --changed-since`). A row leaves the table only
when its line is gone from the RTL (rows 2, 3, 4, 13 and 32), and rows whose
line moved follow it, into another file where the router was split. Rows
14 and 16 use the two waivers, with their reasons in the table. Rows 17,
20, 22, 25, 39, 40, 43 and 53 are proved equivalent by `make equiv`. Rows
59, 61, 62, 64, 66 and 70 survive their tests and are listed as known
issues until each has a test or a proof. How the proofs work is described
in [dv/mutants/equiv/README.rst](dv/mutants/equiv/README.rst).

## Running the checks

You need Verilator 5.052, slang, Verible, SymbiYosys with Yosys and its
solvers, plus the simulator, synthesis, place-and-route and equivalence
tools listed in [tools/README.rst](tools/README.rst), which also says which
tool runs each step.

| Command | Result |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the design, then on the design with its checkers. Waivers are in `lint/verilator.vlt`, each with its reason. |
| `make elab` | Synthesis lint of `bw_tsb_top`. Latches, combinational loops and undriven or multiply driven nets fail. |
| `make test` | Every test in `dv/tests.list`, in parallel, with the default simulator. This is the test command. |
| `make test SIM=verilator` | The same list under Verilator, with the C++ compiled at `-O1` on four jobs per build (`VERILATOR_CXX_OPT`, `VERILATOR_BUILD_JOBS`). |
| `make test-verilator-units` | The primitive tests under Verilator. |
| `make test TESTS=regex` | Only the tests whose names match. |
| `make full-load` | The eight 300-slice full-load runs of `dv/tests/full_load.list`: all links live, one link silent from the start, one falling silent in mid-run and one silent at the largest lag, each at link timeouts of 120,000 cycles and 26,524 cycles, the smallest the specification allows for 40 us of skew. |
| `make trig-rate` | The triggered-mode run of `dv/tests/trig_rate.list` that measures the highest trigger rate the block takes at full load before its queue overflows. |
| `make overload` | The two 1,000-slice overload runs of `dv/tests/overload.list`, under TRUNCATE and HOLD. |
| `make mutants` | Each row of `dv/mutants/mutants.tsv` applied to a copy of the RTL and run against its test. |
| `make equiv` | The equivalence proofs of the surviving mutants that have one. |
| `make formal` | The SymbiYosys proofs of page conservation, slice order and closure despite a dead link, with their cover runs (see [dv/formal/README.rst](dv/formal/README.rst)). |
| `make coverage` | Line, branch and cover-point coverage under Verilator over the tests of `dv/coverage/tests.list`, against the 90% targets and the list of unreached points (see [dv/coverage/README.rst](dv/coverage/README.rst)). |
| `make synth` | Synthesis of `bw_tsb_top` at the slow corner of ASAP7 into `build/synth/`. It prints cells, area, worst setup slack and the failing paths by module. `FLOW_HOME` must name the OpenROAD-flow-scripts folder that holds the ASAP7 platform. |
| `make pnr`, `make pnr UNIT=name` | Unit synthesis, layout, report check and equivalence proof of the units in `PNR_UNITS` (see [doc/signoff.rst](doc/signoff.rst)). |
| `make lec UNIT=name` | The equivalence proof alone, on an earlier layout. |
| `make gls` | The gate-level tests of `dv/gls/tests.list` on the netlist of `make synth`. |

The runner first compiles one build for each file list, top and set of
random-init build options, so tests that differ only in their seed or
random-init module share a build, and runs the tests of each build as soon
as it is ready. It prints a line as each build and test starts and
finishes, and ends with `N passed, N failed`. Builds are in
`build/test/build/` and the logs of each test in `build/test/<name>/`. A
build is stopped after `BUILD_TIMEOUT` seconds (1,800) and a run after
`TEST_TIMEOUT` seconds (600), and either counts as a failure. A test passes
only when the simulator exits 0 and the last `TEST` line of its log is
`TEST PASSED: <name>`. A line of `dv/tests.list` reads
`name file-list top seed`, optionally followed by `random-init=MODULE`,
which starts that module from random register values, and then by
`known-issue reason`. A known-issue test is still run, and its failure is
reported on its own line without failing the run. CI runs `.ci/run`, which
runs lint, elab, the tests, the primitive tests under Verilator, the
mutants, the equivalence proofs, the formal proofs and the coverage step,
and ends with one `N passed, N failed` line over all of them. `make pnr`,
`make lec`, `make gls`, `make synth`, `make full-load`, `make overload` and
`make trig-rate` run outside CI.

## Known issues

- With the silent link at the largest lag and every other link 30 to 40 us
  behind, slices leave up to 3,028 ticks after their final tick at
  `LINK_TIMEOUT` 24,000 cycles, against 1,856 (`make full-load`,
  `tb_top_full_load_lagging_t24k` and its short CI version). A link's
  timeout starts only at its last word, which lags its time by up to 40 us,
  and about six slices wait for the same close while only four uplinks can
  carry them early. The specification's latency bounds give this
  arithmetic (review case CT-2).
- In the same case at 120,000 cycles the requirement's clause is met (3,050
  ticks against 8,256), but slices 177 and 178 end 1,930 and 5,648 cycles
  past the specification's own bound (`tb_top_full_load_lagging`). All four
  uplinks were then held by early records of slices waiting for their own
  depth closes, and the bound counts only slices that wait for the same
  close. The bound's text needs to cover uplinks held by earlier closes.
- Synthesis misses the 600 MHz clock at the slow corner (`make synth`): -208
  ps on the netlist, -2 ps on the layout estimate, 12 failing groups. The
  worst are the slice table's record load from the dispatch ID, which early
  dispatch added (`u_slots.rec_q`, -208 ps, and `slot_readers_q`, -109 ps),
  and the watermark tracker's window flags (`far_ahead_s1`, `far_behind_s1`
  and `beyond_s1`, about -100 ps each). The router's granted item
  (`item_s1`, -66 ps), a bank's descriptor decode (-45 ps), a lane's read
  request (-13 ps) and the free count (`u_free.free_q`, -12 ps) follow.
- Under HOLD, after a long stall in which a held link's receiver filled with
  idles, overload and hold can clear while that receiver still holds about
  40 items, which the router drains at one per 12 cycles. A front end that
  then sends a whole frame at one word per cycle overflows the receiver and
  loses the frame. This was found in a Verilator run of an earlier
  `tb_top_reconfig_modes` schedule (a hit of link 1 in slice 65706). No
  directed test repeats it yet, and the fix needs the receiver's fill level
  in the hold decision.
- `tb_top_reconfig_modes` at seed 1 fails: events 130 to 135 carry the
  windows the model gives to events 131 to 136, so the block and the model
  disagree on which trigger the full 64-entry queue dropped (906 triggers
  overflow in that run). The cause is not found.
- Under Verilator with line coverage, `tb_top_core_reset_triggers` counts 843
  hits on link 4 against the 804 its mirror decoded after the reset, and
  `tb_top_reconfig_modes` at seed 2 counts 24,391 hits on link 11 against
  24,525 sent. Both pass under the default simulator and are left out of the
  coverage selection. Neither is diagnosed.
- Early dispatch is held while any triggered slice or armed triggered set is
  in the table, because an early record keeps its lane until its slice
  closes and held lanes could keep the event records that free triggered
  slices from leaving. This comes from reasoning, not from a failing test.
- The emission time of the dispatch forecast counts only the pages a slice
  holds so far, so with a slow link a record can start late. In the silent
  runs at 120,000 cycles, 25 records end up to 1,893 cycles past the
  specification's silent-link bound, which is printed there but not judged.
  The requirement's clause is met with margin in those runs.
- That blocks sent before a late truncation stay whole is checked only by
  the scoreboard's self-test and a lane assertion. In
  `tb_top_adm_late_truncate` no block has left when the buffer runs out.
- The reference model does not apply the stale rule for hits older than
  their link's newest slice. `tb_top_replay` applies it through a hook of
  its own. The environment's hold check ignores the links of an armed
  commit, so `tb_top_readmit_hold` and `tb_top_readmit_truncate` turn it
  off, and `tb_top_readmit_hold` also passes on the design before the mask
  rule. The triggered environment still allows masked hits of a link that a
  commit adds back.
- If every link of the current mask is dead, a link that a commit adds back
  waits beyond the window without asking for a slide, so the window may not
  move and its receiver may overflow. This is found by reasoning only.
- The triggered-mode checks allow truncations where admission control could
  have made them but never require one, the event model allows H7 and flag
  1 rather than predicting them, and the page bound of the triggered runs is
  loose.
- The receiver buffers are 40 entries of 68 bits in flops on 24 links, about
  23% of the gates. Rebuilding the time after the buffer would change the
  specified overflow rule, so the item is not narrowed.
- Mutant rows 59, 61, 62, 64, 66 and 70 survive their tests and have no
  test or proof yet.
- The slice-order proof is bounded at depth 10, and the rising-ID checks of
  the uplinks would fail falsely after a lane idles for 2^31 slices.
- 18 of the 90 cover points are not reached by the CI selection, each listed
  with its reason in `dv/coverage/unreached.tsv`. Cover points for early
  dispatch meeting each close reason are not built, and
  `tb_top_commit_refusals` is not in the selection.
- The whole list of `dv/tests.list` was not run under Verilator in this
  release. CI runs the primitive tests and the coverage selection there.
- A lane walking an event reads 0.25 to 0.40 pages per cycle
  (`tb_formatter`), not the one page per cycle that review case DR-11
  budgets for, and the highest trigger rate the block sustains at full load
  is not measured.
- Only five units are laid out. The others wait until their RTL meets the
  clock. The unit constraints have no clock uncertainty, and the smallest
  hold margin is 7.4 ps.
- `make overload` at 60% mean load never enters overload, so the admission
  tests carry the overload checks.
- In `tb_top_adm_dr4_truncate` the fullest receiver buffer peaks at 38 of
  its 40 entries while the window catches up after a long XOFF.
- The top-level scoreboard cannot tell which frames a receiver dropped, so
  receiver overflow is checked exactly only in the receiver's own testbench.
- Verilator counts a line point per block of statements rather than per
  source line, so the line figure of `make coverage` is coarser than its
  name suggests.
