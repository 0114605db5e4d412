// Job controller state, shared by ipk_proto and its controller and data-path blocks
package ipk_proto_pkg;
  import ipk_pkg::*;

  localparam int unsigned StepBits = 5;
  localparam int unsigned CountBits = 8;
  localparam int unsigned SettleCycles = 1;
  localparam int unsigned ZeroizeCycles = 24;
  // Dummy-row seed of a public job, where the multiplier never runs in secret mode
  localparam word_t PublicSeed = 64'h9e37_79b9_7f4a_7c15;
  // Header phase counts: the curve header is in at 4, and a secret job takes its seed at 5
  localparam int unsigned HeaderLast = 4;
  localparam int unsigned HeaderSeed = 5;
  localparam int unsigned HeaderStart = 6;

  typedef logic [StepBits-1:0] step_index_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [DegreeBits-1:0] bit_length_t;

  typedef enum logic [3:0] {
    StIdle,
    StHeader,
    StSetup,
    StStep,
    StCopy,
    StStream,
    StCall,
    StCallWait,
    StSettle,
    StRandom,
    StSecret,
    StStore,
    StKey,
    StBlind,
    StFinish,
    StDone
  } state_e;

  // Control state, covered by one parity bit
  typedef struct packed {
    state_e        state;
    step_index_t   step;
    count_t        count;
    logic          bank;
    logic          queued;
    logic          queued_bank;
    logic          killed;
    status_e       kill_status;
    logic          queued_killed;
    status_e       queued_kill_status;
    job_op_e       op;
    curve_id_e     curve;
    logic [15:0]   digest_bits;
    word_count_t   words_p;
    word_count_t   words_n;
    word_count_t   digest_words;
    word_t         header;
    logic          point_bad;
    logic          signature_bad;
    logic          scalar_bad;
    logic          secret;
    logic          entropy_held;
    logic          key_in_slot;
    key_slot_t     slot;
    context_id_t   context_id;
    key_usage_t    usage;
    logic [7:0]    key_generation;
    logic [1:0]    key_phase;
    logic          order_below_field;
    logic          all_zero;
    logic          a_minus_3;
    logic          cofactored;
    logic [6:0]    cofactor_bits;
    logic          fault_pending;
    logic [5:0]    quiet_wait;
    logic          reset_cleared;
    status_e       done_status;
    result_words_t result_words;
  } ctrl_t;


endpackage
