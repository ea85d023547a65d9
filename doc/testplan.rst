=========
Test plan
=========

Top-level testbench
===================

Every top-level test runs in one testbench, ``tb_top``. It holds the gw4 top, the AXI host
model ``sme_axil_host``, a request driver ``sme_sel_driver`` and a result sink
``sme_sel_sink`` on each selector channel, the bus and channel checks, the reference
model's scoreboard and a cycle watchdog. Everything on the SA and commit channels is placed
in ``dv/tb/tb_top_sa.svh``. A test is picked with ``+test=NAME`` and its random choices
with ``+seed=N``. Every test ends with one line, ``PASS NAME`` or ``FAIL NAME: reason``, and
a failing test also calls ``$fatal``. RTL assertions stay on.

The tests are grouped in areas under ``dv/tests/``, one folder each: ``ctrl`` for the
control path, ``cls`` for the classifier, ``sa`` for the SA side and ``err`` for error
injection. An area sits in a generate block of its own, opened in ``AREA_dispatch.svh``.
Its tests and helpers are static methods of one class, ``AREA_tests``, declared in that
block, and its variables, types and processes (bus servers, monitors) stay in the block
outside the class, in ``AREA_state.svh``. The reference model's functions are likewise
static methods of ``ref_model`` in ``sme_ref_pkg``, and the SA scoreboard's of
``sa_harness``. Each test runs in a process of its own, written with the ``TB_TOP_TEST``
macro, which claims the test at time 0 when its name was given. A name that nobody claims
fails as an unknown test. The model scoreboard runs in the areas that tell the model
about every command, which the control tests do not.

We keep the testbench in classes because Verilator inlines a module's or package's tasks
and functions at every call, but compiles a class method once. With the tests as module
tasks, one test's process became a C++ function of up to 400,000 lines and the build took
about 45 minutes. Two rules follow from running in Verilator. A class method must not
write a DUT variable that the RTL also writes with non-blocking assignments (the err area
forces the stash flops to a new value from an area process and releases them at once, so
they keep it until the RTL writes them next), and a comment must not start with the word
Verilator, which it reads as a pragma.

The driver raises valid with a set probability in each cycle in which it holds a request,
and the sink raises ready with its own probability, each from its own seed. Both log the
cycle of every handshake, which gives the latency and acceptance figures below. A test can
also drive the request lines directly, which the control tests do to hold valid through a
reset.

Running
-------

Each area's ``AREA.mk`` appends its runs, written ``TEST.SEED``, to ``TOP_RUNS`` for gw4
and to ``TOP46_RUNS`` for gw46, from one file list per build, ``dv/tests/top/top.f`` and
``dv/tests/top/top46.f``, which share the testbench's own list ``dv/tb/tb.f``. Verilator
builds the testbench once per build (``--binary --timing --assert``, variables randomly
initialized, line, branch and user coverage on) and runs every entry there:
``make test-top-vl`` and ``make test-top46-vl`` run a build, ``make test-top-vl-TEST.SEED``
and ``make test-top46-vl-TEST.SEED`` one run, and ``make test-cls-vl`` or
``make test-err46-vl`` one area. The simulator also runs a few entries of each area, listed
in ``TOP_SIM_RUNS`` and ``TOP46_SIM_RUNS``, because Verilator accepts but does not check
the sequence operators ``or``, ``within`` and ``[->N]``. Verilator is also two-state, so
the checks for unknown values (``$isunknown``, ``=== 1'b1``) can fail only in those
simulator runs. Any entry runs in the simulator with ``make test-top-sim-TEST.SEED`` or
``make test-top46-sim-TEST.SEED``, and a whole area with ``make test-cls-sim`` or
``make test-cls46-sim``. Logs are written to ``build/logs`` as ``TEST.SEED_vl.log``,
``TEST.SEED_gw46_vl.log``, ``TEST.SEED_sim.log`` and ``TEST.SEED_gw46_sim.log``. A gw46 run
names the build in its verdict (``PASS cls_fill_gw46``), so a known failure can be listed
for one build only.

Both simulators run the same commands for a seed, but processes that draw from the one
random stream in the same time step may take their numbers in another order, so random
lookup traffic and cycle counts can differ a little between them.

Each run adds its log name to a list kept for one call of make, and ``make test`` then
gives every log on that list one verdict. Logs left in ``build/logs`` by earlier calls or
by targets outside ``make test`` (``make fill-seeds``, ``make gate-sim``, single runs) are
not judged. A run passes when its log holds a ``PASS`` line and no ``FAIL`` line. A run
without a log or a verdict, with an exit status other than 0, or over its wall-clock limit
(an hour, 90 minutes for the fills in Verilator) is a failure, and so is a build error,
which stops make. A run is a known failure, which does not fail ``make test``, only when
the testbench fails a test listed in ``dv/known_failures.txt``, exits with status 1, no
assertion of the RTL or of ``dv/formal/sme_formal_sva.sv`` failed in it, and every error it
counted is one that the list expects of that test. A failing top-level test prints each of
its errors as an ``ERROR`` line (up to 1,000 of them) and then ``ERRORS <verdict> <count>``
ahead of its ``FAIL`` line. The list gives every listed test one or more lines, each with a
number of errors (``+`` for one or more) and an extended regular expression that the whole
message must match. Each printed error must match a line of its test, each line must match
its number of errors, and the printed errors must add up to the count. For example
``cls_random_wildcard`` may show any number of ``TABLE_FULL far below capacity`` errors and
nothing else, while ``cls_cross_product`` must show exactly the 11 errors that follow from
its two refused policies. A wrong lookup, a watchdog or any other error in a listed run
fails it, and so does a run whose count is missing or above the lines printed. A listed
test that crashes, times out or trips an assertion is still a failure, and a listed test
that passes is noted in the summary so that its entry can go.

``make lint`` also runs slang on the testbench of both builds (``make lint-tb-gw4`` and
``make lint-tb-gw46``), and any error fails it. The RTL carries no timescale, so slang is
given the testbench's. The lint build defines ``SME_LINT_TB``, which leaves out the
backdoor writes of ``err_seq_end`` into the SA state and check replica RAM words and into
the checker's copy of those rows. They make the testbench a second writer of arrays that an
``always_ff`` owns, and a word of an array cannot be forced in their place, so slang does
not check those few lines. Both targets are clean, with one warning on gw4 (a shift count in
``dv/tests/cls/cls_lib.svh`` that overflows a 32-bit address).

Control path
============

The control tests drive ``sme_top`` through its AXI4-Lite port only. They leave the
selector, SA and commit channels idle (valid low, result ready high), except in
``ready_init``, ``init_ready_cycle`` and ``init_reset_traffic``.

The host model puts the AW and W channels in a random order and adds random delays on
AW, W, AR and the B and R ready, drawn from its own seed. Tests are written from the
*Smelter-SPD interface specification* alone. Expected values come from the specification
and from ``sme_pkg`` and ``sme_cfg_pkg``, so sizes, address lengths and the presence of
IPv6 follow the build. In gw4 the ID reads 0x5350_0100 and CONFIG 0x0000_0EC8 (256 bank
rows, 4,096 policies, 16,384 SAs, single stack). In gw46 they read 0x5350_0101 and
0x0001_0EC7 (128 bank rows, dual stack). An IPv4 address is placed in the top 32 bits of
the address field in both builds, which in gw4 is the whole field.

Running
-------

``CTRL_RUNS`` in ``dv/tests/ctrl/ctrl.mk`` lists the runs. Directed tests run on seed 1,
``reset_traffic`` also on seeds 2 and 3, and ``random`` on seeds 1 to 5, each with a
watchdog of 2,000,000 cycles. The same runs are appended to ``TOP46_RUNS``, and
``make test-ctrl46-sim`` runs them on gw46.

Checks that run in every test
-----------------------------

These checks run in every top-level test.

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

Status is the result of ``make test-ctrl-sim`` and ``make test-ctrl-vl`` on the gw4 file
list as it stands, where "passes" means every seed passed in both simulators. Every run
passed again in both after the move to ``tb_top``, with the SA channels held idle. After the
tests were made independent of the build, every run of ``make test-ctrl-sim`` and of
``make test-ctrl46-sim`` passed in the simulator. They have not been run in Verilator since.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Specification section
     - Status
   * - ``reg_reset``
     - Every register at its reset value right after reset and again after the sweep.
       STATUS reads 0 during the sweep and 0x1 after it. The sweep takes at least as
       many cycles as the bank rows.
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
     - ID and CONFIG hold the values of the build's variant. The values are also taken
       from the variant table by address width, so a configuration package with the wrong
       sizes fails.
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
   * - ``evq_event_stream``
     - In 12 rounds the testbench stands in for the error log's event output and offers an
       event in every cycle for 10 to 129 cycles, while 2 to 11 NOPs are pushed into the
       stream. It records the handshakes at the queue and then reads the queue out. Every
       completion offered while fewer than 64 entries are held is taken in that cycle.
       Entries come out in the order taken, a completion ahead of an event of its cycle,
       every NOP completes once in push order, and the events read plus ``EVENT_DROPS``
       equal the events offered in each round. EVENT_DROPPED is set exactly in the rounds
       with drops. The run must see a completion taken against an event and an event
       dropped for a full stage while the queue had room.
     - Completion and event queue, Where requests meet
     - passes on gw4 (seed 1, in Verilator and in the simulator) and gw46 (seed 1, in the
       simulator): 77 completions
       and 704 events offered, 511 events read and 193 dropped, 65 completions taken against
       an event, 53 events dropped for a full stage with room in the queue, and no cycle of
       waiting with room. Against a copy with the earlier ``sme_csr_evq``, which held the
       completion, it failed in the simulator with entries out of order, a wait of 56 cycles
       with room and no drop for a full stage.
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
     - The SA opcodes' own checks before and after ENGINE_SYNC for zero, all-one and random
       arguments, and one SA through add, read and delete. An inbound IPv6 SA_ADD is
       ``BAD_FIELD`` in gw4. In gw46 it is taken, an IPv4 SA with the same key words is
       taken too, and the IPv6 key again is ``KEY_IN_USE``.
     - Commands
     - passes
   * - ``check_policy_add``
     - BAD_FIELD for action 3, IPv6 in gw4, and low above high in each of the four ranges,
       and with bits 15:12 of ARG0 set. Equal bounds are accepted and the second address
       words are ignored in gw4. In gw46 low above high in the last address word is
       BAD_FIELD, and an IPv6 host pair is taken as one entry. BAD_FIELD is found before ID_IN_USE, and ID_IN_USE ignores bits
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
     - BAD_FIELD for address lengths above the address width and port lengths above 16.
       The full lengths are accepted, in gw46 also lengths of 33 and 64, and bits of ARG0 above 2:0 and the unused bits of ARG1 are ignored. With a policy staged the
       command is refused with TABLES_NOT_EMPTY, bad lengths still give BAD_FIELD, and
       after ABORT it is accepted.
     - Commands, TUPLE_SET
     - passes
   * - ``check_slot_clear``
     - BAD_FIELD for rows from the number of bank rows up, bucket slot 4 and above, stash slot 64 and above.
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
       ``commit_req_ready_o`` are low in reset. After the reset they are checked in
       ``init_ready_cycle``.
     - Reset and initialization, Ports
     - passes
   * - ``init_ready_cycle``
     - Valid is held on all four request channels through three resets, and every result
       channel is always ready. The first reset is released on a rising edge, the second is
       asserted and released between edges, and the third is cut by a second reset half-way
       through the sweep. The block leaves reset on the second rising edge that sees
       ``rst_ni`` high and sweeps for as many cycles as the SA tables have rows (16,384 in
       both builds), which fixes E, the first cycle after the sweep. No ready is high before
       E. The SA and commit channels take their first request in E, and the SA channel one
       in every one of the 64 cycles from E. The selector channels take their first lookup
       in E, or in E + 1 when E is the wheel's maintenance cycle, and then one lookup in
       three cycles of every four at a fixed phase, alternating between the channels. Every
       selector and SA result comes exactly 24 cycles after its request and answers from
       empty tables (``NO_MATCH`` and ``NO_SA``), and every commit is answered ``STALE``. A
       STATUS read taken from E on shows INIT_DONE, and one answered before E does not. A
       STATUS read on offer as the reset releases is taken in the first cycle out of reset,
       the one after the second rising edge that sees ``rst_ni`` high, and no read is taken
       before it. The sweep is then measured from the cycle of that read, R, and not from
       ``rst_ni``: ``sa_req_ready_o`` and ``commit_req_ready_o`` first rise in R + 16,384, a
       STATUS read taken from then on shows INIT_DONE, and one answered before does not. A
       release one cycle late with a sweep one cycle short therefore fails both the release
       check and the sweep check, although E stays where it was.
     - Reset and initialization, Latency and throughput, SA lookups and commits
     - passes on seeds 1 to 3 of gw4 and gw46 in the simulator and on seed 1 of gw4 in
       Verilator. With the release and sweep checks apart, gw46 was not run in Verilator
   * - ``init_reset_traffic``
     - The streams of ``init_ready_cycle`` run while ENGINE_SYNC, an inbound SA, a discard
       policy and a COMMIT are added, until lookups have matched, checks have passed and
       commits have been recorded. Three NOPs are left in the command queue, and a reset is
       asserted between edges at a random point and released on an edge or between edges,
       three times per seed. After each reset the first-cycle checks of ``init_ready_cycle``
       hold, no result or response comes for a request from before the reset, every lookup
       misses, every check is ``NO_SA`` and every commit ``STALE``, both queues are empty, and
       STATUS reads 0x1, so the epoch is back at 0.
     - Reset and initialization, Where requests meet, SA commands after a reset
     - passes on seeds 1 to 3 of gw4 and gw46 in the simulator and of gw4 in Verilator.
       With the release and sweep checks apart, gw46 was not run in Verilator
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

* BAD_ID cannot be reached for any command in gw4 or gw46. The id field is 12 bits wide
  and there are 4,096 policies. The tests only show that bits 15:12 are not taken as part of the id.
* EVENT_DROPS, EVENT_DROPPED and the event entries need datapath events, which the control
  path cannot raise. Their clear values and the write-clear of a zero count are the only
  checks here. ``sa_event_dropped`` of the SA side checks them with events.
* The read value of CMD_PUSH and EVQ_POP, the result data of NOP, BAD_OPCODE and NOT_BUILT,
  and the data of an empty COMMIT are not given by the specification and are not checked.
* The sweep length is only bounded. It must be at least the bank rows (256 in gw4, 128
  in gw46) and is allowed up to the SA table size plus 1,024 cycles. INIT_DONE is read
  16,388 cycles after the release in both builds on the present RTL
  (``make test-top-sim-reg_reset.1``, ``make test-top46-sim-reg_reset.1``).
* "Answers from the first cycle after reset" is read as every request raised in that cycle
  being taken and answered, within 16 cycles. The RTL takes the first AW in the third
  cycle after the release and answers the write and the read within 5 cycles. A stricter
  reading, ready high in the first cycle, would fail. ``init_ready_cycle`` counts the first
  cycle from the block's release instead, the cycle after the second rising edge that sees
  ``rst_ni`` high, and checks that a read on offer is taken in exactly that cycle.
* Lookups after the sweep are checked against the STATUS read that shows INIT_DONE, not
  against the cycle the sweep ends, which is not visible at the ports.
* ``init_ready_cycle`` and ``init_reset_traffic`` take the sweep length from the
  specification as the rows of the deepest table. The release is seen only at the AXI4-Lite
  port, the one port that answers from the first cycle out of reset, so a design whose
  register block left reset on time while the rest of the block did not would show only as
  a sweep of the wrong length. That is the SA state, check replica and
  limits, read as one row per SA, so 16,384 cycles in both builds. The read latency of
  STATUS is not specified, so INIT_DONE is checked only against the cycles of the read's
  address and data transfers. On the present RTL the last read showing INIT_DONE clear is
  taken 4 cycles before E, and the first showing it set is taken in E - 1 and answered in
  E + 1 (``make test-top-sim-init_ready_cycle.1``).
* The two tests drive every result channel always ready, so they do not check the first
  cycles after a reset under backpressure.
* ``irq_o`` is sampled three cycles after the register access that changes it.
* ``evq_full`` takes STATUS.BUSY as set while a command waits for room in the completion
  queue, because such a command has left the command queue.

Classifier
==========

The classifier tests drive ``sme_top`` through both selector channels and the AXI4-Lite
port, and check every result and every completion against a reference model.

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
full wildcard once tuple 7 has a source length. On tables that hold no policy it refuses
a TABLE_FULL for a policy with at most 64 crowded entries, the placement limit of the
specification's *Choosing tuples* section. Tests that stay far below capacity count every
other TABLE_FULL as a failure.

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
and sequence limits). The SA tests below and the classifier tests, whose protect policies
name real outbound SAs, exercise them at the top.

Running
-------

``CLS_TESTS`` in ``dv/tests/cls/cls.mk`` lists the classifier tests, each run on seed 1,
and ``make test-ref`` runs the model self-test in the simulator only. The self-test holds
no RTL, and its Verilator build ran the machine out of memory beside the top-level build.

gw46 runs the same testbench from ``dv/tests/top/top46.f``. Every classifier test runs
there too, together with the IPv6 tests of ``CLS_V6_TESTS``, which need a dual-stack build
and fail on gw4. ``make test`` runs all of them in Verilator (``make test-cls46-vl``) and
the entries of ``TOP46_SIM_RUNS`` in the simulator. ``make test-cls46-sim`` runs every one
in the simulator, ``make test-top46-sim-TEST.SEED`` runs one, and the logs are named
``TEST.SEED_gw46_vl.log`` and ``TEST.SEED_gw46_sim.log``.
On gw46 the verdict line names the test with ``_gw46`` added (``PASS cls_fill_gw46``), so
a known failure can be listed for one build only. Sizes come from the configuration
package: the fill targets are shares of ``NumBanks x BankRows x 4`` entries (16,384 in
gw4, 8,192 in gw46), and ``cls_renumber`` renumbers 512 policies in gw4 and the same share
of the table elsewhere.

IPv4 addresses are placed in the top 32 bits of the field, with zeros below them in a low
bound and ones in a high bound, so an IPv4 range expands to the same prefixes in both
builds and the gw4 tests keep their entry counts on gw46. With ``DualStack`` set, half of
the random policies are IPv6, drawn from pools of /16 blocks as the IPv4 ones are, 3 % of
the lookups aimed at a policy carry the other family with the policy's address bits, and
30 % of the random IPv4 lookups carry random bits below the 32. ``model_path_revisit``
checks the testbench hash against the examples of *Bucket hash* for gw4 and, in gw46, for
its IPv4 and IPv6 keys, and against the model's hash for every bank.

Plusargs set the length of the longer tests: ``+lookups=N`` and ``+policies=N`` for the
random tests, ``+commands=N`` for ``cls_churn``, ``+window=N`` for ``cls_throughput`` and
``+fill_batch=N`` and ``+fill_stop=P`` for ``cls_fill``, and ``+renumber=N`` and
``+renumber_fill=P`` for ``cls_renumber``. ``+trace`` prints every command and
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
   * - ``cls_result_stall``
     - 20 random policies and both channels valid in every cycle. Four rounds stall the
       outbound and the inbound result channel in turn. The stalled channel must take
       exactly 32 lookups, while the other one takes three cycles of every four, and the
       cycle it never gets is taken as the wheel's maintenance cycle, which must stay in
       the same phase of ``cycle % 4`` in every round. Ready then rises for one cycle at a
       time, four times a round, aimed so that the cycle after the result leaves falls on
       each phase of the wheel in turn. The stalled channel must be taken by the first
       lookup cycle after the one in which the result leaves, that is in the next cycle, or
       the one after when the next is the maintenance cycle. Each round ends with 60 cycles
       of ready high and 300 with ready at 30 % on the stalled channel and 70 % on the
       other. Every cycle is checked against both queues' credit and the wheel: no lookup
       in the maintenance cycle, none from a channel with 32 unanswered unless one of its
       results leaves in that cycle, and in every other cycle a channel that is valid with
       fewer than 32 unanswered must be taken unless the other channel is taken in its
       turn. The scoreboard checks every result against the model.
     - Latency and throughput
   * - ``cls_latency``
     - Every result 24 cycles after acceptance with ready high, for sparse and
       back-to-back lookups, then the every-test rule under 50 % ready.
     - Latency and throughput
   * - ``cls_latency_maint``
     - Tuple 0 is a wildcard and the other seven are host tuples, so policies that differ
       only in one destination port share one masked key, and past the 8 entries of its
       group they go to the stash. Both channels are valid in every cycle and every result
       is taken at once. In six rounds 24 such policies are added and committed, and the
       previous round's 24 are deleted and committed, while the lookups aim at the live
       ones. Every result of the window must come exactly 24 cycles after its lookup
       (counted against all results), the lookups take 3 of every 4 cycles, the channels
       alternate, and at least 24 entries must have gone to the stash.
     - Latency and throughput, Where requests meet
   * - ``cls_fill``
     - Random policies of 1 to 15 entries with spread keys are added in batches of 32
       until the first TABLE_FULL, and on to 85 % of the bank entries if that came
       earlier. A batch with a refusal is aborted and added again without it. The table
       that results is then classified with 300 lookups per channel.
     - Variants, POLICY_ADD
   * - ``cls_tuple_order``
     - With one tuple that fits them, 12 single-entry policies of one masked key put
       entries 9 to 12 in the stash. Two tuples x and y, nine policies that share a key in
       x only, and a last policy that fits x only: the last one goes to the stash exactly
       when x is tried first. Checked for a /8 source against a /16 destination port, an
       exact protocol against destination ports /4, /8 and /12, and a /8 destination
       against a /8 source, each with x at index 0 and at index 1.
     - Choosing tuples
   * - ``cls_cross_product_tuples``
     - The two 256-entry policies of ``cls_cross_product`` under the tuples that the rule
       of the specification chooses for them. Both are accepted with 256 entries and
       classify on their corners and edges, with 400 random lookups per channel.
     - Choosing tuples, POLICY_ADD
   * - ``cls_fill_host``, ``cls_fill_subnet``, ``cls_fill_range``
     - One rule-set family each (see below), under the tuples the rule chooses for it, in
       batches as ``cls_fill``. Each reports the fill at the first TABLE_FULL, the adds
       refused below 85 % of the 16,384 bank entries, and the stash use by cause, and
       fails below the 85 % and 0.1 % targets.
     - Choosing tuples, POLICY_ADD
   * - ``model_path_revisit``
     - Replays the commit model's move-path counterexample (``model_path_revisit.txt``).
       The testbench computes the bucket hash, checks it against the specification's
       example, and searches keys k0 and k1 that share both tuple 0 buckets and a key k2
       that shares only the bank 0 bucket. Tuple 0 is set to a /16 source and tuple 1 to a
       /8 source with a /16 destination, so A, C and F fit tuple 0 only, B and D tuples 0
       or 1, and E and G no tuple. With 4, 5 and 6 fillers on the two shared buckets and
       the stash one short of full, the policies of the case are added in its order.
       Policy 2 must give TABLE_FULL, because G finds the stash full after F needed a
       move. Under lookups on both channels, every entry A to E must still classify after
       the rollback, and after POLICY_MODIFY of policy 0's priority, ABORT, and the same
       modify committed.
     - Bucket hash, POLICY_ADD, POLICY_DELETE and POLICY_MODIFY, Where requests meet
   * - ``cls_renumber``
     - 512 policies (256 in gw46) hold consecutive priorities, each with a twin that
       covers its /24 and whose priority lies between the policy's old and new one. Random
       policies fill the table to 80 % of the bank entries. One batch of POLICY_MODIFYs
       then gives these policies new priorities 16 apart and is committed, while both
       channels are always valid and results see 70 % ready. Every result must match the
       old or the new list, lookups must be in flight across the commit, and lookups on a
       renumbered policy move from it to its twin.
     - POLICY_DELETE and POLICY_MODIFY, Epochs
   * - ``cls_stash_priority``
     - One tuple holds the wildcard group of each direction and three more take destination
       ports of 8, 12 and 16 bits. A policy and seven fillers fill the group, so the next two
       policies go to the stash, one with a single entry and one with all its 28 entries
       (completion data 2), and three policies go to the port tuples. One key then meets
       candidates in four bank pairs and the stash at once. Under eleven sets of priorities,
       committed while random lookups run, every candidate wins alone, ties go by id in both
       directions between stash and banks, and priorities 0 and 2^24-1 are used. Ten port
       pairs per set hit all six candidates, subsets of them, the stash alone (on and just
       inside the multi-entry policy's port bounds) and the fillers. Each result must name the
       winner that the test works out itself, on both channels, as well as pass the model.
     - Classification, Choosing tuples
   * - ``cls_stash_epoch``
     - The set-up of ``cls_stash_priority``, with one key K that a bank entry of the port
       tuple matches behind every other policy. Twelve COMMITs run while both channels look
       up K in every cycle they can: a stash entry added and then deleted, bank and stash
       entries present in one epoch only, arranged so that a lookup taking the banks from one
       epoch and the stash from the other gives a third policy (both ways round), the same
       selector moved from a bank to the stash and back under new ids, priority changes in
       place in the stash and in a bank, and a deleted id added again into the stash. Every
       result must name the old or the new winner, every lookup that saw the new list must have
       been accepted after every lookup that saw the old one on both channels, both kinds must
       be seen, and K must give the new winner after each COMMIT and the old one while four of
       the batches are staged. Two ABORTs follow under the same lookups, one of a stash add, a
       stash delete and a priority change, one of a bank add, and every lookup across them
       must name the committed winner. A bank add after the second ABORT must take the slot
       the aborted add had. Each add must reach the bank or the stash as the group's room
       says.
     - Epochs, Where requests meet, How POLICY_ADD places an entry
   * - ``cls_stash_slots``
     - The eight tuples take destination ports of 16, 14, 12, 10, 8, 6, 4 and 0 bits and
       nothing else, so 128 copies of one outbound policy with one destination port fill the
       copies' group in each tuple (8 each, every slot of the group's row in all 16 banks)
       and then the stash, as completion data 2 must show. Every one of the 128 places a lookup
       compares then holds a match. A further copy is refused with ``TABLE_FULL`` (its search
       took 77,889 cycles on seed 1 in both simulators, ``make test-top-sim-cls_stash_slots.1``
       and ``make test-top-vl-cls_stash_slots.1``, so that one command may take up to
       1,000,000). Each copy in turn then gets the smallest priority together with the next
       id, and after each COMMIT the lookups must name it, so the winner walks through every
       bank slot and stash slot with a partner that loses the tie by id. A stash copy deleted
       frees its slot for a new copy after the retire.
     - Classification, How POLICY_ADD places an entry
   * - ``cls_stash_fields``
     - All eight tuples are exact 5-tuples, so policies with shorter prefixes, a protocol
       wildcard or port ranges fit no tuple and every entry goes to the stash (completion data
       2 equal to data 1): a /24 source with a /12 destination, TCP and one port, a /25 source
       over it with a higher priority and eight ports, a source range of two prefixes to one
       host with UDP and port ranges, and any source to a /24 with six source port prefixes, in
       each direction on a VRF of its own. Three rounds of lookups inside each policy, on every
       bound of every range, one step outside each, with another protocol, VRF and family,
       follow the model exactly, then again with a stash wildcard behind them. In gw46 an IPv6
       policy (a /48 source, a destination range of three prefixes, UDP, one port) is added
       ahead of them and probed the same way, with the IPv4 family in place of IPv6. Every
       policy must match and some lookups must miss.
     - Classification, How POLICY_ADD places an entry
   * - ``cls_v6_ranges`` (gw46)
     - The widest IPv6 range, 1 to 2^128-2, gives 254 prefixes. Crossed with 2 destination
       or 2 source port prefixes or with itself it is refused with TOO_MANY_ENTRIES and 257.
       On its own it is added under the reset tuples, where the model takes TABLE_FULL
       only with more than 64 crowded entries, and when taken it must match every power
       of two and 2^128-2 but not 0 or 2^128-1. Ranges of 4 prefixes around 2^32, 2^64,
       2^96, 2^127 and 2^127+2^64, as source outbound and as destination inbound, are
       looked up from 4 below to 5 above each edge, and with the IPv4 family.
     - POLICY_ADD, Classification
   * - ``cls_v6_apart`` (gw46)
     - An IPv4 /8 and an IPv6 policy with the same address bits, and a catch-all of each
       family at priorities that would win if the family were ignored. Each family's
       lookups match only its own policies, also after deletes. With one wildcard tuple
       and seeds for which the two groups share no bucket, 8 IPv4 and 8 IPv6 entries of
       the same key bits go to the banks, and the ninth of each family to the stash.
     - Classification, Bucket hash
   * - ``cls_v6_long_prefix`` (gw46)
     - Tuples of source and destination lengths 32, 64 and 96 hold IPv6 prefixes of 33,
       40, 63, 64, 65, 95, 97, 100, 127 and 128 bits, each on a VRF of its own. The prefix
       matches itself, misses with its last bit flipped and matches with the next bit
       flipped, as source and as destination.
     - Classification, TUPLE_SET
   * - ``cls_fill_v6`` (gw46)
     - As ``cls_fill`` with IPv6 host addresses and /120 destination blocks.
     - Variants, POLICY_ADD

Rule-set families
-----------------

The fill target is measured on three families of random rule sets, drawn from the test's
seed. A rule set holds policies on ids from 0 until its entries reach 110 % of the 16,384
bank entries or the 4,096 ids run out. Its eight tuples are chosen by the rule of the
specification's *Choosing tuples* section (``cls_tuple_pkg``) and set with TUPLE_SET after
the sweep, before the first add.

.. list-table::
   :header-rows: 1

   * - Family
     - Policies
   * - Host and service (``cls_fill_host``)
     - Either direction in one of 64 VRFs. TCP (54 %), UDP (36 %) or any protocol. From
       a host in 10.0.0.0/8, or from any source (30 %), to a host in 172.16.0.0/12. Any
       source port. The destination port is one port (40 %, half of them 22, 53, 80, 443
       or 8080) or a range of 2 to 15 prefixes (60 %), moved by a random multiple of
       4,096. About 6 entries per policy.
   * - Site-to-site subnets (``cls_fill_subnet``)
     - Either direction in one of 16 VRFs. Source and destination are prefixes inside
       two sites drawn from a pool of 256 random /16 blocks, with lengths 0 (1 %), 8
       (4 %), 9 to 15 (10 %), 16 (25 %), 17 to 23 (10 %), 24 (30 %), 25 to 31 (10 %) and
       32 (10 %). Any protocol (50 %) or TCP, UDP, ESP or ICMP. With an exact protocol,
       40 % name one destination port. One entry per policy.
   * - Range-heavy (``cls_fill_range``)
     - Either direction in one of 256 VRFs, TCP or UDP, or any protocol (20 %). 40 %
       have wildcard addresses, a source port range (1024 to 65535, 32768 to 60999,
       49152 to 65535 or 1024 to 5000) and one destination port. 30 % are the same with
       a destination range of 2 to 501 ports. 30 % go from a host to a host, one of the
       two widened to a range of 3 to 302 addresses that is not a prefix, with any source
       port and one destination port in 60 %. Policies above 256 entries are drawn again.
       About 15 entries per policy.

The adds and batches follow ``cls_fill``. Fill is the number of entries held, the stash
included, over the 16,384 bank entries, so a table with every bank slot used and
entries in the stash shows more than 1.

Stash use is split by cause with a shadow of the masked-key groups. The shadow places
every accepted entry in the first tuple of the try order whose group holds fewer than 8,
without bucket limits. The stash count of each add (completion data 2) is laid first to
entries that fit no tuple, then to entries that find every group full in the shadow, and
the rest to full buckets or the move bound. Where the block puts an entry in a later
tuple than the shadow does, because its buckets were full, the split is approximate.

Status
------

Status is the result of ``make test-cls-sim``, ``make test-cls-vl`` and ``make test-ref``
as recorded before the breadth-first move search and the action row repair joined the RTL.
These area runs have not been repeated and recorded here since. Every
test passed in both simulators except two, which are listed in ``dv/known_failures.txt``.
After the move to ``tb_top`` the tests up to ``cls_fill`` and the two below passed again
in both simulators, apart from the same two, with the SA channels held idle.
``model_path_revisit`` gave TABLE_FULL for policy 2 in all three rounds, with
the stash full and every entry of the case still classifying. ``cls_renumber`` reached
81 % fill with 1,696 policies and renumbered 512 of them.

On gw46 every classifier test and the four IPv6 tests were run in the simulator, one
``make test-top46-sim-TEST.1`` each. All passed except three that fail as on gw4 and for
the same reasons. ``cls_cross_product`` and ``cls_random_wildcard`` meet the group limit
(the first TABLE_FULL of ``cls_random_wildcard`` came with 503 entries held), and in
``cls_fill_range`` the add of policy 495 (outbound discard, VRF 46, any protocol and
address, source ports 1024 to 5000, destination ports 54751 to 55161) got no completion
within 500,000 cycles. ``cls_renumber`` reached 82 % of the 8,192 entries with 864
policies and renumbered 256 of them, ``cls_fill_host`` reached 1.0070 at its first
refusal with none refused below 85 %, and ``cls_fill_subnet`` held all 4,096 policies
(0.50 of the entries) with no refusal.

* ``cls_cross_product``: the 16 x 16 policy (port ranges 1-510, wildcard addresses) is
  refused with TABLE_FULL on empty tables, and so is the 2 x 2 x 8 x 8 one. With the reset
  tuples only tuples 4 to 7 can hold these entries, and their masked keys ignore the
  source port, so at most about 16 + 16 + 8 + 8 entries fit in those buckets plus the 64
  of the stash.
* ``cls_random_wildcard``: the first TABLE_FULL comes with 534 entries held (3 % of the
  bank entries), for the same reason. Entries with short source prefixes and wide
  destination ports of one VRF and direction share a single key in tuple 7.

The family tests passed on seed 1. On seed 2, before the breadth-first move search,
``cls_fill_host`` gave 1.0038 at the first refusal, while ``cls_fill_range`` gave 0.7991
with 83 of 1,203 adds refused below 85 % and failed. Its refusals came when the stash was
full of entries that the shadow placed in a group with room, so buckets ran out rather than
groups. The rule's trial counts groups and tuple loads but not that groups of one tuple
share buckets. With the tuples chosen for this family, the entries with wildcard ports
(about a third of them) fit only the copies of the all-wildcard tuple, whose keys are the
VRF and the direction alone.

``cls_cross_product`` and ``cls_random_wildcard`` stay as they are, on the tuples after
reset. Under those tuples every entry of the two ``cls_cross_product`` policies is
crowded, so the placement limit of *Choosing tuples* allows both refusals, and the two
policies are accepted under the tuples that the rule chooses for them
(``cls_cross_product_tuples``). The refusals of ``cls_random_wildcard`` come with other
policies present, where the specification gives no limit below the table capacity.

``cls_stash_priority``, ``cls_stash_epoch``, ``cls_stash_slots`` and ``cls_stash_fields``
pass on gw4 in Verilator, seed 1 (``make test-top-vl-TEST.1``), and in the simulator on gw4,
seed 1 (``make test-top-sim-TEST.1``), on the same commit. In the simulator they also passed
on gw46, seed 1, and on gw4 on seed 2, and ``cls_stash_epoch`` on seed 3. They have not run
in Verilator on gw46. In every COMMIT of ``cls_stash_epoch`` the last lookup of the old list
and the first of the new one were accepted one or two cycles apart, with 38 to 53 lookups of
the old list and 138 or 139 of the new one, and each ABORT had about 3,200 lookups across
it.

``cls_result_stall`` passes in the simulator on gw4, seeds 1 to 3
(``make test-top-sim-cls_result_stall.SEED``), and on gw46, seed 1
(``make test-top46-sim-cls_result_stall.1``), in 24,288 to 25,416 cycles. In every run the
maintenance cycle was phase 2 of ``cycle % 4``, and each stalled channel held exactly 32
lookups. Of the 16 single releases of a run, the 12 whose next cycle was a lookup cycle were
taken in that cycle, and the 4 whose next cycle was the maintenance cycle in the cycle after
it. In all, 10 to 42 results per channel and run left a full queue, the 8 single releases
among them, and the cycle checks found no lookup late or out of turn. It also passes on gw4,
seed 1, in Verilator (``make test-top-vl-cls_result_stall.1``) with the same cycles and
figures. gw46 was not run in Verilator.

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
     - ``make test-top-sim-cls_throughput.1``
   * - Fewest lookups accepted in 4 consecutive cycles in that window
     - 3
     - 3
     - ``make test-top-sim-cls_throughput.1``
   * - Latency with the result channel ready (``cls_latency_min``, ``cls_latency_max``)
     - exactly 24 cycles
     - 24 and 24
     - ``make test-top-sim-cls_latency.1``
   * - Fill of the 16,384 bank entries at the first TABLE_FULL (``cls_fill_first_full``)
     - at least 0.85 (printed only, see below)
     - 0.8680
     - ``make test-top-sim-cls_fill.1``
   * - Adds refused below 85 % fill (``cls_fill_rejected_below_target``)
     - under 0.001
     - 0 (4 of 1,820 adds refused in all, every one after the first refusal)
     - ``make test-top-sim-cls_fill.1``
   * - Longest POLICY_ADD near capacity (``cls_fill_longest_add_cycles``)
     - none given
     - 267,756 cycles
     - ``make test-top-sim-cls_fill.1``
   * - Host and service family: fill at the first TABLE_FULL, adds refused below 85 %,
       stash entries by cause at the end (no tuple, group full, buckets or move bound)
     - at least 0.85, under 0.001
     - 1.0034 (16,439 entries, 55 of them in the stash), 0 (22 of 2,730 adds refused in
       all, every one after the first refusal), stash 0, 0 and 64
     - ``make test-top-sim-cls_fill_host.1``
   * - Site-to-site subnet family: the same
     - at least 0.85, under 0.001
     - no refusal, the 4,096 policies hold 0.25, 0 of 4,096 adds refused, stash 0
     - ``make test-top-sim-cls_fill_subnet.1``
   * - Range-heavy family: the same
     - at least 0.85, under 0.001
     - 0.8831 (49 entries in the stash), 0 (17 of 1,039 adds refused in all, every one
       after the first refusal), stash 0, 0 and 50
     - ``make test-top-sim-cls_fill_range.1``
   * - Stash entries of the two 256-entry policies under the chosen tuples
     - none given
     - 0 and 0
     - ``make test-top-sim-cls_cross_product_tuples.1``
   * - Lookups outstanding on a stalled result channel (``cls_stall_outstanding``)
     - 32
     - 32
     - ``make test-top-sim-cls_stall.1``
   * - Cycles from a result that leaves a full queue to the next lookup of its channel
       (``cls_result_stall_resume_max``)
     - 1, or 2 when the next cycle is the maintenance cycle
     - 1 in 12 releases and 2 in the 4 whose next cycle was the maintenance cycle
     - ``make test-top-sim-cls_result_stall.1``
   * - gw46, IPv4 policies of ``cls_fill``: fill of the 8,192 bank entries at the first
       TABLE_FULL and adds refused below 85 %
     - at least 0.85, under 0.001
     - 0.8757, 0 (25 of 967 adds refused in all, every one after the first refusal)
     - ``make test-top46-sim-cls_fill.1``
   * - gw46, IPv6 policies: fill of the 8,192 bank entries at the first TABLE_FULL and
       adds refused below 85 % (``cls_fill_v6_first_full``,
       ``cls_fill_v6_rejected_below_target``)
     - at least 0.85, under 0.001
     - 0.8790, 0 (15 of 913 adds refused in all, every one after the first refusal)
     - ``make test-top46-sim-cls_fill_v6.1``
   * - gw46, IPv6 policies: longest POLICY_ADD near capacity
       (``cls_fill_v6_longest_add_cycles``)
     - none given
     - 222,480 cycles
     - ``make test-top46-sim-cls_fill_v6.1``
   * - gw46, the widest IPv6 range (254 entries) added on empty tables under the reset
       tuples (``cls_v6_widest_range_add``)
     - none given
     - TABLE_FULL
     - ``make test-top46-sim-cls_v6_ranges.1``

The Verilator runs give the same throughput, latency and stall figures. On gw46
``make test-top46-sim-cls_throughput.1``, ``cls_latency.1`` and ``cls_stall.1`` gave the
same acceptance (0.7500, at least 3 in 4 cycles), latency (24 and 24) and stall (32)
figures as gw4.

Not every target in the table is checked by its test. The fill tests fail when the
entries held stay below 85 % of the bank entries or when 0.1 % or more of the adds below
85 % are refused, but the fill at the first TABLE_FULL is printed only, so a first refusal
below 0.85 passes as long as the refused share stays under 0.001. ``cls_stall`` checks that
no outbound lookup is taken during the stall and that the inbound channel gets 3 in every
4 cycles, and prints ``cls_stall_outstanding`` without comparing it with 32.

Limits
------

* TABLE_FULL is predicted only when more entries of one policy than there are stash
  slots have no tuple. Any other TABLE_FULL is taken from the block.
* The classifier tests inject no errors, so they do not reach the ECC reason, ECC_ERROR,
  the ECC event or SLOT_CLEAR of a poisoned slot, which the error tests cover. Here the
  model expects NOT_POISONED for every SLOT_CLEAR in range.
* The high-half inference of the model is implemented as written. With a top below 255 and
  a high half of 0 it gives a high half of 2^32-1 for numbers just below the window. The
  SA tests below run the model's SA rules at the top.
* Where the specification is open, the tests take this reading: a result whose action is
  not protect carries SA handle 0, IB_MISMATCH and IB_CLEAR included. No result comes
  earlier than 24 cycles. The random commands never delete an id in the batch that added
  it, because the generation of such an id is not specified.
* Result data of failed commands and of an empty COMMIT, and the action and generation
  bits of an absent copy in POLICY_READ, are not checked.
* A COUNTER_READ under traffic is checked against bounds, and exactly only once the
  traffic has drained. The lower bound takes a result as counted by the time it leaves.
* Results taken before a reset are checked where the model knows every list they may
  have used. The rest are dropped unchecked and counted in the log.
* Channel alternation is checked in ``cls_throughput`` and ``cls_latency_maint``, where both
  channels are always valid, and cycle by cycle in ``cls_result_stall``.
* The specification does not give the phase of the wheel or the cycle in which a stalled
  result channel is taken again. ``cls_result_stall`` takes the maintenance cycle from the
  hold, where the other channel is valid with room in every cycle and is refused only in
  one phase of ``cycle % 4``. It reads room as fewer than 32 lookups unanswered at the start
  of a cycle, as ``sa_result_stall`` does, and lets a lookup be taken in the cycle a result
  leaves a full queue. From the sentence on alternation it reads the round robin as giving
  the next lookup cycle to the channel not taken last, among those valid with room.
* A result later than 24 cycles is checked only for order, unless it was due at 24.
* ``make test`` runs one fill per build to its end in Verilator and checks the fill target:
  the range-heavy family on gw4 and the random IPv6 family on gw46, seed 1. Every family on
  seeds 1 to 3 of both builds runs in Verilator under ``make fill-seeds``, outside
  ``make ci``, which prints each run's figures and fails on a missed target.
* The site-to-site subnet family has one entry per policy, so its 4,096 policies fill a
  quarter of the bank entries and it cannot reach the 85 % of the fill target. Its test
  requires every policy of the rule set to be held, with no refusal.
* The tuple rule runs on the whole rule set before the first add, while the fill stops
  at the first refusal or at 85 %, so the tuples are chosen for a few more policies than
  are added.
* The Verilator run of ``cls_renumber`` fills the table to 40 % (``+renumber_fill=40``)
  to keep ``make test`` short. The 80 % fill runs only by hand
  (``make test-top-sim-cls_renumber.1``), because no entry of ``TOP_SIM_RUNS`` names it,
  so ``make test`` does not renumber at 80 %.
* ``model_path_revisit`` builds the state of the counterexample but cannot see where the
  block placed each entry, so it does not know which move path the insert of F tried.
  The specification leaves open which covering tuple and which bucket an entry goes to.
  The test checks the outcome in every round instead: the completion codes, a full
  stash before policy 2, and every entry still classifying under lookups.
* ``cls_renumber`` renumbers policies whose keys rarely overlap other policies, apart
  from their twins, so the two lists differ only on the renumbered policies' own
  lookups.
* IPv4 policies are always written as the specification asks in gw46, with zeros below
  the 32 bits of a low bound and ones below those of a high bound. A policy written
  otherwise is legal but not tested.
* The widest IPv6 range is within the 256-entry limit but cannot be placed in full. A
  tuple of source length s holds at most 9 of its entries at each end (one group of 8
  whose top s bits are all zeros or all ones, and the entry of length s), so the eight
  tuples and the stash hold at most 208 of its 254 entries, whatever the tuples. Its
  TABLE_FULL is accepted by the placement limit, and ``cls_v6_ranges`` classifies
  through it only when it is taken.

SA side
=======

The SA tests drive ``sme_top`` through the SA channel, the commit channel, the outbound
selector channel and the AXI4-Lite port. Every verdict, commit response, outbound result,
completion and event is checked against the reference model. ``tb_top_sa.svh`` holds the SA
request driver ``sme_sa_driver`` and the crypto engine model ``sme_crypto_bfm``, and checks the
channel rules in every test of ``tb_top``. Two of them, that an SA result or a commit response
held by backpressure stays valid and unchanged, are checked inside the crypto engine model,
whose error count only the SA tests read (``sa_finish``), so the classifier and error tests do
not fail on them. The tests themselves are in ``dv/tests/sa``.

Crypto engine model
-------------------

``sme_crypto_bfm`` takes every SA verdict, with random backpressure, and holds each packet
that passed. It sends a commit for a held packet picked at random among the oldest
``reorder_window`` ones and fails its ICV with a set probability. A test can also queue
commits of its own, which go out first and in order, and can hold all commits back to let a
backlog build up. Responses are taken with random backpressure and matched to the commits in
order. A reset of the block does not reach the engine: held packets stay, the commit on offer
stays on offer, and commits that were sent but not answered are sent again after the reset,
so stale commits meet the block after every reset. The model also watches the outbound
results and checks on its own that every SA issues 1, 2, 3 and so on.

Reference model
---------------

The SA part of ``sme_ref_pkg`` keeps one row per SA index (in use, direction, extended
sequence numbers, stopped, generation, owner, key, the last number issued or the window top
and its 256-bit map, counts, limits, and which limits were crossed), the generation of every
index and the ENGINE_SYNC flag. It implements the check order, codes and completion data of
every SA command, the SA handle checks of POLICY_ADD and POLICY_MODIFY, the window with the
high-half inference of RFC 4303 (a high half below 0 or past 2^32-1 is ``TOO_OLD``),
allocation and exhaustion, and the packet, byte and sequence-number limits. The SA rules are
switched on with ``ref_sa_built``, which every top-level test sets.

Outbound results are checked in the order they leave, which is the order of allocation. A
protect match of a committed list allocates from the policy's SA, and the result must carry
the number or the SA reason the model gives. Commits are applied in channel order as their
responses are taken.

A check reads state that commits change, so it is judged against the window history of its
SA. It must see every commit answered before it was accepted and may see any later commit
accepted before its result was taken. It must find a key whose SA_ADD completion was read
before it was accepted, unless an SA_DELETE of it was pushed before its result, and it may
find the key from the add's push to the delete's completion.

An SA command takes effect at some point between its push and its completion. The model
applies it at the completion, or earlier when an allocation or commit can only be explained
with the command applied. Because two orders can give the same outcome for a while, the
model also keeps a journal from the push of the oldest open command: a later outcome may
place the command before any earlier step, but never after a step that was accepted after
its completion was read. When the next command is pushed soon after a completion, the
completed command's journal is kept beside the new one until the new command takes
effect, because a commit accepted while the first command ran can be answered after the
next push. ``sa_random`` on seed 3 in gw46 needs this: a commit answered ``STOPPED``
shows that an SA_MODIFY lowering the hard number limit took effect before the previous
commit on that SA, and the next SA_ADD had been pushed before that answer arrived.

Every crossed limit of a live SA must be read from the queue as exactly one event entry, at
any time. An entry read twice, or for a live SA whose limit the model has not crossed, is an
error. Entries for deleted SAs are accepted and not required. At the end of a test the
testbench reads events for up to 4,000 cycles until none is owed.

Two checks do not use the model: no inbound number is answered ``OK`` twice on one SA, and
the crypto engine model checks the outbound numbering.

Running
-------

``make test-sa-sim`` runs every entry of ``SA_RUNS`` in ``dv/tests/sa/sa.mk`` in the
simulator and ``make test-sa-vl`` in Verilator. A single run is
``make test-top-sim-TEST.SEED``. ``sa_reset_traffic`` and ``sa_random`` run on seeds 1 to 3,
``sa_keys`` on seeds 1 and 2, the rest on seed 1. The same runs are appended to
``TOP46_RUNS``, and ``make test-sa46-sim`` runs them on gw46 (a single run is
``make test-top46-sim-TEST.SEED``). The tests build SA keys from a 128-bit address, of
which gw4 keeps the top 32 bits, and put an IPv4 outer destination in the top word, so the
same stimulus serves both builds. ``make test-sa-measure`` runs ``sa_throughput`` in the
simulator and prints its figures. It does not look at the run's verdict, so read the
``PASS`` line of ``sa_throughput.1_sim.log`` with them.
``+trace`` prints every command with its limit words, every completion and every event, and
``+window=N`` sets the measured cycles of ``sa_throughput``.

Checks that run in every SA test
--------------------------------

.. list-table::
   :header-rows: 1

   * - Check
     - Specification section
   * - SA results and commit responses leave in request order with their tags, and none
       comes without a request, in reset, or for a request in flight at a reset.
     - SA lookups and commits, Reset and initialization
   * - Every request ready is low in reset.
     - Ports, Reset and initialization
   * - An SA result comes no earlier than 24 cycles after acceptance, and exactly then when
       every earlier result has left and its ready is high.
     - SA lookups and commits
   * - At most 32 checks and 32 commits are outstanding.
     - SA lookups and commits
   * - A result or response held by backpressure stays valid and unchanged until taken.
     - Ports
   * - Every verdict, commit status, outbound result, completion and event matches the model
       under the rules above.
     - Selector result, SA state, Commands, Events, Where requests meet
   * - No inbound number is committed twice, and every outbound SA issues consecutive
       numbers from 1.
     - SA state
   * - The selector channels get the classifier's checks (Checks that run in every test):
       results in order with their tags, a result no earlier than 24 cycles after
       acceptance and exactly then when every earlier result has left and ready is high,
       at most 32 lookups of a channel outstanding, at most one lookup accepted per cycle
       and never four in four consecutive cycles.
     - Latency and throughput

The SA tests count themselves among the selector scoreboard's users, so its lookup queues,
result checks and model comparison are the ones the classifier and error tests use. The SA
area keeps only a count of results by reason and of protect results while it measures.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Specification section
   * - ``sa_commands``
     - Every SA command and code that can be reached without error injection: the check
       order up to ``ENGINE_NOT_SYNCED``, ``ID_IN_USE``, ``KEY_IN_USE`` (the same key, and
       other VRF and destination as other keys), ``STALE_HANDLE`` and ``BAD_FIELD`` of
       SA_DELETE for every key field, generations that move on at each delete, the last
       index, both pages of SA_READ, SA_MODIFY, and ``STALE_HANDLE`` and
       ``WRONG_DIRECTION`` of POLICY_ADD and POLICY_MODIFY after ``ID_IN_USE``. Two
       policies on one SA share its numbers.
     - Commands, SA_ADD to ENGINE_SYNC, POLICY_ADD
   * - ``sa_verdicts``
     - Every verdict except ``ERROR`` and every commit status except ``ERROR``: number 0,
       ``NO_SA`` for another SPI, VRF and destination, the window bottom, a high half below
       0, ``STALE`` for another generation, an outbound handle and an unused index, the hard
       packet limit reached by a commit that completes, and the order ``STALE``,
       ``STOPPED``, ``ICV_FAIL``.
     - SA lookups and commits, SA state
   * - ``sa_outbound``
     - Allocation from 1 with the hard packet, byte and number limits, ``SA_STOPPED`` after
       each, ``SA_STALE`` after the SA is deleted, and a hard limit lowered below the count.
     - Selector result, Outbound allocation
   * - ``sa_modify_limits``
     - SA_MODIFY to packet, byte and number limits below the counts: the next allocation or
       commit completes and stops the SA.
     - SA_MODIFY, SA state
   * - ``sa_esn_wrap``
     - The low 32 bits wrapping at the window edge. The top is walked across 2^32 with each
       number checked, committed and checked again, then both inference cases at the bottom
       edge, a plain SA near 2^32, the last high half, and 300 random numbers around the top.
     - Inbound window
   * - ``sa_events``
     - One allocation and one commit that each reach a soft and a hard limit post both
       events.
     - SA state, Events
   * - ``sa_alloc_full_rate``
     - 3,100 back-to-back outbound lookups on one SA with a hard number limit of 3,000:
       3,000 consecutive numbers, none twice, then ``SA_STOPPED``, and the soft and hard
       events.
     - Outbound allocation, Where requests meet
   * - ``model_forward_gap``
     - Two allocations on one SA at every spacing from 0 to 40 cycles, which covers every
       pair of update slots. Replays ``model_forward_gap.txt``.
     - Where requests meet
   * - ``sa_reorder``
     - 3,000 checks on four SAs (one across the low-half wrap) with repeats and old numbers.
       Commits reordered within 16, one ICV in ten failed, 70 % ready on every result
       channel. Exact SA_READ of each SA at the end.
     - Inbound window, Where requests meet
   * - ``sa_rekey``
     - A packet on the old SPI after the outbound pointer has moved, while the old SA
       hard-expires with commits outstanding. New SAs are added, the policy's handle is
       modified and committed under outbound traffic, and the lookup after the completion
       uses the new SA. Forty old-SPI packets are held and released out of order: exactly 20
       are ``STOPPED``, a later old-SPI check is ``STOPPED``, and the new SPI passes.
     - Rekey, SA state, Epochs
   * - ``sa_reset_traffic``
     - Three resets in mid-traffic on every channel, some with the commits held back. After
       each: nothing survives, SA_ADD is ``ENGINE_NOT_SYNCED``, the engine's backlog is
       answered ``STALE``, and traffic resumes after ENGINE_SYNC on the same handles.
     - SA commands after a reset, Reset and initialization
   * - ``sa_first_cycle``
     - Checks and commits raised during a reset and held into the first cycle after it, once
       after a full sweep and once after a reset in the middle of the sweep. They are
       answered ``NO_SA`` and ``STALE``.
     - Reset and initialization
   * - ``model_reset_stale_commit``
     - Replays ``model_reset_stale_commit.txt``: a commit held across a reset is ``STALE``,
       and the re-added SA with the same handle still passes number 1.
     - SA commands after a reset
   * - ``model_dropped_expiry``
     - Replays ``model_dropped_expiry.txt``: 62 events left unread, the soft event takes the
       last entry, the hard event is dropped and counted, and the SA scrub posts it again
       although no packet reaches the SA.
     - Lifetime events, Completion and event queue
   * - ``sa_pipe_ob``
     - The ``sapipe-ob`` run: an outbound SA with a soft limit of 2 packets stopped after
       number 4, allocations at full rate, deletes and a reset.
     - Outbound allocation, SA_DELETE
   * - ``sa_pipe_ib``
     - The ``sapipe-ib`` run: one inbound SA, 1,200 checks across the low-half wrap, commits
       back to back out of order, one ICV in five failed, duplicates.
     - Inbound window
   * - ``sa_pipe_life``
     - The ``sapipe-life`` run: an inbound SA with soft 2 and hard 3 packets under full
       allocation load, a check in flight during each delete, six generations and a reset.
     - SA state, SA_DELETE, SA commands after a reset
   * - ``sa_random``
     - 120 random SA adds, deletes, modifies and commits on 16 indices under random checks,
       commits and allocations with backpressure, then SA_READ of every live SA.
     - Commands, SA state, Where requests meet
   * - ``sa_throughput``
     - Every channel valid and every result ready, commits of passed packets sent at once,
       scrubbing running. Over 20,000 cycles the SA channel takes a check every cycle, the
       classifier at least 3 in every 4 cycles, and commits at least one in two cycles.
     - SA lookups and commits, Latency and throughput
   * - ``sa_dual_stack``
     - One IPv4 key and five IPv6 keys with its SPI and VRF: the same address field, the
       IPv4 address in the low 32 bits, as an IPv4-mapped address, a prefix with zero low
       words, and the address in both the top and the low word. Each key at a second index
       is ``KEY_IN_USE``, each check carries its own SA's handle and owner, a number
       committed on one SA is new to the others, and eight keys that differ from a held
       one in a single field (the family, one address word, VRF or SPI) are ``NO_SA``.
       SA_DELETE with the other family's key or with any of ARG4 to ARG7 changed is
       ``BAD_FIELD``, and after the IPv4 SA is deleted and added again the IPv6 SAs answer
       as before. On the outbound side an IPv4 and an IPv6 protect policy of one VRF
       number from their own SAs. In gw4 every IPv6 add is ``BAD_FIELD``, every IPv6
       check ``NO_SA`` and every IPv6 lookup ``NO_MATCH``.
     - SA_ADD, SA_DELETE, SA lookups and commits
   * - ``sa_keys``
     - 500 random keys (IPv6 for 60 % of them in gw46) whose address words, VRF and SPI
       come from small pools half of the time, added, deleted with their own key or with
       one field changed (``BAD_FIELD``), and added again on new indices, 300 steps in all.
       Checks on the keys and on altered keys run throughout, judged by the model, and the
       crypto engine commits what passed. ``KEY_IN_USE`` is expected from the test's own
       table of live keys. At the end every distinct key is checked once against that
       table.
     - SA_ADD, SA_DELETE, SA hash, SA lookups and commits
   * - ``sa_event_bound``
     - An outbound SA with soft and hard packet limits of 2 while checks on eight inbound
       SAs run at one a cycle and their commits come back faster than the block applies
       them, so a commit is on offer in every cycle (the test counts the cycles without
       one and wants none). The second allocation is answered in cycle t. The test polls
       ``EVQ_LEVEL`` from the allocation on, and every poll asked for from t + 2 must count
       ``SA_SOFT_LIMIT`` and every poll from t + 39 ``SA_HARD_LIMIT`` as well (the bound of
       37 cycles, and 2 cycles for the register read). Both events carry the SA's handle,
       soft first, and ``EVENT_DROPS`` stays 0.
     - Lifetime events
   * - ``sa_event_queueing``
     - Under the same commit stream, eight outbound SAs whose soft and hard packet limits
       are 1 are allocated back to back, so the further events of up to seven operations
       wait ahead of the last one's. The k-th answer (k from 0), in cycle t(k), must show
       its ``SA_SOFT_LIMIT`` in every poll from t(k) + 2 and its ``SA_HARD_LIMIT`` from
       t(k) + 39 + 32k. All 16 events arrive, soft before hard for each SA.
     - Lifetime events
   * - ``sa_event_dropped``
     - 32 outbound SAs with soft and hard packet limits of 1 take one allocation each, 64
       cycles apart, while no event is read. The first 63 events are queued, soft and hard
       SA by SA, and the last SA's ``SA_HARD_LIMIT`` is dropped: ``EVENT_DROPS`` reads 1,
       ``IRQ_STATUS`` reads ``EVQ_NONEMPTY`` and ``EVENT_DROPPED``, and ``irq_o`` is high with
       only ``EVENT_DROPPED`` enabled. An allocation on that stopped SA posts the owed event
       again, which is dropped too, and one on a stopped SA that owes nothing adds no drop. A
       W1C of bits 1:0 and the clearing write of ``EVENT_DROPS`` leave ``EVENT_DROPPED`` set.
       SA_DELETE of the owing SA completes into the 64th entry, the W1C of bit 2 clears the
       bit and ``irq_o``, and the 63 events are read in order ahead of the completion. A scrub
       visit to the owing row while the queue is full would add a drop, so one drop more than
       the test caused is accepted once and printed.
     - Completion and event queue, Registers, Lifetime events
   * - ``sa_inbound_stall``
     - An inbound protect policy with its SA, and an inbound bypass policy. With
       ``ib_res_ready_i`` held low, 48 inner lookups cycle through the owner that the SA
       check returned (``MATCH``), a stale owner generation (``IB_MISMATCH``), no owner
       (``IB_CLEAR``), the bypass VRF and an unknown VRF (``NO_MATCH``). Exactly 32 are
       taken and no more for 400 cycles, while outbound allocations take 3 of every 4 cycles
       and the SA channel takes every check offered. Released at 50 % ready, all 48 results
       leave in request order with the reason and action expected of each.
     - Latency and throughput, Selector result
   * - ``sa_result_stall``
     - An inbound SA and a check offered in every cycle, one in four for a key that no SA
       holds. With ``sa_res_ready_i`` held low for 200 cycles, exactly 32 checks are taken.
       Then ready rises, for 100 cycles and then at 50 % for 300, three rounds in all. Every
       cycle is checked against the credit of the 32-entry result queue: a check on offer
       must be taken in every cycle that starts with fewer than 32 checks unanswered, and none
       may be taken in one that starts with 32 unless a result leaves in the same cycle.
       After each release the first check must be taken in the cycle the first result
       leaves or the one after. Every result answers the oldest unanswered check, every check
       sent is taken and answered, and the model judges every verdict. It reaches
       ``CoverSaResultsFull``.
     - SA lookups and commits, Latency and throughput
   * - ``sa_commit_stall``
     - An inbound SA and a commit offered in every cycle. The numbers mostly climb, one in
       eight goes back by up to 7, one in 32 falls 260 to 299 below the top and one in 16
       fails its ICV, so ``OK``, ``DUPLICATE``, ``TOO_OLD`` and ``ICV_FAIL`` all come back.
       With ``commit_rsp_ready_i`` held low for 300 cycles, exactly 32 commits are taken.
       The 16-entry commit queue does not bound this, because with no allocation, command
       or limit event running the commits are applied as they come and their responses
       wait in the 32-entry response queue. Ready then rises for one cycle at a time, four
       times, and each time the next commit must be taken in the cycle the response
       leaves or the one after, and none more until the next release. Each round ends with
       ready high for 100 cycles and at 50 % for 300, three rounds in all. Every cycle is
       checked against the response queue's credit as in ``sa_result_stall``, every
       response must answer the oldest commit, every commit sent must be taken and
       answered, and the model judges every status.
     - Commit request and response, Inbound window
   * - ``sa_protect_latency``
     - One outbound protect policy on an SA without limits. 600 lookups are kept waiting at
       the outbound channel with every result ready high, first alone and then beside a
       stream of inbound lookups. Each result must come exactly 24 cycles after its
       acceptance, as logged by the driver and the sink, and carry ``MATCH`` with the SA's
       next number, so the numbers run 1 to 1,200 in request order. Alone, the outbound
       channel must be accepted in at least 3 of every 4 cycles from its first acceptance to
       its last. Also runs on gw46.
     - Latency and throughput, Outbound allocation
   * - ``sa_limit_consecutive``
     - Outbound SAs with a hard packet limit of 100, a soft one of 100, and both. One SA of
       each kind takes 103 allocations back to back. Four more of each kind are brought to 99
       and then get two lookups sent back to back behind 0 to 3 lookups on an SA without
       limits, so that the pair meets every phase of the wheel. The two must be accepted in
       consecutive accepting cycles, and both 1 and 2 cycles apart must occur. With a hard limit the
       SA must issue 1 to 100 and refuse every later lookup with ``SA_STOPPED``, with a soft
       limit alone every lookup must pass. Each SA must post exactly one event of each limit
       it has.
     - SA state, Outbound allocation, Lifetime events
   * - ``sa_last_row``
     - An inbound SA on the last SA row (index 16,383) with generation 0 and eight numbers
       committed, then a reset. A commit with that handle and a check of its key are held
       on their channels through the reset, and SA_READ of the handle, ENGINE_SYNC, SA_ADD of
       the same SA and SA_READ again are pushed during the sweep. The commit must be taken
       between the last ``STATUS`` read that showed the sweep running and the first that
       showed ``INIT_DONE``, and answered ``STALE``, the check must answer ``NO_SA``, the first
       SA_READ ``STALE_HANDLE``, and the add must give generation 0 and a row read back in use,
       not stopped, with top 0. The re-added SA then takes commits and checks like an SA on
       row 1. Also runs on gw46, where the key holds a 128-bit destination.
     - Reset and initialization, SA commands after a reset, Inbound window
   * - ``sa_pair_distance``
     - Two operations on one SA 1 to 12 cycles apart. Pairs of allocations are sent with 0 to
       13 cycles between the first acceptance and the second send, and pairs of commits
       (the next number, the same number, one inside the window and one 300 above) the same
       way, each pair followed by a check. Both must be accepted at every distance from 1 to
       12. A stream of commits, one a cycle round 13 new SAs, then runs while the SA scrubber
       passes their rows, and SA_MODIFY is pushed 64 times at random under allocations and
       commits on its SA, and last lowers each SA's hard packet limit below its count, after
       which later operations must be refused. A probe at the compute stage of the update
       pipeline counts the pairs on one row by kind and distance. Every distance from 1 to 12
       must occur between two allocations, two commits, and a scrub visit and a commit in
       each order. An SA command and an allocation are never a multiple of 4 cycles apart,
       and an SA command and a commit never 8 cycles apart, because the schedule gives those
       cycles to other slots, so exactly those distances must be missing. The model judges
       every number, status, verdict and completion.
     - Where requests meet, Outbound allocation, Inbound window, SA_MODIFY
   * - ``sa_check_after_commit``
     - 96 commits on one inbound SA, each followed by a check of the same number that is
       sent as the response is taken, so it is accepted in the next cycle. The numbers climb
       by one, jump more than a window ahead, or fall in the gap the jump left. In the second
       half, allocations and commits on two other SAs keep the update pipeline busy. Every
       check must be accepted in the cycle after its commit's response and answer ``REPLAY``
       with the number.
     - Inbound window, Where requests meet

Figures
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - SA checks accepted per cycle, every channel busy (``sa_accept_rate``)
     - 1
     - 1.0000
     - ``make test-sa-measure``
   * - Classifier lookups accepted per cycle in that window (``sa_cls_accept_rate``)
     - at least 0.75
     - 0.7500
     - ``make test-sa-measure``
   * - Fewest lookups in 4 consecutive cycles (``sa_cls_window_min``)
     - 3
     - 3
     - ``make test-sa-measure``
   * - Commits applied per cycle (``sa_commit_rate``)
     - at least 0.5
     - 0.5625
     - ``make test-sa-measure``
   * - Outbound allocations per cycle (``sa_allocation_rate``)
     - none given
     - 0.3750
     - ``make test-sa-measure``
   * - Allocations per cycle on one SA, outbound channel alone
       (``sa_full_rate_allocations_per_cycle``)
     - none given
     - 0.7448
     - ``make test-top-sim-sa_alloc_full_rate.1``
   * - Cycles from a response that leaves a full commit response queue to the next commit
       taken (``sa_commit_stall_resume_max``)
     - at most 1
     - 1 in all 12 releases
     - ``make test-top-sim-sa_commit_stall.1``
   * - Cycles until the SA scrub posts a dropped hard-limit event again, counted from the
       check that follows the drop (printed, the test allows up to 544,288 cycles)
     - within one scrub of the table, 1 ms (400,000 cycles)
     - 236,722
     - ``make test-top-sim-model_dropped_expiry.1``

Status
------

Status is the result of ``make test-sa-sim`` on gw4 and ``make test-sa46-sim`` on gw46, in
the simulator, as recorded before the report queues and the action row repair joined the
RTL. In both builds every run passed. ``sa_events`` failed until an operation
that crosses several limits was made to post each event. An earlier Verilator run of the
seed-1 tests on gw4 passed except ``sa_events``. The Verilator runs of seeds 2 and 3 of ``sa_reset_traffic`` and
``sa_random``, and of ``sa_dual_stack`` and ``sa_keys``, were not made.

``sa_event_bound`` and ``sa_event_queueing`` were added later. They pass on gw4 and gw46 in
the simulator, and ``make test-sa-sim`` on gw4 passed in full with them. ``make
test-sa46-sim`` was not run again. In ``sa_event_bound`` the polls counted
``SA_HARD_LIMIT`` 16 cycles after the answer, against the bound of 37, and in
``sa_event_queueing`` the poll made 125 cycles after the first answer counted all 16 events.
Both also passed in Verilator on gw4.

On gw46, ``make test-sa46-measure`` gave the same five figures as gw4 (1.0000, 0.7500, 3,
0.5625 and 0.3750), ``make test-top46-sim-sa_alloc_full_rate.1`` gave 0.7448 allocations
per cycle, and ``make test-top46-sim-model_dropped_expiry.1`` read the dropped event again
236,925 cycles after the wait began.

``sa_event_dropped`` and ``sa_inbound_stall`` were added later for the cover points
``CoverEventDropped`` and ``CoverIbResultsFull``. Both pass on gw4 and gw46, on seed 1 in
Verilator and in the simulator, and on seeds 2 and 3 of gw4 in the simulator. In Verilator
``sa_event_dropped`` ran 32,361 cycles on gw4 and 30,794 on gw46, and ``sa_inbound_stall``
24,587 and 21,563. No scrub visit added a drop in any of these runs. During the stall the
outbound channel took 300 lookups in the 400 cycles and the SA channel took all 400 checks
offered (``make test-top-vl-sa_inbound_stall.1``).

Since the SA tests joined the selector scoreboard, every seed-1 SA test passes on gw4 in the
simulator (``make test-top-sim-TEST.1``), and so do seeds 2 and 3 of ``sa_reset_traffic``
and ``sa_random``. ``sa_keys.2`` was not run. ``sa_commands``, ``sa_random``, ``sa_event_bound``
and ``sa_inbound_stall`` pass on gw46 in the simulator (``make test-top46-sim-TEST.1``).
``sa_throughput`` gave the same five figures as before (1.0000, 0.7500, 3, 0.5625 and
0.3750), and in ``sa_inbound_stall`` the inbound channel held its 32 outstanding lookups
without passing them. The Verilator runs of these tests after the change were not made,
because both Verilator builds of the testbench were stopped before they finished.

``sa_result_stall`` passes on gw4 on seeds 1 to 3 in the simulator
(``make test-top-sim-sa_result_stall.SEED``) and on gw46 on seed 1
(``make test-top46-sim-sa_result_stall.1``). Exactly 32 checks are taken while
``sa_res_ready_i`` is low, and nothing is lost, duplicated or reordered in any round. In
every round of these runs the first check after the release is taken in the cycle after the
first result leaves (``sa_stall_resume_0`` to ``sa_stall_resume_2`` are 1), and no cycle
breaks the credit rule under backpressure. The runs took 781, 774 and 799 checks on gw4
(``sa_stall_checks``). The Verilator runs of this test were not made. With the credit
counted in sme_sad, ``sa_throughput``, ``sa_random``, ``sa_inbound_stall``,
``sa_reset_traffic``, ``sa_protect_latency``, ``sa_check_after_commit`` and
``sa_first_cycle`` pass on gw4 seed 1 in the simulator, and ``sa_throughput`` and
``sa_random`` pass on gw46 seed 1. ``sa_throughput`` gives the same five figures on both
builds.

``sa_commit_stall`` passes in the simulator on gw4, seeds 1 to 3
(``make test-top-sim-sa_commit_stall.SEED``), and on gw46, seed 1
(``make test-top46-sim-sa_commit_stall.1``), in 19,012 or 19,013 cycles. The commit channel
does not show the late credit of the SA channel. Exactly 32 commits were taken in every
hold, and every one of the 12 single releases was followed by a commit in the next cycle.
In all, 244 to 258 responses per run left a full queue, and the cycle checks found no
refusal with fewer than 32 commits unanswered. Of the 811 commits of seed 1, 685 were
answered ``OK``, 45 ``DUPLICATE``, 16 ``TOO_OLD`` and 65 ``ICV_FAIL``. It also passes on gw4,
seed 1, in Verilator (``make test-top-vl-sa_commit_stall.1``), where 796 commits were sent
and 241 responses left a full queue, with the same release cycles as in the simulator.
gw46 was not run in Verilator.

The tests of operations on one SA close together (``sa_protect_latency``,
``sa_limit_consecutive``, ``sa_last_row``, ``sa_pair_distance`` and
``sa_check_after_commit``) pass on gw4 in the simulator on seeds 1 to 3
(``make test-top-sim-TEST.SEED``), and ``sa_last_row`` also passes on gw46 on seeds 1 to 3
(``make test-top46-sim-sa_last_row.SEED``). All five pass on gw4 seed 1 in Verilator as
well (``make test-top-vl-TEST.1``), in 20,885 to 44,931 cycles, and ``sa_last_row`` passes
on gw46 seed 1 in Verilator (``make test-top46-vl-sa_last_row.1``). In
``sa_protect_latency`` all 1,200 results came exactly 24 cycles after acceptance, and the
outbound channel alone was accepted in 3 of every 4 cycles. In ``sa_limit_consecutive`` 8 of
the 12 pairs were accepted 1 cycle apart and 4 were 2 apart, across the wheel's fourth cycle.
In ``sa_last_row`` the held commit was taken 16,386 cycles after
``rst_ni`` rose. The probe of ``sa_pair_distance`` met each distance between a scrub visit
and a commit once in each order, because the scrubber visits each row once in the run.
SA_READ is not pushed under traffic in that test, because the model applies an SA_READ that
no operation shows at its completion and so expects every operation answered until then in
the values read, which the specification does not require (see the README's Known issues).

Limits
------

* The specification says that the SA channel takes a check in every cycle that starts with
  fewer than 32 checks unanswered, but not whether it may take one in a cycle that starts
  with 32 unanswered and in which a result leaves. ``sa_result_stall`` allows that, since
  the queue then never holds more than 32. The design takes none in such a cycle.
* The specification says when a commit may be taken but not that it must be. It takes
  commits into a 16-entry queue, takes one only while the 32-entry response queue has room
  for its response, and gives commits every update cycle that no allocation, command or
  limit event uses. ``sa_commit_stall`` runs none of those, so it reads the commit queue as
  never full and requires a commit on offer to be taken in every cycle that starts with
  fewer than 32 commits unanswered, the reading of ``sa_result_stall``. A commit may also
  be taken in the cycle a response leaves a full queue. The steady phase of 100 cycles is
  too short to fill the commit queue even if the scrubber kept one cycle in 16.
* The SA tests inject no errors, so they do not reach the ``ERROR`` verdict and status,
  ``SA_ERROR``, ``ECC_ERROR`` of the SA commands or the error events of the SA tables.
  The error tests (``err_sa_hash``, ``err_sa_state`` and the ``err_table`` tests of the SA
  tables) reach them.
* ``model_dropped_expiry`` waits for the scrub's event for up to two passes of the SA
  table and 20,000 cycles more (544,288 cycles), not the 400,000 cycles of the 1 ms
  target, so a late event between the two still passes.
* ``TABLE_FULL`` of SA_ADD is not reached, and the model refuses it unless a test allows
  it. ``BAD_ID`` cannot be reached in gw4, whose 14-bit index field holds 16,384 SAs.
* The last number (2^32-1, or 2^64-1 with extended sequence numbers) needs 2^32 allocations
  and is not reached by the SA tests. No command or register sets the last number issued,
  and 2^32 allocations at the measured 0.7448 a cycle would take about 5.8 billion cycles.
  The hard number limit stands in for the stop before the wrap there, and the model's
  self-test covers exhaustion in the model. The error test
  ``err_seq_end`` reaches the end of both number spaces by writing the last number into
  the SA's rows from the testbench (see Table errors).
* SA_READ is checked exactly, and only on SAs without traffic.
* Events are checked for exactly one entry per crossed limit, not for their place among
  completions.
* In gw46 an IPv4 key always has the low 96 bits of its address at 0. The specification
  does not say whether an IPv4 key or check with other low bits is refused, ignored or
  compared, so no test sends one.
* The SA hash's bucket choice cannot be seen at the ports, so the W = 176 hash input of
  gw46 is exercised only through adds and lookups that must find their keys.
* The SA tests take a check or commit in any cycle after a reset and record it. Both wait
  for the sweep, 16,386 cycles after ``rst_ni`` rises. ``init_ready_cycle`` and
  ``init_reset_traffic`` check that both take their first request in exactly the first cycle
  after the sweep.
* Where the specification is open, the tests take this reading: an outbound SA_ADD ignores
  the family bit; the SA handle checks of POLICY_ADD come right after ``ID_IN_USE``; each
  limit event is posted once in the life of an SA, also after SA_MODIFY; data 1 of SA_READ
  page 0 is not checked for an outbound SA.

SA update unit
==============

``sme_seq`` holds the outbound sequence counters, the inbound windows and the lifetimes, and
most of its hazards come from operations on one SA that follow each other closely in its
update pipeline. Its unit testbench ``tb_seq`` drives it alone, the way ``sme_top`` does,
and checks every output against a small transaction-level model of the SA rules of the
*Smelter-SPD interface specification* (SA lookups and commits, SA state, Events and Where
requests meet). The model is part of the testbench and shares no code with the RTL or
with the reference model of the top-level tests.

Stimulus
--------

The wheel phase runs freely from 0 in the first cycle after reset. Allocations are sent
only in cycles with phase 1, 2 or 3, at most one a cycle, and each response is expected
exactly ``AllocLatency`` cycles later. The testbench stands in for the SA hash: it takes
an SA lookup only while it holds one of the 32 result credits, presents the hit
``SadLatency`` cycles later and gets a credit back in every cycle in which an SA result is
taken, as sme_sad does. SA commands are sent
one at a time and each waits for its response, as the SA command engine sends them.
Commits, commit responses and SA results get random valid and ready, and the event queue's
ready (``evt_ready_i``) is high only in cycles where it has room. The crypto
engine is not reset with the block, so a commit it is presenting stays valid across a
reset.

Checks
------

The model applies allocations in acceptance order, commits in channel order and SA
commands when they are accepted. Tests never send a command to an SA while allocations
or commits on it are in flight, except in ``seq_delete``, which checks that case on its
own. The model keeps every state of each SA row, and a check result may match any state
from the last commit whose response was taken before the check was accepted to the
newest commit accepted before its result. This is the freedom the specification gives to
a check and a commit that overlap, and each log counts the checks it made ambiguous.
Directed cases also state their expected verdicts literally, which checks the model.

Every SA result is checked for order, tag, all fields, and the 24-cycle latency whenever
the queue was empty and ready high. Every commit response is checked for order, tag and
status, and every ``SA_OP_READ`` against the model. An event must be owed by its SA when
it is posted, and a taken event is owed no more, so a second ``SA_SOFT_LIMIT`` fails. At
the end of each test every owed event must be taken within one scrub pass, and all 32
credits must be back.

The error tests flip bits of the master, check replica and limits RAM arrays through
the hierarchical paths in ``dv/unit/seq/tb_seq_paths.svh``, which were taken from a
hierarchy listing of the unit. A double-bit error flips bits 0 and 1 of a row, which lie
in one SECDED segment whatever the segment width.

Running
-------

``make test-seq`` runs every entry of ``SEQ_RUNS`` in ``dv/unit/seq/seq.mk`` in Verilator,
and the seed 1 entries in the simulator as well, for its checks of unknown values. Each test
runs on seed 1, ``seq_reset`` also on seed 2 and ``seq_random`` also on seeds 2 and 3. A single run is ``make test-seq-sim-NAME.SEED`` or
``make test-seq-vl-NAME.SEED``, which writes ``NAME.SEED_sim.log`` or ``NAME.SEED_vl.log``
in the log folder. The Verilator build compiles its C++ unoptimized, because with
optimization the compiler spent over ten minutes on one file of the unit.

A test stops at its first error, and the simulator run also ends at the first failed RTL
assertion, after which the testbench prints ``FAIL NAME: run ended at cycle N before the
verdict``. A broken copy of the unit (a mutant) can otherwise fail checks in every cycle
and write gigabytes of log. At most five messages of one kind are printed from the cycle
of the first error.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``seq_alloc_gap``
     - Allocations on one SA in cycles t, t+1, t+2 and t+4 (t at phase 1) get four
       consecutive numbers. Two allocations on one SA at every distance from 1 to 24
       cycles, from each phase, with other SAs in the slots between, which includes the
       model case ``model_forward_gap.txt``.
   * - ``seq_alloc_stream``
     - An allocation at every allocation slot for 8,000 cycles on one SA, then 8,000
       cycles on two and three SAs, with commits and checks on an inbound SA.
   * - ``seq_commit_stream``
     - 6,000 commits on one and then two SAs, back to back and with response
       backpressure, mixing new, repeated, old and too-old numbers and failed ICVs, with
       checks between. One number committed twice at every spacing from 0 to 20 cycles
       under 0, 50 and 100 % allocation load. A check accepted in the cycle after a
       commit's response sees the commit.
   * - ``seq_esn_wrap``
     - The high-half inference on both sides of the low half wrapping, with T just below
       and just above a multiple of 2^32, a high half that would be -1 or 2^32, and the
       same numbers without ESN. Random commits and checks carry one SA's window across
       the edge.
   * - ``seq_exhaust``
     - A hard sequence-number limit of 20 without and with ESN, and of 1. Number L is
       issued and the SA stops. An inbound ESN SA stops when T reaches 2^32, and an SA
       without ESN keeps 2^32-1 as its top.
   * - ``seq_limits``
     - Soft and hard limits in packets, bytes and sequence numbers, outbound and inbound.
       Events posted while the queue is full are raised again by the next allocation,
       by an allocation or commit answered STOPPED, and by the scrub with no further
       traffic (model case ``model_dropped_expiry.txt``). New limits below the counts act
       at the next counted operation only, and new limits issued while allocations or
       commits stream on the SA stop it at exactly the new hard limit.
   * - ``seq_limit_pairs``
     - Limits crossed by ops on one SA in consecutive cycles. With a hard packet limit of
       100 and a count of 99, two allocations in back to back cycles get number 100 and
       ``STOPPED``, with exactly one SA_HARD_LIMIT. Three allocations cross the soft and the
       hard packet limit and are refused, and the same with byte limits. A first packet
       longer than the hard byte limit is allocated and stops the SA. Runs of commits
       answered in consecutive cycles cross the soft and hard packet, byte and number
       limits, the soft number limit by the commit's own number. Each case expects one
       SA_SOFT_LIMIT where a soft limit is set and one SA_HARD_LIMIT, and the counts the
       bench's model gives. A copy of the design with registered reach flags fails the
       three-allocation packet case. The two-allocation case alone did not catch that copy,
       because the flag left over from the cycle before happened to stop the first
       allocation.
   * - ``seq_sync``
     - Commits are STALE until SA_OP_SYNC after every reset, while checks and allocations
       work. Back to back commits while SA_OP_SYNC runs are STALE up to one of them and
       judged from it on, and judged once it has answered. A commit held across a reset
       is STALE and the re-added SA still passes number 1 (model case
       ``model_reset_stale_commit.txt``).
   * - ``seq_delete``
     - Allocations and commits with the old handle after SA_OP_DELETE are STALE, checks
       give NO_SA, and the re-added SA counts from 1. A handle of the other direction is
       STALE for allocations and commits. Allocations at every slot and back
       to back commits while the delete runs are OK with consecutive numbers, then STALE,
       and STALE once the delete has answered. The generation wraps after 256 deletes.
   * - ``seq_reset``
     - Resets of 1 to 4 cycles in random traffic. Nothing is answered for requests from
       before the reset, and nothing is accepted before ``init_done_o``. The other units'
       sweeps (``peer_done_i``) end at a random point of the unit's own sweep or up to 24
       cycles after it, and ``init_done_o`` must rise with the unit's last row or in the
       cycle after ``peer_done_i``, whichever is later. A commit, a command, an allocation
       and an SA lookup all go through in the first cycle of ``init_done_o``.
   * - ``seq_rate``
     - Commit rate under full allocation load and with none, and one scrub pass over
       single-bit errors in every quiet row of the master and the replica.
   * - ``seq_scrub_all``
     - One scrub pass over single-bit errors in the master, replica and limits words of
       every quiet row at once.
   * - ``seq_ecc_master``
     - Single-bit master errors change nothing. A double-bit error answers ALLOC_ERROR or
       COMMIT_ERROR at the next operation and stops the SA, and other SAs are unaffected.
   * - ``seq_ecc_replica``
     - Single-bit replica errors change nothing. A double-bit error answers ERROR to every
       check of that SA only, commits still apply, and the next scrub repairs the row.
   * - ``seq_ecc_bits``
     - A single flipped bit at every position of a master and a replica row.
   * - ``seq_ecc_events``
     - An uncorrectable word is reported on the error report port with table 6, 7 or 8 and
       the SA index: a master word met by an allocation and by a commit, a replica word
       met by a check, and a limits word met by an allocation. The unit posts no
       ECC_UNCORRECTABLE event itself, because the error log posts it from the report.
   * - ``seq_events``
     - One operation that crosses several limits posts each event, soft, hard and
       exhausted in that order, within 64 cycles and never twice: an allocation and a
       commit reaching soft and hard at once, an owed soft event with the exhaustion, all
       three from one allocation (set up through a backdoor, since the hard limit stops
       the SA before it can exhaust), and a hard event refused by a full queue that the
       next allocation raises.
   * - ``seq_event_bound``
     - The further event of one operation under load. Allocations fill every slot and
       commits always wait, and in each of 16 rounds an outbound SA with soft and hard
       packet limits of 2 gets two allocations and an inbound SA with limits of 1 gets one
       commit. From round 8 on, SA_OP_READ commands run back to back beside them. The hard
       event must be taken within 37 cycles of the cycle in which the soft event was first
       offered, and at least 16 reads must have run. The monitor notes both cycles as the
       events pass, and an event is offered no later than it is queued, so the gap is never
       shorter than the one the bound counts.
   * - ``seq_event_lost``
     - Limit events that give way at the event merge, under the same load as
       ``seq_event_bound`` without the commands. The testbench drives ``evt_yield_i`` for one
       chosen event, with the ready low, as the merge does on the error log's turn. In each of 8 rounds this happens to the soft event of an
       allocation that also owes the hard one, to the hard event that follows the soft one
       of a commit, and to the only event of an allocation. Each must be taken within 37
       cycles of the cycle it gave way in, the hard event of the first case within 37 cycles
       of the soft one, and all 24 must have given way.
   * - ``seq_event_yield_full``
     - One soft-limit event of an allocation offered in a cycle where the queue has no room
       and the error log has its turn at the merge, under the load of ``seq_event_lost``. It
       must count as given way and not as dropped, be raised again within 37 cycles, and in
       the end have been offered exactly twice and queued exactly once.
   * - ``seq_random``
     - 6 outbound and 6 inbound SAs with random limits, all channels at random rates
       with stalls of the result and response channels long enough to fill their queues,
       and commands on idle rows (read, new limits, delete and add of a stopped SA).
       Allocations that are asked for and then dropped, as sme_act drops one that the
       result rules refuse, on the test's SAs and on random rows. They must leave no
       answer and no trace in the rows.
   * - ``seq_same_sa``
     - A commit and SA_OP_READ on the last row, held through the sweep and taken in its
       first cycle after, which must find the row empty and correctly coded. Two ops on one
       SA at every distance from 1 to the read-to-write distance of the update pipeline plus
       2 (9 cycles in gw4): a commit after a commit, a commit before
       SA_OP_READ, a commit after SA_OP_DELETE, a commit before and after the scrub of its
       row, and an allocation after an allocation that finds its row uncorrectable. The
       model answers every op, and SA_OP_READ checks the rows afterwards. A probe of the
       issue stage records which distances the stimulus reached, and the test fails when
       one is missing. A commit and an SA command are never 8 cycles apart, because the
       scrub slot lies 8 cycles from the command slot either way, so that distance is not
       asked for.

Figures
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - Commits per 16 cycles under full allocation load, fewest in any 16 cycles
     - 2
     - 3 (3.00 on average)
     - ``make test-seq-sim-seq_rate.1``
   * - Commits per 16 cycles with no allocations
     - none given
     - 15.00
     - ``make test-seq-sim-seq_rate.1``
   * - Cycles until every master and replica row is rewritten under full allocation load
     - 262,144 (16,384 rows x 16)
     - 262,144
     - ``make test-seq-sim-seq_rate.1``
   * - Cycles until a dropped SA_HARD_LIMIT is raised by the scrub
     - 262,144
     - 5,959
     - ``make test-seq-sim-seq_limits.1``
   * - Cycles from the first offer of SA_SOFT_LIMIT to the take of SA_HARD_LIMIT, one
       operation, allocations in every slot and commits always waiting
     - 37
     - 6 to 21 over 32 operations, with and without SA commands back to back
     - ``make test-seq-sim-seq_event_bound.1``
   * - Cycles from a limit event giving way to its take, allocations in every slot and
       commits always waiting
     - 37
     - 6 to 21 over 24 events
     - ``make test-seq-sim-seq_event_lost.1``

Status
------

All 25 runs of ``make test-seq`` passed in Verilator, and the first seed of each of its 22
tests in the simulator, on the code that joined the row-grouped update pipeline with the event
take from the receivers' registers. That code has ``seq_event_yield_full``, ``seq_limit_pairs``
and ``seq_same_sa``.

Limits
------

* No port sets the last number issued, and 2^32 allocations take far too long, so the
  refusal past 2^32-1 or 2^64-1 and ``SA_SEQ_EXHAUSTED`` are not reached. The stop is
  tested through hard sequence-number limits instead.
* Double-bit errors in the limits RAM are not injected, because the specification does
  not say how such an SA behaves.
* A hit that finds a row which is unused or outbound is tested only after the command that
  made it so has answered.
* After an operation has met an uncorrectable master word, later allocations and commits
  on that SA may answer ERROR or STOPPED and its checks STOPPED or ERROR, since the
  specification does not say whether the row stays uncorrectable.
* The poll that finds a repaired row reads the RAMs every 64 cycles near the end of a
  pass and every 1,024 cycles before, so the scrub figures are rounded up to 64 cycles
  when they are close to a pass and to 1,024 cycles otherwise.

Other unit testbenches
======================

Every other unit has a testbench of its own in ``dv/unit``, which ``make test`` runs in the
simulator and in Verilator. A testbench runs all its tests in one process, each test prints
its own ``PASS`` or ``FAIL`` line, and the run ends with ``$fatal`` when a test failed or the
watchdog fired (``tb_act`` stops at the first failing test). The seed is the simulator's
(``--seed`` or ``+verilator+seed``), and most testbenches also take ``+seed=N``. This plan
does not yet describe these tests one by one. Their checks are written at each test in the
testbench.

A testbench that runs on several seeds runs each of them in Verilator, which counts the
coverage, and only its first seed in the simulator as well, because what the simulator
checks beyond Verilator is unknown values (``$isunknown`` and the ``SME_ASSERT_KNOWN``
checks), which a second seed of the same tests adds little to. Each simulator seed is its own
target (``make test-ins-sim-2``, for example), so any of them can still be run by hand and a
mutant row can run them one at a time.

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Testbench
     - Make target and runs
     - Tests
   * - ``tb_sme_ram``, ``tb_sme_ram_pingpong``, ``tb_sme_fifo``, ``tb_sme_rr_arb``,
       ``tb_sme_rst_sync``, ``tb_sme_secded``
     - ``make test-common``, seed 1 in both simulators, the RAM, ping-pong and FIFO
       tests also with the ASAP7 macro models (``_macro``)
     - one test each, named after the testbench
   * - ``tb_csr``
     - ``make test-csr``, seeds 1 and 2 in Verilator, seed 1 in the simulator, and seed 3
       on the gw4q file list in the simulator only, which reaches ``BAD_ID``
     - ``reset_values``, ``access_types``, ``write_orders``, ``command_checks``,
       ``cmdq_overflow``, ``start_gating``, ``event_limit``, ``taken_order``,
       ``interrupt``, ``ecc``, ``error_log``, ``report_drops``, ``random``,
       ``reset_traffic``
   * - ``tb_ecc``
     - ``make test-ecc``, seeds 1 and 2 in Verilator, seed 1 in the simulator
     - ``ecc_log_repeats``, ``ecc_log_full``, ``ecc_log_saturate``, ``ecc_log_clear``,
       ``ecc_merge``, ``ecc_merge_collision``, ``ecc_report_merge``
   * - ``tb_hash``
     - ``make test-hash``, seed 1 in both simulators
     - ``hash_reset_values``, ``hash_random_keys``, ``hash_mask_edges``,
       ``hash_tuple_write``, ``hash_reset_traffic``, ``hash_spread_random``,
       ``hash_spread_sequential``, ``hash_avalanche``
   * - ``tb_r2p``
     - ``make test-r2p``, seed 1 in both simulators, on the gw4 and the gw46 widths
     - ``r2p_port_full``, ``r2p_port_1_65534``, ``r2p_single_ports``, ``r2p_addr_62``,
       ``r2p_addr_full``, ``r2p_cross_limit``, ``r2p_random``, ``r2p_repeat``,
       ``r2p_reset``, ``r2p_odometer``, ``r2p_v6_worst``, ``r2p_back_to_back``
   * - ``tb_pri``
     - ``make test-pri``, seeds 1 and 2 in Verilator, seed 1 in the simulator
     - ``pri_tree_random``, ``pri_tree_directed``, ``pri_drain_flip``,
       ``pri_reset_mid_traffic``
   * - ``tb_act``
     - ``make test-act``, seeds 1 and 2 in Verilator, seed 1 in the simulator
     - ``act_init``, ``act_latency``, ``act_random_traffic``, ``act_counter_back_to_back``,
       ``act_counter_clear_race``, ``act_retire_revert``, ``act_ecc``, ``act_descriptors``,
       ``act_reset_mid_traffic``, ``act_alloc_merge``, ``act_reports``, ``act_row_repair``,
       ``act_presence``, ``act_scrub_words``, ``act_scrub_counter_race``,
       ``act_scrub_write_race``, ``act_scrub_pass_time``
   * - ``tb_ins``
     - ``make test-ins``, seeds 1 and 2 in Verilator, seed 1 in the simulator
     - ``add_commit_delete``, ``modify_and_abort``, ``failed_batch``, ``empty_commit``,
       ``tuple_set``, ``slot_clear``, ``counter_read``, ``ecc_errors``, ``cuckoo_moves``,
       ``move_bound_rollback``, ``search_depth_bound``, ``hidden_path``, ``revisit_rule``,
       ``uncorrectable_victim``, ``poison_during_move``, ``write_refusals``,
       ``retire_blocks_commands``, ``repair_big_batch``, ``repair_free_id``,
       ``repair_abort``, ``repair_cleared_entries``, ``repair_presence``,
       ``reset_mid_command``, ``sa_handle_check``, ``too_many_entries``, ``wide_port_groups``
   * - ``tb_tss``
     - ``make test-tss``, seeds 1 and 2 in Verilator, seed 1 in the simulator
     - ``tss_init``, ``tss_epoch``, ``tss_throughput``, ``tss_credit``, ``tss_ecc``,
       ``tss_refuse``, ``tss_retire``, ``tss_probe``, ``tss_race``, ``tss_reset``,
       ``tss_scrub_errors``, ``tss_scrub_race``, ``tss_scrub_hot``, ``tss_scrub_pass``
       (fails above 400,000 cycles)
   * - ``tb_sad``
     - ``make test-sad``, seeds 1 and 2 in Verilator, seed 1 in the simulator. A log that
       holds a failed assertion gets a ``FAIL`` line of its own.
     - ``sad_init``, ``sad_basic``, ``sad_traffic``, ``sad_fill``, ``sad_full``,
       ``sad_ecc``, ``sad_move_error``, ``sad_scrub``, ``sad_reset``, ``sad_first_lookup``

The reference model's self-test, ``tb_ref_selftest``, runs under ``make test-ref`` (see
the classifier section). The protocol models of ``model/`` run under ``make model``, which
needs Debian's ``rumur`` and is not part of ``make test``.

Table errors
============

The error tests put single and double bit errors into the tables from the testbench and
check that results, completions and responses follow the specification's *Errors* section.
They run in ``tb_top`` like every other area and sit in ``dv/tests/err``. The flips are
written straight into the behavioural arrays behind the RAM wrappers, and the stash flops
are forced to the new value and released at once, all at a falling edge so that no write of
the design can race them:

.. list-table::
   :header-rows: 1

   * - Table
     - Array
     - Word
   * - Bank t of the classifier
     - ``dut.u_tss.g_bank[t].u_bank.u_ram.g_array.mem_q``
     - four slots of 212 bits, slot s in bits 212s+211 to 212s, entry in the low 203
   * - Stash
     - ``dut.u_tss.u_stash.stash_q``
     - 64 slots laid out as a bucket's
   * - Action rows
     - ``dut.u_act.u_action_ram.g_array.mem_q``
     - one code word per policy id
   * - SA hash, way w
     - ``dut.u_sad.g_way[w].u_ram.u_copy0`` and ``u_copy1``, both written
     - five slots of 100 bits
   * - SA state and check replica
     - ``dut.u_seq.u_update.u_master`` and ``dut.u_seq.u_check.u_replica``
     - one code word per SA index
   * - Command queue
     - ``dut.u_csr.u_cmdq.u_fifo.u_ram.g_array.mem_q``
     - 812 bits per entry, flips in bits 15 to 0
   * - Completion and event queue
     - ``dut.u_csr.u_evq.u_fifo.u_ram.g_array.mem_q``
     - 170 bits per entry, flips in bits 15 to 0

The testbench decodes words with the code of ``sme_ecc_pkg`` to find where a policy's
entries are, to tell a single from a double error, and to scan the banks and the stash
for entries that no live policy has. The classifier tests tell the model about every
uncorrectable word they make, with the entry it held. The model then answers ``ECC``
for every lookup that reads one (any of the 16 buckets of its key, any stash slot, or
the action row of its first match), ``ECC_ERROR`` for POLICY_DELETE and POLICY_MODIFY
when such a word sits where one of the policy's entries could be or in its action row,
and loses the entry for good when SLOT_CLEAR frees the word. The SA tests leave the model
off, because its SA part does not know about injected errors, and state every verdict,
response and code themselves. Double errors are made only while no lookup or command is
in flight, so that every outcome is decided. Single errors also land under traffic.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Specification section
   * - ``err_single_bank``
     - A single flip in every entry and in 200 empty slots changes no result of 1,500
       random lookups. POLICY_READ, POLICY_MODIFY, POLICY_DELETE and COMMIT complete as
       without errors, and SLOT_CLEAR of a slot with a single error is ``NOT_POISONED``.
     - Errors, SLOT_CLEAR
   * - ``err_single_other``
     - The same for stash entries, empty stash slots and action rows.
     - Errors
   * - ``err_double_bank``
     - A double error in one bank entry, then in a second one. Lookups of the entry and of
       absent keys of the same row answer ``ECC`` with ``matched``, ``policy`` and ``sa``
       zero. Random lookups follow the model.
     - Errors, Selector result
   * - ``err_delete_modify``
     - POLICY_DELETE and POLICY_MODIFY of the policy answer ``ECC_ERROR`` and the next
       COMMIT ``BATCH_FAILED``. Modifies of the other policies answer as the model
       decides from the rows their entries could use.
     - POLICY_DELETE and POLICY_MODIFY, COMMIT and ABORT
   * - ``err_double_stash``
     - A double error in an empty stash slot makes every lookup ``ECC`` and every
       POLICY_DELETE and POLICY_MODIFY ``ECC_ERROR``. SLOT_CLEAR of a good stash entry is
       ``NOT_POISONED`` and of the bad slot OK, after which lookups are normal. The same
       with an occupied slot, whose entry is then lost until its policy is deleted.
     - Errors, SLOT_CLEAR
   * - ``err_double_action``
     - A double error in a policy's action row makes its lookups ``ECC``. POLICY_READ,
       POLICY_DELETE and POLICY_MODIFY of it answer ``ECC_ERROR``.
     - Errors
   * - ``err_slot_clear``
     - SLOT_CLEAR out of range is ``BAD_FIELD``, of empty and good slots ``NOT_POISONED``.
       Software re-adds the policy under a new id, clears the bad slot (OK, a clean empty
       word), clears it again (``NOT_POISONED``) and deletes the old id (OK). Lookups of
       the lost entry then match the copy.
     - SLOT_CLEAR, POLICY_DELETE and POLICY_MODIFY
   * - ``err_move``
     - Tuple 0 is set to a /16 source and the rest to host tuples, so that a /16 entry
       fits tuple 0 only. Both buckets of a new entry are filled, and its add must move
       another entry. A first run finds which entry moves and when its copy is written,
       then six runs put a double error into that entry at 2 cycles into the add, halfway
       to the copy, just before it, at it and just after it. After each add no readable
       entry may differ from its policy's own, every uncorrectable word must sit where the
       entry was or went, and lookups of every entry and of other keys of both rows follow
       the model.
     - Errors, Where requests meet, How POLICY_ADD places an entry
   * - ``err_load``
     - Both channels at full rate with 90 % result ready while adds, deletes, modifies and
       commits run back to back. Single flips land at random times in banks, stash and
       action rows, and double errors in bank entries between operations, later cleared
       with SLOT_CLEAR. Every result follows the model and some answer ``ECC``.
     - Errors, Epochs
   * - ``err_sa_hash``
     - The SA hash of the testbench reproduces the specification's example. A double error
       in the slot of an inbound SA's key makes its check ``ERROR``, and the check of an
       absent key sharing that bucket too. SA_ADD of such a key is refused. A key of other
       buckets is ``NO_SA`` and a commit on the SA is OK.
     - SA hash, SA lookups and commits
   * - ``err_sa_state``
     - A double error in the state row of an inbound SA makes its commit ``ERROR`` and its
       SA_READ and SA_MODIFY ``ECC_ERROR``. In the state row of an outbound SA it makes
       the allocation ``SA_ERROR`` with the policy and handle, and the next one
       ``SA_ERROR`` or ``SA_STOPPED``. In the check replica row it makes the check
       ``ERROR``.
     - SA state, SA lookups and commits, SA_READ, SA_MODIFY

``ERR_RUNS`` in ``dv/tests/err/err.mk`` lists the runs, each test on seed 1 and
``err_double_bank`` and ``err_load`` also on seed 2. ``make test-err-sim`` and
``make test-err-vl`` run them. ``+trace`` prints every command.

The tests above count ``ECC_UNCORRECTABLE`` events by table and print the counts. The
tests below also check the error log and the events against the model.

Every table under load
----------------------

The tests ``err_table_NAME`` put errors into one table each while both selector channels
run at full rate, the SA channel takes one check a cycle on eight inbound SAs whose
commits the crypto engine model sends back, and policy commands and COMMITs run back to
back. The block takes commits a little slower than one a cycle while its scrubber runs,
so checks pause while 64 commits wait in the crypto engine model. This keeps the drain at
the end of a long run short. The other tables are reached through these arrays:

.. list-table::
   :header-rows: 1

   * - Table
     - Array
   * - Counter rows
     - ``dut.u_act.u_counter.u_ram.g_array.mem_q``
   * - Descriptor rows
     - ``dut.u_act.u_maint.u_desc_ram.g_array.mem_q``
   * - SA limits, even and odd SA indices
     - ``dut.u_seq.u_life.g_bank[0].u_table.g_array.mem_q`` and ``g_bank[1]``, both at
       half the index

A single error flips one of bits 15:0 of a row (of a slot in the SA hash) and a double
error two of them. Every table keeps its lowest code word at bit 0 with more than 16 data
bits, so this holds whatever the layout of the rest of the row. Forty single errors land in
distinct rows at random times, and then one double error lands in a target row between
operations. The target is policy 60, which the command stream never touches, or inbound SA
100, which the SA traffic never uses and whose key shares no bucket with the traffic's.

The model keeps the error log as the set of words reported, each with its table and its
address as the *Error addresses* table of the specification gives it. A word may be marked
optional, which means the log may or may not hold it yet. The log read back must hold
every other word, may hold the optional ones, and holds nothing else, each word once and
with exactly one event of the same table and address.

The scrubber can log a word at any moment, so one read of the log may hold an entry whose
event the testbench has not collected yet, or an entry made between the read of
``ECC_LOG_LEVEL`` and the read of the entry. The check therefore waits 64 cycles, collects
the events with a NOP and reads the log, and does this again until two reads in a row hold
the same entries in the same places (repeat counts may differ). Only the last read is
compared. Its entries were already there a whole read earlier, so their events are in, and
every event collected belongs to one of them. The check fails when the log still changes
after 40 reads. Every comparison of the log with the model goes through this check: the
``err_table`` tests, ``err_hot_slot``, ``err_counter_hot``, ``err_scrub_race``, the
``err_repair`` tests, ``err_scrub_repair``, and ``err_first_report`` after its scrub pass and
after its clears. The read of ``err_first_report`` right after its lookups keeps its own
check.

After the single errors the log must be empty and no event posted. The specification has
lookups and checks report the words they read, but says nothing of commands, commits or
allocations. So right after the double error, the action row (read by a lookup) and the
replica row (read by a check) must be logged, while the counter, descriptor, state and
limits rows are optional. The SA hash slot is bad in both copies, and each copy has its
own address, so both copies are optional and at least one SA hash entry must be logged.
The test then waits up to one scrub pass and a quarter for every event of the table (two
for the SA hash, one otherwise), after which every word of the table is required. Every SA
check of the traffic must pass and every commit of the traffic must be ``OK``.

.. list-table::
   :header-rows: 1

   * - Test
     - After the double error
   * - ``err_table_action``
     - Lookups of the policy answer ``ECC`` and POLICY_READ ``ECC_ERROR``.
   * - ``err_table_counter``
     - Lookups are unchanged, COUNTER_READ answers ``ECC_ERROR``, an event within one
       scrub pass.
   * - ``err_table_descriptor``
     - Lookups are unchanged, POLICY_DELETE answers ``ECC_ERROR`` and ABORT clears the
       batch, an event within one scrub pass.
   * - ``err_table_sad``
     - Checks of the key answer ``ERROR``, a commit on its SA is ``OK``.
   * - ``err_table_master``
     - Two commits answer ``ERROR``, a check ``ERROR`` or ``STOPPED``, SA_READ
       ``ECC_ERROR``. The replica row of the SA may be logged as well, because a check
       that answers ``ERROR`` found it uncorrectable.
   * - ``err_table_replica``
     - Checks answer ``ERROR``, a commit is ``OK``, SA_READ shows the SA in use and not
       stopped, and a check passes again within one scrub pass of 262,144 cycles.
   * - ``err_table_limits``
     - An event within one scrub pass. The commit, check and SA_READ outcomes are printed
       only.

Named cases
-----------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``err_hot_slot``
     - A double error in stash slot 63, read by every lookup, while both channels run at
       full rate for 100,000 cycles (``+flood=N``) with no register access. The log holds
       one entry with a repeat count of at least the number of ``ECC`` results, stopped at
       65,535. EVQ_LEVEL reads 1, EVENT_DROPS and ECC_LOG_FULL 0, and a NOP completes.
       After SLOT_CLEAR and ECC_LOG_CLEAR the lookups are normal and the log stays empty.
   * - ``err_counter_hot``
     - Policy 60 is matched by an outbound lookup in every cycle the wheel allows while
       its counter row gets a double error. Back to back increments pass the count on
       without reading the row, so their writes erase a flip. Each new attempt first
       holds the lookups 4 cycles longer than the last, up to 76, until the log shows
       the flip. The log then holds one counter entry with one event, COUNTER_READ
       answers ``ECC_ERROR``, and every result is unchanged.
   * - ``err_scrub_race``
     - Four rounds of one single flip in every bank and stash word and in the action rows
       while adds, deletes, modifies and commits run under full load. After each round no
       word is uncorrectable, every live policy has all its entries, and no readable entry
       is foreign. The words still holding a single error are printed.
   * - ``err_first_report``
     - Five rounds, each with two or three double errors where one outbound key reads them
       (the key's row of the chosen banks, any stash slot): banks 3 and 12 and a stash slot,
       slots 3 and 1 of one bank row with bank 14, two stash slots, bank 15 with stash slot 0,
       and slot 3 of bank 0 with slot 0 of bank 1. 24 lookups of the key answer ``ECC``. The
       log read at once must hold the first word (bank words before stash words, lower banks
       and then lower slots first) with a repeat count of at least 23, and any other word only
       with the count that scrub visits can give, at most one per 4 x ``BankRows`` cycles of
       the round, since the scrubber has the wheel's maintenance cycle and one row of all banks
       a visit. Within one scrub pass (400,000 cycles, the
       1 ms of the scrub target) every word must be logged with its table and address and one
       event, and stay uncorrectable. SLOT_CLEAR of each then answers ``OK``, and the key
       and random lookups are normal with nothing new logged.
   * - ``err_scrub_repair``
     - Single errors in about 125 bank and stash words (every entry of nine policies, most
       of one in the stash, 40 empty bank slots and every seventh stash slot) while 3,000
       random lookups run. Every word must be written back correct, with its data unchanged,
       within 400,000 cycles (``FIGURE scrub_single_repair_cycles``), and nothing is logged
       or posted. Then, with no lookup running, a double error in an empty bank slot and one
       in an empty stash slot must each be logged by the scrubber alone with its table and
       address and one event within 400,000 cycles, stay uncorrectable, and have their repeat
       counts raised by a later pass. Lookups then follow the model (every one ``ECC``),
       SLOT_CLEAR of both answers ``OK`` and leaves correct empty words, and the log stays
       empty after ECC_LOG_CLEAR.
   * - ``err_move_lookups``
     - No error is injected. The tables of ``err_move`` are built, and a first run finds the
       entry that the add moves. On the same tables again, the outbound channel looks up
       that entry in every cycle it can while the add moves it (160 lookups during the add on
       seed 1, ``make test-top-vl-err_move_lookups.1``), while the COMMIT flips the epoch and while another filler's delete retires.
       Every result follows the model, which allows no miss outside the COMMIT, the entry must
       have moved, the new entry sits in one bank slot, and no word is uncorrectable or
       foreign. Seeds 1 and 2.
   * - ``err_move``
     - The double error in an entry being moved by a cuckoo path, above.
   * - ``err_scrub_measure``
     - The scrub pass time of every table under the full load of the ``err_table`` tests
       without policy commands. A single error in a quiet row is written back, a second
       one is put there at once, and the time until that is written back is one pass. It
       prints ``FIGURE scrub_pass_cycles`` and ``scrub_pass_ms`` for the slowest table and
       fails above 400,000 cycles (1 ms). Every write-back it sees and its progress every
       50,000 cycles are printed and flushed at once, so that a run stopped by the
       wall-clock limit still leaves its log. ``make test-scrub-measure`` runs it.
   * - ``err_seq_end``
     - Outbound numbers at the end of their space, with the model on. Three outbound SAs,
       each with a protect policy of its own VRF, issue number 1 first. The testbench then
       writes the SA's last issued number (below). Without extended sequence numbers, from
       2^32-4 the next lookups carry 2^32-3, 2^32-2 and 2^32-1, the one after that answers
       ``SA_STOPPED`` with number 0 and posts exactly one ``SA_SEQ_EXHAUSTED`` with the SA's
       handle, and three more answer ``SA_STOPPED`` and post nothing. With extended sequence
       numbers, from 2^32-3 the lookups carry 2^32-2 to 2^32+1 and post nothing, and from
       2^64-3 they carry 2^64-2 and 2^64-1, then stop with one event as above. SA_READ shows
       each SA's last number after the write and at the end, with the stopped bit.
       ``EVENT_DROPS`` reads 0. Watchdog 100,000 cycles.

Last issued number
------------------

No port sets an outbound SA's last issued number, so ``err_seq_end`` writes it from the
testbench. The number is held in the SA state row (field ``seq`` of ``sa_state_t`` in
``sme_seq_pkg``, in the row's first code word of 230 data bits), and a copy sits in the
check replica row (field ``top`` of the replica head, 95 data bits), which the scrubber and
the SA commands write from the state row and which checks of an outbound SA never use. The
update pipeline forwards rows between its own ops only, and the limits table holds no
number. We write both rows with fresh check bits, and the testbench encoder must first
reproduce the check bits of the rows as the block wrote them. The write is made by an area
process at a falling edge at which no stage of the update pipeline holds the row and no
command or event op waits, after every lookup has been answered. The bound checker of the
update pipeline, the model (``ref_sa_set_last_number``) and the crypto engine model are
given the same number.

Repairs and the event paths
---------------------------

These tests cover the repair of uncorrectable action and counter rows by command, the
report queues of sme_act, sme_seq and sme_sad, the event merge and the uncorrectable
queue entries. The repair tests keep the model informed and run random lookups on both
channels at 60 % while they work, and pause them where a test reads counters that must
be exact. ``err_repair_codes`` holds the completion code of every repair command and of
every command that stays refused on a poisoned row. The other repair tests follow one
repair each through more traffic. The model predicts the finished repair unless
``ref_repair_built`` is cleared. When an ABORT drops a repaired POLICY_MODIFY or
POLICY_DELETE of a policy that has entries, the model keeps the policy as stranded: it
counts as present, its lookups answer ``ECC`` in every later list, POLICY_ADD of its id
answers ``ID_IN_USE``, and only another repaired POLICY_DELETE or POLICY_MODIFY (with ARG2)
removes or revives it.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``err_repair_codes``
     - Policies 20, 22 and 23 are added a second time, so their generation is not 0, and
       then their action rows turn uncorrectable. Their lookups answer ``ECC``, those of 20
       add nothing to its counters, and the log holds table 2 with each id, one event each.
       While the row is poisoned, POLICY_READ and POLICY_ADD of 20 answer ``ECC_ERROR``.
       POLICY_MODIFY answers ``ECC_ERROR`` without both bits 28 and 29 (four cases),
       ``BAD_FIELD`` with action 3 or no change bit, and ``STALE_HANDLE`` or
       ``WRONG_DIRECTION`` for protect with a stale or an inbound SA. COMMIT then answers
       ``BATCH_FAILED`` and the row still reports.
       POLICY_MODIFY of 20 with bits 28 and 29, POLICY_DELETE of 22 and SLOT_CLEAR of 23
       each answer ``OK``. POLICY_READ then shows the committed copy absent and the
       staging copy as the command gave it, both with the generation of ARG2, and the
       lookups answer ``ECC`` without raising the repeat count. After the COMMIT, 20
       matches with protect and its SA, its counters hold exactly those matches, and both
       copies read the same. 22 finds no match, a second POLICY_DELETE answers
       ``NO_POLICY``, and POLICY_ADD over its poisoned counter row answers ``OK`` with
       generation ARG2 + 1 and counts from 0. A second SLOT_CLEAR of 23 answers
       ``NOT_POISONED`` and POLICY_MODIFY ``NO_POLICY``.
       Policy 21's counter row turns uncorrectable: lookups still match, COUNTER_READ
       answers ``ECC_ERROR`` before and after more increments, SLOT_CLEAR answers ``OK``,
       the counters then hold exactly the later matches, the row stops reporting, and a
       second SLOT_CLEAR answers ``NOT_POISONED``. SLOT_CLEAR with table 3 is
       ``BAD_FIELD`` and of good rows ``NOT_POISONED``. In the quarter-size builds an id
       beyond the policies is ``BAD_FIELD`` for SLOT_CLEAR and ``BAD_ID`` for
       POLICY_MODIFY and POLICY_DELETE (in gw4 and gw46 the 12-bit field holds no such
       id).
   * - ``err_repair_counter``
     - A poisoned counter row under lookups: COUNTER_READ answers ``ECC_ERROR``, the
       clearing COUNTER_READ writes the row whole (either code is taken for that read),
       and a later COUNTER_READ answers ``OK`` with the lookups counted since. POLICY_ADD
       of a free id whose counter row is poisoned answers ``OK`` and its counts start at 0.
   * - ``err_repair_modify``
     - The repair of the specification's example: POLICY_MODIFY without the SA handle bit
       answers ``ECC_ERROR``, with bits 28 and 29 it answers ``OK``. Until the COMMIT the
       lookups still answer ``ECC`` but the row's repeat count stays put, and after it
       they match with protect, the SA and generation in ARG2.
   * - ``err_repair_delete``
     - POLICY_DELETE with ARG2 answers ``OK``. After its COMMIT the lookups find no
       match, and POLICY_ADD of the same id returns generation ARG2 + 1 and its action is
       seen by the next lookups.
   * - ``err_repair_clear``
     - The action row of a deleted policy turns uncorrectable and the scrubber logs it.
       POLICY_ADD of the id answers ``ECC_ERROR``, SLOT_CLEAR of the row ``OK`` and a
       second one ``NOT_POISONED``, and the add then returns the generation of the clear
       and its action is seen. A poisoned counter row cleared by SLOT_CLEAR counts again
       from 0.
   * - ``err_repair_big_batch``
     - Policy 40 is added twice, so that its generation is 1, and its action row turns
       uncorrectable. A repaired POLICY_DELETE with ARG2 goes into a batch with two adds.
       After the COMMIT the lookups of 40 find no match and POLICY_ADD of 40 returns
       generation ARG2 + 1. The row turns uncorrectable again, and the repaired delete goes
       into a batch of 70 adds of other ids, at a place in the batch drawn from the seed.
       After that COMMIT the adds match, 40 finds no match and POLICY_ADD returns ARG2 + 1
       again. The log holds the row once, with one event.
   * - ``err_repair_free_id``
     - TUPLE_SET of tuple 7 with its reset value (so that a wrong ``OK`` changes no hash)
       answers ``OK`` on empty tables and ``TABLES_NOT_EMPTY`` with policy 42 present. The
       action row of the free id 43 turns uncorrectable and the scrubber logs it. A repaired
       POLICY_DELETE of 43 answers ``OK`` and leaves both copies absent with ARG2, and it
       commits together with a priority change of 42. TUPLE_SET answers
       ``TABLES_NOT_EMPTY`` before and after that COMMIT, and POLICY_ADD of 43 then returns
       ARG2 + 1 and is aborted. A repaired POLICY_MODIFY of 42 keeps TUPLE_SET refused
       before and after its COMMIT. After the delete of 42 and its COMMIT, TUPLE_SET
       answers ``OK``, and a new add of 42 is seen by the lookups.
   * - ``err_repair_cleared_delete``
     - Policy 45 is the only policy, added twice so that its generation is 1, with two
       entries (destination ports 4500 to 4505). Each entry in turn is made uncorrectable,
       found by a lookup that answers ``ECC``, and removed by SLOT_CLEAR, which must leave a
       correct word. The tables then hold no entry of 45, its action row turns uncorrectable
       and the scrubber logs it, and TUPLE_SET answers ``TABLES_NOT_EMPTY``. A repaired
       POLICY_DELETE with ARG2 answers ``OK`` and leaves both copies absent. After its
       COMMIT the lookups of the two entries' keys find no match, TUPLE_SET of tuple 7 with
       its reset value answers ``OK``, and POLICY_ADD of 45 returns ARG2 + 1 and matches.
   * - ``err_repair_cleared_modify``
     - The set-up of ``err_repair_cleared_delete``, then a repaired POLICY_MODIFY to discard
       with bits 28 and 29. Until its COMMIT the staging copy alone is present, and
       TUPLE_SET answers ``TABLES_NOT_EMPTY`` before and after the COMMIT. The lookups of the
       entries' keys find no match, and both copies read discard with ARG2. After a plain
       POLICY_DELETE of 45 and its COMMIT, TUPLE_SET answers ``OK`` and POLICY_ADD of 45
       returns ARG2 + 1. Then the action row of the free id 46 turns uncorrectable, and a
       repaired POLICY_MODIFY of 46 makes it present without entries: TUPLE_SET answers
       ``OK`` before the modify, ``TABLES_NOT_EMPTY`` after its COMMIT, and ``OK`` again
       after the delete of 46 and its COMMIT.
   * - ``err_repair_abort``
     - Two parts, each from a reset. A repaired POLICY_MODIFY of policy 40 (generation 1)
       is dropped by ABORT. POLICY_READ then answers ``OK`` with both copies absent and the
       generation of ARG2, and the lookups of 40 answer ``ECC`` while the row's repeat
       count stays put and the row keeps its one event. In the first part a COMMIT of
       another policy changes nothing for 40, and POLICY_DELETE of 40 with ARG2 answers
       ``OK``. After its COMMIT the lookups match policy 41, which covers 40 at a lower
       priority, the tables hold no entry of 40, and POLICY_ADD of 40 returns ARG2 + 1.
       In the second part 40 is the only policy. POLICY_ADD of it answers ``ID_IN_USE``
       and TUPLE_SET ``TABLES_NOT_EMPTY``. A repaired POLICY_MODIFY to protect then
       commits, after which the lookups match with protect, the SA and ARG2, and both
       copies read the same. ``+part=1`` or ``+part=2`` runs one part alone.
   * - ``err_repair_lost_row``
     - Without the model. Policy 20 is added a second time, so its generation is 1, and
       its action row turns uncorrectable. A POLICY_MODIFY repair is aborted, and then
       POLICY_READ shows both copies absent with generation 1, the lookups answer ``ECC``
       without raising the repeat count, POLICY_ADD of 20 answers ``ID_IN_USE``,
       TUPLE_SET ``TABLES_NOT_EMPTY`` and POLICY_MODIFY without bit 29 ``ECC_ERROR``. A
       POLICY_DELETE repair is aborted in the same way, and a POLICY_MODIFY repair then
       commits and the lookups match with discard. After a second error, an aborted
       POLICY_DELETE repair and a committed one, the lookups find no match, TUPLE_SET
       answers ``OK`` and POLICY_ADD of 20 returns generation 2.
   * - ``err_event_merge``
     - Without the model. 33 trials, each with a new SA whose soft and hard packet
       limits are 1 and a new poisoned empty bank slot. The lookup that reads the slot
       is sent from 32 cycles before to 32 cycles after the commit that crosses both
       limits, in steps of 2. Within 120 cycles of both answers the queue must hold
       exactly the ``ECC_UNCORRECTABLE`` event of the slot and ``SA_SOFT_LIMIT`` then
       ``SA_HARD_LIMIT``, and ``EVENT_DROPS`` must read 0. The cycle in which both events
       reach the merge is not seen at the ports, so the sweep is meant to cover it.
   * - ``err_report_burst``
     - Without the model. Four action rows read by four lookups in a row, four check
       replica rows read by four checks in a row, and four SA hash slots read by four
       checks in a row (either copy's address is taken): every address is logged, the
       first two groups each with one event, and ``ECC_REPORT_DROPS`` reads 0. 64 checks in a row on one bad replica row add 64
       (or 65 with a scrub visit) to its repeat count with no drop. Then 300 checks on
       it run while 40 commits on SAs with bad state rows report in the same cycles, more
       than one report a cycle: ``ECC_REPORT_DROPS`` must be above 0, the repeat count and
       the drops must account for every check, and ECC_LOG_CLEAR zeroes the drops. The
       next check logs the row again with a new event.
   * - ``err_merge_meet``
     - Without the model. 40 trials, each with four new SAs whose soft and hard packet
       limits are 1, committed back to back, and a new poisoned bank slot whose lookup is
       sent from 20 cycles before to 19 cycles after the commits, in steps of 1. Each trial
       must queue the slot's ``ECC_UNCORRECTABLE`` event once and each SA's
       ``SA_SOFT_LIMIT`` then ``SA_HARD_LIMIT``, nine entries, with ``EVENT_DROPS`` at 0. A
       watcher at the event merge checks that the error log event waits at most one cycle
       and that every limit event that gives way is posted again within 37 cycles. The run
       fails if the two kinds never meet or no limit event gives way.
   * - ``err_merge_full``
     - Without the model. 32 SAs post 64 events into a queue that nobody pops, then 300
       commits on five SAs that owe events post into the full queue while three lookups
       find new poisoned bank slots. ``EVENT_DROPS`` must equal the events offered and not
       queued at the merge, exactly, with nothing queued. Each of the three addresses
       makes one log entry, whose event is offered once with its table and address and
       counted. The wait and raise rules are those of ``err_merge_meet``, and the queue
       still holds the 63 events of the fill.
   * - ``err_merge_clear``
     - Without the model. 24 trials, each with six SAs whose soft packet limit is 1,
       committed back to back, and a new poisoned bank slot. The first trial measures when
       the log makes the entry, and the later ones write ECC_LOG_CLEAR to land from one
       cycle before the entry's event is first offered to two after, with the limit events
       starting one cycle before it. The slot's ``ECC_UNCORRECTABLE`` event must be queued
       once for every entry made for it (a report that reaches the emptied log makes a
       second one), each SA's ``SA_SOFT_LIMIT`` once, and ``EVENT_DROPS`` must read 0. The
       run fails if no clear lands while the log's event waits.
   * - ``err_merge_raise``
     - Without the model. Commits on four SAs without limits are kept on offer in every
       cycle, and a cycle without a commit on offer fails the trial. 32 trials, each with ten
       new SAs whose soft and hard packet limits are 1, committed back to back into that
       stream, so the first eight operations' further events wait while the last ones
       answer, and a new poisoned bank slot whose lookup is sent from 4 cycles before to 27
       cycles after the commits. A second commit on every SA follows 800 cycles later and
       must answer ``STOPPED``. A watcher at the event merge counts the operations waiting
       (``SA_SOFT_LIMIT`` queued and ``SA_HARD_LIMIT`` not, or ``SA_SOFT_LIMIT`` given way
       and not queued) and checks the bounds of Lifetime events: a limit event that gives
       way with n other operations waiting is offered again within 37 + 32n cycles,
       ``SA_HARD_LIMIT`` is queued within 37 + 32a cycles of ``SA_SOFT_LIMIT`` plus 37 for
       each time it gave way (a the operations waiting when ``SA_SOFT_LIMIT`` was queued),
       and an ``SA_SOFT_LIMIT`` that gave way is queued within 37 cycles per give-way plus
       32n of the answer (the answer taken as the latest cycle at which an operation of the
       trial that did not give way had its first event queued, relative to its response at
       the port). Where eight or more operations wait, the event only has to be queued by
       the end of the trial. Every trial must queue the slot's event once and each SA's two
       events once in order, with ``EVENT_DROPS`` at 0, the error log event must wait at
       most one cycle, and the run fails unless some limit event gives way while eight
       operations wait.
   * - ``err_merge_owed``
     - Without the model. 36 trials of ``err_merge_clear`` (first address A), each with a
       second new poisoned bank slot B whose lookup is timed to report from one cycle
       before the clear to one cycle after, and read by no lookup of A. When
       ``ECC_LOG_FULL`` then reads 1, A's event must have been granted at the merge in or
       after the cycle of the clear, and B must not have been logged at once: a second
       lookup of B logs it once and ``ECC_LOG_FULL`` stays 1. B's entry must be made more
       than 8 cycles after the clear, or after it by the bank scrubber, whose visit of
       B's word logs it too. When ``ECC_LOG_FULL`` reads
       0, B must be logged once, or not at all when its entry was made before the clear.
       The clear is watched where it leaves the register block, so an entry made in that
       cycle or the next may fall on either side, and a scrub visit that logs B during the
       log read is let through. In every trial A and B each have one event for each entry
       made for them, each SA's ``SA_SOFT_LIMIT`` is queued once, and ``EVENT_DROPS`` reads
       0. The first trial takes its timing from A's own entry, because the scrubber may log
       B first. The run fails unless some trial counts B in ``ECC_LOG_FULL``.
   * - ``err_limit_full_merge``
     - Without the model. 32 SAs whose soft and hard packet limits are 1 fill the queue to
       its 63 events with nobody popping. 40 trials then commit twice back to back on each
       of four SAs with a soft packet limit of 1, whose ``SA_SOFT_LIMIT`` is owed from the
       first trial on, so every commit raises it again, and send the lookup of a new
       poisoned bank slot from 20 cycles before the commits to 19 after, with the log
       cleared between trials. A watcher at the event merge must see error log events meet
       limit events and some ``SA_SOFT_LIMIT`` give way, the rules of ``err_merge_meet``
       hold, no event queued while the queue is full, and ``EVENT_DROPS`` equal to the
       limit and error log events offered and not queued. Once the queue is emptied, four
       more SAs with a soft packet limit of 1 take a pair of commits each with room in the
       queue. Each of the eight ``SA_SOFT_LIMIT`` events must be read exactly once over the
       whole run, and the first 63 entries must all be events of the fill (Lifetime events,
       Completion and event queue).
   * - ``err_master_window``
     - Without the model. For every gap from 1 to 12 cycles between two commits on a new
       inbound SA, and for every cycle from the first commit's acceptance to the second's,
       a trial flips two data bits of the SA's state row in that cycle. The commits must be
       accepted exactly the gap apart. Each commit answers ``OK`` or ``ERROR``, and once one
       answers ``ERROR`` every later commit on the SA must too. Two more commits, a check and
       SA_READ follow. When the last commit answers ``ERROR`` the check must answer
       ``ERROR`` or ``STOPPED``, SA_READ ``ECC_ERROR``, and one ``ECC_UNCORRECTABLE`` event of
       table 6 must name the SA. Otherwise a commit's write replaced the bad row, and the SA
       must go on as before, with the check ``PASS``, SA_READ showing top 5 and no event
       (SA state, Error log).
   * - ``err_queue_ecc``
     - Without the model. 66 NOPs fill the completion queue, so the next commands wait in
       the command queue's RAM. A POLICY_ADD there with a single error completes ``OK``,
       one with a double error completes ``ECC_ERROR`` with zero data in its place,
       was not executed, and sets ``STATUS.BATCH_FAILED``. COMMIT then answers
       ``BATCH_FAILED``, ABORT clears the mark and the batch pushed again commits. In the
       completion queue the third of five completions gets a double error and reads as
       0xC000_0001, 0, 10, 0, 0, 0, the fourth gets a single error and reads as it was
       written, and POLICY_READ shows the add whose completion was lost.

Status
------

``err_repair_modify``, ``err_repair_delete`` and ``err_repair_clear`` pass on gw4 and gw46
in the simulator (``make test-top-sim-TEST.1`` and ``make test-top46-sim-TEST.1``, seed 1).
``err_repair_codes`` passes on gw4 and gw46 in Verilator, seed 1
(``make test-top-vl-err_repair_codes.1``, ``make test-top46-vl-err_repair_codes.1``), in
about 99,000 and 65,000 cycles. Apart from that test, the whole of ``make test-err-sim``
and the Verilator runs have not been repeated since the repair was built.

Since the repair marks moved into the action row, ``err_repair_codes``, ``err_repair_counter``,
``err_repair_modify``, ``err_repair_delete``, ``err_repair_clear``, ``err_delete_modify``,
``err_double_action`` and ``err_slot_clear`` pass on gw4 in Verilator, seed 1, and so do the
control tests ``random`` (seeds 1 and 2), ``check_policy_add``, ``check_policy_modify``,
``check_tuple_set``, ``check_slot_clear`` and ``batch_failed`` and the classifier tests
``cls_churn`` and ``cls_random``. ``err_repair_lost_row`` passes on gw4 in Verilator, seed 1.
On gw46 ``err_repair_modify``, ``err_repair_delete``, ``err_repair_codes`` and
``err_repair_lost_row`` pass in Verilator, seed 1. ``err_repair_lost_row`` also passes on gw4
and gw46 in the simulator, seed 1 (``make test-top-sim-err_repair_lost_row.1``,
``make test-top46-sim-err_repair_lost_row.1``), and fails there on the design before the marks,
as it should. ``make test-ins`` passes all 26 cases in both simulators on seeds 1 and 2.

With the repair marks in the action row, ``err_repair_free_id`` and ``err_repair_abort`` pass
on gw4 in Verilator, seed 1, and ``err_repair_big_batch`` passes on gw4 in the simulator, seeds
1 and 2. On the design before the marks all three failed on gw4 and gw46 in Verilator on seeds
1 to 3: the large batch's retire outlasted the test's wait, then 25,600 cycles, TUPLE_SET answered ``OK`` after the repaired delete of a free id, and POLICY_DELETE after the
ABORT answered ``NO_POLICY``. A batch of more than 64 ids overflows the journal, and its retire
walks every id. From the COMMIT completion of the 70 adds to the end of the retire took 100,329 cycles
(gw4, simulator, seed 1), so ``err_repair_big_batch`` waits up to 64 cycles per policy id for
that retire, where the other commands of the error tests wait ``ErrCommandTimeout``.

``err_merge_meet``, ``err_merge_full`` and ``err_merge_clear`` pass on gw4 in Verilator, seeds
1 to 3 (``make test-top-vl-TEST.SEED``), and seed 1 of each in the simulator. On gw46 they pass
in the simulator, seeds 1 to 3 (``make test-top46-sim-TEST.SEED``). On gw4 the seeds give
nearly the same timing, because the trials set every offset themselves. On gw46 the
simulator's figures were 10 and 3 for ``err_merge_meet``, 5 and 2 with 303 drops for
``err_merge_full``, and 40 or 26 cycles with both ready, 18 or 10 limit events given way and 6
or 4 clears beside a waiting event for ``err_merge_clear``, with the same one-cycle wait and
6-cycle raise.

.. list-table:: Event merge figures, gw4, Verilator, seeds 1 to 3
   :header-rows: 1

   * - Test
     - Cycles with both events ready
     - Limit events that gave way
     - Longest wait of an error log event
     - Longest time to raise a limit event again
   * - ``err_merge_meet``
     - 17
     - 7
     - 1 cycle
     - 6 cycles
   * - ``err_merge_full``
     - 5
     - 2
     - 1 cycle
     - 6 cycles
   * - ``err_merge_clear``
     - 44 and 45
     - 21 and 22
     - 1 cycle
     - 6 cycles

In ``err_merge_full`` 303 events were offered into the full queue (300 limit events and the
three error log events) and ``EVENT_DROPS`` read 303. In ``err_merge_clear`` five clears
landed while the error log event waited, and in one trial a second report of the slot reached
the emptied log and made a second entry with its own event. None of these tests runs a commit
stream that never pauses, so the 37-cycle bound of a limit event that gives way is not
reached here. Each test failed, as it should, on a deliberate test bug in a copy run in the
simulator: ``err_merge_clear`` when the clear also drops owed events, ``err_merge_meet`` when
the merge never gives the error log its turn, and ``err_merge_meet`` again when the row of a
limit event that gave way is not queued again.

``err_repair_cleared_delete`` and ``err_repair_cleared_modify`` fail on gw4 and gw46 in the
simulator, seed 1 (``make test-top-sim-TEST.1``, ``make test-top46-sim-TEST.1``), at the step
the repair of a policy without entries gets wrong, on the design before the presence store.
With the presence store both pass on gw4 and gw46 in Verilator (``make ci``) and have left
``dv/known_failures.txt``. On the earlier design, in the delete test every step up to the COMMIT of the repaired
POLICY_DELETE passes, and TUPLE_SET then answers ``TABLES_NOT_EMPTY`` with no policy present.
POLICY_ADD of the id still returns ARG2 + 1 and matches, and the last TUPLE_SET is refused as
well. In the modify test the repaired POLICY_MODIFY, its COMMIT, the lookups that find no
match, both copies and the refused TUPLE_SET with the policy present all pass, and TUPLE_SET
answers ``TABLES_NOT_EMPTY`` after the plain delete and its COMMIT. The part on the free id 46
then fails too, at each TUPLE_SET that expects ``OK``, because the count stays one too high.

``err_merge_raise`` and ``err_merge_owed`` pass on gw4 and gw46 in the simulator, seed 1
(``make test-top-sim-TEST.1``, ``make test-top46-sim-TEST.1``). In ``err_merge_raise`` the
commit stream never paused, and no limit event gave way in the trials whose lookup came
before the last commits' answers. Eight limit events gave way, all of them ``SA_SOFT_LIMIT``,
with 1 to 7 other operations waiting, and were raised again after 33, 48, 65, 93, 95, 109 and
125 cycles (gw46), at most 1 cycle more than 32 per waiting operation and well inside
37 + 32n. One gave way while eight operations waited, and the second commit on its SA raised
it 847 cycles later. ``SA_HARD_LIMIT`` came at most 125 cycles after ``SA_SOFT_LIMIT`` among
the first eight operations, and the error log event waited at most one cycle. No limit event
gave way with no other operation waiting, so the 37-cycle bound itself, without the allowance
for waiting operations, is not reached. In ``err_merge_owed`` the second address was counted
in ``ECC_LOG_FULL`` in 3 of 36 trials on gw4 and 6 on gw46, and
logged at once in the rest. The first address's event was queued once for each entry made for
it in every trial. On the final RTL in Verilator, seed 1, 3 trials of 36 were counted on each
build, and in trial 5 of gw46 the bank scrubber logged the second word 7 cycles after the
clear, before its second read (``make test-top46-vl-err_merge_owed.1``).

The stash errors are now forced and released. ``err_single_bank``, ``err_single_other``,
``err_double_stash``, ``err_load`` (seeds 1 and 2), ``err_hot_slot`` and ``err_counter_hot``,
the tests that inject them, pass on gw4 in the simulator. The simulator no longer reports a
second writer of the stash flops, but still reports 30 on the RAM arrays and on the checker's
copy of the SA rows, as before.

None of the tests above has run in Verilator since these changes, on either build, because
both Verilator builds of the testbench were stopped before they finished. Until they run
there, Verilator's handling of the force and release of the stash flops is untried in the
top-level testbench.

In ``err_report_burst`` on gw4, seed 1, ``ECC_REPORT_DROPS`` read 38 after the overload,
and the first report of a word gave its log entry a repeat count of 0. The clearing
COUNTER_READ of an uncorrectable counter row answered ``ECC_ERROR`` and repaired the row.

``err_seq_end`` passes on gw4 and gw46, seed 1, in Verilator (``make test-top-vl-err_seq_end.1``,
24,721 cycles, and ``make test-top46-vl-err_seq_end.1``, 21,665 cycles) and in the simulator
(24,737 and 21,679 cycles). The model checked all 20 outbound results of each run. The
report over those two Verilator runs alone counts ``sa_seq_exhausted`` of
``cover_completion_cg.event_type`` 4 times and ``high`` of ``cover_ob_result_cg.esn`` 8
times. The test failed, as it should, on four deliberate test bugs in a copy of
``sme_seq_compute``, run in the simulator on gw4: stopping an SA without extended sequence
numbers after 2^32-2, letting it issue 2^32, posting no ``SA_SEQ_EXHAUSTED``, and stopping
an SA with extended sequence numbers after 2^64-2.

The slowest scrub pass under full load is that of the SA state, 262,143 cycles (0.655 ms),
against the limit of 400,000 cycles (``make test-scrub-measure``). The SA check replica and
the SA limits take the same time, the SA hash 131,071 cycles and the action, counter and
descriptor tables 32,771 cycles each.

The property ``CommitOnce`` of ``sme_formal_seq_sva`` once kept every number committed
with ``OK`` in an associative array named in the property itself, and both simulators
copied the whole array into the property's sampled value at every time step. Under the
load of ``err_scrub_measure`` about one commit a cycle is added, so each cycle cost more
than the last and the run did not finish within the one-hour limit. The property now
reads a flag that the block filling the array registers, and ``AllocIncreases`` reads its
two arrays through scalars for the same reason. ``err_scrub_measure`` then ran 541,221
cycles in Verilator on gw4 in 142 seconds of CPU.

``err_first_report``, ``err_scrub_repair`` and ``err_move_lookups`` (seeds 1 and 2) pass on
gw4 in Verilator (``make test-top-vl-TEST.SEED``) and in the simulator
(``make test-top-sim-TEST.SEED``) on the same commit, so the force and release of the stash
flops does work in the Verilator build of the top-level testbench. In the simulator they also
passed on gw4 seed 3 and on gw46 seed 1 (``err_first_report`` on seed 2 there,
``err_move_lookups`` on seeds 1 and 2). On gw4 seed 1 the single errors of
``err_scrub_repair`` were all written back within 3,453 cycles of the first flip, and the
scrubber logged the bank double error after 3,174 cycles. In ``err_first_report`` the first
word's repeat count was 23 or 24 after the 24 lookups in every round, and the other words
were logged by the scrubber with counts of 0.

With the log check that waits for two reads to agree, the 22 tests that use it passed in
the simulator on seed 1 of gw4 and gw46 and on seeds 2 and 3 of gw4
(``make test-top-sim-TEST.SEED``, ``make test-top46-sim-TEST.1``), and on seed 1 of gw4 in
Verilator (``make test-top-vl-TEST.1``). In none of these runs did the log change between
the first two reads, so the repeated read was not exercised.
``err_limit_full_merge`` and ``err_master_window`` pass on gw4 in the simulator on seeds 1
to 3 (``make test-top-sim-TEST.SEED``), and on gw4 seed 1 in Verilator
(``make test-top-vl-TEST.1``), each in under 50,000 cycles. In
``err_limit_full_merge`` a soft-limit event gave way to an error log event 8 or 9 times in
the 40 trials in the simulator and 5 times in Verilator, 325 limit events and 77 to 81 error
log events were offered into the full queue, and ``EVENT_DROPS`` counted every one of them. On seed 1 the SA scrubber passed the
four trial SAs' rows while the test emptied the queue and raised their events there, before
the last commits. In ``err_master_window`` on seed 1, 23 of the 78 trials had the first
commit answer ``ERROR``, 21 the second only, and in 34 the bad row was replaced by a
commit's write and the SA went on.

Where the specification leaves the outcome open, the tests accept what is listed here:

* SA_ADD of a key whose buckets hold an uncorrectable slot must be refused, with any code.
  The block answers ``ECC_ERROR``.
* An allocation after one that answered ``SA_ERROR`` may answer ``SA_ERROR`` or
  ``SA_STOPPED``.
* An uncorrectable word met by a move may stay where it was or be poisoned where the entry
  went.
* A command, commit or allocation that reads an uncorrectable word may or may not report
  it to the error log at once. The scrubber must report it within one pass. In the
  ``err_table`` runs the bad counter, descriptor, state and limits rows were all logged
  before the first log read after the double error.
* An SA with an uncorrectable limits word may answer its commits and checks in any way,
  and the test prints them. The block answers the commit ``ERROR``, then checks
  ``STOPPED``, and SA_READ completes with OK.
* The random commands of the error tests never delete an id in the batch that added it,
  as in the classifier tests, because the generation that a later add of such an id gets
  is open. The block gives it the generation it had before.

Gate-level run
==============

``make gate-sim`` synthesizes the gw4q top and runs two testbenches on its netlist in the
simulator, with the kit's cell models and no timing, so that the netlist starts from X. The file list ``dv/gate/gate_gw4q.f`` puts ``dv/gate`` ahead of the test
folders, and its includes stand in for the parts of ``tb_top`` that reach into the RTL
hierarchy: the error area, the cover points, the event stream probe of
``evq_event_stream`` and the compute stage watcher of the ``sa_pair`` tests. ``reg_reset``
of ``tb_top`` runs on the netlist as it does on the RTL.

``tb_gate_reset`` is a small testbench of its own that drives every port of the top. It
raises valid on the four request channels from the first cycle, with known random payloads,
and holds reset for 8 cycles. Once reset is released, the AXI host model reads STATUS until
INIT_DONE is set, and a run that has not seen it after 40,000 cycles fails. Traffic then
runs for 10 phases of 400 cycles. In even phases every request channel offers a new request
as soon as the last one is taken, and in odd phases with a chance of 50 to 90 % per cycle.
Each result ready is high with a chance of 30 to 70 % per cycle, drawn again for each phase,
except that every result channel is stalled (ready low) for one phase in five, so its queue
fills and its requests are refused. Over the bus the host enables the ``EVQ_NONEMPTY``
interrupt, pushes ENGINE_SYNC and then NOPs, and pops every completion it finds, so
``irq_o`` rises and falls. The host adds random delays to the B and R ready. At the end no
new requests are offered and every result ready is held high until each request has its
result, within 2,000 cycles. Checks are made a nanosecond after each rising edge, from the
second edge of reset to the end of the drain.

.. list-table::
   :header-rows: 1

   * - Check
     - Specification section
   * - Every control output is 0 or 1 in every cycle: the valid and ready of every request
       and result channel, ``s_axi_awready_o``, ``s_axi_wready_o``, ``s_axi_bvalid_o``,
       ``s_axi_arready_o``, ``s_axi_rvalid_o`` and ``irq_o``.
     - Ports
   * - No request ready is high while ``rst_ni`` is low.
     - Reset and initialization
   * - No request ready is high in or before the cycle in which a STATUS read that shows
       INIT_DONE clear was taken.
     - Reset and initialization
   * - Every bus access is answered OKAY, and the host model sees no handshake time-out and
       no response without a request.
     - Registers, Ports
   * - No result comes ahead of its request, and after the drain every request has exactly
       one result.
     - Ports, Latency and throughput, SA lookups and commits
   * - Every request channel takes at least 100 requests and is refused for at least 32
       cycles in a row. The wheel and the commit schedule alone refuse only a few cycles in
       a row, so the second needs a full queue.
     - Latency and throughput, SA lookups and commits

The testbench reads no cycle count of the credits or queues, so it does not depend on their
timing. ``make gate-sim-rtl`` runs it on the gw4q RTL in a few seconds. Every run prints the
requests and results of each channel, its refused cycles and longest refusal, the cycle of
the last STATUS read that showed the sweep running and of the first request ready, and the
commands, pops and rises of ``irq_o``.

Status
------

Both testbenches pass on the netlist (``make gate-sim``), and ``tb_gate_reset`` passes on the
RTL (``make gate-sim-rtl``). On the netlist it ran 8,146 cycles from the second edge of
reset, 4,034 of them after the STATUS read that showed INIT_DONE. The last read that showed
the sweep running was taken in cycle 4,103 and the first request ready rose in cycle 4,106.
The RTL run printed the same figures in every line.

.. list-table:: ``tb_gate_reset`` on the gw4q netlist, seed 1 (``make gate-sim``)
   :header-rows: 1

   * - Channel
     - Requests taken
     - Results given
     - Cycles refused
     - Longest refusal (cycles)
   * - Outbound selectors
     - 1,268
     - 1,268
     - 2,314
     - 343
   * - Inbound selectors
     - 1,334
     - 1,334
     - 2,409
     - 402
   * - SA lookups
     - 1,695
     - 1,695
     - 1,793
     - 402
   * - Commits
     - 1,762
     - 1,762
     - 1,776
     - 401

Over the bus the host pushed 124 commands and popped 123 completions, and ``irq_o`` rose 84
times. The netlist came from synthesis at +232.1 ps worst slack, TNS 0, 599,542 um2 with 629
RAM macros and 993,929 cells. Synthesis took 6 minutes on 3 threads and the two simulator
runs 3 to 4 minutes, on a machine shared with other jobs.

To see that the checks can fail, copies of the testbench were run on the RTL with an
output forced for one cycle: an SA request ready forced to X after INIT_DONE, a commit
request ready forced high in cycle 2,000 of the sweep, and an outbound request ready
forced high in reset. Each run failed with its own message. These runs were not repeated on
the netlist.

Limits
------

The check has limits. It runs one seed and applies reset once, so this testbench does not
reset the netlist during the sweep or during traffic. No command adds a policy or an SA, so
every request is answered from empty tables and the paths behind a hit are not driven.
Result payloads and the other data outputs are not checked, for X or otherwise.

Coverage
========

Every Verilator build of a testbench, unit or top level, counts line and branch coverage
of the RTL and the testbench's cover points, and every Verilator run of ``make test``
writes its own file to ``build/coverage/runs``. ``make coverage`` runs ``make test`` and
then ``dv/coverage/report``, which merges the files with ``verilator_coverage``, keeps the
line and branch points of ``rtl/``, and takes the two figures from ``verilator_coverage``
as the share of source lines whose points were all hit. It fails below 90 % of either,
when a cover point of ``dv/tb/tb_cover.svh`` was never hit, and when a run file, a summary
line or a point cannot be read. Coverage adds no simulation runs of its own.
``make coverage-report`` judges the files already in place without running the tests. The
report merges every file in ``build/coverage/runs``, also those left by earlier calls and
by single runs, so its figures stand for one call of ``make test`` only in a clean build
folder, as in CI.
The annotated sources land in ``build/coverage/annotated/line`` and ``.../branch``, where
a missed line is marked ``%000000``.

A module's points are merged over its instances, its testbenches and both builds. A line
counts as covered when any instance in any run executed it, as in the usual module view
of code coverage. Unit runs and top-level runs of gw4 and gw46 all add to the same points.

Exclusions
----------

Every exclusion stands in ``dv/coverage/exclusions.txt`` as a file and a line range, and a
column where one point of a line is meant, with its reason in the comment line above it. The report fails on an entry without a reason and
on one that matches no point, so an entry cannot outlive the line it was written for.

Cover points
------------

The cover points sit in ``dv/tb/tb_cover.svh``, included by ``tb_top``. They are sampled
from the ports, from a shadow of the staging words and of the register reads that the
testbench keeps from the AXI handshakes, and, for ``CoverFlipUnderLoad``,
``CoverRollbackUnderLoad`` and ``CoverWalkUncorrectable``, from signals inside the top. Verilator neither evaluates ``binsof`` nor returns a
covergroup's coverage, so the groups use plain bins and plain crosses, and the report
reads every bin's hit count from the merged file. Each bin of the groups counts as one
cover point.

.. list-table::
   :header-rows: 1

   * - Group or property
     - Bins or condition
   * - ``cover_ob_result_cg``
     - Every outbound reason (``MATCH``, ``NO_MATCH``, ``ECC``, ``SA_STOPPED``,
       ``SA_STALE``, ``SA_ERROR``), every action of a ``MATCH``, and a protect number below and above
       2^32. The actions are crossed with a result taken at once and one that waited on
       ready.
   * - ``cover_ib_result_cg``
     - Every inbound reason (``MATCH``, ``NO_MATCH``, ``ECC``, ``IB_MISMATCH``,
       ``IB_CLEAR``), and every action of a ``MATCH``, crossed as above.
   * - ``cover_sa_result_cg``
     - Every verdict, ``PASS`` and ``REPLAY`` of a number whose high half is not zero and
       whose low half is below 256 (the low half wrapped inside the window), and held and
       taken results.
   * - ``cover_commit_cg``
     - Every commit status, held and taken responses.
   * - ``cover_completion_cg``
     - Every completion code but ``BAD_ID`` and ``NOT_BUILT``, every defined opcode and an
       undefined one, OK and refused for each command that can be refused, and every
       event type. ``BAD_ID`` cannot be reached (see the control path's limits), and every
       build holds every unit, so no command answers ``NOT_BUILT``.
   * - ``cover_policy_add_cg``
     - A POLICY_ADD push with a source and with a destination port range of 0-65535,
       1-65534 and a single port, and with the address range 0.0.0.1 to 255.255.255.254
       as source and as destination.
   * - ``cover_reset_cg``
     - A reset while lookups, SA checks and commits are in flight.
   * - ``CoverObResultsFull``, ``CoverIbResultsFull``, ``CoverSaResultsFull``
     - 32 lookups or checks of one channel outstanding.
   * - ``CoverCommitRefused``
     - A commit held off by ``commit_req_ready_o`` while commits are in flight.
   * - ``CoverCommandOverflow``, ``CoverEventQueueFull``, ``CoverEventDropped``,
       ``CoverEventDrops``, ``CoverIrqRaised``
     - A push answered with SLVERR, EVQ_LEVEL read as 64, EVENT_DROPPED read as set,
       EVENT_DROPS read above 0, and ``irq_o`` rising.
   * - ``CoverAxiFirstCycle``, ``CoverLookupFirstCycle``, ``CoverCheckFirstCycle``,
       ``CoverCommitFirstCycle``
     - A request valid on the AXI port, a selector channel, the SA channel and the commit
       channel in the first cycle after a reset.
   * - ``CoverFlipUnderLoad``
     - The epoch flips while both selector channels are valid and have lookups in flight.
   * - ``CoverRollbackUnderLoad``
     - The inserter rolls a policy back while both selector channels are valid.
   * - ``CoverWalkUncorrectable``
     - An entry walk of the inserter ends on an uncorrectable word.
   * - ``CoverCommitStoppedInFlight``
     - A commit answered ``STOPPED`` with more commits in flight behind it.

The bins ``sa_seq_exhausted`` of ``cover_completion_cg.event_type`` and ``high`` of
``cover_ob_result_cg.esn`` are reached only by ``err_seq_end``, through its write of the
last issued number from the testbench.

Status
------

``make coverage`` has not yet run to the end. When the figures below were taken, the
concurrent property ``MatchOwnEpoch`` of ``dv/formal/sme_formal_sva.sv`` failed within
about 20,000 cycles in every Verilator run of a classifier, error or SA test, because
Verilator sampled ``$past`` of its combinational operands after the clock edge, and such a
run stopped before it wrote its coverage file. The property now registers its expected
fields, and the figures have not been taken again since. A run that ends with ``$fatal``,
as a known failure does, writes no coverage file, so a listed test adds nothing to the
figures.

To measure the testbench and the report before that was fixed, the short top-level runs of
``TOP_RUNS`` and ``TOP46_RUNS`` (all but the fill tests, ``cls_renumber`` and
``err_scrub_measure``) were made once more from the same builds with
``+verilator+error+limit+100000000``, so a failing property is printed but does not stop
the run. Their logs and coverage files were kept apart from those of ``make test``
(``LOG_DIR`` and ``COVERAGE_DIR`` set on the command line), and their verdicts count for
nothing. The figures below merge the 124 of those runs that had ended when the measurement
was taken with the unit runs that had finished (``common``, ``csr``, ``ecc`` and ``hash``).
They come from ``make coverage-report`` over those files and are not the figures of
``make coverage``.

Measured figures
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Unit (``rtl/``)
     - Lines
     - Branches
   * - ``act``
     - 95.0 % (133 of 140)
     - 99.1 % (226 of 228)
   * - ``common``
     - 100.0 % (60 of 60)
     - 100.0 % (107 of 107)
   * - ``csr``
     - 100.0 % (156 of 156)
     - 99.4 % (153 of 154)
   * - ``ecc``
     - 100.0 % (78 of 78)
     - 97.6 % (41 of 42)
   * - ``hash``
     - 100.0 % (62 of 62)
     - 100.0 % (17 of 17)
   * - ``ins``
     - 96.3 % (596 of 619)
     - 96.1 % (492 of 512)
   * - ``life``
     - 95.9 % (47 of 49)
     - 92.3 % (48 of 52)
   * - ``pri``
     - 100.0 % (22 of 22)
     - 93.5 % (29 of 31)
   * - ``r2p``
     - 97.5 % (79 of 81)
     - 100.0 % (74 of 74)
   * - ``sad``
     - 86.5 % (256 of 296)
     - 83.2 % (258 of 310)
   * - ``seq``
     - 85.9 % (317 of 369)
     - 96.8 % (215 of 222)
   * - ``tss``
     - 98.3 % (171 of 174)
     - 100.0 % (157 of 157)
   * - all
     - 93.87 % (1,977 of 2,106)
     - 95.33 % (1,817 of 1,906)

The 124 runs hold every control test, the classifier tests but the four that fail
(``cls_cross_product`` and ``cls_random_wildcard``, which are known failures,
``cls_throughput``, which had fewer than two commits in its window on both builds, and the
long runs left out above), the three IPv6 tests, and the error tests up to ``err_slot_clear``
on both builds and from ``err_load`` to ``err_sa_state`` on gw4. No SA test had run.

117 of the 146 cover points were hit. Of the 29 missed, 20 belong to the SA side (the SA
and commit channels, the outbound SA reasons and numbers above 2^32, the SA events and
``SA_MODIFY`` answered OK), which only the SA tests drive. 6 are the crosses of an action
with a result that waited on ready. As first written, those crosses paired ready low with
a handshake and could never be hit, so they now take whether the result waited before it
was taken. That version has been linted but not yet run. The other 3 are the inbound result
queue at 32 and ``EVENT_DROPPED`` and ``EVENT_DROPS`` read as set.

The largest misses are in ``sad`` (the SA hash maintenance, 31 lines of
``sme_sad_mnt``) and ``seq`` (the SA commands of ``sme_seq_cmd`` and ``sme_seq_compute``),
which the SA tests exercise. ``act``, ``ins``, ``life``, ``pri``, ``r2p``, ``sad``,
``seq`` and ``tss`` are counted here from the top-level runs alone, because their unit runs
had not been made.

Formal proofs
=============

The proofs take the properties that simulation checks least well (queue order and
conservation, event admission, epoch atomicity and sequence numbers) and prove them with
SymbiYosys on the units that own them, at small sizes where a size is a parameter. Each
proof has a harness in ``dv/formal`` that drives the unit's inputs freely, under the
assumptions listed below, and checks the properties with immediate assertions, because the
proof flow reads no implication or sequence. Units that
import the build configuration are read with ``rtl/cfg/gw4f``, a gw4 configuration of 4 bank
rows, 8 policies, 4 SAs and 4 SA hash rows. The sizes that the package fixes (128
candidates, the 256-bit window, 64-bit numbers, the pipeline depths) stay as they are.

The same properties are written as concurrent SVA in ``dv/formal/sme_formal_sva.sv``. It
binds them into every ``sme_fifo`` and ``sme_fifo_ram``, into ``sme_tss_match``,
``sme_seq_update``, ``sme_act``, ``sme_csr_cmdq``, ``sme_csr_evq`` and every
``sme_ecc_report_merge``, and into ``sme_top`` for the epoch, result order and latency
checks and for the assumptions at the cuts. ``dv/tb/tb.f`` names the file, so every
top-level run of both builds carries it. Before that, it was run on gw4 with a copy of
``dv/tests/top/top.f`` that named it, in these runs, all of which passed with no assertion
failing: ``cls_latency``, ``cls_random``, ``cls_churn``,
``cls_reset_traffic``, ``cls_empty_commit``, ``sa_random``, ``sa_rekey``,
``sa_modify_limits``, ``sa_esn_wrap``, ``sa_reorder``, ``sa_commands``, ``sa_pipe_ob``,
``sa_events``, ``evq_order``, ``cmdq_overflow``, ``random``, ``err_sa_state``,
``err_single_bank``, ``err_double_stash``, ``err_table_master``, ``err_table_replica`` and
``err_move``, each on seed 1. A copy of the file with the compare of five of its properties
turned round (``FifoHeld``, ``MatchOwnEpoch``, ``AnsweredFromOwnEpoch``, ``ObInOrder`` and
``OperandAsWritten``) failed each of them in ``sa_random``. The properties of ``seqfwd`` are
there as ``OperandAsWritten``, ``AllocNext``, ``AllocNoWrap32``, ``AllocIncreases`` and
``CommitOnce``. The ``seqwin`` and ``secded`` proofs have no concurrent form, because they are
steps of the ``seqfwd`` proof, not properties of the block.

The result rules of the ``act_result`` proof are ``ActResultFromOwnCopy``, bound into
``sme_act``. It was added later, and was first run in the simulator in the ``sme_act`` unit
testbench (seed 1, with a copy of ``dv/unit/act/act.f`` that named the SVA file, all 17 tests
passing) and then through ``tb.f`` in these top-level runs of seed 1, all passing with no
assertion failing: ``cls_latency``, ``cls_random``, ``cls_churn``, ``cls_reset_traffic``,
``cls_empty_commit``, ``sa_random``, ``sa_rekey``, ``sa_modify_limits``, ``sa_esn_wrap``,
``sa_reorder``, ``sa_commands``, ``sa_pipe_ob``, ``sa_events``, ``evq_order``,
``cmdq_overflow``, ``random``, ``err_sa_state``, ``err_single_bank``, ``err_double_stash``,
``err_table_master``, ``err_table_replica``, ``err_move``, ``err_repair_modify``,
``err_repair_delete``, ``err_repair_clear`` and ``err_repair_codes`` on gw4, and
``cls_latency``, ``cls_random``, ``sa_random`` and ``err_repair_modify`` on gw46. It failed
in the unit testbench with the ``act_other_generation`` fault in a copy of the RTL, and in
``sa_random`` with ``act_merge_early``. The order and latency properties of ``act_order``
are ``ObLatency``, ``IbLatency``, ``ObInOrder`` and ``IbInOrder`` in the SVA file and
``ResultLatency``, ``ObNoPushWhenFull`` and ``IbNoPushWhenFull`` in ``sme_act``.

The modules for the command
queue, the completion and event queue and the report merge came later. With them bound,
``evq_order``, ``cmdq_overflow``, ``err_queue_ecc`` and ``err_report_burst`` passed on gw4 in
Verilator on seed 1 with no assertion failing. A copy of the file with the compare of
``CmdqOwnCommand``, ``EvqOwnEntry``, ``EvqDropRule``, ``MergeOwnFields`` and
``MergeQueuedOrDropped`` turned round, built outside the Makefile and run with
``+verilator+error+limit+1000000`` so that one failing property does not hide the others,
failed each of them in ``err_report_burst``, and all but ``EvqDropRule`` and
``MergeOwnFields`` in ``evq_order`` and ``cmdq_overflow`` as well. ``err_queue_ecc`` clears
the ``data_checked`` flags of the new modules where it corrupts an entry, as it does for the
FIFO's.

When completions took priority over events in ``sme_csr_evq``, ``EvqDropRule`` gained the
case of a full stage, ``EvqCplTakenWithRoom`` replaced ``EvqCplWaitsForRoom``, and
``EvqOwnEntry`` came to follow every entry in one queue in the order taken, so it also checks
the order of events against completions. With that file, ``evq_event_stream``,
``evq_order``, ``cmdq_overflow``, ``evq_full``, ``evq_pop_empty``, ``irq``,
``err_queue_ecc``, ``err_report_burst``, ``err_event_merge``, ``sa_event_dropped``,
``sa_events``, ``sa_event_queueing``, ``reset_traffic`` and ``random`` (seeds 1 to 5, the
others seed 1) passed on gw4 in Verilator and on gw4 and gw46 in the simulator, with no
assertion failing, and so did every run of ``make test-ctrl-sim`` and ``make test-sa-sim``
on gw4. The copy with compares turned round was not run again for the changed properties.

Running
-------

``make formal`` runs every proof through ``dv/formal/prove``, two at a time, each with a
wall-clock limit of 600 s, and prints one ``PASS`` or ``FAIL`` line per proof and a closing
``N passed, N failed`` line. A proof passes only when SymbiYosys answers ``PASS``. A
counterexample, an unknown answer, a tool error or a time-out fails. ``make formal`` is
part of ``make ci``. A single proof is ``dv/formal/prove NAME``, and its files land in
``build/formal/proofs/NAME``. In the last run all 25 proofs passed, with the update pipeline in
row groups, on 4 cores shared with unit tests. The longest proofs were ``match`` (70 s),
``seqfwd`` (62 s), ``seqfwd_bmc`` (58 s), ``act_result`` (55 s) and ``report_merge`` (36 s).
Of ``make formal-faults``, only the three ``seqfwd`` faults were run on that code, and each
proof failed on its fault. The other 33 faults were last run on the code before it, each
proof failing on its fault, the slowest ``act_other_generation`` (149 s).

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 12 22 46 20

   * - Proof
     - RTL
     - Properties
     - Engine
   * - ``fifo_flop3``, ``fifo_flop4``
     - ``sme_fifo``, 4 bits wide, Depth 3 and 4
     - An entry picked at random from the pushes leaves at the head with its own data, after
       exactly the entries pushed before it. ``count_o`` equals pushes less pops and never
       passes Depth. The head is valid only while an entry is held, and a held entry waits
       at most one cycle for it.
     - abc pdr, unbounded
   * - ``fifo_ram3``, ``fifo_ram4``
     - ``sme_fifo_ram`` with ``sme_ram_1r1w``, Depth 3 and 4
     - As for ``sme_fifo``.
     - abc pdr, unbounded
   * - ``epoch``
     - ``sme_pri`` (the candidates tied off)
     - While a lookup is in flight, up to its action read ``ActionReadStage`` cycles after
       acceptance, ``drained_o`` stays low whenever ``epoch_o`` differs from the lookup's
       epoch. Every lookup reaches the tree output exactly ``BestStage`` cycles after its
       acceptance, carrying the epoch it was accepted in, and nothing else does. ``epoch_o``
       toggles on ``flip_i`` and on nothing else.
     - k-induction, smtbmc with yices, depth 16, unbounded
   * - ``match``
     - ``sme_tss_match``, two copies
     - On every lookup, the candidates that enter the output register are the same when
       the other epoch's valid bit and priority hold any values in all 128 words.
     - smtbmc with yices, depth 1, complete because the compare is combinational
   * - ``group``
     - ``sme_pri_group``
     - The winner of four candidates is one of them, is a hit whenever one of them hits, and
       no hit ranks before it by (prio, policy_id), at full width.
     - smtbmc with yices, depth 1, complete because the group is combinational
   * - ``tree``
     - ``sme_pri`` and ``sme_pri_group``
     - With lookups back to back, each answer is the hit of lowest (prio, policy_id) among
       the 128 candidates of its own lookup, or no hit when none hits. The keys of the
       candidates vary only in their two low bits of prio and of policy_id.
     - smtbmc with yices, bounded, depth 7
   * - ``seq``
     - ``sme_seq_compute``, three copies in a chain
     - Three ops on one SA row, each starting from the row the one before left. An
       allocation answers OK only on a live outbound row of its generation, takes the row's
       number plus one, never wraps at 64 bits, never passes 2^32-1 without ESN, and leaves
       that number in the row. No op but SA_ADD and SA_DELETE moves an outbound row's number
       back, so commits, scrub and event slots and SA_OP_LIMITS keep it. Two allocations
       with no add or delete between them get increasing numbers. After an add only its
       generation allocates, and after a delete nothing does. An inbound number committed OK
       is not committed OK again by either of the next two ops, unless an add or delete came
       between.
     - smtbmc with bitwuzla, depth 1, complete because the stage holds no state
   * - ``seqfwd``
     - ``sme_seq_update`` with its master RAM, forwarding and event row FIFO, the SECDED
       codecs read as error free (see below)
     - Ops of every kind come from free inputs through the real slot schedule, scrub and
       event slots included. The compute stage starts every op from the row that a
       reference gives, four rows kept in the harness and updated in op order with the row
       each op writes back (``OperandAsWritten``), and no op meets an uncorrectable row. An
       allocation answered OK takes the reference row's number plus one, never wraps at
       2^64 and never passes 2^32-1 without ESN. For one SA row and one number, both picked
       freely, once an allocation is answered OK with that number no later allocation is,
       at any distance, until SA_ADD or SA_DELETE of that row. The same holds for commits,
       which come in any order, at any spacing and with any forwarding.
     - k-induction, smtbmc with bitwuzla, depth 2, unbounded
   * - ``seqfwd_bmc``
     - as ``seqfwd``
     - The same assertions from reset, for the planted faults.
     - smtbmc with bitwuzla, bounded, depth 15
   * - ``seqfwd_cover``
     - as ``seqfwd``
     - Within 15 cycles of reset, an allocation on the watched row is answered OK after the
       watched number was, and the watched number is committed again after its commit was
       answered OK, so neither uniqueness check holds for want of a second op.
     - smtbmc with bitwuzla, cover, depth 15
   * - ``seqwin``
     - ``sme_seq_compute``
     - Say a row holds a number when the number is at or below its top T and either T is
       256 or more above it or its window bit is set. A commit answered OK leaves a row
       that holds its number, a commit of a number that the row holds is not answered OK,
       and every op but SA_ADD and SA_DELETE leaves a held number held.
     - smtbmc with bitwuzla, depth 1, complete because the stage holds no state
   * - ``secded_state``, ``secded_window``
     - ``sme_secded_enc`` and ``sme_secded_dec`` at 230 and 128 data bits
     - Every code word decodes to its data with neither error flag, and the code of the
       XOR of two words is the XOR of their codes.
     - smtbmc with bitwuzla (230) and yices (128), depth 1, complete because the codecs
       hold no state
   * - ``act_order``
     - ``sme_act`` with its RAM wrappers, result queues, ``sme_act_maint`` and
       ``sme_act_counter``, 8 policies
     - Each channel pushes into its result queue exactly the lookups of that channel that
       left the tree ``LookupLatency - 1 - BestStage`` cycles (11) before, and nothing else,
       so every push belongs to one tree output and results enter each queue in tree order,
       none lost or repeated. No push meets a full queue. A lookup picked at random that is
       pushed into an empty queue is valid at the port with its own tag in the next cycle.
       ``count_o`` of each queue equals pushes less pops.
     - k-induction, smtbmc with yices, depth 24, unbounded
   * - ``act_result``
     - as for ``act_order``, with the descriptor RAM's read word and its decoder flags cut to
       free values
     - A lookup picked at random reads its own policy's action row at ``ActionReadStage``,
       and pushes the result that the result rules give for its own context, its best hit
       and that word, taking the action, SA handle and generation from the copy of the
       lookup's epoch. An outbound protect result asks for its sequence number at
       ``AllocStage`` with that copy's SA handle and the lookup's length, takes the answer to
       its own request, and no other result asks.
     - k-induction, smtbmc with bitwuzla, depth 30, unbounded
   * - ``cmdq``
     - ``sme_csr_cmdq`` with ``sme_fifo_ram`` and ``sme_ram_1r1w``, 64 entries
     - A command picked at random leaves at the head as the code word that the encoder wrote
       for it, after exactly the commands pushed before it. ``count_o`` equals pushes less
       pops, ``push_ready_o`` is high exactly while fewer than 64 commands are held, the head
       is valid only while a command is held, and a held command waits at most one cycle for
       it.
     - k-induction, smtbmc with yices, depth 6, unbounded
   * - ``codec_cmdq``
     - ``sme_secded_enc`` and ``sme_secded_dec``, 396 data bits, one segment of a command
     - A word from the encoder decodes to its own data, with neither flag raised.
     - smtbmc with yices, depth 1, complete because the codecs are combinational
   * - ``codec_cmdq_flip``
     - as ``codec_cmdq``
     - The code word of an all-zero segment with any one of its 406 bits flipped decodes to
       zero, with the correctable flag raised and the uncorrectable one low. With
       ``codec_cmdq`` this gives the same for every segment, as explained below.
     - smtbmc with yices, depth 1, complete
   * - ``evq``
     - ``sme_csr_evq`` with ``sme_fifo_ram`` and ``sme_ram_1r1w``, 64 entries
     - An offered event is either taken or reported dropped, never both. It is taken exactly
       when the entries held, counting the completion taken in the same cycle, are fewer
       than 63 and the stage does not hold two entries while a completion is taken in the
       same cycle. The queue's ready equals that rule whether or not an event is offered,
       from the second cycle after reset, in which the harness first lets an event be
       offered. A completion is taken only with room, and whenever it is offered with
       room. An entry picked at random from the completions and events taken enters the FIFO
       as itself and leaves at the head as its own code word, after exactly the entries
       ahead of it. Entries wait in the stage in the order taken, a completion ahead of an
       event of the same cycle, the stage moves one entry a cycle into the FIFO whenever it
       holds one, and a completion that finds the stage empty goes straight into the FIFO.
       Entries therefore leave in the order taken. ``count_o`` is never more than the
       entries held and never fewer than those held less two staged entries.
     - k-induction, smtbmc with yices, depth 6, unbounded
   * - ``evq_wait``
     - as ``evq``
     - The same harness with a counter of the cycles in which a completion has been offered
       with room and not taken, which must stay below 1. A completion offered while the
       queue holds fewer than 64 entries is therefore taken in that same cycle, whatever
       events arrive.
     - k-induction, smtbmc with yices, depth 6, unbounded
   * - ``codec_evq``
     - ``sme_secded_enc`` and ``sme_secded_dec``, 185 data bits, one queue entry
     - As ``codec_cmdq``.
     - smtbmc with yices, depth 1, complete
   * - ``report_merge``
     - ``sme_ecc_report_merge`` with its ``sme_fifo`` queues and ``sme_rr_arb``, 3 sources of
       4 reports, the product's sizes
     - Every report offered is either queued or counted in ``drop_count_o``, never both and
       never neither. A source that has made at most 4 reports since its queue was last empty
       drops none of them, which covers the burst rule of the specification. A report picked
       at random reaches the log port one cycle after its grant with its own table and
       address, and the port shows one report for every grant and none otherwise. A source
       with a waiting report is granted within 3 cycles.
     - abc pdr, unbounded
   * - ``evt_merge``
     - ``sme_ecc_evt_merge`` alone, with the error log's hold of its offer assumed
     - The limit source's ready is the queue's room while it is not the log's turn, and the
       log has a turn only while it offers. The event passed to the queue is the log's when
       the log's event goes (on its turn or with no limit event) and the limit event's
       otherwise. A limit event gives way only in a cycle in which the log's event goes, and
       the log's event waits at most one cycle.
     - k-induction, smtbmc with yices, depth 4, unbounded
   * - ``match``, ``group``, ``tree``, ``epoch`` and ``act_result`` together
     - as above
     - Epoch atomicity: a lookup is answered from the first match of exactly one epoch's
       entries, the one it was accepted in, with the action, SA handle and generation of that
       epoch's copy of the policy's action row.
     -
   * - ``epoch``, ``act_order`` and the FIFO proofs together
     - as above
     - A lookup accepted in cycle c leaves the tree at c+12, is pushed into its own
       channel's queue at c+23 and is valid at the port at c+24 when that queue was empty.
       Results leave each channel in request order, none lost or repeated.
     -

The tree proof is bounded. Its four register stages have no feedback, and each is loaded
only when its valid bit is set, so every state is made by the last four cycles of inputs and
the pattern of loads. The first answer can come in cycle 5 and a clocked check reports one
cycle after the edge it samples, so depth 7 reaches every state and every pattern of
back-to-back lookups. A tree of 128 candidates at full key width did not finish within five
minutes, so the tree proof ties the high bits of each key to zero. Two bits of prio and two of
policy_id still let a candidate that the wiring drops, repeats or sends to the wrong group be
the one minimum, so every wiring fault gives a counterexample, and the compares at full width
are the ``group`` proof's.

The seqfwd proof follows the design rather than a model of it. The harness runs the
initialization sweep of ``sme_seq`` and then lets every input of ``sme_seq_update`` change
freely in every cycle, under the assumptions listed below, so an SA row can be added,
deleted, allocated from, committed to, scrubbed and read in any mix. Its reference keeps the
four rows as the write stage leaves them. We prove the properties by 2-induction, and for
that the harness also asserts how the pipeline relates to the reference. Every master word
is the code of its reference row, a read in flight holds that code unless a younger write
will be forwarded over it, and every row in the write stage or behind it is the reference
row unless a younger write covers it. An answer in the write stage is what its row took,
the commit helpers in the compute stage are ``commit_aux`` of the op's number, and at most
one SA command is in flight, the one held in ``command_q``. The induction needs no bound on
the distance between two ops on one SA, which is why the uniqueness holds at any distance.

Two parts of the design are read through proved stand-ins. In the first forms of the
harness, with the SECDED codecs and the window arithmetic both in the loop, the step had not
finished after 5 minutes at depth 2 or after 8 minutes at depth 8, and the round trip
through one codec alone keeps the solver busy for about a minute (``secded_state``). So
``dv/formal/sme_formal_codec.sv`` stands in for both codecs, storing the data word as it is
with zero check bits. This is exact while no error is injected, because ``secded_state``
and ``secded_window`` prove that every code word decodes to its data without an error flag,
and that the code is linear, which the write stage relies on when it adds the code of the
reported bit to the row's code. No proof here injects an error or writes the poison word,
and ``seqfwd`` asserts that no op meets an uncorrectable row and that no write carries
poison. In the same way, ``seqfwd`` assumes the three window rules that ``seqwin`` proves on
``sme_seq_compute`` alone, whenever the commit helpers of the op are those of its number.

The two codec widths run on different solvers. Bitwuzla had not finished the 128-bit round
trip after 10 minutes, where yices takes under 30 s, and yices was stopped on the 230-bit
one after 90 s, where bitwuzla takes about a minute.

A depth-2 induction has a base case of two cycles, in which the design is still in reset
and the sweep, so a planted fault shows up only as a failed induction step, which the
solver answers as undecided. ``seqfwd_bmc`` therefore checks the same harness for 15 cycles
from reset, one more than before the master moved into row groups, because an op now passes
six stages from its tile read to its write (read, tile output, group register, ECC, compute
and write). That reaches an SA_ADD in the first command slot and ops on its row a few cycles
apart, and the faults of the pipeline fail there at cycles 13 and 14. The bound serves the
faults only, and the proof of the properties is ``seqfwd``. With the real codecs and without
the rules of ``seqwin``, the run from reset passed cycle 12 but had not finished cycle 13
after 5 minutes. A row starts at number 0, so no run from reset reaches the end of the
number space, and the wrap checks of ``seqfwd`` have no planted fault of their own. The same
checks on one compute stage fail on ``seq_wrap32`` in the ``seq`` proof.

For the induction the harness keeps its own list of the rows written behind the write stage,
as deep as the oldest read in flight. It asserts the master's read address and group
registers, the forward selects and the ECC stage's word against the reference rows that no
younger write has changed.

The match proof checks the candidates as they enter the output register of
``sme_tss_match``, which loads them on every lookup and holds nothing else, so one time frame
holds the whole proof. Each bank holds a copy for its 4 entries and the stash one for its 64,
and the proof takes one copy over all 128 words, whose entries are built alike. The context
with its ECC error is registered in ``sme_tss_ctrl`` and does not read the epoch fields.

The FIFOs are proved at Depth 3 and 4, and the product's queues are deeper: the result
queues of ``sme_act`` and ``sme_seq_check`` are ``sme_fifo`` with 32 entries, and the command
queue and the completion and event queue are ``sme_fifo_ram`` with 64. Depth changes only the
pointer and count widths and where the pointers wrap, and Depth 3 has the wrap of a depth
that is not a power of two, Depth 4 that of one that is. By the random pick, the order proof
holds for data of any width.

The two ``act`` proofs run the whole of ``sme_act`` and stop at its ports, with the best hit,
the allocation answers, the maintenance requests and both result readies free. The proof flow
drops every bit that no assertion depends on, so ``act_order`` keeps the control and the tags,
with the product's two 32-entry result queues, and ``act_result`` keeps the action RAM, the
maintenance engine and the pipeline but not the result queues, because it checks the result
as it is pushed. In ``act_result`` the descriptor RAM's read word and its decoder flags are
cut with Yosys's ``cutpoint``, so they take new free values in every cycle. This only adds
behaviours, and it keeps the 248-bit descriptor decoder out of the proof.

Both proofs close by k-induction in about 13 steps, because the harness also asserts facts
that hold in every reachable state: each queue's count, head, full flag and body count agree
with its pushes less pops, and the tracked hit's action word is the one read at
``ActionReadStage`` and decoded at the check stage. The depths are larger than the induction
needs, so that every planted fault shows as a counterexample from reset. The sweep fills the
first 9 cycles, so the first result is pushed at step 20 or so, and a row that a
read-modify-write has given two different generations reaches a push only at step 27
(``act_other_generation``).

``act_result`` runs on bitwuzla and writes no VCD trace. With yices its base case had not
reached the ``act_other_generation`` counterexample after 7 minutes, and bitwuzla found it in
5 but then spent more than 9 minutes writing its VCD file. The witness file
(``engine_0/trace.yw``) and the trace's testbench (``engine_0/trace_tb.v``) are still
written.

The two proofs meet the FIFO proofs at the push. ``act_order`` shows that every push finds
room and that a result pushed into an empty queue is at the head one cycle later. The FIFO
proofs show that every entry leaves after exactly the entries pushed before it and with the
data it was pushed with, which for the result queues is the result that ``act_result``
checks.
The command queue and the completion and event queue take their depth from the package, so
their proofs run at the full 64 entries. abc pdr would need the RAM as 52,000 flops, so these
two proofs keep the RAM as an array and use k-induction instead. Their harnesses read the FIFO
pointers and counts, the RAM row that holds the tracked word and the event stage, and assert
how these relate to the harness's own counts, which makes the proof inductive at depth 6. A
depth of 2 closes as well, but then a planted fault that needs a few cycles to show gives an
induction failure instead of a trace, so the depth is set where each planted fault of these
proofs ends in a trace.

The harnesses of the FIFOs, the two queues and the report merge follow their picked entry with
one shared tracker (``sme_formal_track`` in ``dv/formal/sme_formal_track.svh``). It counts the
entries ahead of the picked one and asserts that they are fewer than the entries held. The two
queue harnesses also take from it the RAM row that holds the tracked word and the row of the
next push.

The queue proofs follow code words, and the codec proofs close the step from a word to its
data. We tried to follow the decoded command itself in the queue proof, but the solver must
then see that decoding undoes encoding through the RAM and the harness registers, and it did
not finish in 15 minutes. A flip anywhere in a 406-bit segment on top of free data passed
once with bitwuzla but took 5 min 10 s, and split into parts of 99 bits, the parts over the
upper data bits still ran over 3 minutes. ``codec_cmdq_flip`` therefore flips a bit of the
word of an all-zero segment. The decoder's syndrome is an XOR of the stored bits, so the
syndrome of a code word with a flip is the syndrome of the flip alone, because that of the
clean code word is zero by ``codec_cmdq``. The flags and the bit to correct come from the
syndrome only, and the data out is the stored data with that bit turned back, so what the
proof shows for the all-zero word holds for every word. This step is read from the RTL and
not proved. Both halves of a command are 396-bit segments with the same code, so one codec
proof covers both, and a flipped bit lies in one of them while the other is clean. With the
queue proof, which shows that each command reaches the head as the word written for it, this
gives that every command leaves with its own data and that ``pop_uncorrectable_o`` stays
low, also with one flipped bit in its stored word. The flip goes into the word at the
codec's input in the proof, not into the RAM, because the RAM wrapper has no way to change a
stored word without a change to the product.

Assumptions at the cuts
-----------------------

Every proof starts with its reset low in the first cycle and high after it. The other
assumptions of a harness are asserted on the side that drives them:

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Assumption
     - Proof
     - Asserted by
   * - A lookup accepted by ``sme_tss`` reaches ``sme_pri`` ``TssLatency`` cycles later with
       the epoch it was accepted in, and nothing else reaches it.
     - ``epoch``
     - ``CutCandidateFollowsAccept`` and ``CutCandidateOnlyAfterAccept`` in the SVA file,
       and ``CandLatency`` in ``sme_tss``
   * - The inserter flips the epoch only when ``drained_o`` is high.
     - ``epoch``
     - ``CutFlipWhenDrained`` in the SVA file and ``FlipOnlyWhenDrained`` in ``sme_pri``
   * - The inserter sends maintenance requests, which are the only writes to the bucket
       banks and stash, only while ``drained_o`` is high, so retire rewrites the old epoch's
       fields only after its last lookup.
     - ``epoch``
     - ``CutTableWritesWhenDrained`` in the SVA file and ``RowsAfterDrain`` in
       ``sme_ins_retire``
   * - The compute stage of ``sme_seq_update`` starts from the row as every older op left
       it, read from the master or forwarded from the four ops ahead.
     - ``seq``
     - proved by ``seqfwd``, and ``OperandAsWritten`` in the SVA file
   * - The commit helpers of an op are ``commit_aux`` of its number.
     - ``seq``, ``seqwin``
     - proved by ``seqfwd`` in the compute stage
   * - The wheel phase counts up by one every cycle, from any value.
     - ``seqfwd``
     - ``PhaseCounts`` in ``sme_seq_update``
   * - No allocation arrives in phase 0 or during the initialization sweep.
     - ``seqfwd``
     - ``NoAllocInPhase0`` and ``NoAllocDuringInit`` in ``sme_seq_update``
   * - The sweep writes rows 0 to ``NumSas - 1`` in the cycles after reset, and nothing
       issues before it ends.
     - ``seqfwd``
     - read: the harness runs the sweep of ``sme_seq`` as it stands
   * - The event port reports at most one bit, and only one that the op in the write stage
       owes.
     - ``seqfwd``
     - ``OneEventPosted`` in ``sme_seq_event`` for the single bit. The rest is read:
       ``sme_seq_update`` reports ``post_o`` of ``sme_seq_event`` while ``evt_ready_i`` is
       high, and ``post`` is picked from ``owed_q``, which ``sme_seq_event`` loads from
       ``owed_o`` of the op in the compute stage. The harness assumes only that the ready and
       the log's turn are never high together.
   * - The master RAM holds only what the sweep and the write stage put there, and the
       codecs are exact on code words.
     - ``seqfwd``
     - ``secded_state`` and ``secded_window``. No error is injected, and the paths of an
       uncorrectable row are left to the error tests in simulation.
   * - The compute stage keeps the window rules listed for ``seqwin``.
     - ``seqfwd``
     - ``seqwin``
   * - Best hits reach ``sme_act`` only after its sweep, and a hit names a row below
       ``NumPolicies``.
     - ``act_order``, ``act_result``
     - ``NoLookupDuringInit`` and ``BestRowInRange`` in ``sme_act``
   * - A lookup of a channel is let through only while the results held in that channel's
       queue and the lookups of that channel between the tree output and the push are fewer
       than ``ResultFifoDepth``. The wheel takes the credit at acceptance, ``BestStage``
       cycles before the tree output, so it lets through no more than the harness does.
     - ``act_order``
     - ``TakeHasCredit``, ``TakeHasCreditIb`` and ``CreditNoOverflow`` in
       ``sme_tss_wheel``
   * - ``sme_seq`` answers every allocation request exactly ``AllocLatency`` cycles later and
       at no other time. The harness drives ``alloc_rsp_valid_i`` that way, and the answer's
       status and number are free.
     - ``act_order``, ``act_result``
     - ``AllocLatencyFixed`` and ``AllocAnsweredOnlyWhenAsked`` in ``sme_seq_update``, and
       ``AllocRspOnTime`` in ``sme_act``
   * - The word that reaches the head of the command queue or the completion and event
       queue is the word the encoder wrote for that entry, with no bit changed except the
       flipped one.
     - ``codec_cmdq``, ``codec_cmdq_flip``, ``codec_evq``
     - proved by ``cmdq`` and ``evq``, and in simulation by ``FifoOrder`` in the SVA file

Every other input of ``seqfwd`` is free in every cycle: the commit queue head (any SA,
generation, number, ICV result and sync flag, so commits arrive in any order), SA commands
and their arguments, the bounds of the limit compares from ``sme_life``, whether an
allocation asked in the issue cycle is kept or dropped in the read stage, and the queue's
ready and the log's turn at the event port, which are never high together.
The SA command channel may also accept a command during the sweep, which the design does
not do. Nothing issues before the sweep ends, so this only widens what is proved. The
event row FIFO's read of an empty entry is undriven in the proof model and reads as a free
row, which an event op may name anyway.

Not proved
----------

These parts are checked in simulation only, by the SVA file and the unit and top-level
tests:

* The whole of ``sme_top``. The proofs take the units above, and their cuts are asserted in
  simulation.
* The update pipeline with an uncorrectable or corrected row, and the poison word. The
  ``seqfwd`` proof injects no error, and these paths are left to the error tests, such as
  ``err_sa_state`` and ``err_table_master``.
* The rest of ``sme_seq`` around the update pipeline: the commit queue, ENGINE_SYNC (the
  sync flag is a free input of ``seqfwd``), the check replica and ``sme_seq_check``, and the
  limits table of ``sme_life``, whose bounds are free inputs of ``seqfwd``.
* A discard on an uncorrectable action row. The ``act`` proofs inject no errors, and after
  the sweep every action word is written through the encoder, so the ``ECC`` answer for a
  bad row is in the expected result but is not reached from reset. The ``ECC`` answer for a
  lookup that ``sme_tss`` marks with ``ecc_error`` is proved. The ``err_*`` top-level tests
  cover the bad row (``err_repair_modify``, ``err_repair_delete``, ``err_repair_clear``).
* That an action row's copy of the committed epoch is not rewritten between a lookup's
  acceptance and its action read. ``act_result`` proves that the result takes the copy as it
  is read. Staging writes go to the other copy, and the retire scan of ``sme_ins_retire``
  starts once the old epoch has drained and writes action rows after its bank rows.
  ``RowsAfterDrain`` asserts the drain for the bank row writes only.
* Decoded data at the head of the command queue and the completion and event queue in one
  proof. It follows from a queue proof and a codec proof together, as described above, and a
  flip on top of data other than zero follows from the linear syndrome, which is read from
  the RTL. ``CmdqOwnCommand`` and ``EvqOwnEntry`` in the SVA file check the decoded data in
  simulation.
* The slices that connect ``sme_csr_cmdq``'s two segments to its encoders and decoders. The
  codec proofs take one segment, and the queue proof follows the whole code word.
* Two or more flipped bits in a queue entry, the error entry that ``sme_csr_evq`` shows in
  place of an uncorrectable head, and the ``ECC_ERROR`` completion of an uncorrectable
  command. The error test ``err_queue_ecc`` makes entries of both queues uncorrectable.
* Cuckoo moves of entries during an add, and the parts of the rekey described below.

The rekey's pointer move
------------------------

An outbound SA pointer lives in the policy's action row in ``sme_act``, not in ``sme_seq``.
Software adds the new SAs, POLICY_MODIFY writes the new handle into the staging epoch's
copy of the action row, and COMMIT flips the epoch. Every lookup reads the copy of the epoch
it was accepted in and asks ``sme_seq`` for a number with that copy's handle at
``AllocStage``, so lookups accepted before the flip allocate from the old SA and later ones
from the new SA. To ``sme_seq_update`` the two SAs are two rows like any other.

``seqfwd`` covers the part in ``sme_seq``. Allocations carry any handle in any order, so
every mix of old and new handles that the move can send is among its inputs, including an
SA_DELETE of the old SA with its allocations still in the pipeline and an SA_ADD that reuses
the row. On each row no number is answered OK twice between two adds or deletes, and every
number follows the row's last one. ``seq`` proves that an allocation with a stale generation
is refused. In ``sme_act``, ``act_result`` proves that a lookup asks for its number with
the handle of its own epoch's copy of the row it reads. What the proofs leave out is that
the copy it reads is the one the retire left, and that the results of one SA carry its
numbers in packet order. In simulation, ``sa_rekey``
checks that the lookup after the COMMIT completion uses the new SA, and ``AllocIncreases`` in
the SVA file that each SA's numbers rise in the order they are allocated.

Planted faults
--------------

Each row below is a deliberate test bug. ``make formal-faults`` applies it to a copy of
``rtl`` and ``dv/formal`` under ``build/formal/faults/copies`` and runs its proof there, and
fails if any proof still passes, or ends in a time-out or a tool error, on its fault. The
product sources never carry a fault. In the last run of ``make formal-faults`` every proof
failed on its fault, as the table shows. abc pdr sometimes stops with an error while it writes
the trace of a counterexample, and a run whose log names the failing frame (``Output N of
miter ... was asserted in frame N``) counts as a failed proof.

.. list-table::
   :header-rows: 1
   :widths: 16 12 32 12 28

   * - Fault
     - File
     - Change
     - Proof
     - Result
   * - ``fifo_write_twice``
     - ``sme_fifo.sv``
     - ``body_write = push`` instead of ``push && !bypass``, so an entry that goes straight
       to the head is also stored in the body
     - ``fifo_flop4``
     - proof fails
   * - ``fifo_head_stale``
     - ``sme_fifo.sv``
     - the bypass no longer fills the head
     - ``fifo_flop3``
     - proof fails
   * - ``fifo_ram_pop_kept``
     - ``sme_fifo_ram.sv``
     - the head stays valid after a pop
     - ``fifo_ram4``
     - proof fails
   * - ``fifo_ram_no_wrap``
     - ``sme_fifo_ram.sv``
     - the write pointer does not wrap at ``LastAddr``
     - ``fifo_ram3``
     - proof fails
   * - ``epoch_drain_blind``
     - ``sme_pri.sv``
     - lookups in flight are recorded with epoch 0 whatever their epoch
     - ``epoch``
     - proof fails
   * - ``epoch_answer_early``
     - ``sme_pri.sv``
     - the answer leaves the tree one cycle early, so it comes ``BestStage - 1`` cycles after
       acceptance
     - ``epoch``
     - proof fails
   * - ``match_both_epochs``
     - ``sme_tss_match.sv``
     - an entry hits when it is valid in either epoch
     - ``match``
     - proof fails
   * - ``tree_miss_first``
     - ``sme_pri_group.sv``
     - a miss ranks before every hit
     - ``tree``
     - proof fails
   * - ``group_two_winners``
     - ``sme_pri_group.sv``
     - the reverse compare copies the forward one, so two inputs can both win
     - ``group``
     - proof fails
   * - ``seq_wrap32``
     - ``sme_seq_compute.sv``
     - without ESN the last number is not seen at 2^32-1
     - ``seq``
     - proof fails
   * - ``seq_reissue``
     - ``sme_seq_compute.sv``
     - an allocation leaves the row's number as it was, so the next one takes the same number
     - ``seq``
     - proof fails
   * - ``seq_stale_generation``
     - ``sme_seq_compute.sv``
     - an op counts as live whatever its generation, so an old pointer still allocates
     - ``seq``
     - proof fails
   * - ``seq_window_forgets``
     - ``sme_seq_compute.sv``
     - a commit behind the window top does not set its window bit
     - ``seq``
     - proof fails
   * - ``seqwin_window_forgets``
     - ``sme_seq_compute.sv``
     - as ``seq_window_forgets``
     - ``seqwin``
     - proof fails
   * - ``secded_last_bit_open``
     - ``sme_secded_enc.sv``
     - no check bit covers the last data bit of a segment
     - ``secded_window``
     - proof fails
   * - ``seqfwd_wrong_stage``
     - ``sme_seq_update.sv``
     - every history source hands over the youngest history row, so an op two or three
       ahead on the same row is forwarded from the wrong stage
     - ``seqfwd_bmc``
     - proof fails, cycle 14, the operand is not the reference row
   * - ``seqfwd_alloc_not_written``
     - ``sme_seq_update.sv``
     - the write enable drops allocations, so the master keeps the number from before and
       only the forwarding passes the new one on
     - ``seqfwd_bmc``
     - proof fails, cycle 13, an allocation's row left unwritten differs from its reference row
   * - ``seqfwd_window_half``
     - ``sme_seq_update.sv``
     - the upper half of the window is written back from the lower half
     - ``seqfwd_bmc``
     - proof fails, cycle 13, a master word is not the code of its reference row
   * - ``act_push_early``
     - ``sme_act.sv``
     - the outbound push taps the delay line one stage short, so an outbound result is pushed
       at ``LookupLatency - 2``
     - ``act_order``
     - proof fails
   * - ``act_wrong_channel``
     - ``sme_act.sv``
     - the inbound queue takes outbound results instead of inbound ones
     - ``act_order``
     - proof fails
   * - ``act_credit_early``
     - ``sme_act.sv``
     - the outbound credit goes back whenever a result is at the port, popped or not
     - ``act_order``
     - proof fails
   * - ``act_port_late``
     - ``sme_fifo.sv``
     - the bypass no longer fills the head, so a result pushed into an empty queue is not at
       the port in the next cycle
     - ``act_order``
     - proof fails
   * - ``act_other_copy``
     - ``sme_act_resolve.sv``
     - the result takes the action row's copy of the other epoch
     - ``act_result``
     - proof fails
   * - ``act_other_generation``
     - ``sme_act_resolve.sv``
     - the result's policy generation comes from the other epoch's copy
     - ``act_result``
     - proof fails
   * - ``act_alloc_inbound``
     - ``sme_act.sv``
     - an inbound protect result asks for a sequence number too
     - ``act_result``
     - proof fails
   * - ``act_merge_early``
     - ``sme_act.sv``
     - the allocation answer is merged one delay stage early, into the result behind its own
     - ``act_result``
     - proof fails
   * - ``cmdq_write_stuck``
     - ``sme_fifo_ram.sv``
     - the write pointer never advances, so every push overwrites the same row
     - ``cmdq``
     - proof fails
   * - ``codec_drops_bit``
     - ``sme_secded_dec.sv``
     - data bit 0 of every segment is read as 0
     - ``codec_cmdq``
     - proof fails
   * - ``codec_no_correction``
     - ``sme_secded_dec.sv``
     - the decoder finds a flipped data bit but does not turn it back
     - ``codec_cmdq_flip``
     - proof fails
   * - ``evq_event_twice``
     - ``sme_csr_evq.sv``
     - the stage keeps an entry that it has passed to the FIFO, so the entry is queued twice
     - ``evq``
     - proof fails
   * - ``evq_taken_and_dropped``
     - ``sme_csr_evq.sv``
     - every offered event is reported dropped, also when it is taken
     - ``evq``
     - proof fails
   * - ``evq_event_lost``
     - ``sme_csr_evq.sv``
     - a completion taken while entries wait in the stage takes the FIFO's write data, so the
       staged entry passed on in that cycle is lost
     - ``evq``
     - proof fails
   * - ``evq_stage_overrun``
     - ``sme_csr_evq.sv``
     - an event that meets a completion with the stage full is taken anyway, into a slot that
       the stage does not have
     - ``evq``
     - proof fails
   * - ``evq_cpl_waits``
     - ``sme_csr_evq.sv``
     - a completion is refused while the stage is full and an event arrives, so it waits for
       as long as events keep coming
     - ``evq_wait``
     - proof fails
   * - ``evt_merge_no_turn``
     - ``sme_ecc_evt_merge.sv``
     - the log never gets a turn, so its event waits while limit events keep coming
     - ``evt_merge``
     - proof fails
   * - ``evt_merge_ready_on_turn``
     - ``sme_ecc_evt_merge.sv``
     - the limit source is ready on the log's turn, so both would be marked as going
     - ``evt_merge``
     - proof fails
   * - ``merge_silent_drop``
     - ``sme_ecc_report_merge.sv``
     - a report that finds its queue full is dropped without being counted
     - ``report_merge``
     - proof fails
   * - ``merge_wrong_source``
     - ``sme_ecc_report_merge.sv``
     - the output register takes the head of source 0 whichever source is granted
     - ``report_merge``
     - proof fails

CI time
=======

``make ci`` has to finish within two hours on a machine of two cores, and we aim at under 100
minutes there and about half an hour on eight cores. We measure it with clean ``.ci/run``
runs from a fresh clone with an empty ``HOME``, each pinned with ``taskset`` so that ``nproc``
gives its core count. Each recipe line of make is timed with ``/usr/bin/time`` (its CPU time
counts its child processes) through a timing shell given in ``MAKEFLAGS``. During the two-core run the
other six cores ran other jobs, so its times are those of a loaded machine.

The table gives each part of two runs. "Two cores, before" is a run pinned to two cores on the
code ahead of the changes below (1 h 47 min 48 s, 11,697 s of CPU). "Eight cores, after" is a
run on all eight cores of the machine, with nothing else running, on the code of this release
with the changes below (35 min 0 s, 13,222 s of CPU). The wall times of a group add up
its runs, so they overlap. A part takes more CPU on eight cores than on two, 10% to 40% in the
parts that did not change, because a top-level build there takes four compile jobs instead of
one and the mutant rows four at a time. Every step of the eight-core run ran to its end, and one
run failed, ``err_merge_clear`` on gw46: its check read the queue while a scrub could still make
the second entry of the trial's word after the clear. The check now reads the queue again until
no entry was made during the wait and the read, and that run passes alone.

.. list-table:: CPU and wall-clock seconds of each part of make ci
   :header-rows: 1

   * - Part
     - Runs, before / after
     - CPU, two cores, before
     - Wall, two cores, before
     - CPU, eight cores, after
     - Wall, eight cores, after
   * - Verilator build, sme_act unit
     - 1 / 1
     - 64
     - 65
     - 88
     - 258
   * - Verilator build, top level, gw4
     - 1 / 1
     - 683
     - 687
     - 864
     - 664
   * - Verilator build, top level, gw46
     - 1 / 1
     - 1,195
     - 1,200
     - 1,380
     - 899
   * - Top level, Verilator, gw46, cls_fill_v6
     - 1 / 1
     - 457
     - 471
     - 509
     - 510
   * - Top level, Verilator, gw4, cls_fill_range
     - 1 / 1
     - 572
     - 592
     - 604
     - 657
   * - Top level, Verilator, gw4, err_scrub_measure
     - 1 / 1
     - 140
     - 146
     - 137
     - 177
   * - Top level, Verilator, gw4, sa_keys
     - 2 / 2
     - 38
     - 39
     - 41
     - 55
   * - Top level, Verilator, gw46, sa_keys
     - 2 / 2
     - 64
     - 64
     - 78
     - 79
   * - Top level, Verilator, gw46, err_scrub_measure
     - 1 / 1
     - 208
     - 209
     - 219
     - 220
   * - Top level, Verilator, gw4, cls_renumber
     - 1 / 1
     - 168
     - 168
     - 183
     - 223
   * - Top level, Verilator, gw4, cls area
     - 30 / 30
     - 627
     - 644
     - 669
     - 780
   * - Top level, Verilator, gw46, cls_renumber
     - 1 / 1
     - 118
     - 119
     - 135
     - 135
   * - Top level, Verilator, gw4, ctrl area
     - 31 / 31
     - 212
     - 221
     - 225
     - 231
   * - Top level, Verilator, gw4, err area
     - 47 / 49
     - 560
     - 583
     - 641
     - 654
   * - Top level, Verilator, gw4, sa area
     - 28 / 34
     - 264
     - 276
     - 363
     - 373
   * - Top level, Verilator, gw46, cls area
     - 33 / 33
     - 700
     - 728
     - 856
     - 875
   * - Top level, Verilator, gw46, ctrl area
     - 31 / 29
     - 320
     - 338
     - 340
     - 347
   * - Top level, Verilator, gw46, err area
     - 47 / 47
     - 740
     - 781
     - 837
     - 856
   * - Top level, Verilator, gw46, sa area
     - 28 / 31
     - 352
     - 369
     - 507
     - 522
   * - Top level, simulator, gw4
     - 20 / 20
     - 357
     - 376
     - 525
     - 514
   * - Top level, simulator, gw46
     - 10 / 10
     - 118
     - 122
     - 194
     - 188
   * - Unit tests, simulator
     - 40 / 45
     - 65
     - 63
     - 80
     - 104
   * - Verilator builds, other unit testbenches
     - 19 / 21
     - 1,312
     - 1,118
     - 1,101
     - 1,865
   * - Unit tests, Verilator runs
     - 48 / 53
     - 706
     - 719
     - 657
     - 858
   * - Elaboration check
     - 4 / 4
     - 6
     - 6
     - 6
     - 13
   * - Lint
     - 11 / 11
     - 202
     - 207
     - 201
     - 362
   * - Proofs
     - 1 / 1
     - 414
     - 421
     - 451
     - 256
   * - Mutant rows
     - 1 / 1
     - 1,007
     - 1,000
     - 1,321
     - 326
   * - Summary of the runs
     - 1 / 1
     - 9
     - 6
     - 10
     - 7
   * - Coverage report
     - 1 / 0
     - 16
     - 17
     - 0
     - 0

The builds and the top-level runs are most of the time, and nearly every top-level test runs on
both builds. We took these cuts:

* ``make ci`` runs two makes that share one run list. The first starts the gw46 build, which
  takes longest, and the gw4 build, and beside them everything that needs neither: the mutant
  rows, the proofs, the unit tests, the simulator runs of the top level, lint and the
  elaboration check. After these come the long top-level runs of both builds and the other gw4
  runs. make starts its jobs in the order of this list and comes back to one that waits for its
  build only after the later ones have started, so on two cores the top-level runs start once
  the work beside the builds is done, and on more cores as soon as their build is. The second
  make runs the other gw46 runs, judges every run of both makes as ``make test`` does, and
  writes the coverage report. ``make -n`` of the two makes lists the same runs, rows and proofs
  as ``make test mutants elab lint formal coverage``. Before, ``make ci`` built every testbench
  first, and in the two-core run one core sat idle for the 8.5 minutes that the gw46 build took
  beyond the gw4 build.
* The common, csr, ecc, hash, pri and r2p unit testbenches compile unoptimized, as those of act,
  seq and tss already did, because their Verilator runs take seconds. Their builds and runs took
  457.5 s of CPU instead of 732.9 s, each measured alone. ins and sad stay optimized, because
  their runs at ``-O0`` cost more than the build saves (253 s against 128 s, and 381 s against
  156 s).
* ``reg_strobe`` and ``reg_unmapped`` run on gw4 only. They check the register file and its AXI
  port, which differ between the builds only in the values of ID and CONFIG, and ``reg_reset``,
  ``reg_access`` and ``id_config`` check those on both builds. Every other top-level test sends
  addresses or traffic through the classifier or the SA lookup, whose widths differ, so it runs
  on both builds. Of the tests added in this release, ``sa_limit_consecutive``,
  ``sa_pair_distance``, ``sa_check_after_commit``, ``err_limit_full_merge`` and
  ``err_master_window`` run on gw4 only, because they check the SA update pipeline, which is the
  same RTL in both builds, and reach it through a single SA.

We kept these as they were, after measuring them:

* The top-level testbenches stay at Verilator's default optimization (``-Os``). The gw4 build
  took 683 s of CPU at ``-Os``, 970 s at ``-O1`` and 517 s at ``-O0``. ``err_scrub_measure`` ran
  its 540,687 cycles in 124.5 s at ``-Os`` and 126.0 s at ``-O1``, and at ``-O0`` it had reached
  about 100,000 cycles after 270 s. ``make ci`` makes about 150 top-level runs on each build, so
  ``-O0`` would cost far more in runs than it saves in the build. clang was not tried.
* No unit testbench shares a build with another, because each has its own top and file list,
  and Verilator builds one top per binary. A shared top that picks its test by plusarg was not
  tried.
* No run was shortened. The longest are the two fills (572 and 457 s), which measure the fill
  target to their end, ``err_scrub_measure`` (140 and 208 s), which times two laps of the
  scrubber over the last row of seven tables under traffic that it checks, ``cls_renumber``
  (168 and 118 s), which fills to 40% in Verilator and renumbers under full load, and
  ``cls_stash_slots`` (141 and 132 s), whose refused add runs a full move search that the test
  checks. ``cls_churn`` and ``model_path_revisit`` were not read for this.

Cuts that earlier work made and that still stand: Verilator compiles every C++ file alone
(``--output-groups 0``), a build takes at most four jobs and one on two cores, the sme_act unit
testbench compiles unoptimized, ``make test`` runs one fill per build and leaves the other
families and seeds to ``make fill-seeds``, a unit testbench runs each seed in Verilator and only
its first seed in the simulator as well, and a mutant row stops at the first cell that kills it.

The two-core run of the code with these changes has not been completed yet. Its first attempt
stopped after 30 minutes at the mutant rows, whose unmutated check of ``test-tss`` did not
build, because a port change of the error log had not reached the tss testbench. Its second
stopped after 49 minutes at the testbench lint, because a new test used a parameter before its
declaration, and a six-core run beside it was stopped when the kernel ran out of memory with
both runs' builds going at once. Both faults are mended. Up to those points the second
attempt had taken 5,575 s of CPU in 49 minutes with both cores busy. The eight-core run above
took 13,222 s of CPU, 1,528 s more than the two-core run of the code before, so with both cores
busy throughout, the two-core run of this code would take about 110 minutes. That is an
estimate, not a measurement.

