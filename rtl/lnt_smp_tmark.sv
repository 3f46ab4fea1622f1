// Time mark: a count of captured samples in the sample domain and a compare
// value armed from the core by a request/acknowledge handshake. When the sample
// being captured matches, time_mark is high for one sample clock, the mark
// disarms and the core sees a toggle that raises the TIME_MARK event. The mark
// disarms, and a pending request is dropped, whenever the sample link stops.
module lnt_smp_tmark
  import lnt_pkg::*;
(
    // Sample side
    input  logic clk_smp,
    input  logic rst_smp_n,
    input  logic smp_running,
    output logic time_mark,

    // Core side
    input  logic               clk_core,
    input  logic               rst_core_n,
    input  logic               core_running,
    input  logic               arm,
    input  logic [INDEX_W-1:0] arm_value,
    output logic               busy,
    output logic               armed,
    output logic               marked
);

  // A sample reset clears the toggle on the same edge as the link state. The
  // toggle takes two flops more than the state, as the write pointer of
  // lnt_smp_fifo does, so the link state that masks it arrives with or before
  // it.
  localparam int unsigned STATE_STAGES = 2;
  localparam int unsigned TOGGLE_STAGES = STATE_STAGES + 2;

  typedef enum logic [1:0] {
    ARM_IDLE,
    ARM_REQUEST,
    ARM_RELEASE
  } arm_state_e;

  arm_state_e arm_state_q;
  logic arm_req_q;
  logic [INDEX_W-1:0] compare_core_q;
  logic arm_ack_core;
  logic fired_core;
  logic fired_seen_q;

  logic arm_req_smp;
  logic arm_ack_q;
  logic accept;
  logic hit;
  logic armed_q;
  logic fired_q;
  logic [INDEX_W-1:0] count_q;
  logic [INDEX_W-1:0] compare_q;

  // Core side

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      arm_state_q <= ARM_IDLE;
      arm_req_q   <= 1'b0;
    end else begin
      case (arm_state_q)
        ARM_IDLE: begin
          if (arm) begin
            arm_state_q <= ARM_REQUEST;
            arm_req_q   <= 1'b1;
          end
        end
        ARM_REQUEST: begin
          if (arm_ack_core || !core_running) begin
            arm_state_q <= ARM_RELEASE;
            arm_req_q   <= 1'b0;
          end
        end
        ARM_RELEASE: begin
          if (!arm_ack_core) begin
            arm_state_q <= ARM_IDLE;
          end
        end
        default: begin
          arm_state_q <= ARM_IDLE;
          arm_req_q   <= 1'b0;
        end
      endcase
    end
  end

  // Held from the arm request until the next one, which the handshake keeps
  // apart by several sample clocks
  always_ff @(posedge clk_core) begin
    if (arm && (arm_state_q == ARM_IDLE)) begin
      compare_core_q <= arm_value;
    end
  end

  assign busy = arm_state_q != ARM_IDLE;

  lnt_sync #(
      .WIDTH (1),
      .STAGES(STATE_STAGES)
  ) u_ack_sync (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .d    (arm_ack_q),
      .q    (arm_ack_core)
  );

  lnt_sync #(
      .WIDTH (1),
      .STAGES(STATE_STAGES)
  ) u_armed_sync (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .d    (armed_q),
      .q    (armed)
  );

  lnt_sync #(
      .WIDTH (1),
      .STAGES(TOGGLE_STAGES)
  ) u_fired_sync (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .d    (fired_q),
      .q    (fired_core)
  );

  // The seen copy follows the toggle even while the link is down, so nothing
  // that happened then is reported later.
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      fired_seen_q <= 1'b0;
    end else begin
      fired_seen_q <= fired_core;
    end
  end

  assign marked = core_running && (fired_core != fired_seen_q);

  // Sample side

  lnt_sync #(
      .WIDTH (1),
      .STAGES(STATE_STAGES)
  ) u_req_sync (
      .clk  (clk_smp),
      .rst_n(rst_smp_n),
      .d    (arm_req_q),
      .q    (arm_req_smp)
  );

  // A plain 48-bit increment and compare, with a 25 ns cycle to do it in
  always_ff @(posedge clk_smp) begin
    if (!rst_smp_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + 1'b1;
    end
  end

  assign accept = arm_req_smp && !arm_ack_q && smp_running;
  assign hit = armed_q && (count_q == compare_q);

  always_ff @(posedge clk_smp) begin
    if (!rst_smp_n) begin
      arm_ack_q <= 1'b0;
      armed_q   <= 1'b0;
      fired_q   <= 1'b0;
      time_mark <= 1'b0;
    end else begin
      arm_ack_q <= arm_req_smp && smp_running;
      time_mark <= hit;
      if (hit) begin
        fired_q <= !fired_q;
      end
      if (!smp_running) begin
        armed_q <= 1'b0;
      end else if (accept) begin
        armed_q <= 1'b1;
      end else if (hit) begin
        armed_q <= 1'b0;
      end
    end
  end

  // The core value is stable here, so this is a static crossing under the
  // handshake and is timed as such.
  always_ff @(posedge clk_smp) begin
    if (accept) begin
      compare_q <= compare_core_q;
    end
  end

endmodule
