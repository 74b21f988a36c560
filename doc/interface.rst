.. =============================================================================
.. interface.rst : ports, registers and behaviour at the boundary
.. =============================================================================

###############################
Schorl-FBC Interface Datasheet
###############################

Schorl-FBC compresses a raster RGB stream into fixed-size slices in frame
memory and decodes them back to a raster stream. Both directions run on one
clock and move four pixels per clock. The slice format is defined in the
slice format specification. This datasheet gives what is seen at the ports
and in the registers of release 1.0, which reads 0x0100 in the version field
of ``BUILD``.

1 Ports
=======

1.1 Clock, reset and interrupt
------------------------------

The block has one clock domain. All inputs are sampled and all outputs
change on the rising edge of ``clk``.

==========  =====  =====  ===============================================
Port        Dir    Width  Description
==========  =====  =====  ===============================================
clk         in     1      clock, 80 MHz target
rst_n       in     1      synchronous reset, active low
irq         out    1      interrupt, level, active high (section 4.4)
==========  =====  =====  ===============================================

1.2 Pixel input (AXI4-Stream slave)
-----------------------------------

The input stream carries four pixels per beat, the leftmost pixel in the low
bits. There is no TLAST.

==============  =====  =====  ===========================================
Port            Dir    Width  Description
==============  =====  =====  ===========================================
s_axis_tdata    in     120    pixel ``p`` (0..3) in bits ``30p+29 : 30p``
s_axis_tuser    in     2      bit 0 start of frame (SOF), bit 1 end of line
                              (EOL)
s_axis_tvalid   in     1      beat valid
s_axis_tready   out    1      beat accepted when high with valid
==============  =====  =====  ===========================================

Each pixel holds R in bits 9:0, G in bits 19:10 and B in bits 29:20. In
8-bit mode each sample sits in the low 8 bits of its field and the two upper
bits are ignored. SOF marks the first beat of a frame and EOL the last beat
of each line.

1.3 Pixel output (AXI4-Stream master)
-------------------------------------

The output uses the packing of the input. In 8-bit mode the two upper bits of
every field are zero.

==============  =====  =====  ===========================================
Port            Dir    Width  Description
==============  =====  =====  ===========================================
m_axis_tdata    out    120    four pixels
m_axis_tuser    out    2      bit 0 SOF, bit 1 EOL
m_axis_tvalid   out    1      beat valid
m_axis_tready   in     1      beat taken when high with valid
==============  =====  =====  ===========================================

1.4 Frame memory (AXI4 master)
------------------------------

The frame memory port is a 128-bit AXI4 master without the optional cache,
protection, lock, QoS, region and user signals.

================  =====  =====  =========================================
Port              Dir    Width  Description
================  =====  =====  =========================================
m_axi_awid        out    4      always 0
m_axi_awaddr      out    32     burst address, 16-byte aligned
m_axi_awlen       out    8      beats minus one, 0 to 15
m_axi_awsize      out    3      always 4 (16 bytes)
m_axi_awburst     out    2      always 1 (INCR)
m_axi_awvalid     out    1
m_axi_awready     in     1
m_axi_wdata       out    128    byte ``j`` in bits ``8j+7 : 8j``
m_axi_wstrb       out    16     byte enables
m_axi_wlast       out    1
m_axi_wvalid      out    1
m_axi_wready      in     1
m_axi_bid         in     4      ignored
m_axi_bresp       in     2      OKAY, SLVERR or DECERR
m_axi_bvalid      in     1
m_axi_bready      out    1
m_axi_arid        out    4      always 1
m_axi_araddr      out    32     burst address, 16-byte aligned
m_axi_arlen       out    8      beats minus one, 0 to 15
m_axi_arsize      out    3      always 4
m_axi_arburst     out    2      always 1 (INCR)
m_axi_arvalid     out    1
m_axi_arready     in     1
m_axi_rid         in     4      ignored
m_axi_rdata       in     128
m_axi_rresp       in     2
m_axi_rlast       in     1
m_axi_rvalid      in     1
m_axi_rready      out    1
================  =====  =====  =========================================

1.5 Configuration (APB4 slave)
------------------------------

The APB4 port has a 12-bit byte address. Registers are 32 bits wide and word
aligned. Every access completes with no wait state once the block is out of
reset.

==============  =====  =====  ===========================================
Port            Dir    Width  Description
==============  =====  =====  ===========================================
paddr           in     12     byte address, bits 1:0 ignored
psel            in     1
penable         in     1
pwrite          in     1
pwdata          in     32
pstrb           in     4      byte enables of a write
pprot           in     3      ignored
pready          out    1      low during reset, high otherwise
prdata          out    32     zero for a write or an unmapped address
pslverr         out    1      high for an unmapped address
==============  =====  =====  ===========================================

2 Frame Memory Usage
====================

2.1 Transactions
----------------

Writes use ID 0 and reads ID 1. Every burst is INCR with 16-byte beats, 1 to
16 beats long, starts on a 16-byte boundary and never crosses a 4 KB
boundary. At most 8 write bursts are outstanding (address accepted, response
not yet received), and at most 8 read bursts (address accepted, last beat not
yet received). Write data follows the order of the write addresses, and no
beat of a burst is sent before its address has been accepted. The memory may
return write responses and read data at any time after the request, in
order per ID.

2.2 Slice layout
----------------

Slice ``s`` occupies ``SLICE_BYTES`` bytes at ``FM_BASE + s * SLICE_BYTES``
(slice format specification, section 2). A frame writes every byte of every
slice region it updates, the pad bytes included, with byte strobes low only
for bytes that another burst of the same frame writes. Addresses wrap at
``2^32``. The decoder reads only bytes of slice regions below the budget.

2.3 Error responses
-------------------

A write response or read beat with SLVERR or DECERR sets the sticky bit
``AXI_WR_ERR`` or ``AXI_RD_ERR`` and increments the matching counter in
``AXI_ERRORS``. Traffic continues. Read data with an error response is used
as it arrives, so the affected slice decodes to wrong but in-range pixels.

3 Operation
===========

3.1 Encoding
------------

With ``ENC_EN`` set, the encoder waits for a beat with SOF, copies every
register that steers it into shadow registers on that beat, and takes one
frame of ``FRAME_W`` by ``FRAME_H`` pixels (or the window, section 3.4). It
writes every slice of the frame to frame memory. The frame completes at most
7 clocks after its last write response. Its completion sets ``ENC_DONE`` and,
for a full frame, updates the committed set (section 4.2) in one clock.
Clearing ``ENC_EN`` lets a running frame complete and stops the encoder
accepting the next SOF. While the encoder is disabled and no frame is
running, ``s_axis_tready`` is low.

The encoder sustains four pixels per clock when the frame memory accepts its
writes. It takes the next SOF only once the previous frame has completed, and
otherwise backpressures the input only while its buffers are full or while
the ordering rules of section 3.5 hold it.

3.2 Framing errors
------------------

Framing errors are repaired so that frame memory always holds a complete and
decodable frame. Each repair sets its sticky bit, as listed in the following
table.

=================================  ======================================  ============
Case                               Repair                                  Status bit
=================================  ======================================  ============
Beat outside a frame               dropped, whether before the first SOF   IN_DROP
                                   or after the EOL that ends a frame's
                                   last line
EOL before the line is complete    rest of the line repeats the last       LINE_SHORT
                                   pixel of the EOL beat
Line longer than configured        beats after the line's last beat are    LINE_LONG
                                   dropped up to and including EOL, on a
                                   frame's last line too
SOF before the frame is complete   the frame is completed with black       SOF_EARLY
                                   pixels, then a new frame starts on the
                                   SOF beat
=================================  ======================================  ============

A beat that carries SOF and EOL together starts a frame and ends its first
line. The repair of a mid-frame SOF takes one clock per remaining beat of the
frame, during which no input is accepted, and the SOF is taken once that
frame has completed.

3.3 Decoding
------------

With ``DEC_EN`` set, the decoder decodes whole frames back to back with the
committed format set (section 4.2), taken at each frame start. Every frame
leaves on ``m_axis`` in raster order, SOF on its first beat and EOL on the
last beat of each line, paced by ``m_axis_tready``. The frame completes with
its last beat, which raises ``DEC_DONE``. Clearing ``DEC_EN`` lets a running
frame complete. The first beat of a frame leaves once its first block row
has been decoded, so the output runs at one beat per clock from the first
beat while frame memory returns read data within 40 clocks of its address.
Read bursts that a frame issued ahead of its parser can still return data
after its last beat, and the next frame starts once they have ended.
The decoder completes every frame whatever the slice data, and
corrupted data can stall its output (slice format specification, section
5.3).

3.4 Partial update
------------------

With ``PARTIAL`` set, the encoder takes a frame that covers the window of
whole slices given by ``WIN_COL`` and ``WIN_ROW`` (first and last slice
column and row, inclusive). The input frame is as wide as the window's
slices together and ``(last row - first row + 1) * SLICE_H`` lines high, and
the encoder writes only the window's slices. A partial update is compared
with the committed set at its SOF, after any full frame before it has
completed and committed. It is refused when its format set differs from the
committed one (``PARTIAL_REFUSED``) or its configuration is illegal
(``CFG_REFUSED`` alone, whatever its format set), and its input is dropped up
to the next SOF without ``IN_DROP``. A partial update does not commit.

3.5 Ordering of encoder writes and decoder reads
------------------------------------------------

Encoder writes and decoder reads are ordered per slice row, so every decoded
frame shows each slice row (and so each slice) either wholly as before or
wholly as after an encoded frame.

* The encoder starts a slice row with its first write to any slice of that
  row and completes it when every write of the row has been acknowledged.
  The decoder enters a slice row with its first read of that row and leaves it
  when the row's last read data has arrived. The decoder may be in two slice
  rows at once while it reads ahead.
* The encoder does not start a slice row while the decoder is in it. The
  decoded frame then shows the old row.
* The decoder does not enter a slice row that the encoder has started and not
  completed. The decoded frame then shows the new row.

The encoder waiting only backpressures its input. The decoder waiting sets
``DEC_WAIT``, because its output may stall. A read of a slice row that no
running frame writes is never held. A slice outside a partial-update window
shares its row with slices inside it, so its reads wait while the encoder has
that row open.

A frame whose format set differs from the committed set would make the
decoder read new slices with the old set. A full frame with a legal
configuration and such a format set is a format change. Its SOF is held while
a decoder frame runs (``DEC_BUSY``), and once it has been taken no decoder
frame starts until the frame has completed and been committed. ``FMT_HOLD``
in ``STATUS`` shows the hold.

3.6 Configuration errors
------------------------

At every SOF the encoder checks its shadow registers. An illegal
configuration refuses the frame: its input is dropped up to the next SOF
without ``IN_DROP`` and ``CFG_REFUSED`` is set. A configuration is legal when
all of the following hold.

* ``FRAME_W`` is a multiple of 8 from 64 to 1,920, and ``FRAME_H`` is even,
  from 2 to 2,160 and a multiple of ``SLICE_H``.
* ``SLICE_W`` is a multiple of 8 from 64 to 1,920 and at most ``FRAME_W``,
  and ``SLICE_H`` is even and at least the smallest height for its width and
  rate (slice format specification, section 6.1). A slice wider than the
  frame is refused because its zero fill would exceed what the write path
  can send.
* Depth and rate are one of 8-bit at 6 or 8 bpp and 10-bit at 10 bpp, and
  10-bit is present in the build.
* ``QP_INIT`` is at most ``QP_MAX``.
* With ``PARTIAL``, the window lies inside the frame's slices and its first
  column and row are not above its last.

``STATUS.CFG_OK`` shows whether the registers as they stand are legal. The
check runs again after a write to ``FRAME_SIZE``, ``SLICE_SIZE``, ``FORMAT``,
``WIN_COL`` or ``WIN_ROW`` or a change of ``PARTIAL``, and takes 8 clocks,
during which ``CFG_OK`` reads 0, no SOF is taken and a ``COMMIT`` waits. ``COMMIT`` with
an illegal configuration is ignored and sets ``CFG_REFUSED``.

3.7 Reset
---------

``rst_n`` low for one clock resets the whole block, because it has one
clock domain. While it is low every valid and ready output is low
(``s_axis_tready``, ``m_axis_tvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``,
``m_axi_bready``, ``m_axi_arvalid``, ``m_axi_rready``, ``pready``) and
``irq`` is low, so no port accepts or offers a transfer. On the first clock
after reset every register holds its reset value, the encoder and decoder
are idle, an APB access completes, and the committed format set equals the
reset values of the format registers. Frame memory is not touched by reset.
An AXI transaction cut by reset is abandoned, so the memory side must be
reset with the block.

3.8 Builds
----------

Two parameters of ``sch_top`` remove features. The three shipped builds are
listed in the following table.

==========  ==============  ==========  =========================================
Build       SCH_HAS_10BIT   SCH_HAS_BP  Difference
==========  ==============  ==========  =========================================
default     1               1           every feature
no10        0               1           8-bit samples only, 10-bit refused
nobp        1               0           no block prediction in the encoder
==========  ==============  ==========  =========================================

A decoder without block prediction that meets a block-prediction block
parses it, reconstructs it as the component midpoints and sets
``BP_UNSUPPORTED``.

4 Registers
===========

4.1 Register map
----------------

Access types are RO (read only), RW (read and write), W1C (write one to
clear), WC (a write clears the bytes that ``pstrb`` enables) and W1P (write
one pulses, reads zero). Bits that the map does not list read as zero and
ignore writes. Writes honour ``pstrb``. The registers are listed in the
following table.

=======  ==============  ======  ===========  ==========================================
Offset   Name            Access  Reset        Fields
=======  ==============  ======  ===========  ==========================================
0x000    ID              RO      0x53434642   block identifier
0x004    BUILD           RO      build        [0] HAS_10BIT, [1] HAS_BP,
                                              [15:8] slices per row limit (30),
                                              [31:16] version, major and minor (0x0100)
0x008    CTRL            RW      0x0          [0] ENC_EN, [1] DEC_EN, [2] PARTIAL,
                                              [3] COMMIT (W1P)
0x00C    STATUS          RO      0x4          [0] ENC_BUSY, [1] DEC_BUSY, [2] CFG_OK,
                                              [3] FMT_HOLD
0x010    FRAME_SIZE      RW      0x04380780   [11:0] FRAME_W, [27:16] FRAME_H
0x014    SLICE_SIZE      RW      0x006C01E0   [11:0] SLICE_W, [27:16] SLICE_H
0x018    FORMAT          RW      0x00000480   [0] DEPTH10, [7:4] BPP, [12:8] QP_INIT
0x01C    FM_BASE         RW      0x0          [31:4] base address, [3:0] read zero
0x020    WIN_COL         RW      0x0          [4:0] first column, [20:16] last column
0x024    WIN_ROW         RW      0x0          [10:0] first row, [26:16] last row
0x028    IRQ_STATUS      W1C     0x0          sticky events (section 4.4)
0x02C    IRQ_ENABLE      RW      0x0          one enable per event
0x030    ENC_FRAMES      RO      0x0          frames completed by the encoder, wraps
0x034    DEC_FRAMES      RO      0x0          frames completed by the decoder, wraps
0x038    AXI_ERRORS      WC      0x0          [15:0] write errors, [31:16] read
                                              errors, each saturating
0x040    QP_TABLE[i]     RW      table        entry ``i`` = 0..15 at 0x040 + 4i:
                                              [15:0] TH_i (signed), [20:16] QP_i
0x080    LAMBDA[q]       RW      table        entry ``q`` = 0..19 at 0x080 + 4q:
                                              [23:0] lambda for QP ``q``
=======  ==============  ======  ===========  ==========================================

The reset configuration is a legal one: 1920 by 1080 pixels, 480 by 108
slices, 8-bit at 8 bpp and ``QP_INIT`` 4. The reset tables are
``TH_i = 1200 i - 12000`` and ``QP_i = max(0, i - 3)`` for the QP table, and
``lambda(q) = 5 * 2^q`` for the lambda table.

4.2 Format set, shadows and commit
----------------------------------

``FRAME_SIZE``, ``SLICE_SIZE``, ``FORMAT``, ``FM_BASE`` and ``QP_TABLE`` form
the format set, which decides how slices are parsed. ``LAMBDA``, ``CTRL``'s
``PARTIAL`` and the window steer only the encoder. The encoder copies all of
them into shadows at the SOF it accepts, so a register write during a frame
takes effect at the next frame. The decoder uses the committed format set,
taken at each of its frame starts. The committed set is updated in two ways.

* At the end of every complete full-frame encode, to the encoder's shadow
  format set.
* By ``COMMIT``, to the format registers as they stand, for memory filled by
  other means. It takes effect at the decoder's next frame start.

4.3 Status
----------

``ENC_BUSY`` is set from the accepted SOF until the frame completes (section
3.1), and ``DEC_BUSY`` from the decoder's frame start to its last output
beat. ``FMT_HOLD`` is set for a format change (section 3.5) from the clock
after its SOF is first held for a running decoder frame, with no encoder
frame busy, until the frame has been committed. A format change whose SOF is
taken without a hold sets it from the clock after the take. A held SOF does
not set it while the check of section 3.6 runs.

4.4 Interrupts
--------------

``IRQ_STATUS`` holds one sticky bit per event. ``irq`` is high while any bit
is set whose enable in ``IRQ_ENABLE`` is set. The events are listed in the
following table.

=====  ================  ===================================================
Bit    Name              Set when
=====  ================  ===================================================
0      ENC_DONE          the encoder completes a frame
1      DEC_DONE          the decoder completes a frame
2      IN_DROP           input outside a frame is dropped
3      LINE_SHORT        a line ends early and is padded
4      LINE_LONG         a line runs long and is cut
5      SOF_EARLY         a frame is completed with black by an early SOF
6      CFG_REFUSED       a frame or a commit is refused for its configuration
7      PARTIAL_REFUSED   a partial update is refused for its format set
8      AXI_WR_ERR        a write response is SLVERR or DECERR
9      AXI_RD_ERR        a read beat is SLVERR or DECERR
10     PARSE_OVERRUN     a parse needed bits past the slice budget
11     DEC_WAIT          the decoder waited for the encoder's writes
12     BP_UNSUPPORTED    a block-prediction block met a build without it
=====  ================  ===================================================

4.5 Concurrent accesses
-----------------------

A register write and a hardware update of the same bit in one clock resolve
as follows. A W1C clear and a new event in the same clock leave the bit set.
A WC write and an increment in the same clock leave the bytes that the
write enables at zero.
``COMMIT`` in the clock in which an encode completes (section 3.1) commits
the register values, since ``COMMIT`` is the later request by definition.
