Illumination tracker
--------------------

The tracker measures, once per frame, how the luma of the stable background
has moved against the model, and returns a gain that the engine applies to
the model means in the next frame. Each stable pixel is placed in a histogram
of the log ratio of its luma to its slot 0 mean. A gain is applied only when
one narrow peak of that histogram holds a majority of the stable pixels and
lies outside the dead band. A lighting step therefore moves the whole model
in one frame, while a foreground object covering part of the scene or the
noise of a static scene leaves the gain at exactly one (``GAIN_ONE``,
16'h4000).

Gains are unsigned Q2.14 values of ``GAIN_W`` (16) bits throughout.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 8 14 54

   * - Port
     - Dir
     - Type
     - Description
   * - ``eng_trk_valid``
     - in
     - 1
     - one sample per pixel and one per cut marker, accepted every clock
   * - ``eng_trk_sample``
     - in
     - ``egb_track_sample_t``
     - the sample
   * - ``eng_snap``
     - in
     - ``egb_snap_t [1:0]``
     - the engine's snapshots by frame parity
   * - ``trk_eng_gain``
     - out
     - ``egb_gain_t``
     - gains for the next frame
   * - ``trk_eng_ready``
     - out
     - 1
     - the gains of the previous frame are final
   * - ``trk_regs_gain``
     - out
     - ``GAIN_W``
     - ``trk_eng_gain.gain``, for register readback

The sample carries ``sof``, ``eof``, ``cut``, ``stable``, ``parity``,
``line``, ``luma`` and ``mu0``. A sample with ``cut`` set is a cut marker and
holds no pixel, so its ``stable``, ``luma`` and ``mu0`` are ignored. On the
sample with ``sof`` set the tracker copies the configuration of
``eng_snap[parity]``, and that copy applies to every rule below until the
frame's gains are final. The fields used are ``track_en``, ``track_majority``,
``track_dead``, ``track_clamp_lo`` and ``track_clamp_hi``.

Log ratio
~~~~~~~~~

For a stable pixel both ``luma`` and ``mu0`` lie in 1 to 1022. The log of
such a value x is formed from its leading one and a 512-entry table:

* e is the position of the leading one of x (0 to 9).
* n is x shifted left by 9 - e, a 10-bit value with bit 9 set.
* i is bits 8:0 of n.
* L(x) = 1024 e + T[i], an unsigned value of 14 bits.

The table entry is T[i] = round(1024 log2(1 + i/512)) for i = 0 to 511,
rounded to the nearest integer (no entry lies within 0.0005 of a half). T[0]
is 0 and T[511] is 1023. The log is therefore given in units of 1/1024
octave. Because n/512 equals x/2^e exactly, L(x) is round(1024 log2 x) and
lies within half a unit of the exact log.

The log ratio of a sample is d = L(luma) - L(mu0), a signed value in -10239
to 10239. It lies within one unit of 1024 log2(``luma``/``mu0``), so a bin
edge of the histogram below moves by less than 1/32 of a bin.

Histogram
~~~~~~~~~

The histogram has 40 bins, each 32 units (1/32 octave) wide. The bin of a
sample is

  k = floor(d / 32) + 20

so bin k holds 32 (k - 20) <= d < 32 (k - 19). Bin 20 starts at a ratio of
exactly one and the bins together cover -640 <= d <= 639, a ratio from about
0.648 to 1.542 (0.625 octave each way). A lighting step of +30% lands near
d = 388 (bin 32) and one of -30% near d = -527 (bin 3).

Every stable sample that is not a cut marker increments the stable total N.
When its k lies in 0 to 39 it also adds to bin k:

* the bin's count C[k] increments by one,
* its luma sum Y[k] adds ``luma``,
* its mean sum M[k] adds ``mu0``.

A stable sample whose k lies outside 0 to 39 is counted in N only. Samples
without ``stable`` change nothing.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Largest value at 3840x2160
   * - N, C[k]
     - 23 bits
     - 8,294,400
   * - Y[k], M[k]
     - 33 bits
     - 8,476,876,800

None of them saturates or wraps at any supported frame size.

Fullest bin
~~~~~~~~~~~

The fullest bin f is tracked while the counts grow. A sample that raises the
count of its bin above the largest count so far makes that bin the fullest.
On equal counts the bin that reached the count first stays the fullest. The
bins are empty at the start of every frame, and f is 20 until the first
sample lands in a bin.

Frame end
~~~~~~~~~

A frame ends on its sample with ``eof`` set (a complete frame) or with its cut
marker (a cut frame). The eof sample is a pixel and is counted before the
frame ends. The three bins are f - 1, f and f + 1, leaving out an index below
0 or above 39. Their sums are

  S = sum of C, Ysum = sum of Y, Msum = sum of M

over those bins. The new gain G is found as follows, in this order.

#. With ``track_en`` clear, G is ``GAIN_ONE``.
#. Majority test. Unless S > 0 and 256 S >= ``track_majority`` x N, compared
   as exact integers, G is ``GAIN_ONE``.
#. Ratio. Q = min(65535, round(Ysum x 16384 / Msum)), with the quotient
   rounded half to even.
#. Dead band. When \|Q - 16384\| <= ``track_dead``, compared as exact
   integers, G is ``GAIN_ONE``.
#. Clamp. Otherwise G = min(max(Q, ``track_clamp_lo``), ``track_clamp_hi``).
   With ``track_clamp_lo`` above ``track_clamp_hi`` the result is
   ``track_clamp_hi``.

Msum is at least 1 whenever S > 0, because a stable ``mu0`` is at least 1.
The divider is a restoring shift-subtract divider of Ysum shifted left by 14
over Msum, one quotient bit per clock. It leaves the floor quotient q and the
remainder r, and rounds by adding one to q when 2r > Msum, or when 2r = Msum
and q is odd.

The gains of a cut frame are formed from the pixels it delivered, by the same
rules. The majority test and the ratio are shares of the stable pixels seen,
so they hold for part of a frame as well as for a whole one, and a lighting
step is still followed in one frame when the input is disturbed. A frame cut
after a few lines decides on a sample of the top of the scene only.

Cut frames
~~~~~~~~~~

Every gain is relative to the model as the measured frame read it. The
gains a frame uses have three fields:

* ``gain``, the gain P applied to the records the frame reads,
* ``init_line`` I, from which every line is initialized,
* ``fresh_line`` F, from which the lines below I were initialized by the
  previous frame and take a gain of exactly one.

The engine initializes every pair on a line at or beyond I
(`Pixel processing`_, Initialization), whatever the line initialization map
holds. A pair on a line at or beyond F and below I is rescaled by
``GAIN_ONE``, and every other pair by P. A record initialized in a frame
holds that frame's lighting, so the gain measured in the same frame must not
be applied to it again.

A complete frame rescales or initializes every record it writes, so after it
the new gains are

* ``gain`` = G,
* ``init_line`` = 4095, beyond every line,
* ``fresh_line`` = I.

A cut frame leaves the records of the lines it did not complete without its
gain. Those records are not rescaled later. When the gain that the cut frame
applied was not ``GAIN_ONE``, its unfinished lines are initialized instead in
the next frame, and in every frame after it until a frame completes them.

A cut marker carries in ``line`` the first line that the frame did not
complete: the line of the last pixel issued, or the next line when that
pixel ended its line, or 0 when the frame was cut before its first pixel.
With c this value, the new gains are

* ``gain`` = G,
* ``init_line`` = c when P is not ``GAIN_ONE``,
* ``init_line`` = max(c, I) when P is ``GAIN_ONE``,
* ``fresh_line`` = I.

A line that the cut frame reached in part is at c, so it is initialized in
full, including the pairs before the cut that already hold P. With P equal to
``GAIN_ONE`` the lines from c up to I missed only a gain of one and keep
their records, while the lines at or beyond I still wait for their
initialization. Lines below c were completed by the cut frame, either
rescaled or initialized. The lines that the cut frame initialized lie from
I up to c, below the new ``init_line``, and take ``GAIN_ONE`` in the next
frame. A line from F up to I that the cut frame did not reach is
initialized in the next frame when P is not ``GAIN_ONE``. When P is
``GAIN_ONE``, such a line holds the lighting that G was measured against, so
it takes G like any line below the new ``fresh_line``. The rules are applied
with ``track_en`` clear as well.

After any sequence of complete and cut frames, a record that the engine reads
on a line below ``init_line`` has been rescaled by every gain that the engine
measured since the frame that wrote it, unless its line is initialized
anyway. This holds for the lines that ``init_line`` initializes. A record
initialized for another reason (the line initialization map, a read error or
a count of 0) in a frame whose measured gain is not one is rescaled by that
gain in the next frame, as any other record of its line.

Handshake and timing
~~~~~~~~~~~~~~~~~~~~

``trk_eng_ready`` goes low in the cycle after a sample with ``eof`` or
``cut`` is accepted, and returns high when the new gains are on
``trk_eng_gain`` and the histogram is empty again, about 70 clocks later.
``trk_eng_gain`` and ``trk_regs_gain`` take their new values in the cycle in
which ``trk_eng_ready`` rises, and hold them while it stays high. The engine issues the first pixel of a frame only when
``trk_eng_ready`` is high and no eof or cut sample of the previous frame is
still on its way to the tracker, so the gains a frame uses never depend on
timing. Samples are accepted on every clock, including back-to-back samples
of one bin.

Reset
~~~~~

After reset ``trk_eng_ready`` is high, ``gain`` is ``GAIN_ONE``,
``init_line`` and ``fresh_line`` are 4095 and the histogram is empty.
