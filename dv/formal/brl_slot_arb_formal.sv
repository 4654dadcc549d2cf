// Formal harness of brl_slot_arb with an intake model and the bank use pattern of the pipe
module brl_slot_arb_formal
  import brl_pkg::*;
(
    input logic clk,

    input logic                  lookup_offer,
    input logic                  walk_offer,
    input logic                  lpmupd_walk_pending,
    input logic                  lookup_root_need,
    input logic [NUM_LEVELS-1:0] lookup_node_need,
    input logic                  lookup_res_need,
    input logic                  lookup_host_need,
    input logic                  lookup_acl_need,
    input logic                  walk_root_need,
    input logic [NUM_LEVELS-1:0] walk_node_need,
    input logic                  walk_host_need,

    input logic                            lpmupd_arb_root_valid,
    input root_acc_t                       lpmupd_arb_root,
    input logic      [NUM_LEVELS-1:0]      lpmupd_arb_node_valid,
    input node_acc_t [NUM_LEVELS-1:0]      lpmupd_arb_node,
    input logic                            lpmupd_arb_res_valid,
    input res_acc_t                        lpmupd_arb_res,
    input logic      [ HOST_WAYS-1:0]      lpmupd_arb_host_valid,
    input host_acc_t [ HOST_WAYS-1:0]      lpmupd_arb_host,
    input logic      [NUM_TUPLES-1:0][1:0] aclupd_arb_valid,
    input acl_acc_t  [NUM_TUPLES-1:0][1:0] aclupd_arb_acc
);

  // A request waits at most a bubble period for the bubble to be forced, plus
  // the clocks the bubble takes from intake to the bank.
  localparam int WAIT_LIMIT = BUBBLE_PERIOD + STG_RES_ACC + 1;
  localparam int SLOTS = STG_RES_ACC + WAIT_LIMIT + 1;
  localparam int WAIT_W = $clog2(WAIT_LIMIT + 1);

  function automatic logic [WAIT_W-1:0] wait_bound(input int stage);
    return WAIT_W'(BUBBLE_PERIOD + stage + 1);
  endfunction

  // Every intake slot, newest first, with whether update work waited when it
  // was taken. The history reaches back past the longest wait at the last bank.
  typedef struct packed {
    logic lookup;
    logic walk;
    logic waited;
  } slot_t;

  logic                            rst_n;
  logic                            started_q = 1'b0;

  logic                            key_arb_intake_busy;
  logic                            walk_accept;
  logic                            arb_key_bubble;
  logic                            arb_cmd_bubble_strobe;
  slot_t                           slot_q                [     SLOTS];
  logic                            pipe_arb_root_use;
  logic      [NUM_LEVELS-1:0]      pipe_arb_node_use;
  logic                            pipe_arb_res_use;
  logic      [ HOST_WAYS-1:0]      pipe_arb_host_use;
  logic                            probe_arb_acl_use;
  logic                            arb_lpmupd_root_grant;
  logic      [NUM_LEVELS-1:0]      arb_lpmupd_node_grant;
  logic                            arb_lpmupd_res_grant;
  logic      [ HOST_WAYS-1:0]      arb_lpmupd_host_grant;
  logic      [NUM_TUPLES-1:0][1:0] arb_aclupd_grant;
  logic                            arb_pipe_root_valid;
  root_acc_t                       arb_pipe_root;
  logic      [NUM_LEVELS-1:0]      arb_pipe_node_valid;
  node_acc_t [NUM_LEVELS-1:0]      arb_pipe_node;
  logic                            arb_pipe_res_valid;
  res_acc_t                        arb_pipe_res;
  logic      [ HOST_WAYS-1:0]      arb_pipe_host_valid;
  host_acc_t [ HOST_WAYS-1:0]      arb_pipe_host;
  logic      [NUM_TUPLES-1:0][1:0] arb_probe_acl_valid;
  acl_acc_t  [NUM_TUPLES-1:0][1:0] arb_probe_acl;

  logic      [    WAIT_W-1:0]      root_wait_q;
  logic      [    WAIT_W-1:0]      res_wait_q;
  logic      [    WAIT_W-1:0]      node_wait_q           [NUM_LEVELS];
  logic      [    WAIT_W-1:0]      host_wait_q           [ HOST_WAYS];
  logic      [    WAIT_W-1:0]      acl_wait_q            [NUM_TUPLES] [2];
  logic                            update_waiting;

  // Reset in the first clock only
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  brl_slot_arb u_arb (.*);

  // Intake. brl_key holds request ready low while the bubble is set, and a walk
  // takes only a slot that no lookup takes.
  assign key_arb_intake_busy = lookup_offer & ~arb_key_bubble;
  assign walk_accept = lpmupd_walk_pending & walk_offer & ~key_arb_intake_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < SLOTS; stage++) slot_q[stage] <= '0;
    end else begin
      slot_q[0].lookup <= key_arb_intake_busy;
      slot_q[0].walk   <= walk_accept;
      slot_q[0].waited <= update_waiting;
      for (int stage = 1; stage < SLOTS; stage++) slot_q[stage] <= slot_q[stage-1];
    end
  end

  // Bank use. A lookup may leave any bank idle. A walk reads route banks only,
  // and the route engine never waits at a bank that its own walk reads.
  assign pipe_arb_root_use = slot_q[STG_ROOT_ACC].lookup & lookup_root_need
      | slot_q[STG_ROOT_ACC].walk & walk_root_need & ~lpmupd_arb_root_valid;
  assign pipe_arb_res_use = slot_q[STG_RES_ACC].lookup & lookup_res_need;
  assign pipe_arb_host_use = {HOST_WAYS{slot_q[STG_HOST_ACC].lookup & lookup_host_need
      | slot_q[STG_HOST_ACC].walk & walk_host_need & ~|lpmupd_arb_host_valid}};
  assign probe_arb_acl_use = slot_q[STG_ACL_ACC].lookup & lookup_acl_need;

  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      pipe_arb_node_use[level] = slot_q[stg_level_acc(level)].lookup & lookup_node_need[level] |
          slot_q[stg_level_acc(level)].walk & walk_node_need[level] & ~lpmupd_arb_node_valid[level];
    end
  end

  // Wait counters
  function automatic logic [WAIT_W-1:0] next_wait(input logic [WAIT_W-1:0] count, input logic valid,
                                                  input logic grant);
    if (!valid || grant) return '0;
    return (count == WAIT_W'(WAIT_LIMIT)) ? count : count + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_wait_q <= '0;
      res_wait_q  <= '0;
      for (int level = 0; level < NUM_LEVELS; level++) node_wait_q[level] <= '0;
      for (int way = 0; way < HOST_WAYS; way++) host_wait_q[way] <= '0;
      for (int tuple = 0; tuple < NUM_TUPLES; tuple++) begin
        acl_wait_q[tuple][0] <= '0;
        acl_wait_q[tuple][1] <= '0;
      end
    end else begin
      root_wait_q <= next_wait(root_wait_q, lpmupd_arb_root_valid, arb_lpmupd_root_grant);
      res_wait_q  <= next_wait(res_wait_q, lpmupd_arb_res_valid, arb_lpmupd_res_grant);
      for (int level = 0; level < NUM_LEVELS; level++) begin
        node_wait_q[level] <= next_wait(node_wait_q[level], lpmupd_arb_node_valid[level],
                                        arb_lpmupd_node_grant[level]);
      end
      for (int way = 0; way < HOST_WAYS; way++) begin
        host_wait_q[way] <=
            next_wait(host_wait_q[way], lpmupd_arb_host_valid[way], arb_lpmupd_host_grant[way]);
      end
      for (int tuple = 0; tuple < NUM_TUPLES; tuple++) begin
        for (int way = 0; way < 2; way++) begin
          acl_wait_q[tuple][way] <= next_wait(acl_wait_q[tuple][way], aclupd_arb_valid[tuple][way],
                                              arb_aclupd_grant[tuple][way]);
        end
      end
    end
  end

  assign update_waiting = u_arb.update_wait;

  // Grants only on idle banks, one client at a time
  always_comb begin
    if (rst_n) begin
      assert (!(arb_lpmupd_root_grant && pipe_arb_root_use));
      assert (!(arb_pipe_res_valid && pipe_arb_res_use));
      assert ((arb_pipe_node_valid & pipe_arb_node_use) == '0);
      assert ((arb_pipe_host_valid & pipe_arb_host_use) == '0);
      assert (!(arb_probe_acl_valid != '0 && probe_arb_acl_use));
    end
  end

  // Progress. Intake never takes a bubble period of lookups in a row while
  // update work waits, and every request is granted within its bound.
  always_comb begin
    if (rst_n) begin
      for (int first = 0; first + BUBBLE_PERIOD <= SLOTS; first++) begin
        assert (!all_waited_lookups(first, BUBBLE_PERIOD));
      end
      assert (root_wait_q < wait_bound(STG_ROOT_ACC));
      assert (res_wait_q < wait_bound(STG_RES_ACC));
      for (int level = 0; level < NUM_LEVELS; level++) begin
        assert (node_wait_q[level] < wait_bound(stg_level_acc(level)));
      end
      for (int way = 0; way < HOST_WAYS; way++) begin
        assert (host_wait_q[way] < wait_bound(STG_HOST_ACC));
      end
      for (int tuple = 0; tuple < NUM_TUPLES; tuple++) begin
        assert (acl_wait_q[tuple][0] < wait_bound(STG_ACL_ACC));
        assert (acl_wait_q[tuple][1] < wait_bound(STG_ACL_ACC));
      end
    end
  end

  // Inductive strengthening. The run counter and the bubble flop follow from
  // the slot history, and a request that has waited n clocks has seen n busy
  // slots at its bank while update work waited at intake.
  localparam int RUN_LIMIT = BUBBLE_PERIOD - 2;

  function automatic logic all_waited_lookups(input int first, input int count);
    logic all_set;
    all_set = 1'b1;
    for (int slot = first; slot < first + count; slot++) begin
      all_set = all_set & slot_q[slot].lookup & slot_q[slot].waited;
    end
    return all_set;
  endfunction

  function automatic logic all_lookups(input int first, input int count);
    logic all_set;
    all_set = 1'b1;
    for (int slot = first; slot < first + count; slot++) all_set = all_set & slot_q[slot].lookup;
    return all_set;
  endfunction

  task automatic check_wait(input logic [WAIT_W-1:0] count, input int stage);
    for (int back = 1; back <= WAIT_LIMIT; back++) begin
      if (count >= WAIT_W'(back)) begin
        assert (slot_q[back-1].waited);
        if (stage + back < SLOTS) assert (slot_q[stage+back].lookup);
      end
    end
  endtask

  always_comb begin
    if (rst_n) begin
      for (int run = 0; run < RUN_LIMIT; run++) begin
        assert ((u_arb.busy_run_q > 5'(run)) == all_lookups(0, run + 1));
      end
      assert (u_arb.busy_run_q <= 5'(RUN_LIMIT));
      assert (arb_key_bubble == (slot_q[0].waited && all_lookups(0, RUN_LIMIT + 1)));
      check_wait(root_wait_q, STG_ROOT_ACC);
      check_wait(res_wait_q, STG_RES_ACC);
      for (int level = 0; level < NUM_LEVELS; level++) begin
        check_wait(node_wait_q[level], stg_level_acc(level));
      end
      for (int way = 0; way < HOST_WAYS; way++) begin
        check_wait(host_wait_q[way], STG_HOST_ACC);
      end
      for (int tuple = 0; tuple < NUM_TUPLES; tuple++) begin
        check_wait(acl_wait_q[tuple][0], STG_ACL_ACC);
        check_wait(acl_wait_q[tuple][1], STG_ACL_ACC);
      end
    end
  end

endmodule
