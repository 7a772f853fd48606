// APB4 master for the testbench

module tlr_tb_apb (
    input  logic        clk,
    output logic        s_apb_psel,
    output logic        s_apb_penable,
    output logic        s_apb_pwrite,
    output logic [11:0] s_apb_paddr,
    output logic [31:0] s_apb_pwdata,
    output logic [ 3:0] s_apb_pstrb,
    output logic [ 2:0] s_apb_pprot,
    input  logic [31:0] s_apb_prdata,
    input  logic        s_apb_pready,
    input  logic        s_apb_pslverr
);

  // Give up on a transfer after this many cycles without pready
  localparam int READY_TIMEOUT = 20000;

  longint cycle = 0;
  logic [2:0] prot = 3'b000;
  bit busy = 0;
  int timeouts = 0;
  int transfers = 0;
  bit last_slverr = 0;
  longint last_access_cycle = 0;

  initial begin
    s_apb_psel = 0;
    s_apb_penable = 0;
    s_apb_pwrite = 0;
    s_apb_paddr = '0;
    s_apb_pwdata = '0;
    s_apb_pstrb = '0;
    s_apb_pprot = '0;
  end

  // Count cycles (cycle n starts at the n-th rising edge)
  always @(posedge clk) cycle <= cycle + 1;

  // Run the access phase until pready, sampling in the middle of each cycle
  task automatic finish_access(output logic [31:0] rdata, output bit slverr);
    int waited = 0;
    s_apb_penable <= 1'b1;
    forever begin
      @(negedge clk);
      if (s_apb_pready) break;
      waited++;
      if (waited >= READY_TIMEOUT) break;
    end
    rdata = s_apb_prdata;
    slverr = s_apb_pslverr;
    last_access_cycle = cycle;
    if (!s_apb_pready) begin
      timeouts++;
      slverr = 1'b1;
      $display("[%0t] %m: no pready after %0d cycles at 0x%03h", $time, READY_TIMEOUT, s_apb_paddr);
    end
    @(posedge clk);
    s_apb_psel <= 1'b0;
    s_apb_penable <= 1'b0;
    s_apb_pwrite <= 1'b0;
    transfers++;
    last_slverr = slverr;
  endtask

  // Drive the setup phase at the current edge
  task automatic start_setup(input bit is_write, input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strb);
    s_apb_psel <= 1'b1;
    s_apb_penable <= 1'b0;
    s_apb_pwrite <= is_write;
    s_apb_paddr <= addr;
    s_apb_pwdata <= is_write ? data : 32'h0;
    s_apb_pstrb <= is_write ? strb : 4'h0;
    s_apb_pprot <= prot;
  endtask

  task automatic transfer(input bit is_write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    wait (!busy);
    busy = 1;
    @(posedge clk);
    start_setup(is_write, addr, data, strb);
    @(posedge clk);
    finish_access(rdata, slverr);
    busy = 0;
  endtask

  // Place the access phase in cycle access_cycle, which must lie at least two cycles ahead
  task automatic transfer_at(input longint access_cycle, input bit is_write,
                             input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    wait (!busy);
    busy = 1;
    @(negedge clk);
    if (cycle + 2 > access_cycle) begin
      $display("[%0t] %m: access cycle %0d already too close (now %0d)", $time, access_cycle,
               cycle);
      rdata  = 32'h0;
      slverr = 1'b1;
      timeouts++;
      busy = 0;
      return;
    end
    while (cycle < access_cycle - 2) @(negedge clk);
    @(posedge clk);
    start_setup(is_write, addr, data, strb);
    @(posedge clk);
    finish_access(rdata, slverr);
    busy = 0;
  endtask

  // Run two transfers back to back, the first with its access phase in cycle access_cycle
  task automatic transfer_pair_at(
      input longint access_cycle, input bit first_write, input logic [11:0] first_addr,
      input logic [31:0] first_data, input bit second_write, input logic [11:0] second_addr,
      input logic [31:0] second_data, output logic [31:0] second_rdata, output bit second_slverr);
    logic [31:0] unused;
    bit first_slverr;
    transfer_at(access_cycle, first_write, first_addr, first_data, 4'hF, unused, first_slverr);
    busy = 1;
    start_setup(second_write, second_addr, second_data, 4'hF);
    @(posedge clk);
    finish_access(second_rdata, second_slverr);
    busy = 0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit slverr;
    transfer(1'b1, addr, data, 4'hF, unused, slverr);
  endtask

  task automatic write_strb(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb);
    logic [31:0] unused;
    bit slverr;
    transfer(1'b1, addr, data, strb, unused, slverr);
  endtask

  task automatic write_resp(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output bit slverr);
    logic [31:0] unused;
    transfer(1'b1, addr, data, strb, unused, slverr);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output bit slverr);
    transfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
  endtask

endmodule
