=============
Design review
=============

The plan was reviewed before any RTL was written, by readers who had no part in it and
worked from the requirements and the plan alone. A second reading of the plan against the
requirements added the cases in the second table. Each row gives the failing case, its
severity, what was done about it, and the test or run that shows it. "Not built" means the
unit that needs the fix is not in this release, and the rule is already in the
specification.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 22 8 30 40

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - DELETE D, ADD D2 (its replacement, rolled back for a full stash), COMMIT. The new list has neither, so D's traffic falls through to a bypass policy.
     - high
     - A failed staging command marks the batch failed. COMMIT of a failed batch is refused with ``BATCH_FAILED`` and leaves the epoch alone. ABORT clears the mark.
     - Top level: ``cls_batch_failed``, ``batch_failed`` (control tests). Unit: ``failed_batch`` (sme_ins). Model: ``make model``.
   * - The path search moves an entry with a double-bit error, or an increment writes back a corrupt counter with a fresh code, so a bad value looks valid.
     - high
     - Every maintenance read returns an uncorrectable flag per entry. Such a word is never re-encoded: it is left bit for bit or poisoned, is never moved, and retire and abort skip it.
     - Unit: ``tss_refuse``, ``tss_ecc`` (sme_tss), ``uncorrectable_victim``, ``poison_during_move``, ``write_refusals`` (sme_ins), ``act_ecc`` (sme_act), ``seq_ecc_master`` (sme_seq), ``sad_ecc``, ``sad_move_error`` (sme_sad). Top level: ``err_move``, ``err_delete_modify``, ``err_sa_state``.
   * - A full completion and event queue loses rekey events, or a hot poisoned slot floods it so that a command's completion never finds room.
     - high
     - Datapath events may use at most 63 of the 64 entries. An SA records an event as reported only once it is queued. ECC events are posted once per address, through the error log.
     - Unit: ``event_limit`` (sme_csr), the error log tests of ``make test-ecc``, the hot poisoned slot tests of ``make test-tss``, ``seq_limits`` (sme_seq). Top level: ``evq_full`` (control tests), ``model_dropped_expiry``, ``err_hot_slot`` (a poisoned slot read by every lookup: one entry, one event, the repeat count saturates and a NOP still completes), ``err_counter_hot``, and ``err_table_action`` to ``err_table_limits`` (one entry and one event per bad word of every table).
   * - Policy 7 owns inbound SA A. Policy 7 is deleted and its id reused for another peer's policy, which A's packets then pass.
     - high
     - Policy ids carry a generation, bumped when the id is freed. The ib check compares id and generation.
     - Top level: ``cls_ib_rules``.
   * - The SA check replica is read every cycle, so it is never scrubbed, and one error in it would stop an intact SA.
     - high
     - The master's scrub rewrites the replica row. A replica error fails that check only.
     - Unit: ``seq_ecc_replica``, ``seq_rate`` (sme_seq). Top level: ``err_sa_state``, ``err_table_replica`` (repaired without stopping the SA), ``err_scrub_measure`` (every table's scrub pass under full load, slowest 262,143 cycles).
   * - Allocations on one SA in slots t, t+1, t+2 and t+4: the last reads the row before t's write lands, with nothing left in the pipeline to forward from, and reissues t's number.
     - high
     - Forward from every older operation whose write lands after this operation's read. The policy counters follow the same rule.
     - Counters: ``act_counter_back_to_back``, ``act_counter_clear_race`` (sme_act), ``cls_counters``. SA pipeline: ``seq_alloc_gap``, ``seq_alloc_stream``, ``seq_commit_stream`` (sme_seq), ``model_forward_gap``, ``sa_alloc_full_rate``, ``sa_reorder``, ``sa_pair_distance``, ``sa_check_after_commit``, ``err_master_window`` (top level), ``make model`` (sapipe-forward fails as expected without the rule).
   * - DELETE X, ADD Y, COMMIT, COMMIT. The second COMMIT flips back during the first one's retire, and lookups see half-retired rows.
     - high
     - No command starts until drain and retire finish. A COMMIT with nothing staged completes without flipping.
     - Top level: ``cls_empty_commit``. Unit: ``empty_commit``, ``retire_blocks_commands`` (sme_ins). Model: ``make model``.
   * - At 148.8 Mpps each way, the SA update slots left to commits give them about 100 M/s, and a 1-in-8 scrub share takes 1.31 ms per pass.
     - high
     - A fixed 16-slot schedule: 12 allocation slots, then 2 commit, 1 command and 1 scrub slot, with commits taking every unused slot.
     - ``seq_rate`` (sme_seq: at least 3 commits in every 16 cycles under full allocation load, a scrub pass in 262,144 cycles), ``make test-sa-measure`` (0.5625 commits per cycle), the SA pipeline model (``make model``).
   * - Renumbering 500 policies of 8 entries at 80% fill by copying entries needs 4,000 free slots.
     - medium
     - Each entry holds a priority per epoch. A priority modify rewrites the staging priority in place, and retire copies it.
     - Unit: ``modify_and_abort``, ``random_ops_400`` (sme_ins). Top level: ``cls_equal_priority``, ``cls_churn``.
   * - gw46 buckets of 2 entries fill to about 90% and leave no margin at 85%.
     - high
     - A gw46 bank holds 128 buckets of 4 wide entries.
     - Top level on gw46: ``cls_fill``, ``cls_fill_v6`` and ``cls_fill_host`` (``make test-top46-sim-NAME.1``), each with no refusal below 85%.
   * - Any-to-any policies with ports 1 to 65534 expand to 30 entries with one masked key in a tuple with port length 0, so the third such policy is rolled back.
     - high
     - The inserter skips a tuple whose masked-key group is full. The tuples after reset split wide port ranges over several port lengths.
     - Unit: ``wide_port_groups`` (sme_ins). Top level: ``cls_tuple_order``, ``cls_cross_product_tuples`` and the fill tests ``cls_fill``, ``cls_fill_host``, ``cls_fill_subnet`` and ``cls_fill_range``, which report stash use by cause. The tuple rule is in the specification (Choosing tuples). ``cls_cross_product`` and ``cls_random_wildcard`` still fail under the reset tuples (known issue).
   * - 16,384 inbound SAs in 16,384 SA hash slots, where a two-way four-slot cuckoo table fails near 98%.
     - medium
     - Five slots per bucket, 20,480 slots, 80% load.
     - Unit: ``sad_fill`` (80% of the slots, none refused, lookups of moving keys never missed), ``sad_full`` (first refusal at 95 to 96%) (sme_sad).
   * - 128 candidates need 7 compare levels on a 37-bit key, which do not fit four stages at two levels a stage.
     - medium
     - 4-way groups with 6 parallel compares and a one-hot select, 128 to 1 in 4 stages.
     - Unit: ``pri_tree_random``, ``pri_tree_directed`` (sme_pri). Top level: ``cls_latency``. Timing: ``make synth``.

Second reading
==============

.. list-table::
   :header-rows: 1
   :widths: 22 8 30 40

   * - Failing case
     - Severity
     - Outcome
     - Covered by
   * - A cuckoo move path that returns to a slot already on it: executed backwards, one entry overwrites another, which can no longer be found.
     - high
     - Fixed. The path search checks every new victim slot against the whole path in parallel and picks another victim, or fails the search, when it is already on it. The same rule is stated for the SA hash.
     - Unit: ``revisit_rule`` and the assertion ``PathNeverRevisits`` (sme_ins), the path assertion of sme_sad with ``sad_fill``. Top level: ``model_path_revisit``. Model: ``make model``.
   * - Retuning a tuple or its seed while policies are stored: lookups hash to other buckets and miss stored entries, and delete can no longer find them.
     - high
     - Fixed. TUPLE_SET is refused with ``TABLES_NOT_EMPTY`` while any policy is present in either epoch.
     - Top level: ``check_tuple_set`` (control tests), ``cls_tuple_set``. Unit: ``tuple_set`` (sme_ins).
   * - An upset in an unprotected live-value bit of a 1R1W array built from two single-port macros makes an outbound SA reissue a number.
     - high
     - Already handled. The design has no live-value table: two-port arrays are tiled from the kit's two-port register-file macros, so every bit of state is inside a SECDED word.
     - RAM wrapper tests in ``make test-common`` (macro builds).
   * - After a reset of the block alone, an old commit held by the crypto engine matches a new SA that got the same index and generation.
     - high
     - Fixed. ENGINE_SYNC is required after every reset: until then every commit is answered ``STALE`` and SA_ADD is refused.
     - Top level: ``model_reset_stale_commit``, ``sa_reset_traffic``. Unit: ``seq_sync`` (sme_seq). Model: ``make model`` (sapipe-fence fails as expected without the rule).
   * - An inbound SA's expiry event is dropped for a full queue, and its later packets are all refused as stopped, so no later operation raises it again.
     - high
     - Fixed. The SA scrub, and every later operation on the row, raise a limit event that the row owes.
     - Top level: ``model_dropped_expiry``. Unit: ``seq_limits`` (sme_seq). Model: ``make model`` (sapipe-scrub fails as expected without the rule).

Later changes
=============

These cases were found after the first release was built, by tests written from the
specification, by the proofs and by reading the RTL. Their fixes change how the inserter
keeps a repaired action row, how the event merge and the completion and event queue take
their inputs, and what the error log does at a clear. These changes have not had a review by
readers outside the work.

.. list-table::
   :header-rows: 1
   :widths: 22 8 30 40

   * - Failing case
     - Severity
     - Outcome
     - Covered by
   * - A repaired POLICY_DELETE in a batch of more than 64 ids: the journal overflows, the retire walks every id without the repair mark, and the id is never freed.
     - medium
     - Fixed. The repair marks sit in the action row, so the journal and the walk over every id both see them.
     - Top level: ``err_repair_big_batch``. Unit: ``repair_big_batch`` (sme_ins).
   * - A repaired POLICY_DELETE of a free id counts down the present policies, so TUPLE_SET is accepted while a policy is present and rehashes its entries away.
     - high
     - Fixed. A repair reads presence from the id's presence word, and the present count moves only where presence changes.
     - Top level: ``err_repair_free_id``. Unit: ``repair_free_id`` (sme_ins).
   * - A repair of a present policy whose every entry SLOT_CLEAR removed took presence from the entries it found, so the policy looked free: its repaired POLICY_DELETE left it counted and TUPLE_SET refused for good, and its repaired POLICY_MODIFY counted it twice.
     - medium
     - Fixed. Each id has a presence word per epoch, apart from the action row and under its own SECDED code, and a repair takes presence from it whatever the row and the tables hold.
     - Unit: ``repair_cleared_entries``, ``repair_presence`` (sme_ins), ``act_presence``, ``act_reports``, ``act_scrub_words`` (sme_act). Top level: the verifier's tests of the delete and modify cases.
   * - ABORT of a repair leaves the policy absent in both copies with its entries still in the tables, and POLICY_DELETE then answers ``NO_POLICY``, so the entries can never be removed.
     - high
     - Fixed. The row keeps a held mark, and a held row that no repair in the batch wrote is taken as lost, so a later delete or modify repairs it again.
     - Top level: ``err_repair_abort``, ``err_repair_lost_row``. Unit: ``repair_abort`` (sme_ins).
   * - Limit events ready in every cycle keep the error log's event waiting without bound, and ECC_LOG_CLEAR in that window drops it uncounted.
     - medium
     - Fixed. The error log's event waits at most one cycle at the merge, the limit event that gives way stays owed, and an event owed at a clear is still posted.
     - Top level: ``err_merge_meet``, ``err_merge_full``, ``err_merge_clear``.
   * - An event offered in every cycle with the event stage full keeps a completion waiting while the queue has room, and the command sequencer with it.
     - medium
     - Fixed. A completion is taken in the cycle it is offered whenever the queue has room, entries enter in the order taken, and an event that meets a full stage beside a completion is dropped and counted.
     - Proof: ``evq_wait``. Top level: ``evq_event_stream``.

Row-grouped SA tables
=====================

The SA state master and check replica are built as row groups, which lengthens the reads and
writes of the SA update pipeline, so more older operations write after a younger one has read,
and the same-cycle paths between parts are cut. A review of that change found the cases below.
Each test named here passed on the design before the change (simulator, seeds 1 to 3, and
Verilator, gw4 seed 1), and passes on the changed design in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 30 40

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Protect results miss the fixed 24-cycle latency. An outbound lookup accepted in cycle c has its allocation asked for at c+17 and answered at c+22 with no spare stage, and a group register and a final registered multiplexer move the answer to c+23 and the result to c+25, or a read-address tree to c+26.
     - high
     - Fixed. sme_act asks for the allocation at c+16 with the SA handle from its action ECC register and keeps or drops the ask at c+17, so an allocation that the result rules refuse dies in the read stage before a number is spent. The master's read address comes from per-group copies of the issue register, and its row groups add one read cycle. The older operations that the longer read adds are compared a stage ahead, so the compute stage's forward mux keeps four sources.
     - Top level: ``sa_protect_latency`` (1,200 protect results, each exactly 24 cycles after acceptance, numbers 1 to 1,200 in request order), on gw4 and gw46. Unit: ``seq_same_sa`` (two operations on one SA at every distance up to the read-to-write distance plus 2), dropped asks in ``seq_random``.
   * - A registered limit flag lets an allocation pass a hard limit. With a hard packet limit of 100 and a count of 99, allocation A reaches the limit at compute in cycle t, its stop flag leaves a register at t+1, and allocation B on the same SA computes at t+1 from A's row, not yet stopped, and is given number 101.
     - medium
     - Fixed. sme_life hands each limit over from a register as a bound (limit minus one, limit minus length), and the compares sit in the compute stage of the update pipeline (sme_seq_reach), so the reach flags are never registered and the next operation on the SA forwards a row that is already stopped.
     - Top level: ``sa_limit_consecutive`` (the allocation that reaches 100 and one in the next accepting cycle, for hard, soft and both limits), ``sa_pair_distance`` (a hard limit set below the count under allocations and commits). Unit: ``seq_limit_pairs``.
   * - A registered event take loses or doubles events. A offers ``SA_SOFT_LIMIT`` in its write stage in cycle t while B on the same SA forwards A's row, and the take is known only at t+1. If A writes the event as reported and the take failed, the rekey event is never raised, and if not, B offers it again and it is queued twice.
     - medium
     - Fixed. The take stays in the offer cycle but comes from the receiver's flops only: the queue works out its room a cycle ahead from its registered counts, and the error log's turn at the merge is a flop set a cycle ahead when its event loses a round. The write stage marks the event reported in the cycle it is taken.
     - Top level: ``err_limit_full_merge`` (pairs of commits on one SA into the queue at its event share, beside error log events that win the merge, then exactly one event per SA once there is room), ``sa_limit_consecutive`` (one event per limit with allocations back to back). Unit: ``seq_event_yield_full``. Proofs: ``evt_merge``, ``evq``, ``evq_wait``.
   * - The sweep can end before its last writes land. Through a write tree deeper than the read path, the sweep's write of the last row lands after ``INIT_DONE``, and a commit on that index accepted in the next cycle reads the row first, so its write-back lands after the sweep's word.
     - low
     - Fixed. The master and replica are grouped in eight tile rows, so their write tree is one register deep at the quarter size and two at full size, and the sweep's last write lands before ``INIT_DONE`` with the sweep still one cycle a row, as the specification gives it.
     - Top level: ``sa_last_row`` on gw4 and gw46 (a commit and a check on the last SA row taken in the first cycle after the sweep, and SA_READ, ENGINE_SYNC and SA_ADD of that row pushed during it). Unit: ``seq_same_sa`` (a commit and a read on the last row in the first cycle after the sweep).
