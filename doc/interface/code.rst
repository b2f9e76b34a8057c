Codes
-----

``svr_code`` holds the spreading codes and serves each engine the code
words its arms read. It answers three windows of the register map: the code slot
table, the secondary codes and the code memory. An access to any other
address, or to an unlisted word of a slot, answers SLVERR and changes
nothing. Reserved bits read as zero. Every register of the block can be
read and written, so the map's rule for read-only registers (a write is
ignored and answers OKAY) has no case here. The RAM contents are undefined
after reset, so software writes every word of a slot before a channel or a
search uses it.

Code slot table
~~~~~~~~~~~~~~~

Slot ``s`` (0 to 63) has its registers at ``0x05000 + 0x40 x s``. Each
component has a SOURCE word and four generator words, which are used only
when SOURCE selects a Gold code.

==========  =================  ====  ==============================================
offset      name               acc   fields
==========  =================  ====  ==============================================
``0x00``    ``CODE``           RW    [13:0] length in chips, 0 means 16,384,
                                     [16] single component
``0x04``    ``PILOT_SEC``      RW    [7:0] pilot secondary length, 0 to 128
``0x08``    ``DATA_SEC``       RW    [7:0] data secondary length, 0 to 128
``0x10``    ``PILOT_SOURCE``   RW    [13:0] first code memory word, [16] Gold code
``0x14``    ``PILOT_A_TAPS``   RW    [13:0] feedback taps of register A
``0x18``    ``PILOT_A_INIT``   RW    [13:0] initial state of A, [29:16] short cycle of A
``0x1C``    ``PILOT_B_TAPS``   RW    [13:0] feedback taps of register B
``0x20``    ``PILOT_B_INIT``   RW    [13:0] initial state of B, [29:16] short cycle of B
``0x24``    ``DATA_SOURCE``    RW    as ``PILOT_SOURCE``
``0x28``    ``DATA_A_TAPS``    RW    as ``PILOT_A_TAPS``
``0x2C``    ``DATA_A_INIT``    RW    as ``PILOT_A_INIT``
``0x30``    ``DATA_B_TAPS``    RW    as ``PILOT_B_TAPS``
``0x34``    ``DATA_B_INIT``    RW    as ``PILOT_B_INIT``
==========  =================  ====  ==============================================

Offsets ``0x0C``, ``0x38`` and ``0x3C`` are unmapped. Both components share
the length in ``CODE``. A code has 128 to 16,384 chips, and a length of 1
modulo 32 is not allowed, because the last word of such a code holds a
single chip, and an engine that asks for word ``k + 2`` as its earliest arm
enters word ``k`` then has less than one word of lead at the wrap. A write of ``CODE`` answers SLVERR and changes
nothing when its length field is 1 to 127 or 1 modulo 32 (129 or 16,353, for
example), or when exactly one of the strobes of bytes 0 and 1 is set. A
write of byte 2 alone changes only the single flag. With ``CODE[16]``
set the data arm reads the pilot code, and the data SOURCE and generator
words are ignored. The flag does not change the secondary codes, which are
looked up by the component asked for. A secondary length above 128 is stored
as written and is not checked.

Secondary codes
~~~~~~~~~~~~~~~

The chips of slot ``s`` and component ``k`` (0 pilot, 1 data) sit at
``0x06000 + 0x20 x s + 0x10 x k``, four words per component. Secondary chip
``i`` is bit ``i mod 32`` of word ``i / 32``, and a set bit means -1. A
lookup on ``sec_req_i`` (the lock unit's port) is answered on ``sec_rsp_o``
two clocks after its request with the chip and the component's secondary
length.

Code memory
~~~~~~~~~~~

Word ``w`` of the code memory (0 to 16,383) is at ``0x10000 + 4 x w`` and can
be read and written. Chip ``j`` of a memory code with first word ``B`` is bit
``j mod 32`` of word ``B + (j / 32)``, modulo 16,384, and a set bit means -1.
The bits of the last word beyond the code length are not used. A write first
waits for its in-use check (below), which takes 13 clocks in every build,
plus the rest of a start or arm already being taken (at most 23 clocks). A
host access then waits behind code fetches for at most 16 clocks, and a
write with partial strobes reads the word and writes the merged value.

Gold codes
~~~~~~~~~~

Each register has 14 stages. Stage ``k`` is bit ``k - 1`` of its TAPS and INIT
fields. A register of ``n`` stages uses stages 1 to ``n`` and has stage ``n``
set in its taps. For chip ``j`` of a code of length ``L``:

1. At ``j = 0`` both registers hold their initial states.
2. A register with a nonzero short cycle ``C`` is reloaded with its initial
   state before every chip ``j`` that is a nonzero multiple of ``C``.
3. The output of a register is its highest tapped stage. A register whose
   taps are zero outputs 0.
4. The chip is the exclusive or of the two outputs, and 1 means -1.
5. Each register then shifts by one stage toward the higher stages. Stage 1
   takes the parity of the stages selected by the taps.
6. After chip ``L - 1`` both registers start again at step 1.

The GPS C/A code of PRN 1 is, for example, A with taps ``0x204`` and initial
state ``0x3FF`` (G1), and B with taps ``0x3A6`` and the G2 state whose stage
10 output equals the phase-selector sum of cells 2 and 6. Each register of a
pair has its own short cycle, because the GPS L5 codes restart the first
register after 8,190 chips while the second runs on.

Word service
~~~~~~~~~~~~

Every engine fetches the 32-chip words of its channels' codes from
``svr_code`` on ports of its own. The unit copies a slot into a channel's
assignment when it takes a start or arm, tells the engine, and from then on
serves the engine's word requests against that copy, so a later change of
the slot table never reaches a code that is running.

=======================  ===  =====================  ==============================================
port                     dir  type                   meaning
=======================  ===  =====================  ==============================================
``word_req_valid_i[e]``  in   bit                    head of engine ``e``'s request queue is valid
``word_req_ready_o[e]``  out  bit                    the head is taken
``word_req_i[e]``        in   ``svr_word_tag_t``     slot in the engine, component, word index,
                                                     bank and stamp of the word asked for, and
                                                     the engine's entry state (``chan``)
``word_valid_o[e]``      out  bit                    one returned word, without a ready
``word_o[e]``            out  ``svr_word_t``         the request's tag and 32 chips
``word_credit_i[e]``     in   bit                    one landing entry of engine ``e`` freed
``armed_valid_o[e]``     out  bit                    a pending assignment has been written
``armed_o[e]``           out  ``svr_code_armed_t``   slot in the engine, stamp, code length
                                                     (0 means 16,384), single flag and code slot
``event_i[e]``           in   ``svr_eng_event_t``    the engine's events, not used
``gold_miss_o``          out  16 bits                saturating count of Gold misses
=======================  ===  =====================  ==============================================

Assignments
^^^^^^^^^^^

Each channel has two assignments (entries) in this unit. An entry holds the
slot's length, single flag, sources and generator words as they were when
the start or arm was taken, and the stamp of that command. The stamp of a
channel counts its starts and arms modulo 256, so each start or arm carries
the stamp of the one before plus one. Its value after reset is undefined.

The engine keeps the entry state of each of its channels: a bit that names
the current entry, a live bit per entry and the code slot of each entry,
all zero after reset. It sends them in the ``chan`` field of
``word_req_i[e]`` in every clock, whether or not the request is valid:

==============  ==========================================================
field           meaning
==============  ==========================================================
``head_live``   live bits of the channel that ``slot`` names, after this
                clock's commit, start or stop
``turn_slot``   the channel at stage 0, which steps through 0, 1 and 2,
                one slot each clock
``turn_cur``    current bit of that channel
``turn_live``   its live bits
``turn_code``   the code slot of each of its entries
==============  ==========================================================

The engine changes the state in the channel's stage-2 clock, two clocks
after its stage 0:

* A commit (``committed`` event) flips the current bit, so the pending
  entry becomes current with its stamp, and releases the entry it leaves.
* A start or stop releases both entries.
* The armed notice makes the entry that is not current live, with the
  notice's code slot.

A start or arm writes the entry that is not current in the first clock, after
the slot and its row have been read, in which ``turn_slot`` names the channel.
``armed_valid_o[e]`` is asserted for one clock in that clock, with the stamp
the engine must use for that code's words. The engine always takes it, in
the channel's next stage-2 clock. The engine must not present a ``committed``
event of the channel in that clock.

Requests
^^^^^^^^

A request is a valid/ready handshake, and ``word_req_i[e]`` apart from its
``chan`` field must stay unchanged while it is valid and not taken. The
``chan`` field of a returned word is zero. Each request is decided once it
is at the head, the engine holds a credit and the engine's generator has
room for a job.

* A request whose stamp equals the stamp of a live entry of its channel is
  served from that entry. The bank field is not used to find the entry, and
  it is returned unchanged. A data request of a single-component code is
  served from the pilot code.
* A request whose stamp is 1 to 127 ahead of the channel's latest stamp,
  modulo 256, waits. It is not taken, and the engine's head is decided
  again 15 clocks later.
* Any other request is stale. It is taken and dropped without using a
  credit, and it never reaches the code SRAM or a Gold stream.

Pending-bank heads are decided before current-bank heads, round-robin over
the engines within each class. The unit decides at most one request per
clock, and an engine has one request being decided at a time.

Credits and returned words
^^^^^^^^^^^^^^^^^^^^^^^^^^

Every engine has ``LandingWords`` = 2 credits at reset. A served request
uses one, and each ``word_credit_i[e]`` pulse gives one back, so an engine
never has more than two words that it has not credited. A credit must not
be returned for a word that has not arrived. ``word_valid_o[e]`` carries
the request's tag and the chips, where bit ``k`` is chip
``32 x index + k``. The bits beyond the code length are the code memory's
own bits for a memory code and 0 for a Gold code. The unit sends no word
that was not asked for, and each request served gives exactly one word.

Memory codes
^^^^^^^^^^^^

Word ``k`` of a memory component with first word ``B`` is code memory word
``B + k`` modulo 16,384. Served memory requests queue for the code SRAM in
the order they were decided.

Gold codes
^^^^^^^^^^

Each engine has one Gold generator, which makes two chips per clock (16
clocks for a whole word, and about 19 with its setup). It serves the
streams of the engine's channels, one for each channel, component and
entry. A Gold stream cannot seek:

* a request for word 0 starts the stream from the initial states;
* a request for the word after the last one the stream made (word 0 after
  the last word of the code) continues it;
* any other request is a Gold miss. It is taken, returns no word, gives its
  credit back and adds one to ``gold_miss_o``.

A stream belongs to its entry, so a commit leaves its next word unchanged.
A stream of an entry that a start or arm rewrites starts again at word 0,
because the stamp it continues under no longer matches.

Timing of the service
^^^^^^^^^^^^^^^^^^^^^

A memory word is returned about 11 clocks after its request reaches the
head with a credit, when nothing else waits for the code SRAM. A Gold word
takes about 26 clocks when its generator is idle, and the generator can
hold one more job while it runs. A start at the minimum lead (``StartLead`` = 64 samples) reaches its
first epoch 192 clocks after it is taken at the earliest, and the three
channels of one engine started together on Gold codes in both components
owe 12 words to one generator, about 230 clocks in all. An engine must
therefore ask for word 0 of each component of a channel before its word 1. The commit
guard ``CommitGuardChips`` = 64 gives an arm about 439 clocks before its
words 0 are read, at the fastest code that the correlator's code rate rule
allows (0.375 chip a sample with a slew of 1/16 chip a sample on top), and
about 658 clocks before its words 1 are. The three channels of one engine
armed together on Gold codes in both components owe 12 pending words, about
230 clocks of one generator, beside their current words, which take about
114 clocks of every 219.

The replica stream for the search sends ``ceil(L / 32)`` beats of 32 chips
from chip 0 of a slot and component, with the count of valid chips (32
except in the last beat) and ``last`` on the final beat. It applies the
single-component flag.

Codes in use
~~~~~~~~~~~~

A write that would change a code while it is read is refused. It answers
SLVERR and changes nothing. Reads are never refused.

* A write to any word of slot ``s``, in the slot table or in its secondary
  codes, is refused while ``s`` is in use: a live entry of a channel names
  ``s``, a start or arm of ``s`` is being taken, or the replica stream
  reads ``s``.
* A write to the secondary chips of slot ``s``, or to its ``PILOT_SEC`` or
  ``DATA_SEC``, is also refused while ``svr_lock`` holds ``s`` on
  ``sec_held_i``, which it does for a lock set's secondary slot whether or
  not ``s`` is any channel's code slot (see the lock unit). The other words
  of such a slot can be written.
* A write to code memory word ``w`` is refused while ``w`` belongs to a
  memory code in use: a component of a live entry of any channel, of a
  start or arm being taken, or the component that the replica stream reads
  from memory (both components of its slot until it has read ``CODE``).
  Word ``w`` belongs to a component with first word ``B`` and length ``L``
  when ``(w - B) mod 16,384`` is at most ``(L - 1) / 32``.
* A channel uses an entry from the clock its start or arm is taken until
  the entry is released (above), which takes effect in the clock the engine
  shows the release. The replica stream uses
  its slot from the clock its request is taken until its last beat has
  been read from memory or generated.
* The check is made before the write. From the start of the check until
  the write is done no command and no replica request is taken. A start
  or arm already being taken is finished first. A start or arm taken after
  an accepted write sees the new contents.

A stopped channel is free once its engine applies the stop, but ``svr_lock`` looks up
its secondary chips while its last dump is processed, so software lets that
dump be written before it rewrites the slot.

Commands
~~~~~~~~

* A second start or arm of a channel replaces its pending entry, and the
  requests still queued under the old stamp become stale. A stop releases
  the channel at once.
* The command port takes a start or arm every 8 to 10 clocks for a memory
  code, and every 19 to 21 clocks when both components are Gold codes, while
  the slot's ``CODE``, SOURCE and generator words and the channel's
  assignment are read and the channel's stage-0 clock is awaited.
