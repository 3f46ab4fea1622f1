// Record, ring and burst types shared by the DMA submodules
package lnt_dma_pkg;

  // Rings
  localparam int unsigned NUM_RINGS = 2;
  localparam int unsigned RING_W = 1;
  localparam int unsigned RING_PTR_W = 24;
  localparam int unsigned RING_SIZE_MIN = 16;

  typedef logic [RING_W-1:0] ring_t;
  typedef logic [RING_PTR_W-1:0] ring_ptr_t;

  // Record FIFO
  localparam int unsigned WORD_W = 64;
  localparam int unsigned FIFO_DEPTH = 1024;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned FIFO_LEVEL_W = $clog2(FIFO_DEPTH + 1);

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [FIFO_LEVEL_W-1:0] fifo_level_t;

  // Record types, as in the TYPE field of the header word
  typedef enum logic [1:0] {
    REC_NONE = 2'd0,
    REC_MEAS = 2'd1,
    REC_SYM  = 2'd2,
    REC_DUMP = 2'd3
  } rec_type_e;

  localparam int unsigned REC_LEN_W = 4;
  localparam int unsigned MEAS_WORDS = 7;
  localparam int unsigned SYM_WORDS = 2;
  localparam int unsigned DUMP_WORDS = 12;
  localparam int unsigned MIN_RECORD_WORDS = SYM_WORDS;

  typedef logic [REC_LEN_W-1:0] rec_len_t;

  function automatic rec_len_t rec_words(rec_type_e rec_type);
    case (rec_type)
      REC_MEAS: return REC_LEN_W'(MEAS_WORDS);
      REC_SYM:  return REC_LEN_W'(SYM_WORDS);
      default:  return REC_LEN_W'(DUMP_WORDS);
    endcase
  endfunction

  // Measurements go to ring 0, symbols and dump records to ring 1
  function automatic ring_t rec_ring(rec_type_e rec_type);
    return (rec_type == REC_MEAS) ? ring_t'(0) : ring_t'(1);
  endfunction

  // AXI4 bursts
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned AXI_LEN_FIELD_W = 4;
  localparam int unsigned BEATS_W = 5;
  localparam int unsigned MAX_BEATS = 16;
  localparam int unsigned WORD_BYTES_LOG2 = 3;
  localparam int unsigned BOUNDARY_LOG2 = 12;
  localparam int unsigned BOUNDARY_WORDS = 1 << (BOUNDARY_LOG2 - WORD_BYTES_LOG2);
  localparam int unsigned CACHE_W = 4;
  localparam int unsigned PROT_W = 3;

  // Bursts of one ring between planning and response
  localparam int unsigned OUTSTANDING = 8;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [BEATS_W-1:0] beats_t;

  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [2:0] AXI_SIZE_WORD = 3'(WORD_BYTES_LOG2);

  // DMA_AXI_CFG fields
  typedef struct packed {
    logic [AXI_LEN_FIELD_W-1:0] max_len;
    logic [PROT_W-1:0] prot;
    logic [CACHE_W-1:0] cache;
  } axi_cfg_t;

  // One planned burst on the address channel
  typedef struct packed {
    ring_t ring;
    addr_t addr;
    logic [AXI_LEN_FIELD_W-1:0] len;
    logic [CACHE_W-1:0] cache;
    logic [PROT_W-1:0] prot;
  } aw_cmd_t;

  // Work for the write-data channel, in record FIFO order. A skip frees the
  // words of a dropped record without sending them.
  typedef struct packed {
    logic   skip;
    beats_t count;
  } w_cmd_t;

endpackage
