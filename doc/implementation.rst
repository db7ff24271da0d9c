=====================================
Inverness-FCE implementation on ASAP7
=====================================

1. Flow
=======

Both variants are taken through the OpenROAD flow on the ASAP7 PDK with one
configuration (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``). Yosys reads the SystemVerilog through its slang
front end with ``INV_ASAP7`` defined, so every RAM wrapper of more than
4,096 bits is tiled from the platform's fakeram7 and fakeregfile macros.
The macros are black boxes described by their LEF and Liberty views and
have no layout, so the GDS keeps them empty. Smaller RAMs stay in flops.

Synthesis maps against the slow corner. Every step after it times setup
and hold at both corners given below.

.. list-table:: Timing corners
   :header-rows: 1

   * - Corner
     - Libraries
     - Supply
     - Temperature
   * - WC (slow)
     - RVT, SS, NLDM
     - 0.63 V
     - 100 C
   * - BC (fast)
     - RVT, FF, NLDM
     - 0.77 V
     - 25 C

The macros have a single timing view, which is used at both corners.

2. Constraints
==============

2.1 Clock
---------

One clock, ``clk_i``, runs at 450 MHz (period 2,222 ps). No margin is added
to the period, and no path is relaxed to meet it.

2.2 Ports
---------

Every port of a unit meets a port of a neighbouring unit inside
``inv_fce_nic`` or ``inv_fce_lookup``, or a port of the top. The chip
clock tree balances the neighbour's flops with the registers of the unit,
so the port delays count from the clock arrival at the unit and not from
the ideal clock edge. Before clock tree synthesis the two are the same.
After it, ``syn/port_reference.tcl`` refers every port delay to a clock
pin of the unit itself, with the ``-reference_pin`` option of the SDC port
delay commands, chosen among the pins of the earliest and of the latest
clock arrival at the corner being checked, over every flop and RAM macro.
A setup check launches an input from the latest pin and captures an output
at the earliest, and a hold check launches an input from the earliest pin
and captures an output at the latest. Each of the four checks at both
corners is then at least as hard as with the neighbour's flop on any clock
pin of the unit.

The budgets of the two sides of every connection compose into one period.
Each connection has an arrival time. The driving unit must deliver its
output by that time, and the receiving unit takes the input one wire
allowance later, so a path from a flop of one unit to a flop of the next
never gets more than the period from the two runs together. For hold, an
output must not change before the hold budget has passed after the latest
clock pin, and an input is taken to change no earlier than the hold budget
after the earliest clock pin, so neither side leaves hold delay to the
other. The constraint file stops with an error when its values break
either rule. The values are listed below.

.. list-table:: Port budgets
   :header-rows: 1

   * - Budget
     - Value
     - Use
   * - arrival time
     - 1,055.5 ps (47.5%)
     - default time by which an output is delivered
   * - wire allowance
     - 111.1 ps (5%)
     - wiring between units and the one gate that ``inv_cuckoo`` and
       ``inv_edit`` each put between two of their parts
   * - hold budget
     - 55.6 ps (2.5%)
     - earliest change of an output, and of an input
   * - ``set_input_delay -max``
     - arrival time plus wire allowance, 1,166.6 ps by default
     - after the latest clock pin
   * - ``set_input_delay -min``
     - hold budget, 55.6 ps
     - after the earliest clock pin
   * - ``set_output_delay -max``
     - period less arrival time, 1,166.6 ps by default
     - before the earliest clock pin, one period later
   * - ``set_output_delay -min``
     - minus the hold budget, -55.6 ps
     - the output holds its value until 55.6 ps after the latest clock pin
   * - ``set_driving_cell``
     - ``BUFx2_ASAP7_75t_R``
     - a small buffer drives every input
   * - ``set_load``
     - 4 fF
     - about four cell inputs on every output

Eleven units have outputs that depend on inputs within the cycle (51
ports, all of them handshakes, grants, selects, the disposition of the
editor and the register reads of the parse graph store). A path through such a unit crosses two connections in one cycle,
and a path through two or three of them in a row crosses three or four.
Uniform budgets cannot cover these paths, so each connection on them has an
arrival time of its own, set in a table of ``syn/constraint.sdc``. The
times rise along each path, so that the unit it passes through gets the
difference between its input and output times, less the wire allowance.
A connection later than the default names every unit that receives it,
because a receiver left out would take the input too early, and one
earlier than the default tightens only its driver. The groups are listed
below with the arrival times of their connections in order.

.. list-table:: Connections with their own arrival time
   :header-rows: 1

   * - Path
     - Arrival times (ps)
   * - rule operation from the kick engine or the ternary updater through
       ``inv_lookup_cmd`` to the input register of ``inv_ctrl``
     - 350, 730
   * - rule operation from the registers of ``inv_ctrl`` to ``inv_stats``
       and ``inv_age``, kept from before the register, under which both
       receivers were laid out
     - 1,050
   * - completion of a rule operation back to its engine
     - 600, 900
   * - update slot request and grant through ``inv_lookup_cmd``, then
       through ``inv_cuckoo_seq`` or ``inv_tcam_upd``
     - 600 or 800, 1,250, 1,650
   * - ternary slot read through ``inv_tcam_match`` and the column walk
       start to every slice
     - 500, 1,250 (1,290 for the slot and retire rules), 1,650
   * - slice busy flags through ``inv_tcam_match``
     - 700, 1,250
   * - ready of the exact banks through ``inv_exact_issue`` and
       ``inv_lookup_cmd``
     - 600, 900, 1,300 (and 1,400 to ``inv_profile``)
   * - issued key through ``inv_exact_issue`` to ``inv_profile``
     - 600 or 800, 1,300
   * - kick engine selects through ``inv_cuckoo_slots``,
       ``inv_cuckoo_fill`` and ``inv_cuckoo_seq`` to the banks and the
       search
     - 600, 1,100 to 1,400
   * - delay line head, FIFO room and configuration through
       ``inv_edit_disp`` to the shifter, output FIFO, record queue and
       delay line
     - 500 to 1,050, 1,400 to 1,550
   * - lookup result through ``inv_nic_route`` to ``inv_edit_disp``
     - 500, 800
   * - frame operation ready through ``inv_edit_disp`` or
       ``inv_pipe_port`` to ``inv_stats``
     - 600, 900
   * - key accept of the lookup variant through ``inv_pipe_port``
     - 500 (reservation), 1,400
   * - register read and write of the parse graph store between two ports
       of ``inv_ctrl``
     - 550 or 700, 1,550 to 1,650
   * - parse graph to the parse steps of both ``inv_ingress``
     - 400

The arrival times were chosen from the path delays of every run at
synthesis, read through each port at the slow corner, with room left on
each side for the wires and buffers that layout adds. The ports
of the two tops keep the default budgets, which the integrating chip
meets. The parse graph rows were set from the synthesized netlists of
``inv_parse_graph`` and ``inv_ctrl`` timed under them, because the parse
graph store is in no layout run (section 4.1).

The timer keeps one reference pin per port and clock edge, shared by the
minimum and maximum delay of that port, so a later reference replaces an
earlier one. The timing report therefore sets the references of each check
at each corner before it times that check, and timing repair sets those of
setup at WC before the setup pass and those of hold at BC before the hold
pass, during which the maximum delays are raised by the WC clock spread
(section 2.5). The references are taken again before every timing repair after the
clock tree (``syn/repair_limits.tcl``) and in the timing report of each
stage on that stage's wires, so the routed sign-off uses the tree as
routed. The delay values are read back from the constraints in force, so
``syn/constraint.sdc`` stays their only source. The report gives the
earliest and latest clock arrival of each run at each corner.

The layouts of section 5.4 that predate these budgets were made with 30%
of the period as the input and output maximum delay, 111 ps as the input
minimum delay and +20 ps as the output minimum delay. Those budgets left a
joined path up to 140% of the period and 131 ps of hold delay required of
neither side, so their sign-off does not compose, and each run is laid out
again under the budgets above (section 5.10).

2.3 Reset
---------

The external ``rst_ni`` of a top clears the two flops of the reset
synchronizer asynchronously, and its release is resampled there. The arc
from ``rst_ni`` to those two flops is therefore a false path, which is the
only timing exception. The synchronized reset is an ordinary flop output
and is timed in full (recovery and removal) from the resizer step after
global placement onward. Before that step it is one unbuffered net, so
synthesis, floorplan, macro placement and global placement time data pins
only (``syn/reset_untimed.tcl`` turns off recovery and removal checks in
those steps). A unit laid out alone receives an already synchronized
``rst_ni``, which keeps its port delays and is timed like the internal
reset of a top.

2.4 Floorplan
-------------

The core is sized for 40% utilization of the standard cells, with every
macro counted at its outline, and placement density is 0.60. Macros are
placed by ``syn/macro_place.tcl`` in rows from the lower left corner of the
core, with a halo of 2 um and a 10 um routing channel at the pin edge of
each macro and between rows. Without the channel between rows, the power
grid step could not reach the standard cell rows in a pin channel between
two short macros that sit above a tall one (``inv_lookup_action``).

A unit with macros does not fit its rows into a core of that size, because
the channels take about as much width as the macros. Before the floorplan
is made, ``syn/floorplan_size.tcl`` lays out the same rows on paper and
enlarges the square core until every macro fits with 2 um to spare. The
floorplan step then gets the utilization of the whole design in that core.
``inv_age`` at the minimum point is placed at 33.7% this way. The same script widens the die of a unit whose ports need
more edge than the utilization gives, at about one pin per 0.1 um of
perimeter with 10% to spare (``inv_tcam_upd``, with 1,643 pins, gets a core
at 23.9%). A core is also never narrower than two pitches of the power
straps (10.8 um), as the power grid step fails on a smaller one
(``inv_nic_route`` has 15 cells).

Rows of narrow macros are mostly channel, and a unit with many of them gets
a large die in which the logic is spread thin between the macros. When the
rows would set a core of more than 250 um square, the macros are placed in
mirrored pairs instead. They are taken two at a time in name order, and the
first of each pair is mirrored (``MY``) so that the pin edges of both face
one 10 um channel between them. The pairs are stacked halo to halo in
columns from the lower left corner, and the backs of two columns meet halo
to halo. The channel of a column runs its whole height, so its cell rows
are open at both ends and the power grid reaches them. ``syn/floorplan_size.tcl``
sizes the core for the columns, and ``syn/macro_place.tcl`` uses them
whenever the rows do not fit the core it is given. The rule depends only on
the size of the rows, so a unit whose rows fit a core of 250 um keeps the
floorplan it had before. Of the runs with macros only ``inv_stats`` at the
minimum point passes that size, with 293 um at 35.2%. With pairs it gets a
core of 258 um square at 44.2% for its 72 counter tiles. The largest cores
from rows after it are those of ``inv_lookup_action`` (221 um) and
``inv_exact`` (206 um), both at the minimum point.

A shared channel of 4 um, the two row halos, holds no cell row and gave
``inv_stats`` a core of 233 um. Its clock buffers and hold buffers could then
be placed only beside the columns. After clock tree synthesis the skew
between the tile and register clock pins was 712 ps, and hold repair
inserted 10,415 buffers, so the channel was kept at 10 um.

A unit whose pins at that pitch would need a core side more than twice the
side from the utilization target, so that its cells would fill less than a
quarter of the target, has its pins placed on M4, M5, M6 and M7
(``INV_PIN_TRACK_LAYERS`` in ``syn/config.mk``) instead of every second
track of M4 and M5 alone, each pin at least ``INV_PIN_MIN_DISTANCE``
(64 nm) from the next. That is every track of M6 and M7 and every other
track of M4 and M5. M4 and M6 take the left and right edges and M5 and M7
the top and bottom, so the die edge holds about 26 pins per micron against
10, and the core is sized for that pitch with the same 10% to spare. With
pins on every 48 nm track of M4 and M5 as well (36 pins per micron),
detailed routing could not reach neighbouring pins at the die edge
without shorts and spacing violations.
``syn/floorplan_size.tcl`` marks such a block in the database, and
``syn/pin_tracks.tcl`` sets the layers and the pitch of the pin placement
when it finds the mark. A block without the mark gets the default pin
placement as before.

Of the runs in ``PNR_RUNS`` only ``inv_cuckoo_slots`` meets the condition,
with 13,367 pins around 2,578 um2 of cells at synthesis and a pin side 4.5
times its side from the target. Its first attempt had the default pitch, a
core of 372 um square at 1.9%, and a global placement that had not
converged after 3,500 iterations (section 5.4.1). With the pins on every
track it was taken through placement, the clock tree and global routing
with ``NUM_CORES=2`` on two cores shared with other jobs, so its times are
those of a loaded machine. This trial is not counted as a layout attempt. The steps from the
resizer on ran with ``SKIP_REPORT_METRICS=1``, because the power report of
the flow's own metrics had not finished after 35 minutes in the resizer
step. After clock tree synthesis the resizer found no setup or hold
violation. Global routing removed its initial overflow in its extra
iterations and ended with none, at 46.2% of the routing resources. The
hold repair after global routing was stopped unfinished for time, so the
timing on the global routes of this trial is not known. The figures of
the trial are given below. Detailed routing with pins on every track was
first run in the second attempt, with the same pin rule, and left 9
violations at the die edge. The third attempt, with the pins 64 nm apart
in a core of 137 um, signed off (section 5.4.1).

.. list-table:: ``inv_cuckoo_slots`` with the pins on every track
   :header-rows: 1

   * - Figure
     - Value
   * - Core
     - 96.7 um square (9,354 um2)
   * - Utilization at the floorplan
     - 27.5%
   * - Pin slots on the die edge
     - 14,464 for 13,367 pins
   * - Global placement
     - converged at iteration 1,249, final overflow 0.099
   * - Routability inflation in global placement
     - 40.9% of the cell area, final weighted congestion 1.12
   * - Instances after placement
     - 31,304, with 13,298 port buffers
   * - Detailed placement
     - legal, no overlap
   * - Clock tree
     - 2,803 sinks, 195 clock buffers, no setup or hold repair needed
   * - Global routing
     - no overflow, 46.2% of the resources, 456 mm of wire, 40,842 nets
   * - Time from synthesis to the clock tree
     - 72 min (global placement 38 min)
   * - Peak memory to the clock tree
     - 0.75 GB

The pin side of every other run is less than 1.7 times its side from the
target, so no other floorplan or pin placement changes. The nearest runs
signed off, ``inv_cuckoo_seq`` (5,105 pins, 15.8%, 1.59 times),
``inv_lookup_cmd`` (2,284 pins, 19.3%, 1.44 times) and ``inv_tcam_upd``
(1,643 pins, 23.9%, 1.29 times), were floorplanned from their synthesized
netlists with the earlier and the current scripts and gave identical DEF
files. The runs not synthesized for this stay below 1.7 times even at an
assumed 0.1 um2 per synthesized cell, less than the 0.11 to 0.16 um2 of the
three runs above.

The runs of section 5.4 applied the 40% target to the macros as well. A
unit whose rows fitted that core kept empty area beside its rows, which
lengthens the nets to its pins, and the memory and time of detailed
routing grow with the routed wire rather than with the cells (section
5.4.3). ``inv_lookup_action`` at the minimum point got a core of
67,647 um2 for 25,852 um2 of macros and about 1,900 um2 of cells, and its
global routing used 8.5% of the routing resources. For the same netlist
``syn/floorplan_size.tcl`` now gives a core of about 49,000 um2 (55.3%).
Units without macros get the same core as before, and a unit whose rows
set its size changes by less than one micron of side (``inv_age`` at the
minimum point went from 34.0% to 33.7%, and was laid out again with it).

On that smaller core the macro rows of ``inv_lookup_action`` leave its
registers only the pin channels, spread over the whole die. Its clock tree
then reached them between 291.3 ps and 695.9 ps at BC, against 319.6 ps
to 460.7 ps on the larger core, and every input bit captured late needed
that skew, less the minimum input delay, in hold buffers. Hold repair
stopped at the buffer cap of section 2.5. A unit named in
``syn/config.mk`` with ``INV_MACROS_AT_TARGET`` therefore counts its
macros at the utilization target as well, which leaves its logic one open
area beside the rows. Only ``inv_lookup_action`` at the minimum point is
named, and it gets a core of about 68,000 um2 at 40%.

Its macro rows come within 20 um of the die edge on several sides of that
core. Pins placed there share the strip between the macros and the edge
with the wires of their neighbours, and its global routing overflowed at
the east edge under the port budgets of section 2.2.
``INV_PINS_CLEAR_OF_MACROS`` (20 um for this unit) keeps the pins off every
stretch of die edge that faces a macro closer than that, and
``syn/pin_tracks.tcl`` passes those stretches to the pin placer as
excluded regions.

Its output registers then gather along the edges that keep their pins, and
the default clock tree reached one cluster of them over a long unbuffered
leaf wire. In trials of the clock tree step alone on the placed netlist of
its second attempt, the spread between the earliest and the latest clock
pin at BC was 197.8 ps with the default settings and 134.9 ps with a buffer
every 40 um and sink clusters of at most 16 sinks within 30 um.
``syn/config.mk`` sets these values for ``inv_lookup_action`` at the
minimum point.

The same kind of leaf wire delayed about a twentieth of the registers of
``inv_exact`` at the minimum point by 80 ps to 200 ps. Its own
``CTS_ARGS`` give it the same spacing and clusters and let the tree cross
the macros, which took its BC spread from 265.4 ps to 207.9 ps in the same
kind of trial.

2.5 Hold repair
---------------

Every input of a RAM macro has a hold time of 50 ps, and most of them are
driven from a flop through one gate, so at the fast corner each such pin
needs a chain of hold buffers. Hold is repaired after clock tree synthesis,
with a margin of 10 ps, and again after global routing, on estimated wires,
with a margin of 25 ps (``INV_ROUTE_HOLD_MARGIN``, set by
``syn/route_margin.tcl``) so that the routed result stays non-negative.
The second margin was raised from 10 ps after the first attempt of
``inv_ctrl``, whose routed wires took up to 15.4 ps off the hold slack of
its command FIFO write-data pins (section 5.4.1), so the 14 runs signed off
before were repaired with 10 ps. The margin only steers the repair, and
every run is signed off on its routed hold slack. ``syn/repair_limits.tcl``
raises the resizer's cap on inserted buffers from 20% to 60% of the
instances, because a unit with several hundred macro pins reaches the
default cap before its hold is met.

The registers and macros to which the port delays are referred (section
2.2) are marked with ``set_dont_touch`` so that the resizer keeps their
masters. The resizer also leaves the data pins of such a cell out of hold
buffering, and it stops with an error (RSZ-3009) when one of those pins is
the only failing load of a net. This happened at the write data of the
latest-clocked counter tile of ``inv_stats`` at the minimum point.
``syn/repair_limits.tcl`` therefore runs the setup pass with the references
held and the hold pass with them released. Hold repair only inserts
buffers and sizes the buffers it inserted, so no reference pin is replaced,
and a run whose hold repair finds no violation is not changed.

The mark is kept in the database. A cell that was a reference in the clock
tree step and is not one after global routing therefore still refused
buffers at its pins, and the hold repair of ``inv_lookup_action`` stopped
with the same error at the output of such a register. The block now
records the names of its references, and each new choice first releases
the cells of the last one.

Hold repair checks that a buffer it inserts leaves setup slack. Under the
hold references an input is launched from the earliest clock pin and an
output is captured at the latest. A port path then shows up to the clock
spread more setup slack than its setup check has, and buffers inserted on
it can turn into setup violations. During the hold pass every maximum port
delay is therefore increased by the spread between the latest and the
earliest clock pin at WC, and the values of the constraints are restored
after it. Where the same pins are the extremes at both corners this is the
exact difference, and otherwise it is larger, which is conservative.

3. RAM macros
=============

A RAM wrapper of more than 4,096 bits is built from tiles of one macro
type. The single-port wrapper chooses among the nine fakeram7 macros, and
the 1R1W wrapper among the three fakeregfile macros. For each candidate
the tiler computes the number of tiles the array needs (rows times columns)
and the area they occupy when placed, which is the macro outline plus the
10 um pin channel and the 2 um halo left by the macro placement. The
candidate of least placed area is chosen, and on a tie the one with fewer
tiles. The choice is a function of the wrapper's depth and width, so it is
made at elaboration for every array.

The placed area is used rather than the bare outline because the bare
outlines of the macros differ by only a few percent per bit. Costed on the
outline, the deep arrays would be built from many small macros for a
saving of about 15% (each counter lane at the default point from 520
``fakeram7_256x34`` tiles instead of 68 ``fakeram7_2048x39`` tiles, with a
read multiplexer over 130 rows). The platform's older ``fakeram_`` macros
and the 1R1W macros are not candidates of the single-port wrapper. Costed
the same way, none of them would be chosen for any RAM at the three points.

Every ternary half array has 128 rows, so it is built from
``fakeram7_128x64`` at every point. The 256-row macros used before left half
of every macro empty, and at the minimum point three quarters of its columns
as well. The ternary arrays are compared below.

.. list-table:: Ternary half arrays, 64 per design
   :header-rows: 1

   * - Point
     - Entries
     - Before, tiles
     - Before, area (um2)
     - Now, tiles
     - Now, area (um2)
   * - min
     - 64
     - 64 ``fakeram7_256x256``
     - 178,752
     - 64 ``fakeram7_128x64``
     - 23,114
   * - default
     - 512
     - 128 ``fakeram7_256x256``
     - 357,504
     - 512 ``fakeram7_128x64``
     - 184,910
   * - max
     - 2,048
     - 512 ``fakeram7_256x256``
     - 1,430,016
     - 2,048 ``fakeram7_128x64``
     - 739,639

The macros of every RAM of ``inv_fce_nic`` at each point are given below.
Areas are the bare LEF outlines. A RAM inside a generate loop is listed once
with the tiles of all its copies. The figures were produced by
``syn/ram_macros.py min default max``, which elaborates the design with
Yosys at each point of ``syn/config.mk`` and counts the macro instances
under each RAM wrapper, so they follow the tiler itself and not a copy of
its rule. ``inv_fce_lookup`` has the same RAMs without the edit and
exception FIFOs, and its totals are in the last row.

.. list-table:: Macros per RAM
   :header-rows: 1

   * - RAM instance
     - Macro (min / default / max)
     - Tiles, min
     - Tiles, default
     - Tiles, max
     - Area, min (um2)
     - Area, default (um2)
     - Area, max (um2)
   * - ``g_edit[*].u_edit.u_disp.u_results.g_ram.u_ram``
     - rf 32x46
     - 24
     - 24
     - 24
     - 2,452
     - 2,452
     - 2,452
   * - ``g_edit[*].u_edit.u_line.u_line``
     - rf 32x46
     - 24
     - 24
     - 24
     - 2,452
     - 2,452
     - 2,452
   * - ``g_edit[*].u_edit.u_ofifo.u_ram``
     - rf 128x64
     - 72
     - 72
     - 72
     - 20,224
     - 20,224
     - 20,224
   * - ``u_age.u_ram``
     - 256x34 / 2048x39 / 2048x39
     - 9
     - 17
     - 65
     - 3,376
     - 57,579
     - 220,154
   * - ``u_ctrl.u_seq.u_cmd_fifo.g_ram.u_ram``
     - rf 32x46
     - 20
     - 20
     - 20
     - 2,043
     - 2,043
     - 2,043
   * - ``u_excp.g_port[*].u_beats.g_ram.u_ram``
     - rf 32x46
     - 26
     - 26
     - 26
     - 2,656
     - 2,656
     - 2,656
   * - ``u_lookup.u_action_ram``
     - 256x256
     - 9
     - 130
     - 520
     - 25,137
     - 363,090
     - 1,452,360
   * - ``u_lookup.u_delay``
     - rf 32x46
     - 7
     - 7
     - 7
     - 715
     - 715
     - 715
   * - ``u_lookup.u_exact.g_bank[*].u_exact.u_table_a``
     - 128x64 / 256x256 / 256x256
     - 38
     - 80
     - 320
     - 13,724
     - 223,440
     - 893,760
   * - ``u_lookup.u_exact.g_bank[*].u_exact.u_table_b``
     - 128x64 / 256x256 / 256x256
     - 38
     - 80
     - 320
     - 13,724
     - 223,440
     - 893,760
   * - ``u_lookup.u_tcam.u_tcam.g_slice[*].u_slice.g_half[*].u_ram``
     - 128x64
     - 64
     - 512
     - 2,048
     - 23,114
     - 184,910
     - 739,639
   * - ``u_stats.g_lane[*].u_ram``
     - 256x34 / 2048x39 / 2048x39
     - 72
     - 136
     - 520
     - 27,004
     - 460,629
     - 1,761,229
   * - Total, ``inv_fce_nic``
     - 
     - 403
     - 1,128
     - 3,966
     - 136,619
     - 1,543,628
     - 5,991,442
   * - Total, ``inv_fce_lookup``
     - 
     - 257
     - 982
     - 3,820
     - 108,836
     - 1,515,845
     - 5,963,659

The placed area of the macros, with channels and halos, is 284,037 um2,
2,330,041 um2 and 8,927,231 um2 for ``inv_fce_nic`` at the three points.
The simulation model of every candidate macro is in ``syn/models/``, and
``syn/config.mk`` lists all twelve in ``MACROS``. The RAM and FIFO tests on
the macro tiles (``ram_asap7``, ``fifo_asap7``) build with all of them.

4. Layout scope
===============

4.1 Units and parts
-------------------

Both variants are well past 40,000 cells at the default point, and the
ternary path alone (``inv_tcam_path``) has 66,373 cells at the minimum
point, so layout is done unit by unit. Each unit is laid out from its
variant's file list with the same configuration and constraint file as
the full-size synthesis. A unit whose size follows the parameters
(``inv_age``, ``inv_stats`` and ``inv_exact``) is laid out at the minimum
point, and the other units at the default point. Runs are taken smallest
first.

A unit past 40,000 cells at its point is laid out in parts, each part being
one of its submodules laid out alone at the default point. A part that is
itself past 40,000 cells there is laid out at the minimum point. A module
laid out only through its parts holds nothing but instances, connections
and assertions, with the simulation-only registers that time some of the
assertions. The parts are listed below with their size at synthesis,
from the unit runs of section 5.1 or from the synthesis step of their
layouts (section 5.4.1).

.. list-table:: Units laid out in parts
   :header-rows: 1

   * - Unit
     - Part
     - Point
     - Cells at synthesis
   * - ``inv_tcam_path``
     - ``inv_tcam_slice`` (one of 32 identical slices)
     - default
     - 9,046
   * -
     - ``inv_tcam_match``
     - min
     - 16,359 (127,219 at the default point)
   * -
     - ``inv_tcam_prio``
     - min
     - 7,790 (61,313 at the default point)
   * -
     - ``inv_tcam_upd``
     - default
     - 2,526
   * - ``inv_exact_path``
     - ``inv_exact_issue``
     - default
     - 573
   * -
     - ``inv_profile``
     - default
     - 4,057
   * -
     - ``inv_exact`` (one per bank)
     - min
     - 19,509
   * -
     - the parts of ``inv_cuckoo``
     -
     -
   * - ``inv_cuckoo``
     - ``inv_cuckoo_search``
     - default
     - 30,535
   * -
     - ``inv_cuckoo_slots``
     - default
     - 18,280
   * -
     - ``inv_cuckoo_seq``
     - default
     - 26,070
   * -
     - ``inv_cuckoo_fill``
     - min
     - 5,727 (67,324 at the default point)
   * - ``inv_lookup``
     - ``inv_lookup_cmd``
     - default
     - 4,153
   * -
     - ``inv_lookup_action``
     - min
     - 8,649
   * -
     - ``inv_resolve``
     - default
     - 1,012
   * -
     - the parts of ``inv_exact_path`` and ``inv_tcam_path``
     -
     -
   * - ``inv_edit``
     - ``inv_edit_disp``
     - default
     - 6,427
   * -
     - ``inv_edit_line``
     - default
     - 9,578
   * -
     - ``inv_edit_ofifo``
     - default
     - 9,695
   * -
     - ``inv_edit_rewrite``
     - default
     - 18,251
   * -
     - ``inv_edit_shift``
     - default
     - 39,154
   * -
     - ``inv_edit_excq``
     - default
     - 17,369
   * - ``inv_fce_nic``
     - ``inv_nic_route``
     - default
     - 7
   * - ``inv_fce_lookup``
     - ``inv_pipe_port``
     - default
     - 7,439

``inv_tcam_match`` holds everything of the ternary search between the key
input and the hit output except the slices and the priority tree. These
are the key stages, the slot markers, the valid bits, priorities and rule
IDs of the slots, the column register, the AND of the slice vectors and
the hit register. Its slot state and its AND grow with the number of
entries, so it is laid out at the minimum point like the priority tree.
``inv_lookup_action`` holds the action RAM, 130 ``fakeram7_256x256`` tiles
at the default point, and is laid out at the minimum point for that reason.
``inv_nic_route`` holds only the tables-ready flop and the per-port result
valid (7 cells), but it is the only logic of the nic top besides the reset
synchronizer, so it has a run of its own.

The command sequencer of ``inv_cuckoo`` is the module ``inv_cuckoo_seq``
(26,070 cells at the default point), so ``inv_cuckoo`` holds only the
connections of its four parts. The full flags of the kick search,
``inv_cuckoo_fill``, hold one flag per bucket of every bank and have 67,324
cells at the default point, so they are laid out at the minimum point. The
reset synchronizer (``inv_rst_sync``, two flops) is the only logic of each
top in no run, and every unit laid out alone receives an already
synchronized reset (section 2.3).

``inv_excp`` is laid out whole, and its synthesis at the default point
gives 39,222 cells (section 5.1). Its body holds the token buckets and the
record merge beside four FIFOs, and the body of ``inv_edit_shift`` holds
the shifter beside two. A FIFO takes its depth and width from its
instance, which a run of the FIFO alone would not receive, so each of
these units is one run. ``inv_stats`` and ``inv_exact`` at the minimum
point and the parts of ``inv_cuckoo`` are single runs for the same reason,
with their logic and RAM wrappers in one body.

4.2 Run of every module
-----------------------

Every module of both variants is listed below with the run that lays it
out and that run's result. A run is named as in ``PNR_RUNS`` (section 4.3).
A module that is laid out only through its parts names no run. The RAM
wrappers and the FIFO are laid out inside every run of a module that
instantiates them. The packages hold no logic of their own.

.. list-table:: Layout run of every module
   :header-rows: 1

   * - Module
     - Variants
     - Layout run
     - Result
   * - ``inv_fce_nic``
     - nic
     - none, its units and the part below (reset synchronizer excepted)
     - as its parts
   * - ``inv_nic_route``
     - nic
     - ``inv_nic_route:inv_fce_nic.f:default``
     - signed off (section 5.4.1)
   * - ``inv_fce_lookup``
     - lookup
     - none, its units and the part below (reset synchronizer excepted)
     - as its parts
   * - ``inv_pipe_port``
     - lookup
     - ``inv_pipe_port:inv_fce_lookup.f:default``
     - signed off (section 5.4.1)
   * - ``inv_rst_sync``
     - both
     - none (section 4.1)
     - not laid out
   * - ``inv_ingress``
     - nic
     - ``inv_ingress:inv_fce_nic.f:default``
     - signed off (section 5.4.1)
   * - ``inv_parser``
     - nic
     - ``inv_ingress:inv_fce_nic.f:default``
     - signed off (section 5.4.1)
   * - ``inv_key_arb``
     - nic
     - ``inv_key_arb:inv_fce_nic.f:default``
     - signed off (section 5.4.1)
   * - ``inv_lookup``
     - both
     - none, parts only
     - as its parts
   * - ``inv_lookup_cmd``
     - both
     - ``inv_lookup_cmd:inv_fce_nic.f:default``
     - signed off (section 5.4.1)
   * - ``inv_drain``
     - both
     - ``inv_lookup_cmd:inv_fce_nic.f:default``
     - signed off (section 5.4.1)
   * - ``inv_lookup_action``
     - both
     - ``inv_lookup_action:inv_fce_nic.f:min``
     - signed off at the minimum point in its sixth attempt with the
       port references, on the RTL with the grouped write data of
       section 5.2 (section 5.4.1)
   * - ``inv_resolve``
     - both
     - ``inv_resolve:inv_fce_nic.f:default``
     - signed off (section 5.4.1)
   * - ``inv_exact_path``
     - both
     - none, parts only
     - as its parts
   * - ``inv_exact_issue``
     - both
     - ``inv_exact_issue:inv_fce_nic.f:default``
     - signed off (section 5.4.1)
   * - ``inv_profile``
     - both
     - ``inv_profile:inv_fce_nic.f:default``
     - signed off (section 5.4.1)
   * - ``inv_exact``
     - both
     - ``inv_exact:inv_fce_nic.f:min``
     - signed off in its second attempt (section 5.4.1)
   * - ``inv_cuckoo``
     - both
     - none, parts only
     - as its parts
   * - ``inv_cuckoo_seq``
     - both
     - ``inv_cuckoo_seq:inv_fce_nic.f:default``
     - signed off (section 5.4.1)
   * - ``inv_cuckoo_fill``
     - both
     - ``inv_cuckoo_fill:inv_fce_nic.f:min``
     - signed off (section 5.4.1)
   * - ``inv_cuckoo_search``
     - both
     - ``inv_cuckoo_search:inv_fce_nic.f:default``
     - signed off in its second attempt (section 5.4.1)
   * - ``inv_cuckoo_slots``
     - both
     - ``inv_cuckoo_slots:inv_fce_nic.f:default``
     - signed off in its third attempt, with its pins 64 nm apart
       (section 5.4.1)
   * - ``inv_tcam_path``
     - both
     - none, parts only
     - as its parts
   * - ``inv_tcam``
     - both
     - none, parts only
     - as its parts
   * - ``inv_tcam_match``
     - both
     - ``inv_tcam_match:inv_fce_nic.f:min``
     - signed off (section 5.4.1)
   * - ``inv_tcam_slice``
     - both
     - ``inv_tcam_slice:inv_fce_nic.f:default``
     - signed off (section 5.4.1)
   * - ``inv_tcam_prio``
     - both
     - ``inv_tcam_prio:inv_fce_nic.f:min``
     - signed off (section 5.4.1)
   * - ``inv_tcam_prio_stage``
     - both
     - ``inv_tcam_prio:inv_fce_nic.f:min``
     - signed off (section 5.4.1)
   * - ``inv_tcam_upd``
     - both
     - ``inv_tcam_upd:inv_fce_nic.f:default``
     - signed off (section 5.4.1)
   * - ``inv_edit``
     - nic
     - none, parts only
     - as its parts
   * - ``inv_edit_line``
     - nic
     - ``inv_edit_line:inv_fce_nic.f:default``
     - signed off (section 5.4.1)
   * - ``inv_edit_disp``
     - nic
     - ``inv_edit_disp:inv_fce_nic.f:default``
     - signed off (section 5.4.1)
   * - ``inv_edit_excq``
     - nic
     - ``inv_edit_excq:inv_fce_nic.f:default``
     - signed off (section 5.4.1)
   * - ``inv_edit_shift``
     - nic
     - ``inv_edit_shift:inv_fce_nic.f:default``
     - signed off (section 5.4.1)
   * - ``inv_edit_rewrite``
     - nic
     - ``inv_edit_rewrite:inv_fce_nic.f:default``
     - signed off (section 5.4.1)
   * - ``inv_edit_ofifo``
     - nic
     - ``inv_edit_ofifo:inv_fce_nic.f:default``
     - signed off in its second attempt (section 5.4.1)
   * - ``inv_excp``
     - nic
     - ``inv_excp:inv_fce_nic.f:default``
     - signed off in its first attempt (section 5.4.1)
   * - ``inv_stats``
     - both
     - ``inv_stats:inv_fce_nic.f:min``
     - signed off in its third attempt (section 5.4.1)
   * - ``inv_stats_lane``
     - both
     - ``inv_stats:inv_fce_nic.f:min``
     - signed off in its third attempt (section 5.4.1)
   * - ``inv_age``
     - both
     - ``inv_age:inv_fce_nic.f:min``
     - signed off (section 5.4.1)
   * - ``inv_ctrl``
     - both
     - ``inv_ctrl:inv_fce_nic.f:default``
     - signed off (section 5.4.1)
   * - ``inv_ctrl_axil``
     - both
     - ``inv_ctrl:inv_fce_nic.f:default``
     - signed off (section 5.4.1)
   * - ``inv_ctrl_regs``
     - both
     - ``inv_ctrl:inv_fce_nic.f:default``
     - signed off (section 5.4.1)
   * - ``inv_ctrl_seq``
     - both
     - ``inv_ctrl:inv_fce_nic.f:default``
     - signed off (section 5.4.1)
   * - ``inv_ctrl_queues``
     - both
     - ``inv_ctrl:inv_fce_nic.f:default``
     - signed off (section 5.4.1)
   * - ``inv_ctrl_counters``
     - both
     - ``inv_ctrl:inv_fce_nic.f:default``
     - signed off (section 5.4.1)
   * - ``inv_fifo``
     - both
     - the runs of ``inv_ctrl``, ``inv_stats``, ``inv_age``, ``inv_excp``,
       ``inv_key_arb``, ``inv_pipe_port`` and the parts of ``inv_edit``
     - as those runs
   * - ``inv_ram_sp``, ``inv_ram_sp_asap7``
     - both
     - the runs of ``inv_tcam_slice``, ``inv_exact``, ``inv_lookup_action``,
       ``inv_stats`` and ``inv_age``
     - as those runs
   * - ``inv_ram_1r1w``, ``inv_ram_1r1w_asap7``
     - both
     - the runs of ``inv_lookup_action`` and of the parts of ``inv_edit``
       and the users of ``inv_fifo``
     - as those runs

The results are those of section 5.4.

4.3 Running the layouts
-----------------------

The slice, the priority tree, the updater and ``inv_tcam_match`` name their
size ``ENTRIES`` and ``SLICE_BITS`` rather than ``TCAM_ENTRIES`` and
``TCAM_SLICE_BITS``, so ``syn/config.mk`` passes the point's ternary size
under both pairs of names in ``VERILOG_TOP_PARAMS``. No other module
declares those two names.

A run is named ``design:file_list:point`` in ``PNR_RUNS``, and ``make pnr``
takes the runs one after the other, for example

.. code-block:: text

   make -C syn pnr PNR_RUNS="inv_tcam_upd:inv_fce_nic.f:default inv_age:inv_fce_nic.f:min"

The default list in ``syn/Makefile`` holds every run of section 5.4, whole
units and parts, at the point given here and smallest first. ``make pnr``
then runs ``gls-top`` once and the routed-netlist testbenches of section
6.2, and fails if any run misses sign-off or any gate-level run fails. ``syn/report_table.py final`` turns the
run summaries into the rows of the layout table, ``syn/report_table.py grt``
gives the interim rows of a run still in detailed routing, and
``syn/report_table.py synth`` gives those of section 5.1.

5. Results
==========

Sections 3 and 4 and sections 5.1 to 5.5 give the release 1.0 RTL with the
256-bit key, on which every layout of section 5.4 was signed off. Section
5.7 gives the units that the 512-bit key changed, synthesized again at
450 MHz. Sections 5.9 and 5.10 give the layouts made again on that RTL.

5.1 Synthesis of the units
--------------------------

The units of the nic variant were synthesized at the default point by
``make -C syn synth SYNTH_RUNS="unit:inv_fce_nic.f:default ..."``, side by
side (``make -C syn synth-units`` runs every unit this way). The report
step of ``inv_stats``, ``inv_exact`` and ``inv_cuckoo`` stopped on a fault
of ``syn/timing_report.tcl`` when it listed failing paths, and was run
again after the fix on the same netlists. The figures below are from
``build/syn/reports/asap7/<unit>/default/synth_summary.txt``, collected by
``syn/report_table.py synth``. Cell counts exclude macros, and slack is
taken at the slow corner before placement, with no wire load and no buffer
on high-fanout nets.

.. list-table:: Unit synthesis at the default point, slow corner
   :header-rows: 1

   * - Unit
     - Point
     - Cells
     - Macros
     - Macro area (um2)
     - Worst setup slack (ps)
   * - ``inv_age``
     - default
     - 3,249
     - 17
     - 57,578.6
     - +641.2
   * - ``inv_ctrl``
     - default
     - 38,583
     - 20
     - 2,042.9
     - +351.8
   * - ``inv_cuckoo``
     - default
     - 79,970
     - 4
     - 314.6
     - +618.1
   * - ``inv_edit``
     - default
     - 99,992
     - 60
     - 12,563.7
     - +307.7
   * - ``inv_exact``
     - default
     - 37,082
     - 40
     - 111,720.0
     - +527.7
   * - ``inv_excp``
     - default
     - 40,408
     - 26
     - 2,655.7
     - +448.6
   * - ``inv_ingress``
     - default
     - 10,378
     - 0
     - 0.0
     - +1,332.7
   * - ``inv_key_arb``
     - default
     - 14,148
     - 0
     - 0.0
     - +1,203.8
   * - ``inv_profile``
     - default
     - 4,057
     - 0
     - 0.0
     - +1,289.4
   * - ``inv_resolve``
     - default
     - 1,012
     - 0
     - 0.0
     - +1,103.9
   * - ``inv_stats``
     - default
     - 22,180
     - 136
     - 460,629.0
     - +701.4
   * - ``inv_exact_path``
     - default
     - 233,989
     - 164
     - 447,194.6
     - +817.0
   * - ``inv_lookup``
     - default
     - 808,813
     - 813
     - 995,909.5
     - +697.8
   * - ``inv_tcam_path``
     - default
     - 499,052
     - 512
     - 184,909.8
     - +1,194.4


The rows of ``inv_cuckoo``, ``inv_exact`` and ``inv_stats`` were measured
again, the same way, after the CRC and counter RAM changes of section 5.2.
The ``inv_cuckoo`` row predates the pipelined kick search, whose parts are
given in the second table below.

``inv_exact_path`` and ``inv_tcam_path`` were synthesized one at a time,
with two cores, while layouts and other jobs shared the machine. Yosys took
19 minutes and less than 1 GB for ``inv_exact_path``, and 20 minutes and
1.8 GB for ``inv_tcam_path``. The ``inv_exact_path`` netlist was made before the
RAM wrapper change of section 5.2, which does not change its tiles.
``inv_lookup``, which holds both paths, the resolver, the action RAM and
the request delay line, took 38 minutes and 3.0 GB. All three runs predate
the pipelined kick search and the ternary slice and action RAM fixes of
section 5.2. All three meet 450 MHz at synthesis, so none of them has a
failing path to list in section 5.2.

The runs that ``make pnr`` lays out (section 4) were synthesized the same
way, at the point of their layout, and are given below. The
``inv_tcam_prio`` row at the default point is why that part is laid out at
the minimum point, and the ``inv_cuckoo`` row at the minimum point is why
the cuckoo engine is laid out in parts at every point.

.. list-table:: Synthesis of the layout runs, slow corner
   :header-rows: 1

   * - Run
     - Point
     - Cells
     - Macros
     - Macro area (um2)
     - Worst setup slack (ps)
   * - ``inv_ctrl``
     - default
     - 38,066
     - 20
     - 2,042.9
     - +320.5
   * - ``inv_cuckoo``
     - min
     - 83,799
     - 0
     - 0.0
     - +661.6
   * - ``inv_cuckoo_search``
     - default
     - 30,535
     - 0
     - 0.0
     - +822.3
   * - ``inv_cuckoo_seq``
     - default
     - 26,070
     - 0
     - 0.0
     - +534.6
   * - ``inv_cuckoo_slots``
     - default
     - 18,280
     - 0
     - 0.0
     - +600.9
   * - ``inv_edit_disp``
     - default
     - 6,427
     - 12
     - 1,225.7
     - +451.8
   * - ``inv_edit_excq``
     - default
     - 17,369
     - 0
     - 0.0
     - +1,102.9
   * - ``inv_edit_line``
     - default
     - 9,578
     - 12
     - 1,225.7
     - +628.5
   * - ``inv_edit_ofifo``
     - default
     - 9,695
     - 36
     - 10,112.3
     - +516.2
   * - ``inv_edit_rewrite``
     - default
     - 18,251
     - 0
     - 0.0
     - +300.8
   * - ``inv_edit_shift``
     - default
     - 39,154
     - 0
     - 0.0
     - +1,170.0
   * - ``inv_exact``
     - min
     - 19,509
     - 38
     - 13,723.8
     - +440.6
   * - ``inv_excp``
     - default
     - 39,222
     - 26
     - 2,655.7
     - +552.4
   * - ``inv_stats``
     - min
     - 16,575
     - 72
     - 27,004.3
     - +698.0
   * - ``inv_tcam_prio``
     - default
     - 61,313
     - 0
     - 0.0
     - +674.1
   * - ``inv_tcam_prio``
     - min
     - 7,790
     - 0
     - 0.0
     - +690.9
   * - ``inv_tcam_slice``
     - default
     - 9,046
     - 16
     - 5,778.4
     - +1,202.1
   * - ``inv_tcam_upd``
     - default
     - 2,526
     - 0
     - 0.0
     - +781.8

The rows of ``inv_ctrl``, the three parts of ``inv_cuckoo`` named above,
``inv_edit_shift``, ``inv_exact``, ``inv_excp`` and ``inv_stats`` were taken
by ``make -C syn synth-one RUN=run`` after the pipelined kick search and
before the ternary slice and action RAM fixes and the ID change, one at a
time with ``NUM_CORES=4`` beside two layouts. Each took between 38 seconds
and 5 minutes, and none had a peak resident size above 0.5 GB
(GNU time (``time -v``)). ``inv_ctrl`` and ``inv_excp`` had 38,583 and 40,408
cells in the unit synthesis above, on older RTL. The ``inv_tcam_slice``
row was taken the same way on the RTL with its enable fix (section 5.2).

The runs with RAM tiles among the other rows, the first three parts of
``inv_edit``, were synthesized before the RAM wrapper change of section
5.2, which adds one gate per tile row but keeps the tiles. Their layouts
synthesize them again on the current RTL, and section 5.4 gives the cell
counts of the layouts.

5.2 Failing paths
-----------------

Three units missed 450 MHz at their first synthesis, and all three now
meet it. The 200 worst endpoints of ``inv_exact`` and ``inv_cuckoo`` all
sit behind the CRC-32C of the key, which the package function ``crc32c_128`` computes as a loop over the 128 data
bits. Synthesis keeps that loop as an XOR chain of 50 to 60 cells, and the
mapper does not rebalance it. The fix is to compute each CRC bit as the
reduce-XOR of the input bits selected by a constant mask (the CRC is linear
in its input), which gives a tree of about seven XOR levels and keeps the
latency. The paths of ``inv_stats`` end on the address, enable and data
pins of the counter tiles. The address is selected after its register and
drives 68 macro pins per lane with no buffer, which placement will buffer,
but the select stays in the path. The fix is to register the selected
address, enable and data. Both changes were made. The CRC is now the
package function ``crc32c_128_tree``, and the counter RAM's request,
address, write enable and write data come straight from flops, with the
read-to-write distance kept odd. After them ``inv_exact`` has +527.7 ps and
``inv_cuckoo`` +618.1 ps. ``inv_stats`` still showed -698.0 ps, then on one
path shape only: the write-enable flop of a lane drove 69 macro pins
through a single inverter (2.2 ns at a 4.8 ns slew), which synthesis does
not buffer. The single-port RAM wrapper now gives each tile row its own
write enable and address, gated by the row select, so a flop drives one
gate per row and not every macro pin, and the lane takes its forward
select from its own flop. ``inv_stats`` then has +701.4 ps (section 5.1).
The table below gives the paths of the first synthesis.

.. list-table:: Failing paths at synthesis
   :header-rows: 1

   * - Unit
     - Startpoint
     - Endpoint
     - Slack (ps)
     - Levels
   * - ``inv_exact``
     - ``masked_key_i[252]`` (input)
     - ``crc_hi_s2_q[23]``
     - -1,513.7
     - 51
   * - ``inv_cuckoo``
     - ``cmd_i[896]`` (input)
     - ``u_search.hash1_crc_q[119]``
     - -2,012.2
     - 60
   * - ``inv_stats``
     - ``g_lane[1].u_lane.ram_we_o``
     - ``addr_in[10]`` of a counter tile
     - -1,633.0
     - 4
   * - ``inv_tcam_slice`` (maximum point)
     - ``search_value_i[0]`` (input)
     - ``ce_in`` of a tile of one half
     - -1,085.5
     - 5
   * - ``inv_lookup_action`` (maximum point)
     - ``cmd_action_i[0]`` (input)
     - ``wd_in[0]`` of an action RAM tile
     - -6,813.8
     - 0

At the maximum point (section 5.5) ``inv_tcam_slice`` missed 450 MHz. Each
half's RAM is one row of 32 tiles there, and its request was formed in the
same cycle from the search inputs and, through the write enable, from the
walker terms, so a path crossed two unbuffered nets of 32 macro pins of
about 1 ns each. The request of a half is now registered from
``next_valid_i`` and ``next_half_i`` a cycle ahead and held for the whole
walk of that half, so every tile enable is one gate from two flops and the
search inputs reach only the address. A walker cycle without an access
then reads its own row, whose match vector no key uses. The search
latency, the results and the walker's schedule are unchanged, and the
slice has +453.6 ps at the maximum point and +1,202.1 ps at the default
point (``make -C syn synth-one``).

``inv_lookup_action`` missed 450 MHz on one path shape, by 6,813.8 ps at
the maximum point and by 576.2 ps at the default point, where the unit had
not been synthesized alone before. The input ``cmd_action_i`` drove the
write data pins of every tile row of the action RAM (520
``fakeram7_256x256`` at the maximum point) with no buffer. The write data
is now registered in the stage before the write, in one copy per group of
4,096 actions (16 tile rows). A copy holds the action only in a cycle that
writes into its group and is zero otherwise, so synthesis keeps every copy
and each flop drives 16 macro pins. The single-port RAM wrapper takes one
write data word per group (parameter ``GROUP_ADDR_W``, one group by
default) and gives each tile row the word of its group. A RAM of one group
synthesizes to the same netlist as before: ``inv_age``, ``inv_stats`` and
``inv_exact`` at the minimum point and ``inv_tcam_slice`` at the default
point gave netlists identical to those of the earlier wrapper, apart from
source file names (``make -C syn synth-one``), so their layouts stand. The stored actions
are unchanged, because the command dispatcher holds a command's action
until its last slot has left the action stage, which the assertion
``write_action_held`` checks. The unit then has +1,210.7 ps at the
minimum, default and maximum points, with its worst path on the
``issue_valid_o`` output.

The levels are counted by ``syn/timing_report.tcl`` and listed for every
failing endpoint in ``synth_failing_paths.txt``.

5.3 Synthesis of the tops
-------------------------

Both variants were synthesized whole at the minimum point on the release
RTL by ``make -C syn gls-top``, which runs ``make -C syn synth
SYNTH_RUNS="inv_fce_nic:inv_fce_nic.f:min inv_fce_lookup:inv_fce_lookup.f:min"``
before its gate-level runs (section 6), with one core each and the
regression and one layout sharing the machine. Yosys took 19 minutes and
2.4 GB for ``inv_fce_nic`` and 12 minutes and 1.0 GB for
``inv_fce_lookup``, most of it in technology mapping. The results are
given below. Both meet 450 MHz.

.. list-table:: Synthesis of the tops at the minimum point, slow corner
   :header-rows: 1

   * - Design
     - Point
     - Cells
     - Macros
     - Macro area (um2)
     - Worst setup slack (ps)
   * - ``inv_fce_lookup``
     - min
     - 242,767
     - 252
     - 108,325.3
     - +713.1
   * - ``inv_fce_nic``
     - min
     - 502,663
     - 402
     - 136,258.0
     - +184.5

Synthesis keeps 402 and 252 macros of the 403 and 257 that the tilers
place (section 3), because it removes tiles whose outputs are never read
(part of the lookup request delay line). The worst path of
``inv_fce_nic`` runs from a write pointer bit of the output FIFO of the
editor of port 0 to its commit flags, through one inverter with a fanout
of 40 that synthesis does not buffer (1,188 ps at a 2.6 ns slew). The
resizer of the layout flow repairs such nets, and the layout of
``inv_edit_ofifo`` signs off (section 5.4.1). On the RTL before the shared bucket functions of the cuckoo
package, the ternary slice enables, the grouped action RAM write data and
the ID change, the same target gave 500,270 cells and +516.2 ps for
``inv_fce_nic`` and 241,388 cells and +742.2 ps for ``inv_fce_lookup``. The
first synthesis of the tops, before the CRC was rewritten (section 5.2),
gave -1,723.9 ps and -1,643.0 ps, with the 200 worst endpoints of both
behind ``crc32c_128``.

Both variants were synthesized whole at the default point on the release
RTL by ``make synth``, which runs ``make -C syn synth`` with both default
runs side by side, each Yosys on one core, while the regression and one
layout in placement shared the machine. The run took 37 minutes in all.
Yosys took 34.5 minutes and 4.6 GB for ``inv_fce_nic`` and 27 minutes and
3.5 GB for ``inv_fce_lookup``, and the largest resident size of any step
was 5.5 GB. The results are given below. Both meet 450 MHz.

.. list-table:: Synthesis of the variants at the default point, slow corner
   :header-rows: 1

   * - Design
     - Point
     - Cells
     - Macros
     - Macro area (um2)
     - Worst setup slack (ps)
   * - ``inv_fce_lookup``
     - default
     - 931,521
     - 977
     - 1,515,334.6
     - +764.3
   * - ``inv_fce_nic``
     - default
     - 1,185,007
     - 1,120
     - 1,540,739.3
     - +464.1

Synthesis keeps 977 of the 982 macros of ``inv_fce_lookup`` and 1,120 of
the 1,128 of ``inv_fce_nic`` that the tilers place (section 3), for the
reason given above. The worst path of
``inv_fce_nic`` runs from a read pointer bit of the start FIFO of the
editor of port 0 to the count of its result FIFO, through one inverter
with a fanout of 17 that synthesis does not buffer (413 ps at an 884 ps
slew). On earlier RTL, before the shared bucket functions of the cuckoo
package, the ternary slice enables, the grouped action RAM write data and
the ID change, the same runs gave 1,113,401 cells and +437.3 ps for
``inv_fce_nic`` and 863,072 cells and +709.5 ps for ``inv_fce_lookup``,
the lookup run also before the pipelined kick search. Two earlier attempts
at ``inv_fce_nic`` were stopped by the kernel for lack of memory in
technology mapping, at 3.7 GB, while larger layouts shared the machine.

Neither variant is synthesized whole at the maximum point. The maximum
point has four times the exact and ternary entries of the default point
and 3,966 macros (section 3). Scaled from the default point, each variant
would need about three hours and more than 10 GB. The parts whose logic
grows with the table sizes are synthesized at the maximum point instead
(section 5.5). Their port budgets compose (section 2.2), but the runs of
section 5.5 were timed under the budgets that did not.

5.4 Layout
----------

Every run is taken by ``make -C syn pnr-one RUN=run``, the step that
``make pnr`` repeats for each run of ``PNR_RUNS`` (section 4.3). Its row is
read from ``final_summary.txt`` by ``syn/report_table.py final --minutes``.
Slack is measured on the routed design with propagated clocks and
parasitics extracted from the routing, at both corners. Unrouted nets are
counted in the database, and DRC is the number of violations in the
router's final report. A run that has negative slack at either corner, an
unrouted net, a violation or no router report fails ``pnr-one``, and with
it ``make pnr``. The run time is the sum of the step times in the run's
logs, from synthesis to the final report. The peak memory is the largest
resident size of any step, as reported by GNU time (``time -v``).

5.4.1 Runs with the port references
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The runs below use the port model of section 2.2, with every port delay
referred to the unit's earliest and latest clock pins at each corner. They
were run with ``NUM_CORES=3``, two at a time, each pinned to three of the
eight cores, beside a two-core CI run and other simulations
(and for the first two a whole ``make regress``), so their run times are
those of a loaded machine. ``inv_resolve`` and ``inv_tcam_upd`` were
continued from the clock tree databases of their second attempts, with the
same RTL, scripts and constraints, and their run time is the sum of the
steps of both parts. The later runs, from ``inv_age`` at the minimum point
on, have the core sizing of section 2.4 and were run in the same way, the
steps up to the clock tree of some of them in a third lane with
``NUM_CORES=2``. Every routed database was timed again with the references
of section 2.2 set for each check by ``make -C syn report-one
STAGE=final``, and the rows are those of that report. Against the report
of each run's own flow, which had one reference per port, no hold figure
changed, and the WC setup slack fell by 16.2 ps in ``inv_age``, by 8.1 ps
in ``inv_ingress`` and by less than 3 ps in three other runs. The hold
buffer count is the number of hold buffers in the routed design,
and the clock columns give the earliest and latest arrival of ``clk_i`` at
a register or macro clock pin on the routed wires. The results are given
below.

.. list-table:: Layout results at 450 MHz with the port references
   :header-rows: 1

   * - Unit
     - Point
     - Cells
     - Macros
     - Hold buffers
     - WC clock min (ps)
     - WC clock max (ps)
     - BC clock min (ps)
     - BC clock max (ps)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Unrouted nets
     - DRC
     - Run time (min)
     - Peak memory (GB)
   * - ``inv_nic_route``
     - default
     - 15
     - 0
     - 0
     - 0.0
     - 0.0
     - 0.0
     - 0.0
     - +779.8
     - +111.1
     - +836.7
     - +82.1
     - 0
     - 0
     - 8
     - 1.0
   * - ``inv_exact_issue``
     - default
     - 1,297
     - 0
     - 0
     - 0.1
     - 0.1
     - 0.1
     - 0.1
     - +459.8
     - +116.0
     - +678.5
     - +79.9
     - 0
     - 0
     - 12
     - 1.3
   * - ``inv_resolve``
     - default
     - 1,322
     - 0
     - 0
     - 106.6
     - 125.2
     - 49.7
     - 58.3
     - +870.9
     - +59.6
     - +1,243.4
     - +27.6
     - 0
     - 0
     - 16
     - 1.5
   * - ``inv_tcam_upd``
     - default
     - 3,722
     - 0
     - 0
     - 128.5
     - 153.8
     - 63.5
     - 80.7
     - +702.3
     - +80.9
     - +797.9
     - +36.4
     - 0
     - 0
     - 35
     - 2.4
   * - ``inv_age``
     - min
     - 2,712
     - 9
     - 0
     - 135.1
     - 181.3
     - 90.6
     - 120.9
     - +759.2
     - +68.1
     - +1,175.9
     - +19.1
     - 0
     - 0
     - 20
     - 3.4
   * - ``inv_profile``
     - default
     - 5,976
     - 0
     - 0
     - 117.4
     - 137.0
     - 63.8
     - 76.4
     - +1,003.6
     - +91.0
     - +1,285.9
     - +41.4
     - 0
     - 0
     - 21
     - 2.7
   * - ``inv_lookup_cmd``
     - default
     - 6,403
     - 0
     - 0
     - 136.8
     - 167.5
     - 75.6
     - 94.6
     - +525.2
     - +85.5
     - +721.2
     - +37.7
     - 0
     - 0
     - 59
     - 3.6
   * - ``inv_cuckoo_fill``
     - min
     - 5,839
     - 0
     - 0
     - 126.5
     - 146.7
     - 65.2
     - 76.6
     - +134.3
     - +81.6
     - +480.9
     - +37.6
     - 0
     - 0
     - 31
     - 3.8
   * - ``inv_edit_disp``
     - default
     - 7,833
     - 12
     - 0
     - 182.0
     - 234.3
     - 106.7
     - 143.3
     - +362.4
     - +84.0
     - +635.8
     - +24.5
     - 0
     - 0
     - 70
     - 3.6
   * - ``inv_pipe_port``
     - default
     - 7,791
     - 0
     - 0
     - 127.6
     - 153.0
     - 69.7
     - 87.1
     - +449.1
     - +57.1
     - +681.8
     - +26.7
     - 0
     - 0
     - 66
     - 3.4
   * - ``inv_tcam_prio``
     - min
     - 8,696
     - 0
     - 0
     - 107.7
     - 126.8
     - 57.6
     - 70.8
     - +472.8
     - +62.5
     - +1,057.7
     - +30.6
     - 0
     - 0
     - 36
     - 3.2
   * - ``inv_edit_line``
     - default
     - 11,098
     - 12
     - 2
     - 179.4
     - 232.4
     - 99.9
     - 141.7
     - +452.4
     - +78.9
     - +1,034.2
     - +15.7
     - 0
     - 0
     - 43
     - 5.7
   * - ``inv_ingress``
     - default
     - 11,337
     - 0
     - 0
     - 148.6
     - 170.3
     - 83.5
     - 97.6
     - +922.0
     - +87.7
     - +1,218.1
     - +39.2
     - 0
     - 0
     - 55
     - 4.4
   * - ``inv_key_arb``
     - default
     - 5,933
     - 0
     - 0
     - 119.1
     - 135.8
     - 65.4
     - 76.5
     - +626.3
     - +104.2
     - +1,089.2
     - +51.7
     - 0
     - 0
     - 47
     - 5.3
   * - ``inv_ctrl``
     - default
     - 42,662
     - 20
     - 737
     - 264.0
     - 302.3
     - 157.6
     - 191.5
     - +55.4
     - +73.6
     - +758.4
     - +10.6
     - 0
     - 0
     - 137
     - 13.5
   * - ``inv_tcam_slice``
     - default
     - 10,271
     - 16
     - 1
     - 185.1
     - 234.4
     - 111.5
     - 151.8
     - +662.5
     - +83.3
     - +1,078.1
     - +21.4
     - 0
     - 0
     - 19
     - 7.3
   * - ``inv_edit_excq``
     - default
     - 17,916
     - 0
     - 0
     - 157.9
     - 189.5
     - 88.4
     - 110.8
     - +606.4
     - +85.4
     - +1,079.4
     - +38.5
     - 0
     - 0
     - 31
     - 6.6
   * - ``inv_edit_rewrite``
     - default
     - 20,853
     - 0
     - 0
     - 155.2
     - 197.8
     - 88.3
     - 117.0
     - +35.9
     - +81.4
     - +833.0
     - +36.8
     - 0
     - 0
     - 48
     - 7.4
   * - ``inv_cuckoo_seq``
     - default
     - 28,158
     - 0
     - 180
     - 177.1
     - 258.2
     - 105.3
     - 170.7
     - +359.4
     - +80.0
     - +620.7
     - +36.0
     - 0
     - 0
     - 71
     - 13.3
   * - ``inv_tcam_match``
     - min
     - 19,698
     - 0
     - 18
     - 195.2
     - 251.1
     - 113.1
     - 159.0
     - +56.2
     - +55.2
     - +425.9
     - +27.7
     - 0
     - 0
     - 73
     - 8.8
   * - ``inv_exact``
     - min
     - 33,389
     - 38
     - 3,353
     - 227.5
     - 427.7
     - 148.1
     - 286.8
     - +80.0
     - +23.8
     - +803.8
     - +12.9
     - 0
     - 0
     - 127
     - 18.3
   * - ``inv_edit_ofifo``
     - default
     - 14,895
     - 36
     - 198
     - 233.2
     - 327.1
     - 140.5
     - 209.3
     - +314.0
     - +48.2
     - +966.9
     - +32.3
     - 0
     - 0
     - 59
     - 11.2
   * - ``inv_cuckoo_search``
     - default
     - 32,585
     - 0
     - 0
     - 204.3
     - 243.3
     - 121.3
     - 147.2
     - +451.1
     - +63.0
     - +987.7
     - +31.4
     - 0
     - 0
     - 103
     - 10.5
   * - ``inv_stats``
     - min
     - 19,847
     - 72
     - 997
     - 302.7
     - 449.2
     - 178.3
     - 300.7
     - +410.0
     - +57.8
     - +619.4
     - +10.4
     - 0
     - 0
     - 80
     - 15.5
   * - ``inv_lookup_action``
     - min
     - 13,974
     - 16
     - 854
     - 327.6
     - 428.3
     - 196.2
     - 272.1
     - +793.7
     - +55.2
     - +1,136.2
     - +12.3
     - 0
     - 0
     - 52
     - 15.1
   * - ``inv_edit_shift``
     - default
     - 40,293
     - 0
     - 0
     - 215.7
     - 255.0
     - 128.1
     - 156.8
     - +160.8
     - +82.5
     - +897.1
     - +37.4
     - 0
     - 0
     - 45
     - 13.8
   * - ``inv_excp``
     - default
     - 42,490
     - 26
     - 2
     - 244.6
     - 321.1
     - 143.7
     - 199.0
     - +446.0
     - +64.5
     - +970.2
     - +14.4
     - 0
     - 0
     - 119
     - 13.6

   * - ``inv_cuckoo_slots``
     - default
     - 30,527
     - 0
     - 1
     - 209.5
     - 279.2
     - 124.6
     - 180.2
     - +317.7
     - +60.3
     - +611.2
     - +23.0
     - 0
     - 0
     - 148
     - 15.4

``inv_cuckoo_slots`` was laid out in its third attempt with its pins at
least 64 nm apart (section 2.4), with ``NUM_CORES=4`` beside the release
regression and gate-level runs. Its global and detailed routing were held
stopped for 17 minutes in all while whole-variant syntheses and the
gate-level smoke run used the memory, which the run time includes.
Detailed routing took six passes (8,389, 1,554, 899, 23, 1 and 0
violations) in 38 minutes.

``inv_tcam_slice``, ``inv_edit_excq``, ``inv_edit_rewrite`` and
``inv_cuckoo_seq`` were laid out with ``NUM_CORES=3``, two at a time on
three cores each, with the 25 ps margin on global routes. The first three
ran beside a two-core CI run, and their run times are those of that
lighter load. The detailed routing of ``inv_cuckoo_seq`` ran beside that of
``inv_exact`` at the minimum point until the machine swapped, and then on
its own. Only ``inv_cuckoo_seq`` needed hold buffers (180). Against their
earlier runs with the port delays from the ideal edge (section 5.4.2), the
WC setup slack of ``inv_edit_rewrite`` fell from +175.3 ps to +35.9 ps and
that of ``inv_edit_excq`` rose from +427.6 ps to +606.4 ps, and both have
fewer cells (20,853 against 22,752 and 17,916 against 20,467), because the
earlier model's hold buffers are gone.

``inv_tcam_match`` at the minimum point was laid out the same way, beside
the detailed routing of ``inv_exact`` at the minimum point and two
simulation builds, and the machine swapped during its first routing pass.
Against its run with the port delays from the ideal edge, its WC setup
slack fell from +82.0 ps to +56.2 ps and its BC hold slack stayed at
+27.7 ps, with 19,698 cells against 25,215 and 18 hold buffers.

``inv_exact`` at the minimum point was laid out again from synthesis in
its second attempt, with the first route beside it that of
``inv_tcam_match``. Its detailed routing needed four passes (8,311
violations after the first) and a peak of 18.3 GB, so the machine swapped
while the two routes overlapped. It has as many hold buffers as the first
attempt (3,353), and its clock reaches the sinks between 227.5 ps and
427.7 ps after the port at WC.

``inv_edit_ofifo`` was laid out again from synthesis in its second
attempt. It was taken through global routing while ``inv_exact`` was in
detailed routing, and routed after that, beside the route of
``inv_cuckoo_search`` and a two-core CI run. Its hold repair inserted 198
buffers, where the earlier port model needed 10,755 in its signed-off run
(section 5.4.2), and it has 14,895 cells against 25,004.
``inv_cuckoo_search`` was laid out again from synthesis in the same way,
beside ``inv_edit_ofifo`` and then the third attempt of ``inv_stats``. Its
detailed routing needed four passes (7,822 violations after the first)
and no hold buffer.

``inv_stats`` at the minimum point was signed off in its third attempt,
with its 72 counter tiles in the mirrored pairs of section 2.4. Its
synthesis, placement, clock tree and global routing are those of the
trial below, made with ``NUM_CORES=2`` and the pair rule set at 200 um,
which gives this unit the same floorplan as the rule at 250 um. Detailed
routing and the final report were continued from that database with
``NUM_CORES=3`` (80 minutes, 15.5 GB peak), and needed three passes (4,387
violations after the first). The run time in the table is that of the
continued steps only.

``inv_lookup_action`` at the minimum point was first signed off in its
fourth attempt, on the machine without a second layout and with
``NUM_CORES=6``. On the core of section 2.4 its clock tree reached the
registers between 291.3 ps and 695.9 ps at BC, and hold repair after the
clock tree stopped at the buffer cap. It was taken again from the
floorplan with its macros counted at the utilization target (section
2.4). Hold repair then inserted 370 buffers after the clock tree and 1,049
after global routing. Detailed routing needed four passes (4,697
violations after the first, which took 7 minutes) and a peak of 15.1 GB.
The grouped write data of section 5.2 changed its RTL after that
sign-off, so it was laid out again from synthesis on the same floorplan.
Its sixth attempt, with ``NUM_CORES=4`` beside the clock tree and global
routing of ``inv_ctrl``, whose detailed routing was held stopped until
this route had finished, was signed off with 854 hold buffers. Its
detailed routing needed five passes (4,487, 436, 296, 2 and 0
violations) and took 37 minutes. The row of the table is that of the
sixth attempt.

``inv_tcam_slice`` was laid out again on the RTL whose RAM enables start
at flops (section 5.2), with ``NUM_CORES=3`` beside the detailed routing
of ``inv_cuckoo_slots``, and signed off. Its detailed routing needed
four passes (1,802 violations after the first), and it has one hold
buffer.

``inv_excp`` was signed off in its first attempt, with two hold
buffers. Its macros are the 26 register-file tiles of the exception
beats and record queues, and detailed routing needed five passes (8,616
violations after the first).

``inv_edit_shift`` was signed off in its first attempt, with
``NUM_CORES=5`` beside the clock tree and global routing of
``inv_cuckoo_slots``, whose detailed routing was held stopped until this
route had finished. It needs no hold buffer, and its detailed routing
needed five passes (9,047 violations after the first).

``inv_nic_route`` and ``inv_exact_issue`` have one clock sink or a handful
behind a short net, so their results equal those with the port delays from
the ideal edge. In the other units of the first fourteen rows of the table
the clock reaches the registers 50 to 234 ps after the port, and of these
only ``inv_edit_line`` needs hold buffers with the references (2). Their WC
setup slack is 10 to 134 ps lower than with the port delays from the ideal
edge (``inv_ingress`` +922.0 ps against +1,020.9 ps, ``inv_key_arb``
+626.3 ps against +751.1 ps), because an input path now starts at the
latest clock pin instead of the ideal edge. ``inv_edit_line`` has 235.9 ps
more than in its earlier run, which had 14,430 cells against 11,098. In its
first attempt the hold repair of ``inv_edit_ofifo`` inserted 4 hold buffers
after clock tree synthesis, where the earlier model needed 10,755 in its
signed-off run. In its second attempt the repair of ``inv_lookup_action``
at the minimum point inserted 90 after clock tree synthesis and 107 after
global routing, where the earlier model stopped at the buffer cap with
14,180 and still missed hold by 64.0 ps. In that attempt its clock arrived
at its pins between 465.5 ps and 632.1 ps at WC and between 319.6 ps and
460.7 ps at BC after the clock tree, so the earlier model asked for about
that much hold delay, less the 111 ps of minimum input delay, on every
input bit that reaches a register.

The attempts with the port references are listed below. A run stopped by
a fault of the flow scripts counts as an attempt, as in section 5.4.2.

.. list-table:: Layout attempts with the port references
   :header-rows: 1

   * - Unit
     - Point
     - Attempt
     - Result
   * - ``inv_nic_route``, ``inv_exact_issue``
     - default
     - 1
     - signed off (table above); the first final report of
       ``inv_nic_route`` stopped on a fault of the report script and was
       taken again on the same database
   * - ``inv_lookup_action``, ``inv_resolve``
     - min, default for ``inv_resolve``
     - 1
     - stopped in global routing, where the timer failed on a port delay
       whose reference pin had been unset and set again. The reference
       pins are now only added after the first time (section 2.2), and
       the runs were taken again from the clock tree
   * - ``inv_tcam_upd``
     - default
     - 1
     - stopped on purpose in global routing, which ran the same faulty
       script, and taken again from the clock tree
   * - ``inv_lookup_action``
     - min
     - 2
     - taken again from the clock tree. After global routing, with wires
       estimated from placement, it had 197 hold buffers, WC setup
       +558.6 ps, WC hold +42.7 ps, BC setup +1,019.0 ps and BC hold
       +10.2 ps. Detailed routing was paused for memory at 60% of its first
       pass and stopped for time, so it did not finish
   * - ``inv_edit_ofifo``
     - default
     - 1
     - 4 hold buffers after the clock tree. Detailed routing reached 80%
       of its second pass with 843 violations left and was stopped for
       time, so it did not finish
   * - ``inv_resolve``, ``inv_tcam_upd``
     - default
     - 2
     - taken again through the clock tree and not continued, to leave the
       memory and time to the two runs above
   * - ``inv_resolve``, ``inv_tcam_upd``
     - default
     - 2, continued
     - continued from the clock tree and signed off (table above)
   * - ``inv_lookup_action``
     - min
     - 3
     - detailed routing taken again from global routing of attempt 2. The
       first pass took 91 minutes and ended with 4,879 violations at a
       peak of 13.1 GB, and the run was stopped for time at the start of
       the second pass
   * - ``inv_key_arb``, ``inv_tcam_prio``, ``inv_age``, ``inv_ingress``,
       ``inv_pipe_port``, ``inv_lookup_cmd``
     - default, min for ``inv_tcam_prio`` and ``inv_age``
     - 1
     - signed off (table above)
   * - ``inv_age``
     - min
     - 2
     - laid out again with the core sizing of section 2.4 and signed off
       (table above)
   * - ``inv_profile``, ``inv_cuckoo_fill``, ``inv_edit_disp``,
       ``inv_edit_line``
     - default, min for ``inv_cuckoo_fill``
     - 1
     - signed off (table above)
   * - ``inv_stats``
     - min
     - 1
     - stopped in clock tree synthesis, where hold repair found 458
       failing macro data pins (-68.1 ps) and stopped with RSZ-3009. The
       resizer does not buffer a pin of a cell marked dont_touch, and the
       flow marked the reference macros so. The flow now releases them for
       the hold pass (section 2.5)
   * - ``inv_ctrl``
     - default
     - 1
     - routed with every net connected and no DRC violation (41,949 cells,
       20 macros, 87 hold buffers), WC setup +85.0 ps, WC hold +51.8 ps,
       BC setup +773.1 ps, but BC hold missed by 5.4 ps at 35 endpoints
       (-76.6 ps in total), all at the write data of command FIFO tiles
       driven from the command flops of the register block through one
       gate. Hold had been repaired to the 10 ps margin after global
       routing on estimated wires, and the routed wires took more than the
       margin. Its clock tree and global routing ran before the references
       of section 2.2 were set per check. It took 193 minutes from start to
       the final report
   * - ``inv_ctrl``
     - default
     - 2
     - with 25 ps on global routes: routed and signed off, 42,455 cells,
       593 hold buffers, WC setup +97.8 ps, WC hold +71.0 ps, BC setup
       +782.6 ps and BC hold +8.5 ps. It took 220 minutes beside other runs
       and simulations. The ID register value changed after it, for
       release 1.0
   * - ``inv_ctrl``
     - default
     - 3
     - laid out again from synthesis on the RTL with the release 1.0 ID
       value, with ``NUM_CORES=4`` beside the layouts of
       ``inv_lookup_action`` and ``inv_excp``, and signed off (table
       above). Its detailed routing was held stopped for 16 minutes of its
       first pass while the route of ``inv_lookup_action`` finished, and
       left 9,580, 874, 420, 5, 3, 3 and 0 violations after its seven
       passes, at a peak of 13.5 GB. It took 137 minutes, the pause
       included
   * - ``inv_stats``
     - min
     - 2
     - with the mended hold pass and 25 ps on global routes: 735 hold
       buffers after the clock tree and 56 more after global routing
       (791). After global routing WC setup +353.2 ps, WC hold +36.1 ps,
       BC setup +560.7 ps, BC hold +3.2 ps (``make -C syn report-one
       STAGE=grt``). Detailed routing reached 20% of its first pass in 38
       minutes with 1,479 violations, and its memory had doubled from 5.9
       GB at 10% to 12.1 GB, so it was stopped before it could exhaust the
       machine. Its core of 293 um square at 35.2% holds 72 counter tiles,
       and the floorplan needs to change before a third attempt
   * - ``inv_cuckoo_slots``
     - default
     - 1
     - its 13,367 ports set a core of 372 um square at 1.9% utilization
       for 18,280 cells, and global placement did not converge: its
       overflow swung between 0.33 and 0.59 for 3,500 iterations over 65
       minutes, and the run was stopped. A unit with this many ports
       needs to be laid out together with its neighbour or with its ports
       registered in a smaller block
   * - ``inv_cuckoo_search``
     - default
     - 1
     - no hold violation after the clock tree (30,535 cells synthesized,
       no macro, core at 39.9%). Detailed routing reached 80% of its first
       pass with 4,499 violations at 9.3 GB and was stopped to leave the
       memory to the CI run beside it, so it did not finish
   * - ``inv_cuckoo_seq``
     - default
     - 1
     - taken through the clock tree (180 hold buffers, no setup
       violation) and not routed, for lack of a route slot
   * - ``inv_cuckoo_seq``
     - default
     - 2
     - laid out again from synthesis and signed off (table above)
   * - ``inv_tcam_slice``, ``inv_edit_excq``, ``inv_edit_rewrite``
     - default
     - 1
     - signed off (table above)
   * - ``inv_exact``
     - min
     - 1
     - 3,060 hold buffers after the clock tree and 293 more after global
       routing (3,353, 33,389 cells and 38 macros). After global routing
       WC setup +100.9 ps, WC hold +10.0 ps, BC setup +805.8 ps, BC hold
       +8.5 ps (``make -C syn report-one STAGE=grt``). Detailed routing
       reached 90% of its first pass in 19 minutes with 5,015 violations
       at 12.6 GB, beside the route of ``inv_cuckoo_seq`` at 11.3 GB, so
       the machine had to swap. It was stopped to leave the memory to that route, and it needs
       the machine with one route beside it at most 10 GB
   * - ``inv_exact``
     - min
     - 2
     - laid out again from synthesis and signed off (table above)
   * - ``inv_stats``
     - min
     - trial
     - with the mirrored pairs of section 2.4, taken through global
       routing and then continued as the third attempt above: core 258 um square at
       44.2%, 997 hold buffers (893 after the clock tree), no overflow in
       global routing, 474.7 mm of wire, WC setup +297.1 ps, WC hold
       +50.5 ps, BC setup +525.8 ps, BC hold +0.7 ps (``make -C syn
       report-one STAGE=grt``), peak 1.35 GB
   * - ``inv_cuckoo_slots``
     - default
     - trial
     - with the pins on every track of section 2.4, taken through global
       routing and not counted as an attempt: global placement converged
       and global routing ended with no overflow, and the hold repair
       after it was stopped unfinished for time
   * - ``inv_tcam_match``
     - min
     - 1
     - signed off (table above)
   * - ``inv_edit_ofifo``
     - default
     - 2
     - laid out again from synthesis and signed off (table above)
   * - ``inv_cuckoo_search``
     - default
     - 2
     - laid out again from synthesis and signed off (table above)
   * - ``inv_stats``
     - min
     - 3
     - the trial below continued from global routing through detailed
       routing and signed off (table above)
   * - ``inv_edit_shift``
     - default
     - 1
     - signed off (table above)
   * - ``inv_cuckoo_slots``
     - default
     - 2
     - laid out from synthesis with the pins on every track of M4 to M7
       (section 2.4) and ``NUM_CORES=2``. Global routing had no overflow,
       and on the global routes it had 1 hold buffer, WC setup +346.6 ps,
       WC hold +54.5 ps, BC setup +589.8 ps and BC hold +21.4 ps (``make
       -C syn report-one STAGE=grt``). Detailed routing left 11,093,
       2,518, 1,943, 72, 23, 14, 10, 9 and 9 violations after its first
       nine passes, at a peak of 11.7 GB, and was stopped for time in the
       tenth. It is listed with that figure (section 7). The violations
       left after its sixth pass were mostly at the die edge, between
       neighbouring pins on M4 and M5 (shorts and spacing), with two on M1
       at a flop, in the report written after that pass
   * - ``inv_cuckoo_slots``
     - default
     - 3
     - laid out from synthesis with its pins at least 64 nm apart, every
       track of M6 and M7 and every other track of M4 and M5, in a core
       of 137 um square at 13.7% (section 2.4), and signed off (table
       above)
   * - ``inv_excp``
     - default
     - trial
     - taken through global routing and not counted as an attempt:
       42,490 cells, 26 macros at 49.5% utilization, 2 hold buffers, WC
       setup +471.8 ps, WC hold +35.6 ps, BC setup +989.4 ps and BC hold
       +31.9 ps on the global routes (``make -C syn report-one
       STAGE=grt``). Its detailed routing was held for memory beside the
       route of ``inv_cuckoo_slots`` and not run for time
   * - ``inv_excp``
     - default
     - 1
     - laid out from synthesis with ``NUM_CORES=4`` and signed off (table
       above), on the same netlist as the trial. Its detailed routing was
       held stopped at its start for 33 minutes while the route of
       ``inv_ctrl`` finished, then left 8,616, 806, 315, 4 and 0
       violations after its five passes, at a peak of 13.6 GB. It took 119
       minutes, the pause included
   * - ``inv_tcam_slice``
     - default
     - 2
     - laid out again on the changed RTL of section 5.2 and signed off
       (table above)
   * - ``inv_lookup_action``
     - min
     - 4
     - laid out from synthesis on the core of section 2.4 (about
       49,000 um2 at 55.3%). After the clock tree, 2,210 endpoints missed
       hold at BC, and 13,119 hold buffers at the cap left -105.6 ps at
       ``slot_q[19]``. Clock tree options tried on the same placement
       (larger sink clusters, shorter buffer distance, balanced levels)
       left a BC skew of 242.0 ps to 326.9 ps. Taken again from the
       floorplan with its macros counted at the target, as in its earlier
       attempts, and signed off on the RTL before the grouped write data.
       Attempt 6 replaced it in the table above
   * - ``inv_lookup_action``
     - min
     - 5
     - laid out again on the RTL with the grouped write data of section
       5.2 and the same floorplan. On the global routes it had 13,974
       cells, 854 hold buffers, WC setup +756.3 ps, WC hold +28.1 ps, BC
       setup +1,101.9 ps and BC hold +0.6 ps (``make -C syn report-one
       STAGE=grt``). Its detailed routing waited for memory beside the
       route of ``inv_cuckoo_slots``, then left 4,487 violations after
       its first pass, and was stopped for time in its second
   * - ``inv_lookup_action``
     - min
     - 6
     - laid out again from synthesis on the same RTL and floorplan as
       attempt 5 and signed off (table above). Detailed routing left
       4,487, 436, 296, 2 and 0 violations after its five passes, at a
       peak of 15.1 GB

5.4.2 Runs with the port delays from the ideal edge
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The runs in this section counted the port delays from the ideal clock
edge. They are superseded and are not sign-off, because every input path
had the whole unit tree more setup time than on the chip, and every output
path less. They are kept for comparison until each is laid out again.

The rows with a peak memory were run with ``NUM_CORES=2`` on the current
RTL, pinned to six of the eight cores and two to four at a time, beside
the whole syntheses of section 5.3, the gate-level runs of section 6 and
other simulations and proofs. The load average was about 20,
so their run times are those of a loaded machine. The other rows were taken earlier
with ``NUM_CORES=4``, two at a time, and their peak memory was not
recorded. The rows of ``inv_edit_ofifo``, ``inv_tcam_match``,
``inv_edit_excq`` and ``inv_edit_rewrite`` were run the same way, two or
three at a time beside simulations and proofs. The results are given
below.

.. list-table:: Layout results at 450 MHz
   :header-rows: 1

   * - Unit
     - Point
     - Cells
     - Macros
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Unrouted nets
     - DRC
     - Run time (min)
     - Peak memory (GB)
   * - ``inv_nic_route``
     - default
     - 15
     - 0
     - +779.8
     - +111.1
     - +836.7
     - +82.1
     - 0
     - 0
     - 4
     - 0.9
   * - ``inv_exact_issue``
     - default
     - 1,297
     - 0
     - +459.8
     - +115.9
     - +678.5
     - +80.0
     - 0
     - 0
     - 5
     - 1.1
   * - ``inv_resolve``
     - default
     - 1,323
     - 0
     - +998.6
     - +23.5
     - +1,301.0
     - +27.2
     - 0
     - 0
     - 21
     - -
   * - ``inv_tcam_upd``
     - default
     - 4,108
     - 0
     - +716.0
     - +20.2
     - +810.9
     - +36.4
     - 0
     - 0
     - 22
     - -
   * - ``inv_age``
     - min
     - 2,992
     - 9
     - +845.4
     - +57.5
     - +1,256.5
     - +8.0
     - 0
     - 0
     - 48
     - 3.3
   * - ``inv_profile``
     - default
     - 6,088
     - 0
     - +1,137.4
     - +15.9
     - +1,361.2
     - +41.6
     - 0
     - 0
     - 57
     - -
   * - ``inv_lookup_cmd``
     - default
     - 7,447
     - 0
     - +535.6
     - +18.3
     - +730.9
     - +38.8
     - 0
     - 0
     - 50
     - 4.6
   * - ``inv_edit_disp``
     - default
     - 11,190
     - 12
     - +401.3
     - +48.4
     - +667.9
     - +5.5
     - 0
     - 0
     - 73
     - 3.5
   * - ``inv_cuckoo_fill``
     - min
     - 5,841
     - 0
     - +144.8
     - +40.2
     - +486.8
     - +37.7
     - 0
     - 0
     - 68
     - 6.7
   * - ``inv_pipe_port``
     - default
     - 8,112
     - 0
     - +459.7
     - +34.6
     - +693.1
     - +26.5
     - 0
     - 0
     - 48
     - 3.3
   * - ``inv_tcam_prio``
     - min
     - 8,700
     - 0
     - +596.1
     - +33.8
     - +1,128.7
     - +30.6
     - 0
     - 0
     - 38
     - -
   * - ``inv_tcam_slice``
     - default
     - 13,461
     - 16
     - +552.7
     - +49.0
     - +1,039.6
     - +33.7
     - 0
     - 0
     - 113
     - 5.4
   * - ``inv_edit_line``
     - default
     - 14,430
     - 12
     - +216.5
     - +49.7
     - +908.3
     - +21.3
     - 0
     - 0
     - 75
     - 4.4
   * - ``inv_ingress``
     - default
     - 12,436
     - 0
     - +1,020.9
     - +31.8
     - +1,337.0
     - +39.5
     - 0
     - 0
     - 71
     - -
   * - ``inv_key_arb``
     - default
     - 5,936
     - 0
     - +751.1
     - +17.5
     - +1,153.8
     - +51.7
     - 0
     - 0
     - 37
     - -
   * - ``inv_edit_excq``
     - default
     - 20,467
     - 0
     - +427.6
     - +44.3
     - +974.8
     - +38.4
     - 0
     - 0
     - 71
     - 6.1
   * - ``inv_edit_ofifo``
     - default
     - 25,004
     - 36
     - +41.5
     - +95.8
     - +899.3
     - +24.4
     - 0
     - 0
     - 123
     - 9.6
   * - ``inv_edit_rewrite``
     - default
     - 22,752
     - 0
     - +175.3
     - +38.9
     - +911.1
     - +36.8
     - 0
     - 0
     - 105
     - 7.7
   * - ``inv_tcam_match``
     - min
     - 25,215
     - 0
     - +82.0
     - +46.2
     - +444.1
     - +27.7
     - 0
     - 0
     - 112
     - 9.1

``inv_age`` at the minimum point now meets hold at the fast corner with
8.0 ps to spare. Its previous run missed it by 0.4 ps on one path, from
the row register ``p3_row_q[19]`` through one AND gate to the write data
of a RAM tile, because hold was then repaired with no margin. The runs of
``inv_resolve``, ``inv_profile`` and ``inv_key_arb`` were also made with no
margin, and every later run uses the margin and the buffer cap of
section 2.5. ``inv_nic_route`` got past the power grid step only after
the minimum core size of section 2.4 was added.

``inv_lookup_action`` missed at every attempt below and was signed off
with the port references of section 2.2 (section 5.4.1). Under the earlier
port model the other runs of the layout plan did not finish, for the
reasons below. Section 5.4.1 gives their state with the port references.

.. list-table:: Layout runs not finished under the earlier port model
   :header-rows: 1

   * - Unit
     - Point
     - State
     - Reason
   * - ``inv_stats``
     - min
     - not finished
     - detailed routing needs more than 10.6 GB, so the run needs the
       machine without other layouts
   * - ``inv_cuckoo_slots``, ``inv_exact``, ``inv_cuckoo_seq``,
       ``inv_cuckoo_search``
     - default, min for ``inv_exact``
     - not started
     - time
   * - ``inv_ctrl``, ``inv_edit_shift``, ``inv_excp``
     - default
     - not started
     - 38,066 to 39,222 cells at synthesis. At the memory and run time per
       cell of the runs above, each needs about 14 GB and more than four
       hours, and could not share the machine with the whole syntheses

A unit that has missed twice at a point is listed with its best figure,
and any later attempt is listed as well. A run stopped by the kernel for
lack of memory or by a fault of the flow scripts counts as an attempt. The
attempts are listed below.

.. list-table:: Layout attempts
   :header-rows: 1

   * - Unit
     - Point
     - Attempt
     - Result
   * - ``inv_cuckoo_fill``
     - min
     - 1
     - stopped from outside the flow in global routing
   * - ``inv_cuckoo_fill``
     - min
     - 2
     - resumed from global routing and met every check (table above); the run
       time and peak memory in the table are those of this attempt
   * - ``inv_age``
     - default
     - 1
     - stopped by the kernel for lack of memory in detailed routing. The
       17 tall macros set a core of 144,809 um2 around 410 um2 of cells,
       and the router took 7.6 GB over it
   * - ``inv_age``
     - default
     - 2
     - resumed from global routing and stopped at 40% of detailed routing
       with 708 violations, so the unit is laid out at the minimum point
   * - ``inv_age``
     - min
     - 1
     - stopped at macro placement, because the 9 tiles did not fit the
       core at 40%, which led to ``syn/floorplan_size.tcl``
   * - ``inv_age``
     - min
     - 2
     - finished, BC hold -0.4 ps, repaired with no margin
   * - ``inv_age``
     - min
     - 3
     - met every check with the hold margin of section 2.5 (table above)
   * - ``inv_stats``
     - min
     - 1
     - stopped at macro placement, for the same reason as ``inv_age``
   * - ``inv_stats``
     - min
     - 2
     - stopped from outside the flow in detailed routing. Resumed once,
       it was stopped for memory at 10% of the first routing pass with
       10.6 GB resident and still rising, so it needs a machine with no
       other layout
   * - ``inv_ingress``
     - default
     - 1
     - an earlier run on older RTL, stopped after global routing (setup
       slack +1,119.1 ps and +1,364.1 ps, hold slack +37.1 ps and +40.3 ps
       at WC and BC, by ``make report STAGE=grt``)
   * - ``inv_ingress``
     - default
     - 2
     - met every check (table above)
   * - ``inv_tcam_upd``
     - default
     - 1
     - stopped at pin placement, because its 1,643 pins did not fit on the
       edge of a die at 40%, which led to the pin rule of section 2.4
   * - ``inv_tcam_upd``
     - default
     - 2
     - met every check (table above)
   * - ``inv_edit_disp``
     - default
     - 1
     - stopped in clock tree synthesis, when hold repair reached the
       resizer's default cap after 2,059 buffers in front of its 12
       register-file tiles, which led to section 2.5
   * - ``inv_edit_disp``
     - default
     - 2
     - met every check (table above)
   * - ``inv_edit_line``
     - default
     - 1
     - stopped by the kernel for lack of memory in global routing, while
       it was paused to leave memory to the whole synthesis of
       ``inv_fce_nic``
   * - ``inv_edit_line``
     - default
     - 2
     - resumed from global routing and met every check (table above)
   * - ``inv_nic_route``
     - default
     - 1
     - stopped in the power grid step, because its core of 1.08 um was
       narrower than the M6 straps, which led to the minimum core size of
       section 2.4
   * - ``inv_nic_route``
     - default
     - 2
     - met every check (table above)
   * - ``inv_exact_issue``, ``inv_lookup_cmd``, ``inv_pipe_port``,
       ``inv_tcam_slice``
     - default
     - 1
     - met every check (table above)
   * - ``inv_lookup_action``
     - min
     - 1
     - stopped in the power grid step, because the grid could not reach
       the rows in a pin channel between two register-file tiles above an
       action RAM tile, which led to the row spacing of section 2.4
   * - ``inv_lookup_action``
     - min
     - 2
     - stopped in clock tree synthesis at the buffer cap of section 2.5.
       After the clock tree, 2,810 endpoints missed hold at BC by up to
       489.6 ps, and 14,180 hold buffers brought the worst to -64.0 ps,
       its best figure. The worst endpoints are registers loaded straight
       from input ports (``slot_q``, ``win_q``), and the action RAM takes
       its write data straight from ``cmd_action_i`` on every tile. The
       minimum input delay is counted from the ideal clock, while these
       pins are clocked behind the tree of a core 260 um wide, which
       points to the port budget of section 2.2 and not to the logic.
       The 489.6 ps miss was at WC; the worst at BC was 328.9 ps
   * - ``inv_lookup_action``
     - min
     - 3
     - trial RTL, not kept, that registered the RAM write data at the port.
       Hold buffers sit on the shared part of each input wire, so one chain
       served all the action tiles anyway, and the new register was clocked
       later than the tiles. The worst miss after the clock tree grew to
       -633.4 ps, and 14,471 buffers at the cap left -249.7 ps
   * - ``inv_lookup_action``
     - min
     - 4
     - trial RTL, not kept, that took the command action and the resolve
       winner (269 bits) on the falling edge. Hold closed after the clock
       tree with 6,516 buffers and no setup violation, and global routing
       then stopped with 531 overflowed edges at the east die edge, where
       the key, issue, action and result pins and their hold buffers meet
       a register-file tile of the delay line. The 296 key bits still need
       hold chains
   * - ``inv_lookup_action``
     - min
     - 5
     - the RTL of attempt 4 with global routing allowed to end with
       overflow, stopped for time in the repair after global routing.
       The falling-edge capture is not in the product, because its
       half-cycle paths have not been timed in the tops and because every
       run shares the cause, the port budget of section 2.2 counted from
       the ideal clock while a unit's tree is about 450 ps (BC) to 600 ps
       (WC). The customary fix is to count the port delays from the unit's
       propagated clock, which changes the SDC of every run (section 7)
   * - ``inv_edit_ofifo``, ``inv_tcam_match``
     - default, min for ``inv_tcam_match``
     - 1
     - stopped from outside the flow in detailed routing
   * - ``inv_edit_ofifo``, ``inv_tcam_match``
     - default, min for ``inv_tcam_match``
     - 2
     - resumed from global routing and met every check (table above). The
       RTL of both modules did not change between the attempts, and the
       run time and peak memory in the table are those of the steps kept
   * - ``inv_edit_excq``, ``inv_edit_rewrite``
     - default
     - 1
     - met every check (table above)

5.4.3 Detailed routing memory and time
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The detailed router works through the die in tiles of 7 by 7 global
routing cells of 0.57 um, about 4 um square, and its first pass routes
every tile. The first pass of the ``make -C syn pnr-one`` runs of section
5.4.1 is given below, with three threads. The die, nets and memory are
taken from ``5_2_route.log`` and the wire length and resource usage from
``5_1_grt.log``. The cell area excludes macros, and the memory is the
router's own figure at 10% and 20% of the pass.

.. list-table:: First pass of detailed routing
   :header-rows: 1

   * - Unit
     - Point
     - Die (um2)
     - Cell area (um2)
     - Nets
     - Global route wire (mm)
     - Routing resources used (%)
     - Processor time (min)
     - Memory at 10% (GB)
     - Memory at 20% (GB)
     - Peak of the step (GB)
   * - ``inv_exact_issue``
     - default
     - 457
     - 107
     - 1,816
     - 6.3
     - 11.9
     - 1.0
     - 0.60
     - 0.57
     - 1.3
   * - ``inv_edit_ofifo``
     - default
     - 35,075
     - 1,912
     - 17,458
     - 308.8
     - 11.6
     - 67.9
     - 4.30
     - 7.05
     - 11.0, stopped
   * - ``inv_lookup_action``
     - min
     - 69,834
     - 1,934
     - 15,951
     - 401.1
     - 8.5
     - not finished
     - 6.19
     - 9.61
     - 12.2, stopped

Between 10% and 20% of the pass the memory of ``inv_edit_ofifo`` grew by
2.8 GB and that of ``inv_lookup_action`` by 3.4 GB, while the router ran
the same three threads. The memory is therefore held for the part of the
die already routed and not for the threads in use. The two large units
have about nine times the nets of ``inv_exact_issue`` but about 50 and 65
times its wire, because their cells take 5% and 3% of the die and their
nets run 18 um and 26 um on average, against 3.5 um. Their global routing
used about a tenth of the routing resources with no overflow, so routing
demand did not set their dies. In its fourth attempt ``inv_lookup_action``
had the same die (69,834 um2) and 399.6 mm of global route wire at 8.5% of
the resources. With six threads and no second layout on the machine, its
first pass took 7 minutes (40 minutes of processor time) and peaked at
14.1 GB, and the whole detailed routing took four passes. ``inv_age`` at the default point showed the
same with 7.6 GB over 410 um2 of cells (section 5.4.2). The violations left
after the first pass, 0.10 per net in ``inv_exact_issue`` and 0.18 per net
in ``inv_edit_ofifo``, are of the same order in both. The core sizing of
section 2.4 follows from this.

5.5 Parts at the maximum point
------------------------------

Every part whose logic grows with the bank count, the entries per bank or
the ternary entries is synthesized at the maximum point by ``make -C syn
synth-max``, which runs the list ``MAX_RUNS`` of ``syn/Makefile`` side by
side, each with ``NUM_CORES=2``. Each run is a part of section 4.1 that a
layout run also takes, so its inputs and outputs carry the port budgets of
section 2.2. These are the exact path (``inv_exact_issue``,
``inv_profile``, ``inv_exact``), the command sequencer, the kick search and
its full flags, the slot pipeline, the ternary slices, match, priority
tree and updater, the resolver, the action unit, the statistics and age
units and the control unit. ``inv_ctrl`` changes only in constants (the
CONFIG register value and the rule bound of a statistics read), and it is
run with the others. The other units declare no size parameter and are the
same at every point.

The run was made on the RTL before the two fixes below, with the machine
free of layouts for its first 23 minutes. The synthesis and timing report
of ``inv_tcam_match`` then ran on for another hour beside two layouts, and
``inv_tcam_prio`` for 7 minutes. Unit simulations and single-part
other syntheses ran on two of the eight cores throughout. The run
time is the wall time from the start of the run to each part's timing
report. The peak memory is the largest resident size of the part's Yosys
steps in the flow's logs, which do not measure the timing report.
GNU time (``time -v``) over the whole run gave 2.8 GB as the largest
resident size of any process and 82.7 minutes in all. The results are given
below.

.. list-table:: Synthesis of the parts at the maximum point, slow corner
   :header-rows: 1

   * - Part
     - Cells
     - Macros
     - Worst setup slack (ps)
     - Run time (min)
     - Peak memory (GB)
   * - ``inv_exact_issue``
     - 574
     - 0
     - +713.7
     - 1
     - 0.30
   * - ``inv_profile``
     - 8,006
     - 0
     - +1,273.3
     - 1
     - 0.32
   * - ``inv_exact``
     - 50,367
     - 80
     - +950.4
     - 2
     - 0.44
   * - ``inv_cuckoo_seq``
     - 24,213
     - 0
     - +600.3
     - 2
     - 0.36
   * - ``inv_cuckoo_search``
     - 31,801
     - 0
     - +826.8
     - 2
     - 0.37
   * - ``inv_cuckoo_fill``
     - 234,146
     - 0
     - +122.3
     - 11
     - 0.88
   * - ``inv_cuckoo_slots``
     - 44,152
     - 0
     - +575.1
     - 6
     - 0.45
   * - ``inv_tcam_slice``
     - 37,728
     - 64
     - -1,085.5
     - 1
     - 0.39
   * - ``inv_tcam_match``
     - 497,703
     - 0
     - +258.5
     - 83
     - 1.80
   * - ``inv_tcam_prio``
     - 236,226
     - 0
     - +655.8
     - 30
     - 1.77
   * - ``inv_tcam_upd``
     - 2,533
     - 0
     - +781.8
     - 1
     - 0.31
   * - ``inv_resolve``
     - 1,772
     - 0
     - +1,047.0
     - 1
     - 0.30
   * - ``inv_lookup_action``
     - 265,997
     - 527
     - -6,813.8
     - 7
     - 1.14
   * - ``inv_stats``
     - 50,719
     - 520
     - +737.3
     - 2
     - 0.44
   * - ``inv_age``
     - 8,147
     - 65
     - +403.3
     - 1
     - 0.32
   * - ``inv_ctrl``
     - 37,940
     - 20
     - +262.1
     - 2
     - 0.39

Two parts missed 450 MHz, both on unbuffered nets from an input port to
many macro pins. The write data of the action RAM went straight from
``cmd_action_i`` to the 520 tile rows, and each half of a ternary slice
formed its tile enable in the same cycle from the search inputs (section
5.2). Both were fixed in the RTL and synthesized again at the maximum point
by ``make -C syn synth-one``, one at a time beside the layouts. Their run
time and peak memory are those of their Yosys steps alone. The results are
given below.

.. list-table:: The two fixed parts at the maximum point, slow corner
   :header-rows: 1

   * - Part
     - Cells
     - Macros
     - Worst setup slack (ps)
     - Run time (min)
     - Peak memory (GB)
   * - ``inv_tcam_slice``
     - 35,671
     - 64
     - +453.6
     - 1
     - 0.39
   * - ``inv_lookup_action``
     - 286,588
     - 527
     - +1,210.7
     - 5
     - 1.21

Every part of the maximum point now meets 450 MHz at synthesis. The
smallest slack is that of the full flags of the kick search
(``inv_cuckoo_fill``, +122.3 ps), whose 32,768 flags hold one bit per
bucket in flops with eight read ports.

5.6 Parse step
--------------

The parse step of the programmable parser, ``inv_parse_step``, was
synthesized alone at the default point with its input registers in place
(``REGISTER_INPUTS`` = 1), so every timed path runs from one stage
register to the next (``make -C syn synth-one
RUN=inv_parse_step:inv_fce_nic.f:default``). It was built before the rest
of the parser, because its loop decides the stage and table sizes.

Each transition entry carries the entry of the state that it selects, so
the step never reads the state table. The worst path starts at the header
offset of the cursor, adds the lookahead offset, selects one of the 96
window words, and passes through the 37-bit ternary compare of every
transition and the lowest-index select into the next cursor. The next
offset comes from the current state's length rule alongside the match and
is not on that path. The table below gives the three structures measured.
Cells include the input and output registers, and slack is taken at the
slow corner before placement.

.. list-table:: Parse step synthesis at the slow corner
   :header-rows: 1

   * - Structure
     - Transitions
     - Cells
     - Flops
     - Worst setup slack (ps)
   * - State table read in the step
     - 64
     - 30,733
     - 10,271
     - +447.8
   * - Next state folded into the transition
     - 64
     - 26,163
     - 9,215
     - +677.4
   * - Next state folded into the transition
     - 128
     - 45,412
     - 16,767
     - +570.6

The folded structure with 32 states and 64 transitions is kept. It is 230
ps faster than the state table read and about 3,500 cells smaller a step.
A graph of 128 transitions would also meet the clock, but each of the
twenty steps of the two ports would grow by about 11,700 cells. Only the
folded structure with 64 transitions is in the RTL. The other two were
synthesized from edits that were not kept.

5.7 Synthesis with the 512-bit key
----------------------------------

The units that hold or carry the key were synthesized again on the RTL
with the 512-bit key, each alone at 450 MHz at the slow corner by ``make
-C syn synth-one RUN=<unit>:inv_fce_nic.f:<point>``. Every one meets the
clock, and no stage was added, so LOOKUP_LATENCY stays at 20 cycles (and
PASS_LATENCY was 43 until the parser of section 5.8). Two units missed on the first run and were fixed in
the RTL. ``inv_exact`` at the minimum point, whose half table is one row
of 35 tiles, drove the request and write enable of every tile from an
unbuffered net (-388.1 ps), and now registers them one stage ahead.
``inv_ctrl`` drove the read enable of the 31 tiles of its command FIFO
from the ``tables_ready_i`` port through the pop (-176.4 ps), and now pops
from a register one cycle after a command is taken. The table below gives
the figures with those of release 1.0 from section 5.1. Cell counts
exclude macros.

.. list-table:: Units with the 512-bit key at the slow corner
   :header-rows: 1

   * - Unit
     - Point
     - Cells
     - Macros
     - Worst setup slack (ps)
     - Release 1.0 cells, macros, slack (ps)
   * - ``inv_exact_path``
     - default
     - 477,270
     - 288
     - +939.5
     - 233,989, 164, +817.0
   * - ``inv_cuckoo``
     - default
     - 196,471
     - 0
     - +568.8
     - 79,970, 4, +618.1
   * - ``inv_exact``
     - min
     - 34,395
     - 70
     - +854.8
     - 19,509, 38, +440.6
   * - ``inv_tcam_path``
     - default
     - 821,078
     - 1,024
     - +1,194.2
     - 499,052, 512, +1,194.4
   * - ``inv_tcam_path``
     - min
     - 108,666
     - 128
     - +1,239.3
     - 66,373, 64, not recorded
   * - ``inv_ctrl``
     - default
     - 45,863
     - 31
     - +424.6
     - 38,583, 20, +351.8
   * - ``inv_excp``
     - default
     - 63,195
     - 26
     - +468.6
     - 40,408, 26, not recorded here
   * - ``inv_edit_excq``
     - default
     - 22,743
     - 0
     - +1,069.9
     - not recorded here

In ``inv_exact_path`` the worst path runs from the command input to the
profile seed, and the worst path between registers, from the sequencer's
bank to the search's path length, has +1,214.7 ps. The CRC, the stash
compare, the way compare and the search rehash end with +1,666, +1,886,
+1,632 and +1,255 ps. The CRC is built as two parts of about 144 and 128
inputs a bit in one stage and combined in the next. The ternary unit ANDs
its 64 slice vectors in groups of 8 in the stage after the RAM and the 8
group results in front of the priority tree. Its worst path between
registers enters the first stage of the priority tree with +1,206.6 ps.

The key grows the memories below. An exact entry grows from 291 to 547
bits and a bucket row from 1,164 to 2,188 bits, and every ternary slice
half keeps its 128 rows while the slice count doubles. The maximum-point
figures are worked out from the tiling, not synthesized.

.. list-table:: Memory growth with the 512-bit key
   :header-rows: 1

   * - Memory
     - Release 1.0
     - 512-bit key
   * - exact half table tiles, min, default, max
     - 19, 20, 40
     - 35, 36, 72
   * - exact tables of all banks, default
     - 160 tiles, 446,880 um2
     - 288 tiles, 804,384 um2
   * - ternary slice halves, min, default, max
     - 64, 512, 2,048 tiles
     - 128, 1,024, 4,096 tiles
   * - ternary arrays, default
     - 184,910 um2
     - 369,820 um2
   * - ternary arrays at 4-bit slices
     - 524,288 flop bits
     - 1,048,576 flop bits
   * - command FIFO, one entry
     - 900 bits, 20 tiles
     - 1,418 bits, 31 tiles, 9 entries
   * - exception record buffer, per port
     - 8 records of 3 beats
     - 8 keys and 8 metadata words in flops, 18 frame beats in RAM

``inv_exact_path`` took 13 to 14 minutes and 2.5 GB to synthesize, and
``inv_tcam_path`` 14 minutes and 2.9 GB. ``inv_excp`` has grown past the
40,000 cells under which a unit is laid out whole, and ``inv_cuckoo``,
and likely its parts, has grown as well, so the layout scope of section 4
must be revisited before the release 2.0 layouts.

5.8 Parser, graph store and editor
----------------------------------

The programmable parser replaces the fixed parser inside each
``inv_ingress``. Each of its ten stages holds one ``inv_parse_step`` and
the frame's 192-byte window. Beats 1 and 2 are merged into the window
from the rx input register while the frame passes stages 2 to 4 and 3 to
6, and bytes past ``tkeep`` are cleared. Each stage selects the tables of
the frame's graph copy (a 2:1 multiplexer) and carries out an L2 step or a
graph step. The step keeps the structure of section 5.6 and adds the L2
kind (two tag compares against the four TPID values on the words that the
lookahead select already reads), the IPv4 and IPv6 version checks and the
header end. A header whose end is not yet known to lie within the frame is
held as pending and is committed or dropped once the length is known, at
the latest at the extraction. The stages keep the offsets of the headers
that the key needs, so the key is extracted in a single cycle at t + 11
and leaves at t + 12 (INGRESS_KEY_LAT = 12). With LOOKUP_LATENCY at 20 the
result deadline moves by five cycles, the editor's delay line grows from
32 to 64 beats, and PASS_LATENCY is 48 cycles.

``inv_parse_graph`` holds the two copies of the graph in flops, because
every stage of both ports reads all 64 transitions in the same cycle. The
host's writes keep the folded next-state entry of every transition right
(section 5.6): a write of a transition's next state loads the entry of
that state, and a write of a state entry updates every transition that
names it. At a commit the copy index flips at the edge that raises the
write response, and the old copy is loaded from the new one when both
ports show no frame of the old copy.

The editor takes the header kinds and offsets of each frame from the
parse summary that rides in the meta field of its result, and no longer
parses the first beat. The old values of the DSCP, the IPv4 addresses and
the L4 ports for the checksum updates come from the key, so the IPv4
header checksum can be updated in beat 0 while the addresses lie in beat
1 without a wait cycle.

The units were synthesized alone at 450 MHz at the slow corner by ``make
-C syn synth-one RUN=<unit>:inv_fce_nic.f:default``, with the results
below. Cell counts exclude macros.

.. list-table:: Parser, graph store and editor at the slow corner
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Worst setup slack (ps)
   * - ``inv_parse_step`` with the L2 step, input registers in place
     - 34,837
     - 0
     - +374.6
   * - ``inv_parse_graph``
     - 114,619
     - 0
     - +296.1
   * - ``inv_edit_rewrite``
     - 23,581
     - 0
     - +611.1
   * - ``inv_edit_disp``
     - 9,287
     - 18
     - +483.7
   * - ``inv_ingress`` with the ten stages
     - not finished
     - n/a
     - not known

The step's worst path now runs from the cursor offset through the L2 type
word select and the TPID compare, against the window word select and the
ternary match before the L2 step was added (+677.4 ps, section 5.6). An
earlier version of the step with the L2 step, which checked a header's end
against the frame before the window, gave +252.4 ps to +409.3 ps on
successive revisions. The worst path of
``inv_parse_graph`` is the combinational register read from the held read
address to the read data, with a third of the period allowed at each port.
Its 16,266 flops are the two graph copies and the state table. The
synthesis of ``inv_ingress`` was stopped after 65 minutes in technology
mapping, so the step inside the stages, behind the copy and window
multiplexers, is not timed yet (known issues).

5.9 Layouts on the release 2.0 RTL
----------------------------------

The runs below were laid out again on the RTL with the 512-bit key, one
after the other on a copy of the repository, with ``NUM_CORES=2`` beside
simulations, by ``make -C syn pnr-one RUN=<run>``. Their RTL is unchanged
by the parser work. The rows are those of ``syn/report_table.py final
--minutes``, with the columns of section 5.4.1 up to the run time, and
each run signed off at both corners. The run of ``inv_lookup_action`` at
the minimum point was stopped in placement to free memory for the
simulations and is not counted as an attempt. The other runs of ``make
pnr`` were laid out on this RTL only under the composed budgets (section
5.10).

.. list-table:: Layout results at 450 MHz on the release 2.0 RTL
   :header-rows: 1

   * - Unit
     - Point
     - Cells
     - Macros
     - Hold buffers
     - WC clock min (ps)
     - WC clock max (ps)
     - BC clock min (ps)
     - BC clock max (ps)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Unrouted nets
     - DRC
     - Run time (min)
   * - ``inv_resolve``
     - default
     - 1,322
     - 0
     - 0
     - 106.6
     - 125.2
     - 49.7
     - 58.3
     - +870.9
     - +59.6
     - +1,243.4
     - +27.6
     - 0
     - 0
     - 4
   * - ``inv_exact_issue``
     - default
     - 2,584
     - 0
     - 0
     - 0.2
     - 0.3
     - 0.2
     - 0.3
     - +364.7
     - +116.1
     - +674.6
     - +81.5
     - 0
     - 0
     - 4
   * - ``inv_tcam_upd``
     - default
     - 6,382
     - 0
     - 0
     - 142.9
     - 170.7
     - 79.6
     - 99.6
     - +682.4
     - +81.4
     - +787.7
     - +36.1
     - 0
     - 0
     - 18
   * - ``inv_cuckoo_fill``
     - min
     - 5,832
     - 0
     - 0
     - 114.8
     - 132.4
     - 62.5
     - 75.3
     - +176.5
     - +82.2
     - +525.5
     - +37.7
     - 0
     - 0
     - 15
   * - ``inv_tcam_prio``
     - min
     - 8,696
     - 0
     - 0
     - 107.7
     - 126.8
     - 57.6
     - 70.8
     - +472.8
     - +62.5
     - +1,057.7
     - +30.6
     - 0
     - 0
     - 14
   * - ``inv_profile``
     - default
     - 13,479
     - 0
     - 0
     - 156.3
     - 183.6
     - 86.9
     - 106.4
     - +752.5
     - +82.2
     - +1,171.7
     - +36.0
     - 0
     - 0
     - 25


6. Gate-level simulation
========================

6.1 Tops
--------

The gate-level check of a release is made on both tops at the minimum
point by ``make -C syn gls-top``, which ``make pnr`` runs once after its
layouts. It synthesizes both tops and then runs two targets:

- ``gls-top-reset`` runs ``syn/gls/tb_gls_fce_nic.sv`` and
  ``syn/gls/tb_gls_fce_lookup.sv`` on each synthesized netlist in Icarus,
  with the platform's RVT cell models and the macro models of
  ``syn/models/``, with no timing and every flop and macro word unknown.
  ``rst_ni`` is held low for four cycles with every input idle, and every
  control output (the valid and ready signals of every stream and of
  AXI4-Lite, and ``irq_o``) must be known in each of those cycles and in
  the 200 idle cycles after reset. The identification register is then
  read over AXI4-Lite and compared. These two testbenches have been run on
  the netlists only.
- ``gls-top-smoke`` flattens the ``inv_fce_nic`` netlist to the Liberty
  functions of its cells with Yosys (``syn/gls/gate_sim.tcl``), keeps the
  macros as black boxes filled by ``syn/models/``, and runs the top-level
  ``smoke`` test in Verilator. The file list ``syn/gls/fce_nic_gate.f``
  takes the testbench of ``dv/tb/fce_nic``, and the shell
  ``syn/gls/inv_fce_nic.sv`` stands in for the RTL top under its own name.
  The build defines ``INV_GATE_NETLIST``, which leaves out the counter
  preloads by hierarchical name of the wrap tests, because a netlist has
  no RTL hierarchy. A wrap test run on the netlist therefore fails, and
  ``smoke`` uses no preload.

The results are given below.

.. list-table:: Gate-level runs of the tops, minimum point
   :header-rows: 1

   * - Netlist
     - Test
     - Result
   * - ``inv_fce_lookup`` synthesized
     - reset from unknown state, ID read (Icarus)
     - passed, 217 checks
   * - ``inv_fce_nic`` synthesized
     - reset from unknown state, ID read (Icarus)
     - passed, 217 checks
   * - ``inv_fce_nic`` synthesized, flattened
     - top-level ``smoke`` test (Verilator)
     - passed, 1,772 checks

The table gives the runs on the release RTL and its netlists of section
5.3, which read the ID value 0x494E5610 of release 1.0. The first start of
``make -C syn gls-top`` synthesized both tops and passed both reset runs
in 27 minutes, and its smoke run failed to build, because the counter
preloads by hierarchical name, added to the nic testbench for the wrap
tests, have no target in a netlist. With those preloads left out of the
gate-level build (above), the target was run again and passed in 19
minutes, with its synthesis already up to date, at a peak of 6.2 GB. The
smoke test on the netlist gave 1,772 checks, the count of the same test on
the RTL at the minimum point, and simulated 13 us in 22 s. On the RTL before the shared
bucket functions of the cuckoo package, the ternary slice enables, the
grouped action RAM write data and the ID change the same runs passed with
217, 217 and 1,520 checks, and before the logic of the tops moved into
``inv_nic_route`` and ``inv_pipe_port`` with 217, 217 and 1,513 checks. In
an earlier run of the same steps the reset runs took 5 min 17 s for
``inv_fce_nic`` and 2 min 10 s for ``inv_fce_lookup``, and the smoke run
27 minutes: 6 minutes to flatten the netlist (6.4 GB), 9 minutes for
Verilator to convert it (5.9 GB), 9 minutes to compile the C++ at -O0 and
40 s to simulate. Its frame counts, cycle stamps and checks are those of
the same test on the RTL. The RTL assertions are not part of a netlist, so
only the testbench's own checks apply. The reset check was shown to fail
on a copy of the lookup netlist whose ``irq_o`` flop had lost its reset and
held its own output (213 errors). It cannot catch a control flop without
reset whose input is known one cycle after reset starts.

``gls-top-reset`` and ``gls-top-smoke`` run one after the other, because
each takes about 6 GB on the nic netlist. Verilator runs without
``--build`` and has exited before the C++ compile starts
(``GLS_SMOKE_JOBS`` and ``GLS_SMOKE_OPT`` in ``syn/Makefile``).

6.2 Routed units
----------------

The tops are checked on their synthesized netlists, so clock tree
synthesis, resizing and hold buffering are not part of them. Two units
therefore also run a testbench of their own on the routed netlist of
their layout (``6_final.v``), by ``make -C syn gls``, which ``make pnr``
runs after ``gls-top``. ``inv_ingress`` is the widest datapath without
macros, and the 72 counter tiles of ``inv_stats`` at the minimum point all
sit behind hold buffers.
No other unit has a gate-level testbench, because its synthesized logic
is already run inside the tops.

The testbenches in ``syn/gls/`` start from the same unknown state. Reset is
held for four cycles with all inputs idle, and every control output
(valid, ready, full, retire and counter pulses) must be known from the end
of reset onward. A short unit test follows, with expected values written
from the interface specification. Each testbench also passes on the RTL in
Verilator. The results are given below.

.. list-table:: Gate-level runs of routed units
   :header-rows: 1

   * - Netlist
     - Test
     - Result
   * - ``inv_ingress`` routed
     - resync frame, UDP frame, tagged two-beat TCP frame, runt
     - passed, 43 checks
   * - ``inv_stats`` synthesized, min point
     - clear, hits from both sources, read, scan, read and clear
     - passed, 72 checks
   * - ``inv_stats`` routed, min point
     - same
     - passed, 72 checks

The ``inv_ingress`` row was measured by ``make -C syn gls
GLS_RUNS=inv_ingress:inv_fce_nic.f:default`` on its layout with the port
references, taken again from synthesis on the current RTL by ``make -C syn
pnr-one``. That layout gave the cell count and slacks of its row in
section 5.4.1 again (11,337 cells, no hold buffer, WC setup +922.0 ps, BC
hold +39.2 ps), in 47 minutes with a peak of 5.0 GB. The same testbench had passed on its earlier
layout with the port delays from the ideal clock edge (section 5.4.2) and
on its synthesized netlist. ``GLS_NETLIST=1_2_yosys.v`` runs the
synthesized netlist instead, which is how the synthesized ``inv_stats`` row
was measured on the current RTL and RAM tiler, from the synthesis of its
layout run. The routed ``inv_stats`` row was measured by ``make -C syn
gls-one RUN=inv_stats:inv_fce_nic.f:min`` on the signed-off layout of its
third attempt, with its 997 hold buffers.

7. Known issues
===============

The open items of synthesis, layout and gate-level simulation are kept
with every other open item of the block in the known-issues list (Known
issues, section 2).

5.10 Layouts under the composed port budgets
--------------------------------------------

The runs below were laid out under the port budgets of section 2.2 by
``make -C syn pnr-one RUN=<run>`` with ``NUM_CORES=4`` on a copy of the
repository, two at a time beside simulations, each on the RTL and the
connection rows in force when it ran. The rows are those of
``syn/report_table.py final --minutes``.

.. list-table:: Layout results at 450 MHz under the composed port budgets
   :header-rows: 1

   * - Unit
     - Point
     - Cells
     - Macros
     - Hold buffers
     - WC clock min (ps)
     - WC clock max (ps)
     - BC clock min (ps)
     - BC clock max (ps)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Unrouted nets
     - DRC
     - Run time (min)
   * - ``inv_age``
     - min
     - 2,796
     - 9
     - 78
     - 133.0
     - 178.5
     - 90.8
     - 127.2
     - +111.3
     - +39.6
     - +346.8
     - +20.6
     - 0
     - 0
     - 12
   * - ``inv_ctrl``
     - default
     - 54,445
     - 31
     - 2,134
     - 258.1
     - 336.6
     - 153.5
     - 204.8
     - -79.6
     - +28.5
     - +151.1
     - +16.1
     - 0
     - 0
     - 80
   * - ``inv_cuckoo_fill``
     - min
     - 5,872
     - 0
     - 0
     - 114.0
     - 133.2
     - 62.1
     - 75.9
     - +25.8
     - +47.7
     - +356.6
     - +37.7
     - 0
     - 0
     - 17
   * - ``inv_cuckoo_search``
     - default
     - 32,417
     - 0
     - 177
     - 194.3
     - 226.6
     - 112.6
     - 135.8
     - -43.4
     - +58.9
     - +193.4
     - +29.5
     - 0
     - 0
     - 105
   * - ``inv_edit_disp``
     - default
     - 12,598
     - 18
     - 1,361
     - 189.2
     - 237.6
     - 111.2
     - 142.7
     - +5.3
     - +47.1
     - +96.6
     - +20.4
     - 0
     - 0
     - 26
   * - ``inv_edit_excq``
     - default
     - 23,663
     - 0
     - 6
     - 171.5
     - 199.8
     - 100.1
     - 121.7
     - +32.2
     - +63.0
     - +285.6
     - +23.3
     - 0
     - 0
     - 31
   * - ``inv_edit_line``
     - default
     - 16,763
     - 9
     - 530
     - 198.4
     - 238.7
     - 116.0
     - 146.0
     - +17.8
     - +31.2
     - +353.8
     - +14.5
     - 0
     - 0
     - 26
   * - ``inv_edit_ofifo``
     - default
     - 18,107
     - 36
     - 3,703
     - 234.4
     - 313.3
     - 141.5
     - 198.4
     - +8.8
     - +45.8
     - +363.0
     - +21.7
     - 0
     - 0
     - 40
   * - ``inv_edit_shift``
     - default
     - 47,743
     - 0
     - 1,562
     - 219.1
     - 255.1
     - 131.1
     - 156.4
     - -17.0
     - +68.2
     - +244.6
     - +18.0
     - 0
     - 0
     - 99
   * - ``inv_exact_issue``
     - default
     - 2,597
     - 0
     - 2
     - 0.3
     - 0.3
     - 0.3
     - 0.3
     - +33.4
     - +62.3
     - +131.1
     - +29.0
     - 0
     - 0
     - 10
   * - ``inv_excp``
     - default
     - 68,687
     - 26
     - 2,524
     - 300.1
     - 365.9
     - 173.2
     - 219.2
     - -66.4
     - +41.3
     - +316.2
     - +12.5
     - 0
     - 0
     - 105
   * - ``inv_key_arb``
     - default
     - 13,220
     - 0
     - 1,054
     - 156.6
     - 181.7
     - 87.5
     - 104.3
     - +192.0
     - +52.7
     - +546.1
     - +19.8
     - 0
     - 0
     - 25
   * - ``inv_lookup_cmd``
     - default
     - 12,812
     - 0
     - 3,713
     - 162.2
     - 204.4
     - 94.2
     - 124.3
     - +2.7
     - +51.3
     - +83.5
     - +19.3
     - 0
     - 0
     - 18
   * - ``inv_nic_route``
     - default
     - 17
     - 0
     - 2
     - 0.0
     - 0.0
     - 0.0
     - 0.0
     - +79.9
     - +55.6
     - +136.8
     - +27.4
     - 0
     - 0
     - 2
   * - ``inv_pipe_port``
     - default
     - 8,421
     - 0
     - 620
     - 126.7
     - 152.7
     - 69.3
     - 87.0
     - +28.6
     - +40.3
     - +109.2
     - +21.5
     - 0
     - 0
     - 18
   * - ``inv_profile``
     - default
     - 17,602
     - 0
     - 4,112
     - 153.6
     - 185.7
     - 86.8
     - 108.9
     - +76.9
     - +46.3
     - +443.6
     - +14.7
     - 0
     - 0
     - 29
   * - ``inv_resolve``
     - default
     - 1,393
     - 0
     - 70
     - 109.7
     - 127.7
     - 51.6
     - 61.0
     - +418.3
     - +55.5
     - +768.7
     - +25.3
     - 0
     - 0
     - 3
   * - ``inv_stats``
     - min
     - 20,690
     - 72
     - 1,913
     - 297.7
     - 420.7
     - 172.0
     - 282.8
     - +197.9
     - +58.6
     - +380.4
     - +11.0
     - 0
     - 0
     - 36
   * - ``inv_tcam_match``
     - min
     - 27,550
     - 0
     - 3,770
     - 166.9
     - 210.6
     - 94.6
     - 124.2
     - -13.4
     - +24.1
     - +258.1
     - +18.4
     - 0
     - 0
     - 66
   * - ``inv_tcam_prio``
     - min
     - 8,776
     - 0
     - 48
     - 107.6
     - 125.4
     - 58.0
     - 71.1
     - +42.5
     - +41.9
     - +598.3
     - +24.8
     - 0
     - 0
     - 9
   * - ``inv_tcam_slice``
     - default
     - 10,348
     - 16
     - 73
     - 182.7
     - 252.2
     - 109.4
     - 164.2
     - +171.5
     - +63.9
     - +313.1
     - +20.1
     - 0
     - 0
     - 17
   * - ``inv_tcam_upd``
     - default
     - 8,426
     - 0
     - 2,038
     - 144.0
     - 170.9
     - 79.6
     - 98.8
     - +54.8
     - +53.1
     - +177.8
     - +18.4
     - 0
     - 0
     - 10

Every run in the table signed off at both corners except ``inv_ctrl``,
``inv_cuckoo_search``, ``inv_edit_shift`` and ``inv_excp`` in their first
attempts and ``inv_tcam_match`` at the minimum point, whose second attempt
is shown.

Each attempt that missed, and the change made for the next one, is
listed below.

.. list-table:: Attempts that missed under the composed port budgets
   :header-rows: 1

   * - Run
     - Attempt
     - Miss
     - Change
   * - ``inv_exact_issue``
     - 1
     - WC setup -9.8 ps, ``key_valid_i`` through the 512-bit key select to
       ``profile_key_o`` (6 levels)
     - issued key to ``inv_profile``, whose ``key_i`` goes straight to
       flops, from 1,200 to 1,300 ps
   * - ``inv_edit_ofifo``
     - 1
     - WC setup -148.0 ps, ``reserve_valid_i`` into the free count (15
       levels), with the reservation at 1,611 ps through the disposition
     - the reservation is registered and taken off the count one cycle
       later, and ``free_o`` subtracts the registered reservation, so it
       shows the same value in every cycle as before
   * - ``inv_lookup_cmd``
     - 1
     - WC setup -5.4 ps, ``tcam_rule_op_i`` to ``rule_op_o`` (4 levels)
     - rule operation to ``inv_ctrl`` from 700 to 730 ps
   * - ``inv_tcam_match``, minimum point
     - 1
     - WC setup -6.0 ps, ``op_retire_slot_i`` to ``retire_rule_o`` (11
       levels)
     - slot and retire rules to ``inv_tcam_upd``, which go through one
       multiplexer to flops, from 1,250 to 1,290 ps, and ``inv_tcam_upd``
       laid out again under them with the same figures
   * - ``inv_tcam_match``, minimum point
     - 2
     - WC setup -13.4 ps, ``op_slot_i`` to ``slot_rule_o`` (10 levels), with
       3,770 hold buffers against 3,543
     - none, listed as a miss after two attempts with its best figure of
       -6.0 ps (known issues)
   * - ``inv_stats``, minimum point
     - 1
     - WC setup -120.9 ps, ``host_valid_i`` through one AND gate to
       ``scan_ready_o`` (12 cells, 6 of them hold buffers), with 134.5 ps
       between its latest and earliest clock pins at WC
     - a scan offered beside a host op is held for one cycle and goes
       first, so that both readys come from flops, and the scan ready
       takes the default arrival time
   * - ``inv_lookup_action``, minimum point
     - 1
     - global routing ended with 31 overflowed edges, all at the east die
       edge beside the action and delay-line macros, after 9,445 hold
       buffers for 2,035 endpoints
     - the pin rule and clock tree settings of section 2.4 and the setup
       guard of the hold repair (section 2.5)
   * - ``inv_lookup_action``, minimum point
     - 2
     - global routing without overflow (11.1% of the resources), then WC
       setup -109.1 ps after the repair on global routes, at the key
       registers behind ``key_i`` (1,273 endpoints), with the WC clock
       spread at 154.7 ps. The hold repair after it stopped with RSZ-3009
       on a register that had been a port reference in the clock tree step
     - none, listed as a miss after two attempts (known issues). The
       release of old references (section 2.5) removes this stop in later
       runs
   * - ``inv_exact``, minimum point
     - 1
     - after the clock tree, WC setup -18.1 ps and hold unrepaired at
       -108.6 ps at BC with 23,606 hold buffers, at the buffer cap, and the
       detailed placement of the clock tree step could not place them
       (DPL-0036). The clock reached a twentieth of the registers 80 ps to
       200 ps after the rest (BC spread 265.4 ps)
     - the clock tree settings of section 2.4 and the setup guard of the
       hold repair (section 2.5)
   * - ``inv_exact``, minimum point
     - 2
     - after the clock tree, WC setup +2.9 ps and BC hold -21.1 ps (7,902
       endpoints before repair), with 12,950 hold buffers that the detailed
       placement could again not place (DPL-0036)
     - none, listed as a miss after two attempts (known issues)
   * - ``inv_cuckoo_slots``
     - 1
     - its 24,899 pins, twice those of release 1.0, set a core of 263 um
       at 7.1%. Global placement ended after 79 minutes without reaching
       its routability target, and the power report of the flow's metrics
       had not finished after 40 minutes in the resizer step. Continued
       from global placement with those reports skipped, it missed WC
       setup by 37.9 ps after the clock tree at ``acc_write_a_o`` (29
       endpoints), with 15,765 hold buffers, and its global routing was
       stopped for memory
     - none for time, listed as a miss (known issues)
   * - ``inv_ctrl``
     - 1
     - on the registered rule operation, after global routing WC setup
       +13.9 ps and hold met with 2,134 hold buffers in all, but after
       detailed routing WC setup -79.6 ps in recovery from ``rst_ni`` to
       the command staging and counter flops (10 levels), -48.4 ps from
       ``tables_ready_i`` to the write enable of the completion FIFO flops
       (10 levels, 147 endpoints) and -38.0 ps at ``graph_wr_data_o``,
       whose early row of 550 ps the flops behind it do not meet
     - none for time, listed as a miss (known issues). The mends belong in
       the RTL and the rows: no reset on the wide staging and data flops,
       ``tables_ready_i`` registered before the sequencer, and a later row
       for the graph write data
   * - ``inv_cuckoo_search``
     - 1
     - after global routing WC setup +2.6 ps, after detailed routing
       -43.4 ps from ``issue_pair_q`` through the pair select to
       ``read_row_a_o`` and ``read_row_b_o`` (15 levels) and -19.9 ps to
       ``read_want_o`` (11 levels), 13 endpoints
     - none for time, listed as a miss (known issues). The read rows want
       a register after the pair select
   * - ``inv_edit_shift``
     - 1
     - after global routing WC setup +0.2 ps, after detailed routing
       -17.0 ps in recovery from ``rst_ni`` to the output beat flops (8
       levels, 61 endpoints) and from ``frame_valid_i`` to the write enable
       of the frame FIFO flops (126 endpoints)
     - none for time, listed as a miss (known issues). The mends are those
       of ``inv_excp`` below
   * - ``inv_excp``
     - 1
     - routed with no DRC violation and hold met at both corners, but WC
       setup -66.4 ps from ``hdr_valid_i`` through the record decision to
       the write enable of the key FIFO flops (11 levels, 200 endpoints
       and more) and -37.4 ps in recovery from ``rst_ni`` to the output
       data flops (60 endpoints)
     - none for time, listed as a miss (known issues). The mends belong in
       the RTL: a key FIFO that writes its tail entry in every cycle and
       advances only on a push, and output data flops without reset

An output must hold its value until the hold budget has passed after the
latest clock pin, so every output flop clocked earlier needs that skew in
hold delay as well. In ``inv_lookup_action`` the pins were placed on all
four edges, and the clock tree that reached the flops beside them spread
from 316.7 ps to 492.3 ps at BC. About 75% of its hold buffers sit on
``result_o`` and ``issue_key_o``, and about 790 pins were placed on the
east edge facing the macros, where the overflow is. A trial on the
netlist of the first attempt, made before the pin rule of section 2.4
entered the flow and with the default clock tree, cut the BC clock spread
to 132.0 ps and the hold buffers after the clock tree to 6,771, and its
global routing finished without overflow. After the repair on global
routes it had 11,430 hold buffers and missed WC setup by 0.5 ps at
``result_valid_o``, so it was not laid out further and is not counted as
an attempt. The second attempt, with the pin rule, the clock tree settings
of section 2.4 and the setup guard of section 2.5, had 5,375 hold buffers
after the clock tree and met setup and hold there, but missed setup by
109.1 ps on the global routes.

Hold buffers grew with the hold budget, which now requires of each side
what neither side had covered: ``inv_edit_ofifo`` has 3,703 against 198
in section 5.4.1, and ``inv_tcam_upd`` 2,038 and ``inv_profile`` 4,112
against none in section 5.9.

The intake of ``inv_stats`` was written more simply after its layout. The
two versions were proved equivalent at RULE_IDS = 64 by ``equiv_make`` and
``equiv_induct`` in Yosys, which finds the planted scan fault of the
mutant table unproven, so the layout stands for the current RTL.

``inv_age`` was laid out while the scan ready of ``inv_stats`` had its own
arrival time of 1,500 ps. Its input now takes the default, which is
earlier, and its minimum delays are unchanged, so its sign-off holds.

Runs that the kernel stopped for lack of memory, or that were stopped to
free memory for another run or for simulations, are not counted as
attempts: ``inv_pipe_port``, ``inv_tcam_prio``, ``inv_lookup_cmd``,
``inv_tcam_match`` and ``inv_edit_excq`` once each and ``inv_edit_ofifo``
twice, each laid out again from synthesis. ``inv_ctrl`` was stopped twice
in detailed routing. The first run, on the rule operation as it passed
through the unit in one cycle, had missed WC setup by 21.5 ps at
``st_host_valid_o`` after global routing, which led to the register of
section 2.2. The second, on that register, was stopped by the kernel and
continued from its global routes as the attempt in the tables.

The other runs of ``make pnr`` are not yet laid out under these budgets:
``inv_edit_rewrite`` and ``inv_cuckoo_seq``, for time, and
``inv_ingress``. ``inv_cuckoo_seq`` was taken through the clock tree, where
it met setup and hold with 2,425 hold buffers, and stopped in global
routing.

``inv_ingress`` cannot be laid out whole on the release 2.0 RTL, and its
synthesis does not finish. Separate syntheses (``make -C syn synth-one``)
give the parser with its ten steps left as black boxes 250,890 cells,
about 182,000 of them in the copy selects of the stages, each step
25,748 cells without its input registers and the capture part 4,132
cells, so one port comes to about 512,000 cells. A stage with its step
and copy select is about 49,000 cells, past 40,000 as well. Its layout
needs the parser split into modules that are runs of their own (the
capture part, a parse stage, the copy select of a stage and the key
extraction) with connection rows between the stages, and
``inv_parse_graph`` (114,619 cells) needs a scope of its own. Neither is
done.

5.11 Ternary parts with 4-bit slices
------------------------------------

With 4-bit slices the key is cut into 128 slices of 16 values, so each
slice half holds 8 rows. At 512 entries a half is 4,096 bits and stays in
flops, about 1,048,576 flop bits for the whole array, and at 2,048 entries
it is 16,384 bits and is tiled on macros. The match part ANDs 128 slice
vectors instead of 64. ``make -C syn synth-slice4`` synthesizes the two
parts that take the slice width at both points, and ``make -C syn
report-one RUN=<run> STAGE=synth`` times them at the slow corner under the
port budgets of section 2.2. The priority tree and the updater take no
slice width, so their netlists at these points are those of the default
and maximum points (sections 5.5 and 5.9).

.. list-table:: Ternary parts at 4-bit slices, slow corner
   :header-rows: 1

   * - Part
     - Point
     - Cells
     - Macros
     - WC setup (ps)
   * - ``inv_tcam_slice``
     - slice4 (512 entries)
     - 47,201
     - 0
     - +273.3
   * - ``inv_tcam_slice``
     - max_slice4 (2,048 entries)
     - 37,653
     - 16
     - +246.1
   * - ``inv_tcam_match``
     - slice4 (512 entries)
     - 147,504
     - 0
     - not timed
   * - ``inv_tcam_match``
     - max_slice4 (2,048 entries)
     - 571,609
     - 0
     - not timed

The worst path of both slice runs is the column walk start, which arrives
late by its connection row. The timer spends most of its time on the
slice match inputs of ``inv_tcam_match``, 65,536 at 512 entries and
262,144 at 2,048, as a run with only those inputs constrained showed. The
timing reports of the two match runs were stopped twice each without a
result, at 512 entries after 105 and 70 minutes and at 2,048 entries after
67 and 21 minutes, the first attempt of each under the earlier port
budgets, so neither run is timed.
