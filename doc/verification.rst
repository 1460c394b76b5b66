Verification
============

The block is verified against one transaction-level reference model written
from the specification (the interface document and its sections). The model
and the tests come from engineers who did not read the RTL. Where the RTL and
the model disagree, the specification decides which one is fixed. Expected
values always come from the model or from an independent computation, never
from the design.

Every test is self-checking, runs on fixed seeds and exits non-zero on a
mismatch, an assertion, a missing input file or a cycle watchdog. Bound
checker modules hold each unit's concurrent assertions and are compiled into
every simulation.

Models
------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Model
     - Use
   * - fixed-point engine and tracker model (``dv/model``)
     - bit-exact records, results, tracker samples and gains, written from
       `Pixel processing` and `Illumination tracker`. The engine model stops
       on a written record that breaks the order rule of `Pixel processing`,
       section Sort. The tracker model is also built as a shared library, from
       which the tracker's stimulus scripts take their expected gains
   * - double-precision model (``dv/model``)
     - the same algorithm in real arithmetic, for mean bias, mask
       disagreement and noise figures
   * - block transaction model (``dv/top/model``)
     - frame control, length recovery, cut frames, zones, the line
       initialization map, the model memory image and the output stream,
       calling the engine and tracker models. It reports a read of a record,
       and a second write to it, while an earlier write of the record has no
       response, because the memory shows a write only from its response on.
   * - shadow reference (``dv/shadow/shadow_ref.py``)
     - a NumPy computation of the shadow classifier's window sums, ratio
       bounds and chroma test, used by the classifier's own testbench. It was
       written by the classifier's designer, so a misreading of the
       specification shared by both would pass. The block model checks the
       classifier at the top level once it is connected there.
   * - morphology reference (``dv/morph/morph_ref.py``)
     - SciPy's binary opening and closing on ``fg`` and not ``shadow``, and
       the class rule of `Mask morphology`
   * - AXI4 memory (``dv/common/axi_mem.h``)
     - per-burst latency, random ready and valid deassertion on every
       channel, SLVERR and DECERR injection, protocol checks on the manager
       side

Testbenches
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Target
     - Unit
     - Content
   * - ``test-regs``
     - register file
     - reset values and access masks taken from the register tables of the
       specification at build time, byte strobes, clamps, W1C against a
       simultaneous set, commit and hold, self-clearing commands, irq
       latency, counter saturation and clear, unmapped addresses, an access
       in the first cycle after reset, reset in mid-transfer
   * - ``test-dma``
     - fetch and writeback DMAs with the fence
     - record scoreboard (read once and written once per frame, address
       order, read data equals the last acknowledged write), straddling and
       4 KB bursts, cut frames, geometry change, read and write errors, reset
       in mid-traffic, sustained record rate under latency and backpressure
   * - ``test-engine``
     - mixture engine
     - random records and pixels against the fixed-point model, pixel by
       pixel and record by record, with tight and roomy credits
   * - ``test-tracker``, ``test-tracker-reset``, ``test-model``
     - illumination tracker
     - static, +30%, -30% and dark-walker scenes, directed and random frames
       and frames after reset, with expected gains from the fixed-point
       tracker model (``test-tracker``, ``test-tracker-reset``), and random
       frames against the same model in a C++ harness (``test-model``)
   * - ``test-shadow``
     - shadow classifier
     - random results with patches whose luma and mean sit exactly on the
       ratio limits and one LSB to either side, chroma samples near the
       limit, mono and color, shadow off, padding, widths 64, 130 and 3840,
       heights 32 and 33, cut frames followed by good frames, cuts around the
       one-line delay and a marker with no pixel, random valid and ready
       deassertion, back-to-back frames, and the drain and blanking bounds
   * - ``test-morph``
     - mask morphology
     - random masks with shadow bits and padding, 3x3 and 5x5, widths 64,
       65, 130 and 3840, cut frames and edge cases against SciPy, and the
       drain and blanking bounds
   * - ``sweep``
     - fixed-point model
     - precision sweep against the double model at alpha 1/16, 1/32, 1/256
       and 1/1024, failing on a missed target
   * - ``test-top``
     - whole block
     - the cases of ``dv/tests/cases/top_*.case`` through the C++ harness
       with random initial state, checked beat by beat and record by record
       against the block model
   * - ``test-stress``
     - whole block
     - 3840x32 strips at the 4K30 line timing with memory latency and
       backpressure, overflow and output rate figures, and the minimum
       blanking over 12 frames of 3840x32, over 8 frames with vertical
       blanking only at a 480-clock read latency, and over 300 frames of
       64x32 with vertical blanking only
   * - ``top-seeds``
     - whole block
     - every ``top_*`` case from random start seeds 1 to 24
       (``TOP_SEEDS``), four runs at a time, outside CI
   * - ``accuracy``
     - whole block
     - mean bias and mask disagreement after 300 frames against the double
       model

Top-level cases
---------------

Each case file names its scene, configuration, injected faults and the
checks that apply. The runner reads ``dv/top/KNOWN_FAILING``, where a case
that is expected to fail is listed with its reason. Such a case still runs and
its result is printed.

A case with ``max_backlog_growth`` counts the input beats inside the block
(taken at the input and not yet sent at the output) whenever an output frame
starts. The count may rise by at most that many beats over frame 1, so a
block that falls behind the input by a few clocks per frame fails long before
the FIFO overflows. At 64x32 a read latency two clocks above the minimum
blanking's limit fails it within 100 frames.

``make top-seeds`` replaces the seed of every case, the random start state of
every flop and memory and the memory and output timing draws with it. Its
last run, over 25 cases and seeds 1 to 24, passed 524 of 600 runs. Seeds 6, 9
and 16 stop every case on the register file's reset assertion, and
``top_cut_stress`` from seed 4 ends two frames 3 clocks apart (see the
README's known issues).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Purpose
   * - ``top_main_mono_64x32``, ``top_main_color_128x32``
     - main path, bit exact over many frames, output back-pressure
   * - ``top_main_shadows_64x32``
     - moving shadows in color, fast learning ending mid-run
   * - ``top_random_config``
     - a new configuration every frame, taken at the next start of frame
   * - ``top_input_errors``
     - short line, long line, missing tlast, extra lines, missing end of
       frame, tuser in mid-line, beats before the first tuser
   * - ``top_cut_stress``
     - truncated line, missing end of frame, good frame under memory stress,
       with the cut at the start, middle and end of a line
   * - ``top_cut_tlast``
     - an output line cut in mid-line ends with tlast
   * - ``top_read_error``, ``top_write_error``
     - SLVERR and DECERR on single bursts
   * - ``top_late_write_cut``
     - late write responses of a cut frame against a model reset
   * - ``top_zone_reset_cut``
     - zone reset committed with a frame that is cut before the zone ends
   * - ``top_reset_mid``
     - reset in mid-traffic and an access on every port in the first cycle
       after it
   * - ``top_registers``
     - register map seen from the block's ports
   * - ``top_first_frame_faults``
     - a short line and a cut in the first frame after reset
   * - ``top_chroma_drift``
     - Cb moves from 512 to 532 at alpha 1/1024: the stored chroma mean must
       follow the exact expectation within half, checked from the
       specification's formula beside the bit-exact comparison
   * - ``top_bypass``
     - bypass frames: output equals input, the model port is idle, and the
       first model frame after the run initializes every pair
   * - ``top_hold``, ``top_random_init``, ``top_reset_ports``
     - the hold bit, a second random start state, every port in reset
   * - ``top_random_init_seed9``
     - the main path from random start seed 9
   * - ``top_field_limits``
     - ALPHA and K2 of 0, VAR_MAX below VAR_MIN, INIT_VAR below both and a
       TRACK_CLAMP with LO above one and HI below one, brought into range by
       the commit: bit exact, and the gain stays at one through a +30% step
   * - ``top_seq_alias_128``, ``top_seq_alias_255``, ``top_seq_alias_511``
     - a bypass run of 128, 255 and 511 frames, then a model frame cut in
       line 0 with its writes answered 600 to 800 clocks late. The next model
       frame must not read before those writes are answered.
   * - ``top_cut_invalidate``
     - a frame with a model reset cut in line 1 under late write responses,
       so the next frame waits for the fence while line 0 is reported
   * - ``top_blank_min_64x32``, ``top_blank_min_3840x32``
     - the minimum blanking of the specification at a read latency that
       makes the frame overhead equal to it: 300 frames of 64x32 with the
       input held level, and 3 frames of 3840x32, without overflow and bit
       exact
   * - ``top_track_static``, ``top_track_up``, ``top_track_down``,
       ``top_track_dark_walker``, ``top_track_frozen``
     - gain exactly one on a static scene, +30% and -30% steps followed in
       one frame, no gain from a dark walker over a tenth of the frame, a
       frozen zone under a step
   * - ``top_left_object``
     - a red box (Cb 480, Cr 700) put down on a grey floor (Cr 512) at the
       reset values of the registers, foreground by luma and then by chroma,
       and background from the frame given under Absorption time
   * - ``top_chroma_box``
     - the Cr of a box steps from 512 to 560 while its luma stays, so its
       pairs are background by luma and foreground by chroma. The chroma
       means learn in every frame and the pairs return to background after
       28 frames
   * - ``top_color_switch``
     - MODE.COLOR set at the frame boundary where a mono source with neutral
       chroma turns to color. The switch invalidates the model, so no pixel
       is foreground in any frame after the first
   * - ``top_color_light_up``
     - a +30% step on patches of saturated color: the gain read after the
       step frame lies within 0x5000 to 0x5600 as in ``top_track_up``, and
       every pixel is background again in the next frame, the chroma offsets
       included

The ``mask_fg`` lines of a case bound the number of foreground pixels in a
rectangle, frame by frame. The mask is not yet on a port, so the counts come
from the block model's per-pixel results, whose records the harness compares
with the block's bit for bit. Every frame of the range must have been
processed in full, or the check fails.

Absorption time
~~~~~~~~~~~~~~~

An object put down on a converged background matches no component in its
first frame, so it replaces slot 2 with weight w_init. After the
renormalization of that frame the background component keeps

  w_b = (1 - alpha) / (1 - alpha + w_init)

From then on the object's component matches in every frame and the
background component's weight falls by the factor (1 - alpha) per frame. The
object's component is sorted behind the background component until its
w/sigma is the larger one, which with similar variances takes until the
weights cross near one half. Before that, the cumulative weight ahead of the
object is w_b (1 - alpha)^(k - 1) in frame k after the arrival, so the object
is background by luma from the first frame k for which

  w_b (1 - alpha)^(k - 1) < T

With the reset values alpha = 1/32, T = 0.7 and w_init = 0.05, w_b = 0.951
and k = 11.

A colored object is then still foreground by chroma. Both pixels of its pairs
are now background by luma, so the chroma means are updated in every frame
and the chroma distance shrinks by the factor (1 - alpha) per update. The
pair is background once q0 (1 - alpha)^(2j) <= ``chroma_thresh`` after j
updates, where q0 is the squared chroma distance at the start. The red box of
``top_left_object`` starts at q0 = 32^2 + 188^2 = 36,368, and with the
threshold at 400 it needs j = 72. The whole absorption therefore takes
11 + 72 = 83 frames. The box is put down at frame 20, and the case checks
that it is foreground from frame 20 to frame 101 and that no pixel of the
frame is foreground from frame 103 on. In frame 102 the squared distance lies
within 0.2% of the threshold, so that frame is only compared bit for bit.

The box of ``top_chroma_box`` is background by luma throughout and starts at
q0 = 48^2, so it is foreground up to frame 27 after the step and background
from frame 28 (j = 28).

Cover points
------------

The engine testbench counts its cover points and fails when one is never
reached: initialization by the line map, by a read error, by count 0 and with
padding in the pair; half pair; gain above and below one; carry gain; mono
and color pairs; fast rate; frozen and padding pixels; luma at 0 and 1023;
stable samples; a match at each rank; no match with and without replacement;
foreground by chroma; weights reaching one; a cut after an odd pixel and at a
line end; a written record that is out of order when slot 0 is read at full
precision, and one of those where the clamp of slot 0's coarse variance
decided the order.

The DMA and top-level testbenches reach their cover points through directed
cases rather than counters: bursts split at 4 KB and straddling lines (widths
66, 130 and 3840 at a base 64 bytes below a page), a final half beat, reads
held by the fence and released by closure, read and write errors, cuts at the
start, middle and end of a line, every interrupt cause, bypass frames,
padding pixels and initialized lines. Line and branch coverage of the
top-level cases is measured by ``top-coverage``.

Planned and not yet written
---------------------------

The following cases belong to units or scenes that are not yet part of the
release. They are kept here so that they are written with those units.

* A thin bright strap over a converged background under 5x5 morphology must
  stay visible in the denoised output.
* Output noise on converged background at alpha 1/32 within 1.5 dB of the
  EMA floor.
* Morphology and shadow classes at the top level against the block model.
* Zone and tile counts against the model, and the zone bank swap against an
  APB read.

Line and branch coverage is measured with Verilator on the top-level harness
(``top-coverage``). It is not yet a CI target. Formal proofs at small sizes are
described in ``doc/formal.rst`` (``make formal``).
