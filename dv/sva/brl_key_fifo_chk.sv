// Assertions for brl_key_fifo, bound into every instance
module brl_key_fifo_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 41,
    parameter int HEAD_DEPTH = 4,
    parameter int HEAD_COUNT_W = 3,
    parameter int PAIR_AW = 5,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    push,
    input logic [       WIDTH-1:0] push_data,
    input logic                    pop,
    input logic [       WIDTH-1:0] pop_data,
    input logic                    head_valid,
    input logic                    empty,
    input logic                    full,
    input logic [     COUNT_W-1:0] count,
    input logic [HEAD_COUNT_W-1:0] head_count_q,
    input logic [       PAIR_AW:0] pair_count_q,
    input logic                    pair_read_q,
    input logic                    lone_valid_q
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Reference FIFO from the ports
  logic [WIDTH-1:0] model_q[DEPTH];
  logic [$clog2(DEPTH)-1:0] model_read_q;
  logic [$clog2(DEPTH)-1:0] model_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_read_q  <= '0;
      model_write_q <= '0;
    end else begin
      if (push) begin
        model_q[model_write_q] <= push_data;
        model_write_q <= (32'(model_write_q) == DEPTH - 1) ? '0 : model_write_q + 1'b1;
      end
      if (pop) begin
        model_read_q <= (32'(model_read_q) == DEPTH - 1) ? '0 : model_read_q + 1'b1;
      end
    end
  end

  // Handshake, counts and order
  key_fifo_no_overflow :
  assert property (push |-> !full || pop);
  key_fifo_no_underflow :
  assert property (pop |-> head_valid);
  key_fifo_count_bound :
  assert property (count <= COUNT_W'(DEPTH));
  key_fifo_head_bound :
  assert property (head_count_q <= HEAD_COUNT_W'(HEAD_DEPTH));
  key_fifo_count_parts :
  assert property (32'(count) == 32'(head_count_q) + 2 * 32'(pair_count_q)
      + 2 * 32'(pair_read_q) + 32'(lone_valid_q));
  key_fifo_empty_flag :
  assert property (empty == (count == '0));
  key_fifo_order :
  assert property (head_valid |-> pop_data == model_q[model_read_q]);

  // Pair and full coverage
  cov_key_fifo_pairs :
  cover property (pair_count_q >= (PAIR_AW + 1)'(4));
  cov_key_fifo_full :
  cover property (full);

endmodule

bind brl_key_fifo brl_key_fifo_chk #(
    .WIDTH       (WIDTH),
    .DEPTH       (DEPTH),
    .HEAD_DEPTH  (HEAD_DEPTH),
    .HEAD_COUNT_W(HEAD_COUNT_W),
    .PAIR_AW     (PAIR_AW)
) u_brl_key_fifo_chk (.*);
