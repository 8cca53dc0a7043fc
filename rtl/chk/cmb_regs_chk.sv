// Assertions of the APB register block
// The assertions sample rst_n for disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module cmb_regs_chk
  import cmb_pkg::*;
#(
    parameter int unsigned CountW = 16
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              psel,
    input logic                              penable,
    input logic                              pwrite,
    input logic [  ApbAddrW-1:0]             paddr,
    input logic [  ApbDataW-1:0]             pwdata,
    input logic [ApbDataW/8-1:0]             pstrb,
    input logic                              pready,
    input logic                              pslverr,
    input logic                              regs_init_list_start,
    input logic                              regs_init_list_wr_en,
    input logic                              regs_init_list_rd_en,
    input logic                              apb_ready_q,
    input logic                              list_step_q,
    input logic                              list_wait,
    input logic [           3:0]             err_count_clear,
    input logic [           3:0][CountW-1:0] err_count_q,
    input logic [    NumIrq-1:0]             irq_status_q,
    input logic [    NumIrq-1:0]             irq_set,
    input logic [    NumIrq-1:0]             irq_enable,
    input logic                              irq
);

  // Bus protocol seen from the master
  a_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> $past(psel));
  a_stable_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=>
      psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  // Ready from the first cycle after reset, one wait state at most
  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) apb_ready_q |-> pready || list_wait);
  a_list_second_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) list_step_q |-> pready);
  a_error_at_completion :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready);

  // Command list strobes
  a_list_one_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(regs_init_list_wr_en && regs_init_list_rd_en));
  a_start_from_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_init_list_start |-> psel && penable && pwrite && pready);

  // Counters only fall when cleared
  for (genvar k = 0; k < 4; k++) begin : g_count
    a_count_rises :
    assert property (@(posedge clk) disable iff (!rst_n)
        !err_count_clear[k] |=> err_count_q[k] >= $past(
        err_count_q[k]
    ));
  end

  // Interrupt status and line
  a_irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(
      |(irq_status_q & irq_enable)
  ));
  a_irq_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n) (irq_set != '0) |=> ((irq_status_q & $past(
      irq_set
  )) == $past(
      irq_set
  )));

endmodule
/* verilator lint_on SYNCASYNCNET */

bind cmb_regs cmb_regs_chk #(
    .CountW(ErrCountW)
) u_regs_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .psel                (psel),
    .penable             (penable),
    .pwrite              (pwrite),
    .paddr               (paddr),
    .pwdata              (pwdata),
    .pstrb               (pstrb),
    .pready              (pready),
    .pslverr             (pslverr),
    .regs_init_list_start(regs_init_list_start),
    .regs_init_list_wr_en(regs_init_list_wr_en),
    .regs_init_list_rd_en(regs_init_list_rd_en),
    .apb_ready_q         (apb_ready_q),
    .list_step_q         (list_step_q),
    .list_wait           (list_wait),
    .err_count_clear     (err_count_clear),
    .err_count_q         (err_count_q),
    .irq_status_q        (irq_status_q),
    .irq_set             (irq_set),
    .irq_enable          (regs_cfg.irq_enable),
    .irq                 (irq)
);
