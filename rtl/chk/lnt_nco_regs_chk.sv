// Assertions on the snapshots of the NCO register window. The checker keeps
// its own copy of each channel's last snapshot and compares every live answer
// with it. The row copy into the snapshot RAM follows each load on the next
// five cycles, and no row of a channel is read before its copy is complete.
module lnt_nco_regs_chk
  import lnt_pkg::*;
#(
    parameter int unsigned LIVE_WORDS = 10,
    parameter int unsigned ROWS_PER_CHANNEL = 5,
    parameter int unsigned SNAP_ADDR_W = 7,
    parameter int unsigned SNAP_ROW_W = 64
) (
    input logic clk,
    input logic rst_n,

    // Decoded request
    input logic                  write_q,
    input logic [    CHAN_W-1:0] channel,
    input reg_addr_t             reg_offset,
    input logic                  is_live,
    input logic                  staged_hit,
    input logic                  ram_take,
    input logic                  snap_take,
    input logic                  rsp_valid,
    input logic                  rsp_error,
    input reg_data_t             rsp_rdata,

    // Snapshot loads and the staging register
    input logic                                    snap_load,
    input reg_data_t   [  LIVE_WORDS-1:0]          rd_snap_sel,
    input logic        [NUM_CHANNELS-1:0]          snap_valid,
    input logic        [      CHAN_W-1:0]          snap_channel,
    input logic                                    row_busy,
    input logic        [NUM_ENGINES-1:0]           ctx_rd_en,

    // Snapshot RAM ports
    input logic                   ram_wr_enable,
    input logic [SNAP_ADDR_W-1:0] ram_wr_addr,
    input logic [ SNAP_ROW_W-1:0] ram_wr_data,
    input logic                   ram_rd_enable,
    input logic [SNAP_ADDR_W-1:0] ram_rd_addr
);

  reg_data_t [NUM_CHANNELS-1:0][LIVE_WORDS-1:0] model_q;
  logic [NUM_CHANNELS-1:0] copied_q;
  int unsigned live_index;
  int unsigned wr_channel;
  int unsigned wr_row;
  int unsigned rd_channel;
  int unsigned rd_row;

  default clocking cb @(posedge clk);
  endclocking

  assign live_index = 32'(reg_offset - NCO_B1C_PHASE) >> 2;
  assign wr_channel = 32'(ram_wr_addr) / ROWS_PER_CHANNEL;
  assign wr_row = 32'(ram_wr_addr) % ROWS_PER_CHANNEL;
  assign rd_channel = 32'(ram_rd_addr) / ROWS_PER_CHANNEL;
  assign rd_row = 32'(ram_rd_addr) % ROWS_PER_CHANNEL;

  // Each channel's last snapshot, and whether its rows hold all of it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copied_q <= '0;
    end else begin
      if (ram_wr_enable && (wr_channel < NUM_CHANNELS) && (wr_row == ROWS_PER_CHANNEL - 1)) begin
        copied_q[wr_channel] <= 1'b1;
      end
      if (snap_load && (32'(channel) < NUM_CHANNELS)) begin
        copied_q[channel] <= 1'b0;
      end
    end
    if (snap_load && (32'(channel) < NUM_CHANNELS)) begin
      model_q[channel] <= rd_snap_sel;
    end
  end

  // Every live answer is a value of the channel's own last snapshot
  a_live_answer :
  assert property (disable iff (!rst_n) rsp_valid && !rsp_error && !write_q && is_live |->
      snap_valid[channel] && (rsp_rdata == model_q[channel][live_index]));

  // Only NCO_B1C_PHASE or a channel without a snapshot takes a new one
  a_snap_take :
  assert property (disable iff (!rst_n) snap_take |->
      (reg_offset == NCO_B1C_PHASE) || !snap_valid[channel]);

  // The staging register holds exactly the last load
  a_staged_model :
  assert property (disable iff (!rst_n) staged_hit |->
      snap_valid[channel] && (snap_channel == channel));

  // A load is copied on the next five cycles, row by row from the channel base
  a_copy_first :
  assert property (disable iff (!rst_n) snap_load |=>
      ram_wr_enable && (wr_channel == 32'($past(channel))) && (wr_row == 0));

  a_copy_next :
  assert property (disable iff (!rst_n) ram_wr_enable && (wr_row != ROWS_PER_CHANNEL - 1) |=>
      ram_wr_enable && (ram_wr_addr == $past(ram_wr_addr) + 1'b1));

  a_copy_end :
  assert property (disable iff (!rst_n) ram_wr_enable && (wr_row == ROWS_PER_CHANNEL - 1) |=>
      !ram_wr_enable);

  a_copy_busy :
  assert property (disable iff (!rst_n) ram_wr_enable == row_busy);

  a_copy_data :
  assert property (disable iff (!rst_n) ram_wr_enable |->
      (wr_channel == 32'(snap_channel)) &&
      (ram_wr_data == {model_q[wr_channel][2*wr_row+1], model_q[wr_channel][2*wr_row]}));

  // No context read, and so no load, while a copy is running
  a_no_load_in_copy :
  assert property (disable iff (!rst_n) row_busy |-> (ctx_rd_en == '0) && !snap_load);

  // A RAM read is of the requested channel's own row, after its copy, and
  // never of the channel in the staging register
  a_read_own_row :
  assert property (disable iff (!rst_n) ram_rd_enable |->
      (rd_channel == 32'(channel)) && (rd_row == live_index / 2) &&
      (channel != snap_channel) && snap_valid[channel]);

  a_read_copied :
  assert property (disable iff (!rst_n) ram_rd_enable |->
      copied_q[rd_channel] && !(ram_wr_enable && (wr_channel == rd_channel)));

  a_read_take :
  assert property (disable iff (!rst_n) ram_rd_enable == ram_take);

  a_ram_known :
  assert property (disable iff (!rst_n) !$isunknown({ram_wr_enable, ram_rd_enable}) &&
      (ram_wr_enable -> !$isunknown({ram_wr_addr, ram_wr_data})) &&
      (ram_rd_enable -> !$isunknown(ram_rd_addr)));

endmodule
