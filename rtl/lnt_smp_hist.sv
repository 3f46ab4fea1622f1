// Magnitude histogram of the converted samples for firmware gain control. Each
// sample adds one count for I and one for Q to the bin of its magnitude, in 16
// bins of eight steps. After 2^window samples the counts are copied to the host
// bank, the window count steps and counting starts again from zero.
module lnt_smp_hist
  import lnt_pkg::*;
#(
    parameter int unsigned HIST_WINDOW_W = 5,
    parameter int unsigned WINDOW_MAX = 24,
    parameter int unsigned COUNT_W = WINDOW_MAX + 2
) (
    input logic clk,
    input logic rst_n,

    // Settings, with a restart pulse at every write of them
    input logic                     enable,
    input logic [HIST_WINDOW_W-1:0] window,
    input logic                     restart,

    // Sample tap
    input logic                       in_valid,
    input logic signed [SAMPLE_W-1:0] in_i,
    input logic signed [SAMPLE_W-1:0] in_q,

    // Host bank
    output logic [ HIST_BINS-1:0][COUNT_W-1:0] bank,
    output logic [REG_DATA_W-1:0]              windows_done,
    output logic                               window_end
);

  localparam int unsigned BIN_W = $clog2(HIST_BINS);
  localparam int unsigned BIN_SHIFT = SAMPLE_W - 1 - BIN_W;
  localparam int unsigned INC_W = 2;

  // Bin of one component, from the magnitude in steps of eight
  function automatic logic [BIN_W-1:0] bin_of(logic signed [SAMPLE_W-1:0] value);
    logic [SAMPLE_W-1:0] magnitude;
    logic [SAMPLE_W-1:0] step;
    magnitude = $unsigned(value[SAMPLE_W-1] ? -value : value);
    step = magnitude >> BIN_SHIFT;
    return (step > SAMPLE_W'(HIST_BINS - 1)) ? BIN_W'(HIST_BINS - 1) : step[BIN_W-1:0];
  endfunction

  logic tap_valid_q;
  logic [BIN_W-1:0] tap_bin_i_q;
  logic [BIN_W-1:0] tap_bin_q_q;
  logic [HIST_BINS-1:0][INC_W-1:0] increment;
  logic [HIST_BINS-1:0][COUNT_W-1:0] count_q;
  logic [WINDOW_MAX-1:0] window_mask;
  logic [WINDOW_MAX-1:0] samples_q;
  logic last_sample;

  // Bin lookup
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      tap_valid_q <= 1'b0;
    end else begin
      tap_valid_q <= in_valid && enable;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      tap_bin_i_q <= bin_of(in_i);
      tap_bin_q_q <= bin_of(in_q);
    end
  end

  // Counting
  always_comb begin
    for (int unsigned b = 0; b < HIST_BINS; b++) begin
      increment[b] = INC_W'(tap_bin_i_q == BIN_W'(b)) + INC_W'(tap_bin_q_q == BIN_W'(b));
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < WINDOW_MAX; b++) begin
      window_mask[b] = b < window;
    end
  end

  assign last_sample = samples_q == window_mask;
  // A restart drops the sample in flight, together with any window it closes
  assign window_end  = tap_valid_q && last_sample && !restart;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      count_q   <= '0;
      samples_q <= '0;
    end else if (tap_valid_q) begin
      for (int unsigned b = 0; b < HIST_BINS; b++) begin
        count_q[b] <= last_sample ? '0 : count_q[b] + COUNT_W'(increment[b]);
      end
      samples_q <= last_sample ? '0 : samples_q + 1'b1;
    end
  end

  // Host bank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank <= '0;
      windows_done <= '0;
    end else if (window_end) begin
      for (int unsigned b = 0; b < HIST_BINS; b++) begin
        bank[b] <= count_q[b] + COUNT_W'(increment[b]);
      end
      windows_done <= windows_done + 1'b1;
    end
  end

endmodule
