// LPM lookup configuration, small
package tcms_lpm_cfg_pkg;

  // Keys and levels
  localparam int unsigned KeyWidth = 32;
  localparam int unsigned Levels = 8;
  localparam int unsigned DirectLevels = 4;

  // Node segments, each two banks of buckets
  localparam int unsigned Segments = 4;
  localparam int unsigned SegmentBuckets = 128;
  localparam int unsigned SegmentWays = 8;

  // Route table, two banks of buckets
  localparam int unsigned RouteBuckets = 256;
  localparam int unsigned RouteWays = 8;

  // Next hop
  localparam int unsigned NextHopWidth = 16;

  // Rows of the deepest tile, swept by a clear
  localparam int unsigned ClearRows = 128;

endpackage
