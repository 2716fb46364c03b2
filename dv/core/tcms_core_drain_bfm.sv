// Shadow copy drain model

module tcms_core_drain_bfm
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   start_i,
    input  int unsigned                            gap_percent_i,
    output drain_rd_t                              drain_rd_o,
    input  counter_t    [CountersPerBeat-1:0][1:0] drain_rdata_i,
    output drain_wr_t                              drain_wr_o,
    output logic                                   touch_clr_o,
    output row_t                                   touch_clr_row_o,
    output region_t                                touch_clr_region_o,
    output logic                                   busy_o,
    output logic                                   clearing_touch_o,
    output logic                                   data_valid_o,
    output drain_rd_t                              data_at_o,
    output counter_t    [CountersPerBeat-1:0][1:0] data_o
);

  typedef enum logic [1:0] {
    Idle,
    Reading,
    Clearing
  } state_e;

  state_e      state;
  drain_rd_t   pending;
  int unsigned row;
  int unsigned pair;
  int unsigned group;
  int unsigned region_row;
  int unsigned region;

  assign busy_o           = state != Idle || pending.valid;
  assign clearing_touch_o = state == Clearing;

  initial begin
    state              = Idle;
    pending            = '0;
    drain_rd_o         = '0;
    drain_wr_o         = '0;
    touch_clr_o        = 1'b0;
    touch_clr_row_o    = '0;
    touch_clr_region_o = '0;
    data_valid_o       = 1'b0;
    data_at_o          = '0;
    data_o             = '0;
  end

  // Drive the drain port on the falling edge, one read and one write per cycle
  always @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state        = Idle;
      pending      = '0;
      drain_rd_o   = '0;
      drain_wr_o   = '0;
      touch_clr_o  = 1'b0;
      data_valid_o = 1'b0;
    end else begin
      drain_wr_t write;

      // Take the data of last cycle's read and write zero to its nonzero halves
      write        = '0;
      data_valid_o = 1'b0;
      if (pending.valid) begin
        data_valid_o = 1'b1;
        data_at_o    = pending;
        data_o       = drain_rdata_i;
        write.row    = pending.row;
        write.group  = pending.group;
        write.pair   = pending.pair;
        for (int b = 0; b < CountersPerBeat; b++) begin
          for (int h = 0; h < 2; h++) begin
            write.mask[b][h] = drain_rdata_i[b][h] !== '0;
          end
        end
        write.valid = |write.mask;
      end
      drain_wr_o = write;
      pending    = '0;

      // Issue the next read, with optional random gaps
      drain_rd_o  = '0;
      touch_clr_o = 1'b0;
      case (state)
        Idle: begin
          if (start_i) begin
            state = Reading;
            row   = 0;
            pair  = 0;
            group = 0;
          end
        end
        Reading: begin
          if (gap_percent_i == 0 || $urandom_range(99) >= gap_percent_i) begin
            drain_rd_o.valid = 1'b1;
            drain_rd_o.row   = row_t'(row);
            drain_rd_o.group = group_t'(group);
            drain_rd_o.pair  = pair_t'(pair);
            pending          = drain_rd_o;
            group++;
            if (group == BankGroups) begin
              group = 0;
              pair++;
              if (pair == PairWords) begin
                pair = 0;
                row++;
                if (row == NumRows) begin
                  state      = Clearing;
                  region_row = 0;
                  region     = 0;
                end
              end
            end
          end
        end
        Clearing: begin
          // Wait for the last write before clearing touched bits
          if (!drain_wr_o.valid) begin
            touch_clr_o        = 1'b1;
            touch_clr_row_o    = row_t'(region_row);
            touch_clr_region_o = region_t'(region);
            region++;
            if (region == RegionsPerRow) begin
              region = 0;
              region_row++;
              if (region_row == NumRows) begin
                state = Idle;
              end
            end
          end
        end
        default: state = Idle;
      endcase
    end
  end

endmodule
