Staggered HDR merge
-------------------

A staggered-HDR sensor reads every line twice, the long exposure first and the
short exposure of the same line a few lines later. The block takes the two
exposures as two linear 10-bit 4:2:2 streams: the long one on
``s_axis_video`` and the short one on ``s_axis_short``. The HDR merge stores
the long lines, merges each short line with its stored long line as the short
line arrives, compresses the merged luma to 10 bits with a programmable tone
curve, and hands the frame controller one stream in the format of
`Video streams and frames`_. With HDR off the merge passes the long stream
through unchanged, and every output, record and count of the block is the one
it gives without the merge.

Everything behind the merge sees the merged stream as its input stream. The
rules of `Video streams and frames`_ (lines, frames, FIFO and overflow,
minimum blanking) apply to the merged stream, which keeps the short stream's
timing, so a merged frame ends the stagger later than its long frame.

Short stream
~~~~~~~~~~~~

``s_axis_short`` has the signals and beat format of ``s_axis_video``.
``s_axis_short_tready`` is high whenever the block is out of reset, and
neither stream is ever stalled.

Frames and modes
~~~~~~~~~~~~~~~~

Each beat with ``tuser`` on the long stream starts a long frame, and each on
the short stream a short frame. The merge commits its settings (`Merge
settings`_) in the clock in which a long start of frame is transferred, and
the long frame keeps the committed settings to its end and through the merge
of its short frame. A long frame whose committed ``HDR_CTRL.ENABLE`` is set is
stored. One whose enable is clear is passed through, except the first long
frame with enable clear after a long frame with enable set, which is dropped
whole: none of its beats is stored or sent, and HDR_OFF_DROP is raised once
at its start. After reset the long stream is passed through until the first
stored long frame, and long beats that arrive before the first long start of
frame are passed through.

A short frame pairs with the long frame that started most recently before it.
A long start of frame transferred in the same clock as the short start of
frame counts as earlier. A short frame whose paired long frame is stored is
merged. Every other short frame (its long frame passed through or dropped, or
no long frame since reset) is dropped whole and raises HDR_SHORT_DROP once at
its start. A short frame therefore takes the enable of its long frame, and the
tail of a short frame that started while HDR was off is dropped even when the
enable is set before the tail arrives. Short beats that arrive before the
first short start of frame after reset are dropped without a count.

The merge output carries the beats of merged short frames, with each short
beat's ``tuser`` and ``tlast``, and the beats of passed-through long frames,
with each long beat's ``tuser`` and ``tlast``. Dropped frames send nothing.
The two kinds never overlap in normal operation, because a stored long frame
and its merged short frame start and end a stagger apart, and dropping the
first long frame after HDR turns off leaves about a frame period between the
end of the last merged frame and the first passed-through frame. A merged
short frame is open from its start of frame to the next short start of frame.
For abnormal streams, a passed-through long frame that starts while a merged
short frame is open ends that short frame. Its later beats, from the one
transferred in the clock of the long start of frame on, are dropped up to
the next short start of frame, and HDR_SHORT_DROP is raised once.

A short frame ended by this rule, or cut by the next short start of frame,
finishes its pending pixel as in `Pairs and timing`_.

The merge marks every frame that it sends as merged or passed through. The
frame controller takes the mark with the frame's start of frame and
initializes the model when the mark of a model frame differs from that of the
last model frame (``invalidate`` under Start of frame), because the luma
scales of the two modes differ. Full bypass (``cfg.bypass``) acts behind the
merge, so with HDR on a bypass frame sends the merged stream.

Pairs and timing
~~~~~~~~~~~~~~~~

The merge works on pixel pairs of one stream, because the chroma of a pair
needs the weights and gains of both its pixels. The beats of a line are
counted from 0, starting at a beat with ``tuser`` or at the first beat after
a beat with ``tlast``. Beats 2k and 2k + 1 form a pair. A pixel that has no
partner is lone: beat 2k carries ``tlast``, or the next beat of its stream
carries ``tuser``.

The merge has a fixed delay ``D`` of 26 clocks. With ``t`` the clock in which
the beat named below is transferred:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Output
     - Named beat
     - Output clock
   * - first pixel of a pair
     - the pair's second beat
     - ``t + D``
   * - second pixel of a pair
     - its own beat
     - ``t + D + 1``
   * - lone pixel with ``tlast``
     - its own beat
     - ``t + D + 1``
   * - lone pixel cut by a start of frame
     - the beat with ``tuser`` that follows it
     - ``t + D``

A gap in ``tvalid`` inside a pair therefore delays the pair and never splits
it, passed-through and merged pixels take the same path, and the output is in
the order of the input. A pixel that waits for its partner is dropped by
reset. When a rule of `Frames and modes`_ ends its short frame, it leaves as
a lone pixel ``D`` clocks after the long start of frame that ended the frame.
This holds with HDR off as well: a long beat at an even position without
``tlast`` reaches the frame controller only after the next long beat, so a
stream that stops in the middle of a pair leaves its last beat in the merge.
When that beat carries ``tuser``, the frame controller ends the open frame
without waiting for it (`Video streams and frames`_, Lines and frames).
The merge output never stalls, so the frame controller takes a beat in every
clock in which the merge sends one.

Line store
~~~~~~~~~~

The long lines of stored frames wait in a ring of ``HDR_LINES`` line slots
(16 by default) of ``MAX_WIDTH`` pixels each. A long line takes a slot at its
first beat (it claims it), and the slots are claimed in turn by a count of the
stored long lines that runs on across frames, so a new frame's first line
never claims the slot of a line of the previous frame that is still waiting,
unless the ring is full. Each slot records which long frame and which line
it holds, how many pixels were written and whether the line has ended with
``tlast``. A line cut by a start of frame is left not ended.

The stored long frames are numbered by a count that advances at each stored
frame only, and a slot records the number of its frame. A slot claimed fewer
than ``HDR_LINES`` claims ago belongs to one of the last ``HDR_LINES``
stored frames, so the number, six bits wide, never lets a line of an earlier
frame be taken for one of a later frame.

Every long line of a stored frame must have the length of the frame's first
long line, and the first line must end with ``tlast`` within ``MAX_WIDTH``
beats. The first line that does not raises HDR_LONG_ERROR once for the frame:
its ``tlast`` comes before the first line's length, or its beat number equal
to the first line's length arrives without an earlier ``tlast``, or the first
line's beat number ``MAX_WIDTH`` arrives without an earlier ``tlast``. The
error is raised at that beat. The error line keeps the slot that it claimed at
its first beat, and its ``tlast``, if it has one, marks that slot ended. From
the next line on the frame stores nothing and claims no slot, and the short
lines of that line and every later line of the frame are merged short alone. A
line cut by a start of frame is not a length error.

Short line ``y`` of a merged short frame, paired with long frame ``L``, is
matched when all of these hold in the clock of the short line's first beat:
the slot that line ``y`` of ``L`` claimed still holds it, that long line
ended with ``tlast`` in an earlier clock, and ``y`` is below the line of
``L``'s length error, if any. Short pixel ``x`` of a matched line has a long
pixel when ``x`` is below the long line's written length and no later long
line has claimed the slot in or before the clock of the short beat. A long
line that claims the slot while the short line is still arriving takes it,
and the rest of the short line is merged short alone.

A short pixel without a long pixel is merged with ``w = 1``
(`Merge arithmetic`_), which uses the short exposure alone. A short line with
at least one such pixel raises HDR_MISS once. A slot can be matched by any
number of short lines, so a second short frame paired with the same long
frame merges the same long lines again.

A long line that claims a slot whose previous line was never matched by a
short line raises HDR_UNMERGED (a short line was missing, or the stagger
exceeded the ring). Slots that reset leaves empty do not count.

A stagger of up to ``HDR_LINES - 1`` lines is merged whole when long and
short lines have equal timing: short line ``y`` must start before long line
``y + HDR_LINES`` claims the slot.

Merge settings
~~~~~~~~~~~~~~

The registers HDR_CTRL, HDR_RATIO, HDR_BLEND, HDR_GHOST and HDR_CURVE_0 to
HDR_CURVE_64 (`Registers`_, HDR merge) commit at the long start of frame under
CTRL.HOLD as set in that clock, and raise HDR_START. A held HDR commit leaves
the active merge settings unchanged. HDR_FRAME_COUNT counts the HDR commits
that were not held. Every other shadowed register commits at the frame
controller's commit, as before. The commit-and-ordering rules of
`Registers`_ apply to each commit instant: an APB write whose second access
cycle is the clock of the long start of frame is not taken by that HDR
commit.

A merged short frame takes a copy of the settings of its long frame at its
start of frame and merges with that copy to its end, whatever long frames
start meanwhile. The merge keeps the copies of two short frames. The pixels
of a short frame that are still inside the merge when the short frame after
next starts would take that frame's settings, so a merged short frame must
last at least ``D + 2`` clocks from its start of frame to the next short
start of frame.

Merge arithmetic
~~~~~~~~~~~~~~~~

The merge uses the settings of the paired long frame. Every
narrowing step below rounds half to even, on the exact value of its operand.
For each short pixel with luma ``Ys`` and chroma ``Cs`` and its long pixel
with ``Yl`` and ``Cl`` (all 10-bit codes), with ``R`` = HDR_RATIO.RATIO
(unsigned Q5.8, limited to 1.0 .. 16.0), ``K`` = HDR_BLEND.KNEE, ``S`` =
HDR_BLEND.SLOPE (unsigned Q4.12) and ``T`` = HDR_GHOST.THRESH:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Value
     - Rule (exact unless it says round)
   * - scaled short
     - ``A = Ys * R`` and ``B = (Cs - 512) * R``, with 8 fraction bits
   * - weight
     - ``w = clamp((Yl - K) * S, 0, 4096)``, unsigned Q1.12, so 4096 stands
       for 1
   * - ghost
     - when ``0 < w < 4096`` and ``|256 * Yl - A| > 256 * T``, ``w`` becomes
       4096
   * - pair weight
     - ``wp = max(w0, w1)`` of the pair's two pixels after the ghost rule;
       ``wp = w`` for a lone pixel
   * - merged luma
     - ``U = round((2^20 * Yl + w * (A - 256 * Yl)) / 2^14)``, unsigned Q14.6,
       at most 1,047,552
   * - merged chroma
     - ``V = round((2^20 * (Cl - 512) + wp * (B - 256 * (Cl - 512))) /
       2^14)``, signed Q13.6, from -524,288 to 523,264

A short pixel without a long pixel takes ``w = 4096`` before the pair weight
is formed, so its luma is ``A`` rounded to six fraction bits and its chroma
offset ``B`` rounded likewise when ``wp`` is 4096. Its ``Yl`` and ``Cl`` do
not matter. A passed-through pixel skips the arithmetic and leaves as it came.

The tone curve is a gain ``G(U)`` held as 65 knots ``K0`` to ``K64``
(HDR_CURVE_k.GAIN, unsigned Q8.16). The 64 segments are evenly spaced in the
piecewise-linear approximation of log2 that floating-point numbers use: four
segments per octave of the merged luma ``Y = U / 64``, split at 1, 1.25, 1.5
and 1.75 times each power of two, from ``Y`` = 0.25 to 16,384. For ``U``
from 16 to 1,048,575, with ``e = floor(log2(U))`` (4 to 19) and the 19-bit
fraction ``f = (U * 2^(19 - e)) mod 2^19``:

::

  s = 4 * (e - 4) + floor(f / 2^17)    segment, 0 .. 63
  t = f mod 2^17                       position in the segment, Q0.17
  G = round((2^17 * K[s] + t * (K[s+1] - K[s])) / 2^17)    Q8.16

For ``U`` below 16 the gain is ``K0``. Knot ``k = 4 * (e - 4) + m``
therefore sits at ``U = 2^e * (1 + m / 4)``, that is at ``Y = 2^(e - 6) *
(1 + m / 4)``, and ``K64`` at ``Y`` = 16,384. The outputs are:

::

  Y_out = clamp(round(U * G / 2^22), 0, 1023)
  C_out = clamp(512 + round(V * (G0 + G1) / 2^23), 0, 1023)

with ``G0`` and ``G1`` the gains of the pair's two pixels, both pixels of a
pair carrying their own chroma sample with the pair's gain. A lone pixel takes
``G1 = G0``. The output beat carries ``Y_out`` in ``tdata[9:0]``, ``C_out`` in
``tdata[19:10]`` and zero in ``tdata[23:20]``.

The reset value of each knot is the power law ``G(Y) = (1023 / 128) / sqrt(Y)``,
which maps merged luma 16,384 to 1,023, at the knot's ``Y_k``:

::

  K[k] = round(2^16 * 1023 / (128 * sqrt(Y_k)))   Y_k = 2^(j - 2) * (1 + m / 4), k = 4j + m

The merged values keep six fraction bits because the reset curve's gain
reaches 16 at the dark end, where a coarser ``U`` or ``V`` would move the
output by more than one code.

The illumination tracker assumes that a lighting step scales every background
luma by one ratio. That holds after the tone curve when the curve is a power
law (a gain ``a * Y^(g - 1)`` turns a step ``r`` into ``r^g`` everywhere),
as it does for the reset curve and for the ISP's gamma without HDR. With any
other curve a lighting step moves dark and bright backgrounds by different
ratios, the tracker may find no majority, and the step is marked foreground
until the model relearns it.

Events
~~~~~~

None of these cases stalls either stream or hangs the block. Each raises its
event, which sets its status bit and adds one to its saturating counter
(`Registers`_).

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Event
     - Case
     - Raised
   * - HDR_START
     - a long start of frame, held or not
     - once per long frame
   * - HDR_MISS
     - a short pixel of a merged frame without a long pixel
     - once per short line
   * - HDR_LONG_ERROR
     - a long line of a stored frame with another length than the frame's
       first, or a first line past ``MAX_WIDTH``
     - once per long frame
   * - HDR_UNMERGED
     - a slot claimed whose line was never matched
     - once per line
   * - HDR_SHORT_DROP
     - a short frame dropped at its start, or ended by a long frame
     - once per short frame
   * - HDR_OFF_DROP
     - the first long frame with HDR off after one with HDR on
     - once per long frame

Each event is raised within ``D + 2`` clocks of the transfer that causes it.

Reset
~~~~~

Reset of the block also resets the merge: the line store holds no line, no
pixel waits for its partner, the long stream is passed through until the first
stored long frame, and both ``tready`` outputs are low until the release has
reached the logic. The first beat after the release on either stream is
handled normally.

Unit ports
~~~~~~~~~~

The merge unit (``egb_hdr``) has ``clk``, ``rst_n``, both input streams of
the block, and these internal ports. Its output goes to the frame
controller's input stream, whose ``tready`` the merge does not wait for.

.. list-table::
   :header-rows: 1
   :widths: 26 8 22 44

   * - Port
     - Dir
     - Type
     - Description
   * - ``regs_hdr_cfg``
     - in
     - ``egb_hdr_cfg_t``
     - the shadow copy of the merge settings with the commit's limits
       applied, taken at each long start of frame
   * - ``regs_hold``
     - in
     - 1
     - CTRL.HOLD
   * - ``hdr_fc_valid``
     - out
     - 1
     - output beat valid
   * - ``hdr_fc_data``, ``hdr_fc_user``, ``hdr_fc_last``
     - out
     - 24, 1, 1
     - output beat
   * - ``hdr_fc_merged``
     - out
     - 1
     - the beat belongs to a merged frame, constant over a frame
   * - ``hdr_regs_events``
     - out
     - ``egb_hdr_events_t``
     - HDR_START to HDR_OFF_DROP pulses, one count each
