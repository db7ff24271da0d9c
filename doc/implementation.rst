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

3. Layout scope
===============

Both variants are well past 40,000 cells at the default point, and the
ternary path alone (``inv_tcam_path``) has 66,373 cells at the minimum
point, so layout is done unit by unit. Each unit is laid out from its
variant's file list with the same configuration and constraint file as
the full-size synthesis. A unit whose size follows the parameters is laid
out at the minimum point, and the other units at the default point.

The layout runs are listed below. A run is named
``design:file_list:point`` in ``PNR_RUNS``, and ``make pnr`` takes them one
after the other.

.. list-table:: Layout runs
   :header-rows: 1

   * - Unit
     - Variant list
     - Point
     - Command
   * - ``inv_ingress``
     - ``inv_fce_nic.f``
     - default
     - ``make pnr PNR_RUNS=inv_ingress:inv_fce_nic.f:default``
   * - ``inv_stats``
     - ``inv_fce_nic.f``
     - min
     - ``make pnr PNR_RUNS=inv_stats:inv_fce_nic.f:min``

The remaining units (``inv_tcam_path``, ``inv_exact_path``, ``inv_lookup``,
``inv_edit``, ``inv_excp``, ``inv_ctrl`` and ``inv_age``) have not been laid
out yet.

4. Results
==========

4.1 Synthesis
-------------

Synthesis results at the slow corner are given below. Cell counts exclude
macros, and slack is taken before placement with no wire load.

.. list-table:: Synthesis at the slow corner
   :header-rows: 1

   * - Design
     - Point
     - Cells
     - Cell area (um2)
     - Macros
     - Macro area (um2)
     - Worst setup slack (ps)
   * - ``inv_ingress``
     - default
     - 10,408
     - 1,598.4
     - 0
     - 0
     - +1,332.7
   * - ``inv_stats``
     - min
     - 13,130
     - 2,063.7
     - 16
     - 54,191.6
     - +710.1
   * - ``inv_tcam_path``
     - min
     - 66,373
     - 8,073.9
     - 64
     - 178,752.0
     - +1,213.5

Each row was measured by ``make synth SYNTH_RUNS=design:file_list:point``
and is kept in ``build/syn/reports/asap7/<design>/<point>/``. The
full-size synthesis of both variants (``make synth``) had not finished
when this table was written.

4.2 Layout
----------

The results of the ``inv_ingress`` layout after global routing are given
below. They were measured by ``make report STAGE=grt
PNR_RUNS=inv_ingress:inv_fce_nic.f:default`` on the run that ``make pnr``
had taken that far. Slack was computed on the globally routed netlist with
propagated clocks and wires estimated from placement.
Detailed routing had not finished, so the DRC count and the slack after
extraction are not yet measured.

.. list-table:: inv_ingress after global routing
   :header-rows: 1

   * - Quantity
     - WC
     - BC
   * - Worst setup slack (ps)
     - +1,119.1
     - +1,364.1
   * - Worst hold slack (ps)
     - +37.1
     - +40.3
   * - Cells
     - 12,113
     -
   * - Cell area (um2)
     - 1,782.8
     -

The flow's own global-route report, which uses global-routing parasitics
and takes the worse corner, gives a worst setup slack of +944.3 ps and a
minimum clock period of 1,277.7 ps. The run took 63 minutes from synthesis
to global routing on 8 cores shared with other jobs (load average 25 to
50).

5. Gate-level simulation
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
run, and ``make pnr`` calls it after the layouts.

6. Known issues
===============

The items below are open.

.. list-table:: Open items
   :header-rows: 1

   * - Item
     - Reason
   * - Full-size synthesis of ``inv_fce_nic`` and ``inv_fce_lookup``
     - started, not finished when this document was written
   * - Detailed routing and sign-off of ``inv_ingress``
     - not finished
   * - Layout of ``inv_stats``
     - reached global placement only
   * - Layout of ``inv_tcam_path`` and the other units
     - not started
   * - Top-level gate-level test
     - the tops were not synthesized in time
