Birdwing-TSB interface specification
====================================

Birdwing-TSB takes hits from 24 front-end links, sorts them by time into
slices held in a 512 KiB shared page buffer, and sends each finished slice
whole on one of two or four 64-bit AXI4-Stream uplinks. This document gives
everything that can be seen at the ports and registers. You can build a
reference model and a testbench from it without reading the RTL.

Clocks and resets
-----------------

The core runs on ``clk`` at 600 MHz. A tick is one 40 MHz bunch crossing and
lasts exactly 15 ``clk`` cycles. The link PHYs, the timing stream and the
uplinks are synchronous to ``clk``. The APB4 port runs on ``pclk``, which is
asynchronous to ``clk``. Every register lives in the core domain.

Both resets are active low. They assert asynchronously and release
synchronously, each through its own two-flop synchronizer. Inside the core
the synchronized reset passes two more flops in every unit before it
reaches that unit's logic, so every unit leaves reset on the same edge.
Counting the first rising edge of ``clk`` after ``rst_n`` rises as edge 1,
the core is in reset up to and including edge 4. A link word or timing
message presented in the cycle that ends at edge 5 is the first one the core
takes, and anything presented at edge 4 or earlier is ignored. ``up_tvalid``
is low and ``fe_hold`` is high on every link up to and including edge 4. An
APB access is served normally when the core is out of reset by the time the
bridge looks (see Access rules).

The APB side of the bridge leaves reset on the second rising edge of
``pclk`` after ``presetn`` rises. While it is in reset, ``PREADY`` is low, so
an access that a master starts then waits and is served once the bridge is
out of reset.

.. list-table:: Reset of one domain alone
   :header-rows: 1

   * - Reset
     - Effect
   * - ``rst_n`` (core)
     - Clears every register, counter, slice and page. ``up_tvalid`` falls
       at once, also in the middle of a record, and the back end must
       discard a record that ended without TLAST. ``fe_hold`` is asserted on
       every link while the core is in reset. No link word, timing message or
       APB access is accepted while the core is in reset. Link words and
       timing messages are ignored, and every APB access completes with
       PSLVERR. After release the block is idle and no run is active.
   * - ``presetn`` (APB)
     - Clears only the APB side of the bridge. An access cut off by the reset
       is either completed in the core or not executed at all, and never
       twice. The core, its registers, the run and the uplinks carry on.
       ``irq`` reads low until the synchronizer has refilled, two ``pclk``
       cycles after release.

The first APB access after either reset ends is served normally, as long as
the core is out of reset.

Ports
-----

.. list-table:: Ports of ``bw_tsb_top``
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Core clock, 600 MHz.
   * - ``rst_n``
     - in
     - 1
     - Core reset, active low.
   * - ``pclk``
     - in
     - 1
     - APB clock, 25 MHz to 200 MHz.
   * - ``presetn``
     - in
     - 1
     - APB reset, active low.
   * - ``phy_rx_valid[l]``
     - in
     - 24 x 1
     - A word is present on link ``l`` in this cycle.
   * - ``phy_rx_data[l]``
     - in
     - 24 x 32
     - The word.
   * - ``phy_rx_ctrl[l]``
     - in
     - 24 x 1
     - The word is a control word.
   * - ``fe_hold[l]``
     - out
     - 24 x 1
     - Asks front end ``l`` to stop sending hits. It keeps sending idles.
   * - ``tim_valid``
     - in
     - 1
     - A timing message is present.
   * - ``tim_kind``
     - in
     - 1
     - 0 for TIME, 1 for TRIGGER.
   * - ``tim_timestamp``
     - in
     - 24
     - Bunch-crossing timestamp of the message.
   * - ``up_tdata[u]``
     - out
     - 4 x 64
     - AXI4-Stream data of uplink ``u``.
   * - ``up_tvalid[u]``
     - out
     - 4 x 1
     - AXI4-Stream valid.
   * - ``up_tlast[u]``
     - out
     - 4 x 1
     - Last beat of a record.
   * - ``up_tready[u]``
     - in
     - 4 x 1
     - AXI4-Stream ready from the serializer.
   * - ``up_xoff[u]``
     - in
     - 4 x 1
     - Back end asks uplink ``u`` to pause.
   * - ``paddr``
     - in
     - 12
     - APB4 byte address.
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control.
   * - ``pwdata``
     - in
     - 32
     - APB4 write data.
   * - ``pstrb``
     - in
     - 4
     - APB4 byte strobes.
   * - ``pprot``
     - in
     - 3
     - APB4 protection, ignored.
   * - ``prdata``
     - out
     - 32
     - APB4 read data.
   * - ``pready``
     - out
     - 1
     - APB4 ready.
   * - ``pslverr``
     - out
     - 1
     - APB4 error.
   * - ``irq``
     - out
     - 1
     - Interrupt, level, synchronous to ``pclk``.

Packed arrays are indexed by link or uplink, so ``phy_rx_data[l]`` is bits
``[32*l+31:32*l]`` of the flattened port.

Time
----

Local time
~~~~~~~~~~

The block keeps a 48-bit local tick time that advances by one every 15
cycles. A core reset clears it to zero, and it first reads one 15 cycles
after the core leaves reset (edge 19 in the count of Clocks and resets). It
is loaded with ``START_TIME`` when a run is started. Every TIME message
loads it with the message timestamp extended to 48 bits as below, two cycles
after the message. With the message in cycle ``a``, words and timing
messages presented from cycle ``a + 3`` are extended against the new time,
and those presented up to cycle ``a + 2`` against the old one. Local time
keeps advancing through link silence and XOFF. TRIGGER messages go to the
trigger matcher (see Triggered mode).

Extension of 24-bit timestamps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A 24-bit timestamp ``ts`` is extended against local time ``L`` to the 48-bit
value nearest ``L``. With ``d`` the difference ``ts - L[23:0]`` taken modulo
2^24 and read as a signed 24-bit number, the extended time is ``L + d``. A
front-end timestamp that wraps past 2^24 inside a slice is therefore
harmless, and a link that resumes after any silence gets true times.

A header or idle timestamp is implausible when ``d`` is above +4,096 ticks or
below -65,536 ticks. Front ends lag local time by up to 40 us (1,600 ticks),
so a healthy link never comes near either limit.

Front-end links
---------------

Word format
~~~~~~~~~~~

Each link carries 32-bit words with a control flag. A link delivers at most
one word per tick on average, but words can come in every cycle in bursts.
Over any ``k`` ticks (``15 x k`` cycles) a front end must send no more than
``k + 24`` words, so a burst at one word per cycle is at most 24 words above
the average. This also holds just after ``fe_hold`` falls (see Admission
control).

.. list-table:: Link words
   :header-rows: 1
   :widths: 15 8 77

   * - Word
     - ctrl
     - Fields
   * - Header
     - 1
     - [31:28] = 0xA, [27:24] ignored, [23:0] frame timestamp.
   * - Hit
     - 0
     - [31:24] tick offset from the frame timestamp, [23:19] ignored,
       [18:0] pixel payload. The hit time is the extended frame timestamp
       plus the offset.
   * - Trailer
     - 1
     - [31:28] = 0xE, [27:21] ignored, [20:16] hit count (0 to 16), [15:0]
       CRC-16.
   * - Idle
     - 1
     - [31:28] = 0x5, [27:24] ignored, [23:0] timestamp. A heartbeat, which
       promises that no later hit on the link is older than this timestamp.

A frame is a header, 0 to 16 hit words and a trailer. Hit offsets within a
frame must not decrease. The CRC-16 uses polynomial 0x1021 with initial value
0xFFFF, no reflection and no final XOR. It covers the header word and every
hit word of the frame in order, each word taken most significant bit first.
The trailer is not covered.

Lock
~~~~

After reset a receiver is unlocked. It locks after four consecutive control
words of header, trailer or idle type, whatever their other fields. Hit
words neither count towards lock nor break the run, and a word of unknown
type starts the count again. The word that completes the run is still
handled as unlocked, so a header there starts a frame that is ignored. Its
hit words and trailer are dropped without counting an error, a frame or a
hit. While unlocked the receiver passes nothing on and counts no error.

A locked receiver loses lock after four error events in a row with no good
frame or good idle between them, and counts one lock loss. Overflows are not
counted as error events, because they come from back-pressure inside the
block. A word that commits a frame or a time marker clears the
run. After a lock loss the receiver forgets the link's last accepted time
and needs four good control words again.

Errors
~~~~~~

Hits of a frame are held back until the trailer has been checked, and a
failing frame is dropped whole. Each error below is counted once.

.. list-table:: Receiver errors
   :header-rows: 1
   :widths: 50 50

   * - Condition
     - Dropped, counted in
   * - Trailer CRC differs
     - Frame, ``CRC_ERRORS``
   * - Trailer count differs from hits received
     - Frame, ``FRAMING_ERRORS``
   * - Hit word outside a frame
     - The word, ``FRAMING_ERRORS``
   * - Header inside a frame
     - Open frame, ``FRAMING_ERRORS``. The new header starts a frame.
   * - Trailer outside a frame
     - The word, ``FRAMING_ERRORS``
   * - Unknown control type
     - Open frame if any, ``FRAMING_ERRORS``
   * - 17th hit word, or a decreasing offset
     - Frame, ``FRAMING_ERRORS``
   * - Implausible header timestamp, or one earlier than the link's last
       accepted time
     - Frame, ``TIMESTAMP_ERRORS``
   * - Implausible idle, or one earlier than the link's last accepted time
     - The idle, ``TIMESTAMP_ERRORS``
   * - Receiver buffer full when a hit arrives
     - Frame, ``OVERFLOWS``
   * - Receiver buffer full when an idle passes its checks
     - The idle, ``OVERFLOWS``

After an error inside a frame, or a stray hit or unknown word outside one,
the receiver discards words up to the next header, idle or trailer. A
trailer there ends the discard without a further error, so a broken frame
counts one error. An unknown type is always counted. An idle inside an open
frame drops the frame with one framing error and is then handled as a normal
idle. A trailer whose count and CRC are both wrong counts as a framing error
only. A header inside a frame that also has a bad timestamp counts both
errors.

The link's last accepted time is updated only by a committed frame (its last
hit, or its header when it has no hits) and by a time marker written to the
receiver buffer. Each timestamp is extended against local time in the cycle
the word is presented. The receiver buffer holds 128 entries, each a hit or
an idle's time marker. A word is checked against the buffer in the fourth
cycle after it is presented. The buffer is full when it holds 128 entries,
committed or not, at the start of that cycle.
Entries of a frame that the word itself drops are not counted, and an entry
that the router takes in the same cycle makes no room for the word.

Time-slices
-----------

Slices
~~~~~~

A run is started with a first slice ID and a start time. Slice IDs are 32-bit
and consecutive, and wrap. Slice ``s+1`` starts where slice ``s`` ends. A
slice lasts ``SLICE_TICKS`` ticks (16 to 4,096) and holds every accepted hit
whose time lies in ``[start, start + SLICE_TICKS)``. Each slice keeps the
parameter set in force when it opened (its epoch).

Up to ``WINDOW`` slices (1 to 16) are open at once. Slices open in ID order
as soon as the window has room and the slice's slot (its ID modulo 32) is
free. Only the oldest open slice closes, for one of these reasons:

1. Watermark: every live link in the slice's mask has passed the slice's
   end. This is the normal way a slice closes.
2. Window depth: a hit or idle waits beyond the newest open slice while the
   window is full (see Hit outcomes).
3. Forced: admission control is in overload and no closed slice holds pages
   (see Admission control).
4. Run stop: every open slice closes, oldest first, and no new slice opens.

Each slice is emitted once, whole, as one record on one uplink, and records
are dispatched in slice-ID order. A streaming slice's record can start while
the slice is still open (see Early dispatch), but its trailer leaves only
after the slice has closed and its last hit has been written.

Link liveness and the watermark
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The time of a link is the latest time of the hits and idles of that link
that have left the receiver buffer. An earlier time, which a link can send
after a lock loss, is ignored, so the time never moves backwards. A link has
passed a slice when its time is at or after the slice's end. Before its
first item of a run a link has passed nothing.

The oldest open slice closes by watermark when at least one link of its
mask is live and every live link of its mask has passed its end. The live
links of a slice are the links in its own mask that are not dead, so a link
removed from the mask by a commit still holds every slice opened before the
commit until it passes their end or times out. Slices of the new epoch
ignore it. A slice with no live link closes only by window depth, forced
close or run stop.

A link is dead when three conditions hold together while a run is running:

* its age has reached ``LINK_TIMEOUT``
* its receiver has taken no PHY word for the silence limit of 1,024 cycles
* none of its items has been pending for 8 cycles

The age measures how far the link's own time has fallen behind, and the
silence limit keeps a link that is still sending from being declared dead
however far behind it is. An item is pending from its frame's commit in the
receiver buffer until the router takes it from the link's head (see
Catch-up rate) to place or drop it. The third condition keeps a link live
until every item it delivered has left its head, so none of them can be
made stale by a close that the link's death allows. A dead link
leaves the watermark at once, counts one in SNAP_TIMEOUTS, raises interrupt
cause 8 and is shown in DEAD_LINKS. No link is declared dead while no run is
running, and START clears every dead link.

In normal operation a link's last items leave its head long before its
silence reaches the limit, so the third condition moves no death. A link's
items stay pending longer, and its death waits for them, while they wait
beyond the window (see Hit outcomes). This happens during a catch-up, while
a commit's target search has not yet passed them, and while the window
cannot move because every slot holds a record for an uplink in XOFF. A
receiver buffer that filled during such a wait then drains at one item in
every 12 cycles while every link is busy, in up to 1,536 cycles.

The age is kept in cycles from the link's newest time, which is taken at the
receiver input, before the receiver buffer. It is updated by these words and
by no other:

* An idle that is accepted as a time marker, with its extended timestamp.
* A trailer that passes its hit count and CRC-16 checks, with the time of the
  frame's last hit, or its header time when the frame has no hits. A frame
  dropped only because the receiver buffer was full counts too, and a frame
  dropped for any other error does not.

When such a word is presented in cycle ``p`` with time ``t`` and ``t`` is
later than the link's newest time so far in the run, ``t`` becomes the
newest time and the age is set to ``15 x (L - t)``, where ``L`` is the local
time against which the word was extended. A time ahead of local time sets
the age to zero. The age then grows by one every cycle. A reload of local
time by a TIME message does not change it, and a time that is not later than
the newest one does not reset it. At START every link's age and silence
start from zero and its newest time is forgotten, so until its first time of
the run a link's age counts from the run start. The silence count starts
again at every PHY word, whatever its type, and at START.

A dead link that takes a PHY word again is readmitted when the oldest open
slice next closes, for any reason, and not before. Until then its hits are
placed in open slices as usual. The slice whose close readmits the link
still counts it as dead. A word that arrives in the cycle that close is
decided, or later, waits for the following close. A readmitted link that
still meets all three conditions is declared dead again at once.

Every record carries in T5 the links of its slice's mask that were dead
when it closed. In an event record H7 carries them too, and their link
blocks have bit 24 set. In a slice record bit 24 is always zero, because a
block can leave before the slice closes.

.. list-table:: Watermark timing
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Cycles
   * - Newest time of a link taken from a word presented in cycle ``p``
       with lag ``15 x (L - t) = a`` cycles, the last PHY word in cycle
       ``q >= p``, the last item taken from the link's head in cycle ``e``
       (2 cycles after it left the receiver buffer, when the router grants
       it at once), and no later newest time, word or item: the link is
       dead from cycle
     - ``max(p + LINK_TIMEOUT - a, q + 1,024, e + 8) + 3``
   * - No newest time in the run, started in cycle ``r``, the last PHY
       word in cycle ``q`` (or none, ``q = r``) and the last item taken from
       the link's head in cycle ``e`` (or none, ``e = r``)
     - ``max(r + LINK_TIMEOUT, q + 1,024, e + 8) + 3``
   * - From the link turning dead to the close of an oldest slice that waited
       only for it
     - 3
   * - From an item leaving the receiver buffer to the close of the slice it
       completes, when the router grants it at once
     - 11
   * - Added to the line above for each cycle the router's arbiter serves
       other links (at most 11 with every link busy), each cycle the router
       grants nothing because page assembly has held its output buffer full,
       and each window open while the item waits
     - 1 each
   * - Added for each slice closed while the item waits
     - 4
   * - From a close to the first watermark result for the next slice
     - 6

``LINK_TIMEOUT`` counts cycles of ``clk``. A write during a run applies from
the cycle after the write, and is compared with the age already counted. A
link that meets the other two conditions and whose age has already reached
the new value is declared dead in the next cycle. A larger value does not revive
a dead link.

``LINK_TIMEOUT`` must be at least ``15 x lag + 1,024`` cycles, where ``lag`` is
the largest lag in ticks, over the live links, between a newest time and the
local time at which its trailer or idle is presented. The lag includes the
front end's own latency with its jitter and backlog, a frame's span and its
time on the wire. The silence limit covers the receiver buffer's drain, and
the third condition of the dead rule covers a longer drain after a wait, so a
link's last frame leaves the buffer before the link can be declared dead.
For front ends that lag by up to 40 us (1,600 ticks) with up to 100 ticks
more for jitter, backlog, span and wire time, the smallest value is
``15 x 1,700 + 1,024 = 26,524`` cycles. A smaller value is not refused,
but then a link that falls silent is declared dead only at its last word plus
the silence limit, later than its newest time plus ``LINK_TIMEOUT``.

Early dispatch
~~~~~~~~~~~~~~

A streaming slice is dispatched to an uplink before it closes when its
close is forecast to come within the time its record needs to leave. Link
blocks of complete links then leave while the slice waits for the rest, so
the record ends about one block after the close rather than a whole slice
emission after it. The slice still closes by the usual rules, its record
is still one whole record on one uplink, and the trailer leaves only after
the close.

Only the next slice in dispatch order is considered, and only while it is
open, belongs to a streaming epoch and the run is running. No slice is
dispatched early while a slice of a triggered epoch older than it is in
the table. Triggered slices newer than it, and a triggered set that is
armed, do not stop early dispatch, so the streaming slices before a switch
to triggered mode keep their latency, including those still open when the
switch's target slice opens. An early record holds its uplink until its
slice closes, and the event records that free held triggered slices need
the uplinks too. Every triggered slice in the table is then newer than
every slice with an early record. Only the oldest open slice closes, so
each slice with an early record closes before any of those triggered slices
does, and no event can be dispatched before the triggered slices under its
window are complete. An event therefore never waits for an early record
whose slice is still open. A closed slice is dispatched as soon
as it is complete, as before. The forecast ``F``, in
cycles, is the smaller of two terms:

* ``A``, the largest over the links that are live, in the slice's mask and
  have not passed the slice's end, of the smaller of ``15 x (E - t)`` and
  the cycles left until the link would be declared dead,
  ``max(LINK_TIMEOUT - g, 1,024 - s)``. Here ``E`` is the slice's end,
  ``t`` the link's time, ``g`` its age and ``s`` the cycles of silence
  already counted for it. ``A`` is
  zero when no such link exists.
* ``B``, the time the leading link needs to force window-depth closes up to
  this slice, ``15 x (N + k x L - t_lead)``, where ``N`` is the end of the
  newest open slice, ``k`` the number of open slices older than this one,
  ``L`` this slice's length and ``t_lead`` the latest time of any live link
  in the next slice's mask. ``B`` counts only while the window is full, and
  is zero when it would be negative.

The forecast leaves out the third condition of the dead rule, so a link
whose items are still pending can outlive it, and an early record then
holds its uplink until its slice closes.

The emission time ``D`` is 30 cycles for every page the slice holds, the
time one page of 16 hits takes on a 10.24 Gb/s uplink. The slice is
dispatched early when ``F <= D``, from a forecast at most 8 cycles old. The
rule is a forecast. A wrong one can cost latency or hold an uplink longer
than needed, but it never changes what a record contains.

.. list-table:: Early dispatch timing
   :header-rows: 1
   :widths: 70 30

   * - Term of the rule in cycle ``c``
     - Taken from cycle
   * - Candidate, window and base (``E``, ``N``, ``k``, ``L``, masks)
     - ``c - 8``
   * - Link times ``t`` and ``t_lead``, as the watermark tracker holds them
     - ``c - 7``
   * - Ages ``g``, silence counts ``s`` and ``LINK_TIMEOUT``
     - ``c - 5``
   * - Dead links
     - ``c - 4``
   * - Pages counted in ``D``: those started before cycle
     - ``c - 2``

The router hands a link time to the tracker 6 cycles after its item left
the receiver buffer when it grants the item at once, and the tracker holds
it from the next cycle. When the rule holds in cycle ``c`` and no record waits
for a lane, the record is offered to the uplink scheduler in cycle
``c + 1``. After any record is loaded in cycle ``c``, the next early
dispatch can be decided in cycle ``c + 3`` at the earliest.

Once dispatched, the record's header leaves once its uplink has taken the
previous record's last beats. A link's block is sent only after that link's
chain for the slice is final. A chain is final once a later hit or idle of
the link has ended it, or the slice has closed, and every write of the chain
has reached the buffer. Blocks are sent in an order the block chooses, each
naming its link, and no link appears twice. The trailer follows the last
block once the slice is complete. The lane waits without holding a buffer
read port, so other lanes read at full rate meanwhile.

.. list-table:: A started record meets a close or an error
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Outcome
   * - Watermark, window depth, forced close or run stop
     - The slice closes as usual. The blocks of the links still missing
       follow, and T0 carries flag 1, 2 or 3 as for any record. H4 shows
       only the flags known when the header left.
   * - Truncation (a hit of the slice finds no free page)
     - Blocks that have started are sent whole. Once the slice is complete
       no further block starts. The hits of the chains not sent are
       discarded with their pages and counted as TRUNCATED for their links.
       T0 carries flag 0, T1 counts the hit items of the blocks sent plus
       the hits discarded, and T4 lists the links whose blocks were sent.
   * - Uncorrectable chain or page descriptor, uncorrectable hit data
     - As for any slice record (see Memory errors).
   * - XOFF on the uplink that carries it
     - The record pauses and resumes on the same uplink. It never moves.
   * - A commit whose target is the next slice
     - None. The record keeps its own slice's parameters.
   * - A link falls silent after its block has left
     - None for the block. T5 lists the link if it is dead when the slice
       closes.
   * - Core reset
     - The record ends without TLAST, as any record does.

Latency bounds
~~~~~~~~~~~~~~

With every link live, a slice's last word leaves within window depth plus
four slice periods after its final tick. With one link silent it leaves
within ``LINK_TIMEOUT`` plus one slice period, whatever the silent link's
lag, when ``LINK_TIMEOUT`` meets its limit (see Link liveness and the
watermark). Both bounds hold at full load with 40 us of skew and four
uplinks, and a test judges every record against them.

The silent-link bound follows from the age. A slice that waits for the
silent link ends after the link's newest time, and the link's age reaches
``LINK_TIMEOUT`` by ``LINK_TIMEOUT`` cycles after local time passes that
newest time. Its last word has by then waited the silence limit, so the
link is declared dead and the slice closes within a few cycles. The slice's
record is normally under way by then, so only the blocks still missing and
the trailer leave after the close. The bound assumes that the link's
receiver buffer drains within the silence limit, as it does in normal
operation. After a wait that filled the buffer, the death, and so the
close, can come up to the buffer's drain later (see Link liveness and the
watermark).

A record that starts before its slice closes ends at the later of two
times, one block and the trailer after the close, and its own first beat
plus its emission time (30 cycles per page of the whole record). The
forecast counts only the pages that the slice holds when it is judged, so
the record of a slice that is still filling can start later than its whole
emission needs, and then ends after the first of the two times. This costs
latency only in slices that close by window depth long before the silent
link could be declared dead.

Several slices can wait for the same dead declaration. They close in ID
order within a few hundred cycles of it, and their final ticks lie one slice
period apart, so each later slice has one more period of its bound left.
Up to ``UPLINKS`` of them are under way early, one on each uplink, and
these finish one block and the trailer after their closes. A further one
starts when one of those frees and then needs its whole emission time (30
cycles per page, about three periods for a full 256-tick slice on one
uplink). Its final tick lies at least ``UPLINKS`` periods after the first
waiting slice's, so with four uplinks it still leaves within its bound.

Hit outcomes
~~~~~~~~~~~~

Every hit of a good frame ends in exactly one of these counters of its link.
The first row whose condition holds gives the outcome.

.. list-table:: Hit outcomes
   :header-rows: 1
   :widths: 18 82

   * - Outcome
     - Condition
   * - PRERUN
     - No run has been started since reset, or the hit time is before the
       run start time.
   * - STALE
     - The hit time is before the oldest open slice, or no run is running
       (stopped or stopping) and the hit lies beyond the newest open slice
       or no slice is open, or the hit's slice is older than the newest
       slice in which a hit or idle of the same link was placed since the
       run started.
   * - MASKED
     - The hit's slice does not have the link in its mask, or the hit lies
       beyond the window and its link is neither in the mask its own slice
       will open with nor in any open slice's mask.
   * - TRUNCATED
     - The hit's slice is truncated, because a hit of it found no free page,
       or because it opened during overload under the TRUNCATE policy, or
       because the hit was dropped while waiting for its slice to open (see
       Admission control). Hits already placed in that slice move from
       PLACED to TRUNCATED when the slice is emitted, so until then they are
       counted as placed. A slice of a triggered epoch is never emitted as a
       record, so its hits placed before it was truncated stay PLACED and
       are sent in every event whose window holds them.
   * - PLACED
     - Otherwise. The hit appears in its slice's record (streaming mode) or
       in every event whose window holds it (triggered mode).

A hit that lies beyond the newest open slice while the run is running waits
in its receiver until the window has moved, so it is never lost by waiting
unless the TRUNCATE policy drops it (see Admission control). It waits when
its link is in the mask its own slice will open with or in an open slice's
mask. The mask its slice will open with is that of the armed commit when the
hit lies at or after the start of the commit's target slice, and the next
slice's otherwise. A link that a commit adds back to the mask therefore has
the hits of the new epoch wait, however far the window lags behind them.
They also count for a window-depth close, so the window moves towards them
even when every link of the current mask is dead and no slice closes by
watermark.
After a commit is armed the block steps from the next slice to the target,
one slice every two cycles, to find the target's start. A hit beyond the window
that this search has not yet passed, and whose link is in only one of the
two masks, waits until the search ends and is then judged as above. It is
not dropped while it waits, and until the search ends it counts for a
window-depth close only when its link is in the next slice's mask or in an
open slice's mask. A link that a commit removes from the mask has its hits
beyond the window wait while it is in an open slice's mask, and they count
for a window-depth close too, so the window still moves when every other
link of the open slices' masks is dead. A commit
armed after a hit beyond the window was counted MASKED does not change that
outcome.
Under watermark closure a hit is never stale unless its link was dead or
the slice closed by window depth, forced close or run stop. For those closes
the order between a hit and the close is set by the block: a hit that
reaches the window before the close is placed, one that reaches it after is
stale. A test must allow either outcome for a hit whose slice closes by
window depth when its frame's trailer is presented at the PHY at most 1,562
cycles before the trailer or idle of the item that causes the close, and
must then find it in exactly one of the two counters. This allowance holds
while the router can grant, and grows by one cycle for every cycle that page
assembly keeps the router's output buffer full and by 4 cycles for every
slice closed meanwhile, because the router grants nothing while a close
passes through it. Under HOLD the close gate (see Catch-up rate in
Admission control) keeps a slice from closing by window depth while the
head of a live link whose receiver holds more than 12 entries lies in it,
and a test may rely on that.

The last STALE rule applies after a lock loss, when a front end can send
hits again from an earlier time. Such a hit would otherwise start a second
page chain for a slice and link whose chain may already be complete. For
example, with 256-tick slices a link whose hits have reached slice ``s + 4``
and that then resends from 1,000 ticks earlier has every resent hit before
the start of ``s + 4`` counted as STALE, even where its slice is still open.
The rule compares slice starts, so it also holds across a change of slice
length.

Idles are classified like hits but never counted. An idle counts as placed
for the STALE rule where a hit at its time would be placed.

Free pages
~~~~~~~~~~

Hits are stored in pages of 16. Each link fills its own pages, so a slice
with ``h`` hits on a link uses ``ceil(h / 16)`` pages for it. The buffer has
8,192 pages. When a hit finds no page free, its slice is truncated.

At full load (24 links, 256-tick slices, window 8, four uplinks) the steady
state uses about 47% of the pages. The open window holds about 37.5%, and
slices being emitted and the 40 us link skew add the rest. ``STAGE_HIGH`` can
be set above that figure.

A START that is acted on finds no slice holding a page, so the block first
gives every page back. The free lists and the ready queue are emptied and
pages are handed out from the never-used pages again, as after a core reset.
PAGES_USED then reads the 16 pages of the ready queue, PAGES_FREE 8,176 and
PAGES_LOST 0. This returns the pages counted in PAGES_LOST and the pages
that an uncorrectable chain descriptor left counted in PAGES_USED (see
Memory errors). It happens before the staged set is validated, so a refused
START gives the pages back too.

Memory errors
~~~~~~~~~~~~~

Each page holds its 16 hits as eight 64-bit words and its page descriptor
(next page, hit count, first tick) as a 32-bit word. Each chain descriptor
(the head page, tail page, page count and hit count of one link's chain in
one slice) is a word of its own. Every word is stored with a SECDED code. A
page is written whole, descriptor included, when its hits are stored, and a
release later rewrites only the descriptor of the chain's last page. A chain
descriptor is written once, before its slice is complete.

The block checks words in four kinds of read:

* The formatter reads every word of each page it reads for a record. These
  include the words past the last hit of a block's last page and, for an
  event, the page past the window at which a chain walk stops.
* The formatter reads the chain descriptor of each chain that a record
  covers, once per record.
* The release engine reads the chain descriptor of each chain of a slice
  when the slice is released.
* The free list reads the descriptor of each released page before it hands
  the page out again. The hit words are not checked in this read.

A corrected word is used as corrected but is not written back. A single-bit
error therefore stays in the RAM until the word is written again, and each
read in between corrects it and counts it again. For example, a corrected
page descriptor error that a record reported counts once more in
ECC_CORRECTED when the free list reads that descriptor, unless the page was
the chain's last page, whose descriptor the release rewrote. The free list
reads it some time after the release, once the page reaches the head of its
list, so you cannot tell in advance whether a register read comes before or
after it. A chain descriptor error that a slice record reported is counted
once more when the slice is released, after the record's last beat, and an
error in a triggered slice's chain descriptor is counted once by every event
record that covers the slice and once at its release.

Each read adds at most one to ECC_CORRECTED and at most one to
ECC_UNCORRECTABLE, however many of its words had errors, sets ECC_LAST_PAGE
to its page and raises interrupt cause 3, 4 or both. A read with both a
corrected and an uncorrectable word counts in both. For a chain descriptor
read, ECC_LAST_PAGE is set to the chain's head page as decoded. That is the
true head page after a corrected error. After an uncorrectable error the
head field may itself hold a flipped bit, so ECC_LAST_PAGE can then name
another page. Reads of several banks and of the chain descriptors can find
errors in the same cycle, and then every one is counted and ECC_LAST_PAGE
ends on one of them that the block chooses.

A record reports only the errors of the reads made for it (T2, T3 and record
flags 6 and 7), so a record whose pages and chain descriptors hold no error
has none of these set. A corrected chain descriptor sets the link's bit in
T3 and record flag 6, and the link's block is sent in full. An uncorrectable
chain descriptor sets the link's bit in T2 and record flag 7, and none of
that chain's hits are sent:

* In a slice record, the link's block is a control item with a hit count of
  zero and bits [27:25] zero, followed by a pad item. The link stays in T4,
  the block is counted in T6, and T1 leaves out the chain's hits. A
  truncated slice's record has no blocks, and its T1 and the link's
  SNAP_TRUNCATED count leave out the chain's hits.
* In an event record, the chain adds no hits to the link's block, and bit 26
  of the link's control item is set. The link's hits from other covered
  slices are sent as usual.

A link's chain whose page descriptor or chain descriptor was uncorrectable
in a record read is never returned to the free lists, and in an event
record this applies to the link's chain in every covered slice. Its pages
are counted in PAGES_LOST by the page count that the release engine reads
from its chain descriptor. An uncorrectable descriptor met by the free list
ends that list, and the pages still on it are counted in PAGES_LOST.

When the release engine finds a chain descriptor uncorrectable, the chain
is not returned to the free lists either. This is the usual outcome for a
chain descriptor that a record found uncorrectable, because the error stays
in the RAM, and it also happens when no record found it. The page count
cannot be trusted, so the chain's pages are not counted in PAGES_LOST and
interrupt cause 7 is not raised for them. They stay counted in PAGES_USED,
where they also count toward ``HIGH`` and ``LOW``, until the next START or a
core reset gives every page back (see Free pages). PAGES_USED + PAGES_FREE +
PAGES_LOST = 8,192 still holds, but until then PAGES_USED includes pages
that no slice holds. Interrupt cause 4 is raised for
the read as for any uncorrectable word.

Admission control
~~~~~~~~~~~~~~~~~

Admission control watches the page count and the slot ring while a run is
running or stopping, and enters overload when either runs short. Under the
HOLD policy it then asks the front ends to stop with ``fe_hold``. Under the
TRUNCATE policy it gives up whole slices instead, and it also enters
overload when the receiver buffer of a link whose items wait beyond the
window is nearly full. Under HOLD it also holds a single link whose items
wait beyond the window, without overload, once the wait has lasted 64
cycles or its receiver buffer holds more than 12 entries, and it does the
same for every link while a commit to HOLD is armed (see HOLD). Outside a
run (before START, and once a stopped run has drained) overload is clear
and no link is held.

The policy, ``HIGH``, ``LOW`` and the slice length used below are those of
the newest open slice. Before the first slice of a run opens they are those
of the run's first set. A commit therefore changes them in the cycle its
target slice opens. The one exception is the wait rule of HOLD, which also
applies while a commit to HOLD is armed.

.. list-table:: Overload
   :header-rows: 1
   :widths: 25 75

   * - Term
     - Rule
   * - Free slots
     - 32 minus the number of slices from the oldest slice whose slot has
       not been freed to the next slice to open. A slot stays in use until
       its slice has been emitted and its pages released, so a record held
       by an uplink in XOFF keeps its slot even while later slots are free.
   * - Slot reserve
     - ``ceil(80 / L) + 1`` for the newest slice's length ``L``: 6 for ``L``
       of 16 to 19, 5 for 20 to 26, 4 for 27 to 39, 3 for 40 to 79 and 2
       from 80 up. It covers the slices that can open while a front end
       reacts to hold, plus one.
   * - Set
     - PAGES_USED is at or above ``HIGH``, or the free slots are at or below
       the reserve, or the policy is TRUNCATE and the receiver buffer of a
       waiting link, dead or live, holds more than 96 entries, committed or
       not. A link does not count for this last term while ``fe_hold`` is
       raised on it or a commit to HOLD is armed, because a held front end
       stops hits before the buffer fills (see HOLD), and the idles that a
       held link then sends are safe to lose. This covers a link still held
       after a commit from HOLD to TRUNCATE.
   * - Waiting link
     - A link whose oldest item, hit or idle, has been found beyond the
       newest open slice, until an item of it is found inside the window,
       counted while the link is in the next slice's mask, in an open
       slice's mask or in the mask of an armed commit. Once its receiver has overflowed, only an item that
       arrived after the receiver ran empty ends the wait, because the items
       the receiver lost may lie beyond the window. For the clear rule, and
       for the links that overload holds, a dead link is not waiting. The
       receiver term of the Set rule and the wait rule of HOLD count a dead
       link as waiting too (see HOLD).
   * - Cleared
     - PAGES_USED is below ``LOW``, the free slots are above the reserve, no
       link has been waiting in the last 16 cycles, the next slice to open
       starts after the latest hit dropped while waiting (see TRUNCATE), and
       the receiver term of the Set rule does not hold.
   * - Latency
     - Overload (STATUS bit 16) follows the page count, free slots, waiting
       links, policy and dropped hits of two cycles earlier. It clears in
       cycle ``t`` only if no link was waiting in cycles ``t - 17`` to
       ``t - 2``. The receiver term takes the buffer's level at the start of
       the cycle before, so a link that was waiting and not held in cycle
       ``t - 2``, with more than 96 entries in its buffer at the start of
       cycle ``t - 3``, sets overload in cycle ``t``.
       ``fe_hold`` follows overload one cycle later, so it rises in the third
       cycle after PAGES_USED reaches ``HIGH`` and, when nothing else keeps
       overload set and no receiver buffer keeps the link held (see HOLD),
       falls in the third cycle after it falls below ``LOW``. A link held
       for its wait (see HOLD) is held whatever overload does.

Waiting links keep overload set after a long stall. When every uplink
has been in XOFF, the window can end up thousands of ticks behind the
links, and it then catches up by window-depth closes (see Catch-up rate
below). Overload
stays set until it has caught up, so under HOLD the front ends stay held
and under TRUNCATE the waiting hits are dropped, and no receiver buffer
overflows with hits while the window moves. While the window cannot move at all, for
example while every slot holds a record for an uplink in XOFF, a held link
keeps sending idles that fill its receiver. The later idles are then lost
and counted in OVERFLOWS, but no hit is lost this way.

Catch-up rate
   While a hit or idle waits at least 8 times the newest open slice's
   length beyond the newest open slice, its link is in the next slice's
   mask and no commit is armed, the block closes the oldest open slice by
   window depth every 4 cycles when nothing else, such as the close gate
   below, holds the router or the table back. The far request is renewed
   after every 8 closes, so the average is about 4.6 cycles a close.
   Closer to the window, or with a commit armed, a window-depth close takes
   about 8 cycles.

   Closes of any reason are at least 64 cycles apart in which the router
   could take items while the block has, in the last 64 cycles, been in
   the state in which it drops waiting items (see TRUNCATE below), whether
   or not any item waited. Otherwise they are at least 22 such cycles apart
   while the hit or idle at the head of some link's receiver does not wait
   beyond the window (see Hit outcomes) and none waits at least 8 times the
   newest open slice's length beyond it. The router judges these heads
   whether or not it has compared them with the window as it stands after
   the last close. The spacing keeps the items and drops between closes
   from being starved. Each close stops the grants for 4 cycles, and the
   drops for about 3 more, until the next slice has opened. With closes 64
   cycles apart the router takes the items of each of 24 waiting links at
   about 1.1 a tick, more than a front end delivers (see Word format), and
   a catch-up in that state runs at about 68 cycles a close.

   Under HOLD a live link with a crowded receiver also holds window-depth
   closes back while its head lies in the oldest open slices (the close
   gate). The head of a link is its oldest item that the router has not
   yet granted. A slice does not close by window depth in cycle ``t`` when,
   in cycle ``t - 3``, the newest open slice's policy was HOLD and a live
   link whose receiver buffer held more than 12 entries at the start of
   cycle ``t - 4`` had its head before the end of that slice. A head before
   the window counts too. The block can also hold the close back while that
   head lies in the second or third oldest open slice, and for up to 3
   cycles after these conditions end. With three or fewer open slices the
   gate also covers a slice that has just opened. While a live link's
   receiver buffer holds more than 12 entries, a window-depth close is then
   held back for 2 more cycles after each slice opens, and the closes every
   4 cycles of a far request do not run while that link's head lies less
   than 8 newest-slice lengths beyond the newest open slice, so those
   closes take about 9 cycles. The gate keeps the hits that a link has
   already delivered from being made stale by another link far ahead.

   The gate holds back the closes asked for by an item just beyond the
   window as well as those of the far request, and a catch-up on the far
   request starts again with a new request once the gate lifts. Watermark
   closes, forced closes and run stop are not affected. The crowded link is
   still granted, so the gate lifts once its receiver holds 12 entries or
   fewer or its head has left those slices. Meanwhile the link that asks
   for the close waits beyond the window and is held by the wait rule (see
   HOLD). The gate is neither counted nor shown in a status bit.

   Each close still needs a free slot for the next slice to open, and a
   slot is freed only once its slice's record has left and its pages are
   released, so a catch-up also waits for the records of the slices ahead
   of it that hold hits. The record of an empty slice is 8 beats, 30 cycles
   of one uplink, so with four uplinks a long catch-up over empty slices is
   paced by the uplinks (about 7.5 cycles a slice), and with fewer the free
   slots fall to the reserve and overload is set. Under TRUNCATE overload
   also comes once a waiting link's receiver passes 96 entries, and the
   rest of the catch-up then runs in the drop state.

The window can also lag the links with pages and slots to spare: at a run
started behind the links' times, after a TIME message or a silence that
moves local time forward, or for the items of a link that a commit adds
back. Waiting alone does not set overload, because under TRUNCATE every
slice that opens would be truncated, and at full load a leading link waits
briefly before each window-depth close. Under HOLD a link that keeps
waiting is held on its own instead (see HOLD). Under TRUNCATE a waiting
link whose receiver buffer holds more than 96 entries does set overload,
so its waiting hits are dropped and their slices truncated before the
buffer fills (see TRUNCATE).

A closed slice can drain while it is closing, or while it has been
completed, emitted or is being released and still holds at least one page
chain.

HOLD
   While overloaded, ``fe_hold[l]`` is raised on every link, whatever the
   masks, as long as a closed slice can drain. When none can, only those
   links that have passed the oldest open slice's end, or are waiting, stay
   held, so the links still inside that slice can close it. ``fe_hold`` is
   registered, changes one cycle after the overload, mask, armed commit or
   drain state it follows, and is asserted on every link while the core is
   in reset. A held front end stops hits within 80 ticks and keeps sending
   idles. Validation check 4 keeps room for what the links deliver in those
   80 ticks, so no hit is lost to the hold reaction.

   Links outside the masks are held too, because a commit can add them
   back, and the items of an added link at or after the target's start then
   wait beyond the window. Validation also refuses a commit
   that adds a link too close to its target (code 11), so a hold raised
   after the arm reaches the front end while the window still has 80 ticks
   or more to move before the slice ahead of the target opens.

   A held link stays held until its receiver buffer can take a whole burst.
   While a run is running or stopping, ``fe_hold[l]`` is raised in cycle
   ``t`` when it was raised in cycle ``t - 1`` and the receiver buffer of
   link ``l`` held more than 12 entries, committed or not, at the start of
   cycle ``t - 2``. This applies whatever overload, the policy and the masks
   are doing in cycle ``t - 1``, and it never raises ``fe_hold`` on a link
   that is not already held. The 116 free entries take the largest burst a
   front end may send once ``fe_hold`` falls (24 words at one word per
   cycle, see Word format), plus the words presented from cycle ``t - 6``
   on, whose checks come after the level was taken, until the front end
   first sees ``fe_hold`` low. Over those two ticks the Word format bound
   allows at most 26 words, so the buffer holds at most 38 entries when the
   link's hits resume.
   The rule matters after a long stall, in which a held link's receiver can
   fill with idles that the router then takes at one item every 12 cycles.
   If ``fe_hold`` fell with the overload, a whole frame sent at one word per
   cycle would overflow that receiver and be lost.

   A waiting link is held without overload, by the wait rule. While a run
   is running or stopping, ``fe_hold[l]`` is raised in cycle ``t`` when
   link ``l``, dead or live, was a waiting link (see Overload) in cycle
   ``t - 1`` and either of these holds:

   * it was a waiting link in every cycle from ``t - 64`` to ``t - 2``
   * its receiver buffer held more than 12 entries at the start of cycle
     ``t - 2``

   The rule covers every link when the newest open slice's policy was HOLD
   in cycle ``t - 1``. Under either policy it also covers every link from
   the fourth cycle after a commit to HOLD is armed until the third cycle
   after its target slice opens, so no link runs unheld ahead of a
   TRUNCATE window towards the slices of a HOLD epoch.

   This applies whatever overload, the masks and the drain state are
   doing. The link stays held while the rule holds, and then while the
   receiver rule above keeps it. The 64 cycles count on when the link dies
   or is readmitted while it waits, and neither lifts the hold. A dead link
   counts because it is readmitted only at the next close, and one that
   resumes far ahead of a window that cannot move would otherwise fill its
   receiver with hits. A wait for the next slice to open, or for one
   window-depth close, is far shorter than 64 cycles. The rule sets no
   overload and counts nothing in OVERLOAD_ENTRIES.

   Held this way, a waiting link loses no hit to a full receiver, however
   long the window takes to catch up. Its hits still follow Hit outcomes
   once they reach the window: the close gate keeps a slice open for them
   only while the receiver holds more than 12 entries, so the last few hits
   of a held link can be stale after a window-depth close within the
   allowance given there. While its items do not wait, the router's arbiter
   serves the link at least once in every 12 cycles in which it can grant
   (see Watermark timing). That is 1.25 items a tick against the one word a
   tick that a front end averages, so when the link starts to wait its
   receiver buffer holds at most the 16 hits of the frame being received
   and what a 24-word burst left behind, about 40 entries. The router then
   takes nothing from the link. Its front end can go on sending for the up
   to 64 cycles until ``fe_hold`` rises and for the 80 ticks it takes to
   stop hits, less than 85 ticks with the few words already on their way.
   The burst allowance of the Word format bound counts only once over the
   whole span, so at most about 86 more entries arrive, and the buffer holds
   at most about 126 of its 128 entries when the hits stop. Only idles
   arrive after that. While the window catches up, a held link's idles can
   fill its receiver. The later idles are then lost and counted in
   OVERFLOWS, but no hit is lost this way.

TRUNCATE
   ``fe_hold`` is raised only in two cases (see HOLD). A link held under
   HOLD stays held while its receiver buffer holds more than 12 entries,
   and the wait rule holds every waiting link while a commit to HOLD is
   armed. A slice that opens while overload is set and whose own policy is
   TRUNCATE is truncated whole. While overload is set and the next slice
   cannot open, because the window is full or its slot is still in use,
   hits that wait beyond the newest open slice (see Hit outcomes) are
   dropped and counted as TRUNCATED, and idles waiting there are dropped.
   A dropped item still advances its link's time for the watermark. A hit
   or idle that lies in a slice that an armed commit to HOLD will open is
   never dropped and keeps waiting. Such an item lies at or after the
   start of the commit's target slice. While the block has not yet found
   that start (see Hit outcomes), every item at or after the slice that
   the search has reached counts, and before the search has started every
   item counts.

   The block keeps the latest time of a hit dropped this way since START.
   Every slice that later opens with its start at or before that time is
   truncated, including a slice between two dropped hits that got none
   itself. The next slice does not open until every dropped hit has been
   taken into account.
   The drops go on after a commit to HOLD for as long as the next slice to
   open starts at or before that time, because that slice is truncated
   anyway. After a long stall under TRUNCATE the window can lag thousands of
   ticks behind links that were never held, and their receivers would fill
   before the hold of the HOLD epoch reached the front ends.

   Overload comes in time to drop the waiting hits of a receiver that
   fills. The receiver term of the Set rule sets overload three cycles
   after a waiting link's buffer passes 96 entries, and the drops start a
   cycle or two later. The router then takes the link within 12 cycles in
   which it may drop, and a close in between stops the drops for about 7
   cycles, so at most about 25 words arrive before the first drop, at one
   word per cycle, and the buffer holds at most about 122 entries. From
   then on the drops take each waiting link's items faster than its front
   end delivers them (see Catch-up rate). A buffer holds at most about 40
   entries when its link starts to wait (see HOLD) and a wait in normal
   operation is far shorter than 64 cycles, so the term is not met without
   a long catch-up.

Forced close
   Under either policy the block asks for a forced close in cycle ``t`` when
   overload was set in cycle ``t - 1``, PAGES_USED was at or above ``LOW``
   in cycle ``t - 2`` and no closed slice could drain in cycles ``t - 8`` to
   ``t - 1``. The oldest open slice is then closed while the request stands
   and still no closed slice can drain, and its record has flag 2 set.
   Overload that comes only from the slot ring or from waiting links never
   forces a close, because closing an open slice frees neither a slot nor a
   page. The eight cycles let overload, which follows the page count of two
   cycles earlier, see the pages the last draining slice gave back, so a
   drain that ends the overload never forces a close. A close that window
   depth makes in the same cycle is flagged as a depth close instead. The
   next forced close waits until the closed slice has finished closing, so
   only a slice that leaves no pages behind is followed at once by another.

A forced close follows the close rules of window depth for the hits of the
closed slice: one that reaches the window before the close is placed, and one
that reaches it after is stale. This holds under HOLD too. A test must allow
either outcome for a hit whose slice is force-closed after the earliest cycle
that slice could have opened.

While the next slice cannot open because its slot is in use, hits and idles
beyond the newest open slice wait in their receivers under HOLD, apart from
the drops that go on after TRUNCATE. Once slots are free again, the block
sets the order in which the links' waiting items leave their receivers, so
the oldest open slice can then close by window depth where the items' PHY
order would give a watermark close, or the other way round. A hit of a link still waiting when its slice closes by window
depth is stale. A test must allow either close reason, and either outcome
for the hits, for a slice that closes while overload is set or within 3,100
cycles after it clears. The 3,100 cycles cover the 128 entries of each of
the 24 receivers at the router's two items per cycle, plus the allowance of
1,562 cycles for a depth close.

A slice is counted once in SLICES_TRUNCATED, when it is first marked, at its
open or when a hit of it finds no page.

These rules bound PAGES_USED during a run in either mode. The bound assumes
what checks 2 and 4 assume of the front ends: a link sends no more hits in
one slice than the slice's pages in check 2 hold, and it stops hits within
80 ticks of ``fe_hold``. Take the parameter sets of every slice that can
still be the newest open slice or still holds pages. ``HIGH`` is the largest
``HIGH`` among them, ``n`` counts the links in any of their masks, ``B`` is
the largest ``B`` of check 4, and ``W`` is the deepest window times the
largest page count that check 2 gives one slice of a set, its own
``n * (floor(L/16) + 1)``.

.. list-table:: Page bound
   :header-rows: 1
   :widths: 35 65

   * - Policies of those sets
     - PAGES_USED is at most
   * - HOLD only
     - ``HIGH + n * (14 + B) + 16``, which check 4 keeps at or below 8,192
       while one set is in force
   * - TRUNCATE only
     - ``HIGH + W + 16``, or 8,192 when that is larger
   * - Both
     - ``HIGH + n * (14 + B) + W + 16``, or 8,192 when that is larger

Under HOLD the links stop within the headroom that check 4 keeps, so no hit
finds the buffer empty. Under TRUNCATE no link is held, and the slices
already open when overload is set keep taking hits until they close. If you
set ``HIGH + W + 16`` above 8,192, a hit can therefore find no free page and
truncate its slice. The slices held for triggers do not tighten the bound.
Check 9 counts the slices that the trigger latency keeps, but an event that
waits for an uplink, or a pending trigger, keeps its slices longer, and only
overload then limits their pages.

.. list-table:: Admission status and counters
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Shows
   * - STATUS bit 16
     - Overload.
   * - STATUS bit 17, HOLD_LINKS
     - ``fe_hold`` now.
   * - OVERLOAD_ENTRIES
     - Cycles in which overload was entered. Interrupt cause 9 is raised
       with each.
   * - HOLD_CYCLES
     - Cycles with ``fe_hold`` raised on any link, including the first
       cycle after a core reset.
   * - SLICES_TRUNCATED
     - Slices marked truncated.
   * - FORCED_CLOSES
     - Forced closes.

Triggered mode
~~~~~~~~~~~~~~

In a triggered epoch slices are built as in streaming mode but are not sent.
Events are sent instead. The timing stream's TRIGGER messages carry a 24-bit
timestamp, which is extended against local time in the cycle the message is
presented, like a front-end timestamp. A trigger at ``T`` selects every
accepted hit with a time in ``[T - before, T + after]``, where ``before`` and
``after`` come from the epoch of the slice that holds ``T``. TRIGGER messages
must arrive in time order, as the timing system sends them.

The trigger horizon is local time minus ``TRIGGER_LATENCY`` ticks, taken as
zero while that is negative. It restarts at zero at each START and never
moves back during a run. A TIME message that sets local time back leaves the
horizon where it is until local time catches up.

Each trigger is judged in the fourth cycle after its message is presented
(message in cycle ``a``, judgement in cycle ``a + 4``). The checks below are
made in the order of the table, and the first that applies gives the
outcome.

.. list-table:: Trigger outcomes
   :header-rows: 1
   :widths: 35 65

   * - Trigger
     - Outcome
   * - No run is running in cycle ``a + 4`` (never started, stopped or
       stopping)
     - Ignored, counted in TRIG_IGNORED.
   * - ``T`` below the horizon of cycle ``a``, or below zero
     - Late: dropped, counted in TRIG_LATE, interrupt cause 10.
   * - 64 triggers pending in cycle ``a + 4``
     - Dropped, counted in TRIG_OVERFLOWED, interrupt cause 10, and the next
       event formed has flag 5 set.
   * - Otherwise
     - Pending. It is resolved below.

A trigger stays pending from its judgement until its event is handed to
dispatch or it is ignored. Pending triggers are resolved one at a time in
arrival order, so a trigger waits while an older one waits.

The count of pending triggers in cycle ``a + 4`` includes every trigger
judged pending in an earlier cycle whose event has not been handed to
dispatch, and which has not been ignored, before that cycle. A trigger whose
event is handed over, or that is ignored, in cycle ``a + 4`` itself still
counts. With 64 pending, the trigger judged in the cycle an entry leaves is
therefore dropped, and a trigger judged in the next cycle takes the entry and
fills the queue again. The timing stream carries one message per cycle, so
two triggers never meet on the last entry. The rows of the table above are
checked before the slice holding ``T`` is looked at, so a late trigger is
counted late however many are pending, and a trigger that lies in a
streaming epoch is dropped by overflow, not ignored, when it finds 64
pending. The cycle in which a trigger is handed over or ignored is set by
the block.

.. list-table:: Resolution of a pending trigger
   :header-rows: 1
   :widths: 35 65

   * - Slice that holds ``T``
     - Outcome
   * - Not opened yet, while the run is running
     - The trigger waits for the slice to open.
   * - Not opened, and the run has stopped
     - Ignored, counted in TRIG_IGNORED.
   * - None, because ``T`` lies before the run start time or in a slice
       already released
     - Ignored, counted in TRIG_IGNORED.
   * - A slice of a streaming epoch
     - Ignored, counted in TRIG_IGNORED.
   * - A slice of a triggered epoch
     - Accepted, counted in TRIG_ACCEPTED, and sent as one event with the
       next event ID.

Event IDs are 32-bit, start at zero at each START and rise by one per
accepted trigger.

Event windows
~~~~~~~~~~~~~

The window of an accepted trigger covers the consecutive slices it touches,
starting from the slice that holds ``T``. It is clipped in these cases, and
the event then has flag 4 set:

* Towards earlier slices, at the first covered slice whose predecessor is of
  a streaming epoch, lies before the run start, or has been released. The
  window then starts at that slice's start.
* Towards later slices, at the last covered slice before a slice of a
  streaming epoch, or at the last slice of a run that has stopped. The
  window then ends at that slice's last tick.

Hits are taken only from triggered-epoch slices, and a hit inside several
windows is sent in each of their events. An event is handed to dispatch once
every slice under its window is complete, in trigger order. The window can
straddle slice boundaries and the boundary between two triggered epochs.

.. list-table:: Event record fields
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - H0 epoch, H4 uplink count, H5 link mask
     - Those of the slice that holds ``T``.
   * - H1
     - Event ID.
   * - H2 and H3 start
     - Window start after clipping.
   * - H3 ``before``
     - ``before`` of the slice that holds ``T``, also when the window is
       clipped.
   * - H4 length
     - Window end minus window start plus one, after clipping.
   * - H7
     - Links dead at the close of any covered slice.
   * - Flags 0 to 3
     - Set when set on any covered slice.
   * - Flag 4
     - The window was clipped.
   * - Flag 5
     - A trigger was dropped by overflow since the previous event was
       formed. An event is formed when its last covered slice is complete,
       and a drop judged in the cycle it is formed, or while it waits for
       dispatch, goes to the next event.

Event records and slice records are two ID sequences, each dispatched in its
own order. When an event and a slice record are ready in the same cycle, the
block alternates between the two.

Held slices
~~~~~~~~~~~

A slice of a triggered epoch is never sent as a slice record. It is kept
until every event record that covers it has been sent and the release floor
is at or after its end plus ``B``. The release floor is the horizon, or the
``T`` of the oldest pending trigger when that is lower. ``B`` is the largest
``before`` of the slice's own epoch and of every later triggered epoch that
opened or was armed while the slice was kept. Slices are released in ID
order, so a streaming slice after a kept triggered slice also waits. Once a
stopped run has no pending trigger, its kept slices are released without
waiting for the horizon.

A trigger that arrives out of time order can find slices under its window
already released. Its window is then clipped there, and no freed page is
read.

While a triggered-epoch slice is in the table (open or kept), the current
epoch is triggered, or a triggered set is armed, a write to
``TRIGGER_LATENCY`` is refused with PSLVERR and has no effect, so that the
slot check made at commit time stays true.

STOP, START and reset
~~~~~~~~~~~~~~~~~~~~~

Triggers presented after STOP are ignored. Triggers pending at STOP are
resolved as above, so a trigger whose slice never opens is ignored, and a
window that reaches past the last slice of the run is clipped. A core reset
drops every pending trigger without counting it and clears the counters.
Event IDs and the horizon restart at each START.

Uplink records
--------------

Beats
~~~~~

A record is a sequence of 64-bit beats. Each beat carries two 32-bit items,
the first in bits [31:0] and the second in bits [63:32]. Control items have
bit 31 set and hit items have it clear. The last beat of a record has
``up_tlast`` set. Every beat is full. A streaming slice is sent as a slice
record and a trigger as an event record. Both have the same header and
trailer layout.

.. list-table:: Record items
   :header-rows: 1
   :widths: 12 88

   * - Item
     - Fields
   * - H0
     - [31:28] = 0xF, [27:24] record type (0 slice, 1 event), [23:16] =
       0x03 (format version), [15:0] epoch (for an event, the epoch of the
       slice that holds the trigger).
   * - H1
     - Slice ID, or event ID.
   * - H2
     - Start time [31:0]. For an event, the window start after clipping.
   * - H3
     - [15:0] start time [47:32], [25:16] ``before`` for an event and zero
       for a slice, [31:26] zero.
   * - H4
     - [31] mode (0 streaming, 1 triggered), [30:28] uplink count, [27:21]
       zero, [20:8] slice ticks, or for an event the window length
       after clipping, [7:0] record flags as known when the record
       starts (bits 0 to 5).
   * - H5
     - [23:0] link mask of the slice (for an event, of the slice that holds
       the trigger), [31:24] zero.
   * - H6
     - In an event record, [23:0] links with a block in this record. Zero
       in a slice record.
   * - H7
     - In an event record, [23:0] links dead at the close of any covered
       slice. Zero in a slice record.
   * - Link block
     - See below.
   * - T0
     - [31:28] = 0xE, [27:8] zero, [7:0] final record flags, with the errors
       found while reading.
   * - T1
     - Sum of the hit counts of the link blocks (pad items that stand in
       for unreadable hits included). For a truncated slice, the number of
       hits discarded with its pages.
   * - T2
     - [23:0] links whose block met an uncorrectable error, [31:24] zero.
   * - T3
     - [23:0] links whose block had a corrected error, [31:24] zero.
   * - T4
     - [23:0] links with a block in this record, [31:24] zero.
   * - T5
     - [23:0] links dead at close (for an event, at the close of any
       covered slice), [31:24] zero.
   * - T6
     - [31:16] epoch, [15:8] zero, [7:0] number of link blocks.
   * - T7
     - CRC-32.

The header takes four beats and the trailer four. The last beat holds T6
and T7. Fields that can change while a slice record is under way (the links
with a block and the links dead at close) are sent only in the trailer.

In a slice record, a link block is a control item, the link's hit items,
and a pad item if the block would otherwise end in the middle of a beat. In
an event record the control item comes last, after the hit items, because
the count is known only once the window has been filtered, and a pad item
follows it if needed.

.. list-table:: Link block items
   :header-rows: 1
   :widths: 15 85

   * - Item
     - Fields
   * - Control
     - [31:28] = 0xC, [27] zero, [26] in an event record, a chain
       descriptor of the link was uncorrectable (zero in a slice record),
       [25] the block met an uncorrectable error in a page, [24] in an
       event record, link dead at close (zero in a slice record), [23:21]
       zero, [20:16] link, [15:0] hit items in the block.
   * - Hit
     - [31] = 0, [30:19] tick relative to the slice start (for an event,
       relative to the window start), [18:0] pixel payload.
   * - Pad
     - 0xD000_0000.

A slice record has a block for each link with at least one placed hit in
the slice, in an order the block chooses (see Early dispatch), and hits
appear in the order the link sent them. No link has two blocks. A slice
that was truncated before its record started has no blocks, and one
truncated after it started keeps the blocks already sent. An event record
has a block for each link with a chain in any triggered slice its window
touches, in ascending link order, even when no hit of that link falls in
the window.

In a slice record the control item is sent before the link's pages are read.
When a page descriptor turns out to be uncorrectable, the rest of the chain
cannot be followed, so the remaining hit positions of the block are filled
with pad items and the block keeps the length its control item announced.
In an event record the walk of that chain ends at the page whose descriptor
is uncorrectable. The page's own hits inside the window are sent, and no
later page of that chain is read. Hit data with an uncorrectable codeword is
sent as read. Either error sets the link's bit in T2 and record flag 7. A
corrected error sets the link's bit in T3 and record flag 6. Bit 25 of a
slice record's control item is always zero, since the control item leaves
first. In an event record it reports the block's uncorrectable errors
directly.

.. list-table:: Record flags (H4 and T0 bits [7:0])
   :header-rows: 1
   :widths: 10 90

   * - Bit
     - Meaning
   * - 0
     - Truncated (for an event, any covered slice truncated).
   * - 1
     - Closed by window depth (for an event, any covered slice).
   * - 2
     - Closed by a forced close (for an event, any covered slice).
   * - 3
     - Closed by run stop (for an event, any covered slice).
   * - 4
     - Clipped event window.
   * - 5
     - A trigger was dropped by overflow since the previous event.
   * - 6
     - A single-bit error was corrected while reading this record.
   * - 7
     - An uncorrectable error was found while reading this record.

The CRC-32 is the IEEE 802.3 CRC in its usual reflected form (the one zlib
computes), with initial value 0xFFFFFFFF and final XOR 0xFFFFFFFF. It covers
the record's bytes from H0 up to and including T6, taking each beat's bytes
from bits [7:0] up to bits [63:56]. T7 is not covered.

Uplink assignment and XOFF
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each record goes whole to one uplink, the lowest-numbered idle uplink among
the first ``UPLINKS`` (2 or 4, from the slice's epoch) whose ``up_xoff`` is
low. An uplink is idle once its lane has handed its record's last beat to
the uplink's register slice, which holds two beats. A record's header can
therefore wait behind the last two beats of the record before it, and a
record assigned later to another uplink can start first. A record waits
while none qualifies. Because records are assigned in order and an uplink
carries one record at a time, slice IDs rise on every uplink, and every
slice ID of a streaming epoch between the first and the last of a run
appears on exactly one uplink. Event IDs do the same. Slice records and
event records are two sequences, and the order between a slice record and an
event record is set by the block.

When ``up_xoff[u]`` is sampled high, uplink ``u`` presents no new beat from
the third cycle on, so at most three beats are transferred after the cycle in
which XOFF was first sampled high. A beat already presented stays presented
until it is taken, as AXI4-Stream requires. The record resumes where it
stopped when XOFF falls. A record assigned in the same cycle that XOFF rises
on its uplink stays on that uplink and waits.

Registers
---------

Access rules
~~~~~~~~~~~~

Registers are 32 bits wide at 12-bit byte addresses. Every access gets wait
states while it crosses into the core domain and back. Byte strobes apply to
RW registers. An action register acts on a write with any strobe set.
Writes to RO registers are ignored without error, and WO registers read
zero. PSLVERR is returned for an unmapped or unaligned address (the access
has no effect), for every access while the core is in reset, for a
COMMIT write while a commit or a START is validating, and for a
TRIGGER_LATENCY write while a triggered slice is open or a triggered set is
armed (the write has no effect).

An access that starts while the core is in reset is answered with PSLVERR
at the fourteenth ``pclk`` edge of its access phase, counting the first edge
at which PSEL and PENABLE are high as the first, so PREADY is low at the
thirteen edges before it. It is served normally instead when edge 4 of the
core's release comes before the ninth of those edges, and answered with
PSLVERR when edge 4 comes after the ninth. This holds over the whole
``pclk`` range of the port table. An access that starts in the two or three
``pclk`` edges after ``rst_n`` falls, before the bridge has seen the reset,
is answered with PSLVERR as soon as the bridge sees it, or follows the rules
above with every edge number up to two higher.

Some registers have further rules. Selecting a link of 24 or more
snapshots zeros. IRQ_STATUS clears respect the byte strobes, and a cause
raised in the same cycle as its clear stays set. A write to PAGES_PEAK sets
it to the current PAGES_USED. A HIST_CLEAR in the same cycle as a histogram
tick wins. COMMIT_STATUS keeps the last accepted epoch after a refusal.
STATUS.armed clears when the epoch of the newest opened slice reaches the
armed one, or at START.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 22 10 13 46

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4257_5453
     -
   * - 0x004
     - VERSION
     - RO
     - 0x0001_0000
     -
   * - 0x008
     - CONTROL
     - WO
     - 0
     - [0] START, [1] STOP
   * - 0x00C
     - STATUS
     - RO
     - 0
     - [0] running, [1] drained, [2] commit validating, [3] commit armed,
       [12:8] open slices, [16] overload, [17] ``fe_hold`` raised on a
       link
   * - 0x010
     - START_TIME_LO
     - RW
     - 0
     - Run start time [31:0]
   * - 0x014
     - START_TIME_HI
     - RW
     - 0
     - [15:0] run start time [47:32]
   * - 0x018
     - FIRST_SLICE_ID
     - RW
     - 0
     - ID of the first slice of a run
   * - 0x01C
     - LINK_TIMEOUT
     - RW
     - 120,000
     - Age in cycles at which a silent link counts as dead (see Link
       liveness and the watermark). Values below 26,524 are outside the
       specification for front ends that lag by up to 40 us.
   * - 0x020
     - TRIGGER_LATENCY
     - RW
     - 2,000
     - [15:0] ticks
   * - 0x040
     - STAGE_SLICE_TICKS
     - RW
     - 256
     - [12:0], 16 to 4,096
   * - 0x044
     - STAGE_WINDOW
     - RW
     - 8
     - [4:0], 1 to 16
   * - 0x048
     - STAGE_LINK_MASK
     - RW
     - 0xFF_FFFF
     - [23:0], not zero
   * - 0x04C
     - STAGE_MODE
     - RW
     - 0
     - [0] 0 streaming, 1 triggered
   * - 0x050
     - STAGE_TRIGGER
     - RW
     - 0
     - [9:0] before, [25:16] after, in ticks
   * - 0x054
     - STAGE_UPLINKS
     - RW
     - 4
     - [2:0], 2 or 4
   * - 0x058
     - STAGE_POLICY
     - RW
     - 0
     - [0] 0 HOLD, 1 TRUNCATE
   * - 0x05C
     - STAGE_HIGH
     - RW
     - 6,144
     - [13:0] pages
   * - 0x060
     - STAGE_LOW
     - RW
     - 4,096
     - [13:0] pages
   * - 0x070
     - COMMIT
     - WO
     -
     - Target slice ID. Validates the staged set and arms it.
   * - 0x074
     - COMMIT_STATUS
     - RO
     - 0
     - [0] validating, [1] done, [2] accepted, [7:4] reason code, [31:16]
       epoch of the accepted set
   * - 0x078
     - EPOCH
     - RO
     - 0
     - [15:0] epoch of the newest opened slice, [31:16] newest epoch, in
       serial-number order, of the records whose last beat has been taken
       (for an event, its own epoch, as in H0)
   * - 0x07C
     - NEWEST_SLICE
     - RO
     - 0
     - ID of the newest opened slice
   * - 0x080
     - PAGES_USED
     - RO
     - 0
     - [13:0]
   * - 0x084
     - PAGES_FREE
     - RO
     - 8,192
     - [13:0]
   * - 0x088
     - PAGES_LOST
     - RO
     - 0
     - [13:0]
   * - 0x08C
     - PAGES_PEAK
     - RO, write clears
     - 0
     - [13:0] highest PAGES_USED since reset or the last write
   * - 0x090
     - DEAD_LINKS
     - RO
     - 0
     - [23:0] links dead now
   * - 0x094
     - HOLD_LINKS
     - RO
     - 0
     - [23:0] ``fe_hold`` now
   * - 0x100
     - LINK_SELECT
     - RW
     - 0
     - [4:0] link. A write copies that link's counters into 0x104 to 0x138
       in one cycle.
   * - 0x104
     - SNAP_PLACED
     - RO
     - 0
     - Hits placed in slices
   * - 0x108
     - SNAP_STALE
     - RO
     - 0
     -
   * - 0x10C
     - SNAP_MASKED
     - RO
     - 0
     -
   * - 0x110
     - SNAP_TRUNCATED
     - RO
     - 0
     -
   * - 0x114
     - SNAP_PRERUN
     - RO
     - 0
     -
   * - 0x118
     - SNAP_TIMEOUTS
     - RO
     - 0
     - Times the link was declared dead
   * - 0x11C
     - SNAP_FRAMES
     - RO
     - 0
     - Good frames
   * - 0x120
     - SNAP_HITS
     - RO
     - 0
     - Hits received in good frames
   * - 0x124
     - SNAP_CRC_ERRORS
     - RO
     - 0
     - [15:0]
   * - 0x128
     - SNAP_FRAMING_ERRORS
     - RO
     - 0
     - [15:0]
   * - 0x12C
     - SNAP_LOCK_LOSSES
     - RO
     - 0
     - [15:0]
   * - 0x130
     - SNAP_TIMESTAMP_ERRORS
     - RO
     - 0
     - [15:0]
   * - 0x134
     - SNAP_OVERFLOWS
     - RO
     - 0
     - [15:0]
   * - 0x138
     - SNAP_STATUS
     - RO
     - 0
     - [0] locked
   * - 0x140 + 4i
     - HIST[i], i = 0 to 15
     - RO
     - 0
     - Ticks spent with PAGES_USED[12:9] = i (8,192 counts in bin 15). A
       START or a TIME message restarts the tick, so each reload can drop
       part of one tick from the histogram.
   * - 0x180
     - HIST_CLEAR
     - WO
     -
     - Clears the histogram
   * - 0x184
     - WORST_LATENCY
     - RO, write clears
     - 0
     - Largest local time at a record's last beat minus its slice's end,
       in ticks. A record that ends before its slice's end (after a STOP)
       counts as zero. For an event, its slice is the first slice that its
       window covers.
   * - 0x188
     - ECC_CORRECTED
     - RO
     - 0
     - Corrected single-bit errors
   * - 0x18C
     - ECC_UNCORRECTABLE
     - RO
     - 0
     - Uncorrectable errors
   * - 0x190
     - ECC_LAST_PAGE
     - RO
     - 0
     - [12:0] page of the last error, [31] valid
   * - 0x1A0
     - IRQ_STATUS
     - W1C
     - 0
     - Interrupt causes, below
   * - 0x1A4
     - IRQ_ENABLE
     - RW
     - 0
     - Same bits
   * - 0x1A8
     - IRQ_PENDING
     - RO
     - 0
     - IRQ_STATUS and IRQ_ENABLE. ``irq`` is high while any bit is set.
   * - 0x1C0
     - OVERLOAD_ENTRIES
     - RO
     - 0
     - Times overload was entered
   * - 0x1C4
     - HOLD_CYCLES
     - RO
     - 0
     - Cycles with ``fe_hold`` raised on any link
   * - 0x1C8
     - SLICES_TRUNCATED
     - RO
     - 0
     - Slices marked truncated, once each
   * - 0x1CC
     - FORCED_CLOSES
     - RO
     - 0
     - Forced closes
   * - 0x1D0
     - TRIG_ACCEPTED
     - RO
     - 0
     - Triggers accepted
   * - 0x1D4
     - TRIG_LATE
     - RO
     - 0
     - Triggers older than the horizon
   * - 0x1D8
     - TRIG_OVERFLOWED
     - RO
     - 0
     - Triggers dropped with 64 pending
   * - 0x1DC
     - TRIG_IGNORED
     - RO
     - 0
     - Triggers in a streaming epoch or outside a run

Counters are 32 bits and wrap, and only a core reset clears them. The
receiver counters are 16 bits and read zero-extended.

The 16 pages of the ready queue count as used. A few cycles after reset,
and whenever no slice holds pages, PAGES_USED therefore reads 16 and
PAGES_FREE 8,176 rather than their reset values.

.. list-table:: Interrupt causes
   :header-rows: 1
   :widths: 10 90

   * - Bit
     - Cause
   * - 0
     - A commit or run start was accepted.
   * - 1
     - A commit or run start was refused.
   * - 2
     - A stopped run has drained.
   * - 3
     - A single-bit error was corrected.
   * - 4
     - An uncorrectable error was found.
   * - 5
     - A receiver counted a CRC, framing or timestamp error or a lock loss.
   * - 6
     - A receiver buffer overflowed.
   * - 7
     - Pages were lost.
   * - 8
     - A link timed out.
   * - 9
     - Overload was entered.
   * - 10
     - A trigger was dropped, late or by overflow.

Run control
-----------

Start and stop
~~~~~~~~~~~~~~

Write the staged registers and ``START_TIME_*`` and ``FIRST_SLICE_ID``, then
write CONTROL.START. The staged set is validated with checks 1 to 5 and 9
below. If it is accepted, local time is loaded with ``START_TIME``, the run
starts with epoch 0, COMMIT_STATUS shows done and accepted with epoch 0, and
interrupt cause 0 is set. If it is refused, COMMIT_STATUS shows done, not
accepted and the reason, cause 1 is set, and no run starts. Either way the
pages are given back first (see Free pages). START is ignored while a run is
running or a stopped run is still draining.

A hit is judged against the run when it reaches the window. A hit whose
trailer is presented at most 1,562 cycles before the run starts can therefore
be placed or counted PRERUN, and a test must allow either.

CONTROL.STOP closes every open slice. When every slice of the run has been
emitted and its pages freed, STATUS.drained is set and cause 2 is set. STOP
is ignored when no run is running.

Commits
~~~~~~~

A write of slice ID ``N`` to COMMIT takes a snapshot of the staged registers
and validates it over several cycles. Staged writes during validation
therefore apply only to the next commit. If the set passes, it is armed for
slice ``N``. Slice ``N`` opens with the new set, its header carries the new
epoch (the previous epoch plus one), and every later slice keeps the set
until the next commit applies. The outcome appears in COMMIT_STATUS and
interrupt cause 0 or 1.

.. list-table:: Validation checks and reason codes
   :header-rows: 1
   :widths: 8 20 72

   * - Code
     - Name
     - Refused when
   * - 1
     - RANGE
     - ``L`` outside 16 to 4,096, ``D`` outside 1 to 16, the mask is zero,
       ``U`` is not 2 or 4, ``HIGH`` above 8,192 or ``LOW`` is zero.
   * - 2
     - WINDOW_PAGES
     - ``D * n * (floor(L/16) + 1) + 16`` is not below ``LOW``.
   * - 3
     - LOW_HIGH
     - ``LOW`` is not below ``HIGH``.
   * - 4
     - HEADROOM
     - ``HIGH + n * (14 + B) + 16`` is above 8,192, where ``B`` is one plus
       the number of whole multiples of ``L`` up to 79.
   * - 5
     - SLOTS
     - ``D + U`` is above 32 (in triggered mode the held slices
       ``floor((TRIGGER_LATENCY + before + after) / L) + 2`` are added).
   * - 6
     - TARGET_OPENED
     - Slice ``N`` has opened, or opens in the same cycle as the arm.
   * - 7
     - ARMED
     - Another commit is armed and its target has not opened yet.
   * - 8
     - NOT_RUNNING
     - No run is running.
   * - 9
     - RETAINED_PAGES
     - Triggered mode only: the window pages plus
       ``n * (floor(L/16) + 1)`` for every held slice, plus 16, are not
       below ``LOW``.
   * - 10
     - (reserved)
     - Not used.
   * - 11
     - TARGET_NEAR
     - The staged mask holds a link that the last accepted set leaves out,
       and ``N`` is 1 to ``R`` slices after NEWEST_SLICE, where
       ``R = ceil(80 / L') + 1`` for the slice length ``L'`` of the last
       accepted set.

Here ``n`` is the number of links in the staged mask (dead links included),
``L`` the slice ticks, ``D`` the window, ``U`` the uplink count, and 16 the
depth of the page ready queue. In ``n * (14 + B)``, 8 pages are one
receiver buffer of 128 entries, 5 pages are 80 ticks of hits after a hold,
and ``B + 1`` pages cover the slice boundaries those 80 ticks can cross.
Checks run in the order of the table, except that codes 9 and 11 are
checked before the set is handed to the slice table, so they come ahead of
codes 6 to 8. The first check that fails gives the reason. Codes 6 to 8 and
11 apply only to COMMIT.

Code 11 keeps a commit that adds a link far enough ahead of its target for
``fe_hold`` to reach that link's front end in time (see HOLD under Admission
control). ``R`` is the slot reserve of the set in force, and every slice up
to ``N - 1`` has that set's length ``L'``, so at least ``ceil(80 / L')``
slices, 80 ticks or more of slice time, must open after the commit before
slice ``N - 1`` can open. NEWEST_SLICE is taken as it stands when validation
ends, and the difference ``N`` minus NEWEST_SLICE is read modulo 2^32. Code
11 is not checked while no run is running or once slice ``N`` has opened,
and those commits get codes 8 and 6 from the slice table. A commit that
keeps or shrinks the mask is never refused with code 11.

Requests that meet
------------------

.. list-table:: Outcome where requests meet on one address or resource
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - A commit arms in the same cycle that its target slice opens
     - Refused with TARGET_OPENED. A commit is never applied one slice late.
   * - A staged register is written while a commit validates
     - The commit uses the values at its COMMIT write. The new value applies
       to the next commit.
   * - COMMIT while a commit validates
     - PSLVERR, no effect.
   * - COMMIT while another commit is armed
     - Refused with ARMED. The armed commit is unaffected. A commit that
       reaches the slice table in the cycle the armed target opens finds
       the earlier commit already applied and is validated on its own.
   * - STOP while a commit is armed
     - Slice ``N`` opens with the new set and epoch if it opens no later
       than the cycle in which STATUS.running falls. No slice opens after
       that cycle, so otherwise the commit is discarded.
   * - XOFF rises in the cycle a record is assigned to that uplink
     - The record stays on that uplink and waits for XOFF to fall.
   * - A hit arrives in the cycle its slice closes
     - The hit is placed if it reaches the window ahead of the close, and is
       stale otherwise. It is counted exactly once.
   * - A page is released onto a free list that is handing out a page
     - Both complete, in an order the block chooses. No page is handed out
       twice and none is lost.
   * - A trigger is judged in the cycle a pending trigger's event is handed
       to dispatch, or a pending trigger is ignored
     - The leaving trigger still counts as pending, so with 64 pending the
       new trigger is dropped (see Triggered mode).
   * - START and STOP in one write
     - STOP is ignored, START is acted on.
   * - LINK_SELECT written while counters move
     - The snapshot is taken in one cycle, so all its counters belong to the
       same instant.
