// Assertions for brl_key, bound into every instance
module brl_key_chk
  import brl_pkg::*;
#(
    localparam int CREDIT_W = $clog2(RESULT_FIFO_DEPTH + 1)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       req_valid,
    input logic                       req_ready,
    input lookup_req_t                req_request,
    input logic                       res_valid,
    input logic                       res_ready,
    input result_t                    res_result,
    input logic                       init_done_q,
    input logic                       arb_key_bubble,
    input logic                       lookup_accept,
    input logic                       walk_accept,
    input logic                       lpmupd_key_walk_valid,
    input walk_req_t                  lpmupd_key_walk,
    input logic                       key_lpmupd_walk_ready,
    input logic                       intake_lookup_q,
    input logic                       intake_walk_q,
    input logic                       pipe_key_result_valid,
    input logic        [CREDIT_W-1:0] credit_count_q,
    input logic        [CREDIT_W-1:0] result_fifo_count,
    input logic                       result_fifo_full
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Idle in reset
  // We check from the second rising edge of a reset, because a reset that is
  // already low at time zero gives the asynchronous reset no edge.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= !rst_n;

  idle_in_reset :
  assert property (disable iff (1'b0) !rst_n && reset_seen |->
      !req_ready && !res_valid && !key_lpmupd_walk_ready);

  // Input protocol
  req_held :
  assert property (req_valid && !req_ready |=> req_valid && $stable(req_request));
  walk_held :
  assert property (lpmupd_key_walk_valid && !key_lpmupd_walk_ready |=>
      lpmupd_key_walk_valid && $stable(
      lpmupd_key_walk
  ));

  // Intake gating
  ready_gated :
  assert property (req_ready |-> init_done_q && !arb_key_bubble);
  walk_yields :
  assert property (walk_accept |-> !lookup_accept);
  intake_single :
  assert property (!(intake_lookup_q && intake_walk_q));

  // Credit bounds
  credit_bound :
  assert property (credit_count_q <= CREDIT_W'(RESULT_FIFO_DEPTH));
  fifo_within_credit :
  assert property (result_fifo_count <= credit_count_q);
  result_has_credit :
  assert property (pipe_key_result_valid |-> credit_count_q > result_fifo_count);
  no_result_lost :
  assert property (pipe_key_result_valid && result_fifo_full |-> res_ready);

  // Result port
  res_held :
  assert property (res_valid && !res_ready |=> res_valid && $stable(res_result));

  // Result order
  // We keep the tags of accepted lookups in order, and every result that
  // leaves must carry the oldest one.
  logic [TAG_W-1:0] tag_queue   [$];
  logic [TAG_W-1:0] oldest_tag;
  int               lookups_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_queue.delete();
    end else begin
      if (res_valid && res_ready && tag_queue.size() != 0) begin
        void'(tag_queue.pop_front());
      end
      if (lookup_accept) begin
        tag_queue.push_back(req_request.tag);
      end
    end
  end

  assign lookups_out = tag_queue.size();
  assign oldest_tag  = lookups_out != 0 ? tag_queue[0] : '0;

  accept_has_room :
  assert property (lookup_accept |-> lookups_out < RESULT_FIFO_DEPTH);
  result_requested :
  assert property (res_valid |-> lookups_out != 0);
  result_in_order :
  assert property (res_valid && res_ready |-> res_result.tag == oldest_tag);

  // Cover points
  cov_result_fifo_full_backpressure :
  cover property (result_fifo_full && res_valid && !res_ready);
  cov_reset_mid_traffic :
  cover property (disable iff (1'b0) !rst_n && $past(rst_n) && $past(credit_count_q != '0));

endmodule

bind brl_key brl_key_chk u_brl_key_chk (.*);
