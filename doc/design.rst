=====================
Smelter-SPD design
=====================

Smelter-SPD classifies packets against an ordered IPsec policy list, finds the SA of each
inbound ESP packet and keeps every SA's sequence numbers, anti-replay window and lifetimes. Everything runs on one 400 MHz clock.
What the block does at its ports is specified in the interface specification
(``interface.rst``). This document explains how the RTL does it, for someone who is about
to change it.

Block diagram
=============

.. code-block:: text

              AXI4-Lite
                  |
               sme_csr ---- commands ----> sme_ins <----> sme_r2p
          (queues, irq)                    |     |
                  ^                        |     +---- action maintenance ---+
                  +---- completions -------+     |                           |
                                           tuple writes, table maintenance   |
                                                 v                           v
   ob / ib selectors --> sme_tss (wheel, sme_hash, 16 banks, stash) --> sme_pri --> sme_act --> ob / ib results
                                       epoch <------------------------------+
                                                          (minimum tree, epoch, drain)

Every unit sits in its own folder under ``rtl/``. Shared types are in ``rtl/pkg/sme_pkg.sv``
and the sizes of a build in its ``sme_cfg_pkg``. RAM wrappers, FIFOs, the arbiter and the
reset synchronizer are in ``rtl/common``, and the SECDED codec in ``rtl/ecc``.

The classifier pipeline
=======================

We run the classifier on a four-cycle wheel, a free-running phase counter in sme_tss. In
phases 0 to 2 it accepts one lookup, and phase 3 belongs to table maintenance. Because
every stage of the pipeline is a fixed number of cycles behind the accept, phase-3 cycles
stay free all the way down, so maintenance never has to arbitrate against a lookup at a
RAM port. A round robin picks between the ob and ib channels, and each channel holds a
credit counter for its 32-entry result queue in sme_act, so a lookup is only accepted when
its result has a place to go.

.. list-table:: Lookup stages (c is the accepting cycle)
   :header-rows: 1

   * - Cycle
     - Unit
     - Work
   * - c
     - sme_tss
     - accept, epoch sampled
   * - c+1, c+2
     - sme_hash
     - mask under each tuple, two keyed hashes per tuple
   * - c+3 to c+5
     - sme_tss
     - bank address, RAM read, RAM output register
   * - c+6
     - sme_tss
     - SECDED correction of every entry and of the stash
   * - c+7
     - sme_tss
     - entry match under each entry's own prefix lengths, epoch selection
   * - c+8 to c+12
     - sme_pri
     - minimum tree of 4-way groups over 128 candidates
   * - c+13 to c+15
     - sme_act
     - action and counter RAM read, register, SECDED
   * - c+16, c+17
     - sme_act
     - result rules, counter update with forwarding
   * - c+17 to c+23
     - sme_act
     - delay line, sequence number asked for at c+17 and merged at c+22; result queue written at c+23
   * - c+24
     - sme_act
     - result valid at the port

Tuples and entries
------------------

A tuple is a vector of prefix lengths (source, destination, protocol exact or not, source
port, destination port). Tuple t owns banks 2t and 2t+1, one cuckoo way each, and sme_hash
gives one bucket index per bank from the key masked by the tuple. The hash is a keyed
nonlinear mixer: seed XOR, a layer of 4-bit S-boxes, XOR with rotations, a second round and
a fold to the row index. A CRC would make the two ways of a tuple differ by a constant and
make the seeds pointless.

Each entry stores its own prefix lengths, which are at least its tuple's in every field,
so an entry found through its tuple's masked key is then matched exactly under its own
masks. As an example, a policy for 10.1.0.0 to 10.1.255.255, any destination, TCP port 443
becomes one entry with lengths (16, 0, exact, 0, 16). It can live in any tuple whose
lengths are not longer than its own. Tuple 4 after reset (0, 0, exact, 0, 16) fits, while
tuple 3 (16, 16, any, 0, 0) does not, because its destination length is longer.

An entry holds the key, its lengths, the policy id, and a valid bit and a 24-bit priority
for each epoch, 203 data bits in gw4 plus 9 SECDED bits. A bucket holds 4 entries, a bank
row is one bucket. The stash keeps 64 entries of the same format in flops and is compared
in full on every lookup.

The minimum tree
----------------

The 128 candidates (64 bank slots, 64 stash slots) are reduced by (priority, policy id).
One compare of the 37-bit key takes about half a cycle at the slow corner, so we cannot
chain two levels of a binary tree in a stage. Instead each 4-way group makes its 6
pairwise compares in parallel and selects one-hot, and four group levels take 128 down to
one in four stages.

Epochs, staging and retire
==========================

A global epoch bit E, held in sme_pri, selects the committed list. Every entry carries a
valid bit and a priority per epoch, and every action row an action copy per epoch, so both
lists live in the same tables. A lookup samples E at accept and uses its own epoch's
fields all the way down, which is why a lookup never sees a mix of lists.

Commands write only the staging epoch, not-E:

* POLICY_ADD expands the policy in sme_r2p and places each entry into a free slot of a
  compatible tuple, trying the most specific tuple first. A tuple whose masked-key group
  already fills both buckets (8 entries) is skipped. Failing a free slot, sme_ins searches a
  cuckoo move path of up to 128 moves, reading only, and then executes it from its free end
  backwards. The search is a random walk, and one that ends at a dead end or at the bound
  starts again from the new entry on another walk, three walks at most, because the stash is
  better kept for entries that have no place at all. Each move writes the entry's new copy
  before clearing the old one, and a lookup reads every bank in one cycle, so no lookup in
  flight misses a moving entry. The search never uses a slot already on its path, because a
  path that returns to a slot overwrites an entry when executed backwards. Each move reads
  its slot again and writes what it finds, which is the entry the search saw, and the
  protocol model does the same. The re-read catches a word that turned uncorrectable after
  the search. Such a word stays where it is, the copy that the previous move left behind is
  cleared, and the entry is placed again from a new probe. Entries that fit nowhere go to
  the stash, and a policy that cannot be placed at all is rolled back and refused.
* POLICY_DELETE re-expands the stored descriptor, finds each entry by a probe and clears
  its staging valid bit.
* POLICY_MODIFY rewrites the staging action copy, and a priority change rewrites the
  staging priority of every entry in place, so renumbering needs no free space.

COMMIT flips E in sme_pri, posts its completion, waits until sme_pri reports that no lookup
of the old epoch is left at a stage that reads a table, and then retires: every bank row
(all 16 banks at once) and the stash copy the new epoch's valid bit and priority into the
old epoch's fields, and sme_act does the same for every action row that the batch touched.
ABORT runs the same scan in the other direction. No command starts until the scan ends,
because a second flip in the middle of a retire would show lookups half-retired rows.

Table maintenance
-----------------

sme_tss has one maintenance engine that works in phase-3 slots only: probe (hash a key
under all tuples and report, for every slot read, whether it is occupied, uncorrectable,
an exact copy of the key or in its masked-key group), read, write and retire. A write is a
read-modify-write of the row across two phase-3 slots. The slots it does not target are
written back corrected, or bit for bit when they are uncorrectable, so an uncorrectable
word is never re-encoded into a valid wrong entry.

The SA side
===========

Three units hold the SAs. sme_sad is the SA hash, which maps an inbound key (VRF, family,
outer destination, SPI) to an SA index. sme_seq keeps the state of every SA and runs two
pipelines over it, the SA check pipeline for SA lookups and the SA update pipeline for
everything that changes a row. Its limit compares and lifetime events sit in sme_life.
sme_seq_cmd runs the SA commands as short sequences of operations on the other two.

.. code-block:: text

   sa_req ----> sme_sad ----- hit -----> sme_seq check pipeline -----> sa_res
                 ^   ^                          |
                 |   +-------- credit ----------+
                 |
            SA hash ops
                 |
   sme_csr ---> sme_seq_cmd ---- SA ops ----> sme_seq update pipeline <---- commit_req
                 ^                              |   ^        |    |
   sme_ins -- handle check                      |   |        |    +----> commit_rsp
                                                |   |        +---------> events to sme_csr
   sme_act <---- answer, 5 cycles later --------+   |
   sme_act ----- sequence number request -----------+

An SA is named by a handle, its index and an 8-bit generation. The generation is
incremented when the index is deleted, so a commit, allocation or policy that still carries
the old handle is refused as stale rather than applied to the SA that reuses the index.

SA lookups
----------

An SA request is accepted by sme_sad while sme_seq has room for its result. sme_sad keeps
the credit counter for the 32-entry result queue, and sme_seq pulses ``sa_credit`` for every
result popped, as the classifier does with sme_act. The hash, the read of both ways and the
slot match take 8 cycles (``SadLatency``), after which the hit carries the SA index, not
found or uncorrectable. sme_seq then reads the SA's row in the check replica (state,
generation, owning policy, window top T and the 256-bit map), infers the high half of the
number and tests the window. The verdict waits in a delay line and is pushed so that it is
valid 24 cycles after acceptance, the same latency as a classifier lookup.

The SA hash has two cuckoo ways of 5-slot buckets, each slot with its own SECDED code. It is
read in every cycle, so each way is a ping-pong pair of single-port copies. Lookups read copy
0 in even cycles and copy 1 in odd ones, and maintenance reads and writes each copy in its
free cycle, copy 0 first, so a lookup never sees a copy go back to an older value. An insert
first searches a move path of up to 64 moves without writing, then executes it from the free
end backwards, writing each key's new place before clearing the old one. A lookup in flight
therefore never misses a key that is being moved. An insert with no path changes nothing and
is refused.

The update pipeline
-------------------

sme_seq owns the SA state master, a two-port RAM with one read and one write a cycle, and the
write port of the check replica. One operation a cycle reads its row, takes the newer value
from every older operation on the same SA whose write lands after that read, computes, checks
the limits in sme_life and writes the master back, and the replica as well for an inbound SA.
The operations follow a 16-cycle schedule tied to the classifier wheel.

.. list-table:: Update slots in 16 cycles
   :header-rows: 1

   * - Slots
     - Wheel phase
     - Used by
   * - 12
     - 1 to 3
     - outbound allocations, which cannot wait
   * - 2
     - 0
     - commits
   * - 1
     - 0
     - SA commands
   * - 1
     - 0
     - the SA scrubber

Commits also take every allocation or command slot that is left unused, so with both
selector channels at full rate they still get 2 cycles in 16. A commit is answered in the
cycle its write lands, so a check accepted after the response sees it. Until ENGINE_SYNC
after a reset every commit is answered ``STALE``.

Outbound allocation
-------------------

sme_act asks for a sequence number at c+17 (``AllocStage``) for every outbound result with
reason ``MATCH`` and action protect, passing the SA handle and the packet length. Lookups are
accepted in wheel phases 0 to 2, so these requests arrive in phases 1 to 3 and never compete
with the phase-0 slots. The answer comes back exactly 5 cycles later (``AllocLatency``) and
is merged into the result on its way into the last delay stage, so the result is still
pushed at c+23.

.. list-table:: Allocation answers
   :header-rows: 1

   * - Answer
     - Result
   * - ``ALLOC_OK``
     - ``seq`` holds the number.
   * - ``ALLOC_STOPPED``
     - discard, reason ``SA_STOPPED``
   * - ``ALLOC_STALE``
     - discard, reason ``SA_STALE``
   * - ``ALLOC_ERROR``
     - discard, reason ``SA_ERROR``

A refused result keeps ``matched``, the policy and the SA handle, so software can tell which
SA refused the packet. If no answer arrives in its cycle, the result is refused as
``SA_ERROR`` rather than sent out without a number.

SA commands
-----------

sme_csr sends SA opcodes to sme_seq_cmd over a second command port, after making the checks
that need no table (``BAD_ID`` for an index not below the number of SAs, ``BAD_FIELD`` for an
inbound IPv6 SA in gw4). sme_seq_cmd makes the rest on the SA's row, which it reads through
the update pipeline's command slot with ``SA_OP_READ``. Every check comes before the first
write, and the only step after it that can still fail is the SA hash insert, which changes
nothing when it fails. A command that fails therefore leaves every table as it was.

.. list-table:: Command sequences
   :header-rows: 1

   * - Command
     - Operations
   * - SA_ADD
     - ``SA_OP_READ`` (in use, uncorrectable), for an inbound SA the SA hash insert, then
       ``SA_OP_ADD`` with the row's current generation
   * - SA_DELETE
     - ``SA_OP_READ`` (generation), the SA hash delete of the given key and index for an
       inbound SA, a wait of 24 cycles, then ``SA_OP_DELETE`` with the generation plus one
   * - SA_MODIFY
     - ``SA_OP_READ``, then ``SA_OP_LIMITS``
   * - SA_READ
     - ``SA_OP_READ``, and the completion is built from the row
   * - ENGINE_SYNC
     - ``SA_OP_SYNC``

The wait in SA_DELETE lets every SA lookup that found the key before it was removed read the
row while it is still in use, so such a lookup sees the SA as before the delete. sme_seq_cmd
keeps its own copy of the engine-sync flag for the ``ENGINE_NOT_SYNCED`` check of SA_ADD.

When a deleted SA's row is uncorrectable, its direction and generation cannot be read. We
then try the SA hash delete with the key in the command and go on whether or not it was
found, and write the row with the handle's generation plus one.

In gw4 the family bit of SA_DELETE (ARG0 bit 18) is also bit 10 of the handle's index. A gw4
build holds no IPv6 key, so sme_seq_cmd takes the key as IPv4 there and the bit belongs to the
index.

sme_ins asks sme_seq_cmd for the handle check of an outbound protect policy during
POLICY_ADD and POLICY_MODIFY. The answer is ``OK``, ``STALE_HANDLE`` (out of range, not in
use, another generation or an uncorrectable row) or ``WRONG_DIRECTION``. The sequencer runs
one command at a time, so a handle check never meets an SA command.

Lifetimes and events
--------------------

Packets and bytes are counted at an outbound allocation and at an accepted inbound commit.
sme_life compares the counts and the sequence number against the SA's limits. A soft limit
posts ``SA_SOFT_LIMIT``, and a hard limit stops the SA and posts ``SA_HARD_LIMIT``. Events
go to the event input of sme_csr. The row records an event as reported only in the cycle the
completion and event queue takes it, so an event dropped for a full queue is raised again by
the next operation on the row or by the scrubber's next visit.

Initialization and errors
-------------------------

sme_sad and sme_seq run their own sweeps after reset, and the block's ``init_done`` is the
AND of the sweeps of sme_tss, sme_act, sme_sad and sme_seq. An uncorrectable slot in a
lookup's SA hash buckets gives verdict ``ERROR``. An uncorrectable replica word gives
``ERROR`` for that check only, and the next scrub of the row rewrites it from the master. An
uncorrectable master word stops the SA, and the allocation or commit that read it is
answered ``SA_ERROR`` or ``ERROR``.

Errors
======

Every RAM word, every stash entry and every queue entry carries a Hsiao SECDED code from
the shared codec in ``rtl/ecc``. A single-bit error is corrected inline. A lookup that
reads an uncorrectable word anywhere in its 16 buckets or the stash returns discard with
reason ``ECC``, because the bad word could have been the one that matched. The poison
pattern is a code word that always decodes as uncorrectable. Maintenance never moves or
re-encodes an uncorrectable entry, and only SLOT_CLEAR frees it. The scrubber and the
error log are not built yet.

Control path
============

sme_csr holds the AXI4-Lite slave, the registers, the 64-entry command queue and the
64-entry completion and event queue, both in RAM with SECDED. Its sequencer pops one
command, checks its fields, runs it locally (NOP, codes decided by the field checks), in
sme_ins (policy commands) or in sme_seq_cmd (SA commands), and queues exactly one completion
before it pops the next. Datapath events may use only 63 entries of the queue, so a
completion always finds room. The interrupt is the OR of the enabled status bits.

Memories
========

Arrays of up to 4,096 bits are flops. Larger ones map, in the synthesis build, to the
ASAP7 macros: single-port arrays to ``fakeram7_256x256`` or ``fakeram7_2048x39`` tiles,
two-port arrays to ``fakeregfile_128x64`` tiles. The two-port arrays therefore need no
live-value table, and no bit of state sits outside a SECDED word. Simulation uses the
project's own models of these macros.

.. list-table:: Tables in gw4
   :header-rows: 1

   * - Table
     - Unit
     - Ports
     - Rows x bits
   * - Bucket banks (16)
     - sme_tss
     - 1RW
     - 256 x 848 each
   * - Stash
     - sme_tss
     - flops
     - 64 x 212
   * - Action table
     - sme_act
     - 1RW
     - 4,096 x 66 plus code
   * - Policy counters
     - sme_act
     - 1R1W
     - 4,096 x 128 plus code
   * - Policy descriptors
     - sme_act
     - 1RW
     - 4,096 x 239 plus code
   * - Command queue
     - sme_csr
     - 1R1W
     - 64 x 792 plus code
   * - Completion and event queue
     - sme_csr
     - 1R1W
     - 64 x 185 plus code
   * - SA hash, 2 ways x 2 copies
     - sme_sad
     - 1RW each, ping-pong
     - 2,048 x 500 each
   * - SA state master
     - sme_seq
     - 1R1W
     - 16,384 x 513
   * - SA check replica
     - sme_seq
     - 1R1W
     - 16,384 x 377
   * - SA limits
     - sme_life
     - 1RW
     - 16,384 x 394

The SA tables add about 21 Mbit. Tiled from the kit's small two-port register files, the
master and the replica need over 1,900 macros at full size, which is a floor-planning
problem that the full-size synthesis has not been run against yet.

Build configurations
====================

Each build has its own ``sme_cfg_pkg`` under ``rtl/cfg`` and its own file list: ``gw4`` at
full size and ``gw4q``, with a quarter of the bank rows, policies and SAs, for layout.
