Sign-off
========

The whole block synthesizes to about 740,000 cells (``make synth``), far
above the 40,000 cells that one layout run handles in reasonable time, so
the block is laid out unit by unit. Every unit is synthesized, placed and
routed at full size on ASAP7 at the 1,667 ps core clock, with the slow (WC)
and fast (BC) corners timed together. The routed netlist of each unit is
then proved equal to its RTL. The synthesized netlist of the whole top runs
two gate-level tests in the simulator.

Every unit is laid out at full size and meets every check of its own
layout below. The link receiver and the formatter lane are laid out once
each, because the top holds 24 and 4 copies of the
same RTL, so the units together cover every module of the block. A unit is
laid out once its RTL has settled, because a layout of RTL that is still
changing must be redone, and because the port budgets of a unit are taken
from the RTL of its neighbours. The tools that run each step are listed in
``tools/README.rst``.

Running the flow
----------------

You need ``FLOW_HOME`` set to the OpenROAD-flow-scripts folder that holds
the ASAP7 platform.

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - ``make pnr``
     - Synthesis, layout, the report check, the equivalence proof and the
       reset check of every unit in ``PNR_UNITS``, then the results table
       and the budget check between units, which both rewrite their tables
       in this guide.
   * - ``make pnr UNIT=bw_admission``
     - The same for one unit (or a list in quotes).
   * - ``make lec UNIT=bw_admission``
     - The equivalence proof and the reset check alone, on the routed
       netlist of an earlier ``make pnr``.
   * - ``python3 syn/merge_signoff_tables.py --units bw_admission``
     - After ``make pnr UNIT=bw_admission``, the rows of every other unit
       put back from the guide as last committed (``--earlier``, ``HEAD``
       by default), and the budget check over all units, with the arrivals
       of the units that were not laid out taken from that guide. A unit
       without a row, a signal whose arrival is in neither table and a
       signal that has left the table all fail.
   * - ``make gls``
     - The gate-level tests of ``dv/gls/tests.list`` on
       ``build/synth/bw_tsb_top.v``, which ``make synth`` writes. The
       netlist is synthesized again first if the RTL is newer.

Synthesis of a unit goes to ``build/synth-units/<unit>/`` and its layout
to ``build/pnr/<unit>/``. Layout uses three cores (``PNR_CORES``) and
synthesis three threads (``PNR_SYNTH_THREADS``). A unit that fails a step
stops there. Give ``make -k pnr`` to carry on with the other units.

Layout settings
---------------

``syn/config.mk`` holds the settings of every unit and takes the unit's
name and netlist from the command line. The die is sized for 50% core
utilization with a 2 um margin, placement density is 0.65, and the flow
uses its own power grid and tap cells for ASAP7. The macro halo is 2 um on
each side. The synthesized netlist replaces the flow's own synthesis.
Two units hold macros, the buffer manager and the link receiver, and their
floorplans are described next.

The link receiver keeps its buffer of 128 entries in one register file
(``fakeregfile_128x64``, 8.36 x 33.6 um), and its die is sized from its
cells like every other unit. ``syn/bw_link_rx_macros.tcl`` places the
macro against the right edge of the core, halfway up, in its own
orientation, so that the pins on its left edge face the logic. The macro's
signal pins are 24 nm squares at its edge, and its wide M4 power stripes
start 24 nm inside them. The script therefore puts the macro's left edge
12 nm past a multiple of the 48 nm M4 and M5 track pitch, which places that
edge on an M5 track and every pin centre on an M4 track. The router lands
its vias on the edge track, and their pads end 25 nm short of the stripes.
The flow's own macro placement put the macro 16 um inside the right edge,
with an M5 track 12 nm inside the pin centres, and the router left 76 DRC
violations at the pins. With an M5 track through the pin centres it left
304.

The buffer manager has a fixed die of 1,274.8 x 515.7 um.
``syn/bw_buffer_mgr_macros.tcl`` places its 64 page macros in two rows,
banks 0 and 1 along the bottom edge and banks 2 and 3 along the top edge.
Each bank is a row of eight macro pairs, and the two macros of a pair face
each other across a 20 um channel that takes their pins. The bottom row is
flipped upside down, so in both rows the data pins lie at the end of the
macro nearer the 174 um logic band between the rows. The six chain descriptor macros sit in the middle of the
band. The two banks of a row are 240 um apart, and
``syn/bw_buffer_mgr_pins.tcl`` places every pin in these two gaps. Page
assembly, the slice table, the configuration unit and lanes 0 and 1 take
the bottom gap, and lanes 2 and 3, the chain reports and the monitor take
the top gap. Placement density is 0.45 in this unit, because its standard
cells cover only a few percent of the core and a denser placement packs the
band's logic into clusters that the bank and lane buses must pass around.

The slice table keeps the pins of the watermark's forecast
(``wm_st_forecast*``) and of the matcher's event handshake
(``trig_st_ev_valid`` and ``st_trig_ev_ready``) in one group
(``syn/bw_slice_table_pins.tcl``), because the forecast and the event valid
both decide the load of the record register in the same cycle. The top
must therefore place the watermark and the trigger matcher on the same side
of the slice table.

Each unit has its own constraints file, ``syn/<unit>.sdc``, because every
port has its own budget. The clock period, the budget classes and the two
procedures that apply them are kept once in ``syn/port_budgets.tcl``, which
every unit's constraints load. Every port gets a maximum and a minimum delay,
taken from what drives or loads it in ``bw_tsb_top``. A port is placed in
one of the classes below after a look at the neighbour's RTL.

Every budget counts from one clock edge at the unit's flops, as the top's
balanced clock tree will deliver it. The top must balance every flop of the
block to the longest unit tree, which is the buffer manager's (759 to
857 ps at WC in its third layout). Every unit is therefore timed against a
clock insertion delay of 800 ps at WC, set once in
``syn/port_budgets.tcl``. The port budgets count from a virtual clock
(``clk_top``) whose source latency is that figure. Before the unit's own
tree is built, its flops sit at the same delay. After the tree is built, a
hook of the flow (``syn/clock_tree_latency.tcl``) measures the mean
rising-edge arrival at the unit's flops and sets the source latency of
``clk`` to the insertion delay minus the WC tree, which stands for the top's
tree ahead of the unit's clock pin. Timing repair therefore waits for global
routing (``SKIP_CTS_REPAIR_TIMING``), so that it sees the flops where the
top will place them. The hook prints its figures in the flow log, and a
negative latency there means that the unit's own tree is longer than the top
allows for.

A clock has one latency for every corner, while the trees are about 40%
faster at BC. Minimum output delays therefore count from a second virtual
clock (``clk_top_hold``), which the hook places where the unit's flops sit
at BC, so that output hold is timed as at the top. Every other check counts
from ``clk_top``. This makes input hold and output setup at BC looser than
they will be at the top, and output hold at WC as well. Their checks at the
other corner are the ones that hold.

The tree hook places both virtual clocks from the estimate after clock tree
synthesis, and the routed tree is not the same. In the buffer manager's
second attempt the clock reached its output flops 96 ps sooner at BC after
extraction than that estimate gave, so output hold failed at BC. A second
hook (``syn/routed_clock_latency.tcl``) therefore runs in every unit before
the final report. It extracts the routed layout, measures the mean
rising-edge arrival at the unit's flops at each corner, and sets the source
latency of ``clk_top`` to the WC figure and that of ``clk_top_hold`` to the
BC figure. A virtual clock stands for a neighbour's flops, which the top's
balanced tree gives the same arrival as this unit's own, so it must follow
the routed tree. The hook then repairs setup if the moved clocks leave a
negative slack, and repairs hold with 10 ps in hand, because the wires of
the new cells are estimated until the final extraction. The new cells are
legalized, the nets that the repair changed are routed again
incrementally, and the fill cells are put back. The routed netlist, the
layout and the final report are all written after this hook. The output
arrivals of the budget check count from the routed ``clk_top``.

Ports that meet a chip pin are timed from ``clk_top`` as well. The top must
therefore deliver the same insertion delay of 800 ps at WC to the flops
behind its chip pins, or the pin budgets below do not hold.

Each unit's ``rst_n`` reaches only the two flops of its reset stage
(``u_reset_stage``), and the unit's logic is reset from the last of them
(``local_rst_n``). The port is the core reset synchronizer's output,
delivered to every unit through the top's reset tree, so it is in the reset
class below and only the recovery and removal checks of those two flops
time it. The tree of ``local_rst_n`` inside the unit is an internal path. The
resets are not timed during synthesis, because they are unbuffered until
placement.

The buffer manager splits its reset by region. ``rst_n`` clears one root
flop (``u_reset_root``), which clears the central logic's stage
(``u_reset_core``), one stage per bank (``g_bank[b].u_reset_bank``, the
bank and its arbiter) and the ready flops of the input registers. A hook
after global placement (``syn/bw_buffer_mgr_place.tcl``) puts each bank's
stage in the channel nearest the middle of its bank, at the end that faces
the logic band, and the ready queue head flops (``u_free.head_page_q`` and
``u_free.head_valid_q``) next to page assembly's pins, with their output
inverters and port buffers beside them. It also puts the ECC
event flops (``ecc_q``) next to the ``bm_mon_ecc`` pins on the top edge,
with the inverters and port buffers between them and the pins, because
nothing else reads them and from the band their outputs cross the top bank
row. Detailed placement then legalizes every moved cell.

.. list-table:: Port budget classes
   :header-rows: 1

   * - Class
     - Maximum delay
     - Used where
   * - register
     - 556 ps in (a third of the cycle), 417 ps out (a quarter)
     - The neighbour launches from a flop or captures into a flop right at
       the port. A launching neighbour gets a third of the cycle for its
       flop, its output buffering and the route, because a flop-driven
       output arrives 259 to 357 ps after the edge once the tree is in. A
       capturing neighbour gets a quarter for the route and its setup.
   * - logic
     - 834 ps (half the cycle)
     - The neighbour has logic between its flop and the port, so the cycle
       is split evenly.
   * - tree
     - 834 ps (half the cycle)
     - One flop drives many units across the die through a buffer tree,
       as for local time.
   * - reset
     - 834 ps (half the cycle)
     - ``rst_n`` of every unit, from the core reset synchronizer through
       the top's reset tree into the unit's reset stage.
   * - late
     - 1,278 ps in, 556 ps out
     - The driver forms the signal by logic in the cycle and the receiver
       takes it straight into a flop. The driver gets two thirds of the
       cycle (1,111 ps), the route the wire allowance (167 ps) and the
       receiver the remaining 389 ps.
   * - pin
     - 723 ps (a third of the cycle plus a tenth)
     - A chip pin, with the third of the cycle that ``syn/bw_tsb_top.sdc``
       gives outside the chip and a tenth for the route from the pin.
   * - APB pin
     - 1,834 ps on ``pclk``
     - An APB pin, with a third of the 5 ns APB cycle as at the top and
       the same route allowance.

Minimum input delays are 20 ps, because no neighbour flop switches sooner
than that after the edge at the fast corner. Minimum output delays are
-20 ps, so an output must hold for 20 ps after the edge, which covers the
hold time of the neighbour's flop and the clock skew between units. Chip
pins take the top's own minimum of 50 ps (core) and 100 ps (APB).

.. list-table:: Port classes of each unit
   :header-rows: 1

   * - Unit
     - Inputs
     - Outputs
   * - ``bw_timebase``
     - ``tim_*`` are pins. ``cfg_tbase_*`` come from configuration flops.
       ``rst_n`` comes through the reset tree.
     - ``tbase_local_time`` and ``tbase_trig_*`` are subtracted or compared
       before a flop (logic). ``tbase_tick`` goes into a monitor flop
       (register).
   * - ``bw_apb_bridge``
     - APB inputs are pins. ``cfg_apb_rsp*`` come from configuration
       flops. ``rst_n`` comes through the reset tree, and ``presetn`` from
       its synchronizer on ``pclk`` (register).
     - APB outputs are pins. ``apb_cfg_req*`` are decoded by the
       configuration unit (logic).
   * - ``bw_admission``
     - ``st_adm_set``, ``st_adm_drop_ahead``, ``st_adm_truncated``,
       ``st_adm_forced``, ``rtr_adm_waiting`` and ``wm_adm_*`` come from
       flops. ``bm_adm_used`` goes through the threshold compares (logic). The other ``st_adm_*`` are decoded in
       the slice table (logic). ``st_adm_drainable`` comes from a slice
       table flop and goes through the hold mask select (logic). ``rst_n``
       comes through the reset tree.
     - ``adm_st_*`` and ``adm_cfg_*`` feed logic. ``adm_mon_events`` goes
       into monitor flops (register). ``fe_hold`` goes to the pins.
   * - ``bw_trigger_matcher``
     - ``tbase_trig_*``, ``cfg_trig_latency``, ``st_trig_keep_id`` and
       ``st_trig_look`` come from flops. ``st_trig_running`` is decoded
       in the slice table (logic). ``st_trig_start`` comes from a slice
       table flop and drives the restart logic, and ``st_trig_ev_ready``
       comes from a slice table flop and gates the take logic, so both are
       timed in the logic class. ``tbase_local_time`` and ``rst_n`` come
       through trees.
     - ``trig_st_*`` feed slice table logic. ``trig_mon_events`` is formed
       by logic and goes straight into the monitor's first flops (late).
   * - ``bw_monitor``
     - ``tbase_mon_tick`` and ``bm_mon_occupancy`` are timed as logic.
       The tick leaves a flop of the time base, and the occupancy goes
       through the statistics logic.
       ``trig_mon_events`` goes straight into the first flops (late).
       ``rst_n`` comes through the reset tree. Every other input comes from
       a flop.
     - ``mon_cfg_rsp*`` and ``mon_irq`` go into flops (register).
   * - ``bw_config``
     - ``apb_cfg_req*`` come from bridge flops (register).
       ``bm_cfg_occupancy`` goes through the peak compare (logic).
       ``mon_cfg_rsp*``,
       ``st_cfg_*``, ``wm_cfg_dead_mask`` and ``adm_cfg_*`` are taken as
       decoded in their units (logic). ``rst_n`` comes through the reset
       tree.
     - ``cfg_apb_rsp*``, ``cfg_mon_irq_events`` and ``cfg_bm_restart`` go
       into flops (register). ``cfg_mon_req*`` is decoded by the monitor, and every
       other output, each driven by a flop here, feeds logic.
   * - ``bw_page_assembly``
     - ``rtr_pa_*`` come from the router's output buffer flops.
       ``bm_pa_page_valid`` and ``bm_pa_wr_ready`` come from the buffer
       manager's ready queue head flops and write input register
       (register). ``bm_pa_page`` goes through the take logic (logic). ``rst_n`` comes through the reset tree.
     - ``pa_mon_*`` go into monitor flops and ``pa_bm_wr_valid`` into the
       buffer manager's write input register (register). ``pa_bm_wr`` is
       read through the write queue's index multiplexer and goes straight
       into that register (late). Every other output feeds logic.
   * - ``bw_uplink_sched``
     - ``st_us_rec*`` come straight from the slice table's record register,
       and ``fmt_us_*`` from lane flops (register). ``up_tready`` and ``up_xoff`` are pins. ``rst_n``
       comes through the reset tree.
     - ``up_*`` go to the pins. Every other output feeds logic.
   * - ``bw_link_rx``
     - ``phy_rx_*`` are pins. ``tbase_rx_local_time`` and ``rst_n`` come
       through trees. ``st_rx_run_start`` comes from a slice table flop and
       clears stage flops through their enables, and ``rtr_rx_ready`` gates
       a head flop in the router (logic).
     - ``rx_rtr_item`` is selected between the buffer's two window
       registers and its store register, and goes straight into the
       router's head flops (late). ``rx_wm_*`` go
       into the tracker's age, silence and resume flops (register).
       ``rx_rtr_valid``, ``rx_adm_level`` and ``rx_mon_*`` feed logic.
   * - ``bw_watermark``
     - ``rtr_wm_*``, ``rx_wm_*`` and ``cfg_wm_link_timeout`` come from
       flops. ``st_wm_cand`` is in the late class. ``st_wm_run_start``,
       ``st_wm_oldest`` and ``st_wm_oldest_valid`` come from slice table
       flops, and ``st_wm_running`` and ``st_wm_cand_valid`` are decoded
       there. All of them go through the tracker's stage logic (logic). ``rst_n`` comes through the reset tree.
     - ``wm_mon_timeout`` goes into monitor flops (register). Every other
       output feeds logic.
   * - ``bw_buffer_mgr``
     - Every input goes straight into an input register at the port.
       ``pa_bm_wr`` is formed by logic in page assembly (late), and every
       other input but ``pa_bm_page_take`` comes from a flop (register).
       ``pa_bm_page_take`` comes through
       page assembly's logic and only selects among next states that the
       ready queue has formed from its own flops (logic). ``rst_n`` comes
       through the reset tree into the root reset stage.
     - Every output but ``bm_mon_occupancy`` leaves from a flop. The page
       counts of ``bm_mon_occupancy`` are picked between two flops by a
       third. ``bm_pa_page``,
       ``bm_fmt_req_ready``, ``bm_fmt_rsp``, ``bm_chain_final`` and
       ``bm_mon_occupancy`` cross the die and arrive 377 to
       560 ps after the edge, and each receiver has logic before its flop
       (logic). The slice table takes ``bm_chain_final`` in the register
       class, because its layout with the logic class there missed setup. The other
       outputs are in the register class.
   * - ``bw_formatter``
     - ``us_fmt_start_valid`` is the scheduler's lane pick, and
       ``us_fmt_rec`` is the slice table's record select passed through the
       scheduler (logic). ``bm_fmt_req_ready`` and ``bm_fmt_rsp`` cross the
       buffer manager's die and go through the request and walk logic
       (logic), and so does ``bm_fmt_final``. ``bm_fmt_rsp_valid``,
       ``bm_fmt_final_valid``, ``st_fmt_done*`` and ``st_fmt_view`` come
       from flops, and ``us_fmt_tready`` is the
       inverse of the uplink skid flop (register). ``rst_n`` comes through
       the reset tree.
     - ``fmt_mon_trunc*`` go into monitor flops and ``fmt_bm_req*`` into
       the buffer manager's lane input registers (register). Every other
       output feeds logic. ``fmt_us_idle`` comes back in the same cycle as
       ``us_fmt_start_valid`` through the lane pick.
   * - ``bw_hit_router``
     - ``rx_rtr_item`` is selected between each receiver buffer's window
       and store registers and goes straight into the head flops (late).
       ``st_rtr_running`` and ``st_rtr_armed_mask`` are decoded in the
       slice table (logic). ``rx_rtr_valid`` leaves each
       buffer's non-empty flop, and the other ``st_rtr_*``,
       ``rx_rtr_overflow``, ``cfg_st_arm*``, ``st_cfg_arm*`` and
       ``pa_rtr_ready`` come from flops (register). ``rst_n`` comes through
       the reset tree.
     - ``rtr_mon_*`` go into monitor flops (register). Every other output
       feeds logic.
   * - ``bw_slice_table``
     - ``cfg_st_*``, ``wm_st_*``, ``pa_st_*``, ``bm_chain_final*``,
       ``bm_st_*``, ``adm_st_*``, ``trig_st_*``, ``fmt_st_*``,
       ``rtr_st_beyond*``, ``rtr_st_far`` and ``rtr_st_drop_valid`` and
       ``_time`` come from flops (register). ``rtr_st_open_ready``, ``rtr_st_close_ready`` and
       ``rtr_st_drop_busy`` are decoded in the router, ``us_st_rec_ready``
       and ``us_st_start_lane`` are the scheduler's lane pick, and
       ``us_st_last_beat`` is the uplink
       handshake at the pins (logic). ``tbase_st_local_time`` and ``rst_n``
       come through trees.
     - ``st_rtr_close_slot``, ``st_rtr_window_tag``, ``st_adm_drop_ahead``
       and ``st_mon_latency*`` go straight into flops, and ``st_bm_rel*``
       into the buffer manager's release input register (register). ``st_adm_truncated``, ``st_adm_forced``,
       ``st_us_rec`` and ``st_trig_keep_id`` are driven straight from flops
       (register). ``st_wm_run_start``, ``st_trig_start``,
       ``st_wm_oldest``, ``st_wm_oldest_valid`` and ``st_adm_drainable``
       leave from flops that drive only the port. Every other output feeds logic. ``st_us_rec`` comes back
       in the same cycle as ``us_st_rec_ready`` through the lane pick.
       ``st_wm_cand`` is formed by logic after the table's flops, because
       a flop at that port would make the forecast a cycle older than the
       specification allows, and the tracker takes it straight into its
       candidate flops, so both sides time it in the late class.

One path leaves a unit and comes back in the same cycle, so it is covered
only by the two halves of its budget. ``bm_pa_page_valid`` comes back as
``pa_bm_page_take`` through page assembly's logic. ``mon_irq`` goes to a
synchronizer on ``pclk`` and is timed against ``clk`` only to keep it short.

``pclk`` is timed at 5 ns, the top of the range that the specification
gives, in the bridge's constraints and in ``syn/bw_tsb_top.sdc``. The two
clocks are not declared asynchronous. The false paths between them end at
the first stages of the synchronizers that carry the bridge's request, its
acknowledge and the core reset state into the other clock, and at the top
also at the first stage of the interrupt synchronizer. The bridge captures
its request fields (``apb_req_data_q`` into ``core_req_q``, 49 bits) and its
response (``core_rsp_error_q`` and ``core_rsp_rdata_q`` into ``apb_error_q``
and ``apb_rdata_q``, 33 bits) without a synchronizer, at least one
synchronizer delay after their launch. Both are bounded by a maximum delay
of one core period (1,667 ps) that leaves out clock latency, because the
two clock trees are not balanced against each other, and their hold checks
are false paths. In the bridge's own constraints the top's virtual core
clocks are kept apart from ``pclk``, because they time only core ports and
no path joins those ports to a ``pclk`` flop. Related to them, the tree
builder delayed the ``pclk`` tree towards their 800 ps insertion delay
(570 ps against 80 ps), and the APB inputs then failed hold by 432 ps.

Checks
------

A hook of the flow (``syn/signoff_report.tcl``) runs after the final
extraction and writes ``6_signoff.rpt``: the worst setup and hold slack at
each corner, every port without a timed path in either direction, the
latest arrival at each output port, the routed and unrouted signal nets,
the cell and core areas, and the two latencies that the routed tree gave
the virtual clocks. ``syn/check_signoff.py`` reads it with the router's DRC
reports of the detailed route (``5_route_drc.rpt``) and of the incremental
route after the last repair (``6_hold_route_drc.rpt``), and a unit fails on
any of these:

- A negative setup or hold slack at WC or BC.
- A port without a timed maximum or minimum path. Inputs that nothing
  inside reads and outputs driven by a tie cell have no path, so they are
  listed in the output and not counted (``pprot``, unused fields of the
  structs that admission control, the watermark tracker, the slice table
  and the formatter lanes take in, two constant bits of ``trig_st_ev``,
  constant bits of the slice table's ``st_fmt_done``, ``st_trig_look`` and
  ``st_mon_latency_ticks``, of the configuration unit's
  ``cfg_trig_latency`` and ``cfg_mon_irq_events``, and one of the router's
  ``rtr_pa_item``).
- A signal net with two or more pins and no wire, or no routed net at all.
- A DRC violation in either of the router's reports, or a line there that
  it cannot read.
- A missing report, netlist or layout, a missing latency of either virtual
  clock, or a line of ``6_signoff.rpt`` that it cannot read.

Budgets between units
---------------------

Until the block is laid out whole, the table at the end of this section is
its top-level timing figure. Once every unit of ``make pnr`` has passed,
``syn/check_budgets.py`` reads the instance port maps of ``bw_tsb_top`` and
finds every signal that runs from an output of one laid-out unit to an input
of another. For each one it takes the driver's latest arrival at its output
port after layout, at WC and counted from the clock edge at the flops, and
the receiver's maximum input delay from its constraints. The budget minus
the arrival must leave at least 167 ps for the route between the two units
(``unit_wire_allowance`` in ``syn/port_budgets.tcl``). That is a tenth of
the cycle, or about 150 um of repeated wire at the 1.1 ps/um that the
buffer manager's input paths showed at WC, which is the distance between
the facing pins of two neighbouring units. A bus takes the arrival of its
latest bit, including bits that the receiver does not read.

The check fails on any of these:

- A margin below the wire allowance.
- A driver with no valid arrival: no layout, a layout whose synthesized
  netlist is older than the unit's RTL, its constraints or the port
  budgets, or an output port missing from its report.
- A port of a unit that is not connected by name to one signal, or a signal
  with no driver.
- A receiver port without a maximum input delay, or a command in a
  constraints file that the budget reader does not know.

Only the signals of the units named in ``UNIT`` decide the result, but the
table always lists every signal between two units. Outputs driven by a tie
cell are listed as constant. The signals that meet a cell of the top itself
(the two reset synchronizers and the interrupt synchronizer) are named in
the output and timed by the top's own constraints.

.. begin generated budget table

The table below is generated by ``syn/check_budgets.py`` in ``make pnr``. Times are
in ps at WC.

=========================  ========================================  =======  ==========================================  ======  ======
Signal                     Driver                                    Arrival  Receiver                                    Budget  Margin
=========================  ========================================  =======  ==========================================  ======  ======
``adm_cfg_hold``           ``bw_admission.adm_cfg_hold``             170.2    ``bw_config.adm_cfg_hold``                  834     663.8
``adm_cfg_overload``       ``bw_admission.adm_cfg_overload``         186.7    ``bw_config.adm_cfg_overload``              834     647.3
``adm_mon_events``         ``bw_admission.adm_mon_events``           145.8    ``bw_monitor.adm_mon_events``               556     410.2
``adm_rtr_crowded``        ``bw_admission.adm_rtr_crowded``          136.7    ``bw_hit_router.adm_rtr_crowded``           556     419.3
``adm_st_force``           ``bw_admission.adm_st_force``             138.7    ``bw_slice_table.adm_st_force``             556     417.3
``adm_st_overload``        ``bw_admission.adm_st_overload``          186.6    ``bw_slice_table.adm_st_overload``          556     369.4
``apb_cfg_req``            ``bw_apb_bridge.apb_cfg_req``             131.9    ``bw_config.apb_cfg_req``                   556     424.1
``apb_cfg_req_valid``      ``bw_apb_bridge.apb_cfg_req_valid``       130.7    ``bw_config.apb_cfg_req_valid``             556     425.3
``bm_chain_final``         ``bw_buffer_mgr.bm_chain_final``          435.5    ``bw_formatter.bm_fmt_final``               834     398.5
``bm_chain_final``         ``bw_buffer_mgr.bm_chain_final``          435.5    ``bw_slice_table.bm_chain_final``           556     120.5
``bm_chain_final_valid``   ``bw_buffer_mgr.bm_chain_final_valid``    308.0    ``bw_formatter.bm_fmt_final_valid``         556     248.0
``bm_chain_final_valid``   ``bw_buffer_mgr.bm_chain_final_valid``    308.0    ``bw_slice_table.bm_chain_final_valid``     556     248.0
``bm_fmt_req_ready``       ``bw_buffer_mgr.bm_fmt_req_ready``        481.6    ``bw_formatter.bm_fmt_req_ready``           834     352.4
``bm_fmt_rsp``             ``bw_buffer_mgr.bm_fmt_rsp``              485.1    ``bw_formatter.bm_fmt_rsp``                 834     348.9
``bm_fmt_rsp_valid``       ``bw_buffer_mgr.bm_fmt_rsp_valid``        277.9    ``bw_formatter.bm_fmt_rsp_valid``           556     278.1
``bm_mon_ecc``             ``bw_buffer_mgr.bm_mon_ecc``              180.3    ``bw_monitor.bm_mon_ecc``                   556     375.7
``bm_occupancy``           ``bw_buffer_mgr.bm_mon_occupancy``        492.5    ``bw_admission.bm_adm_used``                834     341.5
``bm_occupancy``           ``bw_buffer_mgr.bm_mon_occupancy``        492.5    ``bw_config.bm_cfg_occupancy``              834     341.5
``bm_occupancy``           ``bw_buffer_mgr.bm_mon_occupancy``        492.5    ``bw_monitor.bm_mon_occupancy``             834     341.5
``bm_pa_page``             ``bw_buffer_mgr.bm_pa_page``              373.5    ``bw_page_assembly.bm_pa_page``             834     460.5
``bm_pa_page_valid``       ``bw_buffer_mgr.bm_pa_page_valid``        435.9    ``bw_page_assembly.bm_pa_page_valid``       556     120.1
``bm_pa_wr_ready``         ``bw_buffer_mgr.bm_pa_wr_ready``          327.3    ``bw_page_assembly.bm_pa_wr_ready``         556     228.7
``bm_st_flush_slot``       ``bw_buffer_mgr.bm_st_flush_slot``        224.7    ``bw_slice_table.bm_st_flush_slot``         556     331.3
``bm_st_flush_valid``      ``bw_buffer_mgr.bm_st_flush_valid``       180.3    ``bw_slice_table.bm_st_flush_valid``        556     375.7
``bm_st_rel_done_slot``    ``bw_buffer_mgr.bm_st_rel_done_slot``     185.7    ``bw_slice_table.bm_st_rel_done_slot``      556     370.3
``bm_st_rel_done_valid``   ``bw_buffer_mgr.bm_st_rel_done_valid``    178.4    ``bw_slice_table.bm_st_rel_done_valid``     556     377.6
``bm_st_rel_ready``        ``bw_buffer_mgr.bm_st_rel_ready``         218.6    ``bw_slice_table.bm_st_rel_ready``          556     337.4
``cfg_apb_rsp``            ``bw_config.cfg_apb_rsp``                 170.9    ``bw_apb_bridge.cfg_apb_rsp``               556     385.1
``cfg_apb_rsp_valid``      ``bw_config.cfg_apb_rsp_valid``           143.9    ``bw_apb_bridge.cfg_apb_rsp_valid``         556     412.1
``cfg_bm_restart``         ``bw_config.cfg_bm_restart``              142.9    ``bw_buffer_mgr.cfg_bm_restart``            556     413.1
``cfg_mon_irq_events``     ``bw_config.cfg_mon_irq_events``          154.8    ``bw_monitor.cfg_mon_irq_events``           556     401.2
``cfg_mon_req``            ``bw_config.cfg_mon_req``                 168.8    ``bw_monitor.cfg_mon_req``                  556     387.2
``cfg_mon_req_valid``      ``bw_config.cfg_mon_req_valid``           143.9    ``bw_monitor.cfg_mon_req_valid``            556     412.1
``cfg_st_arm``             ``bw_config.cfg_st_arm``                  292.9    ``bw_hit_router.cfg_st_arm_policy``         556     263.1
``cfg_st_arm``             ``bw_config.cfg_st_arm``                  292.9    ``bw_hit_router.cfg_st_arm_target``         556     263.1
``cfg_st_arm``             ``bw_config.cfg_st_arm``                  292.9    ``bw_slice_table.cfg_st_arm``               556     263.1
``cfg_st_arm_valid``       ``bw_config.cfg_st_arm_valid``            145.4    ``bw_hit_router.cfg_st_arm_valid``          556     410.6
``cfg_st_arm_valid``       ``bw_config.cfg_st_arm_valid``            145.4    ``bw_slice_table.cfg_st_arm_valid``         556     410.6
``cfg_st_run``             ``bw_config.cfg_st_run``                  198.0    ``bw_slice_table.cfg_st_run``               556     358.0
``cfg_st_set``             ``bw_config.cfg_st_set``                  292.8    ``bw_slice_table.cfg_st_set``               556     263.2
``cfg_st_start``           ``bw_config.cfg_st_start``                187.7    ``bw_slice_table.cfg_st_start``             556     368.3
``cfg_st_stop``            ``bw_config.cfg_st_stop``                 159.2    ``bw_slice_table.cfg_st_stop``              556     396.8
``cfg_tbase_load``         ``bw_config.cfg_tbase_load``              187.7    ``bw_timebase.cfg_tbase_load``              556     368.3
``cfg_tbase_time``         ``bw_config.cfg_tbase_time``              158.8    ``bw_timebase.cfg_tbase_time``              556     397.2
``cfg_trig_latency``       ``bw_config.cfg_trig_latency``            228.1    ``bw_trigger_matcher.cfg_trig_latency``     556     327.9
``cfg_wm_link_timeout``    ``bw_config.cfg_wm_link_timeout``         245.3    ``bw_watermark.cfg_wm_link_timeout``        556     310.7
``fmt_bm_req``             ``bw_formatter.fmt_bm_req``               215.0    ``bw_buffer_mgr.fmt_bm_req``                556     341.0
``fmt_bm_req_valid``       ``bw_formatter.fmt_bm_req_valid``         176.8    ``bw_buffer_mgr.fmt_bm_req_valid``          556     379.2
``fmt_mon_trunc``          ``bw_formatter.fmt_mon_trunc``            189.0    ``bw_monitor.fmt_mon_trunc``                556     367.0
``fmt_mon_trunc_valid``    ``bw_formatter.fmt_mon_trunc_valid``      159.6    ``bw_monitor.fmt_mon_trunc_valid``          556     396.4
``fmt_st_done``            ``bw_formatter.fmt_st_done``              202.5    ``bw_slice_table.fmt_st_done``              556     353.5
``fmt_st_done_valid``      ``bw_formatter.fmt_st_done_valid``        153.5    ``bw_slice_table.fmt_st_done_valid``        556     402.5
``fmt_st_view_slot``       ``bw_formatter.fmt_st_view_slot``         206.5    ``bw_slice_table.fmt_st_view_slot``         556     349.5
``fmt_us_idle``            ``bw_formatter.fmt_us_idle``              259.9    ``bw_uplink_sched.fmt_us_idle``             556     296.1
``fmt_us_tdata``           ``bw_formatter.fmt_us_tdata``             219.7    ``bw_uplink_sched.fmt_us_tdata``            556     336.3
``fmt_us_tlast``           ``bw_formatter.fmt_us_tlast``             165.8    ``bw_uplink_sched.fmt_us_tlast``            556     390.2
``fmt_us_tvalid``          ``bw_formatter.fmt_us_tvalid``            247.2    ``bw_uplink_sched.fmt_us_tvalid``           556     308.8
``mon_cfg_rsp``            ``bw_monitor.mon_cfg_rsp``                231.4    ``bw_config.mon_cfg_rsp``                   834     602.6
``mon_cfg_rsp_valid``      ``bw_monitor.mon_cfg_rsp_valid``          141.0    ``bw_config.mon_cfg_rsp_valid``             834     693.0
``pa_bm_page_take``        ``bw_page_assembly.pa_bm_page_take``      708.8    ``bw_buffer_mgr.pa_bm_page_take``           834     125.2
``pa_bm_wr``               ``bw_page_assembly.pa_bm_wr``             888.3    ``bw_buffer_mgr.pa_bm_wr``                  1278    389.7
``pa_bm_wr_valid``         ``bw_page_assembly.pa_bm_wr_valid``       255.3    ``bw_buffer_mgr.pa_bm_wr_valid``            556     300.7
``pa_mon_event``           ``bw_page_assembly.pa_mon_event``         237.5    ``bw_monitor.pa_mon_event``                 556     318.5
``pa_mon_valid``           ``bw_page_assembly.pa_mon_valid``         136.1    ``bw_monitor.pa_mon_valid``                 556     419.9
``pa_rtr_ready``           ``bw_page_assembly.pa_rtr_ready``         157.8    ``bw_hit_router.pa_rtr_ready``              556     398.2
``pa_st_chain_link``       ``bw_page_assembly.pa_st_chain_link``     171.1    ``bw_slice_table.pa_st_chain_link``         556     384.9
``pa_st_chain_slot``       ``bw_page_assembly.pa_st_chain_slot``     164.1    ``bw_slice_table.pa_st_chain_slot``         556     391.9
``pa_st_chain_valid``      ``bw_page_assembly.pa_st_chain_valid``    132.0    ``bw_slice_table.pa_st_chain_valid``        556     424.0
``pa_st_page_slot``        ``bw_page_assembly.pa_st_page_slot``      166.2    ``bw_slice_table.pa_st_page_slot``          556     389.8
``pa_st_page_valid``       ``bw_page_assembly.pa_st_page_valid``     128.8    ``bw_slice_table.pa_st_page_valid``         556     427.2
``pa_st_trunc_slot``       ``bw_page_assembly.pa_st_trunc_slot``     207.8    ``bw_slice_table.pa_st_trunc_slot``         556     348.2
``pa_st_trunc_valid``      ``bw_page_assembly.pa_st_trunc_valid``    180.0    ``bw_slice_table.pa_st_trunc_valid``        556     376.0
``rtr_adm_armed_hold``     ``bw_hit_router.rtr_adm_armed_hold``      211.8    ``bw_admission.rtr_adm_armed_hold``         556     344.2
``rtr_adm_waiting``        ``bw_hit_router.rtr_adm_waiting``         218.9    ``bw_admission.rtr_adm_waiting``            556     337.1
``rtr_mon_event``          ``bw_hit_router.rtr_mon_event``           216.6    ``bw_monitor.rtr_mon_event``                556     339.4
``rtr_mon_valid``          ``bw_hit_router.rtr_mon_valid``           160.6    ``bw_monitor.rtr_mon_valid``                556     395.4
``rtr_pa_item``            ``bw_hit_router.rtr_pa_item``             183.7    ``bw_page_assembly.rtr_pa_item``            556     372.3
``rtr_pa_valid``           ``bw_hit_router.rtr_pa_valid``            184.8    ``bw_page_assembly.rtr_pa_valid``           556     371.2
``rtr_rx_ready``           ``bw_hit_router.rtr_rx_ready``            399.5    ``bw_link_rx.rtr_rx_ready``                 834     434.5
``rtr_st_beyond``          ``bw_hit_router.rtr_st_beyond``           157.6    ``bw_slice_table.rtr_st_beyond``            556     398.4
``rtr_st_beyond_tag``      ``bw_hit_router.rtr_st_beyond_tag``       179.8    ``bw_slice_table.rtr_st_beyond_tag``        556     376.2
``rtr_st_close_ready``     ``bw_hit_router.rtr_st_close_ready``      579.2    ``bw_slice_table.rtr_st_close_ready``       834     254.8
``rtr_st_depth_hold``      ``bw_hit_router.rtr_st_depth_hold``       189.7    ``bw_slice_table.rtr_st_depth_hold``        556     366.3
``rtr_st_drop_busy``       ``bw_hit_router.rtr_st_drop_busy``        355.9    ``bw_slice_table.rtr_st_drop_busy``         834     478.1
``rtr_st_drop_time``       ``bw_hit_router.rtr_st_drop_time``        230.7    ``bw_slice_table.rtr_st_drop_time``         556     325.3
``rtr_st_drop_valid``      ``bw_hit_router.rtr_st_drop_valid``       158.1    ``bw_slice_table.rtr_st_drop_valid``        556     397.9
``rtr_st_far``             ``bw_hit_router.rtr_st_far``              154.1    ``bw_slice_table.rtr_st_far``               556     401.9
``rtr_st_open_ready``      ``bw_hit_router.rtr_st_open_ready``       306.4    ``bw_slice_table.rtr_st_open_ready``        834     527.6
``rtr_wm_pending``         ``bw_hit_router.rtr_wm_pending``          173.2    ``bw_watermark.rtr_wm_pending``             556     382.8
``rtr_wm_time``            ``bw_hit_router.rtr_wm_time``             216.9    ``bw_watermark.rtr_wm_time``                556     339.1
``rtr_wm_valid``           ``bw_hit_router.rtr_wm_valid``            155.0    ``bw_watermark.rtr_wm_valid``               556     401.0
``rx_adm_level``           ``bw_link_rx.rx_adm_level``               164.8    ``bw_admission.rx_adm_level``               556     391.2
``rx_mon_counters``        ``bw_link_rx.rx_mon_counters``            197.4    ``bw_monitor.rx_mon_counters``              556     358.6
``rx_mon_events``          ``bw_link_rx.rx_mon_events``              240.0    ``bw_monitor.rx_mon_events``                556     316.0
``rx_rtr_item``            ``bw_link_rx.rx_rtr_item``                585.5    ``bw_hit_router.rx_rtr_item``               1278    692.5
``rx_rtr_overflow``        ``bw_link_rx.rx_mon_events``              240.0    ``bw_hit_router.rx_rtr_overflow``           556     316.0
``rx_rtr_valid``           ``bw_link_rx.rx_rtr_valid``               386.7    ``bw_hit_router.rx_rtr_valid``              556     169.3
``rx_wm_activity``         ``bw_link_rx.rx_wm_activity``             337.5    ``bw_watermark.rx_wm_activity``             556     218.5
``rx_wm_age``              ``bw_link_rx.rx_wm_age``                  172.3    ``bw_watermark.rx_wm_age``                  556     383.7
``rx_wm_capture``          ``bw_link_rx.rx_wm_capture``              142.5    ``bw_watermark.rx_wm_capture``              556     413.5
``st_adm_active``          ``bw_slice_table.st_adm_active``          491.9    ``bw_admission.st_adm_active``              834     342.1
``st_adm_drainable``       ``bw_slice_table.st_adm_drainable``       248.6    ``bw_admission.st_adm_drainable``           834     585.4
``st_adm_drop_ahead``      ``bw_slice_table.st_adm_drop_ahead``      210.3    ``bw_admission.st_adm_drop_ahead``          556     345.7
``st_adm_forced``          ``bw_slice_table.st_adm_forced``          185.0    ``bw_admission.st_adm_forced``              834     649.0
``st_adm_free_slots``      ``bw_slice_table.st_adm_free_slots``      406.4    ``bw_admission.st_adm_free_slots``          834     427.6
``st_adm_set``             ``bw_slice_table.st_adm_set``             215.1    ``bw_admission.st_adm_set``                 556     340.9
``st_adm_truncated``       ``bw_slice_table.st_adm_truncated``       177.3    ``bw_admission.st_adm_truncated``           834     656.7
``st_bm_rel``              ``bw_slice_table.st_bm_rel``              253.6    ``bw_buffer_mgr.st_bm_rel``                 556     302.4
``st_bm_rel_valid``        ``bw_slice_table.st_bm_rel_valid``        240.7    ``bw_buffer_mgr.st_bm_rel_valid``           556     315.3
``st_cfg_arm_accepted``    ``bw_slice_table.st_cfg_arm_accepted``    180.1    ``bw_config.st_cfg_arm_accepted``           834     653.9
``st_cfg_arm_accepted``    ``bw_slice_table.st_cfg_arm_accepted``    180.1    ``bw_hit_router.st_cfg_arm_accepted``       556     375.9
``st_cfg_arm_done``        ``bw_slice_table.st_cfg_arm_done``        157.0    ``bw_config.st_cfg_arm_done``               834     677.0
``st_cfg_arm_done``        ``bw_slice_table.st_cfg_arm_done``        157.0    ``bw_hit_router.st_cfg_arm_done``           556     399.0
``st_cfg_arm_reason``      ``bw_slice_table.st_cfg_arm_reason``      190.9    ``bw_config.st_cfg_arm_reason``             834     643.1
``st_cfg_status``          ``bw_slice_table.st_cfg_status``          288.1    ``bw_config.st_cfg_status``                 834     545.9
``st_cfg_trig_busy``       ``bw_slice_table.st_cfg_trig_busy``       210.4    ``bw_config.st_cfg_trig_busy``              834     623.6
``st_fmt_done``            ``bw_slice_table.st_fmt_done``            222.0    ``bw_formatter.st_fmt_done``                556     334.0
``st_fmt_done_valid``      ``bw_slice_table.st_fmt_done_valid``      146.1    ``bw_formatter.st_fmt_done_valid``          556     409.9
``st_fmt_view``            ``bw_slice_table.st_fmt_view``            247.1    ``bw_formatter.st_fmt_view``                556     308.9
``st_mon_latency_ticks``   ``bw_slice_table.st_mon_latency_ticks``   246.6    ``bw_monitor.st_mon_latency_ticks``         556     309.4
``st_mon_latency_valid``   ``bw_slice_table.st_mon_latency_valid``   159.1    ``bw_monitor.st_mon_latency_valid``         556     396.9
``st_rtr_armed_mask``      ``bw_slice_table.st_rtr_armed_mask``      440.4    ``bw_hit_router.st_rtr_armed_mask``         834     393.6
``st_rtr_close_slot``      ``bw_slice_table.st_rtr_close_slot``      242.2    ``bw_hit_router.st_rtr_close_slot``         556     313.8
``st_rtr_close_valid``     ``bw_slice_table.st_rtr_close_valid``     279.0    ``bw_hit_router.st_rtr_close_valid``        556     277.0
``st_rtr_drop_waiting``    ``bw_slice_table.st_rtr_drop_waiting``    191.2    ``bw_hit_router.st_rtr_drop_waiting``       556     364.8
``st_rtr_next_mask``       ``bw_slice_table.st_rtr_next_mask``       179.9    ``bw_hit_router.st_rtr_next_mask``          556     376.1
``st_rtr_open``            ``bw_slice_table.st_rtr_open``            208.6    ``bw_hit_router.st_rtr_open``               556     347.4
``st_rtr_open_valid``      ``bw_slice_table.st_rtr_open_valid``      237.6    ``bw_hit_router.st_rtr_open_valid``         556     318.4
``st_rtr_run_start_time``  ``bw_slice_table.st_rtr_run_start_time``  208.5    ``bw_hit_router.st_rtr_run_start_time``     556     347.5
``st_rtr_running``         ``bw_slice_table.st_rtr_running``         284.1    ``bw_hit_router.st_rtr_running``            834     549.9
``st_rtr_started``         ``bw_slice_table.st_rtr_started``         207.7    ``bw_hit_router.st_rtr_started``            556     348.3
``st_rtr_window_tag``      ``bw_slice_table.st_rtr_window_tag``      255.7    ``bw_hit_router.st_rtr_window_tag``         556     300.3
``st_trig_ev_ready``       ``bw_slice_table.st_trig_ev_ready``       217.8    ``bw_trigger_matcher.st_trig_ev_ready``     834     616.2
``st_trig_keep_id``        ``bw_slice_table.st_trig_keep_id``        332.0    ``bw_trigger_matcher.st_trig_keep_id``      556     224.0
``st_trig_look``           ``bw_slice_table.st_trig_look``           258.4    ``bw_trigger_matcher.st_trig_look``         556     297.6
``st_trig_running``        ``bw_slice_table.st_trig_running``        283.0    ``bw_trigger_matcher.st_trig_running``      834     551.0
``st_trig_start``          ``bw_slice_table.st_trig_start``          148.7    ``bw_trigger_matcher.st_trig_start``        834     685.3
``st_us_rec``              ``bw_slice_table.st_us_rec``              250.0    ``bw_uplink_sched.st_us_rec``               556     306.0
``st_us_rec_valid``        ``bw_slice_table.st_us_rec_valid``        205.1    ``bw_uplink_sched.st_us_rec_valid``         556     350.9
``st_wm_cand``             ``bw_slice_table.st_wm_cand``             587.9    ``bw_watermark.st_wm_cand``                 1278    690.1
``st_wm_cand_valid``       ``bw_slice_table.st_wm_cand_valid``       588.1    ``bw_watermark.st_wm_cand_valid``           834     245.9
``st_wm_oldest``           ``bw_slice_table.st_wm_oldest``           274.2    ``bw_watermark.st_wm_oldest``               834     559.8
``st_wm_oldest_valid``     ``bw_slice_table.st_wm_oldest_valid``     150.9    ``bw_watermark.st_wm_oldest_valid``         834     683.1
``st_wm_run_start``        ``bw_slice_table.st_wm_run_start``        149.6    ``bw_link_rx.st_rx_run_start``              834     684.4
``st_wm_run_start``        ``bw_slice_table.st_wm_run_start``        149.6    ``bw_watermark.st_wm_run_start``            834     684.4
``st_wm_running``          ``bw_slice_table.st_wm_running``          283.1    ``bw_watermark.st_wm_running``              834     550.9
``tbase_local_time``       ``bw_timebase.tbase_local_time``          192.4    ``bw_link_rx.tbase_rx_local_time``          834     641.6
``tbase_local_time``       ``bw_timebase.tbase_local_time``          192.4    ``bw_slice_table.tbase_st_local_time``      834     641.6
``tbase_local_time``       ``bw_timebase.tbase_local_time``          192.4    ``bw_trigger_matcher.tbase_local_time``     834     641.6
``tbase_tick``             ``bw_timebase.tbase_tick``                243.6    ``bw_monitor.tbase_mon_tick``               834     590.4
``tbase_trig_negative``    ``bw_timebase.tbase_trig_negative``       132.9    ``bw_trigger_matcher.tbase_trig_negative``  556     423.1
``tbase_trig_time``        ``bw_timebase.tbase_trig_time``           139.1    ``bw_trigger_matcher.tbase_trig_time``      556     416.9
``tbase_trig_valid``       ``bw_timebase.tbase_trig_valid``          131.9    ``bw_trigger_matcher.tbase_trig_valid``     556     424.1
``trig_mon_events``        ``bw_trigger_matcher.trig_mon_events``    992.5    ``bw_monitor.trig_mon_events``              1278    285.5
``trig_st_ev``             ``bw_trigger_matcher.trig_st_ev``         206.8    ``bw_slice_table.trig_st_ev``               556     349.2
``trig_st_ev_valid``       ``bw_trigger_matcher.trig_st_ev_valid``   196.6    ``bw_slice_table.trig_st_ev_valid``         556     359.4
``trig_st_floor``          ``bw_trigger_matcher.trig_st_floor``      199.2    ``bw_slice_table.trig_st_floor``            556     356.8
``trig_st_look_id``        ``bw_trigger_matcher.trig_st_look_id``    274.5    ``bw_slice_table.trig_st_look_id``          556     281.5
``us_fmt_rec``             ``bw_uplink_sched.us_fmt_rec``            615.7    ``bw_formatter.us_fmt_rec``                 834     218.3
``us_fmt_start_valid``     ``bw_uplink_sched.us_fmt_start_valid``    750.5    ``bw_formatter.us_fmt_start_valid``         834     83.5
``us_fmt_start_valid``     ``bw_uplink_sched.us_fmt_start_valid``    750.5    ``bw_slice_table.us_st_start_lane``         834     83.5
``us_fmt_tready``          ``bw_uplink_sched.us_fmt_tready``         201.7    ``bw_formatter.us_fmt_tready``              556     354.3
``us_st_last_beat``        ``bw_uplink_sched.us_st_last_beat``       793.7    ``bw_slice_table.us_st_last_beat``          834     40.3
``us_st_rec_ready``        ``bw_uplink_sched.us_st_rec_ready``       747.5    ``bw_slice_table.us_st_rec_ready``          834     86.5
``wm_adm_passed``          ``bw_watermark.wm_adm_passed``            154.4    ``bw_admission.wm_adm_passed``              556     401.6
``wm_cfg_dead_mask``       ``bw_watermark.wm_cfg_dead_mask``         299.5    ``bw_admission.wm_adm_dead``                556     256.5
``wm_cfg_dead_mask``       ``bw_watermark.wm_cfg_dead_mask``         299.5    ``bw_config.wm_cfg_dead_mask``              834     534.5
``wm_mon_timeout``         ``bw_watermark.wm_mon_timeout``           189.4    ``bw_monitor.wm_mon_timeout``               556     366.6
``wm_st_close_id``         ``bw_watermark.wm_st_close_id``           153.3    ``bw_slice_table.wm_st_close_id``           556     402.7
``wm_st_close_valid``      ``bw_watermark.wm_st_close_valid``        145.1    ``bw_slice_table.wm_st_close_valid``        556     410.9
``wm_st_dead_mask``        ``bw_watermark.wm_st_dead_mask``          325.5    ``bw_slice_table.wm_st_dead_mask``          556     230.5
``wm_st_forecast``         ``bw_watermark.wm_st_forecast``           217.1    ``bw_slice_table.wm_st_forecast``           556     338.9
``wm_st_forecast_id``      ``bw_watermark.wm_st_forecast_id``        144.3    ``bw_slice_table.wm_st_forecast_id``        556     411.7
``wm_st_forecast_valid``   ``bw_watermark.wm_st_forecast_valid``     157.0    ``bw_slice_table.wm_st_forecast_valid``     556     399.0
=========================  ========================================  =======  ==========================================  ======  ======

.. end generated budget table

Equivalence
-----------

The routed netlist of each unit is proved equal to the RTL by the
equivalence checker, guided by the inner stages that synthesis writes.
Registers are free to be merged or moved, and the netlist must act as the
RTL from every power-up state, so no reset is assumed. Only a proof passes.
A difference, no answer within 30 minutes, or a missing file fails.

Every unit is proved without the checker's rule on glitches of clocks and
clears. The last flop of a unit's reset stage drives the clears of the
whole unit, and the rule finds no register of the RTL to pair with it, so
no proof of a unit with a reset stage ends with an answer while the rule is
on. The APB bridge needs the rule off for its two clocks as well, and its
clock crossing is not checked by the proof. The tool settings are given in
``tools/README.rst``.

To cover what the rule would check, ``make lec`` runs
``syn/check_resets.py`` on the routed netlist after the proof. It reads the
cells from the kit's Liberty files and fails unless both of these hold:

- Every clear and set pin of every flop is driven, through buffers and
  inverters only, by a flop of a reset stage or reset synchronizer of the
  unit, by a tie cell, or by a reset port. ``rst_n`` may drive only the
  flops of a reset stage, and ``presetn`` only the APB bridge's flops on
  ``pclk``.
- Every clock pin of a flop or RAM macro is driven by a clock port through
  the tree's buffers, with inverters only in pairs.

A cell that is in no Liberty file, a statement or net that it cannot read,
a net with no driver or with two, and an unconnected clock, clear or set
pin also fail the check.

Gate-level tests
----------------

``dv/gls/gls.f`` holds the testbench side of the gate-level tests, and
``make gls`` adds the kit's functional cell models, the RAM macro models and
the netlist. Every register starts unknown.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``tb_gls_stream``
     - 64-tick slices from four links over two uplinks, a commit to 32-tick
       slices two slices ahead, then stop and drain. Every record is
       compared with the reference model.
   * - ``tb_gls_reset``
     - Both resets from an unknown state. ``fe_hold`` is all ones and
       ``up_tvalid`` is zero at the end of reset. From release on,
       ``fe_hold``, ``up_tvalid``, ``up_tlast``, ``pready``, ``pslverr`` and
       ``irq`` must be known at every edge of either clock, and a read of
       the identity register must return its value.

Results
-------

Cells and area are counted after layout, without fill cells, so they
include tap cells, buffers and the clock tree. Utilization is that cell
area over the core area. The own tree is the mean rising-edge arrival of
the clock at the unit's flops, and the top's tree ahead of the unit takes
the rest of the 800 ps insertion delay. The two routed columns are the mean
arrivals at the flops on the routed and extracted layout, at WC and BC,
which the hook before the final report gives ``clk_top`` and
``clk_top_hold``. The DRC column counts both of the router's reports.

.. begin generated results table

The table below is generated by ``syn/check_signoff.py`` at the end of ``make pnr``, from
every unit layout in the build folder. Slacks, trees and clock latencies are in ps.

======================  =====================  ==================  ===============  ===========  ========  =======  ========  =======  ===  ===========  ==============  ===================  ========  ======  ===========
Unit                    Cells after synthesis  Cells after layout  Cell area (um²)  Utilization  Setup WC  Hold WC  Setup BC  Hold BC  DRC  Own tree WC  Routed clk_top  Routed clk_top_hold  Sign-off  Proof   Reset check
======================  =====================  ==================  ===============  ===========  ========  =======  ========  =======  ===  ===========  ==============  ===================  ========  ======  ===========
``bw_admission``        1,249                  1,893               211.0            63.7%        375.0     45.0     303.3     31.0     0    628.7        792.1           483.8                passes    proved  passes
``bw_apb_bridge``       569                    867                 107.5            62.7%        701.1     40.1     774.7     24.1     0    80.1         795.6           755.9                passes    proved  passes
``bw_buffer_mgr``       72,261                 190,508             235,487.8        36.2%        119.7     56.8     56.3      20.7     0    632.7        713.7           487.6                passes    proved  passes
``bw_config``           3,733                  4,973               655.7            57.4%        166.0     42.0     200.1     34.4     0    671.8        794.0           464.5                passes    proved  passes
``bw_formatter``        40,602                 46,994              6,828.8          54.0%        88.0      49.5     176.1     28.8     0    666.6        769.6           455.0                passes    proved  passes
``bw_hit_router``       40,317                 49,746              6,696.0          55.6%        119.1     40.6     23.1      26.7     0    670.0        788.3           462.2                passes    proved  passes
``bw_link_rx``          8,948                  10,563              1,684.5          53.7%        395.4     45.0     341.9     23.4     0    640.4        785.3           476.3                passes    proved  passes
``bw_monitor``          34,696                 44,529              6,969.8          55.7%        144.6     14.4     43.3      29.7     0    668.5        776.6           460.7                passes    proved  passes
``bw_page_assembly``    93,676                 111,054             15,692.1         54.7%        117.7     72.1     198.3     33.5     0    668.8        803.6           476.0                passes    proved  passes
``bw_slice_table``      65,528                 80,157              11,231.8         55.4%        155.8     48.7     199.8     27.5     0    668.1        779.6           465.8                passes    proved  passes
``bw_timebase``         910                    1,280               158.8            60.1%        255.8     43.9     405.2     33.0     0    620.0        795.1           489.5                passes    proved  passes
``bw_trigger_matcher``  16,601                 19,230              2,778.6          54.1%        105.5     22.0     179.6     29.5     0    672.0        780.7           457.8                passes    proved  passes
``bw_uplink_sched``     1,869                  2,510               317.9            58.7%        39.3      44.9     76.7      27.6     0    646.1        786.7           471.1                passes    proved  passes
``bw_watermark``        46,050                 54,315              7,884.0          53.8%        80.8      42.0     31.2      26.9     0    670.4        772.3           454.9                passes    proved  passes
======================  =====================  ==================  ===============  ===========  ========  =======  ========  =======  ===  ===========  ==============  ===================  ========  ======  ===========

.. end generated results table

Every row was generated from layouts of this release's RTL, one
``make pnr UNIT=<unit>`` each. The units ran side by side rather than one
after another, and the report check and the budget check of ``make pnr``
were then run over all 14.

Every unit of ``PNR_UNITS`` routed every net with no DRC violation, met
setup and hold at both corners, was proved equal to its RTL, and passed the
reset check (``make pnr``). After routing, the flops sit between 713.7 ps
(buffer manager) and 803.6 ps (page assembly) at WC, so the top must
balance the units to within that spread or the budgets move with it. The
small units fill more of their core than the 50% asked for, because the tap
cells and the port buffers are a larger share of a small die.

The budget check over all 14 units checked 174 signals and finds 6 below
the wire allowance, with 7 failures because ``us_fmt_start_valid`` also
reaches the slice table as ``us_st_start_lane``. No signal arrives after its
budget. The slice table's start, oldest slice, drain and event ready ports
now leave flops of their own (``start_wm_port_q``, ``start_trig_port_q``,
``oldest_port_q``, the window's open flag, ``drainable_port_q`` and
``event_ready_q``), each loaded from the next state of what it replaces, so
those six signals arrive at 130 to 290 ps. The start is registered at the
slice table's input, so the table and every unit that takes the start from
it act a cycle after the configuration unit.

.. list-table:: Signals below the wire allowance (``make pnr``, ps at WC)
   :header-rows: 1

   * - Signal
     - Arrival / budget
     - Formed by
   * - ``bm_chain_final``
     - 435.5 / 556
     - A buffer manager flop whose RTL did not change. It arrived at
       377.2 ps in the previous release's layout, and the placement moved
       with the page count changes.
   * - ``bm_pa_page_valid``
     - 435.9 / 556
     - ``u_free.head_valid_q`` across the buffer manager's die, into page
       assembly's take logic
   * - ``pa_bm_page_take``
     - 708.8 / 834
     - Page assembly's take logic, in a loop of one cycle through both units
   * - ``us_fmt_start_valid`` to the formatter lanes and the slice table
     - 750.5 / 834
     - The scheduler's lane pick, from the slice table's record flops
       through ``st_us_rec``
   * - ``us_st_rec_ready``
     - 747.5 / 834
     - The scheduler's lane pick, from the lanes' flops through
       ``fmt_us_idle``
   * - ``us_st_last_beat``
     - 793.7 / 834
     - The scheduler's logic from the chip pin ``up_tready``, so the arrival
       includes the pin budget

The two handshakes at the end of the table were cut by registers on side
branches and not merged, because the block then failed tests that pass
without them. A page credit with a prefetch queue in page assembly brought
``bm_pa_page_valid`` to 365.3 ps and ``pa_bm_page_take`` to 147.4 ps in
layouts of both units, but page assembly then found no page for some hits,
and four ``tb_top_hold_backlog`` runs truncated slices. A registered lane
pick and last beat in the scheduler brought its three outputs to 137.9 to
150.3 ps, but six top-level runs then failed, among them
``tb_top_reconfig`` at seeds 2 and 3 with 32 and more hits stale after a
window-depth close. Neither failure was traced.

Seven signals were moved into a class that both sides meet: ``pa_bm_wr``,
``rx_rtr_item`` and ``trig_mon_events`` into the late class, and
``bm_pa_page``, ``bm_fmt_req_ready``, ``bm_fmt_rsp`` and
``bm_mon_occupancy`` into the logic class. ``pa_bm_wr_valid`` meets the
register class with its new input budget.

Buffer manager layout
~~~~~~~~~~~~~~~~~~~~~

The redesigned buffer manager took three layouts to reach sign-off. The
first used a 116 um band, 200 um gaps and both macro rows in the same
orientation. The incremental route after the repair of the design left an
overflow of 179,983, and a full reroute still left 29,578 tracks over
capacity, so global routing stopped. Nearly all of that overflow lay within
45 um of the bottom edge, in the strip between the bottom row and the die
edge and in the lower ends of the channels next to the gaps. The read and
write data pins of an unflipped macro sit below its address and control
pins, so in the bottom row they faced the die edge, and the wires between
them and the port logic in the gap ran along that strip.

The second used the floorplan described under Layout settings and routed
every net, but failed hold at BC by -50.5 ps on 266 output ports. The
hold repair after global routing saw the worst of them at +46.3 ps. After
extraction the clock reached those flops 96 ps sooner at BC than the
estimate gave, while ``clk_top_hold`` stayed where the tree hook had placed
the flops after clock tree synthesis. The hook before the final report
removes that gap in every unit.

The same floorplan with that hook and the third-of-a-cycle input budget of
the register class passed every check of its own layout. Its routed tree
put the flops at 709.7 ps at WC, where the estimate after clock tree
synthesis had put them at 800 ps, and at 448.9 ps at BC. The last hold
repair found 303 failing ends and added 1,537 hold buffers. Later layouts
added the logic class on five outputs, which changes only their output
delays. The final layout below is of this release's RTL, in which a chain's
last page and its descriptor arrive as one write, the used and free page
counts are kept with and without the splice and picked by a registered
grant, and the write path head keeps its page data without a load enable.

.. list-table:: Buffer manager, final layout (``make pnr UNIT=bw_buffer_mgr``)
   :header-rows: 1

   * - Figure
     - Result
   * - Cells
     - 72,100 after synthesis, 199,526 after layout
   * - Cell area
     - 236,402.9 um², 36.4% of the core (macros included)
   * - Worst setup slack
     - 102.3 ps at WC, 63.9 ps at BC
   * - Worst hold slack
     - 64.2 ps at WC, 16.9 ps at BC
   * - Routing
     - 136,374 signal nets routed, none unrouted, no DRC violation in
       either of the router's reports
   * - Ports
     - Every port has a timed maximum and minimum path
   * - Own clock tree
     - 703.1 ps at WC after clock tree synthesis, so the top's tree ahead of
       the unit takes 96.9 ps
   * - Routed tree
     - Flops at 700.8 ps at WC and 458.2 ps at BC, where ``clk_top`` and
       ``clk_top_hold`` are placed. The last hold repair found 65 failing
       ends and added 796 hold buffers.
   * - Equivalence proof
     - Proved
   * - Reset check
     - Passes
   * - Report check
     - Passes

.. list-table:: Gate-level tests (``make gls``)
   :header-rows: 1

   * - Test
     - Result
   * - ``tb_gls_stream``
     - Passes on the netlist of this release's RTL. 10 records and 1,191
       hits match the model, in 106 s of run time.
   * - ``tb_gls_reset``
     - Passes. Every control output is known from the release of reset on,
       and the identity read returns its value.

Not run
-------

These steps are not part of the flow yet:

- A layout of the whole block. The paths between units are timed only
  through the port budgets and the budget check between units above.
- A DRC check beyond the router's own, because no ASAP7 sign-off deck is
  installed with the flow, and LVS.
- Gate-level tests with delays. The cell models run without their timing
  checks, and the routed netlists of the units are not simulated.
- An equivalence proof of the whole top, which is synthesized but not laid
  out.
