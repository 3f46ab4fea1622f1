// Register-bus slave cell of a unit window: decode of the window, the refusal
// rules every window shares, and the response one cycle after the request.
// The unit supplies which offsets it maps, which are read-only, any refused
// write value and the read data of the offset in the request. A unit whose
// access waits on something else raises hold with the access and held_done
// with the answer later, and the cell takes no request meanwhile or while
// stall is high.
module lnt_reg_slave
  import lnt_pkg::*;
#(
    parameter reg_addr_t   BASE          = '0,
    parameter int unsigned OFFSET_W      = WINDOW_W,
    // A window spread over several address ranges decodes them in mapped
    parameter bit          DECODE_WINDOW = 1'b1
) (
    input logic clk,
    input logic rst_n,

    lnt_reg_if.slave reg_bus,

    input logic      mapped,
    input logic      read_only,
    input logic      refused,
    input reg_data_t read_data,

    // Held responses and back-pressure
    input logic      hold = 1'b0,
    input logic      stall = 1'b0,
    input logic      held_done = 1'b0,
    input logic      held_error = 1'b0,
    input reg_data_t held_data = '0,

    output logic                access,
    output logic [OFFSET_W-1:0] offset,
    output logic                request_ok,
    output logic                error,
    output logic                write_ok
);

  logic in_window;
  logic aligned;
  logic full_strobe;
  logic held_q;
  logic answer;

  // Decode
  assign reg_bus.req_ready = rst_n && !held_q && !stall;
  assign access = reg_bus.req_valid && reg_bus.req_ready;
  assign offset = reg_bus.req_addr[OFFSET_W-1:0];
  assign in_window = !DECODE_WINDOW ||
      (reg_bus.req_addr[REG_ADDR_W-1:OFFSET_W] == BASE[REG_ADDR_W-1:OFFSET_W]);
  assign aligned = offset[1:0] == 2'b00;
  assign full_strobe = reg_bus.req_wstrb == '1;

  // Refusals, first those that do not depend on the written value
  assign request_ok = in_window && aligned && mapped &&
      (!reg_bus.req_write || (full_strobe && !read_only));
  assign error = !request_ok || (reg_bus.req_write && refused);
  assign write_ok = access && reg_bus.req_write && !error;

  // A refused access is answered at once, even where the unit would hold it
  assign answer = access && !(hold && !error);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else if (access && hold && !error) begin
      held_q <= 1'b1;
    end else if (held_done) begin
      held_q <= 1'b0;
    end
  end

  // Response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reg_bus.rsp_valid <= 1'b0;
      reg_bus.rsp_error <= 1'b0;
      reg_bus.rsp_rdata <= '0;
    end else begin
      reg_bus.rsp_valid <= answer || (held_q && held_done);
      if (access) begin
        reg_bus.rsp_error <= error;
        reg_bus.rsp_rdata <= (error || reg_bus.req_write || hold) ? '0 : read_data;
      end else if (held_q && held_done) begin
        reg_bus.rsp_error <= held_error;
        reg_bus.rsp_rdata <= held_data;
      end
    end
  end

endmodule
