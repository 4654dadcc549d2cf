// Assertions for brl_slot_arb, bound into every instance
module brl_slot_arb_chk
  import brl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic key_arb_intake_busy,
    input logic arb_key_bubble,
    input logic update_wait,

    input logic                  pipe_arb_root_use,
    input logic [NUM_LEVELS-1:0] pipe_arb_node_use,
    input logic                  pipe_arb_res_use,
    input logic [ HOST_WAYS-1:0] pipe_arb_host_use,
    input logic                  probe_arb_acl_use,

    input logic lpmupd_arb_root_valid,
    input logic arb_lpmupd_root_grant,

    input logic [NUM_LEVELS-1:0] lpmupd_arb_node_valid,
    input logic [NUM_LEVELS-1:0] arb_lpmupd_node_grant,

    input logic lpmupd_arb_res_valid,
    input logic arb_lpmupd_res_grant,

    input logic [HOST_WAYS-1:0] lpmupd_arb_host_valid,
    input logic [HOST_WAYS-1:0] arb_lpmupd_host_grant,

    input logic [NUM_TUPLES-1:0][1:0] aclupd_arb_valid,
    input logic [NUM_TUPLES-1:0][1:0] arb_aclupd_grant
);

  localparam int RUN_W = $clog2(BUBBLE_PERIOD) + 1;

  logic [RUN_W-1:0] waited_busy_run_q;
  logic [RUN_W-1:0] since_bubble_q;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Grants on idle banks only
  root_grant_ok :
  assert property (arb_lpmupd_root_grant |-> lpmupd_arb_root_valid && !pipe_arb_root_use);
  res_grant_lpmupd_ok :
  assert property (arb_lpmupd_res_grant |-> lpmupd_arb_res_valid && !pipe_arb_res_use);

  for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_node
    grant_lpmupd_ok :
    assert property (arb_lpmupd_node_grant[level] |->
        lpmupd_arb_node_valid[level] && !pipe_arb_node_use[level]);
    lpmupd_held :
    assert property (lpmupd_arb_node_valid[level] && !arb_lpmupd_node_grant[level] |=>
        lpmupd_arb_node_valid[level]);
  end

  for (genvar way = 0; way < HOST_WAYS; way++) begin : g_host
    grant_ok :
    assert property (arb_lpmupd_host_grant[way] |->
        lpmupd_arb_host_valid[way] && !pipe_arb_host_use[way]);
    held :
    assert property (lpmupd_arb_host_valid[way] && !arb_lpmupd_host_grant[way] |=>
        lpmupd_arb_host_valid[way]);
  end

  // ACL bank grants
  // The ACL banks of every tuple and way share one property of each kind, so
  // that the simulator evaluates two properties a clock instead of 64.
  logic [NUM_TUPLES-1:0][1:0] acl_waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acl_waiting_q <= '0;
    end else begin
      acl_waiting_q <= aclupd_arb_valid & ~arb_aclupd_grant;
    end
  end

  acl_grant_ok :
  assert property ((arb_aclupd_grant & ~aclupd_arb_valid) == '0
      && (!probe_arb_acl_use || arb_aclupd_grant == '0));
  acl_held :
  assert property ((acl_waiting_q & ~aclupd_arb_valid) == '0);

  // Requests held until granted
  root_held :
  assert property (lpmupd_arb_root_valid && !arb_lpmupd_root_grant |=> lpmupd_arb_root_valid);
  res_lpmupd_held :
  assert property (lpmupd_arb_res_valid && !arb_lpmupd_res_grant |=> lpmupd_arb_res_valid);

  // Bubble bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited_busy_run_q <= '0;
      since_bubble_q    <= RUN_W'(BUBBLE_PERIOD);
    end else begin
      if (!(key_arb_intake_busy && update_wait)) begin
        waited_busy_run_q <= '0;
      end else if (waited_busy_run_q != RUN_W'(BUBBLE_PERIOD)) begin
        waited_busy_run_q <= waited_busy_run_q + 1'b1;
      end
      if (arb_key_bubble) begin
        since_bubble_q <= '0;
      end else if (since_bubble_q != RUN_W'(BUBBLE_PERIOD)) begin
        since_bubble_q <= since_bubble_q + 1'b1;
      end
    end
  end

  // Forced bubble
  waiting_update_served :
  assert property (waited_busy_run_q < RUN_W'(BUBBLE_PERIOD - 1) || !(key_arb_intake_busy && update_wait));
  bubble_spacing :
  assert property (arb_key_bubble |-> since_bubble_q >= RUN_W'(BUBBLE_PERIOD - 1));
  bubble_for_update :
  assert property (arb_key_bubble |-> $past(update_wait));
  bubble_single :
  assert property (arb_key_bubble |=> !arb_key_bubble);
  bubble_blocks_intake :
  assert property (arb_key_bubble |-> !key_arb_intake_busy);

  // Wait at each bank
  // A request counts the clocks in which a lookup keeps its bank busy, and
  // must see a slot free of lookups within a bubble period plus the clocks the
  // bubble takes from intake to that bank. A slot taken by a walk is not
  // counted, because a walk is update work too.
  localparam int WAIT_LIMIT = BUBBLE_PERIOD + STG_RES_ACC + 1;
  localparam int WAIT_W = $clog2(WAIT_LIMIT + 1);

  logic [STG_RES_ACC:0] lookup_slot_q;
  logic [ WAIT_W-1:0]   root_wait_q;
  logic [ WAIT_W-1:0]   res_wait_q;
  logic [ WAIT_W-1:0]   node_wait_q  [NUM_LEVELS];
  logic [ WAIT_W-1:0]   host_wait_q  [ HOST_WAYS];
  logic [ WAIT_W-1:0]   acl_wait_q   [NUM_TUPLES][2];

  function automatic logic [WAIT_W-1:0] next_wait(input logic [WAIT_W-1:0] count, input logic valid,
                                                  input logic bank_use, input int stage);
    if (!(valid && bank_use && lookup_slot_q[stage])) return '0;
    return (count == WAIT_W'(WAIT_LIMIT)) ? count : count + 1'b1;
  endfunction

  function automatic logic [WAIT_W-1:0] wait_bound(input int stage);
    return WAIT_W'(BUBBLE_PERIOD + stage + 1);
  endfunction

  // Lookup slots down the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_slot_q <= '0;
    end else begin
      lookup_slot_q <= {lookup_slot_q[STG_RES_ACC-1:0], key_arb_intake_busy};
    end
  end

  // Wait counters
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
      root_wait_q <= next_wait(root_wait_q, lpmupd_arb_root_valid, pipe_arb_root_use, STG_ROOT_ACC);
      res_wait_q <= next_wait(res_wait_q, lpmupd_arb_res_valid, pipe_arb_res_use, STG_RES_ACC);
      for (int level = 0; level < NUM_LEVELS; level++) begin
        node_wait_q[level] <= next_wait(
            node_wait_q[level],
            lpmupd_arb_node_valid[level],
            pipe_arb_node_use[level],
            stg_level_acc(
                level)
        );
      end
      for (int way = 0; way < HOST_WAYS; way++) begin
        host_wait_q[way] <= next_wait(host_wait_q[way], lpmupd_arb_host_valid[way],
                                      pipe_arb_host_use[way], STG_HOST_ACC);
      end
      for (int tuple = 0; tuple < NUM_TUPLES; tuple++) begin
        for (int way = 0; way < 2; way++) begin
          acl_wait_q[tuple][way] <= next_wait(acl_wait_q[tuple][way], aclupd_arb_valid[tuple][way],
                                              probe_arb_acl_use, STG_ACL_ACC);
        end
      end
    end
  end

  // Wait bounds
  root_wait_bound :
  assert property (root_wait_q < wait_bound(STG_ROOT_ACC));
  res_wait_bound :
  assert property (res_wait_q < wait_bound(STG_RES_ACC));

  for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_node_wait
    bound :
    assert property (node_wait_q[level] < wait_bound(stg_level_acc(level)));
  end

  for (genvar way = 0; way < HOST_WAYS; way++) begin : g_host_wait
    bound :
    assert property (host_wait_q[way] < wait_bound(STG_HOST_ACC));
  end

  logic [NUM_TUPLES-1:0][1:0] acl_wait_over;

  always_comb begin
    for (int tuple = 0; tuple < NUM_TUPLES; tuple++) begin
      for (int way = 0; way < 2; way++) begin
        acl_wait_over[tuple][way] = acl_wait_q[tuple][way] >= wait_bound(STG_ACL_ACC);
      end
    end
  end

  acl_wait_bound :
  assert property (acl_wait_over == '0);

  // Cover points
  cov_forced_bubble :
  cover property (arb_key_bubble);

endmodule

bind brl_slot_arb brl_slot_arb_chk u_brl_slot_arb_chk (.*);
