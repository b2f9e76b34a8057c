Host port and record writer (svr_host)
--------------------------------------

``svr_host`` joins the block to the system. It serves the AXI4-Lite register
port, forwards each access to the unit that owns its address, keeps the
identity, interrupt, error and ring registers, and writes the records of the
three rings to memory through the AXI4 master.

==================  ==============================================================
module              contents
==================  ==============================================================
``svr_host``        reset release, address decode, unit register ports
``svr_axil_slave``  AXI4-Lite channels, holding registers, access order
``svr_host_regs``   identity, interrupt, error and ring registers, timeouts
``svr_rec_writer``  stream intake, record buffer, free slots, ring queues
``svr_rec_ring``    per ring: enable, error stop, indices, ``LOST``, held records
``svr_rec_axi``     ring select, burst table, AW, W and B channels
==================  ==============================================================

Register port
~~~~~~~~~~~~~

The slave has a one-entry holding register per request channel, so write
address and write data complete in either order, and the next access can
complete its phases while the current one is served. One access at a time
goes out on the internal register bus. The slave records whether a held read
completed before the held write and serves the older one first.

The decode is registered. The host page goes to ``svr_host_regs``, which
answers in the same cycle, and every other mapped address goes to one of six
unit ports with its full 20-bit address:

=====  ==========  ===============================================================
index  unit        addresses
=====  ==========  ===============================================================
0      ``ctx``     ``0x01000``-``0x01FFF``, channel offsets ``0x00``-``0x7F``
1      ``dfe``     ``0x02000``-``0x02FFF`` (bands the build has)
2      ``acq``     ``0x03000``-``0x03FFF``
3      ``loop``    ``0x04000``-``0x047FF``, channel offsets ``0x80``-``0xBF``
4      ``lock``    ``0x04800``-``0x04FFF``, channel offsets ``0xC0``-``0xFF``
5      ``code``    ``0x05000``-``0x05FFF``, ``0x06000``-``0x067FF``, ``0x10000``-``0x1FFFF``
=====  ==========  ===============================================================

A unit request is held until the unit takes it, and the host is ready for the
response only from the unit it is waiting on. Every ready of the block,
including the record streams and ``m_axi_bready``, and the interrupt output
are held low while the synchronized reset is asserted and for two clocks
after.

Record writer
~~~~~~~~~~~~~

The three record streams share one write port of the record buffer, 128
slots of 128 bytes in a 1,024 x 128 ``svr_ram_2p``. A stream owns the port for
a whole record and writes one beat per clock, so a dump record is stored in
eight clocks and records of one stream follow each other without a gap. At a
record boundary the dump stream goes first, unless the record just taken was
a dump and another stream is waiting. Measurement and search take turns. With
every stream busy the dump stream waits for at most one record of four beats,
and the other two for at most three records (20 clocks).

The keep or drop decision is taken on the first beat. A dropped record is
consumed at the same rate without writing the buffer. The ring's room
compares published plus live records against the entries behind
``RD_INDEX``. The compare runs over two register stages (index gap, then sum
against the ring size), so it is made for zero, one and two extra records,
and the one matching the records accepted in the last two clocks is used.
Publishing and errors only lower the fill level, so the late view is safe.

Free slots are a bitmap. The next free slot is searched by a binary tree one
clock ahead, both with and without the slot on offer, so the intake only
selects between two registered answers. Released slots rejoin the bitmap one
clock later. Completed records wait in one linked list per ring, in
production order.

``svr_rec_axi`` picks the rings round robin. A record leaves its list as one
burst, its address and the ring's ``LOST`` value are taken at that moment,
and the burst enters an eight-entry table in issue order. The AW register
takes a new burst once the previous address has been accepted. The W side
walks the table independently of AW, reads one 128-bit word per slot beat
into a three-word queue and sends each word as two 64-bit beats. The queue
depth hides the read latency, so ``wvalid`` never drops inside a burst. Word
1 bits [15:0] of beat 0 are replaced on the way out. Responses return in
table order and free the slot.

``svr_rec_ring`` counts live records (held and still publishable) and, after
an error, doomed records. An OKAY response for a live record publishes it. An
error response for a live record stops the ring, counts the record in
``LOST`` and turns every other held record of the ring into a doomed one.
Doomed records in flight are counted lost as their responses return, and
doomed records still queued are discarded from the head of the list at one
per clock, each counted lost, without a burst. The issue index returns to
``WR_INDEX``. The writer does not wait for bursts in flight before a reset.

Records that a producer drops before the writer arrive as a count per ring
and clock on ``rec_drop_i``. The count is registered on entry and added to
``LOST`` together with the writer's own drops, flushes and failed bursts of
that clock, so ``LOST`` rises by up to 49 at once and raises the lost
interrupt like any other loss.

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
plain slack       +1.297 ns, no failing endpoint
repaired slack    -18.725 ns
cells             18,523 (guide 25,000)
cell area         326,851 um2
flops             3,415
SRAM macros       4
================  ==============================

The worst plain path starts or ends at a port of the unit. The worst
register path, with +1.833 ns, runs from the read port of the record buffer
macro into the W data queue (``word_data_q``).

The unit is within its guide and misses the clock by 18.725 ns after repair.
The repaired figure is only an estimate, because ``repair_design`` without
placement leaves nets of 150 to 600 loads unbuffered. The repair of the
layout flow after placement (``make pnr``) gives the real figure.

Verification
~~~~~~~~~~~~

``make -C dv/unit/host test`` runs ``svr_host`` with six stub units
(register files with random ready and response delays), the AXI4-Lite host
model, the AXI4 memory model with stalls and injected errors, and the ring
scoreboard, which checks that every produced record is published once, in
order per ring, or counted once in ``LOST``. It checks the lost field of every
published record.

=================  ==================================================================
case               what it does
=================  ==================================================================
registers          identity, strobes, unmapped and absent addresses, ring register
                   rules, 600 routed unit accesses in each AW and W order, reads
                   racing writes, access order monitor
wrap               750 records into 4 KB rings with a consumer, several wraps
full_ring          100 records into a 64-entry ring without a consumer, 36 lost
full_buffer        memory stalled, 260 records, 132 lost, first-beat waits bounded
axi_errors         five SLVERR and DECERR responses in a stream of 360 records
error_stop         error stop, drops while disabled, resume at the failed slot
interrupts         every source, masking, clear in the cycle of a fire
reset_burst        reset inside a W burst with the memory port reset, access in
                   the first clock after reset
reset_quiesced     rings disabled and idle, then the block reset alone
upstream_drops     records dropped upstream in bursts of up to 48 (measurement) or 4,
                   alone, with traffic, with full rings and on a disabled ring
=================  ==================================================================

A copy of the RTL that leaves the upstream count out of ``LOST`` fails the
default build's run of seed 1 on the writer's lost-count assertion.

The record path is proved unbounded by ``svr_rec.sby`` at 4 slots, 2 bursts
in flight and 4-bit indices. The writer's, the rings' and the master's
assertions are the properties, and the invariants that the induction needs
are assertions in the same files, so every host simulation checks them too.
The configuration, the environment and the reasons the result covers the
default build are given in the formal proofs note (``doc/formal.rst``).
