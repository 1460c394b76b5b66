Verification
============

The block is checked against a transaction-level reference model written from
the specification without reference to the RTL, and each unit model is
written from the specification's sections of its unit. Where the RTL and a
model disagree, the specification decides which one is fixed. Units run in
their own testbenches against unit models, and the whole block runs top-level
cases against the block model, beat by beat and record by record. Every test
is self-checking, runs on fixed seeds and exits non-zero on a mismatch, an
assertion, a missing input file or a cycle watchdog.

Bound checker modules in ``rtl/chk`` hold each unit's concurrent assertions
and are compiled into every simulation except that of ``test-stats-gate``.
`Formal proofs` lists the properties that they share with the formal
harnesses. The checkers other than those of the fetch, engine, morphology,
shadow classifier, statistics and forks keep a value compared across ``|=>``
or ``##1`` in a flop of their own, because ``$stable`` and ``$past`` in every
such place make ``test-top`` about eight times slower in the simulator.

Models
------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Model
     - Use
   * - fixed-point model (``dv/model``)
     - bit-exact records, results, tracker samples, gains, init lines and
       fresh lines, with the log table computed from Illumination tracker,
       Log ratio. It stops on a written record out of the order of Pixel
       processing, Sort. Its tracker, built as a library (``dv/tracker``),
       gives the tracker's stimulus scripts their expected outputs
   * - double-precision model (``dv/model``)
     - the same in real arithmetic, for bias, mask disagreement and noise,
       with the matched weight, ``near_rank0`` and the chroma means for the
       unrounded blend
   * - block model (``dv/top/model``)
     - frame control, cut frames, zones, the line map, the memory image and
       the output stream, calling the other models. Its memory shows a write
       from its response on, and it reports a read or a second write of a
       record whose earlier write has no response
   * - shadow classifier model (``dv/top/model/egb_shadow_model.cpp``),
       shadow reference (``dv/shadow/shadow_ref.py``)
     - classes for ``test-shadow-model`` and ``test-shadow``. The reference
       is NumPy written with the RTL, and the model was written without
       reading either. They agree on every pixel of the reference's sets
   * - denoise blender model (``dv/top/model/egb_denoise_model.cpp``)
     - the video of a frame from its results, clean classes and settings,
       written without reading the RTL or the computation written with it. It
       stops on a filtered value outside the values that took part. Beside
       it ``noise-model`` and ``strap-model`` run the unrounded blend on the
       double-precision results, and compare ``near_rank0`` from a fetched
       record and gain with the engine model on every pixel
   * - mask model (``dv/top/model/egb_mask_model.cpp``)
     - the classes, mask words, tile rows, bursts and zone counts of a
       complete frame or of any prefix of a cut frame
   * - morphology reference (``dv/morph/morph_ref.py``), SciPy morphology
       (``dv/top/mask_scipy.py``)
     - ``binary_opening`` then ``binary_closing`` with ``np.ones((k, k))``
       and ``border_value=0`` on ``fg`` and not ``shadow``, and the class
       rule. The second takes each complete frame's morphology input with
       its shadow bits from the mask model
   * - AXI4 memory (``dv/common/axi_mem.h``, ``dv/top/mask_port.h``)
     - per-burst latency, random ready and valid deassertion, SLVERR and
       DECERR injection and manager-side protocol checks, with 64-byte beats
       on the model port and 16-byte beats on the mask port. A model write
       burst answered with an error can leave the complement of its data
       (``mem: wr_err_data=invert``), and the harness then checks after the
       response that every record of the burst holds it and differs from
       the block model's image

Testbenches
-----------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Target
     - Content
   * - ``test-regs``
     - reset values and access masks read from the specification's register
       tables at build time, strobes, clamps, W1C against a simultaneous set,
       commit and hold, self-clearing commands, irq latency, counter
       saturation, unmapped addresses, and reset in and right after a
       transfer
   * - ``test-dma``
     - fetch and writeback with the fence against a scoreboard (each record
       read and written once per frame in address order, read data equal to
       the last acknowledged write) under cuts, geometry changes, errors,
       reset, latency and backpressure, and the directed cases of Model
       memory traffic, Ordering rules. The write error pulse must come in
       exactly the clock after each error response, and every closure must
       find one pulse for every error response before it.
       ``rule12_stale_cut`` runs 64x8 frames: one complete, one cut at record 100, a bypass frame, one cut
       at record 250 after all of its reads were issued (40 clocks late), and
       two complete
   * - ``test-engine``
     - random records and pixels against the fixed-point model with tight
       and roomy credits, each frame drawing a fresh line of 4095, any line,
       or one at or below the init line. Every result, tracker sample and
       record must leave exactly the cycles after its pair's issue that
       Pixel processing, Issue and latency gives. The issue is read at the
       head of the engine's input skids. As the fetch does, the testbench
       offers random records past a cut until ``eng_fetch_cut`` and the
       engine must drop them
   * - ``test-tracker``, ``test-tracker-reset``
     - gain, init line and fresh line against the library after every frame
       and reset, over static, stepped and dark-walker scenes, directed and
       random frames, cut runs and resets. ``test-tracker`` fails unless a
       fresh line falls below its init line
   * - ``test-model``
     - random tracker frames against the fixed-point model in C++. Each seed
       must reach a gain other than one, an init line, a cut under a gain of
       one that keeps an earlier cut's line, and a fresh line below the init
       line
   * - ``test-shadow``
     - reference classes with luma and mean on the ratio limits and one LSB
       to either side, chroma near its limit, mono, padding, widths 64 to
       3840, odd heights, back-to-back frames, cuts around the one-line delay
       and a marker with no pixel, random valid and ready, and the drain and
       blanking bounds
   * - ``test-shadow-model``
     - the same with model classes, plus initialized pairs, short lines, lone
       padding pixels, width 65, a 64x2160 run, cuts at 0, 1, W, W + 1,
       W + 2 and in the last line, and every window position on ``shadow_lo``,
       ``shadow_hi`` or the chroma limit and one LSB to either side (limits 0
       and 255, lo at and above hi). The generator fails when a boundary kind
       has no pixel
   * - ``test-morph``
     - random masks with shadow bits and padding, both squares, widths 64 to
       3840 and cuts against SciPy, and the drain and blanking bounds
   * - ``test-denoise`` (also ``test-denoise-model``)
     - the blender against its model, below
   * - ``test-stats``
     - bursts, words and zone counts of random frames against the
       testbench's model of the burst rules, with bases just below a page
       end, in five runs: random gaps and 70% ready, full rate, the mask port
       stalled for 3,000 of every 6,000 clocks (failing unless the stall
       reaches the input), errors on 10% of bursts, and complete frames 64
       pixels wide at full rate with every B response 1,000 clocks after its
       last W beat. The last run fails unless more than 8 bursts are
       outstanding at some point, and when the input waits longer than the
       waits at frame starts and tile rows allow. Every run fails when more
       than 32 bursts are outstanding
   * - ``test-stats-gate``
     - the snapshot gate against the testbench's own model of the hold rule,
       below
   * - ``test-hdr``
     - the HDR merge unit at ``MAX_WIDTH`` 64 and ``HDR_LINES`` 4 against the
       merge model: both streams with gaps, odd and cut lines, length errors,
       staggers, mode changes, hold, reset and pauses after a start of frame,
       every output beat and ``hdr_fc_sof_held`` in their clocks, and every
       event count within ``D + 2`` clocks
   * - ``test-hdr-store``
     - the line store against a reference written from the store's rules:
       random long and short traffic with gaps, claims, ends, aborts, lookups
       with right and wrong tags and in the clock after a line's end, claims
       during a short line, reset with a beat in the first clock, at 64x4,
       96x4, 96x8, 64x2 and one run of 3840-pixel lines in 16 slots. Each run
       fails unless its stimulus reached the cases it aims at
   * - ``test-hdr-merge``
     - the merge datapath against the integer merge of the model
       (``egb_hdr_arith``) on random and corner pairs, every output word and
       the weights, merged values and gains in their stage registers, and 19
       pairs worked out by hand from the specification
   * - ``test-hdr-model``
     - the integer merge against the reset table and hand-worked values, the
       rounding figure against the double-precision merge (every long luma
       against a sweep of short luma and chroma under six settings rows,
       1,529,856 outputs a row), and 17 scenarios of the merge model worked
       out by hand, each asserting every output beat with its clock and the
       six event counts
   * - ``noise-model``
     - background noise power relative to the input's on the fixed-point and
       double-precision engine and blender models (static 128x64 scene, 6 LSB
       noise, alpha 1/32, last 50 of 300 frames, 3x3 rule on ``fg``), at
       strength 15 (target of Denoise blender, Targets) and 8 (no target)
   * - ``strap-model``
     - a strap four pixels wide at luma 800 and a patch at 0.7 over a
       converged 500 through the engine, shadow, morphology and blender
       models, 150 frames, strength 15, 5x5. Every strap and shadow-class
       pixel within TH (30) of its input, no patch pixel nearer 500 than 350
   * - ``sweep``
     - the fixed-point model against the double model at alpha 1/16, 1/32,
       1/256 and 1/1024
   * - ``test-top``, ``test-stress``, ``accuracy``, ``noise-top``
     - the cases ``top_*`` (random initial state), ``stress_*``,
       ``accuracy_*`` and ``noise_top_*``. The ``_fo10`` cases run with
       ``FETCH_OUTSTANDING`` of 10, and ``noise-top`` also runs the models as
       ``noise-model`` does
   * - ``test-known-plant``
     - ``top_blank_min_64x32`` with a planted fault must be reported as
       failing, not as a known failure (`Known failures`_)
   * - ``blank-sweep``
     - each ``*_blank_chain_*`` case without the stream comparison at the
       table's vertical blanking and up to six lines less, for the least at
       which the input stays level (no overflow, backlog within one line).
       Outside CI
   * - ``top-seeds``
     - every ``top_*`` case from start seeds 1 to 24 (``TOP_SEEDS``), which
       redraw the start state and every random draw of the case, such as
       memory and output timing where the case draws them. Outside CI.
       Seeds 1 to 5 were run in full on the release tree, about 1,600 CPU
       seconds a seed, and seeds 6 to 24 were not run, because of run time.
       Every case passed on each of them except ``top_blank_min_64x32``,
       which failed on every seed for its known reason
   * - ``test-mask-model``
     - the mask model's morphology and class rule against SciPy on 56 random
       inputs of seven sizes, its shadow classes against the NumPy reference
       on 28 frames, and the mask checker on the model's own writes (must
       pass) and on nine planted faults (each must fail)
   * - ``test-video-check``
     - every even prefix of a cut frame up to its longest, with and without a
       next frame whose first beat equals the cut frame's, passes the stream
       comparison and the port check. 14 planted faults in the prefix, the
       completion, the values and the framing fail the comparison, and the
       eight that break the frame structure also the port check
   * - ``test-mask-scipy``
     - SciPy on every complete frame of the ``top_mask_*`` cases from the
       dumps of ``test-top``, known failures left out

``test-denoise`` takes results and classes from ``dv/denoise/denoise_stim.py``
and from the model's own generator, which fails when a kind of pixel or a
feather count has none. The kinds include pixels near the rank-0 mean that
matched slot 1 or 2, initialized pairs, confidence 127 and 128, targets 0 and
4095, pixels within five deviations of slot 0 that matched nothing or with low
confidence, matched pixels outside them, steps of exactly TH and TH + 1 at
every strength, and 51 cut frames around the class marker and the latest cut.
The model's program fails when a pixel misses an output that the specification
states outright (strength 0, mono chroma, a trusted background pixel at
strength 15 with q = 12). Valid and ready are random, and classes are held
back only by the results they depend on. The runs check back-to-back frames,
one ``denoise_fc_eof`` per frame, one pixel per clock within a started line,
``denoise_gate_start`` against the first result beat, and the figures of
Denoise blender, Drain and blanking at widths 64, 130 and 3840 with everything
ready, and fail when a figure is exceeded or none was measured. Six faults
planted in a copy of the model, among them the target left at ``mu_match``,
each fail the run.

``test-stats-gate`` compares ``gate_eng_valid`` and ``gate_fc_ready`` with its
model in every clock, on seeds 1 to 4. Directed cases put the statistics unit,
the blender or both two frames behind, and check that later beats of a frame
pass and that a held first beat enters in the clock after the releasing start.
A run fails unless each unit lags by 0, 1 and 2 frames in every combination
and a reset falls while frames are held. With no beat offered,
``gate_fc_ready`` may take either value while ``sof`` is high and a count is
at two. The gate's checker is left out, because its assertions need two clocks
between a frame's entry and its start and no starts of one unit in consecutive
clocks, which this testbench does not keep.

Top-level cases
---------------

Each case file in ``dv/tests/cases`` names its scene, configuration, injected
faults and checks. Cases start longest first, by ``dv/top/case_costs.txt``.
Every case checks the following:

* The output stream and the records on the model port equal the block
  model's beat by beat (data, ``tuser`` and ``tlast``). A cut model frame may
  send any prefix of whole pairs up to the most that the classifier's
  one-line delay, the morphology window and the blender's alignment let
  through, completed as in Post-engine chain, Denoise blender, Cut frames,
  and its output ends where the next frame's ``tuser`` appears.
* The mask port, served with 8 to 40 clocks of latency per burst, 30% ready
  deassertion on AW and W and valid deassertion on B, keeps the bus
  attributes, 16-byte alignment, no burst across 4 KB, ``wlast`` on the last
  beat, non-empty strobes and no valid in reset or the two cycles after it.
* Inside a line of a model frame, ``m_axis_video_tready`` is high in exactly
  W - 1 clocks from the first beat to ``tlast``. The lowest rate is printed
  with its frame and line. Bypass lines and lines cut by a reset are exempt.
* OVERFLOW equals the beats dropped and DONE_COUNT follows the frames done,
  as described below.
* Every beat that the HDR merge sends to the frame controller equals the
  merge model's beat of that clock (data, ``tuser``, ``tlast`` and the
  merged mark), and the five HDR counters, HDR_FRAME_COUNT and IRQ_STATUS
  bits 10 to 15 equal the merge model's events and commits at the end (`HDR
  merge in the harness`_).
* No 200,000 clocks pass with ``m_axis_video_tready`` high and no beat taken
  while the model still expects beats.

The harness reads the eight event counters, DONE_COUNT and FRAME_COUNT after
every FRAME_DONE and every 10,000 clocks, because no register read is answered
once a watchdog has stopped the run. It prints the first poll that finds
OVERFLOW above zero, and the last poll at a watchdog.

Check names
~~~~~~~~~~~

Every error line of the harness names its check (``ERROR [video] cycle 6702:
...``). A run that ends normally prints the failed checks in one line before
its result, such as ``FAILED CHECKS: backlog`` or ``FAILED CHECKS: none``, and
exits with status 1 when a check failed. A run that stops in an assertion,
crashes or is killed prints no such line. A check that has no name of its own
is named after the harness function that makes it, less its ``check_`` prefix
(``tail``, ``recovered``, ``hdr``).

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Check
     - Fails when
   * - ``video``
     - an output beat differs from the block model's, is missing, or is
       sent beyond the model's beats
   * - ``model``
     - a record written on the model port differs from the block model's,
       or a read or write breaks the model's ordering
   * - ``memory``
     - a record of the memory image at the end differs from the model's
   * - ``mask``, ``mask_port``
     - the mask bursts and zone bank of ``mask: check``, and the mask port's
       bus rules
   * - ``frame_done``, ``frame_start``
     - DONE_COUNT, FRAME_DONE or FRAME_START disagree with the model
       (`Frame done`_)
   * - ``counters``
     - an event counter, its IRQ_STATUS bit or FRAME_COUNT differs from the
       model at the end
   * - ``recovered``, ``tail``
     - the recovery time and the good frames of a tail (`Input overflow`_)
   * - ``backlog``
     - ``max_backlog_growth`` is exceeded
   * - ``watchdog``
     - the run reaches ``max_cycles``
   * - ``output_watchdog``
     - 200,000 clocks pass with ``m_axis_video_tready`` high and no beat
       taken while the model expects beats
   * - ``timeout``
     - a wait of the harness for the block runs out
   * - ``output_port``, ``model_port``, ``input_port``
     - a port breaks its protocol or bus attributes

Known failures
~~~~~~~~~~~~~~

A case that is expected to fail is listed in ``dv/top/KNOWN_FAILING``, one a
line: the case name, the one check that it is expected to fail, and the
reason. It still runs in its target. The runner reports it as ``KNOWN`` only
when the harness exited with status 1, printed its summary, and the summary
names exactly that check. Output checks of the case must pass as well. Any
other end is reported as ``FAIL`` with its reason (further failed checks, no
summary, another exit status or the wall-clock time-out) and fails the
target. A listed case that passes is reported as passing.
``dv/top/coverage_check.py``, ``dv/top/mask_scipy.py`` and
``dv/top/seed_sweep.py`` read the list by case name only. They excuse a listed
case's missing coverage data, its masks that differ from SciPy and, in
``top-seeds``, any failure of it.

``make test-known-plant`` runs ``top_blank_min_64x32`` through the runner
twice with a test-only fault in the harness. ``--plant-expected 2`` changes
the first expected output beat of frame 2 before it is compared, and
``--plant-watchdog 20000`` sets the cycle watchdog to 20,000 clocks. Both runs
also take ``--stop-at-failure``, which ends a run at its first failed check,
so the two take a few seconds. The target passes only when the runner reports
the case as ``FAIL`` and exits non-zero, and the run's log names the planted
check (``video`` or ``watchdog``) among its failed checks.

Case keys
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Key
     - Effect
   * - ``mask: check``
     - every mask and tile burst of every model frame is compared with the
       mask model (address, length, data, order, full strobes), and after
       every FRAME_DONE the words that the frame wrote last and the zone
       bank (ZONE_FRAME, the 16 counts, ZONE_FRAME again). Every mask
       response must come before its frame's FRAME_DONE, and each injected
       error adds one to the expected MASK_ERROR_COUNT
   * - ``overflow``
     - the output is blocked from an idle block on until the FIFO
       overflows. The rise of OVERFLOW must equal the probe's count, above
       zero
   * - ``tail: N hblank=H vblank=V``
     - the recovery time and N good frames (`Input overflow`_)
   * - ``port_check: 1``
     - the output port is checked without the model against Video streams
       and frames, Output stream, as in every case with a tail. A cut frame
       that sends no beat leaves no trace, so a change of frame size is
       followed only where every started frame is done
   * - ``max_backlog_growth``
     - fails when the input beats inside the block at an output start of
       frame exceed those at frame 1 by more than this. A read latency two
       clocks above the minimum blanking's limit fails it at 64x32 within
       100 frames (``test-top``)
   * - ``max_delay_growth``
     - fails when the clocks from a start of frame at the frame controller's
       input to the frame's first output beat exceed those of frame 0 by
       more than this in a later frame. It needs frames sent whole and no
       reset
   * - ``idle_done: 1``
     - the case ends with the input idle after a start of frame that is the
       last beat of its stream. T clocks after the last beat transferred on
       either stream, DONE_COUNT must equal the frames that have ended and
       neither AXI manager may have a transaction open, as after the idle
       time of a tail. The run then ends without waiting for the block to
       drain, and fails unless that start of frame still waits in the merge
   * - ``output_check``
     - the checks of `Output checks`_
   * - ``mask_fg``
     - bounds on the engine's ``fg`` pixels in a rectangle per frame, from
       the block model's results. Every frame of the range must be processed
       in full
   * - ``gain_reads: every``
     - GAIN is read after every frame and compared with the model's. A frame
       without a read, or the comparison off, fails the case
   * - ``zone_swap_reads``
     - ZONE_COUNT of the listed zones is read every four clocks in a window
       of 12 clocks either side of each load of the readable zone bank. The
       window is placed by the distance of the last load from its frame's
       start and shifted by 0, 1, -1 and 2 clocks from frame to frame. A
       probe on the register file's ``stats_regs_zone_valid`` gives the
       clock of each load. Each read must return the mask model's bank after
       the loads made before its first access cycle (Registers, Commit and
       ordering), and the case fails unless reads in the cycle of a load and
       in the cycle after one tell the two banks apart. It needs ``mask:
       check`` and no reset or input fault
   * - ``frame_timing``, ``gap_after``
     - the timing of one frame and the idle clocks after it, down to a start
       of frame in the clock after a cut
   * - ``frame_times``
     - prints the cycles in which each frame's ``tuser`` was taken and sent
   * - ``video: input``
     - model frames are compared with their input, without the blender
   * - ``compare: 0``
     - no model comparison. Lines of a run with bypass frames then count as
       unmatched in the line rate check
   * - ``out_ready``
     - a fixed pattern of ``m_axis_video_tready`` (``period=N low=L
       phase=P``, low in L clocks of every N), and one clock of
       ``tready`` low in the first clock in which the first or the last
       beat of a line (``line_first``, ``line_last``) or of a frame
       (``frame_first``, ``frame_last``) is offered. Each kind asked for
       must have hit a beat
   * - ``out_block``, ``out_block_beat``
     - ``tready`` held low for a number of clocks from an input beat, given
       by frame and beat, or after a number of output beats
   * - ``overflow_max``
     - fails when the input FIFO drops more beats than this
   * - ``line_rate: report``
     - the line rate check prints without failing. No case sets it
   * - ``counter_poll``, ``progress_clocks``
     - the counter poll period and the output watchdog's limit, 0 to turn
       either off
   * - ``reset: F CYCLE [first_cycle] [first_cycle_short]``
     - reset asserted CYCLE clocks after frame F's FRAME_START is seen. With
       ``first_cycle`` a long start of frame and an ID read are offered from
       the release on, the start of frame followed by its partner pixel,
       because the merge holds the first pixel of a pair until the second
       arrives. With ``first_cycle_short`` a short start of frame is offered
       from the release on
   * - ``hdr: stagger=N [short_hblank=H] [short_vblank=V] [short_gap=P]
       [long_gap=P] [short_offset=C]``
     - ``s_axis_short`` sends the frames of the scene's ``.short.raw`` file,
       fitted to the frame size like the long scene. Short line y starts N
       long line periods and C clocks after long line y, and so does the
       short frame. With ``short_hblank`` the short lines are W + H clocks
       apart from the short frame's start on. With
       ``short_vblank`` a short frame starts no earlier than V short line
       periods after the last line period of the one before. ``short_gap``
       and ``long_gap`` put a ``tvalid`` gap of 1 to 3 clocks between the
       two beats of P percent of the pairs, drawn from the seed, and a case
       that asks for gaps fails when none was drawn. Without the key
       ``s_axis_short_tvalid`` stays low
   * - ``between_reg: F ADDR VALUE``
     - written once long frame F's start of frame has been transferred. The
       case fails unless the write completes before the next short start of
       frame
   * - ``hdr_curve: F NAME [ARG]``
     - the 65 knots written before long frame F, each the gain at the
       knot's merged luma Y as Q8.16 rounded half to even: ``reset`` (the
       reset values' power law), ``power G`` (gain (1023 / 16384^G) * Y^(G -
       1)) or ``linear_cube`` (gain 1 up to Y = 256 and (Y / 256)^(-2/3)
       above)
   * - ``random: ... hdr``
     - before every frame also RATIO (one draw in eight over the whole
       field, past the limits), KNEE, SLOPE, GHOST and up to four knots
   * - ``short_fault: F KIND ARGS``
     - the kinds of ``fault`` on short frame F, and ``drop_frame`` (frame F
       not sent), ``extra_frame`` (frame F sent again in the line periods
       that follow its own) and ``drop_line Y``. ``fault`` acts on the long
       stream
   * - ``hdr_check: rounding``
     - every pixel that the merge model merges is also merged in real
       arithmetic. The case fails unless every output is within 1 LSB and
       the signed mean error of luma and of chroma within 0.05 LSB
   * - ``expect_hdr: NAME OP N ...``
     - bounds on the merge model's events at the end (``start``, ``miss``,
       ``long_error``, ``unmerged``, ``short_drop``, ``off_drop``, with
       ``=``, ``>`` or ``>=``), so a case fails when its scenario did not
       happen

A mask burst belongs to the oldest open model frame whose mask image or tile
table holds its first word and has not yet been written there, but never to a
cut frame past the last line that its morphology could send, nor to one that
could send nothing. A cut frame passes when its writes equal those of a prefix
that ends within the pixels whose every input within 2k - 2 rows and columns
arrived (loose by a row with the classifier). A frame in flight at a reset is
not compared.

Cases
~~~~~

Each row gives what the cases drive and what they check beyond the common
checks. The cases ``top_blank_chain_*`` are named by width (64, 640 or 1920)
and square, and ``top_denoise_*`` by scene, color, square and strength.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Drives and checks
   * - ``top_main_mono_64x32``, ``top_main_color_128x32``,
       ``top_main_shadows_64x32``, ``top_random_config``, ``top_registers``,
       ``top_hold``, ``top_random_init``, ``top_random_init_seed9``
     - the main path, fast learning, a new configuration every frame, the
       register map, the hold bit and further random start states
   * - ``top_zone_swap_reads``
     - zone count reads around each zone bank load of 16 frames of blobs,
       in the cycle of the load and in the cycle after it
   * - ``top_field_limits``
     - ALPHA and K2 of 0, VAR_MAX below VAR_MIN, INIT_VAR below both, a
       TRACK_CLAMP with LO above one and HI below one. The gain stays at one
       through a +30% step
   * - ``top_chroma_drift``
     - Cb from 512 to 532 at alpha 1/1024, the chroma mean within half of
       the specification's formula
   * - ``top_input_errors``, ``top_cut_stress``, ``top_cut_tlast``,
       ``top_first_frame_faults``
     - every input length fault and cut, under memory stress and in the
       first frame. An output line cut in mid-line ends with ``tlast``
   * - ``top_first_frame_cut_short``
     - the first frame after reset and the first model frame after a bypass
       run are cut ten pixels into line 0, so each writes a single burst, and
       the frame after each is read under the fence
   * - ``top_read_error``, ``top_write_error``, ``top_late_write_cut``,
       ``top_cut_invalidate``
     - SLVERR and DECERR on single bursts, and late write responses of cut
       frames with model resets, the next frame waiting for the fence
   * - ``top_write_error_last``
     - SLVERR on the last line of frames 0 to 4, with write responses 800 to
       1,000 clocks late, so each frame closes after its output. The
       top-level checker asserts that at every FRAME_DONE each write error
       of every frame that the writeback has closed has reached the register
       file
   * - ``top_write_error_cut_64x32``, ``top_write_error_cut_66x32``
     - SLVERR on the last write burst of a cut frame, which leaves the
       complement of its data. The frame is cut 20 pixels into line 17 inside
       that burst, or at 66 pixels (33 records a line) 32 pixels into line
       16 at the burst's end, so that the cut marker follows the burst
       alone. The next frame must initialize every pair of the cut line
   * - ``top_done_idle_start_off``, ``top_done_idle_start_off_bypass``,
       ``top_done_idle_start_on``, ``top_done_idle_start_on_bypass``
     - ``idle_done`` after a frame that stops without ``tlast`` after an odd
       or even number of beats and a start of frame as the stream's last
       beat, on the long stream with HDR off and on the short stream with
       HDR on, in model and bypass frames of 72x37 to 116x38
   * - ``top_seq_alias_128``, ``top_seq_alias_255``, ``top_seq_alias_511``
     - a bypass run of 128, 255 or 511 frames, then a cut model frame with
       writes answered 600 to 800 clocks late, which the next model frame
       waits for before it reads
   * - ``top_zone_reset_cut``, ``top_zone_freeze_pairs``,
       ``top_zone_reset_pairs``, ``top_zone_count_pairs``
     - zones frozen, reset and counted with corners that split pairs, are
       inverted, lie past the edge or move, and a zone reset committed with
       a frame cut before the zone ends
   * - ``top_reset_mid``, ``top_reset_ports``
     - reset in mid-traffic with an access on every port in the first cycle
       after, and every port idle during reset
   * - ``top_bypass``, ``top_bypass_cut_stall``
     - bypass frames with the model port idle, then a model frame that
       initializes every pair, and a stalled cut bypass frame, which the
       next model frame waits for
   * - ``top_bypass_after_cut``, ``top_bypass_after_cut_1920_5x5``,
       ``top_bypass_after_cut_640_5x5``, ``top_bypass_after_cut_1920_3x3``,
       ``top_bypass_after_cut_stall``
     - model frames cut while the chain holds several lines, each followed
       at once by a bypass frame that waits for the chain to empty even
       where the cut frame's FRAME_DONE comes first. Lines are 3W to 8W
       clocks apart or at a quarter of the pixel rate, because lines back to
       back would overflow the FIFO during the wait
   * - ``top_model_after_bypass_early``, ``top_model_after_bypass_late``,
       ``top_model_after_bypass_640``
     - cut bypass frames followed at once by a model frame, with the output
       stalled around the cut and the completion
   * - ``top_out_stall_128x64``, ``top_out_stall_640x32``
     - 30% ``m_axis_video_tready`` deassertion at line periods that cover
       it. No overflow
   * - ``top_ready_alternate``, ``top_ready_every7``,
       ``top_ready_every3_latency``, ``top_ready_line_first``,
       ``top_ready_line_last``, ``top_ready_line_edges``,
       ``top_ready_frame_edges``, ``top_ready_long_stall``,
       ``top_ready_cut_edges``, ``top_ready_bypass_edges``
     - ``m_axis_video_tready`` low in every second clock, in one clock of
       every seven, four or three, for one clock at the first or last beat
       of a line or frame, also around cut frames and between model and
       bypass frames, and for long stalls at input and output beats, with
       30% ready deassertion and random latency on both managers (reads up
       to 480 clocks in ``top_ready_every3_latency``). Line periods cover
       the lost clocks, and no beat may be dropped
   * - ``top_hold_commit_640``, ``top_hold_reset``
     - a complete 640x32 frame, two frames cut after two and three pixels,
       and a complete frame that waits at the engine's input for the
       statistics unit. The next frame's settings are written during the
       wait, or a reset falls in it with a start of frame and a register
       read in the first cycle after the release. The second group of
       ``top_hold_commit_640`` stalls the output from the first cut frame on
   * - ``top_out_overflow``
     - the output blocked while three 128x64 frames are sent, so that the
       frame that lost beats is cut by the next, with a tail
   * - ``top_out_cut_chain_full``, ``top_out_reset_chain_full``
     - cuts and a reset while the chain holds several lines of a
       back-pressured frame
   * - ``top_gate_blender_late``, ``top_gate_blender_runs``,
       ``top_gate_blender_runs6``
     - short cut frames after a wide frame while the blender drains, and
       runs of them with pauses below the FRAME_DONE wait of Video streams
       and frames, Minimum blanking, so that the FIFO overflows. Tail
   * - ``top_blank_chain_*``, ``stress_blank_chain_3840x32_3x3``,
       ``stress_blank_chain_3840x32_5x5``
     - each entry of the blanking table (Post-engine chain, Denoise blender,
       Drain and blanking) with no horizontal blanking. No overflow, input
       within one line
   * - ``top_mask_b1000_64x32_3x3``, ``top_mask_b1000_64x32_5x5``,
       ``top_mask_b1000_64x2160_3x3``, ``top_mask_b1000_64x2160_5x5``
     - every mask response exactly 1,000 clocks after its burst's last W
       beat, at the table's vertical blanking for 64 pixels, in 40 frames of
       64x32 and two of 64x2160, with model reads and write responses at 100
       clocks. No overflow, and ``max_delay_growth`` of one line (64 clocks,
       the beats that ``max_backlog_growth`` allows)
   * - ``top_blank_min_64x32``, ``top_blank_min_3840x32``,
       ``stress_blank_min_3840x32``, ``stress_blank_min_3840x32_vblank``,
       ``stress_blank_min_64x32_vblank``
     - below the blanking table on purpose, with overflow and a tail: 3
       clocks after every line, no vertical blanking and 135-clock read
       latency (the first three), or one or two lines of vertical blanking
       only at 480 and 167 clocks. All but ``top_blank_min_3840x32`` fail
       their backlog check and no other (`Known failures`_)
   * - ``stress_random_latency``, ``stress_random_latency_mask``
     - 3840x32 at the 4K30 line timing, latencies of 400 to 2,000 ns and
       30% ready deassertion, in the second case on both managers
   * - ``stress_const_1900``, ``stress_const_1900_fo10``,
       ``stress_const_2000_fo10``, ``stress_const_2000_fo8``
     - a constant read latency of 1.9 us, or of 2.0 us with ten reads in
       flight, with no overflow. At 2.0 us with eight, beyond the
       specification's limit, the overflow is counted, and the tail's lines
       of 6,240 clocks let the fetch keep up
   * - ``accuracy_alpha_16``, ``accuracy_alpha_32``, ``accuracy_alpha_256``,
       ``accuracy_alpha_1024``
     - 300 frames of a static 64x32 scene with 6 LSB noise and tracking off,
       bias and mask disagreement over the last 50 frames against the
       double-precision model
   * - ``noise_top_mono``, ``noise_top_color``
     - a static 64x32 scene with 6 LSB luma and chroma noise, alpha 1/32,
       strength 15, 3x3, ``noise`` over frames 100 to 139
   * - ``top_track_static``, ``top_track_up``, ``top_track_down``,
       ``top_track_dark_walker``, ``top_track_frozen``
     - gain exactly one on a static scene, +30% and -30% steps followed in
       one frame, no gain from a dark walker over a tenth of the frame, a
       frozen zone under a step
   * - ``top_track_cut_repeat_up``, ``top_track_cut_repeat_down``,
       ``top_track_cut_steps``, ``top_track_cut_color``
     - cuts of every kind around steps. GAIN after every frame equals the
       model's, step frames lie within the step (the step of 1.2 after the
       cut in ``top_track_cut_steps`` within 3%, 0x4A7F to 0x4F1B), and the
       log lists the model's init line after every cut
   * - ``top_track_cut_fresh``
     - cuts with fresh lines pending, and a step with tracking off.
       ``gain_reads: every``, stepped frames within 3% and the others at
       exactly one. A block model without the fresh line rule fails it
   * - ``top_mask_blobs_64x32``, ``top_mask_blobs_64x32_5x5``,
       ``top_mask_blobs_130x33``, ``top_mask_blobs_130x32_5x5``,
       ``top_mask_walkers_128x32``, ``top_mask_shadows_64x32``,
       ``top_mask_strip_3840x32``
     - 5% to 60% foreground, both squares, zones of every overlap and size,
       odd sizes, bursts split at 4 KB, and 60 tiles per row
   * - ``top_mask_random_config``
     - size, zones, banks, stride, square and bases redrawn every frame,
       with bypass frames and model resets
   * - ``top_mask_cuts``, ``top_mask_cut_tile_row``, ``top_mask_cut_runs``
     - cuts within a line, in the first line and at the tile row boundary,
       and runs of short cut frames
   * - ``top_mask_stall``, ``top_mask_errors``, ``top_mask_done_timing``,
       ``top_mask_bypass``, ``top_mask_reset_mid``
     - a stalled mask port, SLVERR and DECERR on mask and tile bursts, late
       last responses, bypass frames between model frames, and reset with
       mask writes in flight
   * - ``top_mask_shadow_class_color``, ``top_mask_shadow_class_mono``,
       ``top_mask_shadow_class_walkers``
     - shadow classes in color and mono. The other mask cases run with
       SHADOW_EN clear
   * - ``top_denoise_walkers_*``, ``top_denoise_shadows_*``
     - suppression on and off, strengths 0, 8 and 15. ``identity`` at
       strength 0, C equal to the input in mono, and ``within class=shadow``
       with suppression on
   * - ``top_denoise_strap_5x5``
     - the strap and patch of ``strap-model`` entering in frame 60, with
       ``within`` on the strap from frame 60 and on the shadow class
   * - ``top_denoise_random_chain``, ``top_denoise_random_chain_mono``,
       ``top_denoise_random_s0``
     - the chain's settings, frame size and bypass redrawn every frame, and
       at strength 0 with ``identity``
   * - ``top_left_object``, ``top_chroma_box``
     - a red box (Cb 480, Cr 700) put down on a grey floor at the reset
       values, and a box whose Cr steps from 512 to 560, foreground for the
       frames given under `Absorption time`_
   * - ``top_color_switch``, ``top_color_light_up``
     - MODE.COLOR set where a mono source turns to color, with no pixel
       foreground after the first frame, and a +30% step on color patches,
       with GAIN within 0x5000 to 0x5600 and no foreground in the next
       frame
   * - ``top_hdr_stagger1_*``, ``top_hdr_stagger8_*``,
       ``top_hdr_stagger15_*``, ``top_hdr_window_walker``
     - HDR on at staggers of 1, 8 and 15 lines at 64x32 and 3840x32, mono and
       color, and a window that clips the long exposure with a walker that
       moves between the exposures, so that the ghost rule acts
   * - ``top_hdr_track_up``, ``top_hdr_track_up_cube``
     - a 30% lighting step with the reset curve, with GAIN within 0x478D to
       0x4A31 (the square root of the bounds without HDR), and with a curve
       linear to 256 and a cube root above, with GAIN as the model predicts
   * - ``top_hdr_stagger17``, ``top_hdr_short_drop_line``,
       ``top_hdr_short_drop_frame``, ``top_hdr_short_extra_frame``,
       ``top_hdr_short_lines``, ``top_hdr_slot_race``,
       ``top_hdr_slot_race_edge``
     - a stagger past the ring, a missing short line and frame, an extra short
       frame, short lines longer and shorter than the long ones, and long line
       y + 16 claiming the slot of short line y in and a clock after the
       clock of its last pixel, each with its event counts
   * - ``top_hdr_long_no_tlast``, ``top_hdr_long_early_tlast``,
       ``top_hdr_long_past_max``, ``top_hdr_height33``,
       ``top_hdr_cut_then_short``, ``top_hdr_same_clock``
     - long line faults mid-frame followed by a good frame, height 33 at a
       vertical blanking below the stagger, a cut long frame followed by a
       short long frame while the short stream sends whole frames, and long
       and short starts of frame in one clock
   * - ``top_hdr_toggle_*``, ``top_hdr_on_mid_short``, ``top_hdr_bypass``,
       ``top_hdr_settings_between``, ``top_hdr_random_config``
     - HDR toggled every frame and every other frame at the minimum blanking
       with staggers 1 and 15, HDR turned on mid short frame, HDR with full
       bypass, and HDR and engine settings written every frame with HOLD
       released between the two commit instants
   * - ``top_hdr_reset_long``, ``top_hdr_reset_short``,
       ``top_hdr_reset_first_beat``
     - reset while only one stream sends, and a beat on each stream in the
       first clock after reset
   * - ``top_hdr_gaps``, ``top_hdr_short_blank_fast``,
       ``top_hdr_short_blank_slow``, ``top_hdr_smoke_*``
     - ``tvalid`` gaps inside pairs on both streams, a short stream with its
       own blanking, HDR off with the short stream running, and an overflow of
       the input FIFO with HDR on
   * - ``top_hdr_rounding``, ``top_hdr_curve_extremes``
     - the ramp scene with full bypass and ``hdr_check: rounding`` (every
       merged output within 1 LSB of the double-precision merge, mean error
       within 0.05 LSB), and tone curves at the ends of the gain range

Output checks
~~~~~~~~~~~~~

A case with ``output_check`` lines has its accepted input beats, output beats
and written masks dumped, and ``dv/top/output_checks.py`` checks the output
against them without the block model. The case fails when a check fails or
cannot run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Condition
   * - ``identity``
     - every output pixel has the Y and C of its input beat, and a position
       that no input beat of its line reached is padding. With
       ``plane=chroma`` only C is compared. Used on cases without cut frames
   * - ``noise from=F means=NAME``
     - output noise power relative to the input's, both against the scene's
       noise-free planes, on the pixels that the mask memory holds as
       background in frames F on, within the target of ``noise-model``
   * - ``within from=F columns=X0:X1``
     - Y, and C in color mode, of every pixel of those columns in frames F
       on is sent within TH = 2 * strength of its input
   * - ``within class=shadow``
     - the same for every pixel that the mask memory holds as shadow

Input overflow
~~~~~~~~~~~~~~

The top-level build binds a probe into the frame controller. In every clock in
which ``overflow_d`` is high (`Video streams and frames`, Input FIFO and
overflow), the probe calls the harness through DPI-C, which leaves that beat
out of the block model's input and adds one to the expected OVERFLOW. A frame
with dropped beats is compared like any other, and no case restarts the model
from the memory image. A probe call in a clock in which the merge model sends
no beat to the frame controller fails the case. A netlist has no frame
controller to bind to, so a gate-level run that overflows fails on OVERFLOW.

A tail leaves the input idle for the recovery time ``T`` of Video streams and
frames, Completion with the input idle, and then sends N good frames (at least
four) of the case's size. The harness takes ``P`` over the last 4,096 kept
beats, ``F`` as four more than their starts of frame, and the largest width,
kernel and read latency of the run for ``D``, also for
``stress_const_2000_fo8``, whose 720 clocks lie beyond the 480 for which ``T``
is stated. At the end of ``T`` DONE_COUNT must equal the frames that the model
has ended, and neither AXI manager may have a transaction open. A frame left
open by dropped beats ends at the tail's first start of frame, and every
earlier frame must be done within ``T`` of it, so the output watchdog is
paused from the end of the case's own frames to the tail's first beat. The
good frames must not overflow and must match the model. Every case that
overflows has a tail and ``mask: check``.

HDR merge in the harness
~~~~~~~~~~~~~~~~~~~~~~~~

The beats that both input streams transfer in a clock go into the merge model
with the HDR shadow and CTRL.HOLD as they stand before an APB write that
completes in that clock. The merge model's output beats reach the frame
controller's FIFO in the clock that the model gives them. These beats drive
the commit of the engine registers at a beat with ``tuser``, the block
model's input with the merge's mark, the overflow probe, ``out_block`` and
the recovery time's terms. The HDR registers commit exactly at the long start of frame inside the
merge model, so they are exempt from the rule that no configuration write
completes between a start of frame entering the frame controller and its
FRAME_START being seen.

A probe bound into the merge (``egb_hdr``) reports every beat on its output
to the frame controller through DPI-C, and each must equal the merge model's
beat of the same clock, so the merge is compared beat by beat and clock by
clock ahead of the engine. A build without the probe, such as the netlist's,
prints that this comparison did not run.

A short frame is placed on its clock edges when its long frame's first beat
is offered. In cases that write registers between frames, the next long frame
is sent once every start of frame of the last long frame and of its short
frame has left the merge and FRAME_START has been seen for every start of
frame that the frame controller received. A pixel that waits for its partner
after both streams have stopped does not keep the run from draining.

A start of frame that waits in the merge model for its partner after its
stream has stopped cuts the open frame and starts none (Video streams and
frames, Lines and frames). With ``idle_done`` the block model takes such a
cut D + 2 clocks after the beat was transferred, once every earlier beat
has left the merge model.

Frame done
~~~~~~~~~~

Frames that end a few clocks apart set FRAME_DONE once, so the harness counts
frames with DONE_COUNT. After every status read that finds FRAME_DONE it
clears the bit and only then reads DONE_COUNT, so that a frame done between
the two accesses is either counted or sets the bit again. Each such read must
stand for at least one frame. The count must never fall or exceed the frames
started, the run drains only once it reaches the frames that the model has
ended, and at the end it must equal them. FRAME_START merges the same way and
is only bounded by the model's starts, while FRAME_COUNT gives their exact
number.

Absorption time
~~~~~~~~~~~~~~~

An object put down on a converged background replaces slot 2 with weight
w_init, and the background weight w_b = (1 - alpha) / (1 - alpha + w_init)
then falls by (1 - alpha) per frame. The object is background by luma from the
first frame k after its arrival with w_b (1 - alpha)^(k - 1) < T, which is k =
11 at the reset values (alpha = 1/32, T = 0.7, w_init = 0.05, so w_b = 0.951).
A colored pair stays foreground until q0 (1 - alpha)^(2j) <= ``chroma_thresh``
after j frames, q0 being the squared chroma distance at the start.

The box of ``top_left_object`` (q0 = 32^2 + 188^2 = 36,368, threshold 400, j =
72, 83 frames in all) is put down at frame 20 and must be foreground from
frame 20 to 101 and wholly background from frame 103 on. Frame 102 lies within
0.2% of the threshold and is only compared bit for bit. The box of
``top_chroma_box`` (q0 = 48^2, j = 28) is background by luma throughout,
foreground up to frame 27 after the step and background from frame 28.

Cover points
------------

The engine testbench fails when one of these cover points is never reached:

* initialization by the line map, by a read error, by count 0 and with
  padding in the pair, and by the init line alone
* half pair, mono and color pairs, fast rate, frozen and padding pixels,
  luma at 0 and 1023, stable samples
* gain above and below one, and under a gain other than one the pairs before
  the fresh line, from it up to the init line, at or beyond the init line,
  and before the init line with the fresh line at or beyond it
  (``fresh_before``, ``fresh_inside``, ``fresh_beyond``, ``fresh_empty``)
* a match at each rank, no match with and without replacement, a pixel within
  five deviations of slot 0 that matched nothing, a matched pixel outside
  them, foreground by chroma, weights reaching one
* a cut after an odd pixel and at a line end
* a written record out of order when slot 0 is read at full precision, and
  one of those where the clamp of slot 0's coarse variance decided the order

The DMA testbench reaches its cover points through directed cases: bursts
split at 4 KB and straddling lines (widths 66, 130 and 3840 at a base 64 bytes
below a page), a final half beat, reads held by the fence and released by
closure, and read and write errors.

The top-level cover points are the ``cover property`` statements of
``egb_top_cover``, bound to ``egb_top`` in the coverage build alone
(``rtl/egb_cover.f``).

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Cover point
     - Event
   * - ``cover_cut_line_start``, ``cover_cut_first_pixel``,
       ``cover_cut_mid_line``, ``cover_cut_line_end``
     - a model frame cut at a line boundary, after pixel 0, after pixel x
       with 0 < x < W - 2, and after pixel W - 2
   * - ``cover_bypass_frame``, ``cover_bypass_output``,
       ``cover_bypass_padding``, ``cover_bypass_cut_mid_line``
     - a bypass frame starting at the frame controller, its first beat at the
       port, a short line of it padded, and a cut inside a line
   * - ``cover_event_*`` (ten points), ``cover_irq``
     - each interrupt cause pulses its event, and ``irq`` is asserted
   * - ``cover_padding_pixel``, ``cover_initialized_pixel``,
       ``cover_read_error_record``
     - a padding pixel of a model frame, a pixel marked for initialization
       and a record with a read error at the engine
   * - ``cover_line_done_error``
     - the writeback reports a line with a write error to the line map
   * - ``cover_read_error_beat``, ``cover_write_error_response``,
       ``cover_mask_error_response``
     - SLVERR or DECERR on a model read beat, a model write response and a
       mask write response
   * - ``cover_fence_held_closure``
     - a frame's first read burst accepted after waiting for the previous
       frame to close
   * - ``cover_fence_read_behind_open``
     - a read burst accepted while the fence shows the previous frame open,
       which only the ``lines_done`` rule allows
   * - ``cover_read_burst_page_split``, ``cover_write_burst_page_split``
     - a read or write burst shorter than 16 beats ends on a 4 KB page
   * - ``cover_read_burst_straddles_line``
     - a read burst holds records of two lines
   * - ``cover_write_half_beat``
     - the last write beat of a burst carries one record (``wstrb`` of
       ``64'h0000_0000_FFFF_FFFF``)

Coverage
--------

``make coverage`` runs every ``top_*`` case on a Verilator build of the
harness (``--assert --coverage-line --coverage-user``), because the simulator
counts no coverage, so these cases run twice in ``make ci``. A failing case
outside the known failures stops the run, and ``dv/top/coverage_check.py``
then checks the merged data (``build/top/cov/top.dat``) and its lcov file.

The figures cover ``rtl/*.sv``, not ``rtl/chk``. A line is covered when its
count is not zero. A branch is a ``BRDA`` record, written for every point of a
line that holds more than one (arms of an ``if`` or conditional operator,
statement blocks of one line), merged over instances and covered when reached
once, as lcov counts it. A case item on a line of its own counts as a line
only. The converter's own ``BRH`` total needs 10 hits and does not merge
instances, so it is printed but not checked.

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
     - every point reached, and every labelled ``cover property`` of the
       module found in the data
   * - coverage data
     - present for every case of the run other than the known failures

A missing or unreadable file, an unrecognized record, or a design or cover
module without points fails the check. The script prints both figures, the
files below 90%, the exclusions and the count of every cover point. An
exclusion (``FILE:FIRST[-LAST]`` and a reason in
``dv/top/coverage_exclusions.txt``) removes that range from both figures, and
one without a reason or without a coverage point in its range fails the check.
The list is empty.

Planted faults
--------------

``make mutants`` applies each one-line fault of ``dv/mutants/mutants.tsv`` to
its own copy of the design and runs the row's target on it. A row is caught
when the target fails by a mismatch, an assertion or a cycle watchdog. A row
that does not build, or whose line is gone, is dropped, and a moved line is
found by its text where that text occurs once. A run that reaches the
20-minute limit is a survivor, as is a top-level run whose failing cases all
reached the runner's 600-second limit. A survivor must be proved equivalent,
waived with its reason or listed as open in ``dv/mutants/resolved.tsv``. The
run fails on any other survivor, or when the design without a fault fails a
row's target.

``dv/mutants/draw.sh`` draws rows from a named seed among the lines that hold
one of a fixed list of operators, half of them control lines (one kind only
with ``KIND``, part of a file with ``LINES``). In ``egb_top`` only the output
port's valid, end-of-frame and idle joins hold such an operator.

Each job keeps one copy of the tree, takes rows in turn (top-level rows
first), and touches a file when its fault is taken out, so that make rebuilds
what it went into. The simulator's harnesses are built from an empty folder
for every row, because incremental rebuilds can stop at the link.

Every row runs the test of its unit, except those below.
``mutant-test-top-chain`` runs ``top_main_mono_64x32``, ``top_bypass`` and
``top_mask_cuts``, ``mutant-test-top-frame`` runs ``top_main_mono_64x32``,
``top_input_errors`` and ``top_first_frame_faults``, and
``mutant-test-top-gate`` runs ``top_gate_blender_late``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rows and target
     - Lines, and what catches them
   * - M25, M28, M32, ``mutant-test-top-frame``
     - frame controller, top-level cases
   * - M48 to M51, ``mutant-test-shadow``
     - shadow classifier, ``test-shadow`` and ``test-shadow-model``
   * - M30, ``mutant-test-top-chain``
     - output stage, the target's three cases
   * - M56 to M59, ``mutant-test-denoise`` (``test-denoise``)
     - denoise blender. M56 and M59 fail on the video, M58 on the checker's
       assertion that a pair meets the candidates of its own position, M57
       on that assertion or the watchdog. Without the checker (``make
       test-denoise DENOISE_CHECKER=``) M57 and M58 fail on the video or the
       watchdog
   * - M60 to M67, ``mutant-test-top-chain``
     - control lines of ``egb_mask_fork`` (seed ``mask_fork1``) and the
       blender queue and credit join of ``egb_stats_fork`` (seed
       ``stats_fork1``), fork checker assertions in ``top_main_mono_64x32``
       and ``top_bypass``
   * - M68, ``mutant-test-top-gate``
     - hold term of the second count of ``egb_stats_gate`` (seed
       ``stats_gate1``), the gate checker ("more than two frames ahead of
       the chain") and ``test-stats-gate`` on all four seeds
   * - M69, ``test-stats-gate``
     - register of that count (seed ``stats_gate2``), all four seeds, among
       them the directed case with the blender two frames behind
   * - M70, M71, ``mutant-test-top-chain``
     - output port's valid and idle joins in ``egb_top`` (seed ``top1``). M70
       is caught by the output watchdog in all three cases, and M71 is
       waived (below)

A row given as proved equivalent in ``dv/mutants/resolved.tsv`` is not
simulated. Its proof runs in ``make mutants`` and fails the run when it does
not pass, and each proof has a control, a copy with a known difference that
must fail.

.. list-table::
   :header-rows: 1
   :widths: 12 26 62

   * - Row
     - Proof
     - Method
   * - M19
     - ``mutant-equiv-m19``
     - equivalence of the faulty fetch from the state after one reset cycle,
       with the buffer RAMs as boxes
   * - M27
     - ``mutant-equiv-m27``
     - equivalence at the top level, with the blender, the FIFOs and the
       zone lookup as boxes like the other units that never see the fetch's
       snapshot
   * - M29
     - ``mutant-equiv-m29``
     - two facts on the frame controller by k-induction, below
   * - M31
     - ``mutant-equiv-m31``
     - equivalence on the output stage, which alone serves bypass frames
   * - M42
     - ``mutant-equiv-m42``
     - equivalence of the faulty register file, each register proved alone

M29 sets the line map's guard at reset, and the guard reaches the engine only
as ``init`` of a beat. The proof shows that no beat reaches the engine before
the first invalidation after reset, at depth 2 with proved helpers that keep
every frame and beat before it a bypass one, and that from then on the faulty
map answers like the design's. One control of ``mutant-equiv-m29`` resets the
model-seen flag high, which fails the proof and, without the helpers, lets a
beat reach the engine 10 clocks after reset. The other, a guard that an
invalidation leaves clear, must answer differently within 6 clocks.

M71 reports the output idle when either the output stage or the blender is
idle, where the design requires both. The top-level checker asserts the wait
of Video streams and frames, Full bypass, and that the two never both hold
beats. Frame controllers without parts of that wait stop on these assertions
in ``top_bypass_cut_stall``, ``top_bypass_after_cut`` and a copy of
``top_bypass`` with write responses 3,000 to 4,000 clocks late, but M71 passes
every top-level case. The controller also waits for FRAME_DONE of every
earlier frame, and a unit ends a frame only once it is empty, so both units
are then idle and the fault's OR gives the design's AND. The specification
does not require that order, so the join stays, and the row is waived because the argument is not
proved.

M38 plants the same fault on the same line as M01, because the draw does not
skip lines that the table already holds. Eight rows are dropped, because the
RTL holds none of their lines: M33, M35 (engine) and M39 (tracker) since the
engine and the tracker were restaged, and M47 (morphology), M78, M79, M81
(engine) and M89 (statistics) since those units take their inputs through skid
buffers. They stay in the table. The lines of M61, M62 (mask fork) and M87
(shadow classifier) moved with the skid buffers to places where their text
occurs twice in the file, so their rows give the new line numbers. No rows
have been drawn on the skid buffers themselves. M52 to M54 are caught by the
statistics testbench's cycle watchdog, after it has already reported mismatches. M69 is caught only by
``test-stats-gate``. No top-level case can catch it, because at the top the
blender takes a frame's first result before the statistics unit takes the
frame's first beat. The statistics unit waits for the morphology's 2k - 2
lines, and the classifier's queue runs at most ``OUT_CREDITS`` results ahead
of the blender's, so the blender's count is at two only while the statistics
count is at two as well, and losing it never changes the hold.

M68 is caught at the top only by the gate checker's assertion. By the units'
figures the statistics unit falls two frames behind only when the frames
after a wide one are cut within fewer pixels than the classifier's line and
the chain entry's queue hold, and such a frame sends no pixel to the output,
the mask or the zone counts. A broken hold therefore changes nothing at the
ports, and in a copy built without the checkers (outside make)
``top_hold_commit_640`` and ``top_gate_blender_late`` pass with M68.

M18 resets the fetch's cut flag high. Only a start with ``fc_fetch_prev_cut``
set reads the flag, and every start that takes effect clears it. The first
start after reset follows no frame, so Model memory traffic, Frames and cuts
gives it ``fc_fetch_prev_cut`` low, and it clears the faulty value before any
start can read it. ``test-dma`` passes with the fault, and the row is waived
because this argument is not proved either.

Measurements beside the targets
-------------------------------

The figures below have no target, or come from cases that run below the
blanking table on purpose. Figures measured against targets are given in
`Eggplant-BGS`, Results. Every run below that drops beats is bit exact given
the dropped beats, and every ended frame is done within the recovery time,
except in ``blank-sweep``, which compares no stream and has no tail.

.. list-table::
   :header-rows: 1
   :widths: 44 40 16

   * - Run
     - Measured
     - Make target
   * - fetch records per clock with the engine asking every second clock
       (0.5 is full rate, 0.36 the 4K30 line average), 8 reads in flight
     - 0.41 to 0.43 under stress, 0.36 at 1.9 us, 0.34 at 2.0 us
     - ``test-dma``
   * - the same with 10 reads in flight
     - 0.50, 0.45, 0.43
     - ``test-dma``
   * - largest drain figures of Denoise blender, Drain and blanking
     - 2W + 21, W + 5 and 2W + 22
     - ``test-denoise``
   * - ``stress_const_2000_fo8`` after its overflow
     - 7,380 beats dropped, four good frames bit exact
     - ``test-stress``
   * - ``top_blank_min_64x32``
     - 709 beats inside the block at frame 1, 61,524 at most, 7,201 dropped
     - ``test-top``
   * - ``stress_blank_min_64x32_vblank``
     - 772 beats inside the block at frame 1, 14,745 at most, 1,791 dropped
     - ``test-stress``
   * - ``stress_blank_min_3840x32``
     - 35,184 beats inside the block at frame 1, 207,791 at most, 41,405
       dropped
     - ``test-stress``
   * - ``stress_blank_min_3840x32_vblank``
     - 31,575 beats inside the block at frame 1, 86,303 at most, 51,114
       dropped
     - ``test-stress``
   * - ``top_blank_min_3840x32``
     - 3,558 beats dropped, passes
     - ``test-top``
   * - ``stress_blank_chain_3840x32_3x3`` and ``_5x5`` at 6 and 7 lines
     - 27,305 to 27,320 and 42,665 to 42,680 beats inside the block at an
       output start of frame
     - ``test-stress``
   * - least vertical blanking at which the input stays level, no
       horizontal blanking, either square
     - 2 lines at 640, 1920 and 3840 pixels. At 64 pixels level down to 8
       (3x3) and 9 (5x5) lines, the lowest tried
     - ``blank-sweep``
   * - one line of vertical blanking, no horizontal blanking
     - falls behind by about a line per frame at 640 and 1920 pixels and by
       3 (3x3) and 5 (5x5) lines per frame at 3840, with overflow within
       four frames at 1920 and 3840 pixels
     - ``blank-sweep``
   * - first output beat of a bypass frame after a model frame cut around
       line 20, 1920x32 (``top_bypass_after_cut_1920_*``)
     - 18,031 to 20,612 clocks after its start of frame with 5x5
       morphology, 10,391 to 12,932 with 3x3
     - ``test-top``

The blanking table of the specification is a bound taken from the units'
figures, not a measured least value. ``blank-sweep`` runs without the stream
comparison and tries at most six lines below the table, so the least blanking
at 64 pixels is not known.

Protocol model
--------------

``make model`` checks a protocol model of the fetch, the writeback and the
line fence (``dv/murphi/fence.m``) by explicit state enumeration with rumur,
outside CI. Its sizes and the properties that it checks are given in Model
memory traffic, Murphi model. Records stand in for beats and bursts move as a
whole, which keeps a run within five minutes, so the model leaves out beats,
strobes, errors, line reports, reset, size changes and liveness beyond
deadlock. Variant 0 is the design and must pass. Each of the five other
variants is a rejected alternative and must fail with its expected error.
Variants 4 and 5 can stop at either of two errors, depending on the thread
that reaches one first.

.. list-table::
   :header-rows: 1
   :widths: 10 50 40

   * - Variant
     - Alternative
     - Expected error
   * - 1
     - no release by a newer fence frame
     - deadlock
   * - 2
     - watermark compared with the first line of a burst
     - "a later frame read a record before this frame's write landed"
   * - 3
     - a change of base does not wait for closure
     - as variant 2
   * - 4
     - the fence moves to a new frame at its first record, not its first B
     - deadlock, or as variant 2
   * - 5
     - the fetch drops nothing at a cut
     - "engine took a record of another frame" or "read data for a frame the
       fetch is not reading"

The design variant finds no error in 13,044,016 states (118 s), and each
alternative fails with its expected error (``model``).

Netlist runs
------------

``make gate-top`` runs ``top_main_mono_64x32`` in the top-level harness on
the synthesized netlist of the block, from a random start state in which
every unknown bit takes a random value. ``make gate-reset`` starts the
netlist from unknown values, holds reset for 16 clocks, runs 256 clocks and
checks that every control output is known on leaving reset. Both use the RAM
models in ``dv/gate``, because the platform's model of the RAM macros gives x
in idle cycles. A netlist has no frame controller to bind the overflow probe
to, so a gate-level run that overflows fails on OVERFLOW.

``make equiv-unit UNIT=...`` proves the netlist of one unit, synthesized as
for its layout, equivalent to its RTL, and ``make pnr`` proves every routed
netlist equivalent in the same way. The proof fails on a reference that holds
an x and never takes an x as don't care, so these two runs, both outside CI,
are the only checks that the RTL reads no array past its end and holds no x
constant. Registers may power up in any state that the RTL can take. No clock
crossing is checked, because the block has one clock. Design rules are
checked only by the router, because neither the platform's KLayout deck nor
LVS is run.

CI run time
-----------

``.ci/run`` installs what the tests need and runs ``make ci`` with one job
per core. ``make ci`` runs ``mutants``, ``formal``, ``formal-faults``,
``coverage``, ``test``, ``lint`` and ``elab``, the longest first, and the case
runner, the planted-fault runner and the formal fault checks take their job
slots from make's jobserver. Every recipe line runs through
``dv/common/cpu_shell.sh``, which adds the line's CPU time (user and system
time of every process that the line waited for) to ``build/cpu/recipes.txt``.
At the end of the run, also after a failure, ``dv/common/cpu_table.py`` prints
the CPU seconds per target, per recipe, per top-level case and per planted
fault, the longest first and with totals. A recipe is counted under the first
target in that order that needs it, and a figure that the run did not write
is printed as missing.

The planted-fault runner runs every row's target on the unchanged design
once, in one copy of the tree, beside the rows. The equivalence proofs of the planted faults box the units
and submodules that their fault does not reach, and give wide registers to
the word-level solver (M27's ``snap_q``, M42's ``cfg_shadow_d``), and the
proof of M19 forms one partition per net.

The run below was made on a fresh clone of the final tree with an empty HOME
on one eight-core machine, while a gate-level simulation of one case used a
core beside it for its first ten minutes.

.. list-table::
   :header-rows: 1

   * - Command
     - Wall time
     - CPU time (user and system)
   * - ``.ci/run`` (eight cores)
     - 21 minutes 41 seconds, passed
     - 9,692 s

``make ci`` needs about 9,700 CPU seconds, so on two cores it takes more than
80 minutes and misses the half hour that the requirements aim at. No run on
two cores was made of this tree. The CPU seconds per target of the
eight-core run, as ``cpu_table.py`` printed them:

.. list-table::
   :header-rows: 1

   * - Target
     - CPU seconds
     - Largest parts
   * - ``test``
     - 3,123
     - ``test-top`` 2,756, ``noise-top`` 105
   * - ``mutants``
     - 2,426
     - rows with their baselines 1,471, ``mutant-equiv-m42`` 374,
       ``mutant-equiv-m27`` 317, ``mutant-equiv-m22`` 104
   * - ``formal``
     - 1,947
     - ``model_dma_joint.prove`` 461, ``writeback.bmc`` 332,
       ``model_dma.short`` 223, ``model_dma_joint.buffer`` 189
   * - ``coverage``
     - 1,151
     - the cases 1,008, the coverage build 144. The table printed the
       target as missing, with four of its 32 recipes not run in it, and
       counted these two recipes in the total
   * - ``formal-faults``
     - 998
     -
   * - ``lint``, ``elab``
     - 6
     -
   * - whole run, make included
     - 9,680

The largest top-level case is ``top_blank_min_3840x32``, 180 CPU seconds in
``test-top`` and 64 on the coverage build. The top-level harness is built at
-O2, because -O3 built more slowly and ran no faster.

Limits
------

Every proved property except ``fence_intake`` and ``fence_watched`` of the
writeback's fence lemma is also a checker assertion in simulation, and there
it is only as thorough as the stimulus of ``test-regs``, ``test-dma`` and
``test-top``. For those two the writeback checker asserts the fence's frame
and its acknowledged lines instead (`Formal proofs`, Assertions in
simulation).

The engine's checker asserts that no pixel is issued from the pixel skid in
the clock in which a map change of its line reaches the skid's map bits, that
is with ``fc_eng_map_valid`` for the line kept beside the head's bit or with
``fc_eng_map_invalidate``, and that the line kept beside the head's bit is the
head's own. ``test-engine`` drives no map change, so the first assertion is
exercised only in ``test-top``. The top-level checker compares the map bit
of every issued pixel with the map itself.

The fixed-point engine model and the double-precision model were written from
the same reading of the specification, so a misreading shared by both shows
only against the RTL.

SciPy checks only complete frames of the ``top_mask_*`` cases and takes their
shadow bits from the mask model, so cut frames and frames in flight at a
reset are checked against the mask model alone or not at all. The number of
pairs that a cut model frame sent is not checked against its mask writes,
because such a frame may send any prefix of whole pairs up to what the chain
can pass.

``test-tracker-reset`` assumes that a stale sample in the tracker's input
register has the log of zero for a luma or mean of 0, which selects only its
stimulus. ``top_track_cut_steps`` leaves 1,500 idle clocks before frame 9,
which is cut in line 0, because that frame would otherwise end within the 300
clocks between FRAME_DONE of frame 8 and the read of its GAIN.

``make test-stress``, ``make accuracy``, ``make blank-sweep`` and ``make
top-seeds`` run outside CI, and each ran on the release tree.
``test-stress`` passed every case except the three ``stress_blank_min_*``
cases of ``dv/top/KNOWN_FAILING``, which failed their backlog check alone,
with 1.000 beats per ready clock on every output line. ``top-seeds`` ran
start seeds 1 to 5 of its 24, and seeds 6 to 24 were not run, because of run
time.

The ``top_done_idle_start_*`` cases read DONE_COUNT at ``T``, and the
harness bounds the first term of ``T`` by the pixels of the last 4,096 kept
beats rather than those still in the FIFO, so ``T`` is 25,000 to 28,000
clocks where the block needs at most 703. With HDR on, ``T`` counts from the
last beat of either stream, and the long stream ends about 3,700 clocks after
the held short start of frame. These four cases are also the only top-level
cases that reach the frame controller's cut on a held start of frame, and no
cover point names it, because it needs the source to stop inside a pair.

``top_write_error_cut_64x32`` and ``top_write_error_cut_66x32`` pick the
failed burst by its number, on the layout of one 1 KB burst per line at base
0. The log names the records and lines of the failed burst, but the case does
not assert that it is the cut frame's last one.

``make top-seeds`` still takes a case listed in ``dv/top/KNOWN_FAILING`` as
known whatever it fails, because only the case runner reads the named check.
