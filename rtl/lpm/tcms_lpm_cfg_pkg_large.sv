// LPM lookup configuration, large
package tcms_lpm_cfg_pkg;

  // Keys and levels
  localparam int unsigned KeyWidth = 64;
  localparam int unsigned Levels = 16;
  localparam int unsigned DirectLevels = 4;

  // Node segments, each two banks of buckets
  localparam int unsigned Segments = 16;
  localparam int unsigned SegmentBuckets = 128;
  localparam int unsigned SegmentWays = 8;

  // Route table, two banks of buckets
  localparam int unsigned RouteBuckets = 1024;
  localparam int unsigned RouteWays = 8;

  // Next hop
  localparam int unsigned NextHopWidth = 16;

  // Rows of the deepest tile, swept by a clear
  localparam int unsigned ClearRows = 128;

endpackage
