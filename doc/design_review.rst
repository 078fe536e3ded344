=============
Design review
=============

The architecture was reviewed before design work by reviewers who had no
part in it. They worked concrete cases through it and reported faults they
could show. A second review of the plan added cases 14 to 17. The table
keeps each failing case, its severity, the fix, and the test or run that
covers it. A test named here runs in ``make test`` unless the entry says
otherwise.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - Two remaining levels in one sub-block, the first raising ``cRiceParam`` from 0 to 1. If debinarization updates the parameter a cycle after S1 chose the next suffix length, the suffix bin is decoded as the next element.
     - high
     - The bypass FSM beside S2 owns the remaining-level state (Rice parameter, prefix counter, suffix accumulator) and updates it at the edge where its bins resolve.
     - ``test_res``: generated blocks with back-to-back Rice changes at every bin offset of a 4-bin cycle, checked against an independent binarizer.
   * - 2
     - Two 8x8 skip CUs side by side. S1 builds ``cu_skip_flag`` of the second while the first CU's skip bin is still in S3, so the left neighbour is stale.
     - high
     - Every value S1 reads is updated by the FSM at the edge where its bin resolves. Values that can only be built later stall S1, and the stall is counted.
     - ``nel_ctu_chk`` asserts that no ``split_cu_flag`` or ``cu_skip_flag`` context is read in the cycle its neighbour entry is written; ``test_ctu_random`` replays random P and B streams and ``test_ctu_x265`` libx265 default-GOP streams.
   * - 3
     - A level of 40 at Rice 0 is 14 bins, a level near 32767 is 32 bins, eight cycles. Two cycles of escape state are not enough.
     - medium
     - A prefix counter to the limit of 32 and a 32-bit suffix accumulator carried across any number of cycles.
     - ``test_res``: maximum-length escapes starting at each bin offset and split across two bypass groups.
   * - 4
     - With a default GOP the first intra picture holds most of 16 pictures' bins, so picture-parallel decoding cannot reach 3.4 bins per cycle.
     - high
     - The aggregate target is measured on 16 consecutive pictures of intra-only QP 22 natural streams, with 0.95 bins per busy cycle per engine there. The default-GOP figure is reported without a target.
     - ``make perf`` on the large build: 16 intra-only QP 22 pictures per source with 200-cycle latency and write ready withheld on a quarter of cycles (README).
   * - 5
     - With one ring for jobs and completions, software could queue fewer than 32 jobs while others were in flight.
     - medium
     - A 32-entry command queue freed when the scheduler takes a job, and a separate 32-entry completion ring allocated at that moment.
     - ``test_csr``, the ``nel_csr`` proofs of ``make formal``, and ``test_top`` (tests ``queues`` and ``ring``: 32 jobs held in the ring while 32 wait in the queue, with pictures in flight).
   * - 6
     - A missing independent segment left a gap of CTUs with no error, and a dependent segment after it restored another picture's contexts.
     - high
     - Expected-next-address tracking in the sequencer, dependent segments with no independent segment before them marked bad, a valid flag on the dependent-slice storage.
     - Sequencer directed cases in ``test_eng`` (bad record, dependent segment skipped, gap, address below the expected one). The top-level test ``damaged`` drops a segment and sends an address backward.
   * - 7
     - A damaged last slice keeps decoding ``end_of_slice_segment_flag`` as 0 past the last CTU.
     - medium
     - ``end_of_slice_segment_flag`` equal to 0 on the picture's last CTU is ``END_MISSING``.
     - ``test_ctu_errors`` (``end_of_slice_segment_flag`` 0 on the last CTU), and ``nel_ctu_chk`` asserts that no CTU address reaches the picture size.
   * - 8
     - After a read error, the next request on the same stream received the failed request's remaining data.
     - medium
     - An error response puts the stream into the flush state until all its issued bursts have returned.
     - ``test_fetch``, the ``nel_fetch`` proofs of ``make formal``, and ``test_top`` (tests ``read_error`` and ``read_errors``: an error on the header, bitstream and descriptor streams with another burst outstanding, then a good job).
   * - 9
     - An error late in a large CTU is found after its CTU record has gone to memory, and records are never rewritten.
     - medium
     - Each CTU ends with a CTU end record that carries its status, and the slice end record governs the whole segment (case 14).
     - ``test_eng`` (error abort and bitstream read error cases check the bad CTU end record).
   * - 10
     - A 4096x8640 picture passed the width check and wrapped the row counters.
     - medium
     - ``MAX_PIC_HEIGHT`` beside ``MAX_PIC_WIDTH``, and the header path rejects either being exceeded.
     - ``test_hdr``: pictures one CTU over each limit, with 64x64 and 16x16 CTBs; ``test_top`` (tests ``limits_large`` and ``limits_small``): pictures at each build's width with 16x16 CTBs decoded, and one CTB wider or taller rejected.
   * - 11
     - Each picture waited for header writes, descriptor reads and bitstream reads in turn, about 450 cycles per picture and 230 per slice segment.
     - high
     - The header path moves on after issuing its last write, a ready-picture queue waits for write responses, each engine has one pending dispatch, streams its header section in one read, and reads the next segment's record and data ahead.
     - ``test_sched``, ``test_eng_model`` (pictures handed over while the previous one decodes), ``test_top`` test ``large``, ``test_eng_startup``, which reports the start-up cycles per picture and per segment at 200-cycle read latency, and the top-level test ``startup``, which reports them at the top with and without a pending picture.
   * - 12
     - Skipped CUs at one word per field cost about 5 bytes per bin, so four engines in skip regions need about 19 bytes per cycle against 12.
     - medium
     - Compact records: a one-word skip CU, a one-word CTU record with SAO off or merged, small records in one word.
     - ``make perf``: 0.62 record bytes per bin at QP 22 and 0.92 at QP 37 (README).
   * - 13
     - The S1 index logic plus a 154-entry read, and the first bypass cycle's range multiples, each approach the whole period at the slow corner.
     - medium
     - S1 starts from registered state and ends at the context read, with the ``rangeTabLps`` lookup in S2. S2 resolves the regular bin for all four range quarters before selecting one, and the first cycle of a bypass group after a range change decodes one bin by a single comparison while the multiples are registered.
     - ``make gate_netlist`` on the small build, which meets 2,222 ps with the 33 ps of margin asked, ``make synth`` on the large build, which meets 2,222 ps with 11 ps beyond the 33 ps asked, ``make synth_paths``, which meets it with 100 ps asked on every path into the S2 registers and from the decoder into the owners, and ``make pnr`` on every layout unit at both corners (``doc/signoff.rst``).
   * - 14
     - A flipped bit desynchronizes the decoder at CTU 10 of 100, every value stays legal until CTU 60, and CTUs 10 to 59 have good CTU end records.
     - high
     - The slice end record governs every CTU of its segment. A back end must not use a segment's CTUs before it has read a good slice end record.
     - The interface specification (CTU section), ``test_eng`` and the top-level test ``damaged``.
   * - 15
     - An engine decoding picture A's last segment has started picture B's descriptor read. A's segment overruns, the flush of all streams drops B's picture record, and the engine waits forever.
     - high
     - A slice error flushes only the bitstream stream. After a read error on the descriptor stream the sequencer asks again from the saved address of the next record it needs.
     - ``test_eng_model`` (descriptor read errors at several points, with a pending picture) and ``test_eng`` (bitstream read error).
   * - 16
     - Slice A's damaged end flag lets it run into slice B's CTUs, and B is then rejected because its address is not higher than expected.
     - high
     - The next segment's first CTU is the current segment's limit, read ahead from its record, also ahead of more than 16 entry points. Reaching it without an end flag is ``END_MISSING``, raised before any record of that CTU is written.
     - ``test_ctu_errors`` (the walk reaching ``seg_limit_ts``, with and without tiles), ``test_eng`` (the limit of segments with up to 19 entry points), ``test_eng_model`` (segments with 18 and 19 entry points, with wavefronts and with tiles, whose last end flag is missing), and ``test_top`` (``entry_damaged_small``, ``entry_damaged_large``, and ``random_end_missing_records``, in which every record of the CTU without its flag is written).
   * - 17
     - A 32x32 PCM CU's record is 1,536 bytes. Its length word reaches memory before its samples, the slice is truncated, and the back end skips the stated length into the next slice.
     - high
     - CTU-section records are at most 8 words, PCM samples go in records of at most 16 samples, and the writer commits a record only when its last word arrives and discards an unfinished one.
     - ``test_out`` and the ``nel_out`` proofs of ``make formal`` (a dropped word is never written).

Range extensions
================

The plan for the range extensions was reviewed in the same way before that
work started. The table keeps its findings. The block decodes 4:2:2 and
4:4:4 streams up to 12 bits so far, with the transform-skip tools,
persistent Rice adaptation and bypass alignment, and rejects a parameter
set that turns on any other tool of the SPS or PPS range extension with
``HDR_UNSUP``. The fixes of X1, X5, the bypass-alignment part of X3 and the
persistent-adaptation part of X4 are built, and those of the other parts of
X3 and X4 are planned but not built.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - X1
     - Persistent Rice adaptation with ``StatCoeff[2]`` at 16 starts a sub-block at k = 4, and a first level of 60 raises k to 5. An update capped at 4, as in version 1, reads the next code with the wrong k and the slice loses sync.
     - high
     - The sub-block starts at ``StatCoeff[sbType] / 4`` and raises k without a cap when ``persistent_rice_adaptation_enabled_flag`` is 1, as in H.265 9.3.3.11. Built.
     - ``test_eng_model`` (the ``rice_`` streams, whose counters reach 21 or more, with wavefronts and dependent slice segments in some, so that a sub-block starts at k = 4 with a first value of at least 48 and a later one starts at k = 5, as the model's summary shows) ``test_ctu_random`` (the ``rrice_`` replays), the persistent Rice parts of ``test_res`` (every ``sbType`` counter at 56 and cRiceParam 14), and the top-level ``rice_tools``, ``rice_sync``, ``random_rice`` and ``random_rice_inter``.
   * - X2
     - A 4:4:4 CU of 64x64 split down to 4x4 transform blocks codes ``cbf_cb`` at transform depth 4 with ctxInc 4, which a four-entry cbf group does not have, so it reads a neighbouring element's context.
     - high
     - The fifth ``cbf_cb`` and ``cbf_cr`` context, at index 154 with the init value 154 for every initType.
     - ``test_ctu_random`` and ``test_eng_model`` (64x64 4:4:4 streams, one with wavefronts), ``test_model`` (context 154 must appear in the traces), and ``random_rext_depth4`` in ``test_top`` with the cover point ``corner_cbf_depth4_444``.
   * - X3
     - ffmpeg implements neither extended precision nor bypass alignment and decodes no bit depth above 12, so a misreading shared by the model's encoder and decoder would pass every check.
     - medium
     - libde265 as a second decoder, and a second implementation of the binarization and alignment of those tools written apart from the model. Built for bypass alignment: ``dv/scripts/cabac_check.py`` decodes every bin of the model's bin trace again with an arithmetic decoder and context tables of its own, applies the alignment, and checks where each alignment sits. Extended precision and bit depths above 12 are rejected.
     - ``make test_cabac_check`` (on which ``make test_model`` depends): 194 streams, 79 of them aligned, with 75,279 aligned groups, all agreeing with the model; libde265 decodes each fixed aligned stream to the pictures of its twin without alignment; the checker fails on each of 16 planted faults. Every other accepted stream has a bit depth of 8 to 12 and is checked by ffmpeg, except the 11-bit random streams, which ffmpeg refuses and only the model checks.
   * - X4
     - With k = 4, or k = 14 under persistent adaptation, 22 to 32 prefix ones give a suffix of 33 bits or more. A 32-bit accumulator wraps and a damaged code lands on a small legal level.
     - medium
     - A code whose level cannot fit the coefficient range raises ``PREFIX_LIMIT`` at the prefix bin that shows it, for any Rice parameter, so nothing is accumulated past the register width. Built for every accepted stream.
     - ``test_res_wrap`` and ``random_level_wrap`` in ``test_top``, and for persistent adaptation ``test_res_wrap`` and the damaged ``rice_prefix`` streams of ``test_eng_model``, which raise ``PREFIX_LIMIT`` at k = 14 and at k above 4 at the bin of the model. The extended-precision case comes with that tool.
   * - X5
     - After alignment the range is 256, but the next bypass bins still come from the offset register. Reading them as raw stream bits returns the wrong first bins.
     - medium
     - Aligned bins go through the normal bypass path with the range at 256, and their first bins are bits of the offset register. Built.
     - ``test_bin`` (aligned groups against the unit's own arithmetic encoder, right after regular bins and split across cycles, and ``ALIGN_OFFSET``), ``test_eng_model`` (the ``align`` run, which follows the model's bin trace and checks the align bit of every bypass operation), ``test_model`` and ``test_cabac_check`` (the independent checker), and the top-level ``align_`` and ``random_align`` tests.
