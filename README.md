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
  owner each, a two-per-cycle ready queue, chain descriptors and a release
  engine. Corrected and uncorrectable errors are reported per link block in
  the record trailer and counted.
- A watermark tracker that keeps every link's time against its own base and
  closes the oldest slice once every live link of its mask has passed its
  end, with dead-link timeout, readmission at the next close and per-record
  dead masks. Window depth, forced close and run stop remain as the other
  close reasons.
- A slice table of 32 slots with up to 16 open slices, in-order dispatch,
  release, and commits armed at a named slice with epoch numbering.
- Admission control with HOLD and TRUNCATE policies, hysteresis between
  `HIGH` and `LOW`, a slot reserve, dropped waiting hits while the slot ring
  is full, and a forced close.
- Triggered mode: a 64-entry trigger queue against a trigger horizon, event
  windows that straddle slice and epoch boundaries, clipping, and a hit
  copied into every event whose window holds it. Triggered slices are held
  until no later trigger can reach them.
- Four formatter lanes building slice and event records with header,
  per-link blocks and a three-beat trailer with CRC-32, and an uplink
  scheduler that gives each record whole to the lowest idle uplink not in
  XOFF.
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
| Worst slice latency, one link silent, `LINK_TIMEOUT` 24,000 cycles (40 us) | timeout + 1 period = 1,856 ticks | 2,289 ticks, missed (known issue) | `make full-load` |
| Slices truncated, 2 uplinks, bursty sources at 60% mean load, TRUNCATE | below 1 in 100 | 0 of 1,004 | `make overload` |
| Hits lost on the same load under HOLD | 0 | 0 of 3,671,306 | `make overload` |
| Reconfiguration, 20 random commits of slice length, window, mask, uplink count and policy under full load | no hit lost, duplicated or in the wrong epoch | met (`tb_top_reconfig`) | `make test` |
| Reconfiguration over all six fields, mode included | the same | not shown, known issue (`tb_top_reconfig_modes`) | `make test` |
| Triggered readout, 512-tick slices, before 16, after 48, full load | none stated | 620,529 events per second at the offered trigger rate, 64.4% of the four uplinks' beat rate (`tb_top_trig_throughput`) | `make test` |
| Tests of `dv/tests.list` under the second simulator | every test passes | 97 of 102 pass. `tb_top_ecc` fails (known issue) and the four known-issue tests fail as they do under the default simulator | `make test SIM=verilator` |
| Mutants | every row killed or proved equivalent, at most 2 waived | 40 rows: 31 killed, 6 proved equivalent, 2 waived, 1 open (known issue) | `make mutants`, `make equiv` |

The full-load runs drive every link at one PHY word per tick. With a header
and a trailer around every 16 hits, that is 0.88 hits per link and tick, so
the hit rate and the occupancy lie below the requirements' figures, which
assume one hit per tick. At the 60% load of `make overload` the buffer peaks
at 1,725 pages and overload is never entered, so that run shows the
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
| Cells (flops) | none | 697,647 (172,370) | `make synth` |
| Cell area | none | 322,512 um² | `make synth` |
| Worst setup slack, slow corner, netlist | 0 ps or more at 1,667 ps | -98 ps | `make synth` |
| Total negative setup slack, netlist | 0 ps | -2,742 ps | `make synth` |
| Worst setup slack, slow corner, layout estimate | 0 ps or more at 1,667 ps | +39 ps | `make synth` |
| Failing path groups, netlist | 0 | 17 | `make synth` |

The paths that still fail are listed in the known issues.

## Mutants

`dv/mutants/mutants.tsv` holds one-line faults drawn across the units by
`dv/mutants/mutants.py`, with the old text, the new text and the test that
must catch each. They are deliberate test bugs, each applied only to a copy
of the RTL under `build/mutants`. Rows 1 to 32 were drawn with the first
units, and the watermark tracker, admission control and the trigger matcher
added four each (rows 33 to 44). A row leaves the table only when its line
is gone from the RTL (rows 2, 3, 4 and 13). Of the nine rows that
survive their tests, rows 17, 22, 25, 39, 40 and 43 are proved equivalent
by `make equiv`, rows 14 and 16 are waived with their reasons in the table,
and row 20 is open (see the known issues). How the proofs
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
  With `LINK_TIMEOUT` at 24,000 cycles (40 us) the worst slice leaves 2,289
  ticks after its final tick against a target of 1,856 (`make full-load`,
  `tb_top_full_load_silent_t24k`). A full 256-tick slice takes 3.0 periods
  to send on one 10.24 Gb/s uplink, so no design that keeps whole-slice
  emission can leave a slice that waited the whole timeout within one more
  period. The clause is met at 8,000 ticks. The short CI version of the run
  is listed as a known issue for the same reason.
- Synthesis misses the 600 MHz clock on the netlist at the slow corner
  (`make synth`). The layout estimate meets it, but these path groups fail
  on the netlist, each with its worst slack. The slacks move by up to about
  200 ps from one RTL change to the next, because synthesis trades spare
  time for area over the whole design, so groups that pass in one run can
  fail in the next. The page assembly, monitor and receiver buffer groups
  pass after their per-link state, counter adds and buffer counts were
  pipelined.
  - Trigger matcher: the relative time of a trigger
    (`rel_high_borrow_d1`, -98 ps, `rel_high_d1`, -15 ps).
  - Local time: the time load (`local_time_q`, -85 ps) and the trigger time
    (`trig_time_s3`, -61 ps).
  - Validation: the shift-and-add products (`window_pages_q` and
    `headroom_q`, -66 ps, `acc_q`, -57 ps, `remain_q`, -30 ps).
  - Router: the granted item (`item_s1`, -65 ps).
  - Formatter lanes: the event window bounds (`u_pairs.bound_hi_q`, -44 ps,
    `u_pairs.bound_lo_q`, -35 ps), the record hit count
    (`rec_hit_items_q`, -34 ps) and the filter mask
    (`u_filter.keep_mask_q`, -31 ps).
  - Slice table: the emitted epoch (`u_latency.emitted_epoch_q`, -42 ps)
    and the trigger hold bound (`u_events.hold_low_p1`, -34 ps).
  - Receivers: the incremented frame time (`frame_high_inc_q`, -32 ps), a
    40-bit increment from one register to the next.
  - Buffer manager: the free count (`u_free.free_q`, -21 ps).
- After every uplink has been in XOFF for 3,000 ticks with 16-tick slices,
  overload clears while the window still lags the links by about 2,200
  ticks. The window catches up by window-depth closes at about 40 cycles a
  slice, and hits the front ends send in the meantime overflow the receiver
  buffers. They are counted in SNAP_OVERFLOWS but their slices are not
  flagged, which breaks the rule that a waiting hit is never lost
  (`tb_top_adm_dr4_hold` and `tb_top_adm_dr4_truncate`, listed as known
  issues).
- Under HOLD, the sustained overload of review case R-3 is stopped by hold,
  but one forced close still happens and makes 1,587 of about 446,000 hits
  stale (`tb_top_adm_r3_hold`, which allows it). The specification allows a
  forced close under either policy. Whether HOLD should be lossless there is
  open.
- A forced close can follow another at once when overload comes from the
  slot ring alone and the closed slices hold no pages, closing open slices
  one at a time until a slot frees.
- The formatter's event walk reads one page per read latency of the buffer
  (about five cycles) rather than the one page per cycle that review case
  DR-11 budgets for. Under full load with many triggers the queue of 64
  pending triggers stays full and triggers overflow (350 of 901 in
  `tb_top_reconfig_modes`). The throughput figure above is at the offered
  trigger rate, not the block's limit.
- The reconfiguration target over all six staged fields is not shown.
  `tb_top_reconfig_modes` applies 20 commits (11 of them triggered) under
  full load, and its event IDs and trigger counters agree with the model,
  but in a TRUNCATE epoch with two uplinks the events back up, the held
  triggered slices fill the buffer and are truncated, and the test has no
  admission model to tell when that is allowed. It is listed as a known
  issue. `tb_top_reconfig` shows the target for the five streaming fields.
- The event model checks H7 of an event record as zero and allows flag 1
  rather than predicting both from the covered slices' close reasons.
- The chain descriptor RAM holds no error code, so an error in a chain
  descriptor is not detected. Control item bits 26 and 27 are always zero.
- A slice record's link block announces its hit count before the pages are
  read, so an uncorrectable page descriptor found later is reported by pad
  items in the rest of the block, the link's bit in T2 and record flag 7.
- The top-level scoreboard cannot tell which frames a receiver dropped, so
  receiver overflow is checked exactly only in the receiver's own testbench.
- `make overload` at 60% mean load never enters overload (peak 1,725
  pages), so it meets the truncation target without exercising admission
  control. The admission tests in the CI list do exercise it.
- Mutant row 20 (the reset value of the page assembly's close-walk slot)
  survives its test and has no proof. Its proof passes the base case to
  depth 3, but the induction step does not finish in 20 minutes. Rows 14
  and 16 use the two waivers without a full proof, with their reasons in
  the table.
- `tb_buffer_mgr` waits a fixed 20 cycles for error events, and its
  splice-and-chase race case is hit only a few times per seed.
- `tb_top_ecc` fails under Verilator (`make test SIM=verilator`): the hit
  of slice 302 that carries an injected single-bit error is missing from its
  record. It passes under the default simulator. Whether the test's RAM
  probe or the design is at fault has not been found yet.
- CI runs only the primitive tests under Verilator. The whole list there
  needs 72 builds, 40 of them of the full top level, and about 8,950 s of
  CPU time (about 19 minutes on 8 idle cores), which is over the CI budget.
- Line and branch coverage, formal proofs and place and route targets are
  not built yet.
