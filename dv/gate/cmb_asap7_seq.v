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

// SETN wins over RESETN, as in the platform's table. The output follows the reset
// pins by level, as the table does, so a flop whose reset net starts low without a
// falling edge still shows its reset value before the first clock edge.
module DFFASRHQNx1_ASAP7_75t_R (
    output QN,
    input  D,
    input  RESETN,
    input  SETN,
    input  CLK
);

  reg state_n;

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      state_n <= 1'b0;
    end else if (!RESETN) begin
      state_n <= 1'b1;
    end else begin
      state_n <= ~D;
    end
  end

  assign QN = !SETN ? 1'b0 : !RESETN ? 1'b1 : state_n;

endmodule
