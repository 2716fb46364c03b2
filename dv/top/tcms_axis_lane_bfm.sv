// Update stream driver, one lane

module tcms_axis_lane_bfm #(
    parameter int unsigned Seed = 1
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    output logic         tvalid_o,
    input  logic         tready_i,
    output logic [127:0] tdata_o,
    output logic [ 15:0] tuser_o
);

  import tcms_top_tb_pkg::*;

  typedef struct packed {
    logic [127:0] key;
    logic [15:0]  weight;
  } item_t;

  item_t           items                 [$];
  int unsigned     gap_percent = 0;
  bit              offer_in_reset = 1'b0;
  bit              scramble_idle = 1'b0;
  longint unsigned sent = 0;
  tb_random        rng = new(Seed);
  bit              taken;
  item_t           item;

  initial begin
    tvalid_o = 1'b0;
    tdata_o  = '0;
    tuser_o  = '0;
  end

  function automatic void push(logic [127:0] key, logic [15:0] weight);
    items.push_back('{key: key, weight: weight});
  endfunction

  function automatic void drop_queued();
    items.delete();
  endfunction

  function automatic int unsigned queued();
    return items.size() + int'(tvalid_o);
  endfunction

  function automatic void set_seed(int unsigned seed);
    rng = new(seed);
  endfunction

  // Offer the next item after a transfer or an idle cycle
  always @(posedge clk_i) begin
    taken = tvalid_o && tready_i && rst_ni;
    if (taken) begin
      sent++;
    end
    if (!rst_ni && !offer_in_reset) begin
      tvalid_o <= 1'b0;
      scramble();
    end else if (!tvalid_o || taken) begin
      if (items.size() != 0 && !rng.chance(gap_percent)) begin
        item = items.pop_front();
        tvalid_o <= 1'b1;
        tdata_o  <= item.key;
        tuser_o  <= item.weight;
      end else begin
        tvalid_o <= 1'b0;
        scramble();
      end
    end
  end

  // Drive random data while not valid, which the block must ignore
  function automatic void scramble();
    if (scramble_idle) begin
      tdata_o <= rng.key();
      tuser_o <= 16'(rng.next());
    end
  endfunction

  // Keep an offered update stable until it is taken
  logic         offered_q = 1'b0;
  logic [143:0] offered_data_q;

  always @(posedge clk_i) begin
    if (rst_ni && offered_q && (tvalid_o !== 1'b1 || {tdata_o, tuser_o} !== offered_data_q)) begin
      $error("lane driver: offer changed before its transfer");
    end
    offered_q <= rst_ni && tvalid_o && !tready_i;
    offered_data_q <= {tdata_o, tuser_o};
  end

  OfferStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tvalid_o && !tready_i |=> tvalid_o && $stable({tdata_o, tuser_o}))
  else $error("lane driver: offer changed before its transfer (assertion)");

endmodule
