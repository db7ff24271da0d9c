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

Every port is budgeted as if it met a flop of a neighbouring block on the
same clock tree. The delays below apply to every input except ``clk_i``
and to every output.

.. list-table:: Port delays
   :header-rows: 1

   * - Constraint
     - Value
     - Reason
   * - ``set_input_delay -max``
     - 667 ps (30%)
     - clock-to-output of the neighbour's flop and the wiring between blocks
   * - ``set_input_delay -min``
     - 111 ps (5%)
     - earliest change is the neighbour's fast-corner clock-to-output behind
       a clock tree like ours
   * - ``set_output_delay -max``
     - 667 ps (30%)
     - the neighbour's input logic, wiring and setup time
   * - ``set_output_delay -min``
     - 20 ps
     - the neighbour's hold time
   * - ``set_driving_cell``
     - ``BUFx2_ASAP7_75t_R``
     - a small buffer drives every input
   * - ``set_load``
     - 4 fF
     - about four cell inputs on every output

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

The core is sized for 40% utilization including the macros, and placement
density is 0.60. Macros are placed by ``syn/macro_place.tcl`` in rows from
the lower left corner of the core, with a halo of 2 um and a 10 um routing
channel at the pin edge of each macro.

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
   * - ``u_lookup.u_exact.u_cuckoo.u_search.u_level4``
     - flops / 64x25 / 64x25
     - 0
     - 4
     - 4
     - 0
     - 315
     - 315
   * - Total, ``inv_fce_nic``
     - 
     - 403
     - 1,132
     - 3,970
     - 136,619
     - 1,543,943
     - 5,991,757
   * - Total, ``inv_fce_lookup``
     - 
     - 257
     - 986
     - 3,824
     - 108,836
     - 1,516,160
     - 5,963,974

The placed area of the macros, with channels and halos, is 284,037 um2,
2,330,041 um2 and 8,927,231 um2 for ``inv_fce_nic`` at the three points.
The simulation model of every candidate macro is in ``syn/models/``, and
``syn/config.mk`` lists all twelve in ``MACROS``. The RAM and FIFO tests on
the macro tiles (``ram_asap7``, ``fifo_asap7``) build with all of them.

4. Layout scope
===============

Both variants are well past 40,000 cells at the default point, and the
ternary path alone (``inv_tcam_path``) has 66,373 cells at the minimum
point, so layout is done unit by unit. Each unit is laid out from its
variant's file list with the same configuration and constraint file as
the full-size synthesis. A unit whose size follows the parameters is laid
out at the minimum point, and the other units at the default point. Units
are taken smallest first, one at a time.

A run is named ``design:file_list:point`` in ``PNR_RUNS``, and ``make pnr``
takes the runs one after the other, for example

.. code-block:: text

   make -C syn pnr PNR_RUNS="inv_resolve:inv_fce_nic.f:default inv_age:inv_fce_nic.f:default"

The default list in ``syn/Makefile`` holds the units of section 5.4 in
this order. ``syn/report_table.py final`` turns the run summaries into the
rows of the layout table, and ``syn/report_table.py synth`` those of
section 5.1.

5. Results
==========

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
     - 21,245
     - 136
     - 460,629.0
     - -698.0


The rows of ``inv_cuckoo``, ``inv_exact`` and ``inv_stats`` were measured
again, the same way, after the RTL changes of section 5.2.

``inv_exact_path``, ``inv_tcam_path`` and ``inv_lookup`` (which holds both)
were not synthesized at the default point. They were queued behind the
whole-design runs of section 5.3 and had not started when this table was
written. ``inv_exact_path`` is built from ``inv_profile``, ``inv_exact``
and ``inv_cuckoo``, whose rows are above.

5.2 Failing paths
-----------------

Three units missed 450 MHz at their first synthesis. The 200 worst endpoints of
``inv_exact`` and ``inv_cuckoo`` all sit behind the CRC-32C of the key, which
the package function ``crc32c_128`` computes as a loop over the 128 data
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
``inv_cuckoo`` +618.1 ps. ``inv_stats`` still shows -698.0 ps, now on one
path shape only: the write-enable flop of a lane drives 69 macro pins
through a single inverter (2.2 ns at a 4.8 ns slew), which synthesis does
not buffer. The buffering done after placement is expected to remove it,
but no layout of ``inv_stats`` at the default point has shown that yet. The
table below gives the paths of the first synthesis.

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

The levels are counted by ``syn/timing_report.tcl`` and listed for every
failing endpoint in ``synth_failing_paths.txt``.

5.3 Synthesis of the tops
-------------------------

Both variants were synthesized whole at the minimum point by
``make -C syn synth SYNTH_RUNS="inv_fce_nic:inv_fce_nic.f:min
inv_fce_lookup:inv_fce_lookup.f:min"``, side by side with the unit runs and
with other jobs on a shared 8-core machine (load average about 33). The
results are given below. The 200 worst endpoints of both runs, which is
as many as the report lists, are all registers behind ``crc32c_128``
(section 5.2).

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
     - 257,361
     - 252
     - 108,325.3
     - -1,643.0
   * - ``inv_fce_nic``
     - min
     - 524,881
     - 402
     - 136,258.0
     - -1,723.9

Yosys took 1 h 38 min for ``inv_fce_nic`` and 59 min for
``inv_fce_lookup``, most of it in technology mapping. Synthesis keeps 402
and 252 macros of the 403 and 257 that the tilers place (section 3),
because it removes tiles whose outputs are never read (part of the lookup
request delay line).

The whole ``inv_fce_nic`` at the default point (``make -C syn synth
SYNTH_RUNS=inv_fce_nic:inv_fce_nic.f:default``) did not finish. It was
started at 17:20 and reached technology mapping (the ABC pass, after
elaboration, flattening and the generic optimizations) after 75 minutes,
when the kernel stopped it for lack of memory at 3.7 GB, with the 23 GB of
the machine shared by other jobs. Its cell count, macro count and slack
were therefore not measured. The macro count from elaboration is 1,132
(section 3). ``inv_fce_lookup`` at the default point was not run.

5.4 Layout
----------

Each run below was taken by ``make -C syn pnr PNR_RUNS=unit:inv_fce_nic.f:point``
with ``NUM_CORES=4``, on a copy of the RTL, and its row was read from
``final_summary.txt`` by ``syn/report_table.py final``. Slack is measured
on the routed design with propagated clocks and parasitics extracted from
the routing, at both corners. Unrouted nets are counted in the database,
and DRC is the number of violations in the router's final report.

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

The ``inv_resolve`` run took 21 minutes from synthesis to the final
report. The state of the other units is given below. Two runs were stopped
by the kernel for lack of memory, with the 23 GB of the machine shared by
other jobs, which is a fault of the run and not of the design.

.. list-table:: Layout runs not finished
   :header-rows: 1

   * - Unit
     - Point
     - Stage reached
     - Reason
   * - ``inv_age``
     - default
     - detailed routing, still running (10% after 10 minutes)
     - the first attempt was stopped by the kernel for lack of memory in
       detailed routing, and the second resumed from global routing. The
       17 tall macros set a core of 144,809 um2 around 410 um2 of cells,
       and the router takes 7.6 GB over it
   * - ``inv_profile``
     - default
     - synthesis
     - stopped to let ``inv_age`` finish first
   * - ``inv_ingress``
     - default
     - global routing, in an earlier run on older RTL (setup slack
       +1,119.1 ps and +1,364.1 ps, hold slack +37.1 ps and +40.3 ps at WC
       and BC, by ``make report STAGE=grt``)
     - not run again
   * - ``inv_key_arb``, ``inv_stats`` (min), ``inv_excp``, ``inv_ctrl``
     - default, min
     - not started
     - time
   * - ``inv_exact``, ``inv_cuckoo``
     - default
     - not started
     - they miss 450 MHz at synthesis (section 5.2)
   * - ``inv_edit``, ``inv_tcam_path``, ``inv_exact_path``, ``inv_lookup``
     - default
     - not started
     - past 40,000 cells, to be laid out in parts

6. Gate-level simulation
========================

The testbenches in ``syn/gls/`` run in Icarus on the platform's RVT cell
models and the macro models in ``syn/models/``, with no timing. Every flop
and macro word starts unknown. Reset is held for four cycles with all
inputs idle, and every control output (valid, ready, full, retire and
counter pulses) must be known from the end of reset onward. A short unit
test follows, with expected values written from the interface
specification. Each testbench also passes on the RTL in Verilator.

.. list-table:: Gate-level runs
   :header-rows: 1

   * - Netlist
     - Test
     - Result
   * - ``inv_ingress`` synthesized
     - resync frame, UDP frame, tagged two-beat TCP frame, runt
     - passed, 43 checks
   * - ``inv_ingress`` globally routed (after clock tree and repair),
       written from the database by ``write_verilog`` and run by hand
       with the ``make gls`` command
     - same
     - passed, 43 checks
   * - ``inv_stats`` synthesized, min point
     - clear, hits from both sources, read, scan, read and clear
     - passed, 72 checks

``make gls`` runs the synthesized and the routed netlist of every layout
run, and ``make pnr`` calls it after the layouts. The ``inv_ingress`` row
was run again by ``make gls GLS_RUNS=inv_ingress:inv_fce_nic.f:default``
on the current RTL and passed. The ``inv_stats`` row predates the current
RAM tiler and has not been run again.

Both tops are checked at the minimum point by ``make -C syn gls-top``,
which synthesizes them and then runs two targets:

- ``gls-top-reset`` runs ``syn/gls/tb_gls_fce_nic.sv`` and
  ``syn/gls/tb_gls_fce_lookup.sv`` on each synthesized netlist in Icarus,
  with every flop and macro word unknown. ``rst_ni`` is held low for four
  cycles with every input idle, and every control output (the valid and
  ready signals of every stream and of AXI4-Lite, and ``irq_o``) must be
  known in each of those cycles and in the 200 idle cycles after reset. The
  identification register is then read over AXI4-Lite and compared.
  These two testbenches have been run on the netlists only.
- ``gls-top-smoke`` flattens the ``inv_fce_nic`` netlist to the Liberty
  functions of its cells with Yosys (``syn/gls/gate_sim.tcl``), keeps the
  macros as black boxes filled by ``syn/models/``, and runs the top-level
  ``smoke`` test in Verilator. The file list ``syn/gls/fce_nic_gate.f``
  takes the testbench of ``dv/tb/fce_nic`` unchanged, and the shell
  ``syn/gls/inv_fce_nic.sv`` stands in for the RTL top under its own name.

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
     - not finished

The two reset runs were made by ``make -C syn gls-top-reset`` on the
netlists of section 5.3. The first attempt on ``inv_fce_nic`` was stopped
by the kernel for lack of memory while Icarus compiled the netlist (5.8 GB),
and the second passed. The smoke run (``make -C syn gls-top-smoke``) was
stopped in its first step, the flattening of the 524,881-cell netlist,
after 15 minutes, to leave memory for the reset run, and has not been run
since. The top-level test on a netlist is therefore not yet passed.

7. Known issues
===============

The items below are open.

.. list-table:: Open items
   :header-rows: 1

   * - Item
     - Reason
   * - ``inv_stats`` misses 450 MHz at synthesis by 698 ps
     - an unbuffered write-enable net of 69 macro pins per lane, not yet
       shown met after placement (section 5.2)
   * - Whole ``inv_fce_nic`` and ``inv_fce_lookup`` at the default point
     - the nic run ran out of memory in technology mapping, and the lookup
       run was not started (section 5.3)
   * - Unit synthesis of ``inv_exact_path``, ``inv_tcam_path`` and
       ``inv_lookup`` at the default point
     - not run (section 5.1)
   * - Top-level ``smoke`` test on the ``inv_fce_nic`` netlist
     - not finished (section 6)
   * - Layout of every unit but ``inv_resolve``
     - not finished or not started (section 5.4)
   * - Layout of ``inv_edit`` (99,992 cells at its only size) and of
       ``inv_tcam_path``
     - past 40,000 cells, so they must be laid out in parts (the edit
       sub-blocks, the ternary slices and the priority tree), which has not
       been set up
   * - RAM tests on every macro shape
     - the ``ram_asap7`` test covers ``fakeram7_128x64``,
       ``fakeram7_2048x39``, ``fakeram7_64x28`` and the two larger
       fakeregfile macros, but not ``fakeram7_256x34``,
       ``fakeram7_64x25`` or ``fakeregfile_32x46``, which the design uses
