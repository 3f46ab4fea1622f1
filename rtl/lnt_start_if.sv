// Channel start handshake from lnt_nco: drain and initialize the channel, fill its buffers
interface lnt_start_if;
  import lnt_pkg::*;

  // a start of one channel is being prepared, with its new generation
  logic req_valid;
  logic [CHAN_W-1:0] req_channel;
  logic [GEN_W-1:0] req_gen;
  mode_e req_mode;
  logic [TICK_W-1:0] req_tick;
  logic [FREQ_W-1:0] req_b1c_freq;
  logic [FREQ_W-1:0] req_b1i_freq;

  // each unit pulses its own acknowledge once the channel is drained and initialized
  logic dump_ack;
  logic loop_ack;
  logic code_ack;

  // code entries of each channel's configuration have the lengths their codes need
  logic [NUM_CHANNELS-1:0] b1i_ok;
  logic [NUM_CHANNELS-1:0] pilot_ok;
  logic [NUM_CHANNELS-1:0] data_ok;
  logic [NUM_CHANNELS-1:0] sec_ok;

  modport source(
      output req_valid,
      output req_channel,
      output req_gen,
      output req_mode,
      output req_tick,
      output req_b1c_freq,
      output req_b1i_freq,
      input dump_ack,
      input loop_ack,
      input code_ack,
      input b1i_ok,
      input pilot_ok,
      input data_ok,
      input sec_ok
  );

  modport dump(
      input req_valid,
      input req_channel,
      input req_gen,
      input req_mode,
      input req_tick,
      input req_b1c_freq,
      input req_b1i_freq,
      output dump_ack
  );

  modport loop(
      input req_valid,
      input req_channel,
      input req_gen,
      input req_mode,
      input req_tick,
      input req_b1c_freq,
      input req_b1i_freq,
      output loop_ack
  );

  modport code_mem(
      input req_valid,
      input req_channel,
      input req_gen,
      input req_mode,
      input req_tick,
      input req_b1c_freq,
      input req_b1i_freq,
      output code_ack,
      output b1i_ok,
      output pilot_ok,
      output data_ok,
      output sec_ok
  );

  // the sequencer checks the entry of an ACQUIRE command
  modport seq(input b1i_ok, input pilot_ok);
endinterface
