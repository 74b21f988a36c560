.. =============================================================================
.. design.rst : internal design description of Schorl-FBC
.. =============================================================================

################################
Schorl-FBC Design Description
################################

Schorl-FBC is built as one encoder pipeline and one decoder pipeline that
meet at a shared frame memory agent, with a register block that sequences
their frames. Blocks of 8 by 2 pixels travel between the units with a tag
(``sch_tag_t``) that names the slice, slice column and row, block position,
block number ``n`` of ``nb`` and the segment, slice, row and frame ends. The
encoder works through the frame in raster order, so the segments of the
slices of one slice row interleave and every unit that follows a slice keeps
a context per slice column. The bit stream is defined in the slice format
specification and the ports and registers in the interface datasheet, and
neither is repeated here.

1 Units
=======

The units, their files and their jobs are listed in the following table.
Every unit has a checker module (``sch_<unit>_chk``) attached with ``bind``.

==============  ==================================  ==========================================
Unit            Files                               Job
==============  ==================================  ==========================================
Registers       ``sch_regs``, ``sch_regs_apb``,     APB4 register file, derived format values
                ``sch_regs_cfg``,                   and legality after a settling time,
                ``sch_regs_ctl``, ``sch_regs_pkg``  shadows, committed format set, frame
                                                    sequencing, status and interrupts
Ingest          ``sch_ingest``,                     Input framing and repair, frame and window
                ``sch_ingest_frame``,               geometry, colour transform, two-line ring,
                ``sch_ingest_geom``,                block reader with tags and two-value test
                ``sch_ingest_lbuf``,
                ``sch_ingest_blocks``,
                ``sch_ingest_pkg``
Neighbourhood   ``sch_enc_nbr``,                    Line pair above in RAM with a sliding
                ``sch_enc_nbr_pred``                window, DPCM predictor choice, k context,
                                                    QP of each block from the decision's
                                                    feedback, fork to the evaluators
Evaluators      ``sch_ev_mp``                       Midpoint and flat or two-color candidates
                                                    with their distortion
                ``sch_ev_xform``,                   Transform candidate: core transform and
                ``sch_xform_pkg``                   Haar, deadzone quantizer, inverse, exact
                                                    cost and distortion
                ``sch_ev_bp``                       Block-prediction candidate: search of 32
                                                    offsets, residual, cost and distortion
DPCM evaluator  ``sch_ev_dpcm``                     In-loop DPCM under both left-neighbour
                                                    hypotheses, with cost and distortion
Decision        ``sch_decide``                      Join of the candidates, decision rules and
                                                    cost cap, Lagrangian choice, rate control,
                                                    block feedback
Coder           ``sch_ent_enc``                     Block code to one header chunk and four
                                                    groups per component, as four steps
Mux             ``sch_mux``, ``sch_mux_slots``,     Encoder slot model, 48-bit word funnels,
                ``sch_mux_funnel``,                 slice contexts in SRAM, write combining
                ``sch_mux_context``,                into strobed bursts, zero fill, row and
                ``sch_mux_window``,                 frame marks
                ``sch_mux_comb``,
                ``sch_mux_zero``, ``sch_mux_pkg``
Memory agent    ``sch_fm_agent``,                   AXI4 write and read paths, slice
                ``sch_fm_agent_wr``,                addressing, 4 KB split, open slice rows
                ``sch_fm_agent_rd``,                and the ordering interlock
                ``sch_fm_agent_burst``,
                ``sch_fm_agent_rows``
Parser          ``sch_dec_parse``,                  Decoder frame start, read windows,
                ``sch_dec_parse_fetch``,            lookahead, decoder slot model, header and
                ``sch_dec_parse_buffer``,           group parsing, k context and rate
                ``sch_dec_parse_seq``,              control
                ``sch_dec_parse_demux``,
                ``sch_dec_parse_step``,
                ``sch_dec_parse_group``,
                ``sch_dec_parse_header``,
                ``sch_dec_parse_rate``,
                ``sch_dec_parse_pkg``
Reconstruction  ``sch_dec_recon``,                  Samples of every mode, DPCM wavefront,
                ``sch_dec_recon_above``,            line pair above in RAM with a window in
                ``sch_dec_recon_prep``,             registers
                ``sch_dec_recon_wave``,
                ``sch_dec_recon_pkg``
Output          ``sch_dec_out``                     Block-to-raster ring, inverse colour
                                                    transform, AXI4-Stream output
Shared          ``sch_pkg``, ``sch_fifo``,          Widths and arithmetic, flop FIFO, skid
                ``sch_skid``, ``sch_ram_sp``,       register, RAM wrapper, top level with
                interfaces, ``sch_top``             flat ports
==============  ==================================  ==========================================

2 Internal Interfaces
=====================

The units are joined by the SystemVerilog interfaces in the following
table. Every interface that carries blocks, steps or commands uses a valid
and ready handshake unless stated.

================  ================  ==============  ========================================
Interface         From              To              Transfer unit and rate
================  ================  ==============  ========================================
``sch_cfg_if``    registers         every unit      Format set, window, QP table and lambda
                                                    table, held for a frame (``enc_cfg`` and
                                                    ``dec_cfg``)
``sch_ctl_if``    registers and     units and       Frame control levels and one-clock event
                  units             registers       pulses
``sch_blk_if``    ingest,           neighbourhood,  One source block (16 YCoCg pixels, tag,
                  neighbourhood     midpoint        two-value flag, QP) per four clocks
                                    evaluator
``sch_nbr_if``    neighbourhood     transform,      One source block per four clocks with its
                                    DPCM and block  QP, line pair above over 40 columns,
                                    prediction      DPCM predictor and k per component and
                                    evaluators      group
``sch_fb_if``     decision          neighbourhood   One decided block per pulse, with its
                                                    reconstruction, the k it leaves and the
                                                    QP of block n + 8, no ready
``sch_cand_if``   evaluators        decision        One candidate per block and mode: offered
                                                    flag, distortion and cost with a valid and
                                                    ready handshake; code and reconstruction
                                                    held by the evaluator until a retire
                                                    pulse at offset 4 (section 11.5)
``sch_loop_if``   decision and      each other      Launch, decision of the block before and
                  DPCM evaluator                    left neighbours, DPCM result at a fixed
                                                    offset, no handshake (section 11)
``sch_code_if``   decision          coder           One chosen code per block, with QP and
                                                    cost
``sch_rec_if``    decision,         not connected   One reconstructed block per pulse, with
                  reconstruction                    mode and QP, no ready
``sch_step_if``   coder             mux             One step per clock (header chunk in step
                                                    0, one group per component), four per
                                                    block
``sch_wr_if``     mux               memory agent    Commands of up to 16 beats, one 128-bit
                                                    beat with strobes per clock, write slot
                                                    credits back (section 7.7)
``sch_rd_if``     parser            memory agent    Commands of up to 16 beats, one 128-bit
                                                    beat per clock, tagged with the slice
                                                    column
``sch_dblk_if``   parser            reconstruction  Up to one parsed block per four clocks,
                                                    with QP and cost
``sch_pix_if``    reconstruction    output          Up to one reconstructed block per four
                                                    clocks
================  ================  ==============  ========================================

The external ports use ``sch_axis_if``, ``sch_axi_if`` and ``sch_apb_if``
inside the design and are flattened in ``sch_top``.

3 Pipeline Rates
================

Both pipelines run at four pixels per clock. The encoder works at one block
per four clocks. The ring of the ingest alternates write and read slots, and
the block reader sends the two words of a block on consecutive read slots.
The neighbourhood store reads the row above two blocks ahead of its head
(section 5.1) and offers a block three clocks after it reaches its head, or
five when a write-back holds the read, once the blocks it depends on have
been fed back: block n - 8 of its slice for the QP, and the blocks of the row
above that its window and k reach. The nearest of these lies at least ``C - 2``
blocks back in coding order, where ``C`` is the frame width in blocks, so
only a frame under 80 pixels wide waits for them, whatever its slices.

The midpoint and transform evaluators each take a block into a skid
register (``sch_skid``) whenever it is empty, so neither holds the store's
fork while its own candidate waits for the decision. A block moves from the
skid into the input register four clocks after the block before, and their
latencies count from that move. The midpoint evaluator keeps a block four
clocks in its input register and sums the distortion of one group of four
pixels a clock. The transform evaluator works on one component a clock and
gives its candidate 12 clocks after the move. The block-prediction evaluator
takes a block into one of two slots, where the block stays until its
quantizer stage has read it (section 12.2). It searches eight offsets a clock
and gives its candidate 11 clocks after the search starts. After an idle
spell it takes the third block 8 clocks after the first, and every later
block within 4 clocks of the one before. Every evaluator keeps the code and
reconstruction of a candidate whose score the decision has taken in a hold
until the decision retires it (section 11.5). The DPCM evaluator and the
decision launch a block every four clocks and take it through a fixed
schedule of ten clocks (section 11). The coder turns a
block into four steps, one step per clock, through a field stage and a
packing stage. The mux takes one step a clock, and the agent moves one beat
a clock on each AXI data channel.

The decoder mirrors this. The parser completes one step per clock and so one
block per four clocks. With DPCM in every block of 64-pixel slices at 10 bpp
it takes 4.00 clocks per block from the first block to the last, as measured
by ``make run-dec_parse_dpcm_rate``. Reconstruction takes every block through
four steps of its wavefront, one step per clock, and the output sends one beat
of four pixels per clock from its ring.

Backpressure in the encoder starts at the memory agent, which holds a command
for the ordering interlock, for its limit of eight outstanding bursts, or for
the AXI ready signals. It then fills the mux output queues (two commands and
eight beats), the word queues of the substreams (24 words for each component
and 8 for the header) and the segment FIFO (eight entries), the step
register, the coder, the decision and the evaluator, and reaches the block
queue of the ingest (three entries). The block reader stops, the ring fills
and ``s_axis_tready`` falls.
In the decoder, backpressure starts at ``m_axis_tready``. The output ring
fills, reconstruction stops, and step 3 of the parser waits for room in its
two-entry block queue. The lookahead then stops consuming, the read windows
fill and the fetch stops issuing reads. A read is issued only into window
lines already allocated, so read data waits only while the parser's
landing-line hold is full. With valid slice data the front buffer reads on
average at most a line in two clocks, and the back and third buffers give
way to a nearly full hold, so this lasts a few clocks. Corrupted data can
make the front read a line every clock until it reaches a line that has not
landed (section 8.1).

4 Per-Slice Contexts
====================

The units that follow a slice across segments keep the state listed in the
following table for every slice column. The contexts of the decision, the
mux and the demux start fresh at the first block of a slice instead of being
cleared at frame start.

===========================  ========================================  ======================
Unit                         Kept per slice column                     Storage
===========================  ========================================  ======================
Decision                     Bits used so far in the slice (26 bits)   Flops, 32 entries
                             and fullness (16 bits)
Mux slot model               Fill count of each substream, next slot,  ``sch_ram_sp``, with
                             room left in the budget (79 bits)         three banks in flops
Mux funnels (H, Y, Co, Cg)   Partial word of up to 47 bits and its     Same word as the slot
                             bit count, waiting slots and their count  model
                             (97 bits for H, 118 bits for each
                             component)
Parser fetch                 Read row, read beat, read done,           Flops, 32 entries
                             allocated, landed and freed lines, next
                             slice base, consumer row and base
Parser demux                 Slot grant of the next step, header and   ``sch_ram_sp``, with
                             component funnels with their drop and     three banks in flops
                             fill counts, bits left, byte offset,
                             window base (614 bits)
Parser read buffer           Read window of the slice column           RAM (section 5)
Parser rate control          Fullness (16 bits), QP of the last eight  Flops, 32 entries
                             blocks, block count modulo 8 and a flag
                             for the first eight blocks
===========================  ========================================  ======================

The decision writes its context at offset 8 of a block and reads it at
offsets 2 and 6 of a later block of the same slice. When the block before
belongs to the same slice, the values come from that block's own registers
instead (section 11.3).

The mux keeps the slot model and the four funnels of a slice column together
as one context of 530 bits, which is held in a bank register while the
column's segment runs and is stored in the SRAM in between (section 7.2).

5 RAMs
======

Every RAM is an instance of ``sch_ram_sp``. The wrapper keeps arrays of up to
4096 bits in flops. Larger ones are tiled from 256x48 macros when they have at
most 256 words of at most 48 bits, from 1024x64 macros when they fill an even
number of 512-word rows, and from 512x64 macros otherwise. Read data changes
only with a read and holds through write and idle clocks, because the wrapper
drives the macros' read enable low in a write clock, where the macro would
otherwise pass the written word through (``make run-ram_tiled``). The
instances are listed in the following table.

=================  ==============  ==============  ==============================
Store              Unit            Words x width   Macros
=================  ==============  ==============  ==============================
Line ring          ingest          512 x 256       4 x ``RM_IHPSG13_1P_512x64``
Line pair above    neighbourhood   512 x 256       4 x ``RM_IHPSG13_1P_512x64``
k context          neighbourhood   256 x 48        1 x ``RM_IHPSG13_1P_256x48``
Slice contexts     mux             512 x 64        1 x ``RM_IHPSG13_1P_512x64``
Zero queue         mux             256 x 47        1 x ``RM_IHPSG13_1P_256x48``
Read buffer        parser          2 x 1024 x 256  8 x ``RM_IHPSG13_1P_1024x64``
Slice contexts     parser          512 x 64        1 x ``RM_IHPSG13_1P_512x64``
k context          parser          256 x 48        1 x ``RM_IHPSG13_1P_256x48``
Line pair above    reconstruction  512 x 256       4 x ``RM_IHPSG13_1P_512x64``
Raster ring        output          1024 x 256      4 x ``RM_IHPSG13_1P_1024x64``
=================  ==============  ==============  ==============================

A word of the line ring, of the lines above and of the raster ring holds
eight YCoCg pixels of 32 bits, which is one line of a block. The line ring
holds two lines of the widest frame plus 32 words. The stores indexed by block
column are rounded up to a power of two, so that no address leaves the RAM,
also from a random start state. The raster ring holds three lines, because line 1
of a block row is still being read while the next row writes its own line 1,
and is rounded up to a power of two so that its pointers wrap by themselves.
A line of the read buffer holds two beats, and its two banks hold the even
and the odd lines. A word of the k context holds the
k of every component and group of one block column of the frame. The mux
context RAM is addressed by the slice column and the word of the context,
nine 64-bit words to a column in a block of 16, and the parser's context RAM
in the same way with ten words.

5.1 Neighbourhood Store
-----------------------

The neighbourhood store keeps the line pair above in one RAM of 512 words of
256 bits, with line 0 of block column ``x`` at word ``2x`` and line 1 at word
``2x + 1``. The RAM is tiled from four 512x64 macros. The line pair of a
1920-pixel frame is 240 columns of 512 bits, or 122,880 bits, and four 512x64
macros (131,072 bits) are the fewest that hold it.

Each block of block row 1 or later needs one column of the row above that no
earlier block has read, and its reconstruction is written back over its own
column once the decision has fed it back. At one block per four clocks the
store must therefore serve one column read and one column write of 512 bits
in every four clocks, which is 256 bits a clock. The macros are single-port,
so each port moves at most one 64-bit word a clock, and four ports are the
fewest that carry this.

The arrangements that were considered are compared in the following table.
The last two columns give the port clocks that the worst block needs, of the
four it has, when a segment start reads its own columns ``c`` to ``c + 2``
and when every block reads one column ahead.

=============================  ======  ======  ===========  ===========
RAM (macros)                   Macros  Bits a  Own reads    One read
                                       clock   (clocks)     (clocks)
=============================  ======  ======  ===========  ===========
256 x 256 per line (512x64)    8       512     4            2
512 x 256 (512x64)             4       256     8            4
1024 x 128 (1024x64)           2       128     16           8
256 x 528 (256x48)             11      528     4            2
=============================  ======  ======  ===========  ===========

Four 512x64 macros are the fewest that serve a block in four clocks, and
only when every block makes exactly one read. The store therefore reads
ahead. Every block in coding order owns one item, the column of the row
above at its own position, and the head reads the item of the block two
after it. A segment start then finds its first two columns in the window,
read by the last two blocks before it, which would otherwise have read
columns past the end of their own slice. Items of block row 0 take no read.
At the end of a coded row the read-ahead continues at the first coded
column of the next block row, found from the format and window registers.
Items past the end of a slice row are read by the blocks that own them,
because the next frame can have other rows.

A read or write takes two clocks, line 0 first. A fed-back block is kept in
a hold register and written from there. It lets a read go first only in its
first clock, so its write starts within three clocks of the feedback pulse
and ends before the next one, which the decision launches at least four
clocks later. The head's item and the item of the next block are kept in the
window, and the item read for the block after that waits in a 256-bit stage
register for line 0 and on the RAM outputs for line 1 until the head moves.
When a dependency holds an item back, it is read late and placed straight
into its window slot.

The item of the block ``k`` places after the head comes from the block
``C - k`` places before the head, where ``C`` is the coded width in blocks. It
is fetched once fewer than ``C - k`` blocks are sent and not yet fed back,
counted over all slice columns, which relies on feedback in coding order. An
item from an older block than the last fed-back one is read from the RAM,
where its write has ended, since pulses are four clocks apart and a write
ends at most four clocks after its pulse. An item from the last fed-back
block is taken from the hold register instead, which holds exactly that
block's two lines. A frame under 80 pixels wide needs this, because there the
block an item comes from is fed back only just before the item is needed,
and waiting for its write would cost the clocks of a block now and then
(``make run-tb_throughput_72`` fell to 3.99343 pixels a clock without it).
In a coded row narrower than three blocks an item comes from the head or a
block after it, so the read-ahead waits there for feedback. The k context stays in its own 256x48 macro. It is read once for
each head, once the k of the block above is written, and written in the
first clock of each line write.

The unit synthesized alone through its layout wrapper gives the figures in
the following table (``make synth`` with ``SYNTH_TOP=sch_enc_nbr_pnr``).

==================  ==============  ==============
Figure              One RAM a line  Read two ahead
==================  ==============  ==============
Macros              9               5
Registers           6,984           6,165
Cells               46,233          43,098
Area (mm²)          1.97            1.31
Slack at 12.5 ns    +0.03 ns        +0.25 ns
==================  ==============  ==============

6 Frame Sequencing
==================

The registers, the ingest, the agent and the parser sequence the frames with
the signals in the following table. The rules they implement are given in the
interface datasheet, sections 3.5 and 4.2.

===================  ===========  ================================================
Signal               From         Meaning
===================  ===========  ================================================
``sof_allow``        registers    Encoder enabled, derived values settled, no
                                  encode running, and no format change while a
                                  decoder frame runs
``sof_take``         ingest       An SOF beat is accepted into the beat register
``sof_pending``      ingest       An SOF beat waits at the port while the encoder
                                  is enabled
``enc_frame_done``   agent        The frame mark has passed and every burst before
                                  it has its write response
``dec_start_allow``  registers    Decoder enabled, not busy, no format hold, and
                                  no format-changing SOF about to be taken
``dec_frame_start``  parser       The parser starts a frame, being idle with an
                                  empty fetch and block queue
``dec_frame_done``   output       The last beat of the frame leaves ``m_axis``
===================  ===========  ================================================

The ingest accepts an SOF only with ``sof_allow`` and when its block reader
has finished the previous frame. On ``sof_take`` the registers load the
encoder shadows. The configuration and partial-update OK flags are sampled in
the same clock, and a refused frame is decided from them once the SOF beat
sits in the beat register. An accepted take sets the encoder busy state, so
the next SOF waits for ``enc_frame_done``. A format change is a full frame
with a legal configuration whose format set differs from the committed one.
Its SOF waits while a decoder frame runs, and its take also sets the format
hold. ``FMT_HOLD`` shows the format hold and also, one clock late, an SOF of
a format change that waits for a decoder frame while no encode runs.
``enc_frame_done`` clears the busy state and the format hold and, for a full
frame, copies the shadow format set into the committed set. A ``COMMIT`` in
the same clock wins.

The decoder must not start in the clock in which a format-changing frame is
taken, so ``dec_start_allow`` is low while such an SOF is pending and its
take is allowed. On ``dec_frame_start`` the registers copy the committed set
into ``dec_cfg``. The parser then loads its per-frame constants and finds the
slice row count by a restoring division of FRAME_H by SLICE_H, one bit per
clock, before it runs. The parser ends a frame once its block queue is empty
and its fetch is idle, so the next ``dec_frame_start`` follows the row end
of the last slice row and the last read beat (section 8.1). Within the mux,
the first segment of the next frame waits until the frame mark has left the
zero queue.

7 Write Path
============

7.1 Slot model and funnels
--------------------------

The mux holds each step in a step register and runs the decoder model of the
slice format specification, section 5.1, on the slice column's context. One
step can be granted up to seven slots, one for the header and two for each
component, and never more than the room left in the budget. Each of the four
funnels appends its chunk to the partial word and emits the completed 48-bit
words. A slot granted before its word is complete is kept as a waiting slot
and filled when the word completes. At slice end every waiting slot leaves,
with the partial word padded with zeros.

7.2 Context store
-----------------

The running segment reads and updates its context in one of three bank
registers. A step finds its bank by the slice column, and the first block of
a slice uses a fresh context in place of the bank's contents. A step fires
only when its column is in a bank, so a column that has not arrived stalls
the step register instead of reading a stale context.

Slice columns follow each other in a fixed order, from the first column of
the row (``WIN_COL0`` for a partial update, else 0) to the last and back.
While one bank runs, the next column already sits in the second bank and the
third bank is loaded with the column after it. A job writes the third bank
back to the SRAM if its context changed since it was loaded, then reads the
new column, nine words each way. A column whose slice has ended is not read,
because its next segment starts a fresh slice. One job runs at a time and
takes at most 20 clocks, which fits in a segment of the narrowest full slice
(64 pixels, 32 clocks). A narrow last slice may be shorter, and its job then
finishes inside the following segment. With one, two or three slices per row
every column stays in its bank and the SRAM is not used. A write-back always
ends before the next job reads, so a column that is written back and read
again soon after is never read stale.

A step that finds no bank steers the next job to its own column, which
covers a reset in mid-segment and a change of window. The banks, the job and
the open columns are reset, and nothing in the SRAM is trusted after a reset.

The banks and the SRAM are shown in the following table.

=====================  =====================================================
Item                   Content
=====================  =====================================================
Bank (three)           530-bit context, slice column, ready and changed flags
Open columns           One bit per slice column, set while its slice runs
SRAM word              64 bits, address ``{slice column, word}``
=====================  =====================================================

7.3 Word queues
---------------

A step fires only when its context is in a bank, each of the four word queues
has room for the three items that one step can push, and the segment FIFO has
room. Each word that a substream completed is pushed with its slot number as
one item into that substream's queue (24 items for each component, eight for
the header). A segment end marks the last item it pushes, or pushes an item
without a word when the substream completed none. A segment start pushes a
record into the segment FIFO (eight entries) with the restart slot, which is
the lower of the next slot and the oldest waiting component slot, and a
segment end pushes one with the next slot. The queues let the substreams run
unevenly against the write combiner.

A step completes at most two words of a component, because a chunk is at
most 88 bits, so each port of the combiner takes up to two items a clock.
The second is taken only with the first and only from the same segment. At
slice end the waiting slots leave with the step, and a step can then push
three words of a component. Items move toward the head of their queue, so the
two items that a port reads come from flops and not through a read
multiplexer.

The queues hold words rather than steps. A FIFO of steps must give every
entry the room of the three words of a slice end, although most steps
complete one word or none. Sixteen such entries of 210 bits take 3,360 flops
and hold sixteen steps, while 24 items of 71 bits take 1,704 flops and hold
eleven steps at the largest Co chunk and more at smaller ones. The depths
cover the slice order. The segment of a narrow last slice cannot close until
the bank of the slice before it has flushed, and the steps of the next
segment wait in the queues meanwhile. With four-entry FIFOs of steps and one
word a clock, a run of Co-heavy blocks at the cost cap held the coder for up
to 12,423 clocks of a 1920x1080 frame of 1912-pixel slices
(``tb_throughput_1912``).

7.4 Line windows
----------------

The write combiner has two banks, each a window of ten lines kept as a ring.
A line holds eight slots, which fill exactly three beats, and slot ``j``
starts at byte ``6j`` of its line. A segment opens the idle bank at its
restart slot, and the four ports place up to two words each per clock by
slot number, the second only beside the first. The bank sends a 16-beat
burst once 16 beats from its head are filled. Once the highest slot placed
lies nine lines or more ahead of the head, a run of 16 beats with a single
unfilled slot also counts as filled, and the word of that slot follows as a
short burst (section 7.5). When a word lies beyond the window, the bank
sends an early burst instead, which holds the rest of the head line and the
filled beats behind it, up to 16 beats. Unfilled slots go out as zeros under
low strobes. At segment end the bank flushes up to the highest slot placed,
or at slice end up to the last byte below the next slot, while the other
bank opens the next segment. A flushing bank drops a head beat without
strobes instead of sending it empty. Flush bursts go first, then window
bursts, short bursts, zero fills and marks.

Ten lines is the deepest window whose store stays within the 4096 bits that
may be held in flops (section 5). A single-port RAM cannot take the eight
words a clock that the ports place. The header substream falls furthest
behind. Its slot is assigned while fewer than 20 header bits are buffered,
so the word completes only after up to 67 more bits, which takes 34 blocks
of 2-bit headers. With Co at its largest chunk the slots advance by more
than two a clock meanwhile, and the data take about 0.9 beats a clock,
against the 16 beats in 17 clocks of full bursts. A channel that waits for
the word loses clocks that it cannot make up while the heavy blocks last,
so the window sends past the word. With eight lines, no burst past an
unfilled slot, and early bursts of the head line only, 49 early bursts held
a step for 14 clocks in ``make run-mux_chroma_short``.

The results for the window as built are given in the following table, for
``make run-mux_chroma_short`` (headers of 2 to 20 bits) and
``make run-mux_chroma_min_header`` (every header 2 bits). Both run four
1920x4 frames of two 960x2 slices per row at 10 bpp, with Co at its largest
chunk in the early blocks of each slice. The lag of a word is the count of
lines between it and the highest slot placed before it.

=====================================  ================  =====================
Result                                 mux_chroma_short  mux_chroma_min_header
=====================================  ================  =====================
Full bursts                            142               144
Early bursts                           1                 0
Short bursts                           4                 32
Clocks with a step held                0                 0
Deepest Co word queue (24 items)       7                 7
Header word lag, most (lines)          10                30
Y or Cg word lag, most (lines)         4                 4
=====================================  ================  =====================

7.5 Late words
--------------

A word whose first beat has already left the window, or leaves in the same
clock, cannot be placed there. It is taken into a short burst register, one
word a clock with the header first, and written as a burst of one or two
beats with the strobes of its six bytes. The engine takes two or three
clocks for it.

Commands leave through a two-entry queue and beats through an eight-entry
queue. The agent sends the beats of a zero fill on the same AXI write data
channel as the data, so a 16-beat fill holds the channel for 16 clocks. The
deeper beat queue lets a window burst leave the window during that time, so
the window keeps room for the substream that runs ahead. With two entries a
narrow last slice, whose zero fills take about a third of the channel, held
the input of a 1912x2 slice frame (``make run-tb_throughput_1912``).

7.6 Zero fill and marks
-----------------------

At slice end the window zeroes the rest of the last line. The beats from the
first one that holds no byte below the next slot up to the end of the slice
region go into the zero queue, which cuts them into 16-beat ``WrZero``
commands. An entry holds only the first beat of its fill, and the count of
beats is taken from the slice size when the entry reaches the head. The
queue holds 256 entries in one SRAM (section 7.9). The agent writes the beats
of a fill as zeros with every strobe set, so no data crosses the write
interface. A fill is sent whenever no data burst waits and the agent has
write slots for it (section 7.7). The row mark (``WrRowEnd``) waits for the
last short burst, so that it follows every write of the row, and the frame mark
(``WrFrameEnd``) follows the last row mark. After its flush a bank pushes
only the fill and marks that its segment ends, one a clock, and the next
segment end may close the other bank in the clock of the last push. A slice
of one block row then costs no clock beyond its own flush.

At most two slice rows are open in the mux, from a row's first segment to its
row mark. A segment that starts a third row waits. The agent tracks only four
open rows and holds a write that would open a fifth, and that held write would
otherwise block the row marks queued behind zero fills.

7.7 Write slot credits
----------------------

Each zero fill holds one of the agent's eight write slots from its address
to its write response, a memory round trip, so fills must leave enough slots
for the data that arrives meanwhile. The agent returns its slots to the mux
as a running credit limit on ``sch_wr_if``, described in the following
table.

====================  =============  ============================================
Signal                Direction      Meaning
====================  =============  ============================================
``slot_limit[5:0]``   agent to mux   Registered running count, eight out of
                                     reset. It rises by one for each write
                                     response and by one for each write command
                                     that leaves the address stages as a single
                                     burst, so by at most two a clock.
====================  =============  ============================================

The combiner charges two slots for every ``WrData`` and ``WrZero`` command it
queues, because the agent splits a burst that crosses a 4 KB page into two.
The slots free are the limit less the charges, modulo 64. They count every
issued burst once and every command not yet issued twice, so they never exceed
the slots that the agent really has free. A zero fill goes only if at least
two slots stay free after its own two. Data bursts, short bursts and marks are
never held for slots in the mux. The flag that allows a fill is registered,
from the charges of the same clock and the limit of the clock before, which
can only make it later. A fill therefore never waits for a slot inside the
agent, where it would hold up the data commands behind it, and at the moment a
fill is sent a data burst finds a slot, split or not. Fills hold at most six
slots. The agent's proofs show that the slots free never exceed its own, and
that a fill sent with two slots free never waits for one (``make
formal-sch_fm_agent.outstanding formal-sch_fm_agent.zero_credit``).

The agent writes the beats of a fill on the write data channel, one a clock,
ahead of any data burst issued after it. A fill of n beats is therefore
followed by the next fill no earlier than n clocks later, so that fills alone
occupy the channel for at most one fill at a time. Unless data beats hold up
the channel, a data burst then waits behind at most 16 beats of zeros.

The reserve covers the data at its highest rate. The combiner receives at most
40 bits a clock (four pixels at 10 bpp), which fills a 16-beat burst every 51
clocks. A data burst holds its slot from its address to its response: at most
16 clocks behind a fill, 16 clocks for its own beats, the memory latency of 40
cycles and the address stages, about 77 clocks in all. At most two full data
bursts are then outstanding, and the two slots of the reserve take them, or
one burst split at 4 KB. Between fills data takes every slot that comes free.
A wait for a slot is covered by the window and the beat queue, which together
hold 32 beats, about 100 clocks of input at the highest rate, so the word
queues do not fill. The argument counts full bursts. Flush bursts come once per
segment, and slices narrow enough to end a segment more often than once in 77
clocks end a slice, and send its fill, only once per slice height. Their rate
is shown by ``tb_throughput_64`` and ``tb_throughput_72`` instead.

A larger reserve starves the fills while data holds slots. The row mark waits
behind the fills of its row, and a segment that would open a third slice row
waits for the mark (section 7.6), so the reserve is kept to one burst. Content
that codes to little needs the most fills and leaves most slots to them. A
flat 10-bit 1920x1080 frame at 10 bpp with 1912-pixel slices beside an 8-pixel
slice needs 34 fills in the 960 clocks of a slice row, which take about 550 of
its clocks at one fill per 16 clocks. The encoder takes the frame at 4.000
pixels per clock (``make run-tb_throughput_1912_flat``).

7.8 Agent write side
--------------------

The agent takes commands into a two-entry queue, passes them through the
interlock of section 9, and computes the burst address in three stages (the
partial products of slice index and slice size, the beat address from
FM_BASE, and the split of a burst that would cross a 4 KB page). Up to eight
bursts are outstanding. Write data passes a two-entry FIFO, and the write
responses count the completed bursts and return the slots (section 7.7).

The frame mark carries the count of bursts issued before it, and
``enc_frame_done`` is registered in the clock after the completed bursts
reach that count. A frame whose mark has arrived therefore completes two
clocks after its last write response. The mark follows the frame's last burst
through the zero queue of the mux. After a data burst it reaches the frame
register of the agent 12 clocks after the burst's last beat enters the beat
queue of the mux (11 after a short burst), while the response can return 7
clocks after that beat at the earliest. A memory that answers at once thus
sees the frame complete 7 clocks after its last write response, the bound
that the interface datasheet gives. After a zero fill the mark arrives before
the fill's response can return.

7.9 Storage
-----------

The stores of the mux are given in the following table, with their sizes in
bits from the widths and depths of the RTL and the most entries that one
clock writes and reads.

=========================  ======  ===================  ===================  ==========
Store                      Bits    Written per clock    Read per clock       Held in
=========================  ======  ===================  ===================  ==========
Step register              350     one step             whole step           flops
Context banks (three)      1,590   one bank             one bank             flops
Context store              32,768  one 64-bit word      or one 64-bit word   SRAM
Header word queue          568     three items          two items            flops
Component word queues      5,112   three items each     two items each       flops
Segment FIFO               416     one entry            one entry            flops
Line windows (two)         7,840   eight words          eight words          flops
Zero queue                 12,032  one entry            or one entry         SRAM
Zero chunk                 66      one entry            one entry            flops
Command queue              102     one command          one command          flops
Beat queue                 1,160   one beat             one beat             flops
=========================  ======  ===================  ===================  ==========

A step reads and rewrites a whole 530-bit context in its clock, and the ports
write up to eight words into a window and take two items from each queue, so
these stores stay in flops. The context store is written back and read one
word a clock by the job of section 7.2, and sits in a 512x64 SRAM behind
``sch_ram_sp``. The zero queue sits in a 256x48 SRAM behind the same
wrapper. Its pushes come at most three in a row, after a flush, and each
entry is read once, so a read that waits behind a push costs a clock only in
the background of the data bursts. The macro takes
about the area of the 32 entries of flops that it replaces. The segment FIFO
and the command and beat queues also take one entry in and one out a clock,
but their entries are wider than 48 bits, so each would need two or more
macros, far larger than its flops. Each of them holds less than the 4096
bits that ``sch_ram_sp`` keeps in flops (section 5), and behind the wrapper
it would stay flops and need a second bank for a read and a write in one
clock.

8 Read Path
===========

8.1 Read windows
----------------

The read buffer is split into one window per slice column. A window holds
``2048 >> s`` lines, where ``s`` is the smallest shift with ``2^s`` not below
SPR, so a frame of 17 to 30 slices per row has windows of 64 lines (2 KB).
A segment at the cost cap takes at most 64 bytes a block, which is
``SLICE_W / 4`` lines for a full slice and fewer for the last one. One slice
per row has a window of 2048 lines against at most 480, and a frame with more
than ``2^(s-1)`` slices per row has slices narrower than ``1920 >> (s-1)``
pixels, so every window holds more than twice a segment at the cap. A column
then takes the lines of its next segment while the parser is in other
columns, and rows near the cap that follow each other draw on the lines
fetched during lighter rows. A window of one segment and a few lines would
need the whole read channel in every row near the cap, which a QP table of
zeros can keep up for many rows. A burst waits for a quarter window of room,
at most 8 lines, and then takes what fits up to 16 beats and the end of the
slice. A column reads at most one slice ahead of its consumer. A column has
finished a slice row once it has requested its slice to the end or its
consumer has ended the slice, which drops the unread rest. Once every column
of the lowest open slice row has finished, the fetch issues ``RdRowEnd`` for
that row. The row end of the last slice row can wait for room in the command
queue after the last block has left, so the parser ends a frame only once
the fetch is idle, with every row end issued and every requested beat landed.

The fetch visits one column a clock and takes its state into registers one
clock before it decides the request, so it never picks a column twice in a
row. A column is urgent while fewer lines than a segment at the cost cap
(two lines a block) lie between its consumer and its last request, and it
can take a burst or move on to its next slice row. While any column is
urgent, the fetch visits the next urgent column after the last one visited,
and otherwise the next column in turn. The urgent flags are registered, so
they lag the column state by a clock, which only costs a visit without a
request. A burst of a column that is not urgent is issued only while fewer
than 32 beats are outstanding. Memory answers in order, so a column that
turns urgent waits behind at most two such bursts rather than behind every
read slot of the agent filled far ahead in another column, which in a frame
of two 64-pixel slices leaves less time than the read latency.

At a frame start every window is empty and every column is urgent until it
holds a segment at the cap, so the channel fills the first block row of
every column before it reads further ahead in any. Later a column turns
urgent as its consumer takes its lines, so the channel follows the order in
which the parser uses them rather than filling columns that are far ahead
while the next block row of another column waits. Urgency decides only the
order of the visits and which bursts wait for the outstanding count. A
column that is not urgent holds its next segment even at the cap, and it is
visited whenever no column is urgent.

The read buffer RAM is split into two banks by the lowest line bit, each of
1024 lines in four 1024x64 macros, so a landing line and a lookahead read of
the other bank share a clock. Read beats are joined in pairs into lines. Up to
three landing lines wait in registers. The front buffer's read always goes
first, and a landing line takes its bank in any clock in which no read uses
it. While two or more lines are held, a landing line goes before a read of
the back or third buffer in the same bank. The fetch lowers ``r_ready`` while
the held lines, the line completed in the last clock and a line completed by
the present beat add up to three or more. The ready is a register, so the
count is taken a clock early and ignores the write of that clock. In a block
row at the cost cap the parser reads half a line a clock and the channel
lands half a line a clock. A single port would be busy in every clock and
more with the lookahead's extra reads, while each bank carries about half
of it. Read data refused in dense rows would not be made up while the rows
stay dense, because the parser then needs the whole channel.

The fetch keeps the state of every column in flops (113 bits a column with
the urgent flag). In one clock it reads the visited column, the column of
the next context's base, the column of the landing line and the three
columns of the lookahead, works out the urgent flag of every column, and
updates the picked, consumed and ended columns. A single-port RAM cannot
serve this, and the 3,616 bits of all 32 columns stay under the 4,096 bits
at which the RAM wrapper turns to macros.

8.2 Decoder model and lookahead
-------------------------------

The parser runs the decoder model of the slice format specification, section
5.1, per slice column. The slots of the next step are worked out when the
step before consumes and kept in the context, so a step starts from a ready
grant. Three lookahead buffers of four lines (128 bytes) each sit in front of
the read buffer. The front buffer feeds the running segment, the back buffer
the next segment and the third buffer the one after it. A segment switch
moves the back buffer to the front and the third to the back, so the step
always reads its head of seven slots from a register.

A buffer is loaded once the start of its segment is known. For a fresh slice
this is the base that the fetch gives, and for a continuing segment it is the
byte offset in the context that the bank of its column holds (section 8.3).
Once the next segment is found, the lookup turns to the segment after it,
except in the last step of a segment, when the switch takes the next context
from its bank. The roles of the buffers depend on the slices per row as given
in the following table.

=========  ==================================================================
SPR        Use of the buffers
=========  ==================================================================
1          A segment end is a switch only where the slice ends. The slice
           after next lies beyond the read window, so the third buffer is not
           used.
2          The segment after next continues the running one, unless the slice
           ends. At the switch the old front then moves to the back with its
           lines, the third buffer stays empty, and the load of the next
           context leaves the back buffer as it is. Where the slice ends, the
           third buffer takes the fresh slice of the same column.
3 to 30    The third buffer takes the segment two columns on. At the switch it
           moves to the back with its lines, and the next context is not
           loaded into the buffer again.
=========  ==================================================================

A buffer reads a line once the line fits beside the bytes it keeps after the
step of the same clock, a landing line included, and the step two clocks
later uses the line. Reads go to the front buffer first, then to the
back buffer and then to the third, in the order in which their segments run.

The running segment does not wait for the lookahead in steady state, for the
following reasons. Only the last slice of a row can be narrower than 64
pixels, so a segment of 4 to 28 clocks always follows one of at least 32
clocks. A buffer is loaded as the third buffer while the segment two before
its own runs, so it has the clocks of at least one full segment to read its
four lines, which hold at least 97 bytes from its first slot whatever the
offset of that slot in its line. The
context of the segment after next can come late when the context store uses
its SRAM (section 8.3). The SRAM jobs fall behind only after a short segment,
and the buffer is then loaded as the back buffer during a full segment. The
front reads in every clock in which a line fits, and a landing line never
takes a bank from the front's read, so within a segment the front fills as
in a frame of one slice column. Steps 0 and 1 of any segment take at most
7 + 6 slots (78 bytes) and steps 0 to 2 at most 19 slots (114 bytes), so the
97 bytes at the switch and the line read in the clock of step 0 cover them.

The decoder rate tests are listed in the following table. Each checks every
clock from the first beat (or, in the parser unit tests, every block after
the first block row) with read data 40 clocks after the address.

==========================================  ====================================
Frame                                       Test
==========================================  ====================================
64-pixel and 8-pixel slices                 ``tb_dec_rate_72``, ``dec_parse_wave_rate``
1912-pixel and 8-pixel slices               ``tb_dec_rate_1912``
Three 64-pixel and an 8-pixel slice         ``tb_dec_rate_200``, ``dec_parse_quad_rate``
Two 120-pixel and an 8-pixel slice          ``tb_dec_rate_248``, ``dec_parse_triple_rate``
17 slices of 112 pixels at QP_INIT 0        ``tb_dec_rate_spr17``
30 slices per row, 2 per row, 4 and 5       ``tb_dec_rate_spr30``, ``tb_dec_rate_spr2``,
per row with 2 and 7-block last slices      ``tb_dec_rate_spr45``
Random frames of 2 to 30 slices per row     ``tb_dec_rate_sweep_1`` to ``_3``
First block rows near the cost cap          ``tb_dec_rate_dense_start``, ``_dense_rows``,
                                            ``_dense_sweep_1`` to ``_3``, ``dec_parse_dense_start``
Two to four narrow slices, dense start      ``tb_dec_rate_dense_narrow``
17 and 18 slices, rows near the cap, QP     ``tb_dec_rate_cap_rows``
table of zeros
Costly segment starts, 2 to 30 per row      ``sweep_*`` (parser unit tests)
==========================================  ====================================

8.3 Four parsers
----------------

One step serves four parsers side by side, the header funnel and the Y, Co
and Cg funnels. The code lengths of each group come from the k of the step,
which is held in a register of its own. Each funnel pulls its granted slots from the head and drops
the bits its last step consumed while it fills. The Golomb-Rice code starts
of a group follow each other as one-hot vectors, so each code costs an AND-OR
instead of a shift and an add. A short substream reads zeros past its fill,
so the step still completes. Group values are decoded a clock after their
step, off the step loop, and the block is pushed a clock after its step 3.

The demux keeps the running context in a register. Between its segments a
slice column's context (614 bits) is kept in the context store, which has
three banks of one context in flops and one 512x64 SRAM behind them, as the
mux does (section 7.2). A bank holds a context, its slice column and ready
and changed flags. The store keeps the running column, the next column and
the one after it in banks. The running context is loaded only from the bank
of its column, and waits while the column has none. This holds for the first
segment of a slice as well, whose context is fresh, because the bank takes
the context at the end of the segment. The next segment's context is looked
up ahead of the switch to start its lookahead, but it stays in its bank, and
the switch loads it from there into the running register. A bank of the next
column is never taken by a job. Only the line base of a fresh slice is kept
from the early lookup, because the window of its column can move on before
the switch. At a segment end the updated context is written to the running
column's bank in the same clock, and the bank is marked changed unless the
slice ends.

When one of the three columns has no bank, a job takes the bank of another
column. It writes that bank back to the SRAM if it changed, then reads the
new column if its slice has a segment behind it, ten words each way. With
nothing to write or read, the bank is ready at once. One job runs at a time.
Its clocks, counted from the clock in which it starts, are given in the
following table.

========  =========================================================
Clock     Action
========  =========================================================
0         Bank, its old column and the new column are taken, and the
          bank stops answering lookups
1 to 10   Words 0 to 9 of the old column are written
11 to 20  Words 0 to 9 of the new column are read
12 to 21  Each word is taken into the bank a clock after its read
22        The bank answers lookups, and the next job may start
========  =========================================================

A job that only writes ends at clock 10 and one that only reads at clock 11,
so its bank answers one clock later. With one to three slices per row every
column keeps its bank, and the SRAM is not used. With one slice per row a
segment end is a switch only where the slice ends, so the running context
stays in its register and the next segment goes on from it.

With four or more slices per row a slice switch runs as follows at full
rate. The last step of column ``c`` fires in clock ``T``, and the bank of
``c`` takes the updated context at the end of ``T``. In ``T + 1`` the
running column is ``c + 1``, and column ``c + 2`` already sits in a bank, so
the lookahead of the next segment is loaded, as with contexts in flops.
Column ``c + 3`` has no bank, so a job starts in ``T + 1`` on the bank of
``c``, which is the only bank that is not held, and the bank answers from
``T + 23``, when the lookahead of the segment after next loads. A full slice
is at least 64 pixels wide, so its segment takes at least 32 clocks, the next
switch comes no earlier than ``T + 32``, and column ``c + 3`` is needed from
``T + 33`` on as the next segment.

The last slice of a row can be one block wide, and its segment then takes
four clocks. The job that starts in it runs on into the segment of column 0,
so the next context is found about 18 clocks into the segment of column 0
and 8 clocks into the segment of column 1. The third job is on time again. The
lookahead still fills before each switch, and a frame of five slices per row
with an 8-pixel last slice parses at 4.00 clocks per block
(``make run-dec_parse_sliver_rate``).

The banks, the job and one open flag per slice column are reset, and are
cleared again at frame start. A column is read from the SRAM only while its
open flag is set. Only a segment end of the running frame sets the flag, and
a changed bank is written back before it is reused, so no word left by an
earlier frame or before a reset is ever read. The store's checker asserts
this with a written flag per SRAM word, which reset and frame start clear.
It also compares every context loaded with the one its column left at its
last segment end.

8.4 k context and rate control
------------------------------

Every block row of the frame visits the block columns 0 to FRAME_W / 8 - 1
in order, whatever the number of slices per row. The k context is therefore
one word per block column of the frame, and a block reads the word that the
block above it wrote. Block row 0 of a slice uses the default k of its QP, so
the store is never cleared.

The QP and the k of the next block are worked out while the current block
parses. In the clock after a step 3 (or after frame start) the next block's
position is derived from the current tag and the store is read at its
column. In the following clock the QP is taken from the slice column's ring
(``QP_INIT`` for the first eight blocks of a slice), and the k word becomes
the store word or, in block row 0, the default k of that QP. Both are loaded
at step 3 of the current block, which fires at least three clocks after the
read, so the step loop sees registers only. Every parsed block carries its
QP on ``sch_dblk_if`` and the k of each group in ``code.comp[c].k``, for
every mode, so a midpoint or two-color block shows the k it passes on.

The k that a block leaves is formed one clock after each group's values are
decoded. The group's sum of mapped levels saturates at 16 bits, which gives
the same ``N + 3`` limit. The word is written two clocks after the block's
step 3, and a read always falls one clock after a step 3, so the two never
share a clock.

Rate control follows the block costs in three stages as the blocks leave
assembly: the fullness update (from ``T`` at block 0 of the slice, clamped
to 16 bits), the count of thresholds passed, and the table read limited to
``QP_MAX``. The result is written to entry ``n mod 8`` of the slice column's
ring, which block ``n + 8`` reads at least six blocks later. The timing of the
unit is listed in the following table.

=================================  ========================================
Event                              Clock
=================================  ========================================
k store read, next QP from ring    1 and 2 after step 3 of the block before
Next k and QP in use               Step 3 of the block before
k word written                     2 after step 3 of the block
Fullness, threshold count, ring    2, 3 and 4 after step 3 of the block
=================================  ========================================

Levels are parsed in 16 bits. A block on ``sch_dblk_if`` carries the low 14
bits of each level in ``sch_val_t`` and the top two bits beside the code in
``high``. Only corrupted 10-bit data with ``k`` of 12 or 13 parses a level
above 14 bits. The k context, the code lengths, the cost and the QP use the
full value as well.

8.5 Reconstruction
------------------

Reconstruction rebuilds every mode bit for bit as the slice format
specification defines it. A block passes the stages in the following table.
Each stage holds one block, and a block moves on when the stage after it is
empty.

==================  ===================================  ==================================
Stage               Holds                                Work
==================  ===================================  ==================================
Input               Parsed block with the bit depth,     Waits for the window to align
                    rate and frame width of its frame
Block stage         The fields of the block's mode:      Dequantization and inverse Haar,
                    levels, line above and predictor     block-prediction reference and
                    errors (DPCM), Haar outputs          residual, DPCM predictor errors
                    (transform) or samples (others)      on Y
Wavefront line 0    Block record and its step, with      Inverse core transform, rounding,
                    DPCM steps or finished samples       predictor choice and DPCM steps
                                                         on the load, then line 0 two
                                                         columns a step
Wavefront line 1    One column pair from line 0          Line 1 one step behind line 0
Output              Finished block                       ``pix`` and ``rec``, two RAM
                                                         writes
==================  ===================================  ==================================

Every block spends four steps in the wavefront, one step a clock, whatever
its mode. In step ``p`` line 0 rebuilds columns ``2p`` and ``2p + 1``, and line 1
rebuilds the same columns in the next step, so line 1 of a block finishes
while line 0 of the next block starts. A DPCM block chains two samples per
line and clock. A block of another mode carries its finished samples through
the same steps, so the left-neighbour registers always hold the last column
of the block before in coding order. That block is the left neighbour in the
slice except at the slice's first block column, where ``a`` and ``c`` are
replaced by ``b``. The wavefront stops only when line 1 finishes a block while
the output register is still full.

The two samples of a line form the loop of the wavefront, because the second
takes the first as its left neighbour ``a`` in the same clock. To keep that
loop short, the levels are turned into dequantized steps ``q 2^s`` on the
load, saturated to 12 bits, which changes no sample because a prediction in
range plus 2047 or minus 2048 always clamps. A sample then compares ``a``
with four thresholds, summed beforehand from ``b``, ``c`` and the step, which
decide the clamp of the prediction and that of the sample, and adds one such
sum to ``a`` (``dpcm_sample`` of the reconstruction package). The predictor
select, its offsets and both clamps are thereby settled beside the path of
``a``, and the second sample meets one adder and a comparison behind the
first. The saturation is exact for every level and every shift up to 10
(QP 19). The form is checked against ``dpcm_predict`` and an integer
``clamp(pred + q 2^s)`` on random chained sample pairs with levels of up to
16 bits at the ends of the ranges (``make run-dec_recon_sample``). On every
step of the unit tests the wavefront's checker compares both lines with
``dpcm_predict`` and a plain clamp, and it asserts the bound on the shift.

In the flat run of ``make synth`` (section 12) the line 1 step, from ``l1`` to
``line1``, missed 12.5 ns by 0.35 ns when each sample still chose its
predictor, clamped it and added the shifted level behind the left neighbour.
With the thresholds the wavefront is no longer among the four latest paths
that the run reports.

The rate-control QP on ``dblk.qp`` sets the shifts of every mode. The block QP
on ``rec.qp`` is ``QP_MAX`` for midpoint, 0 for two-color and the rate-control
QP otherwise. In the build without block prediction a block-prediction block
is given the component midpoints, and ``bp_unsupported`` pulses with its
``rec`` pulse.

Levels arrive as 16-bit mapped values, the 14 bits of ``sch_val_t`` joined
with the two of ``high``, and are unmapped on the take. The dequantization and
the inverse transform of reconstruction are two bits wider than those of the
encoder's transform package, so a transform block with a level above 14 bits
is rebuilt as the slice format specification gives it. Block prediction limits
each level to the range of ``sch_level_t`` before it rebuilds, which changes
no sample, because a component spans fewer than 2,048 values and a step that
large always clamps. ``make run-dec_recon_wide_levels`` rebuilds 328 blocks
with such levels from corrupted 10-bit slices (144 transform, 109 DPCM and 75
block-prediction blocks) and compares every pixel with the model.

8.6 Line pair above
-------------------

The line store holds one block row of the frame, two lines of 240 block
columns. Word ``2c + l`` holds line ``l`` of block column ``c``. A finished block
writes its two lines in the two clocks after it enters the output register,
and writes take the single port first.

Block prediction with an offset of -16 to +15 reads block columns ``c - 2`` to
``c + 2`` of the row above, and the two on the left have already been
overwritten by the row being rebuilt. A window of these five block columns is
therefore kept in registers. It shifts one block column a clock. In every block
row but the frame's first the columns come from a queue of three block
columns, while the frame's first row and the places past the frame's right
edge shift in placeholders. Each block row shifts in its columns and then
two placeholders. A block in column ``c`` leaves the input stage once column
``c + 2`` has entered the window. After the last block of a row the window
starts the next row, which takes three shifts before its first block aligns.

A reader fills the queue from the RAM, one line a clock in the clocks without
writes. It reads block row ``r - 1`` for every block row ``r >= 1`` of the
frame and takes a column only after the block in it has been written in the
current frame, which it tells by a count of written blocks and a frame
toggle. The reader starts with the first block of a frame. Three columns are
the fewest that let a row start without a stall, because the first block of a
row needs three columns at once while the last two blocks of the row before
free only two reads.

The window supplies the neighbours of every mode. Block prediction clamps
its reference column to the slice in window coordinates, and the first block
row of a slice uses the midpoints. DPCM chooses its predictor from the errors
on the line pair above, with predictor 1 in the first block row. The
transform predicts each half from line ``P1`` of the window.

8.7 Reconstruction rate
-----------------------

The measured rates and latency are listed in the following table. Each
figure comes from the named unit test, which fails when the rate falls below
one block per four clocks.

===================================  ==========  ============  ==========================
Content                              Blocks      Cycles        Test
===================================  ==========  ============  ==========================
DPCM in every block, 30 slices of    1,920       7,685         ``dec_recon_rate_dpcm``
64 pixels per row, 10 bpp
Every mode, the same geometry        2,880       11,526        ``dec_recon_rate_mixed``
One slice of 64 pixels per row,      288         1,158         ``dec_recon_rate_lone``
10 bpp
Slices of 64 and 8 pixels per row,   324         1,302         ``dec_recon_rate_pair``
10 bpp
===================================  ==========  ============  ==========================

In all four tests the first block of a frame is valid on ``pix`` 9 clocks
after its take, of which three are the window's shifts. A block in block column ``c`` of row
``r`` needs block column ``min(c + 2, C - 1)`` of row ``r - 1`` in the window,
where ``C`` is the frame width in blocks, and that column is read only once
its block is written. That block lies ``C - 2`` blocks earlier in coding
order. At most four blocks lie between the input stage and the RAM write, so
with ``C >= 8`` (a legal frame is at least 64 pixels wide) it is always
written in time, also while the output is held. A narrower frame would stall
in the input stage, waiting for the window.

8.8 Output
----------

The output writes each block as two ring words
and reads the ring in raster order, reads taking the port first. It holds the
first block row of a frame until the whole row is in, so that its two lines
leave at one beat per clock.

8.9 Storage
-----------

The stores of the parser and of reconstruction are listed with their bits and
the entries they read and write in a clock. A store is placed behind
``sch_ram_sp`` when it reads or writes at most one entry a clock and holds
4,096 bits or more, the size at which the RAM wrapper turns to macros. Every
other store is kept in flops. The stores of the parser are given in the
following table.

========================  =========================  ============================  ==============================
Store                     Bits                       Access per clock              Placed in
========================  =========================  ============================  ==============================
Read buffer               524,288 (2 x 1024 x 256)   One line written and one      Eight 1024x64 macros
                                                     read, in different banks
Context store             32,768 (512 x 64)          One word written or read      One 512x64 macro
                                                     by the job
k context                 12,288 (256 x 48)          One word written or read,     One 256x48 macro
                                                     never both
Fetch column state        3,616 (32 x 113)           Every column read, three      Flops, because of the ports
                                                     updated
Context banks             1,842 (3 x 614)            A lookup reads any bank, a    Flops, because a whole context
                                                     segment end and the job       loads in one clock
                                                     write one each
Running context           614                        Read and written whole        Flops
                                                     every step
Lookahead buffers         3,168 (3 x 1,056)          Front shifted, one line       Flops
                                                     placed in any
Parsed step record        525                        Written whole every step      Flops
Block assembly            944                        A quarter of the levels       Flops
                                                     written every step
Block queue               2,112 (2 x 1,056)          One block in, one out         Flops, under 4,096 bits
QP ring                   1,280 (32 x 8 x 5)         One entry read, one written   Flops, under 4,096 bits
                                                     per block
Fullness and count        640 (32 x 20)              One column read and written   Flops, under 4,096 bits
                                                     per block
Landing and held lines    1,024 (4 x 256)            The line being joined and     Flops
                                                     three held lines
========================  =========================  ============================  ==============================

The stores of reconstruction are given in the following table.

========================  =========================  ============================  ==============================
Store                     Bits                       Access per clock              Placed in
========================  =========================  ============================  ==============================
Line store                131,072 (512 x 256)        One line written or read      Four 512x64 macros
Window                    2,560 (5 x 512)            Every sample read, one        Flops, because of the ports
                                                     column shifted in
Column queue              1,536 (3 x 512)            One line written, one column  Flops, under 4,096 bits
                                                     read
Input stage               928                        One block loaded whole        Flops
Block stage               2,225                      One block loaded whole        Flops
Wavefront line 0          986                        One block loaded, one column  Flops
                                                     pair read every step
Wavefront line 1          324                        One column pair loaded        Flops
                                                     every step
Finished lines            512 (2 x 256)              One column pair written in    Flops
                                                     each every step
Output register           627                        One block loaded whole        Flops
========================  =========================  ============================  ==============================

The remaining flops are pipeline stages that move a whole block or context in
one clock, and arrays whose reads reach more than one entry a clock. The
block stage and line 0 hold only the fields of the block's own mode in one
shared body (section 8.5), the ``rec`` outputs read the ``pix`` output
register, and the next segment's context stays in its bank until the switch
(section 8.3).

9 Ordering Interlock
====================

The agent enforces the slice-row ordering of the interface datasheet, section
3.5. It keeps one queue of open slice rows for the encoder and one for the
decoder, four rows each. A row enters the encoder queue with the first data
or zero burst of the row that the agent passes, and the decoder queue with the
first read. ``WrRowEnd`` or ``RdRowEnd`` marks the row's end with the count of
bursts issued before it. The oldest row leaves once it is marked and the
completed bursts (write responses or last read beats) reach that count. The
8-bit counts stay within half their range of each other, so the sign of
their difference orders them.

A write that starts a row is held while the decoder queue holds the row, while
a read claims the same row in the same clock, or while the encoder queue is
full. A read that enters a row is held while the encoder queue holds the row
or the decoder queue is full. When both claim the same row in one clock, the
read goes first. A read held by the encoder raises ``dec_wait``.

10 Builds
=========

The three builds of the interface datasheet, section 3.8, differ only in the
parameters ``SCH_HAS_10BIT`` and ``SCH_HAS_BP`` of ``sch_top``, and the sample
widths are the same in all of them. With ``SCH_HAS_10BIT`` low, every unit
that reads the bit depth ties its 10-bit select low, and the legality check
refuses 10-bit formats. With ``SCH_HAS_BP`` low, the block-prediction
evaluator is not instantiated, the neighbourhood store offers it nothing, the
decision never allows a block-prediction candidate, and reconstruction gives
a block-prediction block the midpoints and pulses ``bp_unsupported``. The
parser parses block-prediction blocks alike in every build. Both parameters can be read in the ``BUILD`` register.

11 Mode Decision Loop
=====================

11.1 Schedule
-------------

The DPCM evaluator and the decision run every block through one fixed
schedule. The decision launches a block when the cost and distortion of
every non-DPCM candidate of the block are in its banks, where those of the
transform and block-prediction candidates may also arrive in the launch
clock (section 11.5), the evaluator holds the block's neighbourhood,
the code queue has room for the block and every block still in flight, and
the last launch is at least four clocks old. Offsets count from the clock
after the launch. A launched block never stalls, so every value of a block is
found at a fixed offset. A register loaded at offset k holds the block's value
from offset k + 1 to k + 4 at least, and holds it until the next block's
offset k. The steps of both units are listed in the following table.

======  ==========================================  ==========================================
Offset  DPCM evaluator                              Decision
======  ==========================================  ==========================================
-1      Queue head moves to the line 0 registers    Launch, tag, QPrc and lambda from the
                                                    midpoint bank
0       Line 0, columns 0 and 1                     lambda R per candidate, R_f (NB - n - 1),
                                                    rule 1, cost cap and build
1       Line 0, columns 2 and 3; line 1, columns    J = 16 D + lambda R per candidate,
        0 and 1                                     B - T - R_f (NB - n - 1)
2       Line 0, columns 4 and 5; line 1, columns    Order of every pair of candidates by J and
        2 and 3                                     tie order; U and room for both choices
                                                    of the block before
3       Line 0, columns 6 and 7; line 1, columns    Best non-DPCM candidate W for both choices,
        4 and 5                                     column 7 of each, read from the
                                                    evaluators' holds, to the evaluator
4       Line 1, columns 6 and 7                     Choice of the block before selects W, U and
                                                    the room; code of W written into the
                                                    block's code queue slot, its
                                                    reconstruction and k copied; retire pulse
                                                    to every candidate; candidate banks freed
5       Lengths and distortion of the last          None
        columns, hypothesis of the block selected
6       Result held for the decision                lambda R of DPCM, rules 1 and 2 and cost
                                                    cap of DPCM, fullness for both choices
7       None                                        DPCM against W, decision registered; QPT
                                                    of both fullness values
8       None                                        DPCM code written over the slot when DPCM
                                                    wins, slot counted; slice contexts written
9       None                                        ``rec`` and ``fb`` pulses
======  ==========================================  ==========================================

At full rate the next block launches at offset 3, so its offset 0 is offset 4
of the block before. The evaluator holds up to four blocks in its queue,
because it takes a block together with the other evaluators and starts it
only once their candidates are in, up to 12 clocks later. Each non-DPCM
candidate has two banks of offered flag, cost and distortion, used by
alternate blocks, its code and reconstruction wait in the evaluator
(section 11.5), and the code queue holds three blocks. The feedback pulse of a block comes at most 12 clocks after the
arrival of its last non-DPCM candidate, unless the block before leaves later
than eight clocks after that arrival, and then four clocks after the pulse of
the block before. A full code queue delays the launch.

11.2 Left-Neighbour Hypotheses
------------------------------

The left neighbour of a DPCM block is column 7 of the block before it in
coding order, except at a segment start, where the substitutes of the slice
format specification apply. That column is known only once the block before
is decided, so the evaluator runs every block under two hypotheses side by
side. Hypothesis A takes the DPCM reconstruction of the block before.
Hypothesis B takes the best non-DPCM candidate W of the block before, chosen
by the decision rules and tie order with DPCM left out. Each hypothesis
computes three components, two lines and two columns per clock, so 24
quantize-reconstruct steps run in parallel with at most two chained per line.
Line 1 runs one clock behind line 0, because its upper neighbours are the
line 0 samples of the same hypothesis.

Launches are at least four clocks apart and a decision is registered at
offset 7, so the decision of block N - 1 is known at offset 4 of block N, and
the latest decision is still that of block N - 1 at offset 5. At offset 4 the
evaluator takes line 0, column 7 of the hypothesis that holds for block N (A
when block N - 1 chose DPCM) as the left neighbour of hypothesis A of block
N + 1. It takes column 7 of the matching W of block N as the left neighbour
of hypothesis B. Line 1, column 7 follows at offset 5 in the same way. When
block N + 1 starts right behind block N, the selection is a 2:1 multiplexer
in front of its first step, otherwise held copies are used. The same choice
selects the cost, distortion, code and reconstruction of DPCM at offset 5.

The loop from a decision through the last reconstructed column to the next
decision therefore closes in four clocks per block: the decision of block
N - 1 at offset 7 of that block chooses the left neighbours of block N + 1 at
its offset 0 and the DPCM result of block N at offset 5, and block N is
decided at its own offset 7.

11.3 Budget and Fullness
------------------------

Rule 2 of the decision depends on U, the bits used before the block, and so
on the cost chosen for the block before. When both blocks belong to one
slice, that cost is known at offset 7 of the block before, which can be
offset 3 of the block. The decision therefore forms U and the room of rule 2
at offset 2 for both possible costs of the block before (its DPCM cost or the
cost of its W), forms W for both rooms at offset 3, and selects with the
decision of the block before at offset 4. When the block before belongs to
another slice, U is read from the slice context, and both rooms are the same.
A first block of a slice starts from U = 0 and F = T.

The fullness F_n is formed at offset 6 for both possible costs of the block
itself, and QPT of both is taken at offset 7. The decision selects F_n and
``qp_ahead`` at offset 8 and writes U and F of the slice column. The cost cap
of the format allows a transform, DPCM or block-prediction candidate only
when its cost is at most ``cost_cap`` of the rate. It is applied with rule 1
to the non-DPCM candidates at offset 0 and to DPCM at offset 6.

11.4 Timing
-----------

The loop path of the evaluator runs from the decision of the block before
through the hold and hypothesis multiplexers of the left neighbour and two
chained samples. The sources and upper neighbours of a step are registered a
clock ahead, so the step starts from registers. Each sample forms its residual ``x - pred`` with a single
adder behind its left neighbour, because the other operands of the predictor
are summed beside it and the clamp of the prediction becomes a comparison
made in parallel (``dpcm_error`` of the prediction package). The
reconstruction is then ``clamp(x - r)``, where the remainder ``r = e - q 2^s``
depends only on the low ``s`` bits and the sign of the residual
(``pow2_remainder``). The second sample of a clock adds that remainder last
(``dpcm_error_after``). The level ``q`` itself, the code lengths and the
squared errors are formed from the registered residuals in the clock after
the step. The lambda products are registered on their own at offsets 0 and
6, and every J comparison reads registered operands.

The fast form is checked against ``dpcm_predict``, ``quant_pow2`` and
``recon_pow2`` on random sample pairs at the ends of the ranges
(``make run-dpcm_step``), and on every step of the unit tests by an assertion
of the evaluator's checker.

The figures measured by the unit tests are given in the following table.

==================================  ==============  ======================
Figure                              Result          Measured by
==================================  ==============  ======================
Clocks per block at full rate       4 (target 4)    ``make run-loop_rate``
Feedback after the last candidate   at most 11      ``make run-loop_rate``
                                    (target 12)
==================================  ==============  ======================

11.5 Candidate Hand-off
-----------------------

The decision needs only the offered flag, cost and distortion of a candidate
to rank it. Code and reconstruction are needed for column 7 of W at offset 3
and for the copy of W at offset 4, and never for a losing candidate, so they
are not copied into the decision. ``sch_cand_if`` therefore carries two
parts.

* Score: ``valid``, ``ready``, ``tag``, ``qp``, ``offered``, ``distortion``
  and ``cost``, one valid and ready transfer per block and candidate in
  block order, as before. The decision takes it into one of two banks (the
  midpoint and two-color candidates first into queues of two scores).
* Payload: ``code`` and ``recon`` driven by the evaluator, and ``retire``
  driven by the decision. ``code`` and ``recon`` show the payload of the
  oldest candidate whose score the decision has taken and not yet retired.
  They must hold it from the second clock after the later of its score
  transfer and the retire of the candidate before, until its own retire.
  ``retire`` is a one-clock pulse at offset 4 of every launched block, on
  every present non-DPCM candidate, offered or not, and is never given for a
  candidate that has not been taken. Absent candidates see it low.

Each evaluator keeps its output register and adds one shared hold stage
(``sch_cand_hold``) behind it. The output register offers its score as soon
as the candidate is complete. Once the score is taken and the hold has room
(or, for a hold of one entry, is retired in the same clock), the payload
moves into the hold, and the output register may load the next candidate at
that edge. Until then the output register keeps the candidate and stalls the
evaluator, as a full bank did before. The hold keeps the payload until
``retire``. The transform and block-prediction evaluators have holds of one
entry, so each keeps at most two payloads, in the output register and in the
hold, where there were three before (the output register and two banks).
Their stages stop only while a finished candidate, or a transform component,
waits in the last stage for the output register, so a candidate that waits
in the output register for the retire of the block before costs no clock
while bubbles pass. The midpoint evaluator keeps its compact output
register (pixels, rate, two-color flag) and a hold of two compact
entries. Its midpoint and two-color codes and
reconstructions are formed from the head of the hold, as they were from the
output register. Its payload moves when both scores are taken, and both
candidates are retired together. The map and second color of the two-color
code are not held, because they follow from the pixels, so they are formed
again at the head of the hold. The DPCM result keeps its fixed offsets on
``sch_loop_if``, unchanged.

The decision keeps no code of its own outside the code queue. Every
launched block owns a slot of the queue from its launch, because the launch
waits for room for every block in flight. The code, tag, QP and cost of W
are written into the block's slot at offset 4, and the DPCM code, QP and
cost replace them at offset 8 when DPCM wins. The slot is counted at offset
8, and only counted slots are shown to the coder, which registers the head
as it takes it. The k that an adaptive W leaves is formed at offset 4 and
kept with the reconstruction of W until offset 8, where the ``rec``
register takes the chosen reconstruction.

The payload of block N is in its hold from offset 1 at the latest: its score
is taken no later than the launch clock, and block N - 1 is retired at its
offset 4, at most offset 0 of block N, and the payload moves in the later of
those two clocks. It stays until the retire at offset 4, so offsets 3 and 4
read block N.

At full rate the block-prediction evaluator sets the pace of the hold. With
block N launched at L, block N - 1 is retired at L + 1, and only then can
block N leave the output register for the hold. The next candidate reaches
the last stage four clocks after block N reached the output register, so
block N may reach it no earlier than L - 2 without stalling the evaluator.
A candidate whose score is taken in the launch clock counts as present for
the launch (its bank is written at the launch edge and read from offset 0),
so block N may reach the output register as late as L, which leaves a window
of three clocks. This bypass holds for the transform and block-prediction
candidates, while the midpoint and two-color scores come from their queues,
which run ahead. The transform output register fills with Y, Co and Cg over
three clocks and then passes the rest slot, so block N must leave it in the
clock after it fills. Block N - 1 is retired at L + 1, so block N may fill
the output register at L and no earlier without stalling the evaluator, and
the bypass takes its score in that clock. A transform evaluator that runs
ahead is held back to that point, and then runs at full rate without a
stall. Launches thus stay four clocks apart, and the loop of section 11.2 is untouched: the
decision of block N - 1 is still registered at its offset 7 and reaches the
evaluator at offset 4 of block N.

Synthesized alone through its flat-port wrapper, the decision went from
25,666 to 9,478 registers with this hand-off, while the transform,
block-prediction and midpoint evaluators gained 1,318, 1,259 and 2,260. The
midpoint evaluator and the decision synthesized together, where the constant
fields of the midpoint and two-color codes fall away, went from 20,418 to
13,470 registers.

Writing W straight into its code queue slot, cutting the code queue to
three entries and the midpoint hold to two, and forming the map and second
color from the held pixels took the decision alone from 9,478 to 7,726 registers
(``make synth SYNTH_TOP=sch_decide_pnr``) and the midpoint evaluator alone
from 4,243 to 2,972 (``make synth SYNTH_TOP=sch_ev_mp_pnr``), with the
slack positive in every run.

The cases that bend the schedule behave as follows.

* A late candidate or one out of step with the others only delays the launch,
  as before. Its payload moves in the clock its score is taken or in the
  clock the candidate before is retired, whichever is later.
* A full code queue delays the launch, and with it the retire, so the
  evaluators stall on full output registers as they did on full banks.
* The midpoint evaluator's hold has two entries, so with the output register
  it keeps three payloads, one fewer than the scores the decision can hold
  for it (two queued and two banked). A fourth block then waits in the
  output register until the oldest is retired, and the evaluator stalls
  behind it. A launched block still finds room, because only the block
  before it can be held unretired at its launch.
* A reset clears the scores, banks, holds and offsets of every unit in the
  same clock. A block launched before the reset is never retired after it,
  and a hold holds nothing after it.

The decision's checker asserts that ``retire`` comes at offset 4 of every
launched block on every present candidate and never on an absent one, that
no ``retire`` comes without a launched block, that ``code`` and ``recon`` are
unchanged from offset 3 to the retire, and that the retired code of an
offered candidate has the candidate's mode. It also asserts that W is
written only into a slot beyond the counted ones and that slots are counted
in block order. The hold stage's checker
(``sch_cand_hold_chk``) asserts that the output register keeps its candidate
until the payload moves, that each score is offered until it is taken and
only once, that a payload moves only after all its scores are taken, that a
retire finds a payload held, and that the held payload stays unchanged until
its retire.

12 Size and Timing
==================

The whole default build was synthesized at the slow corner with ``make
synth``. Built flat it has 1,015,059 cells, of them 101,851 registers, and
19.11 mm² with 29 SRAM macros, and it meets 12.5 ns with 0.10 ns to spare by
the layout estimate. The latest path runs from the decision's ``last_dpcm``
into a line 0 step register of the DPCM evaluator (section 11.4). A run of
the same RTL without the parser's read-ahead limit missed by 0.07 ns on the
same path, and an earlier one with a read buffer of 1024 lines and no
read-ahead limit met by 0.01 ns with the latest path inside the parser's
demux. Before the parser's read order,
read banks and larger read buffer the flat build had 1,003,469 cells and
101,386 registers and met by 0.08 ns, with the latest path inside the
parser's demux, from its running context ``current`` to a bank of the context
store. Before the parser's third lookahead buffer, four-line buffers and larger read buffer it
had 996,628 cells and 99,623 registers and met by 0.005 ns, with the latest
path inside the reconstruction, and in the run before the repairs of the
release 1.0 review it met by 0.02 ns, with the latest path from the
decision's ``last_dpcm`` into a line 1 step register of the DPCM evaluator
(section 11.4). Paths that
missed the clock in earlier runs were rebuilt. The line 1 step of the
reconstruction's DPCM wavefront missed by 0.35 ns until its samples were
rebuilt from thresholds (section 8.5). The DPCM evaluator's stage select
missed by 0.28 to 0.48 ns until it was copied per hypothesis and component,
and its segment start flag missed by 0.44 ns until it was copied the same
way. The block-prediction evaluator missed by 0.41 ns from ``best_key`` to
``q1_level`` until that path got a stage of its own (section 12.2).
Synthesis stops working on a path once it meets the clock, so these figures
say little about the margin of a path. Runs of nearly the same RTL gave
between +0.01 and +0.25 ns.

The storage of the design was then cut where state was held twice or was
wider than its use: the line pair above in four macros instead of eight
(section 5.1), the mux word queues and the zero queue in SRAM (section 7),
the parser's segment-end context and the reconstruction stages (section 8),
the candidate hand-off (section 11.5), and the evaluators (section 12.2).
Before these cuts the flat build had 1,058,752 cells, 126,566 registers and
19.41 mm² with 28 SRAM macros, and met 12.5 ns by 0.20 ns. The aim was at
most 100,000 registers, which the flat build met until the parser's lookahead
repair added 1,763 and its read path repair 465 more.

The size of each unit comes from a second run of the same RTL, ``make
synth`` with ``SYNTH_KEEP`` set to the fourteen modules of the following
table. Keeping every unit as a module of its own gives up optimisation
across the borders. Column "after" comes from a run of the present RTL, after
the cuts and after the repairs of the parser lookahead, the format hold and
the reset outputs and after the parser's lookahead and read path changes,
which has 1,029,589 cells in all and misses 12.5 ns by 0.20 ns, with the
latest path from the decision's ``last_dpcm`` into the DPCM evaluator. A run
of the RTL before the parser's read-ahead limit met by 0.04 ns with the
latest path inside the reconstruction, and the run before the read path
change met by 0.04 ns on the decision's path. The run before the cuts had 1,072,478 cells and met by 0.25 ns. Area
is in mm², and the macros are counted in the area.

==============  ==========  ==========  ==========  ==========  =======  =======  =======  =======
Unit            Cells       Cells       Registers   Registers   Area     Area     Macros   Macros
                before      after       before      after       before   after    before   after
==============  ==========  ==========  ==========  ==========  =======  =======  =======  =======
sch_regs        17,520      17,601      3,259       3,260       0.29     0.29     0        0
sch_ingest      19,608      19,678      3,876       3,876       0.94     0.94     4        4
sch_enc_nbr     41,601      37,474      6,984       6,165       1.92     1.26     9        5
sch_ev_mp       15,281      19,851      1,959       2,948       0.22     0.30     0        0
sch_ev_xform    71,768      73,248      9,080       9,754       1.03     1.07     0        0
sch_ev_bp       171,167     167,675     17,641      12,291      2.31     2.06     0        0
sch_ev_dpcm     106,982     104,706     9,277       8,842       1.37     1.34     0        0
sch_decide      83,318      48,036      17,252      6,782       1.44     0.72     0        0
sch_ent_enc     12,906      12,791      1,621       1,621       0.18     0.18     0        0
sch_mux         199,469     179,574     26,303      17,686      3.13     2.67     1        2
sch_fm_agent    9,694       9,718       1,633       1,633       0.15     0.15     0        0
sch_dec_parse   147,135     168,260     14,974      16,113      2.75     4.49     6        10
sch_dec_recon   167,649     162,422     11,594      9,467       2.64     2.51     4        4
sch_dec_out     7,547       7,564       1,482       1,482       1.18     1.18     4        4
Total           1,071,645   1,028,598   126,935     101,920     19.54    19.16    28       29
==============  ==========  ==========  ==========  ==========  =======  =======  =======  =======

The midpoint, transform and block-prediction evaluators grew by the holds
that now keep their candidates' code and reconstruction until the decision
retires them, and the decision lost its banks of every candidate's payload
(section 11.5). The mux holds per-substream word queues of 24 and 8 words
(section 7.3) and two banks of a ten-line window (section 7.4), and its
stores are listed in section 7.9. The parser keeps its demux contexts in one
512x64 SRAM (section 8.3), its read buffer in eight 1024x64 macros (section
8.1) and its fetch context, whose every column is read in a clock, in flops. The stores of the parser and reconstruction are listed in
section 8.9.

12.1 Layout of the Units
------------------------

The design is far past 40,000 cells, so ``make pnr`` lays it out unit by
unit. Each of the fourteen units is synthesized as its own top through a
wrapper in ``syn/pnr/`` that brings its interface ports out flat, then placed
and routed with the stock OpenROAD flow from one configuration and
``syn/sch_top.sdc``. The cells fill 40% of the core, and the pins may take
every track of the edges. The SRAM macros of a unit are those that its netlist
holds. The flow's macro placer places them with a halo of 40 µm, and they get
a grid of their own on Metal5 that joins their supply pins to the TopMetal1
stripes.

Every port has a maximum delay of 30% of the period. The minimum output delay
is 0, and the minimum input delay is the clock insertion delay
``clock_insertion`` of the constraints, 0.18 ns. An input of a unit is driven
by a flip-flop of another unit on the same clock tree, so it cannot change
before the clock reaches that flip-flop. The check of each layout reports the
earliest clock at its flip-flops at the fast corner (column Clock of the
results below), and the value lies below the smallest of these, 0.222 ns in
``sch_ent_enc`` (0.19 ns in an earlier run of ``sch_fm_agent``). The SRAM
macros are left out of that figure, because their read data leaves them more
than 2 ns after their clock. The clock reaches the flip-flops of the larger
units later (0.96 ns in ``sch_enc_nbr``), so for them the value is conservative,
but one value holds for every unit whether or not the clock tree of the chip
balances them. A unit whose earliest flip-flop clock lies below the minimum
input delay fails its check. With a minimum input delay of 0, as before, hold
repair dominated the large units and added 43,281 hold cells in
``sch_decide``.

The repair keeps a hold margin of 0.2 ns, as the PDK needs, and a setup
margin of 0.05 ns. The units that depart from these settings are listed in
the following table.

================  =========  =================  ============  ===========
Unit              Core fill  Pin spacing        Setup margin  Hold margin
================  =========  =================  ============  ===========
sch_decide        13%        every other track  0.20 ns       0.30 ns
sch_enc_nbr       14%        every other track  0.05 ns       0.20 ns
sch_ev_bp         40%        every other track  0.05 ns       0.20 ns
sch_ev_dpcm       40%        every other track  0.05 ns       0.20 ns
Every other unit  40%        every track        0.05 ns       0.20 ns
================  =========  =================  ============  ===========

Pins on neighbouring tracks leave Metal2 spacing faults that the router cannot
clear. ``sch_decide`` has 10,947 ports, and with its pins on every track the
router was left with about 1,070 faults at the pins of the left edge. Its
storage has since become smaller, and at the fill of 25% used before, its pins
on every other track needed a die perimeter of 10,509 µm where the die had
7,748 µm. ``sch_enc_nbr`` has 12,665 ports. A run with its pins on every track
and a fill of 40% still had about 1,900 faults after five iterations of
detailed routing, nearly all at the pins of the left and bottom edges. On
every other track its pins need edges of about 2,900 µm. ``sch_ev_bp`` routed
without a fault with its pins on every track until the single-copy window made
its core smaller, after which about 690 faults stayed at the pins of its
bottom edge through ten iterations. The runs with faults were stopped.

A run of ``sch_decide`` on its RTL before the storage cut missed setup at the
slow corner by 0.014 ns, from the port ``loop_distortion`` to the register
``loop.last_dpcm``. Its repair had put three hold cells (1.73 ns) on the
shared end of that path for the short paths into the same register, so the
repair of that unit keeps a setup margin of 0.2 ns. That run added 30,747 hold
cells, against 43,281 with a minimum input delay of 0 and a hold margin of
0.05 ns. On its present RTL, with a hold margin of 0.2 ns, it missed hold by
0.074 ns at the slow corner and by 0.007 ns at the fast corner, from the port
``loop_code`` to the register ``slot[0]``, whose clock arrives 1.40 ns after
the edge at the slow corner. Its hold slack had fallen by 0.27 ns from the
repair to the routed layout. With a hold margin of 0.4 ns it met hold by 0.30
ns but missed setup at the slow corner by 0.136 ns, from the same port through
five hold cells to the register ``fb.k``. Its repair therefore keeps a hold
margin of 0.3 ns, with which it met both and added 18,539 hold cells.

The results of ``make pnr`` are listed in the following table, one row for
each unit (``make pnr-<unit>``). Cells are the placed standard cells, with the
clock tree and the buffers and hold cells of the layout, but without fill and
decap cells. The area is that of the cells and macros, the utilisation is
that area over the core, and slack is given in ns against the 12.5 ns clock.
Clock is the earliest clock at a flip-flop at the fast corner, in ns.

=============  =======  =====  =====  =====  =====  =====  =====  =====  =====  ===  ===========  ======
Unit           Cells    Area   Die    Util.  Setup  Hold   Setup  Hold   Clock  DRC  Equivalence  Result
                        (mm²)  (mm²)  (%)    slow   slow   fast   fast   fast
=============  =======  =====  =====  =====  =====  =====  =====  =====  =====  ===  ===========  ======
sch_regs       21,067   0.310  0.771  43.9   1.342  0.270  3.613  0.158  0.234  0    proved       passed
sch_ingest     24,735   0.980  2.447  42.0   1.412  0.062  3.615  0.036  0.452  0    proved       passed
sch_enc_nbr    63,936   1.548  9.557  16.6   0.116  0.315  3.397  0.137  0.963  0    proved       passed
sch_ev_mp      25,651   0.354  0.851  45.1   1.568  0.366  4.491  0.146  0.261  0    proved       passed
sch_ev_xform   86,665   1.206  2.923  43.1   1.764  0.310  4.318  0.126  0.343  0    proved       passed
sch_ev_bp      196,590  2.369  5.353  45.7   1.416  0.168  4.089  0.123  0.558  0    proved       passed
sch_ev_dpcm    113,503  1.416  3.432  43.0   0.128  0.320  5.151  0.157  0.431  0    proved       passed
sch_decide     88,991   1.220  6.552  19.2   0.562  0.058  3.593  0.054  0.575  0    proved       passed
sch_ent_enc    15,192   0.210  0.506  46.3   3.152  0.289  4.274  0.176  0.222  0    proved       passed
sch_mux        202,872  2.762  6.746  42.1   0.803  0.343  5.437  0.172  0.641  0    proved       passed
sch_fm_agent   11,793   0.172  0.428  45.2   2.217  0.322  4.497  0.167  0.225  0    proved       passed
sch_dec_parse  197,400  4.771  11.62  41.9   0.255  0.118  3.686  0.071  0.691  0    proved       passed
sch_dec_recon  175,288  2.626  6.443  42.0   0.654  0.065  4.110  0.102  0.437  0    proved       passed
sch_dec_out    11,076   1.224  3.073  41.5   0.339  0.157  3.022  0.141  0.464  0    proved       passed
=============  =======  =====  =====  =====  =====  =====  =====  =====  =====  ===  ===========  ======

A unit passes when every net is routed, the router reports no DRC violation,
no slack is negative at either corner, every timed port has a minimum and a
maximum delay, the earliest flip-flop clock at the fast corner is no earlier
than the minimum input delay, the shapes of each supply net are all joined,
the grid reaches the supply pins of every macro by vias, and both steps of
the proof close. ``sch_ingest`` and ``sch_dec_recon`` hold four 512x64
macros each, ``sch_enc_nbr`` four 512x64 macros and one 256x48 macro,
``sch_dec_parse`` eight 1024x64 macros, one 512x64 macro and one 256x48 macro, ``sch_dec_out``
four 1024x64 macros and ``sch_mux`` one 512x64 macro and one 256x48 macro.

The routed netlist of each unit is proved equal to its RTL in two steps. The
synthesized netlist is first proved equal to the RTL, guided by the inner
stages of the same synthesis run, and the routed netlist is then proved equal
to the synthesized netlist. Both proofs let every register that no reset sets
power up as the netlist chose, and where the RTL leaves a value as x (a FIFO
or memory read past its last entry, a case with no matching arm), the first
step lets the x take any value. That was needed for ``sch_regs``,
``sch_ingest``, ``sch_ev_mp``, ``sch_ev_dpcm``, ``sch_decide``, ``sch_mux``,
``sch_fm_agent``, ``sch_dec_parse`` and ``sch_dec_recon``. A single proof from
the RTL to the routed netlist of ``sch_ev_dpcm`` had given no answer in 30
minutes, while its two steps took 7 minutes and 24 s (``make
pnr-sch_ev_dpcm``).

Every row comes from the present RTL. The row of ``sch_dec_parse`` was laid
out after its read order, its read buffer of two banks and 2048 lines, its
read-ahead limit and its frame end that waits for the fetch. The rows of ``sch_regs``, ``sch_fm_agent`` and
``sch_dec_out`` were laid out after the repairs of the format hold and the
reset outputs. The other units, which these changes left alone, were laid
out before them on the same RTL.

Each layout times its own unit against the port delays of the constraints
alone. A path between two units may therefore use 8.75 ns in each of the two
layouts, 17.5 ns in all, and neither layout sees the wire or the load between
them, because the constraints set no load, drive or input transition. No
layout times these paths. They are timed only by the synthesis estimate of
the whole design (section 12).

``make pnr-gls`` runs unit testbenches on the routed netlists that ``make
pnr`` wrote, with the standard-cell models of the PDK and, for
``sch_dec_out`` and ``sch_dec_parse``, the functional models of the SRAM
macros from the PDK. The simulation is functional with zero delay. No SDF is
read, the specify blocks and timing checks of the models are off, and the
registers start at x until the synchronous reset sets them. Only the default
build was laid out, so only tests with its parameters run. Each testbench
instantiates the unit as its unit test does, and a module of the same name in
``syn/pnr/gls/`` joins the interfaces to the flat ports of the netlist. The
parser's testbench also contains the reconstruction and the output stage,
which stay RTL, so the parser is the only netlist in its tests and its blocks
are checked both where they leave it and as pixels at the output. The outputs
of ``sch_dec_out`` and ``sch_dec_parse`` reach the logic that samples them
1 ns after the clock edge, because the cells switch with zero delay and the
testbench and the RTL sample on the rising edge. The tests (``make
pnr-gls-<test>``) repeat the parameters and seed of a unit test, and their
results on the layouts of the table above are listed in the following
table. The parser's tests ran on its layout of the table above, the others on
the layouts of their units before the parser's change, whose RTL it left
alone.

=====================  =============  =================================  =======
Test                   Unit           Unit test repeated                 Result
=====================  =============  =================================  =======
regs_default           sch_regs       regs_default                       passed
regs_long              sch_regs       regs_long (400,000 random clocks)  passed
dec_out_small          sch_dec_out    dec_out_small                      passed
dec_out_8bit           sch_dec_out    dec_out_8bit                       passed
dec_out_reset          sch_dec_out    dec_out_reset                      passed
dec_out_narrow_rate    sch_dec_out    dec_out_narrow_rate                passed
dec_parse_small        sch_dec_parse  dec_parse_small                    passed
dec_parse_wave_rate    sch_dec_parse  dec_parse_wave_rate                passed
dec_parse_reset        sch_dec_parse  dec_parse_reset                    passed
dec_parse_wide_random  sch_dec_parse  dec_parse_wide_random              passed
dec_parse_triple_rate  sch_dec_parse  dec_parse_triple_rate              passed
dec_parse_paced        sch_dec_parse  dec_parse_paced_frames (384x36)    passed
=====================  =============  =================================  =======

As a probe of these tests, one XOR cell was changed to an XNOR in a copy of
the netlists of ``sch_regs`` and ``sch_dec_out``, and ``regs_default`` and
``dec_out_small`` then failed. On the parser's layout before its change, an
XOR changed to an XNOR in the demux's rate logic failed ``dec_parse_small``,
``dec_parse_wave_rate`` and ``dec_parse_reset``. A changed cell on bit 1 of
the fetch's count of outstanding reads passed those three and failed
``dec_parse_wide_random`` by its cycle watchdog. On the present parser
layout, an XNOR changed to an XOR on bit 4 of column 0's lead in the fetch's
urgent flag passed ``dec_parse_small`` and ``dec_parse_wave_rate`` and failed
``dec_parse_paced`` only on its requirement of a frame that ends with the
agent's queue full. Such a fault only moves reads in time, and no
gate-level test detects it as a fault.

12.2 Evaluator Paths
--------------------

The block-prediction evaluator registers the residual against the chosen
offset in a stage of its own, between the search and the quantizer. The
offset decode and the 32-way window mux behind ``best_key`` left no time for
the quantizer in the same clock. The quantizer stage also takes the
reconstruction from the remainder of the residual, as the clamped difference
of source and remainder, and its error as the source minus that. The
distortion stage therefore starts its squares from a register, and no second
adder rebuilds the samples from the levels. The candidate leaves one clock
later, and a block still enters every four clocks.

The midpoint evaluator rotates its input pixels by one group a clock instead
of selecting the group by its phase, so no phase mux stands in front of its
squares. The transform evaluator takes the inverse Haar step on the levels
ahead of the dequantizer product. The sum and the difference of a group
share their factor and shift, so the result is exact, and the wide sums
leave the inverse core stage. The candidates are unchanged bit for bit, as
the unit tests of the evaluators and the top-level tests check.

Synthesis stops working on a path once it meets the clock, so a unit built
alone shows little of its margin. Each evaluator was built alone through a
flat-port wrapper in ``syn/pnr/`` with ``make synth`` (``SYNTH_TOP`` set to
the wrapper, which is added to ``SYNTH_LIST``). After these changes each met
12.5 ns. Before them each met even with the period of the constraints set to
11.5 ns, so such runs cannot show a margin. The block-prediction path missed
only in runs of the whole design.

Runs of the whole design that time the evaluators alone, with ``make synth``
and ``SYNTH_SDC`` naming a copy of the constraints that adds false paths to
every other unit and to the outputs, give the results in the following
table. Slack is in ns, by the layout estimate.

==========  ===============  ======  =========================================  ======
Period      RTL              Result  Latest evaluator path                      Slack
==========  ===============  ======  =========================================  ======
12.5 ns     Before changes   Met     ``best_key`` to ``q1_level`` (block        +0.02
                                     prediction)
12.2 ns     Before changes   Met     ``best_key`` to ``q1_level`` (block        +0.04
                                     prediction)
12.2 ns     After changes    Met     ``in_pix`` to ``out_dist`` (midpoint)      +0.12
==========  ===============  ======  =========================================  ======

Timed alone, the evaluators can therefore be built with 0.3 ns to spare at
12.5 ns, before these changes as well as after them. The runs show where
synthesis stopped, not the margin that the whole design leaves, and the
per-unit run of section 12 remains the one that found the miss.

After these changes the flat run of ``make synth`` met 12.5 ns by 0.07 ns,
with its latest path inside the DPCM evaluator, and the run that keeps
``sch_ev_bp`` apart (``SYNTH_KEEP=sch_ev_bp``) met it by 0.01 ns, with its
latest path from the decision into the DPCM evaluator. No evaluator path was
among the latest paths of either run.

The block-prediction evaluator was later rebuilt to store each block once. A
block is taken into one of two slots whenever one is free and stays there
until the quantizer stage has read its source pixels. The search, the
reference mux and the quantizer read the slot in place, so the skid
register, the rotating copy of the window in the input register and the hold
register are gone. The search selects the fifteen columns of its phase with
a mux instead. Each slot keeps the lowest key of its own search, so the
search starts a block as soon as the block before has had its four clocks
and never waits for the candidate. The stages from the residual register to
the distortion hold one block at a time, and a block is admitted to them in
the clock in which the block before moves into the output register. The
later stages therefore read the tag, levels, code lengths and reconstruction
in the registers where they were formed instead of copying them along. Of
the data registers, the ready of the candidate enables only the residual
register and the output register. The candidate still leaves 11 clocks after
the search starts. After an idle spell the third block is taken eight clocks
after the first, because it waits for the first block's slot, where the skid
register took it after five. Every later block follows the one before within
four clocks.

Built alone through its flat-port wrapper with ``make synth``
(``SYNTH_TOP=sch_ev_bp_pnr``), the evaluator has 161,037 cells and 11,582
registers, against 171,148 cells and 18,654 registers before, and meets
12.5 ns by 0.02 ns. Its latest path now runs from the phase counter through
the column mux into the line sums. With the period of the constraints set
to 10.5 ns both versions still meet, so these runs cannot tell their
margins apart. The flat run of ``make synth`` with this evaluator has
1,052,282 cells and 120,038 registers, 11,102 of them in the evaluator, and
meets 12.5 ns by 0.01 ns. Its latest path lies inside the DPCM evaluator,
and no block-prediction path is among the paths it reports.

The DPCM and transform evaluators were later cut down to the storage their
schedules need. In the DPCM evaluator, line 1 reads its sources from the
working copy in place, because the next block reloads that copy no earlier
than the clock that reads the last two columns. Residuals are held one bit
and mapped levels two bits narrower than their generic types, and the upper
left sample and the held left neighbours in pixel form. The step results
keep their full width, because a sign bit copied into the top bits would add
load to the left-neighbour select of the loop. Line 1 and the code take k
from line 0 before the next block reloads it, and the cost is summed from
the group lengths at offset 5. The hypothesis of the result is picked by a
register loaded at offset 4, where the decision of the block before is
already the latest one, which takes that fanout off the loop path. The
transform evaluator forms the two half predictions of a block as the block
enters, so its skid and input registers carry two pixels in place of eight
of the line above. It reads k from the block's slot in the last stage, keeps
three slots, as many blocks as lie between its input and output registers,
and holds the reconstruction error one bit narrower. The checkers assert
that no narrowed value loses a bit.

Keeping a started block at the head of the DPCM evaluator's queue until
offset 2, so that its steps read it in place, would have saved about 600
more registers. It takes an entry from the waiting blocks, however, and the
loop then missed its full rate (``make run-loop_rate``), so the queue still
lets a block go at its launch.

Each evaluator was built alone through its flat-port wrapper with ``make
synth``, at 12.5 ns and with the period of a copy of the constraints set to
11.8 ns, before and after these changes. The results are given in the
following table, with slack in ns by the layout estimate.

============  ======  =======  =========  ===========  ===========
Unit          RTL     Cells    Registers  Slack 12.5   Slack 11.8
============  ======  =======  =========  ===========  ===========
sch_ev_dpcm   Before  104,184  9,792      +0.09        -0.32
sch_ev_dpcm   After   99,821   9,357      +0.05        -0.31
sch_ev_xform  Before  79,400   11,247     +0.11        +0.29
sch_ev_xform  After   75,765   10,565     +0.03        +0.26
============  ======  =======  =========  ===========  ===========

The latest DPCM path runs from ``last_dpcm`` or the depth flag into the step
registers of the loop in every run but the one after the changes at
12.5 ns, where it ends in the distortion sum. The latest transform path runs
from ``s5_lifted`` into ``s6_inverse`` in every run, and these changes do not
touch it.

12.3 Gate-Level Runs of the Whole Design
----------------------------------------

``make pnr-gls-top``, which ``make pnr-gls`` runs after the unit tests,
runs the top-level testbench on the netlist that ``make synth`` writes for
the default build. The whole design is not laid out (section 12.1), so the
netlist is that of synthesis. It runs with the standard-cell models of the
PDK and the functional models of its SRAM macros, with zero delay. No SDF
is read, and the specify blocks and timing checks of the models are off.
Neither model sets an initial value, so every register and every word of
every macro starts at x.

The testbench is compiled with ``SCH_TB_NETLIST`` defined. A module
``sch_top`` in ``syn/pnr/gls/`` with the parameters and ports of the RTL
holds the netlist, whose top is renamed in the build folder, and passes its
outputs on 1 ns after the clock edge, as in section 12.1. The protocol
checker of the testbench binds to that module as it does to the RTL. The
checkers of ``rtl/chk/`` are left out, because the modules they bind to no
longer exist in the netlist. Nothing in the design reads the reconstruction
interfaces that the testbench monitors, so synthesis removes them, and the
block checks (mode, QP, reconstruction and error bound of every block) are
off in these runs. Every slice in memory is still compared with the model
byte for byte and every output pixel with the model's decoding. The kit's
SRAM model takes an unknown enable as low, so it would neither write nor
read, and the unknown would go unseen. A checker bound into the SRAM models
therefore fails the run when an enable of a macro is unknown out of reset
or its address is unknown while it is enabled.

Both tests run the scenario ``gls_frame``, which the RTL runs as
``tb_gls_frame`` with the block checks on. It programs a frame of 128 by 12
pixels, 10-bit at 10 bpp, in four slices of 64 by 6 with ``QP_INIT`` 0,
encodes the top left of the ``gradients10`` test image, checks the four
slices, and decodes them. The test also checks that the model's coding of
the frame uses all five modes, so slices that equal the model's show that
the netlist coded every mode too. The reset test holds ``rst_n`` low for one
clock, as the interface datasheet (section 3.7) asks, where the other test
keeps the testbench's four clocks. On the first clock after reset, both
check that the ten control outputs are known: ``s_axis_tready``,
``m_axis_tvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``,
``m_axi_arvalid``, ``m_axi_rready``, ``pready``, ``pslverr`` and ``irq``.
A run with any of them unknown fails and ends there.

The results on the flat netlist of the present RTL (``make synth``, 1,003,469
cells, 101,386 registers and 25 SRAM macros) are listed in the following
table (``make pnr-gls-top-<test>``).

======  =====  ==============================  ======  ======
Test    Reset  Control outputs after reset     Clocks  Result
======  =====  ==============================  ======  ======
frame   4      known, ``pready`` alone high    1,220   passed
reset   1      known, ``pready`` alone high    1,217   passed
======  =====  ==============================  ======  ======

Each run checked 4 slices, 1,536 output pixels in one frame, 184 AXI
transfers and 55 register values. The RTL run checks the same slices,
pixels and transfers, and 96 blocks each way besides. Before the first
clock, every control output was already low, because the valid and ready
outputs are gated with ``rst_n`` (interface datasheet, section 3.7). Both
tests also passed on the netlist of a run that keeps the fourteen units of
section 12 apart (``SYNTH_KEEP``).

The checks were probed with the deliberate test bugs of the following
table, each applied to a copy of the netlist and never to the design or the
build. The probes were run on the flat and the kept netlists of the RTL
before the repairs of the parser lookahead, the format hold and the reset
outputs, with the same result on both, and were not repeated on the present
netlist.

============================================  ======  ==========================================
Change in a copy of the netlist               Test    Result
============================================  ======  ==========================================
One XOR cell in the entropy coder made XNOR   frame   failed, all 4 slices differ from the model
Register of ``m_axi_awvalid`` fed from its    reset   failed, ``m_axi_awvalid`` x on the first
own output, so it keeps its x                         clock after reset
``A_MEN`` of one 512x64 macro of the          frame   failed, the SRAM checker from the first
reconstruction tied to x                              clock after reset, and no decoded frame
                                                      equal to the model's
============================================  ======  ==========================================

These runs leave much to the unit tests and the RTL tests. They check no
timing, since no layout of the whole design exists, they run the default
build alone, and they judge one small frame by its slices and pixels,
without the block checks.
