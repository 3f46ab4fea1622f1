// Sample input unit. Samples are captured on clk_smp with their epoch flag and
// cross to clk_core through the async FIFO as raw 8-bit pairs. On the core side
// they are converted, counted in the histogram, freed of DC and blanked, then
// delivered with their index. The unit also serves the SMP register window and
// runs the time mark.
module lnt_smp_in
  import lnt_pkg::*;
(
    input  logic                              clk_smp,
    input  logic                              rst_smp_n,
    input  logic               [SAMPLE_W-1:0] smp_i,
    input  logic               [SAMPLE_W-1:0] smp_q,
    input  logic                              meas_epoch,
    output logic                              time_mark,
    input  logic                              clk_core,
    input  logic                              rst_core_n,
           lnt_smp_if.source                  smp,
           lnt_reg_if.slave                   reg_bus,
           lnt_event_if.smp_in                events
);

  localparam int unsigned FIFO_DEPTH = 16;
  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned BITS_W = 4;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned HOLD_W = 16;
  localparam int unsigned HIST_WINDOW_W = 5;
  localparam int unsigned WINDOW_MAX = 24;
  localparam int unsigned HIST_COUNT_W = WINDOW_MAX + 2;
  localparam int unsigned INDEX_HIGH_W = INDEX_W - REG_DATA_W;
  localparam int unsigned HIST_BIN_W = $clog2(HIST_BINS);

  // Accepted ranges and reset values
  localparam logic [BITS_W-1:0] BITS_MIN = 4'd2;
  localparam logic [BITS_W-1:0] BITS_MAX = 4'd8;
  localparam logic [SHIFT_W-1:0] DC_SHIFT_MIN = 5'd4;
  localparam logic [SHIFT_W-1:0] DC_SHIFT_MAX = 5'd20;
  localparam logic [HIST_WINDOW_W-1:0] WINDOW_MIN = 5'd4;
  localparam logic [BITS_W-1:0] BITS_RESET = 4'd8;
  localparam logic [SHIFT_W-1:0] DC_SHIFT_RESET = 5'd12;
  localparam logic [SAMPLE_W-1:0] THRESH_RESET = 8'hFF;
  localparam logic [HIST_WINDOW_W-1:0] WINDOW_RESET = 5'd16;

  // Register layouts
  typedef struct packed {
    logic [18:0]        reserved_31_13;
    logic [SHIFT_W-1:0] dc_shift;
    logic               reserved_7;
    logic               blank_en;
    logic               dc_en;
    logic               sign_mag;
    logic [BITS_W-1:0]  bits;
  } cfg_reg_t;

  typedef struct packed {
    logic [HOLD_W-1:0]   hold;
    logic [7:0]          reserved_15_8;
    logic [SAMPLE_W-1:0] thresh;
  } blank_reg_t;

  typedef struct packed {
    logic [22:0]              reserved_31_9;
    logic                     enable;
    logic [2:0]               reserved_7_5;
    logic [HIST_WINDOW_W-1:0] window;
  } hist_cfg_reg_t;

  typedef struct packed {
    logic [29:0] reserved_31_2;
    logic        flushing;
    logic        ready;
  } status_reg_t;

  typedef struct packed {
    logic [28:0] reserved_31_3;
    logic        armed;
    logic        busy;
    logic        arm;
  } tmark_ctrl_reg_t;

  // One written word, seen through each register layout
  typedef union packed {
    logic [REG_DATA_W-1:0] word;
    cfg_reg_t              cfg;
    blank_reg_t            blank;
    hist_cfg_reg_t         hist_cfg;
    tmark_ctrl_reg_t       tmark_ctrl;
  } write_word_t;

  // FIFO entry, raw as captured
  typedef struct packed {
    logic                ovf;
    logic                epoch;
    logic [SAMPLE_W-1:0] i;
    logic [SAMPLE_W-1:0] q;
  } entry_t;

  // Sample domain
  logic epoch_level;
  logic epoch_level_q;
  logic epoch_rise;
  logic capture_valid;
  logic capture_epoch;
  logic [SAMPLE_W-1:0] capture_i;
  logic [SAMPLE_W-1:0] capture_q;
  logic ovf_pending_q;
  logic epoch_pending_q;
  entry_t fifo_wr_entry;
  logic fifo_wr_running;
  logic fifo_written;
  logic fifo_dropped;

  // Core domain
  entry_t fifo_rd_entry;
  logic fifo_rd_valid;
  logic fifo_rd_pop;
  logic link_running;
  logic link_ready;
  logic link_flushing;
  logic link_lost;

  logic [BITS_W-1:0] cfg_bits_q;
  logic cfg_sign_mag_q;
  logic cfg_dc_en_q;
  logic cfg_blank_en_q;
  logic [SHIFT_W-1:0] cfg_dc_shift_q;
  logic [SAMPLE_W-1:0] blank_thresh_q;
  logic [HOLD_W-1:0] blank_hold_q;
  logic hist_enable_q;
  logic [HIST_WINDOW_W-1:0] hist_window_q;
  logic [REG_DATA_W-1:0] tmark_low_q;
  logic [INDEX_HIGH_W-1:0] tmark_high_q;
  logic [INDEX_HIGH_W-1:0] index_high_q;

  logic hist_valid;
  logic signed [SAMPLE_W-1:0] hist_i;
  logic signed [SAMPLE_W-1:0] hist_q;
  logic hist_restart;
  logic [HIST_BINS-1:0][HIST_COUNT_W-1:0] hist_bank;
  logic [REG_DATA_W-1:0] hist_windows;
  logic hist_window_end;
  logic [REG_DATA_W-1:0] dc_estimate;
  logic overflow_event;
  logic blanked_event;
  logic [INDEX_W-1:0] delivered;
  logic out_valid;
  logic out_ready;
  sample_t out_sample;

  logic tmark_arm;
  logic tmark_busy;
  logic tmark_armed;
  logic tmark_marked;

  // Measurement epoch
  // The synchronizer and the edge history reset high, so a level that is
  // already high when the sample reset ends is not taken for an edge.
  lnt_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b1)
  ) u_epoch_sync (
      .clk  (clk_smp),
      .rst_n(rst_smp_n),
      .d    (meas_epoch),
      .q    (epoch_level)
  );

  always_ff @(posedge clk_smp) begin
    if (!rst_smp_n) begin
      epoch_level_q <= 1'b1;
    end else begin
      epoch_level_q <= epoch_level;
    end
  end

  assign epoch_rise = epoch_level && !epoch_level_q;

  // Sample capture
  always_ff @(posedge clk_smp) begin
    if (!rst_smp_n) begin
      capture_valid <= 1'b0;
      capture_epoch <= 1'b0;
    end else begin
      capture_valid <= 1'b1;
      capture_epoch <= epoch_rise;
    end
  end

  always_ff @(posedge clk_smp) begin
    capture_i <= smp_i;
    capture_q <= smp_q;
  end

  // Overflow and epoch flags wait for the next entry that is written
  always_ff @(posedge clk_smp) begin
    if (!rst_smp_n || !fifo_wr_running) begin
      ovf_pending_q   <= 1'b0;
      epoch_pending_q <= 1'b0;
    end else if (fifo_dropped) begin
      ovf_pending_q   <= 1'b1;
      epoch_pending_q <= epoch_pending_q || capture_epoch;
    end else if (fifo_written) begin
      ovf_pending_q   <= 1'b0;
      epoch_pending_q <= 1'b0;
    end
  end

  assign fifo_wr_entry = '{
          ovf: ovf_pending_q,
          epoch: capture_epoch || epoch_pending_q,
          i: capture_i,
          q: capture_q
      };

  // Clock crossing
  lnt_smp_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk_smp    (clk_smp),
      .rst_smp_n  (rst_smp_n),
      .wr_valid   (capture_valid),
      .wr_data    (fifo_wr_entry),
      .wr_running (fifo_wr_running),
      .wr_written (fifo_written),
      .wr_dropped (fifo_dropped),
      .clk_core   (clk_core),
      .rst_core_n (rst_core_n),
      .rd_valid   (fifo_rd_valid),
      .rd_pop     (fifo_rd_pop),
      .rd_data    (fifo_rd_entry),
      .rd_running (link_running),
      .rd_ready   (link_ready),
      .rd_flushing(link_flushing),
      .rd_lost    (link_lost)
  );

  // Conditioning
  lnt_smp_cond #(
      .BITS_W (BITS_W),
      .SHIFT_W(SHIFT_W),
      .HOLD_W (HOLD_W)
  ) u_cond (
      .clk           (clk_core),
      .rst_n         (rst_core_n),
      .rd_valid      (fifo_rd_valid),
      .rd_pop        (fifo_rd_pop),
      .rd_ovf        (fifo_rd_entry.ovf),
      .rd_epoch      (fifo_rd_entry.epoch),
      .rd_i          (fifo_rd_entry.i),
      .rd_q          (fifo_rd_entry.q),
      .link_lost     (link_lost),
      .cfg_bits      (cfg_bits_q),
      .cfg_sign_mag  (cfg_sign_mag_q),
      .cfg_dc_en     (cfg_dc_en_q),
      .cfg_dc_shift  (cfg_dc_shift_q),
      .cfg_blank_en  (cfg_blank_en_q),
      .cfg_thresh    (blank_thresh_q),
      .cfg_hold      (blank_hold_q),
      .hist_valid    (hist_valid),
      .hist_i        (hist_i),
      .hist_q        (hist_q),
      .dc_estimate   (dc_estimate),
      .overflow_event(overflow_event),
      .blanked_event (blanked_event),
      .delivered     (delivered),
      .out_valid     (out_valid),
      .out_ready     (out_ready),
      .out_sample    (out_sample)
  );

  assign smp.valid  = out_valid;
  assign smp.sample = out_sample;
  assign out_ready  = smp.ready;

  // Histogram
  lnt_smp_hist #(
      .HIST_WINDOW_W  (HIST_WINDOW_W),
      .WINDOW_MAX(WINDOW_MAX),
      .COUNT_W   (HIST_COUNT_W)
  ) u_hist (
      .clk         (clk_core),
      .rst_n       (rst_core_n),
      .enable      (hist_enable_q),
      .window      (hist_window_q),
      .restart     (hist_restart),
      .in_valid    (hist_valid),
      .in_i        (hist_i),
      .in_q        (hist_q),
      .bank        (hist_bank),
      .windows_done(hist_windows),
      .window_end  (hist_window_end)
  );

  // Time mark
  lnt_smp_tmark u_tmark (
      .clk_smp     (clk_smp),
      .rst_smp_n   (rst_smp_n),
      .smp_running (fifo_wr_running),
      .time_mark   (time_mark),
      .clk_core    (clk_core),
      .rst_core_n  (rst_core_n),
      .core_running(link_running),
      .arm         (tmark_arm),
      .arm_value   ({tmark_high_q, tmark_low_q}),
      .busy        (tmark_busy),
      .armed       (tmark_armed),
      .marked      (tmark_marked)
  );

  // Events
  assign events.fifo_overflow = EVENT_INC_W'(overflow_event);
  assign events.sample_gap = EVENT_INC_W'(overflow_event) + EVENT_INC_W'(link_lost);
  assign events.blanked = EVENT_INC_W'(blanked_event);
  assign events.hist_ready = hist_window_end;
  assign events.time_mark = tmark_marked;
  assign events.smp_ready = link_ready;
  assign events.smp_flushing = link_flushing;

  // Register window

  logic access;
  logic access_read;
  logic [OFFSET_W-1:0] offset;
  logic aligned;
  logic [HIST_BIN_W-1:0] hist_bin;

  logic hit_cfg;
  logic hit_blank;
  logic hit_hist_cfg;
  logic hit_hist_seq;
  logic hit_dc_est;
  logic hit_status;
  logic hit_index_low;
  logic hit_index_high;
  logic hit_tmark_low;
  logic hit_tmark_high;
  logic hit_tmark_ctrl;
  logic hit_hist_bin;
  logic read_only;
  logic mapped;

  write_word_t write_word;
  logic refused;
  logic request_ok;
  logic error;
  logic write_ok;
  logic [REG_DATA_W-1:0] read_data;

  // No request is taken while the core domain is in reset
  lnt_reg_slave #(
      .BASE(SMP_BASE),
      .OFFSET_W(OFFSET_W)
  ) u_slave (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .reg_bus(reg_bus),
      .mapped(mapped),
      .read_only(read_only),
      .refused(refused),
      .read_data(read_data),
      .access(access),
      .offset(offset),
      .request_ok(request_ok),
      .error(error),
      .write_ok(write_ok)
  );

  assign access_read = access && !reg_bus.req_write;
  assign aligned = offset[1:0] == 2'b00;
  assign hist_bin = offset[2+:HIST_BIN_W];

  assign hit_cfg = offset == SMP_CFG[OFFSET_W-1:0];
  assign hit_blank = offset == SMP_BLANK[OFFSET_W-1:0];
  assign hit_hist_cfg = offset == SMP_HIST_CFG[OFFSET_W-1:0];
  assign hit_hist_seq = offset == SMP_HIST_SEQ[OFFSET_W-1:0];
  assign hit_dc_est = offset == SMP_DC_EST[OFFSET_W-1:0];
  assign hit_status = offset == SMP_STATUS[OFFSET_W-1:0];
  assign hit_index_low = offset == SMP_INDEX_LO[OFFSET_W-1:0];
  assign hit_index_high = offset == SMP_INDEX_HI[OFFSET_W-1:0];
  assign hit_tmark_low = offset == SMP_TMARK_LO[OFFSET_W-1:0];
  assign hit_tmark_high = offset == SMP_TMARK_HI[OFFSET_W-1:0];
  assign hit_tmark_ctrl = offset == SMP_TMARK_CTRL[OFFSET_W-1:0];
  assign hit_hist_bin = aligned &&
      (offset[OFFSET_W-1:2+HIST_BIN_W] == SMP_HIST_BIN0[OFFSET_W-1:2+HIST_BIN_W]);

  assign read_only = hit_hist_seq || hit_dc_est || hit_status || hit_index_low ||
      hit_index_high || hit_hist_bin;
  assign mapped = read_only || hit_cfg || hit_blank || hit_hist_cfg || hit_tmark_low ||
      hit_tmark_high || hit_tmark_ctrl;

  // Refused values
  assign write_word.word = reg_bus.req_wdata;

  always_comb begin
    refused = 1'b0;
    if (hit_cfg) begin
      refused = (write_word.cfg.bits < BITS_MIN) || (write_word.cfg.bits > BITS_MAX) ||
          (write_word.cfg.dc_shift < DC_SHIFT_MIN) || (write_word.cfg.dc_shift > DC_SHIFT_MAX);
    end
    if (hit_hist_cfg) begin
      refused = (write_word.hist_cfg.window < WINDOW_MIN) ||
          (write_word.hist_cfg.window > HIST_WINDOW_W'(WINDOW_MAX));
    end
    if (hit_tmark_ctrl) begin
      refused = write_word.tmark_ctrl.arm && (tmark_busy || !link_ready);
    end
  end

  assign hist_restart = write_ok && hit_hist_cfg;
  assign tmark_arm = write_ok && hit_tmark_ctrl && write_word.tmark_ctrl.arm;

  // Writable registers
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      cfg_bits_q <= BITS_RESET;
      cfg_sign_mag_q <= 1'b0;
      cfg_dc_en_q <= 1'b0;
      cfg_blank_en_q <= 1'b0;
      cfg_dc_shift_q <= DC_SHIFT_RESET;
      blank_thresh_q <= THRESH_RESET;
      blank_hold_q <= '0;
      hist_enable_q <= 1'b0;
      hist_window_q <= WINDOW_RESET;
      tmark_low_q <= '0;
      tmark_high_q <= '0;
    end else if (write_ok) begin
      if (hit_cfg) begin
        cfg_bits_q <= write_word.cfg.bits;
        cfg_sign_mag_q <= write_word.cfg.sign_mag;
        cfg_dc_en_q <= write_word.cfg.dc_en;
        cfg_blank_en_q <= write_word.cfg.blank_en;
        cfg_dc_shift_q <= write_word.cfg.dc_shift;
      end
      if (hit_blank) begin
        blank_thresh_q <= write_word.blank.thresh;
        blank_hold_q   <= write_word.blank.hold;
      end
      if (hit_hist_cfg) begin
        hist_enable_q <= write_word.hist_cfg.enable;
        hist_window_q <= write_word.hist_cfg.window;
      end
      if (hit_tmark_low) begin
        tmark_low_q <= write_word.word;
      end
      if (hit_tmark_high) begin
        tmark_high_q <= write_word.word[INDEX_HIGH_W-1:0];
      end
    end
  end

  // Index high half, latched by a read of the low half
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      index_high_q <= '0;
    end else if (access_read && !error && hit_index_low) begin
      index_high_q <= delivered[INDEX_W-1:REG_DATA_W];
    end
  end

  // Read data
  always_comb begin
    read_data = '0;
    if (hit_cfg) begin
      read_data = cfg_reg_t'{
          dc_shift: cfg_dc_shift_q,
          blank_en: cfg_blank_en_q,
          dc_en: cfg_dc_en_q,
          sign_mag: cfg_sign_mag_q,
          bits: cfg_bits_q,
          default: '0
      };
    end
    if (hit_blank) begin
      read_data = blank_reg_t'{hold: blank_hold_q, thresh: blank_thresh_q, default: '0};
    end
    if (hit_hist_cfg) begin
      read_data = hist_cfg_reg_t'{enable: hist_enable_q, window: hist_window_q, default: '0};
    end
    if (hit_hist_seq) begin
      read_data = hist_windows;
    end
    if (hit_dc_est) begin
      read_data = dc_estimate;
    end
    if (hit_status) begin
      read_data = status_reg_t'{flushing: link_flushing, ready: link_ready, default: '0};
    end
    if (hit_index_low) begin
      read_data = delivered[REG_DATA_W-1:0];
    end
    if (hit_index_high) begin
      read_data = REG_DATA_W'(index_high_q);
    end
    if (hit_tmark_low) begin
      read_data = tmark_low_q;
    end
    if (hit_tmark_high) begin
      read_data = REG_DATA_W'(tmark_high_q);
    end
    if (hit_tmark_ctrl) begin
      read_data = tmark_ctrl_reg_t'{armed: tmark_armed, busy: tmark_busy, default: '0};
    end
    if (hit_hist_bin) begin
      read_data = REG_DATA_W'(hist_bank[hist_bin]);
    end
  end

endmodule
