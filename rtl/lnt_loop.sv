// Loop filter unit. Each loop request runs the carrier, code and subcarrier
// filters of one channel as microcode on a pipelined multiply-accumulate
// datapath, with the channel's filter state in a RAM row. The new NCO words are
// written to the channel's shadow and committed with the request's epoch tag.
// Requests of a generation that is no longer the channel's are dropped and
// counted, and a channel start rewrites the row between requests.
module lnt_loop
  import lnt_pkg::*;
  import lnt_loop_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    lnt_loop_req_if.sink req,
    lnt_shadow_if.source shadow,
    lnt_start_if.loop    start,
    lnt_chanctl_if.loop  chanctl,
    lnt_cfg_if.sink      cfg,
    lnt_reg_if.slave     reg_bus,
    lnt_event_if.loop    events
);

  // Rows for every channel code, so that no read address passes the end
  localparam int unsigned STATE_DEPTH = 1 << CHAN_W;

  profile_t [NUM_PROFILES-1:0] profiles;
  logic [FREQ_W-1:0] f_sc;
  logic [FREQ_W-1:0] f_tick;

  logic ram_rd_en;
  logic [CHAN_W-1:0] ram_rd_addr;
  state_row_t ram_rd_data;
  logic ram_wr_en;
  logic [CHAN_W-1:0] ram_wr_addr;
  state_row_t ram_wr_data;

  logic [UPC_W-1:0] upc;
  uop_t uop;

  logic issue_valid;
  issue_t issue;
  logic load_en;
  logic [STATE_W-1:0] load_v;
  logic [STATE_W-1:0] load_a;
  logic [STATE_W-1:0] load_u;
  logic [STATE_W-1:0] load_z;
  logic [STATE_W-1:0] load_ps;
  logic [NUM_REGS-1:0][STATE_W-1:0] regs;
  logic [NUM_REGS-1:0] busy;
  logic mac_idle;

  logic update_take;
  update_t update;
  logic writer_idle;
  logic stale_drop;

  // Registers
  lnt_loop_regs u_regs (
      .clk     (clk_core),
      .rst_n   (rst_core_n),
      .reg_bus (reg_bus),
      .profiles(profiles),
      .f_sc    (f_sc),
      .f_tick  (f_tick)
  );

  // Channel state
  lnt_ram_1r1w #(
      .DEPTH(STATE_DEPTH),
      .WIDTH(STATE_ROW_W)
  ) u_state (
      .wr_clk   (clk_core),
      .wr_enable(ram_wr_en),
      .wr_addr  (ram_wr_addr),
      .wr_data  (ram_wr_data),
      .rd_clk   (clk_core),
      .rd_enable(ram_rd_en),
      .rd_addr  (ram_rd_addr),
      .rd_data  (ram_rd_data)
  );

  // Sequencer, microcode and datapath
  lnt_loop_seq u_seq (
      .clk        (clk_core),
      .rst_n      (rst_core_n),
      .req        (req),
      .start      (start),
      .chan_gen   (chanctl.gen),
      .cfg        (cfg),
      .profiles   (profiles),
      .f_sc       (f_sc),
      .f_tick     (f_tick),
      .ram_rd_en  (ram_rd_en),
      .ram_rd_addr(ram_rd_addr),
      .ram_rd_data(ram_rd_data),
      .ram_wr_en  (ram_wr_en),
      .ram_wr_addr(ram_wr_addr),
      .ram_wr_data(ram_wr_data),
      .upc        (upc),
      .uop        (uop),
      .issue_valid(issue_valid),
      .issue      (issue),
      .load_en    (load_en),
      .load_v     (load_v),
      .load_a     (load_a),
      .load_u     (load_u),
      .load_z     (load_z),
      .load_ps    (load_ps),
      .regs       (regs),
      .busy       (busy),
      .mac_idle   (mac_idle),
      .update_take(update_take),
      .update     (update),
      .writer_idle(writer_idle),
      .stale_drop (stale_drop)
  );

  lnt_loop_rom u_rom (
      .upc(upc),
      .uop(uop)
  );

  lnt_loop_mac u_mac (
      .clk        (clk_core),
      .rst_n      (rst_core_n),
      .issue_valid(issue_valid),
      .issue      (issue),
      .load_en    (load_en),
      .load_v     (load_v),
      .load_a     (load_a),
      .load_u     (load_u),
      .load_z     (load_z),
      .load_ps    (load_ps),
      .regs       (regs),
      .busy       (busy),
      .idle       (mac_idle)
  );

  // Shadow writes
  lnt_loop_commit u_commit (
      .clk   (clk_core),
      .rst_n (rst_core_n),
      .take  (update_take),
      .update(update),
      .idle  (writer_idle),
      .f_tick(f_tick),
      .shadow(shadow)
  );

  assign shadow.f_sc = f_sc;

  // Events
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      events.stale_drop_loop <= '0;
    end else begin
      events.stale_drop_loop <= EVENT_INC_W'(stale_drop);
    end
  end

endmodule
