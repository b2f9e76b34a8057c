Lock detectors (svr_lock)
-------------------------

``svr_lock`` is a pipeline of fixed latency (16 clocks) that takes one entry
at most every 8 clocks from ``svr_loop`` and never stalls. Per-channel state
sits in four two-port RAMs of 48 words, read when an entry arrives and
written when it leaves.

=========================  ===========================================================
file                       contents
=========================  ===========================================================
``svr_lock.sv``            pipeline, entry kinds, result assembly, slew and sync FIFOs
``svr_lock_detect.sv``     arm powers, phase and code lock filters and flags
``svr_lock_cn0.sv``        C/N0 from the power filters by a table logarithm
``svr_lock_bump.sv``       bump-jump counters on the very early and very late arms
``svr_lock_sync.sv``       epoch position, bit sync, sign history, block framing
``svr_lock_search.sv``     secondary-code search engine shared by all channels
``svr_lock_regs.sv``       settings sets, unit status and channel lock state
``svr_lock_mult.sv``       unsigned multiplier in two pipeline stages
``svr_lock_delay.sv``      delay line that keeps side results in step
``svr_lock_pkg.sv``        widths, settings, state words and register layout
=========================  ===========================================================

Secondary-code search
~~~~~~~~~~~~~~~~~~~~~

The searches of all channels share one engine. It copies the channel's sign
history, loads the code one chip per clock from the lock unit's secondary
read port of ``svr_code``, then scores one rotation per clock, so a search of
length ``L`` holds the engine for ``2L + 7`` clocks. The pipeline has
priority on the state RAM and on the secondary port, so a search also waits
one clock for each entry that arrives while it starts or while the code
loads, about ``L / 8 + 1`` clocks. Searches queue in round-robin order. A
queue of 48 searches of 128 chips therefore ends within 13,500 clocks, far
inside the shortest epoch of a signal with a secondary code (1 ms, 98,208
clocks), and every result is ready for the channel's next live dump. An
assertion checks it.

Verification
~~~~~~~~~~~~

``make -C dv/unit/lock test`` lints the unit at 1, 2, 3 and 16 engines
(Verilator ``-Wall``, slang and Yosys ``check -assert``) and runs the unit
testbench at 3 and 16 engines with seeds 1 to 3. The testbench drives
synthetic correlations for eight kinds of channel (E1 starting on either side
peak or on the main peak, L1 C/A data bits, three C/N0 levels, and lock
detectors switching on and off), including secondary codes of 25 chips, a
periodic code whose rotations tie and an empty slot. A reference model of the
unit (``svr_lock_ref_pkg``), written from the specification, predicts every
result, slew and sync, which are compared as they leave, with random
backpressure on the slew and sync ports. Register checks cover the reset
values, written settings and refused accesses. With the lint step and the six
runs, the target reports 7 passed and 0 failed.
