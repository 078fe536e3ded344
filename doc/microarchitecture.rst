=========================
Nellore-CABAC microarchitecture
=========================

The block is one clock domain. A job flows from ``nel_csr`` through
``nel_sched`` to the header path (``nel_nal`` in header mode and
``nel_hdr``), which writes the header section through ``nel_out``. The
scheduler then dispatches the picture to an engine (``nel_eng``), whose
sequencer reads the header section back through its descriptor stream and
decodes every slice segment. Shared constants live in
``rtl/include/nel_defs.vh``. Every unit boundary below is a valid/ready
handshake unless stated otherwise, with the usual rule that a transfer
happens in a cycle where both are high, that ``valid`` never waits for
``ready``, and that payload is stable while ``valid`` is high and
``ready`` is low.

Units and boundaries
====================

Command path: ``nel_csr`` to ``nel_sched``
------------------------------------------

.. list-table::
   :header-rows: 1

   * - signal
     - dir (csr)
     - meaning
   * - ``cmd_valid``, ``cmd_ready``
     - out, in
     - head job of the command queue; ``cmd_valid`` is high only while the completion ring has a free slot
   * - ``cmd_bs_addr``, ``cmd_bs_len``, ``cmd_rec_addr``, ``cmd_rec_size``, ``cmd_tag``
     - out
     - job fields (address width ``AXI_ADDR_WIDTH``, lengths 32 bits, tag 16)
   * - ``cmd_slot``
     - out
     - 5-bit ring slot allocated to the job by the transfer
   * - ``cpl_valid``
     - in
     - one-cycle write of a completion into slot ``cpl_slot``; never blocked
   * - ``cpl_slot``, ``cpl_error``, ``cpl_err_ctu``, ``cpl_engine``, ``cpl_bytes``, ``cpl_bins``, ``cpl_cycles``, ``cpl_rec_bytes``
     - in
     - completion fields, widths as in the register map
   * - ``hdr_busy``, ``eng_busy[NUM_ENGINES-1:0]``
     - in
     - for ``STATUS``
   * - ``cnt_*[NUM_ENGINES-1:0]``
     - in
     - per-engine counter increments each cycle: ``cnt_busy``, ``cnt_trm``, ``cnt_pf_stall``, ``cnt_fd_stall``, ``cnt_rc_stall`` one bit each, ``cnt_reg`` one bit, ``cnt_byp`` three bits (0 to 4) per engine

Header path: ``nel_sched`` to ``nel_hdr``
-----------------------------------------

``job_valid``/``job_ready`` with ``job_bs_addr``, ``job_bs_len``,
``job_rec_addr``, ``job_rec_size``, ``job_slot``. The header path takes one
job at a time. ``hdr_done_valid`` (one cycle, never blocked) reports the
job's slot, ``hdr_done_error`` (8 bits, nonzero when the job must not be
dispatched), ``hdr_done_bytes`` (bytes scanned), ``hdr_done_hdr_len`` (header
section length in bytes), ``hdr_done_seg_count`` (slice segment records,
10 bits). ``hdr_done_valid`` is raised when the header path has issued the
``CLOSE`` of the header section to ``nel_out``; the header path may then
take the next job. The scheduler waits for ``nel_out``'s ``done`` of the
header source before it dispatches the picture. The header path sends the
``OPEN`` and ``CLOSE`` of a header section for every job, also for one that
fails, so every job gets exactly one ``done`` of source 0.

Dispatch: ``nel_sched`` to ``nel_eng``
--------------------------------------

``disp_valid``/``disp_ready`` per engine with ``disp_slot``,
``disp_rec_addr``, ``disp_rec_size``, ``disp_hdr_len``,
``disp_seg_count``. ``disp_ready`` is high while the engine has its
pending-dispatch register free, and it must not fall while the engine has
no dispatch to take. The scheduler offers each ready picture to the
lowest-numbered idle engine that can take it. An engine is idle when every
picture dispatched to it has reported its end on ``eng_done_valid``, so it
decodes nothing and holds no pending picture. When no engine is idle, the
picture goes to the lowest-numbered engine whose ``disp_ready`` is high. In
both cases the engine must have fewer than four jobs whose completion has
not been written. ``eng_done_valid``
(one cycle, never blocked) reports ``eng_done_slot``, ``eng_done_error``,
``eng_done_err_ctu``, ``eng_done_bins``, ``eng_done_cycles`` when the
engine has issued the ``CLOSE`` of the picture's CTU section. The
completion is written into the ring when both the engine's report and
``nel_out``'s ``done`` for that engine source have arrived, and the error
reported is the first of header error, engine error and writer error.

Read streams: requester to ``nel_fetch``
----------------------------------------

Stream 0 is the header path. Stream ``1 + e`` is engine ``e``'s bitstream
and stream ``1 + NUM_ENGINES + e`` its descriptor stream. ``ARID`` is the
stream number. Per stream:

.. list-table::
   :header-rows: 1

   * - signal
     - dir (requester)
     - meaning
   * - ``rq_valid``, ``rq_ready``, ``rq_addr``, ``rq_len[31:0]``
     - out, in, out, out
     - a byte range; ``rq_ready`` is high when the stream has room for one more range (one current and one queued); a range of zero bytes is accepted and delivers nothing
   * - ``rd_valid``, ``rd_ready``, ``rd_data[127:0]``, ``rd_keep[15:0]``, ``rd_last``, ``rd_err``
     - in, out, in, in, in, in
     - the range's bytes as 16-byte aligned beats; byte ``i`` of the beat is at address ``beat_addr + i`` and sits in ``rd_data[8i+7:8i]``; ``rd_keep`` marks the bytes of the range (contiguous); ``rd_last`` marks the range's last beat; ``rd_err`` marks a beat whose burst got an error response; it comes with ``rd_last`` high and ``rd_keep`` zero, and the stream then delivers nothing more of that range or of the queued one and enters flush
   * - ``fl_req``, ``fl_busy``
     - out, in
     - ``fl_req`` (one cycle) drops the queued range and the rest of the current one; ``fl_busy`` stays high until every burst already issued on the stream has returned; ``rq_ready`` is low while ``fl_busy`` is high

A range of zero bytes returns no beat and no ``rd_last``, so a requester
must never wait for one. The header path requests nothing for a job whose
``CMD_BS_LEN`` is 0 and ends its access unit at once, so the job completes
with ``HDR_NO_SLICE``. The engines never request an empty range. The
header path marks a slice segment bad when its slice data is empty, and a
bad segment's bytes are not read. A descriptor range runs to the end of the
header section, or 64 bytes past the end when the reader is already
there.

Bursts are 256-byte aligned pieces of a range (64-byte for descriptor
streams), at most 16 beats, issued only when the stream's landing buffer has
room for the whole burst, so ``m_axi_rready`` is always high outside reset.
Every stream may have four bursts outstanding. A descriptor stream thus
receives up to 256 bytes per read round trip. A segment starts once the
record after it is read, and for pictures without a scaling-list record or
long entry-point lists the header section up to the second slice segment
record fits in those 256 bytes, so an idle engine starts its first segment
after one round trip. Arbitration between streams is round robin.

After an error response ``fl_busy`` rises in the cycle after the failing
beat arrives and stays high until the error beat has been taken and every
burst issued on the stream has returned. Every range accepted before the
error beat is taken is dropped, so the requester asks again for whatever it
still needs once ``fl_busy`` is low. The beats delivered before the error
beat are good data of the range.

.. list-table::
   :header-rows: 1

   * - requests that meet
     - outcome
   * - ``fl_req`` in the cycle a beat is taken
     - the beat is delivered, and the flush applies after it
   * - ``fl_req`` in the cycle a range is accepted
     - the range is dropped with the others
   * - ``fl_req`` while a beat waits with ``rd_ready`` low
     - the beat is withdrawn, so ``rd_valid`` falls without a transfer
   * - ``fl_req`` while an error beat waits
     - the flush takes over and the error beat is dropped
   * - ``fl_req`` with no burst in flight
     - ``fl_busy`` is high for one cycle

Record streams: source to ``nel_out``
-------------------------------------

Source 0 is the header path, source ``1 + e`` engine ``e``.

.. list-table::
   :header-rows: 1

   * - signal
     - dir (source)
     - meaning
   * - ``rs_valid``, ``rs_ready``
     - out, in
     - one stream item per transfer
   * - ``rs_kind[1:0]``
     - out
     - ``WORD``, ``OPEN``, ``CLOSE`` or ``DROP`` (``nel_defs.vh``)
   * - ``rs_data[63:0]``, ``rs_last``
     - out
     - with ``WORD``: a record word, ``rs_last`` on the last word of a record
   * - ``rs_base``, ``rs_size``, ``rs_offset``
     - out
     - with ``OPEN``: record buffer base, size in bytes, and the byte offset of the first word (0 for the header path, the header length for an engine)
   * - ``done_valid``, ``done_bytes[31:0]``, ``done_error[7:0]``
     - in
     - in the second cycle after the last write response of a job whose ``CLOSE`` was accepted: the bytes of the records committed from ``OPEN`` to ``CLOSE`` and 0, ``AXI_WRITE`` or ``REC_OVERFLOW`` (the first detected)
   * - ``rs_stall``
     - in
     - for counters: the source has an item and ``rs_ready`` is low

``nel_out`` commits a record only when its last word arrives. ``DROP``
discards the words of an unfinished record. The first word of a record gives
the number of words that follow it ([19:8]), and the source must end the
record on exactly that word. The record is checked against the buffer end at
that first word: a record whose whole length does not fit between the
current offset and the buffer end is discarded, and so is everything after
it up to ``CLOSE``, and the job's ``done_error`` becomes ``REC_OVERFLOW``.
The check is made even when the record would later have been dropped.
Committed words are packed per source into 256-byte aligned bursts. A
partial burst is written when ``CLOSE`` arrives, with ``WSTRB`` covering only
the words written. No byte is written twice. A source may send the ``OPEN``
of its next job before the ``done`` of the previous one; ``nel_out`` keeps the
``done`` reports in order per source.

An ``OPEN`` is held until the previous job's words have all left the packing
buffer. A ``WORD`` or ``DROP`` outside a job and a ``CLOSE`` without ``OPEN``
are discarded, and words of a record left unfinished at ``CLOSE`` are
dropped.

The packing buffer holds 64 words. A record longer than that can only be
written before its last word arrives, so when the buffer holds nothing but
one unfinished record and no burst can be formed, the words received so far
are committed. Such a record has already been checked to fit, so an overflow
never cuts it. A source must not drop a record of more than 32 words or
leave one unfinished at ``CLOSE``, since its words may already be in memory.
The header path never does, and records of the CTU section (at most 8 words)
are never committed early.

Header mode of ``nel_nal`` to ``nel_hdr``
-----------------------------------------

.. list-table::
   :header-rows: 1

   * - signal
     - dir (nal)
     - meaning
   * - ``nu_valid``, ``nu_ready``
     - out, in
     - a new NAL unit: ``nu_type[5:0]``, ``nu_layer_id[5:0]``, ``nu_tid[2:0]`` (``nuh_temporal_id_plus1 - 1``), ``nu_addr`` raw address of the first NAL header byte, ``nu_end`` raw address one past its last byte after trailing zero bytes are stripped; it is offered once the NAL end is known or the unit is longer than the window, see below
   * - ``win_valid``, ``win_data[31:0]``, ``win_count[2:0]``, ``win_addr``
     - out
     - up to four RBSP bytes of the current NAL unit after its two header bytes, the first in bits [31:24]; ``win_addr`` is the raw address of the first; ``win_count`` is 1 to 4
   * - ``win_take[2:0]``
     - in
     - bytes consumed this cycle, at most ``win_count``; consumed bytes leave the window at the edge
   * - ``win_end``
     - out
     - the window holds the last RBSP byte of the unit (in position ``win_count - 1``)
   * - ``skip``
     - in
     - one cycle: discard the rest of the current unit at up to 16 raw bytes per cycle and offer the next ``nu``
   * - ``au_done``, ``au_err``
     - out
     - the access unit's bytes are exhausted; ``au_err`` when it ended with a read error

Because the NAL end must be known when ``nu`` is offered, ``nel_nal`` looks
ahead for the next start code. Slice segment units can be long, so for a
unit whose end is not found within 64 raw bytes ``nel_nal`` offers ``nu``
with ``nu_end`` unknown (``nu_end_valid`` low) and raises ``nu_end_valid``
with the value later, before ``au_done``; ``nel_hdr`` needs ``nu_end`` only
for the slice segment record, which it writes after skipping the payload.

``nu_end`` and ``nu_end_valid`` describe the unit of the last ``nu``
transfer. They change only at a ``nu`` transfer (to the new unit's end when
it is already known, else ``nu_end_valid`` goes low) and when the current
unit's end becomes known (``nu_end_valid`` rises and stays high). While the
next unit is offered they still describe the current one, so you read the
end of a skipped unit before you accept the next ``nu``. A unit of at most
64 bytes has ``nu_end_valid`` high from the cycle after its transfer. The
skip of a unit completes only once its end is known, so ``nu_end_valid`` is
high whenever the next unit is offered or ``au_done`` is high.

The window of the current unit opens after the ``nu`` transfer. When
``win_end`` is high while ``win_valid`` is low, the unit has no RBSP bytes
left (all were taken, or the unit ends inside its two header bytes). The
next ``nu`` is offered only after ``skip``, so you give ``skip`` once for
every unit, whether or not you took all its bytes. A unit shorter than its
two header bytes is still offered, with ``nu_end`` below ``nu_addr + 2`` and
the missing header bytes read as zero (``HDR_TRUNC`` for the header path).
A start code in the last byte of the access unit opens an empty unit, which
is offered without waiting for its beat, because the access unit has none.
``au_done`` (with ``au_err``) is a level, raised after the last unit was
skipped and held until the next ``start``. A ``start`` abandons whatever is
left of the previous access unit.

Engine mode of ``nel_nal``
--------------------------

Input ``sub_valid``/``sub_ready`` with ``sub_start`` (raw address of the
substream's first byte, used for the segment's first substream),
``sub_end`` (raw address one past the last byte of a substream) and
``sub_final`` (the segment's last substream, whose end is the NAL end). The sequencer pushes each substream end of the
segment in order, after the bitstream range ``[data start, NAL end)`` has
been requested from the fetch stream. Output ``by_valid``/``by_ready`` with
``by_data[7:0]``, ``by_sub_last`` (last RBSP byte of its substream) and
``by_seg_last`` (last RBSP byte of the segment). A substream whose raw end
falls just after an emulation-prevention byte ends at the RBSP byte before
it. ``flush`` (one cycle) drops all state for an abort. The emulation
detector keeps its zero count across substream boundaries and starts each
segment with a count of zero, because the byte before the slice data is
never zero. ``by_err`` is raised when the feed needs a byte of a beat marked
``rd_err`` for the substream that the consumer decodes, and it stays high
until ``flush``. The feed delivers no byte of the failed beat or after it.
The ends pushed by the sequencer are clamped to the NAL end, and each
segment's range must start at its first substream's ``sub_start``.

Command path internals
======================

Register slave
--------------

``nel_csr`` keeps the command queue and the completion ring in two
``nel_ram_dp`` of 32 entries, which map to ``fakeregfile_32x46`` macros
(four per RAM with a 40-bit address). Every output toward the register bus
comes from a register. The write
address and write data are each held in a one-entry buffer, so they can
arrive in any order, and the write is performed in the cycle in which the
second of them is accepted. A response counter allows two write responses
to wait, and both write channels are held off while two are waiting. A read
address is decoded in the cycle it is accepted and the value is registered
into ``s_axil_rdata``, so a read takes two cycles and sees no write
performed in the same cycle.

.. list-table::
   :header-rows: 1

   * - storage
     - contents
   * - staging registers
     - the job fields of the register map, reset to zero
   * - command queue
     - RAM of 32 entries of bitstream address, length, record buffer address bits [``AXI_ADDR_WIDTH``-1:6], size bits [31:3] and tag (151 bits with a 40-bit address), a write and a read pointer, a level counter and a bypass flag
   * - ring tags
     - 32 tags in flip-flops, written when a job is taken
   * - ring completions
     - RAM of 32 entries of error, engine, error CTU, bytes, bins, cycles and record bytes (172 bits), written by ``cpl_valid``, and a one-entry bypass register
   * - ring control
     - a valid bit per slot, the head pointer, the allocation pointer and an occupancy counter
   * - counters
     - seven 32-bit counters per engine, each adding its event input every cycle

The ring slot of a job is the allocation pointer at the cycle in which
``nel_sched`` takes the job, and the pointer then advances. ``cmd_valid`` is
high while the queue level is nonzero and the occupancy is below 32, so a
job is never taken without a free slot. A slot is free again only when a
``CPL_POP`` finds its valid bit set at the head, clears the bit and advances
the head pointer. ``CPL_*`` reads select the head entry and read as zero
while its valid bit is 0.

Both RAMs have a registered read, so each is read in every cycle at the
next value of its head pointer (``cq_rd_ptr_next``, ``ring_head_ptr_next``),
and its read data is the head entry of the following cycle. The read repeats
every cycle because the platform's models of the macros do not hold their
read data through a cycle without a read. When an entry is written into the
next head slot, that cycle's read is dropped, so a read never meets a write
to the same word, and for one cycle the head is taken from the entry's
source instead. For the command queue that source is the staging registers,
which cannot change in the cycle after a push, because that cycle's only
write was the push. For the ring it is a register loaded from the ``cpl_*``
inputs. The head is therefore valid in the cycle after the write, as it was
with flip-flops, and no register read or ``cmd_valid`` waits for the RAM.

Scheduler
---------

``nel_sched`` holds the following state:

.. list-table::
   :header-rows: 1

   * - storage
     - contents
   * - job register
     - the job offered to the header path (``job_*``)
   * - ready-picture queue
     - 4 entries of ring slot, record buffer address and size, header report fields (error, bytes, header length, segment count) and the header writer's report (bytes, error), with an allocation pointer, a header report pointer, a writer report pointer and a head pointer
   * - dispatch register
     - the picture offered to one engine (``disp_*``), with its bytes and header record bytes
   * - engine queues
     - per engine 4 entries of slot, bytes, header record bytes, the engine report (error, error CTU, bins, cycles) and the writer report, with allocation, engine report, writer report and head pointers
   * - completion register
     - the ``cpl_*`` write of the cycle

A job is taken from ``nel_csr`` only while the job register is empty and the
ready-picture queue has a free entry, and its entry is allocated at that
moment. The header path takes jobs one at a time, so ``hdr_done_valid``
fills the entry after the last one reported, and ``done`` of source 0 fills
entries in the same order, in whichever order the two reports arrive.

The head entry is complete when both reports have arrived. If either
reports an error, the job is not dispatched and completes with engine 15,
zero bins and zero cycles. Otherwise it moves into the dispatch register
when that register is empty, and its engine is chosen in the same cycle.
``disp_valid`` rises in the next cycle and holds until ``disp_ready``, so a
picture is dispatched at most every second cycle. At the dispatch the job
is appended to its engine's queue. ``eng_done_valid`` and the engine's
``done`` each fill entries of that queue in order, and the writer report
adds the header record bytes to the engine's record bytes.

One completion is written per cycle. The head entries of the engine queues
that have both reports go first, lowest engine first, and a failed head of
the ready-picture queue goes last. The error is the first nonzero one of
the header error, the header writer error, the engine error and the engine
writer error, and the error CTU is the engine's only when the engine error
is chosen.

Engine internals
================

``nel_eng`` holds the sequencer (``nel_eng_seq`` and its parts) and connects the bin pipeline core
(``nel_bin``), ``nel_ctu`` and ``nel_res``. The core contains ``nel_feed``
(16-byte staging buffer and bit window), ``nel_ade``, ``nel_ctx`` and the S1
selection register, and takes the engine ``nel_nal`` byte stream
directly.

Bin request protocol
--------------------

Exactly one owner, ``nel_ctu`` or ``nel_res``, drives the request
candidates. Each cycle the core executes the operation held in S2 (one
regular bin, up to four bypass bins, one terminate bin, a raw read, or an
initialization), and the owner presents two candidates for the next
operation, computed from registered state only:

.. list-table::
   :header-rows: 1

   * - signal
     - dir (owner)
     - meaning
   * - ``c0_op``, ``c0_ctx``, ``c0_n``
     - out
     - the next operation if ``sel`` is 0
   * - ``c1_op``, ``c1_ctx``, ``c1_n``
     - out
     - the next operation if ``sel`` is 1
   * - ``c0_align``, ``c1_align``
     - out
     - the ``BYP`` operation of that candidate is aligned; 0 for every other operation, and always 0 from ``nel_ctu``
   * - ``s2_op``, ``s2_fire``
     - in
     - the operation in S2 and whether it completes this cycle; the owner changes state only in cycles where ``s2_fire`` is high
   * - ``s2_bin``
     - in
     - the regular or terminate bin (late)
   * - ``s2_byp_bits[3:0]``, ``s2_byp_n[2:0]``
     - in
     - bypass bins, the first in bit 3, and how many are valid (late)
   * - ``s2_raw[15:0]``
     - in
     - raw value, right aligned
   * - ``byp_used[2:0]``, ``byp_done``
     - out
     - late outputs of the owner's bypass FSM for a bypass operation: bins consumed (1 to ``s2_byp_n``) and whether the group ends in this cycle

``sel`` is ``s2_bin`` for regular and terminate operations, ``byp_done`` for
bypass operations and 0 otherwise. At the edge where ``s2_fire`` is high the
core loads the selected candidate into S2 together with its context state
(read on one of the two read ports during the cycle, forwarded from the
write port when S2 writes the same context). Operations, from
``nel_defs.vh``:

.. list-table::
   :header-rows: 1

   * - op
     - ctx field
     - n field
     - action
   * - ``NONE``
     - 
     - stall reason
     - nothing is decoded; fires at once; the cycle is counted by reason (reasons other than ``PREFETCH``, ``RECORD`` and ``HANDOFF`` are not counted, and the core itself holds ``NONE`` with reason 7 after reset and abort)
   * - ``REG``
     - context index
     - 
     - one regular bin, state written back
   * - ``BYP``
     - 
     - 1 to 4
     - up to ``n`` bypass bins; the core advances by ``byp_used``; ``s2_byp_n`` can be below ``n`` (see Bin core internals); with ``c_align`` the range is set to 256 first
   * - ``TRM``
     - terminate kind
     - 
     - one terminate bin; for kind ``EOS`` or ``SUBSET`` with bin 1 the core checks the landing and moves to the next substream; for ``PCM`` with bin 1 it aligns to the byte and checks the alignment bits are zero
   * - ``RAW``
     - 
     - 
     - reads ``c_ctx[3:0] + 1`` raw bits (PCM samples), 1 to 16
   * - ``INIT``
     - 
     - 
     - initializes every context from ``SliceQpY`` and the init type, then the arithmetic decoder (9 bits); fires when done
   * - ``AINIT``
     - 
     - 
     - initializes the arithmetic decoder only (after PCM samples)
   * - ``WPP_SAVE``, ``WPP_LOAD``, ``DEP_SAVE``, ``DEP_LOAD``
     - 
     - 
     - copy the working set to or from the wavefront or dependent-slice storage

The core raises ``core_err`` with an error code (``OVERRUN``,
``EARLY_END``, ``PCM_ALIGN`` or ``ALIGN_OFFSET``) to the sequencer and
stops firing. The
operation that fails does not fire. The core returns the bin of
``end_of_subset_one_bit`` like any terminate bin, and ``nel_ctu`` raises
``SUBSET_BIT`` through ``seg_err`` when it is 0, so the core reports only
landing and bit-supply faults. Every renormalization leaves the range in
256 to 510.

Terminate landing rule
----------------------

In the 9-bit model of H.265 9.3.4.3, the decoder has read 9 bits at
initialization and one more per renormalization shift or bypass bin. A
terminate bin of 1 does not renormalize (H.265 9.3.4.3.5). The encoder's
flush (``EncodeFlush`` in H.265 9.3.5) renormalizes by 7 and writes 3 more
bits, so it ends exactly at the decoder position, and its last bit is 1
(the ``rbsp_stop_one_bit``, the ``alignment_bit_equal_to_one`` of
``byte_alignment()`` or the last bit before ``pcm_alignment_zero_bit``).
So after a terminate bin of 1 the last bit taken from the stream must be
1, and the bits from the decoder position to the next byte boundary must
all be zero. The check reads the stream bit, not ``ivlOffset``, whose low
bit is changed by the subtractions. For ``SUBSET`` the boundary must be the
substream end, and that end must not be the segment end. For ``EOS`` the
boundary must be followed only by ``cabac_zero_words`` (0x0000 in the
RBSP) up to the segment end, and the substream must be the segment's last.
For ``PCM`` the samples start at that boundary. Anything else is
``EARLY_END`` (``PCM_ALIGN`` for PCM).

Bin core internals
------------------

S1 reads the contexts of both candidates on the two read ports of the
flip-flop store, and the selected candidate enters S2 with its state. The
regular decode in S2 looks up the ``rangeTabLps`` row of that state for all
four ``qRangeIdx`` values and resolves the bin for each of them before
``ivlCurrRange[7:6]`` selects one. Each quarter forms ``ivlOffset + rLPS -
ivlCurrRange`` with one carry-save level and one carry chain. Its sign is the
LPS decision, and its low nine bits are the offset left after an LPS, ready
for the renormalization shift by the leading zeros of ``rLPS`` (1 to 6). The
MPS range ``ivlCurrRange - rLPS`` is also formed for all four quarters and
renormalized by one when it falls below 256. ``nel_ctx`` flags a read of the
context that a regular bin in S2 is about to write. S2 computes both possible
next states from its registered state, and the resolved bin picks one of
them, so forwarding adds one 2:1 multiplexer after the decision.

The row lookup sits in S2 for timing. S1 starts from the owner's
registered state, but the owner's index logic (the next transform-tree node
after a leaf, for example) takes more than half of the period before the
155-way read, so a lookup behind the read left S1 at the edge of the
period. In S2 the lookup runs from the state register while the range
register fans out to the four quarter decisions. The change also removes
the 32-bit row register and replaces the four lookups of each engine (one
behind each read port and one for each next state) with one.

Three ways were weighed. Registering the next index in each syntax unit
would shorten the largest part of S1, but it changes the candidate logic of
every owner. Keeping the row beside each context would add 32 flip-flops to
each of the 462 entries of the three context sets. Moving the lookup into
S2 changes only the core, and a synthesis of ``nel_bin`` alone still met
the clock with 100 ps asked on the paths into its S2 registers, so that
option was built and then measured on the large build (``make
synth_paths``, see the sign-off document).

The resolved bin is the latest signal of the engine, and every owner
register that it reaches is timed from the range register. The decision
therefore selects among finished results wherever it can. In the quarter
decode the range passes one adder and a 4:1 multiplexer before the bin,
where it passed a 4:1 multiplexer, a subtractor and a comparator before.
In the residual bypass unit, the greater2 bin adds its coefficient to the
list of coefficients that need a remaining level. ``nel_res`` passes the
list both with and without that coefficient, ``nel_res_byp_level`` finds
the first three entries and their base levels for both, and the bin picks
one result. Before, the bin set the bit ahead of two clear-lowest steps and
three 16-bit priority encoders.

Both changes keep every cycle as it was. They were chosen by measurement
on the large build with the synthesis constraints (``make synth``), which
ask for 33 ps of setup margin beyond the layout's uncertainty. Without them
the latest path ran from the range register into the third base level of
the residual list. ``doc/signoff.rst`` gives the current figures.

The bypass path compares ``ivlOffset`` with the next four stream bits
appended against 1 to 15 times the range. These multiples are registered
one cycle behind the range, so in the first cycle after a regular bin, a
terminate bin of 0 or an initialization, the core resolves a single bypass
bin by one comparison and reports ``s2_byp_n`` equal to 1. No cycle is
lost, and from the second cycle of the group up to four bins resolve per
cycle. The remainder after ``byp_used`` bins is taken from the comparison
differences, so partial use costs nothing. Each comparison is split at the
four stream bits, so the part against ``ivlOffset`` settles while the
window is selected, and the bins and the remainders come from one-hot codes
of the comparisons rather than a chain of selects. ``byp_used``, which
arrives last from the owner, is the last select of the take and of the next
offset. At a substream end
``s2_byp_n`` is also limited by the bits left.

An aligned ``BYP`` operation sets ``ivlCurrRange`` to 256 when it fires
and decodes its bins by the usual bypass process at that range, so its bins
are bits 7 down to 4 of ``ivlOffset`` followed by the stream bits. Each cycle
of an aligned operation resolves up to four bins (the least of ``n``, 4 and
the bits buffered), also in the first cycle after a regular bin, because the
multiples of 256 are constants. The owner marks every cycle of an aligned
group, and a repeated alignment at range 256 changes nothing. After the
group the range stays 256 until the next regular or terminate bin, and a
later unaligned bypass operation uses it as any other range.

The alignment adds no logic after the late bins. The aligned bins come out
of the same comparators as all other bypass bins: the multiples register is
loaded with the multiples of 256 at every edge where a candidate or S2
holds an aligned operation, so it holds them in every cycle in which an
aligned operation is in S2, and the choice between the single-bin and the
four-bin result is made from registers. An aligned operation that finds
``ivlOffset`` at 256 or above raises ``core_err`` with ``ALIGN_OFFSET`` and
does not fire, so none of its bins is counted. The check reads the offset
register only.

``nel_feed`` holds up to 16 RBSP bytes with a bit offset into the first
and shows the next 32 bits. It accepts one byte per cycle and the core
takes up to 16 bits per cycle. It accepts bytes of the current substream
only: after the byte marked ``by_sub_last`` or ``by_seg_last`` it holds
``by_ready`` low until a landing has taken the last bit and the core
crosses. A new substream therefore starts with an empty buffer, which
``INIT`` or ``WPP_LOAD`` hides.

.. list-table::
   :header-rows: 1

   * - operation
     - bits buffered to fire
     - fault
   * - ``REG``
     - 6, or every bit left in the substream
     - ``OVERRUN`` when the renormalization needs more than are left
   * - ``BYP``, ``TRM``
     - 1
     - ``OVERRUN`` when no bit is left but one is needed
   * - ``RAW``
     - ``c_ctx[3:0] + 1``
     - ``OVERRUN`` when fewer are left
   * - ``INIT``, ``AINIT``
     - 9
     - ``OVERRUN`` when fewer are left

An operation that waits for bits while more remain in the substream counts
``cnt_fd_stall``. After an ``EOS`` landing the core takes the following
zero bytes 16 bits per cycle, also counted as feed stalls, and the
terminate fires when the segment end is reached.

``nel_eng`` passes the three stall events on only while the sequencer runs
a segment (from ``seg_start`` to the segment's end or abort). Between
segments the owner idles with ``NONE`` and reason ``PREFETCH``, so the
cycles spent waiting for descriptors at a picture or segment start are busy
cycles but no stall. The wait for a segment's first bitstream bytes falls
inside the segment, where ``INIT`` or the first bin waits for bits, so it is
counted as a feed stall.

The testbenches break ``cnt_pf_stall`` down by syntax point with a monitor
bound into every ``nel_eng`` (``dv/checkers/nel_stall_mon.sv``), so the
design carries no counter for it. For each counted cycle the monitor takes
the reason of the ``NONE`` in S2 and the syntax point it sits at: the owner
of the operation, taken when S2 was loaded, and that owner's phase
register, with the phase of the transform tree, intra or prediction unit
sub-FSM when the coding-tree phase names one. The cycles of a run of
``NONE`` operations are filed once the next real operation reaches S2,
each under its reason, the point of the operation before the run, its own
point and the point of the operation after the run. An entry such as
``HANDOFF, after res signs and levels, in res return, before ctu cbf_luma``
therefore names the request that could not be presented in time. The
engine test and ``make perf`` print the twelve largest entries of each
target stream or source and check that the monitor's total equals the
counter's.

The table gives the largest entries of the default-GOP mandelbrot stream
with 16x16 CTBs at QP 22 (``mand208c16_q22_gop``, ``make
test_eng_model``), before the CTU end, CTU record and back-to-back handoff
changes (revision ``ba08401``) and after them (``3ba6c3a``). A dash marks
an entry that is no longer among the twelve largest.

.. list-table::
   :header-rows: 1

   * - stall
     - before
     - after
   * - ``PREFETCH`` at the last position, after ``last_sig_coeff_y_prefix``, before ``sig_coeff_flag``
     - 1,050
     - 1,050
   * - ``PREFETCH`` at the CTU start, line buffer read
     - 768
     - 768
   * - ``PREFETCH`` at the CTU start, line buffer latch
     - 768
     - 768
   * - ``PREFETCH`` at the CTU record, after SAO, before ``split_cu_flag``
     - 728
     - –
   * - ``HANDOFF`` at the return of a block, before the next block of the transform unit
     - 669
     - 669
   * - ``HANDOFF`` at the handoff of that next block
     - 669
     - –
   * - ``HANDOFF`` at the handoff after ``cbf_luma``
     - 661
     - 661
   * - ``PREFETCH`` at the CTU end, after ``merge_idx``
     - 388
     - –
   * - all prefetch and handoff stalls
     - 8,067 (11.7% of busy cycles)
     - 5,939 (8.9%)

``INIT`` starts ``nel_ctx_init``, which looks up 8 init values per cycle
from its constant table (H.265 Tables 9-5 to 9-37, in the ``NEL_CTX_*``
layout, where the range-extension contexts follow the version 1 contexts:
the fifth ``cbf_cb`` and ``cbf_cr`` context of 4:4:4 at index 154, the two
transform-skip ``sig_coeff_flag`` contexts at 155 and 156, and the two
``explicit_rdpcm_flag`` and two ``explicit_rdpcm_dir_flag`` contexts at 157
to 160) and computes their states in the next cycle, so all 161 contexts
are written by the end of its 22nd cycle in S2 and ``INIT`` fires in its
23rd cycle when 9 bits are buffered. ``SliceQpY`` is clipped to 0 to 51 as in H.265
9.3.2.2. ``WPP_LOAD`` and ``DEP_LOAD`` copy the set at the end of their
first cycle and fire in the second, so the candidates read in that cycle
see the loaded set. ``WPP_SAVE`` and ``DEP_SAVE`` fire at once and copy at
that edge.

Each of the three sets of ``nel_ctx`` (working, wavefront and dependent
segment) also holds the four ``StatCoeff`` counters of persistent Rice
adaptation, 6 bits each (``NEL_STAT_W``), which never exceed 56. ``INIT``
clears the working counters when it starts, and the four copy operations
copy them with the contexts. ``nel_ctx`` drives the working counters on
``stat_coeff[23:0]`` (``StatCoeff[i]`` in bits ``6i +: 6``) and takes one
write per cycle from ``nel_res`` on ``stat_wr_en``, ``stat_wr_idx[1:0]``
and ``stat_wr_value[5:0]``. A write never meets ``INIT`` or a copy, because
both happen only while ``nel_ctu`` owns S1 between transform blocks, and
the bound checker asserts it. The counters are kept whatever the picture's
flag, and are read only under it.

The working set has no reset, because ``INIT`` or a load writes it before
any read. The wavefront and dependent-segment sets are reset to context
state 0 (``pStateIdx`` 0, ``valMps`` 0) and counters of 0. A load of a set
that no save has written since reset, which a lost slice segment can cause,
therefore gives every context state 0 and every counter 0. The bound
checker asserts that every load leaves the working counters at 56 or less
and every working context at ``pStateIdx`` 62 or less.

The counter outputs are registered, one cycle after their
event. A syntax or residual error reaches the sequencer one cycle after the
bin that raised it, and S2 can fire the selected candidate in that cycle.
That operation is not a decoded bin, so the core counts no bin while
``halt`` is high. A read error (``by_err`` or ``pic_fail``) is raised by no
bin, so it does not raise ``halt`` in its own cycle, and the bins of that
cycle are counted. ``halt`` is also high in the abort cycle, whose operation
was selected before the error was known, and during the read stop that
follows a ``by_err``. In the read stop ``stop`` is high, and ``nel_ade``
fires only ``NONE`` operations, so the owners can step through their stalls
but decode no bin. A terminate bin of 1 that fails its landing or
``pcm_alignment_zero_bit`` check never fires, because ``nel_ade`` raises
the error instead, but its value was decoded, so ``nel_ade`` flags it with
``fault_bin`` and the core counts it as a terminate bin.

.. list-table::
   :header-rows: 1

   * - signal
     - dir (core)
     - meaning
   * - ``clk``, ``rst_n``, ``abort``
     - in
     - ``abort`` returns S2 to idle, clears the error and flushes the staging buffer
   * - ``halt``
     - in
     - a bin error (``seg_err``, ``res_err`` or ``core_err``) in this cycle, the read stop, or the abort cycle; an operation that fires is not counted
   * - ``stop``
     - in
     - read stop of the sequencer; only ``NONE`` operations fire
   * - ``by_valid``, ``by_ready``, ``by_data[7:0]``, ``by_sub_last``, ``by_seg_last``
     - in, out, in, in, in
     - engine ``nel_nal`` byte stream; ``by_ready`` is low in reset
   * - ``seg_qp[6:0]``, ``init_type[1:0]``
     - in
     - ``SliceQpY`` (signed) and initType, stable while ``INIT`` is in S2
   * - ``c0_*``, ``c1_*``, ``byp_used``, ``byp_done``
     - in
     - candidates and bypass results of the owner, muxed by ``owner_res``
   * - ``s2_op``, ``s2_fire``, ``s2_bin``, ``s2_byp_bits``, ``s2_byp_n``, ``s2_raw``
     - out
     - as in the bin request protocol
   * - ``core_err``, ``core_err_code[7:0]``
     - out
     - level until ``abort``
   * - ``cnt_reg``, ``cnt_byp[2:0]``, ``cnt_trm``, ``cnt_pf_stall``, ``cnt_fd_stall``, ``cnt_rc_stall``
     - out
     - counter events, registered

The unit test (``make test_bin``) measures 1.00 bins per cycle on a run of
3,000 regular bins and 2.83 bins per cycle on 300 pairs of one regular bin
and a 16-bin bypass group, with bytes always offered. Synthesis of
``nel_bin`` alone at 450 MHz at the ASAP7 slow corner meets the clock. Its
latest path runs from the range register through the regular decode and
the candidate selection to the S2 state register. The margin of the paths
into the S2 registers in the large build is measured by ``make
synth_paths`` (see the sign-off document).

Owner handoff and records
-------------------------

``nel_ctu`` hands a transform block to ``nel_res`` with ``tb_valid`` and
``tb_log2`` (2 to 5, chroma included in 4:4:4), ``tb_cidx``, ``tb_lower``
(the lower chroma block of a 4:2:2 transform unit), ``tb_scan`` (0 diagonal,
1 horizontal, 2 vertical), ``tb_ts_allowed``, ``tb_bypass``
(``cu_transquant_bypass_flag``) and ``tb_sdh`` (sign data hiding enabled),
and three range-extension fields: ``tb_ts_ctx``, ``tb_explicit`` and
``tb_implicit``. ``nel_ctu`` derives every field from the picture record
and the coding unit, so ``nel_res`` reads no picture field.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``tb_ts_allowed``
     - ``transform_skip_enabled_flag``, not ``cu_transquant_bypass_flag``, and ``tb_log2`` at most ``log2_max_transform_skip_block_size_minus2 + 2``
   * - ``tb_ts_ctx``
     - ``transform_skip_context_enabled_flag``
   * - ``tb_explicit``
     - ``explicit_rdpcm_enabled_flag`` in an inter CU, so ``explicit_rdpcm_flag`` is coded when the block is transform-skipped or bypassed
   * - ``tb_implicit``
     - ``implicit_rdpcm_enabled_flag`` in an intra CU whose ``predModeIntra`` for this component (``IntraPredModeC`` after the 4:2:2 mapping for chroma) is 10 or 26, so a transform-skipped block hides no sign

``nel_res`` decodes ``explicit_rdpcm_flag`` (context ``NEL_CTX_RDPCM`` +
``cIdx > 0``) after ``transform_skip_flag`` when ``tb_explicit`` is set and
the block is transform-skipped or bypassed, and ``explicit_rdpcm_dir_flag``
(``NEL_CTX_RDPCM_DIR`` + ``cIdx > 0``) when the flag is 1. Sign data hiding
is off in a block that is bypassed, that has ``explicit_rdpcm_flag`` 1, or
that is transform-skipped with ``tb_implicit`` set. With ``tb_ts_ctx`` set,
every ``sig_coeff_flag`` of a transform-skipped or bypassed block uses
``NEL_CTX_SIG_TS`` + ``cIdx > 0`` (H.265 9.3.4.2.5, ``sigCtx`` 42 for luma
and 16 for chroma).
The contexts and scans of a block depend only on its size, ``cIdx`` and
scan, so ``tb_lower`` reaches nothing but bit 50 of the block's coefficient
records, which each record bank keeps beside ``cIdx``. The handoff costs
one ``NONE`` cycle with reason ``HANDOFF``, and so does the return, signalled by
``tb_done``. When another block of the same transform unit follows and the
record queue of ``nel_ctu`` is empty, ``nel_ctu`` raises ``tb_valid`` in the
``tb_done`` cycle itself and keeps ``owner_res`` high, so the return cycle
is also the handoff of the next block. ``nel_res`` takes the ``tb_`` fields
only in the cycle of ``tb_valid``, which lets ``nel_ctu`` load the fields
of the next block of the unit two cycles after each handoff and keep them
stable from then on. With the parameter ``TAIL_OVERLAP`` set to 1, ``nel_res`` may still be
writing the coefficient records of the block after it returns, and it holds
``res_rec_busy`` high until the last of them has been written. While
``res_rec_busy`` is high, ``nel_eng`` must drive ``rec_afull`` high toward
``nel_ctu`` and the sequencer must start no record of its own, so the records
stay in decoding order. With ``TAIL_OVERLAP`` at 0, the default,
``nel_res`` writes every record of the block before it returns, and
``res_rec_busy`` is low at every return.

Both owners write records into the engine's record FIFO, one word per
cycle, with ``rec_valid``, ``rec_data``, ``rec_last``. An owner checks the
registered ``rec_afull`` (fewer than 8 free words) before it starts a
record, and presents ``NONE`` with reason ``RECORD`` while it is high. The
one exception is the TU record that ``nel_ctu`` sends in the first cycle of
a handoff, which was checked one cycle earlier (see the coding-tree unit
internals). The
FIFO feeds ``nel_out`` through the sequencer, which adds the CTU end, slice
end and picture end records and the ``OPEN`` and ``CLOSE`` items.

Residual coding internals
-------------------------

``nel_res`` owns S1 for one transform block at a time. In the cycle of
``tb_valid`` the ``HANDOFF`` ``NONE`` of ``nel_ctu`` is in S2, ``owner_res``
is already high, and ``nel_res`` presents its first operation
(``transform_skip_flag`` or the first ``last_sig_coeff_x_prefix`` bin) from
the ``tb_`` fields, which are registers of ``nel_ctu``. After its last bin
``nel_res`` presents ``NONE`` with reason ``HANDOFF`` at once. In the cycle
where that operation is in S2, ``tb_done`` is high and ``nel_ctu`` presents
the candidates, unless it hands the next block over in that cycle, when
``nel_res`` presents the first operation of that block instead. With ``TAIL_OVERLAP`` at 1 the record writer finishes the
block's records in the following cycles, overlapped with the syntax of
``nel_ctu`` and with the next block. With ``TAIL_OVERLAP`` at 0 the block
waits for its records in the ``TAIL`` phase first.

An ``abort`` does not clear a bank that was closed before it, because its
record was complete before the error was found. The writer goes on writing
such banks in order, and ``res_rec_busy`` stays high until it is done. Only
the bank being filled is dropped, and ``nel_res`` keeps its write bank
across the abort so that the writer and the next block agree on the bank
order. A kept bank that is found out of range is dropped without an error,
since the segment has already failed.

A sub-block counts as closed before the abort when its last bin fires in an
earlier cycle than the one in which ``abort`` is high. Its bank is kept
whole, because the one or two levels that end in its last cycle are written
into the bank in the next cycle, which may be the abort cycle itself. A
sub-block whose last bin fires in the abort cycle is dropped. A slice data
error that a bin raises is flagged in the cycle after that bin, and
``abort`` follows a cycle later, so the sub-block that holds the error bin
is never closed before the abort.

A block in which a ``coeff_abs_level_remaining`` prefix reached the overflow
length of its Rice parameter is an exception. The overflow length is the
shortest prefix whose largest level lies outside 16 bits, capped at 13, which
makes it 13 for Rice parameters 0 to 4, 12 to 5 for parameters 5 to 12, 3 for
parameter 13 and 1 for parameter 14. Only such a prefix can give a level
outside 16 bits, so after
its last bin ``nel_res`` presents ``NONE`` with reason ``RECORD`` until every
record is written, as in the ``TAIL`` phase below. From that prefix on, every
later sub-block of the block also waits in the ``HOLD`` phase after its last
bin until the writer has checked its bank. The wait is decided before the
bins of the sub-block's last cycle arrive, so a sub-block also waits when the
code in progress at the start of that cycle is within three prefix ones of
the overflow length, which at Rice parameters 13 and 14 is always the case.
Such a wait does not extend to later sub-blocks. A ``LEVEL_RANGE`` error is
therefore raised after the last bin of its sub-block, with no bin of the
next sub-block decoded, and always while the block still owns S1.

The unit is split into eleven parts.

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``nel_res``
     - phase FSM, greater-1 and greater-2 passes, sign and bank control
   * - ``nel_res_cand``
     - the two candidates of each phase, with the last position prefix, greater-1 and greater-2 contexts
   * - ``nel_res_sig``
     - last position registers, the sub-block queue, coded sub-block flags of the block and the significance pass state
   * - ``nel_res_byp``
     - bypass FSM beside S2: last position suffixes, and the signs and ``coeff_abs_level_remaining`` codes of a sub-block
   * - ``nel_res_byp_walk``
     - the bin pattern walk of the bypass FSM
   * - ``nel_res_byp_suffix``
     - suffix lengths and Rice raise tables of the bypass FSM, prepared a cycle ahead
   * - ``nel_res_byp_level``
     - the coefficient list of the bypass FSM and its finished levels
   * - ``nel_res_stat``
     - the block's copy of the ``StatCoeff`` counters, the Rice parameter that starts each sub-block and the counter update
   * - ``nel_res_rec``
     - two sub-block banks, level reconstruction, sign data hiding and the coefficient record writer
   * - ``nel_res_look``
     - last position and sub-block scan lookups and the seven ``sig_coeff_flag`` contexts needed each cycle
   * - ``nel_res_scan4``, ``nel_res_scan4_inv``, ``nel_res_scansb``, ``nel_res_scansb_inv``, ``nel_res_sigctx``
     - scan order tables of H.265 6.5.3 to 6.5.5, generated by ``nel_res_scan_gen.py``, and the ``sig_coeff_flag`` context function

The phase register names the operation held in S2, so each phase computes
the next operation for both values of the resolving bin from registered
state.

.. list-table::
   :header-rows: 1

   * - phase
     - operation in S2
     - candidates
   * - ``TS``, ``LASTX``, ``LASTY``
     - ``transform_skip_flag`` and the last position prefix bins
     - the next prefix bin, the suffix group, or ``NONE`` ``PREFETCH``
   * - ``LSUF``
     - one bypass group for both suffixes, x first
     - more suffix bins, or ``NONE`` ``PREFETCH``
   * - ``LASTPOS``
     - ``NONE`` ``PREFETCH``
     - the first ``sig_coeff_flag`` before the last position, or the first greater-1 flag
   * - ``CSBF``
     - ``coded_sub_block_flag``
     - ``sig_coeff_flag`` at position 15, or the next sub-block
   * - ``SIG``
     - ``sig_coeff_flag``
     - the next position, whose context is registered one bin early, or the first greater-1 flag
   * - ``GT1``, ``GT2``
     - greater-1 and greater-2 flags
     - the next flag, or the sign group
   * - ``SIGN``
     - one bypass group holding the signs and then the remaining levels of the sub-block
     - more bins, or the next sub-block
   * - ``WAITG1``, ``HOLD``, ``TAIL``
     - ``NONE`` ``RECORD``
     - waiting for a free bank, for the range check of a sub-block after a long escape code, or for the last record of a block with a long escape code

The last position costs one ``PREFETCH`` cycle per block, because the
inverse scan lookups follow its last bin. Sub-block positions come from a
three-entry queue (current, next and the one after), refilled by one
table lookup per advance, so a run of coded sub-block flags equal to 0 takes
one cycle each. The flags of the block live in a 64-bit register cleared
at ``tb_valid``, and the last sub-block's flag is set when the last
position is known.

The greater-1 context set follows H.265 9.3.4.2.6 with one bit of state
across sub-blocks: the set is incremented when any greater-1 flag of the
previous sub-block with flags was 1. Signs are hidden when ``tb_sdh`` is set,
``tb_bypass`` and ``explicit_rdpcm_flag`` are clear, the block is not
transform-skipped under ``tb_implicit``, and the scan distance between the
first and last significant positions exceeds 3.

With the picture field ``bypass_align`` set, the sign group of a sub-block
whose remaining-level list is not empty is aligned, and ``nel_res`` drives
``res_c0_align`` or ``res_c1_align`` high for each candidate that continues
that group, in every cycle of the group. The candidates that start the group
are presented while the last greater-1 or the greater-2 flag is in S2, and
each takes its alignment from the list that its value of that bin gives
(with and without the greater-2 coefficient), so the bin only selects.

Bypass FSM
~~~~~~~~~~

The signs and the ``coeff_abs_level_remaining`` codes of a sub-block form
one bypass group, so the last sign bins and the first code share a cycle.
``nel_res_byp`` owns the group state: signs left, the Rice parameter, the
prefix count, the suffix bins left and a 16-bit suffix accumulator. It
updates them at the edge where the bins resolve. A code may start and end at
any bin of a cycle, and the Rice parameter update of the version 1 rule
(H.265 9.3.3.11) is applied at that edge, so the next code needs no extra
cycle. Three child modules do the work around that state.

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``nel_res_byp_walk``
     - finds where each pattern of the four bins stops, gives ``res_byp_used`` and ``res_byp_done``, and walks the patterns to the node reached after ``s2_byp_n`` bins
   * - ``nel_res_byp_suffix``
     - prepares, at the previous edge, the suffix length and the Rice raise table of the current code for each count of prefix ones in the cycle
   * - ``nel_res_byp_level``
     - holds the list of coefficients still needing a code with the base levels of its first three entries, and registers the one or two levels that end in a cycle for the bank write in the next cycle

The Rice parameter tables that the walk and the suffix preparation share
(suffix length, raise table, prefix limit and overflow length) are functions
in ``nel_res_rice.vh``.

The Rice parameter runs from 0 to 14, kept both in binary and one-hot. Every
sub-block starts at the parameter that ``nel_res_stat`` gives, which is 0
without persistent Rice adaptation. A raise is capped at 4 without it and at
14 with it, and no code that passes the prefix limit can raise parameter 14.
The raise tables index the last four suffix bits of a code. Up to Rice
parameter 4 they hold the whole suffix. Above it a code with fewer than two
prefix ones never raises, a code with three or more always does, and a code
with exactly two raises only when its suffix bits above the last four are all
ones. A register (``upper_ones_reg``) flags that these bits are all ones so
far, and it gates the raise of such a code in the walk.

Up to two codes end in one cycle. When a second code ends, the cycle's use
ends after its last bin, and ``res_byp_used`` can then be below
``s2_byp_n`` without ``res_byp_done``. An escape code may span any number of
cycles. The prefix limit of ``PREFIX_LIMIT`` is a table with one entry per
Rice parameter from 0 to 14, worked out by a constant function from the level
range (18 - cRiceParam ones up to parameter 12, 4 ones at 13 and 2 at 14), and
the limit of the current code is picked by the one-hot Rice parameter, so no
adder feeds the walk. A second code of a cycle has at most three prefix ones
in it, so only the limit of 2 at parameter 14 can stop it there. The stop
search flags that case for each pattern from the end of the first code and
the one-hot parameter, with the raise of the first code taken into account. A
code that passes the limit has at most 14 suffix bits, which the 16-bit
accumulator holds. A group stopped at the limit never reports
``res_byp_done``, so no sub-block is closed by the bins that follow the
error bin, and ``nel_res`` raises ``res_err`` in the next cycle, so the
engine does not count those bins.

The late inputs only select among finished results. For each of the 16
patterns of the four bins, the FSM finds from flags of its registered state
(signs left, suffix bins left, prefix ones left before the limit, and the
suffix length and Rice raise of the current code) the bin at which each code
of the cycle ends, the Rice raise of the first code and the bin at which the
cycle stops. It compares that stop with ``s2_byp_n`` before the bins arrive,
and ``s2_byp_bits`` then only selects the ``res_byp_used`` and
``res_byp_done`` of one pattern. The state update walks the same patterns as
a tree of 30 nodes, each node one bin, and takes the node reached after
``s2_byp_n`` bins. A node reads whether a code ends at its bin, and the Rice
raise of the first code, from the flags of its pattern, so the counters and
sums of the walk feed the next state but no decision of the walk. The sign
flags are registers of their own, one for each bin of the cycle, and the
Rice parameter is also kept one-hot, so that the raise tables need no shift
by a binary count. The Rice raise of a second code is looked up for both
Rice parameters it can have.

The stop search and the walk start from registers that are prepared at the
previous edge: the first three coefficients of the list with their base
levels, and, for each count of prefix ones in the cycle, the suffix length
and the suffix values that raise the Rice parameter. These are built from
registers for every way the current code can go on, and for every Rice
parameter and prefix count that a code starting in the cycle can have, so
the walk only selects the suffix length at the edge. The raise tables are registered whole, with a one-hot
choice of row for each count of prefix ones, and the row is picked after the
edge, because the late bins can't also steer 64 table bits in the cycle where
they arrive.

``StatCoeff`` counters
~~~~~~~~~~~~~~~~~~~~~~

``nel_res_stat`` copies ``rice_persist`` and the four counters of
``stat_coeff`` at ``tb_valid``, so a sub-block never waits on ``nel_ctx``.
The counter of the block is ``StatCoeff[sbType]``, picked by the component
and by ``transform_skip_flag`` or ``tb_bypass``. When a sub-block loads its
remaining-level list, its first code starts at a quarter of that counter,
and at 0 without the flag. The update depends only on the first code. A
prefix of three ones or more means a value of at least 3 x 2^cRiceParam,
which raises the counter. A prefix without ones and a suffix whose top bit is
0 mean a value below 2^(cRiceParam - 1) (a value of 0 at parameter 0), which
lowers a counter above 0. The finished level registers of
``nel_res_byp_level`` give both, so the update is decided one cycle after the
code ends, from registers, and drives ``stat_wr_en``, ``stat_wr_idx`` and
``stat_wr_value`` in that cycle. A write is made only when the counter moves,
only under the flag, and never in an ``abort`` cycle. The copy takes the same
write.

.. list-table::
   :header-rows: 1

   * - event
     - earliest cycle
   * - first code of a sub-block ends
     - C
   * - counter write on ``stat_wr_en``
     - C + 1
   * - last bin of the sub-block, ``byp_done``
     - C or later
   * - ``tb_done``
     - one cycle after the last ``byp_done`` of the block, at least C + 1
   * - remaining-level list of the next sub-block loaded
     - two cycles after the ``byp_done``, at least C + 2

The write is therefore made by the edge of ``tb_done`` at the latest, and
the next sub-block of the same block reads the copy after it. A handoff in
the ``tb_done`` cycle can meet the last write of the previous block, so the
copy takes that write ahead of ``stat_coeff``. From the cycle after the write
``nel_ctx`` holds the new value, so a ``WPP_SAVE`` or ``DEP_SAVE`` after the
CTU copies it. The checker bound into ``nel_res_stat`` asserts that no write
meets the load of a remaining-level list or an ``abort``, that every write
moves its counter by one within 0 to 56, and that the counters never pass 56.
The checker of ``nel_res`` asserts that no write is made while idle, and the
checker of ``nel_res_byp`` that the Rice parameter never passes 14, nor 4
without the flag.

Records
~~~~~~~

A sub-block with coefficients is written into one of two banks during its
greater-1, sign and remaining passes, indexed by raster position within the
sub-block. When its last group ends, the bank is closed with the
significance map, the component and ``transform_skip_flag``, so the writer
never reads the block parameters of a later block. The finished levels of
the last one or two remaining codes are written in the following cycle. The writer then checks ``rec_afull`` and
the level range of the whole sub-block, applies the hidden sign from the
parity of the sum of absolute levels, and writes the header and one value
word per cycle, so it never stalls bins while the other bank is free. If
the other bank is still being written when a sub-block reaches its
greater-1 pass, ``nel_res`` presents ``NONE`` with reason ``RECORD``. A
level outside -32768 to 32767 raises ``LEVEL_RANGE`` before the header of
its record is written. After either error ``res_err`` pulses once and
``nel_res`` presents ``NONE`` until ``abort``.

Bin timing
~~~~~~~~~~

The decided bin (``s2_bin``, ``s2_byp_bits``, and the owner's ``byp_used``
and ``byp_done``) arrives late in its cycle, so it drives only the
candidate select and the registers that the next candidates read. Storage
that feeds only the records takes the bin from a register one cycle later.
The table lists every register of ``nel_res`` that the decided bin reaches
in its own cycle.

.. list-table::
   :header-rows: 1

   * - registers
     - why the bin must reach them in its cycle
   * - ``phase_reg``
     - names the operation in S2, which every candidate follows
   * - ``k_reg``, ``xpre_reg``
     - give the next prefix bin, the suffix length and the greater-1 index
   * - ``g1c_reg``, ``set_reg``, ``any_g1_reg``, ``prev_any_reg``
     - greater-1 and greater-2 contexts
   * - ``g1first_reg``, ``g1r_reg``, ``codes_reg``
     - the coefficient list and the group kind that the bypass FSM reads
   * - ``wb_reg``
     - selects the ``bank_free`` bit that the next candidates read
   * - ``sign_k_reg``, ``ts_flag_reg``
     - feed only records, and are kept (see below)
   * - ``u_sig``: ``lx_reg``, ``ly_reg``, ``lsq_reg``
     - the last position, which the ``LASTPOS`` candidates look up
   * - ``u_sig``: ``csbf_reg``, the sub-block queue, ``sn_reg``, ``sr_reg``, ``nn_r_reg``, ``nn_ctx_reg``, ``pc_reg``, ``infer_reg``
     - the significance pass and its contexts
   * - ``u_sig``: ``nsig_reg``, ``lastsig_reg``, ``firstsig_reg``
     - the greater-1 count and the sign count of the bypass group
   * - ``u_sig``: ``sigmap_reg``, ``pos_reg``
     - feed only records, and are kept (see below)
   * - ``u_byp``: every register of the group state, ``u_level`` and ``u_suffix``
     - the pattern walk reads them, apart from the finished levels, the
       upper accumulator bits and the list ranks, which are kept (see below)
   * - ``u_stat``: ``first_reg``
     - marks the first code of the sub-block, set by the load that the greater-1 bin decides
   * - ``u_rec``: ``g1_we_reg``, ``g1_val_reg``, ``g2_we_reg``, ``g2_val_reg``, ``sign_we_reg``, ``sign_val_reg``, ``close_reg``
     - hold the bank writes of the bin for one cycle, with no logic after the bin

The banks of ``nel_res_rec`` take the greater-1, greater-2 and sign writes
and the close of a sub-block from these registers one cycle later. The
fields written at the close (significance map, count, position, first
position, hidden sign, component, lower block and ``transform_skip_flag``)
are written in every cycle of the ``SIGN`` phase, when they no longer
change, so only the closed flag waits for the bin. The delayed writes are
forwarded wherever they can be read first.

.. list-table::
   :header-rows: 1

   * - storage
     - written
     - forwarding
   * - greater-1 and greater-2 flags
     - one cycle after the bin
     - none needed, because a record starts at least one cycle after the last greater-2 write lands
   * - signs
     - one cycle after the bin
     - the writer reads the signs in flight when a record starts in the cycle after its close
   * - closed flags
     - one cycle after ``byp_done``
     - ``bank_free``, the writer start, ``res_rec_busy``, the ``HOLD`` and ``TAIL`` exits and the banks kept at an abort count a close in flight as closed
   * - close fields
     - in every ``SIGN`` cycle
     - none needed
   * - range check and parity of the next record
     - one cycle ahead, from the next contents of the bank the writer reads next
     - none needed, see below
   * - value words
     - one cycle ahead, into ``value_reg``
     - the first word uses the signs in flight

The writer's outputs start at registers. In the cycle of a header the record
start takes the level range check and the sign hiding parity from registers
that were formed a cycle earlier from the next contents of the bank. These
contents leave out only the signs decided in that earlier cycle. A record can
start in the cycle after its close only when its sub-block ended without a
``coeff_abs_level_remaining`` (otherwise its last level is written in that
cycle and the start waits), and such a sub-block has no level that can be
out of range. Each value word is formed in the cycle before it is written,
from slot ranks that are stored beside the significance map when it is loaded.
Every record word leaves in the same cycle as before, so ``res_rec_busy``
and the stalls are unchanged. A checker bound into ``nel_res_rec`` compares
the registered range check and parity with the bank as it stands at every
record start.

The sign count (``sign_k_reg``), ``transform_skip_flag``, the significance
map and positions of the sub-block, the upper bits of the suffix accumulator,
the ranks of the coefficient list and the finished levels feed only records,
but they are still written in the cycle of the bin. Each is reached through
at most a multiplexer, an adder or a shift after the bin. Delaying them needs
forwarding for the slots and levels that the next cycle writes.

Synthesis of ``nel_res`` alone (``make synth_unit UNIT=nel_res``, with
``TAIL_OVERLAP`` 1) at the ASAP7 slow corner with the project constraints,
650 ps port budgets and the clock insertion delay, meets 450 MHz with 13 ps
to spare by the layout estimate, with about 18,080 cells. The latest path
runs from a row choice of the raise tables (``u_suffix``) to
``res_byp_used``. The bypass results follow the late inputs through a
16-way selection.

The unit test (``make test_res``) replays bin traces against ``nel_res``
with random ``s2_fire``, ``s2_byp_n`` and ``rec_afull``, drives garbage on
the late inputs before their real values to check that no candidate
depends on them, and compares every coefficient record word. Its traces
come from a generator of random coefficient blocks (every size, component,
scan order, transform skip, bypass, sign hiding, levels up to 32767 and
both errors) and from the reference model's streams. Two generated runs
choose half of the good blocks for an abort, one to three cycles after one of its
first three sub-blocks closes or at a random cycle. They check that the
records written after the abort are the model's records of exactly the
sub-blocks closed before it, whole and in order, and then replay the block.
Further runs of generated blocks and of the model's streams hand the next
block over in the ``tb_done`` cycle itself (the back-to-back handoff) or one
or two cycles after it, and drive other legal values on the ``tb_`` fields
in every cycle without ``tb_valid``. The share of handoffs in the
``tb_done`` cycle is 30 to 100 percent per run, and a run that makes none
fails. One generated run does both, on separate blocks. A block chosen for
an abort starts only from idle after the records of the previous block have
been written, and it neither takes nor makes a back-to-back handoff, because
the test does not model which records of the previous block an abort just
after such a handoff keeps.

The generator marks every ``coeff_abs_level_remaining`` code with its prefix
ones and Rice parameter. In generated blocks without an error the test
allows a ``NONE`` with reason ``RECORD`` after the last bin of a sub-block
only from a prefix of the block at the overflow length on, or when a prefix
of that sub-block came within three ones of it (the sub-block's starting Rice
parameter counts as a prefix of no ones). Any other such ``NONE`` must have
been taken while ``res_rec_busy`` was high. Each generated run reports the
blocks checked and the waits allowed, and the first other wait fails the run
with its block number.

Four more generated runs hold the handoff in ``P_START``, as the engine
does when S2 stalls. On 30 to 70 percent of the blocks the ``HANDOFF``
``NONE`` in S2 does not fire in the ``tb_valid`` cycle or in the one to three
cycles after it, and the test checks that the unit waits in ``P_START``
and then takes its first bin from the right phase. Three of the runs draw
the transform-skip range-extension tools, so the held blocks include
blocks that allow transform skip, bypassed blocks with ``tb_explicit`` and
blocks with ``tb_explicit`` that neither allow transform skip nor are
bypassed. The runs report the held blocks of each kind, and a run fails
when it holds none of a kind of which it has at least 20 blocks. Two of
the runs also hand blocks over in the ``tb_done`` cycle, and one injects
aborts.

Five generated runs code every block with persistent Rice adaptation. The
testbench plays the ``StatCoeff`` counters of ``nel_ctx``. It drives
``stat_coeff`` from registers and applies each write at its clock edge. The
generator gives the counters that each block starts with, and the testbench
compares its own counters with them in the cycle after every handoff that
follows a block without an error, and after the last block. Other blocks (the
first, those after an error, and those where the generator sets the counters
as at a slice start or a wavefront load) load the counters instead, and an
aborted block starts again from its own start counters. The levels are large
for 400 blocks and then small for 200, so every counter reaches 56 and
cRiceParam reaches 14 at every sbType, which the run checks in the
generator's summary. The runs cover held handoffs, handoffs in the
``tb_done`` cycle, aborts, and the transform-skip range-extension tools. A
run that writes no counter up or down fails. Four streams of the reference
model, coded with ``--persistent-rice`` and ``--large-levels`` in one slice
per picture, are replayed as well. The testbench starts their counters at 0
in every job and plays them from the unit's writes, so only the records
check the counters there. Every job of these streams must reach cRiceParam 14
and ``StatCoeff`` 56 by the model's summary.

The unit test sets ``TAIL_OVERLAP`` to 1. The same test replays intra-only libx265 streams (two pictures each,
decoded by the reference model into traces) with ``s2_fire`` always high,
``rec_afull`` low, the next block handed over in the cycle after
``tb_done``, and one bypass bin in the first bypass cycle after a regular
bin, as the core delivers them. It prints, per stream, the bins, the busy
cycles from ``tb_valid`` to ``tb_done`` and the ``NONE`` cycles by reason.

.. list-table::
   :header-rows: 1

   * - stream
     - bins
     - busy cycles
     - bins per cycle
     - ``PREFETCH``
     - ``RECORD``
     - ``HANDOFF``
   * - testsrc2 416x240 QP 22
     - 110,888
     - 72,049
     - 1.54
     - 2,048 (2.8%)
     - 16
     - 4,096
   * - testsrc2 416x240 QP 37
     - 38,733
     - 37,144
     - 1.04
     - 1,564 (4.2%)
     - 0
     - 3,128
   * - mandelbrot 208x120 QP 22
     - 58,139
     - 40,316
     - 1.44
     - 1,326 (3.3%)
     - 0
     - 2,652
   * - mandelbrot 208x120 QP 37
     - 18,681
     - 18,882
     - 0.99
     - 876 (4.6%)
     - 0
     - 1,752
   * - noise 208x120 QP 22
     - 322,858
     - 187,253
     - 1.72
     - 1,272 (0.7%)
     - 0
     - 2,544
   * - noise 208x120 QP 37
     - 116,891
     - 111,431
     - 1.05
     - 519 (0.5%)
     - 0
     - 1,038
   * - testsrc2 64x64 QP 22, CTU 16
     - 25,841
     - 16,253
     - 1.59
     - 438 (2.7%)
     - 0
     - 876
   * - testsrc2 64x64 QP 37, CTU 16
     - 10,203
     - 9,310
     - 1.10
     - 321 (3.4%)
     - 0
     - 642

The two ``HANDOFF`` cycles and the ``PREFETCH`` cycle after the last
position are the fixed cost of a block in this harness. In the engine a
block that follows another block of the same transform unit has one
``HANDOFF`` cycle fewer.

``make test_res_random`` replays ten streams of the reference model's
random-syntax encoder through the same harness, with dense coefficients
(density 75 to 95), transform skip, transquant bypass, sign data hiding on
and off, escape codes, QP from 0 to 51 and bit depths of 8 and 10, with
random ``s2_fire``, ``s2_byp_n`` and ``rec_afull``.

``make test_res_abort`` decodes dense blocks of long escape codes from the
generator, each once without an abort and then again with ``abort`` at
every cycle from three cycles before to four after the last bin of each
sub-block with an escape code, with ``TAIL_OVERLAP`` at 0 and 1. The
replays draw the same stimulus up to the abort. Nothing fires in the abort
cycle, and in some runs nothing fires in the cycle before it either, as
after an ``OVERRUN``. The words written after the abort must be exactly the
records of the sub-blocks whose last bin fired before the abort cycle, and
``res_rec_busy`` must stay high until their last word. The same test also
decodes error-free generated blocks of every kind and aborts in the cycle
before the closing bin of every coded sub-block, in the cycle of that bin,
and in the cycle after it, which is where the abort of a read error that
arrives with the closing bin falls. Only the last keeps the sub-block's
record.
``make test_res_wrap`` decodes 4x4 blocks with a ``coeff_abs_level_remaining``
whose prefix is too long for any 16-bit level, so that its level would wrap
a 32-bit accumulator if it were decoded to the end, at each Rice parameter
from 0 to 4 and at each start offset within a group of four bypass bins
from the first sign bin. The unit must raise ``PREFIX_LIMIT`` right after
the prefix bin at the limit, with no bin decoded past it. Two more runs do
the same under persistent Rice adaptation at each Rice parameter from 5 to
14, where the code either starts at the parameter from its counter or is
raised to it by an earlier code of the sub-block. At parameter 14 that raise
can leave the damaged code as the second code of a bypass group, which must
stop at its second prefix one in the same cycle.

Sequencer to ``nel_ctu``
------------------------

At picture start the sequencer holds the picture record fields and the tile
boundaries. For each slice segment it raises ``seg_start`` with the segment
fields (slice record words 0 and 3), the CTU limit ``seg_limit_ts`` (the
tile-scan address of the next segment's first CTU when that record is good
and above the segment's start, or ``PicSizeInCtbsY``),
and the substream count. ``nel_ctu`` walks the CTUs, issues ``INIT`` or the
save and load operations at the rules of H.265 9.3.1, writes the CTU
records, raises ``ctu_done`` with the raster address after each CTU end
(the sequencer writes the CTU end record), and ends the segment with
``seg_end`` when ``end_of_slice_segment_flag`` is 1, or with ``seg_err``
and an error code. ``abort`` from the sequencer returns ``nel_ctu``,
``nel_res`` and the core to idle in one cycle.

Coding-tree unit internals
--------------------------

``nel_ctu`` keeps a phase register that names the syntax element whose
operation sits in S2, together with the element's own counters (quadtree
address, transform-tree address and depth, partition index, bypass bins
left). Each cycle it builds two candidate descriptors from registered state
only, one for each value of the bin in S2. A descriptor holds the next
phase, the operation and context, the record words its firing may push, and
the effects that the state update applies when the descriptor is selected
(entering a quadtree or transform node, deciding a leaf CU, entering a
sub-FSM). The update at the firing edge then adds the values that arrive
late: the bin itself, the bypass bits consumed and the raw PCM sample.

The coding quadtree, the CU header and the CTU loop are handled by the
phase control and the candidate builder, and ``nel_ctu`` itself registers
the picture fields and connects the submodules. Intra syntax, the
transform tree and inter prediction units are sub-FSMs with their own
phase registers. A sub-FSM is active while the
main phase names it, and it presents its own two candidates, each of which
may instead ask to exit. The candidate builder then substitutes the main
FSM's candidate for the exit (the next quadtree node, the transform tree,
the next prediction unit or ``rqt_root_cbf``). The candidate builders of
the main FSM, the intra syntax and the transform tree fill their
descriptors through the same tasks (``rtl/include/nel_ctu_cand_set.vh``),
and every picture field those tasks use is passed to them as an argument.
The main FSM's two builders share their descriptor arrays and defaults
(``rtl/include/nel_ctu_cand_desc.vh``), and the intra and transform-tree
builders present their candidates through one output block
(``rtl/include/nel_ctu_cand_out.vh``).

.. list-table::
   :header-rows: 1

   * - submodule
     - role
   * - ``nel_ctu_ctl``
     - the phase register and the state update at the firing edge, the CU
       and quadtree registers, the CTU, CU and PU record words, and the
       segment status pulses
   * - ``nel_ctu_cand``
     - the candidate builder of the main FSM, with the CTU loop phases,
       the context operation at a substream start, the record room check
       and the stalled operation
   * - ``nel_ctu_cand_qt``
     - the candidates of the quadtree, CU header and prediction unit
       phases, the skip and split contexts and the next quadtree node
   * - ``nel_ctu_intra``
     - ``pcm_flag`` and PCM samples, ``prev_intra_luma_pred_flag``,
       ``mpm_idx``, ``rem_intra_luma_pred_mode``,
       ``intra_chroma_pred_mode``, and the intra CU record
   * - ``nel_ctu_ipm``
     - left and above luma modes at 4x4 granularity for the CTU, and the
       derivation of ``IntraPredModeY`` and ``IntraPredModeC`` (one cycle
       per partition, in the cycle after its syntax ends)
   * - ``nel_ctu_tt``
     - the transform-tree registers and their update, ``cu_qp_delta``, the
       TU records and the residual handoff
   * - ``nel_ctu_tt_cand``
     - the candidates of the transform tree, with ``interSplitFlag`` and
       the inferred ``cbf_luma`` of an inter root
   * - ``nel_ctu_pu``
     - ``merge_flag``, ``merge_idx``, ``inter_pred_idc``, ``ref_idx_lX``,
       ``mvd_coding`` and ``mvp_lX_flag`` of one prediction unit, and the
       PU records of the CU
   * - ``nel_ctu_walk``
     - tile, CTU and raster counters; at a segment start, a nine-step
       division of ``seg_addr_rs`` by ``PicWidthInCtbsY`` and a nine-step
       multiply for the tile origin; registered availability flags
   * - ``nel_ctu_nbr``
     - ``CtDepth`` and ``cu_skip_flag`` of the CTU's bottom and right edges
       (8 entries each) and the above line buffer, one ``nel_ram_dp`` word of
       24 bits per 64 luma columns
   * - ``nel_ctu_sao``
     - the SAO syntax of one CTU and the SAO words of the CTU record
   * - ``nel_ctu_byp``
     - bins consumed from a bypass group, for fixed-length and unary
       elements
   * - ``nel_ctu_rec``
     - an 8-word record queue in front of the engine record FIFO

Quadtree and transform-tree positions are z-order addresses inside the CTU
(8x8 units for CUs, 4x4 units inside the CU for TUs). After a leaf the next
node is at the address plus the leaf's area, and its size follows from the
trailing zero base-4 digits of that address, so the walk needs no stack.
The parent ``cbf_cb`` and ``cbf_cr`` are kept per transform depth. The
columns and rows of 8 samples of the CTU that lie inside the picture are
registered at each CTU, so a node wholly inside the picture is entered
directly. A node that crosses the picture edge or lies outside it passes
through one ``NONE`` cycle that skips it or applies the implicit split.

``nel_ctu`` registers the picture fields that its candidates and its
residual handoff use, so they must be stable from the cycle before
``seg_start``. The segment fields are
taken at ``seg_start``. ``seg_num_ref_l0`` and ``seg_num_ref_l1`` carry
``num_ref_idx_l0_active_minus1`` and ``num_ref_idx_l1_active_minus1``, and
``seg_max_merge`` carries ``MaxNumMergeCand``.

Neighbor depths are decided at the edge where the leaf CU is decided, which
is always at least one operation before the next ``split_cu_flag``
candidate reads them. A CU's ``cu_skip_flag`` is decided at the edge where
the flag resolves (in I slices, 0 at the leaf decision). A skipped CU whose
last bin is its ``cu_skip_flag`` (``MaxNumMergeCand`` equal to 1) is
followed by one ``NONE`` cycle when the next operation would be the next
CU's ``cu_skip_flag``, because that context reads the flag in flight. The
bound checker asserts that neither flag is read in the cycle it is decided.
Both are written into the left and above storage one cycle later (see
below). The line buffer word of a CTU is read in the CTU's first cycle and
written back in its last one, and these two never fall in the same cycle.
A CTU can count a neighbour as available that no CTU has written since
reset, when that neighbour lies in a slice segment lost from the access
unit. Each line buffer word therefore has a valid bit, cleared in reset and set
by the word's write, and a word read without it gives zeros. The edge
storage of depths and skip flags resets to 0, and that of the intra modes
of ``nel_ctu_ipm`` to DC.

The bin in S2 (``s2_bin``, and the bypass bins through ``byp_done`` and
``byp_used``) resolves late in the cycle, so only the registers that the
next candidates or the next state update read take it in its own cycle.
Wide storage that no candidate reads takes the bin's effect from a register
one cycle later, and a reader that can come in that cycle sees the pending
write through a multiplexer. The record queue, the neighbor storage, the
SAO values, the PU record words, the intra mode syntax, the PCM sample
accumulator and the mode fill of an inter or PCM CU are built that way. The
words that a phase may push are chosen from registered state alone (the
phase, the PCM sample count and the pending pushes), outside the firing
update, so neither the bin nor the firing of S2 selects them, and the bin
only sets how many are pushed. The fields that the bin decodes itself are
zero in the pushed words and are added one cycle later (``push_late``),
from the registers that capture them, to the staged words on their way into
storage and to the queue head. The cycles toward the core and the records
are the same as with writes at the bin's own edge.

.. list-table::
   :header-rows: 1

   * - registers
     - written by the bin
     - reason or forwarding
   * - ``nel_ctu_ctl`` phase, stall, quadtree and CU registers, PU and
       record indices, status pulses
     - in its cycle
     - the next candidates and the next state update read them
   * - ``nel_ctu_sao``, ``nel_ctu_intra``, ``nel_ctu_tt`` and
       ``nel_ctu_pu`` phase, element and value registers (such as the SAO
       types, ``prev_intra_luma_pred_flag``, ``merge_flag``,
       ``inter_pred_idc``, ``ref_idx_lX`` and the mvd suffix),
       ``nel_ctu_walk`` counters
     - in its cycle
     - the sub-FSM candidates read them, or the next bins of the element
       accumulate into them
   * - ``late_*`` registers of ``nel_ctu_sao``, ``nel_ctu_pu``,
       ``nel_ctu_intra``, ``nel_ctu_tt`` and ``nel_ctu_ctl``
     - in its cycle
     - the strobe, slot and decoded value of each pending write, and the
       decoded fields of the pushed words (``merge_flag``, ``merge_idx``
       and ``mvp_lX_flag`` of the last PU word, ``merge_idx`` of the skip
       CU word, ``rqt_root_cbf``, ``CuQpDeltaVal`` and the PCM sample)
   * - ``nel_ctu_tt`` handoff fields ``tb_log2``, ``tb_cidx``,
       ``tb_lower``, ``tb_scan``, ``tb_ts_allowed``, ``tb_bypass`` and
       ``tb_sdh``
     - in its cycle, at the first handoff of a transform unit
     - the bin decides only that the handoff is taken and, through
       ``cbf_luma``, whether its block is luma. Each field is then chosen
       between a luma and a chroma value that is formed from registered
       CU, transform-tree, mode and picture fields. The fields of the
       next block of the unit are loaded from registers alone while
       ``nel_res`` works
   * - ``nel_ctu_tt`` range-extension fields ``tb_ts_ctx``,
       ``tb_explicit`` and ``tb_implicit``
     - in its cycle, with the other handoff fields
     - ``tb_ts_ctx`` and ``tb_explicit`` come from the registered picture
       fields and ``cu_intra_reg`` alone. ``tb_implicit`` is chosen, like
       ``tb_scan``, between the conditions of the luma and the chroma
       mode of the block's partition, both formed before the bin
   * - ``nel_ctu_rec`` pointers, count and open-record count
     - in its cycle
     - the room checks, ``ctu_rec_busy`` and the handoff read the count
       in the next cycle
   * - ``nel_ctu_rec`` staged words
     - never, the decoded fields are added one cycle later
     - the words are chosen from registered state, and storage and the
       queue head take the decoded fields from ``push_late``
   * - ``nel_ctu_nbr`` write strobes and the skip flag
     - in its cycle
     - three bits that hold the pending write
   * - ``nel_ctu_nbr`` left and above ``CtDepth`` and ``cu_skip_flag``
     - one cycle later, at the CU of the flag
     - the candidates and the line buffer write take the pending write
       through a multiplexer
   * - ``nel_ctu_rec`` word storage
     - one cycle later, from the staged words
     - the queue head is taken from the staged words until they are
       written
   * - ``nel_ctu_sao`` offsets, signs, band positions, edge classes and
       merge flags
     - one cycle later
     - the CTU record pushed in the next cycle and the count of nonzero
       band offsets take the pending write through a multiplexer
   * - ``nel_ctu_pu`` PU record words
     - one cycle later, from the words built at the unit's last bin
     - the PU records pushed at ``rqt_root_cbf`` in the next cycle take
       the pending words through a multiplexer
   * - ``nel_ctu_pu`` mvd
     - one cycle later, from the sign and the magnitude
     - none, because a unit ends at least one operation after its last
       ``mvd_sign_flag`` and its record words take the mvd in the cycle
       after it ends
   * - ``nel_ctu_intra`` ``mpm_idx``, ``rem_intra_luma_pred_mode`` and
       ``intra_chroma_pred_mode``
     - one cycle later
     - the mode derivation in the next cycle and the CU record take the
       pending write through a multiplexer
   * - ``nel_ctu_intra`` PCM sample accumulator
     - one cycle later
     - the sample word of the next cycle takes the pending sample through
       the same shift
   * - ``nel_ctu_ipm`` left and above modes, ``IntraPredModeY`` and
       ``IntraPredModeC`` of an inter or PCM CU
     - one cycle later, at the position of that CU
     - none, because no mode is derived or read before the next CU's
       syntax

The bound checker compares every word that leaves the queue with a shadow
of the queue written at the push edge, to which the decoded fields are
added one cycle later. It asserts that the forwarded neighbor flags, SAO
words, PU record words and mode syntax read the same before and after their
writes land, that every PCM sample word carries the samples before it, that
a queued word does not change while it waits and that a late mode fill
never meets a mode derivation. The CU record of an intra CU is pushed only
in the transform tree, which the checker asserts as well, because the
phases that push their own words choose them without regard to it. The
words pushed in the cycle of ``abort`` are never written, while the words
pushed in the cycle before it are written in the abort cycle, so the
records that the queue keeps at an abort are complete.

Every CTU starts with two ``NONE`` cycles (line buffer read and latch).
The line buffer word is written back in the cycle in which
``end_of_slice_segment_flag`` fires, so the last operation of the CTU goes
straight to that flag. Only a CTU whose last node lies outside the picture
passes through one more ``NONE`` cycle before it. The CTU record, with its SAO words, is pushed in the
cycle after the last SAO bin, under the root ``split_cu_flag``, which pushes
no record itself. That needs the CTU to lie wholly inside the picture, a
CTB larger than the smallest CU and at most 4 words in the queue when SAO
ends. Otherwise, and when the slice has no SAO, a ``NONE`` cycle after the
SAO syntax writes the CTU record. The intra CU record is pushed by
``nel_ctu_intra`` in the first cycle in which its modes are derived and the
queue has room for its two words (three for a 4:4:4 ``PART_NxN`` CU), while
the transform tree is already decoding. Until then every candidate that
pushes a record word is replaced by a stall, so the CU record precedes the
TU records. The skip CU record is pushed at the edge of its last bin. The
inter CU record and the first PU record are pushed at the edge of
``rqt_root_cbf``, or of the last bin of a ``PART_2Nx2N`` merge PU, which
has no ``rqt_root_cbf``. Each further PU record takes one ``NONE`` cycle
with reason ``RECORD``. Every coded transform block costs two ``HANDOFF``
cycles, or one when it follows another block of the same transform unit. ``nel_res`` must not write a record in the cycle
``tb_valid`` is high, because the TU record leaves the queue in that
cycle. A candidate whose firing would push more words than the queue can
take is replaced by ``NONE`` with reason ``RECORD``, and the operation is
presented again when there is room. A handoff is selected only when the
queue holds no word after the word it sends in the current cycle, and a
handoff whose operation pushes the TU record also needs ``rec_afull`` low,
so the queue holds only the TU record when ``tb_valid`` rises. That record
leaves in the first handoff cycle even if ``rec_afull`` has risen since,
which a word written in the selecting cycle (such as the previous TU
record) can cause. The FIFO still has room for it, because ``rec_afull``
was low one cycle earlier and the FIFO takes at most one word per cycle.
Waiting for ``rec_afull`` to fall instead would keep
the TU record queued while ``nel_res`` writes the records of the block, which
must follow it.

``nel_ctu_tt`` forms the handoff fields of a block from its own size
(``log2TrafoSizeC`` for chroma in 4:2:0 and 4:2:2) and from the partition
of its transform unit, which in an intra ``PART_NxN`` CU is the quadrant
at depth 1 of the transform tree. That partition selects the
``IntraPredModeY`` of a luma block and the ``IntraPredModeC`` of a chroma
block (one per partition only in a 4:4:4 ``PART_NxN`` CU), from which
``tb_scan`` and ``tb_implicit`` follow. ``tb_implicit`` is set for a mode
of 10 or 26 after the 4:2:2 mapping, so a 4:2:2 chroma mode of 34 (an
``intra_chroma_pred_mode`` of 1 or 2 that equals the luma mode of 26 or
10) maps to 31 and has none, while its luma block has. ``tb_explicit`` is
set in every block of an inter CU, whether or not the CU is bypassed,
because ``explicit_rdpcm_flag`` follows a bypassed block as well as a
transform-skipped one. The unit itself decodes no bin differently when
these tools are on. The checker bound into ``nel_ctu`` asserts that every
handoff field holds from the second cycle after a handoff while
``nel_res`` owns S1, that no block has both ``tb_explicit`` and
``tb_implicit``, and that no bypassed block allows transform skip.

The chroma format changes the transform tree, the intra syntax and the
PCM sample counts.
With ``chroma_format[1:0]`` equal to 2 every chroma cbf node holds two
flags per component, the upper and the lower square block, and the parent
cbfs kept per depth are four bits wide. The lower flag is coded when the
node is not split or ``log2TrafoSize`` is 3, as in H.265 7.3.8.8. With
``chroma_format[1:0]`` equal to 3 the chroma cbfs are coded at every depth
down to 4x4 transform blocks, whose ``cbf_cb`` at depth 4 uses the fifth
context, and every TU codes its own chroma blocks at its own size. A
transform unit hands its chroma blocks to ``nel_res`` in the order Cb
upper, Cb lower, Cr upper, Cr lower, skipping those whose cbf is 0, and
``tb_lower`` marks a lower block. The chroma ``scanIdx`` follows H.265
7.4.9.11: a chroma block of 4x4, or of 8x8 in 4:4:4, takes its scan from
``IntraPredModeC``. ``nel_ctu_ipm`` maps the chroma mode of a 4:2:2 CU
through H.265 Table 8-3 and, for a 4:4:4 ``PART_NxN`` CU, derives one
``IntraPredModeC`` per partition from that partition's luma mode. The four
``intra_chroma_pred_mode`` elements of such a CU follow the luma mode
syntax of all four partitions, each as one context bin and two bypass
bins, and ``nel_ctu_intra`` counts them with the partition index of the
luma syntax. Each mode is derived in the cycle after its element ends and
is given combinationally in that cycle, so the CU record of the last
partition needs no extra cycle. ``mode_c[23:0]`` carries the
``IntraPredModeC`` of partition ``i`` in bits ``[6*i +: 6]``, all four
equal unless the CU is a 4:4:4 ``PART_NxN`` CU. A PCM CU reads ``2 * (CbSize / SubWidthC) * (CbSize / SubHeightC)``
chroma samples.

The ``mvd`` bypass bins are decoded as three groups per component: the
``abs_mvd_minus2`` prefix, its suffix and the sign. A prefix of 15 ones
already gives an ``abs_mvd_minus2`` above 32766, so the unit stops there
with ``MVD_RANGE``. Otherwise the magnitude is checked with the sign, which
allows -32768 and not +32768.

The suffix bins resolve late in their cycle, so the magnitude is not added
up there. At the last suffix bin the unit keeps the suffix bits and the
leading one of the magnitude (``2 << k`` after a prefix of ``k`` ones,
known from the prefix) in two registers. The magnitude is the OR of the two,
because the suffix lies below its leading one, and it is formed in the
cycle of the sign bin, which comes one or more cycles later. The range check
and the mvd write therefore start from registers, and no cycle is added.

The context operation at a CTU start follows H.265 9.3.1: ``INIT`` at the
first CTU of a tile; with ``entropy_coding_sync_enabled_flag`` at the first
CTU of a row in a tile, ``WPP_LOAD`` followed by ``AINIT`` when the
top-right CTU is available and ``INIT`` otherwise; ``DEP_LOAD`` followed by
``AINIT`` at the start of a dependent segment; ``INIT`` at any other segment
start. ``WPP_SAVE`` is issued after the syntax of the second CTU of a row in
a tile, before ``end_of_slice_segment_flag``. ``DEP_SAVE`` follows every
``end_of_slice_segment_flag`` equal to 1, before ``seg_end``.

A ``cu_qp_delta_abs`` suffix whose Exp-Golomb prefix reaches five ones
(six at ``BitDepthY`` 12) already exceeds the largest legal value, so the
unit stops there with ``QP_DELTA`` instead of reading the rest of the code.
``end_of_subset_one_bit`` equal to 0 raises ``seg_err`` with
``SUBSET_BIT`` for the CTU that precedes the bit, and
``end_of_slice_segment_flag`` equal to 0 on the picture's last CTU, or on
the CTU before ``seg_limit_ts``, raises ``END_MISSING`` for that CTU. The
CTU end record and ``ctu_done`` follow the last terminate bin of the CTU,
so a CTU that fails at either bit has no good CTU end record. After any
error the unit presents ``NONE`` until ``abort``, and ends a bypass group
selected at the error edge after one bin.

The unit tests replay the reference model's bin traces with the core and
``nel_res`` played by the testbench (``make test_ctu`` for directed cases,
``make test_ctu_random`` for the random-syntax encoder's intra, P and B
streams, ``make test_ctu_x265`` for libx265 streams and ``make
test_ctu_errors`` for damaged traces and aborts), in all three chroma
formats. The testbench checks every ``tb_`` field at each handoff against
the model's trace, and ``tb_lower`` against the blocks that the model's TU
record names. It also derives ``tb_ts_allowed``, ``tb_ts_ctx``,
``tb_explicit`` and ``tb_implicit`` from the picture record and the model's
CU and TU records (the partition from the TU position in an NxN CU, and the
mode from the CU record), so each of these fields is judged twice. The
directed cases ``tools420``, ``tools422``, ``tools444`` and ``tools444big``
turn the range-extension tools on, with the largest transform-skip block
at 8x8, 16x16 and 32x32, NxN CUs with mixed modes, 4:2:2 chroma modes that
keep 10 and 26 or map 34 to 31, and a bypassed intra CU. The ``rts_``
streams of ``make test_ctu_random`` add the encoder's intra, P and B
streams with the tools, with and without ``cu_transquant_bypass_flag``, in
every chroma format and with the tools drawn per stream. A stream given
``+min_implicit``, ``+min_explicit`` or ``+min_large_ts`` fails unless it
hands over that many blocks with implicit RDPCM, with explicit RDPCM or
with transform skip above 4x4. The ``rrice_`` streams replay streams with
persistent Rice adaptation, with wavefronts, dependent slice segments,
transform skip and bypassed CUs, whose residual bins the testbench plays
like any others. The ``hand`` streams of ``make
test_ctu_random`` run with ``+rec_floor=24``, which keeps the testbench's
record FIFO at the ``rec_afull`` threshold, so every word that leaves the
queue raises ``rec_afull`` in the next cycle. They reach handoffs whose TU
record is pushed while the previous TU record leaves, in all three chroma
formats, and fail if none is reached. After an abort the replay skips the
dependent segments that follow, as the sequencer does, because their
neighbors and contexts come from CTUs that the aborted segment never
decoded. The libx265 replay is
repeated with every operation firing at once and reports the bins, the
cycles in which the unit owns S1 and its ``NONE`` cycles by reason.

Error abort
-----------

On ``seg_err`` or ``core_err`` the sequencer raises ``abort``, sends
``DROP`` for any unfinished record, flushes the bitstream stream and the
engine ``nel_nal``, writes a CTU end record with the error for the CTU
being decoded and the slice end record, and moves to the next independent
segment. A bitstream range that is still on offer when the flush is
raised stays on offer until it is taken, and the stream and the feed are
flushed a second time then, so its bytes never reach the next segment.
The descriptor stream is not flushed by a slice error. The
sequencer keeps the address of the next descriptor bytes it needs, and
after a flush of the descriptor stream (read error) it requests again from
that address and discards any partly parsed record. The bound from
detection to the next segment start is the drain of the bitstream stream's
outstanding bursts (four bursts, 200 cycles of latency plus 64 beats) plus
16 cycles.

NAL parser internals
--------------------

In header mode ``nel_nal`` connects a scanner (``nel_nal_scan``), two
lookahead buffers (``nel_fifo``) and a reader (``nel_nal_read``). The
scanner classifies each incoming beat in one cycle: a byte is an
emulation-prevention byte when it is 0x03 and the two raw bytes before it
are zero, and the same two-byte history finds start codes and the patterns
0x000000 and 0x000001 that end a unit. The rule is local, so no state beyond
the last two bytes is needed. A scanner register then emits the unit starts
and ends of the beat, one per cycle, into a 16-entry event queue, and passes
the beat into an 8-entry lookahead buffer only after the following beat is
scanned, because a unit can end in the last two bytes of a beat and be
found in the next. Every byte the reader sees has therefore had its events
queued first. The scanner also gives the reader its scan position, delayed
past the event queue latency.

Each entry of the two buffers carries the epoch bit of its access unit,
which the scanner toggles at every ``start``. ``nel_nal`` drops entries of
an older epoch at the buffer outputs, so the reader only sees entries of
the current access unit.

The reader holds two beats and an 8-byte RBSP queue. Each cycle it takes up
to six raw bytes, drops the emulation-prevention bytes among them and
appends up to four RBSP bytes, which sustains four window bytes per cycle.
A skip pops one beat per cycle. A unit's end is latched as soon as its event
reaches the head of the queue.

.. list-table::
   :header-rows: 1

   * - storage
     - size
   * - lookahead buffer
     - 8 beats of data and emulation-prevention flags
   * - event queue
     - 16 entries of kind, error flag and address
   * - beat pair, RBSP queue
     - 2 beats, 8 bytes with raw addresses

In engine mode ``nel_nal_feed`` holds two beats, the substream queue (two
entries), one held byte and the output register. The held byte is released
when the next RBSP byte arrives, or with ``by_sub_last`` once the raw
position reaches the substream end, which costs one cycle per substream.
An emulation-prevention byte is consumed in the same cycle as the byte after
it, so the feed delivers one RBSP byte per cycle. ``drop`` (one cycle)
discards the rest of the current segment at up to 16 bytes per cycle and
keeps the bytes of the segment queued behind it. The sequencer gives
``drop`` at every normal segment end, because ``cabac_zero_words`` and any
bytes that ``nel_bin`` did not read are still in the feed.

The feed reads ahead of ``nel_feed``. After the byte marked ``by_sub_last``
it goes on into the next substream, or into the range of the next segment,
while ``nel_feed`` still decodes the previous substream. A read error is
raised in byte order. A failed beat met while reading ahead raises
``by_err`` only once the consumer has crossed, that is, once that byte was
accepted and ``by_ready`` was seen high again (``cross_wait_reg``), or after
``drop`` or ``flush``. The segment still decoding therefore ends normally,
and the error is charged to the segment and picture whose bytes are in the
failed beat. A failed beat that the close of a segment or the drain of its
range passes over is kept in ``err_seen_reg`` and raised in the same way.
The bound checker of ``nel_nal_feed`` asserts that ``by_err`` never rises
while a byte with ``by_sub_last`` waits at the output and that it stays
high until ``flush``.

A failed beat can also hold only bytes that ``drop`` discards after the
segment has ended, so no segment needs them. The fetch stream delivers
nothing after an error response until it is flushed, so the feed cannot go
past such a beat. It raises ``by_err`` after the ``drop``, and the next
segment to start stops with ``AXI_READ`` before its first bin. When that
segment belongs to the same picture, the picture completes with
``AXI_READ`` as the specification requires. When it is the first segment of
a later picture, including one dispatched after the engine went idle, the
error is charged to that picture instead. The engine test attributes the
error to the picture whose access unit holds the failed range, so the
design and the test disagree in that case.

Sequencer internals
-------------------

The sequencer is made of six modules, each with one job.

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``nel_eng_desc``
     - reads the header section through the descriptor stream and parses the picture, tiles and slice segment records and the entry points
   * - ``nel_eng_ctl``
     - holds the current and pending pictures, runs the segment loop (segment decisions, start, normal end, read stop, error abort, picture end) and keeps the picture's first error
   * - ``nel_eng_range``
     - requests each segment's bitstream range, queues the next one ahead, and pushes the substream ends into ``nel_nal_feed``
   * - ``nel_eng_emit``
     - holds the record FIFO, tracks record boundaries at its input, and opens, closes and completes the picture
   * - ``nel_eng_raster``
     - converts the first missing CTU from tile scan to a raster address
   * - ``nel_eng_seq``
     - connects the five parts above

The descriptor reader streams the header section in order. It requests one
range from the first word it has not used to the end of the header
section, so the fetch unit keeps its descriptor bursts in flight and the
reader sees a steady word stream instead of one round trip per record. The
read-ahead described below is the only exception. It
parses the picture and tiles records, skips the scaling-list record by its
length, and for each slice segment record keeps the first four words in
the record queue, passes the entry points into a 16-entry entry-point
queue, and skips the words that follow them. The record queue holds three
slice records, and the reader holds a word whose queue is full.

A segment starts once the record after it is read, or at once when it is
the last segment of its picture. The next record gives ``seg_limit_ts`` and
lets the bitstream range of the next segment be queued ahead. The entry
points of segment ``k`` lie between its record and the record of segment
``k + 1``, and they leave the queue only while segment ``k`` decodes, so
more than 16 of them would hold the reader before the record that segment
``k`` waits for. When a record that is not the last of its picture has more
than 16 entry points, the reader therefore reads the first four words of
the next record ahead of them. It flushes the descriptor stream, requests
the 32 bytes at the next record (the address of word 3 plus eight bytes for
each word left in the record) and queues that record. It then flushes again
and requests from the first entry point to the end of the header section.
When the parse comes to the record read ahead, it passes its first four
words without queueing them a second time (``skip_head_reg``). The
read-ahead costs such a segment two descriptor round trips, and its first
entry point arrives one round trip after its record. A read error inside
the read-ahead is retried like any other, with the 32-byte range as the
end.

Entry points reach ``nel_eng_range`` one per cycle, each tagged with its
segment and picture, and are pushed into ``nel_nal_feed`` while the segment
decodes or dropped when the segment is skipped. Once every record of the
current picture is read and the rest of the range is passed, the reader
starts on the pending picture, whose picture fields go to a second
register set that is copied at the picture switch. When no pending picture
is queued at the switch, the reader restarts at the next picture's base
once the stream holds nothing more of the last one.

After a read error the reader waits for the stream's flush and requests
again from the first word it has not used, keeping its place inside a
record, and the completion of the picture whose descriptors were being
read carries ``AXI_READ``. The fourth error response in a row, with no good
beat between them, gives that picture up. The sequencer then aborts the
segment being decoded with ``AXI_READ`` and writes its slice end record,
drops the picture's records and entry points left in the queues, and ends
the picture with its picture end record, so segments not yet started get
no slice end record. The status of that record and the completion's error
are the first error of the picture, as for any other picture. That is
``AXI_READ`` unless a segment of the picture failed before the read error,
in which case both carry that segment's error and its CTU.

The segment loop drives the record FIFO input with a valid and ready pair.
Ready depends only on the FIFO and on the owners' words, never on the
loop's own outputs, so the next-state logic has no combinational path back
into itself.

For each segment the sequencer decides from the record and its state:

.. list-table::
   :header-rows: 1

   * - condition, in this order
     - action
   * - record marked bad
     - slice end with the record's error code (``HDR_SLICE`` if none), segment failed
   * - dependent, and the segment before failed
     - slice end with ``DEP_SKIPPED``
   * - first CTU at or past the picture size, or below the expected address
     - slice end with ``SLICE_ADDR``, segment failed
   * - first CTU above the expected address
     - the gap is recorded as missing, and the segment is decoded
   * - otherwise
     - the segment is decoded

The expected tile-scan address is 0 at the picture start, the last CTU plus
one after a good segment, and the CTU at which an error was detected plus
one after an abort, so the next independent segment is accepted at any
higher address. Skipped segments leave it unchanged. The sequencer counts
``ctu_done`` to know the tile-scan address of the current CTU, and converts
the first missing CTU to a raster address with a small sequential walk over
the tiles (two cycles per tile, one to register its size, and one cycle per
CTU row), which runs only when a gap is found.

A decoded segment requests ``[data start, NAL end)`` on the bitstream
stream, and while it decodes the sequencer queues the next segment's range
when that segment is in the same picture, not bad, independent and inside
the picture. While the last segment of a picture decodes, it queues the
pending picture's first segment in the same way when that record is already
read, good, independent and at address 0. Such a segment is always decoded
after a good end, because the CTU walk never passes ``seg_limit_ts``. The
descriptor reader works out each record's range length (NAL end less data
address) as the record's NAL end word enters the queue, and the sequencer
registers the length of the head and second records behind the queue read,
so no subtraction follows the queue's multiplexer. At a normal end the
sequencer waits until the CTU end record of every CTU of the segment (one
per ``ctu_done``) has entered the record FIFO, because it is the last
record ``nel_ctu`` writes for a CTU and ``nel_res`` has written its records
before it returns. It then raises ``abort`` for one cycle to clear the
core's staging buffer and ``drop`` for the feed, and writes the slice end
record. On an error it
raises ``abort``, flushes the bitstream stream and the feed, sends ``DROP``
when a record is unfinished at the FIFO input, writes the bad CTU end record
for ``cur_ctu_rs`` unless the last CTU end record was for that CTU, and
writes the slice end record. Because ``abort`` is registered, an owner can
still write a word in the detection cycle and in the abort cycle, and that
word can start a record, so the ``DROP`` decision waits until no owner word
enters the FIFO and neither owner holds a kept record (``res_rec_busy`` and
``ctu_rec_busy`` low). The record queue of ``nel_ctu`` keeps, across an
abort, the records that were complete in it before the abort cycle and drops
the words of an unfinished record. Such a record can be waiting there behind
the coefficient records of the previous transform block, which ``nel_res``
still writes. The residual and coding-tree records that were complete
before the error are therefore written ahead of the bad CTU end record, as
the model writes them.

A read error on the bitstream stream (``by_err`` from the feed) ends the
segment with ``AXI_READ``. The bins of its arrival cycle are counted, and an
owner can push the record that such a bin completes only later. The intra
CU record, for example, waits for the mode derivation of ``nel_ctu_ipm``
and for room in the coding-tree record queue, one or more cycles after the
CU's last bin, and an abort in that cycle would drop it. The sequencer
therefore enters a read stop (``M_STOP``) instead of aborting. There
``stop`` lets the arithmetic decoder fire only ``NONE`` operations and
``halt`` keeps the bin counters still, so the owners finish the pushes of
the syntax already decoded and decode nothing more. The stop ends with
``abort`` and the flushes of any other error when S2 holds an operation
other than ``NONE`` while ``nel_ctu`` has no CU record waiting
(``cu_rec_wait`` low), on a bin error, when the picture is given up, or after
31 cycles in which the record FIFO is not almost full, whichever comes first.
In normal decoding the stop is never entered, so it changes no cycle there.
A read error that meets a bin error in its arrival cycle aborts at once with
the bin error and counts no bin of that cycle. The bound checker of
``nel_eng`` asserts that no other operation fires during the stop and that
the stop ends with ``abort`` within its bound. The CTU end and slice end
records of a read error carry ``cur_ctu_rs`` of the arrival cycle, but the
completion reports the CTU address as all ones, because the error is not
tied to a CTU.

The record FIFO (67 bits, 64 entries, ``afull`` with fewer than 8 free) takes
the owners' words first and the sequencer's items only while no owner
writes. ``nel_ctu`` and ``nel_res`` never write in the same cycle, and a
bound checker asserts it. ``OPEN`` carries the record buffer fields from registers that are
loaded when it enters the FIFO, and the next picture's ``OPEN`` waits until
the previous ``CLOSE`` has left, which is also when ``eng_done_valid`` is
raised.

``eng_done_cycles`` counts the cycles in which ``eng_busy`` is high for the
picture, from the cycle after the engine takes the picture (or after the
previous picture's ``CLOSE`` for a pending one) to the cycle in which the
``CLOSE`` enters the FIFO. The sequencer's counter has not yet counted that
last cycle when ``CLOSE`` is taken, so the completion adds 1. On an engine
that decodes only these pictures after ``CNT_CLEAR``, ``ENG_BUSY`` is
therefore exactly the sum of their ``CPL_CYCLES``.

The engine test (``make test_eng_model``) runs the whole engine against the
reference model. Its testbench serves the descriptor and bitstream streams
from a memory with 4 to 40 cycles of latency and random gaps, withholds
``rs_ready`` on a random fifth of cycles, loads the header section that the
model writes for each picture into the record buffer, dispatches every
picture as soon as the engine takes it, and compares the CTU section word
by word and the completion's error, error CTU and bins with the model. It
runs 38 libx265 streams (six of them 4:2:2 and 4:4:4 at 8, 10 and 12
bits), 34 random-syntax encoder streams (one of them 4:4:4 with wavefronts and
cbfs at ``trafoDepth`` 4) and 19 runs with
descriptor read errors, some of which give the picture up. The streams of
persistent Rice adaptation and of bypass alignment, with their damaged
streams and bitstream read errors, run beside them (``verification.rst``),
and on every stream the test follows the model's bin trace operation by
operation. Four of these
runs read the damaged streams described below, so a picture has both a read
error and a segment that ends in ``END_MISSING``. Four more runs read two
streams whose first segment sets its end flag early (``EARLY_END`` in the
first CTU, or in the first CTU of the second wavefront row), with the read
errors on the record of a late segment, which the reader takes only after
the first segment has failed. Two of these runs give the picture up. The
test expects the model's ``EARLY_END`` in the picture end record and the
completion, and checks that the failed segment's slice end record leaves
the engine before the first error response. In every run the test
attributes the read error to the picture whose header section holds the
failed beat. It accepts ``AXI_READ`` in place of the model's status only
where the read error can have come first, that is, when no slice end record
with a segment error of that picture has left the engine before the first
error response. Twelve of the
libx265 streams are intra-only (two pictures each, QP 22 and 37, 64x64,
208x120 and 416x240, with slices and wavefronts). The other twenty have
eight 208x120 pictures in the default GOP of P and B pictures: one per
source at QP 22 and at QP 37 for each CTU size of 16, 32 and 64, one with
asymmetric partitions, five merge candidates, three reference pictures and
intra CUs in B pictures, and one Main 10 stream. The encoder streams cover tiles, wavefronts, slices,
dependent slices, PCM, transform skip, bypass, 8 and 10 bits, and P and B
pictures. In four of them the first slice segment of each picture has more
than 16 entry points (18 with wavefronts, 19 with tiles), and in two of
these the ``end_of_slice_segment_flag`` of that segment's last CTU is coded
as 0. For those two the test also checks that the model reports
``END_MISSING`` for every picture. One stream is cut short in the slice data
of its second picture, one bin after a transform unit whose record waits in
the record queue of ``nel_ctu`` behind the coefficient records of the
previous transform block, so that record must still be written after the
``OVERRUN``. Two more hold escape levels past the
range. Their levels of 32764 to 32772 in one stream are caught only by the
range check of their sub-block (``LEVEL_RANGE``), and most of their levels
of 32600 to 34000 in the other pass the prefix limit (``PREFIX_LIMIT``).
The test checks that the model reports that error for every picture of
these streams. For each stream the test prints the bins per busy cycle and the
``NONE`` cycles by reason. The default-GOP streams whose names end in
``_q22_gop`` and ``_q37_gop`` form the two throughput sets. The test fails
when one of them decodes fewer than 1.0 (QP 22) or 0.8 (QP 37) bins per
busy cycle, or when a QP 22 stream stalls on prefetch in 10% or more of its
busy cycles. The libx265 streams measure 0.91 to 1.76 bins per busy cycle.
The streams run in five simulations of the target: one for each throughput
set, one for the other libx265 streams, one for the encoder streams and
the descriptor read errors, and one for the streams of persistent Rice
adaptation (``rice_``), which the verification document describes. In
Verilator a single simulation of them all needs more than half of the
coverage run's time limit. ``ENG_MODEL_RUNS`` on the make command line
selects some of the simulations (``set_q22``, ``set_q37``, ``natural``,
``encoder``, ``rice`` and ``bs_errors``).

Eight clean streams (``ENG_MODEL_BS_ERRORS``: 64x64 intra, six slices,
dependent slices, wavefronts, non-uniform tiles, PCM at 10 bits, P and B
pictures, and 4:4:4) also take bitstream read errors, 205 runs in all, in a
sixth simulation of the same target. A clean run counts the stream's
bitstream beats, and each run then answers one beat drawn from the seed
with an error response, so the error reaches
the engine at a different bin each time. Two more runs (``slices6_hold``)
answer beats 46 and 60 of the six-slice stream. Their errors abort the
segment while the residual unit holds a sub-block for its range check and
the record writer is still writing that sub-block's record, which the cover
point ``c_abort_in_hold`` of the residual checker counts. Two further runs
(``tsrc64_444b8_ahead``) answer beats 120 and 121 of the 4:4:4 stream,
which lie in the range of its second picture while the first picture still
decodes its last bytes, so the feed must hold the error until the first
picture has ended. The test
attributes the error to the picture whose access unit holds the failed
range, which must complete
with ``AXI_READ``. The segment whose slice end record carries ``AXI_READ``
is the stopped one. The segments before it must hold the model's records,
and each later one the model's records with status 0 or no CTU. The
stopped segment must hold a prefix of the model's records, at most followed
by a CTU end record with status ``AXI_READ``. Its bins N, the completion's
bins less the model's bins of the other segments decoded, must lie from the
model's bin count at the last coefficient record written (``nelmodel
--record-bins``) up to below the count at the first one not written. The
first record not written must also lie past N when it has bins of its own
and is not a PCM record. The test prints each stopped segment and, at the
end, how many stopped exactly at the close of a coefficient record, which
the cover point ``corner_read_error_at_sub_block_close`` of the testbench
counts.

For longer runs, ``make test_eng_random`` makes ``ENG_RANDOM_COUNT``
encoder streams (20) with every option drawn from the seeds
``ENG_RANDOM_SEED`` (1000) upwards and runs them through the same
testbench and checks. It is not part of ``make test``.

The start-up test (``make test_eng_startup``) runs 9 of these streams with
200 cycles of latency on both streams, no gaps and ``rs_ready`` always
high, and dispatches each picture only when the engine is idle, so that no
pending picture hides the start-up. It reports the cycles from dispatch to
the picture's first bin, and from the sequencer taking a segment's record
to the segment's first bin. A picture needs one descriptor round trip and
one bitstream round trip before its first bin. A segment whose bytes were
queued while the segment before it decoded starts within a few cycles,
and the first segment of a picture and a dependent segment wait one
bitstream round trip.

.. list-table::
   :header-rows: 1

   * - start-up at 200-cycle latency
     - average
     - largest
   * - dispatch to first bin, 15 pictures
     - 429
     - 430
   * - segment record to first bin, 51 segments
     - 116.5
     - 213

Fetch and record writer internals
=================================

Read streams
------------

``nel_fetch`` instantiates one ``nel_fetch_stream`` per stream and shares
the AR register and the R input register between them. Each stream has its
own landing buffer, a ``nel_ram_dp`` of 128-bit beats divided into one slot
per outstanding burst. A stream of its own has a read port of its own, and
the R channel writes at most one stream per cycle, so no banking is needed.

.. list-table::
   :header-rows: 1

   * - streams
     - slots
     - beats per slot
     - landing buffer
   * - header and bitstream
     - 4
     - 16
     - 1 KB, two ``fakeregfile_64x64``
   * - descriptor
     - 4
     - 4
     - 256 B, flip-flops

A stream keeps the range being split (the head) and one queued range. When
the burst candidate register is empty and a slot is free, the head yields
its next burst: from the head address to the end of its 256-byte block
(64-byte for descriptor streams) or to the range end. The slot is reserved
at that moment, together with the burst's beat count, the byte offset of
its first byte, the offset of its end and whether it ends the range. The
round-robin arbiter loads one candidate per cycle into the AR register
when the register is empty or being accepted. A burst counts as
outstanding from that load until its ``RLAST`` has been registered.

R beats are registered once and written into the next position of their
stream's landing buffer. Bursts of one ID return in order, so the write
position only needs a slot and a beat counter. Each slot counts its landed
beats, and the read side reads a beat one cycle after it was written. The
read side computes ``rd_keep`` and ``rd_last`` from the slot's offsets while
the buffer is read, and places the beat into a two-entry output queue whose
head drives ``rd_*``. A slot is freed when its last beat is read. A beat
reaches ``rd_valid`` about four cycles after its R transfer.

The first error beat of a stream is landed like data, and its position is
kept. Later beats of the stream are ignored and no burst is started. The
read side delivers every beat up to that position, then the error beat. When
the error beat is taken, or on ``fl_req``, the stream clears its ranges,
candidate, slots and output queue and waits until its outstanding count is
zero.

Record writer
-------------

``nel_out`` instantiates one ``nel_out_source`` per source. Each holds a
two-entry item FIFO and a 512-byte packing buffer made of two 32-word
``nel_ram_dp`` (even and odd words), indexed by address bits [8:3], so a
256-byte block of the record buffer is one half of it.

.. list-table::
   :header-rows: 1

   * - register
     - meaning
   * - ``cursor``
     - address of the next word, committed or not
   * - ``commit``
     - end of the committed records
   * - ``drain``
     - start of the next burst
   * - ``room``, ``room_commit``
     - bytes left before the buffer end, from ``cursor`` and from ``commit``
   * - ``in_record``
     - the first word of a record has been taken and its last has not
   * - ``occ``, ``inflight``
     - words held in the packing buffer, and those of them already given to a burst
   * - ``issued``, ``received``
     - bursts issued and write responses received, modulo 256
   * - closed-job queue
     - two jobs waiting for write responses, each with its last burst number, bytes and error

A ``WORD`` taken while ``in_record`` is low starts a record, and its length
field is compared with ``room``. A record that does not fit sets the overflow
state at once, before any of its words enters the packing buffer.

A burst is offered when the committed words reach the end of the block that
holds ``drain``, or during ``CLOSE`` when committed words remain. The
round-robin arbiter loads one burst per cycle into the AW register while
fewer than 16 bursts await a write response and the four-entry queue of
accepted addresses has room. A burst enters that queue only when its AW
transfer has happened, so its write data can never lead its address. The
write data engine takes the queue in order, reads one beat per cycle from
the source's buffer, and sets ``WSTRB`` to zero for the half beats before
the burst start and after its end. The buffer space of a burst is freed
when its last beat is read.

Write responses of one ID return in order. A response belongs to the
oldest closed job whose last burst number has not been reached, or else to
the open job, and an error response sets ``AXI_WRITE`` there unless an
error is already recorded. A closed job is reported when ``received``
equals its last burst number.

Storage of the wrappers
-----------------------

.. list-table::
   :header-rows: 1

   * - wrapper
     - array
     - mapping
   * - ``nel_ram_dp``
     - up to 4,096 bits
     - flip-flops
   * - ``nel_ram_dp``
     - ``DEPTH`` up to 32
     - ``fakeregfile_32x46``, one per 46 bits of width
   * - ``nel_ram_dp``
     - ``DEPTH`` up to 64
     - ``fakeregfile_64x64``, one per 64 bits of width
   * - ``nel_ram_dp``
     - deeper
     - ``fakeregfile_128x64``, one per 64 bits of width and 128 words of depth
   * - ``nel_ram_sp``
     - up to 4,096 bits
     - flip-flops
   * - ``nel_ram_sp``
     - ``WIDTH`` up to 64
     - ``fakeram_256x64``, one per 256 words of depth
   * - ``nel_ram_sp``
     - wider
     - ``fakeram_256x128``, one per 128 bits of width and 256 words of depth

Several rows of macros share the address bits below the row, and the row
read last is remembered to select the read data. The fakeregfile write
mask is tied high. The behavioural models in ``rtl/common/macros/`` carry
the macro names and serve simulation only. Synthesis file lists leave them
out so that the macros stay black boxes, and with ``SYNTHESIS`` defined the
models hold no array.

The read data of either wrapper holds the word read last until the next
read, through writes and idle cycles, so you can read a word once and use it
over several cycles. The flip-flop arrays do this by themselves. The
ASAP7 macros give valid read data only in the cycle after a read, so a
macro-mapped wrapper registers that a read took place, copies the word into
a hold register in that cycle, and selects the copy in every later cycle.
Both wrappers use ``nel_ram_hold`` for this. It costs ``WIDTH`` flip-flops
and a 2:1 multiplexer behind the macro output per wrapper, 1,551 flip-flops
in the large build. The behavioural
models drive their read data unknown after every cycle without a read,
which shows any loss of the hold in the simulator. Verilator runs in two
states and turns the unknown value into a defined one, so only the
simulator catches a reliance on data that the macro does not hold.
``nel_fifo`` holds exactly ``DEPTH`` entries in a ``nel_ram_dp`` followed by
two output registers, and it offers an entry three cycles after accepting
it.

Arrays over 4,096 bits
----------------------

Every array of the large build (four engines, 8192-pixel line buffers,
40-bit addresses) that holds more than 4,096 bits sits behind a wrapper and
maps to macros. The table lists them. The sizes come from the elaborated
large build, and a queue that is split into one array per field counts as
one array.

.. list-table::
   :header-rows: 1

   * - unit
     - storage
     - words x bits
     - wrapper
     - macros
   * - ``nel_hdr_ps``
     - PPS slots
     - 4,352 x 128
     - ``nel_ram_sp``
     - 17 ``fakeram_256x128``
   * - ``nel_hdr_ps``
     - SPS slots
     - 3,456 x 128
     - ``nel_ram_sp``
     - 14 ``fakeram_256x128``
   * - ``nel_hdr``
     - slice segment record staging
     - 512 x 64
     - ``nel_ram_sp``
     - 2 ``fakeram_256x64``
   * - ``nel_fetch_stream``
     - landing buffer of the header stream and of each bitstream stream
     - 64 x 128
     - ``nel_ram_dp``
     - 2 ``fakeregfile_64x64`` per stream
   * - ``nel_eng_seq``
     - record FIFO
     - 64 x 67
     - ``nel_fifo``
     - 2 ``fakeregfile_64x64`` per engine
   * - ``nel_csr``
     - command queue
     - 32 x 151
     - ``nel_ram_dp``
     - 4 ``fakeregfile_32x46``
   * - ``nel_csr``
     - completion ring
     - 32 x 172
     - ``nel_ram_dp``
     - 4 ``fakeregfile_32x46``

Everything else is stored in flip-flops and stays under 4,096 bits per
array. The largest are the context store of each engine (three sets of 161
contexts of 7 bits and four 6-bit counters, 3,453 bits, which the
requirements keep in flip-flops), the above line buffer of ``nel_ctu_nbr`` (128 x 24, a
``nel_ram_dp`` in flip-flops), the two packing buffer halves of each
``nel_out_source`` (32 x 64 each, in ``nel_ram_dp``), the lookahead buffer
of ``nel_nal`` (8 x 181), the per-engine completion queues of
``nel_sched`` (4 x 213 each) and its ready-picture queue (4 x 199), and the
ring tags of ``nel_csr`` (32 x 16). The small build's arrays are the same
or smaller.

Header path internals
=====================

``nel_hdr`` runs one job at a time. It requests the whole access unit on
fetch stream 0, starts ``nel_nal`` and opens the header section, then takes
the NAL units one by one. Each unit is dispatched in the cycle after its
``nu`` transfer, when the end of a unit of at most 64 bytes is known. A unit
whose end lies below ``nu_addr + 2`` is cut inside its header bytes, so it
fails the job with ``HDR_TRUNC`` and is skipped without being parsed. VPS,
SEI, AUD, filler, reserved types and units with ``nuh_layer_id`` above 0 are
skipped at once, and EOS and EOB also reset the POC state. An SPS or PPS is parsed into its slot. A slice segment header
is parsed, its payload is skipped, and its record is written while
``nel_nal`` skips. The job ends at ``au_done`` with the ``CLOSE`` item, and
``hdr_done_valid`` is raised in the cycle ``nel_out`` accepts it.
When the access unit ends with ``au_err`` and the job's first error is
``HDR_TRUNC`` from the last unit taken, the sequencer reports ``AXI_READ``
instead, because the read error cut that unit short.

Units
-----

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``nel_hdr``
     - element bus, readers of the parameter-set store, the slice record staging RAM and its registered write port
   * - ``nel_hdr_job``
     - job and NAL unit sequencing, slice segment record words
   * - ``nel_hdr_bits``
     - window stage of up to four bytes, 96-bit bit buffer filled from the stage with a registered leading-zero count, one element per cycle, raw address of the first slice data byte
   * - ``nel_hdr_ps``
     - parameter-set parsers and helpers below, slot status flip-flops, the SPS and PPS RAMs
   * - ``nel_hdr_sps``, ``nel_hdr_pps``
     - SPS and PPS syntax with their range checks; they write the field word and call the helpers below
   * - ``nel_hdr_ptl``
     - ``profile_tier_level()`` of the SPS, parsed and dropped
   * - ``nel_hdr_sps_lt``
     - long-term candidates of the SPS, written into the slot
   * - ``nel_hdr_scl``
     - ``scaling_list_data()`` with prediction, defaults and DC values, written straight into the slot
   * - ``nel_hdr_rps``
     - ``st_ref_pic_set()`` with inter-set prediction resolved at parse time, for the SPS and for slice headers
   * - ``nel_hdr_vui``
     - VUI and HRD parameters, parsed and dropped
   * - ``nel_hdr_seg``
     - slice segment header group: the two slice parsers and their helpers
   * - ``nel_hdr_slice``
     - slice segment header from its first flag to the SAO flags: identity, POC LSB, short-term set and long-term pictures
   * - ``nel_hdr_slice_tail``
     - the rest of the header: reference indices and list modification, weights, QP, deblocking, extension and alignment
   * - ``nel_hdr_pocs``
     - POC value lists of the resolved short-term set and long-term pictures, packed into back-end words
   * - ``nel_hdr_entry``
     - entry points, summed and packed two per word
   * - ``nel_hdr_lt``
     - long-term pictures of a slice header, with ``DeltaPocMsbCycleLt`` and the SPS candidates
   * - ``nel_hdr_pwt``
     - ``pred_weight_table()``, one record word per reference index
   * - ``nel_hdr_pic``
     - picture start (slot lookup, picture size, tile boundaries), tile-scan address, POC state
   * - ``nel_hdr_wr``
     - record words into an 8-entry ``nel_fifo`` in front of ``rs_*``

Element bus
-----------

Exactly one parser owns the bit reader at a time. It presents
``el_valid``, ``el_kind`` (``u(n)``, ``ue(v)``, ``se(v)`` or the byte
alignment) and ``el_bits`` from its registered state, and the reader
returns ``el_done`` with ``el_value`` in the same cycle, so a parser decodes
one element per cycle while its buffer holds the element. The window is
registered first: the reader takes all window bytes into a stage whenever the
stage is empty or empties in the same cycle, and moves the stage into the
buffer whenever the buffer holds 64 bits or fewer. It therefore still takes
four bytes per cycle and sustains one element per cycle for elements of up to
32 bits on average, and a unit's first element waits one cycle longer. The
window ports reach only the stage registers and the ``win_take`` logic,
because the layout puts hold buffers on every path from an input port to a
flip-flop (``doc/signoff.rst``), and those buffers are kept out of the paths
through the raw address adder and the emulation-prevention inference. The
end of the unit (``win_end``, with or without bytes) is staged like the
bytes, so the reader sees it only after the bytes before it.

To keep the element path short, the reader counts the leading zeros of the
next buffer head at the end of each cycle and registers the count with the
buffer. An Exp-Golomb element then needs only a shift by the registered
count and one carry chain (``codeNum`` for ``ue(v)``, a negation for
``se(v)``), and a ``u(n)`` element only a shift by ``n``. Widths that the
parsers derive (the short-term set index, list entries, entry point
offsets) are registered before the element that uses them, and so are
the values that checks compare against. When it starts, the slice tail
registers the bounds of ``slice_cb_qp_offset`` and ``slice_cr_qp_offset``
that keep each sum with the PPS offset within -12 to 12, so a decoded
offset meets only a 5-bit compare beside its own range check. It also
registers whether ``NumPicTotalCurr`` is 0, and a P or B slice without a
current reference picture fails at its
``num_ref_idx_active_override_flag`` of 0 or its last
``num_ref_idx_lX_active_minus1``. The slice
parser passes the POC LSB to ``nel_hdr_pic`` one cycle after the element,
and the POC is ready well before the first list that uses it. Writes into
the slice record staging RAM are registered once. The record writer reads
the staged words only after the header has ended, which a checker asserts. ``el_fail``
reports more than 31 leading zeros or wrong alignment bits, and
``el_trunc`` an element that runs past the unit's last RBSP byte. A caller
that starts a helper (profile, scaling lists, RPS, VUI, long-term
candidates, weights, entry points) waits for its ``done`` and error code.

The reader keeps, for every buffered byte, whether an emulation-prevention
byte preceded it in the raw stream, inferred from the zero run and checked
against the staged ``win_addr`` of each window. When the byte alignment of a slice
header completes, the raw address of the first slice data byte is the raw
address after the last taken byte, less the buffered bytes and the
emulation-prevention bytes between them.

Parameter-set store
-------------------

Each slot has a 3-bit status in flip-flops (empty, valid, failed with
``HDR_PARAM``, ``HDR_UNSUP`` or ``HDR_SIZE``), cleared by reset. A parser
marks its slot empty in the cycle after it has decoded the id, when its id
register holds the new id, writes the slot while it parses, and sets the
final status at the end, so a failed parameter set leaves its slot invalid.
A set whose id is out of range or cut off changes no slot, and a checker
asserts that a status changes only in the slot whose id its parser has
decoded. The data sits in two ``nel_ram_sp`` of 128-bit words, with these slot layouts.

.. list-table::
   :header-rows: 1

   * - store
     - slot stride
     - words
   * - SPS, ``NUM_SPS`` slots
     - 216
     - 0 field word, 1 to 128 RPS deltas (two words per set, 16 entries of 16 bits), 129 to 144 RPS counts and used flags (four sets per word), 145 to 148 long-term ``lt_ref_pic_poc_lsb_sps``, 149 their used flags, 150 to 212 scaling lists
   * - PPS, ``NUM_PPS`` slots
     - 68
     - 0 field word, 1 to 3 explicit tile column widths and row heights, 4 to 66 scaling lists

The field word holds the values of the parameter set that the records and
the slice parsers use, including the range-extension fields of the picture
record. The parser clears it when the parameter set starts, so a set
without a range extension leaves those fields zero. ``nel_hdr_sps`` reads
the nine SPS range-extension flags as one 9-bit element in ``S_RANGE``,
keeps the five transform-skip flags and
``persistent_rice_adaptation_enabled_flag``, and fails with ``HDR_UNSUP``
when one of the other three is set. ``nel_hdr_pps`` reads
``log2_max_transform_skip_block_size_minus2`` in its own ``ue(v)`` state
``S_RANGE_TS``, only when ``transform_skip_enabled_flag`` is 1, and fails
with ``HDR_PARAM`` above 3.

The scaling-list words hold the record's 1000 bytes in record order, so the
writer copies them. An SPS with scaling lists enabled and no list data is
stored with the default lists. At picture start ``nel_hdr_pic`` reads the
PPS words and the SPS field word into flip-flops, so a parameter set that a
later access unit redefines cannot reach a picture whose header section is
being written. Only the RPS sets, the long-term entries and the scaling
lists are read from the slot after that, and only within the same job. The
record writer takes every picture record field from the copies, so a PPS
sent again after the first slice segment of a picture, in the same job or a
later one, changes only the records of the pictures that start after it.

A third ``nel_ram_sp`` of 512 64-bit words stages one slice segment record:
entry points from word 0 (two per word, up to 768) and back-end words from
word 384. A dependent segment reuses the back-end words of its independent
segment.

Picture start and addresses
---------------------------

``PicWidthInCtbsY`` and ``PicHeightInCtbsY`` are shifts of the picture
size. Uniform tile spacing divides the width or height by the tile count
once with an 18-step restoring divider and then steps one boundary per
cycle with a quotient and remainder accumulator. Explicit widths are summed
one per cycle and checked against the picture size. The tile-scan address
of a segment's first CTB divides the raster address by ``PicWidthInCtbsY``
with the same divider, finds the tile column and row by comparing with all
boundaries at once, and adds three products of 10-bit values computed one
per cycle in a registered multiplier. Picture start takes about 15 cycles
without tiles and up to about 90 with uniform tiles, and a tile-scan
address about 25.

POC follows H.265 8.3.1. The first independent slice segment of the access
unit derives ``PicOrderCntVal`` and updates ``prevTid0Pic`` at once. After
EOS, EOB or reset the next picture is treated as the first of the bitstream.

Port names
==========

Units that serve several streams, sources or engines (``nel_fetch``,
``nel_out``, ``nel_csr``, ``nel_sched``) take flattened vectors with index
0 in the low bits: for example ``rq_addr[NUM_STREAMS*AXI_ADDR_WIDTH-1:0]``
holds stream ``s`` in ``rq_addr[s*AXI_ADDR_WIDTH +: AXI_ADDR_WIDTH]``.
Payloads that go to every engine from the scheduler (``disp_slot`` and the
rest) are shared buses, with ``disp_valid`` per engine.

.. list-table::
   :header-rows: 1

   * - module
     - parameters
     - port groups
   * - ``nel_top``
     - ``NUM_ENGINES``, ``MAX_PIC_WIDTH``, ``MAX_PIC_HEIGHT``, ``AXI_ADDR_WIDTH``, ``AXI_ID_WIDTH``, ``NUM_SPS``, ``NUM_PPS``
     - ``clk``, ``rst_n``, ``s_axil_*``, ``m_axi_*``, ``irq``
   * - ``nel_csr``
     - ``NUM_ENGINES``, ``AXI_ADDR_WIDTH``, ``NUM_SPS``, ``NUM_PPS``, ``MAX_PIC_WIDTH``, ``MAX_PIC_HEIGHT``
     - ``s_axil_*``, ``cmd_*``, ``cpl_*``, ``hdr_busy``, ``eng_busy``, ``cnt_*``, ``irq``
   * - ``nel_sched``
     - ``NUM_ENGINES``, ``AXI_ADDR_WIDTH``
     - ``cmd_*``, ``cpl_*``, ``job_*``, ``hdr_done_*``, ``disp_*``, ``eng_done_*``, ``out_done_valid``, ``out_done_bytes``, ``out_done_error`` (one per source, source 0 the header path)
   * - ``nel_fetch``
     - ``NUM_ENGINES``, ``AXI_ADDR_WIDTH``, ``AXI_ID_WIDTH``
     - ``rq_*``, ``rd_*``, ``fl_*`` (``NUM_STREAMS = 1 + 2*NUM_ENGINES``), ``m_axi_ar*``, ``m_axi_r*``
   * - ``nel_out``
     - ``NUM_ENGINES``, ``AXI_ADDR_WIDTH``, ``AXI_ID_WIDTH``
     - ``rs_*``, ``done_*`` (``NUM_SOURCES = 1 + NUM_ENGINES``), ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
   * - ``nel_nal``
     - ``AXI_ADDR_WIDTH``
     - ``start``, ``start_addr``, ``rd_*`` from stream 0, ``nu_*``, ``win_*``, ``skip``, ``au_done``, ``au_err``
   * - ``nel_hdr``
     - ``AXI_ADDR_WIDTH``, ``MAX_PIC_WIDTH``, ``MAX_PIC_HEIGHT``, ``NUM_SPS``, ``NUM_PPS``
     - ``job_*``, ``hdr_done_*``, ``hdr_busy``, ``rq_*`` and ``fl_*`` of stream 0, ``nal_start``, ``nal_start_addr``, ``nu_*``, ``win_*``, ``skip``, ``au_done``, ``au_err``, ``rs_*`` of source 0
   * - ``nel_eng``
     - ``ENGINE_ID``, ``AXI_ADDR_WIDTH``, ``MAX_PIC_WIDTH``, ``MAX_PIC_HEIGHT``
     - ``disp_*``, ``eng_done_*``, ``eng_busy``, ``bs_rq_*``, ``bs_rd_*``, ``bs_fl_*``, ``ds_rq_*``, ``ds_rd_*``, ``ds_fl_*``, ``rs_*``, ``cnt_*``

Engine internal port names
--------------------------

The sequencer in ``nel_eng`` drives these picture fields to ``nel_ctu``
(and the ones it needs to ``nel_res`` and the core), stable for the whole
picture: ``pic_width[13:0]``, ``pic_height[12:0]``, ``log2_ctb[2:0]``,
``log2_min_cb[2:0]``, ``log2_min_tb[2:0]``, ``log2_max_tb[2:0]``,
``max_th_depth_intra[2:0]``, ``max_th_depth_inter[2:0]``,
``bit_depth_y[3:0]``, ``bit_depth_c[3:0]``, ``chroma_format[1:0]``
(``chroma_format_idc``), ``amp_enabled``,
``sao_enabled``, ``pcm_enabled``, ``pcm_bit_depth_y[3:0]``,
``pcm_bit_depth_c[3:0]``, ``log2_min_pcm[2:0]``, ``log2_max_pcm[2:0]``,
``tq_bypass_enabled``, ``sdh_enabled``, ``ts_enabled``,
``ts_context_enabled``, ``implicit_rdpcm_enabled``,
``explicit_rdpcm_enabled``, ``log2_max_ts_minus2[1:0]``
(``log2_max_transform_skip_block_size_minus2``, picture record word 2 bits
39 to 43), ``cu_qp_delta_enabled``, ``diff_cu_qp_delta_depth[1:0]``,
``tiles_enabled``, ``entropy_sync``, ``pic_w_ctb[8:0]``, ``pic_h_ctb[8:0]``,
``pic_size_ctb[17:0]``, ``num_tile_cols_m1[4:0]``,
``num_tile_rows_m1[4:0]``, ``tile_col_bd[21*9-1:0]`` and
``tile_row_bd[23*9-1:0]`` (``colBd`` and ``rowBd``, entry ``i`` in bits
``9i +: 9``).

Per segment, with the pulse ``seg_start``: ``seg_addr_rs[17:0]``,
``seg_addr_ts[17:0]``, ``seg_slice_addr_rs[17:0]``, ``seg_dependent``,
``seg_slice_type[1:0]``, ``seg_sao_luma``, ``seg_sao_chroma``,
``seg_qp[6:0]``, ``seg_cabac_init_flag``, ``seg_max_merge[2:0]``,
``seg_num_ref_l0[3:0]``, ``seg_num_ref_l1[3:0]``, ``seg_mvd_l1_zero``,
``seg_index[9:0]``, ``seg_limit_ts[17:0]``. The core takes
``seg_qp`` and ``init_type[1:0]`` (0 for I slices; for P slices 2 when
``cabac_init_flag`` is 1, else 1; for B slices 1 when it is 1, else 2).

``nel_ctu`` outputs ``ctu_done`` (pulse) with ``ctu_addr_rs[17:0]``,
``cur_ctu_rs[17:0]`` (the CTU being decoded), ``seg_end`` (pulse after
``end_of_slice_segment_flag`` equal to 1 and its landing), ``seg_err``
(pulse) with ``seg_err_code[7:0]``, and ``owner_res`` (high while
``nel_res`` owns S1). ``nel_ctu`` writes the CTU record and the good CTU end
record of every CTU itself; the sequencer writes a bad CTU end record only
after an abort.

Candidate and result signals keep the names of the bin request protocol,
prefixed ``ctu_`` or ``res_`` at the owners' outputs (``ctu_c0_op``,
``res_byp_done`` and so on) and muxed by ``owner_res`` in ``nel_eng``. The
core outputs ``core_err`` (level until ``abort``) with
``core_err_code[7:0]``, and the counter events ``cnt_reg``,
``cnt_byp[2:0]``, ``cnt_trm``, ``cnt_pf_stall``, ``cnt_fd_stall``,
``cnt_rc_stall``.

``nel_res`` takes ``tb_valid`` (pulse), ``tb_log2[2:0]``,
``tb_cidx[1:0]``, ``tb_lower``, ``tb_scan[1:0]``, ``tb_ts_allowed``,
``tb_bypass``, ``tb_sdh``, ``tb_ts_ctx``, ``tb_explicit``, ``tb_implicit``, and returns ``tb_done`` (pulse), ``res_rec_busy`` (level) and
``res_err`` (pulse) with ``res_err_code[7:0]``. It also takes the picture
fields ``rice_persist`` (``persistent_rice_adaptation_enabled_flag``, picture
record word 2 bit 44) and ``bypass_align``
(``cabac_bypass_alignment_enabled_flag``, word 2 bit 45), drives
``res_c0_align`` and ``res_c1_align`` beside its other candidate fields, and
takes the working counters ``stat_coeff[23:0]``, and
drives the counter write ``stat_wr_en``, ``stat_wr_idx[1:0]`` and
``stat_wr_value[5:0]``, which ``nel_bin`` passes to ``nel_ctx``. The update
of a sub-block's counter is written by the edge of the block's ``tb_done``
at the latest, so a ``WPP_SAVE`` or ``DEP_SAVE`` after the CTU's syntax
copies it, and a later sub-block that reads the same counter sees it. ``nel_ctu`` returns
``ctu_rec_busy`` (level), high while its record queue holds words of
complete records.

Records from ``nel_ctu``, ``nel_res`` and the sequencer use
``*_rec_valid``, ``*_rec_kind[1:0]``, ``*_rec_data[63:0]``,
``*_rec_last`` into the engine's record FIFO (``nel_fifo``, 67 bits wide,
at least 32 entries), and the owners read ``rec_afull``.

Wrappers
--------

``nel_fifo`` has parameters ``WIDTH``, ``DEPTH`` (power of two) and
``AFULL_FREE`` and ports ``clk``, ``rst_n``, ``s_valid``, ``s_ready``,
``s_data``, ``m_valid``, ``m_ready``, ``m_data``, ``level`` and ``afull``
(registered, high while fewer than ``AFULL_FREE`` entries are free). Its
outputs come from registers. ``nel_ram_sp`` (single port, ``WIDTH``,
``DEPTH``: ``clk``, ``en``, ``we``, ``addr``, ``wdata``, ``rdata`` one
cycle after ``en``) and ``nel_ram_dp`` (one read and one write port:
``clk``, ``wr_en``, ``wr_addr``, ``wr_data``, ``rd_en``, ``rd_addr``,
``rd_data`` one cycle after ``rd_en``; a read of the address written in
the same cycle returns the old data) map arrays over 4,096 bits to the
ASAP7 ``fakeram`` and ``fakeregfile`` macros and smaller ones to flip-flops.
