The mask leaves the engine as one foreground bit per pixel. It passes through
the shadow classifier, the mask morphology and the zone and tile statistics
with the mask writer, in that order, while the denoise blender works on the
video. Until the shadow classifier is connected at the top, the mask enters
the morphology straight from the engine with every shadow bit 0. Until the
denoise blender exists, the output stream carries the input pixels, delayed,
and padding pixels as described in `Video streams and frames`_.

Bypass frames produce no engine results and therefore never reach the
chain. The chain sees model frames only, mono and color alike.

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

The unit holds the first beat of the next frame until the last line of the
previous frame has been computed. With ``morph_shadow_ready`` held high,
``shadow_res_ready`` is high for every beat of a frame after its first, the
frame's last pixel leaves at most W + 32 clocks after its last input beat was
taken, and the next frame's first beat is taken at most W + 32 clocks after
that input beat. The vertical blanking that the unit needs is therefore one
line and 32 clocks.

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

End of frame and blanking
^^^^^^^^^^^^^^^^^^^^^^^^^

The unit sends the last ``2k-2`` rows of a frame from its own line buffers
after the frame's last input beat, without flush pixels. A frame whose first
beat finds the unit idle, with ``stats_morph_ready`` held high, sends its
last pixel (``eof``) at most ``(2k-2)*W + 400`` clocks after its last input
beat was taken, so at most ``4*W + 400`` clocks for 3x3 and ``8*W + 400``
for 5x5. When frames follow each other with no gap, a frame's output also
waits for the end of the previous frame's output.

The unit takes the next frame's beats while it drains. It holds the first
beats of the next frame in its input word registers until its first pass has
finished the previous frame, and each later pass finishes the previous frame
before the new frame reaches it. When two frames of the same width and size
follow each other, with ``stats_morph_ready`` held high and the next frame's
beats offered from the clock after the previous frame's last beat,
``morph_cls_ready`` is low for at most ``r*W + 400`` clocks in all during the
next frame's input. The vertical
blanking that the unit needs is therefore ``r`` lines (one for 3x3, two for
5x5) and a few hundred clocks. When the width or the size changes between
two frames, the next frame can be held off for up to the previous frame's
drain time.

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
