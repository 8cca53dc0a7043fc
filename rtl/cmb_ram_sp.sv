// Single-port RAM wrapper with one cycle read latency
module cmb_ram_sp #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 32,
    parameter int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  // Behavioural array. Synthesis maps arrays over 4,096 bits to the PDK's
  // fakeram macros through the same ports and keeps smaller ones as flops.
  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk) begin
    if (en && we) begin
      mem_q[addr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (en && !we) begin
      rdata_q <= mem_q[addr];
    end
  end

  assign rdata = rdata_q;

endmodule
