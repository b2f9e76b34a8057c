svr_fft unit notes
==================

``svr_fft`` is the transform engine of the search. It is a radix-2\ :sup:`2`
single-delay-feedback pipeline that takes one complex sample per clock in
natural order and delivers one per clock in bit-reversed order. A frame has
2\ :sup:`13` to 2\ :sup:`FftLog2Max` points and runs forward or inverse. The
frame carries one block exponent, set by a per-stage shift mask that the
source supplies with the frame.

Design
------

The pipeline has one radix-2 butterfly stage per bit of the largest size.
We number the stages by span: stage ``b`` combines samples ``2^b`` apart,
so the first stage of a full-size frame is ``b = FftLog2Max - 1`` and the
last is ``b = 0``. Stages pair up from the output end. A stage with odd
``b`` is the first butterfly of a radix-2\ :sup:`2` pair, and the stage
with even ``b`` below it is the second. The second butterfly applies the
trivial factor ``-j`` and is followed by a twiddle rotator when ``b >= 2``.
An odd ``FftLog2Max`` leaves the top stage without a partner.

A shorter frame enters at stage ``m - 1`` and the stages above it idle. The
pairing does not move, so the first stage of a frame can be the second
butterfly of a pair. That stage is then called headless: it applies no
``-j`` and its rotator uses the radix-2 twiddle of its own span. With the
pairing fixed by span, every size uses the same stages and tables.

Stages from ``b = 1`` up keep the classic feedback loop. A delay line of
``2^b - 2`` samples and the two pipeline registers of the butterfly
together hold one span. The ``b = 0`` stage cannot fit two registers into
a one-sample loop, so it holds the first sample of each pair and the pending
difference in registers of its own. Every butterfly has two pipeline stages,
and every multiply in a rotator has two stages of partial products and sums
ahead of its rounding stage.

===============  ============================================  ============================
stage span       delay line                                    rotator behind it
===============  ============================================  ============================
``8 <= b``       ``svr_ram_1p``, ``2^(b-1)`` words x 64 bits   coarse and fine table, even b
``2 <= b <= 7``  flops, ``2^b - 2`` samples                    coarse table, even b
``b = 1``        none, the two pipeline registers              none
``b = 0``        pair registers                                none
===============  ============================================  ============================

A RAM delay line of ``2^b - 2`` samples uses ``2^(b-1) - 1`` of its words.
For ``FftLog2Max = 15`` the RAMs hold 16,384 words of 64 bits and the flop
delay lines 240 samples.

The RAM delay lines read on even clocks and write on odd clocks. Each
64-bit word holds the two samples of one pair and is read back one lap
later, so the one-port RAM keeps up with one sample per clock.

Ports
-----

===============  ===  ================================  =====================================
port             dir  type                              meaning
===============  ===  ================================  =====================================
``clk``          in   1                                 98.208 MHz
``rst_n``        in   1                                 asynchronous reset, active low
``in_valid_i``   in   1                                 ``in_i`` holds a sample
``in_ready_o``   out  1                                 sample accepted when both are high
``in_i``         in   ``in_t`` (``svr_fft_in_t``)       sample and frame settings
``out_valid_o``  out  1                                 ``out_o`` holds a sample
``out_o``        out  ``out_t`` (``svr_fft_out_t``)     result sample and frame results
===============  ===  ================================  =====================================

The parameter ``Cfg.FftLog2Max`` (13 to 15) sets the largest size.

================  ===================================================================
``in_i`` field    meaning
================  ===================================================================
``first``         first sample of a frame
``log2_size``     ``m``, 13 to ``FftLog2Max``, read with ``first``
``inverse``       inverse transform, read with ``first``
``scale``         shift mask, read with ``first``, bit ``k`` shifts after frame stage ``k``
``re``, ``im``    16-bit two's complement, the full range including -32768
================  ===================================================================

================  ===================================================================
``out_o`` field   meaning
================  ===================================================================
``first``         first output sample of a frame
``last``          last output sample of a frame
``index``         natural-order bin of this sample
``re``, ``im``    16-bit two's complement, within ±32767
``exponent``      shifts applied to the frame, on every sample of the frame
``saturations``   clipped values in the frame, on the ``last`` sample and zero elsewhere
================  ===================================================================

Frames and timing
-----------------

A frame is offered as ``2^m`` samples on consecutive clocks, and
``in_valid_i`` must stay high from the first sample to the last. There is no
stall inside a frame because the delay lines count clocks, not samples.
Frames may follow each other without a gap or with any gap. The output
has no backpressure, and a frame leaves on ``2^m`` consecutive clocks.

The size and direction in force are the mode. ``in_ready_o`` is high except
while a first sample asks for another mode. It then stays low until every
frame in flight has left and for one further clock while the mode changes,
so a mode change costs one pipeline drain. The scale mask may change on
every frame without a drain. After reset the mode is ``FftLog2Max`` forward,
and ``in_ready_o`` is low in the first clock after reset.

The latency runs from the clock the first input sample is accepted to the
clock the first output sample is valid. It depends on the frame size only,
not on ``FftLog2Max``. It is ``2^m - 1 + 2m + 3R + 3`` clocks, with
``R = floor((m - 1) / 2)`` rotators in use.

======  ========  ==============
``m``   points    latency
======  ========  ==============
13      8,192     8,238 clocks
14      16,384    16,432 clocks
15      32,768    32,821 clocks
======  ========  ==============

A frame whose ``first`` sample arrives in the middle of another frame, a
non-first sample outside a frame, a gap inside a frame and a size outside
the build's range are contract errors. Assertions flag each of them. The
hardware drops a sample offered outside a frame, treats a ``first`` flag
inside a frame as an ordinary sample, and clamps an illegal size into the
build's range.

Arithmetic
----------

Every value between stages is a pair of 16-bit rails. Frame stage ``k``
(``k = 0`` is the first butterfly of the frame) runs on span ``b = m - 1 - k``
and combines the values at positions ``p`` and ``p + 2^b`` of each block of
``2^(b+1)`` positions. Results stay at the positions of their operands, so
the output position ``p`` carries bin ``bitrev_m(p)``.

Butterfly
  With ``u`` the earlier and ``v`` the later operand, the stage forms
  ``u + v`` and ``u - v`` exactly in 17 bits. A second butterfly of a
  pair whose first butterfly is in use replaces ``v`` by ``-j v`` at the
  positions where bits ``b`` and ``b + 1`` of ``p`` are both set.

Shift
  When ``scale[k]`` is set, each rail ``r`` of both results becomes
  ``floor((r + 1) / 2)``, that is a shift right with round-half-up.

Saturation
  Each rail is then clipped to ``[-32767, 32767]``. A complex result with
  either rail clipped counts one saturation. The input rails are never
  clipped, so -32768 enters the first butterfly unchanged.

Rotation
  The rotator after span ``b`` multiplies the value at position ``p`` by
  the twiddle ``W(x) = exp(-j 2 pi x / 2^15)`` from the tables below. With
  ``s = p mod 2^b``, ``h2`` bit ``b`` of ``p`` and ``h1`` bit ``b + 1`` of
  ``p`` (zero for a headless pair), ``e = s (2 h2 + h1)`` and
  ``x = e 2^(13 - b)``, or ``x = e / 2`` for ``b = 14``, where ``e`` is even.
  With 16-bit rails ``(vr, vi)`` and 18-bit twiddle rails ``(wr, wi)`` at
  2\ :sup:`16` per unit, the product is
  ``floor((vr wr - vi wi + 2^15) / 2^16)`` and
  ``floor((vr wi + vi wr + 2^15) / 2^16)``, clipped and counted as above.

Inverse
  The inverse swaps the two rails of every input sample, runs the forward
  transform with the same mask, and swaps the rails of every output. The
  result is ``sum x[n] exp(+j 2 pi n k / N)`` scaled by ``2^-E`` with no
  ``1/N``. Swapping needs no negation, so the inverse cannot overflow where
  the forward transform does not.

Exponent
  ``E`` is the number of set bits in ``scale[m-1:0]``, and the output
  approximates the exact transform times ``2^-E``. Bits from ``m`` up are
  ignored.

The saturation count stops at 65,535. Clips are booked to a frame parity,
so the counts of two frames in flight never mix.

Twiddle tables
--------------

``scripts/gen_fft_twiddle.py`` writes ``rtl/fft/svr_fft_twiddle_rom.sv``,
and ``make twiddle`` checks that the committed file matches its generator.
The 15-bit index ``x`` splits into a quadrant ``q = x[14:13]``, a coarse
index ``c = x[12:6]`` and a fine index ``f = x[5:0]``. With
``round(y) = floor(y + 1/2)`` the tables hold, for 128 and 64 entries:

- coarse ``(Cc, Sc) = round(2^16 cos(2 pi c / 512)), round(2^16 sin(2 pi c / 512))``
- fine ``(Cf, Sf) = round(2^16 cos(2 pi f / 32768)), round(2^16 sin(2 pi f / 32768))``

The rotators behind spans from 2\ :sup:`8` up combine the two points with
one extra complex multiply, ``C = floor((Cc Cf - Sc Sf + 2^15) / 2^16)`` and
``S = floor((Sc Cf + Cc Sf + 2^15) / 2^16)``. Smaller spans only ever see
``f = 0`` and use the coarse point directly, which gives the same values.
The quadrant then turns ``C - jS`` by ``(-j)^q``.

Over all 32,768 indices the largest twiddle error is
``eps = 1.78 x 2^-16`` (2.72e-5) and the largest twiddle magnitude is
1.0000223.

Error bound
-----------

The bound compares the output with the exact transform of the same integer
input times ``2^-E``, in output order. It holds for frames that report no
saturation. We write ``g_k = 2^-scale[k]``, ``rho = sqrt(2)/2`` for the
largest rounding error of one complex value, and ``Vmax = 32767 sqrt(2)``.
Start with ``R = A = 0``, ``S`` the RMS of ``|x|`` over the input frame and
``V = max |x|``, then step through the frame stages:

- butterfly of stage ``k``: ``S <- sqrt(2) g_k S``,
  ``R <- sqrt(2) g_k R + scale[k] rho``, ``A <- 2 g_k A + scale[k] rho``,
  ``V <- min(Vmax, 2 g_k V + scale[k] rho)``
- rotator behind stage ``k``: ``R <- (1 + eps) R + rho + eps (S + R)``,
  ``A <- (1 + eps) A + rho + eps V``, ``V <- min(Vmax, (1 + eps) V + rho)``

After the last stage, ``R`` bounds the RMS error over the bins of the frame
and ``A`` bounds the error of every bin, both in output LSBs.

The steps follow from three facts. A butterfly stage doubles the energy of
any vector, so the RMS of an error grows by ``sqrt(2)`` and a single error
grows by at most 2, and a shift halves both. Rounding adds at most ``1/2``
per rail. A rotator multiplies by ``W + d`` with ``|W| = 1`` and
``|d| <= eps``, so an error grows by ``1 + eps`` and the value ``v`` picks up
``d v``, whose RMS is at most ``eps (S + R)`` and whose size is at most
``eps V``. The bounds make no assumption on the statistics of the rounding.

Round-half-up has a mean error of +1/4 LSB per rail for each shifted stage.
That bias adds coherently into a few bins when early stages shift and later
ones do not. A 32,768-point frame of 4-bit noise with the mask ``0x5555``
has an error of 2.1 LSB RMS but 91 LSB in one bin, against bounds of 10.6
and 360. Rounding to even would remove the bias.

The transform keeps no bits below the output LSB, so a small input with few
shifts loses accuracy to the rotator rounding of the early stages. For
32,768 points of 4-bit noise with no shift, the error is 44 LSB RMS against
an output of 1,190 LSB RMS (29 dB). The same samples moved up by 8 bits,
with shifts chosen to keep every rail below 2\ :sup:`14`, give 1.0 LSB RMS
against 595 LSB RMS (55 dB). Sources should therefore place short samples
in the upper bits of the rails.

Verification
------------

The unit testbench ``dv/unit/fft/svr_fft_tb.sv`` replays frames from a text
file and writes every output sample with its clock.
``dv/unit/fft/check_fft.py`` (numpy only) writes the frames and checks the
output. It contains a bit-exact model of the arithmetic above. Every output
frame must:

- match the model bit for bit, including ``exponent`` and ``saturations``,
- stay within ``R`` and ``A`` of ``numpy.fft`` when it reports no saturation,
- carry ``index = bitrev_m(p)``, ``first`` and ``last``, on consecutive
  clocks, with exactly the latency of the table above,
- enter back to back with the frame before it when size and direction are
  unchanged.

The testbench itself asserts the latency, the frame length, that no output
frame has a gap, that ``in_ready_o`` is low in reset, and that it is low
only in the first clock after reset or for a first sample of another mode.

The default set runs random 12-bit and 4-bit noise, tones on and between
bins, and impulses with a -32768 rail, at every size the build has, forward
and inverse. Masks are chosen greedily so that no rail passes 2\ :sup:`14`,
with random bits above ``m``. Size and direction changes, a 97-clock gap
between frames, a frame that saturates heavily, full-scale rails with every
stage shifted, a tone whose only clip is in the last output sample, a reset
in the middle of a frame and a frame offered in the first clock after reset
are included. The ``long`` set adds random masks, random gaps and more
frames of each kind.

=================  ===============  ======  =========  ======================
``FftLog2Max``     set              frames  clocks     result
=================  ===============  ======  =========  ======================
15, flops          default, seed 1  25      717,998    bit-exact, within bound
15, SRAM macros    default, seed 1  25      717,998    bit-exact, within bound
15, flops          long, seed 2     64      1,580,744  bit-exact, within bound
14, flops          default, seed 1  19      343,404    bit-exact, within bound
13, flops          default, seed 1  13      148,149    bit-exact, within bound
=================  ===============  ======  =========  ======================

The default set at ``FftLog2Max = 15`` takes about 40 s of wall time with
the Verilator build. In every frame without saturation the measured error
stayed below 0.34 of both bounds, and tones came closest.

Five faults planted in copies of the RTL were each caught: truncation in
place of round-half-up, a wrong quadrant, a lost rotator clip, a rotator
rounding constant of 2\ :sup:`14`, and a saturation count read one clock
early. Only the tone with a clip in its last sample catches the last one.

Build and run from ``dv/unit/fft``:

- ``make`` checks the twiddle table, lints and runs the default set,
- ``make run LOG2MAX=13`` (or 14) runs a smaller build,
- ``make run MACROS=1`` runs with the SRAM macro models,
- ``make run SET=long SEED=2`` runs the longer set.

Lint covers Verilator ``-Wall`` at all three sizes, slang and Yosys
``read_slang``. The package's unused constants are waived on the command
line, and the assertion blocks waive ``SYNCASYNCNET`` because they sample
``rst_n`` only to disable themselves.

Known limits
------------

- ``in_ready_o`` depends on ``in_valid_i`` and on ``in_i`` within the same
  clock, because a mode change is detected on the offered first sample.
- The 4,096-word delay line of span 2\ :sup:`13` maps to four 4096x16
  macros under the wrapper's shape rule.
- Logic depth was estimated with Yosys on generic gates and Kogge-Stone
  adders, not timed on the SG13G2 library. The deepest path is 28 levels,
  in the partial products of the coarse and fine twiddle product, and every
  butterfly stage is 25.
- The delay lines run every clock, also while no frame is in flight.
