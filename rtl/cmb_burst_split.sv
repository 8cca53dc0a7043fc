// AXI burst splitter. A burst is cut into runs, one per stretch of beats that
// stay in one 64-byte line, and one run is offered per cycle in beat order.
// INCR bursts and wider WRAP bursts give a run per line, and such a WRAP that
// starts inside a line comes back to that line in a run of its own at the
// end. FIXED bursts and narrower WRAP bursts give a single run. A WRAP of
// exactly one line counts as wide only with LineEndRuns set, so that no run
// wraps past the end of its line. With Queue set, a
// one-burst queue behind the current burst lets the ready output come straight
// from a flop. Without it, ready rises as the last run of the current burst is
// taken, so bursts still follow each other with no gap.
module cmb_burst_split
  import cmb_pkg::*;
#(
    parameter int unsigned UserW       = 8,
    parameter bit          Queue       = 1'b1,
    parameter bit          LineEndRuns = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Accepted burst
    input  logic                burst_valid,
    output logic                burst_ready,
    input  logic [AxiAddrW-1:0] burst_addr,
    input  logic [ AxiLenW-1:0] burst_len,
    input  logic [         2:0] burst_size,
    input  logic [         1:0] burst_kind,
    input  logic [   UserW-1:0] burst_user,

    // Current run
    output logic                   run_valid,
    output logic [  LineAddrW-1:0] run_line,
    output logic [LineOffsetW-1:0] run_off,
    output logic [            2:0] run_size,
    output logic [LineOffsetW-1:0] run_wmask,
    output logic [            6:0] run_count,
    output logic                   run_last,
    output logic [      UserW-1:0] run_user,
    input  logic                   run_advance,

    output logic split_idle
);

  typedef struct packed {
    logic [LineAddrW-1:0]   line;
    logic [LineOffsetW-1:0] off;
    logic [2:0]             size;
    logic [AxiLenW:0]       remaining;
    logic                   single;
    logic                   incr;
    logic [LineOffsetW-1:0] wmask;
    logic [2:0]             lmask;
    logic [UserW-1:0]       user;
  } burst_t;

  function automatic burst_t decode(logic [AxiAddrW-1:0] addr, logic [AxiLenW-1:0] len,
                                    logic [2:0] size, logic [1:0] kind, logic [UserW-1:0] user);
    burst_t burst;
    logic [AxiLenW+7:0] wrap_bytes;
    burst.line = addr[AxiAddrW-1:LineOffsetW];
    burst.off = addr[LineOffsetW-1:0];
    burst.size = size;
    burst.remaining = {1'b0, len} + 1'b1;
    burst.user = user;
    wrap_bytes = (AxiLenW + 8)'(burst.remaining) << size;
    burst.single = 1'b0;
    burst.incr = 1'b1;
    burst.wmask = '1;
    burst.lmask = '0;
    if (kind == BURST_FIXED) begin
      burst.single = 1'b1;
      burst.wmask  = '0;
    end else if (kind == BURST_WRAP) begin
      // A narrow wrap window stays in the line and wraps its offset. A wide
      // window wraps the low line address bits instead, which for exactly
      // one line keeps the line and starts a new run at its offset 0.
      if ((wrap_bytes < (AxiLenW + 8)'(LineBytes)) ||
          (!LineEndRuns && (wrap_bytes == (AxiLenW + 8)'(LineBytes)))) begin
        burst.single = 1'b1;
        burst.wmask  = LineOffsetW'(wrap_bytes - 1'b1);
      end else begin
        burst.incr  = 1'b0;
        burst.lmask = 3'((wrap_bytes >> LineOffsetW) - 1'b1);
      end
    end
    return burst;
  endfunction

  burst_t current_q;
  burst_t current_d;
  burst_t queued_q;
  burst_t incoming;
  logic current_valid_q;
  logic queued_valid_q;
  logic current_en;
  logic current_valid_d;
  logic take;
  logic finishing;

  logic [6:0] beats_to_line_end;
  logic [LineAddrW-1:0] next_line;

  assign incoming = decode(burst_addr, burst_len, burst_size, burst_kind, burst_user);

  // Current run
  assign beats_to_line_end = (7'(LineBytes) >> current_q.size) -
      7'(current_q.off >> current_q.size);

  always_comb begin
    run_valid = current_valid_q;
    run_line  = current_q.line;
    run_off   = current_q.off;
    run_size  = current_q.size;
    run_wmask = current_q.wmask;
    run_user  = current_q.user;
    if (current_q.single || current_q.remaining <= (AxiLenW + 1)'(beats_to_line_end)) begin
      run_count = 7'(current_q.remaining);
      run_last  = 1'b1;
    end else begin
      run_count = beats_to_line_end;
      run_last  = 1'b0;
    end
  end

  always_comb begin
    next_line = current_q.line + 1'b1;
    if (!current_q.incr) begin
      next_line[2:0] = (current_q.line[2:0] & ~current_q.lmask) |
          ((current_q.line[2:0] + 1'b1) & current_q.lmask);
      next_line[LineAddrW-1:3] = current_q.line[LineAddrW-1:3];
    end
  end

  // Burst hand-over
  assign finishing = current_valid_q && run_advance && run_last;

  assign take = !current_valid_q || finishing;

  always_comb begin
    current_en = 1'b0;
    current_valid_d = current_valid_q;
    current_d = current_q;
    if (take) begin
      current_en = 1'b1;
      current_valid_d = queued_valid_q || burst_valid;
      current_d = queued_valid_q ? queued_q : incoming;
    end else if (run_advance) begin
      current_en = 1'b1;
      current_d.line = next_line;
      current_d.off = '0;
      current_d.remaining = current_q.remaining - (AxiLenW + 1)'(run_count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid_q <= 1'b0;
    end else begin
      current_valid_q <= current_valid_d;
    end
  end

  // The burst fields are data, read only while their valid flag is set
  always_ff @(posedge clk) begin
    if (current_en) begin
      current_q <= current_d;
    end
  end

  // Burst queue
  if (Queue) begin : g_queue
    logic queued_en;
    logic queued_valid_d;
    logic ready_q;

    assign queued_en = burst_valid && (!take || queued_valid_q);

    always_comb begin
      queued_valid_d = queued_valid_q && burst_valid;
      if (!take) begin
        queued_valid_d = queued_valid_q || burst_valid;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queued_valid_q <= 1'b0;
        ready_q        <= 1'b0;
      end else begin
        queued_valid_q <= queued_valid_d;
        ready_q        <= !queued_valid_d;
      end
    end

    always_ff @(posedge clk) begin
      if (queued_en) begin
        queued_q <= incoming;
      end
    end

    assign burst_ready = ready_q;
  end else begin : g_direct
    assign queued_valid_q = 1'b0;
    assign queued_q       = '0;
    assign burst_ready    = take;
  end

  assign split_idle = !current_valid_q && !queued_valid_q;

endmodule
