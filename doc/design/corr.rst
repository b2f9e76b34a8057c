Correlator engines (svr_corr)
-----------------------------

``svr_corr`` holds ``Cfg.Engines`` identical engines. Each engine is a barrel
pipeline that serves the three channels of its slots, one channel sample per
clock. The state of the three channels sits in three-entry register arrays
indexed by slot. An entry is read in the clock of its slot, stays untouched
for the next two clocks and is written back at the end of the third, so
every recurrence closes once per sample period and no bypass is needed.

Each stage reads the fields it needs straight from the array with its own
slot index instead of carrying the channel state down the pipeline, and only
computed values are registered between stages. Commands and loop updates are
registered once in ``svr_corr`` and reach the engine in stage 2, where they
are merged into the write-back after the sample's own advance.

==========================  ==================================================
file                        contents
==========================  ==================================================
``svr_corr.sv``             engines, command and update routing, read muxes
``svr_corr_engine.sv``      state arrays, start, commit, write-back, snapshots
``svr_corr_nco.sv``         slew step, code advance, epoch, carrier and cycles
``svr_corr_arms.sv``        arm phases, window lookup, replicas, products
``svr_corr_wipe.sv``        16-phase carrier wipe-off
``svr_corr_accum.sv``       saturating accumulators and dump holding registers
==========================  ==================================================

Pipeline
~~~~~~~~

``T0`` is the slot clock of sample ``n``. The window presented in ``T0`` is
registered at its end.

=====  ========  ===========================================================
stage  clock     work
=====  ========  ===========================================================
0      T0        read the channel state, match the start sample, clamp the
                 slew step, add the fraction and the code increment, form
                 the chip index after 0, 1 and 2 chips with its wrap, form
                 the guard after 0, 1 and 2 chips, add the carrier
                 increment, form the five arm phases modulo the code length,
                 wipe the band sample
1      T0+1      add the slew step and select the chip by the carry, detect
                 the epoch, step the noise generator, decide dump, drop,
                 commit and dry-run epoch, look the arm chips up in the
                 window, form subcarriers, replicas and products, register
                 the event
2      T0+2      accumulate with saturation, write or drop the dump, write
                 the channel state back (sample, epoch and commit, then the
                 command, then the update), take the TIC snapshot
=====  ========  ===========================================================

Per channel the engine keeps the mode (idle, waiting for the start sample,
dry run, tracking), generation, carrier phase, increment and cycle count,
code chip, fraction, increment and length, slew remainder and pending slew,
arm offsets, modulation, band, noise generator state, the staged words of a
start or commit with the start sample and phase, the commit guard, the 14
accumulators with the blanked count and flags, the dump holding register and
the TIC snapshot.

Because the engine event arrives in ``T0 + 2``, ``svr_code`` has one clock to
present the new code's words in the slot clock of sample ``n + 1`` after a
committed event.

The longest path found by Yosys on generic gates (``synth -noabc``, one
engine) is 32 cells, on the stage 0 arm phase. ``make synth`` has no figure
for the unit yet.

Ports
~~~~~

=======================  ===  ===============================================
port                     dir  meaning
=======================  ===  ===============================================
``time_i``               in   sample, slot and TIC flag of this clock
``smp_i[Bands]``         in   sample ``time_i.sample`` of each band
``cmd_*``                --   channel commands, taken only in the slot clock
``upd_*``                --   loop updates, taken only in the slot clock
``upd_rsp_*``            out  one response per taken update, no backpressure
``event_o[Engines]``     out  what the channel two slot clocks back did
``window_i[Engines]``    in   chip windows of the channel in this slot
``dump_rd_*``            --   dump read, data two clocks after the request
``snap_rd_*``            --   snapshot read, data two clocks after the request
``overrun_o``            out  pulse, a dump was dropped
``saturation_o``         out  pulse, a saturated integration closed
``window_miss_o``        out  pulse, an arm found its window word missing
``window_misses_o``      out  16-bit saturating count of such channel samples
=======================  ===  ===============================================

``cmd_ready_o`` and ``upd_ready_o`` depend on the channel field of the
request, so the sender must not make the request depend on ready.

Verification
~~~~~~~~~~~~

``make -C dv/unit/corr test`` drives ``svr_corr`` directly. A sample-level
reference model of one channel, written from the specification, runs beside
every channel. A behavioral window source builds each window from the
model's code phase: the words around the prompt, placed in the ring by word
index, with the words behind chip 0 left out after a start or commit and
nothing presented outside tracking. The bits past the end of a code are
random. Every clock the testbench checks each engine's event, every update
response, every dump read and every snapshot read bit for bit, and the three
pulses. The run also checks that ``a_no_overrun`` and
``a_window_word_present`` fire exactly as often as the model predicts drops
and misses, and that no other assertion fires.

=============  ==============================================================
test           contents
=============  ==============================================================
``bpsk``       BPSK(1) on every channel, loop updates, some of them stale
``start``      starts with their dry runs, restarts onto live channels with a
               held dump and a pending slew, a start chip at the end of the
               code, a start on a TIC sample, stops while waiting and
               tracking
``commit``     commits armed just after an epoch and inside the guard, a
               slew, an immediate write and an update in the commit epoch
               sample, stale writes after it
``slew``       slews of half a chip to four chips both ways, landing on,
               just before and just after epochs, and at the saturation
               limits
``blank``      blank bursts of up to 400 samples across dumps
``tic``        TICs every 20 to 40 samples, on an epoch and either side of
               it, on a commit epoch and on a dry-run epoch
``boc``        SinBOC(1,1), CBOC with and without the SinBOC option,
               BPSK(10), offsets of 0.5 and 1/6 chip and the largest offsets,
               commits to CBOC
``overrun``    withheld reads, drops and the overrun flag, a read one and two
               clocks after the slot clock of an epoch
``limits``     accumulator saturation with the sticky flag, and a whole
               integration blanked past the range of the count
``miss``       twenty samples of one channel without its window
``mixed``      random starts, stops, commits, slews, writes, updates and TICs
=============  ==============================================================

The testbench is built for 1, 2 and 16 engines (Verilator, ``--timing
--assert``) and every test runs with seed 1. All 33 runs pass. The checked
counts of the 16-engine build are:

=============  =========  ======  =========  =======  =======  =====  ======
test           events     dumps   snapshots  updates  commits  drops  misses
=============  =========  ======  =========  =======  =======  =====  ======
``bpsk``       298,384    1,322   0          60       0        0      0
``start``      237,664    1,046   48         0        0        0      0
``commit``     562,432    1,835   0          570      288      0      0
``slew``       960,064    3,926   0          0        0        0      0
``blank``      283,552    1,100   0          20       0        0      0
``tic``        199,264    757     2,208      0        1        0      0
``boc``        145,456    831     0          0        48       0      0
``overrun``    162,496    433     0          0        0        174    0
``limits``     6,602,656  24,604  0          0        0        0      0
``miss``       84,592     311     0          0        0        0      20
``mixed``      206,800    757     1,152      129      29       0      0
=============  =========  ======  =========  =======  =======  =====  ======

Codes of 16,384 chips are decoded but not simulated, because one period
takes too long at test rates. The holding-register race is tested with reads
one and two clocks after the slot clock only.
