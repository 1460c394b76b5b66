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
   "``make formal``", "every task of `Unit results`_ but
   ``writeback.prove_full``, and ``model_dma.bmc``,
   ``model_dma.short`` and the read, write and joint tasks of `Fetch and
   writeback together`_. Fails on any failed, undecided or unreached
   result", "yes"
   "``make formal-known``", "``model_dma.pdr`` to its 300 s limit. Fails when
   it passes or ends other than undecided or on an assertion", "no"
   "``make formal-long``", "``model_dma.small_bmc``, with a 3,600 s limit,
   and ``writeback.prove_full``, with a 1,800 s limit", "no"
   "``make formal-faults``", "each fault of ``dv/formal/faults.txt`` on a copy
   of its unit, the rows side by side on make's job slots. Fails unless the
   named task fails", "yes"
   "``make formal-depth``", "the joint harness in the simulator, counting the
   clocks until three frames have closed", "no"
   "``make formal-<file>.<task>``", "one task, for example ``make
   formal-fetch.prove``", "no"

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
   "``egb_writeback``", "``WB_CREDITS`` 64, frames of 3 pairs by 2 lines, any
   base below 16 KB, any sequence number other than the last.
   ``writeback.prove_small`` builds the smallest queues of the small model
   (``WB_CREDITS`` 4, ``BUF_WORDS`` 8, ``WRITES_MAX`` 2, ``AWQ_DEPTH``
   4). The engine sends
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
   depth", "``input_fifo``", "depth 4,096 and 23-bit entries"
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
   "write bursts of a frame start at its base, follow in address order, cover
   only records received, and end only after 16 beats, at a 4 KB page or at
   the frame end", "``writeback.prove_small``,
   ``writeback.prove_full``", "16-beat bursts, frames wider than 3 pairs"
   "W beats follow their AW, ``wlast`` ends each burst, ``wstrb`` is the low
   half exactly on the last beat of a frame with an odd record count, and at
   most 16 writes are outstanding", "``writeback.prove`` (``wstrb`` in
   ``prove_small`` and ``prove_full``)", "the outstanding limit is not
   reached"
   "the fence shows the frame of the last B response, counts only lines whose
   every record is acknowledged, and closes only once its frame ended with
   every write acknowledged. Line reports come in order and only for
   acknowledged lines. A frame that ended inside a line, with a failed burst
   among those that hold records of that line, reports the line with error
   and counts it once every write of the frame is acknowledged, and by its
   closure", "``writeback.bmc``", "error flags of the other reports, record
   data"

The writeback's cover task reaches a report of line 1, a frame that closes
before the next frame's first write, a write burst split at a page, a cut
frame and the report of a cut line with error.

The helper assertions of the writeback's proofs are in
``dv/formal/writeback_inv.sv``. For the W side they follow the outstanding
writes and the stream of W beats from the output queue and the RAM read
through the write queue, each beat against the length and strobe that the
harness recorded when its burst was accepted. For the AW side
(``WRITEBACK_AW_INV``) they give every burst queue entry, the burst builder
and the beat stage their frame, counted back from the intake by the frame
ends after them, and their beat offset in that frame. The first entry that
carries beats belongs to the frame being written, a frame end closes its
frame at its last beat, a cut marker follows only a frame of an even record
count, and only the last burst of a frame is short of 16 beats and of its
page. The outstanding bursts lie in order between the frame of the last B
response and the frame being written, and the credits reserve a burst queue
entry each.

Fetch
-----

The fetch is proved alone in two harnesses. ``dv/formal/fetch_fv.sv`` checks
the read bursts against a reference of the frame that the fetch has taken, and
``dv/formal/fetch_fence_fv.sv`` checks the fence gate with the fence as a free
input. Both follow the fetch's frame from the clock in which it takes its held
start (``start_take``). The reset is free in every clock and also resets the
harness's memory. The start port carries any snapshot of a legal size with any
``fc_fetch_prev_cut`` at any time, and cuts and the engine's ready are free.
In ``fetch_fv`` R returns the beats of each burst in order with any gaps, and
in ``fetch_fence_fv`` R is free as well.

.. csv-table::
   :header-rows: 1
   :widths: 30 70

   "Task", "Parameters"
   "``fetch.prove``, ``fetch.cover``", "``MAX_WIDTH`` 128,
   ``FETCH_OUTSTANDING`` 2, bursts of 16 beats, widths 64 to 128, heights 1
   to 3, any base below 16 KB"
   "``fetch.prove_small``, ``fetch_fence.prove``, ``fetch_fence.cover``", "the
   small model of `Fetch and writeback together`_: ``MAX_WIDTH`` 16,
   ``FETCH_OUTSTANDING`` 2, bursts of 2 beats (``BURST_BEATS``), widths 8 to
   16, heights 1 and 2, any base below 8 KB"
   "``fetch_fence.prove_full``", "as ``fetch.prove``. ``MAX_WIDTH`` 128 builds
   the same buffer as the full joint model's 66"
   "``fetch.progress``", "a single frame of 64 by 1 after reset, without
   ``fc_fetch_prev_cut``, with ``arready`` and ``fetch_eng_ready`` high, R
   beats returned as soon as owed and no cut or reset"

Fence lemma
~~~~~~~~~~~

The lemma is the fetch's part of the line fence (Model memory traffic, Line
fence). It is written once, in ``dv/formal/fetch_fence_lemma.sv``, which
asserts it in ``fetch_fence`` and assumes it when instantiated with ``ASSUME``
set. It watches the start port, ``start_take``, AR and ``wb_fetch_fence``. At
the take it copies base, width, height and ``geom_change`` of the last
snapshot and keeps the sequence number s of the frame taken before. The frame
is fenced when a frame had been taken since reset and its sequence number is
s+1 (modulo 256). A seen flag is set once the fence has shown ``closed`` low
since reset and since the last take of a frame that is not fenced. From the
take, in clocks with the flag set, the lemma notes whether the fence has shown
a ``seq`` 1 to 127 ahead of s or ``seq`` equal to s with ``closed``, and the
largest ``lines_done`` shown with ``seq`` equal to s.

The assertion ``fence_shown`` holds in every clock with ``arvalid``. A frame
has been taken, and it is not fenced, or the fence has shown a sequence
number ahead of s, or frame s closed, or (without ``geom_change``) more than L
lines done. L is the line of the burst's last record, computed from
``araddr`` and ``arlen`` against the frame's base and width and clipped to the
frame's last record. The first frame after reset and a frame after a bypass
run are not fenced, and the frame after either needs the fence to open again.
A frame with ``geom_change`` waits for frame s to close or for the fence to
move past it.

Nothing is assumed at the fence port, so the lemma holds whatever the
writeback does. That a sequence number shown after the fence has opened
belongs to a frame whose writes the writeback has acknowledged is left to the
joint proof. The lemma relies on the fetch forgetting an opening of the fence
at every take of a frame that is not fenced, the first after reset included.
This costs no read, because the fence stays closed from reset until the first
frame's first B response.

Fetch properties
~~~~~~~~~~~~~~~~

.. csv-table::
   :header-rows: 1
   :widths: 24 76

   "Assertion", "Property"
   "``read_expected``", "every read burst belongs to the frame taken and lies
   inside it, and after a cut only the burst already presented is accepted"
   "``read_in_order``", "each burst starts at the frame's next record"
   "``read_length``", "each burst is 16 beats (``BURST_BEATS``), the rest of
   the 4 KB page or the rest of the frame, whichever is least"
   "``read_no_4k_cross``", "no burst crosses 4 KB"
   "``read_outstanding``", "at most ``FETCH_OUTSTANDING`` bursts are open on AR
   and R"
   "``read_attributes``", "the fixed AR attributes"
   "``start_after_cut``", "a start after a cut frame takes effect only once a
   cut has arrived since the last start took effect"
   "``fence_shown``", "the fence lemma (``fetch_fence`` tasks)"
   "``frame_drained``", "(``progress``) 56 clocks after the start the fetch is
   idle, with every record of the frame requested and delivered"

The helper assertions of the ``prove`` tasks tie the reference to the
fetch's registers: the held snapshot, the frame registers, the position
(``pos_line_q``, ``pos_pair_q``, ``pos_addr_q``), each sequencer register,
``reading_q``, ``ar_valid_q`` and the port's burst count. For the lemma, the
gate's registered result and a presented burst imply the evidence shown.

Line fence of the writeback
---------------------------

``dv/formal/wb_fence.sby`` proves the fence of ``egb_writeback`` on its own.
The harness ``dv/formal/wb_fence_fv.sv`` drives the writeback at the size of
the small model (``WB_CREDITS`` 4, ``BUF_WORDS`` 8, ``WRITES_MAX`` 2,
``AWQ_DEPTH`` 4) from an engine that keeps the frame rules. Records come in
raster order with ``sof``, ``eol`` and ``eof``, in frames of 4 or 5 pairs a
line and 1 or 2 lines chosen at each frame, a cut marker comes only in an open
frame after its first record, and every transfer spends a credit. Base (below
8 KB) and sequence number are free at every ``sof``, which covers bypass runs
and repeated sequence numbers. Fewer than four frames are open at the
writeback, counted by ``wb_fc_closed`` as the frame controller does. AW, W and
B handshakes, ``bresp`` and ``rst_n`` are free in every clock, and B is not
tied to W, which covers every legal B timing.

Frames are numbered in the order in which they reach the writeback. A record
can be chosen freely as it is passed on (the watched record), and the harness
follows it through the beat stage, the burst builder and the burst and
response queues to the response that takes it.

.. csv-table::
   :header-rows: 1
   :widths: 24 76

   "Assertion", "Property"
   "``fence_open_flag``", "``open`` is the inverse of ``closed``"
   "``fence_reset``", "in the first clock after reset the fence shows ``seq``
   0, ``closed`` and ``lines_done`` 0"
   "``fence_move_step``", "the fence moves to another frame only in a clock in
   which ``closed`` falls. The move follows the B handshake of that frame's
   first write in the clock before, goes to the next frame that reached the
   writeback, and shows ``lines_done`` 0"
   "``fence_frame_seq``", "after its first move the fence shows the sequence
   number of its frame"
   "``fence_hold``", "between moves ``seq`` holds, ``lines_done`` holds or
   steps up by one, and ``closed``, once set, stays set with ``lines_done``
   held"
   "``fence_lines``", "``lines_done`` never exceeds the height of the fence
   frame, and is 0 before the first move"
   "``fence_close_pulse``", "``wb_fc_closed`` pulses only while ``closed`` is
   low, and ``closed`` rises exactly in the clock after a pulse"
   "``fence_intake``", "the fence never shows a frame later than the one being
   received, and on that frame it is open with ``lines_done`` at most the line
   of the next record"
   "``fence_watched``", "until the response of the burst that carries the
   watched record (line L of frame s), the fence shows a frame at most four
   before s, or frame s open with ``lines_done`` at most L"

A move can keep ``seq``, after a bypass run of 255 frames or at the first
frame after reset when its ``seq`` is 0, so a move is recognized by
``closed`` falling, not by ``seq``.

The helper assertions in ``dv/formal/wb_fence_inv.sv`` shadow every frame tag
of the intake, beat stage, builder and queues with a frame number of three
bits. They state that these hold the frames from the fence frame to the
intake's in order, each ending in exactly one item with ``frame_end``, with
line counts inside the frame, and that the walker reports no line past its
target or the height. Items of one frame complete lines in order from the
walker's target. An item that ends on a line end completes one line more than
the item before it, and one that ends inside a line ends inside its frame.
Hence an error that the walker holds belongs to a line of the fence frame, and
the report of a cut line at closure stays within the height. Items of the
watched record's frame ahead of it have no frame end and a line count of at
most L, so that frame's target never passes L while the record waits. The
credits, the burst queue room and the queue pointers complete the set.

Unit results
------------

Every task below passes in ``make formal``, except ``writeback.prove_full``,
which passes in ``make formal-long``. The fetch, fence and writeback proof
tasks have a limit of 300 s each, and ``writeback.prove_full`` of 1,800 s.
The CPU seconds are those of one run of the task's target, and the tasks
without a figure were not timed apart.

.. csv-table::
   :header-rows: 1
   :widths: 26 22 22 8 22

   "Task", "Engine", "Depth", "CPU s", "Make target"
   "``input_fifo.prove``, ``input_fifo.prove_wide``", "abc pdr", "unbounded",
   "", "``formal-input_fifo.prove``, ``formal-input_fifo.prove_wide``"
   "``line_map.prove``", "smtbmc yices, k-induction", "unbounded (k = 6)", "",
   "``formal-line_map.prove``"
   "``regs.prove``", "abc pdr", "unbounded", "", "``formal-regs.prove``"
   "``fetch.prove``", "smtbmc yices, k-induction", "unbounded (k = 12)", "33",
   "``formal-fetch.prove``"
   "``fetch.prove_small``", "smtbmc yices, k-induction", "unbounded (k = 26)",
   "13", "``formal-fetch.prove_small``"
   "``fetch.progress``", "smtbmc bitwuzla", "60 cycles", "77",
   "``formal-fetch.progress``"
   "``fetch.cover``", "smtbmc yices", "44 cycles, every cover reached", "4",
   "``formal-fetch.cover``"
   "``fetch_fence.prove``", "smtbmc yices, k-induction", "unbounded (k = 20)",
   "8", "``formal-fetch_fence.prove``"
   "``fetch_fence.prove_full``", "smtbmc yices, k-induction", "unbounded (k =
   20)", "37", "``formal-fetch_fence.prove_full``"
   "``fetch_fence.cover``", "smtbmc yices", "40 cycles, every cover reached",
   "5", "``formal-fetch_fence.cover``"
   "``writeback.bmc``", "smtbmc bitwuzla", "16 cycles", "",
   "``formal-writeback.bmc``"
   "``writeback.prove``", "smtbmc bitwuzla, k-induction", "unbounded (k =
   2)", "17", "``formal-writeback.prove``"
   "``writeback.prove_small``", "smtbmc bitwuzla, k-induction", "unbounded (k
   = 2)", "19", "``formal-writeback.prove_small``"
   "``writeback.prove_full``", "smtbmc bitwuzla, k-induction", "unbounded (k
   = 2)", "537", "``formal-writeback.prove_full`` (``formal-long``)"
   "``writeback.cover``", "smtbmc bitwuzla", "16 cycles, every cover reached",
   "", "``formal-writeback.cover``"
   "``wb_fence.lemma``", "smtbmc bitwuzla, k-induction", "unbounded (k = 1)",
   "19", "``formal-wb_fence.lemma``"
   "``wb_fence.cover``", "smtbmc bitwuzla", "every cover reached within 9
   steps", "8", "``formal-wb_fence.cover``"

``fetch.progress`` writes no trace, because a trace of 60 clocks with the
buffer RAM takes minutes to write. The covers of ``fetch_fence`` reach a burst
let through by ``lines_done`` alone with the fence open, a burst that
straddles two lines, a frame with ``geom_change`` let through by closure, a
burst let through by a fence ahead, a frame after a bypass run whose sequence
number equals its predecessor's, and the fenced frame after it. Those of
``fetch`` reach a burst split at a 4 KB page, the first burst of a start after
a cut frame, the burst presented at a cut, a full burst and the burst that
ends a frame of an odd record count. Those of ``wb_fence`` reach a line
reported on the watched frame, a move to it, the watched response and a second
move.

Unit fault checks
-----------------

``make formal-faults`` plants each row of ``dv/formal/faults.txt`` in a copy
of its unit and requires the named task to fail. Each of the 21 unit faults
below makes its task fail. ``wb_fence.bmc`` checks the assertions and helpers
of ``wb_fence.lemma`` to 20 clocks from reset and is run only by its fault
rows. The faults of the joint proof are listed under `Fetch and writeback
together`_.

Each unit fault except the last three was also applied to a copy of the sources
and run in simulation with the unit's checker bound and the error limit
raised. These runs lie outside any make target. Fetch and writeback faults ran
in the ``FETCH_OUTSTANDING`` 8 build of ``test-dma`` with ``--set all``,
register faults in ``test-regs``, and FIFO and line map faults in the
top-level case named. The last column gives the checker assertions that
failed, by the proof assertion that each states (`Assertions in
simulation`_).

.. csv-table::
   :header-rows: 1
   :widths: 20 24 26 30

   "Fault", "Change", "Task, failing property or assertion and its step",
   "Failing in simulation"
   "``fifo_direct_overtakes``", "direct write no longer waits for a pending
   RAM read", "``input_fifo.prove``, a beat is offered within 3
   cycles", "``top_out_stall_128x64``: ``fifo_progress``,
   ``fifo_once_in_order``"
   "``fifo_index_skip``", "read index steps by two", "``input_fifo.prove``, no
   pop from an empty FIFO", "``top_main_mono_64x32``: ``fifo_once_in_order``
   (not ``fifo_no_underflow``)"
   "``line_map_no_guard``", "every OKAY report clears", "``line_map.prove``,
   map follows the reference rule", "``top_cut_invalidate``:
   ``map_bit_state``, ``map_matches_spec``, ``map_clear_rule``"
   "``regs_clear_wins``", "events masked by the written ones", "``regs.prove``,
   IRQ_STATUS follows the register rules", "``status_matches``,
   ``w1c_keeps_set``"
   "``regs_irq_unmasked``", "``irq`` from IRQ_STATUS alone", "``regs.prove``,
   ``irq`` follows status and enable", "``irq_follows``"
   "``regs_clear_drops_event``", "a write clears to zero even with an
   event", "``regs.prove``, counter equals its event count",
   "``counter_matches``"
   "``fetch_fence_last_line``", "fence compared with the burst's last line by
   ``>=``", "``fetch_fence.prove``, helper ``gate_shown``,
   11", "``read_fence``"
   "``fetch_page_ignored``", "read burst length capped at 16 beats
   only", "``fetch.prove``, helper ``calc_cap``, 4", "``read_length``"
   "``fetch_extra_burst``", "outstanding limit compared with
   ``<=``", "``fetch.prove_small``, helper ``port_room``,
   23", "``read_outstanding``"
   "``fetch_page_skip``", "next burst after a page starts 64 bytes
   late", "``fetch.prove``, helper ``calc_pos``, 6", "``read_in_order``"
   "``fetch_sequencer_hang``", "length stage never moves on",
   "``fetch.progress``, ``frame_drained``, 57", "``frame_drained``"
   "``fetch_run_alias``", "the start after a bypass run leaves the fence
   trusted", "``fetch_fence.prove``, helper ``frame_order``,
   3", "``read_fence``"
   "``writeback_page_early``, ``writeback_page_early_small``", "page test on
   address 0x3E", "``writeback.bmc``, write burst split.
   ``writeback.prove_small``, helper ``inv_awq_page``, induction
   step", "``write_split``"
   "``writeback_line_early``, ``wb_fence_line_early``", "walker target one
   past the burst's lines", "``writeback.bmc``, reports only for acknowledged
   lines. ``wb_fence.bmc``, helper ``inv_fence_frame``, 8", "``report_acked``,
   ``fence_lines_acked``"
   "``writeback_open_closed``, ``wb_fence_open_closed``", "a new fence frame
   starts with ``closed`` set", "``writeback.bmc``, fence closes only once its
   writes are acknowledged. ``wb_fence.bmc``, ``fence_hold`` and
   ``fence_open_flag``, 6", "``fence_closed_acked``, ``fence_open_flag``"
   "``wb_fence_close_early``", "the frame closes before the walker reported its
   lines", "``wb_fence.bmc``, helper ``inv_walker``, 13", "not run"
   "``wb_fence_move_unclosed``", "a response taken while the closure is
   pending", "``wb_fence.bmc``, ``fence_hold``, 8", "not run"
   "``writeback_last_early``", "the RAM read ends each W burst a beat
   early", "``writeback.prove``, helper ``inv_w_stream``, induction
   step", "not run"

The steps of the unbounded tasks are those of the base case, a trace from
reset. Most of these faults fail a helper first, because the helpers state
the unit's registers at every clock. Run to 30 cycles without helpers (outside
any make target), ``fence_shown`` itself fails at step 12 on each fault of the
fetch's fence gate. In simulation the same faults failed the checker's own
fence rule, ``read_fence`` (`Assertions in simulation`_).

Of twelve top-level cases, only ``top_out_stall_128x64`` and
``top_mask_cut_runs`` fail with ``fifo_direct_overtakes``, because the bypass
overtakes the RAM only where the last RAM word is read in the clock that a new
word is packed. ``top_color_switch`` passes with ``line_map_no_guard``.

Assertions in simulation
------------------------

Every property that a proof asserts about its unit, helpers aside, is also a
concurrent assertion in the unit's bound checker in ``rtl/chk``, run in
``test-regs`` (register file), ``test-dma`` (fetch and writeback) and
``test-top`` (all five units). Where a proof compares the unit with reference
state, the checker holds the same state. The assumptions are not repeated,
because the testbench and the neighbouring units drive the inputs, and the
covers have no counterpart. The checkers differ from the harnesses where a
simulation cannot choose a value freely:

* The line map is compared with the reference rule on every line, and the
  frames since the last invalidation are counted from the steps of the
  sequence number.
* The FIFO checker follows one beat at a time, the first pushed while none is
  followed, and compares the whole entry when it is popped.
* The fetch checker holds the fence lemma's state on the same ports. It
  also keeps a fence rule of its own (``read_fence``), which takes the frame
  that the fence shows from the fence itself.
* The fetch's drain bound is 24 clocks plus one per record, the proof's 56
  for a 32-record frame. It is checked for a start taken while the fetch is
  idle, for as long as ``arready`` and ``fetch_eng_ready`` stay high, no cut
  arrives and every R beat is returned as soon as owed.
* The writeback checker takes frames from the engine's ``sof`` and ``eof``
  and snapshots, counts lines in records of each frame's own width, holds 16
  frames and 32 accepted bursts, and fails if more are open. Instead of
  ``fence_intake`` and ``fence_watched`` it asserts ``fence_frame`` and
  ``fence_lines_acked``, which bound the fence by the acknowledged records.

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
   start held; read burst past its frame's end or after its cut"
   "``read_in_order``", "read burst not at the next record of its frame"
   "``read_length``", "read burst length other than 16 beats, the 4 KB page or
   the frame end"
   "``read_no_4k_cross``", "read burst too long, misaligned or crossing 4 KB"
   "``fence_shown``", "read burst presented before the fence showed its last
   line done since the take"
   "``read_fence`` (checker only)", "read burst presented before the fence
   allows its last line"
   "``start_after_cut``", "start after a cut frame taken before that frame's
   cut"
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
   "``fence_frame``, ``fence_frame_seq``", "fence shows a frame other than
   that of the last response"
   "``fence_move_step``", "fence moved other than to the next frame at its
   first response"
   "``fence_hold``", "fence changed its frame, reopened or counted back
   between responses"
   "``fence_close_pulse``", "closure pulse while the fence was closed, or
   without closing it; fence closed without a closure pulse"
   "``fence_lines``", "fence counts more lines than its frame holds"
   "``fence_lines_acked``", "fence counts a line not wholly acknowledged"
   "``fence_closed_acked``", "fence closed before its frame ended and was
   acknowledged"
   "``fence_open_flag``", "fence open flag not the inverse of closed"
   "``report_acked``", "line reported before its records were acknowledged"
   "``report_in_order``", "line reports out of order"
   "``report_cut_line``", "cut line with a failed write not reported by the
   closure"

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
full size. ``make formal-depth`` gives the clocks from reset until three
frames have closed with no wait in the environment. The first frame closes at
clock 69 with 64 by 1 frames and at 104 with 66 by 2, and the third at 193 and
294. On the small model the third frame closes between clock 67 (8 by 1) and
113 (10 by 2). A bounded task checks a closure only at a depth of one more
than its clock.

The read side of the small model is proved without a bound by
``model_dma_read``, which adds helper assertions that tie the harness's
bookkeeping to the fetch's registers (frames by start number, the sequencer's
position and burst registers, the port and burst tracker, the buffer counts
and the records owed). The write side is proved by ``model_dma_write.write``
with helper invariants on the writeback's credits, queues, burst builder, beat
stage and framing. In both, every helper is an assertion of the same task,
read by hierarchical names, and no assumption is added to the environment.
The tasks ``model_dma_read.fence`` and ``model_dma_write.buffer``, ``wside``
and ``all`` have no make target.

Composition
~~~~~~~~~~~

``dv/formal/model_dma_joint.sby`` proves ``read_after_write``,
``write_after_read`` and ``buffer_two_frames`` of the small model without a
bound. Its top module ``model_dma_joint_fv`` instantiates the harness above
with the read-side helpers and compiles the write-side helpers with
``WRITE_INV``. Every assumption of the joint task is proved by another task.
It assumes the helpers and assertions of the read and write tasks, which
``model_dma_read.cut``, ``model_dma_read.order`` and ``model_dma_write.write``
prove on the same harness. It assumes the fetch's lemma, ``fetch_fence_lemma``
with ``ASSUME`` set on the fetch's start port, start take, AR and fence, which
``fence_shown`` of ``fetch_fence.prove`` proves.

Of the writeback, the harness states the fence port rules, a move to the
sequence number of the new frame, a fence frame that has passed records on,
and that a frame owing the watched beat is not closed and, while the fence
shows it, is open with ``lines_done`` at most the line of the beat's last
record. These are the properties of ``wb_fence.lemma`` (``fence_move_step``,
``fence_hold``, ``fence_reset``, ``fence_lines``, ``fence_open_flag``,
``fence_close_pulse``, ``fence_frame_seq``, ``fence_intake`` and
``fence_watched``) restated in the harness's frame numbers, as the ``wb_``
assertions. ``prove`` asserts them, together with ``read_after_write``,
``write_after_read`` and the ``joint_`` helpers, and ``buffer`` assumes them
and the two properties.

The restated lemma is proved on the joint model itself, by the helpers of
``dv/formal/model_dma_glue_inv.sv`` (``GLUE_CHECK``, ``glue_`` assertions).
They give the frame, sequence number and tag of every item in the writeback's
intake, beat stage, burst builder and queues, and of the fence, by the
frames of the harness, and the harness's count of outstanding writes. Each
item's line count stays within its frame's height, within the records up to
the end of its last beat and, once the item has been issued on AW, within the
beats that its frame has issued. The walker holds its reported line at or
below its target, and the fence target follows the same bounds, except that
it passes the issued records by one line once the walker has reported a cut
line at closure. The line counts of each frame's items follow the order of the
fence harness, every frame total from the fence frame on is a whole number of
lines, and an error that the walker holds belongs to a line inside the fence
frame. While a beat
is owed, no item of the owing frame ahead of the beat's burst ends the frame
or counts a line past the beat's last record, the burst that carries the beat
sits in the response queue behind exactly the writes that the harness counts
ahead of it, and the walker of the owing frame neither closes nor targets a
line past the beat. A burst that the fetch still presents after its frame's
cut lies past every record that the frame passes on.

The fence frame is counted by the moves of the fence (``closed`` falling),
which step one frame at a time through the model frames in start order. The
``joint_`` helpers tie the fetch lemma's state to the harness's ring of
frames, count the frames taken since the last one taken without the fence,
and show that the fence has reached that frame whenever the lemma has seen
``closed`` low. The evidence that the lemma has collected (ahead, closed,
lines) then holds of the fence frame now. A debt lies inside its frame and
the records that the frame passes on, is owed by a frame taken since the last
unfenced take, and has its AW sent exactly when the write pointer has passed
it.

``read_after_write`` then follows. If frame r presents a burst over a beat
that an earlier frame o still owes, the fetch's lemma gives evidence about
r - 1, which the helpers carry to the fence frame now, and the writeback's
lemma puts the fence at o or earlier, open and not past the beat's line. The
two meet only when o is r - 1 with both frames of the same geometry, where the
lines contradict. ``write_after_read`` follows from the debt helpers, because
a later frame reads the beat only once the debt is settled. The task
``buffer`` adds the W-side helpers of ``dv/formal/model_dma_wbuf_inv.sv``
(``BUFFER_INV``) as assertions. A frame that has read lies at most one frame
past the fence, every frame before the fence frame is closed, and a closed
frame has sent all its W beats, so the records that wait for W belong to the
fence frame and the one after it.

The argument is not circular. The fetch's lemma is proved with the fence as a
free input, so its proof assumes nothing of the writeback, and in the joint
task it constrains only the fetch's outputs. ``prove`` assumes nothing of the
writeback's fence, and ``buffer`` assumes only what ``prove`` proves on the
same harness without assuming ``buffer_two_frames``. ``wb_fence.lemma`` is
the writeback's own proof of the same fence properties with a free engine and
memory, and the joint proof does not rest on it.

Results
~~~~~~~

``make formal`` runs the joint tasks only after ``formal-fetch_fence.prove``
and the read and write tasks have passed, and ``buffer`` only after
``prove``. ``prove`` has a limit of 1,200 s and ``buffer`` of 600 s. CPU
seconds are given where the task's target was timed.

.. csv-table::
   :header-rows: 1
   :widths: 28 28 24 20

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
   "``model_dma_joint.prove`` (small, smtbmc bitwuzla, k = 2)",
   "``read_after_write``, ``write_after_read`` and the restated writeback
   lemma", "pass, unbounded, 439 CPU s", "``formal-model_dma_joint.prove``"
   "``model_dma_joint.buffer`` (small, smtbmc bitwuzla, k = 2)",
   "``buffer_two_frames`` and the W-side helpers", "pass, unbounded, 247 CPU
   s", "``formal-model_dma_joint.buffer``"
   "``model_dma.pdr`` (full model, abc pdr)", "all twelve", "undecided at the
   300 s limit, none proved (known failure)", "``formal-known``"
   "``model_dma.small_bmc`` (small, smtbmc bitwuzla, 114 cycles)", "all
   twelve", "undecided at the 3,600 s limit, no failure in 32
   cycles", "``formal-long`` (fails)"

All twelve properties are thus proved without a bound on the small model. At
full size they are checked only to 23 cycles, and to 34 with one-line frames,
so no bound holds a whole frame of 66 by 2 or three frames of any size.

``model_dma.order`` (``short`` without ``closed_after_writes``, abc bmc3, 4
cycles), ``small_abc`` (all twelve), ``small_bounds`` (``buffer_two_frames``
and ``burst_queue_room``) and ``small_cut`` (``read_after_cut``), the last
three on the small model to 114 cycles with a 1,800 s limit, serve only the
fault checks, as does ``model_dma_deep.burst_queue_room`` (8 by 1 frames, abc
bmc3, 68 cycles, 300 s limit).

.. csv-table::
   :header-rows: 1
   :widths: 28 32 40

   "Fault and its copies", "Change", "Task, failing assertion and clock of
   each copy"
   "``model_fence_bypass``, ``_small``, ``_bounds``, ``_deep``", "the fetch
   takes every fence as open", "``short``, ``read_after_write``, 23.
   ``small_abc``, the same, 23. ``fetch_fence.prove``, helper ``gate_shown``,
   11. ``fetch_fence.prove_full``, the same, 11"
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
   ``model_dma_read.cut``, helper ``cut_seen``, 17. ``fetch.prove``,
   ``start_after_cut``, 2"
   "``model_stale_cut``, ``_unbounded``, ``_deep``", "a start never forgets a
   cut it has seen (Model memory traffic, Ordering rules, rule
   12)", "``fetch.prove``, helper ``cut_seen``, 3. ``model_dma_read.cut``,
   helper ``cut_seen``, 18. ``fetch.prove_small``, helper ``cut_seen``, 3"
   "``model_queue_short``, ``_kind``, ``_deep``", "the burst queue holds a
   quarter of the entries that the credits reserve", "``small_bounds``,
   ``burst_queue_room``, 18. ``model_dma_write.write``, ``burst_queue_room``
   and ``inv_awq_pointers``, induction step.
   ``model_dma_deep.burst_queue_room``, 18"
   "``model_fence_move_unclosed``", "a response taken while the closure is
   pending", "``model_dma_joint.prove``, ``wb_hold`` and helper
   ``glue_fence_frame``, induction step"

Every one of the 50 rows of ``dv/formal/faults.txt`` (29 above and 21 under
`Unit fault checks`_) makes its task fail. The joint tasks assume the fetch's
lemma, so a fault in the fetch's fence shows in the fetch's own tasks, which
reach the fault within a few clocks of the take. ``prove`` asserts the
writeback's lemma, so ``model_fence_move_unclosed``, a fault in the
writeback's fence, fails it. No planted fault fails ``buffer_two_frames``
itself.
``read_once`` and ``write_once`` have no fault of their own, because the
faults that break them fail ``read_in_order`` or ``write_in_order`` first.
``test-dma`` fails on each of the seven distinct faults of the full model. The
faults of the small model were not run in simulation.

The checker ``egb_model_dma_chk`` states the joint properties in ``test-top``
and ``test-dma``, watching the AXI channels and the records between the units
and following every beat address at once. ``read_in_order`` and
``write_in_order`` are assertions of the unit checkers. Two checker
assertions are stronger than the proof: a frame closes only after every B
response of its writes, and frames reach the writeback in the order of their
starts. The bound of four open frames, an assumption of the proof, is
asserted by ``egb_frame_ctrl_chk`` at every fetch start in ``test-top``,
together with the rule that the writeback never closes a frame that is not
open. The ``joint_`` and ``glue_`` helpers and the restated writeback lemma
(``wb_`` assertions) have no checker assertion, and the two fence lemmas are
stated by the unit checkers.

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

Writeback response order and burst queue
----------------------------------------

``make mutant-equiv-m22``, part of ``make mutants``, proves two properties of
one copy of the writeback by k-induction. The order task proves that the
response taken after an entry that ends a frame starts a new frame. Its
helpers state that the queue pointers agree with their counts, that credits
and reserved queue entries balance, that the framing state matches the
engine's, and that the response side, the response queue, the burst queue,
the beat stage and the frame being received follow each other in tag order.
The queue task proves that no push meets a full burst queue.

The planted fault M22 inverts the tail flag that an even record writes into
the beat stage. An even record forms a beat only when it carries ``eof``, so
the flag reaches only bursts that end their frame. The walker reads the error
that such a burst's response holds back when it closes the frame, so M22 is
not equivalent. ``test-dma`` kills it in ``frame_end_error_odd``, where the
faulty copy reports a line past the last line of a complete frame.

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
storage and the buffer RAM) power up unknown.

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
   "queue", "no push into the full burst queue", "smtbmc yices,
   k-induction", "pass (k = 1)"
   "queue_control", "the queue bound on a copy whose credits reserve no queue
   entry, 72 cycles", "smtbmc yices", "fails as required, on ``no_overflow``
   at cycle 66"

Limits
------

The proofs leave the following open.

* The writeback's fence and report properties in its own harness
  (``fence_reset``, ``fence_frame``, ``fence_lines_acked``,
  ``fence_closed_acked``, ``report_acked``, ``report_cut_line`` and
  ``report_in_order``) are checked by ``writeback.bmc`` for 16 clocks only,
  which hold no whole frame of its harness, because a 3 by 2 frame shows
  closed at clock 17 at the earliest, because no unbounded proof of them
  closes. The same fence rules are proved without a bound at the small model's
  size by ``wb_fence.lemma``, and in the joint harness's frame numbers by
  ``model_dma_joint.prove``.
* The writeback's AW-side properties are proved at full size only by
  ``writeback.prove_full``, in ``formal-long``, because it takes about 540
  CPU seconds. ``make formal`` proves them at the smallest queues
  (``prove_small``).
* ``fetch.progress`` (``frame_drained``) is a bounded response, checked for
  60 clocks on a single 64 by 1 frame after reset, one whole frame of its
  harness, which drains in 56. abc pdr, with the harness's other properties assumed, ends
  undecided at its 300 s limit after 24 of those 56 clocks, and k-induction
  would need a helper for the state of every clock of the frame. Larger and
  later frames, fence waits and cuts are outside the check.
* The joint properties are proved without a bound only on the small model.
  ``model_dma.pdr`` on the full model is undecided at its 300 s limit
  (``formal-known``). The full model is checked only by ``model_dma.bmc`` for 23 clocks
  and ``short`` for 34, which hold no whole frame, because the first frame
  closes at clock 69 with 64 by 1 frames and at 104 with 66 by 2.
* The joint proof leaves out record data, the line map and the frame
  controller and engine RTL, because it states their rules as an environment.
* The harnesses use sizes far below the specification's minimum of 64 by 32.
  Lines of 32 or more pairs are covered only through the fetch, with 32 to 64
  pairs per line and 1 to 3 lines, and the writeback's own proof runs
  6-record frames.
* The saturation of the error counters is proved, but no planted fault shows
  that the proof would catch a wrap, because a counterexample needs 65,535
  events.
