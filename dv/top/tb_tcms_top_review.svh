// Design review cases

  // ------------------------------------------------------------------
  // Epoch tick across reset
  // ------------------------------------------------------------------

  // Hold epoch_tick_i high through a reset and set CTRL.TICK_EN in the first
  // transfer after it. The tick has no rising edge while TICK_EN is 1, so no
  // swap may be requested. A real edge afterwards must still request one.
  task automatic test_review_tick_reset();
    logic [31:0] status;
    check_first_cycle = 1'b1;
    reset_block();

    for (int unsigned trial = 0; trial < 2; trial++) begin
      note($sformatf("trial %0d: epoch_tick_i high through reset, TICK_EN set at once", trial));
      #(TickSkew);
      epoch_tick = 1'b1;
      cycles(4);
      apply_reset();
      apb_write(RegCtrl, 32'(1 << CtrlTickEn));
      wait_clear();
      cycles(64);
      rep_status(status, "after the clear with the tick held high");
      if (status[StatusHeld] || status[StatusSwapBusy]) begin
        fail("a swap was requested without a rising edge of epoch_tick_i");
      end
      expect_reg(RegEpoch, 0, "EPOCH with the tick held high through reset");
      expect_reg(RegHeldSwaps, 0, "HELD_SWAPS with the tick held high through reset");
      expect_reg(RegIntStatus, 0, "INT_STATUS with the tick held high through reset");

      // A real edge after the tick has been low still swaps
      note("tick low, then a rising edge");
      #(TickSkew);
      epoch_tick = 1'b0;
      cycles(4);
      tick_pulse();
      marker_while_disabled();
      wait_drain();
      expect_reg(RegEpoch, 1, "EPOCH after a real tick edge");
      expect_reg(RegHeldSwaps, 0, "HELD_SWAPS after a real tick edge");
    end

    // Tick low through reset and a rising edge soon after it
    note("epoch_tick_i low through reset, rising edge once TICK_EN is set");
    apply_reset();
    apb_write(RegCtrl, 32'(1 << CtrlTickEn));
    tick_pulse(2, 2);
    wait_clear();
    marker_while_disabled();
    wait_drain();
    expect_reg(RegEpoch, 1, "EPOCH after an edge during the clear");
    expect_reg(RegHeldSwaps, 1, "HELD_SWAPS after an edge during the clear");
  endtask

  // ------------------------------------------------------------------
  // STATUS in the cycle a marker is taken
  // ------------------------------------------------------------------

  // With the block enabled and no traffic, the marker cycle is the one cycle
  // with s_axis_tready_o low. A swap is in progress from that cycle, so a
  // STATUS read whose access phase falls in it shows SWAP_BUSY and not IDLE.
  // Reads follow CMD.SWAP back to back, from two start offsets, so that one
  // access phase meets the marker cycle whatever its latency.
  task automatic test_review_status_marker();
    top_cfg_t        cfg;
    logic            [31:0] status[$];
    longint unsigned access_cycle[$];
    logic            [31:0] data;
    int unsigned     hits;
    cfg = random_cfg(0, 1'b0);
    start(cfg);
    hits = 0;

    for (int unsigned offset = 0; offset < 2; offset++) begin
      note($sformatf("CMD.SWAP, then STATUS reads back to back after %0d idle cycles", offset));
      status.delete();
      access_cycle.delete();
      apb_write(RegCmd, 32'(1 << CmdSwap));
      cycles(offset);
      for (int unsigned n = 0; n < 8; n++) begin
        apb_read(RegStatus, data);
        status.push_back(data);
        access_cycle.push_back(now());
      end
      wait_marker();
      wait_drain();
      foreach (status[i]) begin
        if (access_cycle[i] < last_marker_cycle) continue;
        if (access_cycle[i] == last_marker_cycle) hits++;
        note($sformatf("STATUS 0x%02h read %0d cycles after the marker cycle", status[i][7:0],
                       access_cycle[i] - last_marker_cycle));
        if (!status[i][StatusSwapBusy]) begin
          fail($sformatf("STATUS.SWAP_BUSY 0 %0d cycles after the marker cycle",
                         access_cycle[i] - last_marker_cycle));
        end
        if (status[i][StatusIdle]) begin
          fail($sformatf("STATUS.IDLE 1 %0d cycles after the marker cycle",
                         access_cycle[i] - last_marker_cycle));
        end
      end
    end
    if (hits == 0) fail("no STATUS read met the marker cycle; the test needs another offset");
  endtask

  task automatic test_review(string name);
    case (name)
      "review_tick_reset": test_review_tick_reset();
      "review_status_marker": test_review_status_marker();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
