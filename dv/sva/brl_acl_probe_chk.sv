// Assertions for brl_acl_probe, bound into every instance
module brl_acl_probe_chk
  import brl_pkg::*;
#(
    localparam int ACL_WAYS = 2,
    localparam int TUPLE_OPTIONS = ACL_WAYS * ACL_ENTRIES + 1,
    localparam int MATCH_W = 1 + PRIO_W + RULE_W + ACTION_W
) (
    input logic                                                         clk,
    input logic                                                         rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the slot kind of the intake is checked here.
    input intake_t                                                      key_probe_intake,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [  ACTION_W-1:0]                                 cmd_default_action,
    input logic                                                         probe_arb_acl_use,
    input logic        [NUM_TUPLES-1:0][              1:0]              arb_probe_acl_valid,
    input acl_result_t                                                  probe_pipe_result,
    input logic                                                         probe_valid_s0,
    input logic                                                         probe_valid_s3,
    input logic        [NUM_TUPLES-1:0][TUPLE_OPTIONS-1:0][MATCH_W-1:0] tuple_options_s3
);

  // Intake history
  logic [STG_MERGE-1:0] probe_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_history_q <= '0;
    end else begin
      probe_history_q <= {probe_history_q[STG_MERGE-2:0], probe_valid_s0};
    end
  end

  // Matching copies inside one tuple
  // Each option is the probe's match_t, with the hit flag in its top bit.
  logic [NUM_TUPLES-1:0] copies_differ_s3;

  always_comb begin
    for (int tuple = 0; tuple < NUM_TUPLES; tuple++) begin
      copies_differ_s3[tuple] = 1'b0;
      for (int first = 0; first < TUPLE_OPTIONS; first++) begin
        for (int second = first + 1; second < TUPLE_OPTIONS; second++) begin
          if (tuple_options_s3[tuple][first][MATCH_W-1]
              && tuple_options_s3[tuple][second][MATCH_W-1]
              && tuple_options_s3[tuple][first] != tuple_options_s3[tuple][second]) begin
            copies_differ_s3[tuple] = 1'b1;
          end
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Reset, checked from the second rising edge of a reset, because a reset
  // that is low when the simulation starts gives the asynchronous reset no edge
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= !rst_n;

  no_use_in_reset :
  assert property (disable iff (1'b0) !rst_n && reset_seen |-> !probe_arb_acl_use && !probe_pipe_result.acl_hit);

  // Intake
  intake_single_kind :
  assert property (!(key_probe_intake.lookup && key_probe_intake.walk));
  intake_known :
  assert property (!$isunknown(
      {key_probe_intake.lookup, key_probe_intake.walk, key_probe_intake.vrf_err}
  ));

  // Bank slots
  use_follows_intake :
  assert property ($past(rst_n) |-> probe_arb_acl_use == $past(probe_valid_s0));
  update_in_idle_slot :
  assert property (|arb_probe_acl_valid |-> !probe_arb_acl_use);
  update_known :
  assert property (!$isunknown(arb_probe_acl_valid));

  // One rule per tuple and version
  for (genvar tuple = 0; tuple < NUM_TUPLES; tuple++) begin : g_tuple
    copies_identical :
    assert property (probe_valid_s3 |-> !copies_differ_s3[tuple]);
  end

  // Result
  result_known :
  assert property (!$isunknown(probe_pipe_result));
  hit_from_probed_lookup :
  assert property (probe_pipe_result.acl_hit |-> probe_history_q[STG_MERGE-1]);
  miss_format :
  assert property (!probe_pipe_result.acl_hit |->
      probe_pipe_result.rule == '0 && probe_pipe_result.action == cmd_default_action);

endmodule

bind brl_acl_probe brl_acl_probe_chk u_brl_acl_probe_chk (.*);
