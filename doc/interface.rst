=====================================
Smelter-SPD interface specification
=====================================

This is the specification of everything seen at the ports and registers of ``sme_top``.
The testbench and the reference model are written from it. Where the RTL and this text
disagree, this text decides which is fixed. Items marked *not built* are specified here
but not yet present in the RTL; the README lists them.

All ports are synchronous to ``clk_i`` (400 MHz). Packed structures and their field
widths are those of ``sme_pkg`` and ``sme_cfg_pkg``, which are part of this
specification. Field tables list fields from the most significant end.

Variants
========

.. list-table::
   :header-rows: 1

   * - Variant
     - Address width
     - Expanded entries
     - Policies
     - SAs
   * - gw4
     - 32
     - 16,384 (16 banks x 256 buckets x 4) plus a 64-entry stash
     - 4,096
     - 16,384
   * - gw4 quarter size (layout only)
     - 32
     - 4,096 plus the stash
     - 1,024
     - 4,096
   * - gw46
     - 128
     - 8,192 (16 banks x 128 buckets x 4) plus a 64-entry stash
     - 4,096
     - 16,384
   * - gw46 quarter size (layout only)
     - 128
     - 2,048 plus the stash
     - 1,024
     - 4,096

In gw46 an IPv4 address is carried in the top 32 bits of the 128-bit field. Prefix lengths
count from the top of the field, so an IPv4 /24 has length 24 in both variants. An IPv4
lookup matches an IPv4 policy on the top 32 bits of each address only, because every IPv4
policy is written with ranges that span the low 96 bits (see POLICY_ADD). An SA key is matched on all
128 bits, so an IPv4 SA key carries 0 in the low 96 bits, in SA_ADD and in every SA request.

Ports
=====

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock.
   * - ``rst_ni``
     - in
     - 1
     - Active-low reset, asserted asynchronously, released synchronously inside.
   * - ``s_axi_*``
     - 
     - AXI4-Lite
     - Control slave, 12-bit byte address, 32-bit data. ``awprot`` and ``arprot`` are ignored.
   * - ``ob_req_valid_i`` / ``ob_req_ready_o`` / ``ob_req_i``
     - in/out/in
     - ``sel_req_t``
     - Outbound selector lookups.
   * - ``ob_res_valid_o`` / ``ob_res_ready_i`` / ``ob_res_o``
     - out/in/out
     - ``sel_res_t``
     - Outbound results, in request order.
   * - ``ib_req_*``, ``ib_res_*``
     - 
     - ``sel_req_t``, ``sel_res_t``
     - Inbound inner-selector checks and their results, in request order.
   * - ``sa_req_*``, ``sa_res_*``
     - 
     - ``sa_req_t``, ``sa_res_t``
     - Inbound SA lookups by (VRF, family, outer destination, SPI), with their verdicts in request order.
   * - ``commit_req_*``, ``commit_rsp_*``
     - 
     - ``commit_req_t``, ``commit_rsp_t``
     - Anti-replay commits from the crypto engine, with their responses in request order.
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, ``IRQ_STATUS & IRQ_ENABLE`` is not zero. Registered, so it follows a
       change of either register one cycle later.

Every channel uses valid/ready. A transfer happens in a cycle where both are high. Once
valid is high, the payload must stay stable and valid must stay high until the transfer.
Ready may depend on valid.

Selector request (``sel_req_t``)
--------------------------------

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``tag``
     - 16
     - Returned unchanged in the result.
   * - ``vrf``
     - 12
     - Routing instance, always matched exactly.
   * - ``family``
     - 1
     - 0 for IPv4, 1 for IPv6. Matched exactly.
   * - ``src_addr``, ``dst_addr``
     - ``AddrWidth`` each
     - Inner source and destination address.
   * - ``proto``
     - 8
     - IP protocol.
   * - ``src_port``, ``dst_port``
     - 16 each
     - Transport ports. Software puts 0 where the protocol has none.
   * - ``length``
     - 16
     - Packet length in bytes, added to the policy's byte counter.
   * - ``owner_valid``
     - 1
     - Inbound only: the packet arrived on an SA and ``owner`` holds the policy that SA belongs to.
   * - ``owner``
     - 12 + 8
     - Policy id and generation of the SA's owning policy.

The outbound channel ignores ``owner_valid`` and ``owner``.

Selector result (``sel_res_t``)
-------------------------------

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``tag``
     - 16
     - The request's tag.
   * - ``matched``
     - 1
     - A policy matched and every word the lookup read was correctable.
   * - ``policy``
     - 12 + 8
     - Id and generation of the matched policy, else 0.
   * - ``action``
     - 2
     - What the datapath must do: 0 bypass, 1 discard, 2 protect.
   * - ``reason``
     - 4
     - Why, from the table below.
   * - ``sa``
     - 14 + 8
     - SA handle (index, generation) of a protect result, else 0.
   * - ``seq``
     - 64
     - Outbound protect with reason ``MATCH``: the sequence number allocated to the packet, else 0.

.. list-table:: Result reasons
   :header-rows: 1

   * - Code
     - Name
     - Action
     - Condition
   * - 0
     - ``MATCH``
     - the policy's
     - The first matching policy of the lookup's list.
   * - 1
     - ``NO_MATCH``
     - discard
     - No policy matches.
   * - 2
     - ``ECC``
     - discard
     - The lookup read an uncorrectable word. ``matched`` and ``policy`` are 0.
   * - 3
     - ``IB_MISMATCH``
     - discard
     - Inbound with ``owner_valid``: the matched policy is not ``owner`` (id and generation) or its action is not protect.
   * - 4
     - ``IB_CLEAR``
     - discard
     - Inbound without ``owner_valid`` matched a protect policy.
   * - 5
     - ``SA_STOPPED``
     - discard
     - Outbound protect whose SA is stopped, or would need a number past its last one.
   * - 6
     - ``SA_STALE``
     - discard
     - Outbound protect whose SA handle names no outbound SA in use with that generation.
   * - 7
     - ``SA_ERROR``
     - discard
     - Outbound protect whose SA row is uncorrectable. The SA is stopped.

For ``IB_MISMATCH``, ``IB_CLEAR`` and the three SA reasons the result still carries
``matched = 1``, the matched policy and, for the SA reasons, its SA handle, so software can
tell which policy refused the packet.

Classification
==============

The ordered list of an epoch is the set of policies present in that epoch, sorted by
priority (24 bits, smaller first) and then by policy id (smaller first). A lookup with
direction d (outbound for the ob channel, inbound for the ib channel) matches policy P
when P's direction is d, its VRF and family are equal to the request's, the request's
source and destination addresses lie in P's address ranges, the protocol is equal to P's
or P's protocol is a wildcard, and both ports lie in P's port ranges (bounds included).
The result is taken from the first matching policy of the list.

Epochs
------

The block holds two lists, selected by an epoch bit E. Lookups use the committed list,
epoch E. Policy commands change the staging list, epoch not-E, which no lookup sees. A
COMMIT flips E. Every lookup uses the list of the epoch that was current in the cycle in
which it was accepted, and keeps it to its result, so a classification always equals a
first-match scan of either the old or the new list, never a mix. The COMMIT completion is
written into the completion queue after the flip, so every lookup accepted after software
can see the completion uses the new list.

Each result's action, SA handle and generation are those of the matched policy in the
lookup's epoch.

Latency and throughput
----------------------

A lookup accepted in cycle c (valid and ready both high) has its result valid in cycle
c + 24, provided that every earlier result of its channel has left by cycle c + 23.
Results leave each channel in request order. Each result channel has a 32-entry queue, and
a request is accepted only while its queue has room for it, so results are never dropped
and a stalled result channel stops its own requests only.

The classifier runs on a four-cycle wheel. It accepts a lookup in three cycles of every
four (whichever channel the round robin picks among those valid with room) and uses the
fourth for table maintenance, so it accepts at least 3 of every 4 cycles under continuous
commits and maintenance. When both channels are valid and have room they alternate.

Counters
--------

Every result with ``matched = 1`` adds one to its policy's 64-bit packet counter and
``length`` to its 64-bit byte counter, in both epochs' use of the policy id. Counters wrap
at 2^64. POLICY_ADD clears the counters of its id. COUNTER_READ returns them, and with the
clear flag zeroes them in the same step, so no count is lost or counted twice.

SA lookups and commits
======================

SA request (``sa_req_t``) and result (``sa_res_t``)
---------------------------------------------------

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``tag``
     - 16
     - Returned unchanged in the result.
   * - ``vrf``, ``family``, ``dst_addr``, ``spi``
     - 12, 1, ``AddrWidth``, 32
     - The inbound SA key: routing instance, outer family, outer destination and SPI.
   * - ``seq_low``
     - 32
     - The low half of the packet's ESP sequence number.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``tag``
     - 16
     - The request's tag.
   * - ``verdict``
     - 3
     - From the table below.
   * - ``sa``
     - 14 + 8
     - Handle of the SA found, else 0.
   * - ``seq``
     - 64
     - The full sequence number inferred for ``PASS`` and ``REPLAY``, else 0.
   * - ``owner``
     - 12 + 8
     - The SA's owning policy (id and generation) when an SA was found, else 0.

.. list-table:: Verdicts
   :header-rows: 1

   * - Code
     - Name
     - Condition
   * - 0
     - ``PASS``
     - The number is new to the window, as in SA state below.
   * - 1
     - ``REPLAY``
     - The number's window bit is set.
   * - 2
     - ``TOO_OLD``
     - The number is below the window, or its inferred high half is out of range.
   * - 3
     - ``NO_SA``
     - No inbound SA in use has this key.
   * - 4
     - ``STOPPED``
     - The SA is stopped.
   * - 5
     - ``ERROR``
     - The lookup read an uncorrectable word of the SA hash or of the SA's state.

A request accepted in cycle c has its result valid in cycle c + 24, provided that every
earlier result has left by cycle c + 23. The channel has a 32-entry result queue and
accepts one request in every cycle that starts with fewer than 32 accepted checks whose
results have not yet been taken. A check reads the SA's state and changes nothing.

Commit request (``commit_req_t``) and response (``commit_rsp_t``)
-----------------------------------------------------------------

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``tag``
     - 16
     - Returned unchanged in the response.
   * - ``sa``
     - 14 + 8
     - The SA handle that the check returned.
   * - ``seq``
     - 64
     - The full sequence number that the check returned and the ICV covered.
   * - ``icv_ok``
     - 1
     - The ICV verified.
   * - ``length``
     - 16
     - Packet length in bytes, for the SA's byte count.

The response holds ``tag`` and ``status``, a code from the table below.

.. list-table:: Commit status
   :header-rows: 1

   * - Code
     - Name
     - Condition
   * - 0
     - ``OK``
     - The number was recorded in the window.
   * - 1
     - ``DUPLICATE``
     - The number's window bit was already set.
   * - 2
     - ``TOO_OLD``
     - The number is below the window.
   * - 3
     - ``STOPPED``
     - The SA is stopped.
   * - 4
     - ``STALE``
     - The handle names no inbound SA in use with that generation, or no ENGINE_SYNC has
       been issued since the reset.
   * - 5
     - ``ICV_FAIL``
     - ``icv_ok`` was low. Nothing changes.
   * - 6
     - ``ERROR``
     - The SA's state word is uncorrectable. The SA is stopped.

Commits are taken into a 16-entry queue and applied in channel order by the SA update
pipeline, which also serves outbound allocations, SA commands and the SA scrubber on a
fixed 16-cycle schedule. Commits get at least 2 of every 16 cycles and every cycle that
no allocation, command or limit event (see Lifetime events) uses, so they are applied at
200 M a second or more while both selector channels run at full rate. Responses leave in request order through a 32-entry
queue, and a commit is taken only while that queue has room for its response.

SA hash
-------

The SA hash maps the key of an inbound SA (VRF, family, outer destination, SPI) to its
index. It is a cuckoo table of 2 ways, each of ``SadRows`` buckets of 5 slots, and every
slot holds one key with its index under its own SECDED code. A key can live in exactly one
bucket of each way, and an SA lookup reads both of its buckets in the same cycle.

.. list-table::
   :header-rows: 1

   * - Variant
     - Buckets per way
     - Slots
     - Slots used with every SA inbound
   * - gw4
     - 2,048
     - 2 x 2,048 x 5 = 20,480
     - 80%
   * - gw4 quarter size
     - 512
     - 2 x 512 x 5 = 5,120
     - 80%
   * - gw46
     - 2,048
     - 2 x 2,048 x 5 = 20,480
     - 80%
   * - gw46 quarter size
     - 512
     - 2 x 512 x 5 = 5,120
     - 80%

The bucket of key k in way w is computed as under Bucket hash, with m the packed
``sa_key_t`` (VRF at the top, SPI in bits 31:0) zero-extended to W = 80 bits (176 in
gw46), B = log2 of the buckets per way, and the seed of the way. The seeds are fixed and
cannot be changed by software: ``6a09e667f3bcc908`` for way 0 and ``bb67ae8584caa73b`` for
way 1. For example, the key with VRF 5, IPv4, destination 10.0.0.1 and SPI 0x1000 (packed
``000a0a00000100001000``) lands in bucket 711 of way 0 and bucket 0d7 of way 1 in gw4, and
in buckets 1a3 and 123 in the quarter-size build (hexadecimal). In gw46 the same key, with
the address in the top 32 bits, lands in buckets 52b and 320, and in 1fd and 09d in its
quarter-size build.

SA_ADD of an inbound SA places the key in a free slot of either bucket. When both are full,
it searches for a path of moves that ends in a free slot, where each move shifts a key to
its bucket in the other way. A path has at most 64 moves and never uses a slot twice. It is
found before anything is written and then executed from its free end backwards, each key
written into its new slot before its old slot is overwritten, so SA lookups never miss a
key while it moves. The SA hash refuses the key, and SA_ADD completes with
``TABLE_FULL``, only when both buckets are full and no such path is found. An add whose
buckets hold a free slot and no uncorrectable word is therefore never refused. The key
moved at each step is chosen pseudo-randomly, so whether an add at high load is refused
cannot be predicted. In the unit test (``make test-sad``, tests ``sad_fill`` and
``sad_full``) no add was refused up to 80% of the slots, and the first refusal came at
about 95% of the slots.

A slot that holds an uncorrectable word counts as occupied. It is never moved and never
given a new code, so it stays detected until the sweep after a reset clears it. An SA
lookup of any key whose two buckets hold such a slot gets the verdict ``ERROR``, whether or
not the key is held elsewhere, and an add whose two buckets hold one is refused, because
that slot could hold the same key.

Registers
=========

Registers are 32 bits wide at word-aligned byte addresses. Writes with a partial strobe
write only the enabled bytes. Reads of unmapped addresses return 0 with OKAY, writes to
unmapped or read-only addresses are ignored with OKAY. The only SLVERR is a push into a
full command queue. Reserved bits and write-only registers read as 0.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x5350_0100 (gw4), 0x5350_0101 (gw46)
     - Block identifier, version 1 in bits 15:8, variant in bits 7:0.
   * - 0x004
     - ``CONFIG``
     - RO
     - build
     - Bits 3:0 log2 of bank rows, 7:4 log2 of policies, 11:8 log2 of SAs, bit 16 dual stack.
   * - 0x008
     - ``STATUS``
     - RO, bit 2 W1C
     - 0
     - Bit 0 ``INIT_DONE``, bit 1 ``BUSY`` (a command is executing), bit 2 ``CMD_OVERFLOW`` (sticky), bit 3 ``EPOCH``, bit 4 ``BATCH_FAILED``.
   * - 0x010
     - ``IRQ_STATUS``
     - RO, bits 1 and 2 W1C
     - 0
     - Bit 0 ``EVQ_NONEMPTY`` (level), bit 1 ``CMD_OVERFLOW`` (sticky), bit 2 ``EVENT_DROPPED`` (sticky).
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - One enable per ``IRQ_STATUS`` bit.
   * - 0x018
     - ``CMDQ_LEVEL``
     - RO
     - 0
     - Bits 6:0 entries in the command queue, not counting the executing command.
   * - 0x01C
     - ``EVQ_LEVEL``
     - RO
     - 0
     - Bits 6:0 entries in the completion and event queue.
   * - 0x020
     - ``EVENT_DROPS``
     - RO, write clears
     - 0
     - Datapath events dropped for want of room (see Completion and event queue), saturating at 2^32-1.
   * - 0x024
     - ``SCRATCH``
     - RW
     - 0
     - No effect.
   * - 0x040 to 0x09C
     - ``CMD_ARG0`` to ``CMD_ARG23``
     - RW
     - 0
     - Staging words of the next command.
   * - 0x0A0
     - ``CMD_PUSH``
     - WO
     - 
     - Bits 7:0 opcode, bits 31:16 software tag. Pushes the opcode, tag and all 24 argument words into the command queue as one entry.
   * - 0x0C0 to 0x0D4
     - ``EVQ_HEAD0`` to ``EVQ_HEAD5``
     - RO
     - 0
     - The oldest entry of the completion and event queue, or all zero when it is empty.
   * - 0x0E0
     - ``EVQ_POP``
     - WO
     - 
     - Any write removes the oldest entry. A write to an empty queue does nothing.

The staging words keep their values after a push, so a command that differs in one field
from the previous one needs only that word rewritten. The push is refused with SLVERR when
the command queue holds 64 entries; the entry is lost, ``CMD_OVERFLOW`` is set, and the
bus never stalls. A read of ``CMDQ_LEVEL`` after a push's response already counts it.

Completion and event queue
--------------------------

The queue holds 64 entries. Every command posts exactly one completion, in command order.
Datapath events are posted between completions in the order in which the queue takes them,
and a completion and an event taken in the same cycle are posted with the completion first.
Datapath events may fill at most 63 entries. A completion is taken in the cycle it is
offered unless the queue holds 64 entries, and the command sequencer does not start the next
command until its completion is taken, so a completion always finds the entry that events
cannot take and never waits while software keeps popping. A command executes, with ``BUSY``
set and not counted in ``CMDQ_LEVEL``, until its completion is taken.

Entries reach the queue through a stage of two entries, which passes one entry on in every
cycle. A completion that finds the stage empty goes straight into the queue. An entry counts
in ``EVQ_LEVEL`` at most three cycles after the cycle in which it is taken. In one cycle the
stage can take a completion and an event, one entry more than it passes on, and it stays
full while an event arrives in every cycle. A completion that meets a full stage takes its
last slot, and the event of that cycle is dropped.

An event is dropped, counted in ``EVENT_DROPS``, and sets ``EVENT_DROPPED`` when it finds no
room, which is the case in either of these cycles:

* the entries held, counting a completion taken in the same cycle and the entries in the
  stage, already number 63 or more;
* a completion is taken in the same cycle while two entries wait in the stage.

For example, with an event offered in every cycle from cycle t, a completion taken in cycle
t+5 fills the stage, and an event offered with the next completion of that run of events is
dropped. Had one cycle between the two completions offered no event, both events would have
been taken.

.. list-table:: Entry words
   :header-rows: 1

   * - Word
     - Bits
     - Completion
     - Event
   * - ``EVQ_HEAD0``
     - 31
     - 1 (valid)
     - 1 (valid)
   * - 
     - 30
     - 0
     - 1
   * - 
     - 23:16
     - completion code
     - 0
   * - 
     - 7:0
     - opcode
     - event type
   * - ``EVQ_HEAD1``
     - 15:0
     - software tag
     - 0
   * - ``EVQ_HEAD2`` to ``EVQ_HEAD5``
     - 31:0
     - result data 0 to 3
     - event data 0 to 3

Uncorrectable queue entries
---------------------------

Both queues keep their entries in RAM under SECDED. A single-bit error in an entry is
corrected and changes nothing that software sees. These queues are not scrubbed, and an
uncorrectable entry is neither logged nor counted anywhere. It is handled where it leaves
its queue.

A command whose queue entry is uncorrectable is not executed. It completes with
``ECC_ERROR`` and result data 0 to 3 zero, in its place in command order. Its opcode and tag
fields are those read from the entry and can be wrong, so software matches the completion
to its command by order. Because the command may have been a staging one, the batch is
marked as failed (see COMMIT and ABORT) and ``STATUS.BATCH_FAILED`` is set. Software pushes
ABORT, which clears the mark, and then the lost command and the rest of its batch again.

A completion queue entry that is uncorrectable when it reaches the head reads as an event
in place of the stored entry: ``EVQ_HEAD0`` is 0xC000_0001 (valid, event,
``ECC_UNCORRECTABLE``), ``EVQ_HEAD1`` is 0, data 0 is 10 and data 1 to 3 are 0. EVQ_POP
removes it like any entry. The stored entry, a completion or an event, is lost. Software
detects a lost completion by counting completions against the commands it pushed, because
every later completion still arrives in command order. The outcome of the lost command is
then read back with POLICY_READ, COUNTER_READ (without the clear flag) or SA_READ. A lost
limit event is not raised again, because its SA recorded it as reported when it was queued,
so software that sees table 10 reads the counts of its SAs with SA_READ. A lost
``ECC_UNCORRECTABLE`` event still has its log entry.

Error log
---------

The error log records where uncorrectable words were found, once per address. Every
reader of a table word reports an uncorrectable one: lookups and checks, table maintenance,
allocations, commits, counter increments, SA commands and the scrubbers on their walk over
the tables. A lookup that reads several uncorrectable words reports only the first of them, bank
words before stash words and lower banks and slots first. The scrubber reports every one.

The action, counter, descriptor and presence tables (sme_act), the SA hash (sme_sad) and the
SA state, check replica and limits tables (sme_seq) send their reports to the log through a
report queue in each of these three units. Each unit has three report sources, and each
source has a queue of 4 reports. In sme_act the descriptor and presence tables share a
source, and a presence report that meets a descriptor report in the same cycle goes on one
cycle later. A unit passes one report a cycle to the log and takes its
waiting sources in turn. A burst in which no source of a unit makes more than 4 reports,
starting with that unit's queues empty, therefore loses no report, however close together
the reports come. A source that reports while the unit's other sources are quiet loses
nothing either, since its queue is drained as fast as it fills. A report that finds its source's queue full is
dropped and counted in ``ECC_REPORT_DROPS``. Its word is poisoned, so its next read or scrub
visit reports it again and the address still reaches the log, but the repeat count is low by
the number dropped. The classifier's lookups and bank scrubber (tables 0 and 1) report
straight to the log and never drop a report.

The log has 16 entries, which fill in the order in which addresses first occur. A report of
an address that is already logged adds one to that entry's repeat count, which stops at
65,535. A report of a new address takes the next free entry and posts one
``ECC_UNCORRECTABLE`` event, with the table in data 0 and the address in data 1. Because a
poisoned word is found again by every lookup that reads it and on every scrub pass, its
count keeps rising until SLOT_CLEAR frees the slot, while it posts a single event. The log
offers one event at a time, and it is queued, or dropped for a full queue and counted in
``EVENT_DROPS`` like any datapath event, within one cycle of being offered (see Lifetime
events). A dropped event's log entry stays. When all 16 entries are in use, a new address is
neither logged nor posted, and ``ECC_LOG_FULL`` counts it.

Software reads the entries and then writes ``ECC_LOG_CLEAR``, which empties the log and
zeroes ``ECC_LOG_FULL`` and ``ECC_REPORT_DROPS``. An address found again after the clear
gets a new entry and a new event. Reports that arrive in the same cycle as the clear go into
the emptied log, and drops in that cycle are counted after the zeroing.

An entry made in the last few cycles before the clear may still owe its event. That event is
still posted after the clear, with the table and address of the entry, or dropped and
counted. The events of emptied entries go ahead of those of new entries, one at a time as
above. Until such an event is posted, its entry is not used again. New addresses take the
entries below it, and a new address that would need it is treated as one that finds the log
full. For example, if entries 14 and 15 still owe their events at the clear, the first 14 new
addresses are logged at once, and a fifteenth that arrives before the event of entry 14 has
been posted is counted in ``ECC_LOG_FULL``. With 16 events owed at the clear, all of them
are posted within 32 cycles.

.. list-table:: Error log registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x100
     - ``ECC_LOG_LEVEL``
     - RO
     - 0
     - Bits 4:0 entries in use, 0 to 16.
   * - 0x104
     - ``ECC_LOG_FULL``
     - RO
     - 0
     - New addresses that found the log full, or found the next entry still owing the event of an address logged before ``ECC_LOG_CLEAR``, saturating at 2^32-1.
   * - 0x108
     - ``ECC_LOG_CLEAR``
     - WO
     - 
     - Any write empties the log and zeroes ``ECC_LOG_FULL`` and ``ECC_REPORT_DROPS``.
   * - 0x10C
     - ``ECC_REPORT_DROPS``
     - RO
     - 0
     - Reports of tables 2 to 8 and 11 dropped because their source's report queue was full,
       saturating at 2^32-1.
   * - 0x180 + 8n
     - ``ECC_LOG_INFO0`` to ``ECC_LOG_INFO15``
     - RO
     - 0
     - Entry n: bit 31 in use, bits 19:16 table (as in ``ECC_UNCORRECTABLE``), bits 15:0 repeat count. All zero when the entry is not in use.
   * - 0x184 + 8n
     - ``ECC_LOG_ADDR0`` to ``ECC_LOG_ADDR15``
     - RO
     - 0
     - Entry n: the address.

The address of a classifier word uses the fields that SLOT_CLEAR takes, and its other bits
are 0. For example, 0x000B_2C03 is slot 3 of row 0x2C in bank 11.

.. list-table:: Error addresses
   :header-rows: 1

   * - Table
     - Address
   * - 0 (bucket bank)
     - Bits 19:16 bank, bits 15:8 row, bits 1:0 slot in the bucket.
   * - 1 (stash)
     - Bits 5:0 slot.
   * - 2 (action)
     - Bits 11:0 policy id, other bits 0. One word holds both epochs' copies of the policy.
   * - 3 (policy counter)
     - Bits 11:0 policy id, other bits 0. One word holds the packet and byte counters.
   * - 4 (policy descriptor)
     - Bits 11:0 policy id, other bits 0.
   * - 5 (SA hash)
     - Bit 20 way, bit 16 copy, bits 14:4 bucket (12:4 in the quarter-size build), bits 2:0
       slot, other bits 0. For example, 0x0011_7113 is slot 3 of bucket 0x711 in copy 1 of
       way 1. Each slot of each copy is logged on its own.
   * - 6 (SA state)
     - Bits 13:0 SA index, other bits 0.
   * - 7 (SA check replica)
     - Bits 13:0 SA index, other bits 0.
   * - 8 (SA limits)
     - Bits 13:0 SA index, other bits 0.
   * - 9 and 10
     - The command and completion queues do not report to the log. Their uncorrectable
       entries are shown as under Uncorrectable queue entries.
   * - 11 (policy presence)
     - Bits 11:0 policy id, other bits 0. One word holds whether the policy is present in
       each epoch, which a repair of an uncorrectable action row reads (see Repairing an
       uncorrectable action row).

Commands
========

Software writes the argument words, then the opcode and a tag to ``CMD_PUSH``. Commands
execute one at a time in queue order, only after the initialization sweep, and each posts
one completion. Fields not listed for a command are ignored. Checks are made in the order
the tables give, and the first failing one sets the code. A command that fails leaves
every table and the epoch as they were before it.

.. list-table:: Opcodes
   :header-rows: 1

   * - Opcode
     - Name
     - Summary
   * - 0x00
     - ``NOP``
     - Completes with OK. Useful to fence the queue.
   * - 0x01
     - ``POLICY_ADD``
     - Stage a new policy.
   * - 0x02
     - ``POLICY_DELETE``
     - Stage the removal of a policy.
   * - 0x03
     - ``POLICY_MODIFY``
     - Stage a new action, SA handle or priority.
   * - 0x04
     - ``COMMIT``
     - Make the staged list the committed one.
   * - 0x05
     - ``ABORT``
     - Drop every staged change.
   * - 0x06
     - ``TUPLE_SET``
     - Program one tuple's prefix lengths and seeds.
   * - 0x07
     - ``POLICY_READ``
     - Read a policy's action copies.
   * - 0x08
     - ``COUNTER_READ``
     - Read, and optionally clear, a policy's counters.
   * - 0x09
     - ``SLOT_CLEAR``
     - Free a poisoned table slot.
   * - 0x10
     - ``SA_ADD``
     - Add an SA.
   * - 0x11
     - ``SA_DELETE``
     - Delete an SA.
   * - 0x12
     - ``SA_READ``
     - Read an SA's state and counts.
   * - 0x13
     - ``ENGINE_SYNC``
     - Confirm that the crypto engine holds no commit from before the last reset.
   * - 0x14
     - ``SA_MODIFY``
     - Replace an SA's limits.

Any other opcode completes with ``BAD_OPCODE``.

.. list-table:: Completion codes
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0x00
     - ``OK``
     - Done.
   * - 0x01
     - ``BAD_OPCODE``
     - Unknown opcode.
   * - 0x02
     - ``BAD_FIELD``
     - A field is out of range.
   * - 0x03
     - ``BAD_ID``
     - Policy id not below the number of policies, or SA index not below the number of SAs.
   * - 0x04
     - ``ID_IN_USE``
     - The id is present in either epoch, or its action row was repaired in the staged batch.
   * - 0x05
     - ``NO_POLICY``
     - The id is not present in the staging epoch.
   * - 0x06
     - ``TOO_MANY_ENTRIES``
     - The policy expands to more than 256 entries.
   * - 0x07
     - ``TABLE_FULL``
     - An entry found no place. The policy was rolled back.
   * - 0x08
     - ``BATCH_FAILED``
     - COMMIT refused because a staging command of this batch failed.
   * - 0x09
     - ``TABLES_NOT_EMPTY``
     - TUPLE_SET refused while a policy is present in either epoch.
   * - 0x0A
     - ``ECC_ERROR``
     - The command's own table word is uncorrectable.
   * - 0x0B
     - ``NOT_BUILT``
     - The unit that executes this command is not in this build.
   * - 0x0C
     - ``STALE_HANDLE``
     - The SA handle names no SA in use with that generation.
   * - 0x0D
     - ``NOT_POISONED``
     - SLOT_CLEAR of a slot that holds a correctable word.
   * - 0x0E
     - ``ENGINE_NOT_SYNCED``
     - SA_ADD before ENGINE_SYNC after a reset.
   * - 0x0F
     - ``KEY_IN_USE``
     - SA_ADD of an inbound key that another SA in use holds.
   * - 0x10
     - ``WRONG_DIRECTION``
     - An outbound protect policy names an inbound SA.

POLICY_ADD
----------

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - ARG0
     - 11:0
     - policy id
   * - ARG0
     - 17:16
     - action (0 bypass, 1 discard, 2 protect)
   * - ARG0
     - 20
     - direction (0 outbound, 1 inbound)
   * - ARG0
     - 21
     - family (0 IPv4, 1 IPv6)
   * - ARG0
     - 24
     - protocol wildcard (1 matches any protocol)
   * - ARG1
     - 23:0
     - priority (smaller first)
   * - ARG2
     - 11:0
     - VRF
   * - ARG2
     - 23:16
     - protocol
   * - ARG3
     - 21:0
     - SA handle, index in 21:8 and generation in 7:0
   * - ARG4
     - 15:0, 31:16
     - source port low, high
   * - ARG5
     - 15:0, 31:16
     - destination port low, high
   * - ARG6 to ARG9
     - 
     - source address low, most significant word first
   * - ARG10 to ARG13
     - 
     - source address high
   * - ARG14 to ARG17
     - 
     - destination address low
   * - ARG18 to ARG21
     - 
     - destination address high

An IPv4 address uses only the first word of its field (ARG6, ARG10, ARG14, ARG18) in gw4.
In gw46 software writes an IPv4 bound in the first word and fills the other three with
0x0000_0000 in a low bound and 0xFFFF_FFFF in a high bound, so an IPv4 range has the same
prefix cover and lengths as in gw4. The block takes the four words as given.

The prefix cover of a range is the fewest aligned prefixes whose union is the range, listed
from its low end. A 32-bit range needs at most 62 prefixes, a 128-bit range at most 254 and
a port range at most 30. For example, 0.0.0.1 to 255.255.255.254 needs the 62, and so does
an IPv6 range from ``::1`` to ``ffff:...:fffe`` its 254. Under the cap of 256 entries, a
policy with a 254-prefix range has a single prefix in each of its other three ranges.

Checks, in order: id below the number of policies (``BAD_ID``); action at most 2, family
IPv4 in gw4, every low bound not above its high bound (``BAD_FIELD``); the id present in
neither epoch and its action row not repaired in the staged batch (``ID_IN_USE``); at most
256 entries in the cross product of the four ranges' prefix covers (``TOO_MANY_ENTRIES``,
data 0 holds the count, saturated at 257); a place for every entry (``TABLE_FULL``). The new policy is present in the staging epoch only. Its
generation is the id's current generation, returned in data 0 bits 7:0 with OK, together
with the number of entries in data 1 and how many of them went to the stash in data 2.

The SA handle of an outbound protect policy must name an SA in use with that generation
(``STALE_HANDLE``), and that SA must be outbound (``WRONG_DIRECTION``). These two checks
come directly after ``ID_IN_USE``, before ``TOO_MANY_ENTRIES``. The SA handle of any other
policy is stored as given and not used.

POLICY_DELETE and POLICY_MODIFY
-------------------------------

ARG0 bits 11:0 hold the id. POLICY_MODIFY also takes ARG0 bits 17:16 (action), bit 28
(change the action), bit 29 (change the SA handle), bit 30 (change the priority), ARG1
(priority) and ARG3 (SA handle).

Checks, in order: ``BAD_ID``; for MODIFY an action above 2 or no change bit set
(``BAD_FIELD``); the id present in the staging epoch (``NO_POLICY``); for a MODIFY that
leaves an outbound policy with action protect and sets either its action or its SA handle,
the SA handle checks of POLICY_ADD; no uncorrectable
slot where one of the policy's entries could be (``ECC_ERROR``). An entry that is not
found anywhere is skipped, because it can only be one that SLOT_CLEAR removed after it
became uncorrectable. No command ever loses or duplicates another policy's entry. A delete removes the
policy from the staging epoch. When its commit has retired, the id is free and its
generation has been incremented, so a later add of the same id gets a new generation. A
delete of a policy that was added in the same batch, and so was never committed, frees the
id without a new generation, because no lookup can have returned it. A
modify changes only the staging epoch's copy, and a priority change takes effect in every
entry of the policy, in place, without needing free table space.

Repairing an uncorrectable action row
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A policy's action row holds both epochs' copies of its action, SA handle and generation in
one word. When that word is uncorrectable, every lookup that matches the policy returns
discard with reason ``ECC`` and reports the row, and POLICY_READ completes with
``ECC_ERROR``. Software repairs the row with POLICY_MODIFY or POLICY_DELETE. Both then write
the row whole, without reading it, and the write clears the poison:

* The staging copy gets what the command gives. For POLICY_MODIFY it is present, with the
  action of ARG0 bits 17:16 and the SA handle of ARG3, so both bit 28 and bit 29 must be
  set. Without them the command completes with ``ECC_ERROR`` and changes nothing. For
  POLICY_DELETE it is absent.
* The committed copy is written absent. A lookup of the committed epoch that matches the
  policy still returns discard with reason ``ECC``, because a match whose copy is absent
  fails closed, but it no longer reports, since the word is correct.
* Both copies get the generation in ARG2 bits 7:0, which software sets to the generation
  that POLICY_ADD returned for the policy, because the row's own cannot be read.

The presence check (``NO_POLICY``) is skipped. Whether the id holds a policy in each epoch
is kept apart from the row, in the id's presence word (table 11 of the error log), which
every write of the row updates and which has its own SECDED code. A repair takes presence
from there, whatever the row and the tables hold, so a present policy whose every entry
SLOT_CLEAR removed is still present to its repair. When the presence word is uncorrectable
too, the repair completes with ``ECC_ERROR`` and changes nothing. The other checks and the
entry work are as above, and a priority change (bit 30) is made as usual. Both commands look
for the policy's entries in the tables, POLICY_MODIFY without bit 30 as well, so a repair
completes with ``ECC_ERROR`` where an uncorrectable slot could hold one of them, but the
entries found do not decide presence. Until the COMMIT,
POLICY_ADD of a repaired id completes with ``ID_IN_USE``. At the COMMIT, the retire copies
the staging copy over the committed one, so lookups accepted after the COMMIT completion see
the new action, or no match after a delete. After a delete's COMMIT the id is free, with the
generation of ARG2 plus one, in a batch of any size, and POLICY_ADD of the same id then works
as on any free id.

A repair changes the count of present policies that TUPLE_SET checks as the same command
would on a readable row, by the presence word:

* A repaired POLICY_DELETE of a policy present in the committed epoch leaves the count as it
  is, and the policy stops counting at the COMMIT of the delete. One present only in the
  staging epoch, added in the same batch, stops counting at once, as after any delete of a
  policy added in its own batch.
* A repaired POLICY_MODIFY of a present policy leaves the count as it is, so the policy
  counts once.
* POLICY_DELETE also repairs the uncorrectable row of a free id. It completes with OK, does
  not change the count, and its COMMIT leaves the id free with the generation of ARG2 plus
  one. With one other policy present, TUPLE_SET then completes with ``TABLES_NOT_EMPTY``,
  and after that policy's delete and COMMIT it completes with OK.
* POLICY_MODIFY of a free id makes the id present without entries, and it counts from then
  on.

For example, policy 9 is present with generation 2, each of its entries turned
uncorrectable and software removed each with SLOT_CLEAR, and then its action row turns
uncorrectable. POLICY_DELETE of 9 with ARG2 = 2 completes with OK and COMMIT completes. With
no other policy present, TUPLE_SET then completes with OK, and POLICY_ADD of 9 returns
generation 3. Had software pushed POLICY_MODIFY of 9 with bits 28 and 29 set in place of the
delete, followed by COMMIT, lookups that would have matched policy 9 find no entry of it, and
TUPLE_SET completes with ``TABLES_NOT_EMPTY`` until POLICY_DELETE of 9 and its COMMIT.

An ABORT cannot bring back a committed copy that a repair wrote absent. After an ABORT of a
batch that holds a POLICY_MODIFY or POLICY_DELETE repair, both copies of the row are absent
with the generation of ARG2, and the row is correct, so it is not poisoned. A policy that
the committed epoch held before the repair keeps its entries in the tables and still counts
as present. A lookup that matches it returns discard with reason ``ECC`` and makes no new log
report. The id stays repairable:

* POLICY_DELETE is taken as a repair and completes with OK, not ``NO_POLICY``. Its COMMIT
  removes the policy's entries and frees the id with the generation of ARG2 plus one.
* POLICY_MODIFY with bits 28 and 29 set is taken as a repair, and its COMMIT makes lookups
  return the new action. Without both bits it completes with ``ECC_ERROR``.
* POLICY_ADD completes with ``ID_IN_USE``, as for a present policy.

An id that the committed epoch did not hold is free after the ABORT, with the generation of
ARG2.

For example, policy 7 was added with generation 3 and its action row turns uncorrectable.
Lookups that match it return ``ECC`` and the log holds table 2, address 7. Software pushes
POLICY_MODIFY with ARG0 = 0x3002_0007 (protect, change action and SA handle), ARG2 = 3 and
ARG3 the SA handle, then COMMIT. Lookups accepted after the COMMIT completion return
``MATCH``, protect and policy (7, 3).

Had software pushed ABORT in place of that COMMIT, lookups of policy 7 would go on
returning ``ECC`` while the repeat count of the log entry stayed put, and POLICY_DELETE of 7
with ARG2 = 3 followed by COMMIT would free the id, so that the next POLICY_ADD of 7
returns generation 4.

COMMIT and ABORT
----------------

A staging command (POLICY_ADD, POLICY_DELETE, POLICY_MODIFY) that fails for any reason
marks the batch as failed. COMMIT of a failed batch completes with ``BATCH_FAILED`` and
leaves the epoch and the staged changes alone, because committing the rest could drop a
deleted policy's replacement. ABORT drops every staged change, making the staging list
equal to the committed one, and clears the mark. A committed copy that a repair wrote
absent stays absent (see Repairing an uncorrectable action row). A successful COMMIT flips
the epoch, completes with OK and the new epoch in data 0 bit 0, and then retires the old
list. A COMMIT with nothing staged completes with OK without flipping. A batch is staged
once a staging command has completed with OK since the last flip or ABORT, even when later
commands undo it, so an add and the delete of the same id make a COMMIT flip. No command of
any kind starts until the previous COMMIT's retire or the previous ABORT has finished, and
``STATUS.BUSY`` stays set until then. A retire ends within 178,000 cycles (gw4) or 175,000
cycles (gw46) after the COMMIT completion, and an ABORT completes within the same bound after
it leaves the command queue. When the staging commands that completed with OK in the batch
name at most 64 distinct policy ids, the bounds are 8,000 cycles (gw4) and 5,500 cycles
(gw46).

TUPLE_SET
---------

ARG0 bits 2:0 select the tuple. ARG1 holds its prefix lengths: bits 7:0 source, 15:8
destination, 20:16 source port, 28:24 destination port, bit 31 protocol exact. ARG2 and
ARG3 hold seed 0 (ARG2 low), ARG4 and ARG5 seed 1. Checks, in order: every length at most
its field's width (``BAD_FIELD``); no policy present in either epoch (``TABLES_NOT_EMPTY``),
because stored entries were placed by the old hash. A policy whose row an aborted repair
left with both copies absent is still present. After reset the
tuples have the prefix lengths below and the seeds given under Bucket hash. The lengths are
the same in gw46, where they count from the top of the 128-bit field.

.. list-table:: Tuples after reset
   :header-rows: 1

   * - Tuple
     - Source
     - Destination
     - Protocol
     - Source port
     - Destination port
   * - 0
     - 32
     - 32
     - exact
     - 16
     - 16
   * - 1
     - 32
     - 32
     - exact
     - 0
     - 0
   * - 2
     - 24
     - 24
     - any
     - 0
     - 0
   * - 3
     - 16
     - 16
     - any
     - 0
     - 0
   * - 4
     - 0
     - 0
     - exact
     - 0
     - 16
   * - 5
     - 0
     - 0
     - any
     - 0
     - 12
   * - 6
     - 0
     - 0
     - any
     - 0
     - 6
   * - 7
     - 0
     - 0
     - any
     - 0
     - 0

Bucket hash
~~~~~~~~~~~

Tuple t owns banks 2t and 2t+1. A key is masked by the tuple and hashed twice, with the
tuple's seed 0 for the row of bank 2t and with seed 1 for the row of bank 2t+1. Each row
is one bucket of four slots. An entry placed in tuple t sits in one of these two buckets,
and a lookup reads both buckets of every tuple. Keys that are equal after the mask always
share both buckets, so we call them a masked-key group.

The mask keeps the direction, VRF and family, the top ``src_len`` bits of the source
address, the top ``dst_len`` bits of the destination address, the top ``src_port_len`` and
``dst_port_len`` bits of the two ports, and the protocol when the tuple's protocol is exact.
Every other bit is cleared. The masked key is taken as the packed ``key_t`` (direction at
the top, destination port in bits 15:0) and zero-extended to the state width W, which is
the key width rounded up to a multiple of 4 (W = 120 in gw4 and 312 in gw46). Bit 0 is the
least significant bit throughout.

.. list-table:: Steps of the hash
   :header-rows: 1

   * - Step
     - Definition
   * - S(x)
     - Every nibble x[4n+3:4n] is replaced through the PRESENT S-box, which maps 0 to F
       onto C, 5, 6, B, 9, 0, A, D, 3, E, F, 8, 4, 7, 1, 2.
   * - D(x)
     - x XOR R(x, 11) XOR R(x, 22) XOR R(x, 47) XOR R(x, 55), where bit i of R(x, k) is
       bit (i + k) mod W of x.
   * - K\ :sub:`r`
     - The round key for round r is W bits long. Its bit i is seed bit (i + 23r) mod 64.
   * - F(x)
     - Row bit j is the XOR of every state bit i with i mod B = j, where B is log2 of
       the bank rows (8 in gw4, 6 in its quarter-size layout build, 7 in gw46 and 5 in its
       quarter-size build).

The row of masked key m under seed s is

``row = F(S(D(S(D(S(m XOR K0)) XOR K1))))``

with K0 and K1 taken from s. TUPLE_SET replaces both seeds. After reset tuple t holds
the 64-bit words 2t and 2t+1 of the fraction of pi, in hexadecimal:

.. list-table:: Seeds after reset
   :header-rows: 1

   * - Tuple
     - Seed 0 (bank 2t)
     - Seed 1 (bank 2t+1)
   * - 0
     - ``243f6a8885a308d3``
     - ``13198a2e03707344``
   * - 1
     - ``a4093822299f31d0``
     - ``082efa98ec4e6c89``
   * - 2
     - ``452821e638d01377``
     - ``be5466cf34e90c6c``
   * - 3
     - ``c0ac29b7c97c50dd``
     - ``3f84d5b5b5470917``
   * - 4
     - ``9216d5d98979fb1b``
     - ``d1310ba698dfb5ac``
   * - 5
     - ``2ffd72dbd01adfb7``
     - ``b8e1afed6a267e96``
   * - 6
     - ``ba7c9045f12c7f99``
     - ``24a19947b3916cf7``
   * - 7
     - ``0801f2e2858efc16``
     - ``636920d871574e69``

As an example, in gw4 with the reset tuples, the outbound key with VRF 5, IPv4, source
192.168.1.1, destination 10.0.0.1, protocol 17 and ports 500 and 4500 (packed key
``000ac0a801010a0000011101f41194``) lands in these rows of banks 0 to 15, in hexadecimal:
33, 51, 82, 5a, d1, 8b, 4b, 96, 1f, 64, 33, f8, 52, 45, ea, cb.

In gw46 the same key, with both addresses in the top 32 bits (packed key
``000ac0a80101`` followed by 24 zero digits, ``0a000001``, 24 zero digits and
``1101f41194``), lands in rows 75, 2c, 5e, 0e, 7d, 1a, 19, 6e, 5b, 12, 7d, 30, 28, 04, 54,
24. The IPv6 key with VRF 5, source 2001:db8::1, destination 2001:db8:0:1::2, protocol 17
and the same ports lands in rows 08, 0b, 7c, 77, 22, 73, 57, 09, 40, 5c, 54, 54, 72, 51,
58, 6c.

POLICY_READ and COUNTER_READ
----------------------------

ARG0 bits 11:0 hold the id (``BAD_ID`` above the number of policies). POLICY_READ returns,
for epoch 0 in data 0 and 1 and for epoch 1 in data 2 and 3, a word with bit 31 present,
bits 25:24 action and bits 7:0 generation, followed by the SA handle. An absent copy has
bit 31 clear, and its other bits and its SA handle word are undefined. COUNTER_READ returns
the packet counter in data 0 (low) and data 1 (high) and the byte counter in data 2 and 3.
With ARG0 bit 31 set, both counters are zeroed by the same read.

SLOT_CLEAR
----------

ARG0 bits 2:1 select the table: 0 a classifier slot, 1 an action row, 2 a counter row.
The value 3 is ``BAD_FIELD``.

For a classifier slot, ARG0 bit 0 selects the stash. ARG1 bits 3:0 hold the bank, ARG2 the
row, ARG3 the slot (0 to 3 in a bucket, 0 to 63 in the stash); a value out of range is
``BAD_FIELD``. For the stash, ARG1 and ARG2 are ignored. A slot that holds a correctable
word is refused with ``NOT_POISONED``. Otherwise the slot is written empty. Software
re-adds the lost policy before clearing its poisoned slot.

For an action or counter row, ARG1 bits 11:0 hold the policy id, and an id not below the
number of policies is ``BAD_FIELD``. A row that holds a correctable word is refused with
``NOT_POISONED``. Otherwise an action row is written with both copies absent and the
generation of ARG2 bits 7:0, and a counter row with both counters zero. The command changes
no entry, so a lookup that still matches a policy whose action row was cleared this way
returns discard with reason ``ECC``. Software normally repairs an action row with
POLICY_MODIFY or POLICY_DELETE instead, and uses SLOT_CLEAR for a row whose policy is
already gone. A counter row is also repaired by COUNTER_READ with the clear flag and by
POLICY_ADD, which both write it whole.

SA_ADD
------

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - ARG0
     - 13:0
     - SA index
   * - ARG0
     - 16
     - direction (0 outbound, 1 inbound)
   * - ARG0
     - 17
     - extended sequence numbers
   * - ARG1
     - 31:0
     - SPI, inbound only
   * - ARG2
     - 11:0
     - VRF, inbound only
   * - ARG2
     - 16
     - outer family (0 IPv4, 1 IPv6), inbound only
   * - ARG3
     - 23:0
     - owning policy, id in 11:0 and generation in 23:16, inbound only
   * - ARG4 to ARG7
     - 
     - outer destination address, most significant word first (gw4 uses ARG4 only), inbound only
   * - ARG8, ARG9
     - 
     - soft packet limit, low word first
   * - ARG10, ARG11
     - 
     - hard packet limit
   * - ARG12, ARG13
     - 
     - soft byte limit
   * - ARG14, ARG15
     - 
     - hard byte limit
   * - ARG16, ARG17
     - 
     - soft sequence number limit
   * - ARG18, ARG19
     - 
     - hard sequence number limit

Software picks the index, like a policy id. Checks, in order: index below the number of
SAs (``BAD_ID``); family IPv4 in gw4, for an inbound SA (``BAD_FIELD``); ENGINE_SYNC since
the reset (``ENGINE_NOT_SYNCED``); the SA's row correctable (``ECC_ERROR``); the index not
in use (``ID_IN_USE``); for an inbound SA, the key (VRF, family, destination, SPI) held by no
other SA (``KEY_IN_USE``) and a place for it in the SA hash (``TABLE_FULL``). With OK, data
0 holds the new handle, index in bits 21:8 and generation in bits 7:0, the same layout as
the SA handle of POLICY_ADD. The SA starts unstopped with zero counts, an outbound SA's
last number issued at 0, and an inbound SA's window as given under SA state. It is used
by the next request that reads its row after the completion is queued.

SA_DELETE
---------

ARG0 bits 21:0 hold the handle. For an inbound SA, ARG1, ARG2 and ARG4 to ARG7 hold its
key as given to SA_ADD. Checks, in order: index below the number of SAs
(``BAD_ID``); the handle's SA in use with that generation (``STALE_HANDLE``); for an
inbound SA, the key held by this SA in the SA hash (``BAD_FIELD``). When the SA's row is
uncorrectable the generation check is skipped, because the stored generation cannot be
read, and the row is rewritten from the handle.

The delete removes the key from the SA hash first, so SA lookups accepted after that no
longer find the SA. It then waits until every SA lookup accepted before the removal has
read the SA's state, and only then marks the row unused and increments its generation.
Commits and allocations that carry the old handle are answered ``STALE`` and ``SA_STALE``
from then on. The completion is queued after the row is rewritten.

SA_MODIFY
---------

ARG0 bits 21:0 hold the handle and ARG8 to ARG19 the new limits, as in SA_ADD. Checks, in
order: ``BAD_ID``; the row correctable (``ECC_ERROR``); ``STALE_HANDLE``. The new limits
replace the old ones for every later operation. A count that is already at or past a new
limit takes effect at the SA's next counted operation, as in SA state below.

SA_READ
-------

ARG0 bits 21:0 hold the handle, and ARG1 bit 0 selects the page. Checks, in order:
``BAD_ID``; the row correctable (``ECC_ERROR``); ``STALE_HANDLE``. An uncorrectable row is
checked first in SA_ADD, SA_MODIFY and SA_READ because its use flag and generation cannot
be read.

.. list-table::
   :header-rows: 1

   * - Page
     - Data 0
     - Data 1
     - Data 2, data 3
   * - 0
     - bit 31 in use, bit 30 inbound, bit 29 extended sequence numbers, bit 28 stopped, bits 7:0 generation
     - owning policy, id in 11:0 and generation in 23:16, 0 for an outbound SA
     - outbound: the last number issued; inbound: the window top T (low word first)
   * - 1
     - packet count, low word
     - packet count, high word
     - byte count, low word first

ENGINE_SYNC
-----------

Completes with OK and allows SA_ADD and commits from then on, until the next reset.

SA commands after a reset
-------------------------

A reset of the block does not reach the crypto engine, which may still hold commits for SA
handles issued before it. Generations restart after the sweep, so such a commit could
carry a handle that a new SA gets again. Until software issues ENGINE_SYNC, which it does
once the crypto engine has drained, every commit is answered ``STALE`` and SA_ADD completes
with ``ENGINE_NOT_SYNCED``. Policy commands are not affected.

Lifetime events
---------------

An operation that crosses several limits at once raises the event of each, and so does one
that finds several events owed. The events are queued one after the other in the order
``SA_SOFT_LIMIT``, ``SA_HARD_LIMIT``, ``SA_SEQ_EXHAUSTED``. The first is queued in the cycle
the operation is answered (for a commit, the cycle of its response), unless it gives way to
an ``ECC_UNCORRECTABLE`` event as described below.

Each further event is queued within 37 cycles of the one before, whatever the load on the
selector, SA and commit channels and the SA commands, provided that no other operation's
further events are waiting. Each operation whose further events wait ahead of it adds at
most 32 cycles, and up to eight operations can wait at a time. The events of any operation
beyond those eight are raised by the SA's next operation or scrub visit. For example, an
outbound SA with soft and hard packet limits of 2, whose second allocation is answered in
cycle t with ``SA_SOFT_LIMIT``, has ``SA_HARD_LIMIT`` queued by cycle t + 37 even when
commits arrive in every cycle.

An SA records a limit event as reported only once the event is queued. An event that is not
queued stays owed, and so do the events that would have followed it. This happens only when
the queue has no room for the event (see Completion and event queue), and the event is then
counted in ``EVENT_DROPS``. Every visit of the SA scrubber to a row that shows a crossed
limit not yet reported raises the event again, so a dropped event is raised within one scrub
pass even when no further packet reaches the SA.

A limit event and an ``ECC_UNCORRECTABLE`` event that are ready in the same cycle take
turns. The limit event goes first and is queued, or dropped and counted, in its own cycle.
The error log's event then goes in the next cycle, queued or dropped and counted, whatever is
ready in that cycle, so it waits at most one cycle. A limit event that is ready in that next
cycle gives way. It is neither queued nor counted, stays owed, and is raised again by the SA
side within 37 cycles, like a further event. Each ``ECC_UNCORRECTABLE`` event can make at most
one limit event give way, and that event's bound (the cycle of the answer for a first event,
37 cycles for a further one) grows by 37 cycles each time it gives way. For example, with
``SA_HARD_LIMIT`` raised in cycle t + 20 after ``SA_SOFT_LIMIT`` in cycle t and giving way
there to an error log event that waited in cycle t + 19, it is queued by cycle t + 57,
within the 74 cycles that one error log event allows. A limit event that gives way while
eight operations' further events wait already is raised by the SA's next operation or scrub
visit, like the events of a ninth operation. An error log event that finds no room when it is
offered is dropped and counted, as under Error log.


SA state
========

Every SA is outbound or inbound and has its own soft and hard limits in packets, bytes and
sequence numbers. A limit of 0 is disabled. Packets and bytes are counted at an outbound
allocation and at an accepted inbound commit. When a count reaches its soft limit the
block posts ``SA_SOFT_LIMIT``. When a count reaches its hard limit the operation that
reached it completes normally and the SA is stopped, with ``SA_HARD_LIMIT`` posted. Each of
the two events is posted once in an SA's life, for the first limit of its kind that a count
reaches, and not again for a limit that SA_MODIFY sets later. A
stopped SA refuses every later allocation (reason ``SA_STOPPED``), check (verdict
``STOPPED``) and commit (status ``STOPPED``). The sequence number limits compare with the
last number issued for an outbound SA and with the window top T for an inbound one. An
allocation or commit that reads an uncorrectable SA state word is answered ``SA_ERROR`` or
``ERROR``, and the SA is stopped: its row stays uncorrectable, so every later allocation
and commit on it gets the same answer, and every check ``ERROR`` or ``STOPPED``, until
SA_DELETE rewrites the row. A check that
reads an uncorrectable check replica word is answered ``ERROR`` without stopping the SA,
and the SA scrubber rewrites that word from the SA state within one scrub pass. An
uncorrectable limits word is treated like an uncorrectable state word: the allocation or
commit that reads it is answered ``SA_ERROR`` or ``ERROR`` and the SA is stopped, while
SA_READ still completes with ``OK`` and the state it can read. A replica row rewritten from
an uncorrectable state row stays uncorrectable, so checks of that SA answer ``ERROR`` or
``STOPPED`` and the replica word is logged as well.

Rekey
-----

Software adds the new inbound and outbound SAs, modifies the policy's SA handle to the new
outbound SA and commits. Lookups accepted before the COMMIT's flip allocate from the old
outbound SA and those after it from the new one, so packets in flight keep a consistent
number stream per SA. Both inbound SAs stay in the SA hash, so packets on either SPI pass
their checks until software deletes the old SA or it reaches a hard limit.

Outbound allocation
-------------------

An outbound SA issues 1, 2, 3 and so on, in the order its protect results are produced.
Without extended sequence numbers the last number issued is 2^32-1, and with them 2^64-1.
A request that would need the next number stops the SA, gets ``SA_STOPPED`` and posts
``SA_SEQ_EXHAUSTED``. A hard sequence-number limit L stops the SA after L has been issued.

Inbound window
--------------

An inbound SA keeps the top T of its window (the highest sequence number committed, 0
after SA_ADD) and a 256-bit map of the numbers T-255 to T. Bit 0 (number T) starts set, so
number 0 is never accepted. A check or commit carries the low 32 bits of the number. With
extended sequence numbers the high 32 bits are inferred as in RFC 4303, Appendix A, with
W = 256, Tl and Th the low and high halves of T, and Seql the received low half:

* If Tl >= W - 1: the high half is Th when Seql >= Tl - W + 1, else Th + 1.
* If Tl < W - 1: the high half is Th - 1 when Seql >= Tl - W + 1 (modulo 2^32), else Th.

Without extended sequence numbers the number is Seql. With S the full number, a check
answers ``PASS`` when S > T or when S >= T - 255 and bit T - S is clear, ``REPLAY`` when
that bit is set, and ``TOO_OLD`` when S < T - 255. A check changes nothing.

A commit carries the full 64-bit number that passed the ICV. With ``icv_ok`` low it is
answered ``ICV_FAIL`` and changes nothing. Otherwise it applies the same rule as a check,
and a passing commit sets the number's bit, moving T up to S when S > T (bits that leave
the window are dropped). A commit of a number whose bit is set is answered ``DUPLICATE``,
one below the window ``TOO_OLD``. Commits may arrive in any order and are answered in
channel order.

A commit is judged in this order: ``STALE`` (the handle's generation differs, or no
ENGINE_SYNC since the reset), then ``STOPPED``, then ``ICV_FAIL``, then the window. A
generation is 8 bits, so a commit must reach the block before its SA index has been
deleted 256 times. A commit's response and its effect on checks happen in the same cycle,
so a check accepted after the response sees the commit. A check whose inferred high half
would be below 0 or above 2^32-1 is answered ``TOO_OLD``. A reset discards commits in
flight without a response. ENGINE_SYNC is needed after every reset, power-on included.
Any allocation or commit on a row that owes a limit event, including one answered
``STOPPED``, posts that event again.


Events
======

.. list-table::
   :header-rows: 1

   * - Type
     - Name
     - Data
   * - 0x01
     - ``ECC_UNCORRECTABLE``
     - Data 0 is the table (0 bank, 1 stash, 2 action, 3 counter, 4 descriptor, 5 SA hash, 6 SA state, 7 SA check replica, 8 SA limits, 10 completion queue, 11 policy presence) and data 1 the address, as under Error log. Tables 0 to 8 and 11 are posted by the error log. Table 10 is never posted, and is only seen in place of an uncorrectable completion queue entry (see Uncorrectable queue entries).
   * - 0x10
     - ``SA_SOFT_LIMIT``
     - data 0: SA handle
   * - 0x11
     - ``SA_HARD_LIMIT``
     - data 0: SA handle
   * - 0x12
     - ``SA_SEQ_EXHAUSTED``
     - data 0: SA handle

Errors
======

Every table word is protected by SECDED. A single-bit error is corrected inline and never
changes a result. A lookup that reads an uncorrectable word returns discard with reason
``ECC``, whatever else it matched: every entry of every bucket it reads counts, and so does
every stash entry. Table maintenance never re-encodes an uncorrectable word: it is left
as it is or poisoned, so it stays detected until a command writes the word whole. Those
commands are SLOT_CLEAR, POLICY_MODIFY and POLICY_DELETE of a policy whose action row is
uncorrectable (see Repairing an uncorrectable action row), and the counter clears of
COUNTER_READ and POLICY_ADD. Otherwise a command whose own word is uncorrectable completes
with ``ECC_ERROR``.

Reset and initialization
========================

``rst_ni`` resets all control state and discards every request in flight. No result,
completion or response is produced for a request that was in flight at the reset. After
reset an initialization sweep writes every table row empty and correctly encoded, so all
tables are empty, the epoch is 0, and the tuples hold their reset values. After the sweep
every policy id and SA index has generation 0. The sweep takes as many cycles as the deepest
table has rows. ``STATUS.INIT_DONE`` rises when it ends.

``rst_ni`` is released inside through a two-stage synchronizer, so the block leaves reset
on the second rising clock edge after ``rst_ni`` rises. The AXI4-Lite port answers from
the first cycle after that. Commands may be pushed during
the sweep and execute after it. The selector channels hold ready low during reset and
until the sweep ends, and accept in the first cycle after it that the wheel allows. The SA
and commit channels also hold ready low until the sweep ends and accept from the first
cycle after it.

Choosing tuples
===============

The eight tuples decide how well a rule set fits the banks. We give here the rule that
software uses to choose them, from the whole rule set it means to install, before it adds
the first policy. TUPLE_SET needs empty tables, so a new tuple set means removing every
policy first.

How POLICY_ADD places an entry
------------------------------

An entry fits a tuple when none of the tuple's lengths is longer than the entry's own,
and when the tuple's protocol is exact only if the entry's is. Entries that agree on a
tuple's masked key form a group and share the tuple's two buckets, so a tuple holds at
most 8 entries of one group. POLICY_ADD tries the tuples an entry fits in order of their
specificity, the sum of the source, destination and both port lengths plus 8 when the
protocol is exact. The largest sum comes first, and equal sums go by tuple number, lower
first. A tuple whose group of the entry already holds 8 entries is skipped. The entry takes
a free slot of its buckets in the first remaining tuple that has one. Failing that,
POLICY_ADD searches the remaining tuples for a path of moves of other entries that frees a
slot, and an entry that finds none goes to the stash. The search is breadth-first over at
most 384 other entries and takes paths of at most 8 moves, inside the 128 moves that one
insert may make. It finds a shortest path that lies within those limits but can miss a
longer one, so software cannot predict which entries reach the stash once the table is
nearly full. The 64 stash entries are shared by all policies.

The rule
--------

#. Expand every policy of the rule set into its entries, as POLICY_ADD does, and list
   them policy by policy, each policy's entries with the source prefix outermost and the
   destination port prefix innermost, every cover from its low end.
#. Take as the first tuple the meet of all entries: each length is the shortest of that
   field over all entries, and the protocol is exact only if every entry's is. Every
   entry fits it, so no entry needs the stash for want of a tuple.
#. Add seven more tuples, one at a time. For each candidate, run a trial placement of the
   rule set with the tuples chosen so far and the candidate. The trial takes the entries
   in rule-set order and puts each into the first tuple of the try order that it fits and
   whose group holds fewer than 4 entries. Entries that find no such tuple are unplaced.
   A group may hold 8, but groups that fill most of their two buckets leave the cuckoo
   moves no room once the table gets full, so the trial keeps each group to one bucket's
   worth. Pick the candidate that leaves the fewest unplaced entries. On a tie, run the
   trial again with each tuple limited to 1,843 entries (90 % of its 2,048 slots) and
   pick the fewest unplaced, then the smallest sum of lengths.
#. The candidates of a step are, from a trial of the tuples chosen so far: for each of
   the 16 groups that turned away the most entries (counted at the first tuple each entry
   fits), the meet of the entries it turned away; every tuple already chosen, as a copy;
   and the 16 most common length vectors of the rule set.
#. Number the tuples in try order. Tuples with equal sums keep the order in which they
   were chosen.
#. Give each of the 16 banks its own random 64-bit seed. With the seeds of its original,
   a copy would put every key in the same rows, so keys that crowd a row of the original
   would crowd the same row of the copy.

A copy adds another 8 entries to each of its groups and another 2,048 slots to its
lengths. The meet of a turned-away group is the shortest tuple that still tells those
entries apart, and for wide port ranges it gives a ladder of port lengths. For a rule set
of more than 4,096 entries, the trial may run on every k-th policy with the capacity
divided by k, k chosen to keep about 4,096 entries. Whole policies are sampled, because a
sample of entries would break up their groups.

As an example, take two policies of 256 entries. The first is outbound TCP from any
address to any address with both ports 1 to 510. Each port range is covered by 16 prefixes
of lengths 16 down to 9 from 1 and 9 up to 16 towards 510, so the policy expands to
16 x 16 entries. The second is inbound with any protocol from 10.0.0.0 to 10.0.0.2 to
11.0.0.0 to 11.0.0.2, with both ports 32753 to 32782. Each address range is 2 prefixes
(a /31 and a /32) and each port range 8 (lengths 16 to 13 and back), so 2 x 2 x 8 x 8
entries. The meet is (0, 0, any, 9, 9), written as the source, destination, protocol,
source port and destination port lengths. With 9-bit ports, ports 1 to 127 (7 prefixes) share one key, so do
ports 384 to 510, and the ports 128 to 255 and 256 to 383 stand alone. The first policy
therefore has 4 groups of 49 entries and 8 of 7, and the second has 4 groups of 64. With
4 per group, 444 entries are unplaced. The steps are:

.. list-table:: Tuple choice for the example
   :header-rows: 1

   * - Step
     - Tuple added
     - Sum
     - Unplaced after the step
   * - 1
     - (0, 0, any, 9, 9), the meet
     - 18
     - 444
   * - 2
     - (31, 31, any, 13, 13), the meet of a group of the second policy
     - 88
     - 268
   * - 3
     - (31, 31, any, 13, 13), a copy
     - 88
     - 204
   * - 4
     - (0, 0, exact, 10, 10), the meet of a group of the first policy
     - 28
     - 152
   * - 5
     - (0, 0, exact, 11, 11)
     - 30
     - 100
   * - 6
     - (0, 0, exact, 12, 12)
     - 32
     - 48
   * - 7 and 8
     - (0, 0, any, 9, 9), two copies
     - 18
     - 8, then 0

Numbered in try order, tuples 0 and 1 are (31, 31, any, 13, 13), tuple 2 is (0, 0, exact,
12, 12), tuple 3 (0, 0, exact, 11, 11), tuple 4 (0, 0, exact, 10, 10) and tuples 5 to 7
are (0, 0, any, 9, 9). The trial puts 176, 64, 52, 52, 52, 68, 40 and 8 entries into
tuples 0 to 7.

Placement limit
---------------

An entry of a policy is crowded when, in every tuple it fits, more entries of the same
policy share its masked key than 8 times the number of tuples with the same lengths as
that tuple that the entry fits. Every other entry has a tuple where its group can never be
full, whatever the order of the entries. On tables that hold no entries, POLICY_ADD
refuses a policy with TABLE_FULL only when more than 64 of its entries are crowded. A
policy with more crowded entries may still be taken, depending on the order of its entries
and on their rows.

Under the tuples after reset, all 256 entries of each policy of the example are crowded,
and the block refuses both on empty tables. Under the tuples of the example, the
first policy has 64 crowded entries and the second none, so neither can be refused on
empty tables. Both are taken with no entry in the stash
(``make test-top-sim-cls_cross_product_tuples.1``).

Where requests meet
===================

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - A lookup and an epoch flip
     - The lookup uses the epoch current in its accepting cycle, for every table it reads.
   * - A lookup and a cuckoo move
     - A move writes the entry's new copy before clearing the old one, and a lookup reads all tables in one cycle, so the lookup finds the entry at least once. Seeing it twice gives the same result.
   * - A lookup and a staging command on the same policy
     - The lookup does not see the change until the COMMIT that follows it.
   * - A lookup and COUNTER_READ on the same policy
     - Each increment is counted exactly once, either in the value read or in the counter after it. The order is free.
   * - Two commands
     - Executed one at a time in queue order. None starts during a retire.
   * - Table maintenance and the scrubber on one row
     - Serialized in the maintenance slot, so a scrub write-back never undoes another write.
   * - A push and a full command queue
     - SLVERR, the command is lost, ``CMD_OVERFLOW`` is set.
   * - An event and a full queue
     - The event is dropped and counted. Completions are never dropped.
   * - A completion and an event in the same cycle
     - Both are taken if there is room, the completion ahead of the event. The completion is
       taken whenever the queue holds fewer than 64 entries, and the event is dropped and
       counted when it finds no room, as under Completion and event queue.
   * - A limit event and an ``ECC_UNCORRECTABLE`` event in the same cycle
     - The limit event goes first. The error log's event is queued in a later cycle, as
       under Lifetime events.
   * - A reset in mid-traffic
     - Requests in flight are lost without results, the queues are emptied, all tables are empty after the sweep.
   * - A check and a commit on one SA
     - A check accepted after the commit's response sees the commit. A check and a commit that overlap may see each other in either order.
   * - Two commits on one SA
     - Applied in channel order, each answered in order, a sequence number committed once.
   * - Outbound allocations back to back on one SA
     - Consecutive numbers in acceptance order, never repeated, never wrapping.
   * - An SA lookup and SA_ADD or SA_DELETE of its key
     - A lookup accepted after the completion is queued sees the change. One accepted while the command runs may see the SA as before or after it.
   * - A commit or allocation and SA_DELETE of its SA
     - Applied before the row is rewritten, it is handled as for a live SA. After it, it is answered ``STALE`` or ``SA_STALE``.
   * - An SA command, the SA scrubber, allocations and commits on one SA
     - Serialized by the SA update pipeline, each seeing every earlier one's write.
   * - A commit or allocation and SA_MODIFY of its SA
     - One accepted after the completion is queued uses the new limits. One accepted while
       the command runs may use the old or the new ones.
   * - A commit and ENGINE_SYNC
     - A commit accepted after the completion is queued is judged as in SA state. One
       accepted while the command runs may be answered ``STALE`` or judged.
   * - SA_READ and allocations or commits on its SA
     - Each operation is counted either in the values read or after them. Every operation
       answered before the command was pushed is in the values read.
