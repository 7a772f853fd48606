// Replay buffer SRAM

module tlr_sram_sp (
    input  wire         clk,
    input  wire         ce,
    input  wire         we,
    input  wire [  7:0] addr,
    input  wire [575:0] wdata,
    output wire [575:0] rdata
);

  // Data macros
  fakeram7_256x256 u_data_lo (
      .clk    (clk),
      .ce_in  (ce),
      .we_in  (we),
      .addr_in(addr),
      .wd_in  (wdata[255:0]),
      .rd_out (rdata[255:0])
  );

  fakeram7_256x256 u_data_hi (
      .clk    (clk),
      .ce_in  (ce),
      .we_in  (we),
      .addr_in(addr),
      .wd_in  (wdata[511:256]),
      .rd_out (rdata[511:256])
  );

  // Check byte macros
  fakeram7_256x32 u_check_lo (
      .clk    (clk),
      .ce_in  (ce),
      .we_in  (we),
      .addr_in(addr),
      .wd_in  (wdata[543:512]),
      .rd_out (rdata[543:512])
  );

  fakeram7_256x32 u_check_hi (
      .clk    (clk),
      .ce_in  (ce),
      .we_in  (we),
      .addr_in(addr),
      .wd_in  (wdata[575:544]),
      .rd_out (rdata[575:544])
  );

endmodule
