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
   * - The unit misses 98.208 MHz after two restructures.
     - ``svr_corr``
     - -6.423 ns plain, -4.366 ns after repair (773,132 cells) on the final RTL, in the slew clamp of stage 0 (``chan_s0_q`` into ``u_nco.step_q``). The first version of the second restructure gave -9.221 ns plain and -3.229 ns after repair, the best figure. Before: -859.656 ns and -42.457 ns.
   * - The unit misses 98.208 MHz after three restructures.
     - ``svr_code``
     - -6.689 ns plain (12,775 failing endpoints, 793,399 cells), -1.700 ns after repair (632 failing endpoints). The worst plain paths are the secondary length mux of a read port, whose select bits drive 256 loads, the generators' ``ctx_pend_q`` from ``loader_op_q`` through unbuffered nodes of 234 and 78 loads, and the generators' finished word. After repair, the paths run from a channel's commit flag (339 loads) through the generator's job abort (83 loads) into its finished word and ``ctx_pend_q``. The second restructure gave -18.638 ns and -7.973 ns. Before: -778.290 ns and -29.949 ns.
   * - The unit misses 98.208 MHz after two attempts.
     - ``svr_loop``
     - -11.528 ns plain (4,464 endpoints), -6.177 ns after repair (1,147 endpoints) on the RTL with the 50-clock pipeline, in the coherent sum RAM read into the sum and in the filter's gain multipliers. The earlier RTL gave -16.748 ns and -6.378 ns.
   * - The unit meets 98.208 MHz with little margin.
     - ``svr_fft``
     - +0.044 ns plain, +0.117 ns after repair (250,925 cells), in the sum stage of a rotator product behind span 2^12. The registered -j flag of span 2^6 still drives 91 loads (+0.184 ns plain).
   * - The plain netlist misses 98.208 MHz. The repaired one meets it.
     - ``svr_lock``
     - -6.394 ns plain (1,036 endpoints), +0.143 ns after repair, in the first stage of the threshold and square multipliers, whose registered ratio drives 111 loads.
   * - The plain netlist misses 98.208 MHz. The repaired one meets it.
     - ``svr_acq``
     - -5.569 ns plain (the read pointer of the input FIFO, 210 loads), +0.222 ns after repair.
   * - The plain netlist misses 98.208 MHz. The repaired one meets it.
     - ``svr_dfe``
     - -1.069 ns plain (a multiplier operand register with 109 loads into the partial products), +0.025 ns after repair.
   * - The whole default build misses 98.208 MHz.
     - ``svr_top``
     - -18.638 ns plain (75,097 failing endpoints, 2,613,384 cells, 104 SRAM macros) from ``make synth FULL=1`` on main at ``32ed358``, in the code unit's own worst path. The worst path between units is -6.956 ns plain, from the host's register request ``u_host/unit_req_o[38]`` (175 loads) through the loop's register decode into its view RAM enables. The run after ``repair_design`` had not finished after 80 minutes, so there is no repaired figure.
   * - No unit of the layout build has been routed, so there is no routed net count, router DRC count or signoff slack at either corner.
     - ``svr_rsmp``, ``svr_host``
     - ``make pnr UNITS=rsmp`` and ``make pnr UNITS=host`` were stopped after 26 to 27 minutes of global routing, still in the router's pin access (11,522 pins and 1,000 of 1,822 unique instance patterns of host analysed), on a machine at a load of 17 to 34. The macro placer could not put the SRAM pins on the routing tracks (MPL-0002) and the router reports pins with no access on the grid (DRT-0418). After clock tree synthesis the flow gave +0.008 ns setup and +0.200 ns hold (rsmp, 28,866 cells) and +0.037 ns and +0.200 ns (host, 32,497 cells), worst of both corners on placement parasitics. The summary step of ``make pnr`` (``syn/pnr/report.tcl``) has therefore not run on a routed unit.
   * - ``make pnr`` has not been run on eight of the ten units.
     - ``svr_dfe``, ``svr_ctx``, ``svr_acq``, ``svr_corr``, ``svr_code``, ``svr_lock``, ``svr_fft``, ``svr_loop``
     - Not run for time. corr, code, lock, fft and loop are past 40,000 cells each at the layout build (50,250 to 109,283 generic cells).
   * - Reset removal is not checked at the unit boundary.
     - ``syn/pnr``
     - Paths from ``rst_n`` are false for hold in ``make pnr``. A unit run launches the reset from an ideal clock, and a first run of host with removal timed stayed at -0.846 ns on the reset pins after more than 3,000 hold repair iterations. Removal needs a run of the block, where the synchronizer and the units share one clock tree.
   * - The gate-level checks of the layout build have not run.
     - ``svr_top``
     - No synthesized netlist has been run through a top-level test, and none has been simulated from X in Icarus to show that every control output is known after reset.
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
   * - The five-row Doppler estimate can land outside the first loop's pull-in range.
     - ``svr_acq``
     - ``make -C dv/top test``: 508 Hz off at 50 dB-Hz (``small:search_l1``) and 518 Hz off at 45 dB-Hz (``small:search_bin_offsets``), both known failures. Near the middle of a row both neighbours are weak.
   * - The capture carries a DC of about -0.45 LSB per rail, which puts a line at every whole row.
     - ``svr_dfe``, ``svr_rsmp``
     - The front end's bus samples average -0.15 to -0.2 of a level.
   * - The handoff gives the code phase at ``Ts``, while a start uses its phase from sample ``Ts + 1``.
     - ``svr_acq``, ``svr_ctx``
     - 1/32 chip at BPSK(1) and 0.31 chip at BPSK(10).
   * - After a handoff from a search that spanned several code periods, prompt power over three dumps at 45 dB-Hz is 1.4 times the early power, not twice.
     - ``svr_acq``
     - ``make -C dv/top test``: ``wide:search_periods``, a known failure.
   * - The peak's code phase is a whole sample.
     - ``svr_acq``
     - Up to 1/16 chip off at 8.192 Msps on 1.023 Mchip/s codes.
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
   * - A channel on band 1 of the two-tone scene (gain code 11, both notches on their tones) loses code lock after about 17 ms of closed-loop tracking. The channel under the single notch of band 0 keeps lock, but its C/N0 estimate reads 7 to 9 dB below the 48 dB-Hz at the port.
     - ``svr_dfe``
     - ``make -C dv/top test``: ``two:notch_cw``, a known failure. Every zero read and record matches the model, and every settling bound is met, so the loss lies in the front end's rules or the scene. The cause has not been measured. The figures were taken before a comment-only change to ``svr_dfe_notch``. At the notch's reset width the two notches take out part of the C/A main lobe, and at gain code 11 the noise at the port is 0.178 LSB rms, below the port's own rounding noise, so both are candidates.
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
   * - The C/N0 estimate misses its 1 dB bound at 35 and 45 dB-Hz on BPSK(1).
     - ``svr_lock``
     - ``make test`` (``dv/top``), known failures ``small:cn0_35`` (0.87, 1.71 and 1.68 dB low at 35 dB-Hz) and ``small:noise_bpsk1_45`` (1.63, 0.77 and 1.70 dB low at 45 dB-Hz), means from 0.1 s after the start. At 40 dB-Hz six channels read 0.39 to 0.91 dB low, and SinBOC(1,1) at 45 dB-Hz 0.23 to 0.79 dB low, all within the bound. Every record agrees with the reference model, so the block follows the specified estimator. In 15 ms means the estimates of one channel wander by up to 1.9 dB over a run (45.1 to 43.2 dB-Hz on channel 0 at 45 dB-Hz), so the 150 ms of a run are short beside the 64-dump power filters. The cause of the loss beyond the expected few tenths of a dB is not known.
   * - The code-noise target is measured over 150 ms after settling with a DLL of B_L = 20 Hz, not over the requirement's 2 s of signal, and not at the design review's B_L = 2 Hz over 5 s.
     - targets
     - ``make test`` (``dv/top``), ``noise_*`` runs of 200 ms with three satellites each (0.45 channel-seconds per figure). One second of signal costs about 50 minutes of one core on the ``small`` build, which the CI budget does not allow. The figures pass with their 95 % intervals in the logs, and the requirement's length was not run.
   * - The main-peak half of the side-peak target is run 3 times, not 20.
     - targets
     - ``make test`` (``dv/top``), ``small:main_peak``: 3 runs of 200 ms without a false jump. The 20 runs of the requirement were not run, for the same cost.
   * - With the reset lock settings, a channel on noise can declare code lock at its eighth live dump, and phase lock less often.
     - ``svr_lock``
     - ``make test`` (``dv/top``), known failure ``small:noise_no_lock``. On seed 74 channel 0 declared phase and code lock and channel 2 code lock, both at their eighth live dump (``LOCK_MIN``). Seeds 75, 76 and 77 showed no lock in about 99 live dumps per channel, so 2 of 12 channels locked falsely. Every record agrees with the reference model, so the block follows the specified detector and the reset settings are the cause. The first live dump seeds the filters, and with the power shift of 6 it still carries about 90 % of ``fp`` and ``fn`` at ``LOCK_MIN`` = 8, so the code detector compares two single noise powers against 2.5. The E1 tests use shift 3 and ``LOCK_MIN`` 16. Seeds 76 and 77 were run with ``+dumps=95``, and seed 75 reached the test's own watchdog after its records to 100 ms had been checked, because the first form of the test set the watchdog too short.
   * - The code unit is not run on the macro models beyond ``e1_mixed``, or under a formal proof.
     - ``svr_code``
     - Not yet run.
   * - Parts of the context unit testbench's cases have no top-level counterpart checked by the reference model.
     - ``svr_ctx``
     - The unit testbench takes its expected values from its stub. The top level does not reach: a TIC that finds the collector busy (``test_tic_busy``), overruns and saturation (``test_flags``), sync messages (``test_sync_and_lock``), a late handoff (``test_handoff``), an old epoch or a commit epoch inside a start's write window (``test_start_fence``), loop slews queued behind a stop or in flight at a reset, and the ``SAMPLE_HI`` latch. The test plan maps every case.
   * - A loop slew waits while ``svr_ctx`` prepares a host command, up to about 16 clocks plus the 9 clocks of the TIC hold, so a lone dump's update can pass 64 clocks when a host command meets it. Every other register access of the unit holds slews for its one decode clock.
     - ``svr_ctx``
     - Found by reading the change that holds starts and stops from ``X - 5``, not by a run. Only starts and stops need the engine output free, and only for the clocks before their issue, so the wait is longer and wider than the TIC hold needs. The top-level latency check would fail a run that makes it. ``latency_host_cmds`` (seed 71) has not made it: 1,080 host accesses and commands of nine kinds from 40 clocks before a lone dump to 79 after it, with a loop slew after every dump, gave a worst update of 58 clocks.
   * - Built with coverage, the correlator unit test ``mixed`` fails on seed 1 with one and two engines. The assertion that no commit is armed while a start waits fires, then the start chip and prompt chip checks, and two dumps mismatch.
     - ``dv/unit/corr``
     - ``make -C dv/unit/corr test`` with ``--coverage-line --coverage-user`` added to the build. The plain build passes the same run. Verilator draws ``$urandom`` from one generator for all processes, so the instrumented build likely takes another order of draws and another stimulus, which may send an arm that ``svr_ctx`` never sends. The plain build passes seeds 1 to 60 of ``mixed`` and the instrumented build seeds 2 to 30. Holding back an arm while the channel has a command queued did not change the failing run, so the arm does not come from the queue, and a fault in the engine is not ruled out. The correlator unit bench is left out of coverage until this is found.
   * - The context unit testbench's engine stub refuses commands at random, which ``svr_corr`` never does, so the assertion that no start or stop waits for an engine in a TIC sample is exercised only in the ``prompt`` mode of ``test_tic_start_split``.
     - ``dv/unit/ctx``
     - By reading the stub.
   * - The top-level model takes each reseed of ``svr_ctx`` at the handshake it sees, so the specified reseed clock is checked only in the context unit testbench.
     - ``svr_ctx``, ``dv``
     - The model does not predict the reseed schedule yet. ``commit_reseed`` checks that the commit's reseed comes in the same clock with the loop queue idle and busy, and the live verdict of the dump against the model, not the clock itself.
   * - The loop unit does not read the secondary-code RAM.
     - ``svr_loop``
     - The reseed carries no code slot. The secondary chip comes from the lock result, and the lookup port is driven to zero.
   * - The loop pipeline proof was not rerun after the loop unit changed.
     - formal
     - Its last run stopped at the 900 s time-out at depth 56 on the earlier pipeline.
   * - The host record-path proof is not decided.
     - ``svr_host``
     - ``prove`` with ``abc pdr`` left 37 of 75 assertions open after 30 minutes. ``bmc`` passes to depth 17 only.
   * - The cover points of the test plan have not been counted by ``make coverage`` yet.
     - ``dv/top``
     - The covergroups are in the testbench and ``make coverage`` lists and checks them, but the ``small_cov``, ``full`` and ``wide`` builds were not rebuilt with them, so no run has produced their counts. ``scripts/coverage.py`` was run only on a hand-made data file.
   * - The reference model takes every TIC as the first TIC plus a whole number of the current ``TIC_PERIOD``, so it does not follow a period written while the generator runs, which applies from the TIC after the next one.
     - ``dv/top``
     - Found by ``latency_host_cmds`` in its first form, which wrote periods of 4,096 to 4,192 samples and got 63 measurement records that the model did not predict. The test now writes only the period in force.
   * - ``win_all_armed`` has not been run.
     - ``dv/top``
     - The ``full`` build was not made, because the shared machine (load average 35 to 65) took 40 minutes for one ``small`` build. The test is in the list of ``make test``.
   * - The slowdown of the instrumented top-level build was not measured.
     - ``dv/top``
     - The plain ``small`` build for the comparison was stopped because the shared machine ran out of memory. The target runs stay on the plain build, so the slowdown touches only the short runs.
   * - The equivalence argument of mutant 20 (the reset value of ``parity_q`` in ``svr_fft_stage``) was written on the stage before its first-sample gate was dropped, and has not been checked again.
     - ``dv/mutants``
     - The mutant survives in ``make mutants`` and counts as equivalent by its written argument. ``python3 scripts/mutants.py equiv --ids 20`` leaves 2 of 669 cells unproven, which the row itself says of the earlier stage, because the induction starts from matching registers.
   * - ``.ci/run`` takes longer than the ten minutes aimed at.
     - CI
     - The last ``.ci/run`` in a clean clone took 94 minutes (5,655 s) on this 8-core machine with nothing else running: about 3 minutes of lint and elaboration, 41 of unit tests beside the six top-level builds (the ``ctx`` unit test alone took 1,777 s instrumented), 32 of top-level runs (the instrumented long runs of the small build took 750 to 900 s each, beside the seven target runs of 680 to 910 s), under a minute of coverage and about 23 of mutants, whose unit benches are built instrumented too (the ``ctx`` baseline took 573 s). Building the mutant copies and the long small runs without coverage would take back most of the growth from the 67 minutes of the run before. ``make test`` prints the time of every unit test, top-level build and top-level run.
