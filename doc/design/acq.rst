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
   buffer for its statistics. The aligned block is then played from the
   peak's code phase and transformed, and five single-block rows around the
   peak row are correlated from it.
#. Doppler, verdict, handoff and record. Sequential square roots, a
   restoring divider and one shift-and-add multiplier form the estimate and
   the start words, and four record beats leave on the record port.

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
``svr_acq_mul.sv``       multiplier split over two pipeline stages
``svr_acq_shiftmul.sv``  shift-and-add multiplier of the handoff
``svr_acq_divide.sv``    sequential restoring divider
``svr_acq_pkg.sv``       types and constants of the unit
=======================  ==========================================================

Every RAM scales with ``Cfg.FftLog2Max``: the signal RAM has
``2^(FftLog2Max+1)`` words, the replica RAM ``2^FftLog2Max`` and each bank of
the noncoherent buffer ``2^(FftLog2Max-1)``.

Multipliers
~~~~~~~~~~~

The multipliers were synthesized alone with Yosys and timed by OpenSTA at the
slow corner and 10.18 ns: the 16 x 16 squares had 3.6 ns of slack and the
25 x 9 verdict products 2.5 ns. A 49 x 33 product in two stages missed by
5.4 ns, so the handoff uses the shift-and-add multiplier, 32 clocks per
product. In ``make synth`` the whole unit misses the clock (see the known
issues).

Search time
~~~~~~~~~~~

From the end of the capture the sweep waits for one signal frame and its
drain, runs ``R x ncoh`` frames back to back and drains, then the revisit
plays and transforms the aligned block and runs 5 rows and a drain. With
``ncoh`` of 2 or more the ``ncoh`` recomputed frames and one more drain come
before the aligned block. For the E1 case (``N = Nc = 32,768``, latency
32,821 clocks, 81 rows, ncoh 1) that is

``2 x (32,768 + 32,821) + (81 + 5) x 32,768 + 2 x 32,821 = 3,014,868``

clocks or 30.70 ms, plus a few hundred clocks for the playback requests, the
handoff arithmetic and the record. The replica frame runs during the capture.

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
* that the sweep frames run back to back.

The unit set runs on the 8,192-point build:

* reset values, an unmapped address and a write to a read-only register;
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
13, unit, seed 1      3,227,022   all checks pass, Doppler errors below 0.1 bin,
                                  handoff phases within 0.07 chip
15, default, seed 1   3,801,662   all checks pass, search time 3,015,163 clocks
                                  (30.70 ms), Doppler error 0.02 bin
====================  ==========  ==================================================

In the flip cases the sweep peak sat one row off the true Doppler, and the
aligned rows brought the estimate back within 0.06 bin of it. The measured
search time is 295 clocks above the formula. The record writer's AXI write
and its response come on top and are not in the unit bench.

Ten faults were planted in copies of the RTL and run against the unit set,
and eight were caught. The zone edge, the side-offset rounding and the peak
tie rule were caught only after the second path, the 1,100-chip code and the
empty capture were added for them. Two survived: the write enable of the
noncoherent buffer taken one stage early, which changes only a write that no
later read uses and is equivalent, and ``>`` in place of ``>=`` in the choice
of the neighbour row, because equal neighbours do not occur in the
synthesized signals. Lint covers Verilator ``-Wall`` of the unit and of the
testbench at 13, 14 and 15 points, slang and Yosys ``read_slang`` with
``check -assert``.
