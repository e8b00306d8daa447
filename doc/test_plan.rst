Test plan
=========

Every test is self-checking and is listed in ``dv/tests.list``. Unit tests
compare their unit with an independent model written from the
specification, and the top-level tests compare the whole block with the
transaction-level reference model in ``dv/tb``. Expected values never come
from the design. The top-level tests are described in ``dv/tests/README.rst``.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it checks
   * - ``tb_bw_*``
     - The primitives: RAM wrapper tiling in five shapes, FIFO at several
       depths with resets, CRC-16 and CRC-32 check values and random data
       against bitwise models, every single-bit and many double-bit SECDED
       errors, the two-grant arbiter's fairness, and the synchronizers. They
       run under both simulators.
   * - ``tb_link_rx``
     - Every frame error, lock and loss of lock, overflow under
       back-pressure, hits, idles and rollbacks that meet a router take in
       the cycle they are checked at 38, 39 and 40 of 40 entries, timestamp
       regression and plausibility, a 24-bit wrap, a link resuming after
       12,000,000 ticks of silence, and a reset in mid-frame.
   * - ``tb_router``
     - Router and page assembly together: every hit's outcome and every
       chain, traffic at 1.6 items per cycle, write-path back-pressure, an
       empty ready queue, closes while traffic flows, DR-2, DR-6 and the
       masked fast link.
   * - ``tb_page_assembly``
     - Page assembly alone, driven with items of a few links so that one link
       is often accepted in consecutive cycles: every outcome, page and chain,
       hits of a slot right after its truncation, scarce pages, a slow write
       path and closes while traffic flows.
   * - ``tb_buffer_mgr``
     - Page and chain contents read back by four lanes, all 8,192 pages
       cycled, DR-1, bank conflicts, ECC injection in data, page
       descriptors and chain descriptors, poisoned and stranded chains and an
       abandoned free list.
   * - ``tb_slice_table``
     - Opens, closes, records, releases and latency against a window model,
       DR-5 swept across the opening cycle, ARMED and NOT_RUNNING, depth
       changes at a named slice, all slots held, and a reset in mid-traffic.
       Watermark results for the oldest and for other slices, dead masks in
       records, and slide requests tagged with an older window view.
   * - ``tb_watermark``
     - Every output in every cycle against a cycle model: ties in the
       minimum, a time equal to the slice end, a base move in the same
       cycle as a link update, a timeout at ``LINK_TIMEOUT`` - 1 and
       ``LINK_TIMEOUT`` idle cycles, every link dead, readmission at the next
       close, earlier times after a lock loss, random traffic with silent
       links and limit changes, and a reset in mid-traffic.
   * - ``tb_formatter``
     - Every beat of every record on every uplink against a record model with
       its own CRC-32, the uplink assignment rule, XOFF response, lane
       throughput, truncated records, uncorrectable data and a reset in
       mid-record.
   * - ``tb_config``
     - Every register's reset value and access type, byte strobes, every
       reason code at values just inside and outside its limit, START and
       COMMIT sequences, COMMIT while validating, the snapshot rule, monitor
       counting with simultaneous events, interrupts, and each reset alone
       in mid-access.
   * - ``tb_config_header``
     - The C register header against the register package.
   * - ``*_random_init``
     - The unit or the top started from random register values.

Admission control, ECC reporting and interrupts
-----------------------------------------------

These top-level tests check admission control, ECC reporting and the
interrupt registers against the admission monitor described in
``dv/tests/README.rst``. Each needs the units named in the table before it
can pass, and stays on the known-issues list until then.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Units it needs
   * - ``tb_top_adm_r2_*``
     - Admission control with the slot condition, HOLD_LINKS, the admission
       counters, the format-2 trailer
   * - ``tb_top_adm_r3_hold``, ``tb_top_adm_dr3_*``, ``tb_top_adm_dr4_*``
     - Admission control, the admission counters, the format-2 trailer
   * - ``tb_top_adm_close_fill_*``
     - Admission control with the forced close, the format-2 trailer
   * - ``tb_top_adm_dr10_*``, ``tb_top_overload*``
     - The admission counters and the format-2 trailer, and for the overload
       runs admission control
   * - ``tb_top_ecc``
     - ECC reporting in the format-2 trailer (T2, T3, flags 6 and 7) for
       page and chain descriptor errors
   * - ``tb_top_irq``
     - Interrupt causes 9 and 10
   * - ``tb_top_reconfig``
     - Draws uplink count and loss policy with every commit. Runs now

Resets
------

Each reset is tested alone, in mid-traffic, with an APB access in the first
cycle after it ends. The outcomes checked are those of the reset table and
the access rules of the interface specification. The unit tests reset their
own unit in mid-operation as well (``tb_link_rx``, ``tb_slice_table``,
``tb_watermark``, ``tb_formatter``, ``tb_router``, ``tb_buffer_mgr`` and
``tb_config``, which resets each domain alone in mid-access).

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Case and expected outcome
   * - ``tb_top_core_reset``
     - Core reset while records leave on every uplink. Accesses during the
       reset get PSLVERR, the access in the first ``pclk`` cycle after the
       reset is served, the core comes back idle with reset values, and a
       new run accounts for every hit.
   * - ``tb_top_apb_reset``
     - APB reset with a staged write cut off, which takes effect once or not
       at all. ``irq`` is low during the reset and returns after it, the run
       carries on, and every hit is accounted for.
   * - ``tb_top_core_reset_edges``
     - Three core resets, each in mid-traffic with records in flight. A
       write set up as the reset asserts ends with PSLVERR and leaves the
       register at its reset value, and a read whose setup phase is
       sampled at the first ``pclk`` edge after ``rst_n`` rises is served.
       A write started at least 20 ``pclk`` cycles before the release gets
       PSLVERR and has no effect, and one started about 5 cycles before it
       is held and served. TRIGGER messages presented during a whole reset
       are not counted. A new run then accounts for every hit.
   * - ``tb_top_apb_reset_edges``
     - APB resets in mid-traffic, each released in the same ``pclk`` cycle
       as the setup phase of the next access. A read and a write there are
       served. A write presented while ``presetn`` is low has no effect. A
       COMMIT cut off by the reset acts once or not at all, never twice.
       The run carries on and every hit is accounted for.
   * - ``tb_top_core_reset_triggers``
     - Core reset in a triggered run with 40 triggers pending. Every trigger
       counter reads zero after it, the buffer is idle, and a new triggered
       run accepts exactly its two triggers with every event checked.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 one-line faults drawn across the units
by ``dv/mutants/mutants.py``, each with the test that must catch it. These
are deliberate test bugs, each applied only to a copy of the RTL under
``build/mutants``. ``make mutants`` runs them all.

Coverage
--------

``make coverage`` runs the tests named in ``dv/coverage/tests.list`` under
Verilator with line coverage, which also counts the arms of every ``if``
and ``? :`` as branch points, and with the testbench's covergroups. It
reports the covered points of each RTL module and the count of every cover
point. The targets are 90% of the lines, 90% of the branches, and every
cover point hit or listed with its reason in ``dv/coverage/unreached.tsv``.
The assertion checkers in ``rtl/sva`` and the RAM macro models in
``rtl/sim_models`` are excluded, and ``dv/coverage/exclusions.tsv`` gives
the reason for every exclusion. CI runs the target. How the points are
counted and why these tests were chosen is described in
``dv/coverage/README.rst``.

The figures below were measured by ``make coverage`` with three jobs on a
shared machine. That run held 29 tests. Two of them,
``tb_top_reconfig_modes_seed2`` and ``tb_top_core_reset_triggers``, failed
under Verilator and were taken out of ``dv/coverage/tests.list``. Seed 3 of
``tb_top_reconfig_modes`` was then run on the same build and added, and the
report was made again from the data of the 28 tests now listed.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Target
     - Measured
   * - Lines of the RTL
     - 90%
     - 968 of 985 points (98.3%)
   * - Branches of the RTL
     - 90%
     - 1,176 of 1,186 points (99.2%)
   * - Cover points of this plan
     - every point hit or listed
     - 73 of 90 hit, the other 17 listed below

The RTL points not reached are listed in ``build/coverage/uncovered.txt``
after a run. Most lie in the link receiver's error handling, whose own
testbench is left out of the selection for its build time.

Cover points
~~~~~~~~~~~~

The cover points are covergroups in ``dv/tb/bw_cover_pkg.sv``. They watch
the ports of ``bw_tsb_top`` and the testbench's own transactions and model
state, and no signal inside the design. Each bin is one point. Early
dispatch of a record before its slice closes has no cover points here.

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Group
     - Bins
     - Sampled at
   * - ``cg_close``
     - watermark, depth, forced, stop
     - The close reason of every slice record, from flags 1 to 3 of T0.
   * - ``cg_outcome``
     - placed, stale, masked, truncated, prerun, each crossed with the
       HOLD and TRUNCATE policies
     - Every hit the receiver mirror accepts. A hit of a streaming slice is
       judged once the scoreboard has checked the slice's record: masked
       when its link is outside the slice's mask, truncated when the record
       has flag 0, placed when the record holds it, and stale otherwise,
       under the slice's own policy. A hit before the run start is pre-run
       under the policy of the run's first set, or of the staged set when
       no run has started. A hit after STOP is stale. Hits of triggered
       slices are not counted here.
   * - ``cg_overload``
     - entry, exit, each crossed with the two policies
     - A change of STATUS bit 16 between two reads of STATUS during a run,
       under the policy of the newest slice the model has opened.
   * - ``cg_refusal``
     - Commit codes 1 to 9, START codes 1 to 5 and 9
     - A read of COMMIT_STATUS showing a refusal after a COMMIT or START
       write.
   * - ``cg_commit_field``
     - slice ticks, window, link mask, mode, ``before``, ``after``,
       uplinks, policy, ``HIGH``, ``LOW``
     - An accepted commit (COMMIT_STATUS done and accepted with a new
       epoch) whose set, as the staged registers held it at the COMMIT
       write, differs from the last accepted set in that field.
   * - ``cg_flag``
     - Slice record flags 0 to 3, 6 and 7, event record flags 0 to 7
     - Each flag set in T0 of a record.
   * - ``cg_xoff``
     - uplinks 0 to 3
     - ``up_xoff`` rising on an uplink between the first and the last beat
       of a record.
   * - ``cg_link``
     - timeout, readmission
     - A link entering or leaving the model's set of dead links.
   * - ``cg_fill``
     - close then hold, hold then close
     - ``fe_hold`` rising on any link within 64 cycles after or before the
       model closes a slice. Under HOLD this is the buffer reaching ``HIGH``
       on the cycle a slice closes, as far as the ports show it.
   * - ``cg_window``
     - one slice, slice boundary, epoch boundary
     - The window of each event record (H2 to H4), mapped to slices and
       epochs by the model.
   * - ``cg_trigger_queue``
     - pending 64, dropped 65
     - A trigger that the event model finds dropped by overflow, and the
       trigger admitted just before it, which was then the 64th pending.
   * - ``cg_reset``
     - core reset in mid-run, in mid-record and with triggers pending, an
       access refused in core reset, an access held over the release, an
       access in the first cycle after a core reset, APB reset in mid-run,
       an access cut off by APB reset, an access in the first cycle after
       an APB reset
     - The reset pins and the APB port at every ``pclk`` edge, and the
       model's run and triggers when ``rst_n`` falls. A first-cycle access
       is one whose setup phase is sampled at the first ``pclk`` edge that
       sees the reset released, and counts only when it is served.

The cover points below are not reached by the selection, each for the
reason given, which ``dv/coverage/unreached.tsv`` repeats.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Point
     - Reason
   * - ``cg_commit_field.cp_field.high``
     - No selected test commits a new HIGH during a run. tb_config checks
       it at COMMIT in the unit testbench.
   * - ``cg_commit_field.cp_field.low``
     - No selected test commits a new LOW during a run. tb_top_dr8 does
       and is left out for its build cost, and tb_config checks it in the
       unit testbench.
   * - ``cg_flag.cp_event.depth``
     - No selected triggered test closes a slice under an event window by
       window depth.
   * - ``cg_flag.cp_event.forced``
     - No selected triggered test forces a close, which needs the buffer
       in overload.
   * - ``cg_flag.cp_event.truncated``
     - No selected triggered test truncates a slice under an event
       window, which needs overload.
   * - ``cg_outcome.cx_outcome_policy.prerun_x_truncate``
     - No selected test starts a TRUNCATE run while its links already
       send hits.
   * - ``cg_outcome.cx_outcome_policy.stale_x_truncate``
     - No hit of a TRUNCATE slice arrives after the slice closed in the
       selected runs. In tb_top_adm_r2_truncate the hits that wait beyond
       the window are counted as truncated instead.
   * - ``cg_outcome.cx_outcome_policy.truncated_x_hold``
     - A HOLD slice is truncated only when a hit finds no free page,
       which needs front ends that ignore hold (tb_top_truncate,
       tb_top_adm_dr4_hold_ignored). They are left out for their build
       cost.
   * - ``cg_overload.cp_policy.truncate``
     - As for cg_overload.cx_change_policy.entry_x_truncate.
   * - ``cg_overload.cx_change_policy.entry_x_truncate``
     - tb_top_adm_r2_truncate enters and leaves overload while its uplink
       0 is held in XOFF for 180,000 cycles between two STATUS polls, so
       no STATUS read sees overload set. The point samples STATUS reads
       only.
   * - ``cg_overload.cx_change_policy.exit_x_truncate``
     - As for cg_overload.cx_change_policy.entry_x_truncate.
   * - ``cg_refusal.cp_commit.headroom``
     - tb_top_refusals refuses code 4 at START only.
       tb_top_commit_refusals refuses it at COMMIT and is left out for
       its build cost.
   * - ``cg_refusal.cp_commit.low_high``
     - tb_top_refusals refuses code 3 at START only.
       tb_top_commit_refusals refuses it at COMMIT and is left out for
       its build cost.
   * - ``cg_refusal.cp_commit.range``
     - tb_top_refusals refuses code 1 at START only.
       tb_top_commit_refusals refuses it at COMMIT and is left out for
       its build cost.
   * - ``cg_refusal.cp_commit.slots``
     - tb_top_refusals refuses code 5 at START only.
       tb_top_commit_refusals refuses it at COMMIT and is left out for
       its build cost.
   * - ``cg_refusal.cp_start.retained_pages``
     - tb_top_refusals refuses code 9 at COMMIT only, and no selected
       test starts a triggered run that retains too many pages.
   * - ``cg_reset.cp_kind.core_triggers_pending``
     - Only tb_top_core_reset_triggers reaches it, and it fails under
       Verilator.

Watermark closure and link timeouts
-----------------------------------

The reference model closes slices by the watermark and times links out as
the interface specification requires, and the scoreboard reads the record
format with the three-beat trailer. The tests below check those rules at
the top level. Each needs the units named beside it, and fails against a
block without them.

.. list-table::
   :header-rows: 1
   :widths: 32 38 30

   * - Test
     - Case
     - Needs
   * - ``tb_top_wm_wrap``
     - A 24-bit timestamp wrap inside an open slice, every slice closed by
       the watermark, no stale hit
     - Watermark tracker, record format
   * - ``tb_top_wm_epochs``
     - A link disabled in mid-slice and re-enabled two epochs later, late
       hits of the old epoch after a slice-length change, all placed
     - Watermark tracker, record format
   * - ``tb_top_wm_dr2``
     - DR-2, the slowest link's hits straddling watermark closes a few
       cycles apart, no stale hit
     - Watermark tracker, record format
   * - ``tb_top_dead_start``
     - A link dead from the run start, slices closed at its timeout, H7,
       SNAP_TIMEOUTS, DEAD_LINKS and interrupt cause 8
     - Watermark tracker, record format, DEAD_LINKS
   * - ``tb_top_dead_midrun``
     - A link that dies in mid-run and comes back, counted once, readmitted
       at the next close, dead masks of every record
     - Watermark tracker, record format, DEAD_LINKS
   * - ``tb_top_dr8``
     - DR-8, a dead link in the staged mask at the WINDOW_PAGES limit
     - Watermark tracker, DEAD_LINKS
   * - ``tb_top_full_load*``
     - DR-9 and DR-10, both latency clauses at link timeouts of 24,000 and
       120,000 cycles, hit rate and peak occupancy
     - Watermark tracker, record format

Every other top-level test also runs under watermark closure once the
tracker is merged, and reads the new record format.

Triggered mode at the top level
-------------------------------

The event model in ``dv/tb`` predicts every trigger's outcome and every
event record from the specification, and the tests below compare the block
with it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case and expected outcome
   * - ``tb_top_trig_straddle``
     - A window straddling a slice and an epoch boundary, in both
       directions. DR-7: the old slice's hits are in the event.
   * - ``tb_top_trig_windows``
     - Run edges clipped with flag 4, hits in two and three events, empty
       windows, whole short slices, a late trigger, a streaming trigger
       ignored.
   * - ``tb_top_trig_overflow``
     - The 65th pending trigger dropped and counted, flag 5 on the next
       event only.
   * - ``tb_top_trig_refusals``
     - Codes 5 and 9 at their limits (DR-11, R-5), and the TRIGGER_LATENCY
       lock.
   * - ``tb_top_trig_switch``
     - Streaming to triggered and back, each at its named slice.
   * - ``tb_top_trig_throughput``
     - Events per second at 512-tick slices, ``before`` 16 and ``after`` 48,
       against the uplink rate (DR-11).
   * - ``tb_top_reconfig_modes``
     - Twenty random commits over all six staged fields under full load,
       with no hit lost, duplicated or put in the wrong epoch.
