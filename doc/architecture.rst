Microarchitecture
=================

Eggplant-BGS takes the ISP's 4:2:2 stream at one pixel per clock, reads each
pixel pair's mixture record from DRAM a line ahead, classifies and updates the
pixel in a fixed-latency engine, writes the record back in place and sends the
pixel through the denoise blender to the output stream. Everything runs on one clock (``clk``) with one
active-low asynchronous reset (``rst_n``), released through ``egb_reset_sync``.
There are no clock-domain crossings.

::

  s_axis_video -> frame_ctrl (FIFO, checks, line map, zones) -> engine -> chain entry
                     |   ^ line done          |    ^    |  \
                     |   |                    |    |    |   +-> tracker (gain for next frame)
   apb -> regs <-----+   |           records  |    |    v
           ^             |                    |    |  writeback -> m_axi_model AW/W/B
           |             +------------------- | -- | ----+
           |                                  |    |     | fence
           |                      m_axi_model AR/R -> fetch
           |
           | zone counts   chain entry -> shadow -> morph -> mask fork -> stats -> m_axi_mask AW/W/B
           +------------------- | ------------------------------ | ---------+
                                |                                v
                                +-----------------------------> denoise -> port mux -> m_axis_video
                                                                               ^
                                                 frame_ctrl (bypass) -> out ---+

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Module
     - Unit
     - Contents
   * - ``egb_frame_ctrl``
     - frame controller and input stage
     - input FIFO (4,096 pixels), overflow drop and count, line and frame
       length checks and recovery, start of frame and config commit, zone
       flag lookup, line initialization map, bypass routing
   * - ``egb_fetch``
     - model fetch DMA
     - raster-order reads of pair records, bursts of up to 16 beats split at
       4 KB, up to ``FETCH_OUTSTANDING`` bursts in flight, 64 KB record
       buffer, in-order delivery, read error marking, fence gate
   * - ``egb_engine``
     - mixture match and update engine
     - gain rescale, match, rank-0 distance, background decision, weight,
       mean and variance update, replacement, renormalization, sort, chroma,
       initialization, packing; fixed latency, one pixel per clock
   * - ``egb_tracker``
     - illumination tracker
     - log-ratio histogram of stable pixels, majority test, divider in
       blanking, dead band and clamp, gain for the next frame
   * - ``egb_writeback``
     - model writeback DMA
     - write combining into 64-byte beats and 1 KB bursts split at 4 KB, up
       to 16 bursts in flight, B tracking, line completion and the fence
       watermark
   * - ``egb_out``
     - output stage
     - bypass frames to the output port, cut-line completion, a two-entry
       skid buffer
   * - ``egb_regs``
     - register file
     - APB4 subordinate, shadow and active copies, commit at start of frame,
       interrupt status and enable, error counters, gain readback
   * - ``egb_stats_fork``
     - chain entry
     - two FIFOs of ``OUT_CREDITS`` results, toward the shadow classifier and
       the denoise blender, positions counted again behind them, engine
       credit once both FIFOs freed an entry
   * - ``egb_shadow``
     - shadow classifier
     - shadow class of foreground pixels from the luma ratio and chroma
       against the background means
   * - ``egb_morph``
     - mask morphology
     - opening and closing of the mask, 3x3 or 5x5
   * - ``egb_mask_fork``
     - mask fork
     - the morphology's output to the statistics and the denoise blender,
       each beat taken by both
   * - ``egb_denoise``
     - denoise blender
     - background and spatial candidates of every pixel, delay line, choice
       and feathering by clean class, output line buffer, the output port in
       model frames
   * - ``egb_stats``
     - zone and tile statistics
     - mask line packing, tile counts per 64x64 tile, zone counts with the
       hand-over to the register file, frame completion joined with the
       writeback's
   * - ``egb_mask_writer``
     - mask DMA
     - 32-word buffer, bursts of up to 16 beats split at 4 KB and at line and
       tile row ends, up to 8 bursts in flight, write error pulses
   * - ``egb_stats_gate``
     - snapshot hold
     - holds a frame's first pixel at the engine input while two frames are
       ahead of the statistics unit or of the denoise blender

Shared definitions sit in ``egb_pkg``. RAMs go through ``egb_ram_1p``,
FIFOs through ``egb_fifo`` and the reset through ``egb_reset_sync``. Every
unit has a bound checker module in ``rtl/chk`` that holds its concurrent
assertions.

Frame snapshots
---------------

The frame controller commits the shadow registers when it pops a start of
frame from its FIFO, and keeps two snapshots (``egb_snap_t``) indexed by frame
parity. Every beat carries the parity of its frame. The engine copies the
snapshot of a parity into its own slot when it issues the first pixel of that
frame, and it never issues a start of frame of parity ``p`` while a beat of
parity ``p`` is still in its pipeline. The writeback and the tracker copy the
engine's slot (``eng_snap``) when they take the first record or sample of a
frame. The shadow classifier, the morphology, the statistics and the denoise
blender copy the engine's slot when they take the first beat of a frame.
Because they can lag the engine by more than a frame when frames are short,
the engine's input holds the first pixel of a frame while two frames have
entered the engine whose first beat the statistics unit, or the blender, has
not taken (``egb_stats_gate``).

The snapshot carries the frame sequence number (``seq``, 8 bits, incremented
per frame), ``invalidate`` (every line of the map was set at this commit) and
``geom_change`` (base, width or height differs from the previous model frame,
or the previous frame was a bypass frame).

Unit interfaces
---------------

Names follow ``source_destination_meaning``. A valid/ready pair transfers when
both are high in the same cycle. Credit interfaces start full after reset and
return one credit per freed entry in a one-cycle pulse.

Frame controller to engine
~~~~~~~~~~~~~~~~~~~~~~~~~~

``fc_eng_valid``, ``fc_eng_ready``, ``fc_eng_pix`` (``egb_pix_t``). One beat
per pixel in raster order, padding pixels included (``pad``), or a cut marker
(``cut`` set, no pixel) after the last pixel of a frame that a start of frame
cut short. ``sof`` marks the first pixel of a frame, ``eol`` the last of a line
and ``eof`` the last of a frame. ``init`` is set when the pixel's line is
marked in the line map or a zone holding the pixel has a reset pending;
``freeze`` when an enabled zone holding it is frozen. ``fc_snap[2]`` holds the
snapshots by parity.

Fetch to engine
~~~~~~~~~~~~~~~

``fetch_eng_valid``, ``fetch_eng_ready``, ``fetch_eng_rec``
(``egb_fetch_rec_t``). One record per pair in address order; ``err`` is set
when any beat carrying the record returned SLVERR or DECERR. The engine pops a
record when it issues the even pixel of a pair. When a cut marker follows an
even pixel, the pair is completed with its odd pixel treated as padding. The engine pulses
``eng_fetch_cut`` when it issues a cut marker. The fetch then stops reading the
cut frame and drops that frame's records that are buffered or still in flight.

Frame controller to fetch
~~~~~~~~~~~~~~~~~~~~~~~~~

``fc_fetch_start`` (pulse) with ``fc_fetch_snap`` (``egb_snap_t``) and
``fc_fetch_prev_cut`` at each model frame's commit. The fetch holds one start
while the previous frame is still reading. A start with ``fc_fetch_prev_cut``
takes effect when ``eng_fetch_cut`` arrives; otherwise it takes effect when the
previous frame has issued its last read. ``fetch_fc_idle`` is high when no
frame is open and nothing is in flight.

Engine to writeback
~~~~~~~~~~~~~~~~~~~

``eng_wb_valid`` and ``eng_wb_rec`` (``egb_wb_rec_t``), with no ready. One
record per pair, or a cut marker. The engine starts with ``WB_CREDITS``
credits and spends one when it issues the even pixel of a pair or a cut
marker. The writeback returns ``wb_eng_credit`` while a buffer beat and a
burst queue entry are free beyond those reserved for the credits out (see
Credits).

Engine to chain entry
~~~~~~~~~~~~~~~~~~~~~

``eng_out_valid`` and ``eng_out_result`` (``egb_result_t``), with no ready.
One result per pixel, or a cut marker whose ``x`` holds the frame width. The
engine starts with ``OUT_CREDITS`` and gets one back for every result that
both the shadow classifier and the denoise blender have taken from the chain
entry.

Post-engine chain
~~~~~~~~~~~~~~~~~

``egb_stats_fork`` pushes every result into two FIFOs, keeping in each the
fields that its unit reads, and returns ``out_eng_credit`` to the engine once
both FIFOs freed the entry. ``fork_shadow_valid``, ``shadow_fork_ready`` and
``fork_shadow_result`` feed the shadow classifier, whose ``egb_class_t``
beats feed the morphology (``shadow_morph_valid``, ``morph_shadow_ready``,
``shadow_morph_pix``). ``fork_denoise_valid``, ``denoise_fork_ready`` and
``fork_denoise_result`` feed the blender's result side. The morphology's
``egb_mask_pix_t`` beats (``morph_mask_valid``, ``mask_morph_ready``,
``morph_mask_pix``) enter ``egb_mask_fork``, which hands each of them to the
statistics (``mask_stats_*``) and to the blender's class side
(``mask_denoise_*``) and lets it go once both have taken it. The writeback's
``wb_fc_closed`` pulse passes through the statistics unit, which forwards it
to the frame controller once the same frame's mask and tile writes have their
responses too, so FRAME_DONE covers both ports.

Engine and tracker
~~~~~~~~~~~~~~~~~~

``eng_trk_valid`` and ``eng_trk_sample`` (``egb_track_sample_t``): one sample
per pixel and one per cut marker. ``luma`` is the pixel and ``mu0`` the slot 0
luma mean of the record after the gain rescale and before the update, rounded
half to even to an integer. ``stable`` is set when the pixel is not padding,
not frozen and not initialized, the slot 0 weight is at least the background
threshold T, and neither ``luma`` nor ``mu0`` is 0 or 1023. ``trk_eng_gain`` (``egb_gain_t``) and
``trk_eng_ready``: the engine issues the first pixel of a frame only when
``trk_eng_ready`` is high, which the tracker raises once it has finished the
previous frame, so the gain a frame uses never depends on timing.

Writeback to fetch and frame controller
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``wb_fetch_fence`` (``egb_fence_t``): the sequence number of the frame being
written, whether it is open, the number of its lines whose every record has a
B response, and ``closed`` once the frame ended (complete or cut) with no write
outstanding. ``wb_fc_line_valid`` with ``wb_fc_line`` (``egb_line_done_t``)
reports each line whose every record has a B response, with its error flag.
``wb_fc_closed`` pulses when a frame closes.

Output stage and frame controller
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``fc_out_valid``, ``fc_out_ready`` and ``fc_out_pix`` (``egb_pix_t``) carry
bypass frames. ``m_axis_video`` is driven by the blender in model frames and
by the output stage in bypass frames: ``tvalid`` is the OR of the two, the
other signals come from whichever has ``tvalid`` set, and both see
``m_axis_video_tready``. The frame controller keeps the two apart in time.
``out_fc_idle`` is high when both the output stage and the blender hold
nothing, ``eng_fc_idle`` when the engine pipeline is empty. ``out_fc_eof``
pulses when the last beat of a frame leaves the port, from either unit.

Events
~~~~~~

Each unit drives one-cycle pulses of ``egb_events_t`` fields. The top level
ORs them into ``regs_events``; no two units drive the same field.

Pipelines and latencies
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Path
     - As built
   * - input beat to engine
     - about six clocks through the input FIFO when it is empty. A start of
       frame costs about four clocks for the commit and the snapshot. The
       controller runs up to 56 beats ahead of the engine through its zone
       lookup and output queue, so the next frame's commit and first read
       overlap the end of the previous frame
   * - engine
     - an even pixel waits in a hold register with its record until its odd
       pixel or a cut marker arrives, then both enter the pipeline on
       consecutive clocks. Results and tracker samples leave 11 and 12
       clocks after the odd pixel is taken, the pair record 30 clocks after
       it. There are 29 stage registers after issue. No multiply, add or
       compare feeds another within a stage, and the issue decision reads
       credit and occupancy flags that are formed a clock ahead
   * - bypass pixel to output port
     - two clocks from ``fc_out_pix`` to ``m_axis_video`` through a two-entry
       skid buffer
   * - engine result to output port
     - through the chain entry FIFO to the blender, whose output follows the
       classes, several lines behind the results
   * - tracker
     - six stages from sample to bin. At the end of a frame the fullest bin,
       the majority test and a one-bit-per-clock divider take about 66 clocks
       before ``trk_eng_ready`` rises again
   * - register file
     - one wait state on every APB transfer, the read mux registered

Credits
-------

The writeback buffer holds 64 beats (128 records) and its burst queue 64
bursts. ``WB_CREDITS`` is 64, because each credit out reserves a whole beat
and a queue entry: a record that ends a frame on a half beat uses a beat of
its own, and every record or cut marker can close a burst. Odd records and
cut markers give their reservation back when they arrive, so a full buffer
still holds 128 records. The writeback therefore needs no bound on the frames
that share its buffer, and asserts that beats taken plus credits out never
exceed 64 and that queued bursts plus credits out never exceed the queue
depth. Each of the two FIFOs of the chain
entry holds ``OUT_CREDITS`` (64) results. The top level passes both values to the engine
and to the unit that owns the buffer. Both lie well above what the engine
pipeline holds itself, which at full rate is one record every second clock
over its 30 clocks of depth and the results of its first 12 clocks.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 26 34 40

   * - Memory
     - Organization
     - Macros (``make synth``)
   * - input FIFO
     - 373 words of eleven 22-bit entries in one ``egb_ram_1p``, with staging
       registers so that one push and one pop can happen every clock
     - two fakeram7_256x256
   * - fetch buffer
     - 64 KB of records, ``MAX_WIDTH``/2 records of 256 bits
     - eight fakeram7_256x256
   * - writeback buffer
     - 64 beats of 512 bits
     - two fakeram7_64x256
   * - line map, tracker bins, zone rectangles
     - flops
     -
   * - chain entry FIFOs (64 entries of 63 bits toward the shadow
       classifier and 64 of 60 bits toward the blender), mask writer buffer
       (32 words of 128 bits), tile counts, zone counts
     - flops
     -

Fence
-----

The fetch compares the last line of every read burst with the writeback's
watermark for the previous frame, or waits for that frame to close when the
base, width or height changed or the previous frame followed a bypass run.
It ignores the fence until it has once seen ``closed`` low after reset,
because the fence's reset value would otherwise look like a closed frame 0.
The first model frame after a bypass run is treated the same way. The frame
controller starts it only when every earlier frame is done, it reads without
the fence, and the next frame waits until the fence has left the frame before
the run, whose sequence number can alias with the new ones.
The ordering rules and the protocol model that checked them are in the
interface specification (Model memory traffic).

Shadow classifier
-----------------

``egb_shadow`` works on one window step per clock. A step is an input pixel,
or after a frame's last beat one of the ``W + 1`` steps of the drain, which
stand for a line below the frame and a column to its right. Each step reads
the two lines above it from the line buffer, forms the column sums of luma
and background mean, and shifts them into a three-column window whose center
is one line and one pixel behind the step. The step that starts a line
closes the window of the previous line's last pixel with an empty column.

The line buffer is one ``egb_ram_1p`` of five-pixel words (three
fakeram7_256x256 at ``MAX_WIDTH`` 3840). A queue of two words is read ahead of
the steps, and each finished word is written back the clock after its last
step has passed the chroma compare. Writes take the port first. Reads run at
most two words ahead and writes trail by at most two, so a word is never read
for the next line before its write at widths of 64 and more.

The arithmetic takes eight stages after the step is issued: the upper column
sum and the chroma difference, the column sum and its absolute value, the
chroma limit and the window shift, two adds of the window sums, the two ratio
products, the two compares, and the class into a 16-entry output FIFO. Steps
issue only while the FIFO has room for every output in flight, so the
pipeline itself never stalls. A frame's first beat waits until the previous
frame has left the pipeline, because the frame settings are single registers.

Denoise blender
---------------

``egb_denoise`` has a result side and a class side that meet at a delay
line. ``egb_denoise_window`` takes the results in pairs: the even pixel waits
in a hold register until its odd partner arrives, and the pair is one window
step. At most one step is issued every second clock, so the single-port line
buffer (one 252-bit word per pair column, eight fakeram7_256x256) is read
once and written once per step, the reads running up to two words ahead and
the writes taking the port first. A step shifts its column into a window of
three pair columns and hands the pair of centers two lines up to the filter,
one pixel per clock. The step that starts a line closes the last pair of the
line before with an outside column, and the drain issues two lines of steps
without input.

The background candidates of the incoming pair take eight stages beside the
step (trust, weights, complements, products, sums, rounding, saturation) and
are written into the step's word at the end, so they travel two lines with
the samples. The spatial filter takes fourteen stages: differences, the
threshold and the weighted terms, five levels of the adder tree, the
reciprocal table, the product, its rounding, the strength products, their sum
and the final rounding. The delay line is an ``egb_input_fifo`` of 42-bit
entries, six to a word, 5,760 words in 23 fakeram7_256x256. The window issues
a step only while the delay line has room for everything in flight, from a
credit registered a clock ahead.

``egb_denoise_mask`` keeps the background bits of two lines in sixteen-column
words (two fakeram7_128x64), forms a column count per class, and after three
more stages the feather weight of each pair it closes. Pairs wait in an
eight-entry queue. ``egb_denoise_mix`` takes a pair and its two candidates,
the even one first, and issues the even pixel in the clock it takes the odd
candidate and the odd pixel in the next, through four stages of products,
sums and rounding. A cut pair makes it discard candidates up to the end
marker and then send the completion of an open line. ``egb_denoise_out`` packs
eleven beats to a word, each line from a new word, into 704 words (three
fakeram7_256x256), and starts a line only when the word holding its
``tlast`` has been written. Its reads run three words ahead of the port,
because the last word of a line can hold a single beat (W = 3840) and a
shallower queue then leaves a gap between lines.

``make synth-unit UNIT=egb_denoise`` meets 360 MHz at the slow corner with
125 ps to spare by the layout estimate, with 44,544 cells, 10,950 registers,
34 fakeram7_256x256 and two fakeram7_128x64. Its latest path runs from the
result input's delay of 700 ps to the window's pair register.
