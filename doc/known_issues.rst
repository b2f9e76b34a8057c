Known issues
============

Each row is one open issue: a missed target, a check not yet run or not
passed, a feature not built as specified, or a weakness found by a test or
a review. Timing figures are the worst setup slack at the slow corner from
``make synth`` (``make -C syn synth UNITS=<unit>`` for one unit), plain and
after ``repair_design``.

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Issue
     - Where
     - Reason or figure
   * - The unit misses 98.208 MHz and its guide of 450,000 cells after two attempts.
     - ``svr_corr``
     - -7.320 ns plain (37,787 failing endpoints), -5.360 ns after repair, 988,673 cells, from ``make -C syn synth UNITS=corr`` on the RTL with the chip windows in the engines and the stage-2 write-back fields chosen in stage 1. One engine alone gives +1.707 ns in 41,246 cells. The log and netlist of that run show that the unit reached ABC flat despite ``SYNTH_HIER``, that ABC could not complete its buffering of the one 431,485-gate network, and that 519,894 of the cells are buffers. No module outside the engines is large. The worst plain path starts at an event slot flop that ``opt_merge`` had merged with the time pipeline of all sixteen engines (570 loads) and runs through the snapshot enable decode and 29 buffers into engine 0. The RTL now gives every engine its own kept copies of the time, command and update, and carries the snapshots on a ring. On that RTL ``make -C syn synth UNITS=corr`` gave -6.506 ns plain (17,732 failing endpoints) in 976,114 cells and 143,804 flops, and its repaired run had not finished. ABC again could not complete its buffering (508,189 buffers). The worst plain path now runs from the accumulator's holding-register write flag ``write_slot_q[0]`` into ``hold_q[0]`` of engine 12, the per-slot holding array that is still read behind a select. Before the windows moved: -6.423 ns plain and -4.366 ns after repair (773,132 cells).
   * - The unit meets 98.208 MHz only after repair and misses its guide of 100,000 cells as a word server.
     - ``svr_code``
     - -6.205 ns plain (230 failing endpoints, all register to register), +0.358 ns after repair, 197,133 cells, from ``make -C syn synth UNITS=code`` with the code SRAM banks registered straight from the macro outputs and the secondary length RAM read from a registered copy of the request. The worst plain path runs from that copy through the unbuffered 128-way read mux of the length RAM, and after repair from a code SRAM macro straight into its bank register. Before these two changes the unit gave -7.579 ns plain (374 failing endpoints, -4.143 ns register to register), -0.400 ns after repair, 199,217 cells, from ``make -C syn synth UNITS=code`` with the registered entry select, the per-engine selects of the live and current bits and the planned Gold start. The worst plain path runs from the secondary request port into the secondary chip RAM's address, and after repair from the code SRAM macro into the fetch word register. Before these changes the unit gave -7.525 ns plain (1,287 failing endpoints) and -0.583 ns after repair in 190,458 cells. The run before the loader's entry choice moved gave -10.786 ns plain (1,702 failing endpoints), -0.636 ns after repair (243 failing endpoints), 190,774 cells of which 104,481 are buffers. In both earlier runs the worst plain path ran from the lookup's decision stage through the live-bit select and the stamp compare into the unbuffered entry select (204 loads in the earlier run), and after repair from a Gold generator's waiting job through its start into the running word. The buffers sit one to a logic gate, so the cell count has to come down through less logic. The first word-server RTL gave -6.185 ns and -0.863 ns in 188,599 cells. With a chip window per channel the unit gave -6.689 ns and -1.700 ns in 793,399 cells.
   * - The unit misses 98.208 MHz and its guide of 150,000 cells after two attempts.
     - ``svr_loop``
     - -8.761 ns plain (2,807 failing endpoints), -2.288 ns after repair, 301,679 cells, from ``make -C syn synth UNITS=loop`` on the RTL whose filter loads every register that is read only in the next clock without an enable. The worst plain path runs from the register block's offset into the register answer, and after repair from the first into the second stage of an FLL gain multiplier. The run before gave -8.528 ns plain (3,831 failing endpoints) and -2.459 ns after repair in 301,302 cells, with its worst plain path from the stage bit of ``i + 43`` (558 loads, with the filter's step register merged into it) into the filter's base word. The three runs before that gave -9.608 ns and -4.339 ns, -9.155 ns and -5.146 ns, and -11.528 ns and -6.177 ns after repair.
   * - The unit is over its cell guide.
     - ``svr_ctx``, ``svr_lock``, ``svr_fft``
     - ctx 134,638 cells against 70,000, lock 165,824 against 100,000 and fft 250,925 against 200,000 (``make -C syn synth UNITS=<unit>``). About 55 % of the ctx and lock cells are buffers, which were not traced.
   * - The unit meets 98.208 MHz with little margin.
     - ``svr_fft``
     - +0.044 ns plain, +0.117 ns after repair (250,925 cells), in the sum stage of a rotator product behind span 2^12. The registered -j flag of span 2^6 still drives 91 loads (+0.184 ns plain).
   * - The plain netlist misses 98.208 MHz. The repaired one meets it.
     - ``svr_lock``
     - -6.244 ns plain (1,035 endpoints), +0.032 ns after repair (165,824 cells, against 100,000 planned), from the registered channel offset of the register block into the settings words (plain) and into the channel report RAM's write buffer (repaired).
   * - The plain netlist misses 98.208 MHz. The repaired one meets it.
     - ``svr_acq``
     - -5.544 ns plain (the read pointer of the input FIFO), +0.208 ns after repair (87,664 cells).
   * - The plain netlist misses 98.208 MHz. The repaired one meets it.
     - ``svr_dfe``
     - -0.958 ns plain (39 failing endpoints, a multiplier operand register into the partial products), +0.274 ns after repair (77,138 cells), at the reset pole of 7.
   * - The whole default build misses 98.208 MHz and its budget of 1,300,000 cells.
     - ``svr_top``
     - ``make synth FULL=1`` was not run on this tree. Its last run (main at ``32ed358``, before the word server, the engine windows and the register slices) gave -18.638 ns plain, 75,097 failing endpoints, 2,613,384 cells and 104 SRAM macros, and its repaired run did not finish in 80 minutes. The worst path between units was then -6.956 ns plain, from the host's register request (175 loads) into the loop's view RAM enables. Every unit now takes its request from a register slice. The unit counts of this tree add up to 1,233,419 cells without host and corr.
   * - No unit of the layout build has been routed, so there is no routed net count, router DRC count or signoff slack at either corner.
     - ``svr_rsmp``, ``svr_host``
     - ``make pnr UNITS=rsmp`` and ``make pnr UNITS=host`` were stopped after 26 to 27 minutes of global routing, still in the router's pin access (11,522 pins and 1,000 of 1,822 unique instance patterns of host analysed), on a machine at a load of 17 to 34. The macro placer could not put the SRAM pins on the routing tracks (MPL-0002) and the router reports pins with no access on the grid (DRT-0418). After clock tree synthesis the flow gave +0.008 ns setup and +0.200 ns hold (rsmp, 28,866 cells) and +0.037 ns and +0.200 ns (host, 32,497 cells), worst of both corners on placement parasitics. The summary step of ``make pnr`` (``syn/pnr/report.tcl``) has therefore not run on a routed unit.
   * - ``make pnr`` has not been run on eight of the ten units.
     - ``svr_dfe``, ``svr_ctx``, ``svr_acq``, ``svr_corr``, ``svr_code``, ``svr_lock``, ``svr_fft``, ``svr_loop``
     - Not run for time. corr, code, lock, fft and loop are past 40,000 cells each at the layout build (50,250 to 109,283 generic cells).
   * - Reset removal is not checked at the unit boundary.
     - ``syn/pnr``
     - Paths from ``rst_n`` are false for hold in ``make pnr``. A unit run launches the reset from an ideal clock, and a first run of host with removal timed stayed at -0.846 ns on the reset pins after more than 3,000 hold repair iterations. Removal needs a run of the block, where the synchronizer and the units share one clock tree.
   * - No synthesized netlist has run a top-level test, and the reset check from unknown state has run on the ``svr_rsmp`` netlist only.
     - ``svr_top``, ``dv/gate``
     - ``make gate`` now keeps ``svr_top`` and each unit as modules of the netlist, so the testbench reaches the reseed, update, immediate-write and engine-event handshakes by name through ``dv/gate/svr_top_gate.sv``. Verilator takes the kit's cell models with their specify blocks stripped (a flop, a scan flop with set and reset, and a mux were checked on their own). The synthesis of the small build (``make -C syn gate-netlist``) has not finished. Three runs on the shared machine did not leave generic synthesis. The first was stopped with its shell after 35 minutes, and the second was killed by the kernel's out-of-memory killer after about 55 minutes at 2.5 GB resident. The third ran at nice 15 at a load of 20 to 45 with no free memory left on the machine. It got only 15.5 minutes of processor time in 62 minutes, reached the ``opt`` loop after ``techmap`` in ``synth`` at 2.5 GB resident, and was then stopped to give its memory back to the other jobs on the machine. It needs a run on a quieter machine. So neither the reset check nor ``regs`` or ``track_bpsk1`` has run on the netlist, and the figures of the earlier check on ``svr_rsmp`` (``make -C dv/gate reset TOP=svr_rsmp``) stand.
   * - The gate-level runs leave out timing, unknown values in the top-level tests, traffic in the reset check, and the default and layout builds.
     - ``dv/gate``
     - The cell models are run without their specify blocks, so no timing is simulated. Verilator runs two-state, so unknown values are checked only by the Icarus reset check, whose inputs are held at zero. The SRAM macros are the testbench models of ``dv/macros``.
   * - ``make pnr`` does not run KLayout's DRC or LVS of the kit.
     - ``syn/pnr``
     - The DRC figure is the detailed router's own count.

Search
------

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Issue
     - Where
     - Reason or figure
   * - At 40 dB-Hz the Doppler of one aligned 1 ms block can still land outside the first loop's pull-in range of 1/(4T).
     - ``svr_acq``
     - Found with the search model on synthesized L1 C/A signals, not by a make target. Of 36 searches at 40 dB-Hz with ``ncoh`` = 2 over offsets across a row, 26 found the peak, their Doppler errors were 129 Hz rms, and one was 260 Hz off. One 1 ms block at 40 dB-Hz allows no better than about 0.12 bin rms, so more aligned blocks would be needed.
   * - After a handoff from a search that spanned several code periods, prompt power over three dumps at 45 dB-Hz is 1.61 times the early power, not twice, and the early power is 3.3 times the late power. A host start on the truth over the same dumps shows the same.
     - RF scene
     - ``make -C dv/top test``: ``wide:search_periods``, a known failure. The RF noise seed is a parameter of the build, so seeds 2 and 48 give the same dumps, seed 1 nearly the same and seed 3 starts three samples later. With the code-phase fraction at the triangle's vertex the prompt starts 0.027 chip behind the true code phase, but the three dumps (seed 48) fit a prompt about 0.16 chip behind the correlation peak, with E and L amplitudes of 0.76 and 0.43 of P. A plain start on the truth of the same scene (``+plain_start``, dumps at samples 45,878 to 111,350) gives P/E 4.8 and E/L 0.82, and plain starts 0.1 chip behind and ahead of the truth give E/L 2.0 and 0.43. So the front end, the RF model's chip timing, the arm spacing and the start phase rule put the peak on the truth at the start of the scene, and the offset is not there. The 1 ms handoffs of ``search_l1`` land 0.025, 0.036 and 0.074 chip behind the truth. Host starts on the truth and 0.027 chip behind it, run beside the handoff on the same dumps (``+plain_beside=-27``, seeds 48 and 3), give the same powers (E 2.29e9, P 4.23e9 and L 7.26e8 on the truth, E/L 3.2), so the handoff is not the cause. A plain start on the truth at sample 340,000 with no search before it (``+plain_start +plain_start_at=338000``, seed 48) gives dumps ending at samples 405,973, 438,709 and 471,445. The first is the last dump of the handoff run and has E/L 2.3 there too, the next two have E/L 0.59 and 0.22, and over the three the channel passes with E 1.43e9, P 4.74e9 and L 1.73e9. So the truth and the signal agree late in the scene as well, and the excess belongs to the noise of the three dumps after the handoff. Because the noise is fixed by the build, every test seed meets that realization, and the check cannot pass there for a channel placed exactly on the truth. Drawing the RF noise from the test seed, or judging the handoff over more dumps or by its phase against the truth, would make the check meaningful. Neither was done in this release.
   * - The aligned block of the revisit may hold a data bit edge.
     - ``svr_acq``
     - Codes shorter than the block (GPS C/A at 2 or 4 ms) start a block on a code epoch, not on a bit edge.
   * - A strong CW tone can saturate a search frame.
     - ``svr_acq``
     - The best masks depend on the input level. The record flags the saturation.
   * - The neighbour-row choice ``>`` in place of ``>=`` is not caught.
     - ``svr_acq``
     - Equal neighbours do not occur in the synthesized signals, and no test makes them.
   * - The 4,096-word delay line of span 2^13 maps to four 4096 x 16 macros.
     - ``svr_fft``
     - Shape rule of the RAM wrapper.
   * - The delay lines run every clock, also with no frame in flight.
     - ``svr_fft``
     - Power only.
   * - Round-half-up biases a few bins when early stages shift and later ones do not.
     - ``svr_fft``
     - 91 LSB in one bin against a bound of 360 (mask ``0x5555``, 32,768 points). Rounding to even would remove it.

Front end
---------

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Issue
     - Where
     - Reason or figure
   * - A channel on band 1 of the two-tone scene (gain code 11, both notches on their tones) can still lose code lock at the reset pole of 7. It kept lock at seeds 43 and 44 and lost it at seed 45.
     - ``svr_dfe``
     - ``make -C dv/top test``: ``two:notch_cw``, a known failure. The runs were made on the ``two`` build with ``+notch_pole=7`` before the reset pole changed to 7, which the test now writes by default. At seed 45 the channel drifted 0.214 chip from the true code phase at sample 370,426, and its early power ended 1.5 times lower than the prompt power. At a pole of 6 seeds 43 and 44 kept the code within 0.2 chip but failed the prompt-power check (prompt 1.7 and 1.8 times the early power), and at the old pole of 4 the channel lost its code after about 17 ms. The two notches sit inside the C/A main lobe (at -420 and +770 kHz) and not symmetric about the carrier, so they move the code loop's null. A bit-exact numeric study of the front end (not a make target) found the early and late powers of the exact code 23 % apart at a pole of 4 and 7 % apart at 6. Band 1 also loses about 5.6 dB of C/N0 to the port's rounding noise (0.289 LSB rms against 0.178 LSB of noise at gain code 11), which no notch setting recovers, and gain codes 13 and 15 gained 1 dB or less in the study while code 17 clipped the tones.
   * - The C/N0 estimate of the channel on band 1 of the two-tone scene reads 1.9 to 10.7 dB-Hz, with 48 dB-Hz at the port.
     - ``svr_dfe``, ``svr_lock``
     - ``two:notch_cw`` at seeds 43 to 45 with a pole of 7. At seeds 43 and 44 the prompt power of that channel was 2.5 to 3.4 times its early and late powers, which puts the C/N0 near 40 dB-Hz, so the estimate is wrong on this band. At gain code 11 the notched signal is about 0.5 level rms at the requantizer, whose carried error then dominates the bus. The cause has not been traced. The channel under the single notch of band 0 reads 43.4 to 44.9 dB-Hz at a pole of 7, against 41.8 dB-Hz at 4.
   * - Two equal tones far apart take longer to settle than the two-tone bound of the "Settling" section, which holds for its own scene only.
     - ``svr_dfe``
     - In the bit-exact numeric model (one seed each, not in a test), tones at +5 and -3 MHz settled by sample 69,250 and tones at +300 and -100 kHz by 44,250, against 29,750 for the specified scene. The second notch first falls on the same tone as the first and is pushed off it only as the first notch takes the tone out.

Verification
------------

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Issue
     - Where
     - Reason or figure
   * - The C/N0 estimate misses its 1 dB bound on BPSK(1) at 35, 40 and 45 dB-Hz.
     - ``svr_lock``
     - ``make test`` (``dv/top``), known failures ``small:cn0_35`` (0.31, 0.63 and 1.12 dB low), ``small:noise_bpsk1_40`` (1.03, 0.52 and 0.27 dB low) and ``small:noise_bpsk1_45`` (1.28, 0.72 and 0.70 dB low), means from 0.1 s after the start over 100 to 150 dumps, with the lock filters starting from zero. SinBOC(1,1) reads 0.23 to 0.66 dB low at 40 and 45 dB-Hz, within the bound. In the last clean-clone CI run, over the shorter forms (80 and 70 dumps), the three channels read 0.12, 0.95 and 0.58 dB low at 35 dB-Hz, 0.99, 0.54 and 0.22 at 40 and 1.31, 0.84 and 0.64 at 45, so ``cn0_35`` and ``noise_bpsk1_40`` passed at the bound and stay on the known list. Over 2 s on the tree before the zero-start filters (``make targets`` command lines), BPSK(1) read 1.21 to 1.33 dB low at 40 dB-Hz and 1.36 to 1.43 dB low at 45 dB-Hz, and SinBOC(1,1) 0.61 to 0.96 dB low. Every record agrees with the reference model, so the block follows the specified estimator. A bit-exact numeric study of the specified chain (not kept as a check: 4-bit port at 2 LSB rms, DC-free, requantization at the reset scale, 16-phase wipe-off, the noise arm with its PN, exact code and carrier, the filters and the table logarithm, 8 noise seeds of 250 dumps) puts the mean estimate at 0.14, 0.20 and 0.29 dB low at 35, 40 and 45 dB-Hz, from the requantization and the signal that leaks into the noise arm (about 1/1023 of its power). The remaining loss of about 1 dB on BPSK(1) therefore lies outside the estimator, in the tracking or in a front-end condition that the study leaves out. Runs of ``noise_bpsk1_45`` (seed 52) and ``noise_boc11_45`` (seed 54) with ``+target_run_ms=120``, stopped after about 80 dumps a channel, were made with a correlator added to the testbench for the runs, which correlates the bus samples with the RF truth's code and carrier and forms its own noise arm from independent random chips. The gain settled at code 33. On BPSK(1) the three channels' powers put the block's C/N0 0.85 to 1.14 dB low. Of that, the truth correlator's C/N0 was 0.4 to 0.6 dB low (front end and about 0.25 dB of scatter), the block's prompt signal power was 0.22 to 0.28 dB below 64 times the truth correlator's (0.13 dB of it from the 16-phase table, with mean code errors of -0.006 to +0.015 chip and rms 0.010 to 0.018 chip), and the noise arm's power was 0.09 to 0.50 dB above 64 times the truth correlator's noise arm. On SinBOC(1,1) the block read 0.09 to 1.05 dB low with the noise arm 0.75 dB below to 0.63 dB above. The front-end share is larger than the numeric study's 0.1 dB and the noise-arm excess is near the scatter of 80 dumps, so neither is settled.
   * - On pure noise at the reset lock settings, the lock testbench sees more code lock declarations than the specification's Monte Carlo figure.
     - ``svr_lock``, ``dv/unit/lock``
     - Runs of the noise case outside ``make``, without coverage: 0, 1 and 1 code lock declarations in 603 starts of 100 dumps on 3 engines (seeds 1 to 3), 0 in 624 on 16 engines (seed 2), and no phase lock. At the specified 2 x 10^-5 per start, two declarations in 2,433 starts has a probability below 10^-3. The one on seed 2 is channel 1 at its 37th dump with ``fp`` 23,246,612 and ``fn`` 7,698,468 (ratio 3.02), and the unit matches the reference model there. The testbench's Gaussian noise has not been compared with the Monte Carlo's, so we do not know which of the two is off. The case allows two declarations and passes.
   * - The full-length target runs have not been run on this tree.
     - targets
     - The runs of ``make targets`` (the command lines of ``TARGET_FULL`` in ``dv/top/Makefile``, on the plain ``small`` build) were run on the tree before the word server, the engine windows, the register slices and the front-end and lock changes, and were not repeated after them. Two runs of ``make targets`` on this release ended without a result. The first stopped after about 45 minutes when the shared machine ran out of memory. The second was stopped after 80 minutes, when its code-noise runs had reached about 88 ms of their 2,150 ms on a machine at a load of 20 to 40 with no free memory, because it could not finish within the time left for the release. There they met the code-noise and main-peak targets (README, "Measured results"). Each code-noise run took about 3.4 hours of one core on a shared machine. ``make test`` runs the short forms on this tree. The design review's B_L = 2 Hz over 5 s is not run.
   * - No test reads the ring threshold interrupt with a threshold of 0 after the host has already read the record that fired it.
     - ``svr_host``
     - Found by reading the RTL. The interrupt fired when a publish met an unread count of zero, which a host that writes ``RD_INDEX`` in the clock after the publish can make, although ``THRESHOLD`` 0 acts as 1. The fix (one ``threshold_met`` term for the interrupt and ``IRQ_RAW``) passes ``make -C dv/unit/host test``, which does not make that timing.
   * - The code unit is under no formal proof.
     - ``svr_code``
     - Not yet written. ``make -C dv/unit/code test MACROS=1`` passed all 13 runs on the SRAM macro models, before and after ``svr_code_loader`` and the registered SRAM banks, with the same counts in every run as on the flop RAMs.
   * - A Gold start at the minimum lead on the three channels of one engine has about 16 clocks to spare.
     - ``svr_code``, ``svr_corr``
     - The margin was about 18 clocks before the lookup's job clock and the Gold start plan each added a clock to the first word of the burst. The 16 clocks are counted from the RTL and were not measured. It fits only because the engine asks for every pending word 0 before any word 1, which the engine's separate queues for words 0 and 1 now enforce (correlator unit test ``goldstart``). A generator at four chips per clock would remove the rule.
   * - Parts of the context unit testbench's cases have no top-level counterpart checked by the reference model.
     - ``svr_ctx``
     - The unit testbench takes its expected values from its stub. The top level does not reach: a TIC that finds the collector busy (``test_tic_busy``), overruns and saturation (``test_flags``), sync messages (``test_sync_and_lock``), a late handoff (``test_handoff``), loop slews in flight at a reset, and bits 47:32 of the ``SAMPLE_HI`` latch, which need 2^32 samples (``sample_hi_latch`` checks the latch at zero). Loop slews that meet a stop are checked by ``slew_behind_stop``, where the specification allows either outcome and the model bounds ``SLEW_DROPS``, and an old epoch or a commit epoch between a start's take and its application by ``start_fence``. The test plan maps every case.
   * - The context unit testbench's engine stub refuses commands at random, which ``svr_corr`` never does, so the assertion that no start or stop waits for an engine in a TIC sample is exercised only in the ``prompt`` mode of ``test_tic_start_split``.
     - ``dv/unit/ctx``
     - By reading the stub.
   * - The top-level model takes each reseed of ``svr_ctx`` at the handshake it sees, so the specified clock of a commit's reseed is checked only in the context unit testbench.
     - ``svr_ctx``, ``dv``
     - The model does not predict the reseed schedule yet. ``commit_reseed`` checks that the commit's reseed comes in the same clock with the loop queue idle and busy, and the live verdict of the dump against the model, not the clock itself. The clocks of start and stop reseeds are checked against the take of the ``CONTROL`` write by ``start_reseed_clock``.
   * - The loop pipeline proof is not decided after two attempts, so ``make formal`` fails.
     - formal
     - ``svr_loop.pipe`` (k-induction, k = 6, record and datapath cut, 3,600 s) passed its base case, and its induction step passed steps 6 to 3 and then stayed in step 2 for 40 minutes until the time-out, with no counterexample. The earlier attempt, without the invariants, reached depth 30 of 67 under ``abc bmc3`` in 900 s, and ``abc pdr`` proved none of the properties in 11 to 18 minutes. The invariants hold in the loop twin of ``make -C formal sva`` at 256-clock spacing, and the run without spacing was not repeated with them. Both runs were on the loop with its write-back at ``i + 50`` and neither was repeated at ``i + 51``. ``make formal`` is not part of ``.ci/run``.
   * - The loop's record time is a bounded check from reset, and it did not reach its depth.
     - formal
     - ``svr_loop.record`` runs ``abc bmc3`` to depth 67 (``StLast + 2`` of the loop at ``i + 50``) with the record buffer in the model. It reached depth 55 in about 16 minutes with no violation and timed out at 1,440 s.
   * - The loop queue proof can run past the 900 s time-out of ``make formal`` on a loaded machine.
     - formal
     - It passed in 237 s on this tree. Earlier runs took 648 s to 967 s beside other jobs at a load of 45 to 60.
   * - The record-path proof runs at 4 slots and 2 bursts in flight.
     - formal
     - The default build's 128 slots and 8 bursts rest on the argument in the formal proofs note and on the invariants, which every host simulation checks. The same proof at 8 slots and 4 bursts was not decided in 10 minutes.
   * - Eight of the 43 cover points are not hit by the instrumented runs of ``make test``.
     - ``dv/top``
     - ``make coverage`` counts 35 of 43 and lists the other eight in ``dv/cover_unreached.tsv``, each with its reason, and fails if a listed point is hit or an unlisted one is missed. The SinBOC(1,1) and CBOC hardware-loop points and the slip point are hit only by runs on uninstrumented builds (the plain ``small`` build of the long E1 runs and the two-band build). No instrumented run saturates an accumulator, gets DECERR, loses a measurement or search record, or has a ring setting refused.
   * - The slowdown of the instrumented top-level build was not measured.
     - ``dv/top``
     - The plain ``small`` build for the comparison was stopped because the shared machine ran out of memory. The target runs stay on the plain build, so the slowdown touches only the short runs.
   * - The equivalence argument of mutant 20 (the reset value of ``parity_q`` in ``svr_fft_stage``) was written on the stage before its first-sample gate was dropped, and has not been checked again.
     - ``dv/mutants``
     - The mutant survives in ``make mutants`` and counts as equivalent by its written argument. ``python3 scripts/mutants.py equiv --ids 20`` leaves 2 of 669 cells unproven, which the row itself says of the earlier stage, because the induction starts from matching registers.
   * - Mutant 40 is waived by an argument, not a proof.
     - ``dv/mutants``
     - The fault swaps the two registers of each Gold pair as whole units, and the chip is the exclusive or of both outputs, so the words are unchanged. ``scripts/mutants.py equiv --ids 40`` cannot elaborate the unit, because it reads only the packages and the common library and not the other code modules, and a hand-made run with those modules stopped at its 900 s time-out before the proof.
   * - ``.ci/run`` runs at about the hour aimed at, with no margin.
     - CI
     - The last clean-clone run (commit ``b99d489``) spent 27 s in lint, 18 s in elaboration and 2,716 s in ``make test`` (12,094 run-seconds of top-level runs), and stopped at ``make coverage``, whose exclusion list still named the RAM shape package. With the row removed, ``make coverage`` on the same data passed and ``make mutants`` took 546 s, so the whole run comes to about 3,620 s with the package installation, with a ``wide`` build and two runs beside it. The CI run of the earlier release took 3,298 s and our clean-clone runs of that tree 3,970 s and 4,152 s beside other jobs. The longest top-level runs (``main_peak``, ``side_peaks``, ``cn0_35`` and the four code-noise runs, 583 to 742 s) start after the ``small`` build, and the design's own evaluation takes about 85 % of a run's time (``perf`` on ``track_hw_bpsk1``), so the remaining levers are the length of the long tracking runs in CI and the compile options of the top-level builds.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Issue
     - Where
     - Reason or figure
   * - A module is past the size at which a module is split.
     - ``svr_loop``
     - ``svr_loop.sv`` holds about 670 lines of logic (blank lines, comments and assertions left out), against about 600. The loop's record assembly went into ``svr_loop_recorder`` (about 205 lines), but its instance connects the 32 entry fields that the beats read, one line each, which takes back about 45 lines. Moving the fields that only the record reads into the recorder would save about 35 more, and was not done because mutant row 18 finds its line in ``svr_loop.sv`` by its text.
   * - The context unit keeps every channel's state in its own block of flops, read one channel at a time through 48-way selects.
     - ``svr_ctx``
     - Found by reading the RTL. Each ``svr_ctx_chan`` holds about 115 bits (``svr_chan_state_t``, with the 48-bit start sample), and the register reads, the reseed choice, the dump information and the TIC epoch each select one channel through an AND-OR tree driven by one-hot registers. The state that only host operations and reseeds touch would go into a 48-word two-port RAM, with the engine events applied as a read-modify-write in the channel's slot. The unit is at 134,638 cells against 70,000.
   * - The lock unit keeps several per-channel values in flop arrays read one channel at a time.
     - ``svr_lock``
     - Found by reading the RTL. The search results and requests (``svr_lock_search``), the lock set of each channel (``svr_lock``), the phase and code lock flags (``svr_lock_detect``) and the reported flags (``svr_lock_regs``) are read through 48-way selects. The held-slot check compares every channel's held slot against every code slot in each clock. The lock flags could move into the detector word, the lock set could travel with the loop's entry, and the held check could become a holder count per code slot. The lock design note lists the lock flags as flops.
   * - Some handshakes and parameters of the resampler have no check.
     - ``svr_rsmp``, ``svr_host``
     - Found by reading the RTL. The filter's ``valid_s2 |=> valid_s3`` assertion cannot fail, because the stage register copies its input without a condition. No assertion checks that every taken capture gives one ``cap_done_o``, and the lead-time and history bounds of the capture (the reciprocal's 35 clocks inside the 60-clock lead, ``LeadSamples`` of at least ``Taps``) are checked only at run time or not at all. The AXI4-Lite slave has no assertion that its inputs hold their payload until taken (the testbench's host checks its own outputs). ``play_ready_o`` depends on ``cap_valid_i`` in the same clock, which the capture-first rule needs and which takes part of the budget of the search engine's port.
   * - The current and live bits of the 48 channels' code assignments are flops read one channel at a time.
     - ``svr_code``
     - Each engine forms the next state of its three channels' bits, and the lookup and the loader read them through a 3-way select by slot and then a select by engine, which is still a select over every channel's flops. Keeping them in the assignment row RAM would need a row write on each commit, which meets the lookup's and the loader's accesses of the same row (``doc/design/code.rst``). Having each engine send its channel's bits with the request, as part of the slot state it already keeps, would remove the select and was not done.
