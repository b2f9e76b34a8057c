Search transform (svr_fft)
--------------------------

The pipeline has one radix-2 butterfly stage per bit of the largest size,
paired into radix-2\ :sup:`2` stages from the output end, with a twiddle
rotator behind the second butterfly of each pair from span 4 up. A shorter
frame enters further down and the stages above it idle. With the pairing
fixed by span, every size uses the same stages and tables.

Stages from ``b = 1`` up keep the classic feedback loop. A delay line of
``2^b - 2`` samples and the two pipeline registers of the butterfly together
hold one span. The ``b = 0`` stage cannot fit two registers into a
one-sample loop, so it holds the first sample of each pair and the pending
difference in registers of its own. Every butterfly has two pipeline stages.
The complex multiply of a rotator (``svr_fft_cmul``) takes its four products
from the shared two-stage ``svr_mul``, fed by registered samples and
twiddles, and adds the pair, the rounding constant and the clip in a third
stage. The twiddle is registered with both signs, so that each twiddle
register feeds one product only. The real part then adds the sample's
imaginary part times the negated imaginary twiddle, and the imaginary part
subtracts it times the negated real twiddle. The fine table point is
registered the same way before it is combined with the coarse one, which
gives the twiddle counter of a fine rotator a lead of seven clocks instead
of six. The lead is internal to the rotator and does not change the
latency.

===============  ============================================  ============================
stage span       delay line                                    rotator behind it
===============  ============================================  ============================
``8 <= b``       ``svr_ram_1p``, ``2^(b-1)`` words x 64 bits   coarse and fine table, even b
``2 <= b <= 7``  flops, ``2^b - 2`` samples                    coarse table, even b
``b = 1``        none, the two pipeline registers              none
``b = 0``        pair registers                                none
===============  ============================================  ============================

A RAM delay line of ``2^b - 2`` samples uses ``2^(b-1) - 1`` of its words. For
``FftLog2Max = 15`` the RAMs hold 16,384 words of 64 bits and the flop delay
lines 240 samples. The RAM delay lines read on even clocks and write on odd
clocks. Each 64-bit word holds the two samples of one pair and is read back
one lap later, so the one-port RAM keeps up with one sample per clock. The
macro output goes into a register on every clock with no enable in front,
and a second register keeps the late sample for its clock. The delay lines
count clocks, not samples, which is why a frame may not stall.

The input takes a first sample of another mode at once and holds it in a
register while the pipeline drains. ``in_ready_o`` is then low until the
mode has switched and the held sample has gone in, so it comes from
registers only. The held sample enters through the same input register as
every other sample, behind a two-way select.

The twiddle table is the one generated file of the unit. ``make -C
dv/unit/fft twiddle`` checks that the committed module matches
``scripts/gen_fft_twiddle.py``.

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
plain slack       +0.044 ns, no failing endpoint
repaired slack    +0.358 ns
cells             127,468 (guide 200,000)
cell area         1,985,416 um2
flops             18,178
SRAM macros       12
================  ==============================

The unit meets the clock plain and after repair and is within its guide, but
only by 0.044 ns plain. The worst paths are the carry chains of the sum
stage of ``svr_mul``, the worst one in the rotator of stage 12 from the
registered slice products (``part_q``) into the product (``re_im``). ABC is
given the full period as its delay target, without the clock uncertainty and
the setup time, so it stretches such chains up to the clock and their slack
comes out small either way.

The other paths are kept short by this structure:

- The complex multiplier takes its four products from ``svr_mul`` with four
  slices of the 18-bit operand, and adds the pair, the rounding constant and
  the clip in its third stage, so its latency stays at three clocks.
- The stage-entry and heading flags and the frame length are registered
  copies of the mode.
- A stage registers its half and -j flags for the next position, and the -j
  butterfly selects between two precomputed sums instead of negating in
  front of the adders. Both flags are low outside a frame, and a frame only
  starts then, so ``first_i`` does not gate them.
- The sample select of an entry stage has its own copy of the entry flag,
  and the output select of a RAM delay line its own copy of the phase. Both
  copies are held inverted, because synthesis merges registers that have the
  same input.

None of these adds to the latency of a frame.

Ports
~~~~~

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

Verification
~~~~~~~~~~~~

``make -C dv/unit/fft test`` checks the twiddle table, lints the unit and
runs the default set. The testbench ``svr_fft_tb.sv`` replays frames from a
text file and writes every output sample with its clock. ``check_fft.py``
(numpy only) writes the frames and checks the output with a bit-exact model
of the specified arithmetic. Every output frame must:

- match the model bit for bit, including ``exponent`` and ``saturations``,
- stay within ``R`` and ``A`` of ``numpy.fft`` when it reports no saturation,
- carry ``index = bitrev_m(p)``, ``first`` and ``last``, on consecutive
  clocks, with exactly the specified latency,
- enter back to back with the frame before it when size and direction are
  unchanged.

The testbench also asserts the latency, the frame length, that no output
frame has a gap, that ``in_ready_o`` is low in reset, and that it is low only
in the first clock after reset or while a first sample of another mode is
held. A held frame's latency is counted from the clock before its second
sample is accepted.

The default set runs random 12-bit and 4-bit noise, tones on and between
bins, and impulses with a -32768 rail, at every size the build has, forward
and inverse. Masks are chosen greedily so that no rail passes 2\ :sup:`14`,
with random bits above ``m``. Size and direction changes, a 97-clock gap
between frames, a frame that saturates heavily, full-scale rails with every
stage shifted, a tone whose only clip is in the last output sample, a reset in
the middle of a frame and a frame offered in the first clock after reset are
included. The ``long`` set adds random masks, random gaps and more frames of
each kind.

=================  ===============  ======  =========  ======================
``FftLog2Max``     set              frames  clocks     result
=================  ===============  ======  =========  ======================
15, flops          default, seed 1  25      718,000    bit-exact, within bound
15, SRAM macros    default, seed 1  25      718,000    bit-exact, within bound
15, flops          long, seed 2     64      1,580,746  bit-exact, within bound
14, flops          default, seed 1  19      343,406    bit-exact, within bound
13, flops          default, seed 1  13      148,149    bit-exact, within bound
=================  ===============  ======  =========  ======================

The default set at ``FftLog2Max = 15`` takes about 40 s with the Verilator
build. In every frame without saturation the measured error stayed below
0.34 of both bounds, and tones came closest. Five faults planted in copies of
the RTL were each caught: truncation in place of round-half-up, a wrong
quadrant, a lost rotator clip, a rotator rounding constant of 2\ :sup:`14`,
and a saturation count read one clock early. Only the tone with a clip in its
last sample catches the last one. These faults were planted in the RTL before
the timing changes and have not been repeated since.

The smaller builds run with ``make -C dv/unit/fft run LOG2MAX=13`` (or 14),
the macro models with ``MACROS=1`` and the longer set with ``SET=long
SEED=2``. Lint covers Verilator ``-Wall`` at all three sizes, slang and Yosys
``read_slang``. The package's unused constants are waived on the command
line, and the assertion blocks waive ``SYNCASYNCNET`` because they sample
``rst_n`` only to disable themselves.
