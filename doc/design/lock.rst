Lock detectors (svr_lock)
-------------------------

``svr_lock`` is a pipeline of fixed latency (16 clocks) that takes one entry
at most every 8 clocks from ``svr_loop`` and never stalls. Stage ``k`` is the
clock ``t + k`` of an entry accepted in clock ``t``, and the result leaves
from a register loaded at stage 15. Per-channel state sits in two-port RAMs
of 48 words, read when an entry reaches the stage that needs the word and
written a few stages later. Every per-channel value that is read one
channel at a time sits in one of these RAMs.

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
``svr_lock_regs.sv``       settings sets, unit status and channel report RAM
``svr_lock_delay.sv``      delay line that keeps side results in step
``svr_lock_pkg.sv``        widths, settings, state words and register layout
=========================  ===========================================================

Pipeline
~~~~~~~~

=======  ==================================================================
stage    step
=======  ==================================================================
0        arm magnitudes, sync word and search result read
1 to 4   squares from three products of 13-bit halves (``svr_mul``), sync
         word and search result registered at 1, lock set, active flag and
         entry kind, epoch phase, pending search result and bit-sync bins at
         2, bit sync and new sync word at 3, block framing, secondary chip or
         length request and held slots at 4, detector word read at 3
5        powers, detector word registered, sync word written, search
         requested, lock flags read
6 to 8   filter difference, shifted step and sum, reseed sync word written
         at 7, secondary chip at 7, lock flags registered at 7
5 to 10  bump threshold product (three clocks), hits, counters and jump,
         detector word written at 10
8 to 12  lock threshold products (three clocks), decisions, detector word
         written again with the lock flags at 12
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

The detector word carries the filters, the live-dump count, the bump
counters and the two lock flags (246 bits). The sync word (303 bits) carries
the channel's lock set and active flag besides the synchronization state,
so a dump learns both at stage 2, the first stage that reads the set. The
``lock_set`` field of a dump entry is not used. Both RAMs, and the channel
report (128 bits), exceed 4,096 bits and map to the 64 x 32 two-port macros
in the layout build. The macro's clock-to-output time is 5.3 ns at the slow
corner, so every macro output goes straight into a register. A pending
search result (10 bits a channel) has a RAM of its own, which the wrapper
builds from flops because it holds fewer than 4,096 bits.

=====================  ==============  ======================
state                  read            written
=====================  ==============  ======================
sync word              stage 0         5, reseed 7
search result          stage 0         2 (taken or reseed)
detector word          stage 3         10
lock flags             stage 5         12 (detector word)
channel report         register port   15
=====================  ==============  ======================

Each read follows the write of the channel's previous entry, because
entries are at least 8 clocks apart and every word is written within 7
clocks of its read. A live dump may therefore follow the reseed of its
channel at once. The lock flags are decided at stage 11, too late for the
write at stage 10, so the detector word is written twice. The first write
carries the new filters and counters with the flags clear, and the second
repeats them with the new flags. The flags are read back at stage 5, after
the second write of an entry 8 clocks ahead, and reach the threshold choice
at stage 7 from a register. Reads at stages 3 and 5 and writes at stages
10 and 12 belong to different entries whenever they fall in one clock,
which the entry spacing rules out.

The state RAMs have no reset. For the first clocks after reset (one clock a
channel, 48 in the default build) the unit writes every sync word with a
clear active flag and every channel report with zeros, and the register
port stays closed. A channel not reseeded since reset then reads as
inactive, and its report as zero. No other field of an inactive channel is
read. An assertion checks that no entry arrives while the RAMs are cleared,
which holds because the host must start a channel before it dumps.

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
while the code loads, and one clock when an entry writes the result RAM in
the clock of its result. Searches queue in round-robin order.

With entries every 8 clocks, the densest stream, a search of 128 chips takes
at most 284 clocks and a queue of 48 of them 13,632 clocks. A reseed of the
channel does not stop its running search. The search is marked void and runs
to its end without writing, so one void search can sit ahead of a full queue.
That gives 49 searches (13,916 clocks), inside the 14,000 clocks of the specification and far
inside the shortest epoch of a signal with a secondary code (1 ms, 98,208
clocks).

The engine writes its result into the result RAM in a clock in which no
entry at stage 2 writes it. A live dump reads the result at stage 0 and
clears it at stage 2 when it takes it, and a reseed clears it at stage 2.
An assertion checks that every result is ready when the channel's next live
dump enters. It compares with a shadow of the queued and running searches
in the assertion section, which leaves out a void search, because the first
live dumps of the new generation may arrive while that search still runs.
The requests stay a vector of 48 flops, because the round-robin arbiter
reads all of them at once.

Secondary slots held
~~~~~~~~~~~~~~~~~~~~

Each code slot has a count of the channels that hold it. At stage 4 a
reseed decrements the count of the slot that its channel's old sync word
holds (an active channel in secondary mode) and increments the count of its
set's slot when it starts in secondary mode. The same reseed writes the new
mode and slot into the sync word at stage 7. The mask ``sec_held_o`` is the
registered test of each count against zero, so a reseed accepted in clock
``t`` shows in clock ``t + 6``. ``svr_code`` reads one bit of the mask in
the clock of its slot check, so no path crosses both units' logic.

Assertions check that no count is decremented at zero and that a count is
zero exactly when no channel holds its slot. The second compares with a
shadow of every channel's held slot in the assertion section.

Register port
~~~~~~~~~~~~~

A request is registered, then decoded into a one-hot select of the 32
settings words, a write mask and the hit flags of the status and report
registers, which are registered again before the access. The settings
words, their read select and the report RAM's read port therefore see only
flops. The decode register adds one clock to every access. The four lock flags of every channel stay in flops as well, because
``lock_status_o`` carries all of them at once to ``svr_ctx``.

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
plain slack       +0.200 ns, no failing endpoint
repaired slack    -28.767 ns
cells             77,718 (guide 100,000)
cell area         1,309,674 um2
flops             12,771
SRAM macros       22
================  ==============================

The worst plain path runs from the bypass group flags of the sync RAM
(``bypass_groups_q``) through the wrapper's read bypass select into the
search engine's length register (``length_q``), which the engine loads from
the RAM output without a register in front. Three structures keep the other
paths short:

* The shift and the add of a filter step take one clock each, and the shift
  amounts come from registers.
* Each square takes its first-stage products from three slices of
  ``svr_mul`` (13 x 5 bits each), because the 13 x 7 products of two slices
  missed the clock after repair.
* The bump counters sit in the detector word instead of a flop RAM, whose
  channel address would drive every counter.

The unit is within its guide and misses the clock by 28.767 ns after repair.
The repaired figure is only an estimate, because ``repair_design`` without
placement leaves nets of 150 to 600 loads unbuffered, among them the
read-hit net of the ``svr_ram_2p`` wrapper (about 150 loads). The repair of
the layout flow after placement (``make pnr``) gives the real figure.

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
the channel's own generation (no jump may leave), a change of the sync
mode and secondary slot of a set in use, and 300 live dumps of one channel
at entry gaps of 8 to 12 clocks, with both filter shifts at 0 and prompt
powers above, between and below the lock thresholds, so that each dump
between the thresholds keeps the flags that the dump before it wrote into
the detector word. Register checks cover the reset
values, written settings, refused accesses and ignored writes to read-only
registers. After every reseed the testbench compares ``sec_held_o`` with the
slots that its own record of reseeds and sets implies, and after a reset
with zero. After the second reset it reads every channel's ``LOCK_STATE``
as zero, which the clear of the report RAM provides. With the lint step and
the six runs, the target reports 7 passed and 0 failed.

On the RTL with the state RAMs and the holder counts, ``make -C
dv/unit/lock test`` reported 7 passed and 0 failed (run with
``THREADS=2``). Every result matched the reference model, and no assertion
fired. Between the lock thresholds, each run had 38 to 61 dumps that kept set
flags and 32 to 65 that kept clear ones. The noise case saw no code lock declaration in
3,681 starts and one phase lock declaration (16 engines, seed 3), which the
case allows.

On the same RTL, ``make lint elab`` passed, and the top-level runs
``small:lock_e1:52``, ``small:sec_held_write:65``, ``small:bump_e1:51``,
``small:sync_sec_e1:53``, ``small:sync_bit_l1:51`` and
``small:sync_bit_false:52`` passed, each started alone through ``make -C
dv/top`` on the plain ``small`` build. The other lock, sync and bump runs
of ``make test`` were not run on it.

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
