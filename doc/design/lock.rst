Lock detectors (svr_lock)
-------------------------

``svr_lock`` is a pipeline of fixed latency (16 clocks) that takes one entry
at most every 8 clocks from ``svr_loop`` and never stalls. Stage ``k`` is the
clock ``t + k`` of an entry accepted in clock ``t``, and the result leaves
from a register loaded at stage 15. Per-channel state sits in two-port RAMs
of 48 words, read when an entry reaches the stage that needs the word and
written a few stages later.

=========================  ===========================================================
file                       contents
=========================  ===========================================================
``svr_lock.sv``            pipeline, entry kinds, result assembly, slew and sync FIFOs
``svr_lock_detect.sv``     arm powers, lock filters and flags, detector and bump RAM
``svr_lock_square.sv``     square of an arm magnitude from its halves
``svr_lock_product.sv``    ratio times power for the thresholds
``svr_lock_cn0.sv``        C/N0 from the power filters by a table logarithm
``svr_lock_bump.sv``       bump-jump counters on the very early and very late arms
``svr_lock_sync.sv``       epoch position, bit sync, sign history, block framing
``svr_lock_search.sv``     secondary-code search engine shared by all channels
``svr_lock_regs.sv``       settings sets, unit status and channel lock state
``svr_lock_delay.sv``      delay line that keeps side results in step
``svr_lock_pkg.sv``        widths, settings, state words and register layout
=========================  ===========================================================

Pipeline
~~~~~~~~

=======  ==================================================================
stage    step
=======  ==================================================================
0        entry kind from ``live`` and the channel's active flag, lock set
         of the channel, arm magnitudes, sync word read
1 to 4   squares from three products of 13-bit halves (``svr_mul``), sync
         word registered at 1, epoch phase, pending search result and
         bit-sync bins at 2, bit sync and new sync word at 3, block framing
         and the secondary chip or length request at 4, detector word read
         at 3
5        powers, detector word registered, sync word written, search
         requested
6 to 8   filter difference, shifted step and sum, reseed sync word written
         at 7, secondary chip at 7
5 to 10  bump threshold product (three clocks), hits, counters and jump,
         detector and bump word written at 10
8 to 12  lock threshold products (three clocks), decisions, lock flags
8 to 15  C/N0: difference, leading ones and mantissas, table logarithm and
         ratio, scale, offset, limits
15       result, status, channel report, slew and sync pushed
=======  ==================================================================

The lock filters start from zero after a reseed and take the same step on
every live dump. An earlier version loaded each filter with the first live
dump, and with the power shift of 6 that dump still made up about 90 % of
``fp`` and ``fn`` at the old ``LOCK_MIN`` of 8, so a channel on noise compared
two single noise powers and declared code lock about one time in four. A zero
start scales both filters of a comparison alike, and the first dumps enter
with nearly equal weights. The reset settings were raised at the same time
(``LOCK_MIN`` 32, ``CL_ON`` 3.0, ``PL_ON`` 0.625, phase shift 5), which the
specification gives with the false-lock probabilities. Dropping the seed
also removed a select from the filter step.

The detector word carries the filters, the live-dump count and the bump
counters (244 bits), and the sync word 300 bits. Both RAMs, and the channel
report (128 bits), exceed 4,096 bits and map to the 64 x 32 two-port macros
in the layout build. The macro's clock-to-output time is 5.3 ns at the slow
corner, so every macro output goes straight into a register.

=====================  ==========  ===========
state                  read        written
=====================  ==========  ===========
sync word              stage 0     5, reseed 7
detector and bump      stage 3     10
lock flags (flops)     stage 7     11
=====================  ==========  ===========

Every word is written within 7 clocks of its read, so an entry that follows
its channel's previous entry at the minimum spacing of 8 clocks always reads
the written word. A live dump may therefore follow the reseed of its channel
at once.

Every multiply uses the shared two-stage ``svr_mul`` on registered operands.
A square of a 26-bit magnitude is built from the three products of its 13-bit
halves, and a threshold product (an 8-bit ratio times a 52-bit power) from
two products of 26-bit halves, joined in a third clock. The 53-bit sums of
the powers and filters use carry select on two halves (``add_wide``),
because a ripple carry over 53 bits does not fit in one clock.

Secondary-code search
~~~~~~~~~~~~~~~~~~~~~

The searches of all channels share one engine. It copies the channel's sign
history, loads the code one chip per clock from the lock unit's secondary
read port of ``svr_code``, then scores one rotation per clock, so a search of
length ``L`` holds the engine for ``2L + 7`` clocks. The pipeline has
priority on the state RAM (stage 0) and on the secondary port (stage 4), so
a search also waits one clock for each entry that arrives while it starts or
while the code loads. Searches queue in round-robin order.

With entries every 8 clocks, the densest stream, a search of 128 chips takes
at most 283 clocks and a queue of 48 of them 13,505 clocks. A reseed of the
channel does not stop its running search. The search is marked void and runs
to its end without writing, so one void search can sit ahead of a full queue.
That gives 49 searches, inside the 14,000 clocks of the specification and far
inside the shortest epoch of a signal with a secondary code (1 ms, 98,208
clocks).

An assertion checks that every result is ready for the channel's next live
dump. The pending flag it reads leaves out a void search, because the first
live dumps of the new generation may reach stage 2 while that search still
runs.

Secondary slots held
~~~~~~~~~~~~~~~~~~~~

Each channel keeps a held flag and a 6-bit slot in flops, loaded at stage 4
of its reseed from the set (the flag is set for an active channel in
secondary mode). The mask ``sec_held_o`` is the OR of the 48 decoded slots,
registered, so a reseed accepted in clock ``t`` shows in clock ``t + 6``.
The flops duplicate what the sync word holds, because the sync word sits in
a RAM and the mask needs every channel at once. ``svr_code`` reads one bit
of the mask in the clock of its slot check, so no path crosses both units'
logic.

Timing
~~~~~~

Timing figures are the worst setup slack at the slow corner from ``make
synth`` (``UNITS=lock``), before and after ``repair_design``.

======================  =========  ==========  =========  ==========
netlist                 plain      failing     repaired   failing
======================  =========  ==========  =========  ==========
before                  -10.311    2,754       -7.777     1,970
after                   -6.433     1,078       -1.891     25
held slot mask          -6.394     1,036       0.143      0
zero-start filters      -6.386     1,040       -0.580     2
three-slice squares     -6.244     1,035       0.032      0
======================  =========  ==========  =========  ==========

The zero-start version changes only the filter step and the reset values of
three settings words, yet after repair two first-stage partial products
of a square (13 x 7 bits, from the magnitude register) failed by 0.580 ns,
which we take for the run-to-run spread of the tools around paths that had
little margin. Splitting each square product into three slices of 5 bits
gives +0.032 ns after repair, with the worst path from the registered
channel offset of the register block into the channel report RAM's write
buffer. That netlist has 165,824 cells, of which 88,012 are buffers and
12,671 flops, against the 100,000 planned for the unit and 154,543 in the
held slot mask run. We have not traced which nets the buffers drive or
looked further for per-channel flops behind wide selects.

The held slot mask row is the unit with the mask of held secondary slots added. Its
worst plain path is the same register address into the settings words, and
after repair no endpoint fails. The mask's flops and OR tree lie on none of
the paths listed below, and we did not trace where the gain over the row
before comes from.

Before, the 20 worst repaired paths all ran from the lock set of stage 6
through the select of the filter shift (118 loads), a 53-bit barrel shift and
a 53-bit ripple add into the filter registers. Next came the noise filter,
the filter difference taken straight from the macro output (-4.9 ns), the
partial products of the 26-bit squares (-3.5 ns) and the settings words
written from the register port (-2.8 ns). The 20 worst plain paths ran from
one channel bit of stage 7, which addressed the bump counters' flop RAM
(about 340 loads), into that RAM's read register and through the write
buffer into the detector macro.

We fixed these in the RTL:

* the shift and the add of a filter step take one clock each, the shift
  amounts come from registers, and the wide sums use carry select;
* every macro output and the register request are registered before use;
* the bump counters moved into the detector word, which removed the flop RAM
  and its address fanout;
* squares and threshold products are built from narrower ``svr_mul``
  products, and C/N0 lost a stage by merging the leading-one search with the
  mantissa and the table with the ratio.

After, 25 endpoints fail after repair, all first stages of ``svr_mul``: the
bump threshold product (-1.891 ns on its high half, -0.512 ns on its low
half), where the registered ratio drives 111 loads and its inverse 38
through the Booth recoding, the middle and low products of the squares
(-1.495 ns and -0.354 ns) and the high half of the phase threshold product
(-0.072 ns). The plain worst path starts at a bit of the registered request
address, which selects and decodes the settings words with 263 loads
(-6.433 ns), and repair buffers it. The remaining fix is a registered copy of
each operand per product half, which was not run within the two synthesis
attempts.

Verification
~~~~~~~~~~~~

``make -C dv/unit/lock test`` lints the unit at 1, 2, 3 and 16 engines
(Verilator ``-Wall``, slang and Yosys ``check -assert``) and runs the unit
testbench at 3 and 16 engines with seeds 1 to 3. The testbench drives
synthetic correlations for eight kinds of channel (E1 starting on either side
peak or on the main peak, L1 C/A data bits, three C/N0 levels, and lock
detectors switching on and off), including secondary codes of 25 chips, a
periodic code whose rotations tie and an empty slot. Reseeds come in
mid-stream, followed by a stale dump or by a live dump at the minimum entry
spacing. A reference model of the unit (``svr_lock_ref_pkg``), written from
the specification, predicts every result, slew and sync, which are compared
as they leave, with random backpressure on the slew and sync ports. Directed
cases cover the detector thresholds, 600 or more starts of 100 live dumps on
pure noise at the reset settings with at most two lock declarations allowed, a dump
that ``svr_loop`` marks stale in
the channel's own generation (no jump may leave), and a change of the sync
mode and secondary slot of a set in use. Register checks cover the reset
values, written settings, refused accesses and ignored writes to read-only
registers. After every reseed the testbench compares ``sec_held_o`` with the
slots that its own record of reseeds and sets implies, and after a reset
with zero. With the lint step and the six runs, the target reports 7 passed
and 0 failed.

For the filters that start from zero, ``make -C dv/unit/lock lint`` passed,
and the testbench was run without coverage outside ``make``: on 3 engines
with seed 1 (also with the three-slice squares), seeds 2 and 3, and on 16
engines with seed 2. Every result matched the reference model. The noise
case saw 0, 1, 1 and 0 code lock declarations and no phase lock, and seeds 2
and 3 ran with a first version of the case that allowed none. The
instrumented runs of ``make -C dv/unit/lock test`` were not made on this
revision. Against the RTL and model with seeded filters and the old reset
settings, the case sees 150 code and 135 phase lock declarations in 603
starts (3 engines, seed 1).
