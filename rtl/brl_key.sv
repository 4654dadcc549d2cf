// Lookup intake and in-order result return. We register each accepted request,
// or a route walk when no lookup comes in, as the intake slot of the pipeline,
// with IPv4 addresses moved to the top bits. Every lookup holds a credit from
// acceptance until its result leaves, so the result FIFO can always take what
// the pipe delivers. An empty FIFO is bypassed, which keeps the latency exact.
module brl_key
  import brl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        req_valid,
    output logic        req_ready,
    input  lookup_req_t req_request,

    output logic    res_valid,
    input  logic    res_ready,
    output result_t res_result,

    input logic init_done,
    input logic aclupd_version,

    input  logic arb_key_bubble,
    output logic key_arb_intake_busy,

    input  logic      lpmupd_key_walk_valid,
    input  walk_req_t lpmupd_key_walk,
    output logic      key_lpmupd_walk_ready,

    output intake_t key_pipe_intake,

    input logic    pipe_key_result_valid,
    input result_t pipe_key_result,

    output logic key_cmd_lookup_strobe,
    output logic key_cmd_walk_strobe
);

  localparam int CREDIT_W = $clog2(RESULT_FIFO_DEPTH + 1);
  localparam logic [VRF_W:0] VRF_LIMIT = (VRF_W + 1)'(NUM_VRF);

  logic                       run_q;
  logic                       init_done_q;
  logic        [CREDIT_W-1:0] credit_count_q;
  logic                       lookup_accept;
  logic                       walk_accept;
  logic                       result_leave;
  intake_t                    intake_d;
  logic                       intake_lookup_q;
  logic                       intake_walk_q;
  lookup_req_t                intake_req_q;
  logic                       intake_version_q;
  logic                       intake_vrf_err_q;
  logic        [   LEN_W-1:0] intake_walk_len_q;

  logic                       result_fifo_push;
  logic                       result_fifo_pop;
  result_t                    result_fifo_head;
  logic                       result_fifo_head_valid;
  logic                       result_fifo_empty;
  // verilator lint_off UNUSEDSIGNAL
  // Only the bound checker reads the FIFO occupancy and full flag.
  logic                       result_fifo_full;
  logic        [CREDIT_W-1:0] result_fifo_count;
  // verilator lint_on UNUSEDSIGNAL

  // Intake handshakes
  assign req_ready = init_done_q & ~arb_key_bubble & (credit_count_q != CREDIT_W'(RESULT_FIFO_DEPTH));
  assign lookup_accept = req_valid & req_ready;
  assign key_lpmupd_walk_ready = run_q & ~lookup_accept;
  assign walk_accept = lpmupd_key_walk_valid & key_lpmupd_walk_ready;
  assign key_arb_intake_busy = lookup_accept;

  // Key normalization
  always_comb begin
    intake_d = '0;
    intake_d.version = aclupd_version;
    if (lookup_accept) begin
      intake_d.lookup = 1'b1;
      intake_d.req = req_request;
      if (req_request.fam == FAM_V4) begin
        intake_d.req.dst = {req_request.dst[31:0], 96'b0};
        intake_d.req.src = {req_request.src[31:0], 96'b0};
      end
    end else begin
      intake_d.walk = walk_accept;
      intake_d.req.vrf = lpmupd_key_walk.vrf;
      intake_d.req.fam = lpmupd_key_walk.fam;
      intake_d.req.dst = lpmupd_key_walk.addr;
      intake_d.walk_len = lpmupd_key_walk.len;
    end
    intake_d.vrf_err = {1'b0, intake_d.req.vrf} >= VRF_LIMIT;
  end

  // Intake register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_lookup_q <= 1'b0;
      intake_walk_q   <= 1'b0;
    end else begin
      intake_lookup_q <= intake_d.lookup;
      intake_walk_q   <= intake_d.walk;
    end
  end

  // The intake fields load in every clock without an enable, because the two
  // flags above qualify them.
  always_ff @(posedge clk) begin
    intake_req_q      <= intake_d.req;
    intake_version_q  <= intake_d.version;
    intake_vrf_err_q  <= intake_d.vrf_err;
    intake_walk_len_q <= intake_d.walk_len;
  end

  // Pipeline intake
  always_comb begin
    key_pipe_intake.lookup   = intake_lookup_q;
    key_pipe_intake.walk     = intake_walk_q;
    key_pipe_intake.req      = intake_req_q;
    key_pipe_intake.version  = intake_version_q;
    key_pipe_intake.vrf_err  = intake_vrf_err_q;
    key_pipe_intake.walk_len = intake_walk_len_q;
  end

  // Counter strobes
  assign key_cmd_lookup_strobe = intake_lookup_q;
  assign key_cmd_walk_strobe   = intake_walk_q;

  // Run state and credits
  assign result_leave          = res_valid & res_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q          <= 1'b0;
      init_done_q    <= 1'b0;
      credit_count_q <= '0;
    end else begin
      run_q       <= 1'b1;
      init_done_q <= init_done;
      if (lookup_accept != result_leave) begin
        credit_count_q <= lookup_accept ? credit_count_q + 1'b1 : credit_count_q - 1'b1;
      end
    end
  end

  // Result FIFO with bypass
  // A result waits in the FIFO whenever an older one is still inside, even if
  // the FIFO has no head to show yet.
  assign result_fifo_push = pipe_key_result_valid & ~(result_fifo_empty & res_ready);
  assign result_fifo_pop  = result_fifo_head_valid & res_ready;

  brl_key_fifo #(
      .WIDTH($bits(result_t)),
      .DEPTH(RESULT_FIFO_DEPTH)
  ) u_result_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (result_fifo_push),
      .push_data (pipe_key_result),
      .pop       (result_fifo_pop),
      .pop_data  (result_fifo_head),
      .head_valid(result_fifo_head_valid),
      .empty     (result_fifo_empty),
      .full      (result_fifo_full),
      .count     (result_fifo_count)
  );

  assign res_valid  = result_fifo_head_valid | (result_fifo_empty & pipe_key_result_valid);
  assign res_result = result_fifo_head_valid ? result_fifo_head : pipe_key_result;

endmodule
