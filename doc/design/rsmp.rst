Search capture and playback (svr_rsmp)
--------------------------------------

The capture side keeps the last 16 input samples of the chosen band in a
shift register, shifted in the last clock (slot 2) of every period. An output
scheduler, driven by the reciprocal of the requested ratio, decides in which
input period each output falls and which of 32 filter branches serves it.
The reciprocal is formed by a restoring division during the 20-sample
lead-in. A 16-tap polyphase FIR computes the output in a six-stage pipeline,
and a packer writes four outputs per 32-bit word into the capture buffer.
Outputs that use ``x[n]`` as their newest input are issued in slots 0 and 1
of period ``n + 1``. Branch ``32 - p`` is branch ``p`` reversed, so the tap
table stores branches 0 to 16 only and the history is reversed for the
others.

The capture buffer is one ``svr_ram_1p`` of ``N_max / 2`` words of 32 bits
(16,384 words in the default build). Every write covers a whole word, so the
unmasked 8192 x 32 macro can be used. Capture and playback never overlap, so
the buffer needs no arbiter. A capture taken while the playback FIFO still
drains is safe, because the last read was issued before it and its first
write follows at least 20 sample periods later.

The playback side reads the buffer one word per four samples, rotates each
sample by the offset NCO and delivers one sample per clock through an
eight-entry FIFO. Issue holds back while the FIFO and the four pipeline
stages between the read and the FIFO together hold eight samples. After a
stall the FIFO must cover the clocks from a freed entry to the arrival of the
sample issued into it, which needs six entries, so eight leave a margin.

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
plain slack       +0.216 ns, no failing endpoint
repaired slack    -0.631 ns
cells             20,749 (guide 25,000)
cell area         300,755 um2
flops             2,385
SRAM macros       2
================  ==============================

The worst plain path runs from a capture buffer macro into the playback's
word register (``word_q2``). The word is registered before the lane select,
because the read through the row mux of the RAM wrapper, the hold mux, the
lane select and an enable mux did not fit in the clock.

The unit is within its guide and misses the clock by 0.631 ns after repair.
The repaired figure is only an estimate, because ``repair_design`` without
placement leaves nets of 150 to 600 loads unbuffered. The repair of the
layout flow after placement (``make pnr``) gives the real figure.

Ports
~~~~~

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

Verification
~~~~~~~~~~~~

``make -C dv/unit/rsmp test`` checks the tap table against its generator,
lints the default and small builds (Verilator ``-Wall``, slang and Yosys)
and runs the three runs below, in about half a minute. The testbench drives
``svr_rsmp`` from a command file and logs every stored word and every played
sample. ``rsmp_check.py`` writes the input samples and the commands, and
checks the log against a numpy model written from the specification, which
reads the tap table and the quarter table from the specification text.

Each band carries a BPSK code at a known fractional delay (4.3 or 5.9 input
samples per chip, Gaussian edges of one input sample, amplitude 4) on a small
carrier, a tone of amplitude 1 and white noise of 1 per rail, quantized to
the odd levels. Every 19,000 samples a burst of 40 samples is blanked with
random codes under the flag. The checks are:

* every written word, including the zero bytes of a last partial word, is
  bit-exact;
* ``t_cap`` equals ``N + 12`` and ``t_cap_frac`` is zero;
* the code delay found by cross-correlating the stored samples with the known
  code, placed by ``T_cap`` and the step, is within 1/16 input sample of zero,
  for captures of 4,000 samples or more;
* every played sample, with its ``last`` flag, is bit-exact;
* between the first and the last sample of a group of requests offered back
  to back there is no clock with the consumer ready and no sample;
* with the consumer always ready the first sample follows its request by six
  clocks;
* the capture completion is a single pulse, no capture is taken while a play
  request is held or issuing, and no ready is high in the first clock after
  reset.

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

With seed 1 every run passes, and seeds 2 and 3 also pass. The code delays
found, against the limit of 0.0625 input sample, were:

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

The measurement was checked on copies of the RTL with planted faults: T_cap
with the wrong sign of the group delay reads -16.00 samples, and a FIFO of
five entries gives bubbles while six do not.
