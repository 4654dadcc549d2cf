// Formal harness proving that no array a lookup in flight can read is set free or handed out again
module brl_free_list_formal
  import brl_pkg::*;
#(
    parameter int ARRAYS = 2,
    parameter int WARM_CLOCKS = 0
) (
    input logic clk,

    input logic                    request_offer,
    input logic [ALLOC_BANK_W-1:0] request_bank,
    input logic [ALLOC_SIZE_W-1:0] request_size,
    input logic                    request_for_delete,

    input logic [        ARRAYS-1:0] commit_offer,
    input logic                      free_offer,
    input logic [$clog2(ARRAYS)-1:0] free_pick,
    input logic                      free_refill
);

  // A lookup reads a parent word in its first clock and can read an array that
  // word points to until its result read.
  localparam int READ_WINDOW = STG_RES_ACC - STG_ROOT_ACC;
  localparam int END_W = ALLOC_PTR_W + 1;
  localparam int OFFSET_W = $clog2(PAGE_GRANULES);

  typedef enum logic [2:0] {
    ARRAY_EMPTY,
    ARRAY_RESERVED,
    ARRAY_LINKED,
    ARRAY_UNLINKED,
    ARRAY_FREED
  } array_state_e;

  logic                                               rst_n;
  logic                                               started_q = 1'b0;

  logic                                               lpmupd_alloc_req_valid;
  alloc_req_t                                         lpmupd_alloc_req;
  logic                                               alloc_lpmupd_req_ready;
  logic                                               alloc_lpmupd_rsp_valid;
  alloc_rsp_t                                         alloc_lpmupd_rsp;
  logic                                               lpmupd_alloc_free_valid;
  alloc_free_t                                        lpmupd_alloc_free;
  logic                                               alloc_lpmupd_free_ready;
  alloc_free_words_t                                  alloc_cmd_free_words;
  alloc_class_t                                       alloc_cmd_largest_class;
  logic                                               alloc_busy;

  logic                                               init_done;
  logic                                               outstanding_q;
  alloc_req_t                                         asked_q;
  array_state_e      [        ARRAYS-1:0]             state_q;
  logic              [        ARRAYS-1:0]             quarantined_q;
  logic              [  ALLOC_BANK_W-1:0]             bank_q                  [ARRAYS];
  logic              [   ALLOC_PTR_W-1:0]             ptr_q                   [ARRAYS];
  logic              [  ALLOC_SIZE_W-1:0]             size_q                  [ARRAYS];
  logic              [        ARRAYS-1:0]             empty;
  logic                                               has_empty;
  logic              [        ARRAYS-1:0]             first_empty;
  logic              [        ARRAYS-1:0]             commit;
  logic                                               lookup_enter;
  logic              [   READ_WINDOW-1:0][ARRAYS-1:0] hold_q;
  logic              [        ARRAYS-1:0]             held;
  logic              [        ARRAYS-1:0]             guarded;
  logic                                               free_accept;
  logic                                               handout;
  logic              [        ARRAYS-1:0]             overlap;
  logic              [        ARRAYS-1:0]             map_frees;
  logic              [ PAGE_GRANULES-1:0]             span_mask               [ARRAYS];
  logic                                               init_seen_q;
  logic              [               7:0]             warm_count_q;
  logic                                               warm;
  logic                                               request_go;
  logic              [  ALLOC_BANK_W-1:0]             request_bank_go;
  logic              [  ALLOC_SIZE_W-1:0]             request_size_go;
  logic                                               request_for_delete_go;
  logic              [        ARRAYS-1:0]             commit_go;
  logic                                               free_go;
  logic              [$clog2(ARRAYS)-1:0]             free_pick_go;
  logic                                               free_refill_go;
  logic              [        ARRAYS-1:0]             freed_again;

  // Reset in the first clock only. The script simulates the allocator's
  // initialization pass and starts the proof from the state after it.
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  brl_alloc u_alloc (.*);

  // Request ready rises when the initialization pass ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_seen_q <= 1'b0;
    end else if (alloc_lpmupd_req_ready) begin
      init_seen_q <= 1'b1;
    end
  end

  assign init_done = init_seen_q;

  // Warm-up
  // With WARM_CLOCKS set, the stand-in first plays a fixed schedule: it
  // reserves one array of the largest node size in bank 0, links it, lets two
  // lookups take it, unlinks it and frees it at once. The script simulates this
  // schedule together with the initialization, so the proof starts with the
  // array in quarantine and held by lookups.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_count_q <= '0;
    end else if (init_done && warm) begin
      warm_count_q <= warm_count_q + 1'b1;
    end
  end

  assign warm = int'(warm_count_q) < WARM_CLOCKS;

  always_comb begin
    if (warm) begin
      request_go            = state_q[0] == ARRAY_EMPTY && !quarantined_q[0];
      request_bank_go       = '0;
      request_size_go       = ALLOC_SIZE_W'(MAX_CHILD_ARRAY);
      request_for_delete_go = 1'b0;
      commit_go             = ARRAYS'(state_q[0] == ARRAY_RESERVED || hold_q[1][0]);
      free_go               = state_q[0] == ARRAY_UNLINKED;
      free_pick_go          = '0;
      free_refill_go        = 1'b0;
    end else begin
      request_go            = request_offer;
      request_bank_go       = request_bank;
      request_size_go       = request_size;
      request_for_delete_go = request_for_delete;
      commit_go             = commit_offer;
      free_go               = free_offer;
      free_pick_go          = free_pick;
      free_refill_go        = free_refill;
    end
  end

  // Route engine stand-in
  // It owns up to ARRAYS arrays. Each is reserved, linked by a commit, unlinked
  // by a later commit and then freed, or freed at once if it was never linked.
  always_comb begin
    for (int i = 0; i < ARRAYS; i++) begin
      empty[i] = state_q[i] == ARRAY_EMPTY;
    end
    has_empty   = empty != '0;
    first_empty = empty & ~(empty - 1'b1);
  end

  assign lpmupd_alloc_req_valid = init_done && request_go && !outstanding_q && has_empty;

  always_comb begin
    lpmupd_alloc_req            = '0;
    lpmupd_alloc_req.bank       = request_bank_go;
    lpmupd_alloc_req.size       = request_size_go;
    lpmupd_alloc_req.for_delete = request_for_delete_go;
  end

  always_comb begin
    if (lpmupd_alloc_req_valid) begin
      assume (int'(request_bank_go) < ALLOC_BANKS);
      assume (request_size_go != '0);
      assume (int'(request_size_go) <= (int'(request_bank_go) == RES_BANK ? MAX_RES_ARRAY
                                                                           : MAX_CHILD_ARRAY));
    end
  end

  // A commit is one parent write, performed in this clock. It may link some
  // reserved arrays and unlink some linked ones at once.
  always_comb begin
    for (int i = 0; i < ARRAYS; i++) begin
      commit[i] = init_done && commit_go[i]
          && (state_q[i] == ARRAY_RESERVED || state_q[i] == ARRAY_LINKED)
          && !(free_go && int'(free_pick_go) == i);
    end
  end

  // Frees go out from the clock after the commit that unlinked the array
  assign lpmupd_alloc_free_valid = init_done && free_go && int'(free_pick_go) < ARRAYS
      && (state_q[free_pick_go] == ARRAY_RESERVED || state_q[free_pick_go] == ARRAY_UNLINKED);

  always_comb begin
    lpmupd_alloc_free            = '0;
    lpmupd_alloc_free.bank       = bank_q[free_pick_go];
    lpmupd_alloc_free.ptr        = ptr_q[free_pick_go];
    lpmupd_alloc_free.size       = size_q[free_pick_go];
    lpmupd_alloc_free.quarantine = state_q[free_pick_go] == ARRAY_UNLINKED;
    lpmupd_alloc_free.refill     = state_q[free_pick_go] == ARRAY_UNLINKED && free_refill_go;
  end

  assign free_accept = lpmupd_alloc_free_valid && alloc_lpmupd_free_ready;
  assign handout = alloc_lpmupd_rsp_valid && alloc_lpmupd_rsp.ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
      state_q       <= '{default: ARRAY_EMPTY};
      quarantined_q <= '0;
    end else begin
      if (lpmupd_alloc_req_valid && alloc_lpmupd_req_ready) begin
        outstanding_q <= 1'b1;
        asked_q       <= lpmupd_alloc_req;
      end else if (alloc_lpmupd_rsp_valid) begin
        outstanding_q <= 1'b0;
      end

      for (int i = 0; i < ARRAYS; i++) begin
        if (handout && first_empty[i]) begin
          state_q[i]       <= ARRAY_RESERVED;
          quarantined_q[i] <= 1'b0;
          bank_q[i]        <= asked_q.bank;
          ptr_q[i]         <= alloc_lpmupd_rsp.ptr;
          size_q[i]        <= asked_q.size;
        end else if (commit[i]) begin
          state_q[i] <= state_q[i] == ARRAY_RESERVED ? ARRAY_LINKED : ARRAY_UNLINKED;
        end else if (free_accept && int'(free_pick_go) == i) begin
          state_q[i]       <= state_q[i] == ARRAY_UNLINKED ? ARRAY_FREED : ARRAY_EMPTY;
          quarantined_q[i] <= state_q[i] == ARRAY_UNLINKED;
        end else if (state_q[i] == ARRAY_FREED && !held[i]) begin
          state_q[i] <= ARRAY_EMPTY;
        end
      end
    end
  end

  // Lookups in flight
  // A lookup enters in every clock and holds every array linked when it read
  // its parent. No lookup reads a parent in the clock of a commit, because the
  // commit write holds the slot.
  assign lookup_enter = init_done && commit == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else begin
      hold_q[0] <= '0;
      for (int i = 0; i < ARRAYS; i++) begin
        hold_q[0][i] <= lookup_enter && state_q[i] == ARRAY_LINKED;
      end
      for (int stage = 1; stage < READ_WINDOW; stage++) begin
        hold_q[stage] <= hold_q[stage-1];
      end
    end
  end

  always_comb begin
    held = '0;
    for (int stage = 0; stage < READ_WINDOW; stage++) begin
      held |= hold_q[stage];
    end
  end

  // Guarded arrays: owned by the engine, or still readable by a lookup
  always_comb begin
    for (int i = 0; i < ARRAYS; i++) begin
      guarded[i] = state_q[i] == ARRAY_RESERVED || state_q[i] == ARRAY_LINKED
          || state_q[i] == ARRAY_UNLINKED || (state_q[i] == ARRAY_FREED && held[i]);
    end
  end

  // Hand-outs and free-map writes that touch a tracked array
  function automatic logic spans_meet(
      input logic [ALLOC_PTR_W-1:0] first_ptr, input logic [ALLOC_SIZE_W-1:0] first_size,
      input logic [ALLOC_PTR_W-1:0] second_ptr, input logic [ALLOC_SIZE_W-1:0] second_size);
    return END_W'(first_ptr) < END_W'(second_ptr) + END_W'(second_size)
        && END_W'(second_ptr) < END_W'(first_ptr) + END_W'(first_size);
  endfunction

  function automatic logic [ALLOC_PTR_W-1:0] first_page(input logic [ALLOC_BANK_W-1:0] bank);
    int pages;
    pages = 0;
    for (int b = 0; b < ALLOC_BANKS; b++) begin
      if (b < int'(bank)) begin
        pages += (b == RES_BANK ? RES_WORDS * RES_LANES : LEVEL_DEPTH[b]) / PAGE_GRANULES;
      end
    end
    return ALLOC_PTR_W'(pages);
  endfunction

  always_comb begin
    for (int i = 0; i < ARRAYS; i++) begin
      overlap[i] = handout && asked_q.bank == bank_q[i] &&
          spans_meet(alloc_lpmupd_rsp.ptr, asked_q.size, ptr_q[i], size_q[i]);
      span_mask[i] = PAGE_GRANULES'((64'(1) << size_q[i]) - 1'b1) << ptr_q[i][OFFSET_W-1:0];
      map_frees[i] = u_alloc.map_en && u_alloc.map_we
          && ALLOC_PTR_W'(u_alloc.map_addr) == first_page(bank_q[i]) + (ptr_q[i] >> OFFSET_W) &&
          (u_alloc.map_wdata.free_map & span_mask[i]) != '0;
    end
  end

  always_comb begin
    if (init_done) begin
      for (int i = 0; i < ARRAYS; i++) begin
        assert (!(guarded[i] && overlap[i]));
        assert (!(guarded[i] && map_frees[i]));
      end
      if (handout) begin
        assert (int'(alloc_lpmupd_rsp.ptr[OFFSET_W-1:0]) + int'(asked_q.size) <= PAGE_GRANULES);
      end
    end
  end

  // Reach: a quarantined array is handed out again within the depth
  always_comb begin
    for (int i = 0; i < ARRAYS; i++) begin
      freed_again[i] = state_q[i] == ARRAY_EMPTY && quarantined_q[i] && overlap[i];
    end
  end

  always_comb begin
    if (init_done) begin
      cover (freed_again != '0);
    end
  end

endmodule
