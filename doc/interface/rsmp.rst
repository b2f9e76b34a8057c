Search capture and playback
---------------------------

``svr_rsmp`` turns one band of bus samples at 32.736 Msps into 4-bit complex
samples at fs_out = 8.192 x 2^j Msps (j = 0, 1, 2), stores them in the
capture buffer (2 x N_max samples, N_max = 2^FftLog2Max), and plays any
stored range back into the transform, turned by an offset frequency for the
half-bin passes. Its requests come from the search engine. Capture and
playback never overlap: a capture is taken only while no playback request is
held or issuing, and a capture offered in the same clock as a playback
request wins.

Capture
~~~~~~~

Timing
^^^^^^

Let ``N`` be the bus sample index in the clock in which the capture request
is taken. The phase reset sample is ``n0 = N + 20``. At most two outputs
fall into one sample period, because the step is never below half an input
sample. The capture is done nine clocks after the clock that issued the last
output, when its word is already in the buffer. ``T_cap`` is given from the
clock the request is taken until the next request is taken.

Input levels
^^^^^^^^^^^^

Input sample ``x[n]`` of the chosen band is the complex level ``(2i + 1) +
j(2q + 1)`` of its codes, or zero when ``blank`` is set, whatever the codes
hold. A one-band build ignores the band field.

Output schedule
^^^^^^^^^^^^^^^

The ratio field holds fs_out / fs_in in units of 2^-32. At rates 2 and 3 the
ratio is above one, so the field holds only its fraction and the integer one
is implied. Rate 3 is served as rate 2.

* ``rho = ratio + 2^32`` when the rate is 2 or 3, else ``rho = ratio``;
* ``rho' = max(rho, 2^30)``;
* ``s = floor(2^64 / rho')``, the step in input samples per output, in units
  of 2^-32.

Output ``m`` (``m = 0, 1, ...``) is computed from

* ``u_m = 2^26 + m s``,
* ``i_m = n0 + floor(u_m / 2^32)``, the newest input sample it uses,
* ``p_m = floor(u_m / 2^27) mod 32``, its filter branch.

Output ``m`` is therefore centred on input time ``n0 + m s / 2^32``, rounded
to the nearest 1/32 sample, and output 0 uses branch 0 at ``i_0 = n0``. For
the ratios of the search (``1074791425`` at rate 0, ``2149582850`` at rate 1
and ``4198404`` at rate 2) the steps are exactly 4 minus 1/256, 2 minus 1/512
and 1 minus 1/1024 input samples.

Filter
^^^^^^

Each rate ``r`` has a prototype ``h_r[l]`` of 512 integer taps, ``l = 0 ..
511``, symmetric about ``l = 256`` (``h_r[l] = h_r[512 - l]`` for ``l > 256``,
and ``h_r[0] = 0``). Branch ``p`` has the taps ``c_r[p][k] = h_r[32k + p]``
for ``k = 0 .. 15``, and the output before rounding is, for I and Q
separately,

``y_m = sum over k of c_r[p_m][k] x[i_m - k]``.

The stored value is ``v_m = clamp(floor((y_m + 512) / 1024), -7, +7)``. The
code -8 is never written, so a full-scale capture carries no DC offset from
clipping.

The taps are a windowed sinc at 32 x fs_in with a Kaiser window of beta 4.0,
a -6 dB cutoff at 0.45 fs_out and a gain per branch of about ``2^10 g_r``.
The gains ``g = 2, sqrt(2), 1`` for rates 0, 1 and 2 keep the standard
deviation of white input noise about the same at every rate. The script
``scripts/gen_rsmp_taps.py`` writes the table module ``svr_rsmp_taps.sv`` and
its ``--check`` option fails when the module or the table below differs from
it. From the integer taps, numpy gives:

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
^^^^^^^^^^^^

Output 0 is centred on input time ``n0``, and the filter delays the signal by
its group delay of 8 input samples (half the span of the 16 taps). Stored
sample 0 therefore shows the signal of input time

``T_cap = n0 - 8 = N + 12``,

and stored sample ``m`` shows input time ``T_cap + m s / 2^32``. The fraction
``t_cap_frac`` is always zero, because the schedule starts on branch 0 and
the group delay is a whole number of samples.

Counts
^^^^^^

A count above 2 x N_max is cut to 2 x N_max. Outputs ``m = 0 .. count - 1``
are stored at samples 0 to ``count - 1``. The bytes of the last word above
the last sample are written as zero. A count of zero stores nothing and still
completes. Stored sample ``a`` sits in word ``a / 4``, byte ``a mod 4``, with
I in the upper nibble and Q in the lower one, both two's complement.

Playback
~~~~~~~~

Arithmetic
^^^^^^^^^^

Played sample ``k`` (``k = 0 .. count - 1``) of a request is stored sample
``a_k = (start + k) mod 2 N_max`` with the values ``I`` and ``Q``. The offset
NCO is reset at ``k = 0`` of every request:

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

The sample is turned by ``exp(-j 2 pi e_k / 64)``, so a signal at ``+offset``
lands at zero frequency:

* ``re = I C + Q S``,
* ``im = Q C - I S``,

both exact in 16-bit two's complement. With a zero increment a stored value
``v`` becomes ``v x 2^11`` on the rail, so the 4-bit value sits in bits 14 to
11 under a sign bit that leaves room for the rotation. ``last`` is set on
``k = count - 1``. The half-bin pass of an ``N``-point block uses
``offset_inc = 2^32 / (2N)``.

Flow
^^^^

One request issues while a second one waits in a holding register. The
waiting request starts in the clock after the last sample of the running one
has issued, and a request taken in that clock starts at once, so requests
offered before the running one ends join without a gap. While the consumer
stays ready, the samples of a request, and of the requests that joined it,
leave on consecutive clocks. On an idle unit the first sample is valid in
the sixth clock after its request is taken. A request with a count of zero
plays nothing and has no ``last``.
