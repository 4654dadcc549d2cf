// Assertions for brl_lpm_upd, bound into every instance
module brl_lpm_upd_chk
  import brl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       cmd_lpmupd_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the kind, family and length of a command matter here.
    input route_cmd_t cmd_lpmupd_cmd,
    // verilator lint_on UNUSEDSIGNAL
    input logic       lpmupd_cmd_ready,
    input logic       lpmupd_cmd_done_valid,
    input status_e    lpmupd_cmd_done_status,
    input logic       cmd_lpmupd_done_ready,

    input logic      lpmupd_key_walk_valid,
    input walk_req_t lpmupd_key_walk,
    input logic      key_lpmupd_walk_ready,
    input logic      pipe_lpmupd_walk_done,

    input logic                       lpmupd_arb_root_valid,
    input root_acc_t                  lpmupd_arb_root,
    input logic                       arb_lpmupd_root_grant,
    input logic      [NUM_LEVELS-1:0] lpmupd_arb_node_valid,
    input node_acc_t [NUM_LEVELS-1:0] lpmupd_arb_node,
    input logic      [NUM_LEVELS-1:0] arb_lpmupd_node_grant,
    input logic                       lpmupd_arb_res_valid,
    input res_acc_t                   lpmupd_arb_res,
    input logic                       arb_lpmupd_res_grant,
    input logic      [ HOST_WAYS-1:0] lpmupd_arb_host_valid,
    input host_acc_t [ HOST_WAYS-1:0] lpmupd_arb_host,
    input logic      [ HOST_WAYS-1:0] arb_lpmupd_host_grant,

    input logic        lpmupd_alloc_req_valid,
    input alloc_req_t  lpmupd_alloc_req,
    input logic        alloc_lpmupd_req_ready,
    input logic        alloc_lpmupd_rsp_valid,
    input alloc_rsp_t  alloc_lpmupd_rsp,
    input logic        lpmupd_alloc_free_valid,
    input alloc_free_t lpmupd_alloc_free,
    input logic        alloc_lpmupd_free_ready,

    input logic lpmupd_init_done
);

  localparam int ORDER_DEPTH = 32;
  localparam int ORDER_W = $clog2(ORDER_DEPTH);
  localparam int SLOT_SPAN = 32;

  logic cmd_accept;
  logic done_accept;
  logic walk_accept;
  logic req_accept;
  logic free_accept;

  assign cmd_accept  = cmd_lpmupd_valid && lpmupd_cmd_ready;
  assign done_accept = lpmupd_cmd_done_valid && cmd_lpmupd_done_ready;
  assign walk_accept = lpmupd_key_walk_valid && key_lpmupd_walk_ready;
  assign req_accept  = lpmupd_alloc_req_valid && alloc_lpmupd_req_ready;
  assign free_accept = lpmupd_alloc_free_valid && alloc_lpmupd_free_ready;

  // Command in progress
  logic active_q;
  logic host_cmd_q;
  logic del_cmd_q;
  logic [LEN_W-1:0] len_q;
  logic walk_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      host_cmd_q  <= 1'b0;
      del_cmd_q   <= 1'b0;
      len_q       <= '0;
      walk_busy_q <= 1'b0;
    end else begin
      if (cmd_accept) begin
        active_q   <= 1'b1;
        host_cmd_q <= (cmd_lpmupd_cmd.fam == FAM_V6) && (cmd_lpmupd_cmd.len == LEN_W'(ADDR_W));
        del_cmd_q  <= cmd_lpmupd_cmd.del;
        len_q      <= cmd_lpmupd_cmd.len;
      end else if (done_accept) begin
        active_q <= 1'b0;
      end
      if (walk_accept) begin
        walk_busy_q <= 1'b1;
      end else if (pipe_lpmupd_walk_done) begin
        walk_busy_q <= 1'b0;
      end
    end
  end

  // Reservations of the command, matched to answers in request order
  logic [ORDER_DEPTH-1:0][ALLOC_BANK_W-1:0] order_bank_q;
  logic [ORDER_DEPTH-1:0][ALLOC_SIZE_W-1:0] order_size_q;
  logic [ORDER_W-1:0] order_write_q;
  logic [ORDER_W-1:0] order_read_q;
  logic [ALLOC_BANKS-1:0] reserved_q;
  logic [ALLOC_BANKS-1:0][ALLOC_PTR_W-1:0] reserved_ptr_q;
  logic [ALLOC_BANKS-1:0][ALLOC_SIZE_W-1:0] reserved_size_q;
  logic [ALLOC_BANK_W-1:0] answer_bank;

  assign answer_bank = order_bank_q[order_read_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_write_q <= '0;
      order_read_q  <= '0;
      order_bank_q  <= '0;
      order_size_q  <= '0;
    end else begin
      if (req_accept) begin
        order_bank_q[order_write_q] <= lpmupd_alloc_req.bank;
        order_size_q[order_write_q] <= lpmupd_alloc_req.size;
        order_write_q               <= order_write_q + 1'b1;
      end
      if (alloc_lpmupd_rsp_valid) begin
        order_read_q <= order_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q      <= '0;
      reserved_ptr_q  <= '0;
      reserved_size_q <= '0;
    end else if (cmd_accept) begin
      reserved_q <= '0;
    end else if (alloc_lpmupd_rsp_valid && alloc_lpmupd_rsp.ok) begin
      reserved_q[answer_bank]      <= 1'b1;
      reserved_ptr_q[answer_bank]  <= alloc_lpmupd_rsp.ptr;
      reserved_size_q[answer_bank] <= order_size_q[order_read_q];
    end
  end

  // Writes in this clock
  logic [NUM_LEVELS-1:0] node_write;
  logic [NUM_LEVELS-1:0] node_inside;
  logic                  root_write;
  logic [ RES_LANES-1:0] res_lane_write;
  logic [ RES_LANES-1:0] res_lane_inside;
  logic [ HOST_WAYS-1:0] host_write;
  logic [           4:0] outside_writes;
  logic                  any_table_write;

  always_comb begin
    outside_writes = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      logic [ALLOC_PTR_W-1:0] offset;
      offset = ALLOC_PTR_W'(lpmupd_arb_node[level].addr) - reserved_ptr_q[level];
      node_write[level] = arb_lpmupd_node_grant[level] && lpmupd_arb_node[level].we;
      node_inside[level] = reserved_q[level] && offset < ALLOC_PTR_W'(reserved_size_q[level]);
      outside_writes = outside_writes + 5'(node_write[level] && !node_inside[level]);
    end
    root_write = arb_lpmupd_root_grant && lpmupd_arb_root.we;
    outside_writes = outside_writes + 5'(root_write);
    for (int lane = 0; lane < RES_LANES; lane++) begin
      logic [ALLOC_PTR_W-1:0] offset;
      offset = ALLOC_PTR_W'({lpmupd_arb_res.addr, 2'(lane)}) - reserved_ptr_q[RES_BANK];
      res_lane_write[lane] = arb_lpmupd_res_grant && lpmupd_arb_res.lane_we[lane];
      res_lane_inside[lane] = reserved_q[RES_BANK] &&
          offset < ALLOC_PTR_W'(reserved_size_q[RES_BANK]);
    end
    for (int way = 0; way < HOST_WAYS; way++) begin
      host_write[way] = arb_lpmupd_host_grant[way] && lpmupd_arb_host[way].we;
    end
    any_table_write = (node_write != '0) || root_write || (res_lane_write != '0);
  end

  // Written words of reserved arrays
  logic [NUM_LEVELS-1:0][MAX_CHILD_ARRAY-1:0] node_written_q;
  logic [ SLOT_SPAN-1:0]                      slot_written_q;
  logic                                       arrays_complete;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_written_q <= '0;
      slot_written_q <= '0;
    end else if (cmd_accept) begin
      node_written_q <= '0;
      slot_written_q <= '0;
    end else begin
      for (int level = 0; level < NUM_LEVELS; level++) begin
        if (node_write[level] && node_inside[level]) begin
          node_written_q[level][4'(lpmupd_arb_node[level].addr - NODE_PTR_W'(reserved_ptr_q[level]))]
              <= 1'b1;
        end
      end
      for (int lane = 0; lane < RES_LANES; lane++) begin
        if (res_lane_write[lane] && res_lane_inside[lane]) begin
          slot_written_q[5'(ALLOC_PTR_W'({lpmupd_arb_res.addr, 2'(lane)}) - reserved_ptr_q[RES_BANK])]
              <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    arrays_complete = 1'b1;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      for (int word = 0; word < MAX_CHILD_ARRAY; word++) begin
        if (reserved_q[level] && word < int'(reserved_size_q[level]) &&
            !node_written_q[level][word]) begin
          arrays_complete = 1'b0;
        end
      end
    end
    for (int slot = 0; slot < SLOT_SPAN; slot++) begin
      if (reserved_q[RES_BANK] && slot < int'(reserved_size_q[RES_BANK]) && !slot_written_q[slot]) begin
        arrays_complete = 1'b0;
      end
    end
  end

  // Commit and table changes
  logic committed_q;
  logic table_written_q;
  logic host_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_q     <= 1'b0;
      table_written_q <= 1'b0;
      host_written_q  <= 1'b0;
    end else if (cmd_accept) begin
      committed_q     <= 1'b0;
      table_written_q <= 1'b0;
      host_written_q  <= 1'b0;
    end else if (active_q) begin
      if (outside_writes != '0) begin
        committed_q <= 1'b1;
      end
      if (any_table_write) begin
        table_written_q <= 1'b1;
      end
      if (host_write != '0) begin
        host_written_q <= 1'b1;
      end
    end
  end

  // Node frees and host writes
  logic [4:0] node_frees_q;
  logic [4:0] host_writes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_frees_q  <= '0;
      host_writes_q <= '0;
    end else if (cmd_accept) begin
      node_frees_q  <= '0;
      host_writes_q <= '0;
    end else begin
      if (free_accept && lpmupd_alloc_free.quarantine &&
          lpmupd_alloc_free.bank != ALLOC_BANK_W'(RES_BANK) && node_frees_q != '1) begin
        node_frees_q <= node_frees_q + 1'b1;
      end
      if (host_write != '0 && host_writes_q != '1) begin
        host_writes_q <= host_writes_q + 1'b1;
      end
    end
  end

  // Page and size checks
  function automatic logic in_one_page(input logic [ALLOC_PTR_W-1:0] ptr,
                                       input logic [ALLOC_SIZE_W-1:0] size);
    return int'(ptr % PAGE_GRANULES) + int'(size) <= PAGE_GRANULES;
  endfunction

  function automatic logic size_fits_bank(input logic [ALLOC_BANK_W-1:0] bank,
                                          input logic [ALLOC_SIZE_W-1:0] size);
    if (size == '0) begin
      return 1'b0;
    end
    return int'(size) <= (bank == ALLOC_BANK_W'(RES_BANK) ? MAX_RES_ARRAY : MAX_CHILD_ARRAY);
  endfunction

  // Handshakes hold until taken
  root_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    lpmupd_arb_root_valid && !arb_lpmupd_root_grant |=>
      lpmupd_arb_root_valid && $stable(
      lpmupd_arb_root
  ));

  res_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    lpmupd_arb_res_valid && !arb_lpmupd_res_grant |=>
      lpmupd_arb_res_valid && $stable(
      lpmupd_arb_res
  ));

  for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_node
    node_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      lpmupd_arb_node_valid[level] && !arb_lpmupd_node_grant[level] |=>
        lpmupd_arb_node_valid[level] && $stable(
        lpmupd_arb_node[level]
    ));
  end

  for (genvar way = 0; way < HOST_WAYS; way++) begin : g_host
    host_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      lpmupd_arb_host_valid[way] && !arb_lpmupd_host_grant[way] |=>
        lpmupd_arb_host_valid[way] && $stable(
        lpmupd_arb_host[way]
    ));
  end

  alloc_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    lpmupd_alloc_req_valid && !alloc_lpmupd_req_ready |=>
      lpmupd_alloc_req_valid && $stable(
      lpmupd_alloc_req
  ));

  free_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    lpmupd_alloc_free_valid && !alloc_lpmupd_free_ready |=>
      lpmupd_alloc_free_valid && $stable(
      lpmupd_alloc_free
  ));

  walk_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    lpmupd_key_walk_valid && !key_lpmupd_walk_ready |=>
      lpmupd_key_walk_valid && $stable(
      lpmupd_key_walk
  ));

  done_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    lpmupd_cmd_done_valid && !cmd_lpmupd_done_ready |=>
      lpmupd_cmd_done_valid && $stable(
      lpmupd_cmd_done_status
  ));

  // The host ways return read data on one shared port
  logic [HOST_WAYS-1:0] host_read;

  always_comb begin
    for (int way = 0; way < HOST_WAYS; way++) begin
      host_read[way] = lpmupd_arb_host_valid[way] && !lpmupd_arb_host[way].we;
    end
  end

  one_host_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(host_read));

  // One walk and one command at a time
  one_walk :
  assert property (@(posedge clk) disable iff (!rst_n) walk_busy_q |-> !lpmupd_key_walk_valid);

  one_command :
  assert property (@(posedge clk) disable iff (!rst_n) active_q |-> !lpmupd_cmd_ready);

  // Nothing touches the tables between commands once initialization is over
  quiet_between_commands :
  assert property (@(posedge clk) disable iff (!rst_n)
    lpmupd_init_done && !active_q |->
      !any_table_write && host_write == '0 && !lpmupd_alloc_req_valid &&
      !lpmupd_alloc_free_valid);

  // Only the commit word lies outside the reserved arrays, and it comes last
  one_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    active_q && outside_writes != '0 |-> outside_writes == 5'd1 && !committed_q);

  arrays_before_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    active_q && outside_writes != '0 |-> arrays_complete);

  nothing_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) active_q && committed_q |-> !any_table_write);

  results_inside_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    active_q && res_lane_write != '0 |-> (res_lane_write & ~res_lane_inside) == '0);

  host_commands_stay_in_host_ways :
  assert property (@(posedge clk) disable iff (!rst_n)
    active_q && host_cmd_q |-> !any_table_write && !lpmupd_alloc_req_valid);

  // No array is placed across a page, and none is larger than its bank allows
  request_size_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_accept |-> lpmupd_alloc_req.bank < ALLOC_BANK_W'(ALLOC_BANKS) &&
      size_fits_bank(
      lpmupd_alloc_req.bank, lpmupd_alloc_req.size
  ));

  reserved_in_one_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_lpmupd_rsp_valid && alloc_lpmupd_rsp.ok |->
      in_one_page(
      alloc_lpmupd_rsp.ptr, order_size_q[order_read_q]
  ));

  freed_in_one_page :
  assert property (@(posedge clk) disable iff (!rst_n) free_accept |-> size_fits_bank(
      lpmupd_alloc_free.bank, lpmupd_alloc_free.size
  ) && in_one_page(
      lpmupd_alloc_free.ptr, lpmupd_alloc_free.size
  ));

  // Frees follow the commit, and unlinked arrays leave a table untouched
  free_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_accept && lpmupd_alloc_free.quarantine |-> committed_q);

  unlinked_free_without_change :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_accept && !lpmupd_alloc_free.quarantine |-> !committed_q && !table_written_q);

  // Completions match what happened to the tables
  ok_route_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_accept && !host_cmd_q && lpmupd_cmd_done_status == STATUS_OK |-> committed_q);

  refused_command_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_accept && lpmupd_cmd_done_status != STATUS_OK |-> !table_written_q && !host_written_q);

  ok_host_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_accept && host_cmd_q && lpmupd_cmd_done_status == STATUS_OK |-> host_written_q);

  // Every free is taken before the completion
  frees_before_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    lpmupd_cmd_done_valid |-> !lpmupd_alloc_free_valid);

  // Completed command coverage
  logic done_ok;

  assign done_ok = done_accept && lpmupd_cmd_done_status == STATUS_OK;

  cov_len_0 :
  cover property (@(posedge clk) disable iff (!rst_n) done_ok && len_q == '0);

  cov_len_1_to_4 :
  cover property (@(posedge clk) disable iff (!rst_n)
    done_ok && len_q >= LEN_W'(1) && len_q <= LEN_W'(4));

  cov_len_level_boundary :
  cover property (@(posedge clk) disable iff (!rst_n)
    done_ok && len_q[1:0] == 2'b00 && len_q >= LEN_W'(8) && len_q <= LEN_W'(60));

  cov_len_32 :
  cover property (@(posedge clk) disable iff (!rst_n) done_ok && len_q == LEN_W'(32));

  cov_len_64 :
  cover property (@(posedge clk) disable iff (!rst_n) done_ok && len_q == LEN_W'(64));

  cov_len_128 :
  cover property (@(posedge clk) disable iff (!rst_n) done_ok && host_cmd_q);

  cov_collapse_one :
  cover property (@(posedge clk) disable iff (!rst_n)
    done_ok && del_cmd_q && !host_cmd_q && node_frees_q == 5'd1);

  cov_collapse_several :
  cover property (@(posedge clk) disable iff (!rst_n)
    done_ok && del_cmd_q && !host_cmd_q && node_frees_q >= 5'd2);

  cov_host_cuckoo_move :
  cover property (@(posedge clk) disable iff (!rst_n)
    done_ok && host_cmd_q && !del_cmd_q && host_writes_q >= 5'd2);

endmodule

bind brl_lpm_upd brl_lpm_upd_chk u_brl_lpm_upd_chk (.*);
