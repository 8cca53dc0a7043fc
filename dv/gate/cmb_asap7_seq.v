// Flop models of the ASAP7 cells the netlists use, written without UDP tables
// because Verilator does not take them. They follow the platform's own models.

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule

// SETN wins over RESETN, as in the platform's table
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= ~D;
    end
  end

endmodule
