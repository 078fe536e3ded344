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

The synthesis figures of the full design and of the bin loop were measured
on the RTL of revision ``1b71c41``. Each layout row and the gate-level
section name the revision that they were measured on. Slack is in ps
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
     - 495,693
     - 114,459.5
     - 117
   * - ``make gate_netlist``
     - ``nel_top_small``
     - 184,867
     - 70,287.8
     - 5

Both builds meet the clock by the synthesis estimate. The large build meets
the target of 33 ps to spare, and its latest path runs in the sequencer's
raster counters (``u_raster.row_reg`` to ``u_raster.size_reg``) of engine 2.
The small build falls short of the target, and its latest path runs from the
range register of the arithmetic decoder (``u_ade.range_reg``) through the
regular decode to the context store (``u_ctx.ctx_reg``). The target is 33 ps
to spare, because the estimate of either build moves by some tens of ps when
any RTL changes: synthesis then draws its cells anew, which moves a result
by some 2% of the period either way. The margin of the bin loop itself is
measured apart (below), because synthesis sizes every path that is not the
latest until it has little to spare, so the latest path of one run can be
any of many that end close to zero.

Bin loop
--------

The bin loop holds the paths of one regular bin. They run from the owner's
registers through the candidate's context index and the context read (S1),
or from the arithmetic decoder's range and offset through the decision (S2),
to the candidate select and the S2 registers of ``nel_bin`` (``s2_op_reg``,
``s2_ctx_reg``, ``s2_n_reg`` and ``s2_state_reg``), and from the decoder into
the context store. Its target is 100 ps to spare on every
path into the S2 registers in the large build, and 33 ps on every bin-loop
path in the small build.

Synthesis sizes each path that is not the latest until it has little to
spare, so the slack of ``make synth`` does not give a margin of the bin loop.
``make synth_paths`` asks synthesis for a margin (``PATHS_MARGIN``) on every
path into a register group (``PATHS_GROUP``) and fails when the clock is then
missed. When it passes, every path into the group has at least the margin to
spare by the estimate. The default group is the S2 registers of every
engine, and the default margin is 100 ps.

.. list-table::
   :header-rows: 1

   * - target
     - registers with the margin
     - margin
     - cells
     - area
     - slack (estimate)
   * - ``make synth_paths``
     - S2 registers of the large build (88)
     - 100
     - 490,196
     - 114,106.8
     - 1
   * - ``make synth_paths PATHS_MARGIN=400``
     - S2 registers of the large build (88)
     - 400
     - 491,234
     - 114,203.2
     - 68
   * - ``make synth_paths PATHS_BUILD=small PATHS_MARGIN=33 PATHS_GROUP="'*u_bin.s2_*' '*u_bin.u_ctx.ctx_reg*' '*u_bin.u_ade.range_reg*' '*u_bin.u_ade.offset_reg*'"``
     - S2 registers, context store, range and offset of the small build (1,118)
     - 33
     - 184,415
     - 70,245.1
     - 43

Every run meets the clock. Every path into the S2 registers of the large
build therefore has at least 100 ps to spare, and every bin-loop path of the
small build at least 33 ps. The latest paths of the first and third runs lie
outside the bin loop, in the sequencer's raster counters. With 400 ps asked,
the four latest register paths of the large build all end in the S2 state
register, and their slack at the 2,222 ps period is the slack of that run
plus the 400 ps asked. The three worst are:

.. list-table::
   :header-rows: 1

   * - engine
     - start
     - end
     - slack with 400 ps asked
     - slack at 2,222 ps
   * - 1
     - ``u_ctu.log2_ctb_reg[0]``
     - ``u_bin.s2_state_reg[6]``
     - 67.7
     - 467.7
   * - 3
     - ``u_res.scan_reg[1]``
     - ``u_bin.s2_state_reg[0]``
     - 67.8
     - 467.8
   * - 1
     - ``u_res.scan_reg[1]``
     - ``u_bin.s2_state_reg[1]``
     - 73.9
     - 473.9

These figures come from ``make synth_paths PATHS_MARGIN=400``, in which
synthesis builds the bin loop for the margin asked, so they tell how much
the loop can give, not how much a netlist built for 2,222 ps keeps. All
three start in an owner's registers and run through the candidate's context
index and the context read (S1). In the third run the latest bin-loop path
runs from ``u_walk.y_reg`` to ``s2_state_reg`` with 46.8 ps to spare beside
the 33 ps asked.

Layout units
------------

Each row comes from ``make pnr_UNIT``, the target that ``make pnr`` runs for
each unit, and every unit passes. The files of each unit, with the RAM
wrappers and include files it reads, are the same at the revision of its row
as at ``1b71c41``, the revision of the ``nel_bin`` and ``nel_eng`` rows, so
the table holds for the RTL of ``1b71c41``.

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
     - ``1b71c41``
     - 17,275
     - 0
     - 2,479.6
     - 204.8
     - 54.3
     - 803.9
     - 12.8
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
     - ``1b71c41``
     - 88,333
     - 2
     - 11,690.2
     - 198.5
     - 48.1
     - 654.3
     - 11.1
     - 0
     - 0
     - equivalent, x as don't-care
     - passed

Gate level
----------

The gate-level figures come from the RTL of revision ``1b71c41``. The small
build's netlist holds 184,867 cells (42,186 registers, area 70,287.8) and
meets the clock by 5 ps by the synthesis estimate.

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
