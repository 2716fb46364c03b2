// Build configuration, formal
package tcms_cfg_pkg;

  // Sketch geometry
  localparam int unsigned NumLanes = 2;
  localparam int unsigned NumRows = 2;
  localparam int unsigned RowCounters = 8;
  localparam int unsigned BanksPerRow = 4;
  localparam int unsigned BankWords = 2;
  localparam int unsigned CacheWays = 1;
  localparam int unsigned KeyWidth = 8;

  // Datapath widths, narrow so that the proofs go deeper and a counter can saturate
  localparam int unsigned CounterWidth = 8;
  localparam int unsigned WeightWidth = 3;

  // Queue depths
  localparam int unsigned IssueQueueDepth = 4;
  localparam int unsigned KeyFifoDepth = 32;
  localparam int unsigned ReportFifoDepth = 8;
  localparam int unsigned FilterEntries = 4;

  // Drain
  localparam int unsigned BurstBeats = 2;
  localparam int unsigned DrainOutstanding = 8;

  // Words of one register-file tile swept by the reset clear
  localparam int unsigned ClearWords = 1;

  // Epoch timer limits in clock cycles
  localparam int unsigned MinPeriod = 16;
  localparam int unsigned MaxPeriod = 64;

endpackage
