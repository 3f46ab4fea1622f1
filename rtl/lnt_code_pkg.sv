// Sizes and types shared by the code memory submodules
package lnt_code_pkg;
  import lnt_pkg::*;

  // Codes buffered per channel
  localparam int unsigned NUM_CODES = 3;
  localparam int unsigned CODE_W = 2;

  typedef enum logic [CODE_W-1:0] {
    CODE_B1I   = 2'd0,
    CODE_PILOT = 2'd1,
    CODE_DATA  = 2'd2
  } code_e;

  // Replica positions looked up per code
  localparam int unsigned NUM_REPLICAS = 3;
  localparam int unsigned REP_E = 0;
  localparam int unsigned REP_P = 1;
  localparam int unsigned REP_L = 2;

  // Code lengths in chips
  localparam int unsigned CHIPS_B1I = 2046;
  localparam int unsigned CHIPS_B1C = 10230;
  localparam int unsigned CHIPS_SEC = 1800;
  localparam int unsigned LEN_W = 14;
  localparam int unsigned SEC_LEN_W = 11;

  // A buffer is two halves of 16 chips. Half h holds a block of the code whose
  // number has parity h, so chip a always sits at bit a mod 32.
  localparam int unsigned NUM_HALVES = 2;
  localparam int unsigned HALF_CHIPS = 16;
  localparam int unsigned BUFFER_CHIPS = NUM_HALVES * HALF_CHIPS;
  localparam int unsigned OFFSET_W = $clog2(HALF_CHIPS);
  localparam int unsigned BUFFER_W = $clog2(BUFFER_CHIPS);
  localparam int unsigned CHIP_W = B1C_CHIP_W;
  localparam int unsigned BLOCK_W = CHIP_W - OFFSET_W;
  localparam int unsigned BUFFER_TAG_W = CHIP_W - BUFFER_W;

  localparam logic [BLOCK_W-1:0] LAST_BLOCK_B1I = BLOCK_W'((CHIPS_B1I - 1) / HALF_CHIPS);
  localparam logic [BLOCK_W-1:0] LAST_BLOCK_B1C = BLOCK_W'((CHIPS_B1C - 1) / HALF_CHIPS);

  // SRAMs
  localparam int unsigned WORD_W = 32;
  localparam int unsigned CODE_WORDS = 65536;
  localparam int unsigned CODE_ADDR_W = $clog2(CODE_WORDS);
  localparam int unsigned SEC_WORDS = 4096;
  localparam int unsigned SEC_ADDR_W = $clog2(SEC_WORDS);

  // Code-table length field, stored as the kind of code it holds
  typedef enum logic [1:0] {
    LEN_UNUSED = 2'd0,
    LEN_B1I    = 2'd1,
    LEN_B1C    = 2'd2
  } code_len_e;

  // Refill state of one buffer half
  typedef enum logic [1:0] {
    HALF_IDLE    = 2'd0,
    HALF_PENDING = 2'd1,
    HALF_ISSUED  = 2'd2
  } half_state_e;

  // One buffer half inside an engine
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    code_e             code;
    logic              half;
  } half_ref_t;

  // A refill read in flight: where its chips go and which block they are
  typedef struct packed {
    logic [ENGINE_W-1:0]     engine;
    half_ref_t               target;
    logic [BUFFER_TAG_W-1:0] tag;
  } fill_tag_t;

  // Owner of a code SRAM access
  typedef enum logic [1:0] {
    OWNER_NONE     = 2'd0,
    OWNER_PREFETCH = 2'd1,
    OWNER_ACQ      = 2'd2,
    OWNER_HOST     = 2'd3
  } owner_e;

  // Cycles a host SRAM access lets acquisition or dump reads go first, after
  // which it takes the next cycle that no refill needs
  localparam int unsigned HOST_WAIT_LIMIT = 8;
  localparam int unsigned HOST_WAIT_W = $clog2(HOST_WAIT_LIMIT + 1);

  // Edges from a refill issue to the write of its chips, and the wait of a
  // start between clearing a channel and asking for its first blocks
  localparam int unsigned FILL_LATENCY = 4;
  localparam int unsigned FILL_DRAIN = FILL_LATENCY + 2;

  function automatic logic [BLOCK_W-1:0] last_block(code_e code);
    return (code == CODE_B1I) ? LAST_BLOCK_B1I : LAST_BLOCK_B1C;
  endfunction

endpackage
