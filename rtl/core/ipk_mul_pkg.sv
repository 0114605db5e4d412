// Multiplier internal definitions
package ipk_mul_pkg;
  import ipk_pkg::*;

  // Datapath widths
  localparam int unsigned RowBits = WordBits + ChunkBits;
  localparam int unsigned AccWords = 2 * MaxWords;
  localparam int unsigned AccBits = AccWords * WordBits;
  localparam int unsigned ResultWords = MaxWords + 1;
  localparam int unsigned ResultBits = ResultWords * WordBits;
  localparam int unsigned HighBits = MaxWords * WordBits;
  localparam int unsigned OperandBits = MaxChunks * ChunkBits;
  localparam int unsigned OffsetBits = $clog2(AccWords);
  localparam int unsigned DigitIndexBits = 4;
  localparam int unsigned MaxDigits = MaxWords;
  localparam int unsigned InverseSteps = WordBits;
  localparam int unsigned StepBits = $clog2(InverseSteps);

  // Two product contexts share the row
  localparam int unsigned NumContexts = 2;
  localparam int unsigned ContextBits = 1;
  localparam int unsigned InflightRows = 3;

  typedef logic [RowBits-1:0] row_t;
  typedef logic [AccBits-1:0] acc_t;
  typedef logic [ResultBits-1:0] result_t;
  typedef logic [HighBits-1:0] high_t;
  typedef logic [OperandBits-1:0] operand_t;
  typedef logic [OffsetBits-1:0] offset_t;
  typedef logic [DigitIndexBits-1:0] digit_index_t;
  typedef logic [ContextBits-1:0] context_t;

  // Row programs: Montgomery (integer or carry-less), binary fast
  // reduction from the top, and plain digit times element
  typedef enum logic [1:0] {
    ProgMont  = 2'd0,
    ProgFast  = 2'd1,
    ProgPlain = 2'd2
  } prog_e;

  // Per-product parameters, fixed when the first beat arrives
  typedef struct packed {
    prog_e        prog;
    logic         carryless;
    mod_sel_e     mod_sel;
    word_count_t  words;
    chunk_index_t chunks;
    rf_addr_t     dst;
  } product_t;

  // Row tag, carried down the row pipeline
  typedef struct packed {
    context_t     context_id;
    logic         dummy;
    logic         first;
    logic         last;
    logic         shift;
    logic         form_q;
    logic         multiplicand;
    logic         fold;
    digit_index_t digit_index;
    offset_t      offset;
    product_t     info;
  } row_tag_t;

  // Derived curve constants from set-up
  typedef struct packed {
    word_t                field_inverse;
    word_t                order_inverse;
    word_t                poly_inverse;
    digit_index_t         digits;
    chunk_index_t         fold_chunks;
    logic [MaxDigits-1:0] fold_wait;
  } derived_t;

endpackage
