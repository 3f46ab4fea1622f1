// Global registers: identification, control, interrupt status and enable, and the counters
//
// Every counter increment and event level of the units is registered here before it reaches the
// counters and the status bits. Reads take two cycles from a stable address, like the channel
// configuration, so both local sources answer in the same state of the access sequence.
module lnt_reg_global
  import lnt_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // Address check of an incoming request
    input  reg_addr_t decode_addr,
    output logic      decode_hit,
    output logic      decode_read_only,

    // Access to a held request
    input  reg_addr_t addr,
    input  reg_data_t wdata,
    input  logic      write,
    output reg_data_t rdata,

    // Accesses answered with SLVERR
    input logic refused,

    output global_ctrl_t ctrl,
    output logic         sample_gap,
    output logic         irq,

    lnt_event_if.sink events
);

  typedef enum logic [3:0] {
    GLOBAL_NONE,
    GLOBAL_ID,
    GLOBAL_VERSION,
    GLOBAL_CAPS,
    GLOBAL_CTRL,
    GLOBAL_STATUS,
    GLOBAL_SCRATCH,
    GLOBAL_IRQ_STATUS,
    GLOBAL_IRQ_ENABLE,
    GLOBAL_IRQ_PENDING,
    GLOBAL_COUNTER
  } global_e;

  localparam int unsigned COUNTER_IDX_W = $clog2(NUM_COUNTERS);
  localparam int unsigned COUNT_INC_W = 4;
  localparam int unsigned WORD_OFFSET_W = $clog2(REG_STRB_W);
  localparam reg_addr_t WINDOW_MASK = (20'h1 << WINDOW_W) - 20'h1;

  // Field positions
  localparam int unsigned CAPS_ENGINES_LSB = 8;
  localparam int unsigned CAPS_SLOTS_LSB = 12;
  localparam int unsigned STATUS_SMP_READY = 0;
  localparam int unsigned STATUS_SMP_FLUSHING = 1;
  localparam int unsigned GLOBAL_CTRL_W = $bits(global_ctrl_t);

  localparam reg_data_t CAPS_VALUE = reg_data_t'(NUM_CHANNELS |
      (NUM_ENGINES << CAPS_ENGINES_LSB) | (NUM_SLOTS << CAPS_SLOTS_LSB));

  // IRQ status bits that exist: counters 0 to 14 and the events
  localparam logic [NUM_IRQ-1:0] IRQ_COUNTER_MASK = NUM_IRQ'((1 << CNT_RESERVED15) - 1);
  localparam logic [NUM_IRQ-1:0] IRQ_EVENT_MASK = NUM_IRQ'(((1 << NUM_IRQ) - 1) ^
                                                          ((1 << IRQ_HIST_READY) - 1));
  localparam logic [NUM_IRQ-1:0] IRQ_MASK = IRQ_COUNTER_MASK | IRQ_EVENT_MASK;

  global_e decode_select;
  global_e select;
  logic [COUNTER_IDX_W-1:0] counter_index;

  global_ctrl_t ctrl_q;
  reg_data_t scratch;
  logic [NUM_IRQ-1:0] irq_status;
  logic [NUM_IRQ-1:0] irq_enable;
  logic [NUM_IRQ-1:0] irq_set;
  logic [NUM_IRQ-1:0] irq_clear;
  logic smp_ready;
  logic smp_flushing;

  logic [COUNT_INC_W-1:0] counter_inc[NUM_COUNTERS];
  reg_data_t [NUM_COUNTERS-1:0] counter_value;
  logic [NUM_IRQ-1:0] event_level;

  function automatic global_e decode(reg_addr_t address);
    reg_addr_t offset;
    offset = address & WINDOW_MASK;
    case (offset)
      REG_ID: return GLOBAL_ID;
      REG_VERSION: return GLOBAL_VERSION;
      REG_CAPS: return GLOBAL_CAPS;
      REG_CTRL: return GLOBAL_CTRL;
      REG_STATUS: return GLOBAL_STATUS;
      REG_SCRATCH: return GLOBAL_SCRATCH;
      REG_IRQ_STATUS: return GLOBAL_IRQ_STATUS;
      REG_IRQ_ENABLE: return GLOBAL_IRQ_ENABLE;
      REG_IRQ_PENDING: return GLOBAL_IRQ_PENDING;
      default: begin
        if ((offset >= REG_COUNTER0) &&
            (offset < REG_COUNTER0 + reg_addr_t'(NUM_COUNTERS * REG_STRB_W))) begin
          return GLOBAL_COUNTER;
        end
        return GLOBAL_NONE;
      end
    endcase
  endfunction

  // Address check
  assign decode_select = decode(decode_addr);
  assign decode_hit = decode_select != GLOBAL_NONE;
  assign decode_read_only = decode_select inside {GLOBAL_ID, GLOBAL_VERSION, GLOBAL_CAPS,
                                                  GLOBAL_STATUS, GLOBAL_IRQ_PENDING};

  assign select = decode(addr);
  assign counter_index = addr[WORD_OFFSET_W+:COUNTER_IDX_W];

  // Control, scratch and enables
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      ctrl_q <= '0;
      scratch <= '0;
      irq_enable <= '0;
    end else if (write) begin
      if (select == GLOBAL_CTRL) begin
        ctrl_q <= global_ctrl_t'(wdata[GLOBAL_CTRL_W-1:0]);
      end
      if (select == GLOBAL_SCRATCH) begin
        scratch <= wdata;
      end
      if (select == GLOBAL_IRQ_ENABLE) begin
        irq_enable <= wdata[NUM_IRQ-1:0] & IRQ_MASK;
      end
    end
  end

  assign ctrl = ctrl_q;
  assign sample_gap = irq_status[{1'b0, CNT_SAMPLE_GAP}];

  // Event inputs
  // Every input is registered here first, so the units' event logic and our counter adders sit
  // in different cycles.
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      for (int unsigned n = 0; n < NUM_COUNTERS; n++) begin
        counter_inc[n] <= '0;
      end
      event_level <= '0;
      smp_ready <= 1'b0;
      smp_flushing <= 1'b0;
    end else begin
      counter_inc[CNT_FIFO_OVERFLOW] <= COUNT_INC_W'(events.fifo_overflow);
      counter_inc[CNT_SAMPLE_GAP] <= COUNT_INC_W'(events.sample_gap);
      counter_inc[CNT_CHIP_UNDERRUN] <= COUNT_INC_W'(events.chip_underrun);
      counter_inc[CNT_PSUM_OVERFLOW] <= COUNT_INC_W'(events.psum_overflow);
      counter_inc[CNT_DUMPQ_OVERFLOW] <= COUNT_INC_W'(events.dumpq_overflow);
      counter_inc[CNT_LATE_UPDATE] <= COUNT_INC_W'(events.late_update);
      counter_inc[CNT_STALE_DROP] <= COUNT_INC_W'(events.stale_drop_nco) +
          COUNT_INC_W'(events.stale_drop_dump) + COUNT_INC_W'(events.stale_drop_loop);
      counter_inc[CNT_MEAS_OVERRUN] <= COUNT_INC_W'(events.meas_overrun);
      counter_inc[CNT_RECFIFO_OVERFLOW] <= COUNT_INC_W'(events.recfifo_overflow);
      counter_inc[CNT_MEAS_RING_FULL] <= COUNT_INC_W'(events.meas_ring_full);
      counter_inc[CNT_SYM_RING_FULL] <= COUNT_INC_W'(events.sym_ring_full);
      counter_inc[CNT_DMA_RESP_ERR] <= COUNT_INC_W'(events.dma_resp_err);
      counter_inc[CNT_BLANKED] <= COUNT_INC_W'(events.blanked);
      counter_inc[CNT_REG_REFUSED] <= COUNT_INC_W'(refused);
      counter_inc[CNT_ACQ_REFUSED] <= COUNT_INC_W'(events.acq_refused);
      counter_inc[CNT_RESERVED15] <= '0;

      event_level <= '0;
      event_level[IRQ_HIST_READY] <= events.hist_ready;
      event_level[IRQ_TIME_MARK] <= events.time_mark;
      event_level[IRQ_MEAS_EPOCH] <= events.meas_epoch;
      event_level[IRQ_CHAN_EVENT] <= events.chan_event;
      event_level[IRQ_ACQ_DONE] <= events.acq_done;
      event_level[IRQ_MEAS_RING_THR] <= events.meas_ring_thr;
      event_level[IRQ_SYM_RING_THR] <= events.sym_ring_thr;

      smp_ready <= events.smp_ready;
      smp_flushing <= events.smp_flushing;
    end
  end

  // Counters
  for (genvar n = 0; n < NUM_COUNTERS; n++) begin : g_counter
    if (n == 15) begin : g_reserved
      assign counter_value[n] = '0;
    end else begin : g_count
      logic clear;

      assign clear = write && (select == GLOBAL_COUNTER) &&
          (counter_index == COUNTER_IDX_W'(unsigned'(n)));

      lnt_reg_counter #(
          .WIDTH(COUNTER_W),
          .INC_W(COUNT_INC_W)
      ) u_counter (
          .clk  (clk_core),
          .rst_n(rst_core_n),
          .clear(clear),
          .inc  (counter_inc[n]),
          .value(counter_value[n])
      );
    end
  end

  // Interrupt status
  always_comb begin
    irq_set = event_level & IRQ_EVENT_MASK;
    for (int unsigned n = 0; n < NUM_COUNTERS; n++) begin
      irq_set[n] = (counter_inc[n] != '0) && IRQ_COUNTER_MASK[n];
    end
    irq_clear = '0;
    if (write && (select == GLOBAL_IRQ_STATUS)) begin
      irq_clear = wdata[NUM_IRQ-1:0];
    end
  end

  // A set in the cycle of a write-one-to-clear wins, so no event is lost.
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      irq_status <= '0;
      irq <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      irq <= |(irq_status & irq_enable);
    end
  end

  // Read data
  always_ff @(posedge clk_core) begin
    case (select)
      GLOBAL_ID: rdata <= ID_VALUE;
      GLOBAL_VERSION: rdata <= VERSION_VALUE;
      GLOBAL_CAPS: rdata <= CAPS_VALUE;
      GLOBAL_CTRL: rdata <= REG_DATA_W'(ctrl_q);
      GLOBAL_STATUS: begin
        rdata <= '0;
        rdata[STATUS_SMP_READY] <= smp_ready;
        rdata[STATUS_SMP_FLUSHING] <= smp_flushing;
      end
      GLOBAL_SCRATCH: rdata <= scratch;
      GLOBAL_IRQ_STATUS: rdata <= REG_DATA_W'(irq_status);
      GLOBAL_IRQ_ENABLE: rdata <= REG_DATA_W'(irq_enable);
      GLOBAL_IRQ_PENDING: rdata <= REG_DATA_W'(irq_status & irq_enable);
      GLOBAL_COUNTER: rdata <= counter_value[counter_index];
      default: rdata <= '0;
    endcase
  end

endmodule
