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
     - 40 entries per link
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
     - ``bw_slice_table``
     - 1
   * - Formatter lane
     - ``bw_formatter`` (with ``bw_formatter_walk`` and ``bw_formatter_emit``)
     - 4
   * - Uplink scheduler
     - ``bw_uplink_sched``
     - 1
   * - APB bridge, configuration and epochs
     - ``bw_apb_bridge``, ``bw_config``
     - 1
   * - Counters, histogram and interrupts
     - ``bw_monitor``
     - 1

Shared pieces are ``bw_pkg`` (widths, packed structs and enums),
``bw_reg_pkg`` (register map), ``bw_ram_1p`` (RAM wrapper with its own
simulation models of the PDK macros), ``bw_sync`` and ``bw_reset_sync``,
``bw_fifo``, ``bw_crc16``, ``bw_crc32``, the SECDED encoders and decoders
and ``bw_rr_arb2``. Assertions sit in ``bw_*_sva`` checkers bound to each
unit.

Link receiver
~~~~~~~~~~~~~

The receiver decodes the PHY word stream, keeps lock, and checks each frame
with its trailer before any of its hits becomes visible. Hits are written
into the link buffer as uncommitted entries and the commit pointer moves
only when the trailer's count and CRC-16 match. A failing frame is rolled
back by restoring the write pointer. Idles become time markers in the same
buffer, in order with hits. Timestamp extension and the plausibility check
are pipelined over two stages so that no 48-bit add feeds a compare in the
same cycle.

Hit router
~~~~~~~~~~

Each cycle the router grants up to two items from two different links in
round-robin order. Before the arbiter, each link's head item is compared
with the end of the newest open slice. A head beyond the window is not
granted, and if its link is in the next slice's mask the router asks the
slice table to slide the window. This keeps a waiting item out of the
in-order pipeline, so close tokens are never stuck behind it.

The subtract stage forms the offset and flags, and the classify stage
compares the offset with the starts of all open slices in parallel. The
router keeps its own copy of the window. Opens are applied at once. A close
travels as a token in order with items, and the window copy changes exactly
when the token passes classify, with bubbles behind it so that no item is
classified against a stale base. A hit is placed, or dropped and counted as
stale, masked, truncated or pre-run. The item's full time goes to the
watermark interface when it leaves classify.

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
page numbers per cycle. A list has one owner at a time: a release splices a
chain onto a list that no chase is reading, and keeps the list until its
tail write has reached the bank. Each bank arbitrates round-robin between
page writes, lane reads, chases and release writes. The granted access is
registered in front of the macros, and the SECDED decode works on the RAM
output in the stage after it, so a read returns four cycles after its grant.

The chain descriptor RAM holds head, tail, page count and hit count for each
slot and link (768 entries). Page writes, chain descriptor writes and flush
tokens share one ordered write path, so a flush completes only after every
write of its slice has landed.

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

Formatter lanes and uplink scheduler
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler gives each record to the lowest-numbered idle lane among the
record's enabled uplinks that is not in XOFF, so slice IDs rise on every
uplink. A lane reads the chain descriptors of the record's links, then walks
each chain page by page, reading the next descriptors ahead while it emits
the current block, and sends header, blocks and trailer two items per beat.
The CRC-32 runs in its own stage behind the beat generator. Each uplink has
an AXI4-Stream register slice that holds a presented beat through XOFF.

Configuration and monitor
~~~~~~~~~~~~~~~~~~~~~~~~~

The APB bridge carries each access into the core domain with a handshake
through synchronizers, and answers with PSLVERR while the core is in reset.
The configuration unit holds the staged and static registers and validates a
staged set with a small shift-and-add engine over several cycles. The
monitor keeps per-link counters, takes a consistent snapshot of one link on
request, and keeps the occupancy histogram, worst latency, ECC counts and
interrupt registers.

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
     - about 0.1 full pages per cycle plus one partial page per chain
     - 1 per cycle into the write path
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
