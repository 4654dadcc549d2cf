// Register access, configuration and the end-of-test register checks

  // Write response clocks
  // A CLASS_* or XON_OFFSET write, accepted or refused, is answered within
  // CONFIG_APPLY_CLOCKS of its later transfer, even right after reset. Any
  // other register answers three clocks after it, or four when a read address
  // is taken in that clock, and both are allowed here.
  static int config_answer_worst = -1;

  static function automatic void check_answer(bit [15:0] address);
    int clocks_taken;
    bit config_write;
    bit plain_write;
    clocks_taken = brl_tm_tb.u_axil.write_clocks;
    if (clocks_taken < 0) return;
    config_write = address[15:7] == 9'h002 || address[15:2] == REG_XON_OFFSET[15:2];
    plain_write = address[15:2] == REG_CONTROL[15:2] || address[15:2] == REG_MTU[15:2] ||
        address[15:2] == REG_ERROR[15:2] || address[15:2] == REG_IRQ_MASK[15:2] ||
        address[15:7] == 9'h004;
    if (config_write) begin
      if (clocks_taken > config_answer_worst) config_answer_worst = clocks_taken;
      if (clocks_taken > CONFIG_APPLY_CLOCKS)
        fail($sformatf("register write 0x%04h answered %0d clocks after its transfers, above %0d",
                       address, clocks_taken, CONFIG_APPLY_CLOCKS));
    end else if (plain_write && clocks_taken != REGISTER_WRITE_CLOCKS &&
                 clocks_taken != REGISTER_WRITE_CLOCKS + 1)
      fail($sformatf("register write 0x%04h answered %0d clocks after its transfers, not %0d or %0d",
                     address, clocks_taken, REGISTER_WRITE_CLOCKS, REGISTER_WRITE_CLOCKS + 1));
  endfunction

  static task automatic reg_write(input bit [15:0] address, input bit [31:0] data,
                                  input bit expect_ok = 1'b1);
    bit [1:0] resp;
    brl_tm_tb.u_axil.write(address, data, resp);
    check_answer(address);
    if (expect_ok && resp != 2'b00)
      fail($sformatf("register write 0x%04h <= 0x%08h answered %0d", address, data, resp));
  endtask

  // A write that the test expects to be refused, or accepted
  static task automatic reg_write_expect(input bit [15:0] address, input bit [31:0] data,
                                         input bit refused, input bit config_refusal = 1'b1);
    bit [1:0] resp;
    brl_tm_tb.u_axil.write(address, data, resp);
    check_answer(address);
    if (refused && resp != 2'b10)
      fail($sformatf("register write 0x%04h <= 0x%08h answered %0d, expected SLVERR", address,
                     data, resp));
    if (!refused && resp != 2'b00)
      fail($sformatf("register write 0x%04h <= 0x%08h answered %0d, expected OKAY", address, data,
                     resp));
    if (refused && config_refusal) error_expected |= ERROR_REFUSED;
  endtask

  static task automatic reg_read(input bit [15:0] address, output bit [31:0] data);
    bit [1:0] resp;
    brl_tm_tb.u_axil.read(address, data, resp);
    if (resp != 2'b00) fail($sformatf("register read 0x%04h answered %0d", address, resp));
  endtask

  static task automatic reg_expect(input bit [15:0] address, input bit [31:0] mask,
                                   input bit [31:0] expected, input string what);
    bit [31:0] data;
    reg_read(address, data);
    if ((data & mask) != (expected & mask))
      fail($sformatf("%s: register 0x%04h reads 0x%0h, expected 0x%0h", what, address,
                     data & mask, expected & mask));
  endtask

  // Free-list init
  // STATUS[0] must rise within the specification's bound of the reset's
  // end, and in_tready must stay low while STATUS[0] reads 0.
  static task automatic wait_ready();
    bit [31:0] status;
    longint asked;
    longint limit;
    bit early;
    limit = FREE_LIST_INIT_CLOCKS + 64;
    early = 1'b0;
    do begin
      asked = cycle;
      reg_read(REG_STATUS, status);
      if (!early && !status[0] && tready_first_cycle >= 0 && tready_first_cycle <= asked) begin
        fail($sformatf("in_tready rose at %0d, while STATUS read 0 at %0d", tready_first_cycle,
                       asked));
        early = 1'b1;
      end
    end while (!status[0] && cycle - reset_end_cycle < limit);
    if (!status[0])
      fail($sformatf("STATUS[0] still 0 %0d clocks after the reset ended", cycle - reset_end_cycle));
    else $display("init: free lists filled within %0d clocks of the reset", cycle - reset_end_cycle);
  endtask

  // Writes the model's configuration into a block that is just out of reset.
  // The order keeps every step legal: reserves and headroom before the mode
  // that makes a class lossless, and MIN after it.
  static task automatic configure();
    if (!config_legal()) fail("configure: the test asked for a configuration that is refused");
    if (xon_offset != 16) reg_write(REG_XON_OFFSET, xon_offset);
    if (mtu != LARGEST_BYTES) reg_write(REG_MTU, mtu);
    for (int c = 0; c < CLASSES; c++) begin
      if (class_cfg[c].min_cells < 8) reg_write(class_reg(REG_CLASS_MIN, c), class_cfg[c].min_cells);
      if (class_cfg[c].reserve_cells != 0)
        reg_write(class_reg(REG_CLASS_RESERVE, c), class_cfg[c].reserve_cells);
      if (class_cfg[c].headroom_cells != 0)
        reg_write(class_reg(REG_CLASS_HEADROOM, c), class_cfg[c].headroom_cells);
    end
    for (int c = 0; c < CLASSES; c++)
    if (mode_word(c) != CLASS_MODE_RESET) reg_write(class_reg(REG_CLASS_MODE, c), mode_word(c));
    for (int c = 0; c < CLASSES; c++)
    if (class_cfg[c].min_cells > 8) reg_write(class_reg(REG_CLASS_MIN, c), class_cfg[c].min_cells);
    for (int p = 0; p < PORTS; p++)
    for (int c = 0; c < CLASSES; c++)
    if (quantum[p][c] != 2048) reg_write(REG_QUANTUM + 4 * queue_of(p, c), quantum[p][c]);
    config_high_reset();
  endtask

  static function automatic bit [31:0] mode_word(int c);
    return {20'b0, 4'(class_cfg[c].ingress_alpha), 4'(class_cfg[c].egress_alpha), 2'b0,
            class_cfg[c].strict, class_cfg[c].lossless};
  endfunction

  static task automatic first_clock_access(output bit [31:0] data, output bit [1:0] resp);
    brl_tm_tb.u_axil.read(REG_ID, data, resp);
    if (resp != 2'b00 || data != ID_VALUE)
      fail($sformatf("ID read in the first clock after reset: 0x%08h, response %0d", data, resp));
  endtask

  // Every counter against the model's count
  static task automatic check_counters();
    bit [31:0] data;
    longint sum;
    expected_counts();
    clocks(COUNT_AGE + 8);
    sum = 0;
    for (int r = 0; r < REASONS; r++) begin
      reg_read(REG_DROPS + 4 * r, data);
      sum += data;
      if (data < reason_min[r] || data > reason_max[r])
        fail($sformatf("DROPS[%0d] reads %0d, the model allows %0d to %0d", r, data,
                       reason_min[r], reason_max[r]));
    end
    if (sum != drops_total)
      fail($sformatf("DROPS add up to %0d, the model dropped %0d packets", sum, drops_total));
    for (int q = 0; q < QUEUES; q++) begin
      reg_read(REG_QUEUE_PACKETS + 4 * q, data);
      if (data != queue_packets[q])
        fail($sformatf("QUEUE_PACKETS[%0d] reads %0d, the model queued %0d", q, data,
                       queue_packets[q]));
      reg_read(REG_QUEUE_BYTES + 4 * q, data);
      if (data != 32'(queue_bytes[q]))
        fail($sformatf("QUEUE_BYTES[%0d] reads %0d, the model queued %0d bytes", q, data,
                       queue_bytes[q]));
      reg_read(REG_QUEUE_DROPS + 4 * q, data);
      if (data < queue_drop_min[q] || data > queue_drop_max[q])
        fail($sformatf("QUEUE_DROPS[%0d] reads %0d, the model allows %0d to %0d", q, data,
                       queue_drop_min[q], queue_drop_max[q]));
    end
    for (int pair = 0; pair < PAIRS; pair++) begin
      reg_read(REG_PAIR_LOSSLESS_DROPS + 4 * pair, data);
      if (data < pair_drop_min[pair] || data > pair_drop_max[pair])
        fail($sformatf("PAIR_LOSSLESS_DROPS[%0d] reads %0d, the model allows %0d to %0d", pair,
                       data, pair_drop_min[pair], pair_drop_max[pair]));
      reg_read(REG_PAIR_XOFF + 4 * pair, data);
      if (data != xoff_rises[pair/8][pair%8])
        fail($sformatf("PAIR_XOFF[%0d] reads %0d, the port showed %0d rising edges", pair, data,
                       xoff_rises[pair/8][pair%8]));
    end
    if (reason_min[DROP_LOSSLESS] != 0) error_expected |= ERROR_LOSSLESS;
    reg_read(REG_ERROR, data);
    if (error_check && data[1:0] != error_expected[1:0] &&
        !(reason_min[DROP_LOSSLESS] == 0 && reason_max[DROP_LOSSLESS] != 0 &&
          data[1:0] == (error_expected[1:0] | 2'b01)))
      fail($sformatf("ERROR reads 0x%0h, expected 0x%0h", data, error_expected));
    $display("counters: %0d drops over %0d reasons and every queue and pair counter checked",
             drops_total, REASONS);
  endtask

  // Occupancy registers of an idle block
  static task automatic check_idle();
    bit [31:0] data;
    for (int q = 0; q < QUEUES; q++)
      reg_expect(REG_QUEUE_OCC + 4 * q, '1, 0, $sformatf("idle QUEUE_OCC[%0d]", q));
    for (int pair = 0; pair < PAIRS; pair++) begin
      reg_expect(REG_PAIR_OCC + 4 * pair, '1, 0, $sformatf("idle PAIR_OCC[%0d]", pair));
      reg_expect(REG_PAIR_HEADROOM + 4 * pair, 32'hFFFF, 0,
                 $sformatf("idle PAIR_HEADROOM[%0d]", pair));
    end
    reg_expect(REG_SHARED_USED, 32'hFFFF, 0, "idle SHARED_USED");
    reg_expect(REG_CELLS_USED, 32'hFFFF, 0, "idle CELLS_USED");
    reg_expect(REG_SHARED_POOL, 32'hFFFF, configured_shared(), "idle SHARED_POOL");
  endtask

  // Every cell free
  // After the drain every class is made lossy with a MIN of 1/32 of the
  // buffer, so S is 0 and the 32 paused queues take exactly every cell in
  // MIN. One packet more per queue is refused, and every admitted packet
  // must come back intact.
  static task automatic capacity_probe();
    int first;
    int admitted;
    int per_queue;
    per_queue = CELLS / QUEUES;
    for (int c = 0; c < CLASSES; c++) begin
      class_cfg[c].lossless = 1'b0;
      class_cfg[c].strict = 1'b0;
      reg_write(class_reg(REG_CLASS_MODE, c), mode_word(c));
    end
    for (int c = 0; c < CLASSES; c++) begin
      class_cfg[c].min_cells = per_queue;
      reg_write(class_reg(REG_CLASS_MIN, c), per_queue);
    end
    reg_expect(REG_SHARED_POOL, 32'hFFFF, 0, "probe SHARED_POOL");
    for (int p = 0; p < PORTS; p++)
    for (int c = 0; c < CLASSES; c++) pause_level[p][c] = 1'b1;
    clocks(4);
    for (int q = 0; q < QUEUES; q++) refuse_allowed[q] = 1'b1;
    first = packets.size();
    for (int k = 0; k <= per_queue; k++)
    for (int q = 0; q < QUEUES; q++) void'(send((k + q) % PORTS, q / CLASSES, q % CLASSES, CELL_BYTES));
    wait_sent();
    clocks(200);
    reg_expect(REG_CELLS_USED, 32'hFFFF, CELLS, "probe CELLS_USED with the buffer full");
    for (int p = 0; p < PORTS; p++)
    for (int c = 0; c < CLASSES; c++) pause_level[p][c] = 1'b0;
    wait_delivered();
    clocks(200);
    admitted = 0;
    for (int id = first; id < packets.size(); id++)
    if (packets[id].state == ST_DELIVERED) admitted++;
    if (admitted != CELLS) begin
      fail($sformatf("probe: %0d one-cell packets delivered from a free buffer of %0d cells",
                     admitted, CELLS));
      for (int p = 0; p < PORTS; p++)
        $display("probe: egress %0d delivered %0d packets in all, out_tvalid %b, out_tready %b", p,
                 out_packets[p], brl_tm_tb.out_tvalid[p], brl_tm_tb.out_tready[p]);
      for (int q = 0; q < QUEUES; q++) begin
        admitted = 0;
        for (int id = first; id < packets.size(); id++)
        if (packets[id].state == ST_DELIVERED && queue_of(packets[id].egress, packets[id].tclass) == q)
          admitted++;
        $display("probe: queue %0d delivered %0d of %0d", q, admitted, per_queue);
      end
    end
    else $display("probe: every one of the %0d cells was free and carried a packet", CELLS);
    check_accounted();
    reg_expect(REG_CELLS_USED, 32'hFFFF, 0, "CELLS_USED after the probe");
    reg_expect(REG_SHARED_USED, 32'hFFFF, 0, "SHARED_USED after the probe");
  endtask
