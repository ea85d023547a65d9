Mutation testing
================

Every row of the table below is a deliberate test bug. It changes one line of the RTL, and
``dv/mutants/run`` applies it to a copy of the repository's tracked files in ``mutants/`` under
the build folder and runs the row's test there with the simulator only. The product sources
never carry a mutant.

The lines are drawn by ``dv/mutants/draw`` with ``shuf`` and a fixed seed, half from control
logic (conditions, state, handshakes, counters and compares) and half from data paths. The
same seed picks each row's operator from the fixed list in the draw script. Comments,
declarations, port lists, assertion macros, verification-only code, elaboration checks,
reset tests and ``unused_`` lint sinks are never drawn.

A unit is normally the set of files in its folder under ``rtl``, and its rows run its own unit
test. The SECDED coder (unit ecc) runs ``test-common-secded`` and the top level runs
``test-cls-sim``. The error log with its event merge (unit log) and the bank scrubber (unit
scrub) sit in the folders of ecc and tss but are drawn as units of their own, which run
``test-ecc`` and ``test-tss``. The SA lifetimes (unit life) have no testbench of their own.
The sme_seq testbench contains them, so their rows run ``test-seq``. The SA command engine
(``rtl/seq/sme_seq_cmd.sv``) is instantiated only by the top level, and its rows run the top
level's directed SA command test ``test-top-sim-sa_commands.1``.

A row's test runs as cells, one simulator run each, in the order that the test's fragment
lists them in ``MUTANT_CELLS_<test>`` (the seeds of a unit testbench, or the runs of
``test-seq``), and the row stops at the first cell that kills it. A test without such a list
is a single cell. A row is killed when a cell prints a ``FAIL`` line, an assertion fails or
the testbench's cycle watchdog expires. A compile error (no build) or a wall-clock time-out is
not a kill. Before the rows, every cell is run once unmutated and must pass.

The rows run in the simulator, not in Verilator, because the simulator compiles and runs one
cell of a unit testbench in less CPU time than Verilator takes to build that testbench alone
(the test plan, CI time).

A surviving row gets a new test or a proof of equivalence with eqy or mcy. The result cell of
a proved row reads ``equivalent:`` followed by the path of its committed proof script, and the
cell of a waived row reads ``waived:`` followed by the reason. At most two rows may be waived.
``make mutants`` runs the rows of the units named in ``MUTANT_UNITS`` and fails on every other
survivor, and on every row that did not build, timed out or whose line is gone.

Later draws only add rows. A row leaves the table only when it does not build or its line is
gone.

Draws
-----

.. list-table::
   :header-rows: 1

   * - Seed
     - Rows
     - Units
   * - 7919
     - m001 to m030
     - csr r2p hash tss pri act ins common ecc top
   * - 104729
     - m031 to m038
     - sad log scrub
   * - 1299709
     - m039 to m040
     - log
   * - 15485863
     - m041 to m042
     - scrub
   * - 32452843
     - m043 to m046
     - seq life
   * - 49979687
     - m047 to m050
     - life
   * - 67867967
     - m051 to m066
     - ins

Row m046 of sme_seq (``err_table_q <= report_table[source];``) has left the table, because its
line went when the report queues of sme_seq, sme_sad and sme_act moved into
``rtl/ecc/sme_ecc_report_merge.sv``.

Rows m048 and m050 were drawn in sme_life and now belong to unit seq, because the limit
compares and the event port moved into the update pipeline. The line of m050 moved unchanged
into ``rtl/seq/sme_seq_event.sv``. The line of m048 was the compare of a three-operand sum and
is now the compare against a bound in ``rtl/seq/sme_seq_reach.sv``, so the row flips the same
AND there.

Row m002 of sme_tss (``bank_req_o[bank]  = mnt_bank_i[bank];``) has left the table, because its
line went when each bank took over the write-back of its own rows from the control.

Row m030 of sme_ins left the table together with its file, the move path stack, which the
breadth-first search replaced.

Rows m055 and m056 of sme_ins survive every test and are proved equivalent. In m055 the free
slot search of sme_ins_choose starts two ranks past the last tuple. The simulator reads those
ranks as X and takes neither branch, so no test can see the mutant there. If instead each extra
rank names one tuple, the same in the test and in the choice of its step, a tuple with a free
slot sets the choice first. When the order holds every tuple once, that tuple also sits at a
real rank, and the later steps leave both designs with the lowest-ranked tuple that has a free
slot. The proof in ``dv/mutants/proofs/m055.sby`` feeds the two extra ranks from free inputs and
assumes that the order holds every tuple. sme_ins_order checks this of its output in the
simulation assertion ``OrderIsPermutation``, which no proof of ``make formal`` covers. With one
tuple allowed to be missing from the order, the proof fails. The prover's own reading of an
out-of-range select is weaker, with free bits in each use, and with it the mutant sets
``choice_found_o`` while ``free_i`` is all zero, even for an order that holds every tuple.

In m056 the search tree writes its next free node in every cycle, not only on a push. Only that
node and the read outputs for it differ. We looked for a test first, and found none. A read in
the cycle of a push, a path read back during a search, a clear together with a push and a full
tree all leave the nodes below the count alone. At 384 nodes the full count names index 384,
which lies past the last node but within the 9-bit index, so no node is written there either.
The mutant is therefore equal at the ports of sme_ins_place if sme_ins_place never takes a read
output at or past the count.

The proof in ``dv/mutants/proofs/m056.sby`` has a task for each half. The tree task is a miter
of the tree and its mutant, which asserts an equal count, equal probe flags, equal read outputs
below the count and equal nodes below the count. The place task binds a checker into
sme_ins_place, which reads the search FIFOs in its submodule sme_ins_search, with free inputs,
including every maintenance response. It proves that every tree
read that reaches a register or a port is below the count: the search issues, the reads and
writes along a path, and the read slot from which a move read takes its response. Both close by
one step of induction, at 6 nodes for the tree and 96 for sme_ins_place, because at 384 neither
finished in ten minutes. Every node has the same logic, so the claims do not depend on the node
count, except for a full tree. The reduced counts are three times a power of two like 384, so
there too the full count names no node. At a power of two the full count wraps to node 0 (a
bounded run of the tree miter at 8 nodes, without its probe flag check, finds this in ten
cycles). sme_ins_place also checks the place claim in simulation, as ``TreeReadBelowCount`` and
``MoveReadStartsIdle``, which held in ``make test-ins``, ``make test-top-vl-err_move.1``,
``make test-top-vl-cls_churn.1`` and ``make test-top-vl-cls_fill.1``.

Mutants
-------

.. list-table::
   :header-rows: 1
   :widths: 5 6 24 7 25 25 8 10

   * - Id
     - Unit
     - File:line
     - Class
     - Old text
     - New text
     - Test
     - Result
   * - m001
     - common
     - ``rtl/common/sme_fifo_ram.sv:58``
     - control
     - ``if (push && !read) begin``
     - ``if (push || !read) begin``
     - ``test-common``
     - killed
   * - m003
     - r2p
     - ``rtl/r2p/sme_r2p.sv:195``
     - control
     - ``field_start_q <= (state_q == StateIdle) && start_i;``
     - ``field_start_q <= (state_q == StateIdle) || start_i;``
     - ``test-r2p``
     - killed
   * - m004
     - ins
     - ``rtl/ins/sme_ins_place.sv:532``
     - control
     - ``if (state_q == PL_STASH_WRITE) begin``
     - ``if (state_q != PL_STASH_WRITE) begin``
     - ``test-ins``
     - killed
   * - m005
     - csr
     - ``rtl/csr/sme_csr_regs.sv:160``
     - control
     - ``for (genvar a = 0; a < CmdArgWords; a++) begin : g_arg_write``
     - ``for (genvar a = 0; a <= CmdArgWords; a++) begin : g_arg_write``
     - ``test-csr``
     - equivalent: dv/mutants/proofs/m005.eqy
   * - m006
     - ins
     - ``rtl/ins/sme_ins_mnt_client.sv:41``
     - control
     - ``end else if (mnt_req_valid_o && mnt_req_ready_i) begin``
     - ``end else if (mnt_req_valid_o || mnt_req_ready_i) begin``
     - ``test-ins``
     - killed
   * - m007
     - ins
     - ``rtl/ins/sme_ins_choose.sv:42``
     - control
     - ``free_count[b] = free_count[b] + (BucketSlotWidth + 1)'(bank_free[b][s]);``
     - ``free_count[b] = free_count[b] + (BucketSlotWidth + 1)'(bank_free[b][s+1]);``
     - ``test-ins``
     - killed
   * - m008
     - csr
     - ``rtl/csr/sme_csr_regs.sv:217``
     - control
     - ``status_overflow_q <= 1'b1;``
     - ``status_overflow_q <= 1'b0;``
     - ``test-csr``
     - killed
   * - m009
     - ins
     - ``rtl/ins/sme_ins_retire.sv:248``
     - control
     - ``if (state_q == R_IDLE) begin``
     - ``if (state_q != R_IDLE) begin``
     - ``test-ins``
     - killed
   * - m010
     - csr
     - ``rtl/csr/sme_csr_regs.sv:185``
     - control
     - ``if (write_arg[a]) begin``
     - ``if (write_arg[a-1]) begin``
     - ``test-csr``
     - killed
   * - m011
     - csr
     - ``rtl/csr/sme_csr_regs.sv:184``
     - control
     - ``for (int unsigned a = 0; a < CmdArgWords; a++) begin``
     - ``for (int unsigned a = 0; a <= CmdArgWords; a++) begin``
     - ``test-csr``
     - equivalent: dv/mutants/proofs/m011.eqy
   * - m012
     - common
     - ``rtl/common/sme_ram_1rw.sv:58``
     - control
     - ``if (Rows > 1) begin : g_rows``
     - ``if (Rows >= 1) begin : g_rows``
     - ``test-common``
     - waived: the change only alters the one-row macro tiling, where the mutated line does not compile, and no build has a one-row macro RAM
   * - m013
     - ins
     - ``rtl/ins/sme_ins_walk.sv:208``
     - control
     - ``fail    = mode_q == WALK_EPOCH && suspect_q;``
     - ``fail    = mode_q != WALK_EPOCH && suspect_q;``
     - ``test-ins``
     - killed
   * - m014
     - act
     - ``rtl/act/sme_act_maint.sv:265``
     - control
     - ``slot_read_q    <= state_q == STATE_ACTION_READ && slot_free_i;``
     - ``slot_read_q    <= state_q != STATE_ACTION_READ && slot_free_i;``
     - ``test-act``
     - killed
   * - m015
     - csr
     - ``rtl/csr/sme_csr_regs.sv:172``
     - control
     - ``cmdq_push_o.opcode = opcode_e'(reg_write_data_i[7:0] & write_mask[7:0]);``
     - ``cmdq_push_o.opcode = opcode_e'(reg_write_data_i[7:0] | write_mask[7:0]);``
     - ``test-csr``
     - killed
   * - m017
     - ins
     - ``rtl/ins/sme_ins.sv:330``
     - data
     - ``entries_open_q     <= 1'b0;``
     - ``entries_open_q     <= 1'b1;``
     - ``test-ins``
     - equivalent: dv/mutants/proofs/m017.eqy
   * - m018
     - hash
     - ``rtl/hash/sme_hash.sv:68``
     - data
     - ``6:       tuple.lens = make_lens(0, 0, 1'b0, 0, 6);``
     - ``6:       tuple.lens = make_lens(0, 0, 1'b1, 0, 6);``
     - ``test-hash``
     - killed
   * - m019
     - csr
     - ``rtl/csr/sme_csr_check.sv:89``
     - data
     - ``assign family = args[ArgFlags][21];``
     - ``assign family = args[ArgFlags-1][21];``
     - ``test-csr``
     - killed
   * - m020
     - common
     - ``rtl/common/sme_fifo.sv:125``
     - data
     - ``assign body_data = body_q[read_ptr_q];``
     - ``assign body_data = body_q[read_ptr_q+1];``
     - ``test-common``
     - killed
   * - m021
     - tss
     - ``rtl/tss/sme_tss_update.sv:74``
     - data
     - ``entry.prio[old_epoch]  = source.entry.prio[new_epoch];``
     - ``entry.prio[old_epoch-1]  = source.entry.prio[new_epoch];``
     - ``test-tss``
     - killed
   * - m022
     - csr
     - ``rtl/csr/sme_csr_evq.sv:185``
     - data
     - ``error_entry.is_event = 1'b1;``
     - ``error_entry.is_event = 1'b0;``
     - ``test-csr``
     - killed
   * - m023
     - act
     - ``rtl/act/sme_act_counter.sv:233``
     - data
     - ``assign write_data   = init_write_i ? '0 : update_value_q[0];``
     - ``assign write_data   = init_write_i ? update_value_q[0] : '0;``
     - ``test-act``
     - killed
   * - m024
     - ins
     - ``rtl/ins/sme_ins_cmd.sv:239``
     - data
     - ``finish      = 1'b1;``
     - ``finish      = 1'b0;``
     - ``test-ins``
     - killed
   * - m026
     - tss
     - ``rtl/tss/sme_tss_stash.sv:121``
     - data
     - ``word_q[slot].entry         <= data[slot];``
     - ``word_q[slot-1].entry         <= data[slot];``
     - ``test-tss``
     - killed
   * - m027
     - tss
     - ``rtl/tss/sme_tss_update.sv:107``
     - data
     - ``word_o[index] = code;``
     - ``word_o[index+1] = code;``
     - ``test-tss``
     - killed
   * - m028
     - ins
     - ``rtl/ins/sme_ins_choose.sv:54``
     - data
     - ``tuple = order_i[r];``
     - ``tuple = order_i[r+1];``
     - ``test-ins``
     - killed
   * - m029
     - csr
     - ``rtl/csr/sme_csr_check.sv:121``
     - data
     - ``assign slot_index = args[ArgSlotIndex];``
     - ``assign slot_index = args[ArgSlotIndex-1];``
     - ``test-csr``
     - killed
   * - m031
     - sad
     - ``rtl/sad/sme_sad_lookup.sv:239``
     - control
     - ``hit_valid_q <= 1'b0;``
     - ``hit_valid_q <= 1'b1;``
     - ``test-sad``
     - killed
   * - m032
     - sad
     - ``rtl/sad/sme_sad.sv:92``
     - control
     - ``odd_q <= !odd_q;``
     - ``odd_q <= odd_q;``
     - ``test-sad``
     - killed
   * - m033
     - sad
     - ``rtl/sad/sme_sad_lookup.sv:267``
     - control
     - ``for (int unsigned step = 1; step < Delay; step++) begin``
     - ``for (int unsigned step = 1; step <= Delay; step++) begin``
     - ``test-sad``
     - equivalent: dv/mutants/proofs/m033.eqy
   * - m034
     - sad
     - ``rtl/sad/sme_sad_merge.sv:18``
     - control
     - ``for (genvar slot = 0; slot < SadSlots; slot++) begin : g_slot``
     - ``for (genvar slot = 0; slot <= SadSlots; slot++) begin : g_slot``
     - ``test-sad``
     - equivalent: dv/mutants/proofs/m034.eqy
   * - m035
     - sad
     - ``rtl/sad/sme_sad_mnt.sv:292``
     - data
     - ``match_index = bucket_q[way].slot[slot].index;``
     - ``match_index = bucket_q[way+1].slot[slot].index;``
     - ``test-sad``
     - killed
   * - m036
     - sad
     - ``rtl/sad/sme_sad.sv:90``
     - data
     - ``odd_q <= 1'b0;``
     - ``odd_q <= 1'b1;``
     - ``test-sad``
     - killed
   * - m037
     - sad
     - ``rtl/sad/sme_sad_mnt.sv:329``
     - data
     - ``write_go      = 1'b0;``
     - ``write_go      = 1'b1;``
     - ``test-sad``
     - killed
   * - m038
     - sad
     - ``rtl/sad/sme_sad_mnt.sv:386``
     - data
     - ``access_mask_d = {|owned_q[1], |owned_q[0]};``
     - ``access_mask_d = {|owned_q[2], |owned_q[0]};``
     - ``test-sad``
     - killed
   * - m039
     - log
     - ``rtl/ecc/sme_ecc_log.sv:136``
     - control
     - ``for (genvar entry = 0; entry < Entries; entry++) begin : g_used``
     - ``for (genvar entry = 0; entry <= Entries; entry++) begin : g_used``
     - ``test-ecc``
     - equivalent: dv/mutants/proofs/m039.eqy
   * - m040
     - log
     - ``rtl/ecc/sme_ecc_log.sv:123``
     - data
     - ``address: report_address_i[source]``
     - ``address: report_address_i[source+1]``
     - ``test-ecc``
     - killed
   * - m041
     - scrub
     - ``rtl/tss/sme_tss_scrub.sv:73``
     - control
     - ``busy_q <= 1'b0;``
     - ``busy_q <= 1'b1;``
     - ``test-tss``
     - killed
   * - m042
     - scrub
     - ``rtl/tss/sme_tss_scrub.sv:98``
     - data
     - ``finds_q <= finds_q & ~find_clear;``
     - ``finds_q <= finds_q | ~find_clear;``
     - ``test-tss``
     - killed
   * - m043
     - seq
     - ``rtl/seq/sme_seq_cmd.sv:239``
     - control
     - ``if (!row.uncorrectable && row_stale) begin``
     - ``if (!row.uncorrectable || row_stale) begin``
     - ``test-top-sim-sa_commands.1``
     - killed
   * - m044
     - seq
     - ``rtl/seq/sme_seq_ctrl.sv:38``
     - control
     - ``init_busy_q <= 1'b1;``
     - ``init_busy_q <= 1'b0;``
     - ``test-seq``
     - killed
   * - m045
     - seq
     - ``rtl/seq/sme_seq_commit.sv:48``
     - data
     - ``synced_q <= 1'b0;``
     - ``synced_q <= 1'b1;``
     - ``test-seq``
     - killed
   * - m047
     - life
     - ``rtl/life/sme_life.sv:140``
     - control
     - ``bank_we[bank]    = command_write;``
     - ``bank_we[bank-1]    = command_write;``
     - ``test-seq``
     - killed
   * - m048
     - seq
     - ``rtl/seq/sme_seq_reach.sv:20``
     - control
     - ``return bound.on && value >= bound.value;``
     - ``return bound.on || value >= bound.value;``
     - ``test-seq``
     - killed
   * - m049
     - life
     - ``rtl/life/sme_life.sv:142``
     - data
     - ``bank_wcode[bank] = command_code;``
     - ``bank_wcode[bank+1] = command_code;``
     - ``test-seq``
     - killed
   * - m050
     - seq
     - ``rtl/seq/sme_seq_event.sv:67``
     - data
     - ``post[EventHard] ? EVENT_SA_HARD_LIMIT : EVENT_SA_SEQ_EXHAUSTED;``
     - ``post[EventHard] ? EVENT_SA_SEQ_EXHAUSTED : EVENT_SA_HARD_LIMIT;``
     - ``test-seq``
     - killed
   * - m051
     - ins
     - ``rtl/ins/sme_ins_search.sv:202``
     - control
     - ``bucket_valid_q <= 1'b1;``
     - ``bucket_valid_q <= 1'b0;``
     - ``test-ins``
     - killed
   * - m052
     - ins
     - ``rtl/ins/sme_ins_cmd.sv:387``
     - control
     - ``assign policy_start_o  = accept && state_d == ST_POLICY;``
     - ``assign policy_start_o  = accept || state_d == ST_POLICY;``
     - ``test-ins``
     - killed
   * - m053
     - ins
     - ``rtl/ins/sme_ins_journal.sv:32``
     - control
     - ``listed[i] = (JournalCountWidth'(i) < count_q) && (id_q[i] == add_id_i);``
     - ``listed[i] = (JournalCountWidth'(i) <= count_q) && (id_q[i] == add_id_i);``
     - ``test-ins``
     - killed
   * - m054
     - ins
     - ``rtl/ins/sme_ins_policy.sv:502``
     - control
     - ``if (state_q == P_DESC_READ && act_done) begin``
     - ``if (state_q != P_DESC_READ && act_done) begin``
     - ``test-ins``
     - killed
   * - m055
     - ins
     - ``rtl/ins/sme_ins_choose.sv:51``
     - control
     - ``for (int r = NumTuples - 1; r >= 0; r--) begin``
     - ``for (int r = NumTuples + 1; r >= 0; r--) begin``
     - ``test-ins``
     - equivalent: dv/mutants/proofs/m055.sby
   * - m056
     - ins
     - ``rtl/ins/sme_ins_tree.sv:47``
     - control
     - ``if (push_i && !clear_i) begin``
     - ``if (push_i || !clear_i) begin``
     - ``test-ins``
     - equivalent: dv/mutants/proofs/m056.sby
   * - m057
     - ins
     - ``rtl/ins/sme_ins_retire.sv:115``
     - control
     - ``assign staged_o = (journal_count != '0) || journal_overflow;``
     - ``assign staged_o = (journal_count == '0) || journal_overflow;``
     - ``test-ins``
     - killed
   * - m058
     - ins
     - ``rtl/ins/sme_ins_pkg.sv:75``
     - control
     - ``for (int unsigned i = 0; i < BankSlots; i++) begin``
     - ``for (int unsigned i = 0; i <= BankSlots; i++) begin``
     - ``test-ins``
     - equivalent: dv/mutants/proofs/m058.eqy
   * - m059
     - ins
     - ``rtl/ins/sme_ins_order.sv:44``
     - data
     - ``rank[t] = '0;``
     - ``rank[t+1] = '0;``
     - ``test-ins``
     - equivalent: dv/mutants/proofs/m059.eqy
   * - m060
     - ins
     - ``rtl/ins/sme_ins_order.sv:56``
     - data
     - ``order_d[r] = order_d[r] | TupleWidth'(t);``
     - ``order_d[r+1] = order_d[r] | TupleWidth'(t);``
     - ``test-ins``
     - killed
   * - m061
     - ins
     - ``rtl/ins/sme_ins_order.sv:81``
     - data
     - ``order_seen[order_q[r]] = 1'b1;``
     - ``order_seen[order_q[r]] = 1'b0;``
     - ``test-ins``
     - killed
   * - m062
     - ins
     - ``rtl/ins/sme_ins_order.sv:66``
     - data
     - ``order_q[r] <= TupleWidth'(r);``
     - ``order_q[r-1] <= TupleWidth'(r);``
     - ``test-ins``
     - killed
   * - m063
     - ins
     - ``rtl/ins/sme_ins_pkg.sv:59``
     - data
     - ``compat[t] = lens_cover(lens, tuples[t].lens);``
     - ``compat[t-1] = lens_cover(lens, tuples[t].lens);``
     - ``test-ins``
     - killed
   * - m064
     - ins
     - ``rtl/ins/sme_ins_pkg.sv:85``
     - data
     - ``loc.row  = rows[loc.bank];``
     - ``loc.row  = rows[loc.bank-1];``
     - ``test-ins``
     - killed
   * - m065
     - ins
     - ``rtl/ins/sme_ins_pkg.sv:68``
     - data
     - ``banks[b] = tuple_mask[b/2];``
     - ``banks[b-1] = tuple_mask[b/2];``
     - ``test-ins``
     - killed
   * - m066
     - ins
     - ``rtl/ins/sme_ins_choose.sv:49``
     - data
     - ``choice_found_o = 1'b0;``
     - ``choice_found_o = 1'b1;``
     - ``test-ins``
     - killed
