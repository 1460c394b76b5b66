Video streams and frames
------------------------

The frame controller writes every beat of its input stream into a
4,096-pixel FIFO, reads the FIFO in order, and builds frames of exactly the
active width times the active height, padding included. Its input stream is
the output of the HDR merge, which with HDR off is ``s_axis_video`` as it
came, delayed by the merge (`Staggered HDR merge`_). Each pixel goes to the engine, whose results
the denoise blender turns into the output video, or in full bypass straight
to the output stage. Either sends one output beat per pixel in the same
order. The width ``W`` and height ``H`` of a frame are ``cfg.width``
and ``cfg.height`` of the configuration committed at its start.

Input stream
~~~~~~~~~~~~

A beat is transferred when ``s_axis_video_tvalid`` and
``s_axis_video_tready`` are both high. ``s_axis_video_tready`` is high
whenever the block is out of reset and is never lowered to stall the source.
A beat that the block cannot keep is dropped and counted.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Signal
     - Meaning
   * - ``tdata[9:0]``
     - luma Y
   * - ``tdata[19:10]``
     - chroma C, Cb on even pixels and Cr on odd pixels of a line
   * - ``tdata[23:20]``
     - ignored
   * - ``tuser``
     - start of frame, on the first pixel of a frame
   * - ``tlast``
     - end of line, on the last pixel of each line

The Cb and Cr order is not checked. The pixel position ``x`` counts the
pixels of a line from 0 and the line number ``y`` counts the lines of a frame
from 0.

Input FIFO and overflow
~~~~~~~~~~~~~~~~~~~~~~~

Every transferred beat is written into the input FIFO with its ``tuser`` and
``tlast``. The FIFO holds 4,096 beats. A beat that is transferred while the
FIFO holds 4,096 beats is dropped whole, ``tuser`` and ``tlast`` included,
and raises OVERFLOW. Nothing else is done about it. The dropped beats are
removed from the input stream before any rule of `Lines and frames`_
applies, and the block then behaves exactly as if the source had sent the
stream without them. Which beat is dropped depends on the memory and output
timing, so a test that compares with the transaction model either avoids
overflow or gives the model the input stream with the dropped beats removed.
The frame controller's signal ``overflow_d`` is high in exactly the clock in
which a transferred beat is dropped, and a testbench can take the dropped
beats from it.

Every result of a frame with dropped beats follows from the rules for the
stream without them:

* A dropped beat inside a line of ``W`` beats whose ``tlast`` beat is kept
  shortens the line by one. The later beats of the line move one pixel to
  the left, and the line ends short and is padded (SHORT_LINE).
* A dropped ``tlast`` beat joins the line to the next one. The next line's
  first beat becomes pixel ``x = W-1``, the line is long (LONG_LINE), and
  the rest of the next line is dropped up to its ``tlast``. The frame then
  lacks at least one line.
* A dropped ``tuser`` beat removes the start of that frame. Its beats go to
  the frame before it: they are dropped as extra beats when that frame is
  complete (EXTRA_LINE), and continue it when it is open. The lost frame has
  no FRAME_START, no FRAME_DONE and no ``seq``.
* A frame that lacks beats is not complete when its last kept beat has been
  read, and stays open until the next beat with ``tuser`` cuts it
  (CUT_FRAME). From then on it is an ordinary cut frame. Its output stream,
  mask lines, tile rows and model records are those of a cut frame whose
  produced pixels are the frame's pixels built from the kept beats (see
  Post-engine chain, Denoise blender, Cut frames, Model memory traffic,
  Frames and cuts, and Mask and statistics traffic, Frames, cuts and
  changes). Its zone counts are discarded, and the records that it did not
  reach keep their contents.

Overflow never stops the block. ``s_axis_video_tready`` stays high, and
every later start of frame is taken as usual.

Minimum blanking
~~~~~~~~~~~~~~~~

Inside a frame the block takes one pixel per clock. Between two frames the
engine stops for ``O`` clocks, and the blanking of the input must give those
clocks back, or the FIFO fills by ``O`` less the blanking in every frame.
With a horizontal blanking of ``h`` clocks after every line and a vertical
blanking of ``v`` line periods of ``W + h`` clocks before every start of
frame, the input never overflows when

::

  h * H + v * (W + h) >= O
  O = max(E + 67, R - 41, C)

``E`` is the number of cycles from the engine issuing an odd pixel to its
tracker sample (see Processing, issue and latency), 12 in this release.
``R`` is the largest read latency in clocks, from the handshake of a burst on
AR to its first beat on R. The first term is the wait of the next frame's
first pixel for the tracker's end-of-frame sequence, which runs its divide
when the majority test passes. The second is the first read of the next
frame, which the frame controller issues up to 59 pixels before the engine
finishes the previous frame (56 in its zone lookup and output queue, one in
its output register and two in the engine's pixel skid), less the clock that
the record spends in the engine's record skid. A deeper engine pipeline
raises ``E``, and with it ``O``, by the number of stages it adds before the
tracker sample. ``C`` is the time
for which the post-engine chain holds the first pixel of a frame while it
finishes the previous one: the shadow classifier, the morphology, and the
result and class sides of the denoise blender. Its bound, and the vertical
blanking that follows from it for each width, are given under Post-engine
chain, Denoise blender, Drain and blanking. For every frame size that bound
exceeds the other two terms, so ``C`` sets the minimum.

The statement holds for every frame size from 64x32 to 3840x2160 under these
conditions:

* Every frame is a model frame that is not cut and, other than the first
  frame after reset, does not invalidate the model. A later frame with
  ``invalidate``, a bypass frame and the first model frame after it wait for
  the pipeline to drain, and a cut frame adds the completion of its last
  output line. These frames cost more than ``O`` and are not covered. A
  bypass frame right after a cut model frame also waits until the denoise
  blender has removed the cut frame's remaining candidates, one per clock,
  which can take about as many clocks as the lines between the blender's
  result and class sides hold (about 10W with the 5x5 morphology and 6W
  with the 3x3).
* ``R`` is at most 480 clocks, the largest latency at which the fetch keeps
  up with a line of 3840 pixels without blanking at ``FETCH_OUTSTANDING`` 8.
  ``m_axi_model_arready`` may be low only while the latency stays within
  ``R``, and R beats of a burst come back to back.
* ``m_axi_model_awready``, ``m_axi_model_wready``, ``m_axi_mask_awready``
  and ``m_axi_mask_wready`` are high and every B response on either port
  arrives within 1,000 clocks of its burst's last W beat.
* ``m_axis_video_tready`` is high.

64x32 frames at ``h`` = 3 and ``v`` = 0 fall behind the input and overflow
it, because the blender forms the previous frame's last two lines before it
takes the next frame's first result.

Short frames without blanking after a frame of ``W`` pixels per line cost more
than ``O``. A frame starts only while fewer than four frames wait for
FRAME_DONE, so the fourth frame after that frame waits for its FRAME_DONE.
That is raised after the morphology has released the frame's last five lines
of classes and the blender has sent its last two lines, about 7W clocks after
its last pixel (13,862 clocks at 1920x32 with the 3x3 morphology, seen at the
top in a simulation of the case ``top_gate_blender_runs`` under ``make
test-top``). Without horizontal blanking the FIFO does not drain inside a
frame, so a pause shorter than that before the fourth frame leaves beats in
the FIFO that are carried into the later frames and add up until the FIFO
overflows. The pause of 12,000 clocks after four cut frames in that case
leaves about 1,950 beats each time, and the FIFO overflows while the frame
after the third run of cut frames waits.

Lines and frames
~~~~~~~~~~~~~~~~

The controller reads one beat at a time from the FIFO. A frame is open from
its start until it is complete or cut. It is complete once pixel
``(W-1, H-1)`` has been produced. Beats are handled as follows:

* A beat with ``tuser`` always starts a new frame and is its pixel
  ``(0, 0)``, whatever the controller was doing. When a frame is open, that
  frame is cut first.
* After reset, beats without ``tuser`` are dropped until the first beat with
  ``tuser``.
* In a line, a beat without ``tuser`` is the line's next pixel ``x``.
* A beat with ``tlast`` at ``x < W-1`` ends a short line. The controller
  produces the pixels ``x+1`` to ``W-1`` of the line as padding right after
  it, before it reads the next beat.
* Pixel ``x = W-1`` ends the line whether or not its beat has ``tlast``. When
  it has no ``tlast`` the line is long, and the beats that follow are dropped
  up to and including the next beat with ``tlast``, or until a beat with
  ``tuser``.
* After the last line of a frame, beats without ``tuser`` are dropped until
  the next beat with ``tuser``.

Every produced pixel carries end of line at ``x = W-1`` and end of frame at
``(W-1, H-1)``. Padding pixels have luma ``VOID_LUMA`` (64) and chroma
``VOID_CHROMA`` (512).

A beat with ``tuser`` that arrives while a frame is open cuts that frame
right after its last produced pixel, without padding. The rest of the open
line and the remaining lines of the cut frame are never produced, and a cut
marker follows its last pixel. Padding of a short line is produced before the
next beat is read, so a short line followed by a start of frame gives a cut
at a line boundary. The records that a cut frame did not reach keep their
contents, and the line initialization map decides whether they are
initialized later.

A start of frame that waits in the HDR merge for its partner
(`Staggered HDR merge`_, Pairs and timing) cuts the open frame in the same
way once every beat sent before it has been read and produced, padding
included. The beat itself starts its frame when it is read.

Events
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 62 22

   * - Event
     - Raised when
     - How often
   * - OVERFLOW
     - a transferred beat is dropped because the FIFO is full
     - per beat
   * - SHORT_LINE
     - a beat with ``tlast`` is read as pixel ``x < W-1``
     - per line
   * - LONG_LINE
     - a beat without ``tlast`` is read as pixel ``x = W-1``
     - per line
   * - EXTRA_LINE
     - the first beat without ``tuser`` is read after a frame is complete,
       not counting the dropped rest of a long last line
     - per frame
   * - CUT_FRAME
     - a beat with ``tuser`` is read, or a start of frame waits in the HDR
       merge, while a frame is open
     - per frame
   * - FRAME_START
     - a start of frame is committed
     - per frame
   * - FRAME_DONE
     - see `Frame done`_
     - per frame

Beats dropped before the first start of frame after reset raise no event. A
long last line raises LONG_LINE, and EXTRA_LINE only if a further beat
without ``tuser`` follows its ``tlast``. Short and long lines of bypass frames
are counted as well.

Start of frame
~~~~~~~~~~~~~~

When the controller reads a beat with ``tuser``, it ends the open frame, then
pulses ``fc_regs_commit`` once, and the register file copies the shadow
registers into the active copy. The controller takes the frame's snapshot
(``egb_snap_t``) from the active copy after the commit. Because the commit
waits until the previous frame's first pixel has entered the engine, the
start of a frame can sit in the FIFO for a few cycles, which the FIFO
absorbs.

A frame with ``cfg.bypass`` clear is a model frame, and one with it set is a
bypass frame. The snapshot fields other than ``cfg`` are these:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Field
     - Value
   * - ``seq``
     - 0 for the first frame after reset, then one more for every frame,
       bypass frames included, modulo 256. The frame parity is bit 0.
   * - ``invalidate``
     - set for a model frame that is the first model frame after reset,
       follows a bypass frame, has ``cfg.model_reset`` set, or differs from
       the snapshot of the last model frame in ``cfg.width``, ``cfg.height``,
       ``cfg.model_base`` or ``cfg.color``, or in the HDR merge's mark
       (merged or passed through, see `Staggered HDR merge`_). Clear for a
       bypass frame.
   * - ``geom_change``
     - set for a model frame that is the first model frame after reset,
       follows a bypass frame, or differs from the snapshot of the last model
       frame in ``cfg.width``, ``cfg.height`` or ``cfg.model_base``. Clear
       for a bypass frame.

Zones
~~~~~

Zone ``n`` holds pixel ``(x, y)`` of a frame when ``cfg.zone[n].enable`` is
set and ``x0 <= x <= x1`` and ``y0 <= y <= y1`` with the frame's own zone
registers. The commit gives ``x0`` with bit 0 clear and ``x1`` with bit 0 set
(`Registers`_, field limits), so a zone holds both pixels of a pair or
neither, and freeze, reset and the zone counts all act on whole pairs.
Padding pixels are looked up like every other pixel. A pixel is
frozen when any zone that holds it has ``freeze`` set.

A zone reset is pending for a model frame when ``cfg.zone_reset[n]`` is set
in its snapshot, or when it was pending for the previous model frame and that
frame did not pass the zone. A model frame passes zone ``n`` when the zone is
enabled in its snapshot and the frame produces the last pixel of line
``min(y1, H-1)``. A frame cut before that pixel does not pass the zone, so
the reset stays pending into the next model frame, and so on until a frame
passes it. A reset committed with a bypass frame is pending for the next
model frame, and bypass frames never pass a zone.

A pixel is initialized (``init``) when its line's bit is set in the line
initialization map, or when a zone that holds it has a reset pending for the
frame. The map is read in the cycle in which the engine issues the pixel, so
``init`` of a pixel that waits at the engine's input can change while it
waits. Every other field of the pixel is stable once it is offered.

Line initialization map
~~~~~~~~~~~~~~~~~~~~~~~

The map has one bit per line number, for lines 0 to 2159. It changes as
follows:

* Reset sets every bit.
* The commit of a model frame with ``invalidate`` sets every bit. This takes
  effect after the last pixel of the previous frame and before the first
  pixel of the new frame.
* A line report from the writeback without error clears the line's bit, but
  only when the reporting frame is the last frame with ``invalidate`` or a
  later frame. A report from an earlier frame, such as a late response of a
  cut frame that arrives after the next frame invalidated the map, leaves the
  bit set.
* A line report with error sets the line's bit, whichever frame it came from.

The writeback reports a line of a frame when every record of that line was
written and every write response of the line has arrived. The error flag is
set when any of those responses was SLVERR or DECERR. A frame does not report
the line in which it was cut, unless a write burst that holds records of that
line failed, which reports the line with error.

A pixel of line ``y`` in model frame ``f`` sees the map after every report
from the frames before ``f`` and after the commit of ``f``. In other words,
line ``y`` is initialized in frame ``f`` unless ``f`` does not invalidate and
the last frame before ``f`` that reported line ``y``, at or after the last
frame with ``invalidate``, reported it without error.

The map does not follow the gains of the illumination tracker. The lines
that a cut frame did not complete while it applied a gain other than
``GAIN_ONE`` are initialized by the engine from the tracker's ``init_line``
(`Illumination tracker`_, Cut frames).

A line report always comes from one of the last four frames started. A frame
starts only while fewer than four frames wait for FRAME_DONE, and a model
frame is done only after its last line report. The map compares the
reporting frame's ``seq`` with that of the last frame with ``invalidate``
for 64 frames after the invalidation, and then takes every report as current,
which is safe because no report of an earlier frame can still arrive.

Full bypass
~~~~~~~~~~~

In a bypass frame the controller applies the same line and frame rules and
sends its pixels straight to the output stage. Neither AXI port is used, and
the line map, the zone resets and the tracker are left alone. A bypass frame,
and the first model frame after a run of bypass frames, wait before their
first pixel until the engine, the denoise blender and the output stage are
empty and FRAME_DONE
has been raised for every earlier frame, so that no model write is
outstanding. The first model frame after a bypass run invalidates the model.

Output stream
~~~~~~~~~~~~~

Every produced pixel, padding included, gives one output beat, in order. The
beat carries ``tuser`` on pixel ``(0, 0)`` and ``tlast`` on pixel
``x = W-1``. ``tdata`` has Y in bits 9:0 and C in bits 19:10, and bits 23:20
are zero. Padding is sent as Y = ``VOID_LUMA`` (64) and C = ``VOID_CHROMA``
(512).

In a model frame the beats are the output of the denoise blender, whose
values, cut frames and timing are given under Post-engine chain, Denoise
blender. In a bypass frame the output stage sends every pixel that is not
padding with the Y and C of its input beat unchanged. The two never share
the port, because a bypass frame starts only after every earlier frame is
done and a model frame after a bypass frame only once the output stage is
empty. The output honours ``m_axis_video_tready`` and keeps ``tvalid`` and
every other signal stable until the beat is taken. Back-pressure that lasts
long enough fills the input FIFO and then causes overflow.

When a bypass frame is cut in the middle of a line, the output stage
completes that line to ``x = W-1`` with padding, the last beat with
``tlast``, before the first beat of the next frame. A cut at a line boundary
adds nothing. A cut model frame sends the pixels that the blender combined
before the cut and completes an open line the same way. Every output line
therefore has exactly ``W`` beats, and a cut frame has fewer than ``H``
lines. The completion beats raise no SHORT_LINE.

Frame done
~~~~~~~~~~

FRAME_DONE is raised once for every frame, complete or cut, in frame order.
The controller raises it for at most one frame a cycle. When two frames are
done in the same cycle, the later one is raised in the following cycle, so
each frame gives its own pulse and DONE_COUNT (`Registers`_) counts each
exactly once.
It is raised when the last output beat of the frame has been transferred and,
for a model frame, the writeback has closed the frame with every write
response received and every mask and tile write of the frame has its
response. A bypass frame needs only its output. The last output beat
is the end of frame beat of a complete frame and the last beat, completion
included, of a cut frame. In a model frame it comes from the denoise
blender. A cut frame that sends no beat has its output done once every beat
of the earlier frames has been taken.

Completion with the input idle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When the input stops, the block finishes every frame that has ended, with
or without overflow before. A frame has ended when its pixel ``(W-1, H-1)``
has been produced or a later beat with ``tuser`` has been kept. Within
``T`` clocks of the last transferred beat, every such frame has raised
FRAME_DONE, every output beat of it has been taken, and neither AXI manager
has a transaction outstanding: every burst accepted on AR has had its last R
beat, and every burst accepted on AW has had its W beats and its B response.

::

  T = P + F * D
  D = (4k + 2) * W + R + 3000

``P`` is the number of pixels, padding included, that the controller still
produces from the beats in the FIFO when the input stops. It is at most
``W`` for each of these beats and at most ``W * H`` for each frame. ``F`` is
the number of frames that have ended but not raised FRAME_DONE, the ones
whose start is still in the FIFO included. At most four frames wait for
FRAME_DONE at once, so ``F`` is at most four more than the number of starts
of frame among the last 4,096 beats kept (transferred and not dropped).
``D`` bounds the time that one frame adds after its last pixel
with every earlier frame done: ``k`` is the morphology's kernel size (3 or
5), ``W`` the largest width of these frames and ``R`` the largest read
latency. The terms of ``D`` are the post-engine chain's drain of
``(2k + 1) * W + 496`` clocks (the shadow classifier's ``W + 32``, the
morphology's ``(2k - 2) * W + 400`` and the blender's ``2W + 64``, given
under Post-engine chain), the removal of a cut frame's candidates before a
bypass frame (about ``2k * W``), one read latency for the frame's first
record, and a constant that holds the B responses of the last model and
mask writes (2,000 clocks), the controller's and the engine's end of frame
and the writes of the last line. ``T`` holds under the memory
conditions of `Minimum blanking`_: ``R`` at most 480 clocks, R beats of a
burst back to back, ``m_axi_model_awready``, ``m_axi_model_wready``,
``m_axi_mask_awready`` and ``m_axi_mask_wready`` high, every B response on
either port within 1,000 clocks of its burst's last W beat, and
``m_axis_video_tready`` high.

A frame that is still open when the input stops, because beats of it were
dropped or the source stopped inside it, stays open and raises no FRAME_DONE
until a beat with ``tuser`` cuts it. No transaction is outstanding for it
after ``T`` either, but records, mask words, tile rows and output lines of
its last pixels can stay inside the block until it ends. Once a kept beat
with ``tuser`` has cut it, it is a frame that has ended, and ``T`` applies
again from the last beat transferred after that. A test that ends on a frame
with dropped beats therefore sends a further frame after the idle time, and
every frame before that one then raises FRAME_DONE. The further frame
follows a cut frame, which `Minimum blanking`_ does not cover, so a test that
must avoid new overflow leaves the input idle for ``T`` again after it.

Reset of the video path
~~~~~~~~~~~~~~~~~~~~~~~

Reset empties the input FIFO and the output stage, drops the frames in
flight, sets every bit of the line map, clears every pending zone reset and
restarts ``seq`` at 0. ``s_axis_video_tready`` and ``m_axis_video_tvalid``
are low while reset is asserted and until its release reaches the logic, as
described under Reset. After reset the controller drops beats until one with
``tuser`` arrives, and that frame is the first model frame after reset.
