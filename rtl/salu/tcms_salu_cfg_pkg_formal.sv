// Stateful stage configuration, formal
package tcms_salu_cfg_pkg;

  // Array of 64-bit words
  localparam int unsigned Words = 8;

  // Programs in the table
  localparam int unsigned Programs = 2;

endpackage
