Formal proofs
=============

SymbiYosys proves the properties that simulation misses most easily: ordering,
nothing lost or duplicated, the line fence and progress. Each proof runs on a
small harness in ``dv/formal`` that instantiates one unit at small parameters,
constrains its inputs with assumptions and checks the unit against reference
state of its own (counters, queues, expected addresses) that is derived from
the reference manual, not from the RTL. ``make formal`` runs every proof and
fails on any failed, undecided or unreached result. ``make formal-faults``
plants one fault at a time in a copy of a unit and requires its proof to fail.

A bounded proof (BMC) holds for every input sequence up to the stated number
of clock cycles after reset. An unbounded proof (PDR or k-induction) holds in
every reachable state.

Harness settings
----------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Parameters and environment
   * - ``egb_input_fifo``
     - ``ENTRY_W`` 128 with ``DEPTH`` 6 (two entries per RAM word, three
       words), and ``ENTRY_W`` 64 with ``DEPTH`` 8 (four entries per word, two
       words). Push and pop are free. The data follow two symbols: the chosen
       beat carries ones in bits 0 and ``ENTRY_W``-1, every other beat zeros.
   * - ``egb_line_map``
     - The full 2,160-line map. Commits, invalidations and line reports are
       free. The sequence number counts commits, and a report comes from a
       committed frame at most 64 frames back. One line number is chosen
       freely and held for the run.
   * - ``egb_regs``
     - The full register file. APB transfers follow the protocol (setup, then
       access held until ``apb_pready``), and events, commits and the other
       inputs are free.
   * - ``egb_fetch``
     - ``MAX_WIDTH`` 128, ``FETCH_OUTSTANDING`` 2. Widths 64 to 128, heights
       2 and 3, any base below 16 KB. One start is held at a time and a frame
       has read before the next start. Sequence numbers step by one, or by
       any other amount (a bypass run, 0 included) when the fetch is idle and
       the fence shows the last frame read as closed. A cut follows at least
       one record taken by the engine. R returns the beats of each burst in
       order, with any gaps. The fence shows a frame that has begun reading,
       moves only to newer frames, and within one frame only counts lines up
       and closes once. The reference judges the fence by which frame it
       shows, not by its sequence number, so it cannot alias. The short run
       takes frames of 64 by 1, so that three frames fit in its depth, and
       the progress run one such frame with a memory and engine that never
       wait.
   * - ``egb_writeback``
     - ``WB_CREDITS`` 64. Frames of 3 pairs by 2 lines, any base below
       16 KB, any sequence number differing from the last. The engine sends a
       record or a cut marker in any cycle with a credit, and a cut only after
       the first record of a frame. AW, W and B ready and valid are free, and
       B arrives only for a burst whose last beat was sent.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 24 14 14 12 10 26

   * - Property
     - Unit
     - Engine
     - Depth
     - Result
     - Left out
   * - The count never exceeds the depth, and ``push_full`` is set exactly
       at the depth
     - input FIFO
     - abc pdr
     - unbounded
     - pass
     - depth 4,096 and 22-bit entries
   * - A chosen beat is popped exactly once, after every beat pushed before
       it and before every beat pushed after it, with its end bits intact
     - input FIFO
     - abc pdr
     - unbounded
     - pass
     - middle bits of an entry
   * - A FIFO that holds a beat offers one within 3 cycles
     - input FIFO
     - abc pdr
     - unbounded
     - pass
     -
   * - A line bit is cleared only by an OKAY report of a frame not older
       than the last invalidation, and the map equals the reference rule
       (reset, invalidate, error and clear) for every line
     - line map
     - smtbmc yices, k-induction
     - unbounded (k = 6)
     - pass
     - reports more than 64 frames old
   * - A W1C write in the cycle of an event on the same bit leaves it set,
       and IRQ_STATUS and IRQ_ENABLE follow the register rules
     - register file
     - abc pdr
     - unbounded
     - pass
     - APB reads of the registers
   * - ``irq`` equals the OR of IRQ_STATUS and IRQ_ENABLE one cycle later
     - register file
     - abc pdr
     - unbounded
     - pass
     -
   * - Every error counter equals its event count since the last write,
       saturated at 0xFFFF, and never wraps
     - register file
     - abc pdr
     - unbounded
     - pass
     - no planted fault reaches 0xFFFF (see below)
   * - Read bursts of a frame start at the base and follow each other in
       address order, so every record is requested once per frame, and the
       next frame starts at its own base
     - fetch
     - smtbmc bitwuzla
     - 30 cycles
     - pass
     - frames past the second, read errors, record data
   * - Every read burst is exactly as long as allowed (16 beats, the 4 KB
       page or the frame end), never crosses 4 KB, and carries the fixed AR
       attributes
     - fetch
     - smtbmc bitwuzla
     - 30 cycles
     - pass
     - 16-beat bursts are only reached by the cover run
   * - No read burst of frame n+1 is presented unless the fence allows its
       last line (the three fence rules, including bursts that straddle
       lines), and at most ``FETCH_OUTSTANDING`` bursts are outstanding
     - fetch
     - smtbmc bitwuzla
     - 30 cycles
     - pass
     - a third frame is not reached
   * - The same, for frames of 64 by 1, so that the frame after one whose
       sequence number equals or leads its predecessor's is reached
     - fetch
     - smtbmc bitwuzla
     - 36 cycles
     - pass
     - frames of more than one burst
   * - With ``arready`` and ``fetch_eng_ready`` high, every R beat returned
       as soon as it is owed and no cut, a 64 by 1 frame started after reset
       is read and delivered, and the fetch is idle, within 56 cycles
     - fetch
     - smtbmc bitwuzla
     - 60 cycles
     - pass
     - larger and later frames, fence waits, cuts
   * - Write bursts of a frame start at the base, follow each other in
       address order, cover only records received, and end only after 16
       beats, at a 4 KB page or where the frame ended
     - writeback
     - smtbmc bitwuzla
     - 16 cycles
     - pass
     - 16-beat bursts, frames wider than 3 pairs
   * - W beats follow their AW, ``wlast`` ends each burst and ``wstrb`` is
       the low half exactly on the last beat of a frame with an odd record
       count, at most 16 writes are outstanding
     - writeback
     - smtbmc bitwuzla
     - 16 cycles
     - pass
     - the outstanding limit is not reached within the depth
   * - The fence shows the frame of the last B response, counts only lines
       whose every record is acknowledged, and closes only once its frame
       ended with every write acknowledged; line reports come in order and
       only for acknowledged lines
     - writeback
     - smtbmc bitwuzla
     - 16 cycles
     - pass
     - error flags of the line reports, record data

The cover runs (``fetch.cover``, depth 40, and ``writeback.cover``, depth 16)
show that the depths reach the behaviour the properties are about: a read of
frame n+1 behind an open fence, a burst split at a 4 KB page, a read after a
cut, a 16-beat read burst, the first read of the frame after one that repeats
its predecessor's sequence number, a line report of line 1, a frame that closes before
the next frame's first write, and a write burst split at a page.

Fault checks
------------

Each fault below is planted in a copy of its unit under the build folder, and
``make formal-faults`` requires the proof to fail on it.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Fault
     - Change
     - Failing property
   * - FIFO bypass overtakes the RAM
     - direct write no longer waits for a pending RAM read
     - a beat is offered within 3 cycles
   * - FIFO skips an entry
     - read index steps by two
     - no pop from an empty FIFO
   * - line map without the guard
     - every OKAY report clears
     - map equals the reference rule
   * - W1C wins over an event
     - events masked by the written ones
     - IRQ_STATUS follows the register rules
   * - unmasked interrupt
     - ``irq`` from IRQ_STATUS alone
     - ``irq`` follows status and enable
   * - counter clear drops an event
     - a write clears to zero even with an event
     - counter equals its event count
   * - fence compared with the burst's last line by ``>=``
     - off by one on the straddling line
     - fence rules
   * - 4 KB page ignored on reads
     - burst length capped at 16 beats only
     - read burst length
   * - one read burst too many
     - outstanding limit compared with ``<=``
     - outstanding bursts
   * - write burst closed one beat before the page end
     - page test on address 0x3E
     - write burst split
   * - line reported one line early
     - walker target one past the burst's lines
     - line reports only for acknowledged lines
   * - read skips a beat after a page
     - next burst after a 4 KB page starts 64 bytes late
     - read bursts in address order
   * - burst sequencer hangs
     - length stage never moves on
     - frame read and delivered within 56 cycles
   * - fence opens closed
     - a new fence frame starts with ``closed`` set
     - fence closes only once its writes are acknowledged
   * - fence trusted across a bypass run
     - the start after a run leaves the fence trusted
     - fence rules (short run)
   * - fence bypassed
     - the fetch takes every fence as open
     - ``read_after_write`` (``model_dma.short``, step 22)
   * - a beat read twice
     - each read burst after the first starts one beat early
     - ``read_after_write`` (``model_dma.bmc``, step 16)
   * - a write skipped
     - a burst that ends a frame on a half beat is passed on as a cut marker
       and never written
     - ``closed_after_writes`` (``model_dma.short``, step 20)

The saturation of the error counters is proved, but no planted fault shows
that the proof would catch a wrap, because a counterexample needs 65,535
events and the PDR run did not find one within 500 seconds.

Assertions in simulation
------------------------

Every property that a proof asserts about its unit is also written as a
concurrent assertion in the unit's bound checker in ``rtl/chk``, so it is
checked in every simulation that compiles the checker: the register file in
``test-regs``, the fetch and the writeback in ``test-dma``, and all five units
in ``test-top``. Where a proof compares the unit with reference state of its
harness, the checker holds the same reference state. The assumptions of the
harnesses are not repeated, because in simulation the testbench and the
neighbouring units drive the inputs. The covers have no counterpart.

The checkers differ from the harnesses where a simulation cannot choose a
value freely:

* The line map is compared with the reference rule on every line, not on one
  chosen line. The frames since the last invalidation are counted from the
  steps of the frame sequence number.
* The input FIFO checker follows one beat at a time, the first beat pushed
  while none is followed, and compares the whole entry when it is popped.
* The fetch checker finds the frame that the fence shows from the fence
  itself. The fence moves only to newer frames and opens every frame before
  it closes it, so a fence that carries a frame's sequence number and has been
  seen open since that frame's first read shows that frame, even where a
  bypass run made an older frame's number alias with it.
* The drain bound of the fetch is 24 clocks plus one clock per record, which
  is the proof's 56 clocks for a 32-record frame. It is checked for a start
  taken while the fetch is idle, for as long as ``arready`` and
  ``fetch_eng_ready`` stay high, no cut arrives and every R beat is returned
  as soon as it is owed. The bound for larger frames is not proved.
* The writeback checker takes its frames from the engine's ``sof`` and
  ``eof`` flags and snapshots, counts lines in records of each frame's own
  width, holds 16 frames and 32 accepted bursts, and fails if more are open.

The checker assertions are named below by their failure message. Those
marked present before were stated by the checkers already.

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - Proof assertion
     - Proof task
     - Checker and assertion message
   * - ``map_clear_rule``
     - line_map.prove
     - ``egb_line_map_chk``: line bit cleared other than by a current OKAY
       report
   * - ``map_matches_spec``
     - line_map.prove
     - ``egb_line_map_chk``: line lookup differs from the reference rule
   * - ``map_bit_state``
     - line_map.prove
     - ``egb_line_map_chk``: line map differs from the reference rule
   * - ``guard_only_after_invalidate``
     - line_map.prove
     - ``egb_line_map_chk``: guard set without an invalidation
   * - ``guard_distance``
     - line_map.prove
     - ``egb_line_map_chk``: guard sequence number out of step with the frames
       started
   * - ``guard_dropped_late``
     - line_map.prove
     - ``egb_line_map_chk``: guard dropped early
   * - ``w1c_keeps_set``
     - regs.prove
     - ``egb_regs_chk``: W1C write cleared a status bit set in the same cycle
   * - ``status_matches``
     - regs.prove
     - ``egb_regs_chk``: IRQ_STATUS differs from the register rules
   * - ``enable_matches``
     - regs.prove
     - ``egb_regs_chk``: IRQ_ENABLE differs from the register rules
   * - ``irq_follows``
     - regs.prove
     - ``egb_regs_chk``: irq does not follow status and enable (present before,
       equal to the proof's reference together with the two above)
   * - ``counter_matches``
     - regs.prove
     - ``egb_regs_chk``: error counter differs from its event count
   * - ``counter_no_wrap``
     - regs.prove
     - ``egb_regs_chk``: error counter wrapped (present before)
   * - ``fifo_capacity``
     - input_fifo.prove, prove_wide
     - ``egb_input_fifo_chk``: fifo count over its depth (present before)
   * - ``fifo_full_flag``
     - input_fifo.prove, prove_wide
     - ``egb_input_fifo_chk``: fifo full flag other than at the depth
   * - ``fifo_no_underflow``
     - input_fifo.prove, prove_wide
     - ``egb_input_fifo_chk``: fifo offers a beat while empty
   * - ``fifo_once_in_order``
     - input_fifo.prove, prove_wide
     - ``egb_input_fifo_chk``: fifo beat lost, duplicated or out of order
   * - ``fifo_progress``
     - input_fifo.prove, prove_wide
     - ``egb_input_fifo_chk``: fifo holds beats and offers none for three
       cycles
   * - ``read_expected``
     - fetch.bmc, short
     - ``egb_fetch_chk``: read burst of a frame with no start held
   * - ``read_in_order``
     - fetch.bmc, short
     - ``egb_fetch_chk``: read burst not at the next record of its frame
   * - ``read_length``
     - fetch.bmc, short
     - ``egb_fetch_chk``: read burst length other than 16 beats, the 4 KB page
       or the frame end
   * - ``read_no_4k_cross``
     - fetch.bmc, short
     - ``egb_fetch_chk``: read burst too long, misaligned or crossing 4 KB
       (present before)
   * - ``read_fence``
     - fetch.bmc, short
     - ``egb_fetch_chk``: read burst presented before the fence allows its last
       line
   * - ``read_outstanding``
     - fetch.bmc, short
     - ``egb_fetch_chk``: more read bursts open on AR and R than allowed
   * - ``read_attributes``
     - fetch.bmc, short
     - ``egb_fetch_chk``: fixed AR attribute changed
   * - ``frame_drained``
     - fetch.progress
     - ``egb_fetch_chk``: frame not read and delivered in time with nothing
       waiting
   * - ``write_in_order``
     - writeback.bmc
     - ``egb_writeback_chk``: write burst not at the next address of its frame
   * - ``write_split``
     - writeback.bmc
     - ``egb_writeback_chk``: write burst split other than at 16 beats, a 4 KB
       page or the frame end
   * - ``write_only_received``
     - writeback.bmc
     - ``egb_writeback_chk``: write burst covers records not yet received
   * - ``write_no_4k_cross``
     - writeback.bmc
     - ``egb_writeback_chk``: write burst too long, misaligned or crossing 4 KB
       (present before)
   * - ``write_outstanding``
     - writeback.bmc
     - ``egb_writeback_chk``: more than 16 writes outstanding on AW and B
   * - ``write_data_after_address``
     - writeback.bmc
     - ``egb_writeback_chk``: W beat ahead of its AW (present before)
   * - ``write_last_beat``
     - writeback.bmc
     - ``egb_writeback_chk``: wlast not on the last beat of its burst
   * - ``write_strobe``
     - writeback.bmc
     - ``egb_writeback_chk``: wstrb other than the low half on the last beat of
       an odd frame
   * - ``write_attributes``
     - writeback.bmc
     - ``egb_writeback_chk``: fixed AW attribute changed
   * - ``fence_reset``
     - writeback.bmc
     - ``egb_writeback_chk``: fence left its reset value before a response
   * - ``fence_frame``
     - writeback.bmc
     - ``egb_writeback_chk``: fence shows a frame other than that of the last
       response
   * - ``fence_lines_acked``
     - writeback.bmc
     - ``egb_writeback_chk``: fence counts a line not wholly acknowledged
   * - ``fence_closed_acked``
     - writeback.bmc
     - ``egb_writeback_chk``: fence closed before its frame ended and was
       acknowledged
   * - ``fence_open_flag``
     - writeback.bmc
     - ``egb_writeback_chk``: fence open flag not the inverse of closed
   * - ``report_acked``
     - writeback.bmc
     - ``egb_writeback_chk``: line reported before its records were
       acknowledged
   * - ``report_in_order``
     - writeback.bmc
     - ``egb_writeback_chk``: line reports out of order

Every planted fault of the list was also applied to a copy of the sources,
and a simulation that binds the unit's checker was run on the copy with the
error limit raised, so that every failing assertion was counted. The fetch
and writeback faults ran the ``FETCH_OUTSTANDING`` 8 build of ``test-dma``
with ``--set all``, the register faults ``test-regs``, and the FIFO and line
map faults single top-level cases. Assertions that were present before and
failed as well are not listed. Of the twelve top-level cases tried on the
FIFO bypass fault, it failed only ``top_out_stall_128x64`` and
``top_mask_cut_runs``. It passed ``top_main_mono_64x32``,
``top_input_errors``, ``top_out_overflow`` and seven others, because the
bypass overtakes the RAM only where the last RAM word is read in the clock
that a new word is packed. The line map fault passed ``top_color_switch``.
These runs are not a make target.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Fault
     - Run on the copy
     - New checker assertions that failed
   * - FIFO bypass overtakes the RAM
     - ``top_out_stall_128x64``
     - fifo holds beats and offers none for three cycles, fifo beat lost,
       duplicated or out of order
   * - FIFO skips an entry
     - ``top_main_mono_64x32``
     - fifo beat lost, duplicated or out of order (the twin of the failing
       proof assertion, fifo offers a beat while empty, did not fail)
   * - line map without the guard
     - ``top_cut_invalidate``
     - line map differs from the reference rule, line lookup differs from the
       reference rule, line bit cleared other than by a current OKAY report
   * - W1C wins over an event
     - ``test-regs``
     - IRQ_STATUS differs from the register rules, W1C write cleared a status
       bit set in the same cycle
   * - unmasked interrupt
     - ``test-regs``
     - irq does not follow status and enable (present before, the twin of
       ``irq_follows``)
   * - counter clear drops an event
     - ``test-regs``
     - error counter differs from its event count
   * - fence compared with the burst's last line by ``>=``
     - ``test-dma``
     - read burst presented before the fence allows its last line
   * - 4 KB page ignored on reads
     - ``test-dma``
     - read burst length other than 16 beats, the 4 KB page or the frame end
   * - one read burst too many
     - ``test-dma``
     - more read bursts open on AR and R than allowed
   * - write burst closed one beat before the page end
     - ``test-dma``
     - write burst split other than at 16 beats, a 4 KB page or the frame end
   * - line reported one line early
     - ``test-dma``
     - line reported before its records were acknowledged, fence counts a line
       not wholly acknowledged
   * - read skips a beat after a page
     - ``test-dma``
     - read burst not at the next record of its frame
   * - burst sequencer hangs
     - ``test-dma``
     - frame not read and delivered in time with nothing waiting
   * - fence opens closed
     - ``test-dma``
     - fence closed before its frame ended and was acknowledged, fence open
       flag not the inverse of closed
   * - fence trusted across a bypass run
     - ``test-dma``
     - read burst presented before the fence allows its last line

Fetch and writeback together
----------------------------

The ``model_dma`` proof runs ``egb_fetch`` (``MAX_WIDTH`` 66,
``FETCH_OUTSTANDING`` 2) and ``egb_writeback`` (``WB_CREDITS`` 64) as in the
block, with the writeback's fence driving the fetch. The rest of the block is
replaced by an environment in ``dv/formal/model_dma_fv.sv``, which belongs to
the proof and not to the product. The frame controller and the line map are
not instantiated. The environment states the controller's rules for starting,
cutting and bypassing frames from the reference manual instead, so a fault in
that part of the controller's RTL is outside this proof.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Part
     - Environment
   * - frame controller
     - Follows Start of frame and Full bypass. A frame starts only when the
       open frame's first record has reached the engine and fewer than four
       model frames are not yet closed at the writeback. Model frames take
       widths of 64 or 66 pixels (32 or 33 pairs, so bursts straddle lines),
       1 or 2 lines and any base below 8 KB, so size and base change from
       frame to frame. ``seq`` steps by one a frame, bypass frames
       included, ``geom_change`` follows the snapshot rule and
       ``fc_fetch_prev_cut`` is set after a cut model frame. A cut ends the open frame after any number of records from
       the one the engine has reached to the last, and can leave the last
       record as a half pair that is never written. A bypass run, of any
       length from 1 to 256 frames, starts only when the fetch is idle and
       every earlier frame has closed, and the next model frame waits for
       the same.
   * - engine
     - Takes the records of its frame from the fetch in order with free
       ``fetch_eng_ready``, issues ``eng_fetch_cut`` when a cut frame has
       taken its last record, and passes each taken record to the writeback
       in order, at any later cycle with a credit, with ``sof``, ``eol``,
       ``eof``, the line and the parity of its frame. A cut marker follows
       the frame's last record and its fetch cut. The record's address and
       frame travel with it as its position in this order.
   * - memory
     - ``arready``, ``awready`` and ``wready`` are free. R returns the beats
       of each burst in order with free gaps and a free ``rresp``, and B
       comes for a burst whose last beat was sent, with a free ``bresp``, so
       read and write errors occur anywhere.
   * - reset
     - ``rst_n`` falls at any clock and resets both units, the memory and the
       environment, since bursts outstanding at reset are forgotten.

One beat address is chosen freely at the start and held. The properties are
checked at beat granularity (two records), because the fetch always reads
whole beats. The fetch reads the records of lines to initialize like any
other (Model memory traffic, Frames and cuts), so the line map has no part
in the traffic and is not in the proof.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Assertion
     - Property
   * - ``read_in_order``
     - every read burst belongs to a started model frame, starts at the next
       beat of that frame and ends inside it, so no frame reads outside its
       records and a bypass frame reads nothing
   * - ``read_once``
     - the watched beat has been read by the frame being read exactly once
       if it lies below that frame's next beat, and not at all otherwise
   * - ``read_before_take``
     - the engine takes only records whose beat its frame has requested, so
       a complete frame has read every beat
   * - ``read_after_cut``
     - the frame after a cut frame reads only once the cut reached the fetch
   * - ``write_in_order``
     - every write burst belongs to the frame being written, starts at its
       next beat and covers only records that the engine passed on
   * - ``write_once``
     - the watched beat has been written by the frame being written exactly
       once if it lies below that frame's next beat, and not at all otherwise
   * - ``read_after_write``
     - a read of the watched beat is issued only when no earlier frame that
       read it still owes its write: that write has its B response, or the
       frame was cut before the beat
   * - ``write_after_read``
     - a write of the watched beat comes from the frame that read it last,
       once
   * - ``closed_after_writes``
     - a frame closes at the writeback only after all of its write bursts
   * - ``frames_in_order``
     - frames are taken, passed on and closed in the order they started
   * - ``buffer_two_frames``
     - records that the engine passed on and whose beat W has not taken
       belong to at most two frames
   * - ``burst_queue_room``
     - the writeback never pushes a burst into a full burst queue

.. list-table::
   :header-rows: 1
   :widths: 18 42 14 12 14

   * - Task
     - Setting
     - Engine
     - Depth
     - Result
   * - ``model_dma.bmc``
     - all of the above
     - abc bmc3
     - 20 cycles
     - pass, 33 s
   * - ``model_dma.short``
     - frames of 64 by 1 at base 0 or 64, so that a second frame reads a
       record of the first within the depth
     - abc bmc3
     - 28 cycles
     - pass, 143 s
   * - ``model_dma.pdr``
     - all of the above, unbounded
     - abc pdr
     - unbounded
     - undecided at its 300 s limit, no property proved

``make formal`` runs ``model_dma.bmc`` and ``model_dma.short`` and requires
them to pass. ``make formal-known`` (part of ``make formal``) runs
``model_dma.pdr``, which is listed under Known issues, and fails if it passes
or ends other than as listed. The times are wall-clock on one core of a
shared machine. The bounded tasks
are far from the requirement of three whole frames of the largest size: a
frame of 64 by 1 takes at least 32 cycles at the writeback, one record per
cycle, so neither depth holds one whole frame from its start to its last B
response. What the depths do reach is shown by the faults below, which are
caught at the step given. The properties therefore stand proved only for the
first 20 (28) cycles after a reset, and the unbounded proof that the
requirement asks for is not reached (see Limits).

The two bounds hold within both depths. Every credit that the engine holds
reserves a buffer word and a burst queue entry in the writeback, so the
queue cannot overflow. The buffer itself takes beats of any number of
frames, and under the frame controller's rules at most four model frames are
open. No run within the depths brings a third frame into the buffer, so the
two-frame bound is not shown to hold beyond the depths.

Of the properties, only ``read_after_write`` and ``closed_after_writes`` have
been shown to fail on a planted fault (Fault checks). The others passed on
every run and no fault has yet been planted for them. A fetch that takes a
start after a cut frame without waiting for the cut was tried and passed
``model_dma.short``, because the fence keeps the next frame's first read
behind the cut frame's closure for one-line frames. It is not in the list.

The checker ``egb_model_dma_chk`` states the joint properties for
simulation. It is bound to ``egb_top`` (``test-top``) and to the DMA testbench
(``test-dma``), watches the AXI channels and the engine's records to the
writeback, and follows every beat address at once instead of one chosen
beat. A read opens a beat, a write burst marks it written, and the burst's B
response settles it. A cut marker settles the beats that its frame read
beyond its last record. The properties on the fetch's and writeback's own
order (``read_in_order``, ``write_in_order``) are those of the unit
checkers.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Proof assertion
     - ``egb_model_dma_chk`` assertion message
   * - ``read_after_write``, ``read_once``
     - model beat read again before its last write was acknowledged
   * - ``write_after_read``, ``write_once``
     - model beat written without a read of its frame, or twice
   * - ``buffer_two_frames``
     - more than two frames hold records in the writeback buffer
   * - ``burst_queue_room``
     - ``egb_writeback_chk``: present before as the burst queue check

``read_before_take``, ``read_after_cut``, ``closed_after_writes`` and
``frames_in_order`` have no counterpart in simulation yet, because the checker
does not follow the frames of the fetch and the engine.

Writeback tail flag (M22)
-------------------------

The planted fault M22 inverts the tail flag of a burst that a lone even
record closes at the end of its frame. The tail flag is read only by the
next response of the same frame, and the response after one that ended a
frame starts a new frame as long as the burst queue does not overflow.
``make mutant-equiv-m22`` proves by k-induction that the burst queue never
overflows under the rules below, and shows on a miter that the writeback and
a copy with the fault give the same outputs for every input sequence that
keeps them, to a bounded depth of 11 cycles. The unbounded miter
(``make mutant-equiv-m22-induction``) does not close, so the row stays
waived.

The miter drives both copies with the same inputs and compares every output
in every cycle out of reset. The payloads of AW and W are compared while
their valid is high. The harness holds the engine's credit count and whether
the engine is between frames, and nothing else.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Assumption on the writeback's inputs
     - Source
   * - ``eng_wb_valid`` is low while ``rst_n`` is low
     - Model memory traffic, Reset (reset clears every credit)
   * - The engine sends a record or cut marker only while it holds a
       credit. It holds ``WB_CREDITS`` after reset, gains one with every
       ``wb_eng_credit`` pulse and spends one with every record or cut marker
     - Model memory traffic, Unit ports (``wb_eng_credit`` and the credit
       rule); Pixel processing, Issue and latency
   * - A record has ``sof`` set exactly when it is the first record after
       reset, after a record with ``eof`` or after a cut marker
     - Pixel processing, Writeback record (``sof`` from the even pixel);
       Video streams and frames, Lines and frames

Every other input is free: the snapshots, the record's line, parity and
data, ``eol``, where cut markers fall, and every AW, W and B input, so no
rule of the AXI port is needed. A reset may arrive in any cycle.

Registers without a reset (record data, the queues' storage and the buffer
RAM) power up unknown. The miter gives both copies the same unknown values,
as any equivalence of a design with a changed copy of itself does. Bits 0
and 256 of the buffer words, of ``wdata`` and of the records stand for the
data path, which treats every bit alike and which the fault does not reach.
With all 512 bits the base case alone ran for more than 10 minutes.

The helper assertions of the unbounded miter state that the two copies
hold the same state but for the tail flags and the error held back for the
next burst, that a tail flag differs only in an entry that ends its frame
and the held-back error only while the last response ended its frame, that
the queue pointers agree with their counts, that the engine's credits plus
the credit in flight equal the writeback's credits out, that queued bursts
plus the beat stage plus credits out never exceed the 64 queue entries, and
that the burst queue, the response queue, the beat stage and the frame
being received follow each other in tag order: an entry that ends a frame is
followed by one of the other tag.

.. list-table::
   :header-rows: 1
   :widths: 18 40 14 14 14

   * - Task
     - Property
     - Engine
     - Result
     - Time
   * - miter
     - outputs of the two copies equal, 11 cycles
     - smtbmc yices
     - not finished: passed to step 9 and was checking step 10 after about
       7 minutes when this was written
     - over 7 minutes
   * - induction
     - outputs of the two copies equal, with the helper assertions
     - smtbmc yices, k-induction
     - open: the base case passes to depth 2, the induction step fails at
       depth 2 on the burst queue's tag order
     - 306 s
   * - queue
     - no push into the full burst queue
     - smtbmc yices, k-induction
     - pass (k = 1)
     - 7 s
   * - control
     - the miter without the ``eof`` part of the framing rule, 10 cycles
     - smtbmc yices
     - fails as required, on ``line_same`` at cycle 8
     - 39 s
   * - queue_control
     - the queue bound on a copy whose credits reserve no queue entry,
       72 cycles
     - smtbmc yices
     - fails as required, at cycle 66
     - 69 s

The times were taken on one core of the shared machine. Most of the
induction task is spent building the model of the two copies with the
helpers. The induction counterexample was not analysed to the end, and a run
of abc pdr on the same model was stopped after about 5 minutes without an
answer, so it is not known whether a helper is missing or the tag order
helper of the burst queue is written wrongly.

Limits
------

The fetch and writeback proofs are bounded, so they say nothing about states
first reached after 30 (fetch, 36 for one-line frames) or 16 (writeback)
cycles, such as frames past
the second or third, a full write queue or the 16th outstanding write. The
harnesses use widths and heights far below the specification's minimum of 64
by 32 (the writeback runs 6-record frames), so lines of 32 or more pairs are
covered only through the fetch with 32 to 64 pairs per line and 1 to 3 lines.
The progress proof uses a single line of 64 pixels to keep the frame within
reach of the depth.
The joint proof (``model_dma``) runs the two units together with read and
write errors, bypass runs, cuts and reset at any clock, but it is bounded to
20 cycles (28 with one-line frames), which holds no whole frame, and its
unbounded run does not finish. It leaves out the frame controller and engine
RTL, whose frame rules the environment states from the reference manual,
record data (a record's address and frame are carried by its position
alone), frames wider than 66 pixels or taller than 2 lines, and bases at or
above 8 KB.
