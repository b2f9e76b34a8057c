Search engine (svr_acq)
=======================

svr_acq runs one search at a time over every code phase and a range of
Doppler rows. It captures samples through svr_rsmp, turns one code period
of replica chips from svr_code into a conjugate spectrum, transforms each
coherent block of the capture, and correlates by multiplying the rotated
block spectrum with the replica spectrum and running the inverse transform.
Powers of the blocks add up in a noncoherent buffer, and the largest value
of the sweep is the peak. A revisit then replays one block that starts on
the peak's code boundary and correlates it on five rows around the peak
row. Those rows give the Doppler estimate and the statistics of the
side-peak verdict. The search ends with a record on the search ring and,
when the verdict allows it, a fenced start of a tracking channel.

All arithmetic below is exact integer arithmetic. ``floor`` rounds toward
minus infinity, ``x >> k`` of a signed value is ``floor(x / 2^k)``, and
``bitrev_n`` reverses the lowest ``n`` bits. A numpy model that follows
this note and the transform of ``doc/unit_fft.rst`` reproduces every value
of the search surface and every word of the record and the start request.

Design
------

We keep the transform busy and never wait for a result inside a phase.
Frames of one size and direction follow each other without a gap, so a
sweep of ``R`` rows and ``ncoh`` blocks costs ``R x ncoh`` frame times plus
one pipeline drain. The only waits are the mode changes of svr_fft, where
it drains anyway, and the revisit, which needs the final peak.

A search runs through these phases:

#. Capture and replica. The capture request goes out first. While svr_rsmp
   captures, the replica chips are stored as 16-bit words in the signal
   RAM, the code length ``L`` is counted, and the replica frame is fed from
   there into svr_fft. Its conjugate spectrum lands in the replica RAM.
#. Signal blocks. After ``cap_done_i`` every block is played back and
   transformed, and its spectrum is stored in the signal RAM.
#. Sweep. The feed reads the rotated signal spectrum and the replica
   spectrum once per clock, multiplies them and feeds the inverse frames
   back to back. Powers go through a read-modify-write of the noncoherent
   buffer, and the last block of each row updates the running peak.
#. Revisit. With ``ncoh`` of 2 or more, the peak row is recomputed into the
   buffer for its statistics. The aligned block is then played from the
   peak's code phase and transformed, and five single-block rows around the
   peak row are correlated from it.
#. Doppler, verdict, handoff and record. Sequential square roots, a
   restoring divider and one shift-and-add multiplier form the estimate
   and the start words, and four record beats leave on the record port.

The noncoherent buffer is two one-port banks split by the lowest bit of the
output position. A value is read three clocks before its sum is written,
so in every clock one bank reads and the other writes, and rows with
several blocks also run back to back.

=======================  ==========================================================
file                     contents
=======================  ==========================================================
``svr_acq.sv``           top, the signal and replica RAMs, search flags
``svr_acq_regs.sv``      registers, legal-set check, search queue
``svr_acq_ctrl.sv``      search sequencer, capture and playback requests
``svr_acq_replica.sv``   replica chip intake, code length, side offset
``svr_acq_feed.sv``      replica frame and correlation rows from the RAMs
``svr_acq_input.sv``     transform input FIFO, playback intake, frame guard
``svr_acq_ncoh.sv``      spectrum stores, power, noncoherent buffer
``svr_acq_peak.sv``      sweep peak, row statistics, verdict
``svr_acq_interp.sv``    Doppler interpolation
``svr_acq_handoff.sv``   handoff words and the start handshake
``svr_acq_record.sv``    record beats
``svr_acq_mul.sv``       multiplier split over two pipeline stages
``svr_acq_shiftmul.sv``  shift-and-add multiplier of the handoff
``svr_acq_divide.sv``    sequential restoring divider
``svr_acq_pkg.sv``       types and constants of the unit
=======================  ==========================================================

========================  ========================  ==========================================
RAM (default build)       wrapper                   contents
========================  ========================  ==========================================
signal, 65,536 x 16       ``svr_ram_1p``            chip words, block spectra, aligned block
replica, 32,768 x 16      ``svr_ram_1p``            conjugate replica spectrum
noncoherent, 2 x 16,384   ``svr_ram_1p`` x 2        row sums, 24 bits
========================  ========================  ==========================================

Every RAM scales with ``Cfg.FftLog2Max``: the signal RAM has
``2^(FftLog2Max+1)`` words, the replica RAM ``2^FftLog2Max`` and each bank
``2^(FftLog2Max-1)``.

Ports
-----

=======================  ====  ================================  ===============================================
port                     dir   type                              meaning
=======================  ====  ================================  ===============================================
``clk``, ``rst_n``       in    1                                 clock and asynchronous reset, active low
``time_i``               in    ``time_t``                        sample counter, for the start sample
``reg_req_*``            both  ``reg_req_t``                     register requests, full 20-bit address
``reg_rsp_*``            both  ``reg_rsp_t``                     register responses
``cap_valid_o`` ...      out   ``cap_req_t``                     capture request to svr_rsmp
``cap_done_i``           in    1                                 pulse, the last sample is stored
``cap_i``                in    ``cap_rsp_t``                     T_cap and its fraction, with ``cap_done_i``
``play_valid_o`` ...     out   ``play_req_t``                    playback request, one block per request
``beat_valid_i`` ...     in    ``play_beat_t``                   played samples
``fft_valid_o`` ...      out   ``fft_in_t``                      transform input
``fft_valid_i``          in    ``fft_out_t``                     transform output, no backpressure
``rep_req_valid_o`` ...  out   ``rep_req_t``                     replica request, code slot and component
``rep_valid_i`` ...      in    ``rep_rsp_t``                     replica chips from chip 0
``start_valid_o`` ...    out   ``start_req_t``                   handoff start to svr_ctx
``start_rsp_valid_i``    in    ``start_rsp_t``                   its answer
``rec_valid_o`` ...      out   ``rec_beat_t``                    four record beats, word 0 in bits 31:0
``done_o``               out   1                                 pulse with the last record beat
``refused_o``            out   1                                 pulse for every refused submit
=======================  ====  ================================  ===============================================

Every struct is a type parameter with the ``svr_pkg`` type as its default,
and ``Cfg`` is the only value parameter. Requests stay valid and unchanged
until taken. No ready or valid of the unit is high during reset or in the
first clock after it, and a reset drops the search in progress, the queue
and the staged registers.

Registers
---------

The search block sits at ``0x03000``. Offsets are from there. The staging
registers hold the next search. A write of ``SUBMIT`` checks them against
the legal set and either copies them into the queue with the next tag or
answers SLVERR. Staged values may be changed at once for the next submit.
Writes to read-only registers and accesses outside the table answer SLVERR
and change nothing. Byte strobes apply to the read-write registers, and
bits not listed read as zero.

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
``0x040``   ``SUBMIT``        WO    none         any write submits the staged search
``0x044``   ``REFUSALS``      RO    0            [15:0] refused by the legal set, [31:16] refused by a full
                                                 queue, both saturating
``0x048``   ``STATUS``        RO    0            [2:0] queued searches, [8] a search runs, [23:16] tag of
                                                 the next accepted submit
``0x04C``   ``REASON``        RO    0            rules broken by the last refused submit, see below
``0x050``   ``RECORDS``       RO    0            [15:0] records produced, saturating
==========  ================  ====  ===========  ==========================================================

The reset values of ``SUB_RATE`` and ``SUB_AID`` are 1.023 Mchip/s at
32.736 Msps and 1/1540 chip per carrier cycle (L1 and E1). Modulation codes
are those of the channel registers. Tags count accepted submits from zero
after reset and wrap at 256.

Legal set
---------

With ``c = log2 coh_ms``, ``q = log2`` of the code period and ``j`` the rate,
the block has ``2^m`` samples with ``m = 13 + c + j`` and one code period has
``2^n`` samples with ``n = 13 + q + j``. A submit is refused when any rule
below fails. ``REASON`` gets one bit per failed rule, and bit 15 alone when
the search was legal but the queue held four.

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

Rule 6 keeps every block spectrum in the signal RAM. The capture count
(below) never exceeds the capture buffer under these rules. The searches of
each build are then:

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

So E1 (4 ms codes) can be searched only by the 32,768-point build, and the
8,192-point build searches 1 ms codes at 8.192 Msps.

Search arithmetic
-----------------

Sizes
~~~~~

``N = 2^m`` is the block, ``Nc = 2^n`` the row, ``k = 2^(m-n)`` the code
periods per block, ``P`` is 2 with half-bin rows and 1 without, and
``e = ceil(log2 ncoh)`` (0, 1, 2, 2, 3, 3, 3, 3 for ncoh 1 to 8). One bin is
``1 / coh_ms`` kHz. ``Qs(x)`` stores a 16-bit rail in 8 bits:
``clip(floor((x + 2^(s-1)) / 2^s), -127, 127)``, or ``clip(x, -127, 127)``
for ``s = 0``.

Capture
~~~~~~~

The capture request carries the band, the rate, the count
``max(ncoh N, N + Nc)`` and the ratio ``1074791425``, ``2149582850`` or
``4198404`` for rates 0, 1 and 2. At rate 2 the field holds only the
fraction above one, as svr_rsmp reads it. The extra ``Nc`` samples leave
room for the aligned block of the revisit.

Replica
~~~~~~~

The chips of the code slot and component stream from chip 0, and ``L`` is
the sum of the beats' counts. A code with ``L > Nc`` cannot be laid over one
row, so the search is abandoned after its capture with only the too-long
flag, the tag and T_cap in its record.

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
~~~~~~~~~~~~~

Block ``b`` of pass ``p`` is played from sample ``b N``, ``N`` samples, with
the offset increment ``p 2^(31-m)`` (half a bin). Pass 0 plays blocks 0 to
``ncoh - 1``, then pass 1 does the same with half-bin rows. Each forward
frame of ``m`` points uses the ``SUB_SIG`` mask, and bin ``i`` is stored as
``S(i) = (Qs(re), Qs(im))`` with ``s`` the store shift.

The reset mask shifts after the first ten stages and the store shift is 6.
For svr_rsmp's rails of 2^11 per level and noise of about 2.4 levels RMS
this gives a stored RMS of about 7 at 8,192 points and 14 at 32,768.

Rows
~~~~

Rows are taken for ``d = start, start + step, ...`` while ``d <= stop``, and
for each ``d`` pass 0 and then pass 1. Row ``(d, p)`` is at ``d + p / 2``
bins. For each block ``b`` the inverse frame of ``n`` points has the input

* ``i = (k q + d) mod N`` for ``q = 0 .. Nc-1``,
* ``re = Sr(i) Rr(q) - Si(i) Ri(q)``, ``im = Sr(i) Ri(q) + Si(i) Rr(q)``,

which stay within ``2 x 127^2``. It uses the ``SUB_INV`` mask. Output
position ``x`` holds lag ``bitrev_n(x)`` in samples. Its power is
``(re^2 + im^2) >> (7 + e)``, and the row value ``V`` at that lag is the sum
of the powers of the ``ncoh`` blocks. ``V`` stays below 2^24 by the choice
of ``e``. Frames go row by row and block by block within a row.

The reset inverse mask shifts after stages 7 to 14 only. Shifting the early
stages instead loses the weak rows next to the peak to rounding: with the
mask ``0x007F`` the five-row ratios of the unit tests were off by up to 40
percent, which moved the Doppler estimate by more than half a bin.

Peak
~~~~

The sweep peak is the first largest ``V`` in frame order, and within a row
in output position order. A later equal value does not replace it. The
peak gives the value ``Vp``, the lag ``tau``, the row ``dp`` and the pass
``pp``.

Revisit
~~~~~~~

With ``ncoh`` of 2 or more, row ``(dp, pp)`` is computed again, which gives
the same values as in the sweep, and its statistics are taken around
``tau``.

The aligned block is then played from sample ``tau``, ``N`` samples, with the
offset of pass ``pp``, transformed and stored like a signal block at word
``(P ncoh N) mod 2^(FftLog2Max+1)`` of the signal RAM. A block that starts
on a code boundary holds no secondary-code or E1 symbol edge, which a block
of the sweep may hold anywhere. Such an edge can cancel the true row and
lift its neighbours by ``(2/pi)^2``, and the aligned block undoes that.

The five rows ``r = 0 .. 4`` use the aligned spectrum with ``d = dp + r - 2``,
one block and the power ``(re^2 + im^2) >> 7``. ``a_r`` is the value at
lag 0.

The statistics of a row around its centre ``C`` use the offset
``o = (lag - C) mod Nc`` and the mirror ``(Nc - o) mod Nc``:

* peak ``Pk``, the value at ``o = 0``,
* runner-up ``U``, the largest value with ``o > Z`` and mirror ``> Z``,
* mean ``floor(sum / Nc)`` over all ``Nc`` lags,
* left and right, the values at ``o = Nc - S`` and ``o = S``.

With ``ncoh = 1`` the statistics come from the five-row row ``r*`` below,
with ``C = 0``. Otherwise they come from the recomputed row with ``C = tau``.

Doppler
~~~~~~~

``r*`` is the first ``r`` with the largest ``a_r``. The neighbour is
``r* + 1`` when ``r* = 0``, ``r* - 1`` when ``r* = 4``, and otherwise
``r* + 1`` if ``a(r*+1) >= a(r*-1)``, else ``r* - 1``. With
``A0 = isqrt(a(r*))`` and ``A1 = isqrt(a`` of the neighbour ``)``, both
floors of the square root,

* ``delta = floor(A1 2^12 / (A0 + A1))``, or 0 when both are zero,
* ``f = 2^12 dp + 2^11 pp + 2^12 (r* - 2) + delta`` for the upper neighbour,
  ``- delta`` for the lower one.

``f`` is the Doppler in units of 2^-12 bin. For a tone in an unwindowed
block the amplitude ratio of two adjacent bins is exactly ``delta / (1 -
delta)``, so the estimate has no bias beyond the 8-bit spectra.

Verdict
~~~~~~~

* The ratio passes when ``Pk`` is above zero and ``16 Pk >= ratio x U``.
* The peak is clean when ``256 max(left, right) < fraction x Pk``.
* The handoff is attempted when it is enabled, the ratio passes and the
  peak is clean or ``require clean`` is off.

On a BOC peak the values half a chip away are about a quarter of the peak,
so the reset fraction of one half calls the main peak clean and a side peak
not, because half a chip from a side peak lies the main peak.

Handoff
~~~~~~~

The words are formed with exact products of a 49-bit signed and a 32-bit
unsigned operand and kept to the widths shown:

* ``carr = floor((f x 33587232 + 2^(19+c)) / 2^(20+c))``, taken as a 32-bit
  signed value. The constant is ``round(2^40 / 32736)``, so ``carr`` is the
  Doppler in carrier-increment units at 32.736 Msps, rounded half up.
* ``rate = (SUB_RATE + floor(carr x SUB_AID / 2^32)) mod 2^32``, the code
  increment with code Doppler, chips per input sample in 2^-32.
* ``Ts = now + SUB_MARGIN``, with ``now`` the sample counter when the
  handoff begins.
* ``E = ((Ts - T_cap) mod 2^32) 2^16 - t_cap_frac``, 48 bits, the elapsed
  input samples at 2^-16.
* ``x = floor(E x rate / 2^16) + (Nc - tau) L 2^(32-n)``, 65 bits, the code
  phase at ``Ts`` in 2^-32 chip before the modulo.
* ``start_chip = floor(x / 2^32) mod L`` by a restoring remainder,
  ``start_frac = x mod 2^32``.
* ``carr_inc = (SUB_CARR + carr) mod 2^32``, ``code_inc = rate``.

The second term is ``-tau L / Nc`` modulo ``L``: stored sample 0 shows the
code ``tau`` samples before its boundary, and stored sample 0 shows input
time ``T_cap + t_cap_frac / 2^16``.

The start request carries the channel, the code slot, modulation, band and
SinBOC bit of the search, ``carr_inc``, ``code_inc``, the arm offsets,
``Ts``, ``start_chip``, ``start_frac`` and the loop words. An answer with
``accepted`` low is a late start: ``Ts`` becomes the answer's ``now`` plus
the margin, the phase is recomputed and the start is sent again. After
three retries the search gives up and its record says so. The handoff words
are formed and recorded also when no start is sent.

Record
------

The record has type 3 and 64 bytes. Word 1 bits 15:0 are left zero for the
record writer. The sequence counts the unit's records from zero after reset.

=====  =========  ================================================================
word   bits       field
=====  =========  ================================================================
0      [3:0]      3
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

Neighbours
----------

* svr_rsmp plays the samples of a request on consecutive clocks while
  ``beat_ready_o`` is high, turns them by ``exp(-j 2 pi phase)`` of an
  offset NCO that restarts with each request, and puts 2^11 per level on
  the rails. svr_acq keeps ``beat_ready_o`` high inside a frame except
  while its input FIFO is full at a mode change.
* A beat that is late inside a frame is replaced by a zero sample, the
  late beats are dropped up to the next frame, and the record flags the
  gap. The frame stays whole, so svr_fft never sees a broken frame.
* svr_code sends full 32-chip beats with ``last`` on the final, partial one.
* svr_ctx answers every start once.

Search time
-----------

From ``cap_done_i`` the sweep waits for one signal frame and its drain,
runs ``R x ncoh`` frames back to back and drains, then the revisit plays
and transforms the aligned block and runs ``5`` rows and a drain. With
``ncoh`` of 2 or more the ``ncoh`` recomputed frames and one more drain come
before the aligned block. For the E1 case (``N = Nc = 32,768``, latency
32,821 clocks, 81 rows, ncoh 1) that is

``2 x (32,768 + 32,821) + (81 + 5) x 32,768 + 2 x 32,821 = 3,014,868``

clocks or 30.70 ms, plus the playback requests, the arithmetic of the
handoff and the record, a few hundred clocks. The replica frame runs during
the capture. The measurement below runs from ``cap_done_i`` to the last
record beat taken by the record port. The record writer's AXI write and its
response come on top and are not in the unit bench.

Verification
------------

The testbench ``dv/unit/acq`` runs svr_acq with the real svr_fft and three
stand-ins: a capture memory filled from a file that plays as svr_rsmp does,
the replica port of svr_code and the start port of svr_ctx, which answers
late on request. ``check_acq.py`` writes the signals and the plan and checks
the run. Its model follows this note and uses the bit-exact transform of
the svr_fft check. For every modelled search it checks:

* every value of the sweep, the recomputed row and the five rows, bit for
  bit, and the lag order;
* the complex output of the peak row and its two neighbours against exact
  float transforms of the same samples, within the bound derived from the
  transform bounds of svr_fft and the rounding of the 8-bit stores;
* record words 0 to 15, the flags and the start requests, including the
  retry start samples;
* against the synthesized signal: the lag within 1.5 samples, the Doppler
  within 0.15 bin and the handoff code phase at ``Ts`` within 0.2 chip;
* that the sweep frames run back to back.

The unit set runs on the 8,192-point build:

* reset values, an unmapped address and a write to a read-only register;
* one refused submit at each rule of the legal set, and a full queue;
* BPSK(1), SinBOC(1,1) with ``require clean`` under record backpressure,
  ncoh of 2, half-bin rows, and CBOC(-);
* a start answered late twice, then accepted;
* a secondary-code flip inside the block, which moves the sweep peak off
  the true row;
* a 1,100-chip code, for the rounding of the side offset;
* a second path exactly on the edge of the exclusion zone;
* an empty capture, where every value ties, and a search that fails the
  ratio test;
* a code longer than the row, and a playback that pauses inside a frame;
* a reset in mid-search, a register access in the first clock after it,
  and a new search.

The default set runs one E1-like SinBOC(1,1) search at 32,768 points with a
4,092-chip code, 81 rows, a flip in the block and a capture of 12 clocks
per sample.

====================  ==========  ==================================================
build and set         clocks      result
====================  ==========  ==================================================
13, unit, seed 1      3,227,022   all checks pass, Doppler errors below 0.1 bin,
                                  handoff phases within 0.07 chip
15, default, seed 1   3,801,662   all checks pass, search time 3,015,163 clocks
                                  (30.70 ms), Doppler error 0.02 bin
====================  ==========  ==================================================

In the flip cases the sweep peak sat one row off the true Doppler, and the
aligned rows brought the estimate back within 0.06 bin of it. The measured
search time is 295 clocks above the formula of the previous section.

Ten faults were planted in copies of the RTL and run against the unit set,
and eight were caught. The zone edge, the side-offset rounding and the peak
tie rule were caught only after the second path, the 1,100-chip code and
the empty capture were added for them. Two survived:

* the write enable of the noncoherent buffer taken one stage early, which
  changes only a write that no later read uses, so it is equivalent;
* ``>`` in place of ``>=`` in the choice of the neighbour row, because equal
  neighbours do not occur in the synthesized signals. It has no test.

Build and run from ``dv/unit/acq``:

* ``make`` or ``make test`` lints and runs the unit set,
* ``make run ONLY=boc`` runs one search of the unit set,
* ``make default`` runs the E1 search at 32,768 points and prints its time.

Lint covers Verilator ``-Wall`` of the unit and of the testbench at 13, 14
and 15 points, slang and Yosys ``read_slang`` with ``check -assert``.

Known limits
------------

* The peak's code phase is a whole sample, up to 1/16 chip off at 8.192
  Msps on 1.023 Mchip/s codes.
* For codes shorter than the block (GPS C/A at 2 or 4 ms) the aligned block
  starts on a code epoch but may still hold a data bit edge.
* The signal and inverse masks are programmable because the best ones
  depend on the input level. A strong CW tone can saturate a frame, which
  the record flags.
* The next playback request goes out after the previous block has been
  taken, which costs a few clocks per block.
* The unit was not timed as a whole. Its multipliers were synthesized alone
  with Yosys and timed by OpenSTA at the slow corner (1.08 V, 125 C) and
  10.18 ns: the 16 x 16 squares had 3.6 ns of slack and the 25 x 9 verdict
  products 2.5 ns. A 49 x 33 product in two stages missed by 5.4 ns, so the
  handoff uses the shift-and-add multiplier, 32 clocks per product. A
  synthesis of the whole unit without placement was dominated by unbuffered
  fanout and did not decide its timing.
