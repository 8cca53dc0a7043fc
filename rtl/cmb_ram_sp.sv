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

`ifdef CMB_USE_MACROS
  localparam int unsigned MacroThreshold = 4096;
  localparam int unsigned MacroWidth = 256;
  localparam int unsigned MacroDepth = 64;
  localparam int unsigned MacroAddrW = 6;

  // An array of exactly the threshold (the two-channel build's 16-line write
  // buffer halves) still takes a macro, because in flops it costs about 20,000 cells.
  if (Width * Depth >= MacroThreshold) begin : g_macro
    // Columns of 64 x 256 macros; the unused upper address half is tied low.
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    logic [Columns*MacroWidth-1:0] wdata_pad;
    logic [Columns*MacroWidth-1:0] rdata_pad;
    logic [MacroAddrW-1:0]         macro_addr;

    assign wdata_pad  = {{(Columns * MacroWidth - Width) {1'b0}}, wdata};
    assign macro_addr = MacroAddrW'(addr);

    for (genvar c = 0; c < Columns; c++) begin : g_column
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(macro_addr),
          .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
          .rd_out (rdata_pad[c*MacroWidth+:MacroWidth])
      );
    end

    assign rdata = rdata_pad[Width-1:0];

    // synthesis translate_off
    initial begin
      if (Depth > MacroDepth) $fatal(1, "cmb_ram_sp: depth %0d exceeds the macro", Depth);
    end
    // synthesis translate_on
  end else begin : g_flops
`else
  begin : g_flops
`endif
    // Behavioural array, flops in synthesis
    logic [Width-1:0] mem_q  [Depth];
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
  end

endmodule
