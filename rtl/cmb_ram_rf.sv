// Register file wrapper with one write and one read port, one cycle read latency
module cmb_ram_rf #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 32,
    parameter int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [Width-1:0] wr_data,
    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    output logic [Width-1:0] rd_data
);

`ifdef CMB_USE_MACROS
  // Platform register files: 32 x 46 and 64 x 64
  localparam bit UseSmall = (Depth <= 32) && (Width <= 46);
  localparam bit UseLarge = !UseSmall && (Depth <= 64) && (Width <= 64);
  localparam int unsigned MacroWidth = UseSmall ? 46 : 64;
  localparam int unsigned MacroAddrW = UseSmall ? 5 : 6;

  if (UseSmall || UseLarge) begin : g_macro
    logic [MacroWidth-1:0] wr_data_pad;
    logic [MacroWidth-1:0] rd_data_pad;
    logic [MacroAddrW-1:0] wr_addr_pad;
    logic [MacroAddrW-1:0] rd_addr_pad;

    assign wr_data_pad = MacroWidth'(wr_data);
    assign wr_addr_pad = MacroAddrW'(wr_addr);
    assign rd_addr_pad = MacroAddrW'(rd_addr);

    if (UseSmall) begin : g_small
      fakeregfile_32x46 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr_pad),
          .rdata_out(rd_data_pad),
          .wen_in   (wr_en),
          .waddr_in (wr_addr_pad),
          .wdata_in (wr_data_pad),
          .wmask_in ('1)
      );
    end else begin : g_large
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr_pad),
          .rdata_out(rd_data_pad),
          .wen_in   (wr_en),
          .waddr_in (wr_addr_pad),
          .wdata_in (wr_data_pad),
          .wmask_in ('1)
      );
    end

    assign rd_data = rd_data_pad[Width-1:0];
  end else begin : g_flops
`else
  begin : g_flops
`endif
    // Behavioural array, flops in synthesis
    logic [Width-1:0] mem_q    [Depth];
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data;
      end
    end

    // A read of the address written in the same cycle returns the old word
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data_q <= mem_q[rd_addr];
      end
    end

    assign rd_data = rd_data_q;
  end

endmodule
