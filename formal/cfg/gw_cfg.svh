`ifndef GW_CFG_SVH
`define GW_CFG_SVH

// sizes of the ownership proofs, the small build with two checkpoints and a window of six
`define GW_NUM_THREADS 2
`define GW_ARCH_REGS 8
`define GW_INT_PREGS 24
`define GW_FP_PREGS 24
`define GW_ROB_ENTRIES 16
`define GW_SCHED_ENTRIES 8
`define GW_NUM_CHECKPOINTS 2
`define GW_LQ_ENTRIES 8
`define GW_SQ_ENTRIES 8
`define GW_SEQ_WIDTH 6
`define GW_OWNER_WINDOW 6

`endif
