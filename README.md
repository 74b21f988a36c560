# Schorl-FBC

Schorl-FBC is a fixed-rate frame-buffer compressor and decompressor for the
frame memory of a display driver IC. RGB at four pixels per clock, 8 or 10
bits per sample, is coded 3:1 or 4:1 into slices of exact size that decode
independently. The slices are written to frame memory over a 128-bit AXI4
master and decoded back to a pixel stream. The block runs on one 80 MHz clock
and targets IHP SG13G2. This is release 1.0, which reads 0x0100 in the
version field of the `BUILD` register.

```
            +------------------------------ encoder -------------------------------+
 s_axis --->| ingest -> neighbourhood -> evaluators -----> decide -> coder -> mux  |---+
 (120 bit)  | YCoCg-R   line pair       transform         D + lR    Golomb   48-bit |   |
            | 2-line    above, k,       DPCM (2 hyps)     budget,   Rice     slots, |   |
            | buffer    QP from         block prediction  cost cap, k from   bursts |   |
            |           feedback        midpoint, 2-color rate ctl  column   zeros  |   v
            +-----------------------------------------------------------------------+ frame
                                                                                       memory
            +------------------------------ decoder -------------------------------+ agent ---> AXI4
 m_axis <---| raster out <- reconstruction <- parser (read windows, decoder model, |<--+        (128 bit)
 (120 bit)  | 3-line ring    every mode,       four parsers, k context,          |
            |                DPCM wavefront    rate control)                     |
            +-----------------------------------------------------------------------+
 APB4 ----> registers: shadows at SOF, committed format set, status, interrupt
```

## Features

* Slice format of its own, specified bit for bit in `doc/format.rst`: five
  block codes (transform, DPCM, block prediction, midpoint, flat or
  two-color), group Golomb-Rice codes, rate control with a virtual buffer,
  and four substreams multiplexed in 48-bit words so that a decoder parses
  the components in parallel. Every slice ends at its budget to the bit.
* Ports and registers as specified in `doc/interface.rst`: AXI4-Stream
  pixels in and out with SOF and EOL in TUSER, a 128-bit AXI4 master with at
  most 8 writes and 8 reads outstanding, and an APB4 register block with the
  C header `sw/sch_regs.h`.
* Framing errors repaired so that memory always holds a decodable frame,
  illegal configurations refused, partial updates in whole slices, and a
  per-slice-row order between encoder writes and decoder reads so that every
  decoded frame shows each slice row wholly old or wholly new.
* Three builds from the parameters `SCH_HAS_10BIT` and `SCH_HAS_BP`:
  default, `no10` and `nobp`.

Encoder and decoder run every mode of the format. The C++ reference model in
`dv/model/` implements the whole format, and the top-level tests compare the
RTL with it on every slice, block and pixel.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | design, one module per file, listed in `rtl/sch.f`; bound checkers in `rtl/chk/` |
| `dv/` | C++ reference model, top-level testbench, unit tests, image set generator, mutant table |
| `doc/` | format, interface datasheet, design description, design review record, test plan |
| `syn/` | timing constraints, and the layout configuration and flat-port tops in `syn/pnr/` |
| `sw/` | register header |
| `tools/` | the tool bindings, see `tools/README.rst` |

## Build and test

```
make -k -j8 coverage mutants formal lint test elab
```

`.ci/run` installs what the checks need and runs the same command with one
job slot per core. Every target of the call shares these slots. Each test is
a make target of its own, the mutant runner takes a slot for every mutant it
runs beyond the first, and the C++ of each Verilator build is compiled by a
make call that shares the slots as well. Make starts jobs in the order of the
goals, and `make test` starts the Verilator tests, the model tests and the
top-level tests ahead of the unit tests, so that the longest jobs do not come
last. `make test` and `make coverage` run one job per core when no `-j` is
given. A single test runs with `make run-NAME`, and a list of tests with
`dv/run_tests.py --jobs 2 NAME...`.

Every Verilator test builds its testbench with line, branch and cover-point
coverage on and its C++ unoptimized, and `make coverage` merges the data of
these runs with the scenarios it runs on its own builds of the top-level
testbench, so each unit testbench is built and run once for both targets. A
Verilator test that fails fails `make coverage` as well, even where its only
failure is the expectation excused by a known issue. `make mutants` applies
each one-line fault of `dv/mutants/table.tsv` (deliberate test bugs, applied
to copies of the tree only) and runs the test named for it, or proves the mutant equivalent where
the row says so. `make formal` runs the SymbiYosys proofs of `dv/formal/`.
`make synth` synthesizes the whole design at the slow corner, and `make -f
dv/model/model.mk model-quality` measures image quality with the reference
model. `make pnr`, which runs outside CI, lays the design out unit by unit
because it is far past 40,000 cells. It takes all fourteen units (design
description, section 12.1), each through a top of its own in `syn/pnr/`
that brings its interface ports out flat, and proves each routed netlist
equal to its RTL in two steps, through the unit's synthesized netlist.
`make pnr-gls` runs unit tests of `sch_regs`, `sch_dec_parse` and
`sch_dec_out` on their routed netlists, and one top-level scenario and a
reset from unknown state on the netlist of `make synth` (section 12.3). The
tools behind each step and their versions are listed in `tools/README.rst`.

## Measured results

The figures below were measured on the current design with the make target
named in each row. The throughput runs use a frame memory that answers in 40
cycles, and count pixels per clock from the first to the last beat of the
frame.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Mean RGB PSNR, 8-bit images at 6 bpp | 36 dB | 50.88 dB | `test` (`model_quality`, reference model) |
| Mean RGB PSNR, 8-bit images at 8 bpp | 40 dB | 52.29 dB | `test` (`model_quality`, reference model) |
| Mean RGB PSNR, 10-bit images at 10 bpp | 40 dB | 62.95 dB | `test` (`model_quality`, reference model) |
| Encoder and decoder, 1920x1080, 480x108 slices, 8 bpp | 4 pixels per clock | 4.000 each | `test` (`tb_throughput_480`) |
| Encoder and decoder, 1920x1080, 64x4 slices, 10 bpp | 4 pixels per clock | 4.000 each | `test` (`tb_throughput_64`) |
| Encoder and decoder, 72x1080, 64x4 slices, 10 bpp | 4 pixels per clock | 4.000 each | `test` (`tb_throughput_72`) |
| Encoder and decoder, 1920x1080, 1912x2 slices beside an 8-pixel slice, 10 bpp | 4 pixels per clock | 4.000 each | `test` (`tb_throughput_1912`) |
| Encoder and decoder, same slices, flat 10-bit frame | 4 pixels per clock | 4.000 each | `test` (`tb_throughput_1912_flat`) |
| Encoder and decoder, same slices, 10-bit noise near the cost cap | 4 pixels per clock | 4.000 each | `test` (`tb_throughput_1912_cap`) |
| Encoder and decoder, 1920x1080, 64x4 slices, 10-bit noise near the cost cap | 4 pixels per clock | 4.000 each | `test` (`tb_throughput_64_cap`) |
| Encoder and decoder, 64x1080, one slice column at 8 and 10 bpp | 4 pixels per clock | 4.000 each | `test` (`tb_throughput_narrow`) |
| Decoder from memory, 72x240 and 72x1080, 64x4 slices, 10 bpp, wave image | 4 pixels per clock | 4.000 each, no output gap | `test` (`tb_dec_rate_72`, `tb_dec_rate_72_1080`) |
| Decoder from memory, 1920x240, 1912x2 slices beside an 8-pixel slice, 10 bpp, wave image | 4 pixels per clock | 4.000, no output gap | `test` (`tb_dec_rate_1912`) |
| Decoder from memory, 200x600 with three 64x6 slices and 248x480 with two 120x4 slices, each beside an 8-pixel slice, 10 bpp, QP_INIT 6, wave images | 4 pixels per clock | 4.000 each, no output gap | `test` (`tb_dec_rate_200`, `tb_dec_rate_248`) |
| Decoder from memory, 1904x64, 17 slices of 112x16, 10 bpp, QP_INIT 0, fine wave | 4 pixels per clock | 4.000, no output gap | `test` (`tb_dec_rate_spr17`) |
| Decoder from memory, random frames of 2 to 30 slices per row at every rate, and frames of 2, 4, 5 and 30 slices per row with short last slices | 4 pixels per clock | 4.000 on every frame, no output gap | `test` (`tb_dec_rate_sweep_1` to `_3`, `tb_dec_rate_spr30`, `tb_dec_rate_spr2`, `tb_dec_rate_spr45`) |
| Decoder from memory, frames whose first block rows cost near the cost cap: 632x286 with 104x22 slices, seven directed frames of 384 to 1656 pixels, random ones of 200 to 1920 pixels at QP_INIT 0 to 2, and twelve frames of 72 to 256 pixels in two to four slices | 4 pixels per clock | 4.000 on every frame, no output gap | `test` (`tb_dec_rate_dense_start`, `tb_dec_rate_dense_rows`, `tb_dec_rate_dense_sweep_1` to `_3`, `tb_dec_rate_dense_narrow`) |
| Decoder from memory, 17 and 18 slices per row of 104 and 112 pixels, 10 bpp, QP table of zeros, block rows near the cost cap over many rows | 4 pixels per clock | 4.000 on every frame, no output gap | `test` (`tb_dec_rate_cap_rows`) |
| Decoder, frames back to back with read data in runs of 1 to 6 clocks and pauses of 10 to 40 | every frame decoded, frames back to back | every frame decoded and checked, three or four frames back to back per configuration | `test` (`tb_dec_back_to_back_paced`, `tb_dec_paced_random_1` and `_2`) |
| Encoder, 1920x1080, 1912x2 slices beside an 8-pixel slice, 10 bpp, Co noise in two runs of blocks | 4 pixels per clock | 3.926 (missed, see known issues); decoder 4.000 | `test` (`tb_throughput_1912_co`, known issue) |
| Registers of the default build, flat synthesis | none in the requirements (aim of 100,000) | 101,851 (before the storage cuts 126,566) | `synth` |
| Worst slack at 12.5 ns, slow corner, default build, synthesis estimate | 0 ns or more | +0.10 ns (1,015,059 cells, 101,851 registers, 19.11 mm² with 29 SRAM macros) | `synth` |
| Layout of the fourteen units at 12.5 ns, slow and fast corners | routed, no DRC, no negative slack, proved equal to RTL | met by all fourteen inside each unit; paths between units not timed by any layout (see known issues) | `pnr` (one `pnr-<unit>` run each) |
| Gate-level runs, zero delay | pass | unit tests on routed netlists 12 of 12 (`sch_regs`, `sch_dec_out`, `sch_dec_parse`); whole design on the netlist of `make synth`, one frame with every mode and a reset from unknown state, 2 of 2 | `pnr-gls` |
| Line and branch coverage of `rtl/` | 90 % each | lines 98.8 %, branches 98.7 %, 46 of 46 cover points (Verilator points, see known issues) | `coverage` |
| Formal proofs | every proof closes | 16 of 16, 15 unbounded, one bounded at 12 clocks | `formal` |
| Mutants killed | every row, at most 2 waived | all 64 rows of the 31 units in the run (62 killed, 2 proved equivalent); of the 74 rows in all, 62 killed, 2 waived, 2 proved equivalent, 8 whose lines are gone | `mutants` |

The quality figures come from the reference model with all five codes and
the reset register tables. The PSNR of an exactly reconstructed image enters
a mean at 60 dB for 8-bit and 72 dB for 10-bit images. Without those images
the means are 44.50, 46.89 and 58.43 dB, and the worst images are life at
6 bpp (26.20 dB), testsrc2 at 8 bpp (33.15 dB) and zoneplate10 at 10 bpp
(18.95 dB). The RTL matches the model bit for bit, which the top-level tests
check on every slice, block and pixel with every mode.

## Known issues

Three tests fail as known issues, listed in `dv/known_issues.txt` with the
expectations that each excuses. Any other failure of a listed test, such as
a slice or pixel that differs from the model, a failed assertion or a
watchdog stop, fails `make test` (test plan, section 2).

* The encoder misses four pixels per clock on a frame of 1912-pixel slices
  beside an 8-pixel slice at 10 bpp when Co is full-range noise in two runs
  of blocks of every block row (`tb_throughput_1912_co` and its random-start
  variant measure 3.926, the decoder 4.000, and every slice and pixel
  matches the model). Each wide slice leaves about 25 beats in its window
  bank, and the 8-pixel segment in the other bank cannot close until they
  are flushed, so the next wide segment waits for a bank while its Co word
  queue fills. The design before the storage cuts measured 3.914 on the same
  frame. A third window bank reached 4.000 in a trial but costs about 4,100
  flops and was not taken into this release (Design Review Record, section
  6, finding W1).
* The fetch reads one slice ahead of its consumer, which covers read data
  that comes up to about 60 clocks late in a 72x96 frame of 64x4 slices,
  whose slice rows parse in 72 clocks, and a column that is not urgent keeps
  at most two bursts in flight, about a quarter of the channel at 120 clocks
  of latency. With read data 120 clocks late and random gaps the parser's
  block stream loses 1,361 clocks in 25 gaps (parser unit test
  `sweep_gap_spr2_w1_10`; 617 clocks in 17 gaps before the read-ahead
  limit). The throughput target assumes memory answering in 40 cycles.
* M051 (the mux context bank choice) and M060 (the agent's frame end) are
  killed only by unit tests whose stimulus the parent unit never sends
  (segments shorter than a block, a frame mark right after a burst), so they
  are equivalent within the design as far as the other tests reach. M044 is
  proved equivalent by a two-copy proof of the parser's rate control under
  three assumptions, which the parser tests check in simulation (test plan,
  section 5.3).
* The mux window holds ten lines, and with two-bit headers a header word can
  fall further behind. It then goes out as a short burst, which costs the
  burst engine two or three clocks and one more AXI write
  (`mux_chroma_min_header` passes with 32 such bursts).
* Full-scale noise is coded midpoint in every block with the reset register
  tables, but not with every table a user may program (slice format
  specification, section 6.2).
* The word queues of the mux have no proof, and the zero queue is proven at
  depths 2, 4 and 64 but not at its depth of 256 in SRAM. The code queue of
  three blocks and the midpoint hold of two entries keep full rate by
  argument and by the throughput tests, without a proof.
* Verilator puts no coverage point on continuous assignments or package
  functions, so the coverage figures count about 1,060 line points and
  overstate how much of the logic ran.
* Timing is the synthesis estimate for the whole design. The flat run meets
  12.5 ns by 0.10 ns, but the run that keeps every unit apart misses it by
  0.20 ns, and runs of nearly the same RTL have given between -0.07 and
  +0.25 ns. Both misses are on the path from the decision's `last_dpcm` into
  the DPCM evaluator, an encoder path between two units that no unit layout
  times. The parser's read path change did not touch it but added 1.3 mm² to
  the design, and the path has not been rebuilt. The layouts are of single units (design description,
  section 12.1). Their minimum input delay of 0.18 ns is the earliest
  flip-flop clock over all unit layouts at the fast corner, so hold at the
  ports of a large unit is pessimistic. `sch_decide` needs a hold margin of
  0.3 ns in the repair and `sch_enc_nbr` and `sch_decide` a core fill of 14 %
  and 13 % to hold their pins, and `sch_ingest` meets fast-corner hold by
  only 0.036 ns. Each routed netlist is proved equal to its RTL in two steps
  through the unit's synthesized netlist, not in one.
* No layout times the paths between units. Every port of every unit layout
  has a maximum delay of 30 % of the period, so the two sides of a path
  between two units may use 17.5 ns together, and the constraints set no
  load, drive or input transition, so the wire and the load between units
  are timed in neither layout. The only figure for these paths is the
  synthesis estimate of the whole design (`make synth`), which meets 12.5 ns
  by 0.08 ns over all its paths.
* The gate-level runs of the whole design use the netlist of synthesis, not
  of a layout, run with zero delay, cover the default build and one small
  frame, and cannot run the block checks or the bound checkers, because
  synthesis removes the interfaces they watch.
