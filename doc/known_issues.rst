Known issues
============

Each row is one open issue: a missed target, a check not yet run or not
passed, a feature not built as specified, or a point the specification
leaves open. Timing figures are the worst setup slack at the slow corner
from ``make synth``.

.. list-table::
   :header-rows: 1
   :widths: 46 12 42

   * - Issue
     - Where
     - Reason or figure
   * - The plain netlist misses 98.208 MHz.
     - ``svr_acq``
     - ``make synth``: -5.569 ns plain (the read pointer of the input FIFO, 210 loads), +0.222 ns after ``repair_design``. No layout was run.
   * - The unit misses 98.208 MHz.
     - ``svr_ctx``
     - ``make synth``: -11.535 ns plain, from the TIC flop into all 48 channels, and -0.133 ns after ``repair_design``.
   * - The plain netlist misses 98.208 MHz.
     - ``svr_dfe``
     - ``make synth``: -0.928 ns plain, from a multiplier operand register with 164 loads, and +0.200 ns after ``repair_design``. No layout was run.
   * - The unit misses 98.208 MHz.
     - ``svr_fft``
     - ``make synth``: -2.277 ns plain, -0.192 ns after ``repair_design`` (a rotator twiddle register into a product slice, and the entry select of span 2^12).
   * - The unit misses 98.208 MHz.
     - ``svr_loop``
     - ``make -C syn synth UNITS=loop``: -16.748 ns plain, -6.378 ns after ``repair_design``, in the coherent sum RAM read into the sum and the filter's gain multipliers.
   * - The unit misses 98.208 MHz.
     - ``svr_lock``
     - ``make synth``: -6.433 ns plain, -1.891 ns after ``repair_design`` (25 endpoints), in the first stage of the threshold and square multipliers, whose registered operands fan out through the Booth recoding.
   * - The unit misses 98.208 MHz by far.
     - ``svr_code``
     - ``make synth``: -778.290 ns plain (a channel descriptor flop driving the window fetch of every channel), -51.979 ns register to register, -29.949 ns after ``repair_design``.
   * - The unit misses 98.208 MHz by far.
     - ``svr_corr``
     - ``make synth``: -859.656 ns plain (an engine event output fanning into the engines), -42.457 ns after ``repair_design``.
   * - The record path proof is not decided.
     - ``svr_host``
     - ``prove`` with ``abc pdr`` left 37 of 75 assertions open after 30 minutes. ``bmc`` passes to depth 17 only.
   * - The search time is not measured to the record's write response.
     - ``svr_acq``
     - 30.70 ms (3,015,172 clocks) from the end of the capture to the last record beat in the unit bench. The AXI write is not included and no top-level run measures it.
   * - The peak's code phase is a whole sample.
     - ``svr_acq``
     - Up to 1/16 chip off at 8.192 Msps on 1.023 Mchip/s codes.
   * - The aligned block of the revisit may hold a data bit edge.
     - ``svr_acq``
     - Codes shorter than the block (GPS C/A at 2 or 4 ms) start a block on a code epoch, not on a bit edge.
   * - A strong CW tone can saturate a search frame.
     - ``svr_acq``
     - The best masks depend on the input level. The record flags the saturation.
   * - Each playback request waits for the previous block to be taken.
     - ``svr_acq``
     - A few clocks per block, inside the measured search time.
   * - The neighbour-row choice ``>`` in place of ``>=`` is not caught.
     - ``svr_acq``
     - Equal neighbours do not occur in the synthesized signals, and no test makes them.
   * - Three channels of one engine with Gold codes on both components, started together at the minimum lead near the end of the code, can reach the first epoch before the third prefetch.
     - ``svr_code``
     - About 240 clocks of prefetch against 192 clocks of lead. The commit counts a miss and refetches. No test covers it.
   * - A code of length 1 modulo 32 lacks the margin word beyond the earliest arm near its wrap.
     - ``svr_code``
     - The four ring words hold every word the arms read but not the margin. No standard code has this length.
   * - A slot changed while a channel or the replica stream uses it gives an undefined code.
     - ``svr_code``
     - Nothing detects it.
   * - The code unit is not yet run with the correlator, on the macro models beyond ``e1_mixed``, or under a formal proof.
     - ``svr_code``
     - Not yet run.
   * - Codes of 16,384 chips are not simulated in the correlator.
     - ``svr_corr``
     - One period takes too long at test rates. The length field 0 is decoded.
   * - The holding-register race is tested with reads one and two clocks after the slot clock only, and every correlator test runs with seed 1 only.
     - ``svr_corr``
     - Not yet run.
   * - The 4,096-word delay line of span 2^13 maps to four 4096 x 16 macros.
     - ``svr_fft``
     - Shape rule of the RAM wrapper.
   * - The delay lines run every clock, also with no frame in flight.
     - ``svr_fft``
     - Power only.
   * - Round-half-up biases a few bins when early stages shift and later ones do not.
     - ``svr_fft``
     - 91 LSB in one bin against a bound of 360 (mask ``0x5555``, 32,768 points). Rounding to even would remove it.
   * - The loop unit does not read the secondary-code RAM.
     - ``svr_loop``
     - The reseed carries no code slot. The secondary chip comes from the lock result, and the lookup port is driven to zero.
   * - ``FLAGS[1:0]`` (per-channel overrun and saturation) are not built, and overruns are not counted.
     - ``svr_ctx``, ``svr_corr``
     - No port carries the engine's per-channel flags to ``svr_ctx``. The dump record flags and ``ERROR[1]``, ``ERROR[4]`` report them.
   * - The measurement records of a TIC that finds the collector busy are cut short without a count.
     - ``svr_ctx``
     - An assertion fires. It needs more than 2,800 clocks of record-port stall at the shortest TIC period. No test covers it.
   * - Measurement record words 8 and 9 do not show hardware loop updates.
     - ``svr_ctx``
     - They come from the increment bank in force, which only starts, commits and immediate writes change.
   * - The context unit testbench has no reference model.
     - ``svr_ctx``
     - Expected values come from the stub's own reading of the specification.
   * - A host write to secondary chips or code memory words while a channel, the lock search or the replica stream reads them.
     - ``svr_code``
     - No outcome or order is given.
   * - A second start of a channel while an earlier start still waits for its sample.
     - ``svr_ctx``, ``svr_corr``
     - ``svr_code`` replaces the pending code, but neither ``svr_ctx`` nor ``svr_corr`` states the outcome.
   * - A stop of a tracking channel fires the correlator's window-word assertion about 12 clocks later in 9 of 16 cases, although the records are right.
     - ``svr_corr``, ``svr_code``
     - Top-level test ``stop`` (``make test``), listed as a known failure.
   * - The loop and queue proofs and the host record-path proofs time out.
     - formal
     - ``make formal``: 2 passed, 4 failed, every failure a 900 s time-out on a shared machine, none a counterexample. The loop bounds are checked in simulation only.
   * - The loop queue proof fails induction on its helper invariant of the waiting reseeds since the queue decodes its head in two register stages.
     - formal
     - ``sby`` on ``svr_loop_queue.sby``: base case passes to depth 4, induction fails on ``h_reseeds``. The concurrent twins pass 100,000 random clocks. The loop pipeline proof was not rerun.
   * - Hardware loops, bump-jumping, bit and secondary sync, searches and handoffs are not yet run at the top level.
     - top-level tests
     - The unit tests cover them. The end-to-end runs (pull-in, Doppler ramp, 48 dumps into a full ring, search and handoff on the RF model) are not written.
   * - The code-noise and side-peak targets are not measured on the block.
     - targets
     - The lock unit test shows 75 of 75 side-peak starts jumping to the main peak at 40 dB-Hz and no false jump in 6,000 main-peak dumps, on synthetic correlations only.
   * - The search-time target is measured at the unit level only.
     - ``svr_acq``
     - ``make -C dv/unit/acq default``: 3,015,163 clocks (30.70 ms) from the end of the capture to the last record beat at 32,768 points. The AXI write response is not included.
   * - ``make pnr`` and the coverage target are not implemented.
     - ``syn``, ``dv``
     - The layout of the layout build and the 90 % line and branch coverage run are not built yet.
   * - ``make lint elab test`` takes longer than the ten minutes aimed at.
     - CI
     - The unit tests take about an hour of machine time in all, most of it the 16-engine builds of the code and correlator tests.
