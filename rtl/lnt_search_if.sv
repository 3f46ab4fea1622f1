// Acquisition requests of the sequencer to lnt_acq, and their results
interface lnt_search_if;
  import lnt_pkg::*;

  // A channel in REACQ whose request waits to enter the acquisition queue
  logic [NUM_CHANNELS-1:0] pending;
  // The request follows a loss of lock: the bins are centered on d_last.
  // Otherwise (ACQUIRE command) DOPP_START is the register value.
  logic [NUM_CHANNELS-1:0] from_loss;
  // Doppler the channel had, relative to the search center (W_C in modes 2 to 5,
  // W_I + F_SC in mode 1)
  logic [NUM_CHANNELS-1:0][FREQ_W-1:0] d_last;
  // One-cycle pulse: a stop, start or ACQUIRE of the channel withdraws its
  // request; a queued entry is removed, a running search of it ends without a result
  logic [NUM_CHANNELS-1:0] cancel;

  // One-cycle pulse: the channel's pending request entered the queue
  logic [NUM_CHANNELS-1:0] take;
  // One-cycle pulse: the outcome of a sequencer request (after its confirmation)
  logic res_valid;
  acq_res_t res;

  // ACQ_DOPP_STEP is within the limit of the coherent block (ACQUIRE refusal)
  logic step_ok;

  modport seq(
      output pending,
      output from_loss,
      output d_last,
      output cancel,
      input take,
      input res_valid,
      input res,
      input step_ok
  );

  modport acq(
      input pending,
      input from_loss,
      input d_last,
      input cancel,
      output take,
      output res_valid,
      output res,
      output step_ok
  );
endinterface
