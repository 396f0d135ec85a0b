.. ===========================================================================
.. specification.rst : Driffield-ACL design specification
.. ===========================================================================

==================================
Driffield-ACL Design Specification
==================================

1 Design
========

Driffield-ACL is a multi-field packet classifier for the ingress policy
stage of a switch. It holds up to 3,072 IPv4 or 1,024 IPv6 five-tuple rules
in 12 bit-vector tiles of 256 slots, and 64 further rules in a ternary
overflow branch (the TCAM). It classifies one header per clock at a fixed
latency of 23 cycles and returns the action of the best matching rule.

The tiles use the chunked bit-vector method with incremental update
described in the reference document *An Impulse-C Hardware Accelerator for
Packet Classification Based on Fine/Coarse Grain Optimization* (section 4).
The key of a header is cut into 8-bit chunks. Each chunk value indexes a
chunk table that holds the ID of a deduplicated 256-bit vector, one bit per
rule slot. The vectors of all chunks are ANDed and the winning slot is
found by a priority encoder. Rules that would blow up a tile's vector
memories are placed in the TCAM instead, and the two branches are merged by
priority at the end, as proposed in the reference document *Reducing Memory
in High-Speed Packet Classification* (sections 3 and 4).

Rules are edited in a shadow copy of the rule set while lookups read the
active copy. A commit makes the shadow copy active between two header
acceptances. Every header is tagged at entry with the epoch current at that
moment, and every table read selects the data of that epoch, so a header
never sees a mix of two rule sets.

The block has one clock and one asynchronous active-low reset. What is seen
at the ports, the register map and the command formats are specified in the
interface specification. The unit interfaces are given in the unit
interface document.

2 Keys
======

2.1 Chunk layout
----------------

An IPv4 key has 13 chunks and an IPv6 key 37, laid out as in the following
table. Addresses and the metadata word are cut most significant byte first,
so chunk 11 (35 for IPv6) holds metadata bits 15:8 and chunk 12 (36) bits
7:0.

.. list-table::
   :header-rows: 1

   * - Family
     - Chunks
     - Contents
   * - IPv4
     - 0-3, 4-7
     - Source address, destination address
   * - IPv4
     - 8, 9
     - Source-port interval, destination-port interval
   * - IPv4
     - 10, 11-12
     - Protocol, metadata
   * - IPv6
     - 0-15, 16-31
     - Source address, destination address
   * - IPv6
     - 32, 33
     - Source-port interval, destination-port interval
   * - IPv6
     - 34, 35-36
     - Next header, metadata

A port chunk holds the 7-bit index of the elementary interval that contains
the port, with a zero top bit. The metadata word is DSCP (6 bits), SYN,
ACK, FIN, RST, the fragment flag and the 5-bit ingress port, 16 bits in all.

An IPv6 gang is three aligned tiles (``3g``, ``3g+1``, ``3g+2``). Gang
position ``p`` holds chunks ``13p`` to ``13p+12`` of the IPv6 key. Positions
37 and 38 of the last tile do not exist in the key and are fed zero, and
every rule covers every value there.

2.2 TCAM key
------------

The TCAM matches the raw fields with 16-bit ports, as the 312-bit word
``{metadata, protocol, dst_port, src_port, dst_addr, src_addr}``. IPv4
addresses occupy the low 32 bits of each address field. An IPv4 entry only
uses 120 of the bits, and its other mask bits are cleared by the engine.

2.3 Port ranges
---------------

Each port field has a sorted list of up to 127 16-bit boundaries per bank.
The interval index of a port is the number of boundaries at or below it, so
the 128 elementary intervals are ``[0, b0)``, ``[b0, b1)`` and so on. A
tile rule's port range must start and end on boundaries, so every range is
held exactly as a set of whole intervals. Adding a boundary splits one
interval. Every tile's port-chunk table is renumbered in the shadow bank,
and the entry of the split interval is duplicated, so no vector changes.

Each boundary and the count of each list is a record with its own SECDED
check bits, 128 records per list and 512 in all. The overall parity of
every record is taken in every cycle. An IPv4 or IPv6 header depends on
all 128 records of the source list and of the destination list of its
bank, used or not. When any of them has odd parity in the cycle the
header's ports are compared, or is poisoned, the header gets the error
result. Non-IP headers match no rule and never get it.

A record whose parity turns odd is decoded and rewritten by the encoder's
repair port without a pipeline slot. A single-bit upset that appears in
cycle ``t`` is corrected by the start of cycle ``t + 4`` when no other
record of the encoder is bad and no resync is running, so at most the
headers compared in four cycles get the error result. A background sweep
decodes one record per cycle and so every record once per 512 cycles
while no bad record and no engine read of a list (a boundary command or a
range translation) competes for the port. Lookups rely on the parity and
the sweep alone. The sweep finds the even-weight upsets that the parity
misses, so an even-weight upset can give wrong results for up to 515
cycles before it is restored or poisoned. An engine read of a shadow list
also checks the check bits of every record (section 6.5). A record found
uncorrectable is restored from the other bank or poisoned as described in
section 4. A poisoned record gives the error result to every header of
its bank and the uncorrectable status to every boundary command and range
translation on its list, until a write or a resync replaces it.

3 Lookup Pipeline
=================

3.1 Stages
----------

The pipeline has the stages of the following table. The latency from
acceptance to the result register is 23 enabled cycles for every header, in
both profiles and in every update state.

.. list-table::
   :header-rows: 1

   * - Stages
     - Work
   * - p0
     - Header accept, maintenance slot insertion, epoch tag
   * - p1-p4
     - Layer 2, layer 3, extension headers, transport fields
   * - p5-p6
     - Port interval encode against the header's bank (127 comparators
       per field, then a thermometer-to-index encode), chunk assembly
   * - p7-p8
     - Chunk table read and correction
   * - p9-p11
     - Vector read, correction, 13-way AND
   * - p12
     - Gang AND, profile and family masking, slot-valid masking
   * - p13-p16
     - 256-way minimum over (priority, slot) per tile. TCAM match and
       minimum run in parallel from p5.
   * - p17-p19
     - Tile merge, then merge with the TCAM winner
   * - p20-p21
     - Action read and correction. The counters take the winner at p20,
       read at p21 with the action unit's error flag, update at p22 and
       write at p23
   * - p22
     - Result register

3.2 Stalls
----------

Every stage advances on one enable, ``pipe_en``, which is a flop output of
the result queue. The result queue has room for every result that can
arrive after it asks for a stall. A RAM keeps its read data until its next
read, and no read is issued while the pipeline is stalled, so a stall never
loses or repeats a read. Results never drop or reorder.

3.3 Maintenance slots
---------------------

A maintenance slot is a pipeline slot without a header. The update engine
uses it for the one-port RAMs of the lookup path (vector memories, action
RAM, counters). The operation a slot performs on a RAM is bound when the
slot reaches that RAM, so an operation that depends on the result of the
previous slot's read can use the next slot. While a header is waiting the
ingress inserts at most one slot in any four consecutive cycles. That keeps
at least 0.75 headers per cycle (337.5 million per second at 450 MHz) while
updates run back to back. When no header is waiting a slot can be inserted
every cycle.

The scrubber also asks for slots, for the chunk-table and vector reads of
its tile walk. The engine's request always wins. The scrubber gets a slot
in a cycle in which no header is waiting, so it costs no header. While a
header is waiting it gets one only from its starvation guard, which is off
after reset. With the guard set to ``G`` cycles it takes at most one slot in
``G`` cycles, and the one-in-four rule counts its slots together with the
engine's.

3.4 Priority
------------

Lower priority values win. On equal priority the lower rule ID wins, within
a tile, between tiles and between the tiles and the TCAM. Tile ``t`` slot
``s`` is rule ``256t + s``, the rules of an IPv6 gang use the IDs of its
lead tile, and TCAM entry ``i`` is rule ``3072 + i``. A miss gives the
default action of the header's epoch, which also stands for the universal
rule, so no slot holds it.

4 Storage
=========

Every table carries SECDED check bits (an extended Hamming code, so the
all-zero word is valid). The tables are listed in the following table. The
RAM wrappers map arrays over 4,096 bits onto the ASAP7 macros and keep
smaller ones in flops.

.. list-table::
   :header-rows: 1

   * - Table
     - Shape per instance
     - Instances at full size
     - Access
   * - Chunk table, lookup copy (L)
     - 128 words of two entries (``v``, ``v + 128``), each entry one 6-bit
       ID per bank with its own check bits
     - 156
     - Read by lookups, written by the engine
   * - Chunk table, engine copy (E)
     - As L
     - 156
     - Read and written by the engine
   * - Vector memory
     - 64 x (256 + 10 check bits)
     - 156
     - One port, lookups and maintenance slots
   * - Lane metadata
     - Per tile and ID: two per-bank reference counts and a signature
     - 39 lanes
     - Engine only
   * - Slot records, lookup copy
     - Valid, priority, action column, counter generation and one parity
       bit per slot and bank, in flops without reset
     - 12 x 256 x 2
     - Read whole by every lookup, written by the engine, the resync and
       the repair
   * - Slot records, master copy
     - 64 words of four slots, each slot with both banks' records (valid,
       stale, priority, action column, counter generation) and their own
       check bits, in a one-read one-write RAM
     - 12
     - Engine, resync, repair and sweep, never lookups
   * - TCAM entries
     - Content (value, mask, family, priority, 640 + 11 check bits) and
       per bank valid, action column, counter generation (3 + 4 check
       bits), in flops
     - 64
     - Lookups, engine and repair port
   * - Port boundaries
     - 127 boundaries (16 + 6 check bits) and a count (7 + 5 check bits)
       per field and bank, in flops
     - 2 x 2
     - Lookups, engine and repair port
   * - Action RAM
     - Two columns of (rule count) x (32 + 7)
     - 1
     - One port, lookups and maintenance slots
   * - Rule counters
     - Two generation columns of 32-bit packets and 48-bit bytes per rule
       and for the default action
     - 1
     - One read and one write port
   * - Command and completion queues
     - 64 command images and 64 completion records
     - 1 each
     - Register block and engine

The L and E copies of a chunk table are always written together, so they
hold the same data. E lets the engine walk a table at two entries per cycle
without taking lookup cycles. The two copies also back each other up. A
read of E by the engine or the scrubber that finds a half uncorrectable
takes that half from L, read in a slot without a header, and rewrites E. A
scrub read of L that finds a half uncorrectable takes it from E and
rewrites L. A half bad in both copies is poisoned: every header that reads
it gets the error result, and an engine read of it stays uncorrectable
until the engine rewrites the word. No rewrite is made while a resync runs,
and a rewrite is dropped when the word was written after its read.

The two copies of the slot records are also written together. The work of
one tile (its slot records with their repair, sweep and master rebuild, the
masking, the 256-way minimum and the winner's rule bits) is one slice with
one instance per tile, and a merge of the slices follows. A lookup reads
the valid bits and priorities of every slot of its bank. The parity of
every lookup record is computed continuously and registered as its bad
flag. A header whose AND vector has the bit of a slot set whose lookup
record in the header's bank fails its parity at p12 gets the error result,
whether the record is valid or not.

The minimum trees carry valid, priority and slot index only. The action
column and counter generation of the tile's winner are selected by slot
index at p16 and registered with the slot index. The bad flag of that
record is checked at p17, so an upset of the winner's record up to the
cycle of its selection gives the error result rather than a wrong action.
The flag is held while a stall keeps the winner at p17, so a repair during
the stall cannot hide the upset.

Each tile has one repair port for its lookup copy. It picks the lowest bad
record, reads the master copy, corrects it and writes the record back
without taking a pipeline slot. A lookup record that goes bad is rewritten
5 cycles later, so headers reaching the resolver in that window get error
results. The unit tests of ``make test`` (``test_tile.py::test_prio_resolve``)
measure this repair window and the sweep pass, at most 507 cycles from an
upset to its rewrite.

A record whose master word is uncorrectable as well is poisoned. The repair
marks it known-uncorrectable and its priority encoder skips marked records,
so a poisoned record never delays the repair of a later upset in the same
tile. Headers still see the record as bad, so every header that depends on
it gets the error result. Any write of the record clears the mark (an
engine write, the resync copy or initialization). A poisoned slot record is
rewritten without a reset by the following commands.

.. list-table::
   :header-rows: 1

   * - Poisoned record
     - Commands that rewrite it
   * - Shadow bank
     - An insert or a delete on the slot, or the next commit, whose resync
       copies the active record over it
   * - Active bank
     - An insert or a delete on the slot, which writes the shadow bank,
       then a commit, which makes that record live, and its resync copies
       it over the poisoned one

A master record that the sweep finds uncorrectable is rebuilt from its
lookup record when that record's parity holds. The lookup record is read
through the tile's minimum tree in a slot whose AND vector is empty in that
tile. When no such slot has come within 4 enabled cycles, the slice asks
the ingress for a maintenance slot, which carries no header. The request
goes through the update engine's slot request, so the one-in-four rule of
section 3.3 covers it, and every slot granted in the meantime serves it as
well. Under any header traffic the rebuilt master word is written within
32 enabled cycles after the rebuild starts, as long as no engine write to
the tile takes the master write port in that time. The unit test
``rebuild_under_matching_traffic`` of ``make test``
(``test_tile.py::test_prio_resolve``) checks this bound with every header
matching in every tile. An engine write of the slot or a resync drops the
rebuild. The lookup copy holds no stale bit, and an invalid record is
rebuilt as stale.

A background sweep rewrites every lookup record of the tile from the master
copy, one record per cycle in which the engine does not read the master, so
a full pass takes 512 cycles with no update active. The sweep also writes
corrected master words back. An even-weight upset of a lookup record passes
the parity and is only removed by the sweep, so a header can take a wrong
result from it for up to one sweep pass. The repair and the sweep are
suspended from the resync pulse until every resync has ended, and a
write-back is dropped when the engine writes the record between the master
read and the write-back. The engine must not read or write a slot record
while a master resync or initialization runs, and the checkers assert this.

The other flop tables (TCAM entries, port boundaries, tile profiles and the
default action) have no master copy. Their versioned records are backed up
by the other bank instead. Every versioned record has a written flag, set
when the engine writes the record in the shadow bank and cleared by the
resync. While the flag is clear both banks hold the same value. The
records and flags are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Table
     - Versioned record
     - Written flag
   * - Port boundaries
     - Each boundary and the count of a field
     - One per field and record
   * - TCAM entries
     - Valid, action column and counter generation of an entry
     - One per entry
   * - Tile profiles
     - Profile word of a tile
     - One per tile
   * - Default action
     - Default action word
     - One

A record that the repair port or the scrubber finds uncorrectable is
restored from the same record of the other bank when its written flag is
clear and that record decodes, corrected if it holds a single-bit error.
The restore takes the same time as the correction of a single-bit upset.
Otherwise the record is marked known-uncorrectable. The repair port skips
marked records, so one poisoned record never delays the repair of another
record of the same table. A header that depends on a marked record gets the
error result. The mark is cleared by the next engine write of the record.
The TCAM content is not versioned and is marked in the same way, but never
restored.

5 Epochs and Commit
===================

5.1 Banks
---------

Every piece of committed state has two banks, selected by bit 0 of the
epoch number, except the vector memories. A live vector is never edited.
The engine allocates a new vector instead. Versioned state is listed in the
following table.

.. list-table::
   :header-rows: 1

   * - State
     - Banks
     - Resynchronization
   * - Chunk-table entries
     - Bank half of each entry
     - Active half copied to the shadow half of every word, in L and E
   * - Reference counts
     - One per bank
     - Shadow set to active, IDs with both counts zero freed
   * - Slot records
     - Two banks in each copy
     - Lookup copy copied in the pulse cycle, master copy in 64 cycles
   * - Action words
     - Two columns, chosen by each bank's record
     - None
   * - TCAM entries
     - Per-bank valid, action column and counter generation
     - Per-bank bits of every entry written since the last resync copied
   * - Boundaries, tile profiles, default action
     - Two banks
     - Every record written since the last resync copied

5.2 Commit
----------

A commit is a command, so it runs after every earlier command has landed.
It waits until the previous commit's resynchronization has ended, then
increments the epoch between two header acceptances. A header accepted in
the cycle of the flip belongs to the old epoch. The controller counts the
headers of each bank in flight, from acceptance to the result handshake,
and output stalls extend the drain. When the old bank's count reaches zero
the flop tables copy into the shadow bank every active record whose written
flag is set, with its known-uncorrectable mark, and clear every written
flag. A record whose flag is clear is left as it is, so the resync never
copies a poisoned record over a clean one. A record written since the last
resync and poisoned in the active bank is copied with its mark, because
the shadow bank holds an older value that must not come back. The engine
copies the chunk tables and reference counts in 128 cycles. The engine
starts no command until the copy has ended, so lookups are never stalled by
a commit and a second commit simply waits. Without output stall a commit's
drain and resynchronization take at most 330 cycles.

A vector ID is free when both its per-bank counts are zero. The counts of a
vector held only by the old bank drop to zero only in the resync, which
follows the drain, so a vector is never reused while a header of the epoch
that could read it is in flight. A vector allocated and superseded within
one batch was never visible and is reused at once.

6 Update Engine
===============

6.1 Lanes
---------

The engine executes commands one at a time, in order, over 39 lanes, one
per gang position ``p`` and chunk ``c``. Lane ``(p, c)`` serves chunk ``c``
of tiles ``p``, ``p+3``, ``p+6`` and ``p+9``. An IPv4 command on tile ``t``
uses the 13 lanes of position ``t mod 3``, and an IPv6 command uses all 39
in lockstep, so both take the same time.

Each chunk of a tile offers the lanes a table port (read E, masked write of
L and E) and a vector port. The vector port runs one operation per
maintenance slot: load a vector into the chunk's candidate register with
the slot bit forced to a given value, compare a stored vector with the
candidate, or write the candidate into an ID.

Signatures are linear over GF(2), so the signature of a vector whose bit
``s`` changes is the stored signature XOR a constant for ``s``. A lane
compares the candidate's signature with the signature of every referenced
ID at once and confirms a match by a compare in the vector memory, so
deduplication is exact. ID 0 always holds the all-zero vector and is never
freed.

6.2 Slot states
---------------

A slot is free, live or stale. A stale slot is invalid in the shadow
records, so no later epoch can match it, but its bit may still be set in
vectors.

6.3 Insert and purge
--------------------

An insert into a free or stale slot, and a purge, run in five phases on
every lane of the target tile or gang.

1. Walk. The shadow half of every entry is read from E, two entries per
   cycle, and the touched IDs are recorded with their entry counts. An
   entry is touched when it lies in the rule's affected set (value and mask,
   or interval range), or when its vector may hold a stale bit of the slot.
   A purge touches every vector the shadow bank references, so no stored
   copy of the deleted rule is needed.
2. Vectors. Each touched ID is loaded into the candidate with the slot bit
   set (affected entries) or cleared (the others). An insert takes the IDs
   in ascending order. A purge takes them in ascending order of the lowest
   chunk value whose shadow entry holds each, the purge order.
   The new signature is looked up, and a match is confirmed by a compare.
   An unmatched candidate is written into an ID that no bank references.
   When none is left, the touched ID is deferred.
3. Budget. A lane fits when its deferred IDs are no more than the IDs that
   only the shadow bank references and that no entry keeps after the
   command. This is the rule of the interface specification, section 7.3.
   An insert that does not fit in every lane is refused, its tables, counts
   and records are left unchanged, and every ID taken is returned.
4. Fill. Each deferred ID is loaded again and written into one of the IDs
   given up by the command, never one that a pending pair still has to
   read. No vector is ever written into an ID that the active bank
   references. An insert's fill has already reused IDs, so an uncorrectable
   read there does not refuse it. A deferred ID that reads uncorrectable
   keeps its entries, and a compare that reads uncorrectable counts as
   unequal. A purge that does not fit in every lane fills as a partial
   purge. A deferred ID may then take only an ID given up by itself or by
   an ID before it in purge order, and is left as it is when there is none.
5. Rewrite. The remapped IDs are written into the shadow half of L and E,
   two entries per cycle, with the shadow counts and signatures.

An insert then writes the action into the column the active bank does not
use, and the shadow record with the priority, that column and the counter
generation inverse to the active bank's, and clears that counter column. A
rule replaced in one batch therefore never mixes its counts with its
predecessor's late hits, however often the slot is rewritten in the batch.

A delete first clears the slot's shadow record, so the rule leaves the
lookups at the next commit whatever follows. It then purges. If the full
purge fits the budget the slot ends free, otherwise the purge is partial and
the slot stale, and the completion says which. An uncorrectable read in the
walk, its re-reads or the vector phase leaves every table unchanged and
the slot stale, with the interrupt raised. A delete of a stale slot
continues the purge, and an insert into a stale slot purges and sets in one
pass, judged on its final state. No committed rule set ever depends on the budget for a delete.

An uncorrectable read of E that arrives while the tile reports
``repair_busy`` is not final, because the tile is rebuilding that word of E
from L, or will rebuild it when it is read again. The engine then reads
again only such words, never walks again and never loads the lanes again:

* Each lane keeps the address of every word that its walk read
  uncorrectable in the shadow half of an entry while ``repair_busy`` was
  high, with those entries, for at most two words. The other entries of the
  word are taken as the walk read them.
* From the second cycle after such an answer until the answers of the
  last round of re-reads, the engine requests a maintenance slot in every
  cycle, because L is read only in a slot without a header. A rebuild can
  therefore end while the walk goes on.
* When the walk has ended and a lane keeps a word, the engine waits until
  ``repair_busy`` is low on every chunk the command walks. It then makes a
  round of re-reads over two consecutive cycles, the same two cycles in
  every lane: a lane reads the word it kept first in the first cycle and
  the word it kept second in the second cycle, each only while it is still
  kept. No other word is read. The kept entries of a
  word answered correctable are taken into the touched IDs, counts and
  purge order keys exactly as the walk would have taken them.
* A kept entry answered uncorrectable while ``repair_busy`` is high stays
  kept for a second round, made in the same way after a second wait. The
  tile starts a rebuild on the first re-read of a word that it did not
  rebuild during the walk, because the chunk was then busy with another
  word, so that word is final on its second re-read.
* At most two rounds are made in one command, so a chunk is read at most
  four times after its walk, and a command that meets no such word makes no
  round.

A word is uncorrectable for the command, and refuses it as above, when the
walk answers the shadow half of one of its entries uncorrectable with
``repair_busy`` low, when a re-read so answers a kept entry, when the
second round still answers a kept entry uncorrectable, or when the walk
answers it uncorrectable with ``repair_busy`` high while its lane already
keeps two words (a third such word of one chunk). Only the kept entries of
a re-read answer are looked at. The refusal is
the same as for any other uncorrectable read: every table unchanged and
``IRQ_STATUS.UNCORRECTABLE`` raised, with status ``UNCORRECTABLE`` for an
insert, and for a delete the slot stale with status ``DONE_STALE``. A boundary scan
that meets such a word is still repeated after the rebuild, at most twice,
and a word that is still uncorrectable after that refuses the command.

6.4 Landing time
----------------

Every insert or delete lands in the shadow tables within 1,200 cycles of
the command's start under full lookup load, also when its walk meets words
of E that a tile is rebuilding (section 6.3). The planned worst case is
given in the following table, counting three slots per touched ID (read, a
compare that may fail, write). A deferred ID takes a read in the vector
phase and a read and a write in the fill, which is also three slots when
its signature meets no false match. A deferred ID with a false match takes
five, or four when the compare of the fill is left out because the slot
bit of the matching vector is already known to differ. A compare with the
ID of the next pair rides on that pair's read and takes no slot of its own.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - Load lane state and walk
     - 140
   * - Re-reads of words under rebuild, two rounds
     - 50
   * - Vector phase, 192 slot operations at one slot per four cycles
     - 770
   * - Budget decision
     - 10
   * - Rewrite with counts and signatures
     - 150
   * - Total
     - 1,120

A round of re-reads takes 5 cycles from its first read until the engine
has the lanes' outcome: two read cycles, the answer and the lanes' walk
stage. The wait before a round ends when every rebuild of the walked
chunks has ended. Under full load a maintenance slot reaches the read of L
six cycles after it is granted and the ingress grants one in four cycles,
so a rebuild takes at most 10 cycles from the answer that starts it when
slots were already requested, and at most 16 cycles otherwise. The 50
cycles of the table are two rounds of 5 cycles, each after a wait of at
most 20 cycles.
A command that meets no word under rebuild makes no round and its landing
time is unchanged, and a refusal for an uncorrectable word ends the command
after the last round without a vector phase.

6.5 Boundaries, profiles and actions
------------------------------------

An add or a remove of a boundary probes the shadow boundary list of its
field, scans the port-chunk tables of every tile whose shadow profile is
not disabled and then edits the list. Only after an applied edit are those
tables shifted by one interval, their top entry set to ID 0 after a
removal, and the reference counts edited. The command completes after the
last count edit, and one refused by the probe, the scan or the edit leaves
every table unchanged. A split duplicates the entry of the split interval.
A removal is refused while any tile holds different IDs on the two sides.
An insert's port range is translated against the shadow boundaries and
refused unless both ends fall on boundaries. An add or a remove writes
every record of the list from its position upward, and the count, so it
sets their written flags.

A header depends on every boundary record and the count of its bank, for
both port fields, and gets the error result while any of them has odd
parity or is marked. The engine reads the shadow list of a field for the
probe, the edit and the restore of a boundary command and for the range
translation of an insert, and acts only on a list in which every record
without a mark decodes. A read waits while a record of the list has odd
parity and no mark. A record without a mark whose parity is even but whose
check bits do not match its value holds an even-weight upset. The read
that finds such a record hands it to the repair port at once and waits for
its decode. When the repair restores the record from the other bank, an
add, a remove or a range translation proceeds on the restored list.
Otherwise the record is marked, and the add, the remove or the insert
returns ``UNCORRECTABLE`` with every table unchanged. A count written by
an edit is therefore always derived from a decoded count.

The edit of an add or a remove carries the position found by its probe,
which is the position at which the port-chunk tables are shifted. When the
list gives another position, the edit is refused with ``UNCORRECTABLE``
before the first table write. Under the read rule above the list can only
move between the probe and the edit through an upset that the check bits
do not reveal.

A poisoned boundary record of the shadow bank
is rewritten by a restore boundary command, which carries the lost value
and its position and writes only that record. The engine refuses a value
that would break the order of the list (nonzero boundaries in strictly
rising order, followed by zeros). A record poisoned in both banks is
restored in the shadow bank and becomes live with the next commit, whose
resync copies it into the other bank.

A profile command names one tile for IPv4 or disabled, or a whole aligned
gang for IPv6, IPv4 or disabled. A command that would leave part of an IPv6
gang of the shadow bank is refused, so the gang AND never combines tiles of
different profiles. The command clears the shadow content and slot records
of every tile it names, and the new profile becomes live with the next
commit.

The profile of each tile is held per bank in flops with SECDED check bits,
and every use decodes it in full. An uncorrectable profile word raises
``engine_resolve_profile_bad`` for its bank, so every header of that bank
gets the error result. A command that needs the shadow profile of such a
tile, or a boundary command while any shadow profile is uncorrectable,
returns ``UNCORRECTABLE``. A single-bit error stays in the word until the
scrubber's profile step of that bank writes it back corrected. That step
restores an uncorrectable word from the other bank when the tile's written
flag is clear. A profile command writes the word afresh. An uncorrectable
shadow profile of a tile in a gang is rewritten by a whole-gang profile
command, because a single-tile command is refused for it. With fewer than
three tiles a single-tile command rewrites it.

Modify action writes the free action column and the shadow record. Rule
4095 names the default action, which is held per bank in flops with SECDED
check bits and decoded in full on every use. A single-bit error stays in
the word until the scrubber's default step of that bank writes it back
corrected, and that step restores an uncorrectable word from the other
bank when the written flag is clear. Modify action of rule 4095 writes the
shadow default afresh whatever it held.

6.6 TCAM
--------

The TCAM entries hold value, mask, family and priority once, and valid,
action column and counter generation per bank. The content of an entry is
written only when the entry is invalid in both banks. Replacing a TCAM rule
in one batch therefore needs one free entry: the new rule is inserted there
and the old one deleted.

The content of an entry and the bits of each bank are three records with
their own SECDED check bits. An IPv4 or IPv6 header depends on the bits of
its own bank of every entry, whatever their valid and family bits say, and
on the content of every entry valid in its bank. When any of these records
has odd parity in the cycle the header is matched, or is marked, the header
gets the error result. Poisoned content of an entry that is invalid in the
header's bank does not affect the header.

The TCAM's repair port decodes one entry (all three records) every four
cycles, taking an entry with a bad record that is not marked first and
otherwise the next entry of the sweep. A single-bit upset that appears in
cycle ``t`` is corrected by the start of cycle ``t + 8`` when no other entry
is bad and no resync is running. Bank bits that are uncorrectable and not
written since the last resync are restored from the other bank in the same
time. An engine read whose bank bits decode as uncorrectable without a mark
waits, and the repair port takes that entry ahead of every other, so the
read is answered at most 8 cycles later than for clean bits. The sweep
reaches every entry once per ``4 x TcamEntries`` cycles (256
at 64 entries), so an even-weight upset is found within ``4 x TcamEntries +
4`` cycles.

A poisoned record is cleared by commands as follows. Poisoned bank bits of
the shadow bank are rewritten by a delete of the entry, which writes them
invalid whatever they held. An insert or a modify action on an entry whose
bits are poisoned in either bank returns ``UNCORRECTABLE``. Poisoned
content of a live entry is cleared by a delete, a commit and, after the
resync, an insert into the entry, which writes the content afresh. The
error results end with the commit's drain, when no header of the bank in
which the entry was valid is left.

7 Counters
==========

Each rule, and the default action, has two counter columns. The record of
each bank names the generation its rule counts into. A hit adds one packet
and the frame length from ``tuser`` to the column of its header's epoch, and
misses and error results count against the default action in generation 0.
Counts saturate. Back-to-back hits on one rule are forwarded inside the
read-modify-write window. Read-and-clear runs in a maintenance slot at the
counter stage, so it is ordered against hits by header sequence number, and
returns and clears both columns. The engine asks for that slot only when no
earlier engine slot is between p0 and the counter stage, which it tracks by
shifting each grant along with ``pipe_en``, so an output stall of any length
cannot let an earlier slot take the request. An uncorrectable counter word stays
marked, so its read-and-clear returns the uncorrectable status instead of a
count rewritten by later hits.

8 Initialization, Reset and Errors
==================================

After reset every RAM word is written with valid check bits, every chunk
entry points at ID 0 in both banks and every vector is zero. This takes at
most 3,300 cycles, during which the header input is not ready and the engine
waits. Section 5 of the interface specification gives the exact cycles. The
register block takes accesses from the second cycle after the reset
release, and pushed commands wait in the queue.

A single-bit error on a lookup read is corrected in flight and reported.
Every error is counted in ``ERR_COUNTS``, also errors that coincide in one
unit and cycle, and the error logs take the first error of each kind in
the order given in section 6.1 of the interface specification. An
uncorrectable error on any read that feeds a header's result turns that
result into the default action with the error flag set and raises the
interrupt. An uncorrectable error read by the engine refuses the command
with the uncorrectable status and leaves every table unchanged, except in a
delete's purge and an insert's fill as described in section 6.3. A push into a full command
queue gets an error response and sets a sticky overflow status, and every
later push is refused until software clears it, so a commit pushed after a
lost command can never publish part of a batch.

8.1 Scrubber
------------

The scrubber (``dacl_scrubber``) walks the RAM tables in five walks that run
side by side: the tiles (chunk tables L and E and vector memories, all tiles
at once), the action RAM with the default action, the counters, both
queues, and the update engine's lane metadata and profiles. Each step
sends one word address to the unit that owns the table and waits for its
answer. The owner reads the word in a cycle that its lookup and engine
traffic leave free, corrects it in place unless the word was written after
the read, and reports each error it finds. Slot records, TCAM entries and
port boundaries are flop tables with their own repair sweep, and the
scrubber does not walk them. No scrub step starts while a resync runs.

A pass ends when the longest walk ends. Without traffic and at the fastest
interval, a tile step takes eight cycles for a chunk-table word and six for
a vector, and every tile answers in the same cycle, so the tile walk takes
``8 (128 + 128) + 6 x 64`` = 2,432 cycles at any number of tiles. Each step
of the action RAM and counter walks takes four cycles, a default-action
step at most four, and a queue step two cycles for an address without an
entry and four for one with an entry. A step of the update engine walk takes
``2 + 2 L`` cycles for a lane with ``L`` tiles, also when it corrects a
word, two cycles for a lane
position without tiles and two cycles for a profile bank, so the engine
walk takes ``64 x 13 (6 + 2 NumTiles) + 4`` cycles. A pass takes at most

``max(2432, 4 (2 (256 NumTiles + TcamEntries) + 2), 1664 NumTiles + 4996) + 3``

cycles, where the three cycles start and end the pass. The figures are
given in the following table.

.. list-table::
   :header-rows: 1

   * - Tiles
     - TCAM entries
     - Longest walk
     - Pass, cycles
   * - 1
     - 16
     - Update engine
     - 6,663
   * - 3
     - 16
     - Update engine
     - 9,991
   * - 12
     - 64
     - Action RAM
     - 25,099

``make test`` measures the pass at 1 tile and 16 TCAM entries
(``dv/tests/test_scrub.py``, top-level case) and at 3 tiles and 16 TCAM
entries (``ScrubPassTest`` in ``dv/tests/test_top_errors.py``), and ``make
test-full`` measures it at 12 tiles and 64 TCAM entries (the same test on
the full-size build), by polling ``SCRUB_PASSES``, which resolves 8
cycles. The cases accept a pass at most 16 cycles shorter and 8 cycles
longer than the table gives. At 12 tiles the action RAM walk bounds the
pass, so the update engine walk is not measured there. Traffic lengthens a pass,
because lookups and engine accesses take the RAM ports first, a tile step
waits for a slot without a header for its L and vector reads (section
3.3), and a lane-metadata step waits for an idle engine.

9 Targets
=========

The targets of the block are listed in the following table. The known
issues document lists each target not yet met with its best measured
figure and the make target that measured it.

.. list-table::
   :header-rows: 1

   * - Target
     - Figure
   * - Throughput, no update active
     - 1 header per cycle
   * - Throughput, update batches back to back
     - At least 300 million headers per second (2/3 header per cycle at
       450 MHz)
   * - Latency
     - Fixed, at most 28 cycles (23 by design)
   * - Insert or delete landing in the shadow tables
     - At most 1,200 cycles under full lookup load
   * - Commit drain and resynchronization, no output stall
     - At most 330 cycles
   * - Clock
     - 450 MHz on ASAP7
   * - Layout size for ``make pnr``
     - 3 tiles, 16 TCAM entries
