// Assertions for brl_lpm_plan, bound into every instance
module brl_lpm_plan_chk (
    input logic clk,
    input logic rst_n,
    input logic walk_start,
    input logic pipe_lpmupd_walk_node_valid,
    input logic last_any_q,
    input logic keep_any_q
);

  // Node seen in this walk
  logic node_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_seen_q <= 1'b0;
    end else if (walk_start) begin
      node_seen_q <= 1'b0;
    end else if (pipe_lpmupd_walk_node_valid) begin
      node_seen_q <= 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Plan nodes come from the walk
  last_node_returned :
  assert property (last_any_q |-> node_seen_q);

  kept_node_returned :
  assert property (keep_any_q |-> last_any_q);

endmodule

bind brl_lpm_plan brl_lpm_plan_chk u_brl_lpm_plan_chk (.*);
