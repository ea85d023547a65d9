// SA RAM arrays of sme_seq, from a hierarchy listing of the unit
`define TB_SEQ_MASTER u_dut.u_update.u_master.g_array.mem_q
`define TB_SEQ_REPLICA u_dut.u_check.u_replica.g_array.mem_q
`define TB_SEQ_LIMITS u_dut.u_life.u_table.g_array.mem_q
