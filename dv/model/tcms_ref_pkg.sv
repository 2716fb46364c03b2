// Sequential sketch reference model

package tcms_ref_pkg;

  import tcms_cfg_pkg::*;
  import tcms_pkg::*;

  // Counter placement
  function automatic bank_t index_bank(index_t index);
    return index[BankWidth-1:0];
  endfunction

  function automatic word_t index_word(index_t index);
    return word_t'(index >> BankWidth);
  endfunction

  function automatic int unsigned index_pair(index_t index);
    return int'(index_word(index)) / 2;
  endfunction

  function automatic int unsigned index_half(index_t index);
    return int'(index_word(index)) % 2;
  endfunction

  function automatic index_t make_index(int unsigned bank, int unsigned word);
    return index_t'((word << BankWidth) | (bank % BanksPerRow));
  endfunction

  // Drain beat and burst region of a counter
  function automatic int unsigned index_beat(index_t index);
    return int'(index_word(index)) * BankGroups + int'(index_bank(index)) / CountersPerBeat;
  endfunction

  function automatic int unsigned index_region(index_t index);
    return index_beat(index) / BurstBeats;
  endfunction

  // Counter of one drain read lane: bank group, pair word, bank in group, half
  function automatic index_t drain_index(int unsigned group, int unsigned pair,
                                         int unsigned bank_in_group, int unsigned half);
    return make_index(group * CountersPerBeat + bank_in_group, pair * 2 + half);
  endfunction

  // Byte address of a counter in the drained image
  function automatic longint unsigned image_offset(int unsigned row, index_t index);
    return 64'(4) * (64'(row) * RowCounters + 64'(index));
  endfunction

  function automatic counter_t sat_add(counter_t base, longint unsigned addend);
    longint unsigned sum;
    sum = 64'(base) + addend;
    return (sum > 64'(CounterMax)) ? CounterMax : counter_t'(sum);
  endfunction

  // Two copies of the counter arrays, updated one update at a time in
  // acceptance order. The marker flips the active copy, and the drain reads
  // and clears the other. Every call takes constant time except reset().
  // Hashing, reports and registers are added by extending this class, so
  // reset(), update() and marker() are virtual.
  class tcms_ref_model;

    protected counter_t        counters      [2] [NumRows][  RowCounters];
    protected int unsigned     nonzero       [2];
    protected int unsigned     region_nonzero[2] [NumRows][RegionsPerRow];
    protected bit              active;
    protected int unsigned     epoch;
    protected longint unsigned updates;

    function new();
      reset();
    endfunction

    // Return to the state after the reset clear
    virtual function void reset();
      foreach (counters[c, r, i]) begin
        counters[c][r][i] = '0;
      end
      foreach (region_nonzero[c, r, g]) begin
        region_nonzero[c][r][g] = 0;
      end
      nonzero = '{0, 0};
      active  = 1'b0;
      epoch   = 0;
      updates = 0;
    endfunction

    // Write one counter and keep the nonzero counts in step
    protected function void write(bit copy, int unsigned row, index_t index, counter_t value);
      counter_t old_value;
      int unsigned region;
      old_value = counters[copy][row][index];
      region = index_region(index);
      if (old_value == '0 && value != '0) begin
        nonzero[copy]++;
        region_nonzero[copy][row][region]++;
      end else if (old_value != '0 && value == '0) begin
        nonzero[copy]--;
        region_nonzero[copy][row][region]--;
      end
      counters[copy][row][index] = value;
    endfunction

    // Estimate of a tuple in the active copy, without updating
    function counter_t estimate(tuple_t tuple);
      counter_t minimum;
      minimum = CounterMax;
      for (int unsigned r = 0; r < NumRows; r++) begin
        if (counters[active][r][tuple[r]] < minimum) begin
          minimum = counters[active][r][tuple[r]];
        end
      end
      return minimum;
    endfunction

    // Conservative update, returning the post-update estimate
    virtual function counter_t update(tuple_t tuple, weight_t weight);
      counter_t target;
      target = sat_add(estimate(tuple), 64'(weight));
      for (int unsigned r = 0; r < NumRows; r++) begin
        if (counters[active][r][tuple[r]] < target) begin
          write(active, r, tuple[r], target);
        end
      end
      updates++;
      return target;
    endfunction

    // End the epoch. Returns 0 if the new active copy was not drained to zero.
    virtual function bit marker();
      active = !active;
      epoch++;
      return nonzero[active] == 0;
    endfunction

    function bit active_copy();
      return active;
    endfunction

    function bit shadow_copy();
      return !active;
    endfunction

    function int unsigned epoch_count();
      return epoch;
    endfunction

    function longint unsigned update_count();
      return updates;
    endfunction

    function counter_t counter(bit copy, int unsigned row, index_t index);
      return counters[copy][row][index];
    endfunction

    // Expected drain image of the finished epoch
    function counter_t image(int unsigned row, index_t index);
      return counters[!active][row][index];
    endfunction

    // Whether a burst region of the shadow copy holds a nonzero counter
    function bit region_has_counts(int unsigned row, int unsigned region);
      return region_nonzero[!active][row][region] != 0;
    endfunction

    function bit shadow_is_zero();
      return nonzero[!active] == 0;
    endfunction

    // Nonzero counters of the shadow copy, the most words a drain may clear
    function int unsigned shadow_nonzero();
      return nonzero[!active];
    endfunction

    // Drain write of zero to one shadow counter
    function void drain_clear(int unsigned row, index_t index);
      write(!active, row, index, '0);
    endfunction

  endclass

endpackage
