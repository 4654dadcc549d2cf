// Allocator state of one bank: list heads, delete reserve, bump pointer and
// free-word count. The reserve is carved by the reset values themselves, block
// s at the sum of the sizes below it, so it exists before the first request.
module brl_alloc_bank
  import brl_pkg::*;
#(
    parameter  int DEPTH  = 1024,
    parameter  int SIZES  = MAX_CHILD_ARRAY,
    parameter  int PTR_W  = NODE_PTR_W,
    localparam int BUMP_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [ALLOC_SIZE_W-1:0] query_size,

    output logic                    own_valid,
    output logic [       PTR_W-1:0] own_ptr,
    output logic                    reserve_valid,
    output logic [       PTR_W-1:0] reserve_ptr,
    output logic                    bump_fits,
    output logic [       PTR_W-1:0] bump_ptr,
    output logic                    split_valid,
    output logic [ALLOC_SIZE_W-1:0] split_size,
    output logic [       PTR_W-1:0] split_ptr,
    output logic                    refill_valid,
    output logic [ALLOC_SIZE_W-1:0] refill_size,

    input logic                    pop_valid,
    input logic                    push_valid,
    input logic                    reserve_take,
    input logic                    reserve_fill,
    input logic                    bump_take,
    input logic [ALLOC_SIZE_W-1:0] update_size,
    input logic [       PTR_W-1:0] update_ptr,
    input logic                    update_link_valid,

    input logic                    taken_valid,
    input logic [ALLOC_SIZE_W-1:0] taken_size,
    input logic                    freed_valid,
    input logic [ALLOC_SIZE_W-1:0] freed_size,

    output logic [COUNT_W-1:0] free_words
);

  localparam int RESERVE_WORDS = SIZES * (SIZES - 1) / 2;

  function automatic logic [PTR_W-1:0] reserve_base(input int size);
    int base;
    base = 0;
    for (int k = 1; k < size; k++) begin
      base += k;
    end
    return PTR_W'(base);
  endfunction

  logic [    SIZES:1] head_valid_q;
  logic [  PTR_W-1:0] head_ptr_q      [  1:SIZES];
  logic [  SIZES-1:1] reserve_valid_q;
  logic [  PTR_W-1:0] reserve_ptr_q   [1:SIZES-1];
  logic [ BUMP_W-1:0] bump_q;
  logic [COUNT_W-1:0] free_words_q;

  logic               query_in_range;
  logic [   BUMP_W:0] bump_end;

  // Queries
  assign query_in_range = query_size != '0 && int'(query_size) <= SIZES;
  assign bump_end = {1'b0, bump_q} + (BUMP_W + 1)'(query_size);
  assign bump_fits = query_in_range && bump_end <= (BUMP_W + 1)'(DEPTH);
  assign bump_ptr = PTR_W'(bump_q);

  always_comb begin
    own_valid     = 1'b0;
    own_ptr       = '0;
    reserve_valid = 1'b0;
    reserve_ptr   = '0;
    for (int s = 1; s <= SIZES; s++) begin
      if (int'(query_size) == s) begin
        own_valid = head_valid_q[s];
        own_ptr   = head_ptr_q[s];
      end
    end
    for (int s = 1; s < SIZES; s++) begin
      if (int'(query_size) == s) begin
        reserve_valid = reserve_valid_q[s];
        reserve_ptr   = reserve_ptr_q[s];
      end
    end
  end

  // Smallest larger free block
  always_comb begin
    split_valid = 1'b0;
    split_size  = '0;
    split_ptr   = '0;
    for (int s = SIZES; s >= 1; s--) begin
      if (head_valid_q[s] && s > int'(query_size)) begin
        split_valid = 1'b1;
        split_size  = ALLOC_SIZE_W'(s);
        split_ptr   = head_ptr_q[s];
      end
    end
  end

  // Largest missing reserve block that fits
  always_comb begin
    refill_valid = 1'b0;
    refill_size  = '0;
    for (int s = 1; s < SIZES; s++) begin
      if (!reserve_valid_q[s] && s <= int'(query_size)) begin
        refill_valid = 1'b1;
        refill_size  = ALLOC_SIZE_W'(s);
      end
    end
  end

  // List heads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= '0;
      for (int s = 1; s <= SIZES; s++) begin
        head_ptr_q[s] <= '0;
      end
    end else begin
      for (int s = 1; s <= SIZES; s++) begin
        if (int'(update_size) == s) begin
          if (pop_valid) begin
            head_valid_q[s] <= update_link_valid;
            head_ptr_q[s]   <= update_ptr;
          end else if (push_valid) begin
            head_valid_q[s] <= 1'b1;
            head_ptr_q[s]   <= update_ptr;
          end
        end
      end
    end
  end

  // Delete reserve
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_valid_q <= '1;
      for (int s = 1; s < SIZES; s++) begin
        reserve_ptr_q[s] <= reserve_base(s);
      end
    end else begin
      for (int s = 1; s < SIZES; s++) begin
        if (int'(update_size) == s) begin
          if (reserve_take) begin
            reserve_valid_q[s] <= 1'b0;
          end else if (reserve_fill) begin
            reserve_valid_q[s] <= 1'b1;
            reserve_ptr_q[s]   <= update_ptr;
          end
        end
      end
    end
  end

  // Bump pointer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bump_q <= BUMP_W'(RESERVE_WORDS);
    end else if (bump_take) begin
      bump_q <= bump_q + BUMP_W'(update_size);
    end
  end

  // Free words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_words_q <= COUNT_W'(DEPTH);
    end else if (taken_valid || freed_valid) begin
      free_words_q <= free_words_q + (freed_valid ? COUNT_W'(freed_size) : '0)
          - (taken_valid ? COUNT_W'(taken_size) : '0);
    end
  end

  assign free_words = free_words_q;

endmodule
