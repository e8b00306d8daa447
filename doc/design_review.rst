Design review
======
The plan was reviewed before design work by reviewers who had no part in
it. They worked concrete cases through it and reported only faults they
could show. A second reading of the plan against the requirements added the
R cases. Cut-through dispatch, which changed the architecture later, was
reviewed the same way, and its cases are the CT rows. The dead-link timeout
by age, which replaced the timeout from a link's last word, was reviewed
again, and its cases are the AT rows. Rows R-8 to R-10 are faults found
later by reasoning about commits that add or remove links during a long
stall. Rows RS-1 to RS-3 are cases worked through by reasoning when the
buffer manager's ports were registered and every unit was given its own
reset stage. Rows CK-1 and EP-1 are faults found later in two design
checkers and in the EPOCH register, rows LW-1 and LW-2 are hit losses under
HOLD found later, in runs where the links lay far beyond the window, and row
CX-1 is a case found by reasoning about the APB bridge's clock crossing.
Each row gives the
failing case, its severity, the fix taken into the design, and the test or
run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A chase reads the head of a free list while a release splices a chain
       onto the same list. The popped head ends up both in the ready queue
       and on the list, and is handed out twice.
     - High
     - One owner per list. A splice goes only to a list no chase is reading
       and holds it until its tail write has landed.
     - ``tb_buffer_mgr``, whole slots of chains released while pages are
       taken at full rate, so that at least half of each round's splices
       claim a list under chase, with the no-double-ownership assertion of
       ``bw_buffer_mgr_sva``, and the ``free_list`` proof of ``make formal``
       (k-induction at 4 pages and 2 free lists)
   * - DR-2
     - The slowest link's next hit was made relative to a base that moved
       before the hit reached the watermark, so the link looks a slice ahead
       and its later hits go stale.
     - High
     - The router passes full 48-bit times and every unit subtracts its own
       base.
     - ``tb_router``, hits of one link straddling a close over 13 gaps,
       ``tb_watermark``, a base move in the same cycle as a link update, and
       ``tb_top_wm_dr2``, the slowest link's hits straddling a watermark
       close a few cycles apart with no stale hit
   * - DR-3
     - Under HOLD the open window alone stays above LOW, held links cannot
       advance, nothing closes and hold never clears.
     - High
     - Validation keeps the window's worst case below LOW (check 2). Hold
       only on links past the oldest open slice or waiting beyond the
       window, and a forced close when pages are at or above LOW and nothing
       drains.
     - Check 2 in ``tb_config``. ``tb_top_adm_dr3_hold`` and
       ``tb_top_adm_dr3_truncate``, every uplink in XOFF with link 7 40 us
       behind
   * - DR-4
     - With 16-tick slices the hold headroom is too small, a hit waits for a
       page inside the pipeline, and the close tokens queue behind it.
     - High
     - Headroom formula of check 4. A hit that finds no page truncates its
       slice and never waits. After a long stall, overload stays set until
       the window has caught up with the waiting links, so the front ends
       stay held (HOLD) or the waiting hits are dropped and counted
       (TRUNCATE) while the window moves. A held link then stays held while
       its receiver holds more than 12 entries, so the largest burst a
       front end may send when hold falls fits.
     - Check 4 in ``tb_config``, truncation in ``tb_router`` and
       ``tb_top_truncate``. ``tb_top_adm_dr4_hold`` at the headroom limit
       with an 80-tick reaction and every uplink in XOFF for 3,000 ticks,
       ``tb_top_adm_dr4_hold_ignored`` and ``tb_top_adm_dr4_truncate`` with
       front ends that ignore hold, and ``tb_top_adm_catchup_hold`` and
       ``tb_top_adm_catchup_truncate`` with 64-tick slices and a 5,000-tick
       XOFF, and ``tb_top_hold_release_burst``, receivers holding about 35
       idles when the stall ends and a 24-word burst sent in the cycle each
       hold falls
   * - DR-5
     - Validation arms a commit for slice N in the cycle N opens, so the set
       applies one slice late or blocks later commits.
     - High
     - The slice table arms commits itself and refuses a target that has
       opened or opens in that cycle.
     - ``tb_slice_table``, arm swept across the opening cycle, and
       ``tb_top_commit_race``
   * - DR-6
     - A 16-bit relative time saturates, so a late hit lands in the wrong
       slice, or a hit at base + 65,536 lands in the newest slice.
     - High
     - The subtract stage yields an offset and explicit before and beyond
       flags.
     - ``tb_router``, late hit 3 ticks before the base and hit at base +
       65,536
   * - DR-7
     - A triggered slice is released before a later epoch with a larger
       ``before`` can reach back into it.
     - High
     - Hold triggered slices until the horizon passes their end plus the
       largest ``before`` of their own and every later epoch.
     - ``tb_top_trig_straddle``, trigger of the later epoch after the horizon
       has passed the old slice's end plus 16, and ``tb_top_reconfig_modes``
       at seeds 1 to 3, random triggered epochs with ``before`` of 0 to 200
       ticks under full load
   * - DR-8
     - The occupancy check counts only live links, and a readmitted link
       pushes the window over the threshold.
     - Medium
     - Validation counts every link in the staged mask.
     - ``tb_config`` (the link count comes from the staged mask) and
       ``tb_top_dr8``, a dead link in the staged mask at the limit, refused
       with WINDOW_PAGES
   * - DR-9
     - A full 256-tick slice needs 3.0 periods on one uplink, so a slice that
       waited the whole link timeout cannot leave within one more period
       when its record starts only after the close.
     - High
     - Figure corrected, target kept as written. Cut-through dispatch
       starts a streaming slice's record before the close when the close is
       forecast within the record's emission time (format 3), so the record
       ends about one block after the close.
     - ``tb_top_full_load_silent``, ``tb_top_full_load_silent_t26k``,
       ``tb_top_full_load_midrun`` and ``tb_top_full_load_midrun_t26k``
       judge the clause for every slice closed while one link is silent, at
       120,000 cycles and at the smallest link timeout of 26,524 cycles
       (``make full-load``), and their short versions run in ``make test``
   * - DR-10
     - The buffer budget ignored slices under emission.
     - Medium
     - About 47% steady state at full load is stated so HIGH can be set
       above it.
     - ``tb_top_full_load``, peak occupancy, and ``tb_top_adm_dr10_hold`` and
       ``tb_top_adm_dr10_truncate``, no overload at full load under either
       policy
   * - DR-11
     - With short slices and a long trigger latency the held slices exceed
       32 slots, and lanes scanning two hits per cycle are too slow for
       events.
     - Medium
     - Slot check includes the trigger latency. Lanes filter a page per
       cycle and walk chains ahead.
     - ``tb_top_trig_refusals`` (code 5 at 32 and 33 slots and with 16-tick
       slices), ``tb_top_trig_throughput`` (events per second at 512-tick
       slices), and ``tb_top_trig_rate`` (``make trig-rate``, the trigger
       rate sustained at full load on four uplinks with the queue full)
   * - DR-12
     - The slice table was counted as a small array.
     - Low
     - It is about 9.3 kbit of flops.
     - ``make synth`` reports the flops of the whole design
   * - R-1
     - Extension against the oldest open slice goes wrong by 2^24 ticks
       after the window stands still for 0.21 s.
     - High
     - Timestamps are extended against local time, which runs from the
       timing stream and through silence and XOFF.
     - ``tb_link_rx``, local time jumping 12,000,000 ticks between frames
   * - R-2
     - One uplink in XOFF keeps a slot busy, the next slice cannot open,
       and receiver buffers overflow with no hold and no truncation flag.
     - High
     - Admission counts free slots as 32 minus the distance from the oldest
       unreleased slice to the next slice, so overload is raised. Under
       TRUNCATE, waiting hits are dropped while the window is full or the
       next slot busy, and their slices are flagged.
     - ``tb_top_adm_r2_hold`` and ``tb_top_adm_r2_truncate``, uplink 0 in
       XOFF for 300 us at half load, and ``tb_top_adm_full_window_truncate``
   * - R-3
     - HOLD drops at every close, so a sustained overload is never stopped.
     - High
     - During overload, hold every link while a closed slice can drain
       (every enabled link at first, every link since R-8). Exempt links
       inside the oldest open slice only when none can.
       A forced close needs the pages at or above LOW, so an overload held
       only by the slot ring never closes a slice early.
     - ``tb_top_adm_r3_hold``, two uplinks at full load with HIGH 7,000,
       with no forced close, no truncation and no lost hit
   * - R-4
     - A masked link with a fast clock slides the window and makes good hits
       stale.
     - Medium
     - Only links in the next slice's mask, or in the mask the item's own
       slice will open with, slide the window (since R-9, an open slice's
       mask too). A beyond item of a link in neither mask and in no open
       mask is dropped as masked.
     - ``tb_router``, masked fast link, and ``tb_top_addback_all_dead``, a
       link added back while every link of the mask is dead moves the
       window by depth closes
   * - R-5
     - Validation accepts triggered settings whose retained slices cannot
       fit the buffer.
     - High
     - Check 9 adds the held slices' pages to the window's.
     - ``tb_top_trig_refusals``, code 9 at 156 pages against LOW 156 and
       157, and with 24 links in a START and a COMMIT
   * - CT-1
     - A link 40 us behind falls silent at a slice's last tick. Slices close
       by window depth 1,792 ticks after their end, but a dispatch rule that
       waits for a fixed fraction of the timeout starts them later than
       that, so a slice is sent whole after its close and leaves 2,368
       ticks after its final tick.
     - High
     - Dispatch on a forecast of the close, the earlier of the latest
       missing link's ticks to the slice end (or to its timeout, if fewer)
       and the leading link's ticks to a depth close, against the slice's
       own emission time.
     - ``tb_top_ct_silent_end_link0`` and ``tb_top_ct_silent_end_link23``,
       a link silent from a slice's last tick at the smallest timeout, and
       ``tb_top_full_load_midrun_t26k``, a link silent in mid-run with its
       lag drawn like the others'
   * - CT-2
     - The silent link's timeout starts only when its last word arrives,
       which can be 40 us after the link's own time. With every link 30 us
       behind, the slice closes 2,800 ticks after its final tick against a
       target of 1,856, whatever the dispatch rule.
     - High
     - The timeout counts a link's age from its own newest time, taken at
       the receiver input, together with a silence limit of 1,024 cycles
       (AT-1 to AT-4). A slice that waits for a silent link then closes
       about ``LINK_TIMEOUT`` after the link's newest time, whatever its
       lag, and its early record ends one block and the trailer later.
     - ``tb_top_full_load_lagging`` and ``tb_top_full_load_lagging_t26k``,
       the silent link at 40 us and every other link 30 to 40 us behind,
       every record judged against the link timeout plus one period and
       against the specification's silent-link bound (``make full-load``),
       and the short version of each in ``make test``
   * - CT-3
     - After a lock loss a front end resends hits 1,000 ticks back into a
       slot whose chain for that link is already final. Page assembly
       starts a second chain for the same slot and link, whose descriptor
       overwrites the first, so pages leak and placed hits vanish.
     - High
     - The router keeps, per link, the start of the newest slice it placed
       an item of that link in, and counts an item before it as stale.
     - ``tb_router``, items sent again into older open slices, and
       ``tb_top_replay``, a lock loss with the front end resending from
       1,000 ticks back into open slices, with the stale hits predicted by
       the reference model and every counter, the records and the pages
       checked
   * - CT-4
     - A record starts while a live link is still short of the slice end,
       where the requirements say a slice is emitted after every live link
       has passed its end.
     - High (ruling)
     - The slice stays open until then and is still one record on one
       uplink whose trailer leaves only after the close, so no back end can
       use it earlier.
     - Every slice record of every top-level test: its last beat must come
       after the model's close, and the record must arrive whole on one
       uplink. ``tb_top_ct_events`` holds an early record's uplink in XOFF
   * - CT-5
     - A link passes the end, its block leaves with the dead bit clear, and
       the link is dead when the slice closes by depth. The trailer says
       dead and the block says live.
     - Medium
     - In format 3 the dead bit of a slice record's block is zero, and only
       T5 reports the link.
     - Every slice record (bit 24 zero, T5 against the model's dead links at
       close), and ``tb_top_ct_events``, a link that dies after its block
       has left, listed in T5
   * - R-6
     - A commit that adds a link, accepted less than 80 ticks before the
       slice ahead of its target opens, lets that link's items wait beyond
       the window before hold reaches its front end, so its receiver can
       overflow with hits under HOLD.
     - Medium
     - Validation refuses such a commit with code 11 when its target is
       within the slot reserve of the set in force from the newest open
       slice.
     - ``tb_config``, code 11 at the limit and one slice beyond for ten
       slice lengths, ``tb_top_refusals``, a link added back 3 and 4
       slices ahead of 64-tick slices, and ``tb_top_readmit_hold``, a link
       added back during a stall whose hits before it obeys hold reach the
       target slice, wait and are placed
   * - R-7
     - Pages of a chain whose chain descriptor is uncorrectable at release
       stay counted in PAGES_USED until a core reset, and repeated errors can
       hold admission control in overload.
     - Medium
     - A START with no run running or draining restarts the free pages from
       the never-used counter, so every page comes back.
     - ``tb_buffer_mgr``, restarts with stranded and lost pages and during
       chases, and ``tb_top_ecc``, a stranded chain, STOP, START and a
       full-load run after it
   * - R-8
     - Under HOLD a link outside every mask is not held, so it runs on
       through a long stall in which every uplink is in XOFF. A commit armed
       during the stall adds it back. Its hits are then far ahead of a
       window that cannot move, they wait beyond it, and the hits it sends
       before its front end obeys hold overflow its 40-entry receiver.
     - High
     - While overloaded, hold every link whatever the masks as long as a
       closed slice can drain. When none can, hold the links that have
       passed the oldest open slice's end or are waiting, inside the masks
       or not. Admission no longer takes the armed commit's mask.
     - ``tb_admission``, every link held under overload with a link in no
       mask and with an empty mask, and passed and waiting links outside
       the mask held with nothing to drain, with ``a_hold_every_link`` and
       ``a_hold_exempt`` of ``bw_admission_sva``, and ``tb_top_hold_unmasked``
       and ``tb_top_readmit_hold`` at the top level
   * - R-9
     - A commit removes a link, its target slice opens, and every other
       link of the open slices' masks is dead. The removed link's items
       beyond the window wait by the older open slices' masks, but they
       neither pass the oldest slice's end nor ask for a window-depth close,
       so the window never moves again.
     - High
     - Every waiting head asks for a slide, a head that waits by an open
       slice's mask included. A head held back by the target search asks
       by the next slice's mask or an open slice's mask.
     - ``tb_router_addback``, a removed link waiting by an open slice's mask
       alone, and an undecided head of a removed link that a far commit adds
       back, and ``tb_router``, masked fast link, with
       ``a_waiting_head_asks`` of ``bw_hit_router_heads_sva``, and
       ``tb_top_removed_dead_gap`` and ``tb_top_removed_all_dead`` at the top
       level
   * - R-10
     - A link that a commit adds back, or one that it removes, waits beyond
       the window outside the next slice's mask. Admission does not count it
       as waiting, so overload can clear and release the held links while
       the window is still catching up with it.
     - Medium
     - A link is counted as waiting while it is in the next slice's mask,
       in an open slice's mask or in the mask of an armed commit.
     - ``tb_router_addback``, the waiting flag of links held by the armed
       mask alone, by an open slice's mask alone, by every mask and by
       none, and ``tb_router``, waiting flags, with ``a_waiting_in_masks``
       and ``a_waiting_counted`` of ``bw_hit_router_heads_sva``, and
       ``tb_top_addback_waiting`` at the top level
   * - AT-1
     - Link 5 lags 1,200 ticks, loses lock, and its front end resends from
       1,000 ticks back and keeps the shift. Its age stays at 2,200 ticks or
       more, above a timeout of 1,800 ticks, so a rule on age alone kills it
       at every close and all its later hits are stale. A timeout written
       down during a run, jitter or a burst backlog do the same to a link
       near the limit.
     - High
     - A link is dead only when its age has reached ``LINK_TIMEOUT`` and it
       has also taken no PHY word for 1,024 cycles.
     - ``tb_top_dead_resend``, link 5 at 1,200 ticks resending from 1,000
       ticks back while the timeout is written down to 26,524 cycles. Its
       age stays above 33,000 cycles, it is never dead, and no hit of any
       link is stale
   * - AT-2
     - The run start time lies 10,000 ticks ahead of the timing stream with
       a timeout of 8,000 ticks. Until the first TIME message every link
       looks older than the timeout and all 24 die, so the first slice
       closes by depth with every link dead. A TIME jump forward during a
       run does the same, and a jump back postpones a silent link's death.
     - High
     - The silence limit of AT-1, and an age kept as the lag at capture
       plus the cycles since, which a reload of local time does not move.
     - ``tb_top_dead_time_ahead``, the start 10,000 ticks ahead and the
       first TIME message 3,000 ticks late, with no link dead and every
       slice closed by the watermark. ``tb_top_dead_time_jump``, a link 400
       ticks behind silent twice at 26,524 cycles, with local time moved
       3,000 ticks ahead after the first silence and 3,000 ticks behind
       after the second, and DEAD_LINKS read 200 cycles either side of the
       death that its age sets
   * - AT-3
     - A link lags 1,600 ticks and sends a 24-tick frame, with a timeout
       just over 1,640 ticks. The last frame's trailer arrives at an age of
       1,641 ticks while its hits still wait in the receiver, so the link is
       dead first, a slice that every other link has passed closes, and
       those hits are stale.
     - High
     - The specification's smallest ``LINK_TIMEOUT`` covers the largest lag
       with jitter, backlog, the frame's span and its time on the wire
       (26,524 cycles for 40 us), and the silence limit covers the
       receiver's drain.
     - ``tb_top_dead_last_frame``, a link 1,660 ticks behind at one word per
       tick among 23 busy links ends on a whole frame at 26,524 cycles, and
       every hit of that frame is placed
   * - AT-4
     - The last frame before a silence has a header that is plausible but
       4,096 ticks ahead, and its CRC drops the frame. If the header set the
       link's newest time, the link would die 4,096 ticks late and the
       waiting slice would close by depth.
     - Medium
     - A frame's time counts only once its trailer passes the hit count and
       CRC-16 checks, or when the frame is dropped only for a full receiver
       buffer.
     - ``tb_top_dead_bad_header``, that frame with a window of 2,048 ticks,
       DEAD_LINKS read either side of the death set by the last good time,
       and every slice closed by the watermark
   * - AT-5
     - A commit to a triggered epoch armed 1,000 slices ahead turns early
       dispatch off. A slice that waits for a silent link closes within the
       timeout but then needs its whole emission of 3.0 periods.
     - Medium
     - Early dispatch stops only while a slice of a triggered epoch older
       than the candidate is in the table, and the specification argues why
       lanes held by early records cannot starve the events. A first version
       that stopped it for any triggered slice in the table failed the test
       below, because the streaming slices still open when the target slice
       opened were sent only after their close and ended 2,211 to 2,219
       ticks after their final tick against 2,024.
     - ``tb_top_dead_trig_armed``, full load with 40 us of skew at 26,524
       cycles, a triggered commit armed 40 slices ahead and one link silent
       from slice 12. Every streaming slice before the target is judged
       against both latency clauses, slices that the silent link had not
       passed must have started early, and after the switch events are sent
       and the run drains with every page back
   * - RS-1
     - A port of the buffer manager whose ready comes from a flop could take
       a transfer in the last cycle of the unit's own reset stage, before
       the logic behind it leaves reset.
     - Medium
     - Every unit registers the core reset in two flops of its own, so all
       units leave reset on the same edge. The ready flops of the buffer
       manager's input registers are cleared by the first of its stages,
       so ready rises on the edge that ends the unit reset and never
       earlier.
     - ``tb_buffer_mgr``, every ready low through the reset stage and a
       transfer in the first cycle after it, and
       ``tb_top_core_reset_edges``, link words and timing messages at edges
       4 and 5 of a release, at three seeds
   * - RS-2
     - Registering the ready queue's take would let page assembly see a
       page it has already taken in the next cycle, and a hit that finds
       no page ready truncates its own slice, so a stale offer either hands
       a page out twice or truncates a slice for nothing.
     - High
     - The take stays a same-cycle input. The free lists form the queue's
       next head, pointer and count for no, one and two pages taken, and the
       take only selects among them, so the port is timed in the logic
       class.
     - ``tb_buffer_mgr`` with the no-double-owner assertion, the
       ``free_list`` proof of ``make formal``, and the ``tb_top_adm_dr4_*``
       runs at three seeds
   * - RS-3
     - With lane requests held in an input register, a read could be
       granted ahead of the page writes of a chain already reported final,
       and return stale data.
     - High
     - A lane read is granted no sooner than the cycle after its transfer,
       and the write path retires in order, so a read taken after a
       chain-final report reaches the macros after the reported writes.
     - ``a_data_as_written`` of ``bw_buffer_mgr_bank_sva``, which compares
       every read without an error flag with the last write of its row,
       and the early dispatch tests ``tb_top_ct_*``, whose records the
       reference model checks hit by hit
   * - CK-1
     - Two checkers stop legal runs. The uplink scheduler checker kept each
       lane's last slice and event IDs from reset, so a second run that
       starts below the first run's slice IDs, or whose event IDs restart at
       zero, failed the rising-ID assertions. The slice table checker
       required an event's dead links to lie in its mask, although H7 takes
       every covered slice and a window can straddle a commit that adds a
       dead link.
     - Medium
     - The ID order checks sit in ``bw_uplink_order_sva``, bound at the
       top, and restart at every START. An event's dead mask must equal the
       union of its covered slices' dead masks, and a slice record's must
       lie in its own mask.
     - ``tb_top_restart_ids``, ``tb_top_trig_restart`` and
       ``tb_top_trig_dead_added``
   * - EP-1
     - A trigger 5 ticks into the first slice of a new triggered epoch,
       with ``before`` reaching back into the previous epoch. The lane
       reports the event's completion with the first covered slot, so
       EPOCH[31:16] took the previous epoch instead of the event's own
       (H0).
     - Low
     - The slice table keeps the epoch of the record each lane takes, from
       the scheduler's lane pick, and EPOCH[31:16] follows the newest of
       these in serial-number order. WORST_LATENCY still measures from the
       first covered slice.
     - ``tb_top_trig_epoch_read``, and the emitted epoch check of
       ``tb_trigger_matcher`` against its own model
   * - LW-1
     - HOLD, 64-tick slices, window 8, 24 links at 0.6 hits per tick. The
       run starts 4,000 ticks behind the links, or a TIME message moves
       local time 4,500 ticks forward during a run, or, with 4,096-tick
       slices, every link falls silent and local time moves 12,000,000
       ticks on. The window has pages and slots to spare, so overload is
       never set, and it catches up one window-depth close every 26 cycles
       while the unheld links' receivers overflow.
     - High
     - Under HOLD a live link that has waited beyond the window in 64
       cycles in a row, or waits with more than 12 entries in its receiver,
       is held on its own, until it stops waiting and its receiver holds 12
       entries or fewer. Overload is not set by a wait. Page assembly walks
       only the links that hold a chain of the closed slot, so an empty
       close stops its input for two cycles, and a far slide request lets
       the slice table make up to eight depth closes without a round trip
       through the router, one close every 4 cycles and 4.6 on average. The
       router's close spacing judges heads by whether they wait, not by
       whether they can be granted in that cycle, so closes back to back
       no longer lift it. A receiver of 40 entries fills in 16 ticks from a
       front end that sends ``k + 24`` words in ``k`` ticks, and the front
       end may take 80 ticks to stop, while a catch-up over empty slices is
       paced by their 8-beat records (7.5 cycles a slice on four uplinks)
       and waits for the records of slices that hold hits. A catch-up of
       more than about 16 ticks can therefore still overflow a receiver.
       That needs a change of the specification (a deeper receiver, a
       shorter hold reaction or a window that steps over empty slices) and
       is open.
     - ``tb_admission``, long and crowded waits, with ``a_hold_long_wait``
       and ``a_hold_crowded_wait`` of ``bw_admission_sva``, the catch-up
       phases of ``tb_slice_table`` and ``tb_router``, and at the top level
       ``tb_top_hold_power_cycle``, ``tb_top_hold_ahead_start`` on four and
       two uplinks and ``tb_top_hold_jump_commit``.
       ``tb_top_hold_ahead_jump``, ``tb_top_hold_ahead_short_slices``,
       ``tb_top_hold_ahead_jump_xoff``, ``tb_top_hold_ahead_jump_two_uplinks``
       and ``tb_top_hold_long_silence`` still lose frames and are known
       issues
   * - LW-2
     - HOLD, 16-tick slices, window 16, 0.2 hits per tick. After a long
       XOFF the hold falls, and every front end sends the backlog it kept
       while held, one word per tick. Chains end every three or four hits.
       Each chain end took two entries on the one-per-cycle buffer write
       path, its last page and its descriptor, and the descriptor waited
       for the chain RAM behind lane and release reads, so page assembly
       took about 1.2 items per cycle (``tb_top_hold_backlog`` under
       ``make test``) and held the router. The 40-entry receivers overflow
       with hold low and overload clear.
     - High
     - A chain's last page carries its descriptor as one write, and the
       buffer manager retires it once its bank and the chain RAM have each
       granted their part, in one cycle or two. The chain RAM still serves
       three accesses per chain at one per cycle, so short chains at the
       full link rate can still saturate it.
     - ``tb_top_hold_backlog`` and its slice32, two_uplinks, sparse, pages
       and truncate variants with no frame lost, and the last-page
       checks of ``tb_buffer_mgr`` (final reports, split grants, one write
       per cycle)
   * - CX-1
     - A register read has been answered in the core and its acknowledge
       has passed the synchronizer when ``rst_n`` falls just before the
       ``pclk`` edge that captures the answer. The reset set the error
       flop, and through it the read-data select, inside that edge's
       capture window, so the master could see PREADY with PSLVERR low and
       part of PRDATA zeroed. The clock constraints declared the two clocks
       asynchronous, so no step bounded the delay of the captured request
       and response fields.
     - High
     - The response flops have no reset. An access that a core reset cuts
       off gets its error from the synchronized core state, and the
       acknowledge passes one stage more than that state, so a forced
       acknowledge is never seen first. The request fields follow the bus
       while no request is open, so no reset changes them in flight. The
       constraints keep false paths on the synchronizers' first stages and
       bound the captured fields by one core period.
     - ``a_request_held``, ``a_take_while_requested`` and
       ``a_response_held`` of ``bw_apb_bridge_sva``, ``tb_config`` with
       ``rst_n`` falling between the acknowledge and the capture, and the
       bridge layout of ``make pnr`` with the new constraints

Review of the deeper receiver buffer
------------------------------------

Row LW-1 was mended by deepening each receiver buffer from 40 to 128
entries, kept in a two-port register-file macro, while the catch-up rate
and the hold rules stay as they were. A link that waits beyond the window
is held once it has waited 64 cycles or holds more than 12 entries, and its
front end then stops hits within 80 ticks. Check 4 counts the buffer as 8
pages per link. The change was reviewed in the same way before design work.
Worked step by step, a waiting link holds at most 117 entries when the
64-cycle rule raises its hold and at most about 122 when the 12-entry rule
does, so 128 entries are enough for a live link that waits under HOLD. With
8 pages per link, check 4 needs ``24 x 19 + 16 = 472`` pages at 16-tick
slices and 376 from 80 ticks up, so the reset ``HIGH`` of 6,144 passes at
every slice length. The RX rows are the cases in which hits are still lost,
and the figures that the deeper buffer changes.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RX-1
     - HOLD, 64-tick slices, window 8, four uplinks, ``LINK_TIMEOUT``
       26,524 cycles. Every link sends only idles, one every 4 ticks, and
       link 5 is silent from START, so it is dead 26,527 cycles later. Every
       uplink enters XOFF at tick 2,000 for 12,000 ticks. Slices keep
       closing by watermark and their empty records wait for the uplinks.
       Once every slot is in use no slice opens, the open slices close and
       the window is empty. The slot ring sets overload, and no closed slice
       holds a page, so only links that wait or have passed are held. Link 5
       resumes at tick 5,000 at 0.6 hits per tick. It is dead, so it is not
       a waiting link, and it has passed nothing, so it is not held. With no
       slice open nothing closes, so it is not readmitted before the uplinks
       leave XOFF. Its 128 entries fill in about 150 ticks, and about 5,300
       hits are lost to OVERFLOWS.
     - High
     - Built in admission control. Under HOLD the wait rule (64 cycles or
       more than 12 entries) also holds a dead link whose head waits beyond
       the window, and its 64-cycle count runs on through a death or a
       readmission. Overload and the hold while nothing can drain keep
       ignoring dead links, so a link that never comes back does not keep
       overload set.
     - ``test_dead_wait`` of ``tb_admission``, and
       ``tb_top_hold_dead_resume_xoff``, the case above, with every frame
       of link 5 placed after the stall and no OVERFLOWS count with hits
   * - RX-2
     - HOLD in epoch 0, 16-tick slices, window 8, four uplinks, 24 links at
       0.6 hits per tick. Epoch 1 (TRUNCATE) takes effect at slice ``N``,
       and a commit to HOLD is then armed for ``N + 400``. With the window
       at about ``N + 13``, a TIME message moves local time and the front
       ends 8,000 ticks forward, so every new hit lies in a slice after
       ``N + 500`` of the HOLD epoch. The newest open slice is of the
       TRUNCATE epoch, so no waiting link is held, and waiting sets no
       overload, so nothing is dropped. The 387 closes to ``N + 400`` take
       about 3,100 cycles (8 cycles each with a commit armed), 206 ticks.
       A receiver taking 0.6 hits and one idle every 8 ticks is full after
       about 177 ticks, and the hold that starts when ``N + 400`` opens
       stops hits only 80 ticks later. About 60 hits per link, all of
       slices of the HOLD epoch, are lost to OVERFLOWS.
     - High
     - Under either policy the wait rule holds every waiting link while a
       commit to HOLD is armed. The router keeps the arm's policy beside its
       target and gives it to admission on every link. A head that lies in
       a slice the armed HOLD set will open, at or after its target or,
       while the target's start is being found, at or after the slice the
       search has reached, is never dropped, so the drops of a TRUNCATE
       window that RX-3 brings take no hit of the HOLD epoch. The rule of
       the newest open slice's HOLD is kept too, unlike the proposal, so a
       head of an armed TRUNCATE epoch is still held under a HOLD window.
     - ``test_armed_hold`` of ``tb_admission``, ``tb_router_addback`` with
       the armed HOLD links and the drops of heads before, at and after a
       target, during the search and for a TRUNCATE commit, and
       ``tb_top_hold_truncate_epoch_catchup`` and
       ``tb_top_hold_truncate_epoch_one_slice``, the case above, with no
       frame lost and every hit of the HOLD epoch placed
   * - RX-3
     - TRUNCATE, 16-tick slices, window 1, four uplinks, 24 links at 0.6
       hits per tick with an idle every 8 ticks. A TIME message moves local
       time and the front ends 9,000 ticks forward. No link is held,
       waiting sets no overload, and the uplinks pace the 562 empty closes
       at about 7.5 cycles each, so the slot ring stays clear of its
       reserve and no waiting hit is dropped. The receivers fill, and at
       seed 1 13 frames (203 hits) of 8 links are lost to OVERFLOWS. No
       slice is flagged, so the back end gets records that look complete
       with hits missing, where TRUNCATE should lose whole, flagged slices.
       With a window of eight the slot ring sets overload and nothing is
       lost.
     - Medium
     - Built in admission control and the router. Under TRUNCATE a waiting
       link, dead or live, whose receiver holds more than 96 entries sets
       overload and keeps it set, except while the link is held or a commit
       to HOLD is armed (see RX-2), so the idles that fill a held receiver
       after a commit from HOLD to TRUNCATE truncate nothing. The existing
       drops, the latest dropped time and the clear
       rule do the rest. In the drop state closes are spaced by 64 grant
       cycles. Each close stops the grants for 4 cycles and the drops for
       about 3 more, so with the former 22 cycles each of 24 waiting links
       was served at about 0.91 items a tick, and now at about 1.12. 96 is
       safe: overload comes 3 cycles after the level passes 96, the drops
       2 cycles later, and the router takes the link within 12 cycles that
       may drop plus about 7 for a close, so at most about 25 words arrive
       at one a cycle and the buffer holds at most about 122 entries. A
       link starts to wait with at most about 40 entries and a normal wait
       lasts under 64 cycles, which adds at most 29 words, so 96 is not
       reached outside a long catch-up. The largest level seen was 99 in
       the case above, and 98 with every front end sending an idle whenever
       it had nothing else over a 30,000-tick jump, where 22-cycle spacing
       reached 128 and lost frames.
     - ``test_full_wait`` of ``tb_admission``, ``a_full_wait_overload`` of
       ``bw_admission_sva``, ``test_close_spacing_drop`` of ``tb_router``,
       ``tb_top_truncate_long_jump_one_slice`` at three seeds, the case
       above, and ``tb_top_truncate_long_jump_busy``, the 30,000-tick jump,
       each with no frame lost to a full receiver and every dropped hit
       counted as TRUNCATED in a flagged slice, and ``tb_top_overload`` with
       0 slices truncated
   * - RX-4
     - HOLD, 16-tick slices, window 8 (128 ticks), four uplinks,
       ``LINK_TIMEOUT`` 120,000 cycles. Every link is silent for 600 slices
       and resumes at time ``T``. Link 0 sends 0.8 hits per tick, link 1
       only idles, the others 0.6 hits per tick, and every held front end
       sends an idle every 8 ticks. All links wait, are held, and stop hits
       by about ``T + 60``. The catch-up over 600 empty slices takes about
       4,500 cycles, so link 1 holds idles from ``T`` to ``T + 300`` and
       link 0 about 48 hits up to ``T + 60`` and then idles. Once the
       window reaches ``T`` every link is granted once per 12 cycles, and
       link 1's head gains 8 ticks a grant against about 1.25 for link 0.
       After 19 grants (228 cycles) link 1's idle at ``T + 152`` lies beyond
       the window while link 0's head is near ``T + 24``. Its window-depth
       closes then come about every 26 cycles, in which link 0 takes about
       two items while the window moves 16 ticks. Link 0's hits from about
       ``T + 24`` to ``T + 60`` (about 29) and about 17 hits of every other
       link are stale, although their trailers were presented more than
       1,200 cycles before the idle that closes their slices, where the
       allowance is 506 cycles.
     - High
     - A close gate in the router. Under HOLD no slice closes by window
       depth while a live link whose receiver holds more than 12 entries
       has its head in it or before the window. The router compares the heads with the end of
       the third oldest open slice of its window copy, withdraws its slide
       requests while the gate stands, and the slice table drops a far
       credit it has taken. The crowded link is still granted, so the gate
       lifts once its receiver has drained, and the link asking for the
       close is held by the wait rule meanwhile.
     - ``test_close_gate`` and ``test_close_gate_one_slice`` of
       ``tb_router``, the gated catch-up of ``tb_slice_table``,
       ``tb_top_hold_truncate_epoch_one_slice`` with one open slice,
       ``a_depth_close_gated`` of
       ``bw_close_gate_sva`` in the top-level tests,
       ``tb_top_hold_replay_sparse``, the case above, with every hit
       placed, and ``tb_top_hold_long_silence`` at three seeds
   * - RX-5
     - Figures derived from the 40-entry depth stay in the specification.
       The window-depth allowance of 506 cycles (also used at START) counts
       39 entries ahead of a hit, and with 128 entries it is
       ``5 + 129 x 12 + 3 + 6 = 1,562`` cycles, plus any cycle that the
       macro's registered read adds between a commit and the router. The
       1,000 cycles after overload clears cover 40 entries in each of 24
       receivers, and become ``24 x 128 / 2 + 1,562 = 3,098`` cycles. For
       example, after an XOFF stall that ends 100 ticks after the hold rose,
       overload clears while every receiver still holds about 85 entries,
       which take about 1,020 cycles to pass at two items per cycle. A
       slice that closes 1,000 to 3,100 cycles after the clear by another
       reason than the model's then fails its test, although either reason
       is correct. The 28 free entries of the hold release rule become 116.
     - Medium
     - The figures were restated for 128 entries. The window-depth
       allowance is 1,562 cycles, the drain allowance after overload clears
       is 3,100 cycles, and the hold release rule leaves 116 free entries.
       The cycles from a frame's commit to the router did not change.
     - The reference model's allowances in ``tb_top_adm_catchup_hold``,
       ``tb_top_hold_ahead_jump`` and ``tb_top_hold_release_burst``, and
       the level and full checks at 128 entries in ``tb_link_rx``
   * - RX-6
     - HOLD, 16-tick slices, window 8, four uplinks always ready,
       ``LINK_TIMEOUT`` 1,924 cycles. 23 front ends send 0.6 hits per tick
       and lag 3 to 8 ticks, and link 5 sends 0.85 hits per tick and lags 30
       ticks. After 512 ticks and 120 ticks of idles, a TIME message moves
       local time and the front ends 9,000 ticks forward. Every link waits
       beyond the window and is held, and link 5 falls silent for good once
       its hold has taken effect, while the frames it sent after the
       message wait in its receiver. Its age and silence are taken at the
       receiver input, so it is declared dead while the window is still
       catching up, its slices close without it, and 22 to 48 of its hits
       are counted STALE. A buffer that filled during a wait and drains
       behind busy links for up to 1,536 cycles, longer than the silence
       limit, loses hits of a silent link in the same way.
     - High
     - Built in the router and the tracker. The router flags each link
       whose receiver holds a committed item or whose head register holds
       an item, one cycle later, and the tracker declares a link dead only
       once that flag has been low for 8 cycles, beside the age and silence
       rules. The link's last item then leaves its head 11 cycles before the
       death, so the watermark close that the item's own time decides comes
       first, and the close that only the death allows sends its token into
       the router behind the item. The early-dispatch forecast keeps its
       terms.
     - ``phase_pending`` of ``tb_watermark``, ``test_pending`` and the
       every-cycle flag check of ``tb_router``, the closure proof with the
       new input, ``a_dead_only_expired`` and ``a_expired_dead`` of
       ``bw_watermark_sva``, ``tb_top_hold_dead_catchup``, the case above,
       and ``tb_top_hold_drain_silent``
