Microarchitecture
=================

Eggplant-BGS takes the ISP's 4:2:2 stream at one pixel per clock, or the two
exposures of a staggered-HDR sensor merged into one such stream, reads each
pixel pair's mixture record from DRAM a line ahead, classifies and updates the
pixel in a fixed-latency engine, writes the record back in place and sends the
pixel through the denoise blender to the output stream. Everything runs on one
clock (``clk``) with one active-low asynchronous reset (``rst_n``), released
through ``egb_reset_sync``. There are no clock-domain crossings.

::

  s_axis_video -+-> hdr (line store, merge, tone curve)
  s_axis_short -+      |
                       v
                 frame_ctrl (FIFO, checks, line map, zones) -> engine -> chain entry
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
   * - ``egb_hdr``
     - HDR merge
     - frame modes of both streams, settings copies, length checks, the long
       line store (``egb_hdr_store``), pair assembly and output
       (``egb_hdr_pair``), and the merge and tone curve datapath
       (``egb_hdr_merge``, ``egb_hdr_curve``) at a fixed delay of 26 clocks
   * - ``egb_frame_ctrl``
     - frame controller and input stage
     - input FIFO (4,096 pixels), overflow drop and count, line and frame
       length checks and recovery, start of frame and config commit, zone
       flag lookup, line initialization map, bypass routing, the output
       register toward the engine and the output stage, and the snapshot hold
       (``egb_stats_gate``) behind it
   * - ``egb_fetch``
     - model fetch DMA
     - raster-order reads of pair records, bursts of up to 16 beats split at
       4 KB, up to ``FETCH_OUTSTANDING`` bursts in flight, 64 KB record
       buffer, in-order delivery, read error marking, fence gate
   * - ``egb_engine``
     - mixture match and update engine
     - two-entry skid buffers on the pixel and record inputs, gain rescale,
       match, rank-0 distance, background decision, weight, mean and variance
       update, replacement, renormalization, sort, chroma, initialization and
       packing at fixed latency, one pixel per clock. The skids, issue,
       credits and frame constants sit in ``egb_engine`` and the stages
       behind the issue in ``egb_engine_pipe``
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
     - bypass frames to the output port, cut-line completion, two-entry
       skid buffers at its input and its output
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
     - two-entry input skid buffer, shadow class of foreground pixels from
       the luma ratio and chroma against the background means
   * - ``egb_morph``
     - mask morphology
     - two-entry input skid buffer, opening and closing of the mask, 3x3 or
       5x5
   * - ``egb_mask_fork``
     - mask fork
     - two-entry skid buffer for the morphology's output, whose head goes to
       the statistics and the denoise blender and leaves once both took it
   * - ``egb_denoise``
     - denoise blender
     - two-entry skid buffers for results and classes, background and
       spatial candidates of every pixel, delay line, choice and feathering
       by clean class, output line buffer, the output port in model frames
   * - ``egb_stats``
     - zone and tile statistics
     - two-entry input skid buffer, mask line packing, tile counts per 64x64
       tile, zone counts with the hand-over to the register file, frame
       completion joined with the writeback's
   * - ``egb_mask_writer``
     - mask DMA
     - 32-word buffer, bursts of up to 16 beats split at 4 KB and at line and
       tile row ends, up to 32 bursts in flight, write error pulses
   * - ``egb_stats_gate``
     - snapshot hold
     - instantiated in ``egb_frame_ctrl`` behind its output register, holds
       a frame's first pixel there while two frames are ahead of the
       statistics unit or of the denoise blender

Shared definitions sit in ``egb_pkg``. RAMs go through ``egb_ram_1p``, FIFOs
through ``egb_fifo`` and the reset through ``egb_reset_sync``. Every unit has
a bound checker module in ``rtl/chk`` that holds its concurrent assertions.

Every read index covers its whole array, so the netlist is defined wherever
the RTL is. ``egb_ram_1p`` sizes its simulation array to the full address
range and reads rows past the last macro row as zero. ``egb_fifo``, the input
FIFO's slot word and the blender's output word are read through a table over
the pointer's full range, in which a value past the last entry reads that
entry. The line map reads lines past its last row as initialized, and the
tracker reads its bins through a zero-padded view of 64 entries. A register
whose load conditions exclude each other is written with one enable and a
complete choice of next value, because an open if/else-if chain on such
conditions is synthesized as a parallel choice with an undefined default.

Frame snapshots
---------------

The frame controller commits the shadow registers when it pops a start of
frame from its FIFO, and keeps two snapshots (``egb_snap_t``, with the fields
of Video streams and frames, Start of frame) indexed by frame parity. Every
beat carries the parity of its frame. The engine copies the snapshot of a
parity into its own slot when it issues the first pixel of that frame from its
input skid, and it never issues a start of frame of parity ``p`` while a beat
of parity ``p`` is still in its pipeline. The engine pulses ``eng_fc_sof`` in
the clock after it issues a start of frame, and the controller commits the
next frame only after that pulse, or after the output stage has taken the
start of a bypass frame. A snapshot slot is therefore never rewritten before
the engine has copied it. A start also reaches the fetch only after the engine
has issued the first pixel of the frame before it, and so every beat of the
frame before that one, its cut marker included, as the fetch's handling of
cuts requires. The writeback and the tracker copy the engine's slot
(``eng_snap``) when they take the first record or sample of a frame, and the
units of the post-engine chain when they take the first beat. The chain can
lag the engine by more than a frame when frames are short, so
``egb_stats_gate`` holds the first pixel of a frame as Post-engine chain,
Chain entry and forks requires. The hold sits in the frame controller between
its output register and ``fc_eng_valid``, and counts a frame as ahead once its
first pixel has entered the engine's skid, which is no later than its issue.

``fc_fetch_snap`` leaves a register of the controller that holds a copy of the
slot of the last started frame, or of slot 0 before the first start after
reset. The register loads at every start and also takes the first snapshot
after reset, which is the only one written into the slot that it holds,
because every later snapshot goes into the other slot. From that snapshot on
it equals its slot in every clock. Before it, the register holds zero and the
fetch sees no start.

Unit interfaces
---------------

Names follow ``source_destination_meaning``. A valid/ready pair transfers when
both are high in the same cycle. Credit interfaces start full after reset and
return one credit per freed entry in a one-cycle pulse. The ports of the fetch
and the writeback, with the fence and the writeback's credits, are specified
in Model memory traffic (Unit ports, Line fence, Frames and cuts). Those of
the tracker are in Illumination tracker, Ports, and those of the chain entry
and the mask fork in Post-engine chain, Chain entry and forks. The table lists
the paths between units.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Path
     - Signals and contents
   * - HDR merge to frame controller
     - ``hdr_fc_valid`` with ``hdr_fc_data``, ``hdr_fc_user``,
       ``hdr_fc_last`` and the frame's mark ``hdr_fc_merged``, one beat per
       clock and never stalled, and ``hdr_fc_sof_held``, high while a start
       of frame waits in the pair register with no earlier beat left in the
       merge. All of them leave flops of the merge.
   * - frame controller to engine
     - ``fc_eng_valid``, ``fc_eng_ready`` and ``fc_eng_pix`` (``egb_pix_t``),
       one beat per pixel in raster order, padding pixels included
       (``pad``), or a cut marker (``cut`` set, no pixel) after the last
       pixel of a frame that a start of frame cut short. ``sof`` marks the
       first pixel of a frame, ``eol`` the last of a line and ``eof`` the
       last of a frame. ``init`` is set when the pixel's line is marked in
       the line map or a zone holding the pixel has a reset pending, and
       ``freeze`` when an enabled zone holding it is frozen. ``fc_snap[2]``
       holds the snapshots by parity. ``fc_eng_valid`` and ``fc_eng_pix``
       leave the controller's output register, ``fc_eng_valid`` through the
       snapshot hold, and ``fc_eng_ready`` is the engine's skid not being
       full. ``init`` in ``fc_eng_pix`` holds the zone reset alone. The line
       map bit travels beside it in ``fc_eng_map_init``, which the
       controller keeps equal to the map while the beat waits in its output
       register. The engine keeps the bit with each entry of its pixel skid
       and ORs it into ``init`` at the issue, so a pixel sees the map as it
       stands in its issue clock. Every map change leaves controller flops
       in the clock after the map took it: ``fc_eng_map_valid`` with the
       reported line (``fc_eng_map_line``) and its new bit
       (``fc_eng_map_line_init``), or ``fc_eng_map_invalidate``, which sets
       every bit. The engine writes a change into each skid entry of that
       line at the end of that clock, and an entry pushed in that clock
       takes the controller's bit, which already holds the change. The skid
       thus lags the map by one clock, in which no pixel of the line can
       issue, and the engine's checker asserts that none does. An even
       pixel issues only with its record, and its odd pixel after it. The
       record of line ``L`` of frame n+1 is read only once the fence shows
       line ``L`` of frame n done or frame n closed. The writeback raises
       ``lines_done`` past ``L`` in the clock after it reports ``L``, and
       shows ``closed`` only after its last report, while reports of earlier
       frames precede frame n's first write response. The read, its R beat,
       the fetch buffer and the record skid add several clocks before the
       issue.
       Between the read of a record and the issue of its pixels the bit of
       their line can change only by an invalidation, and a start that
       invalidates waits for ``eng_fc_skid_empty`` (the pixel skid is
       empty) as well as for the controller's own pipeline, so every pixel
       of the previous frame is issued before the map is invalidated.
       ``eng_fc_sof`` pulses from a flop in the
       clock after the engine issues a start of frame
   * - fetch to engine
     - ``fetch_eng_valid``, ``fetch_eng_ready`` and ``fetch_eng_rec``
       (``egb_fetch_rec_t``), one record per pair in address order, taken
       into the engine's record skid while it has room (``fetch_eng_ready``
       is the skid not being full) and issued with the even pixel of the
       pair. When a cut marker follows an even pixel, the pair is completed
       with its odd pixel treated as padding. Records taken up to and
       including the clock of ``eng_fetch_cut`` belong to the cut frame and
       are dropped from the skid, and a record taken after that clock is
       kept
   * - engine to writeback
     - ``eng_wb_valid`` and ``eng_wb_rec`` (``egb_wb_rec_t``) with no ready,
       one record per pair or a cut marker. The engine spends one of its
       ``WB_CREDITS`` credits when it issues the even pixel of a pair or a
       cut marker, and gets it back on ``wb_eng_credit`` (`Credits`_)
   * - engine to chain entry
     - ``eng_out_valid`` and ``eng_out_result`` (``egb_result_t``) with no
       ready, one result per pixel or a cut marker whose ``x`` holds the
       frame width, against ``OUT_CREDITS`` credits returned on
       ``out_eng_credit``
   * - frame controller, fetch and writeback
     - ``fc_fetch_start`` with ``fc_fetch_snap`` and ``fc_fetch_prev_cut``,
       ``fetch_fc_idle``, ``eng_fetch_cut``, ``wb_fetch_fence``
       (``egb_fence_t``), ``wb_fc_line_valid`` with ``wb_fc_line``
       (``egb_line_done_t``) and ``wb_fc_closed``, as in Model memory
       traffic
   * - engine to tracker
     - ``eng_trk_valid`` and ``eng_trk_sample``, one sample per pixel and
       one per cut marker, and the gains back (``trk_eng_gain``,
       ``egb_gain_t``)
   * - frame controller to output stage
     - ``fc_out_valid``, ``fc_out_ready`` and ``fc_out_pix`` (``egb_pix_t``)
       carry bypass frames. ``out_fc_idle`` is high when both the output
       stage and the blender hold nothing, ``eng_fc_idle`` when the engine
       pipeline is empty, and ``out_fc_eof`` pulses when the last beat of a
       frame leaves the port, from either unit
   * - every unit to the register file
     - one-cycle pulses of ``egb_events_t`` fields, each from a flop of its
       unit, ORed at the top level into ``regs_events``. No two units drive
       the same field. The writeback's write error pulse comes in the clock
       after its B response. The writeback closes a frame no earlier than the
       clock after the frame's last response, and FRAME_DONE follows the
       closure by at least three clocks (the statistics unit's joined closure
       and the frame controller's count and event flops), so the error count
       of a frame is complete before its FRAME_DONE

``m_axis_video`` is driven by the blender in model frames and by the output
stage in bypass frames. ``tvalid`` is the OR of the two, the other signals
come from whichever has ``tvalid`` set, and both see ``m_axis_video_tready``.
The frame controller keeps the two apart in time.

In the chain, ``fork_shadow_*`` feeds the shadow classifier, whose
``egb_class_t`` beats feed the morphology (``shadow_morph_*``), and
``fork_denoise_*`` feeds the blender's result side. The morphology's
``egb_mask_pix_t`` beats (``morph_mask_*``) enter ``egb_mask_fork``, which
hands them to the statistics (``mask_stats_*``) and to the blender's class
side (``mask_denoise_*``). The writeback's ``wb_fc_closed`` pulse passes
through the statistics unit, which forwards it to the frame controller once
the same frame's mask and tile writes have their responses too, so FRAME_DONE
covers both ports.

As the engine issues an even pixel it registers whether the pixel's line is at
or beyond ``init_line`` and at or beyond ``fresh_line``. A pair at or beyond
``fresh_line`` and below ``init_line`` (Pixel processing, Gain) enters stage 0
with ``GAIN_ONE``, so its rescale is skipped as for any gain of one. The
engine issues the first pixel of a frame only while ``trk_eng_ready`` is high,
which the tracker raises once it has finished the previous frame, so the gain
a frame uses never depends on timing.

Pipelines and latencies
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Path
     - As built
   * - input beat to engine
     - about eight clocks to the issue through the input FIFO when it is
       empty, of which one is the controller's output register and one the
       engine's pixel skid. A start of frame costs about four clocks for the
       commit and the snapshot, and its commit waits until two clocks after
       the engine issued the previous start of frame (``eng_fc_sof``). The controller runs up to 59 beats ahead of
       the engine's issue, 56 in its zone lookup and output queue, one in its
       output register and two in the pixel skid, so the next frame's commit
       and first read overlap the end of the previous frame. A record enters
       the record skid one clock before it can be issued
   * - engine
     - an even pixel waits in a hold register with its record until its odd
       pixel or a cut marker arrives, then both enter the pipeline on
       consecutive clocks. Results and tracker samples leave 11 and 12
       clocks after the odd pixel is taken, the pair record 30 clocks after
       it. There are 29 stage registers after issue. No multiply, add or
       compare feeds another within a stage, and the issue decision reads
       credit and occupancy flags that are formed a clock ahead
   * - model read data to fetch buffer
     - one clock. R enters a two-entry register at the port, so
       ``m_axi_model_rready`` comes from flops and no port bit reaches the
       buffer macros. The register passes a beat on in every clock in which
       the buffer RAM was not read the clock before. A burst counts against
       ``FETCH_OUTSTANDING`` until its last beat is taken on R, and the burst
       tracking FIFO holds 16 entries (``FETCH_OUTSTANDING`` plus two,
       rounded up to a power of two) for bursts whose last beat still waits
       in the register
   * - mask writer to mask port
     - AW leaves a register once every beat of its burst is in the 32-word
       buffer. The burst counts against ``MASK_OUTSTANDING`` (32) from then
       until its B response, and a FIFO of as many entries holds the lengths
       of the accepted bursts whose W beats are not all sent. At a width of
       64 every line is a one-beat burst, so 64 lines bring 64 line bursts
       and one tile row burst in 4,096 clocks. With every B response within
       1,000 clocks of its W beat a burst holds its place for at most about
       1,005 clocks, so about 16 are in flight, and the limit is twice that
   * - bypass pixel to output port
     - three clocks from ``fc_out_pix`` to ``m_axis_video`` through the
       input and output skid buffers
   * - engine result to output port
     - through the chain entry FIFO to the blender, whose output follows the
       classes, several lines behind the results
   * - post-engine chain
     - every stream between two units of the chain enters a two-entry skid
       buffer at the receiving unit, so every ready comes from count flops.
       The skid buffers of the shadow classifier, the morphology, the mask
       fork and both inputs of the blender add one clock each. The
       statistics unit's skid buffer is its input stage and adds none. From
       the chain entry, the buffers add three clocks to the path of a class
       to the statistics unit, four to the blender's class side and one to
       its result side
   * - tracker
     - six stages from sample to bin. At the end of a frame the fullest bin,
       the majority test and a one-bit-per-clock divider take about 66 clocks
       before ``trk_eng_ready`` rises again
   * - register file
     - the read mux registered, for the wait state of Registers, Bus timing

Credits
-------

The writeback's buffer (64 beats, 128 records) and burst queue (64 bursts)
take the credit rule of Model memory traffic, Unit ports, with ``WB_CREDITS``
of 64, so a full buffer still holds 128 records and the writeback needs no
bound on the frames that share it. It asserts that beats taken plus credits
out never exceed 64 and that queued bursts plus credits out never exceed the
queue depth. Each of the two FIFOs of the chain entry holds ``OUT_CREDITS``
(64) results. The top level passes both values to the engine and to the unit
that owns the buffer. Both lie well above what the engine pipeline holds
itself, which at full rate is one record every second clock over its 30 clocks
of depth and the results of its first 12 clocks.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 26 34 40

   * - Memory
     - Organization
     - Macros (``make synth``)
   * - HDR line store
     - word 0 of each of ``HDR_LINES`` slots in flops, 5,104 words of twelve
       20-bit pixels in one ``egb_ram_1p``
     - 20 fakeram7_256x256
   * - input FIFO
     - 373 words of eleven 23-bit entries in one ``egb_ram_1p``, with staging
       registers so that one push and one pop can happen every clock
     - two fakeram7_256x256
   * - fetch buffer
     - 64 KB of records, ``MAX_WIDTH``/2 records of 256 bits
     - eight fakeram7_256x256
   * - writeback buffer
     - 64 beats of 512 bits
     - two fakeram7_64x256
   * - shadow classifier line buffer
     - five-pixel words, ``MAX_WIDTH``/5 words
     - three fakeram7_256x256
   * - mask morphology line buffers
     - one ``egb_ram_1p`` per pass
     - eight fakeram7_64x256
   * - denoise blender line buffer
     - one 252-bit word per pair column
     - eight fakeram7_256x256
   * - denoise blender delay line
     - 5,760 words of six 42-bit entries
     - 23 fakeram7_256x256
   * - denoise blender mask lines
     - background bits of two lines in sixteen-column words
     - two fakeram7_128x64
   * - denoise blender output buffer
     - 704 words of eleven beats
     - three fakeram7_256x256
   * - line map, tracker bins, zone rectangles
     - flops
     -
   * - chain entry FIFOs (64 entries of 63 bits toward the shadow
       classifier and 64 of 60 bits toward the blender), mask writer buffer
       (32 words of 128 bits), tile counts, zone counts
     - flops
     -

The whole block holds 67 fakeram7_256x256, ten fakeram7_64x256 and two
fakeram7_128x64 (``make synth``).

Fence
-----

The writeback reports lines from its response side. A response whose burst
completes lines sets the walker's target, and the walker reports one line per
clock and counts each in ``lines_done``. The error of a burst that ends inside
a line is held (``pending_err_q``) for the response that completes that line.
A cut frame has no such response for the line in which it was cut, so an
error still held at the frame's closure belongs to that line. The walker then
takes one more step, which reports the line with error and counts it, and
raises ``wb_fc_closed`` in the next clock.

The fetch applies the rules of Model memory traffic, Line fence to the last
line of every read burst. It ignores the fence until it has once seen
``closed`` low after reset, because the fence's reset value would otherwise
look like a closed frame 0, and it treats the first model frame after a bypass
run the same way.

Shadow classifier
-----------------

``egb_shadow`` works on one window step per clock. A step is an input pixel,
or after a frame's last beat one of the ``W + 1`` steps of the drain, which
stand for a line below the frame and a column to its right. Each step reads
the two lines above it from the line buffer, forms the column sums of luma and
background mean, and shifts them into a three-column window whose center is
one line and one pixel behind the step. The step that starts a line closes the
window of the previous line's last pixel with an empty column.

A queue of two line buffer words is read ahead of the steps, and each finished
word is written back the clock after its last step has passed the chroma
compare. Writes take the port first. Reads run at most two words ahead and
writes trail by at most two, so a word is never read for the next line before
its write at widths of 64 and more.

The arithmetic takes eight stages after the step is issued: the upper column
sum and the chroma difference, the column sum and its absolute value, the
chroma limit and the window shift, two adds of the window sums, the two ratio
products, the two compares, and the class into a 16-entry output FIFO. Steps
issue only while the FIFO has room for every output in flight, so the pipeline
itself never stalls. Results enter through a two-entry skid buffer, and each
entry holds the frame settings that its beat took from the snapshot beside
the result. A frame's first beat waits at the head of that buffer until the
previous frame has left the pipeline, because the frame settings are single
registers.

Denoise blender
---------------

``egb_denoise`` has a result side and a class side that meet at a delay line.
Each side takes its stream through a two-entry skid buffer. The result buffer
holds beside each result the frame settings that it took from the snapshot,
and ``denoise_gate_start`` follows the port's handshake of a frame's first
result.
``egb_denoise_window`` takes the results in pairs. The even pixel waits in a
hold register until its odd partner arrives, and the pair is one window step.
At most one step is issued every second clock, so the single-port line buffer
is read once and written once per step, the reads running up to two words
ahead and the writes taking the port first. A step shifts its column into a
window of three pair columns and hands the pair of centers two lines up to the
filter, one pixel per clock. The step that starts a line closes the last pair
of the line before with an outside column, and the drain issues two lines of
steps without input.

The background candidates of the incoming pair take eight stages beside the
step (trust, weights, complements, products, sums, rounding, saturation) and
are written into the step's word at the end, so they travel two lines with the
samples. The spatial filter (``egb_denoise_filter``, placed in the window)
takes fourteen stages: differences, the threshold and the weighted terms, five
levels of the adder tree, the reciprocal table, the product, its rounding, the
strength products, their sum and the final rounding. The delay line is an
``egb_input_fifo``. The window issues a step only while the delay line has
room for everything in flight, from a credit registered a clock ahead.

``egb_denoise_mask`` forms a column count per class from its mask lines, and
after three more stages the feather weight of each pair it closes. Pairs wait
in an eight-entry queue. ``egb_denoise_mix`` takes a pair and its two
candidates, the even one first, and issues the even pixel in the clock it
takes the odd candidate and the odd pixel in the next, through four stages of
products, sums and rounding. A cut pair makes it discard candidates up to the
end marker and then send the completion of an open line. ``egb_denoise_out``
packs eleven beats to a word, each line from a new word, and starts a line
only when the word holding its ``tlast`` has been written. Its reads run three
words ahead of the port, because the last word of a line can hold a single
beat (W = 3840) and a shallower queue then leaves a gap between lines.

HDR merge
---------

``egb_hdr`` sits between the block's two input streams and the frame
controller. It decides at the ports, in the clock of each transfer, which
frame a beat belongs to and what happens to it, writes the long lines of
stored frames into the line store (``egb_hdr_store``), looks each short line
up there, and forms the pairs that the datapath (``egb_hdr_merge``) takes.
Pair assembly, the wait for the store and the output sit in
``egb_hdr_pair``. Both ``tready`` outputs are ``rst_n``.

Frame modes and settings
~~~~~~~~~~~~~~~~~~~~~~~~

At a long start of frame the unit takes the enable of the commit (from the
register file's copy, or the active one when CTRL.HOLD is set) and sets the
long frame's mode to stored, passed through or dropped, from that enable and
the one of the long frame before. The short frame that starts next is merged
when the mode of the long frame current in its clock, a start of the same
clock included, is stored. A merged short frame is open until the next short
start of frame, or until a passed-through long frame starts and ends it.

The active settings are a register written by each commit that is not
held. Two more registers hold the settings of merged short frames, written
in turn at each merged short start of frame from the active settings, or from
the register file's copy when a commit takes place in that clock. Each beat
carries the index of its frame's copy, and the datapath reads the copy that
its pair names. Only the enable is reset. The other fields of the active
settings are read only by merged frames, and the long frame of a merged frame
had a commit that set the enable and wrote them.

Long lines
~~~~~~~~~~

Long beats of stored frames pass an input register and are checked there
against the length rule (Staggered HDR merge, Line store). The first beat of
each line claims the store's next slot with the tag of the frame's sequence
number (``HDR_SEQ_W`` bits, one count per stored frame) and the line number,
and the beat with ``tlast`` ends the line. The first beat claims its slot even
when it breaks the rule itself. A line that ends early is written up to its
``tlast``, which ends its slot. A line that runs past its length is given to
the store as an abort at the beat that shows it, without that beat's pixel, so
its slot is left not ended where the specification ends it at the line's
``tlast``. No output or count can tell the two apart, because the error line's
short line is never allowed to match. The frame stores nothing after the error
line. A long start of frame that cuts an open line also gives an abort, except
when the new frame is stored, because its claim in the same clock takes the
store's write side. The unit keeps the slot of line 0, the frame's error flag
and the line of the error.

Line store
~~~~~~~~~~

The line store (``egb_hdr_store``) packs each long line twelve 20-bit pixels
to a 256-bit word. Word 0 of every slot is held in flops and the later words
in one ``egb_ram_1p`` at address ``{word - 1, slot}``, 5,104 words at the
defaults. A short line therefore starts without a RAM read, which keeps lines
of one or two pixels on both streams within one port. A packing register
collects the open line's pixels. A complete word, or the partial word at
``tlast``, is copied in the same clock to its slot's flops or to a one-word
write buffer. The buffer is written in the next clock and always takes the
port. Words complete at most twice in 13 clocks, so a read waits two clocks
at most. The last word of a line is in the RAM in the clock after its
``tlast``, ahead of any read for a short line that looks the line up in that
clock, and no forwarding path is needed. A line cut without ``tlast`` drops
its partial word, because it can never be matched.

On the short side the lookup and the hit decision take the first clock. The
second loads the current word, from the slot's flops at a lookup or from the
read-ahead register at a word boundary, and asks for the following word. The
third selects the pixel into the output register. Each word is asked for 12
or more clocks before it is needed, so the fixed delay of three clocks holds
with any gaps on either stream. A word that returns in the clock of a lookup
belongs to the previous line and is dropped. A claim and an abort in the same
clock still claim the slot, which then stores nothing and never ends.

Short lines
~~~~~~~~~~~

A merged short frame takes its long frame's sequence number and slot of line
0 at its start of frame, from the store's next slot when the long frame
starts in the same clock. Each short line looks up the slot after the one of
the line before, modulo ``HDR_LINES``, with the tag of its long frame and its
line number. The lookup is allowed only below the long frame's error line.
While the long frame is still current the error flag and line are read from
the long side in every clock, and the short frame keeps a copy from the next
long start of frame on.

Pairs and timing
~~~~~~~~~~~~~~~~

The beats of the selected stream (passed-through long frames or merged short
frames) share one pipeline, since the two never hold a beat in the same clock.
A beat enters with a flush flag when a long start of frame ends a
passed-through frame or a short start of frame ends a merged one, in addition
to the flush that its own ``tuser`` gives. After the store's three clocks the
assembly holds an even beat until its partner arrives, and a flush sends the
held beat alone. A lone pixel with ``tlast`` enters the datapath one clock
after its beat, so that it leaves in the first pixel's slot at its time, and
it can never meet the cut pixel that its own start of frame sends in the same
clock. Each entry leaves the datapath 20 clocks later, its first pixel goes
to the output register, and the second pixel of a pair follows a clock later
from a holding register. Beside the datapath travel the beats' ``tuser`` and
``tlast``, the frame's mark, the lone flag and the upper four data bits of
passed-through beats, so these leave as they came.

A flop beside the pair register drives ``hdr_fc_sof_held``. It is high while
the register holds a beat with ``tuser`` and every beat that entered the
datapath before it has left the output register, and it falls when the beat
leaves the register or at reset. The frame controller cuts its open frame on
it in the line and long-line skip states once its input FIFO count is zero
and no beat is being written, and then waits for the beat as after a
complete frame, so the beat starts its frame without a second cut.

.. list-table::
   :header-rows: 1
   :widths: 50 15

   * - Step
     - Clocks
   * - input register, mode and flush known
     - 1
   * - line store lookup and read (``HDR_STORE_DELAY``)
     - 3
   * - pair register into the datapath
     - 1
   * - datapath (``HDR_MERGE_STAGES``)
     - 20
   * - output register
     - 1
   * - total, the named beat to the output (``HDR_DELAY``)
     - 26

Datapath
~~~~~~~~

``egb_hdr_merge`` takes one pair or lone pixel in a clock and returns its two
output words exactly ``HDR_MERGE_STAGES`` (20) clocks later, without
stalling. Stage 1 registers the pair with the ratio, knee, slope and
threshold of the settings copy that the pair selects, and zeroes a missing
long pixel so that its value cannot reach the result. Stage 2 forms the
scaled short luma and chroma and the long luma less the knee, stage 3 the raw
weight and the gaps between the scaled short and the long values, and stage 4
the clamped weight with the ghost rule. Stage 5 takes the pair weight and the
luma blend products, stage 6 the chroma blend products and the luma sums,
stage 7 the rounded merged luma and the chroma sums, and stage 8 the rounded
merged chroma. The tone curve (``egb_hdr_curve``, one for each pixel) finds
the segment and position from the leading one of the merged luma in stage 8,
and reads the two knots around it from the selected copy in stage 9, a
64-way multiplexer with a stage of its own. Stages 10 to 14 form the knot
step, its products with the two halves of the position, their sum, the
interpolated gain and its rounding. Stage 15 adds the gains of the pair and
forms the luma gain products in two halves, stage 16 joins them and forms the
chroma gain products in two halves, stage 17 rounds the luma and joins the
chroma products, stage 18 clamps the luma and rounds the chroma, stage 19
offsets and clamps the chroma, and stage 20 selects the short pixels of a
passed-through pair or the merged result. No multiply, add or compare feeds
another within a stage. Only the valid bits are reset. The selected copy is
read by stages 1 and 9, so it must not change while a pair that selects it is
inside, which the specification's least length of a merged short frame
ensures.

Events
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Event
     - Raised
   * - HDR_START
     - in the clock of the long start of frame, from the input port, so that
       the register file counts the commit with CTRL.HOLD of that clock
   * - HDR_OFF_DROP, HDR_SHORT_DROP
     - one clock after the start of frame. A passed-through long frame that
       ends a merged short frame in the clock of a short start of frame that
       is dropped causes two drops, and the second is raised a clock later
   * - HDR_LONG_ERROR
     - two clocks after the beat at which the length rule is broken
   * - HDR_MISS
     - five clocks after the first short beat of the line without a long
       pixel, from the store's answer
   * - HDR_UNMERGED
     - one clock after the store's pulse

Synthesis
---------

``make synth`` synthesizes the whole block at the slow corner (SS) with the
RVT cells and the fakeram7 macros and reads ``syn/egb.sdc``, where the reset
is a false path, because it sees the reset net before it is buffered. That
file gives the block's ports 700 ps of input and output delay, a minimum
input delay of 50 ps and a minimum output delay of -50 ps, so that outputs
hold 50 ps after the clock as in the layout, and the clock uncertainty, port
drive and port load of the layout (below).
``make synth-unit UNIT=...`` synthesizes one unit with the same cells and the
port budget of the layout (Port budget).

In ``make synth`` the whole block has 383,927 cells, 95,281 registers and 79
macros (67 fakeram7_256x256, 10 fakeram7_64x256 and two fakeram7_128x64), and
meets 360 MHz by 20 ps by the layout estimate, on a path within the HDR
merge's chroma stages. The slack of every unit, synthesized as
for its layout, is given in `Unit figures`_. The denoise blender alone
(``make pnr``, synthesis step) has 45,837 cells, 11,188 registers, 34
fakeram7_256x256 and two fakeram7_128x64, and its latest path runs from a
pending flag of the mixing stage to the idle flag.

Layout
------

The block is laid out unit by unit. ``MAX_WIDTH`` shrinks only the line
buffers of the fetch, the shadow classifier, the morphology and the
statistics, and the engine alone has 63,704 cells (``make pnr``), so a block
of reduced size would stay far above 40,000 cells. The engine, the denoise
blender and the frame controller are above 40,000 cells and are laid out
whole.

Every unit is taken through the stock OpenROAD-flow-scripts from one
configuration and one SDC file (``syn/pnr/config.mk`` and
``syn/pnr/constraints.sdc``). Its netlist comes from the slow-corner synthesis
of ``make synth``, run on the unit alone with the same SDC file and without the
``XOR2x2`` and ``XNOR2x2`` cells, whose fast-corner timing lacks an arc.
Parameters that the top level sets are passed to the unit by
``PNR_PARAMS_<unit>`` in ``syn/pnr/rules.mk`` (``WB_CREDITS`` of 64 for the
engine and the writeback). ``make equiv-unit UNIT=...`` runs the same
synthesis of one unit and proves its netlist equivalent to the RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Value
   * - clock
     - 2,777 ps (360 MHz)
   * - input and output delay
     - the maximum from the port budget below, 700 ps at the ports of the
       block, and the minimum 50 ps on inputs and -50 ps on outputs (held
       50 ps after the clock), all counted from the clock at a register of
       the unit, on every port but the clock
   * - clock uncertainty
     - 35 ps for setup, made of 20 ps of period jitter of the clock source
       and 15 ps of skew between the clock roots of the units, which the port
       budget takes as balanced, and 15 ps for hold, the same skew, because
       jitter does not part the launching edge from the one that checks hold
   * - ports of the block
     - driven by a BUFx2 cell, and loaded with 5 fF (one buffer input over up
       to 25 um of wire)
   * - reset
     - timed like data from the synchronizer's last flop (recovery and
       removal)
   * - corners
     - timing repaired and signed off at WC (SS, 0.63 V, 100 C) and BC (FF,
       0.77 V, 25 C), sign-off on parasitics extracted from the routed
       layout
   * - RAM macros
     - one Liberty file, used at both corners
   * - floorplan
     - 40% utilization, aspect ratio one, placement density 0.60, macro
       halo 2 um
   * - reset synchronizer, mask fork
     - fixed core of 26 um by 26 um, because the power straps do not fit a
       core sized by utilization
   * - denoise blender
     - 36 RAM macros placed by the flow's macro placer, die of 510 um by
       510 um

Port budget
~~~~~~~~~~~

The ports of every unit share the 2,777 ps period with the units they connect
to. Every port delay counts from the clock at a register of the unit, the
first flip-flop of its netlist, so it follows the unit's own clock insertion
at each corner. This takes the top level to balance the clocks of all units,
as a chip's clock tree would, and a net between two units then has one period
from the clock of the driving register to that of the receiving register. The
layout stops with an error if a unit's netlist has no flip-flop to count
from.

Every net between two units is given a wire allowance of 150 ps at the top
level, and its driving and receiving unit share the rest, so the two budgets
and the wire of a net add up to one period. A net that leaves a flop of its
driver arrives at the registered launch of 404 ps, and the receiver gets the
remaining 2,223 ps. A net that its receiver takes straight into a skid buffer
leaves the receiver the registered capture of 500 ps, and the driver must
bring it to its port by 2,127 ps. The ports of the block keep their external
700 ps, and a gate of the top level between two units takes 100 ps out of the
receiver's share.

Synthesis of a unit, for ``synth-unit``, ``equiv-unit`` and the layout, reads
the same SDC file before its cells are mapped. There the maximum delays are
put on a virtual clock of the same period, which synthesis counts from the
clock edge at the registers, so its slack estimate times the paths between
units with the same budget.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Figure
     - Value
     - Made of
   * - wire allowance
     - 150 ps
     - the top-level wire of every net between two units
   * - registered launch
     - 404 ps
     - the clock to output of a flop, the wire to its port and the port
       buffer, at WC, and the skew between the launching register and the
       one that the delays count from
   * - registered capture
     - 500 ps
     - a port buffer, the fanout of an input to both entries of a skid
       buffer, the entry's enable and mux and the setup time, at WC
   * - minimum delay
     - 50 ps
     - the clock to output of a flop and a port buffer at BC, a little less
       than the earliest output measured
   * - block port
     - 700 ps
     - the block's external budget
   * - top-level gate
     - 100 ps
     - the joined end of frame and idle, and the select of the video output

The sign-off of ``make pnr`` lists every port path of a unit in ``ports.txt``
of its reports, from the clock pin of the launching register to an output and
from an input to the register that it reaches, and gives the extremes with the
unit's figures. The slowest output on the registered launch takes 322 ps from
its register's clock (the register file's ``regs_hdr_cfg``). The slowest
input into a skid buffer reaches its register 283 ps after the port (the
engine's ``fc_eng_valid``).

Most nets leave a flop of their driver, and the readys of the engine's inputs
and of the mask chain leave the count flops of a skid buffer. The remaining
nets have their own arrival at the driver's port.

.. list-table::
   :header-rows: 1
   :widths: 35 25 12 28

   * - Net
     - From, to
     - Arrival (ps)
     - Reason
   * - ``fc_eng_valid``, ``fc_eng_pix``, ``fetch_eng_valid``,
       ``fetch_eng_rec``
     - frame controller and fetch, engine
     - 2,127
     - taken into the engine's skid buffers
   * - ``fork_shadow_*``, ``fork_denoise_*``
     - chain entry, shadow classifier and denoise blender
     - 2,127
     - read mux of a queue, taken into a skid buffer
   * - ``shadow_morph_*``, ``morph_mask_*``
     - shadow classifier, morphology, mask fork
     - 2,127
     - taken into a skid buffer
   * - ``mask_stats_*``, ``mask_denoise_*``
     - mask fork, statistics and denoise blender
     - 2,127
     - head of the fork's skid buffer behind the valid gate, taken into a
       skid buffer
   * - ``fc_out_valid``, ``fc_out_pix``
     - frame controller, output stage
     - 2,127
     - taken into a skid buffer
   * - ``eng_fc_idle``, ``fetch_fc_idle``, ``out_idle``, ``denoise_idle``
     - engine, fetch, output stage and denoise blender, frame controller
     - 604
     - several state bits joined behind their flops, waited for only to
       start a frame. The blender's leaves its port 414 ps after its
       register's clock, and the engine's 352 ps
   * - ``out_fc_eof``, ``out_fc_idle``
     - top-level gate, frame controller
     - 504, 704
     - the end of frame and the idle flag of the output stage and the
       blender joined at the top level
   * - ``m_axis_video_*``
     - output stage and denoise blender, block port
     - 1,977
     - the select of the top level ahead of the block's 700 ps

Hold
~~~~

The minimum input and output delays count from the same register as the
maximum delays. At BC no output of a unit changes earlier than 75 ps after the
clock of its register (the engine's ``eng_snap``, ``make pnr``), and the minimum
delay takes 50 ps of that. A driver must hold its outputs that long, and a
receiver may rely on it, so hold repair pads only the paths that are short
against the skew within a unit. A fixed minimum delay cannot do the same,
because the insertion at WC is about twice that at BC (215 ps against 111 ps
in the engine, ``make pnr``). Such a figure either pads every input path at WC
or leaves short paths unrepaired at BC. Hold is repaired against the 15 ps of
hold uncertainty with 5 ps more to spare (``HOLD_SLACK_MARGIN``), because the
detailed route moves a few output paths that global routing left at a slack of
zero. The hold buffers of every unit
are given in `Unit figures`_.

The few gates of the top level itself are not laid out: the choice of the
output stream between the blender and the output stage, the joined
end-of-frame and idle signals and the constant outputs.

``make pnr`` runs the units two at a time on two cores each (``PNR_STREAMS``,
``PNR_CORES``), the denoise blender first, and ``PNR_UNITS`` selects units.
Each routed netlist is then proved equivalent to the unit's RTL. Eleven units
took 11 minutes of wall time in this way, on an eight-core machine that other
jobs shared. The statistics unit, the frame controller and the writeback were
laid out after their last change, with ``PNR_UNITS`` naming them. The HDR merge
itself is not laid out yet.

Unit figures
~~~~~~~~~~~~

Every figure below was measured by ``make pnr``. Slacks and insertion are in
picoseconds, and the slacks are those left after the clock uncertainty. The cells and the synthesis slack come from the unit's
slow-corner synthesis, the slack by the layout estimate. The hold buffers are
those that hold repair left in the routed unit. The insertion is the clock's
arrival at the latest register at WC and at the earliest at BC.

.. csv-table::
   :header-rows: 1

   "Unit", "Cells", "Synthesis slack", "Setup WC", "Hold WC", "Setup
   BC", "Hold BC", "Hold buffers", "Insertion WC", "Insertion BC", "Unrouted
   nets", "Router violations", "Equivalence"
   "mixture engine", "63,704", "2", "117.6", "30.9", "250.5", "9.6", "6,404", "215.3", "111", "0", "0", "proved"
   "frame controller", "48,926", "14", "82.2", "37.7", "233.5", "10.4", "10,912", "268.3", "132.5", "0", "0", "proved"
   "denoise blender", "45,837", "29", "114.7", "43.1", "241.1", "5.7", "1,983", "417", "209.9", "0", "0", "proved"
   "statistics", "32,272", "24", "130.4", "29.1", "252.2", "8.7", "1,213", "173.1", "88.8", "0", "0", "proved"
   "statistics fork", "28,863", "202", "184.3", "38.5", "280.1", "8.5", "184", "160.3", "78.5", "0", "0", "proved"
   "illumination tracker", "28,331", "17", "143.8", "34.4", "264.6", "13.2", "73", "160.4", "81.1", "0", "0", "proved"
   "model writeback", "25,353", "28", "43.8", "17.7", "208.7", "5.1", "700", "187.3", "72.1", "0", "0", "proved"
   "model fetch", "19,806", "210", "167.4", "40.2", "350.9", "9.8", "448", "281.6", "132.8", "0", "0", "proved"
   "register file", "18,209", "25", "41.7", "31.8", "212.3", "7.9", "4,516", "174.1", "89.4", "0", "0", "proved"
   "mask morphology", "17,971", "35", "59.5", "33.4", "220.2", "10.9", "835", "189.7", "76.7", "0", "0", "proved"
   "shadow classifier", "8,467", "8", "76.5", "37.5", "227.6", "14.7", "200", "166.7", "65.1", "0", "0", "proved"
   "output stage", "685", "92", "158.5", "27", "270.9", "12.4", "30", "75.1", "33.2", "0", "0", "proved"
   "mask fork", "281", "62", "150", "19.2", "266.4", "10.1", "29", "69.9", "31.3", "0", "0", "proved"
   "reset synchronizer", "5", "227", "196.3", "18.2", "288.6", "11.7", "2", "25.9", "11.5", "0", "0", "proved"

The worst setup slack of the morphology, 59.5 ps at WC, is on its idle flag,
which the top level leaves open.
