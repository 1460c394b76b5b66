Eggplant-BGS interface specification
====================================

Eggplant-BGS is a per-pixel background subtractor and temporal denoiser. It
takes a 10-bit YCbCr 4:2:2 stream at one pixel per clock, keeps a mixture of
three Gaussian components per pixel in DRAM, and returns the stream together
with a foreground decision per pixel. This document specifies what is seen at
the ports and registers. It is the reference for the transaction model and for
every test.

The block runs on one clock at up to 360 MHz. Frame sizes from 64x32 to
3840x2160 are supported, with an even width.

Ports
-----

All ports are synchronous to ``clk``. AXI4 and AXI4-Stream signals follow the
AMBA AXI4 and AXI4-Stream protocol specifications, and APB signals the AMBA
APB4 specification.

.. list-table:: Clock, reset and interrupt
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low, released inside the block through a
       two-stage synchronizer
   * - ``irq``
     - out
     - 1
     - level interrupt, high while any enabled interrupt status bit is set

.. list-table:: Video input (AXI4-Stream subordinate)
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_axis_video_tvalid``
     - in
     - 1
     - beat valid
   * - ``s_axis_video_tready``
     - out
     - 1
     - high whenever the block is out of reset
   * - ``s_axis_video_tdata``
     - in
     - 24
     - Y in bits 9:0, C in bits 19:10 (Cb on even pixels, Cr on odd), bits
       23:20 ignored
   * - ``s_axis_video_tuser``
     - in
     - 1
     - start of frame, on the first pixel of a frame
   * - ``s_axis_video_tlast``
     - in
     - 1
     - end of line, on the last pixel of each line

.. list-table:: Short exposure input (AXI4-Stream subordinate)
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_axis_short_tvalid``
     - in
     - 1
     - beat valid
   * - ``s_axis_short_tready``
     - out
     - 1
     - high whenever the block is out of reset
   * - ``s_axis_short_tdata``, ``s_axis_short_tuser``, ``s_axis_short_tlast``
     - in
     - 24, 1, 1
     - as on ``s_axis_video``

``s_axis_video`` carries the long exposure, or the only stream with HDR off,
and ``s_axis_short`` the short exposure of a staggered-HDR sensor (see
`Staggered HDR merge`_). A system without HDR ties
``s_axis_short_tvalid`` low.

.. list-table:: Video output (AXI4-Stream manager)
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_axis_video_tvalid``
     - out
     - 1
     - beat valid
   * - ``m_axis_video_tready``
     - in
     - 1
     - back-pressure, honoured on every beat
   * - ``m_axis_video_tdata``
     - out
     - 24
     - same layout as the input, bits 23:20 zero
   * - ``m_axis_video_tuser``
     - out
     - 1
     - start of frame
   * - ``m_axis_video_tlast``
     - out
     - 1
     - end of line

.. list-table:: Model port (AXI4 manager, 512-bit data, 40-bit address)
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_axi_model_awid``, ``m_axi_model_arid``
     - out
     - 4
     - constant 0, so responses return in order
   * - ``m_axi_model_awaddr``, ``m_axi_model_araddr``
     - out
     - 40
     - byte address, 64-byte aligned
   * - ``m_axi_model_awlen``, ``m_axi_model_arlen``
     - out
     - 8
     - beats minus one, at most 15
   * - ``m_axi_model_awsize``, ``m_axi_model_arsize``
     - out
     - 3
     - 6 (64 bytes)
   * - ``m_axi_model_awburst``, ``m_axi_model_arburst``
     - out
     - 2
     - INCR
   * - ``m_axi_model_awlock``, ``m_axi_model_arlock``
     - out
     - 1
     - 0
   * - ``m_axi_model_awcache``, ``m_axi_model_arcache``
     - out
     - 4
     - see `Model memory traffic`_
   * - ``m_axi_model_awprot``, ``m_axi_model_arprot``
     - out
     - 3
     - see `Model memory traffic`_
   * - ``m_axi_model_awqos``, ``m_axi_model_arqos``
     - out
     - 4
     - see `Model memory traffic`_
   * - ``m_axi_model_awvalid``, ``m_axi_model_awready``
     - out, in
     - 1
     - write address handshake
   * - ``m_axi_model_wdata``
     - out
     - 512
     - two records per beat, the lower address in bits 255:0
   * - ``m_axi_model_wstrb``
     - out
     - 64
     - all ones, or the low 32 bytes on a final half beat
   * - ``m_axi_model_wlast``, ``m_axi_model_wvalid``, ``m_axi_model_wready``
     - out, out, in
     - 1
     - write data handshake
   * - ``m_axi_model_bid``, ``m_axi_model_bresp``
     - in
     - 4, 2
     - write response
   * - ``m_axi_model_bvalid``, ``m_axi_model_bready``
     - in, out
     - 1
     - write response handshake
   * - ``m_axi_model_arvalid``, ``m_axi_model_arready``
     - out, in
     - 1
     - read address handshake
   * - ``m_axi_model_rid``, ``m_axi_model_rdata``, ``m_axi_model_rresp``
     - in
     - 4, 512, 2
     - read data and response
   * - ``m_axi_model_rlast``, ``m_axi_model_rvalid``, ``m_axi_model_rready``
     - in, in, out
     - 1
     - read data handshake

.. list-table:: Mask and statistics port (AXI4 manager, write channels only, 128-bit data, 40-bit address)
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_axi_mask_aw*``
     - out/in
     - as the model port
     - write address channel, ``awsize`` 4 (16 bytes)
   * - ``m_axi_mask_wdata``, ``m_axi_mask_wstrb``
     - out
     - 128, 16
     - write data
   * - ``m_axi_mask_wlast``, ``m_axi_mask_wvalid``, ``m_axi_mask_wready``
     - out, out, in
     - 1
     - write data handshake
   * - ``m_axi_mask_bid``, ``m_axi_mask_bresp``, ``m_axi_mask_bvalid``,
       ``m_axi_mask_bready``
     - in, in, in, out
     - 4, 2, 1, 1
     - write response

The port carries the mask image and the tile table, as described in
`Mask and statistics traffic`_.

.. list-table:: Register port (APB4 subordinate)
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - transfer control
   * - ``apb_paddr``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``apb_pwdata``, ``apb_pstrb``
     - in
     - 32, 4
     - write data and byte strobes
   * - ``apb_pprot``
     - in
     - 3
     - ignored
   * - ``apb_prdata``
     - out
     - 32
     - read data
   * - ``apb_pready``, ``apb_pslverr``
     - out
     - 1
     - transfer done and error

Parameters
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``MAX_WIDTH``
     - 3840
     - widest frame, sizes the line buffers
   * - ``FETCH_OUTSTANDING``
     - 8
     - model read bursts in flight
   * - ``HDR_LINES``
     - 16
     - long line slots of the HDR merge, so a stagger of up to 15 lines

Reset
-----

``rst_n`` resets the whole block. Its assertion takes effect at once and its
release reaches the logic two clock edges later. While reset is asserted, and
until its release has reached the logic, no port accepts a transfer:
``s_axis_video_tready``, ``s_axis_short_tready``, ``apb_pready`` and every
AXI valid and ready output are low. Reset drops every frame in flight,
clears the register file to its reset values, sets every bit of the line
initialization map, and returns every DMA to idle. Transactions that were
outstanding on the AXI ports when reset was asserted are abandoned, so the
system must reset the interconnect with the block. The first frame after
reset initializes every record it touches. An access on any port in the first
cycle after the release is handled normally.

.. include:: interface/video.rst

.. include:: interface/hdr.rst

.. include:: interface/processing.rst

.. include:: interface/tracker.rst

.. include:: interface/memory.rst

.. include:: interface/registers.rst

Post-engine chain
-----------------

.. include:: interface/chain.rst

Where requests meet
-------------------

Each rule is stated in the section of its resource. This table collects them.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - APB write in the cycle of a commit
     - `Registers`_, commit and ordering
   * - APB write between the HDR commit and the frame controller's commit
       of one frame
     - `Staggered HDR merge`_, merge settings
   * - long start of frame in the clock of a short start of frame
     - `Staggered HDR merge`_, frames and modes
   * - long line claiming a slot while its short line is read
     - `Staggered HDR merge`_, line store
   * - passed-through long frame against an open merged frame
     - `Staggered HDR merge`_, frames and modes
   * - W1C clear in the cycle its cause sets
     - `Registers`_, commit and ordering
   * - counter read as it increments
     - `Registers`_, commit and ordering
   * - two frames done in the same or neighbouring cycles
     - `Video streams and frames`_, frame done, and `Registers`_, events
   * - write error of a frame's last burst against its FRAME_DONE
     - `Model memory traffic`_, write errors
   * - zone count bank swap against an APB read
     - `Registers`_, commit and ordering
   * - zone reset pending across a cut frame
     - `Video streams and frames`_
   * - late write response of a cut frame against a model invalidation
     - `Video streams and frames`_, line initialization map
   * - fence release as a new frame starts
     - `Model memory traffic`_
   * - start of frame while the previous frame's writes are outstanding
     - `Model memory traffic`_
   * - mask or tile write of a frame against a software read of the other
       bank
     - `Mask and statistics traffic`_, ownership and ordering
   * - commit while the last tile row of a frame is in flight
     - `Mask and statistics traffic`_, ownership and ordering
   * - pixels of the next frame while mask writes are outstanding
     - `Mask and statistics traffic`_, ownership and ordering
   * - stalled mask port against the video stream
     - `Mask and statistics traffic`_, bursts
