// Assertions of the APB register block
// The assertions sample rst_n for disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module cmb_regs_chk
  import cmb_pkg::*;
#(
    parameter int unsigned CountW   = 16,
    parameter int unsigned NumSc    = 2,
    parameter int unsigned Channels = 1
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
    input logic                              irq,

    // Map lock
    input logic                       map_locked,
    input logic                       map_refused,
    input cmb_map_cfg_t               map_cfg,
    input logic         [LineAddrW:0] capacity,

    // Error events and log
    input cmb_err_event_t [ NumSc-1:0] dp_regs_err,
    input logic                        log_valid_q,
    input logic                        log_overflow_q,
    input logic           [ScIdxW-1:0] log_sc_q,
    input cmb_err_event_t              log_event_q
);

  localparam int unsigned ErrKinds = 4;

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

  // Events of every subchannel, counted apart from the block's adder
  logic [ErrKinds-1:0][CountW:0] events_of_kind;
  logic [ScIdxW-1:0] first_sc;
  cmb_err_event_t first_event;
  logic any_event;
  logic several_events;
  logic log_clear;

  always_comb begin
    events_of_kind = '0;
    first_sc       = '0;
    first_event    = '0;
    any_event      = 1'b0;
    several_events = 1'b0;
    for (int s = 0; s < NumSc; s++) begin
      if (dp_regs_err[s].valid) begin
        events_of_kind[dp_regs_err[s].kind] = events_of_kind[dp_regs_err[s].kind] + 1'b1;
        several_events = several_events || any_event;
        if (!any_event) begin
          first_sc    = ScIdxW'(s);
          first_event = dp_regs_err[s];
        end
        any_event = 1'b1;
      end
    end
  end

  for (genvar k = 0; k < ErrKinds; k++) begin : g_count_adds
    a_count_adds :
    assert property (@(posedge clk) disable iff (!rst_n)
        !err_count_clear[k] &&
        (({1'b0, err_count_q[k]} + events_of_kind[k]) < (CountW + 1)'({CountW{1'b1}})) |=>
        err_count_q[k] == $past(
        err_count_q[k] + events_of_kind[k][CountW-1:0]
    ));
    a_count_clear_adds :
    assert property (@(posedge clk) disable iff (!rst_n)
        err_count_clear[k] |=> err_count_q[k] == $past(
        events_of_kind[k][CountW-1:0]
    ));
  end

  // The log takes the lowest subchannel of the cycle and names its channel
  assign log_clear = psel && penable && pready && pwrite && (paddr == RegErrLog0);

  a_log_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      any_event && (!log_valid_q || log_clear) |=>
      log_valid_q && (log_sc_q == $past(
      first_sc
  )) && (log_event_q == $past(
      first_event
  )));
  a_log_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      any_event && (!log_valid_q || log_clear) |=>
      (log_sc_q / 2 == $past(
      first_sc
  ) / 2) && (log_sc_q % 2 == $past(
      first_sc
  ) % 2));
  a_log_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_valid_q && !log_clear |=> log_valid_q && $stable(
      log_sc_q
  ) && $stable(
      log_event_q
  ));
  a_log_overflow_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      any_event && log_valid_q && !log_clear |=> log_overflow_q);
  a_log_overflow_at_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      any_event && (!log_valid_q || log_clear) |=> log_overflow_q == $past(
      several_events
  ));

  // A refused map write ends in an error and leaves the map as it was
  a_map_refused_error :
  assert property (@(posedge clk) disable iff (!rst_n) map_refused |-> pslverr);
  a_map_locked_stable :
  assert property (@(posedge clk) disable iff (!rst_n) map_locked |=> $stable(
      map_cfg
  ) && $stable(
      capacity
  ));

  // One channel keeps its channel bit at zero
  if (Channels == 1) begin : g_one_channel
    a_no_channel_bit :
    assert property (@(posedge clk) disable iff (!rst_n)
        (map_cfg.ch_sel == MapSelW'(31)) && (map_cfg.ch_xor == '0));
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
    .CountW  (ErrCountW),
    .NumSc   (NumSc),
    .Channels(Channels)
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
    .irq                 (irq),
    .map_locked          (map_locked),
    .map_refused         (map_refused),
    .map_cfg             (regs_cfg.map),
    .capacity            (regs_cfg.capacity),
    .dp_regs_err         (dp_regs_err),
    .log_valid_q         (log_valid_q),
    .log_overflow_q      (log_overflow_q),
    .log_sc_q            (log_sc_q),
    .log_event_q         (log_event_q)
);
