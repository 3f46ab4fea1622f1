// Epoch latch banks, eight entries a lane. A round whose sample carries the
// epoch flag latches every slot at its write-back, provided the banks are
// free and the reader is idle. When the last slot is in, the set is announced,
// and the banks stay closed to later epochs until the reader releases them. An
// epoch flag that finds the banks or the reader busy is refused and reported.
module lnt_nco_latch
  import lnt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Round starts
    input  logic               take,
    input  logic               take_epoch,
    input  logic [INDEX_W-1:0] take_index,
    output logic               round_latch,

    // Writes from the lanes
    input logic   [NUM_ENGINES-1:0]             wr_valid,
    input logic   [NUM_ENGINES-1:0][SLOT_W-1:0] wr_slot,
    input latch_t [NUM_ENGINES-1:0]             wr_data,

    // Reader
    output logic                 epoch,
    output logic   [INDEX_W-1:0] epoch_index,
    output logic                 missed,
    output logic                 pending,
    input  logic                 reader_busy,
    input  logic                 rd_en,
    input  logic   [ CHAN_W-1:0] rd_channel,
    output logic                 rd_valid,
    output latch_t               rd_data,
    input  logic                 done
);

  localparam logic [SLOT_W-1:0] SLOT_LAST = SLOT_W'(NUM_SLOTS - 1);

  typedef enum logic [1:0] {
    LATCH_IDLE  = 2'd0,
    LATCH_WRITE = 2'd1,
    LATCH_FULL  = 2'd2
  } latch_e;

  latch_e state_q;
  logic round_latch_q;
  logic epoch_q;
  logic missed_q;
  logic [INDEX_W-1:0] epoch_index_q;
  latch_t [NUM_ENGINES-1:0] bank_data;
  logic capture;
  logic last_write;
  logic [ENGINE_W-1:0] rd_engine;
  logic [SLOT_W-1:0] rd_slot;

  assign capture = take && take_epoch && (state_q == LATCH_IDLE) && !reader_busy;

  // Every lane writes its slots in the same cycles, so lane 0 marks the end
  assign last_write = wr_valid[0] && (wr_slot[0] == SLOT_LAST);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= LATCH_IDLE;
      round_latch_q <= 1'b0;
      epoch_q <= 1'b0;
      missed_q <= 1'b0;
      epoch_index_q <= '0;
    end else begin
      epoch_q <= 1'b0;
      missed_q <= take && take_epoch && !capture;
      if (take) begin
        round_latch_q <= capture;
      end
      case (state_q)
        LATCH_IDLE: begin
          if (capture) begin
            state_q <= LATCH_WRITE;
            epoch_index_q <= take_index;
          end
        end
        LATCH_WRITE: begin
          if (last_write) begin
            state_q <= LATCH_FULL;
            epoch_q <= 1'b1;
          end
        end
        LATCH_FULL: begin
          if (done) begin
            state_q <= LATCH_IDLE;
          end
        end
        default: begin
          state_q <= LATCH_IDLE;
        end
      endcase
    end
  end

  assign round_latch = round_latch_q;
  assign epoch = epoch_q;
  assign epoch_index = epoch_index_q;
  assign missed = missed_q;
  assign pending = state_q != LATCH_IDLE;

  // Banks, one array of eight entries a lane
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_bank
    latch_t bank_q[NUM_SLOTS];

    always_ff @(posedge clk) begin
      if (wr_valid[e]) begin
        bank_q[wr_slot[e]] <= wr_data[e];
      end
    end

    assign bank_data[e] = bank_q[rd_slot];
  end

  // Read port, one cycle
  assign rd_engine = rd_channel[CHAN_W-1:SLOT_W];
  assign rd_slot   = rd_channel[SLOT_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
      rd_data  <= '0;
    end else begin
      rd_valid <= rd_en;
      if (rd_en) begin
        rd_data <= '0;
        for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
          if (rd_engine == ENGINE_W'(e)) begin
            rd_data <= bank_data[e];
          end
        end
      end
    end
  end

endmodule
