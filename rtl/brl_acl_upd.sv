// ACL update engine. We run one stage command at a time: mask the key, read
// both home buckets in parallel, then write the rule into a free slot, or
// search a cuckoo path of up to MOVE_BOUND moves and execute it from the free
// end back, or fall back to the tuple's stash. A commit flips the active
// version in one clock and leaves the inactive live bits to brl_acl_clean.
module brl_acl_upd
  import brl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic     cmd_aclupd_valid,
    input  acl_cmd_t cmd_aclupd_cmd,
    output logic     aclupd_cmd_ready,

    output logic    aclupd_cmd_done_valid,
    output status_e aclupd_cmd_done_status,
    input  logic    cmd_aclupd_done_ready,

    output logic        [NUM_TUPLES-1:0][1:0] aclupd_arb_valid,
    output acl_acc_t    [NUM_TUPLES-1:0][1:0] aclupd_arb_acc,
    input  logic        [NUM_TUPLES-1:0][1:0] arb_aclupd_grant,
    input  acl_bucket_t [NUM_TUPLES-1:0][1:0] probe_aclupd_rdata,

    output acl_mask_t  [NUM_TUPLES-1:0] aclupd_probe_mask,
    output acl_stash_t [NUM_TUPLES-1:0] aclupd_probe_stash,
    output logic                        aclupd_version,

    output logic       aclupd_init_done,
    output logic       aclupd_busy,
    output logic       aclupd_cleanup,
    output acl_stats_t aclupd_cmd_stats
);

  localparam int TUPLE_IDX_W = NUM_TUPLES > 1 ? $clog2(NUM_TUPLES) : 1;
  localparam int PATH_NODES = MOVE_BOUND + 1;
  localparam int NODE_W = $clog2(PATH_NODES);
  localparam int STASH_IDX_W = $clog2(STASH_ENTRIES);
  localparam int ENTRY_COUNT_W = $clog2(2 * ACL_BUCKETS * ACL_ENTRIES + STASH_ENTRIES + 1);
  localparam int FREED_W = $clog2(ACL_ENTRIES + 1);
  localparam int STASH_FREED_W = $clog2(STASH_ENTRIES + 1);
  localparam int LIST_DEPTH = 16;

  typedef enum logic [3:0] {
    ST_INIT,
    ST_IDLE,
    ST_DECODE,
    ST_HASH,
    ST_ISSUE,
    ST_READ,
    ST_MATCH,
    ST_PLACE,
    ST_WRITE,
    ST_CHOOSE,
    ST_STEP,
    ST_EXEC,
    ST_EXEC_WAIT
  } state_e;

  typedef struct packed {
    acl_key_t            key;
    logic [PRIO_W-1:0]   prio;
    logic [RULE_W-1:0]   rule;
    logic [ACTION_W-1:0] action;
  } stash_body_t;

  if (ACL_ENTRIES != 2) begin : g_bad_entries
    $error("brl_acl_upd picks slots in buckets of two entries");
  end

  // Control
  state_e                                                         state_q;
  logic                                                           done_valid_q;
  status_e                                                        done_status_q;
  logic                                                           version_q;
  logic                                                           init_first_q;
  logic                                                           init_done_q;
  logic        [       ACL_AW-1:0]                                init_addr_q;
  logic        [             15:0]                                lfsr_q;
  logic        [              1:0]                                landed_q;
  logic                                                           write_delete_q;
  logic                                                           write_frees_q;
  logic                                                           write_way_q;

  // Tables in flops
  acl_mask_t   [   NUM_TUPLES-1:0]                                mask_q;
  logic        [   NUM_TUPLES-1:0][STASH_ENTRIES-1:0][       1:0] stash_live_q;
  stash_body_t [   NUM_TUPLES-1:0][STASH_ENTRIES-1:0]             stash_body_q;
  acl_stash_t  [   NUM_TUPLES-1:0]                                stash;
  logic        [   NUM_TUPLES-1:0][ENTRY_COUNT_W-1:0]             entry_count_q;
  logic        [              1:0][      COUNT_W-1:0]             version_count_q;

  // Command under way
  acl_cmd_t                                                       cmd_q;
  logic        [  TUPLE_IDX_W-1:0]                                tuple;
  acl_key_t                                                       key_q;
  acl_entry_t                                                     new_entry;
  logic        [              1:0]                                inactive_live;
  acl_stash_t                                                     stash_row_q;
  logic                                                           tuple_empty_q;
  logic                                                           mask_equal_q;
  logic        [              1:0][       ACL_AW-1:0]             home_addr_q;
  logic        [STASH_ENTRIES-1:0]                                stash_match_q;
  logic        [STASH_ENTRIES-1:0]                                stash_free_q;
  logic        [              1:0][  ACL_ENTRIES-1:0]             entry_match_q;
  logic        [              1:0][  ACL_ENTRIES-1:0]             entry_free_q;

  // Cuckoo path
  logic        [       NODE_W-1:0]                                path_len_q;
  logic                                                           path_way0_q;
  logic        [       ACL_AW-1:0]                                other_addr_q;
  logic        [   PATH_NODES-1:0][       ACL_AW-1:0]             path_addr_q;
  logic        [   PATH_NODES-1:0]                                path_slot_q;
  acl_bucket_t [   PATH_NODES-1:0]                                path_bucket_q;
  logic        [       NODE_W-1:0]                                exec_index_q;

  // Way ports
  logic        [   NUM_TUPLES-1:0][              1:0]             port_valid_q;
  acl_acc_t    [              1:0]                                port_acc_q;
  logic        [              1:0][  TUPLE_IDX_W-1:0]             port_tuple_q;
  logic        [              1:0]                                port_return_q;
  logic        [              1:0]                                port_land_q;
  acl_bucket_t [              1:0]                                port_bucket_q;
  logic        [              1:0][  ACL_ENTRIES-1:0][ACL_AW-1:0] port_alt_q;
  logic        [              1:0]                                port_grant;
  logic        [              1:0]                                port_issue;
  logic        [              1:0][  TUPLE_IDX_W-1:0]             port_issue_tuple;
  acl_acc_t    [              1:0]                                port_issue_acc;
  logic        [              1:0]                                cmd_issue;
  acl_acc_t    [              1:0]                                cmd_issue_acc;
  logic                                                           init_load;
  logic                                                           init_all_granted;
  logic        [       ACL_AW-1:0]                                init_next_addr;

  // Decisions
  logic                                                           cmd_accept;
  logic                                                           finish;
  status_e                                                        finish_status;
  logic                                                           entry_added;
  logic                                                           entry_deleted;
  logic                                                           entry_freed;
  logic                                                           stash_write;
  logic        [  STASH_IDX_W-1:0]                                stash_write_index;
  acl_entry_t                                                     stash_write_entry;
  logic        [   NUM_TUPLES-1:0][STASH_FREED_W-1:0]             stash_freed;
  logic        [  STASH_IDX_W-1:0]                                stash_match_index;
  logic        [  STASH_IDX_W-1:0]                                stash_free_index;
  logic        [              1:0][       ACL_AW-1:0]             home_addr;
  logic        [STASH_ENTRIES-1:0]                                stash_match;
  logic        [STASH_ENTRIES-1:0]                                stash_free;
  logic        [              1:0][  ACL_ENTRIES-1:0]             entry_match;
  logic        [              1:0][  ACL_ENTRIES-1:0]             entry_free;
  logic                                                           place_way;
  logic                                                           place_slot;
  logic                                                           delete_way;
  logic                                                           delete_slot;
  acl_bucket_t                                                    place_bucket;
  acl_bucket_t                                                    delete_bucket;
  logic        [              1:0]                                start_ok;
  logic                                                           start_way;
  logic                                                           node_way;
  logic        [  ACL_ENTRIES-1:0]                                choose_ok;
  logic                                                           choose_slot;
  logic                                                           choose_fail;
  logic                                                           step_free;
  logic                                                           step_slot;
  logic        [       NODE_W-1:0]                                exec_sel;
  logic                                                           exec_way;
  acl_bucket_t                                                    exec_bucket;

  // Cleanup
  logic        [              1:0]                                record_valid;
  logic        [              1:0][  TUPLE_IDX_W-1:0]             record_tuple;
  logic        [              1:0][       ACL_AW-1:0]             record_addr;
  logic        [              1:0]                                clean_issue;
  logic        [              1:0][  TUPLE_IDX_W-1:0]             clean_issue_tuple;
  acl_acc_t    [              1:0]                                clean_issue_acc;
  logic                                                           clean_stash;
  logic        [              1:0]                                clean_free_valid;
  logic        [              1:0][  TUPLE_IDX_W-1:0]             clean_free_tuple;
  logic        [              1:0][      FREED_W-1:0]             clean_free_count;
  logic                                                           clean_finish;
  logic                                                           clean_busy;
  logic                                                           clean_start;

  function automatic logic [STASH_IDX_W-1:0] first_set(input logic [STASH_ENTRIES-1:0] bits);
    logic [STASH_IDX_W-1:0] index;
    index = '0;
    for (int entry = STASH_ENTRIES - 1; entry >= 0; entry--) begin
      if (bits[entry]) begin
        index = STASH_IDX_W'(entry);
      end
    end
    return index;
  endfunction

  function automatic logic bucket_has_free(input acl_bucket_t bucket);
    return bucket[0].live == 2'b00 || bucket[1].live == 2'b00;
  endfunction

  // Outputs
  assign aclupd_cmd_ready = state_q == ST_IDLE && !done_valid_q && !clean_busy;
  assign aclupd_cmd_done_valid = done_valid_q;
  assign aclupd_cmd_done_status = done_status_q;
  assign aclupd_arb_valid = port_valid_q;
  assign aclupd_probe_mask = mask_q;
  assign aclupd_probe_stash = stash;
  assign aclupd_version = version_q;
  assign aclupd_init_done = init_done_q;
  assign aclupd_busy = (state_q != ST_IDLE && state_q != ST_INIT) || done_valid_q || clean_busy;
  assign aclupd_cleanup = clean_busy;
  assign aclupd_cmd_stats = '{entries_v0: version_count_q[0], entries_v1: version_count_q[1]};

  for (genvar tuple_index = 0; tuple_index < NUM_TUPLES; tuple_index++) begin : g_acc
    assign aclupd_arb_acc[tuple_index] = port_acc_q;
  end

  assign cmd_accept = cmd_aclupd_valid && aclupd_cmd_ready;
  assign tuple = cmd_q.tuple[TUPLE_IDX_W-1:0];
  assign inactive_live = version_q ? 2'b01 : 2'b10;

  always_comb begin
    new_entry.live   = inactive_live;
    new_entry.key    = key_q;
    new_entry.prio   = cmd_q.prio;
    new_entry.rule   = cmd_q.rule;
    new_entry.action = cmd_q.action;
  end

  // Way ports
  // Requests are registers, and each port serves one tuple at a time. During
  // initialization every bank of both ways writes the same address.
  always_comb begin
    for (int way = 0; way < 2; way++) begin
      port_grant[way] = 1'b0;
      for (int tuple_index = 0; tuple_index < NUM_TUPLES; tuple_index++) begin
        port_grant[way] |= arb_aclupd_grant[tuple_index][way] & port_valid_q[tuple_index][way];
      end
    end
  end

  always_comb begin
    init_all_granted = 1'b1;
    for (int tuple_index = 0; tuple_index < NUM_TUPLES; tuple_index++) begin
      for (int way = 0; way < 2; way++) begin
        if (port_valid_q[tuple_index][way] && !arb_aclupd_grant[tuple_index][way]) begin
          init_all_granted = 1'b0;
        end
      end
    end
  end

  assign init_next_addr = init_first_q ? '0 : init_addr_q + 1'b1;
  assign init_load = state_q == ST_INIT
                   && (init_first_q || (init_all_granted && init_addr_q != ACL_AW'(ACL_BUCKETS - 1)));

  always_comb begin
    for (int way = 0; way < 2; way++) begin
      port_issue[way]       = cmd_issue[way] | clean_issue[way];
      port_issue_tuple[way] = clean_busy ? clean_issue_tuple[way] : tuple;
      port_issue_acc[way]   = clean_busy ? clean_issue_acc[way] : cmd_issue_acc[way];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_valid_q  <= '0;
      port_tuple_q  <= '0;
      port_return_q <= '0;
      port_land_q   <= '0;
    end else begin
      for (int way = 0; way < 2; way++) begin
        for (int tuple_index = 0; tuple_index < NUM_TUPLES; tuple_index++) begin
          if (init_load) begin
            port_valid_q[tuple_index][way] <= 1'b1;
          end else if (port_issue[way]) begin
            port_valid_q[tuple_index][way] <= TUPLE_IDX_W'(tuple_index) == port_issue_tuple[way];
          end else if (arb_aclupd_grant[tuple_index][way]) begin
            port_valid_q[tuple_index][way] <= 1'b0;
          end
        end
        if (port_issue[way]) begin
          port_tuple_q[way] <= port_issue_tuple[way];
        end
        port_return_q[way] <= port_grant[way] && !port_acc_q[way].we;
        port_land_q[way]   <= port_return_q[way];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int way = 0; way < 2; way++) begin
      if (init_load) begin
        port_acc_q[way] <= '{we: 1'b1, addr: init_next_addr, wdata: '0};
      end else if (port_issue[way]) begin
        port_acc_q[way] <= port_issue_acc[way];
      end
      if (port_return_q[way]) begin
        port_bucket_q[way] <= probe_aclupd_rdata[port_tuple_q[way]][way];
      end
      if (port_land_q[way]) begin
        for (int entry = 0; entry < ACL_ENTRIES; entry++) begin
          port_alt_q[way][entry] <= acl_hash(port_bucket_q[way][entry].key, 1'(way == 0));
        end
      end
    end
  end

  // Home buckets and stash compare
  always_comb begin
    for (int way = 0; way < 2; way++) begin
      home_addr[way] = acl_hash(key_q, 1'(way));
    end
    for (int entry = 0; entry < STASH_ENTRIES; entry++) begin
      stash_match[entry] = (stash_row_q[entry].live & inactive_live) != 2'b00
                         && stash_row_q[entry].key == key_q;
      stash_free[entry] = stash_row_q[entry].live == 2'b00;
    end
  end

  // Bucket compare
  always_comb begin
    for (int way = 0; way < 2; way++) begin
      for (int entry = 0; entry < ACL_ENTRIES; entry++) begin
        entry_match[way][entry] = (port_bucket_q[way][entry].live & inactive_live) != 2'b00
                                && port_bucket_q[way][entry].key == key_q;
        entry_free[way][entry] = port_bucket_q[way][entry].live == 2'b00;
      end
    end
  end

  // Placement
  // A new rule goes to the bucket with more free slots, which keeps the load
  // of the two ways even.
  always_comb begin
    place_way = (entry_free_q[1] == 2'b11) || (entry_free_q[0] == 2'b00);
    place_slot = !entry_free_q[place_way][0];
    place_bucket = port_bucket_q[place_way];
    place_bucket[place_slot] = new_entry;

    delete_way = entry_match_q[1] != 2'b00;
    delete_slot = !entry_match_q[delete_way][0];
    delete_bucket = port_bucket_q[delete_way];
    delete_bucket[delete_slot].live = delete_bucket[delete_slot].live & ~inactive_live;

    stash_match_index = first_set(stash_match_q);
    stash_free_index = first_set(stash_free_q);

    for (int way = 0; way < 2; way++) begin
      start_ok[way] = 1'b0;
      for (int entry = 0; entry < ACL_ENTRIES; entry++) begin
        if (port_alt_q[way][entry] != home_addr_q[1-way]) begin
          start_ok[way] = 1'b1;
        end
      end
    end
    start_way = (start_ok == 2'b11) ? lfsr_q[0] : start_ok[1];
  end

  // Path step choice
  // The evicted entry's other bucket must not be on the path yet, nor be the
  // other home bucket, which we already know is full.
  always_comb begin
    node_way = path_way0_q ^ path_len_q[0];
    for (int entry = 0; entry < ACL_ENTRIES; entry++) begin
      logic [ACL_AW-1:0] candidate;
      candidate = port_alt_q[node_way][entry];
      choose_ok[entry] = !(node_way == path_way0_q && candidate == other_addr_q);
      for (int node = 0; node < PATH_NODES; node++) begin
        if (NODE_W'(node) <= path_len_q && (path_way0_q ^ node[0]) != node_way
            && path_addr_q[node] == candidate) begin
          choose_ok[entry] = 1'b0;
        end
      end
    end
    choose_slot = (choose_ok == 2'b11) ? lfsr_q[1] : choose_ok[1];
    choose_fail = choose_ok == 2'b00 || path_len_q == NODE_W'(MOVE_BOUND);
    step_free   = bucket_has_free(port_bucket_q[node_way]);
    step_slot   = port_bucket_q[node_way][0].live != 2'b00;
  end

  // Path execution
  // Node j takes the entry evicted from node j-1, and node 0 takes the new
  // rule. In the clock a write is granted we already issue the next one.
  always_comb begin
    exec_sel = (state_q == ST_EXEC || exec_index_q == '0) ? exec_index_q : exec_index_q - 1'b1;
    exec_way = path_way0_q ^ exec_sel[0];
    exec_bucket = path_bucket_q[exec_sel];
    if (exec_sel == '0) begin
      exec_bucket[path_slot_q[0]] = new_entry;
    end else begin
      exec_bucket[path_slot_q[exec_sel]] = path_bucket_q[exec_sel-1][path_slot_q[exec_sel-1]];
    end
  end

  // Command sequence
  always_comb begin
    cmd_issue         = '0;
    cmd_issue_acc     = '0;
    finish            = 1'b0;
    finish_status     = STATUS_OK;
    entry_added       = 1'b0;
    entry_deleted     = 1'b0;
    entry_freed       = 1'b0;
    stash_write       = 1'b0;
    stash_write_index = stash_free_index;
    stash_write_entry = new_entry;
    clean_start       = 1'b0;

    unique case (state_q)
      ST_DECODE: begin
        if (cmd_q.op == ACL_OP_COMMIT) begin
          finish      = 1'b1;
          clean_start = 1'b1;
        end
      end
      ST_HASH: begin
        if (cmd_q.op != ACL_OP_ADD && cmd_q.op != ACL_OP_DEL) begin
          finish        = 1'b1;
          finish_status = STATUS_INVALID;
        end else if (cmd_q.op == ACL_OP_DEL && tuple_empty_q) begin
          finish        = 1'b1;
          finish_status = STATUS_NOT_FOUND;
        end else if (!tuple_empty_q && !mask_equal_q) begin
          finish        = 1'b1;
          finish_status = STATUS_INVALID;
        end
      end
      ST_ISSUE: begin
        for (int way = 0; way < 2; way++) begin
          cmd_issue[way]     = 1'b1;
          cmd_issue_acc[way] = '{we: 1'b0, addr: home_addr_q[way], wdata: '0};
        end
      end
      ST_PLACE: begin
        if (cmd_q.op == ACL_OP_DEL) begin
          if (entry_match_q != '0) begin
            cmd_issue[delete_way] = 1'b1;
            cmd_issue_acc[delete_way] = '{
                we: 1'b1,
                addr: home_addr_q[delete_way],
                wdata: delete_bucket
            };
          end else if (stash_match_q != '0) begin
            finish                 = 1'b1;
            entry_deleted          = 1'b1;
            stash_write            = 1'b1;
            stash_write_index      = stash_match_index;
            stash_write_entry      = stash_row_q[stash_match_index];
            stash_write_entry.live = stash_write_entry.live & ~inactive_live;
            entry_freed            = stash_write_entry.live == 2'b00;
          end else begin
            finish        = 1'b1;
            finish_status = STATUS_NOT_FOUND;
          end
        end else if (entry_match_q != '0 || stash_match_q != '0) begin
          finish        = 1'b1;
          finish_status = STATUS_DUPLICATE;
        end else if (entry_free_q != '0) begin
          cmd_issue[place_way] = 1'b1;
          cmd_issue_acc[place_way] = '{
              we: 1'b1,
              addr: home_addr_q[place_way],
              wdata: place_bucket
          };
        end else if (start_ok == 2'b00) begin
          finish        = 1'b1;
          finish_status = stash_free_q != '0 ? STATUS_OK : STATUS_TABLE_FULL;
          entry_added   = stash_free_q != '0;
          stash_write   = stash_free_q != '0;
        end
      end
      ST_WRITE: begin
        if (port_grant[write_way_q]) begin
          finish        = 1'b1;
          entry_added   = !write_delete_q;
          entry_deleted = write_delete_q;
          entry_freed   = write_frees_q;
        end
      end
      ST_CHOOSE: begin
        if (choose_fail) begin
          finish        = 1'b1;
          finish_status = stash_free_q != '0 ? STATUS_OK : STATUS_TABLE_FULL;
          entry_added   = stash_free_q != '0;
          stash_write   = stash_free_q != '0;
        end else begin
          cmd_issue[!node_way] = 1'b1;
          cmd_issue_acc[!node_way] = '{
              we: 1'b0,
              addr: port_alt_q[node_way][choose_slot],
              wdata: '0
          };
        end
      end
      ST_EXEC: begin
        cmd_issue[exec_way]     = 1'b1;
        cmd_issue_acc[exec_way] = '{we: 1'b1, addr: path_addr_q[exec_sel], wdata: exec_bucket};
      end
      ST_EXEC_WAIT: begin
        if (port_grant[path_way0_q^exec_index_q[0]]) begin
          if (exec_index_q == '0) begin
            finish      = 1'b1;
            entry_added = 1'b1;
          end else begin
            cmd_issue[exec_way]     = 1'b1;
            cmd_issue_acc[exec_way] = '{we: 1'b1, addr: path_addr_q[exec_sel], wdata: exec_bucket};
          end
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_INIT;
      done_valid_q   <= 1'b0;
      done_status_q  <= STATUS_OK;
      version_q      <= 1'b0;
      init_first_q   <= 1'b1;
      init_done_q    <= 1'b0;
      init_addr_q    <= '0;
      landed_q       <= '0;
      write_delete_q <= 1'b0;
      write_frees_q  <= 1'b0;
      write_way_q    <= 1'b0;
      path_len_q     <= '0;
      path_way0_q    <= 1'b0;
      exec_index_q   <= '0;
    end else begin
      if (finish) begin
        done_valid_q  <= 1'b1;
        done_status_q <= finish_status;
      end else if (cmd_aclupd_done_ready) begin
        done_valid_q <= 1'b0;
      end

      if (clean_start) begin
        version_q <= !version_q;
      end

      unique case (state_q)
        ST_INIT: begin
          if (init_load) begin
            init_first_q <= 1'b0;
            init_addr_q  <= init_next_addr;
          end else if (!init_first_q && init_all_granted) begin
            init_done_q <= 1'b1;
            state_q     <= ST_IDLE;
          end
        end
        ST_IDLE: begin
          if (cmd_accept) begin
            state_q <= ST_DECODE;
          end
        end
        ST_DECODE: begin
          state_q <= finish ? ST_IDLE : ST_HASH;
        end
        ST_HASH: begin
          state_q <= finish ? ST_IDLE : ST_ISSUE;
        end
        ST_ISSUE: begin
          landed_q <= '0;
          state_q  <= ST_READ;
        end
        ST_READ: begin
          landed_q <= landed_q | port_land_q;
          if ((landed_q | port_land_q) == 2'b11) begin
            state_q <= ST_MATCH;
          end
        end
        ST_MATCH: begin
          state_q <= ST_PLACE;
        end
        ST_PLACE: begin
          write_delete_q <= cmd_q.op == ACL_OP_DEL;
          write_frees_q  <= cmd_q.op == ACL_OP_DEL && delete_bucket[delete_slot].live == 2'b00;
          write_way_q    <= cmd_q.op == ACL_OP_DEL ? delete_way : place_way;
          path_len_q     <= '0;
          path_way0_q    <= start_way;
          if (finish) begin
            state_q <= ST_IDLE;
          end else if (cmd_issue != '0) begin
            state_q <= ST_WRITE;
          end else begin
            state_q <= ST_CHOOSE;
          end
        end
        ST_WRITE: begin
          if (finish) begin
            state_q <= ST_IDLE;
          end
        end
        ST_CHOOSE: begin
          if (finish) begin
            state_q <= ST_IDLE;
          end else begin
            path_len_q <= path_len_q + 1'b1;
            state_q    <= ST_STEP;
          end
        end
        ST_STEP: begin
          if (port_land_q[node_way]) begin
            if (step_free) begin
              exec_index_q <= path_len_q;
              state_q      <= ST_EXEC;
            end else begin
              state_q <= ST_CHOOSE;
            end
          end
        end
        ST_EXEC: begin
          state_q <= ST_EXEC_WAIT;
        end
        ST_EXEC_WAIT: begin
          if (finish) begin
            state_q <= ST_IDLE;
          end else if (cmd_issue != '0) begin
            exec_index_q <= exec_index_q - 1'b1;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Command data
  always_ff @(posedge clk) begin
    if (cmd_accept) begin
      cmd_q <= cmd_aclupd_cmd;
    end
    if (state_q == ST_DECODE) begin
      key_q         <= acl_apply_mask(cmd_q.key, cmd_q.mask);
      stash_row_q   <= stash[tuple];
      tuple_empty_q <= entry_count_q[tuple] == '0;
      mask_equal_q  <= mask_q[tuple] == cmd_q.mask;
    end
    if (state_q == ST_HASH) begin
      home_addr_q   <= home_addr;
      stash_match_q <= stash_match;
      stash_free_q  <= stash_free;
    end
    if (state_q == ST_MATCH) begin
      entry_match_q <= entry_match;
      entry_free_q  <= entry_free;
    end
  end

  // Path nodes
  always_ff @(posedge clk) begin
    if (state_q == ST_PLACE) begin
      path_addr_q[0]   <= home_addr_q[start_way];
      path_bucket_q[0] <= port_bucket_q[start_way];
      other_addr_q     <= home_addr_q[!start_way];
    end
    if (state_q == ST_CHOOSE && !choose_fail) begin
      path_slot_q[path_len_q]      <= choose_slot;
      path_addr_q[path_len_q+1'b1] <= port_alt_q[node_way][choose_slot];
    end
    if (state_q == ST_STEP && port_land_q[node_way]) begin
      path_bucket_q[path_len_q] <= port_bucket_q[node_way];
      if (step_free) begin
        path_slot_q[path_len_q] <= step_slot;
      end
    end
  end

  // Tuple masks, stash, counts
  always_comb begin
    for (int tuple_index = 0; tuple_index < NUM_TUPLES; tuple_index++) begin
      for (int entry = 0; entry < STASH_ENTRIES; entry++) begin
        stash[tuple_index][entry] = '{
            live: stash_live_q[tuple_index][entry],
            key: stash_body_q[tuple_index][entry].key,
            prio: stash_body_q[tuple_index][entry].prio,
            rule: stash_body_q[tuple_index][entry].rule,
            action: stash_body_q[tuple_index][entry].action
        };
      end
    end
  end

  always_comb begin
    for (int tuple_index = 0; tuple_index < NUM_TUPLES; tuple_index++) begin
      stash_freed[tuple_index] = '0;
      for (int entry = 0; entry < STASH_ENTRIES; entry++) begin
        if (stash_live_q[tuple_index][entry][!version_q] && !stash_live_q[tuple_index][entry][version_q]) begin
          stash_freed[tuple_index] = stash_freed[tuple_index] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q          <= '0;
      stash_live_q    <= '0;
      entry_count_q   <= '0;
      version_count_q <= '0;
    end else begin
      if (state_q == ST_HASH && !finish && cmd_q.op == ACL_OP_ADD && tuple_empty_q) begin
        mask_q[tuple] <= cmd_q.mask;
      end

      if (stash_write) begin
        stash_live_q[tuple][stash_write_index] <= stash_write_entry.live;
      end else if (clean_stash) begin
        for (int tuple_index = 0; tuple_index < NUM_TUPLES; tuple_index++) begin
          for (int entry = 0; entry < STASH_ENTRIES; entry++) begin
            stash_live_q[tuple_index][entry][!version_q] <= stash_live_q[tuple_index][entry][version_q];
          end
        end
      end

      for (int tuple_index = 0; tuple_index < NUM_TUPLES; tuple_index++) begin
        logic [ENTRY_COUNT_W-1:0] count;
        count = entry_count_q[tuple_index];
        if (TUPLE_IDX_W'(tuple_index) == tuple) begin
          count = count + ENTRY_COUNT_W'(entry_added) - ENTRY_COUNT_W'(entry_freed);
        end
        if (clean_stash) begin
          count = count - ENTRY_COUNT_W'(stash_freed[tuple_index]);
        end
        for (int way = 0; way < 2; way++) begin
          if (clean_free_valid[way] && clean_free_tuple[way] == TUPLE_IDX_W'(tuple_index)) begin
            count = count - ENTRY_COUNT_W'(clean_free_count[way]);
          end
        end
        entry_count_q[tuple_index] <= count;
      end

      if (clean_finish) begin
        version_count_q[!version_q] <= version_count_q[version_q];
      end else if (entry_added) begin
        version_count_q[!version_q] <= version_count_q[!version_q] + 1'b1;
      end else if (entry_deleted) begin
        version_count_q[!version_q] <= version_count_q[!version_q] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stash_write) begin
      stash_body_q[tuple][stash_write_index] <= '{
          key: stash_write_entry.key,
          prio: stash_write_entry.prio,
          rule: stash_write_entry.rule,
          action: stash_write_entry.action
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q <= 16'hACE1;
    end else begin
      lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
    end
  end

  // Cleanup
  always_comb begin
    for (int way = 0; way < 2; way++) begin
      record_valid[way] = port_grant[way] && port_acc_q[way].we && init_done_q && !clean_busy;
      record_tuple[way] = port_tuple_q[way];
      record_addr[way]  = port_acc_q[way].addr;
    end
  end

  brl_acl_clean #(
      .LIST_DEPTH(LIST_DEPTH)
  ) u_clean (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .upd_clean_start       (clean_start),
      .upd_clean_version     (!version_q),
      .upd_clean_record_valid(record_valid),
      .upd_clean_record_tuple(record_tuple),
      .upd_clean_record_addr (record_addr),
      .clean_upd_issue       (clean_issue),
      .clean_upd_issue_tuple (clean_issue_tuple),
      .clean_upd_issue_acc   (clean_issue_acc),
      .upd_clean_grant       (port_grant),
      .upd_clean_land        (port_land_q),
      .upd_clean_bucket      (port_bucket_q),
      .clean_upd_stash       (clean_stash),
      .clean_upd_free_valid  (clean_free_valid),
      .clean_upd_free_tuple  (clean_free_tuple),
      .clean_upd_free_count  (clean_free_count),
      .clean_upd_finish      (clean_finish),
      .clean_upd_busy        (clean_busy)
  );

endmodule
