// Epoch latch banks of the three lanes, read out by lnt_meas
interface lnt_latch_if;
  import lnt_pkg::*;

  // latch set complete, all three banks hold the same sample
  logic epoch;
  logic [INDEX_W-1:0] epoch_index;

  // an epoch flag refused because the banks or the reader were busy, one pulse each
  logic missed;

  // banks are being written or hold a set
  logic pending;

  // the reader still works on an earlier set, so no epoch is taken
  logic reader_busy;

  // bank read port
  logic rd_en;
  logic [CHAN_W-1:0] rd_channel;
  logic rd_valid;
  latch_t rd_data;

  // banks free for the next epoch
  logic done;

  modport source(
      output epoch,
      output epoch_index,
      output missed,
      output pending,
      input reader_busy,
      input rd_en,
      input rd_channel,
      output rd_valid,
      output rd_data,
      input done
  );

  modport sink(
      input epoch,
      input epoch_index,
      input missed,
      input pending,
      output reader_busy,
      output rd_en,
      output rd_channel,
      input rd_valid,
      input rd_data,
      output done
  );
endinterface
