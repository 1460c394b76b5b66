Registers
---------

Software controls the block through 32-bit registers on the APB4 port. The
address is a 12-bit byte address and every register is word aligned, so
``apb_paddr[1:0]`` is ignored. Byte strobes (``apb_pstrb``) are honoured on
every write and ``apb_pprot`` is ignored.

Most configuration registers are shadowed. Software writes the shadow copy,
and the block copies every shadowed field into its active copy at the commit
that starts each frame, so a frame never sees a half-written configuration.
Reads of a shadowed field return the shadow copy. Immediate fields act as soon
as the write completes.

Access types
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Access
     - Behaviour
   * - RW
     - read and write
   * - RO
     - read only, writes are ignored without an error
   * - W1C
     - a written 1 clears the bit, a written 0 leaves it
   * - WS
     - self-clearing command bit: a written 1 sets it, a written 0 leaves it,
       and the commit that takes the command clears it
   * - WC
     - read only counter, any write clears it to zero whatever the data and
       byte strobes

A write changes only the bytes whose strobe is set. A W1C or WS bit is
written only when the strobe of its byte is set. Bits not listed in the tables
are reserved, read as zero and ignore writes. Every address not listed is
unmapped.

Control and status
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 14 14 7 7 11 11 28

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Commit
     - Description
   * - 0x000
     - ID
     - ID
     - 31:0
     - RO
     - 0x45474253
     - n/a
     - "EGBS" in ASCII, first letter in bits 31:24
   * - 0x004
     - VERSION
     - MAJOR
     - 31:16
     - RO
     - 0x0001
     - n/a
     - major version
   * -
     -
     - MINOR
     - 15:0
     - RO
     - 0x0001
     - n/a
     - minor version
   * - 0x008
     - CTRL
     - HOLD
     - 0
     - RW
     - 0
     - immediate
     - while set, every commit leaves the active copy unchanged
   * -
     -
     - BYPASS
     - 1
     - RW
     - 0
     - shadowed
     - full bypass (``cfg.bypass``)
   * -
     -
     - MODEL_RESET
     - 2
     - WS
     - 0
     - shadowed
     - initialize the whole model in the next committed frame
       (``cfg.model_reset``)
   * - 0x00C
     - FRAME_COUNT
     - COUNT
     - 31:0
     - RO
     - 0
     - immediate
     - commits taken (not held), wraps from 0xFFFFFFFF to 0
   * - 0x010
     - IRQ_STATUS
     - STATUS
     - 15:0
     - W1C
     - 0
     - immediate
     - one bit per event, see the event table
   * - 0x014
     - IRQ_ENABLE
     - ENABLE
     - 15:0
     - RW
     - 0
     - immediate
     - one bit per event, same positions as IRQ_STATUS
   * - 0x018
     - GAIN
     - GAIN
     - 15:0
     - RO
     - 0x4000
     - immediate
     - the tracker's current gain, unsigned Q2.14
   * - 0x01C
     - DONE_COUNT
     - COUNT
     - 31:0
     - RO
     - 0
     - immediate
     - frames done since reset, one per FRAME_DONE event, wraps from
       0xFFFFFFFF to 0
   * - 0x020
     - HDR_FRAME_COUNT
     - COUNT
     - 31:0
     - RO
     - 0
     - immediate
     - HDR commits taken (not held), wraps from 0xFFFFFFFF to 0

``irq`` is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE. It is
a registered output: it follows the two registers one cycle later.

.. list-table:: Events
   :header-rows: 1
   :widths: 8 20 20 52

   * - Bit
     - Event
     - Counter
     - Cause
   * - 0
     - FRAME_START
     - none
     - a start of frame was taken and committed, whether or not HOLD was set
   * - 1
     - FRAME_DONE
     - none
     - the last output beat of a frame was sent and every write of the frame
       has its response
   * - 2
     - OVERFLOW
     - OVERFLOW_COUNT
     - an input beat found the input FIFO full and was dropped
   * - 3
     - SHORT_LINE
     - SHORT_LINE_COUNT
     - a line ended before the frame width and was padded
   * - 4
     - LONG_LINE
     - LONG_LINE_COUNT
     - a line ran past the frame width
   * - 5
     - EXTRA_LINE
     - EXTRA_LINE_COUNT
     - a line arrived past the frame height
   * - 6
     - CUT_FRAME
     - CUT_FRAME_COUNT
     - a start of frame cut the previous frame short
   * - 7
     - READ_ERROR
     - READ_ERROR_COUNT
     - a model record read returned SLVERR or DECERR
   * - 8
     - WRITE_ERROR
     - WRITE_ERROR_COUNT
     - a model write response returned SLVERR or DECERR
   * - 9
     - MASK_ERROR
     - MASK_ERROR_COUNT
     - a mask or tile write response returned SLVERR or DECERR
   * - 10
     - HDR_START
     - none
     - a long start of frame was taken and the merge settings committed,
       whether or not HOLD was set
   * - 11
     - HDR_MISS
     - HDR_MISS_COUNT
     - a short line of a merged frame had a pixel without a long pixel
   * - 12
     - HDR_LONG_ERROR
     - HDR_LONG_ERROR_COUNT
     - a long line of a stored frame had another length than the frame's
       first, or the first ran past ``MAX_WIDTH``
   * - 13
     - HDR_UNMERGED
     - HDR_UNMERGED_COUNT
     - a long line claimed a slot whose line was never matched
   * - 14
     - HDR_SHORT_DROP
     - HDR_SHORT_DROP_COUNT
     - a short frame was dropped, or ended by a long frame
   * - 15
     - HDR_OFF_DROP
     - HDR_OFF_DROP_COUNT
     - the first long frame after HDR was turned off was dropped

The bit positions are those of ``egb_events_t`` (``EV_*`` in ``egb_pkg``).
Each event pulse sets its status bit and adds one to its counter. How often a
cause is reported (per beat, line, pair or response) is stated with the unit
that raises it.

FRAME_DONE is pulsed once for every frame, but frames that end a few clocks
apart can set its status bit only once before software clears it. DONE_COUNT
adds one for every FRAME_DONE pulse, so it counts every frame done, and
software that must account for each frame compares DONE_COUNT with the
number it has handled instead of counting interrupts.

Frame and learning
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 14 14 7 7 11 11 28

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Commit
     - Description
   * - 0x040
     - FRAME_SIZE
     - WIDTH
     - 11:0
     - RW
     - 0xF00
     - shadowed
     - frame width in pixels (``cfg.width``), 3840 after reset
   * -
     -
     - HEIGHT
     - 27:16
     - RW
     - 0x870
     - shadowed
     - frame height in lines (``cfg.height``), 2160 after reset
   * - 0x044
     - MODE
     - COLOR
     - 0
     - RW
     - 1
     - shadowed
     - 1 color, 0 mono (``cfg.color``)
   * -
     -
     - SHADOW_EN
     - 1
     - RW
     - 1
     - shadowed
     - shadow suppression (``cfg.shadow_en``)
   * -
     -
     - MORPH_5X5
     - 2
     - RW
     - 0
     - shadowed
     - 1 selects the 5x5 square, 0 the 3x3 (``cfg.morph_5x5``)
   * -
     -
     - TRACK_EN
     - 3
     - RW
     - 1
     - shadowed
     - illumination tracker (``cfg.track_en``)
   * -
     -
     - DENOISE
     - 11:8
     - RW
     - 0x8
     - shadowed
     - denoise strength, 0 off and 15 strongest (``cfg.denoise_strength``)
   * - 0x048
     - LEARN
     - ALPHA
     - 15:0
     - RW
     - 0x0800
     - shadowed
     - learning rate alpha, unsigned Q0.16, 1/32 after reset (``cfg.alpha``)
   * -
     -
     - FAST_COUNT
     - 21:16
     - RW
     - 0x10
     - shadowed
     - fast-learning count N, 0 turns fast learning off (``cfg.fast_count``)
   * - 0x04C
     - MATCH
     - K2
     - 7:0
     - RW
     - 0x64
     - shadowed
     - match threshold k^2, unsigned Q4.4, 6.25 after reset (``cfg.k2``)
   * -
     -
     - BG_THRESH
     - 31:16
     - RW
     - 0xB333
     - shadowed
     - background weight threshold T, 0.7 in weight units where one is
       0xFFFF (``cfg.bg_thresh``)
   * - 0x050
     - INIT_WEIGHT
     - WEIGHT
     - 15:0
     - RW
     - 0x0CCD
     - shadowed
     - weight of a replacing component, 0.05 (``cfg.init_weight``)
   * - 0x054
     - INIT_VAR
     - VAR
     - 14:0
     - RW
     - 0x1C20
     - shadowed
     - initial variance, unsigned Q10.5, 225.0 (``cfg.init_var``)
   * - 0x058
     - VAR_LIMIT
     - VAR_MIN
     - 14:0
     - RW
     - 0x0080
     - shadowed
     - variance floor, unsigned Q10.5, 4.0 (``cfg.var_min``)
   * -
     -
     - VAR_MAX
     - 30:16
     - RW
     - 0x7D00
     - shadowed
     - variance ceiling, unsigned Q10.5, 1000.0 (``cfg.var_max``)
   * - 0x05C
     - CHROMA_THRESH
     - THRESH
     - 20:0
     - RW
     - 0x000190
     - shadowed
     - threshold on the pair's squared chroma distance, in squared 10-bit
       code values, 400 after reset (``cfg.chroma_thresh``)
   * - 0x060
     - SHADOW
     - LO
     - 7:0
     - RW
     - 0x80
     - shadowed
     - low end of the luma-ratio window, unsigned Q0.8, 0.5
       (``cfg.shadow_lo``)
   * -
     -
     - HI
     - 15:8
     - RW
     - 0xF3
     - shadowed
     - high end of the luma-ratio window, unsigned Q0.8, 0.95
       (``cfg.shadow_hi``)
   * -
     -
     - CHROMA
     - 23:16
     - RW
     - 0x10
     - shadowed
     - chroma limit in 10-bit code values (``cfg.shadow_chroma``)
   * - 0x064
     - TRACK_DEAD
     - DEAD
     - 15:0
     - RW
     - 0x0148
     - shadowed
     - dead band around a ratio of one, unsigned Q2.14, 0.02
       (``cfg.track_dead``)
   * - 0x068
     - TRACK_CLAMP
     - LO
     - 15:0
     - RW
     - 0x2000
     - shadowed
     - lowest gain, unsigned Q2.14, 0.5 (``cfg.track_clamp_lo``)
   * -
     -
     - HI
     - 31:16
     - RW
     - 0x8000
     - shadowed
     - highest gain, unsigned Q2.14, 2.0 (``cfg.track_clamp_hi``)
   * - 0x06C
     - TRACK_MAJORITY
     - MAJORITY
     - 7:0
     - RW
     - 0x80
     - shadowed
     - share of the stable pixels that the fullest bin and its neighbours
       must hold, unsigned Q0.8, 0.5 (``cfg.track_majority``)

Field limits
~~~~~~~~~~~~

Every value that a field's bits can hold is accepted. A value that the block
cannot use as written is brought into range by the rules below, so no write
or commit is refused and no interrupt cause is raised for a configuration
value.

WIDTH and HEIGHT are limited when written, so a read returns the frame size
that the next commit takes. Only the bytes selected by the strobes are taken
from the write data before the limit is applied. Every other limit is applied
by the commit to the value that it copies into the active copy, and a read
returns the value as written, because several limits compare two fields that
software can write in either order. The commit applies the rows in table
order, and a field named in a bound stands for the value that the commit
gives that field. A held commit copies nothing, so it applies no limit.

A value below Lowest is replaced by Lowest and a value above Highest by
Highest. An empty bound does not apply. A value within the bounds is rounded
down to a multiple of Step.

.. list-table::
   :header-rows: 1
   :widths: 16 14 10 26 26 8

   * - Register
     - Field
     - Applied
     - Lowest
     - Highest
     - Step
   * - FRAME_SIZE
     - WIDTH
     - write
     - 64
     - 3840
     - 2
   * - FRAME_SIZE
     - HEIGHT
     - write
     - 32
     - 2160
     - 1
   * - LEARN
     - ALPHA
     - commit
     - 1
     -
     - 1
   * - MATCH
     - K2
     - commit
     - 1
     -
     - 1
   * - INIT_WEIGHT
     - WEIGHT
     - commit
     - 1
     -
     - 1
   * - VAR_LIMIT
     - VAR_MIN
     - commit
     - 1
     -
     - 1
   * - VAR_LIMIT
     - VAR_MAX
     - commit
     - VAR_LIMIT.VAR_MIN
     -
     - 1
   * - INIT_VAR
     - VAR
     - commit
     - VAR_LIMIT.VAR_MIN
     - VAR_LIMIT.VAR_MAX
     - 1
   * - TRACK_CLAMP
     - LO
     - commit
     -
     - 0x4000
     - 1
   * - TRACK_CLAMP
     - HI
     - commit
     - 0x4000
     -
     - 1
   * - MODE
     - SHADOW_EN
     - commit
     -
     - SHADOW.LO <= SHADOW.HI
     - 1
   * - MASK_STRIDE
     - STRIDE
     - commit
     - ceil(FRAME_SIZE.WIDTH / 64)
     -
     - 1
   * - ZONE_X
     - X0
     - commit
     -
     -
     - 2
   * - ZONE_X
     - X1
     - commit
     -
     -
     - 2, up
   * - HDR_RATIO
     - RATIO
     - commit
     - 0x100
     - 0x1000
     - 1

A comparison in a bound counts as 1 when it holds and 0 otherwise. A Step
marked "up" rounds up instead: X1 is raised to the next value with bit 0 set
(one less than a multiple of 2).

The limits have these effects:

* A learning rate of zero would leave the means of matched components fixed
  while unmatched pixels still replace slot 2, so ALPHA 0 is taken as 1
  (1/65536). A zone with FREEZE set is the way to stop learning. ALPHA from
  0x0040 (1/1024) to 0x1000 (1/16) lies within the specification's accuracy
  targets, and other values work but are not covered by them.
* A K2 of zero would match a pixel only at exactly a component's mean, so it
  is taken as 1 (0.0625).
* An INIT_WEIGHT or VAR_MIN of 0 is taken as 1. VAR_MAX is raised to VAR_MIN,
  and INIT_VAR is brought between the two. The engine gets the same result
  from its own frame constants, where the floor wins (see `Pixel
  processing`_), so these rules leave every record and result unchanged.
* TRACK_CLAMP.LO above one (0x4000) is taken as one and HI below one is
  raised to one, so a gain is never clamped to the far side of one and LO
  never exceeds HI.
* With SHADOW.LO above SHADOW.HI the luma-ratio window is empty, and the
  commit clears SHADOW_EN, so shadow suppression is off for that frame.
* The STRIDE field counts 16-byte units, so the stride is raised to
  16 * ceil(WIDTH / 64) bytes, the length of a mask line of two bits per
  pixel in 16-byte beats. Mask lines then never overlap.
* HDR_RATIO is limited to 1.0 .. 16.0 by the HDR commit, which applies it
  like the frame controller's commit applies the other rows.
* Model records hold the chroma and the sample count of a pixel pair, so a
  record is initialized for both pixels or neither. The commit therefore
  clears bit 0 of every zone's X0 and sets bit 0 of its X1, and a zone holds
  whole pairs in every use (freeze, reset and the zone counts). Written
  corners X0 = 5 and X1 = 8, for example, act as 4 and 9.

Every other field is used as written:

* Bits 5:0 of MODEL_BASE_LO, and bits 3:0 of the mask and tile bases and of
  MASK_STRIDE, are not stored. A write ignores them and a read returns zero,
  so the address in use is the written one rounded down to a multiple of 64
  or 16 bytes. Software must align its regions itself.
* Zone Y corners are stored and committed as written, and X corners are
  committed pair aligned as above. A zone whose committed X0 is above its
  committed X1, or whose Y0 is above Y1, holds no pixel. Because of the
  alignment, written X corners that are inverted within one pair (X0 = 2k + 1
  and X1 = 2k) give the whole pair 2k, 2k + 1. A zone holds only the part of
  its rectangle that lies inside the frame. A zone that is inverted or lies
  wholly beyond the frame has no effect, and its RESET command initializes no
  record.
* DENOISE takes every value from 0 (off) to 15. FAST_COUNT takes every value
  from 0 to 63. A FAST_COUNT of 0 or 1 turns fast learning off, because the
  count of a pair that is updated is at least 1.

Memory layout
~~~~~~~~~~~~~

Each 40-bit byte address is split over a low and a high register. Both halves
are shadowed, so software can write them in either order before the commit.

.. list-table::
   :header-rows: 1
   :widths: 8 14 14 7 7 11 11 28

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Commit
     - Description
   * - 0x080
     - MODEL_BASE_LO
     - ADDR
     - 31:6
     - RW
     - 0
     - shadowed
     - ``cfg.model_base[31:6]``, bits 5:0 read as zero (64-byte aligned)
   * - 0x084
     - MODEL_BASE_HI
     - ADDR
     - 7:0
     - RW
     - 0
     - shadowed
     - ``cfg.model_base[39:32]``
   * - 0x088
     - MASK_BASE0_LO
     - ADDR
     - 31:4
     - RW
     - 0
     - shadowed
     - ``cfg.mask_base0[31:4]``, bits 3:0 read as zero (16-byte aligned),
       mask lines of even frames
   * - 0x08C
     - MASK_BASE0_HI
     - ADDR
     - 7:0
     - RW
     - 0
     - shadowed
     - ``cfg.mask_base0[39:32]``
   * - 0x090
     - MASK_BASE1_LO
     - ADDR
     - 31:4
     - RW
     - 0
     - shadowed
     - ``cfg.mask_base1[31:4]``, mask lines of odd frames
   * - 0x094
     - MASK_BASE1_HI
     - ADDR
     - 7:0
     - RW
     - 0
     - shadowed
     - ``cfg.mask_base1[39:32]``
   * - 0x098
     - MASK_STRIDE
     - STRIDE
     - 15:4
     - RW
     - 0x03C
     - shadowed
     - ``cfg.mask_stride[15:4]``, bytes between mask lines, bits 3:0 read as
       zero, 960 after reset
   * - 0x0A0
     - TILE_BASE0_LO
     - ADDR
     - 31:4
     - RW
     - 0
     - shadowed
     - ``cfg.tile_base0[31:4]``, tile table of even frames
   * - 0x0A4
     - TILE_BASE0_HI
     - ADDR
     - 7:0
     - RW
     - 0
     - shadowed
     - ``cfg.tile_base0[39:32]``
   * - 0x0A8
     - TILE_BASE1_LO
     - ADDR
     - 31:4
     - RW
     - 0
     - shadowed
     - ``cfg.tile_base1[31:4]``, tile table of odd frames
   * - 0x0AC
     - TILE_BASE1_HI
     - ADDR
     - 7:0
     - RW
     - 0
     - shadowed
     - ``cfg.tile_base1[39:32]``

The reset value of MASK_STRIDE is given as the field value (0x03C in bits
15:4), so the register reads 0x000003C0.

Error counters
~~~~~~~~~~~~~~

Each counter is 16 bits wide, counts one per event pulse and stops at 0xFFFF.
Any write to a counter clears it.

.. list-table::
   :header-rows: 1
   :widths: 8 22 10 8 8 44

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Counts
   * - 0x0C0
     - OVERFLOW_COUNT
     - 15:0
     - WC
     - 0
     - OVERFLOW events
   * - 0x0C4
     - SHORT_LINE_COUNT
     - 15:0
     - WC
     - 0
     - SHORT_LINE events
   * - 0x0C8
     - LONG_LINE_COUNT
     - 15:0
     - WC
     - 0
     - LONG_LINE events
   * - 0x0CC
     - EXTRA_LINE_COUNT
     - 15:0
     - WC
     - 0
     - EXTRA_LINE events
   * - 0x0D0
     - CUT_FRAME_COUNT
     - 15:0
     - WC
     - 0
     - CUT_FRAME events
   * - 0x0D4
     - READ_ERROR_COUNT
     - 15:0
     - WC
     - 0
     - READ_ERROR events
   * - 0x0D8
     - WRITE_ERROR_COUNT
     - 15:0
     - WC
     - 0
     - WRITE_ERROR events
   * - 0x0DC
     - MASK_ERROR_COUNT
     - 15:0
     - WC
     - 0
     - MASK_ERROR events
   * - 0x0E0
     - HDR_MISS_COUNT
     - 15:0
     - WC
     - 0
     - HDR_MISS events
   * - 0x0E4
     - HDR_LONG_ERROR_COUNT
     - 15:0
     - WC
     - 0
     - HDR_LONG_ERROR events
   * - 0x0E8
     - HDR_UNMERGED_COUNT
     - 15:0
     - WC
     - 0
     - HDR_UNMERGED events
   * - 0x0EC
     - HDR_SHORT_DROP_COUNT
     - 15:0
     - WC
     - 0
     - HDR_SHORT_DROP events
   * - 0x0F0
     - HDR_OFF_DROP_COUNT
     - 15:0
     - WC
     - 0
     - HDR_OFF_DROP events

Zones
~~~~~

Zone n (0 to 15) has three registers at 0x100 + 0x10 * n. Offset 0x10C + 0x10
* n is unmapped. Corners are inclusive pixel and line numbers, and a pixel is
in the zone when x0 <= x <= x1 and y0 <= y <= y1 with the committed corners,
so a zone with x0 above x1 or y0 above y1 holds no pixel. The commit rounds
x0 down to an even pixel and x1 up to an odd one (see field limits), so the
zone's x range always covers whole pixel pairs. A read of ZONE_X returns the
corners as written.

.. list-table::
   :header-rows: 1
   :widths: 10 14 12 7 7 11 11 28

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Commit
     - Description
   * - 0x100 + 0x10 * n
     - ZONE_X
     - X0
     - 11:0
     - RW
     - 0x000
     - shadowed
     - first pixel, bit 0 cleared at the commit (``cfg.zone[n].x0``)
   * -
     -
     - X1
     - 27:16
     - RW
     - 0xEFF
     - shadowed
     - last pixel, bit 0 set at the commit, 3839 after reset
       (``cfg.zone[n].x1``)
   * - 0x104 + 0x10 * n
     - ZONE_Y
     - Y0
     - 11:0
     - RW
     - 0x000
     - shadowed
     - first line (``cfg.zone[n].y0``)
   * -
     -
     - Y1
     - 27:16
     - RW
     - 0x86F
     - shadowed
     - last line, 2159 after reset (``cfg.zone[n].y1``)
   * - 0x108 + 0x10 * n
     - ZONE_CTRL
     - ENABLE
     - 0
     - RW
     - 0
     - shadowed
     - zone enable (``cfg.zone[n].enable``)
   * -
     -
     - FREEZE
     - 1
     - RW
     - 0
     - shadowed
     - freeze learning in the zone (``cfg.zone[n].freeze``)
   * -
     -
     - RESET
     - 2
     - WS
     - 0
     - shadowed
     - initialize the zone's records (``cfg.zone_reset[n]``)

Zone statistics
~~~~~~~~~~~~~~~

The zone foreground counts are double-buffered. The statistics unit counts
the class 1 (foreground) pixels of every zone of a model frame into a hidden
bank, using the zone rule of `Video streams and frames`_ with the frame's own
zone registers, so a disabled zone counts zero. A pixel counts in every zone
that holds it. Padding pixels count by their final class like any other, and
shadow pixels never count.

At the last pixel of a complete frame the hidden bank is loaded into the
readable bank in one cycle, together with ZONE_FRAME, which then counts the
complete model frames since reset, 1 for the first and wrapping from
0xFFFFFFFF to 0. A cut frame's counts are discarded, and bypass frames count
nothing, so both leave the readable bank and ZONE_FRAME unchanged. The
readable bank of a complete frame is loaded before FRAME_DONE of that frame
is raised. Reset clears both banks and ZONE_FRAME.

.. list-table::
   :header-rows: 1
   :widths: 14 18 8 8 8 44

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Description
   * - 0x200 + 4 * n
     - ZONE_COUNT
     - 31:0
     - RO
     - 0
     - foreground pixels of zone n in the readable bank, at most 8,294,400
   * - 0x240
     - ZONE_FRAME
     - 31:0
     - RO
     - 0
     - complete model frames counted since reset, the last of them in the
       readable bank

HDR merge
~~~~~~~~~

These registers are shadowed and commit at each long start of frame, under
CTRL.HOLD (Commit column "HDR"), as described under Staggered HDR merge,
Merge settings. Reads return the shadow copy.

.. list-table::
   :header-rows: 1
   :widths: 10 14 12 7 7 11 11 28

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Commit
     - Description
   * - 0x300
     - HDR_CTRL
     - ENABLE
     - 0
     - RW
     - 0
     - HDR
     - store and merge the long frames that start with it set
       (``hdr.enable``)
   * - 0x304
     - HDR_RATIO
     - RATIO
     - 12:0
     - RW
     - 0x1000
     - HDR
     - exposure ratio R of long to short, unsigned Q5.8, 16.0 after reset
       (``hdr.ratio``)
   * - 0x308
     - HDR_BLEND
     - KNEE
     - 9:0
     - RW
     - 0x300
     - HDR
     - long luma at which the blend toward the short exposure starts, 768
       after reset (``hdr.knee``)
   * -
     -
     - SLOPE
     - 31:16
     - RW
     - 0x0040
     - HDR
     - reciprocal of the blend width in long luma codes, unsigned Q4.12,
       1/64 after reset (``hdr.slope``)
   * - 0x30C
     - HDR_GHOST
     - THRESH
     - 13:0
     - RW
     - 0x0100
     - HDR
     - ghost threshold on ``|Yl - Ys * R|`` in long luma codes, 256 after
       reset (``hdr.ghost``)
   * - 0x400 + 4 * k
     - HDR_CURVE
     - GAIN
     - 23:0
     - RW
     - see below
     - HDR
     - knot k of the tone curve's gain, k from 0 to 64, unsigned Q8.16
       (``hdr.curve[k]``)

The reset values of the knots are the power law of Staggered HDR merge, Merge arithmetic:

.. list-table:: Reset values of HDR_CURVE
   :header-rows: 1
   :widths: 20 80

   * - Knot
     - Reset
   * - 0
     - 0x0FFC00
   * - 1
     - 0x0E4BFF
   * - 2
     - 0x0D0D1B
   * - 3
     - 0x0C1543
   * - 4
     - 0x0B4D7B
   * - 5
     - 0x0A1C02
   * - 6
     - 0x093A84
   * - 7
     - 0x088B44
   * - 8
     - 0x07FE00
   * - 9
     - 0x0725FF
   * - 10
     - 0x06868D
   * - 11
     - 0x060AA1
   * - 12
     - 0x05A6BE
   * - 13
     - 0x050E01
   * - 14
     - 0x049D42
   * - 15
     - 0x0445A2
   * - 16
     - 0x03FF00
   * - 17
     - 0x039300
   * - 18
     - 0x034347
   * - 19
     - 0x030551
   * - 20
     - 0x02D35F
   * - 21
     - 0x028701
   * - 22
     - 0x024EA1
   * - 23
     - 0x0222D1
   * - 24
     - 0x01FF80
   * - 25
     - 0x01C980
   * - 26
     - 0x01A1A3
   * - 27
     - 0x0182A8
   * - 28
     - 0x0169AF
   * - 29
     - 0x014380
   * - 30
     - 0x012751
   * - 31
     - 0x011169
   * - 32
     - 0x00FFC0
   * - 33
     - 0x00E4C0
   * - 34
     - 0x00D0D2
   * - 35
     - 0x00C154
   * - 36
     - 0x00B4D8
   * - 37
     - 0x00A1C0
   * - 38
     - 0x0093A8
   * - 39
     - 0x0088B4
   * - 40
     - 0x007FE0
   * - 41
     - 0x007260
   * - 42
     - 0x006869
   * - 43
     - 0x0060AA
   * - 44
     - 0x005A6C
   * - 45
     - 0x0050E0
   * - 46
     - 0x0049D4
   * - 47
     - 0x00445A
   * - 48
     - 0x003FF0
   * - 49
     - 0x003930
   * - 50
     - 0x003434
   * - 51
     - 0x003055
   * - 52
     - 0x002D36
   * - 53
     - 0x002870
   * - 54
     - 0x0024EA
   * - 55
     - 0x00222D
   * - 56
     - 0x001FF8
   * - 57
     - 0x001C98
   * - 58
     - 0x001A1A
   * - 59
     - 0x00182B
   * - 60
     - 0x00169B
   * - 61
     - 0x001438
   * - 62
     - 0x001275
   * - 63
     - 0x001117
   * - 64
     - 0x000FFC

Bus timing
~~~~~~~~~~

Every read and write has exactly one wait state, because the read
multiplexer is registered. The transfer has its setup cycle, a first access
cycle with ``apb_pready`` low and a second access cycle with ``apb_pready``
high, in which ``apb_prdata`` and ``apb_pslverr`` are valid. A read returns
the register contents as they stand in the first access cycle, and an update
made at the end of that cycle or later is not seen. A write takes effect at
the end of the second access cycle, so a transfer that follows it sees the
new value. ``apb_prdata`` is defined only in the last cycle of a read.

A read of an unmapped address returns zero with ``apb_pslverr`` set. A write
to an unmapped address is ignored and also sets ``apb_pslverr``. A write to a
read-only register or to a reserved bit is ignored without an error.

While reset is asserted ``apb_pready`` is low and no transfer is accepted. A
transfer whose setup cycle was not seen because reset was released during it
completes with two wait states instead of one.

Commit and ordering
~~~~~~~~~~~~~~~~~~~

The frame controller commits when it takes a start of frame from its input
FIFO, by a one-cycle commit pulse to the register file (``fc_regs_commit``).
The HDR merge registers commit instead at each long start of frame (Staggered
HDR merge, Merge settings). What follows holds for both commits, each with
its own registers, and FRAME_COUNT and FRAME_START belong to the frame
controller's commit, HDR_FRAME_COUNT and HDR_START to the HDR commit.
After reset the active copy holds the reset values of the tables. The commit
copies every shadowed field into the active copy in the cycle after
the pulse, unless CTRL.HOLD is set in the cycle of the pulse. A held commit
leaves the shadow copy and every active field unchanged, except that the
active copies of the command bits (CTRL.MODEL_RESET and every ZONE_CTRL.RESET)
are cleared, so a command acts on exactly one frame. FRAME_COUNT counts the
commits that were not held, and FRAME_START is raised for every commit.
FRAME_COUNT counts a commit at the end of the pulse's cycle, and FRAME_START
is raised in the cycle after the pulse.

The command bits are cleared in the shadow copy by the commit that took them.
A command written while HOLD is set stays pending in the shadow copy until
the first commit after HOLD is cleared.

The rules for requests that meet in the same cycle are the following:

* An APB write whose second access cycle is the cycle of the commit pulse
  is not taken by that commit. The active copy takes the value before the
  write, and the written value waits in the shadow copy for the next commit. This holds for
  a command bit as well: a 1 written in that cycle stays pending. A write to
  HOLD in that cycle does not change whether that commit is held.
* A W1C write whose second access cycle is the cycle in which an event sets
  the same status bit leaves the bit set.
* A counter read (FRAME_COUNT, DONE_COUNT,
  HDR_FRAME_COUNT or an error counter) whose first
  access cycle is the cycle in which the counter increments returns the value
  before the increment.
* A counter write whose second access cycle is the cycle in which the
  counter increments leaves the counter at 1, so the event is not lost.
* A zone count read returns the bank that was readable in the cycle in which
  the read was sampled (the first access cycle). Software reads ZONE_FRAME
  before and after the counts and repeats the reads when the two differ.

An event pulse sets its status bit and increments its counter at the end of
its cycle. ``irq`` follows one cycle after IRQ_STATUS and IRQ_ENABLE change.

Register file ports
~~~~~~~~~~~~~~~~~~~

The register file unit (``egb_regs``) has the APB4 signals of the block's
register port, ``clk``, ``rst_n`` and ``irq``, and these internal ports.

.. list-table::
   :header-rows: 1
   :widths: 26 8 22 44

   * - Port
     - Dir
     - Type
     - Description
   * - ``fc_regs_commit``
     - in
     - 1
     - commit pulse from the frame controller
   * - ``regs_cfg``
     - out
     - ``egb_cfg_t``
     - the active copy
   * - ``regs_hdr_cfg``
     - out
     - ``egb_hdr_cfg_t``
     - the shadow copy of the HDR merge registers with the HDR_RATIO limit
       applied, which the merge takes at its commit
   * - ``regs_hold``
     - out
     - 1
     - CTRL.HOLD
   * - ``regs_events``
     - in
     - ``egb_events_t``
     - event pulses, one count each. HDR_START comes in the clock of the long
       start of frame, and HDR_FRAME_COUNT counts it when CTRL.HOLD is clear
       in that clock
   * - ``trk_regs_gain``
     - in
     - 16
     - gain shown in GAIN
   * - ``stats_regs_zone_valid``
     - in
     - 1
     - loads ``stats_regs_zone_count`` and ``stats_regs_zone_frame`` into the
       readable bank in one cycle
   * - ``stats_regs_zone_count``
     - in
     - 16 x 32
     - counts of the finished frame, sampled on ``stats_regs_zone_valid``
   * - ``stats_regs_zone_frame``
     - in
     - 32
     - frame number of those counts, sampled on ``stats_regs_zone_valid``
