// Route command planner for brl_lpm_upd. While the walk runs we keep only the
// deepest node and the deepest node that would survive a collapse, and the
// engine keeps the address of every node on the path. After the walk, two
// registered steps decide whether the command is a duplicate or a miss, which
// arrays it reserves and frees, how its one array copy runs and which word it
// commits.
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

    // Plan outcome
    output logic    plan_early,
    output status_e plan_status,

    // Array reservations
    output logic [ALLOC_BANKS-1:0] plan_alloc_need,

    // Frees by bank
    output logic [ ALLOC_BANKS-1:0] plan_free_need,
    input  logic [ALLOC_BANK_W-1:0] free_bank,
    output logic                    plan_free_path,
    output logic [ ALLOC_PTR_W-1:0] plan_free_ptr,
    output logic [ALLOC_SIZE_W-1:0] plan_free_size,
    output logic                    plan_free_refill,

    // Array copy
    output logic                    plan_copy_en,
    output logic                    plan_copy_res,
    output logic [             3:0] plan_copy_level,
    output logic [ALLOC_BANK_W-1:0] plan_copy_bank,
    output logic [ ALLOC_PTR_W-1:0] plan_copy_old_ptr,
    output logic [ALLOC_SIZE_W-1:0] plan_copy_new_size,
    output logic [ALLOC_SIZE_W-1:0] plan_copy_rank,

    // New nodes below the path
    output logic [NUM_LEVELS-1:0] plan_grow_single,
    output logic                  plan_grow_res,
    output logic [           3:0] plan_target_level,
    output logic [           4:0] plan_target_position,

    // Commit word before pointer fill
    output logic                         plan_commit_root,
    output logic        [           3:0] plan_commit_level,
    output logic        [NODE_PTR_W-1:0] plan_commit_addr,
    output node_word_t                   plan_commit_node,
    output root_entry_t                  plan_commit_root_word,
    output logic                         plan_fill_child,
    output logic                         plan_fill_res
);

  localparam int BANK_W = LEVEL_W + 1;

  function automatic logic [ALLOC_SIZE_W-1:0] count_ones(input logic [IBM_W-1:0] bits);
    logic [ALLOC_SIZE_W-1:0] total;
    total = '0;
    for (int i = 0; i < IBM_W; i++) begin
      total = total + ALLOC_SIZE_W'(bits[i]);
    end
    return total;
  endfunction

  // Target level and survivors
  logic [LEVEL_W+1:0] len_less_one;
  logic [LEVEL_W-1:0] target_level;
  logic [DEPTH_W-1:0] target_depth;
  logic               report_survives;

  assign len_less_one = (LEVEL_W + 2)'(cmd_len - 1'b1);
  assign target_level = len_less_one[LEVEL_W+1:2];
  assign target_depth = {1'b0, len_less_one[1:0]} + DEPTH_W'(1);
  assign report_survives = (pipe_lpmupd_walk_node.level < target_level) &&
      ((pipe_lpmupd_walk_node.word.ibm != '0) ||
       ((pipe_lpmupd_walk_node.word.ebm & (pipe_lpmupd_walk_node.word.ebm - 1'b1)) != '0));

  // Walk capture
  root_entry_t                  root_q;
  logic                         last_any_q;
  logic        [   LEVEL_W-1:0] last_level_q;
  logic        [NODE_PTR_W-1:0] last_addr_q;
  node_word_t                   last_word_q;
  logic                         keep_any_q;
  logic        [   LEVEL_W-1:0] keep_level_q;
  logic        [NODE_PTR_W-1:0] keep_addr_q;
  node_word_t                   keep_word_q;

  // Walk flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_any_q <= 1'b0;
      keep_any_q <= 1'b0;
    end else if (walk_start) begin
      last_any_q <= 1'b0;
      keep_any_q <= 1'b0;
    end else if (pipe_lpmupd_walk_node_valid) begin
      last_any_q <= 1'b1;
      if (report_survives) begin
        keep_any_q <= 1'b1;
      end
    end
  end

  // Deepest and surviving nodes
  always_ff @(posedge clk) begin
    if (pipe_lpmupd_walk_root_valid) begin
      root_q <= pipe_lpmupd_walk_root;
    end
    if (pipe_lpmupd_walk_node_valid) begin
      last_level_q <= pipe_lpmupd_walk_node.level;
      last_addr_q  <= pipe_lpmupd_walk_node.addr;
      last_word_q  <= pipe_lpmupd_walk_node.word;
      if (report_survives) begin
        keep_level_q <= pipe_lpmupd_walk_node.level;
        keep_addr_q  <= pipe_lpmupd_walk_node.addr;
        keep_word_q  <= pipe_lpmupd_walk_node.word;
      end
    end
  end

  // Counts and ranks
  logic                    valid_s1;
  logic                    zero_len_s1;
  logic                    target_exists_s1;
  logic [  NUM_LEVELS-1:0] removed_s1;
  logic                    prefix_hit_s1;
  logic                    node_keeps_s1;
  logic [ALLOC_SIZE_W-1:0] res_count_s1;
  logic [ALLOC_SIZE_W-1:0] res_rank_s1;
  logic [ALLOC_SIZE_W-1:0] last_count_s1;
  logic [ALLOC_SIZE_W-1:0] last_rank_s1;
  logic [ALLOC_SIZE_W-1:0] keep_count_s1;
  logic [ALLOC_SIZE_W-1:0] keep_rank_s1;

  logic [             4:0] target_position;
  logic [             3:0] last_nibble;
  logic [             3:0] keep_nibble;
  logic [       IBM_W-1:0] position_bit;
  logic [       EBM_W-1:0] last_below;
  logic [       EBM_W-1:0] keep_below;
  logic                    target_exists;

  assign target_position = ibm_pos(target_depth, addr_nibble(cmd_pfx, int'(target_level)));
  assign last_nibble     = addr_nibble(cmd_pfx, int'(last_level_q));
  assign keep_nibble     = addr_nibble(cmd_pfx, int'(keep_level_q));
  assign position_bit    = IBM_W'(1) << target_position;
  assign last_below      = (EBM_W'(1) << last_nibble) - 1'b1;
  assign keep_below      = (EBM_W'(1) << keep_nibble) - 1'b1;
  assign target_exists   = last_any_q && (last_level_q == target_level);

  // First step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= plan_start;
    end
  end

  always_ff @(posedge clk) begin
    if (plan_start) begin
      zero_len_s1      <= cmd_len == '0;
      target_exists_s1 <= target_exists;
      for (int i = 0; i < NUM_LEVELS; i++) begin
        removed_s1[i] <= (LEVEL_W'(i) < target_level) &&
            (!keep_any_q || (LEVEL_W'(i) > keep_level_q));
      end
      prefix_hit_s1 <= target_exists && ((last_word_q.ibm & position_bit) != '0);
      node_keeps_s1 <= ((last_word_q.ibm & ~position_bit) != '0) || (last_word_q.ebm != '0);
      res_count_s1  <= count_ones(last_word_q.ibm);
      res_rank_s1   <= count_ones(last_word_q.ibm & (position_bit - 1'b1));
      last_count_s1 <= count_ones(IBM_W'(last_word_q.ebm));
      last_rank_s1  <= count_ones(IBM_W'(last_word_q.ebm & last_below));
      keep_count_s1 <= count_ones(IBM_W'(keep_word_q.ebm));
      keep_rank_s1  <= count_ones(IBM_W'(keep_word_q.ebm & keep_below));
    end
  end

  // Case decision
  logic [BANK_W-1:0] grow_bank;
  logic [BANK_W-1:0] keep_bank;

  // Bank of the changed child array
  // Bank 0 means that the root entry owns the array.
  assign grow_bank = last_any_q ? {1'b0, last_level_q} + 1'b1 : '0;
  assign keep_bank = keep_any_q ? {1'b0, keep_level_q} + 1'b1 : '0;

  typedef struct packed {
    logic                    early;
    status_e                 status;
    logic [ALLOC_BANKS-1:0]  alloc_need;
    logic [ALLOC_BANKS-1:0]  free_need;
    logic                    old_free;
    logic                    refill;
    logic                    copy_en;
    logic                    copy_res;
    logic [BANK_W-1:0]       copy_bank;
    logic [ALLOC_PTR_W-1:0]  copy_old_ptr;
    logic [ALLOC_SIZE_W-1:0] copy_old_size;
    logic [ALLOC_SIZE_W-1:0] copy_rank;
    logic [NUM_LEVELS-1:0]   grow_single;
    logic                    grow_res;
    logic                    commit_root;
    logic                    commit_keep;
    logic                    ibm_set;
    logic                    ibm_clear;
    logic                    ebm_set;
    logic                    ebm_clear;
    logic                    child_clear;
    logic                    res_clear;
    logic                    def_write;
    logic                    node_set;
    logic                    node_clear;
    logic                    fill_child;
    logic                    fill_res;
  } decision_t;

  decision_t decision;
  decision_t decision_q;

  always_comb begin
    decision        = '0;
    decision.status = STATUS_OK;

    if (zero_len_s1) begin
      // Default route
      decision.commit_root = 1'b1;
      decision.def_write   = 1'b1;
      if (!cmd_del && root_q.def_valid) begin
        decision.early  = 1'b1;
        decision.status = STATUS_DUPLICATE;
      end else if (cmd_del && !root_q.def_valid) begin
        decision.early  = 1'b1;
        decision.status = STATUS_NOT_FOUND;
      end

    end else if (!cmd_del && prefix_hit_s1) begin
      // Add of a present prefix
      decision.early  = 1'b1;
      decision.status = STATUS_DUPLICATE;

    end else if (!cmd_del && target_exists_s1) begin
      // Add into an existing node
      decision.alloc_need[RES_BANK] = 1'b1;
      decision.free_need[RES_BANK]  = res_count_s1 != '0;
      decision.old_free             = 1'b1;
      decision.copy_en              = 1'b1;
      decision.copy_res             = 1'b1;
      decision.copy_bank            = BANK_W'(RES_BANK);
      decision.copy_old_ptr         = ALLOC_PTR_W'(last_word_q.res_ptr);
      decision.copy_old_size        = res_count_s1;
      decision.copy_rank            = res_rank_s1;
      decision.ibm_set              = 1'b1;
      decision.fill_res             = 1'b1;

    end else if (!cmd_del) begin
      // Add below the last node
      decision.alloc_need[grow_bank] = 1'b1;
      for (int i = 0; i < NUM_LEVELS; i++) begin
        if (BANK_W'(i) > grow_bank && LEVEL_W'(i) <= target_level) begin
          decision.alloc_need[i]  = 1'b1;
          decision.grow_single[i] = 1'b1;
        end
      end
      decision.alloc_need[RES_BANK] = 1'b1;
      decision.grow_res             = 1'b1;
      decision.fill_child           = 1'b1;
      decision.copy_bank            = grow_bank;
      if (last_any_q) begin
        decision.copy_en              = 1'b1;
        decision.copy_old_ptr         = ALLOC_PTR_W'(last_word_q.child_ptr);
        decision.copy_old_size        = last_count_s1;
        decision.copy_rank            = last_rank_s1;
        decision.free_need[grow_bank] = last_count_s1 != '0;
        decision.old_free             = 1'b1;
        decision.ebm_set              = 1'b1;
      end else begin
        // New level-0 node
        decision.grow_single[0] = 1'b1;
        decision.commit_root    = 1'b1;
        decision.node_set       = 1'b1;
      end

    end else if (!prefix_hit_s1) begin
      // Delete of a missing prefix
      decision.early  = 1'b1;
      decision.status = STATUS_NOT_FOUND;

    end else if (node_keeps_s1) begin
      // Delete, node stays
      decision.alloc_need[RES_BANK] = res_count_s1 != ALLOC_SIZE_W'(1);
      decision.free_need[RES_BANK]  = 1'b1;
      decision.old_free             = 1'b1;
      decision.refill               = res_count_s1 != ALLOC_SIZE_W'(1);
      decision.copy_en              = res_count_s1 != ALLOC_SIZE_W'(1);
      decision.copy_res             = 1'b1;
      decision.copy_bank            = BANK_W'(RES_BANK);
      decision.copy_old_ptr         = ALLOC_PTR_W'(last_word_q.res_ptr);
      decision.copy_old_size        = res_count_s1;
      decision.copy_rank            = res_rank_s1;
      decision.ibm_clear            = 1'b1;
      decision.res_clear            = 1'b1;
      decision.fill_res             = res_count_s1 != ALLOC_SIZE_W'(1);

    end else begin
      // Delete with collapse
      // Every removed node below the survivor was an only child, so its array
      // is the one word at its path address.
      decision.free_need[RES_BANK] = 1'b1;
      for (int i = 0; i < NUM_LEVELS - 1; i++) begin
        if (removed_s1[i]) begin
          decision.free_need[i+1] = 1'b1;
        end
      end
      decision.copy_bank = keep_bank;
      if (keep_any_q) begin
        decision.alloc_need[keep_bank] = keep_count_s1 != ALLOC_SIZE_W'(1);
        decision.free_need[keep_bank]  = 1'b1;
        decision.old_free              = 1'b1;
        decision.refill                = keep_count_s1 != ALLOC_SIZE_W'(1);
        decision.copy_en               = keep_count_s1 != ALLOC_SIZE_W'(1);
        decision.copy_old_ptr          = ALLOC_PTR_W'(keep_word_q.child_ptr);
        decision.copy_old_size         = keep_count_s1;
        decision.copy_rank             = keep_rank_s1;
        decision.commit_keep           = 1'b1;
        decision.ebm_clear             = 1'b1;
        decision.fill_child            = keep_count_s1 != ALLOC_SIZE_W'(1);
        decision.child_clear           = keep_count_s1 == ALLOC_SIZE_W'(1);
      end else begin
        // Collapse up to the root
        decision.free_need[0] = 1'b1;
        decision.commit_root  = 1'b1;
        decision.node_clear   = 1'b1;
      end
    end

    // Early outcomes reserve nothing
    if (decision.early) begin
      decision.alloc_need  = '0;
      decision.free_need   = '0;
      decision.copy_en     = 1'b0;
      decision.grow_single = '0;
      decision.grow_res    = 1'b0;
    end
  end

  // Second step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_done <= 1'b0;
    end else begin
      plan_done <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      decision_q <= decision;
    end
  end

  // Plan outputs
  logic new_size_up;

  assign new_size_up = !cmd_del;

  assign plan_early = decision_q.early;
  assign plan_status = decision_q.status;
  assign plan_alloc_need = decision_q.alloc_need;
  assign plan_free_need = decision_q.free_need;
  assign plan_copy_en = decision_q.copy_en;
  assign plan_copy_res = decision_q.copy_res;
  assign plan_copy_level = decision_q.copy_bank[LEVEL_W-1:0];
  assign plan_copy_bank = ALLOC_BANK_W'(decision_q.copy_bank);
  assign plan_copy_old_ptr = decision_q.copy_old_ptr;
  assign plan_copy_new_size = new_size_up ? decision_q.copy_old_size + 1'b1 :
      decision_q.copy_old_size - 1'b1;
  assign plan_copy_rank = decision_q.copy_rank;
  assign plan_grow_single = decision_q.grow_single;
  assign plan_grow_res = decision_q.grow_res;
  assign plan_target_level = target_level;
  assign plan_target_position = target_position;
  assign plan_commit_root = decision_q.commit_root;
  assign plan_commit_level = decision_q.commit_keep ? keep_level_q : last_level_q;
  assign plan_commit_addr = decision_q.commit_keep ? keep_addr_q : last_addr_q;
  assign plan_fill_child = decision_q.fill_child;
  assign plan_fill_res = decision_q.fill_res;

  // Free of one bank
  // Only the copied array has a size other than one.
  always_comb begin
    plan_free_path   = 1'b0;
    plan_free_ptr    = ALLOC_PTR_W'(last_word_q.res_ptr);
    plan_free_size   = ALLOC_SIZE_W'(1);
    plan_free_refill = 1'b0;
    if (decision_q.old_free && free_bank == plan_copy_bank) begin
      plan_free_ptr    = decision_q.copy_old_ptr;
      plan_free_size   = decision_q.copy_old_size;
      plan_free_refill = decision_q.refill;
    end else if (free_bank != ALLOC_BANK_W'(RES_BANK)) begin
      plan_free_path = 1'b1;
    end
  end

  // Commit word
  logic [IBM_W-1:0] commit_position_bit;
  logic [EBM_W-1:0] commit_nibble_bit;

  assign commit_position_bit = position_bit;
  assign commit_nibble_bit   = EBM_W'(1) << (decision_q.commit_keep ? keep_nibble : last_nibble);

  always_comb begin
    plan_commit_node = decision_q.commit_keep ? keep_word_q : last_word_q;
    if (decision_q.ibm_set) begin
      plan_commit_node.ibm = plan_commit_node.ibm | commit_position_bit;
    end
    if (decision_q.ibm_clear) begin
      plan_commit_node.ibm = plan_commit_node.ibm & ~commit_position_bit;
    end
    if (decision_q.ebm_set) begin
      plan_commit_node.ebm = plan_commit_node.ebm | commit_nibble_bit;
    end
    if (decision_q.ebm_clear) begin
      plan_commit_node.ebm = plan_commit_node.ebm & ~commit_nibble_bit;
    end
    if (decision_q.child_clear) begin
      plan_commit_node.child_ptr = '0;
    end
    if (decision_q.res_clear) begin
      plan_commit_node.res_ptr = '0;
    end

    plan_commit_root_word = root_q;
    if (decision_q.def_write) begin
      plan_commit_root_word.def_valid = !cmd_del;
      plan_commit_root_word.def_nh    = cmd_del ? '0 : cmd_nh;
    end
    if (decision_q.node_set) begin
      plan_commit_root_word.node_valid = 1'b1;
    end
    if (decision_q.node_clear) begin
      plan_commit_root_word.node_valid = 1'b0;
      plan_commit_root_word.node_ptr   = '0;
    end
  end

endmodule
