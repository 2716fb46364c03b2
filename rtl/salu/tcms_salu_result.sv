// Request result select

module tcms_salu_result
  import tcms_salu_pkg::*;
(
    input  out_t  out_i,
    input  half_t old_lo_i,
    input  half_t old_hi_i,
    input  half_t new_lo_i,
    input  half_t new_hi_i,
    input  pred_t pred_i,
    output half_t result_o
);

  logic take;

  // Look up the output truth table
  assign take = |(out_i.truth & pred_i);

  // Pick the value one-hot, zero for reserved selects
  assign result_o = ({HalfWidth{take && out_i.sel == OUT_OLD_LO}} & old_lo_i)
      | ({HalfWidth{take && out_i.sel == OUT_OLD_HI}} & old_hi_i)
      | ({HalfWidth{take && out_i.sel == OUT_NEW_LO}} & new_lo_i)
      | ({HalfWidth{take && out_i.sel == OUT_NEW_HI}} & new_hi_i)
      | ({HalfWidth{take && out_i.sel == OUT_PRED}} & HalfWidth'(pred_i));

endmodule
