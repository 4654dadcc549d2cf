// Formal harness of brl_key with an in-order pipe stand-in
module brl_key_formal
  import brl_pkg::*;
(
    input logic        clk,
    input logic        req_valid,
    input lookup_req_t req_request,
    input logic        res_ready,
    input logic        init_done,
    input logic        aclupd_version,
    input logic        arb_key_bubble,
    input logic        lpmupd_key_walk_valid,
    input walk_req_t   lpmupd_key_walk,
    input logic        pipe_deliver
);

  localparam int COUNT_W = $clog2(RESULT_FIFO_DEPTH + 1) + 1;
  localparam int TAG_BIT = $bits(result_t) - TAG_W;

  logic                  rst_n;
  logic                  started_q = 1'b0;
  logic                  req_ready;
  logic                  res_valid;
  result_t               res_result;
  logic                  key_arb_intake_busy;
  logic                  key_lpmupd_walk_ready;
  intake_t               key_pipe_intake;
  logic                  pipe_key_result_valid;
  result_t               pipe_key_result;
  logic                  key_cmd_lookup_strobe;
  logic                  key_cmd_walk_strobe;

  logic                  lookup_accept;
  logic                  result_leave;
  logic                  marked_accept;
  logic                  marked_leave;
  logic                  intake_marked;
  logic                  pipe_marked_out;
  logic    [COUNT_W-1:0] pipe_count_q;
  logic                  pipe_mark_q;
  logic    [COUNT_W-1:0] pipe_ahead_q;
  logic    [COUNT_W-1:0] outstanding_q;
  logic    [COUNT_W-1:0] stored_q;
  logic    [COUNT_W-1:0] ahead_q;
  logic                  mark_in_q;
  logic                  mark_out_q;

  // Reset in the first clock only
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  brl_key u_key (.*);

  // Pipe stand-in. Lookups leave it in order after any number of clocks, which
  // includes the fixed depth of brl_lpm_pipe. A marked lookup has bit 0 of its
  // tag set, and the solver may mark any one lookup.
  assign intake_marked = key_pipe_intake.lookup & key_pipe_intake.req.tag[0];
  assign pipe_key_result_valid = pipe_deliver & (pipe_count_q != '0);
  assign pipe_marked_out = pipe_key_result_valid & pipe_mark_q & (pipe_ahead_q == '0);

  always_comb begin
    pipe_key_result     = '0;
    pipe_key_result.tag = TAG_W'(pipe_marked_out);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_count_q <= '0;
      pipe_mark_q  <= 1'b0;
      pipe_ahead_q <= '0;
    end else begin
      pipe_count_q <= pipe_count_q + COUNT_W'(key_pipe_intake.lookup)
          - COUNT_W'(pipe_key_result_valid);
      if (intake_marked) begin
        pipe_mark_q  <= 1'b1;
        pipe_ahead_q <= pipe_count_q - COUNT_W'(pipe_key_result_valid);
      end else if (pipe_marked_out) begin
        pipe_mark_q <= 1'b0;
      end else if (pipe_key_result_valid && pipe_ahead_q != '0) begin
        pipe_ahead_q <= pipe_ahead_q - 1'b1;
      end
    end
  end

  // Port events
  assign lookup_accept = req_valid & req_ready;
  assign result_leave  = res_valid & res_ready;
  assign marked_accept = lookup_accept & req_request.tag[0];
  assign marked_leave  = result_leave & res_result.tag[0];

  // One marked lookup at most
  always_comb assume (!(marked_accept && mark_in_q));

  // Reference counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      stored_q      <= '0;
      ahead_q       <= '0;
      mark_in_q     <= 1'b0;
      mark_out_q    <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + COUNT_W'(lookup_accept) - COUNT_W'(result_leave);
      stored_q      <= stored_q + COUNT_W'(pipe_key_result_valid) - COUNT_W'(result_leave);
      if (marked_accept) begin
        mark_in_q <= 1'b1;
        ahead_q   <= outstanding_q - COUNT_W'(result_leave);
      end else if (result_leave && ahead_q != '0) begin
        ahead_q <= ahead_q - 1'b1;
      end
      if (marked_leave) begin
        mark_out_q <= 1'b1;
      end
    end
  end

  // Credits and FIFO room
  always_comb begin
    if (rst_n) begin
      assert (!lookup_accept || outstanding_q < COUNT_W'(RESULT_FIFO_DEPTH));
      assert (outstanding_q <= COUNT_W'(RESULT_FIFO_DEPTH));
      assert (stored_q <= COUNT_W'(RESULT_FIFO_DEPTH));
      assert (!result_leave || stored_q != '0 || pipe_key_result_valid);
    end
  end

  // Order of the marked lookup
  always_comb begin
    if (rst_n) begin
      assert (!marked_leave || (mark_in_q && !mark_out_q && ahead_q == '0));
      assert (!(result_leave && mark_in_q && !mark_out_q && ahead_q == '0) || marked_leave);
    end
  end

  // Inductive strengthening. The result FIFO keeps its oldest results in head
  // flops, then a pair being read from the RAM, then the pairs in the RAM, then
  // a lone result waiting for its partner. We tie the reference counts to the
  // pipe stand-in and to those places, and place the mark in exactly one.
  localparam int HEAD_DEPTH = 4;
  localparam int PAIR_DEPTH = 1 << $clog2(RESULT_FIFO_DEPTH / 2 + 1);
  localparam int HEAD_AW = $clog2(HEAD_DEPTH);
  localparam int PAIR_AW = $clog2(PAIR_DEPTH);
  localparam int WIDTH = $bits(result_t);

  logic [COUNT_W-1:0] head_count;
  logic [COUNT_W-1:0] pair_count;
  logic [COUNT_W-1:0] pair_read;
  logic [COUNT_W-1:0] lone_count;
  logic [COUNT_W-1:0] fifo_count;
  logic [COUNT_W-1:0] head_offset[HEAD_DEPTH];
  logic [COUNT_W-1:0] pair_offset[PAIR_DEPTH];
  logic [HEAD_DEPTH-1:0] head_mark;
  logic [PAIR_DEPTH-1:0][1:0] pair_mark;
  logic [1:0] read_mark;
  logic lone_mark;
  logic intake_mark;
  logic [HEAD_AW-1:0] head_slot;
  logic [PAIR_AW-1:0] pair_slot;
  logic fifo_marked;

  assign head_count  = COUNT_W'(u_key.u_result_fifo.head_count_q);
  assign pair_count  = COUNT_W'(u_key.u_result_fifo.pair_count_q);
  assign pair_read   = COUNT_W'(u_key.u_result_fifo.pair_read_q);
  assign lone_count  = COUNT_W'(u_key.u_result_fifo.lone_valid_q);
  assign fifo_count  = COUNT_W'(u_key.u_result_fifo.count_q);
  assign intake_mark = u_key.intake_lookup_q & u_key.intake_req_q.tag[0];
  assign lone_mark   = u_key.u_result_fifo.lone_valid_q & u_key.u_result_fifo.lone_q[TAG_BIT];

  always_comb begin
    for (int entry = 0; entry < HEAD_DEPTH; entry++) begin
      head_slot = HEAD_AW'(entry) - u_key.u_result_fifo.head_rd_q;
      head_offset[entry] = COUNT_W'(head_slot);
      head_mark[entry] = (head_offset[entry] < head_count) & u_key.u_result_fifo.head_q[entry][TAG_BIT];
    end
    for (int half = 0; half < 2; half++) begin
      read_mark[half] = u_key.u_result_fifo.pair_read_q
          & u_key.u_result_fifo.u_pairs.rdata[half*WIDTH+TAG_BIT];
    end
    for (int entry = 0; entry < PAIR_DEPTH; entry++) begin
      pair_slot = PAIR_AW'(entry) - u_key.u_result_fifo.pair_rd_q;
      pair_offset[entry] = COUNT_W'(pair_slot);
      for (int half = 0; half < 2; half++) begin
        pair_mark[entry][half] = (pair_offset[entry] < pair_count)
            & u_key.u_result_fifo.u_pairs.g_array.mem_q[entry][half*WIDTH+TAG_BIT];
      end
    end
    fifo_marked = (head_mark != '0) | (read_mark != '0) | (pair_mark != '0) | lone_mark;
  end

  always_comb begin
    if (rst_n) begin
      assert (outstanding_q == COUNT_W'(u_key.credit_count_q));
      assert (outstanding_q == COUNT_W'(u_key.intake_lookup_q) + pipe_count_q + fifo_count);
      assert (stored_q == fifo_count);
      assert (fifo_count == head_count + 2 * pair_read + 2 * pair_count + lone_count);
      assert (pipe_count_q <= COUNT_W'(RESULT_FIFO_DEPTH));
      assert (fifo_count <= COUNT_W'(RESULT_FIFO_DEPTH));
      assert (head_count <= COUNT_W'(HEAD_DEPTH));
      assert (head_count + 2 * pair_read <= COUNT_W'(HEAD_DEPTH));
      assert (HEAD_AW'(u_key.u_result_fifo.head_wr_q - u_key.u_result_fifo.head_rd_q)
          == HEAD_AW'(head_count));
      assert (PAIR_AW'(u_key.u_result_fifo.pair_wr_q - u_key.u_result_fifo.pair_rd_q)
          == PAIR_AW'(pair_count));
      assert (pair_count < COUNT_W'(PAIR_DEPTH));
      assert (mark_in_q || !mark_out_q);
      assert (!pipe_mark_q || pipe_ahead_q < pipe_count_q);
      assert (32'(intake_mark) + 32'(pipe_mark_q) + 32'($countones(
          head_mark
      )) + 32'($countones(
          read_mark
      )) + 32'($countones(
          pair_mark
      )) + 32'(lone_mark) == 32'(mark_in_q && !mark_out_q));
      assert (!intake_mark || ahead_q == pipe_count_q + fifo_count);
      assert (!pipe_mark_q || ahead_q == pipe_ahead_q + fifo_count);
      assert (!lone_mark || ahead_q == fifo_count - 1'b1);
      for (int half = 0; half < 2; half++) begin
        assert (!read_mark[half] || ahead_q == head_count + COUNT_W'(half));
      end
      for (int entry = 0; entry < HEAD_DEPTH; entry++) begin
        assert (!head_mark[entry] || ahead_q == head_offset[entry]);
      end
      for (int entry = 0; entry < PAIR_DEPTH; entry++) begin
        for (int half = 0; half < 2; half++) begin
          assert (!pair_mark[entry][half]
              || ahead_q == head_count + 2 * pair_read + 2 * pair_offset[entry] + COUNT_W'(half));
        end
      end
    end
  end

endmodule
