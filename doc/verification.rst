Verification
============

The block is verified against one transaction-level reference model written
from the specification (the interface document and its sections). The model
and the tests come from engineers who did not read the RTL. Where the RTL and
the model disagree, the specification decides which one is fixed. Expected
values always come from the model or from an independent computation, never
from the design.

Every test is self-checking, runs on fixed seeds and exits non-zero on a
mismatch, an assertion, a missing input file or a cycle watchdog. The
top-level testbench also fails when no output beat has been taken for
200,000 clocks with ``m_axis_video_tready`` high while the model still
expects beats (case key ``progress_clocks``, 0 turns it off). Bound
checker modules hold each unit's concurrent assertions and are compiled into
every simulation except that of ``test-stats-gate`` (see its entry below).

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
       section Sort. After a cut frame the tracker model gives the init line
       of `Illumination tracker`, section Cut frames, and the engine model
       initializes every pair at or beyond it. The tracker model computes its
       log table of 512 entries from the definition in section Log ratio
   * - tracker stimulus library (``dv/tracker``)
     - the fixed-point tracker model above, built as a shared library, from
       which the tracker's stimulus scripts take their expected gains and
       init lines
   * - double-precision model (``dv/model``)
     - the same algorithm in real arithmetic, for mean bias, mask
       disagreement and noise figures. Its results also carry the matched
       weight, ``near_rank0`` and the chroma means, which feed the blend in
       real arithmetic of the denoise blender model
   * - block transaction model (``dv/top/model``)
     - frame control, length recovery, cut frames, zones, the line
       initialization map, the model memory image and the output stream,
       calling the engine and tracker models. Its register model commits
       zone X0 with bit 0 clear and X1 with bit 0 set, and reads return the
       corners as written. The output of a model frame is
       the denoise blender model's video on the engine model's results and
       the mask model's clean classes, and a bypass frame sends its input
       pixels. It reports a read of a record, and a second write to it,
       while an earlier write of the record has no response, because the
       memory shows a write only from its response on.
   * - shadow classifier model (``dv/top/model/egb_shadow_model.cpp``)
     - the classes of one frame from its engine results and settings, written
       from `Shadow classifier` by an engineer who read neither the RTL nor
       the shadow reference: window sums, ratio products, chroma test,
       padding, mono, shadow off and the pixels sent before a cut marker. It
       gives the expected classes of ``test-shadow-model`` and is part of the
       block model, for the top-level check once the classifier is connected
   * - shadow reference (``dv/shadow/shadow_ref.py``)
     - a NumPy computation of the same rules, written by the classifier's
       designer, which gives the expected classes of ``test-shadow``. It
       agrees with the shadow classifier model on every pixel of the
       reference's own sets
   * - denoise blender model (``dv/top/model/egb_denoise_model.cpp``)
     - the output video of one frame from its engine results, ``near_rank0``
       flags, clean classes and settings, written from `Denoise blender` by
       an engineer who read neither the RTL nor the blender designer's own
       computation: trust and target by ``near_rank0`` and ``matched``,
       background candidate with its clamp, 5x5 sigma filter with its
       tables, feather count, padding, mono, strength 0 to 15, the pairs
       combined before a class marker and the completion of an open line. It
       stops on a filtered value outside the values that took part. Beside
       it, the same blend without rounding on the double-precision model's
       results, and ``near_rank0`` from a fetched record and gain, which
       ``noise-model`` and ``strap-model`` compare on every pixel with the
       engine model's result. It gives the expected video and the number
       of beats of every frame of ``test-denoise``
   * - morphology reference (``dv/morph/morph_ref.py``)
     - SciPy's binary opening and closing on ``fg`` and not ``shadow``, and
       the class rule of `Mask morphology`
   * - mask model (``dv/top/model/egb_mask_model.cpp``)
     - the shadow classifier on the engine model's results, the opening and
       closing of ``fg`` and not ``shadow`` with a square of 3 or 5 (erosion
       and dilation with the area outside the frame at 0), the class rule,
       the mask words, tile rows and bursts of a complete frame or of any
       prefix of a cut frame, and the zone counts, written from `Shadow
       classifier`, `Mask morphology` and `Mask and statistics traffic`
   * - SciPy morphology (``dv/top/mask_scipy.py``)
     - ``scipy.ndimage.binary_opening`` then ``binary_closing`` with
       ``np.ones((k, k))`` and ``border_value=0`` on the morphology input of
       each complete frame, and the class rule, compared with the mask the
       block wrote, independent of the mask model's own morphology. The
       input's shadow bits come from the mask model.
   * - AXI4 memory (``dv/common/axi_mem.h``)
     - per-burst latency, random ready and valid deassertion on every
       channel, SLVERR and DECERR injection, protocol checks on the manager
       side, used with 64-byte beats on the model port and 16-byte beats on
       the mask port (``dv/top/mask_port.h``)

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
     - static, +30%, -30% and dark-walker scenes, directed and random frames,
       runs of cut frames at different lines, and frames after reset, with
       the gain and init line read after every frame and compared with the
       fixed-point tracker model through its stimulus library
       (``test-tracker``, ``test-tracker-reset``), and
       random frames against the fixed-point model in a C++ harness
       (``test-model``), which fails unless each seed reaches a gain other
       than one, an init line, and a cut under a gain of one that keeps the
       line of an earlier cut
   * - ``test-shadow``
     - shadow classifier
     - random results with patches whose luma and mean sit exactly on the
       ratio limits and one LSB to either side, chroma samples near the
       limit, mono and color, shadow off, padding, widths 64, 130 and 3840,
       heights 32 and 33, cut frames followed by good frames, cuts around the
       one-line delay and a marker with no pixel, random valid and ready
       deassertion, back-to-back frames, and the drain and blanking bounds
   * - ``test-shadow-model``
     - shadow classifier
     - the testbench of ``test-shadow`` with expected classes from the shadow
       classifier model: random scenes with shadow patches, initialized
       pairs, short lines and lone padding pixels, widths 64, 65, 130 and
       3840, heights 32 and 33 and a 64x2160 run, runs of cut frames with cuts at 0, 1, W,
       W + 1, W + 2 and in the last line, the drain and blanking bounds,
       and a set with a window or chroma sample of each edge and inner
       position put exactly on ``shadow_lo``, ``shadow_hi`` or the chroma
       limit and one LSB to either side (limits 0 and 255, lo equal to and
       above hi, mono, shadow off). The sets of ``test-shadow`` run again
       with the model's classes, and the generator fails when a boundary
       kind has no pixel
   * - ``test-morph``
     - mask morphology
     - random masks with shadow bits and padding, 3x3 and 5x5, widths 64,
       65, 130 and 3840, cut frames and edge cases against SciPy, and the
       drain and blanking bounds
   * - ``test-denoise``
     - denoise blender
     - expected video and beat counts from the denoise blender model on two
       kinds of stimulus. The stimulus script (``dv/denoise/denoise_stim.py``)
       draws random results and clean classes with padding, straps,
       foreground and shadow blobs, pixels near the rank-0 mean that matched
       slot 1 or 2 with a mean of their own, widths 64, 130 and 3840, heights
       32 and 33, strength 0, 7 and 15, mono and color, cut frames whose
       output ends at the start, middle and end of a line or before the first
       pixel, and runs of cut frames back to back whose results stop before
       the first candidate and that have no class. The model's own generator
       draws random results and classes at widths 64, 66, 130 and 3840,
       heights 32 and 33, padding, initialized pairs, confidence 127 and 128,
       targets 0 and 4095, pixels within five deviations of slot 0 that
       matched nothing or matched another mean with confidence below 128,
       matched pixels outside them, 51 cut frames (marker before the first
       pixel, classes one short of and just enough for a pair, the latest cut
       allowed, the class marker on a line end and one pixel to either side
       of it), and a set with every strength whose luma and chroma steps are
       exactly TH and TH + 1, which fails when a kind of pixel or a feather
       count has none. The model's program fails on any set when a pixel
       misses an output that the specification states outright (strength 0,
       mono chroma, a trusted background pixel at strength 15 with q = 12).
       The runs drive random valid and ready on both inputs and on the port,
       hold classes back only by the results they depend on, and check
       back-to-back frames, one ``denoise_fc_eof`` per frame, in every clock
       that a started line goes on at one pixel per clock, and the
       ``denoise_gate_start`` pulse in every clock against the frame's first
       result beat (``sof`` or a cut marker with no pixel). The `Denoise
       blender` figures of Drain and blanking are measured between takes on
       runs of complete frames at widths 64, 130 and 3840 (heights 32, 33 and
       128) with every input and the port always ready: last result to the
       next frame's first result (2W + 32), last class to the clock the next
       frame's first class can be taken (W + 32), and last class to the
       ``eof`` beat with the previous frame's output finished (2W + 64). A
       run fails when a figure is exceeded or when it measured none. The
       largest values seen are 2W + 19, W + 5 and 2W + 21. Six faults planted
       in a copy of the model were each caught, among them the target left at
       ``mu_match`` and the trust by confidence kept for a matched pixel near
       the rank-0 mean. ``test-denoise-model`` is another name for this
       target
   * - ``test-stats-gate``
     - snapshot gate
     - the gate alone against the testbench's own model of the hold rule on
       seeds 1 to 4, with ``gate_eng_valid`` and ``gate_fc_ready`` compared
       in every clock and the beats passed counted at both ports. Directed
       cases put the statistics unit two frames behind, the blender two
       behind while the statistics unit keeps up, and both, and check that
       later beats of a frame still pass and that a held first beat enters
       in the clock after the releasing start. Random traffic offers beats
       with and without ``sof`` under a toggling engine ready, and a unit
       starts a frame only while it has one that entered and that it has not
       started. Sixteen pairs of start rates make each unit lag by 0, 1 and 2
       frames in every combination, with starts in the clock of a frame
       entering. Resets fall in mid-clock while frames are held, and a beat
       is offered in the first clock after each. A run fails when one of
       these was never reached. With no beat offered, ``gate_fc_ready`` may
       take either value while ``sof`` is high and a count is at two. The
       gate's bound checker is left out. Its snapshot assertions compare
       the slot of the clock before a start with the frame that was first in
       line in that clock, so they hold only with at least two clocks
       between a frame's entry and its start and with no starts of one unit
       in consecutive clocks. This testbench drives both, which the gate's
       rule allows
   * - ``noise-model``
     - engine and blender models
     - output noise power on background relative to the input's, static
       128x64 scene with 6 LSB noise at alpha 1/32, last 50 of 300 frames,
       classes from the 3x3 morphology rule on the engine's ``fg``: the
       fixed-point chain and the double-precision chain at strength 15
       (target within 1.5 dB of 10 log10(alpha / (2 - alpha))) and at the
       reset strength 8 (no target). Luma in mono and color, chroma in color.
       The luma pixels and their share of the output power are also listed
       by blend path
   * - ``strap-model``
     - engine, shadow, morphology and blender models
     - a strap four pixels wide at luma 800 and a patch at 0.7 of the
       background over a converged 500, 150 frames at strength 15 with 5x5
       morphology: every strap pixel and every shadow-class pixel is sent
       within TH (30) of its input, and no patch pixel is sent nearer 500
       than 350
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
       backpressure on the model port and on both managers, overflow and output rate figures, and the minimum
       blanking over 12 frames of 3840x32, over 8 frames with vertical
       blanking only at a 480-clock read latency, and over 300 frames of
       64x32 with vertical blanking only. Every case that overflows is
       compared bit for bit with the dropped beats and ends with the
       recovery time and four good frames
   * - ``blank-sweep``
     - whole block
     - every ``*_blank_chain_*`` case run again with one line of vertical
       blanking less at a time, until the input overflows or falls behind,
       giving the least blanking measured for each entry, outside CI
   * - ``top-seeds``
     - whole block
     - every ``top_*`` case from random start seeds 1 to 24
       (``TOP_SEEDS``), four runs at a time, outside CI
   * - ``accuracy``
     - whole block
     - mean bias and mask disagreement after 300 frames against the double
       model
   * - ``noise-top``
     - whole block
     - the cases of ``dv/tests/cases/noise_top_*.case``: output noise power
       on background relative to the input's, static 64x32 scene with 6 LSB
       of luma and chroma noise, alpha 1/32, strength 15, 3x3 morphology,
       frames 100 to 139 of 140, in mono and color (target within 1.5 dB of
       10 log10(alpha / (2 - alpha))), followed by the figures of
       ``noise-model``. The block gave -17.1 dB on luma in mono and color
       and -17.6 dB on chroma against the models' -17.2 dB
   * - ``test-mask-model``
     - mask model
     - the model's morphology and class rule against SciPy on 56 random
       inputs from 5% to 60% foreground with shadow speckle and bands, sizes
       64x32, 130x32, 130x33, 66x40, 3840x32 and two below the block's
       minimum, both squares; the model's shadow classes against the
       classifier's NumPy reference on 28 frames with ratios on the window
       limits; the mask checker fed with the model's own writes (must pass)
       and with nine planted faults (each must fail)
   * - ``test-video-check``
     - output stream checkers
     - the harness's stream comparison and its output port check on made-up
       frames: every even prefix of a cut frame, up to its longest, with and
       without a next frame whose first beat equals the cut frame's, must
       pass both, and 14 planted faults must fail the comparison (a prefix
       past the longest, a whole extra line, a wrong value, an odd prefix, a
       pixel after the padding, ``tlast`` missing on the completion,
       ``tuser`` inside the cut frame, ``tuser`` inside a line, ``tlast`` one
       beat early, a line one beat short, a frame without ``tuser``, a line
       after the completion, a short complete frame and a complete frame
       with a line too many). The eight of them that break the frame
       structure must also fail the port check
   * - ``test-mask-scipy``
     - whole block
     - the ``top_mask_*`` cases with the morphology input and the written
       mask dumped, then the SciPy comparison of every complete frame, cases
       of ``dv/top/KNOWN_FAILING`` reported and left out

Top-level cases
---------------

Each case file names its scene, configuration, injected faults and the
checks that apply. The runner reads ``dv/top/KNOWN_FAILING``, where a case
that is expected to fail is listed with its reason. Such a case still runs and
its result is printed.

Every case compares the output stream with the block model beat by beat
(data, ``tuser`` and ``tlast``). A complete model frame must match the
blender model's output on every pixel. A cut model frame sends only the
pairs that the blender combined before the class marker, and how many that
is depends on how far the chain had got. The harness therefore accepts any
prefix of whole pairs up to the most that the shadow classifier's one-line
delay, the morphology window and the blender's alignment rule let through,
followed by padding beats (Y = 64, C = 512) to the end of the open line.
Every beat sent must equal the model's, and the cut frame's output ends
where the next frame's ``tuser`` appears, which no later line of the cut
frame carries. Bypass frames must match their input pixels, with padding
as video black and the completion of a cut line. The harness option
``--video input`` (``run_cases.py --video input`` or the case key
``video: input``) compares model frames with their input pixels instead,
the stream of the block before the blender was connected.

The mask port of every case is served by a 16-byte write-only memory with a
latency of 8 to 40 clocks per burst and 30% ready deassertion on AW and W and
valid deassertion on B. Every case checks the port's protocol: the bus
attributes, 16-byte alignment, no burst across 4 KB, ``wlast`` on the last
beat, non-empty strobes, and no valid in reset or in the two cycles after its
release. A case with ``mask: check`` also compares every mask and tile burst
of every model frame with the mask model (address, length, data, order, all
strobes set), the memory words that the frame wrote last, the zone bank
(ZONE_FRAME, the 16 counts, ZONE_FRAME again) after every FRAME_DONE, and
requires every mask response of a frame before its FRAME_DONE. A burst
belongs to the oldest open model frame whose mask image or tile table holds
its first word and has not yet been written there, but never to a cut frame
past the last line that its morphology could send, nor to a cut frame that
could send nothing. Every frame counts as done for these checks at the
status read that found its FRAME_DONE, and the rise of DONE_COUNT tells how
many frames that read stands for. A cut frame passes when its writes equal those of some prefix
of the frame that ends within the pixels the morphology could send, that is those whose every input within
``2k-2`` rows and columns arrived (the shadow window needs one more, so the
bound is loose by a row with the classifier in the chain). A frame still in flight at a reset is not
compared. Error responses are injected by burst number, and each adds one to
the expected MASK_ERROR_COUNT.

A case with ``max_backlog_growth`` counts the input beats inside the block
(taken at the input and not yet sent at the output) whenever an output frame
starts. The count may rise by at most that many beats over frame 1, so a
block that falls behind the input by a few clocks per frame fails long before
the FIFO overflows. At 64x32 a read latency two clocks above the minimum
blanking's limit fails it within 100 frames.

Every case checks the output rate inside a line. Once the first beat of an
output line of a model frame has been taken, every further beat must be valid
in the clock after the one before was taken, so ``m_axis_video_tready`` is
high in exactly W - 1 clocks from the first beat to the ``tlast`` beat. A line
with more such clocks fails the case, and the lowest rate in beats per ready
clock is printed with its frame and line. Lines of bypass frames follow the
input timing and are not checked, nor is a line cut by a reset. A case without
the model comparison (``compare: 0``) does not know the frame of a line, so
with a bypass frame in it its lines are counted as unmatched and not checked.
A case can set ``line_rate: report`` to print the figure without failing on
it, and no case in the suite does.

While a case runs, the harness reads the eight event counters, DONE_COUNT and
FRAME_COUNT after every FRAME_DONE and every 10,000 clocks (case key
``counter_poll``, 0 leaves only the reads after FRAME_DONE). It prints the
first poll that finds OVERFLOW above zero. Once a watchdog has stopped the
run no register read is answered, so the harness then prints the values of
the last poll with its cycle, instead of comparing counters that it cannot
read.

Two case keys shape the input around one frame. ``frame_timing`` sets the
line period or the blanking of that frame alone, and ``gap_after`` replaces
the idle clocks after it, the rest of a cut line and the vertical blanking,
so a cut frame can be followed by the next start of frame in the next clock.
A case with ``frame_times`` prints, for every frame, the cycle in which its
``tuser`` was taken at the input and the cycle in which it was sent.

``make blank-sweep`` runs every ``*_blank_chain_*`` case again without the
stream comparison, at the table's vertical blanking and at up to six lines
less, and gives the least blanking at which the input stays level (no
overflow, and the backlog within one line over the case's frames). With the
denoise blender connected it measured:

.. list-table::
   :header-rows: 1

   * - Width
     - 3x3 table
     - 3x3 measured
     - 5x5 table
     - 5x5 measured
   * - 64
     - 14 lines
     - level down to 8 lines, the lowest tried
     - 15 lines
     - level down to 9 lines, the lowest tried
   * - 640
     - 6 lines
     - 2 lines
     - 7 lines
     - 2 lines
   * - 1920
     - 6 lines
     - 2 lines
     - 7 lines
     - 2 lines
   * - 3840
     - 6 lines
     - 2 lines
     - 7 lines
     - 2 lines

One line below the measured value the block falls behind the input by
about a line per frame, and at 1920 and 3840 pixels the FIFO overflows within
the four frames. The table values themselves pass bit for bit
(``top_blank_chain_*`` in ``test-top``, ``stress_blank_chain_3840x32_*`` in
``test-stress``).

``make top-seeds`` replaces the seed of every case, and with it the random
start state of every flop and memory and the memory and output timing draws.
Its first run, over the 25 cases of that time and seeds 1 to 24, passed 524
of 600 runs. Seeds 6, 9 and 16 stopped every case on the register file's
reset assertion, which was then fixed in its checker, and ``top_cut_stress``
from seed 4 ended two frames 3 clocks apart, which set FRAME_DONE once and
are now counted with DONE_COUNT. A
second run over 33 cases, leaving out ``top_seq_alias_255``,
``top_seq_alias_511`` and ``top_blank_min_64x32`` for their length, was
stopped after seeds 1 to 9 for lack of time. Every run passed except the
known failing ``top_cut_invalidate`` and ``top_seq_alias_128``. Both runs
were made before the mask chain was connected at the top.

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
   * - ``top_zone_freeze_pairs``, ``top_zone_reset_pairs``,
       ``top_zone_count_pairs``
     - frozen zones, zone resets and zone counts with x corners at odd and
       at even pixels, one column wide, inverted within one pair (which the
       commit turns into that pair), inverted across pairs and past the right
       edge, and a corner moved between commits: bit exact, counts equal to
       the model's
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
     - 3 clocks after every line, no vertical blanking and a 135-clock read
       latency, the minimum before the denoise blender was connected and now
       below the post-engine chain's table: 300 frames of 64x32 and 3 frames
       of 3840x32. The input FIFO overflows, every frame is bit exact with
       the dropped beats, and the recovery time and four good frames follow.
       The 64x32 case also requires the input held level, which it fails
       (listed in the known failures)
   * - ``top_out_stall_128x64``, ``top_out_stall_640x32``
     - 30% random ``m_axis_video_tready`` deassertion over 40 frames of
       128x64, and over 5 frames of 640x32 with the 5x5 morphology and 30%
       ready deassertion on the model and mask ports, at line periods that
       cover it: bit exact, no overflow
   * - ``top_out_overflow``
     - the output blocked while three 128x64 frames are sent, so the input
       FIFO overflows and the frame that lost beats is cut by the next: bit
       exact with the probe's dropped beats taken from the model's input,
       then the recovery time and four good frames
   * - ``top_out_cut_chain_full``
     - 640x32 frames cut at the first pixel, the middle, the last pixel and
       the end of a line and by a start of frame in mid-line, while the
       shadow classifier, the 5x5 morphology and the blender hold several
       lines, under 30% output back-pressure
   * - ``top_gate_blender_late``
     - a complete 1920x32 frame followed by a run of frames cut after 2 to
       10 pixels with no blanking, three times, while the denoise blender
       still drains the wide frame: bit exact, and the snapshot gate's
       checker holds. With the gate's hold on the blender's count taken out
       (planted fault M68) the gate's checker stops the run.
   * - ``top_gate_blender_runs``, ``top_gate_blender_runs6``
     - the same with runs of four short frames after every wide frame, and
       with runs of five and six, each with a 12,000-clock pause, below the
       FRAME_DONE wait of about 7W clocks, so the input FIFO overflows: bit
       exact with the dropped beats, then the recovery time and four good
       frames
   * - ``top_bypass_cut_stall``
     - a bypass frame cut in mid-line while ``m_axis_video_tready`` is held
       low for 2,000 and 3,000 clocks from just before the cut, so the output
       stage still holds beats and padding when the next model frame
       arrives, which must wait for it, and again with the last one to four
       beats of the bypass frame held: bit exact
   * - ``top_bypass_after_cut``
     - 640x32 model frames cut in mid-line and at a line boundary while the
       shadow classifier, the 5x5 morphology and the blender hold several
       lines, each followed at once by a bypass frame that must wait until
       the blender has removed the cut frame's candidates, with the input at
       a quarter of the pixel rate so that the FIFO holds the waiting frame:
       bit exact
   * - ``top_bypass_after_cut_1920_5x5``, ``top_bypass_after_cut_640_5x5``,
       ``top_bypass_after_cut_1920_3x3``
     - model frames cut in mid-line in line 20 or 21 and at the end of line
       18 or 19 while the shadow classifier, the morphology and the blender
       hold several lines, each followed by a bypass frame in the next clock
       or 3 to 4 clocks later, at 1920x32 and 640x32 with the 5x5 morphology
       and at 1920x32 with the 3x3. The cut frame's FRAME_DONE can come while
       the blender still holds its rows, and the bypass frame must still wait
       for the chain to empty. The bypass frames are cut in mid-line, at a
       line end or after 9 pixels, or complete, and a model frame follows:
       bit exact. The bypass frame's first output beat comes about 10W
       clocks after its start of frame with the 5x5 morphology and 6W with
       the 3x3 (case key ``frame_times``), and with lines back to back the
       input FIFO overflowed in that wait, so the bypass frames, and the
       model frame that follows the shortest one at 640, have a line period
       of 3W to 8W
   * - ``top_bypass_after_cut_stall``
     - ``top_bypass_after_cut_640_5x5`` under 30% random
       ``m_axis_video_tready`` deassertion: bit exact
   * - ``top_model_after_bypass_early``, ``top_model_after_bypass_late``,
       ``top_model_after_bypass_640``
     - bypass frames at 64x32 and 640x32 cut in mid-line, each followed in
       the next clock by a model frame, with ``m_axis_video_tready`` held low
       for 300 to 3,000 clocks from up to 62 input beats before the cut, from
       the cut's last beat, from the model frame's first or fourth beat, or
       with one to 57 completion beats still to send, so the output stage is
       still completing the cut line when the model frame arrives: bit exact
   * - ``top_out_reset_chain_full``
     - reset while the chain holds several lines of a back-pressured 640x32
       frame, then a start of frame and a register read in the first cycle
       after the release
   * - ``top_blank_chain_64x32_3x3`` and the other ``top_blank_chain_*``
       cases, ``stress_blank_chain_3840x32_3x3``,
       ``stress_blank_chain_3840x32_5x5``
     - each entry of the blanking table of the denoise blender's drain and
       blanking, at the table's vertical blanking and no horizontal blanking:
       bit exact, no overflow, and the input held within one line
   * - ``stress_random_latency_mask``
     - 3840x32 at the 4K30 line timing with read and write latencies of 400
       to 2,000 ns and 30% ready deassertion on both managers, the mask
       writes checked
   * - ``top_track_static``, ``top_track_up``, ``top_track_down``,
       ``top_track_dark_walker``, ``top_track_frozen``
     - gain exactly one on a static scene, +30% and -30% steps followed in
       one frame, no gain from a dark walker over a tenth of the frame, a
       frozen zone under a step
   * - ``top_track_cut_repeat_up``, ``top_track_cut_repeat_down``,
       ``top_track_cut_steps``, ``top_track_cut_color``
     - repeated cut frames around +30% and -30% steps and the steps back, on
       a scene with a step in every frame from 3 to 10 and on saturated color
       patches: cuts at a line start and partway through a line, below and
       above the cut before, twice in one line, in line 0 after 9 pixels and
       in the last line, under gains of one and other than one. Records and
       output are bit exact, GAIN after every frame equals the model's, the
       step frames' gains lie within the range of the step, and the log
       lists the model's init line after every cut
   * - ``top_mask_blobs_64x32``, ``top_mask_blobs_64x32_5x5``
     - random blobs and speckle at 5% to 60% foreground with empty frames,
       3x3 and 5x5, zones that overlap, touch the frame edges, hold one pixel,
       hold nothing or are disabled
   * - ``top_mask_blobs_130x33``, ``top_mask_blobs_130x32_5x5``
     - widths and heights that are not multiples of 64, an odd height, a
       change of square at a start of frame, bases and a stride that split
       bursts at 4 KB
   * - ``top_mask_walkers_128x32``, ``top_mask_shadows_64x32``
     - walkers and moving shadows under both squares with zones
   * - ``top_mask_strip_3840x32``
     - a 3840x32 strip, 60 tiles per row
   * - ``top_mask_random_config``
     - size, zones, banks, stride, square and model base redrawn every frame
       with bypass frames and model resets, bases near a page end and odd
       lines near the top of the 40-bit space
   * - ``top_mask_cuts``, ``top_mask_cut_tile_row``, ``top_mask_cut_runs``
     - cuts at the start, middle and end of a line, in the first line, where
       the chain stops at the tile row boundary of line 64, and runs of short
       cut frames while the chain drains the frame before them
   * - ``top_mask_stall``, ``top_mask_errors``, ``top_mask_done_timing``
     - AW and W held off for 3,000 clocks and more, a response held for
       2,500, SLVERR and DECERR on mask and tile bursts, FRAME_DONE against
       late last responses
   * - ``top_mask_bypass``, ``top_mask_reset_mid``
     - bypass frames between model frames of one parity, reset with mask
       writes in flight and an access on every port in the first cycle after
       it
   * - ``top_mask_shadow_class_color``, ``top_mask_shadow_class_mono``,
       ``top_mask_shadow_class_walkers``
     - shadow classes on moving shadows in color and mono under both squares,
       and a wide window over walkers with a cut frame. The other mask cases
       run with SHADOW_EN clear.
   * - ``top_denoise_walkers_*``, ``top_denoise_shadows_*``
     - walkers and moving shadows with shadow suppression on and off, both
       squares, strengths 0, 8 and 15, in mono and color, some under output
       back-pressure or memory latency. At strength 0 every pixel is sent as
       its input (``identity``), in mono mode every C is sent as its input,
       and with shadow suppression on every shadow-class pixel is sent within
       TH of its input
   * - ``top_denoise_strap_5x5``
     - a strap four pixels wide at luma 800 and a patch at 0.7 of the
       background enter a converged background of 500 in frame 60, 5x5
       morphology, strength 15, shadow suppression on: every strap pixel in
       every frame from 60 on and every shadow-class pixel is sent within TH
       (30) of its input
   * - ``top_denoise_random_chain``, ``top_denoise_random_chain_mono``
     - SHADOW_EN, MORPH_5X5 and DENOISE redrawn every frame, in mono also
       COLOR, the frame size and bypass frames, taken at the next start of
       frame
   * - ``top_denoise_random_s0``
     - strength 0 while SHADOW_EN, MORPH_5X5, COLOR, the frame size and
       bypass are redrawn every frame: every pixel is sent as its input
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

A case with ``output_check`` lines has its accepted input beats, its output
beats and its written masks dumped, and ``dv/top/output_checks.py`` then checks
the output video against the input and the masks, independently of the block
model. The case fails when a check fails or cannot run. The checks are:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Condition
   * - ``identity``
     - every output pixel has the Y and C of its input beat, and a position
       that no input beat of its line reached is sent as padding (64, 512).
       With ``plane=chroma`` only C is compared. Used on cases without cut
       frames
   * - ``noise from=F means=NAME``
     - output noise power relative to the input's, both against the scene's
       noise-free planes, on the pixels that the mask memory holds as
       background in frames F on, within 1.5 dB of 10 log10(alpha / (2 -
       alpha))
   * - ``within from=F columns=X0:X1``
     - Y, and C in color mode, of every pixel of those columns in frames F on
       is sent within TH = 2 * strength of its input
   * - ``within class=shadow``
     - the same for every pixel that the mask memory holds as shadow

The ``mask_fg`` lines of a case bound the number of foreground pixels in a
rectangle, frame by frame. The mask is not yet on a port, so the counts come
from the block model's per-pixel results, whose records the harness compares
with the block's bit for bit. Every frame of the range must have been
processed in full, or the check fails.

Input overflow
~~~~~~~~~~~~~~

The top-level build binds a probe module into the frame controller. In every
clock in which ``overflow_d`` is high, the clock in which a transferred beat
is dropped because the input FIFO is full (Video streams and frames, Input
FIFO and overflow), it calls the harness through DPI-C. The harness then
leaves the beat transferred in that clock out of the block model's input and
adds one to the expected OVERFLOW. A frame with dropped beats is therefore
compared bit for bit like every other frame, on the stream, the records, the
mask and tile writes and the zone counts, and no case restarts the model from
the memory image. OVERFLOW is compared with the probe's count in every case,
including those without the model comparison, and a probe call in a clock
without a transfer fails the case. A netlist has no frame controller to bind
to, so a gate-level run that overflows fails on OVERFLOW.

A case with ``overflow`` blocks the output from an idle block on and sends
frames until the input FIFO overflows. The rise of OVERFLOW over the window
must equal the beats that the probe saw dropped, and must not be zero.

A case with ``tail: N hblank=H vblank=V`` follows its own frames with the
input idle for the recovery time, and then with N good frames (at least
four) of the case's size at the given blanking. The recovery time is
``T = P + F * D`` of Video streams and frames, Completion with the input
idle, counted from the last transferred beat. ``P`` is the sum of the pixels
that the frame controller makes of each of the last 4,096 kept beats under
the line rules, padding included. ``F`` is four more than the starts of
frame among those beats, and ``D`` takes the largest
width, morphology kernel and read latency of the run. At the end of ``T``
DONE_COUNT must equal the number of frames that the model has ended, and
neither AXI manager may have a transaction open: the harness's memories
hold no request, data or response, and no valid is high. A frame left open
by dropped beats ends at the tail's first start of frame, and every frame
before the tail must then be done within ``T`` counted again from that start.
Such a frame may hold its last output lines until then, so the output
watchdog is paused from the end of the case's own frames to the tail's first
beat.
The good frames must not overflow the FIFO, and every one of them must reach
the output whole and match the model. Every case that overflows has a tail
and ``mask: check``. The read latency of ``stress_const_2000_fo8`` (720
clocks) is beyond the 480 for which the specification states ``T``, and the
harness applies the formula with it all the same. Its good frames have lines
of 6,240 clocks, so that the fetch keeps up at that latency.

A case with a tail, or with ``port_check: 1``, also checks the output port
without the model. Every frame starts with ``tuser`` on the first beat of a
line, every line has exactly the frame's width with ``tlast`` on its last beat
and on no other, and a frame has its height in lines, or fewer when the next
frame's ``tuser`` follows, which is the rule for cut frames (Video streams and
frames, Output stream). There are never more output frames than frames
started. A cut frame that sends no beat leaves no trace at the port, so the
check follows a change of frame size only where every started frame is done.
``test-video-check`` runs it on the same made-up streams as the model
comparison.

Frame done
~~~~~~~~~~

Frames that end a few clocks apart set FRAME_DONE in IRQ_STATUS once, so the
harness counts frames done with DONE_COUNT. After every status read that
finds FRAME_DONE it clears the bit and only then reads DONE_COUNT, so a frame
done between the two accesses is either in the count or sets the bit again.
Every counter poll reads DONE_COUNT as well. The count must never fall or
exceed the frames started, the run drains only once it has reached the
frames that the model has ended, and at the end it must equal them exactly.
Each status read that finds FRAME_DONE must stand for at least one frame
counted. FRAME_START merges in the same way and is only bounded by the
model's starts, and FRAME_COUNT gives their exact number.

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
padding in the pair; half pair; gain above and below one; initialization by the init line alone; mono
and color pairs; fast rate; frozen and padding pixels; luma at 0 and 1023;
stable samples; a match at each rank; no match with and without replacement;
a pixel within five deviations of slot 0 that matched nothing, and a matched
pixel outside them; foreground by chroma; weights reaching one; a cut after an odd pixel and at a
line end; a written record that is out of order when slot 0 is read at full
precision, and one of those where the clamp of slot 0's coarse variance
decided the order.

The DMA testbench reaches its cover points through directed cases rather
than counters: bursts split at 4 KB and straddling lines (widths 66, 130 and
3840 at a base 64 bytes below a page), a final half beat, reads held by the
fence and released by closure, and read and write errors.

The top-level cover points are ``cover property`` statements of
``egb_top_cover``, a module bound to ``egb_top`` that reads the top's ports
and internal nets. It is listed in ``rtl/egb_cover.f``, which only the
coverage build reads, so ``test-top`` and the lint targets do not read it. ``coverage``
fails when any of them is never reached over the top-level cases.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Cover point
     - Reached when
   * - ``cover_cut_line_start``
     - a model frame is cut at a line boundary, right after a pixel with
       end of line
   * - ``cover_cut_first_pixel``
     - a model frame is cut after the first pixel of a line
   * - ``cover_cut_mid_line``
     - a model frame is cut after pixel x, with 0 < x < W-2
   * - ``cover_cut_line_end``
     - a model frame is cut after pixel W-2, so only the last pixel of the
       line is missing
   * - ``cover_bypass_frame``, ``cover_bypass_output``
     - a bypass frame starts at the frame controller, and its first beat
       leaves the output port
   * - ``cover_bypass_padding``
     - a padding pixel of a short line of a bypass frame
   * - ``cover_bypass_cut_mid_line``
     - a bypass frame is cut inside a line
   * - ``cover_event_*`` (ten points), ``cover_irq``
     - each interrupt cause pulses its event (FRAME_START, FRAME_DONE,
       OVERFLOW, SHORT_LINE, LONG_LINE, EXTRA_LINE, CUT_FRAME, READ_ERROR,
       WRITE_ERROR, MASK_ERROR), and ``irq`` is asserted
   * - ``cover_padding_pixel``
     - a padding pixel of a model frame enters the engine
   * - ``cover_initialized_pixel``
     - a pixel that the line map marks for initialization enters the engine
   * - ``cover_read_error_record``
     - a fetched record carries a read error to the engine
   * - ``cover_line_done_error``
     - the writeback reports a line with a write error to the line map
   * - ``cover_read_error_beat``, ``cover_write_error_response``,
       ``cover_mask_error_response``
     - SLVERR or DECERR on a model read beat, a model write response and a
       mask write response
   * - ``cover_fence_held_closure``
     - the first read burst of a frame is accepted once the previous frame
       has closed, after the fence showed that frame still open while the
       read waited
   * - ``cover_fence_read_behind_open``
     - a read burst is accepted while the fence shows the previous frame
       open, which only the ``lines_done`` rule allows
   * - ``cover_read_burst_page_split``, ``cover_write_burst_page_split``
     - a read or write burst shorter than 16 beats ends on a 4 KB page
   * - ``cover_read_burst_straddles_line``
     - a read burst holds records of two lines
   * - ``cover_write_half_beat``
     - the last write beat of a burst carries one record (``wstrb`` of
       ``64'h0000_0000_FFFF_FFFF``)

Coverage
--------

``make coverage`` builds the top-level harness with plain Verilator, with
assertions, line coverage and user coverage (``--assert --coverage-line
--coverage-user``), and runs every ``top_*`` case on it (``top-coverage``).
The data of all cases is merged into ``build/top/cov/top.dat`` and written as
an lcov file, ``build/top/cov/top.info``, and ``dv/top/coverage_check.py``
checks both. The run stops before the check when a case that is not a known
failure fails.

The figures cover the design RTL, the files ``rtl/*.sv``. Bound checkers and
the cover module in ``rtl/chk`` are left out. Both figures are taken from the
lcov file. A line is covered when its count is not zero. A branch is a
``BRDA`` record, which the converter writes for every coverage point of a
line that holds more than one point: the two arms of an ``if`` (an ``if``
without ``else`` in a clocked block included), the two arms of a conditional
operator, and the statement blocks of one line. Records of the same line and
arm from different instances of a module are merged, and a branch is
covered when it was reached at least once, which is how lcov counts them.
A case item on a line of its own is counted as a line only.
The converter's own ``BRH`` total counts a branch only from 10 hits on and
does not merge instances, so the script prints that figure as well but does
not check it.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Passes when
   * - lines of the design RTL
     - at least 90% covered
   * - branches of the design RTL
     - at least 90% covered
   * - cover points of ``egb_top_cover``
     - every point reached at least once, and every labelled ``cover
       property`` of the module found in the data
   * - coverage data
     - present for every case of the run other than the known failures

A missing or unreadable file, a record of the lcov or data file that the
script does not recognize, a design without lines or branches, or a cover
module without cover points fails the check. The script prints the two
figures, every file below 90% in lines or branches, the exclusions and every
cover point with its count.

Exclusions are kept in ``dv/top/coverage_exclusions.txt``, one entry a line
as ``FILE:FIRST[-LAST]`` followed by the reason. An entry removes the lines
and branches of that range from both figures. An entry without a reason, or
one whose range holds no coverage point, fails the check. The list is empty
today.

Planted faults
--------------

``make mutants`` applies one-line faults, listed in ``dv/mutants/mutants.tsv``,
each to its own copy of the design, and runs the row's test target on that
copy. A row is caught when its target fails by a mismatch, an assertion or a
cycle watchdog. A row that does not build is dropped, and a run that reaches
the wall-clock limit of 20 minutes counts as a survivor, as does a top-level
run whose failing cases all reached the runner's limit of 600 seconds. A row
whose line is no longer in the file is reported as dropped. A row whose line
has moved is found by its text if that text occurs once in the file. A survivor must be
proved equivalent, waived with its reason or listed as open in
``dv/mutants/resolved.tsv``, and the run fails on any other survivor or when
the design without a fault fails a row's target.

Rows are drawn by ``dv/mutants/draw.sh`` from the lines that hold one of a
fixed list of operators, at random from a named seed, half of them on lines
that it classes as control logic (or all of one kind with ``KIND``). A
``LINES`` range restricts the draw to part of a file. The lines of
``egb_top`` that select the output port's data, user and last from the
blender or the output stage hold no operator of that list, so only the
port's valid, end-of-frame and idle joins can be drawn there.

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - Rows
     - Target
     - Lines drawn from
   * - M60 to M63
     - ``mutant-test-top-chain``
     - ``egb_mask_fork``, control lines, seed ``mask_fork1``
   * - M64 to M67
     - ``mutant-test-top-chain``
     - the blender queue and the credit join of ``egb_stats_fork``, control
       lines, seed ``stats_fork1``
   * - M68, M69
     - ``mutant-test-top-gate`` (M68), ``test-stats-gate`` (M69)
     - the second count of ``egb_stats_gate``, one row on its hold term
       (seed ``stats_gate1``) and one on its register (seed ``stats_gate2``)
   * - M70, M71
     - ``mutant-test-top-chain``
     - the output port's valid and idle joins in ``egb_top``, seed ``top1``

The rows of the forks, the output stage (M30) and the output port run
``mutant-test-top-chain``, which runs ``top_main_mono_64x32``,
``top_bypass`` and ``top_mask_cuts`` in place of every top-level case. Each
of these rows that is caught fails all three cases. M60 to M67 were seen to
fail ``top_main_mono_64x32`` and ``top_bypass`` on the assertions of the
fork checkers, and M30 fails 51 of the 54 top-level cases, every run well
inside the wall-clock limit. The frame controller's rows that the top-level
cases catch (M25, M28, M32) run ``mutant-test-top-frame``, which runs
``top_main_mono_64x32``, ``top_input_errors`` and ``top_first_frame_faults``.
M28 and M32 fail all three cases and M25 fails one of them, as seen in a run of
the three rows on their own. M31 is proved equivalent on the output stage that
serves bypass frames alone (``mutant-equiv-m31``).

The denoise blender's rows (M56 to M59) run ``mutant-test-denoise``, which is
``test-denoise``. In a run of the four rows on their own each failed all 22
runs. M56 and M59 failed on the expected video, M58 on the assertion of the
blender's checker that a pair meets the candidates of its own position, and
M57 on that assertion in 16 runs and on the testbench's progress watchdog in
the other 6. With the harness built without the checker (``make test-denoise
DENOISE_CHECKER=`` on a copy with the fault) both rows still failed all 22
runs, M58 on the expected video and M57 on the expected video in 14 runs and
on the watchdog in 8.

A row that ``dv/mutants/resolved.tsv`` gives as proved equivalent (M19, M27,
M29, M31, M42) or as waived (M22) is not simulated. Its status comes from its
proof, which is a prerequisite of ``make mutants`` and fails the run when it
does not pass, or from its written waiver. The proof of M27 treats the
blender as a box, like the other units that never see the fetch's snapshot.

M29 sets the line map's guard at reset. The guard decides only the map's
answer, which reaches the engine as ``init`` of a beat, so
``mutant-equiv-m29`` proves two facts on the frame controller by
k-induction. The first is that no beat reaches the engine before the first
invalidation after reset. It closes at depth 2 with the following asserted
and proved as well: until then the model has not been seen, a start of
frame in its start state either is a bypass frame or invalidates, a running
frame is a bypass frame, and every beat in the zone lookup stages and in a
filled place of the output queue is a bypass beat. The second is that from
the first invalidation on the faulty map answers like the design's for any
inputs of the map. The control of the first fact resets the controller's
model-seen flag high, which fails the proof and, without the strengthening,
lets a beat reach the engine 10 clocks after reset. The control of the
second, a guard that an invalidation leaves clear, must give a different
answer within 6 clocks.

M22 inverts the tail flag of a burst that a lone even record closes at the
end of its frame. The flag is read only by a later response of the same
frame, and none follows, because every frame ends with such a burst or a cut
marker and the next frame's entries carry the other frame tag, as long as
the burst queue does not overflow and drop them. ``mutant-equiv-m22`` proves
by k-induction, unbounded, that the queue never overflows under the engine's
credit and framing rules, and shows on a miter of the writeback and its
faulty copy under the same rules that the outputs agree to a bounded depth
of 11 clocks. Two controls must fail: the miter without the ``eof`` part of
the framing rule reaches a different line report 8 clocks after reset, and
the queue bound on a copy whose credits reserve no queue entry reaches an
overflow at clock 66. The unbounded miter with its helper assertions
(``mutant-equiv-m22-induction``) does not close: its induction step fails at
depth 2 on the tag order of the burst queue. M22 therefore stays waived. The
assumptions and times are given in the formal proofs document (Writeback
tail flag).

M68 runs ``mutant-test-top-gate``, which runs ``top_gate_blender_late``
alone: a 1920x32 frame followed by frames cut after 2 to 10 pixels, so the
statistics unit latches frames from bare cut markers while the blender still
drains the wide frame. The snapshot gate's checker stops the row ("more than
two frames ahead of the chain"). M70 is stopped by the harness's output
progress watchdog (no output beat for 200,000 clocks with ready high while
the model expects one) in all three cases of ``mutant-test-top-chain``. Both
were seen caught in a run of the two rows on their own.

M69 holds the gate's count of the blender at zero. It passes every top-level
case that it was run on, ``top_gate_blender_late`` among them, because no
top-level case puts the blender two frames behind the statistics unit. It runs
``test-stats-gate``, which fails on it in all four seeds, the directed case
with the blender two behind among them. M68 fails the same test in all four
seeds as well. Both were seen in a run of the two rows on their own, and M68
keeps its top-level case.

The top-level checker asserts the wait of the specification's Full bypass
(Video streams and frames). At the first pixel of a bypass frame, and at that
of the first model frame after a bypass run, the engine, the blender and the
output stage must be empty and FRAME_DONE must have been raised for every
earlier frame, and the output stage and the blender must never both hold
beats. Copies of the frame controller without parts of that wait were seen
to stop on these assertions in ``top_bypass_cut_stall``,
``top_bypass_after_cut`` and a copy of ``top_bypass`` with write responses
3,000 to 4,000 clocks late.

M71 passes every top-level case that it was run on, ``top_bypass_cut_stall``,
``top_bypass_after_cut`` and the runs of short cut frames of
``top_cut_tlast`` and ``top_mask_cut_runs`` among them, and none of these
assertions fires. The frame controller waits for FRAME_DONE of every earlier
frame as well as for the two units, and each unit ends a frame only once it
is empty. The blender removes a cut frame's remaining candidates before it
sends the completion beats and pulses ``denoise_fc_eof``, and the output
stage pulses its end of frame when the last beat has left its skid buffer.
With every earlier frame done, both units are idle, so the fault's OR gives
the design's AND. A copy of the top-level checker that counted the clocks
with every frame done and either unit busy found none in seven cut and
bypass cases. The specification does not require that order, so the join
stays in the design. Because the argument is not proved, the row is waived
with this reason, which with M22 makes the two waivers that the mutant run
allows. It is listed in the README's known issues.

The rows for this release's changes were drawn from the changed lines with
new seeds: M72 and M73 on the register file (zone corner alignment, the
DONE_COUNT increment) and M74 and M75 on the writeback's credit reservation,
all on ``test-regs`` or ``test-dma``. M76 and M77 on the tracker (the init
line rule and a peak sum) run ``test-tracker``, and M78 and M79 on the
engine's init line compare and cut line run ``test-engine``. Each was caught
in a run of its unit's rows on its own. M39's line, a state of the tracker's
removed carry sequence, is gone, so the run reports it as dropped.

Each job of the run keeps one copy of the tree with its build folder and
takes the rows one after another. A row's fault is taken out again after its
run and the file is touched, so make rebuilds whatever the faulty file went
into. Scenes and reference data, which no RTL file feeds, are built once per
copy, and the simulator's harnesses are built from an empty folder in every
run, because incremental rebuilds were seen to stop at the link. The rows
that run top-level cases start first, and the rows run beside the
equivalence proofs of the rows that ``resolved.tsv`` gives as equivalent.
Each row's line in the output ends with the CPU seconds of its run.

Run time
~~~~~~~~

``.ci/run`` calls ``make ci`` with one job per core. The case runner and the
planted-fault runner take further job slots from make's jobserver, so the
top-level cases, the coverage run, the planted faults and the proofs share
the cores that make was given, and each runner starts its longest work
first (the cases in the order of ``dv/top/case_costs.txt``). Without a
jobserver the case runner takes ``CASE_JOBS`` (4) and the fault runner
``MUTANT_JOBS`` (4). ``ci`` starts the planted faults, the proofs and the
coverage run ahead of the tests.

The top-level cases run twice in ``make ci``: in the simulator for
``test-top``, and on the coverage build, because the simulator counts no
coverage. ``test-mask-scipy`` reads the masks that ``test-top`` wrote rather
than running the mask cases again.

The bound checkers hold every value that an assertion compares across an
implication (``|=>``, ``##1``) in a flop of their own, loaded every clock.
With ``$stable`` or ``$past`` in that place the simulator took about eight
times longer on the top-level set (1,796 against 222 CPU seconds of
``test-top`` on the same cases).

The figures of a whole run are given in the README with the command that
measured them.

Planned and not yet written
---------------------------

The following cases belong to units or scenes that are not yet part of the
release. They are kept here so that they are written with those units.

* The zone bank swap in the cycle of an APB read. The harness reads the bank
  after FRAME_DONE and repeats the reads when ZONE_FRAME changed between
  them, but no case aims a read at the swap cycle.

Coverage (``coverage``) and the formal proofs at small sizes (``formal``,
described in ``doc/formal.rst``) are part of ``make ci``.
