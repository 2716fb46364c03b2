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

  task automatic test_review(string name);
    case (name)
      "review_tick_reset": test_review_tick_reset();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
