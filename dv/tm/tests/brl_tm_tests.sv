// Barite-TM top-level tests, selected with +TEST=<name>
// Tests pass int values into narrow fields, which is intended
/* verilator lint_off DECLFILENAME */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */
module brl_tm_tests;
  import brl_tm_ref_pkg::*;
  import brl_tm_tb_pkg::*;

  string test_name;
  int seed;
  bit test_selected;
  bit test_claimed;

  // Helpers and tests are static methods, because Verilator inlines module
  // tasks at every call site and a class method is compiled once.
  class test_program;

  static task automatic clocks(input int count);
    repeat (count) @(posedge brl_tm_tb.clk);
  endtask

  static function automatic int pick_range(int low, int high);
    return $urandom_range(high, low);
  endfunction

  // Figures
  static function automatic void figure(string name, real value, string limit);
    $display("figure: %s %.4f (limit %s)", name, value, limit);
  endfunction

  static function automatic void check_at_least(string name, real value, real limit);
    figure(name, value, $sformatf(">= %.4f", limit));
    if (value < limit) fail($sformatf("%s is %.4f, below %.4f", name, value, limit));
  endfunction

  static function automatic void check_at_most(string name, real value, real limit);
    figure(name, value, $sformatf("<= %.4f", limit));
    if (value > limit) fail($sformatf("%s is %.4f, above %.4f", name, value, limit));
  endfunction

  static function automatic longint beats_in();
    longint total;
    total = 0;
    for (int p = 0; p < PORTS; p++) total += in_beats[p];
    return total;
  endfunction

  static function automatic longint beats_out();
    longint total;
    total = 0;
    for (int p = 0; p < PORTS; p++) total += out_beats[p];
    return total;
  endfunction

  // Waits until every sender is idle, and fails if no beat goes in for the
  // given number of clocks
  static task automatic wait_sent(input longint stall_limit = 50_000);
    longint last_move;
    longint last_beats;
    last_move = cycle;
    last_beats = beats_in();
    while (waiting_to_send() != 0 || unfinished_senders() != 0) begin
      clocks(16);
      if (beats_in() != last_beats) begin
        last_beats = beats_in();
        last_move  = cycle;
      end else if (cycle - last_move > stall_limit) begin
        fail($sformatf("no ingress beat taken in %0d clocks: %0d packets waiting, in_tready %b",
                       stall_limit, waiting_to_send(), brl_tm_tb.in_tready));
        return;
      end
    end
  endtask

  // Waits until every packet owed to the egress has left and the egress has
  // been quiet for a while, so that packets that may have been refused but
  // were not have left too. It gives up if no beat leaves for the given
  // number of clocks.
  static task automatic wait_delivered(input longint stall_limit = 20_000,
                                       input int quiet = 400);
    longint last_move;
    longint last_beats;
    last_move = cycle;
    last_beats = beats_out();
    while ((outstanding() != 0 || cycle - last_move < quiet) && cycle - last_move <= stall_limit) begin
      clocks(16);
      if (beats_out() != last_beats) begin
        last_beats = beats_out();
        last_move  = cycle;
      end
    end
  endtask

  // Start of every test: reset, free-list init and configuration
  // The model's configuration is set by the test before it calls start.
  static task automatic start();
    bfm_init();
    brl_tm_tb.reset_pulse(8);
    wait_ready();
    configure();
  endtask

  // Drain, then check the fate of every packet, the counters and that the
  // buffer is empty
  static task automatic drain();
    pause_flip_per_mille = 0;
    for (int p = 0; p < PORTS; p++) begin
      ready_hold[p] = 1'b0;
      ready_percent[p] = 100;
      sender_hold[p] = 1'b0;
      for (int c = 0; c < CLASSES; c++) pause_level[p][c] = 1'b0;
    end
    wait_sent();
    wait_delivered();
    clocks(500);
    check_accounted();
    check_refusals();
    report_gaps();
    if (refused_checked != 0)
      $display("model: %0d refused packets, each allowed by the occupancy bound",
               refused_checked);
    if (refused_possible + refusals_ruled_out != 0)
      $display("model: %0d packets with a last-beat fault may have been refused, %0d could not",
               refused_possible, refusals_ruled_out);
    check_counters();
    check_idle();
    capacity_probe();
  endtask

  // Gaps inside packets are allowed, and are only reported
  static function automatic void report_gaps();
    for (int p = 0; p < PORTS; p++)
    if (out_bubbles[p] != 0)
      $display("egress %0d: out_tvalid low inside a packet with tready high in %0d clocks", p,
               out_bubbles[p]);
  endfunction

  static task automatic finish();
    longint sent;
    drain();
    sent = 0;
    for (int p = 0; p < PORTS; p++) sent += in_packets[p];
    $display("summary: %0d packets sent, %0d delivered, %0d bytes delivered, %0d clocks", sent,
             delivered_count, delivered_bytes, cycle);
    if (config_answer_worst >= 0)
      figure("class write answer, most clocks", config_answer_worst,
             $sformatf("<= %0d", CONFIG_APPLY_CLOCKS));
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("reason: %0d errors, first one printed above", errors);
      $display("TEST FAILED");
    end
    $finish;
  endtask

  `include "brl_tm_tests_regs.svh"
  `include "brl_tm_tests_path.svh"
  `include "brl_tm_tests_admit.svh"
  `include "brl_tm_tests_bounds.svh"
  `include "brl_tm_tests_reset_write.svh"
  `include "brl_tm_tests_recompute.svh"
  `include "brl_tm_tests_class_xoff.svh"

  endclass

  // Dispatch
  initial begin
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    process::self().srandom(seed);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "tm_sizes";
    $display("test %s seed %0d build %s", test_name, seed, LARGE_BUILD ? "large" : "small");
    test_selected = 1'b1;
    #1;
    if (!test_claimed) begin
      $display("reason: unknown test %s", test_name);
      $display("TEST FAILED");
      $finish;
    end
  end

  // One process per test
`define BRL_TM_TEST(name) \
  initial begin \
    wait (test_selected); \
    if (test_name == `"name`") begin \
      test_claimed = 1'b1; \
      process::self().srandom(seed); \
      model_init(); \
      config_defaults(); \
      test_program::test_``name(); \
      test_program::finish(); \
    end \
  end

  `BRL_TM_TEST(tm_sizes)
  `BRL_TM_TEST(tm_line_rate)
  `BRL_TM_TEST(tm_small_packets)
  `BRL_TM_TEST(tm_latency)
  `BRL_TM_TEST(tm_queue_drain)
  `BRL_TM_TEST(tm_strict)
  `BRL_TM_TEST(tm_dwrr)
  `BRL_TM_TEST(tm_pause)
  `BRL_TM_TEST(tm_pause_restart)
  `BRL_TM_TEST(tm_error_jumbo)
  `BRL_TM_TEST(tm_random_reset)
  `BRL_TM_TEST(tm_incast_lossless)
  `BRL_TM_TEST(tm_incast_ignore)
  `BRL_TM_TEST(tm_xoff_edges)
  `BRL_TM_TEST(tm_config_traffic)
  `BRL_TM_TEST(tm_config_refused)
  `BRL_TM_TEST(tm_alpha8_paused)
  `BRL_TM_TEST(tm_reserve_removed)
  `BRL_TM_TEST(tm_idle_pairs)
  `BRL_TM_TEST(tm_error_edges)
  `BRL_TM_TEST(tm_bounds)
  `BRL_TM_TEST(tm_buf_write_starve)
  `BRL_TM_TEST(tm_peak_clear)
  `BRL_TM_TEST(tm_reset_class_write)
  `BRL_TM_TEST(tm_pool_recompute)
  `BRL_TM_TEST(tm_class_write_xoff)

`undef BRL_TM_TEST

endmodule
