Formal proofs
=============

SymbiYosys proves the properties that simulation misses most easily:
ordering, nothing lost or duplicated, the line fence and progress. Each proof
runs on a harness in ``dv/formal`` that instantiates one unit, or the fetch
and the writeback together, at small parameters. The harness constrains the
inputs with assumptions and checks the unit against reference state of its
own (counters, queues, expected addresses) derived from the specification,
not from the RTL.

.. csv-table::
   :header-rows: 1
   :widths: 26 54 20

   "Target", "Runs", "In CI"
   "``make formal``", "every task of `Unit results`_, and ``model_dma.bmc``,
   ``model_dma.short`` and the three k-induction tasks of `Fetch and
   writeback together`_. Fails on any failed, undecided or unreached
   result", "yes"
   "``make formal-known``", "``model_dma.pdr`` and ``model_dma.small_pdr``,
   each to its 300 s limit. Fails when either passes or ends other than
   undecided or on an assertion", "no"
   "``make formal-long``", "``model_dma.small_bmc`` (3,600 s limit) and the
   twelve tasks of ``model_dma_deep`` (300 s each)", "no"
   "``make formal-faults``", "each fault of ``dv/formal/faults.txt`` on a copy
   of its unit. Fails unless the named task fails", "no"
   "``make formal-depth``", "the joint harness in the simulator, counting the
   clocks until three frames have closed", "no"
   "``make formal-<file>.<task>``", "one task, for example ``make
   formal-fetch.short``", "no"

Unit harnesses
--------------

.. csv-table::
   :header-rows: 1
   :widths: 20 80

   "Unit", "Parameters and environment"
   "``egb_input_fifo``", "``ENTRY_W`` 128 with ``DEPTH`` 6 (two entries per
   RAM word, three words), and ``ENTRY_W`` 64 with ``DEPTH`` 8 (four entries
   per word, two words). Push and pop are free. The chosen beat carries ones
   in bits 0 and ``ENTRY_W`` - 1, every other beat zeros."
   "``egb_line_map``", "the full 2,160-line map. Commits, invalidations and
   line reports are free. The sequence number counts commits, and a report
   comes from a committed frame at most 64 frames back. One line is chosen
   freely and held."
   "``egb_regs``", "the full register file. APB transfers follow the protocol,
   and events, commits and the other inputs are free."
   "``egb_fetch``", "``MAX_WIDTH`` 128, ``FETCH_OUTSTANDING`` 2, widths 64 to
   128, heights 2 and 3, any base below 16 KB. One start is held at a time,
   and a frame has read before the next start. Sequence numbers step by one,
   or by any amount (a bypass run, 0 included) when the fetch is idle and the
   fence shows the last frame read as closed. A cut follows at least one
   record taken by the engine, and every start after a cut frame carries
   ``fc_fetch_prev_cut``. R returns each burst's beats in order with any gaps.
   The fence shows a frame that has begun reading, moves only to newer frames,
   and within a frame only counts lines up and closes once. The reference
   judges the fence by the frame it shows, not by its sequence number, so it
   cannot alias. Task ``short`` takes frames of 64 by 1, so that three fit in
   its depth and the frame after one whose sequence number equals or leads its
   predecessor's is reached. Task ``progress`` takes one such frame with a
   memory and engine that never wait."
   "``egb_writeback``", "``WB_CREDITS`` 64, frames of 3 pairs by 2 lines, any
   base below 16 KB, any sequence number other than the last. The engine sends
   a record or cut marker in any cycle with a credit, and a cut only after a
   frame's first record. AW, W and B handshakes are free, and B arrives only
   for a burst whose last beat was sent."

Unit properties
---------------

.. csv-table::
   :header-rows: 1
   :widths: 46 20 34

   "Property", "Task", "Left out"
   "the count never exceeds the depth, and ``push_full`` is set exactly at the
   depth", "``input_fifo``", "depth 4,096 and 22-bit entries"
   "a chosen beat is popped exactly once, after every beat pushed before it
   and before every beat pushed after it, with its end bits
   intact", "``input_fifo``", "middle bits of an entry"
   "a FIFO that holds a beat offers one within 3 cycles", "``input_fifo``", ""
   "a line bit is cleared only by an OKAY report of a frame not older than the
   last invalidation, and the map follows the reference rule (reset,
   invalidate, error and clear) on every line", "``line_map.prove``", "reports
   more than 64 frames old"
   "a W1C write in the cycle of an event on the same bit leaves it set, and
   IRQ_STATUS and IRQ_ENABLE follow the register
   rules", "``regs.prove``", "APB reads"
   "``irq`` equals the OR of IRQ_STATUS and IRQ_ENABLE one cycle
   later", "``regs.prove``", ""
   "every error counter equals its event count since the last write, saturated
   at 0xFFFF, and never wraps", "``regs.prove``", "no planted fault reaches
   0xFFFF"
   "read bursts of a frame start at its base and follow in address order, so
   every record is requested once per frame", "``fetch.bmc``,
   ``short``", "frames past the second, read errors, record data"
   "every read burst is exactly as long as allowed (16 beats, the 4 KB page or
   the frame end), never crosses 4 KB, and carries the fixed AR
   attributes", "``fetch.bmc``, ``short``", "16-beat bursts, reached only by
   the cover"
   "no read burst of frame n+1 is presented unless the fence allows its last
   line (the three fence rules, straddling bursts included), and at most
   ``FETCH_OUTSTANDING`` bursts are outstanding", "``fetch.bmc``,
   ``short``", "a third frame (``bmc``), frames of more than one burst
   (``short``)"
   "with ``arready`` and ``fetch_eng_ready`` high, R beats returned as soon as
   owed and no cut, a 64 by 1 frame started after reset is read and delivered,
   and the fetch idle, within 56 cycles", "``fetch.progress``", "larger and
   later frames, fence waits, cuts"
   "write bursts of a frame start at its base, follow in address order, cover
   only records received, and end only after 16 beats, at a 4 KB page or at
   the frame end", "``writeback.bmc``", "16-beat bursts, frames wider than 3
   pairs"
   "W beats follow their AW, ``wlast`` ends each burst, ``wstrb`` is the low
   half exactly on the last beat of a frame with an odd record count, and at
   most 16 writes are outstanding", "``writeback.bmc``", "the outstanding
   limit is not reached"
   "the fence shows the frame of the last B response, counts only lines whose
   every record is acknowledged, and closes only once its frame ended with
   every write acknowledged. Line reports come in order and only for
   acknowledged lines", "``writeback.bmc``", "error flags of the reports,
   record data"

The cover tasks reach a read of frame n+1 behind an open fence, a burst split
at a 4 KB page, a read after a cut, a 16-beat read burst, the first read of
the frame after one that repeats its predecessor's sequence number (clock
40), a report of line 1, a frame that closes before the next frame's first
write, and a write burst split at a page.

Unit results
------------

Every task below passes in ``make formal``.

.. csv-table::
   :header-rows: 1
   :widths: 30 24 18 28

   "Task", "Engine", "Depth", "Make target"
   "``input_fifo.prove``, ``input_fifo.prove_wide``", "abc
   pdr", "unbounded", "``formal-input_fifo.prove``,
   ``formal-input_fifo.prove_wide``"
   "``line_map.prove``", "smtbmc yices, k-induction", "unbounded (k =
   6)", "``formal-line_map.prove``"
   "``regs.prove``", "abc pdr", "unbounded", "``formal-regs.prove``"
   "``fetch.bmc``", "smtbmc bitwuzla", "30 cycles", "``formal-fetch.bmc``"
   "``fetch.short``", "smtbmc bitwuzla", "36 cycles", "``formal-fetch.short``"
   "``fetch.progress``", "smtbmc bitwuzla", "60
   cycles", "``formal-fetch.progress``"
   "``fetch.cover``", "smtbmc bitwuzla", "44 cycles, every cover
   reached", "``formal-fetch.cover``"
   "``writeback.bmc``", "smtbmc bitwuzla", "16
   cycles", "``formal-writeback.bmc``"
   "``writeback.cover``", "smtbmc bitwuzla", "16 cycles, every cover
   reached", "``formal-writeback.cover``"

Unit fault checks
-----------------

``make formal-faults`` plants each row of ``dv/formal/faults.txt`` in a copy
of its unit and requires the named task to fail. Each of the 15 unit faults
below makes its task fail. The faults of the joint proof are listed under
`Fetch and writeback together`_.

Each unit fault was also applied to a copy of the sources and run in
simulation with the unit's checker bound and the error limit raised. These
runs lie outside any make target. Fetch and writeback faults ran in the
``FETCH_OUTSTANDING`` 8 build of ``test-dma`` with ``--set all``, register
faults in ``test-regs``, and FIFO and line map faults in the top-level case
named. The last column gives the checker assertions that failed, by the
proof assertion that each states (`Assertions in simulation`_).

.. csv-table::
   :header-rows: 1
   :widths: 20 26 20 34

   "Fault", "Change", "Failing property", "Failing in simulation"
   "``fifo_direct_overtakes``", "direct write no longer waits for a pending
   RAM read", "a beat is offered within 3 cycles", "``top_out_stall_128x64``:
   ``fifo_progress``, ``fifo_once_in_order``"
   "``fifo_index_skip``", "read index steps by two", "no pop from an empty
   FIFO", "``top_main_mono_64x32``: ``fifo_once_in_order`` (not
   ``fifo_no_underflow``)"
   "``line_map_no_guard``", "every OKAY report clears", "map follows the
   reference rule", "``top_cut_invalidate``: ``map_bit_state``,
   ``map_matches_spec``, ``map_clear_rule``"
   "``regs_clear_wins``", "events masked by the written ones", "IRQ_STATUS
   follows the register rules", "``status_matches``, ``w1c_keeps_set``"
   "``regs_irq_unmasked``", "``irq`` from IRQ_STATUS alone", "``irq`` follows
   status and enable", "``irq_follows``"
   "``regs_clear_drops_event``", "a write clears to zero even with an
   event", "counter equals its event count", "``counter_matches``"
   "``fetch_fence_last_line``", "fence compared with the burst's last line by
   ``>=``", "fence rules", "``read_fence``"
   "``fetch_page_ignored``", "read burst length capped at 16 beats
   only", "read burst length", "``read_length``"
   "``fetch_extra_burst``", "outstanding limit compared with
   ``<=``", "outstanding bursts", "``read_outstanding``"
   "``writeback_page_early``", "page test on address 0x3E", "write burst
   split", "``write_split``"
   "``writeback_line_early``", "walker target one past the burst's
   lines", "reports only for acknowledged lines", "``report_acked``,
   ``fence_lines_acked``"
   "``fetch_page_skip``", "next burst after a page starts 64 bytes
   late", "read bursts in address order", "``read_in_order``"
   "``fetch_sequencer_hang``", "length stage never moves on", "frame read and
   delivered within 56 cycles", "``frame_drained``"
   "``writeback_open_closed``", "a new fence frame starts with ``closed``
   set", "fence closes only once its writes are
   acknowledged", "``fence_closed_acked``, ``fence_open_flag``"
   "``fetch_run_alias``", "the start after a bypass run leaves the fence
   trusted", "fence rules (``short``)", "``read_fence``"

Of twelve top-level cases, only ``top_out_stall_128x64`` and
``top_mask_cut_runs`` fail with ``fifo_direct_overtakes``, because the bypass
overtakes the RAM only where the last RAM word is read in the clock that a new
word is packed. ``top_color_switch`` passes with ``line_map_no_guard``.

Assertions in simulation
------------------------

Every property that a proof asserts about its unit is also a concurrent
assertion in the unit's bound checker in ``rtl/chk``, run in ``test-regs``
(register file), ``test-dma`` (fetch and writeback) and ``test-top`` (all five
units). Where a proof compares the unit with reference state, the checker
holds the same state. The assumptions are not repeated, because the testbench
and the neighbouring units drive the inputs, and the covers have no
counterpart. The checkers differ from the harnesses where a simulation cannot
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

In the table below, the checker is named on the first row of its group.

.. csv-table::
   :header-rows: 1
   :widths: 30 70

   "Proof assertion", "Checker assertion message"
   "``map_clear_rule``", "``egb_line_map_chk``: line bit cleared other than by
   a current OKAY report"
   "``map_matches_spec``", "line lookup differs from the reference rule"
   "``map_bit_state``", "line map differs from the reference rule"
   "``guard_only_after_invalidate``", "guard set without an invalidation"
   "``guard_distance``", "guard sequence number out of step with the frames
   started"
   "``guard_dropped_late``", "guard dropped early"
   "``w1c_keeps_set``", "``egb_regs_chk``: W1C write cleared a status bit set
   in the same cycle"
   "``status_matches``, ``enable_matches``", "IRQ_STATUS (IRQ_ENABLE) differs
   from the register rules"
   "``irq_follows``", "irq does not follow status and enable (the proof's
   reference together with the two above)"
   "``counter_matches``", "error counter differs from its event count"
   "``counter_no_wrap``", "error counter wrapped"
   "``fifo_capacity``", "``egb_input_fifo_chk``: fifo count over its depth"
   "``fifo_full_flag``", "fifo full flag other than at the depth"
   "``fifo_no_underflow``", "fifo offers a beat while empty"
   "``fifo_once_in_order``", "fifo beat lost, duplicated or out of order"
   "``fifo_progress``", "fifo holds beats and offers none for three cycles"
   "``read_expected``", "``egb_fetch_chk``: read burst of a frame with no
   start held"
   "``read_in_order``", "read burst not at the next record of its frame"
   "``read_length``", "read burst length other than 16 beats, the 4 KB page or
   the frame end"
   "``read_no_4k_cross``", "read burst too long, misaligned or crossing 4 KB"
   "``read_fence``", "read burst presented before the fence allows its last
   line"
   "``read_outstanding``", "more read bursts open on AR and R than allowed"
   "``read_attributes``", "fixed AR attribute changed"
   "``frame_drained``", "frame not read and delivered in time with nothing
   waiting"
   "``write_in_order``", "``egb_writeback_chk``: write burst not at the next
   address of its frame"
   "``write_split``", "write burst split other than at 16 beats, a 4 KB page
   or the frame end"
   "``write_only_received``", "write burst covers records not yet received"
   "``write_no_4k_cross``", "write burst too long, misaligned or crossing 4
   KB"
   "``write_outstanding``", "more than 16 writes outstanding on AW and B"
   "``write_data_after_address``", "W beat ahead of its AW"
   "``write_last_beat``", "wlast not on the last beat of its burst"
   "``write_strobe``", "wstrb other than the low half on the last beat of an
   odd frame"
   "``write_attributes``", "fixed AW attribute changed"
   "``fence_reset``", "fence left its reset value before a response"
   "``fence_frame``", "fence shows a frame other than that of the last
   response"
   "``fence_lines_acked``", "fence counts a line not wholly acknowledged"
   "``fence_closed_acked``", "fence closed before its frame ended and was
   acknowledged"
   "``fence_open_flag``", "fence open flag not the inverse of closed"
   "``report_acked``", "line reported before its records were acknowledged"
   "``report_in_order``", "line reports out of order"

Fetch and writeback together
----------------------------

The joint proof runs ``egb_fetch`` and ``egb_writeback`` as in the block, with
the writeback's fence driving the fetch. The rest of the block is replaced by
an environment in ``dv/formal/model_dma_fv.sv`` that states the frame
controller's and the engine's rules from the specification, so the frame
controller and engine RTL, record data and the line map lie outside it. The
line map takes no part because the fetch reads the records of lines to
initialize like any other (Model memory traffic, Frames and cuts).

.. csv-table::
   :header-rows: 1
   :widths: 20 80

   "Part", "Environment"
   "frame controller", "follows Start of frame and Full bypass. A frame starts
   only when the open frame's first record has reached the engine and fewer
   than four model frames are open at the writeback. ``seq`` steps by one a
   frame, bypass frames included, ``geom_change`` follows the snapshot rule
   and ``fc_fetch_prev_cut`` is set after a cut model frame. A cut ends the
   open frame after any number of records from the one the engine has reached
   to the last, and can leave a half pair that is never written. A bypass run
   of 1 to 256 frames, and the model frame after it, start only when the fetch
   is idle and every earlier frame has closed."
   "engine", "takes its frame's records from the fetch in order with free
   ``fetch_eng_ready``, issues ``eng_fetch_cut`` when a cut frame has taken
   its last record, and passes each record to the writeback in order at any
   later cycle with a credit, with ``sof``, ``eol``, ``eof``, line and parity.
   A cut marker follows the frame's last record and its fetch cut."
   "memory", "``arready``, ``awready`` and ``wready`` are free. R returns each
   burst's beats in order with free gaps and ``rresp``, and B comes for a
   burst whose last beat was sent, with a free ``bresp``."
   "reset", "``rst_n`` falls at any clock and resets both units, the memory
   and the environment, since bursts outstanding at reset are forgotten."

The environment drives read and write errors, bypass runs, cuts and reset at
any clock. One beat address is chosen freely and held, and the properties are
checked on that beat (two records), because the fetch always reads whole
beats.

.. csv-table::
   :header-rows: 1
   :widths: 22 78

   "Assertion", "Property"
   "``read_in_order``", "every read burst belongs to a started model frame,
   starts at that frame's next beat and ends inside it, so a bypass frame
   reads nothing"
   "``read_once``", "the frame being read has read the watched beat exactly
   once if it lies below the frame's next beat, and not at all otherwise"
   "``read_before_take``", "the engine takes only records whose beat its frame
   has requested"
   "``read_after_cut``", "the frame after a cut frame reads only once the cut
   reached the fetch"
   "``write_in_order``", "every write burst belongs to the frame being
   written, starts at its next beat and covers only records that the engine
   passed on"
   "``write_once``", "as ``read_once``, for writes"
   "``read_after_write``", "the watched beat is read only when no earlier
   frame that read it still owes its write, because that write has its B
   response or the frame was cut before the beat. A read burst presented
   before its frame's cut stays valid until accepted, and one accepted after
   the frame's cut marker has passed to the writeback lies beyond the records
   written and owes nothing (Model memory traffic, Frames and cuts)"
   "``write_after_read``", "a write of the watched beat comes once, from the
   frame that read it last"
   "``closed_after_writes``", "a frame closes at the writeback only after all
   of its write bursts"
   "``frames_in_order``", "frames are taken, passed on and closed in the order
   they started"
   "``buffer_two_frames``", "records passed on whose beat W has not taken
   belong to at most two frames"
   "``burst_queue_room``", "the writeback never pushes into a full burst
   queue"

The full model has ``MAX_WIDTH`` 66, ``FETCH_OUTSTANDING`` 2 and
``WB_CREDITS`` 64, with frames of 64 or 66 pixels (so bursts straddle lines)
by 1 or 2 lines at any base below 8 KB. The small model has ``MAX_WIDTH`` 16
and read bursts of at most 2 beats (``BURST_BEATS``), and its writeback has 4
credits, a buffer of 8 beats, 2 writes outstanding and a burst queue of 4
entries (``BUF_WORDS``, ``WRITES_MAX``, ``AWQ_DEPTH``). Its frames are 8 or 10
pixels by 1 or 2 lines at any base below 8 KB, so no read burst holds the last
record of more than one line, as the specification's minimum width ensures at
full size. ``make formal-depth`` gives the clocks from reset until each of
three frames has closed with no wait in the environment. A bounded task
checks a closure only at a depth of one more than its clock.

.. csv-table::
   :header-rows: 1
   :widths: 20 24 36 20

   "Frames", "Tasks", "Clocks to the first, second and third closure", "Depth
   for three frames"
   "64 by 1", "``short``", "69, 131, 193", "194"
   "66 by 2", "``bmc``, ``pdr``", "104, 199, 294", "295"
   "8 by 1", "small, ``model_dma_deep``", "27, 47, 67", "68"
   "10 by 1", "small", "32, 57, 82", "83"
   "8 by 2", "small", "37, 66, 95", "96"
   "10 by 2", "small", "43, 78, 113", "114"

The read side of the small model is proved without a bound by
``model_dma_read``, which adds helper assertions that tie the harness's
bookkeeping to the fetch's registers (frames by start number, the sequencer's
position and burst registers, the port and burst tracker, the buffer counts
and the records owed). The write side is proved by ``model_dma_write.write``
with helper invariants on the writeback's credits, queues, burst builder, beat
stage and framing. In both, every helper is an assertion of the same task,
read by hierarchical names, and no assumption is added to the environment.

.. csv-table::
   :header-rows: 1
   :widths: 26 26 24 24

   "Task", "Properties", "Result", "Make target"
   "``model_dma.bmc`` (full model, smtbmc bitwuzla)", "all twelve", "pass to
   23 cycles", "``formal-model_dma.bmc``"
   "``model_dma.short`` (64 by 1 frames at base 0 or 64)", "all twelve", "pass
   to 34 cycles", "``formal-model_dma.short``"
   "``model_dma_read.cut`` (small, smtbmc yices, k =
   20)", "``read_after_cut``", "pass,
   unbounded", "``formal-model_dma_read.cut``"
   "``model_dma_read.order`` (small, smtbmc yices, k =
   20)", "``read_in_order``, ``read_once``, ``read_before_take``", "pass,
   unbounded", "``formal-model_dma_read.order``"
   "``model_dma_write.write`` (small, smtbmc bitwuzla, k =
   1)", "``write_in_order``, ``write_once``, ``closed_after_writes``,
   ``frames_in_order``, ``burst_queue_room``", "pass,
   unbounded", "``formal-model_dma_write.write``"
   "``model_dma.pdr``, ``model_dma.small_pdr`` (abc pdr)", "all
   twelve", "undecided at the 300 s limit, none proved (known
   failure)", "``formal-known``"
   "``model_dma.small_bmc`` (small, smtbmc bitwuzla, 114 cycles)", "all
   twelve", "undecided at the 3,600 s limit, no failure in 32
   cycles", "``formal-long`` (fails)"
   "``model_dma_deep.<assertion>``, twelve tasks (8 by 1 frames, abc bmc3, 68
   cycles)", "one each", "undecided at the 300 s limit, no failure in 24 to 62
   cycles", "``formal-long`` (fails)"

The first five tasks run in ``make formal``. ``read_after_write``,
``write_after_read`` and ``buffer_two_frames`` are therefore checked only to
23 cycles at full size, 34 with one-line frames and 32 in the small model. On
8 by 1 frames alone, ``model_dma_deep`` checks them to 30, 24 and 36 cycles.
No bound holds a whole frame of 66 by 2 or three frames of any size. The
tasks ``model_dma_read.fence`` and ``model_dma_write.all``, ``buffer`` and
``wside`` hold further helpers toward these three properties and have no make
target, because their induction steps fail. The helpers still missing tie
the fetch's fence gate to the lines that the fence has acknowledged of the
watched write, and the W beats to the writeback's W queue and buffer.

``model_dma.order`` (``short`` without ``closed_after_writes``, abc bmc3, 4
cycles), ``small_abc`` (all twelve), ``small_bounds`` (``buffer_two_frames``
and ``burst_queue_room``) and ``small_cut`` (``read_after_cut``), the last
three on the small model to 114 cycles with a 1,800 s limit, serve only the
fault checks.

.. csv-table::
   :header-rows: 1
   :widths: 28 32 40

   "Fault and its copies", "Change", "Task, failing assertion and clock of
   each copy"
   "``model_fence_bypass``, ``_small``, ``_bounds``, ``_deep``", "the fetch
   takes every fence as open", "``short``, ``read_after_write``, 23.
   ``small_abc``, the same, 23. ``small_bounds``, not caught in 36 cycles at
   the 1,800 s limit. ``model_dma_deep.buffer_two_frames``, not caught in 35
   cycles at the 300 s limit"
   "``model_read_repeat``, ``_small``, ``_unbounded``", "each read burst after
   the first starts one beat early", "``bmc``, ``read_in_order``, 16.
   ``small_abc``, ``read_in_order`` and ``read_after_write``, 16.
   ``model_dma_read.order``, helper ``pos_addr``, 10"
   "``model_read_skip``, ``_unbounded``", "each read burst after the first
   starts one beat late", "``bmc``, ``read_in_order``, 16.
   ``model_dma_read.order``, helper ``pos_addr``, 10"
   "``model_cut_keeps_records``, ``_unbounded``", "a cut leaves the fetch's
   queue of records toward the engine in place", "``short``,
   ``read_before_take``, 16. ``model_dma_read.order``, helper
   ``records_owed``, 17"
   "``model_write_skipped``, ``_small``, ``_kind``", "a burst that ends a
   frame on a half beat is passed on as a cut marker and never
   written", "``short``, ``closed_after_writes``, 20. ``small_abc``, the
   same, 21. ``model_dma_write.write``, ``inv_awq_end``, induction step"
   "``model_write_last_addr``, ``_kind``", "a burst closed at a frame end or a
   cut takes the address of the beat after its last", "``bmc``,
   ``write_in_order``, 18. ``model_dma_write.write``, ``inv_awq_addr``,
   induction step"
   "``model_close_repeats``, ``_order``, ``_kind``", "the close pulse repeats
   while the fence is closed", "``short``, ``closed_after_writes``, 1.
   ``order``, ``frames_in_order``, 2. ``model_dma_write.write``,
   ``closed_after_writes``, induction step"
   "``model_start_before_cut``, ``_unbounded``, ``_deep``", "a start after a
   cut frame also takes effect once that frame has issued its last read,
   without its cut", "``small_cut``, ``read_after_cut``, 29.
   ``model_dma_read.cut``, helper ``cut_seen``, 17.
   ``model_dma_deep.read_after_cut``, not caught in 31 cycles at the 300 s
   limit"
   "``model_stale_cut``, ``_unbounded``, ``_deep``", "a start never forgets a
   cut it has seen (Model memory traffic, Ordering rules, rule
   12)", "``small_cut``, not caught in 41 cycles at the 1,800 s limit.
   ``model_dma_read.cut``, helper ``cut_seen``, 18.
   ``model_dma_deep.read_after_cut``, not caught in 39 cycles at the 300 s
   limit"
   "``model_queue_short``, ``_kind``, ``_deep``", "the burst queue holds a
   quarter of the entries that the credits reserve", "``small_bounds``,
   ``burst_queue_room``, 18. ``model_dma_write.write``, ``burst_queue_room``
   and ``inv_awq_pointers``, induction step.
   ``model_dma_deep.burst_queue_room``, 18"

``formal-faults`` therefore fails on the five rows not caught, and 38 of the
43 rows of ``dv/formal/faults.txt`` make their task fail. A counterexample to
``buffer_two_frames`` needs three frames read and passed on, and one of
``model_stale_cut`` needs two cut frames before the third reads, so no fault
shows that the bounded tasks would catch either. ``read_once`` and
``write_once`` have no fault of their own, because the faults that break them
fail ``read_in_order`` or ``write_in_order`` first. The faults of the
k-induction tasks fail a helper in the base case, a trace from reset, before
the property that they target. ``test-dma`` fails on each of the seven
distinct faults of the full model. The faults of the small model were not run
in simulation.

The checker ``egb_model_dma_chk`` states the joint properties in ``test-top``
and ``test-dma``, watching the AXI channels and the records between the units
and following every beat address at once. ``read_in_order`` and
``write_in_order`` are assertions of the unit checkers. Two checker
assertions are stronger than the proof: a frame closes only after every B
response of its writes, and frames reach the writeback in the order of their
starts. The bound of four open frames, an assumption of the proof, is
asserted by ``egb_frame_ctrl_chk`` at every fetch start in ``test-top``,
together with the rule that the writeback never closes a frame that is not
open.

.. csv-table::
   :header-rows: 1
   :widths: 30 70

   "Proof assertion", "``egb_model_dma_chk`` assertion message"
   "``read_after_write``, ``read_once``", "model beat read again before its
   last write was acknowledged"
   "``write_after_read``, ``write_once``", "model beat written without a read
   of its frame, or twice"
   "``read_before_take``", "record taken before its frame requested its beat;
   model read of a frame never started"
   "``read_after_cut``", "frame after a cut read before the cut reached the
   fetch"
   "``closed_after_writes``", "frame closed before all of its writes were
   acknowledged"
   "``frames_in_order``", "frame closed before it ended at the writeback;
   frame ended at the writeback before the engine took it; frame at the
   writeback out of the order of starts"
   "``buffer_two_frames``", "more than two frames hold records in the
   writeback buffer"
   "``burst_queue_room``", "``egb_writeback_chk``: the burst queue check"

Writeback tail flag (M22)
-------------------------

The planted fault M22 inverts the tail flag that an even record writes into
the beat stage. An even record forms a beat only when it carries ``eof``, so
the flag reaches only bursts that end their frame, and from them only the
error that such a burst's response holds back for the next response of its
frame. ``make mutant-equiv-m22``, part of ``make mutants``, proves by
k-induction that no such response follows, so M22 is equivalent under the
engine's credit and framing rules.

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

.. csv-table::
   :header-rows: 1
   :widths: 45 55

   "Assumption on the writeback's inputs", "Source"
   "``eng_wb_valid`` is low while ``rst_n`` is low", "Model memory traffic,
   Reset"
   "the engine sends a record or cut marker only while it holds a credit. It
   holds ``WB_CREDITS`` after reset, gains one with every ``wb_eng_credit``
   pulse and spends one with every record or marker", "Model memory traffic,
   Unit ports; Pixel processing, Issue and latency"
   "``sof`` is set exactly on the first record after reset, after a record
   with ``eof`` or after a cut marker", "Pixel processing, Writeback record;
   Video streams and frames, Lines and frames"

Every other input is free, so no rule of the AXI port is needed, and a reset
may arrive in any cycle. Registers without a reset (record data, queue
storage and the buffer RAM) power up unknown, with the same values in both
copies.

.. csv-table::
   :header-rows: 1
   :widths: 18 44 20 18

   "Task", "Property", "Engine", "Result"
   "order", "the response after an entry that ends a frame starts a new
   frame", "smtbmc yices, k-induction", "pass (k = 1)"
   "order_cover", "a response after a frame end, and one that reads the held
   error", "smtbmc yices", "both reached at clock 6"
   "order_control", "the order property without the ``eof`` part of the
   framing rule", "smtbmc yices", "fails as required, at clock 6"
   "lockstep", "registers equal but for the three places above, outputs
   equal", "smtbmc bitwuzla, k-induction", "pass (k = 1)"
   "lockstep_control", "the lockstep on a copy with the fault moved to the odd
   record's tail flag", "smtbmc bitwuzla", "fails as required, on
   ``tail_beat`` at clock 3"
   "queue", "no push into the full burst queue", "smtbmc yices,
   k-induction", "pass (k = 1)"
   "queue_control", "the queue bound on a copy whose credits reserve no queue
   entry, 72 cycles", "smtbmc yices", "fails as required, on ``no_overflow``
   at cycle 66"

``make mutant-equiv-m22-bounded``, outside CI, runs a bounded miter of the
two copies to 11 cycles, with bits 0 and 256 standing for the data path, and
a control without the ``eof`` part of the framing rule that must fail. The
control fails on ``line_same`` at step 8. The miter does not finish step 10
within 60 minutes, so the target does not pass.

Limits
------

The fetch and writeback proofs of their own are bounded to 30 cycles (fetch,
36 for one-line frames) and 16 (writeback), so they say nothing about states
first reached later, such as frames past the third, a full write queue or the
16th outstanding write. The harnesses use sizes far below the specification's
minimum of 64 by 32 (the writeback runs 6-record frames), so lines of 32 or
more pairs are covered only through the fetch, with 32 to 64 pairs per line
and 1 to 3 lines. The progress proof uses a single line of 64 pixels, and the
drain bound of larger frames is not proved.

The saturation of the error counters is proved, but no planted fault shows
that the proof would catch a wrap, because a counterexample needs 65,535
events.

The fetch proof cannot produce a stale cut (Model memory traffic, Ordering
rules, rule 12), because its harness gives every start after a cut
``fc_fetch_prev_cut``. Only ``rule12_stale_cut`` of ``test-dma`` and the joint
task ``model_dma_read.cut`` show it.

The limits of the joint proof are given under `Fetch and writeback
together`_.
