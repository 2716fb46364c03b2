// LPM route table

`include "tcms_assert.svh"

module tcms_lpm_route
  import tcms_lpm_cfg_pkg::*;
  import tcms_lpm_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          test_en_i,
    // Stage R
    input  route_req_t    req_i,
    // The node, direct and default fields of a write belong to other tables
    /* verilator lint_off UNUSEDSIGNAL */
    input  write_desc_t   write_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Cycle t + L, registered
    output route_result_t result_o
);

  localparam int unsigned EntryBits = RouteEntryHalves * HalfWidth;
  localparam int unsigned PadWidth = EntryBits - RouteEntryWidth;
  localparam int unsigned WordHalves = RouteColumns * ColumnHalves;

  typedef logic [ColumnHalves-1:0][HalfWidth-1:0] column_t;
  typedef logic [RouteEntryHalves-1:0][HalfWidth-1:0] entry_halves_t;
  typedef logic [WordHalves-1:0][HalfWidth-1:0] word_halves_t;
  typedef logic [Banks-1:0][RouteWays-1:0] ways_t;

  // What stage T keeps of a lookup or probe
  typedef struct packed {
    logic           read;
    key_t           prefix;
    length_t        length;
    default_route_t default_route;
  } lookup_t;

  // Result fields behind the kind
  typedef struct packed {
    logic       hit;
    logic       is_default;
    length_t    length;
    next_hop_t  next_hop;
    ways_t      ways_valid;
    logic       hit_bank;
    route_way_t hit_way;
  } result_payload_t;

  // Stage R
  logic                                            reads_table;
  logic                                            read;
  logic                                            write;
  logic                                            clear;
  entry_halves_t                                   write_entry;
  word_halves_t                                    write_word;
  logic            [WordHalves-1:0]                write_halves;
  word_halves_t    [     Banks-1:0]                read_word;

  // Stage T
  op_kind_e                                        kind_t_q;
  logic                                            lookup_load;
  logic                                            lookup_clk;
  lookup_t                                         lookup_d;
  lookup_t                                         lookup_q;
  route_entry_t    [     Banks-1:0][RouteWays-1:0] entries;
  ways_t                                           way_valid;
  ways_t                                           way_match;
  logic                                            found;
  next_hop_t                                       found_next_hop;
  logic                                            found_bank;
  route_way_t                                      found_way;
  result_payload_t                                 result_d;

  // Result register
  op_kind_e                                        result_kind_q;
  logic                                            result_load;
  logic                                            result_clk;
  result_payload_t                                 result_q;

  // Decode the op in R
  assign reads_table = req_i.kind inside {OP_LOOKUP, OP_CMD_LOOKUP, OP_PROBE};
  assign read = reads_table && req_i.read;
  assign write = req_i.kind == OP_WRITE && write_i.route_we;
  assign clear = req_i.kind == OP_CLEAR;

  // Place the new entry on every way's halves and mask all but its own way
  assign write_entry = EntryBits'(write_i.route_entry);

  for (genvar h = 0; h < WordHalves; h++) begin : g_write_half
    localparam int unsigned Way = h / RouteEntryHalves;
    localparam int unsigned Part = h % RouteEntryHalves;

    assign write_word[h] = write_entry[Part];

    if (Way < RouteWays) begin : g_way
      assign write_halves[h] = write && write_i.route_way == route_way_t'(Way);
    end else begin : g_spare
      assign write_halves[h] = 1'b0;
    end
  end

  // Route banks
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic bank_write;

    assign bank_write = write_i.route_bank == 1'(b);

    for (genvar c = 0; c < RouteColumns; c++) begin : g_column
      logic    [ColumnHalves-1:0] column_mask;
      column_t                    column_rdata;

      assign column_mask = bank_write ? write_halves[c*ColumnHalves+:ColumnHalves] : '0;

      tcms_ram_1r1w #(
          .Depth    (RouteBuckets),
          .HalfWidth(HalfWidth)
      ) u_ram (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .re_i      (read),
          .raddr_i   (req_i.bucket[b]),
          .rdata_o   (column_rdata),
          .we_i      (column_mask != '0),
          .waddr_i   (req_i.bucket[b]),
          .wmask_i   (column_mask),
          .wdata_i   (write_word[c*ColumnHalves+:ColumnHalves]),
          .clr_i     (clear),
          .clr_addr_i(req_i.row)
      );

      assign read_word[b][c*ColumnHalves+:ColumnHalves] = column_rdata;
    end
  end

  // Keep what T needs of a lookup or probe
  assign lookup_load = reads_table;
  assign lookup_d = '{
          read: req_i.read,
          prefix: req_i.prefix,
          length: req_i.length,
          default_route: req_i.default_route
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_t_q <= OP_NONE;
    end else begin
      kind_t_q <= req_i.kind;
    end
  end

  tcms_clock_gate u_lookup_gate (
      .clk_i    (clk_i),
      .en_i     (lookup_load),
      .test_en_i(test_en_i),
      .clk_o    (lookup_clk)
  );

  tcms_pipe_reg #(
      .T(lookup_t)
  ) u_lookup (
      .clk_i(lookup_clk),
      .en_i (lookup_load),
      .d_i  (lookup_d),
      .q_o  (lookup_q)
  );

  // Unpack every way of both buckets
  for (genvar b = 0; b < Banks; b++) begin : g_entry_bank
    for (genvar w = 0; w < RouteWays; w++) begin : g_entry_way
      entry_halves_t                 way_halves;
      logic          [EntryBits-1:0] way_bits;

      assign way_halves = read_word[b][w*RouteEntryHalves+:RouteEntryHalves];
      assign way_bits = way_halves;
      assign entries[b][w] = way_bits[RouteEntryWidth-1:0];
      assign way_valid[b][w] = entries[b][w].valid;
      assign way_match[b][w] = entries[b][w].valid
                               && entries[b][w].prefix == lookup_q.prefix
                               && entries[b][w].length == lookup_q.length;

      // Entries are written zero-extended, so the spare bits of a way read 0
      if (PadWidth > 0) begin : g_pad
        `TCMS_ASSERT(PadZero_A,
                     kind_t_q inside {OP_LOOKUP, OP_CMD_LOOKUP, OP_PROBE} &&
                     lookup_q.read |-> way_bits[EntryBits-1:RouteEntryWidth] == '0)
      end
    end
  end

  // Pick the one matching way
  assign found = way_match != '0;

  always_comb begin
    found_next_hop = '0;
    found_bank     = 1'b0;
    found_way      = '0;
    for (int b = 0; b < Banks; b++) begin
      for (int w = 0; w < RouteWays; w++) begin
        if (way_match[b][w]) begin
          found_next_hop = found_next_hop | entries[b][w].next_hop;
          found_bank     = found_bank | 1'(b);
          found_way      = found_way | route_way_t'(w);
        end
      end
    end
  end

  // Build the result of the op in T
  always_comb begin
    result_d = '0;
    case (kind_t_q)
      OP_LOOKUP, OP_CMD_LOOKUP: begin
        if (lookup_q.read) begin
          result_d.hit      = 1'b1;
          result_d.length   = lookup_q.length;
          result_d.next_hop = found_next_hop;
        end else if (lookup_q.default_route.valid) begin
          result_d.hit        = 1'b1;
          result_d.is_default = 1'b1;
          result_d.next_hop   = lookup_q.default_route.next_hop;
        end
      end
      OP_PROBE: begin
        if (lookup_q.length != '0) begin
          result_d.hit        = found;
          result_d.length     = lookup_q.length;
          result_d.next_hop   = found_next_hop;
          result_d.ways_valid = way_valid;
          result_d.hit_bank   = found_bank;
          result_d.hit_way    = found_way;
        end else begin
          result_d.hit        = lookup_q.default_route.valid;
          result_d.is_default = 1'b1;
          result_d.next_hop   = lookup_q.default_route.next_hop;
        end
      end
      default: begin
      end
    endcase
  end

  // Register the result
  assign result_load = kind_t_q != OP_NONE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_kind_q <= OP_NONE;
    end else begin
      result_kind_q <= kind_t_q;
    end
  end

  tcms_clock_gate u_result_gate (
      .clk_i    (clk_i),
      .en_i     (result_load),
      .test_en_i(test_en_i),
      .clk_o    (result_clk)
  );

  tcms_pipe_reg #(
      .T(result_payload_t)
  ) u_result (
      .clk_i(result_clk),
      .en_i (result_load),
      .d_i  (result_d),
      .q_o  (result_q)
  );

  assign result_o = '{
          kind: result_kind_q,
          hit: result_q.hit,
          is_default: result_q.is_default,
          length: result_q.length,
          next_hop: result_q.next_hop,
          ways_valid: result_q.ways_valid,
          hit_bank: result_q.hit_bank,
          hit_way: result_q.hit_way
      };

  // Requests in R
  `TCMS_ASSERT_KNOWN(KindKnown_A, req_i.kind)
  `TCMS_ASSERT(ReadKnown_A, reads_table |-> !$isunknown(req_i.read))
  `TCMS_ASSERT(WriteKnown_A, req_i.kind == OP_WRITE |-> !$isunknown(write_i.route_we))
  `TCMS_ASSERT(ProbeReads_A, req_i.kind == OP_PROBE && req_i.length != '0 |-> req_i.read)
  `TCMS_ASSERT(ClearRowRange_A, clear |-> int'(req_i.row) < ClearRows)
  `TCMS_ASSERT(WriteWayRange_A, write |-> int'(write_i.route_way) < RouteWays)
  `TCMS_ASSERT(
      WriteEntryMasked_A,
      write && write_i.route_entry.valid |-> write_i.route_entry.length != '0 && write_i.route_entry.prefix == key_mask(
      write_i.route_entry.prefix, write_i.route_entry.length))

  // Compares in T
  `TCMS_ASSERT(OneWayMatches_A,
               kind_t_q inside {OP_LOOKUP, OP_CMD_LOOKUP, OP_PROBE} && lookup_q.read |-> $onehot0
               (way_match))
  `TCMS_ASSERT(MatchedLevelFindsRoute_A,
               kind_t_q inside {OP_LOOKUP, OP_CMD_LOOKUP} && lookup_q.read |-> found)
  `TCMS_ASSERT_KNOWN(ResultKindKnown_A, result_o.kind)

  `TCMS_COVER(LookupHitBank1_C, kind_t_q == OP_LOOKUP && lookup_q.read && found_bank)
  `TCMS_COVER(LookupDefault_C,
              kind_t_q == OP_LOOKUP && !lookup_q.read && lookup_q.default_route.valid)
  `TCMS_COVER(ProbeFound_C, kind_t_q == OP_PROBE && lookup_q.length != '0 && found)
  `TCMS_COVER(ProbeMissed_C, kind_t_q == OP_PROBE && lookup_q.length != '0 && !found)
  `TCMS_COVER(RouteWrite_C, write)
  `TCMS_COVER(RouteClear_C, clear)

endmodule
