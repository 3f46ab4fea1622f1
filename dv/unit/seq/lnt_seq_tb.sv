// Unit testbench of lnt_chan_seq: directed records, commands, searches and handoffs
module lnt_seq_tb;
  timeunit 1ps; timeprecision 1ps;

  import lnt_pkg::*;

  localparam int unsigned CORE_HALF_PS = 1250;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  // Cycles the bench's NCO spends starting a channel
  localparam int unsigned START_CYCLES = 8;
  // Cycles in which a withdrawn record must send no loop request
  localparam int unsigned WITHDRAW_WAIT = 40;

  // Register offsets in the sequencer window
  localparam reg_addr_t PLL_LOCK_THR = SEQ_BASE + 20'h000;
  localparam reg_addr_t DWELL_PULLIN = SEQ_BASE + 20'h00C;
  localparam reg_addr_t DWELL_PLL = SEQ_BASE + 20'h010;
  localparam reg_addr_t DWELL_SC = SEQ_BASE + 20'h014;
  localparam reg_addr_t AMBIG_EPOCHS = SEQ_BASE + 20'h018;
  localparam reg_addr_t FALLBACK_DWELL = SEQ_BASE + 20'h01C;
  localparam reg_addr_t RETRY_LIMIT = SEQ_BASE + 20'h020;
  localparam reg_addr_t LOSS_COUNT = SEQ_BASE + 20'h024;
  localparam reg_addr_t DWELL_FLL = SEQ_BASE + 20'h028;
  localparam reg_addr_t UNMAPPED = SEQ_BASE + 20'h02C;

  localparam int unsigned CMD_ACQUIRE = 1;
  localparam int unsigned CMD_STOP = 2;
  localparam int unsigned CMD_MANUAL = 3;
  localparam int unsigned CMD_AUTO = 4;

  // SEQ_CH_EVENT bits
  localparam int unsigned EV_STATE = 0;
  localparam int unsigned EV_CODE_LOSS = 1;
  localparam int unsigned EV_CARRIER_LOSS = 2;
  localparam int unsigned EV_SC_LOSS = 3;
  localparam int unsigned EV_ACQ_FAIL = 6;
  localparam int unsigned EV_START_LATE = 7;

  // Settings of the run: short dwells keep the cases small
  localparam int SET_PULLIN = 6;
  localparam int SET_FLL = 3;
  localparam int SET_PLL = 4;
  localparam int SET_LOSS = 3;
  localparam int SET_SC = 3;
  localparam int SET_AMBIG = 4;
  localparam int SET_FALLBACK = 2;
  localparam int SET_RETRY_SC = 1;
  localparam int SET_RETRY_ACQ = 2;

  localparam angle_t E_SC_COHERENT = 32'h1111_0000;
  localparam angle_t E_SC_NONCOHERENT = 32'h2222_0000;
  localparam logic [FREQ_W-1:0] F_SC = 32'd117_440_512;
  localparam logic [FREQ_W-1:0] F_TICK = 32'd219_687_577;
  localparam logic [INDEX_W-1:0] HANDOFF_INDEX = 48'd5_000_000;

  import "DPI-C" function void seq_handoff_ref(
    input int mode,
    input int unsigned code_phase,
    input int unsigned doppler,
    input longint unsigned first_index,
    input longint unsigned index,
    input int unsigned f_sc,
    input int unsigned f_tick,
    output longint unsigned start,
    output int unsigned tick,
    output int unsigned frac,
    output int unsigned epoch,
    output int unsigned b1c_freq,
    output int unsigned b1i_freq,
    output int unsigned code_freq
  );

  import "DPI-C" function int seq_ambiguity_ref(
    input int resid,
    input int epochs,
    input int window,
    inout longint sum,
    inout int covered
  );

  logic clk_core = 1'b0;
  logic rst_core_n = 1'b0;

  always #(CORE_HALF_PS) clk_core = !clk_core;

  lnt_disc_if discriminators ();
  lnt_loop_req_if loop_req ();
  lnt_seqctl_if seqctl ();
  lnt_chanctl_if chanctl ();
  lnt_chstat_if chstat ();
  lnt_phase_wr_if phase_wr ();
  lnt_phase_if phase ();
  lnt_cfg_if cfg ();
  lnt_reg_if seq_bus ();
  lnt_event_if events ();
  lnt_search_if search ();
  lnt_handoff_if handoff ();
  lnt_shadow_if shadow ();
  lnt_start_if start ();

  lnt_chan_seq u_chan_seq (
      .clk_core   (clk_core),
      .rst_core_n (rst_core_n),
      .disc       (discriminators),
      .loop_req   (loop_req),
      .seqctl     (seqctl),
      .chanctl    (chanctl),
      .chstat     (chstat),
      .phase_wr   (phase_wr),
      .phase      (phase),
      .cfg        (cfg),
      .reg_bus    (seq_bus),
      .events     (events),
      .search     (search),
      .handoff    (handoff),
      .loop_params(shadow),
      .start      (start)
  );

  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;

  function automatic logic [CHAN_W-1:0] chan(int c);
    return CHAN_W'(unsigned'(c));
  endfunction

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("lnt_seq_tb: %s", what);
    end
  endfunction

  always @(posedge clk_core) begin
    cycle <= cycle + 1;
    if (cycle > 64'(WATCHDOG_CYCLES)) begin
      $fatal(1, "lnt_seq_tb: watchdog after %0d core cycles", cycle);
    end
  end

  //--------------------------------------------------------------------------
  // The NCO: starts on a host GO or an accepted handoff, stops on a stop pulse

  logic [NUM_CHANNELS-1:0] host_go = '0;
  logic [NUM_CHANNELS-1:0] late_go = '0;
  logic [NUM_CHANNELS-1:0] host_stop = '0;
  logic [NUM_CHANNELS-1:0][1:0] run_q;
  logic [NUM_CHANNELS-1:0][GEN_W-1:0] gen_q;
  logic [NUM_CHANNELS-1:0] late_q;
  logic [NUM_CHANNELS-1:0] start_late_q;
  int unsigned countdown[NUM_CHANNELS];
  int unsigned stop_count[NUM_CHANNELS];
  int unsigned cancel_count[NUM_CHANNELS];

  logic offer_hold = 1'b0;
  logic offer_refuse = 1'b0;
  handoff_t offers[$];
  logic offer_taken;

  assign handoff.ready = !offer_hold;
  assign handoff.refused = offer_refuse;
  assign handoff.index = HANDOFF_INDEX;
  assign offer_taken = handoff.valid && handoff.ready;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      run_q <= '0;
      gen_q <= '0;
      late_q <= '0;
      start_late_q <= '0;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        countdown[c] <= 0;
      end
    end else begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        logic starting;
        starting = host_go[c] || late_go[c] ||
            (offer_taken && !offer_refuse && (handoff.start.channel == CHAN_W'(c)));
        if (starting) begin
          run_q[c] <= 2'd1;
          gen_q[c] <= gen_q[c] + 1'b1;
          late_q[c] <= late_go[c];
          start_late_q[c] <= 1'b0;
          countdown[c] <= START_CYCLES;
        end else if (chanctl.stop[c] && (run_q[c] != 2'd0)) begin
          run_q[c] <= 2'd0;
          gen_q[c] <= gen_q[c] + 1'b1;
          countdown[c] <= 0;
        end else if (countdown[c] == 1) begin
          countdown[c] <= 0;
          run_q[c] <= late_q[c] ? 2'd0 : 2'd2;
          start_late_q[c] <= late_q[c];
        end else if (countdown[c] > 1) begin
          countdown[c] <= countdown[c] - 1;
        end
      end
    end
  end

  assign chanctl.run = run_q;
  assign chanctl.host_stop = host_stop;
  assign chanctl.gen = gen_q;
  assign chanctl.start_late = start_late_q;

  always @(posedge clk_core) begin
    if (rst_core_n) begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (chanctl.stop[c]) stop_count[c]++;
        if (search.cancel[c]) cancel_count[c]++;
      end
      if (offer_taken) offers.push_back(handoff.start);
    end
  end

  //--------------------------------------------------------------------------
  // Loop requests and phase writes are collected as they leave

  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    logic nh;
    logic phase_valid;
    logic [SEC_OFFSET_W-1:0] offset;
  } phase_write_t;

  loop_req_t requests[$];
  phase_write_t phase_writes[$];

  assign loop_req.ready = 1'b1;

  always @(posedge clk_core) begin
    if (rst_core_n && loop_req.valid) requests.push_back(loop_req.req);
    if (rst_core_n && phase_wr.valid) begin
      phase_writes.push_back(phase_write_t'{
                             channel: phase_wr.channel,
                             nh: phase_wr.nh,
                             phase_valid: phase_wr.phase_valid,
                             offset: phase_wr.offset
                             });
    end
  end

  // Launches that took their detection from the launcher's write register,
  // recorded at each pick
  bit launch_forwarded[NUM_CHANNELS];

  always @(posedge clk_core) begin
    if (rst_core_n && u_chan_seq.u_launch.picking) begin
      launch_forwarded[u_chan_seq.u_launch.pick] = u_chan_seq.u_launch.forward;
    end
  end

  //--------------------------------------------------------------------------
  // Levels the bench sets

  logic [NUM_CHANNELS-1:0] b1i_ok = '1;
  logic [NUM_CHANNELS-1:0] pilot_ok = '1;
  logic step_ok = 1'b1;
  logic track_en = 1'b1;
  mode_e channel_mode[NUM_CHANNELS];

  always_comb begin
    cfg.ctrl = '0;
    cfg.ctrl.track_en = track_en;
    cfg.ctrl.acq_en = 1'b1;
    cfg.gap = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      cfg.chan[c] = '0;
      cfg.chan[c].mode = channel_mode[c];
      cfg.chan[c].epochs = EPOCHS_W'(1);
    end
  end

  assign start.b1i_ok = b1i_ok;
  assign start.pilot_ok = pilot_ok;
  assign search.step_ok = step_ok;
  assign shadow.f_sc = F_SC;
  assign shadow.f_tick = F_TICK;

  assign phase.nh_valid = '0;
  assign phase.nh_offset = '0;
  assign phase.sec_valid = '0;
  assign phase.sec_offset = '0;
  // An NH code of zeros gives every offset the same score, so bit sync never writes
  assign phase.nh_code = '0;

  logic [NUM_CHANNELS-1:0] take = '0;
  logic res_valid = 1'b0;
  acq_res_t res = '0;

  assign search.take = take;
  assign search.res_valid = res_valid;
  assign search.res = res;

  //--------------------------------------------------------------------------
  // Register access

  initial begin
    seq_bus.req_valid = 1'b0;
    seq_bus.req_write = 1'b0;
    seq_bus.req_addr = '0;
    seq_bus.req_wdata = '0;
    seq_bus.req_wstrb = '1;
  end

  task automatic reg_access(input bit write, input reg_addr_t addr, input reg_data_t wdata,
                            output reg_data_t rdata, output bit error);
    seq_bus.req_valid <= 1'b1;
    seq_bus.req_write <= write;
    seq_bus.req_addr <= addr;
    seq_bus.req_wdata <= wdata;
    seq_bus.req_wstrb <= '1;
    @(posedge clk_core);
    while (!seq_bus.req_ready) @(posedge clk_core);
    seq_bus.req_valid <= 1'b0;
    @(posedge clk_core);
    while (!seq_bus.rsp_valid) @(posedge clk_core);
    rdata = seq_bus.rsp_rdata;
    error = seq_bus.rsp_error;
  endtask

  task automatic reg_write(input reg_addr_t addr, input reg_data_t data, input bit expect_error,
                           input string what);
    reg_data_t rdata;
    bit error;
    reg_access(1'b1, addr, data, rdata, error);
    check(error == expect_error, $sformatf("%s: write of 0x%0h to 0x%05h answered %s", what, data,
                                           addr, error ? "SLVERR" : "OKAY"));
  endtask

  task automatic reg_read(input reg_addr_t addr, output reg_data_t data);
    bit error;
    reg_access(1'b0, addr, '0, data, error);
    check(!error, $sformatf("read of 0x%05h answered SLVERR", addr));
  endtask

  function automatic reg_addr_t channel_reg(int c, int register);
    return SEQ_BASE + 20'h100 + reg_addr_t'(16 * c + 4 * register);
  endfunction

  task automatic command(int c, int unsigned cmd, bit expect_error, string what);
    reg_write(channel_reg(c, 0), reg_data_t'(cmd), expect_error, what);
    repeat (2) @(posedge clk_core);
  endtask

  task automatic read_state(int c, output reg_data_t data);
    reg_read(channel_reg(c, 1), data);
  endtask

  task automatic read_events(int c, output reg_data_t data);
    reg_read(channel_reg(c, 2), data);
  endtask

  task automatic clear_events(int c);
    reg_write(channel_reg(c, 2), 32'hFF, 1'b0, "event clear");
  endtask

  task automatic expect_event(int c, int bit_index, bit expected, string what);
    reg_data_t data;
    read_events(c, data);
    check(data[bit_index] == expected, $sformatf("channel %0d %s: event bit %0d is %0d", c, what,
                                                  bit_index, data[bit_index]));
  endtask

  task automatic expect_state(int c, chan_state_e state, string what);
    check(chstat.state[c] == state, $sformatf("channel %0d %s: state %s, expected %s", c, what,
                                               chstat.state[c].name(), state.name()));
  endtask

  //--------------------------------------------------------------------------
  // Records

  logic [EPOCH_W-1:0] epoch_tag[NUM_CHANNELS];
  logic [FREQ_W-1:0] next_word = 32'h0123_4000;

  typedef struct {
    int unsigned epochs;
    bit pll_ok;
    bit code_ok;
    bit sc_ok;
    int resid;
    bit stale;
  } rec_spec_t;

  function automatic rec_spec_t spec(int unsigned epochs = 1, bit pll_ok = 1, bit code_ok = 1,
                                     bit sc_ok = 0, int resid = 0, bit stale = 0);
    rec_spec_t s;
    s.epochs = epochs;
    s.pll_ok = pll_ok;
    s.code_ok = code_ok;
    s.sc_ok = sc_ok;
    s.resid = resid;
    s.stale = stale;
    return s;
  endfunction

  // Sends one record of channel c and returns its loop request and the NCO
  // words the record carried after its dump. A record that stops its channel
  // must send no loop request.
  task automatic send(input int c, input rec_spec_t s, output loop_req_t req,
                      output disc_t rec, input bit withdrawn = 1'b0);
    int unsigned waited;
    rec = '0;
    epoch_tag[c] = epoch_tag[c] + EPOCH_W'(s.epochs);
    rec.channel = chan(c);
    rec.gen = s.stale ? gen_q[c] - 1'b1 : gen_q[c];
    rec.epoch = epoch_tag[c];
    rec.epochs = EPOCHS_W'(s.epochs);
    rec.mode = channel_mode[c];
    rec.e_pll = 32'h0000_1000;
    rec.e_fll = 32'h0000_2000;
    rec.e_fll_long = 32'h0000_3000;
    rec.dll = 32'h0000_4000;
    rec.e_sc_coherent = E_SC_COHERENT;
    rec.e_sc_noncoherent = E_SC_NONCOHERENT;
    rec.cn0 = s.code_ok ? 16'h2000 : 16'h1000;
    rec.pll_metric = s.pll_ok ? 16'sh6000 : 16'sh1000;
    rec.sc_metric = s.sc_ok ? 16'sh6000 : 16'sh1000;
    next_word = next_word + 32'h0001_0001;
    rec.in_force.b1c_freq = next_word - 32'h10;
    rec.in_force.next_b1c_freq = next_word;
    rec.in_force.next_b1i_freq = ~next_word;
    rec.in_force.delay_resid = s.resid;
    requests.delete();
    discriminators.disc <= rec;
    discriminators.valid <= 1'b1;
    @(posedge clk_core);
    while (!discriminators.ready) @(posedge clk_core);
    discriminators.valid <= 1'b0;
    req = '0;
    if (withdrawn) begin
      repeat (WITHDRAW_WAIT) @(posedge clk_core);
      check(requests.size() == 0, $sformatf(
            "channel %0d: a loop request for the record that stops the channel", c));
      requests.delete();
      return;
    end
    waited = 0;
    while (requests.size() == 0) begin
      @(posedge clk_core);
      waited++;
      if (waited > 100) begin
        $fatal(1, "lnt_seq_tb: no loop request for a record of channel %0d", c);
      end
    end
    req = requests.pop_front();
    check(req.channel == rec.channel && req.epoch == rec.epoch && req.in_force == rec.in_force,
          $sformatf("channel %0d: loop request does not carry its record", c));
    @(posedge clk_core);
  endtask

  // A record whose loop request should show the given state and commit
  task automatic step(input int c, input rec_spec_t s, input chan_state_e state, input bit commit,
                      input string what, output loop_req_t req, output disc_t rec);
    send(c, s, req, rec);
    check(req.state == state, $sformatf("channel %0d %s: request state %s, expected %s", c, what,
                                        req.state.name(), state.name()));
    check(req.commit == commit, $sformatf("channel %0d %s: commit %0d", c, what, req.commit));
  endtask

  // The record that stops the channel
  task automatic leave(input int c, input rec_spec_t s, input string what, output disc_t rec);
    loop_req_t req;
    int unsigned stops = stop_count[c];
    send(c, s, req, rec, 1'b1);
    check(stop_count[c] == stops + 1, $sformatf("channel %0d %s: no stop", c, what));
  endtask

  task automatic steps(input int c, input int count, input rec_spec_t s, input chan_state_e state,
                       input string what);
    loop_req_t req;
    disc_t rec;
    for (int k = 0; k < count; k++) begin
      step(c, s, state, 1'b1, $sformatf("%s, record %0d", what, k), req, rec);
    end
  endtask

  //--------------------------------------------------------------------------
  // Channel starts, searches and handoffs

  task automatic go(input int c, input bit late = 1'b0);
    if (late) late_go[c] <= 1'b1;
    else host_go[c] <= 1'b1;
    @(posedge clk_core);
    host_go[c] <= 1'b0;
    late_go[c]  <= 1'b0;
    repeat (4) @(posedge clk_core);
  endtask

  task automatic wait_running(int c);
    int unsigned waited = 0;
    while (run_q[c] != 2'd2) begin
      @(posedge clk_core);
      waited++;
      if (waited > 100) $fatal(1, "lnt_seq_tb: channel %0d does not run", c);
    end
    repeat (2) @(posedge clk_core);
  endtask

  task automatic take_request(int c);
    int unsigned waited = 0;
    while (!search.pending[c]) begin
      @(posedge clk_core);
      waited++;
      if (waited > 50) begin
        check(1'b0, $sformatf("channel %0d: no pending request to take", c));
        return;
      end
    end
    take[c] <= 1'b1;
    @(posedge clk_core);
    take[c] <= 1'b0;
    @(posedge clk_core);
    check(!search.pending[c], $sformatf("channel %0d: request still pending after its take", c));
  endtask

  task automatic report(int c, bit detected, int unsigned code_phase = 0,
                        logic [FREQ_W-1:0] doppler = '0, logic [INDEX_W-1:0] first_index = '0);
    res <= acq_res_t'{
        channel: chan(c),
        detected: detected,
        code_phase: ACQ_PHASE_W'(code_phase),
        doppler: doppler,
        index: first_index
    };
    res_valid <= 1'b1;
    @(posedge clk_core);
    res_valid <= 1'b0;
    repeat (2) @(posedge clk_core);
  endtask

  // Waits for the two phase clears and the offer of channel c, and checks the
  // offer against the reference start of the detection
  task automatic expect_handoff(input int c, input int unsigned code_phase,
                                input logic [FREQ_W-1:0] doppler,
                                input logic [INDEX_W-1:0] first_index, input int unsigned hold);
    longint unsigned start_ref;
    int unsigned tick_ref, frac_ref, epoch_ref, b1c_ref, b1i_ref, code_ref;
    int unsigned waited = 0;
    handoff_t offer;
    offer_hold <= 1'b1;
    while (!handoff.valid) begin
      @(posedge clk_core);
      waited++;
      if (waited > 2000) begin
        check(1'b0, $sformatf("channel %0d: no handoff offered", c));
        offer_hold <= 1'b0;
        return;
      end
    end
    repeat (hold) @(posedge clk_core);
    offer_hold <= 1'b0;
    @(posedge clk_core);
    while (offers.size() == 0) @(posedge clk_core);
    offer = offers.pop_front();

    check(phase_writes.size() == 2, $sformatf("channel %0d: %0d phase writes before the offer", c,
                                              phase_writes.size()));
    if (phase_writes.size() == 2) begin
      check(phase_writes[0] == phase_write_t'{channel: chan(c), nh: 1'b1, default: '0} &&
                phase_writes[1] == phase_write_t'{channel: chan(c), nh: 1'b0, default: '0},
            $sformatf("channel %0d: phase clears are not NH then secondary", c));
    end
    phase_writes.delete();

    seq_handoff_ref(int'(channel_mode[c]), code_phase, doppler, 64'(first_index), 64'(HANDOFF_INDEX), F_SC,
                    F_TICK, start_ref, tick_ref, frac_ref, epoch_ref, b1c_ref, b1i_ref,
                    code_ref);
    check(offer.channel == chan(c), "handoff offered for another channel");
    check(offer.start == INDEX_W'(start_ref), $sformatf(
          "channel %0d: start sample %0d, expected %0d", c, offer.start, start_ref));
    check(offer.tick == TICK_W'(tick_ref) && offer.frac == frac_ref, $sformatf(
          "channel %0d: code position %0d + 0x%08h, expected %0d + 0x%08h", c, offer.tick,
          offer.frac, tick_ref, frac_ref));
    check(offer.epoch == EPOCH_W'(epoch_ref), $sformatf("channel %0d: epoch %0d, expected %0d", c,
                                                         offer.epoch, epoch_ref));
    check(offer.code_freq == code_ref && offer.b1i_freq == b1i_ref,
          $sformatf("channel %0d: words 0x%08h 0x%08h, expected 0x%08h 0x%08h", c,
                    offer.code_freq, offer.b1i_freq, code_ref, b1i_ref));
    if (channel_mode[c] != MODE_B1I_LEGACY) begin
      check(offer.b1c_freq == b1c_ref, $sformatf("channel %0d: B1C word 0x%08h, expected 0x%08h",
                                                 c, offer.b1c_freq, b1c_ref));
    end
  endtask

  //--------------------------------------------------------------------------
  // Cases

  // Takes a started channel of mode 5 through PULL_IN, PLL_LOCK and SC_ENABLE
  task automatic to_ambiguity(int c);
    go(c);
    wait_running(c);
    steps(c, SET_PULLIN, spec(), STATE_PULL_IN, "pull-in");
    steps(c, SET_PLL, spec(), STATE_PLL_LOCK, "PLL lock");
    expect_state(c, STATE_SC_ENABLE, "after the declaration");
    steps(c, SET_SC, spec(.sc_ok(1)), STATE_SC_ENABLE, "subcarrier lock");
    expect_state(c, STATE_AMBIGUITY, "after the subcarrier dwell");
  endtask

  task automatic case_registers();
    reg_data_t data;
    reg_read(DWELL_FLL, data);
    check(data == 0, $sformatf("SEQ_DWELL_FLL resets to %0d", data));
    reg_read(RETRY_LIMIT, data);
    check(data == 32'h303, $sformatf("SEQ_RETRY_LIMIT resets to 0x%0h", data));
    reg_write(DWELL_FLL, 0, 1'b0, "SEQ_DWELL_FLL of 0");
    reg_write(DWELL_FLL, 65535, 1'b0, "SEQ_DWELL_FLL of 65535");
    reg_read(DWELL_FLL, data);
    check(data == 65535, "SEQ_DWELL_FLL reads back");
    reg_write(UNMAPPED, 1, 1'b1, "unmapped offset after SEQ_DWELL_FLL");
    reg_write(DWELL_SC, 0, 1'b1, "SEQ_DWELL_SC of 0");
    reg_write(RETRY_LIMIT, 32'h0003, 1'b1, "RETRY_LIMIT.ACQ of 0");

    reg_write(DWELL_PULLIN, SET_PULLIN, 1'b0, "settings");
    reg_write(DWELL_FLL, SET_FLL, 1'b0, "settings");
    reg_write(DWELL_PLL, SET_PLL, 1'b0, "settings");
    reg_write(LOSS_COUNT, SET_LOSS, 1'b0, "settings");
    reg_write(DWELL_SC, SET_SC, 1'b0, "settings");
    reg_write(AMBIG_EPOCHS, SET_AMBIG, 1'b0, "settings");
    reg_write(FALLBACK_DWELL, SET_FALLBACK, 1'b0, "settings");
    reg_write(RETRY_LIMIT, (SET_RETRY_ACQ << 8) | SET_RETRY_SC, 1'b0, "settings");
    reg_read(PLL_LOCK_THR, data);
    check(data == 32'h4CCD, "SEQ_PLL_LOCK_THR reset value");
  endtask

  // Joint mode from the start to coherent tracking, fallback and a code loss,
  // then a failed and a confirmed search and the handoff
  task automatic case_joint(int c);
    loop_req_t req;
    disc_t rec;
    reg_data_t data;
    longint ref_sum = 0;
    int ref_covered = 0;
    int verdict;
    int resid[10] = '{32'h5000_0000, 32'h5000_0000, 32'h5000_0000, 32'h5000_0000,
                      32'h4000_0000, 32'h7FFF_FFFF,
                      32'h4000_0000, -32'h4000_0000, 32'h4000_0000, 32'h4000_0000};
    int epochs[10] = '{1, 1, 1, 1, 3, 1, 1, 1, 1, 1};

    go(c);
    expect_state(c, STATE_HANDOFF, "while starting");
    wait_running(c);
    expect_state(c, STATE_PULL_IN, "once running");

    // PULL_IN with the frequency-pull phase first
    for (int k = 0; k < SET_PULLIN; k++) begin
      step(c, spec(), STATE_PULL_IN, 1'b1, $sformatf("pull-in record %0d", k), req, rec);
      check(req.freq_pull == (k < SET_FLL), $sformatf("channel %0d pull-in record %0d: freq_pull %0d",
                                                      c, k, req.freq_pull));
      check(!req.sc_closed && req.e_sc == 0, "subcarrier open in PULL_IN");
    end
    expect_state(c, STATE_PLL_LOCK, "after pull-in");

    // The declaration moves joint mode on
    for (int k = 0; k < SET_PLL; k++) begin
      step(c, spec(), STATE_PLL_LOCK, 1'b1, "PLL lock", req, rec);
      check(!req.freq_pull && !req.sc_closed, "PLL_LOCK request flags");
    end
    expect_state(c, STATE_SC_ENABLE, "after the declaration");

    for (int k = 0; k < SET_SC; k++) begin
      step(c, spec(.sc_ok(1)), STATE_SC_ENABLE, 1'b1, "SC_ENABLE", req, rec);
      check(req.sc_closed && req.e_sc == E_SC_NONCOHERENT,
            "SC_ENABLE closes the branch on the non-coherent error");
    end
    expect_state(c, STATE_AMBIGUITY, "after the subcarrier dwell");
    check(chstat.sc_locked[c], "SC_LOCKED in AMBIGUITY");

    // Windows of four epochs: fails, a weighted fail and a pass at the limit
    for (int k = 0; k < 10; k++) begin
      verdict = seq_ambiguity_ref(resid[k], epochs[k], SET_AMBIG, ref_sum, ref_covered);
      step(c, spec(.epochs(unsigned'(epochs[k])), .sc_ok(1), .resid(resid[k])), STATE_AMBIGUITY, 1'b1,
           $sformatf("ambiguity record %0d", k), req, rec);
      check(req.sc_closed && req.e_sc == E_SC_NONCOHERENT, "AMBIGUITY request flags");
      check(verdict == ((k == 3 || k == 5) ? 2 : (k == 9) ? 1 : 0),
            $sformatf("reference verdict %0d for ambiguity record %0d", verdict, k));
      expect_state(c, (verdict == 1) ? STATE_COHERENT : STATE_AMBIGUITY,
                   $sformatf("after ambiguity record %0d", k));
    end

    step(c, spec(.sc_ok(1)), STATE_COHERENT, 1'b1, "COHERENT", req, rec);
    check(req.sc_closed && req.e_sc == E_SC_COHERENT, "COHERENT uses the coherent error");

    // Subcarrier loss in COHERENT
    clear_events(c);
    steps(c, SET_LOSS, spec(), STATE_COHERENT, "subcarrier loss");
    expect_state(c, STATE_FALLBACK, "after the subcarrier loss");
    expect_event(c, EV_SC_LOSS, 1'b1, "subcarrier loss in COHERENT");
    clear_events(c);

    // A retry after the fallback dwell, then a timeout in SC_ENABLE
    for (int k = 0; k < SET_FALLBACK; k++) begin
      step(c, spec(.sc_ok(1)), STATE_FALLBACK, 1'b1, "FALLBACK", req, rec);
      check(!req.sc_closed && req.e_sc == 0, "FALLBACK tracks with the branch open");
    end
    expect_state(c, STATE_SC_ENABLE, "after the fallback dwell");
    read_state(c, data);
    check(data[15:12] == 1, $sformatf("SC_RETRIES %0d after one retry", data[15:12]));
    steps(c, SET_SC + SET_LOSS, spec(), STATE_SC_ENABLE, "subcarrier timeout");
    expect_state(c, STATE_FALLBACK, "after the subcarrier timeout");
    expect_event(c, EV_SC_LOSS, 1'b0, "timeout in SC_ENABLE");

    // The retries are used up
    steps(c, SET_FALLBACK + 4, spec(.sc_ok(1)), STATE_FALLBACK, "FALLBACK without retries");
    expect_state(c, STATE_FALLBACK, "with the retries used up");

    // Code loss from FALLBACK
    clear_events(c);
    stop_count[c] = 0;
    steps(c, SET_LOSS - 1, spec(.code_ok(0)), STATE_FALLBACK, "code loss");
    leave(c, spec(.code_ok(0)), "code loss, last record", rec);
    repeat (2) @(posedge clk_core);
    expect_state(c, STATE_REACQ, "after the code loss");
    expect_event(c, EV_CODE_LOSS, 1'b1, "code loss");
    check(stop_count[c] == 1, "a loss stops the channel once");
    check(search.pending[c] && search.from_loss[c], "a loss leaves a request from the loss");
    check(search.d_last[c] == rec.in_force.next_b1c_freq, $sformatf(
          "d_last 0x%08h, expected W_C 0x%08h", search.d_last[c], rec.in_force.next_b1c_freq));

    // A failed search, then a confirmed one
    take_request(c);
    read_state(c, data);
    check(data[10] == 0 && data[3:0] == STATE_REACQ, "REQ_PENDING clears when the search runs");
    report(c, 1'b0);
    read_state(c, data);
    check(data[19:16] == 1 && data[10] == 1, $sformatf("ACQ_TRIES %0d after a failed search",
                                                         data[19:16]));
    take_request(c);
    phase_writes.delete();
    report(c, 1'b1, 4001, 32'hFFFF_F000, 48'd4_980_000);
    expect_handoff(c, 4001, 32'hFFFF_F000, 48'd4_980_000, 5);
    repeat (2) @(posedge clk_core);
    expect_state(c, STATE_HANDOFF, "after the handoff");
    wait_running(c);
    expect_state(c, STATE_PULL_IN, "after the handoff start");
    steps(c, 2, spec(), STATE_PULL_IN, "pull-in after the handoff");
  endtask

  // B1C pilot: lock timeout, declaration without a subcarrier, carrier loss and
  // a request that runs out of attempts
  task automatic case_pilot(int c, int d);
    loop_req_t req;
    disc_t rec;
    reg_data_t data;

    go(c);
    wait_running(c);
    steps(c, SET_PULLIN, spec(), STATE_PULL_IN, "pull-in");
    clear_events(c);
    steps(c, SET_PLL + SET_LOSS - 1, spec(.pll_ok(0)), STATE_PLL_LOCK, "no PLL lock");
    leave(c, spec(.pll_ok(0)), "lock timeout", rec);
    repeat (2) @(posedge clk_core);
    expect_state(c, STATE_REACQ, "after the lock timeout");
    expect_event(c, EV_CARRIER_LOSS, 1'b1, "lock timeout");
    check(search.d_last[c] == rec.in_force.next_b1c_freq, "d_last after the lock timeout");

    take_request(c);
    report(c, 1'b0);
    take_request(c);
    clear_events(c);
    report(c, 1'b0);
    expect_state(c, STATE_IDLE, "after the attempts");
    expect_event(c, EV_ACQ_FAIL, 1'b1, "attempts used up");
    read_state(c, data);
    check(data[19:16] == 4'(unsigned'(SET_RETRY_ACQ)) && data[10] == 0, "ACQ_TRIES after the attempts");
    check(!search.pending[c], "no request after ACQ_FAIL");

    // Modes other than 5 stay in PLL_LOCK after the declaration
    go(d);
    wait_running(d);
    steps(d, SET_PULLIN, spec(), STATE_PULL_IN, "pull-in");
    steps(d, SET_PLL + 6, spec(.sc_ok(1)), STATE_PLL_LOCK, "declared");
    step(d, spec(.stale(1), .code_ok(0)), STATE_PLL_LOCK, 1'b0, "stale record", req, rec);
    expect_state(d, STATE_PLL_LOCK, "after a stale record");
    clear_events(d);
    steps(d, SET_LOSS - 1, spec(.pll_ok(0)), STATE_PLL_LOCK, "carrier loss");
    leave(d, spec(.pll_ok(0)), "carrier loss", rec);
    expect_state(d, STATE_REACQ, "after the carrier loss");
    expect_event(d, EV_CARRIER_LOSS, 1'b1, "carrier loss");
    expect_event(d, EV_CODE_LOSS, 1'b0, "carrier loss");
  endtask

  // Legacy B1I: code loss at the end of PULL_IN, then a refused handoff
  task automatic case_legacy(int c);
    loop_req_t req;
    disc_t rec;
    go(c);
    wait_running(c);
    steps(c, SET_PULLIN - 1, spec(.code_ok(0)), STATE_PULL_IN, "pull-in");
    clear_events(c);
    leave(c, spec(.code_ok(0)), "end of pull-in", rec);
    expect_state(c, STATE_REACQ, "after pull-in without code lock");
    expect_event(c, EV_CODE_LOSS, 1'b1, "pull-in without code lock");
    check(search.d_last[c] == rec.in_force.next_b1i_freq + F_SC, $sformatf(
          "d_last 0x%08h, expected W_I + F_SC", search.d_last[c]));

    take_request(c);
    phase_writes.delete();
    clear_events(c);
    offer_refuse <= 1'b1;
    report(c, 1'b1, 77, 32'h0002_0000, 48'd4_990_000);
    expect_handoff(c, 77, 32'h0002_0000, 48'd4_990_000, 0);
    offer_refuse <= 1'b0;
    repeat (2) @(posedge clk_core);
    expect_state(c, STATE_IDLE, "after a refused handoff");
    expect_event(c, EV_ACQ_FAIL, 1'b1, "refused handoff");
    check(run_q[c] == 0, "a refused handoff leaves the channel stopped");
  endtask

  // ACQUIRE refusals and the cancels of a request
  task automatic case_acquire(int c);
    reg_data_t data;
    int unsigned cancels;

    channel_mode[c] = MODE_OFF;
    command(c, CMD_ACQUIRE, 1'b1, "ACQUIRE in mode 0");
    channel_mode[c] = MODE_B1C_PILOT;
    step_ok <= 1'b0;
    command(c, CMD_ACQUIRE, 1'b1, "ACQUIRE with DOPP_STEP too large");
    step_ok <= 1'b1;
    pilot_ok[c] <= 1'b0;
    command(c, CMD_ACQUIRE, 1'b1, "ACQUIRE in mode 3 with a bad pilot entry");
    channel_mode[c] = MODE_B1I_LEGACY;
    b1i_ok[c] <= 1'b0;
    pilot_ok[c] <= 1'b1;
    command(c, CMD_ACQUIRE, 1'b1, "ACQUIRE in mode 1 with a bad B1I entry");
    b1i_ok[c] <= 1'b1;
    pilot_ok[c] <= 1'b0;
    command(c, CMD_ACQUIRE, 1'b0, "ACQUIRE in mode 1 with a bad pilot entry");
    pilot_ok[c] <= 1'b1;
    expect_state(c, STATE_REACQ, "after ACQUIRE");
    check(search.pending[c] && !search.from_loss[c], "ACQUIRE makes a request of its own");
    check(chstat.mode[c] == MODE_B1I_LEGACY, "ACQUIRE takes the mode");

    // STOP withdraws a running search
    take_request(c);
    cancels = cancel_count[c];
    command(c, CMD_STOP, 1'b0, "STOP");
    check(cancel_count[c] == cancels + 1, "STOP cancels the running search");
    expect_state(c, STATE_IDLE, "after STOP");
    check(!search.pending[c], "no request after STOP");

    // ACQUIRE replaces a queued request
    command(c, CMD_ACQUIRE, 1'b0, "ACQUIRE");
    cancels = cancel_count[c];
    command(c, CMD_ACQUIRE, 1'b0, "ACQUIRE again");
    check(cancel_count[c] == cancels + 1, "ACQUIRE cancels the request it replaces");
    check(search.pending[c], "the new request is pending");

    // MANUAL withdraws a running search until AUTO
    take_request(c);
    cancels = cancel_count[c];
    command(c, CMD_MANUAL, 1'b0, "MANUAL");
    check(cancel_count[c] == cancels + 1, "MANUAL cancels the running search");
    read_state(c, data);
    check(data[10] && data[11] && !search.pending[c], "the request waits in manual operation");
    report(c, 1'b1, 5, 32'h100, 48'd1);
    check(!u_chan_seq.handing[c], "a result of a cancelled search is ignored");
    command(c, CMD_AUTO, 1'b0, "AUTO");
    check(search.pending[c], "AUTO releases the request");

    // A host start withdraws the request
    cancels = cancel_count[c];
    go(c);
    check(cancel_count[c] == cancels + 1, "a start cancels the request");
    expect_state(c, STATE_HANDOFF, "after a host start in REACQ");
    wait_running(c);
    command(c, CMD_STOP, 1'b0, "STOP of the running channel");
    repeat (4) @(posedge clk_core);
    check(run_q[c] == 0, "STOP stops a running channel");
  endtask

  // A detection waits for TRACK_EN, and a STOP during the offer stops the start
  task automatic case_withdraw(int c);
    int unsigned stops;
    int unsigned waited;
    track_en <= 1'b0;
    @(posedge clk_core);
    command(c, CMD_ACQUIRE, 1'b0, "ACQUIRE with TRACK_EN 0");
    take_request(c);
    phase_writes.delete();
    report(c, 1'b1, 1234, 32'h0000_8000, 48'd4_900_000);
    repeat (100) @(posedge clk_core);
    check(!handoff.valid && phase_writes.size() == 0, "a handoff waits while TRACK_EN is 0");
    expect_state(c, STATE_REACQ, "while the handoff waits");
    track_en <= 1'b1;
    offer_hold <= 1'b1;
    waited = 0;
    while (!handoff.valid && waited < 2000) begin
      @(posedge clk_core);
      waited++;
    end
    check(handoff.valid, "the handoff is offered once TRACK_EN is 1");
    stops = stop_count[c];
    command(c, CMD_STOP, 1'b0, "STOP during the offer");
    check(handoff.valid, "the offer is held until it is taken");
    offer_hold <= 1'b0;
    repeat (START_CYCLES + 6) @(posedge clk_core);
    void'(offers.pop_front());
    check(stop_count[c] == stops + 1, "a start withdrawn during its offer is stopped");
    check(run_q[c] == 0, "the withdrawn start does not run");
    expect_state(c, STATE_IDLE, "after the withdrawn start");
    phase_writes.delete();
  endtask

  // Clearing TRACK_EN withdraws the pending request of one stopped channel and
  // the running search of another, and both go to IDLE
  task automatic case_track_off(int c, int d);
    int unsigned cancels_c;
    int unsigned cancels_d;
    command(c, CMD_ACQUIRE, 1'b0, "ACQUIRE");
    command(d, CMD_ACQUIRE, 1'b0, "ACQUIRE");
    take_request(d);
    expect_state(c, STATE_REACQ, "with its request pending");
    expect_state(d, STATE_REACQ, "with its search running");
    check(search.pending[c] && !search.pending[d], "one request pending and one taken");
    cancels_c = cancel_count[c];
    cancels_d = cancel_count[d];
    track_en <= 1'b0;
    repeat (4) @(posedge clk_core);
    expect_state(c, STATE_IDLE, "after TRACK_EN is cleared");
    expect_state(d, STATE_IDLE, "after TRACK_EN is cleared");
    check(cancel_count[c] == cancels_c + 1, "clearing TRACK_EN cancels a pending request");
    check(cancel_count[d] == cancels_d + 1, "clearing TRACK_EN cancels a running search");
    check(!search.pending[c] && !search.pending[d], "no request after TRACK_EN is cleared");
    report(d, 1'b1, 9, 32'h200, 48'd2);
    check(!u_chan_seq.handing[d], "a result of a search withdrawn by TRACK_EN is ignored");
    track_en <= 1'b1;
    repeat (20) @(posedge clk_core);
    check(!search.pending[c] && !search.pending[d], "no request comes back with TRACK_EN");
    expect_state(c, STATE_IDLE, "once TRACK_EN is set again");
    check(!handoff.valid && offers.size() == 0, "no handoff after TRACK_EN is cleared");
  endtask

  // Losses in the subcarrier states: a code loss in SC_ENABLE, AMBIGUITY and
  // COHERENT, and a subcarrier loss in AMBIGUITY
  task automatic case_subcarrier_losses(int c);
    disc_t rec;
    go(c);
    wait_running(c);
    steps(c, SET_PULLIN, spec(), STATE_PULL_IN, "pull-in");
    steps(c, SET_PLL, spec(), STATE_PLL_LOCK, "PLL lock");
    expect_state(c, STATE_SC_ENABLE, "after the declaration");
    clear_events(c);
    steps(c, SET_LOSS - 1, spec(.code_ok(0)), STATE_SC_ENABLE, "code loss in SC_ENABLE");
    leave(c, spec(.code_ok(0)), "code loss in SC_ENABLE, last record", rec);
    repeat (2) @(posedge clk_core);
    expect_state(c, STATE_REACQ, "after a code loss in SC_ENABLE");
    expect_event(c, EV_CODE_LOSS, 1'b1, "code loss in SC_ENABLE");

    // Windows that cannot close keep the channel in AMBIGUITY
    to_ambiguity(c);
    clear_events(c);
    steps(c, SET_LOSS, spec(.resid(32'h6000_0000)), STATE_AMBIGUITY,
          "subcarrier loss in AMBIGUITY");
    expect_state(c, STATE_FALLBACK, "after a subcarrier loss in AMBIGUITY");
    expect_event(c, EV_SC_LOSS, 1'b0, "subcarrier loss outside COHERENT");
    steps(c, SET_FALLBACK, spec(.sc_ok(1)), STATE_FALLBACK, "FALLBACK");
    expect_state(c, STATE_SC_ENABLE, "after the fallback dwell");
    steps(c, SET_SC, spec(.sc_ok(1)), STATE_SC_ENABLE, "subcarrier lock after the retry");
    expect_state(c, STATE_AMBIGUITY, "after the retry");
    clear_events(c);
    steps(c, SET_LOSS - 1, spec(.code_ok(0), .sc_ok(1), .resid(32'h6000_0000)), STATE_AMBIGUITY,
          "code loss in AMBIGUITY");
    leave(c, spec(.code_ok(0), .sc_ok(1), .resid(32'h6000_0000)),
          "code loss in AMBIGUITY, last record", rec);
    repeat (2) @(posedge clk_core);
    expect_state(c, STATE_REACQ, "after a code loss in AMBIGUITY");
    expect_event(c, EV_CODE_LOSS, 1'b1, "code loss in AMBIGUITY");

    // A window of zero residuals passes at once
    to_ambiguity(c);
    steps(c, SET_AMBIG, spec(.sc_ok(1)), STATE_AMBIGUITY, "passing window");
    expect_state(c, STATE_COHERENT, "after a passing window");
    clear_events(c);
    steps(c, SET_LOSS - 1, spec(.code_ok(0), .sc_ok(1)), STATE_COHERENT, "code loss in COHERENT");
    leave(c, spec(.code_ok(0), .sc_ok(1)), "code loss in COHERENT, last record", rec);
    repeat (2) @(posedge clk_core);
    expect_state(c, STATE_REACQ, "after a code loss in COHERENT");
    expect_event(c, EV_CODE_LOSS, 1'b1, "code loss in COHERENT");
    expect_event(c, EV_SC_LOSS, 1'b0, "code loss in COHERENT");
  endtask

  // The NCO's host STOP of a stopped channel whose request waits for the queue
  task automatic case_host_stop_pending(int c);
    int unsigned cancels;
    command(c, CMD_ACQUIRE, 1'b0, "ACQUIRE");
    expect_state(c, STATE_REACQ, "after ACQUIRE");
    check(search.pending[c], "the request waits before the host stop");
    cancels = cancel_count[c];
    host_stop[c] <= 1'b1;
    @(posedge clk_core);
    host_stop[c] <= 1'b0;
    repeat (4) @(posedge clk_core);
    expect_state(c, STATE_IDLE, "after the host stop");
    check(cancel_count[c] == cancels + 1, "a host stop cancels the pending request");
    check(!search.pending[c], "no request after the host stop");
  endtask

  task automatic case_start_late(int c);
    go(c, 1'b1);
    expect_state(c, STATE_HANDOFF, "while starting");
    clear_events(c);
    repeat (START_CYCLES + 4) @(posedge clk_core);
    expect_state(c, STATE_IDLE, "after a late start");
    expect_event(c, EV_START_LATE, 1'b1, "late start");
    expect_event(c, EV_STATE, 1'b1, "late start");
  endtask

  // Waits up to the given cycles and counts the cycles in which a handoff of
  // channel c shows while it must not: an offer, a phase clear, a run or a
  // state other than REACQ
  task automatic hold_off(int c, int unsigned cycles, output int unsigned seen);
    seen = 0;
    for (int unsigned k = 0; k < cycles; k++) begin
      @(posedge clk_core);
      if (handoff.valid || phase_wr.valid || (run_q[c] != 0) ||
          (chstat.state[c] != STATE_REACQ)) begin
        seen++;
      end
    end
  endtask

  // A detection that waits for TRACK_EN when MANUAL is written is kept, and
  // nothing starts until AUTO, after which it is handed off
  task automatic case_manual_waiting(int c);
    reg_data_t data;
    int unsigned seen;
    track_en <= 1'b0;
    @(posedge clk_core);
    command(c, CMD_ACQUIRE, 1'b0, "ACQUIRE with TRACK_EN 0");
    take_request(c);
    phase_writes.delete();
    report(c, 1'b1, 2345, 32'h0001_4000, 48'd4_950_000);
    repeat (20) @(posedge clk_core);
    expect_state(c, STATE_REACQ, "while the detection waits for TRACK_EN");
    command(c, CMD_MANUAL, 1'b0, "MANUAL while the detection waits");
    clear_events(c);
    track_en <= 1'b1;
    hold_off(c, 3000, seen);
    check(seen == 0, $sformatf("channel %0d: a handoff starts in manual operation (%0d cycles)", c,
                               seen));
    check(offers.size() == 0 && phase_writes.size() == 0,
          "no offer and no phase clear in manual operation");
    read_state(c, data);
    check(data[3:0] == 4'(STATE_REACQ) && data[11] && !data[10], $sformatf(
          "channel %0d: SEQ_CH_STATE 0x%0h in manual operation, expected MANUAL in REACQ", c, data));
    expect_event(c, EV_STATE, 1'b0, "waiting detection in manual operation");
    check(!search.pending[c], "no request in manual operation");

    // AUTO hands the kept detection off
    command(c, CMD_AUTO, 1'b0, "AUTO");
    expect_handoff(c, 2345, 32'h0001_4000, 48'd4_950_000, 0);
    repeat (2) @(posedge clk_core);
    expect_state(c, STATE_HANDOFF, "after the handoff that followed AUTO");
    wait_running(c);
    expect_state(c, STATE_PULL_IN, "after the handoff start that followed AUTO");
    command(c, CMD_STOP, 1'b0, "STOP");
    repeat (4) @(posedge clk_core);
  endtask

  // MANUAL written while the start is computed lets the handoff complete. The
  // channel enters HANDOFF and runs, and waits there until AUTO.
  task automatic case_manual_computing(int c);
    reg_data_t data;
    track_en <= 1'b0;
    @(posedge clk_core);
    command(c, CMD_ACQUIRE, 1'b0, "ACQUIRE with TRACK_EN 0");
    take_request(c);
    phase_writes.delete();
    report(c, 1'b1, 3456, 32'hFFFE_8000, 48'd4_960_000);
    repeat (20) @(posedge clk_core);
    track_en <= 1'b1;
    repeat (10) @(posedge clk_core);
    command(c, CMD_MANUAL, 1'b0, "MANUAL while the start is computed");
    read_state(c, data);
    check(data[11], "MANUAL holds while the start is computed");
    check(!handoff.valid && offers.size() == 0 && phase_writes.size() == 0,
          "MANUAL lands before the phase clears and the offer");
    expect_handoff(c, 3456, 32'hFFFE_8000, 48'd4_960_000, 0);
    repeat (2) @(posedge clk_core);
    expect_state(c, STATE_HANDOFF, "after a handoff completed in manual operation");
    wait_running(c);
    repeat (20) @(posedge clk_core);
    expect_state(c, STATE_HANDOFF, "running in manual operation");
    read_state(c, data);
    check(data[11] && data[3:0] == 4'(STATE_HANDOFF), $sformatf(
          "channel %0d: SEQ_CH_STATE 0x%0h, expected MANUAL in HANDOFF", c, data));
    command(c, CMD_AUTO, 1'b0, "AUTO");
    repeat (2) @(posedge clk_core);
    expect_state(c, STATE_PULL_IN, "after AUTO on a running channel");
    command(c, CMD_STOP, 1'b0, "STOP");
    repeat (4) @(posedge clk_core);
  endtask

  // A first handoff that waits for TRACK_EN reads its detection from the RAM. A
  // channel picked in the cycle after its next detection is handed off with
  // that detection and not the older word, and a detection of another channel
  // in the pick cycle waits in the RAM for its own launch
  task automatic case_detection_forward(int c, int d);
    track_en <= 1'b0;
    @(posedge clk_core);
    command(c, CMD_ACQUIRE, 1'b0, "ACQUIRE for the first handoff");
    take_request(c);
    phase_writes.delete();
    report(c, 1'b1, 4567, 32'h0000_C000, 48'd4_970_000);
    repeat (20) @(posedge clk_core);
    track_en <= 1'b1;
    expect_handoff(c, 4567, 32'h0000_C000, 48'd4_970_000, 0);
    check(!launch_forwarded[c], "a launch long after its detection reads the RAM");
    wait_running(c);
    command(c, CMD_STOP, 1'b0, "STOP after the first handoff");
    repeat (4) @(posedge clk_core);

    command(c, CMD_ACQUIRE, 1'b0, "ACQUIRE for the second handoff");
    command(d, CMD_ACQUIRE, 1'b0, "ACQUIRE");
    take_request(c);
    take_request(d);
    phase_writes.delete();
    res <= acq_res_t'{
        channel: chan(c),
        detected: 1'b1,
        code_phase: ACQ_PHASE_W'(5678),
        doppler: 32'hFFFF_4000,
        index: 48'd4_980_000
    };
    res_valid <= 1'b1;
    @(posedge clk_core);
    res <= acq_res_t'{
        channel: chan(d),
        detected: 1'b1,
        code_phase: ACQ_PHASE_W'(6789),
        doppler: 32'h0000_6000,
        index: 48'd4_990_000
    };
    @(posedge clk_core);
    res_valid <= 1'b0;
    @(posedge clk_core);
    check(launch_forwarded[c], $sformatf("channel %0d: not picked in the cycle of its RAM write",
                                         c));
    expect_handoff(c, 5678, 32'hFFFF_4000, 48'd4_980_000, 0);
    expect_handoff(d, 6789, 32'h0000_6000, 48'd4_990_000, 0);
    check(!launch_forwarded[d], $sformatf("channel %0d: picked before its RAM write", d));
    wait_running(c);
    wait_running(d);
    command(c, CMD_STOP, 1'b0, "STOP");
    command(d, CMD_STOP, 1'b0, "STOP");
    repeat (4) @(posedge clk_core);
  endtask

  // Random windows against the reference until one passes
  task automatic case_ambiguity_random(int c);
    loop_req_t req;
    disc_t rec;
    longint ref_sum = 0;
    int ref_covered = 0;
    int verdict = 0;
    int windows = 0;
    int resid;
    int unsigned epochs;
    to_ambiguity(c);
    for (int k = 0; k < 400 && verdict != 1; k++) begin
      // Mostly positive residuals near a quarter T_s, so most windows fail
      resid = int'($urandom_range(32'h5800_0000, 32'h3C00_0000));
      if ($urandom_range(99, 0) < 10) resid = -resid;
      epochs = $urandom_range(3, 1);
      verdict = seq_ambiguity_ref(resid, int'(epochs), SET_AMBIG, ref_sum, ref_covered);
      if (verdict != 0) windows++;
      step(c, spec(.epochs(epochs), .sc_ok(1), .resid(resid)), STATE_AMBIGUITY, 1'b1,
           $sformatf("random ambiguity record %0d", k), req, rec);
      expect_state(c, (verdict == 1) ? STATE_COHERENT : STATE_AMBIGUITY,
                   $sformatf("after random ambiguity record %0d", k));
    end
    check(verdict == 1, "no random window passed");
    $display("lnt_seq_tb: random ambiguity closed after %0d windows", windows);
  endtask

  //--------------------------------------------------------------------------
  // Run

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      channel_mode[c] = MODE_B1C_PILOT;
      epoch_tag[c] = '0;
      stop_count[c] = 0;
      cancel_count[c] = 0;
    end
    channel_mode[0] = MODE_JOINT;
    channel_mode[3] = MODE_B1I_LEGACY;
    channel_mode[6] = MODE_JOINT;
    channel_mode[10] = MODE_JOINT;
    channel_mode[12] = MODE_B1I_LEGACY;
    discriminators.valid = 1'b0;
    discriminators.disc = '0;

    repeat (4) @(posedge clk_core);
    rst_core_n <= 1'b1;
    repeat (4) @(posedge clk_core);

    case_registers();
    case_joint(0);
    case_pilot(1, 2);
    case_legacy(3);
    case_acquire(4);
    case_withdraw(5);
    case_track_off(8, 9);
    case_start_late(7);
    case_ambiguity_random(6);
    case_subcarrier_losses(10);
    case_host_stop_pending(11);
    case_manual_waiting(12);
    case_manual_computing(13);
    case_detection_forward(14, 15);

    repeat (20) @(posedge clk_core);
    check(phase_writes.size() == 0, "phase writes outside a handoff");
    if (errors == 0) begin
      $display("PASS: test seq_unit, %0d checks", checks);
    end else begin
      $error("lnt_seq_tb: seq_unit failed, %0d of %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
