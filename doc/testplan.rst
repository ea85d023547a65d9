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
