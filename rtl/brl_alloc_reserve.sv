// Delete reserve of every bank, one block of each size below the largest. After
// reset we step through every bank and size once, writing each block into the
// table and handing the sequencer the map words of the reserve pages. A delete
// later takes its block here, and the refill puts back the front of the array
// that the delete freed.
module brl_alloc_reserve
  import brl_pkg::*;
#(
    localparam int OFFSET_W = $clog2(PAGE_GRANULES),
    localparam int TABLE_AW = $clog2(ALLOC_BANKS * PAGE_GRANULES)
) (
    input logic clk,
    input logic rst_n,

    // Initialization pass
    input  logic                     init,
    output logic [ ALLOC_BANK_W-1:0] init_bank_q,
    output logic [     OFFSET_W-1:0] init_index_q,
    output logic                     init_map_write,
    output logic [     OFFSET_W-1:0] init_longest_position,
    output logic [PAGE_GRANULES-1:0] init_free_map,
    output logic                     init_link,
    output logic [     OFFSET_W-1:0] init_class,

    // Sequencer steps
    input logic [ALLOC_BANK_W-1:0] bank,
    input logic [ALLOC_SIZE_W-1:0] size,
    input logic                    take_read,
    input logic                    take,
    input logic                    refill_read,
    input logic                    refill,
    input logic [ ALLOC_PTR_W-1:0] refill_ptr,

    output logic                   reserve_valid,
    output logic [ALLOC_PTR_W-1:0] reserve_ptr
);

  typedef int layout_t[PAGE_GRANULES];

  typedef struct packed {
    logic                   valid;
    logic [ALLOC_PTR_W-1:0] ptr;
  } reserve_t;

  // Blocks go largest first into the first page with room, which packs sizes
  // 1 to 15 and 1 to 29 with only the last page short.
  function automatic layout_t reserve_layout(input int sizes);
    layout_t offset;
    int      used   [PAGE_GRANULES];
    logic    placed;
    for (int p = 0; p < PAGE_GRANULES; p++) begin
      offset[p] = 0;
      used[p]   = 0;
    end
    for (int s = sizes - 1; s >= 1; s--) begin
      placed = 1'b0;
      for (int p = 0; p < PAGE_GRANULES; p++) begin
        if (!placed && used[p] + s <= PAGE_GRANULES) begin
          offset[s-1] = p * PAGE_GRANULES + used[p];
          used[p] += s;
          placed = 1'b1;
        end
      end
    end
    return offset;
  endfunction

  function automatic int reserve_end(input int sizes);
    layout_t offset;
    int      last;
    offset = reserve_layout(sizes);
    last   = 0;
    for (int s = 1; s < sizes; s++) begin
      if (offset[s-1] + s > last) begin
        last = offset[s-1] + s;
      end
    end
    return last;
  endfunction

  localparam layout_t NODE_LAYOUT = reserve_layout(MAX_CHILD_ARRAY);
  localparam layout_t RES_LAYOUT = reserve_layout(MAX_RES_ARRAY);
  localparam int NODE_RESERVE = MAX_CHILD_ARRAY * (MAX_CHILD_ARRAY - 1) / 2;
  localparam int RES_RESERVE = MAX_RES_ARRAY * (MAX_RES_ARRAY - 1) / 2;
  localparam int NODE_RESERVE_PAGES = (NODE_RESERVE + PAGE_GRANULES - 1) / PAGE_GRANULES;
  localparam int RES_RESERVE_PAGES = (RES_RESERVE + PAGE_GRANULES - 1) / PAGE_GRANULES;
  localparam int NODE_TAIL = NODE_RESERVE - (NODE_RESERVE_PAGES - 1) * PAGE_GRANULES;
  localparam int RES_TAIL = RES_RESERVE - (RES_RESERVE_PAGES - 1) * PAGE_GRANULES;

  // Layout checks
  if (reserve_end(
          MAX_CHILD_ARRAY
      ) != NODE_RESERVE || reserve_end(
          MAX_RES_ARRAY
      ) != RES_RESERVE) begin : g_layout_check
    $error("the delete reserve must pack with only its last page short");
  end

  for (genvar b = 0; b < ALLOC_BANKS; b++) begin : g_bank_check
    localparam int BANK_GRANULES = b == RES_BANK ? RES_WORDS * RES_LANES : LEVEL_DEPTH[b%NUM_LEVELS];
    localparam int BANK_PAGES = BANK_GRANULES / PAGE_GRANULES;
    localparam int RESERVE_PAGES = b == RES_BANK ? RES_RESERVE_PAGES : NODE_RESERVE_PAGES;

    if (BANK_PAGES <= RESERVE_PAGES) begin : g_small
      $error("a bank must hold its delete reserve and one more page");
    end
  end

  logic                    init_result_bank;
  logic                    init_last;
  logic                    table_en;
  logic                    table_we;
  logic     [TABLE_AW-1:0] table_addr;
  reserve_t                table_wdata;
  reserve_t                table_rdata;

  function automatic logic [TABLE_AW-1:0] entry_addr(input logic [ALLOC_BANK_W-1:0] bank_index,
                                                     input logic [OFFSET_W-1:0] index);
    return TABLE_AW'(bank_index) * TABLE_AW'(PAGE_GRANULES) + TABLE_AW'(index);
  endfunction

  // Reserve pages
  assign init_result_bank = init_bank_q == ALLOC_BANK_W'(RES_BANK);
  assign init_last = int'(init_index_q)
      == (init_result_bank ? RES_RESERVE_PAGES : NODE_RESERVE_PAGES) - 1;
  assign init_map_write = int'(init_index_q)
      < (init_result_bank ? RES_RESERVE_PAGES : NODE_RESERVE_PAGES);
  assign init_longest_position = OFFSET_W'(init_result_bank ? RES_TAIL : NODE_TAIL);
  assign init_free_map = init_last
      ? {PAGE_GRANULES{1'b1}} << (init_result_bank ? RES_TAIL : NODE_TAIL) : '0;

  // Short last page onto its list
  assign init_link = init_last && (init_result_bank ? RES_TAIL : NODE_TAIL) != PAGE_GRANULES;
  assign init_class = OFFSET_W'(PAGE_GRANULES - 1 - (init_result_bank ? RES_TAIL : NODE_TAIL));

  // Initialization step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_bank_q  <= '0;
      init_index_q <= '0;
    end else if (init) begin
      init_index_q <= init_index_q + 1'b1;
      if (init_index_q == '1) begin
        init_bank_q <= init_bank_q + 1'b1;
      end
    end
  end

  // Table port
  // A take clears the block it read. A refill puts the front of the freed
  // array back as the block one size down, unless that block is there.
  always_comb begin
    table_en    = 1'b0;
    table_we    = 1'b0;
    table_addr  = entry_addr(bank, size[OFFSET_W-1:0] - 1'b1);
    table_wdata = '0;
    if (init) begin
      table_en = 1'b1;
      table_we = 1'b1;
      table_addr = entry_addr(init_bank_q, init_index_q);
      table_wdata.valid = int'(init_index_q) + 1
          < (init_result_bank ? MAX_RES_ARRAY : MAX_CHILD_ARRAY);
      table_wdata.ptr = ALLOC_PTR_W'(init_result_bank ? RES_LAYOUT[init_index_q]
                                                      : NODE_LAYOUT[init_index_q]);
    end else if (take_read) begin
      table_en = 1'b1;
    end else if (take) begin
      table_en = table_rdata.valid;
      table_we = table_rdata.valid;
    end else if (refill_read) begin
      table_en   = 1'b1;
      table_addr = entry_addr(bank, size[OFFSET_W-1:0] - OFFSET_W'(2));
    end else if (refill) begin
      table_en    = !table_rdata.valid;
      table_we    = 1'b1;
      table_addr  = entry_addr(bank, size[OFFSET_W-1:0] - OFFSET_W'(2));
      table_wdata = '{valid: 1'b1, ptr: refill_ptr};
    end
  end

  brl_ram_1rw #(
      .DEPTH(ALLOC_BANKS * PAGE_GRANULES),
      .WIDTH($bits(reserve_t))
  ) u_table_ram (
      .clk  (clk),
      .en   (table_en),
      .we   (table_we),
      .addr (table_addr),
      .wdata(table_wdata),
      .rdata(table_rdata)
  );

  assign reserve_valid = table_rdata.valid;
  assign reserve_ptr   = table_rdata.ptr;

endmodule
