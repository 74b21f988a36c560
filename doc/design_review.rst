.. =============================================================================
.. design_review.rst : review findings on the plan and their fixes
.. =============================================================================

####################
Design Review Record
####################

The plan was reviewed before design work by reviewers who had no part in it
and worked only from the requirements and the plan. A second review of the
plan followed with five further cases, and a third review covered the
decision loop, the neighbourhood store and the cost cap once they were
designed. Each finding below gives the failing
case, its severity, the fix now in the specification, and the test or run
that covers it. Tests named ``tb_*`` are top-level tests, the others unit
tests or the model's self-test.

1 First Review
==============

The findings of the first review are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Near the end of a slice the budget allows about 71 bits, but midpoint
       coded at the block's QP costs about 115 and the block is not
       two-color, so no candidate fits.
     - serious
     - Midpoint bit counts are fixed per depth and rate, so the forced-mode
       reserve is one number per configuration and midpoint is always
       allowed. Fullness starts at the tail reserve.
     - model self-test (budget and noise cases), ``decide_all``,
       ``tb_noise``
   * - R2
     - A group of four values with escapes needs up to 88 bits, but one
       48-bit slot per step cannot feed it and the parser stalls or
       misparses.
     - serious
     - Before each step the model assigns slots until the fill reaches the
       substream's largest step.
     - ``mux_large`` and ``mux_random_*`` (largest groups in consecutive
       steps), model self-test
   * - R3
     - An 8-pixel last slice, or a 64x2 slice at 6 bpp, cannot hold its
       opening slots and reserves.
     - serious
     - A narrower last slice gets the full-slice budget, and a geometry below
       the smallest legal slice is refused.
     - ``regs_default`` (legality), ``tb_cfg_check``, ``tb_min_slice``,
       ``tb_last_slice``
   * - R4
     - A new QP table followed by a partial update makes the decoder misparse
       the untouched slices.
     - serious
     - The format set is committed only at the end of a full-frame encode or
       by an explicit commit, and a partial update with another format set
       is refused.
     - ``regs_default`` (commit rules), ``tb_partial``, ``tb_format_change``
   * - R5
     - A one-slice update while the panel refreshes can decode a slice with
       an old head and a new tail.
     - serious
     - The memory agent orders encoder writes and decoder reads of one slice
       row (see S2).
     - ``fm_agent_directed``, ``tb_partial``, ``tb_concurrent``
   * - R6
     - With 64-pixel slices a next-segment burst issued at segment start
       arrives too late and the decoder reaches 2.56 pixels per clock.
     - serious
     - One read window per slice of the row, refilled by consumption at
       least two segments ahead.
     - ``tb_throughput_64`` (4.000 pixels per clock in both directions)
   * - R7
     - Re-bursting from an old waiting header slot costs more than one beat
       per clock.
     - minor
     - A waiting header slot is written by its own short strobed burst.
     - ``mux_random_*`` (bus beats per clock, at most 0.48 measured)
   * - R8
     - Equal-cost candidates and search offsets -k and +k have no defined
       order, so encoder and decoder can drift.
     - minor
     - One total tie order for the decision and the search.
     - ``decide_all`` (equal-J ties in every pair), model self-test
   * - R9
     - A shared multiplying quantizer puts four multipliers in series in one
       clock.
     - minor
     - DPCM and block prediction use power-of-two steps.
     - synthesis timing, once those evaluators exist (planned)
   * - R10
     - A narrower last slice has fewer blocks per segment, and a budget is not
       always a whole number of 48-bit words.
     - minor
     - Segment length is per slice, the model never assigns a slot past the
       budget, and the final part-word is zero.
     - ``mux_narrow``, ``tb_last_slice``, model self-test, the memory
       compare of every top-level test

2 Second Review
===============

The five cases of the second review were checked against the specification
as it stands. All five held for the plan, and the specification now settles
each of them as listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A decoder frame that starts during a full-frame encode with a new
       format set reads new slices with the old set.
     - serious
     - A format-changing full frame waits until the decoder has finished its
       current frame, and the decoder starts no further frame until that
       frame is committed.
     - ``regs_default`` (hold rule with a waiting SOF), ``tb_format_change``
   * - S2
     - Choosing old or new per slice deadlocks when the decoder waits in one
       slice for words that the encoder writes only after it has passed
       another slice that waits for the decoder.
     - serious
     - The order is settled per slice row, so a waiting side never needs the
       other to pass a slice it holds.
     - ``fm_agent_directed`` (interlock cases in both directions)
   * - S3
     - The decoder reads a header word that the encoder has masked with
       WSTRB and writes only much later.
     - serious
     - A slice row completes only when every write of the row, late header
       bursts included, has been acknowledged, and the decoder does not enter
       a row that has started and not completed.
     - ``fm_agent_directed``, ``tb_partial``, ``tb_concurrent``
   * - S4
     - Zero-filling easy slices at the end of each slice row stalls the
       encoder for about 4,500 clocks in every 28,800.
     - serious
     - Whole zero beats are queued and written in idle write cycles, before
       the row's completion marker.
     - ``mux_random_*``, ``tb_throughput_flat`` (4.000 pixels per clock;
       in the long set, run by hand)
   * - S5
     - A forced midpoint block in a low-QP slice exceeds the error bound of
       its rate-control QP.
     - serious
     - The block QP of a midpoint block is ``QP_MAX``, whose bound covers the
       midpoint error at every rate.
     - model self-test, the error-bound check of every top-level test
       (``tb_noise``)

3 Review of the Decision Loop
=============================

The reviewer worked the decision loop clock by clock, the neighbourhood
store's dependency rule and the cost cap through concrete cases, from the
slice format specification and the design description alone. The findings
are listed in the following table. Both lay in statements of the documents,
and the loop's schedule, the per-slice contexts and the reserves held in
every case worked.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - A QP table whose values below ``T`` stay within 0 to 7 but run block
       row 0 at QP 0 leaves ``k = 2`` in every column. Midpoint passes it
       down, and in block row 1 at QP 7 transform codes most noise blocks
       under the cap of 384 bits, so the format's claim that such tables keep
       noise in midpoint is false.
     - minor
     - The format now claims the property for the reset tables only and
       names both ways in which other tables lose it.
     - model self-test (noise at the three rates with the reset tables),
       ``tb_noise``
   * - L2
     - A 72-pixel frame with 64-pixel slices waits in the neighbourhood store
       exactly as a 72-pixel frame of one slice does, while the design
       description said that only frames of one slice wait.
     - minor
     - The description states the wait by frame width: a needed block lies at
       least ``C - 2`` blocks back, so only frames under 80 pixels wait.
     - ``enc_nbr_full_rate_narrow``, ``tb_throughput_72``


4 Review of the Parser Context Store
====================================

The parser's per-slice demux contexts moved from flops into one SRAM behind
three banks. A reviewer worked the store's jobs and slice switches through
one to thirty slices per row, an 8-pixel last slice beside 1912-pixel
slices, 64-pixel slices at 10 bpp, a partial update, frame start and a reset
in mid-frame, from the requirements and the design description alone. The
job length, the single RAM port and the number of banks held in every case.
The findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - The rate-control paragraph of the parser's k context stopped in
       mid-sentence and lost the ring's read rule and the unit's timing
       table, which verification of the QP pipeline needs.
     - minor
     - The text and the table are restored.
     - ``dec_parse_rc_small``
   * - P2
     - With one slice per row the description of the switch, read as
       written, starts each segment from the context that the column held
       before its previous segment.
     - minor
     - The description states that with one slice per row a segment end is
       a switch only where the slice ends, so the running context carries on.
     - ``tb_slices`` (one slice per row), the store's context comparison

5 Review of the Mux Write Path
==============================

Each port of the mux's write combiner now places two words a clock, and the
balance and segment FIFOs hold sixteen and eight entries. A reviewer worked
the write path through three-word ends of a slice, one-block segments beside
1912-pixel slices, 64-pixel slices at 10 bpp, zero fills while the next
segment waits, write-channel backpressure during a flush and a reset in
mid-frame, from the requirements and the documents alone. The drain kept up
with one step a clock in every case worked. The findings are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - At slice end the waiting slots leave with the last step, so an entry
       of a balance FIFO can hold three words of a component, while the
       description bounded a step at two words and sized the drain to it.
     - minor
     - The RTL holds three words an entry and places them over two clocks.
       The description now states the slice-end case.
     - ``tb_last_slice``, ``tb_throughput_1912`` (a one-block slice in every
       slice row, compared with the model byte for byte)
   * - M2
     - A flat 10-bit frame at 10 bpp with 1912-pixel slices beside an
       8-pixel slice needs 34 zero fills per slice row, 1,088 clocks at the
       fill spacing of 32 clocks against 960 clocks of input.
     - serious
     - The fixed spacing is gone. The agent returns its write slots to the
       mux as a credit limit. A zero fill goes whenever no data burst
       waits, two slots stay free after it and the beats of the fill before
       can have left the write data channel. Fills never hold more than six
       of the eight slots nor wait for one in the agent. The Schorl-FBC
       Design Description, section 7.7, gives the reserve and the rate it
       covers. The encoder now takes the frame at 4.000 pixels per clock.
     - ``tb_throughput_1912_flat``, ``mux_zero_pace`` (fills against a
       memory of 200 cycles while data arrives),
       ``formal-sch_fm_agent.outstanding``,
       ``formal-sch_fm_agent.zero_credit``

6 Review of the Storage Cuts
============================

Four units were restructured to cut storage: the neighbourhood store now
reads the line pair above two blocks ahead from one RAM of four macros, the
mux queues words one item each and keeps its zero queue in SRAM, the
block-prediction evaluator holds each block once in one of two slots, and
the parser writes its segment-end context straight into its bank. A reviewer
worked these through from the Schorl-FBC Design Description, the Schorl-FBC
Interface Datasheet and the Schorl-FBC Slice Format, with the Schorl-FBC Test
Plan for test names only. The RTL was not read, and no test was run.

Several cases held. The store's port carries one read and one write-back of
512 bits in every four clocks, and no column is overwritten before the last
block that needs it has read it. Coded rows of one and two blocks, which a
partial update of an 8-pixel last slice gives, wait for feedback without a
deadlock. A slice size or format change cannot reach the fills of a frame,
because the next SOF waits for that frame's last write response. A reset in
mid-frame leaves nothing that a later frame reads. The parser's slice switch
with an 8-pixel last slice still finds each context in time. The findings are
listed in the following table. Counts marked as estimates come from the
figures of the design description and were not simulated.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - Neighbourhood store. At full rate a head arrives at clock ``H`` and its
       read-ahead item is read at ``H`` and ``H + 1``, so the write-back of a
       block fed back meanwhile has only ``H + 2`` and ``H + 3`` left in the
       four clocks. Line 1 of the item stays on the RAM outputs through these
       two write clocks until the head moves at ``H + 4``. The description does
       not say that ``sch_ram_sp`` keeps its read data through write and idle
       clocks. The IHP macro writes through when its read enable is set with
       the write, and a wrapper or memory model that does so hands the
       write-back line to the evaluators as line 1 of the item. The zero queue
       reads each entry once while pushes take its port, so it relies on the
       same rule unless its head is registered, which the description does not
       state either.
     - minor
     - Section 5 of the design description now states that the read data
       holds through write and idle clocks, which the wrapper gives by
       driving read enable low in every write clock.
     - the RAM wrapper tests (``make run-ram_tiled`` and the other ``ram_``
       tests), read data held over writes of the word just read
   * - N2
     - Neighbourhood store, 64-pixel frame (``C = 8``), where an item is taken
       from the hold. Block L is fed back at ``P`` and the next block at
       ``P + 4``, and the hold takes the next block at the end of ``P + 4``. An
       item of L fetched in ``P + 4`` is forwarded if L still counts as the
       last fed-back block in that clock. If the two lines leave the hold in
       two clocks, as from the RAM, line 0 comes from L and line 1 from the
       next block. The description gives neither the clock from which a pulse
       counts as fed back nor the clocks in which a forwarded item leaves the
       hold.
     - minor
     - open
     - ``throughput_narrow``
   * - W1
     - Mux word queues, estimate. A 1920x1080 frame at 10 bpp has 1912x2 slices
       beside an 8-pixel slice. In every block row, Co carries full-range noise
       with Y and Cg flat over blocks 0 to 36 and 200 to 238 of the wide slice.
       DPCM codes these blocks in about 386 bits, under the cost cap, with
       2-bit headers and Co groups near 88 bits. Rule 2 allows both runs, since
       the flat blocks in between cost 36 bits. The header and Y words of the
       wide slice lag, so runs with two unfilled slots wait until a word lies
       beyond the window, and its bank can hold ten lines (30 beats) at segment
       end. That flush leaves at one beat a clock, behind up to 16 beats of a
       fill of the 8-pixel slice of the row before. The 8-pixel segment runs
       four steps in the other bank and cannot close before the flush and its
       pushes end, so the next segment finds no bank for up to about 44 steps.
       At 1.6 to 1.8 Co words a step the Co queue refuses a step after 21
       items, which is eleven to thirteen steps. With a ten-line backlog the
       coder is held for roughly 15 to 30 clocks, and with seven lines still
       for several, in each of the 540 slice rows. The ingest ring has 32 spare
       words (64 clocks of input), and the encoder never runs ahead of its
       input to win clocks back, so the input falls below four pixels per
       clock. The sixteen step entries before the change held 16 steps, so
       neither depth was set from this wait.
     - serious
     - open. A simulation of ``throughput_1912_co`` confirms the cause. Each
       wide slice ends with about 25 beats in its bank, the 8-pixel segment
       waits about 25 clocks to close, and every held step is refused by the
       Co word queue. The step FIFOs gave 3.91386 pixels per clock. Deeper
       word queues alone do not suffice, as 36 and 48 items in a trial build
       gave 3.95704 and 3.98441. The next segment must be able to start while
       the flush runs. A third bank of ten lines, with each bank keeping the
       end of its own segment and the banks flushing in turn, gave 4.00000 in
       a trial build, which also passed the mux unit tests and the top-level
       throughput, rate, partial and reset tests, but it adds about 4,100
       flops. With it the Co queue still needs 24 items (16 gave 3.99204),
       and the windows ten lines (nine and eight gave 3.99378 and 3.96898).
       Starting the next segment in the lines that the flush frees would
       cost few flops but needs a second head in each window.
     - ``throughput_1912_co``, which measures 3.92601 pixels per clock in the
       encoder and is listed as a known issue
   * - W2
     - Mux zero fill. A 64x6 slice at 8 bpp has ``B = 3072`` and a region of 24
       beats. When its next slot at slice end is 62 or more, beat 23 holds data
       and no zero beat is left. Rule 2 lets the slice spend up to
       ``B - T = 2577`` bits, and with the fills assigned ahead at its end its
       slots can reach 62. Since an entry now holds only its first beat and the
       count is derived at the head, an entry pushed for such a slice would
       give a command of no beats. The description does not say that such a
       slice queues no fill and that its row mark still follows.
     - minor
     - open
     - the mux checker's assertion that no fill of zero beats is queued
       (Schorl-FBC Test Plan, section 6.1), ``no_fill``
   * - W3
     - Mux proofs. The Schorl-FBC Test Plan, sections 6.2 and 6.4, still gives
       the zero queue a depth of 32, whose FIFO is proven on its own at that
       depth, and calls the balance FIFOs ``sch_fifo`` instances of depth 4.
       The zero queue now holds 256 entries in SRAM, and the word queues are
       shifting queues of 24 and 8 items, so neither is covered by the FIFO
       proof. The zero queue is proven only at depths 2 and 4, and the word
       queues by no proof. The design description, section 12, still says that
       the mux holds four balance FIFOs of sixteen entries.
     - minor
     - The test plan, section 6.4, now gives the word queues as unproven
       and the zero queue as proven at depths 2, 4 and 64 in SRAM-free form,
       and section 6.2 no longer gives 32 as its depth.
     - ``formal-sch_mux_zero`` (depths 2 and 4), the word queue model of the
       mux checker
   * - B1
     - Block-prediction evaluator. After an idle spell the store offers three
       blocks back to back. Section 3 of the description still has the
       evaluator take each block into a skid whenever it is empty, the third
       after five clocks, and count its 11 clocks from the move out of the
       skid. Section 12.2 has no skid, takes the third block after eight clocks
       and counts 11 clocks from the search start. Section 12 still describes
       two copies of the search window and a skid. A checker or testbench built
       from section 3 fails on the evaluator as described in section 12.2.
     - minor
     - Section 3 of the design description now gives the two slots, the
       latency counted from the search start and the third block taken 8
       clocks after the first.
     - none yet
   * - B2
     - Block-prediction evaluator, candidate held by the decision. Block N
       waits in the output register, block N + 1 is in the residual register
       and has passed the quantizer stage, so its slot is free, and block N + 3
       is taken into that slot. The ready of the candidate enables only the
       residual and output registers. If the quantizer stage loads in every
       clock, it rebuilds N + 1 from the source pixels of N + 3 in the slot.
       The description does not say what loads the quantizer and distortion
       registers once per block.
     - minor
     - open
     - none yet
   * - D1
     - Parser context store. Section 8.3 now writes the segment-end context
       into its bank in the step clock, while section 12 says that the write
       was taken one clock late to move the context out of the bank's path.
       Before the write was delayed, the flat run of ``make synth`` reported
       this path, from the running context into a bank, as the design's latest,
       with 0.01 ns to spare. No synthesis figure after the change is given,
       and the parser has not been laid out.
     - minor
     - Section 12 no longer gives the late write. The flat synthesis after
       the change meets 12.5 ns by 0.02 ns with its four latest paths in the
       DPCM evaluator, and the layout of the parser meets setup by 0.337 ns
       at the slow corner (section 12.1).
     - ``make synth``
   * - D2
     - Parser fetch. A 72x6 slice at 6 bpp has ``B = 2592`` and a region of 21
       beats, so its last line holds one beat. With two or more slices per row
       the fetch never picks a column twice in a row, so the next beat to land
       belongs to another column. The description does not say how the line
       register, which now holds the first beat of a line in its low half,
       completes or writes a line of one beat at slice end.
     - minor
     - open
     - ``odd_line_end``

7 Review of the Candidate Hand-off
==================================

The decision now keeps only the scores of the candidates, and each evaluator
holds the code and reconstruction of its taken candidates until a retire
pulse at offset 4 (design description, sections 2 and 11.5). A reviewer
worked the hand-off clock by clock from the requirements and the documents
alone, without the RTL: the transform candidate of block N + 1 taken before
a late midpoint candidate of block N, a late block-prediction candidate, a
full code queue, block N + 1 launched at offset 3 of block N while the
payload of N + 1 waits in the output register, a segment and a slice start,
a reset of one clock in mid-block, and the full-rate pace with the
transform's output register loading after the retire. The text reviewed has
holds of one entry in the transform and block-prediction evaluators and of
four in the midpoint evaluator. The capacity of the holds, the payload at
offsets 3 and 4 and the pace of four clocks per block held in every case
worked. The findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - Block N has its transform, block-prediction and two-color scores in
       the banks, the DPCM evaluator holds it and the code queue has room.
       The midpoint evaluator is late, and the midpoint score of N is valid
       for the first time in clock t. Section 11.1 counts a score that
       arrives in the launch clock as present for every non-DPCM candidate,
       so N launches in t. At offset -1, which is t, the decision takes the
       tag, QPrc and lambda from the midpoint bank, but the score enters
       the midpoint queue at the end of t and reaches the bank at t + 1 at
       the earliest. The bank still holds block N - 2, whose tag, QPrc and
       lambda would be taken for N. Section 11.5 allows the same-clock count
       for the transform and block-prediction candidates only, which
       contradicts section 11.1.
     - serious
     - The text of section 11.1 was wrong and the RTL right. Section 11.1
       now counts a score in the launch clock for the transform and
       block-prediction candidates only, as the decision does. The
       midpoint and two-color scores must be in their banks.
     - ``decide_late`` and its variants, whose midpoint evaluator is at times
       the last to answer and which counts the launches in the clock of a
       score's arrival for each candidate
   * - H2
     - Block N - 1 launches in clock L and block N in L + 8. Section 11.3
       forms U and the room of block N at its offset 2 (clock L + 11) from
       the DPCM cost of block N - 1, but the loop interface states that the
       DPCM result holds from offset 6 to 9 only, which for N - 1 ends with
       clock L + 10. An evaluator built to that text hands the decision a
       stale cost. In ``decide_late`` (seed 61) an evaluator model that
       drove noise after offset 9 made the decision code block 5 of the
       first frame as midpoint where the model chose DPCM. The general rule
       of section 11.1, that a register holds until the next block's offset
       k, covers the case, but the loop interface does not say so.
     - minor
     - The loop interface now states that the result holds until offset 6
       of the next block.
     - ``decide_late`` (its DPCM evaluator holds the result until the next
       block's offset 6)

8 Review of Release 1.0
=======================

Release 1.0 was reviewed against the requirements, the interface datasheet,
the design description and its own runs. A reviewer built concrete cases at
the top-level ports (DEC_EN changed around a format change, a one-block last
slice at full rate, one-clock resets during traffic) and read the test
runner, the known-issue list and the layout constraints. The findings are
listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A full frame with a new format set is taken with DEC_EN clear, and
       DEC_EN is set while it is written. The decoder starts at once with
       the old committed set, and the row interlock lets it read a row of
       the new layout that is half written. In the same way, a format
       change whose SOF is held for a running decoder frame is taken as
       soon as DEC_EN is cleared, while that frame still reads the old
       layout. The format-change term of the register block included
       DEC_EN.
     - serious
     - A format change no longer depends on DEC_EN. Its SOF is held while a
       decoder frame runs, and no decoder frame starts from its take until
       it has committed (interface datasheet, section 3.5).
     - ``tb_format_dec_en_late``, ``tb_format_dec_en_clear``,
       ``tb_format_dec_en_early``, ``regs_default``
   * - R2
     - A format-changing SOF is held for a running decoder frame, and
       STATUS is read during the hold. FMT_HOLD reads 0, because it was set
       only by the take.
     - minor
     - FMT_HOLD is also set from the clock after such a SOF is first held
       (interface datasheet, section 4.3).
     - ``tb_format_hold_status``, ``regs_default``
   * - R3
     - A 72x240 frame of 64x4 slices at 10 bpp, decoded from memory that
       answers in 40 clocks with the sink always ready. The output misses a
       clock at the 8-pixel slice of lines 200, 204, 216 and 232, and 73
       times in a 72x1080 frame. The lookahead buffer asked for
       its next line a clock after the step that made room for it, and a
       line is used two clocks after its read, so step 2 of the one-block
       segment waited a clock. Nine blocks per block row leave the decoder
       no spare rate, and the lost clocks used up the head start of the
       first block row.
     - serious
     - A buffer asks for a line in the clock of the step that makes its
       room, and the fetch holds two landing lines instead of one, so that
       a burst of landing lines cannot take the port from the lookahead of
       a fresh segment (design description, sections 8.1 and 8.2).
     - ``tb_dec_rate_72``, ``tb_dec_rate_72_1080``, ``tb_dec_rate_1912``
       and ``dec_parse_wave_rate``
   * - R4
     - A one-clock reset while the mux writes a zero fill. The zero queue
       checker compared the slice size from before the reset with its reset
       value, and fourteen further properties failed after one-clock resets
       because their ``disable iff`` read ``rst_n`` after the edge that
       samples it. The design's data was right in every case.
     - minor
     - Every bound-checker property is disabled by the sampled ``rst_n``,
       and each property that looks back a clock also requires ``rst_n``
       high in that clock.
     - ``tb_reset_zero_fill``, ``tb_reset_pulse``, ``mux_fill_reset``,
       ``sva_mux_fill_reset``
   * - R5
     - A one-clock reset during traffic. ``m_axis_tvalid``,
       ``m_axi_awvalid``, ``m_axi_arvalid``, ``m_axi_wvalid``,
       ``m_axi_bready`` and ``m_axi_rready`` came from flops with a
       synchronous reset and stayed high in the clock in which ``rst_n`` was
       low, so a sink could take a transfer at the reset edge.
     - serious
     - Each of these outputs is gated with ``rst_n``, as ``s_axis_tready``,
       ``pready`` and ``irq`` were. The testbench's quiet check starts at the
       first clock of a reset.
     - ``tb_reset_pulse``, and the quiet check in every top-level test
   * - R6
     - A listed known issue excused any failure of its test, so a corrupted
       slice, a failed assertion or a hang on the Co noise frame would have
       passed.
     - serious
     - A known issue names the one expectation it excuses, and any other
       failure of a listed test fails the run (test plan, section 2).
     - ``tb_throughput_1912_co`` and ``tb_throughput_1912_co_rs``
   * - R7
     - Every port of every unit layout has a maximum delay of 30 % of the
       period, so the two sides of a path between units may use 17.5 ns
       together, and no load, drive or input transition is set. The paths
       between units are timed only by the synthesis estimate of the whole
       design.
     - serious
     - None. The layouts stay unit by unit, and the README lists the paths
       between units as untimed by any layout.
     - none
   * - R8
     - Eleven statements of the interface datasheet and the slice format
       specification did not hold for the design as written or left a rule
       to guess: the wait for the previous frame before a SOF, the clock of
       a frame's completion, stalls on corrupted data, strobes low for
       another burst, the clamp of the DPCM predictor choice, unlisted bits,
       WC with ``pstrb``, the end of a frame's last line, the input of a
       refused frame, an illegal partial update and the disabled encoder.
     - minor
     - The documents now state what the design does (interface datasheet,
       sections 2.2, 3.1 to 3.6, 4.1, 4.3 and 4.5; slice format
       specification, section 3.5).
     - none, documents only

9 Review of the Parser Lookahead
================================

The parser lookahead of release 1.0 let the decoder output stall on frames
with a one-block last slice (a 200x600 frame of 64x6 slices and a 248x480
frame of 120x4 slices at 10 bpp). It was changed to three lookahead buffers,
reads ahead of landing writes and a port order by segment (design
description, sections 8.1 and 8.2). A reviewer who had no part in the change
read the requirements and the new text of sections 8.1 to 8.3, worked
switches, slice row ends, context store jobs and the landing-line hold
through them clock by clock, and recomputed the bytes at a switch and the
lines of a window. Verifiers who read no RTL body swept frames at the top
level and at the parser's ports. The findings are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - The buffer of the segment after a one-block segment was loaded only
       when that segment started, four clocks before its switch. The next
       segment then began with about one line, the back buffer took the
       port first until it held a full head whenever its segment started,
       and landing lines were forced into the RAM when a third one landed.
       The fresh segment of column 0 after the 8-pixel slice waited two to
       three clocks in every slice row, and the output showed gaps once the
       slack of the first block row was spent.
     - serious
     - A third buffer is loaded while the segment two before its own runs.
       The port goes to the buffers in the order of their segments, and a
       landing line waits for a clock without a read while the fetch stops
       the read beats.
     - ``tb_dec_rate_200``, ``tb_dec_rate_248``, ``dec_parse_triple_rate``,
       ``sweep_wave_248``
   * - L2
     - A buffer of three lines held 96 bytes less the offset of its first
       slot at a switch. A continuing segment that starts at offset 30 and
       whose steps draw 7 + 6 slots waits a clock at step 1, and 7 + 6 + 6
       slots from offset 16 wait at step 2.
     - serious
     - Each buffer holds four lines, at least 97 bytes past its first slot.
     - ``sweep_fresh_10``
   * - L3
     - With 17 to 30 slices per row a window held 16 lines, and a segment of
       112-pixel slices near the cost cap needs 28. Its refill waits for a
       quarter window of room and then the read latency. A 1904x64 frame at
       QP_INIT 0 decoded at 3.82 pixels per clock, and a 1864x192 frame of
       80x24 slices at 8 bpp showed 23 gaps.
     - serious
     - The read buffer holds 1024 lines, so every window can hold a segment
       of its slice at the cost cap.
     - ``tb_dec_rate_spr17``, ``tb_dec_rate_sweep_2``
   * - L4
     - The text did not say that the lookup after a switch leaves a back
       buffer that already holds its segment, for three or more slices per
       row as well as for two.
     - minor
     - Section 8.2 gives the use of the buffers for every count of slices
       per row.
     - none, document only
   * - L5
     - The storage table and section 12 still gave two lookahead buffers and
       five column reads, and the rate claims named no test for each frame.
     - minor
     - Sections 8.2, 8.9 and 12 give the present stores and a table of the
       rate tests.
     - none, document only
   * - L6
     - At frame start the fetch reads the first slice of every column in
       turn. A 632x286 frame of 104x22 slices at 8 bpp and QP_INIT 1 on a
       fine wave costs nearly the cost cap in its first slice row, and the
       data of block row 1 of column 5 lands about 220 clocks after the
       parser asks for it, after the output has started (3.99443 pixels per
       clock).
     - serious
     - None in this change. Mended by the read order and banks of section
       10 (D2 and D3).
     - ``tb_dec_rate_dense_start``
   * - L7
     - The fetch reads one slice ahead of its consumer. In a 72x96 frame of
       64x4 slices, whose slice rows parse in 72 clocks, read data 120
       clocks late with random gaps leaves every second fresh slice of
       column 0 waiting about 60 clocks. The throughput target assumes
       memory answering in 40 cycles.
     - minor
     - None. Listed as a known issue.
     - ``sweep_gap_spr2_w1_10`` (known issue)

10 Review of the Read Order and Banks
=====================================

The decoder could stop for good after a frame when read data came in short
bursts with long pauses, and after the lookahead change frames whose first
block rows cost near the cost cap left gaps in the output. The parser now
ends a frame only with its fetch idle, visits urgent columns first, holds its
read buffer in two banks of 1024 lines with a hold of three landing lines,
and limits bursts of columns that are not urgent (design description,
sections 6 and 8.1). A reviewer who had no part in the change read the
requirements and sections 3, 5, 6, 8 and 9 of the design description with
sections 3.3 and 3.5 of the interface datasheet, and worked the cases
through a clock model of the fetch written for the review. Verifiers who
read no RTL body wrote the rate and paced-read tests, and one of them decoded 1,305
random and directed frames at the geometry edges, with QP tables of zeros,
in search of a gap. The findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - The parse of the last slice ended while the fetch's two-entry command
       queue was full, because the agent held eight reads. The frame state
       went idle, the row end of the last slice row was never queued, and
       the fetch never became idle, so no frame started again (a 384x36
       frame of 224x12 slices at 10 bpp, read data in bursts of about 2
       clocks every 25).
     - serious
     - The parser's frame ends only once the fetch is idle.
     - ``tb_dec_back_to_back_paced``, ``tb_dec_paced_random_1`` and
       ``_2``, ``dec_parse_paced_frames``, ``dec_parse_paced_random``
   * - D2
     - Lookahead reads took the single RAM port before landing lines, and
       the fetch lowered ``r_ready`` while its two-line hold could fill.
       Through a dense frame start the channel took 40 to 46 beats in each
       50 clocks, and the lost data was not made up while the rows stayed
       dense.
     - serious
     - Two banks by the lowest line bit, a hold of three lines, and a
       landing line before a back or third read of its bank once two lines
       are held.
     - ``tb_dec_rate_dense_rows``
   * - D3
     - The fetch visited the columns in turn, so at a frame start it read
       lines of columns far ahead while the next block row of another
       column waited (a 632x286 frame of 104x22 slices at 8 bpp, and seven
       frames of 384 to 1656 pixels at 10 bpp).
     - serious
     - Urgent columns, which hold less than a segment at the cost cap, are
       visited first.
     - ``tb_dec_rate_dense_start``, ``tb_dec_rate_dense_rows``,
       ``tb_dec_rate_dense_sweep_1`` to ``_3``
   * - D4
     - With a QP table of zeros, block rows stay near the cost cap for many
       rows. At 17 or 18 slices per row a window of 32 lines held one
       segment at the cap and four lines, so every such row needed the
       whole channel (a 1904x160 frame of 112x160 slices lost 53 clocks).
     - serious
     - A read buffer of 2048 lines, whose windows hold more than twice a
       segment at the cap.
     - ``tb_dec_rate_cap_rows``
   * - D5
     - In a frame of two 64-pixel slices, bursts of the column that was not
       urgent filled every read slot of the agent, and the other column,
       urgent with less than 32 clocks of parsing left, waited behind them
       and the read latency (128x160 of 64x80 slices at 10 bpp lost 67
       clocks).
     - serious
     - A burst of a column that is not urgent waits while 32 or more beats
       are outstanding.
     - ``tb_dec_rate_dense_narrow``
   * - D6
     - An 8-pixel last slice turns urgent only when it holds less than two
       lines, about four clocks of parsing at the cap, so urgency does not
       protect it.
     - minor
     - None. Its segments take at most two lines, its window holds far more,
       and the bursts of columns that are not urgent reach it in turn. The
       frames of 72, 136 and 200 pixels with an 8-pixel slice keep full
       rate.
     - ``tb_dec_rate_dense_narrow``, ``tb_dec_rate_72``
   * - D7
     - The design description still spoke of one RAM port, did not give the
       frame end or when a column has finished a slice row, did not bound
       the hold for corrupted data, and gave no segment size for the last
       slice.
     - minor
     - Sections 3, 6, 8.1, 8.2 and 8.9 give the present design.
     - none, document only
   * - D8
     - With read data 120 clocks late, beyond the 40 clocks of the target,
       a column that is not urgent keeps at most two bursts in flight,
       about a quarter of the channel at that latency. The 72x96 frame of
       64x4 slices of L7 now loses 1,361 clocks in 25 gaps of its block
       stream, against 617 in 17 before the read-ahead limit.
     - minor
     - None. The limit protects the urgent column within the target's
       latency, and L7 stays a known issue.
     - ``sweep_gap_spr2_w1_10`` (known issue)
