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
     - delay line, sequence number asked for at c+16, kept at c+17 and merged at c+22; result queue written at c+23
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
  already fills both buckets (8 entries) is skipped. Failing a free slot, sme_ins searches
  breadth-first for a cuckoo move path, reading only, and then executes it from its free end
  backwards. The search starts from the occupied slots of the new entry's buckets. Each
  victim is read and then probed under every tuple it fits, except in its own bank, and its
  occupied slots that are not yet in the search join the queue one level deeper. The first
  victim whose probe shows a free slot ends the search, so the path found is a shortest one.
  sme_ins_tree keeps the search in flops as an array of up to 384 nodes (``SearchNodes``),
  each with its slot, its parent and its depth, and the array is also the queue. Paths are at
  most 8 moves long (``SearchDepth``), well inside the 128-move bound of one insert, and a
  victim at depth 8 is probed for a free slot but adds no nodes. Because nodes join in slot
  order, the nodes of one bucket sit together in the queue, and one bucket read serves all of
  them. As an example, a victim whose only other bucket is full adds 4 nodes that cost one
  read and four probes. The tree also registers, for the rows of the current probe, which
  slots are already nodes, so a slot joins at most once and no path returns to a slot. That
  matters because a path that visits a slot twice overwrites an entry when executed
  backwards. A search that runs out of nodes, or of levels, sends the entry to the stash.
  The search is deterministic, so we do not repeat it on an unchanged table. An entry gets
  two searches in all, and only a failed move execution starts the second. We sized the
  search by the range-heavy fill on seed 2 of gw4, where 128 nodes gave the first refusal at
  79.4 % and 384 nodes at 82.9 % (``make test-top-sim-cls_fill_range.2``).

  Each move writes the entry's new copy before clearing the old one, and a lookup reads
  every bank in one cycle, so no lookup in flight misses a moving entry. The execution
  follows the parent links from the last victim up to the first. Each move reads its slot
  again and writes what it finds, which is the entry the search saw, and the protocol model
  does the same. The re-read catches a word that turned uncorrectable after the search. Such
  a word stays where it is, the copy that the previous move left behind is cleared, and the
  entry is placed again from a new probe. A victim whose bucket reads uncorrectable during
  the search is skipped. Entries that fit nowhere go to the stash, and a policy that cannot
  be placed at all is rolled back and refused.

  The search keeps up to four maintenance operations in flight (``SearchInFlight``). While
  the tree works on one victim, the reads and probes of the nodes behind it are already
  issued in node order, each with a tag in a small FIFO that names its node, and the
  answers, which come back in order, are matched to their tags. A probe result waits in a
  second FIFO until the tree takes it, so the tree still sees the victims one by one and in
  the same order as a search that waits for every answer, and finds the same path. A probe
  takes its victim from the one bucket register, so the read of the next bucket is issued only
  once every probe of the current bucket has gone out. As an example, a bucket of four victims
  costs a read and four probes that enter the maintenance slots back to back, where the
  search of one operation at a time took two slots per probe and waited for each answer.
  When the tree finds the free slot, the operations issued past it come back unused before
  the first move is issued, so no search read is ever in flight behind a write of the
  inserter. In the fill test of the unit testbench (``make test-ins``, seed 1), whose port
  model follows the engine's slots, the 259 searches took 1,268 cycles on average and 3,864
  at most, and the same testbench on the search of one operation at a time measured 4,023
  and 12,683 cycles for the same searches. In the range-heavy fill of gw4 on seed 1
  (``make test-top-vl-cls_fill_range.1``) the longest add took 93,213 cycles and the 52 adds
  between 80 % and 85 % of the bank entries 8,189 cycles on average, against 310,809 and
  21,866 with one operation at a time. Every table figure of that run, from the first refusal
  at 88.3 % to the 51 stash entries at that point, was the same in both runs, as it must be
  for a search that finds the same paths.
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

Software needs a bound on the scan for its command time-out, and we get one by counting
operations, as under Time of one add. The scan issues one operation at a time. A bank row or
the stash is one retire operation in a phase-3 slot, and alone at the port the next one enters
12 cycles after the last (8 for the answer, 2 to issue the next, 2 to its slot). The scrubber
can take one slot between two of them, but not two, because its next operation waits for the
answer of the last and by then the retire operation is waiting at the port. Its write-back
keeps the slot after it empty, so a row costs at most 20 cycles. Each id of the action pass
costs a READ (8 cycles), a WRITE_COPY of the next generation when the batch freed it (9) and
the action RETIRE (10). Each of the five accesses to the action RAM waits at most 3 cycles for
a cycle without a lookup read, because one wheel phase in four carries no lookup, so an id
costs at most 42 cycles. The pass covers the journal of up to 64 ids, or all 4,096 ids once
the journal has overflowed. With 16 cycles for the start and the drain, 9 for the last row's
answer and 8 to finish, the scan takes at most:

.. list-table:: Bounds of one retire or ABORT, in cycles
   :header-rows: 1

   * - Variant
     - Bank rows and stash
     - Ids, journal
     - Ids, overflowed
     - Total, journal
     - Total, overflowed
   * - gw4
     - 257 x 20
     - 64 x 42
     - 4,096 x 42
     - 7,861
     - 177,205
   * - gw46
     - 129 x 20
     - 64 x 42
     - 4,096 x 42
     - 5,301
     - 174,645

The interface specification rounds these up to 8,000 and 178,000 cycles for gw4 and 5,500 and
175,000 for gw46. An ABORT never frees an id, so its ids cost at most 27 cycles each and the
same bounds cover it. The bounds come from reading the RTL, and no test measures them.

Range expansion
---------------

sme_r2p expands a selector into the cross product of the prefix covers of its four ranges.
Each range has a walker, sme_r2p_field. Below the highest bit where the low and high bounds
differ, the blocks that start at the low bound sit at its zero bits and grow in size, and the
blocks that end at the high bound sit at its one bits and shrink again. A walker therefore
describes the whole cover with two masks of one bit per block, and the cover's count is the
number of bits set in them. For the ports 1 to 65534 both masks hold bits 0 to 14, which gives
15 blocks rising from port 1 with length 16 to 16384 with length 2, and 15 falling from 32768
with length 2 to 65534 with length 16.

The walkers have their masks and counts 4 cycles after the start, and ``count_o`` is valid 2
cycles later, 6 in all whatever the ranges are. We multiply the four counts in two pairs,
saturating each product at 257, and report the total once. A total above 256 returns the
expander to idle, so a refused policy never emits an entry.

The walkers hold no prefix list. Each keeps its current prefix and length and the blocks not yet
taken, and a step takes the lowest block of the low mask, or the highest of the high mask once
the low one is empty. A walker stepped past its last prefix starts again from its full masks.
The four walkers step as an odometer with the destination port fastest, so the inner covers are
walked again for every prefix of the outer ones. After the count every walker stands on its last
prefix, so the load in the cycle after ``count_valid_o`` rewinds all four to their first
prefixes. The entry on offer is made of the walkers' current prefixes, and each accepted entry
steps them, so with ``entry_ready_i`` high the expander offers a new entry in every cycle.

A walker's flops are the range's span, both masks as built and as left to walk, the current
prefix, its length and two counters, about six times the field width. ``make test-r2p`` runs the
unit test on the gw4 and gw46 widths and checks every count, every entry and its order against
a greedy cover in the testbench, the 6-cycle count, and an entry in every cycle at full rate.

Table maintenance
-----------------

sme_tss has one maintenance engine that works in phase-3 slots only: probe (hash a key
under all tuples and report, for every slot read, whether it is occupied, uncorrectable,
an exact copy of the key or in its masked-key group), read, write and retire. A write is a
read-modify-write of the row across two phase-3 slots. The slots it does not target are
written back corrected, or bit for bit when they are uncorrectable, so an uncorrectable
word is never re-encoded into a valid wrong entry.

The engine takes a new operation as soon as the one before has entered its slot, so
operations can enter in consecutive phase-3 slots and up to three are in flight (one
waiting for its slot and two in the pipeline). Each is answered 8 cycles after it enters,
in order. A write or retire puts its row back in the cycle in which the next slot's
operation would read the banks, so the slot after a write or retire stays empty. Every
later operation then reads what the write left, and writes land in the order of their
operations, which keeps moves invisible to lookups as before. An operation that waits
behind a write is answered 13 to 16 cycles after it is accepted instead of 9 to 12. The
scrubber and retire share the engine with the inserter through the same arbiter, and each
of them still has one operation in flight at a time.

The bank RAMs take a write-back in the cycle in which the next slot's operation would be
addressed, and the stash flops take theirs at the end of the match stage. A scrub operation
gives no response. It hands its uncorrectable words to the scrubber in the match stage instead.

The arbiter (``sme_tss_arb``) gives the engine to the inserter whenever it asks, unless the
scrubber is due. The scrubber becomes due when it has had work (asking, or its operation in
flight) for 12 phase-3 slots (``ScrubDueSlots``) without entering one. The engine is free again
within three slots, so a scrubber that keeps asking enters at least one maintenance slot in
every 16. Slots in which the scrubber has no work are not counted, which keeps the init sweep
and the reporting of its finds from making it due. When it is not due, the scrubber waits until
the inserter has not asked for 8 cycles (``InsQuietCycles``). An inserter between two
operations of one search asks again a few cycles later, and a scrub operation in that gap
would double the time of every placement.

Time of one add
---------------

Every step of the search and of a move execution is one maintenance operation, so we bound
a POLICY_ADD by counting them. One search costs at most 769 operations: the probe of the new
entry, then a read and a probe for each of at most 384 victims. One move execution costs at
most 17: a read and a write for each of at most 8 moves, then the write of the new entry. An
entry gets at most two searches and two move executions. A fresh attempt follows only a
move execution that finds a word turned uncorrectable or a write that the table refuses,
and the third and fourth attempts may only take a free slot or the stash, which costs a
probe and a write each. Apart from waiting on the port, the entry spends at most four cycles per operation,
two per search node and 24 more. A node costs one cycle to join the tree and one to leave
the queue.

An operation alone at the port waits at most 25 cycles for its answer, because the scrubber
can take at most one operation ahead of it and an operation is answered 9 to 16 cycles after
it is accepted. With the wait, a move read or write, a stash write and the first probe of an
entry cost at most 29 cycles each. Inside a search the operations overlap, and we count
them by what the search waits for:

* A bucket read costs 32 cycles: 25 for the answer, 4 for one probe of the search ahead of it
  in the engine, and 3 until its first probe goes out.
* A probe that follows another costs 8 cycles. Probes enter in consecutive slots, 4 cycles
  apart, and the scrubber takes at most two slots (its own and the empty one after it) in
  every 14.
* A node costs the tree 6 cycles: 4 to take the result, choose, decide and return, and 1 to
  join the tree.
* A search costs 40 cycles more for the answers of the operations issued past the free slot.

The worst case is a search whose victims each sit alone in their bucket, so that every
probe waits for its own read. Rolling back a refused policy costs a probe and a clear per
placed entry on top.

.. list-table:: Bounds of one POLICY_ADD
   :header-rows: 1

   * - Case
     - Operations per entry
     - Search nodes per entry
     - Cycles per entry
     - Cycles for 256 entries
   * - Any
     - 1,576
     - 768
     - 36,592
     - 9.4 million (23 ms)
   * - No word turns uncorrectable during the add
     - 786
     - 384
     - 18,250
     - 4.7 million (12 ms)

The first row counts two searches of 384 reads and 384 probes, 40 other operations and 24
cycles per entry, and the second one search and 18 other operations.

``make test-ins`` checks every entry of every add in the unit testbench in two ways. The
operation, node and own cycle counts, with the waiting cycles left out, are checked against
the first row. The whole time of the entry is checked against the sum above for the
operations, nodes and searches the entry really had, with a port model that follows the
engine's slots and a scrubber that takes every slot the arbiter allows it. The testbench
prints the largest entry and the entry closest to its bound. Near a full table, an entry
that ends in the stash has run one full search of up to 769 operations, so a large policy
added then can take millions of cycles, and software must allow for that in its command
time-out.

The SA side
===========

Three units hold the SAs. sme_sad is the SA hash, which maps an inbound key (VRF, family,
outer destination, SPI) to an SA index. sme_seq keeps the state of every SA and runs two
pipelines over it, the SA check pipeline for SA lookups and the SA update pipeline for
everything that changes a row. sme_life holds the SA limits, and the limit compares and
lifetime events sit in the update pipeline.
sme_seq_cmd runs the SA commands as short sequences of operations on the other two.

.. code-block:: text

   sa_req ----> sme_sad ----- hit -----> sme_seq check pipeline -----> sa_res
                 ^   ^                                                   |
                 |   +------------ result handshake (valid, ready) -----+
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
the credit counter for the 32-entry result queue and watches the result handshake at the block
port (``sa_res_valid_o`` of sme_seq and ``sa_res_ready_i``) to count the credits back. A
result that leaves in cycle t returns its credit in the same cycle, so a full queue takes a
check again in t + 1. The result valid comes from the head register of the result FIFO in
sme_seq, and both signals end in the credit counter of sme_sad, so neither unit gets a path
from an input to an output. The hash, the read of both ways and the slot match take 8 cycles
(``SadLatency``), after which the hit carries the SA index, not
found or uncorrectable. sme_seq then reads the SA's row in the check replica (state,
generation, owning policy, window top T and the 256-bit map), infers the high half of the
number and tests the window. The replica is built of row groups (see Row-grouped RAMs), so the
row comes back three cycles after the hit. The inference and the window test take two stages
each, because their 64-bit compares are split into 32-bit halves to fit the clock. The verdict
waits in a delay line and is pushed so that it is valid 24 cycles after acceptance, the same
latency as a classifier lookup.

The SA hash has two cuckoo ways of 5-slot buckets, each slot with its own SECDED code. It is
read in every cycle, so each way is a ping-pong pair of single-port copies. Lookups read copy
0 in even cycles and copy 1 in odd ones, and maintenance reads and writes each copy in its
free cycle, copy 0 first, so a lookup never sees a copy go back to an older value. An insert
first searches a move path of up to 64 moves without writing, then executes it from the free
end backwards, writing each key's new place before clearing the old one. A lookup in flight
therefore never misses a key that is being moved. An insert with no path changes nothing and
is refused. The answer of an insert or delete leaves once its last write has landed in both
copies.

The maintenance engine is sme_sad_mnt, which holds the operation's state machine, the path
search and the write-back. Its reads go through sme_sad_mnt_read, which registers the raw
rows, decodes them and sorts every slot into the classes the decisions need (matching key,
owned by the operation's index, free, and movable on the current search step). The same
module reports the first uncorrectable slot of each read. Its raw row and ECC registers are
``sme_sad_bucket_stage``, the same module that the lookup uses for its bucket reads.

The update pipeline
-------------------

sme_seq owns the SA state master, a two-port RAM with one read and one write a cycle, and the
write port of the check replica. One operation a cycle reads its row, takes the newer value
from every older operation on the same SA whose write lands after that read, computes, checks
the limits and writes the master back, and the replica as well for an inbound SA.
The operations follow a 16-cycle schedule tied to the classifier wheel.

.. list-table:: Update slots in 16 cycles
   :header-rows: 1

   * - Slots
     - Wheel phase
     - Used by
   * - 12
     - 0 to 2
     - outbound allocations, which cannot wait
   * - 2
     - 3
     - commits
   * - 1
     - 3
     - SA commands (slot 7)
   * - 1
     - 3
     - the SA scrubber (slot 15)

Commits also take every allocation or command slot that is left unused, so with both
selector channels at full rate they still get 2 cycles in 16. Until ENGINE_SYNC after a
reset every commit is answered ``STALE``.

The master is a ``sme_ram_1r1w_groups`` with four tile rows to a group. An operation takes
one stage a cycle, counted from its issue cycle I.

.. list-table:: Update pipeline stages
   :header-rows: 1

   * - Cycle
     - Register
     - Work
   * - I
     - (issue)
     - slot choice, master read address into the group copies
   * - I+1
     - ``read_q``
     - tile read, a refused allocation is dropped, and the far forward sources move on
   * - I+2
     - ``fetch_q``
     - tile output, group row mux, sme_life reads the limits
   * - I+3
     - ``ram_q``
     - group register, join mux, compares against the far forward sources
   * - I+4
     - ``decode_q``
     - SECDED decode, far source folded in, compares against the near forward sources
   * - I+5
     - ``compute_q``
     - near forward mux and compute, limit compares
   * - I+6
     - ``write_q``
     - master and replica writes enter their trees, answers and events

A write made at I+6 is in the master's tiles at the end of I+6+W, where W is the
master's write latency (2 at full size, 1 at the quarter size). A younger operation issued d
cycles later reads the tiles at I+d+1, so it sees the write only when d is at least 6+W.
Every operation from 1 to 5+W cycles older is therefore a forward source, 7 of them at full
size. The compute stage keeps the mux it had before the master was grouped. It chooses
among the op in the write stage and the three behind it, which are compared in the ECC
stage and selected one-hot. The older sources, 5 to 5+W cycles back, sit in the history
registers behind the write stage. They are compared with the op in the group register stage,
and the ECC stage takes the youngest match in place of the decoded word. The youngest match
always wins, so the compute stage sees the row as every older operation left it.

.. list-table:: Forward sources of an operation d cycles younger
   :header-rows: 1

   * - d
     - Where the older op is when the younger one computes
     - Compared in
     - Selected in
   * - 1
     - write stage (its row with the event taken this cycle)
     - ECC stage
     - compute stage
   * - 2 to 4
     - history entries 0 to 2
     - ECC stage
     - compute stage
   * - 5 to 5+W
     - history entries 3 to 3+W
     - group register stage
     - ECC stage

An uncorrectable row travels with its flag through every source, so an operation behind
one that read it still answers ``ERROR`` or ``STOPPED`` and writes the row as poison. A
scrub is an operation like the others and takes the forwarded row, so its write-back never
undoes a write that landed between its read and its own write.

A commit is answered only once its writes have landed in the master and the replica, 2
cycles after the write stage at full size, so a check accepted after the response sees it.
A command is answered in the cycle after that. Note that the first event of a commit is
still posted from the write stage, up to 2 cycles ahead of the commit's answer.

The initialization sweep writes one row a cycle through the same write trees and ends, as
the specification requires, in the cycle after its last row. Its last rows land up to two
cycles later. A commit or command taken in the first cycle after the sweep is issued in the
next cycle and reads its row one cycle after that, when every sweep write has landed.
``seq_same_sa`` takes a commit and SA_OP_READ on the last row in that first cycle.

The compute stage and the forward mux in front of it form the loop that sets the clock, so
we keep subtraction out of it. A commit number arrives with its window position, S+255 and
S-255 already worked out, which leaves 64-bit compares against the window top T. The limits
arrive the same way, as bounds that sme_life has worked out a stage earlier (see Lifetimes and
events). sme_life reads the limits table with the operation in ``fetch_q``, a stage after the
master's tile read, so that its bounds meet the operation in the compute stage.
``make test-seq-sim-seq_same_sa.1`` brings two operations on one SA to every distance from 1
to 7+W.

Outbound allocation
-------------------

The master read takes two cycles more than a flat array, and the allocation path has no
spare stage, so sme_act asks for a sequence number a cycle ahead. At c+16 it offers the SA
handle from its action ECC register (``resolve_row_q``, the copy of the lookup's epoch) for
every outbound lookup with a hit and action protect. The update pipeline issues the ask at
once, in wheel phases 0 to 2. At c+17 (``AllocStage``) the result rules have been applied,
and sme_act keeps the ask for every outbound result with reason ``MATCH`` and action protect.
An ask that is not kept (an uncorrectable action row, an ECC error of the lookup) is dropped
in the update pipeline's read stage, before it can spend a number. The answer comes back
exactly 5 cycles after the keep (``AllocLatency``), from the write stage at c+22, and is
merged into the result on its way into the last delay stage, so the result is still pushed
at c+23.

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

Packets and bytes are counted at an outbound allocation and at an accepted inbound commit. A
soft limit posts ``SA_SOFT_LIMIT``, and a hard limit stops the SA and posts ``SA_HARD_LIMIT``.
Events go to the event input of sme_csr. The row records an event as reported only in the cycle
the completion and event queue takes it, so an event that the queue drops is raised again by the
next operation on the row or by the scrubber's next visit.

sme_life holds the limits table. An op reads its SA's limits in the stage after the master's
tile read (``fetch_q``), and in the ECC stage sme_life turns each limit into a bound for the op,
the limit less the step the op would add. The step is one for packets and the packet length for bytes. For the sequence number it is
one for an allocation, which issues the number after the row's, and zero for a commit. A bound
below zero is taken as zero, and a limit of 0 turns its compare off. The bounds reach the compute
stage from a register, and sme_seq_reach in the update pipeline compares the row from the
forward mux with them, so each compare is a plain 64-bit magnitude compare. A commit leaves the
top at the higher of T and its own number, so its number limits are reached when either one
reaches the bound. For example, with a hard byte limit of 2,000, an allocation of 950 bytes has
the bound 1,050 and stops an SA that has counted 1,100 bytes.

The compares stay in the compute stage, and their result is never registered. Take a hard packet
limit of 100 and a count of 99. Allocation A crosses the limit in the compute stage in cycle t,
and allocation B on the same SA computes in t+1 from A's row, forwarded from the write stage.
B is refused only because A's stop is already in that row. With the flag registered, A's row
would be written unstopped and B would be answered with number 101. ``seq_limit_pairs`` in
``make test-seq`` runs this case, and soft, hard and byte limits crossed by allocations and by
commits in consecutive cycles. sme_life and sme_seq_update meet only through flops. Every
output of sme_life comes from a register, and sme_seq_update sends it only its own registers
(the ops in the read and ECC stages and the held command).

The event port (sme_seq_event) sits in the write stage of the update pipeline. It can post one
event a cycle, and the row is written in that same cycle. When an op owes more than one event,
we post the first (soft before hard before exhausted) and, if the queue takes it, hand the row
to an 8-entry FIFO. The pipeline then issues an event op (``UPD_EVENT``) on that row. It reads
the row like any other op, forwarding included, and owes whatever is still crossed and not
reported, so it posts the next event and records it in its own write. An op that still owes
more after that queues its row again. The take comes back in the cycle of the offer and is
added to the row in the master write and in the copy forwarded to the op behind, so that op
never posts the same event again.

The take has to be known in the offer cycle. Suppose op A offers ``SA_SOFT_LIMIT`` in its write
stage in cycle t while op B on the same SA forwards A's row. Were the take known only in
t + 1, A would either have written the event as reported before knowing that it was dropped,
so that no rekey event is ever raised, or not, so that B offers it again and it is queued
twice. The event port therefore only offers. It drives the event (``evt_o``), the one-hot
choice (``post_o``) and whether more stays owed (``more_o``), all from its write-stage flops.
sme_seq_update applies the answer of sme_csr, which comes from flops there (see Control path).
It ORs ``post_o`` into the written row's reported flags when ``evt_ready_i`` is high, and pushes
the row into the FIFO when the event was taken with more owed or when ``evt_yield_i`` says that
it gave way.

Event ops take any cycle that no allocation, command, scrub or commit wants, and they also
take the command slot. We give them that slot when no command waits, and every other one when
a command does (``event_turn_q`` remembers who had the last one), because under a commit
stream that never pauses there is no free cycle at all. An event op posts its event six
cycles after it issues. Two command slots after its row was queued would come too late for
the bound of 37 cycles in the specification, so an event op that a command has just passed
(``event_passed_q``) takes the next scrub slot, 8 cycles after the command slot. An event op
therefore issues within 24 cycles of its row being queued and posts within 30. The scrubber
then visits its next row 16 cycles later, which happens at most once per command slot and
only while events wait. Commits keep their two slots, and a command waits at most one extra
round.

For example, an outbound SA with soft and hard packet limits of 2 gets its second allocation
answered in cycle t, with ``SA_SOFT_LIMIT`` posted and taken in t. With the selector and
commit channels busy, the event op issues in the next command slot, at most 16 cycles later,
and posts ``SA_HARD_LIMIT`` five cycles after that. ``seq_event_bound`` in ``make test-seq``
measured gaps of 6 to 21 cycles, from the first offer of ``SA_SOFT_LIMIT`` to the take of
``SA_HARD_LIMIT``, with allocations in every slot and commits always waiting, with and
without SA commands back to back.

An event op changes nothing but the reported flags, so it never writes the check replica and
skips the limits table. A row that is deleted or reused before its event op sees a fresh
state, owes nothing and posts nothing. When the first event is not taken we do not queue the
row, because a full queue would then be asked again every few cycles and ``EVENT_DROPS``
would count every attempt. Those events wait for the row's next op or scrub visit.

An event can also give way to an error log event at the event merge (see Control path). It
was then neither queued nor dropped, so nothing counts it, and we treat it like a taken event
that leaves more owed. sme_seq_update pushes the row into the same FIFO on ``evt_yield_i``,
whatever the queue's room in that cycle, and the next event op raises it again within 37
cycles. The row was never marked, so the event op finds the event still owed. This costs the
event at most one more trip through the FIFO, because the merge lets an error log event win
only once per event. ``seq_event_yield_full`` in ``make test-seq`` offers a soft-limit event in
a cycle with no room and the log's turn, and checks that it is raised again and queued once.

Initialization and errors
-------------------------

sme_tss, sme_act, sme_sad and sme_seq each run their own sweep after reset, and sme_seq ends
the block's sweep. Its flop ``init_done_q`` rises with the last row of its own sweep, once the
other three (``peer_done_i``, their AND in sme_top) were done in the cycle before. The sweep's
last rows are still in the write trees of the master and the replica then, for up to two
cycles, which the first operation after the sweep never sees (see The update pipeline). The
block's ``init_done`` is therefore a flop, and the SA and commit channels take their ready from it with
no path from an input port. The SA table is the deepest in every build (4,096 rows in the
quarter builds against 1,024 policies), so the other sweeps end first and this costs no cycle.
Were another sweep to end later, the block's sweep would end in the cycle after it.

An uncorrectable slot in a lookup's SA hash buckets gives verdict ``ERROR``. An uncorrectable
replica word gives ``ERROR`` for that check only, and the next scrub of the row rewrites it
from the master. An uncorrectable master word stops the SA, and the allocation or commit that
read it is answered ``SA_ERROR`` or ``ERROR``.

The SA hash has a scrubber of its own, sme_sad_scrub. It earns one visit every 64 cycles and
runs it while the maintenance engine is idle, holding the engine off for the 9 to 11 cycles a
visit takes. A visit therefore never falls between the read and the write of an insert, move
or delete, and the SA channel is not touched at all. A visit reads one bucket row of both ways
from copy 0 and then from copy 1 through the maintenance ports. It rebuilds each way's row
from the corrected slots of copy 0 and writes it to both copies when either copy differs from
it. A slot that is uncorrectable in either copy is written as the poison pattern in both, so
it stays uncorrectable and still counts as occupied. A slot whose two copies decode to
different data is poisoned the same way, because we cannot tell which copy is right. Up to
15 visits missed while the engine is busy are kept as credits and made up later.

The SA update pipeline scrubs one row in its scrub slot of every 16 cycles: the master row is
read, corrected or poisoned and written back, the replica row is rewritten from it, and the
limits word is read and checked. The limits table is built as two banks, even SA indices in
one and odd in the other. A corrected or poisoned limits word goes back in the first cycle in
which no op reads its bank, and the scrub op of the next row always reads the other bank, so
the correction never needs a scrub slot of its own. Each bank is a single row group
(``LimitsGroupRows`` is 8, and a bank takes one tile row of ``fakeram7_2048x39`` in the quarter
builds and four at full size), so its reads keep the one-cycle latency that the stage plan needs
and its writes land at once. sme_life stops elaboration for a bank of more groups.

.. list-table:: Scrub passes in gw4
   :header-rows: 1

   * - Tables
     - Pass
     - Measured
   * - SA hash, each way and copy
     - 2,048 visits x 64 cycles = 131,072 cycles (328 us)
     - 131,071 to 132,095 cycles in ``make test-sad`` (``sad_scrub``, a correctable error in
       every bucket of both copies, a lookup every cycle, polled every 1,024 cycles)
   * - SA state master and check replica
     - 16,384 rows x 16 cycles = 262,144 cycles (655 us)
     - 262,144 cycles in ``make test-seq`` (``seq_rate``, allocations in every slot and
       commits always waiting, polled every 64 cycles)
   * - SA limits
     - 262,144 cycles, whatever the errors
     - 262,208 cycles in ``make test-seq`` (``seq_scrub_all``, a correctable error in every
       row of all three tables, allocations in every slot, polled every 64 cycles)

Every uncorrectable word found goes to the error log as a report on ``err_*``, one a cycle
per unit. sme_sad reports the first bad slot of every lookup (way 0 before way 1, lower slots
first) and of every maintenance read, and the scrubber reports every bad slot of both copies.
The three sources (lookups, maintenance engine, scrubber) share the unit's report merge
described below. sme_seq reports master rows met by any update op,
scrub included, replica rows read by a check whose key was found, and limits words read by
allocations, commits and scrubs.

sme_act, sme_sad and sme_seq each pass their three report sources through one
sme_ecc_report_merge. It gives every source a flop FIFO of 4 reports and takes the waiting
sources in turn, one report a cycle, into a register that drives the unit's ``err_*`` port.
A report that finds its FIFO full is dropped, and the merge puts the number dropped in that
cycle on ``drop_count_o``, which sme_csr adds into ``ECC_REPORT_DROPS``. A burst of up to 4
reports per source therefore always gets through, and a source that reports alone is drained
as fast as it reports. Dropping is still harmless for the log's addresses, because the word
stays bad and is reported again, but it is now counted, so software can tell how far off the
repeat counts are.

A slot that goes bad in one copy only shows up on half of the lookups of its buckets, and the
address says which copy. Until the scrubber visits it, an insert or delete that reads the good
copy writes that copy's data back to both, which silently repairs the slot. The lookup
reports made before then are still in the log.

Errors
======

Every RAM word, every stash entry and every queue entry carries a Hsiao SECDED code from
the shared codec in ``rtl/ecc``. A single-bit error is corrected inline. A lookup that
reads an uncorrectable word anywhere in its 16 buckets or the stash returns discard with
reason ``ECC``, because the bad word could have been the one that matched. The poison
pattern is a code word that always decodes as uncorrectable. Maintenance never moves or
re-encodes an uncorrectable entry. Only SLOT_CLEAR frees a bank or stash slot, and only a
write that does not read the word first (``WRITE_ROW``, a counter clear, a descriptor write)
repairs a row of sme_act.

The SECDED codec
----------------

The code words carry the data in their low bits and the check bits on top. Every column of the
parity-check matrix has odd weight of at least three, so a single error gives an odd syndrome
and a double error an even, nonzero one. ``sme_ecc_pkg`` builds the columns as constants from
the lightest weight class up. The columns of the last, partly used class go onto the least
loaded rows, which keeps the XOR trees of the check bits even.

The decoder (``sme_secded_dec``) is one combinational stage with a balanced XOR tree per check
bit. A syndrome equal to a data column flips that data bit, one equal to a unit vector marks an
error in a check bit, and any other nonzero syndrome is uncorrectable. Odd syndromes that match
no column, from three or more errors or from the poison word, are therefore reported as
uncorrectable rather than miscorrected. A word of two segments is uncorrectable when either
segment is, and corrected when either segment was.

The poison word has zero data bits and its check bits set to the heaviest odd pattern that is
no column of the code. Its syndrome matches no single error, and one more flipped bit makes the
syndrome even and nonzero, so a poisoned word stays uncorrectable after a further single-bit
error. A code of full length has no unused odd pattern, and its poison word sets check bits 0
and 1 instead. That word is detected as a double error but is not proof against a further flip.

Bank and stash scrubber
-----------------------

``sme_tss_scrub`` walks every bank row and then the stash, one maintenance operation at a time,
and starts again from row 0. An operation reads one row of all 16 banks, or the whole stash,
and writes corrected words back and poison over uncorrectable ones within the same operation.
No other write can therefore fall between its read and its write-back. The uncorrectable words
of an operation are reported one a cycle, lowest word first, and the scrubber asks for its next
operation once they are all out. The walk starts when the init sweep is done. Under full
lookup load, a pass over the 256 bank rows and the stash of gw4 took 13,370 cycles with the
inserter asking in every cycle and 3,092 with the inserter idle (``make test-tss``,
``tss_scrub_pass``).

Policy table scrubber
---------------------

sme_act keeps four tables indexed by policy id: the action table (both epochs' copies of a
policy in one code word), the policy counters (packet and byte counter in one word), the
policy descriptors and the presence words (see Repairing an action row). Their scrubber sits
in sme_act_maint next to the maintenance port and walks the ids in order, one row of all four
tables per step. A step reads the descriptor in the cycle it starts and the action row, its
presence word and the counter row in the next cycle, which has to be a free slot, one with no
lookup at the read stage. The scrubber therefore never takes a lookup's
action read, and when a maintenance op wants the same slot the op goes first.

The counter row is read by a scrub op that runs down the counter pipeline in sme_act_counter
like an increment. When the word it read was flawed, the op writes its row back at its write
stage, with the forwarded value if an increment or a clear of the row is still in flight.
Being one more op in that pipeline, it is ordered with every increment and cannot lose one.

The action row and the descriptor are decoded a few cycles after the read. A corrected word
is written back re-encoded, and an uncorrectable one is overwritten with the poison word
unless it holds the poison word already. The action write-back waits for a free slot of its
own. If maintenance writes the same row after our read (WRITE_COPY or RETIRE for an action
row, DESC_WRITE for a descriptor), we drop the write-back, because the new word is correct
and ours would bring the old one back. The step ends once both write-backs are done or
dropped. We run one step at a time, so only one row has to be compared against maintenance
writes.

Other readers poison too. In the counter pipeline an op that reads an uncorrectable row and
does not rewrite it (only a clear does) writes the poison word at its write stage. That write
is kept out of the forwarding, because an op that read the old word finds it uncorrectable
anyway. A lookup or a maintenance op that reads an uncorrectable action row or descriptor that
is not poison yet hands its row to the scrubber, which keeps one such row and drops any
further ones until it has taken it. The scrubber reads that row ahead of its walk, without
reporting it a second time, and poisons it through the same write-back as above. We go this
way because a lookup has no write slot, and reading again makes sure that we never poison a
row that maintenance has just rewritten. A row that was dropped is poisoned by the next pass.

.. list-table:: Uncorrectable words reported by sme_act
   :header-rows: 1

   * - Table
     - Found by
   * - 2 (action)
     - lookups, READ, WRITE_COPY and RETIRE, the scrubber
   * - 3 (counter)
     - lookup increments, COUNTER_READ and COUNTER_CLEAR, the scrubber
   * - 4 (descriptor)
     - DESC_READ, the scrubber
   * - 11 (presence)
     - READ, WRITE_COPY and RETIRE, the scrubber

Every table has one read port, so each finds at most one word a cycle, but several tables can
find one in the same cycle. The action and counter tables are a source each of the unit's
report merge (see Initialization and errors under The SA side), and the descriptor and
presence tables share the third, so a source can find up to 4 words while the others report
and lose none.

Repairing an action row
-----------------------

A poisoned action row would stay poisoned for good if every writer had to read it first, so
sme_act_maint has one op that does not read: ``WRITE_ROW``. It writes the row whole, with the
given copy in the requested epoch and an absent copy carrying the same generation in the
other. A lookup that hits an absent copy fails closed with ``ECC``, so the committed epoch
keeps discarding until the COMMIT's retire copies the new copy over it, and nothing is
reported any more because the word is correct. The scrubber sees the write like any other
maintenance write to its row and drops a write-back it may have pending.

In sme_ins the policy engine sends ``WRITE_ROW``. When the first read of POLICY_MODIFY or
POLICY_DELETE finds the row uncorrectable, we skip the row's presence check and take presence
from the id's presence word (below), run the descriptor read, SA handle check and entry walk as
usual, and end with ``WRITE_ROW`` in place of the copy write.
The generation comes from ARG2, because the row's own is lost. SLOT_CLEAR of an action or
counter row also runs in the policy engine, since it owns the act port. It reads the row first
to refuse a correct one with ``NOT_POISONED``, then sends ``WRITE_ROW`` with an absent copy or
the counter clear.

A repair leaves the committed copy absent, so the retire could not tell a repaired delete from
a policy added and deleted in the same batch, which keeps its generation. We keep two marks in
the action row itself (``row_mark_t``), which ``WRITE_ROW`` takes from the request. ``repaired``
says that a repair of the staged batch wrote the row, and ``held`` that the policy is present
although its copies are absent. Because the marks sit in the row, the retire sees them on the
journal's ids and on the walk over every id alike, so an overflowed batch frees a repaired
delete like any other. The retire of a COMMIT frees a repaired row that ends absent with the
next generation. It writes that generation into the new copy and then sends ``RETIRE``, which
copies it over the old one and clears both marks. The retire of an ABORT clears ``repaired``
only, so a row whose repair was aborted stays held with both copies absent. We call it a lost
row. Its committed copy is gone, so lookups of the policy fail closed on the absent copy, and
nothing is reported because the word is correct. The policy engine takes POLICY_DELETE and
POLICY_MODIFY of a lost row as repairs and refuses POLICY_ADD of any marked row with
``ID_IN_USE``. The walk over every id can meet lost rows that the batch did not touch, and
their ``RETIRE`` keeps the hold, because only ``repaired`` releases it.

Presence was in the unreadable row, so we keep it a second time where a repair can read it
whatever the row and the tables hold: a presence word per id, two bits, one for each epoch, in
its own RAM beside the action RAM in sme_act (``sme_act_presence``), under its own SECDED
code. It says what the row says about presence: a copy that is present, or the hold, which
covers the committed epoch always and the staging one unless a repair of the batch wrote the
row. sme_act_maint writes the word with every write of the row through the maintenance port
(WRITE_COPY, WRITE_ROW and RETIRE, and the initialization sweep), from the row it writes and
the epoch of the write, and reads it with every maintenance read of the row, so ACT_OP_READ
answers with the row, the word and an error flag for each. Lookups never read it. After a
retire the copies agree and the repaired mark is clear, so the word no longer depends on the
epoch. The WRITE_COPY of an id that the retire frees names the new epoch, so it leaves the
word as it was until the RETIRE a few cycles later rewrites it. We kept the marks in the row,
so every command on a readable row decides as it did, and the word only stands in for a row
that cannot be read. A readable row and a readable word always agree, which
sme_ins_policy_row checks as ``PresenceWordAgrees``.

The policy engine takes presence in the staging and the committed epoch (``ps`` and ``pc``)
from the row when it is readable and from the word when it is not. A repair of an
uncorrectable row whose word is uncorrectable too completes with ``ECC_ERROR`` before it
changes anything, because a guess could count a policy twice or free a present one. WRITE_ROW
sets ``held`` to ``pc``, so the hold keeps a policy that the committed epoch still has, and a
policy added in the same batch is not held. The present count that TUPLE_SET checks counts
every id whose row has a present copy or is held, which is every id with a bit set in its
word, and it moves only where that changes:

* POLICY_ADD, and POLICY_MODIFY with ``ps`` and ``pc`` both clear (a repair of a free id),
  count up.
* POLICY_DELETE with ``ps`` set and ``pc`` clear counts down at once. That is a policy added in
  the same batch, whether the delete is a repair or not.
* The retire counts down a row that was present or held before it and is neither after it.

For example, a repaired delete of a present policy whose entries SLOT_CLEAR removed reads
``ps`` and ``pc`` set from the word, so the row is held and the count stays, and the retire of
its COMMIT frees the row and counts it down. A repaired modify of the same policy leaves the
count alone. A repaired delete of a free id finds both clear, so the row is only marked
``repaired``, the count never moves, and the COMMIT still gives the id its next generation.
The repair of an unreadable row still runs the check pass of the entry walk, also for a
POLICY_MODIFY without a priority change (``search_o`` of sme_ins_policy_row), so that it fails
closed where an uncorrectable slot could hold one of the policy's entries, as the
specification says, but what the pass finds no longer decides presence. A row that is
uncorrectable when the retire reads it is skipped together with its word, so the word still
agrees with the count, and the repair that follows sets both right.

The scrubber reads the word in the same slot as the action row and writes it back with the
row: a single-bit error is corrected and an uncorrectable word is poisoned, and the row is
rewritten as it was beside it (as poison if it held poison). A maintenance write of the row
cancels both write-backs, because it rewrites the word as well. A maintenance read that finds
the word uncorrectable and not poisoned hands the row to the scrubber like an uncorrectable
row. Every maintenance read and scrub visit reports an uncorrectable word to the error log as
table 11 with the policy id as its address. The report merge of sme_act has three sources and
its drop count at the port two bits, so the presence words share the descriptor source instead
of taking a fourth. Descriptor and presence words are found only by one maintenance op and one
scrub step at a time. An op finds at most one of them and runs at least six cycles, and a step
finds its descriptor and its presence word in consecutive cycles and runs at least five. So at
most two finds meet in a cycle and at most three in any four cycles, and a presence find that
meets a descriptor find waits one cycle in a held report, which never has to hold two
(``OneHeldReport``). The word costs 6 bits per id, a RAM of 4,096 by 6 in the full-size
builds, which the macro wrapper builds from two ``fakeram7_2048x39`` macros (one in the
quarter-size builds).

The marks widen the row from 66 to 68 bits. It keeps its 8 check bits and still fits two
columns of 39-bit RAM tiles.

``act_row_repair`` in ``make test-act`` poisons a row under lookups, repairs it with
``WRITE_ROW`` and checks the results of both epochs. The top-level tests ``err_repair_modify``,
``err_repair_delete`` and ``err_repair_clear`` run the commands end to end. The marks are
checked by ``repair_big_batch``, ``repair_free_id`` and ``repair_abort`` in ``make test-ins``,
which compare them with the testbench's model after every command, and at the ports by
``err_repair_lost_row``. ``repair_cleared_entries`` repairs a present policy whose entries are
gone, by delete and by modify, and a free id by modify, and ``repair_presence`` a policy added
in the batch and a row whose presence word is uncorrectable too. Both check the count through
TUPLE_SET and every presence word against the model. ``act_presence`` in ``make test-act``
checks the word through writes, a hold, an abort and a commit, with the row and then the word
uncorrectable, and ``act_reports``, ``act_scrub_words`` and ``act_scrub_pass_time`` treat the
presence words as a fourth table.

A step takes 5 cycles when no lookups arrive, so a pass over all 4,096 rows takes 20,481
cycles. With lookups in three of every four cycles and maintenance ops back to back, a pass
took at most 40,628 cycles (102 us) over the four runs of ``make test-act``, against the
requirement of well inside 1 ms (400,000 cycles). The test measures a pass as the time between
two scrub reports of the same poisoned word.

Inside sme_ins and sme_act
==========================

Each module of ``rtl/ins`` and ``rtl/act`` opens with what it is for. This section holds what a
new colleague needs beyond that, module by module.

The inserter
------------

sme_ins_cmd runs one command at a time from sme_csr and posts its completion. It keeps the
batch mark, the count of present policies and the table-wide commands (TUPLE_SET, SLOT_CLEAR
of a classifier slot, COMMIT and ABORT), and hands the per-policy commands to the policy
engine. COMMIT flips the epoch, completes, and then holds every later command off until the
retire scan has finished. ABORT runs the same scan backwards before it completes. sme_ins
connects the engines. Only one of them is active at a time, so the maintenance and action
ports are plain one-hot muxes and the responses go to all of them.

The policy engine is sme_ins_policy with two submodules. sme_ins_policy_args takes the
command's fields from its argument words. sme_ins_policy_row holds the action row rules: it
judges the row that a command reads first (``ID_IN_USE``, ``NO_POLICY``, ``NOT_POISONED``, a
repair, or the next step), keeps what the row said, builds the row write that ends the
command (WRITE_COPY, or WRITE_ROW for a repair, see Repairing an action row) and gives the
change to the present count. sme_ins_policy is the sequence. It runs POLICY_ADD,
POLICY_DELETE, POLICY_MODIFY, POLICY_READ, COUNTER_READ and SLOT_CLEAR of an action or counter
row, the last because it owns the act port. A staging command reads its action row first,
reads the descriptor where it needs the stored selector or direction, checks the SA handle of
an outbound protect policy with the SA command engine, expands the selector through sme_r2p,
hands the entries to the placement engine (add) or the entry walk (delete, modify, rollback),
and writes the descriptor and the action row last. A delete or a priority change runs a check
pass of the walk over every entry before its write pass, and so does the repair of an
unreadable row.

The placement engine is sme_ins_place with sme_ins_search, sme_ins_tree, sme_ins_choose and
sme_ins_mnt_client. sme_ins_place takes each entry from the expander, probes it, and writes it
into the free slot that sme_ins_choose picks: the most specific tuple with a free slot in
either of its buckets, within it the bucket with more free slots (bank 2t on a tie), lowest
slot first. Without one it runs the breadth-first move search of Epochs, staging and retire:
the victims nearest the new entry are read and probed first until one has a free slot. The
path is executed from its free end backwards, once every search operation has returned, so
every moved entry is written at its new place before its old slot is reused. An entry with no
path among ``SearchNodes`` victims and ``SearchDepth`` moves goes to the stash, and one that
cannot go there either ends the policy with ``full_o``. sme_ins_search issues the reads and
probes of the nodes already in the tree ahead of the victim being worked on, up to
``SearchInFlight`` at once. It keeps the last bucket read, so one read serves every victim of
that bucket, tags each operation in a FIFO and keeps the probe results in node order in a
second FIFO, so the search finds the same path as one that waits for each operation.
sme_ins_tree keeps the nodes, which are the search queue too, and sme_ins_mnt_client the
request register of the maintenance port. The tree holds 384 nodes behind a 9-bit index, and a
read at an index past the last node returns zero. Such a read used to give x in simulation, and
synthesis was free to return any node there, which we think is what kept the proof of the routed
netlist from finishing (Layouts of sme_csr, sme_act and sme_ins). sme_ins_place_shadow is a simulation check only: a
record of the search per table slot, apart from the tree, that checks that no path returns to
a slot and that every move reads back the entry the search saw.

sme_ins_walk takes a policy's entries from the expander, probes each one and acts on every
slot that holds it exactly. A check pass only looks, and fails when an entry is missing while
a slot it could live in is uncorrectable. A clear pass empties the slots, and the epoch passes
rewrite the staging epoch's valid bit and priority. Entries past the limit, and all entries
after a failure, are taken from the expander without touching the tables.

sme_ins_retire waits until no lookup of the old epoch is left, then sends one retire per bank
row (all 16 banks at once) and one for the stash, then walks the journal of policy ids
that the batch touched (sme_ins_journal, 64 ids), or every id when the journal overflowed.
Each action row is read first. An id that the batch deleted, or that a repair in the batch
left absent, gets the next generation in its new copy, and then every row gets the action
retire, which copies that copy over the old one and clears the row's repair marks. ABORT runs
the same scans with revert set, which copies the committed epoch back over the staged one.
sme_ins_order ranks the tuples, most specific first, for sme_ins_choose.

The action unit
---------------

A best hit from sme_pri reads its policy's action row and counter row in the cycle after it
arrives, and the row is decoded and resolved (sme_act_resolve) against the lookup's own epoch
three cycles later. The result then waits in a delay line and is pushed into the result FIFO
of its channel so that it is valid 24 cycles after the lookup was accepted. An outbound
protect result asks the SA update pipeline for its sequence number on entering the delay line,
and the answer is merged into the result before the push.

sme_act_maint runs one maintenance op at a time. Action rows are read and rewritten, and
counter ops are issued, only in cycles when no lookup is at the read stage, which sme_act
tells it a cycle ahead. A rewrite keeps the other epoch's copy from the row just read, and a
row that read back uncorrectable is never rewritten, except by WRITE_ROW, which does not read
(see Repairing an action row). The descriptor RAM belongs to this port alone. The scrubber in
the same module is described under Policy table scrubber.

sme_act_counter reads a row at stage 0, computes at stage 3 and writes at stage 4, so a read
misses the writes of the four ops before it. Stage 3 therefore takes its operand from the
youngest of those that changed the same row, including ops that have already written, which
is why their results stay in three shadow stages behind the write. Command reads and clears
run through the same pipe, so no increment is lost or counted twice around a clear, and scrub
ops write back a flawed row like any other change, so they never undo an increment.

sme_act_presence holds the presence words (see Repairing an action row). It takes the same
maintenance and scrub accesses as the action RAM, but no lookup reads, and its reads are
decoded on the same cycles as the action row beside them.

Control path
============

sme_csr holds the AXI4-Lite slave, the registers, the 64-entry command queue and the
64-entry completion and event queue, both in RAM with SECDED. Its sequencer pops one
command, checks its fields, runs it locally (NOP, codes decided by the field checks), in
sme_ins (policy commands) or in sme_seq_cmd (SA commands), and queues exactly one completion
before it pops the next. Datapath events may use only 63 entries of the queue, so a
completion always finds room. The interrupt is a registered OR of the enabled status bits.

The AXI4-Lite slave (``sme_csr_axi``) catches the write address and the write data in registers
of their own, so they may arrive in either order or together, and writes the register in the
cycle both are held. A read samples the register file in the cycle after its address was
taken. One write and one read are in flight at a time. The ready outputs are gated with the
reset, so no transfer is taken in reset, and one offered in the first cycle after it is taken
at once.

``sme_csr_check`` decodes the command and makes every field check that needs no table state,
in the order of the command tables, so the first check that fails gives the code. NOP and
unknown opcodes are answered there too. The checks that need table state are made by sme_ins
and sme_seq_cmd.

The completion and event queue (``sme_csr_evq``) has one write port into its RAM FIFO, while a
completion and an event can arrive in the same cycle. A two-entry stage sits in front of the
FIFO. Entries go into the stage in the order they are taken, a completion ahead of an event of
the same cycle, and the stage writes its oldest entry into the FIFO in every cycle. A
completion that finds the stage empty is written into the FIFO in the cycle it is taken.
Events always pass through the stage, which keeps the path from the event merge out of the
encoder and the RAM write.

A completion is taken whenever the FIFO and the stage together hold fewer than 64 entries.
The stage passes one entry on in every cycle and takes at most two, so it always has a slot for
the completion, and the event of the same cycle gets the next slot if there is one. With two
entries already staged there is none, and we drop the event rather than hold the completion.
The first version held the completion instead. Its proof showed that with an event in every
cycle the completion then waits until events have filled 63 entries, or for as long as pops
keep pace, and the command sequencer stalls all that time. A deeper stage would not help,
because an event in every cycle plus the completions is more than one write port can take.

The event sources already cope with a drop. ``sme_seq`` marks a limit event as reported only
in the cycle the queue takes it, so a dropped one stays owed and the row's next operation or
scrub visit raises it again. The error log lets its event go when it has the cycle and keeps
its log entry, so the drop costs only the event, and ``EVENT_DROPS`` counts it as it counts a drop for
a full queue. A drop for a full stage needs an event in every cycle from one completion to
the next. ``evq_event_stream`` in ``make test-top`` drives that case.

The answer to an event source must not depend on the offers of the same cycle, because it
crosses into sme_seq, whose write stage uses it at once (see Lifetimes and events). The queue
therefore works out the event's room a cycle ahead into two flags, ``room_alone_q`` for a
cycle without a completion and ``room_with_cpl_q`` for a cycle with one, from the occupancy and
stage count that the cycle will leave:

.. list-table:: Event room flags
   :header-rows: 1

   * - Flag
     - Set when the next cycle's entries held number
     - and its stage count is
   * - ``room_alone_q``
     - fewer than 63
     - any
   * - ``room_with_cpl_q``
     - fewer than 62
     - below 2

``evt_ready_o`` picks one of them with the sequencer's completion valid, which is a decode of
its state register, so it equals the rule of the specification in every cycle (assertion
``EventRoomExact`` and the ``evq`` proof). The flags are reset to 0 and set at the first edge
after reset. No source can offer before then, since every source comes out of the same reset.
``cpl_taken_o`` depends on the occupancy compare alone, and the write mux is selected by a
decode of the stage count.

Limit events from sme_seq and ``ECC_UNCORRECTABLE`` events from the error log meet in
sme_ecc_evt_merge, which sits in sme_csr in front of the queue. sme_seq writes a limit event's
reported flag in the cycle it posts the event, so it cannot hold one. The merge gives sme_seq
the cycle by default, and the error log, which holds its event anyway, takes any cycle
without a limit event. When the log's event has lost a round, the flop ``log_turn_q`` gives
it the next one, so it waits at most one cycle and the log posts at least one event every
two cycles. The limit event of that cycle gives way, which sme_seq learns from ``evt_yield_i``,
and it is raised again as described under Lifetimes and events.

The turn is chosen a cycle ahead, so both answers come from flops:

.. list-table:: Event answers of sme_csr
   :header-rows: 1

   * - Port
     - Receiver
     - Logic
   * - ``limit_evt_ready_o``
     - sme_seq (``evt_ready_i``)
     - ``evt_ready_o`` of the queue AND NOT ``log_turn_q``
   * - ``log_evt_turn_o``
     - the error log (``evt_turn_i``) and sme_seq (``evt_yield_i``)
     - ``log_turn_q``

The log's event goes on its turn or in a cycle without a limit event, queued or dropped.
The merge cannot tell the log so, because that grant would pass from its limit input to an
output. The log instead takes the limit offer itself (``evt_contend_i``) and clears the owed
flag when ``evt_turn_i`` is high or ``evt_contend_i`` is low, the same condition the merge uses
to pass its event. A limit event offered on the log's turn is not taken even when the queue
has room, and a log event on its turn is passed to the queue whatever the limit side offers.

We looked at giving the log's event its turn only against first events, so that the events of
event ops never give way and the 37-cycle bound stays as it was. The log's wait would then
depend on how many event ops run back to back, which has no small bound, so we kept the
simple turn and restated the limit event bound instead (specification, Lifetime events).

For example, with limit events posted in cycles t, t + 1 and t + 2 and a new log entry
offering its event in cycle t, the limit event of t is queued in t, the log's event in
t + 1 and the limit event of t + 2 in t + 2. The limit event of t + 1 goes back to the
event op FIFO and is queued a few cycles later, or within 37 cycles under a commit stream
that never pauses. ``err_merge_meet``, ``err_merge_full`` and ``err_merge_clear`` in the
error tests show these rounds at the ports.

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
     - 4,096 x 68 plus code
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
     - 1RW, two banks
     - 2 x 8,192 x 394

The SA tables add about 21 Mbit. Tiled from the kit's small two-port register files, the
master and the replica need over 1,900 macros at full size, and the gw4 synthesis counts
2,256 macros in all (``make synth``). Placing that many is a floor-planning problem that
layout has not been tried against.

Row groups of the SA tables
---------------------------

The SA state master is built as row groups by ``sme_ram_1r1w_groups`` (see Row-grouped RAMs
below), with eight tile rows of ``fakeregfile_128x64`` to a group. Its read latency is 3 in
every build, which the update pipeline's stage plan is built around, and its write latency
follows from the number of groups. The check replica is still a flat ``sme_ram_1r1w`` in
this version. Its figures below are those of ``ReplicaGroupRows`` in ``sme_seq_pkg``, which
the commit answer already waits for. The limits table has at most four tiles of
``fakeram7_2048x39`` in a column per bank, so it stays flat.

We chose eight tile rows to a group rather than four because of the sweep. The
specification fixes the sweep at one cycle per row, and the first operation that can read a
row after it does so two cycles after the sweep ends. A write tree of three levels (four rows
to a group at full size) would land the sweep's last row a cycle too late, while two levels
land it in time. ``sme_seq_ctrl`` stops elaboration when the trees are deeper than that.

.. list-table:: Row groups at the quarter size (4,096 SAs) and full size (16,384 SAs)
   :header-rows: 1

   * - Table
     - Size
     - Tile rows x columns
     - Tile rows per group
     - Groups
     - Read latency
     - Write latency
     - Longest wire of a stage, in tile rows
   * - SA state master, 513 bits
     - quarter
     - 32 x 9
     - 8
     - 4
     - 3
     - 1
     - 16
   * - SA state master
     - full
     - 128 x 9
     - 8
     - 16
     - 3
     - 2
     - 64
   * - SA check replica, 377 bits
     - quarter
     - 32 x 6
     - 8
     - 4
     - 3
     - 1
     - 16
   * - SA check replica
     - full
     - 128 x 6
     - 8
     - 16
     - 3
     - 2
     - 64
   * - SA limits, 394 bits, each of 2 banks
     - quarter
     - 1 x 11
     - (flat)
     - 1
     - 1
     - 0
     - 1
   * - SA limits, each of 2 banks
     - full
     - 4 x 11
     - (flat)
     - 1
     - 1
     - 0
     - 4

The wire lengths are counted along one stack of the groups, with every driver in the middle
of the rows it reaches, and were not taken from a layout. The longest wire of the master and
the replica is in the read path, from the issue logic to the farthest group's address copy
and from the farthest group register to the join, half the stack in each case. The write
tree is shorter: at full size its first level reaches 48 tile rows and its group registers 12,
and a group register drives only the 8 tile rows of its own group. At the quarter size the
group registers are the tree's only level and reach 12 tile rows. A layout that folds the
stack into several columns shortens all of these.

Common blocks
-------------

Every RAM sits behind one of three wrappers in ``rtl/common``. In ``sme_ram_1rw`` and
``sme_ram_1r1w`` the read data is registered and held until the next read, and a write leaves it
alone.

.. list-table:: RAM wrappers
   :header-rows: 1

   * - Wrapper
     - Ports
     - Read data
     - Macro tiles
   * - ``sme_ram_1rw``
     - one read or one write a cycle
     - next cycle
     - ``fakeram7_256x256`` or ``fakeram7_2048x39``, whichever gives less macro area
   * - ``sme_ram_1r1w``
     - one read and one write a cycle
     - next cycle, the old word when the row is written in the same cycle
     - ``fakeregfile_128x64``
   * - ``sme_ram_pingpong``
     - a lookup read every cycle and a maintenance port
     - next cycle for a lookup, with ``mnt_rvalid_o`` for maintenance
     - two ``sme_ram_1rw`` copies

A caller of ``sme_ram_1r1w`` that needs the word written in the same cycle must forward it
itself. The wrappers use the tiles only with ``SME_ASAP7_MACROS`` defined and for arrays over
4,096 bits, and hold a behavioural array otherwise.

Row-grouped RAMs
~~~~~~~~~~~~~~~~

A table of many tile rows cannot be built flat. One write register would drive every tile's
pins and one read mux would join every tile row, and the SA tables at full size have 128 tile
rows. ``sme_ram_1r1w_groups`` and ``sme_ram_1rw_groups`` therefore split the tile rows into
groups of ``GroupRows`` rows, each with its own registers beside it. A write travels to the
groups through a registered tree in which a register feeds at most four registers of the next
level, and the last level holds one register per group, so no register drives the pins of two
groups. A read goes through the group's row mux into the group's register, and a one-hot mux
at the port joins the group registers. The caller registers the joined word in its own RAM
register.

.. list-table:: Parameters of the grouped wrappers
   :header-rows: 1

   * - Parameter
     - Meaning
     - Rule
   * - ``Width``, ``Depth``
     - word width and rows
     - ``Depth`` a power of two
   * - ``GroupRows``
     - tile rows per group
     - 1, 2, 4 or 8
   * - ``WriteLatency``
     - cycles from ``we_i`` until the word is in the tile
     - the levels of the tree, ``ceil(log4(groups))``, 0 for one group
   * - ``ReadLatency``
     - cycles from the read request until ``rdata_o``
     - 1r1w: 3, or 1 for one group. 1rw: ``WriteLatency + 2``, or 1 for one group

The groups are counted from the tile geometry whether the macros are used or not, and the
behavioural array of a simulation build has the same stages as the macro build. A test
therefore runs with the timing of the layout. Each instance states both latencies, worked out
by the functions of ``sme_ram_pkg`` from its depth, and the wrapper stops elaboration (and
asserts in simulation) when they do not match the rules.

In ``sme_ram_1r1w_groups`` with ``ReadLatency`` 3 the read address is taken into one register
per group in the cycle after ``re_i``, which is where the caller's issue register would sit. The
caller therefore hands over the address that its issue register is about to load, and the
tiles are read one cycle after ``re_i``. The word is in the group register a cycle later and at
``rdata_o`` three cycles after ``re_i``. A tile read in the cycle in which a write lands returns
the old word, so a read sees exactly the writes that landed before its tile cycle. For the
master at full size (128 tile rows, ``GroupRows`` 8, 16 groups), a write made in cycle w is in
the tile at the end of cycle w+2, and only a read requested in cycle w+2 or later sees it. A
single group may also be built with ``ReadLatency`` 3, which lets a small build keep the stage
plan of the large ones.

``sme_ram_1rw_groups`` sends reads and writes through the same tree, so they reach the tiles
in the order they were made and a read never misses an earlier write. Its read data comes
``WriteLatency + 2`` cycles after the request. Both wrappers hold the read data until the next
read, like the flat ones, and have a reset for the enables of the tree and the read stages.
``make test-common-ram_groups`` and ``make test-common-ram_groups_macro`` check both wrappers
against a model that lands each write and samples each read in its own cycle, for one to 32
groups and reads at every distance behind a write.

The ping-pong wrapper alternates its copies with a parity flop. Lookups read copy 0 in even
cycles and copy 1 in odd ones, and maintenance reads whichever copy is free. A write is taken
in an odd cycle, goes to copy 0 at once and to copy 1 in the next cycle, before any lookup reads
copy 1 again.

.. code-block:: text

   cycle        even      odd       even      odd
   lookup       copy 0    copy 1    copy 0    copy 1
   maintenance  copy 1    copy 0    copy 1    copy 0
   write W      -         W->0      W->1      -

Every lookup therefore sees exactly the writes accepted before its cycle, and an address never
goes back to an older word. A maintenance read is taken in any cycle except the even cycle that
finishes a write, which is why ``mnt_ready_o`` depends on ``mnt_we_i``.

The models of the macros in ``rtl/common/asap7`` follow the kit's Liberty files, which give
218 ps from the clock to the read data and 50 ps of setup and hold on every input. Note that
the time unit of these files is 1 ns, not the 1 ps of the cell libraries. A ``wmask_in`` bit of
one lets the matching data bit of the register file be written.

``sme_fifo`` keeps its oldest entry in a head register that drives ``pop_data_o`` and the others
in a flop array of Depth-1 entries. A push into an empty FIFO goes straight to the head and can
be popped in the next cycle. ``sme_fifo_ram`` keeps its entries in ``sme_ram_1r1w`` and reads the
oldest one ahead into the RAM's read register, which holds it until it is popped. The next read
is issued in the cycle of that pop, so a FIFO that holds two entries or more pops one in every
cycle, and a push into an empty FIFO can be popped two cycles later. Both take a push and a pop
in the same cycle, but a full FIFO takes no push even in a cycle that pops, because
``push_ready_o`` is a flop. Streaming one entry a cycle through ``sme_fifo_ram`` therefore
needs a depth of at least 3.

``sme_rr_arb`` grants the first requester at or after its pointer, wrapping to the lowest index,
and moves the pointer just past the granted requester when ``advance_i`` is high. A caller that
cannot use a grant leaves ``advance_i`` low and keeps its turn.

Build configurations
====================

Each build has its own ``sme_cfg_pkg`` under ``rtl/cfg`` and its own file list: ``gw4`` at
full size, ``gw46`` (dual stack) at full size, and ``gw4q`` and ``gw46q``, each with a
quarter of the bank rows, policies and SAs, for layout. Every unit is written against the
package widths, so the builds share one RTL.

.. list-table:: Build parameters
   :header-rows: 1

   * - Build
     - ``DualStack``
     - ``AddrWidth``
     - ``BankRows``
     - ``NumPolicies``
     - ``NumSas``
     - ``SadRows``
   * - gw4
     - 0
     - 32
     - 256
     - 4,096
     - 16,384
     - 2,048
   * - gw4q
     - 0
     - 32
     - 64
     - 1,024
     - 4,096
     - 512
   * - gw46
     - 1
     - 128
     - 128
     - 4,096
     - 16,384
     - 2,048
   * - gw46q
     - 1
     - 128
     - 32
     - 1,024
     - 4,096
     - 512

The dual-stack build
--------------------

In gw46 every address is 128 bits and an IPv4 address sits in the top 32. Prefix lengths
count from the top of the field, so an IPv4 entry keeps the lengths it has in gw4, and the
reset tuples mean the same for IPv4 in both builds. Software writes an IPv4 policy's low
bounds with zeros below the address and its high bounds with ones, so its ranges cover the
same prefixes as in gw4.

The key grows to 310 bits and an entry to 399 data bits plus 10 check bits. We halve the
bank rows to 128, so a bank row of four entries is 1,636 bits and a bank holds about the
same bits as in gw4 (128 x 1,636 against 256 x 848). The stash keeps its 64 entries, now
409 bits each in flops. The bucket hash runs on a 312-bit state in the same two stages, and
the fold gives 7 row bits.

The policy descriptor is 623 data bits, more than one SECDED segment of the shared codec
takes (512). The codec splits such a word into two segments of 312 and 311 bits, each with
its own 10 check bits, and reports the word uncorrectable when either segment is. Callers
see one word with one address, and the poison pattern poisons both segments.

A 128-bit range has up to 254 prefixes against 62 for a 32-bit one. The range expander's
walkers keep no list, so only their width grows, to about 800 flops for each address field. The
count still comes 6 cycles after the start, and the 256 entries of the largest policy follow one
a cycle, far faster than they can be placed.

Timing and layout
=================

Everything runs on one clock of 2,500 ps. Synthesis of the full-size builds times against
``syn/sme_top.sdc`` at the ASAP7 slow corner. Inputs arrive 30% of the period after the edge
and outputs are due 30% of the period before the next one, with 50 ps as the early figure on
both sides, 50 ps of clock uncertainty for setup and 20 ps for hold. The reset input only feeds the reset synchronizer,
so it is a false path there. Every synchronizer flop of the design is in ``sme_rst_sync``, so
that synthesis and timing can treat that module alone as the place where ``rst_ni`` may go
metastable.

The error log
-------------

The error log (``sme_ecc_log``) keeps the table and address of the first occurrence of each
uncorrectable word, with a repeat count, in 16 entries. A report of a new address takes the next
free entry, in source order, and owes one ``ECC_UNCORRECTABLE`` event, and a report of a logged
address only counts up. Entries fill in order and ``ECC_LOG_CLEAR`` frees them all at once, so
the read port lists them in order of first occurrence.

The error log used to compare the five report sources against its 16 entries and against each
other, and then place them, in the cycle after the reports were registered. That was the worst
path of the gw4 synthesis, so we split it. The compare stage registers three match vectors per
source: the logged entries it equals, the earlier sources of the same cycle it equals, and the
reports being placed in that cycle that it equals. The place stage then allocates from these
vectors alone. A report that equals one placed in the cycle before cannot find it in the entries
yet, so the place stage also keeps, for one cycle, the entry that each source went to, and the
match vector picks it up from there. A report now reaches the log three clock edges after the
unit presents it, one more than before. Reports held in the compare stage during
``ECC_LOG_CLEAR`` go into the emptied log, like those that arrive in the same cycle.

The clear lowers the level but leaves ``pending_q`` alone, so an entry that still owes its
event keeps its table and address, and the event port offers such entries (pending at or
above the level) before the entries in use. The place stage takes the lowest such entry as
its ceiling and places no report at or above it. We could have copied the owed events into a
queue of their own, but that is 16 more table and address pairs for a case that needs a clear
within a few cycles of a new address. Entries fill from 0 upward and the owed ones are the
newest, so they sit at the top and the ceiling rarely costs an entry. The ceiling is a
priority encoder on flops beside the carry of the slot count, and it replaces the compare with
the constant 16 in the place stage. It counts an entry until the cycle after its event leaves
rather than using the late grant, which keeps the merge off this path.

.. list-table:: Synthesis of the two units alone, gw4 at full size, top's parameters
   :header-rows: 1

   * - Unit
     - Before (slack, cells)
     - After (slack, cells)
     - Make target
   * - sme_ecc_log
     - +212.7 ps, 12,639
     - +251.3 ps, 12,735
     - ``make synth-parts-gw4-sme_ecc_log``
   * - sme_ecc_evt_merge
     - +306.1 ps, 142
     - +204.4 ps, 148
     - ``make synth-parts-gw4-sme_ecc_evt_merge``

The merge alone had only paths from port to port, under the input and output delays of the
layout constraints, so its figure said little about the merge inside sme_top. Both rows were
measured while the merge was still a unit of sme_top, before the event answers moved onto flops
(see Paths between units). Neither unit, nor the whole top, has been synthesized since.

Paths between units
-------------------

Units and the parts of a split unit are laid out apart, each under the port budgets of the
layout constraints (Port budgets below). These budgets compose
only when a signal that another part uses in the same cycle leaves from a flop or from a short
gate after one, and does not depend on an input of its own part. The event take used to break
this. The offer passed through the merge to the queue, and the queue's answer came back
through the merge and the event port into the write stage of sme_seq_update, all in one cycle.
Now the queue's room and the log's turn are flops in sme_csr, the event port (sme_seq_event,
inside sme_seq_update) only offers, and the answer is applied where it is used (see Control path
and Lifetimes and events).

The table lists the outputs on the paths of the take and the offer that still leave through
gates. Each of them must settle within the output budget of 600 ps (Port budgets), and layout
checks that at both corners. On commit 325938a ``limit_evt_ready_o`` and ``log_read_index_o``
of sme_csr meet setup at WC with 20.4 ps and 23.1 ps to spare at gw4q, and ``evt_valid_o`` of
sme_ecc_log with 53.1 ps. ``evt_o`` of sme_ecc_log misses by 188.6 ps at WC on both builds, so
its pick has to move behind a register or to the taking side. At gw46q ``limit_evt_ready_o``
also misses hold at BC by 37.6 ps, against the one port clock of both corners (Layout results).

.. list-table:: Outputs that leave through gates
   :header-rows: 1

   * - Part and output
     - Gates after the flops
     - Used by
   * - sme_csr ``limit_evt_ready_o``
     - decode of the sequencer state, 2:1 mux of the room flags, AND with NOT ``log_turn_q``
     - sme_seq_update
   * - sme_csr ``log_read_index_o``
     - subtract of the window base from the read address register
     - sme_ecc_log
   * - sme_seq_update ``evt_valid_o`` (``post_o`` of sme_seq_event)
     - priority pick of the three owed flags (two levels), and their OR
     - sme_csr, sme_ecc_log (``evt_contend_i``)
   * - sme_seq_update ``evt_o``
     - 3:1 kind mux selected by the pick, data straight from flops
     - sme_csr
   * - sme_ecc_log ``evt_valid_o``
     - OR of the 16 pending flops
     - sme_csr
   * - sme_ecc_log ``evt_o``
     - level decode, priority encoder over 16 flags, 16:1 mux of table and address
     - sme_csr

``log_evt_turn_o`` of sme_csr is a flop. Paths from these
outputs into the receiving part end in flops or RAM write pins there: the merge and the stage
of the queue in sme_csr, the pending flags of the log, and the written row, the row code and the
event FIFO of sme_seq_update.

One path that is not part of the event take still runs from an input to an output. The log's
read port muxes its entries with ``read_index_i`` onto ``read_*_o``, which sme_csr samples
into its read data in the same cycle, so sme_csr and sme_ecc_log form a loop through that
port. The limit compares no longer cross a boundary. They sit in the compute stage of
sme_seq_update, and sme_life hands over registered bounds.

Layout
------

``make pnr`` lays out the quarter builds gw4q and gw46q on ASAP7 with the stock
OpenROAD-flow-scripts. The requirements let a design past 40,000 cells be laid out unit by unit,
and both quarter builds are far past that, so we lay out each direct child of ``sme_top`` whole,
synthesized as its own top with the parameters of its instance. A unit that does not close whole
in two attempts is laid out as parts instead. Its parts are listed in ``PNR_PARTS_unit`` of the
Makefile, and the unit in ``PNR_SPLIT_build``, which today names sme_tss and sme_seq on both
builds. All layouts share
``syn/pnr/config.mk`` and ``syn/pnr/constraint.sdc``, and ``make pnr-BUILD-UNIT`` runs one of
them. A unit that needs settings of its own gets them in a block of the config under its name.

Setup and hold are both timed at the slow corner (WC, 0.63 V, 100 C) and at the fast one (BC,
0.77 V, 25 C), on the routed and extracted design. The port delays count from a virtual copy of
the clock that layout keeps aligned with the unit's own clock tree, because the neighbours'
registers sit on the same tree in ``sme_top``. Counted from the ideal edge instead, every input
of ``sme_seq_cmd`` missed hold by the tree's insertion delay, and hold repair ran out of
buffers. Inside ``sme_top`` a unit's reset comes from the synchronizer's flop, so the layout
times it as data, and recovery and removal are checked on it.

Port budgets
~~~~~~~~~~~~

Each layout proves one unit or part, so the block is proved only if the budgets of the parts
add up. Take a path from a register in one part to a register in another. The driving part
must get the data to its output port within the output budget, the wire between the two parts
in ``sme_top`` may take up to the wire allowance, and the taking part is timed as if its input
arrives at the sum of the two. If the taking part meets setup under that input delay, the whole
path fits in the period less the setup uncertainty. For hold the driving part must keep each
output steady for the minimum output budget after the edge, and the taking part is timed with
that same figure as its earliest input, with the wire counted as zero.

Outputs leave from registers, or from a short gate after one (a valid ANDed with a state bit,
say), so the driving side needs only a small share of the period. The taking side gets the rest
less the wire allowance. ``syn/pnr/constraint.sdc`` holds these figures:

.. list-table:: Port budgets between parts
   :header-rows: 1

   * - Figure
     - Value
     - In the constraints
   * - Clock period
     - 2,500 ps
     - ``create_clock``
   * - Setup uncertainty
     - 50 ps
     - ``set_clock_uncertainty -setup``
   * - Hold uncertainty
     - 20 ps
     - ``set_clock_uncertainty -hold``
   * - Output budget, max (latest arrival at an output after the edge)
     - 600 ps
     - output delay -max 1,850 ps
   * - Output budget, min (earliest change of an output after the edge)
     - 30 ps
     - output delay -min -10 ps
   * - Wire allowance between two parts
     - 250 ps max, 0 min
     -
   * - Input delay, max
     - 850 ps (600 + 250)
     - input delay -max
   * - Input delay, min
     - 30 ps
     - input delay -min

The output delays follow from the budgets, because an output check with delay d requires the
data by the period less the setup uncertainty less d (2,500 - 50 - 1,850 = 600 ps), and for hold
no earlier than the hold uncertainty less d (20 + 10 = 30 ps).

The minimum of 30 ps splits the hold work between the two sides. A larger one puts hold
buffers on the outputs, which have little setup room, and with 0 ps on both sides every input
of sme_seq_cmd needed hold buffers, and the stock repair after the clock tree stopped the
layout at its buffer cap (2,993 buffers).

As an example, take the SA completion valid from ``sme_seq_cmd`` to ``sme_csr`` at gw4q.
``cpl_valid_o`` leaves ``state_q`` of sme_seq_cmd through an inverter and an AND gate, and in
the layout of ``make pnr-gw4q-sme_seq_cmd`` it arrives 333.1 ps after the edge at WC, 266.9 ps
inside the 600 ps budget. The wire to sme_csr may take 250 ps, so the signal is at
``sa_cpl_valid_i`` by 850 ps at the latest. The layout of ``make pnr-gw4q-sme_csr`` on b079041 times that
input at 850 ps, and its worst path from it, through the completion mux to ``u_seq.post_q``,
meets setup at WC with 726.4 ps to spare, so it takes at most 2,450 - 850 - 726.4 = 873.6 ps.
The whole path from ``state_q`` to ``post_q`` thus needs at most 333.1 + 250 + 873.6 =
1,456.7 ps of the 2,450 ps, whatever either layout does inside.

A path from an input port straight to an output port gets 2,450 - 850 - 1,850 = -250 ps
before any logic, so it misses setup by at least the wire allowance. That is on purpose: such a
path chains two wires and the logic of three parts into one cycle, and no budget of one part
covers it. Ports of the block itself face the rest of the chip rather than another part, so
they keep the budgets of ``syn/sme_top.sdc`` (750 ps on each side, 50 ps as the early figure).
These are the AXI4-Lite port and ``irq_o`` of sme_csr, and the lookup, result, SA and commit
channels. A channel counts only in a layout that also has its valid as a port, because
sme_seq_update has a ``commit_rsp_o`` of its own that stays inside sme_seq.

The budgets count from the port clock, which has one latency for both corners: the earliest
arrival of the unit's tree at BC and the latest at WC. At WC an output is therefore checked
against an edge as early as the BC tree, and at BC against one as late as the WC tree. That
costs an output the spread of the tree between the corners, from 42 ps in sme_seq_cmd of gw4q
to 324 ps in sme_tss_stash of gw46q (Layout results). The budgets still compose,
because the same spread makes every part's check stricter than the real path, but the 600 ps
must hold it. A register and two gates took 333 ps at WC in sme_seq_cmd. In sme_csr the hold
buffers that the outputs need at BC, against the late edge, brought its registered outputs to
within 15 ps of the budget at WC, and with a budget of 500 ps ``cmd_valid_o`` missed by
22.5 ps. In the larger units and parts the spread is too large for 600 ps (Layout results).

Some outputs still leave through more than a short gate after a register, and they miss under
these budgets until their RTL changes:

* The ports of the error log. ``evt_o`` of sme_ecc_log leaves through the level decode, a
  priority encoder and a 16:1 mux (-188.6 ps at WC), and its read port follows ``read_index_i``
  from sme_csr (-716.1 ps). The event take itself now comes from registers (Paths between
  units).
* ``hcheck_ready_o`` of sme_seq_cmd is its idle state ANDed with ``!cmd_valid_i``, so it also
  runs from an input to an output. It needs to be worked out from registers alone.
* ``ob_credit_o`` and ``ib_credit_o`` of sme_act follow the readies of the block's result
  channels. ``err_drop_count_o`` of sme_act, sme_sad and sme_seq is counted by
  sme_ecc_report_merge from the reports of the same cycle, so that part also runs from
  ``src_valid_i`` to ``drop_count_o`` where it is laid out alone. They need registers at the
  ports (Layout results). ``alloc_ask_o`` of sme_act and its valid select the action and SA of
  the resolved row by its epoch (-495.5 ps at gw46q).
* The handshake of the wheel in sme_tss_ctrl. ``accept_o`` and the readies follow the request
  valids and ``init_done_i`` (-386.6 ps at gw4q, see sme_tss).
* The replica write port of sme_seq_update, muxed by ``init_write_i`` (Parts of sme_seq).

An output that leaves a register through a deeper cone than a gate or two, with no input in
it, needs an output budget equal to its own arrival, and its taker an input delay of that
arrival plus 250 ps. The shared constraints give no such budget, so the logic must move to the
taking side or behind a register.

Hold has its own clock uncertainty of 20 ps, against 50 ps for setup. The hold check launches
and captures on one edge, so cycle-to-cycle jitter, which the setup figure allows for, does not
apply to it. The 20 ps cover skew between a part's tree and its neighbours' that the port clock
does not show. Hold is repaired to a margin of 10 ps before routing, because routing took up to
2 ps of hold slack at BC. After the clock tree the hold repair runs a second time with a higher
cap on its buffers (``syn/pnr/hold.tcl``), because the stock repair stops once its buffers reach
a fifth of the cells, which was too few for the banks of sme_tss under the earlier 50 ps of hold
uncertainty (the gw4q bank missed by 5 ps and the gw46q bank by 108 ps). Every margin of the flow
(``HOLD_SLACK_MARGIN``, 10 ps, 40 ps for sme_sad and the banks of sme_tss, 60 ps for sme_seq and
the units with tile columns, and the repair of ``hold.tcl``) lies on top of the hold
uncertainty. Each stands for hold slack that routing was seen to take after the repair, not for
the clock, so the margins stay as they were. The repair now aims 30 ps lower than under the
earlier constraints, so it needs fewer buffers.

RAMs over 4,096 bits are tiles of ``fakeram7_256x256``, ``fakeram7_2048x39`` or
``fakeregfile_128x64`` behind the RAM wrappers, which the config lists in ``ADDITIONAL_LEFS``
and ``ADDITIONAL_LIBS``. Every tile has its signal pins on M4 along one long edge, over 200 of
them on a register file tile, so each tile gets a halo of 6 um in front of them. Units with many
tiles place them in columns (see RAM tile columns below). The core is sized for 15%
utilization, because ``sme_pri`` has 4,893 ports and needs a die of about 470 um around for them.

The flow's own reports time all corners as one, so ``syn/pnr/corners.tcl`` runs after the final
report and writes the worst setup and hold slack and the TNS of each corner, and the signal
nets that have no wire, to ``6_corners.rpt``. ``syn/pnr/figures`` reads that file, the detailed
route log and the final cell report, prints the figures and fails when one is missing or a line
cannot be parsed. A layout passes when every net is routed, the router leaves no DRC violation,
no slack is negative at either corner and the final report counts no pin over its maximum
slew, capacitance or fanout. Each routed netlist is then proved equal to its RTL, from a reset
of two cycles, with the RAM tiles compared at their pins.

The repairs of the flow aim 30% below the slew limit and 20% below the capacitance limit
(``SLEW_MARGIN`` and ``CAP_MARGIN`` in the config), because the routed wires load their drivers
more than the global routes from which the repairs estimate them. Aiming at the limits
themselves, the routed sme_act of gw46q had 79 pins over the 320 ps slew limit, the worst at
418.4 ps.

Each layout starts from an empty folder and leaves ``synth.figures`` and ``layout.figures`` in
it, and a file ``passed`` once the proof has passed. ``make pnr`` first synthesizes each unit of ``PNR_SPLIT_build`` with its parts kept whole
(``make pnr-split-BUILD-UNIT``), and ``syn/pnr/parts`` fails when a cell other than a buffer or
a tie cell lies outside the parts. Buffers and tie cells are allowed there because they only
drive the nets between parts, which the layout of the block above would place. It then runs
every layout of both builds, ``PNR_JOBS`` at a time (one by default, since a large layout takes
up to about 10 GB), even when one of them fails. ``syn/pnr/summary`` prints a line for each:
whole or part, synthesized and placed cells, the worst setup and hold slack at WC and BC, DRC
violations, unrouted nets, the final report's slew, capacitance and fanout violation counts,
run time and the result. The target fails when a parts check or a layout fails or lacks one of
these figures, and a violation count above zero fails a layout like negative slack.

A layout that the kernel stops for want of memory can go on from its last finished step with
``make pnr-resume-BUILD-UNIT``. Its run time then counts the pause.

Layout results
--------------

The first table lists the layouts under the composed port budgets (Port budgets above), with
the hold uncertainty of 20 ps and the slew, capacitance and fanout checks. The commit of a row
is that of the RTL and settings the layout ran on. The rows on 66f43da, 325938a and 6ac89f1
describe the same RTL, that of today, because 325938a changed only the RTL of sme_sad and
sme_seq and 6ac89f1 only these notes. The rows on b079041 are older. sme_rst_sync and sme_seq_cmd of gw4q have the same RTL today, and
sme_ecc_evt_merge is no longer laid out alone, because the event merge now sits in sme_csr (see
Paths between units). Run times are wall-clock minutes from synthesis to the end of the proof,
or to the layout figures where the proof did not run, with up to two layouts at a time beside
other jobs on a machine of 8 cores. The proof runs only after a layout that meets. Placed cells
count the buffers of the repairs and leave out fill and tap cells.

.. list-table:: Layouts under the composed port budgets
   :header-rows: 1

   * - Unit
     - Build
     - Synthesized / placed cells
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - DRC, unrouted, slew, cap, fanout
     - Run time
     - Result
     - Make target
     - Commit
   * - sme_csr
     - gw4q
     - 15,657 and 16 tiles / 33,659
     - +7.1 / +72.2
     - +360.3 / +0.5
     - 0, 0, 0, 0, 0
     - 3.0 min
     - met, proved equal
     - ``make pnr-gw4q-sme_csr``
     - 325938a
   * - sme_csr
     - gw46q
     - 16,029 and 16 tiles / 34,328
     - +15.5 / +76.5
     - +376.4 / -37.6
     - 0, 0, 0, 0, 0
     - 2.9 min
     - missed hold at BC at 2 outputs, proof not run
     - ``make pnr-gw46q-sme_csr``
     - 325938a
   * - sme_tss_ctrl
     - gw4q
     - 4,160 / 6,710
     - -386.6 / +15.7
     - -344.1 / -19.3
     - 0, 0, 0, 0, 0
     - 1.4 min
     - missed setup and hold at ``accept_o`` alone, proof not run
     - ``make pnr-gw4q-sme_tss_ctrl``
     - 325938a
   * - sme_tss_ctrl
     - gw46q
     - 7,848 / 15,017
     - -411.4 / -5.8
     - -368.3 / -41.7
     - 0, 0, 0, 0, 0
     - 1.9 min
     - missed setup and hold at ``accept_o`` alone, proof not run
     - ``make pnr-gw46q-sme_tss_ctrl``
     - 325938a
   * - sme_tss_bank
     - gw4q
     - 20,066 and 4 tiles / 34,197
     - +62.2 / +62.9
     - +375.1 / +33.6
     - 0, 0, 0, 0, 0
     - 2.9 min
     - met, proved equal
     - ``make pnr-gw4q-sme_tss_bank``
     - 325938a
   * - sme_tss_bank
     - gw46q
     - 39,285 and 7 tiles / 68,534
     - +20.4 / +76.9
     - +378.6 / -79.6
     - 0, 0, 0, 0, 0
     - 7.4 min
     - missed hold at BC at 1,774 registered outputs, proof not run
     - ``make pnr-gw46q-sme_tss_bank``
     - 325938a
   * - sme_tss_stash
     - gw4q
     - 209,843 / 256,294
     - +8.8 / +56.3
     - +408.4 / -119.4
     - 0, 0, 0, 0, 0
     - 16.7 min
     - missed hold at BC at 2,829 registered outputs, proof not run
     - ``make pnr-gw4q-sme_tss_stash``
     - 325938a
   * - sme_tss_stash
     - gw46q
     - 398,948 / 494,795
     - -73.0 / +30.2
     - +360.1 / -153.2
     - 0, 0, 0, 0, 0
     - 55.8 min
     - missed setup at WC at 2,938 registered outputs and hold at BC at 3,025, proof not run
     - ``make pnr-gw46q-sme_tss_stash``
     - 66f43da
   * - sme_tss_mnt
     - gw4q
     - 9,409 / 42,393
     - +25.4 / +40.0
     - +367.4 / +14.2
     - 0, 0, 0, 0, 0
     - 3.7 min
     - met, proved equal
     - ``make pnr-gw4q-sme_tss_mnt``
     - 325938a
   * - sme_tss_mnt
     - gw46q
     - 16,754 / 105,340
     - -98.0 / +36.5
     - +333.8 / -93.4
     - 0, 0, 0, 0, 0
     - 13.1 min
     - missed setup at WC at 2,597 registered outputs and hold at BC at 2, proof not run
     - ``make pnr-gw46q-sme_tss_mnt``
     - 325938a
   * - sme_act
     - gw4q
     - 45,592 and 31 tiles / 95,556
     - -821.8 / +65.2
     - -566.5 / -22.7
     - 0, 0, 0, 0, 0
     - 5.9 min
     - missed setup at WC at 537 outputs and hold at BC at 98, proof not run
     - ``make pnr-gw4q-sme_act``
     - 325938a
   * - sme_act
     - gw46q
     - 54,211 and 39 tiles / 130,206
     - -939.9 / +53.4
     - -663.0 / -42.8
     - 0, 0, 4, 0, 0
     - 22.7 min
     - missed setup at WC at 923 outputs and hold at BC at 15, 4 pins over the slew limit, proof not run
     - ``make pnr-gw46q-sme_act``
     - 66f43da
   * - sme_sad
     - gw4q
     - 79,872 and 16 tiles / 104,605
     - +16.3 / +45.6
     - +380.9 / -60.3
     - 0, 0, 0, 0, 0
     - 12.7 min
     - missed hold at BC at 100 outputs, proof not run
     - ``make pnr-gw4q-sme_sad``
     - 325938a
   * - sme_sad
     - gw46q
     - 160,588 and 32 tiles / 213,465
     - -38.1 / +31.4
     - +345.8 / -103.1
     - 0, 0, 0, 0, 0
     - 14.6 min
     - missed setup at WC at 99 outputs and hold at BC at 100, proof not run
     - ``make pnr-gw46q-sme_sad``
     - 325938a
   * - sme_sad_lookup
     - gw4q
     - 17,006 / 21,593
     - +227.7 / +23.2
     - +456.2 / +13.2
     - 0, 0, 0, 0, 0
     - 2.1 min
     - met, proved equal
     - ``make pnr-gw4q-sme_sad_lookup``
     - 325938a
   * - sme_sad_lookup
     - gw46q
     - 33,819 / 47,576
     - +70.8 / +27.7
     - +395.4 / +13.9
     - 0, 0, 0, 0, 0
     - 2.5 min
     - met, proved equal
     - ``make pnr-gw46q-sme_sad_lookup``
     - 325938a
   * - sme_sad_mnt
     - gw4q
     - 30,042 / 41,607
     - -458.3 / -12.8
     - -399.4 / -54.6
     - 0, 0, 0, 0, 0
     - 2.8 min
     - missed setup and hold at 3 outputs that follow inputs, proof not run
     - ``make pnr-gw4q-sme_sad_mnt``
     - 325938a
   * - sme_sad_mnt
     - gw46q
     - 56,803 / 86,621
     - -476.0 / -57.4
     - -424.3 / -91.9
     - 0, 0, 0, 0, 0
     - 4.3 min
     - missed setup at WC at 35 outputs and hold at BC at 3 outputs and one register, proof not run
     - ``make pnr-gw46q-sme_sad_mnt``
     - 325938a
   * - sme_sad_scrub
     - gw4q
     - 26,535 / 39,964
     - -424.0 / -11.6
     - -381.7 / -51.6
     - 0, 0, 0, 0, 0
     - 2.1 min
     - missed setup and hold at ``hold_o``, which follows an input, proof not run
     - ``make pnr-gw4q-sme_sad_scrub``
     - 325938a
   * - sme_sad_scrub
     - gw46q
     - 56,416 / 104,029
     - -483.7 / -109.2
     - -450.7 / -139.4
     - 0, 0, 0, 0, 0
     - 5.2 min
     - missed setup at WC at 1,989 outputs and hold at ``hold_o``, proof not run
     - ``make pnr-gw46q-sme_sad_scrub``
     - 325938a
   * - sme_seq_ctrl
     - gw4q
     - 60 / 84
     - +404.9 / +14.5
     - +517.1 / +18.6
     - 0, 0, 0, 0, 0
     - 1.2 min
     - met, proved equal
     - ``make pnr-gw4q-sme_seq_ctrl``
     - 325938a
   * - sme_seq_ctrl
     - gw46q
     - 60 / 84
     - +404.9 / +14.5
     - +517.1 / +18.6
     - 0, 0, 0, 0, 0
     - 2.0 min
     - met, proved equal
     - ``make pnr-gw46q-sme_seq_ctrl``
     - 6ac89f1
   * - sme_seq_check
     - gw4q
     - 36,400 and 192 tiles / not reached
     - +22.4 after global routing / not reached
     - not reached
     - not reached
     - 26.4 min, then stopped in detailed routing
     - stopped by the kernel for want of memory in detailed routing, no result
     - ``make pnr-gw4q-sme_seq_check``
     - 325938a
   * - sme_seq_check
     - gw46q
     - 36,400 and 192 tiles / not reached
     - +22.4 after global routing / not reached
     - not reached
     - 2,349 DRC violations and unrouted nets after detailed routing
     - 24.7 min, to the end of detailed routing
     - the flow stopped on unrouted nets, proof not run
     - ``make pnr-gw46q-sme_seq_check``
     - 6ac89f1
   * - sme_seq_update
     - gw4q
     - 39,336 and 288 tiles / not reached
     - -1,539.8 after global routing / not reached
     - not reached
     - not reached
     - 23.6 min, then stopped in global routing
     - missed setup on RTL paths (below), proof not run
     - ``make pnr-gw4q-sme_seq_update``
     - 325938a
   * - sme_life
     - gw4q
     - 9,416 and 22 tiles / 15,867
     - +57.4 / +31.7
     - +372.8 / +0.2
     - 0, 0, 0, 0, 0
     - 6.6 min
     - met, proved equal
     - ``make pnr-gw4q-sme_life``
     - 325938a
   * - sme_life
     - gw46q
     - 9,416 and 22 tiles / 15,867
     - +57.4 / +31.7
     - +372.8 / +0.2
     - 0, 0, 0, 0, 0
     - 3.7 min
     - met, proved equal
     - ``make pnr-gw46q-sme_life``
     - 6ac89f1
   * - sme_seq_commit
     - gw4q
     - 9,261 / 11,267
     - +165.2 / +27.6
     - +433.0 / +20.8
     - 0, 0, 0, 0, 0
     - 2.1 min
     - met, proved equal
     - ``make pnr-gw4q-sme_seq_commit``
     - 325938a
   * - sme_seq_commit
     - gw46q
     - 9,261 / 11,267
     - +165.2 / +27.6
     - +433.0 / +20.8
     - 0, 0, 0, 0, 0
     - 1.4 min
     - met, proved equal
     - ``make pnr-gw46q-sme_seq_commit``
     - 6ac89f1
   * - sme_ecc_report_merge
     - gw4q
     - 1,837 / 2,246
     - -433.6 / +19.6
     - -362.0 / -8.4
     - 0, 0, 0, 0, 0
     - 1.1 min
     - missed setup at WC and hold at BC at ``drop_count_o``, which follows ``src_valid_i``, proof not run
     - ``make pnr-gw4q-sme_ecc_report_merge``
     - 6ac89f1
   * - sme_ecc_report_merge
     - gw46q
     - 1,837 / 2,246
     - -433.6 / +19.6
     - -362.0 / -8.4
     - 0, 0, 0, 0, 0
     - 1.0 min
     - missed setup at WC and hold at BC at ``drop_count_o``, which follows ``src_valid_i``, proof not run
     - ``make pnr-gw46q-sme_ecc_report_merge``
     - 6ac89f1
   * - sme_ecc_log
     - gw4q
     - 13,085 / 15,320
     - -716.1 / +13.9
     - -519.3 / +18.4
     - 0, 0, 0, 0, 0
     - 1.8 min
     - missed setup at WC at 89 outputs (the read port and ``evt_o``), proof not run
     - ``make pnr-gw4q-sme_ecc_log``
     - 325938a
   * - sme_ecc_log
     - gw46q
     - 13,085 / 15,320
     - -716.1 / +13.9
     - -519.3 / +18.4
     - 0, 0, 0, 0, 0
     - 1.8 min
     - missed setup at WC at 89 outputs (the read port and ``evt_o``), proof not run
     - ``make pnr-gw46q-sme_ecc_log``
     - 325938a
   * - sme_rst_sync
     - gw4q
     - 5 / 11
     - +457.0 / +14.7
     - +539.1 / +11.5
     - 0, 0, 0, 0, 0
     - 1.1 min
     - met, proved equal
     - ``make pnr-gw4q-sme_rst_sync``
     - b079041
   * - sme_seq_cmd
     - gw4q
     - 2,206 / 5,985
     - -359.9 / +15.6
     - -325.3 / -11.0
     - 0, 0, 0, 0, 0
     - 1.3 min
     - missed setup and BC hold at ``hcheck_ready_o`` alone, proof not run
     - ``make pnr-gw4q-sme_seq_cmd``
     - b079041
   * - sme_ecc_evt_merge
     - gw4q
     - 155 / 581
     - -501.8 / +16.3
     - -372.8 / +10.3
     - 0, 0, 0, 0, 0
     - 1.2 min
     - missed setup from port to port, proof not run
     - ``make pnr-gw4q-sme_ecc_evt_merge``
     - b079041

Every layout that reached the final report routed every net with no DRC violation. Where such a
layout misses, the worst internal paths meet and the misses lie at output ports, except for one
register of sme_sad_mnt at gw46q (below). sme_seq_update misses on paths inside the part as well
and was stopped in global routing, and sme_seq_check did not route (Parts of sme_seq). The
misses at the ports are of three kinds.

* Paths from an input port to an output port, which the budgets leave 250 ps short before any
  logic. The read port of sme_ecc_log follows ``read_index_i`` (-716.1 ps at WC), which is the
  loop with sme_csr described in Paths between units, and ``ob_credit_o`` and ``ib_credit_o``
  of sme_act follow the result readies (-939.9 ps at gw46q). In the parts of sme_sad,
  ``mnt_req_o`` of sme_sad_mnt follows ``mnt_ready_i``, its ``sad_req_ready_o`` follows
  ``hold_i``, and ``hold_o`` of sme_sad_scrub follows ``init_done_i``. These ports face the
  other parts and the ping-pong RAM wrappers inside sme_sad, so in the whole layouts of
  sme_sad they are internal paths.
* Outputs behind more than a gate or two after their registers. ``err_drop_count_o`` of sme_act
  counts the drops of sme_ecc_report_merge in the cycle of the reports (-916.6 ps at gw46q).
  ``evt_o`` of sme_ecc_log passes the level decode, the priority encoder and the 16:1 mux
  (-188.6 ps). ``alloc_ask_valid_o`` and ``alloc_ask_o`` of sme_act, which ask the row-grouped
  SA master a cycle ahead, select the action and SA of the resolved row by its epoch (-495.5 ps
  at gw46q).
* Registered outputs against the one port clock. Its early latency is the earliest arrival of
  the unit's tree at BC and its late one the latest at WC, so every output loses the spread
  between them at both corners (see Port budgets). The spread grows with the die, as the table
  below shows. Hold repair at BC adds buffers to the outputs that cost them setup at WC, and it
  stops short where WC setup leaves no room.

.. list-table:: Port clock and misses at registered outputs (ps)
   :header-rows: 1

   * - Layout
     - Early latency
     - Late latency
     - Spread
     - Registered outputs that miss
   * - sme_csr, gw4q
     - 153.0
     - 281.2
     - 128.2
     - none (meets with +0.5 ps of BC hold)
   * - sme_csr, gw46q
     - 175.8
     - 341.5
     - 165.8
     - BC hold at ``limit_evt_ready_o`` (-37.6 ps) and ``cmd_valid_o`` (-4.4 ps)
   * - sme_tss_bank, gw46q
     - 209.2
     - 464.3
     - 255.1
     - BC hold at 1,774 (worst -79.6 ps at ``cand_o``)
   * - sme_tss_stash, gw4q
     - 301.9
     - 558.9
     - 257.0
     - BC hold at 2,829 (worst -119.4 ps at ``read_entry_o``)
   * - sme_tss_stash, gw46q
     - 362.8
     - 687.1
     - 324.3
     - WC setup at 2,938 (worst -73.0 ps at ``cand_o``), BC hold at 3,025 (worst -153.2 ps)
   * - sme_tss_mnt, gw46q
     - 297.7
     - 499.0
     - 201.3
     - WC setup at 2,597 (worst -98.0 ps at ``match_op_o``), BC hold at 2 (worst -93.4 ps at ``mnt_req_ready_o``)
   * - sme_act, gw4q
     - 295.7
     - 514.0
     - 218.2
     - WC setup (``act_rsp_o`` -165.3 ps, ``alloc_o`` -145.1 ps), BC hold at 98 (worst -22.7 ps)
   * - sme_act, gw46q
     - 343.9
     - 652.6
     - 308.7
     - WC setup (``act_rsp_o`` -421.1 ps, ``alloc_o`` -385.7 ps), BC hold at 13 (worst -18.3 ps)
   * - sme_sad, gw4q
     - 201.4
     - 411.5
     - 210.1
     - BC hold at 100 (worst -60.3 ps at ``err_drop_count_o``, -29.1 ps at ``hit_o``)
   * - sme_sad, gw46q
     - 339.2
     - 614.9
     - 275.7
     - WC setup at 99 (worst -38.1 ps at ``hit_o``), BC hold at 100 (worst -103.1 ps)
   * - sme_sad_scrub, gw46q
     - 245.4
     - 434.9
     - 189.4
     - WC setup at 1,988 (worst -135.9 ps at ``req_o``, ``wdata_o`` -92.5 ps)

A port clock for each corner would remove this spread, but the settings do not give one yet.

No layout was run a second time with other settings. Each miss is an RTL path at a port or the
spread of the one port clock, and no hold margin or memory setting of the config removes either. A higher hold
margin would put more buffers on outputs whose WC setup is already short. The one register
that misses inside a part, ``u_read.u_bucket.code_q`` of sme_sad_mnt at gw46q (BC hold
-3.2 ps), would take a hold margin above the shared 10 ps, but the layout still misses at its
ports with any margin.

sme_act of gw46q also ends with 4 pins over the 320 ps slew limit, all on buffers of the timing
repair (the worst at 339.1 ps), where the run on b079041 had none.

On b079041 sme_rst_sync drives ``rst_no`` straight from its second flop and meets with room.
Every output of sme_ecc_evt_merge followed its inputs in the same cycle. In sme_seq_cmd only
``hcheck_ready_o`` misses, because it follows ``cmd_valid_i``, and since the hold repair leaves
a path that misses setup alone, it misses hold at BC as well.

The second table holds the layouts under the earlier budgets (30% of the period on each side of
every port, 50 ps of hold uncertainty, limit counts only printed) that have no counterpart in
the first, and the whole layouts of sme_seq. The RTL of sme_rst_sync, sme_seq_cmd, sme_r2p and
sme_pri has not changed since their commits, sme_ecc_evt_merge is no longer laid out alone, and
sme_seq is now laid out as parts (Parts of sme_seq below). A layout that passed routed every net
with no DRC violation and no negative slack, and its routed netlist was proved equal to its RTL.
The commit names the RTL and settings of the run. The flow's final report counted no slew,
capacitance or fanout violation in any of them. Run times are wall-clock minutes from synthesis
to the proof, on a machine shared with other jobs.

.. list-table:: Layouts at 400 MHz on ASAP7
   :header-rows: 1

   * - Unit
     - Build
     - Whole or parts
     - Synthesized cells
     - Placed cells
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Run time
     - Result
     - Make target
     - Commit
   * - sme_r2p
     - gw4q
     - whole
     - 5,479
     - 7,392
     - +677.7
     - +31.4
     - +1284.2
     - +9.3
     - 2.1 min
     - pass
     - ``make pnr-gw4q-sme_r2p``
     - 459d340
   * - sme_pri
     - gw4q
     - whole
     - 22,202
     - 31,918
     - +379.1
     - +32.9
     - +977.1
     - +7.3
     - 4.0 min
     - pass
     - ``make pnr-gw4q-sme_pri``
     - 459d340
   * - sme_rst_sync
     - gw46q
     - whole
     - 5
     - 14
     - +1557.6
     - +28.4
     - +1639.2
     - +11.0
     - 0.9 min
     - pass
     - ``make pnr-gw46q-sme_rst_sync``
     - f802850
   * - sme_ecc_evt_merge
     - gw46q
     - whole
     - 148
     - 577
     - +488.5
     - +30.4
     - +726.1
     - +12.3
     - 0.8 min
     - pass
     - ``make pnr-gw46q-sme_ecc_evt_merge``
     - 459d340
   * - sme_seq_cmd
     - gw46q
     - whole
     - 2,495
     - 5,607
     - +822.6
     - +20.1
     - +868.2
     - +9.5
     - 1.9 min
     - pass
     - ``make pnr-gw46q-sme_seq_cmd``
     - 459d340
   * - sme_r2p
     - gw46q
     - whole
     - 15,921
     - 20,894
     - +427.1
     - +27.6
     - +1104.2
     - +8.3
     - 2.9 min
     - pass
     - ``make pnr-gw46q-sme_r2p``
     - 459d340
   * - sme_pri
     - gw46q
     - whole
     - 22,202
     - 31,918
     - +379.1
     - +32.9
     - +977.1
     - +7.3
     - 4.5 min
     - pass
     - ``make pnr-gw46q-sme_pri``
     - 459d340
   * - sme_seq
     - gw4q
     - whole, die at 25%, tiles in columns
     - 79,242
     - not reached
     - -3.66 after the clock tree
     - 
     - 
     - met after the clock tree
     - 37 min, then stopped in global routing
     - global routes short of about 397,000 tracks
     - ``make pnr-gw4q-sme_seq``
     - 79d10e7
   * - sme_seq
     - gw4q
     - whole, die at 25%
     - 79,022
     - not counted (global routing added 5,037 hold and 273 setup buffers)
     - +155.9 after global routing
     - 
     - 
     - +59.9 after global routing
     - 42 min, then stopped in detailed routing
     - 64,189 DRC violations after 5 iterations
     - ``make pnr-gw4q-sme_seq``
     - d0e6579

sme_seq has not closed whole after three attempts. It is nearly all RAM tiles: 480 register
files hold the check replica and the update pipeline's master copy, and 22 RAMs of 2,048 words
hold the limits of sme_life. Its logic takes only about 13,000 um2, so the 502 tiles set the size
of the die. At the 15% utilization of the other units the die came to 1,218 um on a side, and the
clock tree to 16 levels and about 900 ps at WC. One virtual clock has to serve both corners, so
the port delays are launched at the tree's earliest arrival at BC (527 ps) and captured at its
latest at WC (897 ps). A path from an input straight to an output then needs about 320 ps at BC
to meet hold and may take at most about 580 ps at WC to meet setup. In the first two attempts
two such paths ran from ``init_done_i``, to ``sa_op_ready_o`` and to ``commit_req_ready_o``, and
hold repair could not fit both bounds. After global routing ``sa_op_ready_o`` missed hold at BC
by 141 ps on that die (the kernel then stopped the run for want of memory), and by 74 ps on a
die of 944 um at 25%, where ``commit_req_ready_o`` met setup at WC by only 5.8 ps.

sme_seq now ends the block's sweep in a flop of its own (see Initialization and errors) and
takes the wheel phase from a flop one step ahead of the port. The SA credit is counted in sme_sad
(see SA lookups), so ``sa_res_ready_i`` ends in the result FIFO of sme_seq. A timing report of
the synthesized gw4q netlist of the third attempt lists no path from an input to an output. The
third attempt first placed the tiles in the 24 columns of ``macro_columns.tcl``. They fit the die
of 944 um, but the global routes were still short of about 397,000 tracks after 30 iterations,
and after the clock tree a path from ``phase_i`` missed setup at WC by 3.66 ps behind hold
buffers, so we stopped that run. With the tiles left to the macro placer and the phase taken
from a flop, timing met with room after global routing (WC setup +155.9 ps, BC hold +59.9 ps,
repaired to 60 ps). The detailed router, however, left 98,046 violations after its first
iteration, 55,365 after the third and 64,189 after the fifth, most of them metal spacing on M4
(42,947). Of the 16,048 violations in its last report, 15,760 lie within 1 um of a register file
tile, so we stopped the run there. The register file pins therefore
stay out of the router's reach where the macro placer packs the tiles, and the columns that
cure this at sme_act_counter leave too few tracks across a die of this size. A wider die with
columns, or a layout in parts, is the next step.

``PNR_PARTS_sme_seq`` now names every submodule of sme_seq: sme_seq_check, sme_seq_update,
sme_life, sme_seq_commit and sme_ecc_report_merge. ``make synth-parts-gw46q-sme_seq`` (commit
d0e6579) gives 84,377 cells: sme_seq_check 32,558, sme_seq_update 30,792, sme_life 10,124,
sme_seq_commit 9,033, sme_ecc_report_merge 1,806, and 64 in sme_seq itself (the sweep, the
sweep end and the phase flop). Those 64 belong to no part, so they would have to move into a
submodule before the parts hold every cell. With the submodules kept whole, a path of
sme_seq_update from ``forward_q`` through sme_seq_compute to ``write_row_q`` misses setup there
by 81.5 ps at ideal clocks, before any repair. The check and update parts place their tiles in
columns (``PNR_MACRO_COLUMN_UNITS``), at the shared 15% utilization.

The sweep, the sweep end and the phase flop sit in a sixth part, sme_seq_ctrl. On 325938a
``make pnr-split-gw4q-sme_seq`` and ``make pnr-split-gw46q-sme_seq`` pass their parts check,
and the two builds synthesize to the same netlist of 96,622 cells: sme_seq_update 39,674,
sme_seq_check 36,684, sme_life 9,402, sme_seq_commit 9,007, sme_ecc_report_merge 1,789 and
sme_seq_ctrl 64, and 2 wiring cells in sme_seq itself. The layouts of the parts on that commit
are in the first table of Layout results.

sme_seq_update misses on paths of its RTL. Its synthesis at ideal clocks already misses by
535.7 ps from ``init_write_i`` through the init mux to ``replica_data_o`` and ``replica_row_o``,
a path from port to port, and by 258.8 ps inside the part, from ``forward_q`` through
sme_seq_compute to ``write_row_q``. After the clock tree the worst paths were -1,700.7 ps from
``init_write_i`` to ``replica_row_o``, -1,234.1 ps from ``bounds_i`` to ``u_event.owed_q`` and
-1,054.9 ps from ``forward_q`` to ``u_event.owed_q``. The repair after global routing left
1,674 endpoints short of setup (worst -1,539.8 ps), with the global routes still short of
36,116 tracks after 30 rounds, so we stopped the run there. The init write has to be muxed in
sme_seq_check or behind a register, and the paths into ``write_row_q`` and ``u_event.owed_q``
need a shorter cone or another stage. sme_seq_update of gw46q, which synthesizes to the same
netlist, was not run.

sme_seq_check of gw4q, with its 192 tiles in columns, met setup after global routing (WC
+22.4 ps), but hold repair left the registered output ``report_row_o`` 257.0 ps short of hold,
and the global routes were still short of 7,719 tracks. The kernel stopped the detailed router
for want of memory at 5.6 GB, beside other jobs, with 10,516 violations before its third pass,
so the layout has no result. sme_seq_check of gw46q synthesizes to the same netlist and gave
the same figures after global routing. Its detailed router ended with 2,349 violations and
unrouted nets, most of them at wires over the tiles of ``u_replica``, and the flow stopped
there.

sme_sad repairs hold to 40 ps (its block in ``syn/pnr/config.mk``). Under the earlier budgets
the gw46q layout with the shared margin of 10 ps missed hold at BC by 0.18 ps, from a write data
register of a ping-pong wrapper to a data pin of a RAM tile, because the router took about
10 ps from that path after global routing. At gw4q the 16 RAM tiles and 79,872 cells of the
unit give a die of about 615 um. At gw46q the 128-bit key doubles the buckets, and 32 tiles and
160,588 cells give a die of about 865 um. Under the composed budgets neither build meets, only
at outputs, against the one port clock (first table).

The parts of sme_sad take the shared hold margin of 10 ps, since the block of sme_sad does not
name them. They leave out the ping-pong RAM wrappers and the report merge, which only the whole
layouts hold. The lookup meets on both builds, and the maintenance engine and the scrubber miss
at the ports that face the wrappers and each other (first table).

sme_seq of gw46q was not laid out whole on the new RTL.

RAM tile columns
----------------

The signal pins of a tile lie on its left edge when it is not turned, one on every third M4
track, and the tile's own M4 supply rails end 0.024 um inside that edge. Left to the macro
placer, the 24 register file tiles of sme_act_counter sat in clusters with about 6 um between
the pins of one tile and the back of the next. The global router took many of those nets up
over the tiles, and the detailed router then dropped vias just inside the pin edge, next to the
rails, which left 1,321 violations on M4 (591 in sme_csr).

sme_act_counter, sme_csr and sme_act therefore place their tiles with
``syn/pnr/macro_columns.tcl``, which the config gives as ``MACRO_PLACEMENT_TCL``. It stacks the
tiles in columns from the bottom of the core, tallest first and then in name order, 2.16 um
apart. Columns alternate between the left and the right edge of the core. A left column is
mirrored so that its pins face the core, and a right column keeps its pins on the left. A second
column on one side stands 20 um inside the first, which leaves a channel of cells in front of the
outer column's pins. Each tile gets the 6 um halo in front of its pins and 0.135 um on its other
sides. The ports of these units go on the top and bottom edges of the die, clear of the columns.

The position of a tile matters to the track. Tiles start every 2.16 um, on a row and with every
pin on an M4 track. In x, the first columns had the pins of the unturned tiles centred on M5
tracks, and the router put a via on each such pin whose M4 cover reached the rail. Those columns
were left with over 4,000 violations, while the mirrored ones, whose pins lay halfway between two
M5 tracks, were left with 4 violations each. The pin edges now snap to 0.144 um (three M5 and four M3 tracks), at 0
for a mirrored tile and at 0.120 um for an unturned one, so that every pin lies halfway between
two M5 tracks.

These units also repair hold to 60 ps instead of 10 ps. A tile's inputs have a hold time of
50 ps, and the registers that write a column can sit across the core from it. sme_csr missed
hold at BC by 6.75 ps with a margin of 10 ps, and by 5.62 ps with 30 ps, each time on a path from
a register to a tile's data pin. With 30 ps the worst hold slack at BC was +30.03 ps on the
global routes, so detailed routing took about 36 ps from it.

Before the presence store, sme_act of gw46q missed hold at BC twice. With 60 ps it missed by
7.69 ps at the output ``ob_res_o``, launched by a register whose clock came 191 ps ahead of the
port clock on a die of 609 um. A second attempt with a margin of 100 ps stopped after the clock
tree, because the second hold repair reached its cap of 75,136 buffers with 12,943 ends still
short of the margin, so that margin was taken back out. On commit 7ef676b, under the earlier
budgets, the unit closed whole at both builds with the shared settings (table below).

``ob_res_o`` is driven straight from the head register of the outbound result FIFO
(``u_ob_fifo.head_data_q``), so the port already has a register of its own. What makes these
paths tight is the virtual clock, which has one latency that spans both corners. A timing report
to the ports of the routed layout of ``make pnr-gw46q-sme_act`` gives it 279.22 ps early and
512.11 ps late, while the clock of ``head_data_q[45]`` arrives at 298.31 ps at BC and 481.66 ps
at WC. An output therefore needs about 214 ps of data delay at BC to meet hold, and the same path
has +562.55 ps of hold slack at WC. Hold repair now meets it, with +79.35 ps at ``ob_res_o[45]``.
The worst hold at BC is +30.81 ps at ``alloc_o[12]``, from ``alloc_length_q``, whose clock
arrives at 290.19 ps. We did not isolate why the earlier attempts fell short, since the presence
store changed the die (628 um instead of 609) and the placement. A clock for each corner would
remove this pessimism, but the settings do not give one yet.

sme_ins has no RAM tiles and takes the shared settings. Its whole layouts, search tree
included, now close at both builds, and their routed netlists are proved equal in about 3
minutes at gw4q and 6 at gw46q. The earlier proof was stopped unfinished after 28 minutes. Its
reference had x on the tree's read ports, because the node arrays hold 384 entries behind a
9-bit index. Under the proof's rules the netlist must agree whatever such an x holds, so the
checker has to show that no read past the last node reaches a register or a port, which takes
an argument over reachable states. The tree now returns zero for such a read, and the findings
of the reference no longer name these ports. The guard costs 1,456 cells of synthesis (125,332
against 123,876 at gw4q) and takes the synthesis slack from +294.9 to +229.1 ps.

We ran the proof step of the layout by hand on the gw4q synthesized netlist, with two threads,
once for each version of the tree. With the new tree it passed in about 5 minutes. With the old
one the search was still at work after 42 minutes, when the run was ended from outside, so the
comparison has no finished time for the old tree.

Layouts of sme_csr, sme_act and sme_ins
---------------------------------------

The table lists every layout of these units since the tile columns came in, and the last one
before them, with the stock macro placement. The earlier rows were run as
``make pnr-BUILD-UNIT PNR_MAX_CELLS=100000000 PNR_THREADS=3`` under ``nice`` and the later rows
as ``make pnr-BUILD-UNIT PNR_THREADS=3``, each beside other layouts and simulations on
a machine with 8 cores, so the run times (wall clock, synthesis and the equivalence proof
included) vary with the load. The slacks are in ps. Placed cells count the buffers of the
repairs and leave out fill and tap cells. A layout is met when every net is routed, no DRC
violation is left, no slack is negative and the routed netlist is proved equal to its RTL. The
commit is that of the RTL and settings the run used. sme_act and sme_ins are laid out whole
although they are over 40,000 cells. Every row ran under the earlier budgets. The layouts of
sme_csr and sme_act under the composed budgets are in the first table of Layout results, and
sme_ins, sme_act_counter and sme_act_maint have the same RTL today as on 6069632.

.. list-table:: Layouts of sme_csr, sme_act and sme_ins
   :header-rows: 1

   * - Unit
     - Build
     - Synthesized cells
     - Placed cells
     - WC setup / hold
     - BC setup / hold
     - Result
     - Run time
     - Make target
     - Commit
   * - sme_act_counter
     - gw4q
     - 5,123
     - 
     - 
     - 
     - stock macro placement: 1,321 DRC violations and unrouted nets, the flow stopped after routing
     - 
     - ``make pnr-gw4q-sme_act_counter``
     - eeeb346
   * - sme_act_counter
     - gw4q
     - 5,123
     - 
     - 
     - 
     - first columns, with the pins of unturned tiles on M5 tracks: 4,131 DRC violations, and extraction stopped on the shorts
     - 
     - ``make pnr-gw4q-sme_act_counter``
     - before ed47086
   * - sme_csr
     - gw4q
     - 15,701
     - 29,478
     - +296.87 / +29.37
     - +543.36 / -6.75
     - missed hold at BC, routed clean, proved equal
     - 2 min 28 s
     - ``make pnr-gw4q-sme_csr``
     - ed47086
   * - sme_csr
     - gw4q
     - 15,701
     - 29,918
     - +250.88 / +52.26
     - +527.23 / -5.62
     - missed hold at BC, routed clean, proved equal
     - 6 min 26 s
     - ``make pnr-gw4q-sme_csr``
     - d9145eb
   * - sme_csr
     - gw4q
     - 15,701
     - 34,665
     - +106.31 / +71.12
     - +445.09 / +13.02
     - met, proved equal
     - 3 min 35 s
     - ``make pnr-gw4q-sme_csr``
     - 459d340
   * - sme_csr
     - gw46q
     - 15,927
     - 36,247
     - +45.47 / +73.11
     - +423.07 / +5.57
     - met, proved equal
     - 3 min 50 s
     - ``make pnr-gw46q-sme_csr``
     - 459d340
   * - sme_act
     - gw46q
     - 53,540
     - 138,467
     - +74.63 / +40.70
     - +484.30 / -7.69
     - RTL before the presence store: missed hold at BC at an output port, routed clean, proved equal
     - 10 min 29 s
     - ``make pnr-gw46q-sme_act``
     - c70f106
   * - sme_act
     - gw46q
     - 53,540
     - 
     - 
     - 
     - RTL before the presence store, hold margin 100 ps: the hold repair after the clock tree reached its buffer cap and the flow stopped
     - 2 min 56 s
     - ``make pnr-gw46q-sme_act``
     - 57d251b
   * - sme_ins
     - gw4q
     - 124,042
     - 183,849
     - +352.42 / +18.43
     - +578.04 / +9.15
     - RTL before the presence store: routed clean, no negative slack; the equivalence proof was stopped unfinished after 28 minutes, so not met
     - 24 min to the routed layout, synthesis included
     - ``make pnr-gw4q-sme_ins``
     - 92a6bd2
   * - sme_act
     - gw4q
     - 45,193
     - 113,882
     - +159.73 / +46.08
     - +528.15 / +23.83
     - met: 0 DRC violations, 0 unrouted nets, proved equal
     - 4 min 16 s
     - ``make pnr-gw4q-sme_act``
     - 7ef676b
   * - sme_act
     - gw46q
     - 53,751
     - 146,660
     - +55.60 / +83.82
     - +413.31 / +30.81
     - met: 0 DRC violations, 0 unrouted nets, proved equal
     - 17 min 8 s
     - ``make pnr-gw46q-sme_act``
     - 7ef676b
   * - sme_ins
     - gw4q
     - 125,332
     - 183,341
     - +391.16 / +26.48
     - +594.67 / +7.66
     - met: 0 DRC violations, 0 unrouted nets, proved equal in about 3 minutes
     - 12 min 47 s
     - ``make pnr-gw4q-sme_ins``
     - 6069632
   * - sme_ins
     - gw46q
     - 129,804
     - 217,152
     - +312.95 / +21.22
     - +551.36 / +9.15
     - met: 0 DRC violations, 0 unrouted nets, proved equal in about 6 minutes
     - 18 min 8 s
     - ``make pnr-gw46q-sme_ins``
     - 6069632
   * - sme_act_counter
     - gw4q
     - 5,123
     - 12,363
     - +203.21 / +64.71
     - +874.27 / +51.04
     - met: 0 DRC violations, 0 unrouted nets, proved equal
     - 1 min 58 s
     - ``make pnr-gw4q-sme_act_counter``
     - 6069632
   * - sme_act_counter
     - gw46q
     - 5,123
     - 12,363
     - +203.21 / +64.71
     - +874.27 / +51.04
     - met: 0 DRC violations, 0 unrouted nets, proved equal
     - 3 min 0 s
     - ``make pnr-gw46q-sme_act_counter``
     - 6069632
   * - sme_act_maint
     - gw4q
     - 6,877
     - 13,891
     - +359.33 / +22.34
     - +785.40 / +8.23
     - met: 0 DRC violations, 0 unrouted nets, proved equal
     - 2 min 31 s
     - ``make pnr-gw4q-sme_act_maint``
     - 6069632
   * - sme_act_maint
     - gw46q
     - 15,300
     - 29,243
     - +188.29 / +12.81
     - +731.86 / +9.29
     - met: 0 DRC violations, 0 unrouted nets, proved equal
     - 3 min 36 s
     - ``make pnr-gw46q-sme_act_maint``
     - 6069632

Units over one layout
---------------------

Five units of gw4q and five of gw46q are over 40,000 cells when synthesized as their own top
under the layout constraints. ``make synth-parts-BUILD-UNIT`` synthesizes one unit that way with
every module below it kept whole and lists the cells and flops of each part, which shows where
the cells go. The figures below are from that target on an earlier RTL, and it has not been
run on the current one.

.. list-table:: Units over one layout
   :header-rows: 1

   * - Unit
     - gw4q cells
     - gw46q cells
     - Largest parts (gw4q)
   * - sme_tss
     - 624,185
     - 1,254,644
     - stash 239,028, hash 52,739, and each of the 16 banks 19,852
   * - sme_ins
     - 117,722
     - 119,235
     - search tree 92,141 (82,643 at gw46q)
   * - sme_sad
     - 90,628
     - 176,297
     - maintenance 33,854, scrubber 28,537, lookup 18,315
   * - sme_seq
     - 84,433
     - 84,433
     - check pipeline 32,485 (its result queue 13,993), update pipeline 30,705, sme_life
       10,250, commit queues 9,136
   * - sme_act
     - 48,710
     - 57,770
     - the two result queues, 14,526 and 14,420

sme_r2p of gw46q is 15,988 cells since the field walkers replaced the prefix lists, so it is
laid out whole again. In gw46q the stash of sme_tss synthesizes alone to 402,661 cells, the
hash to 133,799 and a bank to 34,261 (``make pnr-gw46q-PART``), because bank slots and stash
entries are 409 bits wide against 212 in gw4q.

Smaller tables would not bring any of these units under the limit. The sizes that a build
configuration sets (``BankRows``, ``NumPolicies``, ``NumSas``, ``SadRows``) are the depths of
tables that are RAM tiles already, so a smaller table removes tiles and shortens the read mux
across their rows, and little else. What fills the units is sized by the constants of
``sme_pkg`` and ``sme_ins_pkg`` and by the key width:

* sme_tss decodes 128 words in every lookup, the 64 bank slots in the banks and the 64 stash
  entries in the stash, and compares all 128 in the match stage. The stash holds its 64 entries
  of 212 bits in flops with a decoded copy of each, and every bank slot and stash entry has
  its own write-back encoder.
* The search tree of sme_ins keeps 384 nodes in flops and compares every node against the rows
  of the current probe in every cycle. Only the row field of a node shrinks with ``BankRows``,
  which is why the tree is 10% smaller at gw46q.
* The maintenance engine, the scrubber and the lookup of sme_sad each hold and decode whole
  buckets of both ways, five slots each, and gw46q doubles them with its 128-bit key.
* The result queues of sme_act and sme_seq hold 32 results of 129 and 125 bits in flops.

A build at smaller sizes would also turn a table of 4,096 bits or fewer into flops, which adds
cells. We have therefore not added such a build. Each unit needs a split instead:

* sme_act: the two result queues on their own, or their entries in a register file tile as in
  ``sme_fifo_ram``. Either leaves about 19,800 cells. sme_act is laid out whole at both builds
  all the same (Layouts of sme_csr, sme_act and sme_ins).
* sme_sad: the lookup, the maintenance engine and the scrubber each on their own. This needs no
  change at gw4q, where the unit closed whole under the earlier budgets (Layout results). At gw46q the engine (64,544) and the scrubber (57,463) are still over, and would
  have to be split by way.
* sme_seq: the check pipeline, the update pipeline, and sme_life with the commit queues, each
  with its own RAM tiles.
* sme_ins: the tree in banks of at most about 96 nodes, each with its own compare, which is a
  change to the RTL. The rest of the inserter is 25,581 cells. sme_ins is laid out whole all the
  same (Layouts of sme_csr, sme_act and sme_ins).
* sme_tss: the banks with their match and write-back fit alone, but the stash and the hash are
  over the limit. The unit is now laid out as the parts described below.

The parts that stand alone today are laid out as their own tops from the same config and
constraints as the units (``PNR_PARTS_unit`` in the Makefile): the parts of sme_tss, the
maintenance and counter blocks of sme_act, the lookup, maintenance engine and scrubber of sme_sad, and the
submodules of sme_seq (Layout results). A part's ports get the same budgets as a unit's. These layouts leave
out the rest of their unit, such as the ping-pong RAM wrappers and the report merge of sme_sad
(9,922 cells at gw4q). In gw46q the maintenance engine and the scrubber of sme_sad are over
40,000 cells themselves (56,803 and 56,416 in their layouts on 325938a). The counter block of sme_act and sme_csr route clean with their tiles in columns
(RAM tile columns above).

sme_tss
-------

We tried sme_tss of gw4q whole twice (``make pnr-gw4q-sme_tss``, 539,999 cells and 64 RAM
tiles after synthesis). Neither attempt reached a result of its own. The first, at the shared
15% core utilization, had a die of 1,309 um, and the kernel ended global placement after 10
minutes because the machine had run out of memory, with the router at 4.1 GB. The tiles are 70%
of the cell area, so the second attempt took a core utilization of 40% (a die of 803 um, which
the 8,200 ports still fit), and it ended the same way after 4.5 minutes at 4.8 GB. Both times
other jobs held most of the 23 GB of the machine, and the router was the largest process. The
gw46q unit (1,098,820 cells) needs about twice the memory, so it was not tried whole.

sme_tss is therefore wiring between parts that lay out alone. Our first split cut the unit
along its pipeline, and the match stage, the stash and the maintenance engine each took all 128
words as ports (see the attempts below). Paths from port to port got only 40% of the period
under the shared budgets, and every bit of those thousands of ports needed hold buffers, so
neither the match stage nor the stash closed, and the engine never got a layout. We now keep
the work on an entry next to the words it reads. Each bank and the stash match their own
entries, make their own probe flags and build their own write-back, with the same three
modules (``sme_tss_match``, ``sme_tss_probe`` and ``sme_tss_update``), and the parts pass each
other registered fields, with the few exceptions below.

.. list-table:: Parts of sme_tss
   :header-rows: 1

   * - Part
     - Instances
     - Holds
   * - ``sme_tss_ctrl``
     - 1
     - init sweep, wheel, slot stages, the valid and context of the candidates, lookup error
       report
   * - ``sme_hash``
     - 1
     - tuple registers, masks and the 16 hash ways
   * - ``sme_tss_bank``
     - 16
     - copies of the shared inputs, address mux and register, RAM tiles, output register, the
       four ECC decoders, and the match, probe flags, read words, refusal and write-back
       encoders of its four entries
   * - ``sme_tss_stash``
     - 1
     - copies of the shared inputs, the 64 stash entries in flops with their decoders, match,
       probe flags, read word, refusal and write-back encoders
   * - ``sme_tss_mnt``
     - 1
     - the request, slot and operation registers of the maintenance engine, the scrubber, the
       arbiter between the scrubber and the inserter, and the probe rows, read words and
       refusal of its response

No part has a combinational path from an input port to an output port, except the wheel's
handshake with the selectors (below). A signal that every bank needs is registered again inside
each bank and the stash, so that no register outside them drives all 17 parts. For this,
control and the engine hand the banks each slot one cycle before its stage, and the copies hold
it in the stage itself:

.. list-table:: Shared inputs of the banks and the stash
   :header-rows: 1

   * - Input
     - Driven by
     - Taken in
     - Copy used in
   * - ``init_done_i``, ``sweep_row_i``
     - control's init sweep
     - every cycle
     - address stage (banks only)
   * - ``address_valid_i``, ``address_maint_i``
     - control, stage 2
     - every cycle
     - address stage (banks only)
   * - ``address_op_i``
     - the engine's ``front_q``, which holds an operation from its entry to its address stage
     - every cycle
     - address stage (banks only)
   * - ``slot_i``
     - control, stage 6
     - every cycle, the key and context only with a valid slot
     - match stage
   * - ``op_i``, ``scrub_i``
     - the engine's ``op_q`` and ``scrub_q``, which hold an operation from its address stage to
       its match stage
     - every cycle
     - ECC and match stages
   * - ``tuple_lens_i``
     - the tuple registers of the hash
     - every cycle
     - match stage (banks only)

Each bank now builds its own address from the hash row, its copy of the slot bits and its copy
of the operation, with the init sweep first, then a maintenance slot, then a lookup, and its
own write-back on top. The init sweep reaches the bank RAMs one cycle after control counts it,
which is still before any lookup or operation can reach an address stage.

The copy of the tuple lengths is one cycle older than the tuple registers. A probe's group flags
therefore use the lengths of the cycle before its match stage. The inserter writes a tuple only
with no policy present, when no probe of it is in flight, so the two always agree in practice.

The read words and the refusal are registered beside the word register. The operation is
known from the ECC stage on, so a bank selects its four read words and the refused slot from
the decoder outputs and registers them at the end of that stage, together with the words. The
stash decodes the slot of a read, and that of a write for its refusal, two cycles ahead, and
registers its 64-way select of the decoders one cycle ahead. The engine then ORs the 16 banks
and the stash into its response register in the match stage as before, so the answers to the
inserter keep their timing. The assertions ``ReadKept`` and ``RefusalKept`` check that the
registered words and refusal equal those of the word registers in the match stage.

The engine counts the init sweep with its own counter and registers the phase a cycle ahead,
so that its ready and its entry into a slot come from its own registers. It also holds the
scrubber and the arbiter, because the arbiter's ready and request would otherwise pass from the
inserter through control to the engine in one cycle. The scrubber's start, its finds and its
reports keep their cycles.

The outputs below still leave their part through gates after a register, and each must settle
within the output budget of 600 ps. In the syntheses of ``make pnr-split-gw4q-sme_tss`` and
``make pnr-split-gw46q-sme_tss`` on 325938a, at ideal clocks, ``mnt_req_ready_o`` misses by
5.9 ps at gw4q and meets with 23.6 ps at gw46q. In the layout of sme_tss_mnt at gw4q it is the
worst setup endpoint and meets with 25.4 ps. The other outputs of the table are not among
the 400 worst endpoints, which end at +375.3 ps and +321.3 ps.

.. list-table:: Outputs that leave a part of sme_tss through gates
   :header-rows: 1

   * - Part
     - Output
     - Gates after the registers
   * - ``sme_tss_ctrl``
     - ``address_stage_o``, ``match_stage_o``
     - one AND of the stage's valid and maintenance flops
   * - ``sme_tss_mnt``
     - ``inject_o``
     - one AND of ``pending_q``, ``phase3_q`` and ``block_q``
   * - ``sme_tss_mnt``
     - ``mnt_req_ready_o``
     - the arbiter's ready: the engine's ``init_done_q`` and ``pending_q``, and the
       scrubber's request (the 64-bit NOR of ``finds_q``, ``busy_q``) against its due count
       (``slots_q`` compared with 12), about six levels

The wheel's ``ob_req_ready_o``, ``ib_req_ready_o`` and ``accept_o`` still follow
``ob_req_valid_i`` and ``ib_req_valid_i`` through the round robin in the same cycle. They face
the selectors and sme_top rather than another part of sme_tss. Registering them would move the
accept a cycle later and needs a cycle taken out elsewhere in the 24-cycle lookup, which we have
not done.

A write-back does not cross a part. A bank writes its new row through its own address register
in the slot after the operation, which control leaves empty, so the bank needs no priority over
the slot's own request there. The stash writes its entries at the end of the match stage. Each
bank and the stash have their own encoders, 128 in all, and at gw4q each encoder is about 520
cells.

Behaviour at the ports of sme_tss, the lookup latency (``TssLatency``) and the timing of the
maintenance port are unchanged. The testbenches reach into ``g_bank[n].u_bank`` with its RAM,
``u_stash.stash_q``, ``u_mnt`` and its scrubber ``u_mnt.u_scrub``. The stash stays one part with
all 64 entries, because the top-level error tests read and write its flops as one array in
``u_stash``. That makes it the largest part.

The engine still takes a read word from every bank and from the stash, 15,057 ports at gw4q,
which all end in the OR in front of its response register. Its pins go on every track of the
edge instead of every second one, and its die is sized for the pins (``PNR_DIE_*`` in
``syn/pnr/config.mk``, about 0.055 um of edge per pin).

With its parts kept whole, ``make pnr-split-gw4q-sme_tss`` counts 619,899 cells at gw4q on
325938a: the stash 233,739, each bank 19,919, the hash 53,853, the engine 9,424 and control
4,172, and 7 wiring cells in sme_tss itself. ``make pnr-split-gw46q-sme_tss`` counts 1,183,702:
the stash 410,793, each bank 38,417, the hash 133,633, the engine 16,775 and control 7,826, and
3 wiring cells outside the parts. Both pass their parts check. The worst slack of these
syntheses at ideal clocks is -291.3 ps at gw4q and -310.0 ps at gw46q, both at ``accept_o`` of
the wheel, from ``init_done_i`` and from ``ib_req_valid_i``. These are paths from port to port,
which the composed budgets cannot hold (Port budgets).

The cell counts of ``make synth-parts`` below are of the RTL before the banks and the stash took
their own copies of the shared inputs and registered their read words and refusal, and that
target has not been run since.

``make synth-parts-gw4q-sme_tss`` counts 624,185 cells for the unit at gw4q: the stash
239,028, each bank 19,852, the hash 52,739, the engine 8,617 and control 5,910. The other 259
cells sit in sme_tss itself, outside every part. They are 257 buffers that synthesis puts on
the slot and the operation where these fan out to the 16 banks and the stash, and two tie
cells for the bank numbers. At gw46q (``make synth-parts-gw46q-sme_tss``) the unit is 1,254,644
cells: the stash 459,926, each bank 39,739, the hash 132,381, the engine 15,395, control
10,514, and 604 cells in sme_tss itself, whose kinds we have not listed.

Every part is laid out as its own top with ``make pnr-BUILD-PART``. The layouts on the current
RTL are in the first table of Layout results. The table below keeps the earlier layouts, under
the earlier budgets, of sme_hash, whose RTL has not changed since. Slack is in ps, the cells
are those of synthesis and those placed (buffers included, fill and tap cells not), and the
run time is from synthesis to the proof on a machine shared with other jobs. A layout that
met routed every net with no DRC violation and no negative slack at either corner, and the
equivalence check proved its routed netlist equal to its RTL. The commit column names the RTL
and settings that a layout ran with.

.. list-table:: Layouts of the parts of sme_tss (``make pnr-BUILD-PART``)
   :header-rows: 1

   * - Part
     - Build
     - Synthesized / placed cells
     - WC setup / hold
     - BC setup / hold
     - DRC, unrouted
     - Run time
     - Result
     - Commit
   * - ``sme_hash``
     - gw4q
     - 52,684 / 67,572
     - +636.6 / +14.1
     - +1,089.8 / +6.0
     - 0, 0
     - 4 min
     - met, proved
     - 810873d
   * - ``sme_hash``
     - gw46q
     - 133,799 / 179,255
     - +498.2 / +16.4
     - +978.4 / +5.7
     - 0, 0
     - 10 min
     - met, proved
     - 810873d

The first bank layouts, with the shared hold margin of 10 ps, met at gw4q (25,768 placed
cells, WC +253.3 / +28.4, BC +529.5 / +9.0) and missed hold at BC by 2.65 ps at gw46q (54,010
placed cells, WC +144.7 / +24.6, BC +444.0 / -2.65, 5 minutes). Routing had taken about 12.7 ps of
hold slack there, so the banks repair hold to 40 ps. On 325938a the engine places 4.5 times
its synthesized cells at gw4q and 6.3 times at gw46q. On the earlier RTL nearly all of the
added cells were input buffers and hold buffers on the read words.

The first stash layout of gw4q (205,064 cells after synthesis) was stopped in clock tree
synthesis. Its read mux took the slot of a read straight from ``op_i``, so the path from
``op_i`` to ``read_entry_o`` ran from port to port, and after the clock tree it missed setup by
406.8 ps on 204 endpoints, still 173.5 ps after eight rounds of repair. That was the first
step towards the registered read words and refusal described above.

The first split, in which the match stage, the stash and the engine took all 128 words as
ports, was laid out once per part. The control part, the banks and the hash closed at gw4q and
the control part and the banks at gw46q, on that RTL. The match stage of gw4q (55,626 cells)
was stopped after clock tree synthesis. Its key compare ran from the slot key at its inputs to
``key_match_o`` at its outputs, which the engine read in the same cycle, so that path had only
the 40% of the period left between the two port budgets. Hold repair found 9,684 endpoints
short and stopped at its cap of 21,884 buffers, and the worst setup slack was then -936.9 ps
(``slot_i[14]`` to ``key_match_o[63]``). The stash of gw4q (127,839 cells, 27,330 pins on a die
of 380 um) was placed, but after the clock tree about 28,000 endpoints were short of hold,
nearly all of them inputs into the stash flops. The stock repair stopped at its cap after
34,662 buffers, and the second repair of ``syn/pnr/hold.tcl`` reached its own cap after 124,787
more and ended the run with an error. The hash of gw46q (133,799 cells) was stopped in global
routing at the deadline, and the engine had no layout on either build. The layouts in the table
above replace the figures of that split.
