// Titania-CMS common types
package tcms_pkg;

  import tcms_cfg_pkg::*;

  // Datapath widths. A fold group's weight sum takes three bits more than one weight, and a
  // counter takes 32 bits in the drained image and in a report, whatever the build's width.
  localparam int unsigned GroupWeightWidth = WeightWidth + 3;
  localparam int unsigned DiffWidth = GroupWeightWidth + 1;
  localparam int unsigned ImageCounterWidth = 32;
  localparam int unsigned SeedWidth = 32;
  localparam int unsigned EpochWidth = 32;

  // Index geometry
  localparam int unsigned NumSlots = NumLanes;
  localparam int unsigned IndexWidth = $clog2(RowCounters);
  localparam int unsigned BankWidth = $clog2(BanksPerRow);
  localparam int unsigned WordWidth = $clog2(BankWords);
  localparam int unsigned PairWords = BankWords / 2;
  localparam int unsigned PairWidth = (PairWords > 1) ? $clog2(PairWords) : 1;
  localparam int unsigned WayWidth = (CacheWays > 1) ? $clog2(CacheWays) : 1;
  localparam int unsigned RowWidth = (NumRows > 1) ? $clog2(NumRows) : 1;
  localparam int unsigned SlotWidth = (NumSlots > 1) ? $clog2(NumSlots) : 1;
  localparam int unsigned ClearWidth = (ClearWords > 1) ? $clog2(ClearWords) : 1;

  // Drain geometry: a beat carries four consecutive counters of one row
  localparam int unsigned CountersPerBeat = 4;
  localparam int unsigned BankGroups = BanksPerRow / CountersPerBeat;
  localparam int unsigned GroupWidth = (BankGroups > 1) ? $clog2(BankGroups) : 1;
  localparam int unsigned BeatsPerRow = RowCounters / CountersPerBeat;
  localparam int unsigned RegionsPerRow = BeatsPerRow / BurstBeats;
  localparam int unsigned RegionWidth = (RegionsPerRow > 1) ? $clog2(RegionsPerRow) : 1;
  localparam int unsigned ImageBytes = NumRows * RowCounters * 4;

  // Bus widths
  localparam int unsigned AxiAddrWidth = 64;
  localparam int unsigned AxiDataWidth = 128;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ReportWidth = 192;

  // Fixed pipeline latencies
  localparam int unsigned HashLatency = 2;

  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [WeightWidth-1:0] weight_t;
  typedef logic [GroupWeightWidth-1:0] group_weight_t;
  typedef logic [DiffWidth-1:0] diff_t;
  typedef logic [CounterWidth-1:0] counter_t;
  typedef logic [SeedWidth-1:0] seed_t;
  typedef logic [EpochWidth-1:0] epoch_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [WordWidth-1:0] word_t;
  typedef logic [PairWidth-1:0] pair_t;
  typedef logic [WayWidth-1:0] way_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [RegionWidth-1:0] region_t;
  typedef logic [GroupWidth-1:0] group_t;
  typedef index_t [NumRows-1:0] tuple_t;

  localparam counter_t CounterMax = '1;

  // Epoch configuration, staged as one set at the marker
  typedef struct packed {
    key_t key_mask;
    logic byte_mode;
    seed_t [NumRows-1:0] seed;
    counter_t threshold;
  } epoch_cfg_t;

  // Intake to hash: one cycle's accepted updates, or a marker
  typedef struct packed {
    logic marker;
    logic [NumLanes-1:0] valid;
    key_t [NumLanes-1:0] key;
    weight_t [NumLanes-1:0] weight;
  } intake_beat_t;

  // Hash to issue queue
  typedef struct packed {
    logic marker;
    logic [NumLanes-1:0] valid;
    tuple_t [NumLanes-1:0] tuple;
    weight_t [NumLanes-1:0] weight;
  } hash_beat_t;

  // Issue queue entry, in acceptance order
  typedef struct packed {
    logic marker;
    tuple_t tuple;
    weight_t weight;
  } iq_entry_t;

  // Forward source seen from stage A: the stage of the older update
  typedef enum logic [1:0] {
    FwdNone = 2'd0,
    FwdC    = 2'd1,
    FwdH1   = 2'd2,
    FwdH2   = 2'd3
  } fwd_stage_e;

  typedef struct packed {
    fwd_stage_e stage;
    logic [SlotWidth-1:0] slot;
    logic victim;
  } fwd_sel_t;

  // Issue decision of one slot, registered at the end of I
  typedef struct packed {
    logic valid;
    logic marker;
    logic copy;
    logic fold;
    logic [1:0] fold_dist;
    logic [SlotWidth-1:0] fold_slot;
    tuple_t tuple;
    weight_t weight;
    group_weight_t prefix;
    logic [NumRows-1:0] hit;
    logic [NumRows-1:0] alloc;
    logic [NumRows-1:0] victim_wb;
    way_t [NumRows-1:0] way;
    word_t [NumRows-1:0] victim_word;
    fwd_sel_t [NumRows-1:0] fwd;
  } issue_t;

  // Stage A input: values read at R2, per slot
  typedef struct packed {
    counter_t [NumRows-1:0] value;
    counter_t [NumRows-1:0] victim;
  } read_t;

  // Commit record of one slot at C
  typedef struct packed {
    logic valid;
    logic marker;
    logic copy;
    logic fold;
    tuple_t tuple;
    logic [NumRows-1:0] hit;
    logic [NumRows-1:0] alloc;
    logic [NumRows-1:0] victim_wb;
    way_t [NumRows-1:0] way;
    word_t [NumRows-1:0] victim_word;
    logic [NumRows-1:0] changed;
    counter_t [NumRows-1:0] value;
    counter_t [NumRows-1:0] victim;
    counter_t estimate;
  } commit_t;

  // Core to reporter, in acceptance order, slot 0 first
  typedef struct packed {
    logic marker;
    logic [NumSlots-1:0] valid;
    counter_t [NumSlots-1:0] estimate;
  } result_t;

  // Flush write-back of one cache line into the old copy
  typedef struct packed {
    logic valid;
    way_t way;
    word_t word;
  } flush_wb_t;

  // Drain access to the shadow copy: one bank group of one row at one pair word
  typedef struct packed {
    logic valid;
    row_t row;
    group_t group;
    pair_t pair;
  } drain_rd_t;

  typedef struct packed {
    logic valid;
    row_t row;
    group_t group;
    pair_t pair;
    logic [CountersPerBeat-1:0][1:0] mask;
  } drain_wr_t;

  // Report stream word
  typedef struct packed {
    epoch_t epoch;
    logic [ImageCounterWidth-1:0] estimate;
    logic [127:0] key;
  } report_t;

endpackage
