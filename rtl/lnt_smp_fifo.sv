// Sample FIFO from clk_smp to clk_core, with Gray pointers through lnt_sync.
// After a reset of either domain a flush handshake starts both pointers from
// zero. The core raises flush_req, the sample side stops writing, clears its
// pointer and answers FLUSHED, and samples flow again once the core has dropped
// the request and seen the sample side running.
module lnt_smp_fifo #(
    parameter int unsigned WIDTH = 18,
    parameter int unsigned DEPTH = 16
) (
    // Sample side
    input  logic             clk_smp,
    input  logic             rst_smp_n,
    input  logic             wr_valid,
    input  logic [WIDTH-1:0] wr_data,
    output logic             wr_running,
    output logic             wr_written,
    output logic             wr_dropped,
    // Core side
    input  logic             clk_core,
    input  logic             rst_core_n,
    output logic             rd_valid,
    input  logic             rd_pop,
    output logic [WIDTH-1:0] rd_data,
    output logic             rd_running,
    output logic             rd_ready,
    output logic             rd_flushing,
    output logic             rd_lost
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;

  // A sample reset moves the write pointer out of Gray order on the same edge
  // as the link state. The pointer takes two flops more than the state, so it
  // reaches the core no earlier than the state change that stops its use while
  // the state arrives less than two core periods after the pointer. The read
  // pointer needs no margin, because the words written while it is wrong are
  // flushed.
  localparam int unsigned STATE_STAGES = 2;
  localparam int unsigned WRITE_POINTER_STAGES = STATE_STAGES + 2;
  localparam int unsigned READ_POINTER_STAGES = 3;

  if (DEPTH < 4 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("lnt_smp_fifo needs a power-of-two depth of at least four");
  end

  // The sample-side state crosses to the core as it is, so every transition
  // other than reset changes exactly one bit.
  typedef enum logic [1:0] {
    SMP_STOPPED = 2'b00,
    SMP_FLUSHED = 2'b01,
    SMP_RUN     = 2'b11
  } smp_state_e;

  typedef enum logic [1:0] {
    CORE_FLUSH,
    CORE_RELEASE,
    CORE_RUN
  } core_state_e;

  function automatic logic [PTR_W-1:0] to_gray(logic [PTR_W-1:0] binary);
    return binary ^ (binary >> 1);
  endfunction

  smp_state_e smp_state_q;
  smp_state_e smp_state_next;
  logic [1:0] smp_state_bits_core;
  smp_state_e smp_state_core;
  core_state_e core_state_q;
  core_state_e core_state_next;
  logic flush_req_q;
  logic flush_req_smp;

  logic [PTR_W-1:0] wptr_q;
  logic [PTR_W-1:0] wptr_gray_q;
  logic [PTR_W-1:0] wptr_gray_core;
  logic [PTR_W-1:0] rptr_q;
  logic [PTR_W-1:0] rptr_gray_q;
  logic [PTR_W-1:0] rptr_gray_smp;
  logic full;
  logic empty;
  logic pop;

  // Sample side

  lnt_sync #(
      .WIDTH (1),
      .STAGES(STATE_STAGES)
  ) u_flush_req_sync (
      .clk  (clk_smp),
      .rst_n(rst_smp_n),
      .d    (flush_req_q),
      .q    (flush_req_smp)
  );

  always_comb begin
    smp_state_next = smp_state_q;
    case (smp_state_q)
      SMP_STOPPED: if (flush_req_smp) smp_state_next = SMP_FLUSHED;
      SMP_FLUSHED: if (!flush_req_smp) smp_state_next = SMP_RUN;
      SMP_RUN:     if (flush_req_smp) smp_state_next = SMP_FLUSHED;
      default:     smp_state_next = SMP_STOPPED;
    endcase
  end

  always_ff @(posedge clk_smp) begin
    if (!rst_smp_n) begin
      smp_state_q <= SMP_STOPPED;
    end else begin
      smp_state_q <= smp_state_next;
    end
  end

  // Writing stops in the cycle the request is seen, and the pointer clears on
  // the same edge as the state leaves RUN.
  assign wr_running = (smp_state_q == SMP_RUN) && !flush_req_smp;

  // Read pointer, held clear until the sample side runs
  lnt_sync #(
      .WIDTH (PTR_W),
      .STAGES(READ_POINTER_STAGES)
  ) u_rptr_sync (
      .clk  (clk_smp),
      .rst_n(rst_smp_n && (smp_state_q == SMP_RUN)),
      .d    (rptr_gray_q),
      .q    (rptr_gray_smp)
  );

  assign full = wptr_gray_q == {~rptr_gray_smp[PTR_W-1-:2], rptr_gray_smp[PTR_W-3:0]};
  assign wr_written = wr_valid && wr_running && !full;
  assign wr_dropped = wr_valid && wr_running && full;

  always_ff @(posedge clk_smp) begin
    if (!rst_smp_n || !wr_running) begin
      wptr_q <= '0;
      wptr_gray_q <= '0;
    end else if (wr_written) begin
      wptr_q <= wptr_q + 1'b1;
      wptr_gray_q <= to_gray(wptr_q + 1'b1);
    end
  end

  // Storage
  lnt_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .wr_clk   (clk_smp),
      .wr_enable(wr_written),
      .wr_addr  (wptr_q[ADDR_W-1:0]),
      .wr_data  (wr_data),
      .rd_clk   (clk_core),
      .rd_enable(pop),
      .rd_addr  (rptr_q[ADDR_W-1:0]),
      .rd_data  (rd_data)
  );

  // Core side

  lnt_sync #(
      .WIDTH (2),
      .STAGES(STATE_STAGES)
  ) u_smp_state_sync (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .d    (smp_state_q),
      .q    (smp_state_bits_core)
  );

  assign smp_state_core = smp_state_e'(smp_state_bits_core);

  lnt_sync #(
      .WIDTH (PTR_W),
      .STAGES(WRITE_POINTER_STAGES)
  ) u_wptr_sync (
      .clk  (clk_core),
      .rst_n(rst_core_n && (core_state_q != CORE_FLUSH)),
      .d    (wptr_gray_q),
      .q    (wptr_gray_core)
  );

  // In RELEASE a sample side seen with bit 0 low has been reset, so we go back
  // and request again instead of waiting for a RUN that cannot come.
  always_comb begin
    core_state_next = core_state_q;
    case (core_state_q)
      CORE_FLUSH: begin
        if (smp_state_core == SMP_FLUSHED) core_state_next = CORE_RELEASE;
      end
      CORE_RELEASE: begin
        if (smp_state_core == SMP_RUN) core_state_next = CORE_RUN;
        else if (!smp_state_core[0]) core_state_next = CORE_FLUSH;
      end
      CORE_RUN: begin
        if (smp_state_core != SMP_RUN) core_state_next = CORE_FLUSH;
      end
      default: core_state_next = CORE_FLUSH;
    endcase
  end

  // The request is a flop of its own so that it crosses free of glitches, and
  // it is high during core reset to stop the writer.
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      core_state_q <= CORE_FLUSH;
      flush_req_q  <= 1'b1;
    end else begin
      core_state_q <= core_state_next;
      flush_req_q  <= core_state_next == CORE_FLUSH;
    end
  end

  // Delivery stops in the first cycle the sample side is seen leaving RUN
  assign rd_running = (core_state_q == CORE_RUN) && (smp_state_core == SMP_RUN);
  assign empty = wptr_gray_core == rptr_gray_q;
  assign rd_valid = rd_running && !empty;
  assign pop = rd_pop && rd_valid;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n || (core_state_q == CORE_FLUSH)) begin
      rptr_q <= '0;
      rptr_gray_q <= '0;
    end else if (pop) begin
      rptr_q <= rptr_q + 1'b1;
      rptr_gray_q <= to_gray(rptr_q + 1'b1);
    end
  end

  // Status
  assign rd_ready = core_state_q == CORE_RUN;
  assign rd_flushing = core_state_q != CORE_RUN;
  assign rd_lost = (core_state_q == CORE_RUN) && (smp_state_core != SMP_RUN);

endmodule
