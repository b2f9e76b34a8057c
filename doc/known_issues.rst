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
   * - The unit misses 98.208 MHz after repair and its guide of 450,000 cells.
     - ``svr_corr``
     - ``make -C syn synth UNITS=corr`` on the unit as one engine and the routing around its sixteen instances gave +2.240 ns plain with no failing endpoint, and -1.587 ns after ``remove_buffers`` and ``repair_design`` (384 failing endpoints, 24 in each engine) in 529,202 cells and 145,596 flops. The failing path runs from the NCO's slew clamp flag into the stage-1 write-back selects. After the ABC buffers are removed that flag drives 141 loads and the NCO's chip carry 47, and the repair buffered neither. One engine is 32,774 cells after repair, so sixteen come to 524,384 against a guide that allows about 28,000 each. The holding-register enables (two copies per slot, the second kept apart from the first by its polarity and reset value because ``opt_merge`` merges identical flops) and the dump reads still drive a few hundred loads each and break the slew and fanout limits, which the repair does not buffer before placement. The run before the window stopped skipping held words gave the same slacks in 531,970 cells. The run before the accumulator's dump flag had a register of its own gave -3.337 ns after repair from a holding enable into the event port, and the run before the earlier window change +2.233 ns and -1.806 ns in 521,640 cells. A first run with the holding register checked in stage 2 gave -11.936 ns after repair, behind a write decode of 326 loads that the repair left unbuffered. The flat unit before gave -7.320 ns plain and -5.360 ns after repair in 988,673 mapped cells.
   * - The unit meets 98.208 MHz only after repair and misses its guide of 100,000 cells.
     - ``svr_code``
     - -0.700 ns plain (64 failing endpoints, all register to register), +0.358 ns after repair, 193,404 mapped cells and 19,076 flops, from ``make -C syn synth UNITS=code`` on the RTL whose engines keep the channels' entry state and send it with their word requests, whose secondary lengths are read through a registered one-hot select and whose in-use check copies its word down two registers. That run used the earlier repair step (``repair_design`` without ``remove_buffers``), and the count after ``remove_buffers`` and ``repair_design`` was not taken. The worst plain path runs from a Gold generator's job load into the lookup's credit count, and after repair from a code SRAM macro into the fetch read register. Before, the unit gave -6.205 ns plain (230 failing endpoints, all register to register), +0.358 ns after repair, 197,133 cells, from ``make -C syn synth UNITS=code`` with the code SRAM banks registered straight from the macro outputs and the secondary length RAM read from a registered copy of the request. The worst plain path runs from that copy through the unbuffered 128-way read mux of the length RAM, and after repair from a code SRAM macro straight into its bank register. Before these two changes the unit gave -7.579 ns plain (374 failing endpoints, -4.143 ns register to register), -0.400 ns after repair, 199,217 cells, from ``make -C syn synth UNITS=code`` with the registered entry select, the per-engine selects of the live and current bits and the planned Gold start. The worst plain path runs from the secondary request port into the secondary chip RAM's address, and after repair from the code SRAM macro into the fetch word register. Before these changes the unit gave -7.525 ns plain (1,287 failing endpoints) and -0.583 ns after repair in 190,458 cells. The run before the loader's entry choice moved gave -10.786 ns plain (1,702 failing endpoints), -0.636 ns after repair (243 failing endpoints), 190,774 cells of which 104,481 are buffers. In both earlier runs the worst plain path ran from the lookup's decision stage through the live-bit select and the stamp compare into the unbuffered entry select (204 loads in the earlier run), and after repair from a Gold generator's waiting job through its start into the running word. The buffers sit one to a logic gate, so the cell count has to come down through less logic. The first word-server RTL gave -6.185 ns and -0.863 ns in 188,599 cells. With a chip window per channel the unit gave -6.689 ns and -1.700 ns in 793,399 cells.
   * - The unit misses 98.208 MHz after three attempts, and its cell count after fanout repair has not been taken.
     - ``svr_loop``
     - -8.603 ns plain (2,012 failing endpoints), -1.291 ns after repair (349 failing endpoints), 285,915 mapped cells before fanout repair, of which 157,509 are buffers, from ``make -C syn synth UNITS=loop`` on the RTL with the gain products in carry-save form (``svr_loop_mul``) and the register answer's field decoded a clock early. No gain multiplier and no register answer path is among the failing endpoints. The worst plain path runs from the filter state RAM's read enable into its seven macros. After repair the worst paths are the coherent sum (-1.291 ns, from the negate bit through the add to the stored sum), a CORDIC iteration (-1.025 ns) and the coherent sum RAM's read address (-0.851 ns). The count after ``remove_buffers`` and ``repair_design`` that the guide of 150,000 cells is set against was not available in ``make synth`` for this run. The run before gave -8.761 ns plain (2,807 failing endpoints) and -2.288 ns after repair in 301,679 cells, with its worst paths from the register block's offset into the register answer and inside an FLL gain multiplier. The runs before that gave -8.528 ns and -2.459 ns, -9.608 ns and -4.339 ns, -9.155 ns and -5.146 ns, and -11.528 ns and -6.177 ns after repair. A further attempt on the coherent sum (sum and difference both formed, the chip sign choosing), the CORDIC steps (both directions formed), earlier registered read addresses and a filter state RAM split in two gave -39.338 ns plain and, with ``repair_design`` alone, -16.237 ns after repair on an intermediate revision whose registered previous-prompt read address drove 864 selects of a flop RAM's read mux from one flop. That register was taken out again, and the coherent sum (-3.689 ns) and the CORDIC's first step (-1.584 ns) measured worse than before, while ABC moved logic the change did not touch by up to 3 ns. The revision without that register passed the loop unit bench and three top-level runs but was not synthesized, so it was not taken into the tree, and the RTL here is the one of the -8.603 ns and -1.291 ns figures.
   * - The unit is over its cell guide.
     - ``svr_ctx``, ``svr_lock``, ``svr_fft``
     - ctx 111,034 cells against 70,000 (mapped count, on the RTL with the channel banks and the last start sample in the staging RAM), lock 165,824 against 100,000 and fft 250,925 against 200,000 (``make -C syn synth UNITS=<unit>``). About 55 % of the ctx and lock cells are buffers, which were not traced.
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
     - ``make synth FULL=1`` was not run on this tree. Its last run (main at ``32ed358``, before the word server, the engine windows and the register slices) gave -18.638 ns plain, 75,097 failing endpoints, 2,613,384 cells and 104 SRAM macros, and its repaired run did not finish in 80 minutes. The worst path between units was then -6.956 ns plain, from the host's register request (175 loads) into the loop's view RAM enables. Every unit now takes its request from a register slice. The unit counts of this tree add up to 1,214,126 cells without host and corr.
   * - No unit of the layout build has been routed, so there is no routed net count, router DRC count or signoff slack at either corner.
     - ``svr_rsmp``, ``svr_host``
     - ``make pnr UNITS=rsmp`` and ``make pnr UNITS=host`` were stopped after 26 to 27 minutes of global routing, still in the router's pin access (11,522 pins and 1,000 of 1,822 unique instance patterns of host analysed), on a machine at a load of 17 to 34. The macro placer could not put the SRAM pins on the routing tracks (MPL-0002) and the router reports pins with no access on the grid (DRT-0418). After clock tree synthesis the flow gave +0.008 ns setup and +0.200 ns hold (rsmp, 28,866 cells) and +0.037 ns and +0.200 ns (host, 32,497 cells), worst of both corners on placement parasitics. The summary step of ``make pnr`` (``syn/pnr/report.tcl``) has therefore not run on a routed unit.
   * - ``make pnr`` has not been run on eight of the ten units.
     - ``svr_dfe``, ``svr_ctx``, ``svr_acq``, ``svr_corr``, ``svr_code``, ``svr_lock``, ``svr_fft``, ``svr_loop``
     - Not run for time. corr, code, lock, fft and loop are past 40,000 cells each at the layout build (50,250 to 109,283 generic cells).
   * - Reset removal is not checked at the unit boundary.
     - ``syn/pnr``
     - Paths from ``rst_n`` are false for hold in ``make pnr``. A unit run launches the reset from an ideal clock, and a first run of host with removal timed stayed at -0.846 ns on the reset pins after more than 3,000 hold repair iterations. Removal needs a run of the block, where the synchronizer and the units share one clock tree.
   * - No synthesized netlist has run a top-level test.
     - ``svr_top``, ``dv/gate``
     - ``make gate`` synthesized the small build with its unit boundaries kept (``make -C syn gate-netlist``, about 30 minutes at nice 10 beside a CI run, a netlist of about 100 MB) and ran the reset check from unknown state in Icarus, which passed: all 10 checked outputs known within 270 clocks of reset, ``m_axi_wdata`` (a payload) unknown. The Verilator build of ``regs`` and ``track_bpsk1`` around that netlist, after ``dv/gate/svr_top_gate.sv`` gained the register-slice and time probes that the context tests read, was still in Verilator's front end after 40 minutes at 8 GB and was stopped at the release. The summary line of ``make -C syn gate-netlist`` fails, because ``syn/area.py`` refuses the ``$scopeinfo`` cells that the kept hierarchy leaves in the netlist.
   * - The secondary-code RAM of the code unit is read at a partly unknown address after reset.
     - ``svr_code``
     - Found by the reset check of ``make gate``: the macro model of the first secondary reader's RAM reports an access with address ``xxX`` on port B in every clock after reset (272 reports in 270 clocks). The read runs every clock from a request register that is not reset. The data is not used until a request is valid, so no wrong value reaches a port, but the RAM is enabled with an unknown address. Not changed in this release.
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
   * - The E1 search misses its 33 ms target from the capture.
     - ``svr_acq``, ``svr_rsmp``
     - ``wide:search_time_e1`` (its time verdict on the known list) writes the record 3,833,682 clocks (39.04 ms) after ``T_cap`` and 31.04 ms after the last captured sample. The search captures 8 ms (the 4 ms block and one more code period for the revisit) before the sweep starts, and the 81 rows alone take 81 x 32,768 clocks (27.03 ms) at one point per clock. The 4 ms block, one signal frame, the rows and the revisit's two frames, five rows and drains come to about 34.7 ms from ``T_cap`` even with the sweep started as soon as the block is stored, so meeting the target needs a transform of more than one point per clock or a shorter revisit. Neither has been designed.
   * - At 40 dB-Hz the Doppler of one aligned 1 ms block can still land outside the first loop's pull-in range of 1/(4T).
     - ``svr_acq``
     - Found with the search model on synthesized L1 C/A signals, not by a make target. Of 36 searches at 40 dB-Hz with ``ncoh`` = 2 over offsets across a row, 26 found the peak, their Doppler errors were 129 Hz rms, and one was 260 Hz off. One 1 ms block at 40 dB-Hz allows no better than about 0.12 bin rms, so more aligned blocks would be needed.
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
   * - In the two-tone scene band 1 is held at gain code 11, where the port's rounding noise lies over the thermal noise, and code 14 gives more C/N0 with the code kept.
     - ``svr_dfe``
     - ``two:notch_cw`` at seeds 43 to 47: the lock estimate of band 1 read 39.45 to 42.54 dB-Hz at code 11 (48 dB-Hz at the port) and 42.13 to 45.35 dB-Hz with ``+notch_pair_gain=14``, 2.6 dB more on average (-0.4 to +5.9 dB per seed), with the code kept at both codes. The rounding noise of 0.289 LSB rms against 0.178 LSB of noise at code 11 costs about 5.6 dB. No AGC rule that holds the noise near its set level under CW, with the tones on the top levels, has been specified or built.
   * - A dump taken before a notch removes its tone keeps the channel's C/N0 estimate low for a few hundred dumps.
     - ``svr_lock``, ``svr_dfe``
     - ``two:notch_cw:43`` with ``+notch_start=0``, where the channels start 600 samples after the port is released, as the test did before. The first dump of the band 1 channel, taken while its second notch converged, had a noise-arm power of 4.1 x 10^8 against 2 x 10^5 to 1 x 10^6 in the later dumps. The estimate read 0 up to the 24th dump, and its mean from 10 ms on was 6.25 dB-Hz against 42.24 dB-Hz from the second and fourth moments of its prompt power, so the run fails the check that ``notch_cw`` now makes. The lock unit's power filter takes the first dump at 1/64 and forgets it by a factor e every 64 dumps, so such a dump keeps the estimate more than 1 dB low for about 250 dumps. That figure is computed and was not run. A tone that appears during tracking and is notched within a dump or two does the same. The specification tells the host to start channels after the notches have settled, and ``notch_cw`` now does so.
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
   * - The reset quiet checks of the top-level testbench leave out the first clock edge of a run.
     - ``dv/top``, ``dv/tb``
     - From a random initial state the block's synchronized reset can already be low when ``rst_n`` falls at power-on, so its flops see no reset edge and clear only at the first clock, with readies and valids high before it (seen on 52 of 85 short runs at random start). Silicon holds the flops in reset by level, so the checks (``quiet_in_reset`` of the host model and the testbench's ready and valid check) start at the second clock edge. Resets in mid-run are checked from their first edge.
   * - A write presented to the behavioral one-port RAM at the first clock edge, under reset, was read back with different bits in the common unit testbench.
     - ``svr_ram_1p``, ``dv/unit/common``
     - Seen at random initial state (``u_ram_1p_3000x24``, behavioral, seed 1: a write at 5 ns to address 1000 with mask ``0x1dc67a``, and a later read of ``0xf39ec6`` where the checker expected ``0xf39e9f``). The checker now starts its request low, so the case no longer arises, and it was not traced whether the RAM or the checker's record of that write is at fault. The specification does not say whether a write under reset must land.
   * - The C/N0 estimate misses its 1 dB bound on BPSK(1) at 35, 40 and 45 dB-Hz.
     - ``svr_lock``
     - ``make test`` (``dv/top``), where ``KNOWN`` excuses the C/N0 verdict line alone of ``small:cn0_35`` (0.31, 0.63 and 1.12 dB low), ``small:noise_bpsk1_40`` (1.03, 0.52 and 0.27 dB low) and ``small:noise_bpsk1_45`` (1.28, 0.72 and 0.70 dB low), and any other failure of those runs fails, means from 0.1 s after the start over 100 to 150 dumps, with the lock filters starting from zero. SinBOC(1,1) reads 0.23 to 0.66 dB low at 40 and 45 dB-Hz, within the bound. In the last clean-clone CI run, over the shorter forms (80 and 70 dumps), the three channels read 0.12, 0.95 and 0.58 dB low at 35 dB-Hz, 0.99, 0.54 and 0.22 at 40 and 1.31, 0.84 and 0.64 at 45, so ``cn0_35`` and ``noise_bpsk1_40`` passed at the bound and stay on the known list. Over 2 s on the tree before the zero-start filters (``make targets`` command lines), BPSK(1) read 1.21 to 1.33 dB low at 40 dB-Hz and 1.36 to 1.43 dB low at 45 dB-Hz, and SinBOC(1,1) 0.61 to 0.96 dB low. Every record agrees with the reference model, so the block follows the specified estimator. A bit-exact numeric study of the specified chain (not kept as a check: 4-bit port at 2 LSB rms, DC-free, requantization at the reset scale, 16-phase wipe-off, the noise arm with its PN, exact code and carrier, the filters and the table logarithm, 8 noise seeds of 250 dumps) puts the mean estimate at 0.14, 0.20 and 0.29 dB low at 35, 40 and 45 dB-Hz, from the requantization and the signal that leaks into the noise arm (about 1/1023 of its power). The remaining loss of about 1 dB on BPSK(1) therefore lies outside the estimator, in the tracking or in a front-end condition that the study leaves out. Runs of ``noise_bpsk1_45`` (seed 52) and ``noise_boc11_45`` (seed 54) with ``+target_run_ms=120``, stopped after about 80 dumps a channel, were made with a correlator added to the testbench for the runs, which correlates the bus samples with the RF truth's code and carrier and forms its own noise arm from independent random chips. The gain settled at code 33. On BPSK(1) the three channels' powers put the block's C/N0 0.85 to 1.14 dB low. Of that, the truth correlator's C/N0 was 0.4 to 0.6 dB low (front end and about 0.25 dB of scatter), the block's prompt signal power was 0.22 to 0.28 dB below 64 times the truth correlator's (0.13 dB of it from the 16-phase table, with mean code errors of -0.006 to +0.015 chip and rms 0.010 to 0.018 chip), and the noise arm's power was 0.09 to 0.50 dB above 64 times the truth correlator's noise arm. On SinBOC(1,1) the block read 0.09 to 1.05 dB low with the noise arm 0.75 dB below to 0.63 dB above. The front-end share is larger than the numeric study's 0.1 dB and the noise-arm excess is near the scatter of 80 dumps, so neither is settled. A second bit-exact run of the reference model's band chain with an ideal correlator (exact code and carrier, a random noise arm, 300 dumps at 40 dB-Hz, seeds 3 to 7, not part of the repository) on the odd port of these tests at 2.24 LSB rms (gain code 33) put the front end's loss at 0.24 to 0.46 dB on BPSK(1) and 0.25 to 0.57 dB on SinBOC(1,1), and the specified estimator on its powers within 0.6 dB of the prompt's own signal-to-noise ratio on either. The odd port alone costs 0.35 dB at 2.0 LSB rms and 0.28 dB at 2.24 LSB rms by the correlation loss of its levels on Gaussian noise, against 0.09 dB for the 4-bit rounding port at 2.0 LSB rms. So the front end does not read BPSK(1) lower than SinBOC(1,1), and its share of the loss in these tests comes from the 3-bit port that the testbench forces. A per-band C/N0 offset derived from the specified 4-bit port at the AGC's set point would be about 0.1 dB, which would not bring the three runs inside the bound, so none was added. The BPSK(1) loss beyond about 0.35 dB lies in the correlator, the loops or the estimator's inputs, and the three runs were not repeated on this tree.
   * - On pure noise at the reset lock settings, the lock testbench sees more code lock declarations than the specification's Monte Carlo figure.
     - ``svr_lock``, ``dv/unit/lock``
     - Runs of the noise case outside ``make``, without coverage: 0, 1 and 1 code lock declarations in 603 starts of 100 dumps on 3 engines (seeds 1 to 3), 0 in 624 on 16 engines (seed 2), and no phase lock. At the specified 2 x 10^-5 per start, two declarations in 2,433 starts has a probability below 10^-3. The one on seed 2 is channel 1 at its 37th dump with ``fp`` 23,246,612 and ``fn`` 7,698,468 (ratio 3.02), and the unit matches the reference model there. The testbench's Gaussian noise has not been compared with the Monte Carlo's, so we do not know which of the two is off. The case allows two declarations and passes. On the RTL with the state RAMs, ``make -C dv/unit/lock test`` saw no code lock and one phase lock declaration in 3,681 starts (seed 3 on 16 engines).
   * - Five of the six full-length target runs were not made on this release's RTL.
     - targets
     - ``make targets`` on ``a745189`` passed its side-peak run (20 of 20 trials per side) and was stopped after 70 minutes, with the code-noise, C/N0 and main-peak runs unfinished, to leave the machine to the clean-clone CI run. Their figures in the README come from ``59dd736``, whose RTL differs in the correlator's word requests only. The short forms in ``make test`` gave the same figures on both trees.
   * - The design review's code-noise run at B_L = 2 Hz over 5 s is not made.
     - targets
     - ``make targets`` runs the requirements' code-noise lengths at B_L = 20 Hz (2.05 s after settling), and on ``59dd736``, which holds the previous release's RTL, passed all six runs: code-noise ratios 1.12 to 1.14 to the formulas with every 95 % interval inside the 30 % tolerance, every C/N0 estimate 0.50 to 0.96 dB low over 2,000 dumps, 20 main-peak runs of 200 ms with no jump, and 20 of 20 side-peak trials per side on the main peak within 100 ms. Its 5 s of signal are about 2.4 times the length of these runs, and it is not in the list.
   * - No test reads the ring threshold interrupt with a threshold of 0 after the host has already read the record that fired it.
     - ``svr_host``
     - Found by reading the RTL. The interrupt fired when a publish met an unread count of zero, which a host that writes ``RD_INDEX`` in the clock after the publish can make, although ``THRESHOLD`` 0 acts as 1. The fix (one ``threshold_met`` term for the interrupt and ``IRQ_RAW``) passes ``make -C dv/unit/host test``, which does not make that timing.
   * - The code unit's word-service proof is bounded.
     - formal
     - ``svr_code.words`` is a bounded check from reset (``abc bmc3``, depth 34) at one engine, with the loader, the register block and the code SRAM data cut and with stamps and word indices kept to four values. ``svr_code.reach`` first reaches a Gold word above index 0 at step 29. Depth 40 passed in 604 s on its own but ran past the 900 s time-out inside ``make formal``. The loader's rows and the word chips are outside the proof.
   * - The correlator's word requests meet their deadlines under bursts and continuous restarts by margins found in schedule models, not by a proof.
     - ``svr_corr``, ``svr_code``
     - Clock-level Python models of one engine (not part of the repository) searched bursts of 4 to 6 notices with an arm of a tracking channel, continuous restarts of two channels while the third tracks at the fastest code on a code whose last word holds 2 chips, least-lead starts and arms of all three channels. The smallest margin found on the final due times was 9 clocks, under continuous restarts with an arm (16,177 runs in 240 s). The models leave out the other engines' claims on the code unit's decisions, stops, slews, memory and single-component codes, and a generator that legal restarts keep busy is still possible. The correlator unit tests ``burst``, ``flood`` and ``floodnear`` (least-lead restarts beside a channel tracking at the fastest code on a code whose last word holds 2 chips, seeds 1 to 20) and the top-level tests ``burst_starts``, ``burst_arm_track`` and ``restart_flood`` pass with no window miss. The start samples of ``flood`` and ``restart_flood`` lie more than 64 samples ahead, so their starts' words are held and they do not load the word service. No run measured how busy the Gold generator was.
   * - A Gold start at the minimum lead on the three channels of one engine has about 16 clocks to spare.
     - ``svr_code``, ``svr_corr``
     - The margin was about 18 clocks before the lookup's job clock and the Gold start plan each added a clock to the first word of the burst. The 16 clocks are counted from the RTL and were not measured. The loader now waits up to two clocks for the channel's stage-0 clock before it writes each entry, which can take up to 6 more clocks from the last of the three starts, so the margin may be as low as about 10 clocks. It fits only because the engine asks for every pending word 0 before any word 1, which the due times of the engine's requests enforce for notices taken up to 218 clocks apart (correlator unit test ``goldstart``). A generator at four chips per clock would remove the rule.
   * - Parts of the context unit testbench's cases have no top-level counterpart checked by the reference model.
     - ``svr_ctx``
     - The unit testbench takes its expected values from its stub. The top level does not reach: a TIC that finds the collector busy (``test_tic_busy``), overruns and saturation (``test_flags``), sync messages (``test_sync_and_lock``), a late handoff (``test_handoff``), loop slews in flight at a reset, and bits 47:32 of the ``SAMPLE_HI`` latch, which need 2^32 samples (``sample_hi_latch`` checks the latch at zero). Loop slews that meet a stop are checked by ``slew_behind_stop``, where the specification allows either outcome and the model bounds ``SLEW_DROPS``, and an old epoch or a commit epoch between a start's take and its application by ``start_fence``. The test plan maps every case.
   * - The context unit testbench's engine stub refuses commands at random, which ``svr_corr`` never does, so the assertion that no start or stop waits for an engine in a TIC sample is exercised only in the ``prompt`` mode of ``test_tic_start_split``.
     - ``dv/unit/ctx``
     - By reading the stub.
   * - The top-level model takes each reseed of ``svr_ctx`` at the handshake it sees, so the specified clock of a commit's reseed is checked only in the context unit testbench.
     - ``svr_ctx``, ``dv``
     - The model does not predict the reseed schedule yet. ``commit_reseed`` checks that the commit's reseed comes in the same clock with the loop queue idle and busy, and the live verdict of the dump against the model, not the clock itself. The clocks of start and stop reseeds are checked against the take of the ``CONTROL`` write by ``start_reseed_clock``.
   * - The loop's live verdict rule and its records through the record buffer are checked only in simulation.
     - formal
     - ``svr_loop.stages`` proves that the verdict on the lock port reaches the update and that each dump closes one record with its channel. The verdict against the reseed stream (``a_live_verdict``), the record order and contents through the buffer RAM (``a_record_order``) and the record time (``a_record_time``) are Verilator twins only. The earlier whole-pipeline induction and the bounded record-time task did not decide and were replaced.
   * - The loop queue proof can run past the 900 s time-out of ``make formal`` on a loaded machine.
     - formal
     - It passed in 161 s to 303 s in three whole runs of ``make formal`` on this tree. Earlier runs took 648 s to 967 s beside other jobs at a load of 45 to 60.
   * - The record-path proof runs at 4 slots and 2 bursts in flight.
     - formal
     - The default build's 128 slots and 8 bursts rest on the argument in the formal proofs note and on the invariants, which every host simulation checks. The same proof at 8 slots and 4 bursts was not decided in 10 minutes.
   * - The prompt-power check of ``search_periods`` covers three dumps, so it fails for some noise draws of a correct handoff.
     - ``dv/top``
     - Over seeds 1 to 20 and 48 (band noise from the test seed, ``+plain_beside``) the handoff failed at seed 15 with P/E 1.85, while a host start on the truth on the same dumps gave 2.29. A numeric study (not a make target) puts the failure rate for a channel exactly on the truth at 7 in 1,000, and the handoff's start (0.017 chip from the truth on average) and Doppler errors raise it. The test list runs seed 48, which passes. Judging the handoff over more dumps would make the check steadier.
   * - The slowdown of the instrumented top-level build was not measured.
     - ``dv/top``
     - The plain ``small`` build for the comparison was stopped because the shared machine ran out of memory. The target runs stay on the plain build, so the slowdown touches only the short runs.
   * - The equivalence argument of mutant 20 (the reset value of ``parity_q`` in ``svr_fft_stage``) was written on the stage before its first-sample gate was dropped, and has not been checked again.
     - ``dv/mutants``
     - The mutant survives in ``make mutants`` and counts as equivalent by its written argument. ``python3 scripts/mutants.py equiv --ids 20`` leaves 2 of 669 cells unproven, which the row itself says of the earlier stage, because the induction starts from matching registers.
   * - The equivalence of mutant 42 rests on an argument, not a proof.
     - ``dv/mutants``
     - The fault sets the reset value of ``start_hold_q`` in ``svr_ctx`` to 1. It survives ``make -C dv/unit/ctx mutant-test``, and its row in ``equivalent.tsv`` argues that the register is reloaded in the first clock after reset while its only reader, the register block, is still in its 48-clock RAM clear. ``scripts/mutants.py equiv`` cannot elaborate ``svr_ctx``, because it reads only the packages, the common library and the file under test, and no other proof was made.
   * - Mutant 40 is waived by an argument, not a proof.
     - ``dv/mutants``
     - The fault swaps the two registers of each Gold pair as whole units, and the chip is the exclusive or of both outputs, so the words are unchanged. ``scripts/mutants.py equiv --ids 40`` cannot elaborate the unit, because it reads only the packages and the common library and not the other code modules, and a hand-made run with those modules stopped at its 900 s time-out before the proof.
   * - ``make formal`` is not part of ``.ci/run``.
     - CI, formal
     - The proofs take about 5 minutes with ``JOBS=2`` on an idle machine, and the loop queue proof can pass its time-out on a loaded one. The last clean-clone ``.ci/run`` took 3,322 s without them. ``make formal`` was not run on this tree, and of its proofs only the correlator's (``svr_corr.prove``) was run after the window change, which it passed in 35 s.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Issue
     - Where
     - Reason or figure
   * - The host cannot read the correlator's window-miss count or the code unit's Gold-miss count.
     - ``svr_top``, ``svr_host``
     - Both counts are unit ports that ``svr_top`` leaves open, and no register holds them, so firmware cannot see a window miss. The top-level window tests read ``window_misses_o`` through the testbench hierarchy.
   * - The context unit keeps the channel state that engine events touch in flops, and reads it one channel at a time through 48-way selects.
     - ``svr_ctx``
     - Found by reading the RTL. The channel logic now runs once per engine (``svr_ctx_bank``, one event lane for three entries) and the last start sample lives in the staging RAM, but each of the 48 entries still holds about 116 bits of flops, because all sixteen engines can write in one clock. The register block (one select for its checks and state reads), the reseed choice, the dump information and the TIC epoch each select one entry through an AND-OR tree driven by one-hot registers. ``make -C syn synth UNITS=ctx`` gave 111,034 cells and 8,294 flops, against 134,638 cells and 10,628 flops before the banks and 130,327 cells with the banks and the last start still in flops.
   * - Some handshakes and parameters of the resampler have no check.
     - ``svr_rsmp``, ``svr_host``
     - Found by reading the RTL. The filter's ``valid_s2 |=> valid_s3`` assertion cannot fail, because the stage register copies its input without a condition. No assertion checks that every taken capture gives one ``cap_done_o``, and the lead-time and history bounds of the capture (the reciprocal's 35 clocks inside the 60-clock lead, ``LeadSamples`` of at least ``Taps``) are checked only at run time or not at all. The AXI4-Lite slave has no assertion that its inputs hold their payload until taken (the testbench's host checks its own outputs). ``play_ready_o`` depends on ``cap_valid_i`` in the same clock, which the capture-first rule needs and which takes part of the budget of the search engine's port.
