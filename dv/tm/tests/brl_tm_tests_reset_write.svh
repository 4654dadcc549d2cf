// Class configuration writes from the first clock after reset

  // The register port takes its first transfer at the fourth rising edge
  // after rst_n rises, and SHARED_POOL holds S once 100 clocks have passed.
  localparam int FIRST_TRANSFER_CLOCK = 4;
  localparam int FIRST_SUM_CLOCKS = 100;
  localparam int RUN_CLOCKS = 300;
  localparam int RUN_WRITES = 8;

  // Clocks since rst_n rose, counted in rising edges of clk, so the first edge
  // with rst_n high is clock 1
  static function automatic int since_reset(longint at);
    return int'(at - reset_end_cycle + 1);
  endfunction

  static task automatic fresh_reset();
    brl_tm_tb.reset_pulse(8);
    reset_seen();
  endtask

  // One CLASS_MIN write, which the test has made legal, so it must be
  // answered OKAY within the bound of its address and data. The model takes
  // the new value whatever the answer.
  static int early_refusals;
  static int early_last_refusal;
  static int early_longest_wait;

  static task automatic early_min_write(input int tclass, input int value, input string what);
    bit [1:0] resp;
    longint taken;
    int waited;
    int shared_before;
    shared_before = configured_shared();
    class_cfg[tclass].min_cells = value;
    brl_tm_tb.u_axil.write(class_reg(REG_CLASS_MIN, tclass), value, resp);
    taken = brl_tm_tb.u_axil.write_address_cycle;
    if (brl_tm_tb.u_axil.write_data_cycle > taken) taken = brl_tm_tb.u_axil.write_data_cycle;
    waited = int'(brl_tm_tb.u_axil.write_response_cycle - taken);
    if (waited > early_longest_wait) early_longest_wait = waited;
    if (resp != 2'b00) begin
      early_refusals++;
      early_last_refusal = since_reset(taken);
      fail($sformatf({"%s: CLASS_MIN[%0d] <= %0d (S %0d to %0d) taken at clock %0d after reset",
                      " answered %0d after %0d clocks, expected OKAY"}, what, tclass, value,
                     shared_before, configured_shared(), since_reset(taken), resp, waited));
    end
    if (waited > CONFIG_APPLY_CLOCKS)
      fail($sformatf({"%s: CLASS_MIN[%0d] <= %0d taken at clock %0d after reset answered after",
                      " %0d clocks, expected at most %0d"}, what, tclass, value, since_reset(taken),
                     waited, CONFIG_APPLY_CLOCKS));
  endtask

  // SHARED_POOL of an idle block
  // A read taken 100 clocks or more after rst_n rose must give S of the
  // writes answered so far. An earlier one may still give 0. Clock 100 is
  // 99.5 clocks after rst_n, which the testbench raises at a falling edge.
  static task automatic check_early_shared(input string what);
    bit [31:0] data;
    int taken;
    int expected;
    reg_read(REG_SHARED_POOL, data);
    taken = since_reset(brl_tm_tb.u_axil.read_address_cycle);
    expected = configured_shared();
    if (data[15:0] == expected) return;
    if (data[15:0] == 0 && taken <= FIRST_SUM_CLOCKS) return;
    if (taken <= FIRST_SUM_CLOCKS)
      fail($sformatf("%s: SHARED_POOL taken at clock %0d after reset reads %0d, expected 0 or %0d",
                     what, taken, data[15:0], expected));
    else
      fail($sformatf("%s: SHARED_POOL taken at clock %0d after reset reads %0d, expected %0d", what,
                     taken, data[15:0], expected));
  endtask

  static task automatic check_error_clear(input string what);
    bit [31:0] data;
    reg_read(REG_ERROR, data);
    if (data[1])
      fail($sformatf("%s: ERROR reads 0x%0h at clock %0d after reset, expected bit 1 clear", what,
                     data, since_reset(cycle)));
  endtask

  static task automatic check_min_registers(input string what);
    for (int c = 0; c < CLASSES; c++)
      reg_expect(class_reg(REG_CLASS_MIN, c), 32'hFFFF, class_cfg[c].min_cells,
                 $sformatf("%s CLASS_MIN[%0d] at clock %0d after reset", what, c,
                           since_reset(cycle)));
  endtask

  // A class other than the last one written, with a MIN other than its own
  // that keeps S at zero or above. Values stay at most 1/32 of the buffer,
  // so the end-of-test probe can raise every MIN to that in any order.
  static function automatic void next_min_write(input int previous, output int tclass,
                                                output int value);
    int high;
    do tclass = pick_range(0, CLASSES - 1);
    while (tclass == previous ||
           (class_cfg[tclass].min_cells == 0 && configured_shared() < PORTS));
    high = class_cfg[tclass].min_cells + configured_shared() / PORTS;
    if (high > CELLS / QUEUES) high = CELLS / QUEUES;
    do value = pick_range(0, high); while (value == class_cfg[tclass].min_cells);
  endfunction

  // Back-to-back writes from the first clock after reset, with a SHARED_POOL
  // read after every second one when asked
  static task automatic early_write_run(input string what, input bit with_reads);
    int tclass;
    int previous;
    int value;
    int writes;
    early_refusals = 0;
    early_last_refusal = -1;
    early_longest_wait = 0;
    writes = 0;
    tclass = -1;
    fresh_reset();
    while (since_reset(cycle) < RUN_CLOCKS || writes < RUN_WRITES) begin
      previous = tclass;
      next_min_write(previous, tclass, value);
      early_min_write(tclass, value, $sformatf("%s, write %0d", what, writes));
      writes++;
      if (with_reads && writes % 2 == 0)
        check_early_shared($sformatf("%s, after write %0d", what, writes));
    end
    $display("%s", $sformatf({"%s: %0d writes in %0d clocks after reset, %0d refused, the last",
                              " refused one taken at clock %0d, longest answer %0d clocks"},
                             what, writes, since_reset(cycle), early_refusals, early_last_refusal,
                             early_longest_wait));
    check_error_clear(what);
    check_min_registers(what);
    check_early_shared({what, ", end"});
  endtask

  static task automatic test_tm_reset_class_write();
    int tclass;
    int taken;
    bfm_init();

    // One write presented in the first clock after reset
    tclass = pick_range(0, CLASSES - 1);
    early_refusals = 0;
    early_longest_wait = 0;
    fresh_reset();
    early_min_write(tclass, 16, "first write");
    taken = since_reset(brl_tm_tb.u_axil.write_address_cycle);
    if (taken != FIRST_TRANSFER_CLOCK)
      fail($sformatf("first write: address taken at clock %0d after reset, expected clock %0d",
                     taken, FIRST_TRANSFER_CLOCK));
    taken = since_reset(brl_tm_tb.u_axil.write_data_cycle);
    if (taken != FIRST_TRANSFER_CLOCK)
      fail($sformatf("first write: data taken at clock %0d after reset, expected clock %0d", taken,
                     FIRST_TRANSFER_CLOCK));
    check_error_clear("first write");
    reg_expect(class_reg(REG_CLASS_MIN, tclass), 32'hFFFF, 16,
               $sformatf("first write CLASS_MIN[%0d] at clock %0d after reset", tclass,
                         since_reset(cycle)));
    check_early_shared("first write");
    while (since_reset(cycle) <= FIRST_SUM_CLOCKS) clocks(1);
    check_early_shared("first write, settled");

    // Writes back to back, then with reads between them
    early_write_run("back to back", 1'b0);
    early_write_run("with reads", 1'b1);
    wait_ready();
  endtask
