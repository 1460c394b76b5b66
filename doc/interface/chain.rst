The mask leaves the engine as one foreground bit per pixel. It passes through
the shadow classifier, the mask morphology and the zone and tile statistics
with the mask writer, in that order. The denoise blender takes the same
engine results and the morphology's clean classes, and its output is the
video of every model frame on ``m_axis_video``.

Bypass frames produce no engine results and therefore never reach the
chain. The chain sees model frames only, mono and color alike.

Chain entry and forks
~~~~~~~~~~~~~~~~~~~~~

The chain entry (``egb_stats_fork``) pushes every engine result and cut
marker into two queues of ``OUT_CREDITS`` entries, one toward the shadow
classifier and one toward the denoise blender, and each queue is emptied by
its own unit. The engine gets a credit back (``out_eng_credit``) once both
queues have freed the entry. The two units therefore never drift apart by
more than ``OUT_CREDITS`` results.

The queues keep only the fields that their unit reads. ``x`` and ``line``
are counted again at each queue's output, a cut marker carries them as zero,
and every field that is not kept reaches the unit as zero. While a queue is
empty, its output beat is zero.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Queue
     - Fields kept
   * - shadow classifier
     - ``cut``, ``sof``, ``eol``, ``eof``, ``parity``, ``pad``, ``fg``,
       ``mu_rank0``, ``cmu_cb``, ``cmu_cr``, ``luma``, ``chroma``
   * - denoise blender
     - ``cut``, ``sof``, ``eol``, ``eof``, ``parity``, ``pad``, ``matched``,
       ``near_rank0``, ``confidence``, ``luma``, ``chroma``, one mean and one
       chroma mean

The blender reads ``mu_rank0`` only when ``near_rank0`` is set and
``mu_match`` only when it is not, and of the two chroma means only that of
the pixel's own channel. Its queue keeps just the mean it reads, which it
sends in both ``mu_match`` and ``mu_rank0``, and the chroma mean of the
pixel's channel (``cmu_cb`` for an even x, ``cmu_cr`` for an odd x), which it
sends in both ``cmu_cb`` and ``cmu_cr``.

The mask fork (``egb_mask_fork``) takes each beat of the morphology's output
into a two-entry skid buffer and sends the buffer's head to both the
statistics and the blender. Each output is valid while the head is valid and
that output has not yet taken it, and the head leaves the buffer in the clock
in which the second of the two outputs takes it. Neither output waits for the
other, except that the next beat appears only when both have taken the
current one. A beat reaches the outputs one clock after the morphology's
handshake.

Every stream between two units of the chain is registered at one end. Each
receiving unit takes its stream into a two-entry skid buffer (an
``egb_fifo`` of depth 2) whose ready is high exactly while the buffer has a
free entry, so the ready is formed from the buffer's count flops. Valid and
payload leave a FIFO or a register of the sending unit. The table lists the
buffer of each stream.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Stream
     - Sending end
     - Receiving end
   * - ``fork_shadow_*``
     - chain entry FIFO
     - skid buffer of the shadow classifier
   * - ``fork_denoise_*``
     - chain entry FIFO
     - result skid buffer of the blender
   * - ``shadow_morph_*``
     - output FIFO of the shadow classifier
     - skid buffer of the morphology
   * - ``morph_mask_*``
     - output register of the morphology
     - skid buffer of the mask fork
   * - ``mask_stats_*``
     - skid buffer of the mask fork
     - skid buffer of the statistics
   * - ``mask_denoise_*``
     - skid buffer of the mask fork
     - class skid buffer of the blender

A skid buffer passes one beat per clock while its output is taken in every
clock, so none adds a gap to a stream. When the unit behind it stops taking
beats, the buffer fills and holds its ready low one clock later, and when the
unit resumes, the ready rises one clock later. A hold-off at the unit is
therefore seen at the port for as many clocks, one beat later: the first two
beats of a frame are taken at once and the third waits. The shadow
classifier, the morphology and the blender's result side put the settings
that they read from ``eng_snap`` into the skid buffer beside each beat, so
they still copy a frame's settings when the frame's first beat is taken at
the port.

A class leaves the morphology only after the results of more than five
further lines of its frame have entered the shadow classifier (one line and
a pixel in the classifier, 2k-2 lines and columns in the morphology), or
after the frame's last result. The classifier's queue runs at most
``OUT_CREDITS`` results ahead of the blender's, so from the minimum width of
64 on, the classes never reach the blender ahead of the results they depend
on (Denoise blender, Cut frames).

The shadow classifier, the morphology, the statistics and the blender copy
the snapshot slot of a frame's parity when they take the frame's first beat,
and the engine rewrites that slot when it starts the frame two later. The
snapshot hold (``egb_stats_gate``) therefore holds the first pixel of a frame
at the engine's input while two frames have entered the engine whose first
beat the statistics unit has not yet taken (``stats_gate_start``), or two
whose first result the blender has not yet taken (``denoise_gate_start``).
The statistics unit is the last of the three units on the mask path, so its
count covers the classifier and the morphology.

Mask classes
~~~~~~~~~~~~

Each pixel of the final mask carries a class of ``CLASS_W`` (2) bits.

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Name
     - Code
     - Meaning
   * - ``CLASS_BG``
     - 0
     - background
   * - ``CLASS_FG``
     - 1
     - foreground
   * - ``CLASS_SHADOW``
     - 2
     - shadow, a foreground pixel of the engine that the shadow classifier
       reclassified and the morphology did not keep as foreground

Code 3 is reserved and is never produced.

Shadow classifier
~~~~~~~~~~~~~~~~~

The shadow classifier takes the engine's results and decides for each
foreground pixel whether it is a shadow, that is a region darker than the
background by a bounded ratio whose chroma stays that of the background. The
test is taken over the 3x3 neighbourhood of the pixel, so the unit holds two
lines and adds one line of delay. Ratios are tested by multiplying.

Background and sums
^^^^^^^^^^^^^^^^^^^

The background luma of a pixel is its ``mu_rank0`` (Q10.2), the rank-0 mean
of its record before the update. The matched mean is not used, because the
component that a foreground pixel matches is not background. For every pixel
p of the frame let

* a(p) = ``luma`` and b(p) = ``mu_rank0`` when p is not padding
* a(p) = 0 and b(p) = 0 when p is padding

The window of the pixel (x, y) is the set of pixels (x+i, y+j) with i and j
in {-1, 0, 1} that lie inside the frame. Positions outside the frame are left
out. SX is the sum of a(p) and SM the sum of b(p) over the window, so SX is
at most 9,207 and SM at most 36,855.

Luma test
^^^^^^^^^

The window passes the luma test when

  ``cfg.shadow_lo`` * SM <= SX * 1024 <= ``cfg.shadow_hi`` * SM

with every product exact. The limits are Q0.8 and SM is Q10.2, so this is
lo/256 <= SX / (SM/4) <= hi/256, with both ends included. A window with SM = 0
passes only when SX is 0 as well.

Chroma test
^^^^^^^^^^^

Each pixel compares its own chroma sample with the background mean of its
channel, Cb for an even x and Cr for an odd x. The means are the result's
``cmu_cb`` and ``cmu_cr``, which the engine has rounded from Q10.4 to Q10.2
to nearest, ties to even. No further rounding takes place:

  e(p) = (``chroma`` << 2) - ``cmu_cb`` for an even x, or - ``cmu_cr`` for an
  odd x, in Q10.2

The channel of p passes when ``cfg.color`` is 0, when p is padding, or when
\|e(p)\| <= ``cfg.shadow_chroma`` << 2, that is when the difference is at most
the limit in 10-bit code values. A pixel passes the chroma test when its own
channel and the channel of its partner in the pair (x xor 1) both pass. The
frame width is even, so the partner lies in the frame. A partner beyond the
right edge of an odd width counts as passing.

Decision
^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Output field
     - Value
   * - ``fg``
     - the result's ``fg`` and not ``pad``
   * - ``shadow``
     - ``cfg.shadow_en`` and ``fg`` (as output) and the luma test and the
       chroma test
   * - ``sof``, ``eol``, ``eof``, ``pad``, ``parity``, ``x``, ``line``
     - the pixel's own
   * - ``cut``
     - 0

The unit treats the following pixels and frames as stated:

* A padding pixel is never foreground or shadow. It adds nothing to the sums
  of its neighbours' windows and its channel is left out of its partner's
  chroma test.
* A pixel of an initialized pair has ``fg`` 0 and is never shadow. Its
  ``mu_rank0`` is its own luma (x << 2), which enters its neighbours' sums as
  usual.
* A frozen pixel carries no flag in the result and is treated like any other
  pixel.
* In mono mode (``cfg.color`` = 0) the luma test alone decides.
* When ``cfg.shadow_en`` is 0, no pixel is shadow, ``fg`` is as above, and
  the delay is unchanged.
* Bypass frames produce no results and never reach the unit.
* The fields ``matched``, ``match_rank``, ``mu_match``, ``confidence`` and
  ``zone_hit`` are not used.

Frame settings
^^^^^^^^^^^^^^

On the beat with ``sof`` set, the unit copies ``cfg.width``, ``cfg.height``,
``cfg.color``, ``cfg.shadow_en``, ``cfg.shadow_lo``, ``cfg.shadow_hi`` and
``cfg.shadow_chroma`` from ``eng_snap[parity]``. The copy holds for the whole
frame.

Output order and delay
^^^^^^^^^^^^^^^^^^^^^^

Every pixel of a complete frame leaves the unit exactly once, in raster
order. Number the pixels of a frame in raster order from 0, so the pixel
(x, y) is n = y * W + x. Pixel n is sent once the input beat n + W + 1 has
been taken, which is the pixel (x+1, y+1), or (0, y+2) for the last pixel of
a line. After the frame's last input beat the unit supplies the beats
W * H to W * H + W itself, from its own line buffers and without flush
pixels, so the last line goes out without any input.

Results enter a two-entry skid buffer and reach the window one clock after
they are taken. The unit holds the first beat of the next frame in that
buffer until the last line of the previous frame has been computed, so the
next frame's first two beats are taken at once and its third waits. With
``morph_shadow_ready`` held high, ``shadow_res_ready`` is high for every beat
of a frame after its second, the frame's last pixel leaves at most W + 32
clocks after its last input beat was taken, and the next frame's third beat
is taken at most W + 32 clocks after that input beat. The vertical blanking
that the unit needs is therefore one line and 32 clocks.

Cut frames
^^^^^^^^^^

A cut frame ends at the input with a cut marker (``cut`` set) after its last
result, and only the marker's ``parity`` is read. The unit drops the rows of
that frame that it holds and sends a cut marker of its own after the last
pixel of the frame that it has sent, which can be in the middle of a line or
before the frame's first pixel. The marker carries the frame's ``parity``,
and every other field of it is zero. Because a pixel is sent only after the
beat W + 1 places later, every pixel sent before the marker has the value
that the complete frame would give it, its window and its partner included.
The unit takes the next frame's first beat once the marker has passed its
pipeline.

Idle
^^^^

``shadow_idle`` is high when the unit holds no pixel and no cut marker of any
frame, from the input beat to the output beat. It is high after reset.

Ports
^^^^^

The unit is ``egb_shadow`` with parameter ``MAX_WIDTH`` (default
``egb_pkg::MAX_WIDTH``, 3840). Both streams follow the valid/ready rules of
the morphology.

.. list-table::
   :header-rows: 1
   :widths: 24 8 18 50

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``res_shadow_valid``
     - in
     - 1
     - result beat valid
   * - ``shadow_res_ready``
     - out
     - 1
     - result beat taken
   * - ``res_shadow_result``
     - in
     - ``egb_result_t``
     - one beat per pixel in raster order, or a cut marker
   * - ``eng_snap``
     - in
     - ``egb_snap_t [1:0]``
     - the engine's snapshots by frame parity
   * - ``shadow_morph_valid``
     - out
     - 1
     - output beat valid
   * - ``morph_shadow_ready``
     - in
     - 1
     - output beat taken
   * - ``shadow_morph_pix``
     - out
     - ``egb_class_t``
     - one beat per pixel, or a cut marker
   * - ``shadow_idle``
     - out
     - 1
     - no pixel and no marker held

The input must hold exactly ``W`` pixels per line and ``H`` lines per
complete frame, with ``eol`` on every pixel ``x = W-1`` and ``eof`` on the
last pixel of the frame, as the engine issues them.

Line buffers
^^^^^^^^^^^^

The unit keeps the two lines above the incoming one in a single-port RAM of
five-pixel words. Each pixel of a word holds the luma and background mean of
both lines (0 for padding) and, for the later line, the foreground, padding
and chroma-pass bits, 47 bits in all, so a word is 235 bits. The RAM has
ceil(``MAX_WIDTH``/5) words, 768 or 180,480 bits at the default, and every
word is read once and written once per line.

Mask morphology
~~~~~~~~~~~~~~~

The morphology cleans the foreground mask of each frame with an opening
followed by a closing, that is an erosion, a dilation, a second dilation and
a second erosion, all with the same square structuring element of ``k`` by
``k`` pixels centered on the pixel. ``k`` is 5 when ``cfg.morph_5x5`` is set
in the frame's snapshot and 3 otherwise, and ``r`` below is ``(k-1)/2``.

Every pass sees the area outside the frame as background. An erosion
therefore clears every pixel within ``r`` of a frame edge, and so does the
final erosion of the closing, so the outer ``r`` rows and columns of the
cleaned mask are always background. The result equals
``scipy.ndimage.binary_opening`` followed by ``scipy.ndimage.binary_closing``,
each with ``structure=np.ones((k, k))`` and ``border_value=0``, applied to
the ``H`` by ``W`` mask of the frame.

The bit that the morphology cleans is ``fg`` and not ``shadow`` and not
``pad``, so a shadow pixel is background for the opening and the closing. A
padding pixel enters as background and takes part in the frame like any
other pixel, so its cleaned class can be foreground. Its ``shadow`` bit is
taken as 0.

Every pixel of a complete frame leaves the unit exactly once, in raster
order, with the class

* ``CLASS_FG`` where the cleaned mask is set
* ``CLASS_SHADOW`` where the cleaned mask is clear and the pixel's input
  ``shadow`` bit was set
* ``CLASS_BG`` elsewhere

The shadow bits travel through the unit with the same delay as the mask. ``sof`` is set on pixel ``(0, 0)``, ``eol`` on every pixel
``x = W-1`` and ``eof`` on pixel ``(W-1, H-1)``. ``x``, ``line`` and
``parity`` give the pixel's position and its frame's parity.

Frame settings
^^^^^^^^^^^^^^

On the beat with ``sof`` set, the unit copies ``cfg.width``, ``cfg.height``
and ``cfg.morph_5x5`` from ``eng_snap[parity]``. That copy holds for the
whole frame, so a later frame of the same parity can use the snapshot slot
while the unit is still emitting the earlier frame. Widths from 64 to
``MAX_WIDTH`` work, odd widths included, and heights from 32 to 2160.

Cut frames
^^^^^^^^^^

A cut frame ends at the input with a cut marker (``cut`` set, no pixel)
after its last pixel. The unit then drops the rows of that frame that it
still holds and sends a cut marker of its own after the last pixel of that
frame that it has already sent, which can be in the middle of a line or
before the frame's first pixel. The marker carries the frame's ``parity``,
and its ``sof``, ``eol``, ``eof``, ``x``, ``line`` and ``cls`` are zero.
Every pixel sent before the marker has the value that the complete frame
would give it, because a pixel is sent only when every input pixel within
``2k-2`` rows and columns of it has arrived. The unit takes the next frame's
first beat at once, and it finishes the frames before the cut frame
normally.

A cut marker can also arrive while no frame is open at the input: as the
first beat after reset, after a frame's ``eof``, or after another marker. The
shadow classifier sends such a marker when a frame is cut within its first
``W + 1`` pixels. The marker then stands for a whole frame of which no pixel
arrives. The unit reads only its ``parity`` and not ``eng_snap``, and it
sends one cut marker for that frame, with the same ``parity`` and every other
field zero, after the last pixel of the frames before it, as for a cut frame
none of whose pixels it has sent. The statistics unit then writes nothing for
the frame (see `Frames, cuts and changes`_).

A frame has at most one cut marker, so a marker that arrives with no frame
open belongs to a later frame than the last one that entered the unit,
whether that frame ended with ``eof`` or with its own marker. When the marker
is taken, ``eng_snap[parity]`` holds its frame's snapshot, whose ``seq``
differs from that of the frame that entered last unless the two frames are a
multiple of 256 frames apart. Only a bypass run can put that many frames
between two frames that reach the unit, and the first model frame after a
bypass run has ``invalidate`` set. The next beat after the marker is the ``sof``
pixel of a later frame or the marker of another frame with no pixel.

End of frame and blanking
^^^^^^^^^^^^^^^^^^^^^^^^^

The unit sends the last ``2k-2`` rows of a frame from its own line buffers
after the frame's last input beat, without flush pixels. A frame whose first
beat finds the unit idle, with ``stats_morph_ready`` held high, sends its
last pixel (``eof``) at most ``(2k-2)*W + 400`` clocks after its last input
beat was taken, so at most ``4*W + 400`` clocks for 3x3 and ``8*W + 400``
for 5x5. When frames follow each other with no gap, a frame's output also
waits for the end of the previous frame's output.

Classes enter a two-entry skid buffer and reach the word assembly one clock
after they are taken. The unit takes the next frame's beats while it drains.
It holds the first beats of the next frame in its skid buffer and its input
word registers until its first pass has finished the previous frame, and each
later pass finishes the previous frame before the new frame reaches it. When
two frames of the same width and size follow each other, with
``stats_morph_ready`` held high and the next frame's beats offered from the
clock after the previous frame's last beat, ``morph_cls_ready`` is low for at
most ``r*W + 400`` clocks in all during the next frame's input. The skid
buffer moves each of these holds one beat later and does not lengthen it. The
vertical blanking that the unit needs is therefore ``r`` lines (one for 3x3,
two for 5x5) and a few hundred clocks. When the width or the size changes
between two frames, the next frame can be held off for up to the previous
frame's drain time.

Idle
^^^^

``morph_idle`` is high when the unit holds no pixel and no cut marker of any
frame, from the input beat to the output beat. It is high after reset.

Ports
^^^^^

The unit is ``egb_morph`` with parameter ``MAX_WIDTH`` (default
``egb_pkg::MAX_WIDTH``, 3840). Both streams follow valid/ready rules: a beat
is taken when valid and ready are both high, and a valid beat and its
payload stay unchanged until it is taken.

.. list-table::
   :header-rows: 1
   :widths: 24 8 18 50

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``cls_morph_valid``
     - in
     - 1
     - input beat valid
   * - ``morph_cls_ready``
     - out
     - 1
     - input beat taken
   * - ``cls_morph_pix``
     - in
     - ``egb_class_t``
     - one beat per pixel in raster order, or a cut marker
   * - ``eng_snap``
     - in
     - ``egb_snap_t [1:0]``
     - the engine's snapshots by frame parity
   * - ``morph_stats_valid``
     - out
     - 1
     - output beat valid
   * - ``stats_morph_ready``
     - in
     - 1
     - output beat taken
   * - ``morph_stats_pix``
     - out
     - ``egb_mask_pix_t``
     - one beat per pixel of the cleaned mask, or a cut marker
   * - ``morph_idle``
     - out
     - 1
     - no pixel and no marker held

The input beat carries ``cut``, ``sof``, ``eol``, ``eof``, ``pad``,
``parity``, ``x``, ``line``, ``fg`` and ``shadow``. It must hold exactly
``W`` pixels per line and ``H`` lines per complete frame, with ``eol`` on
every pixel ``x = W-1`` and ``eof`` on the last pixel of the frame, as the
engine issues them. The output beat carries ``cut``, ``sof``, ``eol``,
``eof``, ``parity``, ``x``, ``line`` and ``cls``.

Line buffers
^^^^^^^^^^^^

Each of the four passes keeps ``2r`` lines of its own input, up to four
lines of ``MAX_WIDTH`` bits, and up to two lines of the shadow bits, which it
delays by ``r`` lines, in a single-port RAM of 64-pixel words
(``MAX_WIDTH``/64 words of 384 bits). It reads and writes each word once. At
the default ``MAX_WIDTH`` the unit holds four such RAMs, 92,160 bits in all.

Denoise blender
~~~~~~~~~~~~~~~

The denoise blender forms the output video of a model frame. For every pixel
it computes two candidates from the engine's results before it knows the
pixel's clean class: a background candidate B, the pixel drawn toward its
background mean, and a spatial candidate F, the pixel through a 5x5
edge-preserving filter. Both go into a delay line. When the clean classes
arrive from the morphology, the unit chooses between the candidates pair by
pair, mixes them near mask edges, and sends the pixels out as
``m_axis_video`` once a whole line is ready.

Pixels are processed in pairs (x = 2k and 2k + 1 of one line). Luma is
decided per pixel and chroma per pair, because the two chroma samples of a
pair (Cb on the even pixel, Cr on the odd one) share one background mean
record. The frame width must be even.

Rank-0 distance
^^^^^^^^^^^^^^^

The result's ``near_rank0``, defined in `Pixel processing`, section
Results, tells the unit that a pixel lies within five standard deviations of
the rank-0 mean. The unit reads it from ``res_denoise_result`` on pixel beats
only.

Background candidate
^^^^^^^^^^^^^^^^^^^^

A pixel is eligible for the background blend (``elig``) when it is not
padding and either ``matched`` or ``near_rank0`` is set. Its target t (Q10.2)
and its trust c (Q0.8, 0 to 256) are

.. list-table::
   :header-rows: 1
   :widths: 16 16 24 44

   * - ``near_rank0``
     - ``matched``
     - t
     - c
   * - 1
     - 0 or 1
     - ``mu_rank0``
     - 256
   * - 0
     - 1
     - ``mu_match``
     - min(2 * ``confidence``, 256)
   * - 0
     - 0
     - ``mu_match``
     - 0

A pixel within five rank-0 standard deviations is drawn to the rank-0 mean
with full trust, whichever slot it matched, because a tail sample of the
background often matches a weak component that an earlier tail sample
created in slot 1 or 2. A matched pixel farther out keeps the mean of its
own component, trusted fully once that component's weight is one half or
more. With s
= ``cfg.denoise_strength`` and the strength table S below, the luma weight is
w = S[s] * c (Q0.16, at most 65,536) and, with x the pixel's ``luma``,

  B_y = min(rne((x << 2) * (65536 - w) + w * t, 18), 1023)

Chroma uses one weight for the pair, wc = S[s] * min(c_even, c_odd). With v
the pixel's ``chroma`` and m its channel's mean (``cmu_cb`` for an even x,
``cmu_cr`` for an odd x, Q10.2),

  B_c = min(rne((v << 2) * (65536 - wc) + wc * m, 18), 1023)

The strength table has 16 entries in Q0.8, S[s] = rne(256 * s / 15):

  0, 17, 34, 51, 68, 85, 102, 119, 137, 154, 171, 188, 205, 222, 239, 256

Spatial candidate
^^^^^^^^^^^^^^^^^

The spatial filter is a sigma filter over the 5x5 window centered on the
pixel. A window position (x + i, y + j), i and j in -2 to 2, takes part when
it lies inside the frame, is not padding, and its value differs from the
center's by at most the threshold TH = 2 * s, in 10-bit code values, with
both ends included. The center of a pixel that is not padding therefore
always takes part. Each position has the spatial weight K[j][i]:

::

  1 1 2 1 1
  1 2 4 2 1
  2 4 8 4 2
  1 2 4 2 1
  1 1 2 1 1

For luma, N is the sum of K over the positions that take part (8 to 52) and
Sv the sum of K times their ``luma``. The filtered value in Q10.2 and the
candidate are

  f_y = rne(Sv * R[N], 20)

  F_y = rne((x << 2) * (256 - S[s]) + S[s] * f_y, 10)

with the reciprocal table R[n] = rne(2\ :sup:`22` / n) for n = 8 to 52,
rounded as an exact rational (R[8] = 524,288, R[52] = 80,660), 20 bits wide,
and 0 for every other index. Chroma is filtered the same way on the samples
of its own channel, which are the positions with i in {-2, 0, 2}, so its N
lies between 8 and 32:

  f_c = rne(Sv * R[N], 20)

  F_c = rne((v << 2) * (256 - S[s]) + S[s] * f_c, 10)

The chroma threshold is TH as well. Every F lies between the smallest and
the largest value that took part, so it differs from the pixel's own value by
at most TH. The filter value of a padding pixel is never used.

The tables S, R and the feather table below are written by
``rtl/gen/gen_denoise_tables.py``.

Clean classes and feathering
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The clean class of each pixel comes from the morphology (``egb_mask_pix_t``).
A pixel takes the background blend for luma (``bg``) when its class is
``CLASS_BG`` and it is eligible. The pair takes it for chroma when both its
pixels do.

The feather count of a pair at (2k, y) is the number of ``CLASS_BG``
positions in the 4 by 3 window of columns 2k - 1 to 2k + 2 and lines y - 1 to
y + 1. Positions outside the frame count as background, so the count q lies
between 0 and 12. The feather weight is f = FE[q] (Q0.8), with FE[q] =
rne(256 * q / 12):

  0, 21, 43, 64, 85, 107, 128, 149, 171, 192, 213, 235, 256

The output of each pixel of the pair is

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Output
   * - padding
     - Y = ``VOID_LUMA`` (64), C = ``VOID_CHROMA`` (512)
   * - luma, pixel ``bg``
     - Y = rne(F_y * (256 - f) + B_y * f, 8)
   * - luma, otherwise
     - Y = F_y
   * - chroma, both pixels ``bg``
     - C = rne(F_c * (256 - f) + B_c * f, 8)
   * - chroma, otherwise
     - C = F_c

Every foreground pixel, every shadow pixel and every pixel that is neither
matched nor within five rank-0 standard deviations therefore takes the
spatial candidate, whatever its class. A background pixel inside a
background region (q = 12) takes B, and one next to foreground or shadow is
mixed toward its own spatial candidate, so no seam shows at the mask edge.

Special pixels and settings
^^^^^^^^^^^^^^^^^^^^^^^^^^^

* Padding pixels are sent as video black (64, 512), as the output stage
  sends them. They take no part in their neighbours' filters, are never
  eligible, and their class counts in the feather window like any other.
* A pixel of an initialized pair has ``near_rank0`` 1 and ``mu_rank0``
  x << 2, so B_y equals its luma. Its chroma means are its own
  samples, so B_c equals its chroma.
* A frozen pixel is treated like any other.
* Strength 0 gives S = 0, w = wc = 0 and the filter threshold 0, so B and F
  both equal the input and every pixel that is not padding is sent with the
  Y and C of its input beat unchanged.
* Strength 15 gives S = 256. A trusted background pixel inside a background
  region is then sent as its mean, Y = rne(t, 2), and its chroma as
  rne(m, 2).
* In mono mode (``cfg.color`` = 0) chroma is neither blended nor filtered.
  B_c = F_c = v, so every pixel that is not padding is sent with the C of its
  input beat. Luma is processed as in color mode.
* Bypass frames never reach the unit. Frames of both parities use the same
  rules.

On the result beat with ``sof`` set, or on a cut marker that arrives with no
pixel of its frame before it, the unit copies ``cfg.width``,
``cfg.height``, ``cfg.color`` and ``cfg.denoise_strength`` from
``eng_snap[parity]``. The copy holds for the frame, for both the results and
the classes. The unit does not read ``eng_snap`` on the class side.
``denoise_gate_start`` is high for one clock in the clock after each such
copy. The frame controller counts these pulses to hold a frame's first pixel at the
engine's input while two frames have entered the engine whose settings the
blender has not yet copied.

Alignment
^^^^^^^^^

The results of a frame arrive first. The candidates of the pair whose odd
pixel is n = y * W + 2k + 1 are formed once the result of pixel n + 2W + 2
has been taken. That is the odd pixel of the pair to its lower right two
lines down, or of the first pair of the line after that for the last pair of
a line. The candidates of the last two lines are formed after the frame's
last result from the unit's own line buffers, without further input. Each
pair's candidates enter the delay line in raster order.

The classes arrive later. The pair whose odd pixel is n is combined once the
class of pixel n + W + 1 has been taken, which is (2k + 2, y + 1), or
(0, y + 2) for the last pair of a line. The pairs of the last line are
combined after the frame's last class (``eof``). A pair is combined with the
two candidates at the head of the delay line. Both streams are in raster order and carry the same frames, so
the i-th pair combined in a frame meets the i-th pair of candidates of that
frame, and its x and line agree with theirs.

The delay line holds ``DELAY_DEPTH`` = 9 * ``MAX_WIDTH`` candidates (34,560).
Results and classes each enter a two-entry skid buffer and reach their side of
the unit one clock after they are taken. The result side holds the head of its
buffer only while the delay line is nearly full, or while it finishes the
previous frame's candidates, and ``denoise_res_ready`` falls once the buffer
is full. With the classes lagging the results by L pixels, it holds about L -
W candidates, so the results are never held for lack of room while L stays
below 9 * ``MAX_WIDTH`` + W. The chain's lag at 5x5 is at most about 9W + 450
pixels.

Cut frames
^^^^^^^^^^

A cut frame ends on both inputs with a cut marker (``cut`` set), of which
only ``parity`` is read. On the results, the unit forms no further
candidates of the frame, drops the lines it holds, and puts an end marker
into the delay line after the frame's last candidate. On the classes, it
drops the class lines it holds, combines no further pair, and removes the
frame's remaining candidates from the delay line, one per clock, up to and
including the end marker.

The pixels sent of a cut frame are those of the pairs combined before the
class marker, so every one has the value that the complete frame would give
it. When the last of them ends in the middle of a line, that line is
completed with padding beats (Y = 64, C = 512) to x = W - 1, the last with
``tlast``, before the first beat of the next frame. A cut frame that ends at
a line boundary, or before its first pixel, adds nothing.

The class stream of a frame must never run ahead of its result stream: the
number of classes taken before the class marker is at most the number of
results taken before the result marker, less W + 1. The shadow classifier's
output order guarantees this.

Output stream
^^^^^^^^^^^^^

Every pixel sent gives one beat in raster order, in the format of
``m_axis_video`` (`Video streams and frames`_, Output stream): Y in bits 9:0,
C in bits 19:10, bits 23:20 zero, ``tuser`` on pixel (0, 0) and ``tlast``
on x = W - 1. The unit keeps ``tvalid`` and every other signal stable until
the beat is taken.

The unit starts an output line only when it holds every beat of it, the
completion beats of a cut frame included. Once the first beat of a line has
been sent, every further beat of that line is valid in the clock after the
previous one was taken, so the line goes out at one pixel per clock whenever
``m_axis_video_tready`` is high. A line that is held whole when the last beat
of the line before it is taken has its first beat valid in the next clock.
The output line buffer holds more than two lines of ``MAX_WIDTH`` beats, so
the next line is formed while one is sent.

``denoise_fc_eof`` pulses for one clock when the last beat of a frame has
been taken: the ``eof`` beat of a complete frame, or the last beat of a cut
frame, completion included. A cut frame with no open line pulses it once
every earlier beat has been taken.

Drain and blanking
^^^^^^^^^^^^^^^^^^

After a frame's last result the unit forms the last two lines of candidates
in 2W clocks, and its result side takes the first result of the next frame
once they are formed. The first two results of the next frame wait in the
skid buffer, so with the delay line not full the port takes the third at most
2W + 32 clocks after the last result was taken. After a frame's last class
the unit combines the last line in W clocks, and its class side is ready for
the next frame's first class at most W + 32 clocks after the last class was
taken at the port. With ``m_axis_video_tready`` held high, and the previous
frame's output finished before the frame's first class, the ``eof`` beat is
taken at most 2W + 64 clocks after the last class, because the last line is
combined and then sent whole.

The whole chain holds the engine's results at a frame boundary for at most
the sum of the units' figures: the shadow classifier's W + 32 clocks, the
morphology's r * W + 400, the blender's result side 2W + 32 and its class
side W + 32, which holds the morphology's output and, through its line
buffers, its input, and the clock of the mask fork's skid buffer. With the
frame controller's overhead of about 74 clocks per frame this is
(4 + r) * W + 571 clocks. Without horizontal blanking, and
leaving the input FIFO free for the memory latency, the vertical blanking
that the chain needs is therefore

.. list-table::
   :header-rows: 1

   * - Width
     - 3x3 morphology
     - 5x5 morphology
   * - 64
     - 14 lines
     - 15 lines
   * - 640
     - 6 lines
     - 7 lines
   * - 1920
     - 6 lines
     - 7 lines
   * - 3840
     - 6 lines
     - 7 lines

These are bounds taken from the units' specified figures, not least values.
``make blank-sweep`` measures the least values at the top.

Idle
^^^^

``denoise_idle`` is high when the unit holds no result, candidate, class,
beat or marker of any frame, from its inputs to the output port. It is high
after reset.

Ports
^^^^^

The unit is ``egb_denoise`` with parameter ``MAX_WIDTH`` (default
``egb_pkg::MAX_WIDTH``, 3840). Both input streams follow the valid/ready
rules of the morphology.

.. list-table::
   :header-rows: 1
   :widths: 24 8 18 50

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``res_denoise_valid``
     - in
     - 1
     - result beat valid
   * - ``denoise_res_ready``
     - out
     - 1
     - result beat taken
   * - ``res_denoise_result``
     - in
     - ``egb_result_t``
     - one beat per pixel in raster order, or a cut marker
   * - ``mask_denoise_valid``
     - in
     - 1
     - class beat valid
   * - ``denoise_mask_ready``
     - out
     - 1
     - class beat taken
   * - ``mask_denoise_pix``
     - in
     - ``egb_mask_pix_t``
     - one clean class per pixel in raster order, or a cut marker
   * - ``eng_snap``
     - in
     - ``egb_snap_t [1:0]``
     - the engine's snapshots by frame parity
   * - ``m_axis_video_tvalid``
     - out
     - 1
     - output beat valid
   * - ``m_axis_video_tready``
     - in
     - 1
     - output beat taken
   * - ``m_axis_video_tdata``
     - out
     - 24
     - Y in bits 9:0, C in bits 19:10
   * - ``m_axis_video_tuser``
     - out
     - 1
     - start of frame
   * - ``m_axis_video_tlast``
     - out
     - 1
     - end of line
   * - ``denoise_fc_eof``
     - out
     - 1
     - pulse, the last beat of a frame was taken
   * - ``denoise_idle``
     - out
     - 1
     - nothing held
   * - ``denoise_gate_start``
     - out
     - 1
     - pulse, the settings of a frame were copied from ``eng_snap``

Each input must hold exactly ``W`` pixels per line and ``H`` lines per
complete frame, with ``eol`` on every pixel ``x = W-1`` and ``eof`` on the
last pixel of the frame. The result fields ``zone_hit``, ``match_rank`` and
``fg`` are not used.

Memories
^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Memory
     - Organization
   * - window lines
     - ``MAX_WIDTH``/2 words of 252 bits, one per pair column: luma, chroma
       and padding of the four lines above the incoming one, and B_y, B_c and
       ``elig`` of the two lines above it. Read once and written once per
       pair.
   * - delay line
     - ``DELAY_DEPTH`` entries of 42 bits (B_y, B_c, F_y, F_c, padding,
       ``elig``), six to a 256-bit word, 5,760 words. An entry with padding
       and ``elig`` both set is the end marker of a cut frame.
   * - class lines
     - ``MAX_WIDTH``/16 words of 32 bits, the background bits of the two
       lines above the incoming one, for sixteen columns. Short words keep
       the reads of a line behind the writes of the line before at a width
       of 64.
   * - output lines
     - 2 * ceil(``MAX_WIDTH``/11) + 4 words (704) of eleven 23-bit beats (Y,
       C, ``tuser``, ``tlast`` and end of frame). Every line starts a new
       word, so the last word of a line can be partly filled.

Targets
^^^^^^^

The blend is chosen for the requirements' three figures, which are checked at
the top:

* Noise on converged background. At strength 15 a background pixel within
  five rank-0 standard deviations has c = 256, so w = 65,536, and inside a
  background region (q = 12) it is sent as rne(``mu_rank0``, 2), whichever
  slot it matched. The rank-0 mean before the update is an exponential
  average of earlier samples only, whose noise power is alpha / (2 - alpha)
  of the input's, -18.0 dB at alpha = 1/32. The rounding to 10 bits adds
  1/12 LSB\ :sup:`2`, which keeps the figure within 1.5 dB for an input
  noise of at least 4 LSB rms. The tails of the noise are averaged as well,
  up to five standard deviations, even where they match a weak component of
  their own.
* A thin object. A strap four pixels wide that the 5x5 opening removes from
  the mask is background by class, but it is matched to no component and
  far from the rank-0 mean, so c = 0 and it takes the spatial candidate.
  Each of its pixels is sent within TH = 2s (30 at strength 15) of its input
  luma, because the filter leaves out every neighbour beyond TH, the
  background at 500 included. Once the engine has learned the strap as a
  component of its own, a matched strap pixel is drawn toward that
  component's mean by its confidence, and once the component reaches rank 0
  the rank-0 mean is the strap's own luma.
* Shadows. A shadow pixel always takes the spatial candidate, so it is sent
  within TH of its input and is never drawn to the unshadowed mean.
