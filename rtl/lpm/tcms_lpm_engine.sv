// LPM command engine

`include "tcms_assert.svh"

module tcms_lpm_engine
  import tcms_lpm_cfg_pkg::*;
  import tcms_lpm_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          test_en_i,
    // Commands and status
    input  cmd_t                          cmd_i,
    input  level_range_t   [  Levels-1:0] ranges_i,
    output logic                          ready_o,
    output logic                          busy_o,
    output result_t                       result_o,
    output logic                          done_o,
    output logic                          full_o,
    output logic                          not_found_o,
    output logic                          bubble_o,
    // Ops into the pipeline
    input  logic                          accept_i,
    output logic                          op_valid_o,
    output op_t                           op_o,
    output logic                          hold_o,
    output write_desc_t                   write_o,
    // Probe results
    // Only the op kinds, the clear row and the stem segments are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_t                           op_h_i,
    input  level_hash_t    [  Levels-1:0] hash_h_i,
    input  op_t                           op_p_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  node_probe_t                   node_probe_i,
    input  bitmap_t                       direct_probe_i,
    input  route_result_t                 route_result_i,
    // Table state
    output logic           [  Levels-1:0] level_active_o,
    output node_count_t    [  Levels-1:0] node_counts_o,
    output segment_count_t [Segments-1:0] segment_counts_o,
    output route_count_t                  route_count_o,
    output logic                          default_set_o
);

  localparam int unsigned RouteFillWidth = $clog2(RouteWays + 1);
  localparam int unsigned NodeFillWidth = $clog2(SegmentWays + 1);
  localparam int unsigned SegmentEntries = Banks * SegmentBuckets * SegmentWays;
  localparam int unsigned RouteEntries = Banks * RouteBuckets * RouteWays;
  localparam int unsigned LastRow = ClearRows - 1;
  localparam int unsigned LastDrain = Latency - 1;
  // Signed copy, so the direct-level compare stays legal when there are none
  localparam int DirectCount = DirectLevels;

  typedef logic [RouteWays-1:0] route_ways_t;
  typedef logic [SegmentWays-1:0] node_ways_t;
  typedef logic [RouteFillWidth-1:0] route_fill_t;
  typedef logic [NodeFillWidth-1:0] node_fill_t;

  typedef enum logic [2:0] {
    ST_IDLE        = 3'd0,
    ST_CLEAR_WAIT  = 3'd1,
    ST_CLEAR_ROWS  = 3'd2,
    ST_CLEAR_DRAIN = 3'd3,
    ST_OFFER       = 3'd4,
    ST_FLIGHT      = 3'd5
  } state_e;

  // Change of a count by a write
  typedef enum logic [1:0] {
    STEP_NONE = 2'd0,
    STEP_UP   = 2'd1,
    STEP_DOWN = 2'd2
  } step_e;

  // Operands of a route command
  typedef struct packed {
    key_t      key;
    length_t   length;
    next_hop_t next_hop;
  } operands_t;

  // Write of a command and the next hop that its result reports
  typedef struct packed {
    write_desc_t write;
    next_hop_t   result_hop;
  } payload_t;

  // Count the valid ways of a bucket
  function automatic route_fill_t route_fill(route_ways_t ways);
    route_fill_t fill;
    fill = '0;
    for (int unsigned w = 0; w < RouteWays; w++) begin
      fill = fill + route_fill_t'(ways[w]);
    end
    return fill;
  endfunction

  function automatic node_fill_t node_fill(node_ways_t ways);
    node_fill_t fill;
    fill = '0;
    for (int unsigned w = 0; w < SegmentWays; w++) begin
      fill = fill + node_fill_t'(ways[w]);
    end
    return fill;
  endfunction

  // Find the lowest free way of a bucket
  function automatic route_way_t route_free_way(route_ways_t ways);
    route_way_t way;
    way = '0;
    for (int w = RouteWays - 1; w >= 0; w--) begin
      if (!ways[w]) begin
        way = route_way_t'(w);
      end
    end
    return way;
  endfunction

  function automatic seg_way_t node_free_way(node_ways_t ways);
    seg_way_t way;
    way = '0;
    for (int w = SegmentWays - 1; w >= 0; w--) begin
      if (!ways[w]) begin
        way = seg_way_t'(w);
      end
    end
    return way;
  endfunction

  function automatic logic level_is_direct(level_t level);
    return int'(level) < DirectCount;
  endfunction

  // Most nodes that a level can hold
  function automatic int unsigned level_capacity(level_t level);
    int unsigned capacity;
    capacity = (1 << NodeCountWidth) - 1;
    if (level_is_direct(level)) begin
      capacity = 1 << (LevelSpan * int'(level));
    end
    return capacity;
  endfunction

  // Command control
  logic                          start;
  logic                          start_clear;
  logic                          start_route;
  state_e                        state_q;
  state_e                        state_d;
  cmd_op_e                       cmd_op_q;
  op_kind_e                      kind_q;
  op_kind_e                      kind_d;
  update_wait_t                  limit_q;
  update_wait_t                  wait_q;
  update_wait_t                  wait_d;
  row_t                          row_q;
  row_t                          row_d;
  logic                          busy_q;
  logic                          ready_q;
  logic                          bubble_q;

  // Slots
  logic                          offer;
  logic                          clearing;
  logic                          enter;
  logic                          waited;
  logic                          last_row;
  logic                          drained;
  logic                          result_back;
  logic                          decide;
  logic                          write_next;
  logic                          route_done;
  logic                          clear_done;
  logic                          complete;

  // Operands
  logic                          command_clk;
  operands_t                     operands_d;
  operands_t                     operands_q;
  logic                          default_route;
  level_t                        level;
  logic           [  Levels-1:0] level_select;
  logic                          level_active;
  range_field_t                  level_segments;
  segment_t                      level_segment;
  logic                          direct_level;
  logic                          hashed_level;

  // Probe captures
  logic                          capture_segment;
  logic                          capture_node;
  logic                          capture_direct;
  logic                          probe_en;
  logic                          probe_clk;
  segment_t                      segment_q;
  node_probe_t                   node_d;
  node_probe_t                   node_q;
  bitmap_t                       direct_d;
  bitmap_t                       direct_q;

  // Decision
  logic                          route_found;
  route_fill_t    [   Banks-1:0] route_fills;
  logic                          route_bank;
  logic                          route_full;
  route_way_t                    route_way;
  logic                          node_found;
  node_fill_t     [   Banks-1:0] node_fills;
  logic                          node_bank;
  logic                          node_full;
  seg_way_t                      node_way;
  logic                          no_segments;
  bitmap_t                       route_bit;
  bitmap_t                       old_bitmap;
  bitmap_t                       new_bitmap;
  logic                          node_added;
  logic                          insert_full;
  result_code_e                  code;
  logic                          write_route;
  logic                          write_node;
  logic                          write_direct;
  logic                          write_default;
  step_e                         route_step;
  step_e                         node_step;
  payload_t                      payload_d;

  // Write and result
  result_code_e                  code_q;
  step_e                         route_step_q;
  step_e                         node_step_q;
  logic                          write_live_q;
  logic                          write_en;
  logic                          write_clk;
  payload_t                      payload_q;
  result_code_e                  final_code;
  next_hop_t                     final_hop;
  result_t                       result_d;
  result_t                       result_q;

  // Counts
  logic                          count_update;
  logic                          count_clear;
  logic                          count_en;
  logic                          count_clk;
  node_count_t                   level_count;
  node_count_t                   level_count_next;
  segment_count_t                segment_count;
  segment_count_t                segment_count_next;
  route_count_t                  route_count_next;
  node_count_t    [  Levels-1:0] node_counts_q;
  segment_count_t [Segments-1:0] segment_counts_q;
  route_count_t                  route_count_q;
  logic                          default_set_q;

  `TCMS_ASSERT_INIT(RowsFitRow_A, ClearRows >= 1 && ClearRows <= (1 << RowWidth))
  `TCMS_ASSERT_INIT(DrainFitsRow_A, Latency >= 2 && Latency <= (1 << RowWidth))
  `TCMS_ASSERT_INIT(SegmentsFitIndex_A, Segments == (1 << SegmentWidth))
  `TCMS_ASSERT_INIT(
      EntriesFitCounts_A,
      SegmentEntries < (1 << SegmentCountWidth) && RouteEntries < (1 << RouteCountWidth))

  // Decode the command
  assign start = cmd_i.valid
      && cmd_i.op inside {CMD_INSERT, CMD_DELETE, CMD_FIND, CMD_LOOKUP, CMD_CLEAR};
  assign start_clear = cmd_i.valid && cmd_i.op == CMD_CLEAR;
  assign start_route = start && !start_clear;

  // Offer the pending op or the next clear row
  assign offer = state_q == ST_OFFER;
  assign clearing = state_q == ST_CLEAR_ROWS;
  assign enter = offer && !accept_i;
  assign last_row = row_q == row_t'(LastRow);
  assign drained = row_q == row_t'(LastDrain);

  // Take a bubble once the pending op has been passed over for the command's
  // own wait
  assign waited = wait_q >= limit_q;

  assign hold_o = (offer && accept_i && waited)
      || state_q == ST_CLEAR_WAIT
      || (clearing && !last_row);

  // Watch for the result of the op in flight
  assign result_back = state_q == ST_FLIGHT && route_result_i.kind == kind_q;
  assign decide = result_back && kind_q == OP_PROBE;
  assign write_next = decide && (write_route || write_default);
  assign route_done = result_back && !write_next;
  assign clear_done = state_q == ST_CLEAR_DRAIN && drained;

  // The sweep after reset ends with ready, a clear command with its result
  assign complete = route_done || (clear_done && ready_q);

  // Step through the command
  always_comb begin
    state_d = state_q;
    kind_d  = kind_q;
    wait_d  = wait_q;
    row_d   = row_q;
    unique case (state_q)
      ST_IDLE: begin
        if (start_clear) begin
          state_d = ST_CLEAR_WAIT;
        end else if (start_route) begin
          state_d = ST_OFFER;
          kind_d  = (cmd_i.op == CMD_LOOKUP) ? OP_CMD_LOOKUP : OP_PROBE;
        end
      end
      ST_CLEAR_WAIT: begin
        state_d = ST_CLEAR_ROWS;
      end
      ST_CLEAR_ROWS: begin
        row_d = row_q + row_t'(1);
        if (last_row) begin
          state_d = ST_CLEAR_DRAIN;
          row_d   = '0;
        end
      end
      ST_CLEAR_DRAIN: begin
        row_d = row_q + row_t'(1);
        if (drained) begin
          state_d = ST_IDLE;
          row_d   = '0;
        end
      end
      ST_OFFER: begin
        if (enter) begin
          state_d = ST_FLIGHT;
          wait_d  = '0;
        end else if (!waited) begin
          wait_d = wait_q + update_wait_t'(1);
        end
      end
      ST_FLIGHT: begin
        if (write_next) begin
          state_d = ST_OFFER;
          kind_d  = OP_WRITE;
        end else if (result_back) begin
          state_d = ST_IDLE;
        end
      end
      default: begin
        state_d = ST_IDLE;
      end
    endcase
  end

  // Start with the sweep, which the first edge after reset sets going
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_CLEAR_WAIT;
      kind_q  <= OP_NONE;
      wait_q  <= '0;
      row_q   <= '0;
    end else begin
      state_q <= state_d;
      kind_q  <= kind_d;
      wait_q  <= wait_d;
      row_q   <= row_d;
    end
  end

  // Keep the command, busy, ready and the bubble
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_op_q <= CMD_NONE;
      limit_q  <= '0;
      busy_q   <= 1'b0;
      ready_q  <= 1'b0;
      bubble_q <= 1'b0;
    end else begin
      if (start_route) begin
        cmd_op_q <= cmd_i.op;
        limit_q  <= cmd_i.update_wait;
      end
      if (start) begin
        busy_q <= 1'b1;
      end else if (complete) begin
        busy_q <= 1'b0;
      end
      if (clear_done) begin
        ready_q <= 1'b1;
      end
      bubble_q <= offer && accept_i && waited;
    end
  end

  // Hold the operands on a gated clock
  assign operands_d = '{key: cmd_i.key, length: cmd_i.length, next_hop: cmd_i.next_hop};

  tcms_clock_gate u_command_gate (
      .clk_i    (clk_i),
      .en_i     (start_route),
      .test_en_i(test_en_i),
      .clk_o    (command_clk)
  );

  tcms_pipe_reg #(
      .T(operands_t)
  ) u_operands (
      .clk_i(command_clk),
      .en_i (start_route),
      .d_i  (operands_d),
      .q_o  (operands_q)
  );

  // Drive the offered op
  always_comb begin
    op_o = '0;
    if (offer) begin
      op_o.kind = kind_q;
      op_o.key  = operands_q.key;
      if (kind_q != OP_CMD_LOOKUP) begin
        op_o.length = operands_q.length;
      end
    end else if (clearing) begin
      op_o.kind = OP_CLEAR;
      op_o.row  = row_q;
    end
  end

  assign op_valid_o = offer || clearing;

  // Find the level of the route
  assign default_route = operands_q.length == '0;
  assign level = default_route ? '0 : length_level(operands_q.length);
  assign direct_level = !default_route && level_is_direct(level);
  assign hashed_level = !default_route && !level_is_direct(level);

  // Select the level's flag, range, hash and count by matching every index,
  // because a level number can pass the end of a build with three levels.
  for (genvar j = 0; j < Levels; j++) begin : g_select
    assign level_select[j] = level == level_t'(j);
  end

  always_comb begin
    level_active   = 1'b0;
    level_segments = '0;
    level_segment  = '0;
    level_count    = '0;
    for (int j = 0; j < Levels; j++) begin
      if (level_select[j]) begin
        level_active   = level_active_o[j];
        level_segments = ranges_i[j].count;
        level_segment  = hash_h_i[j].segment;
        level_count    = node_counts_q[j];
      end
    end
  end

  // Capture what the probe read. A level that holds no nodes was not read,
  // so its buckets count as empty.
  assign capture_segment = op_h_i.kind == OP_PROBE && hashed_level;
  assign capture_node = op_p_i.kind == OP_PROBE && hashed_level;
  assign capture_direct = op_p_i.kind == OP_PROBE && direct_level;
  assign probe_en = capture_segment || capture_node || capture_direct;

  assign node_d = level_active ? node_probe_i : '0;
  assign direct_d = level_active ? direct_probe_i : '0;

  tcms_clock_gate u_probe_gate (
      .clk_i    (clk_i),
      .en_i     (probe_en),
      .test_en_i(test_en_i),
      .clk_o    (probe_clk)
  );

  tcms_pipe_reg #(
      .T(segment_t)
  ) u_segment (
      .clk_i(probe_clk),
      .en_i (capture_segment),
      .d_i  (level_segment),
      .q_o  (segment_q)
  );

  tcms_pipe_reg #(
      .T(node_probe_t)
  ) u_node (
      .clk_i(probe_clk),
      .en_i (capture_node),
      .d_i  (node_d),
      .q_o  (node_q)
  );

  tcms_pipe_reg #(
      .T(bitmap_t)
  ) u_direct (
      .clk_i(probe_clk),
      .en_i (capture_direct),
      .d_i  (direct_d),
      .q_o  (direct_q)
  );

  // Pick the route's bucket, the emptier one and bank 0 on a tie
  assign route_found = route_result_i.hit;
  assign route_fills[0] = route_fill(route_result_i.ways_valid[0]);
  assign route_fills[1] = route_fill(route_result_i.ways_valid[1]);
  assign route_bank = route_fills[1] < route_fills[0];
  assign route_full = &route_result_i.ways_valid;
  assign route_way = route_free_way(route_result_i.ways_valid[route_bank]);

  // Pick the node's bucket by the same rule. The node capture loads only for
  // hashed levels, so it is ignored for the others.
  assign node_found = hashed_level && node_q.hit;
  assign node_fills[0] = node_fill(node_q.ways_valid[0]);
  assign node_fills[1] = node_fill(node_q.ways_valid[1]);
  assign node_bank = node_fills[1] < node_fills[0];
  assign node_full = &node_q.ways_valid;
  assign node_way = node_free_way(node_q.ways_valid[node_bank]);
  assign no_segments = level_segments == '0;

  // Set or clear the route's bitmap bit
  assign route_bit = bitmap_t'(1) << bitmap_bit(
      length_offset(operands_q.length), key_nibble(operands_q.key, level)
  );

  always_comb begin
    old_bitmap = '0;
    if (direct_level) begin
      old_bitmap = direct_q;
    end else if (node_found) begin
      old_bitmap = node_q.bitmap;
    end
  end

  assign new_bitmap = (cmd_op_q == CMD_INSERT)
      ? (old_bitmap | route_bit)
      : (old_bitmap & ~route_bit);
  assign node_added = direct_level ? (old_bitmap == '0) : !node_found;

  // Refuse a new route without a free way for its entry or its node
  assign insert_full = !default_route && (route_full
      || (hashed_level && !node_found && (no_segments || node_full)));

  // Decide the outcome at the probe's result
  always_comb begin
    code          = RES_NOT_FOUND;
    write_route   = 1'b0;
    write_node    = 1'b0;
    write_direct  = 1'b0;
    write_default = 1'b0;
    route_step    = STEP_NONE;
    node_step     = STEP_NONE;
    unique case (cmd_op_q)
      CMD_INSERT: begin
        if (route_found) begin
          code = RES_REPLACED;
        end else if (insert_full) begin
          code = RES_FULL;
        end else begin
          code = RES_ADDED;
        end
        if (default_route) begin
          write_default = 1'b1;
        end else if (route_found) begin
          write_route = 1'b1;
        end else if (!insert_full) begin
          write_route  = 1'b1;
          write_node   = hashed_level;
          write_direct = direct_level;
          route_step   = STEP_UP;
          node_step    = node_added ? STEP_UP : STEP_NONE;
        end
      end
      CMD_DELETE: begin
        if (route_found) begin
          code = RES_DELETED;
          if (default_route) begin
            write_default = 1'b1;
          end else begin
            write_route  = 1'b1;
            write_node   = hashed_level;
            write_direct = direct_level;
            route_step   = STEP_DOWN;
            node_step    = (new_bitmap == '0) ? STEP_DOWN : STEP_NONE;
          end
        end
      end
      CMD_FIND: begin
        code = route_found ? RES_FOUND : RES_NOT_FOUND;
      end
      default: begin
      end
    endcase
  end

  // Build the words of the write. A deleted route and an emptied node are
  // written as all zeros.
  always_comb begin
    payload_d               = '0;
    payload_d.result_hop    = route_result_i.next_hop;
    payload_d.write.node_we = write_node;
    if (hashed_level) begin
      payload_d.write.node_bank = node_found ? node_q.hit_bank : node_bank;
      payload_d.write.node_way  = node_found ? node_q.hit_way : node_way;
    end
    payload_d.write.direct_we     = write_direct;
    payload_d.write.direct_bitmap = new_bitmap;
    payload_d.write.default_we    = write_default;
    payload_d.write.route_we      = write_route;
    payload_d.write.route_bank    = route_found ? route_result_i.hit_bank : route_bank;
    payload_d.write.route_way     = route_found ? route_result_i.hit_way : route_way;
    if (new_bitmap != '0) begin
      payload_d.write.node_entry.valid  = 1'b1;
      payload_d.write.node_entry.stem   = key_stem(operands_q.key, level);
      payload_d.write.node_entry.bitmap = new_bitmap;
    end
    if (cmd_op_q == CMD_INSERT) begin
      payload_d.write.default_route.valid    = 1'b1;
      payload_d.write.default_route.next_hop = operands_q.next_hop;
      payload_d.write.route_entry.valid      = 1'b1;
      payload_d.write.route_entry.prefix     = key_mask(operands_q.key, operands_q.length);
      payload_d.write.route_entry.length     = operands_q.length;
      payload_d.write.route_entry.next_hop   = operands_q.next_hop;
    end
  end

  // Keep the outcome and the count steps until the write is done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_q       <= RES_NONE;
      route_step_q <= STEP_NONE;
      node_step_q  <= STEP_NONE;
      write_live_q <= 1'b0;
    end else begin
      if (decide) begin
        code_q       <= code;
        route_step_q <= route_step;
        node_step_q  <= node_step;
      end
      if (write_next) begin
        write_live_q <= 1'b1;
      end else if (route_done) begin
        write_live_q <= 1'b0;
      end
    end
  end

  // Build the result of the completing command
  assign final_code = (kind_q == OP_WRITE) ? code_q : code;
  assign final_hop  = (kind_q == OP_WRITE) ? payload_q.result_hop : route_result_i.next_hop;

  always_comb begin
    result_d = '0;
    if (clear_done) begin
      result_d.code = RES_DONE;
    end else if (kind_q == OP_CMD_LOOKUP) begin
      result_d.code       = RES_DONE;
      result_d.hit        = route_result_i.hit;
      result_d.is_default = route_result_i.is_default;
      result_d.length     = route_result_i.length;
      result_d.next_hop   = route_result_i.next_hop;
    end else begin
      result_d.code = final_code;
      if (final_code inside {RES_REPLACED, RES_DELETED, RES_FOUND}) begin
        result_d.hit      = 1'b1;
        result_d.length   = operands_q.length;
        result_d.next_hop = final_hop;
      end
    end
  end

  // Hold the write and the result on a gated clock
  assign write_en = write_next || complete;

  tcms_clock_gate u_write_gate (
      .clk_i    (clk_i),
      .en_i     (write_en),
      .test_en_i(test_en_i),
      .clk_o    (write_clk)
  );

  tcms_pipe_reg #(
      .T(payload_t)
  ) u_payload (
      .clk_i(write_clk),
      .en_i (write_next),
      .d_i  (payload_d),
      .q_o  (payload_q)
  );

  always_ff @(posedge write_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else if (complete) begin
      result_q <= result_d;
    end
  end

  // Drive the write, with its enables only while it is live
  always_comb begin
    write_o            = payload_q.write;
    write_o.node_we    = payload_q.write.node_we && write_live_q;
    write_o.direct_we  = payload_q.write.direct_we && write_live_q;
    write_o.default_we = payload_q.write.default_we && write_live_q;
    write_o.route_we   = payload_q.write.route_we && write_live_q;
  end

  // Step the counts when the write is in H, or zero them at the first clear row
  assign count_update = op_h_i.kind == OP_WRITE;
  assign count_clear = op_h_i.kind == OP_CLEAR && op_h_i.row == '0;
  assign count_en = count_update || count_clear;

  assign segment_count = segment_counts_q[segment_q];

  always_comb begin
    level_count_next   = level_count;
    segment_count_next = segment_count;
    route_count_next   = route_count_q;
    unique case (node_step_q)
      STEP_UP: begin
        level_count_next   = level_count + node_count_t'(1);
        segment_count_next = segment_count + segment_count_t'(1);
      end
      STEP_DOWN: begin
        level_count_next   = level_count - node_count_t'(1);
        segment_count_next = segment_count - segment_count_t'(1);
      end
      default: begin
      end
    endcase
    unique case (route_step_q)
      STEP_UP: begin
        route_count_next = route_count_q + route_count_t'(1);
      end
      STEP_DOWN: begin
        route_count_next = route_count_q - route_count_t'(1);
      end
      default: begin
      end
    endcase
  end

  tcms_clock_gate u_count_gate (
      .clk_i    (clk_i),
      .en_i     (count_en),
      .test_en_i(test_en_i),
      .clk_o    (count_clk)
  );

  always_ff @(posedge count_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      node_counts_q    <= '0;
      segment_counts_q <= '0;
      route_count_q    <= '0;
      default_set_q    <= 1'b0;
    end else if (count_clear) begin
      node_counts_q    <= '0;
      segment_counts_q <= '0;
      route_count_q    <= '0;
      default_set_q    <= 1'b0;
    end else if (count_update) begin
      for (int j = 0; j < Levels; j++) begin
        if (level_select[j]) begin
          node_counts_q[j] <= level_count_next;
        end
      end
      if (hashed_level) begin
        segment_counts_q[segment_q] <= segment_count_next;
      end
      route_count_q <= route_count_next;
      if (write_o.default_we) begin
        default_set_q <= write_o.default_route.valid;
      end
    end
  end

  // Flag every level that holds nodes
  for (genvar j = 0; j < Levels; j++) begin : g_active
    assign level_active_o[j] = node_counts_q[j] != '0;
  end

  assign node_counts_o    = node_counts_q;
  assign segment_counts_o = segment_counts_q;
  assign route_count_o    = route_count_q;
  assign default_set_o    = default_set_q;

  assign ready_o          = ready_q;
  assign busy_o           = busy_q;
  assign result_o         = result_q;
  assign done_o           = complete;
  assign full_o           = decide && code == RES_FULL;
  assign not_found_o      = decide && code == RES_NOT_FOUND;
  assign bubble_o         = bubble_q;

  // Command checks
  `TCMS_ASSERT(OneCommand_A, cmd_i.valid && cmd_i.op != CMD_NONE |-> ready_q && !busy_q)
  `TCMS_ASSERT(KnownCommand_A, cmd_i.valid |-> start || cmd_i.op == CMD_NONE)
  `TCMS_ASSERT(LengthInRange_A,
               start_route && cmd_i.op != CMD_LOOKUP |-> int'(cmd_i.length) <= KeyWidth)
  `TCMS_ASSERT(StartWhenIdle_A, start |-> state_q == ST_IDLE)
  `TCMS_ASSERT(BusyWithOps_A, state_q inside {ST_OFFER, ST_FLIGHT} |-> busy_q)
  `TCMS_ASSERT(WaitOnlyPending_A, state_q != ST_OFFER |-> wait_q == '0)
  `TCMS_ASSERT(ReadyHeld_A, ready_q |=> ready_q)

  // Slot checks
  `TCMS_ASSERT(HoldForOpOrClear_A,
               hold_o |-> (offer && !enter) || state_q inside {ST_CLEAR_WAIT, ST_CLEAR_ROWS})
  `TCMS_ASSERT(HoldEmptiesSlot_A, hold_o |=> !accept_i)
  `TCMS_ASSERT(ClearRowEnters_A, clearing |-> !accept_i)
  `TCMS_ASSERT(BubbleEnters_A, bubble_q |-> enter)
  `TCMS_ASSERT(WaitBounded_A, offer |-> wait_q <= limit_q)

  // Write checks
  `TCMS_ASSERT(WriteAfterDecision_A, offer && kind_q == OP_WRITE |-> write_live_q)
  `TCMS_ASSERT(WriteSteady_A, write_live_q && $past(write_live_q) |-> $stable(write_o))
  `TCMS_ASSERT(WriteHasRoute_A,
               write_live_q |-> payload_q.write.route_we || payload_q.write.default_we)
  `TCMS_ASSERT(WriteFromEngine_A, count_update |-> write_live_q)
  `TCMS_ASSERT(WriteKnown_A, write_live_q |-> !$isunknown(write_o))

  // Decision checks
  `TCMS_ASSERT(DeleteFindsNode_A,
               decide && cmd_op_q == CMD_DELETE && route_found && hashed_level |-> node_found)
  `TCMS_ASSERT(StoredRouteHasBit_A,
               decide && route_found && !default_route |-> (old_bitmap & route_bit) != '0)
  `TCMS_ASSERT(NewRouteHasNoBit_A,
               decide && !route_found && !default_route |-> (old_bitmap & route_bit) == '0)
  `TCMS_ASSERT(FoundNodeNotEmpty_A, decide && hashed_level && node_found |-> node_q.bitmap != '0)
  `TCMS_ASSERT(ProbeLevelInRange_A, decide && !default_route |-> int'(level) < Levels)

  `TCMS_ASSERT_KNOWN(HoldKnown_A, hold_o)
  `TCMS_ASSERT_KNOWN(OpValidKnown_A, op_valid_o)
  `TCMS_ASSERT_KNOWN(ReadyKnown_A, ready_o)
  `TCMS_ASSERT_KNOWN(BusyKnown_A, busy_o)
  `TCMS_ASSERT_KNOWN(DoneKnown_A, done_o)
  `TCMS_ASSERT_KNOWN(ActiveKnown_A, level_active_o)
  `TCMS_ASSERT(OpKnown_A, op_valid_o |-> !$isunknown(op_o))

  `TCMS_COVER(Bubble_C, bubble_q)
  `TCMS_COVER(Replaced_C, decide && code == RES_REPLACED && !default_route)
  `TCMS_COVER(Full_C, decide && code == RES_FULL)
  `TCMS_COVER(FullNoSegments_C, decide && code == RES_FULL && !route_full && no_segments)
  `TCMS_COVER(NewNodeBank1_C, write_next && write_node && !node_found && node_bank)
  `TCMS_COVER(RouteBank1_C, write_next && route_step == STEP_UP && route_bank)
  `TCMS_COVER(NodeFreed_C, write_next && write_node && new_bitmap == '0)
  `TCMS_COVER(DirectEmptied_C, write_next && write_direct && new_bitmap == '0)
  `TCMS_COVER(DefaultWrite_C, write_next && write_default)
  `TCMS_COVER(ClearDone_C, complete && clear_done)

`ifdef TCMS_SVA_ON
  // Follow every engine op to its result cycle
  op_kind_e [Latency-1:0] flight_q;
  op_kind_e               entered;
  logic                   engine_result;

  assign entered = (op_valid_o && !accept_i) ? op_o.kind : OP_NONE;
  assign engine_result = route_result_i.kind inside {OP_CMD_LOOKUP, OP_PROBE, OP_WRITE, OP_CLEAR};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= {Latency{OP_NONE}};
    end else begin
      flight_q <= {flight_q[Latency-2:0], entered};
    end
  end

  `TCMS_ASSERT(OneOpInFlight_A, offer |-> flight_q == {Latency{OP_NONE}})
  `TCMS_ASSERT(ResultAtLatency_A,
               flight_q[Latency-1] != OP_NONE |-> route_result_i.kind == flight_q[Latency-1])
  `TCMS_ASSERT(NoResultWithoutOp_A, engine_result |-> route_result_i.kind == flight_q[Latency-1])
  `TCMS_ASSERT(SweepEndsAtLastRow_A,
               clear_done |-> flight_q[Latency-1] == OP_CLEAR && flight_q[Latency-2] == OP_NONE)

  // Check that no count wraps
  logic node_up;
  logic node_down;
  logic route_up;
  logic route_down;

  assign node_up = count_update && node_step_q == STEP_UP;
  assign node_down = count_update && node_step_q == STEP_DOWN;
  assign route_up = count_update && route_step_q == STEP_UP;
  assign route_down = count_update && route_step_q == STEP_DOWN;

  `TCMS_ASSERT(NodeCountNoWrap_A, node_up |-> int'(level_count) < level_capacity(level))
  `TCMS_ASSERT(NodeCountNoUnderflow_A, node_down |-> level_count != '0)
  `TCMS_ASSERT(SegmentCountNoWrap_A,
               node_up && hashed_level |-> int'(segment_count) < SegmentEntries)
  `TCMS_ASSERT(SegmentCountNoUnderflow_A, node_down && hashed_level |-> segment_count != '0)
  `TCMS_ASSERT(RouteCountNoWrap_A, route_up |-> int'(route_count_q) < RouteEntries)
  `TCMS_ASSERT(RouteCountNoUnderflow_A, route_down |-> route_count_q != '0)
`endif

endmodule
