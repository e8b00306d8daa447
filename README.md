# Birdwing-TSB

Birdwing-TSB is a 24-link streaming time-slice builder for the data
concentrator of a hybrid pixel tracker. It takes hits from 24 front-end
links at 1.28 Gb/s each, sorts them into time-slices of a programmed number
of 40 MHz ticks inside a 512 KiB shared page buffer, and sends each slice
whole on one of two or four 64-bit AXI4-Stream uplinks. The core runs on
one 600 MHz clock. Run control is over APB4.

```
 24 x PHY --> link receivers --> hit router (2 items/cycle) --> page assembly --+
                  |                  ^   |                                      |
             local time              |   v                                      v
                  ^            slice table <------ flush done ------ buffer manager
 timing stream ---+              |   |   +----- release ----------->  (4 SRAM banks)
                                 v   |                                          |
 4 x AXI4-Stream <-- uplink scheduler <-- formatter lanes (4) <-- page reads ---+
                       APB4 (pclk) --> bridge --> configuration, monitor --> irq
```

The interface, with every port, format and register, is in
[doc/interface.rst](doc/interface.rst). The design is described in
[doc/microarchitecture.rst](doc/microarchitecture.rst), and the design
review table is in [doc/design_review.rst](doc/design_review.rst). Software
uses the register header [include/bw_tsb_regs.h](include/bw_tsb_regs.h).

## Features

These work in this release and are covered by the tests named in
`dv/tests.list`.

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
  engine.
- A slice table of 32 slots with up to 16 open slices, closure by window
  depth and by run stop, in-order dispatch, release, and commits armed at a
  named slice with epoch numbering.
- Four formatter lanes building header, per-link blocks and trailer with
  CRC-32, and an uplink scheduler that gives each record whole to the lowest
  idle uplink not in XOFF.
- APB4 registers with shadow sets validated by the six checks of the
  specification, run start and stop, status, per-link counter snapshots, an
  occupancy histogram, worst latency, ECC counters and interrupts.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Hits lost at full load, 4 uplinks, 256-tick slices, 300 slices | 0 | 0 | `make full-load` |
| Peak buffer occupancy at full load | below 75% | 33.5% (2,741 pages) | `make full-load` |
| Worst slice latency, all links live | window + 4 periods = 3,072 ticks | 2,555 ticks | `make full-load` |
| Worst slice latency, one link silent | link timeout + 1 period = 8,256 ticks | 2,515 ticks (no timeout close in this release) | `make full-load` |
| Slices truncated, 2 uplinks, bursty sources at 60% mean load, 1,000 slices | below 1 in 100 | 0 of 1,003 (peak 1,916 pages), measured before admission control is merged | `make overload` |
| Mutants killed | 30, at most 2 waived | 24 killed, 3 proved equivalent, 2 waived, 1 open | `make mutants`, `make equiv` |

The full-load run drives every link at about 0.97 PHY words per tick,
close to the one word per tick the link carries. With a header and trailer
around every 16 hits that is about 0.84 hits per tick, so the measured occupancy lies below the specification's
estimate of about 47%, which assumes one hit per tick.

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
| Cells (flops) | none | 672,212 (163,973) | `make synth` |
| Cell area | none | 318,196 um² | `make synth` |
| Worst setup slack, slow corner, netlist | 0 ps or more at 1,667 ps | -247 ps | `make synth` |
| Total negative setup slack, netlist | 0 ps | -1,512,959 ps | `make synth` |
| Worst setup slack, slow corner, layout estimate | 0 ps or more at 1,667 ps | +45 ps | `make synth` |
| Failing path groups | 0 | 26 | `make synth` |

The paths that still fail are listed in the known issues.

## Mutants

`dv/mutants/mutants.tsv` holds 30 one-line faults drawn across the units,
with the old text, the new text and the test that must catch each. They are
deliberate test bugs, each applied only to a copy of the RTL under
`build/mutants`. Of the six that survive their tests, rows 17, 22 and 25 are
proved equivalent by `make equiv` (row 25 gives the same validation result,
at most one cycle earlier, and validation latency is not specified). Rows
14 and 16 are waived with their reasons in the table. Row 20 is open, see
the known issues. How the proofs work is described in
[dv/mutants/equiv/README.rst](dv/mutants/equiv/README.rst).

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
| `make full-load` | The two 300-slice full-load runs of `dv/tests/full_load.list`. |
| `make overload` | The two 1,000-slice overload runs of `dv/tests/overload.list`, under TRUNCATE and HOLD. |
| `make mutants` | Each row of `dv/mutants/mutants.tsv` applied to a copy of the RTL and run against its test. |
| `make equiv` | The equivalence proofs of the surviving mutants that have one. |
| `make synth` | Synthesis of `bw_tsb_top` at the slow corner of ASAP7 into `build/synth/`. It prints cells, area, worst setup slack and the failing paths by module, and fails if synthesis or a report fails. `FLOW_HOME` must name the OpenROAD-flow-scripts folder that holds the ASAP7 platform. |

The runner first compiles one build for each file list, top and set of
random-init build options, so tests that differ only in their seed or
random-init module share a build, and runs the tests of each build as soon
as it is ready. It
prints a line as each build and test starts and finishes, and ends with
`N passed, N failed`. Builds are in `build/test/build/` and the logs of each
test in `build/test/<name>/`. A build is stopped after `BUILD_TIMEOUT`
seconds (1,800) and a run after `TEST_TIMEOUT` seconds (600), and either
counts as a failure. A test passes only
when the simulator exits 0 and the last `TEST` line of its log is
`TEST PASSED: <name>`. A line of `dv/tests.list` reads
`name file-list top seed`, optionally followed by `random-init=MODULE`,
which starts that module from random register values, and then by
`known-issue reason`. A known-issue test is still run, and its failure is
reported on its own line without failing the run. CI runs `.ci/run`, which
runs lint, elab, the tests, the primitive tests under Verilator, the mutants
and the equivalence proofs, and ends with one `N passed, N failed` line over
all of them.

## Known issues

- The watermark tracker is not built. Slices close only by window depth
  and by run stop, `LINK_TIMEOUT` has no effect, SNAP_TIMEOUTS stays zero
  and no link is ever marked dead.
- The trigger matcher is not built. Triggered mode is refused at validation
  with reason 10, TRIGGER messages are ignored, and TRIGGER_LATENCY is used
  only by validation.
- Admission control is not built. `fe_hold` is asserted only while the core
  is in reset, STAGE_HIGH, STAGE_LOW and STAGE_POLICY are used only by
  validation, and a full buffer truncates the slice whose hit found no page.
  The second review's slot-ring and hold cases (R-2, R-3 in
  doc/design_review.rst) wait for this unit. Until then, an uplink held in
  XOFF long enough to keep the next slice's slot busy stops the window, the
  receiver buffers overflow (counted in SNAP_OVERFLOWS), and the slices that
  lose those frames carry no truncated flag. The forced close is not built
  either.
- Record flag 6 (corrected error) is never set, because page reads do not
  report corrections to the lanes. Corrections are counted in
  ECC_CORRECTED.
- A link block's control item is sent before its pages are read, so an
  uncorrectable page descriptor found later is reported by pad items in the
  rest of the block and record flag 7, not in the block's own flags.
- The silent-link latency clause is measured without timeout closes,
  because the watermark tracker is not built. At full load no design that
  keeps whole-slice emission on one 10.24 Gb/s uplink can meet that clause
  (a 256-tick slice takes 3.0 periods to send).
- Receiver buffer overflow is tested in the receiver's own testbench only.
  The top-level scoreboard cannot tell which frames a receiver dropped.
- Mutant row 20 (the reset value of the page assembly's close-walk slot)
  survives its test and has no proof yet. Its proof passes the base case to
  depth 3, but the induction step does not finish in 20 minutes. The row is
  marked as a known issue in the table, so it is reported without failing
  CI.
- The slice table ignores the router's request to slide the window for 8
  cycles after each window event, which relies on the router updating that
  request within 8 cycles (it needs about 3). No fault was found in it, but
  a handshake would not depend on the router's latency.
- Synthesis misses the 600 MHz clock at the slow corner on the netlist,
  although the layout estimate meets it. These path groups fail in
  `make synth`, each given with its worst slack. The slacks move by up to
  about 200 ps from one RTL change to the next, because synthesis trades
  spare time for area over the whole design and often builds ripple adders
  where it sees spare time.
  - In page assembly, the hits into the staging pages (`words_q`, -247 ps),
    the write queue entries (`u_wrq.entry_q`, -118 ps), the chain state
    (`chain_q`, -10 ps) and the router ready (`ready_q`, -5 ps). Each runs
    in one cycle from a router item through the per-link state mux, the
    page and truncation decisions of both lanes and the queue offsets.
    Per-link state has to be read and written in different stages, with a
    bypass, to meet the clock.
  - In the receiver buffers, the entry writes (`u_fifo.entry_q`, -228 ps),
    the visible count (`u_fifo.visible_count_q`, -206 ps) and the commit and
    write indexes (-153 ps and -76 ps). Each starts at the visible count and
    runs through the buffer-full test of the receiver, which adds the
    visible and pending counts as a ripple adder.
  - In the formatter lanes, the beat build from the event read buffer
    (`u_emit.beat_s1`, -139 ps), the block buffer count and read pointer
    (`u_walk.u_block_buf`, -101 ps and -38 ps), the pair bounds
    (`u_pairs.bound_lo_q`, -38 ps, and `bound_hi_q`, -29 ps) and the record
    hit count (`rec_hit_items_q`, -31 ps).
  - In the watermark tracker, the link time load (`link_time_q`, -125 ps,
    and `link_seen_q`, -68 ps), the 48-bit compare of each router lane's
    time with the link's time behind the lane's link decode.
  - In the monitor, the counter add (`counters_q`, -75 ps) and the per-link
    lane sums (`incs_s2`, -52 ps).
  - In the hit router, the window base and end (`base_q`, -71 ps, and
    `end_q`, -9 ps) and the classify input (`item_s1`, -68 ps).
  - In the trigger matcher, the window borrow (`rel_high_borrow_d1`,
    -59 ps) and the look-up ID (`look_id_q`, -53 ps).
  - In the slice table, the emitted epoch of the latency unit
    (`u_latency.emitted_epoch_q`, -49 ps) and the slot reader counts
    (`slot_readers_q`, -23 ps).
  - In validation, the held-slice count (`remain_q`, -51 ps).
- Coverage, formal proofs and place and route targets are not
  built yet. CI runs only the primitive tests under Verilator. The whole
  list under Verilator needs 72 builds, 40 of them of the full top level,
  and took about 8,950 s of CPU time (about 19 minutes on 8 idle cores),
  which is over the CI budget. The tests that fail under Verilator fail the
  same way under the default simulator.
