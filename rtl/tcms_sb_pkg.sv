// Scoreboard types
package tcms_sb_pkg;

  import tcms_cfg_pkg::*;
  import tcms_pkg::*;

  // Queue head and in-flight depths
  localparam int unsigned LookaheadDepth = 2 * NumSlots;
  localparam int unsigned WindowDepth = 3 * NumSlots;
  localparam int unsigned WindowCountWidth = $clog2(WindowDepth + 1);
  localparam int unsigned RecordDepth = 4;
  localparam int unsigned FarDepth = 3;
  localparam int unsigned CreditWidth = $clog2(ReportFifoDepth + 1);
  localparam int unsigned AgeBits = (CacheWays > 1) ? CacheWays * (CacheWays - 1) / 2 : 1;

  typedef logic [WindowCountWidth-1:0] window_count_t;
  typedef logic [CreditWidth-1:0] credit_t;
  typedef logic [SlotWidth:0] slot_count_t;
  typedef logic [AgeBits-1:0] age_t;
  typedef logic [BanksPerRow-1:0] bank_hot_t;
  typedef bank_hot_t [NumRows-1:0] tuple_banks_t;

  // One cache line as a lookup sees it
  typedef struct packed {
    way_t  way;
    logic  valid;
    logic  dirty;
    logic  blocked;
    word_t word;
  } line_t;

  // Tag lookup of one row
  typedef struct packed {
    logic  hit;
    way_t  hit_way;
    line_t lru;
    line_t next;
  } lookup_t;

  typedef lookup_t [NumRows-1:0] tuple_lookup_t;

  // Row decisions of a slot in I, known early in the cycle
  typedef struct packed {
    tuple_t              tuple;
    logic [NumRows-1:0]  hit;
    logic [NumRows-1:0]  alloc;
    way_t [NumRows-1:0]  way;
    logic [NumRows-1:0]  victim_wb;
    word_t [NumRows-1:0] victim_word;
  } slot_rows_t;

  // In-flight record of an issued update
  typedef struct packed {
    logic                copy;
    tuple_t              tuple;
    logic [NumRows-1:0]  target;
    way_t [NumRows-1:0]  way;
    logic [NumRows-1:0]  victim_wb;
    word_t [NumRows-1:0] victim_word;
  } record_t;

  typedef struct packed {
    logic update;
    logic writer;
    logic marker;
  } record_flags_t;

  // Match result of one row, registered between P and I
  typedef struct packed {
    logic     hit;
    way_t     hit_way;
    line_t    lru;
    line_t    next;
    logic     lru_busy;
    logic     next_busy;
    logic     use_next;
    fwd_sel_t fwd;
  } row_match_t;

  // Match result of one candidate
  typedef struct packed {
    row_match_t [NumRows-1:0] row;
    logic [NumSlots-1:0]      near_share;
    logic [NumSlots-1:0]      near_full;
    logic                     far_fold;
    logic [SlotWidth-1:0]     far_slot;
    logic                     pair_share;
    logic                     pair_full;
    logic                     pair_bank;
    logic                     write_clash;
  } match_t;

endpackage
