// Counter bank with cache ways

`include "tcms_assert.svh"

module tcms_bank
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
#(
    // Tile word address of the RAM wrapper's clear port
    localparam int unsigned TileWords     = 128,
    localparam int unsigned TileAddrWidth = $clog2(TileWords)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          test_en_i,
    // Update access at R1
    input  logic                          access_i,
    input  logic                          read_i,
    input  logic                          copy_i,
    input  word_t                         word_i,
    input  logic                          hit_i,
    input  way_t                          way_i,
    // Update read data at R2
    output counter_t                      value_o,
    output counter_t                      way_data_o,
    // Commit writes at C
    input  logic                          way_write_i,
    input  way_t                          way_write_way_i,
    input  counter_t                      way_write_data_i,
    input  logic                          macro_write_i,
    input  logic                          macro_write_copy_i,
    input  word_t                         macro_write_word_i,
    input  counter_t                      macro_write_data_i,
    // Flush and drain on the shadow copy
    input  logic                          shadow_copy_i,
    input  flush_wb_t                     flush_i,
    input  logic                          drain_read_i,
    input  pair_t                         drain_read_pair_i,
    output counter_t  [              1:0] drain_rdata_o,
    input  logic                          drain_write_i,
    input  pair_t                         drain_write_pair_i,
    input  logic      [              1:0] drain_write_mask_i,
    // Reset clear
    input  logic                          clear_i,
    input  logic      [TileAddrWidth-1:0] clear_addr_i
);

  localparam int unsigned Copies = 2;
  localparam int unsigned Halves = 2;

  typedef logic [Halves-1:0] half_mask_t;
  typedef counter_t [Halves-1:0] pair_data_t;

  typedef struct packed {
    logic hit;
    way_t way;
    logic copy;
    logic half;
  } read_ctrl_t;

  counter_t   [CacheWays-1:0] way_q;
  logic       [CacheWays-1:0] way_en;
  read_ctrl_t                 read_ctrl_d;
  read_ctrl_t                 read_ctrl_q;
  logic                       drain_copy_q;
  pair_data_t [   Copies-1:0] rdata;
  counter_t                   flush_data;
  pair_t                      update_pair;
  half_mask_t                 update_mask;
  pair_t                      flush_pair;
  half_mask_t                 flush_mask;

  logic       [   Copies-1:0] update_read;
  logic       [   Copies-1:0] drain_read;
  logic       [   Copies-1:0] update_write;
  logic       [   Copies-1:0] flush_write;
  logic       [   Copies-1:0] drain_write;

  logic       [   Copies-1:0] re;
  pair_t      [   Copies-1:0] raddr;
  logic       [   Copies-1:0] we;
  pair_t      [   Copies-1:0] waddr;
  half_mask_t [   Copies-1:0] wmask;
  pair_data_t [   Copies-1:0] wdata;

  function automatic pair_t pair_of(word_t word);
    return pair_t'({1'b0, word} >> 1);
  endfunction

  function automatic counter_t way_select(counter_t [CacheWays-1:0] ways, way_t way);
    counter_t data = ways[0];
    for (int w = 1; w < CacheWays; w++) begin
      if (way == way_t'(w)) begin
        data = ways[w];
      end
    end
    return data;
  endfunction

  // Cache data ways, each on its own gated clock
  for (genvar w = 0; w < CacheWays; w++) begin : g_way
    logic way_clk;

    assign way_en[w] = way_write_i && way_write_way_i == way_t'(w);

    tcms_clock_gate u_way_gate (
        .clk_i    (clk_i),
        .en_i     (way_en[w]),
        .test_en_i(test_en_i),
        .clk_o    (way_clk)
    );

    tcms_pipe_reg #(
        .T(counter_t)
    ) u_way (
        .clk_i(way_clk),
        .en_i (way_en[w]),
        .d_i  (way_write_data_i),
        .q_o  (way_q[w])
    );
  end

  // Hold the access for the R2 select
  assign read_ctrl_d = '{hit: hit_i, way: way_i, copy: copy_i, half: word_i[0]};

  tcms_pipe_reg #(
      .T(read_ctrl_t)
  ) u_read_ctrl (
      .clk_i(clk_i),
      .en_i (access_i),
      .d_i  (read_ctrl_d),
      .q_o  (read_ctrl_q)
  );

  tcms_pipe_reg #(
      .T(logic)
  ) u_drain_copy (
      .clk_i(clk_i),
      .en_i (drain_read_i),
      .d_i  (shadow_copy_i),
      .q_o  (drain_copy_q)
  );

  // Select the counter at R2
  assign way_data_o = way_select(way_q, read_ctrl_q.way);
  assign value_o = read_ctrl_q.hit ? way_data_o : rdata[read_ctrl_q.copy][read_ctrl_q.half];
  assign drain_rdata_o = rdata[drain_copy_q];

  // Locate the commit and flush writes
  assign update_pair = pair_of(macro_write_word_i);
  assign update_mask = macro_write_word_i[0] ? 2'b10 : 2'b01;
  assign flush_pair = pair_of(flush_i.word);
  assign flush_mask = flush_i.word[0] ? 2'b10 : 2'b01;
  assign flush_data = way_select(way_q, flush_i.way);

  // Route the ports of each copy
  for (genvar k = 0; k < Copies; k++) begin : g_copy
    assign update_read[k]  = read_i && copy_i == 1'(k);
    assign drain_read[k]   = drain_read_i && shadow_copy_i == 1'(k);
    assign update_write[k] = macro_write_i && macro_write_copy_i == 1'(k);
    assign flush_write[k]  = flush_i.valid && shadow_copy_i == 1'(k);
    assign drain_write[k]  = drain_write_i && shadow_copy_i == 1'(k);

    // Merge the exclusive sources of each port
    always_comb begin
      re[k] = update_read[k] || drain_read[k];
      raddr[k] = (update_read[k] ? pair_of(word_i) : '0) | (drain_read[k] ? drain_read_pair_i : '0);
    end

    always_comb begin
      we[k] = update_write[k] || flush_write[k] || drain_write[k];
      waddr[k] = (update_write[k] ? update_pair : '0) | (flush_write[k] ? flush_pair : '0)
                 | (drain_write[k] ? drain_write_pair_i : '0);
      wmask[k] = (update_write[k] ? update_mask : '0) | (flush_write[k] ? flush_mask : '0)
                 | (drain_write[k] ? drain_write_mask_i : '0);
      wdata[k] = (update_write[k] ? {Halves{macro_write_data_i}} : '0)
                 | (flush_write[k] ? {Halves{flush_data}} : '0);
    end

    tcms_ram_1r1w #(
        .Depth    (PairWords),
        .HalfWidth(CounterWidth)
    ) u_ram (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .re_i      (re[k]),
        .raddr_i   (raddr[k]),
        .rdata_o   (rdata[k]),
        .we_i      (we[k]),
        .waddr_i   (waddr[k]),
        .wmask_i   (wmask[k]),
        .wdata_i   (wdata[k]),
        .clr_i     (clear_i),
        .clr_addr_i(clear_addr_i)
    );

    // Port checks per copy
    `TCMS_ASSERT(OneReadPerCopy_A, !(update_read[k] && drain_read[k]))
    `TCMS_ASSERT(OneWritePerCopy_A, $onehot0({update_write[k], flush_write[k], drain_write[k]}))
  end

  // Access checks
  `TCMS_ASSERT(ReadNeedsAccess_A, read_i |-> access_i)
  `TCMS_ASSERT(HitNoRead_A, access_i && hit_i |-> !read_i)
  `TCMS_ASSERT(FlushNotDrain_A, flush_i.valid |-> !drain_read_i && !drain_write_i)
  `TCMS_ASSERT(
      ClearAlone_A,
      clear_i |-> !access_i && !way_write_i && !macro_write_i && !flush_i.valid && !drain_read_i && !drain_write_i)
  `TCMS_ASSERT(WayWriteKnown_A, way_write_i |-> !$isunknown(way_write_way_i))
  `TCMS_ASSERT(FlushWayKnown_A, flush_i.valid |-> !$isunknown(flush_data))

endmodule
