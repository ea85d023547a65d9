=====================
Smelter-SPD design
=====================

Smelter-SPD classifies packets against an ordered IPsec policy list and, once the SA side
is built, finds the SA of each inbound ESP packet. Everything runs on one 400 MHz clock.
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
     - delay line, later the SA update pipeline; result queue written at c+23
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
  a cuckoo move path of up to 128 moves, reading only, and then executes it from its free
  end backwards. Each move writes the entry's new copy before clearing the old one, and a
  lookup reads every bank in one cycle, so no lookup in flight misses a moving entry. The
  search never uses a slot already on its path, because a path that returns to a slot
  overwrites an entry when executed backwards. Entries that fit nowhere go to the stash,
  and a policy that cannot be placed at all is rolled back and refused.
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
command, checks its fields, runs it locally (NOP, codes decided by the field checks) or in
sme_ins, and queues exactly one completion before it pops the next. Datapath events may
use only 63 entries of the queue, so a completion always finds room. The interrupt is the
OR of the enabled status bits.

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

Build configurations
====================

Each build has its own ``sme_cfg_pkg`` under ``rtl/cfg`` and its own file list: ``gw4`` at
full size and ``gw4q``, with a quarter of the bank rows, policies and SAs, for layout.
