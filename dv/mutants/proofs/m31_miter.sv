// Mutant m31 miter of pair_of

module m31_miter
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
(
    input word_t word
);

  pair_t original;
  pair_t mutant;

  assign original = pair_t'({1'b0, word} >> 1);
  assign mutant   = pair_t'({1'b1, word} >> 1);

  always_comb assert (original == mutant);

endmodule
