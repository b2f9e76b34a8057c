Design review
=============

The plan was reviewed before design work by working concrete cases through
it. Each row gives the failing case, its severity, the fix taken, and the
test or run that covers it. A row whose test is not written yet names the
test it needs and says so.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A start or handoff onto a channel that is tracking, during a
       48-channel dump burst with a slew pending, lets the old update
       overwrite the new NCO words, the old partial accumulation become the
       first dump, and the slew move the new code.
     - high
     - A start is fenced like a commit: it increments the generation,
       clears accumulators, slew remainder, pending slew and pending commit,
       and reseeds loop and lock state. Old-generation updates are not
       written. The first epoch after a start gives no dump.
     - top-level test ``start_live`` (default and two-engine builds),
       context unit test, starts onto a live channel
   * - A bump-jump slew or an immediate write aimed at the old configuration
       lands on the sample where a commit restarts the code.
     - high
     - Slews and immediate writes carry a generation. A commit clears the
       remainder and drops older ones. A stale immediate write answers
       SLVERR and is flagged. Order at the epoch is dump, commit, new slews.
     - top-level tests ``commit_slew_dump`` and ``refusals`` (stale
       immediate writes)
   * - A search with coh_ms = 8, a non-power-of-two coh_ms, or a capture
       larger than the buffer.
     - medium
     - The legal set is whole code periods of 1, 2 or 4 ms with
       coh_ms x fs_out <= N_max and coh_ms x ncoh x fs_out <= 2 x N_max.
       Everything else answers SLVERR and is counted.
     - search unit test, refused submits at each limit of the legal set
   * - An AXI error response for one record while later records of the ring
       complete loses them without a count.
     - medium
     - The write index stops at the failed slot. The failed record, those
       in flight behind it and those dropped while the ring is disabled are
       added to the lost counter.
     - host unit test, error responses during a burst
   * - A reset in the middle of a burst to a memory that is not reset lets
       the next burst complete the stale one.
     - high
     - The memory port is reset with the block, or the writer is quiesced
       before a reset of the block alone. No port accepts a transfer during
       reset.
     - host unit test, reset in mid-burst in both cases
   * - The handoff Doppler error of half a 250 Hz bin exceeds the first
       loop's pull-in range.
     - high
     - The revisit recomputes the peak row and its neighbours and
       interpolates the Doppler.
     - search unit test, interpolated Doppler of off-bin signals against its
       model. Not yet written: handoffs across a bin with pull-in and
       secondary sync
   * - Secondary-code reads behind window refills on one SRAM port break the
       loop bound, and straddled words double the refill demand.
     - high
     - Secondary codes have their own RAM. Window words are tagged by word
       index and read once per pass.
     - code unit test at BPSK(10) with maximum slew
   * - One 2 s code-noise run cannot decide a 30 % tolerance.
     - medium
     - B_L = 2 Hz, at least 5 s after settling, three satellites per run,
       and non-commensurate code Doppler.
     - not yet written: the code-noise target run
   * - Bit-reversed inverse FFT output meets a noncoherent buffer banked by
       parity.
     - medium
     - The buffer is addressed by the output index and banked by its lowest
       bit, with an odd read-modify-write latency.
     - search unit test, case ``ncoh2``
   * - The four-quadrant FLL discriminator breaks on data and secondary-code
       sign flips.
     - high
     - atan2(cross x sgn(dot), abs(dot)) until bit or secondary sync.
     - not yet written: pull-in with data and secondary-code sign flips
   * - The group-delay correction of the handoff had the wrong sign.
     - high
     - T_cap is the input time that stored sample 0 shows, and the code
       phase at T_s is -tau x L / N_code + (T_s - T_cap) x r.
     - not yet written: a handoff checked against the RF model's true code
       phase
   * - A TIC record could pair a code phase with epoch counters of another
       sample.
     - medium
     - Epoch counters advance on the engine's epoch event in the same
       sample and are latched at the TIC sample.
     - top-level test ``tic_epoch``, context unit test, TICs on and around
       epochs
   * - An E1 search block of 4 ms is not aligned to the data and
       secondary-code sign flips. A flip inside the block cancels the true
       row, the neighbour rows win with (2/pi)^2 of the power, and the
       neighbours of the wrong row cannot correct it.
     - high
     - The capture holds one code period more than the search needs. The
       revisit replays one code period from the found code boundary,
       transforms it, and takes the Doppler from the five rows around the
       peak.
     - search unit test, sign flip inside the block
   * - A dump still queued or in the loop pipeline when a start or commit
       reseeds the channel writes the old satellite's filter and lock state
       over the seed, and the new satellite's first update pulls the NCO
       toward the old Doppler.
     - high
     - A reseed travels through the dump queue and pipeline behind every
       outstanding dump of its channel. State, NCO and slew writes are
       checked against the channel's generation at write-back.
     - loop unit test, reseed behind a queued dump of the same channel
   * - A second arm while a commit is pending can apply the words of one
       commit with the code of the other, or with half-filled windows.
     - medium
     - An arm is refused with SLVERR while a commit or start of the channel
       is pending, and ``STATUS[1]`` stays set until the commit has taken
       effect in every unit.
     - context unit test, arm refused while pending
   * - A start whose start sample has already passed either waits for the
       counter to wrap or starts late with the phase of the earlier sample.
     - high
     - A host start is accepted only if its start sample is at least 64
       samples ahead, else SLVERR. A late handoff is answered with the
       current sample, and the search engine recomputes the start sample and
       code phase and retries.
     - context unit test, late start refused; search unit test, late
       handoff retried
