The mask leaves the engine as one foreground bit per pixel. It is to pass
through the shadow classifier, the mask morphology and the zone and tile
statistics with the mask writer, in that order, while the denoise blender
works on the video. The shadow classifier is not built, so the mask enters
the morphology straight from the engine and no pixel is classed as shadow.
Until the denoise blender exists, the output stream carries the input
pixels, delayed, and padding pixels as described in `Video streams and
frames`_.

Bypass frames produce no engine results and therefore never reach the
chain. The chain sees model frames only, mono and color alike, because the
mask does not depend on the color mode.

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
     - shadow, not produced until the shadow classifier is built

Code 3 is reserved and is never produced.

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

The bit that the morphology cleans is the engine's ``fg``. A padding pixel
enters as background and takes part in the frame like any other pixel, so
its cleaned class can be foreground. The ``shadow`` bit of the input is
ignored.

Every pixel of a complete frame leaves the unit exactly once, in raster
order, as ``CLASS_FG`` where the cleaned mask is set and ``CLASS_BG``
elsewhere. ``sof`` is set on pixel ``(0, 0)``, ``eol`` on every pixel
``x = W-1`` and ``eof`` on pixel ``(W-1, H-1)``. ``x``, ``line`` and
``parity`` give the pixel's position and its frame's parity.

Frame settings
~~~~~~~~~~~~~~

On the beat with ``sof`` set, the unit copies ``cfg.width``, ``cfg.height``
and ``cfg.morph_5x5`` from ``eng_snap[parity]``. That copy holds for the
whole frame, so a later frame of the same parity can use the snapshot slot
while the unit is still emitting the earlier frame. Widths from 64 to
``MAX_WIDTH`` work, odd widths included, and heights from 32 to 2160.

Cut frames
~~~~~~~~~~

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
~~~~~~~~~~~~~~~~~~~~~~~~~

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
~~~~

``morph_idle`` is high when the unit holds no pixel and no cut marker of any
frame, from the input beat to the output beat. It is high after reset.

Ports
~~~~~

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
~~~~~~~~~~~~

Each of the four passes keeps ``2r`` lines of its own input, up to four
lines of ``MAX_WIDTH`` bits, in a single-port RAM of 64-pixel words
(``MAX_WIDTH``/64 words of 256 bits), which it reads and writes once per
word. At the default ``MAX_WIDTH`` the unit holds four such RAMs, 61,440
bits in all.
