// Assertions on the NCO words rows, bound into lnt_top. A row of lnt_nco's
// words array is named by the channel and the parity of a close, and must
// still hold the words of that close when lnt_dump reads it for the closing
// partial sum. The next close of the channel takes the other parity, so the
// row is rewritten only by the close after that, which comes at least one
// whole integration later. A restart or stop closes nothing, but it lets the
// next close come early. Its closes still in the pipeline are then dropped as
// stale ahead of the read, and a close lost to a full partial-sum FIFO never
// reaches it either. The check therefore sits at the read: the row read must
// hold the words written by the close of that generation and epoch.
module lnt_words_chk
  import lnt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Words written by the lanes
    input logic   [NUM_ENGINES-1:0]             write,
    input logic   [NUM_ENGINES-1:0][SLOT_W-1:0] write_slot,
    input logic   [NUM_ENGINES-1:0]             write_parity,
    input force_t [NUM_ENGINES-1:0]             write_words,

    // Slot records of the lanes, a cycle after the write
    input logic  [NUM_ENGINES-1:0] slot_valid,
    input slot_t [NUM_ENGINES-1:0] slot_record,

    // Read by lnt_dump, with the tags of the closing partial sum
    input logic               read,
    input logic [ CHAN_W-1:0] read_channel,
    input logic               read_parity,
    input logic [  GEN_W-1:0] read_gen,
    input logic [EPOCH_W-1:0] read_epoch,
    input force_t             read_words
);

  localparam int unsigned ROWS = 2 ** (CHAN_W + 1);

  typedef struct packed {
    logic written;
    logic [GEN_W-1:0] gen;
    logic [EPOCH_W-1:0] epoch;
  } row_t;

  row_t [ROWS-1:0] rows_q;
  force_t [ROWS-1:0] words_q;
  logic [CHAN_W:0] read_row;
  logic read_q;
  force_t expected_q;

  assign read_row = {read_channel, read_parity};

  // The row of each close, from its slot record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned r = 0; r < ROWS; r++) begin
        rows_q[r].written <= 1'b0;
      end
    end else begin
      for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
        if (slot_valid[e] && slot_record[e].push && slot_record[e].push_last) begin
          rows_q[{slot_record[e].channel, slot_record[e].push_parity}] <= row_t'{
              written: 1'b1,
              gen: slot_record[e].gen,
              epoch: slot_record[e].push_epoch
          };
        end
      end
    end
  end

  // The words each lane wrote, kept apart from the array
  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
      if (write[e]) begin
        words_q[{ENGINE_W'(e), write_slot[e], write_parity[e]}] <= write_words[e];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read;
    end
    expected_q <= words_q[read_row];
  end

  a_read_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      read |-> !$isunknown({read_channel, read_parity}));

  // The row read still belongs to the integration being closed
  a_row_not_rewritten :
  assert property (@(posedge clk) disable iff (!rst_n)
      read |-> rows_q[read_row].written && (rows_q[read_row].gen == read_gen) &&
      (rows_q[read_row].epoch == read_epoch));

  a_words_returned :
  assert property (@(posedge clk) disable iff (!rst_n) read_q |-> read_words == expected_q);

endmodule
