Correlator engines
==================

``svr_corr`` holds ``Cfg.Engines`` identical engines. Each engine is a barrel
pipeline that serves the three channels of its slots, one channel sample per
clock. Channel ``c`` runs on engine ``c / 3`` in slot ``c % 3``. The state of
the three channels sits in three-entry register arrays indexed by slot. An
entry is read in the clock of its slot, stays untouched for the next two
clocks and is written back at the end of the third, so every recurrence closes
once per sample period and no bypass is needed.

Each stage reads the fields it needs straight from the array with its own slot
index, instead of carrying the channel state down the pipeline. Only computed
values are registered between stages. Commands and loop updates are
registered once in ``svr_corr`` and reach the engine in stage 2, where they are
merged into the write-back after the sample's own advance.

The RTL is split as follows:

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
--------

``T0`` is the slot clock of sample ``n``: the clock in which ``time_i.slot``
is the channel's slot and ``time_i.sample`` is ``n``. The window presented in
``T0`` is registered at its end.

=====  ========  ===========================================================
stage  clock     work
=====  ========  ===========================================================
0      T0        read the channel state, match the start sample, clamp the
                 slew step, add the fraction and the code increment, form the
                 chip index after 0, 1 and 2 chips with its wrap, form the
                 guard after 0, 1 and 2 chips, add the carrier increment,
                 form the five arm phases modulo the code length, wipe the
                 band sample
1      T0+1      add the slew step and select the chip by the carry, detect
                 the epoch, step the noise generator, decide dump, drop,
                 commit and dry-run epoch, look the arm chips up in the
                 window, form subcarriers, replicas and products, register
                 the event
2      T0+2      accumulate with saturation, write or drop the dump, write
                 the channel state back (sample, epoch and commit, then the
                 command, then the update), take the TIC snapshot
=====  ========  ===========================================================

The longest path found by Yosys on generic gates (``synth -noabc``, one engine)
is 32 cells, on the stage 0 arm phase. It has not been timed on SG13G2 cells.

Per channel the engine keeps the mode (idle, waiting for the start sample,
dry run, tracking), generation, carrier phase, increment and cycle count,
code chip, fraction, increment and length, slew remainder and pending slew,
arm offsets, modulation, band, noise generator state, the staged words of a
start or commit with the start sample and phase, the commit guard, the 14
accumulators with the blanked count and flags, the dump holding register and
the TIC snapshot.

Ports
-----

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

Timing
------

==========================================  ==================================
what                                        when
==========================================  ==================================
command or update taken in ``T0``           acts from sample ``n + 1``
``event_o`` for sample ``n``                clock ``T0 + 2``
update response                             3 clocks after it was taken
dump of sample ``n`` written                end of ``T0 + 2``
TIC snapshot of sample ``n`` written        end of ``T0 + 2``
``overrun_o``, ``saturation_o``,            clock ``T0 + 3``
``window_miss_o``
==========================================  ==================================

The update response carries sample ``n + 1``. Because ``event_o`` arrives in
``T0 + 2``, ``svr_code`` has one clock to present the new code's words in the
slot clock of sample ``n + 1`` after an event with ``committed`` set.

Rules settled here
------------------

The interface specification leaves the following open. The engine and its
reference model follow these rules.

1. **Start sample.** In sample ``n`` equal to ``START_SAMPLE`` only step 1
   happens. The channel loads carrier phase 0, carrier cycle count 0, the code
   phase ``START_CHIP.START_FRAC``, the staged words, the code length and the
   noise seed, and clears the remainder and any armed commit. The first advance
   is in sample ``n + 1``. A TIC snapshot of sample ``n`` shows the loaded
   state with ``running`` set. The event of sample ``n`` has ``valid`` set,
   ``chip`` equal to ``START_CHIP`` and no epoch. ``START_CHIP`` must be below
   the code length.
2. **Code length.** The engine takes ``length_next`` from the window presented
   in the slot clock of the start sample and in the slot clock of a commit
   epoch. A length field of 0 means 16,384 chips. A code has at least two
   chips.
3. **Dry-run epoch.** The first epoch after a start has ``epoch`` and
   ``committed`` set and ``dump`` clear, and it does not move the pending slew.
   Correlation starts with the next sample.
4. **Arms behind the prompt.** From a dry-run epoch or a commit epoch until the
   next epoch, an arm whose phase (prompt minus offset) falls below chip 0 has
   a zero replica and reads no window word. In the sample of a commit epoch the
   early arms still read the old code, modulo its length.
5. **Commit.** The code phase is not reset. The phase left by the wrap at the
   commit epoch (chip 0 or 1 and the fraction) continues as the phase of the
   new code. The carrier phase, the cycle count and the noise generator
   continue. The guard counts the chip boundaries the prompt crosses in the
   samples after the one in which the arm was taken, two in a sample that moves
   two, and saturates at 64. An epoch is a commit epoch when this count,
   including the crossings of its own sample, has reached 64. The dump of a
   commit epoch carries the old generation and words.
6. **Generations.** Start and stop commands carry the channel's new
   generation, which the engine copies. A commit adds one at its epoch. The
   generation field of an arm command is not used. Slews, immediate writes and
   loop updates taken in sample ``n`` are compared with the generation after
   step 5 of sample ``n``. An update is also compared after a start or stop
   taken in the same clock. A slew or update issued under the old generation
   and taken in the sample of a commit epoch is therefore dropped.
7. **One clock.** A command and an update taken in the same clock are applied
   in that order.
8. **Immediate writes.** ``CmdImmCarr`` takes ``words.carr_inc`` and
   ``CmdImmCode`` takes ``words.code_inc`` of the command.
9. **Slew arithmetic.** The pending slew and the remainder are 44-bit signed
   and saturate when added to. The pending slew moves into the remainder at
   every epoch of a tracking channel that does not commit, including an epoch
   whose dump is dropped.
10. **Noise generator.** The 15-bit state ``g`` is seeded with ``channel + 1``
    at the start sample. The chip ``p`` of a sample is ``g[14]``, where 1 means
    -1. After every sample whose advance crosses one or more chip boundaries,
    the dry run included, ``g`` becomes ``{g[13:0], g[14] ^ g[13]}``. The noise
    arm uses the pilot prompt replica times ``p``.
11. **Counts and flags.** The blanked count saturates at 65,535. The
    saturation flag is set when any accumulator clipped during the
    integration. The overrun flag is set by a dropped dump and cleared by the
    next dump that is written. A start or stop does not clear it.
12. **Idle channels.** From a stop, or from a start until its sample, the NCOs
    hold and events have ``valid`` clear. The snapshot of such a channel has
    zero chip, fraction, phase and cycle count, ``running`` clear and the
    current generation.
13. **Holding register.** The dump of sample ``n`` is dropped when the holding
    register is full in clock ``T0 + 1`` and no read of that channel is
    presented in that clock. A read presented in clock ``t`` empties the
    register at the end of ``t`` and returns its content of clock ``t + 1``.
    A dump written at the end of ``t`` is returned by that read, and the
    register is left empty.
14. **Window miss.** An arm whose window word is missing gets a zero replica.
    ``window_misses_o`` counts channel samples with at least one such arm. A
    late arm blocked by rule 4 is not a miss.
15. **Pulses.** ``overrun_o`` marks a dropped dump and ``saturation_o`` the
    close of an integration with the saturation flag set, written or dropped.
    Engines that fire in the same clock give one pulse.
16. **Missing channels.** A command for a channel the build lacks is taken and
    dropped. An update for it is answered with ``written`` clear.
17. **Offsets.** Offsets above 4,096 (one chip) are handled the same way up to
    8,191, as long as the window holds the words.

Verification
------------

The unit testbench (``dv/unit/corr``) drives ``svr_corr`` directly. A
sample-level reference model of one channel, written from the interface
specification and the rules above, runs beside every channel. A behavioral
window source builds each window from the model's code phase: the words
around the prompt, placed in the ring by word index, with the words behind
chip 0 left out after a start or commit and nothing presented outside
tracking. The bits past the end of a code are random.

Every clock the testbench checks each engine's event against the model, every
update response, every dump read and every snapshot read bit for bit, and the
three pulses. The run script also checks that ``a_no_overrun`` and
``a_window_word_present`` fire exactly as often as the model predicts drops and
misses, and that no other assertion fires.

=============  ==============================================================
test           contents
=============  ==============================================================
``bpsk``       BPSK(1) on every channel, loop updates, some of them stale
``start``      starts with their dry runs, restarts onto live channels with a
               held dump and a pending slew, a start chip at the end of the
               code, a start on a TIC sample, stops while waiting and tracking
``commit``     commits armed just after an epoch and inside the guard, a
               slew, an immediate write and an update in the commit epoch
               sample, stale writes after it
``slew``       slews of half a chip to four chips both ways, landing on, just
               before and just after epochs, and at the saturation limits
``blank``      blank bursts of up to 400 samples across dumps
``tic``        TICs every 20 to 40 samples, on an epoch and either side of it,
               on a commit epoch and on a dry-run epoch
``boc``        SinBOC(1,1), CBOC with and without the SinBOC option, BPSK(10),
               offsets of 0.5 and 1/6 chip and the largest offsets, commits
               to CBOC
``overrun``    withheld reads, drops and the overrun flag, a read one and two
               clocks after the slot clock of an epoch
``limits``     accumulator saturation with the sticky flag, and a whole
               integration blanked past the range of the count
``miss``       twenty samples of one channel without its window
``mixed``      random starts, stops, commits, slews, writes, updates and TICs
=============  ==============================================================

Run from the repository root::

  dv/unit/corr/run_corr.sh build/corr

It builds the testbench for 1, 2 and 16 engines (Verilator, ``--timing
--assert``) and runs every test with seed 1. All 33 runs pass. The checked
counts of the 16-engine build are below.

=============  ========  =====  =========  ========  =======  =====  ======
test           events    dumps  snapshots  updates   commits  drops  misses
=============  ========  =====  =========  ========  =======  =====  ======
``bpsk``       298,384   1,322  0          60        0        0      0
``start``      237,664   1,046  48         0         0        0      0
``commit``     562,432   1,835  0          570       288      0      0
``slew``       960,064   3,926  0          0         0        0      0
``blank``      283,552   1,100  0          20        0        0      0
``tic``        199,264   757    2,208      0         1        0      0
``boc``        145,456   831    0          0         48       0      0
``overrun``    162,496   433    0          0         0        174    0
``limits``     6,602,656 24,604 0          0         0        0      0
``miss``       84,592    311    0          0         0        0      20
``mixed``      206,800   757    1,152      129       29       0      0
=============  ========  =====  =========  ========  =======  =====  ======

The limits we know of:

* Codes of 16,384 chips (length field 0) are decoded but not simulated,
  because one period takes too long at test rates.
* The holding-register race of rule 13 is tested with reads one and two clocks
  after the slot clock only.
* Only seed 1 is run. The stage depth above comes from generic gates and has
  not been checked against SG13G2 timing.
