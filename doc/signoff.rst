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
fails when the clock is missed. Synthesis reads ``syn/nel_synth.sdc``, which
takes the layout's constraints and asks for 33 ps of setup margin beyond
their uncertainty (83 ps instead of 50 ps), because synthesis trades any
slack that a path leaves for smaller cells. A run that meets the clock
therefore leaves every path at least 33 ps to spare at 450 MHz by the
estimate, and its reported slack comes on top of that. ``make synth`` runs
synthesis at its highest effort. At the default effort the estimate of the
large build moved by over 200 ps between revisions that differed only in
logic far from the latest path. The run also fails when its result line
cannot be read in full, when that line gives a period other than the rated
2,222 ps (``CLOCK_PS`` in the ``Makefile``), and when synthesis reports
registers that no clock reaches or ports without delays.
``make synth_unit UNIT=name`` does the same for one unit at the large
build's sizes, with the parameters that both builds give it
(``TAIL_OVERLAP`` 1 for ``nel_res``, ``syn/params.mk``), and
``make synth_units`` runs every unit in turn. Results go to ``build/synth/TOP/``: the netlist,
``stat.txt`` with cells and area, and ``summary.txt`` with the slack
estimate and the latest path. The summary of ``make synth`` also lists the
three worst paths that start at the decoder's registers (see Bin loop). The
slack is an estimate of the layout made by synthesis (wires, clock tree and
port buffers), not a routed figure.

Layout
======

The small build holds about 190,000 cells, far past the 40,000 at which a
block is laid out whole, so ``make pnr`` lays it out unit by unit. Every unit
uses one config (``syn/config.mk``, with the unit in ``NEL_UNIT``) and one
set of constraints (``syn/nel.sdc``), which ``make synth`` also reads beneath
its setup margin. Units are built with the parameters that
``nel_top_small`` and ``nel_eng`` give them (``syn/params.mk``): one engine,
4096-pixel line buffers, and ``TAIL_OVERLAP`` 1 for ``nel_res``. The
engine (``nel_eng``, about 84,000 cells after synthesis) is laid out whole with its sequencer, descriptor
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
     - budgets of 650 ps (max) and 50 ps (min) on every port, with the clock's
       200 ps insertion delay: input delays of 850 and 250 ps, output delays
       of 450 and -150 ps
   * - core utilisation
     - 40 %, placement density 0.60
   * - macros
     - ``fakeram`` and ``fakeregfile`` LEF and Liberty, 2 um halo
   * - hold repair
     - the flow's own, after clock tree synthesis and after global routing,
       to 10 ps (``HOLD_SLACK_MARGIN``)
   * - units
     - ``nel_csr``, ``nel_fetch``, ``nel_bin``, ``nel_sched``, ``nel_nal``,
       ``nel_res``, ``nel_ctu``, ``nel_hdr``, ``nel_out``, ``nel_eng``

For each unit, ``make pnr`` synthesizes the netlist from the flow's
variables, runs the stock OpenROAD-flow-scripts flow from that netlist to a
routed and filled layout, times the extracted layout at each corner
(``syn/signoff.tcl``), counts signal nets without wires, and proves the
routed netlist equal to the RTL. A unit passes only when every figure is
present and each of these holds:

* The router reports no DRC violation.
* The final layout has no unrouted net, no open or other wiring fault, and
  no design-rule violation when it is checked as the router checks it,
  because fill and the last steps come after the router's own count.
* The layout is timed on one clock at the rated 2,222 ps.
* Every input and output has both a min and a max delay, every endpoint is
  timed and every register is clocked (``check_setup``).
* The constraints hold no timing exception, so that no path is left untimed
  unnoticed.
* The setup and hold slack are plain numbers, zero or more and below the
  period at both corners. The timer gives a huge slack where nothing is
  timed.
* The equivalence check ends with exit status 0 and an equivalent verdict.
* No step of the unit's run (synthesis, reference, layout, corner timing)
  ends with an error.

``make pnr`` removes the summaries of its units before it starts, so a unit
that is not laid out again fails rather than passing on an earlier run.
``build/pnr/UNIT/summary.txt`` holds the figures of one unit.
Set ``PNR_JOBS`` to run several units at once, and ``PNR_CORES`` to limit the
cores of each. A unit takes up to 15 minutes on 8 cores.

Where the RTL leaves a value unknown, as in a read past the end of an array
that simulation gives as x, the equivalence check lets the netlist hold any
value there, which is the usual reading of an unknown in the RTL. A stricter
check, in which the netlist must match every value of such an unknown, gave no
answer on ``nel_ctu``. The summary of each unit says which reading was used
(``reference x``), and the layout table marks it.

The hold uncertainty is lower than the setup uncertainty because clock
jitter moves both edges of a hold check together. The clock tree's own skew
is timed in full after clock tree synthesis.

Once the clock tree is built, the clock reaches the flip-flops of a unit
about 200 ps after its source, and it reaches the flip-flops of the units
around it just as late. The port delays are given against the ideal clock,
so they carry that insertion delay (``clock_insertion`` in
``syn/nel.sdc``): it is added to the input delays and taken from the output
delays. An input path therefore needs no hold buffers for the delay of the
tree, and it gets no more setup time than the assembled block gives it. The
flow's own hold repair is the only one.

The insertion delay is one figure for both corners. The units' own trees,
except that of ``nel_hdr``, take about 100 to 190 ps at the WC corner and 60
to 100 ps at the BC corner, so the BC corner times an output as if the
flip-flop behind the port were clocked some 100 ps later than the unit's
own. The repair buffers those outputs for hold, and the worst BC hold slack
of most units lies on an output, a few ps above zero.

The tree of ``nel_hdr``, the unit with the largest area and the most macros
(33), takes about 260 to 340 ps at the WC corner and 155 to 210 ps at the BC
corner. At the WC corner its ports are therefore timed as if the flip-flops
around it were clocked up to 140 ps earlier than its own, which makes the
setup check of an input and the hold check of an output optimistic by as
much. Every path from an input into its registers keeps at least 410.4 ps of
setup slack at that corner, and every path from its registers to an output
at least 239.0 ps of hold slack, more than that difference. These figures
come from ``report_clock_latency`` and ``find_timing_paths`` run on the
layout of ``make pnr_nel_hdr`` outside the target.

Gate-level checks
=================

``make gate`` synthesizes ``nel_top_small`` and simulates the netlist with
the platform's cell models and the macro models of ``rtl/common/macros``,
with timing checks off, at the rated clock of 2,222 ps. ``gate_reset``
(``dv/gate/nel_gate_tb.sv``) starts every register unknown, holds reset for
16 cycles, checks that every control output (the AXI ready and valid signals
and ``irq``) is low in reset and known in each of the 200 cycles after it,
and reads the ``ID`` register. ``gate_registers`` runs the top-level test
``registers`` on the netlist through ``dv/gate/nel_top_gate.sv``, which
gives the netlist the name and parameters of ``nel_top``. ``gate_natural``
runs the top-level test ``natural`` on the netlist with the stream set
``gate``: one 64x64 intra picture of ``testsrc2`` at QP 37 (one CTU, 5,927
bins), whose records are compared word by word with the model. The netlist
is synthesized again only when the RTL changes. ``make gate_netlist`` runs
that synthesis alone, which is the quick way to the small build's slack
estimate (``build/gate/synth/summary.txt``), and fails when the netlist
misses the clock. ``make gate`` still simulates a netlist that misses the
clock.

Results
=======

Every figure below holds for the RTL of revision ``9fe8dd1`` unless its
row names another revision. Slack is in ps and
area in um2. Cells are standard cells. The layout counts include the tap
cells and leave out the fill cells. The layout area includes the macros,
which take 817.2 of the 1,854.6 um2 of ``nel_csr``.

Full design
-----------

.. list-table::
   :header-rows: 1

   * - target
     - top
     - cells
     - area
     - slack beyond the 33 ps asked
     - slack at 450 MHz
   * - ``make synth``
     - ``nel_top_large``
     - 510,776
     - 117,928.3
     - 11
     - 44
   * - ``make gate_netlist``
     - ``nel_top_small``
     - 188,228
     - 71,102.1
     - 7
     - 40

The small build meets 450 MHz with 7 ps beyond the 33 ps asked. Its latest
path runs in the header path, from the state register of the SPS parser
(``u_hdr.u_ps.u_sps.state_reg``) to the write data of the SPS store's RAM
macro (``u_hdr.u_ps.u_sps_ram``).

The large build meets 450 MHz with 11 ps beyond the 33 ps asked. Its latest
path runs in the record writer of the residual unit, from the bank that it
reads (``u_res.u_rec.rbank_reg``) to the range check of the bank read in the
next cycle (``u_res.u_rec.range_bad_reg``). The estimate of either build
moves by some tens of ps when any RTL changes, because synthesis draws its
cells anew, so a figure holds for its own revision only. The margin of the
bin loop is measured apart (below).

Bin loop
--------

The bin loop holds the paths of one regular bin. They run from the owner's
registers through the candidate's context index and the context read (S1),
or from the arithmetic decoder's range and offset through the decision (S2),
to the candidate select and the S2 registers of ``nel_bin`` (``s2_op_reg``,
``s2_ctx_reg``, ``s2_n_reg`` and ``s2_state_reg``), and from the decoder into
the context store. The decided bin (the regular decision and the bypass
bits) also reaches registers of the owners, ``nel_ctu`` and ``nel_res``, in
its own cycle. In the large build, every path into the S2 registers and every
path from the decoder's registers into an owner register must have 100 ps to
spare.

Synthesis sizes each path that is not the latest until it has little to
spare, so the slack of ``make synth`` does not give a margin of the bin loop.
``make synth_paths`` asks synthesis for a margin on the paths of two register
groups and fails when the clock is then missed. When it passes, every path
of both groups has at least its margin to spare by the estimate.

.. list-table::
   :header-rows: 1

   * - group
     - registers
     - paths with the margin
     - variables (default)
   * - S2 registers
     - the registers that ``PATHS_GROUP`` names (``*u_bin.s2_*``)
     - every path into them
     - ``PATHS_GROUP``, ``PATHS_MARGIN`` (100 ps)
   * - decided bin
     - every register of ``PATHS_DECIDED_IN`` (``*u_ctu.* *u_res.*``) that
       the decoder's registers (``DECODER_REGS``) reach in one cycle
     - every path from the decoder's registers into them
     - ``DECODER_REGS``, ``PATHS_DECIDED_IN``, ``PATHS_DECIDED_MARGIN``
       (100 ps)

The decoder's registers are the registers that the decision reads in S2.

.. list-table::
   :header-rows: 1

   * - register
     - unit
     - contents
   * - ``u_ade.range_reg``, ``u_ade.offset_reg``
     - ``nel_ade``
     - range and offset
   * - ``u_ade.mult_reg``, ``u_ade.mult_ok_reg``
     - ``nel_ade``
     - multiples of the range for the bypass bins
   * - ``u_feed.off_reg``, ``u_feed.buf_reg``
     - ``nel_feed``
     - bit offset and the bytes of the window
   * - ``s2_state_reg``
     - ``nel_bin``
     - context state, whose LPS range and MPS value the regular decision reads

The second group is not a list of names, so it cannot lose a register
unnoticed. Synthesis finds it in the netlist as every owner register that the
outputs of the decoder's registers reach through logic alone. It follows the
RTL: storage that takes the bin a cycle later leaves the group, and new
storage that the bin reaches joins it. The margin is asked on every path from
the decoder's registers to any owner register, so it holds whichever
registers those paths end in. It does not hold on the owners' other paths
into the same registers, which are not part of the bin loop. The run fails
when a pattern of ``PATHS_GROUP``, ``DECODER_REGS`` or ``PATHS_DECIDED_IN``
fits no register, when the group is empty and when a report is missing.
``summary.txt`` in ``build/synth_paths/large/`` gives the size of both groups,
``decided.txt`` lists the second group in bits by register (the engines
counted together), and ``decided_ends.txt`` holds its worst ends.

Both margins are asked in one run. The netlist must keep both at once, which
two runs, each with one margin, would not show. A run of the large build
takes about 5 minutes with ``SYNTH_THREADS=3``.

The summaries of ``make synth`` and ``make synth_paths`` end with the three
worst paths that start at the decoder's registers, whatever register or port
they end in, each with its start, end and slack. Synthesis gives a slack by
path only with ideal clocks, wires by fan-out alone and no repair of large
fan-outs, and with the margins asked, so the slack of these lines lies far
below the estimate. The lines tell which paths from the decoder are the
deepest, not how much they keep. ``make synth`` times its written netlist
again for them.

The first row below was measured on ``9fe8dd1``. The second comes from
release 1.0, when ``make synth_paths`` asked for the S2 margin alone, and
was not repeated.

.. list-table::
   :header-rows: 1

   * - target
     - revision
     - registers with the margin
     - margin
     - cells
     - area
     - slack (estimate)
   * - ``make synth_paths``
     - ``9fe8dd1``
     - S2 registers of the large build (92) and the decided-bin group
       (17,184 bits)
     - 100 and 100
     - 529,326
     - 119,279.9
     - 42
   * - ``make synth_paths PATHS_MARGIN=400``, S2 registers alone
     - ``18d1599``
     - S2 registers of the large build (88)
     - 400
     - 503,911
     - 116,079.6
     - 55

The run meets the clock with both margins asked and 42 ps to spare, so
every path into the S2 registers, and every path from the decoder's
registers into an owner register, has at least 100 ps to spare at 450 MHz
by the estimate, 142 ps on the latest path. Its latest path runs from the
log2 size of the coding tree's current quadtree node
(``u_ctu.u_ctl.q_log2_reg``) to the context state register of S2
(``u_bin.s2_state_reg``), in the S2 group.
The S2 group holds the ``s2_align_reg`` of each engine beside the registers
of release 1.0.

The decided-bin group holds 231 registers and 17,184 bits for the four
engines, 4,296 bits of each engine. The wide record and syntax storage of
the coding tree and the residual record banks is not in it (the PU words,
the record queue words, the intra modes, the SAO fields and the bank
levels), because it takes the bin a cycle later. The registers in it are
the phases, counters and late-write strobes, which the next candidates read
or which carry the bin for one cycle. The prediction unit keeps the leading
and suffix bits of a motion vector difference in ``abs_lead_reg`` and
``abs_suffix_reg``, which are in the group, and forms the magnitude from
them a cycle later in ``late_abs_reg``, which is not. The line buffer of
the coding tree in flip-flops (``u_nbr.u_line``) is in it, with its valid
bits (``u_nbr.lb_valid_reg``), and so are the other registers that the fire
of S2 enables. The fire depends on the decision of a terminate bin and,
near the end of the slice data, on the shift of a regular bin, so the group
reaches beyond the storage that takes the bin itself. Every path into the group keeps the 100 ps asked.

.. list-table::
   :header-rows: 1

   * - unit
     - registers
     - bits per engine
   * - ``u_ctu.u_ctl``
     - 25
     - 52
   * - ``u_ctu.u_intra``
     - 19
     - 68
   * - ``u_ctu.u_intra.u_ipm``
     - 3
     - 5
   * - ``u_ctu.u_nbr``
     - 8
     - 180
   * - ``u_ctu.u_nbr.u_line``
     - 2
     - 3,096
   * - ``u_ctu.u_pu``
     - 23
     - 97
   * - ``u_ctu.u_rec``
     - 4
     - 14
   * - ``u_ctu.u_sao``
     - 18
     - 38
   * - ``u_ctu.u_tt``
     - 32
     - 101
   * - ``u_ctu.u_walk``
     - 11
     - 121
   * - ``u_res``
     - 14
     - 40
   * - ``u_res.u_byp``
     - 12
     - 66
   * - ``u_res.u_byp.u_level``
     - 22
     - 85
   * - ``u_res.u_byp.u_suffix``
     - 3
     - 84
   * - ``u_res.u_rec``
     - 7
     - 14
   * - ``u_res.u_sig``
     - 27
     - 234
   * - ``u_res.u_stat``
     - 1
     - 1

The summaries of ``make synth`` and ``make synth_paths`` list the three
paths from the decoder's registers that synthesis times as the deepest. On
``9fe8dd1`` they end in the residual unit's bypass decoder. Those of ``make
synth`` start at the byte feed's offset register (``u_bin.u_feed.off_reg``)
and end in the prefix count of the level decoder
(``u_res.u_byp.u_level.level_prefix_reg``), about -974 to -997 ps. Those of
``make synth_paths`` start at the decoder's offset register
(``u_ade.offset_reg``) and end in the suffix lengths
(``u_res.u_byp.u_suffix.length_at``), about -644 to -679 ps. Their
slack by path comes from ideal clocks and no repair of large fan-outs and
says nothing of the margin they keep. Layout gives the figures instead. The
corner timing of ``make pnr`` reports the three worst setup paths from the
decoder's range, offset and multiple registers and the byte feed's offset
register at the WC corner of the routed unit. The rows below come from the
layouts of ``9fe8dd1``:

.. list-table::
   :header-rows: 1

   * - unit
     - start
     - end
     - WC setup slack
   * - ``nel_eng``
     - ``u_bin.u_feed.off_reg[2]``
     - ``u_res.u_byp.u_level.level_prefix_reg[5]``
     - 255.3
   * - ``nel_eng``
     - ``u_bin.u_feed.off_reg[2]``
     - ``u_res.u_byp.u_level.level_prefix_reg[0]``
     - 263.9
   * - ``nel_eng``
     - ``u_bin.u_feed.off_reg[2]``
     - ``u_res.u_byp.u_level.level_prefix_reg[4]``
     - 272.5
   * - ``nel_bin``
     - ``u_feed.off_reg[2]``
     - ``s2_byp_bits[0]`` (port)
     - 432.1

The three of the routed engine end in the prefix count of the residual
unit's level decoder. The path of ``nel_bin`` ends at a port, whose output
delay carries the 200 ps insertion delay.

With 400 ps asked of the S2 registers at release 1.0, the latest paths of
the large build all ended in the S2 state register, and their slack at the
2,222 ps period is the slack of that run plus the 400 ps asked. The three
worst were:

.. list-table::
   :header-rows: 1

   * - engine
     - start
     - end
     - slack with 400 ps asked
     - slack at 2,222 ps
   * - 2
     - ``u_ctu.log2_ctb_reg[0]``
     - ``u_bin.s2_state_reg[0]``
     - 55.5
     - 455.5
   * - 1
     - ``u_ctu.u_walk.y_reg[1]``
     - ``u_bin.s2_state_reg[5]``
     - 56.4
     - 456.4
   * - 0
     - ``u_res.u_sig.lx_reg[0]``
     - ``u_bin.s2_state_reg[2]``
     - 56.5
     - 456.5

These figures come from ``make synth_paths PATHS_MARGIN=400``, in which
synthesis builds the bin loop for the margin asked, so they tell how much
the loop can give, not how much a netlist built for 2,222 ps keeps. All
three start in an owner's registers and run through the candidate's context
index and the context read (S1).

Layout units
------------

Every row comes from one run of ``make pnr`` on revision ``9fe8dd1``, with
every check listed under Layout, and every unit passes. The routed design
rule check and the wiring check of the final layout found no fault in any
unit, no unit has a timing exception, and every unit is timed on the one
clock at 2,222 ps.

Every unit was laid out with the insertion delay in the port delays, the
flow's own hold repair alone, and ``nel_res`` at ``TAIL_OVERLAP`` 1. The
worst WC setup path of ``nel_csr``, ``nel_fetch``, ``nel_sched`` and
``nel_res`` starts at an input, that of ``nel_nal``, ``nel_bin`` and
``nel_eng`` ends at an output, that of ``nel_ctu`` runs from an input to an
output, and that of ``nel_out`` and ``nel_hdr`` runs between registers. A
unit's figure moves by some tens of ps from one layout to the next.

The layout repairs hold to 10 ps after the clock tree and after global
routing (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``), because detailed
routing takes a few ps of hold slack back at the BC corner. A BC hold slack
below 10 ps therefore still passes.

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
     - ``9fe8dd1``
     - 9,017
     - 8
     - 1,854.6
     - 319.1
     - 57.5
     - 843.0
     - 9.5
     - 0
     - 0
     - equivalent, x as don't-care
     - passed
   * - ``nel_fetch``
     - ``9fe8dd1``
     - 19,740
     - 4
     - 3,514.0
     - 856.5
     - 28.1
     - 1113.2
     - 0.8
     - 0
     - 0
     - equivalent, x as don't-care
     - passed
   * - ``nel_bin``
     - ``9fe8dd1``
     - 20,761
     - 0
     - 2,821.0
     - 374.7
     - 50.4
     - 690.2
     - 11.4
     - 0
     - 0
     - equivalent, x as don't-care
     - passed
   * - ``nel_sched``
     - ``9fe8dd1``
     - 10,693
     - 0
     - 1,363.0
     - 251.2
     - 53.7
     - 810.9
     - 3.0
     - 0
     - 0
     - equivalent, x free
     - passed
   * - ``nel_nal``
     - ``9fe8dd1``
     - 22,692
     - 0
     - 3,063.8
     - 234.0
     - 44.6
     - 780.4
     - 4.1
     - 0
     - 0
     - equivalent, x as don't-care
     - passed
   * - ``nel_res``
     - ``9fe8dd1``
     - 19,757
     - 0
     - 2,224.2
     - 189.0
     - 49.2
     - 549.8
     - 6.8
     - 0
     - 0
     - equivalent, x as don't-care
     - passed
   * - ``nel_ctu``
     - ``9fe8dd1``
     - 24,681
     - 0
     - 3,162.9
     - 130.2
     - 45.9
     - 521.4
     - 9.5
     - 0
     - 0
     - equivalent, x as don't-care
     - passed
   * - ``nel_hdr``
     - ``9fe8dd1``
     - 59,789
     - 33
     - 51,369.1
     - 182.6
     - 54.3
     - 665.8
     - 10.7
     - 0
     - 0
     - equivalent, x as don't-care
     - passed
   * - ``nel_out``
     - ``9fe8dd1``
     - 45,648
     - 0
     - 6,430.7
     - 170.7
     - 43.3
     - 823.2
     - 3.7
     - 0
     - 0
     - equivalent, x free
     - passed
   * - ``nel_eng``
     - ``9fe8dd1``
     - 91,614
     - 2
     - 12,238.9
     - 204.7
     - 46.1
     - 695.2
     - 3.3
     - 0
     - 0
     - equivalent, x as don't-care
     - passed

Gate level
----------

The simulations below ran on the netlist of ``make gate_netlist`` (Full
design) of revision ``9fe8dd1``.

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
     - 13565 passed, 0 failed

Not run
=======

No KLayout DRC or LVS is run, because the ASAP7
platform gives no sign-off deck beyond the router's own checks. The full
design is synthesized and timed but never laid out. Of the top-level tests,
only ``registers`` and one picture of ``natural`` run on the netlist,
because the others take too long at gate level for the sign-off run. The
gate-level checks run in the simulator alone. Verilator holds no unknown
values, so it cannot start the netlist unknown, and no target builds the
netlist in Verilator.
