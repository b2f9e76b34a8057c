Search transform
----------------

``svr_fft`` is a radix-2\ :sup:`2` single-delay-feedback pipeline that takes
one complex sample per clock in natural order and delivers one per clock in
bit-reversed order. A frame has 2\ :sup:`13` to 2\ :sup:`FftLog2Max` points
and runs forward or inverse, with one block exponent set by a per-stage
shift mask that the search engine supplies with the frame.

Frames
~~~~~~

A frame is offered as ``2^m`` samples on consecutive clocks, with the size
``m``, the direction and the shift mask read from its first sample. There is
no stall inside a frame. Frames may follow each other without a gap or with
any gap. The output has no backpressure, and a frame leaves on ``2^m``
consecutive clocks with the natural-order bin index, ``first`` and ``last``
on each sample, the exponent on every sample and the saturation count on the
last one.

The size and direction in force are the mode. A first sample that asks for
another mode is accepted and held, and ``in_ready_o`` is low from the next
clock until the held sample has entered the pipeline. It enters in the
second clock after it was accepted or in the clock after the last output
sample of the frames in flight, whichever is later, and the frame's second
sample can be accepted in the clock after that. A mode change therefore
costs one pipeline drain. The mask may change on every frame without a
drain. After reset the mode is ``FftLog2Max`` forward. ``in_ready_o`` is
driven from registers and never depends on ``in_valid_i`` or ``in_i`` in
the same clock.

A frame enters the pipeline in the clock its first sample is accepted, or,
for a held first sample, in the clock before its second sample is accepted.
The latency, from that clock to the clock the first output sample is valid,
depends on the frame size only. It is ``2^m - 1 + 2m + 3R + 3`` clocks, with
``R = floor((m - 1) / 2)``:

======  ========  ==============
``m``   points    latency
======  ========  ==============
13      8,192     8,238 clocks
14      16,384    16,432 clocks
15      32,768    32,821 clocks
======  ========  ==============

A first sample in the middle of another frame, a sample outside a frame, a
gap inside a frame and a size outside the build's range are contract errors,
flagged by assertions. The hardware drops a sample offered outside a frame,
treats a ``first`` flag inside a frame as an ordinary sample, and clamps an
illegal size into the build's range.

Arithmetic
~~~~~~~~~~

The pipeline has one radix-2 butterfly stage per bit of the largest size,
numbered by span: stage ``b`` combines samples ``2^b`` apart. Stages pair
up from the output end. A stage with odd ``b`` is the first butterfly of a
radix-2\ :sup:`2` pair, and the stage with even ``b`` below it is the
second, which applies the trivial factor ``-j`` and is followed by a twiddle
rotator when ``b >= 2``. An odd ``FftLog2Max`` leaves the top stage without
a partner. A shorter frame enters at stage ``m - 1`` and the pairing does
not move, so the first stage of a frame can be the second butterfly of a
pair. That stage is headless: it applies no ``-j`` and its rotator uses the
radix-2 twiddle of its own span.

Every value between stages is a pair of 16-bit rails. Frame stage ``k``
(``k = 0`` is the first butterfly of the frame) runs on span
``b = m - 1 - k`` and combines the values at positions ``p`` and
``p + 2^b`` of each block of ``2^(b+1)`` positions. Results stay at the
positions of their operands, so output position ``p`` carries bin
``bitrev_m(p)``.

Butterfly
  With ``u`` the earlier and ``v`` the later operand, the stage forms
  ``u + v`` and ``u - v`` exactly in 17 bits. A second butterfly whose first
  butterfly is in use replaces ``v`` by ``-j v`` at the positions where bits
  ``b`` and ``b + 1`` of ``p`` are both set.

Shift
  When ``scale[k]`` is set, each rail ``r`` of both results becomes
  ``floor((r + 1) / 2)``, a shift right with round-half-up.

Saturation
  Each rail is then clipped to ``[-32767, 32767]``. A complex result with
  either rail clipped counts one saturation. The input rails are never
  clipped, so -32768 enters the first butterfly unchanged.

Rotation
  The rotator after span ``b`` multiplies the value at position ``p`` by
  the twiddle ``W(x) = exp(-j 2 pi x / 2^15)`` of the tables below. With
  ``s = p mod 2^b``, ``h2`` bit ``b`` of ``p`` and ``h1`` bit ``b + 1`` of
  ``p`` (zero for a headless pair), ``e = s (2 h2 + h1)`` and
  ``x = e 2^(13 - b)``, or ``x = e / 2`` for ``b = 14``, where ``e`` is
  even. With 16-bit rails ``(vr, vi)`` and 18-bit twiddle rails
  ``(wr, wi)`` at 2\ :sup:`16` per unit, the product is
  ``floor((vr wr - vi wi + 2^15) / 2^16)`` and
  ``floor((vr wi + vi wr + 2^15) / 2^16)``, clipped and counted as above.

Inverse
  The inverse swaps the two rails of every input sample, runs the forward
  transform with the same mask, and swaps the rails of every output. The
  result is ``sum x[n] exp(+j 2 pi n k / N)`` scaled by ``2^-E`` with no
  ``1/N``. Swapping needs no negation, so the inverse cannot overflow where
  the forward transform does not.

Exponent
  ``E`` is the number of set bits in ``scale[m-1:0]``. Bits from ``m`` up
  are ignored.

The saturation count stops at 65,535. Clips are booked to a frame parity, so
the counts of two frames in flight never mix.

Twiddle tables
~~~~~~~~~~~~~~

``scripts/gen_fft_twiddle.py`` writes ``rtl/fft/svr_fft_twiddle_rom.sv``. The
15-bit index ``x`` splits into a quadrant ``q = x[14:13]``, a coarse index
``c = x[12:6]`` and a fine index ``f = x[5:0]``. With
``round(y) = floor(y + 1/2)`` the tables hold, for 128 and 64 entries:

- coarse ``(Cc, Sc) = round(2^16 cos(2 pi c / 512)), round(2^16 sin(2 pi c / 512))``
- fine ``(Cf, Sf) = round(2^16 cos(2 pi f / 32768)), round(2^16 sin(2 pi f / 32768))``

The rotators behind spans from 2\ :sup:`8` up combine the two points with one
extra complex multiply, ``C = floor((Cc Cf - Sc Sf + 2^15) / 2^16)`` and
``S = floor((Sc Cf + Cc Sf + 2^15) / 2^16)``. Smaller spans only ever see
``f = 0`` and use the coarse point directly, which gives the same values. The
quadrant then turns ``C - jS`` by ``(-j)^q``.

Over all 32,768 indices the largest twiddle error is ``eps = 1.78 x 2^-16``
(2.72e-5) and the largest twiddle magnitude is 1.0000223.

Error bound
~~~~~~~~~~~

The bound compares the output with the exact transform of the same integer
input times ``2^-E``, in output order, for frames that report no saturation.
We write ``g_k = 2^-scale[k]``, ``rho = sqrt(2)/2`` for the largest rounding
error of one complex value, and ``Vmax = 32767 sqrt(2)``. Start with
``R = A = 0``, ``S`` the RMS of ``|x|`` over the input frame and
``V = max |x|``, then step through the frame stages:

- butterfly of stage ``k``: ``S <- sqrt(2) g_k S``,
  ``R <- sqrt(2) g_k R + scale[k] rho``, ``A <- 2 g_k A + scale[k] rho``,
  ``V <- min(Vmax, 2 g_k V + scale[k] rho)``
- rotator behind stage ``k``: ``R <- (1 + eps) R + rho + eps (S + R)``,
  ``A <- (1 + eps) A + rho + eps V``, ``V <- min(Vmax, (1 + eps) V + rho)``

After the last stage, ``R`` bounds the RMS error over the bins of the frame
and ``A`` bounds the error of every bin, both in output LSBs.

A butterfly stage doubles the energy of any vector, so the RMS of an error
grows by ``sqrt(2)`` and a single error by at most 2, and a shift halves
both. Rounding adds at most ``1/2`` per rail. A rotator multiplies by
``W + d`` with ``|W| = 1`` and ``|d| <= eps``, so an error grows by
``1 + eps`` and the value ``v`` picks up ``d v``, whose RMS is at most
``eps (S + R)`` and whose size is at most ``eps V``. The bounds make no
assumption on the statistics of the rounding.

Round-half-up has a mean error of +1/4 LSB per rail for each shifted stage.
That bias adds coherently into a few bins when early stages shift and later
ones do not. A 32,768-point frame of 4-bit noise with the mask ``0x5555``
has an error of 2.1 LSB RMS but 91 LSB in one bin, against bounds of 10.6 and
360.

The transform keeps no bits below the output LSB, so a small input with few
shifts loses accuracy to the rotator rounding of the early stages. For
32,768 points of 4-bit noise with no shift, the error is 44 LSB RMS against
an output of 1,190 LSB RMS (29 dB). The same samples moved up by 8 bits, with
shifts chosen to keep every rail below 2\ :sup:`14`, give 1.0 LSB RMS against
595 LSB RMS (55 dB). Sources should therefore place short samples in the
upper bits of the rails.
