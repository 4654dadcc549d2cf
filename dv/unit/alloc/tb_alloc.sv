// Unit testbench of brl_alloc against a software model of its free lists

// The model runs procedural code on the clock edges with blocking updates
/* verilator lint_off BLKSEQ */

module tb_alloc;
  import brl_pkg::*;

  localparam int RES_SLOTS = RES_WORDS * RES_LANES;

  logic                               clk;
  logic                               rst_n;

  logic                               lpmupd_alloc_req_valid;
  alloc_req_t                         lpmupd_alloc_req;
  logic                               alloc_lpmupd_req_ready;
  logic                               alloc_lpmupd_rsp_valid;
  alloc_rsp_t                         alloc_lpmupd_rsp;
  logic                               lpmupd_alloc_free_valid;
  alloc_free_t                        lpmupd_alloc_free;
  logic                               alloc_lpmupd_free_ready;
  alloc_free_words_t                  alloc_cmd_free_words;

  logic              [NUM_LEVELS-1:0] alloc_arb_node_valid;
  node_acc_t         [NUM_LEVELS-1:0] alloc_arb_node;
  logic              [NUM_LEVELS-1:0] arb_alloc_node_grant;
  logic                               alloc_arb_res_valid;
  res_acc_t                           alloc_arb_res;
  logic                               arb_alloc_res_grant;

  logic              [NUM_LEVELS-1:0] lpmupd_arb_node_valid;
  node_acc_t         [NUM_LEVELS-1:0] lpmupd_arb_node;
  logic              [NUM_LEVELS-1:0] arb_lpmupd_node_grant;
  logic                               lpmupd_arb_res_valid;
  res_acc_t                           lpmupd_arb_res;
  logic                               arb_lpmupd_res_grant;
  node_word_t        [NUM_LEVELS-1:0] pipe_upd_node_rdata;
  res_word_t                          pipe_upd_res_rdata;

  // Route-side outputs of the bank model that no allocator test reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [ HOST_WAYS-1:0] arb_lpmupd_host_grant;
  logic                               arb_lpmupd_root_grant;
  root_entry_t                        pipe_upd_root_rdata;
  host_bucket_t      [ HOST_WAYS-1:0] pipe_upd_host_rdata;
  logic                               key_lpmupd_walk_ready;
  logic                               pipe_lpmupd_walk_root_valid;
  root_entry_t                        pipe_lpmupd_walk_root;
  logic                               pipe_lpmupd_walk_node_valid;
  walk_node_t                         pipe_lpmupd_walk_node;
  logic                               pipe_lpmupd_walk_host_valid;
  walk_host_t                         pipe_lpmupd_walk_host;
  logic                               pipe_lpmupd_walk_done;
  /* verilator lint_on UNUSEDSIGNAL */

  int                                 errors;
  longint                             cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  brl_alloc u_alloc (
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
      .alloc_arb_node_valid   (alloc_arb_node_valid),
      .alloc_arb_node         (alloc_arb_node),
      .arb_alloc_node_grant   (arb_alloc_node_grant),
      .alloc_arb_res_valid    (alloc_arb_res_valid),
      .alloc_arb_res          (alloc_arb_res),
      .arb_alloc_res_grant    (arb_alloc_res_grant),
      .pipe_upd_node_rdata    (pipe_upd_node_rdata),
      .pipe_upd_res_rdata     (pipe_upd_res_rdata),
      .alloc_cmd_free_words   (alloc_cmd_free_words),
      .alloc_busy             ()
  );

  tb_route_banks u_banks (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .lpmupd_key_walk_valid      (1'b0),
      .lpmupd_key_walk            ('0),
      .key_lpmupd_walk_ready      (key_lpmupd_walk_ready),
      .pipe_lpmupd_walk_root_valid(pipe_lpmupd_walk_root_valid),
      .pipe_lpmupd_walk_root      (pipe_lpmupd_walk_root),
      .pipe_lpmupd_walk_node_valid(pipe_lpmupd_walk_node_valid),
      .pipe_lpmupd_walk_node      (pipe_lpmupd_walk_node),
      .pipe_lpmupd_walk_host_valid(pipe_lpmupd_walk_host_valid),
      .pipe_lpmupd_walk_host      (pipe_lpmupd_walk_host),
      .pipe_lpmupd_walk_done      (pipe_lpmupd_walk_done),
      .lpmupd_arb_root_valid      (1'b0),
      .lpmupd_arb_root            ('0),
      .arb_lpmupd_root_grant      (arb_lpmupd_root_grant),
      .lpmupd_arb_node_valid      (lpmupd_arb_node_valid),
      .lpmupd_arb_node            (lpmupd_arb_node),
      .arb_lpmupd_node_grant      (arb_lpmupd_node_grant),
      .lpmupd_arb_res_valid       (lpmupd_arb_res_valid),
      .lpmupd_arb_res             (lpmupd_arb_res),
      .arb_lpmupd_res_grant       (arb_lpmupd_res_grant),
      .lpmupd_arb_host_valid      ('0),
      .lpmupd_arb_host            ('0),
      .arb_lpmupd_host_grant      (arb_lpmupd_host_grant),
      .alloc_arb_node_valid       (alloc_arb_node_valid),
      .alloc_arb_node             (alloc_arb_node),
      .arb_alloc_node_grant       (arb_alloc_node_grant),
      .alloc_arb_res_valid        (alloc_arb_res_valid),
      .alloc_arb_res              (alloc_arb_res),
      .arb_alloc_res_grant        (arb_alloc_res_grant),
      .pipe_upd_root_rdata        (pipe_upd_root_rdata),
      .pipe_upd_node_rdata        (pipe_upd_node_rdata),
      .pipe_upd_res_rdata         (pipe_upd_res_rdata),
      .pipe_upd_host_rdata        (pipe_upd_host_rdata)
  );

  // Reference model
  typedef struct {
    int     bank;
    int     ptr;
    int     size;
    bit     quarantine;
    bit     refill;
    longint accepted;
  } free_t;

  typedef struct {
    int bank;
    int ptr;
    int size;
  } block_t;

  int    model_depth        [ALLOC_BANKS];
  int    model_sizes        [ALLOC_BANKS];
  int    model_list         [ALLOC_BANKS] [MAX_RES_ARRAY+1] [$];
  bit    model_reserve_valid[ALLOC_BANKS] [MAX_RES_ARRAY+1];
  int    model_reserve_ptr  [ALLOC_BANKS] [MAX_RES_ARRAY+1];
  int    model_bump         [ALLOC_BANKS];
  int    model_handed       [ALLOC_BANKS];
  free_t model_fifo         [          $];

  function automatic void model_reset();
    model_fifo.delete();
    for (int b = 0; b < ALLOC_BANKS; b++) begin
      int base;
      model_sizes[b] = b == RES_BANK ? MAX_RES_ARRAY : MAX_CHILD_ARRAY;
      model_depth[b] = b == RES_BANK ? RES_SLOTS : LEVEL_DEPTH[b];
      model_handed[b] = 0;
      base = 0;
      for (int s = 0; s <= MAX_RES_ARRAY; s++) begin
        model_list[b][s].delete();
        model_reserve_valid[b][s] = 0;
        if (s >= 1 && s < model_sizes[b]) begin
          model_reserve_valid[b][s] = 1;
          model_reserve_ptr[b][s]   = base;
          base += s;
        end
      end
      model_bump[b] = base;
    end
  endfunction

  function automatic bit model_bank_quarantined(input int bank);
    foreach (model_fifo[i]) if (model_fifo[i].bank == bank) return 1;
    return 0;
  endfunction

  // Own list (a delete with an empty own list takes its reserve), bump space, split
  function automatic bit model_alloc(input alloc_req_t req, output int ptr);
    logic [ALLOC_BANK_W-1:0] b;
    int s;
    b   = req.bank;
    s   = int'(req.size);
    ptr = 0;
    if (req.for_delete && s < model_sizes[b] && model_reserve_valid[b][s] &&
        model_list[b][s].size() == 0) begin
      model_reserve_valid[b][s] = 0;
      ptr = model_reserve_ptr[b][s];
      return 1;
    end
    if (model_list[b][s].size() != 0) begin
      ptr = model_list[b][s].pop_front();
      return 1;
    end
    if (model_bump[b] + s <= model_depth[b]) begin
      ptr = model_bump[b];
      model_bump[b] += s;
      return 1;
    end
    for (int t = s + 1; t <= model_sizes[b]; t++) begin
      if (model_list[b][t].size() != 0) begin
        ptr = model_list[b][t].pop_front();
        model_list[b][t-s].push_front(ptr + s);
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic void model_release(input free_t entry);
    int target;
    target = 0;
    if (entry.refill) begin
      for (int s = 1; s < model_sizes[entry.bank] && s <= entry.size; s++) begin
        if (!model_reserve_valid[entry.bank][s]) target = s;
      end
    end
    if (target != 0) begin
      model_reserve_valid[entry.bank][target] = 1;
      model_reserve_ptr[entry.bank][target]   = entry.ptr;
      if (entry.size > target) begin
        model_list[entry.bank][entry.size-target].push_front(entry.ptr + target);
      end
    end else begin
      model_list[entry.bank][entry.size].push_front(entry.ptr);
    end
  endfunction

  // Monitor: response, then accepted free, then release, in the order the
  // allocator sees them within one clock
  alloc_req_t accepted_req;
  bit         rsp_seen;
  alloc_rsp_t rsp_seen_value;
  int         responses;
  int         out_of_memory;
  int         waited_releases;

  always @(posedge clk) begin
    if (rst_n) begin
      if (lpmupd_alloc_req_valid && alloc_lpmupd_req_ready) begin
        accepted_req = lpmupd_alloc_req;
      end

      if (alloc_lpmupd_rsp_valid) begin
        int ptr;
        bit ok;
        ok = model_alloc(accepted_req, ptr);
        responses++;
        if (ok != alloc_lpmupd_rsp.ok || (ok && ptr != int'(alloc_lpmupd_rsp.ptr))) begin
          $display("ERROR: bank %0d size %0d delete %0d: got ok %0d ptr %0d, model ok %0d ptr %0d",
                   accepted_req.bank, accepted_req.size, accepted_req.for_delete,
                   alloc_lpmupd_rsp.ok, alloc_lpmupd_rsp.ptr, ok, ptr);
          errors++;
        end
        if (!alloc_lpmupd_rsp.ok) begin
          out_of_memory++;
          if (model_bank_quarantined(int'(accepted_req.bank))) begin
            $display("ERROR: out of memory answered while bank %0d has blocks in quarantine",
                     accepted_req.bank);
            errors++;
          end
        end else begin
          model_handed[accepted_req.bank] += int'(accepted_req.size);
        end
        rsp_seen       = 1;
        rsp_seen_value = alloc_lpmupd_rsp;
      end

      if (lpmupd_alloc_free_valid && alloc_lpmupd_free_ready) begin
        free_t entry;
        entry.bank       = int'(lpmupd_alloc_free.bank);
        entry.ptr        = int'(lpmupd_alloc_free.ptr);
        entry.size       = int'(lpmupd_alloc_free.size);
        entry.quarantine = lpmupd_alloc_free.quarantine;
        entry.refill     = lpmupd_alloc_free.refill;
        entry.accepted   = cycle;
        model_fifo.push_back(entry);
        model_handed[entry.bank] -= entry.size;
      end

      if (u_alloc.release_start) begin
        free_t entry;
        entry = model_fifo.pop_front();
        if (entry.bank != int'(u_alloc.head_entry.bank) || entry.ptr != int'(u_alloc.head_entry.ptr)
            || entry.size != int'(u_alloc.head_entry.size)) begin
          $display("ERROR: released bank %0d ptr %0d size %0d, expected bank %0d ptr %0d size %0d",
                   u_alloc.head_entry.bank, u_alloc.head_entry.ptr, u_alloc.head_entry.size,
                   entry.bank, entry.ptr, entry.size);
          errors++;
        end
        if (entry.quarantine && cycle - entry.accepted < longint'(QUARANTINE_CLOCKS)) begin
          $display("ERROR: bank %0d ptr %0d left quarantine after %0d clocks", entry.bank,
                   entry.ptr, cycle - entry.accepted);
          errors++;
        end
        if (u_alloc.state_q == u_alloc.ST_WAIT) waited_releases++;
        model_release(entry);
      end
    end
  end

  // Writes of the requester into its own blocks, so that stale links show up
  typedef struct {
    int bank;
    int ptr;
  } write_t;

  write_t node_writes[NUM_LEVELS][$];
  write_t res_writes[$];

  always @(negedge clk) begin
    for (int l = 0; l < NUM_LEVELS; l++) begin
      if (lpmupd_arb_node_valid[l] && arb_lpmupd_node_grant[l]) void'(node_writes[l].pop_front());
      lpmupd_arb_node_valid[l] <= node_writes[l].size() != 0;
      if (node_writes[l].size() != 0) begin
        lpmupd_arb_node[l].we    <= 1'b1;
        lpmupd_arb_node[l].addr  <= NODE_PTR_W'(node_writes[l][0].ptr);
        lpmupd_arb_node[l].wdata <= node_word_t'({$urandom, $urandom, $urandom});
      end
    end
    if (lpmupd_arb_res_valid && arb_lpmupd_res_grant) void'(res_writes.pop_front());
    lpmupd_arb_res_valid <= res_writes.size() != 0;
    if (res_writes.size() != 0) begin
      lpmupd_arb_res.lane_we <= RES_LANES'(1) << res_writes[0].ptr[1:0];
      lpmupd_arb_res.addr    <= RES_AW'(res_writes[0].ptr >> 2);
      lpmupd_arb_res.wdata   <= res_word_t'({$urandom, $urandom, $urandom});
    end
  end

  // Requester tasks
  task automatic alloc(input int bank, input int size, input bit for_delete, output bit ok,
                       output int ptr);
    @(negedge clk);
    lpmupd_alloc_req_valid = 1'b1;
    lpmupd_alloc_req.bank = ALLOC_BANK_W'(bank);
    lpmupd_alloc_req.size = ALLOC_SIZE_W'(size);
    lpmupd_alloc_req.for_delete = for_delete;
    while (!alloc_lpmupd_req_ready) @(negedge clk);
    @(negedge clk);
    lpmupd_alloc_req_valid = 1'b0;
    rsp_seen = 0;
    while (!rsp_seen) @(negedge clk);
    ok  = rsp_seen_value.ok;
    ptr = int'(rsp_seen_value.ptr);
    if (ok) fill(bank, ptr, size);
  endtask

  // Writes of the new array, performed before anything could free it
  task automatic fill(input int bank, input int ptr, input int size);
    for (int w = 0; w < size; w++) begin
      if (bank == RES_BANK) res_writes.push_back('{bank: bank, ptr: ptr + w});
      else node_writes[bank].push_back('{bank: bank, ptr: ptr + w});
    end
    if (bank == RES_BANK) begin
      while (res_writes.size() != 0) @(negedge clk);
    end else begin
      while (node_writes[bank].size() != 0) @(negedge clk);
    end
    @(negedge clk);
  endtask

  task automatic free(input block_t block, input bit quarantine, input bit refill);
    @(negedge clk);
    lpmupd_alloc_free_valid = 1'b1;
    lpmupd_alloc_free.bank = ALLOC_BANK_W'(block.bank);
    lpmupd_alloc_free.ptr = ALLOC_PTR_W'(block.ptr);
    lpmupd_alloc_free.size = ALLOC_SIZE_W'(block.size);
    lpmupd_alloc_free.quarantine = quarantine;
    lpmupd_alloc_free.refill = refill;
    while (!alloc_lpmupd_free_ready) @(negedge clk);
    @(negedge clk);
    lpmupd_alloc_free_valid = 1'b0;
  endtask

  task automatic drain();
    while (model_fifo.size() != 0 || u_alloc.state_q != u_alloc.ST_IDLE) @(negedge clk);
    repeat (4) @(negedge clk);
    check_lists("drain");
  endtask

  task automatic check_free_words(input string where);
    for (int b = 0; b < ALLOC_BANKS; b++) begin
      if (int'(alloc_cmd_free_words[b]) != model_depth[b] - model_handed[b]) begin
        $display("ERROR: %s: bank %0d free words %0d, expected %0d", where, b,
                 alloc_cmd_free_words[b], model_depth[b] - model_handed[b]);
        errors++;
      end
    end
  endtask

  // Blocks held by the requester
  block_t held[$];

  // Allocator state, copied out of the banks for the list check
  bit peek_head_valid[ALLOC_BANKS][MAX_RES_ARRAY+1];
  int peek_head_ptr[ALLOC_BANKS][MAX_RES_ARRAY+1];
  bit peek_reserve_valid[ALLOC_BANKS][MAX_RES_ARRAY+1];
  int peek_reserve_ptr[ALLOC_BANKS][MAX_RES_ARRAY+1];
  int peek_bump[ALLOC_BANKS];

  for (genvar b = 0; b < ALLOC_BANKS; b++) begin : g_peek
    localparam int SIZES = b == RES_BANK ? MAX_RES_ARRAY : MAX_CHILD_ARRAY;
    always @(negedge clk) begin
      for (int s = 1; s <= SIZES; s++) begin
        peek_head_valid[b][s] = u_alloc.g_bank[b].u_bank.head_valid_q[s];
        peek_head_ptr[b][s]   = int'(u_alloc.g_bank[b].u_bank.head_ptr_q[s]);
      end
      for (int s = 1; s < SIZES; s++) begin
        peek_reserve_valid[b][s] = u_alloc.g_bank[b].u_bank.reserve_valid_q[s];
        peek_reserve_ptr[b][s]   = int'(u_alloc.g_bank[b].u_bank.reserve_ptr_q[s]);
      end
      peek_bump[b] = int'(u_alloc.g_bank[b].u_bank.bump_q);
    end
  end

  // Every word of every bank is in exactly one place: a free list, the
  // reserve, the bump space, the quarantine or a held block. The lists are
  // followed through the links in the bank memories.
  task automatic check_lists(input string where);
    for (int b = 0; b < ALLOC_BANKS; b++) begin
      int owner[int];
      int accounted;
      accounted = 0;
      for (int s = 1; s <= model_sizes[b]; s++) begin
        if (peek_head_valid[b][s]) begin
          int ptr;
          int steps;
          ptr   = peek_head_ptr[b][s];
          steps = 0;
          forever begin
            int next;
            node_word_t word;
            logic [NH_W-1:0] slot;
            claim(owner, b, ptr, s, 1, where);
            accounted += s;
            word = u_banks.read_node(b % NUM_LEVELS, ptr % LEVEL_DEPTH[b%NUM_LEVELS]);
            slot = u_banks.read_slot(ptr);
            next = b == RES_BANK ? int'(slot[RES_SLOT_W-1:0]) : int'(word.child_ptr);
            if (next == ptr) break;
            ptr = next;
            steps++;
            if (steps > model_depth[b]) begin
              $display("ERROR: %s: bank %0d list of size %0d does not end", where, b, s);
              errors++;
              break;
            end
          end
        end
      end
      for (int s = 1; s < model_sizes[b]; s++) begin
        if (peek_reserve_valid[b][s]) begin
          claim(owner, b, peek_reserve_ptr[b][s], s, 2, where);
          accounted += s;
        end
      end
      claim(owner, b, peek_bump[b], model_depth[b] - peek_bump[b], 3, where);
      accounted += model_depth[b] - peek_bump[b];
      foreach (model_fifo[i]) begin
        if (model_fifo[i].bank == b) begin
          claim(owner, b, model_fifo[i].ptr, model_fifo[i].size, 4, where);
          accounted += model_fifo[i].size;
        end
      end
      foreach (held[i]) begin
        if (held[i].bank == b) begin
          claim(owner, b, held[i].ptr, held[i].size, 5, where);
          accounted += held[i].size;
        end
      end
      if (accounted != model_depth[b]) begin
        $display("ERROR: %s: bank %0d accounts for %0d of %0d words", where, b, accounted,
                 model_depth[b]);
        errors++;
      end
    end
  endtask

  task automatic claim(ref int owner[int], input int bank, input int ptr, input int size,
                       input int place, input string where);
    for (int w = ptr; w < ptr + size; w++) begin
      if (w >= model_depth[bank]) begin
        $display("ERROR: %s: bank %0d word %0d beyond the bank", where, bank, w);
        errors++;
      end else if (owner.exists(w)) begin
        $display("ERROR: %s: bank %0d word %0d in two places (%0d and %0d)", where, bank, w,
                 owner[w], place);
        errors++;
      end
      owner[w] = place;
    end
  endtask


  function automatic int pick_held(input int bank, input int min_size);
    int choices[$];
    foreach (held[i])
    if ((bank < 0 || held[i].bank == bank) && held[i].size >= min_size) choices.push_back(i);
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  task automatic add(input int bank, input int size, output bit ok);
    int ptr;
    alloc(bank, size, 1'b0, ok, ptr);
    if (ok) held.push_back('{bank: bank, ptr: ptr, size: size});
  endtask

  // A delete shrinks one array by replacing it and frees the old one with refill
  task automatic shrink(input int index);
    block_t old_block;
    bit ok;
    int ptr;
    old_block = held[index];
    held.delete(index);
    alloc(old_block.bank, old_block.size - 1, 1'b1, ok, ptr);
    if (!ok) begin
      $display("ERROR: delete in bank %0d size %0d got out of memory", old_block.bank,
               old_block.size - 1);
      errors++;
    end else begin
      held.push_back('{bank: old_block.bank, ptr: ptr, size: old_block.size - 1});
    end
    free(old_block, 1'b1, 1'b1);
  endtask

  task automatic release_held(input int index, input bit quarantine, input bit refill);
    block_t block;
    block = held[index];
    held.delete(index);
    free(block, quarantine, refill);
  endtask

  // Tests
  task automatic test_smoke();
    bit ok;
    bit all_ok;
    all_ok = 1;
    for (int s = 1; s <= MAX_CHILD_ARRAY; s++) begin
      add(0, s, ok);
      all_ok &= ok;
    end
    for (int s = 1; s <= MAX_RES_ARRAY; s++) begin
      add(RES_BANK, s, ok);
      all_ok &= ok;
    end
    while (held.size() != 0) release_held(0, 1'b0, 1'b0);
    drain();
    for (int s = MAX_CHILD_ARRAY; s >= 1; s--) begin
      add(0, s, ok);
      all_ok &= ok;
    end
    for (int s = 1; s <= MAX_RES_ARRAY; s++) begin
      add(RES_BANK, s, ok);
      all_ok &= ok;
    end
    if (!all_ok) begin
      $display("ERROR: smoke allocation failed in an empty bank");
      errors++;
    end
    while (held.size() != 0) release_held(0, 1'b1, 1'b0);
    drain();
    check_free_words("smoke");
  endtask

  // Fill one bank to out-of-memory, free it all into quarantine and allocate
  // again at once, which must wait for the quarantine instead of failing
  task automatic test_fill(input int bank);
    bit ok;
    int sizes;
    int failures;
    sizes = bank == RES_BANK ? MAX_RES_ARRAY : MAX_CHILD_ARRAY;
    failures = 0;
    while (failures < 8) begin
      add(bank, $urandom_range(sizes, 1), ok);
      if (!ok) failures++;
    end
    check_free_words("fill");
    for (int i = held.size() - 1; i >= 0; i--) begin
      if (held[i].bank == bank) release_held(i, 1'b1, 1'b0);
    end
    add(bank, 1, ok);
    if (!ok) begin
      $display("ERROR: allocation after freeing bank %0d did not wait for the quarantine", bank);
      errors++;
    end
    drain();
  endtask

  // Bank full for adds, then every array is shrunk to nothing by deletes,
  // back to back, so that each delete may find its reserve block missing
  task automatic test_delete_all(input int bank);
    bit ok;
    int sizes;
    int failures;
    sizes = bank == RES_BANK ? MAX_RES_ARRAY : MAX_CHILD_ARRAY;
    failures = 0;
    while (failures < 8) begin
      add(bank, $urandom_range(sizes, 1), ok);
      if (!ok) failures++;
    end
    for (int round = 0; round < 3; round++) begin
      int index;
      index = pick_held(bank, 2);
      if (index >= 0) begin
        shrink(index);
        index = pick_held(bank, 2);
        if (index >= 0) shrink(index);
      end
    end
    forever begin
      int index;
      index = pick_held(bank, 2);
      if (index < 0) break;
      shrink(index);
    end
    for (int i = held.size() - 1; i >= 0; i--) begin
      if (held[i].bank == bank) release_held(i, 1'b1, 1'b0);
    end
    drain();
    check_free_words("delete all");
  endtask

  // Two deletes in a row that need the same reserve size
  task automatic test_same_reserve(input int bank);
    bit ok;
    int index;
    int failures;
    int size;
    size = 6;
    for (int i = 0; i < 2; i++) add(bank, size, ok);
    failures = 0;
    while (failures < 8) begin
      add(bank, $urandom_range(4, 1), ok);
      if (!ok) failures++;
    end
    for (int i = 0; i < 2; i++) begin
      index = -1;
      foreach (held[j]) if (held[j].bank == bank && held[j].size == size) index = j;
      if (index >= 0) shrink(index);
    end
    for (int i = held.size() - 1; i >= 0; i--) begin
      if (held[i].bank == bank) release_held(i, 1'b1, 1'b0);
    end
    drain();
  endtask

  // Random adds, shrinks and frees over a few banks
  task automatic test_random(input int operations);
    int banks[4];
    bit ok;
    banks = '{0, 1, 9, RES_BANK};
    for (int op = 0; op < operations; op++) begin
      int bank;
      int choice;
      int index;
      if (op % 250 == 249) drain();
      bank   = banks[$urandom_range(3)];
      choice = $urandom_range(99);
      if (choice < 45) begin
        add(bank, $urandom_range(bank == RES_BANK ? MAX_RES_ARRAY : MAX_CHILD_ARRAY, 1), ok);
      end else if (choice < 70) begin
        index = pick_held(bank, 2);
        if (index >= 0) shrink(index);
      end else if (choice < 95) begin
        index = pick_held(bank, 1);
        if (index >= 0) release_held(index, $urandom_range(9) != 0, 1'b0);
      end else begin
        // A reserve block taken by a delete that then gave up
        index = pick_held(bank, 2);
        if (index >= 0) begin
          int ptr;
          alloc(bank, held[index].size - 1, 1'b1, ok, ptr);
          if (ok) free('{bank: bank, ptr: ptr, size: held[index].size - 1}, 1'b0, 1'b1);
        end
      end
    end
    while (held.size() != 0) release_held(0, 1'b1, 1'b0);
    drain();
    check_free_words("random");
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 11;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    lpmupd_alloc_req_valid = 1'b0;
    lpmupd_alloc_req = '0;
    lpmupd_alloc_free_valid = 1'b0;
    lpmupd_alloc_free = '0;
    model_reset();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    check_free_words("reset");

    test_smoke();
    test_fill(0);
    if (RES_SLOTS <= 32768) test_fill(RES_BANK);
    else $display("the result bank is too deep to fill here, so the small build covers it");
    test_same_reserve(1);
    test_delete_all(0);
    if (RES_SLOTS <= 32768) test_delete_all(RES_BANK);
    test_random(3000);

    $display("responses %0d, out of memory %0d, releases during a wait %0d", responses,
             out_of_memory, waited_releases);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #50000000;
    $display("timeout");
    $display("TEST FAILED");
    $finish;
  end

endmodule
