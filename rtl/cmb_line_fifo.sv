// Small FIFO for line requests and read tags. With RamStore clear the entries
// are flops and the head is read in the cycle it is popped. With RamStore set
// they sit in a register file, and pop_data is the entry popped in the
// previous cycle. Reserve keeps entries back for a writer that decides to push
// a cycle before it does, so full rises while that many entries are still free.
module cmb_line_fifo #(
    parameter  int unsigned Width    = 8,
    parameter  int unsigned Depth    = 2,
    parameter  bit          RamStore = 1'b0,
    parameter  int unsigned Reserve  = 0,
    localparam int unsigned PtrW     = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW   = $clog2(Depth + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic [Width-1:0] push_data,
    output logic             full,
    output logic             pop_valid,
    output logic [Width-1:0] pop_data,
    input  logic             pop_ready,
    output logic             empty
);

  logic [  PtrW-1:0] read_ptr_q;
  logic [  PtrW-1:0] write_ptr_q;
  logic [CountW-1:0] count_q;
  logic              pop;

  function automatic logic [PtrW-1:0] advance(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign pop = pop_valid && pop_ready;
  assign pop_valid = count_q != '0;
  assign full = count_q >= CountW'(Depth - Reserve);
  assign empty = count_q == '0;

  // Storage
  if (RamStore) begin : g_ram
    cmb_ram_rf #(
        .Width(Width),
        .Depth(Depth),
        .AddrW(PtrW)
    ) u_ram (
        .clk    (clk),
        .wr_en  (push),
        .wr_addr(write_ptr_q),
        .wr_data(push_data),
        .rd_en  (pop),
        .rd_addr(read_ptr_q),
        .rd_data(pop_data)
    );
  end else begin : g_flops
    logic [Width-1:0] data_q[Depth];

    always_ff @(posedge clk) begin
      if (push) begin
        data_q[write_ptr_q] <= push_data;
      end
    end

    assign pop_data = data_q[read_ptr_q];
  end

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= advance(write_ptr_q);
      end
      if (pop) begin
        read_ptr_q <= advance(read_ptr_q);
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

endmodule
