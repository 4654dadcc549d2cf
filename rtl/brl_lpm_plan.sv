// Route command planner for brl_lpm_upd. We keep what the walk reported, then
// in three registered steps work out whether the command is a duplicate or a
// miss, which arrays it reserves and frees, how its one array copy runs and
// which word it commits.
module brl_lpm_plan
  import brl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Walk reports
    input logic        walk_start,
    input logic        pipe_lpmupd_walk_root_valid,
    input root_entry_t pipe_lpmupd_walk_root,
    input logic        pipe_lpmupd_walk_node_valid,
    input walk_node_t  pipe_lpmupd_walk_node,

    // Command and plan handshake
    input  logic              cmd_del,
    input  logic [ LEN_W-1:0] cmd_len,
    input  logic [ADDR_W-1:0] cmd_pfx,
    input  logic [  NH_W-1:0] cmd_nh,
    input  logic              plan_start,
    output logic              plan_done,

    // Outcome
    output logic    plan_early,
    output status_e plan_status,

    // Reservations and frees
    output logic [ALLOC_BANKS-1:0]                   plan_alloc_need,
    output logic [ALLOC_BANKS-1:0][ALLOC_SIZE_W-1:0] plan_alloc_size,
    output logic [ALLOC_BANKS-1:0]                   plan_free_need,
    output logic [ALLOC_BANKS-1:0][ ALLOC_PTR_W-1:0] plan_free_ptr,
    output logic [ALLOC_BANKS-1:0][ALLOC_SIZE_W-1:0] plan_free_size,
    output logic [ALLOC_BANKS-1:0]                   plan_free_refill,

    // Array copy
    output logic                    plan_copy_en,
    output logic                    plan_copy_res,
    output logic [             3:0] plan_copy_level,
    output logic                    plan_copy_insert,
    output logic [ ALLOC_PTR_W-1:0] plan_copy_old_ptr,
    output logic [ALLOC_SIZE_W-1:0] plan_copy_old_size,
    output logic [ALLOC_SIZE_W-1:0] plan_copy_rank,

    // New path below the last node
    output logic [NUM_LEVELS-1:0] plan_grow_single,
    output logic                  plan_grow_res,
    output logic [           3:0] plan_target_level,
    output logic [           4:0] plan_target_pos,

    // Commit word
    output logic                           plan_commit_root,
    output logic        [             3:0] plan_commit_level,
    output logic        [  NODE_PTR_W-1:0] plan_commit_addr,
    output node_word_t                     plan_commit_node,
    output root_entry_t                    plan_commit_root_word,
    output logic                           plan_fill_child,
    output logic                           plan_fill_res,
    output logic        [ALLOC_BANK_W-1:0] plan_fill_bank
);

  localparam int LEVEL_W = 4;
  localparam int BANK_W = LEVEL_W + 1;

  function automatic logic [ALLOC_SIZE_W-1:0] count_ones(input logic [IBM_W-1:0] bits);
    logic [ALLOC_SIZE_W-1:0] total;
    total = '0;
    for (int i = 0; i < IBM_W; i++) begin
      total = total + ALLOC_SIZE_W'(bits[i]);
    end
    return total;
  endfunction

  // Walk capture
  root_entry_t                                  root_q;
  node_word_t  [NUM_LEVELS-1:0]                 path_word_q;
  logic        [NUM_LEVELS-1:0][NODE_PTR_W-1:0] path_addr_q;
  logic        [NUM_LEVELS-1:0]                 path_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_valid_q <= '0;
    end else if (walk_start) begin
      path_valid_q <= '0;
    end else if (pipe_lpmupd_walk_node_valid) begin
      path_valid_q[pipe_lpmupd_walk_node.level] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_lpmupd_walk_root_valid) begin
      root_q <= pipe_lpmupd_walk_root;
    end
    if (pipe_lpmupd_walk_node_valid) begin
      path_word_q[pipe_lpmupd_walk_node.level] <= pipe_lpmupd_walk_node.word;
      path_addr_q[pipe_lpmupd_walk_node.level] <= pipe_lpmupd_walk_node.addr;
    end
  end

  // Target, last node and survivor
  logic                  valid_s1;
  logic                  zero_len_s1;
  logic [   LEVEL_W-1:0] target_s1;
  logic [           4:0] pos_s1;
  logic                  last_any_s1;
  logic [   LEVEL_W-1:0] last_s1;
  logic                  keep_any_s1;
  logic [   LEVEL_W-1:0] keep_s1;

  logic [           5:0] len_less_one;
  logic [   LEVEL_W-1:0] target_level;
  logic [           2:0] target_depth;
  logic [NUM_LEVELS-1:0] survive;
  logic                  last_any;
  logic [   LEVEL_W-1:0] last_level;
  logic                  keep_any;
  logic [   LEVEL_W-1:0] keep_level;

  assign len_less_one = 6'(cmd_len - 1'b1);
  assign target_level = len_less_one[LEVEL_W+1:2];
  assign target_depth = {1'b0, len_less_one[1:0]} + 3'd1;

  always_comb begin
    last_any   = 1'b0;
    last_level = '0;
    for (int i = 0; i < NUM_LEVELS; i++) begin
      if (path_valid_q[i]) begin
        last_any   = 1'b1;
        last_level = LEVEL_W'(i);
      end
    end
  end

  // Levels kept by a collapse
  always_comb begin
    keep_any   = 1'b0;
    keep_level = '0;
    for (int i = 0; i < NUM_LEVELS; i++) begin
      survive[i] = path_valid_q[i] && (LEVEL_W'(i) < target_level) &&
          ((path_word_q[i].ibm != '0) ||
           ((path_word_q[i].ebm & (path_word_q[i].ebm - 1'b1)) != '0));
      if (survive[i]) begin
        keep_any   = 1'b1;
        keep_level = LEVEL_W'(i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= plan_start;
    end
  end

  always_ff @(posedge clk) begin
    if (plan_start) begin
      zero_len_s1 <= cmd_len == '0;
      target_s1   <= target_level;
      pos_s1      <= ibm_pos(target_depth, addr_nibble(cmd_pfx, int'(target_level)));
      last_any_s1 <= last_any;
      last_s1     <= last_level;
      keep_any_s1 <= keep_any;
      keep_s1     <= keep_level;
    end
  end

  // Words of the chosen nodes
  logic                        valid_s2;
  logic                        zero_len_s2;
  logic       [   LEVEL_W-1:0] target_s2;
  logic       [           4:0] pos_s2;
  logic                        target_exists_s2;
  logic                        last_any_s2;
  logic       [   LEVEL_W-1:0] last_s2;
  node_word_t                  last_word_s2;
  logic       [NODE_PTR_W-1:0] last_addr_s2;
  logic       [           3:0] last_nibble_s2;
  logic                        keep_any_s2;
  logic       [   LEVEL_W-1:0] keep_s2;
  node_word_t                  keep_word_s2;
  logic       [NODE_PTR_W-1:0] keep_addr_s2;
  logic       [           3:0] keep_nibble_s2;
  logic       [NUM_LEVELS-1:0] removed_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      zero_len_s2      <= zero_len_s1;
      target_s2        <= target_s1;
      pos_s2           <= pos_s1;
      target_exists_s2 <= last_any_s1 && (last_s1 == target_s1);
      last_any_s2      <= last_any_s1;
      last_s2          <= last_s1;
      last_word_s2     <= path_word_q[last_s1];
      last_addr_s2     <= path_addr_q[last_s1];
      last_nibble_s2   <= addr_nibble(cmd_pfx, int'(last_s1));
      keep_any_s2      <= keep_any_s1;
      keep_s2          <= keep_s1;
      keep_word_s2     <= path_word_q[keep_s1];
      keep_addr_s2     <= path_addr_q[keep_s1];
      keep_nibble_s2   <= addr_nibble(cmd_pfx, int'(keep_s1));
      for (int i = 0; i < NUM_LEVELS; i++) begin
        removed_s2[i] <= (LEVEL_W'(i) <= target_s1) && (!keep_any_s1 || (LEVEL_W'(i) > keep_s1));
      end
    end
  end

  // Case, status and tables
  logic [       IBM_W-1:0] pos_bit;
  logic [       IBM_W-1:0] pos_below;
  logic [       EBM_W-1:0] last_bit;
  logic [       EBM_W-1:0] last_below;
  logic [       EBM_W-1:0] keep_bit;
  logic [       EBM_W-1:0] keep_below;
  logic                    prefix_hit;
  logic                    node_keeps;
  logic [ALLOC_SIZE_W-1:0] res_count;
  logic [ALLOC_SIZE_W-1:0] res_rank;
  logic [ALLOC_SIZE_W-1:0] last_count;
  logic [ALLOC_SIZE_W-1:0] last_rank;
  logic [ALLOC_SIZE_W-1:0] keep_count;
  logic [ALLOC_SIZE_W-1:0] keep_rank;
  logic [      BANK_W-1:0] grow_bank;
  logic [      BANK_W-1:0] keep_bank;

  assign pos_bit    = IBM_W'(1) << pos_s2;
  assign pos_below  = pos_bit - 1'b1;
  assign last_bit   = EBM_W'(1) << last_nibble_s2;
  assign last_below = last_bit - 1'b1;
  assign keep_bit   = EBM_W'(1) << keep_nibble_s2;
  assign keep_below = keep_bit - 1'b1;
  assign prefix_hit = target_exists_s2 && ((last_word_s2.ibm & pos_bit) != '0);
  assign node_keeps = ((last_word_s2.ibm & ~pos_bit) != '0) || (last_word_s2.ebm != '0);
  assign res_count  = count_ones(last_word_s2.ibm);
  assign res_rank   = count_ones(last_word_s2.ibm & pos_below);
  assign last_count = count_ones(IBM_W'(last_word_s2.ebm));
  assign last_rank  = count_ones(IBM_W'(last_word_s2.ebm & last_below));
  assign keep_count = count_ones(IBM_W'(keep_word_s2.ebm));
  assign keep_rank  = count_ones(IBM_W'(keep_word_s2.ebm & keep_below));

  // Bank of the changed child array. Bank 0 means the root entry owns it.
  assign grow_bank  = last_any_s2 ? {1'b0, last_s2} + 1'b1 : '0;
  assign keep_bank  = keep_any_s2 ? {1'b0, keep_s2} + 1'b1 : '0;

  logic                                             early_n;
  status_e                                          status_n;
  logic        [ ALLOC_BANKS-1:0]                   alloc_need_n;
  logic        [ ALLOC_BANKS-1:0][ALLOC_SIZE_W-1:0] alloc_size_n;
  logic        [ ALLOC_BANKS-1:0]                   free_need_n;
  logic        [ ALLOC_BANKS-1:0][ ALLOC_PTR_W-1:0] free_ptr_n;
  logic        [ ALLOC_BANKS-1:0][ALLOC_SIZE_W-1:0] free_size_n;
  logic        [ ALLOC_BANKS-1:0]                   free_refill_n;
  logic                                             copy_en_n;
  logic                                             copy_res_n;
  logic        [     LEVEL_W-1:0]                   copy_level_n;
  logic                                             copy_insert_n;
  logic        [ ALLOC_PTR_W-1:0]                   copy_old_ptr_n;
  logic        [ALLOC_SIZE_W-1:0]                   copy_old_size_n;
  logic        [ALLOC_SIZE_W-1:0]                   copy_rank_n;
  logic        [  NUM_LEVELS-1:0]                   grow_single_n;
  logic                                             grow_res_n;
  logic                                             commit_root_n;
  logic        [     LEVEL_W-1:0]                   commit_level_n;
  logic        [  NODE_PTR_W-1:0]                   commit_addr_n;
  node_word_t                                       commit_node_n;
  root_entry_t                                      commit_root_word_n;
  logic                                             fill_child_n;
  logic                                             fill_res_n;
  logic        [ALLOC_BANK_W-1:0]                   fill_bank_n;

  always_comb begin
    early_n            = 1'b0;
    status_n           = STATUS_OK;
    alloc_need_n       = '0;
    alloc_size_n       = '0;
    free_need_n        = '0;
    free_ptr_n         = '0;
    free_size_n        = '0;
    free_refill_n      = '0;
    copy_en_n          = 1'b0;
    copy_res_n         = 1'b0;
    copy_level_n       = '0;
    copy_insert_n      = ~cmd_del;
    copy_old_ptr_n     = '0;
    copy_old_size_n    = '0;
    copy_rank_n        = '0;
    grow_single_n      = '0;
    grow_res_n         = 1'b0;
    commit_root_n      = 1'b0;
    commit_level_n     = target_s2;
    commit_addr_n      = last_addr_s2;
    commit_node_n      = last_word_s2;
    commit_root_word_n = root_q;
    fill_child_n       = 1'b0;
    fill_res_n         = 1'b0;
    fill_bank_n        = ALLOC_BANK_W'(RES_BANK);

    if (zero_len_s2) begin
      // Default route in the root entry
      commit_root_n = 1'b1;
      if (!cmd_del && root_q.def_valid) begin
        early_n  = 1'b1;
        status_n = STATUS_DUPLICATE;
      end else if (cmd_del && !root_q.def_valid) begin
        early_n  = 1'b1;
        status_n = STATUS_NOT_FOUND;
      end
      commit_root_word_n.def_valid = ~cmd_del;
      commit_root_word_n.def_nh    = cmd_del ? '0 : cmd_nh;

    end else if (!cmd_del && prefix_hit) begin
      early_n  = 1'b1;
      status_n = STATUS_DUPLICATE;

    end else if (!cmd_del && target_exists_s2) begin
      // Add into an existing node
      alloc_need_n[RES_BANK] = 1'b1;
      alloc_size_n[RES_BANK] = res_count + 1'b1;
      free_need_n[RES_BANK]  = res_count != '0;
      free_ptr_n[RES_BANK]   = ALLOC_PTR_W'(last_word_s2.res_ptr);
      free_size_n[RES_BANK]  = res_count;
      copy_en_n              = 1'b1;
      copy_res_n             = 1'b1;
      copy_old_ptr_n         = ALLOC_PTR_W'(last_word_s2.res_ptr);
      copy_old_size_n        = res_count;
      copy_rank_n            = res_rank;
      commit_node_n.ibm      = last_word_s2.ibm | pos_bit;
      fill_res_n             = 1'b1;

    end else if (!cmd_del) begin
      // Add below the last node
      alloc_need_n[grow_bank] = 1'b1;
      alloc_size_n[grow_bank] = last_any_s2 ? last_count + 1'b1 : ALLOC_SIZE_W'(1);
      for (int i = 0; i < NUM_LEVELS; i++) begin
        if (BANK_W'(i) > grow_bank && LEVEL_W'(i) <= target_s2) begin
          alloc_need_n[i]  = 1'b1;
          alloc_size_n[i]  = ALLOC_SIZE_W'(1);
          grow_single_n[i] = 1'b1;
        end
      end
      alloc_need_n[RES_BANK] = 1'b1;
      alloc_size_n[RES_BANK] = ALLOC_SIZE_W'(1);
      grow_res_n             = 1'b1;
      fill_child_n           = 1'b1;
      fill_bank_n            = ALLOC_BANK_W'(grow_bank);
      if (last_any_s2) begin
        copy_en_n              = 1'b1;
        copy_level_n           = grow_bank[LEVEL_W-1:0];
        copy_old_ptr_n         = ALLOC_PTR_W'(last_word_s2.child_ptr);
        copy_old_size_n        = last_count;
        copy_rank_n            = last_rank;
        free_need_n[grow_bank] = last_count != '0;
        free_ptr_n[grow_bank]  = ALLOC_PTR_W'(last_word_s2.child_ptr);
        free_size_n[grow_bank] = last_count;
        commit_level_n         = last_s2;
        commit_addr_n          = last_addr_s2;
        commit_node_n          = last_word_s2;
        commit_node_n.ebm      = last_word_s2.ebm | last_bit;
      end else begin
        // New level-0 node under the root
        grow_single_n[0]              = 1'b1;
        commit_root_n                 = 1'b1;
        commit_root_word_n.node_valid = 1'b1;
      end

    end else if (!prefix_hit) begin
      early_n  = 1'b1;
      status_n = STATUS_NOT_FOUND;

    end else if (node_keeps) begin
      // Delete, node stays
      alloc_need_n[RES_BANK]  = res_count != ALLOC_SIZE_W'(1);
      alloc_size_n[RES_BANK]  = res_count - 1'b1;
      free_need_n[RES_BANK]   = 1'b1;
      free_ptr_n[RES_BANK]    = ALLOC_PTR_W'(last_word_s2.res_ptr);
      free_size_n[RES_BANK]   = res_count;
      free_refill_n[RES_BANK] = res_count != ALLOC_SIZE_W'(1);
      copy_en_n               = res_count != ALLOC_SIZE_W'(1);
      copy_res_n              = 1'b1;
      copy_old_ptr_n          = ALLOC_PTR_W'(last_word_s2.res_ptr);
      copy_old_size_n         = res_count;
      copy_rank_n             = res_rank;
      commit_node_n.ibm       = last_word_s2.ibm & ~pos_bit;
      commit_node_n.res_ptr   = '0;
      fill_res_n              = res_count != ALLOC_SIZE_W'(1);

    end else begin
      // Delete with collapse
      free_need_n[RES_BANK] = 1'b1;
      free_ptr_n[RES_BANK]  = ALLOC_PTR_W'(last_word_s2.res_ptr);
      free_size_n[RES_BANK] = ALLOC_SIZE_W'(1);
      for (int i = 0; i < NUM_LEVELS - 1; i++) begin
        if (removed_s2[i] && LEVEL_W'(i) < target_s2) begin
          free_need_n[i+1] = 1'b1;
          free_ptr_n[i+1]  = ALLOC_PTR_W'(path_word_q[i].child_ptr);
          free_size_n[i+1] = ALLOC_SIZE_W'(1);
        end
      end
      if (keep_any_s2) begin
        alloc_need_n[keep_bank]  = keep_count != ALLOC_SIZE_W'(1);
        alloc_size_n[keep_bank]  = keep_count - 1'b1;
        free_need_n[keep_bank]   = 1'b1;
        free_ptr_n[keep_bank]    = ALLOC_PTR_W'(keep_word_s2.child_ptr);
        free_size_n[keep_bank]   = keep_count;
        free_refill_n[keep_bank] = keep_count != ALLOC_SIZE_W'(1);
        copy_en_n                = keep_count != ALLOC_SIZE_W'(1);
        copy_level_n             = keep_bank[LEVEL_W-1:0];
        copy_old_ptr_n           = ALLOC_PTR_W'(keep_word_s2.child_ptr);
        copy_old_size_n          = keep_count;
        copy_rank_n              = keep_rank;
        commit_level_n           = keep_s2;
        commit_addr_n            = keep_addr_s2;
        commit_node_n            = keep_word_s2;
        commit_node_n.ebm        = keep_word_s2.ebm & ~keep_bit;
        fill_child_n             = keep_count != ALLOC_SIZE_W'(1);
        fill_bank_n              = ALLOC_BANK_W'(keep_bank);
        if (keep_count == ALLOC_SIZE_W'(1)) begin
          commit_node_n.child_ptr = '0;
        end
      end else begin
        free_need_n[0]                = 1'b1;
        free_ptr_n[0]                 = ALLOC_PTR_W'(root_q.node_ptr);
        free_size_n[0]                = ALLOC_SIZE_W'(1);
        commit_root_n                 = 1'b1;
        commit_root_word_n.node_valid = 1'b0;
        commit_root_word_n.node_ptr   = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_done <= 1'b0;
    end else begin
      plan_done <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      plan_early            <= early_n;
      plan_status           <= status_n;
      plan_alloc_need       <= early_n ? '0 : alloc_need_n;
      plan_alloc_size       <= alloc_size_n;
      plan_free_need        <= early_n ? '0 : free_need_n;
      plan_free_ptr         <= free_ptr_n;
      plan_free_size        <= free_size_n;
      plan_free_refill      <= free_refill_n;
      plan_copy_en          <= copy_en_n && !early_n;
      plan_copy_res         <= copy_res_n;
      plan_copy_level       <= copy_level_n;
      plan_copy_insert      <= copy_insert_n;
      plan_copy_old_ptr     <= copy_old_ptr_n;
      plan_copy_old_size    <= copy_old_size_n;
      plan_copy_rank        <= copy_rank_n;
      plan_grow_single      <= early_n ? '0 : grow_single_n;
      plan_grow_res         <= grow_res_n && !early_n;
      plan_target_level     <= target_s2;
      plan_target_pos       <= pos_s2;
      plan_commit_root      <= commit_root_n;
      plan_commit_level     <= commit_level_n;
      plan_commit_addr      <= commit_addr_n;
      plan_commit_node      <= commit_node_n;
      plan_commit_root_word <= commit_root_word_n;
      plan_fill_child       <= fill_child_n;
      plan_fill_res         <= fill_res_n;
      plan_fill_bank        <= fill_bank_n;
    end
  end

endmodule
