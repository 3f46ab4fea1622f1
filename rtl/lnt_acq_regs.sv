// Acquisition register window: request settings, the push with its refusals,
// the status and the head of the result FIFO
module lnt_acq_regs
  import lnt_pkg::*;
  import lnt_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lnt_reg_if.slave reg_bus,

    // Settings
    output logic [ FREQ_W-1:0] dopp_start,
    output logic [ STEP_W-1:0] step,
    output logic [  BIN_W-1:0] bin_count,
    output logic [  COH_W-1:0] coh,
    output logic [RATIO_W-1:0] ratio,
    output logic               step_ok,

    // Pushes
    output logic     push,
    output request_t push_request,
    output logic     refused,

    input logic [NUM_CODE_ENTRIES-1:0] entry_b1i,
    input logic [NUM_CODE_ENTRIES-1:0] entry_b1c,
    input logic [         COUNT_W-1:0] queued,
    input logic [         COUNT_W-1:0] host_total,
    input logic                        busy,

    // Result FIFO
    input  logic                       result_valid,
    input  host_result_t               result,
    input  logic         [COUNT_W-1:0] result_count,
    output logic                       pop
);

  localparam int unsigned CODE_BOC_BIT = 8;
  localparam int unsigned GRID_COH_LSB = 8;
  localparam int unsigned PHASE_LSB = 0;
  localparam int unsigned INDEX_HI_W = INDEX_W - REG_DATA_W;

  typedef struct packed {
    logic [REG_DATA_W-11-1:0] reserved_high;
    logic [COUNT_W-1:0] host;
    logic reserved_mid;
    logic [COUNT_W-1:0] results;
    logic busy;
    logic [COUNT_W-1:0] queued;
  } status_reg_t;

  typedef struct packed {
    logic [REG_DATA_W-24-1:0] reserved_high;
    logic [BIN_W-1:0] bin;
    logic [TAG_W-1:0] tag;
    logic [5:0] reserved_low;
    logic detected;
    logic valid;
  } res_status_reg_t;

  logic [FREQ_W-1:0] center_q;
  logic [CODE_ENTRY_W-1:0] entry_q;
  logic boc_q;
  logic [TAG_W-1:0] tag_q;

  logic access;
  logic [WINDOW_W-1:0] offset;
  logic known;
  logic read_only;
  logic refuse_value;
  logic push_write;
  logic pop_write;
  logic push_refused;
  logic request_ok;
  logic write_ok;
  reg_data_t read_data;
  reg_data_t wdata;

  // Window signals from the slave cell
  logic error;

  lnt_reg_slave #(
      .BASE(ACQ_BASE),
      .OFFSET_W(WINDOW_W)
  ) u_slave (
      .clk(clk),
      .rst_n(rst_n),
      .reg_bus(reg_bus),
      .mapped(known),
      .read_only(read_only),
      .refused(refuse_value),
      .read_data(read_data),
      .access(access),
      .offset(offset),
      .request_ok(request_ok),
      .error(error),
      .write_ok(write_ok)
  );

  // Decode
  assign wdata = reg_bus.req_wdata;

  always_comb begin
    case (offset)
      ACQ_CENTER, ACQ_CODE, ACQ_DOPP_START, ACQ_DOPP_STEP, ACQ_GRID, ACQ_RATIO, ACQ_TAG,
          ACQ_PUSH, ACQ_STATUS, ACQ_RES_STATUS, ACQ_RES_PEAK, ACQ_RES_SECOND,
          ACQ_RES_CODE_PHASE, ACQ_RES_DOPPLER, ACQ_RES_INDEX_LO, ACQ_RES_INDEX_HI,
          ACQ_RES_POP:
      known = 1'b1;
      default: known = 1'b0;
    endcase
  end

  assign read_only = (offset == ACQ_STATUS) || ((offset >= ACQ_RES_STATUS) &&
      (offset <= ACQ_RES_INDEX_HI));

  // Push refusals
  assign push_write = (offset == ACQ_PUSH) && wdata[0];
  assign pop_write = (offset == ACQ_RES_POP) && wdata[0];
  assign push_refused = (queued == COUNT_W'(QUEUE_DEPTH)) ||
      (host_total >= COUNT_W'(HOST_LIMIT)) || !step_ok ||
      (boc_q ? !entry_b1c[entry_q] : !entry_b1i[entry_q]);

  always_comb begin
    refuse_value = 1'b0;
    if (push_write) begin
      refuse_value = push_refused;
    end
    if (pop_write) begin
      refuse_value = !result_valid;
    end
    if (offset == ACQ_GRID) begin
      refuse_value = wdata[BIN_W-1:0] == '0;
    end
  end

  assign push = write_ok && push_write;
  assign pop = write_ok && pop_write;
  assign refused = access && reg_bus.req_write && push_write && request_ok && push_refused;

  assign step_ok = step <= step_limit(coh);

  // Settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      center_q   <= '0;
      entry_q    <= '0;
      boc_q      <= 1'b0;
      dopp_start <= '0;
      step       <= '0;
      bin_count  <= BINS_RESET;
      coh        <= '0;
      ratio      <= RATIO_RESET;
      tag_q      <= '0;
    end else if (write_ok) begin
      case (offset)
        ACQ_CENTER: center_q <= wdata;
        ACQ_CODE: begin
          entry_q <= wdata[CODE_ENTRY_W-1:0];
          boc_q   <= wdata[CODE_BOC_BIT];
        end
        ACQ_DOPP_START: dopp_start <= wdata;
        ACQ_DOPP_STEP: step <= wdata[STEP_W-1:0];
        ACQ_GRID: begin
          bin_count <= wdata[BIN_W-1:0];
          coh <= wdata[GRID_COH_LSB+:COH_W];
        end
        ACQ_RATIO: ratio <= wdata[RATIO_W-1:0];
        ACQ_TAG: tag_q <= wdata[TAG_W-1:0];
        default: begin
        end
      endcase
    end
  end

  assign push_request = '{
          host: 1'b1,
          channel: '0,
          entry: entry_q,
          boc: boc_q,
          center: center_q,
          dopp_start: dopp_start,
          centered: 1'b0,
          step: step,
          bin_count: bin_count,
          coh: coh,
          ratio: ratio,
          tag: tag_q
      };

  // Read data
  always_comb begin
    read_data = '0;
    case (offset)
      ACQ_CENTER: read_data = center_q;
      ACQ_CODE: begin
        read_data[CODE_ENTRY_W-1:0] = entry_q;
        read_data[CODE_BOC_BIT] = boc_q;
      end
      ACQ_DOPP_START: read_data = dopp_start;
      ACQ_DOPP_STEP: read_data = REG_DATA_W'(step);
      ACQ_GRID: begin
        read_data[BIN_W-1:0] = bin_count;
        read_data[GRID_COH_LSB+:COH_W] = coh;
      end
      ACQ_RATIO: read_data = REG_DATA_W'(ratio);
      ACQ_TAG: read_data = REG_DATA_W'(tag_q);
      ACQ_STATUS: begin
        read_data = status_reg_t'{
            host: host_total,
            results: result_count,
            busy: busy,
            queued: queued,
            default: '0
        };
      end
      ACQ_RES_STATUS: begin
        read_data = res_status_reg_t'{
            bin: result.outcome.bin,
            tag: result.tag,
            detected: result.outcome.detected,
            valid: result_valid,
            default: '0
        };
      end
      ACQ_RES_PEAK: read_data = result.outcome.peak;
      ACQ_RES_SECOND: read_data = result.outcome.second;
      ACQ_RES_CODE_PHASE: read_data[PHASE_LSB+:HYP_W] = result.outcome.code_phase;
      ACQ_RES_DOPPLER: read_data = result.outcome.doppler;
      ACQ_RES_INDEX_LO: read_data = result.index[REG_DATA_W-1:0];
      ACQ_RES_INDEX_HI: read_data[INDEX_HI_W-1:0] = result.index[INDEX_W-1:REG_DATA_W];
      default: begin
      end
    endcase
  end

endmodule
