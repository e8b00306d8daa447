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
       write in flight when the reset asserts ends with PSLVERR and leaves
       the register at its reset value, and a read whose setup phase is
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
and ``? :`` as branch points, and reports the covered points of each RTL
module. The target is 90% of the lines and 90% of the branches. The
assertion checkers in ``rtl/sva`` and the RAM macro models in
``rtl/sim_models`` are excluded, and ``dv/coverage/exclusions.tsv`` gives
the reason for every exclusion. How the points are counted and why these
tests were chosen is described in ``dv/coverage/README.rst``.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Target
     - Measured with the default selection
   * - Lines of the RTL
     - 90%
     - 969 of 970 points (99.9%)
   * - Branches of the RTL
     - 90%
     - 1,153 of 1,158 points (99.6%)
   * - Cover points of this plan
     - every point hit
     - Not measured. The testbench holds no cover property or covergroup
       yet.

The default selection did not reach these points of the RTL.

.. list-table::
   :header-rows: 1
   :widths: 35 15 50

   * - Source line
     - Point
     - Case not reached
   * - ``rtl/bw_formatter_pairs.sv:98``, ``:100``
     - line, branch
     - An event window bound more than 4,095 ticks past its slice start,
       which is clamped to 4,096
   * - ``rtl/bw_watermark.sv:225``
     - branch
     - A link idle counter that has saturated
   * - ``rtl/bw_apb_bridge.sv:169``
     - branch
     - An APB access waiting for the core when the core domain enters
       reset, which ends it with PSLVERR
   * - ``rtl/bw_monitor_stats.sv:141``
     - branch
     - A slice latency that arrives in the cycle the worst latency is
       cleared
   * - ``rtl/bw_config_validate.sv:138``
     - branch
     - Code 5 (SLOTS) in a streaming set. The range check leaves it
       unreachable, because a depth of at most 16 and at most four uplinks
       never exceed 32 slots. The line is not excluded, because its other
       arm is reached.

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
