// Host window of the code memory: code and secondary tables, status, and the
// SRAM words. Table accesses answer in the next cycle. An SRAM write is taken
// into the port register and answered in the next cycle too, and it then waits
// there for the port while CODE_STATUS.HOST_WAITING reads 1. An SRAM access
// that arrives meanwhile waits until the write has had the port, so accesses
// reach the SRAM in the order the host made them. An SRAM read answers once
// its data is back.
module lnt_code_regs
  import lnt_pkg::*;
  import lnt_code_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lnt_reg_if.slave reg_bus,

    // Tables
    output code_len_e [NUM_CODE_ENTRIES-1:0]                  code_len,
    output logic      [NUM_CODE_ENTRIES-1:0][CODE_ADDR_W-1:0] code_base,
    output logic      [ NUM_SEC_ENTRIES-1:0]                  sec_used,
    output logic      [ NUM_SEC_ENTRIES-1:0][ SEC_ADDR_W-1:0] sec_base,

    // Status
    input  logic acq_busy,
    output logic host_waiting,

    // Code SRAM access
    output logic                   code_valid,
    output logic                   code_write,
    output logic [CODE_ADDR_W-1:0] code_addr,
    output logic [     WORD_W-1:0] code_wdata,
    input  logic                   code_grant,
    input  logic                   code_rvalid,
    input  logic [     WORD_W-1:0] code_rdata,

    // Secondary SRAM access
    output logic                  sec_valid,
    output logic                  sec_write,
    output logic [SEC_ADDR_W-1:0] sec_addr,
    output logic [    WORD_W-1:0] sec_wdata,
    input  logic                  sec_grant,
    input  logic                  sec_rvalid,
    input  logic [    WORD_W-1:0] sec_rdata
);

  localparam int unsigned ENTRY_STRIDE_W = 3;
  localparam int unsigned TABLE_SELECT_W = WINDOW_W - CODE_ENTRY_W - ENTRY_STRIDE_W;

  // Window layout
  localparam logic [TABLE_SELECT_W-1:0] SELECT_CODE_TABLE = 3'd0;
  localparam logic [TABLE_SELECT_W-1:0] SELECT_SEC_TABLE = 3'd1;
  localparam logic [WINDOW_W-1:0] STATUS_OFFSET = 12'h400;

  typedef enum logic [1:0] {
    REG_IDLE      = 2'd0,
    REG_WAIT_PORT = 2'd1,
    REG_WAIT_DATA = 2'd2
  } reg_state_e;

  typedef struct packed {
    logic [29:0] reserved_31_2;
    logic        host_waiting;
    logic        acq_reading;
  } status_reg_t;

  reg_state_e state_q;

  // Decode
  logic in_window;
  logic in_code_ram;
  logic in_sec_ram;
  logic [TABLE_SELECT_W-1:0] table_select;
  logic [CODE_ENTRY_W-1:0] entry;
  logic is_len;
  logic hit_code_table;
  logic hit_sec_table;
  logic hit_status;
  logic in_ram;
  logic mapped;
  logic refused;
  logic table_write;
  logic ram_take;
  logic ram_read;
  logic ram_blocked;
  logic ram_read_done;

  logic [LEN_W-1:0] write_len;
  logic [SEC_LEN_W-1:0] write_sec_len;
  code_len_e write_code_len;
  logic write_len_ok;
  logic write_sec_len_ok;

  logic [LEN_W-1:0] read_len;
  reg_data_t read_data;

  code_len_e code_len_q[NUM_CODE_ENTRIES];
  logic [CODE_ADDR_W-1:0] code_base_q[NUM_CODE_ENTRIES];
  logic [NUM_SEC_ENTRIES-1:0] sec_used_q;
  logic [SEC_ADDR_W-1:0] sec_base_q[NUM_SEC_ENTRIES];

  logic ram_code_q;
  logic ram_valid_q;
  logic ram_write_q;
  logic [CODE_ADDR_W-1:0] ram_addr_q;
  reg_data_t ram_wdata_q;
  logic ram_grant;
  logic ram_rvalid;
  reg_data_t ram_rdata;
  status_reg_t status;

  // Window signals from the slave cell
  logic access;
  logic error;
  logic request_ok;
  logic write_ok;
  logic [WINDOW_W-1:0] offset;

  // One access at a time, and an SRAM read is held until its data is back. A
  // table or status access may pass a write that waits for the port, an SRAM
  // access may not.
  lnt_reg_slave #(
      .BASE(CODE_BASE),
      .OFFSET_W(WINDOW_W),
      .DECODE_WINDOW(1'b0)
  ) u_slave (
      .clk(clk),
      .rst_n(rst_n),
      .reg_bus(reg_bus),
      .mapped(mapped),
      .read_only(hit_status),
      .refused(refused),
      .read_data(read_data),
      .hold(ram_read),
      .stall(ram_blocked),
      .held_done(ram_read_done),
      .held_error(1'b0),
      .held_data(ram_rdata),
      .access(access),
      .offset(offset),
      .request_ok(request_ok),
      .error(error),
      .write_ok(write_ok)
  );

  assign in_window = reg_bus.req_addr[REG_ADDR_W-1:WINDOW_W] == CODE_BASE[REG_ADDR_W-1:WINDOW_W];
  assign in_code_ram = reg_bus.req_addr[REG_ADDR_W-1:REG_ADDR_W-2] == 2'b01;
  assign in_sec_ram = reg_bus.req_addr[REG_ADDR_W-1:SEC_ADDR_W+2] ==
      SEC_RAM_BASE[REG_ADDR_W-1:SEC_ADDR_W+2];
  assign in_ram = in_code_ram || in_sec_ram;
  assign table_select = offset[WINDOW_W-1-:TABLE_SELECT_W];
  assign entry = offset[ENTRY_STRIDE_W+:CODE_ENTRY_W];
  assign is_len = offset[2];
  assign hit_code_table = in_window && (table_select == SELECT_CODE_TABLE);
  assign hit_sec_table = in_window && (table_select == SELECT_SEC_TABLE);
  assign hit_status = in_window && (offset == STATUS_OFFSET);

  // Length values
  assign write_len = reg_bus.req_wdata[LEN_W-1:0];
  assign write_sec_len = reg_bus.req_wdata[SEC_LEN_W-1:0];
  assign write_len_ok = (write_len == '0) || (write_len == LEN_W'(CHIPS_B1I)) ||
      (write_len == LEN_W'(CHIPS_B1C));
  assign write_sec_len_ok = (write_sec_len == '0) || (write_sec_len == SEC_LEN_W'(CHIPS_SEC));

  always_comb begin
    if (write_len == LEN_W'(CHIPS_B1I)) begin
      write_code_len = LEN_B1I;
    end else if (write_len == LEN_W'(CHIPS_B1C)) begin
      write_code_len = LEN_B1C;
    end else begin
      write_code_len = LEN_UNUSED;
    end
  end

  // Refusals
  assign mapped = hit_code_table || hit_sec_table || hit_status || in_ram;
  assign refused = is_len && ((hit_code_table && !write_len_ok) ||
      (hit_sec_table && !write_sec_len_ok));

  assign table_write = write_ok && (hit_code_table || hit_sec_table);
  assign ram_take = access && !error && in_ram;
  assign ram_read = in_ram && !reg_bus.req_write;
  assign ram_blocked = ram_valid_q && in_ram;

  // Table reads
  always_comb begin
    case (code_len_q[entry])
      LEN_B1I: read_len = LEN_W'(CHIPS_B1I);
      LEN_B1C: read_len = LEN_W'(CHIPS_B1C);
      default: read_len = '0;
    endcase
  end

  always_comb begin
    status = '0;
    status.acq_reading = acq_busy;
    status.host_waiting = ram_valid_q;
    read_data = '0;
    if (hit_code_table && is_len) begin
      read_data = reg_data_t'(read_len);
    end else if (hit_code_table) begin
      read_data = reg_data_t'(code_base_q[entry]);
    end else if (hit_sec_table && is_len) begin
      read_data = sec_used_q[entry] ? reg_data_t'(CHIPS_SEC) : '0;
    end else if (hit_sec_table) begin
      read_data = reg_data_t'(sec_base_q[entry]);
    end else if (hit_status) begin
      read_data = reg_data_t'(status);
    end
  end

  // Tables
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < NUM_CODE_ENTRIES; e++) begin
        code_len_q[e]  <= LEN_UNUSED;
        code_base_q[e] <= '0;
      end
      for (int unsigned e = 0; e < NUM_SEC_ENTRIES; e++) begin
        sec_base_q[e] <= '0;
      end
      sec_used_q <= '0;
    end else if (table_write) begin
      if (hit_code_table && is_len) begin
        code_len_q[entry] <= write_code_len;
      end else if (hit_code_table) begin
        code_base_q[entry] <= reg_bus.req_wdata[CODE_ADDR_W-1:0];
      end else if (is_len) begin
        sec_used_q[entry] <= write_sec_len != '0;
      end else begin
        sec_base_q[entry] <= reg_bus.req_wdata[SEC_ADDR_W-1:0];
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < NUM_CODE_ENTRIES; e++) begin
      code_len[e]  = code_len_q[e];
      code_base[e] = code_base_q[e];
    end
    for (int unsigned e = 0; e < NUM_SEC_ENTRIES; e++) begin
      sec_base[e] = sec_base_q[e];
    end
  end

  assign sec_used = sec_used_q;

  assign host_waiting = ram_valid_q;

  // SRAM access and response
  assign ram_grant = ram_code_q ? code_grant : sec_grant;
  assign ram_rvalid = ram_code_q ? code_rvalid : sec_rvalid;
  assign ram_rdata = ram_code_q ? code_rdata : sec_rdata;
  assign ram_read_done = (state_q == REG_WAIT_DATA) && ram_rvalid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= REG_IDLE;
      ram_valid_q <= 1'b0;
      ram_code_q <= 1'b0;
      ram_write_q <= 1'b0;
    end else begin
      if (ram_valid_q && ram_grant) begin
        ram_valid_q <= 1'b0;
      end

      case (state_q)
        REG_IDLE: begin
          if (ram_take) begin
            ram_valid_q <= 1'b1;
            ram_code_q  <= in_code_ram;
            ram_write_q <= reg_bus.req_write;
            if (!reg_bus.req_write) begin
              state_q <= REG_WAIT_PORT;
            end
          end
        end
        REG_WAIT_PORT: begin
          if (ram_grant) begin
            state_q <= REG_WAIT_DATA;
          end
        end
        REG_WAIT_DATA: begin
          if (ram_rvalid) begin
            state_q <= REG_IDLE;
          end
        end
        default: begin
          state_q <= REG_IDLE;
        end
      endcase
    end
  end

  // Only an SRAM access loads the port register, since table and status
  // accesses may arrive while a write still waits in it.
  always_ff @(posedge clk) begin
    if (access && in_ram) begin
      ram_addr_q  <= in_code_ram ? reg_bus.req_addr[2+:CODE_ADDR_W] :
          CODE_ADDR_W'(reg_bus.req_addr[2+:SEC_ADDR_W]);
      ram_wdata_q <= reg_bus.req_wdata;
    end
  end

  assign code_valid = ram_valid_q && ram_code_q;
  assign code_write = ram_write_q;
  assign code_addr  = ram_addr_q;
  assign code_wdata = ram_wdata_q;
  assign sec_valid  = ram_valid_q && !ram_code_q;
  assign sec_write  = ram_write_q;
  assign sec_addr   = SEC_ADDR_W'(ram_addr_q);
  assign sec_wdata  = ram_wdata_q;

endmodule
