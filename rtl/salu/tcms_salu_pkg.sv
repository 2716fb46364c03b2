// Stateful stage types
package tcms_salu_pkg;

  import tcms_salu_cfg_pkg::*;

  // Array geometry
  localparam int unsigned WordWidth = 64;
  localparam int unsigned HalfWidth = 32;
  localparam int unsigned WordAddrWidth = (Words > 1) ? $clog2(Words) : 1;
  localparam int unsigned EntriesPerWordMax = 64;
  localparam int unsigned OffsetWidth = $clog2(WordWidth);
  localparam int unsigned IndexWidth = WordAddrWidth + $clog2(EntriesPerWordMax);
  localparam int unsigned TileWords = 128;
  localparam int unsigned ClearCycles = (Words < TileWords) ? Words : TileWords;
  localparam int unsigned ClearWidth = $clog2(TileWords);

  // Request and program numbers
  localparam int unsigned ProgWidth = 3;
  localparam int unsigned ProgIndexWidth = (Programs > 1) ? $clog2(Programs) : 1;
  localparam int unsigned SizeWidth = 5;
  localparam int unsigned BaseWidth = 16;
  localparam int unsigned PredWidth = 4;

  // Fixed latency from acceptance to response
  localparam int unsigned Latency = 6;

  // Window of low ready after an APPLY that moves a region
  localparam int unsigned RegionWindow = 3;

  // CPU access
  localparam int unsigned CpuWaitWidth = 8;
  localparam int unsigned CpuAddrWidth = 16;
  localparam int unsigned FillCountWidth = 16;
  localparam int unsigned CounterWidth = 32;

  typedef logic [WordWidth-1:0] word_t;
  typedef logic [HalfWidth-1:0] half_t;
  typedef logic [WordAddrWidth-1:0] word_addr_t;
  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [ProgWidth-1:0] prog_num_t;
  typedef logic [PredWidth-1:0] pred_t;
  typedef logic [PredWidth-1:0] truth_t;

  // Entry widths
  typedef enum logic [2:0] {
    WIDTH_1  = 3'd0,
    WIDTH_8  = 3'd1,
    WIDTH_16 = 3'd2,
    WIDTH_32 = 3'd3,
    WIDTH_64 = 3'd4
  } width_e;

  // Operand selects of conditions and ALUs
  typedef enum logic [2:0] {
    SEL_LO   = 3'd0,
    SEL_HI   = 3'd1,
    SEL_A    = 3'd2,
    SEL_B    = 3'd3,
    SEL_K0   = 3'd4,
    SEL_K1   = 3'd5,
    SEL_ZERO = 3'd6
  } operand_sel_e;

  // Condition compares
  typedef enum logic [2:0] {
    CMP_EQ  = 3'd0,
    CMP_NE  = 3'd1,
    CMP_ULT = 3'd2,
    CMP_UGE = 3'd3,
    CMP_SLT = 3'd4,
    CMP_SGE = 3'd5
  } cmp_e;

  // ALU opcodes
  typedef enum logic [3:0] {
    ALU_SET  = 4'd0,
    ALU_ADD  = 4'd1,
    ALU_SUB  = 4'd2,
    ALU_SADD = 4'd3,
    ALU_SSUB = 4'd4,
    ALU_MIN  = 4'd5,
    ALU_MAX  = 4'd6,
    ALU_AND  = 4'd7,
    ALU_OR   = 4'd8,
    ALU_XOR  = 4'd9,
    ALU_ANDN = 4'd10
  } alu_op_e;

  // Output selects
  typedef enum logic [2:0] {
    OUT_OLD_LO = 3'd0,
    OUT_OLD_HI = 3'd1,
    OUT_NEW_LO = 3'd2,
    OUT_NEW_HI = 3'd3,
    OUT_PRED   = 3'd4
  } out_sel_e;

  // Program fields, in the layout of the staging registers
  typedef struct packed {
    logic [BaseWidth-1:0] base;
    logic [SizeWidth-1:0] size_log2;
    width_e               width;
    logic                 enable;
  } region_t;

  typedef struct packed {
    cmp_e         cmp;
    operand_sel_e sel_b;
    operand_sel_e sel_a;
    logic         enable;
  } cond_t;

  typedef struct packed {
    truth_t       truth;
    operand_sel_e sel_b;
    operand_sel_e sel_a;
    alu_op_e      op;
  } alu_t;

  typedef struct packed {
    truth_t   truth;
    out_sel_e sel;
  } out_t;

  typedef struct packed {
    region_t region;
    cond_t   cond0;
    cond_t   cond1;
    alu_t    lo1;
    alu_t    lo2;
    alu_t    hi1;
    alu_t    hi2;
    out_t    out;
    half_t   k0;
    half_t   k1;
  } prog_t;

  // What the ALUs need of a request. Constants and operands are truncated to
  // the entry's operation width in decode.
  typedef struct packed {
    width_e width;
    cond_t  cond0;
    cond_t  cond1;
    alu_t   lo1;
    alu_t   lo2;
    alu_t   hi1;
    alu_t   hi2;
    out_t   out;
    half_t  k0;
    half_t  k1;
    half_t  a;
    half_t  b;
  } action_t;

  // Op kinds. A request that fails its checks is an error op and makes no access.
  typedef enum logic [2:0] {
    KIND_REQUEST    = 3'd0,
    KIND_ERROR      = 3'd1,
    KIND_READ       = 3'd2,
    KIND_WRITE      = 3'd3,
    KIND_READ_CLEAR = 3'd4,
    KIND_FILL       = 3'd5
  } op_kind_e;

  // Request as held in the input register
  typedef struct packed {
    logic      valid;
    index_t    index;
    prog_num_t prog;
    half_t     a;
    half_t     b;
  } request_t;

  // CPU op offered to decode, one word
  typedef struct packed {
    logic       valid;
    op_kind_e   kind;
    word_addr_t word;
    word_t      data;
    logic       last;
  } cpu_op_t;

  // Op record leaving decode. For a request, offset is the field's lowest bit
  // and mask covers the field; for a CPU op, offset is 0, mask is all ones and
  // data is the word to write (zero for a read-and-clear).
  typedef struct packed {
    logic       valid;
    op_kind_e   kind;
    word_addr_t word;
    offset_t    offset;
    word_t      mask;
    action_t    action;
    word_t      data;
    logic       last;
  } op_t;

  // Response to one request
  typedef struct packed {
    logic  valid;
    half_t result;
    pred_t pred;
    logic  error;
  } response_t;

  // CPU op leaving W: read data of a read or read-and-clear
  typedef struct packed {
    logic     valid;
    op_kind_e kind;
    word_t    rdata;
    logic     last;
  } cpu_done_t;

  // CPU command from the registers, taken in its APB access cycle
  typedef enum logic [2:0] {
    CMD_NONE       = 3'd0,
    CMD_APPLY      = 3'd1,
    CMD_READ       = 3'd2,
    CMD_WRITE      = 3'd3,
    CMD_READ_CLEAR = 3'd4,
    CMD_FILL       = 3'd5
  } cmd_op_e;

  typedef struct packed {
    logic                      valid;
    cmd_op_e                   op;
    word_addr_t                addr;
    word_t                     data;
    logic [FillCountWidth-1:0] count;
  } cpu_cmd_t;

  // Ops that change a word and therefore forward it
  function automatic logic is_source(op_kind_e kind);
    return kind inside {KIND_REQUEST, KIND_WRITE, KIND_READ_CLEAR, KIND_FILL};
  endfunction

  // Ops whose new word is known in decode
  function automatic logic is_known_word(op_kind_e kind);
    return kind inside {KIND_WRITE, KIND_READ_CLEAR, KIND_FILL};
  endfunction

  // Ops that need the old word
  function automatic logic needs_old_word(op_kind_e kind);
    return kind inside {KIND_REQUEST, KIND_READ, KIND_READ_CLEAR};
  endfunction

  // Log2 of the entries in one word
  function automatic logic [2:0] entries_log2(width_e width);
    unique case (width)
      WIDTH_1:  return 3'd6;
      WIDTH_8:  return 3'd3;
      WIDTH_16: return 3'd2;
      WIDTH_32: return 3'd1;
      default:  return 3'd0;
    endcase
  endfunction

  // Mask of the operation width: 1, 8, 16 or 32 bits, a 64-bit pair working on 32-bit halves
  function automatic half_t width_mask(width_e width);
    unique case (width)
      WIDTH_1:  return half_t'(32'h0000_0001);
      WIDTH_8:  return half_t'(32'h0000_00ff);
      WIDTH_16: return half_t'(32'h0000_ffff);
      default:  return half_t'(32'hffff_ffff);
    endcase
  endfunction

  // Hazard to execute

  // Source of the candidate word in M. At most one is set, and none when the
  // op needs no candidate word (a write, a fill word, an error, or a request
  // whose field and base word both come from the op in W).
  typedef struct packed {
    logic ram;      // read made in R
    logic history;  // source at distance 3, now in H
    logic write;    // source at distance 2, now in W
    logic execute;  // known-word source at distance 1, now in X
  } candidate_sel_t;

  // Forward selects, set in R and used in M and X
  typedef struct packed {
    candidate_sel_t candidate;
    logic           base_from_w;   // source on the same word at distance 1
    logic           field_from_w;  // request on the same field at distance 1
  } forward_t;

  // Op in M with its forward selects
  typedef struct packed {
    op_t      op;
    forward_t forward;
  } hazard_op_t;

endpackage
