// Freed arrays waiting out the lookup latency before they reach a free map
module brl_alloc_quarantine
  import brl_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic        push,
    input alloc_free_t push_free,
    input logic        pop,

    output alloc_free_t head_free,
    output logic        head_ripe,
    output logic        empty,
    output logic        full
);

  // The stamp only has to span the quarantine. A head that waits long enough
  // for its age to wrap looks younger, which delays its release but never
  // shortens it.
  localparam int STAMP_W = $clog2(QUARANTINE_CLOCKS) + 2;
  localparam int FILL_W = $clog2(DEPTH + 1);

  typedef struct packed {
    alloc_free_t        free;
    logic [STAMP_W-1:0] stamp;
  } entry_t;

  logic   [STAMP_W-1:0] now_q;
  logic   [STAMP_W-1:0] head_age;
  entry_t               push_entry;
  entry_t               head_entry;
  // verilator lint_off UNUSEDSIGNAL
  // Only empty and full are used.
  logic   [ FILL_W-1:0] count;
  // verilator lint_on UNUSEDSIGNAL

  // Clock stamp
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  assign push_entry = '{free: push_free, stamp: now_q};

  brl_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_entry),
      .pop      (pop),
      .pop_data (head_entry),
      .empty    (empty),
      .full     (full),
      .count    (count)
  );

  // Ripe head
  // Arrays that were never linked need no wait.
  assign head_free = head_entry.free;
  assign head_age = STAMP_W'(now_q - head_entry.stamp);
  assign head_ripe = !empty
      && (!head_entry.free.quarantine || head_age >= STAMP_W'(QUARANTINE_CLOCKS));

endmodule
