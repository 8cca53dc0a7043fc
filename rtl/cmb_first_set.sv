// Index of the lowest set bit of a vector, all ones when none is set
module cmb_first_set #(
    parameter  int unsigned Width  = 32,
    localparam int unsigned IndexW = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [ Width-1:0] vector,
    output logic [IndexW-1:0] index
);

  localparam int unsigned Leaves = 1 << IndexW;

  logic [Leaves-1:0] padded;

  assign padded = Leaves'(vector);

  // Binary tree. Each node takes its lower child when that has a bit set.
  for (genvar l = 1; l <= IndexW; l++) begin : g_level
    localparam int unsigned Nodes = Leaves >> l;

    // The root's flag is left over, since callers test the vector themselves
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Nodes-1:0]        any;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [Nodes-1:0][l-1:0] idx;

    for (genvar n = 0; n < Nodes; n++) begin : g_node
      if (l == 1) begin : g_pair
        assign any[n] = padded[2*n] || padded[2*n+1];
        assign idx[n] = !padded[2*n];
      end else begin : g_join
        assign any[n] = g_level[l-1].any[2*n] || g_level[l-1].any[2*n+1];
        assign idx[n] = g_level[l-1].any[2*n] ? {1'b0, g_level[l-1].idx[2*n]} :
            {1'b1, g_level[l-1].idx[2*n+1]};
      end
    end
  end

  assign index = g_level[IndexW].idx[0];

endmodule
