=========
Test plan
=========

Control path
============

The control tests drive ``sme_top`` through its AXI4-Lite port only. The testbench
``tb_ctrl`` instantiates the full gw4 top with the AXI host model ``sme_axil_host`` and
leaves the selector, SA and commit channels idle (valid low, result ready high), except in
``ready_init``. A test is picked with ``+test=NAME`` and its random choices with
``+seed=N``. Every test ends with one line, ``PASS NAME`` or ``FAIL NAME: reason``, and a
failing test also calls ``$fatal``. RTL assertions stay on.

The host model puts the AW and W channels in a random order and adds random delays on
AW, W, AR and the B and R ready, drawn from its own seed. Tests are written from the
*Smelter-SPD interface specification* alone. Expected values come from the specification
and from ``sme_pkg`` and ``sme_cfg_pkg``, so for gw4 the ID reads 0x5350_0100 and CONFIG
reads 0x0000_0EC8 (256 bank rows, 4,096 policies, 16,384 SAs, single stack).

Running
-------

``make test-ctrl`` runs every entry of ``CTRL_RUNS`` in ``dv/tests/ctrl/ctrl.mk`` in the
simulator and in Verilator (``--binary --timing --assert``, variables randomly
initialized). Directed tests run on seed 1, ``reset_traffic`` also on seeds 2 and 3, and
``random`` on seeds 1 to 5. Each run writes ``build/logs/ctrl_TEST.SEED_sim.log`` or
``build/logs/ctrl_TEST.SEED_vl.log``. ``make test`` then counts the verdicts and fails on
any ``FAIL`` line or log without a verdict, unless the test is listed in
``dv/known_failures.txt``. A build error, a crash, a failed RTL assertion or a run over
900 s therefore counts as a failure.

A single run in the simulator needs the file list ``dv/tests/ctrl/ctrl.f``, the top
``tb_ctrl`` and the plusargs ``+test=NAME +seed=N``.

Checks that run in every test
-----------------------------

.. list-table::
   :header-rows: 1

   * - Check
     - Specification section
   * - B and R responses hold with their payload until taken.
     - Ports
   * - ``bresp`` is OKAY or SLVERR, ``rresp`` is OKAY.
     - Registers
   * - No B or R response without an open request, including after a reset.
     - Reset and initialization
   * - AXI ready and valid outputs and ``irq_o`` are never unknown outside reset.
     - Ports
   * - Every selector result answers an accepted request, in order, with its tag.
     - Latency and throughput
   * - ``sa_res_valid_o`` and ``commit_rsp_valid_o`` stay low.
     - Ports

Tests
-----

Status is the result of ``make test-ctrl`` on the gw4 file list as it stands, where
"passes" means every seed passed in both simulators.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Specification section
     - Status
   * - ``reg_reset``
     - Every register at its reset value right after reset and again after the sweep.
       STATUS reads 0 during the sweep and 0x1 after it. The sweep takes at least the
       256 bank rows.
     - Registers, Reset and initialization
     - passes
   * - ``reg_access``
     - SCRATCH, IRQ_ENABLE and the 24 staging words are read-write without aliasing.
       IRQ_ENABLE keeps bits 2:0 only. Writes to ID, CONFIG, the levels and the head words
       are ignored. Writing ones to STATUS and IRQ_STATUS changes nothing while the sticky
       bits are clear. EVENT_DROPS reads 0 after a write. A plain write to CMD_PUSH pushes
       a command, the staging words survive the push, and CMD_PUSH and EVQ_POP answer
       reads with OKAY.
     - Registers
     - passes
   * - ``reg_strobe``
     - Every one of the 16 strobe patterns on SCRATCH, IRQ_ENABLE, CMD_ARG0 and CMD_ARG23
       writes exactly the enabled bytes.
     - Registers
     - passes
   * - ``reg_unmapped``
     - All 983 unmapped words read 0 with OKAY. Writes of ones to them answer OKAY and
       change no mapped register, push nothing and pop nothing.
     - Registers
     - passes
   * - ``id_config``
     - ID and CONFIG hold the gw4 values.
     - Registers
     - passes
   * - ``nop_order``
     - Eighteen NOPs pushed in a burst complete with OK in push order with their tags,
       including 0x0000 and 0xFFFF. NOP ignores its argument words, and bits 15:8 of
       CMD_PUSH are not taken as opcode. Reserved bits of EVQ_HEAD0 and EVQ_HEAD1 read 0.
     - Commands, Completion and event queue
     - passes
   * - ``cmdq_overflow``
     - With no pops, 128 or 129 pushes are taken until CMDQ_LEVEL and EVQ_LEVEL both read
       64. The next push gets SLVERR within 64 cycles, sets STATUS.CMD_OVERFLOW and
       IRQ_STATUS.CMD_OVERFLOW and raises ``irq_o`` with that enable. A second push is
       refused too. A W1C write with byte 0 disabled keeps either bit. Every accepted command
       completes in order, the lost ones never do. Both sticky bits hold until cleared
       by their own W1C write, and a NOP completes afterwards.
     - Registers, Completion and event queue, Where requests meet
     - passes
   * - ``evq_order``
     - 300 NOP, SA and undefined opcodes in random bursts. After each burst EVQ_LEVEL
       equals the number of queued completions, CMDQ_LEVEL is 0 and EVQ_NONEMPTY follows
       the level. Each pop lowers EVQ_LEVEL by one and completions keep push order.
     - Completion and event queue
     - passes
   * - ``evq_full``
     - 100 NOPs with no pops. EVQ_LEVEL stops at 64, and CMDQ_LEVEL plus EVQ_LEVEL plus
       STATUS.BUSY accounts for all 100. After every pop a blocked command completes and
       the level returns to 64, and all 100 come out in order.
     - Completion and event queue
     - passes
   * - ``evq_empty``
     - The six head words read 0 after the sweep and after popping completions with many
       bits set (ENGINE_SYNC with tag 0xFFFF, and POLICY_ADD with result data).
     - Registers
     - passes
   * - ``evq_pop_empty``
     - Pops of the empty queue change nothing, and later completions are neither lost nor
       doubled. A write to EVQ_POP with no byte enabled still pops.
     - Registers
     - passes
   * - ``irq``
     - EVQ_NONEMPTY follows the queue and ignores writes. ``irq_o`` follows
       ``IRQ_STATUS & IRQ_ENABLE`` for each enable setting and rises with a completion.
       EVENT_DROPPED stays clear.
     - Ports, Registers
     - passes
   * - ``bad_opcode``
     - All 242 undefined opcodes complete with BAD_OPCODE, echoing opcode and tag, and
       leave STATUS alone.
     - Commands
     - passes
   * - ``not_built``
     - SA_ADD, SA_DELETE, SA_READ and ENGINE_SYNC complete with NOT_BUILT for zero, all-one
       and random arguments.
     - Commands
     - passes
   * - ``check_policy_add``
     - BAD_FIELD for action 3, IPv6, and low above high in each of the four ranges, and
       with bits 15:12 of ARG0 set. Equal bounds are accepted and the second address words
       are ignored in gw4. BAD_FIELD is found before ID_IN_USE, and ID_IN_USE ignores bits
       15:12. Refused adds leave the policy absent (POLICY_READ) and mark the batch.
     - Commands, POLICY_ADD
     - passes
   * - ``check_policy_modify``
     - BAD_FIELD for action 3, with or without the action change bit, and with no change
       bit. NO_POLICY for a valid modify or delete of an absent id, after the field
       checks. A modify of a staged policy changes the epoch 1 copy only.
     - Commands, POLICY_DELETE and POLICY_MODIFY
     - passes
   * - ``check_tuple_set``
     - BAD_FIELD for address lengths above 32 and port lengths above 16. Lengths of 32 and
       16 are accepted, and bits of ARG0 above 2:0 and the unused bits of ARG1 are ignored. With a policy staged the
       command is refused with TABLES_NOT_EMPTY, bad lengths still give BAD_FIELD, and
       after ABORT it is accepted.
     - Commands, TUPLE_SET
     - passes
   * - ``check_slot_clear``
     - BAD_FIELD for row 256 and above, bucket slot 4 and above, stash slot 64 and above.
       In-range slots of the swept tables give NOT_POISONED, with ignored bits set in
       ARG0 and ARG1.
     - Commands, SLOT_CLEAR
     - passes
   * - ``batch_failed``
     - A POLICY_ADD refused with BAD_FIELD sets STATUS.BATCH_FAILED, and COMMIT then gives
       BATCH_FAILED (twice) with the epoch unchanged. ABORT clears the mark, and an empty
       COMMIT completes with OK without flipping STATUS.EPOCH. A refused delete and a
       refused modify mark the batch the same way. Refused commands that stage nothing
       (undefined opcode, SA_ADD, TUPLE_SET, SLOT_CLEAR) do not. A COMMIT of an add
       reports epoch 1 in data 0 and sets STATUS.EPOCH, and a COMMIT of its delete
       returns to epoch 0.
     - COMMIT and ABORT
     - passes
   * - ``reset_traffic``
     - Four resets, asserted between clock edges at random points after 20 to 119
       pushes, while commands are queued and a push and a register read are open. Right after each
       reset every register reads its reset value with STATUS 0. After the sweep and 1,000
       more cycles nothing has completed, no AXI response arrives for the cut-off
       requests, and a new NOP completes first.
     - Reset and initialization, Where requests meet
     - passes
   * - ``axi_first_cycle``
     - A write and a read valid in the cycle the reset releases both complete with OKAY
       within 16 cycles, with the ID value and the written SCRATCH. A push and a STATUS
       read in that cycle also succeed, and the NOP completes after the sweep.
     - Reset and initialization
     - passes
   * - ``init_commands``
     - Five commands pushed during the sweep stay in the command queue until INIT_DONE
       (CMDQ_LEVEL counts each push as soon as it is answered, BUSY is clear and nothing
       completes), then complete in order.
     - Reset and initialization, Commands
     - passes
   * - ``push_capture``
     - The staging words are copied at the push. Two POLICY_ADDs wait for the sweep while
       the words are rewritten, and complete with OK and BAD_FIELD as their words were
       at push time.
     - Reset and initialization, Commands
     - passes
   * - ``ready_init``
     - With valid held high on all four request channels, every ready is low during
       reset. The selector lookups are not taken while STATUS still shows the sweep
       running, also after a reset in the middle of the sweep, and are taken within 8
       cycles of the STATUS read showing INIT_DONE. Each lookup gets its result, except
       one taken four cycles before a reset, which gets none. ``sa_req_ready_o`` and
       ``commit_req_ready_o`` stay low throughout.
     - Reset and initialization, Ports
     - passes
   * - ``random``
     - 3,000 random operations with AXI delays of up to 6 cycles and random
       ``awprot`` and ``arprot``: writes with random
       strobes and reads of the read-write registers against a register model, a write
       and a read at once, reads and writes of unmapped and read-only addresses, W1C
       writes to clear sticky bits, EVENT_DROPS, pushes of NOP, SA and undefined opcodes,
       head reads and pops, and pops of the empty queue. Levels, STATUS, IRQ_STATUS and
       ``irq_o`` are checked against bounds the model can prove. All completions are then
       drained in order and the model compared once more.
     - Registers, Completion and event queue
     - passes

Limits
------

These checks are weaker than the specification, or absent, for the reasons given.

* BAD_ID cannot be reached for any command in gw4. The id field is 12 bits wide and there
  are 4,096 policies. The tests only show that bits 15:12 are not taken as part of the id.
* EVENT_DROPS, EVENT_DROPPED and the event entries need datapath events, which the control
  path cannot raise. Their clear values and the write-clear of a zero count are the only
  checks here.
* The read value of CMD_PUSH and EVQ_POP, the result data of NOP, BAD_OPCODE and NOT_BUILT,
  and the data of an empty COMMIT are not given by the specification and are not checked.
* The sweep length is only bounded. It must be at least the 256 bank rows and is allowed
  up to the SA table size plus 1,024 cycles. INIT_DONE is read 4,100 cycles after the
  release on the present RTL.
* "Answers from the first cycle after reset" is read as every request raised in that cycle
  being taken and answered, within 16 cycles. The RTL takes the first AW in the third
  cycle after the release and answers the write and the read within 5 cycles. A stricter
  reading, ready high in the first cycle, would fail.
* Lookups after the sweep are checked against the STATUS read that shows INIT_DONE, not
  against the cycle the sweep ends, which is not visible at the ports.
* ``irq_o`` is sampled three cycles after the register access that changes it.
* ``evq_full`` takes STATUS.BUSY as set while a command waits for room in the completion
  queue, because such a command has left the command queue.

Planned tests
=============

Each counterexample of the protocol models is kept as a test input in
``dv/tests/cases/`` and will become a simulation test when the RTL it needs exists.

.. list-table::
   :header-rows: 1

   * - Test input
     - What it will check
     - Needs
   * - ``model_path_revisit.txt``
     - A move path that would return to a slot already on it is never executed, and no entry is lost.
     - Keys whose bucket hashes collide at the top level. The rule is tested at unit level by ``revisit_rule``.
   * - ``model_forward_gap.txt``
     - Two allocations on one SA in update slots 14 and 1 get different numbers.
     - The SA side.
   * - ``model_reset_stale_commit.txt``
     - A commit held across a reset is answered ``STALE`` until ENGINE_SYNC.
     - The SA side.
   * - ``model_dropped_expiry.txt``
     - A hard-limit event dropped for a full queue is raised again by the SA scrub.
     - The SA side and the scrubber.

Classifier
==========

The classifier tests drive ``sme_top`` through both selector channels and the AXI4-Lite
port, and check every result and every completion against a reference model. The
testbench ``tb_cls`` holds the gw4 top, the AXI host model ``sme_axil_host``, a request
driver ``sme_sel_driver`` and a result sink ``sme_sel_sink`` on each selector channel,
and idle drivers on the SA and commit channels. A test is picked with ``+test=NAME`` and
its random choices with ``+seed=N``. Every test ends with one line, ``PASS NAME`` or
``FAIL NAME: reason``, and a failing test also calls ``$fatal``. RTL assertions stay on.

The driver raises valid with a set probability in each cycle in which it holds a request,
and the sink raises ready with its own probability, each from its own seed. Both log the
cycle of every handshake, which gives the latency and acceptance figures below.

Reference model
---------------

``sme_ref_pkg`` is written from the *Smelter-SPD interface specification* alone. It holds
the policy list of each epoch (present, selector, priority, action, SA handle and
generation per id), the epoch bit, the batch mark and the tuple lengths. Each completion
read from the queue is handed to the model together with the command, and the model
checks the code and the result data, then applies the command. It implements the check
order and codes of every policy command, the prefix-cover count of each range and the
cross product behind TOO_MANY_ENTRIES, generations that move on when a delete is
committed, and the COUNTER_READ bounds described below.

TABLE_FULL depends on the hash and cannot be predicted. Where the model expects OK it
takes a TABLE_FULL completion as the outcome (policy not added, batch failed). The one
TABLE_FULL it predicts is a policy with an entry that no tuple can hold, for example a
full wildcard once tuple 7 has a source length. Tests that stay far below capacity count
every other TABLE_FULL as a failure.

A lookup result must equal a first-match scan of the committed list, sorted by priority
and then by id, with the result rules of the specification. The model keeps one version
of the committed list per COMMIT completion read. A lookup accepted while a COMMIT has
been pushed but its completion not yet read may match the old or the new version. A
lookup accepted after the completion was read must match the new one. Results are checked
once the model holds every version the lookup may have used.

Counters are followed through the results themselves. Every result with ``matched = 1``
adds one packet and the request's length to the policy it names. A COUNTER_READ under
traffic must return at least the count when it was pushed and at most the count when its
completion was read plus every lookup still in flight. Once the traffic has drained, the
value must match exactly. A clearing read takes its value out of the model's count.

The model also holds the SA rules of the specification's *SA state* section (the 256-bit
window with the high-half inference of RFC 4303, outbound numbering and the packet, byte
and sequence limits). The SA channels are not built, so only the self-test exercises
them.

Running
-------

``make test-cls`` runs every classifier test in the simulator and in Verilator
(``--binary --timing --assert``) on seed 1, and ``make test-ref`` runs the model
self-test in both. A single run is ``make test-cls-sim-NAME`` or ``make test-cls-vl-NAME``.
Logs are written to ``build/logs`` as ``NAME_sim.log`` and ``NAME_vl.log``. A run without
a verdict, a build error, an exit status other than 0 or a run over 900 s is a failure.

Plusargs set the length of the longer tests: ``+lookups=N`` and ``+policies=N`` for the
random tests, ``+commands=N`` for ``cls_churn``, ``+window=N`` for ``cls_throughput`` and
``+fill_batch=N`` and ``+fill_stop=P`` for ``cls_fill``. ``+trace`` prints every command and
completion, and ``+command_timeout=N`` sets the cycles a command may take.

Checks that run in every test
-----------------------------

.. list-table::
   :header-rows: 1

   * - Check
     - Specification section
   * - Every result equals a first-match scan of a committed list the lookup may have used.
     - Classification, Epochs
   * - Every completion matches the model, in command order.
     - Commands
   * - Results leave in request order with their request's tag. No result appears without
       a lookup in flight, in reset, or for a lookup in flight at a reset.
     - Latency and throughput, Reset and initialization
   * - A result comes no earlier than 24 cycles after its acceptance. It is valid exactly 24
       cycles after acceptance when every earlier result of its channel has left and its
       ready is high in that cycle.
     - Latency and throughput
   * - At most 32 lookups of a channel are outstanding.
     - Latency and throughput
   * - At most one lookup is accepted per cycle and never four in four consecutive cycles.
     - Latency and throughput
   * - A result held by backpressure stays valid and unchanged until it is taken.
     - Ports
   * - No lookup is accepted in reset or before a STATUS read that still showed the sweep
       running.
     - Reset and initialization
   * - ``sa_req_ready_o`` and ``commit_req_ready_o`` stay low, and the SA and commit
       channels never respond.
     - Ports

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Specification section
   * - ``ref_selftest``
     - The model on its own, with hand-written completions and results: prefix covers
       (1-65534 is 30 prefixes, 1 to 2^32-2 is 62), entry counts of 256, 258 and 3,844,
       the check order of POLICY_ADD, batches, generations, first match, owner rules,
       tuples and the stash, counters, and the SA window with both inference cases, the
       low-half wrap at the window edge, commits that move the window, and the packet,
       byte and sequence limits. Wrong answers handed to the model must be refused.
     - POLICY_ADD, COMMIT and ABORT, Classification, SA state
   * - ``cls_port_ranges``
     - Port ranges 0-65535 (1 entry), 1-65534 (30 entries) and single ports, with lookups
       on and just outside every bound on both channels.
     - Classification, POLICY_ADD
   * - ``cls_addr_range``
     - An address range of 62 prefixes (1 to 2^32-2) as source and as destination, with
       lookups on and outside both bounds and at 2^31.
     - Classification, POLICY_ADD
   * - ``cls_cross_product``
     - Policies of 16 x 16 and 2 x 2 x 8 x 8 prefixes (256 entries) are accepted and
       classify on their corners. 43 x 3 x 2 (258), 2 x 16 x 16 and 62 x 62 x 30 x 30
       are refused with TOO_MANY_ENTRIES and 257 in data 0, and mark the batch.
     - POLICY_ADD
   * - ``cls_equal_priority``
     - Four policies of one priority match by smallest id, whatever the order of their
       adds. Deletes and priority changes reorder them only after COMMIT. Priorities 0
       and 2^24-1 on both ends.
     - Classification
   * - ``cls_apart``
     - Policies equal except for VRF and direction answer only their own lookups. VRF
       4095 works. Lookups with the IPv6 family bit match nothing, and an IPv6 policy is
       refused with BAD_FIELD in gw4.
     - Classification
   * - ``cls_ib_rules``
     - MATCH, IB_MISMATCH (other id, old generation, non-protect policy) and IB_CLEAR,
       with ``matched`` and the policy kept in refusals. The outbound channel ignores the
       owner. An owner with the generation from before a delete and re-add is refused.
       Action and SA handle changes by POLICY_MODIFY.
     - Selector result, POLICY_DELETE and POLICY_MODIFY
   * - ``cls_batch_failed``
     - Under lookup traffic, a refused delete, modify or add marks the batch. COMMIT then
       gives BATCH_FAILED with STATUS.EPOCH unchanged and the old list in use. ABORT
       drops the staged changes and clears the mark, and a clean batch commits.
     - COMMIT and ABORT
   * - ``cls_empty_commit``
     - Under full lookup traffic, a COMMIT pushed right behind a COMMIT completes OK
       without a flip after the first one's retire. An ABORT with a COMMIT behind it.
     - COMMIT and ABORT, Epochs
   * - ``cls_tuple_set``
     - TUPLE_SET gives TABLES_NOT_EMPTY with a policy staged, committed, or deleted but
       not yet committed, and is accepted on empty tables. With all eight tuples
       reprogrammed, 40 random policies classify as the model says. With a source length
       in tuple 7, a full wildcard has no tuple but may go to the stash, where it must
       classify, and a policy with 90 entries that no tuple holds is refused with
       TABLE_FULL.
     - TUPLE_SET
   * - ``cls_counters``
     - 60 COUNTER_READs, half of them clearing, under traffic with random lengths and
       backpressure, then exact counters once idle, zero after a clearing read, and zero
       after a delete and re-add.
     - Counters, Where requests meet
   * - ``cls_random``
     - 150 random policies on 512 ids in committed and aborted batches, then 3,000 random
       lookups per channel with random gaps and backpressure, POLICY_READ of every id and
       the counters of every live policy. Every entry has a tuple that tells it apart
       (see the limits).
     - Classification, Epochs, Counters
   * - ``cls_random_wildcard``
     - As ``cls_random`` with wildcard addresses and ports common.
     - Classification
   * - ``cls_churn``
     - 300 random adds, deletes, modifies, commits, aborts and reads, about a quarter of
       them refused, some pushed two at a time into a retire, while both channels are
       always valid and results see 70 % ready. Final POLICY_READ and counters of every id.
     - Epochs, Commands, Where requests meet
   * - ``cls_reset_traffic``
     - Three resets between clock edges with both channels loaded and commands queued.
       Ready stays low until the sweep ends, no result is produced for a lookup in flight
       at the reset, the completion queue is empty, every lookup misses (also those aimed
       at the policies from before the reset), and policies and counters read as absent
       and zero.
     - Reset and initialization, Where requests meet
   * - ``cls_throughput``
     - Both channels always valid, results always ready, random commands and commits
       running. Over 20,000 cycles at least 3 lookups in every 4 consecutive cycles, the
       channels alternate, and at least two commits complete in the window.
     - Latency and throughput
   * - ``cls_stall``
     - The outbound result channel stalled for 2,000 cycles with both channels valid. No
       outbound lookup is accepted once 32 are outstanding, and the inbound channel gets
       3 lookups in every 4 cycles.
     - Latency and throughput
   * - ``cls_latency``
     - Every result 24 cycles after acceptance with ready high, for sparse and
       back-to-back lookups, then the every-test rule under 50 % ready.
     - Latency and throughput
   * - ``cls_fill``
     - Random policies of 1 to 15 entries with spread keys are added in batches of 32
       until the first TABLE_FULL, and on to 85 % of the 16,384 bank entries if that came
       earlier. A batch with a refusal is aborted and added again without it. The table
       that results is then classified with 300 lookups per channel.
     - Variants, POLICY_ADD

Status
------

Status is the result of ``make test-cls`` and ``make test-ref`` on the current RTL. Every
test passes in both simulators except two, which are listed in ``dv/known_failures.txt``.

* ``cls_cross_product``: the 16 x 16 policy (port ranges 1-510, wildcard addresses) is
  refused with TABLE_FULL on empty tables, and so is the 2 x 2 x 8 x 8 one. With the reset
  tuples only tuples 4 to 7 can hold these entries, and their masked keys ignore the
  source port, so at most about 16 + 16 + 8 + 8 entries fit in those buckets plus the 64
  of the stash.
* ``cls_random_wildcard``: the first TABLE_FULL comes with 534 entries held (3 % of the
  bank entries), for the same reason. Entries with short source prefixes and wide
  destination ports of one VRF and direction share a single key in tuple 7.

The specification gives no limit below the table capacity for either case, so both are
reported as failures of the POLICY_ADD placement.

Figures
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - Lookups accepted per cycle, both channels always valid and ready, commands and
       commits running (``cls_accept_rate``)
     - at least 0.75
     - 0.7500
     - ``make test-cls-sim-cls_throughput``
   * - Fewest lookups accepted in 4 consecutive cycles in that window
     - 3
     - 3
     - ``make test-cls-sim-cls_throughput``
   * - Latency with the result channel ready (``cls_latency_min``, ``cls_latency_max``)
     - exactly 24 cycles
     - 24 and 24
     - ``make test-cls-sim-cls_latency``
   * - Fill of the 16,384 bank entries at the first TABLE_FULL (``cls_fill_first_full``)
     - at least 0.85
     - 0.8660
     - ``make test-cls-sim-cls_fill``
   * - Adds refused below 85 % fill (``cls_fill_rejected_below_target``)
     - under 0.001
     - 0 (7 of 1,817 adds refused in all, every one after the first refusal)
     - ``make test-cls-sim-cls_fill``
   * - Longest POLICY_ADD near capacity (``cls_fill_longest_add_cycles``)
     - none given
     - 54,588 cycles
     - ``make test-cls-sim-cls_fill``
   * - Lookups outstanding on a stalled result channel (``cls_stall_outstanding``)
     - 32
     - 32
     - ``make test-cls-sim-cls_stall``

The Verilator runs give the same throughput, latency and stall figures.

Limits
------

* TABLE_FULL is predicted only when more entries of one policy than there are stash
  slots have no tuple. Any other TABLE_FULL is taken from the block.
* No errors are injected, so the ECC reason, ECC_ERROR, the ECC event and SLOT_CLEAR of a
  poisoned slot are not exercised. The model expects NOT_POISONED for every SLOT_CLEAR
  in range.
* The SA rules of the model run only in its self-test, because the SA channels are not
  built. The high-half inference is implemented as written. With a top below 255 and a
  high half of 0 it gives a high half of 2^32-1 for numbers just below the window.
* Where the specification is open, the tests take this reading: the generation of every
  id is 0 after reset. "Nothing staged" means no staging command completed with OK since
  the last COMMIT or ABORT. A result whose action is not protect carries SA handle 0,
  IB_MISMATCH and IB_CLEAR included. No result comes earlier than 24 cycles. The random
  commands never delete an id in the batch that added it, because the generation of such
  an id is not specified.
* Result data of failed commands and of an empty COMMIT, and the action and generation
  bits of an absent copy in POLICY_READ, are not checked.
* A COUNTER_READ under traffic is checked against bounds, and exactly only once the
  traffic has drained. The lower bound takes a result as counted by the time it leaves.
* Results taken before a reset are checked where the model knows every list they may
  have used. The rest are dropped unchecked and counted in the log.
* Channel alternation is checked in ``cls_throughput`` only, where both channels are
  always valid.
* A result later than 24 cycles is checked only for order, unless it was due at 24.
* The gw4 top runs about ten times slower in Verilator, so the Verilator run of
  ``cls_fill`` stops at half the bank entries (``+fill_stop=50``) and does not measure
  the figures.
