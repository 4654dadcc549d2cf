// Assertions for brl_alloc, bound into every instance
module brl_alloc_chk
  import brl_pkg::*;
#(
    parameter  int PAGE_W   = 11,
    localparam int OFFSET_W = $clog2(PAGE_GRANULES)
) (
    input logic clk,
    input logic rst_n,

    input logic       lpmupd_alloc_req_valid,
    input alloc_req_t lpmupd_alloc_req,
    input logic       alloc_lpmupd_req_ready,
    input logic       alloc_lpmupd_rsp_valid,
    input alloc_rsp_t alloc_lpmupd_rsp,

    input logic        lpmupd_alloc_free_valid,
    input alloc_free_t lpmupd_alloc_free,
    input logic        alloc_lpmupd_free_ready,

    input alloc_free_words_t alloc_cmd_free_words,
    input alloc_class_t      alloc_cmd_largest_class,

    // Map writes and list moves
    input logic                     map_write,
    input logic [       PAGE_W-1:0] map_page,
    input logic [PAGE_GRANULES-1:0] map_free,
    input logic [     OFFSET_W-1:0] map_longest_position,
    input logic                     link_write,
    input logic [       PAGE_W-1:0] link_page,
    input logic [      CLASS_W-1:0] link_class,
    input logic                     unlink,
    input logic [       PAGE_W-1:0] work_page,
    input logic                     head_taken,
    input logic [      CLASS_W-1:0] head_class,
    input logic                     release_classed,
    input logic [      CLASS_W-1:0] release_class,

    // Release steps
    input logic                     release_mask,
    input logic [     OFFSET_W-1:0] release_position,
    input logic [ ALLOC_SIZE_W-1:0] release_size,
    input logic [PAGE_GRANULES-1:0] release_map,
    input logic                     page_whole,
    input logic                     waiting,
    input logic                     reserve_taken,
    input logic                     reserve_refilled
);

  // Granule states
  // Free and reserve granules have no entry in the shadow.
  localparam int GRANULE_HANDED = 0;
  localparam int GRANULE_QUARANTINED = 1;

  typedef struct {
    int     state;
    longint since;
  } granule_t;

  logic                           req_accept;
  logic                           free_accept;
  logic                           outstanding_q;
  alloc_req_t                     outstanding_req_q;

  longint                         cycle_q;
  granule_t                       granule_q              [longint];
  int                             handed_q               [ALLOC_BANKS];
  logic       [PAGE_GRANULES-1:0] page_map_q             [longint];
  int                             page_class_q           [longint];

  logic                           handed_twice_q;
  logic                           handed_early_q;
  logic                           freed_unowned_q;
  logic                           free_while_owned_q;
  logic                           released_early_q;
  logic                           position_not_longest_q;
  logic                           link_class_wrong_q;
  logic                           head_class_wrong_q;
  logic                           release_class_wrong_q;

  assign req_accept  = lpmupd_alloc_req_valid && alloc_lpmupd_req_ready;
  assign free_accept = lpmupd_alloc_free_valid && alloc_lpmupd_free_ready;

  function automatic int bank_granules(input int bank);
    return bank == RES_BANK ? RES_WORDS * RES_LANES : LEVEL_DEPTH[bank%NUM_LEVELS];
  endfunction

  function automatic int max_size(input int bank);
    return bank == RES_BANK ? MAX_RES_ARRAY : MAX_CHILD_ARRAY;
  endfunction

  function automatic longint granule_key(input int bank, input longint ptr);
    return (longint'(bank) << 32) | ptr;
  endfunction

  // First granule of a page
  function automatic longint page_granule(input longint page);
    longint first;
    first = 0;
    for (int b = 0; b < ALLOC_BANKS; b++) begin
      longint pages;
      pages = longint'(bank_granules(b)) / longint'(PAGE_GRANULES);
      if (page >= first && page < first + pages) begin
        return granule_key(b, (page - first) * PAGE_GRANULES);
      end
      first += pages;
    end
    return -1;
  endfunction

  function automatic int run_at(input logic [PAGE_GRANULES-1:0] map, input int position);
    int length;
    length = 0;
    while (position + length < PAGE_GRANULES && map[position+length]) length++;
    return length;
  endfunction

  function automatic int longest_run(input logic [PAGE_GRANULES-1:0] map);
    int best;
    best = 0;
    for (int position = 0; position < PAGE_GRANULES; position++) begin
      if (run_at(map, position) > best) best = run_at(map, position);
    end
    return best;
  endfunction

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Request and response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q     <= 1'b0;
      outstanding_req_q <= '0;
    end else if (req_accept) begin
      outstanding_q     <= 1'b1;
      outstanding_req_q <= lpmupd_alloc_req;
    end else if (alloc_lpmupd_rsp_valid) begin
      outstanding_q <= 1'b0;
    end
  end

  req_held :
  assert property (lpmupd_alloc_req_valid && !alloc_lpmupd_req_ready |=>
      lpmupd_alloc_req_valid && $stable(
      lpmupd_alloc_req
  ));
  req_in_range :
  assert property (lpmupd_alloc_req_valid |-> int'(lpmupd_alloc_req.bank) < ALLOC_BANKS
      && lpmupd_alloc_req.size != '0
      && int'(lpmupd_alloc_req.size) <= max_size(
      int'(lpmupd_alloc_req.bank)
  ));
  one_request_at_a_time :
  assert property (req_accept |-> !outstanding_q || alloc_lpmupd_rsp_valid);
  response_for_request :
  assert property (alloc_lpmupd_rsp_valid |-> outstanding_q);
  response_in_bank :
  assert property (alloc_lpmupd_rsp_valid && alloc_lpmupd_rsp.ok |->
      64'(alloc_lpmupd_rsp.ptr) + 64'(outstanding_req_q.size)
      <= 64'(bank_granules(
      int'(outstanding_req_q.bank)
  )));
  response_in_page :
  assert property (alloc_lpmupd_rsp_valid && alloc_lpmupd_rsp.ok |->
      int'(alloc_lpmupd_rsp.ptr[OFFSET_W-1:0]) + int'(outstanding_req_q.size) <= PAGE_GRANULES);
  delete_never_out_of_memory :
  assert property (alloc_lpmupd_rsp_valid && outstanding_req_q.for_delete |-> alloc_lpmupd_rsp.ok);

  // Free requests
  free_held :
  assert property (lpmupd_alloc_free_valid && !alloc_lpmupd_free_ready |=>
      lpmupd_alloc_free_valid && $stable(
      lpmupd_alloc_free
  ));
  free_in_range :
  assert property (lpmupd_alloc_free_valid |-> int'(lpmupd_alloc_free.bank) < ALLOC_BANKS
      && lpmupd_alloc_free.size != '0
      && int'(lpmupd_alloc_free.size) <= max_size(
      int'(lpmupd_alloc_free.bank)
  ));
  free_in_page :
  assert property (lpmupd_alloc_free_valid |->
      int'(lpmupd_alloc_free.ptr[OFFSET_W-1:0]) + int'(lpmupd_alloc_free.size) <= PAGE_GRANULES);

  // Shadow ownership, maps and classes
  // The checks of one clock raise a flag that the properties below see in the
  // next clock. The shadows take blocking writes, because one clock may touch
  // a granule twice.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q                <= 0;
      handed_twice_q         <= 1'b0;
      handed_early_q         <= 1'b0;
      freed_unowned_q        <= 1'b0;
      free_while_owned_q     <= 1'b0;
      released_early_q       <= 1'b0;
      position_not_longest_q <= 1'b0;
      link_class_wrong_q     <= 1'b0;
      head_class_wrong_q     <= 1'b0;
      release_class_wrong_q  <= 1'b0;
      granule_q.delete();
      page_map_q.delete();
      page_class_q.delete();
      for (int b = 0; b < ALLOC_BANKS; b++) begin
        handed_q[b] <= 0;
      end
    end else begin
      cycle_q                <= cycle_q + 1;
      handed_twice_q         <= 1'b0;
      handed_early_q         <= 1'b0;
      freed_unowned_q        <= 1'b0;
      free_while_owned_q     <= 1'b0;
      released_early_q       <= 1'b0;
      position_not_longest_q <= 1'b0;
      link_class_wrong_q     <= 1'b0;
      head_class_wrong_q     <= 1'b0;
      release_class_wrong_q  <= 1'b0;

      // Map writes
      // A granule written free must belong to no handed-out array, and a
      // quarantined one must have waited out its quarantine.
      if (map_write) begin
        longint first;
        first = page_granule(longint'(map_page));
        for (int g = 0; g < PAGE_GRANULES; g++) begin
          longint key;
          key = first + longint'(g);
          if (map_free[g] && granule_q.exists(key)) begin
            if (granule_q[key].state == GRANULE_HANDED) begin
              free_while_owned_q <= 1'b1;
            end else if (cycle_q - granule_q[key].since < longint'(QUARANTINE_CLOCKS)) begin
              released_early_q <= 1'b1;
            end
            granule_q.delete(key);
          end
        end
        if (run_at(map_free, int'(map_longest_position)) != longest_run(map_free)) begin
          position_not_longest_q <= 1'b1;
        end
        page_map_q[longint'(map_page)] = map_free;
      end

      // Page classes on list moves
      if (unlink) begin
        page_class_q[longint'(work_page)] = 0;
      end
      if (link_write) begin
        if (!page_map_q.exists(
                longint'(link_page)
            ) || longest_run(
                page_map_q[longint'(link_page)]
            ) != int'(link_class)) begin
          link_class_wrong_q <= 1'b1;
        end
        page_class_q[longint'(link_page)] = int'(link_class);
      end
      if (head_taken) begin
        if (!page_class_q.exists(
                longint'(work_page)
            ) || page_class_q[longint'(work_page)] != int'(head_class) || longest_run(
                page_map_q[longint'(work_page)]
            ) != int'(head_class)) begin
          head_class_wrong_q <= 1'b1;
        end
      end
      if (release_classed) begin
        if (longest_run(
                page_map_q[longint'(work_page)]
            ) != int'(release_class) || (page_class_q.exists(
                longint'(work_page)
            ) ? page_class_q[longint'(work_page)] : 0) != int'(release_class)) begin
          release_class_wrong_q <= 1'b1;
        end
      end

      // Handed out
      if (alloc_lpmupd_rsp_valid && alloc_lpmupd_rsp.ok) begin
        int bank;
        bank = int'(outstanding_req_q.bank);
        for (int g = 0; g < int'(outstanding_req_q.size); g++) begin
          longint key;
          key = granule_key(bank, longint'(alloc_lpmupd_rsp.ptr) + longint'(g));
          if (granule_q.exists(key)) begin
            if (granule_q[key].state == GRANULE_HANDED) begin
              handed_twice_q <= 1'b1;
            end else if (cycle_q - granule_q[key].since < longint'(QUARANTINE_CLOCKS)) begin
              handed_early_q <= 1'b1;
            end
          end
          granule_q[key] = '{state: GRANULE_HANDED, since: cycle_q};
        end
        handed_q[bank] <= handed_q[bank] + int'(outstanding_req_q.size);
      end

      // Freed, into quarantine or straight back
      if (free_accept) begin
        int bank;
        bank = int'(lpmupd_alloc_free.bank);
        for (int g = 0; g < int'(lpmupd_alloc_free.size); g++) begin
          longint key;
          key = granule_key(bank, longint'(lpmupd_alloc_free.ptr) + longint'(g));
          if (!granule_q.exists(key) || granule_q[key].state != GRANULE_HANDED) begin
            freed_unowned_q <= 1'b1;
          end
          granule_q[key] = '{
              state: GRANULE_QUARANTINED,
              since: lpmupd_alloc_free.quarantine ? cycle_q : cycle_q - longint'(QUARANTINE_CLOCKS)
          };
        end
        if (alloc_lpmupd_rsp_valid && alloc_lpmupd_rsp.ok && int'(outstanding_req_q.bank) == bank)
        begin
          handed_q[bank] <= handed_q[bank] + int'(outstanding_req_q.size)
              - int'(lpmupd_alloc_free.size);
        end else begin
          handed_q[bank] <= handed_q[bank] - int'(lpmupd_alloc_free.size);
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Ownership and quarantine
  no_granule_handed_twice :
  assert property (!handed_twice_q);
  quarantine_before_reuse :
  assert property (!handed_early_q);
  free_of_handed_array :
  assert property (!freed_unowned_q);
  free_granule_not_owned :
  assert property (!free_while_owned_q);
  release_after_quarantine :
  assert property (!released_early_q);

  // Page classes
  map_keeps_longest_start :
  assert property (!position_not_longest_q);
  link_class_is_longest_run :
  assert property (!link_class_wrong_q);
  head_page_in_its_class :
  assert property (!head_class_wrong_q);
  released_page_in_its_class :
  assert property (!release_class_wrong_q);

  for (genvar b = 0; b < ALLOC_BANKS; b++) begin : g_bank
    free_words_match :
    assert property (int'(alloc_cmd_free_words[b]) == bank_granules(b) - handed_q[b]);
    largest_class_in_range :
    assert property (int'(alloc_cmd_largest_class[b]) <= PAGE_GRANULES);
  end

  // Cases worth seeing
  localparam int COVER_POINTS = 8;

  logic                    left_free;
  logic                    right_free;
  logic [COVER_POINTS-1:0] cover_event;
  int                      cover_hits  [COVER_POINTS];

  assign left_free = release_position != '0 && release_map[release_position-1'b1];
  assign right_free = int'(release_position) + int'(release_size) < PAGE_GRANULES
      && release_map[int'(release_position)+int'(release_size)];

  assign cover_event[0] = waiting;
  assign cover_event[1] = reserve_taken;
  assign cover_event[2] = reserve_refilled;
  assign cover_event[3] = release_mask && left_free && !right_free;
  assign cover_event[4] = release_mask && !left_free && right_free;
  assign cover_event[5] = release_mask && left_free && right_free;
  assign cover_event[6] = page_whole;
  assign cover_event[7] = alloc_lpmupd_rsp_valid && !alloc_lpmupd_rsp.ok;

  cov_alloc_waits_quarantine :
  cover property (cover_event[0]);
  cov_delete_uses_reserve :
  cover property (cover_event[1]);
  cov_reserve_refill :
  cover property (cover_event[2]);
  cov_merge_left :
  cover property (cover_event[3]);
  cov_merge_right :
  cover property (cover_event[4]);
  cov_merge_both :
  cover property (cover_event[5]);
  cov_page_whole_again :
  cover property (cover_event[6]);
  cov_out_of_memory :
  cover property (cover_event[7]);

  // Cover hit counts
  // A testbench can insist on these counts, which follow the order above.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < COVER_POINTS; i++) begin
        cover_hits[i] <= 0;
      end
    end else begin
      for (int i = 0; i < COVER_POINTS; i++) begin
        if (cover_event[i]) begin
          cover_hits[i] <= cover_hits[i] + 1;
        end
      end
    end
  end

endmodule

bind brl_alloc brl_alloc_chk #(
    .PAGE_W(PAGE_W)
) u_brl_alloc_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .lpmupd_alloc_req_valid (lpmupd_alloc_req_valid),
    .lpmupd_alloc_req       (lpmupd_alloc_req),
    .alloc_lpmupd_req_ready (alloc_lpmupd_req_ready),
    .alloc_lpmupd_rsp_valid (alloc_lpmupd_rsp_valid),
    .alloc_lpmupd_rsp       (alloc_lpmupd_rsp),
    .lpmupd_alloc_free_valid(lpmupd_alloc_free_valid),
    .lpmupd_alloc_free      (lpmupd_alloc_free),
    .alloc_lpmupd_free_ready(alloc_lpmupd_free_ready),
    .alloc_cmd_free_words   (alloc_cmd_free_words),
    .alloc_cmd_largest_class(alloc_cmd_largest_class),
    .map_write              (map_en && map_we),
    .map_page               (map_addr),
    .map_free               (map_wdata.free_map),
    .map_longest_position   (map_wdata.longest_position),
    .link_write             (head_en && head_we && class_set),
    .link_page              (head_wdata),
    .link_class             (CLASS_W'(class_index) + 1'b1),
    .unlink                 (state_q == ST_UNLINK && moving && class_old_q != '0),
    .work_page              (page_q),
    .head_taken             (state_q == ST_PAGE_DATA && !release_q),
    .head_class             (class_old_q),
    .release_classed        (state_q == ST_RUN_NEW && release_q),
    .release_class          (run_longest),
    .release_mask           (state_q == ST_MASK && release_q),
    .release_position       (position_q),
    .release_size           (size),
    .release_map            (map_q),
    .page_whole             (state_q == ST_UNLINK && release_q && map_q == '1),
    .waiting                (state_q == ST_WAIT),
    .reserve_taken          (state_q == ST_RESERVE_TAKE && reserve_valid),
    .reserve_refilled       (state_q == ST_REFILL && !reserve_valid)
);
