Formal proofs
=============

SymbiYosys proves the properties that simulation misses most easily:
ordering, nothing lost or duplicated, the line fence and progress. Each proof
runs on a harness in ``dv/formal`` that instantiates one unit, or the fetch
and the writeback together, at small parameters. The harness constrains the
inputs with assumptions and checks the unit against reference state of its
own (counters, queues, expected addresses) derived from the specification,
not from the RTL.

``make formal`` runs the tasks under `Results`_ and fails on any failed,
undecided or unreached result. ``make formal-known`` runs the two known
failures, ``model_dma.pdr`` and ``model_dma.small_pdr``, outside CI, because
each spends its whole 300 s limit, and fails when either passes or ends other
than as listed. ``make formal-long`` runs ``model_dma.small_bmc``, which is limited to
an hour, and the twelve tasks of ``model_dma_deep``, and lies outside CI. ``make formal-faults`` plants each fault of
``dv/formal/faults.txt`` in a copy of its unit and requires the named task to
fail.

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
       words). Push and pop are free. The chosen beat carries ones in bits 0
       and ``ENTRY_W`` - 1, every other beat zeros.
   * - ``egb_line_map``
     - the full 2,160-line map. Commits, invalidations and line reports are
       free. The sequence number counts commits, and a report comes from a
       committed frame at most 64 frames back. One line is chosen freely and
       held.
   * - ``egb_regs``
     - the full register file. APB transfers follow the protocol, and events,
       commits and the other inputs are free.
   * - ``egb_fetch``
     - ``MAX_WIDTH`` 128, ``FETCH_OUTSTANDING`` 2, widths 64 to 128, heights 2
       and 3, any base below 16 KB. One start is held at a time, and a frame
       has read before the next start. Sequence numbers step by one, or by any
       amount (a bypass run, 0 included) when the fetch is idle and the fence
       shows the last frame read as closed. A cut follows at least one record
       taken by the engine, and every start after a cut frame carries
       ``fc_fetch_prev_cut``. R returns each burst's beats in order with any
       gaps. The fence shows a frame that has begun reading, moves only to
       newer frames, and within a frame only counts lines up and closes once.
       The reference judges the fence by the frame it shows, not by its
       sequence number, so it cannot alias. The short task takes frames of 64
       by 1, so that three fit in its depth and the frame after one whose
       sequence number equals or leads its predecessor's is reached. The
       progress task takes one such frame with a memory and engine that
       never wait.
   * - ``egb_writeback``
     - ``WB_CREDITS`` 64, frames of 3 pairs by 2 lines, any base below 16 KB,
       any sequence number other than the last. The engine sends a record or
       cut marker in any cycle with a credit, and a cut only after a frame's
       first record. AW, W and B handshakes are free, and B arrives only for a
       burst whose last beat was sent.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 26 20 12 18 24

   * - Task
     - Engine
     - Depth
     - Result
     - Make target
   * - ``input_fifo.prove``, ``input_fifo.prove_wide``
     - abc pdr
     - unbounded
     - pass
     - ``formal-input_fifo.prove``, ``formal-input_fifo.prove_wide``
   * - ``line_map.prove``
     - smtbmc yices, k-induction
     - unbounded (k = 6)
     - pass
     - ``formal-line_map.prove``
   * - ``regs.prove``
     - abc pdr
     - unbounded
     - pass
     - ``formal-regs.prove``
   * - ``fetch.bmc``
     - smtbmc bitwuzla
     - 30 cycles
     - pass
     - ``formal-fetch.bmc``
   * - ``fetch.short``
     - smtbmc bitwuzla
     - 36 cycles
     - pass
     - ``formal-fetch.short``
   * - ``fetch.progress``
     - smtbmc bitwuzla
     - 60 cycles
     - pass
     - ``formal-fetch.progress``
   * - ``fetch.cover``
     - smtbmc bitwuzla
     - 44 cycles
     - every cover reached
     - ``formal-fetch.cover``
   * - ``writeback.bmc``
     - smtbmc bitwuzla
     - 16 cycles
     - pass
     - ``formal-writeback.bmc``
   * - ``writeback.cover``
     - smtbmc bitwuzla
     - 16 cycles
     - every cover reached
     - ``formal-writeback.cover``
   * - ``model_dma.bmc``
     - smtbmc bitwuzla
     - 23 cycles
     - pass, 147 s
     - ``formal-model_dma.bmc``
   * - ``model_dma.short``
     - smtbmc bitwuzla
     - 34 cycles
     - pass, 588 s
     - ``formal-model_dma.short``
   * - ``model_dma.order``
     - abc bmc3
     - 4 cycles
     - fails on its fault
     - ``formal-faults`` only
   * - ``model_dma.pdr``
     - abc pdr
     - unbounded
     - undecided at its 300 s limit, no property proved
     - ``formal-known-model_dma.pdr`` (known failure)
   * - ``model_dma.small_bmc``
     - smtbmc bitwuzla
     - 114 cycles
     - undecided at its 3,600 s limit, no failure in 32 cycles
     - ``formal-long`` (fails)
   * - ``model_dma.small_abc``, ``small_cut``, ``small_bounds``
     - abc bmc3
     - 114 cycles
     - fail on their faults
     - ``formal-faults`` only
   * - ``model_dma.small_pdr``
     - abc pdr
     - unbounded
     - undecided at its 300 s limit, no property proved
     - ``formal-known-model_dma.small_pdr`` (known failure)
   * - ``model_dma_read.cut``
     - smtbmc yices
     - unbounded, k = 20
     - pass, 152 s
     - ``formal-model_dma_read.cut``
   * - ``model_dma_read.order``
     - smtbmc yices
     - unbounded, k = 20
     - pass, 175 s
     - ``formal-model_dma_read.order``
   * - ``model_dma_deep``, twelve tasks of one assertion each
     - abc bmc3
     - 68 cycles
     - undecided at its 300 s limit, no failure in 24 to 62 cycles
     - ``formal-long`` (fails)

The times are wall-clock on one core of a shared machine, from the task's own
target. The covers reach a read of frame n+1 behind an open fence, a burst
split at a 4 KB page, a read after a cut, a 16-beat read burst, the first
read of the frame after one that repeats its predecessor's sequence number
(step 40), a report of line 1, a frame that closes before the next frame's
first write, and a write burst split at a page.

.. list-table::
   :header-rows: 1
   :widths: 46 20 34

   * - Property
     - Task
     - Left out
   * - the count never exceeds the depth, and ``push_full`` is set exactly at
       the depth
     - ``input_fifo``
     - depth 4,096 and 22-bit entries
   * - a chosen beat is popped exactly once, after every beat pushed before it
       and before every beat pushed after it, with its end bits intact
     - ``input_fifo``
     - middle bits of an entry
   * - a FIFO that holds a beat offers one within 3 cycles
     - ``input_fifo``
     -
   * - a line bit is cleared only by an OKAY report of a frame not older than
       the last invalidation, and the map follows the reference rule (reset,
       invalidate, error and clear) on every line
     - ``line_map.prove``
     - reports more than 64 frames old
   * - a W1C write in the cycle of an event on the same bit leaves it set,
       and IRQ_STATUS and IRQ_ENABLE follow the register rules
     - ``regs.prove``
     - APB reads
   * - ``irq`` equals the OR of IRQ_STATUS and IRQ_ENABLE one cycle later
     - ``regs.prove``
     -
   * - every error counter equals its event count since the last write,
       saturated at 0xFFFF, and never wraps
     - ``regs.prove``
     - no planted fault reaches 0xFFFF
   * - read bursts of a frame start at its base and follow in address order,
       so every record is requested once per frame
     - ``fetch.bmc``, ``short``
     - frames past the second, read errors, record data
   * - every read burst is exactly as long as allowed (16 beats, the 4 KB
       page or the frame end), never crosses 4 KB, and carries the fixed AR
       attributes
     - ``fetch.bmc``, ``short``
     - 16-beat bursts, reached only by the cover
   * - no read burst of frame n+1 is presented unless the fence allows its
       last line (the three fence rules, straddling bursts included), and at
       most ``FETCH_OUTSTANDING`` bursts are outstanding
     - ``fetch.bmc``, ``short``
     - a third frame (``bmc``), frames of more than one burst (``short``)
   * - with ``arready`` and ``fetch_eng_ready`` high, R beats returned as soon
       as owed and no cut, a 64 by 1 frame started after reset is read and
       delivered, and the fetch idle, within 56 cycles
     - ``fetch.progress``
     - larger and later frames, fence waits, cuts
   * - write bursts of a frame start at its base, follow in address order,
       cover only records received, and end only after 16 beats, at a 4 KB
       page or at the frame end
     - ``writeback.bmc``
     - 16-beat bursts, frames wider than 3 pairs
   * - W beats follow their AW, ``wlast`` ends each burst, ``wstrb`` is the
       low half exactly on the last beat of a frame with an odd record count,
       and at most 16 writes are outstanding
     - ``writeback.bmc``
     - the outstanding limit is not reached
   * - the fence shows the frame of the last B response, counts only lines
       whose every record is acknowledged, and closes only once its frame
       ended with every write acknowledged. Line reports come in order and
       only for acknowledged lines
     - ``writeback.bmc``
     - error flags of the reports, record data

Fault checks
------------

``make formal-faults`` requires the named task to fail on each fault below.
Of its 43 faults, 38 made their task fail, in runs of the fault script on
groups of rows. ``model_fence_bypass_bounds`` and ``model_stale_cut`` were
not caught within their 1,800 s limits, and ``model_fence_bypass_deep``,
``model_start_before_cut_deep`` and ``model_stale_cut_deep`` within their
300 s limits (`Fetch and writeback together`_). The rows of
``model_dma_read``, ``model_dma_write`` and ``model_dma_deep`` were run as
groups after the others, and the four of ``model_dma_write`` fail at the
induction step.
Each fault was also applied to a copy of the sources and run in simulation
with the unit's checker bound and the error limit raised, outside any make
target: fetch and writeback faults in the ``FETCH_OUTSTANDING`` 8 build of
``test-dma`` with ``--set all``, register faults in ``test-regs``, and FIFO
and line map faults in the top-level case named. The last column names the
checker assertions that failed there by the proof assertion that each states
(`Assertions in simulation`_).

.. list-table::
   :header-rows: 1
   :widths: 22 24 20 34

   * - Fault
     - Change
     - Failing property
     - Failing in simulation
   * - FIFO bypass overtakes the RAM
     - direct write no longer waits for a pending RAM read
     - a beat is offered within 3 cycles
     - ``top_out_stall_128x64``: ``fifo_progress``, ``fifo_once_in_order``
   * - FIFO skips an entry
     - read index steps by two
     - no pop from an empty FIFO
     - ``top_main_mono_64x32``: ``fifo_once_in_order`` (not
       ``fifo_no_underflow``)
   * - line map without the guard
     - every OKAY report clears
     - map follows the reference rule
     - ``top_cut_invalidate``: ``map_bit_state``, ``map_matches_spec``,
       ``map_clear_rule``
   * - W1C wins over an event
     - events masked by the written ones
     - IRQ_STATUS follows the register rules
     - ``status_matches``, ``w1c_keeps_set``
   * - unmasked interrupt
     - ``irq`` from IRQ_STATUS alone
     - ``irq`` follows status and enable
     - ``irq_follows``
   * - counter clear drops an event
     - a write clears to zero even with an event
     - counter equals its event count
     - ``counter_matches``
   * - fence compared with the burst's last line by ``>=``
     - off by one on the straddling line
     - fence rules
     - ``read_fence``
   * - 4 KB page ignored on reads
     - burst length capped at 16 beats only
     - read burst length
     - ``read_length``
   * - one read burst too many
     - outstanding limit compared with ``<=``
     - outstanding bursts
     - ``read_outstanding``
   * - write burst closed one beat before the page end
     - page test on address 0x3E
     - write burst split
     - ``write_split``
   * - line reported one line early
     - walker target one past the burst's lines
     - reports only for acknowledged lines
     - ``report_acked``, ``fence_lines_acked``
   * - read skips a beat after a page
     - next burst after a page starts 64 bytes late
     - read bursts in address order
     - ``read_in_order``
   * - burst sequencer hangs
     - length stage never moves on
     - frame read and delivered within 56 cycles
     - ``frame_drained``
   * - fence opens closed
     - a new fence frame starts with ``closed`` set
     - fence closes only once its writes are acknowledged
     - ``fence_closed_acked``, ``fence_open_flag``
   * - fence trusted across a bypass run
     - the start after a run leaves the fence trusted
     - fence rules (``short``)
     - ``read_fence``

Of twelve top-level cases, only ``top_out_stall_128x64`` and
``top_mask_cut_runs`` failed on the FIFO bypass fault, because the bypass
overtakes the RAM only where the last RAM word is read in the clock that a new
word is packed. The line map fault passed ``top_color_switch``. The faults of
the joint proof are listed under `Fetch and writeback together`_.

Assertions in simulation
------------------------

Every property that a proof asserts about its unit is also a concurrent
assertion in the unit's bound checker in ``rtl/chk``: the register file in
``test-regs``, the fetch and the writeback in ``test-dma``, and all five units
in ``test-top``. Where a proof compares the unit with reference state, the
checker holds the same state. The assumptions are not repeated, because the
testbench and the neighbouring units drive the inputs, and the covers have no
counterpart. In the table below, the checker is named on the first row of
its group. The checkers differ from the harnesses where a simulation cannot
choose a value freely:

* The line map is compared with the reference rule on every line, and the
  frames since the last invalidation are counted from the steps of the
  sequence number.
* The FIFO checker follows one beat at a time, the first pushed while none is
  followed, and compares the whole entry when it is popped.
* The fetch checker takes the frame that the fence shows from the fence
  itself. The fence moves only to newer frames and opens every frame before
  closing it, so a fence that carries a frame's sequence number and has been
  seen open since that frame's first read shows that frame, even where a
  bypass run made an older number alias with it.
* The fetch's drain bound is 24 clocks plus one per record, the proof's 56
  for a 32-record frame. It is checked for a start taken while the fetch is
  idle, for as long as ``arready`` and ``fetch_eng_ready`` stay high, no cut
  arrives and every R beat is returned as soon as owed.
* The writeback checker takes frames from the engine's ``sof`` and ``eof``
  and snapshots, counts lines in records of each frame's own width, holds 16
  frames and 32 accepted bursts, and fails if more are open.

The fetch checker also asserts that a start after a cut frame is never taken
before that frame's cut, which the fetch proof cannot reach because its
harness gives every such start ``fc_fetch_prev_cut``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Proof assertion
     - Checker assertion message
   * - ``map_clear_rule``
     - ``egb_line_map_chk``: line bit cleared other than by a current OKAY
       report
   * - ``map_matches_spec``
     - line lookup differs from the reference rule
   * - ``map_bit_state``
     - line map differs from the reference rule
   * - ``guard_only_after_invalidate``
     - guard set without an invalidation
   * - ``guard_distance``
     - guard sequence number out of step with the frames started
   * - ``guard_dropped_late``
     - guard dropped early
   * - ``w1c_keeps_set``
     - ``egb_regs_chk``: W1C write cleared a status bit set in the same cycle
   * - ``status_matches``, ``enable_matches``
     - IRQ_STATUS (IRQ_ENABLE) differs from the register rules
   * - ``irq_follows``
     - irq does not follow status and enable (the proof's reference together
       with the two above)
   * - ``counter_matches``
     - error counter differs from its event count
   * - ``counter_no_wrap``
     - error counter wrapped
   * - ``fifo_capacity``
     - ``egb_input_fifo_chk``: fifo count over its depth
   * - ``fifo_full_flag``
     - fifo full flag other than at the depth
   * - ``fifo_no_underflow``
     - fifo offers a beat while empty
   * - ``fifo_once_in_order``
     - fifo beat lost, duplicated or out of order
   * - ``fifo_progress``
     - fifo holds beats and offers none for three cycles
   * - ``read_expected``
     - ``egb_fetch_chk``: read burst of a frame with no start held
   * - ``read_in_order``
     - read burst not at the next record of its frame
   * - ``read_length``
     - read burst length other than 16 beats, the 4 KB page or the frame end
   * - ``read_no_4k_cross``
     - read burst too long, misaligned or crossing 4 KB
   * - ``read_fence``
     - read burst presented before the fence allows its last line
   * - ``read_outstanding``
     - more read bursts open on AR and R than allowed
   * - ``read_attributes``
     - fixed AR attribute changed
   * - ``frame_drained``
     - frame not read and delivered in time with nothing waiting
   * - ``write_in_order``
     - ``egb_writeback_chk``: write burst not at the next address of its
       frame
   * - ``write_split``
     - write burst split other than at 16 beats, a 4 KB page or the frame end
   * - ``write_only_received``
     - write burst covers records not yet received
   * - ``write_no_4k_cross``
     - write burst too long, misaligned or crossing 4 KB
   * - ``write_outstanding``
     - more than 16 writes outstanding on AW and B
   * - ``write_data_after_address``
     - W beat ahead of its AW
   * - ``write_last_beat``
     - wlast not on the last beat of its burst
   * - ``write_strobe``
     - wstrb other than the low half on the last beat of an odd frame
   * - ``write_attributes``
     - fixed AW attribute changed
   * - ``fence_reset``
     - fence left its reset value before a response
   * - ``fence_frame``
     - fence shows a frame other than that of the last response
   * - ``fence_lines_acked``
     - fence counts a line not wholly acknowledged
   * - ``fence_closed_acked``
     - fence closed before its frame ended and was acknowledged
   * - ``fence_open_flag``
     - fence open flag not the inverse of closed
   * - ``report_acked``
     - line reported before its records were acknowledged
   * - ``report_in_order``
     - line reports out of order

Fetch and writeback together
----------------------------

The ``model_dma`` proof runs ``egb_fetch`` (``MAX_WIDTH`` 66,
``FETCH_OUTSTANDING`` 2) and ``egb_writeback`` (``WB_CREDITS`` 64) as in the
block, with the writeback's fence driving the fetch. The rest of the block is
replaced by an environment in ``dv/formal/model_dma_fv.sv``, which states the
frame controller's rules from the specification, so a fault in that part of
the controller's RTL is outside this proof. The line map takes no part,
because the fetch reads the records of lines to initialize like any other
(Model memory traffic, Frames and cuts).

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Part
     - Environment
   * - frame controller
     - follows Start of frame and Full bypass. A frame starts only when the
       open frame's first record has reached the engine and fewer than four
       model frames are open at the writeback. Model frames are 64 or 66
       pixels wide (so bursts straddle lines), 1 or 2 lines high, at any base
       below 8 KB, changing from frame to frame. ``seq`` steps by one a frame,
       bypass frames included, ``geom_change`` follows the snapshot rule and
       ``fc_fetch_prev_cut`` is set after a cut model frame. A cut ends the
       open frame after any number of records from the one the engine has
       reached to the last, and can leave a half pair that is never written.
       A bypass run of 1 to 256 frames, and the model frame after it, start
       only when the fetch is idle and every earlier frame has closed.
   * - engine
     - takes its frame's records from the fetch in order with free
       ``fetch_eng_ready``, issues ``eng_fetch_cut`` when a cut frame has
       taken its last record, and passes each record to the writeback in
       order at any later cycle with a credit, with ``sof``, ``eol``,
       ``eof``, line and parity. A cut marker follows the frame's last record
       and its fetch cut. A record's address and frame travel as its position
       in this order.
   * - memory
     - ``arready``, ``awready`` and ``wready`` are free. R returns each
       burst's beats in order with free gaps and ``rresp``, and B comes for a
       burst whose last beat was sent, with a free ``bresp``.
   * - reset
     - ``rst_n`` falls at any clock and resets both units, the memory and the
       environment, since bursts outstanding at reset are forgotten.

One beat address is chosen freely and held. The properties are checked per
beat (two records), because the fetch always reads whole beats.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Assertion
     - Property
   * - ``read_in_order``
     - every read burst belongs to a started model frame, starts at that
       frame's next beat and ends inside it, so a bypass frame reads nothing
   * - ``read_once``
     - the frame being read has read the watched beat exactly once if it lies
       below the frame's next beat, and not at all otherwise
   * - ``read_before_take``
     - the engine takes only records whose beat its frame has requested,
       compared within one frame
   * - ``read_after_cut``
     - the frame after a cut frame reads only once the cut reached the fetch
   * - ``write_in_order``
     - every write burst belongs to the frame being written, starts at its
       next beat and covers only records that the engine passed on
   * - ``write_once``
     - as ``read_once``, for writes
   * - ``read_after_write``
     - the watched beat is read only when no earlier frame that read it still
       owes its write: that write has its B response, or the frame was cut
       before the beat. A read burst that was presented before its frame's
       cut must stay valid until it is accepted. When that happens after the
       frame's cut marker has passed to the writeback, the burst lies beyond
       the records written and owes nothing (Model memory traffic, Frames and
       cuts)
   * - ``write_after_read``
     - a write of the watched beat comes once, from the frame that read it
       last
   * - ``closed_after_writes``
     - a frame closes at the writeback only after all of its write bursts
   * - ``frames_in_order``
     - frames are taken, passed on and closed in the order they started
   * - ``buffer_two_frames``
     - records passed on whose beat W has not taken belong to at most two
       frames
   * - ``burst_queue_room``
     - the writeback never pushes into a full burst queue

``model_dma.short`` takes frames of 64 by 1 at base 0 or 64, so that a second
frame reads a record of the first within its depth. ``model_dma.order`` is
``short`` without ``closed_after_writes``, for the fault on
``frames_in_order``. A run of abc pdr on each property alone proved none
within 900 s. The model holds about 5,760 registers, 4,032 of them in the
writeback's burst queue of 64 entries.

The small tasks shrink both units so that three frames take fewer clocks. The
fetch reads bursts of at most 2 beats (``BURST_BEATS``) with ``MAX_WIDTH`` 16,
and frames are 8 or 10 pixels wide and 1 or 2 lines high, at any base below
8 KB. A read burst then holds at most 4 records, the fewest that a line
holds, so no burst holds the last record of more than one line, which the
specification's minimum width ensures at full size. The writeback has 4
credits, a buffer of 8 beats, 2 writes outstanding and a burst queue of 4
entries (``BUF_WORDS``, ``WRITES_MAX`` and ``AWQ_DEPTH``, whose defaults are
those of the block). The record data reaches no property, and the script
cuts its bits out of the muxes and registers, which leaves about 1,640 of
3,730 register bits.

The requirement asks for three whole frames of the largest size. ``make
formal-depth`` simulates the harness with no wait in the environment and
counts the clocks from reset until each frame has closed. A task checks a
closure only with a depth of one more than its clock.

.. list-table::
   :header-rows: 1
   :widths: 20 20 36 24

   * - Frames
     - Tasks
     - Clocks to the first, second and third closure
     - Depth for three frames
   * - 64 by 1
     - ``short``
     - 69, 131, 193
     - 194
   * - 66 by 2
     - ``bmc``, ``pdr``
     - 104, 199, 294
     - 295
   * - 8 by 1
     - small, ``model_dma_deep``
     - 27, 47, 67
     - 68
   * - 10 by 1
     - small
     - 32, 57, 82
     - 83
   * - 8 by 2
     - small
     - 37, 66, 95
     - 96
   * - 10 by 2
     - small
     - 43, 78, 113
     - 114

The bounded tasks of the full model hold no whole frame from its start to its
last B response. The small tasks take the depth of 114 from the largest small
frame, and none reaches it. ``model_dma.small_bmc`` found no failure in the
first 32 cycles and stopped at its 3,600 s limit (``formal-long``). In runs
outside make, abc bmc3 checked 25 cycles of ``small_abc`` in 260 s and 37
cycles of ``small_cut`` in 200 s, with the time per cycle doubling every one
or two cycles. ``small_pdr`` proved no property within its 300 s limit
(``formal-known-model_dma.small_pdr``), and runs of 12 minutes on the whole
model and of 7 minutes on ``read_after_cut`` alone, outside make, proved none
either. k-induction (smtbmc yices) on the harness alone, also run outside make, failed its
induction step at once: at k = 6 on ``write_in_order``, from a state in which
the writeback's next AW address lies outside every frame, and at k = 8 on
``read_after_cut`` alone, from a state in which the fetch reads a frame that
the environment never started.

Unbounded proof of the read side
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The read side of the small model is proved without a bound by
``dv/formal/model_dma_read.sby``, with k-induction (smtbmc yices) at a depth
of 20. Its top module ``model_dma_read_fv``, in
``dv/formal/model_dma_read_inv.sv``, instantiates the harness unchanged and
adds helper assertions that tie the harness's bookkeeping to the state of the
fetch. The helpers are assertions of the same task, so they are proved
together with the properties. The write-side assertions are removed from the
model, not assumed, and no assumption is added to the harness's environment.
The helpers read the units' registers by hierarchical names and change no RTL.

.. list-table::
   :header-rows: 1
   :widths: 22 40 24 14

   * - Task
     - Properties proved
     - Target
     - Time
   * - ``model_dma_read.cut``
     - ``read_after_cut``
     - ``formal-model_dma_read.cut``
     - 152 s
   * - ``model_dma_read.order``
     - ``read_in_order``, ``read_once``, ``read_before_take``
     - ``formal-model_dma_read.order``
     - 175 s

The helpers name frames by start number, as the harness does. The frame that
the fetch took last is the number of starts less one, and less one more while
the fetch holds a start that it has not taken.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Helper assertions
     - Invariant
   * - ``open_uncut``, ``cut_remembered``, ``prev_cut_marked``,
       ``bypass_drained``, ``closed_taken``
     - The environment's open, cut and bypass flags agree with the ring of
       frames. An open frame is not cut, a cut last frame stays marked until
       the next start, every frame has drained after a bypass start, and a
       frame that is no longer open has had its first record taken.
   * - ``started_frames``, ``take_frame``, ``take_count_range``
     - Every frame from the engine's to the last started has a legal base,
       width and height in the ring, its cut count lies inside the frame, and
       the engine's count lies inside the engine's frame.
   * - ``held_open``, ``held_prev_cut``, ``held_take``, ``held_frame``
     - A start held by the fetch belongs to the last started frame, which is
       open and has given the engine no record. Its snapshot equals the
       ring's entry, and it carries the cut flag of the frame before unless
       the engine has passed that frame.
   * - ``fetch_frame``, ``fetch_started``
     - The fetch's frame registers equal the ring's entry of the frame it
       took last. Before its first start the fetch is idle and the harness
       has counted no read.
   * - ``take_near``, ``take_past_cut``, ``take_past_read``, ``cut_seen``
     - The engine's frame lies between the one before the fetch's frame and
       the last started. It is past the frame before the fetch's if that
       frame was cut, past the fetch's frame only when the fetch has stopped
       reading, and past it whenever the fetch has seen a cut.
   * - ``pos_range``, ``pos_even``, ``pos_start``, ``pos_addr``,
       ``pos_read``
     - The sequencer's line and pair lie inside the fetch's frame, or at its
       end once reading has stopped. While a burst is to come, the records
       before the position are even. The position's address is the frame's
       base plus 32 bytes a record, and the harness's next and last beat of
       the frame follow from the position.
   * - ``calc_cap``, ``calc_len``, ``calc_pos``, ``calc_line``
     - From the sequencer step that sets it on, each burst register equals
       its function of the position: the page room, the burst length, the AR
       address and length, the frame end, the next address and the next line
       and pair.
   * - ``seq_state_range``, ``reading_busy``, ``issue_valid``,
       ``issue_state``
     - The sequencer holds a legal state, is busy while reading, and is in
       the issue step exactly while AR is valid.
   * - ``read_first``, ``read_frame``, ``read_partial``, ``read_pending``,
       ``read_idle``, ``read_cut``, ``read_extra``, ``pending_cut``,
       ``read_count``, ``read_none``, ``take_read``
     - The harness's read frame is the fetch's frame once the fetch has
       issued a burst of it, and the frame before otherwise. The harness
       takes the frame as read exactly when the fetch has no burst of it left
       to issue, and its cut flags mark an AR that is still valid after the
       fetch's cut. The engine's frame is the read frame, the one before or,
       with no record taken, the one after.
   * - ``port_bursts``, ``port_room``, ``port_beat``, ``port_lengths``
     - The memory's queue holds exactly the fetch's outstanding bursts, each
       of at most ``BURST_BEATS`` beats, and has room for the AR that waits.
   * - ``track_bursts``, ``track_pointers``, ``slice_open``,
       ``slice_range``, ``slice_pointers``, ``drop_range``
     - The burst tracker holds the bursts on the port and those whose last
       beat waits in the R slice. The slice's newest beat ends a burst exactly
       when no burst is half returned. The bursts to drop are the oldest, and
       after a cut they are all of them and the AR that waits.
   * - ``reserved_beats``, ``used_words``, ``buffer_pointers``,
       ``hold_room``, ``hold_pointers``
     - The fetch's reserved words are the beats of the waiting AR, the slice
       and the port. Its used words are the reserved and the stored words,
       and the buffer and hold pointers agree with their counts.
   * - ``records_owed``
     - The records that the fetch holds or will deliver (hold registers, the
       word being read, the buffer, the slice and the port, less the dropped
       bursts and the empty half of an odd frame's last beat) equal the
       records that the harness has seen requested and the engine has not
       taken.

``read_after_write`` is not proved. Task ``fence`` of the same file has no
target. Its top module ``model_dma_fence_fv``, in
``dv/formal/model_dma_fence_inv.sv``, instantiates ``model_dma_read_fv`` with
the ``FENCE_INV`` block and adds two groups of helper assertions. The first
group (the ``inv_`` assertions) relates the harness's frame, send and AW
pointers to the writeback's credits, beat stage, burst builder and queues.
The second group ties the harness's debt on the watched beat, and the
sequence numbers, to the frames, the fetch and the writeback's response side. The task keeps every property of the
model except ``buffer_two_frames``, because no helper covers the W side, and
every helper is an assertion of the same task.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Helper assertions
     - Invariant
   * - ``owed_frame``
     - A debt belongs to a started frame that is the read frame or older.
   * - ``owed_write``, ``owed_ahead``, ``writes_queued``
     - Only a debt can have its AW burst sent. The harness's and the
       writeback's counts of write bursts without a B response equal the
       write bursts in the response queue, and more bursts are counted than
       lie ahead of the watched write.
   * - ``owed_by_reader``
     - Every frame from the write frame to the read frame that has read the
       watched beat and not yet sent its AW owes it. A frame older than the
       read frame has read all beats that it passes on.
   * - ``owed_inside``, ``owed_read``, ``owed_sent``
     - The frame of a debt is not closed and holds the watched beat. Its AW
       has been sent exactly when the write pointer lies past the beat, and
       a debt of the read frame lies below its next beat. A frame that has
       passed all its records on owes only a beat that it passed on.
   * - ``read_unstarted``, ``read_covers_taken``, ``read_extra_beyond``
     - The read frame has read a burst unless it is the frame before the
       oldest open one. The engine has taken no record of it beyond its next
       beat, and a burst left over after its cut lies past the beats that
       the frame passes on.
   * - ``unfenced_closed``
     - A fetch that reads without the fence follows only closed frames.
   * - ``awq_seq``, ``bq_seq``, ``intake_seq``, ``stage_seq``,
       ``fence_seq``
     - Every queued burst and response, the intake, the beat stage and the
       fence carry the sequence number of their frame in the ring. The tag of
       a frame is the inverse of the low bit of its start number.
   * - ``fetch_seq``, ``prev_seq``, ``held_seq``
     - The fetch's sequence registers equal the ring's entries of the frame
       that it took last, of the frame before, which it follows by one while
       it uses the fence, and of the start that it holds.
   * - ``fence_reset``, ``walker_range``
     - Before the first response the fence is closed and counts no line. The
       reported line never passes the walker's target, and the target never
       passes the frame height.
   * - ``fence_flags``, ``fence_frame_sent``
     - The fence's open flag is the inverse of its closed flag. An open fence
       shows the oldest open frame, which has passed records on.
   * - ``send_origin``, ``send_position``
     - The harness's pair and line of the next record lie inside the send
       frame and count its records sent, and both are zero before its first
       record.
   * - ``half_lines``, ``beat_lines``, ``build_lines``, ``awq_lines``,
       ``bq_lines``
     - The line counts held by the half beat, the beat stage, the burst
       builder, the queued bursts and the queued responses never pass
       ``MAX_LINES``.
   * - ``start_seq_next``, ``start_unseen``
     - Unless a bypass run came between, the next start carries the sequence
       number of the last started frame plus one. No frame is open before
       the first model frame.
   * - ``intake_open``, ``intake_idle``, ``bq_frame``
     - The writeback has a frame open exactly while the harness has passed
       records of it on, and between frames it holds the tag of the frame
       before. Every queued response belongs to a frame that has passed
       records on, and a frame end to a frame older than the send frame.
   * - ``ar_waiting_clear``
     - An AR that waits covers no beat that is owed.

The helpers hold in the base case, a bounded run of 20 steps from reset. The
induction step of ``fence`` at depth 20 (smtbmc yices, run with ``sby
dv/formal/model_dma_read.sby fence`` outside make) fails after 490 s on
``ar_waiting_clear``. It starts from a state in which the fence shows the
oldest open frame with both of its lines reported, while that frame still
owes the watched beat and has not sent its AW, so the fetch's gate lets a
burst of the next frame over the beat pass. No property of the task
therefore counts as proved. The helpers still missing state the fence's
reported lines against the B responses of the watched write, so that a line
that holds an owed beat is never reported, and carry ``ar_waiting_clear``
back to the burst that the sequencer plans at the fence gate.
``read_after_write`` therefore holds only to the depths reached
above.

Unbounded proof of the write side
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``model_dma_write.write`` proves five write-side properties of the small model
unbounded: ``write_in_order``, ``write_once``, ``closed_after_writes``,
``frames_in_order`` and ``burst_queue_room``. It runs k-induction with k = 1
on smtbmc bitwuzla, and took 103 s on one core (``make
formal-model_dma_write.write``). With smtbmc yices, the same task had not
closed its induction step after 10 minutes, so it runs on Bitwuzla. The harness is compiled with ``WRITE_ONLY``, which leaves out the
read-side assertions, and ``WRITE_INV``, which includes the helper invariants
of ``dv/formal/model_dma_write_inv.sv``. Every helper is an assertion of the
same proof. The environment is that of the harness, and no assumption was
added. The helpers read the writeback's registers and queue entries by
hierarchical reference, and one register of their own (``frame_lines_q``)
records the height of each started frame.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Invariant
     - States
   * - ``inv_credits``, ``inv_entries``
     - the engine's credits plus the credit in flight equal the writeback's
       ``credits_out_q``, and queued bursts, the beat stage and the credits
       out together take at most ``AWQ_DEPTH`` entries, as in the burst queue
       proof of planted fault M22
   * - ``inv_awq_pointers``, ``inv_bq_pointers``
     - the write pointer of the burst queue and of the response queue lies
       ``count_q`` entries past the read pointer
   * - ``inv_close_behind_start``, ``inv_send_behind_start``,
       ``inv_take_behind_send``
     - frames close, are passed on, are taken and start in that order, with
       at most four open
   * - ``inv_ends_pending``
     - the frames passed on and not yet closed are as many as the frame ends
       held by the beat stage, both queues and ``close_pending_q``
   * - ``inv_take_count``, ``inv_send_count``, ``inv_send_limit``,
       ``inv_open_frame``
     - the engine's counts lie within their frame, sending never passes
       taking, and the open frame is not cut
   * - ``inv_frame_geometry``, ``inv_frame_cut``
     - every open frame has a base, width, height, record total and cut that
       a start and a cut allow
   * - ``inv_awq_marker``, ``inv_awq_addr``, ``inv_awq_fit``, ``inv_awq_end``
     - a queued burst belongs to the frame after the frame ends ahead of it,
       starts at the beats of that frame issued on AW plus those of the bursts
       ahead of it, fits in the beats its records formed, and reaches the
       frame's last beat if it ends the frame. A marker ends its frame
   * - ``inv_build_addr``, ``inv_beat_addr``, ``inv_build_sum``
     - the burst builder and the beat stage continue the queue, and the beats
       issued, queued, built and staged of the frame being passed on add up to
       the beats that its records formed
   * - ``inv_stage_frame``, ``inv_stage_one``, ``inv_stage_idle``,
       ``inv_half``, ``inv_rec_slot``
     - the intake and the beat stage agree with the engine's frame and count
   * - ``inv_write_window``, ``inv_write_next``, ``inv_resp_written``,
       ``inv_write_lag``
     - the harness's AW pointer lies between the oldest open frame and the
       frame being passed on, past every frame whose end reached the response
       side, and at most one frame behind the first queued burst

Note that the environment lets the engine take or send a record in the cycle
of a cut, so a cut frame can hold one record more than its cut. Such a frame
never ends, which no safety property sees, and ``inv_take_count`` and
``inv_send_limit`` allow that record.

``write_after_read`` and ``buffer_two_frames`` remain bounded, because both
rest on the read side and the fence as well. ``model_dma_write.all`` asserts
all seven properties with the same invariants and has no make target. Its
induction step fails within 10 s, first on ``buffer_two_frames``, from a state
in which the harness's W pointer (``wout_id_q``) lies two frames behind the
oldest open frame with ``wout_next_q`` at 255, because no invariant relates
the W beats to the writeback's W queue, buffer read pointer and W output
FIFO. With ``buffer_two_frames`` left out, it fails on ``write_after_read``,
from a state in which the watched beat is owed by a frame that has not
started, with its write already counted, while frame 6 issues a write over
the beat. No invariant yet relates the debt registers (``owed_q``,
``owed_id_q``, ``owed_aw_q``) to the reads of each frame.

Task ``model_dma_write.buffer`` keeps ``buffer_two_frames`` as well and adds
the helper assertions of ``dv/formal/model_dma_wbuf_inv.sv``, compiled with
``BUFFER_INV``. They relate the harness's W pointer (``wout_id_q``,
``wout_next_q``) to the writeback's W side, listed in the table below. The
task has no make target, because its induction step fails within 10 s (smtbmc
bitwuzla, k = 1, run with ``sby -f dv/formal/model_dma_write.sby buffer``
outside make). It fails on ``buffer_two_frames`` from a state in which frame 0
still has one beat to send on W, frames 1 and 2 have been passed on, and frame
2 passes its cut marker. The writeback has taken no B response yet and the
fetch holds no previous frame to wait on (``prev_valid_q`` is low), so no
helper of the write side stops frame 2 from having read before the fence
allowed it. The bound therefore rests on the fence, and the helpers still
missing are those that tie the fetch's fence registers and the writeback's
response side to the frames.

The new helpers are not proved either. Task ``model_dma_write.wside`` adds
them to ``write``, without ``buffer_two_frames``, and its induction step fails
within 15 s on ``inv_bq_beats`` and ``inv_wout_next`` from a state in which
the last W beat of frame 0 and the first of frame 2 leave on consecutive
clocks, with frame 1 a cut frame of no beats between them. The harness then
counts the beat of frame 2 to frame 1, which never completes. By the fetch's
fence logic, frame 2 reads only once the fence has passed frame 1, which
happens after every response of frame 0, so the state should not be reachable,
but no helper states it. The helpers are therefore left out of ``write``. They
hold in the base case. Bounded runs of ``buffer`` from reset, from a copy of
the task in bounded mode run outside make (smtbmc bitwuzla, one core), found
no failure of them or of ``buffer_two_frames`` in 24 steps (65 s), and in 34
steps (steps 0 to 33, 1,279 s) before that run was stopped.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Invariant
     - States
   * - ``inv_wq_pointers``, ``inv_wout_pointers``, ``inv_wout_room``,
       ``inv_read_beat``
     - the W queue and the W output FIFO keep their pointers within their
       depth, the FIFO has room for the beat being read, and the buffer's
       beat count lies within the head burst
   * - ``inv_writes_split``, ``inv_bq_bursts``
     - the write bursts without a B response are as many as the bursts in
       the response queue, and split into those in the W queue, those whose
       last beat waits in the W output path and those whose last beat the
       memory holds
   * - ``inv_stage_tail``
     - the beats in the W output path behind the last ``wlast`` belong to the
       head of the W queue
   * - ``inv_wout_window``, ``inv_wout_next``, ``inv_w_gap``
     - the W pointer lies behind the AW pointer, within its frame, and the
       beats between them equal the beats still in the W queue and the W
       output path
   * - ``inv_bq_marker``, ``inv_bq_beats``, ``inv_close_written``
     - a queued response of a frame end leaves exactly the beats that the W
       pointer needs to reach the end of that frame, and a frame being closed
       has sent all its beats

Four rows of ``dv/formal/faults.txt`` plant faults of the write side in this
task, and each made it fail. Because the base case has a depth of one, each
fails at its induction step rather than by a trace from reset, which the fault
script reports apart.

.. list-table::
   :header-rows: 1
   :widths: 34 26 40

   * - Fault
     - As
     - Failing assertions
   * - ``model_queue_short_kind``
     - ``model_queue_short``
     - ``burst_queue_room``, ``inv_awq_pointers``
   * - ``model_write_skipped_kind``
     - ``model_write_skipped``
     - ``inv_awq_end``
   * - ``model_write_last_addr_kind``
     - ``model_write_last_addr``
     - ``inv_awq_addr``
   * - ``model_close_repeats_kind``
     - ``model_close_repeats``
     - ``closed_after_writes``

``dv/formal/model_dma_deep.sby`` runs the small model with frames of 8 by 1
only, so that three frames need a depth of 68. The largest frame that these
tasks try is therefore 8 by 1, and the geometry of a model frame changes only
in its base. Each of the twelve tasks is named after the one
assertion it keeps, and the script removes the others before the model is
written, so the solver sees only the cone of that assertion and of the
assumptions. The environment keeps its free timing, errors and reset. abc
bmc3 runs each task with a limit of 300 s (``formal-long``), and none reaches
the depth of 68, so every task ends undecided and ``formal-long`` fails. The
table gives the steps checked without a failure when the limit stopped the
run, and the seconds taken until steps 20, 25 and 30 (counted from 0) were
checked.

.. list-table::
   :header-rows: 1
   :widths: 30 16 18 36

   * - Task
     - Latches in the cone
     - Steps checked in 300 s
     - Seconds to steps 20, 25 and 30
   * - ``read_in_order``
     - 1,369
     - 32
     - 6, 35, 185
   * - ``read_once``
     - 1,357
     - 31
     - 19, 65, 230
   * - ``read_before_take``
     - 1,055
     - 28
     - 8, 97, none
   * - ``read_after_cut``
     - 1,055
     - 36
     - 2, 9, 59
   * - ``write_in_order``
     - 1,383
     - 29
     - 3, 100, none
   * - ``write_once``
     - 1,393
     - 27
     - 4, 103, none
   * - ``read_after_write``
     - 1,562
     - 30
     - 5, 31, none
   * - ``write_after_read``
     - 1,573
     - 24
     - 12, none, none
   * - ``closed_after_writes``
     - 1,045
     - 31
     - 1, 5, 139
   * - ``frames_in_order``
     - 1,034
     - 34
     - 0, 11, 79
   * - ``buffer_two_frames``
     - 1,045
     - 36
     - 1, 5, 62
   * - ``burst_queue_room``
     - 1,034
     - 62
     - 1, 6, 22

Past step 24 the time per step doubles every one to three steps in ten tasks
and about every five in ``write_in_order``. ``burst_queue_room`` took 2 to
4 s per step from step 30 to 61 and then spent its last 180 s on step 62
without finishing it. A step that a task did not reach is given as none.

No other engine came near 68 steps in runs outside make. On the whole 8 by 1
model, abc bmc3 checked 26 steps in 300 s, btormc with the properties checked
as one reached 23 steps in 258 s, bmc3 with CaDiCaL 21 steps in 146 s, and
bmc3 after scorr 22 steps in 121 s. On ``read_after_cut`` alone, smtbmc yices
checked 37 steps and btormc 28 in 300 s, against 36 for bmc3. On
``burst_queue_room`` alone, smtbmc yices checked 40 steps and smtbmc bitwuzla
41 in 300 s. bmc3 with an 840 s limit checked 62 steps of that task in 48 s
and did not finish step 62 in the rest of the time, and abc pdr was undecided
at its 600 s limit in frame 10.

Every credit that the engine holds reserves a buffer word and a burst queue
entry, so the queue cannot overflow. The buffer takes beats of any number of
frames, and under the frame controller's rules at most four model frames are
open. No run within the depths brings a third frame into the buffer.

.. list-table::
   :header-rows: 1
   :widths: 24 44 32

   * - Fault
     - Change
     - Task, failing property, step (``formal-faults``)
   * - ``model_fence_bypass``
     - the fetch takes every fence as open
     - ``short``, ``read_after_write``, 23
   * - ``model_read_repeat``
     - each read burst after the first starts one beat early
     - ``bmc``, ``read_in_order``, 16
   * - ``model_read_skip``
     - each read burst after the first starts one beat late
     - ``bmc``, ``read_in_order``, 16
   * - ``model_cut_keeps_records``
     - a cut leaves the fetch's queue of records toward the engine in place
     - ``short``, ``read_before_take``, 16
   * - ``model_write_skipped``
     - a burst that ends a frame on a half beat is passed on as a cut marker
       and never written
     - ``short``, ``closed_after_writes``, 20
   * - ``model_write_last_addr``
     - a burst closed at a frame end or a cut takes the address of the beat
       after its last
     - ``bmc``, ``write_in_order``, 18
   * - ``model_close_repeats``
     - the close pulse repeats while the fence is closed
     - ``short``, ``closed_after_writes``, 1
   * - ``model_close_repeats_order``
     - the same fault
     - ``order``, ``frames_in_order``, 2
   * - ``model_fence_bypass_small``
     - as ``model_fence_bypass``
     - ``small_abc``, ``read_after_write``, 23
   * - ``model_read_repeat_small``
     - as ``model_read_repeat``
     - ``small_abc``, ``read_in_order`` and ``read_after_write``, 16
   * - ``model_write_skipped_small``
     - as ``model_write_skipped``
     - ``small_abc``, ``closed_after_writes``, 21
   * - ``model_start_before_cut``
     - a start after a cut frame also takes effect once that frame has
       issued its last read, without its cut
     - ``small_cut``, ``read_after_cut``, 29
   * - ``model_queue_short``
     - the burst queue holds a quarter of the entries that the credits
       reserve
     - ``small_bounds``, ``burst_queue_room``, 18
   * - ``model_fence_bypass_bounds``
     - as ``model_fence_bypass``
     - ``small_bounds``, not caught, no failure in 36 cycles before the
       1,800 s limit
   * - ``model_stale_cut``
     - a start never forgets a cut it has seen, the case of Model memory
       traffic, Ordering rules, rule 12
     - ``small_cut``, not caught, no failure in 41 cycles before the 1,800 s
       limit
   * - ``model_read_repeat_unbounded``
     - as ``model_read_repeat``
     - ``model_dma_read.order``, helper ``pos_addr``, 10
   * - ``model_read_skip_unbounded``
     - as ``model_read_skip``
     - ``model_dma_read.order``, helper ``pos_addr``, 10
   * - ``model_cut_keeps_records_unbounded``
     - as ``model_cut_keeps_records``
     - ``model_dma_read.order``, helper ``records_owed``, 17
   * - ``model_start_before_cut_unbounded``
     - as ``model_start_before_cut``
     - ``model_dma_read.cut``, helper ``cut_seen``, 17
   * - ``model_stale_cut_unbounded``
     - as ``model_stale_cut``
     - ``model_dma_read.cut``, helper ``cut_seen``, 18
   * - ``model_queue_short_deep``
     - as ``model_queue_short``
     - ``model_dma_deep.burst_queue_room``, ``burst_queue_room``, 18
   * - ``model_fence_bypass_deep``
     - as ``model_fence_bypass``
     - ``model_dma_deep.buffer_two_frames``, not caught, no failure in 35
       steps before the 300 s limit
   * - ``model_start_before_cut_deep``
     - as ``model_start_before_cut``
     - ``model_dma_deep.read_after_cut``, not caught, no failure in 31 steps
       before the 300 s limit
   * - ``model_stale_cut_deep``
     - as ``model_stale_cut``
     - ``model_dma_deep.read_after_cut``, not caught, no failure in 39 steps
       before the 300 s limit

``test-dma`` fails on each of the seven distinct faults of the full model. The
faults of the small tasks were not run in simulation. Both bounds of the
writeback also follow from the fence, because a frame reads a line only after
the frame before it has had that line acknowledged, and W sends the frames in
order. A fence fault that breaks them breaks the ordering of some beat as
well. ``small_bounds`` keeps only the two bounds, so that its faults show
there, and ``small_cut`` keeps only ``read_after_cut`` for the same reason and
because its smaller model reaches the depth of ``model_start_before_cut``
within a minute. A counterexample to ``buffer_two_frames`` needs three frames
read and passed on, and the fence fault found none within the 36 cycles that
``small_bounds`` reached in 30 minutes, so no fault shows that the proof
would catch a third frame. ``model_stale_cut`` needs two cut frames before the
third reads, and no failure came within the 41 cycles reached. The tasks of
``model_dma_deep`` reached fewer steps with these faults in their 300 s limits
than ``small_bounds`` and ``small_cut`` in 1,800 s, so they catch neither.
``model_start_before_cut_deep`` was not caught either, in 31 steps, although
``small_cut`` fails on the same fault at step 29. A fault whose
credits ignore the burst queue was not caught by ``small_bounds`` in 37 cycles
within 1,800 s. By a count of the bursts that two overlapping frames can form,
the fence leaves at most four of them waiting for AW in the small model, as
many as the queue holds, so that fault is likely equivalent there and is not
in the table. Each fault of the k-induction tasks fails a helper assertion in
the base case, a trace from reset, before the property that it targets,
because the helpers state the fetch's state at every clock. The base case
runs to the task's depth of 20, one more than the latest of these steps, and
the stale cut that ``small_cut`` did not reach is caught there at step 18.
``read_once`` and ``write_once`` have no fault of their own,
because the faults that break them fail ``read_in_order`` or
``write_in_order`` first.

The checker ``egb_model_dma_chk`` states the joint properties in ``test-top``
and ``test-dma``. It watches the AXI channels and the records between the
units, and follows every beat address at once. ``read_in_order`` and
``write_in_order`` are assertions of the unit checkers. Two checker assertions
are stronger than the proof: a frame closes only after every B response of its
writes, and frames reach the writeback in the order of their starts by
sequence number. The bound of four open frames, an assumption of the proof,
is asserted by the frame controller's checker ``egb_frame_ctrl_chk`` at every
fetch start in ``test-top``, together with the rule that the writeback never
closes a frame that is not open.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Proof assertion
     - ``egb_model_dma_chk`` assertion message
   * - ``read_after_write``, ``read_once``
     - model beat read again before its last write was acknowledged
   * - ``write_after_read``, ``write_once``
     - model beat written without a read of its frame, or twice
   * - ``read_before_take``
     - record taken before its frame requested its beat; model read of a
       frame never started
   * - ``read_after_cut``
     - frame after a cut read before the cut reached the fetch
   * - ``closed_after_writes``
     - frame closed before all of its writes were acknowledged
   * - ``frames_in_order``
     - frame closed before it ended at the writeback; frame ended at the
       writeback before the engine took it; frame at the writeback out of the
       order of starts
   * - ``buffer_two_frames``
     - more than two frames hold records in the writeback buffer
   * - ``burst_queue_room``
     - ``egb_writeback_chk``: the burst queue check

Writeback tail flag (M22)
-------------------------

The planted fault M22 inverts the tail flag that an even record writes into
the beat stage. An even record forms a beat only when it carries ``eof``, so
the flag reaches only bursts that end their frame, and from them only the
error that such a burst's response holds back for the next response of its
frame. ``make mutant-equiv-m22``, part of ``make mutants``, proves by
k-induction that no such response follows, in two steps.

The order task runs one copy of the writeback and proves that the response
taken after an entry that ends a frame starts a new frame. Its helpers state
that the queue pointers agree with their counts, that credits and reserved
queue entries balance, that the framing state matches the engine's, and that
the response side, the response queue, the burst queue, the beat stage and
the frame being received follow each other in tag order. The lockstep task
assumes this property and proves, at the full data width, that the two copies
hold equal registers except the beat stage's tail flag, the tail flag of
entries that end a frame and the error held back after such an entry, and
that every output is equal. AW and W payloads are compared while their valid
is high.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Assumption on the writeback's inputs
     - Source
   * - ``eng_wb_valid`` is low while ``rst_n`` is low
     - Model memory traffic, Reset
   * - the engine sends a record or cut marker only while it holds a credit.
       It holds ``WB_CREDITS`` after reset, gains one with every
       ``wb_eng_credit`` pulse and spends one with every record or marker
     - Model memory traffic, Unit ports; Pixel processing, Issue and latency
   * - ``sof`` is set exactly on the first record after reset, after a record
       with ``eof`` or after a cut marker
     - Pixel processing, Writeback record; Video streams and frames, Lines
       and frames

Every other input is free, so no rule of the AXI port is needed, and a reset
may arrive in any cycle. Registers without a reset (record data, queue
storage and the buffer RAM) power up unknown, with the same values in both
copies.

.. list-table::
   :header-rows: 1
   :widths: 18 40 14 14 14

   * - Task
     - Property
     - Engine
     - Result
     - Time (``mutant-equiv-m22``)
   * - order
     - the response after an entry that ends a frame starts a new frame
     - smtbmc yices, k-induction
     - pass (k = 1)
     - 26 s
   * - order_cover
     - a response after a frame end, and one that reads the held error
     - smtbmc yices
     - both reached at clock 6
     - 5 s
   * - order_control
     - the order property without the ``eof`` part of the framing rule
     - smtbmc yices
     - fails as required, at clock 6
     - 3 s
   * - lockstep
     - registers equal but for the three places above, outputs equal
     - smtbmc bitwuzla, k-induction
     - pass (k = 1)
     - 4 to 7 minutes, mostly building the model
   * - lockstep_control
     - the lockstep on a copy with the fault moved to the odd record's tail
       flag
     - smtbmc bitwuzla
     - fails as required, on ``tail_beat`` at clock 3
     - 3.4 minutes
   * - queue
     - no push into the full burst queue
     - smtbmc yices, k-induction
     - pass (k = 1)
     - 7 s
   * - queue_control
     - the queue bound on a copy whose credits reserve no queue entry, 72
       cycles
     - smtbmc yices
     - fails as required, on ``no_overflow`` at cycle 66
     - 69 s

The whole target takes 239 s of wall-clock time and 419 CPU seconds. M22 is
therefore equivalent under the engine's credit and framing rules.

``make mutant-equiv-m22-bounded``, outside CI, runs a bounded miter of the
two copies with bits 0 and 256 standing for the data path, to 11 cycles
(task miter), and a control without the ``eof`` part of the framing rule
that must fail (task control). In its one run the control failed as
required, on ``line_same`` at step 8, and the miter found no difference in
steps 0 to 9 but had not finished step 10 after 60 minutes, when it was
stopped, so the target does not pass.

Limits
------

The fetch and writeback proofs are bounded, so they say nothing about states
first reached after 30 (fetch, 36 for one-line frames) or 16 (writeback)
cycles, such as frames past the second or third, a full write queue or the
16th outstanding write. The harnesses use sizes far below the
specification's minimum of 64 by 32 (the writeback runs 6-record frames), so
lines of 32 or more pairs are covered only through the fetch with 32 to 64
pairs per line and 1 to 3 lines. The progress proof uses a single line of 64
pixels to keep the frame within reach of the depth, and the drain bound for
larger frames is not proved.

The joint proof covers read and write errors, bypass runs, cuts and reset at
any clock, but at full size it is bounded to 23 cycles (34 with one-line
frames), which holds no whole frame, and its unbounded runs do not finish. In
the small model ``read_after_cut``, ``read_in_order``, ``read_once`` and
``read_before_take`` hold without a bound. Its other properties, among them
``read_after_write``, are checked to 32 cycles, which holds one whole frame of
8 by 1 and none of the larger sizes, although three frames need 114. The two-frame bound on the
writeback buffer is not shown beyond the depths. The proof leaves out the
frame controller and engine RTL, record data, frames wider than 66 pixels or
taller than 2 lines, and bases at or above 8 KB.

The saturation of the error counters is proved, but no planted fault shows
that the proof would catch a wrap, because a counterexample needs 65,535
events and the PDR run did not find one within 500 seconds.
