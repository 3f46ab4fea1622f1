// Code memory unit. Slot records from the NCO lanes pick up their seven replica
// chips from per-channel prefetch buffers and go on to the correlators two
// cycles later. The buffers are refilled from the code SRAM ahead of the
// prompt, on a port that acquisition reads and host accesses share at lower
// priority. The unit also holds the code and secondary tables, the secondary
// SRAM and the host window onto all of them.
module lnt_code_mem
  import lnt_pkg::*;
  import lnt_code_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    lnt_slot_if.sink      slot_in,
    lnt_slot_if.source    slot_out,
    lnt_cfg_if.sink       cfg,
    lnt_reg_if.slave      reg_bus,
    output logic          host_waiting,
    lnt_start_if.code_mem start,
    lnt_chip_req_if.sink  acq_port,
    lnt_chip_req_if.sink  sec_port,
    lnt_event_if.code_mem events
);

  // Tables
  code_len_e [NUM_CODE_ENTRIES-1:0] code_len;
  logic [NUM_CODE_ENTRIES-1:0][CODE_ADDR_W-1:0] code_base;
  logic [NUM_SEC_ENTRIES-1:0] sec_used;
  logic [NUM_SEC_ENTRIES-1:0][SEC_ADDR_W-1:0] sec_base;

  // Channel state
  logic [NUM_CHANNELS-1:0][GEN_W-1:0] chan_gen;
  logic [NUM_CHANNELS-1:0][NUM_CODES-1:0] chan_active;
  logic [NUM_CHANNELS-1:0][NUM_CODES-1:0][CODE_ADDR_W-1:0] chan_base;

  // Start commands
  logic [NUM_ENGINES-1:0] clear_valid;
  logic [NUM_ENGINES-1:0] set_valid;
  logic [SLOT_W-1:0] clear_slot;
  logic [SLOT_W-1:0] set_slot;
  logic [NUM_CODES-1:0][NUM_HALVES-1:0] set_mask;
  logic [NUM_CODES-1:0][NUM_HALVES-1:0][BUFFER_TAG_W-1:0] set_tag;
  logic [NUM_ENGINES-1:0][NUM_SLOTS-1:0] slot_busy;

  // Refills
  logic [NUM_ENGINES-1:0][NUM_SLOTS-1:0][NUM_CODES-1:0][NUM_HALVES-1:0] pending;
  logic [NUM_ENGINES-1:0][NUM_SLOTS-1:0][NUM_CODES-1:0][NUM_HALVES-1:0][BUFFER_TAG_W-1:0] wanted;
  logic [NUM_ENGINES-1:0] issue_valid;
  half_ref_t issue_ref;
  logic fill_read_valid;
  logic [CODE_ADDR_W-1:0] fill_read_addr;
  fill_tag_t fill_read_tag;
  logic fill_valid;
  fill_tag_t fill_tag;
  logic [WORD_W-1:0] fill_word;
  logic [HALF_CHIPS-1:0] fill_chips;

  // Host SRAM accesses
  logic acq_busy;
  logic fill_hold;
  logic host_code_valid;
  logic host_code_write;
  logic [CODE_ADDR_W-1:0] host_code_addr;
  logic [WORD_W-1:0] host_code_wdata;
  logic host_code_grant;
  logic host_code_rvalid;
  logic [WORD_W-1:0] host_code_rdata;
  logic host_sec_valid;
  logic host_sec_write;
  logic [SEC_ADDR_W-1:0] host_sec_addr;
  logic [WORD_W-1:0] host_sec_wdata;
  logic host_sec_grant;
  logic host_sec_rvalid;
  logic [WORD_W-1:0] host_sec_rdata;

  logic [NUM_ENGINES-1:0] underrun;
  logic [EVENT_INC_W-1:0] underrun_count;
  logic [EVENT_INC_W-1:0] underrun_count_q;

  lnt_code_regs u_regs (
      .clk        (clk_core),
      .rst_n      (rst_core_n),
      .reg_bus    (reg_bus),
      .code_len   (code_len),
      .code_base  (code_base),
      .sec_used   (sec_used),
      .sec_base   (sec_base),
      .acq_busy   (acq_busy),
      .host_waiting(host_waiting),
      .code_valid (host_code_valid),
      .code_write (host_code_write),
      .code_addr  (host_code_addr),
      .code_wdata (host_code_wdata),
      .code_grant (host_code_grant),
      .code_rvalid(host_code_rvalid),
      .code_rdata (host_code_rdata),
      .sec_valid  (host_sec_valid),
      .sec_write  (host_sec_write),
      .sec_addr   (host_sec_addr),
      .sec_wdata  (host_sec_wdata),
      .sec_grant  (host_sec_grant),
      .sec_rvalid (host_sec_rvalid),
      .sec_rdata  (host_sec_rdata)
  );

  lnt_code_start u_start (
      .clk        (clk_core),
      .rst_n      (rst_core_n),
      .start      (start),
      .cfg        (cfg),
      .code_len   (code_len),
      .code_base  (code_base),
      .sec_used   (sec_used),
      .chan_gen   (chan_gen),
      .chan_active(chan_active),
      .chan_base  (chan_base),
      .clear_valid(clear_valid),
      .set_valid  (set_valid),
      .clear_slot (clear_slot),
      .set_slot   (set_slot),
      .set_mask   (set_mask),
      .set_tag    (set_tag),
      .slot_busy  (slot_busy)
  );

  assign fill_chips = fill_tag.target.half ? fill_word[WORD_W-1:HALF_CHIPS] :
      fill_word[HALF_CHIPS-1:0];

  // One set of buffers per engine
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    lnt_code_prefetch u_prefetch (
        .clk        (clk_core),
        .rst_n      (rst_core_n),
        .in_valid   (slot_in.valid[e]),
        .in_slot    (slot_in.slot[e]),
        .out_valid  (slot_out.valid[e]),
        .out_slot   (slot_out.slot[e]),
        .underrun   (underrun[e]),
        .chan_gen   (chan_gen[e*NUM_SLOTS+:NUM_SLOTS]),
        .chan_active(chan_active[e*NUM_SLOTS+:NUM_SLOTS]),
        .clear_valid(clear_valid[e]),
        .clear_slot (clear_slot),
        .set_valid  (set_valid[e]),
        .set_slot   (set_slot),
        .set_mask   (set_mask),
        .set_tag    (set_tag),
        .slot_busy  (slot_busy[e]),
        .pending    (pending[e]),
        .wanted     (wanted[e]),
        .issue_valid(issue_valid[e]),
        .issue_ref  (issue_ref),
        .fill_valid (fill_valid && (fill_tag.engine == ENGINE_W'(unsigned'(e)))),
        .fill_ref   (fill_tag.target),
        .fill_tag   (fill_tag.tag),
        .fill_chips (fill_chips)
    );
  end

  lnt_code_fill u_fill (
      .clk        (clk_core),
      .rst_n      (rst_core_n),
      .pending    (pending),
      .wanted     (wanted),
      .chan_base  (chan_base),
      .hold       (fill_hold),
      .issue_valid(issue_valid),
      .issue_ref  (issue_ref),
      .read_valid (fill_read_valid),
      .read_addr  (fill_read_addr),
      .read_tag   (fill_read_tag)
  );

  lnt_code_arb u_arb (
      .clk            (clk_core),
      .rst_n          (rst_core_n),
      .fill_read_valid(fill_read_valid),
      .fill_read_addr (fill_read_addr),
      .fill_read_tag  (fill_read_tag),
      .fill_valid     (fill_valid),
      .fill_tag       (fill_tag),
      .fill_word      (fill_word),
      .acq_port       (acq_port),
      .code_base      (code_base),
      .acq_busy       (acq_busy),
      .fill_hold      (fill_hold),
      .host_valid     (host_code_valid),
      .host_write     (host_code_write),
      .host_addr      (host_code_addr),
      .host_wdata     (host_code_wdata),
      .host_grant     (host_code_grant),
      .host_rvalid    (host_code_rvalid),
      .host_rdata     (host_code_rdata)
  );

  lnt_code_sec u_sec (
      .clk        (clk_core),
      .rst_n      (rst_core_n),
      .sec_port   (sec_port),
      .sec_base   (sec_base),
      .host_valid (host_sec_valid),
      .host_write (host_sec_write),
      .host_addr  (host_sec_addr),
      .host_wdata (host_sec_wdata),
      .host_grant (host_sec_grant),
      .host_rvalid(host_sec_rvalid),
      .host_rdata (host_sec_rdata)
  );

  // Underrun count, at most one per engine and cycle
  always_comb begin
    underrun_count = '0;
    for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
      underrun_count = underrun_count + EVENT_INC_W'(underrun[e]);
    end
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      underrun_count_q <= '0;
    end else begin
      underrun_count_q <= underrun_count;
    end
  end

  assign events.chip_underrun = underrun_count_q;

  // Entry lengths for the acquisition engine's checks
  always_comb begin
    for (int unsigned e = 0; e < NUM_CODE_ENTRIES; e++) begin
      acq_port.entry_b1i[e] = code_len[e] == LEN_B1I;
      acq_port.entry_b1c[e] = code_len[e] == LEN_B1C;
    end
  end

  assign sec_port.entry_b1i = '0;
  assign sec_port.entry_b1c = '0;

endmodule
