// LPM lookup configuration, formal
package tcms_lpm_cfg_pkg;

  // Keys and levels
  localparam int unsigned KeyWidth = 12;
  localparam int unsigned Levels = 3;
  localparam int unsigned DirectLevels = 0;

  // Node segments, each two banks of buckets
  localparam int unsigned Segments = 2;
  localparam int unsigned SegmentBuckets = 2;
  localparam int unsigned SegmentWays = 2;

  // Route table, two banks of buckets
  localparam int unsigned RouteBuckets = 2;
  localparam int unsigned RouteWays = 2;

  // Next hop
  localparam int unsigned NextHopWidth = 16;

  // Rows of the deepest tile, swept by a clear
  localparam int unsigned ClearRows = 2;

endpackage
