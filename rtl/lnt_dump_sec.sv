// Pilot secondary chips for the wipe-off. Each channel keeps two cached chips,
// each tagged with its secondary chip index. A lookup that hits returns the chip
// at once, and the partial sum that hit also names the chip its channel needs
// for the next epoch, which is read ahead into the other way. A lookup that
// misses starts a read itself and waits for it. Reads go out one at a time on
// the secondary port and their responses come back in order.
module lnt_dump_sec
  import lnt_pkg::*;
#(
    localparam int unsigned CHIP_INDEX_W = SEC_OFFSET_W
) (
    input logic clk,
    input logic rst_n,

    // Lookup of the partial sum in the lookup stage
    input  logic                    lookup_valid,
    input  logic [      CHAN_W-1:0] lookup_channel,
    input  logic [ SEC_ENTRY_W-1:0] lookup_entry,
    input  logic                    lookup_need,
    input  logic [CHIP_INDEX_W-1:0] lookup_index,
    input  logic                    lookup_advance,
    output logic                    lookup_hit,
    output logic                    lookup_chip,

    // Chip of the next epoch, read ahead when the lookup advances
    input logic                    ahead_need,
    input logic [CHIP_INDEX_W-1:0] ahead_index,

    // Channel start: both ways of the channel are emptied
    input  logic              clear,
    input  logic [CHAN_W-1:0] clear_channel,
    output logic              idle,

    lnt_chip_req_if.source sec_port
);

  localparam int unsigned NUM_WAYS = 2;
  localparam int unsigned TRACK_DEPTH = 4;
  localparam int unsigned TRACK_PTR_W = $clog2(TRACK_DEPTH);
  localparam int unsigned TRACK_COUNT_W = $clog2(TRACK_DEPTH + 1);
  localparam int unsigned BIT_W = 5;
  localparam int unsigned REQ_CHIP_W = 17;

  typedef enum logic [1:0] {
    WAY_EMPTY   = 2'd0,
    WAY_PENDING = 2'd1,
    WAY_FULL    = 2'd2
  } way_state_e;

  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    logic way;
    logic [BIT_W-1:0] chip_bit;
  } track_t;

  way_state_e [NUM_CHANNELS-1:0][NUM_WAYS-1:0] state_q;
  logic [NUM_CHANNELS-1:0][NUM_WAYS-1:0][CHIP_INDEX_W-1:0] tag_q;
  logic [NUM_CHANNELS-1:0][NUM_WAYS-1:0] chip_q;

  way_state_e [NUM_WAYS-1:0] lookup_state;
  logic [NUM_WAYS-1:0][CHIP_INDEX_W-1:0] lookup_tag;
  logic [NUM_WAYS-1:0] lookup_chips;

  track_t [TRACK_DEPTH-1:0] track_q;
  logic [TRACK_PTR_W-1:0] track_wr_q;
  logic [TRACK_PTR_W-1:0] track_rd_q;
  logic [TRACK_COUNT_W-1:0] track_count_q;

  logic [NUM_WAYS-1:0] match_full;
  logic [NUM_WAYS-1:0] match_pending;
  logic [NUM_WAYS-1:0] ahead_match;
  logic [NUM_WAYS-1:0] free_way;
  logic [NUM_WAYS-1:0] ahead_free;
  logic hit_way;

  logic can_issue;
  logic demand;
  logic ahead;
  logic issue;
  logic issue_way;
  logic [CHIP_INDEX_W-1:0] issue_index;

  logic response;
  track_t response_track;

  // Ways of the looked-up channel, selected by compare so the read stays in range
  always_comb begin
    lookup_state = '{default: WAY_EMPTY};
    lookup_tag   = '0;
    lookup_chips = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (lookup_channel == CHAN_W'(c)) begin
        lookup_state = state_q[c];
        lookup_tag   = tag_q[c];
        lookup_chips = chip_q[c];
      end
    end
  end

  // Lookup
  always_comb begin
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      match_full[w] = (lookup_state[w] == WAY_FULL) && (lookup_tag[w] == lookup_index);
      match_pending[w] = (lookup_state[w] == WAY_PENDING) && (lookup_tag[w] == lookup_index);
      ahead_match[w] = (lookup_state[w] != WAY_EMPTY) && (lookup_tag[w] == ahead_index);
      free_way[w] = lookup_state[w] != WAY_PENDING;
      ahead_free[w] = free_way[w] && !(lookup_need && match_full[w]);
    end
  end

  assign hit_way = match_full[1];
  assign lookup_hit = |match_full;
  assign lookup_chip = lookup_chips[hit_way];

  // Read issue, a miss first and a read ahead only when the lookup advances
  assign can_issue = (!sec_port.req_valid || sec_port.req_ready) &&
      (track_count_q < TRACK_COUNT_W'(TRACK_DEPTH));
  assign demand = lookup_valid && lookup_need && !(|match_full) && !(|match_pending) && (|free_way);
  assign ahead = lookup_valid && lookup_advance && ahead_need && !(|ahead_match) && (|ahead_free);
  assign issue = can_issue && (demand || ahead);

  always_comb begin
    if (demand) begin
      issue_way   = !free_way[0];
      issue_index = lookup_index;
    end else begin
      issue_way   = !ahead_free[0];
      issue_index = ahead_index;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sec_port.req_valid <= 1'b0;
    end else if (issue) begin
      sec_port.req_valid <= 1'b1;
    end else if (sec_port.req_ready) begin
      sec_port.req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      sec_port.req_entry <= lookup_entry;
      sec_port.req_chip  <= REQ_CHIP_W'(issue_index);
    end
  end

  // Outstanding reads
  assign response = sec_port.rsp_valid && (track_count_q != '0);
  assign response_track = track_q[track_rd_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_wr_q <= '0;
      track_rd_q <= '0;
      track_count_q <= '0;
    end else begin
      if (issue) begin
        track_wr_q <= track_wr_q + 1'b1;
      end
      if (response) begin
        track_rd_q <= track_rd_q + 1'b1;
      end
      track_count_q <= track_count_q + TRACK_COUNT_W'(issue) - TRACK_COUNT_W'(response);
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      track_q[track_wr_q] <= track_t'{
          channel: lookup_channel,
          way: issue_way,
          chip_bit: issue_index[BIT_W-1:0]
      };
    end
  end

  assign idle = (track_count_q == '0) && !sec_port.req_valid;

  // Way state. A clear waits for idle, so no response can land on a cleared way.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        for (int unsigned w = 0; w < NUM_WAYS; w++) begin
          state_q[c][w] <= WAY_EMPTY;
        end
      end
    end else begin
      if (issue) begin
        state_q[lookup_channel][issue_way] <= WAY_PENDING;
      end
      if (response) begin
        state_q[response_track.channel][response_track.way] <= WAY_FULL;
      end
      if (clear) begin
        for (int unsigned w = 0; w < NUM_WAYS; w++) begin
          state_q[clear_channel][w] <= WAY_EMPTY;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      tag_q[lookup_channel][issue_way] <= issue_index;
    end
    if (response) begin
      chip_q[response_track.channel][response_track.way] <=
          sec_port.rsp_chips[response_track.chip_bit];
    end
  end

endmodule
