// Assertions for brl_alloc, bound into every instance
module brl_alloc_chk
  import brl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       lpmupd_alloc_req_valid,
    input alloc_req_t lpmupd_alloc_req,
    input logic       alloc_lpmupd_req_ready,
    input logic       alloc_lpmupd_rsp_valid,
    input alloc_rsp_t alloc_lpmupd_rsp,

    input logic        lpmupd_alloc_free_valid,
    input alloc_free_t lpmupd_alloc_free,
    input logic        alloc_lpmupd_free_ready,

    input logic      [NUM_LEVELS-1:0] alloc_arb_node_valid,
    input node_acc_t [NUM_LEVELS-1:0] alloc_arb_node,
    input logic      [NUM_LEVELS-1:0] arb_alloc_node_grant,
    input logic                       alloc_arb_res_valid,
    input res_acc_t                   alloc_arb_res,
    input logic                       arb_alloc_res_grant,

    input alloc_free_words_t alloc_cmd_free_words
);

  // Shadow states of a word. Free words have no entry.
  localparam int WORD_HANDED = 0;
  localparam int WORD_QUARANTINED = 1;

  typedef struct {
    int     state;
    longint since;
  } word_t;

  logic       req_accept;
  logic       free_accept;
  logic       outstanding_q;
  alloc_req_t outstanding_req_q;

  longint     cycle_q;
  word_t      word_q                 [longint];
  int         handed_words_q         [ALLOC_BANKS];

  logic       handed_twice_q;
  logic       handed_early_q;
  logic       freed_unowned_q;
  logic       link_into_handed_q;
  logic       link_into_quarantine_q;

  assign req_accept  = lpmupd_alloc_req_valid && alloc_lpmupd_req_ready;
  assign free_accept = lpmupd_alloc_free_valid && alloc_lpmupd_free_ready;

  function automatic int bank_words(input int bank);
    return bank == RES_BANK ? RES_WORDS * RES_LANES : LEVEL_DEPTH[bank%NUM_LEVELS];
  endfunction

  function automatic int max_size(input int bank);
    return bank == RES_BANK ? MAX_RES_ARRAY : MAX_CHILD_ARRAY;
  endfunction

  function automatic longint word_key(input int bank, input longint ptr);
    return (longint'(bank) << 32) | ptr;
  endfunction

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Request and response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q     <= 1'b0;
      outstanding_req_q <= '0;
    end else if (req_accept) begin
      outstanding_q     <= 1'b1;
      outstanding_req_q <= lpmupd_alloc_req;
    end else if (alloc_lpmupd_rsp_valid) begin
      outstanding_q <= 1'b0;
    end
  end

  req_held :
  assert property (lpmupd_alloc_req_valid && !alloc_lpmupd_req_ready |=>
      lpmupd_alloc_req_valid && $stable(
      lpmupd_alloc_req
  ));
  req_in_range :
  assert property (lpmupd_alloc_req_valid |-> int'(lpmupd_alloc_req.bank) < ALLOC_BANKS
      && lpmupd_alloc_req.size != '0
      && int'(lpmupd_alloc_req.size) <= max_size(
      int'(lpmupd_alloc_req.bank)
  ));
  one_request_at_a_time :
  assert property (req_accept |-> !outstanding_q || alloc_lpmupd_rsp_valid);
  rsp_for_request :
  assert property (alloc_lpmupd_rsp_valid |-> outstanding_q);
  rsp_in_bank :
  assert property (alloc_lpmupd_rsp_valid && alloc_lpmupd_rsp.ok |->
      64'(alloc_lpmupd_rsp.ptr) + 64'(outstanding_req_q.size)
      <= 64'(bank_words(
      int'(outstanding_req_q.bank)
  )));
  delete_never_out_of_memory :
  assert property (alloc_lpmupd_rsp_valid && outstanding_req_q.for_delete |-> alloc_lpmupd_rsp.ok);

  // Frees
  free_held :
  assert property (lpmupd_alloc_free_valid && !alloc_lpmupd_free_ready |=>
      lpmupd_alloc_free_valid && $stable(
      lpmupd_alloc_free
  ));
  free_in_range :
  assert property (lpmupd_alloc_free_valid |-> int'(lpmupd_alloc_free.bank) < ALLOC_BANKS
      && lpmupd_alloc_free.size != '0
      && int'(lpmupd_alloc_free.size) <= max_size(
      int'(lpmupd_alloc_free.bank)
  ));

  // Link accesses
  one_link_access :
  assert property ($onehot0({alloc_arb_node_valid, alloc_arb_res_valid}));
  res_link_one_lane :
  assert property (alloc_arb_res_valid |-> $onehot0(alloc_arb_res.lane_we));
  res_held :
  assert property (alloc_arb_res_valid && !arb_alloc_res_grant |=> alloc_arb_res_valid && $stable(
      alloc_arb_res
  ));

  for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_node
    node_held :
    assert property (alloc_arb_node_valid[level] && !arb_alloc_node_grant[level] |=>
        alloc_arb_node_valid[level] && $stable(
        alloc_arb_node[level]
    ));
  end

  // Shadow ownership of every word. The checks of one clock raise a flag
  // that the properties below see in the next clock. The shadow map is
  // updated with blocking writes, because one clock may touch a word twice.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q                <= 0;
      handed_twice_q         <= 1'b0;
      handed_early_q         <= 1'b0;
      freed_unowned_q        <= 1'b0;
      link_into_handed_q     <= 1'b0;
      link_into_quarantine_q <= 1'b0;
      word_q.delete();
      for (int b = 0; b < ALLOC_BANKS; b++) begin
        handed_words_q[b] <= 0;
      end
    end else begin
      cycle_q                <= cycle_q + 1;
      handed_twice_q         <= 1'b0;
      handed_early_q         <= 1'b0;
      freed_unowned_q        <= 1'b0;
      link_into_handed_q     <= 1'b0;
      link_into_quarantine_q <= 1'b0;

      // Link writes
      for (int b = 0; b < ALLOC_BANKS; b++) begin
        longint ptr;
        logic   written;
        written = 1'b0;
        ptr     = 0;
        if (b == RES_BANK && alloc_arb_res_valid && arb_alloc_res_grant
            && alloc_arb_res.lane_we != '0) begin
          written = 1'b1;
          for (int lane = 0; lane < RES_LANES; lane++) begin
            if (alloc_arb_res.lane_we[lane]) begin
              ptr = longint'(alloc_arb_res.addr) * RES_LANES + longint'(lane);
            end
          end
        end else if (b < NUM_LEVELS && alloc_arb_node_valid[b%NUM_LEVELS]
            && arb_alloc_node_grant[b%NUM_LEVELS] && alloc_arb_node[b%NUM_LEVELS].we) begin
          written = 1'b1;
          ptr     = longint'(alloc_arb_node[b%NUM_LEVELS].addr);
        end
        if (written && word_q.exists(word_key(b, ptr))) begin
          if (word_q[word_key(b, ptr)].state == WORD_HANDED) begin
            link_into_handed_q <= 1'b1;
          end else if (cycle_q - word_q[word_key(b, ptr)].since < longint'(QUARANTINE_CLOCKS)) begin
            link_into_quarantine_q <= 1'b1;
          end
        end
      end

      // Handed out
      if (alloc_lpmupd_rsp_valid && alloc_lpmupd_rsp.ok) begin
        int bank;
        bank = int'(outstanding_req_q.bank);
        for (int w = 0; w < int'(outstanding_req_q.size); w++) begin
          longint key;
          key = word_key(bank, longint'(alloc_lpmupd_rsp.ptr) + longint'(w));
          if (word_q.exists(key)) begin
            if (word_q[key].state == WORD_HANDED) begin
              handed_twice_q <= 1'b1;
            end else if (cycle_q - word_q[key].since < longint'(QUARANTINE_CLOCKS)) begin
              handed_early_q <= 1'b1;
            end
          end
          word_q[key] = '{state: WORD_HANDED, since: cycle_q};
        end
        handed_words_q[bank] <= handed_words_q[bank] + int'(outstanding_req_q.size);
      end

      // Freed, into quarantine or straight back
      if (free_accept) begin
        int bank;
        bank = int'(lpmupd_alloc_free.bank);
        for (int w = 0; w < int'(lpmupd_alloc_free.size); w++) begin
          longint key;
          key = word_key(bank, longint'(lpmupd_alloc_free.ptr) + longint'(w));
          if (!word_q.exists(key) || word_q[key].state != WORD_HANDED) begin
            freed_unowned_q <= 1'b1;
          end
          if (lpmupd_alloc_free.quarantine) begin
            word_q[key] = '{state: WORD_QUARANTINED, since: cycle_q};
          end else begin
            word_q.delete(key);
          end
        end
        if (alloc_lpmupd_rsp_valid && alloc_lpmupd_rsp.ok && int'(outstanding_req_q.bank) == bank)
        begin
          handed_words_q[bank] <= handed_words_q[bank] + int'(outstanding_req_q.size)
              - int'(lpmupd_alloc_free.size);
        end else begin
          handed_words_q[bank] <= handed_words_q[bank] - int'(lpmupd_alloc_free.size);
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // Ownership
  no_block_handed_twice :
  assert property (!handed_twice_q);
  quarantine_before_reuse :
  assert property (!handed_early_q);
  free_of_handed_block :
  assert property (!freed_unowned_q);
  no_link_into_handed_block :
  assert property (!link_into_handed_q);
  no_link_into_quarantine :
  assert property (!link_into_quarantine_q);

  for (genvar b = 0; b < ALLOC_BANKS; b++) begin : g_count
    free_words_match :
    assert property (int'(alloc_cmd_free_words[b]) == bank_words(b) - handed_words_q[b]);
  end

endmodule

bind brl_alloc brl_alloc_chk u_brl_alloc_chk (.*);
