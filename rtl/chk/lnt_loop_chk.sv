// Assertions on lnt_loop: handshakes, one commit per committed record against
// an own generation model, shadow fields per channel, the state RAM rows, the
// start handshake and the datapath scoreboard
module lnt_loop_chk
  import lnt_pkg::*;
  import lnt_loop_pkg::*;
#(
    parameter  int unsigned BOARD_DEPTH   = 4,
    localparam int unsigned INTEGRATORS_W = 4 * STATE_W + PULLIN_COUNT_W + ROUNDS_W
) (
    input logic clk,
    input logic rst_n,

    // Loop requests
    input logic      req_valid,
    input logic      req_ready,
    input loop_req_t req,

    // Shadow port
    input logic       shadow_valid,
    input logic       shadow_ready,
    input shadow_wr_t shadow_write,

    // Start handshake
    input logic               start_valid,
    input logic  [CHAN_W-1:0] start_channel,
    input logic  [ GEN_W-1:0] start_gen,
    input mode_e              start_mode,
    input logic  [FREQ_W-1:0] start_b1c_freq,
    input logic  [FREQ_W-1:0] start_b1i_freq,
    input logic               loop_ack,

    // Generation of each channel in the NCO
    input logic [NUM_CHANNELS-1:0][GEN_W-1:0] chan_gen,

    input logic [EVENT_INC_W-1:0] stale_drop,

    // State RAM
    input logic                      ram_rd_en,
    input logic  [       CHAN_W-1:0] ram_rd_addr,
    input logic                      ram_wr_en,
    input logic  [       CHAN_W-1:0] ram_wr_addr,
    input logic  [        GEN_W-1:0] ram_wr_gen,
    input mode_e                     ram_wr_mode,
    input logic  [      STATE_W-1:0] ram_wr_v,
    input logic  [INTEGRATORS_W-1:0] ram_wr_integrators,

    // Sequencer and datapath
    input logic   run,
    input logic   load_en,
    input a_sel_e a_sel,
    input reg_e   a_reg,
    input logic   issue_valid,
    input issue_t issue,
    input logic   mac_idle,
    input logic   update_take,

    input profile_t [NUM_PROFILES-1:0] profiles
);

  localparam int unsigned NUM_FIELDS = 5;
  localparam int unsigned SLEW_FIELDS = 2;

  typedef struct packed {
    logic [CHAN_W-1:0]  channel;
    logic [GEN_W-1:0]   gen;
    logic [EPOCH_W-1:0] epoch;
  } expect_t;

  logic [NUM_CHANNELS-1:0] started_q;
  logic [NUM_CHANNELS-1:0][GEN_W-1:0] gen_model_q;
  logic [NUM_CHANNELS-1:0] written_q;
  logic acked_q;

  expect_t board_q[BOARD_DEPTH];
  int unsigned board_in_q;
  int unsigned board_out_q;

  logic accept;
  logic accept_current;
  logic accept_stale;
  logic accept_before_row;
  logic [1:0] stale_past_q;
  logic load_channel_valid_q;
  logic [CHAN_W-1:0] load_channel_q;
  logic board_hit_start;

  logic shadow_take;
  logic commit_take;
  logic fields_open_q;
  logic [CHAN_W-1:0] fields_channel_q;
  logic [GEN_W-1:0] fields_gen_q;
  logic [NUM_FIELDS-1:0] written_fields_q;
  logic [SLEW_FIELDS-1:0] slew_fields_q;
  logic [NUM_FIELDS-1:0] commit_mask;
  logic [NUM_FIELDS-1:0] field_bit;

  logic row_open_q;
  logic [CHAN_W-1:0] row_channel_q;

  logic [PIPE_DEPTH-1:0] pipe_valid_q;
  reg_e [PIPE_DEPTH-1:0] pipe_dst_q;
  logic operand_pending;

  logic profiles_rounds_ok;

  always_comb begin
    profiles_rounds_ok = 1'b1;
    for (int unsigned p = 0; p < NUM_PROFILES; p++) begin
      if (profiles[p].pullin_rounds == '0) begin
        profiles_rounds_ok = 1'b0;
      end
    end
  end

  assign accept = req_valid && req_ready;
  assign accept_current = accept && (req.channel < CHAN_W'(NUM_CHANNELS)) &&
      started_q[req.channel] && (gen_model_q[req.channel] == req.gen) &&
      (chan_gen[req.channel] == req.gen);
  assign accept_stale = accept && !accept_current;
  assign accept_before_row = accept && (req.channel < CHAN_W'(NUM_CHANNELS)) &&
      started_q[req.channel] && (gen_model_q[req.channel] == req.gen) &&
      (chan_gen[req.channel] != req.gen);

  assign shadow_take = shadow_valid && shadow_ready;
  assign commit_take = shadow_take && (shadow_write.field == SHADOW_COMMIT);
  assign commit_mask = shadow_write.data[lnt_nco_pkg::COMMIT_FIELDS_LSB+:NUM_FIELDS];

  always_comb begin
    field_bit = '0;
    case (shadow_write.field)
      SHADOW_B1C_FREQ: field_bit[lnt_nco_pkg::FIELD_B1C_FREQ] = 1'b1;
      SHADOW_B1I_FREQ: field_bit[lnt_nco_pkg::FIELD_B1I_FREQ] = 1'b1;
      SHADOW_CODE_FREQ: field_bit[lnt_nco_pkg::FIELD_CODE_FREQ] = 1'b1;
      SHADOW_STEP: field_bit[lnt_nco_pkg::FIELD_STEP] = 1'b1;
      default: ;
    endcase
  end

  always_comb begin
    board_hit_start = 1'b0;
    for (int unsigned k = 0; k < BOARD_DEPTH; k++) begin
      if ((k < board_in_q - board_out_q) &&
          (board_q[(board_out_q+k)%BOARD_DEPTH].channel == start_channel)) begin
        board_hit_start = 1'b1;
      end
    end
  end

  always_comb begin
    operand_pending = 1'b0;
    for (int unsigned s = 0; s < PIPE_DEPTH; s++) begin
      if (pipe_valid_q[s] && (pipe_dst_q[s] == a_reg)) begin
        operand_pending = 1'b1;
      end
    end
  end

  // Generation model and the expected commits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q <= '0;
      gen_model_q <= '0;
      written_q <= '0;
      acked_q <= 1'b0;
      board_in_q <= 0;
      board_out_q <= 0;
      stale_past_q <= '0;
      load_channel_valid_q <= 1'b0;
      load_channel_q <= '0;
    end else begin
      if (!start_valid) begin
        acked_q <= 1'b0;
      end
      if (loop_ack) begin
        started_q[start_channel] <= 1'b1;
        gen_model_q[start_channel] <= start_gen;
        acked_q <= 1'b1;
      end
      if (ram_wr_en) begin
        written_q[ram_wr_addr] <= 1'b1;
      end
      if (accept_current && req.commit) begin
        board_q[board_in_q%BOARD_DEPTH] <= expect_t'{
            channel: req.channel,
            gen: req.gen,
            epoch: req.epoch
        };
        board_in_q <= board_in_q + 1;
      end
      if (commit_take) begin
        board_out_q <= board_out_q + 1;
      end
      stale_past_q <= {stale_past_q[0], accept_stale};
      load_channel_valid_q <= accept;
      load_channel_q <= req.channel;
    end
  end

  // Fields written since the last commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fields_open_q <= 1'b0;
      fields_channel_q <= '0;
      fields_gen_q <= '0;
      written_fields_q <= '0;
      slew_fields_q <= '0;
    end else if (shadow_take) begin
      fields_open_q <= !commit_take;
      fields_channel_q <= shadow_write.channel;
      fields_gen_q <= shadow_write.gen;
      if (commit_take) begin
        written_fields_q <= '0;
        slew_fields_q <= '0;
      end else begin
        written_fields_q <= written_fields_q | field_bit;
        slew_fields_q <= slew_fields_q |
            {shadow_write.field == SHADOW_SLEW_COUNT, shadow_write.field == SHADOW_SLEW_RATE};
      end
    end
  end

  // State RAM row held by the update in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_open_q <= 1'b0;
      row_channel_q <= '0;
    end else if (run) begin
      row_open_q <= 1'b1;
      row_channel_q <= load_channel_q;
    end else if (update_take) begin
      row_open_q <= 1'b0;
    end
  end

  // Writes in flight in the datapath, as issued
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid_q <= '0;
      pipe_dst_q   <= '0;
    end else begin
      pipe_valid_q  <= {pipe_valid_q[PIPE_DEPTH-2:0], issue_valid};
      pipe_dst_q[0] <= issue.dst;
      for (int unsigned s = 1; s < PIPE_DEPTH; s++) begin
        pipe_dst_q[s] <= pipe_dst_q[s-1];
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // Requests
  a_req_known :
  assert property (disable iff (!rst_n) !$isunknown(req_valid) && !$isunknown(req_ready));

  a_req_payload_known :
  assert property (disable iff (!rst_n) req_valid |-> !$isunknown(req));

  // Shadow port: held until taken, one channel's fields and commit together
  a_shadow_known :
  assert property (disable iff (!rst_n) !$isunknown(shadow_valid));

  a_shadow_payload_known :
  assert property (disable iff (!rst_n) shadow_valid |-> !$isunknown(shadow_write));

  a_shadow_hold :
  assert property (disable iff (!rst_n) rst_n && (shadow_valid && !shadow_ready) |=> shadow_valid && $stable(
      shadow_write
  ));

  a_fields_one_channel :
  assert property (disable iff (!rst_n) shadow_take && fields_open_q |->
      (shadow_write.channel == fields_channel_q) && (shadow_write.gen == fields_gen_q));

  a_commit_gen :
  assert property (disable iff (!rst_n) commit_take |->
      shadow_write.data[lnt_nco_pkg::COMMIT_GEN_LSB+:GEN_W] == shadow_write.gen);

  // The mask names exactly the fields written, both slew words for SLEW
  a_commit_mask :
  assert property (disable iff (!rst_n) commit_take |->
      (commit_mask[lnt_nco_pkg::FIELD_SLEW] == (slew_fields_q != '0)) &&
      ((commit_mask & ~(NUM_FIELDS'(1'b1) << lnt_nco_pkg::FIELD_SLEW)) == written_fields_q));

  a_commit_slew_pair :
  assert property (disable iff (!rst_n) commit_take |-> (slew_fields_q == '0) || (slew_fields_q == '1));

  a_commit_code :
  assert property (disable iff (!rst_n) commit_take |-> commit_mask[lnt_nco_pkg::FIELD_CODE_FREQ]);

  a_field_once :
  assert property (disable iff (!rst_n) shadow_take && !commit_take |->
      ((written_fields_q & field_bit) == '0) &&
      !((shadow_write.field == SHADOW_SLEW_RATE) && slew_fields_q[0]) &&
      !((shadow_write.field == SHADOW_SLEW_COUNT) && slew_fields_q[1]));

  // One commit per current record with commit set, in order, for its channel,
  // generation and epoch
  a_commit_expected :
  assert property (disable iff (!rst_n) commit_take |-> board_out_q < board_in_q);

  a_commit_matches :
  assert property (disable iff (!rst_n) commit_take && (board_out_q < board_in_q) |->
      (shadow_write.channel == board_q[board_out_q%BOARD_DEPTH].channel) &&
      (shadow_write.gen == board_q[board_out_q%BOARD_DEPTH].gen) &&
      (shadow_write.data[lnt_nco_pkg::COMMIT_TAG_LSB+:EPOCH_W] ==
       board_q[board_out_q%BOARD_DEPTH].epoch));

  a_board_bounded :
  assert property (disable iff (!rst_n) board_in_q - board_out_q <= BOARD_DEPTH);

  // Stale records are counted two cycles after they are taken, and only they
  a_stale_counted :
  assert property (disable iff (!rst_n) stale_drop == EVENT_INC_W'(stale_past_q[1]));

  // A record of a stopped or restarted run that arrives before the row is rewritten
  c_stale_before_row :
  cover property (disable iff (!rst_n) accept_before_row && !req.commit);

  // Start: acknowledged once per request, with its row written and nothing of
  // the channel left inside the loop
  a_ack_held :
  assert property (disable iff (!rst_n) loop_ack |-> start_valid && !acked_q);

  a_ack_writes_row :
  assert property (disable iff (!rst_n) loop_ack |->
      ram_wr_en && (ram_wr_addr == start_channel) && (ram_wr_gen == start_gen) &&
      (ram_wr_mode == start_mode) && (ram_wr_integrators == '0));

  a_start_word :
  assert property (disable iff (!rst_n) loop_ack |->
      ram_wr_v == {(start_mode == MODE_B1I_LEGACY) ? start_b1i_freq : start_b1c_freq, 32'h0});

  a_ack_drained :
  assert property (disable iff (!rst_n) loop_ack |->
      !board_hit_start && !row_open_q &&
      !(load_channel_valid_q && (load_channel_q == start_channel)));

  // Nothing of a channel's old run reaches its new one: every row write-back
  // and every shadow write carries the generation of the latest start
  a_update_gen_current :
  assert property (disable iff (!rst_n) update_take |->
      ram_wr_en && (ram_wr_gen == gen_model_q[ram_wr_addr]));

  a_shadow_gen_current :
  assert property (disable iff (!rst_n) shadow_take |->
      (shadow_write.channel < CHAN_W'(NUM_CHANNELS)) &&
      (shadow_write.gen == gen_model_q[shadow_write.channel]));

  // State RAM: no write to a row read in the same cycle, none to a row held by
  // an update other than its own write-back, and no update from an unwritten row
  a_ram_collision :
  assert property (disable iff (!rst_n) !(ram_wr_en && ram_rd_en && (ram_wr_addr == ram_rd_addr)));

  a_ram_row_owned :
  assert property (disable iff (!rst_n)
      ram_wr_en && row_open_q && (ram_wr_addr == row_channel_q) |-> update_take);

  a_ram_written_first :
  assert property (disable iff (!rst_n) run |-> written_q[load_channel_q]);

  a_ram_addr_range :
  assert property (disable iff (!rst_n) ram_wr_en |-> ram_wr_addr < CHAN_W'(NUM_CHANNELS));

  // A refused write never leaves a profile without a pull-in round
  a_rounds_nonzero :
  assert property (disable iff (!rst_n) profiles_rounds_ok);

  // Datapath: loads and write-backs on an empty pipeline, operands never in flight
  a_load_idle :
  assert property (disable iff (!rst_n) load_en |-> mac_idle);

  a_finish_idle :
  assert property (disable iff (!rst_n) update_take |-> mac_idle);

  a_operand_ready :
  assert property (disable iff (!rst_n)
      issue_valid && ((a_sel == A_REG_LO) || (a_sel == A_REG_HI)) |-> !operand_pending);

  a_issue_known :
  assert property (disable iff (!rst_n) !$isunknown(issue_valid));

  a_issue_payload_known :
  assert property (disable iff (!rst_n) issue_valid |-> !$isunknown(issue));

  c_stale :
  cover property (disable iff (!rst_n) stale_drop != '0);

  c_slew :
  cover property (disable iff (!rst_n) commit_take && commit_mask[lnt_nco_pkg::FIELD_SLEW]);

  c_step :
  cover property (disable iff (!rst_n) commit_take && commit_mask[lnt_nco_pkg::FIELD_STEP]);

  c_start_waits :
  cover property (disable iff (!rst_n) start_valid && !acked_q && row_open_q);

endmodule
