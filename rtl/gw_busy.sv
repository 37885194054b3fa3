module gw_busy
  import gw_pkg::*;
(
  input  logic                                            i_clk,
  input  logic                                            i_rst_n,

  // allocation clears ready at the end of R1
  input  r1_slot_t [RENAME_WIDTH-1:0]                     i_r1,

  // dispatch lookup
  input  ds_slot_t [RENAME_WIDTH-1:0]                     i_ds,
  output logic     [RENAME_WIDTH-1:0][NUM_SRCS-1:0]       o_src_ready,
  output poison_t  [RENAME_WIDTH-1:0][NUM_SRCS-1:0]       o_src_poison,

  // tag buses
  input  logic     [NUM_PORTS-1:0]                        i_wake_valid,
  input  tag_t     [NUM_PORTS-1:0]                        i_wake_tag,
  input  poison_t  [NUM_PORTS-1:0]                        i_wake_poison,
  input  logic     [NUM_LATE-1:0]                         i_late_valid,
  input  late_t    [NUM_LATE-1:0]                         i_late,

  // load status outcome of this cycle
  input  poison_t                                         i_clear_mask,
  input  poison_t                                         i_cancel_mask
);

endmodule
