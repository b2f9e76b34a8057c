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

- The unit benches are built with coverage, except `bus` and `rf`, which
  check testbench models only.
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

Every unit and top-level run starts from random initial state
(`+verilator+rand+reset+2` with the run's `+verilator+seed`), so every
unreset 4-state flop, flop RAM and testbench variable starts at a value
drawn from the seed. The code-noise and C/N0 runs print a C/N0 verdict of
their own (`CN0 <test> PASS` or `FAIL`), and `search_time_e1` a time
verdict (`TIME search_time_e1 PASS` or `FAIL`). `KNOWN` in `dv/top/Makefile`
excuses only these verdicts, each on the runs it names: the C/N0 verdict of
`small:noise_bpsk1_40`, `small:noise_bpsk1_45` and `small:cn0_35`, and the
time verdict of `wide:search_time_e1`. Any other failure of those runs fails
`make test`.

`make test` runs the top-level list and the unit tests side by side, each
under its own make job server (`TOP_JOBS`, 7 slots, and `UNIT_JOBS`, 3).
Every top-level run is a make target that waits only for its own build.
The runs of the plain `small` build, the longest of the list, are named
first, so they take the slots as soon as that build, the first of the six,
is done. The unit benches start longest first. `.ci/run` runs `make lint`
and `make elab` beside `make test`. `make -C dv/top test -j7 JOBS=2` runs
the top-level list alone. `make mutants` builds each copy with Verilator's
output files ungrouped and compiles them through ccache, so a row
recompiles only the files that its line changes, and a unit's rows start as
soon as its own baseline has passed.

The kernel shares the cores between sessions before it looks at `nice`, so
a long run started at low priority in another session still takes that
session's share from CI. `make targets` therefore lowers its own session's
share, and a CI figure is only comparable with another taken on an idle
machine.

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
`make targets` ran on `59dd736`, which holds the previous release's RTL,
and passed all six runs. Its code-noise runs measured 2.05 s after settling
on three channels (6.15 channel-seconds each), its main-peak run made 20
runs of 200 ms and its side-peak run 20 trials per side. Its code-noise and
C/N0 figures are the same as those of the earlier runs on `b86886a` and
`354253e`. On `a745189`, which holds this release's RTL (the correlator's
word requests changed, not the arithmetic of the tracking path), the
side-peak run passed again with 20 of 20 trials per side, and the other
five runs were stopped after 70 minutes to leave the machine to CI, so the
code-noise, C/N0 and main-peak figures of the table are not measured at
full length on this RTL. The C/N0 bound is the specification's (1 dB).

| what | target | measured | by |
|---|---|---|---|
| loop update after a lone dump | 64 clocks | 54 clocks, 60 behind another channel's reseed (unit), worst 61 with host accesses of nine kinds around the dump (block), with the write-back at `i + 51` | `make -C dv/unit/loop test`, `make test` (`small:latency_host_cmds`) |
| last update of 48 dumps in one sample | 512 clocks | 429 clocks, 498 with 8 reseeds waiting (unit) | `make -C dv/unit/loop test`, `make test` (`full:loop_burst_full_ring`) |
| E1 search over ±10 kHz, 4 ms, 81 rows, 32,768 points | 33 ms from the capture (`T_cap`) to the record's write response | 39.04 ms from `T_cap`, 31.04 ms from the last captured sample (missed, its time verdict a known failure) | `make test` (`wide:search_time_e1`) |
| side peaks, SinBOC(1,1) at 40 dB-Hz | 19 of 20 per side reach the main peak in 100 ms | 20 of 20 per side | `make targets`, `make test` (`small:side_peaks`, 40 trials) |
| no false jump from the main peak, 40 dB-Hz | 20 runs of 200 ms | 20 runs, no jump, worst 0.0074 chip from the truth | `make targets`, `make test` (`small:main_peak`, 3 runs) |
| code noise, BPSK(1) at 40 dB-Hz | within 30 % of 0.0332 chip | 0.03740 chip (0.03520 to 0.03989), +13 %, over 2.05 s, 0.03220 chip (0.02560 to 0.04340), -3 %, over 120 ms in `make test` | `make targets`, `make test` (`small:noise_bpsk1_40`) |
| code noise, BPSK(1) at 45 dB-Hz | within 30 % of 0.0181 chip | 0.02021 chip (0.01902 to 0.02155), +12 %, over 2.05 s, 0.01426 chip (0.01134 to 0.01921), -21 %, over 120 ms in `make test` | `make targets`, `make test` (`small:noise_bpsk1_45`) |
| code noise, BOC(1,1) at 40 dB-Hz | within 30 % of 0.00957 chip | 0.01075 chip (0.01012 to 0.01147), +12 %, over 2.05 s, 0.00843 chip (0.00671 to 0.01137), -12 %, over 120 ms in `make test` | `make targets`, `make test` (`small:noise_boc11_40`) |
| code noise, BOC(1,1) at 45 dB-Hz | within 30 % of 0.00521 chip | 0.00597 chip (0.00562 to 0.00636), +14 %, over 2.05 s, 0.00567 chip (0.00451 to 0.00764), +9 %, over 120 ms in `make test` | `make targets`, `make test` (`small:noise_boc11_45`) |
| C/N0 from the noise arm, BPSK(1) | within 1 dB | 0.53 to 0.85 dB low at 40 dB-Hz and 0.77 to 0.96 dB low at 45 over 2,000 dumps a channel (`make targets`); in the short runs 0.12 to 0.95 dB low at 35 dB-Hz (80 dumps), 0.22 to 0.99 dB low at 40, 0.64 to 1.31 dB low at 45 (70 dumps), missed at 45 dB-Hz and at the bound at 35 and 40 (C/N0 verdicts on the known list) | `make targets`, `make test` (`small:cn0_35`, `small:noise_bpsk1_40`, `small:noise_bpsk1_45`) |
| C/N0 from the noise arm, SinBOC(1,1) | within 1 dB | 0.50 to 0.77 dB low at 40 dB-Hz and 0.64 to 0.77 dB low at 45 over 2,000 dumps a channel (`make targets`); in the short runs 0.13 to 0.41 dB low at 40 dB-Hz, 0.18 to 0.68 dB low at 45 | `make targets`, `make test` (`small:noise_boc11_40`, `small:noise_boc11_45`) |
| top-level tests | | 128 runs: 126 passed, 2 known failures (the C/N0 verdict of noise_bpsk1_45, 1.31 dB low, and the time verdict of search_time_e1). noise_bpsk1_40 and cn0_35 read 0.99 and 0.95 dB low and stay on the C/N0 known list | `make test` (`dv/top`) |
| coverage of `rtl/` | 90 % of lines and of branches, every cover point | 99.3 % of lines, 97.4 % of branches, 43 of 43 cover points | `make coverage` |
| mutants | 30, at most 2 waived | 23 killed, 5 equivalent (rows 20 and 42 by a written argument), 2 waived | `make mutants` |
| formal | | 7 of 7 passed in 5 min 15 s with `JOBS=2`: record path, correlator, loop queue and loop pipeline stage by stage proved by k-induction, code unit word service bounded to depth 34 (see `doc/formal.rst`) | `make formal` |
| control outputs known after a reset from unknown state | every control output | small build: all 10 checked outputs known in 270 clocks after reset (`m_axi_wdata`, a payload, stays unknown), with the secondary-code RAM of the code unit read at a partly unknown address in every clock (listed). `svr_rsmp`: all 4 from the second clock of reset | `make gate`, `make -C dv/gate reset TOP=svr_rsmp` |
| top-level test on the synthesized netlist | one test passes | not run: the small build's netlist (`make -C syn gate-netlist`, about 30 minutes) was made, and the Verilator build of the testbench around it had not finished after 40 minutes | `make gate` |

The last clean-clone run of `.ci/run` (commit `b3840a9`, with an empty
HOME, on this machine with a `make targets` run beside it for its first 45
minutes) passed in 4,542 s: lint 46 s and elaboration 31 s beside `make
test` 3,715 s (16,084 run-seconds of top-level runs, every unit bench and
both model self-tests passing, the corr bench with no known run),
coverage 7 s and mutants 814 s. The commits after it add the corr unit
test `floodnear` and change documents; `make -C dv/unit/corr test` passed
137 of 137 in a clean clone of them.

Worst setup slack at the slow corner and cells, per unit of the default
build, from `make synth` (`make -C syn synth UNITS=<unit>`; plain netlist,
and after fanout repair without placement). `make synth` now removes the
synthesis buffers before the repair and counts the cells after it, as the
layout flow does and as the plan's area budget counts them. Only the corr
row was measured that way. The other rows come from runs made before that
change, with `repair_design` alone and the mapped cell count, which still
holds ABC's buffers (157,509 of the loop's 285,915 cells, for example). The
guides are the plan's, for a block budget of 1,300,000 cells.

| unit | plain (ns) | repaired (ns) | cells | guide |
|---|---|---|---|---|
| svr_host | +0.906 | +0.890 | not counted | 25,000 |
| svr_ctx | +1.783 | +1.853 | 111,034 | 70,000 |
| svr_rsmp | +0.216 | +0.216 | 23,879 | 25,000 |
| svr_acq | -5.782 | +0.025 | 94,426 | 90,000 |
| svr_dfe | -0.958 | +0.274 | 77,138 | 80,000 |
| svr_fft | +0.044 | +0.117 | 250,925 | 200,000 |
| svr_lock | -3.145 | +0.007 | 160,847 | 100,000 |
| svr_loop | -8.603 | -1.291 | 285,915 (mapped, before repair) | 150,000 |
| svr_corr | +1.971 | -1.598 | 543,778 | 450,000 |
| svr_code | -0.700 | +0.358 | 193,404 | 100,000 |

The block does not yet close timing at 98.208 MHz or fit its cell budget.
Loop and corr miss after repair, after two or more restructures each. The
corr unit is synthesized as one engine and the routing around its sixteen
instances, and meets the clock in its plain netlist. After the synthesis
buffers are removed, `repair_design` leaves two nets of the engine's NCO
(141 and 47 loads) unbuffered, which gives its -1.598 ns. The rows add up to
1,741,346 cells without host, which mixes the two counts. `make synth FULL=1`
has not been run on this tree. Its last run, before the word server, missed
by 18.638 ns plain in 2,613,384 cells. `make pnr` lays out the layout build
unit by unit, and no unit has been routed yet. The details are in
`doc/timing.rst` and `doc/known_issues.rst`.

## Known issues

`doc/known_issues.rst` lists every missed target, failing or unrun check and
open point of the specification, one line each.
