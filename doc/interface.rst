.. ===========================================================================
.. interface.rst : ports, streams, registers and commands
.. ===========================================================================

=====================================
Driffield-ACL Interface Specification
=====================================

1 Overview
==========

Driffield-ACL takes one packet header per clock on an AXI4-Stream input,
classifies it against the committed rule set and returns one result per
header, in order, on a valid/ready output. A host edits the rule set through
an AXI4-Lite register block by staging commands, pushing them into a
64-entry command queue and popping their completions. Edits go to a shadow
copy of the rule set and become visible to lookups only at a commit.

The block is built with two parameters, given in the following table.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Default
   * - ``NumTiles``
     - 1, 3, 6, 9 or 12
     - 12
   * - ``TcamEntries``
     - 1 to 64
     - 64

2 Ports
=======

The ports of ``dacl_top`` are listed in the following table. Every port is
synchronous to ``clk``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Clock, 450 MHz target
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``s_axis_hdr_tvalid``, ``s_axis_hdr_tready``
     - in, out
     - 1, 1
     - Header stream handshake
   * - ``s_axis_hdr_tdata``
     - in
     - 1024
     - First 128 bytes of the frame
   * - ``s_axis_hdr_tkeep``
     - in
     - 128
     - Valid bytes of ``tdata``
   * - ``s_axis_hdr_tlast``
     - in
     - 1
     - Ignored, every beat is one header
   * - ``s_axis_hdr_tuser``
     - in
     - 24
     - Frame length and ingress port
   * - ``m_axis_res_tvalid``, ``m_axis_res_tready``
     - out, in
     - 1, 1
     - Result stream handshake
   * - ``m_axis_res_tdata``
     - out
     - 64
     - Result record
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave, 12-bit address, 32-bit data. ``awprot`` and
       ``arprot`` are ignored.
   * - ``irq``
     - out
     - 1
     - Interrupt, active high, level

Every input but ``clk``, ``rst_n`` and the ignored inputs
(``s_axis_hdr_tlast``, ``s_axil_awprot`` and ``s_axil_arprot``) must be
held for at least 32 ps after the rising clock edge reaches the flops of
the block, that is, after the insertion latency of its clock tree, and must
be valid at the latest 555.5 ps (25 % of the period) after that edge. A
driving flip-flop of the ASAP7 library clocked from the same tree meets the
hold budget, because the fastest clock-to-output delay of a flip-flop at
the BC corner is 32.2 ps. ``rst_n`` is synchronized inside the block
(section 5).

3 Header Stream
===============

Each transfer carries one header. Byte ``i`` of the frame is
``tdata[8i+7:8i]``, so byte 0 is the first byte of the destination MAC
address. ``tkeep`` must be contiguous from bit 0, and the number of ones in
it is the number of valid bytes. Bytes beyond the valid bytes are never
used. ``tuser`` is laid out as in the following table.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - Frame length in bytes, added to the byte counter of the matching rule
   * - 20:16
     - Ingress port, carried into the key metadata
   * - 23:21
     - Reserved, ignored

``s_axis_hdr_tready`` is low while the block is in reset, during table
initialization after reset, while the pipeline is stalled by the result
stream, and in a cycle in which a maintenance slot enters the pipeline.

3.1 Fields extracted from a header
----------------------------------

The key extractor reads the fields of the following table. A header whose
ethertype (after at most two VLAN tags of type 0x8100 or 0x88A8) is neither
0x0800 nor 0x86DD, whose IP version field does not match, whose IPv4 IHL is
below 5, or whose fixed IP header (20 or 40 bytes) is not within the valid
bytes is non-IP. A non-IP header matches no rule, so it gets the default
action, and it is counted in ``STAT_NONIP``.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Source
   * - Source and destination address
     - 32 or 128
     - IPv4 or IPv6 header, network order as an unsigned integer
   * - Source and destination port
     - 16 each
     - TCP or UDP ports. For ICMP (IPv4 protocol 1) and ICMPv6 (IPv6 next
       header 58), the type as the source port and the code as the
       destination port, each zero-extended.
   * - Protocol
     - 8
     - IPv4 protocol, or the IPv6 next header after the skipped extension
       headers
   * - DSCP
     - 6
     - Upper six bits of TOS or traffic class
   * - SYN, ACK, FIN, RST
     - 4
     - TCP flags, zero for other protocols
   * - Fragment
     - 1
     - Set for a non-first fragment (nonzero fragment offset)
   * - Ingress port
     - 5
     - ``tuser[20:16]``

IPv6 extension headers of types 0, 43, 60 (length ``8 * (len + 1)`` bytes)
and 44 (8 bytes) are skipped, at most two of them. Parsing ends at the
fragment header of a non-first fragment, whose next header is then the
protocol. Ports and TCP flags are zero for a non-first fragment, for a
protocol other than TCP, UDP, ICMP or ICMPv6, and when the transport header
is not reachable. The transport header is not reachable when a third
extension header follows two skipped ones, when an extension header is not
entirely within the valid bytes (in both cases the protocol field holds the
extension header type at which parsing stopped), or when the bytes that the
transport fields need (14 for TCP, 4 for UDP, 2 for ICMP) are not all
within the valid bytes. Such a header is counted in ``STAT_TRUNC``. A
non-first fragment has no transport header to reach and is never counted
for the bytes that follow its IPv4 header or its IPv6 fragment header.

4 Result Stream
===============

One result leaves per accepted header, in acceptance order, 23 cycles after
acceptance when the output is never stalled. ``m_axis_res_tdata`` holds the
record of the following table.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - ``action``
     - Action word of the winning rule, or the default action
   * - 43:32
     - ``rule_id``
     - Winning rule ID, 4095 when no rule matched or on error
   * - 44
     - ``hit``
     - A rule matched
   * - 45
     - ``error``
     - An uncorrectable error affected this lookup
   * - 47:46
     - Reserved
     - Zero
   * - 55:48
     - ``epoch``
     - Epoch under which the header was classified
   * - 63:56
     - Reserved
     - Zero

The action word is carried through unchanged. Its customary layout is given
in the following table.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - Deny (1) or permit (0)
   * - 3:1
     - Traffic class
   * - 4
     - Mirror
   * - 5
     - Redirect
   * - 7:6
     - Reserved
   * - 15:8
     - Redirect queue
   * - 31:16
     - User defined

4.1 Classification
------------------

A header is classified against the rule set of the epoch current when it
was accepted. The winner is the matching rule with the lowest 14-bit
priority value, and on equal priority the lowest rule ID. Rule IDs are
assigned as follows.

* Tile ``t`` slot ``s`` is rule ``256 * t + s``. An IPv6 rule in the gang
  led by tile ``3 * g`` uses the rule IDs of the lead tile.
* TCAM entry ``i`` is rule ``3072 + i``.
* Rule 4095 names the default action.

A miss returns ``hit = 0``, ``rule_id = 4095`` and the default action of the
header's epoch. An uncorrectable error on any table read that feeds the
result returns ``hit = 0``, ``rule_id = 4095``, the default action and
``error = 1``, and sets ``IRQ_STATUS.UNCORRECTABLE``.

A tile rule matches a header when the header's family equals the tile's
profile and every field matches. An address, protocol or metadata field
matches when ``(header & mask) == (value & mask)``. A port matches when it
lies in ``[lo, hi]``. A TCAM rule matches when the header's family equals
the rule's and ``(key & mask) == (value & mask)`` over the 312-bit key
``{metadata, protocol, dst_port, src_port, dst_addr, src_addr}``, with IPv4
addresses in the low 32 bits of each address field. The 16-bit metadata word
is ``{dscp[5:0], syn, ack, fin, rst, fragment, ingress_port[4:0]}``.

5 Reset and Initialization
==========================

``rst_n`` clears every control register, the queues, the epoch (to 0), the
header sequence number, the boundary lists, the slot records, the TCAM
entries and the default action (to 0, permit). Tiles come out of reset with
the IPv4 profile in both banks. The reset is released to the logic two
clock edges after ``rst_n`` rises. Until then no port accepts a transfer
(``s_axis_hdr_tready``, ``s_axil_awready``, ``s_axil_wready`` and
``s_axil_arready`` are low) and no output is valid. A header or result in
flight when reset is asserted is lost.

After the release the block writes every RAM word with valid check bits.
The specification's limit for this initialization is 3,300 cycles. During
initialization ``STATUS.INIT_BUSY`` is set and the header input is not
ready, but the register block answers every access and commands can be
pushed. Pushed commands wait in the queue and run after initialization.
``IRQ_STATUS.INIT_DONE`` is set when initialization ends.

Cycle 0 is the clock cycle that begins at the rising edge of ``clk`` that
releases the logic, which is the second rising edge after ``rst_n`` rises.
The longest sweep is that of the rule counters, which hold one word for
every tile slot, every TCAM entry and the default action. The first cycle
after initialization is therefore

``N_init = 256 * NumTiles + TcamEntries + 1``

From cycle ``N_init`` on, ``STATUS.INIT_BUSY`` reads clear and the header
input is ready, except in a cycle given to a maintenance slot.
``IRQ_STATUS.INIT_DONE`` reads set from cycle ``N_init + 1``. A register
read returns the value of the cycle after its address handshake, so the
first read that returns ``INIT_BUSY`` clear has its handshake in cycle
``N_init - 1``. The AXI4-Lite ready outputs rise in cycle 1, so an access
offered at the release has its handshake in cycle 1. The first cycle of
each condition at the built sizes is given in the following table.

.. list-table::
   :header-rows: 1

   * - ``NumTiles``
     - ``TcamEntries``
     - Header input ready
     - ``INIT_BUSY`` clear
     - ``INIT_DONE`` set
   * - 1
     - 16
     - 273
     - 273
     - 274
   * - 3
     - 16
     - 785
     - 785
     - 786
   * - 12
     - 64
     - 3,137
     - 3,137
     - 3,138

``InitEndTest`` measures the figures at 1 and 3 tiles in ``make test`` and
at 12 tiles in ``make test-full``.

6 Register Map
==============

The registers are listed in the following table. Offsets are in bytes.
Reads of unlisted offsets and of write-only registers return zero, and
writes to unlisted offsets and to read-only registers are ignored, all with
an OKAY response. Byte strobes apply to ``STAGING`` and ``IRQ_MASK``. Other
writable registers take the whole word.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x4441434C
     - Block identifier
   * - 0x004
     - ``CONFIG``
     - RO
     - 
     - [7:0] ``NumTiles``, [15:8] ``TcamEntries``, [23:16] lookup latency
       (23)
   * - 0x008
     - ``VERSION``
     - RO
     - 0x00010000
     - [15:0] minor version, [31:16] major version
   * - 0x010
     - ``STATUS``
     - RO
     - 0x1
     - [0] ``INIT_BUSY``, [1] ``ENGINE_BUSY`` (a command is executing),
       [2] ``EPOCH_BUSY`` (a commit's drain or resync is in progress),
       [3] ``OVERFLOW`` (copy of ``IRQ_STATUS.CMD_OVERFLOW``)
   * - 0x014
     - ``EPOCH``
     - RO
     - 0
     - [7:0] active epoch
   * - 0x018
     - ``QUEUE_LEVEL``
     - RO
     - 0
     - Queue levels, without the command that executes: [6:0] command
       queue level, [22:16] completion queue level
   * - 0x01C
     - ``HDR_SEQ``
     - RO
     - 0
     - Number of headers accepted since reset, modulo 2^32
   * - 0x020
     - ``IRQ_STATUS``
     - RO
     - 0
     - Interrupt causes, table in section 6.2
   * - 0x024
     - ``IRQ_MASK``
     - RW
     - 0
     - [4:0] enable per cause. ``irq`` is high while any enabled cause is
       set.
   * - 0x028
     - ``IRQ_CLEAR``
     - WO
     - 
     - Writing 1 to a bit clears that sticky cause
   * - 0x030
     - ``ERR_CORR_LOG``
     - RO
     - 0
     - Last corrected error: [15:0] address, [19:16] table, [31] valid
   * - 0x034
     - ``ERR_UNCORR_LOG``
     - RO
     - 0
     - Last uncorrectable error, same layout
   * - 0x038
     - ``ERR_COUNTS``
     - RW
     - 0
     - [15:0] corrected errors, [31:16] uncorrectable errors, both
       saturating. Any write clears both.
   * - 0x040
     - ``ERR_INJECT``
     - RW
     - 0
     - [0] ``ARMED``, [1] ``DATA`` (the mask flips data bits instead of
       check bits), [2] ``BOTH_COPIES`` (chunk tables only, the flip
       reaches L and E), [7:4] table, [11:8] tile, [23:16] flip mask.
       ``ARMED`` clears itself when the flip has been applied.
   * - 0x050
     - ``STAT_TRUNC``
     - RW
     - 0
     - Headers whose transport header was not reachable, saturating. Any
       write clears it.
   * - 0x054
     - ``STAT_NONIP``
     - RW
     - 0
     - Non-IP headers, saturating. Any write clears it.
   * - 0x060
     - ``SCRUB_CONTROL``
     - RW
     - 0
     - [0] ``ENABLE``, [31:16] ``INTERVAL`` (idle cycles after each scrub
       step)
   * - 0x064
     - ``SCRUB_GUARD``
     - RW
     - 0
     - [15:0] guard interval in cycles, 0 turns the guard off
   * - 0x068
     - ``SCRUB_PASSES``
     - RO
     - 0
     - Completed scrub passes, modulo 2^32
   * - 0x06C
     - ``SCRUB_ERRORS``
     - RW
     - 0
     - [15:0] corrected errors found by the scrubber, [31:16] uncorrectable
       errors found by the scrubber, both saturating. Any write clears both.
   * - 0x080
     - ``CMD_PUSH``
     - WO
     - 
     - Any write pushes the staged command image into the command queue
   * - 0x084
     - ``CPL_POP``
     - WO
     - 
     - Any write removes the head of the completion queue
   * - 0x100 to 0x17C
     - ``STAGING[0..31]``
     - RW
     - 0
     - Command image, section 7
   * - 0x180 to 0x19C
     - ``COMPLETION[0..7]``
     - RO
     - 0
     - Head of the completion queue, section 8. All zero when the queue is
       empty.

6.1 Error tables
----------------

Every unit reports each error it finds with the count of errors of each
kind in that cycle, and ``ERR_COUNTS`` adds these counts, so every error is
counted, also when several are found in one unit in one cycle. A tile
report holds up to 255 errors of each kind, more than its 13 chunks can
report in one cycle. The report of any other unit holds up to 63.

When several errors of one kind are found in one cycle, the log of that
kind takes the first of them in the following order. Units come in the
order tiles 0 to ``NumTiles - 1``, priority resolver, port range encoder,
TCAM, action RAM, counters, update engine and command queue. Within a
tile, the lookup reads of L come first, then the vector reads, the engine
reads of E and the repair and scrub reads of the chunk tables, each in
chunk order from 0 to 12. Within the priority resolver, an engine read of a
slot record comes first (bank 0 before bank 1), then the tiles from tile 0,
and within a tile the repair or sweep read before the master rebuild. A tile
and the priority resolver name one error of each kind, so when both kinds
occur in one of them in one cycle, ``ERR_CORR_LOG`` takes the first
corrected error and ``ERR_UNCORR_LOG`` the first uncorrectable one. Any
other unit names one error per cycle, which both logs take when both kinds
occur in that unit.

The table field of ``ERR_*_LOG`` and ``ERR_INJECT`` is encoded as in the
following table. The tile field of ``ERR_INJECT`` selects the tile for
tables 0 to 3 and is ignored otherwise. A request for one of these tables
that names a tile the block does not have (``NumTiles`` or above) is taken
by no unit. No word is flipped, and ``ARMED`` stays set until software
writes ``ERR_INJECT`` again. An injection inverts the selected
check bits of the next word written to that table, so a single set bit in
the mask makes a correctable word and two set bits an uncorrectable one.

For the chunk tables (0 and 1) the mask reaches check bits 4:0 of every
entry and bank half written by the engine, and with the data bit set it
reaches bits 5:0 of the vector ID of those halves instead. An engine write
that enables no half writes no word and leaves the injection armed. With
``ERR_INJECT.BOTH_COPIES`` set and table 0 or 1, the same bits are inverted
in both copies (L and E) of the halves written, so that one injection makes
a word that is bad in both copies. The table field then only has to name a
chunk table, and ``BOTH_COPIES`` is ignored for every other table. For the vector
memories (2) the mask reaches check bits 7:0, and with the data bit set it
reaches slot bits 7:0. For the lane metadata (3) the mask reaches check bits 6:0 of
both vector IDs of the next metadata word that a lane writes for the
selected tile, in every lane that writes one in that cycle, and the data bit
is ignored. A command's write-back writes all its lanes at once, starting
with the word of IDs 0 and 1. For the tile profiles (11) the mask reaches check
bits 3:0 of the profile word, and with the data bit set it reaches the two
profile bits (bits 1:0). A profile command and a resync write several
profile words in one cycle, and only the lowest tile written takes the
flip. A resync writes every profile word, so tile 0 takes it, and the word
then counts as not written since the resync. Only a word written by the update engine takes the flip. The error address of a tile table holds the tile in bits 15:12 and
the chunk in bits 11:8. Bits 7:0 hold the chunk value for table 0, the word
for table 1 (bit 7 zero) and the vector ID for table 2 (bits 7:6 zero). The
error address of the lane metadata is the lane, ``13 (t mod 3) + c`` for
chunk ``c`` of tile ``t``, and names the last lane in that order that found
an error in the cycle.

.. list-table::
   :header-rows: 1

   * - Code
     - Table
   * - 0
     - Chunk table, lookup copy
   * - 1
     - Chunk table, engine copy
   * - 2
     - Vector memory
   * - 3
     - Lane metadata
   * - 4
     - Slot records, master copy
   * - 5
     - TCAM entries
   * - 6
     - Port boundaries
   * - 7
     - Action RAM
   * - 8
     - Rule counters
   * - 9
     - Command queue
   * - 10
     - Completion queue
   * - 11
     - Tile profiles
   * - 12
     - Slot records, lookup copy
   * - 13
     - Default action

With ``ERR_INJECT.DATA`` set, the mask inverts data bits of the written
word instead, and the word keeps the check bits of its original data. Bit
``i`` of the mask inverts data bit ``i`` of the word named in the following
table.

.. list-table::
   :header-rows: 1

   * - Table
     - Word that takes the flip
     - Data bits reached
   * - Action RAM (7)
     - The action word written
     - Action bits 7:0 (``deny``, traffic class, ``mirror``, ``redirect``,
       reserved bits)
   * - Rule counters (8)
     - The lowest counter column written
     - Packet count bits 7:0
   * - Command queue (9)
     - The first 64-bit slice of the pushed command
     - ``STAGING[0]`` bits 7:0 (opcode, ``IPV6``, ``FIELD_DST``)
   * - Completion queue (10)
     - The first 64-bit slice of the pushed completion
     - ``COMPLETION[0]`` bits 7:0 (status)
   * - Default action (13)
     - The default action written into the shadow bank
     - Action bits 7:0

The default action takes an injection for table 13, or for table 7 when the
engine writes the default before any action RAM word. A resync also writes
the shadow default and takes an injection for table 13, after which the word
counts as not written since the resync. The default action is
held per bank in flops and decoded in full on every use, so a single-bit
error never reaches a result. An error in a default word is logged and
counted in ``ERR_COUNTS`` once, when it appears, with the bank in bit 12 of
the log address. The word is not rewritten by itself and keeps a single-bit
error until the scrubber corrects it (section 6.3). A header that uses a
default action with an uncorrectable error gets the error flag, and its
action field holds the stored word unchanged. A resync copies a single-bit
default word corrected. An uncorrectable word is copied as it is, without
logging the copy, only when it was written since the last resync, and
otherwise the shadow word is kept.

For the slot records (tables 4 and 12) the tile field of ``ERR_INJECT``
selects the tile, and the injection applies to the next record the engine
writes into that tile. In the master copy the mask inverts check bits
[5:0], or with ``data`` set data bits [7:0] of the record, which are
``counter_gen`` (bit 0), ``action_col`` (bit 1) and ``prio[5:0]``
(bits 7 to 2). In the lookup copy mask bit 0 inverts the parity bit, or
with ``data`` set mask bits [7:0] invert the same record bits. The log
address of a slot-record error holds the slot in [7:0], the tile in [11:8]
and the bank in [12]. An engine read that finds errors of one kind in both
banks logs bank 0 for that kind. A lookup record repaired from the master
copy is logged as a corrected error of table 12, and a master record rebuilt
from its lookup record as a corrected error of table 4. A record found bad in
both copies is logged as uncorrectable, with a count of two, and is not
logged again until it has been written. A tile rebuilds one master record at
a time. A master record that the sweep finds uncorrectable while another
record of the tile is rebuilt is logged as an uncorrectable error of table 4
with a count of one, and it is rebuilt when the sweep reaches it again.

With ``ERR_INJECT[1]`` (``DATA``) set, the mask inverts the low data bits of
the word instead of its check bits. For the port boundaries and the TCAM,
the word that an injection reaches and the bits the mask covers are given
in the following table. Mask bits beyond the listed range are ignored. A
boundary injection takes whichever of its writes comes first. The resync
writes the count word whether or not it was written since the last resync,
so an injection there leaves a poisoned record with its written flag clear,
which the repair restores from the active bank.

.. list-table::
   :header-rows: 1

   * - Table
     - Write that takes the injection
     - Word
     - Check bits (``DATA`` clear)
     - Data bits (``DATA`` set)
   * - Port boundaries
     - Boundary insert
     - The new boundary (16 data, 6 check bits)
     - Mask [5:0] to check [5:0]
     - Mask [7:0] to boundary value [7:0]
   * - Port boundaries
     - Boundary removal
     - The count of the list (7 data, 5 check bits)
     - Mask [4:0] to check [4:0]
     - Mask [6:0] to count [6:0]
   * - Port boundaries
     - Restore boundary
     - The restored boundary, or the count for position 127
     - As for an insert, or for the count as for a removal
     - As for an insert, or for the count as for a removal
   * - Port boundaries
     - Resync
     - The count of the source-port list in the shadow bank
     - Mask [4:0] to check [4:0]
     - Mask [6:0] to count [6:0]
   * - TCAM entries
     - Content write (with or without a bank write)
     - The content ``{family, priority, value, mask}`` (640 data, 11 check
       bits)
     - Mask [7:0] to check [7:0]
     - Mask [7:0] to the entry's mask bits [7:0] (source address bits 7:0)
   * - TCAM entries
     - Bank write without a content write
     - The shadow bank bits (3 data, 4 check bits)
     - Mask [3:0] to check [3:0]
     - Mask [0] to counter generation, [1] to action column, [2] to valid

The address of an error of these tables in ``ERR_*_LOG`` is given in the
following table.

.. list-table::
   :header-rows: 1

   * - Table
     - Address
   * - Port boundaries
     - [8] bank, [7] field (0 source, 1 destination), [6:0] boundary index
       within the sorted list, 127 for the count of the list
   * - TCAM entries
     - Entry index

The logs and ``IRQ_STATUS`` take an error one cycle before ``ERR_COUNTS``
counts it. For an error that a lookup read finds, the following table gives
the first cycle in which each holds it, counted from the first cycle in
which the header's result is valid, with the output never stalled. A
register read returns the value of the cycle after its address handshake
(section 5).

.. list-table::
   :header-rows: 1

   * - Table read by the lookup
     - Logs and ``IRQ_STATUS``
     - ``ERR_COUNTS``
   * - Chunk table, lookup copy
     - 11 cycles before
     - 10 cycles before
   * - Vector memory
     - 9 cycles before
     - 8 cycles before
   * - Action RAM
     - 1 cycle after
     - 2 cycles after
   * - Rule counters
     - 3 cycles after
     - 4 cycles after

Slot records, TCAM entries and port boundaries report their errors from the
repair port and the sweep, and profiles and default actions when the error
appears, not from the lookup read. An error result sets
``IRQ_STATUS.UNCORRECTABLE`` at the latest two cycles after it is first
valid.

An error that an engine read finds while a command executes shows in the
logs and in ``IRQ_STATUS`` at the latest in the cycle before ``QUEUE_LEVEL``
first counts the command's completion, and in ``ERR_COUNTS`` at the latest
in that cycle. A counter error found by a read and clear meets both limits
exactly while the completion queue has room. The resync of a commit reads
after the commit's completion, and these limits do not apply to it.

6.2 Interrupt causes
--------------------

The causes in ``IRQ_STATUS`` are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set by
   * - 0
     - ``UNCORRECTABLE``
     - An uncorrectable error anywhere, including an error result. Sticky.
   * - 1
     - ``CORRECTABLE``
     - A corrected single-bit error. Sticky.
   * - 2
     - ``CMD_OVERFLOW``
     - A push into a full queue, or any push while this bit is set. Sticky.
   * - 3
     - ``COMPLETION``
     - Level: the completion queue is not empty. Not cleared by
       ``IRQ_CLEAR``.
   * - 4
     - ``INIT_DONE``
     - End of initialization. Sticky.

6.3 Scrubber
------------

The scrubber reads every word of the tables in the following table in the
background, in walks that run side by side, and has each word checked by
the unit that owns it. A single-bit error is corrected in the table, and
every error found is reported like any other error, so it is logged,
counted in ``ERR_COUNTS`` and raises its interrupt cause. It is also
counted in ``SCRUB_ERRORS``. The walks are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Walk
     - Tables, in walk order
     - Steps per pass
   * - Tiles, all at once
     - Chunk tables L and E (each word of all 13 chunks), vector memories
     - 128 + 128 + 64
   * - Action RAM
     - Column 0, column 1, default action of bank 0 and bank 1
     - 2 (256 ``NumTiles`` + ``TcamEntries``) + 2
   * - Counters
     - Counter words, the default action's last
     - 256 ``NumTiles`` + ``TcamEntries`` + 1
   * - Queues
     - Command queue, completion queue (words not holding an entry are
       skipped)
     - 64 + 64
   * - Update engine
     - Lane metadata, tile profiles
     - 39 x 64 + 2

Slot records, TCAM entries and port boundaries have a repair sweep of
their own and are not walked.

A lane-metadata step of the update engine walk names one lane and one
vector ID, and checks the metadata of that ID in every tile of the lane. Its
address holds the lane (``13 (t mod 3) + c`` for chunk ``c`` of tile ``t``)
in bits 11:6 and the ID in bits 5:0. The engine starts such a step only
while no command runs and none waits in the command queue. A step reads
the metadata RAM only in cycles that a command leaves free, so a command
that arrives during a step is not delayed by it.

The tile profiles are flops decoded in full on every use, so every result
uses the corrected value. An error in a profile word is logged and counted
in ``ERR_COUNTS`` when it appears. The word is not rewritten by itself and
keeps the error until it is written. The two profile steps (bank 0, then
bank 1) read every profile word of their bank. A single-bit word is written
back corrected in the cycle of that read, and the correction is dropped
when the engine writes the word in the same cycle. Each step adds its
single-bit words to the low half of ``SCRUB_ERRORS`` and its uncorrectable
words to the high half, without logging them a second time. An
uncorrectable word whose tile was not written since the last resync is
restored in the step from the same tile of the other bank when that word
decodes. A resync copies a single-bit word of the active bank corrected.
An uncorrectable one is copied as it is only when its tile was written
since the last resync, and otherwise the shadow word is kept.

Setting ``SCRUB_CONTROL.ENABLE`` starts a pass after initialization. Each
walk takes one step at a time. After a step it waits ``INTERVAL`` cycles
before the next, and with ``INTERVAL`` at 0 the next step starts at once.
A pass ends when every walk has finished, which adds one to
``SCRUB_PASSES``, and the next pass starts in the following cycle while
``ENABLE`` is set. Clearing ``ENABLE`` stops the walks after their current
steps, and setting it again continues the pass where it stopped. To run
the scrubber at its fastest, write 0x00000001 to ``SCRUB_CONTROL``. The
length of a pass is given in the design specification.

The scrubber never takes a pipeline slot that the update engine asks for,
and with no update active it costs no header throughput. The chunk-table L
and vector reads of the tile walk need a slot without a header, which the
scrubber gets in a cycle in which no header is waiting. Under saturated
input it gets none, unless ``SCRUB_GUARD`` is set. With the guard set to
``G``, the scrubber may take a slot from a waiting header once ``G`` cycles
have passed since its last slot, and never within three cycles after any
other slot, so it costs at most one header in ``max(G, 4)`` cycles.

A correction is written back only if the word has not been written since
the scrub read. An uncorrectable action word is left as it is, so every
header that uses it keeps getting the error result, and every scrub of it
reports it again. An uncorrectable counter column is marked, as a hit would
mark it, and is reported once. It keeps its mark until a read-and-clear,
which returns the uncorrectable status. An uncorrectable queue entry is
reported once, by the scrubber or when it leaves the queue. A queue entry
that moves to the two-entry head buffer while its scrub is in flight is
left to the head buffer, which reports its error when it leaves the queue.

A default step of the action walk reads the default action of its bank.
A single-bit word is written back corrected in the cycle of that read, and
the correction is dropped when the engine or a resync writes that bank in
the same cycle. The step reports a single-bit word as corrected and an
uncorrectable word as uncorrectable, so both are counted in
``SCRUB_ERRORS``. Both were logged when they appeared and are not logged
again. An uncorrectable default that was not written since the last resync
is restored in the step from the other bank when that word decodes.
Otherwise it is left as it is and is counted again at every step of its
bank until it is written.

6.4 Lane metadata rebuild
-------------------------

An uncorrectable lane metadata word is rebuilt by the update engine from
the engine copy of the chunk table and from the vector memory. Each lane
holds the first uncorrectable word that it reads, whether in a command's
load, a resync or a scrub step, and the engine rebuilds it in cycles in
which no command runs and none waits in the command queue. The per-bank counts of the word's
two vector IDs are counted from the 128 words of that tile's and chunk's
chunk table (engine copy, both banks). Each signature is read from its
vector one slot bit at a time, in 256 vector reads that each take a
pipeline slot. ID 0 and an ID that no entry references in either bank get a
zero signature without reads. Every lane of the tile that holds a word with
the same two IDs is rebuilt at the same time. The rebuilt word is then
written and logged as a corrected error of the lane metadata (table 3),
with a count of one per lane rebuilt.

Until the word is written, the tile behaves as listed in the following
table.

.. list-table::
   :header-rows: 1

   * - Command on the tile
     - Result
   * - Insert
     - ``UNCORRECTABLE``, nothing changed
   * - Delete
     - ``DONE_STALE``, the slot left stale and nothing else changed
   * - Profile and boundary commands
     - Completed as usual. A word that they load uncorrectable is written
       back uncorrectable.
   * - Commit
     - Completed as usual. The resync keeps the word uncorrectable and logs
       it again.
   * - Other commands
     - Completed as usual

A rebuild takes the ports of its tile no earlier than 4 cycles after the
engine has become idle, both when it starts and when it continues after a
pause, so that
every answer to a read of the last command has arrived before its own
reads begin. A command that arrives during a rebuild pauses it. The rebuild issues no
further read, and it hands the ports of its tile back once a vector read
already offered to the tile has been taken and every read it issued has
been answered. The command is fetched from the queue in the next cycle.
This delays the command by 1 cycle in the chunk-table walk and by at most
15 cycles in the vector reads, plus every cycle in which the pipeline is
stalled. When the engine is idle again, the rebuild continues with the
first chunk-table word or vector read that it had not issued. The rebuild
starts again from the beginning only if, while it is
paused, the engine writes a chunk table or a vector memory of the rebuilt
tile, writes that tile's profile, or resynchronizes the banks. These are
the commands that change what the rebuild counts or reads (a commit, a
profile or boundary command on the tile, and an insert or delete that
changes the tile). A refused command (an insert answered ``UNCORRECTABLE``
or a delete answered ``DONE_STALE`` on the tile) and every command that
writes only other tiles keep the rebuild's progress.

A rebuild is pending from the cycle in which a lane holds its word until
the word is written or dropped. Once it has been pending for 1,024 cycles,
the engine completes the command that is running and takes no further
command from the queue until the rebuild has ended. The rebuild runs
without pausing in that time and can restart at most once, after the
command that was running.

Without traffic a rebuild runs for at most 800 cycles, and the tile then
takes commands again. The vector reads ask for slots as the engine does
during a command's vector phase, so under saturated input they take one
slot in four cycles, and a rebuild runs for up to 2,300 cycles. Under any
stream of commands the word is therefore rebuilt within 1,824 cycles of
being held without traffic and 3,324 cycles under saturated input, plus
the rest of the command that is running when the 1,024 cycles are reached.
A second word held by another lane waits for the first rebuild to end and
then for its own.

If a chunk-table word or a vector read by the rebuild is uncorrectable,
the lane drops the word, which stays uncorrectable until a command, a
resync or a scrub step reads it again and the rebuild starts anew.

7 Commands
==========

A command is written into ``STAGING`` and pushed by a write to
``CMD_PUSH``. The staging words keep their values after a push, so a
command that differs from the previous one in a few words needs only those
words rewritten. Commands execute one at a time in push order, and each
posts exactly one completion, in the same order.

Word 0 of every command is laid out as in the following table.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 3:0
     - Opcode
   * - 4
     - ``IPV6``: rule family of an insert
   * - 5
     - ``FIELD_DST``: boundary commands, restore boundary included, act on
       the destination port field (0 selects the source port field)
   * - 15:6
     - Reserved, zero
   * - 27:16
     - Rule ID, or ``256 * tile`` for a profile command
   * - 31:28
     - Reserved, zero

The opcodes and the further words each command uses are given in the
following table.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Command
     - Words used
   * - 1
     - Insert rule
     - 0 to 6, 8 to 23
   * - 2
     - Delete rule
     - 0
   * - 3
     - Modify action
     - 0, 2
   * - 4
     - Add port boundary
     - 0, 1 ([15:0] boundary value)
   * - 5
     - Remove port boundary
     - 0, 1 ([15:0] boundary value)
   * - 6
     - Assign profile
     - 0, 1 ([1:0] profile, [2] whole gang)
   * - 7
     - Commit
     - 0
   * - 8
     - Read and clear counters
     - 0
   * - 9
     - Restore boundary
     - 0, 1 ([15:0] boundary value, [22:16] position)

Any other opcode completes with ``MALFORMED``.

7.1 Rule image
--------------

An insert carries the rule in the words of the following table.
Addresses are unsigned integers, least significant word first. An IPv4 rule
uses words 8, 12, 16 and 20 only and the upper address words are ignored.

.. list-table::
   :header-rows: 1

   * - Word
     - Tile rule
     - TCAM rule
   * - 1
     - [13:0] priority
     - [13:0] priority
   * - 2
     - Action word
     - Action word
   * - 3
     - [15:0] source port low, [31:16] source port high
     - [15:0] source port value, [31:16] source port mask
   * - 4
     - [15:0] destination port low, [31:16] destination port high
     - [15:0] destination port value, [31:16] destination port mask
   * - 5
     - [7:0] protocol value, [15:8] protocol mask, [31:16] metadata value
     - Same
   * - 6
     - [15:0] metadata mask
     - Same
   * - 8 to 11
     - Source address value
     - Same
   * - 12 to 15
     - Source address mask
     - Same
   * - 16 to 19
     - Destination address value
     - Same
   * - 20 to 23
     - Destination address mask
     - Same

A tile rule's port range must have both ends on the boundaries of its field
in the shadow bank: ``lo`` is 0 or a boundary, and ``hi`` is 65535 or
``hi + 1`` is a boundary. The interval index of a port is the number of
boundaries at or below it, and each field holds at most 127 boundaries.

7.2 Command semantics
---------------------

The statuses a command can return are listed in the order in which they are
checked. The first that applies is returned, and a command that returns a
status other than ``DONE`` or ``DONE_STALE`` changes nothing. A command that
names a rule returns ``MALFORMED`` before any other check when the rule ID
names no slot of an existing tile, no existing TCAM entry and, for modify
action and read and clear, not the default (4095).

A chunk-table read that the tile answers as uncorrectable while it rebuilds
the word from its lookup copy is not final. The engine reads the word again
after the rebuild, at most twice in one command, and a read counts as
uncorrectable only when it is still uncorrectable. A word that is bad in
both copies therefore still refuses the command with ``UNCORRECTABLE``.

A flop record that a command reads is used corrected when it holds a
correctable error, and counts as uncorrectable only once it is marked
known-uncorrectable (section 7.4). A boundary command and the range
translation of a tile insert read the shadow list of their field, and act
only on a list in which every record without a mark decodes. While any
record of that list has odd parity and no mark, the command waits for the
repair port to correct or mark it. A record of that list without a mark
whose check bits do not match its value with even parity (an even-weight
upset) is handed to the repair port by the read that finds it, and the
command waits until the repair port has restored it from the other bank or
marked it. With ``k`` records of odd parity and no mark in the four
boundary lists, ``m`` records of the command's list with an even-weight
upset and no further upset, the wait ends at most ``4 (k + m) + 4`` cycles
after the later of the read and the end of the epoch resync. A TCAM
command reads the entry's bank bits of both banks (a delete only those of
the shadow bank). Bits that decode as uncorrectable and carry no mark hold
the command until the repair port has restored them from the other bank or
marked them, at most 8 cycles. The repair is counted and logged before the
command completes.

The resync of a commit and the shifts of a boundary command copy chunk-table
halves from engine reads under the same rule. A copy whose source half is
answered during a rebuild waits for it and reads the word again, so a half
that L can correct is copied with its corrected value. A source half that
is still uncorrectable is bad in both copies, and its copy is written bad
in both copies too, never as clean data. The copy is not counted or logged
when it is written. Its source was reported by the engine read, as an
uncorrectable error of table 1 like that of every engine read, and the copy
is reported like any other half whenever it is read.

* **Insert, tile rule** (rule ID below ``256 * NumTiles``). ``MALFORMED``
  when the priority has bits above 13 set or a port range has ``lo > hi``.
  ``UNCORRECTABLE`` when the tile's shadow profile is uncorrectable.
  ``PROFILE_MISMATCH`` when the tile's shadow profile is disabled, or is
  IPv4 and ``IPV6`` is set, or is IPv6 and ``IPV6`` is clear or the tile is
  not a gang lead. ``SLOT_OCCUPIED`` when the slot holds a live rule in the
  shadow bank. ``RANGE_NOT_ON_BOUNDARIES``. ``UNCORRECTABLE`` when a table
  read by the command is uncorrectable before the budget is decided.
  ``NO_VECTOR_SPACE`` when the budget rule of section 7.3 fails for the
  final state. Once the budget holds the insert is no longer refused. A
  vector that then reads uncorrectable keeps the entries that point at it,
  which give the error result, and a match whose compare reads
  uncorrectable is taken as unequal. The read is logged and raises
  ``IRQ_STATUS.UNCORRECTABLE``. An insert into a stale slot
  is judged on its final state only, in which bit ``s`` is set exactly on
  the new rule's entries and clear everywhere else, in every chunk memory.
  An insert is therefore never refused for the sake of a purge that it does
  not need. Otherwise ``DONE``: the rule is live in the
  shadow bank and its action is written. Its counter generation in the
  shadow bank is the inverse of the slot's generation in the active bank,
  and the counters of that generation are zero. The rule that the active
  bank holds in the slot keeps counting into its own generation until the
  commit's drain ends.
* **Insert, TCAM rule** (rule ID ``3072`` to ``3072 + TcamEntries - 1``).
  ``MALFORMED`` as above. ``UNCORRECTABLE`` when the entry's bits are
  poisoned in either bank. ``SLOT_OCCUPIED`` when the entry is valid in the
  shadow bank. ``TCAM_ENTRY_BUSY`` when it is valid in the active bank only
  (deleted but not yet committed and resynchronized). Otherwise ``DONE``.
  Replacing a TCAM rule within one batch therefore needs a free entry: the
  new rule is inserted there and the old one deleted.
* **Delete.** ``UNCORRECTABLE`` for a tile rule when the tile's shadow
  profile is uncorrectable. ``SLOT_EMPTY`` when the slot is neither live
  nor stale in the shadow bank. A delete of a live tile rule first clears
  the valid bit of its shadow record whatever the budget, so the rule leaves
  lookups at the next commit whatever follows. The record keeps its counter
  generation, and the next insert into the slot after the commit takes the
  other one. The delete then purges the slot's bit from the
  vectors as described in section 7.3, with ``DONE`` when the slot ends free
  and ``DONE_STALE`` when it ends stale. A stale slot matches nothing. A
  later delete of the stale slot continues the purge in the same way. An
  uncorrectable read before any vector is changed leaves the tables as they
  were and the slot stale, returns ``DONE_STALE`` and raises
  ``IRQ_STATUS.UNCORRECTABLE``. A TCAM delete whose entry's shadow bits
  decode and are invalid returns ``SLOT_EMPTY`` and changes nothing. Any
  other TCAM delete returns ``DONE``. It clears the valid bit of the shadow
  bits and keeps their action column and counter generation, or writes all
  three bits zero when they are poisoned. Poisoned bits of the active bank
  alone do not change a delete. Word 2 bit 9 of a read and clear shows the
  kept generation.
* **Modify action.** Rule 4095 sets the default action of the shadow bank,
  whatever the word held, so it also clears a poisoned default action.
  ``UNCORRECTABLE`` for a TCAM rule whose bits are poisoned in either bank.
  Any other rule must be live in the shadow bank, else ``SLOT_EMPTY``. The
  new action is visible from the next commit.
* **Add boundary.** ``MALFORMED`` for value 0. ``UNCORRECTABLE`` when a
  shadow tile profile is uncorrectable or a record of the field's shadow
  list is marked known-uncorrectable. ``BOUNDARY_PRESENT``.
  ``BOUNDARY_LIST_FULL``. ``UNCORRECTABLE`` when the shadow bank of the
  field's port chunk in any tile reads uncorrectable at an entry from the
  interval of the value up to entry 127 (a half bad in both copies, section
  7.4), when a record of the list is marked before the command edits it, or
  when the list gives the edit another position than the probe. Otherwise
  ``DONE``: the interval that contains the value is split in two,
  and every rule that covered it covers both halves.
* **Remove boundary.** ``UNCORRECTABLE`` when a shadow tile profile is
  uncorrectable or a record of the field's shadow list is marked
  known-uncorrectable. ``BOUNDARY_ABSENT``. ``UNCORRECTABLE`` when the
  shadow bank of the field's port chunk in any tile reads uncorrectable at
  an entry from the interval below the boundary up to entry 127.
  ``BOUNDARY_IN_USE`` when any tile's shadow rules treat the two intervals
  beside the boundary differently. ``UNCORRECTABLE`` when a record of the
  list is marked before the command edits it, or when the list gives the
  edit another position than the probe. Otherwise ``DONE``. A refused
  add or remove leaves the list, the port-chunk tables and the reference
  counts as they were, so a restore boundary of the marked record and a
  commit bring the block back to the list that software holds. The
  position refusal of an add or remove comes before the first table write.
  Its edit takes no injection, and the refusal itself logs no error.
* **Restore boundary.** Rewrites one poisoned record of the shadow list of
  the field. Positions 0 to 126 name a boundary, and position 127 names the
  count, whose value is then given in bits 6:0 of word 1.
  ``MALFORMED`` when word 1 bits 31:23 are not zero, or for position 127
  when the value is above 127. ``BOUNDARY_PRESENT`` when the record at
  the position is not marked known-uncorrectable. ``OUT_OF_ORDER`` when the value would break the order of the list, judged
  against the neighbouring records that are not marked:

  * a boundary value ``v`` at position ``p`` must be above the boundary at
    ``p - 1``, which must not be zero, and below the boundary at ``p + 1``
    unless that is zero. ``v = 0`` is accepted only when the boundary at
    ``p + 1`` is zero, and at ``p = 0`` only the upper check applies.
  * a count ``n`` needs every boundary record without a mark, the boundary at
    ``n - 1`` nonzero (for ``n > 0``) and the boundary at ``n`` zero (for
    ``n < 127``).

  Otherwise ``DONE``: the record is written with fresh check bits, its mark
  is cleared, and no chunk table is changed. The restored value becomes live
  with the next commit. No tile profile is checked.
* **Assign profile.** The profile codes are 0 (disabled), 1 (IPv4) and 2
  (IPv6). The tile is ``rule_id / 256``. ``MALFORMED`` when the
  tile does not exist or the profile is 3. ``UNCORRECTABLE`` for a
  single-tile command when the tile's shadow profile is uncorrectable and
  the tile belongs to a gang (``NumTiles`` of 3 or more). A whole-gang
  command rewrites every profile of the gang, uncorrectable or not.
  ``GANG_NOT_ALIGNED`` when the
  profile is IPv6 without the whole-gang bit, when the whole-gang bit is set
  and the tile is not a multiple of 3 or its gang does not exist, or when a
  single-tile command names a tile of an IPv6 gang of the shadow bank.
  Otherwise ``DONE``: the named tile, or all three tiles of the gang, get
  the new profile in the shadow bank and lose every rule of the shadow
  bank. Their shadow slot records become all zero, counter generation
  included, and their slots become free.
* **Commit.** Waits until the previous commit's drain and resynchronization
  are over, then makes the shadow bank active. Always ``DONE``. The
  completion carries the new epoch and the sequence number of the first
  header classified under it.
* **Read and clear counters.** ``MALFORMED`` for a rule ID that names no
  slot, entry or the default. ``UNCORRECTABLE`` when a counter word is
  uncorrectable (the counters are cleared), or for a TCAM entry whose bits
  are poisoned in either bank. Otherwise ``DONE`` with both
  generation columns of the rule, which are then zero.

7.3 Vector budget
-----------------

Each chunk memory of a tile holds 64 vectors, and vector ID 0 always holds
the all-zero vector. A vector is the 256-bit set of slots whose rule, live
or stale, covers that chunk value. A port-chunk entry above the interval of
the highest boundary points at ID 0, also after a boundary removal. The
budget rule is judged per chunk memory of the target tile or gang: the
distinct vector IDs referenced by the active bank's chunk table and by the
shadow bank's chunk table as it will be after the command, ID 0 included,
must not exceed 64. It is decided before any referenced ID is overwritten.
A vector that only the shadow bank referenced and that the command leaves
unreferenced is free again within the same command.

An insert that fails the rule in any chunk memory returns
``NO_VECTOR_SPACE``. It leaves every table, count and record unchanged and
returns the IDs it took.

A purge of slot ``s`` (a delete of a live slot or of a stale slot) aims at
bit ``s`` cleared in every vector of every chunk memory of the target tile
or gang. If the full purge fits the budget in every chunk memory, the slot
ends free and the completion is ``DONE``.

Otherwise, in each chunk memory, the vectors that hold bit ``s`` are taken
in ascending order of the lowest chunk value whose shadow entry points at
each. Each is cleaned if the budget still holds after it, and skipped
otherwise. Cleaning a vector moves every shadow entry that points at it to
the vector equal to it with bit ``s`` cleared, an existing one if one is
equal, else a new ID. The slot is then stale and the completion is
``DONE_STALE``.

7.4 Poisoned flop records
-------------------------

A flop record found uncorrectable is restored from the other bank when it
was not written since the last resync, within the repair window of its
table, and needs no command. Otherwise it is marked known-uncorrectable and
stays so until the engine writes it. The headers that get the error result
from a marked record, and the commands that clear it, are given in the
following table, which also gives a chunk-table half that is bad in both
copies (L and E) and an uncorrectable vector. A command that writes the
shadow bank takes effect in the active bank with the next commit, whose
resync copies the record into the other bank, and a resync copies a bad
chunk-table half as bad.

.. list-table::
   :header-rows: 1
   :widths: 20 35 45

   * - Record
     - Headers with the error result
     - Commands that clear it
   * - Boundary or count, shadow bank
     - None until it is committed
     - Restore boundary with the lost value
   * - Boundary or count, active bank
     - Every IPv4 and IPv6 header of the active bank
     - Restore boundary in the shadow bank (after the resync has copied the
       mark there), then commit
   * - TCAM bank bits
     - Every IPv4 and IPv6 header of that bank
     - Delete of the entry, then commit if the active bank is poisoned
   * - TCAM content
     - Every IPv4 and IPv6 header of a bank in which the entry is valid
     - Delete and commit end the error results, and an insert into the
       entry after the resync rewrites the content
   * - Tile profile
     - Every header of that bank
     - Assign profile naming the whole gang (a single tile below three
       tiles), then commit
   * - Default action
     - Every header of that bank
     - Modify action of rule 4095, then commit
   * - Chunk-table half bad in both copies
     - Every header of the active bank whose chunk value reads the half,
       none while only the shadow half is bad
     - Assign profile naming the tile (the gang for IPv6), which rewrites
       every shadow half of its chunk tables, then commit if the active half
       is bad. An insert whose walk reads the half is refused with
       ``UNCORRECTABLE``. For a port-chunk entry, so is a boundary command
       on its field whose interval lies at or below the entry (section 7.2).
   * - Uncorrectable vector
     - Every header whose chunk entry in its bank points at the vector
     - Assign profile naming the tile (the gang for IPv6), then commit. A
       delete of a rule that covers the vector ends ``DONE_STALE`` and
       leaves the vector referenced.

A record poisoned in the active bank and not written since the last resync
is restored from the shadow bank without a command, and one in the shadow
bank likewise from the active bank. A boundary or TCAM record restored by
the repair port is logged and counted as a corrected error, with the
address of the restored bank. A profile or default word is logged as
uncorrectable when the error appears, and its scrub step, which restores
it, counts it as an uncorrectable error in ``ERR_COUNTS``.

8 Completions
=============

The head of the completion queue is shown in ``COMPLETION[0..7]`` with the
layout of the following table, and removed by a write to ``CPL_POP``.

.. list-table::
   :header-rows: 1

   * - Word
     - Contents
   * - 0
     - [4:0] status, [11:8] opcode, [27:16] rule ID, [31] valid
   * - 1
     - Header sequence number, see below
   * - 2
     - [7:0] epoch (the new epoch for a commit, the active epoch otherwise),
       [8] counter generation of the active bank, [9] counter generation of
       the shadow bank (read and clear only)
   * - 3
     - Packets of generation 0
   * - 4
     - Bytes of generation 0, bits 31:0
   * - 5
     - [15:0] bytes of generation 0, bits 47:32, [31:16] bytes of
       generation 1, bits 47:32
   * - 6
     - Packets of generation 1
   * - 7
     - Bytes of generation 1, bits 31:0

Packet counts saturate at 2^32 - 1 and byte counts at 2^48 - 1. The default
action counts every miss and every error result, in generation 0.

The header sequence number of a commit is the number of the first header
classified under the new epoch. Headers with a lower number were
classified under the old one. The sequence number of a read and clear is
the number of headers accepted before the counters were read, and the counts
it returns include exactly the hits of those headers. For other commands it
is the value of ``HDR_SEQ`` when the completion was posted.

The status codes are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Code
     - Status
   * - 0
     - ``DONE``
   * - 1
     - ``DONE_STALE``
   * - 2
     - ``SLOT_OCCUPIED``
   * - 3
     - ``SLOT_EMPTY``
   * - 4
     - ``NO_VECTOR_SPACE``
   * - 5
     - ``RANGE_NOT_ON_BOUNDARIES``
   * - 6
     - ``BOUNDARY_LIST_FULL``
   * - 7
     - ``BOUNDARY_PRESENT``
   * - 8
     - ``BOUNDARY_ABSENT``
   * - 9
     - ``BOUNDARY_IN_USE``
   * - 10
     - ``PROFILE_MISMATCH``
   * - 11
     - ``GANG_NOT_ALIGNED``
   * - 12
     - ``TCAM_ENTRY_BUSY``
   * - 13
     - ``UNCORRECTABLE``
   * - 14
     - ``MALFORMED``
   * - 15
     - ``OUT_OF_ORDER``

9 Concurrent Requests
=====================

The outcome wherever two requests meet on one address or resource is given
in the following table.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Write and read of one register handled in the same cycle
     - The read returns the value before the write
   * - Push into a full command queue
     - The queue is full at a level of 64, so 64 commands can wait behind
       the one that executes. SLVERR response, nothing is queued,
       ``CMD_OVERFLOW`` is set and the interrupt is raised.
   * - Push while ``CMD_OVERFLOW`` is set
     - SLVERR response and nothing is queued, until software clears
       ``CMD_OVERFLOW`` through ``IRQ_CLEAR``. A commit pushed after a lost
       command is therefore never executed.
   * - Pop of an empty completion queue
     - SLVERR response, no effect
   * - Read of ``COMPLETION`` and a pop in the same cycle
     - The read returns the record before the pop
   * - Commit flip in the same cycle as a header acceptance
     - The header belongs to the old epoch. The commit's completion gives
       the first header of the new epoch.
   * - Commits pushed faster than the drain
     - Each commit waits for the previous commit's drain and resync. No
       command executes meanwhile. Lookups never wait.
   * - Read and clear against hits on the same rule
     - Ordered by the completion's sequence number, as in section 8
   * - ``IRQ_CLEAR`` or a write of ``ERR_COUNTS`` handled in the cycle in
       which a new error report reaches the register
     - The report is kept. Its cause stays set, and the count restarts from
       it.
   * - Command pushed during initialization
     - Queued, and executed after initialization
   * - Reset in mid-traffic
     - Headers and results in flight are lost, every queue is emptied, and
       the block initializes again
