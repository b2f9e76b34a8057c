Search
------

``svr_acq`` runs one search at a time over every code phase and a range of
Doppler rows. It captures samples through the resampler, turns one code
period of replica chips into a conjugate spectrum, transforms each coherent
block of the capture, and correlates by multiplying the rotated block
spectrum with the replica spectrum and running the inverse transform. Powers
of the blocks add up over the noncoherent blocks, and the largest value of
the sweep is the peak. A revisit then transforms two blocks that start on
the peak's code boundary, played half a bin apart, and correlates them on
five rows half a bin apart around the peak row.
Those rows give the Doppler estimate and the statistics of the side-peak
verdict. The search ends with a record on the search ring and, when the
verdict allows it, a start of a tracking channel.

Registers
~~~~~~~~~

The search block sits at ``0x03000``, and offsets are from there. The
staging registers hold the next search. A write of ``SUBMIT`` checks them
against the legal set and either copies them into the queue (four entries,
not counting the search that is running) with the next tag or answers SLVERR. The staged values may be changed at
once for the next submit. A write to a read-only register answers OKAY
and changes nothing, and an access outside the table answers SLVERR and
changes nothing. Byte strobes apply to
the read-write registers, and bits not listed read as zero. A reset drops
the search in progress, the queue and the staged values.

==========  ================  ====  ===========  ==========================================================
offset      name              acc   reset        fields
==========  ================  ====  ===========  ==========================================================
``0x000``   ``SUB_CODE``      RW    0x0010_0000  [5:0] code slot, [9:8] modulation, [12] band, [13] SinBOC
                                                 replica, [14] data component, [17:16] rate j,
                                                 [22:20] code period in ms
``0x004``   ``SUB_COH``       RW    0x0000_0101  [2:0] coh_ms, [11:8] ncoh, [16] half-bin rows
``0x008``   ``SUB_START``     RW    0            [15:0] first Doppler row, signed, in bins
``0x00C``   ``SUB_STOP``      RW    0            [15:0] last Doppler row, signed, in bins
``0x010``   ``SUB_STEP``      RW    1            [15:0] row step in bins
``0x014``   ``SUB_SIG``       RW    0x0006_03FF  [14:0] signal transform mask, [19:16] store shift
``0x018``   ``SUB_INV``       RW    0x0000_7F80  [14:0] inverse transform mask
``0x01C``   ``SUB_TEST``      RW    0x0000_8020  [7:0] peak to runner-up ratio, 1/16 per LSB,
                                                 [15:8] side fraction, 1/256 per LSB, [16] require clean
``0x020``   ``SUB_HANDOFF``   RW    0            [5:0] channel, [8] enable, [12] hardware loops,
                                                 [17:16] coefficient set, [21:20] lock set
``0x024``   ``SUB_ARMS``      RW    0            [12:0] E and L offset, [28:16] VE and VL offset
``0x028``   ``SUB_CARR``      RW    0            carrier increment of the band's IF, fs / 2^32 per LSB
``0x02C``   ``SUB_RATE``      RW    0x0800_0000  code increment without Doppler, chips / 2^32 per sample
``0x030``   ``SUB_AID``       RW    0x002A_8E4C  code Doppler per carrier cycle, 2^-32 chip per LSB
``0x034``   ``SUB_MARGIN``    RW    0x0000_0400  [15:0] samples between the handoff decision and its start
``0x040``   ``SUBMIT``        WO    --           any write submits the staged search
``0x044``   ``REFUSALS``      RO    0            [15:0] refused by the legal set, [31:16] refused by a full
                                                 queue, both saturating
``0x048``   ``STATUS``        RO    0            [2:0] queued searches, [8] a search runs, [23:16] tag of
                                                 the next accepted submit
``0x04C``   ``REASON``        RO    0            rules broken by the last refused submit
``0x050``   ``RECORDS``       RO    0            [15:0] records produced, saturating
==========  ================  ====  ===========  ==========================================================

The reset values of ``SUB_RATE`` and ``SUB_AID`` are 1.023 Mchip/s at
32.736 Msps and 1/1540 chip per carrier cycle (L1 and E1). Modulation codes
are those of the channel registers. Tags count accepted submits from zero
after reset and wrap at 256. A refused submit also sets ``ERROR[3]``.

Legal set
~~~~~~~~~

With ``c = log2 coh_ms``, ``q = log2`` of the code period and ``j`` the rate,
a block has ``2^m`` samples with ``m = 13 + c + j``, and one code period has
``2^n`` samples with ``n = 13 + q + j``. A submit is refused when any rule
below fails. ``REASON`` gets one bit per failed rule, and bit 15 alone when
the search was legal but the queue was full.

===  ==============================================================================
bit  rule
===  ==============================================================================
0    the band exists in the build
1    rate ``j`` is 0, 1 or 2 (fs_out of 8.192, 16.384 or 32.768 Msps)
2    the code period is 1, 2 or 4 ms
3    coh_ms is 1, 2 or 4 and is not shorter than the code period
4    ncoh is 1 or more and ``coh_ms x ncoh`` is at most 8
5    ``m`` is at most ``FftLog2Max``
6    ``ncoh x 2^m``, doubled with half-bin rows, is at most ``2^(FftLog2Max+1)``
7    the step is not zero, start is not above stop, start is at least ``-2^(m-1)``
     and stop is below ``2^(m-1)``
8    with the handoff enabled, the channel exists in the build
9    BPSK(10) asks for rate 1 or 2
===  ==============================================================================

A bit whose rule uses ``j``, the code period or coh_ms is free when bit 1, 2
or 3 finds that field out of range.

Rule 6 keeps every block spectrum in the signal RAM, and the capture never
exceeds the capture buffer under these rules. The searches of each build
are:

===============  ===========  ============================================================
FftLog2Max       rate         coherent blocks
===============  ===========  ============================================================
13               0            1 ms (1 ms codes), ncoh 1 or 2, ncoh 1 with half-bin rows
14               0            1 or 2 ms, ``coh_ms x ncoh`` up to 4, half of that with half-bin rows
14               1            1 ms, ncoh 1 or 2, ncoh 1 with half-bin rows
15               0            1, 2 or 4 ms, ``coh_ms x ncoh`` up to 8, half of that with half-bin rows
15               1            1 or 2 ms, ``coh_ms x ncoh`` up to 4, half of that with half-bin rows
15               2            1 ms, ncoh 1 or 2, ncoh 1 with half-bin rows
===============  ===========  ============================================================

E1 (4 ms codes) can therefore be searched only by the 32,768-point build,
and the 8,192-point build searches 1 ms codes at 8.192 Msps.

Search arithmetic
~~~~~~~~~~~~~~~~~

All arithmetic is exact integer arithmetic. ``floor`` rounds toward minus
infinity, ``x >> k`` of a signed value is ``floor(x / 2^k)``, and ``bitrev_n``
reverses the lowest ``n`` bits. With the transform of the search transform
section and the resampler of the capture section, this arithmetic gives
every value of the search surface and every word of the record and the start
request.

Sizes
^^^^^

``N = 2^m`` is the block, ``Nc = 2^n`` the row, ``k = 2^(m-n)`` the code
periods per block, ``P`` is 2 with half-bin rows and 1 without, and
``e = ceil(log2 ncoh)`` (0, 1, 2, 2, 3, 3, 3, 3 for ncoh 1 to 8). One bin is
``1 / coh_ms`` kHz. ``Qs(x)`` stores a 16-bit rail in 8 bits:
``clip(floor((x + 2^(s-1)) / 2^s), -127, 127)``, or ``clip(x, -127, 127)``
for ``s = 0``.

Capture
^^^^^^^

The capture request carries the band, the rate, the count
``max(ncoh N, N + Nc)`` and the ratio ``1074791425``, ``2149582850`` or
``4198404`` for rates 0, 1 and 2. At rate 2 the ratio is above one and the
field holds only its fraction. The extra ``Nc`` samples leave room for the
aligned block of the revisit.

Replica
^^^^^^^

The chips of the code slot and component stream from chip 0, and ``L`` is the
number of chips streamed. A code with ``L > Nc`` cannot be laid over one row,
so the search is abandoned after its capture with only the abandoned flag,
the tag and ``T_cap`` in its record.

Sample ``t`` (``t = 0 .. Nc-1``) uses ``u = t L``, the chip ``floor(u / Nc)``
and the fraction ``f = u mod Nc``. With ``c = -1`` for a chip bit of one,
``s1 = -1`` when ``f >= Nc / 2`` and ``s6 = -1`` when ``floor(12 f / Nc)`` is
odd (all others +1), the real rail is:

=========================================  ==================================
modulation                                 rail
=========================================  ==================================
BPSK(1), BPSK(10)                          ``c x 2^12``
SinBOC(1,1), or CBOC with the SinBOC bit   ``c s1 x 2^12``
CBOC, data component                       ``c (19 s1 + 6 s6) x 2^8``
CBOC, pilot component                      ``c (19 s1 - 6 s6) x 2^8``
=========================================  ==================================

The imaginary rail is zero. The forward frame of ``n`` points shifts after
its first ``floor(n / 2) + 2`` stages (mask ``2^(floor(n/2)+2) - 1``), and
bin ``q`` is stored as ``Rr(q) = Q7(re)``, ``Ri(q) = -Q7(im)``. For random
codes this keeps the largest rail near 2^13 and the stored RMS near 8.

The side offset is half a chip in samples, ``S = floor((Nc + L) / (2 L))``,
and the exclusion zone of the runner-up is ``Z = 3 S``.

Signal blocks
^^^^^^^^^^^^^

Block ``b`` of pass ``p`` is played from sample ``b N``, ``N`` samples, with
the offset increment ``p 2^(31-m)`` (half a bin). Pass 0 plays blocks 0 to
``ncoh - 1``, then pass 1 does the same when half-bin rows are set. Each
forward frame of ``m`` points uses the ``SUB_SIG`` mask, and bin ``i`` is
stored as ``S(i) = (Qs(re), Qs(im))`` with ``s`` the store shift.

The reset mask shifts after the first ten stages and the store shift is 6.
For the resampler's rails of 2^11 per level and noise of about 2.4 levels
RMS, this gives a stored RMS of about 7 at 8,192 points and 14 at 32,768.

Rows
^^^^

Rows are taken for ``d = start, start + step, ...`` while ``d <= stop``, and
for each ``d`` pass 0 and then pass 1. Row ``(d, p)`` is at ``d + p / 2``
bins. For each block ``b`` the inverse frame of ``n`` points has the input

* ``i = (k q + d) mod N`` for ``q = 0 .. Nc-1``,
* ``re = Sr(i) Rr(q) - Si(i) Ri(q)``, ``im = Sr(i) Ri(q) + Si(i) Rr(q)``,

which stay within ``2 x 127^2``. It uses the ``SUB_INV`` mask. Output
position ``x`` holds lag ``bitrev_n(x)`` in samples. Its power is
``(re^2 + im^2) >> (7 + e)``, and the row value ``V`` at that lag is the sum
of the powers of the ``ncoh`` blocks, which stays below 2^24 by the choice of
``e``. Frames go row by row and block by block within a row.

The reset inverse mask shifts after stages 7 to 14 only. Shifting the early
stages instead loses the weak rows next to the peak to rounding: with the
mask ``0x007F`` the five-row ratios of the unit tests were off by up to 40
percent, which moved the Doppler estimate by more than half a bin.

Peak
^^^^

The sweep peak is the first largest ``V`` in frame order, and within a row in
output position order. A later equal value does not replace it. The peak
gives the value ``Vp``, the lag ``tau``, the row ``dp`` and the pass ``pp``.

Revisit
^^^^^^^

With ``ncoh`` of 2 or more, row ``(dp, pp)`` is computed again, which gives
the same values as in the sweep, and its statistics are taken around
``tau``.

Two aligned blocks are then played from sample ``tau``, ``N`` samples each,
transformed and stored like signal blocks. Block A has the offset of pass
``pp`` and is stored at word ``(P ncoh N) mod 2^(FftLog2Max+1)`` of the
signal RAM. Block B follows it with the offset of pass ``1 - pp`` and is
stored at word ``(P ncoh N + N) mod 2^(FftLog2Max+1)``. A block that starts
on a code boundary holds no secondary-code or E1 symbol edge, which a block
of the sweep may hold anywhere. Such an edge can cancel the true row and
lift its neighbours by ``(2/pi)^2``, and the aligned blocks undo that.

The five rows ``r = 0 .. 4`` sit at ``dp + pp/2 + (r - 2)/2`` bins. Even
rows use block A with ``d = dp + r/2 - 1``, and odd rows use block B with
``d = dp + pp + (r - 3)/2``. Each row has one block and the power
``(re^2 + im^2) >> 7``, and ``a_r`` is its value at lag 0.

The statistics of a row around its centre ``C`` use the offset
``o = (lag - C) mod Nc`` and the mirror ``(Nc - o) mod Nc``:

* peak ``Pk``, the value at ``o = 0``,
* runner-up ``U``, the largest value with ``o > Z`` and mirror ``> Z``,
* mean ``floor(sum / Nc)`` over all ``Nc`` lags,
* left and right, the values at ``o = Nc - S`` and ``o = S``,
* below and above, the values at ``o = Nc - 1`` and ``o = 1``.

With ``ncoh = 1`` the statistics come from the five-row row ``r*`` below,
with ``C = 0``. Otherwise they come from the recomputed row with ``C = tau``.

Doppler
^^^^^^^

``r*`` is the first of rows 1 to 3 with the largest ``a_r``. Rows ``r* - 1``
and ``r* + 1`` are one bin apart and hold the tone between them. With
``A0 = isqrt(a(r*-1))`` and ``A1 = isqrt(a(r*+1))``, both floors of the
square root,

* ``delta = floor(A1 2^12 / (A0 + A1))``, or ``2^11`` when both are zero,
* ``f = 2^12 dp + 2^11 pp + 2^11 (r* - 3) + delta``.

``f`` is the Doppler in units of 2^-12 bin. For a tone in an unwindowed block
the amplitude ratio of two bins one bin apart is exactly ``delta / (1 -
delta)``, so the estimate has no bias beyond the 8-bit spectra. The rows
are taken half a bin apart because the tone then lies within a quarter of a
bin of the middle of the chosen pair, where both amplitudes are at least
0.3 of the peak. Rows a whole bin apart leave one of the pair near a zero
of the sinc when the tone is near a row, and noise then picks the wrong side
(an error of up to half a bin at 50 dB-Hz with 1 ms blocks).

Code phase
^^^^^^^^^^

The lag is refined by a fraction ``g`` in units of 2^-7 sample, taken from
``Pk``, below and above of the statistics row. With ``D = |above - below|``
and ``W = Pk - min(below, above)``:

* ``g = 0`` when ``D = 0``,
* ``|g| = 64`` when ``W <= D``, which is a neighbour at or above ``Pk``,
* ``|g| = floor(64 D / W)`` otherwise, which is below 64,
* ``g`` is positive when above is larger than below.

The peak then lies at ``tau + g / 128`` samples, the vertex of a triangle
through the three values. Powers are used instead of amplitudes to avoid
three square roots. On an ideal triangle eight samples wide (1.023 Mchip/s
at 8.192 Msps) this biases the vertex by at most 0.009 sample.

Verdict
^^^^^^^

* The ratio passes when ``Pk`` is above zero and ``16 Pk >= ratio x U``.
* The peak is clean when ``256 max(left, right) < fraction x Pk``.
* The handoff is attempted when it is enabled, the ratio passes, and the
  peak is clean or ``require clean`` is off.

On a BOC peak the values half a chip away are about a quarter of the peak,
so the reset fraction of one half calls the main peak clean and a side peak
not, because half a chip from a side peak lies the main peak.

Handoff
^^^^^^^

The words are formed with exact products of a 49-bit signed and a 32-bit
unsigned operand and kept to the widths shown:

* ``carr = floor((f x 33587232 + 2^(19+c)) / 2^(20+c))``, taken as a 32-bit
  signed value. The constant is ``round(2^40 / 32736)``, so ``carr`` is the
  Doppler in carrier-increment units at 32.736 Msps, rounded half up.
* ``rate = (SUB_RATE + floor(carr x SUB_AID / 2^32)) mod 2^32``, the code
  increment with code Doppler, chips per input sample in 2^-32.
* ``Ts = now + SUB_MARGIN``, with ``now`` the sample counter when the
  handoff begins.
* ``E = ((Ts + 1 - T_cap) mod 2^32) 2^16 - t_cap_frac``, 48 bits, the
  elapsed input samples at 2^-16.
* ``x = floor(E x rate / 2^16) + (2^7 (Nc - tau) - g) L 2^(25-n)``, 65
  bits, the code phase at ``Ts + 1`` in 2^-32 chip before the modulo.
* ``start_chip = floor(x / 2^32) mod L``, ``start_frac = x mod 2^32``.
* ``carr_inc = (SUB_CARR + carr) mod 2^32``, ``code_inc = rate``.

The second term of ``x`` is ``-(tau + g / 128) L / Nc`` modulo ``L``,
because stored sample 0 shows the code ``tau + g / 128`` samples before its
boundary, and stored sample 0 shows input time ``T_cap + t_cap_frac / 2^16``. The phase is taken
at ``Ts + 1`` because a start loaded in sample ``Ts`` acts from sample
``Ts + 1``, which meets the phase ``START_CHIP.START_FRAC``.

The start carries the channel, the code slot, modulation, band and SinBOC bit
of the search, ``carr_inc``, ``code_inc``, the arm offsets, ``Ts``,
``start_chip``, ``start_frac`` and the loop settings of ``SUB_HANDOFF``. A
refused (late) start makes ``Ts`` the answer's ``now`` plus the margin, and
the phase is recomputed and the start sent again. After three retries the
search gives up and its record says so. The handoff words are formed and
recorded also when no start is sent.

Playback gaps
^^^^^^^^^^^^^

A played sample that is late inside a frame is replaced by a zero sample, the
late samples are dropped up to the next frame, and the record flags the gap.
The frame stays whole, so the transform never sees a broken frame.

Search record
~~~~~~~~~~~~~

The record has type 3 and 64 bytes. The sequence counts the unit's records
from zero after reset.

=====  =========  ================================================================
word   bits       field
=====  =========  ================================================================
0      [11:4]     search tag
0      [19:12]    generation from the accepted start, else 0
0      [20]       ratio passed
0      [21]       clean
0      [22]       handoff attempted
0      [23]       handoff accepted
0      [24]       a start was answered late
0      [25]       a signal or aligned transform saturated
0      [26]       a row transform saturated
0      [27]       the replica transform saturated
0      [28]       a spectrum rail was clipped to 8 bits
0      [29]       a playback gap was filled
0      [30]       abandoned, the code is longer than the row
1      [31:16]    sequence
2      [23:0]     sweep peak ``Vp``
2      [24]       ``pp``
2      [27:25]    ``r*``
2      [31:30]    retries of the start
3      [15:0]     ``tau``
3      [31:16]    ``dp``, signed
4      [23:0]     ``Pk``
5      [23:0]     ``U``
6      [23:0]     mean
7      [23:0]     left
7      [31:24]    ``S``, low 8 bits
8      [23:0]     right
8      [31:24]    ``g``, signed
9      [31:0]     ``f``, signed
10     [31:0]     ``Ts`` bits 31:0
11     [15:0]     ``Ts`` bits 47:32
11     [29:16]    ``start_chip``
12     [31:0]     ``start_frac``
13     [31:0]     ``carr_inc``
14     [31:0]     ``code_inc``
15     [31:0]     ``T_cap`` bits 31:0
=====  =========  ================================================================

An abandoned search has zeros in words 2 to 14.
