// Block-level reference model

package tcms_ref_top_pkg;

  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
  import tcms_ref_pkg::*;

  // Row hashes through DPI-C
  import "DPI-C" function int unsigned tcms_crc_zlib(
    input int unsigned seed,
    input bit [127:0] key,
    input int unsigned length
  );
  import "DPI-C" function int unsigned tcms_crc_bitwise(
    input int unsigned poly,
    input int unsigned seed,
    input bit [127:0] key,
    input int unsigned length
  );
  import "DPI-C" function int unsigned tcms_crc_table(
    input int unsigned poly,
    input int unsigned seed,
    input bit [127:0] key,
    input int unsigned length
  );

  localparam int unsigned MaxRows = 4;
  localparam int unsigned FilterKeys = 64;
  localparam int unsigned FullKeyWidth = 128;

  typedef logic [FullKeyWidth-1:0] flow_key_t;
  typedef logic [31:0] word32_t;

  // Hash polynomials, reflected and normal form
  localparam word32_t RowPoly[MaxRows] = '{32'hEDB88320, 32'h82F63B78, 32'hEB31D82E, 32'hD5828281};
  localparam word32_t RowPolyNormal[MaxRows] = '{
      32'h04C11DB7,
      32'h1EDC6F41,
      32'h741B8CD7,
      32'h814141AB
  };

  // Epoch configuration as software sees it
  typedef struct packed {
    flow_key_t key_mask;
    logic byte_mode;
    logic [MaxRows-1:0][31:0] seed;
    word32_t threshold;
  } top_cfg_t;

  // Report word, bit for bit as on m_axis_tdata_o
  typedef struct packed {
    word32_t   epoch;
    word32_t   estimate;
    flow_key_t key;
  } report_word_t;

  // Per-key record of one epoch
  typedef struct {
    longint unsigned count;
    tuple_t tuple;
  } key_record_t;

  function automatic top_cfg_t reset_cfg();
    top_cfg_t cfg;
    cfg.key_mask = '1;
    cfg.byte_mode = 1'b0;
    cfg.seed = '0;
    cfg.threshold = '0;
    return cfg;
  endfunction

  function automatic word32_t reflect32(word32_t value);
    word32_t result;
    for (int i = 0; i < 32; i++) begin
      result[i] = value[31-i];
    end
    return result;
  endfunction

  // Row hash in SystemVerilog, used to cross-check the C forms
  function automatic word32_t crc_reflected(word32_t poly, word32_t seed, flow_key_t key,
                                            int unsigned length);
    word32_t crc;
    crc = ~seed;
    for (int unsigned i = 0; i < length; i++) begin
      crc = crc ^ word32_t'(key[8*i+:8]);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = (crc >> 1) ^ (crc[0] ? poly : '0);
      end
    end
    return ~crc;
  endfunction

  // Row hash of the model: zlib for row 0, the bitwise form for the others
  function automatic word32_t row_hash(int unsigned row, word32_t seed, flow_key_t key);
    if (row == 0) begin
      return tcms_crc_zlib(seed, key, 16);
    end
    return tcms_crc_bitwise(RowPoly[row], seed, key, 16);
  endfunction

  function automatic tuple_t key_tuple(top_cfg_t cfg, flow_key_t masked_key);
    tuple_t tuple;
    for (int unsigned r = 0; r < NumRows; r++) begin
      tuple[r] = index_t'(row_hash(r, cfg.seed[r], masked_key) % RowCounters);
    end
    return tuple;
  endfunction

  function automatic longint unsigned min_u64(longint unsigned a, longint unsigned b);
    return (a < b) ? a : b;
  endfunction

  // Sequential sketch with epochs, staged configuration, filter and reports
  class tcms_ref_top_model;

    tcms_ref_model   core;

    top_cfg_t        cfg;
    top_cfg_t        pending;
    top_cfg_t        shadow_cfg;
    bit              apply_armed;
    int unsigned     epoch;
    int unsigned     shadow_epoch;
    bit              swap_busy;
    bit              shadow_valid;
    longint unsigned updates_in_epoch;

    // Report filter, oldest entry first
    flow_key_t       filter_order               [         $];
    bit              filter_set                 [flow_key_t];
    report_word_t    expected_reports           [         $];

    // Register counters since their last clear
    int unsigned     reg_updates;
    int unsigned     reg_reports;
    int unsigned     reg_evictions;
    int unsigned     reg_drain_errors;
    int unsigned     reg_held_swaps;
    int unsigned     reg_stall_cycles;

    // Totals since reset
    longint unsigned total_updates;
    longint unsigned total_reports;
    longint unsigned total_evictions;

    // True counts and plain count-min of the active and shadow epochs
    key_record_t     active_keys                [flow_key_t];
    key_record_t     shadow_keys                [flow_key_t];
    longint unsigned active_plain[int unsigned];
    longint unsigned shadow_plain[int unsigned];
    longint unsigned active_weight;
    longint unsigned shadow_weight;

    int unsigned     violations;
    string           first_violation;

    function new();
      core = new();
      reset();
    endfunction

    // State after reset and the memory clear
    function void reset();
      core.reset();
      cfg = reset_cfg();
      pending = reset_cfg();
      shadow_cfg = reset_cfg();
      apply_armed = 1'b0;
      epoch = 0;
      shadow_epoch = 0;
      swap_busy = 1'b0;
      shadow_valid = 1'b0;
      updates_in_epoch = 0;
      filter_order.delete();
      filter_set.delete();
      expected_reports.delete();
      reg_updates = 0;
      reg_reports = 0;
      reg_evictions = 0;
      reg_drain_errors = 0;
      reg_held_swaps = 0;
      reg_stall_cycles = 0;
      total_updates = 0;
      total_reports = 0;
      total_evictions = 0;
      active_keys.delete();
      shadow_keys.delete();
      active_plain.delete();
      shadow_plain.delete();
      active_weight = 0;
      shadow_weight = 0;
    endfunction

    protected function void violation(string text);
      if (violations == 0) begin
        first_violation = text;
      end
      violations++;
    endfunction

    function flow_key_t mask_key(flow_key_t key);
      return key & cfg.key_mask;
    endfunction

    // Apply one accepted update and return its estimate
    function counter_t update(flow_key_t raw_key, logic [WeightWidth-1:0] tuser);
      flow_key_t       key;
      weight_t         weight;
      tuple_t          tuple;
      counter_t        estimate;
      longint unsigned truth;
      longint unsigned plain_min;
      int unsigned     slot;

      key = mask_key(raw_key);
      weight = cfg.byte_mode ? weight_t'(tuser) : weight_t'(1);
      tuple = key_tuple(cfg, key);
      estimate = core.update(tuple, weight);

      // Track true counts and plain count-min
      if (!active_keys.exists(key)) begin
        active_keys[key] = '{count: 0, tuple: tuple};
      end
      active_keys[key].count += longint'(weight);
      truth = active_keys[key].count;
      plain_min = '1;
      for (int unsigned r = 0; r < NumRows; r++) begin
        slot = r * RowCounters + int'(tuple[r]);
        if (!active_plain.exists(slot)) begin
          active_plain[slot] = 0;
        end
        active_plain[slot] += longint'(weight);
        plain_min = min_u64(plain_min, active_plain[slot]);
      end
      active_weight += longint'(weight);

      // Check the sketch bounds on every estimate
      if (longint'(estimate) < min_u64(truth, longint'(CounterMax))) begin
        violation($sformatf("estimate %0d of key %h below its true count %0d", estimate, key, truth
                  ));
      end
      if (longint'(estimate) > plain_min) begin
        violation($sformatf(
                  "estimate %0d of key %h above plain count-min %0d", estimate, key, plain_min));
      end

      // Report a candidate that the filter does not hold
      if (cfg.threshold != 0 && estimate >= cfg.threshold && !filter_set.exists(key)) begin
        expected_reports.push_back('{epoch: epoch, estimate: estimate, key: key});
        reg_reports++;
        total_reports++;
        filter_set[key] = 1'b1;
        filter_order.push_back(key);
        if (filter_order.size() > FilterKeys) begin
          filter_set.delete(filter_order.pop_front());
          reg_evictions++;
          total_evictions++;
        end
      end

      reg_updates++;
      total_updates++;
      updates_in_epoch++;
      return estimate;
    endfunction

    // Marker taken at the intake
    function void marker();
      if (!core.marker()) begin
        violation("marker: the new active copy was not drained to zero");
      end
      shadow_keys = active_keys;
      active_keys.delete();
      shadow_plain = active_plain;
      active_plain.delete();
      shadow_weight = active_weight;
      active_weight = 0;
      shadow_cfg = cfg;
      shadow_epoch = epoch;
      shadow_valid = 1'b1;
      if (apply_armed) begin
        cfg = pending;
        apply_armed = 1'b0;
      end
      filter_order.delete();
      filter_set.delete();
      epoch++;
      updates_in_epoch = 0;
      swap_busy = 1'b1;
    endfunction

    // CMD.APPLY: at once when disabled and idle with an empty active copy
    function void apply(bit at_once);
      if (at_once) begin
        cfg = pending;
        apply_armed = 1'b0;
      end else begin
        apply_armed = 1'b1;
      end
    endfunction

    function counter_t image(int unsigned row, int unsigned index);
      return core.image(row, index_t'(index));
    endfunction

    // Plain count-min estimate of a key in the drained epoch
    function longint unsigned shadow_plain_estimate(flow_key_t key);
      longint unsigned result;
      int unsigned slot;
      result = '1;
      for (int unsigned r = 0; r < NumRows; r++) begin
        slot   = r * RowCounters + int'(shadow_keys[key].tuple[r]);
        result = min_u64(result, shadow_plain[slot]);
      end
      return result;
    endfunction

    // End of the drain: the shadow copy is cleared
    function void drain_done();
      for (int unsigned r = 0; r < NumRows; r++) begin
        for (int unsigned i = 0; i < RowCounters; i++) begin
          core.drain_clear(r, index_t'(i));
        end
      end
      shadow_keys.delete();
      shadow_plain.delete();
      shadow_weight = 0;
      shadow_valid = 1'b0;
      swap_busy = 1'b0;
    endfunction

  endclass

endpackage
