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

    input logic      lpmupd_arb_root_valid,
    input root_acc_t lpmupd_arb_root,
    input logic      arb_lpmupd_root_grant,

    input logic      [NUM_LEVELS-1:0] lpmupd_arb_node_valid,
    input node_acc_t [NUM_LEVELS-1:0] lpmupd_arb_node,
    input logic      [NUM_LEVELS-1:0] arb_lpmupd_node_grant,

    input logic     lpmupd_arb_res_valid,
    input res_acc_t lpmupd_arb_res,
    input logic     arb_lpmupd_res_grant,

    input logic      [HOST_WAYS-1:0] lpmupd_arb_host_valid,
    input host_acc_t [HOST_WAYS-1:0] lpmupd_arb_host,
    input logic      [HOST_WAYS-1:0] arb_lpmupd_host_grant,

    input logic     [NUM_TUPLES-1:0][1:0] aclupd_arb_valid,
    input acl_acc_t [NUM_TUPLES-1:0][1:0] aclupd_arb_acc,
    input logic     [NUM_TUPLES-1:0][1:0] arb_aclupd_grant
);

  localparam int RUN_W = $clog2(BUBBLE_PERIOD) + 1;

  logic [RUN_W-1:0] waited_busy_run_q;
  logic [RUN_W-1:0] since_bubble_q;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Grants only to a waiting client on an idle bank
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
        lpmupd_arb_node_valid[level] && $stable(
        lpmupd_arb_node[level]
    ));
  end

  for (genvar way = 0; way < HOST_WAYS; way++) begin : g_host
    grant_ok :
    assert property (arb_lpmupd_host_grant[way] |->
        lpmupd_arb_host_valid[way] && !pipe_arb_host_use[way]);
    held :
    assert property (lpmupd_arb_host_valid[way] && !arb_lpmupd_host_grant[way] |=>
        lpmupd_arb_host_valid[way] && $stable(
        lpmupd_arb_host[way]
    ));
  end

  for (genvar tuple = 0; tuple < NUM_TUPLES; tuple++) begin : g_tuple
    for (genvar way = 0; way < 2; way++) begin : g_way
      grant_ok :
      assert property (arb_aclupd_grant[tuple][way] |->
          aclupd_arb_valid[tuple][way] && !probe_arb_acl_use);
      held :
      assert property (aclupd_arb_valid[tuple][way] && !arb_aclupd_grant[tuple][way] |=>
          aclupd_arb_valid[tuple][way] && $stable(
          aclupd_arb_acc[tuple][way]
      ));
    end
  end

  // Requests held until granted
  root_held :
  assert property (lpmupd_arb_root_valid && !arb_lpmupd_root_grant |=>
      lpmupd_arb_root_valid && $stable(
      lpmupd_arb_root
  ));
  res_lpmupd_held :
  assert property (lpmupd_arb_res_valid && !arb_lpmupd_res_grant |=>
      lpmupd_arb_res_valid && $stable(
      lpmupd_arb_res
  ));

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

endmodule

bind brl_slot_arb brl_slot_arb_chk u_brl_slot_arb_chk (.*);
