Design review
=============

The microarchitecture was reviewed before design work by reviewers who had
only the requirements and the plan, and again later by reading the plan and
the requirements. Each finding below is a case that failed on the plan. The
last column names the test or run that covers it, and says so plainly where
that test is not yet written or does not yet pass.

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
       1/256, 1/1024) and ``make accuracy`` (the RTL for 300 frames at each
       of those alphas against the double model); both meet the targets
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
     - ``make model`` (protocol model); ``make test-dma`` cut cases;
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
     - ``make test-engine`` (freeze with gain cases); ``make test-top``:
       ``top_track_frozen``
   * - R8
     - A constant 2 us read latency at 4K30 timing needs 11.52 B per clock
       while 8 reads of 1 KB deliver 11.0, so the FIFO overflows around line
       16 of a 3840x32 strip.
     - medium
     - None at the default, which keeps eight reads in flight. The count is a
       parameter, and ten cover a constant 2 us. The limit of 1.91 us at the
       default is documented.
     - ``make test-dma`` rate figures at constant 1.9 and 2.0 us;
       ``make test-stress``: 1.9 us at 8 reads and 2.0 us at 10 reads do not
       overflow, 2.0 us at 8 reads overflows, is counted and recovers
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
     - ``make test-dma`` (write latencies of 2,000 to 3,000 clocks and the
       stress case with W and B ready deasserted)
   * - R9c
     - Denoise of a background pixel that matched nothing must use the
       rank-0 mean, or its output noise is near -9 dB.
     - low
     - Rank-0 mean as the target (see also N1).
     - ``make noise-top`` (-17.1 dB luma, -17.6 dB chroma at the top against
       -18.0 dB), ``make noise-model``, ``make test-denoise``
   * - R9d
     - A read burst that straddles two lines must wait for the last line it
       touches.
     - low
     - The fence compares the last line of each burst.
     - ``make model``; ``make test-dma`` straddling cases (widths 66, 130
       and 3840)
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
     - ``make synth``: the netlist holds only fakeram7_256x256 and
       fakeram7_64x256 macros
   * - N1
     - 5x5 morphology over a converged background of 500. A strap 4 pixels
       wide at 800 is opened out of the mask, so the blender pulls it to the
       rank-0 mean and it disappears from the video. Shadow pixels are pulled
       to the unshadowed mean.
     - medium
     - An unmatched pixel takes the rank-0 mean only within five rank-0
       standard deviations. Every other unmatched pixel and every shadow
       pixel goes through the spatial filter (`Post-engine chain`).
     - ``make test-top``: ``top_denoise_strap_5x5`` (strap within 23 of its
       input, shadow pixels within 19, TH is 30) and the shadow cases
       ``top_denoise_shadows_*``; ``make strap-model``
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
       ``top_seq_alias_511``; ``make test-dma``; ``make formal``
       (``fetch.short``)
   * - N10
     - 64x32 frames with no blanking. Each frame costs about 74 clocks beyond
       its pixels, so the input FIFO overflows after about 55 frames.
     - medium
     - The frame controller runs ahead of the engine at the frame boundary,
       and the specification states the minimum horizontal and vertical
       blanking for every frame size (`Video streams and frames`, minimum
       blanking).
     - ``make test-top``: ``top_blank_min_64x32`` (300 frames);
       ``make test-stress``: ``stress_blank_min_64x32_vblank`` and
       ``stress_blank_min_3840x32_vblank``. At 3840 width with 3 clocks of
       horizontal and no vertical blanking the input overflows
       (``top_blank_min_3840x32``), below the minimum once the chain holds
       the next frame. These cases run below the specification's minimum
       blanking, are bit exact given the dropped beats and recover
   * - N11
     - A top-level run from random start state seed 9. The reset
       synchronizer starts at 0, so the internal reset is low from time 0
       and the register file's flops are reset only at the first clock edge.
       The checker sampled PREADY before that edge.
     - low
     - The checker skips the first edge of a run. The design holds PREADY
       low in reset.
     - ``make test-top``: ``top_random_init_seed9``; ``make top-seeds``
       (outside CI)
   * - N12
     - Static scene, 6 LSB noise, alpha 1/32. About 2% of background pixels
       match a spurious component of low weight in slot 1 or 2, keep their
       noise, and the output noise reaches -8.4 dB against the target of
       -18.0 dB.
     - high
     - A pixel within five rank-0 standard deviations takes the rank-0 mean
       with full trust, whichever slot it matched (`Post-engine chain`,
       denoise blender).
     - ``make noise-model`` on the models (-17.2 dB); the top-level figure
       waits for the blender to be connected
   * - N13
     - A frame cut within its first line with the shadow classifier in the
       chain. The classifier holds one line, so the morphology receives the
       frame's cut marker with no pixel before it, and its checker stops.
     - medium
     - A cut marker with no frame open is a frame of its own, which the
       morphology sends on as one cut beat (`Post-engine chain`, mask
       morphology, cut frames). Its checker takes the marker as such.
     - ``make test-morph`` (lone markers); ``make test-top``:
       ``top_mask_cuts``, ``top_mask_cut_runs``, ``top_reset_mid``,
       ``top_mask_reset_mid``, ``top_cut_stress``
   * - N14
     - A frame that invalidates the model is cut after line 0 and its writes
       are answered late. The first pixel of the next frame waits at the
       engine, the line map changes, and the pixel's ``init`` flag changes
       while it waits, which the engine's checker took for a broken
       handshake.
     - low
     - The specification states that the map is read as the engine takes
       the pixel, so ``init`` alone may change while a pixel waits. Both
       checkers exempt it.
     - ``make test-top``: ``top_cut_invalidate``
   * - N15
     - Any bypass run of 128 to 255 frames modulo 256, not only a run one
       short of a multiple of 256, lets the second model frame after the
       run read before the first one's writes are answered.
     - high
     - As N9: the first frame after a bypass run waits for every earlier
       frame's FRAME_DONE and is read without the fence.
     - ``make test-top``: ``top_seq_alias_128``; ``make test-dma``
       (runs of 255, 128 and 256 frames)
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
       k-induction, outside CI)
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
     - None yet. Listed under the README's known issues.
     - ``make test-top``: ``top_track_cut_steps`` shows it; RTL and block
       model agree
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
