Sample front end (svr_dfe)
==========================

The sample front end takes the 4-bit complex samples of each band, retimes
them onto the sample period, removes DC, blanks pulses, cancels up to two CW
interferers and requantizes to the 3-bit odd levels that the correlators and
the search use. It also measures the input level and drives the band's gain
code to the RF AGC.

Each band has its own chain. A chain handles one sample per period of three
clocks, so every stage owns one clock of the period and holds its result for
the other two. The two notch filters and the requantizer share one complex
multiplier per band: the first notch uses it in slot 0, the second in slot 1
and the requantizer in slot 2. Every recurrence closes within one period.

Ports
-----

=====================  ===  =====================  ===========================================
port                   dir  type                   meaning
=====================  ===  =====================  ===========================================
``clk``                in   1                      the block clock
``rst_n``              in   1                      asynchronous reset, active low
``time_i``             in   ``time_t``             timebase, only the slot is used
``smp_valid_i``        in   ``Bands``              strobe of each band
``smp_i_i``            in   ``Bands`` x 4          I, two's complement
``smp_q_i``            in   ``Bands`` x 4          Q, two's complement
``agc_gain_o``         out  ``Bands`` x 6          gain code, 32 after reset
``reg_req_valid_i``    in   1                      register request
``reg_req_ready_o``    out  1                      high only in slot 2 with no response pending
``reg_req_i``          in   ``reg_req_t``          full 20-bit address
``reg_rsp_valid_o``    out  1                      register response, one clock after the request
``reg_rsp_ready_i``    in   1
``reg_rsp_o``          out  ``reg_rsp_t``          read data and SLVERR flag
``smp_o``              out  ``Bands`` x ``smp_t``  sample ``time_i.sample``, stable for the period
``slip_o``             out  ``Bands``              one-clock pulse after a period with a slip
=====================  ===  =====================  ===========================================

Timing
------

We number sample periods with the timebase, so period ``n`` is the three
clocks in which ``time_i.sample`` equals ``n``, and sample ``n`` of a band is
the one taken at its port during period ``n``. In the table below a clock is
written as period/slot.

====================  =================================================
clocks                step for sample ``n``
====================  =================================================
n/0 to n/2            strobe captured
n/2                   retimed sample registered
n+1/0                 DC subtraction, level statistics
n+1/1                 blank decision, DC integrator update
n+1/0 to n+1/2        first notch (multiplier, sums, output)
n+1/1 to n+2/0        second notch (multiplier, sums, output)
n+2/2 to n+3/1        requantization (multiplier, sums, code)
n+3/2                 ``smp_o`` loaded
====================  =================================================

Sample ``n`` is therefore on ``smp_o`` during period ``n + 4``, which is
``DfeLatency``. Until then, after reset, ``smp_o`` carries blanked zero
samples. The gain code decided by sample ``n`` is on ``agc_gain_o`` during
period ``n + 2``. ``slip_o`` is high in slot 0 of period ``n + 1`` when
period ``n`` had a slip.

Each band decodes the slot one clock ahead into local flops, so ``time_i``
must come from a timebase that is reset with the unit, starts in slot 0 and
advances one slot per clock. An assertion checks this in simulation.

Register writes
~~~~~~~~~~~~~~~

The port takes a request only in slot 2, so it may wait up to two clocks for
``reg_req_ready_o``. The response follows in the next clock. A write taken in
period ``j`` applies to samples ``j`` and later at every stage. The scale of
the requantizer is delayed inside the chain to keep this rule. A write to a
counter clears the counts of the samples before ``j``.

A read taken in period ``j`` returns the following state.

=================  ==================================================
register           state returned
=================  ==================================================
counters           events of samples ``j - 1`` and earlier
``DC_EST``         the accumulator after sample ``j - 1``
``NOTCH0_ZERO``    the zero used for sample ``j``
``NOTCH1_ZERO``    the zero used for sample ``j - 1``
``AGC_STATUS``     the code on ``agc_gain_o`` in period ``j``, and the
                   count of the last window that ended by sample ``j - 1``
=================  ==================================================

Register map
------------

Band ``b`` has its registers at ``0x02000 + 0x100 x b``. A field that is not
listed reads as zero. An unlisted offset, a band the build lacks and a write
to a read-only register answer SLVERR and change nothing. Byte strobes apply
to the read-write registers. A write of any value to a counter (``RC``)
clears it.

==========  ==================  ====  ==========================================  ======================
offset      name                acc   fields                                      reset
==========  ==================  ====  ==========================================  ======================
``0x00``    ``DC_CTRL``         RW    [0] enable, [11:8] shift ``s``              enable, ``s`` = 12
``0x04``    ``DC_EST``          RO    [15:0] I, [31:16] Q, signed, 2^-8 LSB       0
``0x08``    ``BLANK_CTRL``      RW    [0] enable, [31:16] hold ``L`` in samples   off, 0
``0x0C``    ``BLANK_THRESH``    RW    [9:0] threshold ``T``, 1/16 LSB             192
``0x10``    ``BLANK_COUNT``     RC    pulse-blanked samples, saturating           0
``0x14``    ``SLIP_COUNT``      RC    [15:0] missing, [31:16] dropped, each       0
                                      saturating
``0x20``    ``NOTCH0_CTRL``     RW    [0] enable, [11:8] step ``m``,              off, 6, 4
                                      [18:16] pole ``K``
``0x24``    ``NOTCH0_ZERO``     RO    [15:0] real, [31:16] imaginary, signed,     0
                                      2^-14
``0x28``    ``NOTCH1_CTRL``     RW    as ``NOTCH0_CTRL``, second notch            off, 6, 4
``0x2C``    ``NOTCH1_ZERO``     RO    as ``NOTCH0_ZERO``, second notch            0
``0x30``    ``QUANT_SCALE``     RW    [9:0] scale ``S``                           384
``0x40``    ``AGC_CTRL``        RW    [0] manual, [13:8] manual code,             off, 32, 3
                                      [19:16] level threshold ``V``
``0x44``    ``AGC_WINDOW``      RW    [23:0] window ``W`` in samples              4,096
``0x48``    ``AGC_LOW``         RW    [23:0] low mark                             512
``0x4C``    ``AGC_HIGH``        RW    [23:0] high mark                            768
``0x50``    ``AGC_STATUS``      RO    [5:0] gain code, [31:8] count of the last   32, 0
                                      window
==========  ==================  ====  ==========================================  ======================

Arithmetic
----------

Every step below is exact integer arithmetic. ``floor`` rounds toward minus
infinity and ``sat_w(v)`` limits ``v`` to the range of a ``w``-bit two's
complement word. The rails I and Q are handled alike and a complex value is
written ``a = a_re + j a_im``. The settings of sample ``n`` are the register
values in force for it by the write rule above.

Retiming
~~~~~~~~

The first strobe of period ``n`` gives sample ``n``, ``x = (smp_i_i,
smp_q_i)`` of that clock. Every further strobe of the period is dropped and
counted in ``SLIP_COUNT[31:16]``. A period without a strobe gives an absent
sample, ``x = 0``, which is blanked. An absent sample after the first strobe
since reset is a missing sample and is counted in ``SLIP_COUNT[15:0]``. A
slip is a missing sample or at least one dropped strobe.

DC removal
~~~~~~~~~~

Each rail has a 24-bit accumulator ``A`` in units of 2^-20 LSB, zero after
reset. For sample ``n``:

* ``D = floor((A + 2^15) / 2^16)``, the estimate in 1/16 LSB;
* ``d = 16 x - D``, the corrected sample in 1/16 LSB;
* ``E = 2^20 x - A``;
* the next ``A`` is 0 when DC removal is disabled, ``A`` unchanged when the
  sample is blanked (absent or pulse-blanked), and ``A + floor(E / 2^s)``
  otherwise.

The accumulator never leaves ``[-8 x 2^20, 7 x 2^20]``. ``DC_EST`` returns
``floor(A / 2^12)``.

Pulse blanking
~~~~~~~~~~~~~~

The magnitude of a sample is ``M = max(|d_re|, |d_im|)``. A sample is over
the threshold when it is not absent and ``M > T``. With a hold counter
``H`` that is zero after reset:

* the sample is pulse-blanked when blanking is enabled and it is over the
  threshold or ``H > 0``;
* the next ``H`` is 0 when blanking is disabled, ``L`` when the sample is
  over, ``H - 1`` when ``H > 0``, and 0 otherwise.

A sample over the threshold is therefore blanked together with the ``L``
samples after the last one over. ``BLANK_COUNT`` counts pulse-blanked
samples. The notch input ``v`` is ``d`` for a sample that is not blanked and
0 for a blanked one.

Notches
~~~~~~~

Each notch has a 16-bit complex zero ``z`` with 14 fraction bits and an
18-bit complex pole state ``f`` in 1/16 LSB, both zero after reset. With
``K`` the pole setting, the filter is ``(1 - z q^-1) / (1 - (1 - 2^-K) z
q^-1)``, so the zero sits on the tone and the pole just inside it sets the
notch width. The first notch filters ``v`` and the second filters the output
of the first, blanked samples included. For sample ``n`` with input ``u``
(12 bits):

* ``P = z[n] f[n-1]``, the exact complex product;
* ``p = floor((P + 2^13) / 2^14)`` and ``r = floor((P + 2^(13+K)) /
  2^(14+K))``, on each part;
* when the notch is enabled, ``y = sat_12(u - r)`` and ``f[n] = sat_18(u -
  r + p)``;
* when it is disabled, ``y = u`` and ``f[n] = 0``.

The zero adapts by sign-error LMS. With ``sgn(a) = -1`` for a negative
``a`` and +1 otherwise, ``k = sgn(y_re) + j sgn(y_im)`` and ``G = k
conj(f[n-1])``:

* ``g[n] = floor((G + h) / 2^m)`` on each part, where ``h = 2^(m-1)`` for
  ``m > 0`` and 0 for ``m = 0``, when the notch is enabled and sample ``n``
  is not blanked;
* ``g[n] = 0`` otherwise;
* ``z[n+1] = sat_16(z[n] + g[n-1])`` when the notch is enabled for sample
  ``n``, and 0 when it is disabled.

The gradient is applied one sample late, so the product, the output and the
new pole state fit in the three clocks of a period. ``m`` and ``K`` are those
of sample ``n`` for ``g[n]``. ``NOTCHx_ZERO`` returns ``z``, and the tone
frequency estimate is ``arg(z) x 32.736 MHz / 2 pi``.

Requantization
~~~~~~~~~~~~~~

The output of the second notch, ``w``, is multiplied by the scale, ``p = w
S``, and each rail gets a code ``c``:

* ``c = min(3, floor((p - 1) / 2^13))`` for ``p > 0``;
* ``c = max(-4, floor(p / 2^13))`` for ``p < 0``;
* for ``p = 0``, ``c`` alternates between 0 and -1 on each rail, starting
  with 0 after reset. Blanked samples do not advance it.

The level is ``2c + 1``, so the step is ``2^13 / S`` in 1/16 LSB and a
product on a decision boundary goes to the level nearer zero. We do not use a
plain floor because the 4-bit port is mid-tread. Whenever the rounded DC
estimate sits on a whole LSB, as it does with no offset, every port sample
equal to it would leave as level +1. In the DC test (offset -2 LSB, noise of
one LSB, ``S = 384``) a plain floor gave an output mean of +0.37 levels.
A blanked sample leaves with both codes 0 and ``blank`` set.

Gain control
~~~~~~~~~~~~

The level statistic works on the retimed 4-bit sample, before DC removal,
and takes blanked samples too, because the gain must be able to come down
when strong input has the blanker active on most samples. Sample ``n`` is
high when it is not absent and ``max(|x_re|, |x_im|) > V`` (the magnitude of
-8 is 8). Two counters, ``C`` and ``N``, are zero after reset. For sample
``n``:

* ``C' = C + 1`` when the sample is high, else ``C``, and ``N' = N + 1``;
* when ``N' >= W`` the window ends with count ``C'``, and ``C`` and ``N``
  restart at 0. A window of 0 behaves as 1;
* otherwise ``C = C'`` and ``N = N'``.

The gain code ``G`` is 32 after reset. After sample ``n``, ``G`` is the
manual code when manual mode is set. Otherwise, at the end of a window, ``G``
steps down by one when ``C' > AGC_HIGH`` and ``G > 0``, and up by one when
``C' < AGC_LOW`` and ``G < 63``. A higher code means more gain. The counters
keep running in manual mode, and the automatic steps continue from the
manual code when manual mode is cleared.

Implementation
--------------

Each band has one complex multiplier built from eight partial products (a
16-bit operand times the low 9 and the high 9 bits of an 18-bit operand). The
partial products are registered, then joined and summed with their rounding
constants in a second stage, so every multiply has two pipeline stages. The
notch recurrence is the tightest loop: the multiplier's two stages and the
output stage, which adds three words and saturates, fill the three clocks of
the period.

We ran a synthesis probe only (Yosys with ABC on the slow 1.08 V corner, then
OpenROAD ``repair_design`` for fanout, with no placement, sizing or timing
repair). It does not meet 98.208 MHz: the worst path has -3.1 ns of slack and
runs from the local slot flops through the operand select into the first
multiplier stage. About 5.8 ns of it are minimum-size cells driving 30 or
more loads, which sizing should shorten, and the adder of each partial
product was mapped as a ripple chain. No layout was run.

Verification
------------

The unit testbench (``dv/unit/dfe``) drives every band of the default and the
one-band build, either from its own stimulus or from the RF model. It checks
every ``smp_o``, ``agc_gain_o`` and ``slip_o`` value in every clock, and every
register response, against a reference model written from this note. Each
test runs with its own seed.

==========  ================================================================
test        contents
==========  ================================================================
``regs``    reset values, byte strobes, SLVERR cases, counter clears
``retime``  every strobe phase on every band, phase changes between runs,
            and each output compared with its port sample four periods
            earlier
``slips``   random missing samples and one or two extra strobes per
            period, counts compared with the injected slips
``dc``      offsets on both rails, estimate and residual mean
``blank``   random pulses from the testbench and from the RF model, hold
            across pulses, notches running, counts
``quant``   random scale changes including 0, 1 and 1023, every code reached
``agc``     closed loop with the RF model, stepping up and down, manual
            override and release
``notch``   CW tone at +3 dB J/N, suppression and frequency estimate
==========  ================================================================

The notch test places a tone at a random frequency between 0.5 and 12 MHz
from the band centre, lets the notches converge for 48,000 samples and then
compares the tone-to-noise ratio at the port and at ``smp_o`` over 65,536
samples. It passes when the ratio falls by at least 20 dB and the estimate of
the first notch, averaged over 16 reads, is within 30 kHz of the tone.

=====================================  ====================================
result (seeds 1 to 9, both bands)      value
=====================================  ====================================
tone removed                           30.4 to 32.4 dB
error of the frequency estimate        at most 10.8 kHz
``abs(z)`` of the first notch          0.997 to 0.999
DC estimate error (``dc``, seed 1)     at most 0.020 LSB
=====================================  ====================================

Each of six faults planted in a copy of the RTL (gradient sign, hold length,
strobe choice, AGC mark comparison, scale timing, zero alternation) made the
matching test fail.
