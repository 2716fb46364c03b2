// Register array

`include "tcms_assert.svh"

module tcms_salu_array
  import tcms_salu_cfg_pkg::*;
  import tcms_salu_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    // Read in R, data in M
    input  logic             ram_re_i,
    input  word_addr_t       ram_raddr_i,
    output word_t            ram_rdata_o,
    // Write in W
    input  logic             ram_we_i,
    input  word_addr_t       ram_waddr_i,
    input  word_t            ram_wdata_i,
    input  logic       [1:0] ram_wmask_i,
    // Clear after reset
    output logic             ready_o,
    output logic             ready_next_o,
    // Events for the counters
    output logic             read_o,
    output logic             write_o
);

  localparam int unsigned Halves = 2;

  typedef logic [Halves-1:0][HalfWidth-1:0] halves_t;

  logic    [ClearWidth-1:0] clear_addr_q;
  logic                     clear_last;
  logic                     ready_q;
  logic                     clear_q;
  halves_t                  rdata;

  `TCMS_ASSERT_INIT(ClearFitsTile_A, ClearCycles >= 1 && ClearCycles <= TileWords)
  `TCMS_ASSERT_INIT(WordIsTwoHalves_A, WordWidth == Halves * HalfWidth)

  // Sweep one word of every tile per cycle until ready
  assign clear_last = clear_addr_q == ClearWidth'(ClearCycles - 1);

  // Start the sweep on the first edge after reset is released, so that a
  // stage held in reset with its clock running enables no tile.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      clear_q      <= 1'b0;
      clear_addr_q <= '0;
    end else if (clear_q) begin
      ready_q      <= clear_last;
      clear_q      <= !clear_last;
      clear_addr_q <= clear_addr_q + 1'b1;
    end else if (!ready_q) begin
      clear_q <= 1'b1;
    end
  end

  assign ready_o      = ready_q;
  assign ready_next_o = ready_q || (clear_q && clear_last);

  // Pass the accesses to the tiles
  tcms_ram_1r1w #(
      .Depth    (Words),
      .HalfWidth(HalfWidth)
  ) u_ram (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .re_i      (ram_re_i),
      .raddr_i   (ram_raddr_i),
      .rdata_o   (rdata),
      .we_i      (ram_we_i),
      .waddr_i   (ram_waddr_i),
      .wmask_i   (ram_wmask_i),
      .wdata_i   (ram_wdata_i),
      .clr_i     (clear_q),
      .clr_addr_i(clear_addr_q)
  );

  assign ram_rdata_o = rdata;

  assign read_o = ram_re_i;
  assign write_o = ram_we_i;

  // Port checks
  `TCMS_ASSERT(NoReadInClear_A, !ready_q |-> !ram_re_i)
  `TCMS_ASSERT(NoWriteInClear_A, !ready_q |-> !ram_we_i)
  `TCMS_ASSERT(ReadyHeld_A, ready_q |=> ready_q)
  `TCMS_ASSERT(ReadyNext_A, 1'b1 |=> ready_q == $past(ready_next_o))
  `TCMS_ASSERT(ClearAddrRange_A, !ready_q |-> int'(clear_addr_q) < ClearCycles)
  `TCMS_ASSERT(ClearBeforeReady_A, clear_q |-> !ready_q)
  `TCMS_ASSERT(ClearStarts_A, !ready_q && !clear_q |=> clear_q)
  `TCMS_ASSERT(ClearAddrFromZero_A, !ready_q && !clear_q |-> clear_addr_q == '0)
  `TCMS_ASSERT(WriteMaskNonZero_A, ram_we_i |-> ram_wmask_i != '0)
  `TCMS_ASSERT_KNOWN(ReadKnown_A, ram_re_i)
  `TCMS_ASSERT_KNOWN(WriteKnown_A, ram_we_i)
  `TCMS_ASSERT_KNOWN(ReadyKnown_A, ready_q)
  `TCMS_ASSERT_KNOWN(ClearKnown_A, clear_q)
  `TCMS_COVER(ClearDone_C, !ready_q ##1 ready_q)
  `TCMS_COVER(ClearStart_C, !clear_q && !ready_q ##1 clear_q)

endmodule
