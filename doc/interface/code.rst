Codes
-----

``svr_code`` holds the spreading codes and hands each engine the chips its
arms read. It answers three windows of the register map: the code slot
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
single chip and the four words of a ring cannot then hold the words on both
sides of the arms at the wrap. A write of ``CODE`` answers SLVERR and changes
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
lookup by the loop or lock unit is answered two clocks after its request
with the chip and the component's secondary length.

Code memory
~~~~~~~~~~~

Word ``w`` of the code memory (0 to 16,383) is at ``0x10000 + 4 x w`` and can
be read and written. Chip ``j`` of a memory code with first word ``B`` is bit
``j mod 32`` of word ``B + (j / 32)``, modulo 16,384, and a set bit means -1.
The bits of the last word beyond the code length are not used. A write first
waits for its in-use check (below), about 55 clocks in the default build,
or 2 clocks while no channel, command or replica stream uses a code. A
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

Chip windows
~~~~~~~~~~~~

Each channel has a window per component, a ring of four 32-chip words
tagged by their word index in the code, and ``svr_code`` presents to every
engine, in the slot clock of a channel, the windows of that channel for the
current sample. A ring word carries ``valid``, its word index and 32 chips,
where bit ``k`` is chip ``32 x index + k``. The words of a ring are in no
particular order, and the data ring equals the pilot ring for a
single-component code. ``length`` is the current code length and
``length_next`` the length of the pending start or commit, or the current
length when nothing is pending, both with 0 for 16,384.

* The engine event of sample ``n`` must arrive one or two clocks after the
  window of that sample was presented. A committed event in sample ``n``
  makes the window presented for sample ``n + 1`` the new code.
* After a commit the rings hold words 0 and 1 of the new code from a
  prefetch, and the words behind chip 0 are absent until the next epoch.
* After a start the rings hold word 0 of every component at the first
  epoch. A memory component also holds word 1 then. A Gold component may
  bring word 1 later, and holds it from 64 samples after the first epoch on.
* A commit whose prefetch is not complete still switches codes, counts a
  window miss and refetches the missing words.

The replica stream for the search sends ``ceil(L / 32)`` beats of 32 chips
from chip 0 of a slot and component, with the count of valid chips (32
except in the last beat) and ``last`` on the final beat. It applies the
single-component flag.

Codes in use
~~~~~~~~~~~~

A write that would change a code while it is read is refused. It answers
SLVERR and changes nothing. Reads are never refused.

* A write to any word of slot ``s``, in the slot table or in its secondary
  codes, is refused while ``s`` is in use: a channel runs ``s`` or has it
  pending from a start or arm, the command port holds a start or arm of
  ``s``, or the replica stream reads ``s``.
* A write to the secondary chips of slot ``s``, or to its ``PILOT_SEC`` or
  ``DATA_SEC``, is also refused while ``svr_lock`` holds ``s`` on
  ``sec_held_i``, which it does for a lock set's secondary slot whether or
  not ``s`` is any channel's code slot (see the lock unit). The other words
  of such a slot can be written.
* A write to code memory word ``w`` is refused while ``w`` belongs to a
  memory code in use: a component of the current or pending code of a
  channel, of a start or arm being taken, or the component that the replica
  stream reads from memory. Word ``w`` belongs to a component with first
  word ``B`` and length ``L`` when ``(w - B) mod 16,384`` is at most
  ``(L - 1) / 32``.
* A channel uses a pending code from the clock its start or arm is taken
  until its commit or the next command of the channel, and its current code
  until a start or stop. The replica stream uses its slot from the clock its
  request is taken until its last beat has been read from memory or
  generated.
* The check is made before the write. While a slot write is checked and
  done, and from the end of the check of a code memory write until the
  write is done, no command and no replica request is taken. This lasts the
  wait for the slot-table port or the SRAM port (16 clocks at most for the
  latter) and the rest of a command already being taken. A start or arm
  taken after an accepted write sees the new contents, and a write checked
  while a start or arm of the code is being taken is refused.

A stopped channel is free at once in this unit, but ``svr_loop`` and
``svr_lock`` look up its secondary chips while its last dump is processed,
so software lets that dump be written before it rewrites the slot.

Commands
~~~~~~~~

* A second start or arm of a channel replaces its pending code, and words
  still in flight for the old one are dropped. A stop releases the channel at
  once.
* The command port takes a start or arm every 6 clocks or so, while the
  slot's ``CODE`` and both SOURCE words are read.
