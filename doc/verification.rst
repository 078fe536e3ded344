============
Verification
============

Formal proofs
=============

``make formal`` runs SymbiYosys on the units that move jobs and data, and on
the chroma step of the intra mode derivation (``nel_ctu_ipm``). Each
unit has a harness in ``dv/formal`` that instantiates it at small sizes,
constrains its inputs to the handshakes and rules of ``interface.rst`` and
``microarchitecture.rst``, and keeps a small abstract model of what the unit
must do: a count of entries, a tracked job, a tracked byte of memory at a
chosen address, or a tracked record word with a value no other word carries.
Every property is written there as an immediate check or a clocked
``assert property`` of one expression, which is what the proofs accept. The
same property is also a concurrent assertion in the unit's bound checker
(``dv/checkers``), so the simulator checks it in every unit test. A unit
whose storage sits behind ``nel_ram_dp`` is proved together with the
wrapper and the macro models of ``rtl/common/macros``, which the harness
reads with ``SYNTHESIS`` undefined.

The target runs each task into ``build/formal/<unit>_<task>`` and fails
unless SymbiYosys reports ``PASS``. A counterexample, an undecided proof, an
elaboration error and a run longer than ``FORMAL_LIMIT`` seconds (900) all
fail. A bounded proof shows that no trace from reset of at most its depth in
cycles breaks a property. A cover task shows that the events the properties
are about can be reached within that depth, so that a bounded proof is not
empty. Each run takes under three minutes on one idle core, and
``make -j6 formal`` finishes in five to seven minutes.

.. list-table::
   :header-rows: 1

   * - unit and task
     - sizes and inputs
     - properties
     - kind
     - result
   * - ``nel_fifo`` ``depth4``, ``depth2``
     - ``DEPTH`` 4 and 2, 4-bit entries
     - a tracked entry leaves once, in its turn, with its data; ``level``,
       ``s_ready`` and ``afull`` follow the count; no underflow; an entry at
       the head is offered in the third cycle after its push; output stable
       while ``m_valid`` is high and ``m_ready`` low
     - unbounded (PDR)
     - pass
   * - ``nel_csr`` ``control``
     - one engine, any register access
     - every accepted write and read gets exactly one response, in the
       next cycle; ``cmd_valid`` only with a job queued and a free ring slot;
       jobs take slots in allocation order and never an allocated slot;
       ``CMD_PUSH`` into a full queue leaves it unchanged and sets
       ``CMD_OVERFLOW``; ``STATUS``, ``ERR_STICKY``, ``IRQ_STATUS``,
       ``CMD_TAG`` and ``CPL_INFO.valid`` read as the model, and
       ``CPL_BYTES`` reads zero while the head is not valid; ``irq``
     - unbounded (k-induction, depth 4)
     - pass
   * - ``nel_csr`` ``tags``
     - writes to the tag, push, pop and sticky registers, reads of
       ``STATUS``, ``CPL_INFO`` and ``CPL_BYTES``, 4-bit tags, any bytes
       value in each completion
     - a tracked job leaves the queue with its own tag, and its completion
       is read at the head with that tag and its bytes
     - bounded, depth 14
     - pass
   * - ``nel_fetch`` ``bitstream``, ``descriptor``
     - one engine, the tracked stream alone active, 16-bit addresses
     - every beat belongs to a live range, with the keep and last of the
       next bytes of that range, so bytes arrive in order and once; the byte
       at the tracked address carries memory's value; the error beat; beats
       hold until taken; a flush ends only with no burst in flight and
       refuses ranges; ``m_axi_rready`` high outside reset; bursts INCR, in
       their 256-byte (64-byte) block, never across 4 KB; at most four
       bursts outstanding
     - bounded, depth 14
     - pass
   * - ``nel_fetch`` ``mixed``
     - all three streams active, any tracked stream
     - as above
     - bounded, depth 12
     - pass
   * - ``nel_fetch`` ``flush``
     - tracked stream alone, ranges of up to 32 bytes in the first 256
       bytes, memory and requester always ready
     - as above, with flushes and error responses at any cycle
     - bounded, depth 14
     - pass
   * - ``nel_out`` ``both``
     - one engine, both sources active, records up to 8 words whose first
       word gives their length, buffers below 4 KB
     - every written byte lies in ``[base, base + size)`` of its source's
       open job; a record that does not fit at its first word is never
       written; a committed tracked word is written once at its offset,
       and by the job's ``done``; a dropped tracked word is never written;
       ``WLAST`` on the last beat of its burst; no W beat before its AW;
       whole-word strobes; burst shape
     - bounded, depth 17
     - pass
   * - ``nel_out`` ``engine``
     - as ``both``, the header source idle
     - as above
     - bounded, depth 19
     - pass
   * - ``nel_sched`` ``prove``
     - two engines, the ring kept as the register slave keeps it
     - a completion is written once per job, into an allocated slot; a
       tracked job completes only after its header and header writer
       reports, and when dispatched, after its engine and engine writer
       reports, with that engine's number; a failed header job is never
       dispatched; a job is dispatched once; a dispatch is offered only to
       an engine whose ``disp_ready`` was high when it was chosen
     - bounded, depth 18
     - pass
   * - ``nel_ctu_ipm`` ``prove``, ``induct``
     - any input, with ``cu_nxn`` and ``chroma_format`` held through the
       chroma step (``a_geometry_held`` of the bound checker, taken as an
       assumption)
     - in the chroma step the partition counter is 0 unless the CU is an
       NxN CU in 4:4:4 (``a_chroma_single`` of the bound checker
       ``nel_ctu_ipm_chk``, which the harness reads), in every cycle after
       the first reset cycle
     - unbounded (PDR), and k-induction at depth 3
     - pass

The cover tasks (``nel_csr`` ``tags_cover``, ``nel_fetch`` ``cover``,
``nel_out`` ``cover`` and ``nel_sched`` ``cover``) reach a tracked tag read
from ``CPL_INFO`` and the tracked bytes read from ``CPL_BYTES`` at cycle 7, the tracked byte delivered and an error beat
at cycle 11, the first record word written at cycle 15, the tracked word
written at cycle 16 and its job's ``done`` at cycle 18, and a tracked job's
completion after dispatch at cycle 9. The ``nel_ctu_ipm`` ``cover`` task
reaches the chroma mode of a CU with one mode at cycle 4, a reset in the
chroma step of a split CU at cycle 6 and the last partition of a split CU
at cycle 7.

Each harness was also run against a copy of its unit with a one-line fault,
and each fault was found:

.. list-table::
   :header-rows: 1

   * - unit
     - fault
     - failing property
   * - ``nel_fifo``
     - the second output register takes the read data with bit 0 flipped
     - tracked entry data
   * - ``nel_fifo``
     - the RAM is read ahead with all output registers full
     - tracked entry data
   * - ``nel_csr``
     - ``cmd_valid`` ignores a full ring
     - ``cmd_valid`` (undecided, so the run fails)
   * - ``nel_csr``
     - the command queue head is taken from the RAM alone, without the bypass
     - tracked tag, at cycle 4
   * - ``nel_csr``
     - the ring head is taken from the RAM alone, without the bypass
     - read data (tracked bytes), at cycle 7
   * - ``nel_fetch``
     - the first beat of a burst keeps every byte
     - beat keep
   * - ``nel_fetch``
     - every beat of a burst lands in its first position
     - tracked byte
   * - ``nel_out``
     - the room left in the buffer never shrinks
     - bounds and tracked word place, at cycle 18
   * - ``nel_sched``
     - a header writer error does not stop the dispatch
     - failed job never dispatched
   * - ``nel_ctu_ipm``
     - the chroma step starts at the partition where the luma step ended
     - ``a_chroma_single``, at cycle 7

Limits of the proofs
--------------------

The bounded proofs of ``nel_fetch`` and ``nel_out`` are short compared to
the units' latency. A beat that follows a flush of a stream with bursts in
flight first appears at cycle 18, beyond the fetch bounds of 12 to 14 cycles, so the rule that
no beat of a flushed range follows the end of ``fl_busy`` is shown formally
only for flushes whose bursts return within the bound. The simulator checks
it on every run of ``make test_fetch`` through the stream reference model of
the fetch checker. The ``nel_out`` sources send one job at a time, and the
``nel_csr`` tag proof drives only the registers that reach the queues. The
harnesses name the remaining input rules next to their assumptions.

Bound checkers and the clock
============================

The checkers in ``dv/checkers`` hold on legal input at any clock period,
because none of them waits a delay after a clock edge. The top-level
testbench and the engine test (``tb_eng_model``) run at the rated 450 MHz,
with a ``CLK_PERIOD`` of 2.222 ns. The residual unit tests keep a 10 ns
clock and drive each cycle in steps of a tenth of the period
(``DRIVE_STEP``). The other unit testbenches run at 2 ns. Every watchdog and
time limit of the testbenches counts cycles.

Every assertion and cover point of the checkers is disabled on the sampled
``rst_n`` (``disable iff (!$sampled(rst_n))``), and one that reads the
previous edge through ``$past``, ``$stable``, ``$rose`` or ``$fell`` also
requires ``$past(rst_n)``. The testbenches release ``rst_n`` at a clock
edge, and ``disable iff`` reads current values, so without the first rule
the releasing edge starts attempts on values sampled in reset in the
simulator (Verilator disables on the sampled value). Without the second,
the first edge after a reset of one cycle compares a value that reset
cleared with the one from before it. ``reset_lengths`` and
``reset_lengths_large`` reset the block for 1 to 12 cycles in mid-traffic
and when idle, and the unit tests of ``nel_hdr`` (set ``slots_reset``),
``nel_fetch``, ``nel_out``, ``nel_bin`` and ``nel_nal`` include resets of
one cycle. Before the two rules, those tests fired ``a_sps_held``,
``a_pps_held``, ``a_sps_slot`` and ``a_pps_slot`` in both simulators, and
nine handshake and hold assertions of other units in the simulator
alone.

The unit test of ``nel_bin`` (``make test_bin``) ends with a reset during
which the testbench writes power-up values into both saved sets of
``nel_ctx``: counters of 57 to 63, and random context states with one of
``pStateIdx`` 63 in each set. It then loads both sets with no save before,
requires every working counter and context state to read 0, decodes from
those states, and saves and loads both sets again. Every load is compared
with the set that the last save or reset left. Resets under traffic are
placed only where no later load comes before a save of its set, because the
generator does not see them. Run against a copy of ``nel_ctx`` whose saved
sets have no reset, the test fails in the simulator and in Verilator, on its
own checks and on ``a_stat_load_max`` and ``a_state_load_max``.

``a_no_late_candidate`` of the residual checker asserts that the candidates
of ``nel_res`` do not depend on the late inputs (``s2_bin``,
``s2_byp_bits`` and ``s2_byp_n``). The candidates may change only in a time
step in which the clock rises or an early input of ``nel_res`` changes, and
each step is judged when the next one starts, so the order of events within
a step does not matter. In a zero-delay simulation of the whole engine the
late inputs change only at the clock edge, so the check can only fail where
a testbench drives the late inputs in steps of their own. The residual unit
testbenches (``tb_res`` and ``tb_res_abort``) drive garbage on the late
inputs together with the early inputs, and the values of the trace one step
later.
The check was run against a copy of ``nel_res`` whose ``c0`` context is
zeroed whenever a regular bin of 1 selects ``c1``, a fault that leaves every
record right. With the testbench's own candidate check removed from that
copy, a run of ``tb_res`` on generated blocks fails on this assertion alone
in the simulator and in Verilator.

Header path test
================

``make test_hdr`` plays access units into ``nel_hdr`` through a model of
the header mode of ``nel_nal`` and compares each job's completion error,
slice segment count and header section with the reference model.
``dv/unit/hdr/make_streams.py`` writes each case set as one stream with a
job list (one access unit per job, as software would queue them), and
``nelmodel decode --jobs`` decodes it to give the expected results. The
model also splits each libx265 stream into the access units that the cases
are built from. A job
that the model dispatches to an engine passed the header path, so its
expected header error is 0 whatever its slice data holds.

The model decodes the 4:2:2 and 4:4:4 streams of the ``natural``,
``rext`` and ``rext_errors`` sets like any other, and every expected value
is its own. As a check on the model, ``make_streams.py`` also reads
``chroma_format_idc`` and both bit depths from the SPS that each job's
first slice refers to, and stops when a picture record gives other values.
For the ``ts_tools``, ``ts_resend``, ``ts_midpic``, ``rice`` and
``rice_resend`` sets it also stops when the transform-skip fields or the
``persistent_rice_adaptation_enabled_flag`` bit of a picture record differ
from the values that the crafted SPS and PPS in force at the job's first
slice set, or when a job has no picture record.

.. list-table::
   :header-rows: 1

   * - set
     - contents
   * - ``natural``
     - libx265 streams with wavefronts, several slices, B pictures,
       weighted prediction, CRA pictures, Main 10, scaling lists and one
       4:4:4 stream (the mandelbrot source, which ffmpeg hands over as RGB)
   * - ``crafted``
     - tiles, dependent slice segments, long-term pictures, short-term
       sets of 15 entries, scaling lists, deblocking overrides and list
       modification, written into libx265 headers with
       ``dv/unit/hdr/craft.py``; the model's parse of this set is also
       compared with ffmpeg's ``trace_headers`` field by field
   * - ``syntax``
     - sub-layer profile, level and ordering information, VUI with HRD
       parameters, weighted prediction tables of both lists at the edges of
       their ranges, list modification of both lists, tile rows alone
   * - ``errors``
     - every range check of `Header checks` in the interface specification
       that the cases reach, units cut inside a header, a unit of another
       layer, and a derived short-term set of 16 pictures (past any DPB,
       but within the 16 derived pictures the header path takes) with sets
       predicted from it in the SPS and in a slice header
   * - ``damaged``, ``reset``, ``size_large``, ``size_small``
     - missing and cut units, a reset in the middle of a job, and picture
       sizes one CTB over and at the limits of both builds
   * - ``short``
     - a unit that ends inside its two header bytes, followed by access
       units that recover
   * - ``rext``
     - libx265 streams in 4:2:2 and 4:4:4 at 8, 10 and 12 bits with
       weighted prediction, and crafted 12-bit streams with PCM at 12 and
       11 bits, SPS and PPS range extensions with every tool off, an
       ``init_qp_minus26`` of -50 and a ``SliceQpY`` of -20
   * - ``rext_errors``
     - each rejection of the format range extensions (monochrome, separate
       colour planes, bit depths of 13 and 17, a PCM bit depth above the
       bit depth, each refused flag of the SPS range extension alone and
       beside ``persistent_rice_adaptation_enabled_flag``,
       ``cabac_bypass_alignment_enabled_flag`` beside the five
       transform-skip flags with and without persistent Rice adaptation,
       the SCC extensions, each
       refused tool of the PPS range extension, one of them beside a
       transform skip size, ``log2_max_transform_skip_block_size_minus2``
       of 4 and 31 (``HDR_PARAM``), ``init_qp_minus26`` of -51, a
       ``SliceQpY`` of -25 at 12 bits), each followed by the same access
       unit unchanged
   * - ``ts_tools``
     - the transform-skip tools written into libx265 4:2:2 and 4:4:4
       headers: each SPS flag alone, each
       ``log2_max_transform_skip_block_size_minus2`` from 0 to 3, every
       tool together in 4:2:0, 4:2:2 and 4:4:4, a PPS range extension with
       ``transform_skip_enabled_flag`` 0, transform skip without a PPS
       range extension, SPS and PPS redefined at each IDR access unit, and
       the PPS alone redefined from one picture to the next; the model's
       parse of this set is also compared with ffmpeg's
       ``trace_headers``
   * - ``ts_resend``, ``ts_midpic``
     - the PPS of the next picture sent after the last slice segment of
       the earlier one in the same job, redefining the transform skip size
       or dropping the range extension, and (``ts_midpic``) sent between
       the two slice segments of the earlier picture
   * - ``rice``
     - ``persistent_rice_adaptation_enabled_flag`` alone in 4:2:0 and in
       4:2:2 and 4:4:4 at every bit depth, beside each transform-skip
       flag and beside all of them, and turned on and off at successive
       IDR access units; the model's parse of this set is also compared
       with ffmpeg's ``trace_headers``
   * - ``rice_resend``
     - the VPS, SPS and PPS of the next IDR picture sent after the last
       slice segment of the earlier one in the same job, with the SPS
       turning persistent Rice adaptation on or off
   * - ``dependent_checks``
     - intra IDR pictures of 80x48 luma samples from the model's encoder in
       two to five slice segments, in which one independent segment has no
       slice data or, with wavefronts, a last ``entry_point_offset_minus1``
       of 0x7FFFFFFF, so it and the dependent segments after it are marked
       bad. An illegal ``slice_qp_delta`` and entry points that sum to 2^32
       are the controls. Each access unit is followed by itself unchanged,
       ``make_streams.py`` stops unless the model marks exactly those
       segments bad at their addresses and dependent flags, and the set runs
       again with the window withholding its bytes in 60% of cycles

The ``crafted``, ``syntax``, ``rext``, ``ts_tools``, ``ts_resend``,
``rice`` and ``rice_resend`` sets run a second time, and ``errors`` a third, with the window
withholding its bytes in 60% (30% for ``errors``) of cycles, so that the
parser also waits for bytes inside its elements.

``ts_resend`` and ``ts_midpic`` send a PPS again in the job of a picture,
after its last slice segment and between its two segments, and
``rice_resend`` sends the next picture's SPS after the last slice segment.
The picture keeps the sets that its first segment
activated, as the interface specification states, in the design and in
the model.

4:2:2 and 4:4:4 header tests
============================

The top-level tests ``rext_pictures``, ``rext_headers`` and
``rext_rewrite`` check the header path on 4:2:2 and 4:4:4 streams through
the ports of the small build (``dv/tb/README.rst`` lists their cases). The
reference model gives every completion and record word. ffmpeg checks the
model where the model is not an independent oracle: ``dv/scripts/top_streams.py``
requires ffmpeg to decode every legal stream, compares the picture record
fields ``chroma_format_idc``, ``BitDepthY``, ``BitDepthC`` and the PCM bit
depths of the model with the SPS that ffmpeg's ``trace_headers`` reads,
and reads back every crafted header element with ``trace_headers``.

The crafted units of ``rext_headers`` are libx265 access units whose SPS,
PPS or slice segment header bits are rewritten with the model's header
trace giving the bit positions. A rewritten slice segment header is padded
to its byte alignment again, so its slice data keeps its bytes. The
expected completion codes come from the Header checks table of the
interface specification, and the script stops when the model gives another
code. Each rejected unit is followed by its unedited twin, which refills
the slot and must decode. Each accepted edit must decode with the same bin
count as the unedited unit.

Some cases are built differently from the others, for these reasons:

* libx265 writes no PCM, so the PCM bit depths of the picture record come
  from two streams of the model's encoder, checked with ffmpeg like the
  libx265 streams.
* libx265 clips its QP at 0, so ``SliceQpY`` of -24 at 12 bits is written
  into the headers of a stream coded at QP 0. Context initialization clips
  ``SliceQpY`` to 0, so the slice data decodes with the bins of QP 0.
* An 8-bit PPS with ``init_qp_minus26`` of -50 is outside the range of
  H.265 7.4.3.3 but inside the range of the specification, which cannot
  know the bit depth when it checks a PPS. ffmpeg refuses it, so only the
  model checks that case, and ffmpeg confirms only the value it refused.
* ffmpeg sets up no decoder for a bit depth of 13 or 16, so those streams
  are traced through a raw muxer, whose exit status is not checked, and the
  values are taken from the trace alone.

The SAO offsets of the 12-bit pictures in ``rext_pictures`` are compared
with the model, which scales ``SaoOffsetVal`` by ``log2_sao_offset_scale_luma``
or ``log2_sao_offset_scale_chroma`` (0 here), as H.265 7.4.9.3.2 does and
as the interface specification states.

Parameter-set slot and slice check tests
========================================

The top-level tests ``ps_slots`` (small and large build) and
``slice_checks`` (small build) build their access units from streams of
the model's encoder, rewriting header elements with the function that
edits the ``rext_headers`` units. ``ps_slots`` rewrites the SPS and PPS
ids so that each picture names a set written in an earlier job, after sets
of other ids, the same id written again, and sets that fail their checks.
The slot rule of the interface specification gives the expected codes: a
picture that names a kept set decodes, one that names the failed set
completes with ``HDR_PARAM``, and one that names a slot never written with
``HDR_NO_SPS`` or ``HDR_NO_PPS``. ``slice_checks`` makes one slice segment
bad with ``NumPicTotalCurr`` equal to 0 in a P or B slice, or with a chroma
QP offset out of range alone or added to the PPS offset, and keeps two
pictures with every offset and sum at the limits of -12 and 12. The script
stops unless the model reports ``HDR_SLICE`` at the first CTU of the bad
segment. ffmpeg decodes both unedited encoder streams without a message
and its ``trace_headers`` output matches the model's headers. The edited
streams are illegal, or change the active SPS at a picture that is not an
IRAP picture, so only the model checks them. ``dv/tb/README.rst`` lists
the cases.

The ``later_pps`` set of ``make test_hdr`` and the top-level tests
``slice_pps`` and ``slice_pps_large`` give a later slice segment of a
picture another ``slice_pic_parameter_set_id``: a slot never written, a
PPS of the same content sent earlier in the access unit or in an earlier
job, and ids above 63, on the second, a middle and the last of two to five
segments, with independent and dependent segments after it and other
errors before it. The scripts stop unless the model marks the segment bad
with an all-ones address and no CTU. The test of the header path failed on
the RTL before the address change, at the address, and before the check of
ids above 63, at a picture on PPS 63 whose second segment names 64. The
top-level tests failed on the RTL before the address change, with address
and CTU 0. ``slots_reset`` resets the header path for one cycle once SPS 3
and PPS 9 have joined SPS 0 and PPS 5, then plays the first six jobs of
``slots`` again. ``slots_order`` (``make test_hdr_known``) names a failed
PPS whose SPS slot is empty, and fails because the model gives
``HDR_NO_SPS`` where the design gives ``HDR_PARAM``.

The top-level tests ``slice_dependent`` and ``slice_dependent_large``
place a dependent slice segment after an independent segment that is bad
because of where its data lies: a segment whose NAL unit ends right after
the byte alignment of its header, first, in the middle or late among two
to five segments, and a wavefront segment whose last substream starts past
the NAL end (last ``entry_point_offset_minus1`` 0x7FFFFFFF with
``offset_len_minus1`` 31) or exactly at it. The interface specification
marks the dependent segment bad with ``HDR_SLICE``, as it does after an
independent segment with an illegal header value, entry points that sum
to 2^32, too many entry points or another PPS, which the test gives as
controls beside a good independent segment. The script stops unless the
model's header trace shows each damage as named and the model marks the
damaged segment and the dependent segments after it bad with their
addresses and no CTU. The edited pictures are illegal, so only the model
checks them, and ffmpeg decodes the unedited streams.

4:2:2 and 4:4:4 tests
=====================

The 4:2:2 and 4:4:4 streams run through the same testbench and scoreboard as
the 4:2:0 ones, and every record and completion is compared with the
reference model. You make the libx265 sets with ``dv/scripts/top_streams.py``
(``--chroma 2`` or ``--chroma 3``), which checks with ffprobe that each
stream carries the pixel format it was made for before the model decodes
it. The random tests draw the chroma format and bit depth from the stream
seed after every earlier draw, and only with ``+RANDOM_FORMAT=1``, so the
streams of the existing seeds do not change.

.. list-table::
   :header-rows: 1

   * - test
     - build
     - streams
   * - ``rext422_q22``, ``rext422_q37``, ``rext444_q22``, ``rext444_q37``
     - small
     - intra-only libx265 streams of 208x120 at 8, 10 and 12 bits, each bit
       depth as three slices (16x16 CTBs) and with wavefronts (32x32 CTBs),
       two pictures each, the source rotating over the streams
   * - ``rext422_gop``, ``rext444_gop``
     - small
     - default-GOP libx265 streams at QP 22 and 37 and 8, 10 and 12 bits,
       two slices with wavefronts (32x32 CTBs) and one slice without them
       (16x16 CTBs), four pictures each
   * - ``rext444_large``
     - large
     - 16 intra 4:4:4 pictures of mandelbrot at 10 bits on four engines, with
       the checks of ``large``
   * - ``random_rext``, ``random_rext_inter``
     - small
     - 24 random-syntax streams each (seeds 5001 and 6001), intra-only and
       with P and B slices, chroma format 1 to 3 and bit depth 8 to 12 drawn
       beside the other options, then checked by ffmpeg and the header trace;
       ffmpeg does not decode 11-bit streams, so those are compared with the
       model only
   * - ``random_rext_depth4``
     - small
     - one 12-bit 4:4:4 encoder stream (seed 2, saved by make) of 64x64 CUs
       split down to 4x4 transform blocks, with coded chroma cbfs at depth 4
       and ``cu_qp_delta``
   * - ``test_eng_model``
     - engine
     - besides its 4:2:0 streams, twelve libx265 streams of 64x64 and 128x64 in 4:2:2 and 4:4:4 at 8,
       10 and 12 bits, intra and default GOP, with slices and wavefronts; one of the eight streams
       that take bitstream read errors at drawn beats is a 4:4:4 stream

``make perf`` also runs ``perf422_q22``, ``perf422_q37``, ``perf444_q22``
and ``perf444_q37`` (the intra configurations of the 4:2:0 sets at 8, 10
and 12 bits, per source) against the 4:2:0 targets, and ``aggregate422`` and
``aggregate444`` on the large build against the aggregate target of 3.4
bins per cycle. Each reports record bytes per bin.

The cover points of these tests are the covergroups of
``nel_format_cover`` in ``dv/tb/nel_stream_cov.sv``. The object is made on
the first job of a 4:2:2, 4:4:4 or 11- or 12-bit picture, or of a random
run that draws the format, so the Main and Main 10 runs of ``make coverage``
hold none of its bins. Its bins join the coverage report when these tests
move into ``test_top``.

.. list-table::
   :header-rows: 1

   * - cover point
     - hit when
   * - ``cp_chroma_format``, ``cp_bit_depth``
     - a picture of each chroma format, and of each bit depth from 8 to 12
   * - ``corner_nxn_chroma_444``, ``corner_nxn_chroma_modes_differ``
     - a 4:4:4 intra ``PART_NxN`` CU with its four chroma modes, and one
       whose partitions code different ``intra_chroma_pred_mode`` values
   * - ``corner_cbf_depth4_444``
     - a 4:4:4 TU at transform depth 4 with a chroma cbf of 1, which is
       decoded with the fifth ``cbf_cb`` and ``cbf_cr`` context
   * - ``corner_blk3_chroma_422``
     - a 4:2:2 4x4 TU at ``blkIdx`` 3 of a split 8x8 that codes chroma
   * - ``corner_lower_coded_422``
     - a coefficient record of the lower chroma block of a 4:2:2 TU
   * - ``corner_chroma_32x32``
     - a 4:4:4 32x32 TU with a chroma cbf of 1
   * - ``cp_pcm_format``
     - a PCM CU in 4:2:2 and in 4:4:4
   * - ``corner_qp_delta_12bit_end``
     - a 12-bit ``CuQpDeltaVal`` of -38 and of 37, the ends of its range

Read from the model's records, the libx265 sets reach the ``PART_NxN``,
``blkIdx`` 3, lower block and 32x32 points but code no PCM, no
``cu_qp_delta`` and no chroma cbf at depth 4. The random streams of seeds
5001 and 6001 add PCM in both formats and both ``CuQpDeltaVal`` ends, and
``random_rext_depth4`` adds the depth 4 cbfs.

Transform-skip tool tests
=========================

The six transform-skip tools of the SPS and PPS range extensions are
checked through the ports of the engine and of both builds, against the
reference model, which decodes them as H.265 7.3.8.11 and 9.3.4.2.5 give
them. The streams come from the model's encoder, because libx265 codes none
of these tools. ffmpeg decodes every tool, so ``dv/scripts/top_streams.py``
requires ffmpeg with ``-err_detect explode`` to decode each stream without a
message, the model's headers to match ffmpeg's ``trace_headers`` field by
field, and the tool fields of every picture record to be those that ffmpeg
reads from the SPS and PPS and that the encoder options ask for. Every
stream of these sets codes ``cu_qp_delta``, because ffmpeg reports a slip in
the slice data mostly as a ``CuQpDeltaVal`` out of range.

.. list-table::
   :header-rows: 1

   * - test
     - build
     - streams
   * - ``ts_tools``
     - small
     - 18 encoder streams: each tool alone, ``--ts-max-log2`` 2 to 5, and every
       tool together with ``cu_transquant_bypass_flag``, in 4:2:0, 4:2:2 and
       4:4:4 at 8, 10 and 12 bits, intra and with P and B slices, with
       wavefronts and several slices in some
   * - ``ts_tools_large``
     - large
     - one 10-bit 4:4:4 stream of 16 pictures with every tool, on four engines
   * - ``ts_rewrite``
     - small
     - one-picture streams under the same SPS and PPS IDs, so that each PPS
       turns the tools on or off while the previous picture is decoding
   * - ``random_ts``, ``random_ts_inter``
     - small
     - 24 random streams each (seeds 7001 and 8001), intra-only and with P
       and B slices, with the chroma format, bit depth and each tool drawn
       from the stream seed beside the other options
   * - ``test_eng_model``
     - engine
     - besides its other streams, 19 encoder streams (``ts_`` in
       ``dv/unit/eng/unit.mk``) with each tool alone and all together, in the
       three chroma formats at 8, 10 and 12 bits, intra and inter, with
       wavefronts and several slices in some, transform skip up to 4x4,
       8x8, 16x16 and 32x32, and bypassed CUs in some, each decoded by
       ffmpeg and compared with its header trace when the test makes it

``random_ts_damaged_end`` and ``random_ts_damaged_pcm`` replay two streams
of a longer run of the random test with damaged slice data, in which the
last bit taken after a terminate bin of 1 is 0, once at the end of a
segment and once at a PCM CU. They found that the model checked only the
zero bits up to the byte boundary, and the model now follows the landing
rule of the design (``doc/microarchitecture.rst``, Terminate landing rule).

The random tests take ``+RANDOM_TS=1``, which sets the encoder's
``random_ts_tools`` field. The encoder then draws the tools from the stream
seed after its own draws, and the testbench draws nothing more, so the
streams and checks of every other random test stay as they were.

``rext_headers`` accepts each transform-skip flag of the SPS range
extension alone in a unit without transform skip, which none of them
changes, so that unit must decode with its unedited bins. It still rejects
three other tools of the SPS range extension with ``HDR_UNSUP`` and
rejects ``log2_max_transform_skip_block_size_minus2`` of 4 with
``HDR_PARAM``.

The cover points of these tests are the covergroups of ``nel_ts_cover`` in
``dv/tb/nel_ts_cov.sv`` and the cover properties of
``dv/coverage/points/nel_eng_rec_cov.sv``. Both read the records at the
ports: the testbench reads the record words that the block wrote, once the
scoreboard has found them equal to the model's, and the cover properties
watch the record stream of each engine. They cover every picture record
field of the tools, transform skip at each block size per component, the
transform-skip context in transform-skipped and bypassed blocks,
``explicit_rdpcm_flag`` 0 and 1 with each direction in both kinds of block,
and a sub-block in which implicit RDPCM turns sign hiding off where
``signHidden`` would otherwise be 1. ``dv/tb/README.rst`` lists the bins.

Persistent Rice tests
=====================

Persistent Rice adaptation is checked through the ports of both builds
against the reference model, which applies ITU-T H.265, 9.3.3.11 and the
storage rules of 9.3.1 and 9.3.2. The streams come from the model's encoder,
because libx265 does not code the tool. As for the transform-skip tools,
``dv/scripts/top_streams.py`` requires ffmpeg with ``-err_detect explode`` to
decode each stream without a message, the model's headers to match
ffmpeg's ``trace_headers``, and bit 44 of picture record word 2 to equal
the ``persistent_rice_adaptation_enabled_flag`` that ffmpeg reads. Every
stream codes ``cu_qp_delta``.

.. list-table::
   :header-rows: 1

   * - test
     - build
     - streams
   * - ``rice_tools``
     - small
     - 8 encoder streams in 4:2:0, 4:2:2 and 4:4:4 at 8, 10 and 12 bits, each
       with transform skip and ``cu_transquant_bypass_flag``, some with the
       other transform-skip tools, P and B slices, wavefronts and dependent
       segments, three with 90% of their levels from 24576 to 32767
       (``--large-levels 90``) and one with 20%
   * - ``rice_tools_large``
     - large
     - one 10-bit 4:4:4 stream of 16 pictures with the tool and every
       transform-skip tool, on four engines
   * - ``rice_sync``
     - small
     - wavefront pictures with dependent segments inside a row and at a
       row start, three pictures of one
       stream and then eight one-picture streams whose SPS turns the tool on
       and off while the previous picture is decoding (``+REWRITE_ALL``),
       each picture with the tool restoring nonzero counters at both kinds
       of point (``+RICE_CARRIED``)
   * - ``random_rice``, ``random_rice_inter``
     - small
     - 24 random streams each (seeds 9041 and 9042), intra-only and with P
       and B slices, with the chroma format, bit depth, transform-skip tools
       and persistent Rice adaptation drawn from the stream seed beside the
       other options

Before the run, the script requires from the model's summary that the
``rice_tools`` streams hold a sub-block that starts with cRiceParam above 4,
a code at cRiceParam 14 and a ``StatCoeff`` of 56, and that
``rice_tools_large`` holds a sub-block that starts above 4.

The testbench also follows the tool through the records that the block
wrote (``nel_rice_walk`` in ``dv/tb/nel_rice_cov.sv``). From the levels of
the coefficient records and the scan order given by the CU and TU records,
it finds the value of every ``coeff_abs_level_remaining``, keeps the four
counters as 9.3.3.11 gives them, and stores and restores them at the
points of 9.3.1, found from the slice segment, tiles and CTU records. For
each job without an error, its largest cRiceParam, largest ``StatCoeff``
and count of sub-blocks starting above cRiceParam 4 must equal the model's
``rice_max``, ``stat_coeff_max`` and ``rice_starts_above4``. This holds for
the transform-skip tests too, where the cap of 4 applies. The model's
summary does not say whether a restored counter was nonzero, so
``rice_sync`` takes that from the walk. The random tests take
``+RANDOM_RICE=1``, which sets the encoder's ``random_rice`` field, so the
streams of the other random tests stay as they were.

``rext_headers`` sets ``persistent_rice_adaptation_enabled_flag`` alone in a
12-bit 4:4:4 libx265 unit coded without the tool, and likewise
``cabac_bypass_alignment_enabled_flag``. The header path accepts each, and
the slice data then decodes differently (the aligned unit can end on
``ALIGN_OFFSET``), so each job is held to the model's completion and
records, whatever they are, and is followed by its unedited twin.

The cover points of these tests are the covergroups of ``nel_rice_cover`` in
``dv/tb/nel_rice_cov.sv``, sampled from the walk of each job whose words
equal the model's and whose picture record sets the tool: the tool, the
largest cRiceParam up to 14, a sub-block that starts above cRiceParam 4,
the largest ``StatCoeff`` up to 56, a nonzero counter restored at a
wavefront row and at a dependent segment, and a counter moved for each
``sbType``. ``dv/tb/README.rst`` lists the bins.

Engine tests of persistent Rice adaptation
==========================================

``make test_eng_model`` runs the streams of persistent Rice adaptation
(``ENG_MODEL_RICE`` and ``ENG_MODEL_RICE_DAMAGED`` in
``dv/unit/eng/unit.mk``) in a simulation of their own, which you can run
alone with ``ENG_MODEL_RUNS=rice``. They come from the model's encoder with
``--persistent-rice``, on fixed seeds, and the test compares every record
and completion with the model, as for the other streams. Most of them take
``--large-levels``, which replaces a share of the levels by levels of 24576
to 32767, so that the counters climb.

The test makes sure the streams do what they are made for. When it makes
them, ``dv/scripts/rice_reach.py`` decodes each stream with the model and
fails the test unless the summary fields ``rice_max`` and
``stat_coeff_max`` (largest over the pictures) and ``rice_starts_above4``
(summed) reach the least values listed with the stream. Because a counter
moves by at most 1 per sub-block, a ``stat_coeff_max`` of 21 or more shows
a sub-block that started at cRiceParam 5, and one that started at 4 with a
first value of at least 48, which raises the next code of that sub-block
to 5 (design review X1). ffmpeg must decode every clean stream with
``-err_detect explode`` without a message, and the model's headers must
match ffmpeg's ``trace_headers`` output field for field. Every clean
stream codes ``cu_qp_delta``, so that a Rice parameter that the model and
ffmpeg derive differently soon shows as a ``CuQpDeltaVal`` out of range. The
same check runs on the 19 ``ts_`` streams of the test.

.. list-table::
   :header-rows: 1

   * - stream
     - settings
     - least values asserted
     - reached
   * - ``rice_420b8``
     - 4:2:0, 8 bits, intra, levels of the default draws
     - StatCoeff 5
     - cRiceParam 4, StatCoeff 12
   * - ``rice_420b10inter``
     - 4:2:0, 10 bits, P and B, 10% large levels
     - cRiceParam 5, StatCoeff 16
     - cRiceParam 6, StatCoeff 17
   * - ``rice_420b12wpp``
     - 4:2:0, 12 bits, wavefronts, 16x16 CTBs, 40%
     - cRiceParam 14, StatCoeff 21, one start above 4
     - cRiceParam 14, StatCoeff 55, 202 starts above 4
   * - ``rice_422b8wpp``
     - 4:2:2, 8 bits, wavefronts, two slices, P and B, 20%
     - cRiceParam 5, StatCoeff 21, one start above 4
     - cRiceParam 9, StatCoeff 25, 38 starts
   * - ``rice_422b10dep``
     - 4:2:2, 10 bits, five dependent slice segments, 16x16 CTBs, 30%
     - cRiceParam 14, StatCoeff 21, one start above 4
     - cRiceParam 14, StatCoeff 51, 252 starts
   * - ``rice_422b12inter``
     - 4:2:2, 12 bits, P and B, 15%
     - cRiceParam 5, StatCoeff 21, one start above 4
     - cRiceParam 7, StatCoeff 23, 28 starts
   * - ``rice_444b8ts``
     - 4:4:4, 8 bits, transform skip up to 32x32 and bypassed CUs, 60%
     - cRiceParam 14, StatCoeff 40, one start above 4
     - cRiceParam 14, StatCoeff 43, 120 starts
   * - ``rice_444b10wppdep``
     - 4:4:4, 10 bits, wavefronts with dependent slice segments, P and B, 25%
     - cRiceParam 5, StatCoeff 21, one start above 4
     - cRiceParam 12, StatCoeff 36, 128 starts
   * - ``rice_444b12max``
     - 4:4:4, 12 bits, intra, 95% large levels at 90% density
     - cRiceParam 14, StatCoeff 56, one start above 4
     - cRiceParam 14, StatCoeff 56, 248 starts
   * - ``rice_tsall420``
     - 4:2:0, every transform-skip tool and bypassed CUs, P and B, 50%
     - cRiceParam 5, StatCoeff 21, one start above 4
     - cRiceParam 9, StatCoeff 24, 16 starts
   * - ``rice_max420inter``
     - 4:2:0, P and B, 95% at 90% density
     - cRiceParam 14, StatCoeff 56, one start above 4
     - cRiceParam 14, StatCoeff 56, 523 starts
   * - ``rice_dep16wpp``
     - 4:2:0, wavefronts with six dependent slice segments, 16x16 CTBs, 50%
     - cRiceParam 14, StatCoeff 21, one start above 4
     - cRiceParam 14, StatCoeff 44, 103 starts

The damaged streams draw their large levels from a range that reaches past
32768 (``--escape-levels``), so a picture fails once the Rice parameter
has climbed, through the counters or within a sub-block.
Their headers must match ffmpeg's, but ffmpeg does not check the level
range, so its silence on them would show nothing.
The test checks that the model gives the listed error for every picture,
and compares the design's error, error CTU and bin count with it. For a
``PREFIX_LIMIT`` stream ``rice_reach.py`` also reads the model's bin trace
and requires that at least one picture ends on a run of at most N bypass
bins equal to 1. The prefix that raises the error has 18 - cRiceParam ones
up to cRiceParam 12, 4 at 13 and 2 at 14, and the bins before it can only
lengthen the run, so a run of at most 3 shows cRiceParam 14 and a run of at
most 13 shows cRiceParam above 4.

.. list-table::
   :header-rows: 1

   * - stream
     - settings
     - error
     - Rice parameter at the error
   * - ``rice_prefix14``
     - 4:2:0, 8 bits, one picture, levels of 24576 to 32800
     - ``PREFIX_LIMIT``
     - 14 (run of 2)
   * - ``rice_prefix14_444b12wpp``
     - 4:4:4, 12 bits, wavefronts, one picture, 24576 to 32800
     - ``PREFIX_LIMIT``
     - 14 (run of 2)
   * - ``rice_prefix_ts422b10``
     - 4:2:2, 10 bits, transform skip and bypassed CUs, 28000 to 33300
     - ``PREFIX_LIMIT``
     - 5 or more (run of 13)
   * - ``rice_prefix_inter420b10``
     - 4:2:0, 10 bits, two pictures, the second inter, 26000 to 34500
     - ``PREFIX_LIMIT``
     - 9 or more in the second picture (run of 9)
   * - ``rice_range``
     - 4:2:0, 8 bits, one picture, 24576 to 32800, StatCoeff 56 reached
     - ``LEVEL_RANGE``
     - not asserted

``rice_444b10wppdep`` also takes bitstream read errors at ten drawn beats
(``rice_wppdep_bs``), as the streams of ``ENG_MODEL_BS_ERRORS`` do, so
segments stop while their counters are in use and the next segment must
start from cleared or restored counters. These runs belong to the
simulation of the Rice streams, because in Verilator the simulation of the
other bitstream read errors already takes over 300 s of the 600 s limit
(``make test_eng_model`` in the coverage build, beside other runs).

``make test_ctu_random`` replays six streams with the tool (``rrice_``),
three of the settings above and three random streams that draw it on.

Some facts are not asserted. ``stat_coeff_max`` is the largest of the four
counters, so the test does not show that the transform-skipped and bypassed
counters (odd ``sbType``) climb. No field shows a counter at a wavefront or
dependent slice segment storage point, so the carry is checked only by the
records, which differ from the model's when a counter is carried wrongly
and a later sub-block starts from it. Nor does any field show that a
sub-block which raised its counter at cRiceParam 4 held a second code.

To see whether the records expose those rules, the ``rice_`` streams were
decoded once by hand with copies of the model, each with one rule planted
wrong, and compared with the records and completions of the model. Each
planted rule changed the results of at least one stream.

.. list-table::
   :header-rows: 1

   * - rule planted in the copy
     - streams whose results changed
   * - counters cleared instead of loaded at the wavefront point
     - the four clean streams with wavefronts
   * - counters not saved at the wavefront point
     - the same four
   * - counters cleared instead of loaded at a dependent slice segment
     - ``rice_422b10dep``, ``rice_444b10wppdep``, ``rice_dep16wpp``
   * - ``sbType`` without its transform-skip and bypass term, or with
       transform skip only
     - ``rice_444b8ts``, ``rice_tsall420``
   * - cRiceParam capped at 4 within a sub-block
     - all 17
   * - counter updated from the level instead of the code value
     - 12 of the 17
   * - counter never lowered
     - 15 of the 17
   * - counter held at 55
     - ``rice_444b12max``, ``rice_max420inter``, ``rice_range``

Bypass alignment tests
======================

Bypass alignment is checked through the ports of both builds against the
reference model. The streams come from the model's encoder, because
libx265 does not code the tool, and ffmpeg does not implement it. Each
aligned stream is therefore checked through its twin, the stream that
``--align-twin`` makes from the same options with the same syntax element
values and the flag written as 0: ffmpeg must decode the twin with
``-err_detect explode`` without a message, the model's headers must match
ffmpeg's ``trace_headers``, and ``dv/scripts/align_records.py`` requires
the model's records of the stream and of its twin to be equal except bit 45
of picture record word 2 and the slice data sizes and entry points of the
slice segment records. The CABAC checker (below) then decodes every bin of
the aligned stream again from the stream itself.

.. list-table::
   :header-rows: 1

   * - test
     - build
     - streams
   * - ``align_tools``
     - small
     - 12 encoder streams in 4:2:0, 4:2:2 and 4:4:4 at 8, 10 and 12 bits,
       intra and with P and B slices, with wavefronts, tiles, several
       slices, dependent segments, PCM, persistent Rice adaptation, the
       transform-skip tools, escape-heavy and large levels, and one with
       levels of 1 to 4 only
   * - ``align_tools_large``
     - large
     - one 10-bit 4:4:4 stream of 16 pictures with the tool, persistent
       Rice adaptation and every transform-skip tool, on four engines
   * - ``align_sync``
     - small
     - the pictures of ``rice_sync`` with the tool, whose SPS turns it on
       and off while the previous picture decodes, and an aligned group in
       every slice segment of every picture with the tool
   * - ``align_damaged``
     - small
     - ``--align-offset`` in five places (``ALIGN_OFFSET``), a remaining-level
       code inside an aligned group that no level fits (``PREFIX_LIMIT``),
       levels of 32768 that fail after their aligned group (``LEVEL_RANGE``),
       and the damage kinds of ``damaged`` on an aligned picture
   * - ``align_overrun_sweep``
     - small
     - an escape-heavy aligned picture cut after every byte of its slice
       data, 239 of the cuts inside an aligned group
   * - ``random_align``, ``random_align_inter``
     - small
     - 24 random streams each (seeds 9043 and 9044) drawing the tool
       (``+RANDOM_ALIGN=1``) beside the format, bit depth, transform-skip
       tools and persistent Rice adaptation
   * - ``random_align_damaged``
     - small
     - 12 random streams (seed 9045) with the damage and errors of
       ``random_damaged``

The testbench counts the aligned groups of every job from the records it
wrote, with the walk of the persistent Rice tests, and holds them to the
model's ``aligned_groups``. The cover points are the covergroups of
``nel_align_cover`` in ``dv/tb/nel_align_cov.sv``: a picture with the tool,
the number of aligned groups, the longest remaining-level code of an
aligned group, a code of more than four bins, an aligned group in every
slice segment of a picture, ``ALIGN_OFFSET``, and an abort inside an aligned
group by ``OVERRUN``, ``PREFIX_LIMIT`` and ``LEVEL_RANGE``. A code split
across two cycles of the core and an abort in a cycle of an aligned group
are seen only inside the engine, so the engine test covers them (below).

A bitstream read error that an engine discards with the bytes it read
ahead, when the picture before ends on a slice data error, is not reported
(``doc/interface.rst``). The testbench holds such a picture to the model's
decode without the error only when it saw the failed burst read again whole
with ``OKAY`` on the same engine's stream; ``random_read_ahead_abort``
replays the one stream of the random draws that meets the case.

Unit tests of bypass alignment
==============================

The unit tests check the tool at each unit's ports against their own
generators, and the engine and top-level tests then check it against the
reference model.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``test_bin``
     - 103 cases of aligned bypass groups, appended after the earlier cases,
       which keep their operations and bytes: aligned groups right after a
       regular bin, repeated alignment at range 256, groups split across
       cycles, long runs of bypass bins and starved bit supply, each coded
       by the generator's own arithmetic encoder with the range set to 256;
       19 damaged cases put ``ivlOffset`` at 256 or more at the alignment and
       expect ``ALIGN_OFFSET``, no firing and no counted bin of the group.
       Every case checks its bins, ``s2_byp_n`` and its bin count, and an
       aligned case runs at 3.40 bins per cycle against 2.83 for the
       unaligned bypass case. The checker of ``nel_bin`` asserts that the
       multiples match the range whenever they are marked valid, and that
       the bins of an aligned operation are bits 7 to 4 of the offset.
   * - ``test_res_align``
     - runs 91 to 94 on generated blocks with the flag drawn for four
       blocks in five: the harness checks the align bit of both candidates
       in every cycle against the generator's marks, and the part fails
       unless its blocks hold sign groups aligned by the greater-2 flag
       alone, by more than 8 coefficients, with a hidden sign, in
       transform-skipped, RDPCM and bypassed blocks and under persistent Rice
       adaptation, and unaligned groups with and without the flag
   * - ``test_res_align_model``
     - model streams 101 to 105 made with ``--bypass-align`` and their
       ``--align-twin`` streams; the twin's trace must equal the aligned
       trace without its ``L`` lines, and the number of ``L`` lines must
       equal the summary's ``aligned_groups``
   * - ``test_res_abort``
     - runs 58, 59, 97 and 98 abort blocks of aligned groups
   * - ``test_hdr``
     - the ``align`` set (46 jobs: the flag in every format at 8, 10 and 12
       bits, beside persistent Rice adaptation and each transform-skip
       tool, and an SPS redefined at five IDR pictures) and the
       ``align_resend`` set (8 jobs, the flag turned on and off by parameter
       sets sent after the last slice segment of the earlier picture), and
       in ``rext_errors`` each refused flag alone and beside the accepted
       tools
   * - ``test_ctu_random``
     - seven ``ralign_`` replays (seeds 603, 605, 607 and 610, and the
       random seeds 702, 705 and 708 that draw the flag on); the replay
       counts the ``L`` lines of each residual block and fails on one
       outside a residual block or in a picture without the flag

Engine tests of bypass alignment
================================

``make test_eng_model`` runs the streams of bypass alignment
(``ENG_MODEL_ALIGN``, ``ENG_MODEL_ALIGN_DAMAGED`` and
``ENG_MODEL_ALIGN_BS_ERRORS`` in ``dv/unit/eng/unit.mk``) in a simulation of
their own, which you can run alone with ``ENG_MODEL_RUNS=align``. They come
from the model's encoder with ``--bypass-align`` on fixed seeds, and three
random streams draw the flag with ``--random-align`` on seeds that turn it
on. The test compares every record and completion with the model, as for the
other streams.

ffmpeg does not implement the alignment, so the clean streams are checked
through their twins. For each one the test makes the ``--align-twin``
stream, which ffmpeg must decode with ``-err_detect explode`` without a
message, and ``dv/scripts/align_reach.py`` requires the model's records of
the twin to equal those of the aligned stream, except bit 45 of picture
record word 2 and the fields of the slice segment records that give the
place and size of slice data, which the alignment codes differently (the
comparison of ``dv/scripts/align_check.py``). The script also requires
the ``L`` lines of each job's bin trace to equal the job's ``aligned_groups``
summary field, and fails unless the stream reaches the least values listed
with it. The headers of every aligned stream, clean or damaged, must match
ffmpeg's ``trace_headers`` output field for field.

.. list-table::
   :header-rows: 1

   * - stream
     - settings
     - least aligned groups
     - reached
   * - ``align_420b8``
     - 4:2:0, 8 bits, intra
     - 50
     - 103
   * - ``align_420b10inter``
     - 4:2:0, 10 bits, P and B, escape levels
     - 50
     - 189
   * - ``align_420b12wpp``
     - 4:2:0, 12 bits, wavefronts, persistent Rice adaptation, 40% large levels
     - 100
     - 352
   * - ``align_422b8wpp``
     - 4:2:2, 8 bits, wavefronts, two slices, P and B, 20%
     - 100
     - 542
   * - ``align_422b10dep``
     - 4:2:2, 10 bits, five dependent slice segments, persistent Rice adaptation, 30%
     - 100
     - 504
   * - ``align_422b12inter``
     - 4:2:2, 12 bits, P and B, escape levels
     - 50
     - 300
   * - ``align_444b8ts``
     - 4:4:4, 8 bits, transform skip up to 32x32 and bypassed CUs, persistent Rice adaptation, 60%
     - 100
     - 221
   * - ``align_444b10wppdep``
     - 4:4:4, 10 bits, wavefronts with dependent slice segments, P and B, 25%
     - 100
     - 388
   * - ``align_444b12dense``, ``align_420dense``
     - every position significant, 4:4:4 at 12 bits intra and 4:2:0 inter
     - 200, and one after a greater-1 flag
     - 511 and 538, one after a greater-1 flag each
   * - ``align_tsall420``
     - every transform-skip tool, bypassed CUs, persistent Rice adaptation, 50%
     - 100
     - 270
   * - ``align_rice420max``, ``align_large420``
     - 95% large levels at 90% density, with and without persistent Rice adaptation
     - 200
     - 517 and 314
   * - ``align_dep16wpp``
     - wavefronts with six dependent slice segments, 16x16 CTBs, escape levels
     - 50
     - 180
   * - ``align_rand702``, ``align_rand705``, ``align_rand708``
     - format, transform-skip tools and persistent Rice adaptation drawn
     - 100
     - 468, 1239 and 634

The model must give the listed error for every picture of the damaged
streams. The ``_offset`` streams plant an alignment with ``ivlOffset`` of
256 or more (``--align-offset``) in the first segment, in the second segment
of a picture with wavefronts, in the third of a picture of dependent slice
segments, and in both pictures of a 4:4:4 stream, so the core raises
``ALIGN_OFFSET`` (0x0E). ``align_range``, ``align_prefix`` and
``align_prefix14`` stop a segment inside an aligned group on a level past the
range or a prefix past its limit, and ``align_wpp_early`` ends a segment
early. ``align_444b10wppdep`` and ``align_large420`` take bitstream read
errors at ten drawn beats each (``align_wppdep_bs``, ``align_large_bs``).

Bin trace
---------

The engine test follows the model's bin trace on every stream, not only the
aligned ones. The make target writes the trace beside each stream, and the
testbench reads it as the engine fires. When the sequencer starts a segment,
the testbench finds the picture by the record address ``cur_base`` and the
segment by ``seg_index``, passes over the rest of the trace up to that
segment, and then requires every operation that fires in S2 to take the
next lines: ``REG`` its context and bin, ``TRM`` its kind and bin, each bin
of a ``BYP`` (``byp_used`` of them), ``RAW`` its size and value, and
``INIT``, ``AINIT`` and the context copies. Markers of CTUs and residual
blocks are passed over. The first difference of a picture is reported with
its segment, trace line and operation.

The testbench keeps the align bit of S2 from the ports of ``nel_bin``: at
every edge where ``s2_fire`` is high, the bit of the selected candidate
(``c0_align`` or ``c1_align``, chosen as the bin request protocol chooses
the candidate) enters, and ``abort`` clears it. The test fails in any cycle
in which S2 does not hold the operation of that candidate. The ``BYP`` that
takes the bins after an ``L`` line must carry the bit, and so must every
``BYP`` up to the last ``B`` line of that group, while every other ``BYP``
must not. The aligned groups of the engine must equal
``nelmodel_job_aligned_groups`` in each picture without an error, and an
``ALIGN_OFFSET`` must come with an aligned ``BYP`` in S2 that does not fire.

A picture whose segments are not all decoded fails, with four exceptions.
A picture stopped by a read error is compared up to where it stops. An
operation that fails in the core does not fire, so its line is taken from
the trace when ``core_err`` rises. The engine fires a few operations past
the model's last bin of a segment that ends in a residual or coding-tree
error, and counts none of them, so those are not compared in a picture with
an error. A ``DEP_SAVE`` that the model does not write is passed over.

The testbench also reads the sign groups from the residual syntax of the
trace (ITU-T H.265, 7.3.8.11). It counts the coefficients of each sub-block
from its significance flags, its last position or an inferred DC, and takes
off a hidden sign, so it knows where the signs end. The test fails when a
group without a remaining level holds other than exactly its signs, when a
group with one holds no more, and when a group is aligned although it has
no remaining level or its picture has the flag clear, or is not aligned
although both hold.

.. list-table::
   :header-rows: 1

   * - cover point (covergroup ``align_cg``)
     - hit when
   * - ``corner_align_escape_over_cycles``
     - the first ``coeff_abs_level_remaining`` of an aligned group starts in
       one cycle and ends its prefix in a later one
   * - ``corner_align_abort_segment_error``
     - ``nel_res`` or ``nel_ctu`` raises a segment error, or the abort
       arrives, while an aligned ``BYP`` is in S2 (a prefix past its limit
       raises the error as the failing ``BYP`` fires, so S2 holds ``NONE``
       at the abort)
   * - ``corner_align_abort_read_error``
     - a read error or the abort after it arrives while an aligned ``BYP`` is
       in S2
   * - ``cp_align_offset``
     - the core raises ``ALIGN_OFFSET``
   * - ``cp_align_after_greater2``, ``cp_align_after_greater1``
     - an aligned group starts right after the greater-2 flag, or right
       after a greater-1 flag in a sub-block without one
   * - ``corner_align_four_first``
     - the first cycle of an aligned group takes four bins

``make test_ctu_random`` replays seven aligned streams (``ralign_``). The
``L`` lines lie inside the residual blocks that the testbench plays, so it
counts them, fails on one outside a residual block or in a picture whose
record has bit 45 clear, and fails a replay that meets none.

Dispatch, busy-cycle and short access unit tests
================================================

These top-level tests check three rules of the interface specification
that no stream set reaches by itself. Their inputs are made by
``dv/scripts/top_streams.py`` (sets ``short_units`` and ``dispatch``), and
every completion and record is also compared with the model.

.. list-table::
   :header-rows: 1

   * - test
     - build
     - what it checks
   * - ``short_units``, ``short_units_large``
     - small, large
     - a job completes for every access unit, however short: units of 0 to
       5 bytes between good pictures complete with ``HDR_NO_SLICE`` or
       ``HDR_TRUNC``, engine 15 and zero bins and cycles, each within
       50,000 cycles, the good picture after each decodes, and the block is
       idle at the end
   * - ``dispatch_large``
     - large
     - one, two, four and eight copies of a picture of about 22,000 busy
       cycles pushed together on an idle block go to engines 0 to 3 and
       then pending to engines 0 to 3, every completion agrees with the
       dispatch rule (``dv/tb/README.rst``), and two and four pictures
       finish in under 1.5 times one picture's time
   * - ``busy_count``, ``busy_count_large``
     - small, large
     - ``ENG_BUSY`` of every engine equals the sum of ``CPL_CYCLES`` of its
       pictures, for one-CTU pictures pushed one at a time and back to back
       behind a decoding picture, on every engine of the large build

Reference model checks
======================

``make test_model`` checks the reference model on its own, with ffmpeg as
the independent decoder. Its stream sets and their checks are listed below,
and ``dv/model/README.rst`` gives the details. ffmpeg with ``-err_detect
explode`` must decode a stream without a message, the header trace of the
model must equal ffmpeg's ``trace_headers`` field by field with its bit
positions, the decoder's bin trace must equal the encoder's (round trip),
and the record bin counts are checked with ``dv/scripts/record_bins.py``.

.. list-table::
   :header-rows: 1

   * - streams
     - checks
   * - natural libx265 streams, 4:2:0 at 8 bits and 4:2:2 and 4:4:4 at 8,
       10 and 12 bits
     - decode without error, header trace, 4:2:2 and 4:4:4 record rules
       (``dv/scripts/rext_records.py``)
   * - 40 ``--random`` seeds and 40 ``--random-format`` seeds, and fixed
       4:2:2 and 4:4:4 settings of deep transform trees, PCM and low QPs
     - ffmpeg, header trace, round trip, record bin counts; record rules and
       their cover points for the 4:2:2 and 4:4:4 sets
   * - 126 transform-skip streams (each of the six tools alone and all
       together, three chroma formats, intra and inter, 8, 10 and 12 bits,
       with ``cu_qp_delta``) and 32 ``--random-ts-tools`` seeds
     - ffmpeg, header trace, round trip, record bin counts, record rules,
       picture record fields against the header trace, RDPCM and
       transform-skip bits of the coefficient records, and the tools' cover
       points (``dv/scripts/ts_records.py``)
   * - 11 of those streams with one tool flag flipped in the SPS or PPS
     - fail or give other CTU records (for the rotation and smoothing flags,
       the same CTU records)
   * - 46 fixed persistent Rice adaptation streams (three chroma formats,
       8, 10 and 12 bits, intra and inter, wavefronts with dependent slice
       segments, tiles, transform-skip tools, large levels) and 32
       ``--random-rice`` seeds
     - ffmpeg, header trace, round trip, record bin counts, record rules,
       ffmpeg's pictures equal to those of the twin stream with the flag
       written as 0, picture record bit 44 against the header trace, and the
       summary's Rice parameter fields (cRiceParam 14 and ``StatCoeff`` 56
       must be reached, ``dv/scripts/rice_records.py``)
   * - ``--range-tool`` streams, unsupported formats and bit depths, PPS
       transform-skip sizes above 32x32, ``CuQpDeltaVal`` just out of range
     - ``HDR_UNSUP``, ``HDR_PARAM`` and ``QP_DELTA`` where the interface
       specification gives them, and decoding without error for the six
       transform-skip tools and persistent Rice adaptation

The encoder and the decoder of the model share one syntax walker, so a rule
that both apply wrongly passes the round trip and is found only by ffmpeg.
ffmpeg reports few slips in the slice data by itself. It reports a
``CuQpDeltaVal`` out of range, which a slip soon produces, so the
transform-skip streams all code ``cu_qp_delta``. ffmpeg passes most wrong
Rice parameters silently, so every persistent Rice stream is encoded a second
time with ``--rice-twin``, which writes the flag as 0 and keeps every level,
and ffmpeg must decode both to the same pictures. The flipped-flag cases show
that the decoder reads each tool flag, which the round trip cannot show.
``make test_model_mutants`` plants 11 wrong transform-skip rules, one at a
time, in copies of the model and requires ffmpeg to report at least one of
the 90 fixed streams that each copy encodes. All 11 are found, the weakest
(``explicit_rdpcm_dir_flag`` coded after every ``explicit_rdpcm_flag``) in one
stream only, so a rule that the walker applies to few blocks can pass
unseen. It also plants 9 wrong persistent Rice rules and requires, for each,
a message from ffmpeg or pictures other than the twin's in at least one of
18 large-level Rice streams. A copy that skips the ``StatCoeff`` load at a
dependent slice segment cannot be found this way, because the walker's
counters already hold the stored values when a dependent segment starts, so
that rule is covered only by the RTL tests.

CABAC checker
-------------

``dv/scripts/cabac_check.py`` decodes every bin of the model's bin trace
again from the stream with an arithmetic decoder of its own, written from
ITU-T H.265 (9.3.2 and 9.3.4.3) apart from the model. It shares no code
with the model and reads only the stream, the header trace and the bin
trace, with the summary for jobs that stop on an error. The trace gives the
order of the bins, their kinds and the context index of each regular bin.
The checker supplies the context states, from its own initialization
tables, and the value of every bin, and fails on the first bin that differs
from the trace with the job, segment, CTU and bin count.

The checker finds the slice data of each segment after the byte alignment
of its header and after emulation prevention is removed, and places the
substreams by their entry points. It decides from the picture's tiles, the
wavefront rule and ``dependent_slice_segment_flag`` where the contexts are
initialized, stored and loaded, and requires the trace's ``I``, ``A`` and
``W`` lines at exactly those CTUs. Every substream must end, after
``end_of_subset_one_bit``, with its alignment bits on the byte at which the
next entry point starts, and every segment must end with its trailing bits
followed only by ``cabac_zero_words``. PCM samples are read from the stream
after the PCM alignment bits, and the decoder is started again after them.
At an ``L`` line the range is set to 256 and the following bins are decoded
as ordinary bypass bins.

The placement of every ``L`` is checked from the sub-block structure of the
trace. An ``L`` must follow the last greater-1 or greater-2 flag of a
sub-block and precede its first bypass bin. ``escapeDataPresent`` follows
from the flags (a second greater-1 flag of 1 or a greater-2 flag of 1), and
in a sub-block with 8 greater-1 flags from the number of coefficients,
which is the count of ``sig_coeff_flag`` bins of 1 plus the inferred last
and DC coefficients. The count must agree with the number of greater-1
flags and with the bypass bins of the sub-block, or the check fails. With
``--flags-only`` the checker leaves the sub-blocks of 8 greater-1 flags
undecided instead and reports how many there were. In a stream with
``cabac_bypass_alignment_enabled_flag`` equal to 1, a sub-block with escape
data must be aligned and no other may be. A segment that the model stops
with ``ALIGN_OFFSET`` must stop at a sub-block with escape data whose
``ivlOffset`` is 256 or more, at the CTU of the summary.

``make test_cabac_check``, on which ``make test_model`` depends, runs
``dv/scripts/cabac_streams.py``. It encodes the aligned streams of the
model test with the same options (the fixed streams, the stream of
``--range-tool 9``, the ``--bypass-align`` and ``--random-align`` seeds and
the five ``--align-offset`` streams), aligned streams with PCM, emulation
prevention at substream starts, ``cabac_zero_words`` and nonuniform tiles,
16 streams without alignment, four streams that the model stops on an error
and four libx265 streams. Every stream must pass the checker, and the
checker's aligned groups must equal the ``aligned_groups`` of the model's
summary. Each fixed aligned stream is also encoded with ``--align-twin``,
and the twin must pass the checker with exactly as many sub-blocks with
escape data as the stream has aligned groups. libde265, which implements
the alignment, must decode each aligned stream and its twin to the same
pictures. Its pictures differ from ffmpeg's in most of these streams, twins
included, at a small share of the samples (0.02% to 14%), so only its own
twin is compared. The target then plants faults in copies of two aligned
streams, and the checker must fail on each: a flipped regular bin, aligned
bypass bin and ``end_of_slice_segment_flag`` in the trace, an ``L`` moved
one bin later or earlier, dropped or added to a sub-block without escape
data, and a flipped bit in the slice data of the stream.

Coverage
========

``make coverage`` measures how much of the RTL the tests reach. It runs
every unit test and ``test_top`` in Verilator with ``--coverage-line`` and
``--coverage-user``, with the same stimulus, seeds and plusargs as
``make test``, then merges the data and checks it. The simulator counts no
line or branch coverage, so this target is the only measure of it.
``test_model`` runs no RTL and is left out.

Each test group runs its ordinary make target with ``SIM`` set to
``dv/coverage/vlsim.py``, which stands in for the simulator. It keeps one
Verilator build folder for each top level, parameter set and file list, and
Verilator's ``--skip-identical`` rebuilds it only when a source has changed.
Tests that share a build wait on its lock. The script runs the testbench
with ``+verilator+seed+N`` and writes one data file per run. An ``%Error``
line fails the run, as in the simulator, and so does a run longer than
``COV_RUN_LIMIT`` seconds of wall-clock time (600). Tests that share a build folder run in
order within their group, the two top-level builds are made first, and the
groups run in parallel (``COV_JOBS``, by default the number of cores).
The residual unit tests and the parts of ``test_res`` and
``test_res_abort`` (see Continuous integration) write files of their own
names, so each of them is a group. The shared test inputs (``make -j
test_prereqs``, with the stream sets of ``test_top``) are made before the
groups start. To run some groups alone, set ``COV_GROUPS`` to
them and ``COV_TOP_BUILDS`` to nothing when ``test_top`` is not among them.

``dv/coverage/report.py`` merges the data files with
``verilator_coverage --write``, exports them in lcov format with
``--write-info`` and annotates the sources with ``--annotate``. It takes
the figures from the merged data itself, because ``verilator_coverage``
keeps a point of every instance and every parameter set apart, and the
branch entries of its lcov export do not match the branch points one to
one. The results are under ``build/coverage``:

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``summary.txt``
     - line and branch figures in total and per file, every cover point
       with its count, and the exclusions with their reasons
   * - ``coverage.info``
     - lines and branches per source line, in lcov format
   * - ``annotated/``
     - the sources annotated by ``verilator_coverage``, with every point
       that no test reached marked
   * - ``uncovered.txt``
     - every line and branch that no test reached
   * - ``coverage.dat``
     - all runs merged
   * - ``logs/``
     - the log and exit status of every test

Only files under ``rtl/`` count. The memory macro models in
``rtl/common/macros`` and everything in ``dv/`` are left uninstrumented. A
point is folded over every instance, parameter set and test, so a line or
branch counts as covered when any engine reaches it in any test. The line
figure counts the source lines of Verilator's statement blocks, including
case items, and the branch figure counts the if, else and
conditional-operator arms.

The target fails when line or branch coverage is under 90% (``COV_MIN``),
when a test does not pass in Verilator or writes no data, when
``verilator_coverage`` fails or the merged data holds a line the report
cannot read, when the data holds no RTL point or no cover point, when an
exclusion has no reason or no longer matches its source line, when a cover
point is not hit, and when a file of ``dv/coverage/points`` is in no build.

Exclusions
----------

Exclusions are Verilator configuration: ``dv/coverage/coverage.vlt`` turns
coverage off with ``coverage_off -file ... -lines ...`` for each range that
no legal stimulus can reach. The comment above each rule gives its reason
and, in backquotes, text that must stay on the first line of the range.
The report fails when that text has moved, so an edit of the RTL cannot
make a rule hide other code. The summary lists every rule with its reason.

Cover points
------------

Cover properties and covergroups are read from the merged data, not from
the testbench, because Verilator returns 0 from ``get_coverage()``. The
summary lists every cover property and covergroup bin found in
``dv/checkers``, the testbenches and ``dv/coverage/points``, with its
count, and the target fails on any that is not hit. Each file in
``dv/coverage/points`` binds cover properties for the cases of the test
plan into one module, and ``vlsim.py`` adds it to every build that holds
that module. The target also fails when a file there appears in no build.
The stream cover points of the random top-level tests (encoder options,
record kinds, escape codes and the corner cases of the requirements) are
covergroups of the testbench in ``dv/tb/nel_stream_cov.sv``, described in
``dv/tb/README.rst``. The engine test's covergroup ``read_stop_cg`` in
``dv/unit/eng/tb_eng_model.sv`` holds
``corner_read_error_at_sub_block_close``, hit when a bitstream read error
stops a segment exactly at the model's bin count of the last coefficient
record written, and two bins for a stop between coefficient records and
before the segment's first one. Its covergroup ``align_cg`` holds the cover
points of bypass alignment at S2, listed under Engine tests of bypass
alignment.

Results
-------

The last passing run of ``make coverage`` was part of a ``make ci`` run at revision
``2f8510c`` (the RTL of ``0a2b7ec``) in a fresh clone with an empty
``HOME`` on eight cores, and took 1,106 s. Its longest groups were
``test_top`` (1,064 s), ``test_eng_model`` (1,020 s) and
``test_res_abort_closes`` (798 s). Every test passed in Verilator, every
cover point of the test plan was hit, and both figures are above the 90%
goal.

.. list-table::
   :header-rows: 1

   * - scope
     - lines
     - branches
   * - ``rtl/``
     - 98.70% (6163/6244)
     - 94.67% (3075/3248)

464 of the 464 cover points were hit, including the stream cover points of
the random top-level tests. In the header path the missed branches are
mostly the arms in which an element of a PPS or of a short-term set waits
for bytes, the arms of an element error that is not a cut, and an
end-of-sequence unit, which no header case holds. ``summary.txt`` gives the
figures per file, and ``uncovered.txt`` lists every point that no instance
reached. The annotated sources show each parameter set of a module apart,
so a line there can be marked for one build while another build reached it.

Mutants
=======

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy
of the tree and runs the row's test, which must fail. The rows are
deliberate test bugs drawn by ``dv/mutants/draw.py`` with ``shuf`` from a
fixed random source, half in control logic, each with an operator from a
fixed list, and they are never applied to the product. The first 30 rows
were drawn across the units. M31 and M32 were drawn later in the places of
M13 and M24, and six more were drawn with ``--add 6 --since v1.0`` on the
lines of the coding tree, intra syntax and SPS parser that changed for
4:2:2 and 4:4:4. For the transform-skip tools, M39 and M40 were drawn on
the changed lines of the header path, and M41 to M46 with ``--add 6
--since af43a6f`` on those of the residual unit, the coding tree and the
context store. For persistent Rice adaptation, M47 to M54 were drawn with
``--add 8 --since 876a424`` on the changed lines of the residual unit, the
context store and the SPS parser (none fell in the SPS parser). For bypass
alignment, M55 to M60 were drawn with ``--add 6 --since f548e13`` on the
changed lines of the arithmetic decoder, the bin core, the residual unit and
the header path (M55 fell on the long-term picture parser, whose MSB cycle
sum was moved a cycle later in the same revision). The table holds 60 rows.

Before the test, the run lints the faulty module in Verilator. A fault that
does not build counts as not built and fails the run, because a test that
fails to build kills nothing. A test that make reports as terminated or
killed by a signal from outside (for example when the run itself is
stopped) decided nothing either, so it counts as not run and fails the run,
and so does a test in which the simulator itself failed
(``tools/sim_crashed.sh``). A row whose drawn text is no longer found
counts as gone and fails the run too.

A row stays in the table for as long as the logic it was drawn on is in the
design. When an edit moves the drawn line, the run finds the drawn text at
the nearest line that holds it. When an edit rewrites the line or moves it
to another file, the row follows it with the same operator and test. The
table was edited in these ways since it was drawn.

.. list-table::
   :header-rows: 1

   * - rows
     - edit of the table
     - reason
   * - M02
     - drawn text rewritten, with the same operator on the same term
     - the tile-width terms of the CTU walk were widened by one bit
   * - M12, M27
     - moved from ``nel_ctu.v`` to ``nel_ctu_ctl.v``
     - the coding-tree phase control moved into ``nel_ctu_ctl``
   * - M19
     - moved from ``nel_ctu_cand.v`` to ``nel_ctu_cand_qt.v``
     - the quadtree candidates were split out of ``nel_ctu_cand``
   * - M07, M10, M23, M31
     - line numbers only
     - lines were added above them for 4:2:2 and 4:4:4
   * - M13
     - dropped, now restored on the line that does its job
     - the bound of ``num_positive_pics`` changed from 16 to 15, each less
       ``num_negative_pics``
   * - M24
     - dropped, now restored on the line that does its job
     - the bypass decoder was split into the pattern walk, suffix and
       level modules

M13 and M24 were killed by their tests before they were dropped. They came
back because a dropped row hides its fault from every later run while its
logic is still in the design. Each has its own id, operator and test again.
M13 is the greater-than to greater-or-equal fault on the bound of
``num_positive_pics`` in ``nel_hdr_rps``. M24 clears the flag that marks
the end of the second code of a pair, which ``t_be`` held in
``nel_res_byp`` and ``node_second_end`` holds in ``nel_res_byp_walk``.
M31 and M32 stay in the table as well.

Waivers
-------

``dv/mutants/waivers.tsv`` may name at most two rows of the table, each
with the reason it cannot change any output, and it names M53 and M54 in
this revision. A waived row is applied and run like every other row. If it
survives, it counts as waived and the run prints its reason. If it is
killed or proved, it counts as such, and the run notes that its waiver is no
longer needed. The run fails when the file names more than two rows or a
row that is not in the table.

M16 and M17 were waived as equivalent until this revision. M16 clears
``cand_self`` in the negative walk of a predicted short-term set, so the
entry of the reference picture itself reads entry ``ref_total`` of the
reference deltas, taken in four bits, instead of a zero delta. From a
reference set of at most 15 pictures that entry is the zero padding. The
interface specification takes up to 16 derived pictures, however, and from
a derived set of 16 pictures the index wraps to entry 0. A case of the
``errors`` set of ``make test_hdr`` derives a set of 16 pictures and
predicts from it in the SPS and in a slice header, and it kills M16. M17
sets the sign of a band offset of zero magnitude in ``nel_ctu_sao``. The
offset is zero with either sign, and the equivalence check now proves it,
as the next section describes.

Equivalent rows
---------------

A row whose fault cannot change any output is listed in
``dv/mutants/equivalent.tsv`` with the module that holds it. For such a row
the run still applies the fault to a copy and runs the test, and when the
test passes it proves the faulty module of the copy equivalent to the
module of the tree. The row counts as proved only when the proof passes,
and a proof that fails or cannot run fails the run, as a survivor does.

By default the proof is made with eqy, which reads both modules with Yosys
and read_slang, and takes their submodules from the ``rtl`` folders of
their own trees (``nel_ctu_byp`` for M17). Before matching, memories are
mapped to registers and every name other than a port or a register output
is hidden, so the two modules are compared at their ports and registers.
The proof of M17 takes about a minute. With ``offset_neg = k >= 1`` in
place of the fault, the same check fails on three bits of
``rec_comp_words``.

Where the modules agree only in the states that the module reaches, the row
also names a bound checker whose assertions describe those states, and the
formal run that proves them (``make formal_<unit>.<task>``). The run then
makes that proof on the module of the tree first. It reads both modules as
eqy does, takes the checker's assertions on the module of the tree as
assumptions, and cuts every register into an input for its present value
and an output for its next value. A SAT check then shows that the two
modules give the same outputs and the same next state in every state and
for every input that the assumptions allow. Because the assertions hold in
every cycle after the first reset cycle, two copies that start from the
same state stay in the same state. The check fails when the assumptions
allow no state at all, and a check longer than ``MUTANT_PROOF_LIMIT``
seconds (900) fails too.

M32 adds a fifth pass to the loop in
``nel_res_byp_suffix`` that picks the raise rows of the four codes, and
that pass writes an element that does not exist. It passes
``make test_res`` and eqy proves it equivalent.

M33 adds the same kind of pass to the loop in ``nel_ctu_ipm`` that copies
the chroma mode of a CU with one chroma mode to all four partitions. The
simulator ignores the write of element 4. Yosys narrows the address to two
bits and reads it as a write of element 0, and eqy then fails in its
induction step from a chroma step whose partition counter ``pu_reg`` is not
0 in a CU with one chroma mode (counter 3 in a 4:2:2 CU). With the counter
at 0, the extra write stores the value that element 0 takes anyway. The
bound checker ``nel_ctu_ipm_chk`` asserts that the counter is 0 in the
chroma step unless the CU is an NxN CU in 4:4:4 (``a_chroma_single``). The
module's ports alone do not ensure this, because a change of ``cu_nxn`` or
``chroma_format`` in the middle of the chroma step reaches the state, so
the checker also asserts that both inputs hold through the step
(``a_geometry_held``). Both are checked in reset cycles too, since the
chroma step writes its array in a reset cycle.
``make formal_nel_ctu_ipm.prove`` proves ``a_chroma_single`` by PDR,
unbounded, with ``a_geometry_held`` taken as an assumption. The simulator
checks both assertions in every test that builds the coding tree, from
``make test_ctu`` to the top-level tests. M33 is therefore proved
equivalent for any parent that holds the CU geometry through the chroma
step, as ``nel_ctu`` does in ``make test_ctu``, ``make test_ctu_random``
and ``make test_ctu_errors``. With ``MUTANT_IDS="M32 M33"``,
``make mutants`` takes about five minutes, most of it in the two tests. The
invariant proof of M33 takes about a second and its SAT check 30 to 40
seconds.

Running the table
-----------------

``make mutants`` runs every row of the table, and ``make ci`` runs it with
the tests of ``MUTANT_TESTS``. A row whose test is not in that list counts
as not run and fails the run. ``MUTANT_IDS`` limits a run to the rows it
names (for example ``MUTANT_IDS="M32 M33" make mutants``) while you work on
them, and an id that is not in the table fails the run. The last line gives
the rows killed, proved equivalent, waived, survived, not proved, gone, not
built and not run, and the number of rows selected and in the table. The run
passes only when every selected row is killed, proved or waived.

The eight rows drawn for persistent Rice adaptation were first run on their
own. M47, M48, M49 and M51 were killed, and M52 was proved equivalent (its
extra loop pass writes element 4 of a four-bit vector, which is ignored).
M51 first crashed the simulator: the residual test failed its counter
check more than 20 times and finished from inside the failing check, which
the simulator did not survive. The test now stops at the next cycle, and
M51 is killed by the counter check. M50 survived at first. It makes the
bypass decoder treat every code as one that may overflow, which only adds
waits. The residual unit test now checks, from the generator's marks of
every code, that a block waits with reason ``RECORD`` after a sub-block only
when a prefix came near the overflow length of its Rice parameter, and M50
fails that check. M53 and M54 survived and are waived, each with its reason
in ``dv/mutants/waivers.tsv``: M53 removes a clear of the first-code flag
that every sub-block load repeats, and M54 reads the second-code flag of a
neighbouring node of the pattern walk, which differs from the parent's only
on paths where no error bin can change. The equivalence check cannot prove
either on its module alone, because the module's ports allow inputs that the
residual unit never gives.

The whole table of 54 rows was run by ``make ci`` on ``f50b1bb``, whose
RTL is that of this revision: 48 rows killed, M17, M32, M33 and M52 proved
equivalent, M53 and M54 waived, in 1,057 s with the proofs of ``make
formal`` beside it. The table of 46 rows was run on ``8a9f97e``, the
revision before persistent Rice adaptation: 43 rows killed, M17, M32 and M33 proved
equivalent, none waived, in 21 minutes with ``JOBS=4``. M46 survived a first run of its own,
because the residual unit test let S2 fire in every ``tb_valid`` cycle and
so never entered ``P_START``. Four new ``test_res`` runs hold the handoff
there on a share of the blocks, and M46 is killed by them.

Continuous integration
======================

``make ci`` is the test command of the README. It runs the steps below in
order and ends with one summary line. ``JOBS`` sets how many jobs a step
runs at a time, by default the number of cores.

.. list-table::
   :header-rows: 1

   * - step
     - what runs
   * - lint and elab
     - ``make lint`` and ``make elab``
   * - shared test inputs
     - ``make -j test_prereqs``: the reference model, the file lists, the
       stream sets of ``test_top`` and the streams of the engine test
   * - tests
     - every target of ``make test``, ``JOBS`` at a time, each with
       ``make -k`` so that a failing part of a test does not stop its
       other parts
   * - mutants and formal
     - ``dv/mutants/run.sh`` on the rows of ``MUTANT_TESTS``, and
       ``make -j formal`` beside it
   * - known failures
     - ``make test_top_known`` when ``TOP_KNOWN`` names a test
   * - coverage
     - ``make coverage``, stopped after 4,500 s

The proofs run beside the mutants because the last rows of the mutant table
leave cores idle. The rows of ``dv/mutants/equivalent.tsv`` are queued first,
since each runs its whole test and then a proof. ``make test_model`` checks
its generated streams ``MODEL_JOBS`` at a time (4 by default), each into
files of its own, and counts their checks as before.

Parts of the residual tests
---------------------------

``test_res`` and ``test_res_abort`` are split into parts, and each part is
a make target and a coverage group of its own. ``make test_res`` runs the
parts of ``RES_PARTS`` one after another and adds up their runs, and
``make -j3 test_res`` runs them side by side. The same holds for
``RES_ABORT_PARTS``. The parts share the run folder (``build/res/main`` or
``build/res/abort``), and every run keeps its file names, seed and
plusargs.

.. list-table::
   :header-rows: 1

   * - target
     - runs
   * - ``test_res_gen``
     - ``RES_GEN_RUNS``
   * - ``test_res_gen_abort``
     - ``RES_GEN_ABORT_RUNS``
   * - ``test_res_ts``
     - ``RES_TS_RUNS``
   * - ``test_res_start``
     - ``RES_START_RUNS``
   * - ``test_res_rice``
     - ``RES_RICE_RUNS``
   * - ``test_res_rice_model``
     - ``RES_RICE_MODEL_RUNS``
   * - ``test_res_align``
     - ``RES_ALIGN_RUNS``
   * - ``test_res_align_model``
     - ``RES_ALIGN_MODEL_RUNS``
   * - ``test_res_model``
     - ``RES_MODEL_RUNS``, ``RES_FORMAT_RUNS``, the model streams again
       with ``RES_B2B_MODEL_PCT``, and ``RES_X265``
   * - ``test_res_b2b``
     - ``RES_B2B_RUNS`` and ``RES_B2B_ABORT_RUNS``
   * - ``test_res_abort_escapes``
     - ``RES_ABORT_RUNS``
   * - ``test_res_abort_closes``
     - ``RES_CLOSE_RUNS``

A new run list goes into the recipe of exactly one part. A new part needs
its target, its name in ``RES_PARTS`` or ``RES_ABORT_PARTS``, and a group in
``COV_GROUPS`` of ``dv/coverage/coverage.mk``, placed by its length so that
the longest groups start first.

Run time
--------

The last ``make ci`` that passed, on ``2f8510c`` in a fresh clone with an empty
``HOME`` on eight cores, passed in 2,292 s: lint and elab in 23 s, the
tests in about 560 s, the mutants in 575 s with the proofs beside them
(241 s), and the coverage in 1,106 s. The two tests of
``dv/known_failures.txt`` failed as listed there. The coverage step waits
on its ``test_top`` and ``test_eng_model`` groups. A run of an earlier
revision used 498 minutes of processor time, so ``make ci`` cannot finish within the
half hour aimed at on eight cores, however it is arranged. The residual
tests run as parts of their own (``test_res_gen``, ``test_res_ts`` and the
others of ``dv/unit/res/unit.mk``), each a coverage group, so that no group
waits on the whole residual suite.
