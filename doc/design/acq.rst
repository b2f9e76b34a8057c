Search engine (svr_acq)
-----------------------

We keep the transform busy and never wait for a result inside a phase.
Frames of one size and direction follow each other without a gap, so a sweep
of ``R`` rows and ``ncoh`` blocks costs ``R x ncoh`` frame times plus one
pipeline drain. The only waits are the mode changes of ``svr_fft``, where it
drains anyway, and the revisit, which needs the final peak.

A search runs through these phases:

#. Capture and replica. The capture request goes out first. While
   ``svr_rsmp`` captures, the replica chips are stored as 16-bit words in the
   signal RAM, the code length is counted, and the replica frame is fed from
   there into ``svr_fft``. Its conjugate spectrum lands in the replica RAM.
#. Signal blocks. After the capture is done every block is played back and
   transformed, and its spectrum is stored in the signal RAM.
#. Sweep. The feed reads the rotated signal spectrum and the replica spectrum
   once per clock, multiplies them and feeds the inverse frames back to back.
   Powers go through a read-modify-write of the noncoherent buffer, and the
   last block of each row updates the running peak.
#. Revisit. With ``ncoh`` of 2 or more, the peak row is recomputed into the
   buffer for its statistics. Two aligned blocks are then played from the
   peak's code phase, the second with the other pass's offset, and
   transformed back to back. Five single-block rows half a bin apart are
   correlated from them, alternating between the two spectra.
#. Doppler, verdict, handoff and record. Sequential square roots, a
   restoring divider and one shared two-stage multiplier form the estimate
   and the start words, and four record beats leave on the record port.
   The row statistics also keep the values one sample either side of the
   peak, and the handoff turns them into the lag fraction with a second
   restoring divider before it forms the start phase.

The noncoherent buffer is two one-port banks split by the lowest bit of the
output position. A value is read three clocks before its sum is written, so
in every clock one bank reads and the other writes, and rows with several
blocks also run back to back. The next playback request goes out after the
previous block has been taken.

=======================  ==========================================================
file                     contents
=======================  ==========================================================
``svr_acq.sv``           top, the signal and replica RAMs, search flags
``svr_acq_regs.sv``      registers, legal-set check, search queue
``svr_acq_ctrl.sv``      search sequencer, capture and playback requests
``svr_acq_replica.sv``   replica chip intake, code length, side offset
``svr_acq_feed.sv``      replica frame and correlation rows from the RAMs
``svr_acq_input.sv``     transform input FIFO, playback intake, frame guard
``svr_acq_ncoh.sv``      spectrum stores, power, noncoherent buffer
``svr_acq_peak.sv``      sweep peak, row statistics, verdict
``svr_acq_interp.sv``    Doppler interpolation
``svr_acq_handoff.sv``   handoff words and the start handshake
``svr_acq_record.sv``    record beats
``svr_acq_ram.sv``       deep RAM of one-macro banks with registered reads
``svr_acq_mac.sv``       wide multiply-add on one digit multiplier
``svr_acq_divide.sv``    sequential restoring divider
``svr_acq_pkg.sv``       types and constants of the unit
=======================  ==========================================================

Every RAM scales with ``Cfg.FftLog2Max``: the signal RAM has
``2^(FftLog2Max+1)`` words, the replica RAM ``2^FftLog2Max`` and each bank of
the noncoherent buffer ``2^(FftLog2Max-1)``. Each is an ``svr_acq_ram``, a
set of ``svr_ram_1p`` banks no deeper than one macro (4,096 x 16 for the
spectra, 8,192 x 32 for the noncoherent words). The read data of every bank
go into a register, and the bank select follows a clock later, so a read
takes two clocks. The feed therefore has six stages from issue to the input
FIFO, and the noncoherent read at stage 3 returns at stage 5, where the sum
is formed, so the write at stage 6 keeps the odd distance.

Plain multiplies use the shared ``svr_mul``: the four 8 x 8 products of the
feed, the two 16 x 16 squares of the power and the two 25 x 9 verdict
products, with two slices where the operand is wider than 8 bits. The
handoff forms every wide step, products and sums alike, as ``a x b + c`` in
``svr_acq_mac``. Its six 17 x 17 digit products run on one ``svr_mul`` with
registered operands and are added column by column into a 37-bit
accumulator, which gives one 16-bit digit of the 96-bit result per column.
A step takes 17 clocks and a handoff eight steps, plus the lag fraction
(30 clocks at most) and the remainder.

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
plain slack       +0.358 ns, no failing endpoint
repaired slack    -1.308 ns
cells             42,071 (guide 90,000)
cell area         812,182 um2
flops             8,994
SRAM macros       28
================  ==============================

The unit is well within its guide, meets the clock in the plain netlist and
misses it by 1.308 ns after repair. The repaired figure is only an estimate,
because ``repair_design`` without placement leaves nets of 150 to 600 loads
unbuffered. The repair of the layout flow after placement (``make pnr``)
gives the real figure.

The worst plain path runs from a macro of the noncoherent buffer straight
into its bank register (``bank_rdata_q``). The SRAM macros set the read
paths, because their clock-to-output at the slow corner is 8.9 ns (4,096 x
16) and 9.4 ns (8,192 x 32), which leaves no room for logic behind them.
Every bank is therefore read into a register before the bank select. The
mapped adders and multipliers are slow as well, and neither a 48-bit add
with a 16-bit operand nor a 26 x 10 product fits in a clock, so the handoff
works on 17 x 17 digits in ``svr_acq_mac``. The other long paths are cut in
the RTL:

- The interpolator copies the five rows and takes the best row and the root
  operands in separate clocks. The verdict selects its set through a one-hot
  register and takes its products in two slices.
- The row statistics register the position flags a clock ahead of the sums,
  load the first value of a row instead of clearing in front of the adder,
  and store the set a clock later. The sets are not cleared at setup, since
  a search stores every set it reads before the read.
- The frame guard drives a register in front of the transform port.
- ABC does not buffer a register output, so no binary read slot drives the
  storage of a FIFO. The input FIFO keeps its oldest sample in a head
  register with one-hot store slots, and the search queue is eight narrow
  FIFOs over slices of the search, each with its own slots.

Search time
~~~~~~~~~~~

From the end of the capture the sweep waits for one signal frame and its
drain, runs ``R x ncoh`` frames back to back and drains, then the revisit
plays and transforms the two aligned blocks and runs 5 rows and a drain.
With ``ncoh`` of 2 or more the ``ncoh`` recomputed frames and one more drain
come before the aligned blocks. For the E1 case (``N = Nc = 32,768``,
latency 32,821 clocks, 81 rows, ncoh 1) that is

``2 x (32,768 + 32,821) + (81 + 5 + 1) x 32,768 + 2 x 32,821 = 3,047,636``

clocks or 31.03 ms, plus a few hundred clocks for the playback requests, the
handoff arithmetic and the record. The replica frame runs during the capture.
The second aligned block costs one frame (0.33 ms). The 33 ms target counts
from ``T_cap``, so the 8 ms capture comes on top, and the search misses it
at 39.04 ms.

Ports
~~~~~

=======================  ====  ================================  ===============================================
port                     dir   type                              meaning
=======================  ====  ================================  ===============================================
``clk``, ``rst_n``       in    1                                 clock and asynchronous reset, active low
``time_i``               in    ``time_t``                        sample counter, for the start sample
``reg_req_*``            both  ``reg_req_t``                     register requests, full 20-bit address
``reg_rsp_*``            both  ``reg_rsp_t``                     register responses
``cap_valid_o`` ...      out   ``cap_req_t``                     capture request to ``svr_rsmp``
``cap_done_i``           in    1                                 pulse, the last sample is stored
``cap_i``                in    ``cap_rsp_t``                     T_cap and its fraction, with ``cap_done_i``
``play_valid_o`` ...     out   ``play_req_t``                    playback request, one block per request
``beat_valid_i`` ...     in    ``play_beat_t``                   played samples
``fft_valid_o`` ...      out   ``fft_in_t``                      transform input
``fft_valid_i``          in    ``fft_out_t``                     transform output, no backpressure
``rep_req_valid_o`` ...  out   ``rep_req_t``                     replica request, code slot and component
``rep_valid_i`` ...      in    ``rep_rsp_t``                     replica chips from chip 0
``start_valid_o`` ...    out   ``start_req_t``                   handoff start to ``svr_ctx``
``start_rsp_valid_i``    in    ``start_rsp_t``                   its answer
``rec_valid_o`` ...      out   ``rec_beat_t``                    four record beats, word 0 in bits 31:0
``done_o``               out   1                                 pulse with the last record beat
``refused_o``            out   1                                 pulse for every refused submit
=======================  ====  ================================  ===============================================

Every struct is a type parameter with the ``svr_pkg`` type as its default,
and ``Cfg`` is the only value parameter. Requests stay valid and unchanged
until taken. No ready or valid of the unit is high during reset or in the
first clock after it.

Verification
~~~~~~~~~~~~

``make -C dv/unit/acq test`` lints the unit and runs the unit set. The
testbench runs ``svr_acq`` with the real ``svr_fft`` and three stand-ins: a
capture memory filled from a file that plays as ``svr_rsmp`` does, the
replica port of ``svr_code`` and the start port of ``svr_ctx``, which answers
late on request. ``check_acq.py`` writes the signals and the plan and checks
the run with a model that follows the specification and the bit-exact
transform of the ``svr_fft`` check. For every modelled search it checks:

* every value of the sweep, the recomputed row and the five rows, bit for
  bit, and the lag order;
* the complex output of the peak row and its two neighbours against exact
  float transforms of the same samples, within the bound derived from the
  transform bounds and the rounding of the 8-bit stores;
* record words 0 to 15, the flags and the start requests, including the retry
  start samples;
* against the synthesized signal: the lag within 1.5 samples, the Doppler
  within 0.15 bin and the handoff code phase at ``Ts`` within 0.2 chip;
* that the sweep frames enter the transform back to back, each counted from
  the clock before its second sample is taken.

The unit set runs on the 8,192-point build:

* reset values, an unmapped address, and a write to each of the four
  read-only registers, which must answer OKAY and leave them unchanged;
* one refused submit at each rule of the legal set, and a full queue;
* BPSK(1), SinBOC(1,1) with ``require clean`` under record backpressure,
  ncoh of 2, half-bin rows, and CBOC(-);
* a start answered late twice, then accepted;
* a secondary-code flip inside the block, which moves the sweep peak off the
  true row;
* a 1,100-chip code, for the rounding of the side offset;
* a second path exactly on the edge of the exclusion zone;
* an empty capture, where every value ties, and a search that fails the
  ratio test;
* a code longer than the row, and a playback that pauses inside a frame;
* a reset in mid-search, a register access in the first clock after it, and
  a new search.

``make -C dv/unit/acq run ONLY=boc`` runs one search of the unit set, and
``make -C dv/unit/acq default`` runs one E1-like SinBOC(1,1) search at 32,768
points with a 4,092-chip code, 81 rows, a flip in the block and a capture of
12 clocks per sample, and prints its time from the end of the capture to the
last record beat taken by the record port.

====================  ==========  ==================================================
build and set         clocks      result
====================  ==========  ==================================================
13, unit, seed 1      3,547,310   all checks pass, Doppler errors below 0.1 bin,
                                  handoff phases within 0.021 chip with the lag
                                  fraction (0.07 chip before it), clocks counted
                                  before it
15, default, seed 1   3,801,671   all checks pass, search time 3,015,172 clocks
                                  (30.70 ms), Doppler error 0.02 bin, run before
                                  the second aligned block and not repeated
====================  ==========  ==================================================

In the flip cases the sweep peak sat one row off the true Doppler, and the
aligned rows brought the estimate back within 0.06 bin of it. The measured
search time is 304 clocks above the formula. The record writer's AXI write
and its response come on top and are not in the unit bench.

Ten faults were planted in copies of the RTL and run against the unit set,
and eight were caught. They were run on the RTL before the timing changes
and have not been repeated since. The zone edge, the side-offset rounding and the peak
tie rule were caught only after the second path, the 1,100-chip code and the
empty capture were added for them. Two survived: the write enable of the
noncoherent buffer taken one stage early, which changes only a write that no
later read uses and is equivalent, and ``>`` in place of ``>=`` in the choice
of the neighbour row, because equal neighbours do not occur in the
synthesized signals. Lint covers Verilator ``-Wall`` of the unit and of the
testbench at 13, 14 and 15 points, slang and Yosys ``read_slang`` with
``check -assert``.
