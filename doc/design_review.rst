Design review
=============

The design review found 39 cases that failed on the planned
microarchitecture, 15 of high, 16 of medium and 8 of low severity. Release 1.0
answers each of them with a change, except R8, where the default of eight
reads in flight keeps the documented read latency limit of 1.91 us, measured
by ``make test-stress`` outside CI. Every change is covered by a test in
``make ci`` except R9f, N23, N25 and N33, which only the synthesis,
equivalence and layout runs outside CI show, and N31, whose default no run
uses.

The registers at the boundaries between units changed the architecture and
were reviewed in the same way. N26 to N33 give the cases that the review and
the tests of that change found. N30 was shown not to fail.

The table gives each case with its change and the test or run that covers
it.

.. list-table::
   :header-rows: 1
   :widths: 5 31 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - Static scene, 6 LSB noise, k\ :sup:`2` 6.25, 300 frames. With a
       Q10.5 mean and Q10.1 variance on every component, updates below half
       an LSB round to zero and mask disagreement against the double model
       reaches about 1% at alpha 1/1024.
     - high
     - Slot-dependent precision: slot 0 mean Q10.8 and variance Q10.5, slots 1
       and 2 coarser (`Pixel processing`, record layout). Round half to even
       at every narrowing step.
     - ``make sweep`` (fixed-point against double model at alpha 1/16, 1/32,
       1/256, 1/1024) and ``make accuracy``: ``accuracy_alpha_16``,
       ``accuracy_alpha_32``, ``accuracy_alpha_256`` and
       ``accuracy_alpha_1024`` (the RTL for 300 frames at each of those
       alphas against the double model); both meet the targets
   * - R2
     - Dark shoppers (luma 200) over 10% of a floor at luma 600. A plain sum
       ratio gives a gain of 0.933 and the whole frame turns foreground.
     - high
     - Log-ratio histogram of stable pixels, majority test on the fullest bin
       and its neighbours, ratio of sums over those bins only.
     - ``make test-top``: ``top_track_dark_walker`` (gain stays exactly
       one), ``top_track_up`` and ``top_track_static``
   * - R3
     - A red box left on a grey floor. Foreground by chroma blocked the
       chroma update, so the pixels stayed foreground forever. A mono to
       color switch did the same with stale chroma.
     - high
     - Chroma update gated on the luma decision alone, gain applied to the
       chroma offsets, a mono/color change invalidates the model.
     - ``make test-engine`` checks the chroma gate bit for bit.
       ``make test-top``: ``top_left_object`` (background 83 frames after it
       is put down), ``top_chroma_box``, ``top_color_switch`` and
       ``top_color_light_up``
   * - R4
     - 4K, line 1000 short, then the next start of frame. The cut frame never
       reaches full acknowledgement, so the next frame's fetch waits forever.
     - high
     - A cut frame is closed at the cut. The fence opens when the previous
       frame is closed with no write outstanding.
     - ``make model`` (protocol model, outside CI); ``make test-dma``:
       ``cut_frames``, ``cut_first_frame``, ``rule7_cut_after_last``;
       ``make test-top``: ``top_input_errors``, ``top_cut_stress``
   * - R5
     - The first frame after reset is cut at line 100, or a write returns
       SLVERR. Garbage records are then trusted as valid.
     - high
     - Line initialization map, set by every invalidation and by write
       errors, cleared only by a full OKAY write of the line. Zone resets stay
       pending until a frame passes the zone.
     - ``make test-top``: ``top_first_frame_faults`` (cut initializing
       frame), ``top_write_error``, ``top_zone_reset_cut``
   * - R6
     - Padding of the open line plus a chain draining its rows after an early
       start of frame overflowed the input FIFO in 18 of 20 seeds.
     - high
     - A start of frame cuts the frame where it stands, without padding. The
       engine sends a cut marker and every window unit drops the rows it
       holds.
     - ``make test-top``: ``top_cut_stress`` (truncated line, missing end of
       frame, good frames under memory stress, cuts at the start, middle and
       end of a line)
   * - R7
     - 30% lighting step with a frozen zone. Frozen pixels were written back
       without the gain, so the zone turned foreground from the second frame.
     - medium
     - Frozen and padding pixels write back the gain-rescaled record without
       learning and are left out of the tracker.
     - ``make test-engine`` (frozen pixels under random gains, bit exact
       against the model); ``make test-top``: ``top_track_frozen``
   * - R8
     - A constant 2 us read latency at 4K30 timing needs 11.52 B per clock
       while 8 reads of 1 KB deliver 11.0, so the FIFO overflows around line
       16 of a 3840x32 strip.
     - medium
     - None at the default, which keeps eight reads in flight. The count is a
       parameter, and ten cover a constant 2 us. The limit of 1.91 us at the
       default is documented.
     - ``make test-dma``: ``rate_constant_684`` and ``rate_constant_720``
       (1.9 and 2.0 us, rates printed only); ``make test-stress``:
       ``stress_const_1900`` (1.9 us at 8 reads) and
       ``stress_const_2000_fo10`` (2.0 us at 10 reads) do not overflow,
       ``stress_const_2000_fo8`` (2.0 us at 8 reads) overflows, is counted
       and recovers
   * - R9a
     - Fast learning at the initialization frame would use a rate of one and
       a weight of one that Q0.16 cannot hold.
     - low
     - Initialization sets the count to 1 and one is encoded as 0xFFFF.
     - ``make test-engine``; the first frames of every ``make test-top``
       case
   * - R9b
     - A writeback credit of one record cannot cover the engine's depth.
     - low
     - Credits cover the whole engine depth.
     - ``make test-dma``: ``fence_64x32`` (write latencies of 2,000 to
       3,000 clocks) and ``stress`` (W ready and B responses held back on
       30% of clocks); the one pixel per clock check of every
       ``make test-top`` case
   * - R9c
     - Denoise of a background pixel that matched nothing must use the
       rank-0 mean, or its output noise is near -9 dB.
     - low
     - Rank-0 mean as the target (see also N1).
     - ``make noise-top`` (``noise_top_mono``, ``noise_top_color``),
       ``make noise-model``, ``make test-denoise``
   * - R9d
     - A read burst that straddles two lines must wait for the last line it
       touches.
     - low
     - The fence compares the last line of each burst.
     - ``make model`` (outside CI); ``make test-dma``: ``rule3_straddle``,
       ``widths_66_130``, ``width_3840``
   * - R9e
     - A beat with tuser while a long line is being dropped must start the
       new frame.
     - low
     - tuser always starts a frame.
     - ``make test-top``: ``top_input_errors`` (last line without tlast,
       then a good frame)
   * - R9f
     - 40-bit words across two 39-bit macros waste area.
     - low
     - Words fill the 256-bit macros.
     - ``make synth`` (outside CI): the netlist holds fakeram7_256x256,
       fakeram7_64x256 and fakeram7_128x64 macros and no fakeram7_2048x39
   * - N1
     - 5x5 morphology over a converged background of 500. A strap 4 pixels
       wide at 800 is opened out of the mask, so the blender pulls it to the
       rank-0 mean and it disappears from the video. Shadow pixels are pulled
       to the unshadowed mean.
     - medium
     - An unmatched pixel takes the rank-0 mean only within five rank-0
       standard deviations. Every other unmatched pixel and every shadow
       pixel goes through the spatial filter (`Post-engine chain`).
     - ``make test-top``: ``top_denoise_strap_5x5``,
       ``top_denoise_shadows_color_3x3_s15`` and
       ``top_denoise_shadows_mono_3x3_s8`` (shadow pixels within TH);
       ``make strap-model``
   * - N2
     - Alpha 1/1024, Cb mean 512, white balance moves Cb to 532. Each update
       of 0.02 rounds to zero in Q10.4, so the chroma mean never moves.
     - medium
     - The chroma update is rounded with a dither hashed from pair position
       and frame number, so its expected value is exact (`Pixel processing`,
       chroma update).
     - ``make test-engine`` (bit exact against the model);
       ``make test-top``: ``top_chroma_drift`` (the stored Cb mean follows
       512 to 532 at alpha 1/1024 as the exact expectation predicts)
   * - N3
     - First frame after reset, line 100 ends 840 pixels short. The padding
       pixels have no sample, yet their line is written and acknowledged, so
       the next frame trusts 840 garbage records.
     - high
     - A padding pixel of an initialized pair writes a legal record with
       count 0, and a record read with count 0 is initialized.
     - ``make test-engine`` (padding in initialized pairs);
       ``make test-top``: ``top_first_frame_faults``
   * - N4
     - A 30% drop in light (ratio 0.70) falls outside histogram bins spanning
       half an octave each way, so the gain stays one.
     - high
     - 40 bins covering 0.625 octave each way, with the rule for values
       beyond the range (`Illumination tracker`).
     - ``make test-top``: ``top_track_up`` and ``top_track_down``;
       ``make test-tracker``
   * - N5
     - A late OKAY of a cut frame's line arrives after the next frame's model
       reset set every map bit, and clears one.
     - high
     - A line report clears its bit only when its frame is not older than the
       last invalidation (`Video streams and frames`, line initialization
       map).
     - ``make test-top``: ``top_late_write_cut``
   * - N6
     - A cut at pixel 2,000 of a line leaves that output line without tlast.
     - medium
     - The output stage, and in model frames the denoise blender, completes
       the open line to the frame width with padding and tlast before the
       next frame.
     - ``make test-top``: ``top_cut_tlast``, ``top_out_cut_chain_full``
       (cuts at the start, middle and end of a line with the chain full),
       ``top_cut_stress``; ``make test-denoise`` (cut runs at unit level)
   * - N7
     - Two components of equal weight with variances 10.40 and 10.31 in
       Q10.5. Whichever goes to slot 0, the other is demoted, rounds to 10
       and is stored ahead of its place, so a written record is out of order
       by w/sigma. The checker needed 32 LSB of slack on slots 1 and 2.
     - medium
     - The sort compares every component at the variance that slots 1 and 2
       store, and the order rule is stated at that precision (`Pixel
       processing`, sort). The checker has no slack.
     - ``make test-engine`` (records built so that rounding would swap two
       slots, cover points ``sort_coarse`` and ``sort_clamp``); the engine
       checker in every top-level case
   * - N8
     - Runs of short cut frames while the morphology drains a frame. The
       first beat of frame n still waits in the chain entry when the engine
       starts frame n + 2 and rewrites the snapshot slot that frame n's
       settings come from.
     - high
     - The engine's input holds a first-of-frame beat while two frames have
       entered the engine that the statistics unit has not yet started
       (`Post-engine chain`). A checker compares the slot's sequence number
       when each chain unit latches it.
     - ``make test-top``: ``top_mask_cut_runs``, ``top_cut_stress``
   * - N9
     - A bypass run of 255 frames and then a model frame. The fetch compares
       8-bit frame numbers, the fence of the last model frame before the run
       aliases with the new one and the read overtakes its write.
     - high
     - The first frame after a bypass run is read without the fence, because
       no write of the model can be outstanding after a bypass run (`Model
       memory traffic`).
     - ``make test-top``: ``top_seq_alias_128``, ``top_seq_alias_255``,
       ``top_seq_alias_511``; ``make test-dma``: ``rule11_bypass_run_255``;
       ``make formal``
       (``fetch_fence.prove``)
   * - N10
     - 64x32 frames with no blanking. Each frame costs about 74 clocks beyond
       its pixels, so the input FIFO overflows after about 55 frames.
     - medium
     - The frame controller runs ahead of the engine at the frame boundary,
       and the specification states the minimum horizontal and vertical
       blanking for every frame size (`Video streams and frames`, minimum
       blanking).
     - ``make test-top``: the ``top_blank_chain_*`` cases at the minimum
       blanking; ``make test-stress``: ``stress_blank_chain_3840x32_3x3`` and
       ``_5x5``. ``top_blank_min_64x32`` and the ``stress_blank_min_*``
       cases run below the minimum, fail their backlog check as known
       failures, and are bit exact given the dropped beats
   * - N11
     - A top-level run from random start state seed 9. The reset
       synchronizer starts at 0, so the internal reset is low from time 0
       and the register file's flops are reset only at the first clock edge.
       The checker sampled PREADY before that edge.
     - low
     - The checker skips the first edge of a run. The design holds PREADY
       low in reset.
     - ``make test-top``: ``top_random_init_seed9``; ``make top-seeds``
       (outside CI, seeds 1 to 5)
   * - N12
     - Static scene, 6 LSB noise, alpha 1/32. About 2% of background pixels
       match a spurious component of low weight in slot 1 or 2, keep their
       noise, and the output noise reaches -8.4 dB against the target of
       -18.0 dB.
     - high
     - A pixel within five rank-0 standard deviations takes the rank-0 mean
       with full trust, whichever slot it matched (`Post-engine chain`,
       denoise blender).
     - ``make noise-model`` on the models, ``make noise-top``
       (``noise_top_mono``, ``noise_top_color``) at the top
   * - N13
     - A frame cut within its first line with the shadow classifier in the
       chain. The classifier holds one line, so the morphology receives the
       frame's cut marker with no pixel before it, and its checker stops.
     - medium
     - A cut marker with no frame open is a frame of its own, which the
       morphology sends on as one cut beat (`Post-engine chain`, mask
       morphology, cut frames). Its checker takes the marker as such.
     - ``make test-morph`` (lone markers); ``make test-top``:
       ``top_cut_stress`` (shadow classifier on), ``top_mask_cuts``,
       ``top_mask_cut_runs`` (cuts in line 0)
   * - N14
     - A frame that invalidates the model is cut after line 0 and its writes
       are answered late. The first pixel of the next frame waits at the
       engine, the line map changes, and the pixel's ``init`` flag changes
       while it waits, which the engine's checker took for a broken
       handshake.
     - low
     - The specification states that the map is read as the engine issues
       the pixel. The map bit now travels beside the pixel and is updated in
       the engine's skid, so the beat itself holds while it waits, and the
       top-level checker compares the bit of every issued pixel with the
       map.
     - ``make test-top``: ``top_cut_invalidate``
   * - N15
     - Any bypass run of 128 to 255 frames modulo 256, not only a run one
       short of a multiple of 256, lets the second model frame after the
       run read before the first one's writes are answered.
     - high
     - As N9: the first frame after a bypass run waits for every earlier
       frame's FRAME_DONE and is read without the fence.
     - ``make test-top``: ``top_seq_alias_128``; ``make test-dma``:
       ``rule11_bypass_run_255``, ``_128`` and ``_256``
   * - N16
     - The writeback takes records from the engine by credits that did not
       count its burst queue. Under the writeback's own interface rules the
       queue overflows 18 clocks after reset, and only the frame controller's
       limit of four frames in flight kept the block from it.
     - high
     - Every credit out reserves one buffer beat and one burst queue entry,
       so neither can overflow, whatever the frame count (`Model memory
       traffic`).
     - the queue assertions of ``egb_writeback_chk`` in ``make test-dma``
       and ``make test-top``; ``make mutant-equiv-m22`` (queue bound by
       k-induction, part of ``make mutants``); ``make formal``
       (``burst_queue_room`` of ``model_dma_write.write``, unbounded on the
       small model)
   * - N17
     - Two frames that end a few clocks apart set FRAME_DONE once, so
       software cannot tell a merged interrupt from a lost frame.
     - medium
     - DONE_COUNT counts every frame done (`Registers`, control and
       status).
     - ``make test-regs`` (frames done in neighbouring cycles, reads as it
       increments); ``make test-top``: every case compares DONE_COUNT with
       the block model's ended frames
   * - N18
     - A zone whose edge lies at an odd x. Records hold chroma and the
       sample count per pixel pair, so a reset initialized both pixels of
       the edge pair while the zone named one.
     - medium
     - The commit aligns zone x corners to whole pairs (X0 down to even, X1
       up to odd), for freeze, reset and counts alike (`Registers`, field
       limits).
     - ``make test-regs``; ``make test-top``: ``top_zone_freeze_pairs``,
       ``top_zone_reset_pairs``, ``top_zone_count_pairs``
   * - N19
     - Repeated cut frames under a lighting step. The tracker carried one
       gain from one line on, so a partly reached cut line got the old gain
       twice and a second cut above the first lost the older factor.
     - medium
     - No gain is carried. A frame cut while its gain is not exactly one
       leaves its unfinished lines to initialization through an init line
       (`Illumination tracker`, cut frames).
     - ``make test-tracker`` (runs of cuts at different lines);
       ``make test-model``; ``make test-top``: ``top_track_cut_repeat_up``,
       ``top_track_cut_repeat_down``, ``top_track_cut_steps``,
       ``top_track_cut_color``
   * - N20
     - ``top_track_cut_steps``: a record initialized in a frame is written
       at that frame's lighting, but the next frame still rescales it by the
       gain that frame measured, so the following step reads 1.5 instead
       of 1.2.
     - medium
     - A line at or beyond ``fresh_line`` and below ``init_line`` takes a
       gain of exactly one (`Illumination tracker`, cut frames). The tracker
       sets ``fresh_line`` to the ``init_line`` in use at every frame end.
     - ``make test-top``: ``top_track_cut_steps`` (the step reads 0x4CDF,
       within 3% of 1.2), ``top_track_cut_fresh``; ``make test-tracker``;
       ``make test-engine``; ``make mutants`` (rows M80 and M82)
   * - N21
     - A frame that loses beats to input overflow and has no later start of
       frame. The harness could not tell a block that had stopped from a
       block model that waited for the dropped beats.
     - medium
     - The specification states what a frame with dropped beats gives and
       the recovery time after which every ended frame is done (`Video
       streams and frames`). The harness gives the block model the dropped
       beats from a probe of the frame controller.
     - ``make test-top``: ``top_gate_blender_runs``,
       ``top_gate_blender_runs6``, ``top_blank_min_3840x32``,
       ``top_out_overflow``; ``make test-stress``: ``stress_const_2000_fo8``
   * - N22
     - A cut model frame, a bypass frame, a model frame cut after all of its
       reads were issued, and the next start ahead of that cut. The fetch
       cleared its cut only at a start with ``fc_fetch_prev_cut``, so the
       first frame's cut released the last start early, and the DMA
       testbench hung with 142 records read and none popped.
     - high
     - Every start that takes effect forgets the last cut (`Model memory
       traffic`, frames and cuts, ordering rule 12).
     - ``make test-dma``: ``rule12_stale_cut``, with the fetch checker's
       assertion that no start after a cut frame is taken before that
       frame's cut
   * - N23
     - Equivalence of the routed netlists. Nine units' RTL held an x where an
       index ran past its array or an if/else-if chain on exclusive
       conditions left a default open, and those proofs took the x as don't
       care.
     - medium
     - Every read index covers its whole array, and exclusive loads take one
       enable (`Microarchitecture`, units). The equivalence script fails on a
       reference that holds an x and never takes one as don't care.
     - ``make equiv-unit UNIT=...`` and ``make pnr`` (outside CI). No test
       in CI, because ``make elab`` does not look for an x
   * - N24
     - Layout of the model fetch. The read data port fed the buffer macros
       directly, against about 240 ps of clock tree delay at their clock pins,
       and hold repair took 10,661 buffers.
     - medium
     - R enters a two-entry register at the port and ``rready`` comes from
       flops (`Model memory traffic`, bursts).
     - ``make pnr`` (outside CI): 6,283 hold buffers in the fetch, within
       the flow's own limit; ``make test-dma`` and ``make mutants`` (rows
       M83 to M85)
   * - N25
     - Each unit was laid out against a port delay of 700 ps a side, so a
       path from a flop of one unit to a flop of another was not timed within
       one clock.
     - medium
     - The port delays of every net between two units add up to one period
       (`Microarchitecture`, layout).
     - ``make pnr`` (outside CI): every unit met at WC and BC, least setup
       slack +70.1 ps (model writeback)
   * - N26
     - A pixel waits in the engine's pixel skid for its record, with the line
       map bit that it took at the frame controller's output register, while
       the writeback reports its line done after a cut (``top_cut_invalidate``,
       frames 7 to 11), or reports a write error for it. The pixel was issued
       with the stale bit.
     - high
     - The map bit travels beside the pixel and the engine applies every map
       change to its skid entries. A start that invalidates the map waits for
       the skid to empty (`Microarchitecture`, unit interfaces).
     - ``make test-top``: ``top_cut_invalidate``, and the top-level checker
       assertion that every pixel issued from the skid carries its line's map
       bit, which fired on a copy without the skid update
   * - N27
     - With the pixel skid, the first pixel of a frame leaves the frame
       controller while the previous frame's cut marker still waits in the
       skid, so a further start reached the fetch while the earlier one was
       held there (``top_gate_blender_runs``).
     - high
     - The frame controller commits the next frame only after the engine's
       start-of-frame pulse (``eng_fc_sof``), or after the output stage took
       a bypass frame's first pixel.
     - ``make test-top``: ``top_gate_blender_runs`` and
       ``top_gate_blender_runs6``, with the fetch checker's assertion that no
       read burst issues for a frame without a held start
   * - N28
     - The fence showed ``closed`` low before the first frame after reset
       was taken, so the fetch's record of a closed-low fence was already set
       when that frame, read without the fence, was taken.
     - medium
     - The record is cleared at every take of a frame read without the fence,
       the first after reset included (`Model memory traffic`, line fence).
     - ``make formal``: ``fetch_fence.prove`` and ``fetch_fence.prove_full``
   * - N29
     - The output stage's ready followed the frame controller's bypass pixel
       through five gates and returned to the frame controller, so the path
       crossed two unit boundaries in one clock.
     - medium
     - The output stage takes bypass pixels through a two-entry input skid.
     - ``make pnr`` (outside CI) for the output stage and the frame
       controller, and ``make test-top`` (the ``top_bypass*`` and
       ``top_model_after_bypass*`` cases)
   * - N30
     - The first frame after reset, or after a bypass run, is cut ten pixels
       into its first line, so it writes a single burst at the cut. If the
       fence showed it closed from its first response on, the next frame
       would never see ``closed`` low and never read.
     - none, the case passes
     - No change. The writeback shows ``closed`` low in the clock of every
       move of the fence, and the lemma proves it (`Formal proofs`,
       ``fence_move_step``).
     - ``make test-top``: ``top_first_frame_cut_short`` (every frame done),
       and ``make formal``: ``wb_fence.lemma``
   * - N31
     - The engine's default ``WB_CREDITS`` was 128, against the writeback's
       64 beats, so an engine built with its default would overrun the
       writeback's buffer.
     - low
     - The default is 64 in both units.
     - No run uses the default. The top level, the layout and every
       testbench set ``WB_CREDITS`` to 64
   * - N32
     - The specification said that the top level counts the blender's
       start pulses, which the frame controller now counts.
     - low
     - The specification names the frame controller.
     - ``make test-stats-gate`` and the frame controller's checker in
       ``make test-top`` cover the hold
   * - N33
     - The port budgets count the maximum delays from the ideal clock, while
       the layout of each unit clocks its registers at its own insertion. With
       the top level balancing the registers of all units, a net from a unit
       of small insertion into one of large insertion has up to the difference
       of the two insertions of setup left unchecked, about 250 ps from the
       chain entry (170 ps at WC) into the denoise blender (420 ps).
     - medium
     - The maximum delays count from a register of the unit as well, with a
       registered launch of 404 ps (Microarchitecture, Port budget). The
       frame controller sends ``fc_fetch_snap`` from a flop, and the
       writeback registers its write error pulse, which then follows the
       write response by a clock and needs no budget of its own.
     - ``make pnr`` (outside CI), with the frame controller and the
       writeback laid out again after their last change

Staggered HDR merge
-------------------

The HDR merge changed the architecture and was reviewed in the same way
before any design work. H1 to H6 give the cases found. Each is answered with
a change, except H3, which the hardware cannot remove and the specification
states.

.. list-table::
   :header-rows: 1
   :widths: 5 31 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - H1
     - Pixel 2k of a pair arrives at clock t and 2k + 1 at t + 2. The pair's
       chroma needs both weights and gains, so 2k cannot leave a fixed delay
       after its own beat, and beats of the merged and passed-through modes
       can meet. A line of odd length, or a cut between the two beats, leaves
       2k without a partner.
     - high
     - The pair is the merge's unit of work and leaves a fixed delay after
       its second beat, on two consecutive clocks. Pass-through takes the same
       path. A lone pixel leaves by a stated rule (Staggered HDR merge, Pairs
       and timing).
     - ``top_hdr_gaps``, ``top_hdr_short_lines``, ``top_hdr_long_early_tlast``
       and ``top_hdr_cut_then_short`` in ``make test-top``, the merge
       checker's beat count and timing assertions, ``make test-hdr`` and
       ``make test-hdr-model``
   * - H2
     - HDR on, stagger 15 lines. The merge commits at the long start of frame
       n and the frame controller commits the rest lines later, so software
       that releases HOLD in between gets the new tone curve one frame after
       the new k\ :sup:`2` and T, with no way to see the window.
     - medium
     - The specification names the registers of each commit instant, the HDR
       commit raises HDR_START and counts HDR_FRAME_COUNT, and the model
       places every write by the clock of each instant.
     - ``top_hdr_settings_between`` (HDR and engine settings written every
       frame, with HOLD released between the two instants) and
       ``top_hdr_random_config``
   * - H3
     - A tone curve linear to 256 and a cube root above. A 30% lighting step
       moves dark backgrounds by 1.30 and bright ones by 1.09, eight tracker
       bins apart, so no majority is found and the frame stays foreground
       until the model relearns.
     - medium
     - None in the hardware. The tracker's rule holds for a power-law curve,
       the reset curve is one, and the specification states the limit.
     - ``top_hdr_track_up`` (reset curve, the tracker follows) and
       ``top_hdr_track_up_cube`` (the same step with the curve above, as the
       model predicts)
   * - H4
     - Vertical blanking 12 lines, stagger 8. Turning HDR off lets the first
       passed-through frame reach the frame controller about 4 lines after
       the last merged frame, and about 7,400 beats overflow the FIFO.
       Turning HDR on while a short frame is mid-way merges its tail as
       orphan lines.
     - high
     - The first long frame after HDR turns off is dropped whole and counted,
       so about a frame period of blanking follows the last merged frame. A
       short frame takes the enable of the long frame it pairs with.
     - ``top_hdr_toggle_every_s1``, ``top_hdr_toggle_every_s15``,
       ``top_hdr_toggle_pairs_s1`` and ``top_hdr_toggle_pairs_s15`` at the
       minimum blanking, and ``top_hdr_on_mid_short``
   * - H5
     - 1920x1080, stagger 4, long line 100 without ``tlast``. Rows 100 and
       101 land in one slot, every later long row is stored one line early,
       and every short row merges with the long row below it, with nothing
       counted.
     - high
     - Every long line must have the length of the frame's first. After the
       first that does not, the rest of the frame is merged short alone and
       HDR_LONG_ERROR is raised once.
     - ``top_hdr_long_no_tlast``, ``top_hdr_long_early_tlast`` and
       ``top_hdr_long_past_max``, each followed by a good frame
   * - H6
     - Slots indexed by line number restart at each frame, so with height 33,
       blanking 12 and stagger 15 the next frame's line 0 takes the slot of
       line 32 before it is merged. A one-bit frame tag lets a line two
       frames old match. The plan's line store size was wrong.
     - low
     - Slots are claimed by a running count of stored lines, and each holds a
       six-bit number of its stored frame. The store takes 20 macros of
       256x256.
     - ``top_hdr_height33`` and ``top_hdr_cut_then_short``, the model's
       scenario of stored frames 128 long frames apart in ``make
       test-hdr-model``, and ``make synth-unit UNIT=egb_hdr_store``
