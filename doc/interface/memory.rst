Model memory traffic
--------------------

The model fetch (``egb_fetch``) reads every pair record of a frame from DRAM
in raster order, a line ahead of the engine, and the model writeback
(``egb_writeback``) writes each updated record back in place. Both use the
``m_axi_model`` port, the fetch on AR and R and the writeback on AW, W and B.
The writeback publishes a line fence that keeps every read of frame n+1
behind the write of the same record by frame n.

Model region
~~~~~~~~~~~~

Record k of a frame (pair k in raster order, ``width/2`` pairs per line)
sits at ``model_base + 32*k`` and is stored little-endian. A 64-byte beat at
``model_base + 64*j`` holds record 2j in bits 255:0 and record 2j+1 in bits
511:256. The region of a frame is ``16 * width * height`` bytes.

``model_base`` must be a multiple of 64. Bits 5:0 are ignored by both units.
The frame width must be at least 64 pixels, so a burst never holds the last
record of more than one line at the fetch.

Bus attributes
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Signal
     - Value
     - Note
   * - ``arsize``, ``awsize``
     - 6
     - 64 bytes per beat
   * - ``arburst``, ``awburst``
     - 1
     - INCR
   * - ``arlen``, ``awlen``
     - 0 to 15
     - up to 16 beats (1 KB)
   * - ``arid``, ``awid``
     - 0
     - one ID each way, so R and B return in issue order
   * - ``arcache``, ``awcache``
     - 4'b0011
     - normal, non-cacheable, bufferable
   * - ``arprot``, ``awprot``
     - 3'b000
     - unprivileged, secure, data
   * - ``arqos``, ``awqos``
     - 0
     -
   * - ``arlock``, ``awlock``
     - 0
     - normal access

Bursts
~~~~~~

Both units cut the frame's region into bursts in address order. A burst ends
after 16 beats, before a beat that starts a 4 KB page, or at the end of the
frame, so no burst crosses a 4 KB boundary. The fetch and the writeback
therefore split a complete frame at the same addresses. The writeback also
ends a burst where a cut frame stops.

When the frame ends on an even record (an odd number of records, or a cut
after an even record), the last beat holds one record. The fetch reads the
whole beat and discards the upper record. The writeback drives ``wstrb`` to
``64'h0000_0000_FFFF_FFFF`` on that beat and all ones on every other beat.

Up to ``FETCH_OUTSTANDING`` (default 8) read bursts and 16 write bursts are
outstanding. The fetch takes about seven clocks to prepare each read burst,
which is well inside the 32 clocks that a 16-beat burst lasts on R. The fetch reserves room for every beat of a burst in its buffer
before it drives ``arvalid``, so R data never waits for space. R is taken
into a two-entry register at the port, and ``rready`` is driven from flops.
It falls only in the clock after one in which the buffer RAM was read toward
the engine, so no R input reaches the buffer RAM in the clock it arrives. A
burst counts as outstanding until its last beat is taken on R.
Eight reads of 1 KB in flight keep pace with an active line at the 4K30
reference timing (11.52 bytes per clock) up to a constant read latency of
1.91 us, and ten up to 2 us. A longer latency that lasts for many lines fills
the input FIFO, and the overflow is counted as usual.
The writeback drives W beats of a burst only after its AW was accepted.

Read errors
~~~~~~~~~~~

A record carries ``err`` to the engine when the beat that carries it returned
SLVERR or DECERR. The engine then initializes the pair and pulses
``read_error``. The rest of the burst is used as usual.

Write errors
~~~~~~~~~~~~

A B response of SLVERR or DECERR pulses ``wb_regs_write_error`` once per
burst, in the clock after the response is taken, and the register file sets
WRITE_ERROR and counts the pulse at the end of that clock. The burst still
counts as acknowledged for the fence. Every line that has a record in the
burst is reported to the line map with ``error`` set, so the next frame
initializes it.

Every write error of a model frame is counted in WRITE_ERROR_COUNT, and has
set WRITE_ERROR, before FRAME_DONE of that frame is raised. Errors of later
frames may be counted by then as well.

Line fence
~~~~~~~~~~

The writeback drives ``wb_fetch_fence`` from its B side. The fields describe
the oldest frame that still has writes outstanding, or the last frame closed
when none has.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``seq``
     - sequence number of the fence frame
   * - ``open``
     - a write of the fence frame has been acknowledged and the frame is not
       closed
   * - ``lines_done``
     - number of lines of the fence frame, counted from line 0, whose every
       record has its B response, and the line in which the frame was cut once
       it is reported with error
   * - ``closed``
     - the fence frame ended (``eof`` or a cut marker) and none of its writes
       is outstanding

The fence moves from frame n to frame n+1 at the first B response of frame
n+1, which can only follow the closure of frame n because B responses return
in order. Records of frame n+1 that reach the writeback earlier are written
behind frame n's bursts and leave the fence alone. After reset the fence
shows ``seq`` 0, ``closed`` set and ``lines_done`` 0.

The fetch remembers the sequence number of the frame it read before (frame
n). It drives ``arvalid`` for a burst of frame n+1 only when one of these
holds:

#. frame n+1 is the first frame read since reset, or its ``seq`` is not one
   more than that of frame n;
#. the fence has shown ``closed`` low at least once since reset and since
   the last frame of the first kind started reading, and one of the three
   rules below holds.

The rules that compare with frame n are:

#. ``seq`` is between 1 and 127 frames ahead of frame n (modulo 256), so
   frame n is closed;
#. ``seq`` equals frame n and ``closed`` is set;
#. ``seq`` equals frame n, frame n+1 has ``geom_change`` clear, and
   ``lines_done`` is greater than the last line that any record of the burst
   belongs to.

``geom_change`` is set when the base, width or height differs from the
previous model frame, or the previous frame was a bypass frame, so such a
frame reads nothing before frame n closed.

A frame whose ``seq`` is not one more than that of frame n follows a run of
bypass frames. The frame controller starts it only after every earlier frame
is done, so no write is outstanding and it reads without the fence. The fence
still shows the last model frame before the run, whose ``seq`` can be any
distance from the new frame's, so the next frame trusts the fence only once
the new frame's first B response has moved it. A run whose length is a
multiple of 256 looks like no run at all. The new frame then waits for frame
n to close, which it already has, and frame n is one behind it, so the
comparison of the next frame is sound as well. The writeback tells frames
apart by a toggle bit of its own and is not exposed.

Frames and cuts
~~~~~~~~~~~~~~~

The fetch takes a start (``fc_fetch_start`` with its snapshot, both driven
from flops of the frame controller) into a one entry holding register. The
start takes effect when the previous frame has issued its last read, or, with
``fc_fetch_prev_cut`` set, when ``eng_fetch_cut`` has been seen since the
previous start took effect. The cut may arrive before or after the start. A
cut belongs to the frame that is being read when it arrives, and every start
that takes effect forgets it. A model frame that follows a bypass frame starts
without ``fc_fetch_prev_cut`` even when the model frame before the bypass
frame was cut, so a cut of that earlier frame never releases a later start. A
second start while one is held is an interface error.

On ``eng_fetch_cut`` the fetch stops issuing reads for the cut frame, drops
every record of it that is buffered, and drops the R beats of every burst that
is outstanding at that moment. Their buffer space is freed as the beats
arrive. The engine ignores the records of initialized lines, but the fetch
reads them like any other.

The writeback takes ``model_base`` and ``seq`` from ``eng_snap`` (by the
record's parity) at the record with ``sof``. It closes the frame at the record
with ``eof`` or at a cut marker. The partial beat and partial burst are
written at once, and ``closed`` follows once the frame has no write
outstanding. Lines that a cut frame did not finish are never reported without
error, so the line map keeps them marked.

Reset
~~~~~

``rst_n`` clears every frame, queue, counter and credit. Reset must be applied
to the memory side as well, because bursts outstanding at reset are forgotten.

Ordering rules
~~~~~~~~~~~~~~

These rules are checked on a Murphi model of the two units and the memory
(``make model``). Each rule lists the case that breaks it, which is also a
directed test of the DMA testbench.

#. Fence release as a new frame starts. While frame n has not yet had a write
   acknowledged, the fence still shows frame n-1 as closed. The fetch of frame
   n+1 compares ``seq`` with frame n, so it does not take that closure as
   frame n's. Test: two frames of equal geometry with frame n's first B held
   back, and frame n+1's first AR must wait for it.
#. The fence moves on before the fetch has finished. Frame n closes and frame
   n+1's first B arrives while the fetch of frame n+1 still has reads left.
   Without rule 2 of the fence the fetch hangs. Test: frame n cut after two
   pairs of line 0, then two good frames with write latency far below read
   latency, and every frame must complete.
#. A burst that straddles two lines waits for the last line it touches. With
   a comparison against the first line, frame n+1 would read a record of
   line 1 before frame n's write of it landed. Test: width 66 (33 pairs per line, so
   read bursts straddle lines), frame n cut in line 1 with a long B latency on
   its last burst, and frame n+1 of the same geometry.
#. A change of base waits for closure. Without it, frame n+1 would read an
   address that frame n has not yet written. Test: frame n cut in line 1 with its last
   B held back, and frame n+1 with ``model_base`` moved by 64 bytes. No AR of
   frame n+1 may issue before frame n closes.
#. The fence stays on frame n until frame n closes. A fence that followed the
   first record of frame n+1 into the writeback would let frame n+1's fetch
   pass frame n's outstanding writes, or hang it. Test: frame n+1's first records
   reach the writeback while frame n's last bursts wait for B, and ``seq``
   must stay at frame n until then.
#. A cut drops reads in flight. Without the drop, the next frame's engine
   would take a record of the cut frame. Test: cut with read bursts outstanding under
   long read latency, and the next frame's first record must come from its
   own base.
#. A cut may arrive after the fetch delivered every record of its frame (the
   cut follows the even pixel of the last pair). The drop finds nothing, and
   the held start still waits for the cut. Test: cut after the last even
   pixel of a frame.
#. Every frame issues at least one pair before its cut marker. With a cut
   marker straight after ``sof``, the frame controller would commit a second
   start while the first is still held. The fetch checker asserts that a
   start never arrives while one is held. Test: none at unit level, since the
   frame controller never produces this sequence.
#. Frame n+1's records can reach the writeback while frame n's writes are
   outstanding. They are buffered and written behind frame n's bursts, and
   the line reports of frame n+1 start only after frame n closed. Test: short
   blanking with a long B latency.
#. The fence leaves reset showing ``seq`` 0 with ``closed`` set, which looks
   exactly like a closed frame 0. When the first frame after reset has
   sequence number 0, the second frame would read before any write of the
   first had landed. The fetch therefore trusts the fence only after it has
   once seen ``closed`` low. The model does not show this case, because its
   fence starts out invalid. Test: frames with
   ``seq`` 0 and 1 straight after reset, with frame 0's B responses held
   back.
#. A bypass run leaves the fence on the last model frame before it. Its
   ``seq`` equals that of the first model frame after a run of 255 frames
   and leads it by 127 after a run of 128, so the frame after that one could
   read before any of its predecessor's writes was answered. The first frame
   after a run therefore starts with nothing outstanding and reads unfenced,
   and the fetch trusts the fence again only once it has seen ``closed`` low.
   This rule is not in the model, which leaves out bypass frames. Test:
   model frames around bypass runs of 255, 128 and 256 frames, with the
   first B of the frame after the run held back.
#. A cut releases only the start that follows its own frame. If the cut
   were kept until the next start with ``fc_fetch_prev_cut`` set, a cut model
   frame, a bypass frame and a cut model frame would let the start after the
   last frame take the first frame's cut. That start would then take effect
   before the last frame's cut, which would stop the new frame and drop its
   records.
   This rule is not in the model, which leaves out bypass frames. Test: that
   sequence, with the last frame cut after all of its reads were issued and
   the next start ahead of the cut.

Murphi model
~~~~~~~~~~~~

The model holds frames of 2 lines of 3 records with one record per address,
bursts of up to 2 records that never cross a multiple of 4 addresses, 2 read
and 2 write bursts outstanding, a fetch buffer of 3 records and 2 write
credits. A frame starts at address 0 or 1 and may carry ``geom_change``.
Sequence numbers count modulo 3. The memory performs each read and each write
burst at any time between its request and its response. Write bursts may end
early at any record, so that the fence does not rely on the split points
matching on both sides. An environment rule can stop all cuts, after which a
state with nothing to do is reported as a deadlock.

It checks that a record is written only by the frame that read it, that no
frame reads an address before the previous writer's burst landed, that reads
and writes move in address order within a frame, that the engine only takes
records of its own frame, that R data arrives only for an open or dropped
frame, and that the fence leaves a frame only once it is closed. ``make
model`` covers about 13 million states in under two minutes, and it also runs
five rejected alternatives of the design and requires each to be caught.

The model leaves out beats (a record stands for a beat, so half beats and
strobes are not modelled), read and write errors, line reports and the line
map, bypass frames (``geom_change`` stands in), changes of width and height
(a change of base stands in), sequence numbers that wrap onto each other,
reset, buffer RAM port sharing, and liveness beyond deadlock.

Unit ports
~~~~~~~~~~

``egb_fetch`` has the parameters ``FETCH_OUTSTANDING`` (default 8) and
``MAX_WIDTH`` (default 3840). Its buffer holds ``MAX_WIDTH/2`` records,
rounded up to a power of two beats (2,048 records, 64 KB, at the default).
Each buffer word holds one beat, so a single RAM read fills two records into
a four-entry output register. With the engine taking a record every clock,
a 40-clock read latency and no ready deassertion, the fetch delivered 5,760
records of a 3840x3 frame in 5,760 clocks, twice the rate the engine needs.

.. list-table::
   :header-rows: 1
   :widths: 30 10 20 40

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - logic
     - clock, active-low asynchronous reset
   * - ``m_axi_model_ar*``
     - out/in
     - as ``egb_top``
     - read address channel (``arvalid``, ``arready``, ``arid``, ``araddr``,
       ``arlen``, ``arsize``, ``arburst``, ``arlock``, ``arcache``,
       ``arprot``, ``arqos``)
   * - ``m_axi_model_r*``
     - in/out
     - as ``egb_top``
     - read data channel (``rvalid``, ``rready``, ``rid``, ``rdata``,
       ``rresp``, ``rlast``)
   * - ``fc_fetch_start``
     - in
     - logic
     - start of a model frame (pulse)
   * - ``fc_fetch_snap``
     - in
     - ``egb_snap_t``
     - snapshot of that frame from a frame controller flop, valid with the
       start
   * - ``fc_fetch_prev_cut``
     - in
     - logic
     - the previous frame was cut, valid with the start
   * - ``eng_fetch_cut``
     - in
     - logic
     - the engine issued a cut marker (pulse)
   * - ``fetch_eng_valid``, ``fetch_eng_ready``
     - out, in
     - logic
     - record handshake
   * - ``fetch_eng_rec``
     - out
     - ``egb_fetch_rec_t``
     - record with its read error flag
   * - ``wb_fetch_fence``
     - in
     - ``egb_fence_t``
     - line fence
   * - ``fetch_fc_idle``
     - out
     - logic
     - no start held, no frame reading, no burst outstanding and no record
       buffered

``egb_writeback`` has the parameter ``WB_CREDITS`` (64). Its buffer holds
128 records in 64 beats, and its burst queue holds 64 bursts. The engine must
be built with the same ``WB_CREDITS``, which must not exceed either number.

Every credit that the engine holds, or that it has spent on a record or cut
marker not yet taken, reserves one whole beat of the buffer and one entry of
the burst queue, because any record can end a frame on a half beat and any
record or cut marker can close a burst. The writeback counts the beats taken
by records (an even record takes its beat, an odd record shares it) and the
bursts queued or forming, and returns a credit, at most one per clock, while
the beats taken plus the credits out stay below 64 and the bursts plus the
credits out stay below the queue depth. An odd record and a cut marker
therefore free their reservation as soon as they are taken, and an even
record's beat is freed when the beat is read toward W. Neither the buffer nor
the burst queue can overflow for any record stream that keeps to the credits,
whatever the number of frames, so the writeback relies on no limit of frames
sharing its buffer.

.. list-table::
   :header-rows: 1
   :widths: 30 10 20 40

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - logic
     - clock, active-low asynchronous reset
   * - ``eng_wb_valid``
     - in
     - logic
     - record or cut marker valid, no ready
   * - ``eng_wb_rec``
     - in
     - ``egb_wb_rec_t``
     - record or cut marker
   * - ``wb_eng_credit``
     - out
     - logic
     - one buffer place freed (pulse), ``WB_CREDITS`` after reset
   * - ``eng_snap``
     - in
     - ``egb_snap_t [1:0]``
     - engine snapshots by frame parity
   * - ``m_axi_model_aw*``
     - out/in
     - as ``egb_top``
     - write address channel
   * - ``m_axi_model_w*``
     - out/in
     - as ``egb_top``
     - write data channel (``wvalid``, ``wready``, ``wdata``, ``wstrb``,
       ``wlast``)
   * - ``m_axi_model_b*``
     - in/out
     - as ``egb_top``
     - write response channel (``bvalid``, ``bready``, ``bid``, ``bresp``)
   * - ``wb_fetch_fence``
     - out
     - ``egb_fence_t``
     - line fence
   * - ``wb_fc_line_valid``
     - out
     - logic
     - line report valid (pulse)
   * - ``wb_fc_line``
     - out
     - ``egb_line_done_t``
     - line, frame ``seq`` and error flag
   * - ``wb_fc_closed``
     - out
     - logic
     - the fence frame closed (pulse)
   * - ``wb_regs_write_error``
     - out
     - logic
     - a B response returned SLVERR or DECERR (pulse, in the clock after
       the response)

Mask and statistics traffic
---------------------------

The statistics unit (``egb_stats``) takes the final mask of every model frame
from the mask chain, one class per pixel in raster order, and writes three
results: the mask image and the tile table to DRAM over the ``m_axi_mask``
port, and the zone foreground counts to the register file (see `Registers`_,
zone statistics). Its mask writer (``egb_mask_writer``) uses the write
channels only. Bypass frames do not reach the unit, so they write nothing and
leave the zone counts alone.

Every write of a frame goes to the bank of the frame's parity, which is bit 0
of its ``seq``. Even frames use ``mask_base0`` and ``tile_base0``, odd frames
``mask_base1`` and ``tile_base1``. Bypass frames take a ``seq`` as well, so
two model frames in a row can have the same parity. The bases and
``mask_stride`` of a frame are those of the configuration committed at its
start.

Mask image
~~~~~~~~~~

Each pixel is stored as the 2-bit code of its final class (see `Post-engine
chain`_, mask classes), padding pixels included. Line ``y`` of a frame starts
at ``mask_base + y * mask_stride`` (modulo 2^40) and takes ``ceil(W/64)``
16-byte words. Word ``k`` of the line, at
byte offset ``16*k``, holds pixels ``64*k`` to ``64*k + 63``. Pixel ``x`` has
bits ``2*(x mod 64) + 1`` and ``2*(x mod 64)`` of its word, the word being
stored little-endian, so byte ``b`` of a line holds pixels ``4*b`` to
``4*b + 3`` with the lowest pixel in bits 1:0. The bits of positions at or
beyond ``W`` in the last word of a line are written as zero, and ``wstrb`` is
all ones on every beat.

``mask_stride`` must be at least ``16 * ceil(W/64)`` bytes (960 for a width
of 3840, its reset value). With a smaller stride lines overlap, and the
overlapping bytes are not specified. The bytes of a line's stride beyond its
last word are not written.

Tile table
~~~~~~~~~~

The frame is cut into tiles of 64 by 64 pixels, tile ``(r, c)`` covering
lines ``64*r`` to ``64*r + 63`` and pixels ``64*c`` to ``64*c + 63``. Tiles
at the right and bottom edges hold only the pixels of the frame. Each tile
has a 16-bit count of its pixels of class 1 (foreground), padding pixels
included, at most 4,096.

The table of a frame has ``ceil(H/64)`` rows of 128 bytes. Row ``r`` starts
at ``tile_base + 128 * r`` (modulo 2^40), and entry ``c`` of the row, the
count of tile ``(r, c)``, is the little-endian 16-bit value at byte offset
``2*c``. The row is always written whole: entries ``c >= ceil(W/64)`` are
written as zero. A table takes at most 34 rows, 4,352 bytes.

Row ``r`` is written after the last pixel of line ``min(64*r + 63, H-1)``,
behind the mask words of that line.

Bursts
~~~~~~

The port uses the bus attributes of the model port (one ID of value 0,
``awcache`` 4'b0011, ``awprot``, ``awqos`` and ``awlock`` 0, INCR bursts)
with ``awsize`` 4 (16 bytes). Mask lines and tile rows are written in bursts
in address order. A burst ends after 16 beats, before a beat that starts a
4 KB page, or at the end of a line or a tile row, so no burst crosses a
4 KB boundary or holds data of two lines. The bases and the stride are
multiples of 16, so every beat is a whole aligned word.

The writer holds 32 words that W has not taken, and drives AW for a burst
only once every beat of the burst is held. W beats of a burst follow the
acceptance of its AW, and up to 32 bursts are outstanding (AW driven, B not
yet received). ``bready`` rises one clock after the release of reset reaches
the logic and then stays high.

A stalled port (AW, W or B) is absorbed until the 32 words are full, which
takes at least 32 words of pixels, 2,048 pixels at a width that is a multiple
of 64 and fewer at other widths, because the last word of every line is
partial. After that the unit lowers its ready toward the morphology, the
chain stops the engine, and the frame controller's input FIFO takes the
input until it overflows, when beats are dropped and counted as OVERFLOW.
Between the engine and the two outputs no pixel is lost, duplicated or
reordered.

While the port takes every beat at once, the unit takes one beat per clock,
except that the first pixel of every tile row waits one clock, and the first
beat of a frame waits up to 9 clocks after the last beat of the previous frame
while that frame's last tile row and its end are queued.

The unit's input stage is a two-entry skid buffer, so ``stats_morph_ready``
is high exactly while the buffer has a free entry and comes from its count
flops. A beat is counted at the buffer's head from the clock after it was
taken. Each of the waits above holds the port for as many clocks, one beat
later.

Write errors
~~~~~~~~~~~~

A B response of SLVERR or DECERR raises MASK_ERROR once per burst. The data
of the burst is not written again and nothing else changes, so the frame
completes and is reported done at its usual time.

Frames, cuts and changes
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Case
     - Effect
   * - complete frame
     - every line and every tile row is written, and the zone counts and
       ZONE_FRAME reach the readable bank at the frame's last pixel
   * - cut frame
     - every complete line is written. When the last pixel that the unit
       received is pixel ``x`` of a line that it had not finished, that
       line's words 0 to ``floor(x/64)`` are written, with pixels ``x+1``
       onward of the last word as zero, and its later words are not written.
       A tile row that holds any received pixel and was not yet written is
       written with the counts of the received pixels, after the words of the
       unfinished line. Rows after it are not written. A cut frame of which
       the unit received no pixel writes
       nothing. The zone counts of a cut frame are discarded, so the readable
       bank and ZONE_FRAME keep the last complete frame
   * - size change
     - a frame writes the lines and tile rows of its own ``W`` and ``H``.
       Lines and rows of an earlier, larger frame beyond them keep their
       contents
   * - zone change
     - the counts of a frame use the zone registers committed at its start
   * - base or stride change
     - takes effect with the frame that committed it. The writes of earlier
       frames keep their own bases
   * - bypass frame
     - nothing is written and the zone bank is left alone. Its FRAME_DONE
       still waits for every earlier frame's
   * - reset
     - writes outstanding at reset are abandoned, as on the model port, and
       the zone bank and ZONE_FRAME return to zero

The morphology hands the unit the pixels of a cut frame that it produced
before the cut, followed by one cut beat, also when it produced no pixel of
the frame.

Frame completion
~~~~~~~~~~~~~~~~

The unit counts a frame as written when every burst of its mask lines and
tile rows has its B response, errors included. It joins this with the
writeback's closure of the same model frame and passes the joined pulse to
the frame controller, so FRAME_DONE of a model frame waits for both. The
zone counts of a complete frame are readable before its FRAME_DONE.

Ownership and ordering
~~~~~~~~~~~~~~~~~~~~~~

The writes of a frame go to the bank of its parity, so software owns the mask
image and tile table of frame ``n`` from FRAME_DONE of frame ``n`` until the
start of the next model frame of the same parity (FRAME_START), whose first
write cannot come earlier. Reads of the other bank meet no write of the
block.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - a tile row or mask line of frame ``n`` written while software reads
       the table or image of frame ``n-1``
     - no interaction: the two frames use different banks when they have
       different parity. When a bypass frame makes them share a parity,
       software must finish reading before that frame's FRAME_START
   * - a commit, or a base change, while the last tile row of a frame is
       still in flight
     - the row keeps the base and address of its own frame, and FRAME_DONE
       of that frame waits for its B response
   * - pixels of frame ``n+1`` while writes of frame ``n`` are outstanding
     - the writes of frame ``n+1`` are issued behind those of frame ``n``,
       and one ID keeps every B response in issue order
   * - two lines that overlap through a small stride
     - not specified, see `Mask image`_

Unit ports
~~~~~~~~~~

``egb_stats`` has the parameter ``MAX_WIDTH`` (default 3840, at most 4,096
so a tile row fits 128 bytes).

.. list-table::
   :header-rows: 1
   :widths: 30 10 20 40

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - logic
     - clock, active-low asynchronous reset
   * - ``morph_stats_valid``, ``stats_morph_ready``
     - in, out
     - logic
     - mask beat handshake
   * - ``morph_stats_pix``
     - in
     - ``egb_mask_pix_t``
     - one pixel with its class, or a cut marker
   * - ``eng_snap``
     - in
     - ``egb_snap_t [1:0]``
     - engine snapshots by frame parity, read at a beat with ``sof``
   * - ``stats_gate_start``
     - out
     - logic
     - the first beat of a frame (``sof``, or the cut beat of a frame with
       no pixel) was taken (pulse)
   * - ``m_axi_mask_aw*``, ``m_axi_mask_w*``, ``m_axi_mask_b*``
     - out/in
     - as ``egb_top``
     - write channels of the mask port
   * - ``stats_regs_zone_valid``
     - out
     - logic
     - the zone counts of a complete frame (pulse)
   * - ``stats_regs_zone_count``
     - out
     - 16 x 32
     - counts, valid with the pulse
   * - ``stats_regs_zone_frame``
     - out
     - 32
     - frame number, valid with the pulse
   * - ``stats_regs_mask_error``
     - out
     - logic
     - a B response returned SLVERR or DECERR (pulse)
   * - ``wb_stats_closed``
     - in
     - logic
     - the writeback closed a model frame (pulse)
   * - ``stats_fc_closed``
     - out
     - logic
     - a model frame closed at the writeback and written here (pulse)

The chain entry that feeds the shadow classifier, and the hold of a frame's
first pixel that keeps the snapshot slots from being rewritten too early,
are described under Post-engine chain, Chain entry and forks.
