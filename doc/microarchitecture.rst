.. ===========================================================================
.. microarchitecture.rst : unit interfaces and timing contracts
.. ===========================================================================

====================================
Driffield-ACL Unit Interfaces
====================================

1 Conventions
=============

The block has one clock and one active-low asynchronous reset, released
synchronously by ``dacl_reset_sync``. Every unit receives the synchronized
reset. Records, widths and encodings are defined in ``dacl_pkg``, and the
port list of every unit is fixed by its instance in ``dacl_top``.

Every flop of the lookup path advances only while ``pipe_en`` is high.
``pipe_en`` is a flop output of ``dacl_action_format``, so a stall reaches
every stage in the same cycle. A unit delays the ``pipe_tag_t`` of each slot
alongside its data and presents the tag at its output stage. A slot carries a
header (``hdr_valid``), a maintenance slot (``maint_valid``) or nothing. The
bank of a header is bit 0 of its tag epoch.

A stage number ``pN`` in a signal name is the stage of the register that
drives it (section 2). A unit whose output stage is later than its input
stage by ``k`` holds exactly ``k`` register stages on that path.

2 Stage map
===========

The stage of each unit output is given in the following table. The result
of a header accepted in cycle 0 leaves the result register after stage 22,
so the lookup latency is 23 enabled cycles.

.. list-table::
   :header-rows: 1

   * - Stage
     - Register contents
     - Owner
   * - p0
     - Accepted beat and tag
     - ``dacl_ingress``
   * - p4
     - Header fields (``hdr_fields_t``), tag with ``l3`` set
     - ``dacl_key_extract``
   * - p6
     - Lookup key (``lookup_key_t``) with port intervals
     - ``dacl_port_range``
   * - p11
     - 256-bit AND vector and read error of each tile
     - ``dacl_tile``
   * - p16
     - TCAM winner
     - ``dacl_tcam``
   * - p16
     - Tile winner (valid, priority, slot)
     - ``dacl_prio_slice``
   * - p17
     - Tile winner's action column, counter generation and bad flag
     - ``dacl_prio_slice``
   * - p19
     - Overall winner
     - ``dacl_prio_merge``
   * - p22
     - Result record (then the output queue)
     - ``dacl_action_format``

3 Maintenance slots
===================

The ingress inserts a maintenance slot when the update engine requests one.
While a header is waiting it inserts at most one slot in any four consecutive
cycles. When no header is waiting it may insert one every cycle. The ingress
pulses ``ingress_engine_slot_grant`` in the cycle the slot enters p0.

The resolver requests slots for its master rebuild
(``resolve_ingress_slot_req``). The top level ORs this request with
``engine_ingress_slot_req`` before the ingress, so the spacing rule covers
both, and the grant goes to both units. The engine therefore sees grants it
did not ask for. It counts them among the slots in flight, which keeps a
late-bound operation such as a counter read and clear from being taken by
an earlier resolver slot.

The operation a slot performs on a RAM is bound when the slot reaches that
RAM's access cycle. A unit holding a pending engine request executes it in
the first cycle in which a maintenance slot is in its access cycle and
``pipe_en`` is high, and the request is taken in that cycle. The engine
keeps a request stable until it is taken. The vector take is decided by the
engine itself (section 4), and the other takes are pulsed by the unit.
Access cycles are listed below.

.. list-table::
   :header-rows: 1

   * - RAM
     - Access cycle
     - Take
     - Response
   * - Vector memories
     - Slot moving from p8 to p9
     - ``engine_tile_vec_go`` with ``pipe_en`` (all 13 chunks of the tile
       at once)
     - ``tile_engine_vec_rsp[c].valid`` as the slot moves into p11
   * - Action RAM
     - Slot moving from p19 to p20
     - ``action_engine_wr_take``
     - None
   * - Counter RAM
     - Slot moving from p20 to p21
     - ``counter_engine_req_take``
     - ``counter_engine_rsp.valid`` when the read data is corrected

4 Vector port
=============

A tile (``dacl_tile``) holds the slot tags, the chunk select, the 13 chunk
tables (``dacl_chunk_table``), the injection and the scrub control. Its
vector memories, with the candidate registers, the AND and the vector scrub,
are placed in ``dacl_tile_vectors``, and its error report and scrub counts
in ``dacl_tile_report``.

Each chunk of a tile has a 256-bit candidate register. The operations are:

* ``VEC_READ_SET``: the candidate is loaded with vector ``id``, with bit
  ``slot`` forced to ``bit_value``. The response ``changed`` bit is set when
  that bit of the stored vector differed from ``bit_value``, and
  ``uncorrectable`` reports an uncorrectable read. The ``equal`` bit is set
  when the stored vector equals the candidate it replaces, which makes the
  read a compare for the previous candidate as well. Before the first read
  of a chunk after reset ``equal`` is clear. A purge uses ``bit_value = 0``
  on every referenced vector, so it needs no copy of the deleted rule.
* ``VEC_COMPARE``: the response ``equal`` bit is set when vector ``id``
  equals the candidate.
* ``VEC_WRITE``: vector ``id`` is written with the candidate and fresh check
  bits.
* ``VEC_NOP``: nothing is done and no response is given.

The candidate is loaded as the ``VEC_READ_SET`` slot moves into p11. The
tile does not take a request in which any chunk asks for ``VEC_COMPARE`` or
``VEC_WRITE`` while a ``VEC_READ_SET`` of that chunk is at p9 or p10. The
request stays pending and is taken by a later maintenance slot, so a
compare or write always uses the loaded candidate. The bound checker asserts
this rule (``assert_candidate_ready`` in ``dacl_tile_vectors_checker``).

The take of a tile is decided in the update engine, because a take answered
by the tile in the same cycle would put the engine's request, the tile and
the engine's lanes on one path. Each tile drives the flags of the following
table from its flops, and the engine combines them with its final request to
that tile, after the rebuild has claimed its ports.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``tile_engine_vec_slot``
     - Tile to engine
     - A maintenance slot is at p8 and the tile has finished initialization
   * - ``tile_engine_vec_busy[c]``
     - Tile to engine
     - A ``VEC_READ_SET`` of chunk ``c`` is at p9 or p10
   * - ``engine_tile_vec_go``
     - Engine to tile
     - The slot flag is set, some chunk is not ``VEC_NOP``, and no chunk
       asks for ``VEC_COMPARE`` or ``VEC_WRITE`` while it is busy

The tile executes its request when ``engine_tile_vec_go`` and ``pipe_en``
are both high, and each lane of the engine sees the same product as its
take. The tile's bound checker asserts in every cycle that
``engine_tile_vec_go`` equals the function above of the tile's own state and
request (``assert_go_matches_tile``), so a difference between the two sides
fails the simulation.

The update lane (``dacl_update_lane``) keeps one operation outstanding and
decides the next one in the cycle the response arrives, from registered
state. The next pair, its signature and its matches are prepared three
cycles ahead. Under full lookup load a response arrives three cycles after
the take, so the lane uses every maintenance slot. Two rules save slots
without changing any outcome:

* A match whose slot bit has already been read or written, and differs from
  the candidate's, is not compared.
* When the only match left is the ID of the next pair and a failed compare
  would defer the pair, the next pair's ``VEC_READ_SET`` is sent instead and
  its ``equal`` bit decides the match.

5 Chunk-table engine port
=========================

The engine port of a chunk table reads the engine copy (E). A read issued
with ``rd_en`` returns its data with ``rd_valid`` in the next cycle, corrected,
with a flag per entry and bank for an uncorrectable half. A write with
``wr_en`` writes the lookup copy (L) and the engine copy in the same cycle,
only in the entry and bank halves selected by ``wr_mask[entry][bank]``. A
half selected with ``wr_poison[entry][bank]`` set as well is written into
both copies with check bits 1:0 inverted, so it reads as uncorrectable until
it is written again, and it takes no injected flip. A read of a word written
in the same cycle returns the old data. The engine port never waits for
``pipe_en``.

Word ``a`` holds entry ``a`` in ``[0]`` and entry ``a + 128`` in ``[1]``.
Each entry holds one vector ID for bank 0 in ``[0]`` and bank 1 in ``[1]``.
Each of the four halves is one SECDED codeword, and every error count of
the tile counts halves.

5.1 Rebuild of the engine copy
------------------------------

When an engine read returns an uncorrectable half, the chunk rebuilds the
word of E from L. ``repair_busy`` is high in the response cycle and stays
high until the rebuilt word has been written or the rebuild has been
dropped. The engine reads the word again once ``repair_busy`` is low, and
requests maintenance slots while it waits, because L is read only in a slot
that carries no header into p7. The rebuild reads L, takes each half that L
can correct, and writes those halves into E together with the halves that
E could correct itself.

``repair_busy`` is high whenever the chunk's repair sequence is busy,
including a scrub of that chunk, and an uncorrectable answer given while it
is high must be read again. A half that is uncorrectable in both copies is
poisoned. The chunk remembers the poisoned halves of the last such word, so
the engine's second read of it returns the uncorrectable flag with
``repair_busy`` low. An engine write to that word clears the mark of each
half it writes, except a half it writes poisoned.

A rebuild also starts while ``epoch_unit_resync_busy`` is high, but it then
reads L without writing E, because no rewrite is made while a resync runs.
The chunk holds the halves that it took from L and answers the engine's
later reads of the word with them, until each is written or the resync
ends. E keeps its bad halves, and the first engine read after the resync
rebuilds them.

5.2 Scrub port
--------------

The scrubber names a table and a word on ``scrub_tile_req`` and holds the
request until ``tile_scrub_rsp.done`` is pulsed. The tile takes a request
one cycle after the previous ``done`` at the earliest. The address is
decoded as in the following table, and the tile and chunk fields are
ignored because a request covers all 13 chunks of the tile.

.. list-table::
   :header-rows: 1

   * - Table
     - Address bits used
     - Read taken in
   * - ``TBL_CHUNK_L``
     - [6:0] word
     - A slot without a header moving from p6 to p7
   * - ``TBL_CHUNK_E``
     - [6:0] word
     - A cycle in which the engine does not read E of that chunk
   * - ``TBL_VECTOR``
     - [5:0] vector ID
     - A slot moving from p8 to p9 with no header and no vector request
       taken

Any other table is answered with ``done`` and zero counts. A chunk-table
word is decoded in every chunk. Halves that the scrubbed copy cannot
correct are read from the other copy, and the scrubbed copy is rewritten
with every half that either copy could correct. A vector with a single
error is rewritten with fresh check bits, and one vector is rewritten at a
time, so each further chunk is read again before its write. A vector with
an uncorrectable error is left for the engine to rewrite.

A write-back uses the write port only when the engine does not write that
chunk. It is dropped when the engine wrote the same word (or the same
vector ID of that chunk) at any time from the start of the request to the
write, so every write after the scrub read is covered. A chunk-table
write-back is also dropped when ``epoch_unit_resync_busy`` was high in that
time, and no write-back of either kind is made while it is high. The same
rules hold for the rebuild of section 5.1, whose window starts with the
engine's read.

Every error found is reported on ``tile_regs_err``, and ``done`` carries the
corrected and uncorrectable counts of the request, which include the errors
found in the other copy. The counts of one report saturate at 63.

With no traffic, no engine access and no error found, ``done`` is pulsed
seven cycles after a chunk-table request appears and five cycles after a
vector request.

6 Record, TCAM and boundary ports
=================================

Writes from the engine go to the shadow bank, which is the bank given by
``epoch_unit_shadow_bank``. Reads return both banks one cycle after
``rd_en``, except that a boundary or TCAM read waits while the record it
reads is under repair. A boundary request is held while a record of its
shadow list without a mark has odd parity or Hamming bits that do not
match its value (section 6.1). A TCAM read whose bits decode as
uncorrectable without a mark is held while the repair port, which takes
that entry first, restores or marks them. The uncorrectable flag of either
answer is set for a marked record, and of a boundary answer also for an
edit whose list gives another position than its probe. The TCAM answer
carries one flag per bank. ``epoch_unit_resync`` is a one-cycle pulse
after which every flop table holds in its shadow bank a copy of its active
bank.

A slot-record read is answered from the master copy, decoded, in the
cycle after ``rd_en``. A slot-record write updates the lookup and master
copies of the shadow bank in the same cycle. The master copy of each tile
is a ``dacl_ram_1r1w`` of 64 words of 192 bits. Word ``w`` holds slots
``4w`` to ``4w + 3``, and lane ``2k + b`` (24 bits, record and six check
bits) holds slot ``4w + k`` in bank ``b``. The storage of one tile is given
in the following table.

.. list-table::
   :header-rows: 1

   * - Copy
     - Bits per tile
     - Readers
     - Writers
   * - Lookup, ``dacl_slot_records``
     - 2 x 256 x 18 flops, no reset
     - Every lookup, the winner's rule bits by slot index
     - Engine, resync pulse, repair and sweep write-back, initialization
   * - Master, ``dacl_ram_1r1w``
     - 64 x 192 RAM bits
     - Engine, resync, repair, sweep
     - Engine, resync, corrected write-back, initialization

The engine has the master ports in every cycle it uses them. The repair and
the sweep take the read port in the other cycles, the repair first, and
pass through three stages: read, decode, write-back. The repair picks a
record whose parity failed in the last two cycles and is not known bad in
both copies, then waits three cycles before it picks again. A master rebuild
borrows the tile's minimum tree for one slot whose p11 AND vector is empty
in that tile (``rebuild_taken``). The p12 leaves then hold only the rebuilt
record, whatever its valid bit, and at p16 the tree gives its priority
while the slot-index select gives its other bits. The tile's result is
forced invalid for the header in that slot. A rebuild that has waited 4
enabled cycles raises ``slice_ingress_slot_req`` until a grant arrives. A
granted slot reaches p11 twelve enabled cycles later with an empty AND
vector, and the request is raised again only if 16 enabled cycles pass
without the tree being taken. The sweep keeps running while ``pipe_en`` is
low, so it steps over the record of a pending rebuild without reading it.
Otherwise a stall longer than one sweep pass would report the record
uncorrectable again before the rebuild reports it corrected. The engine must not read or write a slot
record while ``resolve_epoch_resync_busy`` is high or before
``resolve_top_init_done``, and ``dacl_prio_resolve_checker`` and
``dacl_slot_records_checker`` assert this. The decode of the command unit
enforces it after a commit (section 7).

The resolver is split into units as the following table shows. The slice
takes no parameter and no signal of other tiles except the AND vectors of
its gang, so synthesis maps it once for all twelve instances.

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Contents
   * - ``dacl_prio_resolve``
     - 1
     - Wiring of the slices and the merge, gang vectors to each lead tile
   * - ``dacl_prio_slice``
     - One per tile
     - ``dacl_slot_records``, profile and slot-valid masking, bad-flag
       check at p12, minimum tree, tree lending and slot request, winner's
       rule bits and their check at p17
   * - ``dacl_prio_merge``
     - 1
     - Record write encoding and injection, engine read decode, error
       reports, tile errors, tag pipeline, tile merge and TCAM merge

The tile merge compares valid, priority and rule ID at p16 in four groups
of four tiles and registers each group's winner with its position. The
rule bits of the tiles arrive at p17, and each group takes those of its
winner before the final four-way merge into p18. A header gets the error
bit at p18 when any tile winner's record had its bad flag set at p17.

Each slice reports the errors of a cycle with a count of each kind and one
record of each kind. The repair or sweep job and the master rebuild can
report in the same cycle on two records, and each kind then names the job's
record. The rebuild takes one record at a time, so a master word that the
sweep finds uncorrectable while a rebuild is pending is reported as one
uncorrectable error and left for the next pass, which rebuilds it. The
error sources of the resolver are listed in the following table with the
most errors each can report in one cycle.

.. list-table::
   :header-rows: 1

   * - Source
     - Corrected
     - Uncorrectable
     - Record named
   * - Engine read, bank 0, then bank 1
     - 1 per bank
     - 1 per bank
     - The record read
   * - Repair or sweep job of tile ``t``
     - 2 (lookup record and master code)
     - 2 (both copies), 1 (sweep while a rebuild is pending)
     - The job's record
   * - Master rebuild of tile ``t``
     - 1
     - 2 (lookup parity failed, both copies)
     - The rebuilt record

A rebuild write waits for a cycle in which the job writes no corrected
master code, so a slice reports at most two corrected errors in a cycle. The
merge adds the counts of every source, and at 12 tiles a cycle reports at
most 26 corrected and 50 uncorrectable errors, within the 63 that a report
holds. Each kind names its first source, taking the engine read first and
then the tiles from tile 0, the job before the rebuild. The merge drives two
reports, ``resolve_regs_err[0]`` with the corrected errors and
``resolve_regs_err[1]`` with the uncorrectable ones, and the register block
takes them as two neighbouring error sources, so each log gets its own
record. ``dacl_prio_resolve_checker`` asserts that every error of the cycle
is counted and that each kind names its first source, and
``dacl_slot_records_checker`` asserts the same of the job and the rebuild
within a slice.

A TCAM ``content_wr`` writes value, mask, family and priority of an entry.
The engine issues it only for an entry invalid in both banks. A TCAM
``bank_wr`` writes the shadow bank bits of an entry.

A boundary request returns its response one cycle later. ``BOUND_TRANSLATE``
maps ``[value, value_hi]`` to interval indexes against the shadow list and
reports whether both ends fall on boundaries (``value`` is 0 or a boundary,
``value_hi`` is 65535 or ``value_hi + 1`` is a boundary). ``BOUND_PROBE``
reports whether ``value`` is present, whether the list is full and the
position of ``value`` (the number of shadow boundaries below it).
``BOUND_INSERT`` and ``BOUND_REMOVE`` report the same and then apply the
edit to the shadow list when it is legal. They carry in ``value_hi`` the
position that the probe of the command returned, which
``dacl_update_bound_cmd`` keeps in ``position_q`` and at which its shifts
move the port-chunk tables. The interval index of a port is the number of
boundaries at or below it.

``BOUND_RESTORE`` names a record by its position in ``value_hi`` and
carries its value, or the count for the count record, in ``value``. In a
list of fewer than 127 boundaries a position past the count record carries
no mark, so the restore answers ``present``, and a count above the list
length answers ``uncorrectable``. Neither writes a record, and no read
leaves the list.

An insert or removal changes the shadow list at the end of the cycle after
its response, so the engine must not issue a boundary request in that
cycle. An injection taken by an insert or removal is applied with it, and
``range_regs_inject_done`` pulses in the same cycle as the response. A
response has ``uncorrectable`` set when a record of the shadow list it
addressed (boundaries and count) is poisoned, and an insert or removal is
then not applied. An insert or removal whose ``engine_position`` differs
from ``value_hi`` also answers ``uncorrectable``, and it raises neither
``edit_valid_q`` nor the injection's done pulse. The edit registers load
at every offer, with the data and flips that the request's op selects,
because only ``edit_valid_q`` makes the lists use them. The list decode
and the position compare then reach only single flops (``edit_valid_q``,
the done pulse, the hold and the response). A TCAM
read has ``uncorrectable`` set when the bits of either bank of the entry are
poisoned or decode as uncorrectable. Errors in the content of an entry are
not reported to the engine, so that it can rewrite the content.

6.1 Flop-table checks
---------------------

``dacl_port_range`` holds the lookup compare, the interval encoder, the
engine compare and the edit decision. The boundary lists with their poison
marks, the shared list port, the repair port and the sweep are placed in
``dacl_port_bounds``, which ``dacl_port_range`` instantiates. An edit
decided in the cycle of the engine request is registered in
``dacl_port_range`` and applied by ``dacl_port_bounds`` in the next cycle.

``dacl_port_range`` and ``dacl_tcam`` register the overall parity of every
record in every cycle as its bad flag, and keep a poison mark per record.
A header gets the error bit when a record it depends on has odd parity in
the cycle of its compare or match, or is poisoned.
``range_tile_tag_p6.error`` is the incoming tag's error bit ORed with this,
and ``tcam_resolve_winner_p16.error`` carries it for the TCAM.

Each unit has one repair port, a priority encoder over the bad flags of the
records that are not poisoned, one decoder per record kind and a
write-back. When no flag is set the port reads the next record of its
sweep. The ports are compared in the following table.

.. list-table::
   :header-rows: 1

   * - Item
     - ``dacl_port_range``
     - ``dacl_tcam``
   * - Unit of a read
     - One record, address ``{bank, field, index}``
     - One entry, content and both banks' bits
   * - Steps
     - Select, read, decode and write back, one record per cycle
     - Select, read, decode, re-encode and write back, one entry per four
       cycles
   * - Next repair
     - Three cycles after the previous one, so that a rewritten record's
       flag is seen clear before it can be chosen again
     - The entry just rewritten is not chosen in the next select
   * - Sweep order
     - Record addresses 0 to 511, one per cycle. A list of fewer than 127
       boundaries moves on to the next list after its count record.
     - Entries 0 to ``TcamEntries - 1``, one per four cycles
   * - Read dropped when
     - The list port is taken by an engine request or an edit, or the list
       is written in the read cycle
     - The entry is written by the engine or a resync in the read cycle
   * - Write-back dropped when
     - The record's list is written after the read (edit or resync), an
       edit is applied in the write-back cycle, or the previous write-back
       rewrote the record
     - The entry is written by the engine or a resync after the read, or
       any engine write falls in the write-back cycle

``epoch_unit_resync_busy`` stops both ports: while it is high no read is
started and every write-back or poison mark in flight is dropped. A resync
pulse in the same cycle counts as a write of every shadow record. A
dropped write-back is not reported, and the bad flag brings the record back
to the port.

The engine request of ``dacl_port_range`` is offered to the list port
(``engine_offer``) when its shadow list held no record of odd parity
without a mark in the previous cycle (``list_pending_q``) and no suspect
record is pending (``bounds_range_suspect_busy``). It is answered when the
list holds no such record in the current cycle either and the port shows
no suspect. A request that is not answered is kept in ``hold_req_q``. It
stays off the port while it waits, because a repair read that loses the
port is dropped.

``dacl_port_bounds`` recomputes the Hamming bits of every record on the
list port and compares them with the stored bits, leaving out the overall
parity bit (``bounds_range_port_bad``). A record of odd parity already
holds the request, so a mismatch on a record of even parity is an
even-weight upset that the bad flags cannot see. The mismatched records
without a mark are the suspects of an offer. Every offer loads its
suspects (``range_bounds_suspect``) into ``suspect_q`` of
``dacl_port_bounds``, with the bank and field of the port, so a clean list
loads none and no flop enable waits for the OR over the list. The repair
port's priority encoder takes them together with the bad flags of that
list, so they are decoded, restored or marked like any bad record. A
suspect bit is cleared by a decode of its record from a read that was not
stale, whether or not it wrote back. A stale decode keeps the bit, because
its read may have been issued before the offer that made it stale. In the
cycle of an offer, decodes are matched against the list on the port.

Each decode that finds an error reports it in ``*_regs_err`` in the next
cycle, with the counts of the records corrected and newly poisoned in that
decode (up to three for a TCAM entry). A record that is already poisoned is
not counted again. A poison mark is cleared by an engine write of the
record (TCAM content and bank bits) or by a resync that copies the other
bank's record and mark over it (boundary lists and TCAM bank bits).

The written flags of the boundary records and of the TCAM bank bits, and
the edited flags of the tile profiles and the default action, are each
held in two flops. The second flop is inverted (reset to one and cleared by
a write), so that synthesis cannot merge the two, and a record counts as
written when either flop says so. An upset of one flop can then only make a
record count as written. The resync then copies it from the active bank,
and an uncorrectable record is poisoned instead of restored, so the upset
gives error results at worst and never a wrong record.

7 Epochs
========

``dacl_epoch_ctrl`` holds the active epoch number. A header is tagged with
the value of ``epoch_ingress_active`` in the cycle it is accepted. To commit,
the controller pulses ``epoch_ingress_flip`` in cycle N and the epoch
increments at the end of cycle N, so a header accepted in cycle N belongs to
the old epoch. In cycle N + 1 the ingress pulses ``ingress_epoch_flip_done``
with ``ingress_epoch_flip_seq`` holding the sequence number of the first
header of the new epoch.

The controller counts headers in flight per bank from
``ingress_epoch_accept`` and ``action_epoch_retire``. After the old bank has
drained it pulses ``epoch_unit_resync`` and ``epoch_engine_resync_start``,
and the engine copies the chunk tables and reference counts and pulses
``engine_epoch_resync_done``.

In the cycle of the pulse the resolver copies the lookup copy of its slot
records, and from the next cycle it copies the master copy, one word of
every tile per cycle, holding ``resolve_epoch_resync_busy`` high for 65
cycles. ``epoch_unit_resync_busy`` is high from the pulse until the engine
has pulsed ``engine_epoch_resync_done`` and ``resolve_epoch_resync_busy``
is low, and the commit ends with it. No repair, sweep or scrub write-back
touches a table while it is high.

``dacl_update_cmd`` decodes no command while ``epoch_unit_resync_busy`` is
high. The engine's own resync is not held by it, so the controller still
sees ``engine_epoch_resync_done``. A command taken from the queue in the
cycle that ends the engine's resync waits in ``S_DECODE`` until the signal
falls, which keeps its record reads and writes clear of the master resync
of the resolver. The resolver's 65 cycles end before the engine's resync
of at least 128 cycles, so the command then spends one cycle in
``S_DECODE`` and a command queued behind a commit loses no cycle.

8 Initialization
================

After reset every unit that owns a RAM writes each word with valid check
bits and then raises its ``*_init_done`` output, which stays high until the
next reset. The resolver clears both copies of its slot records in 64
cycles before it raises ``resolve_top_init_done``. Chunk-table entries point at vector ID 0 in both banks and every
vector word is zero. Until every unit is done, the ingress keeps
``s_axis_hdr_tready`` low and the engine stays idle.

9 Error injection
=================

``regs_unit_inject`` names a table (and a tile for tile tables) and a check
bit mask. The owner of that table inverts the given check bits on its next
write to the table, then pulses its ``*_inject_done`` output, and the
register block disarms the request. The request is a flop of the register
block, so it is still armed in the cycle of done. The lane metadata pulses
done in the cycle of the write it flips. The request, the error logs, the error
counts and the scrub counts are held in ``dacl_regs_errors``, which
``dacl_regs`` instantiates beside its bus interface and register decode.

10 Scrub ports
==============

Every scrub port is a ``scrub_req_t`` from the scrubber and a
``scrub_rsp_t`` back. The scrubber holds ``valid``, ``table_id`` and
``address`` until the owner pulses ``done`` for one cycle, and may present
the next request in the following cycle. The address has the layout of that
table's error-log address. The owner checks the word, writes back a
correction unless the word was written after the scrub read, reports every
error through its ``*_regs_err`` with its counts, and returns the same counts
with ``done``. An owner must not take the request again in the cycle of its
own ``done``. The ports and their owners are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Port
     - Owner
     - Tables
     - Read cycle
   * - ``scrub_tile_req[t]``
     - ``dacl_tile``
     - ``TBL_CHUNK_L``, ``TBL_CHUNK_E``, ``TBL_VECTOR``
     - L: a slot without a header at the chunk stage. E: a cycle without an
       engine E read. Vector: a slot without a header or an engine vector
       operation at the vector stage.
   * - ``scrub_action_req``
     - ``dacl_action_format``
     - ``TBL_ACTION``, ``TBL_DEFAULT``
     - A cycle without a lookup read or an engine write to that column and
       without a p20 read held by a stall. A default step reads the flops of
       its bank in the cycle of the request.
   * - ``scrub_counter_req``
     - ``dacl_counters``
     - ``TBL_COUNTER``
     - A cycle without a slot read and without a p22 read held by a stall
   * - ``scrub_queue_req``
     - ``dacl_cmd_queue``
     - ``TBL_CMD_QUEUE``, ``TBL_CPL_QUEUE``
     - A cycle without a prefetch read of that queue. Addresses outside the
       stored words are answered without a read.
   * - ``scrub_engine_req``
     - ``dacl_update_engine``
     - ``TBL_LANE_META``, ``TBL_PROFILE``
     - Lane metadata: an idle cycle of the lane's metadata RAM, and the step
       starts only while the engine is idle. Profiles: flops, answered from
       their decode.

With no traffic the action, counter and queue owners raise ``done`` three
cycles after the request appears (``done`` is a flop), and the queue one
cycle after it for an address without a word. The engine raises ``done``
``2 L + 1`` cycles after a lane-metadata request for a lane with ``L``
tiles, one cycle after it for an address without a lane and one cycle after
a profile request. A lane-metadata correction does not add to this time.
It is written in the cycle after its check, which for the last tile is the
cycle of ``done``, and the read of the next tile goes ahead in that cycle.
A command write or a rebuild write in that cycle takes the write port first.
The correction then waits, and scrub reads wait with it, until it is written
or dropped (a command write to its word or a resync). The tiles take seven
cycles for a chunk-table word and five for a vector (section 5.2). A queue word with more than one corrected slice is
read again for each slice before ``done``. The counter write-back is planned
one cycle ahead, for a cycle in which p23 writes nothing, because the RAM
write mask comes from flops (one per column and group of eight mask bits).

The walks are parameters of ``dacl_scrubber`` (``ScrubTiles``,
``ScrubAction``, ``ScrubCounters``, ``ScrubQueues``, ``ScrubEngine``), and a
walk left out never raises its request and clears its bit of
``scrub_regs_walks``. The tile walk sends one word to every tile at once,
and ``scrub_tile_req[t].valid`` falls for a tile once it has answered. The
walk moves on when every tile has answered. ``scrub_ingress_slot_req`` is
high while a tile request for ``TBL_CHUNK_L`` or ``TBL_VECTOR`` is
outstanding. The ingress pulses ``ingress_scrub_slot_grant`` in the cycle
such a slot enters p0 as an empty slot, only when the engine does not ask,
and only when no header waits or the guard (``regs_ingress_scrub_guard``,
counted in p0 entries since the last scrubber slot) has run out.
``epoch_unit_resync_busy`` stops new scrub requests. Owners of tables that
a resync writes also drop a write-back while it is high. The action RAM,
counters and queues are not written by a resync and ignore it.

11 Update engine units
======================

``dacl_update_engine`` holds the lane generate loop, the profile store and
the wiring between the units below. Its ports are
those of its instance in ``dacl_top``. The units it instantiates are listed
in the following table.

.. list-table::
   :header-rows: 1

   * - Unit
     - Contents
   * - ``dacl_update_cmd``
     - Command fetch, record, TCAM and port range reads, modify of a tile
       rule's action, read and clear, commit and resync, and the completion
       word. Holds the lane selection and the action and counter requests.
   * - ``dacl_update_decode``
     - Decode and status checks of the latched command, without state
       (instantiated in ``dacl_update_cmd``)
   * - ``dacl_update_vector_cmd``
     - Insert and purge of tile rules: delete mark, walk, re-reads of kept
       words, vector phase, budget, fill, rewrite, writeback and the final
       record write
   * - ``dacl_update_tcam_cmd``
     - Insert, delete and modify of TCAM rules
   * - ``dacl_update_bound_cmd``
     - Boundary probe, scan, list edit, shift, zero and count edits, and
       the restore of one list record
   * - ``dacl_update_profile_cmd``
     - Profile assignment with the slot-record clear and the lane clear
   * - ``dacl_update_lane``
     - One lane: working set of the target tile (reference counts,
       signatures, allocations, remaps and purge order keys), the walk and
       rewrite stage, the two kept-word registers and the free ID pool
   * - ``dacl_update_lane_vector``
     - Vector port sequence of one lane, the budget check of deferred pairs
       and the next pair look-ahead (instantiated in ``dacl_update_lane``)
   * - ``dacl_update_lane_meta``
     - Metadata RAMs of one lane, their initialization, and the load and
       write-back of the lane's working set
   * - ``dacl_update_lane_config``
     - Key chunk value, mask and range mode of every lane for the current
       command
   * - ``dacl_update_tile_port``
     - Chunk-table and vector ports of the engine to the tiles, shared by the
       table sequencer and the lane metadata rebuild
   * - ``dacl_update_table_seq``
     - Chunk-table passes (walk, rewrite, resync copy, clear, scan and shift)
       and the lanes' re-reads (instantiated in ``dacl_update_tile_port``)
   * - ``dacl_update_bound_scan``
     - Port chunk of every tile and the IDs captured by a boundary scan
       (instantiated in ``dacl_update_bound_cmd``)
   * - ``dacl_update_profile``
     - Tile profiles of both banks, their check bits and decode
   * - ``dacl_update_err_report``
     - Merged error report of lane metadata and profiles
   * - ``dacl_update_scrub``
     - Scrub port: lane-metadata steps and profile steps
   * - ``dacl_update_rebuild``
     - Rebuild of uncorrectable lane metadata words from the chunk table and
       the vectors (instantiated in ``dacl_update_tile_port``)

The lanes sit at ``g_position[p].g_chunk[c].g_lane.u_lane`` of the engine,
their metadata RAMs at ``u_meta.g_meta_ram[h].u_meta_ram`` of each lane and
their vector sequences at ``u_vector`` of each lane.

The lanes of position ``p`` serve tiles ``p``, ``p + 3``, ``p + 6`` and
``p + 9``, and the gang index of a tile (its local tile in the lanes)
selects among them. The units take the gang index and position of a tile
number from the case table ``tile_place`` of ``dacl_update_pkg`` rather
than from a divide. ``dacl_update_cmd`` and ``dacl_update_decode`` look up
the tile of the latched command, ``dacl_update_profile_cmd`` that of the
command image and ``dacl_update_engine`` that of ``regs_unit_inject``.
Codes 12 to 15 follow the same pattern with the gang index cut to two bits.
Such a code, or any code of ``NumTiles`` or above, still places lanes that
exist, so the engine passes a lane-metadata injection to its lanes only
when the tile field is below ``NumTiles``.

``dacl_update_lane_vector`` works through the touched ID pairs of the
working set and issues their reads, compares and writes on the vector port
of the target tile. Every response is decoded into one set of strobes
(``lane_vec_step_t``), which the working set applies in the same cycle.
The working set drives the touched, owned, vacant and known-bit masks of
every ID (``lane_id_state_t``), the purge order keys, the signatures and
the first free ID back to the sequence. No register is placed at the
boundary, so the split adds no cycle. The types and the two ID pickers
used by both units are placed in ``dacl_update_lane_pkg``.

``dacl_update_lane_meta`` holds the metadata of one lane for every tile of
its position in two 1R1W RAMs of 128 words, one for the even and one for
the odd vector IDs, at address ``{local tile, ID[5:1]}``. A word holds the
16-bit signature and the two 9-bit bank counts of one ID under seven check
bits. After reset the unit writes every word, with ID 0 at a count of 256
in both banks, and raises ``lane_init_done``. A load reads the 32 words of
the target tile in 32 cycles into the lane's working set and a write-back
writes them in 32 cycles. A resync reads all 128 words and writes each back
two cycles later with the active count copied over the shadow count. Scrub
reads and their corrections, and rebuilt words, use cycles in which none of
these sequences uses the port. The first uncorrectable word the unit reads
is held and offered for a rebuild (``lane_engine_rebuild_req`` with its
tile and ID pair). A resync write of a half that it read uncorrectable, and
a write-back of a word that the command's load read uncorrectable, invert
check bits 1:0, so such a word stays uncorrectable until it is rebuilt.

``dacl_update_scrub`` answers ``scrub_engine_req``. A lane-metadata step
starts only while no command runs or waits. It
pulses ``engine_lane_scrub_start`` to one lane, which reads word
``{t, ID[5:1]}`` of each of its tiles ``t`` in turn, checks half ``ID[0]``
and answers with its counts. A correction is held until the write port is
free and dropped if a sequence writes that word first or a resync starts.
A profile step counts the words of its bank flagged in
``profile_scrub_single`` and ``profile_scrub_bad`` and raises that bank's
bit of ``scrub_profile_repair`` in the same cycle, and answers one cycle
later. ``dacl_update_profile`` then writes every single-bit word of the
bank back from its decoder output, re-encoded. An engine write of the word
in that cycle takes priority, so the correction is dropped. The resync
writes the shadow word from the same re-encoded value of the active word
unless that word is uncorrectable, so a single-bit error is not copied
into the other bank.

``dacl_update_rebuild`` runs one rebuild at a time, under the same idle
condition or while it holds the queue. It takes the ports of the rebuilt tile from the table sequencer
(``rebuild_tile_select``), reads the 128 E words of every member chunk in
128 cycles and counts the entries of both banks equal to each of the two
IDs. For each ID that needs a signature (not ID 0, and referenced by an
entry of a member chunk) it then issues 256 ``VEC_READ_SET`` operations
with a bit value of 0, one per slot, asking for slots through
``engine_ingress_slot_req``. The ``changed`` bit of each answer is the
stored bit, and the signature is the XOR of the slot constants of
``dacl_update_pkg`` over the set bits. These reads also load the tile's
candidate, which every command loads again before it uses it. The counts
and signatures then go to every member lane, which writes the word in the
next free cycle of its port. The rebuild drops its lanes' words when a
read is uncorrectable.

When a command runs or waits, the rebuild issues no new read. A vector
read it has already offered stays as it is, with its slot request, until
the tile takes it, and a counter of the reads not yet answered lets every
answer in flight reach the rebuild. The ports go back to the table
sequencer only when that counter is zero, and ``rebuild_cmd_hold`` stays
high until then, so the command is fetched one cycle after the handover.
The rebuild continues from the first read it has not issued. Once the
engine is idle it waits four cycles before it takes the ports back. It
watches the table sequencer's requests to the tile (chunk-table writes and
``VEC_WRITE``), the tile's profile write enable and the lanes' resync
strobe, and any of them while it is under way sends it back to its idle
state, from which it starts again with a fresh walk. A counter runs from
the cycle in which a lane offers a word until the rebuild writes or drops
it. At 1,024 it raises ``rebuild_cmd_hold``, which keeps
``dacl_update_cmd`` from fetching a command, and the rebuild then runs
whenever no command runs.

11.1 Command hand-off
---------------------

``dacl_update_cmd`` runs every command from its fetch to its completion.
After the decode and the reads it passes the command to one of the four
command units with a one-cycle start strobe, asserted combinationally in
the cycle in which it moves to its own wait state. The unit enters its
first state at the same clock edge. In the cycle in which the unit takes
its last step it asserts its done strobe with the final status, and the
command unit moves to the completion in the same edge. The hand-off adds no
cycle, so landing, commit and completion times are those of a single
sequence. The hand-off points are given in the following table.

.. list-table::
   :header-rows: 1

   * - Unit
     - Started from
     - Commands
   * - ``dacl_update_vector_cmd``
     - Status check passed
     - ``INSERT`` and ``DELETE`` of a tile rule
   * - ``dacl_update_tcam_cmd``
     - TCAM bank bits read
     - ``INSERT``, ``DELETE`` and ``MODIFY_ACTION`` of a TCAM rule
   * - ``dacl_update_bound_cmd``
     - Decode
     - ``ADD_BOUNDARY``, ``REMOVE_BOUNDARY`` and ``RESTORE_BOUNDARY``
   * - ``dacl_update_profile_cmd``
     - Decode
     - ``ASSIGN_PROFILE``

The latched command image, the records and TCAM bank bits read for it and
the pending flags of the action and counter requests are driven to every
unit. The command unit holds the registers that several units write: the
lane selection (mode, active lanes, target, slot, signature and intervals),
the table select and the action and counter requests. A unit changes the
active lanes, the target or the table select through a set request
(``lane_set_t``) in the cycle before the change, and loads an action or
counter request by driving it with ``valid`` set for one cycle. The slot
record writes, boundary table requests, lane strobes (``lane_strobe_t``)
and sequencer starts (``seq_start_t``) are driven by each unit on its own
and are merged in ``dacl_update_engine``. Only the running unit drives
them, so the merge is an OR for the strobes and requests and a priority
select for the sequencer start. The maintenance slot request is the OR of
the pending action and counter requests, the counter read slot, the
vector and fill phases of ``dacl_update_vector_cmd``, the rebuild waits
and re-reads of section 11.2 and the hold of the table sequencer.

The checker ``dacl_update_cmd_checker``, bound to ``dacl_update_engine``,
asserts that at most one unit starts in a cycle and only while no unit
runs, that a done strobe comes only from the running unit, and that at most
one unit drives the lane strobes, a sequencer start, a slot-record write or
a boundary table request in any cycle, with every idle request at zero.
It also asserts that the engine is idle when it pushes any completion but
that of a commit completed ``DONE``, because only such a commit waits for
the resync.

The checker ``dacl_update_refusal_checker``, also bound to
``dacl_update_engine``, asserts that a boundary add or remove writes no
port table or count before the answer that applied its list edit, that
the edit request carries the position of its probe, that a refused boundary
command and a restore write none, and that an insert whose action write
has gone out completes ``DONE``.

11.2 Re-read after a rebuild
----------------------------

A walk reads every word of the active chunks once and is never repeated.
Each lane takes the answer of a walk read in its register stage, one cycle
after ``rd_valid``, together with the answer's ``repair_busy``. An entry
whose shadow half is uncorrectable is left out of the touched IDs, the stay
marks and the purge order keys. When ``repair_busy`` was high with the
answer, the lane keeps the word in one of its two kept-word registers
(valid bit, table address and the mask of the entries left out), filling
register 0 first. A third such word, or an uncorrectable answer with
``repair_busy`` low, is a read error of the lane and refuses the command.
``lane_engine_reread`` is high while a register is valid, and the engine
ORs it over the active lanes.

``dacl_update_vector_cmd`` requests a maintenance slot in every cycle of
``V_WALK_WAIT`` in which a lane keeps a word, so that the tile's rebuild of
that word, which reads L only in a slot without a header, can end during
the walk. When the walk has ended and a lane keeps a word, the unit waits
in ``V_REPAIR_WAIT`` until ``repair_busy`` is low on every active chunk of
the target tile or gang, requesting slots, and then makes a round in
``V_REREAD``. The round strobes ``reread`` to the active lanes in its first
cycle. A lane reads the word of register 0 in that cycle and the word of
register 1 in the next, each only while the register is valid, on its own
``lane_tile_rd_en`` and ``lane_tile_rd_addr``. ``dacl_update_table_seq``
passes them to the read port of the lane's chunk, which no pass uses then,
with the lane's address in place of the sequencer's. The answers go
through the same register stage as the walk's, with the register's
address and entry mask in place of the sequencer's address and both
entries, so only the entries left out by the walk are taken, exactly as
the walk takes them. Every walk update of the working set sets a bit or
lowers a purge order key, so the order of the answers does not matter.
The lanes load nothing again, and a re-read answered correctable clears
its register.

A re-read answered uncorrectable with ``repair_busy`` high keeps its
register, with the entries still uncorrectable, for the next round, except
in the last round of the command (``RereadRounds``, 2, in
``dacl_update_lane_pkg``), where it is a read error like one answered with
``repair_busy`` low. Each lane counts its rounds from its load. The unit
decides in the fifth cycle of a round, when the lanes' registers and
errors hold the answers of both reads: it waits and makes a second round
while a lane still keeps a word and fewer than two rounds have been made.
A round adds five cycles and the wait for the rebuilds to a command. Under
full load a rebuild started while slots are already requested ends about
ten cycles after the answer that started it.

When the walk and its rounds have ended, the unit starts the vector phase
only if no active lane has a read error. Otherwise, also for an error of
the lane metadata load, it moves to ``V_REFUSE``, which completes an
insert with ``UNCORRECTABLE`` and a delete with ``DONE_STALE`` in one
cycle and strobes ``discard`` to the lanes. The delete mark has already
left the slot stale. Every lane is then still idle in its vector sequence,
so no vector operation is sent and no table is written, and the next load
starts the lanes afresh.

``dacl_update_cmd_checker`` asserts that a command makes at most two
rounds and loads its lanes only before its first round, that a lane
re-read is never answered in the same cycle as a pass read (the
sequencer's response flag is low in the cycle after a lane read), and that
no active lane keeps a word when the vector phase starts.

``dacl_update_bound_scan`` keeps a mark for the port chunks read by a
boundary scan when a read is answered uncorrectable in the shadow half
with ``repair_busy`` high, and ``dacl_update_bound_cmd`` repeats the scan
after waiting until ``repair_busy`` is low, requesting a maintenance slot
in every cycle of the wait. It repeats at most twice in one command, and a
third scan that still carries the mark is treated like any other
uncorrectable read. A boundary command is not bound by the landing time of
section 6.4 of the specification.

``dacl_update_table_seq`` applies the same rule to the passes that copy one
half into another. The resync copies the active half of both entries into
the shadow half of the same word, and the shifts of a boundary command copy
the shadow half of entry 0 into the next word up or down. When a selected
chunk answers a source half uncorrectable with ``repair_busy`` high, the
write of that chunk is dropped and the sequencer holds. It issues no read,
drops the writes of the answers still in flight and requests a maintenance
slot in every cycle until ``repair_busy`` is low on every selected chunk.
It then reads again from the word whose answer was not final, and the words
that other chunks had already written are written again with the same
data. The repeats are not counted, because a rebuild started by the
sequencer's read leaves the word corrected, held from L or marked as
poisoned, so the next read of it is final. A source half answered
uncorrectable with ``repair_busy`` low is final, and its destination half is
written with ``wr_poison`` set, so that it is bad in both copies like its
source and never reads as clean data. A hold adds the rebuild time to the
pass.

No other pass writes a half copied from a read. The lane rewrite writes
only halves whose read was correctable, the clear and zero passes write
zeros, and a rebuild or scrub of a chunk word takes a half from the other
copy only when that copy could correct it.

11.3 Vector answers read uncorrectable
--------------------------------------

In the vector phase a ``VEC_READ_SET`` or ``VEC_COMPARE`` answered
uncorrectable ends the lane's sequence with a read error
(``vector_lane_error``). ``dacl_update_vector_cmd`` then completes at the
budget check, an insert with ``UNCORRECTABLE`` and a delete with
``DONE_STALE``, and strobes ``discard`` to the lanes. Up to that point the
lanes have written vectors only into IDs that neither bank references, and
no chunk-table entry, action or counter has been written, because the
action and counter requests of an insert are loaded only when the budget
holds. A delete has written only its delete mark.

In the fill pass (``V_FILL``) an insert has already loaded its action and
counter requests, and its lanes may already have written vectors into IDs
that the command gives up. A lane whose command is an insert
(``lane_vector_match_en``) therefore takes an uncorrectable answer in the
fill without a read error. A ``VEC_READ_SET`` answered uncorrectable
completes its pair as a stay, so the deferred ID keeps its entries, which
give the error result. A ``VEC_COMPARE`` answered uncorrectable is taken as
unequal, and the pair goes on to its next match or to a free ID. The tile
reports the read on ``tile_regs_err`` as it reports every engine read of a
vector. A ``VEC_WRITE`` is never answered uncorrectable, and the fill makes
no chained read, so an insert's fill ends without a read error.

A delete's fill ends its lane with a read error on an uncorrectable answer,
as in the vector phase. After the fill, ``dacl_update_vector_cmd`` goes on
to the rewrite, with ``DONE_STALE`` for a delete whose lanes ended the fill
with a read error or a failure. An insert whose lanes end the fill with a
failure completes with ``UNCORRECTABLE`` at once, without the rewrite. The
budget check that the insert has passed should leave no such failure, but
this is not proved (``doc/formal.rst``, section 7).
