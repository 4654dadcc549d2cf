// Assertions for brl_tm_ingress, bound into every instance
module brl_tm_ingress_chk
  import brl_tm_pkg::*;
#(
    parameter int INGRESS_PORT = 0,
    parameter int SLOTS = 4,
    parameter int SKID_PTR_W = 7,
    parameter int SLOT_W = 2
) (
    input logic clk,
    input logic rst_n,
    // Only the port's enable is checked here.
    // verilator lint_off UNUSEDSIGNAL
    input cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic buf_init_done,

    input logic in_tready,

    input logic       ing_adm_req_valid,
    input admit_req_t ing_adm_req,
    input logic       adm_ing_req_ready,
    input logic       adm_ing_resp_valid,

    input logic        ing_buf_wr_valid,
    input cell_write_t ing_buf_wr,
    input logic        buf_ing_wr_grant,

    input logic      ing_buf_free_valid,
    input cell_ptr_t ing_buf_free_ptr,
    input logic      buf_ing_free_ready,

    input logic  ing_que_enq_valid,
    input desc_t ing_que_enq_desc,
    input logic  que_ing_enq_ready,

    input logic     ing_adm_rel_valid,
    input release_t ing_adm_rel,
    input logic     adm_ing_rel_ready,

    // Internal steps
    input logic                  skid_read,
    input logic [SKID_PTR_W-1:0] skid_used,
    input logic                  in_take,
    input logic                  in_take_first,
    input logic [      SLOT_W:0] slots_used,
    input logic                  wr_final_q,
    input logic                  discard_retire,
    input logic                  retire_valid_q,
    input logic                  retire_written_q,
    input logic                  retire_ok_q,
    input logic                  job_pop,
    input logic                  log_room,
    input logic                  job_room
);

  logic                 wr_grant;
  logic [ BEAT_SEL_W:0] reads_left_q;
  logic [ BEAT_SEL_W:0] bus_busy_q;
  logic                 adm_outstanding_q;
  logic [PKT_CELLS_W:0] packet_cells_q;
  logic [PKT_CELLS_W:0] retired_cells_q;
  logic [PKT_CELLS_W:0] replay_cells_q    [4];
  logic [          1:0] job_push_index_q;
  logic [          1:0] job_pop_index_q;
  logic [PKT_CELLS_W:0] frees_q;
  logic                 free_take;

  assign wr_grant  = ing_buf_wr_valid && buf_ing_wr_grant;
  assign free_take = ing_buf_free_valid && buf_ing_free_ready;

  // Helper state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_left_q <= '0;
      bus_busy_q <= '0;
      adm_outstanding_q <= 1'b0;
      packet_cells_q <= '0;
      retired_cells_q <= '0;
      job_push_index_q <= '0;
      job_pop_index_q <= '0;
      frees_q <= '0;
      for (int index = 0; index < 4; index++) begin
        replay_cells_q[index] <= '0;
      end
    end else begin
      if (wr_grant) begin
        reads_left_q <= (BEAT_SEL_W + 1)'(ing_buf_wr.last_beat) + 1'b1;
        bus_busy_q   <= (BEAT_SEL_W + 1)'(ing_buf_wr.last_beat);
      end else begin
        if (reads_left_q != '0) begin
          reads_left_q <= reads_left_q - 1'b1;
        end
        if (bus_busy_q != '0) begin
          bus_busy_q <= bus_busy_q - 1'b1;
        end
      end

      if (ing_adm_req_valid && adm_ing_req_ready) begin
        adm_outstanding_q <= 1'b1;
      end else if (adm_ing_resp_valid) begin
        adm_outstanding_q <= 1'b0;
      end

      if ((wr_grant && wr_final_q) || discard_retire) begin
        packet_cells_q  <= '0;
        retired_cells_q <= packet_cells_q + (PKT_CELLS_W + 1)'(wr_grant);
      end else if (wr_grant) begin
        packet_cells_q <= packet_cells_q + 1'b1;
      end

      if (retire_valid_q && retire_written_q && !retire_ok_q) begin
        replay_cells_q[job_push_index_q] <= retired_cells_q;
        job_push_index_q <= job_push_index_q + 1'b1;
      end
      if (job_pop) begin
        job_pop_index_q <= job_pop_index_q + 1'b1;
        frees_q <= '0;
      end else if (free_take) begin
        frees_q <= frees_q + 1'b1;
      end
    end
  end

  // Handshakes hold until taken
  ingress_adm_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_adm_req_valid && !adm_ing_req_ready |=> ing_adm_req_valid && $stable(
      ing_adm_req
  ));

  ingress_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_buf_wr_valid && !buf_ing_wr_grant |=> ing_buf_wr_valid && $stable(
      ing_buf_wr
  ));

  ingress_free_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_buf_free_valid && !buf_ing_free_ready |=>
      ing_buf_free_valid && $stable(
      ing_buf_free_ptr
  ));

  ingress_enq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_que_enq_valid && !que_ing_enq_ready |=>
      ing_que_enq_valid && $stable(
      ing_que_enq_desc
  ));

  ingress_rel_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_adm_rel_valid && !adm_ing_rel_ready |=> ing_adm_rel_valid && $stable(
      ing_adm_rel
  ));

  // Write data only in the sweep window of a grant
  ingress_read_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) skid_read == (reads_left_q != '0));

  ingress_wr_bus_free :
  assert property (@(posedge clk) disable iff (!rst_n) ing_buf_wr_valid |-> bus_busy_q == '0);

  // One admission outstanding
  ingress_one_admission :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_adm_req_valid |-> !adm_outstanding_q || adm_ing_resp_valid);

  ingress_no_stray_answer :
  assert property (@(posedge clk) disable iff (!rst_n) adm_ing_resp_valid |-> adm_outstanding_q);

  // Replays return exactly the cells written
  ingress_replay_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_pop |->
      frees_q + (PKT_CELLS_W + 1)'(free_take) == replay_cells_q[job_pop_index_q]);

  // Skid and records never overflow
  ingress_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_take |-> skid_used < SKID_PTR_W'(SKID_BEATS));

  ingress_slot_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_take_first |-> slots_used < (SLOT_W + 1)'(SLOTS));

  // No tready in reset, before the free lists are filled or on a disabled port
  // The reset check samples at a falling edge after a rising edge in reset.
  // A synchronized reset that starts low from random initial values gives the
  // flops no edge, so it only reaches them at the first rising edge, and a
  // clock that starts high falls at time zero before that.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= !rst_n;

  ingress_no_ready_in_reset :
  assert property (@(negedge clk) !rst_n && reset_seen |-> !in_tready);

  ingress_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) in_tready |-> buf_init_done && $past(
      cfg.ingress_enable[INGRESS_PORT]
  ));

  // Stalls that the tests must reach
  cov_skid_full :
  cover property (@(posedge clk) disable iff (!rst_n) skid_used == SKID_PTR_W'(SKID_BEATS));

  cov_slots_full :
  cover property (@(posedge clk) disable iff (!rst_n) slots_used == (SLOT_W + 1)'(SLOTS));

  cov_log_full :
  cover property (@(posedge clk) disable iff (!rst_n) !log_room);

  cov_jobs_full :
  cover property (@(posedge clk) disable iff (!rst_n) !job_room);

endmodule

bind brl_tm_ingress brl_tm_ingress_chk #(
    .INGRESS_PORT(INGRESS_PORT),
    .SLOTS       (SLOTS),
    .SKID_PTR_W  (SKID_PTR_W),
    .SLOT_W      (SLOT_W)
) u_ingress_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg               (cfg),
    .buf_init_done     (buf_init_done),
    .in_tready         (in_tready),
    .ing_adm_req_valid (ing_adm_req_valid),
    .ing_adm_req       (ing_adm_req),
    .adm_ing_req_ready (adm_ing_req_ready),
    .adm_ing_resp_valid(adm_ing_resp_valid),
    .ing_buf_wr_valid  (ing_buf_wr_valid),
    .ing_buf_wr        (ing_buf_wr),
    .buf_ing_wr_grant  (buf_ing_wr_grant),
    .ing_buf_free_valid(ing_buf_free_valid),
    .ing_buf_free_ptr  (ing_buf_free_ptr),
    .buf_ing_free_ready(buf_ing_free_ready),
    .ing_que_enq_valid (ing_que_enq_valid),
    .ing_que_enq_desc  (ing_que_enq_desc),
    .que_ing_enq_ready (que_ing_enq_ready),
    .ing_adm_rel_valid (ing_adm_rel_valid),
    .ing_adm_rel       (ing_adm_rel),
    .adm_ing_rel_ready (adm_ing_rel_ready),
    .skid_read         (pop_active_q),
    .skid_used         (skid_used),
    .in_take           (in_take),
    .in_take_first     (in_take_first),
    .slots_used        (slots_used),
    .wr_final_q        (wr_final_q),
    .discard_retire    (discard_retire),
    .retire_valid_q    (retire_valid_q),
    .retire_written_q  (retire_written_q),
    .retire_ok_q       (retire_ok_q),
    .job_pop           (u_replay.job_pop),
    .log_room          (log_room),
    .job_room          (job_room)
);
