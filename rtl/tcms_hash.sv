// Row hash

`include "tcms_assert.svh"

module tcms_hash
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         test_en_i,
    input  intake_beat_t beat_i,
    // Only the seeds of the staged set are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  epoch_cfg_t   epoch_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         cfg_load_i,
    output hash_beat_t   beat_o
);

  localparam int unsigned CrcWidth = 32;
  localparam int unsigned MaxRows = 4;

  typedef logic [CrcWidth-1:0] crc_t;
  typedef logic [IndexWidth-1:0][KeyWidth-1:0] key_matrix_t;
  typedef logic [IndexWidth-1:0][SeedWidth-1:0] seed_matrix_t;

  // Reflected polynomials: CRC-32, CRC-32C, CRC-32K and CRC-32Q
  localparam crc_t [MaxRows-1:0] RowPoly = {32'hD5828281, 32'hEB31D82E, 32'h82F63B78, 32'hEDB88320};

  // Stage 1 record: key terms of every row and lane
  typedef struct packed {
    tuple_t [NumLanes-1:0]  term;
    weight_t [NumLanes-1:0] weight;
  } term_beat_t;

  // Stage 2 record: indices
  typedef struct packed {
    tuple_t [NumLanes-1:0]  tuple;
    weight_t [NumLanes-1:0] weight;
  } index_beat_t;

  // Clock the reflected CRC register over the key bits, byte 0 first
  function automatic crc_t crc_shift(crc_t start, key_t data, crc_t poly);
    crc_t crc;
    crc = start;
    for (int unsigned bit_index = 0; bit_index < KeyWidth; bit_index++) begin
      crc = (crc >> 1) ^ (((crc[0] ^ data[bit_index]) == 1'b1) ? poly : '0);
    end
    return crc;
  endfunction

  // Index bits as a linear function of the key, register started at zero
  function automatic key_matrix_t key_matrix(crc_t poly);
    key_matrix_t matrix;
    crc_t column;
    matrix = '0;
    for (int unsigned key_bit = 0; key_bit < KeyWidth; key_bit++) begin
      column = crc_shift('0, key_t'(1) << key_bit, poly);
      for (int unsigned index_bit = 0; index_bit < IndexWidth; index_bit++) begin
        matrix[index_bit][key_bit] = column[index_bit];
      end
    end
    return matrix;
  endfunction

  // Index bits as a linear function of the register start value, zero key
  function automatic seed_matrix_t seed_matrix(crc_t poly);
    seed_matrix_t matrix;
    crc_t column;
    matrix = '0;
    for (int unsigned seed_bit = 0; seed_bit < SeedWidth; seed_bit++) begin
      column = crc_shift(crc_t'(1) << seed_bit, '0, poly);
      for (int unsigned index_bit = 0; index_bit < IndexWidth; index_bit++) begin
        matrix[index_bit][seed_bit] = column[index_bit];
      end
    end
    return matrix;
  endfunction

  // Seed term: the index bits of the hash of a zero key
  function automatic index_t seed_term(seed_matrix_t matrix, seed_t seed);
    index_t term;
    for (int unsigned index_bit = 0; index_bit < IndexWidth; index_bit++) begin
      term[index_bit] = ~(^(~seed & matrix[index_bit]));
    end
    return term;
  endfunction

  logic                       s1_marker_q;
  logic        [NumLanes-1:0] s1_valid_q;
  term_beat_t                 s1_beat_d;
  term_beat_t                 s1_beat_q;
  logic                       s2_marker_q;
  logic        [NumLanes-1:0] s2_valid_q;
  index_beat_t                s2_beat_d;
  index_beat_t                s2_beat_q;
  tuple_t                     seed_term_d;
  tuple_t                     seed_term_q;
  tuple_t                     seed_term_reset;
  logic                       seed_load;
  logic                       s1_en;
  logic                       s1_clk;
  logic                       s2_en;
  logic                       s2_clk;
  logic                       seed_clk;

  for (genvar row = 0; row < NumRows; row++) begin : g_row
    localparam key_matrix_t KeyMatrix = key_matrix(RowPoly[row]);
    localparam seed_matrix_t SeedMatrix = seed_matrix(RowPoly[row]);

    // Fold the seed into one term per row
    assign seed_term_d[row]     = seed_term(SeedMatrix, epoch_cfg_i.seed[row]);
    assign seed_term_reset[row] = seed_term(SeedMatrix, '0);

    // Reduce the key of each lane
    for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
      for (genvar index_bit = 0; index_bit < IndexWidth; index_bit++) begin : g_bit
        assign s1_beat_d.term[lane][row][index_bit] = ^(beat_i.key[lane] & KeyMatrix[index_bit]);
      end
    end
  end

  assign s1_beat_d.weight = beat_i.weight;

  // Stage 1 control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_marker_q <= 1'b0;
      s1_valid_q  <= '0;
    end else begin
      s1_marker_q <= beat_i.marker;
      s1_valid_q  <= beat_i.valid;
    end
  end

  assign s1_en = |beat_i.valid;

  tcms_clock_gate u_s1_gate (
      .clk_i    (clk_i),
      .en_i     (s1_en),
      .test_en_i(test_en_i),
      .clk_o    (s1_clk)
  );

  tcms_pipe_reg #(
      .T(term_beat_t)
  ) u_s1_beat (
      .clk_i(s1_clk),
      .en_i (s1_en),
      .d_i  (s1_beat_d),
      .q_o  (s1_beat_q)
  );

  // Load the seeds where the marker meets the seed term, and on an immediate
  // load. Updates ahead of the marker have left stage 1 by then.
  assign seed_load = s1_marker_q || cfg_load_i;

  tcms_clock_gate u_seed_gate (
      .clk_i    (clk_i),
      .en_i     (seed_load),
      .test_en_i(test_en_i),
      .clk_o    (seed_clk)
  );

  always_ff @(posedge seed_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_term_q <= seed_term_reset;
    end else if (seed_load) begin
      seed_term_q <= seed_term_d;
    end
  end

  // Add the seed term
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_seed
    for (genvar row = 0; row < NumRows; row++) begin : g_row
      assign s2_beat_d.tuple[lane][row] = s1_beat_q.term[lane][row] ^ seed_term_q[row];
    end
  end

  assign s2_beat_d.weight = s1_beat_q.weight;

  // Stage 2 control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_marker_q <= 1'b0;
      s2_valid_q  <= '0;
    end else begin
      s2_marker_q <= s1_marker_q;
      s2_valid_q  <= s1_valid_q;
    end
  end

  assign s2_en = |s1_valid_q;

  tcms_clock_gate u_s2_gate (
      .clk_i    (clk_i),
      .en_i     (s2_en),
      .test_en_i(test_en_i),
      .clk_o    (s2_clk)
  );

  tcms_pipe_reg #(
      .T(index_beat_t)
  ) u_s2_beat (
      .clk_i(s2_clk),
      .en_i (s2_en),
      .d_i  (s2_beat_d),
      .q_o  (s2_beat_q)
  );

  assign beat_o.marker = s2_marker_q;
  assign beat_o.valid  = s2_valid_q;
  assign beat_o.tuple  = s2_beat_q.tuple;
  assign beat_o.weight = s2_beat_q.weight;

  // Beat checks
  `TCMS_ASSERT_INIT(RowCount_A, NumRows <= MaxRows && IndexWidth <= CrcWidth)
  `TCMS_ASSERT_KNOWN(MarkerKnown_A, beat_i.marker)
  `TCMS_ASSERT_KNOWN(ValidKnown_A, beat_i.valid)
  `TCMS_ASSERT(MarkerAlone_A, beat_i.marker |-> beat_i.valid == '0)
  `TCMS_ASSERT(LanesPacked_A, (beat_i.valid & (beat_i.valid + 1'b1)) == '0)
  `TCMS_ASSERT(NoLoadInFlight_A, cfg_load_i |-> !beat_i.marker && s1_valid_q == '0)
  // Compare with the input only once reset has been high through both stages, because a reset
  // of one cycle clears the stages but not the history that $past reads
  `TCMS_ASSERT(Latency_A, $past(rst_ni) && $past(rst_ni, HashLatency)
               |-> beat_o.marker == $past(beat_i.marker, HashLatency)
               && beat_o.valid == $past(beat_i.valid, HashLatency))
  `TCMS_ASSERT_INIT(LatencyTwo_A, HashLatency == 2)
  `TCMS_ASSERT(OutKnown_A, |beat_o.valid |-> !$isunknown(beat_o.tuple))

endmodule
