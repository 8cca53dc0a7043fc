// Simulation models of the ASAP7 memory macros behind cmb_ram_sp and cmb_ram_rf

module fakeram7_64x256 (
    input              clk,
    input              ce_in,
    input              we_in,
    input      [  5:0] addr_in,
    input      [255:0] wd_in,
    output reg [255:0] rd_out
);

  reg [255:0] mem[0:63];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule

module fakeregfile_32x46 (
    input             rclk,
    input             wclk,
    input             ren_in,
    input      [ 4:0] raddr_in,
    output reg [45:0] rdata_out,
    input             wen_in,
    input      [ 4:0] waddr_in,
    input      [45:0] wdata_in,
    input      [45:0] wmask_in
);

  reg [45:0] mem[0:31];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // A read of the word written in the same cycle returns the old word
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule

module fakeregfile_64x64 (
    input             rclk,
    input             wclk,
    input             ren_in,
    input      [ 5:0] raddr_in,
    output reg [63:0] rdata_out,
    input             wen_in,
    input      [ 5:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in
);

  reg [63:0] mem[0:63];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // A read of the word written in the same cycle returns the old word
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
