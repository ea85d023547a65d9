// SA RAM arrays of sme_seq, from a hierarchy listing of the unit
`define TB_SEQ_MASTER u_dut.u_update.u_master.g_array.mem_q
`define TB_SEQ_REPLICA u_dut.u_check.u_replica.g_array.mem_q
// the limits table keeps even rows in bank 0 and odd rows in bank 1, at row index / 2
`define TB_SEQ_LIMITS_EVEN u_dut.u_life.g_bank[0].u_table.g_array.mem_q
`define TB_SEQ_LIMITS_ODD u_dut.u_life.g_bank[1].u_table.g_array.mem_q
// update pipeline's issue stage and scrub position, for the distance probe of seq_same_sa
`define TB_SEQ_ISSUE u_dut.u_update.issue_op
`define TB_SEQ_SLOT u_dut.u_update.slot
`define TB_SEQ_SCRUB_ROW u_dut.u_update.scrub_row_q
