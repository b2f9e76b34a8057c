Search front end (svr_rsmp)
===========================

The search front end turns one band of 3-bit samples at 32.736 Msps into
4-bit complex samples at fs_out = 8.192 x 2^j Msps (j = 0, 1, 2), stores them
in the capture buffer and plays any stored range back into the transform,
turned by a small offset frequency for the half-bin Doppler passes.

The capture side keeps the last 16 input samples of the chosen band in a
shift register. An output scheduler, driven by the reciprocal of the
requested ratio, decides in which input period each output falls and which
of 32 filter branches serves it. A 16-tap polyphase FIR computes the output
in a six-stage pipeline, and a packer writes four outputs per 32-bit word
into the buffer. The playback side reads the buffer one word per four
samples, rotates each sample by the offset NCO and delivers one sample per
clock through an eight-entry FIFO.

Design
------

Capture buffer
~~~~~~~~~~~~~~

The buffer holds 2 x N_max samples, where N_max = 2^FftLog2Max. It is one
``svr_ram_1p`` of ``N_max / 2`` words of 32 bits (16,384 words in the
default build). Stored sample ``a`` sits in word ``a / 4``, byte
``a mod 4`` (bits ``8(a mod 4) + 7`` down to ``8(a mod 4)``), with I in the
upper nibble and Q in the lower one, both two's complement. Every write
covers a whole word, so the unmasked 8192 x 32 macro can be used.

Capture and playback never overlap, so the buffer needs no arbiter:

* ``cap_ready_o`` is high only when no capture runs and no play request is
  held or issuing;
* ``play_ready_o`` is low while a capture runs and in a clock in which a
  capture is taken, so a capture wins a tie;
* a capture taken while the playback FIFO still drains is safe, because the
  last read was issued before it and its first write follows at least 20
  sample periods later.

Ports
-----

==================  ===  ================================  ==============================================
port                dir  type                              meaning
==================  ===  ================================  ==============================================
``clk``             in   1                                 98.208 MHz
``rst_n``           in   1                                 asynchronous reset, active low
``time_i``          in   ``time_t``                        sample index and slot of this clock
``smp_i``           in   ``Bands`` x ``smp_t``             sample ``time_i.sample`` of each band
``cap_valid_i``     in   1                                 capture request
``cap_ready_o``     out  1                                 request taken when both are high
``cap_i``           in   ``cap_req_t``                     band, rate, ratio, count
``cap_done_o``      out  1                                 one-clock pulse, the last sample is stored
``cap_o``           out  ``cap_rsp_t``                     T_cap, valid with ``cap_done_o``
``play_valid_i``    in   1                                 play request
``play_ready_o``    out  1                                 request taken when both are high
``play_i``          in   ``play_req_t``                    start, count, offset increment
``beat_valid_o``    out  1                                 played sample
``beat_ready_i``    in   1                                 sample taken when both are high
``beat_o``          out  ``play_beat_t``                   16-bit rails and ``last``
==================  ===  ================================  ==============================================

The struct types default to ``svr_cap_req_t``, ``svr_cap_rsp_t``,
``svr_play_req_t`` and ``svr_play_beat_t`` of ``svr_pkg``. A request must
stay valid and unchanged until it is taken. Every ready is low during reset
and in the first clock after it.

Capture
-------

Timing
~~~~~~

Let ``N`` be ``time_i.sample`` in the clock in which the capture request is
taken. The phase reset sample is ``n0 = N + 20``. The history is shifted in
the last clock (slot 2) of every period, so outputs that use ``x[n]`` as their
newest input are issued in slots 0 and 1 of period ``n + 1``. At most two
outputs fall into one period, because the step is never below half an input
sample. ``cap_done_o`` is high in the ninth clock after the clock that
issued the last output, when its word is already in the buffer. ``cap_o`` is
loaded when the request is taken and holds until the next one.

Input levels
~~~~~~~~~~~~

Input sample ``x[n]`` of the chosen band is the complex level
``(2i + 1) + j(2q + 1)`` of its codes, or zero when ``blank`` is set,
whatever the codes hold. When ``Bands`` is 1 the band field is ignored.

Output schedule
~~~~~~~~~~~~~~~

The ratio field holds fs_out / fs_in in units of 2^-32. At rates 2 and 3
the ratio is above one, so the field holds only its fraction and the
integer one is implied. Rate 3 is served as rate 2.

* ``rho = ratio + 2^32`` when the rate is 2 or 3, else ``rho = ratio``;
* ``rho' = max(rho, 2^30)``;
* ``s = floor(2^64 / rho')``, the step in input samples per output, in
  units of 2^-32. It is formed by a restoring division during the lead-in.

Output ``m`` (``m = 0, 1, ...``) is computed from

* ``u_m = 2^26 + m s``,
* ``i_m = n0 + floor(u_m / 2^32)``, the newest input sample it uses,
* ``p_m = floor(u_m / 2^27) mod 32``, its filter branch.

So output ``m`` is centred on input time ``n0 + m s / 2^32``, rounded to the
nearest 1/32 sample, and output 0 uses branch 0 at ``i_0 = n0``.

For the ratios of the search (``1074791425`` at rate 0, ``2149582850`` at
rate 1 and ``4198404`` at rate 2) the steps are exactly 4 minus 1/256, 2 minus
1/512 and 1 minus 1/1024 input samples.

Filter
~~~~~~

Each rate ``r`` has a prototype ``h_r[l]`` of 512 integer taps,
``l = 0 .. 511``, symmetric about ``l = 256`` (``h_r[l] = h_r[512 - l]`` for
``l > 256``, and ``h_r[0] = 0``). Branch ``p`` has the taps

``c_r[p][k] = h_r[32k + p]`` for ``k = 0 .. 15``,

and the output before rounding is, for I and Q separately,

``y_m = sum over k of c_r[p_m][k] x[i_m - k]``.

Branch ``32 - p`` is branch ``p`` reversed, so the RTL stores branches 0 to
16 only and reverses the history for the others. The stored value is

``v_m = clamp(floor((y_m + 512) / 1024), -7, +7)``.

The code -8 is never written, so a full-scale capture carries no DC offset
from clipping.

The taps are a windowed sinc at 32 x fs_in with a Kaiser window of beta
4.0, a -6 dB cutoff at 0.45 fs_out and a gain per branch of about
``2^10 g_r``. The gains ``g = 2, sqrt(2), 1`` for rates 0, 1, 2 keep the
standard deviation of white input noise about the same at every rate. The
script ``scripts/gen_rsmp_taps.py`` writes the table module
``svr_rsmp_taps.sv`` and fails with ``--check`` when the module or the table
below differs from it. From the integer taps, numpy gives:

====  ======================  ===============================================
rate  passband droop          worst alias that folds into the passband
====  ======================  ===============================================
0     0.91 dB at +-2.0 MHz    -38.2 dB
1     0.05 dB at +-4.0 MHz    -49.5 dB
2     0.06 dB at +-10.23 MHz  none, fs_out is above fs_in
====  ======================  ===============================================

The table lists ``h_r[0]`` to ``h_r[256]``, twelve to a line.

::

   rate 0, l = 0 to 256
        0    -4    -5    -5    -5    -6    -6    -6    -7    -7    -7    -8
       -8    -9    -9    -9   -10   -10   -11   -11   -12   -12   -12   -13
      -13   -14   -14   -15   -15   -16   -16   -17   -17   -18   -18   -19
      -19   -20   -20   -21   -21   -22   -22   -23   -23   -24   -24   -25
      -25   -26   -26   -27   -27   -28   -28   -28   -29   -29   -30   -30
      -30   -31   -31   -31   -31   -32   -32   -32   -32   -32   -32   -33
      -33   -33   -33   -33   -33   -33   -32   -32   -32   -32   -32   -31
      -31   -31   -30   -30   -29   -29   -28   -28   -27   -26   -25   -25
      -24   -23   -22   -21   -20   -19   -18   -17   -15   -14   -13   -11
      -10    -8    -7    -5    -3    -2     0     2     4     6     8    10
       12    14    17    19    21    24    26    29    31    34    37    40
       42    45    48    51    54    57    61    64    67    71    74    77
       81    84    88    92    95    99   103   107   111   114   118   122
      126   131   135   139   143   147   151   156   160   164   169   173
      178   182   187   191   196   200   205   209   214   218   223   227
      232   237   241   246   250   255   259   264   269   273   278   282
      287   291   295   300   304   309   313   317   322   326   330   334
      338   342   346   350   354   358   362   366   370   373   377   380
      384   387   391   394   397   400   403   406   409   412   415   418
      420   423   425   428   430   432   434   437   438   440   442   444
      445   447   448   450   451   452   453   454   455   455   456   457
      457   457   458   458   458

   rate 1, l = 0 to 256
        0    -5    -5    -6    -6    -6    -6    -6    -7    -7    -7    -7
       -7    -7    -8    -8    -8    -8    -8    -8    -8    -8    -8    -8
       -8    -8    -7    -7    -7    -7    -7    -6    -6    -5    -5    -5
       -4    -4    -3    -3    -2    -1    -1     0     1     2     2     3
        4     5     6     7     8     9    10    11    12    13    14    15
       16    17    18    19    20    21    22    23    24    25    26    27
       28    29    29    30    31    32    32    33    33    34    34    35
       35    35    35    35    35    35    35    34    34    33    33    32
       31    30    29    28    27    26    24    23    21    20    18    16
       14    12     9     7     5     2     0    -3    -6    -8   -11   -14
      -17   -20   -23   -26   -30   -33   -36   -39   -42   -46   -49   -52
      -56   -59   -62   -65   -68   -71   -74   -77   -80   -83   -85   -88
      -90   -93   -95   -97   -99  -101  -102  -103  -105  -106  -106  -107
     -107  -108  -107  -107  -107  -106  -105  -103  -102  -100   -98   -95
      -92   -89   -86   -82   -79   -74   -70   -65   -60   -54   -49   -42
      -36   -29   -22   -15    -8     0     8    17    26    35    44    53
       63    73    83    94   105   115   126   138   149   161   173   184
      196   209   221   233   246   258   271   283   296   308   321   333
      346   358   370   383   395   407   419   431   442   454   465   476
      487   497   507   517   527   537   546   555   563   571   579   587
      594   600   607   613   618   623   628   632   636   640   643   645
      647   649   650   651   651

   rate 2, l = 0 to 256
        0    -2    -2    -1    -1    -1    -1     0     0     1     1     2
        2     3     3     4     4     5     5     6     6     6     7     7
        7     8     8     8     8     8     8     8     7     7     7     6
        6     5     4     4     3     2     1     0    -1    -2    -3    -4
       -6    -7    -8    -9   -10   -11   -12   -13   -14   -15   -15   -16
      -16   -17   -17   -17   -17   -17   -16   -16   -15   -14   -13   -12
      -11   -10    -8    -6    -5    -3    -1     1     3     5     8    10
       12    14    16    18    20    22    24    26    27    28    29    30
       31    31    32    32    31    31    30    29    27    25    24    21
       19    16    13    10     7     3     0    -4    -8   -12   -16   -19
      -23   -27   -31   -34   -38   -41   -44   -46   -49   -51   -53   -54
      -55   -55   -55   -55   -54   -53   -51   -49   -46   -43   -39   -35
      -30   -26   -20   -15    -9    -3     4    10    17    23    30    37
       43    50    56    62    68    73    78    82    86    90    92    94
       96    96    96    95    93    91    87    83    78    72    65    58
       50    41    31    21    11     0   -12   -24   -36   -48   -61   -73
      -85   -97  -109  -120  -131  -141  -150  -158  -166  -173  -178  -182
     -185  -187  -187  -185  -182  -177  -171  -163  -153  -142  -128  -113
      -96   -78   -57   -35   -12    13    40    68    97   127   159   191
      225   259   293   328   364   399   434   470   505   539   573   606
      638   669   699   727   754   779   803   824   844   861   877   890
      901   909   915   919   920

Capture time
~~~~~~~~~~~~

Output 0 is centred on input time ``n0``, and the filter delays the signal
by its group delay of 8 input samples (half the span of the 16 taps). Stored
sample 0 therefore shows the signal of input time

``T_cap = n0 - 8 = N + 12``,

and stored sample ``m`` shows input time ``T_cap + m s / 2^32``. The
fraction ``t_cap_frac`` is always zero, because the schedule starts on
branch 0 and the group delay is a whole number of samples. A channel
handed over from the search computes its code phase at sample ``T_s`` from
``T_s - T_cap``.

Counts
~~~~~~

A count above 2 x N_max is cut to 2 x N_max. Outputs ``m = 0 .. count - 1``
are stored at samples 0 to ``count - 1``. The bytes of the last word above
the last sample are written as zero. A count of zero stores nothing and
still pulses ``cap_done_o``.

Playback
--------

Arithmetic
~~~~~~~~~~

Played sample ``k`` (``k = 0 .. count - 1``) of a request is stored sample
``a_k = (start + k) mod 2 N_max`` with the values ``I`` and ``Q``. The
offset NCO is reset at ``k = 0`` of every request:

* ``phi_k = k x offset_inc mod 2^32``;
* ``e_k = floor(phi_k / 2^26 + 1/2) mod 64``, so the turn is rounded to the
  nearest 1/64 cycle;
* ``C`` and ``S`` are the cosine and sine of ``2 pi e_k / 64`` at a scale of
  2^11, taken from the quarter table ``Q[i] = round(2048 cos(2 pi i / 64))``:

====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====
i     0     1     2     3     4     5     6     7     8     9     10    11    12    13    14    15    16
Q[i]  2048  2038  2009  1960  1892  1806  1703  1583  1448  1299  1138  965   784   595   400   201   0
====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====

With ``e = 16 q + i`` (``i = 0 .. 15``):

=====  ============  ============
q      C             S
=====  ============  ============
0      ``Q[i]``      ``Q[16-i]``
1      ``-Q[16-i]``  ``Q[i]``
2      ``-Q[i]``     ``-Q[16-i]``
3      ``Q[16-i]``   ``-Q[i]``
=====  ============  ============

The sample is turned by ``exp(-j 2 pi e_k / 64)``, so a signal at
``+offset`` lands at zero frequency:

* ``re = I C + Q S``,
* ``im = Q C - I S``,

both exact in 16-bit two's complement. With a zero increment a stored value
``v`` becomes ``v x 2^11`` on the rail, so the 4-bit value sits in bits 14
to 11 under a sign bit that leaves room for the rotation. ``last`` is set on
``k = count - 1``. The half-bin pass of an ``N``-point block uses
``offset_inc = 2^32 / (2N)``.

Flow
~~~~

One request issues while a second one waits in a holding register, so
``play_ready_o`` is high while the holding register is empty. The waiting
request starts in the clock after the last sample of the running one has
issued, and a request taken in that clock starts at once, so requests
offered before the running one ends join without a gap. A request with a
count of zero plays nothing and has no ``last``.

Issue holds back while the FIFO and the four pipeline stages between the
read and the FIFO together hold eight samples. After a stall the FIFO must
cover the clocks from a freed entry to the arrival of the sample issued into
it, which needs six entries, so eight leave a margin. While ``beat_ready_i``
stays high the samples of a request, and of the requests that joined it,
leave on consecutive clocks. On an idle unit the first sample is valid in
the sixth clock after its request is taken.

Verification
------------

The unit testbench in ``dv/unit/rsmp`` drives ``svr_rsmp`` from a command
file and logs every stored word and every played sample. The script
``rsmp_check.py`` writes the input samples and the commands, and checks the
log against a numpy model written from these notes. The model reads the tap
table and the quarter table from this file, so the notes and the model
cannot drift apart. ``make -C dv/unit/rsmp test`` runs the generator check,
lint (Verilator ``-Wall`` on the default and small builds, slang and Yosys)
and the three runs below, in about half a minute.

Each band carries a BPSK code at a known fractional delay (4.3 or 5.9 input
samples per chip, Gaussian edges of one input sample, amplitude 4) on a small
carrier, a tone of amplitude 1 and white noise of 1 per rail, quantized to
the odd levels. Every 19,000 samples a burst of 40 samples is blanked with
random codes under the flag. The checks are:

* every written word, including the zero bytes of a last partial word, is
  bit-exact;
* ``t_cap`` equals ``N + 12`` and ``t_cap_frac`` is zero;
* the code delay found by cross-correlating the stored samples with the
  known code, placed by ``T_cap`` and the step, is within 1/16 input sample
  of zero, for captures of 4,000 samples or more;
* every played sample, with its ``last`` flag, is bit-exact;
* between the first and the last sample of a group of requests offered
  back to back there is no clock with ``beat_ready_i`` high and no sample;
* with ``beat_ready_i`` always high the first sample follows its request
  by six clocks;
* ``cap_done_o`` is a single pulse, ``cap_ready_o`` is never high while a
  play request is held or issuing, and no ready is high in the first clock
  after reset.

=========  =====  =======  ==================================================
run        bands  N_max    contents
=========  =====  =======  ==================================================
``main``   2      8,192    rates 0, 1, 2 and 3, a full buffer, a count above
                           the buffer, a count of zero, partial last words,
                           back-to-back, wrapping, single-sample and empty
                           requests, half-bin and large offsets, ready at 30
                           to 100 %, a capture offered during playback
``small``  1      8,192    the one-band build, band field ignored
``full``   2      32,768   65,536-sample captures at rates 0 and 2, four
                           back-to-back quarter-buffer plays, a half-bin pass
                           and a wrapping pass with stalls
=========  =====  =======  ==================================================

With seed 1 every run passes. The code delays found, against the limit of
0.0625 input sample, were:

=======  =====  ====  ======  =============
run      band   rate  count   delay
=======  =====  ====  ======  =============
main     1      0     16,384  -0.0002
main     0      1     12,001  +0.0089
main     1      2     16,383  +0.0041
main     1      1     16,384  -0.0017
small    0      1     16,384  +0.0011
full     0      0     65,536  +0.0033
full     1      2     65,536  -0.0007
=======  =====  ====  ======  =============

Seeds 2 and 3 were also run and pass. The measurement was checked on copies
of the RTL with planted faults: T_cap with the wrong sign of the group delay
reads -16.00 samples, and a FIFO of five entries gives bubbles while six do
not. The unit has not been through synthesis for SG13G2 or timing.
