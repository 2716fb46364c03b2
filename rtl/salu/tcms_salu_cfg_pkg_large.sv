// Stateful stage configuration, large
package tcms_salu_cfg_pkg;

  // Array of 64-bit words
  localparam int unsigned Words = 16384;

  // Programs in the table
  localparam int unsigned Programs = 8;

endpackage
