// Resets, the clear after reset, and accesses in the first cycle after it

  longint first_accept_after_reset = -1;

  // First lookup accepted after the latest reset
  always @(negedge clk) begin : first_after_reset
    if (last_accept >= release_cycle && first_accept_after_reset < release_cycle) begin
      first_accept_after_reset = last_accept;
    end
  end

  // An access in the first cycle after reset: setup in the release cycle
  task automatic first_cycle_access(int unsigned kind);
    bit refused;
    logic [31:0] value;
    case (kind % 4)
      0: apb_write_status(RegCmd, OpFind, refused, released_at);
      1: apb_read(RegStatus, value, released_at);
      2: begin
        if (HashedLevels != 0) begin
          range_set(Levels - 1, 0, 0, refused);
        end else begin
          apb_read(RegId, value, released_at);
        end
      end
      default: apb_write_status(RegCmd, OpInsert, refused, released_at);
    endcase
    if (kind % 4 != 1 && !(kind % 4 == 2 && HashedLevels == 0) && !refused) begin
      fail("an access in the first cycle after reset was not refused");
    end
  endtask

  // Clear timing after each reset, seen at the port and in STATUS
  task automatic check_clear_timing(string label);
    longint ready_from = release_cycle + ClearRows + 1;
    wait_until(ready_from + 2);
    if (first_accept_after_reset != ready_from) begin
      fail($sformatf("%s: first lookup accepted in cycle %0d after the release, expected %0d",
                     label, first_accept_after_reset - release_cycle, ClearRows + 1));
    end else begin
      note($sformatf("%s: first lookup accepted in cycle R + 1 = %0d after the release", label,
                     ClearRows + 1));
    end
  endtask

  // Ready from R + 1, STATUS.READY and commands from R + L + 1
  task automatic test_reset_clear();
    logic [31:0] value;
    bit refused;
    ref_result_t result;
    longint ready_at;
    for (int unsigned round = 0; round < 8; round++) begin
      int unsigned hold = (round == 4) ? 300 : 1 + round % 3;
      lkp_mode = LkpFull;
      load_routes(10);
      note($sformatf("reset %0d: held %0d cycles%s", round, hold,
                     round == 5 ? ", asserted early in a cycle" : ""));
      if (round == 4) begin
        fork
          reset_release(hold);
          begin
            // Transfers that meet the reset are abandoned
            wait_cycles(5);
            repeat (20) apb_read(12'(4 * $urandom_range(20)), value);
          end
        join
      end else begin
        reset_release(hold, round == 5);
      end
      first_cycle_access(round);
      ready_at = release_cycle + ClearRows + Latency + 1;
      check_clear_timing($sformatf("reset %0d", round));
      case (round % 4)
        0: begin
          apb_read(RegStatus, value, ready_at - 2);
          if (value[0] !== 1'b0) fail("STATUS.READY is 1 in cycle R + L");
        end
        1: begin
          apb_read(RegStatus, value, ready_at - 1);
          if (value[0] !== 1'b1) fail("STATUS.READY is not 1 in cycle R + L + 1");
        end
        2: begin
          if (round < 4 || HashedLevels == 0) begin
            apb_write_status(RegCmd, OpFind, refused, ready_at - 2);
            if (!refused) fail("a command in cycle R + L was taken");
          end else begin
            apb_write_status(12'(RegRange + 4 * DirectLevels), 0, refused, ready_at - 2);
            if (!refused) fail("a range write in cycle R + L was taken");
          end
        end
        default: begin
          if (round < 4 || HashedLevels == 0) begin
            apb_write(RegLength, KeyWidth);
            apb_write_status(RegCmd, OpInsert, refused, ready_at - 1);
            if (refused) fail("a command in cycle R + L + 1 was refused");
            wait_command_done();
          end else begin
            apb_write_status(12'(RegRange + 4 * DirectLevels), 0, refused, ready_at - 1);
            if (refused) fail("a range write in cycle R + L + 1 was refused");
          end
        end
      endcase
      read_all_registers();
    end
    lkp_mode = LkpGaps;
    load_routes(20);
    finish_checks();
  endtask

  // Reset in mid-traffic, in each phase of a command and in both clears
  task automatic test_reset_traffic();
    ref_key_t key;
    int unsigned length;
    bit refused;
    logic [31:0] value;
    ref_result_t result;
    for (int unsigned round = 0; round < 16; round++) begin
      int unsigned kind = round % 8;
      lkp_mode = (round % 3 == 2) ? LkpGaps : LkpFull;
      apb_write(RegUpdateWait, (kind == 1) ? 255 : $urandom_range(20));
      load_routes(15);
      realistic_route(key, length);
      focus(key, length);
      case (kind)
        0: begin
          note("reset under lookups");
          wait_cycles($urandom_range(Latency + 3, 1));
        end
        1: begin
          note("reset before the probe of an INSERT enters");
          cmd_send(OpInsert, key, length, 16'hABCD, refused);
          wait_cycles($urandom_range(200, 1));
        end
        2: begin
          note("reset between the probe and the write of an INSERT");
          cmd_send(OpInsert, key, length, 16'hABCD, refused);
          while (cmd_active && cmd_probe_enter < 0) @(negedge clk);
          wait_cycles($urandom_range(Latency + 1));
        end
        3: begin
          note("reset between the write of an INSERT and its completion");
          cmd_send(OpInsert, key, length, 16'hABCD, refused);
          while (cmd_active && cmd_write_enter < 0) @(negedge clk);
          wait_cycles($urandom_range(Latency));
        end
        4: begin
          note("reset in the sweep of a CLEAR");
          apb_write_status(RegCmd, OpClear, refused);
          wait_cycles($urandom_range(ClearRows + Latency, 1));
        end
        5: begin
          note("reset in the clear after reset");
          reset_release(2);
          wait_cycles($urandom_range(ClearRows + Latency, 1));
        end
        6: begin
          note("reset asserted early in a cycle, during a DELETE");
          pick_known(key, length);
          cmd_send(OpDelete, key, length, 0, refused);
          wait_cycles($urandom_range(30));
        end
        default: begin
          note("reset pulse of one edge, during a FIND");
          pick_known(key, length);
          cmd_send(OpFind, key, length, 0, refused);
          wait_cycles($urandom_range(20));
        end
      endcase
      reset_release((kind == 7) ? 1 : 1 + $urandom_range(3), kind == 6);
      first_cycle_access(round);
      check_clear_timing($sformatf("round %0d", round));
      wait_ready();

      // Tables empty and ranges at their reset values
      read_counts();
      route_find(key, length, result);
      route_lookup(key, result);
    end
    focus_on = 1'b0;
    apb_write(RegUpdateWait, UpdateWaitReset);
    lkp_mode = LkpGaps;
    load_routes(30);
    finish_checks();
  endtask

  `TCMS_LPM_TEST("lpm_reset_clear", test_reset_clear())
  `TCMS_LPM_TEST("lpm_reset_traffic", test_reset_traffic())
