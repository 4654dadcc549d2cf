// Class lists, fresh pages and free counts of every allocator bank
module brl_alloc_bank
  import brl_pkg::*;
#(
    parameter  int NODE_FIRST_FRESH = 4,
    parameter  int RES_FIRST_FRESH  = 14,
    localparam int OFFSET_W         = $clog2(PAGE_GRANULES),
    localparam int FRESH_W          = ALLOC_PTR_W - OFFSET_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Bank under work
    input  logic [ ALLOC_BANK_W-1:0] bank,
    input  logic                     class_set,
    input  logic                     class_clear,
    input  logic [     OFFSET_W-1:0] class_index,
    input  logic                     fresh_take,
    output logic [PAGE_GRANULES-1:0] class_nonempty,
    output logic [      FRESH_W-1:0] fresh,
    output logic                     fresh_left,

    // Free count events
    input logic                    take_valid,
    input logic [ALLOC_BANK_W-1:0] take_bank,
    input logic [ALLOC_SIZE_W-1:0] take_size,
    input logic                    give_valid,
    input logic [ALLOC_BANK_W-1:0] give_bank,
    input logic [ALLOC_SIZE_W-1:0] give_size,

    output alloc_free_words_t alloc_cmd_free_words,
    output alloc_class_t      alloc_cmd_largest_class
);

  localparam int FREE_W = ALLOC_PTR_W + 1;

  function automatic int bank_granules(input int bank_index);
    return bank_index == RES_BANK ? RES_WORDS * RES_LANES : LEVEL_DEPTH[bank_index%NUM_LEVELS];
  endfunction

  logic [PAGE_GRANULES-1:0] class_nonempty_q    [ALLOC_BANKS];
  logic [      CLASS_W-1:0] largest_q           [ALLOC_BANKS];
  logic [      FRESH_W-1:0] fresh_pages         [ALLOC_BANKS];
  logic [       FREE_W-1:0] free_counts         [ALLOC_BANKS];
  logic [PAGE_GRANULES-1:0] class_nonempty_next;
  logic [      FRESH_W-1:0] fresh_end;
  logic [      FRESH_W-1:0] fresh_next;
  logic [      CLASS_W-1:0] largest_next;

  // Bank under work
  always_comb begin
    class_nonempty = '0;
    fresh          = '0;
    fresh_end      = '0;
    for (int b = 0; b < ALLOC_BANKS; b++) begin
      if (int'(bank) == b) begin
        class_nonempty = class_nonempty_q[b];
        fresh          = fresh_pages[b];
        fresh_end      = FRESH_W'(bank_granules(b) / PAGE_GRANULES);
      end
    end
  end

  assign fresh_left = fresh != fresh_end;
  assign fresh_next = fresh + FRESH_W'(fresh_take);

  // Next lists and largest class
  always_comb begin
    class_nonempty_next = class_nonempty;
    if (class_set) begin
      class_nonempty_next[class_index] = 1'b1;
    end
    if (class_clear) begin
      class_nonempty_next[class_index] = 1'b0;
    end
    largest_next = '0;
    for (int i = 0; i < PAGE_GRANULES; i++) begin
      if (class_nonempty_next[i]) begin
        largest_next = CLASS_W'(i + 1);
      end
    end
    if (fresh_next != fresh_end) begin
      largest_next = CLASS_W'(PAGE_GRANULES);
    end
  end

  // Bank registers
  for (genvar b = 0; b < ALLOC_BANKS; b++) begin : g_class
    localparam int BANK_FRESH_W = $clog2(bank_granules(b) / PAGE_GRANULES + 1);

    logic [BANK_FRESH_W-1:0] bank_fresh_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        class_nonempty_q[b] <= '0;
        bank_fresh_q        <= BANK_FRESH_W'(b == RES_BANK ? RES_FIRST_FRESH : NODE_FIRST_FRESH);
        largest_q[b]        <= CLASS_W'(PAGE_GRANULES);
      end else if (int'(bank) == b && (class_set || class_clear || fresh_take)) begin
        class_nonempty_q[b] <= class_nonempty_next;
        bank_fresh_q        <= BANK_FRESH_W'(fresh_next);
        largest_q[b]        <= largest_next;
      end
    end

    assign fresh_pages[b] = FRESH_W'(bank_fresh_q);
    assign alloc_cmd_largest_class[b] = largest_q[b];
  end

  // Free granules
  // A take and a give never meet in one clock, because the allocator drops
  // free ready while its response updates a count.
  logic [ALLOC_BANK_W-1:0] count_bank;
  logic [      FREE_W-1:0] count_now;
  logic [      FREE_W-1:0] count_next;

  assign count_bank = take_valid ? take_bank : give_bank;

  always_comb begin
    count_now = '0;
    for (int b = 0; b < ALLOC_BANKS; b++) begin
      if (int'(count_bank) == b) begin
        count_now = free_counts[b];
      end
    end
    count_next = take_valid ? count_now - FREE_W'(take_size) : count_now + FREE_W'(give_size);
  end

  for (genvar b = 0; b < ALLOC_BANKS; b++) begin : g_count
    localparam int BANK_FREE_W = $clog2(bank_granules(b) + 1);

    logic [BANK_FREE_W-1:0] bank_free_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_free_q <= BANK_FREE_W'(bank_granules(b));
      end else if ((take_valid || give_valid) && int'(count_bank) == b) begin
        bank_free_q <= BANK_FREE_W'(count_next);
      end
    end

    assign free_counts[b] = FREE_W'(bank_free_q);
    assign alloc_cmd_free_words[b] = COUNT_W'(bank_free_q);
  end

endmodule
