Pixel processing
----------------

Every pixel of a model frame is classified against its three-component
mixture and the mixture is updated, in raster order, one pixel per clock. The
pixels of a pair (x = 2k and 2k + 1 of one line) share one 256-bit record
(``egb_record_t``), one chroma background and one sample count, and are always
processed together. This section defines the result of that processing
exactly, as integer arithmetic on the fields of the record, the pixel and the
frame snapshot. A transaction model written from it must match the engine bit
for bit on records, results and tracker samples.

Configuration fields are those of ``egb_cfg_t`` in the snapshot of the frame
that the pixel belongs to, written ``cfg.alpha`` and so on. Weights are
unsigned 16-bit integers in which one is ``WEIGHT_ONE`` (0xFFFF).

Notation
~~~~~~~~

All quantities are integers. A value in format Qm.f is an integer that stands
for itself divided by 2\ :sup:`f`. Products and sums are exact. Right shifts
of signed values are arithmetic (floor).

``rne(v, s)`` narrows v by s bits with round half to even. For s = 0 it is v.
For s > 0, let q = floor(v / 2\ :sup:`s`) and r = v - q * 2\ :sup:`s` (so
0 <= r < 2\ :sup:`s`). The result is q + 1 when r > 2\ :sup:`s-1`, or when
r = 2\ :sup:`s-1` and q is odd. Otherwise it is q. This holds for negative v as
well.

``clamp(v, lo, hi)`` is max(min(v, hi), lo), so the floor wins when lo > hi.

``msb(v)`` is the position of the leading one of a positive integer v
(floor(log2 v)).

Record layout
~~~~~~~~~~~~~

A record holds pixel 0 (even x) in its low half. Bits are numbered within the
256-bit little-endian record.

.. list-table::
   :header-rows: 1
   :widths: 20 14 14 52

   * - Field
     - Bits
     - Format
     - Contents
   * - ``pix0.w0``
     - 15:0
     - Q0.16
     - weight of slot 0, pixel 0
   * - ``pix0.w1``
     - 31:16
     - Q0.16
     - weight of slot 1, pixel 0
   * - ``pix0.mu0``
     - 49:32
     - Q10.8
     - luma mean of slot 0, pixel 0
   * - ``pix0.var0``
     - 64:50
     - Q10.5
     - luma variance of slot 0, pixel 0
   * - ``pix0.mu1``
     - 76:65
     - Q10.2
     - luma mean of slot 1, pixel 0
   * - ``pix0.var1``
     - 86:77
     - Q10.0
     - luma variance of slot 1, pixel 0
   * - ``pix0.mu2``
     - 98:87
     - Q10.2
     - luma mean of slot 2, pixel 0
   * - ``pix0.var2``
     - 108:99
     - Q10.0
     - luma variance of slot 2, pixel 0
   * - ``pix1``
     - 217:109
     - as ``pix0``
     - pixel 1 (odd x), fields at the same offsets plus 109
   * - ``cb``
     - 231:218
     - Q10.4
     - chroma background mean, Cb
   * - ``cr``
     - 245:232
     - Q10.4
     - chroma background mean, Cr
   * - ``count``
     - 251:246
     - integer
     - sample count n, 0 to 63
   * - ``reserved``
     - 255:252
     -
     - written as zero, ignored on read

The weight of slot 2 is not stored. It is w2 = 0xFFFF - w0 - w1, taken as 0
if w0 + w1 exceeds 0xFFFF. A component is live when its weight is nonzero.

Frame constants
~~~~~~~~~~~~~~~

The following are derived once per frame from the snapshot.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Name
     - Value
   * - vfloor
     - max(``cfg.var_min``, 1), Q10.5
   * - vceil
     - ``cfg.var_max``, Q10.5
   * - vinit
     - clamp(``cfg.init_var``, vfloor, vceil), Q10.5
   * - winit
     - max(``cfg.init_weight``, 1)
   * - vfloor2
     - min((vfloor + 31) >> 5, 1023), Q10.0, the floor of slots 1 and 2
   * - vceil2
     - vceil >> 5, Q10.0, the ceiling of slots 1 and 2

Gain
~~~~

The tracker's gains (``egb_gain_t``) are taken when the first pixel of a
frame is processed and hold for the whole frame. A pair on a line at or
beyond ``init_line`` is initialized (see Initialization). A pair on a line at
or beyond ``fresh_line`` and below ``init_line`` uses g = ``GAIN_ONE``, and
every other pair uses g = ``gain``, unsigned Q2.14.

Unpacking and rescale
~~~~~~~~~~~~~~~~~~~~~

Each pixel's three components are brought to a working format, mean M_i in
Q10.8 (18 bits) and variance V_i in Q10.5 (15 bits), for slots i = 0, 1, 2:

* M_0 = ``mu0``, V_0 = ``var0``
* M_i = ``mu``\ :sub:`i` << 6 and V_i = ``var``\ :sub:`i` << 5 for i = 1, 2

The weights W_0 = ``w0``, W_1 = ``w1`` and W_2 = w2 are not rescaled.

Every mean is then rescaled by the gain: M_i = min(rne(M_i * g, 14),
2\ :sup:`18` - 1). The chroma means are rescaled about the zero of chroma.
With o = ``cb`` - 8192 (signed), the working mean is CB = clamp(8192 +
rne(o * g, 14), 0, 16383), and CR likewise from ``cr``. When g is
``GAIN_ONE`` the rescale leaves every value unchanged, and the engine skips
it. All later steps use these rescaled values, including the classification.

Match
~~~~~

Let x be the pixel's luma (10 bits) and X = x << 8 in Q10.8. For each slot i:

* d_i = X - M_i, signed, Q10.8
* e_i = d_i * d_i, unsigned, Q20.16
* t_i = ``cfg.k2`` * V_i, unsigned, Q14.9
* the slot matches when it is live and e_i <= t_i << 7

The matched slot m is the lowest-numbered slot that matches. The pixel is
matched when any slot matches. Ties between slots are thereby resolved in
stored order.

Background decision
~~~~~~~~~~~~~~~~~~~

The luma decision uses the rescaled record before any update. The cumulative
weight ahead of slot m is C_0 = 0, C_1 = W_0 and C_2 = W_0 + W_1. The pixel is
background by luma when it is matched and C_m < ``cfg.bg_thresh``.

For chroma, let Sb be the chroma sample of the pair's even pixel (Cb) and Sr
that of its odd pixel (Cr). With db = (Sb << 4) - CB and dr = (Sr << 4) - CR
(signed, Q10.4), the pair's chroma distance is q = db * db + dr * dr (Q20.8).
The pair is foreground by chroma when ``cfg.color`` is set, neither pixel of
the pair is padding, and q > ``cfg.chroma_thresh`` << 8.

A pixel is foreground (``fg``) when it is not padding, its pair is not being
initialized, and it is either not background by luma or its pair is
foreground by chroma.

Learning rate
~~~~~~~~~~~~~

The pair's count n is at least 1 for a record that is updated. The fast
table has 64 entries of 16 bits: F[0] = 0xFFFF and F[n] =
rne(2\ :sup:`16` / (n + 1)) for n = 1 to 63, rounded as an exact rational
(F[1] = 32768, F[2] = 21845). The learning rate is

* a = max(``cfg.alpha``, F[n]) when n < ``cfg.fast_count``
* a = ``cfg.alpha`` otherwise

A pixel learns when its pair is not being initialized and the pixel is neither
padding nor frozen (``freeze``). For a pixel that does not learn, a = 0 in
every step below and no slot is replaced, so its record passes through the
same steps unchanged apart from the rescale and the variance clamp.

Weight update
~~~~~~~~~~~~~

For each slot i the target is T_i = 0xFFFF when the pixel is matched and
i = m, and 0 otherwise. The updated weight is

  W'_i = W_i + rne(a * (T_i - W_i), 16)

The product is a signed 33-bit value, and W'_i stays within 0 to 0xFFFF.

Mean and variance update
~~~~~~~~~~~~~~~~~~~~~~~~

Only slot m of a matched pixel is updated. Its rate rho = a / W'_m is formed
from the reciprocal table and one multiply.

The reciprocal table has 256 entries of 16 bits, R[j] = rne(2\ :sup:`25` /
(513 + 2j)) rounded as an exact rational, which is 2\ :sup:`16` divided by the
midpoint of the interval [1 + j/256, 1 + (j + 1)/256). For a positive integer
v with p = msb(v), the index is the eight bits that follow the leading one,
j = floor(v * 2\ :sup:`8-p`) - 256 (zeros are shifted in when p < 8), and
1/v is approximated by R[j] * 2\ :sup:`-(16+p)`.

With p = msb(W'_m), j its index and P = a * R[j] (32 bits), the rate in Q1.20
is

* rho = P << (4 - p) when p <= 4
* rho = rne(P, p - 4) when p > 4
* then rho = min(rho, 2\ :sup:`20`)

With d = d_m and e = e_m from the match step:

* M'_m = clamp(M_m + rne(rho * d, 20), 0, 2\ :sup:`18` - 1)
* s = rne(e, 11), Q20.5
* V'_m = V_m + rne(rho * (s - V_m), 20)

Every other slot keeps M'_i = M_i and V'_i = V_i.

Replacement
~~~~~~~~~~~

When a learning pixel matched no slot, slot 2 is replaced after the weight
update: W'_2 = winit, M'_2 = X and V'_2 = vinit.

Variance clamp
~~~~~~~~~~~~~~

Every slot's variance is then clamped, V'_i = clamp(V'_i, vfloor, vceil).

Renormalization
~~~~~~~~~~~~~~~

Let S = W'_0 + W'_1 + W'_2 (at least 1) and D = 0xFFFF - S, signed. With
p = msb(S) and j its index in the reciprocal table, each of slots 0 and 1
gets

  W''_i = clamp(W'_i + rne(W'_i * D * R[j], 16 + p), 0, 0xFFFF)

then W''_1 = min(W''_1, 0xFFFF - W''_0) and W''_2 = 0xFFFF - W''_0 - W''_1.
The correction is exactly zero when the weights already sum to one, which
keeps the table's error out of a record in steady state.

Sort
~~~~

The three slots are ordered by w/sigma, largest first, without a divide, on
the values that a written record holds. Weights are stored exactly, so the
only difference is the variance, which slots 1 and 2 keep as an integer. Each
slot's sort variance is therefore its coarse variance

  U_i = clamp(rne(V'_i, 5), vfloor2, vceil2), Q10.0

which is what slot 1 or 2 would store for it. For slots a < b in their
present order, b goes ahead of a when

* W''_a = 0 and W''_b > 0, or
* both weights are nonzero and W''_b\ :sup:`2` * U_a > W''_a\ :sup:`2` * U_b

and otherwise a stays ahead of b. Equal keys therefore keep the stored order,
and components of zero weight go last. The rank of a slot is the number of
slots that go ahead of it, and the slot of rank r is stored in slot r.

A written record is then in order exactly when slot 0's variance is read at
the precision of the other two slots. With u0 = clamp(rne(``var0``, 5),
vfloor2, vceil2), u1 = ``var1`` and u2 = ``var2``, and the weights w0, w1 and
the implied w2, every pair of adjacent slots r and r + 1 meets one of

* w_(r+1) = 0
* w_r > 0 and w_(r+1)\ :sup:`2` * u_r <= w_r\ :sup:`2` * u_(r+1)

Slot 0's full Q10.5 variance cannot be kept in order in every case. Two
components of equal weight with variances 10.40 and 10.31 are out of order
whichever of them goes to slot 0, because the other one is demoted and rounds
to 10.

Packing
~~~~~~~

The component of rank r is written with its W'', M' and V':

* rank 0: ``w0`` = W'', ``mu0`` = M', ``var0`` = V'
* rank 1: ``w1`` = W'', ``mu1`` = min(rne(M', 6), 4095),
  ``var1`` = clamp(rne(V', 5), vfloor2, vceil2)
* rank 2: ``mu2`` and ``var2`` as for rank 1, its weight is implied

A component that moves up to slot 0 is widened with zeros when it is next
unpacked.

Chroma update
~~~~~~~~~~~~~

The chroma means are updated when ``cfg.color`` is set, the pair is not being
initialized, both pixels learn and both are background by luma. Chroma never
gates its own update. The rate is the pair's a. Because an update at a slow
rate is often below half an LSB of Q10.4, it is rounded with a dither instead
of to nearest, so its expected value is exact:

* K = ((x >> 1) << 20) + (``line`` << 8) + ``seq``, 31 bits, from the even
  pixel's x and line and the snapshot's ``seq``
* h = ((K * 0x9E3779B1) mod 2\ :sup:`32`) >> 16, 16 bits
* CB' = clamp(CB + ((a * db + h) >> 16), 0, 16383)
* CR' = clamp(CR + ((a * dr + h) >> 16), 0, 16383)

Otherwise CB' = CB and CR' = CR. Both channels use the same h.

Sample count
~~~~~~~~~~~~

The pair's count becomes min(n + 1, 63) when at least one of its pixels
learns, and stays n otherwise.

Initialization
~~~~~~~~~~~~~~

A pair is initialized instead of updated when either of its pixels has
``init`` set, its line is at or beyond the ``init_line`` of the frame's
gains, its record came with ``err`` set, or its record's count is 0.
The stored record is then ignored. Each pixel that is not padding gets
``w0`` = 0xFFFF, ``w1`` = 0, ``mu0`` = x << 8 and ``var0`` = vinit, with
``mu1``, ``var1``, ``mu2`` and ``var2`` zero. The chroma means are ``cb`` =
Sb << 4 and ``cr`` = Sr << 4, and the count is 1.

A padding pixel of an initialized pair has no sample. It gets the same record
from its own luma and chroma, which are ``VOID_LUMA`` (64) and
``VOID_CHROMA`` (512), and the pair's count is written as 0, so the record is
legal and the next frame initializes the pair again.

Every pair whose record came with ``err`` set raises one ``read_error`` event,
whether or not it was initialized for another reason as well.

Padding and frozen pixels
~~~~~~~~~~~~~~~~~~~~~~~~~

A padding pixel (``pad``) and a frozen pixel (``freeze``) of a pair that is
not initialized are classified like any other and do not learn, so their
record is written back rescaled and clamped but otherwise unchanged. A padding
pixel is always background. Initialization takes precedence over freezing.

Cut marker and half pair
~~~~~~~~~~~~~~~~~~~~~~~~

A cut marker that follows an even pixel completes that pair with its odd
pixel treated as padding, with luma ``VOID_LUMA`` and chroma ``VOID_CHROMA``.
The pair's record is written as usual, but no result or tracker sample is
produced for the missing pixel. The cut marker itself then produces one cut
record for the writeback, one result with ``cut`` set and ``x`` equal to
``cfg.width``, and one tracker sample with ``cut`` set. In these ``line`` is
the first line that the frame did not complete, which is the line of the last
pixel issued, or the next line when that pixel had ``eol`` set, or 0 when no
pixel of the frame was issued. The engine forms it itself and ignores the
marker's own ``line``. The ``parity``,
``sof``, ``eol`` and ``eof`` fields come from the marker, and every other
field is zero.

Results
~~~~~~~

Each pixel produces one ``egb_result_t`` in issue order. Means are taken from
the rescaled record before the update, and are narrowed to Q10.2 by rne.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - ``cut``, ``sof``, ``eol``, ``eof``, ``pad``, ``parity``,
       ``zone_hit``, ``x``, ``line``, ``luma``, ``chroma``
     - copied from the pixel
   * - ``fg``
     - as defined under Background decision
   * - ``matched``
     - the pixel matched a slot
   * - ``match_rank``
     - m, or 0 when not matched
   * - ``mu_rank0``
     - rne(M_0, 6), saturated to 4095
   * - ``near_rank0``
     - 1 when the pixel is not padding and e_0 <= (25 * V_0) << 11, that is
       (X - M_0)\ :sup:`2` <= 25 * V_0 in the formats of Match, so the pixel
       lies within five standard deviations of slot 0 whether or not slot 0
       is live
   * - ``mu_match``
     - rne(M_m, 6), saturated to 4095, or ``mu_rank0`` when not matched
   * - ``cmu_cb``, ``cmu_cr``
     - rne(CB, 2) and rne(CR, 2), saturated to 4095
   * - ``confidence``
     - min(rne(W_m, 8), 255), or 0 when not matched

For a pixel of an initialized pair the values come from the initialized
record: ``fg`` is 0, ``matched`` and ``near_rank0`` are 1 (0 for padding),
``match_rank`` is 0, ``mu_match`` and ``mu_rank0`` are x << 2, ``cmu_cb`` and
``cmu_cr`` are Sb << 2 and Sr << 2, and ``confidence`` is 255 (0 for padding).

Tracker sample
~~~~~~~~~~~~~~

Each pixel also produces one ``egb_track_sample_t`` with ``sof``, ``eof``,
``parity`` and ``line`` of the pixel, ``luma`` = x and ``mu0`` =
min(rne(M_0, 8), 1023), the slot 0 mean after the rescale and before the
update. ``stable`` is set when the pixel is neither padding nor frozen, its
pair is not initialized, W_0 >= ``cfg.bg_thresh``, and neither ``luma`` nor
``mu0`` is 0 or 1023. For a pixel of an initialized pair ``mu0`` is x.

Writeback record
~~~~~~~~~~~~~~~~

Each pair produces one ``egb_wb_rec_t`` after its odd pixel. ``sof`` and
``line`` come from the even pixel, ``eol`` and ``eof`` from the odd pixel (0
for a half pair), and ``parity`` from the pair.

Issue and latency
~~~~~~~~~~~~~~~~~

The engine takes pixels from the frame controller and records from the fetch
into two-entry skid buffers, whenever they have room, and issues from their
heads. A beat or record taken in one clock can be issued in the next. No
credit is spent when a beat or record enters a skid. The engine issues an even pixel together with its
record, one writeback credit and two output credits. The pair enters the
pipeline when its odd pixel or a cut marker reaches the head of the pixel
skid, the even pixel first and the odd pixel on the next cycle, so the pair's
pixels always meet in the pipeline. A half pair hands its unused output
credit back. A cut marker takes one credit of each kind. A pixel with ``sof``
set is issued only while ``trk_eng_ready`` is high, no beat of its parity is
in the pipeline and every tracker sample of the previous frame has left the
engine.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Output
     - Cycles after the odd pixel is issued
   * - result and tracker sample of the even pixel
     - 11
   * - result and tracker sample of the odd pixel
     - 12
   * - record of the pair
     - 30

A cut marker's result and sample follow 11 cycles after it is issued, and its
record 29 cycles after. A half pair enters the pipeline when its cut marker
first reaches the head of the pixel skid, whether or not the marker is issued
then, so its result and sample follow 11 cycles and its record 30 cycles after
that. At one pixel per clock, with every credit returned in the cycle its
output leaves, a pair holds its output credits for about 13 cycles and its
writeback credit for about 31, so the engine holds about 13 output credits
and 16 writeback credits, and the defaults (``OUT_CREDITS`` = 64,
``WB_CREDITS`` = 64) leave the rest to the consumers' own return latency.
