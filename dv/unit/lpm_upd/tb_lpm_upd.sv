// Unit testbench of brl_lpm_upd with brl_alloc against a software route table

// The model runs procedural code on the clock edges with blocking updates
/* verilator lint_off BLKSEQ */

module tb_lpm_upd;
  import brl_pkg::*;

  localparam int RES_SLOTS = RES_WORDS * RES_LANES;

  logic                               clk;
  logic                               rst_n;
  longint                             cycle;
  int                                 errors;

  // Commands
  logic                               cmd_lpmupd_valid;
  route_cmd_t                         cmd_lpmupd_cmd;
  logic                               lpmupd_cmd_ready;
  logic                               lpmupd_cmd_done_valid;
  status_e                            lpmupd_cmd_done_status;
  logic                               cmd_lpmupd_done_ready;

  // Walks
  logic                               lpmupd_key_walk_valid;
  walk_req_t                          lpmupd_key_walk;
  logic                               key_lpmupd_walk_ready;
  logic                               pipe_lpmupd_walk_root_valid;
  root_entry_t                        pipe_lpmupd_walk_root;
  logic                               pipe_lpmupd_walk_node_valid;
  walk_node_t                         pipe_lpmupd_walk_node;
  logic                               pipe_lpmupd_walk_host_valid;
  walk_host_t                         pipe_lpmupd_walk_host;
  logic                               pipe_lpmupd_walk_done;

  // Banks
  logic                               lpmupd_arb_root_valid;
  root_acc_t                          lpmupd_arb_root;
  logic                               arb_lpmupd_root_grant;
  logic              [NUM_LEVELS-1:0] lpmupd_arb_node_valid;
  node_acc_t         [NUM_LEVELS-1:0] lpmupd_arb_node;
  logic              [NUM_LEVELS-1:0] arb_lpmupd_node_grant;
  logic                               lpmupd_arb_res_valid;
  res_acc_t                           lpmupd_arb_res;
  logic                               arb_lpmupd_res_grant;
  logic              [ HOST_WAYS-1:0] lpmupd_arb_host_valid;
  host_acc_t         [ HOST_WAYS-1:0] lpmupd_arb_host;
  logic              [ HOST_WAYS-1:0] arb_lpmupd_host_grant;
  node_word_t        [NUM_LEVELS-1:0] pipe_upd_node_rdata;
  res_word_t                          pipe_upd_res_rdata;
  host_bucket_t                       pipe_upd_host_rdata;

  // Allocator
  logic                               lpmupd_alloc_req_valid;
  alloc_req_t                         lpmupd_alloc_req;
  logic                               alloc_lpmupd_req_ready;
  logic                               alloc_lpmupd_rsp_valid;
  alloc_rsp_t                         alloc_lpmupd_rsp;
  logic                               lpmupd_alloc_free_valid;
  alloc_free_t                        lpmupd_alloc_free;
  logic                               alloc_lpmupd_free_ready;
  alloc_free_words_t                  alloc_cmd_free_words;

  // Status
  logic                               lpmupd_init_done;
  /* verilator lint_off UNUSEDSIGNAL */
  // Busy and the route counts belong to the register block, which is not here
  logic                               lpmupd_busy;
  lpm_stats_t                         lpmupd_cmd_stats;
  /* verilator lint_on UNUSEDSIGNAL */

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  brl_lpm_upd u_lpm_upd (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .cmd_lpmupd_valid           (cmd_lpmupd_valid),
      .cmd_lpmupd_cmd             (cmd_lpmupd_cmd),
      .lpmupd_cmd_ready           (lpmupd_cmd_ready),
      .lpmupd_cmd_done_valid      (lpmupd_cmd_done_valid),
      .lpmupd_cmd_done_status     (lpmupd_cmd_done_status),
      .cmd_lpmupd_done_ready      (cmd_lpmupd_done_ready),
      .lpmupd_key_walk_valid      (lpmupd_key_walk_valid),
      .lpmupd_key_walk            (lpmupd_key_walk),
      .key_lpmupd_walk_ready      (key_lpmupd_walk_ready),
      .pipe_lpmupd_walk_root_valid(pipe_lpmupd_walk_root_valid),
      .pipe_lpmupd_walk_root      (pipe_lpmupd_walk_root),
      .pipe_lpmupd_walk_node_valid(pipe_lpmupd_walk_node_valid),
      .pipe_lpmupd_walk_node      (pipe_lpmupd_walk_node),
      .pipe_lpmupd_walk_host_valid(pipe_lpmupd_walk_host_valid),
      .pipe_lpmupd_walk_host      (pipe_lpmupd_walk_host),
      .pipe_lpmupd_walk_done      (pipe_lpmupd_walk_done),
      .lpmupd_arb_root_valid      (lpmupd_arb_root_valid),
      .lpmupd_arb_root            (lpmupd_arb_root),
      .arb_lpmupd_root_grant      (arb_lpmupd_root_grant),
      .lpmupd_arb_node_valid      (lpmupd_arb_node_valid),
      .lpmupd_arb_node            (lpmupd_arb_node),
      .arb_lpmupd_node_grant      (arb_lpmupd_node_grant),
      .lpmupd_arb_res_valid       (lpmupd_arb_res_valid),
      .lpmupd_arb_res             (lpmupd_arb_res),
      .arb_lpmupd_res_grant       (arb_lpmupd_res_grant),
      .lpmupd_arb_host_valid      (lpmupd_arb_host_valid),
      .lpmupd_arb_host            (lpmupd_arb_host),
      .arb_lpmupd_host_grant      (arb_lpmupd_host_grant),
      .pipe_upd_node_rdata        (pipe_upd_node_rdata),
      .pipe_upd_res_rdata         (pipe_upd_res_rdata),
      .pipe_upd_host_rdata        (pipe_upd_host_rdata),
      .lpmupd_alloc_req_valid     (lpmupd_alloc_req_valid),
      .lpmupd_alloc_req           (lpmupd_alloc_req),
      .alloc_lpmupd_req_ready     (alloc_lpmupd_req_ready),
      .alloc_lpmupd_rsp_valid     (alloc_lpmupd_rsp_valid),
      .alloc_lpmupd_rsp           (alloc_lpmupd_rsp),
      .lpmupd_alloc_free_valid    (lpmupd_alloc_free_valid),
      .lpmupd_alloc_free          (lpmupd_alloc_free),
      .alloc_lpmupd_free_ready    (alloc_lpmupd_free_ready),
      .lpmupd_init_done           (lpmupd_init_done),
      .lpmupd_busy                (lpmupd_busy),
      .lpmupd_cmd_stats           (lpmupd_cmd_stats)
  );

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
      .alloc_cmd_free_words   (alloc_cmd_free_words),
      .alloc_cmd_largest_class(),
      .alloc_busy             ()
  );

  tb_route_banks u_banks (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .lpmupd_key_walk_valid      (lpmupd_key_walk_valid),
      .lpmupd_key_walk            (lpmupd_key_walk),
      .key_lpmupd_walk_ready      (key_lpmupd_walk_ready),
      .pipe_lpmupd_walk_root_valid(pipe_lpmupd_walk_root_valid),
      .pipe_lpmupd_walk_root      (pipe_lpmupd_walk_root),
      .pipe_lpmupd_walk_node_valid(pipe_lpmupd_walk_node_valid),
      .pipe_lpmupd_walk_node      (pipe_lpmupd_walk_node),
      .pipe_lpmupd_walk_host_valid(pipe_lpmupd_walk_host_valid),
      .pipe_lpmupd_walk_host      (pipe_lpmupd_walk_host),
      .pipe_lpmupd_walk_done      (pipe_lpmupd_walk_done),
      .lpmupd_arb_root_valid      (lpmupd_arb_root_valid),
      .lpmupd_arb_root            (lpmupd_arb_root),
      .arb_lpmupd_root_grant      (arb_lpmupd_root_grant),
      .lpmupd_arb_node_valid      (lpmupd_arb_node_valid),
      .lpmupd_arb_node            (lpmupd_arb_node),
      .arb_lpmupd_node_grant      (arb_lpmupd_node_grant),
      .lpmupd_arb_res_valid       (lpmupd_arb_res_valid),
      .lpmupd_arb_res             (lpmupd_arb_res),
      .arb_lpmupd_res_grant       (arb_lpmupd_res_grant),
      .lpmupd_arb_host_valid      (lpmupd_arb_host_valid),
      .lpmupd_arb_host            (lpmupd_arb_host),
      .arb_lpmupd_host_grant      (arb_lpmupd_host_grant),
      .pipe_upd_node_rdata        (pipe_upd_node_rdata),
      .pipe_upd_res_rdata         (pipe_upd_res_rdata),
      .pipe_upd_host_rdata        (pipe_upd_host_rdata)
  );

  // Route table model, one entry per prefix, keyed by VRF, family, length
  // and prefix
  logic [NH_W-1:0] model_routes[string];
  bit              model_roots [int];

  function automatic string route_key(input logic [VRF_W-1:0] vrf, input logic fam, input int len,
                                      input logic [ADDR_W-1:0] pfx);
    return $sformatf("%03x/%0d/%0d/%032x", vrf, fam, len, pfx);
  endfunction

  function automatic logic [ADDR_W-1:0] prefix_bits(input logic [ADDR_W-1:0] addr, input int len);
    logic [ADDR_W-1:0] mask;
    for (int i = 0; i < ADDR_W; i++) mask[ADDR_W-1-i] = i < len;
    return addr & mask;
  endfunction

  // Allocation shadow: clock each handed-out word was handed out
  longint handed_at[longint];
  alloc_req_t alloc_req_seen;

  function automatic longint word_key(input int bank, input longint ptr);
    return (longint'(bank) << 32) | ptr;
  endfunction

  // Commit tracking for the command in flight
  bit visible_root      [int];
  bit visible_node      [longint];
  int commits;
  int allocations;
  int quarantined_frees;
  int host_writes;
  int most_host_writes;

  function automatic int popcount_below(input logic [31:0] bits, input int position);
    int count;
    count = 0;
    for (int i = 0; i < position; i++) count += int'(bits[i]);
    return count;
  endfunction

  function automatic int popcount(input logic [31:0] bits);
    return popcount_below(bits, 32);
  endfunction

  // A word that lookups can reach must point only at arrays that were handed
  // out and written since
  function automatic void check_referenced(input int bank, input longint ptr, input int size,
                                           input string what);
    for (int w = 0; w < size; w++) begin
      longint key;
      longint written;
      key = word_key(bank, ptr + longint'(w));
      written = bank == RES_BANK ? u_banks.slot_write_cycle(int'(ptr) + w) :
          u_banks.node_write_cycle(bank, int'(ptr) + w);
      if (!handed_at.exists(key)) begin
        $display("ERROR: %s points at bank %0d word %0d, which is not allocated", what, bank,
                 ptr + longint'(w));
        errors++;
      end else if (written < handed_at[key]) begin
        $display("ERROR: %s made visible before bank %0d word %0d was written", what, bank,
                 ptr + longint'(w));
        errors++;
      end
    end
  endfunction

  function automatic void check_node_refs(input int level, input node_word_t word,
                                          input string what);
    if (word.ebm != '0 && level + 1 < NUM_LEVELS) begin
      check_referenced(level + 1, longint'(word.child_ptr), popcount(32'(word.ebm)), what);
    end
    if (word.ibm != '0) begin
      check_referenced(RES_BANK, longint'(word.res_ptr), popcount(32'(word.ibm)), what);
    end
  endfunction

  // Monitors on the rising edge, before the clock's updates
  always @(posedge clk) begin
    if (rst_n) begin
      if (alloc_lpmupd_rsp_valid && alloc_lpmupd_rsp.ok) begin
        allocations++;
        for (int w = 0; w < int'(alloc_req_seen.size); w++) begin
          handed_at[word_key(int'(alloc_req_seen.bank), longint'(alloc_lpmupd_rsp.ptr)+longint'(w))]
              = cycle;
        end
      end

      if (lpmupd_alloc_req_valid && alloc_lpmupd_req_ready) alloc_req_seen = lpmupd_alloc_req;

      if (lpmupd_alloc_free_valid && alloc_lpmupd_free_ready) begin
        for (int w = 0; w < int'(lpmupd_alloc_free.size); w++) begin
          handed_at.delete(
              word_key(int'(lpmupd_alloc_free.bank), longint'(lpmupd_alloc_free.ptr) + longint'(w)
              ));
        end
        if (!lpmupd_alloc_free.quarantine && reached.exists(
                word_key(int'(lpmupd_alloc_free.bank), longint'(lpmupd_alloc_free.ptr))
            )) begin
          $display("ERROR: array visible before the command freed without quarantine");
          errors++;
        end
        if (lpmupd_alloc_free.quarantine) begin
          quarantined_frees++;
          if (commits == 0) begin
            $display("ERROR: linked array freed in a command without a commit");
            errors++;
          end
        end
      end

      // Bucket writes of the command in flight
      for (int way = 0; way < HOST_WAYS; way++) begin
        if (lpmupd_init_done && lpmupd_arb_host_valid[way] && arb_lpmupd_host_grant[way]
            && lpmupd_arb_host[way].we) begin
          host_writes++;
        end
      end

      // Commits are the writes into words that lookups can reach
      if (lpmupd_init_done && lpmupd_arb_root_valid && arb_lpmupd_root_grant
          && lpmupd_arb_root.we) begin
        commits++;
        if (lpmupd_arb_root.wdata.node_valid) begin
          check_referenced(0, longint'(lpmupd_arb_root.wdata.node_ptr), 1, "root entry");
        end
      end
      for (int l = 0; l < NUM_LEVELS; l++) begin
        if (lpmupd_arb_node_valid[l] && arb_lpmupd_node_grant[l] && lpmupd_arb_node[l].we
            && visible_node.exists(
                word_key(l, longint'(lpmupd_arb_node[l].addr))
            )) begin
          commits++;
          check_node_refs(l, lpmupd_arb_node[l].wdata, $sformatf("level %0d commit", l));
        end
      end
    end
  end

  // Software walk of the memories. Every stored prefix goes into found, and
  // every word that lookups can reach into reached.
  logic [NH_W-1:0] found  [string];
  bit              reached[longint];

  function automatic void mark(input int bank, input longint ptr, input int size);
    for (int w = 0; w < size; w++) begin
      longint key;
      key = word_key(bank, ptr + longint'(w));
      if (reached.exists(key)) begin
        $display("ERROR: bank %0d word %0d reached twice", bank, ptr + longint'(w));
        errors++;
      end
      reached[key] = 1;
    end
  endfunction

  function automatic void walk_node(input logic [VRF_W-1:0] vrf, input logic fam, input int level,
                                    input longint addr, input logic [ADDR_W-1:0] prefix);
    node_word_t word;
    int max_level;
    word = u_banks.read_node(level, int'(addr));
    max_level = fam == FAM_V4 ? 7 : NUM_LEVELS - 1;
    visible_node[word_key(level, addr)] = 1;
    if (word.ibm == '0 && word.ebm == '0) begin
      $display("ERROR: empty node left at level %0d word %0d", level, addr);
      errors++;
    end

    // Prefixes of this node
    if (word.ibm != '0) mark(RES_BANK, longint'(word.res_ptr), popcount(32'(word.ibm)));
    for (int position = 0; position < IBM_W; position++) begin
      if (word.ibm[position]) begin
        int depth;
        int bits;
        int slot;
        logic [ADDR_W-1:0] pfx;
        depth = position < 2 ? 1 : position < 6 ? 2 : position < 14 ? 3 : 4;
        bits  = position - ((1 << depth) - 2);
        pfx   = prefix;
        for (int i = 0; i < depth; i++) begin
          pfx[ADDR_W-1-4*level-i] = bits[depth-1-i];
        end
        slot = int'(word.res_ptr) + popcount_below(32'(word.ibm), position);
        found[route_key(vrf, fam, 4*level+depth, pfx)] = u_banks.read_slot(slot);
      end
    end

    // Children
    if (word.ebm != '0) begin
      if (level >= max_level) begin
        $display("ERROR: node at level %0d has children beyond the address", level);
        errors++;
      end else begin
        mark(level + 1, longint'(word.child_ptr), popcount(32'(word.ebm)));
        for (int nibble = 0; nibble < 16; nibble++) begin
          if (word.ebm[nibble]) begin
            logic [ADDR_W-1:0] child_prefix;
            child_prefix = prefix;
            child_prefix[ADDR_W-1-4*level-:4] = 4'(nibble);
            walk_node(vrf, fam, level + 1, longint'(word.child_ptr) + longint'(popcount_below(
                      32'(word.ebm), nibble)), child_prefix);
          end
        end
      end
    end
  endfunction

  function automatic void walk_memories();
    found.delete();
    reached.delete();
    visible_node.delete();
    foreach (model_roots[index]) begin
      root_entry_t root;
      logic [VRF_W-1:0] vrf;
      logic fam;
      root = u_banks.read_root(index);
      vrf  = VRF_W'(index >> 1);
      fam  = index[0];
      if (root.def_valid) found[route_key(vrf, fam, 0, '0)] = root.def_nh;
      if (root.node_valid) begin
        mark(0, longint'(root.node_ptr), 1);
        walk_node(vrf, fam, 0, longint'(root.node_ptr), '0);
      end
    end
    for (int way = 0; way < HOST_WAYS; way++) begin
      for (int bucket = 0; bucket < HOST_BUCKETS; bucket++) begin
        for (int entry = 0; entry < HOST_ENTRIES; entry++) begin
          host_entry_t host;
          string key;
          host = u_banks.read_host(way, bucket, entry);
          if (host.valid) begin
            key = route_key(host.vrf, FAM_V6, ADDR_W, host.addr);
            if (found.exists(key)) begin
              $display("ERROR: host route %s stored twice", key);
              errors++;
            end
            if (HOST_AW'(bucket) != host_hash(host.vrf, host.addr, way[0])) begin
              $display("ERROR: host route %s in the wrong bucket", key);
              errors++;
            end
            found[key] = host.nh;
          end
        end
      end
    end
  endfunction

  // After every command: the memories hold exactly the model, and every
  // reachable word is allocated
  function automatic void check_table(input string where);
    walk_memories();
    foreach (model_routes[key]) begin
      if (!found.exists(key)) begin
        $display("ERROR: %s: route %s missing from the memories", where, key);
        errors++;
      end else if (found[key] != model_routes[key]) begin
        $display("ERROR: %s: route %s has next hop %h, expected %h", where, key, found[key],
                 model_routes[key]);
        errors++;
      end
    end
    foreach (found[key]) begin
      if (!model_routes.exists(key)) begin
        $display("ERROR: %s: route %s in the memories but not in the model", where, key);
        errors++;
      end
    end
    foreach (reached[key]) begin
      if (!handed_at.exists(key)) begin
        $display("ERROR: %s: bank %0d word %0d reachable but free or in quarantine", where,
                 key >> 32, key & 64'hFFFF_FFFF);
        errors++;
      end
    end
    for (int b = 0; b < ALLOC_BANKS; b++) begin
      int handed;
      int depth;
      handed = 0;
      depth  = b == RES_BANK ? RES_SLOTS : LEVEL_DEPTH[b];
      foreach (handed_at[key]) if (int'(key >> 32) == b) handed++;
      if (int'(alloc_cmd_free_words[b]) != depth - handed) begin
        $display("ERROR: %s: bank %0d reports %0d free words, %0d allocated of %0d", where, b,
                 alloc_cmd_free_words[b], handed, depth);
        errors++;
      end
    end
  endfunction

  // Command driver
  int status_count[status_e];
  bit allow_full;
  int commands;

  // Clocks from acceptance to the completion, trie and host commands apart
  longint trie_clocks;
  longint host_clocks;
  int trie_commands;
  int host_commands;

  // Corner test lengths
  int len_list[7] = '{0, 1, 4, 5, 8, 24, 32};

  // Helpers and tests are static methods of a class, because Verilator inlines a module task
  // at every call site and the program then takes many minutes to compile. A class method is
  // compiled once.
  /* verilator lint_off DECLFILENAME */
  class test_program;

    static task automatic route(input bit del, input int vrf, input logic fam, input int len,
                                input logic [ADDR_W-1:0] addr, input logic [NH_W-1:0] nh,
                                output status_e status);
      route_cmd_t cmd;
      string key;
      status_e expected;
      bit exists;
      int frees_before;
      longint accepted_at;
      longint done_at;

      cmd.del = del;
      cmd.vrf = VRF_W'(vrf);
      cmd.fam = fam;
      cmd.len = LEN_W'(len);
      cmd.pfx = prefix_bits(fam == FAM_V4 ? {addr[31:0], 96'h0} : addr, len);
      cmd.nh = nh;
      key = route_key(cmd.vrf, fam, len, cmd.pfx);
      exists = model_routes.exists(key);
      model_roots[int'({cmd.vrf, fam})] = 1;

      // Reachable words before the command, so that its commit can be told apart
      walk_memories();
      commits = 0;
      allocations = 0;
      host_writes = 0;
      frees_before = quarantined_frees;

      @(negedge clk);
      cmd_lpmupd_valid = 1'b1;
      cmd_lpmupd_cmd   = cmd;
      while (!lpmupd_cmd_ready) @(negedge clk);
      accepted_at = cycle;
      done_at = 0;
      @(negedge clk);
      cmd_lpmupd_valid = 1'b0;
      // Completion, with random backpressure
      forever begin
        if (lpmupd_cmd_done_valid && done_at == 0) done_at = cycle;
        cmd_lpmupd_done_ready = $urandom_range(9) < 7;
        if (lpmupd_cmd_done_valid && cmd_lpmupd_done_ready) break;
        @(negedge clk);
      end
      status = lpmupd_cmd_done_status;
      @(negedge clk);
      cmd_lpmupd_done_ready = 1'b0;
      commands++;
      status_count[status]++;
      if (fam == FAM_V6 && len == ADDR_W) begin
        host_clocks += done_at - accepted_at;
        host_commands++;
      end else begin
        trie_clocks += done_at - accepted_at;
        trie_commands++;
      end
      last_progress = cycle;
      if (host_writes > most_host_writes) most_host_writes = host_writes;
      if (verbose) $display("%0d: %s %s -> %s", cycle, del ? "delete" : "add", key, status.name());

      if (del) expected = exists ? STATUS_OK : STATUS_NOT_FOUND;
      else expected = exists ? STATUS_DUPLICATE : STATUS_OK;
      if (status != expected && !(status == STATUS_TABLE_FULL && !del && !exists && allow_full)) begin
        $display("ERROR: %s %s: status %s, expected %s", del ? "delete" : "add", key,
                 status.name(), expected.name());
        errors++;
      end
      if (status == STATUS_OK) begin
        if (del) model_routes.delete(key);
        else model_routes[key] = nh;
      end

      // Trie changes commit with exactly one visible write, and nothing else
      // writes a visible word
      if (len != ADDR_W || fam == FAM_V4) begin
        if (status == STATUS_OK && commits != 1) begin
          $display("ERROR: %s %s: %0d visible writes instead of one commit",
                   del ? "delete" : "add", key, commits);
          errors++;
        end
        if (status != STATUS_OK && (commits != 0 || quarantined_frees != frees_before)) begin
          $display("ERROR: %s %s: %s command changed the table", del ? "delete" : "add", key,
                   status.name());
          errors++;
        end
      end
      if (model_routes.size() < 256 || commands % 64 == 0) check_table(key);
    endtask

    static task automatic add(input int vrf, input logic fam, input int len,
                              input logic [ADDR_W-1:0] addr, input logic [NH_W-1:0] nh);
      status_e status;
      route(1'b0, vrf, fam, len, addr, nh, status);
    endtask

    static task automatic delete(input int vrf, input logic fam, input int len,
                                 input logic [ADDR_W-1:0] addr);
      status_e status;
      route(1'b1, vrf, fam, len, addr, '0, status);
    endtask

    static task automatic add4(input int vrf, input int len, input logic [31:0] addr,
                               input logic [NH_W-1:0] nh);
      add(vrf, FAM_V4, len, {96'h0, addr}, nh);
    endtask

    static task automatic delete4(input int vrf, input int len, input logic [31:0] addr);
      delete(vrf, FAM_V4, len, {96'h0, addr});
    endtask

    // Tests
    static task automatic test_corners();
      logic [ADDR_W-1:0] v6;
      v6 = 128'h2001_0db8_1234_5678_9abc_def0_1122_3344;

      // Lengths at the level edges, with the middle one deleted
      add4(12, 0, 32'h0, 20'h00001);
      add4(12, 32, 32'h0A01_0203, 20'h00003);
      add4(12, 16, 32'h0A01_0000, 20'h00002);
      delete4(12, 16, 32'h0A01_0000);
      for (int i = 0; i < 7; i++) add4(12, len_list[i], 32'h8A01_0203, 20'(100 + i));
      add4(12, 32, 32'h0A01_0203, 20'h00004);
      delete4(12, 16, 32'h0A01_0000);
      add(12, FAM_V6, 0, '0, 20'h00010);
      add(12, FAM_V6, 64, v6, 20'h00011);
      add(12, FAM_V6, 128, v6, 20'h00012);
      add(12, FAM_V6, 1, v6, 20'h00013);
      add(12, FAM_V6, 5, v6, 20'h00014);
      delete(12, FAM_V6, 64, v6);
      delete(12, FAM_V6, 128, v6);
      delete(12, FAM_V6, 128, v6);

      // Collapse: a deep prefix alone in its subtree, then deleted
      add4(13, 4, 32'h1000_0000, 20'h00020);
      add4(13, 32, 32'h1234_5678, 20'h00021);
      delete4(13, 32, 32'h1234_5678);
      add(13, FAM_V6, 64, v6, 20'h00022);
      delete(13, FAM_V6, 64, v6);

      // Everything out again
      for (int i = 0; i < 7; i++) delete4(12, len_list[i], 32'h8A01_0203);
      delete4(12, 32, 32'h0A01_0203);
      delete4(12, 0, 32'h0);
      delete(12, FAM_V6, 0, '0);
      delete(12, FAM_V6, 1, v6);
      delete(12, FAM_V6, 5, v6);
      delete4(13, 4, 32'h1000_0000);
    endtask

    // Random adds and deletes over a few VRFs and a narrow address space, so
    // that prefixes share nodes
    static task automatic test_random(input int count);
      string keys[$];
      for (int i = 0; i < count; i++) begin
        int vrf;
        logic fam;
        int len;
        logic [ADDR_W-1:0] addr;
        vrf = $urandom_range(3);
        fam = 1'($urandom_range(1));
        addr = {$urandom, $urandom, $urandom, $urandom};
        addr[ADDR_W-1-:8] = 8'($urandom_range(3));
        if (fam == FAM_V4) begin
          int v4_lengths[8] = '{0, 1, 4, 5, 8, 16, 24, 32};
          len  = v4_lengths[$urandom_range(7)];
          addr = {96'h0, addr[ADDR_W-1-:32]};
        end else begin
          int v6_lengths[8] = '{0, 3, 16, 32, 48, 60, 64, 128};
          len = v6_lengths[$urandom_range(7)];
        end
        if ($urandom_range(2) == 0 && model_routes.size() != 0) begin
          // Delete something that exists
          string victim;
          int index;
          int vrf_value;
          int fam_value;
          int len_value;
          logic [ADDR_W-1:0] pfx_value;
          keys.delete();
          foreach (model_routes[key]) keys.push_back(key);
          index  = $urandom_range(keys.size() - 1);
          victim = keys[index];
          void'($sscanf(victim, "%h/%d/%d/%h", vrf_value, fam_value, len_value, pfx_value));
          delete(vrf_value, fam_value[0], len_value,
                 fam_value[0] == FAM_V4 ? {96'h0, pfx_value[ADDR_W-1-:32]} : pfx_value);
        end else if ($urandom_range(9) == 0) begin
          delete(vrf, fam, len, addr);
        end else begin
          add(vrf, fam, len, addr, 20'($urandom));
        end
      end
    endtask

    // Level-1 child arrays grow to 16 words in many VRFs until the bank runs
    // out, then every prefix is deleted, the first two back to back with the
    // same reserve size
    static task automatic test_fill_then_delete();
      int added[$];
      status_e status;
      int vrfs;
      vrfs = LEVEL_DEPTH[1] <= 1024 ? LEVEL_DEPTH[1] / 16 + 8 : 40;
      allow_full = 1;
      for (int vrf = 32; vrf < 32 + vrfs; vrf++) begin
        for (int nibble = 0; nibble < 16; nibble++) begin
          route(1'b0, vrf, FAM_V4, 8, {96'h0, 4'(nibble), 4'h5, 24'h0}, 20'(vrf * 16 + nibble),
                status);
          if (status == STATUS_OK) added.push_back(vrf * 16 + nibble);
        end
      end
      allow_full = 0;
      if (LEVEL_DEPTH[1] > 1024) begin
        $display(
            "level 1 is too deep to fill here, so out-of-memory is covered by the small build");
      end else if (status_count[STATUS_TABLE_FULL] == 0) begin
        $display("ERROR: filling level 1 never ran out of memory");
        errors++;
      end
      added.shuffle();
      foreach (added[i]) begin
        route(1'b1, added[i] / 16, FAM_V4, 8, {96'h0, 4'(added[i] % 16), 4'h5, 24'h0}, '0, status);
      end
    endtask

    // Host routes whose buckets collide in a few buckets of each way, so that
    // adds need cuckoo moves and the last ones find the table full. The search
    // follows one random path and can miss the few moves that a draw needs near
    // the end, so we draw again, up to four times, before calling moves missing.
    static task automatic test_host_chains(input int count, input int buckets,
                                           input int least_writes, input bit expect_full);
      logic [ADDR_W-1:0] addrs[$];
      status_e status;
      int vrf;
      int full_before;
      int draws;
      int longest;
      vrf = 7;
      full_before = status_count[STATUS_TABLE_FULL];
      longest = 0;
      draws = 0;
      while (draws < 4 && (longest < least_writes ||
                           (expect_full && status_count[STATUS_TABLE_FULL] == full_before))) begin
        addrs.delete();
        while (addrs.size() < count) begin
          logic [ADDR_W-1:0] addr;
          addr = {$urandom, $urandom, $urandom, $urandom};
          if (int'(host_hash(
                  VRF_W'(vrf), addr, 1'b0
              )) < buckets && int'(host_hash(
                  VRF_W'(vrf), addr, 1'b1
              )) < buckets)
            addrs.push_back(addr);
        end
        allow_full = 1;
        most_host_writes = 0;
        foreach (addrs[i]) route(1'b0, vrf, FAM_V6, ADDR_W, addrs[i], 20'(i), status);
        allow_full = 0;
        if (most_host_writes > longest) longest = most_host_writes;
        foreach (addrs[i]) route(1'b1, vrf, FAM_V6, ADDR_W, addrs[i], '0, status);
        draws++;
      end
      $display(
          "host chains in %0d buckets: longest add wrote %0d buckets, %0d adds found the table full, %0d draws",
          buckets, longest, status_count[STATUS_TABLE_FULL] - full_before, draws);
      if (longest < least_writes ||
        (expect_full && status_count[STATUS_TABLE_FULL] == full_before)) begin
        $display("ERROR: host adds wrote at most %0d buckets or never found the table full",
                 longest);
        errors++;
      end
    endtask

  endclass
  /* verilator lint_on DECLFILENAME */

  int seed;
  bit verbose;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 11;
    verbose = $test$plusargs("VERBOSE");
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    commands = 0;
    trie_clocks = 0;
    host_clocks = 0;
    trie_commands = 0;
    host_commands = 0;
    allow_full = 0;
    rst_n = 1'b0;
    cmd_lpmupd_valid = 1'b0;
    cmd_lpmupd_cmd = '0;
    cmd_lpmupd_done_ready = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    while (!lpmupd_init_done) @(negedge clk);
    if (verbose) $display("%0d: initialized", cycle);
    last_progress = cycle;
    for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
      for (int fam = 0; fam < 2; fam++) begin
        if (u_banks.read_root(2 * vrf + fam) != '0) begin
          $display("ERROR: root entry %0d not cleared", 2 * vrf + fam);
          errors++;
        end
      end
    end

    test_program::test_corners();
    test_program::test_random(400);
    test_program::test_fill_then_delete();
    if (HOST_BUCKETS <= 1024) begin
      test_program::test_host_chains(40, 4, 2, 1'b1);
      test_program::test_host_chains(140, 16, 4, 1'b1);
    end else begin
      // Collisions are too rare in the large ways to crowd them here
      test_program::test_host_chains(40, 64, 1, 1'b0);
    end

    $display("commands %0d: ok %0d, table full %0d, not found %0d, duplicate %0d", commands,
             status_count[STATUS_OK], status_count[STATUS_TABLE_FULL],
             status_count[STATUS_NOT_FOUND], status_count[STATUS_DUPLICATE]);
    $display("mean clocks per route command at %0d%% lookup load: %.1f (%0d trie), %.1f (%0d host)",
             u_banks.load_percent, real'(trie_clocks) / trie_commands, trie_commands,
             real'(host_clocks) / host_commands, host_commands);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // Watchdog: a command or the initialization that takes this long is hung
  longint last_progress;

  initial begin
    last_progress = 0;
    forever begin
      @(negedge clk);
      if (cycle - last_progress > 200000) begin
        $display("ERROR: no progress for 200000 clocks");
        $display("TEST FAILED");
        $finish;
      end
    end
  end

endmodule
