// APB4 master with checked write and read tasks.

module mtf_apb_bfm (
    input wire clk,
    output logic psel,
    output logic penable,
    output logic pwrite,
    output logic [tb_pkg::APB_ADDR_W-1:0] paddr,
    output logic [31:0] pwdata,
    output logic [3:0] pstrb,
    output logic [2:0] pprot,
    input wire [31:0] prdata,
    input wire pready,
    input wire pslverr
);

  import tb_pkg::*;

  localparam integer TABLE_WAIT_MAX = EVENT_PERIOD;
  localparam integer WAIT_LIMIT = 1000;

  longint unsigned done_cycle;  // edge that completed the last transfer
  int waited;  // wait cycles of the last transfer
  bit allow_wait;  // set while a transfer may meet a reset
  int unsigned gap_cycles;  // idle cycles between back-to-back transfers
  bit vary_prot;  // pprot from the address instead of 0

  task automatic idle();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    allow_wait = 1'b0;
    gap_cycles = 0;
    vary_prot = 1'b0;
    done_cycle = 0;
  endtask

  // Setup phase in the next cycle, then access until pready.
  // Signals are driven at falling edges and pready is read half a cycle
  // later, so no value the DUT samples at a rising edge races the bench.
  // A transfer starts and ends at a falling edge, so back-to-back transfers
  // keep psel high from one access phase into the next setup phase.
  // The pins take blocking assignments, because Verilator 5.052 commits the
  // non-blocking updates of the inlined copies of this task in source order,
  // not in the order they ran. The psel low that ends one transfer then
  // overrode the psel high of the next one at the same falling edge.
  task automatic transfer(input bit write, input int unsigned addr, input logic [31:0] wdata,
                          input logic [3:0] strobe, output logic [31:0] rdata, output bit err);
    if (gap_cycles != 0 && done_cycle + 1 == cycle) begin
      psel = 1'b0;
      penable = 1'b0;
      repeat (gap_cycles) @(negedge clk);
    end
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr[APB_ADDR_W-1:0];
    pwdata = write ? wdata : '0;
    pstrb = write ? strobe : 4'h0;
    pprot = vary_prot ? 3'(addr >> 2) ^ 3'b101 : '0;
    @(negedge clk);
    penable = 1'b1;
    waited = 0;
    forever begin
      #1;
      if (pready) break;
      waited++;
      if (waited == WAIT_LIMIT) begin
        error($sformatf("APB transfer to 0x%0h waits more than %0d cycles", addr, WAIT_LIMIT));
        break;
      end
      @(negedge clk);
    end
    @(posedge clk);
    #1;
    rdata = prdata;
    err = pslverr;
    done_cycle = cycle - 1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    check_wait(addr);
  endtask

  function void check_wait(int unsigned addr);
    int limit;
    limit = reg_info(addr).access == ACCESS_TABLE ? TABLE_WAIT_MAX : 0;
    if (!allow_wait && waited > limit)
      error($sformatf("APB access to 0x%0h took %0d wait states, at most %0d allowed", addr,
                      waited, limit));
  endfunction

  task automatic write(input int unsigned addr, input logic [31:0] data,
                       input logic [3:0] strobe = 4'hF, input bit expect_error = 1'b0);
    logic [31:0] unused;
    bit err;
    transfer(1'b1, addr, data, strobe, unused, err);
    if (err != expect_error)
      error($sformatf("APB write 0x%08h to 0x%0h with pstrb %b: pslverr %0d, expected %0d", data,
                      addr, strobe, err, expect_error));
  endtask

  task automatic read(input int unsigned addr, output logic [31:0] data,
                      input bit expect_error = 1'b0);
    bit err;
    transfer(1'b0, addr, '0, 4'h0, data, err);
    if (err != expect_error)
      error($sformatf("APB read of 0x%0h: pslverr %0d, expected %0d", addr, err, expect_error));
  endtask

endmodule
