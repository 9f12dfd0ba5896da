// APB4 master for the configuration port

`include "dz_defs.vh"

module dz_apb_bfm
  import dz_bfm_pkg::*;
(
    input logic            clk,
    input logic            rst,
    input logic            rst_next,
    input longint unsigned cycle,

    // APB
    output logic                      psel,
    output logic                      penable,
    output logic                      pwrite,
    output logic [`DZ_APB_ADDR_W-1:0] paddr,
    output logic [`DZ_APB_DATA_W-1:0] pwdata,
    output logic [               3:0] pstrb,
    output logic [               2:0] pprot,
    input  logic [`DZ_APB_DATA_W-1:0] prdata,
    input  logic                      pready,
    input  logic                      pslverr
);

  localparam int IDLE = 0;
  localparam int SETUP = 1;
  localparam int ACCESS = 2;

  // One transfer handed over by a task
  bit pending = 1'b0;
  bit req_write;
  logic [`DZ_APB_ADDR_W-1:0] req_addr;
  logic [`DZ_APB_DATA_W-1:0] req_data;
  logic [3:0] req_strb;
  logic [`DZ_APB_DATA_W-1:0] result_data;
  bit result_error;
  int state = IDLE;
  int wait_states;

  // Cycles of the last transfer's setup and access phases
  longint unsigned setup_cycle = 0;
  longint unsigned access_cycle = 0;

  // Carry a transfer through a reset of the block, as a requester outside that reset would
  bit hold_in_reset = 1'b0;

  task automatic write(input logic [`DZ_APB_ADDR_W-1:0] addr, input logic [`DZ_APB_DATA_W-1:0] data,
                       input logic [3:0] strb, output bit error);
    logic [`DZ_APB_DATA_W-1:0] unused_data;
    start_transfer(1'b1, addr, data, strb);
    finish_transfer(unused_data, error);
  endtask

  task automatic read(input logic [`DZ_APB_ADDR_W-1:0] addr, output logic [`DZ_APB_DATA_W-1:0] data,
                      output bit error);
    start_transfer(1'b0, addr, '0, 4'h0);
    finish_transfer(data, error);
  endtask

  // Hand over a transfer without waiting for it
  task automatic start_transfer(input bit write, input logic [`DZ_APB_ADDR_W-1:0] addr,
                                input logic [`DZ_APB_DATA_W-1:0] data, input logic [3:0] strb);
    req_write = write;
    req_addr  = addr;
    req_data  = data;
    req_strb  = strb;
    pending   = 1'b1;
  endtask

  // Wait for the transfer handed over to complete
  task automatic finish_transfer(output logic [`DZ_APB_DATA_W-1:0] data, output bit error);
    wait (!pending);
    data  = result_data;
    error = result_error;
  endtask

  // Drive the setup phase of the transfer handed over
  task automatic start_setup();
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= req_write;
    paddr <= req_addr;
    pwdata <= req_data;
    pstrb <= req_strb;
    pprot <= 3'b000;
    wait_states = 0;
    setup_cycle = cycle + 1;
    state = SETUP;
  endtask

  // Present a random write to a writable register, which the block must ignore in reset
  task automatic present_refused();
    int pick = $urandom_range(9);
    logic [`DZ_APB_ADDR_W-1:0] address = 12'h044;
    if (pick < 8) address = 12'h020 + 12'(4 * pick);
    if (pick == 8) address = 12'h010;
    psel <= 1'b1;
    penable <= $urandom_range(1);
    pwrite <= 1'b1;
    paddr <= address;
    pwdata <= $urandom();
    pstrb <= 4'hf;
    pprot <= 3'b000;
  endtask

  always @(posedge clk) begin
    if (rst && !hold_in_reset) begin
      psel <= 1'b0;
      penable <= 1'b0;
      pwrite <= 1'b0;
      paddr <= '0;
      pwdata <= '0;
      pstrb <= '0;
      pprot <= '0;
      state = IDLE;

      // Start a waiting transfer in the first cycle after reset
      if (!rst_next && pending) start_setup();
      else if (rst_next && reset_stimulus) present_refused();
    end else begin
      case (state)
        IDLE: if (pending) start_setup();
        SETUP: begin
          penable <= 1'b1;
          state = ACCESS;
        end
        default: begin
          if (pready) begin
            result_data  = prdata;
            result_error = pslverr;
            access_cycle = cycle;
            psel <= 1'b0;
            penable <= 1'b0;
            pending = 1'b0;
            state   = IDLE;
          end else begin
            wait_states++;
            if (wait_states > 1000) begin
              bfm_error("apb: PREADY not seen in 1000 cycles");
              psel <= 1'b0;
              penable <= 1'b0;
              pending = 1'b0;
              state   = IDLE;
            end
          end
        end
      endcase
    end
  end

endmodule
