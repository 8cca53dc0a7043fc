// Index of the lowest set bit of a vector, zero when none is set
module cmb_first_set #(
    parameter  int unsigned Width  = 32,
    localparam int unsigned IndexW = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [ Width-1:0] vector,
    output logic [IndexW-1:0] index
);

  always_comb begin
    index = '0;
    for (int i = Width - 1; i >= 0; i--) begin
      if (vector[i]) begin
        index = IndexW'(i);
      end
    end
  end

endmodule
