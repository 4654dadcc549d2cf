// Allocator client of brl_lpm_upd. We ask for the arrays of a command one
// bank at a time, keep the pointer of each bank, and later hand back either the
// old arrays after the commit or, after an out-of-memory answer, every array
// that was reserved but never linked.
module brl_lpm_reserve
  import brl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Path addresses from the walk
    input logic                  walk_node_valid,
    input logic [           3:0] walk_node_level,
    input logic [NODE_PTR_W-1:0] walk_node_addr,

    // Reservations of one command
    input  logic                                     reserve_load,
    input  logic [ ALLOC_BANKS-1:0]                  reserve_need,
    input  logic                                     reserve_run,
    input  logic                                     reserve_for_delete,
    input  logic                                     copy_en,
    input  logic [ALLOC_BANK_W-1:0]                  copy_bank,
    input  logic [ALLOC_SIZE_W-1:0]                  copy_size,
    output logic                                     reserve_settled,
    output logic                                     reserve_failed,
    output logic [ ALLOC_BANKS-1:0][ALLOC_PTR_W-1:0] reserve_ptr,
    output logic [ ALLOC_PTR_W-1:0]                  reserve_copy_ptr,

    // Frees of one command
    input  logic                    free_load,
    input  logic [ ALLOC_BANKS-1:0] free_need,
    input  logic                    undo_load,
    input  logic                    free_run,
    input  logic                    undo_run,
    output logic [ALLOC_BANK_W-1:0] free_bank,
    input  logic                    free_path,
    input  logic [ ALLOC_PTR_W-1:0] free_ptr,
    input  logic [ALLOC_SIZE_W-1:0] free_size,
    input  logic                    free_refill,
    output logic                    free_settled,

    // Allocator ports
    output logic        lpmupd_alloc_req_valid,
    output alloc_req_t  lpmupd_alloc_req,
    input  logic        alloc_lpmupd_req_ready,
    input  logic        alloc_lpmupd_rsp_valid,
    input  alloc_rsp_t  alloc_lpmupd_rsp,
    output logic        lpmupd_alloc_free_valid,
    output alloc_free_t lpmupd_alloc_free,
    input  logic        alloc_lpmupd_free_ready
);

  function automatic logic [ALLOC_BANK_W-1:0] lowest_bank(input logic [ALLOC_BANKS-1:0] banks);
    for (int b = 0; b < ALLOC_BANKS; b++) begin
      if (banks[b]) begin
        return ALLOC_BANK_W'(b);
      end
    end
    return '0;
  endfunction

  // Only the copied array has a size other than one
  function automatic logic [ALLOC_SIZE_W-1:0] array_size(input logic [ALLOC_BANK_W-1:0] bank);
    return (copy_en && bank == copy_bank) ? copy_size : ALLOC_SIZE_W'(1);
  endfunction

  // Pointer of one bank
  function automatic logic [ALLOC_PTR_W-1:0] bank_ptr(
      input logic [ALLOC_BANKS-1:0][ALLOC_PTR_W-1:0] ptrs, input logic [ALLOC_BANK_W-1:0] bank);
    logic [ALLOC_PTR_W-1:0] ptr;
    ptr = '0;
    for (int b = 0; b < ALLOC_BANKS; b++) begin
      ptr = ptr | (ptrs[b] & {ALLOC_PTR_W{bank == ALLOC_BANK_W'(b)}});
    end
    return ptr;
  endfunction

  // Allocation requests
  logic       [ ALLOC_BANKS-1:0]                  pending_q;
  logic       [ ALLOC_BANKS-1:0]                  issued_q;
  logic       [ ALLOC_BANKS-1:0]                  granted_q;
  logic                                           failed_q;
  logic                                           req_valid_q;
  alloc_req_t                                     req_q;
  logic                                           req_load;
  logic       [ALLOC_BANK_W-1:0]                  req_bank;
  logic       [ALLOC_BANK_W-1:0]                  response_bank;
  logic       [ ALLOC_BANKS-1:0]                  issued_next;
  logic       [ ALLOC_BANKS-1:0][ALLOC_PTR_W-1:0] ptr_q;

  assign req_bank = lowest_bank(pending_q);
  assign response_bank = lowest_bank(issued_q);
  assign req_load = reserve_run && !failed_q && (pending_q != '0) &&
      (!req_valid_q || alloc_lpmupd_req_ready);

  assign reserve_settled = (pending_q == '0 || failed_q) && (issued_q == '0) && !req_valid_q;
  assign reserve_failed = failed_q;
  assign reserve_ptr = ptr_q;
  assign reserve_copy_ptr = bank_ptr(ptr_q, copy_bank);

  // Requests in flight
  always_comb begin
    issued_next = issued_q;
    if (alloc_lpmupd_rsp_valid) begin
      issued_next[response_bank] = 1'b0;
    end
    if (req_load) begin
      issued_next[req_bank] = 1'b1;
    end
  end

  assign lpmupd_alloc_req_valid = req_valid_q;
  assign lpmupd_alloc_req = req_q;

  // Request state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q   <= '0;
      issued_q    <= '0;
      granted_q   <= '0;
      failed_q    <= 1'b0;
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else begin
      issued_q <= issued_next;

      if (reserve_load) begin
        pending_q <= reserve_need;
        granted_q <= '0;
        failed_q  <= 1'b0;
      end else begin
        if (req_load) begin
          pending_q[req_bank] <= 1'b0;
        end
        if (alloc_lpmupd_rsp_valid && alloc_lpmupd_rsp.ok) begin
          granted_q[response_bank] <= 1'b1;
        end
        if (alloc_lpmupd_rsp_valid && !alloc_lpmupd_rsp.ok) begin
          failed_q <= 1'b1;
        end
      end

      if (req_load) begin
        req_valid_q      <= 1'b1;
        req_q.bank       <= req_bank;
        req_q.size       <= array_size(req_bank);
        req_q.for_delete <= reserve_for_delete;
      end else if (alloc_lpmupd_req_ready) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  // A node bank's pointer holds the walk's path address until the bank gets a
  // new array, which is how a collapse finds the single words it frees.
  always_ff @(posedge clk) begin
    if (walk_node_valid) begin
      ptr_q[walk_node_level] <= ALLOC_PTR_W'(walk_node_addr);
    end
    if (alloc_lpmupd_rsp_valid) begin
      ptr_q[response_bank] <= alloc_lpmupd_rsp.ptr;
    end
  end

  // Frees by bank
  logic        [ALLOC_BANKS-1:0] free_pending_q;
  logic                          free_valid_q;
  alloc_free_t                   free_q;
  logic                          free_take;
  logic        [ALLOC_PTR_W-1:0] free_bank_ptr;

  assign free_bank = lowest_bank(free_pending_q);
  assign free_bank_ptr = bank_ptr(ptr_q, free_bank);
  assign free_take = (free_run || undo_run) && (free_pending_q != '0) &&
      (!free_valid_q || alloc_lpmupd_free_ready);
  assign free_settled = (free_pending_q == '0) && !free_valid_q;

  assign lpmupd_alloc_free_valid = free_valid_q;
  assign lpmupd_alloc_free = free_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_pending_q <= '0;
      free_valid_q   <= 1'b0;
      free_q         <= '0;
    end else begin
      if (undo_load) begin
        free_pending_q <= granted_q;
      end else if (free_load) begin
        free_pending_q <= free_need;
      end else if (free_take) begin
        free_pending_q[free_bank] <= 1'b0;
      end

      if (free_take) begin
        free_valid_q <= 1'b1;
        free_q.bank  <= free_bank;
        if (undo_run) begin
          free_q.ptr        <= free_bank_ptr;
          free_q.size       <= array_size(free_bank);
          free_q.quarantine <= 1'b0;
          free_q.refill     <= 1'b0;
        end else begin
          free_q.ptr        <= free_path ? free_bank_ptr : free_ptr;
          free_q.size       <= free_size;
          free_q.quarantine <= 1'b1;
          free_q.refill     <= free_refill;
        end
      end else if (alloc_lpmupd_free_ready) begin
        free_valid_q <= 1'b0;
      end
    end
  end

endmodule
