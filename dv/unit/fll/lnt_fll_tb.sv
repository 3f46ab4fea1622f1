// Unit testbench of the FLL paths: the half-sum products of lnt_dump's
// integration pipeline and the one-epoch FLL of lnt_disc, against the C++ side
module lnt_fll_tb;
  timeunit 1ps; timeprecision 1ps;

  import lnt_pkg::*;

  localparam int unsigned CORE_HALF_PS = 1250;
  localparam int unsigned SUMS = 2 * NUM_CORRELATORS;
  localparam int unsigned DUMP_CHANNELS = 3;
  localparam int unsigned DUMP_STEPS = 4000;
  localparam int unsigned DISC_CHANNELS = 4;
  localparam int unsigned DISC_RECORDS = 3000;
  localparam int unsigned PSUM_GAP = 12;
  localparam int unsigned WATCHDOG = 2_000_000;

  typedef int sums_t[SUMS];

  import "DPI-C" function void fll_dump_init(input int channel);
  import "DPI-C" function void fll_dump_psum(
    input int channel,
    input int mode,
    input int single_epoch,
    input int half,
    input int last,
    input int lost,
    input int sums[SUMS]
  );
  import "DPI-C" function void fll_dump_intg(
    input int channel,
    input longint cross_sum,
    input longint dot_sum
  );
  import "DPI-C" function void fll_disc_in(
    input int channel,
    input int gen,
    input int epoch,
    input int epochs,
    input int first,
    input int mode,
    input int single_epoch,
    input int sums[SUMS]
  );
  import "DPI-C" function void fll_disc_out(
    input int channel,
    input int e_fll_long,
    input int pref_pilot
  );
  import "DPI-C" function int fll_errors();
  import "DPI-C" function int fll_finish();

  logic clk_core;
  logic rst_core_n;
  int unsigned cycles;

  initial begin
    clk_core = 1'b0;
    forever #(CORE_HALF_PS) clk_core = ~clk_core;
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      cycles <= 0;
    end else begin
      cycles <= cycles + 1;
    end
    if (cycles > WATCHDOG) begin
      $fatal(1, "lnt_fll_tb: watchdog after %0d core cycles", cycles);
    end
  end

  //--------------------------------------------------------------------------
  // Integration pipeline of lnt_dump

  lnt_psum_if psum ();
  lnt_chip_req_if sec_port ();

  logic [NUM_CHANNELS-1:0][GEN_W-1:0] channel_gen;
  logic init_valid;
  logic [CHAN_W-1:0] init_channel;
  mode_e init_mode;
  logic init_accept;
  logic [NUM_CHANNELS-1:0] dump_single_epoch;
  logic intg_push;
  logic stale_drop;
  logic queue_overflow;

  // Outputs the bench does not look at
  /* verilator lint_off UNUSEDSIGNAL */
  logic init_done;
  intg_t intg_record;
  logic sym_push;
  sym_t sym_record;
  logic words_read;
  logic [CHAN_W-1:0] words_channel;
  logic words_parity;
  /* verilator lint_on UNUSEDSIGNAL */

  lnt_dump_accum u_accum (
      .clk           (clk_core),
      .rst_n         (rst_core_n),
      .psum          (psum),
      .channel_gen   (channel_gen),
      .init_valid    (init_valid),
      .init_channel  (init_channel),
      .init_mode     (init_mode),
      .init_sec_entry('0),
      .init_accept   (init_accept),
      .init_done     (init_done),
      .nh_code       ('0),
      .reg_sec_valid ('0),
      .reg_sec_offset('0),
      .single_epoch  (dump_single_epoch),
      .intg_push     (intg_push),
      .intg_record   (intg_record),
      .intg_full     (1'b0),
      .words_read    (words_read),
      .words_channel (words_channel),
      .words_parity  (words_parity),
      .words         ('0),
      .sym_push      (sym_push),
      .sym_record    (sym_record),
      .sym_room      (1'b1),
      .chan_cfg      ('0),
      .stale_drop    (stale_drop),
      .queue_overflow(queue_overflow),
      .sec_port      (sec_port)
  );

  // No secondary phase is valid here, so the chip port stays quiet
  assign sec_port.req_ready = 1'b1;
  assign sec_port.rsp_valid = 1'b0;
  assign sec_port.rsp_chips = '0;

  always_ff @(posedge clk_core) begin
    if (rst_core_n && intg_push) begin
      fll_dump_intg(int'(intg_record.channel), intg_record.fll_cross, intg_record.fll_dot);
    end
    if (rst_core_n && (stale_drop || queue_overflow || sec_port.req_valid)) begin
      $error("lnt_fll_tb: stale drop, overflow or secondary request in the dump pipeline");
    end
  end

  function automatic int random_sum(int unsigned width);
    int unsigned bits;
    bits = $urandom();
    case ($urandom_range(3))
      0: return int'(signed'(bits[7:0]));
      default: return int'(bits << (32 - width)) >>> (32 - width);
    endcase
  endfunction

  task automatic dump_start(input int channel, input int mode);
    @(negedge clk_core);
    init_valid = 1'b1;
    init_channel = CHAN_W'(channel);
    init_mode = mode_e'(mode);
    do @(posedge clk_core); while (!init_accept);
    fll_dump_init(channel);
    @(negedge clk_core);
    init_valid = 1'b0;
    repeat (PSUM_GAP) @(posedge clk_core);
  endtask

  task automatic dump_psum(input int channel, input int mode, input int epoch, input bit half,
                           input bit last, input bit lost);
    psum_t record;
    sums_t sums;
    record = '0;
    record.channel = CHAN_W'(channel);
    record.gen = channel_gen[channel];
    record.epoch = EPOCH_W'(epoch);
    record.half = half;
    record.last = last;
    record.lost = lost;
    for (int k = 0; k < NUM_CORRELATORS; k++) begin
      sums[k] = random_sum(ACC_W);
      sums[NUM_CORRELATORS+k] = random_sum(ACC_W);
      record.sum_i[k] = acc_t'(sums[k]);
      record.sum_q[k] = acc_t'(sums[NUM_CORRELATORS+k]);
    end
    @(negedge clk_core);
    psum.valid[0] = 1'b1;
    psum.psum[0] = record;
    do @(posedge clk_core); while (!psum.ready[0]);
    fll_dump_psum(channel, mode, int'(dump_single_epoch[channel]), int'(half), int'(last),
                  int'(lost), sums);
    @(negedge clk_core);
    psum.valid[0] = 1'b0;
    repeat (PSUM_GAP) @(posedge clk_core);
  endtask

  // Three channels interleaved, each restarted now and then in a new mode,
  // sometimes in the middle of an epoch
  task automatic run_dump();
    int mode[DUMP_CHANNELS];
    int epoch[DUMP_CHANNELS];
    bit half[DUMP_CHANNELS];
    int channel;
    bit last;
    bit lost;
    for (int c = 0; c < DUMP_CHANNELS; c++) begin
      mode[c] = 0;
    end
    for (int step = 0; step < DUMP_STEPS; step++) begin
      channel = $urandom_range(DUMP_CHANNELS - 1);
      if ((mode[channel] == 0) || ($urandom_range(199) == 0)) begin
        mode[channel] = $urandom_range(5, 1);
        epoch[channel] = $urandom_range(EPOCHS_PER_FRAME - 1);
        half[channel] = 1'($urandom_range(1));
        dump_start(channel * 7, mode[channel]);
      end
      if (!half[channel]) begin
        dump_single_epoch[channel*7] = 1'($urandom_range(1));
      end
      last = half[channel] && ($urandom_range(2) == 0);
      lost = half[channel] && ($urandom_range(7) == 0);
      dump_psum(channel * 7, mode[channel], epoch[channel], half[channel], last, lost);
      if (half[channel]) begin
        epoch[channel] = (epoch[channel] + 1) % EPOCHS_PER_FRAME;
      end
      half[channel] = !half[channel];
    end
    repeat (4 * PSUM_GAP) @(posedge clk_core);
  endtask

  //--------------------------------------------------------------------------
  // Discriminator unit

  lnt_intg_if intg ();
  lnt_disc_if disc ();
  lnt_seqctl_if seqctl ();
  lnt_reg_if disc_bus ();

  lnt_disc u_disc (
      .clk_core  (clk_core),
      .rst_core_n(rst_core_n),
      .intg      (intg),
      .disc      (disc),
      .seqctl    (seqctl),
      .reg_bus   (disc_bus)
  );

  assign disc.ready = 1'b1;
  assign disc.seq_busy = '0;
  assign disc_bus.req_valid = 1'b0;
  assign disc_bus.req_write = 1'b0;
  assign disc_bus.req_addr = '0;
  assign disc_bus.req_wdata = '0;
  assign disc_bus.req_wstrb = '0;

  int unsigned disc_given;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      disc_given <= 0;
    end else if (disc.valid) begin
      fll_disc_out(int'(disc.disc.channel), int'(disc.disc.e_fll_long),
                   int'(disc.disc.pref_pilot));
      disc_given <= disc_given + 1;
    end
  end

  // A one-epoch sum is two 26-bit partial sums; a small one now and then
  function automatic int one_epoch_sum();
    if ($urandom_range(7) == 0) begin
      return $urandom_range(64) - 32;
    end
    return random_sum(ACC_W) + random_sum(ACC_W);
  endfunction

  task automatic disc_record(input int channel, input int gen, input int epoch, input int epochs,
                             input bit first, input int mode, input sums_t sums);
    intg_t record;
    int unsigned given;
    record = '0;
    record.channel = CHAN_W'(channel);
    record.gen = GEN_W'(gen);
    record.epoch = EPOCH_W'(epoch);
    record.epochs = EPOCHS_W'(epochs);
    record.mode = mode_e'(mode);
    record.first = first;
    for (int k = 0; k < NUM_CORRELATORS; k++) begin
      record.sum_i[k] = intg_sum_t'(sums[k]);
      record.sum_q[k] = intg_sum_t'(sums[NUM_CORRELATORS+k]);
    end
    given = disc_given;
    @(negedge clk_core);
    intg.valid = 1'b1;
    intg.intg = record;
    do @(posedge clk_core); while (!intg.ready);
    fll_disc_in(channel, gen, epoch, epochs, int'(first), mode,
                int'(seqctl.single_epoch[channel]), sums);
    @(negedge clk_core);
    intg.valid = 1'b0;
    while (disc_given == given) @(posedge clk_core);
  endtask

  // Runs of one-epoch integrations on a few channels, with starts, longer
  // integrations, missing ones and prompt changes mixed in
  task automatic run_disc();
    int gen[DISC_CHANNELS];
    int epoch[DISC_CHANNELS];
    int mode[DISC_CHANNELS];
    bit started[DISC_CHANNELS];
    sums_t previous[DISC_CHANNELS];
    sums_t sums;
    int channel;
    int epochs;
    int record_gen;
    bit first;
    for (int c = 0; c < DISC_CHANNELS; c++) begin
      started[c] = 1'b0;
      gen[c] = c;
    end
    for (int r = 0; r < DISC_RECORDS; r++) begin
      channel = $urandom_range(DISC_CHANNELS - 1);
      first = 1'b0;
      record_gen = gen[channel];
      if (!started[channel] || ($urandom_range(39) == 0)) begin
        // A start, which now and then finds the generation number wrapped
        // round to the one in use
        first = 1'b1;
        if (!started[channel] || ($urandom_range(3) != 0)) begin
          gen[channel] = (gen[channel] + 1) % (1 << GEN_W);
          mode[channel] = $urandom_range(5, 1);
          epoch[channel] = $urandom_range(EPOCHS_PER_FRAME - 1);
        end
        started[channel] = 1'b1;
        record_gen = gen[channel];
      end else if ($urandom_range(19) == 0) begin
        // A late integration of the previous generation
        record_gen = (gen[channel] + (1 << GEN_W) - 1) % (1 << GEN_W);
      end
      epochs = ($urandom_range(9) == 0) ? 2 : 1;
      if ($urandom_range(29) == 0) begin
        epoch[channel] = (epoch[channel] + 1) % EPOCHS_PER_FRAME;
      end
      epoch[channel] = (epoch[channel] + epochs) % EPOCHS_PER_FRAME;
      if ($urandom_range(9) == 0) begin
        seqctl.single_epoch[channel*5] = ~seqctl.single_epoch[channel*5];
      end
      seqctl.pilot_confirmed[channel*5] = 1'($urandom_range(1));

      // Usually the previous sums turned by a common angle, plus noise
      for (int k = 0; k < SUMS; k++) begin
        sums[k] = one_epoch_sum();
      end
      if (!first && ($urandom_range(3) != 0)) begin
        for (int k = 0; k < NUM_CORRELATORS; k++) begin
          sums[k] = previous[channel][k] - (previous[channel][NUM_CORRELATORS+k] >>> 3) +
              ($urandom_range(64) - 32);
          sums[NUM_CORRELATORS+k] = previous[channel][NUM_CORRELATORS+k] +
              (previous[channel][k] >>> 3) + ($urandom_range(64) - 32);
        end
      end
      // Keep every sum within a one-epoch integration's range
      for (int k = 0; k < SUMS; k++) begin
        if (sums[k] > (1 << ACC_W)) sums[k] = 1 << ACC_W;
        if (sums[k] < -(1 << ACC_W)) sums[k] = -(1 << ACC_W);
      end
      previous[channel] = sums;
      disc_record(channel * 5, record_gen, epoch[channel], epochs, first, mode[channel], sums);
    end
  endtask

  //--------------------------------------------------------------------------
  // Sequence

  initial begin
    rst_core_n = 1'b0;
    channel_gen = '0;
    init_valid = 1'b0;
    init_channel = '0;
    init_mode = MODE_OFF;
    dump_single_epoch = '0;
    psum.valid = '0;
    psum.psum = '0;
    intg.valid = 1'b0;
    intg.intg = '0;
    seqctl.single_epoch = '0;
    seqctl.pilot_confirmed = '0;
    repeat (10) @(posedge clk_core);
    @(negedge clk_core);
    rst_core_n = 1'b1;
    repeat (10) @(posedge clk_core);

    fork
      run_dump();
      run_disc();
    join
    repeat (200) @(posedge clk_core);

    if (fll_finish() != 0) begin
      $error("lnt_fll_tb: fll_unit failed");
    end
    $finish;
  end

  // Each new mismatch found by the C++ side is an error here as well
  int errors_seen;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      errors_seen <= 0;
    end else if (fll_errors() != errors_seen) begin
      errors_seen <= fll_errors();
      $error("lnt_fll_tb: %0d mismatch(es) so far, see the messages above", fll_errors());
    end
  end

endmodule
