// Per-bank slot arbiter. Every bank grants its one update-side request in a
// cycle the pipeline leaves it idle. When update work waits and intake has
// taken a lookup in each of the last 31 cycles, we force one idle intake slot,
// which then passes every bank in turn.
module brl_slot_arb
  import brl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic key_arb_intake_busy,
    input  logic lpmupd_walk_pending,
    output logic arb_key_bubble,
    output logic arb_cmd_bubble_strobe,

    input logic                  pipe_arb_root_use,
    input logic [NUM_LEVELS-1:0] pipe_arb_node_use,
    input logic                  pipe_arb_res_use,
    input logic [ HOST_WAYS-1:0] pipe_arb_host_use,
    input logic                  probe_arb_acl_use,

    // Requests and grants
    // The access words go from the requester straight to the bank, and only
    // the valids pass through here.
    input  logic lpmupd_arb_root_valid,
    output logic arb_lpmupd_root_grant,

    input  logic [NUM_LEVELS-1:0] lpmupd_arb_node_valid,
    output logic [NUM_LEVELS-1:0] arb_lpmupd_node_grant,

    input  logic lpmupd_arb_res_valid,
    output logic arb_lpmupd_res_grant,

    input  logic [HOST_WAYS-1:0] lpmupd_arb_host_valid,
    output logic [HOST_WAYS-1:0] arb_lpmupd_host_grant,

    input  logic [NUM_TUPLES-1:0][1:0] aclupd_arb_valid,
    output logic [NUM_TUPLES-1:0][1:0] arb_aclupd_grant,

    output logic                       arb_pipe_root_valid,
    output logic [NUM_LEVELS-1:0]      arb_pipe_node_valid,
    output logic                       arb_pipe_res_valid,
    output logic [ HOST_WAYS-1:0]      arb_pipe_host_valid,
    output logic [NUM_TUPLES-1:0][1:0] arb_probe_acl_valid
);

  // The bubble flop adds a clock, so we decide in the 31st busy clock in a row
  // and the 32nd intake slot is the idle one.
  localparam int RUN_W = $clog2(BUBBLE_PERIOD);
  localparam logic [RUN_W-1:0] RUN_LIMIT = RUN_W'(BUBBLE_PERIOD - 2);

  logic             update_wait;
  logic [RUN_W-1:0] busy_run_q;
  logic             bubble_q;
  logic             bubble_d;

  // Root table and host ways
  assign arb_lpmupd_root_grant = lpmupd_arb_root_valid & ~pipe_arb_root_use;
  assign arb_pipe_root_valid = arb_lpmupd_root_grant;

  assign arb_lpmupd_host_grant = lpmupd_arb_host_valid & ~pipe_arb_host_use;
  assign arb_pipe_host_valid = arb_lpmupd_host_grant;

  // Node banks and result bank
  assign arb_lpmupd_node_grant = lpmupd_arb_node_valid & ~pipe_arb_node_use;
  assign arb_pipe_node_valid = arb_lpmupd_node_grant;

  assign arb_lpmupd_res_grant = lpmupd_arb_res_valid & ~pipe_arb_res_use;
  assign arb_pipe_res_valid = arb_lpmupd_res_grant;

  // ACL banks
  assign arb_aclupd_grant = aclupd_arb_valid & {NUM_TUPLES * 2{~probe_arb_acl_use}};
  assign arb_probe_acl_valid = arb_aclupd_grant;

  // Waiting update work
  assign update_wait = lpmupd_walk_pending
      | (lpmupd_arb_root_valid & ~arb_lpmupd_root_grant)
      | |(lpmupd_arb_node_valid & ~arb_lpmupd_node_grant)
      | (lpmupd_arb_res_valid & ~arb_lpmupd_res_grant)
      | |(lpmupd_arb_host_valid & ~arb_lpmupd_host_grant)
      | |(aclupd_arb_valid & ~arb_aclupd_grant);

  // Forced bubble
  assign bubble_d = update_wait & key_arb_intake_busy & (busy_run_q >= RUN_LIMIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_run_q <= '0;
      bubble_q   <= 1'b0;
    end else begin
      bubble_q <= bubble_d;
      if (!key_arb_intake_busy) begin
        busy_run_q <= '0;
      end else if (busy_run_q != RUN_LIMIT) begin
        busy_run_q <= busy_run_q + 1'b1;
      end
    end
  end

  assign arb_key_bubble        = bubble_q;
  assign arb_cmd_bubble_strobe = bubble_q;

endmodule
