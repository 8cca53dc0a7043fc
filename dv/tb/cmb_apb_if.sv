// APB4 requester side of the register port
interface cmb_apb_if (
    input logic clk
);
  import cmb_pkg::*;

  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [  ApbAddrW-1:0] paddr;
  logic [  ApbDataW-1:0] pwdata;
  logic [ApbDataW/8-1:0] pstrb;
  logic [           2:0] pprot;
  logic [  ApbDataW-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
endinterface
