=====================
Nellore-CABAC interface
=====================

Nellore-CABAC decodes HEVC Main and Main 10 access units from memory into
per-CTU syntax and coefficient records. You queue one job per access unit
through the register slave. The block reads the access unit over its AXI4
master, writes the picture's header section and CTU records into the job's
record buffer, and reports a completion for every job in submission order.

Besides 4:2:0, the block decodes 4:2:2 and 4:4:4 streams
(``chroma_format_idc`` 2 and 3) with luma and chroma bit depths up to 12,
as the format range extensions profiles of ITU-T H.265 Annex A code them.
Of the tools of the SPS and PPS range extensions, the transform-skip tools
are decoded: ``transform_skip_rotation_enabled_flag``,
``transform_skip_context_enabled_flag``, ``implicit_rdpcm_enabled_flag``,
``explicit_rdpcm_enabled_flag``, ``intra_smoothing_disabled_flag`` and
``log2_max_transform_skip_block_size_minus2``, and so are
``persistent_rice_adaptation_enabled_flag`` and
``cabac_bypass_alignment_enabled_flag``. A parameter set that turns
another range-extension tool on, a monochrome stream and a stream with
separate colour planes are rejected with ``HDR_UNSUP`` (see Header checks).
The records of 4:2:0 streams are the same whatever the profile, and a
stream with every range-extension tool off gives the same records as
before.

This document specifies everything that can be seen at the ports: the port
list, the register map, the job and completion formats, the record formats,
the error codes and the outcome of every collision between requests. The
internal organisation is described in ``microarchitecture.rst``.

Parameters and builds
=====================

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``NUM_ENGINES``
     - 4
     - CABAC engines, 1 to 4
   * - ``MAX_PIC_WIDTH``
     - 8192
     - widest picture in luma samples
   * - ``MAX_PIC_HEIGHT``
     - 4320
     - tallest picture in luma samples
   * - ``AXI_ADDR_WIDTH``
     - 40
     - memory master address width
   * - ``AXI_ID_WIDTH``
     - 4
     - memory master ID width, at least 4
   * - ``NUM_SPS``
     - 16
     - SPS slots
   * - ``NUM_PPS``
     - 64
     - PPS slots

Two builds are shipped. The large build (``rtl/nel_large.f``) has four
engines and ``MAX_PIC_WIDTH`` 8192. The small build (``rtl/nel_small.f``)
has one engine and ``MAX_PIC_WIDTH`` 4096. Both keep ``MAX_PIC_HEIGHT`` at
4320 and the full parameter-set slot counts.

Ports
=====

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - description
   * - ``clk``
     - in
     - 1
     - the only clock, 450 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - slave
     - 32-bit data, 12-bit address
     - AXI4-Lite register slave (``awaddr``, ``awprot``, ``wdata``, ``wstrb``, ``bresp``, ``araddr``, ``arprot``, ``rdata``, ``rresp`` and the handshakes)
   * - ``m_axi_ar*``, ``m_axi_r*``
     - master
     - 128-bit data
     - AXI4 read channels (``arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``, ``arcache``, ``arprot``, ``rid``, ``rdata``, ``rresp``, ``rlast``)
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - master
     - 128-bit data
     - AXI4 write channels (``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``, ``awcache``, ``awprot``, ``wdata``, ``wstrb``, ``wlast``, ``bid``, ``bresp``)
   * - ``irq``
     - out
     - 1
     - level interrupt, active high

The master issues INCR bursts only, with ``arsize``/``awsize`` of 16 bytes,
at most 16 beats, never crossing a 256-byte boundary. ``arcache`` and
``awcache`` are ``4'b0011`` and ``arprot``/``awprot`` are ``3'b000``. Read
data of different IDs may interleave. Write data is issued in the order of
the write addresses, and the master presents a burst's write data only after
its write address has been accepted. Every output of the block comes straight from a register.

Reset
=====

The block has one clock domain and one reset. While ``rst_n`` is low, no
port accepts or offers a transfer: ``s_axil_awready``, ``s_axil_wready``,
``s_axil_arready``, ``s_axil_bvalid``, ``s_axil_rvalid``,
``m_axi_arvalid``, ``m_axi_rready``, ``m_axi_awvalid``, ``m_axi_wvalid``,
``m_axi_bready`` and ``irq`` are low from the first rising edge at which
``rst_n`` is sampled low. Reset empties the command queue and completion
ring, invalidates every parameter-set slot, returns every engine to idle,
clears the sticky errors, the interrupt enables and the counters, and
abandons outstanding AXI transactions. The memory system must be reset
with the block. The staging registers reset to zero.

An access presented in the first cycle after ``rst_n`` rises is accepted
and served normally. The ready signals of the register slave rise one cycle
after ``rst_n`` is first sampled high, so such an access is accepted in its
second cycle.

Register map
============

All registers are 32 bits wide. Unmapped addresses read as zero and ignore
writes. Write-only registers, and bits outside a register's fields, read as
zero. Every access gets an ``OKAY`` response. Writes honour ``wstrb`` for
read-write registers. For the command registers (``CMD_PUSH``,
``CPL_POP``, ``CNT_CLEAR``) any write with a nonzero ``wstrb`` counts, and
``CNT_CLEAR`` also needs bit 0 of the data set. The write address and write
data channels are accepted independently. A write takes effect in the cycle
in which the later of its two halves is accepted, and a read returns the
value of the cycle in which its address is accepted. The slave accepts a new
read address once the previous read data has been taken, and holds off both
write channels while two write responses are waiting.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4E454C43
   * - 0x004
     - ``BUILD``
     - RO
     - [7:0] ``NUM_ENGINES``, [15:8] ``NUM_SPS``, [23:16] ``NUM_PPS``, [31:24] version, 0x01
   * - 0x008
     - ``MAX_SIZE``
     - RO
     - [15:0] ``MAX_PIC_WIDTH``, [31:16] ``MAX_PIC_HEIGHT``
   * - 0x010
     - ``STATUS``
     - RO
     - [5:0] command queue level (0 to 32), [13:8] completion ring occupancy (jobs taken and not popped, 0 to 32), [16] completion head valid, [17] header path busy, [27:24] engine busy, one bit per engine
   * - 0x014
     - ``ERR_STICKY``
     - RW1C
     - [0] ``CMD_OVERFLOW``, a push found the command queue full; [1] ``POP_EMPTY``, a pop found no valid completion at the head
   * - 0x018
     - ``IRQ_EN``
     - RW
     - [0] completion, [1] ``CMD_OVERFLOW``, [2] ``POP_EMPTY``
   * - 0x01C
     - ``IRQ_STATUS``
     - RO
     - [0] completion head valid, [1] ``CMD_OVERFLOW``, [2] ``POP_EMPTY``
   * - 0x020
     - ``CNT_CLEAR``
     - WO
     - a write with bit 0 set clears every engine counter
   * - 0x040
     - ``CMD_BS_LO``
     - RW
     - bitstream address [31:0]
   * - 0x044
     - ``CMD_BS_HI``
     - RW
     - bitstream address [``AXI_ADDR_WIDTH``-1:32]
   * - 0x048
     - ``CMD_BS_LEN``
     - RW
     - access unit length in bytes; a job of length 0 completes with ``HDR_NO_SLICE``
   * - 0x04C
     - ``CMD_REC_LO``
     - RW
     - record buffer address [31:6]; bits [5:0] read as zero
   * - 0x050
     - ``CMD_REC_HI``
     - RW
     - record buffer address [``AXI_ADDR_WIDTH``-1:32]
   * - 0x054
     - ``CMD_REC_SIZE``
     - RW
     - record buffer size in bytes; bits [2:0] read as zero
   * - 0x058
     - ``CMD_TAG``
     - RW
     - [15:0] software tag returned with the completion
   * - 0x05C
     - ``CMD_PUSH``
     - WO
     - pushes the staging registers as one job
   * - 0x080
     - ``CPL_INFO``
     - RO
     - [15:0] tag, [23:16] error code, [27:24] engine that decoded the picture (15 when none did), [31] valid
   * - 0x084
     - ``CPL_ERR_CTU``
     - RO
     - raster CTU address of the first error, 0xFFFFFFFF when there is none or it is not tied to a CTU
   * - 0x088
     - ``CPL_BYTES``
     - RO
     - access unit bytes consumed, which is the job's ``CMD_BS_LEN``, also for a job that ended on an error
   * - 0x08C
     - ``CPL_BINS``
     - RO
     - bins decoded for the picture (regular, bypass and terminate)
   * - 0x090
     - ``CPL_CYCLES``
     - RO
     - engine busy cycles spent on the picture
   * - 0x094
     - ``CPL_REC_BYTES``
     - RO
     - record bytes written for the job, header and CTU sections together
   * - 0x09C
     - ``CPL_POP``
     - WO
     - releases the head completion
   * - 0x100 + 0x40 e
     - ``ENG_BUSY``
     - RO
     - busy cycles of engine e
   * - 0x104 + 0x40 e
     - ``ENG_REG_BINS``
     - RO
     - regular bins of engine e
   * - 0x108 + 0x40 e
     - ``ENG_BYP_BINS``
     - RO
     - bypass bins of engine e
   * - 0x10C + 0x40 e
     - ``ENG_TRM_BINS``
     - RO
     - terminate bins of engine e
   * - 0x110 + 0x40 e
     - ``ENG_PF_STALL``
     - RO
     - cycles in which the bin pipeline waited for a value to be built (prefetch stalls, including unit handoffs)
   * - 0x114 + 0x40 e
     - ``ENG_FD_STALL``
     - RO
     - cycles in which the bin pipeline waited for bitstream bytes
   * - 0x118 + 0x40 e
     - ``ENG_RC_STALL``
     - RO
     - cycles in which the bin pipeline waited for record space

The engine counters wrap at 2^32. An engine is busy from the cycle it
starts a picture until it hands the picture's last record to the writer.
``irq`` is ``|(IRQ_STATUS & IRQ_EN)``, registered.

Jobs and completions
====================

You write a job into the staging registers and commit it with a write to
``CMD_PUSH``. The staging registers keep their values, so consecutive jobs
only need the fields that change. The command queue holds 32 jobs. The
block takes the oldest queued job when a ring slot is free and no job taken
before it still waits for the header path, and allocates that slot at the
same time. The slot is held until you
pop the completion, so the 32-entry command queue and the 32 in-flight jobs
are independent: you can have 32 jobs queued while 32 others are in flight.

A completion becomes visible at the head (``CPL_INFO.valid``) only when its
job is the oldest one not yet popped and every record write of the job has
its write response. Completions are therefore seen strictly in submission
order, although engines finish out of order. Read the other ``CPL_*``
registers after you have seen ``valid``, then write ``CPL_POP``. While
``valid`` is 0 the other fields of ``CPL_INFO`` and the other ``CPL_*``
registers read as zero.

Each picture that passes the header path goes to an engine. An engine is
idle while every picture dispatched to it has ended, and an engine has room
while fewer than four of its jobs wait for their completions to be written.
A picture goes to the lowest-numbered idle engine with room. When no idle
engine has room, it waits as the pending picture of the lowest-numbered engine that
has room and no pending picture, and that engine starts it when the current
picture ends. ``CPL_INFO`` names the engine.

The record buffer base must be 64-byte aligned (the low bits are ignored).
The block never writes outside ``[base, base + size)``.

Collisions
----------

.. list-table::
   :header-rows: 1

   * - requests that meet
     - outcome
   * - a read and a write accepted in the same cycle
     - the read returns the value before the write
   * - ``CMD_PUSH`` while the queue is full
     - the job is dropped, ``CMD_OVERFLOW`` is set, the response is ``OKAY``; the queue counts as full when it holds 32 jobs at the start of the cycle, even if the block takes a job in that cycle
   * - ``CMD_PUSH`` in the cycle the block takes a job
     - both happen, the level is unchanged
   * - ``CPL_POP`` while ``CPL_INFO.valid`` is 0
     - nothing is popped, ``POP_EMPTY`` is set
   * - a completion lands in the head slot in the cycle ``CPL_INFO`` is read
     - the read returns ``valid`` 0; the next read returns the completion
   * - ``CPL_POP`` in the cycle another completion lands
     - both happen; a completion that lands in the slot being popped cannot occur, because that slot is valid
   * - a read of ``CPL_*`` after a pop
     - returns the next slot, whose ``valid`` may be 0
   * - a write of 1 to a sticky bit in the cycle the same event sets it again
     - the bit stays set
   * - staging registers written after ``CMD_PUSH``
     - the pushed job keeps the values it was pushed with
   * - ``CNT_CLEAR`` in a cycle in which an engine counts
     - every counter reads zero after the write; the events of that cycle are not counted
   * - an access in the first cycle after reset
     - served normally

Record buffer
=============

A job's record buffer holds the header section, written by the header path,
followed by the CTU section, written by the engine that decodes the picture.
Every record is a sequence of 64-bit little-endian words. The first word of
every record holds:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - [7:0]
     - record type
   * - [19:8]
     - number of words that follow the first word
   * - [63:20]
     - payload of the first word

Every record is written whole or not at all. A record in the CTU section
never has more than 8 words, and a record whose decoding is abandoned is
discarded before any of it reaches memory. The header section may hold
longer records. A record whose length, taken from its first word, does not
fit between its offset and the end of the record buffer is not written, and
neither is any later record of the job, which completes with
``REC_OVERFLOW``. This holds in both sections, so after an overflow the
valid records of the job run from the record buffer base for exactly
``CPL_REC_BYTES`` bytes, and a header section cut this way ends on a record
boundary. Reserved bits are zero. Signed fields are two's complement.

An overflow in the CTU section stops the writing of records, not the
decoding. The engine decodes the rest of the picture as usual, so
``CPL_BINS`` and the engine's bin counters are those of the same job with a
record buffer large enough for all its records. A slice data error later in
the picture follows its own rules for the bins counted, and the completion
still reports ``REC_OVERFLOW``, because that error was detected first.
``CPL_CYCLES`` of such a job counts the engine's busy cycles as usual, and
the reference model does not predict it.

Header section
--------------

The header section is the picture record, a tiles record, a scaling-list
record when ``scaling_list_enabled_flag`` is 1, and one slice segment record
per slice segment NAL unit of the picture, in NAL order. Its length in bytes
is the offset of the first CTU-section record.

Picture record (0x01)
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - [33:20]
     - ``pic_width_in_luma_samples``
   * - 0
     - [46:34]
     - ``pic_height_in_luma_samples``
   * - 0
     - [49:47]
     - ``CtbLog2SizeY``
   * - 0
     - [52:50]
     - ``MinCbLog2SizeY``
   * - 0
     - [55:53]
     - ``MinTbLog2SizeY``
   * - 0
     - [58:56]
     - ``MaxTbLog2SizeY``
   * - 0
     - [61:59]
     - ``max_transform_hierarchy_depth_intra``
   * - 1
     - [2:0]
     - ``max_transform_hierarchy_depth_inter``
   * - 1
     - [6:3]
     - ``BitDepthY``
   * - 1
     - [10:7]
     - ``BitDepthC``
   * - 1
     - [11]
     - ``amp_enabled_flag``
   * - 1
     - [12]
     - ``sample_adaptive_offset_enabled_flag``
   * - 1
     - [13]
     - ``pcm_enabled_flag``
   * - 1
     - [17:14]
     - ``PcmBitDepthY``
   * - 1
     - [21:18]
     - ``PcmBitDepthC``
   * - 1
     - [24:22]
     - ``Log2MinIpcmCbSizeY``
   * - 1
     - [27:25]
     - ``Log2MaxIpcmCbSizeY``
   * - 1
     - [28]
     - ``pcm_loop_filter_disabled_flag``
   * - 1
     - [29]
     - ``scaling_list_enabled_flag``
   * - 1
     - [30]
     - ``strong_intra_smoothing_enabled_flag``
   * - 1
     - [31]
     - ``transquant_bypass_enabled_flag``
   * - 1
     - [32]
     - ``sign_data_hiding_enabled_flag``
   * - 1
     - [33]
     - ``transform_skip_enabled_flag``
   * - 1
     - [34]
     - ``cu_qp_delta_enabled_flag``
   * - 1
     - [36:35]
     - ``diff_cu_qp_delta_depth``
   * - 1
     - [37]
     - ``constrained_intra_pred_flag``
   * - 1
     - [38]
     - ``tiles_enabled_flag``
   * - 1
     - [39]
     - ``entropy_coding_sync_enabled_flag``
   * - 1
     - [44:40]
     - ``num_tile_columns_minus1``
   * - 1
     - [49:45]
     - ``num_tile_rows_minus1``
   * - 1
     - [50]
     - ``loop_filter_across_tiles_enabled_flag``
   * - 1
     - [51]
     - ``pps_loop_filter_across_slices_enabled_flag``
   * - 1
     - [52]
     - ``sps_temporal_mvp_enabled_flag``
   * - 1
     - [53]
     - ``weighted_pred_flag``
   * - 1
     - [54]
     - ``weighted_bipred_flag``
   * - 1
     - [55]
     - ``lists_modification_present_flag``
   * - 1
     - [58:56]
     - ``log2_parallel_merge_level_minus2``
   * - 1
     - [59]
     - ``deblocking_filter_override_enabled_flag``
   * - 1
     - [60]
     - ``pps_deblocking_filter_disabled_flag``
   * - 1
     - [61]
     - ``cabac_init_present_flag``
   * - 1
     - [62]
     - ``sps_strong...`` reserved, zero
   * - 2
     - [9:0]
     - ``PicWidthInCtbsY``
   * - 2
     - [18:10]
     - ``PicHeightInCtbsY``
   * - 2
     - [36:19]
     - ``PicSizeInCtbsY``
   * - 2
     - [38:37]
     - ``chroma_format_idc`` (1, 2 or 3)
   * - 2
     - [39]
     - ``transform_skip_context_enabled_flag``
   * - 2
     - [40]
     - ``implicit_rdpcm_enabled_flag``
   * - 2
     - [41]
     - ``explicit_rdpcm_enabled_flag``
   * - 2
     - [43:42]
     - ``log2_max_transform_skip_block_size_minus2`` (0 when the PPS does not code it)
   * - 2
     - [44]
     - ``persistent_rice_adaptation_enabled_flag``
   * - 2
     - [45]
     - ``cabac_bypass_alignment_enabled_flag``
   * - 2
     - [51:46]
     - ``nal_unit_type`` of the picture's first slice segment
   * - 2
     - [54:52]
     - ``TemporalId``
   * - 2
     - [58:55]
     - ``pps_pic_parameter_set_id`` [3:0]; bits [63:59] hold ``pps_pic_parameter_set_id`` [5:4] in [60:59] and ``sps_seq_parameter_set_id`` low bits in [63:61]
   * - 3
     - [31:0]
     - ``PicOrderCntVal``
   * - 3
     - [38:32]
     - ``26 + init_qp_minus26`` (signed)
   * - 3
     - [43:39]
     - ``pps_cb_qp_offset`` (signed)
   * - 3
     - [48:44]
     - ``pps_cr_qp_offset`` (signed)
   * - 3
     - [52:49]
     - ``pps_beta_offset_div2`` (signed)
   * - 3
     - [56:53]
     - ``pps_tc_offset_div2`` (signed)
   * - 3
     - [60:57]
     - ``num_ref_idx_l0_default_active_minus1``
   * - 4
     - [3:0]
     - ``num_ref_idx_l1_default_active_minus1``
   * - 4
     - [4]
     - ``NoRaslOutputFlag``
   * - 4
     - [5]
     - ``sign_data_hiding`` copy, reserved zero
   * - 4
     - [6]
     - ``transform_skip_rotation_enabled_flag``
   * - 4
     - [7]
     - ``intra_smoothing_disabled_flag``
   * - 4
     - [63:8]
     - reserved, zero

The record has 5 words. The engine uses words 0 to 2 only, so the
range-extension fields that change the slice data syntax sit in word 2,
and those that only change reconstruction sit in word 4. The range-extension
fields are zero for a stream whose SPS or PPS has no range extension. A
field whose element the SPS or PPS does not code and H.265 does not infer
is zero, as are the PCM fields of an SPS without PCM.

The header path writes the picture record after it has parsed the first
slice segment header of the access unit, before it has seen the later
segments, so the record cannot hold the number of slice segments. The
scheduler passes that count to the engine with the dispatch
(``disp_seg_count``), and the header section ends where the first record of
type 0x10 or above begins. ``PicOrderCntVal`` and ``NoRaslOutputFlag`` are
derived from the first independent slice segment. When the access unit's
first slice segment is dependent (and so marked bad), both are zero in the
picture record, and the slice segment records that follow use the value
derived later. The CTB counts are wide enough for an 8192x4320 picture
with 16x16 CTBs (512 columns, 270 rows, 138,240 CTBs), so every picture
within ``MAX_PIC_WIDTH`` and ``MAX_PIC_HEIGHT`` is accepted with any CTB
size from 16 to 64. Note that H.265 clause A.4.1 allows only 32x32 and
64x64 CTBs from level 5 upwards, and a picture wider than 4222 samples
needs level 5 or above, so such a picture with 16x16 CTBs conforms to no
level. The block does not check levels and decodes it.

Tiles record (0x03)
~~~~~~~~~~~~~~~~~~~

The tiles record is always present. It lists ``colBd[0]`` to
``colBd[num_tile_columns_minus1 + 1]`` followed by ``rowBd[0]`` to
``rowBd[num_tile_rows_minus1 + 1]``, in CTBs, as 16-bit values, four per
word starting at bit 0 of word 1. Word 0 carries [24:20]
``num_tile_columns_minus1`` and [29:25] ``num_tile_rows_minus1``. Uniform
spacing is resolved by the header path. Without tiles the record holds
``0, PicWidthInCtbsY, 0, PicHeightInCtbsY``. The header path rejects more
than 20 tile columns or 22 tile rows as unsupported, following the Level
6.2 limits of H.265 Annex A.

A PPS that enables tiles and wavefronts together is stored as unsupported,
and a picture that uses it completes with ``HDR_UNSUP``. ITU-T H.265
(High efficiency video coding), clause A.3.2 (Main profile) and clause
A.3.3 (Main 10 profile), require ``entropy_coding_sync_enabled_flag`` equal
to 0 in every active PPS whose ``tiles_enabled_flag`` is 1. A supported
slice segment therefore has at most 439 entry points (20 by 22 tiles), or
269 with wavefronts (``PicHeightInCtbsY`` of 270 minus 1), and the header
path stages up to 768. Note that ffmpeg with ``-err_detect explode``
decodes a stream with both enabled without a message (the ``tiles_wpp``
stream of the ``limits_large`` top-level test, made by the model's
encoder), so ffmpeg does not enforce this constraint.

Scaling-list record (0x02)
~~~~~~~~~~~~~~~~~~~~~~~~~~

Present when ``scaling_list_enabled_flag`` is 1. It holds the resolved
``ScalingFactor`` inputs after prediction and defaults, from the PPS when
``pps_scaling_list_data_present_flag`` is 1, else from the SPS, else the
defaults of H.265 7.4.5. Words 1 onwards hold the coefficient lists as
bytes, eight per word, in the order sizeId 0 to 3 and matrixId 0 to 5
(matrixId 0 and 3 only for sizeId 3): 16 values for sizeId 0 and 64 for the
others, in up-right diagonal scan order as coded. The DC values
(``scaling_list_dc_coef_minus8 + 8``) of sizeId 2 and 3 follow as one byte
each in the same order. The record is used by the back end only. It has
125 words after word 0 (1000 bytes). Byte ``n`` of the lists sits in word
``1 + n / 8`` at bits ``[8 (n % 8) + 7 : 8 (n % 8)]``, so the first value
of each word is in bits [7:0].

Slice segment record (0x04)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - [37:20]
     - ``slice_segment_address`` (raster CTB address), all ones in a bad
       segment whose header failed before it
   * - 0
     - [38]
     - ``dependent_slice_segment_flag``
   * - 0
     - [40:39]
     - ``slice_type`` (0 B, 1 P, 2 I)
   * - 0
     - [41]
     - ``slice_sao_luma_flag``
   * - 0
     - [42]
     - ``slice_sao_chroma_flag``
   * - 0
     - [49:43]
     - ``SliceQpY`` (signed)
   * - 0
     - [50]
     - ``cabac_init_flag``
   * - 0
     - [53:51]
     - ``MaxNumMergeCand``
   * - 0
     - [57:54]
     - ``num_ref_idx_l0_active_minus1``
   * - 0
     - [61:58]
     - ``num_ref_idx_l1_active_minus1``
   * - 0
     - [62]
     - ``mvd_l1_zero_flag``
   * - 0
     - [63]
     - bad: the segment's header failed; the engine skips the segment
   * - 1
     - [39:0]
     - raw byte address of the first slice data byte
   * - 1
     - [47:40]
     - error code when bad
   * - 1
     - [63:48]
     - ``num_entry_point_offsets``
   * - 2
     - [39:0]
     - raw byte address one past the last byte of the NAL unit, after trailing zero bytes are stripped
   * - 2
     - [49:40]
     - slice segment index within the picture
   * - 2
     - [50]
     - ``slice_temporal_mvp_enabled_flag``
   * - 2
     - [51]
     - ``slice_deblocking_filter_disabled_flag``
   * - 2
     - [55:52]
     - ``slice_beta_offset_div2`` (signed)
   * - 2
     - [59:56]
     - ``slice_tc_offset_div2`` (signed)
   * - 2
     - [60]
     - ``slice_loop_filter_across_slices_enabled_flag``
   * - 2
     - [61]
     - ``collocated_from_l0_flag``
   * - 3
     - [17:0]
     - ``SliceAddrRs``
   * - 3
     - [35:18]
     - tile-scan address of the segment's first CTB (``CtbAddrRsToTs[slice_segment_address]``)
   * - 3
     - [40:36]
     - ``slice_cb_qp_offset`` (signed)
   * - 3
     - [45:41]
     - ``slice_cr_qp_offset`` (signed)
   * - 3
     - [49:46]
     - ``collocated_ref_idx``
   * - 3
     - [63:50]
     - reserved, zero
   * - 4 onwards
     - 
     - entry points: for each ``k`` below ``num_entry_point_offsets``, the raw byte offset from the first slice data byte to the first byte of substream ``k + 1``, as the sum of ``entry_point_offset_minus1[i] + 1`` for ``i`` up to ``k``; 32 bits each, two per word, the even entry in bits [31:0]
   * - then
     - 
     - back-end fields: the resolved short-term RPS, the long-term pictures, the reference list modification and the weighted-prediction table, laid out in `Slice segment back-end fields`_

Dependent slice segments carry the fields they inherit from their
independent segment, resolved. A field that the segment does not code and
that H.265 does not infer is zero, with one exception: ``MaxNumMergeCand``
is 5 in I slices. In I slices both ``num_ref_idx_lX_active_minus1`` fields
are zero, and in P slices ``num_ref_idx_l1_active_minus1`` is zero.

A segment is marked bad (word 0 bit 63, ``HDR_SLICE`` in word 1) when its
header holds an illegal value, when it is dependent and no independent
segment of the access unit precedes it or that segment was bad, when its
first slice data byte or the first byte of its last substream is at or past
the NAL end, or when ``num_entry_point_offsets`` exceeds the range of
H.265 clause 7.4.7.1 for the picture. The record of a bad
segment has words 0 to 3 only (length 3). Word 0 holds the record type, the
length, ``slice_segment_address``, ``dependent_slice_segment_flag`` (zero
when the header failed before it) and the bad flag. Word 1 holds only the error code, word 2 only the NAL end and the
segment index, and word 3 is zero.

Slice segment back-end fields
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These words follow the entry points. The engine skips them.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - +0
     - [4:0]
     - ``NumPocStCurrBefore``
   * - +0
     - [9:5]
     - ``NumPocStCurrAfter``
   * - +0
     - [14:10]
     - ``NumPocStFoll``
   * - +0
     - [19:15]
     - ``NumPocLtCurr``
   * - +0
     - [24:20]
     - ``NumPocLtFoll``
   * - +0
     - [25]
     - ``ref_pic_list_modification_flag_l0``
   * - +0
     - [26]
     - ``ref_pic_list_modification_flag_l1``
   * - +0
     - [27]
     - pred weight table present
   * - +0
     - [31:28]
     - ``luma_log2_weight_denom``
   * - +0
     - [35:32]
     - ``ChromaLog2WeightDenom``
   * - +1 onwards
     - 
     - POC values as 32-bit signed, two per word, in the order ``PocStCurrBefore``, ``PocStCurrAfter``, ``PocStFoll``, ``PocLtCurr``, ``PocLtFoll``; each long-term entry uses bit 31 of a second 32-bit value for ``CurrDeltaPocMsbPresentFlag`` (long-term entries take two values); then ``list_entry_l0`` (when ``ref_pic_list_modification_flag_l0`` is 1) followed directly by ``list_entry_l1`` (when ``ref_pic_list_modification_flag_l1`` is 1) as one byte sequence, eight per word, the first in bits [7:0]; then the weight table, one word per reference index, all of list 0 then all of list 1, holding ``LumaWeightLX`` [15:0], ``luma_offset_lX`` [31:16], ``ChromaWeightLX`` Cb [39:32] and Cr [47:40] and ``ChromaOffsetLX`` Cb [55:48] and Cr [63:56] (low 8 bits of each)

CTU section
-----------

For each CTU of a slice segment the engine writes a CTU record, then the
CU, PU, TU, coefficient and PCM records of the CTU in decoding order, then
a CTU end record. After each slice segment it writes a slice end record.
After the picture's last slice segment it writes a picture end record.

The slice end record governs every CTU of its segment. A back end must not
use any CTU of a segment before it has read that segment's slice end record
with status 0. A nonzero CTU end status marks the CTU at which the error was
detected. CTUs decoded before the detection carry status 0 in their own CTU
end records, although their data may be damaged, so the slice end record
decides. A CTU end record with the error is written also for a CTU whose
CTU record was not.

A slice segment normally ends at the CTU whose ``end_of_slice_segment_flag``
is 1. Its CTU limit is the tile-scan address of the first CTU of the next
slice segment of the picture (word 3 of the next slice segment record) when
that record is not marked bad and the address is above the segment's own
first CTU. Otherwise the limit is ``PicSizeInCtbsY``. A CTU whose
``end_of_slice_segment_flag`` is 0 and whose successor in tile scan is at
the limit ends the segment with ``END_MISSING`` at that CTU, so a segment
never writes a record for a CTU at or past its limit. This holds whatever
the number of entry points of either segment.

CTU record (0x10)
~~~~~~~~~~~~~~~~~

Word 0: [37:20] ``CtbAddrRs``, [47:38] slice segment index, [48]
``sao_merge_left_flag``, [49] ``sao_merge_up_flag``, [51:50]
``SaoTypeIdx`` of luma, [53:52] ``SaoTypeIdx`` of chroma. When SAO is not
applied to a component (slice flag off) its type is 0. When a merge flag is
set the types are zero and the back end copies the neighbour's parameters.
For each component with a nonzero type, in the order Y, Cb, Cr, one word
follows: [1:0] ``cIdx``, [6:2] ``sao_band_position``, [8:7]
``sao_eo_class``, and ``SaoOffsetVal[1..4]`` as signed 8-bit values in
[23:16], [31:24], [39:32] and [47:40]. ``SaoOffsetVal`` includes the sign
inferred for edge offsets. It is the coded offset without a shift, because
the shift of H.265 7.4.9.3.2 is ``log2_sao_offset_scale_luma`` or
``log2_sao_offset_scale_chroma``, which are 0 in every accepted stream, so
every value fits 8 bits also at 12 bits.

CU record (0x11)
~~~~~~~~~~~~~~~~

Word 0: [22:20] x and [25:23] y of the CU within the CTU in units of 8
luma samples, [27:26] ``log2CbSize - 3``, [29:28] prediction (0 intra, 1
inter, 2 skip), [32:30] ``part_mode`` as its value in H.265 Table 7-10,
[33] ``cu_transquant_bypass_flag``, [34] ``pcm_flag``, [37:35]
``merge_idx`` (skip only), [38] ``rqt_root_cbf`` (1 for intra, 0 for skip),
and for intra CUs ``IntraPredModeY`` of partitions 0 to 3 in [44:39],
[50:45], [56:51] and [62:57] (partitions 1 to 3 repeat partition 0 for
``PART_2Nx2N``). The mode fields are zero for a PCM CU. A skipped CU is this one word.

Intra CUs that are not PCM add word 1: [5:0] ``IntraPredModeC``, [8:6]
``intra_chroma_pred_mode``, [12:9] ``prev_intra_luma_pred_flag`` of
partitions 0 to 3, [20:13] ``mpm_idx`` (two bits per partition), [40:21]
``rem_intra_luma_pred_mode`` (five bits per partition). Entries of
partitions that are not coded are zero. In 4:2:2 ``IntraPredModeC`` is the
mode after the mapping of H.265 Table 8-3, which takes modes 11 and 14 to 12
and 17 as the HM reference software and libx265 do. Some copies of the
table give 11 and 16 there.

In 4:4:4 an intra ``PART_NxN`` CU codes one ``intra_chroma_pred_mode`` per
partition, and its record adds word 2: ``IntraPredModeC`` of partitions 1,
2 and 3 in [5:0], [11:6] and [17:12], and their
``intra_chroma_pred_mode`` in [20:18], [23:21] and [26:24]. Word 1 keeps
partition 0. Each partition's ``IntraPredModeC`` is derived from the
``IntraPredModeY`` of the same partition.

PU record (0x12)
~~~~~~~~~~~~~~~~

One per prediction unit of an inter CU that is not skipped. Word 0: [21:20]
``partIdx``, [22] ``merge_flag``, [25:23] ``merge_idx``, [27:26]
``inter_pred_idc`` (0 L0, 1 L1, 2 BI), [31:28] ``ref_idx_l0``, [35:32]
``ref_idx_l1``, [36] ``mvp_l0_flag``, [37] ``mvp_l1_flag``. When
``merge_flag`` is 0, word 1 holds ``MvdL0`` x and y in [15:0] and [31:16]
and ``MvdL1`` x and y in [47:32] and [63:48], zero for an unused list.

TU record (0x13)
~~~~~~~~~~~~~~~~

One word per leaf of the transform tree, PCM and skipped CUs excepted:
[23:20] x and [27:24] y of the luma transform block within the CTU in units
of 4 samples, [29:28] ``log2TrafoSize - 2``, [30] ``cbf_luma``, [31]
``cbf_cb``, [32] ``cbf_cr``, [33] chroma blocks are coded with this TU,
[34] ``cu_qp_delta_abs`` was coded in this TU, [41:35] ``CuQpDeltaVal``
(signed, the value of the variable when the TU's syntax ends), [45]
``cbf_cb`` and [46] ``cbf_cr`` of the second chroma block in 4:2:2 (zero in
the other formats). Bits [44:42] are reserved and zero, because
``transform_skip_flag`` is decoded after the TU record is written. It is
carried by the coefficient records instead.

Bit 33 is set in 4:4:4 for every TU. In 4:2:0 and 4:2:2 it is set for
``log2TrafoSize`` above 2 and for ``blkIdx`` 3 of a split 8x8, whose chroma
blocks cover the whole 8x8. For a 4x4 TU with ``blkIdx`` 3 the chroma cbfs
(both pairs in 4:2:2) are those of the parent, and for ``blkIdx`` 0 to 2 of
a split 8x8 they are zero. In 4:2:2 a chroma transform block is split into
an upper and a lower square block, each with its own cbf.

Coefficient record (0x14)
~~~~~~~~~~~~~~~~~~~~~~~~~

One per 4x4 sub-block that holds a nonzero coefficient, in decoding order
(from the last sub-block towards the first), after the TU record, with all
luma sub-blocks before Cb before Cr. In 4:2:2 the upper Cb block comes
before the lower one, and both before the two Cr blocks. Word 0: [21:20]
``cIdx``, [24:22] ``xS``, [27:25] ``yS`` (sub-block position within the
transform block), [43:28] significance map with bit ``4 * yC + xC`` for the
coefficient at ``(xC, yC)`` within the sub-block, [48:44] number of
coefficients ``n`` (1 to 16), [49] ``transform_skip_flag`` of the transform
block, [50] the block is the lower chroma block of a 4:2:2 transform unit,
[51] ``explicit_rdpcm_flag`` and [52] ``explicit_rdpcm_dir_flag`` of the
transform block (zero where they are not coded). Bits [63:53] are
reserved and zero. Implicit RDPCM and the transform-skip rotation are not
flagged in the record, because they follow from the picture record, the
CU record and bit 49.
A chroma transform block is as large as the luma one in 4:4:4, up to 32x32. Words 1
onwards hold the ``n`` values of ``TransCoeffLevel`` in
increasing ``4 * yC + xC`` order, as signed 16-bit values, four per word,
the first in bits [15:0].

PCM record (0x15)
~~~~~~~~~~~~~~~~~

PCM samples of a CU, in raster order within each component, luma first.
Word 0: [21:20] ``cIdx``, [32:22] index of the first sample in this record,
[37:33] sample count ``n`` (1 to 16). Words 1 onwards hold the ``n``
samples as unsigned 16-bit values, four per word. A chroma component of a
CU of size ``CbSize`` has ``CbSize / SubWidthC`` columns and ``CbSize /
SubHeightC`` rows (half by half in 4:2:0, half by full in 4:2:2, full by
full in 4:4:4).

CTU end record (0x16)
~~~~~~~~~~~~~~~~~~~~~

Word 0: [37:20] ``CtbAddrRs``, [45:38] status, the error code or 0.

Slice end record (0x17)
~~~~~~~~~~~~~~~~~~~~~~~

Word 0: [29:20] slice segment index, [37:30] status, the error code or 0.
Word 1: [17:0] raster address of the segment's first CTU, as its slice
segment record gives it, [35:18] raster address of the last CTU for which a CTU record was written (all ones if
none), [53:36] raster address of the CTU at which the error was detected
(all ones if none).

Picture end record (0x18)
~~~~~~~~~~~~~~~~~~~~~~~~~

Word 0: [27:20] status (0, ``MISSING_CTU`` or the first error of the
picture), [45:28] raster address of the first CTU that no slice segment
decoded (all ones if every CTU was decoded). A segment aborted by an error
counts as having decoded its CTUs up to and including the CTU at which the
error was detected, so after an abort the field gives the CTU that follows
the error CTU in tile scan, unless a later segment decoded it. A segment
that is skipped or marked bad decodes no CTU.

Error codes
===========

.. list-table::
   :header-rows: 1

   * - code
     - name
     - meaning
     - CTU address reported
   * - 0x00
     - ``NONE``
     - no error
     - all ones
   * - 0x01
     - ``OVERRUN``
     - the arithmetic decoder needed bits past its substream
     - the CTU being decoded, or the substream's first CTU when the substream is too short for the arithmetic decoder to start
   * - 0x02
     - ``EARLY_END``
     - a terminate bin of 1 did not land on its substream end (the last bit that the arithmetic decoder took is not 1, a bit from there to the byte boundary is not 0, or that boundary is not the substream end), an ``end_of_slice_segment_flag`` of 1 was decoded in a substream before the segment's last while entry points remain, even where it lands on that substream's end, or bytes other than ``cabac_zero_words`` follow the last substream
     - the CTU being decoded
   * - 0x03
     - ``QP_DELTA``
     - ``CuQpDeltaVal`` outside its range, raised at the latest at the prefix one of the ``cu_qp_delta_abs`` suffix after which the value exceeds ``26 + QpBdOffsetY / 2`` whatever follows (the fifth for ``BitDepthY`` up to 11, the sixth at 12)
     - the CTU being decoded
   * - 0x04
     - ``LEVEL_RANGE``
     - a ``TransCoeffLevel`` outside -32768 to 32767, raised after the last bin of the coded sub-block that holds it
     - the CTU being decoded
   * - 0x05
     - ``MVD_RANGE``
     - an ``mvd`` outside -32768 to 32767, raised at the latest at the fifteenth prefix one of ``abs_mvd_minus2``
     - the CTU being decoded
   * - 0x06
     - ``PREFIX_LIMIT``
     - a ``coeff_abs_level_remaining`` prefix so long that no level of the code fits -32768 to 32767, raised at the prefix bin equal to 1 that shows it, as given below
     - the CTU being decoded
   * - 0x07
     - ``SLICE_ADDR``
     - a slice segment address below the expected address
     - the segment's first CTU
   * - 0x08
     - ``END_MISSING``
     - ``end_of_slice_segment_flag`` equal to 0 on the last CTU before the segment's CTU limit (`CTU section`_), which is the picture's last CTU when the next record does not limit the segment
     - the last CTU decoded
   * - 0x09
     - ``SUBSET_BIT``
     - ``end_of_subset_one_bit`` equal to 0
     - the CTU whose ``end_of_slice_segment_flag`` preceded the bit, whose CTU end record carries the status
   * - 0x0A
     - ``MISSING_CTU``
     - no slice segment covered some CTUs of the picture, detected when a decoded segment starts past the expected address, or at the picture's end for CTUs after its last segment
     - the first missing CTU
   * - 0x0B
     - ``DEP_SKIPPED``
     - a dependent slice segment after a failed segment, not decoded
     - the segment's first CTU
   * - 0x0C
     - ``PCM_ALIGN``
     - after a ``pcm_flag`` of 1, the last bit that the arithmetic decoder took is not 1, or a ``pcm_alignment_zero_bit`` is not 0
     - the CTU being decoded
   * - 0x0D
     - ``SYNTAX``
     - any other illegal value in slice data
     - the CTU being decoded
   * - 0x0E
     - ``ALIGN_OFFSET``
     - at a bypass alignment, ``ivlOffset`` is 256 or more
     - the CTU being decoded
   * - 0x10
     - ``HDR_SLICE``
     - a slice segment header error; the segment is marked bad
     - the segment's first CTU when known and inside the picture, else all ones
   * - 0x11
     - ``HDR_PARAM``
     - the active SPS or PPS failed to parse
     - all ones
   * - 0x12
     - ``HDR_NO_SPS``
     - the active SPS slot is empty
     - all ones
   * - 0x13
     - ``HDR_NO_PPS``
     - the active PPS slot is empty
     - all ones
   * - 0x14
     - ``HDR_UNSUP``
     - a feature outside Main and Main 10 version 1 syntax, including tiles together with wavefronts
     - all ones
   * - 0x15
     - ``HDR_SIZE``
     - the picture exceeds ``MAX_PIC_WIDTH`` or ``MAX_PIC_HEIGHT``
     - all ones
   * - 0x16
     - ``HDR_NO_SLICE``
     - the access unit holds no slice segment
     - all ones
   * - 0x17
     - ``HDR_TWO_PICS``
     - the access unit holds slice segments of a second picture
     - all ones
   * - 0x18
     - ``HDR_TRUNC``
     - the access unit ends inside a NAL unit header or a parsed header (an SPS, a PPS or a slice segment header needs bits past its NAL end); a slot whose SPS or PPS was cut this way stays invalid
     - all ones
   * - 0x20
     - ``AXI_READ``
     - a read response other than ``OKAY``
     - all ones
   * - 0x21
     - ``AXI_WRITE``
     - a write response other than ``OKAY``
     - all ones
   * - 0x22
     - ``REC_OVERFLOW``
     - the records do not fit the record buffer; writing stopped
     - all ones

The completion carries the first error of the job. Within a picture, errors
count in segment order: a bad segment's ``HDR_SLICE`` at its place, and
``MISSING_CTU`` where the gap is found. A job that fails in the header path with an error from 0x11 to
0x18 is not dispatched, and its completion has engine 15, zero bins and
zero cycles. A job whose header section cannot be written (``AXI_WRITE``
or ``REC_OVERFLOW`` in the header section) is not dispatched either and
completes in the same way. A slice header error (0x10) marks only that
segment bad. The
picture is still dispatched, and the engine writes a slice end record with
status 0x10 for the segment.

A segment after a gap is decoded from what the engine holds. A CTU of the
missing segment can count as available to the CTUs after the gap, and the
engine then reads for it the neighbour values left by earlier CTUs, or
zero values (``CtDepth`` and ``cu_skip_flag`` 0, intra mode DC) where no CTU
has written them since reset. A wavefront row or a dependent segment whose
contexts were stored in the missing segment loads the set stored last, or,
when none has been stored since reset, every context at ``pStateIdx`` 0 and
``valMps`` 0 with every ``StatCoeff`` counter at 0. The picture completes
with ``MISSING_CTU``.

A read error ends the access unit at the failed burst, inside its last NAL
unit. A header of that unit that the read error cuts short raises no
``HDR_TRUNC``, so the job completes with ``AXI_READ`` unless an earlier NAL
unit of the access unit has already failed it.

An engine reads the slice data of a segment ahead, while the segment before
it decodes, also when that segment is the first of the next picture
dispatched to the engine. When the decoding segment ends on a slice data
error, the engine discards the bytes read ahead together with any error
response among them, and reads them again when their segment starts. An
error response that was discarded in this way is not reported. The job
completes with ``AXI_READ`` only when a read whose bytes it decodes fails,
so the next picture of the engine completes as if the discarded burst had
not failed when its bytes are read again without error.

In a slice segment that ends on a slice data error, ``CPL_BINS`` and the
engine's bin counters include the bin whose value raised the error and no
bin after it. The terminate bin of 1 of an ``EARLY_END`` or ``PCM_ALIGN``
error is therefore counted. A bin that needs bits past its substream
(``OVERRUN``) is not counted. ``LEVEL_RANGE`` is the exception. It is checked once the 4x4
sub-block is complete, so the counts include every bin of that sub-block,
up to the last bin of its last ``coeff_abs_level_remaining``, and no bin
after it. A ``PREFIX_LIMIT`` in a later code of the same sub-block is
raised first. A read error (``AXI_READ``) is raised by no bin. The bins decoded in the
cycle in which it reaches the engine are counted, and no bin after that
cycle. When a slice data error is raised in that same cycle, the segment
ends on the slice data error, and no bin of that cycle is counted.

A segment that ends on a slice data error keeps the whole records of the
syntax decoded before the bin that raised the error, and no other record. A
coefficient record is complete at the last bin of its sub-block, which is
the last bin of its last ``coeff_abs_level_remaining`` when it has one. The
record of every sub-block completed before the error bin is therefore
written with all its levels, however soon after that sub-block the error
comes. The record of the sub-block that holds the error bin, or the level
that raised ``LEVEL_RANGE``, is not written. An ``OVERRUN`` inside PCM
samples keeps every PCM record whose samples were all read. An inter CU's PU
records are written with its CU record once ``rqt_root_cbf`` is decoded or
inferred, so an error before it keeps none of them. A segment that ends on a read
error keeps the whole records of the syntax decoded up to and including the
cycle in which the error reaches the engine. The coefficient record of a
sub-block whose last bin is decoded in that cycle is written, and so is a CU
or TU record that a bin of that cycle completes. A record that is unfinished
at the end of that cycle is not written.

A ``coeff_abs_level_remaining`` is checked while its prefix is decoded.
Once the prefix holds n bins equal to 1, the value of the code is at least
n x 2^cRiceParam for n below 4, and at least 2^(n - 3 + cRiceParam) +
2^(cRiceParam + 1) for n of 4 or more, where the suffix has n - 3 +
cRiceParam bits (ITU-T H.265, 9.3.3.11). ``PREFIX_LIMIT`` is raised at the
first prefix bin equal to 1 after which this value plus 1, the smallest base
level, exceeds 32768, because no ``TransCoeffLevel`` of the code can then lie
in -32768 to 32767. With cRiceParam from 0 to 12 this is the bin at which n +
cRiceParam reaches 18. With cRiceParam 13 it is the fourth prefix bin equal
to 1, and with cRiceParam 14 the second. The completion's bin count includes
that bin and no bin after it. The rule depends only on n and cRiceParam, and
it applies to every stream, with or without persistent Rice adaptation.

A code that passes this check has a suffix of at most 14 bits, so no longer
suffix is ever accumulated. Such a code can still give a level of up to
32770 + 2^(cRiceParam + 1), and a ``TransCoeffLevel`` outside -32768 to
32767 from it raises ``LEVEL_RANGE`` after the last bin of its sub-block.

With ``persistent_rice_adaptation_enabled_flag`` equal to 1 the Rice
parameter follows ITU-T H.265, 9.3.3.11. Four counters ``StatCoeff[0]`` to
``StatCoeff[3]`` are set to 0 wherever the contexts are initialized, and are
stored and restored with the contexts at the wavefront and dependent slice
segment points of 9.3.1. A sub-block uses ``StatCoeff[sbType]``, where
``sbType`` is 2 for luma and 0 for chroma, plus 1 when the block is
transform-skipped or bypassed. Its first ``coeff_abs_level_remaining``
starts with cRiceParam equal to ``StatCoeff[sbType] / 4``, and the value of
that code then updates the counter: it is raised by 1 when the value is at
least 3 x 2^(StatCoeff / 4), and lowered by 1 when twice the value is below
2^(StatCoeff / 4) and the counter is above 0. Within the sub-block
cRiceParam is raised by 1 after every level above 3 x 2^cRiceParam, without
the cap of 4 of version 1. Because a level above 32768 fails, the counter
never exceeds 56 and cRiceParam never exceeds 14. With the flag equal to 0
every sub-block starts at cRiceParam 0 and the cap of 4 applies.

With ``cabac_bypass_alignment_enabled_flag`` equal to 1, a sub-block that
codes at least one ``coeff_abs_level_remaining`` (``escapeDataPresent`` of
ITU-T H.265, 7.3.8.11) aligns the arithmetic decoder before its first
``coeff_sign_flag``. The alignment sets ``ivlCurrRange`` to 256 (ITU-T H.265,
9.3.4.3), and the signs and remaining levels of the sub-block are then
decoded by the usual bypass process at that range, so the first of them come
from ``ivlOffset`` and not straight from the stream. The range stays 256
until the next context-coded or terminate bin. A sub-block without a
remaining level is not aligned. The interval left by an alignment is the
lowest 256 of the previous one, so a decodable stream always has
``ivlOffset`` below 256 there. An offset of 256 or more raises
``ALIGN_OFFSET`` at the alignment. No bin of the aligned group is decoded,
so the completion's bin count ends with the greater-1 or greater-2 flag
before it.

Every start code (``00 00 01``) of the access unit begins a NAL unit, which
ends at the next byte-aligned ``00 00 00`` or ``00 00 01`` or at the end of
the access unit, less its trailing zero bytes (ITU-T H.265, B.2). Bytes
between a ``00 00 00`` and the next start code belong to no NAL unit and are
ignored. A unit shorter than its two-byte header, such as the
empty unit after a start code in the last bytes of the access unit or
between two start codes, fails the job with ``HDR_TRUNC``.

Slice segments are NAL unit types 0 to 9 and 16 to 21. Every other unit
except SPS, PPS, end of sequence and end of bitstream is skipped, as is
every unit with ``nuh_layer_id`` above 0. After an end of sequence or end
of bitstream the next picture starts a coded video sequence
(``NoRaslOutputFlag`` 1 for a CRA picture, ITU-T H.265, 8.1.3).

The header path parses every SPS and PPS of the access unit, also after a
job error, so the parameter-set store stays current for the next job. Once a
job has an error from 0x11 to 0x18 the header path parses no more slice
segments of that access unit, and its header section holds only the records
written before the error. The picture, tiles and scaling-list records are
written once the first slice segment header has passed the picture checks,
and each slice segment record once its header is parsed. A job that fails
on a later NAL unit (a cut parameter set or slice segment header, a unit
shorter than its header, ``HDR_TWO_PICS``) therefore keeps the records of
the slice segments before that unit, and ``CPL_REC_BYTES`` counts them. A parameter set that fails to parse leaves its
slot invalid. A later picture that refers to it completes with
``HDR_PARAM``, ``HDR_UNSUP`` or ``HDR_SIZE`` as the parameter set failed,
and a picture that refers to a slot never written completes with
``HDR_NO_SPS`` or ``HDR_NO_PPS``. A parameter set whose id is itself out of
range or cut off changes no slot. ``HDR_TWO_PICS`` is raised by a slice
segment with ``first_slice_segment_in_pic_flag`` equal to 1 after the
access unit's first slice segment.

A picture keeps the SPS and PPS that its first slice segment activated.
An SPS or PPS that arrives between the picture's slice segments, or after
its last one, is stored in its slot for later pictures, and the picture's
later segments that name the same PPS id are parsed and decoded with the
picture's own copy. H.265 7.4.2.4.2 allows such a unit only with the
content of the active set, so a legal stream sees no difference.

Header checks
~~~~~~~~~~~~~

The header path checks the value ranges of ITU-T H.265 clause 7.4 and the
Main profile limits of Annex A that the table below lists. A failed SPS or
PPS leaves its slot invalid (``HDR_PARAM`` or ``HDR_UNSUP``), and a failed
slice segment header marks the segment bad (``HDR_SLICE``). An SPS whose
``sps_max_sub_layers_minus1`` is 7 fails before its id is read, so it
changes no slot. An SPS or PPS cut before its last parsed element fails the
job with ``HDR_TRUNC`` and leaves its slot invalid, and a later picture that
refers to the slot completes with ``HDR_PARAM``.

.. list-table::
   :header-rows: 1

   * - unit
     - checked values
     - error
   * - SPS
     - ``sps_max_sub_layers_minus1`` above 6, ``sps_seq_parameter_set_id``
       above 15, ``chroma_format_idc`` above 3, ``bit_depth_*_minus8``
       above 8, ``log2_max_pic_order_cnt_lsb_minus4`` above 12, each of the
       four block size elements above 3, ``CtbLog2SizeY`` above 6,
       ``MinTbLog2SizeY`` not below ``MinCbLog2SizeY``, ``MaxTbLog2SizeY``
       above ``Min(CtbLog2SizeY, 5)``, a transform hierarchy depth above
       ``CtbLog2SizeY - MinTbLog2SizeY``, a picture width or height of 0 or
       not a multiple of ``MinCbSizeY``, a PCM sample bit depth above the
       bit depth, ``Log2MinIpcmCbSizeY`` outside ``Min(MinCbLog2SizeY, 5)``
       to ``Min(CtbLog2SizeY, 5)``, ``Log2MaxIpcmCbSizeY`` above
       ``Min(CtbLog2SizeY, 5)``, more than 64 short-term sets, more than 32
       long-term pictures
     - ``HDR_PARAM``
   * - SPS
     - ``chroma_format_idc`` equal to 0, ``separate_colour_plane_flag``
       equal to 1, a bit depth above 12, ``CtbLog2SizeY`` below 4,
       ``extended_precision_processing_flag`` or
       ``high_precision_offsets_enabled_flag`` equal to 1,
       ``sps_scc_extension_flag`` equal to 1 (the other extension flags and
       their data are ignored)
     - ``HDR_UNSUP``
   * - SPS or PPS
     - in scaling list data, a ``scaling_list_pred_matrix_id_delta`` that
       refers before the first matrix, ``scaling_list_dc_coef_minus8``
       outside -7 to 247, ``scaling_list_delta_coef`` outside -128 to 127
     - ``HDR_PARAM``
   * - SPS or slice
     - in a short-term set, more than 15 pictures, a
       ``delta_poc_s0_minus1`` or ``delta_poc_s1_minus1`` above 32767, a
       ``delta_idx_minus1`` that refers before the first set, an
       ``abs_delta_rps_minus1`` above 32767, more than 16 derived pictures
     - ``HDR_PARAM`` in an SPS, ``HDR_SLICE`` in a slice segment
   * - PPS
     - ``pps_pic_parameter_set_id`` above 63, ``pps_seq_parameter_set_id``
       above 15, ``num_ref_idx_l*_default_active_minus1`` above 14,
       ``init_qp_minus26`` outside -50 to 25 (the range at 12 bits, because the
       PPS does not name the bit depth), ``diff_cu_qp_delta_depth``
       above 3, ``pps_cb_qp_offset`` or ``pps_cr_qp_offset`` outside -12 to
       12, ``pps_beta_offset_div2`` or ``pps_tc_offset_div2`` outside -6 to
       6, ``log2_parallel_merge_level_minus2`` above 4,
       ``log2_max_transform_skip_block_size_minus2`` above 3
     - ``HDR_PARAM``
   * - PPS
     - more than 32 tile columns or rows, in the PPS range extension
       ``cross_component_prediction_enabled_flag``,
       ``chroma_qp_offset_list_enabled_flag``,
       ``log2_sao_offset_scale_luma`` or ``log2_sao_offset_scale_chroma``,
       ``pps_scc_extension_flag`` equal to 1
     - ``HDR_UNSUP``
   * - picture
     - at least as many tile columns (rows) as CTB columns (rows), explicit
       column widths or row heights that leave the last column or row empty
     - ``HDR_PARAM``
   * - slice segment
     - ``slice_segment_address`` of ``PicSizeInCtbsY`` or more,
       ``slice_type`` above 2, a ``short_term_ref_pic_set_idx`` that names
       no set, ``num_long_term_sps`` above the SPS's long-term count, an
       ``lt_idx_sps`` that names no entry, more than 32 long-term pictures,
       ``num_ref_idx_l*_active_minus1`` above 14, a P or B slice with
       ``NumPicTotalCurr`` equal to 0, ``collocated_ref_idx`` above the
       active count of its list minus 1, ``luma_log2_weight_denom`` or
       ``ChromaLog2WeightDenom`` outside 0 to 7, ``delta_luma_weight``,
       ``luma_offset`` or ``delta_chroma_weight`` outside -128 to 127,
       ``delta_chroma_offset`` outside -512 to 511,
       ``five_minus_max_num_merge_cand`` above 4, ``SliceQpY`` outside
       ``-QpBdOffsetY`` to 51, ``slice_cb_qp_offset`` or
       ``slice_cr_qp_offset`` outside -12 to 12 alone or added to the PPS
       offset, ``slice_beta_offset_div2`` or ``slice_tc_offset_div2``
       outside -6 to 6, at least as many entry points as the picture has
       substreams, ``offset_len_minus1`` above 31, an extension length
       above 256, alignment bits other than a one followed by zeros, a
       ``slice_pic_parameter_set_id`` other than that of the picture's first
       slice segment
     - ``HDR_SLICE``

H.265 allows ``log2_max_transform_skip_block_size_minus2`` only up to
``MaxTbLog2SizeY - 2``. The header path checks the PPS alone, so it does
not hold a larger value against the SPS, and such a value lets every
transform block code ``transform_skip_flag``.
