.. =============================================================================
.. testplan.rst : top-level test plan of Schorl-FBC
.. =============================================================================

######################
Schorl-FBC Test Plan
######################

The top-level testbench drives ``sch_top`` through its ports only and
compares everything the block produces with the reference model of the slice
format. Frame memory, the panel and the pixel source are C++ models called
every clock through DPI-C. The scenarios run in the simulator from unknown
values and with ``sch_top`` started from a random two-state value, and one
scenario is built and run in Verilator. The unit tests of the separate blocks
are not part of this plan, except the parser unit tests listed in section 2.

1 Testbench
===========

1.1 Structure
-------------

The testbench consists of the parts listed in the following table. All files
are in ``dv/tb``.

=========================  ==================================================
File                       Content
=========================  ==================================================
``tb.sv``                  top ``tb``: clock, reset, the design instance,
                           per-clock model calls, reconstruction monitors,
                           APB driver tasks, watchdog
``sch_tb_tests.svh``       test sequences, included in ``tb``
``sch_tb_regs_pkg.sv``     register map of the interface datasheet, section 4
``sch_tb_dpi_pkg.sv``      imports of the C++ harness
``sch_tb_port_chk.sv``     port protocol assertions, bound into ``sch_top``
``sch_tb.h``               shared state of the C++ harness
``sch_tb_axi.cpp``         frame memory and AXI4 slave
``sch_tb_video.cpp``       test images, pixel source and panel
``sch_tb_score.cpp``       scoreboards, reference model calls, report
``tb.f``, ``test.mk``      file list and make fragment
=========================  ==================================================

The scenario is chosen by the string parameter ``TEST`` and the seed by
``+seed``. The reference model is linked from its sources, without its test
and tool mains.

1.2 Frame memory
----------------

The frame memory is a sparse byte array behind an AXI4 slave. A page is filled
with a pattern derived from its address when it is first touched, so a byte
that the design should have written but did not matches the model only by a 1
in 256 chance. The slave answers every burst 40 clocks after its last write
beat or after its read address. Random extra latency per channel, ready gaps
on AW, W and AR, and valid gaps on B and R can be switched on. Read data can
be paced as well, so that R offers beats only in runs of a mean length with
pauses of another mean length between them. Each run and pause lasts from half
to one and a half times its mean, and a beat offered at the end of a run stays
valid through the pause. Write data is stored byte by byte as ``WSTRB``
enables it, also when the response carries an error.

Errors are injected in two ways. A queue of responses is applied to the next
write bursts in order (SLVERR or DECERR). A poisoned 16-byte address returns
SLVERR or DECERR with junk data on every read, and the decoder scoreboard
expects the decoding of memory with that junk in place.

Memory loaded by other means can be corrupted in the data bytes of its slices
(below the budget) with bit flips, runs of random bytes, substreams cut at a
slot, slices of random bytes, or a slice of ones after a zero first slot. The
corruption can be kept to the slots that the model's slot model gives to Y,
Co and Cg in the clean frame, which leaves the mode and length of every
midpoint and flat/two-color block as they were.

A second corruption is aimed at the levels of a 10-bit decoder. In a frame of
transform and DPCM blocks it picks a block with a block below it in the same
slice, and one group of Y, Co or Cg of that block, and locates the group's
bits through the slot model of the current contents. The group is rewritten
as four escape codes of the largest value, which leave k of 13 in the block
column, or as one such escape beside three zeros, which leaves k of 12. The
memory is parsed again with the model, and the same group of the block below
is rewritten with four codes of quotient 2 to 7 at the k it now reads, so
every value is ``2^14`` or more. The model's parse of the final memory
counts the blocks that read a level wider than 14 bits with k of 12 or 13.

The decoder rate tests load the model's coding of a wave image, built in the
C++ harness at the frame size and depth. Its red sample at pixel x of line y
is ``(sin(fx (x + d)) cos(fy (y + d)) + 1) * M / 2``, truncated to an integer
and clamped to 0 to M, with green at half of red (rounded down) and blue at M
minus red. M is 1,023 at 10 bits and 255 at 8 bits. Unless a test gives its
own, fx is 0.2, fy 0.28 and d 84. The noise image of the same tests draws
every sample evenly from mid-grey plus or minus a swing, given in thousandths
of full scale, from a seed of its own.

The slave checks the rules of the interface datasheet, section 2, which are
listed in the following table. A violation fails the test.

=============================================  ================================
Rule                                           Checked at
=============================================  ================================
Write ID 0, read ID 1                          every AW and AR handshake
INCR bursts of 16-byte beats, 1 to 16 beats    every AW and AR handshake
Address 16-byte aligned, no 4 KB crossing      every AW and AR handshake
At most 8 write and 8 read bursts open         every AW and AR handshake
No write beat before its address               every clock with ``wvalid``
``wlast`` exactly on the last beat             every W handshake
Writes only inside the slice regions of the    every AW handshake
frames sent since the test last cleared them
Reads only inside the slice regions of the     every AR handshake
expected decoded frames
=============================================  ================================

1.3 Pixel source
----------------

The source sends frames of four pixels per beat with SOF and EOL. Images come
from the test image generator at 256 by 64 pixels, tiled over other sizes and
scaled to the depth, or from the patterns listed in the following table. In
8-bit mode the two upper bits of every field carry random values, which the
design must ignore.

================  =============================================================
Pattern           Content
================  =============================================================
``noise``         every sample uniform over its full range
``extremes``      every sample 0 or the largest code
``flat``          one colour
``flatblocks``    one random colour per 8x2 block
``twoblocks``     two random colours per 8x2 block
``ramps``         red across, green down, blue diagonal
``mixed``         pairs of lines with noise, flat colour, two colours and ramps
``lastedge:W:H``  noise of a tenth of full scale around mid-grey, with a black
                  and white edge in the last block of every W by H slice
================  =============================================================

The image ``capnoise10``, uniform noise of plus or minus 100 codes around
mid-grey in R, G and B at 10 bits, is written beside the image set by
``make_noise.py``. At the QP values that the reset tables reach at 10 bpp it
costs transform and DPCM close to the cost cap, so the early blocks of a slice
are coded near the cap until the budget rule forces midpoint. The test counts,
on the model's coding of the frame, the transform, DPCM and block-prediction
blocks that cost 7/8 of the cap of their QPrc or more.

Random input gaps and the framing faults of the interface datasheet, section
3.2, are applied on request. The source builds the image that the encoder
should see after the repair, and the model encodes that image. The faults are
listed in the following table.

=====================  ===============================  ===============
Fault                  Expected repair                  Status bit
=====================  ===============================  ===============
Beats ahead of SOF     dropped                          IN_DROP
Beats after the last   dropped                          IN_DROP
line
Short line             rest repeats the last pixel of   LINE_SHORT
                       the EOL beat
SOF and EOL on the     first line short, as above       LINE_SHORT
first beat
Long line              extra beats dropped up to and    LINE_LONG
                       including EOL
Early SOF, at a line   rest of the frame black, next    SOF_EARLY
start or inside a      frame starts on the SOF beat
line
=====================  ===============================  ===============

1.4 Panel
---------

The panel drives ``m_axis_tready`` with line and frame blanking and random
gaps on request. It assembles frames from SOF and EOL and fails on a SOF
inside a frame, a beat outside a frame, unequal line lengths or a line over
1,920 pixels. A frame is complete when its size matches an expected decoded
frame, and it is then compared as described in section 1.5. Every gap of a
frame, a run of clocks between its first and last beat with
``m_axis_tready`` high and no beat, is recorded with the line and beat that
came late, and the gaps of the last complete frame can be listed.

1.5 Scoreboards
---------------

The checks are listed in the following table. The model's encoder decides
among the modes of the make variable ``TB_MODES``, a mask of 1 (transform), 2
(DPCM), 4 (block prediction), 8 (midpoint) and 16 (flat/two-color). It is 24
while the encoder offers only midpoint and flat/two-color, and is set to 31
once the encoder offers every mode. A scenario can set its own mask in
``test.mk``, which ``full_mask`` does.

====================  ==========================================  ===============
Check                 Compared with                               When
====================  ==========================================  ===============
Slice regions         every byte of every slice region the        after ENC_DONE
                      frame writes, pad bytes included, against
                      the model's encoding of the repaired input
Encoder               mode, block QP and 16 YCoCg samples of      every pulse of
reconstruction        each block against the model, each block    ``enc_rec``
                      once per frame
Error bound           every sample of every encoder block         every pulse of
                      against its source sample, with the bound   ``enc_rec``
                      of the block's mode and block QP (slice
                      format, section 3.9), and every block
                      whose source qualifies as flat or
                      two-color exact in whatever mode it is
                      coded
Decoder error bound   every sample of every decoder block         every pulse of
                      against the source of an expected frame     ``dec_rec``
                      it may come from, with the bound of the
                      block's mode and block QP
Decoded frames        the model's decoding of frame memory as     each complete
                      the decoder reads it, every slice row       output frame
                      equal to one expected frame throughout,
                      every sample within the range of the
                      frame's depth
Decoder               each block equal to one expected frame,     every pulse of
reconstruction        consistently within its slice, the frame    ``dec_rec``
                      closing at its block count
Registers             values read over APB against expected       each access
                      values, pslverr and prdata of every access
====================  ==========================================  ===============

An expected decoded frame is added before the decoder may read the data. It
carries the source image of an encoded full frame when the memory it is
decoded from equals the model's encoding of that frame in the same format set.
A decoder block is held to the error bound only against expected frames that
carry a source, and it passes when it lies within the bound of one of those
that the block or its slice still matches. Memory loaded by other means,
partial updates and poisoned reads leave the expected frame without a source,
so their blocks are not judged against the bound. For a frame still to be
encoded, the expected frame is built from the model's encoding of the slices
that frame will write. The newest expected frame is tracked, so a test can
require that the last decoded frame shows the newest memory contents
throughout.

Every check is counted, and the counts are printed at the end of a test. A
test that counted no check fails.

1.6 Slice-row order
-------------------

The frame memory model can watch the ordering rule of the interface
datasheet, section 3.5, for one format set with three slice rows or more.
The encoder starts a row at the write address that first touches it and
completes it at the write response that leaves every byte of the row's
slices in the frame (or window) written and acknowledged. The decoder enters
a row at a read of a row other than the two it read last. The test polls
``IRQ_STATUS`` and hands every DEC_WAIT it sees to the monitor with the clock
since the bit last read clear, then clears it. The checks are listed in the
following table.

=============================================  ================================
Rule                                           Checked at
=============================================  ================================
No read of a row the encoder has started and   every AR handshake
not completed
No read of a row the encoder started after     every AR handshake
the decoder entered it
No start of a row with a decoder read of it    every AW handshake that starts
open                                           a row
Every DEC_WAIT seen lies within a hold of a    end of the watch
row that the decoder entered only after its
completion, with no other row entered between
the poll and that entry
The decoder enters a row it waited at within   end of the watch
32 clocks of its completion
Every output frame that missed a beat while    end of the watch
the panel was ready has a DEC_WAIT in it or
since the frame before
=============================================  ================================

The datasheet ends a wait at the row's completion and names no latency, so
the 32 clocks are the testbench's own allowance. The monitor prints for every
row waited at when it was held, when DEC_WAIT was first seen and when the
decoder entered it.

1.7 Assertions and watchdog
---------------------------

The assertions are listed in the following table. They are bound into
``sch_top``. A failed assertion counts as a failed check of the test. The
design's own bound checkers stay active, and a failure of one makes the
simulator exit non-zero, which fails the test even where the testbench's own
checks passed. Their properties are disabled at every clock edge where the
design samples ``rst_n`` low, and those that compare with an earlier clock
never reach back across a reset.

=======================  ======================================================
Assertion                Property
=======================  ======================================================
Quiet in reset           from the first clock in which ``rst_n`` is low, every
                         valid and ready output, ``pready`` and ``irq`` are low
Known outputs            out of reset, no valid, ready or ``irq`` output is
                         unknown, nor ``prdata`` and ``pslverr`` during an access
``pready``               high whenever ``rst_n`` is high
Valid held               AW, W, AR and ``m_axis`` keep valid and payload until
                         ready
Known payload            no address, control, strobe or stream bit is unknown
                         while its valid is high (write data is not judged)
=======================  ======================================================

Quiet in reset samples the outputs just before each rising edge, where a sink
takes them, and at each falling edge. An output that still shows its value
from before the reset in the first clock with ``rst_n`` low therefore fails
it. A one-clock reset ends at the edge that samples ``rst_n`` low, and the
disable condition of a property sees ``rst_n`` high again at that edge. Valid
held therefore starts only at an edge that samples ``rst_n`` high, so it never
compares the reset state with the state from before the reset. The watchdog
ends a test after 3,000,000 clocks, or after the limit of a throughput test,
and names what the test was waiting for. The back-to-back tests of paced read
data give every frame a limit of its own for its start and its completion. A
frame that misses it fails the test, and the block is reset so that the next
case still runs. Every wait on a register has its own limit as well.

1.8 Runs
--------

Every scenario runs twice in the simulator: ``tb_<name>`` from unknown
values and ``tb_<name>_rs`` with every ``sch_top`` instance started from a
random two-state value drawn from a second seed. Six scenarios run once in the
default set. ``full_mask``, which is ``rate8`` with every mode, runs from a
random start. ``throughput_64``, ``throughput_1912_flat``,
``throughput_1912_cap`` and ``throughput_64_cap`` run from unknown values,
because their random starts are long runs, and so does ``gls_frame``, the
scenario of the gate-level runs. ``tb_rate8_verilator`` builds the testbench in Verilator and runs the ``rate8`` scenario. Long runs
join the set with ``TB_LONG=1``. The test image set is written at 256 by 64
pixels to the build folder by the first test that needs it.

2 Tests
=======

Frames are 256 by 64 pixels unless stated. Every test that encodes checks the
slice regions, the encoder reconstruction and the error bound. Every test
that decodes checks the decoded frames and the decoder reconstruction, and
the decoder error bound where the source is known, as in section 1.5. The
tests are listed in the following table, with the section of the interface
datasheet (I) or slice format (F), or the design review finding, that each
covers.

=======================  ===================================================  ============
Test                     Stimulus and specific checks                         Covers
=======================  ===================================================  ============
regs                     reset value of every register and of unmapped        I 1.5, I 4,
                         words, read-write fields with ones, zeros and        I 3.7
                         random values, byte strobes, ignored address bits,
                         read-only registers, pslverr, CTRL and COMMIT,
                         CFG_OK, W1C and ``irq``, reset restoring the map
cfg_check                CFG_OK at and below the smallest SLICE_H of every    I 3.6, F 6.1,
                         rate for widths 64 to 1920, and each further         R3
                         legality rule, also against the model, CFG_OK low
                         during the check after a write
rate6, rate8, rate10     each rate with four images, random QP_INIT, every    F 1.2,
                         decoder block of every frame held to the error       F 3.9
                         bound
slices                   1, 2, 3, 4, 15, 29 and 30 slices per row, a base     I 2.2, F 2.1
                         that wraps at 2^32
last_slice               last slices of 8 to 56 pixels                        F 2.1, R3,
                                                                              R10
wide_slice               slices 8 to 1,856 pixels wider than the frame at     I 3.6
                         every rate, each refused (CFG_OK low, the model
                         refusing too, CFG_REFUSED, no write, input
                         dropped), a legal frame of slices as wide as the
                         frame after each, and a refused COMMIT of wide
                         slices that leaves the committed set
min_slice                the smallest legal slice of every rate, then a       I 3.6, R3
                         refused geometry (CFG_REFUSED, no write, input
                         dropped), a legal frame after it, and a refused
                         COMMIT that leaves the committed set
flat_two                 flat and two-color images at every rate, every       F 3.8
                         qualifying block exact in the mode the model
                         chooses
noise                    full-scale noise at every rate, every block that     F 3.7, S5
                         does not qualify for two-color coded as midpoint
extremes                 10-bit samples 0 and 1,023, and colour bars          F 1.1
last_edge                noise of a tenth of full scale around mid-grey at    F 6.2
                         QP_INIT 0 and a black and white edge in the last
                         block of every slice, at every rate and with a last
                         slice of 8 pixels. With transform, DPCM or block
                         prediction in the mode mask, some slice must have
                         at most R_f + 16 bpp bits left for its last block
framing                  every fault of section 1.3 with its status bit and   I 3.2, I 4.4
                         ``irq``, the cut frame and the next one checked
framing_random           twelve faults of random kind and place, each in a    I 3.2
                         random small configuration, with the status bits
enable                   ENC_EN cleared inside a frame, which completes,      I 3.1, I 4.3
                         then no beat taken until it is set again, ENC_BUSY
axi_errors               SLVERR and DECERR on write responses and on read     I 2.3
                         beats, sticky bits, counters and their clear,
                         traffic afterwards
gaps                     input gaps, output gaps and blanking, random memory  I 3.1, I 3.3
                         latency and ready gaps
reset                    reset while the encoder writes and while the         I 3.7
                         decoder reads, an APB read of ID and a stream beat
                         in the first clock after reset
dec_reset                six resets with the decoder inside a frame, at its   I 3.7
                         start, middle and end, with the encoder writing
                         the next frame and without, each with the checks of
                         ``reset`` in the first clock, then the reset
                         values, the first read burst in slice row 0, every
                         burst whole, and the next frames through both
                         directions. Memory left by a busy encoder is
                         replaced by a new frame before it is decoded
dec_reset_left           ``dec_reset`` with memory as the reset left it       I 3.7
                         decoded first, a slice cut in mid-write included
partial                  a two by two window, a refused window in another     I 3.4, I 3.5,
                         format set, and one slice written while the decoder  R4, R5, S3
                         runs, every slice row wholly old or new and the
                         last frame new
partial_random           six windows of random shape, the narrow last slice   I 3.4
                         column included, in random small configurations
reset_random             five resets at random times while both directions    I 3.7
                         run, each followed by the reset values and a frame
                         through both directions
reset_pulse              24 resets while both directions run, in 256x16       I 3.7
                         frames of 128x8 slices at 8 bpp, each in the clock
                         after a W beat with a write burst open, an R beat
                         with a read burst open or a pixel beat inside a
                         decoded frame, in turn. Every sixth reset lasts two
                         to six clocks and the others one. Each is followed
                         by the checks of ``reset`` in the first clock, the
                         reset values and a frame through both directions
reset_zero_fill          a 104x8 frame of one slice at 8 bpp encoded, then    I 3.7
                         CTRL = 0x3 and two flat frames back to back, with a
                         one-clock reset 60 to 130 clocks after the last
                         input beat, every second clock in turn, while the
                         mux writes the zero fill of the slice row. Each is
                         followed by the checks of ``reset`` in the first
                         clock and a frame through both directions, and at
                         least three resets must find a write open
format_change            a full frame in a new format set while the decoder   I 3.5, S1
                         runs, FMT_HOLD seen, every frame wholly old or new
format_dec_en_late       a full frame of 64 by 24 in slices of 64 by 6 with   I 3.3, I 3.5,
                         25 % input over a committed single slice of 64 by    I 4.3, S1
                         12 at the same base, and DEC_EN set once slice row
                         0 has all its responses and row 1 its first write.
                         FMT_HOLD set and DEC_BUSY clear in every poll until
                         ENC_DONE, and only the new frame decoded
format_dec_en_clear      frames of 1920 by 16 in slices of 1920 by 2 decoded  I 3.3, I 3.5,
                         at a third of the output rate, and a frame in one    I 4.3, S1
                         slice row of 1920 by 16 sent with DEC_EN set while
                         the decoder reads slice row 1, DEC_EN cleared 30
                         clocks after the SOF. STATUS 0xE and FMT_HOLD in
                         every poll while the SOF waits, the SOF taken after
                         the decoder's last beat, the running frame wholly
                         old, then DEC_EN set with FMT_HOLD and no DEC_BUSY
                         until ENC_DONE, and the new frame decoded
format_dec_en_early      ``format_dec_en_clear`` with DEC_EN cleared just     I 3.3, I 3.5,
                         before the SOF, while the decoder still runs its     I 4.3, S1
                         frame
format_hold_status       a 64 by 6 frame whose decoding waits at its first    I 3.5, I 4.3
                         beat with the panel not ready, and a 128 by 6 frame
                         sent after it. STATUS 0xE 50 clocks after the SOF,
                         which is not taken, FMT_HOLD in every poll until
                         ENC_DONE, and both frames decoded
concurrent               three full frames back to back while the decoder     I 3.5, R5, S2,
                         runs, every slice row of every decoded frame from    S3
                         one of them or from the memory before, the last
                         frame new
dec_wait                 the decoder back to back without blanking under the  I 3.5
                         slice-row monitor of section 1.6: a full frame with
                         70 % input gaps and a one-slice window of slice
                         row 1 with 85 % input gaps, each waited at, a full
                         frame at full speed with 30 % output gaps, and the
                         decoder alone with no wait. Every slice row of
                         every decoded frame wholly old or new, the last
                         frame new, no event but ENC_DONE, DEC_DONE and
                         DEC_WAIT
decode_full              memory filled by the model with every mode, then     I 4.2, F 3
                         COMMIT and decoding
bp_unsupported           the same in the build without block prediction,      I 3.8
                         BP_UNSUPPORTED
corrupt                  frames of midpoint and flat/two-color blocks at      I 3.3, F 5.3
                         every rate, with 40 bit flips, runs of random
                         bytes, substreams cut at a slot and slices of
                         random bytes, each only in the slots that the slot
                         model gives to Y, Co and Cg, decoded against the
                         model, PARSE_OVERRUN clear, then the clean frame
corrupt_any              the same with the header slots hit too, and a        I 3.3, F 5.3
                         slice of ones after a zero first slot, which the
                         model overruns on. PARSE_OVERRUN as the model
                         reports it, and raised at least once
corrupt_wide             memory loaded with transform and DPCM blocks at      F 3.4, F 4.2,
                         10 bpp, with eight aimed corruptions per frame as    F 5.3, I 3.3
                         in section 1.2 and at least one block whose level
                         is wider than 14 bits, decoded against the model,
                         then the clean frame, six frames in turn of
                         ``gradients10`` and ``capnoise10`` at QP_INIT 14
no10                     a 10-bit frame refused in the build without 10-bit   I 3.6, I 3.8
                         samples, 8-bit frames after it
random_1 to random_3     six random legal configurations each, random gaps    I 3, F 2
                         and latency
throughput_480           1920x1080, 480x108 slices, 8 bpp, pixels per clock   I 3.1
                         of both directions
full_mask                rate8 with every mode                                F 6.2
rate8_verilator          rate8 in Verilator                                   build
throughput_64            1920x1080, 64x4 slices at 10 bpp, from unknown       R6
                         values only (the random start is a long run)
throughput_1912          1920x1080, 1912x2 slices at 10 bpp, so a last        I 3.1,
                         slice of 8 pixels with a full budget                 I 3.3
throughput_72            72x1080, 64x4 slices at 10 bpp, so a last slice of   I 3.1,
                         8 pixels with a full budget                          I 3.3
throughput_flat          1920x1080 flat frame (long run)                      S4
throughput_1912_cap      1920x1080, 1912x2 slices beside an 8-pixel slice at  I 3.1,
                         10 bpp, ``capnoise10`` at QP_INIT 14, four pixels    I 3.3,
                         per clock in both directions, at least one block at  F 6.2
                         7/8 of the cost cap, once from unknown values
throughput_64_cap        1920x1080, 64x4 slices at 10 bpp, the same image     I 3.1,
                         and checks, once from unknown values                 I 3.3,
                                                                              F 6.2
throughput_1912_co       1920x1080, 1912x2 slices beside an 8-pixel slice at  I 3.1, W1
                         10 bpp, ``conoise10`` with full-range Co noise
                         beside flat Y and Cg in blocks 0 to 36 and 200 to
                         238 of every block row, flat elsewhere. Co must
                         take two thirds of every wide slice's budget in
                         the model, then four pixels per clock in both
                         directions
throughput_narrow        64x1080 frames of one slice column, 64x6 at 8 bpp    I 3.1, N2
                         and 64x4 at 10 bpp, four pixels per clock in both
                         directions
dec_rate_72              72x240, 64x4 slices at 10 bpp, memory loaded with    I 3.3
                         the wave image of section 1.2 at QP_INIT 4 and
                         base 0x10000000, then COMMIT, one frame decoded
                         with DEC_EN alone into a panel that is always
                         ready, every pixel against the model, no output
                         gap from the first beat to the last, each gap
                         listed by line and beat
dec_rate_72_1080         the same on a 72x1080 frame                          I 3.3
dec_rate_1912            the same on 1920x240 with 1912x2 slices beside an    I 3.3
                         8-pixel slice
dec_rate_200             the same on 200x600 with 64x6 slices (three and an   I 3.3, L1
                         8-pixel slice), QP_INIT 6, wave of fx 0.25, fy 0.28
                         and offset 110
dec_rate_248             the same on 248x480 with 120x4 slices (two and an    I 3.3, L1
                         8-pixel slice), QP_INIT 6, wave of fx 0.35, fy 0.07
                         and offset 14
dec_rate_spr17           the same on 1904x64 with 17 slices of 112x16 at      I 3.3, L3
                         QP_INIT 0, wave of fx 1.3, fy 1.1 and offset 3
dec_rate_dense_start     the same on 632x286 with 104x22 slices at 8 bpp,     I 3.3, L6
                         QP_INIT 1, wave of fx 1.585, fy 2.728 and offset 66
                         and base 0x3fbb2a30
dec_rate_dense_rows      the same on seven frames in turn, each of 1 to 3     I 3.3, L6
                         slice rows and 4 to 16 slices per row on a fine
                         wave of its own at QP_INIT 0 to 2, so that block
                         rows are dense from the frame start: 1656x52 of
                         104x26 slices, 920x66 of 112x22, 1272x18 of 168x18,
                         936x26 of 80x26, 384x66 of 72x22 and 480x72 of
                         136x24 at 10 bpp, and 1040x32 of 80x16 at 8 bpp,
                         each at a base of its own
dec_rate_dense_narrow    the same on twelve frames in turn of 2 to 4 slices   I 3.3, F 6.2
                         per row, with slices 40 to 160 lines high, so that
                         several block rows near the cost cap are legal
                         under the budget rule (slice format, section 6.2):
                         128x80 of 64x40, 128x160 of 64x80 on two waves,
                         128x320 of 64x160, 192x80 of 64x40 and 256x80 of
                         128x40, and with an 8-pixel last slice 72x80 of
                         64x40, 72x160 of 64x80, 136x80 of 128x40, 136x160
                         of 128x80 and 200x120 of 64x60, all at 10 bpp, and
                         128x80 of 64x40 at 8 bpp. QP_INIT is 1 for 136x160
                         and 0 otherwise, the waves are fine (fx 1.765 to
                         2.438, fy 1.195 to 2.598) and the base is
                         0x10000000
dec_rate_dense_sweep_1   eight random frames each, decoded as in dec_rate,    I 3.3, L6
to _3                    on fine waves (fx and fy 0.9 to 2.8) at QP_INIT 0
                         to 2 and random bases, of 1 to 3 slice rows, slices
                         64 to 240 pixels wide, and from the smallest height
                         of the slice format (section 6.1) up to 32 lines
                         high. Half lie near the frames of
                         dec_rate_dense_rows (10 bpp, at most 1280 pixels
                         wide, slices of 64 to 136 pixels and 14 lines or
                         more). The rest take every rate and 200 to 1920
                         pixels, half of them at most 640. Each frame's
                         configuration and rate are printed
dec_rate_cap_rows        the same on three frames at 10 bpp, QP_INIT 0 and    I 3.3, I 4
                         every QP_i of the QP table at 0 in the registers
                         and the model: 1904x160 of 112x160 slices, 1904x480
                         of 112x240 and 1872x480 of 104x480 (17 and 18
                         slices per row), each decoded from an idle decoder.
                         Every block row repeats one random 8x2 tile across
                         the frame, and the rows alternate between a quiet
                         and a loud tile (swings 15 and 115 thousandths,
                         seed 1, then 15 and 130, seed 78), so that block
                         rows stay near the cost cap for many rows. The
                         read demand of the densest 1, 4, 16 and 64 block
                         rows is printed in bytes a clock (about 14.6 over
                         4 rows, of the 16 bytes of a read beat). The reset
                         QP table is restored and committed at the end
dec_rate_sweep_1 to      random legal frames decoded as in dec_rate, each     I 3.3
dec_rate_sweep_3         until 400,000 beats have run. Half lie near the
                         frames with a one-block last slice (10 bpp, 3 to 5
                         slices of 64 to 200 pixels and a last slice of 1 to
                         7 blocks, the smallest slice heights, low waves,
                         QP_INIT 4 to 8, 24 slice rows or more). The rest
                         take 2 to 30 slices per row, mostly with a last
                         slice of 1 to 7 blocks, every rate, QP_INIT over
                         its range, low and high-frequency waves and noise.
                         Each frame's configuration and rate are printed
dec_rate_spr30           the same on 1864-pixel frames of 30 slices per row,  I 3.3
                         the last 8 pixels wide, at every rate
dec_rate_spr2            the same on a wide slice beside an 8-pixel slice     I 3.3
                         with 2-line slices (1912, 992 and 168 pixels)
dec_rate_spr45           the same on 4 and 5 slices per row with a last       I 3.3
                         slice of 2 or 7 blocks
dec_back_to_back_paced   memory loaded with the model's coding of an image    I 3.3
                         and committed, read data from 20 clocks after its
                         address in runs of about 2 clocks with pauses of
                         about 23 (section 1.2), and four frames decoded
                         with DEC_EN held. The frames are 384x36 in 224x12
                         slices at 10 bpp, QP_INIT 6 and base 0x10000000, of
                         ``bars10`` and ``glyphs10`` with the panel always
                         ready, then 312x10 in 304x10 slices at QP_INIT 9,
                         of ``ramps10`` and ``gradients10`` with runs of
                         about 4 clocks and pauses of about 29 and the panel
                         ready in bursts (line blanking of 24 clocks, 40 %
                         gaps). Each frame's pixels, DEC_DONE and DEC_FRAMES
                         are checked as it completes, a frame that does not
                         start or complete within its limit is named, and
                         the decoder's reads must end after DEC_BUSY clears
dec_paced_random_1,      16 random frames each, of one to three slice rows    I 3.3
dec_paced_random_2       of two to four slices of up to 320 pixels, every
                         rate, random QP_INIT and base, read latency 20 to
                         40, runs of 1 to 6 clocks with pauses of 10 to 40,
                         random output blanking and gaps, and every second
                         frame of an image of few bits a block. Each frame
                         is decoded three times back to back with the checks
                         of dec_back_to_back_paced
dec_parse_paced_frames   parser unit test: 384x36 with 224x12 slices at 10    I 2.1, I 3.3
                         bpp and QP_INIT 6, and 312x10 with 304x10 slices
                         at 10 bpp and QP_INIT 9, 8 or 12 frames back to
                         back of the model's tiles or the reference coder's
                         blocks. Read data 20 clocks after the command in
                         runs of about 2 clocks every 25 (4 every 33),
                         behind an agent model that holds four commands and
                         eight open bursts. Every block against the
                         reference, each frame's start and done within a
                         cycle limit that names the frame, every row end
                         taken before the next frame start, and in the
                         384x36 runs on the tiles at least one frame whose
                         last block leaves with the agent's queue full
dec_parse_paced_random   parser unit test: six frames of 1 to 3 slice rows    I 2.1, I 3.3
                         of 2 to 4 slices of 150 beats or more, drawn at
                         random once with their rate, QP_INIT, latency and
                         runs of read data, 12 frames each of the model's
                         tiles, checked as ``dec_parse_paced_frames``
dec_parse_dense_start    parser unit test: the frame of                       I 3.3, L6
                         ``dec_rate_dense_start`` and 1656x52 with 104x26
                         slices, 936x26 with 80x26, 384x66 with 72x22 and
                         480x72 with 136x24, at 10 bpp and QP_INIT 0 to 2,
                         on waves whose first block rows cost nearly the
                         cost cap. Read data 40 clocks after the command at
                         one beat a clock, no block stream gap past the
                         first block row and no output gap past line 0
odd_line_end             72x6 slices at 6 bpp, whose regions of 21 beats end  F 2.2, D2
                         in a read line of one beat, in rows of two and
                         three slices and beside an 8-pixel slice,
                         ``budgetnoise8`` and ``mixed`` at QP_INIT 8, then
                         every frame with slices of random bytes decoded
                         against the model, PARSE_OVERRUN raised at least
                         once
no_fill                  1920x96, 64x6 slices at 8 bpp, ``budgetnoise8`` at   F 5.2, W2
                         QP_INIT 8, at least one slice whose next slot at
                         slice end is 62 or more in the model, so no zero
                         beat is left in its region
gls_frame                128x12 at 10 bpp, four 64x6 slices of                gate level
                         ``gradients10`` at QP_INIT 0, which the model
                         codes with every mode, encoded and decoded. The
                         same scenario runs on the netlist of ``make
                         synth`` in ``make pnr-gls-top`` (design
                         description, section 12.3)
=======================  ===================================================  ============

The builds without 10-bit samples and without block prediction also run
``regs``, ``noise``, ``last_edge``, ``last_slice``, ``extremes`` and
``partial``, the latter build ``rate8`` too. A geometry at 10 bpp is left out
of ``last_slice`` in the build without 10-bit samples, with a note.

The corner cases of the requirements run with the mode mask of ``TB_MODES``,
so they run with every mode once it is set to 31. They are listed in the
following table.

==============================================  ===============================
Corner case                                     Tests
==============================================  ===============================
full-scale noise, every block midpoint unless   noise, no10_noise, nobp_noise
it qualifies for flat/two-color
sharp edge in the last block of a slice with    last_edge, no10_last_edge,
the budget nearly spent                         nobp_last_edge
last slice narrower than the rest               last_slice, no10_last_slice,
                                                nobp_last_slice
10-bit extremes at 0 and 1,023                  extremes, nobp_extremes
one-slice partial update in mid-frame           partial, no10_partial,
                                                nobp_partial
==============================================  ===============================

A test that fails for a known reason is listed in ``dv/known_issues.txt``
once for every expectation it excuses, each with its reason. The test runner
passes the expectations to that test alone in ``SCH_TB_KNOWN_ISSUE``, one a
line, which only the top-level testbench and the parser's unit testbench read,
so a listed test of another unit cannot be excused. The harness then prints a
failure whose text is one of the expectations, alone or followed by its
measured value in parentheses, on a line starting with KNOWN and does not
count it as an error.
Every other failure, including a failed assertion, which makes the simulator
exit non-zero, still fails the test. The runner judges each test as given in
the following table.

===========================================  =====================  ==========
Outcome of the run                           Listed test            Other test
===========================================  =====================  ==========
exit 0, PASS line, no FAIL or KNOWN line     passed, to be removed  passed
                                             from the list
exit 0, PASS line, no FAIL line, KNOWN       failed as listed       failed
lines of the listed expectations alone
any other, a time-out included               failed                 failed
===========================================  =====================  ==========

A test that failed as listed does not fail ``make test``. The listed tests
of the current design are given in the following table. Every slice, pixel,
block and assertion of their frames is judged as in any other test.

==============================  ==================================================
Test                            Expectations excused
==============================  ==================================================
``throughput_1912_co`` and its  ``encoder sustains four pixels per clock``, the
random-start variant            encoder holds its input for 9,774 clocks of that
                                frame (Design Review Record, section 6, W1)
``sweep_gap_spr2_w1_10``        the block stream stall and the parse and output
(parser unit test)              times with read data 120 clocks late (Design
                                Review Record, section 9, L7)
==============================  ==================================================

A throughput test measures the clocks from the first to the last beat of a
full frame in each direction, with no input gaps, no blanking and memory
answering in 40 clocks. It prints the figure in pixels per clock and passes
only when the frame has no stall, which is four pixels per clock.

3 Cover Points
==============

3.1 Counted points
------------------

Every cover point is a ``cover property`` of the checker ``sch_top_cover``,
which is bound into ``sch_top`` and watches its ports and a few internal
events. ``make coverage`` counts the points over its runs and fails when one
of the points below is absent or was never hit. A frame start is the clock on
which the first beat of an accepted frame passes the encoder's framing stage,
and the shadow format set, which then holds the frame's values, is read
there. The points are listed in the following table.

=============================  =============================  ==============================
Cover point                    Points                         Test
=============================  =============================  ==============================
every rate and depth           ``c_rate6``, ``c_rate8``,      rate6, rate8, rate10
                               ``c_rate10`` (frame start)
1 and 30 slices per row        ``c_one_slice_per_row``,       slices
                               ``c_thirty_slices_per_row``
last slice of 8 pixels         ``c_last_slice_8``             last_slice, slices
smallest legal slice of        ``c_smallest_slice_6``,        min_slice, cfg_check
every rate                     ``c_smallest_slice_8``,
                               ``c_smallest_slice_10``
slice wider than the frame,    ``c_wide_slice_refused``       wide_slice
refused
burst split at a 4 KB          ``c_split_write``,             rate10, slices, random
boundary                       ``c_split_read``
addresses wrapping at 2^32     ``c_wrap_write``,              slices
                               ``c_wrap_read``
eight writes or reads open     ``c_eight_writes_open``,       throughput_480, gaps
                               ``c_eight_reads_open``
write and read error of each   ``c_write_slverr``,            axi_errors
kind                           ``c_write_decerr``,
                               ``c_read_slverr``,
                               ``c_read_decerr``
each framing fault             ``c_in_drop``,                 framing
                               ``c_line_short``,
                               ``c_line_long``,
                               ``c_sof_early``
early SOF inside a line        ``c_sof_early_in_line``        framing
reset during encoder writes    ``c_reset_writes_open``,       reset
and decoder reads              ``c_reset_reads_open``
encoder held by FMT_HOLD       ``c_fmt_hold``                 format_change
slice row written while the    ``c_partial_write_decoding``   partial
decoder runs
decoder held by DEC_WAIT       ``c_dec_wait``                 dec_wait
encoder held by a row the      ``c_enc_row_held``             dec_wait
decoder is in
reset with the decoder         ``c_reset_decoding``           dec_reset, dec_reset_left
inside a frame
parse overrun on corrupted     ``c_parse_overrun``            corrupt_any
data
last slice of 8 pixels at      ``c_last8_line_in``,           throughput_1912, throughput_72
four pixels per clock          ``c_last8_line_out``
every block mode in the        ``c_enc_xform``,               rate6, rate8, rate10, full_mask
encoder                        ``c_enc_dpcm``, ``c_enc_bp``,
                               ``c_enc_mid``, ``c_enc_two``
every block mode in the        ``c_dec_xform``,               decode_full
decoder                        ``c_dec_dpcm``, ``c_dec_bp``,
                               ``c_dec_mid``, ``c_dec_two``
block prediction in a build    ``c_bp_unsupported``           bp_unsupported
without it
=============================  =============================  ==============================

A burst split is counted at the second burst of a command that would have
crossed a 4 KB page. A wrap is an address below ``FM_BASE`` of its direction.
Open bursts are counted at the ports, from the address handshake to the write
response or the last read beat, and a reset point is hit when the first clock
of a reset finds a burst open or ``DEC_BUSY`` set. A line at four pixels per
clock is one whose beats after the first were each taken on the clock after
the beat before, in a frame whose last slice is 8 pixels wide. The figures
printed at the end of each test also show the most write and read bursts that
were open.

3.2 Line and branch coverage
----------------------------

``make coverage`` builds the top-level testbench and the unit testbenches
that run in Verilator with line and branch coverage on and toggle coverage
off, runs them, merges their data and reports the lines and branches hit for
every file of ``rtl/``. The checkers, the testbenches and the model are not
counted. Verilator records a line point for each block of statements, each
``case`` item and each ``else if`` arm, and a branch point for each of the
two arms of an ``if`` and of a conditional operator. Continuous assignments
and the functions of packages carry no point. An ``if`` arm that holds only
a ``return`` reads zero even when it is taken, which a small example showed,
so such arms count as missed. A point of a module is hit when any run, build
or parameter set hit it. The target is 90 % of the line points and 90 % of
the branch points, and the make target fails below either figure. Exclusions
are listed with their reasons in ``dv/coverage/exclusions.tsv``. They cover
functions that run only at elaboration and ``case`` items that Verilator
folds on a loop constant. An exclusion whose line no longer holds its text,
or that excludes no point, fails the target.

The testbench is built once for each build of the design, and each run names
its scenario with ``+test=NAME`` and its seed with ``+seed=N``. The runs are
listed in the following table, and every run must pass its own checks.

==============================  ======================================
Build of the design             Scenarios (seeds)
==============================  ======================================
default                         rate8 (104), random (121, 122,
                                123), slices, min_slice, wide_slice,
                                gaps, axi_errors, framing, reset,
                                format_change, partial, dec_wait,
                                dec_reset, corrupt_any,
                                throughput_72, decode_full
no10                            no10
nobp                            bp_unsupported
==============================  ======================================

Scenarios without a seed in the table run with the seed of their simulator
test. The run of ``rate8`` with seed 171 is that of ``tb_rate8_verilator``,
and the unit testbenches contribute the runs of their Verilator tests. Every
Verilator test builds with coverage on, so each of these testbenches is
built and run once for both ``make test`` and ``make coverage``.

4 Limits
========

The present bench has the following limits.

* The QP and lambda tables stay at their reset values in traffic, so rate
  control runs with the reset tables only, except in ``dec_rate_cap_rows``,
  which sets every QP table entry to 0 in the design and the model.
* The block QP of a flat/two-color block is not compared, because the format
  defines none.
* The error bound is checked on decoder blocks only where the source of the
  decoded frame is known, and the rate tests require it for every block.
  Blocks of memory loaded by other means are compared with the model only.
* ``FMT_HOLD`` is sampled by polling, so a hold shorter than a few clocks can
  be missed.
* Slices of a frame decoded with a poisoned read are compared with the
  model's decoding of the junk data, which also decides whether
  PARSE_OVERRUN is expected.
* The same-clock cases of the interface datasheet, section 4.5, are not
  aimed at.
* The slice-row monitor sees the decoder leave a row only through its open
  reads, so an encoder start in a row the decoder has entered but not read
  again is caught by the read that follows or by the decoded frame. It tells
  the decoder's rows apart by their order and so needs three slice rows.
* A DEC_WAIT set between the poll that reads it and the clear that follows
  is lost. In ``dec_wait`` the bit was set again at nearly every poll during
  a wait, so only a wait shorter than that gap can be missed.
* ``dec_reset`` decodes memory left by a busy encoder only in
  ``dec_reset_left``, because a slice cut in mid-write parses as every mode.
* ``corrupt`` starts from frames of midpoint and flat/two-color blocks only.
* The budget check of ``last_edge`` is applied only with transform, DPCM or
  block prediction in the mode mask, because midpoint and flat/two-color
  never cost more than a block's share. With a mask of midpoint and
  flat/two-color alone (24) the test prints that the check was not applied.
* A test ends at the first event that does not arrive within its limit, so
  the later steps of that scenario do not run until the cause is fixed.
* The long last line may also raise IN_DROP, since its extra beats follow
  the frame's last line, and the test accepts either.

5 Mutants
=========

5.1 Table and runs
------------------

The mutant table holds one-line faults of the RTL, which are deliberate test
bugs and are applied only to copies of the tree. ``draw.py`` draws the lines
of a unit with ``shuf`` from a given seed and picks each fault from a fixed
list of operators. It only adds rows, and the table is committed before any
of its new rows is run. ``run.py`` applies each row to its own copy and runs
the unit test named in the row, at most four at a time. A test that fails on
a check, an assertion or its cycle watchdog kills the mutant. A copy whose
test prints no START line is a build error, and a wall-clock time-out is no
kill.

Both scripts hold an exclusive lock on the folder of the table from their
first read of it to their last write, and a second run started meanwhile
stops at once with a message. ``run.py`` merges the states it found into the
table as it stands on disk, by row id, and every write goes through a
temporary file that is renamed over the table, so a run can neither drop
rows nor leave a partial table.

A row whose test is ``equiv`` is proved instead. ``prove.py`` has eqy read
the original and the mutated module with their packages, and eqy proves each
partition of the matched points equal by induction over five clocks. A unit
with a two-copy harness of its own is proved by SymbiYosys instead, as
section 5.3 describes. An unproven or failed proof counts as a survivor.

``make mutants`` runs the rows of the units that have joined the run, and
``run.py --rows`` runs single rows. The states of a row are listed in the
following table.

=====================  ======================================================
State                  Meaning
=====================  ======================================================
``drawn``              Not yet run
``killed``             The named test failed on the mutant
``survived``           The named test passed on the mutant, or the proof
                       failed
``proved equivalent``  The proof showed the mutant equal to the original
``waived: REASON``     Equivalent by reading, at most two rows
``gone``               The old text is no longer in the file
``no-build``           The copy did not build
=====================  ======================================================

A unit joins the run once every row of it is killed, proved or waived.

5.2 Rows run by id
------------------

The rows in the following table were run by id with ``run.py --rows``,
against the tree of this plan. M057 to M060 were drawn with seed 2044, one
row each for four units of the run that had a single row
(``sch_regs_apb``, ``sch_dec_recon``, ``sch_fm_agent_burst`` and
``sch_fm_agent_wr``). ``sch_fm_agent_rows`` keeps a single row. M051 and
M060 first survived their tests (``mux_context`` and ``fm_agent_random_1``),
and the tests named below were written for them.

M064 to M069 were drawn with seed 7319 from the read fetch
(``sch_dec_parse_fetch``) and the lookahead buffer (``sch_dec_parse_buffer``).
A draw of two control and two datapath lines across both files took all four
from the fetch, so one line of each class was then drawn from the buffer
alone. M064 first survived ``dec_parse_sparse`` and every other
``dec_parse_*`` test, and ``dec_parse_row_end_hold`` was written for it. The
rows of the parser (M027 to M030, M043, M044, M055, M056 and M064 to M069)
were then run together by ``make mutants`` with the six parser units as
``MUTANT_UNITS``, and the states below are those of that run.

=====  ===========================  ============================  ==========
Row    Unit                         Test                          State
=====  ===========================  ============================  ==========
M043   ``sch_dec_parse_rate``       ``dec_parse_rc_small``        killed
M044   ``sch_dec_parse_rate``       ``equiv``                     proved
M051   ``sch_mux_context``          ``mux_context_short``         killed
M052   ``sch_mux_context``          ``mux_context``               killed
M057   ``sch_regs_apb``             ``regs_default``              killed
M058   ``sch_dec_recon``            ``dec_recon_small``           killed
M059   ``sch_fm_agent_burst``       ``fm_agent_random_1``         killed
M060   ``sch_fm_agent_wr``          ``fm_agent_wr_frame_end``     killed
M064   ``sch_dec_parse_fetch``      ``dec_parse_row_end_hold``    killed
M065   ``sch_dec_parse_fetch``      ``dec_parse_wide_random``     killed
M066   ``sch_dec_parse_fetch``      ``dec_parse_wide_random``     killed
M067   ``sch_dec_parse_fetch``      ``dec_parse_sparse``          killed
M068   ``sch_dec_parse_buffer``     ``dec_parse_small``           killed
M069   ``sch_dec_parse_buffer``     ``dec_parse_quad_rate``       killed
M070   ``sch_dec_parse``            ``dec_parse_paced_random``    killed
M071   ``sch_dec_parse_fetch``      ``tb_dec_rate_dense_narrow``  killed
M072   ``sch_dec_parse_buffer``     ``dec_parse_small``           killed
M073   ``sch_dec_parse_fetch``      ``tb_dec_rate_dense_narrow``  killed
M074   ``sch_dec_parse_pkg``        ``tb_dec_rate_cap_rows``      killed
=====  ===========================  ============================  ==========

M070 to M074 were not drawn. They were written for the lines of the parser's
frame end, visit order, read banks, read-ahead limit and read buffer size,
each undoing one part of the read path's repair (Design Review Record,
section 10), and were run with ``dv/mutants/run.py --rows``. M070 first
survived ``dec_parse_paced_frames``, whose 312x10 runs no longer fill the
agent's queue at the frame end, and M071 first survived
``tb_dec_rate_dense_rows``, whose frames keep full rate with the read-ahead
limit alone. Each then took the test that kills it in the table.

``mux_context_blocks`` and ``mux_context_short`` drive ``sch_mux_context``
alone with frames of one to six slice columns at any place in the 32
columns, one to three segment rows in one or two slice rows, gaps between
steps, held steps, resets and a new window after every frame. Each fire
stores a random context, and whenever a held step of an open column finds
its bank, the context returned must be the one last stored for that column.
A held step may wait at most 44 clocks for its context, which is two jobs of
20 clocks and four more. Once a frame of at most three columns follows
another such frame or a reset, the SRAM must stay idle, as section 7.2 of
the design description states. ``mux_context_blocks`` gives every segment whole blocks of four
steps, as the mux does. ``mux_context_short`` gives segments of one to three
steps, which the mux never presents. Only the short segments kill M051: its
bank choice then evicts a changed bank to the SRAM while an empty bank is
free. With whole blocks the changed choice is never seen at the ports (the
blocks test passes on the mutant with seeds 91, 1 and 3), so M051 is
equivalent within the mux as far as the stimulus reaches.

``fm_agent_wr_frame_end`` drives ``sch_fm_agent_wr`` alone with frames of
one to four data or zero bursts of up to four beats, a frame mark at the
end, and responses one to twelve clocks after each last beat. The frame end
must pulse no earlier than two clocks after the last response of its frame
and no later than four clocks after that. Half of the frames carry the row
mark between the last burst and the frame mark, as the mux sends it, and
half leave it out. Only the frames without the row mark kill M060, which
then takes the burst count of the clock before the frame mark and ends the
frame one response early. With the row mark in every frame the mutant meets
every frame-end check (seeds 1 to 3, 400 frames each).

``dec_parse_row_end_hold`` runs two frames of 200x12 pixels in four slice
columns and two slice rows. The frame memory holds the last ``RdRowEnd`` of
each frame in the command port until 32 clocks after the frame done, which
the port allows, since it sets no limit on the wait of a command. The parser
must start a frame only with an empty fetch (design description, section 6),
and the testbench checks at every frame start, in every test, that no read
command waits and no read beat is due. M064 lets the fetch report idle once
its last row has ended, so the next frame starts while the row end still
waits, and the check fails. In the other ``dec_parse_*`` tests the memory
takes the row end long before the frame done, and the mutant meets every
check. The top-level tests were not run on M064.

5.3 Row M044
------------

M044 sets the reset value of ``ahead_start`` to one. After every reset the
mutant starts one look-ahead of the next block's k and QP on the tag that the
block sequencer shows in the first clock after the reset. A reset of one
clock is legal (interface datasheet, section 3.7), and the tag can then still
come from the power-up value of the parser's frame register, so the stray
look-ahead can step the QP delay count of any slice column. It also loads the
look-ahead QP and k and sets the ready flag of the look-ahead. The decoder is
idle after a reset, so no step fires before the next frame start, which
clears the ready flag and starts a look-ahead of its own that overwrites QP
and k two clocks later. A column's count is restarted by the first block of
the column in every slice before any other block reads it. The mutated value
is therefore never seen at the ports of the unit, and no test can kill it.

``prove.py`` proves M044 equivalent with a two-copy harness, because eqy
matches the two copies point by point and the changed reset value fails at
its own point. The harness runs the original and the mutant from one power-up
state with shared inputs and a reset of any length at any clock, and asserts
in every clock that ``step_k`` and ``block_qp`` are equal. It also asserts
the invariants that make the proof inductive: every register outside the
look-ahead is equal, the look-ahead registers are equal once a frame start
has followed the last reset, and the count of a slice column is equal once
the column has been started since that frame start. SymbiYosys proves it by
k-induction of depth 1 with bitwuzla, and the proof and the cover below take
about a minute. The k store is replaced by a stand-in whose reads return one
free word shared by both copies. The harness asserts that both copies write
the store alike and that they read one address whenever both read in one
clock, so the stand-in behaves as one memory with any content.

The proof rests on the assumptions in the following table, each a property
of the parser around the unit. The ``rate_env_*`` tests run the parser unit
testbench with a checker of all three bound to the unit, from the first
reset on and in reset clocks as well (a tall, a deep and a 30-column frame,
resets in mid-frame, and a random start).

=============================================  ==============================
Assumption                                     Source
=============================================  ==============================
Every step 3 finds the look-ahead ready,       ``a_ahead_in_time`` of the
also in a clock of reset                       parser checker out of reset
The k store is never read and written in one   ``a_port_shared`` of the
clock                                          parser checker out of reset
After a frame start, a block that is not the   slice format (QP delay per
first of its slice column reads the count of   slice) and the raster order of
a column whose first block has been looked     the block sequencer (design
ahead since that frame start                   description, section 6)
=============================================  ==============================

After the proof ``prove.py`` runs the harness's cover to a depth of 8 clocks
and fails unless it is reached. The cover is the mutant's stray look-ahead
into a column other than 0 followed by a step 3 after the next frame start,
which is reached in five clocks, so the assumptions leave the case of the
mutant open. The harness does not prove M043, nor a mutant that loads
``block_qp`` from the look-ahead's own QP, and both end with a failed
induction step.

6 Formal Proofs
===============

6.1 Harnesses
-------------

The FIFO, the zero queue of the mux and the memory agent are also proven
with SymbiYosys. A harness in ``dv/formal`` instantiates the unit, leaves
every input free and states each property as a clocked assertion of one
expression over shadow registers, because the formal front end takes no
implications or sequences. The first
clock is a reset, and a reset may be applied again at any clock. The memory
may stall any channel for any time, and is assumed to send a write response
only for a burst whose last beat it has taken, and read data only while a
read burst is open. The frame geometry is free and may change at any clock,
but for the address check of section 6.2 and the slice size of the zero
queue.

Order is checked with one tracked entry. A free input selects any push, and a
shadow counter holds the number of entries ahead of the tracked one, which
drops with each pop. The entry must then be at the head with its own data
whenever nothing is ahead of it. Since any entry can be the tracked one,
an entry lost, duplicated or reordered fails the proof. The same tracker
(``sch_fifo_track``) serves the agent, where the tracked entry is a write
burst against its data beats or a read command against the beats that answer
it.

The zero queue of the mux (``sch_mux_zero``) is proven in the same way, with
the tracked entry followed from the queue through the chunker. Its input is
assumed to hold no entry of the unused kind and no fill that starts at or
past the slice size, and a concurrent assertion checks that the mux keeps to
this. The chunker takes the beats of a fill from the slice size, so the slice
size is assumed to change only while the queue is idle. The mux takes it from
the encoder shadows, which load only at an SOF taken while no encode runs
(design description, section 6), and the queue is empty by then.

The memory agent has no size parameters, so it is proven with its eight
outstanding bursts per direction and four open slice rows. The proofs of the
agent are split into groups. The write data group carries helper invariants
that tie the tracked burst to its place in the agent's burst FIFO. The read
data group walks every place a read command can be, from the command queue
to the beats for the parser, and requires each beat or burst to carry the tag
of the command it belongs to. Both need the outstanding group's invariants,
and the write data group also needs the page group's, so these join them. A
helper invariant is asserted and proven like any other.

6.2 Results
-----------

``make formal`` runs every proof and fails on a failed or undecided proof, or
one whose tool did not run. The proofs are listed in the following table, with
the make target of each. The FIFO is proven by PDR at the depths up to 8 and
by k-induction of depth 4 at depth 32, where PDR had not finished after four
minutes. For the induction the FIFO harness adds helper invariants that place
the tracked entry in the FIFO's body. The depths cover those of every FIFO in
the design (2, 3, 4, 8 and 32). The agent is proven by k-induction of depth 6.

The zero queue is proven by k-induction of depth 4 at DEPTH 2, 4 and 64, the
deepest queue that the RAM wrapper keeps in flops. Its harness reads the RAM
array as flops and adds helper invariants that place the tracked entry in the
head register or in its RAM word, and that tie a fill's next beat and beats
left to the slice size. The fill end property is proven that way, in 12
seconds at DEPTH 64 (``make formal-sch_mux_zero.depth64``). With PDR, the
same property at DEPTH 2 (``make formal-sch_mux_zero.depth2``) was still
undecided after six minutes, because PDR has to learn the 19-bit sum and
compare as clauses.

Every proof is unbounded but one. The burst addresses of the agent are
checked by bounded model checking to a depth of 12 clocks, on a frame of
eight slices of under 64 beats with the configuration held, because the
solver stalled for ten minutes at the seventh clock on the full-width
address product. Twelve clocks take the first commands after reset through
the agent, including a burst split at a 4 KB page.

=============================================  ============  ================  ==========  ==========  ==========================
Property                                       Unit          Parameters        Engine      Depth       Make target
=============================================  ============  ================  ==========  ==========  ==========================
level equals pushes less pops                  ``sch_fifo``  WIDTH 4,          abc pdr,    unbounded   ``formal-sch_fifo.depth2``
                                                             DEPTH 2, 3, 4,    smtbmc                  to ``depth32``
                                                             5, 8 and 32       yices (32)
tracked entry stays inside until it leaves     ``sch_fifo``  as above          as above    unbounded   as above
tracked entry at the head, with its data,      ``sch_fifo``  as above          as above    unbounded   as above
when nothing is ahead of it
no push when full, no pop when empty           ``sch_fifo``  as above          as above    unbounded   as above
output valid when not empty, input ready       ``sch_fifo``  as above          as above    unbounded   as above
when not full, from the second clock after
reset
encoder and decoder never hold the same        agent         fixed             smtbmc      unbounded   ``formal-sch_fm_agent.rows``
slice row                                                                      yices
a read passes the interlock only to a row      agent         fixed             smtbmc      unbounded   ``formal-sch_fm_agent.rows``
the encoder does not hold, and a write only                                    yices
to a row the decoder does not hold
a write and a read of one row never pass in    agent         fixed             smtbmc      unbounded   ``formal-sch_fm_agent.rows``
one clock                                                                      yices
at most 8 write and 8 read bursts              agent         fixed             smtbmc      unbounded   ``formal-sch_fm_agent``
outstanding                                                                    yices                   ``.outstanding``
bursts of 1 to 16 aligned beats, none          agent         fixed             smtbmc      unbounded   ``formal-sch_fm_agent.pages``
crossing a 4 KB page, on both channels                                         yices
write beats only after their address, and      agent         fixed             smtbmc      unbounded   ``formal-sch_fm_agent``
``wlast`` on exactly the last beat of each                                     yices                   ``.write_data``
burst
read beats for the parser only while a read    agent         fixed             smtbmc      unbounded   ``formal-sch_fm_agent``
command is open, each with the tag of the                                      yices                   ``.read_data``
oldest open command
a write command's bursts start at its beat     agent         8 slices of       smtbmc      12 clocks   ``formal-sch_fm_agent``
in its slice, follow each other, carry its                   under 64 beats    bitwuzla                ``.addresses``
beats and stay within the slice region
the write slot limit less the slots charged    agent         fixed             smtbmc      unbounded   ``formal-sch_fm_agent``
equals the slots that no burst and no waiting                                  yices                   ``.outstanding``
command holds
a zero fill sent with two write slots free     agent         fixed             smtbmc      unbounded   ``formal-sch_fm_agent``
never waits for a slot, assuming the source                                    yices                   ``.zero_credit``
sends fills only then
each zero queue entry is offered as soon as    zero queue    DEPTH 2, 4        smtbmc      unbounded   ``formal-sch_mux_zero``
it leaves the queue, as commands of the                      and 64            yices                   ``.depth2``, ``.depth4``,
entry's kind, slice and row that cover its                                                             ``.depth64``
beats in 16-beat steps, and nothing of it is
offered after its last command
the last command of a zero fill ends at the    zero queue    as above          as above    unbounded   as above
slice region end, assuming the slice size
holds while the queue is not idle
=============================================  ============  ================  ==========  ==========  ==========================

Every proof of the table passed in the last run of ``make formal``, which
took 16 minutes with two jobs on a heavily loaded machine.

6.3 Assertions in Simulation
----------------------------

Each proven property is also a concurrent assertion in a bound checker, as
the following table shows. The checkers are listed in the checker file list,
so every top-level test runs them. The unit testbenches read their own file
lists, so ``dv/formal/formal.mk`` runs the FIFO and agent unit benches again
with the new checkers bound, as the tests ``sva_fifo_*`` and
``sva_fm_agent_*``, and one bench each of the mux, parser, ingest, decision,
output and mode decision loop with the FIFO order checker bound, the mux's
also with the zero queue checker. The mux bench runs there a second time
(``sva_mux_fill_reset``) with a reset of one clock during a zero fill of
every frame. In simulation the tracker takes every push that finds it free.

==================================  =====================================================
Proof                               Concurrent assertions
==================================  =====================================================
FIFO level, inside, head            ``sch_fifo_order_chk``: ``a_level_shadow``,
                                    ``a_tracked_inside``, ``a_tracked_head``
FIFO bounds and progress            ``sch_fifo_chk``: ``a_no_push_full``,
                                    ``a_no_pop_empty``, ``a_valid_level``, and
                                    ``sch_fifo_order_chk``: ``a_ready_with_room``
agent rows                          ``sch_fm_agent_chk``: ``a_rows_disjoint``, and
                                    ``sch_fm_agent_order_chk``:
                                    ``a_read_row_not_written``,
                                    ``a_write_row_not_read``, ``a_one_row_one_side``
agent outstanding bursts            ``sch_fm_agent_chk``: ``a_writes_open``,
                                    ``a_reads_open``
agent write slot credits            ``sch_fm_agent_chk``: ``a_slot_limit_sound``,
                                    ``a_slot_limit_step``, and ``sch_mux_comb_chk``:
                                    ``a_zero_room``, ``a_slots_charged``
agent pages                         ``sch_fm_agent_chk``: ``a_aw_form``, ``a_ar_form``,
                                    ``a_aw_page``, ``a_ar_page``
agent write data                    ``sch_fm_agent_chk``: ``a_w_after_aw``,
                                    ``a_wlast_place``
agent read data                     ``sch_fm_agent_order_chk``: ``a_r_after_cmd``,
                                    ``a_r_tag``
agent burst addresses               ``sch_fm_agent_order_chk``: ``a_cmd_inside``,
                                    ``a_first_address``, ``a_second_address``,
                                    ``a_lengths``, ``a_slice_range``
zero queue                          ``sch_mux_zero_order_chk``: ``a_tracked_inside``,
                                    ``a_offered``, ``a_command``, ``a_fill_end``,
                                    ``a_no_repeat``, and ``a_entry_legal`` and
                                    ``a_slice_held`` for the assumptions
==================================  =====================================================

6.4 Limits
----------

The proofs have the following limits.

* The burst addresses are checked to a bounded depth on a small frame only.
  In simulation the checker takes the slice region from the configuration
  one clock after the tracked command is accepted.
* No bound on the time from a command to its burst is proven.
* The memory's ``rlast`` is left free, so the number of read beats that
  answer a command is not proven. The write side, where the agent sets
  ``wlast``, is proven.
* The slice-row rule is proven as exclusive ownership of the rows inside
  the agent. That every decoded frame shows each slice row wholly old or
  wholly new is left to the top-level tests (section 1.6).
* The word queues of the mux are written inline in ``sch_mux`` and have no
  proof. A model in ``sch_mux_chk`` checks them in every simulation. The
  slot model of the mux and the read windows of the parser have no proof.
* The zero queue is proven at depths 2, 4 and 64, not at its depth of 256 in
  the design, where the RAM wrapper places an SRAM macro that the proof has
  no model of. Its assumption that the slice size holds while the queue is
  not idle is asserted in simulation by ``a_slice_held`` of
  ``sch_mux_zero_order_chk`` in every clock that follows a busy one, except
  the clock after a reset, which empties the queue.
