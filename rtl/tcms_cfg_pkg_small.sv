// Build configuration, small
package tcms_cfg_pkg;

  // Sketch geometry
  localparam int unsigned NumLanes = 1;
  localparam int unsigned NumRows = 3;
  localparam int unsigned RowCounters = 8192;
  localparam int unsigned BanksPerRow = 4;
  localparam int unsigned BankWords = 2048;
  localparam int unsigned CacheWays = 4;
  localparam int unsigned KeyWidth = 128;

  // Datapath widths
  localparam int unsigned CounterWidth = 32;
  localparam int unsigned WeightWidth = 16;

  // Queue depths
  localparam int unsigned IssueQueueDepth = 16;
  localparam int unsigned KeyFifoDepth = 32;
  localparam int unsigned ReportFifoDepth = 32;
  localparam int unsigned FilterEntries = 64;

  // Drain
  localparam int unsigned BurstBeats = 16;
  localparam int unsigned DrainOutstanding = 8;

  // Words of one register-file tile swept by the reset clear
  localparam int unsigned ClearWords = 128;

  // Epoch timer limits in clock cycles
  localparam int unsigned MinPeriod = 40000;
  localparam int unsigned MaxPeriod = 20000000;

endpackage
