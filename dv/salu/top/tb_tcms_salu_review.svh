// Directed tests of the pipeline's meeting points: fields of one word,
// dependences between ops, and program changes under traffic

  // Region of every width on its own words, one program per width
  task automatic load_width_programs(bit random_actions);
    for (int unsigned width = 0; width <= 4; width++) begin
      int unsigned size_log2 = 3 + ref_entries_log2(3'(width));
      if (random_actions) load_program(width, prog_random(3'(width), 64 * width, size_log2));
      else load_program(width, prog_adder(3'(width), 64 * width, size_log2));
    end
  endtask

  // Index of field f of word w in a region of this width
  function automatic longint unsigned field_index(bit [2:0] width, int unsigned word,
                                                  int unsigned field);
    return (longint'(word) << ref_entries_log2(width)) + field;
  endfunction

  // Requests in a row at one distance on fields of one word
  task automatic fields_in_row(bit [2:0] width, int unsigned count, int unsigned distance,
                               int unsigned word, int unsigned pattern);
    int unsigned fields = 1 << ref_entries_log2(width);
    int unsigned field;
    for (int unsigned k = 0; k < count; k++) begin
      case (pattern)
        0: field = k % fields;
        1: field = (k == 1) ? 0 : (k + 1) % fields;
        2: field = (fields - 1 - k) % fields;
        default: field = $urandom_range(fields - 1);
      endcase
      if (k != 0) repeat (distance - 1) req_queue.push_back(idle_item());
      send(width, field_index(width, word, field), $urandom, $urandom);
    end
  endtask

  // S1: two and three requests on fields of one word at distances 1 to 3
  task automatic test_fields();
    for (int unsigned round = 0; round < 2; round++) begin
      load_width_programs(round == 1);
      for (int unsigned width = 0; width <= 4; width++) begin
        note($sformatf("fields of one word, width %0d bits, %s", ref_entry_bits(3'(width)),
                       round == 0 ? "adders" : "random actions"));
        for (int unsigned count = 2; count <= 3; count++) begin
          for (int unsigned distance = 1; distance <= 3; distance++) begin
            for (int unsigned pattern = 0; pattern < 4; pattern++) begin
              fields_in_row(3'(width), count, distance, (count + distance + pattern) % 8, pattern);
              check_counters($sformatf(" (%0d requests at distance %0d, pattern %0d)", count,
                                       distance, pattern));
            end
          end
        end

        // Mixed distances and runs over two words
        for (int unsigned k = 0; k < 40; k++) begin
          if ($urandom_range(2) == 0) req_queue.push_back(idle_item());
          send(width, field_index(3'(width), $urandom_range(1), $urandom_range(
               (1 << ref_entries_log2(3'(width))) - 1)), $urandom, $urandom);
        end
        check_counters(" (mixed distances)");
      end
    end
    finish_checks();
  endtask

  // Op kinds of the dependence cases
  typedef enum int {
    DepRequest,
    DepWrite,
    DepReadClear,
    DepFill,
    DepRead
  } dep_kind_e;

  function automatic string dep_name(dep_kind_e kind);
    case (kind)
      DepRequest: return "request";
      DepWrite: return "WRITE";
      DepReadClear: return "READ_CLEAR";
      DepFill: return "fill word";
      default: return "READ";
    endcase
  endfunction

  // Source entering in cycle first, consumer in first + distance, on one word.
  // Relation 0 is the same entry, 1 another field of the word, 2 the next word.
  task automatic dependence_case(dep_kind_e source_kind, dep_kind_e consumer_kind,
                                 int unsigned distance, int unsigned relation, int unsigned prog);
    ref_prog_t fields = model.programs[prog];
    int unsigned entries = 1 << ref_entries_log2(fields.width);
    int unsigned word = fields.base + 2;
    int unsigned fill_words = $urandom_range(3, 1);
    longint unsigned source_index = field_index(fields.width, 2, 0);
    longint unsigned consumer_index;
    int unsigned consumer_word;
    longint first;
    bit refused;

    consumer_index = source_index;
    if (relation == 1 && entries > 1) consumer_index = source_index + 1;
    if (relation == 2) consumer_index = field_index(fields.width, 3, 0);
    consumer_word = int'(ref_entry_word(fields, consumer_index));

    // Command registers first, so that only CMD writes are pinned
    if (source_kind != DepRequest) begin
      apb_write(RegCpuAddr, source_kind == DepFill ? word - fill_words + 1 : word);
      apb_write(RegWdataLo, $urandom);
      apb_write(RegWdataHi, $urandom);
      apb_write(RegFillCount, fill_words);
    end else if (consumer_kind == DepRead || consumer_kind == DepReadClear) begin
      apb_write(RegCpuAddr, consumer_word);
    end
    wait_quiet();
    first = cycle + 8;

    // Source
    case (source_kind)
      DepRequest: send_at(first - 1, prog, source_index, $urandom, $urandom);
      DepWrite: apb_write_status(RegCmd, {29'd0, OpWrite}, refused, first - 3);
      DepReadClear: apb_write_status(RegCmd, {29'd0, OpReadClear}, refused, first - 3);
      default: apb_write_status(RegCmd, {29'd0, OpFill}, refused, first - fill_words - 2);
    endcase

    // Consumer
    case (consumer_kind)
      DepRequest: send_at(first + distance - 1, prog, consumer_index, $urandom, $urandom);
      DepRead: apb_write_status(RegCmd, {29'd0, OpRead}, refused, first + distance - 3);
      default: apb_write_status(RegCmd, {29'd0, OpReadClear}, refused, first + distance - 3);
    endcase
    if (refused) fail("a pinned command was refused");
    wait_quiet();
    if (consumer_kind != DepRequest) begin
      logic [31:0] value;
      apb_read(RegRdataLo, value);
      apb_read(RegRdataHi, value);
    end
    check_counters($sformatf(" (%s then %s at distance %0d, relation %0d, width %0d)",
                             dep_name(source_kind), dep_name(consumer_kind), distance, relation,
                             ref_entry_bits(fields.width)));
  endtask

  // S2: dependences at distances 1 to 4 for every pair of op kinds that can
  // meet that close
  task automatic test_dependences();
    dep_kind_e sources[4] = '{DepRequest, DepWrite, DepReadClear, DepFill};
    dep_kind_e consumers[3] = '{DepRequest, DepRead, DepReadClear};
    for (int unsigned round = 0; round < 2; round++) begin
      load_width_programs(round == 1);
      for (int unsigned prog = 0; prog <= 4; prog++) begin
        note($sformatf("dependences on width %0d bits, %s",
                       ref_entry_bits(model.programs[prog].width),
                       round == 0 ? "adders" : "random actions"));
        foreach (sources[s]) begin
          foreach (consumers[c]) begin
            if (sources[s] != DepRequest && consumers[c] != DepRequest) continue;
            for (int unsigned distance = 1; distance <= 4; distance++) begin
              for (int unsigned relation = 0; relation < 3; relation++) begin
                dependence_case(sources[s], consumers[c], distance, relation, prog);
              end
            end
          end
        end
      end
    end
    finish_checks();
  endtask

  // Requests on the words of one program, at full rate
  class region_source extends req_source;
    tcms_salu_ref    model_ref;
    int unsigned     prog;
    longint unsigned left;
    longint unsigned span;

    function new(tcms_salu_ref model_ref, int unsigned prog, longint unsigned count,
                 longint unsigned span);
      this.model_ref = model_ref;
      this.prog = prog;
      this.left = count;
      this.span = span;
    endfunction

    virtual function bit next(output req_item_t item);
      if (left == 0) return 1'b0;
      left--;
      item.idle  = 1'b0;
      item.at    = -1;
      item.prog  = ($urandom_range(3) == 0) ? prog + 1 : prog;
      item.index = $urandom_range(span - 1);
      item.a     = $urandom_range(3) == 0 ? $urandom : $urandom_range(5);
      item.b     = $urandom_range(3) == 0 ? $urandom : $urandom_range(5);
      return 1'b1;
    endfunction
  endclass

  // One APPLY of program 0 pinned near a pinned request on the same word
  task automatic apply_near_request(ref_prog_t prog, int signed offset);
    ref_prog_t old = model.programs[0];
    bit moves = prog.enable && (!old.enable || prog.width != old.width ||
        prog.size_log2 != old.size_log2 || prog.base != old.base);
    bit refused;
    longint at;
    longint access;
    stage_program(prog);
    wait_quiet();
    at = cycle + 6;
    access = at + offset;
    for (int signed k = -2; k <= 4; k++) begin
      if (moves && at + k > access && at + k <= access + 3) continue;
      send_at(at + k, 0, $urandom_range(3), $urandom, $urandom);
    end
    apply_program(0, refused, access - 1);
  endtask

  // S4: APPLYs that move the region and APPLYs of conditions only, under traffic
  task automatic test_apply_traffic();
    region_source generator;
    ref_prog_t prog;
    bit refused;
    int unsigned moving = 0;
    int unsigned still = 0;

    load_program(0, prog_random(RefWidth8, 100, 5));
    load_program(1, prog_random(RefWidth8, 101, 4));
    generator = new(model, 0, 1, 64);
    source = generator;
    for (int unsigned round = 0; round < 120; round++) begin
      generator.left = $urandom_range(60, 10);
      case ($urandom_range(6))
        0: prog = prog_random(model.programs[0].width, 100 + $urandom_range(3),
                              model.programs[0].size_log2);
        1: prog = prog_random(3'($urandom_range(4)), 100, $urandom_range(7));
        2: prog = prog_random(model.programs[0].width, model.programs[0].base,
                              $urandom_range(8));
        3: begin
          prog = model.programs[0];
          prog.enable = !prog.enable;
        end
        default: prog = same_region_program(0);
      endcase

      // Program 1 overlaps program 0, so it follows its width
      if (prog.width != model.programs[1].width) begin
        ref_prog_t partner = model.programs[1];
        partner.enable = 1'b0;
        stage_program(partner);
        apply_program(1, refused);
      end
      stage_program(prog);
      wait_cycles($urandom_range(8));
      apply_program(0, refused);
      if (apb_expected.apply_moves) moving++;
      else if (!refused) still++;
      if (!model.programs[1].enable || $urandom_range(3) == 0) begin
        ref_prog_t partner = prog_random(model.programs[0].width, 101 + $urandom_range(2),
                                         $urandom_range(6));
        stage_program(partner);
        apply_program(1, refused);
      end
      wait_cycles($urandom_range(12));
    end
    source = null;
    wait_quiet();
    note($sformatf("%0d APPLYs moved the region, %0d changed the action only", moving, still));

    // Pinned: requests just before, at and after the boundary
    note("APPLY at every offset from a request");
    for (int signed offset = -2; offset <= 4; offset++) begin
      prog = prog_random(RefWidth8, 100, 5);
      apply_near_request(prog, offset);
      prog = prog_random(RefWidth16, 100 + offset + 2, 4);
      apply_near_request(prog, offset);
      check_counters($sformatf(" (offset %0d)", offset));
    end

    // Two region-moving APPLYs in consecutive transfers, windows overlapping
    note("APPLYs back to back");
    for (int unsigned round = 0; round < 8; round++) begin
      generator.left = 200;
      source = generator;
      prog = prog_random(RefWidth8, 100 + round % 3, 5);
      stage_program(prog);
      apply_program(0, refused);
      prog.base = 16'(100 + (round + 1) % 3);
      prog.size_log2 = 5'($urandom_range(6));
      apb_write(RegStage, ref_stage_reg(prog, RefStageRegion));
      apply_program(0, refused);
      apply_program(round % 2, refused);
      source = null;
      wait_quiet();
    end
    finish_checks();
  endtask

  // Programs of one width on overlapping regions, alternating on the same
  // entries at distances 1 to 3
  task automatic test_overlap();
    for (int unsigned width = 0; width <= 4; width++) begin
      int unsigned entries_log2 = ref_entries_log2(3'(width));
      note($sformatf("overlapping programs, width %0d bits", ref_entry_bits(3'(width))));
      for (int unsigned p = 0; p < 4; p++) begin
        load_program(p, prog_random(3'(width), 200 + p % 2, entries_log2 + 2));
      end
      for (int unsigned distance = 1; distance <= 3; distance++) begin
        for (int unsigned k = 0; k < 60; k++) begin
          int unsigned p = $urandom_range(3);
          int unsigned word = $urandom_range(2) + (p % 2 == 0 ? 1 : 0);
          if (k != 0) repeat (distance - 1) req_queue.push_back(idle_item());
          send(p, field_index(3'(width), word, $urandom_range((1 << entries_log2) - 1) & 3),
               $urandom_range(1) ? $urandom : $urandom_range(3), $urandom);
        end
        check_counters($sformatf(" (distance %0d)", distance));
      end
    end
    finish_checks();
  endtask

  `TCMS_SALU_TEST("salu_overlap", test_overlap())
  `TCMS_SALU_TEST("salu_fields", test_fields())
  `TCMS_SALU_TEST("salu_dependences", test_dependences())
  `TCMS_SALU_TEST("salu_apply_traffic", test_apply_traffic())
