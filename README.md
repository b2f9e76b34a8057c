# Sevres-GNSS baseband

Sevres-GNSS is a dual-band GNSS acquisition and tracking baseband in
SystemVerilog. It takes two complex sample streams at 32.736 Msps from the
L1/E1 and L5/E5a front ends, tracks up to 48 channels on 16 time-shared
correlator engines with loops closed in hardware, searches code phase and
Doppler with a 32,768-point FFT engine, and writes dump, measurement and
search records into rings in system memory. It runs on one clock of
98.208 MHz and targets the IHP SG13G2 open flow.

## Block diagram

```
 band 0 ──┐                                          ┌──> AGC gain codes
 band 1 ──┴──> svr_dfe ──3-bit samples──┬────────────┴────────> svr_corr (16 engines, 48 channels,
               (retime, DC, blanking,   │                        │  ^        chip windows in the engines)
                notches, AGC)           v                        │  │ tagged code words
                                  svr_rsmp (resample,            │ svr_code (code SRAM, Gold LFSRs,
                                   capture, playback)            │           secondary codes)
                                        │                        │
                                        v                        v dumps
                        svr_fft <──> svr_acq ──handoff──> svr_ctx (timebase, staging, starts,
                       (radix-2^2     (search queue,      │        commits, epochs, TIC)
                        SDF, BFP)      peak, revisit)     │
                                        │                 v
                                        │            svr_loop (discriminators, FLL/PLL/DLL)
                                        │                 │      ^
                                        │                 v      │
                                        │            svr_lock (bump-jump, lock, C/N0, sync)
                                        v                 v
                            svr_host: AXI4-Lite registers, interrupts, AXI4 record writer (3 rings)
```

## Features

- Two 4-bit complex sample ports with strobe retiming and slip handling,
  DC removal, pulse blanking, two adaptive CW notches per band,
  requantization to 3 bits and an AGC gain-code controller.
- 16 correlator engines (1 to 16 by parameter), each serving three channels
  per sample with 32-bit carrier and code NCOs, 16-phase wipe-off, seven arms
  (VE, E, P, L, VL, data prompt and a noise arm), BPSK(1), BPSK(10),
  SinBOC(1,1) and CBOC(6,1,1/11) replicas, 26-bit saturating accumulators,
  continuous code slew and epoch-aligned commits.
- A 512 kbit code memory and programmable Gold LFSR pairs, with no code
  table built in, served as tagged 32-chip words to the chip windows that
  each engine keeps with its channels' state, and a secondary-code RAM of
  up to 128 chips per code.
- Hardware loops: dot-product and EMLP DLL, Costas PLL through a pipelined
  CORDIC, FLL cross-product, FLL-assisted PLL and DLL filters with NCO
  write-back, and extended coherent integration after sync.
- Bump-jumping, phase and code lock detectors, C/N0, 20 ms bit sync and
  secondary-code sync.
- An FFT search engine of 8,192 to 32,768 points with replica spectra,
  spectrum rotation per Doppler bin, noncoherent accumulation, a side-peak
  test and a handoff into a tracking channel with the elapsed-sample
  correction.
- An AXI4-Lite register port and an AXI4 record writer with three rings,
  where every record is published once or counted lost.

## Builds

| build | engines | channels | bands | FFT points | use |
|---|---|---|---|---|---|
| `SvrCfgDefault` | 16 | 48 | 2 | 32,768 | shipped |
| `SvrCfgSmall` | 1 | 3 | 1 | 8,192 | most tests |
| `SvrCfgLayout` | 2 | 6 | 1 | 8,192 | `make pnr` |

## Using the repository

The test command is:

```
make lint elab test coverage mutants
```

`.ci/run` installs the system and Python packages it uses, checks that the
tools are on the path, runs exactly that and prints the time of each
target.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the three builds |
| `make elab` | Yosys reads the default build and finds no latch, loop, undriven or multiply driven net |
| `make test` | unit tests, the reference model's self-tests and top-level tests, with the target runs in their short form |
| `make coverage` | line and branch coverage of `rtl/` from the runs of the last `make test` |
| `make formal` | SymbiYosys proofs |
| `make mutants` | the mutant campaign of `dv/mutants/table.tsv` |
| `make targets` | the target runs at the requirements' lengths, outside CI (hours) |
| `make synth` | synthesis and static timing of every unit at the slow corner, with cells, standard-cell area, flops and SRAM macros per unit |
| `make gate` | synthesis of the small build with its unit boundaries kept, its reset check from unknown state in Icarus and top-level tests on it in Verilator, outside CI |
| `make pnr` | layout of the layout build, unit by unit (`UNITS=<list>`, all by default), with the OpenROAD flow at the slow and fast corners |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
Verible, Icarus Verilog 13, OpenROAD and the IHP SG13G2 kit with its SRAM
macros. Python checks use NumPy and SciPy.

We keep CI short by choosing, run by run, what is instrumented:

- The unit benches are built with coverage, except `bus` and `rf` (they
  check testbench models only) and `corr` (a known issue).
- The short top-level runs of the small build use `small_cov`, an
  instrumented copy of `small`.
- The long runs of the small build (`PLAIN_RUNS` in `dv/top/Makefile`) use
  the plain `small` build, as do the target runs and every run of the
  other builds. None of them is counted in coverage.
- The target runs keep a short form in `make test`. The code-noise runs
  last 170 ms (120 ms measured after 50 ms of settling), `cn0_35` lasts
  180 ms, `side_peaks` runs its 40 trials and `main_peak` 3 trials.
  `make targets` runs the long forms (`TARGET_FULL` in `dv/top/Makefile`).
- The mutant copies are built without coverage.

`make test` runs the top-level list and the unit tests side by side, each
under its own make job server (`TOP_JOBS`, 7 slots, and `UNIT_JOBS`, 3).
Every top-level run is a make target that waits only for its own build, and
the list is ordered longest first, so the long runs start as soon as
`small`, the first of the six builds, is done. `make -C dv/top test -j7
JOBS=2` runs the top-level list alone. `make mutants` builds each copy with
Verilator's output files ungrouped and compiles them through ccache, so a
row recompiles only the files that its line changes.

`make gate` synthesizes the small build with `svr_top` and each unit kept as
a module of its own (`make -C syn gate-netlist`), so the handshakes between
the units that the top-level testbench reads keep their names. On that
netlist it runs two checks:

- the reset check, which starts the netlist from unknown state in Icarus
  and requires every control output to be known after reset (payloads whose
  valid is low may stay unknown, and `TOP=svr_<unit>` checks a unit netlist
  of `make synth` instead),
- the top-level tests of `GATE_TESTS` (`regs` and `track_bpsk1` by
  default) in Verilator, with `dv/gate/svr_top_gate.sv` in place of
  `svr_top` and the reference-model checks on.

The netlist runs do not check timing, because the kit's cell models are
run without their specify blocks. Verilator runs two-state, so unknown
values are checked only by the reset check. The SRAM macros are the
testbench models of `dv/macros`. The default and layout builds are not run
at gate level. `doc/known_issues.rst` lists these gaps and the runs not yet
made.

## Layout of the repository

| folder | contents |
|---|---|
| `rtl/` | the RTL, one folder per unit, with `.f` file lists (`rtl/svr.f` for the whole block) |
| `include/` | `svr_regs.h`, the register header for firmware |
| `dv/` | testbench models, unit and top-level tests, reference models, mutants |
| `formal/` | SymbiYosys proofs |
| `syn/` | build wrappers, constraints and synthesis scripts |
| `doc/` | the interface specification, the design document, the design review and the reports |
| `scripts/` | generators of the constant tables and the mutant script |

## Measured results

Each figure names the target that measured it. Targets are the
requirements' figures. The code-noise runs use a DLL of B_L = 20 Hz on
three satellites, with the dot-product formulas of "Galileo BOC(1,1)
Prototype Receiver Development" (Expected Results, equations 10 and 11) at
E-L spacings of 1 chip (BPSK(1)) and 1/4 chip (BOC(1,1)), and give the 95 %
interval of the measured sigma. The `make test` figures below were
measured over 120 ms after settling, in the clean-clone run of `.ci/run`
described under the table.
The runs of `make targets` (2 s after settling, 20 main-peak runs) that
gave the figures below were made on the tree before the word server, the
engine windows, the register slices and the front-end and lock changes. Two
later runs of `make targets` ended without a result. The first stopped
when the shared machine ran out of memory, and the second was stopped after
80 minutes with its code-noise runs at about 88 ms of 2,150 ms, so the
full-length figures of this tree are not known. The C/N0
bound is the specification's (1 dB).

| what | target | measured | by |
|---|---|---|---|
| loop update after a lone dump | 64 clocks | 54 clocks, 60 behind another channel's reseed (unit), worst 61 with host accesses of nine kinds around the dump (block), with the write-back at `i + 51` | `make -C dv/unit/loop test`, `make test` (`small:latency_host_cmds`) |
| last update of 48 dumps in one sample | 512 clocks | 429 clocks, 498 with 8 reseeds waiting (unit) | `make -C dv/unit/loop test`, `make test` (`full:loop_burst_full_ring`) |
| E1 search, 4 ms, 81 rows, 32,768 points | 33 ms from the last captured sample | 31.03 ms to the record's write response | `make test` (`wide:search_time_e1`) |
| side peaks, SinBOC(1,1) at 40 dB-Hz | 19 of 20 per side reach the main peak in 100 ms | 20 of 20 per side | `make test` (`small:side_peaks`, 40 trials) |
| no false jump from the main peak, 40 dB-Hz | 20 runs of 200 ms | 21 runs, no jump (earlier tree), 3 runs, no jump (this tree) | `make targets`, `make test` (`small:main_peak`) |
| code noise, BPSK(1) at 40 dB-Hz | within 30 % of 0.0332 chip | 0.03813 chip (0.03589 to 0.04067), +15 %, over 2.05 s (earlier tree), 0.03220 chip (0.02560 to 0.04340), -3 %, over 120 ms | `make targets`, `make test` (`small:noise_bpsk1_40`) |
| code noise, BPSK(1) at 45 dB-Hz | within 30 % of 0.0181 chip | 0.02052 chip (0.01932 to 0.02189), +14 %, over 2.05 s (earlier tree), 0.01426 chip (0.01134 to 0.01921), -21 %, over 120 ms | `make targets`, `make test` (`small:noise_bpsk1_45`) |
| code noise, BOC(1,1) at 40 dB-Hz | within 30 % of 0.00957 chip | 0.01097 chip (0.01033 to 0.01170), +15 %, over 2.05 s (earlier tree), 0.00843 chip (0.00671 to 0.01137), -12 %, over 120 ms | `make targets`, `make test` (`small:noise_boc11_40`) |
| code noise, BOC(1,1) at 45 dB-Hz | within 30 % of 0.00521 chip | 0.00607 chip (0.00572 to 0.00648), +17 %, over 2.05 s (earlier tree), 0.00567 chip (0.00451 to 0.00764), +9 %, over 120 ms | `make targets`, `make test` (`small:noise_boc11_45`) |
| C/N0 from the noise arm, BPSK(1) | within 1 dB | 0.12 to 0.95 dB low at 35 dB-Hz (80 dumps), 0.22 to 0.99 dB low at 40, 0.64 to 1.31 dB low at 45 (70 dumps), missed at 45 dB-Hz and at the bound at 35 and 40 (known failures) | `make test` (`small:cn0_35`, `small:noise_bpsk1_40`, `small:noise_bpsk1_45`) |
| C/N0 from the noise arm, SinBOC(1,1) | within 1 dB | 0.13 to 0.41 dB low at 40 dB-Hz, 0.18 to 0.68 dB low at 45 | `make test` (`small:noise_boc11_40`, `small:noise_boc11_45`) |
| top-level tests | | 115 runs: 112 passed, 3 known failures (noise_bpsk1_45, search_periods, notch_cw at seed 45). noise_bpsk1_40 and cn0_35 passed and stay on the known list, because their C/N0 reads within 0.05 dB of the bound, and notch_cw passed at seed 43 and stays on it for seed 45 | `make test` (`dv/top`) |
| coverage of `rtl/` | 90 % of lines and of branches, every cover point | 98.8 % of lines, 96.2 % of branches, 40 of 43 cover points hit, the other 3 (the SinBOC(1,1) and CBOC hardware loops and the slip, all on uninstrumented builds) listed in `dv/cover_unreached.tsv` (missed) | `make coverage` |
| mutants | 30, at most 2 waived | 24 killed, 4 equivalent, 2 waived | `make mutants` |
| formal | | record path proved (k-induction at 4 slots), correlator proved on the word path (56 s), loop queue proved (237 s), loop pipeline undecided at its 3,600 s time-out (induction stuck in step 2) and loop record time short of its depth at 1,440 s, so `make formal` fails (see `doc/formal.rst`) | `make formal` |
| control outputs known after a reset from unknown state | every control output | `svr_rsmp`: all 4 from the second clock of reset to 256 clocks after it (`beat_o`, a payload, stays unknown). The small build was not run. | `make -C dv/gate reset TOP=svr_rsmp`, `make gate` |
| top-level test on the synthesized netlist | one test passes | not run, because the synthesis of the small build with unit boundaries has not finished (see `doc/known_issues.rst`) | `make gate` |

The last clean-clone run of `.ci/run` (commit `b99d489`, on this machine
with one `wide` build and two runs beside it) spent 27 s in lint, 18 s in
elaboration and 2,716 s in `make test` (12,094 run-seconds of top-level
runs, all unit benches and both model self-tests passing), and then stopped
in `make coverage`, whose exclusion list still named the RAM shape package,
which leaves no coverage data. With that row removed, `make coverage` on the
same data gave the figures above and `make mutants` took 546 s, so the whole
run comes to about an hour (3,620 s with the package installation). The
commits after it remove that row, let the multi-period search test's
diagnostic plain start wait for a given sample (run on the `wide` build),
and change documents.

Worst setup slack at the slow corner and mapped cells, per unit of the
default build, from `make synth` (`make -C syn synth UNITS=<unit>`; plain
netlist, and after fanout repair without placement). The guides are the
plan's, for a block budget of 1,300,000 cells.

| unit | plain (ns) | repaired (ns) | cells | guide |
|---|---|---|---|---|
| svr_host | +0.906 | +0.890 | not counted | 25,000 |
| svr_ctx | +1.044 | +1.134 | 134,638 | 70,000 |
| svr_rsmp | +0.216 | +0.216 | 23,879 | 25,000 |
| svr_acq | -5.782 | +0.025 | 94,426 | 90,000 |
| svr_dfe | -0.958 | +0.274 | 77,138 | 80,000 |
| svr_fft | +0.044 | +0.117 | 250,925 | 200,000 |
| svr_lock | -6.096 | +0.197 | 166,123 | 100,000 |
| svr_loop | -8.761 | -2.288 | 301,679 | 150,000 |
| svr_corr | -6.506 | not finished | 976,114 | 450,000 |
| svr_code | -6.205 | +0.358 | 197,133 | 100,000 |

The block does not yet close timing at 98.208 MHz or fit its cell budget.
Loop and corr miss after two or more restructures each, and code meets
the clock only after repair. The corr unit reaches ABC as one network of
sixteen engines, and about half of its cells are buffers that ABC adds
when it cannot finish buffering that network. The units add up to
2,222,055 cells without host. `make synth FULL=1` has not been run on this tree. Its last
run, before the word server, missed by 18.638 ns plain in 2,613,384 cells.
`make pnr` lays out the layout build unit by unit, and no unit has been
routed yet. The details are in `doc/timing.rst` and
`doc/known_issues.rst`.

## Known issues

`doc/known_issues.rst` lists every missed target, failing or unrun check and
open point of the specification, one line each.
