Birdwing-TSB microarchitecture
==============================

The block is one clock domain at 600 MHz with a small APB bridge on
``pclk``. Hits flow from the link receivers through a two-item-per-cycle
router into per-link staging pages, and from there into a shared page
buffer of four SRAM banks. A slice table owns the window of open slices and
decides when each closes. Closed slices are read back by four formatter
lanes, one per uplink, and sent as records.

::

   24 x PHY --> link receivers --> hit router --> page assembly ---------+
                    |                 ^   |                              |
                    |                 |   v                              v
                 local time       slice table <---- flush done ---- buffer manager
                    ^                 |   |                           (4 banks)
   timing stream ---+                 |   +--> release -------------->   |
                                      v                                  v
   4 x AXI4-Stream <-- uplink scheduler <-- formatter lanes (4) <-- page reads
                           APB4 (pclk) --> bridge --> configuration, monitor --> irq

Time and numbering
------------------

Every stored time is a 48-bit tick count. Receivers extend the 24-bit
front-end timestamps against the local time kept by ``bw_timebase``, which
is loaded at run start and by TIME messages and then counts one tick every
15 cycles. Hot paths never compare two 48-bit times in the same stage as
they are formed. The router subtracts the window base in a stage of its
own, producing a 16-bit offset plus before-window and beyond-window flags,
and compares only offsets after that. No unit hands a base-relative time to
another unit, because the base moves at every close.

Slice IDs are 32 bits and consecutive. The slot of a slice is its ID modulo
32, so the slice table needs no allocator.

.. list-table:: Sizes
   :header-rows: 1

   * - Item
     - Value
   * - Links, uplinks, formatter lanes
     - 24, 4, 4
   * - Slice length
     - 16 to 4,096 ticks
   * - Window depth
     - 1 to 16 open slices
   * - Slice table slots
     - 32
   * - Pages
     - 8,192 of 16 hits, four banks of 2,048
   * - Receiver buffer
     - 128 entries per link
   * - Ready queue
     - 16 page numbers

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Instances
   * - Link receiver
     - ``bw_link_rx``
     - 24
   * - Local time
     - ``bw_timebase``
     - 1
   * - Hit router
     - ``bw_hit_router``
     - 1
   * - Page assembly
     - ``bw_page_assembly``
     - 1
   * - Buffer manager
     - ``bw_buffer_mgr``
     - 1
   * - Slice table and reorder window
     - ``bw_slice_table`` (with ``bw_slice_table_commit``,
       ``bw_slice_table_window``, ``bw_slice_table_slots``,
       ``bw_slice_table_events`` and ``bw_slice_table_latency``)
     - 1
   * - Trigger matcher
     - ``bw_trigger_matcher``
     - 1
   * - Admission control
     - ``bw_admission``
     - 1
   * - Watermark tracker
     - ``bw_watermark``
     - 1
   * - Formatter lane
     - ``bw_formatter`` (with ``bw_formatter_pairs``, ``bw_formatter_walk``,
       ``bw_formatter_filter`` and ``bw_formatter_emit``)
     - 4
   * - Uplink scheduler
     - ``bw_uplink_sched``
     - 1
   * - APB bridge, configuration and epochs
     - ``bw_apb_bridge``, ``bw_config``
     - 1
   * - Counters, histogram and interrupts
     - ``bw_monitor`` (with ``bw_monitor_links`` and ``bw_monitor_stats``)
     - 1

Shared pieces are ``bw_pkg`` (widths, packed structs, enums and the
shared functions below), ``bw_reg_pkg`` (register map), ``bw_ram_1p`` and
``bw_ram_2p`` (one-port and two-port RAM wrappers with their own simulation
models of the PDK macros), ``bw_sync`` and
``bw_reset_sync``, ``bw_reset_stage``, ``bw_fifo``, ``bw_crc16``, ``bw_crc32``, the SECDED
encoders and decoders and ``bw_rr_arb2``. Assertions sit in ``bw_*_sva``
checkers bound to each unit.

The core reset leaves ``bw_reset_sync`` in the top and then passes a
``bw_reset_stage`` of ``ResetStages`` (two) flops inside every unit, whose
output ``local_rst_n`` clears that unit's logic. Every unit therefore
leaves reset on the same edge, and the reset net of a unit starts at a flop
of its own, so its release is timed as a path from a flop placed in the
unit rather than across the die. The buffer manager splits its stage into a
root and one stage per region (see Buffer manager). The APB side of the
bridge keeps its own synchronizer on ``pclk``.

The one-port RAM wrapper returns a read word in the cycle after the read
and holds it until the next read, because the macros leave their output
undefined after a write or an idle cycle. Its read flag selects between the
macro output and the held word for every bit, so it is kept in one copy per
eight output bits, each marked keep so that synthesis does not merge them.
The two-port wrapper, which the receiver buffers use, has one write port
and one read port, and its read is registered. Both wrappers keep an array
of 4,096 bits or fewer in flops and tile a larger one from macros. The
two-port wrapper keeps the bits past the last whole macro column in a flop
array beside the macros, and ties the macro's write mask to ones.

.. list-table:: RAMs
   :header-rows: 1

   * - RAM
     - Words x bits
     - Instances
     - Macros each
     - Wrapper
   * - Page data of a bank
     - 2,048 x 576
     - 4
     - 15 ``fakeram7_2048x39``
     - ``bw_ram_1p``
   * - Page descriptors of a bank
     - 2,048 x 39
     - 4
     - 1 ``fakeram7_2048x39``
     - ``bw_ram_1p``
   * - Chain descriptors
     - 768 x 62
     - 1
     - 6 ``fakeram7_256x32`` (three rows of two)
     - ``bw_ram_1p``
   * - Receiver buffer
     - 128 x 68
     - 24
     - 1 ``fakeregfile_128x64`` and 128 x 4 flops
     - ``bw_ram_2p``

The two-grant arbiter finds the first two requesters at and after its
pointer and before it from prefix counts, and gives each grant both as an
index and one-hot. Its pointer is a mask of the positions at or after it.
The next mask is the prefix flag of the last grant's search shifted up by
one, so it is formed beside the grant muxes and not from the grants.

The package holds the searches and time arithmetic that several units
repeat. ``lowest_onehot`` keeps the lowest set bit of a vector through a
prefix OR, and ``onehot_index`` encodes a one-hot vector. Both work on 32
bits, and a narrower caller zero-extends its vector, so synthesis removes
the unused positions and the depth follows the caller's width.
``split_time_difference`` subtracts two 48-bit times in three 16-bit parts
side by side, the upper two formed both with and without the borrow of the
part below, and ``join_time_difference`` picks them by the borrows.
``time_at_or_after`` compares two times in the same three parts. The
arbiter encodes its grants with ``onehot_index``, the router compares each
head with the armed commit's target start and the search's start through
``time_at_or_after``, and the formatter lanes form their window bounds with
``split_time_difference``. The router's own package adds ``time_order``,
which gives the three part compares of two times for a register, and
``time_after``, which joins them after it.

Link receiver
~~~~~~~~~~~~~

The receiver decodes the PHY word stream, keeps lock, and checks each frame
with its trailer before any of its hits becomes visible. Hits are written
into the link buffer as uncommitted entries and the commit pointer moves
only when the trailer's count and CRC-16 match. A failing frame is rolled
back by restoring the write pointer. Idles become time markers in the same
buffer, in order with hits. Every count that a commit, rollback or pop can
leave is formed from the buffer's registers, so the frame decision only
selects one. The full flag that the frame decision reads is a register, and
so is the buffer's non-empty flag, which drives ``rx_rtr_valid``. It is
formed beside the visible count from equality terms of the counts, apart
from the count adders. The
total of visible and uncommitted entries only steps by one, or falls to the
visible count at a rollback, so the next flag is selected from compares of
the present counts with the limit and one below it. A write is registered
and stored in the entries in the next cycle, and a head entry still in that
register is read from it. Timestamp extension and the plausibility check
are pipelined over two stages so that no 48-bit add feeds a compare in the
same cycle.

The frame decision starts from registers, because its outcome drives the
buffer's pointers and counts in the same cycle. The word kind reaches it as
one flag per kind, each set only for a valid word. The trailer's count
check and the malformed-hit check are formed a stage earlier for each thing
the word ahead can do to the frame (start it, add a hit, or leave it), and
that word's decision selects one. The accepted time is loaded a cycle after
the accept from the capture register, which already holds it. The check
against the last accepted time is therefore registered three times: against
the time of the word ahead, against the capture register, and against the
time held. The decision stage picks one with registered copies of the
accept, kept apart from the 48-bit load enable. The frame times are loaded on every
header and hit word rather than on the decision. A word that is not taken
leaves the frame skipped or closed, and the next header loads them again
before they are read. Those loads, and the load of the hit count at a
trailer, take kept copies of the header, hit and trailer flags, so the
frame decision does not wait behind the buffers of their enables.

The CRC-16 runs one stage after the word. Because the CRC is linear, the
word's own term is formed from the word register and registered, and the
CRC register only adds it to its own shifted value. A trailer in that
stage meets the CRC of every word before it, so its check reaches the
decision stage in the same cycle as a check formed one stage earlier.

The buffer holds 128 entries of 68 bits: the item kind, the 48-bit tick
time and the 19-bit payload. Hits stay uncommitted until their trailer has
been checked, so up to 16 entries can belong to a frame that is still being
received. The depth is set by a link whose items wait beyond the window
under HOLD (see HOLD in the specification). The buffer takes everything a
waiting link's front end can send until its hold takes effect, so the
length of a catch-up does not matter. The depth also enters the
window-depth allowance (see below), because every entry ahead of a hit is
one more grant that the hit waits for.

A buffer of 128 x 68 bits is 8,704 bits, more than the 4,096 that the
project keeps in flops, so it sits behind ``bw_ram_2p``. The wrapper places
64 bits of each entry in one ``fakeregfile_128x64`` register-file macro
(one write port, one read port, 8.36 x 33.6 um) and the other 4 in a
128 x 4 flop array beside it. The 24 receivers hold 24 macros and
24 x 128 x 4 = 12,288 bits of flops for their buffers.

The time is stored whole. The hits of one frame could share their header's
time and keep only their 8-bit offset, but every idle carries a time of its
own, and a held link that keeps sending idles fills the buffer with them, so
a store of frame and idle times would still need 128 entries. Storing only
the low bits of each time and rebuilding the rest against local time after
the buffer fails for an entry that waits longer than half the range of the
stored bits, and an entry can wait without limit while every uplink is in
XOFF. A short difference from the previous entry with an escape for large
steps needs a side store for the escapes, which either has 128 entries or
makes the buffer full before 128 entries, against the overflow rule of the
specification. None of these fits an entry into the macro's 64 bits without
changing what is seen at the ports, so the entry keeps its 68 bits and the
4 bits past the macro's width stay in flops.

Newest time
^^^^^^^^^^^

The receiver also reports, for the tracker's dead-link rule, every word that
sets the link's newest time. This is taken at the receiver input, beside
the frame decision, and not from the buffer, so a stalled router or a full
buffer never ages a link. A capture is offered by an idle accepted as a
time marker (with its extended time) and by a trailer whose count and CRC-16
pass (with the time of the frame's last hit, or the header time when the
frame has no hits). A frame dropped for a full buffer is followed to its
trailer in a frame state of its own, counting its hits and running its CRC
without writing them, and its trailer offers a capture when both checks
pass. No error is counted for it beyond the one overflow. Every word that
fails a check offers nothing, so a corrupt header never moves the newest
time.

Each word carries the local time it was extended against through the
decode stages, so the lag is taken against exactly that time even when a
TIME message reloads local time meanwhile.

.. list-table:: Capture pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - Capture
     - Register the time and the word's local time for every word, and the
       idle's checks apart from the trailer's result, so the late frame
       decision only reaches the valid bit
   * - Compare
     - Compare the time, in halves, with the newest time and with the
       capture one stage ahead, and subtract the time from local time in
       three 16-bit parts, the upper two with and without the borrow
   * - Newest
     - Keep the time only if it is later than the newest time of the run,
       picking the compare against the capture ahead when that one was kept
   * - Lag
     - Let the borrows pick the parts. A time ahead of local time gives a
       lag of zero, and a lag of 2^29 ticks or more is marked to saturate
   * - Low product
     - The low 20 bits of ``16 x lag - lag`` with the constant 8 in the low
       four bits, and a compare of the lag with 286,331,153 ticks, from
       which the product passes 32 bits
   * - Age
     - The upper 12 bits, or 2^32 - 1 when marked to saturate, to the
       tracker

The receiver forgets its newest time at START (``st_rx_run_start``) and drops
the captures still in its pipeline. It keeps the newest time through a lock
loss, so a front end that resends older hits after a lock loss does not
reset its age. The capture reaches the tracker 9 cycles after its word was
presented, and the constant 8 stands for the cycles the age has already
grown by then (see the tracker below).

Hit router
~~~~~~~~~~

Each cycle the router grants up to two items from two different links in
round-robin order. Before the arbiter, each link's head item is compared
with the end of the newest open slice. A head beyond the window is not
granted, and if its link is in the next slice's mask, in an open slice's
mask or in the mask of its own slice (below) the router asks the slice table
to slide the window. This keeps a waiting item out of the in-order
pipeline, so close tokens are never stuck behind it.

Grants and the drops of waiting heads each have a round-robin pointer of
their own, which moves only when a pick of its kind is taken. Both searches
run every cycle on the heads' requests as they stand, and the credit, token
and drop checks only decide which picks are taken, because they arrive too
late to gate the requests. The one-hot grants drive the item mux and the
head pops without a decode. Each head's wait flag, grant request and drop
request are registers, loaded from the next state of the head's flags, the
running flag, the registered window union, the drop permission and the links
in flight. Both searches and the item mux behind them therefore start from
flops, and the checker asserts that each of the three equals its rule
applied to the present flags. The head compares with the window end and the
far end are made in three parts side by side, like its compares with an
armed commit's target.

The slide request carries a window tag. The slice table moves its tag with
every open the router takes and with every new next-slice set, and sends
it beside the next mask. The router registers the tag with the mask, and
its window end moves in the same cycle as the tag. A request is raised only
when the tag did not change between the head compare and the mask, and it
returns the tag it was formed against. The table closes by window depth
only while that tag equals its own, so a request formed against an older
window is ignored whatever the router's latency.

A request tagged this way is spent by the close it causes, because the open
that follows moves the tag, and the next request needs the new end to reach
the heads. That round trip takes 8 cycles. To catch up faster, the router
also raises a far request (``rtr_st_far``) for a fresh waiting head of a
link in the next slice's mask that lies at or after the far end, the window
end plus ``FarSlices`` (8) times the newest slice's length. The far end is
registered from the window end with the low 16 bits added and the upper
part picked by their carry, and each head is compared with it in a register
of its own, a cycle behind the beyond compare, so the head register's path
does not grow. The far request is raised only while no commit is armed,
because only then do the next 8 slices all open with the newest slice's
length, and it carries the same tag as the beyond request.

The table keeps a far request of its own tag as a credit of depth closes.
After ``j`` further opens the head still lies beyond the newest open slice
for every ``j`` up to 8, and the tag moves at least once per open, so the
credit lasts until the tag has moved 8 times since the request (a 4-bit
count). It is not taken while an open is offered, and it is dropped, and no
far request taken, while the run is not running, a commit is armed or being
armed, or waiting hits are being dropped (``st_rtr_drop_waiting`` or
``rtr_st_drop_busy``), because those are the only ways a far head can leave
or the next slices can change length. The next slice's mask changes only
with an armed commit, so the links that the request rests on keep waiting.
The credit is also dropped while the router asks it to (``rtr_st_depth_hold``),
which it does while the close gate below stands and, with a small window,
while a crowded link's head lies short of the far end. That term enters only
the credit register's input, so the table's close decision path does not
grow.
With the credit a depth close follows the previous open as soon as the open
is taken, and the router's close acceptance sets the pace. The router takes
the next close in the cycle the previous token leaves the outcome stage,
unless a token already stands at the output, so a close is taken every 4
cycles, with a refresh of the credit every 8 closes, or about 4.6 cycles a
close. The uplinks then set the pace of a long catch-up, since an empty
slice's record is 8 beats.

A close stops the grants for 4 cycles and the drops of waiting heads until
the next slice opens, about 3 grant cycles more. While waiting heads were
dropped within the last 64 cycles, the router therefore takes a close only
after 64 cycles in which it could grant have passed since the previous one,
so about 61 of every 68 cycles can drop and each of 24 waiting links is
served at about 1.1 items a tick, more than the one word a tick that a
front end may send. Otherwise, while some head does not wait beyond the
window and no head waits at or after the far end, the close waits for 22
such cycles. The head
tests use the registered beyond and far flags and the valid bit alone, not
the freshness that a grant needs, because closes back to back keep every
head stale and would otherwise lift the spacing themselves. Without this
spacing, back-to-back closes under TRUNCATE starve the drops, and after a
catch-up under HOLD the receivers that filled while their links waited
overflow. While every head waits beyond the window under HOLD there is
nothing to grant, and while a head waits past the far end its receiver
fills until the window has moved, so closes are then taken at once.

The subtract stage forms the offset and flags, and the classify stage
compares the offset with the starts of all open slices in parallel. The
offset is the difference of the low 16 bits of the time and the base. The
before-window, beyond-window and pre-run flags come from
``time_at_or_after``, so no subtract or compare in the stage runs across
the full 48 bits. The router keeps its own copy of the window. Opens are
applied at once. The pending open is registered twice, one copy for the
arbiters and heads and one for the window itself. The end of an opened
slice is formed in parts. The cycle the open is taken adds the low 16 bits
and registers each upper 16-bit part of the start with and without one
added. In the next cycle, when the window copy takes the open, the carries
pick the upper parts. The new base is selected from the starts
of the first two entries, the opened slice and the window end by terms of
the valid bits alone, so it does not wait for the shift of the entries. A close
travels as a token in order with items, and the window copy changes exactly
when the token passes classify, with bubbles behind it so that no item is
classified against a stale base. A hit is placed, or dropped and counted as
stale, masked, truncated or pre-run. The item's full time goes to the
watermark interface when it leaves classify. Beside the times the router
sends the tracker a pending flag per link, registered from the receiver's
valid and the head register's valid, so a link whose items have not all
left its head is never declared dead.

The pipeline never stalls. Items for page assembly go into a six-entry
output buffer whose last entry drives the page assembly port. Every cycle in
which the arbiter may grant takes one credit of the buffer, and the outcome
stage gives the credit back when that cycle pushed nothing, so the grant
depends only on the credit register and never on this cycle's ready. Six
entries cover the five cycles from a credit taken to the buffer entry freed
when page assembly takes it, so the router keeps its two items per cycle
while page assembly is ready. While page assembly holds the buffer full for
a close walk, grants stop and waiting heads are dropped at the arbiter
under TRUNCATE as before. A close is accepted only while no token waits
behind the buffer's output register, so at most two closes are outstanding.

The router keeps, for each link, the start of the newest slice in which it
placed an item of that link since the run started. The subtract stage
compares the item time with it in parallel with the base subtraction, and
an item before it is stale. After a lock loss a front end can send times
from before its newest slice, and without this rule page assembly would
start a second chain for a slot and link whose chain may already be final.
The outcome stage registers each placed item's link and slice start, and the
table entry is written from that register a cycle later, because the outcome
decides too late to enable a 48-bit entry of each link. A link is granted
again no sooner than three cycles after its last grant, so its next item
can meet the write in that register, and the subtract stage then takes the
registered start in place of the table entry.

A head beyond the window is judged by the mask its own slice will open
with. The router takes the target of each commit request on its way to the
slice table, and once the table has armed it, steps from the slice after
the newest one opened to the target, one slice every two cycles, adding the
newest slice's length. Every slice before the target has that length, because only
one commit is armed at a time. Each head is compared with the target's
start, and a head at or after it waits if its link is in the armed mask,
and otherwise if its link is in the next slice's mask. A head whose link is
in an open slice's mask waits in either case. While the search
runs, the head is compared with the slice it has reached instead, so a head
before it is judged at once, and a later head whose link is in only one of
the masks is held back until the search ends. The search runs far faster
than time, so it passes the heads within a few cycles. The start of the
slice it has reached is kept in three more registers, one for each group of
eight links, and each head is compared with its group's copy so that no
register bit drives all 24 compares.

The router also keeps the policy of each arm request beside its target, and
takes it with the target when the table accepts the arm
(``st_cfg_arm_done`` with ``st_cfg_arm_accepted``), so the slice table
needs no new port for it. A head that the armed set judges, or may judge
while the search has not passed it, is flagged when that policy is HOLD.
The flag is registered with the head's wait judgement, and a flagged head
is neither granted nor dropped directly while it waits, so the drops under
a TRUNCATE window never take an item of the HOLD epoch. Admission gets
``rtr_adm_armed_hold`` on every link while a HOLD set is armed, registered
from the arm, and applies the wait rule to all of them under TRUNCATE.

Every waiting head asks for a slide. A link that a commit adds back may be
in none of the open slices' masks, and a link that a commit removes is, once
the target has opened, in the masks of the older open slices only. When
every other link of those masks is dead no watermark close comes, so
without the request the window would stay where it is while that link's
receiver fills. A head held back by the search asks by the next slice's
mask or an open slice's mask until it is judged. The open slices' mask is
the router's registered union, so the request adds no logic to the
arbiter's path.

Nothing that the slice table changes in a cycle reaches the arbiter request
in that cycle. The wait judgement of each head is registered with its
window compare, and a changed next or armed mask clears the head's
freshness for a cycle. The permission to drop waiting heads is registered
too, and a grant is taken only if the present permission still allows it,
so a withdrawn permission costs one grant cycle. A head dropped at the
arbiter is reported a cycle later, read from the head register, which the
receiver refills only at the end of that cycle.

Under HOLD the router holds window-depth closes back while a crowded live
link (``adm_rtr_crowded`` from admission) has its head in the oldest open
slices. Otherwise a link far ahead could close the slice under that head,
and the hits still in the crowded link's receiver would be stale. The bound
is the end of the third oldest open slice of the router's window copy, or
the window end with three or fewer open, taken into a register. The table
can decide a close while up to two earlier closes have not reached the
copy, so the third slice covers the oldest open slice that the table sees.
A flag per link compares the head register with the bound. It keeps its
value while the head register refills after a grant, because the link's
next item is no older, and clears once the receiver is empty. A head before
the window sets it too, and leaves at its next grant.

The gate is a register of the OR of the crowded links' flags. While it
stands the beyond and far requests are withdrawn, and the slice table drops
a far credit it has already taken (``rtr_st_depth_hold``), so no depth close
is decided in the cycle after the gate rises. A catch-up then starts
again from a new far request. The crowded link is still granted, so the
gate lifts once its receiver has drained to 12 entries or its head has
passed the bound. Meanwhile the link asking for the close waits and is held
by the wait rule. The gate does not touch watermark closes, forced closes or
run stop. A depth close can be decided from the fourth cycle after the
level falls to 12, a cycle behind the hold release, because every term of
the gate is taken from a register.

With three or fewer slices in the copy the bound is the window end. A new
end reaches the gate two cycles after the beyond compare has used it, so a
request could close a slice that has just opened before the gate has
compared the heads with its end. The router therefore withdraws the beyond
request for the two cycles after an open that moves such a bound while any
link is crowded. A far credit closes a slice as soon as its open is taken,
so with a small window the table can be up to two slices ahead of the
copy's window end. While the bound is the window end and a crowded link's
head lies short of the far end, the router also asks the table to drop the
credit. The far request itself stands, and the catch-up goes on by beyond
requests, which the gate judges in time. Both terms are registers of
registered inputs (the open of the copy, the count compare taken with the
bound, the crowded links and the far compares).

Page assembly
~~~~~~~~~~~~~

Page assembly holds one 16-hit staging page per link. A link only moves
forward in time, so it fills one slice's chain at a time. A hit or marker
for a later slot finalizes the current chain first. A page number is taken
from the ready queue when a page starts, so a full page can be written with
the next page number already known, and closing a slice never needs a free
page. A close token finalizes every chain still in its slot and then sends a
flush token down the ordered write path. When a hit finds no page ready, its
slice is truncated and the hit dropped, so no item ever waits for a page
inside the pipeline.

A chain descriptor is written only when its chain is finalized, by a later
hit or marker of the link or by the close of its slot, and never while the
chain still grows. The descriptor write therefore marks the chain final.
The descriptor travels with the chain's last page as one ``WR_LAST`` write,
so a chain end takes one place in the write queue and on the buffer's write
path. A page with a next page goes as ``WR_PAGE``, and no write carries a
descriptor alone.
Every page taken from the ready queue is also reported to the slice table on
``pa_st_page_valid`` with the slot of the hit that starts it, up to two per
cycle and one cycle after the take, so the table can count the pages each
slice holds.

The per-link state is read and written in different stages. The read stage
takes each accepted item's chain state and truncated flag from the flops,
and the decide stage places the hit, takes pages and writes the state back.
When the decide stage writes the chain of a link that the read stage is
reading in the same cycle, the read stage takes the new value from the
decide stage instead. The slot compares are made in the read stage and
do not wait for the close walk's select. An item's slot is compared with
the chain that its own link selects, because no item is taken during a
walk. The walked slot is compared with every link's chain before the
walked link picks one result. The staging words are read in the decide stage
itself, because only that stage writes them. Writes leave through a
16-entry queue. The router is held while the entries already in the queue,
plus those claimed by the decide stage and the read stage and two more for
the items the router may hand over next, would not fit. A lane pushes at
most one write per cycle, a finished page or a chain's last page. The
decide stage claims one entry for each chain it may end or page it may
fill, judged from its registers alone, so the bound needs no decision of
that stage. The read stage claims one for every item and walk step.

The close walk visits only the links whose chain is in the closing slot.
In the cycle after the close token, every item ahead of the token has
written its chain, and the walk registers the set of links with an active
chain in that slot. It then steps through the set, lowest link first, with
the next link found from a register each cycle. A close token comes only on
lane 0 with lane 1 empty, and input stops from the cycle after the token
until the flush is pushed, so every link of the set still holds its chain
when the walk steps it. That stop takes two cycles for a slice with no chain
left and k + 2 cycles for a slice with k chains.

Buffer manager
~~~~~~~~~~~~~~

Pages are numbered {bank, row}. A bank row holds the 16 hit slots as eight
(72,64) SECDED codewords in a 2,048 x 576 RAM, and the page descriptor (next
page, hit count, first tick) as one (39,32) codeword in a 2,048 x 39 RAM,
both tiled from ``fakeram7_2048x39`` and sharing an address. Keeping the
descriptor in its own macro column lets a release rewrite a next pointer
without touching hit data, because the macros have no write mask.

Free pages come from a never-used counter and from linked free lists
threaded through the descriptors, so the RAMs need no initialization after
reset. Chases walk the lists into a 16-entry ready queue that hands out two
page numbers per cycle. A list has one owner at a time. A release splices a
chain onto a list that no chase is reading, and keeps the list until its
tail write has reached the bank. Each bank arbitrates round-robin between
page writes, lane reads, chases and release writes. The granted access is
registered in front of the data macros. The descriptor macro takes the access
in the grant cycle instead, because a single macro needs no fan-out stage.
The write data register of a bank loads whenever the write path asks for
that bank, because the grant arrives too late to enable every data flop.
Both macro words are registered as they leave the RAM, and the SECDED decode
of page data and descriptor has a stage of its own after that register, so
no path runs from a macro output through a decoder. Each RAM still sees the
accesses in grant order, and a bank read is in its decoded flops four edges
after its grant cycle begins.

A START that the configuration unit acts on restarts the free pages. The
restart waits for the chases in flight and any splice to finish, starts no
new one meanwhile, and then empties the lists and the ready queue, sets the
never-used counter to zero and the page counts to 8,192 free. No slice
holds a page then, so pages stranded by an uncorrectable chain descriptor
and pages of abandoned lists come back. The request leaves the configuration
unit when START is written, ahead of validation, so the ready queue is full
again long before the first slice opens.

Chase results are registered again near the free lists before a list uses
them, so the page counts and the ready queue start from a flop on that side
of the macro field, at the cost of one cycle per chase. The never-used pages keep an entry
for a chase whenever a list could start one, whether or not a splice claims
it, and take their room from the previous cycle's queue, chases and pushes,
so their push starts from registers and depends on neither the release
engine nor the round robin. Takes and chase results only add room, which is
used a cycle later. The push does not read the never-used counter or the
room directly. Flags for one and for two pages left, and for one and two
entries of room, are compared on the next state and registered, so the push
is formed from four flops.
The used and free counts are each kept in two registers, one formed with
the splice of this cycle and one without, and the registered bank grant
picks between them in the next cycle. Both forms are computed from both
registers, for 0, 1 and 2 never-used pages pushed, so the grant flop, the
never-used push and the late bank grant only select. The pops of the chase
results enter as their registered count, which the checker asserts equals
the pops in the ready queue's push. Each count is split at bit 4. The lower
part is a short sum of the low bits, and the upper part is formed for every
carry out of it, from -2 to +1, so the never-used push reaches only the
lower sum and the carry select. The release engine keeps the head of its
queue in a register, so the released chain's fields start from a flop. The
pops and the pages of an abandoned list are counted when the chase results
are registered, which is exact because a list under chase keeps its page
count until its result is used. The late error flags of the results only
select among the lists' counts and the sums of pairs of counts added a cycle
before. At most two never-used pages are pushed in a cycle, which the
checker asserts.

The chain descriptor RAM holds head, tail, page count and hit count for each
slot and link (768 entries of 54 bits). Page writes, chain descriptor
writes and flush tokens share one ordered write path, so a flush completes
only after every write of its slice has landed. A last page carries its
chain descriptor, and its head entry asks its bank and the chain RAM at
once. Each part stops asking once granted, and the entry retires in the
cycle its second part is granted, which may be the first. A page alone
(``WR_PAGE``) retires with its one grant.

The cycle after an entry that carries a chain descriptor retires, the
manager broadcasts ``bm_chain_final_valid`` with the slot and link
(``chain_final_t``) to the slice table and to every lane. The write path
retires in order, so every page write of the chain was granted at its bank
earlier. A lane read transferred after the report is granted no sooner than
the cycle after its transfer, so it reaches the macros after those writes. The checker asserts that each landed descriptor write
is reported in the next cycle with its slot and link, and that a slot and
link are reported final at most once between two releases of the slot.

Each chain descriptor is stored with the (72,64) code shortened to its 54
bits. The ten padding bits are zero in every write, so they are not stored
and the decoder takes them as zero. The stored word holds the head page in
bits [53:41], the tail page in [40:28], the page count in [27:16], the hit
count in [15:0] and the eight check bits in [61:54]. It still fits the two
columns of ``fakeram7_256x32`` macros (three rows, six macros) that the word
without a code used, so the code costs no macro. It takes 8 of the 10 spare
bits of each word, an encoder on the write data and a decoder stage.

``bw_buffer_mgr_chain`` arbitrates page assembly, the four lanes and the
release engine round-robin and encodes the written descriptor. The RAM word
is registered, held one more cycle and then decoded in a stage of its own,
so a chain read is decoded in the same cycle as a bank read granted with it.
The extra cycle keeps a lane's responses in grant order when it mixes chain
and page reads.
A syndrome that names a padding bit can only come from three or more flips,
and it is reported as uncorrectable. Every corrected or uncorrectable read
queues an error event, reported against the head page as decoded, in a queue
of its own beside the four banks' queues, and chain reads wait while that
queue lacks room for every read in flight (four per queue, from the grant to
the decoded result). A lane receives the verdict in
the ``desc_corrected`` and ``desc_uncorrectable`` fields of its response.
The release engine hands a chain whose descriptor is uncorrectable to the
free lists as poisoned with a page count of zero, so it is neither spliced
nor counted as lost.

Ports and lane reads
^^^^^^^^^^^^^^^^^^^^

Every input of the buffer manager lands in a flop before any logic, and
every output leaves from a flop, so the layout can place the port logic next
to its pins on either side of the macro field. Each request port has a
two-entry input register (``bw_buffer_mgr_input``) whose ready is a flop of
its own. Two entries let a port transfer one request in every cycle while
its ready still comes from a flop. The write path encodes SECDED behind its
input register. Both entries are encoded and the read pointer selects the
codewords, so the pointer's fan-out does not precede the encoders.

.. list-table:: Registered ports
   :header-rows: 1

   * - Port
     - Direction
     - Register
   * - ``fmt_bm_req_valid``, ``fmt_bm_req``, ``bm_fmt_req_ready``
     - in, in, out
     - Two-entry input register per lane
   * - ``pa_bm_wr_valid``, ``pa_bm_wr``, ``bm_pa_wr_ready``
     - in, in, out
     - Two-entry input register, then the encoded write path head
   * - ``st_bm_rel_valid``, ``st_bm_rel``, ``bm_st_rel_ready``
     - in, in, out
     - Two-entry input register in front of the release engine
   * - ``cfg_bm_restart``
     - in
     - One flop
   * - ``bm_fmt_rsp_valid``, ``bm_fmt_rsp``
     - out
     - Response flops per lane
   * - ``bm_pa_page_valid``, ``bm_pa_page``
     - out
     - Ready queue head flops
   * - ``bm_chain_final*``, ``bm_st_flush*``, ``bm_st_rel_done*``
     - out
     - Report flops
   * - ``bm_mon_occupancy``, ``bm_mon_ecc``
     - out
     - Count flops and the error event flop
   * - ``pa_bm_page_take``
     - in
     - None (see below)

``pa_bm_page_take`` is the one input that is not registered. Page assembly
must see an exact offer every cycle, because a hit that finds no page
truncates its slice, so a take cannot wait a cycle. The free lists form the
next ready queue state for zero, one and two pages taken, including the
next two head pages, and the take only selects among them into the head,
pointer and count flops. Place the ready queue head flops next to page
assembly to keep this path short.

A lane read follows these rules, which the formatter lanes are built
against:

- ``bm_fmt_req_ready[l]``, ``bm_fmt_rsp_valid[l]`` and ``bm_fmt_rsp[l]`` are
  driven straight from flops.
- A request transfers at an edge where ``fmt_bm_req_valid[l]`` and
  ``bm_fmt_req_ready[l]`` are both high. A lane may present a request every
  cycle, and it may change or withdraw a request that has not transferred.
- Each transferred request gets exactly one response, in transfer order per
  lane. The lane cannot stall a response.
- The response is sampled ``bw_pkg::BmReadLatency`` edges after the transfer
  edge at the soonest, and later when its bank or the chain RAM is busy. The
  round-robin arbiters bound the wait.

.. list-table:: Lane read pipeline
   :header-rows: 1

   * - Edge after transfer
     - Page read
     - Chain read
   * - 0
     - Request in the input register
     - Request in the input register
   * - 1
     - Granted, access registered
     - Granted, macro read
   * - 2
     - Macro read
     - Macro word registered
   * - 3
     - Macro word registered
     - Word held
   * - 4
     - Decoded into the bank flops
     - Decoded into the chain flops
   * - 5
     - Response flops loaded
     - Response flops loaded
   * - 6
     - Lane samples the response
     - Lane samples the response

``BmReadLatency`` is therefore 6. The unit testbench measures the fewest
cycles from transfer to response and compares them with it, and the checker
asserts that no response comes sooner.

Reset regions
^^^^^^^^^^^^^

The core reset passes two flops, as in every unit, but split so that no
reset net crosses the macro field within a cycle. A root stage cleared by
``rst_n`` feeds one stage per region, each cleared by the root stage output.
Place each regional stage inside its region. Every region leaves reset on
the same edge, ``bw_pkg::ResetStages`` edges after ``rst_n`` rises.

.. list-table:: Reset stages
   :header-rows: 1

   * - Instance
     - Net
     - Flops it clears
   * - ``u_reset_root``
     - ``root_rst_n``
     - The regional stages and the ready flops of the input registers
   * - ``g_bank[b].u_reset_bank``
     - ``bank_rst_n[b]``
     - Bank ``b`` (``u_bank``, its access, tag and decode flops) and its
       arbiter ``u_arb``
   * - ``u_reset_core``
     - ``local_rst_n``
     - Everything else: input registers, write path, chain RAM, free lists,
       release engine, error queues and response flops

The ready flops of the input registers are cleared by the root stage rather
than by their region. They then rise on the edge that ends the regional
reset, so a port can transfer in the first cycle after reset and never
while the logic behind it is still in reset.

Slice table
~~~~~~~~~~~

The table holds 32 slots in flops. Each slot keeps its slice's ID, start,
length, epoch and the whole parameter set it opened with, its state, flags,
per-link chain-present mask and reader count. Slices open in ID order while
the window has room and the slot is free. Only the oldest open slice
closes. A close sends a token to the router, and the slice is complete when
the matching flush leaves the buffer write path. Complete slices are
dispatched in ID order, and a slice is released (its chains spliced back
and its slot freed) once its lane has finished.

The table itself arms commits. The configuration unit hands it a validated
set and a target, and the table accepts it only if the target has not opened
and is not opening in the same cycle. The armed set applies when the target
opens.

``bw_slice_table`` keeps the run state and the admission terms, and wires
five submodules. ``bw_slice_table_commit`` arms commits and prepares the next
slice's ID, start, set and epoch. ``bw_slice_table_window`` offers opens and
closes to the router and decides when the oldest open slice closes.
``bw_slice_table_slots`` holds the slot array and dispatches and releases
slices. ``bw_slice_table_events`` holds triggered slices and answers the
matcher's and lanes' slot lookups (see below), and
``bw_slice_table_latency`` measures each slice's latency at the last beat
of its record on the uplink. The lane completes when that beat enters the
uplink's register slice, which can hold it through XOFF, so the module keeps
the completion until the uplink scheduler reports the beat taken and only
then reads local time. The slot is not released before that. The same
module keeps EPOCH[31:16]. It registers the scheduler's lane pick
(``us_st_start_lane``) with the epoch of the record taken, keeps that epoch
per lane, and at the record's last beat moves EPOCH[31:16] to it if it is
newer in serial-number order. An event's own epoch is that of the slice
that holds T, while the slot its lane reports is the first covered slice,
so the slot's epoch cannot stand in for it. The slot state
and record types are in ``bw_slice_table_pkg``.

Early dispatch
^^^^^^^^^^^^^^

The dispatch pointer can hand over the next slice in ID order while that
slice is still open. ``bw_slice_table_slots`` keeps more state per slot,
all cleared when the slot opens: the number of pages started for the slice,
counted from page assembly's two page reports per cycle, the mask of chains
already final, set by the buffer manager's chain-final reports, and flags for
a decided close, an early load and an early handover. The
emission time ``D`` of the candidate is formed in two register stages, the
first selecting its page count and the second taking ``32p - 2p``. Each
stage carries the slice ID it was formed for.

The table shows the candidate to the watermark tracker with its start,
length and mask, the number of open slices older than it, the window-full
flag, the end of the newest open slice and the next slice's mask. The
tracker answers with the forecast ``F`` tagged with the candidate's ID. The
slice is handed over early in a cycle when all of these hold:

* it is open (its close has not been decided in an earlier cycle) and
  no open is on its way to the router,
* it belongs to a streaming epoch, the run is running, and no slice of a
  triggered epoch older than it is in the table. Triggered slices newer than
  it and a triggered set that is only armed do not count,
* the record register is free and no event is loaded in the same cycle,
* both ``F`` and ``D`` carry its ID, and ``F <= D``.

The dispatch pointer passes a triggered slice only by skipping it once it
is complete, which takes its slot to the dispatched state. A triggered slice
older than the candidate is therefore a triggered slot that is dispatched or
being released, and no ID compare or ring mask is needed to find one. A flop
holds the OR of those slots, less any whose release completes in the cycle,
plus a skip in the cycle, so it shows the table of the next cycle and the
rule is exact in every cycle it is used. A checker compares the flop with
the slot IDs against the dispatch ID in every cycle.

An early record carries the chains final up to the cycle before it is
loaded, plus any reported in that cycle, and while it waits for a lane it
takes every further chain-final report of its slot. A chain reported in the
cycle a lane takes the record is left to the lane, which sees the report
itself. If the slice completes while its record still waits, the record is
turned into an ordinary one with the full chain mask, the dead mask at close
and the final flags, so the lane needs no done event for it.

A slot whose record left early goes straight from closing to dispatched at
its flush. When its record was taken by a lane in or before the flush cycle,
the table registers a done event (``slice_done_t`` with slot, full chain
mask, dead mask at close and final flags) and broadcasts it to every lane
in the next cycle. The buffer manager reports a chain final the cycle after
its descriptor write lands, and the flush leaves the same in-order write path
after it, so the done event comes at least two cycles after the slot's last
chain-final report and strictly after the handover. Release and the reader
count work as for an ordinary record. The reader is added in the cycle after
the load and removed in the cycle after the lane's completion.

.. list-table:: Early dispatch timing in the slice table
   :header-rows: 1
   :widths: 70 30

   * - Step
     - Cycles
   * - Page report to the emission time that counts it
     - 3
   * - Pointer move (any load) to the first cycle an early load of the
       next slice can happen
     - 3
   * - Chain-final report to the loaded or waiting record that holds it
     - 1
   * - Flush of a slice whose record left early to its done event
     - 1

At full load the figures work out as follows, from the rule alone rather
than from a run. Take one link 40 us (1,600 ticks, 6.25 periods) behind the
other 23, with 256-tick slices and depth 8. A full slice is 24 x 256 hits in
384 pages, and its emission time on one uplink is 11,520 cycles (768 ticks,
3.0 periods). While the slow link has not reached the slice, the other 23
links have written their 368 pages, so ``D`` is 11,040 cycles (736 ticks).
The end term of the forecast falls to ``D`` when the slow link is 736 ticks
short of the end, about 2.9 periods before the close. From then on the 23
complete blocks (480 cycles each) leave while the slice waits, and the slow
link's block and the trailer follow the close. The record holds its uplink
for about 2.9 periods plus one block, about 3.0 periods, which is the
emission time of the whole slice. The window is full in steady state, so the
depth term counts too, and because ``F`` is the smaller of the two terms it
can only bring the dispatch earlier.

Timing
^^^^^^

The open, dispatch and release decisions each drive a few hundred flops, so
none of them waits on a decode of a slot number. The dispatch slot is kept
one-hot beside the dispatch ID, and the slot information of the dispatch
slot is copied into a register every cycle. The copy is a cycle old after
the pointer moves, after START and after the dispatch slot opens, and no
dispatch decision is taken in that cycle. Only a passed-over triggered slice
pays for it, with one cycle, because in every other case the record register
is still full or the emission time does not yet carry the new ID.

The record register drives ``st_us_rec`` with no logic after it. While it
is free it follows, in every cycle, either the candidate's record or the
matcher's event, as the load decision of that cycle picks, so it already
holds the right one in the cycle a load fires. The decision therefore
drives the select of every field. An early record that waits for a lane
takes its new chain-final reports and its conversion to an ordinary record
in the same register, so what a lane takes is always current. Reader
counts change in the cycle after the load or lane completion that changes
them, with the lane completions first taken into registers, and a release
waits while a reader of its slot is being added.

The release slot is kept one-hot beside the release ID in the same way.
The release decision, the release request and the triggered hold select
their slot through the one-hot pointer, so the release ID register feeds
only its increment, the matcher's lookup compare and ``st_trig_keep_id``.
A checker compares the one-hot pointer with the ID in every cycle.

The open decision is formed a cycle ahead. Its register takes the next state
of each of its terms (the run state, a fresh next set, no open on offer, the
window-full flag, the free flag of the next slot and the drop flag), and it
is kept in four copies, for the commit logic, the window, the triggered hold
and the rest, and twice more for each slot, once for its state and once for
its other registers. The router's drop flag (``rtr_st_drop_busy``) arrives
late in the cycle and only gates these copies. The free flag of the next
slot is out of date only after an open or START, when the table does not
open anyway, so the decision needs no decode. The window-full flag is
registered too. Each cycle it is formed from the open count and the depth of
the next set as they will stand after the edge, with the incremented and
decremented counts compared beside the count itself, so the close decision
starts at a flop rather than at a compare. A checker compares the open
decision and the window-full flag with their terms in every cycle.

The end of the next slice is formed whenever its set loads, as a short add
for the current and for the armed set with the increment of the upper bits
beside them in two halves, so an open only moves it into the start. Every
change of the start comes with an open or START, after which the set loads
again. A checker compares the end with the start and the length whenever an
open can fire. The latency stage subtracts the slice start and the length
from the completion time in one stage, the low half as one 18-bit sum and
the high half with no borrow and with one or two, and the next stage picks
the high half by the borrow of the low half before it clamps a negative
latency to zero. The oldest, next, dispatch and release IDs step in two
halves, and so does the increment of the upper start bits in the triggered
hold. The sums and halves of the end, the latency, the oldest ID and the
hold are kept apart in synthesis, which otherwise joins them into one long
carry chain. The compares of dropped hit times, with each other and with the
next start, and of the trigger floor with the triggered hold's need are
formed in 16-bit parts.

An arm request is judged as it is registered. The sign of the target less
the next ID, and their equality, are formed for each ID that the next slice
can have after that edge (the same, the one after an open, or the first
after START), and the registered open and START pick among them. The
equality with the ID after an open is tested from the carries that the two
IDs imply, as in the close test, without forming the increment. The accept
therefore starts from flops, although it reaches the open decision, the far
slide credit, the raise of the largest ``before`` and the triggered hold. A
raise of the largest ``before`` is applied a cycle after its open or arm,
with the two candidates compared straight from their flops, and the
triggered hold selects the next slice's fields in a stage of its own.

START is registered at the port together with the run values and the
first set, so the table and every unit that takes the start from it (the
link receivers, the watermark tracker and the trigger matcher) act on it
one cycle after the configuration unit sends it. The run values are
captured in that cycle because a commit taken in the START cycle reloads
the configuration unit's snapshot at the next edge. The drained flag of the
status falls in the cycle the registered START acts, one cycle before the
run state changes, so the configuration unit still refuses a second START
in that cycle.

The start, oldest slice, drain, open flag and close slot ports leave from
flops that drive only the port. ``st_wm_run_start`` and ``st_trig_start``
are copies of the registered START. ``st_wm_oldest`` is loaded every cycle
with the fields of the slot that is oldest after the edge, and a slice that opens into that
slot in the same cycle is taken from the open, because the slot itself is
written only at the edge. The window registers whether a slice is open but
not yet closed, formed from the open and close of the cycle instead of a
compare of the oldest and next IDs, and ``st_wm_oldest_valid`` is a copy of
that flag. A close takes the last open slice when the next ID follows the
oldest, which is tested bit by bit from the carries that the two IDs imply,
without forming the increment. The drain flag for admission control
(``st_adm_drainable``) is formed for the next cycle from each slot's state
and the close, flush, release and chain reports of the cycle, as the slot
array applies them, because the OR over 32 slots and their chain masks left
too little of the cycle for the wire to admission control. An open needs no
term, because it takes a free slot. A second copy of the flag gates the
forced close. The count of open slices older than the tracker's candidate is
formed from copies of the low bits of the dispatch and oldest IDs, which
drive nothing else. A checker compares every copy with the table in every
cycle.

In the previous release the record load from the dispatch ID missed the
clock by 208 ps on the netlist and the reader counts by 109 ps. The table
below is from the last ``make synth`` of the whole design after these
changes, timed without buffering at the slow corner.

.. list-table:: Slice table timing at the slow corner, whole design (``make synth``)
   :header-rows: 1
   :widths: 50 30 20

   * - Path
     - Registers
     - Netlist slack
   * - Reader counts, from the lane completions
     - ``slot_readers_q``
     - -24 ps
   * - Latency, completion time less slice end
     - ``latency_ticks_q``
     - +66 ps
   * - Slot state, from the dispatch decision
     - ``slot_state_q``
     - +91 ps
   * - Dispatch pointer
     - ``dispatch_id_q``
     - +166 ps
   * - Triggered hold, add stage
     - ``hold_high_inc_p1``
     - +175 ps
   * - Release pointer
     - ``release_id_q``
     - +177 ps
   * - Start of the next slice
     - ``next_start_q``
     - +180 ps
   * - Record register, every field
     - ``rec_*``
     - +408 ps
   * - Every other register path of the table
     - the rest
     - over +190 ps

That run still decoded the registered lane completions against every slot
in the cycle of the count. They are now decoded into a flag per slot and
lane as they are taken, so the count starts from those flags. A later run of
``make synth``, with that change and the early dispatch flag for older
triggered slices, has no failing end in the slice table. Only failing ends
are listed by that run, so the positive slacks above are from the earlier
one. Both runs predate the single record register, whose fields now take
the load decision through their select, and the one-hot release pointer.

The first ``make synth`` after those two changes listed nine slice table
groups within 50 ps of the clock, all starting at the open count. The worst
were the final-chain masks (-156 ps), the candidate's fresh flag (-112 ps),
the record flags (-95 ps) and the start of the next slice (-88 ps). Each ran
through the full compare and then the fanout of the open or close decision
to every slot. With the window-full flag registered, ``make synth`` lists no
slice table end within 50 ps of the clock.

Admission control
~~~~~~~~~~~~~~~~~

``bw_admission`` is three register stages. The first compares the buffer's
page count with ``HIGH`` and ``LOW`` and the free slots with the reserve,
which is picked from the newest slice's length by four constant compares
rather than a divide. It also registers the slice table's dropped-hit flag,
registers whether a waiting link outside the armed HOLD flags has a receiver
level above 96 while the newest slice's policy is TRUNCATE, and counts the
cycles since a live link last waited, up to 16. Beside it,
a 6-bit counter per link counts the cycles in a row in which that link has
waited, dead or live, and stops at 63, so a death or readmission during a
wait keeps the count. The second
holds overload with its hysteresis. The third registers ``fe_hold``, the
forced-close request and the monitor events. The ``fe_hold`` flops reset to
ones, so the front ends are held while the core is in reset. The slice
table registers its truncation and forced-close events before it sends
them, so each reaches the monitor events two cycles after the open, close
or truncation report that caused it.

The slice table supplies the rest. It counts busy slots up at each open and
down at each freed slot, which equals the distance from the oldest
unreleased slice to the next one because slices open and are released in
ID order. A per-slot term marks slots that are closing, or closed with a
chain, and their OR tells admission whether a closed slice can drain. The
forced close is a fourth close reason, gated again by the table's own drain
state so that a request still in flight never closes a second slice.
Admission asks for it only while the page count it registered is at or
above ``LOW``, and only after nothing has drained for eight cycles, because
overload follows the page count two cycles late and would otherwise still
be set in the cycles just after the drain that clears it. Overload held by
the slot ring alone, as with two uplinks at full load while the records of
slices opened under hold wait for emission, therefore never forces a close.

The router keeps one waiting flag per link for admission. The flag is set
when the link's head is compared beyond the window end and cleared when a
later head is compared inside it. A receiver overflow is remembered until
the receiver has run empty, and while it is, a head inside the window does
not clear the flag, because the idles lost in the overflow lay beyond the
window. Without this, a link held through a long stall would look caught up
as soon as the old idles left its receiver. The flags are masked with the
union of the next slice's mask, the open slices' masks and the armed
commit's mask, all three already registered in the router, and registered
again, so a link that a commit adds back or removes keeps overload set
while it waits. Overload, its settle count and the hold while nothing can
drain take only live links, so a dead link that never comes back cannot
keep overload set. The receiver term above takes dead links too, and keeps
overload set as well as setting it, or a dead link with a full receiver
would enter overload again in every other cycle. Its items are dropped like
a live link's, so the term ends. Overload
stays set until 16 cycles have passed with no live link waiting, which
covers the few cycles between a link's last head inside the window and the
compare of its next head. A waiting link has passed the oldest open slice's
end, so HOLD keeps it held even when nothing can drain.

Each receiver registers its fill level, committed and uncommitted entries
together, and admission keeps a held link held while that level is above 12
during a run. The hold then falls only when the receiver has room for a
front end's largest burst (24 words) and the few words already on their
way. After a stall in which a held link's receiver filled with idles, the
router takes them at one item every 12 cycles, so without this term a frame
sent at one word per cycle just after overload cleared would overflow the
receiver. The term only extends a hold and never raises one. It can keep a
link inside the oldest open slice held while nothing can drain, but that
receiver still empties, into the open window or, for items beyond it,
through a window-depth close, so the hold always ends.

Under HOLD a link whose counter stands at 63 while it is still waiting, or
a waiting link whose receiver level is above 12, is held by the third
stage, with or without overload. This covers a window
that lags the links while pages and slots are plentiful, after a run start
behind the links, a TIME message, a silence or a commit that adds a link
back. The window then catches up by back-to-back window-depth closes (see
Hit router), and the links' receivers would fill in the meantime. Overload
is not set from a wait alone. Under TRUNCATE that would truncate every
slice that opens, and at full load the leading link waits a few tens of
cycles before each window-depth close. Under TRUNCATE a waiting link whose
receiver level is above 96 sets it, which a receiver reaches only in a long
catch-up, because a link starts to wait with about 40 entries at most. The
drops then reach the link before the 32 entries above 96 are used (see
TRUNCATE in the interface specification). The 64 cycles lie above such a
wait, and the level
term catches a link whose receiver fills sooner. The hold lasts while the
link waits and is then released by the receiver level term. It is per
link, so it touches neither the page bound nor check 4, and the slice
table sees nothing of it. Note that a front end still sends up to 80 ticks
of words after the hold rises. The receiver buffer takes them (see Link
receiver), so the hold loses no hit however long the window takes to catch
up.

A dead link is held by the wait rule like a live one, because it is
readmitted only at the next close, and a dead link that resumes far ahead
of a window that cannot move would otherwise fill its receiver with hits.
Under TRUNCATE the rule covers every link while the router flags an armed
HOLD set in ``rtr_adm_armed_hold`` (see Hit router), so the links are held
from the arm rather than from the open of the target. A link whose head
still lies in the TRUNCATE slices can already hold items of the HOLD epoch
behind it, and those are never dropped. Under HOLD the rule keeps covering
every link, and a head of an armed TRUNCATE epoch is therefore still held.
Its items would not be dropped while it waits, so narrowing the rule to the
armed policy would let its receiver overflow with hits.

For the router's close gate (see Hit router), admission registers the live
links whose receiver level is above 12 as ``adm_rtr_crowded`` while the
newest open slice's policy is HOLD, and clears the mask otherwise. It reads
the same level as the receiver term, so the gate and the hold release agree
on when a receiver has drained.

Under HOLD, while a closed slice can drain, every link is held whatever the
masks, so admission takes no mask from the table. A link outside every
mask can be added back by a commit armed during a long stall, and its items
at or after the target's start then wait beyond a window that cannot move.
With nothing to drain, the links that have passed the oldest open slice's
end or are live and waiting stay held, inside the masks or not.

A slice that opens under overload with the TRUNCATE policy carries the
truncated bit in its open event, and the router drops its hits. While the
next slice cannot open under TRUNCATE, because the window is full or its
slot is busy, the table raises ``st_rtr_drop_waiting``. It keeps doing so
under HOLD while the next slice starts at or before the latest dropped hit,
because that slice is truncated anyway and the front ends take up to 80
ticks to react to a hold raised after a commit to HOLD. The window test uses
the next set's depth, which is out of date for one cycle after an open, a
commit or START, so the drops wait for that cycle. The router then grants
heads that wait beyond the window, with a flag that turns their
beyond-window outcome into TRUNCATED. It reports the latest dropped hit time
of each cycle three cycles after the heads leave the arbiter. The part
compares of the two lanes' times are registered beside the times, and the
report stage only joins them and selects the later time. Granted heads are reported
from the classify stage input, a cycle ahead of their outcome, because each
close stops the drops until the next slice opens and that open waits for
the report. Heads dropped at the arbiter are reported a cycle after their
outcome. It holds ``rtr_st_drop_busy`` while a flagged item ahead of the
classify stage or a report is on its way. The table keeps the latest
reported time, compares the next slice's start with it in the cycle the
next slice is prepared (a 48-bit compare in a stage of its own), and does
not open while the router is busy or a report is pending. The result also keeps overload
set. Heads are only dropped while no open of an untruncated slice is on its
way, so the router judges them against the window the table sees. A head
that a truncated slice would take is dropped as TRUNCATED either way.

Page assembly stops taking items for a whole close walk of at least 25
cycles. A window that catches up after a stall closes its next slice as soon
as the previous walk ends, so the router pipeline would stand still for most
of the catch-up while the receivers overflow. While drops are asked for, the
router therefore also drops waiting heads straight from the arbiter whenever
it cannot grant into the pipeline and the outcome stage reports nothing.
Such a drop reports its time, event and dropped-hit time on the outcome
stage's ports. A link with an item still in the subtract or classify stage
is skipped, so every link's times reach the watermark in order.

Triggered slices and events
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``bw_timebase`` extends TRIGGER timestamps in the same two stages as TIME
messages and hands the matcher a 48-bit ``T`` three cycles after the message,
with a flag for a value below zero. The matcher keeps the horizon in three
stages and judges each trigger against it. The first stage subtracts the
latency from the low 16 bits of local time in 8-bit pieces and decrements
the high 32 bits in 16-bit pieces, because local time reaches the matcher
late in the cycle. The second stage selects the candidate and compares both
of its forms, in 16-bit parts, with the horizon and with the previous
candidate, which the horizon holds after a raise. The third stage only
lets the horizon rise. The judge compares ``T`` with the horizon in 16-bit
parts too.
Pending triggers sit in a 64-entry flop queue of ``T`` values. The head stays
in the queue until it is resolved, so the queue count is the pending count.
The judge compares the registered count with 64 and does not look at the
pop of the same cycle, so an entry that leaves in the judgement cycle still
counts, and the trigger of the next cycle takes it.

Only the head is matched. It walks the slices one at a time through a lookup
port of the slice table, which answers a registered copy of the slot one
cycle after the request, with flags for opened, not yet released and
complete. Each step takes four cycles, one per state of the engine's step
counter: lookup (``STEP_LOOK``), ``T`` minus the slice start in 8-bit pieces
joined into three 16-bit pieces, each upper piece formed both with and
without a borrow (``STEP_SUBTRACT``), a
classify stage that compares the small difference with the slice length,
``before`` and ``after`` (``STEP_CLASSIFY``), and the decision
(``STEP_DECIDE``). A slice that has not opened yet is looked up again at the
next step. The decision takes the next lookup
ID from registers that hold the current one plus and minus one, so no adder
follows it. The decide step of each walk state is decoded a cycle ahead
into flags of its own, and START enters the lookup ID and cursor selects
only in their last gate, so the wide selects start from the matcher's own
flops rather than from the table's start flop. A cursor remembers the slice of
the previous trigger, so finding the next holder usually costs one or two
steps. The walk goes back from the holder to the first covered slice, then
forward over every covered slice, waiting at any that is not yet complete,
and gathers the chain, dead and close flags on the way. Throughput is one
event per four cycles per covered slice plus a few, far above any trigger
rate the queue has to absorb.

The slice table passes a complete triggered slice over in its dispatch
order and keeps it. Events and slice records share the dispatch register,
alternating when both wait.

The table drives the matcher's ready (``st_trig_ev_ready``) straight from a
flop, so the handshake forms no path through both units in one cycle. The
flop is set for a cycle in which the record register will be free, from the
next state of the register and of the turn. On the events' turn it is set
whenever the register will be free. On the records' turn it is set only
after a cycle with no slice offer, because the offer of the next cycle is
not known when the flop is loaded. An event that meets the ready is loaded
even when a slice is offered in that cycle, and the slice record then takes
the register next. A standing slice offer is therefore passed over by one
event at most, and a waiting event by one slice record at most. The ready
can be high while no event waits, and the matcher takes an event in any
cycle in which its valid meets the ready.

An event adds one reader to every covered slot
when it loads, and a lane completion removes one from each slot of its
``slot`` and ``slot_count``, so a slot's count is the number of records that
still read it.

``bw_slice_table_events`` keeps for every slot the largest ``before`` of its
own and every later triggered epoch, raised in the cycle a triggered set
opens or arms. For the next slice to release it forms end plus that value
and compares it with the matcher's release floor, each step in its own stage.
The floor is the horizon one cycle behind the judge's copy, or the head's
``T`` when that is lower, so no trigger that can still be accepted lies below
it. A raise is applied to the stored values in the cycle after the open or
arm. Every raise, in both of its cycles, and every release restarts the
four-stage compare (select, add, carry, compare), so a stale sum never frees
a slice. The same module answers the lanes' slot views and drives
``st_cfg_trig_busy``, which refuses a ``TRIGGER_LATENCY`` write while a
triggered set is current or armed or a triggered slice is held.

Watermark tracker
~~~~~~~~~~~~~~~~~

The tracker takes the link times that the router reports as items leave
classify, two per cycle, and keeps the latest full 48-bit time of each link.
An earlier time (after a lock loss) is ignored, so a link time never moves
backwards. Its base is the start of the oldest open slice, which the slice
table presents with the slice's ID, length and mask. The end of that slice
is then simply its length as an offset, so no 48-bit add is needed.

The router's two lanes are registered at the tracker's input, with the link
each one names and a copy of its time for each group of six links. The link
time that the later stages see is the held time of the link, or the
registered lane time when that lane names the link and is not earlier. The
held time is that link time one cycle later. Whether each router time is at
or after a link's time is decided a cycle ahead, from the router's port
against both the held time and the registered lane times, and only the
result is registered, so the load of a link decodes flops alone. The offset
stage forms the rebased flags of every held time and of every lane copy,
and the load of each link picks between them. Each group of eight of these
times reads its own copy of the oldest slice's start, loaded with the
oldest slice, so no start bit drives every compare. The stages after the input
register therefore see every link time in the cycle after the router sends
it, exactly as if the router's time were stored directly.

.. list-table:: Tracker pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - Link time
     - Register the router's lanes, each time once per group of six links,
       beside the compare results formed from the router's port
   * - Offset
     - Every held time and every lane copy minus the base, rebuilt every
       cycle, giving a 16-bit offset and the before and beyond flags. The
       subtract is split into three 16-bit parts, the upper two formed with
       and without the borrow. Each flag is formed for every pair of upper
       forms, and the borrows only pick the result. The middle borrow picks
       in this stage, and both results are registered with the low borrow.
       The load of each link picks the lane's flags or the held time's
   * - Passed
     - The low borrow picks the before and beyond flags beside a 16-bit
       compare of each offset with the slice length, then the live mask (in
       the slice's mask and not dead)
   * - Reduce
     - AND of the ready bits and OR of the live bits in four groups of six
   * - Result
     - Close when every group is ready and some link is live, tagged with
       the slice ID

Because the offsets are rebuilt from full times every cycle, a base move
between a link's report and its use cannot shift the link by a slice. The
ID, length and mask travel down the pipeline with the offsets, and the
slice table uses a result only if its ID is the oldest open slice. From a
link time at the tracker's input to the close decision is 5 cycles, and
from a base move to the first result for the new slice is 5 cycles.

Close forecast
^^^^^^^^^^^^^^

Beside the close pipeline the tracker forms the forecast ``F`` for the
dispatch candidate that the slice table shows it. Every time it needs lies
within 2^17 ticks of the base while the candidate is in the window, so the
candidate's end, the newest end and the link offsets are taken from their
low 18 bits. A link offset outside that range only marks the link as far
ahead (past every end) or far behind (its term saturates). Times are turned
into cycles as ``16n - n``, and ``k x L`` of the depth term is a shift and
add of four terms, because ``k`` is at most 15. Every term saturates at
2^20 - 1 cycles, which lies above the largest emission time, so saturation
never changes a decision.

.. list-table:: Forecast pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - Candidate
     - Register the candidate and the window's far side
   * - Offsets
     - Candidate end and depth-close end against the base, ``k x L`` by
       shift and add, and each link's 18-bit offset with its far-ahead and
       far-behind flags formed for every pair of upper forms, kept with the
       low and middle borrows
   * - Ticks left
     - Per link, the ticks to the candidate's end and to the depth-close end,
       and the far flags picked by the borrows. The depth-close ticks are
       kept as a low half and both forms of the upper half, and the low
       carry picks the upper half in the next stage
   * - Terms
     - Per link, 15 times each, the age left (``LINK_TIMEOUT`` minus the age,
       clamped at zero), the silence left (1,024 minus the silence count) and
       whether the link is still short of the end. Only the low 20 bits of
       the age left are subtracted, and compares of the upper 12 bits decide
       the clamp and the saturation beside it
   * - Select
     - For each live waiting link in the candidate's mask, the smaller of the
       end term and the larger of the age and silence terms, from three
       compares side by side (zero for the other links). The depth term for
       each live link of the next mask with an item
   * - Groups of four
     - Largest end term and smallest depth term of each group, from six
       parallel compares each
   * - Across groups
     - The same over the six groups, from fifteen compares
   * - Result
     - ``F``, the end term, or the depth term when the window is full and it is
       smaller, tagged with the candidate's ID

The forecast seen by the slice table in cycle ``c`` is built from the
candidate and base of cycle ``c - 8``, the link times held in cycle
``c - 7``, the ages and silence counts of cycle ``c - 5`` and the dead links
of cycle ``c - 4``. A link time therefore reaches a dispatch decision at most 8
cycles after the tracker takes it. The depth term uses the smallest distance
over the live links of the next mask, which is the distance of the leading
link. The minimum reuses the largest-value tree on complemented values.

Link liveness
^^^^^^^^^^^^^

Each link has three counters. The age is 32 bits. It is loaded from each
receiver capture, grows by one every cycle and saturates. The silence count
is 11 bits. It is cleared by every PHY word the receiver takes, counts up,
and stops at 1,024. The pending-clear count is 4 bits. It is cleared in
every cycle in which the router flags the link as pending, counts up, and
stops at 8. START clears all three, and holds them at zero in the
following cycle too, so the run start acts as a word, a capture with no
lag and a pending item presented in the START cycle. Local time is not an input of the
tracker, so a TIME reload never moves an age.

While a run is running, a link whose age is at or above ``LINK_TIMEOUT``,
whose silence count has reached 1,024 and whose pending-clear count has
reached 8 is marked dead for the next cycle,
with a one-cycle pulse to the monitor. Both compares read registers, and
``LINK_TIMEOUT`` is compared as it stands, so a write takes effect in the
next cycle. A dead link that takes a word is marked resumed, and is
readmitted in the cycle after the oldest slice's ID leaves the table's
oldest entry. If its age and silence are still at their limits it is marked
dead again in the following cycle. The slice table copies the dead mask,
limited to the slice's mask, into the slot when it decides any close.

The counters hold the age and silence two cycles behind the specification's
definition, which counts from the cycle the word is presented. A word
presented in cycle ``p`` clears the silence count in cycle ``p + 2``, and a
capture from it loads ``15 x lag + 8`` in cycle ``p + 10``, which is the
specification's age less two. An item taken from the head in cycle ``e``
leaves the router's flag high in cycle ``e + 1``, which clears the
pending-clear count in cycle ``e + 2``. The dead register adds one more
cycle, which gives the ``+ 3`` of the death cycles in the specification's
watermark timing table.

Eight cycles put the death 11 cycles after the link's last item leaves its
head. That item's own time reaches the tracker 4 cycles after it leaves
and decides a watermark close 9 cycles after, so a slice that it completes
closes with the link live and never lists it in T5. A slice that only the
death lets close is decided 3 cycles after the death, and its close token
enters the router's pipeline 5 cycles after the death, 16 cycles behind the
item.

The unit testbench checks both death rows of that table cycle for cycle,
with the review's AT-1 case (a link that lags past the smallest timeout of
26,524 cycles but keeps sending is never declared dead), a timeout written
down during a run, readmission and a readmitted link that dies again at
once. It also checks, cycle for cycle against its own model, deaths held
back by a pending item past the age and silence limits, a count that a new
pending item starts over, START, readmission and a timeout write while an
item is pending. The bound checker asserts that a link is declared dead
only while its age, silence and pending-clear counts are at their limits,
and that a running link whose counts are at their limits is dead in the
next cycle.

Window-depth allowance
^^^^^^^^^^^^^^^^^^^^^^

A hit can only be stale under a window-depth close if it has not left the
router's outcome stage when the close token does. From the cycle its
frame's trailer is presented at the PHY, the hit waits at most:

* 5 cycles in the receiver before its frame is visible,
* 129 grants of its link (the router's head register and 127 entries of
  the receiver buffer ahead of it, then the hit), at most 12 cycles apart
  when all 24 links compete for two grants per cycle,
* 3 cycles from the grant to the outcome stage,
* 6 cycles of grant bubbles from the close token and the open of the
  slice before.

That is 5 + 129 x 12 + 3 + 6 = 1,562 cycles. The bound holds while the
router has a credit of its output buffer, and every cycle without one adds
one.

Formatter lanes and uplink scheduler
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler gives each record to the lowest-numbered idle lane among the
record's enabled uplinks that is not in XOFF, so IDs rise on every uplink.
A lane works as a chain of five parts, each passing its work on through a
small queue, so that the reads for the next chain go out while the current
block is sent.

.. list-table:: Formatter lane
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Work
   * - ``bw_formatter_pairs``
     - Lists the chains to read. A slice record has one per link whose chain
       is final, lowest pending link first. An event has one per link and
       covered slice, links in ascending order, and each covered slot is
       looked up in the slice table.
   * - ``bw_formatter``
     - Issues chain descriptor and page reads, one per cycle, reserves
       descriptor buffer room for every chain read in flight, takes the
       final and done events of its record's slice, and collects errors and
       totals per record.
   * - ``bw_formatter_walk``
     - Walks up to eight chains at once, each following its own next
       pointers, and hands their pages to the filter in walk order.
   * - ``bw_formatter_filter``
     - Takes the window test that the walker made when it stored the page,
       counts the kept hits in its first stage and packs them in its second,
       one page per cycle. Its output stage has a spare entry, so the walker
       and the filter do not wait on the beat generator. Slice records pass
       through unchanged.
   * - ``bw_formatter_emit``
     - Builds header, blocks and trailer two items per beat. The CRC-32 runs
       in its own stage behind it.

For an event, each covered slot is driven on ``fmt_st_view_slot`` and its
``slot_view_t`` returns a cycle later, into local flops. The lane skips a
slice of a streaming epoch and a slice whose chain mask lacks the link. It
then takes the window start and end relative to that slice start in a stage
of their own, as two 24-bit halves with the upper half formed for both
borrows, picks the upper half in the next stage and clamps both bounds to the
range 0 to 4,096. The window end itself is formed in two stages after the
record starts, lower half first. From there
on, a hit is kept when its 12-bit tick lies between the two bounds, and its
tick is rewritten by a 12-bit subtraction. A chain walk stops at the first
page whose descriptor gives a first tick at or past the upper bound, so you
read at most one page per chain beyond the window.

The control item of an event block comes last, so its count and error bits
come from the pages actually sent. A slice block announces its count first,
and an uncorrectable page descriptor is covered by pad items for the rest of
the block. Errors from every read go into the link's bit of T2 or T3 and
into record flags 7 or 6. A link whose chain or page descriptor was
uncorrectable is set in the completion's poison mask, and the slice table
applies that mask to every slice the record covered.

Within one chain the walk waits for each page before it can read the next,
so a lane reads a page every cycle only by walking several chains at once.
Each chain of the record that has pages gets a chase when it leaves the
descriptor buffer. The eight chases are allocated in walk order around a
ring, and the oldest one is the chain whose block is being sent. A chase has
at most one page read in flight, and its page number, pages left, hits left,
link and window are held in the chase. Page read tags carry the chase
number, since responses return in request order.

Every response is written into one of eight page slots (4,096 bits of
flops). In the next cycle an event page whose hits all fall outside the
window is dropped, unless it is the last page of its walk, because its next
pointer is all the walk needs from it. Pages before the window therefore
hold a slot only while their read is in flight and for one cycle after. If
a dropped page had uncorrectable hit data, the flag moves to the next page
the chain keeps, so the block's control item still reports it. A kept page
joins its chase's list, and the lists are drained into the filter oldest
chase first. The last page of a walk frees its chase.

Every chain taken from the descriptor buffer also leaves a block job (link,
hit count, error and page flags) in a 16-entry queue for the beat generator.
The queue's empty and full flags are kept in registers of their own, not
decoded from its count, because the count would otherwise sit in front of
the chain take and the beat generator's block start. The beat generator
judges the first beat of a new job from the job's page flag and hit count,
so the job's valid only selects between two terms that are already formed.

A slot is reserved when a read is issued. The table gives the order in
which a lane's reads go out and the room each needs. These rules keep the
oldest chain moving and stop later chains from filling the slots with pages
that must wait.

.. list-table:: Page read order in a lane
   :header-rows: 1
   :widths: 30 70

   * - Read
     - Rule
   * - Oldest chain
     - Goes first. It may use every slot. When its window ends with the
       slice, as in every slice record, its next page is read straight from
       the response that carries the pointer, so it reads one page per read
       latency plus one cycle. With a window that ends inside the slice the
       first tick must be compared first, and the next read leaves a cycle
       later.
   * - Chain descriptor
     - Goes ahead of the other page reads while the descriptor buffer (four
       entries) has room.
   * - Next chain
     - Reads on while at least three slots are free, so its pages are ready
       when the oldest chain ends.
   * - Later chains
     - Oldest first, only while the chain holds no kept page, and only while
       three slots stay free besides those the next chain still needs to hold
       two pages.

A slice record drops no page. Its later chains are read ahead by the same
rules, so the first two pages of a block are stored or in flight when the
block before it ends. One page is not enough, because a page read takes
longer to reach the beat generator than the eight beats of a full page. The
filter and beat generator never hold a page that has nothing left to send
for more than one cycle.

The buffer manager answers each read in request order, no sooner than
``bw_pkg::BmReadLatency`` cycles after the request is taken and later when
the bank or the chain RAM is busy, and the lane cannot hold a response back.
Every read therefore has its room before it is issued: a descriptor read
takes a descriptor buffer entry, and a page read takes a page slot and a tag.
No rule of the lane counts on a particular latency, so the lane is correct
for any latency and any added delay. A block is sent without a gap as long
as a page read, from the response that carries the pointer to the response
of the next page, takes no more than the eight beats of a full page. That
holds up to a latency of seven cycles. At eight cycles, or with added delay
beyond seven, a chain whose pages were not read ahead loses about one beat
per page, as the first chain of a record does.

The formatter testbench reports the page reads per cycle of each lane from
the first to the last page read of an event record. With event windows of at
most 65 ticks and chains of 400 to 512 hits, a lane reads these figures over
the testbench's five seeds. The testbench takes its read latency from
``BmReadLatency`` unless the plusarg ``+READ_LATENCY`` names another, and the
other two rows were run with that plusarg added to the simulator's run
options.

.. list-table:: Event walk rate of a lane
   :header-rows: 1
   :widths: 40 30 30

   * - Read latency
     - Pages per cycle
     - Run
   * - 6 cycles (``BmReadLatency``)
     - 0.27 to 0.34
     - ``make test TESTS=^tb_formatter``
   * - 4 cycles
     - 0.35 to 0.45
     - ``make test TESTS=^tb_formatter``, ``+READ_LATENCY=4``
   * - 8 cycles
     - 0.24 to 0.30
     - ``make test TESTS=^tb_formatter``, ``+READ_LATENCY=8``

The rest of each walk is spent on the oldest chain alone, whose pages before
the window must be read one after another before its block can be sent, and
on kept pages, which are read no faster than they are sent.

Each uplink has an AXI4-Stream register slice that holds a presented beat
through XOFF. The slice keeps two beat slots and a head flop that selects the
slot on the uplink. The spare slot is written from the lane whenever the
skid is empty, and the head turns to it when its beat is presented, so
``up_tready`` reaches only the valid flags and the head.

Records in format 3
^^^^^^^^^^^^^^^^^^^

The header goes out as soon as a lane takes its record. In a slice record
H6 and H7 are zero, and the trailer's four beats carry the fields that can
change until the slice is complete: T4 lists the links whose block was sent,
T5 the links dead at close, T6 the epoch and block count, and T7 the CRC-32
over H0 to T6. The lane keeps the dead mask and flags of the trailer apart
from the record, so H4 still shows the flags known at the start.

A slice record's block for a link starts only once the link's chain is
known to be final. ``bw_formatter_pairs`` keeps a mask of such links not yet
started and hands the lowest one to a pick register, from which the
descriptor read is issued. An
ordinary record (``early`` clear) fills the mask from its chain mask, so its
blocks leave in ascending link order. An early record starts with the chains
final up to the cycle before the handover and adds each ``bm_chain_final``
report of its slot until its done event. A report in the cycle the record
arrives is compared with the arriving record's slot, because the slice
table left it out of the chain mask. A second mask of the links already
known keeps a link from being listed twice. While no chain is pending, the
lane issues no read, so the other lanes have the buffer's read ports to
themselves.

The done event (``st_fmt_done``) of an early record ends its wait. It adds
any chain of its mask not yet known, replaces the trailer's dead mask and
flags, and lets the trailer follow the last block. The trailer waits for the
record totals as well, which are added from a registered copy of each chain
taken, the hit count's upper half one cycle after its lower half.

When the done event says the slice was truncated, the blocks already started
(their descriptor read issued) are sent whole, and every later chain is read
for its hit count only. Those hits go out on the lane's truncated-count
report and into T1, and the link stays out of T4 and the block count. The
same drop applies to every chain of a record truncated before it started.

.. list-table:: Lane checks for records in format 3
   :header-rows: 1
   :widths: 35 65

   * - Assertion
     - Rule
   * - ``a_chain_read_final``
     - A slice record reads a chain descriptor only for a link known final
       from its ports, and only once.
   * - ``a_block_once``
     - No link has two blocks in a record.
   * - ``a_trailer_after_done``
     - The trailer of an early record starts only after its done event.
   * - ``a_no_block_after_truncation``
     - No block starts once the slice is known to be truncated.
   * - ``a_done_chains_final``
     - The done event names no chain that was not reported final.
   * - ``a_known_chains``
     - The lane knows exactly the chains its ports reported final, the one
       reported in the handover cycle included. A missed report would only
       delay its block until the done event, so no output check sees it.

Timing
^^^^^^

A read is issued while the spare entry behind the presented request is
empty, so the lane's choice of read never waits on the buffer's grant in the
same cycle, and reads still go out one per cycle while the grant keeps up.
The read tag enters its queue a cycle after the issue, and a chase counts
its read off a cycle after the issue. The room that later chains leave for
the next chain is taken from the previous cycle's count, and the full lead
of two pages is kept in a cycle after a chase was allocated or retired or a
page was dropped, so the rule only gets stricter. The request fields are
chosen by the descriptor read's issue, which settles before the page read's,
and the walker's oldest-chain flag is raised only with a page read on offer.
The drop test of an event page is registered with its response, record mode
included, because the mode fans out too widely to join it a cycle later. The
walker loads its output page whenever that stage is free, so the wide load
enable depends on no list count. The read tag is loaded in every cycle and
pushed a cycle after an issue, so the late issue enables no tag bits. The
read pick takes the lowest eligible chase at or above the oldest one, else
the lowest below it, from a registered mask of the chases at or above the
oldest, so the pick neither adds to nor decodes the oldest chase's number.
The emitter selects a new job's block context by its open-block flag alone
and forms the job pop apart from the block fire, with the job's valid last,
so the valid reaches the walker's block queue through a few gates rather
than through the wide block registers. The filter keeps its output page in
two registers, the next page loaded in every cycle and a held copy, and the
emitter's late page pop only sets the flop that selects between them. The
record totals start from a registered copy of each chain taken. The window end and both window bounds are formed
in 16-bit parts, because synthesis builds each part as a ripple of full
adders.

The oldest chain's next read still leaves in the cycle its page arrives.
Registering the response first would cost one cycle per page of that chain,
and the testbench's throughput phases then stall 15 and 21 cycles with
``tready`` high, so it was not done.

.. list-table:: Lane timing at the slow corner, whole design (``make synth``), unbuffered
   :header-rows: 1
   :widths: 70 30

   * - Path
     - Worst slack
   * - Block queue head, from the emitter's job pop
     - +325 ps
   * - Read tag, from the read issue
     - +387 ps
   * - Store reservation and chase state, from the read issue
     - +447 ps
   * - Filter output stage, from the emitter's page pop
     - +512 ps
   * - Every other register path of the lane, the CRC-32 stage included
     - +197 ps or more

The unbuffered slacks time wide fan-outs without buffers and are
pessimistic, while the layout estimate adds the buffers, clock tree and
wires that layout is expected to add. By the estimate the whole design
meets the 1,667 ps clock with 41 ps to spare, its worst path in the
watermark tracker. The CRC-32 stage is built from one XOR reduction per
output bit, because the bit-serial form synthesized into XOR chains about
twenty gates deep. The bank response reaches the lanes through a one-hot
lane select registered in the bank. The lane's own layout and its timing
after placement are described in ``doc/signoff.rst``.

Configuration and monitor
~~~~~~~~~~~~~~~~~~~~~~~~~

The APB bridge carries each access into the core domain with a handshake
through synchronizers, and answers with PSLVERR while the core is in reset.
The request fields and the response cross as bundled data beside the
request and acknowledge bits. The request fields follow the bus while no
request is open and hold until the acknowledge, and the response flops have
no reset, so neither reset changes a field that the other clock is about to
capture. A core reset forces the acknowledge high, and the answer then takes
its error from the synchronized core state. The acknowledge passes three
flops on ``pclk`` against two for that state, so the forced acknowledge is
never seen before the reset that caused it.
The configuration unit answers its own registers one cycle after the bridge
presents the request. It registers a request in the monitor window (0x100 to
0x1FF) before passing it on, so the monitor's decode and snapshot paths start
at a flop, and the monitor's answer passes through the unit's response flops.
A monitor register therefore answers three cycles after the request.
The configuration unit holds the staged and static registers and validates a
staged set with a small shift-and-add engine over several cycles. Each
product's operands are loaded in the step before it, and the accumulator
starts from the terms that its check adds, so every check compares one
register with a threshold. The accumulator adds its lower ten bits once and
its upper ten bits both with and without a carry, and the carry of the lower
half selects the upper sum. The step register is one-hot, and each group of
product and result registers takes its load selects from flops of its own,
loaded from the next step, so no step decode drives more than one group.
The validator's start is decoded apart from the snapshot enables of START
and COMMIT, so it does not wait behind their fan-out. The job state and
COMMIT_STATUS take a start net of their own, which synthesis may still drive
from the last inverter of the snapshot enable tree. While a commit validates,
the unit registers NEWEST_SLICE, subtracts it from the target in two 16-bit
halves in the next stage, with the borrow of the lower half in a flop of its
own, and compares the distance with the slot reserve of the last accepted set in the stage
after, which is kept as the boundary count of that set's own validation plus
one. That compare reads an upper difference equal to the borrow as a
distance below 65,536. A set that adds a link and lands within the reserve is refused with
code 11 instead of being handed to the slice table. The COMMIT target
register follows the write data whenever no job runs, so it needs no
address decode. The
monitor keeps per-link counters, takes a consistent snapshot of one link on
request, and keeps the occupancy histogram, worst latency, ECC counts and
interrupt registers. Hit outcomes and truncation counts are sorted by link
and the lane counts added in pairs in one stage, the pairs are netted into
the placed and truncated deltas in the next, and every per-link counter adds
its increment in the third, so all counters of one cycle change together.
Every per-link counter registers the carry out of its low ten bits and adds
it to the bits above in the next cycle. For the small counters that sum loads
the upper bits and also feeds the snapshot, so no adder follows the link
select. The placed and truncated counters take large deltas, so their carry
is added to the middle bits alone. Their upper twelve bits only step by one.
The step out of the middle bits is registered as well and taken in the next
cycle, and the upper bits keep their values plus and minus one in registers,
so a step only selects. A snapshot of these two takes a pending step and
keeps the pending carry in a flop beside it, which is added at the snapshot
output. The snapshot loads on a write with any strobe set, and the strobe of
byte 0 alone picks the written link or the held one, so the address decode
only drives the load enable. Each histogram bin has its own incrementer,
enabled by its own flop of the decoded bin. The bins and the ECC counts
register the carry out of their low eight bits in the same way, and a read
gives the upper bits plus the pending carry. The per-link counters and their snapshot sit in
``bw_monitor_links``, the histogram, latency, ECC, admission and trigger
counters and the interrupt registers sit in ``bw_monitor_stats``, and
``bw_monitor`` decodes the register accesses and answers them.
``bw_monitor_links`` hands its registered link timeouts to
``bw_monitor_stats`` (``links_stats_timeout``) for the timeout interrupt.

Flow control and ordering
-------------------------

Links and the timing stream cannot be back-pressured except by
``fe_hold``. Inside the core every path is valid/ready. Ordering rests on
four points: the close token divides placed from stale hits, the flush token
makes a slice readable only after its last write, records are dispatched in
slice order, and each uplink carries one record at a time.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Demand
     - Provision
   * - Items into the router
     - 1.6 per cycle at full occupancy
     - 2 per cycle
   * - Page writes
     - about 0.1 full pages per cycle plus one last page per chain, which
       carries the chain descriptor
     - 1 per cycle into the write path
   * - Chain descriptor RAM
     - three accesses per chain (write, lane read, release read), 1.5 per
       cycle with backlogged 16-tick slices at 0.2 hits per tick
     - 1 per cycle, one-port RAM
   * - Output
     - 51.2 bits per cycle of hits at full occupancy
     - 4 x 64 bits per 3.75 cycles = 68.3
   * - Buffer
     - about 47% at full load, window 8, 256-tick slices
     - 8,192 pages, target below 75%
   * - Skew
     - 40 us = 6.25 periods of 256 ticks
     - window 8

A full 256-tick slice is 6,144 hits of 32 bits, which takes 3.0 slice
periods on one 10.24 Gb/s uplink. A slice that has waited the whole link
timeout can therefore not leave within one further period at full load,
whatever the design, while whole-slice emission on one uplink is kept.
