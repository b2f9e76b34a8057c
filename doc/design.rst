Sevres-GNSS design
==================

The block is ten units around one timebase. Two sample streams enter
``svr_dfe``, which conditions them and feeds the correlator engines and the
search. ``svr_corr`` runs 16 engines of three channels each, fed with chip
windows by ``svr_code``. ``svr_ctx`` keeps time, stages and fences channel
configuration and collects the TIC snapshots. ``svr_loop`` serves every dump,
closes the loops and writes the NCO words back, and ``svr_lock`` follows the
same dump stream for bump-jumping, lock detection and sync. The search is
``svr_rsmp`` (resampling, capture and playback), ``svr_fft`` (the transform)
and ``svr_acq`` (the search sequence, peak, verdict and handoff).
``svr_host`` serves the register port and writes the records of three rings
through the AXI4 master.

::

   band 0 --+                                         +--> AGC gain codes
   band 1 --+--> svr_dfe --3-bit samples--+-----------+---------> svr_corr (16 engines, 48 channels)
                                          |                        |  ^ chip windows
                                          v                        |  |
                                    svr_rsmp (resample,            | svr_code (code SRAM, Gold pairs,
                                     capture, playback)            |           secondary codes)
                                          |                        |
                                          v                        v dumps
                          svr_fft <--> svr_acq --handoff--> svr_ctx (timebase, staging, starts,
                                          |                  |      commits, epochs, TIC)
                                          |                  v
                                          |             svr_loop (discriminators, FLL/PLL/DLL)
                                          |                  |      ^
                                          |                  v      |
                                          |             svr_lock (bump-jump, lock, C/N0, sync)
                                          v                  v
                             svr_host: AXI4-Lite registers, interrupts, AXI4 record writer

Units talk over valid/ready handshakes carrying the request and response
structs of ``svr_pkg``, passed to each unit as type parameters. The buses that
move in lock step with the slot counter (samples, chip windows, engine
events, updates taken in a slot clock) carry no handshake of their own. The
host reaches every unit through one register request and response struct,
so ``svr_host`` keeps no unit state except its own.

Each unit takes its register request from an ``svr_reg_slice`` in
``svr_top``, a valid/ready register slice with a skid entry whose ready comes
from a register. The host's request register then drives six slices and no
unit's decode. An access reaches its unit one clock later than without the
slice, and the slice passes one request per clock. With the slices, the
small build passed ``regs``, ``ro_writes``, ``refusals``, ``ctx_registers``,
``tic_start_split``, ``commit_slew_dump``, ``track_bpsk1``,
``loop_mode_mix`` and ``track_hw_e1`` on the seeds of ``dv/top/Makefile``,
run one by one. The
whole ``make test`` was not run on that change.

Clocking and reset
------------------

There is one clock, ``clk`` at 98.208 MHz, three times the 32.736 Msps
sample rate of both bands. Every unit takes its time from the ``svr_ctx``
timebase, which counts slots 0, 1 and 2 and a 48-bit sample counter. The
front ends' strobes may sit at any phase of the period, and ``svr_dfe``
retimes each band onto the period, so sample time is always clock time
divided by three.

``rst_n`` passes through a two-stage synchronizer (``svr_sync_rst``) and
resets every unit together. All control state is reset. Per-channel state
held in RAMs is either cleared after reset (the ``svr_ctx`` staging RAM) or
written by a reseed before it is used.

Time sharing
------------

* Each correlator engine is a barrel pipeline that serves its three channels
  in slots 0, 1 and 2. Channel ``c`` is on engine ``c / 3``, slot ``c % 3``.
* Each ``svr_dfe`` band shares one complex multiplier between its two
  notches and the requantizer, one per slot.
* ``svr_loop`` accepts one dump or reseed every 8 clocks into a fixed-latency
  pipeline, and ``svr_lock`` follows the same entries at the same interval.
  The lock unit's secondary-sync searches share one search engine.
* The code SRAM has one port, shared by window prefetches, refills, the
  replica stream and host accesses. The Gold generator of an engine serves
  its six streams.
* The search phases share one ``svr_fft``. Capture and playback share one
  capture buffer and never overlap.
* The three record streams share the write port of the record buffer, one
  record at a time.

RAMs
----

Every RAM sits behind a wrapper (``svr_ram_1p``, ``svr_ram_2p``) with a
behavioral model for simulation and a mapping onto the SG13G2 SRAM macros
for synthesis. Sizes are for the default build.

=============================  ===================  ========  ==============================
RAM                            words x bits         ports     unit
=============================  ===================  ========  ==============================
code memory                    16,384 x 32          1P        ``svr_code``
slot table and secondary copy  1,536 x 32           1P        ``svr_code``
secondary chips                2 x 512 x 32         2P        ``svr_code``, one per read port
capture buffer                 16,384 x 32          1P        ``svr_rsmp``
signal spectra                 65,536 x 16          1P        ``svr_acq``
replica spectrum               32,768 x 16          1P        ``svr_acq``
noncoherent buffer             2 x 16,384 x 24      1P x 2    ``svr_acq``, banked by parity
FFT delay lines                16,384 x 64 in all   1P        ``svr_fft``, spans 2^8 and up
staging                        768 x 32             1P        ``svr_ctx``
coherent sums, prompts         96 words each        2P        ``svr_loop``
filter state, loop view        48 words each        2P        ``svr_loop``
dump record buffer             256 x 128            2P        ``svr_loop``
lock state                     4 x 48 words         2P        ``svr_lock``
record buffer                  1,024 x 128          2P        ``svr_host``
=============================  ===================  ========  ==============================

Departures from the plan
------------------------

We follow the architecture plan and its review fixes, with these
departures. Each was taken because the plan's text could not be built as
written or left a case open.

* The search captures one code period more than the search needs, and the
  revisit replays one code period from the found code boundary and takes
  the Doppler from five rows. A sign flip inside the block otherwise hands
  the channel off one bin wrong, and the neighbours of a wrong row cannot
  correct it.
* A reseed from ``svr_ctx`` travels through the loop's dump queue behind the
  channel's outstanding dumps, and state writes are checked against the
  generation at write-back. The plan blocked only the old NCO write, which
  let an old dump overwrite freshly seeded filter and lock state.
* An arm while a commit or start is pending answers SLVERR, and a late start
  answers SLVERR (or is returned to the search engine for a new start
  sample). The plan did not say what such requests do.
* The pending slew moves into the remainder at every epoch of the channel,
  not at every dump, so a dry run or a dropped dump does not hold a slew
  back.
* Each Gold register has its own short-cycle length. One length reloading
  both registers cannot describe the L5 codes, where only the first register
  restarts at 8,190 chips.
* The capture ratio field holds only the fraction above one at
  32.768 Msps, because that output rate is above the input rate.
* The handoff multiply in ``svr_acq`` is a sequential shift-and-add. The
  two-stage pipelined 49 x 33 multiply the plan names missed the clock on
  its own, and the handoff runs once per search.
* Each lock settings set names one secondary-code slot, because no shared
  type carries a channel's code slot to ``svr_lock``. That is enough for the
  E1-C and L5 pilots, whose secondary codes are the same on every satellite.

.. include:: design/dfe.rst

.. include:: design/corr.rst

.. include:: design/code.rst

.. include:: design/ctx.rst

.. include:: design/loop.rst

.. include:: design/lock.rst

.. include:: design/rsmp.rst

.. include:: design/fft.rst

.. include:: design/acq.rst

.. include:: design/host.rst
