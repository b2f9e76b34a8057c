Sample front end
----------------

Each band of ``svr_dfe`` retimes its port samples onto the sample period,
removes DC, blanks pulses, runs two adaptive CW notches and requantizes to
the 3-bit odd levels used by the correlators and the search. It also counts
strong samples and steps the band's gain code.

Registers
~~~~~~~~~

Band ``b`` has its registers at ``0x02000 + 0x100 x b``. A field that is not
listed reads as zero. An unlisted offset answers SLVERR and changes nothing.
A band the build lacks (band blocks 2 to 15 included) reads as zero and
answers a write with SLVERR. A write to a read-only register answers OKAY
and is ignored. Byte strobes apply to the
read-write registers. A write of any value to a counter (``RC``) clears it.

==========  ==================  ====  ==========================================  ==============
offset      name                acc   fields                                      reset
==========  ==================  ====  ==========================================  ==============
``0x00``    ``DC_CTRL``         RW    [0] enable, [11:8] shift ``s``              on, ``s`` = 12
``0x04``    ``DC_EST``          RO    [15:0] I, [31:16] Q, signed, 2^-8 LSB       0
``0x08``    ``BLANK_CTRL``      RW    [0] enable, [31:16] hold ``L`` in samples   off, 0
``0x0C``    ``BLANK_THRESH``    RW    [9:0] threshold ``T``, 1/16 LSB             192
``0x10``    ``BLANK_COUNT``     RC    pulse-blanked samples, saturating           0
``0x14``    ``SLIP_COUNT``      RC    [15:0] missing, [31:16] dropped, each       0
                                      saturating
``0x20``    ``NOTCH0_CTRL``     RW    [0] enable, [11:8] step ``m``,              off, 6, 7
                                      [18:16] pole ``K``
``0x24``    ``NOTCH0_ZERO``     RO    [15:0] real, [31:16] imaginary, signed,     0
                                      2^-14
``0x28``    ``NOTCH1_CTRL``     RW    as ``NOTCH0_CTRL``, second notch            off, 6, 7
``0x2C``    ``NOTCH1_ZERO``     RO    as ``NOTCH0_ZERO``, second notch            0
``0x30``    ``QUANT_SCALE``     RW    [9:0] scale ``S``                           384
``0x40``    ``AGC_CTRL``        RW    [0] manual, [13:8] manual code,             off, 32, 3
                                      [19:16] level threshold ``V``
``0x44``    ``AGC_WINDOW``      RW    [23:0] window ``W`` in samples              4,096
``0x48``    ``AGC_LOW``         RW    [23:0] low mark                             512
``0x4C``    ``AGC_HIGH``        RW    [23:0] high mark                            768
``0x50``    ``AGC_STATUS``      RO    [5:0] gain code, [31:8] count of the last   32, 0
                                      window
==========  ==================  ====  ==========================================  ==============

The unit takes a register request only in slot 2 and answers in the next
clock. A write taken in period ``j`` applies to samples ``j`` and later at
every stage, and a write to a counter clears the counts of the samples
before ``j``. A read taken in period ``j`` returns:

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

Timing
~~~~~~

Sample ``n`` of a band is the one taken at its port during period ``n``. It
reaches the correlators and the search as bus sample ``n + 4``
(``DfeLatency``). Until then, after reset, the bus carries blanked zero
samples. The gain code decided by sample ``n`` is on ``agc_gain_o`` during
period ``n + 2``. The slip pulse of a period ``n`` with a slip is raised in
slot 0 of period ``n + 1``.

Arithmetic
~~~~~~~~~~

Every step is exact integer arithmetic. ``floor`` rounds toward minus
infinity and ``sat_w(v)`` limits ``v`` to the range of a ``w``-bit two's
complement word. The rails I and Q are handled alike, and a complex value is
written ``a = a_re + j a_im``. The settings of sample ``n`` are those in force
for it by the write rule above.

Retiming
^^^^^^^^

The first strobe of period ``n`` gives sample ``n``, ``x = (smp_i_i,
smp_q_i)`` of that clock. Every further strobe of the period is dropped and
counted in ``SLIP_COUNT[31:16]``. A period without a strobe gives an absent
sample, ``x = 0``, which is blanked. An absent sample after the first strobe
since reset is a missing sample and is counted in ``SLIP_COUNT[15:0]``. A
slip is a missing sample or at least one dropped strobe.

DC removal
^^^^^^^^^^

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
^^^^^^^^^^^^^^

The magnitude of a sample is ``M = max(|d_re|, |d_im|)``. A sample is over
the threshold when it is not absent and ``M > T``. With a hold counter
``H`` that is zero after reset:

* the sample is pulse-blanked when blanking is enabled and it is over the
  threshold or ``H > 0``;
* the next ``H`` is 0 when blanking is disabled, ``L`` when the sample is
  over, ``H - 1`` when ``H > 0``, and 0 otherwise.

A pulse is therefore blanked together with the ``L`` samples after its last
sample over the threshold. ``BLANK_COUNT`` counts pulse-blanked samples. The
notch input ``v`` is ``d`` for a sample that is not blanked and 0 for a
blanked one.

Notches
^^^^^^^

Each notch has a complex zero accumulator ``Z`` of 31 bits per part with 29
fraction bits, and an 18-bit complex pole state ``f`` in 1/16 LSB, both zero
after reset. The filter uses the zero ``z = floor(Z / 2^15)`` on each part,
a 16-bit value with 14 fraction bits. With ``K`` the pole setting, the
filter is ``(1 - z q^-1) / (1 - (1 - 2^-K) z q^-1)``, so the zero sits on the
tone and the pole just inside it sets the notch width. The first notch
filters ``v`` and the second filters the output of the first, blanked
samples included. For sample ``n`` with input ``u`` (12 bits):

* ``P = z[n] f[n-1]``, the exact complex product;
* ``p = floor((P + 2^13) / 2^14)`` and ``r = floor((P + 2^(13+K)) /
  2^(14+K))``, on each part;
* when the notch is enabled, ``y = sat_12(u - r)`` and ``f[n] = sat_18(u -
  r + p)``;
* when it is disabled, ``y = u`` and ``f[n] = 0``.

The zero adapts by sign-regressor LMS on an error ``e`` of sample ``n``.
The error of the second notch is its own output ``y``. The error of the
first notch is the output of the second notch, ``w``, so the first notch
does not chase a tone that the second one already removes. With the second
notch disabled, ``w`` is the output of the first notch. With ``sgn(a) = -1``
for a negative ``a`` and +1 otherwise, the regressor sign is ``s =
sgn(f_re[n-1]) + j sgn(f_im[n-1])`` and ``G = e conj(s)``, that is ``G_re =
s_re e_re + s_im e_im`` and ``G_im = s_re e_im - s_im e_re``:

* ``g[n] = 2^(15-m) G`` when the notch is enabled and sample ``n`` is not
  blanked, and ``g[n] = 0`` otherwise;
* ``Z[n+1] = sat_31(Z[n] + g[n-d])`` when the notch is enabled for sample
  ``n+1-d``, and 0 when it is disabled for that sample.

The delay ``d`` is 2 for the first notch and 1 for the second, because the
error of the first notch is ready one stage later. ``m`` and ``K`` are those
of sample ``n`` for ``g[n]``. The update is exact for every ``m`` from 0 to
15, so a small gradient is never rounded away. ``NOTCHx_ZERO`` returns
``z``, and the tone frequency estimate is ``arg(z) x 32.736 MHz / 2 pi``.

Requantization
^^^^^^^^^^^^^^

The output of the second notch, ``w``, is multiplied by the scale, and the
error ``r`` left by the last unblanked sample of the rail is added, ``v = w S
+ r``. Each rail gets the code

* ``c = floor(v / 2^13)`` when that lies in ``[-4, 3]``, and the new error
  is ``r = v - (2c + 1) 2^12``, which lies in ``[-2^12, 2^12)``;
* otherwise ``c`` is clipped to -4 or 3 and the new error is 0.

``r`` is 0 after reset, and a blanked sample leaves with both codes 0 and
``blank`` set and does not change it. The level is ``2c + 1``, so the step
is ``2^13 / S`` in 1/16 LSB.

Carrying the error makes the sum of the levels track the sum of ``w S /
2^12`` to within one step over any stretch without clipping, whatever
values the port delivers, and moves the requantization noise away from zero
frequency. A requantizer without it leaves a DC when the port holds few
levels. With every port code odd (a 3-bit converter on the 4-bit port),
Gaussian noise of 2 LSB rms and ``S = 384``, rounding each sample alone gave
a mean of -0.23 levels after DC removal, which the search capture showed as
a line on every whole row.

Gain control
^^^^^^^^^^^^

The level statistic works on the retimed 4-bit sample, before DC removal,
and takes blanked samples too, so the gain can come down while the blanker
is active on most samples. Sample ``n`` is high when it is not absent and
``max(|x_re|, |x_im|) > V`` (the magnitude of -8 is 8). Two counters, ``C``
and ``N``, are zero after reset. For sample ``n``:

* ``C' = C + 1`` when the sample is high, else ``C``, and ``N' = N + 1``;
* when ``N' >= W`` the window ends with count ``C'``, and ``C`` and ``N``
  restart at 0. A window of 0 behaves as 1;
* otherwise ``C = C'`` and ``N = N'``.

The gain code ``G`` is 32 after reset, and a higher code means more gain.
After sample ``n``, ``G`` is the manual code when manual mode is set.
Otherwise, at the end of a window, ``G`` steps down by one when ``C' >
AGC_HIGH`` and ``G > 0``, and up by one when ``C' < AGC_LOW`` and ``G <
63``. ``AGC_LOW`` must not exceed ``AGC_HIGH``. The counters keep running
in manual mode, and the automatic steps continue from the manual code when
manual mode is cleared.

Settling
^^^^^^^^

A notch starts from ``Z = 0`` when it is enabled. Sign-regressor LMS moves
``z`` by ``2^-m`` times the error, so the zero walks out toward the tone at
a rate set by the tone amplitude and slows down as the notch takes the tone
out. A tone of amplitude ``A`` in 1/16 LSB well above the noise brings
``abs(z)`` to 0.9 in about ``13,000 x 2^m / A`` samples, so every step of
``m`` doubles the time.

The scenes below hold at the reset settings (``m`` = 6, ``K`` = 7). In each,
the port sample is complex Gaussian noise of ``sigma`` LSB rms per rail plus
the tones, rounded to the nearest level and clipped to -8 and +7, with DC
removal at its reset settings, blanking off and a fixed gain code. The
notches are enabled with ``Z = 0`` at sample 0, and the scene runs for
113,536 samples. A notch is settled from the
first sample after which, up to the end of the scene, every ``z`` has
``abs(z) >= 0.9`` and an estimate within 20 kHz of the frequency of its tone.

===========================  ==========================================  =========  =======  ==========
scene                        tones at the port                           ``sigma``  notches  settled by
===========================  ==========================================  =========  =======  ==========
one tone at +3 dB J/N        4.0 LSB, 0.5 to 12 MHz either side          2.0 LSB    both     20,000
one tone at 20 dB J/N        4.48 LSB at +310 kHz                        0.317 LSB  first    16,000
two tones at 20 dB J/N each  2.52 LSB at +770 kHz rising by 250 kHz/s,   0.178 LSB  both     40,000
                             and 2.52 LSB at -420 kHz
===========================  ==========================================  =========  =======  ==========

Tone phases are free. The two 20 dB scenes are 20 dB J/N per tone on noise
of 2 LSB rms at gain code 32, with the gain held at code 16 and 11. With two
tones, each notch settles on a tone of its own. In the single-tone scene
with both notches, only the first notch is held to the bound, because the
second one has no tone left to settle on.

The power of a tone in a signal ``x`` is ``abs(mean(x[n] exp(-j phi[n])))^2``
over a window, with ``phi`` the phase of the tone, and its tone-to-noise
ratio is that power over the rest of ``mean(abs(x[n])^2)``. On the bus,
``x`` is the complex level ``2c + 1``. Over samples 48,000 to 113,535 of
every scene, the power of each tone in ``w`` is at least 30 dB below its
power in ``v``, and the tone-to-noise ratio of each tone is at least 20 dB
lower on the bus than at the port.

A channel must be started after the notches of its band have settled. A
dump taken while a notch converges carries the tone into the channel's noise
arm, whose power filter in the lock unit keeps it for many dumps, so the
C/N0 estimate reads low long after the tone has been removed.

In automatic mode the gain code moves by one per window until the count of a
window lies between the marks, and then holds. At the reset settings
(``V`` = 3, ``W`` = 4,096, marks 512 and 768), and for complex Gaussian
noise at a port that rounds to the nearest level, the marks are met at 1.89
to 2.12 LSB rms per rail, so the gain settles at 2.0 LSB rms within 0.5 dB
plus one code step of the front end. After a step of the input power that
needs ``k`` code steps, the code is within one step of its final value at
most ``k + 1`` windows after the step.
