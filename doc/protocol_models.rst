===============
Protocol models
===============

Two protocols of the block are changed by one engine while others read them: the policy
tables during a commit, and the SA state while commits, checks and allocations meet on one
SA. We checked both with small Murphi models before their RTL was written. The policy
commit model (``model/commit.m``) follows the messages between the host, the inserter, the
priority unit and the lookups. The SA pipeline model (``model/sapipe.m``) follows the SA
update pipeline cycle by cycle, with the check path that reads its replica, the crypto
engine's commits, the host's SA commands and a reset of the block. ``make model`` turns
each model into C with rumur, compiles it with ``-O2 -mcx16`` and runs every configuration
to the end. It is not part of CI.

Every check below is an assertion, an invariant, a liveness property (from every reachable
state a state that meets it can be reached) or a cover. A cover that is never reached fails
the run, so a check cannot pass because its case never happened.

Policy commit model
===================

The host sends one command at a time and waits for its completion. The inserter takes a
command only when it is idle, so a command pushed after a COMMIT completion waits until
drain and retire have finished. It stages POLICY_ADD, POLICY_DELETE and a priority
POLICY_MODIFY into the epoch that is not E. Every slot holds an entry with a valid bit and
a priority for each epoch. A COMMIT of a failed batch is refused with ``BATCH_FAILED``, a
COMMIT with nothing staged completes without a flip, and any other COMMIT asks the
priority unit to flip E. The priority unit flips and acknowledges, and the inserter then
posts the completion. The priority unit later reports that no lookup of the old epoch is
left before its table read, and the inserter retires one bank row per step, the stash
last. ABORT runs the same scan the other way and then completes.

A new entry goes to a free slot in the most specific tuple it fits that has one, way 0
before way 1. When no tuple it fits has a free slot, the inserter searches a move path in
each of them in turn, one probe per step, and may pick any occupied slot of the bucket it
probes as the next victim. The path is executed from its free end. Each move reads its
slot again and writes the entry it finds there, as sme_ins does, and the old copy is
overwritten by the next move or, last, by the new entry. An assertion checks that the
entry read back is the one the search recorded for that slot. An entry that finds no place in any tuple goes to the
stash, and when the stash is full the policy is rolled back: its own staged entries are
freed and the moves of other entries stay. A lookup takes E when it is accepted, may wait
any number of steps, and then reads one bucket per bank and the whole stash in one step.

A message that its receiver's state does not expect stops the run with an error: a
completion with no command waiting, a second completion before the first was taken, a flip
acknowledge or a drained notice outside the state that waits for it. A rollback that
cannot find one of its staged entries stops the run too.

.. list-table:: Sizes
   :header-rows: 1

   * - Item
     - Model
   * - Tuples
     - 2, each 2 ways (banks) of 2 rows of 2 slots, 16 slots in all
   * - Stash
     - 1 entry
   * - Policies
     - 3, with 2, 3 and 2 entries, priorities 0 and 1
   * - Lookup keys
     - 3 (k0 matched by all three policies, k2 by two, k1 by one)
   * - Move bound
     - 4 moves
   * - Lookups in flight
     - 1

The entries are laid out so that requests collide at this size. Keys k0 and k1 share row 0
of both ways of tuple 0, and k2 uses row 0 of way 0 and row 1 of way 1, which gives the
only way out of a full pair of buckets. Five entries compete for the four slots of that
pair, and only the one on k2 can leave it. Policies 1 and 2 each have an entry that fits no
tuple, so with one stash entry the second of them to be added is always rolled back, after
its first entry may already have moved others. We used a single stash entry rather than two
because it makes this collision with the fewest entries.

The run checks the following:

* Every lookup result equals a first-match scan (lowest priority value, then lowest policy
  id) of the list committed when the lookup was accepted. That list is the old one before
  the flip and the new one after it, so no result mixes the two, and a lookup accepted
  after a COMMIT completion sees the new list.
* Between commands, every policy of the committed list has each of its entries valid in E
  exactly once, every policy of the staging list has each entry valid in the other epoch
  exactly once, and the priorities match the lists. After a retire or an abort both epochs
  agree and no entry is left that is valid in neither.
* Every entry sits in a bucket that its key reaches, or in the stash.
* A POLICY_DELETE or POLICY_MODIFY of a listed policy finds every entry.
* Every move reads back the entry that the search recorded for its slot.
* Every command completes and the inserter returns to idle (liveness).
* Covers: a lookup in flight across a flip, a lookup during a move, a retire under a
  lookup, a move path at the bound, a rollback after an entry was placed, an entry in the
  second tuple, a full stash, an empty COMMIT and a refused COMMIT.

The model leaves out SECDED words and poisoning, the scrubber, the skip of a full group of
equal masked keys, a victim's move into another tuple that it fits (sme_ins may make one,
the model keeps every victim in the tuple being searched), the per-epoch action table and counters, TUPLE_SET, the range-to-prefix
expander (each policy's entries are fixed), more than one lookup in flight and the wheel
(a lookup may be accepted at any step). The host sends only commands that pass
validation, and reuses a policy id only after the retire of its delete. A path search
that fails at the move bound is never reached at this size, because a free end is always
in reach, so a rollback is only caused by the stash.

SA pipeline model
=================

The SA update pipeline has six stages: issue, RAM, RAM register, ECC, compute and write.
Allocations arrive in wheel phases 1 to 3, so the 16-slot schedule gives slots 1 to 3, 5 to
7, 9 to 11 and 13 to 15 to outbound allocations. Of the phase-0 slots, 0 and 8 go to
commits, 4 to SA commands and 12 to the scrubber. A commit takes any allocation slot
without an allocation and slot 4 when no command waits. An operation reads the master row
in the RAM stage, before a write in the same cycle lands, and computes with the row as
written by every older operation on the same SA. It writes the master row and, for an
inbound SA, the check replica in the write stage, where it also answers and posts at most
one owed event, the soft one first. The scrub operation rewrites the replica from the
master and, in the fixed design, posts a limit event that the row shows as reached but not
yet reported. The pipeline never stalls. Commits wait in their queue, and the model's crypto
engine sends a commit only in a slot open to commits.

The check path matches the SA's key, then reads the replica, infers the high bits as in
RFC 4303, Appendix A, and applies the window. The two are separate steps, so an SA delete
can meet a check in flight. A passing packet goes to the crypto engine, which holds up to
two commits, sends either one in any slot open to commits, chooses the ICV result, and
expects the answers in the order it sent them. The host adds and deletes SAs, sends
ENGINE_SYNC and reads events. A delete removes the key, waits for the check path to drain,
and then sends an operation that invalidates the rows and increments the generation. A
reset clears the pipeline, the queue and every row (generation 0) and raises the fence.
The crypto engine is not reset, keeps what it holds and may send again a commit whose
answer the reset discarded. Until ENGINE_SYNC every commit is answered ``STALE`` and SA_ADD
is refused. A commit takes the fence as it stood when it was sent, because the RTL marks
each commit with the ENGINE_SYNC state as it enters the commit queue. An event is recorded
in the row only when it is queued, and every allocation or commit on a live row posts an
event still owed.

.. list-table:: Sizes
   :header-rows: 1

   * - Item
     - Model
   * - SA indices
     - 2 (index 0 outbound, index 1 inbound), generations of 2 bits
   * - Outbound numbers
     - 1 to 4, soft limit at 2 packets, the fifth allocation is refused and stops the SA
   * - Inbound numbers
     - 1 to 7, 2 low bits and 1 high bit, window of 2
   * - Inbound packet limits
     - soft 2 and hard 3 (soft 1 and hard 2 in the run ``sapipe-life``)
   * - Crypto engine
     - 2 commits held
   * - Check path
     - 1 packet in flight
   * - Event queue
     - 1 free datapath entry

An early version with both SAs in one run and a 4-bit window did not finish (we stopped it
after 400 s and more than 37 million states). The two SAs share no row, only the slot
schedule and the event queue, so each side runs alone and keeps both of those. ``sapipe-
ob`` runs the outbound SA with an allocation possible in every allocation slot, deletes and
a reset. ``sapipe-ib`` runs one inbound SA with commits free to take every open slot, back
to back, and no delete or reset. ``sapipe-life`` runs the inbound SA with deletes and a
reset under full allocation load, so commits only get slots 0, 8 and 4. A commit orphaned
by a delete or a reset keeps its handle, but its number is set to 1, since the fixed design
refuses it whatever its number.

The model's software follows four rules so that a liveness check cannot be met by a
shortcut: it resets the block at most once per run, deletes only an SA with no event owed,
sends ENGINE_SYNC only when the crypto engine holds no commit from before the reset, and
never deletes an index a fourth time while a commit for it is held, which would bring its
generation round again.

The runs check the following:

* No outbound number is issued twice, each is above the previous one, and none passes the
  last number (an assertion and the range of the counter).
* No inbound number is committed twice, and none below the window. A check never passes a
  number already committed, so a check accepted after a commit's answer sees the commit.
* A commit is accepted only for a packet that was checked on the same SA.
* Every commit is answered, in the order it was sent, and no answer comes without a commit.
* Every limit event is eventually queued, every held commit is eventually answered and
  every SA command completes (liveness).
* Covers: back to back allocations, an allocation refused at exhaustion, an outbound event
  dropped on a full queue, back to back commits, commits sent out of order, an ICV failure,
  a duplicate refused, the low bits wrapping inside the window, hard expiry with commits
  outstanding, an inbound event dropped on a full queue, a check in flight while a delete
  waits, a commit refused as stale and a commit held across a reset.

The model leaves out byte limits, sequence-number limits other than exhaustion, numbers
without extended sequence numbers, SECDED words (the uncorrectable flag and stop on error),
the SA hash (one key per SA), rekey and the policy's owner check, the limits table as a RAM
of its own with the scrubber's write-back of it, and the policy counters. The commit queue
is left out too, so a commit enters the pipeline when the crypto engine sends it. The
exhaustion event shares the hard-limit flag of the row, where the RTL keeps a flag of its
own. The model shifts the window map, while the RTL keeps it in place and indexes it by
the low bits of the number, which is the same set of numbers. The window is 2 bits rather
than 4 to keep the runs short. In ``sapipe-ib`` deletes and resets are left out, and in
``sapipe-life`` the window sees at most two passing packets per SA.

Results
=======

The figures are from ``make model`` on a machine shared with other jobs, with two
verifier threads for a run that must pass and one for a run that must fail. The states,
rules and seconds are the verifier's own figures, and the seconds include the liveness
pass. The two commit rows come from a later run than the SA pipeline rows. The whole target
took 7 min 19 s of wall time in the earlier run, compiling included. The rows of the
SA pipeline model come from a later run of its six targets of ``make model``, after the
model took the slot plan and commit queue rule of the RTL. That machine ran about five
jobs per core, so those seconds are longer than on a quiet machine.

.. list-table::
   :header-rows: 1

   * - Run
     - Configuration
     - Expected
     - States
     - Rules fired
     - Seconds
   * - ``commit``
     - as written
     - no error
     - 1,340,482
     - 3,900,458
     - 136
   * - ``commit-path``
     - path rule off
     - a move reads back an entry other than the one its search recorded
     - 18,697
     - 49,560
     - 1
   * - ``sapipe-ob``
     - outbound SA
     - no error
     - 455,742
     - 1,357,335
     - 57
   * - ``sapipe-ib``
     - inbound SA, no delete or reset
     - no error
     - 1,015,941
     - 2,465,235
     - 114
   * - ``sapipe-life``
     - inbound SA, deletes and reset, full load
     - no error
     - 2,791,969
     - 9,520,060
     - 99
   * - ``sapipe-forward``
     - outbound, forwarding from the write stage only
     - an outbound number issued twice
     - 927
     - 1,730
     - 0
   * - ``sapipe-fence``
     - as ``sapipe-life``, no fence after reset
     - a commit accepted for a packet not checked on its SA
     - 5,245
     - 12,388
     - 0
   * - ``sapipe-scrub``
     - as ``sapipe-ib``, scrub raises no events
     - liveness of limit events violated
     - 1,015,941
     - 2,465,235
     - 99

Every run ended as expected. Each run that must fail stops on its first error, which is
why it explores few states, except ``sapipe-scrub``, whose liveness check runs after the
full search.

What the models found
=====================

Each counterexample is kept as a test input in ``dv/tests/cases``, written as commands and
port events with the expected outcome of the fixed design.

.. list-table::
   :header-rows: 1

   * - Case
     - What happens
     - Rule that prevents it
   * - ``model_path_revisit``
     - Policy 2's entry finds both buckets full. The search picks C, A, C again and then B,
       and the free end is in row 1 of way 1. Executed backwards with moves that write the
       search's record, the path writes C into two slots and loses A, and the later
       POLICY_MODIFY of policy 0 cannot find A. Run by hand with every error counted rather
       than the first, the same variant also gave lookup results that differ from the
       committed list. Now that each move reads its slot again, the run with the path rule
       off stops on the same path, where the last move reads back A in place of C.
     - The move search never picks a slot that is already on its path.
   * - ``model_forward_gap``
     - Two allocations on one outbound SA, in slots 11 and 14 with the scrub slot between.
       The second reads the row before the first writes it and computes after the first
       has left the pipeline. With forwarding from the write stage alone it issues the same
       number. The first version of the model, with allocations in phases 0 to 2, found the
       same case in slots 14 and 1.
     - Every operation is forwarded from every older operation on its SA whose write lands
       after its read, which in this pipeline reaches four slots back.
   * - ``model_reset_stale_commit``
     - A commit for handle (1, 0) is held across a reset. The host adds index 1 again,
       which gets generation 0, and the old commit is accepted on the new SA.
     - After a reset every commit is answered ``STALE`` and SA_ADD is refused until
       ENGINE_SYNC.
   * - ``model_dropped_expiry``
     - A soft-limit event takes the last free entry, and the commit that reaches the hard
       limit stops the SA and loses its event. Later packets stop at the check, so no
       operation visits the row and the event never comes.
     - The scrub operation posts every limit event that its row shows as reached but not
       reported.

The first run of the policy commit model also stopped on a drained notice that reached the
inserter before the flip acknowledge, while the inserter still waited for the flip. We
send both notices in order on one channel, so drain is only judged after the flip has been
seen. This is internal to the block and has no test.

With the rules above in place, ``commit``, ``sapipe-ob``, ``sapipe-ib`` and
``sapipe-life`` pass.

Decisions for the specification
===============================

Writing the models forced the following choices. Each is given as the rule it becomes.

* A lookup uses the epoch current in its accepting cycle for every table it reads, and its
  result is the first match of that epoch's list (as the interface specification already
  states). A lookup accepted after a COMMIT completion always uses the new list, because
  the completion is posted after the flip.
* The move search never picks a slot already on its path. A move reads its slot again and
  writes what it finds, so a word that turned uncorrectable after the search is seen and
  left in place, and with the path rule the slot still holds the victim the search
  recorded. The re-read alone would not remove the hazard of a path that returns to a
  slot: the entry found there would be written into the bucket planned for another entry,
  which its key does not reach once a bank has more than two rows. This last point is
  reasoning, not a run.
* A POLICY_DELETE or POLICY_MODIFY skips an entry of the policy that it finds nowhere,
  because only SLOT_CLEAR of an uncorrectable slot can have removed it (interface
  specification, POLICY_DELETE and POLICY_MODIFY). The block does so too. The model
  differs, because it has no SLOT_CLEAR. There a missing entry can only come from a fault of
  the protocol, so the command ends with a code of the model's own and the run stops with an
  error.
* A policy id is reused only after the retire of its delete.
* Allocations arrive in wheel phases 1 to 3. Of the four phase-0 slots, slots 0 and 8 go to
  commits, slot 4 to SA commands and slot 12 to the scrubber.
* A commit is judged in this order: ``STALE`` (generation mismatch, or no ENGINE_SYNC since
  the reset), ``STOPPED``, ``ICV_FAIL``, then the window (``TOO_OLD``, ``DUPLICATE`` or
  accepted).
* The answer to a commit and its write to the check replica happen in the same cycle, and
  a check reads the replica at least one cycle after it is accepted, so a check accepted
  after a commit's answer sees the commit.
* A check whose inferred high half falls below 0 (possible while T is small) or past the
  last high half (possible when T is near the end of the sequence space) is answered
  ``TOO_OLD``.
* A commit must reach the block before its SA index has been deleted 2^G times, G being the
  width of the generation. The specification gives G and states this limit for the crypto
  engine.
* A reset discards every commit in flight without an answer. The crypto engine may send
  such a commit again, and it is answered ``STALE`` until ENGINE_SYNC.
* The operation that reaches a hard limit completes normally and stops the SA, and a
  commit answered ``STOPPED`` still posts an event that its row owes.
* The write stage posts at most one event per operation. When an operation reaches the soft
  and the hard limit at once, the soft event goes first and the hard one stays owed.
* A commit is judged ``STALE`` by the ENGINE_SYNC state of the cycle in which it was taken
  into the commit queue.
