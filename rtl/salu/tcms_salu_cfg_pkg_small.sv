// Stateful stage configuration, small
package tcms_salu_cfg_pkg;

  // Array of 64-bit words
  localparam int unsigned Words = 2048;

  // Programs in the table
  localparam int unsigned Programs = 8;

endpackage
