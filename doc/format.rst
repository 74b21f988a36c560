.. =============================================================================
.. format.rst : compressed slice format of Schorl-FBC
.. =============================================================================

###########################
Schorl-FBC Slice Format
###########################

This document defines the compressed format bit for bit. Encoder, decoder and
the reference model are written from it, and a slice that follows it decodes
to the same pixels on every conforming decoder. Register names refer to the
register map in the interface specification.

The algorithms follow the reference text (*Video Compression*, chapters 1 to
4): linear prediction with the quantizer inside the loop, integer transforms
with deadzone quantization, Golomb-Rice coding, the buffer model of rate
control and Lagrangian mode decision.

1 Samples
=========

1.1 Bit depth and colour transform
----------------------------------

The input bit depth ``N`` is 8 or 10. Every pixel is converted to YCoCg-R
with exact integer arithmetic, where ``>>`` is an arithmetic shift that
rounds towards minus infinity.

.. code-block:: text

   Co = R - B          t  = B + (Co >> 1)
   Cg = G - t          Y  = t + (Cg >> 1)

The inverse is applied to every reconstructed pixel.

.. code-block:: text

   t = Y - (Cg >> 1)   G  = Cg + t
   B = t - (Co >> 1)   R  = B + Co

The output pixel is the inverse with each of R, G and B clamped to
``[0, 2^N - 1]``. Lossless samples always return the input exactly.

The three components and their ranges are given in the following table.

=========  ==========  =========================  ==============  =========
Component  Width Wc    Range                      Midpoint        Unsigned
=========  ==========  =========================  ==============  =========
Y          N           0 to 2^N - 1               2^(N-1)         Y
Co         N + 1       -(2^N - 1) to 2^N - 1      0               Co + 2^N
Cg         N + 1       -(2^N - 1) to 2^N - 1      0               Cg + 2^N
=========  ==========  =========================  ==============  =========

``clamp_c(v)`` limits ``v`` to the range of component ``c``. The unsigned
form of a sample is used wherever a sample is stored raw in the bit stream.

1.2 Rates
---------

The rate is given in bits per pixel (bpp). Three combinations are valid.

======  ====  ===================  =================
Depth   bpp   Block budget (bits)  Compression ratio
======  ====  ===================  =================
8       6     96                   4:1
8       8     128                  3:1
10      10    160                  3:1
======  ====  ===================  =================

2 Geometry
==========

2.1 Blocks, segments and slices
-------------------------------

A block is 8 pixels wide and 2 lines high. Pixel ``i`` of a block
(``i = 0 .. 15``) is line ``i >> 3``, column ``i & 7``. A slice is a rectangle
of ``SLICE_W`` by ``SLICE_H`` pixels. The frame is ``FRAME_W`` by ``FRAME_H``
pixels and is divided into ``SPR`` slices per slice row and ``SR`` slice
rows.

.. code-block:: text

   SPR = ceil(FRAME_W / SLICE_W)             1 .. 30
   LW  = FRAME_W - (SPR - 1) * SLICE_W       width of the last slice of a row
   SR  = FRAME_H / SLICE_H

The last slice of every slice row is ``LW`` wide, which is narrower than the
others when ``FRAME_W`` is not a multiple of ``SLICE_W``. Slice ``s`` is slice
column ``c`` of slice row ``r`` with ``s = r * SPR + c``.

A segment is one block row of one slice: ``w / 8`` blocks, where ``w`` is the
slice's width. A slice holds ``SLICE_H / 2`` segments and
``NB = (w / 8) * (SLICE_H / 2)`` blocks. Blocks of a slice are numbered
``n = 0 .. NB - 1`` in raster order, and block ``n`` lies in block row
``n div (w / 8)`` of the slice. Slices are coded independently. No prediction,
context or state crosses a slice boundary.

2.2 Budget and region
---------------------

Every slice of a frame, including a narrower last slice, has the budget of a
full slice.

.. code-block:: text

   B           = SLICE_W * SLICE_H * bpp          bits
   SLICE_BYTES = 16 * ceil(B / 128)               bytes
   NS          = floor(B / 48)                    48-bit slots
   address(s)  = FM_BASE + s * SLICE_BYTES

The slice region holds ``SLICE_BYTES`` bytes. Bytes ``0`` to ``B/8 - 1`` hold
the slice's data, and the remaining pad bytes are zero. Every slice occupies
exactly ``B`` bits, and a decoder never reads a bit of the region past ``B``.

2.3 Words and bit order
-----------------------

The slice data is a sequence of ``NS`` slots of 48 bits followed by
``B mod 48`` zero bits. Slot ``i`` occupies bytes ``6i`` to ``6i + 5``, and
bit ``j`` of the slot's word is bit ``j mod 8`` of byte ``6i + j div 8``.

Each slot carries the next word of one of four substreams: header (H), Y,
Co and Cg. Word ``k`` of a substream holds bits ``48k`` to ``48k + 47`` of
that substream. A field of ``n`` bits with value ``v`` appended at substream
position ``p`` occupies positions ``p`` to ``p + n - 1``, with bit 0 of ``v``
at ``p``. A bit sequence written as ``1 1 0`` is appended left to right.

3 Block Codes
=============

3.1 Header
----------

Every block carries a header chunk in substream H. It starts with the mode
code, which is a prefix code read one bit at a time.

====================  ============  ===================================================
Mode                  Bit sequence  Further header fields
====================  ============  ===================================================
Transform             ``0 0``       none
DPCM                  ``0 1``       none
Block prediction      ``1 0``       offset index ``o + 16``, 5 bits
Midpoint              ``1 1 0``     none
Flat or two-color     ``1 1 1``     flag (0 flat, 1 two-color), then for two-color the
                                    16-bit map, bit ``i`` for pixel ``i``
====================  ============  ===================================================

The longest header chunk is 20 bits (``S_H``).

3.2 Component chunks and steps
------------------------------

A block carries one chunk in each of Y, Co and Cg. A chunk consists of four
groups, and group ``g`` is read in step ``g`` of the block (section 5). The
header chunk belongs to step 0. The contents of the groups depend on the mode.

=================  ==================================================================
Mode               Group ``g`` of a component chunk
=================  ==================================================================
Transform          coefficients of frequency ``g`` in the order S(h0), S(h1), D(h0),
                   D(h1) (section 3.4), each as a Golomb-Rice code
DPCM               pixels ``4g`` to ``4g + 3``, each as a Golomb-Rice code
Block prediction   pixels ``4g`` to ``4g + 3``, each as a Golomb-Rice code
Midpoint           pixels ``4g`` to ``4g + 3``, each ``b_c`` bits (section 3.7)
Flat or two-color  group 0: color 0, then for two-color color 1, each ``Wc`` bits
                   unsigned; groups 1 to 3 are empty
=================  ==================================================================

3.3 Quantization parameter
--------------------------

The quantization parameter QP runs from 0 to ``QP_MAX = 2N - 1``. Each QP
gives a shift per component.

.. code-block:: text

   s_Y(QP) = floor(QP / 2)       s_Co(QP) = s_Cg(QP) = ceil(QP / 2)

Rate control (section 6) assigns the rate-control QP ``QPrc`` to every block.
Transform, DPCM and block prediction quantize with ``QPrc``. The block QP,
which sets the error bound of section 3.9, is ``QPrc`` for these three modes
and ``QP_MAX`` for midpoint. A flat or two-color block is exact.

The power-of-two quantizer used by DPCM and block prediction maps a residual
``e`` to a level and back, with ``s = s_c(QPrc)``.

.. code-block:: text

   half  = (s > 0) ? 2^(s-1) : 0
   q     = sign(e) * ((|e| + half) >> s)
   recon = clamp_c(pred + q * 2^s)

3.4 Transform
-------------

The prediction of each half block ``h`` (columns ``4h`` to ``4h + 3``) is
the rounded mean of the four reconstructed samples above it in line ``P1``
of the line pair above (section 4.1), ``(sum + 2) >> 2``. In the first block
row of a slice the prediction is the component's midpoint. The residual
``r = x - pred`` of each line of each half is transformed with the 4-point
integer core transform, and the two lines are combined with a 2-point Haar
transform.

.. code-block:: text

   t0 = r0 + r1 + r2 + r3          S_j = t_j(line 0) + t_j(line 1)
   t1 = 2 r0 + r1 - r2 - 2 r3      D_j = t_j(line 0) - t_j(line 1)
   t2 = r0 - r1 - r2 + r3
   t3 = r0 - 2 r1 + 2 r2 - r3

Frequencies 0 and 2 are class A and frequencies 1 and 3 are class B. Every
coefficient ``c`` is quantized with a deadzone, with ``s = s_c(QPrc)``.

.. code-block:: text

   MF_A = 23170       MF_B = 14654
   level = sign(c) * ((|c| * MF + 21845 * 2^s) >> (16 + s))

The decoder rebuilds each half from the levels. For each frequency ``j`` it
forms ``v_j(S) = level * MF * 2^s`` and likewise ``v_j(D)``, undoes the Haar
transform per line and applies the transposed core transform.

.. code-block:: text

   a_j = v_j(S) + v_j(D)   for line 0      a_j = v_j(S) - v_j(D)   for line 1
   x0 = a0 + 2 a1 + a2 + a3
   x1 = a0 + a1 - a2 - 2 a3
   x2 = a0 - a1 - a2 + 2 a3
   x3 = a0 - 2 a1 + a2 - a3
   recon = clamp_c(pred + ((x + 32768) >> 16))

All intermediate values are exact integers. For the levels that an encoder
produces, ``|level| < 2^(N+3)``, and 48-bit signed arithmetic suffices for
any level a decoder can parse.

3.5 DPCM
--------

DPCM predicts each sample from its reconstructed neighbours with one of the
seven lossless-JPEG predictors, where ``a`` is the left, ``b`` the upper and
``c`` the upper-left neighbour.

=====  ==============================
Index  Prediction
=====  ==============================
1      a
2      b
3      c
4      a + b - c
5      a + ((b - c) >> 1)
6      b + ((a - c) >> 1)
7      (a + b) >> 1
=====  ==============================

The prediction is clamped to the component's range. Samples are coded in the
order of section 2.1. The upper neighbour of line 0 is line ``P1`` of the
line pair above, and the upper neighbour of line 1 is the reconstructed line
0 of the same block. The left neighbour of column 0 is the last column of the
block to the left. Each sample is quantized with the power-of-two quantizer
of section 3.3, and its reconstruction is the neighbour of the samples that
follow.

One predictor serves all samples and components of a block. With a line pair
above, the predictor is chosen from reconstructed data on both sides. For each
predictor ``k`` the sum ``E_k`` of ``|pred_k - P1[x]|`` over the block's eight
columns is formed on Y, with ``pred_k``, clamped to the range of Y, taken
from ``a = P1[x-1]``, ``b = P0[x]`` and ``c = P0[x-1]``. The predictor with
the lowest ``E_k`` is used, ties going to the lower index. In the first block
row of a slice predictor 1 is used.

3.6 Block prediction
--------------------

The block is predicted from the line pair above at a horizontal offset
``o`` from -16 to +15: line 0 from ``P0[x + o]`` and line 1 from
``P1[x + o]``. An offset is legal when all eight columns ``x0 + o`` to
``x0 + o + 7`` lie inside the slice. The encoder picks the legal offset with
the lowest sum of absolute differences over Y, Co and Cg, ties going to the
smallest ``|o|`` and then to the negative offset. Each residual is quantized
with the power-of-two quantizer of section 3.3. Block prediction is not
offered in the first block row of a slice. A decoder that meets it there
predicts from the component midpoints, and a reference column outside the
slice is clamped to the slice's nearest column.

3.7 Midpoint
------------

Midpoint keeps the top ``b_c`` bits of each sample's unsigned form ``u`` and
does not depend on QP. With ``sh = Wc - b_c`` the code is ``u >> sh`` and the
reconstruction is ``((u >> sh) << sh) + 2^(sh-1)`` in unsigned form. The bit
counts and the resulting costs are listed in the following table.

======  ====  ======  ======  ======  ==============  ==================
Depth   bpp   b_Y     b_Co    b_Cg    Cost (bits)     Largest error Y/C
======  ====  ======  ======  ======  ==============  ==================
8       6     2       1       1       67              32 / 128
8       8     3       1       2       99              16 / 128 (Co), 64 (Cg)
10      10    4       1       2       115             32 / 512 (Co), 256 (Cg)
======  ====  ======  ======  ======  ==============  ==================

3.8 Flat and two-color
----------------------

A block qualifies when its 16 pixels hold at most two distinct values. Color
0 is pixel 0 and color 1 is the first pixel in pixel order that differs from
color 0. A flat block has one color and costs ``3 + 1 + 3N + 2`` bits. A
two-color block sets map bit ``i`` where pixel ``i`` equals color 1 and costs
``3 + 1 + 16 + 2 (3N + 2)`` bits, 72 bits for ``N = 8`` and 84 bits for
``N = 10``. Both are exact. A decoder clamps each colour to its
component's range, which only changes a colour that an encoder cannot
produce.

3.9 Error bound
---------------

No reconstructed sample differs from its source sample by more than the bound
of its block's mode and block QP, with ``s = s_c(QP)``.

===================  ==============================================
Mode                 Largest error per sample of component ``c``
===================  ==============================================
Flat or two-color    0
DPCM                 ``2^(s-1)`` for ``s >= 1``, 0 for ``s = 0``
Block prediction     ``2^(s-1)`` for ``s >= 1``, 0 for ``s = 0``
Transform            ``2^(s+1)``
Midpoint             ``2^(Wc - b_c - 1)``, within the DPCM bound at ``QP_MAX``
===================  ==============================================

The transform bound follows from a coefficient error below two thirds of a
step, summed over the inverse transform, plus the final rounding. The
midpoint bound at every rate lies within the DPCM bound of ``QP_MAX``, so the
block QP ``QP_MAX`` covers it.

4 Context
=========

4.1 Line pair above and substitutes
-----------------------------------

The line pair above a block in block row ``r >= 1`` of a slice is the two
reconstructed lines directly above it, ``P0`` (the upper) and ``P1`` (the
lower), restricted to the slice's columns. Block row 0 of a slice has no
line pair above. A neighbour outside the slice or above block row 0 is
replaced as follows.

* An unavailable upper neighbour ``b`` is the component's midpoint. This only
  occurs for line 0 in block row 0, where predictor 1 is used.
* An unavailable left neighbour ``a`` (column 0 of the slice) is ``b``,
  after ``b`` has been substituted.
* An unavailable upper-left neighbour ``c`` is ``b``.

The same substitution applies when ``E_k`` is formed on the line pair above.

4.2 Golomb-Rice codes
---------------------

Transform, DPCM and block-prediction levels are mapped to unsigned values,
``m = 2q`` for ``q >= 0`` and ``m = -2q - 1`` for ``q < 0``, and coded in
groups of four with one ``k`` per group. With ``Wm = N + 4`` and
``QCAP = 8`` a value is coded as follows.

* If ``m >> k < QCAP``: ``m >> k`` ones, one zero, then the low ``k`` bits of
  ``m``. Length ``(m >> k) + 1 + k``.
* Otherwise (escape): ``QCAP`` ones, then ``m`` in ``Wm`` bits. Length
  ``QCAP + Wm``.

The largest component group is ``S_C = 4 (QCAP + Wm)``, 80 bits for
``N = 8`` and 88 bits for ``N = 10``. Every value an encoder codes fits in
``Wm`` bits.

4.3 k prediction
----------------

Each block column of a slice keeps one ``k`` per component and group. A
block in block row ``r >= 1`` uses the values left by the block above it. In
block row 0 every group uses ``k_def = max(0, 2 - s_c(QPrc))``. After a block
is coded its column stores, per component and group, the following.

* Transform, DPCM or block prediction: ``min(N + 3, bitlen(sum(m) >> 2))``,
  where ``bitlen(0) = 0`` and ``bitlen(x) = floor(log2 x) + 1``.
* Midpoint, flat or two-color: the ``k`` that the block was given.

5 Substream Multiplexing
========================

5.1 Decoder model
-----------------

Encoder and decoder run the same model per slice to decide which substream
owns each slot. The model keeps a fill count ``fill_s`` per substream (bits
assigned and not yet consumed, initially 0) and the next slot ``i`` (initially
0). Each block is processed in four steps. Before step ``g`` the model visits
the substreams in the order H (step 0 only), Y, Co, Cg and, for each, assigns
slots while ``fill_s < S_s`` and ``i < NS``.

.. code-block:: text

   while fill_s < S_s and i < NS:
       slot i belongs to s;  i = i + 1;  fill_s = fill_s + 48

After the visits, each visited substream consumes its step's bits
(``fill_s -= len_s``). ``S_H = 20`` and ``S_C`` is given in section 4.2. The
k-th slot assigned to a substream carries its word ``k``.

A slice that obeys the budget rule of section 6.2 never reaches ``i = NS``
with a substream short of bits, because the bits assigned but not consumed
never exceed ``S_s + 47`` per substream.

5.2 Slice end
-------------

After the last block's step 3 each substream's last word is completed with
zeros. Slots from ``i`` to ``NS - 1``, the final ``B mod 48`` bits and the pad
bytes are zero. The slice therefore ends at ``B`` bits exactly.

5.3 Decoder reading
-------------------

A decoder reads a slot only when the model assigns it and never past slot
``NS - 1``. When a step needs bits that no slot can supply, which can only
happen with corrupted data, the missing bits read as zero, the step completes
and the parse-overrun status is raised. Every bit pattern decodes to in-range
pixels, because every mode code is defined and every reconstruction is
clamped.

6 Decision and Rate Control
===========================

6.1 Reserves
------------

Two reserves per configuration guarantee that a slice always fits.

.. code-block:: text

   R_f = max(midpoint cost, largest two-color cost)      forced-mode reserve
   T   = (S_H + 47) + 3 (S_C + 47) + 47                   tail reserve

Their values are listed in the following table.

======  ====  ======  ======  =====================
Depth   bpp   R_f     T       Smallest NB per slice
======  ====  ======  ======  =====================
8       6     72      495     21
8       8     99      495     18
10      10    115     519     12
======  ====  ======  ======  =====================

A configuration is legal only when a full slice meets
``NB * (16 bpp - R_f) >= T``. The smallest ``SLICE_H`` for each ``SLICE_W``
follows in the next table.

==============  =========  =========  ==========
SLICE_W         6 bpp      8 bpp      10 bpp
==============  =========  =========  ==========
64              6          6          4
72 to 80        6          4          4
88              4          4          4
96 to 136       4          4          2
144 to 160      4          2          2
168 and wider   2          2          2
==============  =========  =========  ==========

6.2 Decision
------------

For every block the encoder forms the candidates: transform, DPCM, block
prediction (from block row 1 of a slice, in builds with block prediction),
midpoint, and flat or two-color when the block qualifies. Each candidate has
its reconstruction, its distortion ``D`` and its exact cost ``R`` in bits
(header and three components).

.. code-block:: text

   D = sum over 16 pixels of 12 eY^2 + 2 eCo^2 + 3 eCg^2
   J = 16 D + lambda(QPrc) R

The weights approximate RGB squared error four times over. The rules are
applied in this order.

1. A qualifying block only allows candidates with ``D = 0``.
2. A candidate is allowed only when ``U + R + R_f (NB - n - 1) + T <= B``,
   where ``U`` is the sum of the costs of blocks ``0`` to ``n - 1`` of the
   slice.
3. A transform, DPCM or block-prediction candidate is allowed only when
   its cost ``R`` is at most the cost cap of the block's ``QPrc`` (see
   below).
4. The allowed candidate with the lowest ``J`` is chosen, ties going to the
   order two-color, transform, DPCM, block prediction, midpoint.

Rules 1 to 3 only remove candidates, so they can be evaluated in parallel
and in any order. Midpoint, or flat and two-color for a qualifying block, is
always allowed, so the budget is never exceeded.

Rule 3 is the cost cap. It depends only on the configuration and on
``QPrc``. The cap is the cost of the block's raw samples, ``16 (3N + 2)``
bits, while ``QPrc <= N - 2``, and three times the block budget, ``48 bpp``
bits, above. The values are listed in the following table.

======  ====  ================  ===========  ================  ===========
Depth   bpp   QPrc up to N - 2  Cap (bits)   QPrc above N - 2  Cap (bits)
======  ====  ================  ===========  ================  ===========
8       6     0 to 6            416          7 to 15           288
8       8     0 to 6            416          7 to 15           384
10      10    0 to 8            512          9 to 19           480
======  ====  ================  ===========  ================  ===========

The budget rule alone lets the early blocks of a slice spend far more than
their share, and on full-scale noise transform and DPCM then cost several
times the block budget and still win on ``J``. The cap keeps such a block in
midpoint. Because midpoint costs less than the block budget at every rate, a
frame of noise coded in midpoint lowers the fullness from ``T``, so it only
meets ``QP_INIT`` and ``QPT(F)`` for ``F < T``. A frame of noise is therefore
coded in midpoint throughout when the cap stays below the cost of noise at
those QP values and with the ``k`` that block row 0 leaves in each column.
With the reset register tables the reference model codes every block of a
full-scale noise frame as midpoint at all three rates (``model-test``).
Other tables need not keep this property. A table that reaches QP 8 at
8 bpp, QP 9 at 6 bpp or QP 11 at 10 bpp from ``F < T`` loses it, because
transform then codes noise in fewer bits than the cap, and so can a table
that lets block row 0 run at a low QP, since ``k_def`` is then large and
midpoint passes it down the column while later rows run at a higher QP. The cap is higher at
low QP because sharp edges in mostly flat images are coded there, where the
buffer is nearly empty and such a block can cost more than three block
budgets in every mode but midpoint.

Midpoint, flat and two-color blocks leave ``k`` unchanged (section 4.3). A
midpoint block that raised ``k`` was measured and rejected, as it lowered
image quality and let noise blocks fall below the cap.

The rule binds the encoder only, and a decoder parses a block of any cost.

6.3 Rate control
----------------

Each slice keeps a fullness ``F``, which starts at ``T``. After block ``n``
with cost ``R_n`` it becomes
``F_n = clamp(F_(n-1) + R_n - 16 bpp, -32768, 32767)``. The rate-control QP
of block ``n`` is ``QP_INIT`` for ``n < 8`` and ``QPT(F_(n-8))`` otherwise.
``QPT`` is the QP table of 16 entries (threshold ``TH_i``, value ``QP_i``).

.. code-block:: text

   QPT(F) = QP_j     with j = number of i in 1..15 where F >= TH_i

The decoder repeats the same computation from the block costs it parses, so
QP is never transmitted. A QP table value above ``QP_MAX`` is read as
``QP_MAX``.
