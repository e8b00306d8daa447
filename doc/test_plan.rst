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
   * - ``tb_bw_ram_2p``
     - The two-port RAM wrapper as flops (32 x 20), as one register-file
       macro with four bits in flops beside it (128 x 68, the receiver
       buffer) and as two rows of two macro columns (256 x 100), against a
       behavioral model: the corners written with all ones and all zeros,
       random writes and reads on both ports in one cycle at different
       addresses, biased to macro and row boundaries, a reset halfway that
       must keep the words, and every word read back.
   * - ``tb_link_rx``
     - Every frame error, lock and loss of lock, overflow under
       back-pressure, hits, idles and rollbacks that meet a router take in
       the cycle they are checked at 126, 127 and 128 of 128 entries, timestamp
       regression and plausibility, a 24-bit wrap, a link resuming after
       12,000,000 ticks of silence, and a reset in mid-frame.
   * - ``tb_router``
     - Router and page assembly together: every hit's outcome and every
       chain, traffic at 1.6 items per cycle, write-path back-pressure, an
       empty ready queue, closes while traffic flows, DR-2, DR-6, the
       masked fast link, and hits and an idle sent again into older open
       slices after a lock loss (CT-3), the far slide request, a close every
       4 cycles while a head waits far beyond the window, 22 grant cycles
       between closes while a head does not wait, fresh or not, and at
       least 64 cycles between closes in the drop state even with a head
       far beyond the window. The
       close gate: a crowded link whose head lies past the three oldest
       slices must not raise it, and while link 0 drains 64 hits of the two
       oldest slices with more than 12 entries left, far slides asked by
       link 5 must take no close. At most 13 of link 0's hits may be stale
       once the gate opens, none may be lost, and the window must then reach
       link 5. The same holds with one open slice, for 64 hits of link 0 six
       slices ahead of the window and a far item of link 5, and for 64 hits
       one slice ahead and an item of link 5 just past them, so the slice of
       link 0's hits must not close, on a far credit or on a slide request,
       as soon as it opens. The pending flag of every link in every
       cycle against the receiver valid and the head register of the cycle
       before, and a hit held beyond the window in the head, then with two
       more in the receiver, keeping its link pending until the window
       reaches it. The
       checker of the router's output buffer holds its credits, bounds and
       the order of every item, and no item of a slot follows its close
       token.
   * - ``tb_router_addback``
     - The router with a commit armed for slice 4 that adds links 5 and 6
       back, link 8 in neither mask and link 9 in both. A hit beyond the
       window must ask for a slide when its link is in the next slice's mask
       or in the mask its own slice opens with, and never otherwise, and is
       counted MASKED or placed in the target slice once it opens as Hit
       outcomes gives it. Every link must be flagged to admission while a
       commit to HOLD is armed, and none while a commit to TRUNCATE or no
       commit is armed. In the drop state a waiting head before the target
       or in the target of a TRUNCATE commit must be dropped as TRUNCATED
       once, and a head at or after a HOLD target, or one the target search
       has not yet passed, must not be dropped and must keep waiting.
   * - ``tb_page_assembly``
     - Page assembly alone, driven with items of a few links so that one link
       is often accepted in consecutive cycles: every outcome, page and chain,
       hits of a slot right after its truncation, scarce pages, a slow write
       path and closes while traffic flows.
   * - ``tb_buffer_mgr``
     - Page and chain contents read back by four lanes, all 8,192 pages
       cycled, DR-1, bank conflicts, ECC injection in data, page
       descriptors and chain descriptors, poisoned and stranded chains and an
       abandoned free list. A restart with stranded and lost pages, and one
       while chases refill the ready queue, each followed by every page taken
       once.
   * - ``tb_slice_table``
     - Opens, closes, records, releases and latency against a window model,
       with each record's last beat on the uplink at or after its lane's
       completion,
       DR-5 swept across the opening cycle, a stop swept across the cycle
       an armed target opens, ARMED and NOT_RUNNING, depth
       changes at a named slice, all slots held, and a reset in mid-traffic.
       Watermark results for the oldest and for other slices, dead masks in
       records, and slide requests tagged with an older window view. Early
       dispatch against the rule in every cycle, in both directions: a
       forecast above the emission time, one at zero, one of exactly ten
       pages, a slice completing while
       its early record waits, and a stop with several early records under
       way. Early records carry the chains final before the handover, and
       every one gets exactly one done event, the cycle after its flush.
       A catch-up by depth closes, and the router's close gate raised in its
       middle, which must stop the closes of a far credit within three
       cycles and let the catch-up go on once it falls.
   * - ``tb_admission``
     - Admission control against a cycle model. Among its cases, a dead link
       that waits under HOLD must be held after 64 waiting cycles, or at
       once with more than 12 entries, without setting overload, must stay
       held through an overload that comes and goes, and is left out of the
       overload exemption with nothing to drain. Under a TRUNCATE newest
       slice every waiting link must be held by the wait rule while an armed
       HOLD set is flagged, and the hold must follow the flag and the
       receiver level when either changes. Under TRUNCATE a waiting link,
       dead or live, must set overload two cycles after its receiver level
       passes 96 and not at 96, while neither a flagged link, a full
       receiver that does not wait nor the HOLD policy may set it. Overload
       must then clear by the usual rule once the wait ends, or two cycles
       after a dead link's receiver drains.
   * - ``tb_watermark``
     - Every output in every cycle against a cycle model: ties in the
       minimum, a time equal to the slice end, a base move in the same
       cycle as a link update, a timeout at ``LINK_TIMEOUT`` - 1 and
       ``LINK_TIMEOUT`` idle cycles, every link dead, readmission at the next
       close, earlier times after a lock loss, random traffic with silent
       and pending links and limit changes, and a reset in mid-traffic. A
       link past its age and silence limits with an item pending must stay
       live and die exactly 10 cycles after the pending flag's last cycle,
       also when a new pending item starts the count over, across START,
       after readmission and after a timeout write. The close
       forecast in every cycle against the rule, with directed values from
       the end term, the silence term and the depth term, and zero once every
       live link has passed the end.
   * - ``tb_formatter``
     - Every beat of every record on every uplink against a record model with
       its own CRC-32, the uplink assignment rule, XOFF response, lane
       throughput, truncated records, uncorrectable data and a reset in
       mid-record.
   * - ``tb_config``
     - Every register's reset value and access type, byte strobes, every
       reason code at values just inside and outside its limit, code 11 at
       the slot reserve and one slice beyond it for ten slice lengths, START
       and COMMIT sequences, COMMIT while validating, the snapshot rule, monitor
       counting with simultaneous events, interrupts, each reset alone
       in mid-access, and ``rst_n`` falling between a read's acknowledge
       reaching ``pclk`` and the edge that captures its answer, which must
       then be whole, either the register's value or PSLVERR with PRDATA
       zero.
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
       counters, the format-3 trailer
   * - ``tb_top_adm_r3_hold``, ``tb_top_adm_dr3_*``, ``tb_top_adm_dr4_*``
     - Admission control, the admission counters, the format-3 trailer
   * - ``tb_top_adm_close_fill_*``
     - Admission control with the forced close, the format-3 trailer
   * - ``tb_top_adm_drain_clear_*``
     - Admission control with the drain state, the admission counters, the
       format-3 trailer
   * - ``tb_top_adm_dr10_*``, ``tb_top_overload*``
     - The admission counters and the format-3 trailer, and for the overload
       runs admission control
   * - ``tb_top_ecc``
     - ECC reporting in the format-3 trailer (T2, T3, flags 6 and 7) for
       page and chain descriptor errors, and the stranded chain's pages given
       back at the next START, with a full-load run after it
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

The top-level core reset tests check the release edges of the interface
specification (Clocks and resets) at the ports, with a script that the
environment places on exact ``clk`` edges (``script_release`` in
``dv/tb/bw_env.svh``). Edges are counted as the specification counts them.

.. list-table:: Port items around a core reset release
   :header-rows: 1
   :widths: 30 30 40

   * - Items
     - Edges
     - Expected outcome
   * - Four idles on one link
     - 4 to 7
     - Only three are taken, so the link stays unlocked with no frame and
       no error.
   * - Four idles on another link, then a header, one hit and a trailer
     - 5 to 8, then 9 to 11
     - The link locks and takes one good frame. SNAP_FRAMES, SNAP_HITS and
       SNAP_PRERUN read 1, and no error is counted.
   * - TRIGGER
     - 4, and 5 in ``tb_top_core_reset``
     - Only the one at edge 5 is taken, and with no run it is counted in
       TRIG_IGNORED. TRIG_IGNORED reads 1, or 0 where only edge 4 has one.
   * - TIME
     - 5 in ``tb_top_core_reset_edges``, 6 in ``tb_top_core_reset``
     - Local time is loaded, so the header of the frame above is plausible.

A mistake of one edge either way changes a lock state, a frame count or
TRIG_IGNORED. Both were tried by shifting the script one edge each way, and
``tb_top_core_reset`` failed both times. The script's words bypass the
receiver mirror, so each test resets the core once more before its next run.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Case and expected outcome
   * - ``tb_top_core_reset``
     - Core reset while records leave on every uplink. Accesses during the
       reset get PSLVERR, and a read whose setup phase is sampled at the
       first ``pclk`` edge after edge 4 is served. The release script runs
       with TRIGGER at edges 4 and 5. The core comes back idle with reset
       values, and a new run accounts for every hit.
   * - ``tb_top_apb_reset``
     - APB reset with a staged write cut off, which takes effect once or not
       at all. ``irq`` is low during the reset and returns after it, the run
       carries on, and every hit is accounted for. A TRIGGER presented in
       every ``pclk`` cycle of the reset and in the first one after it is
       taken, so TRIG_IGNORED counts each of them.
   * - ``tb_top_core_reset_edges``
     - Four core resets, each in mid-traffic with records in flight. A
       write set up as the reset asserts ends with PSLVERR and leaves the
       register at its reset value, and a read whose setup phase is
       sampled at the first ``pclk`` edge after ``rst_n`` rises is served.
       A write started at least 20 ``pclk`` cycles before the release gets
       PSLVERR and has no effect, and one started about 5 cycles before it
       is held and served. TRIGGER messages presented during a whole reset
       are not counted. In the fourth reset a write set up at the last
       ``pclk`` edge at or before edge 4 is held and served, and the
       release script runs with TIME at edge 5. A new run then accounts for
       every hit.
   * - ``tb_top_apb_reset_edges``
     - APB resets in mid-traffic, each released in the same ``pclk`` cycle
       as the setup phase of the next access. A read and a write there are
       served. A write presented while ``presetn`` is low has no effect. A
       COMMIT cut off by the reset acts once or not at all, never twice.
       TRIGGER messages presented through each reset and in the first
       ``pclk`` cycle after it are all counted. The run carries on and every
       hit is accounted for.
   * - ``tb_top_core_reset_triggers``
     - Core reset in a triggered run with 40 triggers pending. Every trigger
       counter reads zero after it, the buffer is idle, and a new triggered
       run accepts exactly its two triggers with every event checked.
   * - ``tb_gls_reset``
     - On the netlist, both resets from an unknown state. A read of ID set
       up for the first ``pclk`` edge after edge 4 is served, and of TRIGGER
       messages at edges 4 and 5 only the second is taken.

An APB reset does not stop the core, so link words and timing messages are
taken all through it. The scoreboard accounts for the hits that arrive
during each APB reset, and TRIG_IGNORED for the triggers.

Seeds
-----

A top-level test whose stimulus is random runs at seeds 1, 2 and 3, with one
line of ``dv/tests.list`` for each seed (``<name>_seed2``,
``<name>_seed3``). These tests run at three seeds: ``tb_top_smoke``,
``tb_top_stream``, ``tb_top_xoff``, ``tb_top_errors``, ``tb_top_window``,
``tb_top_core_reset``, ``tb_top_apb_reset``, ``tb_top_core_reset_edges``,
``tb_top_apb_reset_edges``, ``tb_top_core_reset_triggers``,
``tb_top_epochs``, ``tb_top_wm_wrap``, ``tb_top_wm_dr2``,
``tb_top_removed_all_dead``, ``tb_top_removed_dead_gap``,
``tb_top_addback_waiting``, ``tb_top_dead_midrun``, ``tb_top_dead_start``,
``tb_top_deepen_commit``, ``tb_top_stop_latency``, ``tb_top_trig_straddle``,
``tb_top_commit_race``, ``tb_top_wm_epochs``, ``tb_top_xoff_mid_record``,
``tb_top_trig_windows``, ``tb_top_trig_overflow``,
``tb_top_trig_queue_edges``, ``tb_top_random_init``, ``tb_top_ct_stop``,
``tb_top_replay``, ``tb_top_trig_dead``, ``tb_top_trig_switch``,
``tb_top_addback_all_dead``, ``tb_top_reconfig_modes``,
``tb_top_run_cycles``, ``tb_top_dispatch_stress``, ``tb_top_page_bursts``
and ``tb_top_trig_dispatch``. So do the
``tb_top_adm_*`` tests and ``tb_top_overload_short``, the
``tb_top_full_load_*_short`` tests, ``tb_top_ct_silent_end_link0``,
``tb_top_ct_silent_end_link23``, ``tb_top_ct_events``,
``tb_top_dead_bad_header``, ``tb_top_dead_last_frame``,
``tb_top_dead_resend``, ``tb_top_dead_time_ahead``,
``tb_top_dead_time_jump``, ``tb_top_dead_trig_armed``, ``tb_top_ecc``,
``tb_top_trig_ecc``, ``tb_top_hold_release_burst``,
``tb_top_hold_unmasked``, ``tb_top_hold_long_silence``,
``tb_top_hold_partial_silence``, ``tb_top_hold_addback_near``,
``tb_top_hold_addback_far``, ``tb_top_hold_jump_commit``,
``tb_top_hold_silence_catchup``, ``tb_top_hold_silence_catchup_dead``,
``tb_top_hold_jump_catchup``, ``tb_top_hold_worst_burst``,
``tb_top_hold_dead_resume_xoff``, ``tb_top_hold_replay_sparse``,
``tb_top_hold_truncate_epoch_catchup``, ``tb_top_truncate_long_jump``,
``tb_top_hold_truncate_epoch_one_slice``,
``tb_top_truncate_long_jump_one_slice``,
``tb_top_truncate_long_jump_busy``, ``tb_top_readmit_hold``,
``tb_top_readmit_truncate``, ``tb_top_reconfig``, ``tb_top_truncate``, and
the triggered-mode tests ``tb_top_trig_hold_bound``,
``tb_top_trig_overload``, ``tb_top_trig_page_cut``, ``tb_top_trig_rate`` and
``tb_top_trig_throughput``. ``tb_top_hold_jump_catchup_two_uplinks`` runs at
seeds 1 to 4, because the loss it covers showed at one seed in four.

The tests below run at one seed, because one seed decides each of them for
the reason given.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Why one seed decides it
   * - ``tb_env_selftest``, ``tb_adm_selftest``, ``tb_trig_selftest``
     - They check the testbench models without the design, on hand-worked
       cases.
   * - ``tb_top_registers``
     - Register accesses with no link traffic, and a run started and stopped
       by a one-strobe write. The seed changes only fields the block ignores
       (``pprot``, and ``pwdata`` of a read).
   * - ``tb_top_refusals``, ``tb_top_commit_refusals``,
       ``tb_top_trig_refusals``, ``tb_top_dr8``
     - The outcome is a reason code, which the staged values and the
       validation rules alone decide. Validation counts the links of the
       staged mask, not the live ones, so the traffic does not enter it.
   * - ``tb_top_irq``
     - Each interrupt cause is raised by an event that the test makes. The
       front ends send one hit every 4 ticks with no silent periods, so the
       seed moves only the PHY gaps and bits the block ignores.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 one-line faults drawn across the units
by ``dv/mutants/mutants.py``, each with the test that must catch it. These
are deliberate test bugs, each applied only to a copy of the RTL under
``build/mutants``. ``make mutants`` runs them all.

Formal proofs
-------------

``make formal`` checks the properties below with SymbiYosys, each on a
harness that runs one or two units at a small size, as described in
``dv/formal/README.rst``. Every property also runs in simulation as a
concurrent assertion of the named checker, so the unit and top-level tests
check it as well.

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Proof
     - Property
     - Checker in simulation
   * - ``free_list``
     - Every page is in exactly one place (never used, on one free list,
       in the ready queue, in a chain or lost), no page is handed out twice,
       and used, free and lost pages add up to the page count. This is the
       formal check of review case DR-1. Proved by k-induction with 4 pages,
       2 free lists and a 4-entry ready queue.
     - ``bw_buffer_mgr_sva``
   * - ``slice_order``
     - Slice records leave the slice table in ID order with no streaming
       slice passed over, and each lane receives rising slice IDs. Bounded,
       depth 10.
     - ``bw_slice_table_slots_sva``, ``bw_uplink_order_sva``
   * - ``closure``
     - The oldest open slice closes within 7 cycles once every link of its
       mask has passed its end or has been silent for ``LINK_TIMEOUT``
       cycles, while one link never sends again. Proved by k-induction with
       three links under proof and ``LINK_TIMEOUT`` at 4 cycles.
     - ``bw_watermark_sva``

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

The figures below were measured by the ``make coverage`` step of
``.ci/run`` on the 31 tests of ``dv/coverage/tests.list`` on a shared
8-core machine, which took 14.8 minutes.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Target
     - Measured
   * - Lines of the RTL
     - 90%
     - 97.9%
   * - Branches of the RTL
     - 90%
     - 99.2%
   * - Cover points of this plan
     - every point hit or listed
     - 85 of 95 hit, the other 10 listed below

The RTL points not reached are listed in ``build/coverage/uncovered.txt``
after a run. Most lie in the link receiver's error handling, whose own
testbench is left out of the selection for its build time.

Cover points
~~~~~~~~~~~~

The cover points are covergroups in ``dv/tb/bw_cover_pkg.sv``. They watch
the ports of ``bw_tsb_top`` and the testbench's own transactions and model
state, and no signal inside the design. Each bin is one point.

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Group
     - Bins
     - Sampled at
   * - ``cg_close``
     - watermark, depth, forced, run_stop
     - The close reason of every slice record, from flags 1 to 3 of T0.
   * - ``cg_early``
     - watermark, depth, forced, run_stop, truncation
     - Every slice record that the scoreboard counts as early, because its
       first beat came before the model's close (or, for a forced close,
       its H4 lacks flag 2). The close reason is read from flags 1 to 3 of
       T0, and truncation is flag 0 set in T0 but not in H4.
   * - ``cg_outcome``
     - placed, stale, masked, truncated, prerun, each crossed with the
       HOLD and TRUNCATE policies
     - Every hit the receiver mirror accepts. A hit of a streaming slice is
       judged once the scoreboard has checked the slice's record: masked
       when its link is outside the slice's mask, truncated when the record
       has flag 0, placed when the record holds it, and stale otherwise,
       under the slice's own policy. A hit before the run start is pre-run
       under the policy of the run's first set, or of the staged set when
       no run has started. A hit after STOP is stale unless its slice is
       one that the stop closes, where the record decides as above. Hits of
       triggered slices are not counted here.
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
       model's run and triggers when ``rst_n`` falls. The core counts as in
       reset up to and including edge 4 of a release, as the interface
       specification counts edges, so an access set up at edge 4 or earlier
       is one in core reset. A first-cycle access is one whose setup phase
       is sampled at the first ``pclk`` edge after edge 4, or at the first
       ``pclk`` edge that sees ``presetn`` high, and counts only when it is
       served.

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
   * - ``cg_early.cp_meeting.truncation``
     - No selected test runs out of pages under a record that started
       before its slice closed. tb_top_adm_late_truncate does and is left
       out for its build cost.
   * - ``cg_fill.cp_order.close_then_hold``
     - The point is taken as fe_hold rising within 64 cycles after a slice
       close. Only tb_top_reconfig_modes_seed2 showed it in the selection,
       and it no longer does on this release's RTL. No other selected test
       raises the hold that close to a close, and no test that does was
       added to the selection.
   * - ``cg_fill.cp_order.hold_then_close``
     - The point is taken as fe_hold rising within 64 cycles before a
       slice close. No selected test shows it.
       tb_top_adm_close_fill_hold fills the buffer as a slice closes and
       reaches neither order, and tb_top_adm_close_fill_truncate is left
       out for its build cost.
   * - ``cg_flag.cp_event.forced``
     - No selected triggered test forces a close, which needs the buffer
       in overload.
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
   * - ``cg_refusal.cp_start.retained_pages``
     - tb_top_refusals refuses code 9 at COMMIT only, and no selected
       test starts a triggered run that retains too many pages.

Watermark closure and link timeouts
-----------------------------------

The reference model closes slices by the watermark and times links out as
the interface specification requires, and the scoreboard reads record
format 3 with its four-beat trailer. The tests below check those rules at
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
   * - ``tb_top_run_cycles``
     - Three runs back to back with traffic across START and STOP, hits
       around START found placed or pre-run exactly once, pre-run hits in
       the first ticks, a START in the first access after a drain, a commit
       for the first slices, a dead link cleared by the next START, and
       first slices closed by the watermark at a death and right after a
       depth close
     - Run control, watermark tracker, DEAD_LINKS
   * - ``tb_top_dr8``
     - DR-8, a dead link in the staged mask at the WINDOW_PAGES limit
     - Watermark tracker, DEAD_LINKS
   * - ``tb_top_full_load*``
     - DR-9 and DR-10, the latency clauses at link timeouts of 26,524 and
       120,000 cycles, hit rate and peak occupancy (see Cut-through dispatch)
     - Watermark tracker, record format, early dispatch
   * - ``tb_top_dead_resend``
     - AT-1, link 5 at 1,200 ticks loses lock and resends from 1,000 ticks
       back for good, with the timeout written down to 26,524 cycles during
       the run. Its age must stay above the timeout, and it must never be
       dead, in DEAD_LINKS (read 20 times), SNAP_TIMEOUTS or any T5. No
       slice may close by depth and no hit may be stale. The hits of the
       resent interval are left out, because ``tb_top_replay`` covers
       them, and the run is stopped while idles still flow.
     - Age and silence limit
   * - ``tb_top_dead_time_ahead``
     - AT-2, the run start 10,000 ticks ahead of the front ends and the
       first TIME message held back 3,000 ticks, at 120,000 cycles. Every
       link's age must pass the timeout before that message, no link may
       die, and every slice must close by the watermark with T5 zero.
     - Age and silence limit, local time
   * - ``tb_top_dead_time_jump``
     - AT-2, link 9 at 400 ticks falls silent twice at 26,524 cycles. TIME
       messages move local time 3,000 ticks ahead after the first silence
       and 3,000 ticks behind after the second. The model's death must come
       from the link's age, DEAD_LINKS must read live 200 cycles before it
       and dead 200 cycles after, and SNAP_TIMEOUTS must read 2.
     - Age kept across reloads of local time
   * - ``tb_top_dead_last_frame``
     - AT-3, link 14 at 1,660 ticks and one word per tick, among 23 busy
       links, ends on a whole frame at 26,524 cycles. Every hit of that
       frame must be placed, the link must have no stale hit and one
       timeout, and no slice may close by depth.
     - Silence limit over the receiver's drain
   * - ``tb_top_dead_bad_header``
     - AT-4, link 11 ends on a frame whose header lies 4,096 ticks ahead and
       fails its CRC. DEAD_LINKS must follow the death that the last good
       time sets, with one CRC error and one timeout, and every slice must
       close by the watermark.
     - Newest time from good trailers only
   * - ``tb_top_dead_trig_armed``
     - AT-5, full load with 40 us of skew at 26,524 cycles, a triggered
       commit armed for slice 40 right after the start, and link 23 silent
       from slice 12. Every streaming slice before the switch is judged
       against both latency clauses, at least one slice that the silent link
       had not passed must have started early, and the triggered epoch must
       send events and drain with every page back.
     - Early dispatch while a triggered set is armed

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
   * - ``tb_top_trig_queue_edges``
     - 64 triggers fill the queue and 3,000 more follow, one in every cycle
       the timing stream has free, each with a time of its own. The trigger
       judged one cycle after the queue fills is dropped. As the first
       events are handed to dispatch, a trigger is judged in every cycle an
       entry frees, and at least four stream triggers must be accepted right
       after a dropped one. The event model decides each outcome.
   * - ``tb_top_trig_refusals``
     - Codes 5 and 9 at their limits (DR-11, R-5), and the TRIGGER_LATENCY
       lock.
   * - ``tb_top_trig_switch``
     - Streaming to triggered and back, each at its named slice.
   * - ``tb_top_trig_throughput``
     - Events per second at 512-tick slices, ``before`` 16 and ``after`` 48,
       against the uplink rate (DR-11).
   * - ``tb_top_trig_rate``
     - The trigger rate the block sustains at full load on four uplinks with
       the same settings (DR-11). Triggers every 16 ticks keep the queue
       full for 3,072 ticks, and the triggers admitted in that time give the
       rate. Whether the last of them was admitted shows only in the event
       after it, so one more trigger is sent once every admitted event has
       arrived, and the queue must then drain. Triggers at 90% of the rate for
       3,072 ticks must then all be admitted. ``make trig-rate`` runs it and
       prints the figure.
   * - ``tb_top_trig_overload``
     - Full load on 256-tick triggered slices under TRUNCATE with LOW 2,100
       and HIGH 2,600. Every uplink is held in XOFF, so events wait and the
       held slices keep their pages until overload is set. The slices that
       open while STATUS shows overload throughout must be truncated whole,
       so none of their hits may appear in an event, and at least two must
       open. XOFF is then released and the run drains.
   * - ``tb_top_trig_hold_bound``
     - The page bound of the admission rules under HOLD. With every uplink
       in XOFF the held slices fill the buffer to ``HIGH`` 5,000, overload
       holds every link, and the pages sampled over the next three slices
       must stay at or below ``HIGH`` plus the headroom of check 4 and the
       ready queue (5,376), with no slice truncated.
   * - ``tb_top_trig_page_cut``
     - A triggered slice truncated for want of a page. Under TRUNCATE with
       depth 16 and ``HIGH`` at the limit of check 4, the slices open when
       overload is set outgrow the pages left while every uplink is in
       XOFF. Events placed around the moment PAGES_FREE reads zero must
       show, on each link, only the hits placed before the truncation.
   * - ``tb_top_reconfig_modes``
     - Twenty random commits over all six staged fields under full load,
       with no hit lost, duplicated or put in the wrong epoch. The test draws
       its whole commit schedule from the seed before the run, with a
       generator of its own, so both simulators run the same schedule.
       Each wait before a commit is an overload span (see below). It runs
       at seeds 1 to 3.

The specification leaves the cycle in which an event is handed to dispatch
to the block, so the model bounds the pending count at each judgement. An
accepted trigger is surely pending until its last covered slice closes and
may be pending until the first beat of its event. When the bounds leave the
outcome open, the next event decides it. Triggers with the same time carry
the same window, so the model decides them as a group from the number of
their events, and the flag 5 check then accepts the drop at any of their
judgements.

A hit of a link that a commit adds back may be MASKED only if its frame
was presented before that commit was seen accepted. Once the commit is
armed, its hits wait beyond the window.

The environment learns where overload surely held from the registers. It
reads OVERLOAD_ENTRIES, STATUS and NEWEST_SLICE at the start of a span and
the same three in reverse order at its end. When both STATUS reads show
overload and the entry count has not moved, overload held throughout, and
every slice opened in between under its own TRUNCATE policy must be
truncated. Elsewhere truncation is only allowed where the page bound says
overload was possible. That bound counts the 16 pages of the ready queue,
a slack of 40 pages, and a page for each started group of 16 hits of every
slice and link until the slice is surely released. A truncated slice record
caps its slice at T1 / 16 pages plus one per link of its mask, and at none
when T1 is zero.

PAGES_USED and PAGES_PEAK are also held to the page bound that the
specification's admission rules give (Admission control), over the sets of
every slice that may be the newest open one or may still hold pages. A hit
may find no free page only where both bounds reach 8,176 pages. A triggered
slice truncated that way may show, on each link, the hits placed before the
truncation, and those must be the first of its hits in arrival order. When
OVERLOAD_ENTRIES reads zero at the end of a run, the events and hit
outcomes are judged again without the allowances of overload, so the close
flags are then held to the 1,562-cycle allowance alone, as H7 always is.


Cut-through dispatch
--------------------

A streaming slice's record can start before the slice closes, so the
scoreboard takes link blocks in any order, refuses a link that appears
twice, and requires H6, H7 and bit 24 of every control item to be zero in a
slice record. It compares T4 with the blocks seen and with the model's links
that have placed hits, T5 with the model's dead links at the close, and T6
with the block count, and it checks the CRC-32 over H0 to T6 with its own
bitwise CRC. A record in any other format is an error. The record's last
beat must come after the model's close, and the H4 flags must be a subset of
the T0 flags. A record whose first beat comes before the model's close is
counted as early.

A slice truncated after its record started keeps the blocks already sent.
Each such block must hold the link's hits in order with none missing, up to
the link's last hit stored before the truncation. T1 must lie between the
hits of the blocks sent and that figure plus the hits of the links without
a block, and the counters must show the hits of a sent block as PLACED and
the others as TRUNCATED.

Latency is measured for every slice closed before the stop, from its final
tick to the tick of its record's last beat. Each slice is judged under one
clause.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Slice
     - Limit
   * - The silent link had passed its end, or no link is silent
     - Window depth plus four periods, 3,072 ticks
   * - One link silent
     - ``LINK_TIMEOUT`` plus one period, 2,024 ticks at 26,524 cycles and
       8,256 ticks at 120,000 cycles
   * - Waiting for the silent link
     - The previous limit, and the specification's bound: the model's close
       (within 25 cycles of a watermark close, or 1,562 cycles of a depth
       close), then the record's largest block and the four trailer beats at
       3.75 cycles a beat, plus 200 cycles for the flush and the lane's
       reads. A record that started before the close may end instead at its
       first beat plus the emission time of the whole record, 30 cycles a
       page plus 5% for the control, pad, header and trailer beats and the
       same 200 cycles, when that is later. Of the waiting slices that close
       in the same cycle and start after it, the first four get the first
       bound, and each further four one more emission time.

A slice waits for the silent link when that link had not passed its end and
its close did not come after the link died. Both limits are judged in every
silent-link run. The silent link must also time out exactly once when the
run outlasts its dead-link bound, estimated from its latency with a margin
of 1,500 cycles for its backlog.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Case
   * - ``tb_top_full_load``, ``_t26k``
     - Every link live at full load with 40 us of skew.
   * - ``tb_top_full_load_silent``, ``_silent_t26k``
     - Link 23 silent from the start.
   * - ``tb_top_full_load_midrun``, ``_midrun_t26k``
     - Link 23 falls silent half way through the run at a drawn tick, its
       lag drawn like the others'.
   * - ``tb_top_full_load_lagging``, ``_lagging_t26k``
     - Link 23 at 40 us falls silent half way through the run, and no other
       link lags less than 30 us (CT-2).
   * - ``tb_top_ct_silent_end_link0``, ``_link23``
     - Link 0 (no lag) or link 23 (drawn lag) silent from the last tick of
       slice 19, 40 slices at a timeout of 26,524 cycles (CT-1).
   * - ``tb_top_ct_events``
     - Links 1,200 ticks behind at a timeout of 26,524 cycles, and link 22
       3,200 ticks behind and still sending, so it stays live by the silence
       limit and has not passed slice 12's end at its depth close. The
       record of slice 12 must start before the close. A commit for the
       next slice to open changes the uplink count right after the start,
       link 5 falls silent as soon as its block has left, and the uplink is
       held in XOFF for 1,500 cycles while the other blocks leave. The slice
       must close by window depth with link 5 alone dead in T5 and the
       record whole on its first uplink.
   * - ``tb_top_ct_stop``
     - 20-tick slices, window 16, link 23 silent so that slices close only
       by depth. STOP is written once all four uplinks carry records of
       slices the model holds open, and at least four early records must
       close by run stop.

Every ``*_short`` full-load test runs the same case over 30 slices in
``make test``, and the 300-slice runs are in ``make full-load``. The
self-tests ``tb_env_selftest`` and ``tb_trig_selftest`` feed hand-built
format-3 slice and event records to the scoreboard and the event model,
with blocks in either order, a late truncation, and one wrong field at a
time, each of which must be caught.

The admission tests print how many early records a forced close or a late
truncation met. In ``tb_top_adm_close_fill_truncate`` a forced close meets
early records, and the scoreboard checks them as any other.
``tb_top_adm_late_truncate`` runs one open slice of 4,096 ticks at full
load under TRUNCATE, with LOW 6,200 and HIGH 7,800. The slice's record
starts early while the record of the slice before it still drains, so no
forced close comes, and the buffer runs out under the started record. The
test requires at least one slice truncated after its record started, with
T1, T4 and the per-link counters as above. With a window of one no block
has left by then. ``tb_top_adm_late_blocks`` covers that case with
2,048-tick slices, a window of two, LOW 6,300 and HIGH 7,800, and link 23
1,900 ticks behind the others at three quarters of full load, so a slice
stays open while the blocks of the links that have passed its end leave.
Once three blocks of a record have started, every uplink goes into XOFF and
every link to full rate, and the test reads PAGES_PEAK until it shows 8,192
pages. No hit can find the buffer empty before that, so a block whose
control item left before the last read below 8,192 left before the buffer
ran out. At least one record truncated after it started must have such a
block, each such block must hold every hit of its link in the slice, and
the scoreboard checks the rest of the record, T1, T4 and the counters as
above.

Hold, commits and window slides
-------------------------------

The reference model counts a hit as stale when its slice is older than the
newest slice in which a hit or idle of its link was placed, and it lets an
item beyond the window move the window when its link is in the next slice's
mask, in the mask its own slice will open with or in an open slice's mask.
Overload holds every link whatever the masks. While a closed slice surely
holds pages, the admission monitor requires a link that rises to rise with
all 24, and HOLD_LINKS read in overload to show all 24. Each STATUS and
HOLD_LINKS read is compared with ``fe_hold`` on every cycle of its own access.
A link held throughout the access must read held, a link never held in it
must read clear, and STATUS bit 17 is judged the same way, because a hold
pulse can be shorter than one read. The monitor counts a link as
waiting by the next slice's, an open slice's and an armed commit's masks
when it bounds how long overload may last. A link held when overload clears
may stay held for up to 1,536 cycles while its receiver drains, and no link
may be newly raised then.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case and expected outcome
   * - ``tb_top_replay``
     - CT-3. Link 5 loses lock and resends from 1,000 ticks back while link
       17 keeps the window open 1,500 ticks behind. At least 100 resent hits
       are older than the link's newest placed slice, the model counts them
       stale, and every counter, record and page agrees with it.
   * - ``tb_top_readmit_hold``, ``tb_top_readmit_truncate``
     - Link 9, outside the first epoch's mask, runs 150 ticks ahead of the
       others. During a 5,500-tick XOFF on every uplink a commit adds it
       back from the slice after its own, just after it crosses a slice
       boundary, while the window lags far behind. Under HOLD link 9 is
       held from the overload on, although it is in no mask then, so it
       sends no hit of the target slice during the stall. SNAP_MASKED of
       link 9 must not exceed its hits of first-epoch slices. Both hold
       checks stay on.
   * - ``tb_top_hold_unmasked``
     - Link 13, outside the first epoch's mask, runs 200 ticks ahead of the
       others. When every uplink stalls, ``fe_hold`` must rise on all 24
       links in one cycle and stay up on link 13 through the stall. A commit
       then adds link 13 back from the slice after its own, so an unheld
       front end would fill its receiver with hits of the target slice
       before it obeyed hold. After the stall link 13's hold must fall,
       every one of its hits from the target on must be placed, and every
       record must match the model. Before the change that holds every
       link, the first rise left link 13 out and 16 of its hits were lost
       to a receiver overflow.
   * - ``tb_top_removed_all_dead``
     - A commit removes link 9, and the other links of the older slices'
       masks fall silent while link 9 runs beyond the window at full rate.
       Its waiting items must close the two slices before the target by
       window depth long before the others are declared dead, no hit of it
       may be lost, and every record must match the model. Before the
       change the window stood still, link 9's receiver overflowed 77
       times, and the two slices closed by watermark only once the others
       died.
   * - ``tb_top_removed_dead_gap``
     - Every link of the mask but link 9 is dead, a commit removes link 9,
       and once the target has opened link 9 pauses inside the slice before
       it and resumes beyond the window. That slice holds only link 9, so
       its waiting item must close it by window depth. Before the change
       the slice stayed open until the run stopped, and link 9's receiver
       overflowed 56 times.
   * - ``tb_top_addback_waiting``
     - After a stall, a link added back about 30 slices ahead of the other
       links waits beyond the window. STATUS bit 16 must read set whenever
       NEWEST_SLICE read after it is short of the target, including reads
       with the pages below ``LOW`` and the slots free, and must clear once
       the window reaches the target. Before the change overload read clear
       with the window 25 slices short of the target.
   * - ``tb_top_hold_release_burst``
     - HOLD, 256-tick slices, window 2, links sending an idle every 2
       ticks. Every uplink is in XOFF until the next slice cannot open, and
       is released 220 ticks into it, with about 110 idles waiting in every
       receiver of 128 entries. In the cycle each link's hold falls its front end
       sends the largest burst the specification allows, a 16-hit and a
       4-hit frame at one word per cycle. Hold must outlast overload in at
       least one STATUS read, every burst hit must be placed, and no
       receiver may overflow.
   * - ``tb_top_addback_all_dead``
     - Links 0 to 3 form the mask and die with a 6,000-cycle timeout, while
       link 9 sends outside it. The window must stand still, and a commit
       then adds link 9 back from three slices ahead of it. Its hits must
       move the window by depth closes, and every one from the target slice
       on must be placed with no receiver overflow.
   * - ``tb_top_hold_ahead_start``, ``tb_top_hold_ahead_jump``
     - Under HOLD, 24 links at 0.6 hits per tick send about 3,500 ticks
       beyond a window of 512 ticks, after a run start 4,000 ticks behind
       the detector's clock or a 4,500-tick TIME jump, with pages and slots
       to spare. No frame may be lost to a full receiver, and every hit must
       be placed while the window catches up, apart from hits that the
       window-depth close allowance lets be stale.
   * - ``tb_top_hold_ahead_start_two_uplinks``, ``tb_top_hold_ahead_jump_two_uplinks``
     - The same runs on two uplinks at line rate, so the slot ring can run
       short during the catch-up. No frame may be lost to a full receiver.
   * - ``tb_top_hold_ahead_short_slices``
     - The run start with 16-tick slices and window 16, about 250 closes
       behind. No frame may be lost to a full receiver.
   * - ``tb_top_hold_ahead_long_slices``
     - One open 4,096-tick slice, a run start 3,000 ticks behind and a TIME
       jump of three slices. No frame may be lost to a full receiver.
   * - ``tb_top_truncate_ahead_jump``, ``tb_top_truncate_ahead_jump_two_uplinks``
     - The TIME jump under TRUNCATE on four uplinks and on two at line
       rate. No frame may be lost to a full receiver, no slice may be
       truncated unless overload may be set, and every dropped hit must
       count as TRUNCATED.
   * - ``tb_top_hold_ahead_jump_xoff``, ``tb_top_truncate_ahead_jump_xoff``
     - The TIME jump with every uplink in XOFF for part of the catch-up.
       Overload must stay set while links wait, and no frame may be lost to
       a full receiver. Under TRUNCATE the waiting hits are dropped, counted
       as TRUNCATED and flagged in one run of truncated slices.
   * - ``tb_top_hold_power_cycle``
     - Under HOLD with one open 4,096-tick slice, every link falls silent
       until dead, local time and the detector's clock move 12,000,000
       ticks on and the links resume, so 2,930 empty slices close one at a
       time. No frame may be lost to a full receiver.
   * - ``tb_top_hold_long_silence``
     - Under HOLD with 64-tick slices and window 4, every link falls silent
       until dead and stays silent, with no TIME message, until the window
       lies 300 slices behind local time, then resumes at 0.6 hits per
       tick. No frame may be lost to a full receiver, and with no overload
       entered every slice must close for the reason the model gives, so
       every hit that waited beyond the window is placed.
   * - ``tb_top_hold_partial_silence``
     - Under HOLD, 20 of 24 links fall silent until dead while the other 4
       keep the window moving by watermark, then resume. The silent links
       are readmitted at the next close, and no hit may be lost.
   * - ``tb_top_hold_addback_near``, ``tb_top_hold_addback_far``
     - Under HOLD a commit adds back four links whose front ends run at 0.6
       hits per tick outside the mask, at the nearest target that code 11
       allows or 12 slices ahead. Their hits are MASKED before the target,
       and none from the target's start on may be lost.
   * - ``tb_top_hold_jump_commit``
     - Under HOLD a commit from 64-tick to 128-tick slices is armed while
       the window catches up after a 4,000-tick TIME jump, for a target that
       the links have passed by 8 slices or more. Every record and EPOCH
       must follow the new epoch from the target on, and no frame or hit may
       be lost.
   * - ``tb_top_hold_backlog``
     - Under HOLD with 16-tick slices, only the slot ring sets overload in a
       9,500-cycle stall, and front ends that keep the hits made while held
       send them once hold falls. No frame may be lost to a full receiver.
       The test reports each link's frames, overflows, hits, hold cycles and
       bursts, and lists the frames missing from the records.
   * - ``tb_top_hold_backlog_slice32``, ``tb_top_hold_backlog_two_uplinks``,
       ``tb_top_hold_backlog_sparse``, ``tb_top_hold_backlog_pages``
     - The same backlog with 32-tick slices and window 8, with two uplinks,
       at one hit every 20 ticks, and with the page count instead of the
       slot ring setting overload. No frame may be lost to a full receiver.
   * - ``tb_top_hold_backlog_truncate``
     - The same stalls under TRUNCATE. Every truncated slice must be allowed
       by the admission monitor, and no frame may be lost.
   * - ``tb_top_hold_silence_catchup``, ``tb_top_hold_silence_catchup_dead``
     - Under HOLD with 16-tick slices and window 8, 24 links at 0.6 hits
       per tick 3 to 20 ticks behind obey ``fe_hold`` at the last of 60
       ticks. After 200 ticks every front end sends what it holds and stays
       silent for 4,800 ticks (300 slices) while local time runs on, then
       resumes. With ``LINK_TIMEOUT`` 120,000 no link dies, and with 26,524
       every link is dead when it resumes. The window must stand still in
       the silence and then catch up, and every link must be held while it
       waits. No frame may be lost to a full receiver, OVERFLOWS may count
       idles only, and every hit must be placed or be stale where the
       depth-close allowance lets it.
   * - ``tb_top_hold_jump_catchup``, ``tb_top_hold_jump_catchup_two_uplinks``
     - Under HOLD with 16-tick slices and window 16 on four uplinks, or
       64-tick slices and window 8 on two, front ends 3 to 8 ticks behind
       obey ``fe_hold`` at the last of 80 ticks and keep the hits made while
       held. After 512 ticks one TIME message moves local time and the front
       ends 4,500 ticks on while every front end pauses for six cycles. The
       same checks.
   * - ``tb_top_hold_worst_burst``
     - The worst case the specification allows for a waiting link. Link 5
       runs at the full word rate in frames of 16 hits and recovers its
       burst credit before an 8,000-tick TIME jump. As its first items of
       the new time reach the block it sends 24 words at one word per
       cycle, and its last hit word goes out 78 to 80 ticks after its
       ``fe_hold`` rose. The other links pause for 40 ticks after the jump,
       so that no other wait and no slot-ring overload raises the hold
       first. The burst, a hold that rises after the first word and the
       full reaction are required, with the same checks.
   * - ``tb_top_hold_dead_resume_xoff``
     - RX-1. HOLD, 64-tick slices, window 8, ``LINK_TIMEOUT`` 26,524. Every
       link sends only idles, one every 4 ticks, and link 5 is silent from
       START until tick 5,000, when it resumes at 0.6 hits per tick. Every
       uplink is in XOFF from tick 2,000 for 12,000 ticks. Link 5 must be
       dead before the stall and held after it resumes, and every one of its
       hits must be placed with OVERFLOWS counting idles only.
   * - ``tb_top_hold_replay_sparse``
     - RX-4. HOLD, 16-tick slices, window 8, ``LINK_TIMEOUT`` 120,000, every
       front end sending an idle every 8 ticks and obeying ``fe_hold`` at
       the last of 60 ticks. Every link is silent for 600 slices, so every
       link is dead when it resumes. Link 0 then sends 0.8 hits per tick,
       link 1 idles only and the others 0.6 hits per tick. No hit may be
       counted STALE, and no frame may be lost.
   * - ``tb_top_hold_truncate_epoch_catchup``
     - RX-2. HOLD, 16-tick slices, window 8, an idle every 8 ticks. A commit
       switches to TRUNCATE four slices on, a commit back to HOLD is armed
       400 slices after that, and with the window 13 slices into the
       TRUNCATE epoch one TIME message moves local time and the front ends
       8,000 ticks on. No frame may be lost to a full receiver, and every
       hit must be placed, or counted TRUNCATED in a flagged slice.
   * - ``tb_top_truncate_long_jump``
     - RX-3. TRUNCATE, 16-tick slices, window 8, uplinks at line rate, an
       idle every 8 ticks, and a TIME jump of 9,000 ticks. No frame may be
       lost to a full receiver, and every hit must be placed, or counted
       TRUNCATED in a flagged slice within one run of truncated slices per
       overload entry.
   * - ``tb_top_hold_truncate_epoch_one_slice``,
       ``tb_top_truncate_long_jump_one_slice``
     - The last two cases with one open slice and ``tready`` always high.
       With a window of eight the slot ring sets overload early in the
       catch-up, so the waiting hits are dropped as TRUNCATED and no
       receiver fills. With one open slice the slot ring stays clear of its
       reserve. Overload must then come from the first waiting receiver
       that passes 96 entries, and with the commit to HOLD armed the wait
       rule must hold every link instead. The same checks.
   * - ``tb_top_truncate_long_jump_busy``
     - RX-3 with receivers that fill at almost one item a tick. One open
       TRUNCATE slice, 0.6 hits per tick and an idle whenever a front end
       has nothing else, and a TIME jump of 30,000 ticks, so about 1,900
       closes come in the drop state. The drops must keep every receiver
       from filling. The same checks.
   * - ``tb_top_truncate_jump_after_idles``, ``tb_top_truncate_jump_two_uplinks``,
       ``tb_top_truncate_jump_window2``, ``tb_top_truncate_jump_window4``
     - RX-3 exactly as found, with 120 ticks of idles before the jump, and
       the same on two uplinks and with windows of 2 and 4. Overload must be
       entered, and the same checks apply. The test on two uplinks passes
       on the earlier RTL too, because its slot ring sets overload.
   * - ``tb_top_truncate_silence_catchup``, ``tb_top_truncate_dead_resume``,
       ``tb_top_truncate_full_rate_jump``
     - One open TRUNCATE slice catching up after 600 slices of silence, after
       link 5 resumes from its death at the full word rate, and after a
       40,000-tick jump with every front end at one word a tick. The run
       lasts until the window has reached the links. The same checks.
   * - ``tb_top_truncate_hold_armed``
     - TRUNCATE, window 16, a commit to HOLD armed 700 slices ahead and a
       jump that puts half the links inside the target slice and half about
       12 slices before it. No hit of the HOLD epoch may lie in a truncated
       slice, and no frame may be lost.
   * - ``tb_top_hold_dead_catchup``, ``tb_top_truncate_dead_catchup``
     - RX-6. HOLD (or TRUNCATE), 16-tick slices, window 8, ``LINK_TIMEOUT``
       1,924 cycles, a 9,000-tick TIME message, and link 5, the most lagging
       and busiest link, silent for good once its hold has taken effect.
       Every hit that link 5 delivered must be placed (or, under TRUNCATE,
       counted TRUNCATED in a flagged slice), none STALE, and link 5 must be
       declared dead afterwards.
   * - ``tb_top_hold_drain_silent``
     - RX-6 for the drain. A link's receiver fills during a wait under HOLD,
       and the link falls silent while its buffer needs more than the
       silence limit to drain, with its age past ``LINK_TIMEOUT``. Every hit
       it delivered must be placed.

In all of these every front end must keep to the Word format, with at most
24 words above one a tick, and send no hit word more than 80 ticks after its
``fe_hold`` rose.

Gate-level tests
----------------

``make gls`` runs the tests of ``dv/gls/tests.list`` on the synthesized
netlist of the whole top: a short streaming run with a commit, checked
against the reference model, and a reset from an unknown state that
requires every control output to be known once reset ends. They are
described with their results in ``doc/signoff.rst``.
