========
Sign-off
========

Two make targets take the design from RTL to timed netlists and routed
layouts on ASAP7 at 450 MHz (``syn/nel.sdc``). ``make synth`` synthesizes the
full-size design, the large build, at the slow corner and reports its size
and slack. ``make pnr`` lays out the small build unit by unit and fails
unless every unit is routed, clean and timed at both corners, and its routed
netlist is proved equal to its RTL. ``make gate`` simulates the synthesized
small build from unknown values. The tools behind each step are listed in
``tools/README.rst``.

Synthesis
=========

``make synth`` reads ``rtl/nel_large.f`` with ``nel_top_large`` as the top
and the ASAP7 RVT libraries of the slow corner (SS, 0.63 V, 100 C). The RAM
macros stay black boxes and are timed by their own Liberty models. The run
fails when the clock is missed. ``make synth_unit UNIT=name`` does the same
for one unit at its default (large build) sizes, and ``make synth_units``
runs every unit in turn. Results go to ``build/synth/TOP/``: the netlist,
``stat.txt`` with cells and area, and ``summary.txt`` with the slack
estimate and the latest path. The slack is an estimate of the layout made
by synthesis (wires, clock tree and port buffers), not a routed figure.

Layout
======

The small build holds about 200,000 cells, far past the 40,000 at which a
block is laid out whole, so ``make pnr`` lays it out unit by unit. Every unit
uses one config (``syn/config.mk``, with the unit in ``NEL_UNIT``) and the
same constraints as synthesis. Units are built at the small build's sizes
(one engine, 4096-pixel line buffers). The engine (``nel_eng``, about 80,000
cells after synthesis) is laid out whole with its sequencer, descriptor
reader and byte feed, and its three largest parts (``nel_bin``, ``nel_ctu``
and ``nel_res``) are also laid out on their own.

.. list-table::
   :header-rows: 1

   * - setting
     - value
   * - platform
     - ASAP7, RVT cells
   * - corners
     - ``WC`` (SS, 0.63 V, 100 C) and ``BC`` (FF, 0.77 V, 25 C), timed together
   * - clock
     - 2222 ps, 50 ps setup uncertainty, 20 ps hold uncertainty
   * - ports
     - input and output delays of 650 ps (max) and 50 ps (min) on every port
   * - core utilisation
     - 40 %, placement density 0.60
   * - macros
     - ``fakeram`` and ``fakeregfile`` LEF and Liberty, 2 um halo
   * - hold repair
     - a second repair after clock tree synthesis, with buffers up to half of the instances (``syn/hold_repair.tcl``)
   * - units
     - ``nel_csr``, ``nel_fetch``, ``nel_bin``, ``nel_sched``, ``nel_nal``,
       ``nel_res``, ``nel_ctu``, ``nel_hdr``, ``nel_out``, ``nel_eng``

For each unit, ``make pnr`` synthesizes the netlist from the flow's
variables, runs the stock OpenROAD-flow-scripts flow from that netlist to a
routed and filled layout, times the extracted layout at each corner
(``syn/signoff.tcl``), counts signal nets without wires, and proves the
routed netlist equal to the RTL. A unit passes only when every figure is
present and the router reports no DRC violation, no net is unrouted, the
setup and hold slack are zero or more at both corners, and the equivalence
check passes. ``build/pnr/UNIT/summary.txt`` holds the figures of one unit.
Set ``PNR_JOBS`` to run several units at once. Each unit takes between 2 and
15 minutes on 8 cores.

Where the RTL leaves a value unknown, as in a read past the end of an array
that simulation gives as x, the equivalence check lets the netlist hold any
value there, which is the usual reading of an unknown in the RTL. A stricter
check, in which the netlist must match every value of such an unknown, gave no
answer on ``nel_ctu``. The summary of each unit says which reading was used
(``reference x``), and the layout table marks it.

The hold uncertainty is lower than the setup uncertainty because clock
jitter moves both edges of a hold check together. The clock tree's own skew
is timed in full after clock tree synthesis.

Each port of a unit has a minimum input delay of 50 ps, while the clock
reaches the unit's flip-flops some 200 ps after its source, so every path
from an input to a flip-flop or a macro pin needs hold buffers. The flow's
own repair stops once its buffers reach a fifth of the instances, which
left ``nel_csr`` 68 ps short at the write pins of its completion RAM. The
second repair finishes the job, and it changes nothing in a unit that has
no hold violation left.

Gate-level checks
=================

``make gate`` synthesizes ``nel_top_small`` and simulates the netlist with
the platform's cell models and the macro models of ``rtl/common/macros``,
with timing checks off. ``gate_reset`` (``dv/gate/nel_gate_tb.sv``) starts
every register unknown, holds reset for 16 cycles, checks that every
control output (the AXI ready and valid signals and ``irq``) is low in
reset and known in each of the 200 cycles after it, and reads the ``ID``
register. ``gate_registers`` runs the top-level test ``registers`` on the
netlist through ``dv/gate/nel_top_gate.sv``, which gives the netlist the
name and parameters of ``nel_top``. ``gate_natural`` runs the top-level test
``natural`` on the netlist with the stream set ``gate``: one 64x64 intra
picture of ``testsrc2`` at QP 37 (one CTU, 5,927 bins), whose records are
compared word by word with the model. The netlist is synthesized again only
when the RTL changes. ``make gate_netlist`` runs that synthesis alone, which
is the quick way to the small build's slack estimate
(``build/gate/synth/summary.txt``).

Results
=======

The synthesis figures of the full design and the gate-level figures were
measured on the committed RTL at revision ``f5b42a8``. Each layout row names
the revision that it was measured on. Slack is in ps
and area in um2. Cells are standard cells, with fill and tap cells left out
of the layout counts. The layout area includes the macros, which take 817.2
of the 2,062.6 um2 of ``nel_csr``.

Full design
-----------

.. list-table::
   :header-rows: 1

   * - target
     - top
     - cells
     - area
     - slack (estimate)
   * - ``make synth``
     - ``nel_top_large``
     - 500,317
     - 114,697.1
     - -26
   * - ``make gate_netlist``
     - ``nel_top_small``
     - 184,803
     - 70,268.1
     - 6

The small build meets the clock by the synthesis estimate and the large build
misses it by 26 ps. The latest path of the large build runs from the
transform tree's size register (``t_log2_reg`` in ``nel_ctu_tt``) to the
context row chosen for the next bin (``s2_row_reg`` in ``nel_bin``) in
engine 0, and that of the small build in the header path, from the long-term
reference state (``u_lt.state_reg``) to the POC of a reference picture
(``u_pocs.st_poc_reg``). Neither is in a unit whose layout misses, and the
layout of ``nel_eng``, which holds both ends of the large build's path, meets
setup at the WC corner by 113 ps or more (below). The target is 33 ps to
spare, because the estimate of either build moves by some tens of
ps when any RTL changes: synthesis then draws its cells anew, which moves a
result by some 2% of the period either way.

Layout units
------------

Each row comes from ``make pnr_UNIT``, the target that ``make pnr`` runs for
each unit, and every unit passes. The files of each unit, with the RAM
wrappers and include files it reads, are the same at the revision of its row
as at ``f5b42a8``, the revision of the ``nel_eng`` row, so the table holds for
the RTL of ``f5b42a8``.

.. list-table::
   :header-rows: 1

   * - unit
     - revision
     - cells
     - macros
     - area
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - unrouted
     - equivalence
     - result
   * - ``nel_csr``
     - ``e84eefa``
     - 11,442
     - 8
     - 2,062.6
     - 205.7
     - 58.0
     - 907.1
     - 21.2
     - 0
     - 0
     - equivalent, x as don't-care
     - passed
   * - ``nel_fetch``
     - ``e84eefa``
     - 20,215
     - 4
     - 3,329.3
     - 525.5
     - 49.9
     - 1064.0
     - 11.6
     - 0
     - 0
     - equivalent, x as don't-care
     - passed
   * - ``nel_bin``
     - ``e8fb121``
     - 18,127
     - 0
     - 2,538.4
     - 219.5
     - 54.7
     - 749.8
     - 12.6
     - 0
     - 0
     - equivalent, x as don't-care
     - passed
   * - ``nel_sched``
     - ``e84eefa``
     - 10,422
     - 0
     - 1,348.5
     - 155.7
     - 31.3
     - 867.6
     - 12.1
     - 0
     - 0
     - equivalent, x free
     - passed
   * - ``nel_nal``
     - ``20770ec``
     - 23,144
     - 0
     - 3,098.1
     - 210.2
     - 51.4
     - 743.7
     - 12.3
     - 0
     - 0
     - equivalent, x as don't-care
     - passed
   * - ``nel_res``
     - ``e8fb121``
     - 17,535
     - 0
     - 1,999.1
     - 176.1
     - 48.1
     - 534.1
     - 10.4
     - 0
     - 0
     - equivalent, x as don't-care
     - passed
   * - ``nel_ctu``
     - ``e8fb121``
     - 23,906
     - 0
     - 2,961.4
     - 126.1
     - 54.8
     - 517.0
     - 14.0
     - 0
     - 0
     - equivalent, x as don't-care
     - passed
   * - ``nel_hdr``
     - ``f125eb9``
     - 57,650
     - 33
     - 51,289.6
     - 164.3
     - 52.3
     - 563.0
     - 7.8
     - 0
     - 0
     - equivalent, x as don't-care
     - passed
   * - ``nel_out``
     - ``e84eefa``
     - 48,131
     - 0
     - 6,633.5
     - 221.4
     - 52.8
     - 834.3
     - 13.3
     - 0
     - 0
     - equivalent, x free
     - passed
   * - ``nel_eng``
     - ``f5b42a8``
     - 90,672
     - 2
     - 11,816.3
     - 113.6
     - 51.7
     - 537.7
     - 11.4
     - 0
     - 0
     - equivalent, x as don't-care
     - passed

Gate level
----------

The gate-level figures come from revision ``f5b42a8``. The small build's
netlist holds 184,803 cells (42,218 registers, area 70,268.1) and meets the
clock by 6 ps by the synthesis estimate.

.. list-table::
   :header-rows: 1

   * - target
     - check
     - result
   * - ``make gate_reset``
     - 11 control outputs low in reset and known for 200 cycles after it, ``ID`` read
     - 2212 passed, 0 failed
   * - ``make gate_registers``
     - top-level test ``registers``
     - 39 passed, 0 failed
   * - ``make gate_natural``
     - top-level test ``natural`` on the set ``gate``, 760 record words compared with the model
     - 13569 passed, 0 failed

Not run
=======

``make pnr`` was not run in one piece. Each unit was laid out with its own
target at the revision that its row names, and a unit was laid out again
whenever its RTL changed. No KLayout DRC or LVS is run, because the ASAP7
platform gives no sign-off deck beyond the router's own checks. The full
design is synthesized and timed but never laid out. Of the top-level tests, only ``registers`` and
one picture of ``natural`` run on the netlist, because the others take too
long at gate level for the sign-off run.
