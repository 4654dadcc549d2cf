// Copy-on-write of one child or result array for brl_lpm_upd. We read the old
// array into flops as soon as the walk has found it, then, once the new array
// is reserved, write it out with one entry inserted at or removed from its
// rank. Reads and writes go out one per granted slot with no gaps.
module brl_lpm_copy
  import brl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Read phase
    input logic                    copy_start,
    input logic                    copy_res,
    input logic [             3:0] copy_level,
    input logic                    copy_insert,
    input logic [ ALLOC_PTR_W-1:0] copy_old_ptr,
    input logic [ALLOC_SIZE_W-1:0] copy_old_size,
    input logic [ALLOC_SIZE_W-1:0] copy_rank,

    // Write phase
    input  logic                         copy_go,
    input  logic                         copy_cancel,
    input  logic       [ALLOC_PTR_W-1:0] copy_new_ptr,
    input  node_word_t                   copy_insert_node,
    input  logic       [       NH_W-1:0] copy_insert_nh,
    output logic                         copy_idle,

    // Bank requests
    output logic      copy_node_valid,
    output node_acc_t copy_node,
    input  logic      copy_node_grant,
    output logic      copy_res_valid,
    output res_acc_t  copy_res_acc,
    input  logic      copy_res_grant,

    // Bank read data
    input node_word_t [NUM_LEVELS-1:0] pipe_upd_node_rdata,
    input res_word_t                   pipe_upd_res_rdata
);

  localparam int POS_W = 6;
  localparam int WORD_IDX_W = 4;
  localparam int SLOT_BUF = 32;
  localparam int NODE_BUF = MAX_CHILD_ARRAY;

  typedef enum logic [1:0] {
    C_IDLE,
    C_READ,
    C_HOLD,
    C_WRITE
  } copy_state_e;

  copy_state_e                    state_q;

  logic                           res_mode_q;
  logic        [             3:0] level_q;
  logic                           insert_q;
  logic        [ ALLOC_PTR_W-1:0] old_ptr_q;
  logic        [ALLOC_SIZE_W-1:0] rank_q;
  logic        [ALLOC_SIZE_W-1:0] new_size_q;
  logic        [ ALLOC_PTR_W-1:0] new_ptr_q;
  node_word_t                     insert_node_q;
  logic        [        NH_W-1:0] insert_nh_q;

  logic        [    WORD_IDX_W:0] rd_total;
  logic        [    WORD_IDX_W:0] wr_total;

  // Result words spanned by an array
  function automatic logic [WORD_IDX_W:0] word_span(input logic [1:0] offset,
                                                    input logic [ALLOC_SIZE_W-1:0] size);
    return (WORD_IDX_W + 1)'((POS_W'(offset) + POS_W'(size) - 1'b1) >> 2) + 1'b1;
  endfunction

  // Words to read and write
  always_comb begin
    if (copy_res) begin
      rd_total = (copy_old_size == '0) ? '0 : word_span(copy_old_ptr[1:0], copy_old_size);
    end else begin
      rd_total = (WORD_IDX_W + 1)'(copy_old_size);
    end
    if (res_mode_q) begin
      wr_total = word_span(new_ptr_q[1:0], new_size_q);
    end else begin
      wr_total = (WORD_IDX_W + 1)'(new_size_q);
    end
  end

  // Read requests
  logic       [  WORD_IDX_W:0] rd_count_q;
  logic       [  WORD_IDX_W:0] rd_next_q;
  logic                        rd_valid_q;
  logic       [WORD_IDX_W-1:0] rd_index_q;
  logic                        rd_grant;
  logic                        ret_valid_q;
  logic       [WORD_IDX_W-1:0] ret_index_q;
  logic                        stage_valid_q;
  logic       [WORD_IDX_W-1:0] stage_index_q;
  node_word_t                  stage_node_q;
  res_word_t                   stage_res_q;
  logic                        rd_load;

  assign rd_grant = rd_valid_q && (res_mode_q ? copy_res_grant : copy_node_grant);
  assign rd_load  = (state_q == C_READ) && (rd_next_q != rd_count_q) && (!rd_valid_q || rd_grant);

  // Write requests
  logic      [WORD_IDX_W:0] wr_next_q;
  logic                     wr_valid_q;
  logic                     wr_grant;
  logic                     wr_load;

  node_acc_t                wr_node_q;
  res_acc_t                 wr_res_q;
  node_acc_t                wr_node_n;
  res_acc_t                 wr_res_n;

  assign wr_grant = wr_valid_q && (res_mode_q ? copy_res_grant : copy_node_grant);
  assign wr_load  = (state_q == C_WRITE) && (wr_next_q != wr_total) && (!wr_valid_q || wr_grant);

  logic read_drained;
  logic write_drained;

  assign read_drained  = (rd_next_q == rd_count_q) && !rd_valid_q && !ret_valid_q && !stage_valid_q;
  assign write_drained = (wr_next_q == wr_total) && !wr_valid_q;

  assign copy_idle    = state_q == C_IDLE;

  // Phase control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= C_IDLE;
    end else begin
      unique case (state_q)
        C_IDLE: begin
          if (copy_start) begin
            state_q <= C_READ;
          end
        end
        C_READ: begin
          if (read_drained) begin
            state_q <= C_HOLD;
          end
        end
        C_HOLD: begin
          if (copy_cancel) begin
            state_q <= C_IDLE;
          end else if (copy_go) begin
            state_q <= C_WRITE;
          end
        end
        C_WRITE: begin
          if (write_drained) begin
            state_q <= C_IDLE;
          end
        end
        default: state_q <= C_IDLE;
      endcase
    end
  end

  // Array description
  always_ff @(posedge clk) begin
    if (state_q == C_IDLE && copy_start) begin
      res_mode_q <= copy_res;
      level_q    <= copy_level;
      insert_q   <= copy_insert;
      old_ptr_q  <= copy_old_ptr;
      rank_q     <= copy_rank;
      new_size_q <= copy_insert ? copy_old_size + 1'b1 : copy_old_size - 1'b1;
    end
    if (state_q == C_HOLD && copy_go) begin
      new_ptr_q     <= copy_new_ptr;
      insert_node_q <= copy_insert_node;
      insert_nh_q   <= copy_insert_nh;
    end
  end

  // Read issue and return
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_count_q    <= '0;
      rd_next_q     <= '0;
      rd_valid_q    <= 1'b0;
      ret_valid_q   <= 1'b0;
      stage_valid_q <= 1'b0;
    end else begin
      if (state_q == C_IDLE && copy_start) begin
        rd_count_q <= rd_total;
        rd_next_q  <= '0;
      end else if (rd_load) begin
        rd_next_q <= rd_next_q + 1'b1;
      end
      if (rd_load) begin
        rd_valid_q <= 1'b1;
      end else if (rd_grant) begin
        rd_valid_q <= 1'b0;
      end
      ret_valid_q   <= rd_grant;
      stage_valid_q <= ret_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_load) begin
      rd_index_q <= rd_next_q[WORD_IDX_W-1:0];
    end
    if (rd_grant) begin
      ret_index_q <= rd_index_q;
    end
    if (ret_valid_q) begin
      stage_index_q <= ret_index_q;
      stage_node_q  <= pipe_upd_node_rdata[level_q];
      stage_res_q   <= pipe_upd_res_rdata;
    end
  end

  always_comb begin
    copy_node         = '0;
    copy_node.addr    = NODE_PTR_W'(old_ptr_q) + NODE_PTR_W'(rd_index_q);
    copy_res_acc      = '0;
    copy_res_acc.addr = RES_AW'(old_ptr_q[ALLOC_PTR_W-1:2]) + RES_AW'(rd_index_q);
    copy_node_valid   = rd_valid_q && !res_mode_q;
    copy_res_valid    = rd_valid_q && res_mode_q;
    if (wr_valid_q) begin
      copy_node       = wr_node_q;
      copy_res_acc    = wr_res_q;
      copy_node_valid = !res_mode_q;
      copy_res_valid  = res_mode_q;
    end
  end

  // Old array contents
  node_word_t [NODE_BUF-1:0]           node_buf_q;
  logic       [SLOT_BUF-1:0][NH_W-1:0] slot_buf_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q) begin
      if (res_mode_q) begin
        for (int e = 0; e < SLOT_BUF; e++) begin
          logic [POS_W-1:0] slot;
          slot = POS_W'(e) + POS_W'(old_ptr_q[1:0]);
          if (slot[POS_W-1:2] == WORD_IDX_W'(stage_index_q)) begin
            slot_buf_q[e] <= stage_res_q[slot[1:0]];
          end
        end
      end else begin
        node_buf_q[stage_index_q] <= stage_node_q;
      end
    end
  end

  // Old position feeding new position j
  function automatic logic [POS_W-1:0] source_pos(
      input logic [POS_W-1:0] j, input logic [ALLOC_SIZE_W-1:0] rank, input logic insert);
    if (j < POS_W'(rank)) begin
      return j;
    end else if (insert) begin
      return j - 1'b1;
    end
    return j + 1'b1;
  endfunction

  always_comb begin
    logic [POS_W-1:0] node_pos;
    node_pos       = POS_W'(wr_next_q);
    wr_node_n      = '0;
    wr_node_n.we   = 1'b1;
    wr_node_n.addr = NODE_PTR_W'(new_ptr_q) + NODE_PTR_W'(wr_next_q);
    if (insert_q && node_pos == POS_W'(rank_q)) begin
      wr_node_n.wdata = insert_node_q;
    end else begin
      wr_node_n.wdata = node_buf_q[WORD_IDX_W'(source_pos(node_pos, rank_q, insert_q))];
    end

    wr_res_n      = '0;
    wr_res_n.addr = RES_AW'(new_ptr_q[ALLOC_PTR_W-1:2]) + RES_AW'(wr_next_q);
    for (int lane = 0; lane < RES_LANES; lane++) begin
      logic [POS_W-1:0] slot;
      logic [POS_W-1:0] j;
      slot = {wr_next_q[WORD_IDX_W-1:0], 2'(lane)};
      j    = slot - POS_W'(new_ptr_q[1:0]);
      wr_res_n.lane_we[lane] = (slot >= POS_W'(new_ptr_q[1:0])) && (j < POS_W'(new_size_q));
      if (insert_q && j == POS_W'(rank_q)) begin
        wr_res_n.wdata[lane] = insert_nh_q;
      end else begin
        wr_res_n.wdata[lane] = slot_buf_q[5'(source_pos(j, rank_q, insert_q))];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_next_q  <= '0;
      wr_valid_q <= 1'b0;
    end else begin
      if (state_q == C_HOLD) begin
        wr_next_q <= '0;
      end else if (wr_load) begin
        wr_next_q <= wr_next_q + 1'b1;
      end
      if (wr_load) begin
        wr_valid_q <= 1'b1;
      end else if (wr_grant) begin
        wr_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_load) begin
      wr_node_q <= wr_node_n;
      wr_res_q  <= wr_res_n;
    end
  end

endmodule
