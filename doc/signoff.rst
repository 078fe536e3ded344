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

At revision ``f5b42a8`` the large build missed the clock by 26 ps (500,317
cells, area 114,697.1) on the path from the transform tree's size register
(``t_log2_reg`` in ``nel_ctu_tt``) through the candidate's context index, the
context read and the ``rangeTabLps`` lookup to the row register of the next
bin (``s2_row_reg`` in ``nel_bin``). The small build met it by 6 ps (184,803
cells) on a path in the header's POC state. The lookup now follows the state
register in S2 (``doc/microarchitecture.rst``, Bin core internals), which
took the large build from a 26 ps miss to 117 ps to spare with 4,624 fewer
cells.

The large build met the clock by 49 ps at revision ``b148954``. The fixes
that followed (the read-ahead of the next segment record, the error bin
counts and the records kept at an abort) brought a path from the descriptor
reader's queue head through the queue read and a 32-bit subtraction into the
sequencer's range length, and at ``e8fb121`` the large build missed the clock
by 124 ps on it (498,611 cells). The descriptor reader now works out each
record's range length as the record is queued, which took that path off the
top, and at ``f5b42a8`` the large build missed by 26 ps on the path above. At ``e8fb121``
the small build met the clock by 6 ps (184,338 cells), from the slice header
tail's ``col_l0_reg`` to the write data of the PPS store.

At revision ``4c9612b`` the small build missed the
clock by 11 ps (188,247 cells, area 70,545.0) on the path from the sign count
(``sign_reg``) to the suffix lengths prepared for the next cycle
(``slen_at``) in ``nel_res_byp``, and at ``b7e2394`` the large build met it
by 85 ps on the path from the Rice parameter (``rice_reg``) to ``slen_at``.
The decoder now registers its sign flags, one for each bin of the cycle, and
keeps its Rice parameter one-hot beside the binary one. Its state update reads
the end of each code and the Rice raise of the first code from the flags of
the stop search, so no count or sum decides a later bin, and the suffix
lengths of a code that starts in the cycle are prepared from registers for
every Rice parameter and prefix count it can have.

Before revision ``e4b7e17`` the late bins steered the Rice raise table rows
into ``raise_at`` in the same cycle, and the large build missed the clock by
159 ps (505,009 cells, area 114,501.2) on the path from the suffix flag
(``suffix_reg``) to ``raise_at``. The decoder has since registered the
tables with a one-hot choice of row and picked the row after the edge.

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
the table holds for the RTL of ``1b71c41``. At ``f5b42a8``, before the row
lookup moved into S2, ``nel_eng`` met setup at the WC corner by 113.6 ps
(90,672 cells).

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

At revision ``f7ad304``, where the RAM wrappers first held the last word
read, ``nel_hdr`` missed setup at the WC corner by 84.4 ps. The failing path
started at the input port ``win_addr[37]`` and ended at the bit reader's
``u_bits.raw_reg[35]``. Of the time after the 650 ps input delay, 17 buffers
that the hold repair placed on the path took 566 ps and 37 logic cells took
1,325 ps. The bit reader now registers the window before any logic
(``doc/microarchitecture.rst``), so the hold buffers of the window ports sit
on paths with no logic behind them. At ``42023f6`` the latest path runs from
the input port ``nu_end`` through the sequencer's check of the unit's end to
the bit reader's ``u_bits.lz_reg``, and the unit meets setup by 83.2 ps.

At ``624877e``, where the sequencer also notes a unit cut by a read error,
``nel_hdr`` missed setup at the WC corner by 6.5 ps on the same path: the
input port ``nu_end[1]``, a ripple comparison of 17 cells against
``head_end_reg`` (733 ps), the start of the bit reader, 8 hold buffers
(224 ps) and its leading-zero count into ``u_bits.lz_reg[0]``. The sequencer
now registers the unit's end at its port and compares it a cycle later, and
at ``f125eb9`` the unit meets setup by 164.3 ps with 57,650 cells.

The hold buffers of ``nel_hdr`` grew from 6,418 at ``774ced1`` to 13,755 at
``f7ad304``, and the layout at ``42023f6`` holds 15,208. The paths that start
at the hold registers do not explain this. They meet hold with 28.4 ps to
spare at the BC corner, and only about 460 of the buffers lie within six
cells of them. The cause is the clock tree. A layout of ``42023f6`` with the
hold registers taken out of a copy of the wrappers has 6,041 clock sinks
against 6,364, and clock tree synthesis built it with 438 leaf buffers and 8
levels against 260 and 9, and reported a latency of 317 to 354 ps against
399 to 433 ps. Input ports reach 5,452 timing endpoints through logic, each
with a minimum input delay of only 50 ps, so the hold delay that each of
those paths needs grows with the whole latency. The hold repair found 3,682
endpoints with hold violations instead of 1,118, and the layout holds 15,208
hold buffers instead of 9,460. On a path from an input port, each of them
costs about 33 ps of setup time at the WC corner (566 ps for 17 on the path
that failed).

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

At revision ``920151a`` the netlist stopped after reading the picture table,
because the descriptor reader compared the word count against the sum of two
table lengths that had no reset before it loaded them. Simulation of the RTL
took that unknown comparison as false, while the netlist carried it into the
sequencer's state. The descriptor reader of ``774ced1`` and later compares
only once both lengths are loaded.

Not run
=======

``make pnr`` was not run in one piece. Each unit was laid out with its own
target at the revision that its row names, and a unit was laid out again
whenever its RTL changed. No KLayout DRC or LVS is run, because the ASAP7
platform gives no sign-off deck beyond the router's own checks. The full
design is synthesized and timed but never laid out. Of the top-level tests, only ``registers`` and
one picture of ``natural`` run on the netlist, because the others take too
long at gate level for the sign-off run.
