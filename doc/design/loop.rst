Tracking loops (svr_loop)
-------------------------

``svr_loop`` is one queue and one pipeline of fixed latency shared by all
channels. The queue keeps dumps and reseeds in arrival order and issues one
entry at most every 8 clocks. Every entry then follows the same schedule of
clocks from its issue, given in the specification, so the loop latency does
not depend on the data or on the other channels beyond the queue wait.

Pipeline
~~~~~~~~

* The dump is read from the engine's holding register, which frees it. The
  entry is passed to ``svr_lock`` one clock after the data arrive, and the
  lock result comes back 16 clocks later, in time to form the coherent sum.
* The six arm values are normalized by one shared shift and enter the
  CORDIC (PLL first, FLL five clocks later) and the restoring divider (DLL).
  The CORDIC does two iterations per clock and takes 10 clocks. The divider
  produces one quotient bit per clock and takes 17 clocks. The two run side
  by side, and the DLL error is the last to arrive.
* The filters read their coefficients in the clocks that use them and write
  the integrators in the write-back clock, where the generation check
  decides whether the entry may write any state.
* The update is held until the engine takes it in its channel's slot clock.
  The record waits for the engine's response, then eight beats are written
  into the record buffer.

Per-channel state sits in two-port RAMs of 48 words (filter state and the
register view) or 96 words (coherent sums and previous prompts). State is
written only in the write-back clock, and a dump of a channel is never issued
while its previous dump is in flight, so the state needs no bypass.

Record buffer
~~~~~~~~~~~~~

Records wait in a buffer of 32 records (a two-port RAM of 256 beats of 128
bits). A slot is reserved at the issue of a dump, the eight beats are written
in clocks ``i + 55`` to ``i + 62``, and the record is streamed in issue order.
The stream never holds up the pipeline.

Ports
~~~~~

==============================  ===  =====================  =====================================================
port                            dir  type                   use
==============================  ===  =====================  =====================================================
``event_i``                     in   ``svr_eng_event_t``    per engine, ``dump`` announces a held dump
``dump_rd_valid_o``             out  1                      reads and frees a holding register
``dump_rd_channel_o``           out  6                      channel of the read
``dump_rd_data_i``              in   ``svr_dump_t``         valid 2 clocks after the read
``reseed_*``                    --   ``svr_reseed_t``       valid/ready from ``svr_ctx``
``upd_valid_o``                 out  1                      NCO update, held until ``upd_ready_i``
``upd_o``                       out  ``svr_upd_req_t``      channel, generation and both words
``upd_rsp_*_i``                 in   ``svr_upd_rsp_t``      written flag and first sample, 3 clocks after the update
``lock_valid_o``, ``lock_o``    out  ``svr_lock_in_t``      one per issued entry, no backpressure
``lock_valid_i``, ``lock_i``    in   ``svr_lock_out_t``     16 clocks (``LockLatency``) after ``lock_o``
``sec_req_o``                   out  ``svr_sec_req_t``      driven to zero (see the known issues)
``rec_*``                       --   ``svr_rec_beat_t``     dump records to the record writer, 8 beats each
``reg_*``                       --   ``svr_reg_req_t``      register port, full 20-bit address
``time_i``                      in   ``svr_time_t``         not used
==============================  ===  =====================  =====================================================

Verification
~~~~~~~~~~~~

``make -C dv/unit/loop test`` lints the three builds with Verilator and
slang, elaborates them with Yosys and runs seeds 1 to 5 on the default
build. The testbench runs the RTL with a behavioral correlator stub (holding
registers, 2-clock reads, updates taken only in the channel's slot clock and
answered three clocks later) and a lock stub that answers every entry 16
clocks later with canned results. A reference model written from the
specification follows the queue and the issue rule clock by clock and
predicts every read, lock entry, update (clock and words) and record word.
The cases are a lone dump, 48 dumps in one sample, a reseed behind a queued
dump of the same channel, a stale generation in both forms, software-loop
mode, a dump that follows its reseed at once, a dump of the new generation
queued ahead of its own reseed, and a random run with extended blocks, both
DLL discriminators and every coefficient set. The host takes records with 0
to 4 clocks of stall after each record, and with 48 dumps in one sample at
most 17 of the 32 record slots were in use.

============================  ==========  ==========================
figure                        measured    requirement
============================  ==========  ==========================
lone dump to update taken     51 clocks   64 clocks
48 dumps, last update taken   426 clocks  512 clocks
service interval              8 clocks    at most 8 clocks
issue to update presented     49 clocks   --
============================  ==========  ==========================

SymbiYosys properties of the queue and the pipeline run under ``make
formal``, and the formal report gives their results.
