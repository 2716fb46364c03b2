// Hash testbench

module tb_tcms_hash;
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;

  localparam int unsigned KeyBytes = KeyWidth / 8;
  localparam int unsigned MaxRows = 4;
  localparam int unsigned ProgressBeats = 5000;
  localparam int unsigned MaxCycles = 10000000;

  // Reflected polynomials from the interface description
  localparam logic [31:0] RowPoly[MaxRows] = '{
      32'hEDB88320,
      32'h82F63B78,
      32'hEB31D82E,
      32'hD5828281
  };

  import "DPI-C" function int unsigned hash_ref_zlib(
    input int unsigned seed,
    input int unsigned w0,
    input int unsigned w1,
    input int unsigned w2,
    input int unsigned w3,
    input int unsigned length
  );

  import "DPI-C" function int unsigned hash_ref_bitwise(
    input int unsigned poly,
    input int unsigned seed,
    input int unsigned w0,
    input int unsigned w1,
    input int unsigned w2,
    input int unsigned w3,
    input int unsigned length
  );

  typedef seed_t [NumRows-1:0] seed_set_t;

  `include "tb_tcms_common.svh"

  intake_beat_t beat_in;
  epoch_cfg_t   epoch_cfg;
  logic         cfg_load;
  hash_beat_t   beat_out;

  tcms_hash u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .test_en_i  (1'b0),
      .beat_i     (beat_in),
      .epoch_cfg_i(epoch_cfg),
      .cfg_load_i (cfg_load),
      .beat_o     (beat_out)
  );

  tcms_tb_watchdog #(.Cycles(MaxCycles)) u_watchdog (.clk_i(clk));

  seed_set_t   model_seed;
  hash_beat_t  expect_q   [$];
  int unsigned cycles;
  int unsigned updates;
  int unsigned markers;
  int unsigned loads;
  int unsigned num_beats;

  // Reference index of one row
  function automatic index_t expect_index(int unsigned row, seed_t seed, key_t key);
    logic [127:0] wide;
    int unsigned crc;
    int unsigned bitwise;
    wide = 128'(key);
    bitwise = hash_ref_bitwise(RowPoly[row], seed, wide[31:0], wide[63:32], wide[95:64],
                               wide[127:96], KeyBytes);
    crc = bitwise;
    if (row == 0) begin
      crc = hash_ref_zlib(seed, wide[31:0], wide[63:32], wide[95:64], wide[127:96], KeyBytes);
      if (crc != bitwise) begin
        $error("bitwise reference %h disagrees with zlib %h", bitwise, crc);
        errors++;
      end
    end
    return index_t'(crc % RowCounters);
  endfunction

  function automatic key_t random_key();
    case ($urandom_range(
        9
    ))
      0: return '0;
      1: return '1;
      2: return key_t'(1) << $urandom_range(KeyWidth - 1);
      default: return key_t'({$urandom, $urandom, $urandom, $urandom});
    endcase
  endfunction

  function automatic seed_set_t random_seeds();
    seed_set_t seeds;
    for (int unsigned row = 0; row < NumRows; row++) begin
      case ($urandom_range(
          7
      ))
        0: seeds[row] = '0;
        1: seeds[row] = '1;
        default: seeds[row] = $urandom;
      endcase
    end
    return seeds;
  endfunction

  // Fields the hash must ignore
  task automatic scramble_other_fields();
    epoch_cfg.key_mask  = random_key();
    epoch_cfg.byte_mode = 1'($urandom);
    epoch_cfg.threshold = $urandom;
  endtask

  // Compare the output with the beat sent HashLatency cycles earlier
  task automatic check_output();
    hash_beat_t expected;
    if (expect_q.size() < HashLatency) begin
      return;
    end
    expected = expect_q.pop_front();
    if (beat_out.marker !== expected.marker || beat_out.valid !== expected.valid) begin
      $error("cycle %0d: marker %b valid %b, expected %b and %b", cycles, beat_out.marker,
             beat_out.valid, expected.marker, expected.valid);
      errors++;
      return;
    end
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (!expected.valid[lane]) begin
        continue;
      end
      if (beat_out.weight[lane] !== expected.weight[lane]) begin
        $error("cycle %0d lane %0d: weight %h, expected %h", cycles, lane, beat_out.weight[lane],
               expected.weight[lane]);
        errors++;
      end
      for (int unsigned row = 0; row < NumRows; row++) begin
        if (beat_out.tuple[lane][row] !== expected.tuple[lane][row]) begin
          $error("cycle %0d lane %0d row %0d: index %h, expected %h", cycles, lane, row,
                 beat_out.tuple[lane][row], expected.tuple[lane][row]);
          errors++;
        end
      end
    end
  endtask

  function automatic logic pipeline_empty();
    foreach (expect_q[i]) begin
      if (expect_q[i].marker || expect_q[i].valid != '0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Drive one cycle: an update beat, a marker, an immediate load or nothing
  task automatic drive(int unsigned idle_pct, int unsigned marker_pct, int unsigned load_pct);
    hash_beat_t  expected;
    int unsigned lanes;
    int unsigned choice;
    beat_in  = '0;
    cfg_load = 1'b0;
    expected = '0;
    choice   = $urandom_range(99);
    if (choice < load_pct) begin
      // Load only with the pipeline empty, as the registers do
      if (pipeline_empty()) begin
        epoch_cfg.seed = random_seeds();
        cfg_load       = 1'b1;
        model_seed     = epoch_cfg.seed;
        loads++;
      end
    end else if (choice < load_pct + marker_pct) begin
      // The staged set changes no later than the marker reaches the hash
      beat_in.marker  = 1'b1;
      expected.marker = 1'b1;
      epoch_cfg.seed  = random_seeds();
      model_seed      = epoch_cfg.seed;
      markers++;
    end else if (choice >= load_pct + marker_pct + idle_pct) begin
      lanes = $urandom_range(NumLanes, 1);
      for (int unsigned lane = 0; lane < lanes; lane++) begin
        beat_in.valid[lane]  = 1'b1;
        beat_in.key[lane]    = random_key();
        beat_in.weight[lane] = weight_t'($urandom);
        expected.valid[lane]  = 1'b1;
        expected.weight[lane] = beat_in.weight[lane];
        for (int unsigned row = 0; row < NumRows; row++) begin
          expected.tuple[lane][row] = expect_index(row, model_seed[row], beat_in.key[lane]);
        end
        updates++;
      end
    end
    if ($urandom_range(3) == 0) begin
      scramble_other_fields();
    end
    expect_q.push_back(expected);
  endtask

  task automatic phase(string name, int unsigned beats, int unsigned idle_pct,
                       int unsigned marker_pct, int unsigned load_pct);
    $display("[%0t] phase %s: %0d cycles", $time, name, beats);
    for (int unsigned i = 0; i < beats; i++) begin
      @(negedge clk);
      check_output();
      drive(idle_pct, marker_pct, load_pct);
      cycles++;
      if (cycles % ProgressBeats == 0) begin
        $display("[%0t] %0d cycles, %0d updates, %0d markers, %0d loads, %0d errors", $time,
                 cycles, updates, markers, loads, errors);
      end
    end
  endtask

  task automatic apply_reset();
    beat_in        = '0;
    cfg_load       = 1'b0;
    epoch_cfg      = '0;
    epoch_cfg.seed = '0;
    model_seed     = '0;
    expect_q.delete();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (beat_out.marker !== 1'b0 || beat_out.valid !== '0) begin
      $error("beat valid during reset");
      errors++;
    end
    rst_n = 1'b1;
  endtask

  initial begin
    string failure;
    if (!$value$plusargs("beats=%d", num_beats)) begin
      num_beats = 20000;
    end
    $display("Hash test: %0d lanes, %0d rows, %0d-bit key, %0d cycles per mix", NumLanes, NumRows,
             KeyWidth, num_beats);
    cycles  = 0;
    updates = 0;
    markers = 0;
    loads   = 0;
    errors  = 0;
    apply_reset();

    // Seeds 0 after reset give the plain CRC-32 and CRC-32C
    phase("reset seeds", num_beats / 8, 20, 0, 0);
    phase("back to back", num_beats, 0, 2, 0);
    phase("markers", num_beats / 2, 10, 25, 0);
    phase("gaps and loads", num_beats / 2, 50, 5, 10);

    // Reset with beats in flight, then run again
    $display("[%0t] reset", $time);
    @(negedge clk);
    apply_reset();
    phase("after reset", num_beats / 4, 10, 5, 5);

    repeat (HashLatency) begin
      @(negedge clk);
      check_output();
      drive(100, 0, 0);
    end
    $display("%0d cycles, %0d updates, %0d markers, %0d loads", cycles, updates, markers, loads);
    failure = $sformatf("%0d errors", errors);
    finish_test(errors == 0 && updates > num_beats && markers > 0 && loads > 0, failure);
  end

endmodule
