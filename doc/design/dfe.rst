Sample front end (svr_dfe)
--------------------------

Each band has its own chain, which handles one sample per period of three
clocks. Every stage owns one clock of the period and holds its result for
the other two. The two notches and the requantizer share one complex
multiplier per band: the first notch uses it in slot 0, the second in slot 1
and the requantizer in slot 2. Every recurrence closes within one period.

Pipeline
~~~~~~~~

Period ``n`` is the three clocks in which the sample counter is ``n``, and a
clock is written as period/slot.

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
n+3/2                 bus sample loaded
====================  =================================================

Each band decodes the slot one clock ahead into local flops, so the timebase
must be reset with the unit, start in slot 0 and advance one slot per clock.
An assertion checks this in simulation. The scale of the requantizer is
delayed inside the chain, so a register write applies to the same sample at
every stage.

Multiplier
~~~~~~~~~~

Each of the four real products of the complex multiplier is built in its
first stage as nine radix-4 Booth rows of the 18-bit operand, reduced by
carry-save adders to a sum word and a carry word, which are registered. The
second stage adds the four pairs of words with the rounding constants and
the bias, so every multiply has two pipeline stages and the operand
registers drive only a short tree. The notch recurrence is the tightest
loop: the multiplier's two stages and the output stage, which adds three
words and saturates, fill the three clocks of the period.

The requantizer's error is the low 13 bits of its sum with the top one
inverted, so it needs no subtraction. It is registered with the code in
slot 1 and enters the next sample's product as the multiplier's bias in
slot 2, one clock later, which closes its recurrence within the period.

The data operands are registered in the clock before the multiplier takes
them. The operand register of a notch is loaded in the notch's output clock
with the pole state that is being loaded, so the recurrence keeps its three
clocks and no select sits in front of the partial products. Pole and bias
are selected in the multiplier's own clock, because a register write taken
in slot 2 must apply to the sample that the first notch takes next.

The multiplier stays a unit of its own (``svr_dfe_mul``) and is not built
from the shared ``svr_mul``. Its second stage does more than a plain product:
it forms the complex sum of four products, adds the bias of the notch
rounding or the requantizer's carried error, and forms the pole term
``(P + 2^(13+K)) >> K`` with the pole shift of the notch. ``svr_mul`` returns
a bare product two clocks after its operands, so the complex sum and the
rounding would need a third clock, which the three-clock recurrence does not
have.

Notch adaptation
~~~~~~~~~~~~~~~~

The zeros adapt by sign-regressor LMS, with the output of the second notch
as the error of the first. We moved to this rule because sign-error LMS
(``G = sgn(y) conj(f[n-1])``) could not separate two equal tones. With the
zero between two tones, ``sgn(y)`` follows the stronger tone in the output,
which is the one farther from the zero, so the gradient pulls the zero back
toward the midpoint. In a bit-exact model of the chain (below), both zeros
of the two-tone scene in the "Settling" table stayed between the tones,
457 to 591 kHz from the nearer one on average over the last quarter of the
run (two seeds).

Sign-regressor LMS alone weights the error linearly, and the resonance of
the pole state makes ``sgn(f)`` follow the nearer tone, so each zero moves
to a tone. In the same model the first notch then sat 49 to 50 kHz off its
tone (two seeds), because the other tone is still in its own output and a single zero
settles where the two tones balance. Taking the first notch's error after
the second notch removes that bias. The second notch sees only the residue
of the first notch's tone, so it moves to the other one, and a second notch
that first falls on the same tone is pushed off it as the first notch takes
the tone out.

Both notches form their gradient in slot 1, from the cascade output that
the second notch loaded in slot 0, and update their zero in slot 2. The
first notch's operands for the next sample are loaded in that same slot 2
from the zero before the update, so its gradient lands two samples late and
the second notch's one sample late.

The zero is kept with 15 more fraction bits than the multiplier uses, so the
gradient is added without rounding. With the old rounding to the nearest
``2^-14``, a gradient under ``2^(m-1)`` was lost, and a 4-bit port never
gives a gradient large enough at ``m`` of 9 or more. With the new rule the
rounding also left the first notch of the two-tone scene 24 kHz off its
tone, because a small gradient fell into the dead band.

The figures of the "Settling" section come from an analysis of the
arithmetic: a bit-exact Python model of the band chain, from the port
sample through DC removal and both notches to the bus code, run on 16 seeds
of the +3 dB scene, 8 of the single 20 dB tone and 12 of the two tones. The
worst cases were 15,500, 11,500 and 29,750 samples to settle (at 20 kHz),
39.3 dB of tone power removed in ``w`` and 29.6 dB of tone-to-noise ratio
removed on the bus. The bounds in the section leave about a third in hand.
The model is not part of the repository.

Notch width
~~~~~~~~~~~

The pole sets the width of a notch. Its rejection is 3 dB down about
``2^-K x 5.2 MHz`` either side of the zero, which is 41 kHz at the reset
pole of 7 and 330 kHz at a pole of 4. The reset pole was 4 at first. In
``notch_cw`` the channel of band 1, with both notches inside the C/A main
lobe (at -420 and +770 kHz), then drifted more than 0.2 chip from the true
code phase after about 17 ms. A wide notch that is not symmetric about the
carrier bends the correlation peak, so the early and late powers of the
exact code differ and the code loop settles beside the peak. We ran
``notch_cw`` on the ``two`` build with ``+notch_pole`` and
``+notch_pair_gain``:

====  =========  =====  ===================  ==================  ==========
pole  band 1     seed   channel 0 C/N0       channel 1 P/E, P/L  result
      gain code         (dB-Hz, port at 48)
====  =========  =====  ===================  ==================  ==========
4     13         43     41.8                 1.45, 0.90          fail
6     11         43     43.7                 1.70, 2.07          fail
6     11         44     44.0                 1.83, 2.21          fail
7     11         43     43.4                 2.70, 2.72          pass
7     11         44     43.9                 3.42, 2.53          pass
7     11         45     44.9                 1.52, 3.16          fail
====  =========  =====  ===================  ==================  ==========

The narrowest pole that the field holds gave the best figures, so the reset
pole is 7. The runs of this table started the channels 600 samples after
the port was released, before the notches had settled (see "Channels under a
converging notch"). With the channels started at sample 48,000, band 1 kept
its code at every seed from 43 to 47. At the reset settings the
reference model's notch self-test (``svr_notch_selftest``, built by ``make
-C dv/top/model selftest``, eight seeds per scene) meets every bound of the
"Settling" section, with the latest settling at samples 12,784 (one tone at
+3 dB), 10,494 (one tone at 20 dB) and 26,834 (two tones). The Python
figures above were taken at the old pole of 4.

At gain code 11 the noise at the port of band 1 (0.178 LSB rms) lies under
the port's own rounding noise (0.289 LSB rms), which costs about 5.6 dB of
C/N0 that no later stage recovers. Raising the code brings the two tones
near full scale before the noise clears the rounding noise, and at a pole of
4 code 13 did not keep the code of band 1. At a pole of 7, with the late
start, code 14 kept the code and gained C/N0 (next section). The AGC level
rule is unchanged.

Channels under a converging notch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A channel that is started while the notches of its band converge takes the
tones into its first dumps. The noise arm's replica is a random chip
sequence, so it takes the tone's power at the average code sidelobe, which
the prompt of a given code may not. The lock unit's noise-arm filter then
holds that dump for about 64 dumps per factor e, and the C/N0 estimate
reads far too low until the filter forgets it.

This was the cause of the band 1 estimate of 1.9 to 10.7 dB-Hz in
``notch_cw``, whose channels then started 600 samples after the port was
released. At seed 43 the first dump of the band 1 channel (ending at sample
43,059, before the second notch had settled) had a noise-arm power of
4.1 x 10^8, against 2 x 10^5 to 1 x 10^6 in the dumps after it. The
estimate read 0 up to the 24th dump and 25.5 dB-Hz at the 28th, and its
mean from 10 ms on was 6.25 dB-Hz, while the second and fourth moments of
the prompt power of the same dumps put the channel at 42.2 dB-Hz.

The bus itself does not cost the estimate anything. We ran the band chain
of the reference model with an ideal correlator (exact code and carrier, a
noise arm with the specified PN) on the scene of band 1 for one seed. The
chain is not part of the repository. With the channel started at sample
48,000 the filtered estimate read 42.7 to 43.4 dB-Hz from the 10th dump. With
the channel started at sample 600 it read 19.6 to 29.7 dB-Hz over dumps 10
to 30, because the first two dumps had noise-arm powers several hundred
times those of the later ones. Over 40 dumps after the notches had settled, the estimate and
the prompt's own signal-to-noise ratio agreed within 0.2 dB at the reset
scale of 384 (41.0 and 41.0 dB-Hz) and at a scale of 1023 (41.3 and
41.5 dB-Hz), so the scale stays under host control. The notched signal is
0.34 LSB rms per rail at gain code 11, where the carried error leaves the bus
at 1.02 level^2 per rail, but only about a quarter of the white level lies
within 1 MHz of the carrier.

``notch_cw`` now starts its channels at sample 48,000, after the settling
bounds of every scene, and holds the mean lock estimate from 10 ms on to
within 6 dB of the C/N0 that the second and fourth moments of the prompt
power give. With ``+notch_start=0`` the channels start as before, and the
check fails on band 1 (seed 43). With the late start, ``notch_cw`` gave the
figures below on the ``two`` build. The worst code error is that of both
channels against the truth, and the C/N0 figures are means from 10 ms on.

====  =========  ================  ================  ====  ====  ===========
seed  band 1     channel 1 lock    channel 1 prompt  P/E   P/L   worst code
      gain code  C/N0 (dB-Hz)      moments (dB-Hz)               error (chip)
====  =========  ================  ================  ====  ====  ===========
43    11         41.09             41.77             2.71  2.73  0.062
44    11         41.00             42.53             3.16  2.78  0.052
45    11         42.54             44.79             2.85  2.80  0.036
46    11         40.39             41.04             3.00  2.64  0.082
47    11         39.45             39.00             2.99  2.99  0.033
43    14         44.19             44.79             3.47  3.13  0.062
44    14         42.43             42.90             2.92  2.50  0.082
45    14         42.13             41.48             3.46  2.46  0.067
46    14         43.56             42.81             3.28  2.83  0.045
47    14         45.35             43.32             3.11  2.78  0.052
====  =========  ================  ================  ====  ====  ===========

Code 14 (``+notch_pair_gain=14``) lets the tones take the top levels of the
port and raises the noise 3 dB toward the port's rounding noise. Against
code 11 on the same seeds, the lock estimate of band 1 read -0.4 to +5.9 dB
more (2.6 dB on average) and the prompt moments -3.3 to +4.3 dB more
(1.2 dB on average), and both codes kept the code of band 1 at every seed.
An AGC rule that holds the noise at such a level under CW needs a statistic
that the tones do not dominate, and none has been designed.

Timing
~~~~~~

We timed the unit at the slow corner (10.182 ns) with ``make -C syn synth
UNITS="dfe corr rsmp fft acq host lock"`` on ``7cce723``, and its RTL has
not changed since. ``plain`` is the mapped netlist, and ``repaired`` is the
same netlist after ``remove_buffers`` and ``repair_design`` without
placement. The cells are counted after the repair, without the SRAM macros.

================  ==============================
figure            value
================  ==============================
plain slack       +1.264 ns, no failing endpoint
repaired slack    +1.746 ns
cells             36,669 (guide 80,000)
cell area         468,023 um2
flops             2,679
SRAM macros       none
================  ==============================

The unit meets the clock plain and after repair and is well within its
guide. The worst plain path is the output stage of the notch recurrence,
from the multiplier's registered pole term of the first notch of band 0
(``pole_re``) through the three-word sum and the saturation into the operand
register (``mul_b_re_q``). The operands are registered because, with a
select in front of the multiplier, the one-hot slot flop of a band drove
several hundred pins through it. The zero update of a notch saturates by
testing the bits above its result instead of by a compare.

Ports
~~~~~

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

Verification
~~~~~~~~~~~~

``make -C dv/unit/dfe test`` drives every band of the default and the
one-band build, from its own stimulus or from the RF model, and checks every
bus sample, gain code and slip pulse in every clock, and every register
response, against a reference model written from the specification. Each
test runs with its own seed.

==============  ================================================================
test            contents
==============  ================================================================
``regs``        reset values, byte strobes, SLVERR cases, ignored writes to
                read-only registers, counter clears
``retime``      every strobe phase on every band, phase changes between runs,
                each output compared with its port sample four periods earlier
``slips``       random missing samples and one or two extra strobes per period,
                counts compared with the injected slips
``dc``          offsets on both rails, estimate and residual mean
``blank``       random pulses from the testbench and from the RF model, hold
                across pulses, notches running, counts
``quant``       random scale changes including 0, 1 and 1023, every code reached
``quant_mean``  odd port codes at 2.0 and 1.5 LSB rms, output mean within
                0.05 levels over 65,536 samples
``agc``         closed loop with the RF model, stepping up and down, power
                steps of +10 dB and back, manual override and release
``notch``       CW tone at +3 dB J/N, convergence, suppression and frequency
                estimate
``notch_two``   two equal tones 20 dB over the noise, one rising at 250 kHz/s,
                each notch settled on a tone of its own, suppression
==============  ================================================================

The notch test holds the gain at code 32, where the RF model gives 2 LSB rms
of noise, and places a tone at a random frequency between 0.5 and 12 MHz
from the band centre. It reads the first notch's zero every 250 samples for
48,000 samples to find when ``abs(z)`` reaches 0.9, and then compares the
tone-to-noise ratio at the port and on the bus over 65,536 samples. It
passes when ``abs(z)`` reached 0.9 within 20,000 samples, the ratio falls by
at least 20 dB and the estimate of the first notch, averaged over 16 reads,
is within 30 kHz of the tone.

The two-tone test is the two-tone scene of the "Settling" section, on the
RF model with the gain held at code 11. It reads both zeros every 250
samples for 113,500 samples and passes when each notch is settled by sample
40,000 on its own tone, as the section defines it, and the tone-to-noise
ratio of the fixed tone is at least 20 dB lower on the bus than at the port
over samples 48,000 to 113,535. On a copy of the RTL and reference model
with sign-error LMS, this test failed on both bands, with the zeros 452 to
574 kHz from the nearer tone at the last read and the fixed tone removed by 0.6 to 1.1 dB.

The notch figures below were run with seeds 1 to 6 on the two-band build.
The DC and AGC figures come from earlier runs with the seeds given and were
not repeated after the notch change.

==========================================  ==============================
result                                      value
==========================================  ==============================
``notch``: ``abs(z)`` reaches 0.9           15,373 to 15,624 samples
``notch``: tone removed                     37.8 to 41.3 dB
``notch``: error of the frequency estimate  at most 1.2 kHz
``notch``: ``abs(z)`` of the first notch    0.9993 to 0.9996
``notch_two``: settled by                   28,000 to 29,250 samples
``notch_two``: last read off its tone       at most 1.1 kHz
``notch_two``: fixed tone removed           32.0 to 34.5 dB
DC estimate error (``dc``, seed 1)          at most 0.020 LSB
AGC step of +10 dB and back, windows to     7 to 9 windows
within one code of the final code (seeds
1 to 3)
settled level (``agc``, seeds 1 to 3)       1.90 to 2.13 LSB rms per rail
==========================================  ==============================

In all twelve two-tone runs the first notch took the fixed tone at
-420 kHz and the second the rising one. A step ``m`` of 9 or more was run
only in the numeric model, where ``abs(z)`` reached 0.9 after 122,250
samples in the +3 dB scene at ``m`` = 9.

Each of six faults planted in a copy of the RTL (gradient sign, hold length,
strobe choice, AGC mark comparison, scale timing, zero alternation) made the
matching test fail. The gradient-sign fault was planted again in the
sign-regressor gradient (the sign of the ``e_re`` term of ``G_im``), and
``notch`` failed on the first register read of a zero.
