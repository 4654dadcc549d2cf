// Route update engine. Each command walks the trie (or the host buckets for a
// /128), plans its copy-on-write, reserves every new array, writes them while
// lookups keep running, and then makes the change visible with one word write.
// The old arrays go to the allocator's quarantine after the commit has been
// performed, and only then is the command completed.
module brl_lpm_upd
  import brl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Commands and completions
    input  logic       cmd_lpmupd_valid,
    input  route_cmd_t cmd_lpmupd_cmd,
    output logic       lpmupd_cmd_ready,
    output logic       lpmupd_cmd_done_valid,
    output status_e    lpmupd_cmd_done_status,
    input  logic       cmd_lpmupd_done_ready,

    // Walks
    output logic        lpmupd_key_walk_valid,
    output walk_req_t   lpmupd_key_walk,
    input  logic        key_lpmupd_walk_ready,
    input  logic        pipe_lpmupd_walk_root_valid,
    input  root_entry_t pipe_lpmupd_walk_root,
    input  logic        pipe_lpmupd_walk_node_valid,
    input  walk_node_t  pipe_lpmupd_walk_node,
    input  logic        pipe_lpmupd_walk_host_valid,
    input  walk_host_t  pipe_lpmupd_walk_host,
    input  logic        pipe_lpmupd_walk_done,

    // Bank requests
    output logic                       lpmupd_arb_root_valid,
    output root_acc_t                  lpmupd_arb_root,
    input  logic                       arb_lpmupd_root_grant,
    output logic      [NUM_LEVELS-1:0] lpmupd_arb_node_valid,
    output node_acc_t [NUM_LEVELS-1:0] lpmupd_arb_node,
    input  logic      [NUM_LEVELS-1:0] arb_lpmupd_node_grant,
    output logic                       lpmupd_arb_res_valid,
    output res_acc_t                   lpmupd_arb_res,
    input  logic                       arb_lpmupd_res_grant,
    output logic      [ HOST_WAYS-1:0] lpmupd_arb_host_valid,
    output host_acc_t [ HOST_WAYS-1:0] lpmupd_arb_host,
    input  logic      [ HOST_WAYS-1:0] arb_lpmupd_host_grant,

    // Bank read data. The root entry comes from the walk, so the root bank
    // is never read here.
    input node_word_t   [NUM_LEVELS-1:0] pipe_upd_node_rdata,
    input res_word_t                     pipe_upd_res_rdata,
    input host_bucket_t                  pipe_upd_host_rdata,

    // Allocator
    output logic        lpmupd_alloc_req_valid,
    output alloc_req_t  lpmupd_alloc_req,
    input  logic        alloc_lpmupd_req_ready,
    input  logic        alloc_lpmupd_rsp_valid,
    input  alloc_rsp_t  alloc_lpmupd_rsp,
    output logic        lpmupd_alloc_free_valid,
    output alloc_free_t lpmupd_alloc_free,
    input  logic        alloc_lpmupd_free_ready,

    // Status
    output logic       lpmupd_init_done,
    output logic       lpmupd_busy,
    output lpm_stats_t lpmupd_cmd_stats
);

  typedef enum logic [3:0] {
    ST_INIT,
    ST_IDLE,
    ST_WALK,
    ST_WALK_WAIT,
    ST_PLAN,
    ST_HOST,
    ST_RESERVE,
    ST_UNDO,
    ST_WRITE,
    ST_COMMIT,
    ST_FREE,
    ST_DONE
  } upd_state_e;

  upd_state_e state_q;
  route_cmd_t cmd_q;
  status_e    status_q;
  logic       host_cmd;

  assign host_cmd = (cmd_q.fam == FAM_V6) && (cmd_q.len == LEN_W'(ADDR_W));

  // Planner
  logic                           walk_start;
  logic                           plan_start;
  logic                           plan_done;
  logic                           plan_early;
  status_e                        plan_status;
  logic        [ ALLOC_BANKS-1:0] plan_alloc_need;
  logic        [ ALLOC_BANKS-1:0] plan_free_need;
  logic        [ALLOC_BANK_W-1:0] free_bank;
  logic                           plan_free_path;
  logic        [ ALLOC_PTR_W-1:0] plan_free_ptr;
  logic        [ALLOC_SIZE_W-1:0] plan_free_size;
  logic                           plan_free_refill;
  logic                           plan_copy_en;
  logic                           plan_copy_res;
  logic        [             3:0] plan_copy_level;
  logic        [ALLOC_BANK_W-1:0] plan_copy_bank;
  logic        [ ALLOC_PTR_W-1:0] plan_copy_old_ptr;
  logic        [ALLOC_SIZE_W-1:0] plan_copy_new_size;
  logic        [ALLOC_SIZE_W-1:0] plan_copy_rank;
  logic        [  NUM_LEVELS-1:0] plan_grow_single;
  logic                           plan_grow_res;
  logic        [             3:0] plan_target_level;
  logic        [             4:0] plan_target_position;
  logic                           plan_commit_root;
  logic        [             3:0] plan_commit_level;
  logic        [  NODE_PTR_W-1:0] plan_commit_addr;
  node_word_t                     plan_commit_node;
  root_entry_t                    plan_commit_root_word;
  logic                           plan_fill_child;
  logic                           plan_fill_res;

  assign walk_start = (state_q == ST_IDLE) && cmd_lpmupd_valid && lpmupd_cmd_ready;
  assign plan_start = (state_q == ST_WALK_WAIT) && pipe_lpmupd_walk_done && !host_cmd;

  brl_lpm_plan u_plan (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .walk_start                 (walk_start),
      .pipe_lpmupd_walk_root_valid(pipe_lpmupd_walk_root_valid),
      .pipe_lpmupd_walk_root      (pipe_lpmupd_walk_root),
      .pipe_lpmupd_walk_node_valid(pipe_lpmupd_walk_node_valid),
      .pipe_lpmupd_walk_node      (pipe_lpmupd_walk_node),
      .cmd_del                    (cmd_q.del),
      .cmd_len                    (cmd_q.len),
      .cmd_pfx                    (cmd_q.pfx),
      .cmd_nh                     (cmd_q.nh),
      .plan_start                 (plan_start),
      .plan_done                  (plan_done),
      .plan_early                 (plan_early),
      .plan_status                (plan_status),
      .plan_alloc_need            (plan_alloc_need),
      .plan_free_need             (plan_free_need),
      .free_bank                  (free_bank),
      .plan_free_path             (plan_free_path),
      .plan_free_ptr              (plan_free_ptr),
      .plan_free_size             (plan_free_size),
      .plan_free_refill           (plan_free_refill),
      .plan_copy_en               (plan_copy_en),
      .plan_copy_res              (plan_copy_res),
      .plan_copy_level            (plan_copy_level),
      .plan_copy_bank             (plan_copy_bank),
      .plan_copy_old_ptr          (plan_copy_old_ptr),
      .plan_copy_new_size         (plan_copy_new_size),
      .plan_copy_rank             (plan_copy_rank),
      .plan_grow_single           (plan_grow_single),
      .plan_grow_res              (plan_grow_res),
      .plan_target_level          (plan_target_level),
      .plan_target_position       (plan_target_position),
      .plan_commit_root           (plan_commit_root),
      .plan_commit_level          (plan_commit_level),
      .plan_commit_addr           (plan_commit_addr),
      .plan_commit_node           (plan_commit_node),
      .plan_commit_root_word      (plan_commit_root_word),
      .plan_fill_child            (plan_fill_child),
      .plan_fill_res              (plan_fill_res)
  );

  // Reservations and frees
  logic                                    reserve_load;
  logic                                    reserve_run;
  logic                                    reserve_settled;
  logic                                    reserve_failed;
  logic [ALLOC_BANKS-1:0][ALLOC_PTR_W-1:0] ptr_q;
  logic [ALLOC_PTR_W-1:0]                  copy_new_ptr;
  logic                                    free_load;
  logic                                    undo_load;
  logic                                    free_settled;
  logic                                    commit_grant;

  assign reserve_load = (state_q == ST_PLAN) && plan_done && !plan_early;
  assign reserve_run  = state_q == ST_RESERVE;
  assign undo_load    = (state_q == ST_RESERVE) && reserve_settled && reserve_failed;
  assign free_load    = (state_q == ST_COMMIT) && commit_grant;

  brl_lpm_reserve u_reserve (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .walk_node_valid        (pipe_lpmupd_walk_node_valid),
      .walk_node_level        (pipe_lpmupd_walk_node.level),
      .walk_node_addr         (pipe_lpmupd_walk_node.addr),
      .reserve_load           (reserve_load),
      .reserve_need           (plan_alloc_need),
      .reserve_run            (reserve_run),
      .reserve_for_delete     (cmd_q.del),
      .copy_en                (plan_copy_en),
      .copy_bank              (plan_copy_bank),
      .copy_size              (plan_copy_new_size),
      .reserve_settled        (reserve_settled),
      .reserve_failed         (reserve_failed),
      .reserve_ptr            (ptr_q),
      .reserve_copy_ptr       (copy_new_ptr),
      .free_load              (free_load),
      .free_need              (plan_free_need),
      .undo_load              (undo_load),
      .free_run               (state_q == ST_FREE),
      .undo_run               (state_q == ST_UNDO),
      .free_bank              (free_bank),
      .free_path              (plan_free_path),
      .free_ptr               (plan_free_ptr),
      .free_size              (plan_free_size),
      .free_refill            (plan_free_refill),
      .free_settled           (free_settled),
      .lpmupd_alloc_req_valid (lpmupd_alloc_req_valid),
      .lpmupd_alloc_req       (lpmupd_alloc_req),
      .alloc_lpmupd_req_ready (alloc_lpmupd_req_ready),
      .alloc_lpmupd_rsp_valid (alloc_lpmupd_rsp_valid),
      .alloc_lpmupd_rsp       (alloc_lpmupd_rsp),
      .lpmupd_alloc_free_valid(lpmupd_alloc_free_valid),
      .lpmupd_alloc_free      (lpmupd_alloc_free),
      .alloc_lpmupd_free_ready(alloc_lpmupd_free_ready)
  );

  // New node word per level
  function automatic node_word_t grow_word(input int level);
    node_word_t word;
    word = '0;
    if (4'(level) == plan_target_level) begin
      word.ibm[plan_target_position] = 1'b1;
      word.res_ptr                   = RES_SLOT_W'(ptr_q[RES_BANK]);
    end else begin
      word.ebm[addr_nibble(cmd_q.pfx, level)] = 1'b1;
      word.child_ptr = NODE_PTR_W'(ptr_q[(level+1)%NUM_LEVELS]);
    end
    return word;
  endfunction

  node_word_t copy_insert_node;

  always_comb begin
    copy_insert_node = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      copy_insert_node = copy_insert_node |
          (grow_word(level) & {$bits(node_word_t) {plan_copy_level == 4'(level)}});
    end
  end

  // Array copy
  logic      copy_start;
  logic      copy_busy;
  logic      copy_node_valid;
  node_acc_t copy_node;
  logic      copy_node_grant;
  logic      copy_res_valid;
  res_acc_t  copy_res_acc;
  logic      copy_res_grant;

  assign copy_start = (state_q == ST_RESERVE) && reserve_settled && !reserve_failed && plan_copy_en;

  brl_lpm_copy u_copy (
      .clk                (clk),
      .rst_n              (rst_n),
      .copy_start         (copy_start),
      .copy_res           (plan_copy_res),
      .copy_level         (plan_copy_level),
      .copy_insert        (!cmd_q.del),
      .copy_old_ptr       (plan_copy_old_ptr),
      .copy_new_ptr       (copy_new_ptr),
      .copy_new_size      (plan_copy_new_size),
      .copy_rank          (plan_copy_rank),
      .copy_insert_node   (copy_insert_node),
      .copy_insert_nh     (cmd_q.nh),
      .copy_busy          (copy_busy),
      .copy_node_valid    (copy_node_valid),
      .copy_node          (copy_node),
      .copy_node_grant    (copy_node_grant),
      .copy_res_valid     (copy_res_valid),
      .copy_res_acc       (copy_res_acc),
      .copy_res_grant     (copy_res_grant),
      .pipe_upd_node_rdata(pipe_upd_node_rdata),
      .pipe_upd_res_rdata (pipe_upd_res_rdata)
  );

  // Host routes
  logic                      host_start;
  logic                      host_done;
  status_e                   host_status;
  logic                      host_init_done;
  logic      [HOST_WAYS-1:0] host_valid;
  host_acc_t                 host_acc;

  assign host_start = (state_q == ST_WALK_WAIT) && pipe_lpmupd_walk_done && host_cmd;

  brl_lpm_host u_host (
      .clk                (clk),
      .rst_n              (rst_n),
      .walk_host_valid    (pipe_lpmupd_walk_host_valid),
      .walk_host_addr     (pipe_lpmupd_walk_host.addr),
      .host_start         (host_start),
      .cmd_del            (cmd_q.del),
      .cmd_vrf            (cmd_q.vrf),
      .cmd_pfx            (cmd_q.pfx),
      .cmd_nh             (cmd_q.nh),
      .host_done          (host_done),
      .host_status        (host_status),
      .host_init_done     (host_init_done),
      .host_valid         (host_valid),
      .host_acc           (host_acc),
      .host_grant         (arb_lpmupd_host_grant),
      .pipe_upd_host_rdata(pipe_upd_host_rdata)
  );

  // Single-word arrays of a new path
  logic        [NUM_LEVELS-1:0] single_pending_q;
  logic                         res_single_pending_q;

  // Commit word with new pointers
  logic                         commit_valid_q;
  node_word_t                   commit_node;
  root_entry_t                  commit_root_word;
  node_word_t                   commit_word_q;

  always_comb begin
    commit_node      = plan_commit_node;
    commit_root_word = plan_commit_root_word;
    if (plan_fill_child) begin
      commit_node.child_ptr     = NODE_PTR_W'(copy_new_ptr);
      commit_root_word.node_ptr = NODE_PTR_W'(copy_new_ptr);
    end
    if (plan_fill_res) begin
      commit_node.res_ptr = RES_SLOT_W'(ptr_q[RES_BANK]);
    end
  end

  // The root word shares the commit register with the node word
  always_ff @(posedge clk) begin
    if (state_q == ST_WRITE) begin
      commit_word_q <= plan_commit_root ? node_word_t'(commit_root_word) : commit_node;
    end
  end

  // Root table clear after reset
  logic [ROOT_AW-1:0] init_root_addr_q;
  logic               init_root_done_q;
  logic               init_root_valid;

  assign init_root_valid = (state_q == ST_INIT) && !init_root_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_root_addr_q <= '0;
      init_root_done_q <= 1'b0;
    end else if (init_root_valid && arb_lpmupd_root_grant) begin
      init_root_addr_q <= init_root_addr_q + 1'b1;
      init_root_done_q <= init_root_addr_q == ROOT_AW'(ROOT_ENTRIES - 1);
    end
  end

  // Bank ports. The copy and the commit never overlap, so they share one
  // access that every level sees, and a level's own new node overrides it.
  node_acc_t                  shared_node;
  logic      [NUM_LEVELS-1:0] copy_node_sel;
  logic      [NUM_LEVELS-1:0] single_sel;
  logic      [NUM_LEVELS-1:0] commit_node_sel;
  logic                       commit_root_sel;
  logic                       single_res_sel;

  always_comb begin
    if (copy_busy) begin
      shared_node = copy_node;
    end else begin
      shared_node       = '0;
      shared_node.we    = 1'b1;
      shared_node.addr  = plan_commit_addr;
      shared_node.wdata = commit_word_q;
    end

    for (int level = 0; level < NUM_LEVELS; level++) begin
      copy_node_sel[level] = copy_node_valid && (plan_copy_level == 4'(level));
      single_sel[level] = single_pending_q[level] && !copy_node_sel[level];
      commit_node_sel[level] = commit_valid_q && !plan_commit_root &&
          (plan_commit_level == 4'(level)) && !copy_node_sel[level] && !single_sel[level];

      lpmupd_arb_node_valid[level] = copy_node_sel[level] || single_sel[level] ||
          commit_node_sel[level];
      if (single_sel[level]) begin
        lpmupd_arb_node[level].we    = 1'b1;
        lpmupd_arb_node[level].addr  = NODE_PTR_W'(ptr_q[level]);
        lpmupd_arb_node[level].wdata = grow_word(level);
      end else begin
        lpmupd_arb_node[level] = shared_node;
      end
    end

    single_res_sel       = res_single_pending_q && !copy_res_valid;
    lpmupd_arb_res_valid = copy_res_valid || single_res_sel;
    if (copy_res_valid) begin
      lpmupd_arb_res = copy_res_acc;
    end else begin
      lpmupd_arb_res         = '0;
      lpmupd_arb_res.addr    = RES_AW'(ptr_q[RES_BANK][ALLOC_PTR_W-1:2]);
      lpmupd_arb_res.wdata   = {RES_LANES{cmd_q.nh}};
      lpmupd_arb_res.lane_we = RES_LANES'(1) << ptr_q[RES_BANK][1:0];
    end

    commit_root_sel = commit_valid_q && plan_commit_root;
    lpmupd_arb_root_valid = init_root_valid || commit_root_sel;
    lpmupd_arb_root.we = 1'b1;
    lpmupd_arb_root.addr = init_root_valid ? init_root_addr_q : {cmd_q.vrf[ROOT_AW-2:0], cmd_q.fam};
    lpmupd_arb_root.wdata = init_root_valid ? '0 :
        root_entry_t'(commit_word_q[$bits(root_entry_t)-1:0]);

    for (int way = 0; way < HOST_WAYS; way++) begin
      lpmupd_arb_host_valid[way] = host_valid[way];
      lpmupd_arb_host[way]       = host_acc;
    end
  end

  // Grants of the shared requests
  assign copy_node_grant = (arb_lpmupd_node_grant & copy_node_sel) != '0;
  assign copy_res_grant = arb_lpmupd_res_grant && copy_res_valid;
  assign commit_grant = commit_root_sel ? arb_lpmupd_root_grant :
      ((arb_lpmupd_node_grant & commit_node_sel) != '0);

  // Command sequence
  logic write_settled;

  assign write_settled = !copy_busy && (single_pending_q == '0) && !res_single_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q              <= ST_INIT;
      cmd_q                <= '0;
      status_q             <= STATUS_OK;
      single_pending_q     <= '0;
      res_single_pending_q <= 1'b0;
      commit_valid_q       <= 1'b0;
      lpmupd_init_done     <= 1'b0;
    end else begin
      // Single writes retire on their grants
      for (int level = 0; level < NUM_LEVELS; level++) begin
        if (single_sel[level] && arb_lpmupd_node_grant[level]) begin
          single_pending_q[level] <= 1'b0;
        end
      end
      if (single_res_sel && arb_lpmupd_res_grant) begin
        res_single_pending_q <= 1'b0;
      end

      unique case (state_q)
        ST_INIT: begin
          if (init_root_done_q && host_init_done) begin
            lpmupd_init_done <= 1'b1;
            state_q          <= ST_IDLE;
          end
        end

        ST_IDLE: begin
          if (cmd_lpmupd_valid) begin
            cmd_q   <= cmd_lpmupd_cmd;
            state_q <= ST_WALK;
          end
        end

        ST_WALK: begin
          if (key_lpmupd_walk_ready) begin
            state_q <= ST_WALK_WAIT;
          end
        end

        ST_WALK_WAIT: begin
          if (pipe_lpmupd_walk_done) begin
            state_q <= host_cmd ? ST_HOST : ST_PLAN;
          end
        end

        ST_HOST: begin
          if (host_done) begin
            status_q <= host_status;
            state_q  <= ST_DONE;
          end
        end

        ST_PLAN: begin
          if (plan_done) begin
            status_q <= plan_status;
            state_q  <= plan_early ? ST_DONE : ST_RESERVE;
          end
        end

        // Every array is reserved before anything is written
        ST_RESERVE: begin
          if (reserve_settled) begin
            if (reserve_failed) begin
              state_q <= ST_UNDO;
            end else begin
              single_pending_q     <= plan_grow_single;
              res_single_pending_q <= plan_grow_res;
              state_q              <= ST_WRITE;
            end
          end
        end

        // Commit after every new-array write is performed
        ST_WRITE: begin
          if (write_settled) begin
            commit_valid_q <= 1'b1;
            state_q        <= ST_COMMIT;
          end
        end

        ST_COMMIT: begin
          if (commit_grant) begin
            commit_valid_q <= 1'b0;
            state_q        <= ST_FREE;
          end
        end

        ST_UNDO: begin
          if (free_settled) begin
            status_q <= STATUS_TABLE_FULL;
            state_q  <= ST_DONE;
          end
        end

        ST_FREE: begin
          if (free_settled) begin
            status_q <= STATUS_OK;
            state_q  <= ST_DONE;
          end
        end

        ST_DONE: begin
          if (cmd_lpmupd_done_ready) begin
            state_q <= ST_IDLE;
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign lpmupd_cmd_ready       = (state_q == ST_IDLE);
  assign lpmupd_busy            = (state_q != ST_IDLE) && (state_q != ST_INIT);
  assign lpmupd_cmd_done_valid  = (state_q == ST_DONE);
  assign lpmupd_cmd_done_status = status_q;

  always_comb begin
    lpmupd_key_walk_valid = state_q == ST_WALK;
    lpmupd_key_walk.vrf   = cmd_q.vrf;
    lpmupd_key_walk.fam   = cmd_q.fam;
    lpmupd_key_walk.addr  = cmd_q.pfx;
    lpmupd_key_walk.len   = cmd_q.len;
  end

  // Route counts
  logic count_up;
  logic count_down;

  assign count_up   = lpmupd_cmd_done_valid && cmd_lpmupd_done_ready && (status_q == STATUS_OK) &&
      !cmd_q.del;
  assign count_down = lpmupd_cmd_done_valid && cmd_lpmupd_done_ready && (status_q == STATUS_OK) &&
      cmd_q.del;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lpmupd_cmd_stats <= '0;
    end else if (count_up || count_down) begin
      if (host_cmd) begin
        lpmupd_cmd_stats.host_routes <= count_up ? lpmupd_cmd_stats.host_routes + 1'b1 :
            lpmupd_cmd_stats.host_routes - 1'b1;
      end else if (cmd_q.fam == FAM_V6) begin
        lpmupd_cmd_stats.routes_v6 <= count_up ? lpmupd_cmd_stats.routes_v6 + 1'b1 :
            lpmupd_cmd_stats.routes_v6 - 1'b1;
      end else begin
        lpmupd_cmd_stats.routes_v4 <= count_up ? lpmupd_cmd_stats.routes_v4 + 1'b1 :
            lpmupd_cmd_stats.routes_v4 - 1'b1;
      end
    end
  end

endmodule
